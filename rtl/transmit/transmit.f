rtl/transmit/rkb_tx_scale.sv
rtl/transmit/rkb_tx_geometry.sv
rtl/transmit/rkb_tx_element.sv
rtl/transmit/rkb_tx_seq.sv
