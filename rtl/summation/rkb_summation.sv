`include "rkb_assert.svh"

module rkb_summation
  import rkb_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  cascade_role_e               role_i,
    input  lane_vec_t                   lane_i,
    input  lane_tag_t                   tag_i,
    input  slot_t                       slot_i,
    input  gain_vec_t                   gain_i,
    input  casc_sum_t                   casc_sum_i,
    output casc_sum_t                   casc_sum_o,
    output out_vec_t                    sum_o,
    output slot_t                       slot_o,
    output logic                        cascade_error_o,
    output logic          [ EventW-1:0] cascade_error_event_o,
    output logic          [FiringW-1:0] cascade_error_firing_o,
    output count_t                      count_o,
    output irq_src_t                    irq_o
);

  // at most five slots are in flight from launch to output at the closest spacing
  localparam int unsigned NumContexts = 8;
  localparam int unsigned ContextW = $clog2(NumContexts);
  localparam int unsigned NumGainBanks = 4;
  localparam int unsigned GainBankW = $clog2(NumGainBanks);
  localparam int unsigned TimeW = 7;
  localparam int unsigned MinSlotSpacing = 2 * MinFramePeriod;
  localparam int unsigned SpacingW = $clog2(MinSlotSpacing);

  // pipeline depths
  localparam int unsigned TreeLevels = $clog2(NumLanes) - 1;
  localparam int unsigned TreeLevelsPerStage = 2;
  localparam int unsigned TreeLatency = (TreeLevels + TreeLevelsPerStage - 1) / TreeLevelsPerStage + 1;
  localparam int unsigned TreeW = LaneOutW + LaneW;
  localparam int unsigned RenormLatency = 3;

  // slot ring, written at launch and read at fixed ages
  slot_t                slot_ring_q  [NumContexts];
  logic  [   TimeW-1:0] slot_stamp_q [NumContexts];
  logic  [  ContextW:0] write_ptr_q;
  logic  [  ContextW:0] gain_ptr_q;
  logic  [  ContextW:0] stream_ptr_q;
  logic  [  ContextW:0] out_ptr_q;
  logic  [   TimeW-1:0] now_q;
  logic  [SpacingW-1:0] spacing_q;

  function automatic logic reached(logic [ContextW:0] pointer, logic [ContextW:0] write_pointer,
                                   logic [TimeW-1:0] now, logic [TimeW-1:0] stamp,
                                   logic [TimeW-1:0] age);
    return (pointer != write_pointer) && ((now - stamp) == age);
  endfunction

  logic gain_due;
  logic stream_due;
  logic out_due;

  assign gain_due = reached(
      gain_ptr_q, write_ptr_q, now_q, slot_stamp_q[gain_ptr_q[ContextW-1:0]], TimeW'(GenWordOffset)
  );
  assign stream_due = reached(
      stream_ptr_q,
      write_ptr_q,
      now_q,
      slot_stamp_q[stream_ptr_q[ContextW-1:0]],
      TimeW'(LaneOutOffset - 1)
  );
  assign out_due = reached(
      out_ptr_q,
      write_ptr_q,
      now_q,
      slot_stamp_q[out_ptr_q[ContextW-1:0]],
      TimeW'(SumSlotOffset - 1)
  );

  always_ff @(posedge clk_i) begin
    if (slot_i.valid) begin
      slot_ring_q[write_ptr_q[ContextW-1:0]]  <= slot_i;
      slot_stamp_q[write_ptr_q[ContextW-1:0]] <= now_q;
    end
  end

  // context of the lane stream, of the output and the line gains
  logic      [ContextW-1:0] stream_context_q;
  logic                     stream_known_q;
  logic                     out_bank_q;
  gain_vec_t                gain_bank_q      [NumGainBanks];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q      <= '0;
      gain_ptr_q       <= '0;
      stream_ptr_q     <= '0;
      out_ptr_q        <= '0;
      now_q            <= '0;
      spacing_q        <= SpacingW'(MinSlotSpacing - 1);
      stream_context_q <= '0;
      stream_known_q   <= 1'b0;
      out_bank_q       <= 1'b0;
      slot_o           <= '0;
    end else begin
      now_q <= now_q + 1'b1;
      if (slot_i.valid) begin
        write_ptr_q <= write_ptr_q + 1'b1;
        spacing_q   <= '0;
      end else if (spacing_q != SpacingW'(MinSlotSpacing - 1)) begin
        spacing_q <= spacing_q + 1'b1;
      end
      if (gain_due) gain_ptr_q <= gain_ptr_q + 1'b1;
      if (stream_due) begin
        stream_ptr_q     <= stream_ptr_q + 1'b1;
        stream_context_q <= stream_ptr_q[ContextW-1:0];
        stream_known_q   <= 1'b1;
      end
      if (out_due) begin
        out_ptr_q  <= out_ptr_q + 1'b1;
        out_bank_q <= out_ptr_q[0];
        slot_o     <= slot_ring_q[out_ptr_q[ContextW-1:0]];
      end else begin
        slot_o <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (gain_due) gain_bank_q[gain_ptr_q[GainBankW-1:0]] <= gain_i;
  end

  // adder trees
  logic        [NumLanes-1:0][LaneOutW-1:0] lane_i_part;
  logic        [NumLanes-1:0][LaneOutW-1:0] lane_q_part;
  logic signed [   TreeW-1:0]               tree_i;
  logic signed [   TreeW-1:0]               tree_q;

  for (genvar k = 0; k < NumLanes; k++) begin : g_split
    assign lane_i_part[k] = lane_i[k].i;
    assign lane_q_part[k] = lane_i[k].q;
  end

  rkb_sum_tree #(
      .NumInputs     (NumLanes),
      .InW           (LaneOutW),
      .OutW          (TreeW),
      .LevelsPerStage(TreeLevelsPerStage)
  ) u_tree_i (
      .clk_i(clk_i),
      .in_i (lane_i_part),
      .sum_o(tree_i)
  );

  rkb_sum_tree #(
      .NumInputs     (NumLanes),
      .InW           (LaneOutW),
      .OutW          (TreeW),
      .LevelsPerStage(TreeLevelsPerStage)
  ) u_tree_q (
      .clk_i(clk_i),
      .in_i (lane_q_part),
      .sum_o(tree_q)
  );

  // tag and context alongside the trees
  typedef struct packed {
    logic             valid;
    logic [LineW-1:0] line;
    logic             phase;
    logic             line_last;
  } tree_tag_t;

  tree_tag_t                tree_tag_q    [TreeLatency];
  logic      [ContextW-1:0] tree_context_q[TreeLatency];
  tree_tag_t                tree_tag;
  logic      [ContextW-1:0] tree_context;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int n = 0; n < TreeLatency; n++) begin
        tree_tag_q[n]     <= '0;
        tree_context_q[n] <= '0;
      end
    end else begin
      tree_tag_q[0].valid     <= tag_i.valid && stream_known_q;
      tree_tag_q[0].line      <= tag_i.line;
      tree_tag_q[0].phase     <= tag_i.phase;
      tree_tag_q[0].line_last <= tag_i.line_last;
      tree_context_q[0]       <= stream_context_q;
      for (int n = 1; n < TreeLatency; n++) begin
        tree_tag_q[n]     <= tree_tag_q[n-1];
        tree_context_q[n] <= tree_context_q[n-1];
      end
    end
  end

  assign tree_tag     = tree_tag_q[TreeLatency-1];
  assign tree_context = tree_context_q[TreeLatency-1];

  // frame n = dec x k + dec - 1 completes IQ sample k
  function automatic logic [FrameTagW-1:0] frame_tag(logic [FrameTagW-2:0] sample, logic dec4);
    if (dec4) return {sample[FrameTagW-3:0], 2'b11};
    return {sample, 1'b1};
  endfunction

  // phase accumulation into the line sum, sent to the partner in every role
  casc_sum_t                line_sum_d;
  casc_sum_t                line_sum_q;
  logic      [ContextW-1:0] line_context_q;
  raw_sum_t                 line_acc;
  raw_sum_t                 line_previous;

  assign line_previous = line_sum_q.sum;

  always_comb begin
    line_acc.i = RawSumW'(tree_i);
    line_acc.q = RawSumW'(tree_q);
    if (tree_tag.phase) begin
      line_acc.i = line_previous.i + RawSumW'(tree_i);
      line_acc.q = line_previous.q + RawSumW'(tree_q);
    end

    line_sum_d = line_sum_q;
    line_sum_d.valid = tree_tag.valid && tree_tag.line_last && slot_ring_q[tree_context].valid
                    && slot_ring_q[tree_context].beam;
    if (tree_tag.valid) begin
      line_sum_d.line = tree_tag.line;
      line_sum_d.depth = slot_ring_q[tree_context].depth;
      line_sum_d.event_index = slot_ring_q[tree_context].event_index;
      line_sum_d.firing = slot_ring_q[tree_context].firing;
      line_sum_d.frame_tag = frame_tag(slot_ring_q[tree_context].sample[FrameTagW-2:0],
                                       slot_ring_q[tree_context].dec4);
      line_sum_d.sum = line_acc;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_sum_q     <= '0;
      line_context_q <= '0;
    end else begin
      line_sum_q <= line_sum_d;
      if (tree_tag.valid) line_context_q <= tree_context;
    end
  end

  assign casc_sum_o = line_sum_q;

  // deskew and partner sum
  logic                    deskew_valid;
  logic     [   LineW-1:0] deskew_line;
  logic     [ContextW-1:0] deskew_context;
  raw_sum_t                deskew_sum;
  logic                    cascade_error;

  rkb_sum_deskew #(
      .ContextW(ContextW)
  ) u_deskew (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .primary_i     (role_i == RolePrimary),
      .own_i         (line_sum_q),
      .own_context_i (line_context_q),
      .partner_i     (casc_sum_i),
      .valid_o       (deskew_valid),
      .line_o        (deskew_line),
      .context_o     (deskew_context),
      .sum_o         (deskew_sum),
      .error_o       (cascade_error),
      .error_event_o (cascade_error_event_o),
      .error_firing_o(cascade_error_firing_o)
  );

  // renormalization, rounding and the output vector, which follows the slot
  // word by one cycle so that the compounding buffer can read ahead
  out_vec_t renorm_out;
  logic     renorm_saturated;
  logic     data_valid_q;
  logic     data_beam_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_valid_q <= 1'b0;
      data_beam_q  <= 1'b0;
    end else begin
      data_valid_q <= slot_o.valid;
      data_beam_q  <= slot_o.valid && slot_o.beam;
    end
  end

  rkb_sum_renorm u_renorm (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (deskew_valid),
      .line_i      (deskew_line),
      .bank_i      (deskew_context[0]),
      .sum_i       (deskew_sum),
      .gain_i      (gain_bank_q[deskew_context[GainBankW-1:0]][deskew_line]),
      .shift_i     (slot_ring_q[deskew_context].shift),
      .clear_i     (data_valid_q),
      .clear_bank_i(out_bank_q),
      .read_bank_i (out_bank_q),
      .out_o       (renorm_out),
      .saturated_o (renorm_saturated)
  );

  assign sum_o = data_beam_q ? renorm_out : '0;

  // cascade errors are counted by the sequencer, once per aborted firing
  assign cascade_error_o = cascade_error;

  always_comb begin
    count_o            = '0;
    count_o.saturation = renorm_saturated;
    irq_o              = '0;
  end

  `RKB_ASSERT_INIT(LineSumAtOffset, LaneOutOffset + TreeLatency + 1 == LineSumOffset)
  `RKB_ASSERT_INIT(
      LastLineAtOutput,
      LineSumOffset + SlotLanesDec4 - 1 + DeskewCycles + 1 + RenormLatency == SumOutOffset)
  `RKB_ASSERT_INIT(StampsCoverOutput, SumOutOffset < (1 << TimeW))
  `RKB_ASSERT_INIT(PartnerWindow, DeskewCycles == CascadeSumWindow + 1)
  `RKB_ASSERT(SlotSpacing, slot_i.valid |-> spacing_q == SpacingW'(MinSlotSpacing - 1))
  `RKB_ASSERT(RingNoOverflow,
              slot_i.valid |-> (write_ptr_q - out_ptr_q) < (ContextW + 1)'(NumContexts))
  `RKB_ASSERT(
      TagFollowsSlot,
      tag_i.valid |-> stream_known_q && (now_q - slot_stamp_q[stream_context_q]) == TimeW'(LaneOutOffset) + TimeW'(tag_i.cycle))
  `RKB_ASSERT_KNOWN(SlotValidKnown, slot_o.valid)
  `RKB_ASSERT_KNOWN(CascValidKnown, casc_sum_o.valid)

endmodule
