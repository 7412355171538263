+incdir+dv/common
dv/common/rkb_dv_pkg.sv
dv/common/rkb_dv_geometry_pkg.sv
dv/common/rkb_dv_core_clock.sv
dv/common/rkb_dv_watchdog.sv
dv/common/rkb_dv_apb_host.sv
dv/common/rkb_dv_apb_driver.sv
dv/common/rkb_dv_firmware.sv
dv/common/rkb_dv_afe_bfm.sv
dv/common/rkb_dv_axi_mem.sv
dv/common/rkb_dv_casc_bfm.sv
dv/common/rkb_dv_pulser_mon.sv
dv/common/rkb_dv_latency_mon.sv
dv/common/rkb_dv_ring_checker.sv
dv/common/rkb_dv_cover.sv
dv/common/rkb_dv_tap_probe_pkg.sv
dv/common/rkb_dv_tap_probe.sv
dv/common/rkb_dv_tap_probe_lane.sv
dv/common/rkb_dv_tap_probe_seq.sv
dv/common/rkb_dv_tap_binds.sv
dv/common/rkb_dv_clamp_cover.sv
dv/common/rkb_dv_clamp_binds.sv
dv/common/rkb_dv_slot_valid_env.sv
dv/common/rkb_dv_slot_valid_binds.sv
dv/common/rkb_dv_edge_check.sv
dv/common/rkb_dv_edge_binds.sv
