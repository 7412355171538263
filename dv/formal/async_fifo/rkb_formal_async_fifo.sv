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

  logic wpeer_reset;
  logic rpeer_reset;

  rkb_async_fifo #(
      .Width(Width),
      .AddrW(AddrW)
  ) u_fifo (
      .wclk_i       (wclk_i),
      .wrst_ni      (wrst_ni),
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

  // either reset empties the whole fifo at once
  logic flush_n;
  logic write;
  logic read;
  logic [CountW-1:0] write_count_q;
  logic [CountW-1:0] read_count_q;
  logic [CountW-1:0] occupancy;

  assign flush_n = wrst_ni && rrst_ni;
  assign write = wvalid_i && wready_o;
  assign read = rvalid_o && rready_i;
  assign occupancy = write_count_q - read_count_q;

  always_ff @(posedge wclk_i or negedge flush_n) begin
    if (!flush_n) write_count_q <= '0;
    else if (write) write_count_q <= write_count_q + 1'b1;
  end

  always_ff @(posedge rclk_i or negedge flush_n) begin
    if (!flush_n) read_count_q <= '0;
    else if (read) read_count_q <= read_count_q + 1'b1;
  end

  // one entry chosen by the solver is followed from write to read
  logic track_set_q;
  logic track_clear_q;
  logic tracking;
  logic [CountW-1:0] track_index_q;
  logic [Width-1:0] track_data_q;

  assign tracking = track_set_q != track_clear_q;

  always_ff @(posedge wclk_i or negedge flush_n) begin
    if (!flush_n) begin
      track_set_q   <= 1'b0;
      track_index_q <= '0;
      track_data_q  <= '0;
    end else if (write && track_i && !tracking) begin
      track_set_q   <= !track_set_q;
      track_index_q <= write_count_q;
      track_data_q  <= wdata_i;
    end
  end

  always_ff @(posedge rclk_i or negedge flush_n) begin
    if (!flush_n) track_clear_q <= 1'b0;
    else if (read && tracking && read_count_q == track_index_q) track_clear_q <= !track_clear_q;
  end

  // properties, from the first edge on because simulation starts with random flops
  FormalFifoNoOverflow :
  assert property (@(posedge wclk_i) !wstarted_q || !wready_o || occupancy < CountW'(Depth));
  FormalFifoNoWriteInReset :
  assert property (@(posedge wclk_i) !wstarted_q || flush_n || !wready_o);
  FormalFifoNoUnderflow :
  assert property (@(posedge rclk_i) !rstarted_q || !rvalid_o || occupancy != '0);
  FormalFifoNoReadInReset :
  assert property (@(posedge rclk_i) !rstarted_q || flush_n || !rvalid_o);
  logic track_due;

  assign track_due = rvalid_o && tracking && read_count_q == track_index_q;

  FormalFifoOrder :
  assert property (@(posedge rclk_i) !rstarted_q || !track_due || rdata_o == track_data_q);

endmodule
