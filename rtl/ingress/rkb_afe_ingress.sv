`include "rkb_assert.svh"

module rkb_afe_ingress
  import rkb_pkg::*;
(
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          afe_clk_i,
    input  logic                                          afe_rst_ni,
    input  logic                                          afe_valid_i,
    input  afe_frame_t                                    afe_data_i,
    input  test_pattern_e                                 test_pattern_i,
    input  table_req_t                                    table_req_i,
    output table_rsp_t                                    table_rsp_o,
    output logic                                          frame_entry_o,
    output logic                                          frame_valid_o,
    output frame_t                                        frame_o,
    output logic                                          afe_in_reset_o,
    output logic                                          rate_error_o,
    output logic          [NumChannels-1:0][ElementW-1:0] element_map_o,
    output logic          [NumAfeLanes-1:0][        15:0] pattern_errors_o,
    output count_t                                        count_o
);

  localparam int unsigned FifoAddrW = 2;
  localparam int unsigned GapW = 4;
  localparam int unsigned DiffW = AdcW + 1;
  localparam int unsigned ProductW = DiffW + GainW + 1;
  localparam int unsigned ScaledW = ProductW - GainFrac;
  localparam int unsigned Groups = 2;
  localparam int unsigned GroupChannels = NumChannels / Groups;
  localparam logic signed [ProductW-1:0] RoundHalf = ProductW'(1) << (GainFrac - 1);
  localparam logic signed [ScaledW-1:0] SampleMax = ScaledW'((1 << (SampleW - 1)) - 1);
  localparam logic signed [ScaledW-1:0] SampleMin = -ScaledW'(1 << (SampleW - 1));

  typedef logic signed [DiffW-1:0] diff_t;
  typedef logic signed [ProductW-1:0] product_t;

  function automatic sample_t saturate(product_t product);
    logic signed [ProductW-1:0] rounded;
    logic signed [ ScaledW-1:0] scaled;
    rounded = product + RoundHalf;
    scaled  = ScaledW'(rounded >>> GainFrac);
    if (scaled > SampleMax) return SampleMax[SampleW-1:0];
    if (scaled < SampleMin) return SampleMin[SampleW-1:0];
    return scaled[SampleW-1:0];
  endfunction

  logic                           fifo_wready;
  logic                           fifo_rvalid;
  afe_frame_t                     fifo_rdata;
  logic                           fifo_wpeer_reset;
  logic                           fifo_rpeer_reset;
  logic                           entry_rst_n;
  logic                           entry_q;
  afe_frame_t                     raw_q;
  logic       [         GapW-1:0] gap_q;
  logic                           seen_q;
  adc_t       [  NumChannels-1:0] offset;
  gain_t      [  NumChannels-1:0] gain;
  logic                           first_q;
  logic                           second_q;
  logic                           out_valid_q;
  diff_t      [  NumChannels-1:0] diff_q;
  product_t   [GroupChannels-1:0] product_q;
  frame_t                         out_q;

  // clock crossing
  // The FIFO entries capture the AFE bus directly on the frame edge. Two
  // synchronizer stages on the write pointer and the entry register below
  // place the entry in cycle c + 2 for an edge between clk edges c - 1 and c.
  rkb_async_fifo #(
      .Width($bits(afe_frame_t)),
      .AddrW(FifoAddrW)
  ) u_fifo (
      .wclk_i       (afe_clk_i),
      .wrst_ni      (afe_rst_ni),
      .wvalid_i     (afe_valid_i),
      .wready_o     (fifo_wready),
      .wdata_i      (afe_data_i),
      .rclk_i       (clk_i),
      .rrst_ni      (rst_ni),
      .rvalid_o     (fifo_rvalid),
      .rready_i     (1'b1),
      .rdata_o      (fifo_rdata),
      .wpeer_reset_o(fifo_wpeer_reset),
      .rpeer_reset_o(fifo_rpeer_reset)
  );

  assign afe_in_reset_o = fifo_rpeer_reset;

  // frame entry
  // The entry flag also clears at once on an AFE reset, so a frame read out
  // just before the reset is never seen entering while that side is in reset.
  assign entry_rst_n = rst_ni && !fifo_rpeer_reset;

  always_ff @(posedge clk_i or negedge entry_rst_n) begin
    if (!entry_rst_n) begin
      entry_q <= 1'b0;
    end else begin
      entry_q <= fifo_rvalid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fifo_rvalid) begin
      raw_q <= fifo_rdata;
    end
  end

  assign frame_entry_o = entry_q;

  // frame rate
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= 1'b0;
      gap_q  <= '0;
    end else if (fifo_rpeer_reset) begin
      seen_q <= 1'b0;
      gap_q  <= '0;
    end else if (entry_q) begin
      seen_q <= 1'b1;
      gap_q  <= GapW'(1);
    end else if (gap_q != '1) begin
      gap_q <= gap_q + GapW'(1);
    end
  end

  assign rate_error_o = entry_q && seen_q && (gap_q < GapW'(MinFramePeriod));

  always_comb begin
    count_o = '0;
    count_o.afe_error = rate_error_o;
  end

  // channel tables
  rkb_ingress_tables u_tables (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .table_req_i  (table_req_i),
      .table_rsp_o  (table_rsp_o),
      .offset_o     (offset),
      .gain_o       (gain),
      .element_map_o(element_map_o)
  );

  // offset, gain, rounding
  // The offset is taken off as the frame leaves the FIFO, a cycle before the
  // entry. Channels c and c + 64 then share one multiplier, in cycles E and
  // E + 1, and their rounded samples are written in E + 1 and E + 2.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q     <= 1'b0;
      second_q    <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      first_q     <= entry_q;
      second_q    <= first_q;
      out_valid_q <= second_q;
    end
  end

  for (genvar c = 0; c < NumChannels; c++) begin : gen_offset
    always_ff @(posedge clk_i) begin
      if (fifo_rvalid) begin
        diff_q[c] <= DiffW'(fifo_rdata[c]) - DiffW'(offset[c]);
      end
    end
  end

  for (genvar m = 0; m < GroupChannels; m++) begin : gen_scale
    diff_t             diff;
    logic  [GainW-1:0] channel_gain;

    assign diff = first_q ? diff_q[m+GroupChannels] : diff_q[m];
    assign channel_gain = first_q ? gain[m+GroupChannels] : gain[m];

    always_ff @(posedge clk_i) begin
      if (entry_q || first_q) begin
        product_q[m] <= ProductW'(diff) * $signed({1'b0, channel_gain});
      end
      if (first_q) begin
        out_q[m] <= saturate(product_q[m]);
      end
      if (second_q) begin
        out_q[m+GroupChannels] <= saturate(product_q[m]);
      end
    end
  end

  assign frame_valid_o = out_valid_q;
  assign frame_o = out_q;

  // test pattern checker
  rkb_pattern_check u_pattern_check (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .mode_i   (test_pattern_i),
      .restart_i(fifo_rpeer_reset),
      .entry_i  (entry_q),
      .sample_i (raw_q),
      .errors_o (pattern_errors_o)
  );

  // checks
  `RKB_ASSERT(EntryPulse, entry_q |=> !entry_q)
  `RKB_ASSERT(EntryOutOfAfeReset, entry_q |-> !fifo_rpeer_reset)
  `RKB_ASSERT(FifoNeverFull, $past(fifo_wready) |-> fifo_wready, afe_clk_i,
              afe_rst_ni && !fifo_wpeer_reset)
  `RKB_ASSERT(FrameValidDelay, frame_valid_o == $past(entry_q, IngressDepth))
  `RKB_ASSERT(FrameKnown, frame_valid_o |-> !$isunknown(frame_o))

endmodule
