rtl/compound/rkb_compound_buf.sv
