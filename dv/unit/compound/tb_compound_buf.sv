module tb_compound_buf;
  import rkb_pkg::*;

  localparam int unsigned Seed = 17;
  localparam int unsigned WatchdogCycles = 2_000_000;
  // slot word in at L + 83, compounded output at L + 86
  localparam int unsigned PipeDepth = 3;
  localparam int unsigned EventGap = 160;
  localparam int signed SampleMax = 2 ** (OutW - 1) - 1;
  localparam int signed SampleMin = -(2 ** (OutW - 1));

  logic     clk_i = 1'b0;
  logic     rst_ni = 1'b0;
  logic     abort_i;
  logic     refused_i;
  out_vec_t sum_i;
  slot_t    slot_i;
  out_vec_t sum_next;
  out_vec_t out_o;
  record_lines_t record_lines_o;
  slot_t    slot_o;
  count_t   count_o;
  irq_src_t irq_o;

  always #1 clk_i = ~clk_i;

  rkb_compound_buf dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .abort_i       (abort_i),
      .refused_i     (refused_i),
      .sum_i         (sum_i),
      .slot_i        (slot_i),
      .out_o         (out_o),
      .slot_o        (slot_o),
      .record_lines_o(record_lines_o),
      .count_o       (count_o),
      .irq_o         (irq_o)
  );

  // reference accumulators and group state
  out_sample_t acc_model[MaxLines][MaxDepths];
  bit group_valid;
  bit event_aborted;
  bit last_dropping;
  int group_invalid_expected;
  int group_invalid_seen;
  int sat_expected;
  int sat_seen;
  int slots_checked;
  int errors;
  int cycle;

  // expected output pipeline
  typedef struct {
    bit       valid;
    slot_t    slot;
    out_vec_t data;
    bit       saturated;
  } expect_t;

  expect_t expect_pipe[PipeDepth];

  function automatic logic signed [OutW-1:0] sat24(int signed value, ref bit saturated);
    if (value > SampleMax) begin
      saturated = 1'b1;
      return OutW'(SampleMax);
    end
    if (value < SampleMin) begin
      saturated = 1'b1;
      return OutW'(SampleMin);
    end
    return OutW'(value);
  endfunction

  function automatic expect_t model_slot(slot_t slot, out_vec_t sum, bit abort_now);
    expect_t result;
    bit saturated;
    bit beam;
    result.valid = 1'b1;
    result.slot = slot;
    result.data = sum;
    result.saturated = 1'b0;
    beam = slot.valid && slot.beam;
    if (slot.compound inside {CompoundFirst, CompoundAccumulate}) result.data = '0;
    if (!beam) return result;
    saturated = 1'b0;
    for (int l = 0; l < MaxLines; l++) begin
      out_sample_t acc;
      out_sample_t total;
      acc = acc_model[l][slot.depth];
      total.i = sat24(int'(acc.i) + int'(sum[l].i), saturated);
      total.q = sat24(int'(acc.q) + int'(sum[l].q), saturated);
      case (slot.compound)
        CompoundNone: result.data[l] = sum[l];
        CompoundFirst: begin
          acc_model[l][slot.depth] = sum[l];
          result.data[l] = '0;
        end
        CompoundAccumulate: begin
          acc_model[l][slot.depth] = total;
          result.data[l] = '0;
        end
        default: result.data[l] = total;
      endcase
    end
    if (slot.compound inside {CompoundAccumulate, CompoundLast}) begin
      result.saturated = saturated;
    end
    if (slot.compound == CompoundLast) begin
      result.slot.drop = slot.drop || last_dropping || abort_now;
    end
    return result;
  endfunction

  // output check, one cycle per call
  task automatic step(slot_t slot, out_vec_t sum, bit abort_now);
    expect_t incoming;
    count_t  other_counts;
    @(negedge clk_i);
    cycle++;
    if (expect_pipe[PipeDepth-1].valid) begin
      expect_t e;
      e = expect_pipe[PipeDepth-1];
      if (slot_o !== e.slot) begin
        $error("cycle %0d: slot_o %p, expected %p", cycle, slot_o, e.slot);
        errors++;
      end
      if (e.slot.valid && out_o !== e.data) begin
        $error("cycle %0d: depth %0d compound %0d out_o mismatch", cycle, e.slot.depth,
               e.slot.compound);
        errors++;
      end
      if (count_o.saturation !== e.saturated) begin
        $error("cycle %0d: saturation %0b, expected %0b", cycle, count_o.saturation, e.saturated);
        errors++;
      end
      if (e.slot.valid) slots_checked++;
    end
    if (count_o.saturation) sat_seen++;
    if (irq_o.group_invalid) group_invalid_seen++;
    other_counts = count_o;
    other_counts.saturation = 1'b0;
    if (other_counts != '0) begin
      $error("cycle %0d: unexpected counter field", cycle);
      errors++;
    end
    for (int s = PipeDepth - 1; s > 0; s--) expect_pipe[s] = expect_pipe[s-1];
    incoming = model_slot(slot, sum, abort_now);
    if (incoming.saturated) sat_expected++;
    expect_pipe[0] = incoming;
    // the vector follows its slot word by one cycle
    slot_i = slot;
    sum_i = sum_next;
    sum_next = sum;
    abort_i = abort_now;
  endtask

  task automatic idle(int cycles);
    for (int c = 0; c < cycles; c++) step('0, '0, 1'b0);
  endtask

  function automatic out_vec_t random_sum(bit wide);
    out_vec_t sum;
    for (int l = 0; l < MaxLines; l++) begin
      if (wide) begin
        sum[l].i = OutW'(($urandom_range(0, 1) == 1) ? SampleMax - $urandom_range(0, 4096) :
                         SampleMin + $urandom_range(0, 4096));
        sum[l].q = OutW'(($urandom_range(0, 1) == 1) ? SampleMax - $urandom_range(0, 4096) :
                         SampleMin + $urandom_range(0, 4096));
      end else begin
        sum[l].i = OutW'(int'($urandom_range(0, 2 ** 21)) - 2 ** 20);
        sum[l].q = OutW'(int'($urandom_range(0, 2 ** 21)) - 2 ** 20);
      end
    end
    return sum;
  endfunction

  // abort placement inside an event
  typedef enum int {
    AbortNone,
    AbortBeforeFirst,
    AbortMiddle,
    AbortAtLastSlot
  } abort_e;

  task automatic abort_pulse(compound_e compound, bit slot_seen);
    idle($urandom_range(1, 10));
    step('0, '0, 1'b1);
    group_valid   = 1'b0;
    event_aborted = 1'b1;
    if (compound == CompoundLast && slot_seen && !last_dropping) begin
      group_invalid_expected++;
      last_dropping = 1'b1;
    end
  endtask

  // An abort stops the launch of further slots, and slots already launched
  // still arrive, so the abort is placed after the first abort_point slots and
  // the slots up to sent_end follow it.
  task automatic run_event(compound_e compound, int count, abort_e abort_at, bit wide);
    slot_t slot;
    int lead;
    int abort_point;
    int sent_end;
    slot = '0;
    slot.valid = 1'b1;
    slot.compound = compound;
    slot.lines = LineCountW'($urandom_range(1, MaxLines));
    slot.event_index = EventW'($urandom);
    lead = $urandom_range(0, 3);
    event_aborted = 1'b0;
    last_dropping = 1'b0;
    if (compound == CompoundFirst) group_valid = 1'b0;

    case (abort_at)
      AbortNone: begin
        abort_point = -1;
        sent_end = count;
      end
      AbortBeforeFirst: begin
        abort_point = 0;
        sent_end = 0;
        lead = 0;
      end
      AbortMiddle: begin
        abort_point = $urandom_range(0, count - 1);
        sent_end = abort_point + $urandom_range(0, 2);
        if (sent_end > count - 1) sent_end = count - 1;
      end
      default: begin
        sent_end = count;
        abort_point = count - $urandom_range(1, 2);
        if (abort_point < 0) abort_point = 0;
      end
    endcase

    if (abort_at == AbortBeforeFirst) idle($urandom_range(1, 40));

    // leading slots before d_0
    for (int k = 0; k < lead; k++) begin
      slot.beam   = 1'b0;
      slot.sample = SampleIdxW'(k);
      step(slot, random_sum(1'b0), 1'b0);
      idle($urandom_range(17, 30));
    end

    for (int j = 0; j <= sent_end; j++) begin
      if (j == abort_point) abort_pulse(compound, j > 0);
      if (j == sent_end) break;
      slot.beam   = 1'b1;
      slot.depth  = DepthW'(j);
      slot.sample = SampleIdxW'(lead + j);
      slot.first  = (j == 0);
      slot.last   = (j == count - 1);
      if (j == 0 && compound == CompoundLast) begin
        if (!group_valid) begin
          group_invalid_expected++;
          last_dropping = 1'b1;
        end
        group_valid = 1'b0;
      end
      step(slot, random_sum(wide && ($urandom_range(0, 3) == 0)), 1'b0);
      if (j < sent_end - 1) idle($urandom_range(17, 30));
    end

    // a first event that drains without abort validates the group
    if (compound == CompoundFirst && !event_aborted) group_valid = 1'b1;
    last_dropping = 1'b0;
    idle(EventGap);
  endtask

  // watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk_i);
    $fatal(1, "watchdog expired");
  end

  initial begin
    int count;
    void'($urandom(Seed));
    abort_i = 1'b0;
    refused_i = 1'b0;
    sum_i = '0;
    sum_next = '0;
    slot_i = '0;
    errors = 0;
    cycle = 0;
    group_valid = 1'b0;
    last_dropping = 1'b0;
    for (int s = 0; s < PipeDepth; s++) expect_pipe[s] = '{default: '0};
    for (int l = 0; l < MaxLines; l++) begin
      for (int d = 0; d < MaxDepths; d++) acc_model[l][d] = '0;
    end

    repeat (4) @(posedge clk_i);
    rst_ni = 1'b1;
    idle(4);

    // the model starts from zero accumulators, so every depth used later is
    // written by a first event before any read
    run_event(CompoundFirst, MaxDepths, AbortNone, 1'b0);

    // pass through
    run_event(CompoundNone, 12, AbortNone, 1'b0);

    // whole group with saturation
    run_event(CompoundFirst, 40, AbortNone, 1'b1);
    for (int e = 0; e < 4; e++) run_event(CompoundAccumulate, 40, AbortNone, 1'b1);
    run_event(CompoundLast, 40, AbortNone, 1'b1);

    // full depth range
    run_event(CompoundFirst, MaxDepths, AbortNone, 1'b0);
    run_event(CompoundAccumulate, MaxDepths, AbortNone, 1'b0);
    run_event(CompoundLast, MaxDepths, AbortNone, 1'b0);

    // aborts in the first event
    run_event(CompoundFirst, 20, AbortMiddle, 1'b0);
    run_event(CompoundAccumulate, 20, AbortNone, 1'b0);
    run_event(CompoundLast, 20, AbortNone, 1'b0);
    run_event(CompoundFirst, 20, AbortBeforeFirst, 1'b0);
    run_event(CompoundLast, 20, AbortNone, 1'b0);
    run_event(CompoundFirst, 20, AbortAtLastSlot, 1'b0);
    run_event(CompoundLast, 20, AbortNone, 1'b0);

    // abort in a middle event
    run_event(CompoundFirst, 20, AbortNone, 1'b0);
    run_event(CompoundAccumulate, 20, AbortNone, 1'b0);
    run_event(CompoundAccumulate, 20, AbortMiddle, 1'b0);
    run_event(CompoundAccumulate, 20, AbortNone, 1'b0);
    run_event(CompoundLast, 20, AbortNone, 1'b0);

    // abort in the last event
    run_event(CompoundFirst, 20, AbortNone, 1'b0);
    run_event(CompoundLast, 20, AbortMiddle, 1'b0);
    run_event(CompoundFirst, 20, AbortNone, 1'b0);
    run_event(CompoundLast, 20, AbortAtLastSlot, 1'b0);
    run_event(CompoundFirst, 20, AbortNone, 1'b0);
    run_event(CompoundLast, 20, AbortBeforeFirst, 1'b0);

    // a last event without its first, then a clean group
    run_event(CompoundLast, 10, AbortNone, 1'b0);
    run_event(CompoundFirst, 10, AbortNone, 1'b0);
    run_event(CompoundLast, 10, AbortNone, 1'b0);
    run_event(CompoundLast, 10, AbortNone, 1'b0);
    run_event(CompoundFirst, 10, AbortNone, 1'b0);
    run_event(CompoundNone, 10, AbortMiddle, 1'b0);
    run_event(CompoundFirst, 10, AbortNone, 1'b0);
    run_event(CompoundLast, 10, AbortNone, 1'b0);

    // random groups
    for (int g = 0; g < 12; g++) begin
      count = $urandom_range(1, 64);
      run_event(CompoundFirst, count, ($urandom_range(0, 5) == 0) ? AbortMiddle : AbortNone, 1'b1);
      for (int e = $urandom_range(0, 3); e > 0; e--) begin
        run_event(CompoundAccumulate, count, ($urandom_range(0, 7) == 0) ? AbortMiddle : AbortNone,
                  1'b1);
      end
      run_event(CompoundLast, count, ($urandom_range(0, 7) == 0) ? AbortMiddle : AbortNone, 1'b1);
    end
    idle(8);

    if (group_invalid_seen != group_invalid_expected) begin
      $error("group_invalid pulses %0d, expected %0d", group_invalid_seen, group_invalid_expected);
      errors++;
    end
    if (sat_seen != sat_expected || sat_expected == 0) begin
      $error("saturation cycles %0d, expected %0d", sat_seen, sat_expected);
      errors++;
    end
    $display("slots %0d, saturation cycles %0d, group_invalid %0d", slots_checked, sat_seen,
             group_invalid_seen);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
