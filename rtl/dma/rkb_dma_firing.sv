`include "rkb_assert.svh"

module rkb_dma_firing
  import rkb_pkg::*;
  import rkb_dma_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             cascade_i,
    // only the record fields of the event and the beam marks, depth and drop
    // flag of the slot are used here
    // verilator lint_off UNUSEDSIGNAL
    input  event_t                           event_i,
    input  slot_t                            slot_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                             fire_i,
    input  logic         [             31:0] frame_count_i,
    input  logic                             abort_i,
    input  record_lines_t                    record_lines_i,
    input  logic                             stop_i,
    input  logic                             fifo_full_i,
    input  logic                             desc_full_i,
    output header_info_t                     info_o,
    output logic         [   LineCountW-1:0] lines_o,
    output logic                             records_o,
    output logic                             last_role_o,
    output logic                             active_o,
    output logic                             in_beam_o,
    output logic                             in_first_o,
    output logic                             first_accept_o,
    output logic                             first_drop_o,
    output logic                             first_overflow_o,
    output logic                             wait_abort_o,
    output logic         [   LineCountW-1:0] keep_count_o,
    output logic         [   LineCountW-1:0] masked_lines_o
);

  // firing capture
  header_info_t                  cur_info_q;
  logic         [LineCountW-1:0] cur_lines_q;
  logic                          cur_records_q;
  logic                          cur_last_role_q;
  logic         [    UnitsW-1:0] event_length;
  logic                          event_rtb;
  logic         [LineCountW-1:0] event_lines;
  logic         [ LineStepW-1:0] event_step;
  logic                          event_later;
  logic                          event_earlier;
  logic                          event_step_short;
  logic         [LineCountW-1:0] event_record_lines;

  assign event_length = UnitsW'(1) + UnitsW'((event_i.entry.depth_count
                                             + DepthCountW'(SlotsPerBurst - 1)) >> SlotW);

  // record lines 0 to R - 1, R being the step for a group with later events
  assign event_rtb = event_i.entry.ctrl.rtb;
  assign event_lines = event_i.entry.ctrl.lines;
  assign event_step = event_rtb ? event_i.entry.line_step : '0;
  assign event_later = (event_i.entry.ctrl.compound inside {CompoundFirst, CompoundAccumulate});
  assign event_earlier = (event_i.entry.ctrl.compound inside {CompoundAccumulate, CompoundLast});
  assign event_step_short = ((LineStepW + 1)'(event_step) < (LineStepW + 1)'(event_lines));
  assign event_record_lines = (event_later && event_step_short) ? LineCountW'(event_step)
                                                                 : event_lines;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_info_q      <= '0;
      cur_lines_q     <= '0;
      cur_records_q   <= 1'b0;
      cur_last_role_q <= 1'b0;
    end else if (fire_i) begin
      cur_info_q.event_index <= event_i.event_index;
      cur_info_q.firing <= event_i.firing;
      cur_lines_q <= event_record_lines;
      cur_info_q.count <= event_i.entry.depth_count;
      cur_info_q.first_sample <= event_i.entry.first_sample;
      cur_info_q.angle <= event_i.entry.angle;
      cur_info_q.line_base <= event_rtb ? event_i.entry.line_base : '0;
      // keep and earlier come with the first slot, see info_o
      cur_info_q.keep <= '0;
      cur_info_q.earlier <= '0;
      cur_info_q.ensemble <= event_i.entry.ctrl.ensemble;
      cur_info_q.cascade <= cascade_i;
      cur_info_q.frame <= frame_count_i;
      cur_info_q.record_length <= event_length;
      cur_info_q.record_bytes <= RecordBytesW'(event_length) << $clog2(BurstBytes);
      cur_info_q.pack <= (event_lines <= LineCountW'(HalfLines));
      cur_records_q <= !event_later || (event_rtb && event_step != '0);
      // line 0 is a record line, and has role last when any record line has it
      cur_last_role_q <= event_earlier && event_step_short;
    end
  end

  // input state of the current firing
  typedef enum logic [1:0] {
    InIdle,
    InWait,
    InActive,
    InDead
  } in_state_e;

  in_state_e in_state_q;
  logic      in_beam;
  logic      in_first;
  logic      first_slot;
  logic      first_pass;
  logic      keep_none;
  logic      first_accept;
  logic      first_empty;
  logic      first_drop;
  logic      first_overflow;
  logic      wait_abort;

  assign in_beam = slot_i.valid && slot_i.beam;
  assign in_first = in_beam && (slot_i.depth == '0);
  assign first_slot = (in_state_q == InWait) && in_first && cur_records_q;
  assign keep_none = (record_lines_i.keep == '0);

  // A firing whose record lines are all dropped for a clear slot bit passes
  // the checks below and then takes no descriptor. Its lines are counted with
  // the masked lines, so that the keep mask stays off the drop count path.
  always_comb begin
    first_pass = 1'b0;
    first_drop = 1'b0;
    first_overflow = 1'b0;
    if (first_slot) begin
      if (abort_i || slot_i.drop || stop_i) begin
        first_drop = 1'b1;
      end else if (fifo_full_i || desc_full_i) begin
        first_overflow = 1'b1;
      end else begin
        first_pass = 1'b1;
      end
    end
  end

  assign first_accept = first_pass && !keep_none;
  assign first_empty = first_pass && keep_none;
  assign wait_abort = (in_state_q == InWait) && abort_i && !in_first;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_state_q <= InIdle;
    end else if (fire_i) begin
      in_state_q <= InWait;
    end else if (first_accept) begin
      in_state_q <= InActive;
    end else if (first_empty || first_drop || first_overflow || wait_abort) begin
      in_state_q <= InDead;
    end
  end

  // record lines of the first slot
  logic [LineCountW-1:0] masked_lines_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      masked_lines_q <= '0;
    end else begin
      masked_lines_q <= first_pass ? line_count(record_lines_i.prefix
                                                        & ~record_lines_i.keep) : '0;
    end
  end

  always_comb begin
    info_o = cur_info_q;
    info_o.keep = record_lines_i.keep;
    info_o.earlier = record_lines_i.earlier;
  end

  assign lines_o = cur_lines_q;
  assign records_o = cur_records_q;
  assign last_role_o = cur_last_role_q;
  assign active_o = (in_state_q == InActive);
  assign in_beam_o = in_beam;
  assign in_first_o = in_first;
  assign first_accept_o = first_accept;
  assign first_drop_o = first_drop;
  assign first_overflow_o = first_overflow;
  assign wait_abort_o = wait_abort;
  assign keep_count_o = line_count(record_lines_i.keep);
  assign masked_lines_o = masked_lines_q;

  // record lines against the line count taken at the fire
  logic [MaxLines-1:0] prefix_expected;

  assign prefix_expected = MaxLines'((32'd1 << cur_lines_q) - 32'd1);

  `RKB_ASSERT(DmaKeepInPrefix, first_slot |-> (record_lines_i.keep & ~record_lines_i.prefix) == '0)
  `RKB_ASSERT(DmaPrefixLines, first_slot |-> record_lines_i.prefix == prefix_expected)
  `RKB_ASSERT(DmaRecordsHaveLines, first_slot |-> cur_lines_q != '0)
  `RKB_ASSERT(DmaFirstOutcome, $onehot0({first_accept, first_empty, first_drop, first_overflow}))

endmodule
