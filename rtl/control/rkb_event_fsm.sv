`include "rkb_assert.svh"

module rkb_event_fsm
  import rkb_pkg::*;
#(
    localparam int unsigned TableAddrW = $clog2(NumEvents * EventWords)
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     single_i,
    input  logic                     secondary_i,
    input  logic   [EventCountW-1:0] frame_length_i,
    input  logic                     arm_i,
    input  logic                     stop_i,
    input  logic                     commit_i,
    input  logic                     commit_message_i,
    input  logic                     abort_i,
    input  logic                     abort_message_i,
    input  logic                     accept_i,
    input  logic                     start_take_i,
    input  logic                     start_refuse_i,
    input  logic   [     EventW-1:0] refuse_event_i,
    input  logic   [    FiringW-1:0] refuse_firing_i,
    input  logic                     busy_i,
    input  logic                     window_close_i,
    input  logic                     window_open_i,
    output logic                     read_req_o,
    output logic   [ TableAddrW-1:0] read_addr_o,
    input  logic                     read_grant_i,
    input  logic   [   ApbDataW-1:0] read_data_i,
    output logic                     load_start_o,
    input  logic                     load_done_i,
    output logic                     prepare_o,
    input  logic                     prep_done_i,
    output event_t                   event_o,
    output logic                     running_o,
    output logic                     stopping_o,
    output logic                     ready_o,
    output logic                     ready_next_o,
    output logic                     arm_o,
    output logic                     arm_refused_o,
    output logic                     fetch_skip_o,
    output logic                     boundary_o,
    output logic                     swap_o,
    output logic                     active_bank_o,
    output logic                     commit_pending_o,
    output logic   [EventCountW-1:0] active_length_o,
    output logic   [           31:0] frame_count_o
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
  logic                               load_start_q;
  logic       [   WordSelW-1:0]       issue_word_q;
  logic                               issue_done_q;
  logic                               data_valid_q;
  logic       [   WordSelW-1:0]       data_word_q;
  logic       [    SettleW-1:0]       settle_q;

  // run control
  logic                               running;
  logic                               stopping;
  logic                               arm;
  logic                               arm_refused;
  logic                               commit_request;

  assign running     = (state_q != SeqIdle);
  assign stopping    = stop_q || stop_i;
  assign arm         = arm_i && !stop_i && !running;
  // an ARM written with COMMIT runs the committed frame
  assign arm_refused = arm && ((commit_request ? frame_length_i : active_length_q) == '0);

  assign read_req_o  = (state_q == SeqFetch) && !issue_done_q;
  assign read_addr_o = {entry_q, issue_word_q};

  // refused start, the firing after the named one is prepared next
  logic               resync_q;
  logic [ EventW-1:0] resync_event_q;
  logic [FiringW-1:0] resync_firing_q;
  logic               resync_fetch_q;
  logic               resync_now;
  logic               restart;
  logic               message;

  // with the commit message in hand the step is made by a restart or as an old-frame step
  assign resync_now = resync_q && (state_q == SeqReady) && !start_take_i && !stopping
                   && !message && (EventCountW'(resync_event_q) < active_length_q);

  // entry fetch
  event_ctrl_t fetched_ctrl;
  logic        fetch_skip;
  logic        fetch_last_word;
  logic        next_entry_in_frame;

  assign fetched_ctrl        = event_ctrl_t'(read_data_i);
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

  // a secondary never locks its shadow bank, its commits come from the primary
  assign commit_request = commit_i && !secondary_i;

  assign boundary = (state_q == SeqFrameEnd) && (window_close_i || !window_open_i);

  // A commit written together with ARM still finds the sequencer stopped, so it
  // swaps two cycles after the write, in the first cycle of the geometry load.
  // Any other commit while running waits for the frame boundary.
  // A secondary takes a commit message where it fetches nothing (stopped, loading,
  // settling or at its boundary). One that has fired nothing of its frame yet is at
  // its boundary in effect, so unless it is stopping it takes the message as soon
  // as no fetch or preparation is in flight and fetches event 0 again (restart).
  // Otherwise the message is held to the boundary or to the stop.
  // A start refused since the last firing counts as nothing fired, because every start
  // after the message names a firing of the committed frame. A resynchronization from
  // such a start is kept over the restart and made in the new frame.
  // A resynchronization still pending from a start refused before the message names a
  // firing of the old frame. It is moved aside and made first in the old bank (old-frame
  // step), so that the boundary of the old frame is passed when the named firing is its
  // last, and the swap waits for the end of that step. A step already running finishes
  // first, because it may pass a boundary of its own.
  logic message_held_q;
  logic message_open;
  logic unfired_q;
  logic resync_pending;
  logic old_resync;
  logic old_step_set;
  logic old_step_q;
  logic [ EventW-1:0] old_step_event_q;
  logic [FiringW-1:0] old_step_firing_q;
  logic stepping_q;
  logic stepping;
  logic owing;
  logic open_point;
  logic old_step_start;
  logic restart_open;

  assign message = commit_message_i || message_held_q;
  assign message_open = (state_q inside {SeqIdle, SeqLoad, SeqSettle}) || boundary;
  assign resync_pending = resync_q || start_refuse_i;

  assign old_resync = secondary_i && commit_message_i && !message_held_q && resync_q;
  assign old_step_set = old_resync && (EventCountW'(resync_event_q) < active_length_q);
  assign stepping = stepping_q && (state_q inside {SeqFetch, SeqFired});
  assign owing = running && (old_resync || old_step_q || stepping);

  // no fetch or preparation in flight
  assign open_point = ((state_q == SeqFetch) && fetch_skip)
                   || (state_q inside {SeqSelect, SeqFired})
                   || ((state_q == SeqPrepWait) && prep_done_i)
                   || ((state_q == SeqReady) && !accept_i && !start_take_i);

  assign restart_open = (unfired_q || resync_pending) && !stopping && !owing && open_point;
  assign restart = secondary_i && restart_open && message;

  always_comb begin
    swap = 1'b0;
    if (secondary_i) begin
      swap = (message_open || restart_open) && message && !owing;
    end else if ((state_q == SeqIdle) || commit_stopped_q) begin
      swap = commit_pending_q;
    end else begin
      swap = boundary && (commit_pending_q || commit_request);
    end
  end

  assign next_length = swap ? frame_length_i : active_length_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_bank_q    <= 1'b0;
      active_length_q  <= '0;
      commit_pending_q <= 1'b0;
      commit_stopped_q <= 1'b0;
      message_held_q   <= 1'b0;
      frame_count_q    <= '0;
    end else begin
      commit_pending_q <= (commit_pending_q || commit_request) && !swap;
      commit_stopped_q <= commit_request && !running;
      message_held_q   <= secondary_i && message && !swap;
      if (swap) begin
        active_bank_q   <= !active_bank_q;
        active_length_q <= frame_length_i;
      end
      if (boundary) begin
        frame_count_q <= frame_count_q + 1'b1;
      end
    end
  end

  // A secondary whose last firing was aborted holds its settle count until the
  // primary's abort message of that firing arrives, because the primary reaches
  // its boundary, and sends the commit message, only after that message.
  // AbortReplyLimit ends the hold when the primary never answers (core reset).
  localparam int unsigned AbortReplyLimit = 8;
  localparam int unsigned ReplyCountW = $clog2(AbortReplyLimit + 1);

  logic                   firing_start;
  logic                   fired_aborted_q;
  logic                   reply_seen_q;
  logic                   reply_wait_q;
  logic [ReplyCountW-1:0] reply_count_q;
  logic                   reply_due;
  logic                   settle_hold;

  assign firing_start = (state_q == SeqReady) && (accept_i || start_take_i);
  assign reply_due = abort_message_i || stop_q || (reply_count_q == ReplyCountW'(AbortReplyLimit));
  assign settle_hold = reply_wait_q && !reply_due;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fired_aborted_q <= 1'b0;
      reply_seen_q    <= 1'b0;
      reply_wait_q    <= 1'b0;
      reply_count_q   <= '0;
    end else begin
      if (firing_start || boundary) begin
        fired_aborted_q <= 1'b0;
        reply_seen_q    <= 1'b0;
      end else begin
        fired_aborted_q <= fired_aborted_q || abort_i;
        reply_seen_q    <= reply_seen_q || abort_message_i;
      end

      if (boundary) begin
        reply_wait_q  <= secondary_i && (fired_aborted_q || abort_i)
                      && !(reply_seen_q || abort_message_i);
        reply_count_q <= '0;
      end else if (settle_hold) begin
        reply_count_q <= reply_count_q + 1'b1;
      end else begin
        reply_wait_q <= 1'b0;
      end
    end
  end

  // nothing fired since the ARM, the boundary or the last refused start
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unfired_q <= 1'b1;
    end else if (!running || boundary || start_refuse_i) begin
      unfired_q <= 1'b1;
    end else if (firing_start) begin
      unfired_q <= 1'b0;
    end
  end

  // old-frame step, and a step past a named firing in progress
  assign old_step_start = old_step_q && !stopping && !stepping
                       && (open_point || ((state_q == SeqLoad) && load_done_i)
                       || ((state_q == SeqSettle) && !settle_hold
                       && (settle_q == SettleW'(CascadePrepareDelay - 2))));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      old_step_q        <= 1'b0;
      old_step_event_q  <= '0;
      old_step_firing_q <= '0;
      stepping_q        <= 1'b0;
    end else begin
      if (!running || old_step_start) begin
        old_step_q <= 1'b0;
      end else if (old_step_set) begin
        old_step_q        <= 1'b1;
        old_step_event_q  <= resync_event_q;
        old_step_firing_q <= resync_firing_q;
      end

      if (resync_now || old_step_start) begin
        stepping_q <= 1'b1;
      end else if (!(state_q inside {SeqFetch, SeqFired})) begin
        stepping_q <= 1'b0;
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
      load_start_q    <= 1'b0;
      issue_word_q    <= '0;
      issue_done_q    <= 1'b0;
      data_valid_q    <= 1'b0;
      data_word_q     <= '0;
      settle_q        <= '0;
      resync_q        <= 1'b0;
      resync_event_q  <= '0;
      resync_firing_q <= '0;
      resync_fetch_q  <= 1'b0;
    end else begin
      load_start_q <= 1'b0;
      data_valid_q <= read_grant_i && !fetch_skip;
      data_word_q  <= issue_word_q;

      if (running && stop_i) begin
        stop_q <= 1'b1;
      end

      if (read_grant_i) begin
        issue_word_q <= issue_word_q + 1'b1;
        issue_done_q <= (issue_word_q == WordSelW'(EventWords - 1));
      end

      if (start_refuse_i) begin
        resync_q        <= 1'b1;
        resync_event_q  <= refuse_event_i;
        resync_firing_q <= refuse_firing_i;
      end else if (resync_now || !running || old_resync
                   || (resync_q && (state_q == SeqReady) && !restart && !old_step_start)) begin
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

        SeqFetch: begin
          if (data_valid_q) begin
            words_q[data_word_q] <= read_data_i;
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

        // A stop lets the preparation run to its end, because the units share
        // pipelines that a new prepare would find still busy with its operations.
        SeqPrepWait: begin
          if (prep_done_i) begin
            state_q <= stop_q ? SeqStopping : SeqReady;
          end
        end

        SeqReady: begin
          if (accept_i || start_take_i) begin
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
        // the boundary, or after the primary's abort message, see settle_hold
        SeqFrameEnd: begin
          if (boundary) begin
            entry_q      <= '0;
            firing_q     <= '0;
            issue_word_q <= '0;
            issue_done_q <= 1'b0;
            settle_q     <= '0;
            if (!single_i) begin
              state_q <= SeqSettle;
            end else begin
              state_q <= (stop_q || (next_length == '0)) ? SeqStopping : SeqFetch;
            end
          end
        end

        SeqSettle: begin
          if (!settle_hold) begin
            settle_q <= settle_q + 1'b1;
            if (settle_q == SettleW'(CascadePrepareDelay - 2)) begin
              state_q <= (stop_q || (next_length == '0)) ? SeqStopping : SeqFetch;
            end
          end
        end

        SeqStopping: begin
          if (!busy_i) begin
            state_q <= SeqIdle;
          end
        end

        default: state_q <= SeqIdle;
      endcase

      // a restart drops what was fetched or prepared from the old bank
      if (restart) begin
        state_q      <= (next_length == '0) ? SeqStopping : SeqFetch;
        entry_q      <= '0;
        firing_q     <= '0;
        issue_word_q <= '0;
        issue_done_q <= 1'b0;
      end

      if (old_step_start) begin
        state_q        <= SeqFetch;
        entry_q        <= old_step_event_q;
        firing_q       <= old_step_firing_q;
        issue_word_q   <= '0;
        issue_done_q   <= 1'b0;
        resync_fetch_q <= 1'b1;
      end

      // event presented to the units, held from prepare to fire
      if (state_q == SeqSelect) begin
        event_index_q   <= entry_q;
        event_firing_q  <= firing_q;
        last_in_frame_q <= !next_entry_in_frame && (firing_q == last_firing);
      end
    end
  end

  // held in SeqReady and not stopped in the next cycle, the event stays as it is
  assign ready_next_o = !stopping && !restart && !old_step_start && (((state_q == SeqPrepWait) && prep_done_i)
                     || ((state_q == SeqReady) && !accept_i && !start_take_i && !resync_now));

  always_comb begin
    event_o               = '0;
    event_o.event_index   = event_index_q;
    event_o.firing        = event_firing_q;
    event_o.last_in_frame = last_in_frame_q;
    event_o.entry         = event_entry_t'(words_q);
  end

  assign prepare_o        = (state_q == SeqPresent);
  assign load_start_o     = load_start_q;
  assign running_o        = running;
  assign stopping_o       = stopping;
  assign ready_o          = (state_q == SeqReady) && !busy_i && !stopping;
  assign arm_o            = arm;
  assign arm_refused_o    = arm_refused;
  assign fetch_skip_o     = fetch_skip;
  assign boundary_o       = boundary;
  assign swap_o           = swap;
  assign active_bank_o    = active_bank_q;
  assign commit_pending_o = commit_pending_q;
  assign active_length_o  = active_length_q;
  assign frame_count_o    = frame_count_q;

  // a fetch or a preparation in flight
  logic in_flight;

  assign in_flight = ((state_q == SeqFetch) && !fetch_skip) || (state_q == SeqPresent)
                  || ((state_q == SeqPrepWait) && !prep_done_i);

  logic unused_fields;
  assign unused_fields = ^{fetched_ctrl, held_ctrl};

  `RKB_ASSERT(PreparePulse, prepare_o |=> !prepare_o)
  `RKB_ASSERT(TakeOnlyWhenReady, (accept_i || start_take_i) |-> (state_q == SeqReady))
  `RKB_ASSERT(SwapOnlyWhenPending, (swap && !secondary_i) |-> (commit_pending_q || commit_request))
  `RKB_ASSERT(RunningSwapAtBoundary,
              (swap && running && !commit_stopped_q && !secondary_i) |-> boundary)
  `RKB_ASSERT(SecondarySwapOutsideFetch, (swap && secondary_i) |-> !in_flight)
  `RKB_ASSERT(SecondaryRestartAtFrameStart,
              (swap && secondary_i && !message_open) |-> (unfired_q || resync_pending))
  `RKB_ASSERT(RestartKeepsResync, (restart && resync_pending) |=> resync_q)
  `RKB_ASSERT(NoSwapWhileOwing, (secondary_i && owing) |-> !swap)
  `RKB_ASSERT(OldStepOnlyHoldingMessage, old_step_q |-> (secondary_i && message_held_q))
  `RKB_ASSERT(OldStepFetchesNamed,
              old_step_start |=> ((state_q == SeqFetch) && resync_fetch_q && (entry_q == $past(old_step_event_q))))
  `RKB_ASSERT(RestartFetchesEventZero,
              restart |=> ((state_q inside {SeqFetch, SeqStopping}) && (entry_q == '0)))
  `RKB_ASSERT(SettleHoldOnlyAborted, settle_hold |-> (secondary_i && (state_q == SeqSettle)))
  `RKB_ASSERT(FetchWithinFrame, (state_q == SeqFetch) |-> (EventCountW'(entry_q) < active_length_q))

endmodule
