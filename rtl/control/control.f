rtl/control/rkb_regfile.sv
rtl/control/rkb_event_table.sv
rtl/control/rkb_trigger.sv
rtl/control/rkb_rx_timeline.sv
rtl/control/rkb_event_fsm.sv
rtl/control/rkb_cascade_link.sv
rtl/control/rkb_event_seq.sv
