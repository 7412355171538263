module tb_top_modes;

  localparam longint unsigned WatchdogCycles = 2500000;

  `include "rkb_dv_top_harness.svh"
  `include "rkb_dv_rtb_plan.svh"

  localparam longint unsigned RingBase = 64'h0_4400_0000;
  localparam int unsigned RingBytes = 32'h0004_0000;
  localparam int unsigned SettleCycles = 2000;
  localparam int unsigned PollCycles = 100;
  localparam int unsigned Phases = CyclesPerFrame;
  localparam int unsigned TimerFirings = 12;
  localparam int unsigned PrfPeriod = 7003;
  localparam int unsigned TgcDelay = 100;
  localparam int unsigned TrLead = 10;
  localparam int unsigned TriggerHoldCycles = 5;
  localparam int unsigned PatternFrames = 300;
  localparam int unsigned MaxTableEvents = 3;
  localparam int unsigned RandomSeed = 11;
  localparam int unsigned LineClasses = 4;
  localparam int unsigned Modes = 4;
  localparam int unsigned RoleTurns = 4;
  localparam int unsigned RearmTriggers = 10;
  localparam int unsigned RearmTriggerPeriod = 3000;
  localparam int unsigned RearmGap = 5;
  localparam int unsigned StopPollCycles = 3000;

  typedef struct {
    event_words_t words[MaxTableEvents];
    int unsigned length;
    string name;
  } table_t;

  probe_setup_t setup;
  window_fit_t fit;
  table_t table_a;
  table_t table_b;
  table_t active;
  int unsigned next_entry = 0;
  longint unsigned frames_done = 0;
  longint unsigned records_done = 0;
  int commit_offset = -1500;
  longint unsigned aborted_lines = 0;
  longint unsigned afe_errors = 0;
  int unsigned random_frames = 0;

  // STOP delays after the ARM; the geometry load sends one beat per channel, so 50 cycles
  // lies within it, and the later delays step through the preparation of event 0 and past it
  int unsigned stop_delays[$] = '{50, 100, 300, 400, 450, 550, 700, 850, 1000, 1300};

  // +rtb gives both tables one RTB group each
  bit rtb = 1'b0;
  logic [RtbSlots-1:0] slot_valid = '0;
  longint unsigned slot_drops = 0;

  // first cycle with irq_o high since the last clear
  longint unsigned irq_cycle_seen = 0;
  always @(posedge clk) if (irq === 1'b1 && irq_cycle_seen == 0) irq_cycle_seen = cycle;

  function automatic event_words_t small_event(int unsigned lines, bit dec4, int unsigned angle);
    focused_event_t ev;
    event_words_t words;
    ev = '{focus_x_mm: 0.0, focus_z_mm: 20.0, lines: lines, line_step_mm: 0.3, dec4: dec4,
           ch128: 1'b1, start_mm: 5.0, end_mm: 5.8, surface_mm: 0.0, fnum: 1.5,
           first_element: 0, last_element: NumChannels - 1, pattern: 0, window: 0, shift: 2,
           angle: angle, firings: 1, directivity_cos: 0.0};
    words = encode_focused(setup, ev, fit);
    if (fit.oldest_margin < 0) dv_error("event taps do not fit the 512-sample window");
    return words;
  endfunction

  task automatic program_geometry();
    logic [1:0] states[$];
    setup = linear_hann_setup(0.3);
    u_fw.probe_load(setup);
    u_fw.window_load(setup, 0);
    states = '{rkb_pkg::PulsePositive, rkb_pkg::PulseNegative, rkb_pkg::PulseEnd};
    u_fw.pattern_load(0, states);
    u_fw.write_reg(RegStateLength, 4);
    u_fw.write_reg(RegTgcDelay, TgcDelay);
    u_fw.write_reg(RegTrLead, TrLead);
    u_fw.write_reg(RegProbeEnd0X, setup.elem_x[0]);
    u_fw.write_reg(RegProbeEnd1X, setup.elem_x[NumChannels-1]);
    u_fw.ring_setup(RingBase, RingBytes);
    u_ring.configure(RingBase, RingBytes);

    // two tables that differ in frame length, line count, decimation and angle tag
    table_a.name = "table A";
    table_a.length = 2;
    table_a.words[0] = small_event(1, 1'b0, 16'h0A00);
    table_a.words[1] = small_event(2, 1'b0, 16'h0A01);
    table_b.name = "table B";
    table_b.length = 3;
    table_b.words[0] = small_event(2, 1'b1, 16'h0B00);
    table_b.words[1] = small_event(1, 1'b0, 16'h0B01);
    table_b.words[2] = small_event(3, 1'b1, 16'h0B02);
    if (rtb) begin
      table_a.length = 3;
      table_b.length = 3;
      for (int e = 0; e < 3; e++) begin
        table_a.words[e] = rtb_event(small_event(4, 1'b0, 16'h0A10 + e), e, 0, 1);
        table_b.words[e] = rtb_event(small_event(4, 1'b1, 16'h0B10 + e), e, 32, 2);
      end
    end
  endtask

  // event n of a three-event group, line 0 at image line base + n x step
  function automatic event_words_t rtb_event(event_words_t words, int index, int base, int step);
    words[EvCtrl][10:9] = index == 0 ? 2'(CompoundFirst) :
        index == 2 ? 2'(CompoundLast) : 2'(CompoundAccumulate);
    words[EvCtrl][RtbBit] = 1'b1;
    words[EvAngle][23:16] = 8'(base + index * step);
    words[EvAngle][28:24] = 5'(step);
    words[EvOriginX] = words[EvOriginX] + 32'(mm_units(0.3 * real'(index * step)));
    fit = fit_window(setup, words, -2, 8);
    words[EvTiming][15:0] = 16'(fit.first_sample);
    return words;
  endfunction

  // record lines of an RTB firing, with the slot valid bits carried across frames
  function automatic void expect_rtb(int unsigned entry, event_words_t words);
    rtb_firing_t plan;
    int unsigned allocated;
    plan = rtb_first_slot(words, slot_valid);
    allocated = 0;
    for (int line = 0; line < plan.record_lines; line++) begin
      if (plan.dropped[line]) continue;
      u_ring.expect_record(int'(entry), plan.image_line[line], 0, plan.flags[line],
                           longint'(frames_done), int'($signed(words[EvAngle][15:0])),
                           ev_count(words), ev_first_sample(words));
      allocated++;
    end
    rtb_drain(words, slot_valid);
    slot_drops += longint'(plan.dropped_count);
    records_done += longint'(allocated);
    u_latency.expect_firing(ev_dec(words), ev_first_sample(words), ev_count(words),
                            allocated != 0);
  endfunction

  // ARM with COMMIT is decided on the frame length after the swap, so the committed table
  // starts; a refusal is an error, and a second ARM then starts so that the later checks run
  task automatic arm_after_reset();
    logic [31:0] status;
    logic [31:0] int_status;
    u_fw.read_reg(RegStatus, status);
    u_fw.read_reg(RegIntStatus, int_status);
    if (!status[StatusRunning] || int_status[IntArmRefused])
      dv_error($sformatf("ARM with COMMIT after reset: STATUS 0x%08h, INT_STATUS 0x%03h, expected running with ARM_REFUSED clear",
                         status, int_status));
    if (!status[StatusRunning]) begin
      u_fw.write_reg(RegIntStatus, 32'(1) << IntArmRefused);
      u_fw.write_reg(RegCmd, CmdArm);
      u_fw.read_expect(RegStatus, 32'h1, 1'b0, 32'h3);
    end
  endtask

  task automatic load_shadow(table_t tbl);
    for (int e = 0; e < int'(tbl.length); e++) u_fw.seq_event(e, tbl.words[e]);
    u_fw.write_reg(RegFrameLen, tbl.length);
  endtask

  // a CMD write whose swap must show on irq_o two cycles after the write completes
  task automatic timed_commit(logic [31:0] command, string label);
    logic [31:0] unused_rdata;
    logic err;
    longint unsigned done_edge;
    longint unsigned irq_cycle;
    u_fw.write_reg(RegIntStatus, 32'(1) << IntCommitDone);
    u_fw.write_reg(RegIntEnable, 32'(1) << IntCommitDone);
    fork
      begin
        u_fw.u_host.apb_transfer(1'b1, RegCmd, command, unused_rdata, err);
        done_edge = u_fw.u_host.last_done_edge;
      end
      begin
        irq_cycle = 0;
        while (irq_cycle == 0 && cycle < 64'(WatchdogCycles)) begin
          @(posedge clk);
          if (irq === 1'b1) irq_cycle = cycle;
        end
      end
    join
    if (err) dv_error($sformatf("%s: PSLVERR", label));
    if (irq_cycle < done_edge + CommitSwapCycles || irq_cycle > done_edge + CommitSwapCycles + 1)
      dv_error($sformatf("%s: COMMIT_DONE on irq_o in cycle %0d, swap due in cycle %0d", label,
                         irq_cycle, done_edge + CommitSwapCycles));
    u_fw.write_reg(RegIntStatus, 32'(1) << IntCommitDone);
    u_fw.write_reg(RegIntEnable, 0);
  endtask

  function automatic int last_frame_of(event_words_t words);
    return ev_dec(words) * (ev_first_sample(words) + ev_count(words) - 1) + ev_dec(words) - 1;
  endfunction

  // expected records and latency of the next firing of the active table
  function automatic event_words_t expect_next(output int unsigned entry);
    event_words_t words;
    int flags;
    bit writes;
    entry = next_entry;
    words = active.words[entry];
    if (ev_rtb(words)) begin
      expect_rtb(entry, words);
      return words;
    end

    // only none and last events write records, a last one flagged as compounded
    writes = words[EvCtrl][10:9] == 2'd0 || words[EvCtrl][10:9] == 2'd3;
    flags = (words[EvCtrl][10:9] == 2'd3 ? 1 : 0) | (words[EvCtrl][28] ? 2 : 0);
    u_latency.expect_firing(ev_dec(words), ev_first_sample(words), ev_count(words), writes);
    if (!writes) return words;
    for (int line = 0; line < ev_lines(words); line++)
      u_ring.expect_record(int'(entry), line, 0, flags, longint'(frames_done),
                           int'($signed(words[EvAngle][15:0])), ev_count(words),
                           ev_first_sample(words));
    records_done += longint'(ev_lines(words));
    return words;
  endfunction

  // first pulse, trig_o, tr_o and tgc_start_o of a firing, then its window to the last launch
  task automatic finish_firing(event_words_t words, int unsigned entry,
                               longint unsigned first_pulse, string label,
                               output longint unsigned last_launch);
    int last_frame;
    last_frame = last_frame_of(words);
    u_clock.wait_edge(first_pulse + 64'(TgcDelay) + 2);
    if (u_pulser.trig_cycles.size() != 1 || u_pulser.trig_cycles[0] != longint'(first_pulse))
      dv_error($sformatf("%s: trig_o %0d times (first in cycle %0d), first pulse due in cycle %0d",
                         label, u_pulser.trig_cycles.size(),
                         u_pulser.trig_cycles.size() != 0 ? u_pulser.trig_cycles[0] : 0,
                         first_pulse));
    if (u_pulser.tgc_cycles.size() != 1 ||
        u_pulser.tgc_cycles[0] != longint'(first_pulse + 64'(TgcDelay)))
      dv_error($sformatf("%s: tgc_start_o %0d times, due in cycle %0d", label,
                         u_pulser.tgc_cycles.size(), first_pulse + 64'(TgcDelay)));
    if (u_pulser.tr_rise_cycles.size() != 1 ||
        u_pulser.tr_rise_cycles[0] != longint'(first_pulse - 64'(TrLead)))
      dv_error($sformatf("%s: tr_o rises %0d times, due in cycle %0d", label,
                         u_pulser.tr_rise_cycles.size(), first_pulse - 64'(TrLead)));
    while (u_latency.frames_since_sample0() <= last_frame &&
           cycle < first_pulse + 64'(12 * (last_frame + 1) + 1000))
      @(posedge clk);
    if (u_latency.frames_since_sample0() <= last_frame) begin
      dv_error($sformatf("%s: frame %0d never entered", label, last_frame));
      last_launch = cycle;
    end else begin
      last_launch = 64'(u_latency.entries[last_frame]) + SlotLaunchCycles;
    end
    next_entry = (entry + 1) % active.length;
    if (next_entry == 0) frames_done++;
    $display("%s: first pulse in cycle %0d, last launch in cycle %0d", label, first_pulse,
             last_launch);
    $fflush();
  endtask

  // soft trigger whose CMD write completes at done_edge, or at once when it is 0
  task automatic soft_fire(string label, longint unsigned done_edge = 0,
                           output longint unsigned last_launch);
    event_words_t words;
    int unsigned entry;
    longint unsigned actual_done;
    words = expect_next(entry);
    u_pulser.clear();
    u_fw.soft_trigger(actual_done, done_edge == 0 ? 0 : done_edge - 2);
    if (done_edge != 0 && actual_done != done_edge)
      dv_error($sformatf("%s: CMD write done at edge %0d, planned %0d", label, actual_done,
                         done_edge));
    finish_firing(words, entry, actual_done + SoftTriggerToPulse, label, last_launch);
  endtask

  task automatic wait_ready(longint unsigned last_launch);
    u_clock.wait_edge(last_launch + 64'(PrepareMaxCycles) + 20);
  endtask

  task automatic check_records(string label);
    logic [31:0] ring_write;
    int unsigned polls;
    int unsigned expected_write;
    expected_write = u_ring.read_offset;
    foreach (u_ring.expected_q[k])
      expected_write = (expected_write + RecordAlignBytes * record_units(u_ring.expected_q[k].count)) %
          RingBytes;
    polls = 0;
    do begin
      repeat (PollCycles) @(posedge clk);
      u_fw.read_reg(RegRingWrite, ring_write);
      polls++;
    end while (ring_write != expected_write && polls < 200);
    if (ring_write != expected_write)
      dv_error($sformatf("%s: RING_WRITE 0x%0h, expected 0x%0h", label, ring_write,
                         expected_write));
    void'(u_ring.check_until(ring_write));
    u_fw.write_reg(RegRingRead, ring_write);
  endtask

  task automatic run_frame(string label);
    longint unsigned last_launch;
    do begin
      soft_fire($sformatf("%s, %s event %0d", label, active.name, next_entry), 0, last_launch);
      wait_ready(last_launch);
    end while (next_entry != 0);
  endtask

  // a commit that lands commit_offset cycles from the boundary of a frame's last event
  task automatic commit_in_last_event();
    event_words_t words;
    int unsigned entry;
    longint unsigned actual_done;
    longint unsigned first_pulse;
    longint unsigned last_launch;
    longint unsigned boundary;
    longint unsigned commit_done;
    longint unsigned swap_boundary;
    int last_frame;
    int lead_frames;
    logic [31:0] unused_rdata;
    logic err;

    run_frame("before the commit");
    while (next_entry != active.length - 1) begin
      soft_fire("frame with the commit", 0, last_launch);
      wait_ready(last_launch);
    end
    load_shadow(table_b);
    u_fw.write_reg(RegIntStatus, 32'(1) << IntCommitDone);
    u_fw.write_reg(RegIntEnable, 32'(1) << IntCommitDone);
    repeat (2) @(posedge clk);
    irq_cycle_seen = 0;

    words = expect_next(entry);
    u_pulser.clear();
    u_fw.soft_trigger(actual_done);
    first_pulse = actual_done + SoftTriggerToPulse;

    // the boundary is predicted from an earlier entry on the steady frame grid, once the
    // latency monitor has started this firing's entries
    u_clock.wait_edge(first_pulse + 2);
    last_frame = last_frame_of(words);
    lead_frames = (commit_offset < 0 ? -commit_offset : 0) / int'(CyclesPerFrame) + 4;
    while (u_latency.frames_since_sample0() <= last_frame - lead_frames) @(posedge clk);
    boundary = 64'(u_latency.entries[last_frame-lead_frames]) +
        64'(lead_frames * int'(CyclesPerFrame)) + SlotLaunchCycles;
    commit_done = 64'(longint'(boundary) + longint'(commit_offset));
    swap_boundary = commit_offset <= 0 ? boundary : 0;
    fork
      begin
        u_fw.u_host.apb_transfer(1'b1, RegCmd, CmdCommit, unused_rdata, err, commit_done - 2);
        if (err || u_fw.u_host.last_done_edge != commit_done)
          dv_error($sformatf("commit: PSLVERR %0b, done at edge %0d, planned %0d", err,
                             u_fw.u_host.last_done_edge, commit_done));
      end
      finish_firing(words, entry, first_pulse, "last event with the commit", last_launch);
    join
    if (last_launch != boundary)
      dv_error($sformatf("frame boundary in cycle %0d, predicted %0d", last_launch, boundary));
    $display("commit done at edge %0d, %0d cycles from the frame boundary in cycle %0d",
             commit_done, commit_offset, last_launch);

    // a commit after the boundary waits for the end of the next frame on the old table
    if (swap_boundary == 0) begin
      u_fw.write_expect(RegFrameLen, 1, 1'b1);
      u_fw.write_expect(event_addr(0, EvAngle), 0, 1'b1);
      wait_ready(last_launch);
      while (next_entry != active.length - 1) begin
        soft_fire("frame after a late commit", 0, last_launch);
        wait_ready(last_launch);
      end
      soft_fire("frame after a late commit", 0, last_launch);
      swap_boundary = last_launch;
    end

    // the window's last frame enters 3 cycles before the boundary
    u_clock.wait_edge(swap_boundary + 4);
    if (irq_cycle_seen < swap_boundary || irq_cycle_seen > swap_boundary + 1)
      dv_error($sformatf("COMMIT_DONE on irq_o first in cycle %0d, swap due at the boundary in cycle %0d",
                         irq_cycle_seen, swap_boundary));
    u_fw.read_expect(RegFrameLenActive, table_b.length);
    u_fw.read_expect(RegStatus, 32'h1, 1'b0, 32'h3);
    u_fw.write_reg(RegIntStatus, 32'(1) << IntCommitDone);
    u_fw.write_reg(RegIntEnable, 0);
    $display("swap at the frame boundary in cycle %0d", swap_boundary);
    active = table_b;
    wait_ready(last_launch);
    run_frame("first frame on the new table");
    check_records("commit in the last event");
  endtask

  // a commit written in the frame's last firing, which afe_valid_i low for one frame then
  // aborts; the frame-rate error comes 12 cycles after the last entry, and the window
  // ends in the next cycle, the frame boundary at which the banks swap
  task automatic commit_in_aborted_event();
    event_words_t words;
    int unsigned entry;
    longint unsigned actual_done;
    longint unsigned first_pulse;
    longint unsigned last_launch;
    longint unsigned limit;
    longint unsigned newest;
    longint unsigned error_cycle;
    int middle;
    int lines;
    logic [31:0] status;

    run_frame("before the commit");
    while (next_entry != active.length - 1) begin
      soft_fire("frame with the aborted last event", 0, last_launch);
      wait_ready(last_launch);
    end
    load_shadow(table_b);
    u_fw.write_reg(RegIntStatus, 32'h7FF);
    u_fw.write_reg(RegIntEnable, 32'(1) << IntCommitDone);
    repeat (2) @(posedge clk);
    irq_cycle_seen = 0;

    // the aborted firing writes no record
    entry = next_entry;
    words = active.words[entry];
    lines = ev_lines(words);
    u_latency.expect_firing(ev_dec(words), ev_first_sample(words), ev_count(words), 1'b0);
    u_pulser.clear();
    u_fw.soft_trigger(actual_done);
    first_pulse = actual_done + SoftTriggerToPulse;
    u_clock.wait_edge(first_pulse + 2);
    u_fw.write_reg(RegCmd, CmdCommit);
    u_fw.read_reg(RegStatus, status);
    if (status[1:0] != 2'b11 || !status[StatusInFlight])
      dv_error($sformatf("commit in the last event: STATUS 0x%08h, expected running, commit pending and the event in flight",
                         status));
    u_fw.write_expect(RegFrameLen, table_b.length, 1'b1);

    // afe_valid_i low for one frame once the middle output sample's frame has entered
    middle = ev_dec(words) * (ev_first_sample(words) + ev_count(words) / 2) + ev_dec(words) - 1;
    limit = first_pulse + 64'(12 * (middle + 1) + 1000);
    while (u_latency.frames_since_sample0() <= middle && cycle < limit) @(posedge clk);
    if (u_latency.frames_since_sample0() <= middle)
      dv_error($sformatf("aborted last event: frame %0d of the window never entered", middle));
    if (u_latency.writes_in_firing == 0)
      dv_error("aborted last event: no sample reached the DMA FIFO before the abort");
    u_afe.valid_gap_frames = 1;
    do begin
      @(posedge clk);
      newest = 64'(u_latency.entries[u_latency.frames_since_sample0()-1]);
    end while (cycle <= newest + FrameGapLimit + 2 && cycle < limit + 1000);
    error_cycle = newest + FrameGapLimit;
    $display("last event aborted after the entry in cycle %0d, COMMIT_DONE on irq_o in cycle %0d",
             newest, irq_cycle_seen);
    if (irq_cycle_seen < error_cycle + 1 || irq_cycle_seen > error_cycle + 2)
      dv_error($sformatf("COMMIT_DONE on irq_o first in cycle %0d, the window of the abort in cycle %0d ends at the frame boundary in cycle %0d",
                         irq_cycle_seen, error_cycle, error_cycle + 1));
    next_entry = 0;
    frames_done++;
    aborted_lines += longint'(lines);
    afe_errors++;

    u_fw.read_expect(RegFrameLenActive, table_b.length);
    u_fw.read_expect(RegStatus, 32'h1, 1'b0, 32'h3);
    u_fw.read_expect(RegIntStatus,
                     (32'(1) << IntCommitDone) | (32'(1) << IntFrameDone) | (32'(1) << IntAfeError),
                     1'b0,
                     (32'(1) << IntCommitDone) | (32'(1) << IntFrameDone) |
                     (32'(1) << IntAfeError) | (32'(1) << IntDrop));
    u_fw.read_expect(RegFrameCount, 32'(frames_done));
    u_fw.read_expect(RegDropCount, 32'(aborted_lines));
    u_fw.read_expect(RegAfeErrorCount, 32'(afe_errors));
    u_fw.write_expect(RegFrameLen, table_b.length, 1'b0);
    u_fw.write_reg(RegIntStatus, 32'h7FF);
    u_fw.write_reg(RegIntEnable, 0);
    active = table_b;
    wait_ready(error_cycle);
    run_frame("first frame on the new table");
    check_records("commit in an aborted last event");
    u_fw.read_expect(RegFrameCount, 32'(frames_done));
    u_fw.read_expect(RegSequence, 32'(records_done));
    u_fw.read_expect(RegDropCount, 32'(aborted_lines));
    u_fw.read_expect(RegMissedTrigCount, 0);
  endtask

  task automatic software_phases();
    longint unsigned last_launch;
    longint unsigned grid;
    longint unsigned done_edge;
    longint unsigned pulse;
    longint unsigned entry_expected;
    for (int phase = 0; phase < int'(Phases); phase++) begin
      grid = u_afe.last_sample_edge();
      done_edge = cycle + 200;
      done_edge = done_edge + 64'((int'(Phases) + phase - int'((done_edge - grid) % 10)) % 10);
      soft_fire($sformatf("software trigger at frame phase %0d", phase), done_edge, last_launch);
      pulse = done_edge + SoftTriggerToPulse;
      entry_expected = grid + FrameEntryDelay + 64'(CyclesPerFrame) *
          ((pulse - grid - FrameEntryDelay) / 64'(CyclesPerFrame) + 1);
      if (u_latency.entries.size() != 0 && u_latency.trig_cycle == longint'(pulse) &&
          u_latency.entries[0] != longint'(entry_expected))
        dv_error($sformatf("phase %0d: sample 0 entered in cycle %0d, expected %0d", phase,
                           u_latency.entries[0], entry_expected));
      wait_ready(last_launch);
    end
    check_records("software triggers");
  endtask

  task automatic external_phases();
    longint unsigned last_launch;
    longint unsigned grid;
    longint unsigned sample_edge;
    event_words_t words;
    int unsigned entry;
    u_fw.stop_and_wait();
    u_fw.write_reg(RegCtrl, 32'(TrigExternal));
    u_fw.write_reg(RegCmd, CmdArm);
    next_entry = 0;
    repeat (SettleCycles) @(posedge clk);
    for (int phase = 0; phase < int'(Phases); phase++) begin
      words = expect_next(entry);
      u_pulser.clear();
      grid = u_afe.last_sample_edge();
      sample_edge = cycle + 50;
      sample_edge = sample_edge + 64'((int'(Phases) + phase - int'((sample_edge - grid) % 10)) % 10);
      u_clock.wait_edge(sample_edge - 1);
      trig_in <= 1'b1;
      repeat (TriggerHoldCycles) @(posedge clk);
      trig_in <= 1'b0;
      finish_firing(words, entry, sample_edge + ExternalTriggerToPulse,
                    $sformatf("external trigger at frame phase %0d", phase), last_launch);
      wait_ready(last_launch);
    end
    check_records("external triggers");
  endtask

  task automatic timer_phases();
    logic [31:0] unused_rdata;
    logic err;
    longint unsigned arm_edge;
    longint unsigned timer_base;
    longint unsigned last_launch;
    longint unsigned pulse;
    event_words_t words;
    int unsigned entry;
    u_fw.stop_and_wait();
    u_fw.write_reg(RegPrfPeriod, PrfPeriod);
    u_fw.write_reg(RegCtrl, 32'(TrigTimer));
    words = expect_next(entry);
    u_pulser.clear();
    u_fw.u_host.apb_transfer(1'b1, RegCmd, CmdArm, unused_rdata, err);
    arm_edge = u_fw.u_host.last_done_edge;
    next_entry = 0;

    // first pulse PRF_PERIOD + TimerArmToPulse after the ARM write, later ones PRF_PERIOD apart
    timer_base = arm_edge + PrfPeriod + TimerArmToPulse;
    while (u_pulser.trig_cycles.size() == 0 && cycle < timer_base + 1000) @(posedge clk);
    if (u_pulser.trig_cycles.size() == 0) begin
      dv_error("timer: no first pulse");
      return;
    end
    $display("timer: first pulse in cycle %0d, %0d cycles after the ARM write completed (PRF_PERIOD + %0d)",
             u_pulser.trig_cycles[0], u_pulser.trig_cycles[0] - longint'(arm_edge),
             u_pulser.trig_cycles[0] - longint'(arm_edge) - longint'(PrfPeriod));
    for (int k = 0; k < int'(TimerFirings); k++) begin
      pulse = timer_base + 64'(k) * PrfPeriod;
      finish_firing(words, entry, pulse, $sformatf("timer trigger %0d", k + 1), last_launch);
      if (k == int'(TimerFirings) - 1) break;
      while (cycle < pulse + PrfPeriod - 100) @(posedge clk);
      words = expect_next(entry);
      u_pulser.clear();
    end
    $display("timer: %0d first pulses, PRF_PERIOD %0d cycles apart from the ARM write at edge %0d",
             TimerFirings, PrfPeriod, arm_edge);
    u_fw.stop_and_wait();
    u_fw.read_expect(RegMissedTrigCount, 0);
    check_records("timer triggers");
    u_fw.write_reg(RegCtrl, 32'(TrigSoftware));
    u_fw.write_reg(RegCmd, CmdArm);
    next_entry = 0;
    repeat (SettleCycles) @(posedge clk);
  endtask

  // a short event of any mode, the ensemble flag standing for the fourth mode
  function automatic event_words_t shaped_event(int unsigned mode, bit dec4, int unsigned lines,
                                                bit ch128, int unsigned compound,
                                                int unsigned angle);
    focused_event_t ev;
    event_words_t words;
    ev = '{focus_x_mm: 0.0, focus_z_mm: 20.0, lines: lines, line_step_mm: 0.3, dec4: dec4,
           ch128: ch128, start_mm: 5.0, end_mm: 5.4, surface_mm: 0.0, fnum: 1.5,
           first_element: 0, last_element: ch128 ? NumChannels - 1 : NumLanes - 1, pattern: 0,
           window: 0, shift: 2, angle: angle, firings: 1, directivity_cos: 0.0};
    words = encode_focused(setup, ev, fit);
    words[EvCtrl][10:9] = 2'(compound);
    if (mode == 3) words[EvCtrl][28] = 1'b1;
    else words[EvCtrl][1:0] = 2'(mode);

    // diverging waves from a virtual source behind the array
    if (mode == 2) words[EvTxZ] = mm_units(-20.0);
    fit = fit_window(setup, words, -2, 8);
    words[EvTiming][15:0] = 16'(fit.first_sample);
    if (fit.oldest_margin < 0)
      dv_error($sformatf("mode %0d, %0d lines: event taps do not fit the 512-sample window", mode,
                         lines));
    return words;
  endfunction

  // every single-role combination of mode, decimation, line class and compound role in
  // random order; a group of first, accumulate and last events is one frame
  task automatic random_events(int unsigned limit);
    int unsigned frames[$];
    int unsigned pick;
    int unsigned code;
    int unsigned pair;
    int unsigned turn;
    int unsigned seed;
    int unsigned lines;
    int unsigned angle;
    bit dec4;
    bit ch128;
    bit valid_pair;
    table_t tbl;
    seed = RandomSeed;

    // frame code: pair of decimation and line class, then a single event's mode or a
    // group's turn of modes
    for (int p = 0; p < 2 * int'(LineClasses); p++) begin
      if (p == int'(LineClasses) + 2) continue;
      for (int k = 0; k < 2 * int'(Modes); k++) frames.push_back(32'(p * 2 * int'(Modes) + k));
    end
    for (int k = frames.size() - 1; k > 0; k--) begin
      pick = $urandom(seed) % 32'(k + 1);
      seed = $urandom(seed);
      code = frames[k];
      frames[k] = frames[pick];
      frames[pick] = code;
    end
    if (limit != 0 && limit < frames.size()) frames = frames[0:limit-1];

    u_fw.stop_and_wait();
    foreach (frames[f]) begin
      pair = frames[f] / (2 * Modes);
      turn = frames[f] % (2 * Modes);
      dec4 = pair < LineClasses;
      case (pair % LineClasses)
        0: lines = 1;
        1: lines = 8;
        default: lines = 16;
      endcase
      ch128 = pair % LineClasses == 3 ? 1'b0 : pair % LineClasses == 2 ? 1'b1 : 1'($urandom(seed));
      seed = $urandom(seed);
      angle = 16'h0C00 + 32'(f);
      valid_pair = capacity_accepts(event_ctrl_word(0, lines, dec4, ch128));
      if (!valid_pair) dv_error($sformatf("frame code %0d fails the capacity check", frames[f]));
      tbl.name = $sformatf("random frame %0d", f);
      if (turn < Modes) begin
        tbl.length = 1;
        tbl.words[0] = shaped_event(turn, dec4, lines, ch128, 0, angle);
      end else begin
        tbl.length = 3;
        for (int e = 0; e < 3; e++)
          tbl.words[e] = shaped_event((turn + 32'(e)) % Modes, dec4, lines, ch128, 32'(e + 1),
                                      angle);
      end
      load_shadow(tbl);
      u_fw.seq_commit();
      u_fw.wait_commit();
      u_fw.read_expect(RegFrameLenActive, tbl.length);
      active = tbl;
      next_entry = 0;
      u_fw.write_reg(RegCmd, CmdArm);
      repeat (SettleCycles) @(posedge clk);
      run_frame($sformatf("%s, dec %0d, %0d lines, %0d channels", tbl.name, dec4 ? 4 : 2, lines,
                          ch128 ? 128 : 64));
      check_records(tbl.name);
      u_fw.stop_and_wait();
    end
    u_fw.read_expect(RegFrameCount, 32'(frames_done));
    u_fw.read_expect(RegSequence, 32'(records_done));
    u_fw.read_expect(RegMissedTrigCount, 0);
    u_fw.read_expect(RegDropCount, 0);
    $display("random: %0d frames, %0d records", frames.size(), records_done);
  endtask

  // per-lane frame counts of the checker rule for isolated flipped samples
  task automatic pattern_checker(afe_source_e source, logic [31:0] mode, string label);
    longint unsigned base;
    int expected[NumAfeLanes];
    bit counted[longint unsigned];
    longint unsigned frame;
    int channel;
    u_fw.write_reg(RegTestPattern, 0);
    u_afe.source = source;
    u_afe.ramp_step = 1;
    repeat (5 * CyclesPerFrame) @(posedge clk);
    u_fw.write_reg(RegTestPattern, mode);
    repeat (PatternFrames * CyclesPerFrame) @(posedge clk);
    for (int k = 0; k < int'(NumAfeLanes); k++)
      u_fw.read_expect(RegPatternError0 + 16'(4 * k), 0);

    // lane k: k % 3 + 1 isolated flips, two channels in one frame on lane 5, and flips in
    // consecutive frames on different channels of lane 9
    base = u_afe.frame_index + 50;
    for (int k = 0; k < int'(NumAfeLanes); k++) begin
      counted.delete();
      for (int j = 0; j <= k % 3; j++) begin
        frame = base + 64'(10 * j + 3 * k);
        channel = 8 * k + (3 * j + k) % 8;
        u_afe.flip(frame, channel, 14'(1 << ((j + k) % 14)));
        counted[frame] = 1'b1;
        counted[frame+1] = 1'b1;
      end
      if (k == 5) begin
        frame = base + 64'(40);
        u_afe.flip(frame, 8 * k + 1, 14'h0100);
        u_afe.flip(frame, 8 * k + 6, 14'h0003);
        counted[frame] = 1'b1;
        counted[frame+1] = 1'b1;
      end
      if (k == 9) begin
        frame = base + 64'(60);
        u_afe.flip(frame, 8 * k + 2, 14'h0010);
        u_afe.flip(frame + 1, 8 * k + 4, 14'h0020);
        counted[frame] = 1'b1;
        counted[frame+1] = 1'b1;
        counted[frame+2] = 1'b1;
      end
      expected[k] = counted.num();
    end
    repeat (PatternFrames * CyclesPerFrame) @(posedge clk);
    for (int k = 0; k < int'(NumAfeLanes); k++)
      u_fw.read_expect(RegPatternError0 + 16'(4 * k), 32'(expected[k]));
    $display("%s: lane 0 to 15 counts %p", label, expected);

    // read only, kept by a write of the same mode, cleared by a change of mode
    u_fw.write_expect(RegPatternError0, 0, 1'b1);
    u_fw.write_reg(RegTestPattern, mode);
    u_fw.read_expect(RegPatternError0 + 16'(4 * 5), 32'(expected[5]));
    u_fw.write_reg(RegTestPattern, 0);
    for (int k = 0; k < int'(NumAfeLanes); k++)
      u_fw.read_expect(RegPatternError0 + 16'(4 * k), 0);
  endtask

  // no first pulse within the trigger latency and the margin after a trigger that must be
  // ignored
  task automatic expect_no_pulse(string label);
    repeat (ExternalTriggerToPulse + 200) @(posedge clk);
    if (u_pulser.trig_cycles.size() != 0)
      dv_error($sformatf("%s: trig_o in cycle %0d", label, u_pulser.trig_cycles[0]));
  endtask

  task automatic pin_pulse();
    @(posedge clk);
    trig_in <= 1'b1;
    repeat (TriggerHoldCycles) @(posedge clk);
    trig_in <= 1'b0;
  endtask

  task automatic read_counter(logic [ApbAddrW-1:0] addr, output longint unsigned value);
    logic [31:0] data;
    u_fw.read_reg(addr, data);
    value = longint'(data);
  endtask

  // a frame whose only entry was never written is skipped whole, each skip counted in
  // REJECT_COUNT, and the frame boundary still comes, so FRAME_COUNT runs with it
  task automatic skip_whole_frame();
    longint unsigned frames[2];
    longint unsigned rejects[2];
    longint unsigned frames_stopped;
    u_fw.write_reg(RegFrameLen, 1);
    u_fw.seq_commit();
    u_fw.wait_commit();
    u_fw.read_expect(RegFrameLenActive, 1);
    u_fw.write_reg(RegCmd, CmdArm);
    u_pulser.clear();
    for (int k = 0; k < 2; k++) begin
      repeat (SettleCycles) @(posedge clk);
      read_counter(RegFrameCount, frames[k]);
      read_counter(RegRejectCount, rejects[k]);
    end
    $display("empty frame: FRAME_COUNT %0d to %0d, REJECT_COUNT %0d to %0d over %0d cycles",
             frames[0], frames[1], rejects[0], rejects[1], SettleCycles);
    if (frames[1] <= frames[0] || rejects[1] <= rejects[0])
      dv_error("empty frame: FRAME_COUNT or REJECT_COUNT does not advance");
    if (longint'(frames[1] - frames[0]) - longint'(rejects[1] - rejects[0]) > 2 ||
        longint'(rejects[1] - rejects[0]) - longint'(frames[1] - frames[0]) > 2)
      dv_error("empty frame: REJECT_COUNT does not follow the frames, one skip each");
    u_fw.stop_and_wait();
    read_counter(RegFrameCount, frames_stopped);
    repeat (SettleCycles) @(posedge clk);
    u_fw.read_expect(RegFrameCount, 32'(frames_stopped));
    if (u_pulser.trig_cycles.size() != 0) dv_error("empty frame: trig_o pulsed");
    u_fw.read_expect(RegMissedTrigCount, 0);
    frames_done = frames_stopped;
  endtask

  // entries 0 and 2 written and entry 1 left empty: the sequencer skips entry 1 in every
  // frame with one REJECT_COUNT, and entry 2 writes its records with its own index
  task automatic skip_one_entry();
    longint unsigned last_launch;
    longint unsigned rejects;
    table_t tbl;
    tbl.name = "entries 0 and 2";
    tbl.length = 3;
    tbl.words[0] = small_event(1, 1'b0, 16'h0D00);
    tbl.words[1] = small_event(1, 1'b0, 16'h0D01);
    tbl.words[2] = small_event(2, 1'b1, 16'h0D02);
    u_fw.seq_event(0, tbl.words[0]);
    u_fw.seq_event(2, tbl.words[2]);
    u_fw.write_reg(RegFrameLen, tbl.length);
    u_fw.seq_commit();
    u_fw.wait_commit();
    read_counter(RegRejectCount, rejects);
    active = tbl;
    next_entry = 0;
    u_fw.write_reg(RegCmd, CmdArm);
    repeat (SettleCycles) @(posedge clk);
    for (int f = 0; f < 2; f++) begin
      soft_fire($sformatf("skipped entry, frame %0d, event 0", f), 0, last_launch);
      if (next_entry != 1) dv_error("skipped entry: testbench order");
      next_entry = 2;

      // preparation of entry 2 follows the skip of entry 1
      u_clock.wait_edge(last_launch + 2 * PrepareMaxCycles + 20);
      soft_fire($sformatf("skipped entry, frame %0d, event 2", f), 0, last_launch);
      wait_ready(last_launch);
      u_fw.read_expect(RegRejectCount, 32'(rejects + 64'(f + 1)));
    end
    check_records("skipped entry");
    u_fw.read_expect(RegFrameCount, 32'(frames_done));
    u_fw.stop_and_wait();
  endtask

  // only the selected source triggers; the others are no trigger at all, so nothing is
  // counted
  task automatic trigger_sources();
    longint unsigned done_edge;
    u_fw.stop_and_wait();
    u_fw.write_reg(RegPrfPeriod, 3000);
    u_fw.write_reg(RegCtrl, 32'd3);
    u_fw.write_reg(RegCmd, CmdArm);
    u_fw.read_expect(RegStatus, 32'h1, 1'b0, 32'h1);
    repeat (SettleCycles) @(posedge clk);
    u_pulser.clear();
    u_fw.soft_trigger(done_edge);
    pin_pulse();
    repeat (3 * 3000) @(posedge clk);
    expect_no_pulse("source none, software, pin and timer");
    u_fw.stop_and_wait();
    u_fw.write_reg(RegPrfPeriod, PrfPeriodReset);

    u_fw.write_reg(RegCtrl, 32'(TrigExternal));
    u_fw.write_reg(RegCmd, CmdArm);
    repeat (SettleCycles) @(posedge clk);
    u_fw.soft_trigger(done_edge);
    expect_no_pulse("source external, software trigger");
    u_fw.stop_and_wait();

    u_fw.write_reg(RegCtrl, 32'(TrigSoftware));
    u_fw.write_reg(RegCmd, CmdArm);
    repeat (SettleCycles) @(posedge clk);
    pin_pulse();
    expect_no_pulse("source software, pin");
    u_fw.read_expect(RegMissedTrigCount, 0);
    u_fw.read_expect(RegIntStatus, 0, 1'b0, 32'(1) << IntMissedTrigger);
    next_entry = 0;
  endtask

  // FRAME_DONE at the frame boundary and EVENT_DONE when the last slot leaves the
  // compounding stage, each seen on irq_o with only its own bit enabled
  task automatic done_interrupts();
    longint unsigned last_launch;
    longint unsigned drained;
    if (next_entry != 0) dv_error("done interrupts: the frame does not start at event 0");
    u_fw.write_reg(RegIntStatus, 32'h7FF);
    u_fw.write_reg(RegIntEnable, 32'(1) << IntEventDone);
    repeat (2) @(posedge clk);
    if (irq !== 1'b0) dv_error("done interrupts: irq_o high with INT_STATUS cleared");
    irq_cycle_seen = 0;
    soft_fire("EVENT_DONE, event 0", 0, last_launch);
    drained = last_launch + FiringDrainCycles;
    u_clock.wait_edge(drained + 10);
    $display("EVENT_DONE on irq_o in cycle %0d, last launch %0d, drained %0d", irq_cycle_seen,
             last_launch, drained);
    if (irq_cycle_seen < drained - 2 || irq_cycle_seen > drained + 2)
      dv_error($sformatf("EVENT_DONE on irq_o first in cycle %0d, the event drains in cycle %0d",
                         irq_cycle_seen, drained));
    u_fw.read_expect(RegIntStatus, 32'(1) << IntEventDone, 1'b0,
                     (32'(1) << IntEventDone) | (32'(1) << IntFrameDone));
    wait_ready(last_launch);

    u_fw.write_reg(RegIntStatus, 32'h7FF);
    u_fw.write_reg(RegIntEnable, 32'(1) << IntFrameDone);
    repeat (2) @(posedge clk);
    irq_cycle_seen = 0;
    soft_fire("FRAME_DONE, event 1", 0, last_launch);
    if (next_entry != 0) dv_error("done interrupts: event 1 is not the last of the frame");
    u_clock.wait_edge(last_launch + FiringDrainCycles + 10);
    $display("FRAME_DONE on irq_o in cycle %0d, frame boundary %0d", irq_cycle_seen, last_launch);
    if (irq_cycle_seen < last_launch || irq_cycle_seen > last_launch + 2)
      dv_error($sformatf("FRAME_DONE on irq_o first in cycle %0d, the frame boundary is cycle %0d",
                         irq_cycle_seen, last_launch));
    u_fw.read_expect(RegIntStatus, (32'(1) << IntEventDone) | (32'(1) << IntFrameDone), 1'b0,
                     (32'(1) << IntEventDone) | (32'(1) << IntFrameDone));
    u_fw.write_reg(RegIntStatus, 32'(1) << IntFrameDone);
    u_fw.read_expect(RegIntStatus, 32'(1) << IntEventDone, 1'b0,
                     (32'(1) << IntEventDone) | (32'(1) << IntFrameDone));
    repeat (2) @(posedge clk);
    if (irq !== 1'b0) dv_error("done interrupts: irq_o high after FRAME_DONE was cleared");
    u_fw.write_reg(RegIntEnable, 0);
    u_fw.write_reg(RegIntStatus, 32'h7FF);
    wait_ready(last_launch);
    check_records("done interrupts");
  endtask

  // ARM and STOP in one write act as STOP, ARM while running and STOP while stopped do
  // nothing, and a trigger in the write that stops is ignored without a count
  task automatic arm_and_stop();
    longint unsigned last_launch;
    logic [31:0] status;
    u_fw.stop_and_wait();
    u_fw.write_reg(RegIntStatus, 32'h7FF);
    u_fw.write_reg(RegCmd, CmdArm | CmdStop);
    repeat (20) @(posedge clk);
    u_fw.read_expect(RegStatus, 0, 1'b0, 32'h1);
    u_fw.read_expect(RegIntStatus, 0, 1'b0, 32'(1) << IntArmRefused);
    u_fw.write_reg(RegCmd, CmdStop);
    repeat (20) @(posedge clk);
    u_fw.read_expect(RegStatus, 0, 1'b0, 32'h1);

    u_fw.write_reg(RegCmd, CmdArm);
    next_entry = 0;
    repeat (SettleCycles) @(posedge clk);
    soft_fire("ARM while running, event 0", 0, last_launch);
    wait_ready(last_launch);
    u_fw.write_reg(RegCmd, CmdArm);
    u_fw.read_expect(RegStatus, 32'h1, 1'b0, 32'h1);
    repeat (SettleCycles) @(posedge clk);
    soft_fire("ARM while running, event 1", 0, last_launch);
    wait_ready(last_launch);
    check_records("ARM while running");

    u_fw.write_reg(RegCmd, CmdArm | CmdStop);
    u_fw.read_reg(RegStatus, status);
    for (int k = 0; k < 100 && status[StatusRunning]; k++) begin
      repeat (10) @(posedge clk);
      u_fw.read_reg(RegStatus, status);
    end
    if (status[StatusRunning]) dv_error("ARM with STOP while running: still running");

    u_fw.write_reg(RegCmd, CmdArm);
    next_entry = 0;
    repeat (SettleCycles) @(posedge clk);
    u_pulser.clear();
    u_fw.write_reg(RegCmd, CmdStop | CmdSoftTrigger);
    expect_no_pulse("trigger with STOP in one write");
    u_fw.read_expect(RegStatus, 0, 1'b0, 32'h1);
    u_fw.read_expect(RegMissedTrigCount, 0);
    u_fw.read_expect(RegIntStatus, 0, 1'b0, 32'(1) << IntMissedTrigger);
  endtask

  // a secondary ignores CMD.COMMIT with one REJECT_COUNT and keeps its shadow bank open,
  // and counts a trigger of its own source as missed
  task automatic secondary_role();
    longint unsigned rejects;
    longint unsigned done_edge;
    u_fw.write_reg(RegIntStatus, 32'h7FF);
    u_fw.write_reg(RegCtrl, {28'd0, 2'd2, 2'(TrigSoftware)});
    read_counter(RegRejectCount, rejects);
    u_fw.write_reg(RegCmd, CmdCommit);
    repeat (20) @(posedge clk);
    u_fw.read_expect(RegStatus, 0, 1'b0, 32'(1) << StatusCommitPending);
    u_fw.read_expect(RegRejectCount, 32'(rejects + 1));
    u_fw.read_expect(RegIntStatus, 0, 1'b0, 32'(1) << IntCommitDone);
    u_fw.read_expect(RegFrameLenActive, active.length);
    u_fw.write_reg(RegFrameLen, active.length);
    u_fw.write_reg(event_addr(5, EvAngle), 32'h55);

    u_fw.write_reg(RegCmd, CmdArm);
    repeat (SettleCycles) @(posedge clk);
    u_pulser.clear();
    u_fw.soft_trigger(done_edge);
    expect_no_pulse("secondary, own software trigger");
    u_fw.read_expect(RegMissedTrigCount, 1);
    u_fw.read_expect(RegIntStatus, 32'(1) << IntMissedTrigger, 1'b0,
                     32'(1) << IntMissedTrigger);
    u_fw.read_expect(RegCascadeErrorCount, 0);
    u_fw.stop_and_wait();
    u_fw.write_reg(RegCtrl, 32'(TrigSoftware));
    u_fw.write_reg(RegMissedTrigCount, 0);
    u_fw.write_reg(RegIntStatus, 32'h7FF);
  endtask

  // STATE_LENGTH 0 plays every pattern state for one cycle
  task automatic state_length_zero();
    int channel;
    longint unsigned last_launch;
    channel = 64;
    u_fw.write_reg(RegStateLength, 0);
    u_fw.read_expect(RegStateLength, 0);
    u_fw.write_reg(RegCmd, CmdArm);
    next_entry = 0;
    repeat (SettleCycles) @(posedge clk);
    soft_fire("STATE_LENGTH 0, event 0", 0, last_launch);
    if (u_pulser.changes[channel].size() != 3 ||
        u_pulser.changes[channel][0].state != rkb_pkg::PulsePositive ||
        u_pulser.changes[channel][1].state != rkb_pkg::PulseNegative ||
        u_pulser.changes[channel][2].state != rkb_pkg::PulseZero ||
        u_pulser.changes[channel][1].cycle != u_pulser.changes[channel][0].cycle + 1 ||
        u_pulser.changes[channel][2].cycle != u_pulser.changes[channel][0].cycle + 2)
      dv_error($sformatf("STATE_LENGTH 0: channel %0d played %0d level changes, not one cycle each",
                         channel, u_pulser.changes[channel].size()));
    wait_ready(last_launch);
    soft_fire("STATE_LENGTH 0, event 1", 0, last_launch);
    wait_ready(last_launch);
    check_records("STATE_LENGTH 0");
    u_fw.stop_and_wait();
    u_fw.write_reg(RegStateLength, 4);
  endtask

  // a counter written to its largest value wraps to zero on the next increment
  task automatic counter_wrap();
    u_fw.write_reg(RegRejectCount, 32'hFFFF_FFFF);
    u_fw.write_expect(event_addr(7, EvCtrl), event_ctrl_word(0, 17, 1'b1, 1'b1), 1'b1);
    u_fw.read_expect(RegRejectCount, 0);
  endtask

  // runs the frame to its last event and places a register write so that it completes
  // offset cycles after the frame boundary
  task automatic write_at_boundary(logic [ApbAddrW-1:0] addr, logic [31:0] data, int offset,
                                   string label);
    event_words_t words;
    int unsigned entry;
    longint unsigned actual_done;
    longint unsigned first_pulse;
    longint unsigned last_launch;
    longint unsigned boundary;
    int last_frame;
    int lead_frames;
    logic [31:0] unused_rdata;
    logic err;
    while (next_entry != active.length - 1) begin
      soft_fire({label, ", earlier event"}, 0, last_launch);
      wait_ready(last_launch);
    end
    words = expect_next(entry);
    u_pulser.clear();
    u_fw.soft_trigger(actual_done);
    first_pulse = actual_done + SoftTriggerToPulse;
    u_clock.wait_edge(first_pulse + 2);
    last_frame = last_frame_of(words);
    lead_frames = 4;
    while (u_latency.frames_since_sample0() <= last_frame - lead_frames) @(posedge clk);
    boundary = 64'(u_latency.entries[last_frame-lead_frames]) +
        64'(lead_frames * int'(CyclesPerFrame)) + SlotLaunchCycles;
    fork
      begin
        u_fw.u_host.apb_transfer(1'b1, addr, data, unused_rdata, err,
                                 64'(longint'(boundary) + longint'(offset)) - 2);
        if (err || u_fw.u_host.last_done_edge != 64'(longint'(boundary) + longint'(offset)))
          dv_error($sformatf("%s: PSLVERR %0b, done at edge %0d, planned %0d", label, err,
                             u_fw.u_host.last_done_edge, longint'(boundary) + longint'(offset)));
      end
      finish_firing(words, entry, first_pulse, {label, ", last event"}, last_launch);
    join
    if (last_launch != boundary)
      dv_error($sformatf("%s: frame boundary in cycle %0d, predicted %0d", label, last_launch,
                         boundary));
    wait_ready(last_launch);
  endtask

  // FRAME_COUNT less the frame boundaries passed since reset, which the headers carry
  longint frame_count_shift = 0;

  // a W1C of FRAME_DONE and a FRAME_COUNT write that meet the frame boundary: the bit stays
  // set and the increment is added to the written value
  task automatic boundary_requests();
    logic [31:0] written;
    u_fw.write_reg(RegCmd, CmdArm);
    next_entry = 0;
    repeat (SettleCycles) @(posedge clk);
    for (int offset = 0; offset < 2; offset++) begin
      u_fw.write_reg(RegIntStatus, 32'h7FF);
      write_at_boundary(RegIntStatus, 32'(1) << IntFrameDone, offset,
                        $sformatf("W1C of FRAME_DONE at the boundary plus %0d", offset));
      u_fw.read_expect(RegIntStatus, 32'(1) << IntFrameDone, 1'b0, 32'(1) << IntFrameDone);
    end
    for (int offset = 0; offset < 2; offset++) begin
      written = 32'(1000 * (offset + 1));
      write_at_boundary(RegFrameCount, written, offset,
                        $sformatf("FRAME_COUNT write at the boundary plus %0d", offset));
      u_fw.read_expect(RegFrameCount, written + 1);
      frame_count_shift = longint'(written) + 1 - longint'(frames_done);
    end
    u_fw.write_reg(RegIntStatus, 32'h7FF);
    check_records("writes at the frame boundary");
  endtask

  // an event of three firings shows each firing's index in STATUS while it is in flight
  // and in its record header
  task automatic firing_status();
    table_t tbl;
    longint unsigned done_edge;
    longint unsigned first_pulse;
    longint unsigned last_launch;
    logic [31:0] status;
    u_fw.stop_and_wait();
    tbl.name = "three firings";
    tbl.length = 1;
    tbl.words[0] = small_event(1, 1'b0, 16'h0F03);
    tbl.words[0][EvCtrl][18:11] = 8'd3;
    u_fw.seq_event(0, tbl.words[0]);
    u_fw.write_reg(RegFrameLen, 1);
    u_fw.seq_commit();
    u_fw.wait_commit();
    active = tbl;
    next_entry = 0;
    u_fw.write_reg(RegCmd, CmdArm);
    repeat (SettleCycles) @(posedge clk);
    for (int firing = 0; firing < 3; firing++) begin
      u_latency.expect_firing(ev_dec(tbl.words[0]), ev_first_sample(tbl.words[0]),
                              ev_count(tbl.words[0]));
      u_ring.expect_record(0, 0, firing, 0, longint'(frames_done), 16'h0F03,
                           ev_count(tbl.words[0]), ev_first_sample(tbl.words[0]));
      records_done++;
      u_pulser.clear();
      u_fw.soft_trigger(done_edge);
      first_pulse = done_edge + SoftTriggerToPulse;
      u_clock.wait_edge(first_pulse + 2000);
      u_fw.read_reg(RegStatus, status);
      if (!status[StatusInFlight] || status[15:8] != 0 || int'(status[23:16]) != firing)
        dv_error($sformatf("firing %0d of 3: STATUS 0x%08h in its receive window", firing,
                           status));
      finish_firing(tbl.words[0], 0, first_pulse, $sformatf("firing %0d of 3", firing),
                    last_launch);
      if (firing < 2) frames_done--;
      wait_ready(last_launch);
    end
    check_records("three firings");
    u_fw.read_expect(RegFrameCount, 32'(longint'(frames_done) + frame_count_shift));
    u_fw.stop_and_wait();
  endtask

  // word 3 of an ELEMENT entry reads zero and takes writes without PSLVERR
  task automatic element_reserved();
    u_fw.write_expect(element_addr(9, 3), 32'hFFFF_FFFF, 1'b0);
    u_fw.read_expect(element_addr(9, 3), 0);
    u_fw.read_expect(element_addr(9, 0), setup.elem_x[9]);
  endtask

  task automatic controls();
    u_fw.write_reg(RegCtrl, 32'(TrigSoftware));
    skip_whole_frame();
    skip_one_entry();
    load_shadow(table_a);
    u_fw.seq_commit();
    u_fw.wait_commit();
    active = table_a;
    trigger_sources();
    done_interrupts();
    arm_and_stop();
    u_fw.read_expect(RegMissedTrigCount, 0);
    secondary_role();
    state_length_zero();
    counter_wrap();
    boundary_requests();
    firing_status();
    element_reserved();
    u_fw.read_expect(RegDropCount, 0);
    u_fw.read_expect(RegSequence, 32'(records_done));
  endtask

  // 16 lines from 2 to 3 mm, sent from 32 elements, so that a firing drains well within
  // the trigger period
  function automatic event_words_t rearm_event();
    focused_event_t ev;
    event_words_t words;
    int drain;
    ev = '{focus_x_mm: 0.0, focus_z_mm: 30.0, lines: 16, line_step_mm: 0.3, dec4: 1'b1,
           ch128: 1'b1, start_mm: 2.0, end_mm: 3.0, surface_mm: 0.0, fnum: 1.5,
           first_element: 48, last_element: 79, pattern: 0, window: 0, shift: 2,
           angle: 16'h0E00, firings: 1, directivity_cos: 0.0};
    words = encode_focused(setup, ev, fit);
    if (fit.oldest_margin < 0) dv_error("event taps do not fit the 512-sample window");
    drain = int'(SoftTriggerToPulse) + int'(CyclesPerFrame) * (last_frame_of(words) + 2) +
        int'(SlotLaunchCycles) + int'(FiringDrainCycles);
    if (drain + 100 > int'(RearmTriggerPeriod))
      dv_error($sformatf("event drains %0d cycles after its trigger, trigger period %0d", drain,
                         RearmTriggerPeriod));
    $display("STOP and ARM event: d_0 %0d, %0d samples, drained %0d cycles after the trigger",
             ev_first_sample(words), ev_count(words), drain);
    return words;
  endfunction

  // ARM, STOP delay cycles after it, ARM again once STATUS reads stopped, then software
  // triggers at a fixed period; fired stays 0 when the sequencer fails to stop or to fire
  task automatic stop_and_rearm(int unsigned delay, output bit fired);
    logic [31:0] unused_rdata;
    logic [31:0] status;
    logic err;
    longint unsigned arm_done;
    longint unsigned stop_done;
    longint unsigned stopped;
    longint unsigned rearm_done;
    longint unsigned last_launch;
    longint unsigned missed;
    longint unsigned missed_now;
    string label;
    fired = 1'b0;
    label = $sformatf("STOP %0d cycles after ARM", delay);
    read_counter(RegMissedTrigCount, missed);
    u_fw.write_reg(RegIntStatus, 32'h7FF);

    u_fw.u_host.apb_transfer(1'b1, RegCmd, CmdArm, unused_rdata, err);
    arm_done = u_fw.u_host.last_done_edge;
    if (err) dv_error({label, ": PSLVERR on ARM"});
    stop_done = arm_done + 64'(delay);
    u_fw.u_host.apb_transfer(1'b1, RegCmd, CmdStop, unused_rdata, err, stop_done - 2);
    if (err || u_fw.u_host.last_done_edge != stop_done)
      dv_error($sformatf("%s: PSLVERR %0b, STOP done at edge %0d, planned %0d", label, err,
                         u_fw.u_host.last_done_edge, stop_done));

    // the preparation may run to its end before the sequencer stops
    do u_fw.read_reg(RegStatus, status);
    while (status[StatusRunning] && u_fw.u_host.last_done_edge < stop_done + StopPollCycles);
    if (status[StatusRunning]) begin
      dv_error($sformatf("%s: STATUS 0x%08h, still running %0d cycles after the STOP", label,
                         status, StopPollCycles));
      return;
    end
    stopped = u_fw.u_host.last_done_edge;

    u_fw.u_host.apb_transfer(1'b1, RegCmd, CmdArm, unused_rdata, err, stopped + RearmGap - 2);
    rearm_done = u_fw.u_host.last_done_edge;
    if (err || rearm_done != stopped + RearmGap)
      dv_error($sformatf("%s: PSLVERR %0b, second ARM done at edge %0d, planned %0d", label, err,
                         rearm_done, stopped + RearmGap));
    u_fw.read_expect(RegStatus, 32'(1) << StatusRunning, 1'b0, 32'(1) << StatusRunning);
    $display("%s: ARM done at edge %0d, STOP at %0d, stopped by %0d, second ARM at %0d", label,
             arm_done, stop_done, stopped, rearm_done);

    next_entry = 0;
    for (int k = 0; k < int'(RearmTriggers); k++) begin
      soft_fire($sformatf("%s, trigger %0d", label, k + 1),
                rearm_done + 64'((k + 1) * int'(RearmTriggerPeriod)), last_launch);
      if (u_pulser.trig_cycles.size() == 0) begin
        u_fw.read_reg(RegStatus, status);
        read_counter(RegMissedTrigCount, missed_now);
        dv_error($sformatf("%s: trigger %0d of %0d did not fire, STATUS 0x%08h, MISSED_TRIG_COUNT %0d, was %0d",
                           label, k + 1, RearmTriggers, status, missed_now, missed));
        return;
      end
    end
    u_fw.read_expect(RegMissedTrigCount, 32'(missed));
    u_fw.read_expect(RegIntStatus, 0, 1'b0,
                     (32'(1) << IntMissedTrigger) | (32'(1) << IntArmRefused));
    wait_ready(last_launch);
    check_records(label);
    u_fw.stop_and_wait();
    fired = 1'b1;
  endtask

  task automatic stop_in_preparation();
    table_t tbl;
    int unsigned delay;
    bit fired;
    if ($value$plusargs("stop_delay=%d", delay)) stop_delays = '{delay};
    tbl.name = "one focused event";
    tbl.length = 1;
    tbl.words[0] = rearm_event();
    u_fw.write_reg(RegCtrl, 32'(TrigSoftware));
    load_shadow(tbl);
    u_fw.seq_commit();
    u_fw.wait_commit();
    active = tbl;
    foreach (stop_delays[k]) begin
      stop_and_rearm(stop_delays[k], fired);
      if (!fired) return;
    end
    u_fw.read_expect(RegFrameCount, 32'(frames_done));
    u_fw.read_expect(RegSequence, 32'(records_done));
    u_fw.read_expect(RegMissedTrigCount, 0);
    u_fw.read_expect(RegDropCount, 0);
  endtask

  initial begin
    void'($value$plusargs("commit_offset=%d", commit_offset));
    rtb = $test$plusargs("rtb");
    u_afe.source = SourceRamp;
    u_afe.ramp_step = 1;
    u_afe.ramp_channel_step = 101;
    harness_start();
    entry_check = 1'b1;
    program_geometry();

    // +controls runs the sequencer controls alone, from both banks empty
    if ($test$plusargs("controls")) begin
      controls();
      void'(u_latency.report());
      void'(u_ring.report());
      harness_finish();
    end

    // +stop_prepare runs STOP during the ARM preparation alone, +stop_delay=<n> one delay
    if ($test$plusargs("stop_prepare")) begin
      stop_in_preparation();
      void'(u_latency.report());
      void'(u_ring.report());
      harness_finish();
    end

    // +rtb runs the commit at the boundary of an RTB frame alone
    if (rtb) begin
      u_fw.write_reg(RegCtrl, 32'(TrigSoftware));
      load_shadow(table_a);
      u_fw.seq_commit();
      u_fw.wait_commit();
      active = table_a;
      u_fw.write_reg(RegCmd, CmdArm);
      repeat (SettleCycles) @(posedge clk);
      commit_in_last_event();
      u_fw.read_expect(RegFrameCount, 32'(frames_done));
      u_fw.read_expect(RegSequence, 32'(records_done));
      u_fw.read_expect(RegDropCount, 32'(slot_drops));
      u_fw.read_expect(RegMissedTrigCount, 0);
      u_fw.read_expect(RegIntStatus, 0, 1'b0, 32'(1) << IntGroupInvalid);
      void'(u_latency.report());
      void'(u_ring.report());
      harness_finish();
    end

    // +commit_abort runs a commit in an aborted last event alone
    if ($test$plusargs("commit_abort")) begin
      u_fw.write_reg(RegCtrl, 32'(TrigSoftware));
      load_shadow(table_a);
      u_fw.seq_commit();
      u_fw.wait_commit();
      active = table_a;
      u_fw.write_reg(RegCmd, CmdArm);
      repeat (SettleCycles) @(posedge clk);
      commit_in_aborted_event();
      void'(u_latency.report());
      void'(u_ring.report());
      harness_finish();
    end

    // +random=<n> runs only n frames of the random short events, 0 for all of them
    if ($value$plusargs("random=%d", random_frames)) begin
      u_fw.write_reg(RegCtrl, 32'(TrigSoftware));
      random_events(random_frames);
      void'(u_latency.report());
      void'(u_ring.report());
      harness_finish();
    end

    // ARM with COMMIT straight after reset, while the active frame is still empty
    load_shadow(table_a);
    u_fw.write_reg(RegCtrl, 32'(TrigSoftware));
    timed_commit(CmdArm | CmdCommit, "ARM with COMMIT after reset");
    u_fw.read_expect(RegFrameLenActive, table_a.length);
    arm_after_reset();
    active = table_a;
    repeat (SettleCycles) @(posedge clk);
    commit_in_last_event();

    // commit while stopped swaps two cycles after the write
    u_fw.stop_and_wait();
    load_shadow(table_a);
    timed_commit(CmdCommit, "commit while stopped");
    u_fw.read_expect(RegFrameLenActive, table_a.length);
    u_fw.read_expect(RegStatus, 0, 1'b0, 32'h3);

    // ARM with COMMIT over a non-empty active frame runs the new table from its start
    load_shadow(table_b);
    timed_commit(CmdArm | CmdCommit, "ARM with COMMIT");
    u_fw.read_expect(RegStatus, 32'h1, 1'b0, 32'h3);
    u_fw.read_expect(RegFrameLenActive, table_b.length);
    active = table_b;
    next_entry = 0;
    repeat (SettleCycles) @(posedge clk);
    run_frame("after ARM with COMMIT");
    check_records("ARM with COMMIT");

    u_fw.stop_and_wait();
    load_shadow(table_a);
    timed_commit(CmdCommit, "commit while stopped");
    active = table_a;
    next_entry = 0;
    u_fw.write_reg(RegCmd, CmdArm);
    repeat (SettleCycles) @(posedge clk);

    software_phases();
    external_phases();
    timer_phases();
    u_fw.read_expect(RegFrameCount, 32'(frames_done));
    u_fw.read_expect(RegSequence, 32'(records_done));
    u_fw.read_expect(RegMissedTrigCount, 0);
    u_fw.read_expect(RegDropCount, 0);

    pattern_checker(SourceRamp, 32'(PatternRamp), "ramp");
    pattern_checker(SourceLfsr, 32'(PatternPrbs), "PRBS");

    void'(u_latency.report());
    void'(u_ring.report());
    harness_finish();
  end

endmodule
