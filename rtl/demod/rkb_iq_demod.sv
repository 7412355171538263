`include "rkb_assert.svh"

module rkb_iq_demod
  import rkb_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        frame_valid_i,
    input  frame_t                      frame_i,
    input  rx_tag_t                     tag_i,
    input  logic       [      NcoW-1:0] nco_increment_i,
    input  table_req_t                  table_req_i,
    output table_rsp_t                  table_rsp_o,
    output logic                        iq_valid_o,
    output iq_frame_t                   iq_o,
    output logic       [SampleIdxW-1:0] iq_index_o
);

  localparam int unsigned Slots = ChPerAfeLane;
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned DecPhaseW = 2;
  localparam int unsigned CtrlStages = 6;
  localparam int unsigned IndexLsb = NcoW - RotIdxW;
  localparam int unsigned QuarterW = RotIdxW - 2;
  localparam int unsigned GapW = 4;

  localparam logic [NcoW-1:0] NcoHalfStep = NcoW'(1) << (IndexLsb - 1);

  typedef struct packed {
    logic                  valid;
    logic                  first;
    logic                  last;
    logic [SlotW-1:0]      slot;
    logic                  clear;
    logic                  shift;
    logic                  dec4;
    logic [DecPhaseW-1:0]  phase;
    logic                  iq_done;
    logic [SampleIdxW-1:0] iq_index;
  } slot_ctrl_t;

  logic        [Fir2Taps+Fir4Taps-1:0][CoefW-1:0] fir_coef;
  logic        [             NcoW-1:0]            nco_q;
  logic        [             NcoW-1:0]            nco_now;
  logic        [        DecPhaseW-1:0]            dec_phase_q;
  logic        [        DecPhaseW-1:0]            phase_now;
  logic        [        DecPhaseW-1:0]            phase_last;
  logic                                           shift_now;
  logic        [         QuarterW-1:0]            quarter_index;
  logic        [                  1:0]            quadrant_q;
  logic signed [            TrigW-1:0]            quarter_cos_q;
  logic signed [            TrigW-1:0]            quarter_sin_q;
  slot_ctrl_t                                     frame_ctrl_q;
  logic                                           start_q;
  logic                                           run_q;
  logic        [            SlotW-1:0]            slot_q;
  logic        [            SlotW-1:0]            select_d;
  logic        [            SlotW-1:0]            select_q;
  slot_ctrl_t  [       CtrlStages-1:0]            ctrl;
  logic signed [            TrigW-1:0]            cos_q;
  logic signed [            TrigW-1:0]            sin_q;
  trig_t                                          folded;
  logic        [            Slots-1:0][CoefW-1:0] coef_q;
  logic        [            Slots-1:0]            row_read;
  logic        [            Slots-1:0]            row_write;
  logic                                           row_shift;
  logic        [            Slots-1:0]            collect_write;
  iq_frame_t                                      collect;
  logic                                           iq_valid_q;
  iq_frame_t                                      iq_q;
  logic        [       SampleIdxW-1:0]            iq_index_q;
  logic                                           synced_q;
  logic        [             GapW-1:0]            gap_q;

  // FIR table
  rkb_demod_fir_table u_fir_table (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .table_req_i(table_req_i),
      .table_rsp_o(table_rsp_o),
      .coef_o     (fir_coef)
  );

  // NCO and decimation phase, both restart at sample 0
  // The NCO runs half a table step ahead of the phase, so that its top bits are
  // the rounded table index and the quarter table is read in the frame cycle.
  assign nco_now = tag_i.sample0 ? NcoHalfStep : nco_q;
  assign phase_now = tag_i.sample0 ? '0 : dec_phase_q;
  assign phase_last = tag_i.dec4 ? DecPhaseW'(3) : DecPhaseW'(1);
  assign shift_now = (phase_now == phase_last);
  assign quarter_index = nco_now[NcoW-3:IndexLsb];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q      <= 1'b0;
      nco_q        <= NcoHalfStep;
      dec_phase_q  <= '0;
      frame_ctrl_q <= '0;
    end else begin
      start_q <= frame_valid_i;
      if (frame_valid_i) begin
        nco_q                 <= nco_now + nco_increment_i;
        dec_phase_q           <= shift_now ? '0 : phase_now + DecPhaseW'(1);
        frame_ctrl_q          <= '0;
        frame_ctrl_q.clear    <= tag_i.sample0;
        frame_ctrl_q.shift    <= shift_now;
        frame_ctrl_q.dec4     <= tag_i.dec4;
        frame_ctrl_q.phase    <= phase_now;
        frame_ctrl_q.iq_done  <= tag_i.iq_done;
        frame_ctrl_q.iq_index <= tag_i.iq_index;
      end
    end
  end

  // quarter-wave cos and sin, folded into the quadrant a cycle later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quadrant_q    <= '0;
      quarter_cos_q <= '0;
      quarter_sin_q <= '0;
    end else if (frame_valid_i) begin
      quadrant_q    <= nco_now[NcoW-1:NcoW-2];
      quarter_cos_q <= rkb_tables_pkg::RotCosQuarter[quarter_index];
      quarter_sin_q <= rkb_tables_pkg::RotSinQuarter[quarter_index];
    end
  end

  assign folded = fold_quadrant(quadrant_q, quarter_cos_q, quarter_sin_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cos_q <= '0;
      sin_q <= '0;
    end else if (start_q) begin
      cos_q <= folded.cos;
      sin_q <= folded.sin;
    end
  end

  // channel slots, one per cycle for the eight channels of every lane
  // A frame closer than the frame period is a frame-rate error. It drops the
  // slots of the previous frame that have not reached the mixer, so that the
  // new frame is demodulated whole and later frames keep their timing.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q  <= 1'b0;
      slot_q <= '0;
    end else if (frame_valid_i) begin
      run_q <= 1'b0;
    end else if (start_q) begin
      run_q  <= 1'b1;
      slot_q <= '0;
    end else if (run_q) begin
      run_q  <= (slot_q != SlotW'(Slots - 1));
      slot_q <= slot_q + SlotW'(1);
    end
  end

  // The ingress puts slot j out j cycles after frame_valid_i, so each lane
  // fetches the channel of a slot one cycle ahead of the mixer. The lanes
  // take the next select and register it themselves, because the select
  // drives a wide multiplexer in every lane.
  assign select_d = frame_valid_i ? '0 : select_q + SlotW'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_q <= '0;
    end else begin
      select_q <= select_d;
    end
  end

  always_comb begin
    ctrl[0]       = frame_ctrl_q;
    ctrl[0].valid = run_q;
    ctrl[0].first = (slot_q == '0);
    ctrl[0].last  = (slot_q == SlotW'(Slots - 1));
    ctrl[0].slot  = slot_q;
  end

  for (genvar s = 1; s < CtrlStages; s++) begin : gen_ctrl
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ctrl[s] <= '0;
      end else begin
        ctrl[s] <= ctrl[s-1];
      end
    end
  end

  // coefficients of the eight accumulator slots for this frame's phase
  // They are chosen a cycle early and registered again in every lane, so that
  // no register drives the multipliers of all sixteen lanes.
  for (genvar j = 0; j < Slots; j++) begin : gen_coef
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        coef_q[j] <= '0;
      end else if (ctrl[0].valid && ctrl[0].first) begin
        if (ctrl[0].dec4) begin
          coef_q[j] <= fir_coef[Fir2Taps+4*j+3-int'(ctrl[0].phase)];
        end else begin
          coef_q[j] <= fir_coef[2*j+1-int'(ctrl[0].phase[0])];
        end
      end
    end
  end

  // accumulator row and output slot of the channel, a cycle ahead of use
  always_comb begin
    row_write     = '0;
    collect_write = '0;
    if (ctrl[2].valid) begin
      row_write[ctrl[2].slot] = 1'b1;
    end
    if (ctrl[3].valid) begin
      collect_write[ctrl[3].slot] = 1'b1;
    end
    row_read  = ctrl[2].clear ? '0 : row_write;
    row_shift = ctrl[2].valid && ctrl[2].shift;
  end

  // lanes
  for (genvar k = 0; k < NumAfeLanes; k++) begin : gen_lane
    rkb_demod_lane u_lane (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .samples_i      (frame_i[k*Slots+:Slots]),
        .select_i       (select_d),
        .cos_i          (cos_q),
        .sin_i          (sin_q),
        .coef_i         (coef_q),
        .row_read_i     (row_read),
        .row_write_i    (row_write),
        .row_shift_i    (row_shift),
        .collect_write_i(collect_write),
        .iq_o           (collect[k*Slots+:Slots])
    );
  end

  // output, held until the next completed sample
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iq_valid_q <= 1'b0;
      iq_index_q <= '0;
    end else begin
      iq_valid_q <= ctrl[5].valid && ctrl[5].last && ctrl[5].iq_done;
      if (ctrl[5].valid && ctrl[5].last && ctrl[5].iq_done) begin
        iq_index_q <= ctrl[5].iq_index;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iq_q <= '0;
    end else if (ctrl[5].valid && ctrl[5].last && ctrl[5].iq_done) begin
      iq_q <= collect;
    end
  end

  assign iq_valid_o = iq_valid_q;
  assign iq_o = iq_q;
  assign iq_index_o = iq_index_q;

  // input spacing and phase bookkeeping for the checks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      synced_q <= 1'b0;
      gap_q    <= '1;
    end else begin
      if (frame_valid_i && tag_i.sample0) begin
        synced_q <= 1'b1;
      end
      if (frame_valid_i) begin
        gap_q <= GapW'(1);
      end else if (gap_q != '1) begin
        gap_q <= gap_q + GapW'(1);
      end
    end
  end

  // checks
  `RKB_ASSERT(DemodSpacedFrameWhole,
              frame_valid_i && gap_q >= GapW'(MinFramePeriod) |-> !run_q || ctrl[0].last)
  `RKB_ASSERT(DemodCloseFrameCuts,
              frame_valid_i && gap_q < GapW'(MinFramePeriod) |-> run_q || start_q)
  `RKB_ASSERT(DemodIqDoneAtGroupEnd,
              frame_valid_i && tag_i.iq_done && (synced_q || tag_i.sample0) |-> shift_now)
  `RKB_ASSERT(DemodSlotsDone, start_q |-> !run_q)
  `RKB_ASSERT(DemodFetchAhead, ctrl[0].valid |-> $past(select_q) == ctrl[0].slot)
  `RKB_ASSERT_INIT(DemodQuarterTableSize, $size(rkb_tables_pkg::RotCosQuarter) == 2 ** QuarterW)
  `RKB_ASSERT_KNOWN(DemodValidKnown, iq_valid_o)
  `RKB_ASSERT(DemodIndexKnown, iq_valid_o |-> !$isunknown(iq_index_o))

endmodule
