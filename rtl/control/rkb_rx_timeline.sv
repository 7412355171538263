`include "rkb_assert.svh"

module rkb_rx_timeline
  import rkb_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      fire_i,
    input  event_t                    event_i,
    input  logic                      first_pulse_i,
    input  logic                      frame_entry_i,
    input  logic                      afe_in_reset_i,
    input  logic                      frame_rate_error_i,
    input  logic                      cascade_error_i,
    output rx_tag_t                   rx_tag_o,
    output slot_t                     slot_o,
    output logic signed [    TcW-1:0] tc_o,
    output logic                      tc_valid_o,
    output logic                      abort_o,
    output logic                      sample0_o,
    output logic                      close_o,
    output logic                      open_o,
    output logic                      busy_o,
    output logic        [ EventW-1:0] event_index_o,
    output logic        [FiringW-1:0] firing_o,
    output logic                      afe_error_o,
    output logic                      event_done_o
);

  localparam int unsigned PulseCountW = $clog2(TrigToFirstPulse + 1);
  localparam int unsigned FrameGapLimit = MaxFramePeriod + 1;
  localparam int unsigned GapW = $clog2(FrameGapLimit + 1);
  localparam int unsigned DrainW = $clog2(CompoundOutOffset);
  localparam int unsigned IndexW = SampleIdxW + 1;
  localparam int TcMin = 1 - int'(CrossingLatency);
  localparam int TcMax = int'(MaxFramePeriod) - int'(CrossingLatency);

  typedef enum logic [1:0] {
    PhaseIdle,
    PhaseWait,
    PhaseOpen,
    PhaseDrain
  } phase_e;

  // slot pipeline stage between the frame entry and the launch
  typedef struct packed {
    logic              entry;
    logic              in_window;
    logic              sample0;
    logic              iq_done;
    logic [IndexW-1:0] index;
    logic              beam;
    logic              first;
    logic              last;
    logic [DepthW-1:0] depth;
  } stage_t;

  phase_e                      phase_q;
  logic      [PulseCountW-1:0] pulse_count_q;
  logic      [       GapW-1:0] gap_q;
  logic                        started_q;
  logic                        final_q;
  logic                        aborted_q;
  logic      [            1:0] decim_phase_q;
  logic      [     IndexW-1:0] index_q;
  logic      [     DrainW-1:0] drain_q;
  logic                        afe_reset_last_q;

  // firing fields, taken at fire
  logic      [     EventW-1:0] event_index_q;
  logic      [    FiringW-1:0] firing_q;
  logic      [ LineCountW-1:0] lines_q;
  logic                        ch128_q;
  logic                        dec4_q;
  compound_e                   compound_q;
  logic      [     ShiftW-1:0] shift_q;
  logic      [ SampleIdxW-1:0] first_sample_q;
  logic      [DepthCountW-1:0] depth_count_q;
  logic      [     IndexW-1:0] last_index_q;

  stage_t                      entry_stage_q;
  stage_t                      launch_stage_q;
  logic                        close_q;
  logic                        abort_q;
  logic                        abort_open_q;

  // time zero
  logic                        at_first_pulse;

  assign at_first_pulse = (phase_q == PhaseWait) && (pulse_count_q == PulseCountW'(TrigToFirstPulse));

  // receive window errors
  logic gap_error;
  logic afe_reset_error;
  logic abort_now;

  assign gap_error = (phase_q == PhaseOpen) && !final_q && (gap_q == GapW'(FrameGapLimit));
  assign afe_reset_error = (phase_q == PhaseOpen) && afe_in_reset_i && !afe_reset_last_q;
  assign abort_now       = !aborted_q && (gap_error || afe_reset_error
                         || ((phase_q == PhaseOpen) && frame_rate_error_i)
                         || ((phase_q != PhaseIdle) && cascade_error_i));

  // frame entry
  logic              in_window;
  logic [       1:0] decim_phase;
  logic [IndexW-1:0] index;
  logic              iq_done;
  logic              decim_last;

  assign in_window   = frame_entry_i && (phase_q == PhaseOpen) && !final_q && !abort_now;
  assign decim_phase = started_q ? decim_phase_q : '0;
  assign index       = started_q ? index_q : '0;
  assign decim_last  = dec4_q ? (decim_phase == 2'd3) : (decim_phase == 2'd1);
  assign iq_done     = in_window && decim_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q          <= PhaseIdle;
      pulse_count_q    <= '0;
      gap_q            <= '0;
      started_q        <= 1'b0;
      final_q          <= 1'b0;
      aborted_q        <= 1'b0;
      decim_phase_q    <= '0;
      index_q          <= '0;
      drain_q          <= '0;
      afe_reset_last_q <= 1'b0;
      tc_o             <= '0;
      tc_valid_o       <= 1'b0;
    end else begin
      afe_reset_last_q <= afe_in_reset_i;
      tc_valid_o       <= 1'b0;

      if (pulse_count_q != PulseCountW'(TrigToFirstPulse)) begin
        pulse_count_q <= pulse_count_q + 1'b1;
      end

      if ((gap_q != GapW'(FrameGapLimit)) && (phase_q == PhaseOpen)) begin
        gap_q <= gap_q + 1'b1;
      end

      if (drain_q != '0) begin
        drain_q <= drain_q - 1'b1;
      end

      if (in_window) begin
        gap_q     <= GapW'(1);
        started_q <= 1'b1;
        if (!started_q) begin
          tc_o       <= TcW'(signed'({1'b0, gap_q})) - TcW'(CrossingLatency);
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

      // The drain count restarts with every launched slot, so an abort drains
      // from the last slot that actually left.
      if (launch_stage_q.in_window && launch_stage_q.iq_done && !abort_now) begin
        drain_q <= DrainW'(CompoundOutOffset - 1);
      end

      unique case (phase_q)
        PhaseIdle: ;
        PhaseWait: begin
          if (at_first_pulse) begin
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
        final_q       <= 1'b0;
        aborted_q     <= 1'b0;
        drain_q       <= '0;
      end
    end
  end

  // depth count 0 is taken as 1 and counts past the maximum as the maximum
  logic [DepthCountW-1:0] depth_count;

  always_comb begin
    depth_count = event_i.entry.depth_count;
    if (depth_count == '0) begin
      depth_count = DepthCountW'(1);
    end else if (depth_count > DepthCountW'(MaxDepths)) begin
      depth_count = DepthCountW'(MaxDepths);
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
        shift_q        <= event_i.entry.ctrl.shift;
        first_sample_q <= event_i.entry.first_sample;
        depth_count_q  <= depth_count;
      end
      last_index_q <= IndexW'(first_sample_q) + IndexW'(depth_count_q) - 1'b1;
    end
  end

  // slot pipeline from the entry to the launch at E + 3
  stage_t entry_stage;
  stage_t beam_stage;

  always_comb begin
    entry_stage           = '0;
    entry_stage.entry     = frame_entry_i;
    entry_stage.in_window = in_window;
    entry_stage.sample0   = in_window && !started_q;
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
      if (launch_stage_q.in_window && launch_stage_q.iq_done && !abort_now) begin
        slot_o.valid       <= 1'b1;
        slot_o.beam        <= launch_stage_q.beam;
        slot_o.first       <= launch_stage_q.beam && launch_stage_q.first;
        slot_o.last        <= launch_stage_q.beam && launch_stage_q.last;
        slot_o.sample      <= launch_stage_q.index[SampleIdxW-1:0];
        slot_o.depth       <= launch_stage_q.beam ? launch_stage_q.depth : '0;
        slot_o.event_index <= event_index_q;
        slot_o.firing      <= firing_q;
        slot_o.lines       <= lines_q;
        slot_o.ch128       <= ch128_q;
        slot_o.dec4        <= dec4_q;
        slot_o.compound    <= compound_q;
        slot_o.shift       <= shift_q;
        close_q            <= launch_stage_q.beam && launch_stage_q.last;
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

  assign abort_o       = abort_q;
  assign close_o       = close_q || abort_open_q;
  assign sample0_o     = entry_stage.sample0;
  assign open_o        = (phase_q == PhaseWait) || (phase_q == PhaseOpen);
  assign busy_o        = (phase_q != PhaseIdle);
  assign event_index_o = event_index_q;
  assign firing_o      = firing_q;
  assign afe_error_o   = !aborted_q && (gap_error || afe_reset_error);

  logic unused_event;
  assign unused_event = event_i.last_in_frame;

  `RKB_ASSERT(FirstPulseOnTime, first_pulse_i |-> at_first_pulse)
  `RKB_ASSERT(FireWhenIdle, fire_i |-> (phase_q == PhaseIdle))
  `RKB_ASSERT(SlotOnlyInWindow, slot_o.valid |-> (phase_q == PhaseOpen))
  `RKB_ASSERT(TcInRange, tc_valid_o |-> ((int'(tc_o) >= TcMin) && (int'(tc_o) <= TcMax)))

endmodule
