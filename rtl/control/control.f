rtl/control/rkb_regfile.sv
