module tb_top_throughput;

  localparam longint unsigned WatchdogCycles = 3000000;

  `include "rkb_dv_top_harness.svh"
  `include "rkb_dv_rtb_plan.svh"

  localparam longint unsigned RingBase = 64'h2_4000_0000;
  localparam int unsigned RingBytes = 32'h0010_0000;
  localparam int unsigned MaxEventsPerFrame = 4;
  localparam int unsigned SettleCycles = 3000;
  localparam int unsigned PollCycles = 500;
  localparam int unsigned TriggerLead = 40;
  localparam int unsigned PulseWaitCycles = 200;
  localparam int unsigned DmaFifoEntries = 64;

  // extra cycles past the drain or the preparation bound before the next trigger
  localparam int unsigned ReadyMargin = 20;

  probe_setup_t setup;
  event_words_t event_table[MaxEventsPerFrame];
  window_fit_t fit;

  int unsigned lines = 16;
  int unsigned dec = 4;
  int unsigned channels = 128;
  int unsigned frames = 2;
  int unsigned afe_period = CyclesPerFrame;
  int unsigned sweep_step_ps = 0;
  int unsigned stall_share = 50;
  int unsigned stall_run = 850;
  int unsigned seed = 1;
  int unsigned shared_stalls = 1;
  string stall_kind;

  // +rtb=1 makes the frame one RTB group, LINE_BASE advancing by +line_step=<S>
  int unsigned events_per_frame = 2;
  bit rtb = 1'b0;
  int unsigned line_step = 1;
  logic [RtbSlots-1:0] slot_valid = '0;

  // own record placement and sequence
  int unsigned alloc_offset = 0;
  int unsigned records_planned = 0;
  int unsigned firing_end_offset[$];
  bit header_at[longint unsigned];

  // backlog between the DMA FIFO and the write responses, from the ports
  longint unsigned aw_addresses[$];
  longint unsigned records_allocated = 0;
  longint unsigned headers_acked = 0;
  longint unsigned data_bursts_acked = 0;
  longint unsigned slots_entered = 0;
  longint unsigned samples_entered = 0;
  longint unsigned records_outstanding_max = 0;
  longint unsigned backlog_samples_max = 0;
  int unsigned fifo_peak = 0;
  int unsigned current_lines = 0;
  longint unsigned missed_triggers = 0;
  longint unsigned gap_min = 0;
  longint unsigned gap_max = 0;

  always @(posedge clk) begin
    longint unsigned addr;
    longint unsigned backlog;
    if (rst_n) begin
      if (awvalid && awready) aw_addresses.push_back(longint'(awaddr));
      if (bvalid && bready && aw_addresses.size() != 0) begin
        addr = aw_addresses.pop_front();
        if (header_at.exists(addr)) begin
          headers_acked++;
          header_at.delete(addr);
        end else begin
          data_bursts_acked++;
        end
      end
      if (int'(u_dut.u_out_dma.fifo_count) > fifo_peak)
        fifo_peak = int'(u_dut.u_out_dma.fifo_count);
      if (fifo_write === 1'b1) begin
        if (fifo_depth == 0) records_allocated += longint'(current_lines);
        slots_entered++;
        samples_entered += longint'(current_lines);
      end
      if (records_allocated > headers_acked &&
          records_allocated - headers_acked > records_outstanding_max)
        records_outstanding_max = records_allocated - headers_acked;
      backlog = samples_entered - 8 * data_bursts_acked;
      if (backlog > backlog_samples_max && backlog < (longint'(1) << 40))
        backlog_samples_max = backlog;
    end
  end

  function automatic event_words_t stream_event(int unsigned entry);
    focused_event_t ev;
    event_words_t words;
    int shift_units;
    ev = '{focus_x_mm: 0.0, focus_z_mm: entry == 0 || rtb ? 40.0 : 70.0, lines: lines,
           line_step_mm: entry == 0 || rtb ? 0.3 : 0.2, dec4: dec == 4, ch128: channels == 128,
           start_mm: 2.0, end_mm: 250.0, surface_mm: 0.0, fnum: 1.5, first_element: 0,
           last_element: channels - 1, pattern: 0, window: 0, shift: 4, angle: 16'h0100 + entry,
           firings: 1, directivity_cos: 0.0};
    words = encode_focused(setup, ev, fit);

    // first, accumulate and last events, line 0 of each at image line LINE_BASE
    if (rtb) begin
      words[EvCtrl][10:9] = entry == 0 ? 2'(CompoundFirst) :
          entry == events_per_frame - 1 ? 2'(CompoundLast) : 2'(CompoundAccumulate);
      words[EvCtrl][RtbBit] = 1'b1;
      words[EvAngle][23:16] = 8'(entry * line_step);
      words[EvAngle][28:24] = 5'(line_step);
      words[EvOriginX] = words[EvOriginX] + 32'(mm_units(0.3 * real'(entry * line_step)));
      fit = fit_window(setup, words, -2, 8);
      words[EvTiming][15:0] = 16'(fit.first_sample);
    end

    // a 64-channel event looks through the left half of the probe
    if (channels != NumChannels) begin
      shift_units = (setup.elem_x[0] + setup.elem_x[channels-1]) / 2;
      words[EvOriginX] = words[EvOriginX] + 32'(shift_units);
      words[EvTxX] = words[EvTxX] + 32'(shift_units);
      fit = fit_window(setup, words, -2, 8);
      words[EvTiming][15:0] = 16'(fit.first_sample);
    end
    $display("event %0d: %0d lines, dec %0d, %0d channels, d_0 %0d, %0d samples, margins %0d newest %0d oldest",
             entry, ev_lines(words), ev_dec(words), channels, ev_first_sample(words),
             ev_count(words), fit.newest_margin, fit.oldest_margin);
    if (ev_count(words) != MaxDepths) dv_error("event is not at the deepest depth count");
    if (fit.oldest_margin < 0) dv_error("event taps do not fit the 512-sample window");
    return words;
  endfunction

  // the stream's events sit at the lane capacity; one more line, or the other
  // decimation or channel count, is one past it
  localparam int unsigned SpareEntry = 5;
  int unsigned rejects = 0;

  task automatic check_capacity_boundary();
    logic [31:0] words[$];
    logic [31:0] ctrl;
    ctrl = event_table[0][EvCtrl];
    if (!capacity_accepts(ctrl) || capacity_accepts({ctrl[31:7], 5'(lines + 1), ctrl[1:0]}))
      dv_error("stream event is not at the capacity boundary");
    words.push_back({ctrl[31:7], 5'(lines + 1), ctrl[1:0]});
    if (dec == 4) words.push_back({ctrl[31:8], 1'b0, ctrl[6:0]});
    if (channels != NumChannels) words.push_back({ctrl[31:9], 1'b1, ctrl[7:0]});
    foreach (words[k]) begin
      if (capacity_accepts(words[k])) dv_error("capacity rule of the testbench accepts the word");
      u_fw.write_expect(event_addr(SpareEntry, EvCtrl), words[k], 1'b1);
      rejects++;
      u_fw.read_expect(RegRejectCount, rejects);
    end
    u_fw.read_expect(event_addr(SpareEntry, EvCtrl), 0);
    u_fw.read_expect(event_addr(0, EvCtrl), ctrl);
  endtask

  task automatic program_stream();
    logic [1:0] states[$];
    setup = linear_hann_setup(0.3);
    u_fw.probe_load(setup);
    u_fw.window_load(setup, 0);
    states = '{rkb_pkg::PulsePositive, rkb_pkg::PulseNegative, rkb_pkg::PulseEnd};
    u_fw.pattern_load(0, states);
    u_fw.write_reg(RegStateLength, 4);
    u_fw.write_reg(RegProbeEnd0X, setup.elem_x[0]);
    u_fw.write_reg(RegProbeEnd1X, setup.elem_x[NumChannels-1]);
    for (int e = 0; e < int'(events_per_frame); e++) begin
      event_table[e] = stream_event(e);
      u_fw.seq_event(e, event_table[e]);
    end
    check_capacity_boundary();
    u_fw.write_reg(RegFrameLen, events_per_frame);
    u_fw.ring_setup(RingBase, RingBytes);
    u_fw.seq_commit();
    u_fw.wait_commit();
    u_fw.trig_arm(int'(TrigSoftware));
    u_ring.configure(RingBase, RingBytes);
  endtask

  // records of one firing, placed in order as the ring rules place them
  function automatic void plan_records(int unsigned entry, int unsigned frame);
    event_words_t words;
    int unsigned bytes;
    words = event_table[entry];
    bytes = RecordAlignBytes * record_units(ev_count(words));
    if (rtb) begin
      plan_rtb_records(entry, frame);
      return;
    end
    for (int line = 0; line < ev_lines(words); line++) begin
      if ((alloc_offset - u_ring.read_offset + RingBytes) % RingBytes + bytes > RingBytes - 64)
        dv_error($sformatf("planned record %0d does not fit the ring", records_planned));
      header_at[RingBase + longint'(alloc_offset)] = 1'b1;
      u_ring.expect_record(int'(entry), line, 0, 0, longint'(frame),
                           int'($signed(words[EvAngle][15:0])), ev_count(words),
                           ev_first_sample(words));
      alloc_offset = (alloc_offset + bytes) % RingBytes;
      records_planned++;
    end
    firing_end_offset.push_back(alloc_offset);
  endfunction

  // record lines of an RTB firing; a whole group never finds a slot bit clear
  function automatic void plan_rtb_records(int unsigned entry, int unsigned frame);
    event_words_t words;
    rtb_firing_t plan;
    int unsigned bytes;
    words = event_table[entry];
    bytes = RecordAlignBytes * record_units(ev_count(words));
    plan = rtb_first_slot(words, slot_valid);
    if (plan.dropped_count != 0)
      dv_error($sformatf("event %0d: %0d record lines find their slot bit clear", entry,
                         plan.dropped_count));
    current_lines = 0;
    for (int line = 0; line < plan.record_lines; line++) begin
      if (plan.dropped[line]) continue;
      if ((alloc_offset - u_ring.read_offset + RingBytes) % RingBytes + bytes > RingBytes - 64)
        dv_error($sformatf("planned record %0d does not fit the ring", records_planned));
      header_at[RingBase + longint'(alloc_offset)] = 1'b1;
      u_ring.expect_record(int'(entry), plan.image_line[line], 0, plan.flags[line],
                           longint'(frame), int'($signed(words[EvAngle][15:0])),
                           ev_count(words), ev_first_sample(words));
      alloc_offset = (alloc_offset + bytes) % RingBytes;
      records_planned++;
      current_lines++;
    end
    rtb_drain(words, slot_valid);
    firing_end_offset.push_back(alloc_offset);
  endfunction

  // waits for RING_WRITE to cover a firing, checks its records and frees them
  task automatic retire_firing(longint unsigned deadline);
    logic [31:0] ring_write;
    int unsigned end_offset;
    end_offset = firing_end_offset.pop_front();
    do begin
      repeat (PollCycles) @(posedge clk);
      u_fw.read_reg(RegRingWrite, ring_write);
    end while (ring_write != end_offset && cycle < deadline);
    if (ring_write != end_offset) begin
      dv_error($sformatf("RING_WRITE 0x%0h in cycle %0d, records end at 0x%0h", ring_write,
                         cycle, end_offset));
      return;
    end
    void'(u_ring.check_until(ring_write));
    u_fw.write_reg(RegRingRead, ring_write);
  endtask

  // trigger whose CMD write completes at edge done_edge; a trigger that finds the
  // sequencer not ready is reported and repeated
  task automatic trigger_at(longint unsigned done_edge, output longint unsigned first_pulse);
    longint unsigned actual_done;
    u_pulser.clear();
    u_fw.soft_trigger(actual_done, done_edge - 2);
    if (actual_done != done_edge)
      dv_error($sformatf("CMD write done at edge %0d, planned %0d", actual_done, done_edge));
    u_clock.wait_edge(actual_done + SoftTriggerToPulse + PulseWaitCycles);
    if (u_pulser.trig_cycles.size() == 0) begin
      missed_triggers++;
      dv_error($sformatf("trigger completed at edge %0d found the sequencer not ready",
                         actual_done));
      u_pulser.clear();
      u_fw.soft_trigger(actual_done);
      u_clock.wait_edge(actual_done + SoftTriggerToPulse + PulseWaitCycles);
    end
    if (u_pulser.trig_cycles.size() != 1 ||
        u_pulser.trig_cycles[0] != longint'(actual_done + SoftTriggerToPulse))
      dv_error($sformatf("trig_o %0d times, first in cycle %0d, due in cycle %0d",
                         u_pulser.trig_cycles.size(),
                         u_pulser.trig_cycles.size() != 0 ? u_pulser.trig_cycles[0] : 0,
                         actual_done + SoftTriggerToPulse));
    first_pulse = actual_done + SoftTriggerToPulse;
  endtask

  task automatic run_stream();
    event_words_t words;
    longint unsigned next_edge;
    longint unsigned first_pulse;
    longint unsigned last_launch;
    longint unsigned window_cycles;
    longint unsigned previous_launch;
    int unsigned entry;
    int last_frame;
    next_edge = cycle + TriggerLead + 64'(SettleCycles);
    previous_launch = 0;
    for (int unsigned firing = 0; firing < frames * events_per_frame; firing++) begin
      entry = firing % events_per_frame;
      words = event_table[entry];
      current_lines = ev_lines(words);
      plan_records(entry, firing / events_per_frame);
      u_latency.expect_firing(ev_dec(words), ev_first_sample(words), ev_count(words));
      trigger_at(next_edge, first_pulse);
      if (previous_launch != 0) begin
        if (gap_min == 0 || first_pulse - previous_launch < gap_min)
          gap_min = first_pulse - previous_launch;
        if (first_pulse - previous_launch > gap_max) gap_max = first_pulse - previous_launch;
      end

      // the previous firing's records complete while this one runs
      window_cycles = 64'(ev_dec(words)) * 64'(ev_first_sample(words) + ev_count(words)) *
          64'(afe_period + 1);
      if (firing_end_offset.size() > 1) retire_firing(first_pulse + window_cycles);

      last_frame = ev_dec(words) * (ev_first_sample(words) + ev_count(words) - 1) +
          ev_dec(words) - 1;
      while (u_latency.frames_since_sample0() <= last_frame &&
             cycle < first_pulse + 2 * window_cycles + 1000)
        @(posedge clk);
      if (u_latency.frames_since_sample0() <= last_frame) begin
        dv_error($sformatf("firing %0d: frame %0d never entered", firing, last_frame));
        return;
      end
      last_launch = 64'(u_latency.entries[last_frame]) + SlotLaunchCycles;
      previous_launch = last_launch;
      $display("firing %0d: event %0d, first pulse in cycle %0d, last launch in cycle %0d",
               firing, entry, first_pulse, last_launch);
      $fflush();

      // the next frame's first event is prepared after the frame boundary
      next_edge = last_launch + 64'(ReadyMargin) +
          (entry == events_per_frame - 1 ? 64'(PrepareMaxCycles) : 64'(FiringDrainCycles));
      if (next_edge < cycle + TriggerLead) next_edge = cycle + TriggerLead;
    end
    while (firing_end_offset.size() != 0) retire_firing(cycle + 200000);
  endtask

  // a slot is dropped only when it finds the DMA FIFO full, so an overflow needs a full
  // FIFO at the observation point, and a run without one must never fill it, because a full
  // FIFO leaves the next slot's fate to the drain rate alone
  task automatic check_fifo_peak();
    logic [31:0] overflow_count;
    u_fw.read_reg(RegOverflowCount, overflow_count);
    $display("dma: DMA FIFO peak %0d of %0d entries, OVERFLOW_COUNT %0d", fifo_peak,
             DmaFifoEntries, overflow_count);
    if ($bits(u_dut.u_out_dma.fifo_count) <= $clog2(DmaFifoEntries))
      dv_error($sformatf("fifo_count has %0d bits and cannot show %0d entries",
                         $bits(u_dut.u_out_dma.fifo_count), DmaFifoEntries));
    if (fifo_peak > DmaFifoEntries)
      dv_error($sformatf("DMA FIFO level %0d above its %0d entries", fifo_peak, DmaFifoEntries));
    if (overflow_count != 0 && fifo_peak < DmaFifoEntries)
      dv_error($sformatf("OVERFLOW_COUNT %0d with the DMA FIFO never full (peak %0d of %0d)",
                         overflow_count, fifo_peak, DmaFifoEntries));
    if (overflow_count == 0 && fifo_peak >= DmaFifoEntries)
      dv_error($sformatf("DMA FIFO full (%0d of %0d entries) in a run without overflow",
                         fifo_peak, DmaFifoEntries));
    if (overflow_count != 0)
      dv_error($sformatf("OVERFLOW_COUNT %0d, expected 0", overflow_count));
  endtask

  task automatic check_counters();
    u_fw.read_expect(RegFrameCount, frames);
    u_fw.read_expect(RegSequence, records_planned);
    u_fw.read_expect(RegDropCount, 0);
    check_fifo_peak();
    u_fw.read_expect(RegMissedTrigCount, 32'(missed_triggers));
    u_fw.read_expect(RegRejectCount, rejects);
    u_fw.read_expect(RegAfeErrorCount, 0);
    u_fw.read_expect(RegOutOfWindowCount, 0);
    u_fw.read_expect(RegCascadeErrorCount, 0);
    u_fw.read_expect(RegStatus, 32'h1, 1'b0, 32'h1B);
    u_fw.read_expect(RegIntStatus, 0, 1'b0, (32'(1) << IntDrop) | (32'(1) << IntOverflow) |
                     (32'(1) << IntAxiError) | (32'(1) << IntAfeError) |
                     (32'(1) << IntMissedTrigger) | (rtb ? 32'(1) << IntGroupInvalid : 0));
  endtask

  initial begin
    void'($value$plusargs("lines=%d", lines));
    void'($value$plusargs("dec=%d", dec));
    void'($value$plusargs("channels=%d", channels));
    void'($value$plusargs("frames=%d", frames));
    void'($value$plusargs("afe_period=%d", afe_period));
    void'($value$plusargs("afe_sweep=%d", sweep_step_ps));
    void'($value$plusargs("axi_stall=%d", stall_share));
    void'($value$plusargs("axi_run=%d", stall_run));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("axi_shared=%d", shared_stalls));
    rtb = $test$plusargs("rtb");
    void'($value$plusargs("line_step=%d", line_step));
    void'($value$plusargs("events=%d", events_per_frame));
    if (events_per_frame < 1 || events_per_frame > MaxEventsPerFrame)
      $fatal(1, "+events=%0d outside 1 to %0d", events_per_frame, MaxEventsPerFrame);

    u_afe.period_ps = afe_period * CorePeriodPs;
    if (sweep_step_ps != 0) begin
      u_afe.wander_sweep = 1'b1;
      u_afe.wander_step_ps = sweep_step_ps;
      u_afe.wander_min_ps = MinFramePeriod * CorePeriodPs;
      u_afe.wander_max_ps = MaxFramePeriod * CorePeriodPs;
    end
    u_mem.seed = seed;
    u_mem.stall_shared = shared_stalls != 0;
    stall_kind = u_mem.stall_shared ? "one sequence for AW, W and B" : "AW, W and B apart";
    if (u_mem.stall_on != 0)
      stall_kind = $sformatf("replaced by %0d stalled and %0d free cycles in turn on AW, W and B",
                             u_mem.stall_on, u_mem.stall_off);
    if (u_mem.latency_max != 0)
      stall_kind = $sformatf("%s, write responses %0d to %0d cycles after the last beat",
                             stall_kind, u_mem.latency_min, u_mem.latency_max);
    for (int ch = 0; ch < 3; ch++) u_mem.set_stall(ch, stall_share, stall_run);
    u_afe.source = SourceRamp;
    u_afe.ramp_step = 37;
    u_afe.ramp_channel_step = 101;
    $display("stream: %0d lines, dec %0d, %0d channels, %0d frames of %0d events, AFE period %0d cycles, sweep %0d ps, AXI stalls %0d %% in runs up to %0d cycles, %s",
             lines, dec, channels, frames, events_per_frame, afe_period, sweep_step_ps,
             stall_share, stall_run, stall_kind);
    if (rtb) $display("stream: one RTB group per frame, LINE_STEP %0d", line_step);

    harness_start();
    entry_check = 1'b1;
    program_stream();
    run_stream();
    check_counters();

    $display("axi: %0d bursts, at most %0d outstanding, stalled cycles AW %0d W %0d B %0d of %0d",
             u_mem.bursts_written, u_mem.max_outstanding, u_mem.stall_cycles[0],
             u_mem.stall_cycles[1], u_mem.stall_cycles[2], cycle);
    if (u_mem.latency_max != 0)
      $display("axi: longest write response latency drawn %0d cycles", u_mem.latency_peak);
    $display("dma: at most %0d records outstanding (allocated, header not acknowledged)",
             records_outstanding_max);
    $display("dma: at most %0d samples (%0d slots of %0d lines) between the DMA FIFO write and the write response",
             backlog_samples_max, backlog_samples_max / longint'(lines), lines);
    $display("trigger: first pulse %0d to %0d cycles after the previous firing's last launch",
             gap_min, gap_max);
    $display("frame entries every %0d to %0d cycles", entry_period_min, entry_period_max);
    void'(u_latency.report());
    void'(u_ring.report());
    harness_finish();
  end

endmodule
