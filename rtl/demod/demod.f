rtl/demod/rkb_fir_defaults.sv
rtl/demod/rkb_demod_fir_table.sv
rtl/demod/rkb_demod_lane.sv
rtl/demod/rkb_iq_demod.sv
