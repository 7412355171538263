// AFE reset and frame entry as the core logic reads them
bind rkb_afe_ingress rkb_dv_edge_check #(
    .Name("ingress afe_in_reset_o")
) u_edge_afe_reset (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .value_i(afe_in_reset_o)
);

bind rkb_afe_ingress rkb_dv_edge_check #(
    .Name("ingress frame_entry_o")
) u_edge_entry (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .value_i(frame_entry_o)
);

bind rkb_afe_ingress rkb_dv_edge_check #(
    .Name("ingress rate_error_o")
) u_edge_rate_error (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .value_i(rate_error_o)
);

bind rkb_pattern_check rkb_dv_edge_check #(
    .Name("pattern checker restart_i")
) u_edge_restart (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .value_i(restart_i)
);

// The timeline's inputs are checked in the top only, because its unit
// testbench drives them at the falling edge.
bind rkb_top rkb_dv_edge_check #(
    .Name("rx timeline afe_in_reset_i")
) u_edge_timeline_afe_reset (
    .clk_i  (clk_i),
    .rst_ni (core_rst_n),
    .value_i(u_event_seq.u_rx_timeline.afe_in_reset_i)
);

bind rkb_top rkb_dv_edge_check #(
    .Name("rx timeline frame_entry_i")
) u_edge_timeline_entry (
    .clk_i  (clk_i),
    .rst_ni (core_rst_n),
    .value_i(u_event_seq.u_rx_timeline.frame_entry_i)
);

bind rkb_top rkb_dv_edge_check #(
    .Name("rx timeline frame_rate_error_i")
) u_edge_timeline_rate_error (
    .clk_i  (clk_i),
    .rst_ni (core_rst_n),
    .value_i(u_event_seq.u_rx_timeline.frame_rate_error_i)
);

// peer resets as each side of the FIFO hands them out
bind rkb_async_fifo rkb_dv_edge_check #(
    .Name("fifo rpeer_reset_o")
) u_edge_rpeer_reset (
    .clk_i  (rclk_i),
    .rst_ni (rrst_ni),
    .value_i(rpeer_reset_o)
);

bind rkb_async_fifo rkb_dv_edge_check #(
    .Name("fifo wpeer_reset_o")
) u_edge_wpeer_reset (
    .clk_i  (wclk_i),
    .rst_ni (wrst_ni),
    .value_i(wpeer_reset_o)
);

// read valid and the read data it qualifies, which the ingress samples into
// its entry flag and frame registers
bind rkb_async_fifo rkb_dv_edge_check #(
    .Name("fifo rvalid_o")
) u_edge_rvalid (
    .clk_i  (rclk_i),
    .rst_ni (rrst_ni),
    .value_i(rvalid_o)
);

bind rkb_async_fifo rkb_dv_edge_check #(
    .Name ("fifo rdata_o while valid"),
    .Width(Width)
) u_edge_rdata (
    .clk_i  (rclk_i),
    .rst_ni (rrst_ni),
    .value_i(rvalid_o ? rdata_o : '0)
);
