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
  localparam int unsigned Slots = ChPerAfeLane;
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned DiffW = AdcW + 1;
  localparam int unsigned ProductW = DiffW + GainW + 1;
  localparam int unsigned ScaledW = ProductW - GainFrac;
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

  logic                          fifo_wrun;
  logic                          fifo_wready;
  logic                          fifo_rvalid;
  afe_frame_t                    fifo_rdata;
  logic                          unused_wpeer_reset;
  logic                          afe_reset;
  logic                          entry_q;
  afe_frame_t                    raw_q;
  logic       [        GapW-1:0] gap_q;
  logic                          seen_q;
  adc_t       [ NumChannels-1:0] offset;
  gain_t      [ NumChannels-1:0] gain;
  logic       [IngressDepth-1:0] valid_q;
  diff_t      [ NumChannels-1:0] diff_q;
  logic                          run_q;
  logic       [       SlotW-1:0] slot_q;
  logic                          scale_q;
  logic       [       SlotW-1:0] scale_slot_q;
  product_t   [ NumAfeLanes-1:0] product_q;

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
      .wrun_o       (fifo_wrun),
      .wvalid_i     (afe_valid_i),
      .wready_o     (fifo_wready),
      .wdata_i      (afe_data_i),
      .rclk_i       (clk_i),
      .rrst_ni      (rst_ni),
      .rvalid_o     (fifo_rvalid),
      .rready_i     (1'b1),
      .rdata_o      (fifo_rdata),
      .wpeer_reset_o(unused_wpeer_reset),
      .rpeer_reset_o(afe_reset)
  );

  assign afe_in_reset_o = afe_reset;

  // frame entry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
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
    end else if (afe_reset) begin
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

  // offset
  for (genvar c = 0; c < NumChannels; c++) begin : gen_offset
    always_ff @(posedge clk_i) begin
      if (fifo_rvalid) begin
        diff_q[c] <= DiffW'(fifo_rdata[c]) - DiffW'(offset[c]);
      end
    end
  end

  // output valid at E + IngressDepth
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[IngressDepth-2:0], entry_q};
    end
  end

  assign frame_valid_o = valid_q[IngressDepth-1];

  // gain slots
  // Channel 8k + j of every lane is scaled in cycle E + 1 + j and is on frame_o
  // from E + 3 + j until slot j of the next frame. An entry restarts the slots,
  // and the slot in the entry cycle is not written because diff_q already holds
  // the new frame there.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q        <= 1'b0;
      slot_q       <= '0;
      scale_q      <= 1'b0;
      scale_slot_q <= '0;
    end else begin
      if (entry_q) begin
        run_q  <= 1'b1;
        slot_q <= '0;
      end else if (run_q) begin
        run_q  <= (slot_q != SlotW'(Slots - 1));
        slot_q <= slot_q + SlotW'(1);
      end
      scale_q      <= run_q && !entry_q;
      scale_slot_q <= slot_q;
    end
  end

  for (genvar k = 0; k < NumAfeLanes; k++) begin : gen_scale
    diff_t               lane_diff;
    gain_t               lane_gain;
    sample_t [Slots-1:0] words_q;

    assign lane_diff = diff_q[k*Slots+int'(slot_q)];
    assign lane_gain = gain[k*Slots+int'(slot_q)];

    always_ff @(posedge clk_i) begin
      if (run_q) begin
        product_q[k] <= ProductW'(lane_diff) * $signed({1'b0, lane_gain});
      end
    end

    always_ff @(posedge clk_i) begin
      if (scale_q) begin
        words_q[scale_slot_q] <= saturate(product_q[k]);
      end
    end

    assign frame_o[k*Slots+:Slots] = words_q;
  end

  // test pattern checker
  rkb_pattern_check u_pattern_check (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .mode_i   (test_pattern_i),
      .restart_i(afe_reset),
      .entry_i  (entry_q),
      .sample_i (raw_q),
      .errors_o (pattern_errors_o)
  );

  // checks
  `RKB_ASSERT(EntryPulse, entry_q |=> !entry_q)
  `RKB_ASSERT(EntryOutOfAfeReset, entry_q |-> !$past(afe_reset))
  // A core reset between two afe_clk_i edges reaches the write side only
  // through its run state, which stays low until its own synchronizer releases.
  `RKB_ASSERT(FifoNeverFull, $past(fifo_wready) |-> fifo_wready, afe_clk_i, fifo_wrun)
  // The delay is checked forward from the entry, so that a core reset inside it
  // cancels the check even where the reset holds fewer edges than the delay.
  `RKB_ASSERT(FrameValidDelay, entry_q |-> ##IngressDepth frame_valid_o)
  `RKB_ASSERT(FrameValidFromEntry, frame_valid_o |-> $past(entry_q, IngressDepth))
  `RKB_ASSERT(FrameKnown, scale_q |-> !$isunknown(product_q))
  `RKB_ASSERT(SlotsFromEntry, entry_q |=> run_q && slot_q == '0 && !scale_q)
  `RKB_ASSERT(SlotZeroWithValid, scale_q && scale_slot_q == '0 |=> frame_valid_o)

endmodule
