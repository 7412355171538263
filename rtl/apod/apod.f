rtl/apod/rkb_apod_pkg.sv
rtl/apod/rkb_apod_mul.sv
rtl/apod/rkb_apod_table.sv
rtl/apod/rkb_apod_prep.sv
rtl/apod/rkb_apod_depth.sv
rtl/apod/rkb_apod_front.sv
rtl/apod/rkb_apod_slice.sv
rtl/apod/rkb_apod_gen.sv
