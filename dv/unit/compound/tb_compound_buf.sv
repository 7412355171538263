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
  int records_checked;
  int errors;
  int cycle;
  record_lines_t record_legacy;

  // per-line reference with slot valid bits, used from the rtb cases on
  bit line_model;
  bit slot_bits[MaxLines];
  int last_clear_cycle;
  bit drain_pending;
  int drain_cycle;
  int drain_base;
  bit [MaxLines-1:0] drain_first;
  record_lines_t record_model;
  bit firing_active;
  bit firing_all_dropped;
  bit firing_kept_last;
  bit firing_invalid_sent;
  bit firing_abort_drop;
  record_lines_t record_log[$];

  // expected output pipeline
  typedef struct {
    bit       valid;
    slot_t    slot;
    out_vec_t data;
    bit       saturated;
    record_lines_t record;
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
    if (slot.depth == '0) begin
      for (int l = 0; l < MaxLines; l++) begin
        record_legacy.prefix[l] = (slot.compound inside {CompoundNone, CompoundLast})
                                  && (l < int'(slot.lines));
      end
      record_legacy.earlier = (slot.compound inside {CompoundAccumulate, CompoundLast}) ? '1 : '0;
      record_legacy.keep = (slot.compound == CompoundLast && last_dropping) ? '0 :
                           record_legacy.prefix;
    end
    result.record = record_legacy;
    return result;
  endfunction

  function automatic logic [MaxLines-1:0] lines_below(int count);
    logic [MaxLines-1:0] mask;
    for (int l = 0; l < MaxLines; l++) mask[l] = l < count;
    return mask;
  endfunction

  // line roles and record lines of an event, from the compounding rules
  function automatic void line_roles(slot_t slot, output logic [MaxLines-1:0] covered,
                                     output logic [MaxLines-1:0] earlier,
                                     output logic [MaxLines-1:0] later,
                                     output logic [MaxLines-1:0] prefix);
    bit has_earlier;
    bit has_later;
    int count;
    int stride;
    int records;
    has_earlier = slot.compound inside {CompoundAccumulate, CompoundLast};
    has_later = slot.compound inside {CompoundFirst, CompoundAccumulate};
    count = int'(slot.lines);
    if (!slot.rtb) begin
      covered = '1;
      earlier = {MaxLines{has_earlier}};
      later = {MaxLines{has_later}};
      prefix = has_later ? '0 : lines_below(count);
      return;
    end
    stride = int'(slot.line_step);
    records = !has_later ? count : (stride < count) ? stride : count;
    prefix = lines_below(records);
    for (int l = 0; l < MaxLines; l++) begin
      covered[l] = l < count;
      earlier[l] = covered[l] && has_earlier && (l + stride <= count - 1);
      later[l] = covered[l] && has_later && (l >= stride);
    end
  endfunction

  function automatic expect_t model_line_slot(slot_t slot, out_vec_t sum, bit abort_now,
                                              bit refused_now);
    expect_t result;
    logic [MaxLines-1:0] covered;
    logic [MaxLines-1:0] earlier;
    logic [MaxLines-1:0] later;
    logic [MaxLines-1:0] prefix;
    logic [MaxLines-1:0] last_lines;
    logic [MaxLines-1:0] first_lines;
    logic [MaxLines-1:0] out_lines;
    logic [MaxLines-1:0] dropped;
    out_vec_t line_value;
    bit beam;
    bit start;
    bit clear_now;
    bit saturated;
    bit reads;
    bit writes;
    int base;

    line_roles(slot, covered, earlier, later, prefix);
    beam = slot.valid && slot.beam;
    start = beam && slot.depth == '0;
    clear_now = abort_now || refused_now;
    base = slot.rtb ? int'(slot.slot_base) : 0;
    last_lines = covered & earlier & ~later;
    first_lines = covered & later & ~earlier;
    out_lines = slot.rtb ? prefix : (slot.compound inside {CompoundNone, CompoundLast}) ? '1 : '0;
    reads = beam && (slot.compound inside {CompoundAccumulate, CompoundLast});
    writes = beam && (slot.compound inside {CompoundFirst, CompoundAccumulate});
    result.valid = 1'b1;
    result.slot = slot;
    result.saturated = 1'b0;

    // firing start, against the bits before this cycle
    if (start) begin
      dropped = '0;
      for (int l = 0; l < MaxLines; l++) begin
        if (prefix[l] && last_lines[l] && (clear_now || !slot_bits[(base + l) % MaxLines])) begin
          dropped[l] = 1'b1;
        end
      end
      record_model.prefix = prefix;
      record_model.keep = prefix & ~dropped;
      record_model.earlier = earlier & covered;
      firing_all_dropped = (prefix != '0) && (record_model.keep == '0);
      firing_kept_last = (record_model.keep & last_lines) != '0;
      firing_invalid_sent = dropped != '0;
      firing_abort_drop = 1'b0;
      firing_active = 1'b1;
      if (dropped != '0) group_invalid_expected++;
    end else if (abort_now && firing_active && firing_kept_last) begin
      firing_abort_drop = 1'b1;
      if (!firing_invalid_sent) begin
        group_invalid_expected++;
        firing_invalid_sent = 1'b1;
      end
    end
    if (beam && slot.last && !(start && (prefix & last_lines) != '0)) firing_active = 1'b0;

    if (beam && (prefix & last_lines) != '0) begin
      result.slot.drop = slot.drop || firing_all_dropped || (!start && firing_abort_drop);
    end
    result.record = record_model;

    // buffer word in line order
    saturated = 1'b0;
    for (int l = 0; l < MaxLines; l++) begin
      out_sample_t acc;
      acc = acc_model[(base + l) % MaxLines][slot.depth];
      if (!beam) begin
        line_value[l] = sum[l];
      end else if (covered[l] && earlier[l]) begin
        line_value[l].i = sat24(int'(acc.i) + int'(sum[l].i), saturated);
        line_value[l].q = sat24(int'(acc.q) + int'(sum[l].q), saturated);
      end else if (covered[l]) begin
        line_value[l] = sum[l];
      end else begin
        line_value[l] = reads ? acc : '0;
      end
    end
    if (writes) begin
      for (int l = 0; l < MaxLines; l++) acc_model[(base + l) % MaxLines][slot.depth] = line_value[l];
    end
    for (int l = 0; l < MaxLines; l++) result.data[l] = out_lines[l] ? line_value[l] : '0;
    result.saturated = saturated;

    // slot valid bits
    if (clear_now) begin
      foreach (slot_bits[s]) slot_bits[s] = 1'b0;
      last_clear_cycle = cycle;
    end
    if (start) begin
      if (slot.compound == CompoundFirst) foreach (slot_bits[s]) slot_bits[s] = 1'b0;
      for (int l = 0; l < MaxLines; l++) begin
        if (last_lines[l]) slot_bits[(base + l) % MaxLines] = 1'b0;
      end
    end
    if (drain_pending && cycle == drain_cycle) begin
      drain_pending = 1'b0;
      if (cycle - last_clear_cycle > int'(CompoundOutOffset)) begin
        for (int l = 0; l < MaxLines; l++) begin
          if (drain_first[l]) slot_bits[(drain_base + l) % MaxLines] = 1'b1;
        end
      end
    end
    // the last slot leaves the buffer two cycles after it enters
    if (beam && slot.last) begin
      drain_pending = 1'b1;
      drain_cycle = cycle + 2;
      drain_base = base;
      drain_first = first_lines;
    end
    return result;
  endfunction

  // output check, one cycle per call
  task automatic step(slot_t slot, out_vec_t sum, bit abort_now, bit refused_now = 1'b0);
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
      if (e.slot.valid && e.slot.beam) begin
        if (record_lines_o !== e.record) begin
          $error("cycle %0d: record lines %h/%h/%h, expected %h/%h/%h", cycle,
                 record_lines_o.prefix, record_lines_o.keep, record_lines_o.earlier,
                 e.record.prefix, e.record.keep, e.record.earlier);
          errors++;
        end
        records_checked++;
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
    if (line_model) begin
      incoming = model_line_slot(slot, sum, abort_now, refused_now);
    end else begin
      incoming = model_slot(slot, sum, abort_now);
      if (abort_now || refused_now) last_clear_cycle = cycle;
    end
    if (incoming.saturated) sat_expected++;
    expect_pipe[0] = incoming;
    // the vector follows its slot word by one cycle
    slot_i = slot;
    sum_i = sum_next;
    sum_next = sum;
    abort_i = abort_now;
    refused_i = refused_now;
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

  // One event for the per-line reference. An abort comes before slot abort_at
  // and the slots before sent_end still arrive. A refused start comes with
  // slot refused_at.
  task automatic run_line_event(bit rtb, compound_e compound, int lines, int line_step,
                                int line_base, int count, int abort_at = -1, int sent_end = -1,
                                int refused_at = -1, bit wide = 1'b0);
    slot_t slot;
    slot = '0;
    slot.valid = 1'b1;
    slot.rtb = rtb;
    slot.compound = compound;
    slot.lines = LineCountW'(lines);
    slot.slot_base = rtb ? LineW'(line_base % MaxLines) : '0;
    slot.line_step = rtb ? LineStepW'(line_step) : '0;
    slot.event_index = EventW'($urandom);
    if (sent_end < 0) sent_end = count;

    // one slot before d_0
    slot.beam = 1'b0;
    step(slot, random_sum(1'b0), 1'b0);
    idle($urandom_range(17, 30));

    for (int j = 0; j <= sent_end; j++) begin
      if (j == abort_at) begin
        idle($urandom_range(1, 10));
        step('0, '0, 1'b1);
      end
      if (j == sent_end) break;
      slot.beam   = 1'b1;
      slot.depth  = DepthW'(j);
      slot.sample = SampleIdxW'(j + 1);
      slot.first  = (j == 0);
      slot.last   = (j == count - 1);
      step(slot, random_sum(wide && ($urandom_range(0, 3) == 0)), 1'b0, j == refused_at);
      if (j == 0) record_log.push_back(record_model);
      if (j < sent_end - 1) idle($urandom_range(17, 30));
    end
    idle(EventGap);
  endtask

  task automatic pulse_refused();
    idle($urandom_range(1, 10));
    step('0, '0, 1'b0, 1'b1);
    idle(EventGap);
  endtask

  // Six events of 8 lines, LINE_STEP 2 and LINE_BASE 0 to 10. The abort comes
  // in the middle of event abort_event. A refused start comes with slot
  // refused_slot of event refused_event, or ahead of it for slot -1.
  task automatic run_six(int count, int abort_event, int refused_event, int refused_slot,
                         logic [5:0][MaxLines-1:0] keep_expected);
    compound_e compound;
    int first_record;
    first_record = record_log.size();
    for (int e = 0; e < 6; e++) begin
      int abort_at;
      int sent_end;
      int refused_at;
      compound = (e == 0) ? CompoundFirst : (e == 5) ? CompoundLast : CompoundAccumulate;
      abort_at = (e == abort_event) ? count / 2 : -1;
      sent_end = (e == abort_event) ? count / 2 + 1 : -1;
      refused_at = (e == refused_event) ? refused_slot : -1;
      if (e == refused_event && refused_slot < 0) pulse_refused();
      run_line_event(1'b1, compound, 8, 2, 2 * e, count, abort_at, sent_end, refused_at, 1'b1);
    end
    for (int e = 0; e < 6; e++) begin
      record_lines_t record;
      logic [MaxLines-1:0] prefix;
      logic [MaxLines-1:0] earlier;
      record = record_log[first_record + e];
      prefix = (e == 5) ? 16'h00ff : 16'h0003;
      earlier = (e == 0) ? 16'h0000 : 16'h003f;
      if (record.prefix !== prefix || record.earlier !== earlier || record.keep !== keep_expected[e])
      begin
        $error("six-event group, event %0d: records %h/%h/%h, expected %h/%h/%h", e,
               record.prefix, record.keep, record.earlier, prefix, keep_expected[e], earlier);
        errors++;
      end
    end
  endtask

  // A first event of two slots with a refused start gap cycles before its last
  // slot, then the last event that reads its first-role slots.
  task automatic run_hold_edge(int gap, logic [MaxLines-1:0] keep_expected);
    slot_t slot;
    slot = '0;
    slot.valid = 1'b1;
    slot.beam = 1'b1;
    slot.rtb = 1'b1;
    slot.compound = CompoundFirst;
    slot.lines = LineCountW'(4);
    slot.line_step = LineStepW'(2);
    slot.first = 1'b1;
    step(slot, random_sum(1'b0), 1'b0);
    idle(20);
    step('0, '0, 1'b0, 1'b1);
    idle(gap - 1);
    slot.depth = DepthW'(1);
    slot.first = 1'b0;
    slot.last = 1'b1;
    step(slot, random_sum(1'b0), 1'b0);
    idle(EventGap);
    run_line_event(1'b1, CompoundLast, 4, 2, 2, 2);
    if (record_log[$].keep !== keep_expected) begin
      $error("refused start %0d cycles before the last slot: keep %h, expected %h", gap,
             record_log[$].keep, keep_expected);
      errors++;
    end
  endtask

  // random rtb groups of one line count and step
  task automatic run_random_line_group();
    int lines;
    int line_step;
    int line_base;
    int count;
    int events;
    lines = $urandom_range(1, MaxLines);
    line_step = $urandom_range(0, 2 ** LineStepW - 1);
    if ($urandom_range(0, 1) == 1) line_step = $urandom_range(0, lines);
    line_base = $urandom_range(0, 255);
    count = $urandom_range(2, 24);
    events = $urandom_range(2, 8);
    for (int e = 0; e < events; e++) begin
      compound_e compound;
      int abort_at;
      int refused_at;
      compound = (e == 0) ? CompoundFirst : (e == events - 1) ? CompoundLast : CompoundAccumulate;
      abort_at = ($urandom_range(0, 9) == 0) ? $urandom_range(0, count - 1) : -1;
      refused_at = ($urandom_range(0, 9) == 0) ? $urandom_range(0, count - 1) : -1;
      run_line_event(1'b1, compound, lines, line_step, (line_base + e * line_step) % 256, count,
                     abort_at, (abort_at < 0) ? -1 : abort_at + 1, refused_at, 1'b1);
    end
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
    line_model = 1'b0;
    last_clear_cycle = -1000;
    record_legacy = '0;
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

    // per-line reference from here on, starting from the group flag
    line_model = 1'b1;
    foreach (slot_bits[s]) slot_bits[s] = group_valid;
    drain_pending = 1'b0;
    firing_active = 1'b0;
    record_model = '0;

    // base wrap, slots outside the line set written back as read
    run_line_event(1'b0, CompoundFirst, 16, 0, 0, 12);
    run_line_event(1'b1, CompoundAccumulate, 4, 0, 14, 12);
    run_line_event(1'b1, CompoundAccumulate, 5, 0, 250, 12);
    run_line_event(1'b0, CompoundLast, 16, 0, 0, 12);

    // a first event zeroes the slots outside its line set
    run_line_event(1'b1, CompoundFirst, 4, 2, 5, 10);
    run_line_event(1'b0, CompoundLast, 16, 0, 0, 10);

    // the six-event example, clean and with an abort in event 2
    run_six(24, -1, -1, -1, {16'h00ff, 16'h0003, 16'h0003, 16'h0003, 16'h0003, 16'h0003});
    run_six(24, 2, -1, -1, {16'h00fc, 16'h0000, 16'h0000, 16'h0003, 16'h0003, 16'h0003});
    run_six(24, -1, -1, -1, {16'h00ff, 16'h0003, 16'h0003, 16'h0003, 16'h0003, 16'h0003});

    // a refused start ahead of event 2, with the last slot of event 2 and with
    // the first slot of event 3
    run_six(24, -1, 2, -1, {16'h00ff, 16'h0000, 16'h0000, 16'h0000, 16'h0003, 16'h0003});
    run_six(24, -1, 2, 23, {16'h00fc, 16'h0000, 16'h0000, 16'h0003, 16'h0003, 16'h0003});
    run_six(24, -1, 3, 0, {16'h00fc, 16'h0000, 16'h0000, 16'h0003, 16'h0003, 16'h0003});

    // the drain two cycles after the last slot is held off for CompoundOutOffset
    // cycles after a refused start
    run_hold_edge(int'(CompoundOutOffset) - 2, 16'h000c);
    run_hold_edge(int'(CompoundOutOffset) - 1, 16'h000f);

    // an abort in the first and in the last event
    run_six(24, 0, -1, -1, {16'h00ff, 16'h0003, 16'h0000, 16'h0000, 16'h0000, 16'h0003});
    run_six(24, 5, -1, -1, {16'h00ff, 16'h0003, 16'h0003, 16'h0003, 16'h0003, 16'h0003});

    // step 0 takes the compound role on every line
    run_line_event(1'b1, CompoundFirst, 6, 0, 3, 16, -1, -1, -1, 1'b1);
    run_line_event(1'b1, CompoundAccumulate, 6, 0, 3, 16, -1, -1, -1, 1'b1);
    run_line_event(1'b1, CompoundLast, 6, 0, 3, 16, -1, -1, -1, 1'b1);

    // step equal to and above the line count
    for (int e = 0; e < 4; e++) begin
      run_line_event(1'b1, (e == 0) ? CompoundFirst : (e == 3) ? CompoundLast : CompoundAccumulate,
                     4, 4, 4 * e, 12);
    end
    for (int e = 0; e < 3; e++) begin
      run_line_event(1'b1, (e == 0) ? CompoundFirst : (e == 2) ? CompoundLast : CompoundAccumulate,
                     4, 12, 12 * e, 12);
    end

    // a plain group and pass-through after rtb groups
    run_line_event(1'b0, CompoundFirst, 9, 0, 0, 20);
    run_line_event(1'b0, CompoundAccumulate, 9, 0, 0, 20);
    run_line_event(1'b0, CompoundLast, 9, 0, 0, 20);
    run_line_event(1'b1, CompoundNone, 7, 3, 100, 8);
    run_line_event(1'b0, CompoundNone, 7, 0, 0, 8);

    for (int g = 0; g < 16; g++) run_random_line_group();
    idle(8);

    if (group_invalid_seen != group_invalid_expected) begin
      $error("group_invalid pulses %0d, expected %0d", group_invalid_seen, group_invalid_expected);
      errors++;
    end
    if (sat_seen != sat_expected || sat_expected == 0) begin
      $error("saturation cycles %0d, expected %0d", sat_seen, sat_expected);
      errors++;
    end
    $display("slots %0d, records %0d, saturation cycles %0d, group_invalid %0d", slots_checked,
             records_checked, sat_seen, group_invalid_seen);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
