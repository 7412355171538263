rtl/lane/rkb_bf_lane.sv
rtl/lane/rkb_lane_array.sv
