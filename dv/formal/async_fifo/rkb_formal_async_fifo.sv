`include "rkb_assert.svh"

module rkb_formal_async_fifo #(
    parameter int unsigned Width = 2,
    parameter int unsigned AddrW = 2
) (
    input  logic             wclk_i,
    input  logic             wrst_ni,
    input  logic             wvalid_i,
    input  logic [Width-1:0] wdata_i,
    input  logic             rclk_i,
    input  logic             rrst_ni,
    input  logic             rready_i,
    input  logic             track_i,
    output logic             wready_o,
    output logic             rvalid_o,
    output logic [Width-1:0] rdata_o
);

  localparam int unsigned Depth = 2 ** AddrW;
  localparam int unsigned CountW = AddrW + 2;

  logic wrun;
  logic wpeer_reset;
  logic rpeer_reset;

  rkb_async_fifo #(
      .Width(Width),
      .AddrW(AddrW)
  ) u_fifo (
      .wclk_i       (wclk_i),
      .wrst_ni      (wrst_ni),
      .wrun_o       (wrun),
      .wvalid_i     (wvalid_i),
      .wready_o     (wready_o),
      .wdata_i      (wdata_i),
      .rclk_i       (rclk_i),
      .rrst_ni      (rrst_ni),
      .rvalid_o     (rvalid_o),
      .rready_i     (rready_i),
      .rdata_o      (rdata_o),
      .wpeer_reset_o(wpeer_reset),
      .rpeer_reset_o(rpeer_reset)
  );

  // both resets asserted until the first edge of each clock
  logic wstarted_q = 1'b0;
  logic rstarted_q = 1'b0;

  always_ff @(posedge wclk_i) wstarted_q <= 1'b1;
  always_ff @(posedge rclk_i) rstarted_q <= 1'b1;

  // simulation sees the reset level only from the first clock edge
`ifdef FORMAL
  always_comb begin
    if (!wstarted_q || !rstarted_q) begin
      FormalFifoStartInReset : assume (!wrst_ni && !rrst_ni);
    end
  end
`else
  FormalFifoStartInReset :
  assume property (@(posedge wclk_i) !(!wstarted_q || !rstarted_q) || (!wrst_ni && !rrst_ni));
`endif

  // The core reset empties the fifo at once. A write reset stops writes at
  // once, and the read side then flushes every entry up to the write count
  // that reaches it through two stages.
  localparam int unsigned WriteStages = 2;

  logic write;
  logic read;
  logic flush;
  logic [CountW-1:0] write_count_q;
  logic [CountW-1:0] read_count_q;
  logic [WriteStages-1:0][CountW-1:0] write_seen_q;
  logic [CountW-1:0] flush_count;
  logic [CountW-1:0] occupancy;

  assign write = wvalid_i && wready_o;
  assign read = rvalid_o && rready_i;
  assign flush = rpeer_reset;
  assign flush_count = write_seen_q[WriteStages-1];
  assign occupancy = write_count_q - read_count_q;

  always_ff @(posedge wclk_i or negedge rrst_ni) begin
    if (!rrst_ni) write_count_q <= '0;
    else if (write) write_count_q <= write_count_q + 1'b1;
  end

  always_ff @(posedge rclk_i or negedge rrst_ni) begin
    if (!rrst_ni) write_seen_q <= '0;
    else write_seen_q <= {write_seen_q[WriteStages-2:0], write_count_q};
  end

  always_ff @(posedge rclk_i or negedge rrst_ni) begin
    if (!rrst_ni) read_count_q <= '0;
    else if (flush) read_count_q <= flush_count;
    else if (read) read_count_q <= read_count_q + 1'b1;
  end

  // one entry chosen by the solver is followed from write to read
  logic track_set_q;
  logic track_clear_q;
  logic tracking;
  logic track_flushed;
  logic track_due;
  logic [CountW-1:0] track_index_q;
  logic [Width-1:0] track_data_q;

  assign tracking = track_set_q != track_clear_q;
  assign track_flushed = flush && (track_index_q - read_count_q) < (flush_count - read_count_q);
  assign track_due = rvalid_o && tracking && read_count_q == track_index_q;

  always_ff @(posedge wclk_i or negedge rrst_ni) begin
    if (!rrst_ni) begin
      track_set_q   <= 1'b0;
      track_index_q <= '0;
      track_data_q  <= '0;
    end else if (write && track_i && !tracking) begin
      track_set_q   <= !track_set_q;
      track_index_q <= write_count_q;
      track_data_q  <= wdata_i;
    end
  end

  always_ff @(posedge rclk_i or negedge rrst_ni) begin
    if (!rrst_ni) track_clear_q <= 1'b0;
    else if (tracking && ((track_due && rready_i) || track_flushed)) track_clear_q <= !track_clear_q;
  end

  // ready with no write at the last write edge
  logic ready_idle_q;

  always_ff @(posedge wclk_i) ready_idle_q <= wready_o && !wvalid_i;

  // properties, from the first edge on because simulation starts with random flops
  FormalFifoNoOverflow :
  assert property (@(posedge wclk_i) !wstarted_q || !wready_o || occupancy < CountW'(Depth));
  FormalFifoNoWriteInReset :
  assert property (@(posedge wclk_i) !wstarted_q || (wrst_ni && rrst_ni) || !wready_o);
  FormalFifoNoRunInReset :
  assert property (@(posedge wclk_i) !wstarted_q || (wrst_ni && rrst_ni) || !wrun);
  FormalFifoReadyHeld :
  assert property (@(posedge wclk_i) !wstarted_q || !wrun || !ready_idle_q || wready_o);
  FormalFifoNoUnderflow :
  assert property (@(posedge rclk_i) !rstarted_q || !rvalid_o || occupancy != '0);
  FormalFifoNoReadInReset :
  assert property (@(posedge rclk_i) !rstarted_q || rrst_ni || !rvalid_o);
  FormalFifoNoReadInFlush :
  assert property (@(posedge rclk_i) !rstarted_q || !flush || !rvalid_o);
  FormalFifoOrder :
  assert property (@(posedge rclk_i) !rstarted_q || !track_due || rdata_o == track_data_q);

endmodule
