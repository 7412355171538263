module tb_top_focused;

  localparam longint unsigned WatchdogCycles = 4000000;

  `include "rkb_dv_top_harness.svh"

  localparam longint unsigned DefaultRingBase = 64'h3_0001_0000;
  localparam int unsigned DefaultRingBytes = 32'h0004_0000;
  localparam int unsigned SettleCycles = 3000;
  localparam int unsigned PlanMargin = 200;
  localparam int unsigned PollCycles = 200;
  localparam int unsigned TriggerHoldCycles = 5;
  localparam real AccuracyTargetDb = 66.0;
  localparam real AxialTargetWavelengths = 0.125;
  localparam real LateralTarget = 0.03;
  localparam real AccumulatorFull = 8388607.0;
  localparam real TieWindow = 0.01;

  // the gap is placed before the trigger's APB write, which a shorter gap would overtake
  localparam int unsigned ValidGapMinFrames = 7;
  localparam longint unsigned ValidGapLead = 8;

  // one frame with afe_valid_i low in a window is a frame-rate error that aborts the firing
  localparam int unsigned AbortGapFrames = 1;
  localparam int MaxDepthCount = 2048;
  localparam longint unsigned StatusReadLead = 40;

  // firing outcomes of a case with aborts
  localparam int unsigned OutcomeWritten = 0;
  localparam int unsigned OutcomeAborted = 1;
  localparam int unsigned OutcomeGroupInvalid = 2;

  // abort causes and layout of a case's firings.hex
  localparam int unsigned CauseFrameRate = 1;
  localparam int unsigned CauseAfeReset = 2;
  localparam int unsigned SummaryWords = 8;
  localparam int unsigned AfeResetFrames = 3;
  localparam int unsigned AfeResumeFrames = 6;

  // frame period limits of the wandering AFE clock, inside 9 to 11 core periods
  localparam int unsigned AfeWanderMin = 92 * CorePeriodPs / 10;
  localparam int unsigned AfeWanderMax = 108 * CorePeriodPs / 10;

  typedef struct {
    int gap;
    bit external;
    int partner;
    bit compare_previous;
  } firing_plan_t;

  probe_setup_t setup;
  event_words_t event_words;
  event_words_t event_table[NumEvents];
  int unsigned frame_length = 1;
  logic [1:0] pattern_states[NumPatterns][PatternStates];
  window_fit_t fit;
  firing_plan_t plan[$];
  longint unsigned ring_base = DefaultRingBase;
  int unsigned ring_bytes = DefaultRingBytes;
  int unsigned state_length = 42;
  int unsigned tr_lead = 10;
  int unsigned tr_lag = 20;
  int unsigned tgc_delay = 100;
  int unsigned trigger_source = int'(TrigSoftware);
  int unsigned angle_tag = 32'h0123;
  int unsigned seed = 1;
  bit random_mode = 1'b0;
  int unsigned valid_gap = 0;
  int unsigned valid_every = 1;

  // model case
  string case_dir;
  bit have_case = 1'b0;
  logic [31:0] meta[$];
  logic [31:0] setup_pairs[$];
  logic [31:0] firing_words[$];
  logic [31:0] newest_tap_words[$];
  logic [31:0] record_words[$];
  logic [31:0] pulse_words[$];
  logic [31:0] figure_words[$];
  logic [31:0] abort_words[$];
  bit have_aborts = 1'b0;
  logic [31:0] summary_words[$];
  bit have_summary = 1'b0;
  bit group_invalid_pending = 1'b0;
  int unsigned invalid_groups = 0;

  // record lines of every firing, from the line roles and the slot valid bits
  typedef struct {
    int entry;
    int repeat_index;
    logic [MaxLines-1:0] allocated;
    int dropped;
    bit aborted;
    bit sets_invalid;
  } firing_lines_t;

  firing_lines_t firing_lines[$];
  bit track_lines = 1'b0;
  bit have_rtb = 1'b0;
  int unsigned rejected_writes = 0;
  int unsigned skipped_entries = 0;
  int unsigned line_drops = 0;
  int unsigned line_invalid_firings = 0;

  longint unsigned frames_done = 0;
  longint unsigned records_done = 0;
  logic [31:0] previous_samples[$];

  // focused event of the test plan
  task automatic own_setup();
    focused_event_t ev;
    logic [1:0] states[$];
    setup = linear_hann_setup(0.3);
    ev = '{focus_x_mm: 0.0, focus_z_mm: 40.0, lines: 1, line_step_mm: 0.0, dec4: 1'b1,
           ch128: 1'b1, start_mm: 2.0, end_mm: 80.0, surface_mm: 0.0, fnum: 1.5,
           first_element: 0, last_element: NumChannels - 1, pattern: 0, window: 0, shift: 2,
           angle: angle_tag, firings: 1, directivity_cos: 0.0};
    event_words = encode_focused(setup, ev, fit);
    $display("event: d_0 %0d, %0d samples, %0d live taps, window margins %0d newest %0d oldest",
             ev_first_sample(event_words), ev_count(event_words), fit.live_taps,
             fit.newest_margin, fit.oldest_margin);
    if (fit.oldest_margin < 0) dv_error("event taps do not fit the 512-sample window");

    u_fw.probe_load(setup);
    u_fw.window_load(setup, 0);
    states = '{rkb_pkg::PulsePositive, rkb_pkg::PulseNegative, rkb_pkg::PulsePositive,
               rkb_pkg::PulseNegative, rkb_pkg::PulseEnd};
    u_fw.pattern_load(0, states);
    foreach (states[k]) pattern_states[0][k] = states[k];
    u_fw.write_reg(RegStateLength, state_length);
    u_fw.write_reg(RegTrLead, tr_lead);
    u_fw.write_reg(RegTrLag, tr_lag);
    u_fw.write_reg(RegTgcDelay, tgc_delay);
    u_fw.write_reg(RegProbeEnd0X, setup.elem_x[0]);
    u_fw.write_reg(RegProbeEnd1X, setup.elem_x[NumChannels-1]);
    u_fw.seq_event(0, event_words);
    u_fw.write_reg(RegFrameLen, 1);
    u_fw.ring_setup(ring_base, ring_bytes);
    u_fw.seq_commit();
    u_fw.wait_commit();
    u_fw.trig_arm(trigger_source);
  endtask

  // the register words a case writes, decoded for the testbench's own checks
  function automatic void decode_case_setup();
    logic [ApbAddrW-1:0] addr;
    logic [31:0] data;
    int index;
    setup = default_setup();
    for (int n = 0; n < NumEvents; n++)
    for (int k = 0; k < EventWords; k++) event_table[n][k] = '0;
    for (int p = 0; p + 1 < setup_pairs.size(); p += 2) begin
      addr = setup_pairs[p][ApbAddrW-1:0];
      data = setup_pairs[p+1];
      index = int'(addr);
      if (addr >= TableElementBase && addr < TableWindowBase) begin
        index = (int'(addr) - int'(TableElementBase)) / 16;
        case ((int'(addr) / 4) % 4)
          0: setup.elem_x[index] = int'(data);
          1: setup.elem_z[index] = int'(data);
          2: begin
            setup.normal_x[index] = int'($signed(data[15:0]));
            setup.normal_z[index] = int'($signed(data[31:16]));
          end
          default: ;
        endcase
      end else if (addr >= TableWindowBase && addr < TablePatternBase) begin
        index = (int'(addr) - int'(TableWindowBase)) / 4;
        setup.window[index/WindowTaps][index%WindowTaps] = int'(data[15:0]);
      end else if (addr >= TablePatternBase && addr < TableFirBase) begin
        index = (int'(addr) - int'(TablePatternBase)) / 4;
        pattern_states[index/PatternStates][index%PatternStates] = data[1:0];
      end else if (addr >= TableMapBase && addr < TableMapBase + 16'(4 * NumChannels)) begin
        setup.map[(int'(addr) - int'(TableMapBase))/4] = int'(data[6:0]);
      end else if (addr >= TableEventBase && addr < TableEventActiveBase) begin
        index = (int'(addr) - int'(TableEventBase)) / 4;
        if (is_event_ctrl(addr) && !capacity_accepts(data)) rejected_writes++;
        else event_table[index/EventWords][index%EventWords] = data;
      end else if (addr >= RegDeadMask0 && addr < RegDeadMask0 + 16) begin
        setup.dead[32*((int'(addr)-int'(RegDeadMask0))/4)+:32] = data;
      end else begin
        case (addr)
          RegLensDelay: setup.lens_delay = 32'(data[15:0]);
          RegSoundScale: setup.sound_scale = 32'(data[ScaleW-1:0]);
          RegGroupDelay2: setup.group_delay2 = 32'(data[GroupDelayW-1:0]);
          RegGroupDelay4: setup.group_delay4 = 32'(data[GroupDelayW-1:0]);
          RegStateLength: state_length = data[7:0] == 0 ? 1 : int'(data[7:0]);
          RegTrLead: tr_lead = 32'(data[5:0]);
          RegTrLag: tr_lag = 32'(data[15:0]);
          RegTgcDelay: tgc_delay = 32'(data[15:0]);
          RegRingBaseLo: ring_base = (ring_base & 64'hFF_0000_0000) | 64'(data & 32'hFFFF_F000);
          RegRingBaseHi: ring_base = (ring_base & 64'h00_FFFF_FFFF) | (64'(data[7:0]) << 32);
          RegRingSize: ring_bytes = data & 32'hFFFF_F000;
          RegFrameLen: frame_length = 32'(data[8:0]);
          default: ;
        endcase
      end
    end
    event_words = event_table[0];
    angle_tag = 32'(event_words[EvAngle][15:0]);
  endfunction

  // every unit takes a depth count of 0 as 1 and one above 2048 as 2048
  function automatic event_words_t clamped_count(event_words_t words);
    int count;
    count = ev_count(words);
    if (count < 1) count = 1;
    if (count > MaxDepthCount) count = MaxDepthCount;
    words[EvTiming][27:16] = 12'(count);
    return words;
  endfunction

  function automatic string case_file(string name);
    return {case_dir, "/", name};
  endfunction

  task automatic case_setup();
    if (read_hex_words(case_file("meta.hex"), meta) < 16) $fatal(1, "case: meta.hex unreadable");
    if (meta[0] != 1) $fatal(1, "case: format version %0d", meta[0]);
    if (read_hex_words(case_file("setup.hex"), setup_pairs) != 2 * int'(meta[2]))
      $fatal(1, "case: setup.hex does not hold %0d writes", meta[2]);
    if (read_hex_words(case_file("firing.hex"), firing_words) < NumChannels)
      $fatal(1, "case: firing.hex unreadable");
    if (u_ring.load_reference(case_file("expected.hex")) <= 0)
      $fatal(1, "case: expected.hex unreadable");
    if (u_ring.load_prediction(case_file("quantized.hex"), case_file("tolerance.hex")) <= 0)
      $fatal(1, "case: quantized.hex and tolerance.hex unreadable or of different lengths");
    void'(read_hex_words(case_file("newest_tap.hex"), newest_tap_words));
    if (read_hex_words(case_file("records.hex"), record_words) != 8 * int'(meta[4]))
      $fatal(1, "case: records.hex does not hold %0d records", meta[4]);
    if (read_hex_words(case_file("pulses.hex"), pulse_words) != int'(meta[10]))
      $fatal(1, "case: pulses.hex does not hold %0d firings", meta[10]);
    if (read_hex_words(case_file("figures.hex"), figure_words) != 8 * int'(meta[12]))
      $fatal(1, "case: figures.hex does not hold %0d figures", meta[12]);

    // DROP_COUNT, GROUP_INVALID events and aborts of the model, then each firing's outcome
    have_aborts = read_hex_words(case_file("aborts.hex"), abort_words) >= 0;
    if (have_aborts && abort_words.size() != 3 + int'(meta[10]))
      $fatal(1, "case: aborts.hex does not hold the outcomes of %0d firings", meta[10]);

    // a case with RTB events or skipped entries sums up every firing's record lines
    have_summary = read_hex_words(case_file("firings.hex"), summary_words) >= 0;
    if (have_summary && summary_words.size() != SummaryWords * (1 + int'(meta[10])))
      $fatal(1, "case: firings.hex does not hold %0d firings", meta[10]);
    u_afe.load_frames(case_file("frames.hex"));
    if (u_afe.frame_words.size() != NumChannels * int'(meta[1]))
      $fatal(1, "case: frames.hex holds %0d words", u_afe.frame_words.size());
    trigger_source = meta[9];
    if (meta[7] != FrameToFifoCycles)
      dv_error($sformatf("case expects latency %0d", meta[7]));
    decode_case_setup();
    plan_record_lines();
    fit = fit_window(setup, clamped_count(event_words), -2, 8);
    if (fit.first_sample != ev_first_sample(event_words))
      $display("case places d_0 at %0d, the testbench rule at %0d", ev_first_sample(event_words),
               fit.first_sample);
    u_fw.replay_setup(setup_pairs);
  endtask

  // the record lines of every firing follow from the specification's line roles and slot
  // valid bits; the case's records, drops and GROUP_INVALID events must agree with them
  function automatic void plan_record_lines();
    logic [NumSlots-1:0] valid;
    firing_lines_t lines;
    event_words_t words;
    bit last_kept;
    bit released_invalid;
    int firing;
    int repeats;
    int record;
    int mismatches;

    valid = '0;
    firing = 0;
    for (int entry = 0; entry < int'(frame_length); entry++) begin
      words = clamped_count(event_table[entry]);
      if (ev_lines(words) == 0) begin
        skipped_entries++;
        continue;
      end
      if (ev_rtb(words)) have_rtb = 1'b1;
      repeats = words[EvCtrl][18:11] == 0 ? 1 : int'(words[EvCtrl][18:11]);
      for (int r = 0; r < repeats; r++) begin
        lines.entry = entry;
        lines.repeat_index = r;
        first_slot_lines(words, valid, lines.allocated, lines.dropped, last_kept);
        lines.aborted = have_aborts && firing < int'(meta[10]) &&
            abort_words[3+firing] == OutcomeAborted;
        lines.sets_invalid = lines.dropped != 0 || (lines.aborted && last_kept);
        drain_lines(words, lines.aborted, valid);
        line_drops += lines.dropped;
        if (lines.aborted) line_drops += $countones(lines.allocated);
        if (lines.sets_invalid) line_invalid_firings++;

        // the rule of release 1.0 for an event with rtb clear
        if (have_aborts && !ev_rtb(words) && firing < int'(meta[10])) begin
          released_invalid = abort_words[3+firing] == OutcomeGroupInvalid ||
              (lines.aborted && words[EvCtrl][10:9] == 2'(CompoundLast));
          if (released_invalid != lines.sets_invalid)
            dv_error($sformatf("firing %0d: outcome %0d in the case, GROUP_INVALID %0b from the slot bits",
                               firing, abort_words[3+firing], lines.sets_invalid));
        end
        if (have_summary) check_summary(firing, lines);
        firing_lines.push_back(lines);
        firing++;
      end
    end
    track_lines = have_aborts || have_rtb || skipped_entries != 0 || rejected_writes != 0;
    if (firing != int'(meta[10]))
      dv_error($sformatf("%0d firings in the event table, the case has %0d", firing, meta[10]));
    $display("record lines: %0d firings, %0d lines dropped for a clear slot bit or an abort, %0d firings set GROUP_INVALID, %0d entries skipped, %0d control words rejected",
             firing, line_drops, line_invalid_firings, skipped_entries, rejected_writes);

    // every record of the case, in firing and line order
    record = 0;
    mismatches = 0;
    foreach (firing_lines[f]) begin
      if (firing_lines[f].aborted) continue;
      words = clamped_count(event_table[firing_lines[f].entry]);
      for (int l = 0; l < MaxLines; l++) begin
        if (!firing_lines[f].allocated[l]) continue;
        if (record >= int'(meta[4]) ||
            record_words[8*record] != 32'(firing_lines[f].entry) ||
            record_words[8*record+1] != 32'(header_line(words, l)) ||
            record_words[8*record+2] != 32'(firing_lines[f].repeat_index) ||
            record_words[8*record+3] != 32'(record_flags(words, l)) ||
            record_words[8*record+4][15:0] != words[EvAngle][15:0] ||
            record_words[8*record+5] != 32'(ev_count(words)) ||
            record_words[8*record+6] != 32'(ev_first_sample(words))) begin
          mismatches++;
          if (mismatches <= 8)
            $display("record %0d: event %0d line %0d firing %0d flags %0h from the roles, case %s",
                     record, firing_lines[f].entry, header_line(words, l),
                     firing_lines[f].repeat_index, record_flags(words, l),
                     record < int'(meta[4]) ?
                         $sformatf("event %0d line %0d firing %0d flags %0h", record_words[8*record],
                                   record_words[8*record+1], record_words[8*record+2],
                                   record_words[8*record+3]) : "has no more records");
        end
        record++;
      end
    end
    if (record != int'(meta[4]) || mismatches != 0) begin
      if (track_lines)
        dv_error($sformatf("%0d records from the line roles, %0d in the case, %0d differ", record,
                           meta[4], mismatches));
      else
        $display("note: %0d records from the line roles, %0d in the case, %0d differ", record,
                 meta[4], mismatches);
    end
    if (have_summary && (summary_words[0] != line_drops || summary_words[1] != line_invalid_firings ||
                         summary_words[3] != skipped_entries))
      dv_error($sformatf("firings.hex gives DROP_COUNT %0d, %0d GROUP_INVALID firings and %0d skipped entries, the slot bits %0d, %0d and %0d",
                         summary_words[0], summary_words[1], summary_words[3], line_drops,
                         line_invalid_firings, skipped_entries));
    if (have_aborts && (line_drops != abort_words[0] || line_invalid_firings != abort_words[1]))
      dv_error($sformatf("slot bits give DROP_COUNT %0d and %0d GROUP_INVALID firings, the case %0d and %0d",
                         line_drops, line_invalid_firings, abort_words[0], abort_words[1]));
  endfunction

  // one firing of firings.hex: event, firing, outcome, abort cause, records, lines dropped
  // for a clear slot bit, lines dropped by the abort, GROUP_INVALID
  function automatic void check_summary(int firing, firing_lines_t lines);
    int base;
    int allocated;
    base = int'(SummaryWords) * (1 + firing);
    allocated = $countones(lines.allocated);
    if (summary_words[base] != 32'(lines.entry) ||
        summary_words[base+1] != 32'(lines.repeat_index) ||
        summary_words[base+4] != 32'(lines.aborted ? 0 : allocated) ||
        summary_words[base+5] != 32'(lines.dropped) ||
        summary_words[base+6] != 32'(lines.aborted ? allocated : 0) ||
        summary_words[base+7] != 32'(lines.sets_invalid))
      dv_error($sformatf("firing %0d: firings.hex gives event %0d firing %0d, %0d records, %0d and %0d lines dropped, GROUP_INVALID %0d, the slot bits event %0d firing %0d, %0d, %0d and %0d, %0b",
                         firing, summary_words[base], summary_words[base+1],
                         summary_words[base+4], summary_words[base+5], summary_words[base+6],
                         summary_words[base+7], lines.entry, lines.repeat_index,
                         lines.aborted ? 0 : allocated, lines.dropped,
                         lines.aborted ? allocated : 0, lines.sets_invalid));
  endfunction

  function automatic int abort_cause(int firing);
    if (!have_summary) return CauseFrameRate;
    return int'(summary_words[SummaryWords*(1+firing)+3]);
  endfunction

  typedef struct packed {
    int offset;
    logic [1:0] state;
  } pattern_change_t;

  pattern_change_t pattern_changes[$];
  int pattern_length;

  // level changes of a pattern relative to the firing time, ending at the zero level
  function automatic void build_pattern(int pattern);
    logic [1:0] level;
    pattern_changes.delete();
    level = rkb_pkg::PulseZero;
    pattern_length = PatternStates;
    for (int k = 0; k < PatternStates; k++) begin
      if (pattern_states[pattern][k] == rkb_pkg::PulseEnd) begin
        pattern_length = k;
        break;
      end
      if (pattern_states[pattern][k] != level)
        pattern_changes.push_back('{offset: k * int'(state_length),
                                    state: pattern_states[pattern][k]});
      level = pattern_states[pattern][k];
    end
    if (level != rkb_pkg::PulseZero)
      pattern_changes.push_back('{offset: pattern_length * int'(state_length),
                                  state: rkb_pkg::PulseZero});
  endfunction

  function automatic bit pattern_matches(int channel, longint start, int pattern);
    if (u_pulser.changes[channel].size() != pattern_changes.size()) return 1'b0;
    foreach (pattern_changes[k]) begin
      if (u_pulser.changes[channel][k].state != pattern_changes[k].state ||
          longint'(u_pulser.changes[channel][k].cycle) - start != longint'(pattern_changes[k].offset))
        return 1'b0;
    end
    return 1'b1;
  endfunction

  // pulser against the firing rule of the specification
  task automatic check_pulser(longint unsigned first_pulse, int event_index = 0);
    channel_int_t expected;
    real exact;
    real fraction;
    longint start;
    int latest;
    int firing_channels;
    int pattern_index;
    pattern_index = int'(event_words[EvCtrl][20:19]);
    build_pattern(pattern_index);
    expected = firing_times(setup, event_words);
    latest = 0;
    firing_channels = 0;
    for (int c = 0; c < NumChannels; c++) begin
      if (have_case && int'(firing_words[NumChannels*event_index+c]) != expected[c])
        dv_error($sformatf("channel %0d: firing time %0d in the case, %0d here", c,
                           int'(firing_words[NumChannels*event_index+c]), expected[c]));
      if (expected[c] < 0) begin
        if (u_pulser.changes[c].size() != 0)
          dv_error($sformatf("channel %0d fired, its element does not", c));
        continue;
      end
      firing_channels++;
      if (u_pulser.changes[c].size() == 0 || pattern_changes.size() == 0) begin
        dv_error($sformatf("channel %0d never left the zero level", c));
        continue;
      end
      start = longint'(u_pulser.changes[c][0].cycle) - longint'(pattern_changes[0].offset) -
          longint'(first_pulse);
      if (start != longint'(expected[c])) begin
        exact = event_firing_real(setup, event_words, c);
        fraction = exact - $floor(exact);
        if (!(fraction > 0.5 - TieWindow && fraction < 0.5 + TieWindow &&
              (start == longint'($floor(exact)) || start == longint'($floor(exact)) + 1)))
          dv_error($sformatf("channel %0d: first pulse at T + %0d, expected T + %0d (%0.3f)", c,
                             start, expected[c], exact));
      end
      if (expected[c] > latest) latest = expected[c];
      if (!pattern_matches(c, start + longint'(first_pulse), pattern_index))
        dv_error($sformatf("channel %0d: pattern played as %0d changes, expected %0d", c,
                           u_pulser.changes[c].size(), pattern_changes.size()));
    end
    if (have_case && event_index == 0 && firing_channels != int'(meta[8]))
      dv_error($sformatf("%0d firing channels, case says %0d", firing_channels, meta[8]));

    if (u_pulser.trig_cycles.size() != 1 || u_pulser.trig_cycles[0] != longint'(first_pulse))
      dv_error($sformatf("trig_o pulses %0d, first pulse due in cycle %0d",
                         u_pulser.trig_cycles.size(), first_pulse));
    if (u_pulser.tgc_cycles.size() != 1 ||
        u_pulser.tgc_cycles[0] != longint'(first_pulse + 64'(tgc_delay)))
      dv_error($sformatf("tgc_start_o pulses %0d, due in cycle %0d", u_pulser.tgc_cycles.size(),
                         first_pulse + 64'(tgc_delay)));
    if (u_pulser.tr_rise_cycles.size() != 1 ||
        u_pulser.tr_rise_cycles[0] != longint'(first_pulse - 64'(tr_lead)))
      dv_error($sformatf("tr_o rises %0d times, due high from cycle %0d",
                         u_pulser.tr_rise_cycles.size(), first_pulse - 64'(tr_lead)));
    if (u_pulser.tr_fall_cycles.size() != 1 ||
        u_pulser.tr_fall_cycles[0] != longint'(first_pulse + 64'(latest) +
                                               64'(pattern_length * int'(state_length)) +
                                               64'(tr_lag)))
      dv_error($sformatf("tr_o falls %0d times (first in cycle %0d), due low from cycle %0d",
                         u_pulser.tr_fall_cycles.size(),
                         u_pulser.tr_fall_cycles.size() != 0 ? u_pulser.tr_fall_cycles[0] : 0,
                         first_pulse + 64'(latest) +
                         64'(pattern_length * int'(state_length)) + 64'(tr_lag)));
  endtask

  task automatic drive_external_trigger(longint unsigned sample_edge);
    u_clock.wait_edge(sample_edge - 1);
    trig_in <= 1'b1;
    repeat (TriggerHoldCycles) @(posedge clk);
    trig_in <= 1'b0;
  endtask

  task automatic compare_with_previous(int unsigned offset, bit compare);
    logic [31:0] samples[$];
    int unsigned differences;
    int unsigned word_offset;
    for (int s = 0; s < 2 * ev_count(event_words); s++) begin
      word_offset = (offset + RecordHeaderBytes + 32'(4 * s)) % ring_bytes;
      samples.push_back(memory_read_word(0, ring_base + 64'(word_offset)));
    end
    if (compare) begin
      differences = 0;
      foreach (samples[s]) if (samples[s] != previous_samples[s]) differences++;
      if (differences != 0)
        dv_error($sformatf("%0d sample words differ from the quiet-partner firing",
                           differences));
      else $display("samples identical to the quiet-partner firing");
    end
    previous_samples = samples;
  endtask

  task automatic fire(firing_plan_t step);
    longint unsigned data_origin;
    longint unsigned first_pulse;
    longint unsigned done_edge;
    longint unsigned deadline;
    logic [31:0] ring_write;
    int unsigned record_bytes;
    int unsigned start_offset;
    int offset_to_pulse;
    int wait_limit;

    if (step.external != (trigger_source == int'(TrigExternal))) begin
      u_fw.stop_and_wait();
      trigger_source = step.external ? int'(TrigExternal) : int'(TrigSoftware);
      u_fw.trig_arm(trigger_source);
      repeat (SettleCycles) @(posedge clk);
    end
    u_casc.configure(partner_e'(step.partner), 2, 2);
    u_pulser.clear();

    // frame grid: the data origin frame is sampled just before edge data_origin
    data_origin = u_afe.last_sample_edge() + 64'(CyclesPerFrame) *
        ((cycle + 64'(PlanMargin) - u_afe.last_sample_edge()) / 64'(CyclesPerFrame) + 1);
    offset_to_pulse = 2 + int'(CyclesPerFrame) - step.gap;
    first_pulse = data_origin + longint'(offset_to_pulse);
    u_afe.frame_origin = u_afe.frame_at_edge(data_origin);

    u_latency.expect_firing(ev_dec(event_words), ev_first_sample(event_words),
                            ev_count(event_words));
    u_ring.expect_record(0, 0, 0, 0, longint'(frames_done), int'($signed(16'(angle_tag))),
                         ev_count(event_words), ev_first_sample(event_words));

    if (step.external) begin
      drive_external_trigger(first_pulse - 64'(ExternalTriggerToPulse));
    end else begin
      u_fw.soft_trigger(done_edge, first_pulse - 64'(SoftTriggerToPulse) - 2);
      if (done_edge != first_pulse - 64'(SoftTriggerToPulse))
        dv_error($sformatf("CMD write done at edge %0d, planned %0d", done_edge,
                           first_pulse - 64'(SoftTriggerToPulse)));
    end

    // the record is complete when RING_WRITE moves past it
    record_bytes = RecordAlignBytes * record_units(ev_count(event_words));
    start_offset = u_ring.read_offset;
    wait_limit = 60 * (ev_first_sample(event_words) + ev_count(event_words)) + 20000;
    deadline = cycle + 64'(wait_limit);
    do begin
      repeat (PollCycles) @(posedge clk);
      u_fw.read_reg(RegRingWrite, ring_write);
    end while (ring_write != (start_offset + record_bytes) % ring_bytes && cycle < deadline);
    if (ring_write != (start_offset + record_bytes) % ring_bytes)
      dv_error($sformatf("RING_WRITE 0x%0h, expected 0x%0h", ring_write,
                         (start_offset + record_bytes) % ring_bytes));

    if (u_latency.entries.size() == 0 || u_latency.trig_cycle != longint'(first_pulse))
      dv_error($sformatf("first pulse in cycle %0d, planned %0d", u_latency.trig_cycle,
                         first_pulse));
    else if (u_afe.wander_step_ps == 0 &&
             u_latency.entries[0] - longint'(first_pulse) != longint'(step.gap))
      dv_error($sformatf("sample 0 entered %0d cycles after the first pulse, planned %0d",
                         u_latency.entries[0] - longint'(first_pulse), step.gap));
    $display("firing %0d: first pulse in cycle %0d, sample 0 %0d cycles later, tc %0d",
             frames_done, first_pulse, u_latency.entries[0] - longint'(first_pulse),
             u_latency.entries[0] - longint'(first_pulse) - longint'(CrossingCycles));
    check_pulser(first_pulse);
    void'(u_ring.check_until(ring_write));
    compare_with_previous(start_offset, step.compare_previous);
    u_fw.write_reg(RegRingRead, ring_write);
    frames_done++;
    records_done++;

    // event 0 of the next frame is prepared after the frame boundary
    repeat (PrepareMaxCycles) @(posedge clk);
  endtask

  // distance of each sample's newest live tap below its due sample, from the model
  function automatic void report_newest_taps();
    int gap_min;
    int gap_max;
    int at_due;
    gap_min = -1;
    gap_max = -1;
    at_due = 0;
    foreach (newest_tap_words[k]) begin
      if (newest_tap_words[k] == 32'hFFFF_FFFF) continue;
      if (gap_min < 0) begin
        gap_min = int'(newest_tap_words[k]);
        gap_max = gap_min;
      end
      if (int'(newest_tap_words[k]) < gap_min) gap_min = int'(newest_tap_words[k]);
      if (int'(newest_tap_words[k]) > gap_max) gap_max = int'(newest_tap_words[k]);
      if (newest_tap_words[k] == 0) at_due++;
    end
    $display("newest live tap below d_j: %0d to %0d IQ samples, %0d of %0d samples at d_j",
             gap_min, gap_max, at_due, newest_tap_words.size());
  endfunction

  // afe_valid_i low for one frame in the middle of the window, once the firing's first
  // slot has reached the DMA FIFO and allocated its records, so that the frame-rate error
  // aborts it after the allocation; later frames, and with them later firings, move by a frame
  task automatic abort_firing(event_words_t words, int firing, longint unsigned first_pulse,
                              bit allocates = 1'b1, int cause = CauseFrameRate);
    int middle;
    longint unsigned limit;
    middle = ev_dec(words) * (ev_first_sample(words) + ev_count(words) / 2) + ev_dec(words) - 1;
    limit = first_pulse + 64'(12 * (longint'(middle) + 1) + 1000);
    while (u_latency.frames_since_sample0() <= middle && cycle < limit) @(posedge clk);
    if (u_latency.frames_since_sample0() <= middle)
      dv_error($sformatf("firing %0d: frame %0d of the window never entered", firing, middle));
    if (allocates && u_latency.writes_in_firing == 0)
      dv_error($sformatf("firing %0d: no sample reached the DMA FIFO before frame %0d", firing,
                         middle));
    if (cause == CauseAfeReset) begin
      afe_reset_abort(firing, middle);
      return;
    end
    u_afe.valid_gap_frames = AbortGapFrames;
    repeat ((AbortGapFrames + 2) * CyclesPerFrame) @(posedge clk);
    $display("firing %0d: afe_valid_i low for %0d frame after frame %0d, %0d samples in the DMA FIFO",
             firing, AbortGapFrames, middle, u_latency.writes_in_firing);
  endtask

  // the frame clock runs on through the reset, so later firings keep the case's frame grid;
  // the frames of the reset and the three edges after its release never enter
  task automatic afe_reset_abort(int firing, int middle);
    entry_check = 1'b0;
    u_afe.reset_assert();
    repeat (AfeResetFrames * CyclesPerFrame) @(posedge clk);
    u_afe.reset_release();
    repeat (AfeResumeFrames * CyclesPerFrame) @(posedge clk);
    entry_check = 1'b1;
    $display("firing %0d: AFE reset for %0d frames after frame %0d, %0d samples in the DMA FIFO",
             firing, AfeResetFrames, middle, u_latency.writes_in_firing);
  endtask

  // GROUP_INVALID before each trigger, after the previous firing has drained: set only
  // once a firing has dropped a line for a clear slot bit or been aborted with a line of
  // role last, and cleared again after each read
  task automatic group_status(int firing, longint unsigned first_pulse);
    logic [31:0] status;
    if (firing == 0) return;
    u_clock.wait_edge(first_pulse - SoftTriggerToPulse - StatusReadLead);
    u_fw.read_reg(RegIntStatus, status);
    $display("before firing %0d: INT_STATUS 0x%03h", firing, status);
    if (status[IntGroupInvalid] != group_invalid_pending)
      dv_error($sformatf("before firing %0d: GROUP_INVALID %0b, expected %0b", firing,
                         status[IntGroupInvalid], group_invalid_pending));
    if (status[IntGroupInvalid]) u_fw.write_reg(RegIntStatus, 32'(1) << IntGroupInvalid);
    group_invalid_pending = 1'b0;
  endtask

  // every firing of a model case at its own first pulse, one data origin for all
  task automatic run_case();
    longint unsigned data_origin;
    longint unsigned first_pulse;
    longint unsigned done_edge;
    longint unsigned entry_expected;
    logic [31:0] ring_write;
    int unsigned total_bytes;
    int firing;
    int entry;
    int repeat_index;
    int repeats;
    int wait_limit;
    event_words_t words;
    int pattern_cycles;
    int latest;
    longint unsigned gap_shift;
    int listed_events;
    int event_row;

    for (int r = 0; r < int'(meta[4]); r++)
      u_ring.expect_record(int'(record_words[8*r]), int'(record_words[8*r+1]),
                           int'(record_words[8*r+2]), int'(record_words[8*r+3]),
                           longint'(frames_done), int'($signed(record_words[8*r+4][15:0])),
                           int'(record_words[8*r+5]), int'(record_words[8*r+6]));
    total_bytes = 0;
    for (int r = 0; r < int'(meta[4]); r++) total_bytes += RecordAlignBytes * record_words[8*r+7];

    data_origin = u_afe.last_sample_edge() + 64'(CyclesPerFrame) *
        ((cycle + 64'(PlanMargin) - u_afe.last_sample_edge()) / 64'(CyclesPerFrame) + 1);
    u_afe.frame_origin = u_afe.frame_at_edge(data_origin);

    firing = 0;
    gap_shift = 0;

    // firing.hex may leave out the entries skipped at preparation
    listed_events = 0;
    for (entry = 0; entry < int'(frame_length); entry++) begin
      words = clamped_count(event_table[entry]);
      if (ev_lines(words) == 0) continue;
      event_row = firing_words.size() >= NumChannels * frame_length ? entry : listed_events;
      repeats = words[EvCtrl][18:11] == 0 ? 1 : int'(words[EvCtrl][18:11]);
      for (repeat_index = 0; repeat_index < repeats; repeat_index++) begin
        first_pulse = data_origin + 64'(pulse_words[firing]) + gap_shift;

        // afe_valid_i low from the frame that would have been sample 0, so that the first
        // frame after the gap is sample 0 and every firing sees the case's data
        if (valid_gap != 0) begin
          entry_expected = data_origin + 2 + 64'(CyclesPerFrame) *
              ((first_pulse - data_origin - 2) / 64'(CyclesPerFrame) + 1);
          u_clock.wait_edge(entry_expected - FrameEntryDelay - ValidGapLead);
          u_afe.valid_gap_frames = valid_gap;
          gap_shift += 64'(CyclesPerFrame * valid_gap);
          first_pulse += 64'(CyclesPerFrame * valid_gap);
        end
        if (track_lines) group_status(firing, first_pulse);

        // every slot of a firing that allocates records reaches the DMA FIFO
        if (track_lines)
          u_latency.expect_firing(ev_dec(words), ev_first_sample(words), ev_count(words),
                                  !firing_lines[firing].aborted &&
                                  firing_lines[firing].allocated != '0);
        else
          u_latency.expect_firing(ev_dec(words), ev_first_sample(words), ev_count(words),
                                  words[EvCtrl][10:9] == 2'(CompoundNone) ||
                                  words[EvCtrl][10:9] == 2'(CompoundLast));
        u_pulser.clear();
        u_fw.soft_trigger(done_edge, first_pulse - 64'(SoftTriggerToPulse) - 2);
        if (done_edge != first_pulse - 64'(SoftTriggerToPulse))
          dv_error($sformatf("CMD write done at edge %0d, planned %0d", done_edge,
                             first_pulse - 64'(SoftTriggerToPulse)));

        // the pattern has played once the latest element's states are over
        event_words = words;
        latest = 0;
        for (int c = 0; c < NumChannels; c++)
          if (int'(firing_words[NumChannels*event_row+c]) > latest)
            latest = int'(firing_words[NumChannels*event_row+c]);
        build_pattern(int'(words[EvCtrl][20:19]));
        pattern_cycles = latest + pattern_length * int'(state_length) + int'(tr_lag) + PlanMargin;
        u_clock.wait_edge(first_pulse + 64'(pattern_cycles));
        entry_expected = data_origin + 2 + 64'(CyclesPerFrame) *
            ((first_pulse - data_origin - 2) / 64'(CyclesPerFrame) + 1);
        if (u_latency.entries.size() == 0 || u_latency.entries[0] != longint'(entry_expected))
          dv_error($sformatf("firing %0d: sample 0 entered in cycle %0d, expected %0d", firing,
                             u_latency.entries.size() != 0 ? u_latency.entries[0] : 0,
                             entry_expected));
        $display("firing %0d (event %0d): first pulse in cycle %0d, tc %0d", firing, entry,
                 first_pulse, longint'(entry_expected - first_pulse) - longint'(CrossingCycles));
        check_pulser(first_pulse, event_row);
        if (have_aborts && abort_words[3+firing] == OutcomeAborted) begin
          abort_firing(words, firing, first_pulse, firing_lines[firing].allocated != '0,
                       abort_cause(firing));
          if (abort_cause(firing) != CauseAfeReset)
            gap_shift += 64'(CyclesPerFrame * AbortGapFrames);
        end

        // a line of role last that finds its slot bit clear, or an abort of a firing with
        // such a line still allocated, sets GROUP_INVALID
        if (track_lines && firing_lines[firing].sets_invalid) begin
          group_invalid_pending = 1'b1;
          invalid_groups++;
        end
        firing++;
      end
      listed_events++;
    end

    wait_limit = 60 * (ev_first_sample(words) + ev_count(words)) + 20000;
    do begin
      repeat (PollCycles) @(posedge clk);
      u_fw.read_reg(RegRingWrite, ring_write);
      wait_limit -= PollCycles;
    end while (ring_write != total_bytes % ring_bytes && wait_limit > 0);
    if (ring_write != total_bytes % ring_bytes)
      dv_error($sformatf("RING_WRITE 0x%0h, expected 0x%0h", ring_write,
                         total_bytes % ring_bytes));
    void'(u_ring.check_until(ring_write));
    frames_done++;
    records_done += longint'(meta[4]);
    if (valid_gap != 0 || valid_every > 1) begin
      $display("afe_valid_i low on %0d frame clock edges", u_afe.valid_low_edges);
      if (u_afe.valid_low_edges == 0) dv_error("afe_valid_i never went low");
    end
  endtask

  // point figures, accumulator use and saturation of a model case
  task automatic report_case_levels();
    logic [31:0] saturated;
    u_ring.measure_figures(figure_words, AxialTargetWavelengths, LateralTarget);
    $display("accumulator: model peak %0d of %0.0f (%0.1f dB below full scale), output peak %0.0f",
             meta[13], AccumulatorFull, 20.0 * $log10(AccumulatorFull / real'(meta[13] + 1)),
             u_ring.output_peak);
    u_fw.read_reg(RegSaturationCount, saturated);
    $display("saturation count %0d", saturated);

    // meta word 16, where a case has it, counts the slots in which the model saturates the
    // line sum or the accumulator; slots launch in separate cycles, so each adds at least one
    if (meta.size() > 16) begin
      $display("model saturates %0d slots", meta[16]);
      if (saturated < meta[16])
        dv_error($sformatf("SAT_COUNT %0d, the model saturates %0d slots", saturated, meta[16]));
    end
  endtask

  function automatic void build_plan();
    firing_plan_t step;
    int firings;
    if (!random_mode) begin
      plan = '{
        '{gap: 1, external: 1'b0, partner: 0, compare_previous: 1'b0},
        '{gap: 1, external: 1'b0, partner: 2, compare_previous: 1'b1},
        '{gap: 5, external: 1'b0, partner: 1, compare_previous: 1'b0},
        '{gap: 10, external: 1'b0, partner: 0, compare_previous: 1'b0},
        '{gap: 7, external: 1'b1, partner: 0, compare_previous: 1'b0}
      };
      return;
    end
    firings = 4;
    for (int k = 0; k < firings; k++) begin
      step.gap = 1 + int'($urandom(seed) % CyclesPerFrame);
      seed = $urandom(seed);
      step.external = k == firings - 1;
      step.partner = k == 0 ? 0 : 2;
      step.compare_previous = 1'b0;
      plan.push_back(step);
    end
  endfunction

  // a marked tap that takes the other rounding may cross the window edge either way, so
  // each one whose window test changes widens the accepted count by one
  task automatic check_out_of_window();
    logic [31:0] seen;
    longint expected;
    longint slack;
    expected = have_case ? longint'(meta[14]) : 0;
    slack = have_case ? longint'(meta[15]) : 0;
    u_fw.read_reg(RegOutOfWindowCount, seen);
    $display("OOW_COUNT %0d, model %0d, %0d marked taps change their window test", seen,
             expected, slack);
    if (longint'(seen) < expected - slack || longint'(seen) > expected + slack)
      dv_error($sformatf("OOW_COUNT %0d outside the model's %0d plus or minus %0d", seen,
                         expected, slack));
  endtask

  task automatic check_counters();
    logic [31:0] drops;
    logic [31:0] aborts;
    logic [31:0] int_expected;
    logic [31:0] int_checked;
    drops = have_aborts ? abort_words[0] : track_lines ? 32'(line_drops) : 0;
    aborts = have_aborts ? abort_words[2] : 0;
    int_checked = (32'(1) << IntAxiError) | (32'(1) << IntDrop) | (32'(1) << IntAfeError) |
        (32'(1) << IntCascadeError);
    int_expected = aborts != 0 ? 32'(1) << IntAfeError : 0;
    if (track_lines) begin
      int_checked |= 32'(1) << IntGroupInvalid;
      if (group_invalid_pending) int_expected |= 32'(1) << IntGroupInvalid;
    end
    if (have_aborts) begin
      $display("model: %0d lines dropped, %0d invalid groups, %0d aborted firings", drops,
               abort_words[1], aborts);
      if (invalid_groups != abort_words[1])
        dv_error($sformatf("%0d firings set GROUP_INVALID, the model says %0d",
                           invalid_groups, abort_words[1]));
    end
    u_fw.read_expect(RegFrameCount, 32'(frames_done));
    u_fw.read_expect(RegSequence, 32'(records_done));
    u_fw.read_expect(RegDropCount, drops);
    u_fw.read_expect(RegOverflowCount, 0);
    u_fw.read_expect(RegRejectCount, 32'(rejected_writes + skipped_entries));
    u_fw.read_expect(RegMissedTrigCount, 0);
    check_out_of_window();
    u_fw.read_expect(RegAfeErrorCount, aborts);
    u_fw.read_expect(RegCascadeErrorCount, 0);
    u_fw.read_expect(RegIntStatus, int_expected, 1'b0, int_checked);
  endtask

  initial begin
    int unsigned stall_share;
    int unsigned stall_run;
    for (int p = 0; p < NumPatterns; p++)
    for (int k = 0; k < PatternStates; k++) pattern_states[p][k] = rkb_pkg::PulseZero;
    random_mode = $value$plusargs("seed=%d", seed);
    have_case = $value$plusargs("case=%s", case_dir);
    stall_share = 0;
    stall_run = 1;
    void'($value$plusargs("axi_stall=%d", stall_share));
    void'($value$plusargs("axi_run=%d", stall_run));
    void'($value$plusargs("valid_gap=%d", valid_gap));
    if (valid_gap != 0 && (valid_gap < ValidGapMinFrames || !have_case))
      $fatal(1, "+valid_gap needs a model case and at least %0d frames", ValidGapMinFrames);

    // a faster frame clock with afe_valid_i high on one edge in valid_every keeps the
    // frames 10 core cycles apart on the same sampling grid
    if ($value$plusargs("afe_valid_every=%d", valid_every) && valid_every > 1) begin
      if (AfePeriodPs % valid_every != 0) $fatal(1, "+afe_valid_every=%0d", valid_every);
      u_afe.period_ps = AfePeriodPs / valid_every;
      u_afe.valid_every = valid_every;
    end
    if ($value$plusargs("afe_wander=%d", u_afe.wander_step_ps)) begin
      u_afe.wander_min_ps = AfeWanderMin;
      u_afe.wander_max_ps = AfeWanderMax;
      u_afe.seed = seed + 2;
    end
    u_mem.seed = seed;
    for (int ch = 0; ch < 3; ch++) u_mem.set_stall(ch, stall_share, stall_run);
    u_casc.seed = seed + 1;
    u_afe.source = SourceRamp;
    u_afe.ramp_step = 37;
    u_afe.ramp_channel_step = 101;

    harness_start();
    entry_check = 1'b1;
    if (have_case) case_setup();
    else own_setup();
    u_ring.configure(ring_base, ring_bytes);
    build_plan();
    repeat (SettleCycles) @(posedge clk);

    if (have_case) run_case();
    else foreach (plan[k]) fire(plan[k]);

    check_counters();
    $display("axi: %0d bursts, at most %0d outstanding, stalled cycles AW %0d W %0d B %0d",
             u_mem.bursts_written, u_mem.max_outstanding, u_mem.stall_cycles[0],
             u_mem.stall_cycles[1], u_mem.stall_cycles[2]);
    $display("frame entries every %0d to %0d cycles", entry_period_min, entry_period_max);
    $display("cascade partner sent %0d sums and %0d markers", u_casc.sums_sent,
             u_casc.marks_sent);
    if (newest_tap_words.size() != 0) report_newest_taps();
    void'(u_latency.report());
    if (have_case) report_case_levels();
    void'(u_ring.report(AccuracyTargetDb));
    harness_finish();
  end

endmodule
