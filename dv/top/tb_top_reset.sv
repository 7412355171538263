module tb_top_reset;

  localparam longint unsigned WatchdogCycles = 2000000;

  `include "rkb_dv_top_harness.svh"

  localparam longint unsigned RingBase = 64'h0_8000_0000;
  localparam int unsigned RingBytes = 32'h0002_0000;
  localparam int unsigned SettleCycles = 3000;
  localparam longint unsigned MidEventCycles = 4000;
  localparam int unsigned AfeResetPs = 2000000;
  localparam int unsigned PausePs = 425 * CorePeriodPs;
  localparam int unsigned CoreResetCycles = 50;
  localparam int unsigned EntryResumeFrames = 4;
  localparam int unsigned AngleTag = 32'h0BAD;

  typedef struct {
    logic [31:0] frames;
    logic [31:0] drops;
    logic [31:0] afe_errors;
    logic [31:0] sequence_number;
    logic [31:0] ring_write;
  } snapshot_t;

  probe_setup_t setup;
  event_words_t event_words;
  window_fit_t fit;
  longint unsigned frame_number = 0;

  task automatic program_event();
    focused_event_t ev;
    setup = linear_hann_setup(0.3);
    ev = '{focus_x_mm: 0.0, focus_z_mm: 15.0, lines: 2, line_step_mm: 0.3, dec4: 1'b1,
           ch128: 1'b1, start_mm: 5.0, end_mm: 25.0, surface_mm: 0.0, fnum: 1.5,
           first_element: 0, last_element: NumChannels - 1, pattern: 0, window: 0, shift: 2,
           angle: AngleTag, firings: 1, directivity_cos: 0.0};
    event_words = encode_focused(setup, ev, fit);
    u_fw.probe_load(setup);
    u_fw.window_load(setup, 0);
    u_fw.write_reg(pattern_addr(0, 0), 32'(rkb_pkg::PulsePositive));
    u_fw.write_reg(pattern_addr(0, 1), 32'(rkb_pkg::PulseEnd));
    u_fw.write_reg(RegProbeEnd0X, setup.elem_x[0]);
    u_fw.write_reg(RegProbeEnd1X, setup.elem_x[NumChannels-1]);
    u_fw.seq_event(0, event_words);
    u_fw.write_reg(RegFrameLen, 1);
    u_fw.ring_setup(RingBase, RingBytes);
    u_fw.seq_commit();
    u_fw.wait_commit();
    u_fw.trig_arm(int'(TrigSoftware));
    u_ring.configure(RingBase, RingBytes);
    u_ring.next_sequence = 0;
    repeat (SettleCycles) @(posedge clk);
  endtask

  task automatic snapshot(output snapshot_t state);
    u_fw.read_reg(RegFrameCount, state.frames);
    u_fw.read_reg(RegDropCount, state.drops);
    u_fw.read_reg(RegAfeErrorCount, state.afe_errors);
    u_fw.read_reg(RegSequence, state.sequence_number);
    u_fw.read_reg(RegRingWrite, state.ring_write);
  endtask

  task automatic wait_first_pulse(output longint unsigned first_pulse);
    int unsigned waited;
    waited = 0;
    while (u_pulser.trig_cycles.size() == 0 && waited < 1000) begin
      @(posedge clk);
      waited++;
    end
    if (u_pulser.trig_cycles.size() == 0) begin
      dv_error("no first pulse after the trigger");
      first_pulse = cycle;
    end else begin
      first_pulse = u_pulser.trig_cycles[0];
    end
  endtask

  task automatic wait_drained();
    logic [31:0] status;
    int unsigned polls;
    polls = 0;
    do begin
      repeat (100) @(posedge clk);
      u_fw.read_reg(RegStatus, status);
      polls++;
    end while (status[StatusInFlight] && polls < 1000);
    if (status[StatusInFlight]) dv_error("event still in flight");
    if (!status[StatusRunning]) dv_error("sequencer stopped after the firing");

    // event 0 of the next frame is prepared after the frame boundary
    repeat (PrepareMaxCycles) @(posedge clk);
  endtask

  // one firing that must complete with its records
  task automatic good_firing(string label);
    snapshot_t old_state;
    snapshot_t new_state;
    longint unsigned done_edge;
    longint unsigned first_pulse;
    int unsigned record_bytes;
    snapshot(old_state);
    u_pulser.clear();
    u_latency.expect_firing(ev_dec(event_words), ev_first_sample(event_words),
                            ev_count(event_words));
    for (int line = 0; line < ev_lines(event_words); line++)
      u_ring.expect_record(0, line, 0, 0, frame_number, int'(AngleTag),
                           ev_count(event_words), ev_first_sample(event_words));
    u_fw.soft_trigger(done_edge);
    wait_first_pulse(first_pulse);
    wait_drained();
    record_bytes = ev_lines(event_words) * RecordAlignBytes * record_units(ev_count(event_words));
    snapshot(new_state);
    if (new_state.ring_write != (old_state.ring_write + record_bytes) % RingBytes ||
        new_state.sequence_number != old_state.sequence_number + 32'(ev_lines(event_words)) ||
        new_state.drops != old_state.drops || new_state.afe_errors != old_state.afe_errors ||
        new_state.frames != 32'(frame_number + 1))
      dv_error($sformatf("%s: RING_WRITE 0x%0h to 0x%0h, SEQUENCE %0d to %0d, DROP %0d to %0d, AFE errors %0d to %0d, frames %0d to %0d, own count %0d",
                         label, old_state.ring_write, new_state.ring_write,
                         old_state.sequence_number, new_state.sequence_number, old_state.drops,
                         new_state.drops, old_state.afe_errors, new_state.afe_errors,
                         old_state.frames, new_state.frames, frame_number + 1));
    frame_number++;
    void'(u_ring.check_until(new_state.ring_write));
    u_fw.write_reg(RegRingRead, new_state.ring_write);
    $display("%s: first pulse in cycle %0d, records complete", label, first_pulse);
  endtask

  // an aborted firing writes nothing, counts its lines as dropped and one AFE error; as the
  // frame's only firing it passes the frame boundary
  task automatic check_aborted(string label, snapshot_t old_state);
    snapshot_t new_state;
    logic [31:0] int_status;
    snapshot(new_state);
    u_fw.read_reg(RegIntStatus, int_status);
    if (new_state.ring_write != old_state.ring_write ||
        new_state.sequence_number != old_state.sequence_number)
      dv_error($sformatf("%s: RING_WRITE 0x%0h to 0x%0h, SEQUENCE %0d to %0d after an abort",
                         label, old_state.ring_write, new_state.ring_write,
                         old_state.sequence_number, new_state.sequence_number));
    if (new_state.drops != old_state.drops + 32'(ev_lines(event_words)))
      dv_error($sformatf("%s: DROP_COUNT %0d to %0d, expected %0d more", label, old_state.drops,
                         new_state.drops, ev_lines(event_words)));
    if (new_state.afe_errors != old_state.afe_errors + 1)
      dv_error($sformatf("%s: AFE_ERROR_COUNT %0d to %0d, expected one more", label,
                         old_state.afe_errors, new_state.afe_errors));
    if (!int_status[IntAfeError]) dv_error($sformatf("%s: AFE_ERROR not set", label));
    if (int_status[IntDrop]) dv_error($sformatf("%s: DROP set by the aborted firing", label));
    if (!int_status[IntFrameDone])
      dv_error($sformatf("%s: FRAME_DONE not set by the aborted last firing", label));
    if (new_state.frames != 32'(frame_number + 1))
      dv_error($sformatf("%s: FRAME_COUNT %0d to %0d across the aborted last firing, expected %0d",
                         label, old_state.frames, new_state.frames, frame_number + 1));
    frame_number++;
    u_fw.write_reg(RegIntStatus, int_status);
    $display("%s: aborted, %0d lines dropped", label, new_state.drops - old_state.drops);
  endtask

  // entries must follow the frame rule again within a few frames of a reset
  task automatic check_entries_resume(string label, longint unsigned from_cycle);
    longint unsigned first_entry;
    first_entry = 0;
    entry_check = 1'b0;
    while (first_entry == 0 && cycle < from_cycle + EntryResumeFrames * CyclesPerFrame + 20) begin
      @(posedge clk);
      if (frame_entry === 1'b1 && cycle > from_cycle) first_entry = cycle;
    end
    if (first_entry == 0)
      dv_error($sformatf("%s: no frame entry within %0d frames of cycle %0d", label,
                         EntryResumeFrames, from_cycle));
    else $display("%s: first frame entry %0d cycles after cycle %0d", label,
                  first_entry - from_cycle, from_cycle);
    repeat (2 * CyclesPerFrame) @(posedge clk);
    entry_check = 1'b1;
  endtask

  // a firing from a software trigger, up to the middle of its receive window
  task automatic fire_to_mid_event(output snapshot_t old_state);
    longint unsigned done_edge;
    longint unsigned first_pulse;
    snapshot(old_state);
    u_pulser.clear();
    u_latency.expect_firing(ev_dec(event_words), ev_first_sample(event_words),
                            ev_count(event_words), 1'b0);
    u_fw.soft_trigger(done_edge);
    wait_first_pulse(first_pulse);
    u_clock.wait_edge(first_pulse + MidEventCycles);
  endtask

  task automatic afe_reset_mid_event();
    snapshot_t old_state;
    logic [31:0] status;
    fire_to_mid_event(old_state);
    entry_check = 1'b0;
    afe_reset_on();

    // APB keeps working while the AFE side is in reset
    u_fw.read_expect(RegId, BlockId);
    u_fw.read_reg(RegStatus, status);
    if (!status[StatusRunning]) dv_error("AFE reset stopped the sequencer");
    #(AfeResetPs * 1ps);
    afe_reset_off();
    check_entries_resume("AFE reset", cycle);
    wait_drained();
    check_aborted("AFE reset in a receive window", old_state);
  endtask

  // An AFE reset asserted between core clock edges, away from the frame clock
  // edges too. It lands in the cycle in which a frame is read out of the FIFO,
  // in the frame's entry cycle or in a cycle without either.
  typedef enum int {
    LandRead,
    LandEntry,
    LandIdle
  } landing_e;

  longint unsigned afe_edge_ps = 0;

  always @(afe_clk) afe_edge_ps = $time / 1ps;

  task automatic afe_reset_off_edge(string label, landing_e landing, int unsigned offset_ps);
    snapshot_t old_state;
    logic [31:0] status;
    bit found;
    fire_to_mid_event(old_state);
    found = 1'b0;
    for (int unsigned waited = 0; waited < 4 * CyclesPerFrame && !found; waited++) begin
      @(posedge clk);
      #1ps;
      unique case (landing)
        LandRead: found = (u_dut.u_afe_ingress.fifo_rvalid === 1'b1);
        LandEntry: found = (frame_entry === 1'b1);
        LandIdle:
        found = (u_dut.u_afe_ingress.fifo_rvalid === 1'b0) && (frame_entry === 1'b0);
      endcase
    end
    if (!found) dv_error($sformatf("%s: no cycle of the kind sought", label));
    #((offset_ps - 1) * 1ps);
    while ($time / 1ps == afe_edge_ps) #1ps;
    entry_check = 1'b0;
    afe_reset_on();
    $display("%s: AFE reset at %0t, %0d ps after the edge of cycle %0d", label, $time,
             offset_ps, cycle);
    u_fw.read_reg(RegStatus, status);
    if (!status[StatusRunning]) dv_error($sformatf("%s: AFE reset stopped the sequencer", label));
    #(AfeResetPs * 1ps);
    afe_reset_off();
    check_entries_resume(label, cycle);
    wait_drained();
    check_aborted(label, old_state);
  endtask

  task automatic trigger_in_afe_reset();
    snapshot_t old_state;
    longint unsigned done_edge;
    longint unsigned first_pulse;
    snapshot(old_state);
    u_pulser.clear();
    u_latency.expect_firing(ev_dec(event_words), ev_first_sample(event_words),
                            ev_count(event_words), 1'b0);
    entry_check = 1'b0;
    afe_reset_on();
    repeat (100) @(posedge clk);
    u_fw.soft_trigger(done_edge);
    wait_first_pulse(first_pulse);
    if (first_pulse != done_edge + SoftTriggerToPulse)
      dv_error($sformatf("trigger in AFE reset: first pulse in cycle %0d, CMD write done at edge %0d",
                         first_pulse, done_edge));
    wait_drained();
    afe_reset_off();
    check_entries_resume("AFE reset release", cycle);
    check_aborted("trigger in AFE reset", old_state);
  endtask

  task automatic clock_pause_mid_event();
    snapshot_t old_state;
    longint unsigned done_edge;
    longint unsigned first_pulse;
    snapshot(old_state);
    u_pulser.clear();
    u_latency.expect_firing(ev_dec(event_words), ev_first_sample(event_words),
                            ev_count(event_words), 1'b0);
    u_fw.soft_trigger(done_edge);
    wait_first_pulse(first_pulse);
    u_clock.wait_edge(first_pulse + MidEventCycles);
    entry_check = 1'b0;
    u_afe.pause(PausePs);
    repeat (PausePs / CorePeriodPs + 4 * CyclesPerFrame) @(posedge clk);
    entry_check = 1'b1;
    wait_drained();
    check_aborted("AFE clock pause", old_state);
  endtask

  // no frame enters while either side is in reset; a frame already crossing when the AFE
  // reset is asserted may still enter within the crossing latency. The core reset is
  // taken from the middle of the cycle, because the testbench asserts it at an edge.
  longint unsigned afe_reset_cycle = 0;
  bit afe_in_reset = 1'b0;
  int unsigned entries_in_reset = 0;
  logic core_reset_mid_cycle = 1'b1;

  always @(negedge clk) core_reset_mid_cycle = !rst_n;

  always @(posedge clk) begin
    if (frame_entry === 1'b1 && cycle > 1 &&
        (core_reset_mid_cycle || (afe_in_reset && cycle > afe_reset_cycle + FrameEntryDelay + 1))) begin
      entries_in_reset++;
      dv_error($sformatf("frame entry in cycle %0d with a clock domain in reset", cycle));
    end
  end

  // the AXI port is reset with the core, so BREADY is low in reset as well
  int unsigned bready_in_reset = 0;

  always @(posedge clk) begin
    if (core_reset_mid_cycle && cycle > 1 && bready !== 1'b0) begin
      bready_in_reset++;
      if (bready_in_reset == 1) dv_error($sformatf("BREADY high in core reset in cycle %0d", cycle));
    end
  end

  task automatic afe_reset_on();
    u_afe.reset_assert();
    afe_in_reset = 1'b1;
    afe_reset_cycle = cycle;
  endtask

  task automatic afe_reset_off();
    u_afe.reset_release();
    afe_in_reset = 1'b0;
  endtask

  task automatic stalls(int unsigned share, int unsigned run);
    for (int ch = 0; ch < 3; ch++) u_mem.set_stall(ch, share, run);
  endtask

  // a write whose setup phase is the first cycle out of reset, and a trigger sampled in
  // that cycle, which a stopped sequencer ignores silently
  task automatic first_cycle_after_core_reset(string label);
    logic [31:0] unused_rdata;
    logic err;
    u_fw.timing_check = 1'b0;
    u_pulser.clear();
    fork
      begin
        u_fw.u_host.apb_transfer(1'b1, RegIntEnable, 32'h0000_0300, unused_rdata, err,
                                 u_clock.exit_cycle);
        if (err || u_fw.u_host.last_done_edge != u_clock.exit_cycle + 2)
          dv_error($sformatf("%s: write with setup in cycle %0d: PSLVERR %0b, done at edge %0d",
                             label, u_clock.exit_cycle, err, u_fw.u_host.last_done_edge));
      end
      begin
        u_clock.wait_edge(u_clock.exit_cycle - 1);
        trig_in <= 1'b1;
        repeat (5) @(posedge clk);
        trig_in <= 1'b0;
      end
    join
    u_fw.timing_check = 1'b1;
    u_fw.read_expect(RegIntEnable, 32'h0000_0300);
    u_fw.write_reg(RegIntEnable, 0);
    repeat (ExternalTriggerToPulse + 100) @(posedge clk);
    if (u_pulser.trig_cycles.size() != 0)
      dv_error($sformatf("%s: trigger in the first cycle out of reset fired in cycle %0d", label,
                         u_pulser.trig_cycles[0]));
    u_fw.read_expect(RegMissedTrigCount, 0);
    u_fw.read_expect(RegIntStatus, 0);
  endtask

  task automatic check_core_reset_values();
    u_fw.read_expect(RegSequence, 0);
    u_fw.read_expect(RegRingWrite, 0);
    u_fw.read_expect(RegFrameCount, 0);
    u_fw.read_expect(RegDropCount, 0);
    u_fw.read_expect(RegAfeErrorCount, 0);
    u_fw.read_expect(RegFrameLenActive, 0);
    u_fw.read_expect(RegStatus, 0);
    frame_number = 0;
  endtask

  task automatic core_reset_mid_event();
    longint unsigned done_edge;
    longint unsigned first_pulse;
    int mid_window;
    u_pulser.clear();
    u_latency.expect_firing(ev_dec(event_words), ev_first_sample(event_words),
                            ev_count(event_words), 1'b0);
    u_fw.soft_trigger(done_edge);
    wait_first_pulse(first_pulse);
    mid_window = (ev_first_sample(event_words) + ev_count(event_words) / 2) * 40;
    u_clock.wait_edge(first_pulse + 64'(mid_window));
    entry_check = 1'b0;
    u_clock.reset_core(CoreResetCycles);
    fork
      first_cycle_after_core_reset("core reset in a receive window");
      check_entries_resume("core reset", u_clock.exit_cycle);
    join
    check_core_reset_values();
  endtask

  // the reset lands between two beats of a burst, with other bursts outstanding
  task automatic core_reset_mid_burst();
    longint unsigned done_edge;
    longint unsigned first_pulse;
    longint unsigned limit;
    int unsigned outstanding;
    u_pulser.clear();
    u_latency.expect_firing(ev_dec(event_words), ev_first_sample(event_words),
                            ev_count(event_words), 1'b0);
    stalls(50, 40);
    u_fw.soft_trigger(done_edge);
    wait_first_pulse(first_pulse);
    limit = first_pulse + 64'((ev_first_sample(event_words) + ev_count(event_words)) * 40);
    do @(posedge clk);
    while (!(wvalid === 1'b1 && wready === 1'b1 && wlast === 1'b0 && u_mem.outstanding != 0) &&
           cycle < limit);
    if (cycle >= limit) dv_error("core reset in a burst: no burst seen");
    outstanding = u_mem.outstanding;
    entry_check = 1'b0;
    u_clock.reset_core(CoreResetCycles);
    stalls(0, 1);
    $display("core reset after a W beat in cycle %0d with %0d bursts outstanding", cycle,
             outstanding);
    fork
      first_cycle_after_core_reset("core reset in a burst");
      check_entries_resume("core reset in a burst", u_clock.exit_cycle);
    join
    check_core_reset_values();
  endtask

  // the reset lands in the access phase of a table read, which then completes normally
  task automatic core_reset_mid_apb();
    logic [31:0] data;
    logic err;
    longint unsigned reset_cycle;
    u_fw.timing_check = 1'b0;
    entry_check = 1'b0;
    fork
      u_fw.u_host.apb_transfer(1'b0, element_addr(5, 0), 0, data, err);
      begin
        do @(posedge clk); while (!(psel === 1'b1 && penable === 1'b0));
        #1ps;
        u_clock.assert_reset();
        reset_cycle = cycle;
        repeat (CoreResetCycles) @(posedge clk);
        u_clock.release_reset();
      end
    join
    u_fw.timing_check = 1'b1;
    if (err || data !== 0 || u_fw.u_host.last_done_edge < u_clock.exit_cycle + 1 ||
        u_fw.u_host.last_done_edge > u_clock.exit_cycle + 1 + TableAccessMaxCycles)
      dv_error($sformatf("table read across a core reset: 0x%08h PSLVERR %0b done at edge %0d, reset in cycle %0d, out in cycle %0d",
                         data, err, u_fw.u_host.last_done_edge, reset_cycle, u_clock.exit_cycle));
    check_entries_resume("core reset in an APB access", u_clock.exit_cycle);
    check_core_reset_values();
  endtask

  // an AFE reset while the last bursts of a finished window are held off must leave the
  // records whole and count no AFE error
  task automatic afe_reset_mid_burst();
    snapshot_t old_state;
    snapshot_t new_state;
    longint unsigned done_edge;
    longint unsigned first_pulse;
    int last_frame;
    int unsigned record_bytes;
    snapshot(old_state);
    u_pulser.clear();
    u_latency.expect_firing(ev_dec(event_words), ev_first_sample(event_words),
                            ev_count(event_words));
    for (int line = 0; line < ev_lines(event_words); line++)
      u_ring.expect_record(0, line, 0, 0, frame_number, int'(AngleTag),
                           ev_count(event_words), ev_first_sample(event_words));
    u_fw.soft_trigger(done_edge);
    wait_first_pulse(first_pulse);
    last_frame = ev_dec(event_words) * (ev_first_sample(event_words) + ev_count(event_words));
    while (u_latency.frames_since_sample0() < last_frame) @(posedge clk);
    u_mem.set_stall(1, 100, 1);
    do @(posedge clk); while (wvalid !== 1'b1);
    entry_check = 1'b0;
    afe_reset_on();
    $display("AFE reset in cycle %0d with W held and %0d bursts outstanding", cycle,
             u_mem.outstanding);
    repeat (200) @(posedge clk);
    u_mem.set_stall(1, 0, 1);
    #(AfeResetPs * 1ps);
    afe_reset_off();
    check_entries_resume("AFE reset in a burst", cycle);
    wait_drained();
    snapshot(new_state);
    record_bytes = ev_lines(event_words) * RecordAlignBytes * record_units(ev_count(event_words));
    if (new_state.ring_write != (old_state.ring_write + record_bytes) % RingBytes ||
        new_state.drops != old_state.drops || new_state.afe_errors != old_state.afe_errors)
      dv_error($sformatf("AFE reset in a burst: RING_WRITE 0x%0h to 0x%0h, DROP %0d to %0d, AFE errors %0d to %0d",
                         old_state.ring_write, new_state.ring_write, old_state.drops,
                         new_state.drops, old_state.afe_errors, new_state.afe_errors));
    void'(u_ring.check_until(new_state.ring_write));
    u_fw.write_reg(RegRingRead, new_state.ring_write);
    frame_number++;
  endtask

  // an AFE reset in the access phase of a table read outside a window
  task automatic afe_reset_mid_apb();
    logic [31:0] data;
    logic [31:0] afe_errors;
    logic err;
    u_fw.read_reg(RegAfeErrorCount, afe_errors);
    entry_check = 1'b0;
    fork
      u_fw.u_host.apb_transfer(1'b0, element_addr(5, 0), 0, data, err);
      begin
        do @(posedge clk); while (!(psel === 1'b1 && penable === 1'b0));
        #1ps;
        afe_reset_on();
      end
    join
    if (err || data !== setup.elem_x[5] || u_fw.u_host.last_wait_cycles > TableAccessMaxCycles)
      dv_error($sformatf("table read across an AFE reset: 0x%08h PSLVERR %0b after %0d wait states",
                         data, err, u_fw.u_host.last_wait_cycles));
    #(AfeResetPs * 1ps);
    afe_reset_off();
    check_entries_resume("AFE reset in an APB access", cycle);
    u_fw.read_expect(RegAfeErrorCount, afe_errors);
  endtask

  // the first frame taken after an AFE reset is the one of the fourth frame clock edge,
  // and a trigger sampled in the first core cycle after the release fires normally
  task automatic first_cycle_after_afe_reset();
    snapshot_t old_state;
    snapshot_t new_state;
    longint unsigned release_cycle;
    longint unsigned fourth_edge;
    longint unsigned first_entry;
    longint unsigned first_pulse;
    int unsigned record_bytes;
    u_fw.stop_and_wait();
    u_fw.write_reg(RegCtrl, 32'(TrigExternal));
    u_fw.write_reg(RegCmd, CmdArm);
    repeat (SettleCycles) @(posedge clk);
    snapshot(old_state);
    u_pulser.clear();
    u_latency.expect_firing(ev_dec(event_words), ev_first_sample(event_words),
                            ev_count(event_words));
    for (int line = 0; line < ev_lines(event_words); line++)
      u_ring.expect_record(0, line, 0, 0, frame_number, int'(AngleTag),
                           ev_count(event_words), ev_first_sample(event_words));
    entry_check = 1'b0;
    afe_reset_on();
    #(AfeResetPs * 1ps);
    afe_reset_off();
    trig_in = 1'b1;
    release_cycle = cycle;
    fork
      begin
        repeat (4) @(posedge afe_clk);
        fourth_edge = cycle + 1;
      end
      begin
        first_entry = 0;
        while (first_entry == 0) begin
          @(posedge clk);
          if (frame_entry === 1'b1) first_entry = cycle;
        end
      end
      begin
        repeat (5) @(posedge clk);
        trig_in <= 1'b0;
      end
    join
    if (first_entry != fourth_edge + FrameEntryDelay)
      dv_error($sformatf("first frame entry after the AFE reset in cycle %0d, the fourth edge's frame is due in cycle %0d",
                         first_entry, fourth_edge + FrameEntryDelay));
    else $display("first frame after the AFE reset entered in cycle %0d", first_entry);
    wait_first_pulse(first_pulse);
    if (first_pulse != release_cycle + 1 + ExternalTriggerToPulse)
      dv_error($sformatf("trigger sampled at edge %0d: first pulse in cycle %0d, due %0d",
                         release_cycle + 1, first_pulse,
                         release_cycle + 1 + ExternalTriggerToPulse));
    repeat (2 * CyclesPerFrame) @(posedge clk);
    entry_check = 1'b1;
    wait_drained();
    snapshot(new_state);
    record_bytes = ev_lines(event_words) * RecordAlignBytes * record_units(ev_count(event_words));
    if (new_state.ring_write != (old_state.ring_write + record_bytes) % RingBytes ||
        new_state.drops != old_state.drops || new_state.afe_errors != old_state.afe_errors)
      dv_error($sformatf("trigger after the AFE reset: RING_WRITE 0x%0h to 0x%0h, DROP %0d to %0d, AFE errors %0d to %0d",
                         old_state.ring_write, new_state.ring_write, old_state.drops,
                         new_state.drops, old_state.afe_errors, new_state.afe_errors));
    void'(u_ring.check_until(new_state.ring_write));
    u_fw.write_reg(RegRingRead, new_state.ring_write);
    frame_number++;
    u_fw.stop_and_wait();
    u_fw.write_reg(RegCtrl, 32'(TrigSoftware));
    u_fw.write_reg(RegCmd, CmdArm);
    repeat (SettleCycles) @(posedge clk);
  endtask

  // A core reset shorter than a frame clock period, with no rising frame clock edge
  // inside it, alone or with the AFE reset asserted and released at the same instants.
  // It is asserted a quarter period after a core edge and held across length core edges.
  typedef enum int {
    PlaceBeforePulse,
    PlaceWindow,
    PlaceRecords
  } placement_e;

  longint unsigned afe_rise_ps = 0;

  always @(posedge afe_clk) afe_rise_ps = $time / 1ps;

  function automatic string placement_name(placement_e placement);
    case (placement)
      PlaceBeforePulse: return "before the first pulse";
      PlaceWindow: return "in a receive window";
      default: return "while records are written";
    endcase
  endfunction

  // called a quarter period after a core edge; the release falls on the falling edge
  // after the reset's last rising edge
  function automatic bit short_reset_fits(longint unsigned now_ps, int unsigned length);
    longint unsigned release_ps;
    release_ps = now_ps + 64'(length * CorePeriodPs + CorePeriodPs / 2 - CorePeriodPs / 4);
    return release_ps < afe_rise_ps + 64'(u_afe.period_ps);
  endfunction

  task automatic short_core_reset(string label, placement_e placement, int unsigned length,
                                  bit with_afe);
    longint unsigned done_edge;
    longint unsigned first_pulse;
    longint unsigned limit;
    longint unsigned assert_ps;
    longint unsigned fourth_edge;
    longint unsigned first_entry;
    int unsigned outstanding;
    bit found;
    u_pulser.clear();

    // fire up to the placement
    if (placement != PlaceBeforePulse)
      u_latency.expect_firing(ev_dec(event_words), ev_first_sample(event_words),
                              ev_count(event_words), 1'b0);
    if (placement == PlaceRecords) stalls(50, 40);
    u_fw.soft_trigger(done_edge);
    unique case (placement)
      PlaceBeforePulse: limit = done_edge + SoftTriggerToPulse - 64'(length) - 2;
      PlaceWindow: begin
        wait_first_pulse(first_pulse);
        u_clock.wait_edge(first_pulse +
                          64'((ev_first_sample(event_words) + ev_count(event_words) / 2) * 40));
        limit = first_pulse + 64'((ev_first_sample(event_words) + ev_count(event_words)) * 40);
      end
      PlaceRecords: begin
        wait_first_pulse(first_pulse);
        limit = first_pulse + 64'((ev_first_sample(event_words) + ev_count(event_words)) * 40);
      end
    endcase

    // first cycle of the placement in which the reset fits between two frame clock edges
    found = 1'b0;
    while (!found && cycle < limit) begin
      @(posedge clk);
      #((CorePeriodPs / 4) * 1ps);
      found = short_reset_fits($time / 1ps, length) &&
          (placement != PlaceRecords || wvalid === 1'b1);
    end
    if (!found) dv_error($sformatf("%s: no cycle of the kind sought before cycle %0d", label, limit));
    if (placement == PlaceBeforePulse && u_pulser.trig_cycles.size() != 0)
      dv_error($sformatf("%s: first pulse in cycle %0d, before the reset", label,
                         u_pulser.trig_cycles[0]));

    outstanding = u_mem.outstanding;
    entry_check = 1'b0;
    assert_ps = $time / 1ps;
    if (with_afe) afe_reset_on();
    u_clock.reset_core(length);

    // released with the core reset rather than on a falling frame clock edge, so that
    // no rising edge falls inside the AFE reset either
    if (with_afe) begin
      u_afe.afe_rst_no = 1'b1;
      afe_in_reset = 1'b0;
    end
    if (placement == PlaceRecords) stalls(0, 1);
    $display("%s: reset from %0d ps to %0d ps, last frame clock edge at %0d ps, %0d bursts outstanding",
             label, assert_ps, $time / 1ps, afe_rise_ps, outstanding);

    fork
      begin
        #1ps;
        if (afe_rise_ps >= assert_ps)
          dv_error($sformatf("%s: frame clock edge at %0d ps inside the reset", label,
                             afe_rise_ps));
      end
      first_cycle_after_core_reset(label);
      check_entries_resume(label, u_clock.exit_cycle);

      // The AFE reset takes no frame before the one of the fourth edge. A frame later
      // than that is allowed, because the frames discarded after a core reset are not
      // counted by the specification.
      if (with_afe) begin
        fork
          begin
            repeat (4) @(posedge afe_clk);
            fourth_edge = cycle + 1;
          end
          begin
            first_entry = 0;
            while (first_entry == 0) begin
              @(posedge clk);
              if (frame_entry === 1'b1) first_entry = cycle;
            end
          end
        join
        if (first_entry < fourth_edge + FrameEntryDelay)
          dv_error($sformatf("%s: first frame entry in cycle %0d, before the fourth edge's frame in cycle %0d",
                             label, first_entry, fourth_edge + FrameEntryDelay));
        else
          $display("%s: first frame entry %0d frames after the fourth edge's", label,
                   (first_entry - fourth_edge - FrameEntryDelay) / CyclesPerFrame);
      end
    join
    check_core_reset_values();
  endtask

  task automatic short_resets(bit with_afe);
    placement_e placements[3] = '{PlaceBeforePulse, PlaceWindow, PlaceRecords};
    int unsigned lengths[3] = '{3, 5, 8};
    string kind;
    string label;
    if (with_afe) kind = "core and AFE reset";
    else kind = "core reset";
    good_firing("first firing");
    foreach (placements[p]) begin
      foreach (lengths[k]) begin
        label = $sformatf("%0d-cycle %s %s", lengths[k], kind, placement_name(placements[p]));
        short_core_reset(label, placements[p], lengths[k], with_afe);
        program_event();
        good_firing({"firing after the ", label});
      end
    end
  endtask

  string only;

  initial begin
    harness_start();
    entry_check = 1'b1;
    program_event();

    // +only=afe_off_edge runs the AFE resets between clock edges alone, +only=short_core
    // and +only=short_both the core resets shorter than a frame clock period
    if ($value$plusargs("only=%s", only)) begin
      if (only == "afe_off_edge") begin
        good_firing("first firing");
        afe_reset_off_edge("AFE reset in a read cycle", LandRead, 700);
        good_firing("firing after the AFE reset in a read cycle");
        afe_reset_off_edge("AFE reset in an entry cycle", LandEntry, 1500);
        good_firing("firing after the AFE reset in an entry cycle");
        afe_reset_off_edge("AFE reset in a quiet cycle", LandIdle, 1100);
        good_firing("firing after the AFE reset in a quiet cycle");
      end else if (only == "short_core") begin
        short_resets(1'b0);
      end else if (only == "short_both") begin
        short_resets(1'b1);
      end else begin
        $fatal(1, "unknown +only=%s", only);
      end
      void'(u_latency.report());
      void'(u_ring.report());
      harness_finish();
    end

    good_firing("first firing");
    afe_reset_mid_event();
    good_firing("firing after the AFE reset");
    trigger_in_afe_reset();
    good_firing("firing after the trigger in AFE reset");
    clock_pause_mid_event();
    good_firing("firing after the clock pause");
    afe_reset_mid_burst();
    good_firing("firing after the AFE reset in a burst");
    afe_reset_mid_apb();
    good_firing("firing after the AFE reset in an APB access");
    first_cycle_after_afe_reset();
    good_firing("firing after the trigger in the first cycle after an AFE reset");
    core_reset_mid_event();
    program_event();
    good_firing("firing after the core reset");
    core_reset_mid_burst();
    program_event();
    good_firing("firing after the core reset in a burst");
    core_reset_mid_apb();
    program_event();
    good_firing("firing after the core reset in an APB access");

    void'(u_latency.report());
    void'(u_ring.report());
    harness_finish();
  end

endmodule
