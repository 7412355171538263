rtl/delay/rkb_delay_pkg.sv
rtl/delay/rkb_delay_mult.sv
rtl/delay/rkb_delay_dot2.sv
rtl/delay/rkb_delay_sdiv.sv
rtl/delay/rkb_delay_convert.sv
rtl/delay/rkb_geo_loader.sv
rtl/delay/rkb_delay_steps.sv
rtl/delay/rkb_delay_ref.sv
rtl/delay/rkb_delay_zone.sv
rtl/delay/rkb_delay_params.sv
rtl/delay/rkb_delay_products.sv
rtl/delay/rkb_delay_prep.sv
rtl/delay/rkb_delay_front.sv
rtl/delay/rkb_delay_slice.sv
rtl/delay/rkb_delay_gen.sv
