`include "rkb_assert.svh"

module rkb_cascade_link
  import rkb_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       single_i,
    input  logic                       primary_i,
    input  logic                       secondary_i,
    input  casc_mark_t                 casc_mark_i,
    output casc_mark_t                 casc_mark_o,
    output casc_mark_t                 partner_mark_o,
    input  logic                       running_i,
    input  logic                       stopping_i,
    input  logic                       ready_i,
    input  logic                       ready_next_i,
    input  logic       [   EventW-1:0] event_index_i,
    input  logic       [  FiringW-1:0] event_firing_i,
    output logic                       start_take_o,
    output logic                       start_refuse_o,
    input  logic                       busy_i,
    input  logic                       busy_next_i,
    input  logic       [   EventW-1:0] flight_event_i,
    input  logic       [  FiringW-1:0] flight_firing_i,
    output logic                       abort_received_o,
    input  logic                       start_send_i,
    input  logic                       abort_i,
    input  logic                       commit_i,
    input  logic                       frame_entry_i,
    input  logic                       mark_window_i,
    input  logic       [FrameTagW-1:0] mark_tag_i
);

  // partner's messages, registered at the port
  casc_mark_t mark_in_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_in_q <= '0;
    end else begin
      mark_in_q <= single_i ? '0 : casc_mark_i;
    end
  end

  assign partner_mark_o = mark_in_q;

  // A secondary fires in the cycle its receive register shows the start, which
  // keeps its first pulse TrigToFirstPulse cycles after that fire. The start is
  // compared as it enters the register, against the event that will be ready
  // then, so the fire leaves a flop. A STOP in the fire cycle still cancels it
  // because it cannot be seen a cycle earlier.
  logic take_next;
  logic take_q;
  logic start_in;
  logic start_matches;
  logic start_take;
  logic start_refuse;

  assign take_next = secondary_i && casc_mark_i.start && ready_next_i && !busy_next_i
                  && (casc_mark_i.event_index == event_index_i)
                  && (casc_mark_i.firing == event_firing_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_q <= 1'b0;
    end else begin
      take_q <= take_next;
    end
  end

  assign start_in = secondary_i && mark_in_q.start && running_i && !stopping_i;
  assign start_matches = (mark_in_q.event_index == event_index_i)
                      && (mark_in_q.firing == event_firing_i);
  assign start_take = take_q && !stopping_i;
  assign start_refuse = start_in && !start_take;

  assign start_take_o = start_take;
  assign start_refuse_o = start_refuse;

  // an abort message for the firing in flight aborts it as a cascade error
  assign abort_received_o = mark_in_q.abort && busy_i && (mark_in_q.event_index == flight_event_i)
                         && (mark_in_q.firing == flight_firing_i);

  // Markers and messages to the partner. A start message keeps its cycle. An
  // abort that finds the port taken waits in a register of its kind, and the
  // abort of this chip's own firing goes ahead of the abort of a refused start.
  logic               abort_held_q;
  logic [ EventW-1:0] abort_event_q;
  logic [FiringW-1:0] abort_firing_q;
  logic               refuse_held_q;
  logic [ EventW-1:0] refuse_event_q;
  logic [FiringW-1:0] refuse_firing_q;
  logic               abort_new;
  logic               abort_want;
  logic               abort_send;
  logic               refuse_want;
  logic               refuse_send;

  assign abort_new   = !single_i && abort_i;
  assign abort_want  = abort_held_q || abort_new;
  assign abort_send  = abort_want && !start_send_i;
  assign refuse_want = refuse_held_q || start_refuse;
  assign refuse_send = refuse_want && !abort_want && !start_send_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      casc_mark_o     <= '0;
      abort_held_q    <= 1'b0;
      abort_event_q   <= '0;
      abort_firing_q  <= '0;
      refuse_held_q   <= 1'b0;
      refuse_event_q  <= '0;
      refuse_firing_q <= '0;
    end else begin
      casc_mark_o           <= '0;
      casc_mark_o.frame     <= frame_entry_i;
      casc_mark_o.window    <= frame_entry_i && mark_window_i;
      casc_mark_o.frame_tag <= (frame_entry_i && mark_window_i) ? mark_tag_i : '0;
      casc_mark_o.commit    <= commit_i && primary_i;
      if (start_send_i) begin
        casc_mark_o.start       <= 1'b1;
        casc_mark_o.event_index <= event_index_i;
        casc_mark_o.firing      <= event_firing_i;
      end else if (abort_send) begin
        casc_mark_o.abort       <= 1'b1;
        casc_mark_o.event_index <= abort_held_q ? abort_event_q : flight_event_i;
        casc_mark_o.firing      <= abort_held_q ? abort_firing_q : flight_firing_i;
      end else if (refuse_send) begin
        casc_mark_o.abort       <= 1'b1;
        casc_mark_o.event_index <= refuse_held_q ? refuse_event_q : mark_in_q.event_index;
        casc_mark_o.firing      <= refuse_held_q ? refuse_firing_q : mark_in_q.firing;
      end

      abort_held_q <= abort_want && !abort_send;
      if (abort_new) begin
        abort_event_q  <= flight_event_i;
        abort_firing_q <= flight_firing_i;
      end

      refuse_held_q <= (refuse_want && !refuse_send) || (refuse_held_q && start_refuse);
      if (start_refuse) begin
        refuse_event_q  <= mark_in_q.event_index;
        refuse_firing_q <= mark_in_q.firing;
      end
    end
  end

  `RKB_ASSERT(TakeOnlyAsSecondary, start_take |-> secondary_i)
  `RKB_ASSERT(TakeAsReceived, start_take == (start_in && ready_i && start_matches))
  `RKB_ASSERT(OneStartAtATime, start_send_i |=> !start_send_i)
  `RKB_ASSERT(HeldAbortMeetsNoAbort, abort_held_q |-> !abort_new)
  `RKB_ASSERT(HeldRefusalLeaves, (refuse_held_q && start_refuse) |-> refuse_send)
  `RKB_ASSERT(SingleIgnoresPartner, single_i |=> (mark_in_q == '0))

endmodule
