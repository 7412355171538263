rtl/control/rkb_regfile.sv
rtl/control/rkb_event_table.sv
rtl/control/rkb_trigger.sv
rtl/control/rkb_rx_timeline.sv
rtl/control/rkb_event_seq.sv
