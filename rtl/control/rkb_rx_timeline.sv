`include "rkb_assert.svh"

module rkb_rx_timeline
  import rkb_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  cascade_role_e                 role_i,
    input  logic                          fire_i,
    input  event_t                        event_i,
    input  logic                          first_pulse_i,
    input  logic                          frame_entry_i,
    input  logic                          afe_in_reset_i,
    input  logic                          frame_rate_error_i,
    input  logic                          cascade_error_i,
    input  casc_mark_t                    partner_mark_i,
    output logic                          mark_window_o,
    output logic          [FrameTagW-1:0] mark_tag_o,
    output rx_tag_t                       rx_tag_o,
    output slot_t                         slot_o,
    output logic signed   [      TcW-1:0] tc_o,
    output logic                          tc_valid_o,
    output logic                          abort_o,
    output logic                          sample0_o,
    output logic                          close_o,
    output logic                          open_o,
    output logic                          busy_o,
    output logic                          busy_next_o,
    output logic          [   EventW-1:0] event_index_o,
    output logic          [  FiringW-1:0] firing_o,
    output logic                          afe_error_o,
    output logic                          cascade_error_o,
    output logic                          event_done_o
);

  localparam int unsigned PulseCountW = $clog2(TrigToFirstPulse + 1) + 1;
  localparam int unsigned PulseCountMax = (1 << PulseCountW) - 1;
  localparam int unsigned SecondaryOpen = TrigToFirstPulse - CascadePairWindow;
  localparam int unsigned FrameGapLimit = MaxFramePeriod + 1;
  localparam int unsigned GapW = $clog2(FrameGapLimit + 1);
  localparam int unsigned DrainW = $clog2(CompoundOutOffset);
  localparam int unsigned IndexW = SampleIdxW + 1;
  localparam int unsigned AgeW = $clog2(CascadeSkewLimit + 1);
  localparam int TcMin = 1 - int'(CrossingLatency);
  localparam int TcMax = int'(MaxFramePeriod) - int'(CrossingLatency);

  typedef enum logic [1:0] {
    PhaseIdle,
    PhaseWait,
    PhaseOpen,
    PhaseDrain
  } phase_e;

  // slot pipeline stage between the frame entry and the launch at E + 3
  typedef struct packed {
    logic                 entry;
    logic                 in_window;
    logic                 sample0;
    logic [FrameTagW-1:0] tag;
    logic                 iq_done;
    logic [IndexW-1:0]    index;
    logic                 beam;
    logic                 first;
    logic                 last;
    logic [DepthW-1:0]    depth;
  } stage_t;

  logic cascade;
  logic secondary;

  assign cascade   = (role_i == RolePrimary) || (role_i == RoleSecondary);
  assign secondary = (role_i == RoleSecondary);

  phase_e                      phase_q;
  logic      [PulseCountW-1:0] pulse_count_q;
  logic      [       GapW-1:0] gap_q;
  logic                        started_q;
  logic                        moved_q;
  logic                        final_q;
  logic                        aborted_q;
  logic      [            1:0] decim_phase_q;
  logic      [     IndexW-1:0] index_q;
  logic      [  FrameTagW-1:0] frame_q;
  logic      [     DrainW-1:0] drain_q;
  logic                        afe_reset_last_q;

  // firing fields, taken at fire
  logic      [     EventW-1:0] event_index_q;
  logic      [    FiringW-1:0] firing_q;
  logic      [ LineCountW-1:0] lines_q;
  logic                        ch128_q;
  logic                        dec4_q;
  compound_e                   compound_q;
  logic                        rtb_q;
  logic      [      LineW-1:0] slot_base_q;
  logic      [  LineStepW-1:0] line_step_q;
  logic      [     ShiftW-1:0] shift_q;
  logic      [ SampleIdxW-1:0] first_sample_q;
  logic      [DepthCountW-1:0] depth_count_q;
  logic      [     IndexW-1:0] last_index_q;

  stage_t                      entry_stage_q;
  stage_t                      launch_stage_q;
  logic                        close_q;
  logic                        abort_q;
  logic                        abort_open_q;

  // time zero, the secondary opens CascadePairWindow cycles early
  logic                        at_first_pulse;
  logic                        at_open;

  assign at_first_pulse = (pulse_count_q == PulseCountW'(TrigToFirstPulse));
  assign at_open = (phase_q == PhaseWait)
                && (pulse_count_q == PulseCountW'(secondary ? SecondaryOpen : TrigToFirstPulse));

  // frame pairing with the partner, declared here for the error terms and the
  // launch
  logic   marker_error;
  logic   restart;
  logic   paired;
  stage_t own;

  // receive window errors
  logic   live;
  logic   gap_error;
  logic   afe_reset_error;
  logic   cascade_fault;
  logic   abort_now;

  assign live = (phase_q != PhaseIdle) && !aborted_q;
  assign gap_error = (phase_q == PhaseOpen) && !final_q && (gap_q == GapW'(FrameGapLimit));
  assign afe_reset_error = (phase_q == PhaseOpen) && afe_in_reset_i && !afe_reset_last_q;
  assign cascade_fault = cascade_error_i || marker_error;
  assign abort_now       = live && (gap_error || afe_reset_error || cascade_fault
                         || ((phase_q == PhaseOpen) && frame_rate_error_i));

  // frame entry
  logic                 in_window;
  logic [          1:0] decim_phase;
  logic [   IndexW-1:0] index;
  logic [FrameTagW-1:0] frame_tag;
  logic                 iq_done;
  logic                 decim_last;

  assign in_window   = frame_entry_i && (phase_q == PhaseOpen) && !final_q && !abort_now;
  assign decim_phase = started_q ? decim_phase_q : '0;
  assign index       = started_q ? index_q : '0;
  assign frame_tag   = started_q ? frame_q : '0;
  assign decim_last  = dec4_q ? (decim_phase == 2'd3) : (decim_phase == 2'd1);
  assign iq_done     = in_window && decim_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q          <= PhaseIdle;
      pulse_count_q    <= '0;
      gap_q            <= '0;
      started_q        <= 1'b0;
      moved_q          <= 1'b0;
      final_q          <= 1'b0;
      aborted_q        <= 1'b0;
      decim_phase_q    <= '0;
      index_q          <= '0;
      frame_q          <= '0;
      drain_q          <= '0;
      afe_reset_last_q <= 1'b0;
      tc_o             <= '0;
      tc_valid_o       <= 1'b0;
    end else begin
      afe_reset_last_q <= afe_in_reset_i;
      tc_valid_o       <= 1'b0;

      if (pulse_count_q != PulseCountW'(PulseCountMax)) begin
        pulse_count_q <= pulse_count_q + 1'b1;
      end

      if ((gap_q != GapW'(FrameGapLimit)) && (phase_q == PhaseOpen)) begin
        gap_q <= gap_q + 1'b1;
      end
      if (at_first_pulse && (phase_q inside {PhaseWait, PhaseOpen})) begin
        gap_q <= GapW'(1);
      end

      if (drain_q != '0) begin
        drain_q <= drain_q - 1'b1;
      end

      // tc is E - T - CrossingLatency, with E - T read off the count from fire
      if (in_window) begin
        gap_q     <= GapW'(1);
        started_q <= 1'b1;
        frame_q   <= frame_tag + 1'b1;
        if (!started_q) begin
          tc_o       <= TcW'(pulse_count_q) - TcW'(TrigToFirstPulse + CrossingLatency);
          tc_valid_o <= 1'b1;
        end
        if (decim_last) begin
          decim_phase_q <= '0;
          index_q       <= index + 1'b1;
          final_q       <= (index == last_index_q);
        end else begin
          decim_phase_q <= decim_phase + 1'b1;
          index_q       <= index;
        end
      end

      // the secondary's first frame did not pair, its next frame is frame 0
      if (restart) begin
        started_q <= 1'b0;
        moved_q   <= 1'b1;
      end

      // The drain count restarts with every launched slot, so an abort drains
      // from the last slot that actually left.
      if (paired && own.iq_done) begin
        drain_q <= DrainW'(CompoundOutOffset - 1);
      end

      unique case (phase_q)
        PhaseIdle: ;
        PhaseWait: begin
          if (abort_now) begin
            phase_q <= PhaseDrain;
          end else if (at_open) begin
            phase_q <= PhaseOpen;
            gap_q   <= GapW'(1);
          end
        end
        PhaseOpen: begin
          if (abort_now || close_o) begin
            phase_q <= PhaseDrain;
          end
        end
        PhaseDrain: begin
          if (drain_q == '0) begin
            phase_q <= PhaseIdle;
          end
        end
        default:   phase_q <= PhaseIdle;
      endcase

      if (abort_now) begin
        aborted_q <= 1'b1;
      end

      if (fire_i) begin
        phase_q       <= PhaseWait;
        pulse_count_q <= PulseCountW'(1);
        started_q     <= 1'b0;
        moved_q       <= 1'b0;
        final_q       <= 1'b0;
        aborted_q     <= 1'b0;
        drain_q       <= '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_index_q  <= '0;
      firing_q       <= '0;
      lines_q        <= '0;
      ch128_q        <= 1'b0;
      dec4_q         <= 1'b0;
      compound_q     <= CompoundNone;
      rtb_q          <= 1'b0;
      slot_base_q    <= '0;
      line_step_q    <= '0;
      shift_q        <= '0;
      first_sample_q <= '0;
      depth_count_q  <= '0;
      last_index_q   <= '0;
    end else begin
      if (fire_i) begin
        event_index_q  <= event_i.event_index;
        firing_q       <= event_i.firing;
        lines_q        <= event_i.entry.ctrl.lines;
        ch128_q        <= event_i.entry.ctrl.ch128;
        dec4_q         <= event_i.entry.ctrl.dec4;
        compound_q     <= event_i.entry.ctrl.compound;
        rtb_q          <= event_i.entry.ctrl.rtb;
        slot_base_q    <= event_i.entry.line_base[LineW-1:0];
        line_step_q    <= event_i.entry.line_step;
        shift_q        <= event_i.entry.ctrl.shift;
        first_sample_q <= event_i.entry.first_sample;
        depth_count_q  <= event_i.entry.depth_count;
      end
      last_index_q <= IndexW'(first_sample_q) + IndexW'(depth_count_q) - 1'b1;
    end
  end

  // slot pipeline from the entry to the pairing stage at E + 2
  stage_t entry_stage;
  stage_t beam_stage;

  always_comb begin
    entry_stage           = '0;
    entry_stage.entry     = frame_entry_i;
    entry_stage.in_window = in_window;
    entry_stage.sample0   = in_window && !started_q;
    entry_stage.tag       = frame_tag;
    entry_stage.iq_done   = iq_done;
    entry_stage.index     = index;
  end

  always_comb begin
    beam_stage = entry_stage_q;
    beam_stage.beam  = (entry_stage_q.index >= IndexW'(first_sample_q))
                    && (entry_stage_q.index <= last_index_q);
    beam_stage.first = entry_stage_q.index == IndexW'(first_sample_q);
    beam_stage.last = entry_stage_q.index == last_index_q;
    beam_stage.depth = DepthW'(entry_stage_q.index - IndexW'(first_sample_q));
    if (abort_now) begin
      beam_stage.in_window = 1'b0;
      beam_stage.sample0   = 1'b0;
      beam_stage.iq_done   = 1'b0;
    end
  end

  // Frame pairing. Own frame n reaches the pairing stage at E_n + 2 and the
  // partner's marker of frame n leaves the receive register at P_n + 2, so the
  // launch one cycle after the later of the two is at max(E_n, P_n) + 3. A
  // marker more than CascadeSkewLimit cycles ahead of its frame has aged out,
  // and a frame whose marker has not come CascadeSkewLimit cycles after it is
  // a cascade error. The secondary's provisional frame 0 pairs within
  // CascadePairWindow cycles or is given up without an error.
  stage_t                 own_q;
  logic                   own_valid_q;
  logic   [     AgeW-1:0] own_age_q;
  logic                   partner_valid_q;
  logic   [FrameTagW-1:0] partner_tag_q;
  logic   [     AgeW-1:0] partner_age_q;

  // a provisional frame 0 of the secondary pairs within CascadePairWindow cycles
  function automatic logic [AgeW-1:0] pair_age_limit(logic provisional_frame);
    return provisional_frame ? AgeW'(CascadePairWindow) : AgeW'(CascadeSkewLimit);
  endfunction

  logic            partner_marker;
  logic            own_new;
  logic            own_waits;
  logic            provisional;
  logic [AgeW-1:0] age_limit;
  logic            pair_pending;
  logic            pair_arriving;
  logic            wait_provisional;
  logic [AgeW-1:0] wait_limit;
  logic            wait_answered;
  logic            own_expires;

  assign partner_marker = cascade && partner_mark_i.frame && partner_mark_i.window
                       && live && (phase_q inside {PhaseWait, PhaseOpen});
  assign own_new = launch_stage_q.in_window && !abort_now;
  assign own_waits = own_valid_q && !abort_now;
  assign own = own_new ? launch_stage_q : own_q;
  assign provisional = secondary && own.sample0 && !moved_q;
  assign age_limit = pair_age_limit(provisional);
  assign pair_pending   = own_new && partner_valid_q && (partner_tag_q == own.tag)
                       && (partner_age_q <= age_limit);
  assign pair_arriving  = (own_new || own_waits) && partner_marker
                       && (partner_mark_i.frame_tag == own.tag);
  assign paired = !cascade ? own_new : (pair_pending || pair_arriving);

  // the expiry of a waiting frame feeds the abort, so it reads only registers
  assign wait_provisional = secondary && own_q.sample0 && !moved_q;
  assign wait_answered = partner_marker && (partner_mark_i.frame_tag == own_q.tag);
  assign wait_limit = pair_age_limit(wait_provisional);
  assign own_expires = own_valid_q && !wait_answered && (own_age_q == wait_limit);
  assign marker_error = own_expires && !wait_provisional;
  assign restart = own_expires && wait_provisional;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_q           <= '0;
      own_valid_q     <= 1'b0;
      own_age_q       <= '0;
      partner_valid_q <= 1'b0;
      partner_tag_q   <= '0;
      partner_age_q   <= '0;
    end else begin
      if (paired || own_expires || abort_now) begin
        own_valid_q <= 1'b0;
      end else if (own_new) begin
        own_q       <= launch_stage_q;
        own_valid_q <= 1'b1;
        own_age_q   <= AgeW'(1);
      end else if (own_valid_q) begin
        own_age_q <= own_age_q + 1'b1;
      end

      // a newer marker replaces an older one that found no frame
      if (partner_marker && !pair_arriving) begin
        partner_valid_q <= 1'b1;
        partner_tag_q   <= partner_mark_i.frame_tag;
        partner_age_q   <= AgeW'(1);
      end else if (pair_pending || abort_now || fire_i
                   || (partner_age_q == AgeW'(CascadeSkewLimit))) begin
        partner_valid_q <= 1'b0;
      end else if (partner_valid_q) begin
        partner_age_q <= partner_age_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_stage_q  <= '0;
      launch_stage_q <= '0;
      rx_tag_o       <= '0;
      slot_o         <= '0;
      close_q        <= 1'b0;
      abort_q        <= 1'b0;
      abort_open_q   <= 1'b0;
    end else begin
      entry_stage_q  <= entry_stage;
      launch_stage_q <= beam_stage;
      close_q        <= 1'b0;
      abort_q        <= abort_now;
      abort_open_q   <= abort_now && (phase_q == PhaseOpen);

      // the demodulator follows this chip's own frames in every role
      if (launch_stage_q.entry) begin
        rx_tag_o.sample0  <= launch_stage_q.sample0 && !abort_now;
        rx_tag_o.dec4     <= dec4_q;
        rx_tag_o.iq_done  <= launch_stage_q.iq_done && !abort_now;
        rx_tag_o.iq_index <= launch_stage_q.index[SampleIdxW-1:0];
      end else begin
        rx_tag_o.sample0 <= 1'b0;
        rx_tag_o.iq_done <= 1'b0;
      end

      slot_o <= '0;
      if (paired && own.iq_done) begin
        slot_o.valid       <= 1'b1;
        slot_o.beam        <= own.beam;
        slot_o.first       <= own.beam && own.first;
        slot_o.last        <= own.beam && own.last;
        slot_o.sample      <= own.index[SampleIdxW-1:0];
        slot_o.depth       <= own.beam ? own.depth : '0;
        slot_o.event_index <= event_index_q;
        slot_o.firing      <= firing_q;
        slot_o.lines       <= lines_q;
        slot_o.ch128       <= ch128_q;
        slot_o.dec4        <= dec4_q;
        slot_o.compound    <= compound_q;
        slot_o.rtb         <= rtb_q;
        slot_o.slot_base   <= slot_base_q;
        slot_o.line_step   <= line_step_q;
        slot_o.shift       <= shift_q;
        close_q            <= own.beam && own.last;
      end
    end
  end

  // event done once the last slot has left the compounding stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_done_o <= 1'b0;
    end else begin
      event_done_o <= (phase_q == PhaseDrain) && (drain_q == '0) && !aborted_q;
    end
  end

  assign abort_o = abort_q;
  assign close_o = close_q || abort_open_q;
  assign sample0_o = entry_stage.sample0;
  assign open_o = (phase_q == PhaseWait) || (phase_q == PhaseOpen);
  assign busy_o = (phase_q != PhaseIdle);
  assign busy_next_o     = fire_i || ((phase_q != PhaseIdle)
                                   && !((phase_q == PhaseDrain) && (drain_q == '0)));
  assign event_index_o = event_index_q;
  assign firing_o = firing_q;
  assign afe_error_o = live && (gap_error || afe_reset_error);
  assign cascade_error_o = live && cascade_fault;
  assign mark_window_o = in_window;
  assign mark_tag_o = frame_tag;

  logic unused_event;
  assign unused_event = ^{event_i.last_in_frame, event_i.entry.line_base[ImageLineW-1:LineW],
                          own.entry, own.in_window, partner_mark_i.start, partner_mark_i.commit,
                          partner_mark_i.abort, partner_mark_i.event_index, partner_mark_i.firing};

  `RKB_ASSERT(FirstPulseOnTime, first_pulse_i |-> at_first_pulse)
  `RKB_ASSERT(FireWhenIdle, fire_i |-> (phase_q == PhaseIdle))
  `RKB_ASSERT(DepthCountInRange,
              fire_i |-> ((event_i.entry.depth_count != '0)
                          && (event_i.entry.depth_count <= DepthCountW'(MaxDepths))))
  `RKB_ASSERT(SlotOnlyInWindow, slot_o.valid |-> (phase_q == PhaseOpen))
  `RKB_ASSERT(SlotLineFieldsOnlyWithRtb,
              (slot_o.valid && !slot_o.rtb) |-> ({slot_o.slot_base, slot_o.line_step} == '0))
  `RKB_ASSERT(OneFrameWaits, own_new |-> !own_valid_q || paired || own_expires)
  `RKB_ASSERT(SingleLaunchAtStage, (role_i == RoleSingle) |-> !own_valid_q)
  `RKB_ASSERT(TcInRange,
              (tc_valid_o && !cascade) |-> ((int'(tc_o) >= TcMin) && (int'(tc_o) <= TcMax)))
  `RKB_ASSERT(LaunchWaitBounded, (paired && !own_new) |-> (own_age_q <= AgeW'(CascadeSkewLimit)))

  // a skew of half a frame or more could pair sample 0 with either neighbour
  `RKB_ASSERT_INIT(SkewBelowHalfFrame, 2 * CascadeSkewLimit < MinFramePeriod)
  `RKB_ASSERT_INIT(PairWithinSkew, CascadePairWindow <= CascadeSkewLimit)

endmodule
