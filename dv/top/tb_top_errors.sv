module tb_top_errors;

  localparam longint unsigned WatchdogCycles = 2500000;

  `include "rkb_dv_top_harness.svh"
  `include "rkb_dv_rtb_plan.svh"

  localparam longint unsigned RingBase = 64'h1_2000_0000;
  localparam int unsigned RingBytes = 32'h0000_4000;
  localparam int unsigned EventsPerFrame = 2;
  localparam int unsigned Lines = 3;
  localparam int unsigned DepthCount = 280;
  localparam int unsigned SettleCycles = 2000;
  localparam int unsigned PollCycles = 200;
  localparam int unsigned ErrorBurst = 20;
  localparam int unsigned ShortPeriodCycles = 7;
  localparam int unsigned MidWindowCycles = 4000;
  localparam int unsigned StatusGuard = 8;
  localparam int unsigned StatusGapMin = 300;
  localparam int unsigned StatusGapSpan = 1500;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [1:0] RespDecErr = 2'b11;
  localparam int unsigned PatternErrMax = 65535;
  localparam int unsigned PatternSlackFrames = 4;
  localparam int unsigned PatternHoldFrames = 3000;
  localparam int unsigned PatternHoldReads = 6;
  localparam int unsigned IdleGapFrames = 50;
  localparam int unsigned WindowGapFrames = 5;
  localparam int unsigned TriggerGapFrames = 30;
  localparam int MidWindowFrame = 400;
  localparam int unsigned DmaFifoEntries = 64;
  localparam int InFlightFromPulse = -63;
  localparam logic [31:0] AfeErrorChecked = (32'(1) << IntAfeError) | (32'(1) << IntDrop);

  typedef enum int {
    OutcomeWritten,
    OutcomeAborted,
    OutcomeAxiError,
    OutcomeDmaStopped,
    OutcomeOverflow
  } outcome_e;

  // cycle stamps of one firing, from the ports and observation points
  typedef struct {
    int unsigned entry;
    int unsigned firing;
    longint unsigned accept;
    longint unsigned first_fifo;
    longint unsigned last_launch;
    longint unsigned drained;
    int unsigned dropped;
  } firing_stamp_t;

  typedef struct {
    longint unsigned done_edge;
    logic [31:0] frames;
    logic [31:0] drops;
    logic [31:0] overflows;
    logic [31:0] status;
  } status_sample_t;

  probe_setup_t setup;
  event_words_t event_table[EventsPerFrame];
  window_fit_t fit;

  // own count
  int unsigned next_entry = 0;
  longint unsigned frames_done = 0;
  longint unsigned drops = 0;
  longint unsigned overflows = 0;
  longint unsigned afe_errors = 0;
  longint unsigned missed = 0;
  longint unsigned sequence_number = 0;
  int unsigned alloc_offset = 0;
  int unsigned ring_read = 0;
  bit dma_stopped = 1'b0;
  firing_stamp_t stamps[$];
  longint unsigned frame_stamps[$];

  // +rtb makes the frame an RTB group of a first event and a last event of two firings,
  // LINE_STEP 1, so that the second firing finds the slots of lines 0 and 1 invalid
  localparam int unsigned RtbStep = 1;
  localparam int unsigned RtbLastFirings = 2;
  bit rtb = 1'b0;
  int unsigned next_firing = 0;
  logic [RtbSlots-1:0] slot_valid = '0;
  bit group_invalid_pending = 1'b0;
  bit ring_drop_seen = 1'b0;

  // AXI snoop: write responses other than OKAY and address handshakes after them
  longint unsigned error_response_cycle = 0;
  longint unsigned aw_after_error = 0;
  bit watch_aw = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (bvalid && bready && bresp != RespOkay && error_response_cycle == 0)
        error_response_cycle = cycle;
      if (watch_aw && awvalid && awready && error_response_cycle != 0 &&
          cycle > error_response_cycle + 1)
        aw_after_error++;
    end
  end

  // random status reads
  bit status_active = 1'b0;
  status_sample_t status_log[$];
  int unsigned status_seed = 5;

  task automatic status_sampler();
    status_sample_t sample;
    forever begin
      wait (status_active);
      repeat (StatusGapMin + $urandom(status_seed) % StatusGapSpan) @(posedge clk);
      status_seed = $urandom(status_seed);
      if (!status_active) continue;
      u_fw.status_read(sample.frames, sample.drops, sample.overflows, sample.status);
      sample.done_edge = u_fw.u_host.last_done_edge;
      status_log.push_back(sample);
    end
  endtask

  function automatic event_words_t error_event(int unsigned entry);
    focused_event_t ev;
    event_words_t words;
    ev = '{focus_x_mm: 0.0, focus_z_mm: 15.0, lines: Lines, line_step_mm: 0.3, dec4: 1'b1,
           ch128: 1'b1, start_mm: 5.0, end_mm: 60.0, surface_mm: 0.0, fnum: 1.5,
           first_element: 0, last_element: NumChannels - 1, pattern: 0, window: 0, shift: 2,
           angle: 16'h0E00 + entry, firings: 1, directivity_cos: 0.0};
    words = encode_focused(setup, ev, fit);
    words[EvTiming][27:16] = 12'(DepthCount);
    if (rtb) begin
      words[EvCtrl][10:9] = entry == 0 ? 2'(CompoundFirst) : 2'(CompoundLast);
      words[EvCtrl][18:11] = entry == 0 ? 8'd1 : 8'(RtbLastFirings);
      words[EvCtrl][RtbBit] = 1'b1;
      words[EvAngle][23:16] = 8'(entry * RtbStep);
      words[EvAngle][28:24] = 5'(RtbStep);
      words[EvOriginX] = words[EvOriginX] + 32'(mm_units(0.3 * real'(entry * RtbStep)));
    end
    fit = fit_window(setup, words, -2, 8);
    words[EvTiming][15:0] = 16'(fit.first_sample);
    if (fit.oldest_margin < 0) dv_error("event taps do not fit the 512-sample window");
    return words;
  endfunction

  task automatic program_events();
    logic [1:0] states[$];
    setup = linear_hann_setup(0.3);
    u_fw.probe_load(setup);
    u_fw.window_load(setup, 0);
    states = '{rkb_pkg::PulsePositive, rkb_pkg::PulseEnd};
    u_fw.pattern_load(0, states);
    u_fw.write_reg(RegProbeEnd0X, setup.elem_x[0]);
    u_fw.write_reg(RegProbeEnd1X, setup.elem_x[NumChannels-1]);
    for (int e = 0; e < EventsPerFrame; e++) begin
      event_table[e] = error_event(e);
      u_fw.seq_event(e, event_table[e]);
    end
    $display("events: %0d lines, d_0 %0d, %0d samples, record %0d bytes, ring %0d bytes",
             Lines, ev_first_sample(event_table[0]), DepthCount, record_bytes(), RingBytes);
    u_fw.write_reg(RegFrameLen, EventsPerFrame);
    u_fw.ring_setup(RingBase, RingBytes);
    u_fw.seq_commit();
    u_fw.wait_commit();
    u_fw.trig_arm(int'(TrigSoftware));
    u_ring.configure(RingBase, RingBytes);
    repeat (SettleCycles) @(posedge clk);
  endtask

  function automatic int unsigned record_bytes();
    return RecordAlignBytes * record_units(DepthCount);
  endfunction

  // the allocation rule of the ring for the record lines of an RTB firing: a line dropped
  // for a clear slot bit takes no space, the first line that does not fit is dropped with
  // every later line, and each line is counted once
  function automatic int unsigned allocate_rtb(int unsigned entry, int unsigned firing,
                                               outcome_e outcome, output int unsigned dropped);
    event_words_t words;
    rtb_firing_t plan;
    int unsigned allocated;
    bit full;
    words = event_table[entry];
    allocated = 0;
    dropped = 0;
    if (outcome == OutcomeAborted || outcome == OutcomeAxiError || outcome == OutcomeDmaStopped) begin
      dropped = record_lines(words);
      slot_valid = '0;
      return 0;
    end
    plan = rtb_first_slot(words, slot_valid);
    if (plan.group_invalid) group_invalid_pending = 1'b1;
    full = outcome == OutcomeOverflow;
    for (int line = 0; line < plan.record_lines; line++) begin
      if (plan.dropped[line]) continue;
      if (!full && (alloc_offset - ring_read + RingBytes) % RingBytes + record_bytes() > RingBytes - 64) begin
        full = 1'b1;
        if (outcome == OutcomeWritten) ring_drop_seen = 1'b1;
      end
      if (full) continue;
      u_ring.expect_record(int'(entry), plan.image_line[line], int'(firing), plan.flags[line],
                           longint'(frames_done), int'($signed(words[EvAngle][15:0])),
                           int'(DepthCount), ev_first_sample(words));
      alloc_offset = (alloc_offset + record_bytes()) % RingBytes;
      allocated++;
    end
    rtb_drain(words, slot_valid);
    dropped = plan.record_lines - allocated;
    return allocated;
  endfunction

  // the allocation rule of the ring: records placed in line order, the first that does
  // not fit is dropped with every later line
  function automatic int unsigned allocate_firing(int unsigned entry);
    int unsigned allocated;
    allocated = 0;
    for (int line = 0; line < int'(Lines); line++) begin
      if ((alloc_offset - ring_read + RingBytes) % RingBytes + record_bytes() > RingBytes - 64)
        break;
      u_ring.expect_record(int'(entry), line, 0, 0, longint'(frames_done),
                           int'($signed(event_table[entry][EvAngle][15:0])), int'(DepthCount),
                           ev_first_sample(event_table[entry]));
      alloc_offset = (alloc_offset + record_bytes()) % RingBytes;
      allocated++;
    end
    return allocated;
  endfunction

  function automatic string outcome_name(outcome_e outcome);
    case (outcome)
      OutcomeWritten: return "written";
      OutcomeAborted: return "aborted";
      OutcomeAxiError: return "AXI error";
      OutcomeDmaStopped: return "DMA stopped";
      default: return "overflow";
    endcase
  endfunction

  // one firing of the next entry, soft-triggered; returns after the firing has drained
  task automatic fire(input outcome_e outcome, input string label,
                      input longint unsigned disturb_after = 0,
                      input bit disturb_halt = 1'b0, input bit disturb_short = 1'b0,
                      input int gap_after = 0, input int unsigned gap_frames = 0);
    firing_stamp_t stamp;
    longint unsigned done_edge;
    longint unsigned first_pulse;
    int unsigned entry;
    int unsigned firing;
    int unsigned allocated;
    int unsigned dropped;
    int first_frame;
    int last_frame;
    bit frame_end;
    longint unsigned limit;
    entry = next_entry;
    firing = next_firing;
    if (rtb && firing + 1 < int'(event_table[entry][EvCtrl][18:11])) begin
      next_firing++;
    end else begin
      next_firing = 0;
      next_entry = (next_entry + 1) % EventsPerFrame;
    end
    frame_end = entry == EventsPerFrame - 1 && next_firing == 0;
    stamp = '{entry: entry, firing: firing, accept: 0, first_fifo: 0, last_launch: 0, drained: 0,
              dropped: 0};

    allocated = 0;
    if (rtb) begin
      allocated = allocate_rtb(entry, firing, outcome, dropped);
      stamp.dropped = dropped;
    end else begin
      if (outcome == OutcomeWritten) allocated = allocate_firing(entry);
      stamp.dropped = Lines - allocated;
    end
    drops += longint'(stamp.dropped);
    sequence_number += longint'(allocated);
    if (outcome == OutcomeOverflow) overflows++;

    u_latency.expect_firing(4, ev_first_sample(event_table[entry]), DepthCount,
                            outcome == OutcomeWritten && allocated != 0);
    u_pulser.clear();
    u_fw.soft_trigger(done_edge);
    stamp.accept = done_edge;
    first_pulse = done_edge + SoftTriggerToPulse;
    u_clock.wait_edge(first_pulse + 2);
    if (u_pulser.trig_cycles.size() != 1 || u_pulser.trig_cycles[0] != longint'(first_pulse))
      dv_error($sformatf("%s: trig_o %0d times, due in cycle %0d", label,
                         u_pulser.trig_cycles.size(), first_pulse));

    if (disturb_after != 0) begin
      u_clock.wait_edge(first_pulse + disturb_after);
      entry_check = 1'b0;
      if (disturb_halt) u_afe.halt();
      if (disturb_short) short_frame();
    end

    // afe_valid_i low from the frame after frame gap_after of the window on; the entry of
    // that frame is seen at most two edges late, ahead of the next frame's falling edge
    if (gap_frames != 0) begin
      while (u_latency.frames_since_sample0() <= gap_after) @(posedge clk);
      u_afe.valid_gap_frames = gap_frames;
    end

    first_frame = 4 * ev_first_sample(event_table[entry]) + 3;
    last_frame = 4 * (ev_first_sample(event_table[entry]) + int'(DepthCount) - 1) + 3;
    if (outcome == OutcomeAborted) begin
      // an abort ends the window at once; the firing has drained within the pipeline depth
      repeat (FrameGapLimit + FiringDrainCycles + 200) @(posedge clk);
      stamp.drained = cycle;
      if (frame_end) frames_done++;
    end else begin
      limit = first_pulse + 64'(12 * (last_frame + 1)) + 1000;
      while (u_latency.frames_since_sample0() <= last_frame && cycle < limit) @(posedge clk);
      if (u_latency.frames_since_sample0() <= last_frame) begin
        dv_error($sformatf("%s: frame %0d of the window never entered", label, last_frame));
        stamp.last_launch = cycle;
      end else begin
        stamp.first_fifo = 64'(u_latency.entries[first_frame]) + FrameToFifoCycles;
        stamp.last_launch = 64'(u_latency.entries[last_frame]) + SlotLaunchCycles;
      end
      stamp.drained = stamp.last_launch + FiringDrainCycles;
      u_clock.wait_edge(stamp.drained + 1);
      if (frame_end) begin
        frames_done++;
        frame_stamps.push_back(stamp.last_launch);
      end
    end
    stamps.push_back(stamp);
    if (rtb)
      $display("%s: event %0d firing %0d %s, %0d of %0d record lines dropped, first pulse in cycle %0d, slot valid bits %04h",
               label, entry, firing, outcome_name(outcome), stamp.dropped,
               record_lines(event_table[entry]), first_pulse, slot_valid);
    else
      $display("%s: event %0d %s, %0d of %0d lines dropped, first pulse in cycle %0d", label,
               entry, outcome_name(outcome), stamp.dropped, Lines, first_pulse);
    $fflush();

    // the next frame's first event is prepared after the boundary
    repeat (PrepareMaxCycles + 20) @(posedge clk);
  endtask

  // one frame period of ShortPeriodCycles, so a frame enters too soon after the last
  task automatic short_frame();
    int unsigned normal;
    normal = u_afe.period_ps;
    @(negedge afe_clk);
    u_afe.period_ps = ShortPeriodCycles * CorePeriodPs;
    @(posedge afe_clk);
    #1ps;
    u_afe.period_ps = normal;
  endtask

  // waits until RING_WRITE reaches the own allocation offset and checks the records
  task automatic wait_records(string label);
    logic [31:0] ring_write;
    int unsigned polls;
    polls = 0;
    do begin
      repeat (PollCycles) @(posedge clk);
      u_fw.read_reg(RegRingWrite, ring_write);
      polls++;
    end while (ring_write != alloc_offset && polls < 100);
    if (ring_write != alloc_offset)
      dv_error($sformatf("%s: RING_WRITE 0x%0h, expected 0x%0h", label, ring_write,
                         alloc_offset));
    void'(u_ring.check_until(ring_write));
  endtask

  task automatic free_ring();
    ring_read = alloc_offset;
    u_fw.write_reg(RegRingRead, ring_read);
  endtask

  // counters and status against the own count; a clear mask of interrupt bits follows
  task automatic check_state(string label, logic [31:0] int_expected,
                             logic [31:0] int_checked);
    u_fw.read_expect(RegFrameCount, 32'(frames_done));
    u_fw.read_expect(RegDropCount, 32'(drops));
    u_fw.read_expect(RegOverflowCount, 32'(overflows));
    u_fw.read_expect(RegAfeErrorCount, 32'(afe_errors));
    u_fw.read_expect(RegMissedTrigCount, 32'(missed));
    u_fw.read_expect(RegSequence, 32'(sequence_number));
    u_fw.read_expect(RegRingWrite, alloc_offset);
    u_fw.read_expect(RegStatus, {27'd0, dma_stopped, 4'b0001}, 1'b0, 32'h1B);
    if (rtb) begin
      int_checked |= 32'(1) << IntGroupInvalid;
      int_expected |= group_invalid_pending ? 32'(1) << IntGroupInvalid : 0;
      group_invalid_pending = 1'b0;
    end
    u_fw.read_expect(RegIntStatus, int_expected, 1'b0, int_checked);
    u_fw.write_reg(RegIntStatus, 32'h7FF);
  endtask

  // status reads against the stamps; a read shows its first access cycle, two before its
  // done edge, and reads near a counter change may see either value
  function automatic void check_status_log(longint unsigned frames_base,
                                           longint unsigned drops_base);
    longint unsigned frames_low;
    longint unsigned frames_high;
    longint unsigned drops_low;
    longint unsigned drops_high;
    bit in_flight;
    int unsigned entry;
    int unsigned firing;
    int unsigned checked;
    checked = 0;
    foreach (status_log[k]) begin
      frames_low = frames_base;
      frames_high = frames_base;
      foreach (frame_stamps[f]) begin
        if (frame_stamps[f] + StatusGuard < status_log[k].done_edge) frames_low++;
        if (frame_stamps[f] < status_log[k].done_edge + StatusGuard) frames_high++;
      end
      drops_low = drops_base;
      drops_high = drops_base;
      in_flight = 1'b0;
      entry = 0;
      firing = 0;
      foreach (stamps[s]) begin
        if (stamps[s].first_fifo + StatusGuard < status_log[k].done_edge)
          drops_low += longint'(stamps[s].dropped);
        if (stamps[s].first_fifo < status_log[k].done_edge + StatusGuard)
          drops_high += longint'(stamps[s].dropped);
        if (longint'(status_log[k].done_edge) - 2 >=
                longint'(stamps[s].accept + SoftTriggerToPulse) + InFlightFromPulse &&
            status_log[k].done_edge - 2 < stamps[s].drained) begin
          in_flight = 1'b1;
          entry = stamps[s].entry;
          firing = stamps[s].firing;
        end
      end
      if (longint'(status_log[k].frames) < frames_low || longint'(status_log[k].frames) > frames_high)
        dv_error($sformatf("status read at edge %0d: FRAME_COUNT %0d, own count %0d to %0d",
                           status_log[k].done_edge, status_log[k].frames, frames_low, frames_high));
      if (longint'(status_log[k].drops) < drops_low || longint'(status_log[k].drops) > drops_high)
        dv_error($sformatf("status read at edge %0d: DROP_COUNT %0d, own count %0d to %0d",
                           status_log[k].done_edge, status_log[k].drops, drops_low, drops_high));
      if (status_log[k].overflows != 32'(overflows))
        dv_error($sformatf("status read at edge %0d: OVERFLOW_COUNT %0d, own count %0d",
                           status_log[k].done_edge, status_log[k].overflows, overflows));
      if (!status_log[k].status[StatusRunning])
        dv_error($sformatf("status read at edge %0d: sequencer not running", status_log[k].done_edge));
      if (status_log[k].status[StatusInFlight] != in_flight ||
          (in_flight && int'(status_log[k].status[15:8]) != int'(entry)) ||
          (in_flight && int'(status_log[k].status[23:16]) != int'(firing)))
        dv_error($sformatf("status read at edge %0d: STATUS 0x%08h, own count %s event %0d",
                           status_log[k].done_edge, status_log[k].status,
                           in_flight ? "in flight" : "idle", entry));
      if (in_flight) checked++;
    end
    $display("status: %0d random reads, %0d in flight", status_log.size(), checked);
    status_log.delete();
  endfunction

  // STATUS reads from the first access cycle after the trigger's CMD write to past the
  // first pulse, and around the drain, one phase of the 4-cycle read spacing per firing
  localparam int StatusEdgeFirst = -4;
  localparam int StatusEdgeLast = 7;

  function automatic void status_edge_check(string label, longint unsigned access,
                                            logic [31:0] status, bit in_flight,
                                            int unsigned entry);
    $display("%s: STATUS 0x%08h in cycle %0d", label, status, access);
    if (status[StatusInFlight] != in_flight ||
        (in_flight && (int'(status[15:8]) != int'(entry) || status[23:16] != 0)))
      dv_error($sformatf("%s: STATUS 0x%08h in cycle %0d, expected %s event %0d", label, status,
                         access, in_flight ? "in flight" : "idle", entry));
  endfunction

  task automatic status_edges();
    int unsigned entry;
    int last_frame;
    int unsigned transfers;
    longint unsigned first_pulse;
    longint unsigned drained;
    longint unsigned access;
    logic [31:0] status;
    logic err;
    for (int phase = 0; phase < 4; phase++) begin
      entry = next_entry;
      last_frame = 4 * (ev_first_sample(event_table[entry]) + int'(DepthCount) - 1) + 3;
      transfers = u_fw.u_host.transfers;
      fork
        fire(OutcomeWritten, "status edges");
        begin
          wait (u_fw.u_host.transfers != transfers);
          first_pulse = u_fw.u_host.last_done_edge + SoftTriggerToPulse;
          for (int offset = 2 + phase - int'(SoftTriggerToPulse); offset <= 8; offset += 4) begin
            access = 64'(longint'(first_pulse) + longint'(offset));
            u_fw.u_host.apb_transfer(1'b0, RegStatus, 0, status, err, access - 1);
            status_edge_check($sformatf("status at the first pulse %0d", offset), access,
                              status, offset >= InFlightFromPulse, entry);
          end
          while (cycle < first_pulse + 2) @(posedge clk);
          while (u_latency.frames_since_sample0() <= last_frame) @(posedge clk);
          drained = 64'(u_latency.entries[last_frame]) + SlotLaunchCycles + FiringDrainCycles;
          for (int offset = StatusEdgeFirst + phase; offset <= StatusEdgeLast; offset += 4) begin
            access = 64'(longint'(drained) + longint'(offset));
            u_fw.u_host.apb_transfer(1'b0, RegStatus, 0, status, err, access - 1);
            status_edge_check($sformatf("status at the drain %0d", offset), access, status,
                              offset < 0, entry);
          end
        end
      join
      wait_records("status edges");
      free_ring();
    end
    check_state("status edges", 0, 32'h7FC);
  endtask

  // the ring fills without software freeing it: a firing is cut at the first record that
  // does not fit, the next is dropped whole, and writing resumes once space is freed
  task automatic ring_full();
    longint unsigned frames_base;
    longint unsigned drops_base;
    int unsigned fit_records;
    fit_records = (RingBytes - 64) / record_bytes();
    if (!rtb && fit_records % Lines == 0) dv_error("ring size gives no partly allocated firing");
    free_ring();
    frames_base = frames_done;
    drops_base = drops;
    stamps.delete();
    frame_stamps.delete();
    status_active = 1'b1;
    if (rtb) begin
      // RTB firings up to the first that the ring cuts, and two more
      ring_drop_seen = 1'b0;
      while (!ring_drop_seen && stamps.size() < 4 * fit_records) fire(OutcomeWritten, "ring full");
      if (!ring_drop_seen) dv_error("ring full: no firing planned past the ring space");
      for (int f = 0; f < 2; f++) fire(OutcomeWritten, "ring full");
    end else begin
      for (int f = 0; f < int'(fit_records / Lines) + 2; f++) fire(OutcomeWritten, "ring full");
    end
    wait_records("ring full");
    check_state("ring full", 32'(1) << IntDrop, 32'(1) << IntDrop);
    free_ring();
    fire(OutcomeWritten, "ring freed");
    fire(OutcomeWritten, "ring freed");
    status_active = 1'b0;
    wait_records("ring freed");
    free_ring();
    check_state("ring freed", 0, 32'(1) << IntDrop);
    check_status_log(frames_base, drops_base);
  endtask

  // an error response drops its firing and every later one until RING_REARM
  task automatic axi_error(logic [1:0] response, string label);
    logic [31:0] status;
    u_mem.error_resp = response;
    u_mem.error_bursts.push_back(longint'(u_mem.aw_count + ErrorBurst));
    error_response_cycle = 0;
    aw_after_error = 0;
    watch_aw = 1'b1;
    dma_stopped = 1'b1;
    fire(OutcomeAxiError, label);
    if (error_response_cycle == 0) dv_error($sformatf("%s: no error response given", label));
    fire(OutcomeDmaStopped, {label, ", DMA stopped"});
    check_state(label, 32'(1) << IntAxiError, (32'(1) << IntAxiError) | (32'(1) << IntDrop));
    if (aw_after_error != 0)
      dv_error($sformatf("%s: %0d bursts issued after the error response", label,
                         aw_after_error));
    u_fw.write_reg(RegCmd, CmdRingRearm);
    repeat (10) @(posedge clk);
    u_fw.read_reg(RegStatus, status);
    if (status[StatusDmaStopped]) dv_error($sformatf("%s: DMA still stopped after RING_REARM", label));
    dma_stopped = 1'b0;
    watch_aw = 1'b0;
    u_mem.error_bursts.delete();
    fire(OutcomeWritten, {label, ", rearmed"});
    wait_records(label);
    free_ring();
    check_state({label, ", rearmed"}, 0, 32'(1) << IntAxiError);
  endtask

  // DMA FIFO level at the observation point
  int unsigned fifo_peak = 0;

  always @(posedge clk)
    if (rst_n && int'(u_dut.u_out_dma.fifo_count) > fifo_peak)
      fifo_peak = int'(u_dut.u_out_dma.fifo_count);

  // AW and W held off for a whole firing fill the DMA FIFO
  task automatic fifo_overflow();
    if (rtb) begin
      while (!(next_entry == 1 && next_firing == 1)) begin
        fire(OutcomeWritten, "before the overflow");
        wait_records("before the overflow");
        free_ring();
      end
      check_state("before the overflow", 0, 0);
    end
    for (int ch = 0; ch < 2; ch++) u_mem.set_stall(ch, 100, 1);
    fifo_peak = 0;
    fire(OutcomeOverflow, "DMA FIFO overflow");
    $display("DMA FIFO overflow: peak %0d of %0d entries", fifo_peak, DmaFifoEntries);
    if (fifo_peak != DmaFifoEntries)
      dv_error($sformatf("DMA FIFO overflow with a peak of %0d of %0d entries", fifo_peak,
                         DmaFifoEntries));
    for (int ch = 0; ch < 2; ch++) u_mem.set_stall(ch, 0, 1);
    repeat (2000) @(posedge clk);
    check_state("DMA FIFO overflow", (32'(1) << IntOverflow),
                (32'(1) << IntOverflow) | (32'(1) << IntAxiError) | (32'(1) << IntDrop));
    fire(OutcomeWritten, "after the overflow");
    if (rtb) fire(OutcomeWritten, "after the overflow");
    wait_records("after the overflow");
    free_ring();
    check_state("after the overflow", 0, 32'(1) << IntOverflow);
  endtask

  // a second trigger while the firing is in flight is ignored and counted
  task automatic trigger_while_busy();
    fork
      fire(OutcomeWritten, "trigger while busy");
      begin
        longint unsigned done_edge;
        repeat (MidWindowCycles) @(posedge clk);
        u_fw.soft_trigger(done_edge);
        missed++;
        $display("second trigger completed at edge %0d", done_edge);
      end
    join
    wait_records("trigger while busy");
    free_ring();
    check_state("trigger while busy", 32'(1) << IntMissedTrigger, 32'(1) << IntMissedTrigger);
  endtask

  task automatic frame_rate_errors();
    // outside a receive window nothing is aborted
    entry_check = 1'b0;
    short_frame();
    afe_errors++;
    repeat (5 * CyclesPerFrame) @(posedge clk);
    entry_check = 1'b1;
    check_state("short frame period while idle", 32'(1) << IntAfeError, AfeErrorChecked);

    afe_errors++;
    fire(OutcomeAborted, "short frame period in a window", MidWindowCycles, 1'b0, 1'b1);
    repeat (5 * CyclesPerFrame) @(posedge clk);
    entry_check = 1'b1;
    check_state("short frame period in a window", 32'(1) << IntAfeError, AfeErrorChecked);
    fire(OutcomeWritten, "after the short frame period");
    wait_records("after the short frame period");
    free_ring();
    check_state("after the short frame period", 0, 32'(1) << IntAfeError);
  endtask

  // the frame clock stops for good in a receive window, then a trigger finds no frames
  task automatic clock_stops();
    logic [31:0] value;
    afe_errors++;
    fire(OutcomeAborted, "frame clock stopped in a window", MidWindowCycles, 1'b1, 1'b0);
    check_state("frame clock stopped in a window", 32'(1) << IntAfeError, AfeErrorChecked);
    afe_errors++;
    fire(OutcomeAborted, "trigger with the frame clock stopped");
    check_state("trigger with the frame clock stopped", 32'(1) << IntAfeError,
                AfeErrorChecked);
    u_fw.read_expect(RegId, BlockId);
    repeat (20000) @(posedge clk);
    u_fw.read_reg(RegAfeErrorCount, value);
    if (value != 32'(afe_errors))
      dv_error($sformatf("AFE_ERROR_COUNT %0d with the clock stopped, expected %0d", value,
                         afe_errors));
  endtask

  // first cycle of irq_o high since irq_first was cleared, and the last frame entry then
  longint unsigned irq_first = 0;
  longint irq_last_entry = -1;

  always @(posedge clk)
    if (rst_n && irq === 1'b1 && irq_first == 0) begin
      irq_first = cycle;
      irq_last_entry = last_entry;
    end

  // with only AFE_ERROR enabled, irq_o rises in the cycle in which 12 cycles have passed
  // without an entry since the later of the last entry and the first pulse, or one later
  task automatic check_gap_error(string label);
    longint unsigned pulse;
    longint unsigned due;
    pulse = u_pulser.trig_cycles.size() != 0 ? u_pulser.trig_cycles[0] : 0;
    due = (irq_last_entry > longint'(pulse) ? longint'(irq_last_entry) : pulse) + FrameGapLimit;
    $display("%s: AFE_ERROR on irq_o in cycle %0d, last entry %0d, first pulse %0d", label,
             irq_first, irq_last_entry, pulse);
    if (irq_first < due || irq_first > due + 1)
      dv_error($sformatf("%s: AFE_ERROR on irq_o first in cycle %0d, the frame-rate error is due in cycle %0d",
                         label, irq_first, due));
  endtask

  // irq_o may still be high just after the W1C write of INT_STATUS, so the watch restarts
  // once it is low
  task automatic irq_rearm();
    int unsigned waited;
    waited = 0;
    while (irq !== 1'b0 && waited < StatusGuard) begin
      @(posedge clk);
      waited++;
    end
    if (irq !== 1'b0)
      dv_error($sformatf("irq_o still high %0d cycles after INT_STATUS was cleared", waited));
    else if (waited != 0)
      $display("irq_o low %0d cycles after the INT_STATUS clear completed", waited);
    irq_first = 0;
  endtask

  function automatic string entry_place();
    return next_entry == 0 ? "between frames" : "between the firings of a frame";
  endfunction

  // afe_valid_i low while no receive window is open changes nothing; in a window, 12 cycles
  // without a frame entry are a frame-rate error that aborts the firing
  task automatic valid_gaps();
    int last_frame;
    u_fw.write_reg(RegIntEnable, 32'(1) << IntAfeError);
    irq_first = 0;
    for (int k = 0; k < int'(EventsPerFrame); k++) begin
      u_afe.valid_gap_frames = IdleGapFrames;
      repeat ((IdleGapFrames + 2) * CyclesPerFrame) @(posedge clk);
      fire(OutcomeWritten, {"afe_valid_i low ", entry_place()});
    end
    wait_records("afe_valid_i low while idle");
    free_ring();
    check_state("afe_valid_i low while idle", 0, 32'(1) << IntAfeError);

    // the window closes with the launch of the slot of its last frame
    last_frame = 4 * (ev_first_sample(event_table[next_entry]) + int'(DepthCount) - 1) + 3;
    fire(OutcomeWritten, "afe_valid_i low from the frame after the window's last", 0, 1'b0,
         1'b0, last_frame, WindowGapFrames);
    wait_records("afe_valid_i low after the window");
    free_ring();
    check_state("afe_valid_i low after the window", 0, 32'(1) << IntAfeError);
    if (irq_first != 0) dv_error($sformatf("irq_o high in cycle %0d with no AFE error", irq_first));

    last_frame = 4 * (ev_first_sample(event_table[next_entry]) + int'(DepthCount) - 1) + 3;
    afe_errors++;
    irq_rearm();
    fire(OutcomeAborted, "afe_valid_i low on the window's last frame", 0, 1'b0, 1'b0,
         last_frame - 1, WindowGapFrames);
    check_gap_error("afe_valid_i low on the window's last frame");
    check_state("afe_valid_i low on the window's last frame", 32'(1) << IntAfeError,
                AfeErrorChecked);

    afe_errors++;
    irq_rearm();
    fire(OutcomeAborted, "one frame with afe_valid_i low in a window", 0, 1'b0, 1'b0,
         MidWindowFrame, 1);
    check_gap_error("one frame with afe_valid_i low in a window");
    check_state("one frame with afe_valid_i low in a window", 32'(1) << IntAfeError,
                AfeErrorChecked);

    afe_errors++;
    irq_rearm();
    u_afe.valid_gap_frames = TriggerGapFrames;
    fire(OutcomeAborted, "trigger with afe_valid_i low");
    check_gap_error("trigger with afe_valid_i low");
    check_state("trigger with afe_valid_i low", 32'(1) << IntAfeError, AfeErrorChecked);

    irq_rearm();
    fire(OutcomeWritten, "after the afe_valid_i gaps");
    wait_records("after the afe_valid_i gaps");
    free_ring();
    check_state("after the afe_valid_i gaps", 0, 32'(1) << IntAfeError);
    if (irq_first != 0) dv_error($sformatf("irq_o high in cycle %0d with no AFE error", irq_first));
    u_fw.write_reg(RegIntEnable, 0);
    $display("afe_valid_i low on %0d frame clock edges", u_afe.valid_low_edges);
  endtask

  // lanes whose count is read against the frames entered since the mode write; the
  // entry cycle of the checked frame and the crossing of the count are not specified, so
  // a running count may lag or lead the entries around the read by PatternSlackFrames
  task automatic pattern_expect(string label, bit odd_lanes, bit even_lanes,
                                longint unsigned since);
    logic [31:0] value;
    longint low;
    longint high;
    bit counting;
    for (int k = 0; k < int'(NumAfeLanes); k++) begin
      counting = (k % 2 == 1) ? odd_lanes : even_lanes;
      low = longint'(entries_seen - since) - longint'(PatternSlackFrames);
      u_fw.read_reg(RegPatternError0 + 16'(4 * k), value);
      high = longint'(entries_seen - since) + longint'(PatternSlackFrames);
      if (low < 0) low = 0;
      if (low > longint'(PatternErrMax)) low = longint'(PatternErrMax);
      if (high > longint'(PatternErrMax)) high = longint'(PatternErrMax);
      if (!counting && value != 0)
        dv_error($sformatf("%s: PATTERN_ERR%0d = %0d on clean data, expected 0", label, k,
                           value));
      if (counting && (longint'(value) < low || longint'(value) > high))
        dv_error($sformatf("%s: PATTERN_ERR%0d = %0d, expected %0d to %0d", label, k, value,
                           low, high));
    end
    $display("%s: %0d frames since the mode write", label, entries_seen - since);
  endtask

  task automatic wait_entries(longint unsigned since, longint unsigned frames);
    while (entries_seen - since < frames) @(posedge clk);
  endtask

  // ramp mode on until the counts of the odd lanes have saturated
  task automatic pattern_saturate(string label);
    longint unsigned since;
    u_fw.write_reg(RegTestPattern, 32'(PatternRamp));
    since = entries_seen;
    wait_entries(since, 300);
    pattern_expect({label, ", rising"}, 1'b1, 1'b0, since);
    wait_entries(since, longint'(PatternErrMax) - 50);
    pattern_expect({label, ", below the maximum"}, 1'b1, 1'b0, since);
    wait_entries(since, longint'(PatternErrMax) + 2 * PatternSlackFrames);
    pattern_expect({label, ", at the maximum"}, 1'b1, 1'b0, since);
  endtask

  // PATTERN_ERR counts up to 65535 and holds there; a mode change and a core reset clear it
  task automatic pattern_saturation();
    longint unsigned since;
    logic [31:0] value;
    logic err;
    u_fw.write_reg(RegTestPattern, 0);
    u_afe.ramp_step = 1;
    u_afe.steady_flip = '0;
    for (int k = 1; k < int'(NumAfeLanes); k += 2) u_afe.steady_flip[8*k+3] = AdcW'(1);
    repeat (5 * CyclesPerFrame) @(posedge clk);
    pattern_saturate("pattern ramp");

    // no wrap while wrong frames go on
    since = entries_seen;
    for (int r = 0; r < int'(PatternHoldReads); r++) begin
      wait_entries(since, 64'(PatternHoldFrames / PatternHoldReads * (r + 1)));
      for (int k = 0; k < int'(NumAfeLanes); k++)
        u_fw.read_expect(RegPatternError0 + 16'(4 * k), (k % 2 == 1) ? PatternErrMax : 0);
    end

    // same mode keeps the count, read only
    u_fw.write_reg(RegTestPattern, 32'(PatternRamp));
    u_fw.write_expect(RegPatternError0 + 16'(4), 0, 1'b1);
    for (int k = 0; k < int'(NumAfeLanes); k++)
      u_fw.read_expect(RegPatternError0 + 16'(4 * k), (k % 2 == 1) ? PatternErrMax : 0);

    // a change to PRBS clears and counts again, ramp data failing on every lane
    u_fw.write_reg(RegTestPattern, 32'(PatternPrbs));
    since = entries_seen;
    pattern_expect("pattern ramp to PRBS", 1'b1, 1'b1, since);
    wait_entries(since, 500);
    pattern_expect("pattern PRBS on ramp data", 1'b1, 1'b1, since);

    // a change to off clears and stops the count
    u_fw.write_reg(RegTestPattern, 0);
    for (int k = 0; k < int'(NumAfeLanes); k++)
      u_fw.read_expect(RegPatternError0 + 16'(4 * k), 0);
    repeat (100 * CyclesPerFrame) @(posedge clk);
    for (int k = 0; k < int'(NumAfeLanes); k++)
      u_fw.read_expect(RegPatternError0 + 16'(4 * k), 0);

    // a core reset while saturated, with wrong frames still arriving
    pattern_saturate("pattern ramp again");
    entry_check = 1'b0;
    u_fw.timing_check = 1'b0;
    u_clock.reset_core(20);
    u_fw.u_host.apb_transfer(1'b0, RegPatternError0 + 16'(4), 0, value, err,
                             u_clock.exit_cycle);
    if (err || value != 0 || u_fw.u_host.last_done_edge != u_clock.exit_cycle + 2 + RegReadWaitCycles)
      dv_error($sformatf("PATTERN_ERR1 read in the first cycle out of reset (%0d): 0x%08h, PSLVERR %0b, done at edge %0d",
                         u_clock.exit_cycle, value, err, u_fw.u_host.last_done_edge));
    u_fw.timing_check = 1'b1;
    u_fw.read_expect(RegTestPattern, 0);
    for (int k = 0; k < int'(NumAfeLanes); k++)
      u_fw.read_expect(RegPatternError0 + 16'(4 * k), 0);
    repeat (100 * CyclesPerFrame) @(posedge clk);
    entry_check = 1'b1;
    for (int k = 0; k < int'(NumAfeLanes); k++)
      u_fw.read_expect(RegPatternError0 + 16'(4 * k), 0);

    // the cleared count starts again from zero
    u_fw.write_reg(RegTestPattern, 32'(PatternRamp));
    since = entries_seen;
    wait_entries(since, 300);
    pattern_expect("pattern ramp after the reset", 1'b1, 1'b0, since);
    u_fw.write_reg(RegTestPattern, 0);
    u_afe.steady_flip = '0;
  endtask

  // ring registers that take writes only while the sequencer is stopped and the DMA has drained
  localparam int unsigned ChannelB = 2;
  localparam int unsigned ReleaseLead = 20;
  localparam logic [31:0] OtherRingBaseLo = 32'h7654_3000;
  localparam logic [31:0] OtherRingBaseHi = 32'h0000_0003;
  localparam logic [31:0] OtherRingSize = 32'h0000_8000;
  localparam int unsigned StatusDmaBusy = 5;
  localparam int unsigned CounterCount = 9;

  typedef logic [31:0] counter_values_t[CounterCount];

  longint unsigned response_cycles[$];
  longint unsigned afe_release_cycle = 0;

  always @(posedge clk) if (rst_n && bvalid && bready) response_cycles.push_back(cycle);
  always @(posedge afe_rst_n) afe_release_cycle = cycle;

  // FRAME_COUNT to CASCADE_ERROR_COUNT
  task automatic read_counters(output counter_values_t values);
    foreach (values[k]) u_fw.read_reg(RegFrameCount + ApbAddrW'(4 * k), values[k]);
  endtask

  task automatic expect_counters(string label, counter_values_t earlier);
    counter_values_t later;
    read_counters(later);
    foreach (later[k])
      if (later[k] != earlier[k])
        dv_error($sformatf("%s: counter at 0x%03h went from %0d to %0d", label,
                           RegFrameCount + ApbAddrW'(4 * k), earlier[k], later[k]));
  endtask

  task automatic ring_write_refused(string label);
    logic [ApbAddrW-1:0] addresses[3];
    logic [31:0] values[3];
    logic [31:0] old_value;
    counter_values_t counters;
    addresses = '{RegRingBaseLo, RegRingBaseHi, RegRingSize};
    values = '{OtherRingBaseLo, OtherRingBaseHi, OtherRingSize};
    read_counters(counters);
    foreach (addresses[k]) begin
      u_fw.read_reg(addresses[k], old_value);
      u_fw.write_expect(addresses[k], values[k], 1'b1);
      u_fw.read_expect(addresses[k], old_value);
    end
    expect_counters(label, counters);
  endtask

  // the firing's last responses are held from its last frame on, with STOP after its pulse
  task automatic fire_held(string label, bit stop);
    int unsigned entry;
    int last_frame;
    entry = next_entry;
    last_frame = 4 * (ev_first_sample(event_table[entry]) + int'(DepthCount) - 1) + 3;
    fork
      fire(OutcomeWritten, label);
      begin
        @(posedge clk);
        while (u_pulser.trig_cycles.size() == 0) @(posedge clk);
        if (stop) u_fw.write_reg(RegCmd, CmdStop);
        while (u_latency.frames_since_sample0() <= last_frame) @(posedge clk);
        u_mem.set_stall(ChannelB, 100, 1);
      end
    join
  endtask

  task automatic wait_stopped(string label);
    logic [31:0] status;
    int unsigned polls;
    polls = 0;
    do begin
      u_fw.read_reg(RegStatus, status);
      polls++;
    end while (status[StatusRunning] && polls < 1000);
    if (status[StatusRunning]) dv_error($sformatf("%s: sequencer still running", label));
  endtask

  // STOP with the firing's last responses held: the sequencer stops, the DMA has not drained
  task automatic stop_while_draining(string label, output int unsigned held);
    fire_held(label, 1'b1);
    wait_stopped(label);
    repeat (300) @(posedge clk);
    held = u_mem.b_q.size();
    if (held == 0 || u_mem.outstanding != held)
      dv_error($sformatf("%s: %0d responses held, %0d bursts outstanding", label, held,
                         u_mem.outstanding));
    u_fw.read_expect(RegStatus, 32'(1) << StatusDmaBusy, 1'b0,
                     (32'(1) << StatusDmaBusy) | (32'(1) << StatusRunning));
  endtask

  // the held responses go out so that the last is taken in cycle c, and a RING_SIZE write
  // has its access cycle at c + lag
  task automatic release_and_write(string label, int unsigned held, int unsigned lag,
                                   output logic err);
    logic [31:0] unused_rdata;
    longint unsigned release_edge;
    longint unsigned last_response;
    release_edge = cycle + ReleaseLead;
    last_response = release_edge + 64'(held) - 1;
    response_cycles.delete();

    // the access cycle follows the setup cycle that apb_transfer is given
    fork
      begin
        u_clock.wait_edge(release_edge - 1);
        @(negedge clk);
        u_mem.set_stall(ChannelB, 0, 1);
      end
      u_fw.u_host.apb_transfer(1'b1, RegRingSize, OtherRingSize, unused_rdata, err,
                               last_response + 64'(lag) - 1);
    join

    if (response_cycles.size() != held || response_cycles[$] != last_response)
      dv_error($sformatf("%s: %0d responses, the last in cycle %0d, planned %0d in cycle %0d",
                         label, response_cycles.size(),
                         response_cycles.size() != 0 ? response_cycles[$] : 0, held,
                         last_response));
    $display("%s: last response in cycle %0d, RING_SIZE write access in cycle %0d, PSLVERR %0b",
             label, last_response, last_response + 64'(lag), err);
  endtask

  task automatic ring_lock();
    logic [31:0] unused_rdata;
    logic err;
    int unsigned held;
    longint unsigned planned;

    // armed and idle
    ring_write_refused("ring lock, running");

    // DMA busy is still set in cycle c + 2
    stop_while_draining("ring lock, STOP while draining", held);
    ring_write_refused("ring lock, STOP while draining");
    release_and_write("ring lock, write at c + 2", held, 2, err);
    if (!err)
      dv_error("ring lock: RING_SIZE write with its access cycle 2 cycles after the last response was accepted");
    u_fw.read_expect(RegRingSize, RingBytes);
    wait_records("ring lock, STOP while draining");
    free_ring();

    // DMA busy is clear in cycle c + 3
    u_fw.write_reg(RegCmd, CmdArm);
    next_entry = 0;
    repeat (SettleCycles) @(posedge clk);
    stop_while_draining("ring lock, second STOP while draining", held);
    release_and_write("ring lock, write at c + 3", held, 3, err);
    if (err)
      dv_error("ring lock: RING_SIZE write with its access cycle 3 cycles after the last response answered PSLVERR");
    u_fw.read_expect(RegRingSize, OtherRingSize);
    u_fw.read_expect(RegRingWrite, 0);
    u_fw.read_expect(RegRingRead, 0);

    // the records were complete before the accepted write emptied the ring
    void'(u_ring.check_until(alloc_offset));
    alloc_offset = 0;
    ring_read = 0;
    u_fw.write_reg(RegRingSize, RingBytes);
    u_ring.configure(RingBase, RingBytes);

    // first cycle after an AFE reset, sequencer stopped
    entry_check = 1'b0;
    u_afe.reset_assert();
    repeat (50) @(posedge clk);
    @(negedge afe_clk);
    planned = cycle + CyclesPerFrame + 1;
    fork
      u_afe.reset_release();
      u_fw.u_host.apb_transfer(1'b1, RegRingBaseHi, OtherRingBaseHi, unused_rdata, err,
                               planned - 1);
    join
    if (afe_release_cycle + 1 != planned)
      dv_error($sformatf("ring lock: AFE reset released in cycle %0d, write planned in cycle %0d",
                         afe_release_cycle, planned));
    if (err) dv_error("ring lock: RING_BASE_HI write in the first cycle after an AFE reset answered PSLVERR");
    u_fw.read_expect(RegRingBaseHi, OtherRingBaseHi);
    u_fw.write_reg(RegRingBaseHi, {24'd0, RingBase[39:32]});
    repeat (20 * CyclesPerFrame) @(posedge clk);
    entry_check = 1'b1;

    // first cycle after a core reset that abandons a firing with its responses held
    u_fw.write_reg(RegCmd, CmdArm);
    next_entry = 0;
    repeat (SettleCycles) @(posedge clk);
    fire_held("ring lock, core reset while draining", 1'b0);
    entry_check = 1'b0;
    u_fw.timing_check = 1'b0;
    u_clock.reset_core(20);
    u_mem.set_stall(ChannelB, 0, 1);
    u_fw.u_host.apb_transfer(1'b1, RegRingBaseLo, OtherRingBaseLo, unused_rdata, err,
                             u_clock.exit_cycle);
    if (err || u_fw.u_host.last_done_edge != u_clock.exit_cycle + 2)
      dv_error($sformatf("ring lock: RING_BASE_LO write in the first cycle out of reset (%0d): PSLVERR %0b, done at edge %0d",
                         u_clock.exit_cycle, err, u_fw.u_host.last_done_edge));
    u_fw.timing_check = 1'b1;
    u_fw.read_expect(RegRingBaseLo, OtherRingBaseLo);

    // the reset abandoned the held firing's records
    u_ring.expected_q.delete();
    repeat (20 * CyclesPerFrame) @(posedge clk);
    entry_check = 1'b1;
  endtask

  initial begin
    string only;
    bit run_all;
    u_afe.source = SourceRamp;
    u_afe.ramp_step = 37;
    u_afe.ramp_channel_step = 101;
    run_all = !$value$plusargs("only=%s", only);
    rtb = $test$plusargs("rtb");
    harness_start();
    entry_check = 1'b1;
    program_events();
    fork
      status_sampler();
    join_none

    fire(OutcomeWritten, "first firing");
    wait_records("first firing");
    free_ring();
    check_state("first firing", 0, 32'h7FC);
    if (run_all || only == "status") status_edges();

    if (run_all || only == "busy") trigger_while_busy();
    if (run_all || only == "ring") ring_full();
    if (run_all || only == "axi") begin
      axi_error(RespSlvErr, "SLVERR");
      axi_error(RespDecErr, "DECERR");
    end
    if (run_all || only == "overflow") fifo_overflow();
    if (run_all || only == "afe") frame_rate_errors();
    if (run_all || only == "afe" || only == "stop") clock_stops();
    if (only == "pattern") pattern_saturation();
    if (only == "ring_lock") ring_lock();
    if (only == "valid_gap") valid_gaps();

    void'(u_latency.report());
    void'(u_ring.report());
    harness_finish();
  end

endmodule
