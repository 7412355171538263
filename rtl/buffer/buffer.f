rtl/buffer/rkb_buffer_lane.sv
rtl/buffer/rkb_chan_buffer.sv
