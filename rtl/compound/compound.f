rtl/compound/rkb_line_roles.sv
rtl/compound/rkb_slot_valid.sv
rtl/compound/rkb_compound_buf.sv
