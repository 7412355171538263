bind rkb_lane_array rkb_dv_tap_probe u_tap_probe (
    .clk_i   (clk_i),
    .delay_i (delay_i),
    .tag_i   (tag_i),
    .weight_i(weight_i),
    .taps_i  (taps_i)
);

bind rkb_bf_lane rkb_dv_tap_probe_lane u_tap_probe (
    .clk_i          (clk_i),
    .valid_i        (valid_i),
    .live_i         (live_i),
    .out_of_window_i(out_of_window_i),
    .frac_i         (frac_i),
    .phase_i        (phase_i),
    .weight_i       (weight_i),
    .taps_i         (taps_i)
);

bind rkb_event_seq rkb_dv_tap_probe_seq u_tap_probe (
    .clk_i     (clk_i),
    .slot_i    (slot_o),
    .event_i   (event_o),
    .prepare_i (prepare_o),
    .fire_i    (fire_o),
    .tc_i      (tc_o),
    .tc_valid_i(tc_valid_o)
);
