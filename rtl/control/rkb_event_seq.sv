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
    output logic                          refused_o,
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

  localparam int unsigned TableAddrW = $clog2(NumEvents * EventWords);

  // cascade role
  logic single;
  logic primary;
  logic secondary;

  assign single    = (cfg_i.role != RolePrimary) && (cfg_i.role != RoleSecondary);
  assign primary   = (cfg_i.role == RolePrimary);
  assign secondary = (cfg_i.role == RoleSecondary);

  // event table
  logic                  read_req;
  logic [TableAddrW-1:0] read_addr;
  logic                  read_grant;
  logic [  ApbDataW-1:0] read_data;
  logic                  table_reject;
  logic                  table_cleared;
  logic                  active_bank;
  logic                  commit_pending;

  rkb_event_table u_event_table (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .table_req_i    (table_req_i),
      .table_rsp_o    (table_rsp_o),
      .active_bank_i  (active_bank),
      .shadow_locked_i(commit_pending),
      .read_req_i     (read_req),
      .read_addr_i    (read_addr),
      .read_grant_o   (read_grant),
      .read_data_o    (read_data),
      .cleared_o      (table_cleared),
      .reject_o       (table_reject)
  );

  // receive timeline
  casc_mark_t                 partner_mark;
  logic                       sample0;
  logic                       window_close;
  logic                       window_open;
  logic                       busy;
  logic                       busy_next;
  logic       [   EventW-1:0] flight_event;
  logic       [  FiringW-1:0] flight_firing;
  logic                       timeline_afe_error;
  logic                       timeline_cascade_error;
  logic                       event_done;
  logic                       mark_window;
  logic       [FrameTagW-1:0] mark_tag;
  logic                       abort_received;
  logic                       fire;

  // a sum error or an abort message for the firing in flight aborts it as a
  // cascade error
  logic                       sum_error;

  assign sum_error = cascade_error_i && (cascade_error_event_i == flight_event)
                  && (cascade_error_firing_i == flight_firing);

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
      .partner_mark_i    (partner_mark),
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
      .busy_next_o       (busy_next),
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
  // secondary fires on the start message, see the cascade link.
  logic stopping;
  logic ready;
  logic ready_next;
  logic accept;
  logic early_accept;
  logic early_accept_q;
  logic fire_q;
  logic start_take;
  logic start_refuse;
  logic missed;

  assign early_accept = primary && trigger_early && ready && !early_accept_q;
  assign accept       = (single && trigger && ready) || early_accept_q;
  assign fire         = fire_q || start_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fire_q         <= 1'b0;
      early_accept_q <= 1'b0;
    end else begin
      fire_q         <= accept;
      early_accept_q <= early_accept;
    end
  end

  always_comb begin
    missed = 1'b0;
    if (running && !stopping) begin
      if (single) missed = trigger && !accept;
      else if (primary) missed = trigger_early && !early_accept;
      else missed = trigger;
    end
  end

  // the partner's abort message for this chip's last firing, in flight or not
  logic abort_message;

  assign abort_message = partner_mark.abort && (partner_mark.event_index == flight_event)
                      && (partner_mark.firing == flight_firing);

  // sequencer
  event_t fsm_event;
  logic   fetch_skip;
  logic   boundary;
  logic   swap;

  rkb_event_fsm u_event_fsm (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .single_i        (single),
      .secondary_i     (secondary),
      .frame_length_i  (cfg_i.frame_length),
      .arm_i           (cmd_i.arm),
      .stop_i          (cmd_i.stop),
      .commit_i        (cmd_i.commit),
      .commit_message_i(partner_mark.commit),
      .abort_i         (abort_o),
      .abort_message_i (abort_message),
      .accept_i        (accept),
      .start_take_i    (start_take),
      .start_refuse_i  (start_refuse),
      .refuse_event_i  (partner_mark.event_index),
      .refuse_firing_i (partner_mark.firing),
      .busy_i          (busy),
      .window_close_i  (window_close),
      .window_open_i   (window_open),
      .read_req_o      (read_req),
      .read_addr_o     (read_addr),
      .read_grant_i    (read_grant),
      .read_data_i     (read_data),
      .load_start_o    (load_start_o),
      .load_done_i     (load_done_i),
      .prepare_o       (prepare_o),
      .prep_done_i     (tx_prep_done_i && delay_prep_done_i && apod_prep_done_i),
      .event_o         (fsm_event),
      .running_o       (running),
      .stopping_o      (stopping),
      .ready_o         (ready),
      .ready_next_o    (ready_next),
      .arm_o           (arm),
      .arm_refused_o   (arm_refused),
      .fetch_skip_o    (fetch_skip),
      .boundary_o      (boundary),
      .swap_o          (swap),
      .active_bank_o   (active_bank),
      .commit_pending_o(commit_pending),
      .active_length_o (active_length_o),
      .frame_count_o   (frame_count_o)
  );

  // Depth count 0 is taken as 1 and counts past the maximum as the maximum.
  // Every unit reads the count from here, so they agree on the sample count.
  // LINE_BASE and LINE_STEP are cleared here too when rtb is clear, because a
  // release 1.0 table may hold a sign-extended angle tag in those bits.
  always_comb begin
    event_o = fsm_event;
    if (fsm_event.entry.depth_count == '0) begin
      event_o.entry.depth_count = DepthCountW'(1);
    end else if (fsm_event.entry.depth_count > DepthCountW'(MaxDepths)) begin
      event_o.entry.depth_count = DepthCountW'(MaxDepths);
    end
    if (!fsm_event.entry.ctrl.rtb) begin
      event_o.entry.line_base = '0;
      event_o.entry.line_step = '0;
    end
  end

  // partner messages
  rkb_cascade_link u_cascade_link (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .single_i        (single),
      .primary_i       (primary),
      .secondary_i     (secondary),
      .casc_mark_i     (casc_mark_i),
      .casc_mark_o     (casc_mark_o),
      .partner_mark_o  (partner_mark),
      .running_i       (running),
      .stopping_i      (stopping),
      .ready_i         (ready),
      .ready_next_i    (ready_next),
      .event_index_i   (event_o.event_index),
      .event_firing_i  (event_o.firing),
      .start_take_o    (start_take),
      .start_refuse_o  (start_refuse),
      .busy_i          (busy),
      .busy_next_i     (busy_next),
      .flight_event_i  (flight_event),
      .flight_firing_i (flight_firing),
      .abort_received_o(abort_received),
      .start_send_i    (early_accept),
      .abort_i         (abort_o),
      .commit_i        (swap),
      .frame_entry_i   (frame_entry_i),
      .mark_window_i   (mark_window),
      .mark_tag_i      (mark_tag)
  );

  assign fire_o = fire;

  // Two rejects can meet in one cycle (an APB write and a skipped entry), so
  // the second is carried into the next cycle.
  // A secondary's CMD.COMMIT is a third reject source.
  logic [1:0] reject_owed_q;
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

  assign refused_o = start_refuse;

  assign cascade_total = cascade_owed_q + 2'(timeline_cascade_error) + 2'(start_refuse);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cascade_owed_q <= '0;
    end else begin
      cascade_owed_q <= (cascade_total == '0) ? '0 : cascade_total - 1'b1;
    end
  end

  // status, counters and interrupts
  assign running_o       = running;
  assign shadow_locked_o = commit_pending;

  always_comb begin
    status_o                 = '0;
    status_o.running         = running;
    status_o.commit_pending  = commit_pending;
    status_o.active_bank     = active_bank;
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
  assign unused_inputs = ^{tx_done_i, sample0, table_cleared, cfg_i};

  `RKB_ASSERT(FireOnlyWhenPrepared,
              fire_o |-> (tx_prep_done_i && delay_prep_done_i && apod_prep_done_i))
  `RKB_ASSERT(SecondaryFiresOnStart, (fire_o && secondary) |-> start_take)
  `RKB_ASSERT(PrimaryStartLeadsFire, (early_accept && primary) |=> ##1 fire_o)
  `RKB_ASSERT(LineFieldsOnlyWithRtb,
              !event_o.entry.ctrl.rtb
              |-> ({event_o.entry.line_base, event_o.entry.line_step} == '0))
  `RKB_ASSERT(RefusedIsCounted, refused_o |-> (count_o.cascade_error && irq_o.cascade_error))
  `RKB_ASSERT(RefusedOnlyAsSecondary, refused_o |-> secondary)
  `RKB_ASSERT_KNOWN(CommandKnown, cmd_i)

endmodule
