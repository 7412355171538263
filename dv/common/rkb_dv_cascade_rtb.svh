  // RTB group of six events of 8 lines with LINE_STEP 2, the example of the specification
  localparam int RtbEvents = 6;
  localparam int RtbLines = 8;
  localparam int RtbStep = 2;
  localparam real RtbPitchMm = 0.3;
  localparam real RtbEndMm = 12.0;

  // line 0 of event n at image line 2n, the image lines centred on the probe axis
  function automatic event_words_t rtb_cascade_event(int index);
    event_words_t words;
    window_fit_t fit;
    int compound;
    int first_sample;
    real centre;
    compound = index == 0 ? int'(CompoundFirst) :
        index == RtbEvents - 1 ? int'(CompoundLast) : int'(CompoundAccumulate);
    words = cascade_event(RtbLines, 1'b1, RtbEndMm, 32'h0D00 + index, 1, compound);
    words[EvCtrl][RtbBit] = 1'b1;
    words[EvAngle][23:16] = 8'(RtbStep * index);
    words[EvAngle][28:24] = 5'(RtbStep);
    centre = real'(RtbStep * (RtbEvents - 1) + RtbLines - 1) / 2.0;
    words[EvOriginX] = mm_units((real'(RtbStep * index) - centre) * RtbPitchMm);

    first_sample = 0;
    for (int chip = 0; chip < Chips; chip++) begin
      fit = fit_window(setup[chip], words, -6, 12);
      if (fit.oldest_margin < 0) dv_error("RTB event taps do not fit the 512-sample window");
      if (fit.first_sample > first_sample) first_sample = fit.first_sample;
    end
    words[EvTiming][15:0] = 16'(first_sample);
    return words;
  endfunction

  // first cycle of irq_o on the primary since the watch was armed, GROUP_INVALID alone enabled
  bit irq_watch = 1'b0;
  longint unsigned irq_cycle = 0;

  always @(posedge clk) if (irq_watch && irq_cycle == 0 && u_primary.irq === 1'b1) irq_cycle = cycle;

  // DROP_COUNT, CASCADE_ERROR_COUNT and GROUP_INVALID of both chips after a firing
  task automatic rtb_check(string label);
    logic [31:0] status;
    for (int chip = 0; chip < Chips; chip++) begin
      read_expect(chip, RegDropCount, 32'(drops_expected[chip]));
      read_expect(chip, RegCascadeErrorCount, 32'(cascade_errors_expected[chip]));
      read_reg(chip, RegIntStatus, status);
      if (status[IntGroupInvalid] != group_invalid_expected[chip])
        dv_error($sformatf("%s, %s: GROUP_INVALID %0b, expected %0b", label, chip_name(chip),
                           status[IntGroupInvalid], group_invalid_expected[chip]));
      write_reg(chip, RegIntStatus, 32'(1) << IntGroupInvalid);
      group_invalid_expected[chip] = 1'b0;
    end
    $display("%s: slot valid bits %04h primary, %04h secondary, DROP_COUNT %0d and %0d", label,
             rtb_valid[Primary], rtb_valid[Secondary], drops_expected[Primary],
             drops_expected[Secondary]);
  endtask

  // Two frames of the group. In the first, either the secondary refuses the start of event
  // 2, or a lost partner sum aborts event 3 on both chips. The second frame is whole.
  task automatic run_rtb(bit refused);
    localparam int Frames = 2;
    int disturbed;
    string label;
    frame_length = RtbEvents;
    for (int n = 0; n < RtbEvents; n++) event_table[n] = rtb_cascade_event(n);
    load_chip(Secondary, RoleSecondary, TriggerNone);
    load_chip(Primary, RolePrimary, TrigSoftware);
    commit_and_arm();
    disturbed = refused ? 2 : 3;

    for (int frame = 0; frame < Frames; frame++)
    for (int n = 0; n < RtbEvents; n++) begin
      label = $sformatf("frame %0d, event %0d", frame, n);
      if (frame == 0 && n == disturbed && refused) begin
        // a restarted secondary holds event 0 prepared, so it refuses the start of event n
        stop_and_wait(Secondary);
        write_reg(Secondary, RegCmd, CmdArm);
        repeat (PrepareMaxCycles + 100) @(posedge clk);
        rtb_outcome[Primary] = RtbAbortEarly;
        rtb_outcome[Secondary] = RtbRefused;
        write_reg(Primary, RegIntEnable, 32'(1) << IntGroupInvalid);
        irq_cycle = 0;
        irq_watch = 1'b1;
        fire(1 + n % 10, 2'b00, 2'b00, n, 0, 0, 1'b0);
        u_clock.wait_edge(last_pulse + firing_cycles(event_table[n]));
        irq_watch = 1'b0;
        write_reg(Primary, RegIntEnable, 0);
        if (irq_cycle != 0)
          $display("%s: primary GROUP_INVALID on irq_o in cycle T %0s %0d, sample 0 of the window at T + %0d, d_0 %0d",
                   label, irq_cycle < last_pulse ? "-" : "+",
                   irq_cycle < last_pulse ? last_pulse - irq_cycle : irq_cycle - last_pulse,
                   planned_entry(last_origin, last_pulse, 0) - last_pulse,
                   ev_first_sample(event_table[n]));
        if (trig_count(Secondary) != 0) dv_error($sformatf("%s: secondary fired a refused start", label));
        if (trig_count(Primary) != 0) $display("%s: primary pulsed in the firing aborted by the abort message", label);
        else $display("%s: primary did not pulse in the firing aborted by the abort message", label);
        cascade_errors_expected[Primary]++;
        cascade_errors_expected[Secondary]++;
        label = {label, ", start refused by the secondary"};
      end else if (frame == 0 && n == disturbed) begin
        drop_enable = 1'b1;
        drop_any_line = 1'b1;
        drop_event = n;
        drop_depth = ev_count(event_table[n]) / 2;
        sums_dropped = 0;
        rtb_outcome[Primary] = RtbAbortLate;
        rtb_outcome[Secondary] = RtbAbortLate;
        fire(1 + n % 10, 2'b11, 2'b00, n);
        drop_enable = 1'b0;
        if (sums_dropped == 0) dv_error($sformatf("%s: no partner sum lost on the link", label));
        cascade_errors_expected[Primary]++;
        cascade_errors_expected[Secondary]++;
        label = {label, ", partner sums lost at depth ", $sformatf("%0d", drop_depth)};
      end else begin
        rtb_outcome[Primary] = RtbRun;
        rtb_outcome[Secondary] = RtbRun;
        fire(1 + n % 10, 2'b11, 2'b11, n);
      end
      rtb_check(label);
      repeat (PrepareMaxCycles) @(posedge clk);
    end
    for (int chip = 0; chip < Chips; chip++) rtb_outcome[chip] = RtbRun;
  endtask
