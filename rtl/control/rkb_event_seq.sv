`include "rkb_assert.svh"

module rkb_event_seq
  import rkb_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  cfg_t                          cfg_i,
    input  cmd_t                          cmd_i,
    input  table_req_t                    table_req_i,
    output table_rsp_t                    table_rsp_o,
    input  logic                          trig_i,
    input  logic                          frame_entry_i,
    input  logic                          afe_in_reset_i,
    input  logic                          frame_rate_error_i,
    input  logic                          cascade_error_i,
    input  logic        [     EventW-1:0] cascade_error_event_i,
    input  logic        [    FiringW-1:0] cascade_error_firing_i,
    input  casc_mark_t                    casc_mark_i,
    output casc_mark_t                    casc_mark_o,
    output rx_tag_t                       rx_tag_o,
    output slot_t                         slot_o,
    output event_t                        event_o,
    output logic                          prepare_o,
    input  logic                          tx_prep_done_i,
    input  logic                          delay_prep_done_i,
    input  logic                          apod_prep_done_i,
    output logic                          fire_o,
    input  logic                          first_pulse_i,
    input  logic                          tx_done_i,
    output logic signed [        TcW-1:0] tc_o,
    output logic                          tc_valid_o,
    output logic                          load_start_o,
    input  logic                          load_done_i,
    output logic                          abort_o,
    output logic                          running_o,
    output logic                          shadow_locked_o,
    output logic        [EventCountW-1:0] active_length_o,
    output logic        [           31:0] frame_count_o,
    output status_t                       status_o,
    input  logic        [RingOffsetW-1:0] ring_write_i,
    input  logic        [           31:0] sequence_i,
    input  logic                          dma_stopped_i,
    output count_t                        count_o,
    output irq_src_t                      irq_o
);

  localparam int unsigned WordSelW = $clog2(EventWords);
  localparam int unsigned SettleW = $clog2(CascadePrepareDelay);

  typedef enum logic [3:0] {
    SeqIdle,
    SeqLoad,
    SeqFetch,
    SeqSelect,
    SeqPresent,
    SeqPrepWait,
    SeqReady,
    SeqFired,
    SeqFrameEnd,
    SeqSettle,
    SeqStopping
  } seq_state_e;

  seq_state_e                         state_q;
  logic       [     EventW-1:0]       entry_q;
  logic       [    FiringW-1:0]       firing_q;
  logic       [ EventWords-1:0][31:0] words_q;
  logic                               last_in_frame_q;
  logic       [     EventW-1:0]       event_index_q;
  logic       [    FiringW-1:0]       event_firing_q;
  logic                               active_bank_q;
  logic       [EventCountW-1:0]       active_length_q;
  logic                               commit_pending_q;
  logic                               commit_stopped_q;
  logic                               stop_q;
  logic       [           31:0]       frame_count_q;
  logic                               fire_q;
  logic                               load_start_q;
  logic       [   WordSelW-1:0]       issue_word_q;
  logic                               issue_done_q;
  logic                               data_valid_q;
  logic       [   WordSelW-1:0]       data_word_q;
  logic       [            1:0]       reject_owed_q;
  logic       [    SettleW-1:0]       settle_q;

  // cascade role and the partner's messages, registered at the port
  logic                               single;
  logic                               primary;
  logic                               secondary;
  casc_mark_t                         mark_in_q;

  assign single    = (cfg_i.role != RolePrimary) && (cfg_i.role != RoleSecondary);
  assign primary   = (cfg_i.role == RolePrimary);
  assign secondary = (cfg_i.role == RoleSecondary);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_in_q <= '0;
    end else begin
      mark_in_q <= single ? '0 : casc_mark_i;
    end
  end

  // event table
  logic                read_req;
  logic                read_grant;
  logic [ApbDataW-1:0] read_data;
  logic                table_reject;
  logic                table_cleared;

  assign read_req = (state_q == SeqFetch) && !issue_done_q;

  rkb_event_table u_event_table (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .table_req_i    (table_req_i),
      .table_rsp_o    (table_rsp_o),
      .active_bank_i  (active_bank_q),
      .shadow_locked_i(commit_pending_q),
      .read_req_i     (read_req),
      .read_addr_i    ({entry_q, issue_word_q}),
      .read_grant_o   (read_grant),
      .read_data_o    (read_data),
      .cleared_o      (table_cleared),
      .reject_o       (table_reject)
  );

  // receive timeline
  logic                 sample0;
  logic                 window_close;
  logic                 window_open;
  logic                 busy;
  logic [   EventW-1:0] flight_event;
  logic [  FiringW-1:0] flight_firing;
  logic                 timeline_afe_error;
  logic                 timeline_cascade_error;
  logic                 event_done;
  logic                 mark_window;
  logic [FrameTagW-1:0] mark_tag;
  logic                 abort_received;
  logic                 fire;

  // a sum error or an abort message for the firing in flight aborts it as a
  // cascade error
  logic                 sum_error;

  assign sum_error = cascade_error_i && (cascade_error_event_i == flight_event)
                  && (cascade_error_firing_i == flight_firing);
  assign abort_received = mark_in_q.abort && busy && (mark_in_q.event_index == flight_event)
                       && (mark_in_q.firing == flight_firing);

  rkb_rx_timeline u_rx_timeline (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .role_i            (cfg_i.role),
      .fire_i            (fire),
      .event_i           (event_o),
      .first_pulse_i     (first_pulse_i),
      .frame_entry_i     (frame_entry_i),
      .afe_in_reset_i    (afe_in_reset_i),
      .frame_rate_error_i(frame_rate_error_i),
      .cascade_error_i   (sum_error || abort_received),
      .partner_mark_i    (mark_in_q),
      .mark_window_o     (mark_window),
      .mark_tag_o        (mark_tag),
      .rx_tag_o          (rx_tag_o),
      .slot_o            (slot_o),
      .tc_o              (tc_o),
      .tc_valid_o        (tc_valid_o),
      .abort_o           (abort_o),
      .sample0_o         (sample0),
      .close_o           (window_close),
      .open_o            (window_open),
      .busy_o            (busy),
      .event_index_o     (flight_event),
      .firing_o          (flight_firing),
      .afe_error_o       (timeline_afe_error),
      .cascade_error_o   (timeline_cascade_error),
      .event_done_o      (event_done)
  );

  // triggers
  logic trigger;
  logic trigger_early;
  logic running;
  logic arm;
  logic arm_refused;

  assign running     = (state_q != SeqIdle);
  assign arm         = cmd_i.arm && !cmd_i.stop && !running;
  assign arm_refused = arm && (active_length_q == '0);

  rkb_trigger u_trigger (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .source_i       (cfg_i.trig_source),
      .trig_i         (trig_i),
      .soft_i         (cmd_i.soft_trigger),
      .timer_run_i    (running),
      .timer_restart_i(arm),
      .prf_period_i   (cfg_i.prf_period),
      .trigger_early_o(trigger_early),
      .trigger_o      (trigger)
  );

  // A single chip accepts on the registered trigger. A primary accepts a cycle
  // earlier and sends the start message while its own fire waits a cycle. A
  // secondary fires in the cycle its receive register shows the start, which
  // keeps its first pulse TrigToFirstPulse cycles after that fire.
  logic stopping;
  logic ready;
  logic accept;
  logic early_accept;
  logic early_accept_q;
  logic start_in;
  logic start_matches;
  logic start_take;
  logic start_refuse;
  logic missed;

  assign stopping = stop_q || cmd_i.stop;
  assign ready = (state_q == SeqReady) && !busy && !stopping;
  assign early_accept = primary && trigger_early && ready && !early_accept_q;
  assign start_in = secondary && mark_in_q.start && running && !stopping;
  assign start_matches = (mark_in_q.event_index == event_index_q)
                      && (mark_in_q.firing == event_firing_q);
  assign start_take = start_in && ready && start_matches;
  assign start_refuse = start_in && !start_take;
  assign accept = (single && trigger && ready) || early_accept_q;
  assign fire = fire_q || start_take;

  always_comb begin
    missed = 1'b0;
    if (running && !stopping) begin
      if (single) missed = trigger && !accept;
      else if (primary) missed = trigger_early && !early_accept;
      else missed = trigger;
    end
  end

  // refused start, the firing after the named one is prepared next
  logic               resync_q;
  logic [ EventW-1:0] resync_event_q;
  logic [FiringW-1:0] resync_firing_q;
  logic               resync_fetch_q;
  logic               resync_now;

  assign resync_now = resync_q && (state_q == SeqReady) && !start_take && !stopping
                   && (EventCountW'(resync_event_q) < active_length_q);

  // entry fetch
  event_ctrl_t fetched_ctrl;
  logic        fetch_skip;
  logic        fetch_last_word;
  logic        next_entry_in_frame;

  assign fetched_ctrl        = event_ctrl_t'(read_data);
  assign fetch_skip          = data_valid_q && (data_word_q == '0) && (fetched_ctrl.lines == '0);
  assign fetch_last_word     = data_valid_q && (data_word_q == WordSelW'(EventWords - 1));
  assign next_entry_in_frame = (EventCountW'(entry_q) + 1'b1) < active_length_q;

  // firing count of the held entry, 0 and 1 both fire once
  event_ctrl_t held_ctrl;
  logic [FiringW-1:0] last_firing;

  assign held_ctrl   = event_ctrl_t'(words_q[0]);
  assign last_firing = (held_ctrl.repeat_count == '0) ? '0 : held_ctrl.repeat_count - 1'b1;

  // frame boundary and commit
  logic                   boundary;
  logic                   swap;
  logic [EventCountW-1:0] next_length;
  logic                   commit_request;

  // a secondary never locks its shadow bank, its commits come from the primary
  assign commit_request = cmd_i.commit && !secondary;

  assign boundary = (state_q == SeqFrameEnd) && (window_close || !window_open);

  // A commit written together with ARM still finds the sequencer stopped, so it
  // swaps two cycles after the write, in the first cycle of the geometry load.
  // Any other commit while running waits for the frame boundary.
  always_comb begin
    swap = 1'b0;
    if (secondary) begin
      swap = mark_in_q.commit;
    end else if ((state_q == SeqIdle) || commit_stopped_q) begin
      swap = commit_pending_q;
    end else begin
      swap = boundary && (commit_pending_q || commit_request);
    end
  end

  assign next_length = swap ? cfg_i.frame_length : active_length_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_bank_q    <= 1'b0;
      active_length_q  <= '0;
      commit_pending_q <= 1'b0;
      commit_stopped_q <= 1'b0;
      frame_count_q    <= '0;
    end else begin
      commit_pending_q <= (commit_pending_q || commit_request) && !swap;
      commit_stopped_q <= commit_request && !running;
      if (swap) begin
        active_bank_q   <= !active_bank_q;
        active_length_q <= cfg_i.frame_length;
      end
      if (boundary) begin
        frame_count_q <= frame_count_q + 1'b1;
      end
    end
  end

  // sequencer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= SeqIdle;
      entry_q         <= '0;
      firing_q        <= '0;
      words_q         <= '0;
      last_in_frame_q <= 1'b0;
      event_index_q   <= '0;
      event_firing_q  <= '0;
      stop_q          <= 1'b0;
      fire_q          <= 1'b0;
      load_start_q    <= 1'b0;
      issue_word_q    <= '0;
      issue_done_q    <= 1'b0;
      data_valid_q    <= 1'b0;
      data_word_q     <= '0;
      early_accept_q  <= 1'b0;
      settle_q        <= '0;
      resync_q        <= 1'b0;
      resync_event_q  <= '0;
      resync_firing_q <= '0;
      resync_fetch_q  <= 1'b0;
    end else begin
      fire_q         <= accept;
      early_accept_q <= early_accept;
      load_start_q   <= 1'b0;
      data_valid_q   <= read_grant && !fetch_skip;
      data_word_q    <= issue_word_q;

      if (running && cmd_i.stop) begin
        stop_q <= 1'b1;
      end

      if (read_grant) begin
        issue_word_q <= issue_word_q + 1'b1;
        issue_done_q <= (issue_word_q == WordSelW'(EventWords - 1));
      end

      if (start_refuse) begin
        resync_q        <= 1'b1;
        resync_event_q  <= mark_in_q.event_index;
        resync_firing_q <= mark_in_q.firing;
      end else if (resync_now || !running || (resync_q && (state_q == SeqReady))) begin
        resync_q <= 1'b0;
      end

      unique case (state_q)
        SeqIdle: begin
          stop_q         <= 1'b0;
          resync_fetch_q <= 1'b0;
          if (arm && !arm_refused) begin
            state_q      <= SeqLoad;
            load_start_q <= 1'b1;
          end
        end

        SeqLoad: begin
          if (load_done_i) begin
            state_q      <= (stop_q || (next_length == '0)) ? SeqStopping : SeqFetch;
            entry_q      <= '0;
            firing_q     <= '0;
            issue_word_q <= '0;
            issue_done_q <= 1'b0;
          end
        end

        // a stop abandons a preparation, the next ARM prepares again
        SeqFetch: begin
          if (data_valid_q) begin
            words_q[data_word_q] <= read_data;
          end
          if (stop_q) begin
            state_q <= SeqStopping;
          end else if (fetch_skip) begin
            issue_word_q   <= '0;
            issue_done_q   <= 1'b0;
            resync_fetch_q <= 1'b0;
            if (next_entry_in_frame) begin
              entry_q <= entry_q + 1'b1;
            end else begin
              state_q <= SeqFrameEnd;
            end
          end else if (fetch_last_word) begin
            // a resynchronization reads the named entry only to step past it
            state_q        <= resync_fetch_q ? SeqFired : SeqSelect;
            resync_fetch_q <= 1'b0;
          end
        end

        SeqSelect: begin
          state_q <= stop_q ? SeqStopping : SeqPresent;
        end

        SeqPresent: begin
          state_q <= SeqPrepWait;
        end

        SeqPrepWait: begin
          if (stop_q) begin
            state_q <= SeqStopping;
          end else if (tx_prep_done_i && delay_prep_done_i && apod_prep_done_i) begin
            state_q <= SeqReady;
          end
        end

        SeqReady: begin
          if (accept || start_take) begin
            state_q <= SeqFired;
          end else if (stop_q) begin
            state_q <= SeqStopping;
          end else if (resync_now) begin
            entry_q        <= resync_event_q;
            firing_q       <= resync_firing_q;
            issue_word_q   <= '0;
            issue_done_q   <= 1'b0;
            resync_fetch_q <= 1'b1;
            state_q        <= SeqFetch;
          end
        end

        SeqFired: begin
          if (stop_q) begin
            state_q <= SeqStopping;
          end else if (firing_q != last_firing) begin
            firing_q <= firing_q + 1'b1;
            state_q  <= SeqSelect;
          end else if (next_entry_in_frame) begin
            entry_q      <= entry_q + 1'b1;
            firing_q     <= '0;
            issue_word_q <= '0;
            issue_done_q <= 1'b0;
            state_q      <= SeqFetch;
          end else begin
            state_q <= SeqFrameEnd;
          end
        end

        // in a cascade role event 0 is fetched CascadePrepareDelay cycles after
        // the boundary, once a commit message sent at the boundary has swapped
        SeqFrameEnd: begin
          if (boundary) begin
            entry_q      <= '0;
            firing_q     <= '0;
            issue_word_q <= '0;
            issue_done_q <= 1'b0;
            settle_q     <= '0;
            if (!single) begin
              state_q <= SeqSettle;
            end else begin
              state_q <= (stop_q || (next_length == '0)) ? SeqStopping : SeqFetch;
            end
          end
        end

        SeqSettle: begin
          settle_q <= settle_q + 1'b1;
          if (settle_q == SettleW'(CascadePrepareDelay - 2)) begin
            state_q <= (stop_q || (next_length == '0)) ? SeqStopping : SeqFetch;
          end
        end

        SeqStopping: begin
          if (!busy) begin
            state_q <= SeqIdle;
          end
        end

        default: state_q <= SeqIdle;
      endcase

      // event presented to the units, held from prepare to fire
      if (state_q == SeqSelect) begin
        event_index_q   <= entry_q;
        event_firing_q  <= firing_q;
        last_in_frame_q <= !next_entry_in_frame && (firing_q == last_firing);
      end
    end
  end

  assign prepare_o    = (state_q == SeqPresent);
  assign fire_o       = fire;
  assign load_start_o = load_start_q;

  always_comb begin
    event_o               = '0;
    event_o.event_index   = event_index_q;
    event_o.firing        = event_firing_q;
    event_o.last_in_frame = last_in_frame_q;
    event_o.entry         = event_entry_t'(words_q);
  end

  // Two rejects can meet in one cycle (an APB write and a skipped entry), so
  // the second is carried into the next cycle.
  // A secondary's CMD.COMMIT is a third reject source.
  logic [2:0] reject_total;

  assign reject_total = 3'(reject_owed_q) + 3'(table_reject) + 3'(fetch_skip)
                      + 3'(cmd_i.commit && secondary);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reject_owed_q <= '0;
    end else begin
      reject_owed_q <= (reject_total == '0) ? '0 : 2'(reject_total - 1'b1);
    end
  end

  // cascade errors, an aborted firing and a refused start can meet in one cycle
  logic [1:0] cascade_owed_q;
  logic [1:0] cascade_total;

  assign cascade_total = cascade_owed_q + 2'(timeline_cascade_error) + 2'(start_refuse);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cascade_owed_q <= '0;
    end else begin
      cascade_owed_q <= (cascade_total == '0) ? '0 : cascade_total - 1'b1;
    end
  end

  // Markers and messages to the partner. An abort of the firing in flight and
  // a refused start can meet, so the refusal waits one cycle then.
  logic               refuse_held_q;
  logic [ EventW-1:0] refuse_event_q;
  logic [FiringW-1:0] refuse_firing_q;
  logic               abort_send;
  logic               refuse_send;

  assign abort_send  = !single && abort_o;
  assign refuse_send = start_refuse || refuse_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      casc_mark_o     <= '0;
      refuse_held_q   <= 1'b0;
      refuse_event_q  <= '0;
      refuse_firing_q <= '0;
    end else begin
      casc_mark_o           <= '0;
      casc_mark_o.frame     <= frame_entry_i;
      casc_mark_o.window    <= frame_entry_i && mark_window;
      casc_mark_o.frame_tag <= (frame_entry_i && mark_window) ? mark_tag : '0;
      casc_mark_o.commit    <= swap && primary;
      if (early_accept) begin
        casc_mark_o.start       <= 1'b1;
        casc_mark_o.event_index <= event_index_q;
        casc_mark_o.firing      <= event_firing_q;
      end else if (abort_send) begin
        casc_mark_o.abort       <= 1'b1;
        casc_mark_o.event_index <= flight_event;
        casc_mark_o.firing      <= flight_firing;
      end else if (refuse_send) begin
        casc_mark_o.abort       <= 1'b1;
        casc_mark_o.event_index <= refuse_held_q ? refuse_event_q : mark_in_q.event_index;
        casc_mark_o.firing      <= refuse_held_q ? refuse_firing_q : mark_in_q.firing;
      end

      refuse_held_q <= (refuse_send && abort_send) || (refuse_held_q && start_refuse);
      if (start_refuse) begin
        refuse_event_q  <= mark_in_q.event_index;
        refuse_firing_q <= mark_in_q.firing;
      end
    end
  end

  // status, counters and interrupts
  assign running_o       = running;
  assign shadow_locked_o = commit_pending_q;
  assign active_length_o = active_length_q;
  assign frame_count_o   = frame_count_q;

  always_comb begin
    status_o                 = '0;
    status_o.running         = running;
    status_o.commit_pending  = commit_pending_q;
    status_o.active_bank     = active_bank_q;
    status_o.in_flight       = busy;
    status_o.event_index     = flight_event;
    status_o.firing          = flight_firing;
    status_o.dma_stopped     = dma_stopped_i;
    status_o.ring_write      = ring_write_i;
    status_o.sequence_number = sequence_i;
  end

  always_comb begin
    count_o                = '0;
    count_o.frame          = boundary;
    count_o.reject         = (reject_total != '0);
    count_o.missed_trigger = missed;
    count_o.afe_error      = timeline_afe_error;
    count_o.cascade_error  = (cascade_total != '0);
  end

  always_comb begin
    irq_o                = '0;
    irq_o.frame_done     = boundary;
    irq_o.event_done     = event_done;
    irq_o.afe_error      = timeline_afe_error || frame_rate_error_i;
    irq_o.cascade_error  = timeline_cascade_error || start_refuse;
    irq_o.arm_refused    = arm_refused;
    irq_o.missed_trigger = missed;
    irq_o.commit_done    = swap;
  end

  // the transmit end is not needed, the drain is timed from the last slot
  logic unused_inputs;
  assign unused_inputs = ^{tx_done_i, sample0, table_cleared, cfg_i, fetched_ctrl, held_ctrl};

  `RKB_ASSERT(FireOnlyWhenPrepared,
              fire_o |-> (tx_prep_done_i && delay_prep_done_i && apod_prep_done_i))
  `RKB_ASSERT(PreparePulse, prepare_o |=> !prepare_o)
  `RKB_ASSERT(SwapOnlyWhenPending, (swap && !secondary) |-> (commit_pending_q || commit_request))
  `RKB_ASSERT(RunningSwapAtBoundary,
              (swap && running && !commit_stopped_q && !secondary) |-> boundary)
  `RKB_ASSERT(SecondaryFiresOnStart, (fire_o && secondary) |-> start_take)
  `RKB_ASSERT(PrimaryStartLeadsFire, (early_accept && primary) |=> ##1 fire_o)
  `RKB_ASSERT(FetchWithinFrame, (state_q == SeqFetch) |-> (EventCountW'(entry_q) < active_length_q))
  `RKB_ASSERT_KNOWN(CommandKnown, cmd_i)

endmodule
