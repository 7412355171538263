  // model case: one directory per chip, each in the format of the single-chip cases
  function automatic string chip_file(int chip, string name);
    return {case_dir, "/", chip_name(chip), "/", name};
  endfunction

  task automatic case_load();
    logic [ApbAddrW-1:0] addr;
    int index;
    for (int chip = 0; chip < Chips; chip++) begin
      if (read_hex_words(chip_file(chip, "meta.hex"), meta[chip]) < 14)
        $fatal(1, "case: %s meta.hex unreadable", chip_name(chip));
      if (meta[chip][0] != 1) $fatal(1, "case: format version %0d", meta[chip][0]);
      if (meta[chip][12] != 32'(chip + 1)) $fatal(1, "case: %s holds role %0d", chip_name(chip),
                                                   meta[chip][12]);
      if (read_hex_words(chip_file(chip, "setup.hex"), setup_pairs[chip]) != 2 * int'(meta[chip][2]))
        $fatal(1, "case: %s setup.hex does not hold %0d writes", chip_name(chip), meta[chip][2]);
      if (read_hex_words(chip_file(chip, "firing.hex"), firing_words[chip]) < NumChannels)
        $fatal(1, "case: %s firing.hex unreadable", chip_name(chip));
      if (read_hex_words(chip_file(chip, "records.hex"), record_words[chip]) != 8 * int'(meta[chip][4]))
        $fatal(1, "case: %s records.hex does not hold %0d records", chip_name(chip), meta[chip][4]);
      if ((chip == Primary ? u_primary_ring.load_reference(chip_file(chip, "expected.hex")) :
           u_secondary_ring.load_reference(chip_file(chip, "expected.hex"))) <= 0)
        $fatal(1, "case: %s expected.hex unreadable", chip_name(chip));
      if (meta[chip][7] != FrameToFifoCycles)
        dv_error($sformatf("case expects latency %0d", meta[chip][7]));
    end
    if (read_hex_words(chip_file(Primary, "pulses.hex"), pulse_words) != int'(meta[Primary][10]))
      $fatal(1, "case: pulses.hex does not hold %0d firings", meta[Primary][10]);
    lag_ps = int'($signed(meta[Secondary][13])) * int'(CorePeriodPs);
    for (int chip = 0; chip < Chips; chip++) decode_case_setup(chip);

    // event table and frame length as the primary's setup leaves them
    for (int n = 0; n < NumEvents; n++)
    for (int k = 0; k < EventWords; k++) event_table[n][k] = '0;
    for (int k = 0; k + 1 < setup_pairs[Primary].size(); k += 2) begin
      addr = setup_pairs[Primary][k][ApbAddrW-1:0];
      if (addr >= TableEventBase && addr < TableEventActiveBase) begin
        index = (int'(addr) - int'(TableEventBase)) / 4;
        event_table[index/EventWords][index%EventWords] = setup_pairs[Primary][k+1];
      end
      if (addr == RegFrameLen) frame_length = 32'(setup_pairs[Primary][k+1][8:0]);
      if (addr == RegRingSize) ring_bytes = setup_pairs[Primary][k+1] & 32'hFFFF_F000;
      if (addr == RegRingBaseLo)
        ring_base = (ring_base & 64'hFF_0000_0000) | 64'(setup_pairs[Primary][k+1] & 32'hFFFF_F000);
      if (addr == RegRingBaseHi)
        ring_base = (ring_base & 64'h00_FFFF_FFFF) | (64'(setup_pairs[Primary][k+1][7:0]) << 32);
    end
  endtask

  // geometry and event words of one chip's setup, for the tie rule of the firing times
  function automatic void decode_case_setup(int chip);
    logic [ApbAddrW-1:0] addr;
    logic [31:0] data;
    int index;
    setup[chip] = default_setup();
    for (int n = 0; n < NumEvents; n++)
    for (int k = 0; k < EventWords; k++) case_events[chip][n][k] = '0;
    for (int p = 0; p + 1 < setup_pairs[chip].size(); p += 2) begin
      addr = setup_pairs[chip][p][ApbAddrW-1:0];
      data = setup_pairs[chip][p+1];
      if (addr >= TableElementBase && addr < TableWindowBase) begin
        index = (int'(addr) - int'(TableElementBase)) / 16;
        case ((int'(addr) / 4) % 4)
          0: setup[chip].elem_x[index] = int'(data);
          1: setup[chip].elem_z[index] = int'(data);
          2: begin
            setup[chip].normal_x[index] = int'($signed(data[15:0]));
            setup[chip].normal_z[index] = int'($signed(data[31:16]));
          end
          default: ;
        endcase
      end else if (addr >= TableMapBase && addr < TableMapBase + 16'(4 * NumChannels)) begin
        setup[chip].map[(int'(addr) - int'(TableMapBase))/4] = int'(data[6:0]);
      end else if (addr >= TableEventBase && addr < TableEventActiveBase) begin
        index = (int'(addr) - int'(TableEventBase)) / 4;
        case_events[chip][index/EventWords][index%EventWords] = data;
      end else if (addr >= RegDeadMask0 && addr < RegDeadMask0 + 16) begin
        setup[chip].dead[32*((int'(addr)-int'(RegDeadMask0))/4)+:32] = data;
      end else if (addr == RegSoundScale) begin
        setup[chip].sound_scale = 32'(data[ScaleW-1:0]);
      end else if (addr == RegLensDelay) begin
        setup[chip].lens_delay = 32'(data[15:0]);
      end
    end
  endfunction

  // the latest firing time of an event on either chip, from the case
  function automatic int latest_firing(int event_index);
    int latest;
    latest = 0;
    for (int chip = 0; chip < Chips; chip++)
    for (int c = 0; c < NumChannels; c++) begin
      if (firing_words[chip][NumChannels*event_index+c] == 32'hFFFF_FFFF) continue;
      if (int'(firing_words[chip][NumChannels*event_index+c]) > latest)
        latest = int'(firing_words[chip][NumChannels*event_index+c]);
    end
    return latest;
  endfunction

  // every firing of the case at its own first pulse, against one data origin for both chips
  task automatic run_case();
    longint unsigned data_origin;
    longint unsigned first_pulse;
    longint unsigned done_edge;
    longint unsigned pulses[$];
    int events[$];
    int unsigned target[Chips];
    logic [31:0] ring_write[Chips];
    int firing;
    int repeats;
    longint tc;

    // the setups: secondary first, the primary's ends with its commit
    replay_setup(Secondary);
    replay_setup(Primary);
    u_primary_ring.configure(ring_base, ring_bytes);
    u_secondary_ring.configure(ring_base, ring_bytes);
    commit_and_arm(1'b1, 1'b0);

    for (int chip = 0; chip < Chips; chip++) begin
      target[chip] = 0;
      for (int r = 0; r < int'(meta[chip][4]); r++) begin
        if (chip == Primary)
          u_primary_ring.expect_record(int'(record_words[chip][8*r]), int'(record_words[chip][8*r+1]),
                                         int'(record_words[chip][8*r+2]), int'(record_words[chip][8*r+3]),
                                         0, int'($signed(record_words[chip][8*r+4][15:0])),
                                         int'(record_words[chip][8*r+5]), int'(record_words[chip][8*r+6]));
        else
          u_secondary_ring.expect_record(int'(record_words[chip][8*r]), int'(record_words[chip][8*r+1]),
                                           int'(record_words[chip][8*r+2]), int'(record_words[chip][8*r+3]),
                                           0, int'($signed(record_words[chip][8*r+4][15:0])),
                                           int'(record_words[chip][8*r+5]), int'(record_words[chip][8*r+6]));
        target[chip] += RecordAlignBytes * record_words[chip][8*r+7];
      end
    end

    data_origin = next_origin();
    align_frames(data_origin);
    records_planned = 1'b1;
    firing = 0;
    for (int entry = 0; entry < int'(frame_length); entry++) begin
      repeats = event_table[entry][EvCtrl][18:11] == 0 ? 1 : int'(event_table[entry][EvCtrl][18:11]);
      for (int r = 0; r < repeats; r++) begin
        first_pulse = data_origin + 64'(pulse_words[firing]);
        clear_pulsers();
        soft_trigger(done_edge, first_pulse - SoftTriggerToPulse - 2);
        if (done_edge != first_pulse - SoftTriggerToPulse)
          dv_error($sformatf("CMD write done at edge %0d, planned %0d", done_edge,
                             first_pulse - SoftTriggerToPulse));
        u_clock.wait_edge(first_pulse + 64'(latest_firing(entry)) + 2000 +
                          PatternStates * state_length);
        check_first_pulses(first_pulse, 2'b11);
        for (int chip = 0; chip < Chips; chip++) check_pulser(chip, first_pulse, entry, 1'b1);
        tc = longint'(planned_entry(data_origin, first_pulse, 0) - first_pulse) -
            longint'(CrossingCycles);
        $display("firing %0d (event %0d): first pulse in cycle %0d, tc %0d primary, %0d secondary",
                 firing, entry, first_pulse, tc, tc + longint'(entry_shift));
        pulses.push_back(first_pulse);
        events.push_back(entry);
        firing++;
      end
    end

    u_clock.wait_edge(pulses[$] + firing_cycles(event_table[events[$]]));
    wait_rings(target, 40000, ring_write);
    for (int chip = 0; chip < Chips; chip++) begin
      for (int k = 0; k < pulses.size(); k++)
        check_latency(chip, pulses[k], k + 1 < pulses.size() ? pulses[k+1] : cycle,
                      event_table[events[k]], writes_records(event_table[events[k]]));
      void'(check_ring(chip, ring_write[chip]));
      check_exact(chip);
      check_newest_taps(chip);
    end
    firings_checked += 64'(pulses.size());
  endtask

  // samples of one chip's records against the model's bit-exact prediction, from ring
  // offset 0 where a case starts, each within the tolerance of its delays that may round
  // either way
  function automatic void check_exact(int chip);
    logic [31:0] predicted[$];
    logic [31:0] tolerance[$];
    logic [31:0] seen[2];
    int unsigned offset;
    int unsigned base;
    int unsigned count;
    int unsigned index;
    if (read_hex_words(chip_file(chip, "quantized.hex"), predicted) <= 0 ||
        read_hex_words(chip_file(chip, "tolerance.hex"), tolerance) != predicted.size()) begin
      dv_error($sformatf("case: %s quantized.hex and tolerance.hex unreadable or of different lengths",
                         chip_name(chip)));
      return;
    end
    offset = 0;
    base = 0;
    for (int r = 0; r < int'(meta[chip][4]); r++) begin
      count = record_words[chip][8*r+5];
      for (int unsigned s = 0; s < count; s++) begin
        index = 2 * (base + s);
        if (index + 1 >= predicted.size()) break;
        for (int part = 0; part < 2; part++)
          seen[part] = memory_read_word(chip, ring_base +
                                        64'((offset + RecordHeaderBytes + 8 * s + 4 * part) % ring_bytes));
        if (chip == Primary)
          u_primary_ring.compare_exact(chip_name(chip), r, s, seen[0], seen[1], predicted[index],
                                       predicted[index+1], tolerance[index], tolerance[index+1]);
        else
          u_secondary_ring.compare_exact(chip_name(chip), r, s, seen[0], seen[1], predicted[index],
                                         predicted[index+1], tolerance[index], tolerance[index+1]);
      end
      base += count;
      offset = (offset + RecordAlignBytes * record_words[chip][8*r+7]) % ring_bytes;
    end
    if (chip == Primary) u_primary_ring.report_exact(chip_name(chip), predicted.size() / 2);
    else u_secondary_ring.report_exact(chip_name(chip), predicted.size() / 2);
  endfunction

  // distance of each sample's newest live tap below d_j, from the model; the primary's list
  // holds the newest tap of either chip. A live tap older than d_j - 511 is counted by the
  // block in OOW_COUNT, which check_counters expects at zero.
  function automatic void check_newest_taps(int chip);
    logic [31:0] gaps[$];
    int gap_min;
    int gap_max;
    int at_due;
    int samples;
    if (read_hex_words(chip_file(chip, "newest_tap.hex"), gaps) <= 0) begin
      dv_error($sformatf("case: %s newest_tap.hex unreadable", chip_name(chip)));
      return;
    end
    gap_min = 0;
    gap_max = 0;
    at_due = 0;
    samples = 0;
    foreach (gaps[k]) begin
      if (gaps[k] == 32'hFFFF_FFFF) continue;
      if (samples == 0 || int'($signed(gaps[k])) < gap_min) gap_min = int'($signed(gaps[k]));
      if (samples == 0 || int'($signed(gaps[k])) > gap_max) gap_max = int'($signed(gaps[k]));
      if (gaps[k] == 0) at_due++;
      samples++;
    end
    $display("%s: newest live tap %0d to %0d IQ samples below d_j, %0d of %0d samples at d_j",
             chip_name(chip), gap_min, gap_max, at_due, samples);
    if (samples == 0) dv_error($sformatf("%s: no sample with a live tap", chip_name(chip)));
    if (gap_min < 0)
      dv_error($sformatf("%s: a live tap lies %0d IQ samples after d_j", chip_name(chip), -gap_min));
  endfunction

  // samples of one chip's records between two ring offsets
  function automatic void chip_samples(int chip, int unsigned offset, int unsigned bytes,
                                       ref logic [31:0] samples[$]);
    int unsigned length;
    samples.delete();
    while (bytes != 0) begin
      length = RecordAlignBytes *
          int'(memory_read_word(chip, ring_base + 64'((offset + 20) % ring_bytes)) >> 16);
      if (length == 0 || length > bytes) break;
      for (int unsigned b = RecordHeaderBytes; b < length; b += 4)
        samples.push_back(memory_read_word(chip, ring_base + 64'((offset + b) % ring_bytes)));
      offset = (offset + length) % ring_bytes;
      bytes -= length;
    end
  endfunction

  // the partner model in place of the secondary on the primary's inputs, its frames skew
  // cycles after the primary's and its sums sum_shift cycles after the primary's own; the
  // secondary still hears the primary and fires beside it
  task automatic run_partner(int skews[$], int sum_shifts[$]);
    logic [31:0] reference[Chips][$];
    logic [31:0] samples[$];
    int unsigned start[Chips];
    int unsigned window_frames;
    int gaps[$];
    int differences;
    bit accepted;
    frame_length = 1;
    event_table[0] = cascade_event(2, 1'b1, 12.0, 32'h0123);
    use_model = 1'b1;
    window_frames = 32'(ev_dec(event_table[0]) * (ev_first_sample(event_table[0]) + ev_count(event_table[0])));
    load_chip(Secondary, RoleSecondary, TriggerNone);
    load_chip(Primary, RolePrimary, TrigSoftware);
    commit_and_arm();

    // every skewed firing against a reference firing at the same sample-0 distance, whose
    // sums the model also records for the early ones
    gaps = '{3, 9};
    foreach (gaps[g]) begin
      u_partner.configure(0, window_frames);
      for (int chip = 0; chip < Chips; chip++) start[chip] = read_offset(chip);
      fire(gaps[g], 2'b11, 2'b11, 0, 0, 0);
      for (int chip = 0; chip < Chips; chip++) begin
        chip_samples(chip, start[chip], firing_bytes(event_table[0]), samples);
        reference[chip] = samples;
      end
      repeat (PrepareMaxCycles) @(posedge clk);

      foreach (skews[k]) begin
        accepted = skews[k] >= -SkewLimit && skews[k] <= SkewLimit &&
            sum_shifts[k] >= -SumWindow && sum_shifts[k] <= SumWindow;
        u_partner.configure(skews[k], window_frames, sum_shifts[k]);
        for (int chip = 0; chip < Chips; chip++) start[chip] = read_offset(chip);
        if (accepted) begin
          fire(gaps[g], 2'b11, 2'b11, 0, 0, skews[k]);
          for (int chip = 0; chip < Chips; chip++) begin
            chip_samples(chip, start[chip], firing_bytes(event_table[0]), samples);
            differences = 0;
            foreach (reference[chip][w])
              if (w >= samples.size() || samples[w] != reference[chip][w]) differences++;
            if (differences != 0 || samples.size() != reference[chip].size())
              dv_error($sformatf("%s, frame skew %0d, sum skew %0d: %0d of %0d sample words differ from the unskewed firing",
                                 chip_name(chip), skews[k], sum_shifts[k], differences,
                                 reference[chip].size()));
            else
              $display("%s, frame skew %0d, sum skew %0d, gap %0d: samples equal to the unskewed firing",
                       chip_name(chip), skews[k], sum_shifts[k], gaps[g]);
          end
        end else begin
          // the primary sees the error, and its abort message aborts the secondary's firing
          fire(gaps[g], 2'b11, 2'b00, 0, 0, skews[k]);
          for (int chip = 0; chip < Chips; chip++) begin
            drops_expected[chip] += 64'(ev_lines(event_table[0]));
            cascade_errors_expected[chip]++;
            read_expect(chip, RegDropCount, 32'(drops_expected[chip]));
            read_expect(chip, RegCascadeErrorCount, 32'(cascade_errors_expected[chip]));
          end
          $display("frame skew %0d, sum skew %0d, gap %0d: cascade error on both chips, records dropped",
                   skews[k], sum_shifts[k], gaps[g]);
        end
        repeat (PrepareMaxCycles) @(posedge clk);
      end
    end

    // the next firing after a cascade error is whole again
    u_partner.configure(0, window_frames);
    fire(5, 2'b11, 2'b11);
    $display("partner model sent %0d frame markers and %0d sums", u_partner.frames_sent,
             u_partner.sums_sent);
  endtask

  // an eleven-event compounding group on two chips, the secondary's sum of line 0 at depth
  // 700 of event 4 lost on the link; then the same group again without the loss
  task automatic run_missing_sum();
    localparam int Events = 11;
    localparam int LostEvent = 4;
    localparam int LostDepth = 700;
    int compound;
    logic [31:0] status;
    frame_length = Events;
    for (int n = 0; n < Events; n++) begin
      compound = n == 0 ? int'(CompoundFirst) : n == Events - 1 ? int'(CompoundLast) :
          int'(CompoundAccumulate);
      event_table[n] = cascade_event(1, 1'b0, 28.2, 32'h0010 + n, 1, compound);
    end
    if (ev_count(event_table[LostEvent]) <= LostDepth)
      dv_error($sformatf("event has %0d samples, the lost sum is at depth %0d",
                         ev_count(event_table[LostEvent]), LostDepth));
    load_chip(Secondary, RoleSecondary, TriggerNone);
    load_chip(Primary, RolePrimary, TrigSoftware);
    commit_and_arm();

    for (int group = 0; group < 2; group++) begin
      drop_enable = group == 0;
      drop_event = LostEvent;
      drop_depth = LostDepth;
      drop_line = 0;
      for (int n = 0; n < Events; n++) begin
        if (group == 0 && n >= LostEvent)
          fire(1 + n % 10, 2'b11, n == LostEvent || n == Events - 1 ? 2'b00 : 2'b11, n);
        else fire(1 + n % 10, 2'b11, 2'b11, n);
        if (group == 0 && n == LostEvent) begin
          cascade_errors_expected[Primary]++;
          cascade_errors_expected[Secondary]++;
          for (int chip = 0; chip < Chips; chip++)
            read_expect(chip, RegCascadeErrorCount, 32'(cascade_errors_expected[chip]));
        end
      end
      if (group == 0) begin
        for (int chip = 0; chip < Chips; chip++) begin
          drops_expected[chip] += 64'(ev_lines(event_table[Events-1]));
          read_expect(chip, RegDropCount, 32'(drops_expected[chip]));
          read_expect(chip, RegIntStatus, 32'(1) << IntGroupInvalid, 32'(1) << IntGroupInvalid);
          write_reg(chip, RegIntStatus, 32'(1) << IntGroupInvalid);
        end
        if (sums_dropped != 1) dv_error($sformatf("%0d partner sums lost on the link, planned 1",
                                                  sums_dropped));
      end else begin
        for (int chip = 0; chip < Chips; chip++) begin
          read_reg(chip, RegIntStatus, status);
          if (status[IntGroupInvalid]) dv_error($sformatf("%s: GROUP_INVALID set by a whole group",
                                                          chip_name(chip)));
        end
      end
      repeat (PrepareMaxCycles) @(posedge clk);
    end
  endtask

  // triggers around the cycle in which the previous firing drains on both chips
  task automatic run_trigger_finish();
    localparam int Firings = 8;
    longint unsigned drain;
    longint unsigned done_edge;
    longint unsigned pulses[$];
    int offsets[$];
    int unsigned target[Chips];
    logic [31:0] ring_write[Chips];
    logic [31:0] frame_count;
    int firing;
    bit accepted;
    offsets = '{-3, -2, -1, 0, 1, 2, 3};
    own_setup(1, 1'b1, 10.0, Firings);
    read_reg(Primary, RegFrameCount, frame_count);
    for (int chip = 0; chip < Chips; chip++) target[chip] = read_offset(chip);

    fire(4, 2'b11, 2'b00, 0, 0, 0, 1'b0);
    pulses.push_back(last_pulse);
    firing = 1;
    foreach (offsets[k]) begin
      drain = planned_boundary(last_origin, last_pulse, event_table[0]) + 64'(FiringDrainCycles);
      u_clock.wait_edge(drain + 64'(offsets[k]) - 40);
      clear_pulsers();
      soft_trigger(done_edge, drain + 64'(offsets[k]) - 2);
      u_clock.wait_edge(done_edge + SoftTriggerToPulse + 20);
      accepted = trig_count(Primary) != 0;
      if (accepted) $display("trigger %0d cycles after the drain: accepted", offsets[k]);
      else $display("trigger %0d cycles after the drain: ignored", offsets[k]);
      if (offsets[k] < 0 && accepted) dv_error("trigger before the drain accepted");
      if (offsets[k] >= 0 && !accepted) dv_error("trigger in or after the drain cycle ignored");
      if (!accepted) begin
        missed_expected[Primary]++;
        read_expect(Primary, RegMissedTrigCount, 32'(missed_expected[Primary]));
        check_first_pulses(done_edge + SoftTriggerToPulse, 2'b00);
        clear_pulsers();
        soft_trigger(done_edge);
        u_clock.wait_edge(done_edge + SoftTriggerToPulse + 20);
      end
      check_first_pulses(done_edge + SoftTriggerToPulse, 2'b11);
      last_pulse = done_edge + SoftTriggerToPulse;
      last_origin = grid_origin(last_pulse);
      pulses.push_back(last_pulse);
      firing++;
    end
    if (firing != Firings) dv_error($sformatf("%0d firings planned, the frame has %0d", firing, Firings));

    for (int f = 0; f < Firings; f++)
    for (int chip = 0; chip < Chips; chip++) begin
      expect_records(chip, 0, f, event_table[0], longint'(frame_count));
      target[chip] += firing_bytes(event_table[0]);
    end
    u_clock.wait_edge(pulses[$] + firing_cycles(event_table[0]));
    wait_rings(target, 20000, ring_write);
    for (int chip = 0; chip < Chips; chip++) begin
      foreach (pulses[k])
        check_latency(chip, pulses[k], k + 1 < pulses.size() ? pulses[k+1] : cycle, event_table[0], 1'b1);
      void'(check_ring(chip, ring_write[chip]));
      write_reg(chip, RegRingRead, ring_write[chip]);
    end
  endtask

  // commits written around the frame boundary, each to a table that differs from the active one
  task automatic run_commit_boundary();
    event_words_t tables[2];
    logic [31:0] status;
    int active;
    int next;
    int first_sample;
    int offsets[$];
    bit swapped;
    offsets = '{-2, -1, 0, 1, 2};
    tables[0] = cascade_event(1, 1'b1, 10.0, 32'h00A0);
    tables[1] = cascade_event(2, 1'b1, 10.0, 32'h00B0);
    first_sample = ev_first_sample(tables[0]) > ev_first_sample(tables[1]) ?
        ev_first_sample(tables[0]) : ev_first_sample(tables[1]);
    for (int t = 0; t < 2; t++) tables[t][EvTiming][15:0] = 16'(first_sample);
    frame_length = 1;
    event_table[0] = tables[0];
    load_chip(Secondary, RoleSecondary, TriggerNone);
    load_chip(Primary, RolePrimary, TrigSoftware);
    commit_and_arm();
    active = 0;

    foreach (offsets[k]) begin
      next = 1 - active;
      seq_event(Secondary, 0, tables[next]);
      seq_event(Primary, 0, tables[next]);
      event_table[0] = tables[active];
      fire(6, 2'b11, 2'b11, 0, 0, 0, 1'b0);
      write_at(Primary, RegCmd, CmdCommit,
               planned_boundary(last_origin, last_pulse, tables[active]) + 64'(offsets[k]), "commit");
      finish_firing(last_pulse, 2'b11, 2'b11, 0, 1'b0);
      read_reg(Primary, RegStatus, status);
      swapped = !status[StatusCommitPending];
      if (swapped) $display("commit %0d cycles after the boundary: swap at this boundary", offsets[k]);
      else $display("commit %0d cycles after the boundary: swap at the next boundary", offsets[k]);
      if (offsets[k] <= 0 && !swapped) dv_error("commit up to the boundary cycle missed the boundary");
      if (offsets[k] >= 2 && swapped) dv_error("commit after the boundary swapped at it");
      repeat (PrepareMaxCycles) @(posedge clk);
      if (!swapped) begin
        fire(6, 2'b11, 2'b11);
        repeat (PrepareMaxCycles) @(posedge clk);
      end
      for (int chip = 0; chip < Chips; chip++) begin
        read_expect(chip, RegIntStatus, 32'(1) << IntCommitDone, 32'(1) << IntCommitDone);
        write_reg(chip, RegIntStatus, 32'(1) << IntCommitDone);
      end
      event_table[0] = tables[next];
      fire(6, 2'b11, 2'b11);
      repeat (PrepareMaxCycles) @(posedge clk);
      active = next;
    end
  endtask

  // A commit on the primary during the last firing of a two-event frame, whose receive
  // window the secondary ends by its own abort: an AFE reset of about 70 cycles, or the loss
  // of one of the primary's window markers on the way to the secondary. Its abort message
  // aborts the primary's firing. A delay of 0 or more replaces the primary's commit message
  // by one that reaches the secondary delay cycles after its abort message. With the cause
  // CommitSumLoss the primary ends the firing instead, for a partner sum lost on the link.
  // Both chips must run the new frame from this boundary, whose event 0 has other lines,
  // decimation, first sample and transmit elements than the old one.
  function automatic string cycle_offset(longint offset);
    return offset < 0 ? $sformatf("- %0d", -offset) : $sformatf("+ %0d", offset);
  endfunction

  typedef enum int {
    CommitAfeReset,
    CommitMarkerLoss,
    CommitSumLoss
  } commit_cause_e;

  task automatic run_commit_abort(commit_cause_e cause, int delay);
    localparam int AfeResetCycles = 70;
    localparam int Gap = 6;
    event_words_t old_frame[2];
    event_words_t new_frame[2];
    logic [31:0] status[Chips];
    logic [31:0] frame_count[Chips];
    logic [31:0] samples[$];
    logic [31:0] first_samples[Chips][$];
    int unsigned start[Chips];
    int middle;
    int differences;

    old_frame[0] = cascade_event(4, 1'b1, 10.0, 32'h00A0);
    old_frame[1] = cascade_event(2, 1'b1, 10.0, 32'h00A1);
    new_frame[0] = cascade_event(6, 1'b0, 10.0, 32'h00B0);
    new_frame[1] = old_frame[1];
    new_frame[1][EvAngle][15:0] = 16'h00B1;

    // old event 0 fires elements 32 to 95 only, so the pulses show which event 0 a chip fired
    old_frame[0][EvAperture][14:8] = 7'd32;
    old_frame[0][EvAperture][22:16] = 7'd95;
    if (ev_first_sample(old_frame[0]) == ev_first_sample(new_frame[0]))
      dv_error("old and new event 0 have the same first sample");
    frame_length = 2;
    event_table[0] = old_frame[0];
    event_table[1] = old_frame[1];
    load_chip(Secondary, RoleSecondary, TriggerNone);
    load_chip(Primary, RolePrimary, TrigSoftware);
    commit_and_arm();

    // old event 0, then the new frame into both shadow banks, the secondary's first
    fire(Gap, 2'b11, 2'b11, 0, 0);
    repeat (PrepareMaxCycles) @(posedge clk);
    for (int chip = Secondary; chip >= int'(Primary); chip--) begin
      for (int n = 0; n < 2; n++) seq_event(chip, n, new_frame[n]);
      write_reg(chip, RegFrameLen, frame_length);
      read_reg(chip, RegStatus, status[chip]);
      read_reg(chip, RegFrameCount, frame_count[chip]);
    end

    // old event 1 with the commit early in its window
    commit_delay = delay;
    commit_moved = delay >= 0;
    abort_watch = 1'b1;
    fire(Gap, 2'b11, 2'b00, 1, 0, 0, 1'b0);
    u_clock.wait_edge(last_pulse + 100);
    write_reg(Primary, RegCmd, CmdCommit);
    read_expect(Primary, RegStatus, 32'(1) << StatusCommitPending, 32'(1) << StatusCommitPending);

    // the secondary's abort half-way through the window
    middle = ev_dec(old_frame[1]) * (ev_first_sample(old_frame[1]) + ev_count(old_frame[1]) / 2);
    u_clock.wait_edge(planned_entry(last_origin, last_pulse, middle));
    read_expect(Secondary, RegIntStatus, 0, 32'(1) << IntCommitDone);
    if (cause == CommitMarkerLoss) begin
      marker_drop_armed = 1'b1;
    end else if (cause == CommitSumLoss) begin
      drop_event = 1;
      drop_depth = ev_count(old_frame[1]) / 2;
      drop_line = 0;
      drop_enable = 1'b1;
    end else begin
      @(negedge clk);
      u_secondary.entry_check = 1'b0;
      u_secondary.u_afe.reset_assert();
      repeat (AfeResetCycles) @(posedge clk);
      u_secondary.u_afe.reset_release();
    end
    finish_firing(last_pulse, 2'b11, 2'b00, 0, 1'b0, 1);
    u_secondary.entry_check = 1'b1;
    abort_watch = 1'b0;
    if (abort_message_cycle < 0) dv_error("the secondary sent no abort message");
    if (commit_message_cycle < 0) dv_error("no commit message reached the secondary");
    $display("secondary abort message in cycle m = %0d, primary abort message in m %s, commit message on the secondary's casc_mark_i in m %s",
             abort_message_cycle, cycle_offset(primary_abort_cycle - abort_message_cycle),
             cycle_offset(commit_message_cycle - abort_message_cycle));
    if (commit_moved) $display("commit message moved on the link");
    if (commit_moved && commit_message_cycle - abort_message_cycle != longint'(delay))
      dv_error($sformatf("commit message %0d cycles after the abort message, planned %0d",
                         commit_message_cycle - abort_message_cycle, delay));
    drop_enable = 1'b0;
    if (cause == CommitMarkerLoss && markers_dropped != 1)
      dv_error($sformatf("%0d window markers lost on the link, planned 1", markers_dropped));
    if (cause == CommitSumLoss && sums_dropped != 1)
      dv_error($sformatf("%0d partner sums lost on the link, planned 1", sums_dropped));

    // the aborted firing on both chips, and the swap at this boundary
    for (int chip = 0; chip < Chips; chip++) begin
      drops_expected[chip] += 64'(ev_lines(old_frame[1]));
      if (chip == Primary || cause != CommitAfeReset) cascade_errors_expected[chip]++;
      else afe_errors_expected[chip]++;
      read_expect(chip, RegDropCount, 32'(drops_expected[chip]));
      read_expect(chip, RegCascadeErrorCount, 32'(cascade_errors_expected[chip]));
      read_expect(chip, RegAfeErrorCount, 32'(afe_errors_expected[chip]));
      read_expect(chip, RegFrameCount, frame_count[chip] + 1);
      read_expect(chip, RegStatus, status[chip] ^ (32'(1) << StatusActiveBank),
                  (32'(1) << StatusActiveBank) | (32'(1) << StatusCommitPending));
      read_expect(chip, RegIntStatus, 32'(1) << IntCommitDone, 32'(1) << IntCommitDone);
      write_reg(chip, RegIntStatus, 32'(1) << IntCommitDone);
      for (int n = 0; n < 2; n++)
        read_expect(chip, event_addr(n, EvCtrl, 1'b1), new_frame[n][EvCtrl]);
    end
    commit_moved = 1'b0;
    repeat (PrepareMaxCycles) @(posedge clk);

    // the new frame twice; its first event 0 must equal the second
    event_table[0] = new_frame[0];
    event_table[1] = new_frame[1];
    sum_other_words = old_frame[0];
    for (int pass = 0; pass < 2; pass++) begin
      for (int chip = 0; chip < Chips; chip++) begin
        start[chip] = read_offset(chip);
        sums_seen[chip] = 0;
        sums_off[chip] = 0;
        sums_like_other[chip] = 0;
      end
      sum_expected_words = new_frame[0];
      sum_check = 1'b1;
      fire(Gap, 2'b11, 2'b11, 0, 0);
      sum_check = 1'b0;
      for (int chip = 0; chip < Chips; chip++) begin
        $display("%s: %0d raw sums in new event 0, %0d not of it, %0d fitting old event 0",
                 chip_name(chip), sums_seen[chip], sums_off[chip], sums_like_other[chip]);
        if (sums_seen[chip] != 32'(ev_lines(new_frame[0]) * ev_count(new_frame[0])))
          dv_error($sformatf("%s: %0d raw sums in new event 0, expected %0d", chip_name(chip),
                             sums_seen[chip], ev_lines(new_frame[0]) * ev_count(new_frame[0])));
        read_expect(chip, RegCascadeErrorCount, 32'(cascade_errors_expected[chip]));
      end
      for (int chip = 0; chip < Chips; chip++) begin
        chip_samples(chip, start[chip], firing_bytes(new_frame[0]), samples);
        if (pass == 0) begin
          first_samples[chip] = samples;
          continue;
        end
        differences = 0;
        foreach (first_samples[chip][w])
          if (w >= samples.size() || samples[w] != first_samples[chip][w]) differences++;
        if (differences != 0 || samples.size() != first_samples[chip].size() || samples.size() == 0)
          dv_error($sformatf("%s: %0d of %0d sample words of new event 0 after the commit differ from its next frame's",
                             chip_name(chip), differences, first_samples[chip].size()));
        else
          $display("%s: new event 0 after the commit equals its next frame's, %0d sample words",
                   chip_name(chip), samples.size());
      end
      repeat (PrepareMaxCycles) @(posedge clk);
      if (pass == 0) begin
        fire(Gap, 2'b11, 2'b11, 1, 0);
        repeat (PrepareMaxCycles) @(posedge clk);
      end
    end
  endtask

  // the secondary reset in a receive window, a start message in its first cycle out of
  // reset, reload, and resynchronization to the firing after a mismatched start
  task automatic run_partner_reset();
    localparam int Firings = 3;
    longint unsigned data_origin;
    longint unsigned first_pulse;
    longint unsigned done_edge;
    longint unsigned release_cycle;
    longint unsigned exit_cycle;
    logic [31:0] frame_count;
    own_setup(1, 1'b1, 10.0, Firings);

    // firing 0 whole on both chips
    fire(2, 2'b11, 2'b11, 0, 0);
    repeat (PrepareMaxCycles) @(posedge clk);

    // firing 1: the secondary enters reset half-way through the receive window
    fire(5, 2'b11, 2'b00, 0, 1, 0, 1'b0);
    u_clock.wait_edge(planned_entry(last_origin, last_pulse,
                                    ev_dec(event_table[0]) * ev_first_sample(event_table[0]) +
                                    ev_count(event_table[0])));
    @(negedge clk);
    u_secondary.entry_check = 1'b0;
    secondary_rst_n = 1'b0;
    live_chips = 2'b01;
    finish_firing(last_pulse, 2'b11, 2'b00, 0, 1'b0);
    drops_expected[Primary]++;
    cascade_errors_expected[Primary]++;
    read_expect(Primary, RegCascadeErrorCount, 32'(cascade_errors_expected[Primary]));
    repeat (PrepareMaxCycles) @(posedge clk);

    // firing 2: the primary's start message in the secondary's first cycle out of reset
    data_origin = next_origin();
    align_frames(data_origin);
    first_pulse = data_origin + 64'(2 + int'(frame_cycles) - 7);
    release_cycle = first_pulse - CascadeStartToPulse - 2;
    ring_target[Primary] = read_offset(Primary);
    clear_pulsers();
    fork
      begin
        u_clock.wait_edge(release_cycle);
        @(negedge clk);
        secondary_rst_n = 1'b1;
        exit_cycle = cycle + 2;
      end
      soft_trigger(done_edge, first_pulse - SoftTriggerToPulse - 2);
    join
    if (exit_cycle != first_pulse - CascadeStartToPulse)
      dv_error($sformatf("secondary out of reset in cycle %0d, start message in cycle %0d", exit_cycle,
                         first_pulse - CascadeStartToPulse));
    finish_firing(first_pulse, 2'b01, 2'b00, 0, 1'b0);
    drops_expected[Primary]++;
    cascade_errors_expected[Primary]++;

    // reload the secondary, commit on the stopped primary, arm the primary alone
    memory_clear_id(Secondary);
    u_secondary_ring.configure(ring_base, ring_bytes);
    u_secondary_ring.next_sequence = 0;
    drops_expected[Secondary] = 0;
    cascade_errors_expected[Secondary] = 0;
    missed_expected[Secondary] = 0;
    live_chips = 2'b11;
    read_expect(Secondary, RegCascadeErrorCount, 0);
    read_expect(Secondary, RegMissedTrigCount, 0);
    load_chip(Secondary, RoleSecondary, TriggerNone);
    u_secondary.entry_check = 1'b1;
    stop_and_wait(Primary);
    seq_event(Primary, 0, event_table[0]);
    write_reg(Primary, RegFrameLen, frame_length);
    commit_and_arm(1'b0);

    // firing 0 on the primary alone, the secondary still stopped
    fire(3, 2'b01, 2'b00, 0, 0);
    drops_expected[Primary]++;
    cascade_errors_expected[Primary]++;
    read_expect(Secondary, RegCascadeErrorCount, 0);
    write_reg(Secondary, RegCmd, CmdArm);
    repeat (PrepareMaxCycles + 100) @(posedge clk);

    // firing 1 names a firing the secondary has not prepared: both abort, the secondary
    // moves on to firing 2; whether the primary still pulses is left open
    fire(8, 2'b00, 2'b00, 0, 1, 0, 1'b0);
    u_clock.wait_edge(last_pulse + firing_cycles(event_table[0]));
    if (trig_count(Secondary) != 0) dv_error("secondary fired a start message it had not prepared");
    if (trig_count(Primary) != 0) $display("primary pulsed in the firing aborted by the abort message");
    else $display("primary did not pulse in the firing aborted by the abort message");
    drops_expected[Primary]++;
    cascade_errors_expected[Primary]++;
    cascade_errors_expected[Secondary]++;
    for (int chip = 0; chip < Chips; chip++)
      read_expect(chip, RegCascadeErrorCount, 32'(cascade_errors_expected[chip]));
    repeat (PrepareMaxCycles) @(posedge clk);

    // in step again: firing 2, then firing 0 of the next frame
    fire(1, 2'b11, 2'b11, 0, 2);
    repeat (PrepareMaxCycles) @(posedge clk);
    fire(9, 2'b11, 2'b11, 0, 0);
  endtask

  // the secondary's AFE clock runs fast or slow by an eighth of a core period per frame
  // until its frames have moved by whole core cycles, so that it samples mid-cycle again
  task automatic drift_secondary(int cycles);
    localparam int FramesPerCycle = 8;
    int unsigned base_ps;
    longint unsigned start;
    base_ps = u_secondary.u_afe.period_ps;
    u_secondary.u_afe.period_ps = cycles < 0 ? base_ps - CorePeriodPs / FramesPerCycle :
        base_ps + CorePeriodPs / FramesPerCycle;
    start = u_secondary.u_afe.frames_sampled;
    wait (u_secondary.u_afe.frames_sampled ==
          start + 64'(FramesPerCycle * (cycles < 0 ? -cycles : cycles)));
    u_secondary.u_afe.period_ps = base_ps;
    entry_shift += cycles;
    repeat (4 * frame_cycles) @(posedge clk);
    $display("secondary AFE clock drifted %0d cycles, its frames now enter %0d cycles after the primary's",
             cycles, entry_shift);
  endtask

  // one ramp firing of two real chips at the present skew: whole records within the limit,
  // a cascade error on both chips beyond it (the chip that sees it aborts, and its abort
  // message aborts the other)
  task automatic fire_at_skew(int gap);
    if (entry_shift >= -SkewLimit && entry_shift <= SkewLimit) begin
      fire(gap, 2'b11, 2'b11);
      $display("skew %0d, gap %0d: whole records on both chips", entry_shift, gap);
    end else begin
      fire(gap, 2'b11, 2'b00);
      for (int chip = 0; chip < Chips; chip++) begin
        drops_expected[chip] += 64'(ev_lines(event_table[0]));
        cascade_errors_expected[chip]++;
        read_expect(chip, RegDropCount, 32'(drops_expected[chip]));
        read_expect(chip, RegCascadeErrorCount, 32'(cascade_errors_expected[chip]));
      end
      $display("skew %0d, gap %0d: cascade error, records dropped", entry_shift, gap);
    end
    repeat (PrepareMaxCycles) @(posedge clk);
  endtask

  // two real chips with the secondary's frames entry_shift cycles from the primary's
  task automatic run_afe_skew();
    int gaps[$];
    gaps = '{2, 6, 10};
    own_setup(2, 1'b1, 12.0);
    foreach (gaps[g]) fire_at_skew(gaps[g]);
  endtask

  // beyond the limit late, back within it, beyond it early, within it again, and back to
  // the usual lag of one cycle, the skew moved by AFE clock drift between firings
  task automatic run_afe_recover();
    int steps[$];
    own_setup(2, 1'b1, 12.0);
    fire_at_skew(3);
    steps = '{-1, -9, 1, 5};
    foreach (steps[k]) begin
      drift_secondary(steps[k]);
      fire_at_skew(3 + 2 * k);
    end
  endtask

  // A short cascaded event of any mode, the ensemble flag standing for the fourth mode, with
  // TX_REF over the firing elements of both chips. The focus and the virtual source lie far
  // from the probe, so that every element fires within the receive window, which the
  // pulse checks wait for.
  function automatic event_words_t cross_event(int mode, bit dec4, int lines, bit ch128,
                                               int compound, int angle);
    localparam real FocusMm = 200.0;
    localparam real SourceMm = -400.0;
    focused_event_t ev;
    window_fit_t fit;
    event_words_t words;
    real reference_mm;
    real path_mm;
    real x_mm;
    bit any;
    int first_sample;
    ev = '{focus_x_mm: 0.0, focus_z_mm: FocusMm, lines: lines, line_step_mm: 0.3, dec4: dec4,
           ch128: ch128, start_mm: 2.0, end_mm: 2.4, surface_mm: 0.0, fnum: 1.5,
           first_element: 0, last_element: ch128 ? NumChannels - 1 : NumLanes - 1, pattern: 0,
           window: 0, shift: 2, angle: angle, firings: 1, directivity_cos: 0.0};
    words = encode_focused(setup[Primary], ev, fit);
    words[EvCtrl][10:9] = 2'(compound);
    words[EvCtrl][27] = 1'b1;
    if (mode == 3) words[EvCtrl][28] = 1'b1;
    else words[EvCtrl][1:0] = 2'(mode);
    if (mode == 2) words[EvTxZ] = mm_units(SourceMm);

    // R is the largest distance to the focus, M the smallest depth (plane, steered along z)
    // or distance to the virtual source
    any = 1'b0;
    reference_mm = 0.0;
    for (int chip = 0; chip < Chips; chip++)
    for (int c = 0; c < NumChannels; c++) begin
      if (!channel_fires(setup[chip], words, c)) continue;
      x_mm = real'(setup[chip].elem_x[setup[chip].map[c]]) / MmUnits;
      case (mode)
        1: path_mm = 0.0;
        2: path_mm = hypot(x_mm, SourceMm);
        default: path_mm = hypot(x_mm, FocusMm);
      endcase
      if (!any || (mode == 1 || mode == 2 ? path_mm < reference_mm : path_mm > reference_mm))
        reference_mm = path_mm;
      any = 1'b1;
    end
    words[EvTxRef] = mm_units(reference_mm);

    first_sample = 0;
    for (int chip = 0; chip < Chips; chip++) begin
      fit = fit_window(setup[chip], words, -6, 12);
      if (fit.oldest_margin < 0)
        dv_error($sformatf("mode %0d, %0d lines: event taps do not fit the 512-sample window", mode,
                           lines));
      if (fit.first_sample > first_sample) first_sample = fit.first_sample;
    end
    words[EvTiming][15:0] = 16'(first_sample);
    return words;
  endfunction

  // every cascaded combination of mode, line class and compound role at one decimation in
  // one frame: per pair of decimation and line class, one event of each mode alone, then
  // four groups of first, accumulate and last events whose modes turn
  task automatic run_cross(bit dec4_pairs);
    localparam int Modes = 4;
    int lines;
    bit dec4;
    bit ch128;
    int index;
    logic [31:0] frame_count;
    index = 0;
    for (int pair = dec4_pairs ? 0 : 4; pair < (dec4_pairs ? 4 : 7); pair++) begin
      dec4 = pair < 4;
      lines = pair % 4 == 0 ? 1 : pair % 4 == 1 ? 8 : 16;
      ch128 = pair % 4 != 3 && pair != 6;
      if (!capacity_accepts(event_ctrl_word(0, lines, dec4, ch128)))
        dv_error($sformatf("dec %0d, %0d lines, %0d channels fails the capacity check",
                           dec4 ? 4 : 2, lines, ch128 ? 128 : 64));
      for (int turn = 0; turn < 2 * Modes; turn++) begin
        if (turn < Modes) begin
          event_table[index] = cross_event(turn, dec4, lines, ch128, 0, 16'h0C00 + index);
          index++;
        end else begin
          for (int e = 0; e < 3; e++) begin
            event_table[index] = cross_event((turn + e) % Modes, dec4, lines, ch128, e + 1,
                                             16'h0C00 + index);
            index++;
          end
        end
      end
    end
    frame_length = index;
    load_chip(Secondary, RoleSecondary, TriggerNone);
    load_chip(Primary, RolePrimary, TrigSoftware);
    commit_and_arm();

    for (int n = 0; n < index; n++) begin
      fire(1 + n % 10, 2'b11, 2'b11, n);
      if (error_count != 0) $display("event %0d: %0d errors so far", n, error_count);
    end
    read_reg(Primary, RegFrameCount, frame_count);
    $display("cross: %0d events fired on both chips, frame count %0d", index, frame_count);
  endtask

  // Each run plan is its own process, so that Verilator makes each its own C++ function
  // instead of one coroutine of every plan, which gcc compiles far more slowly.
  typedef enum int {
    PlanNone,
    PlanCase,
    PlanPhases,
    PlanPartner,
    PlanMissingSum,
    PlanTriggerFinish,
    PlanCommitBoundary,
    PlanPartnerReset,
    PlanAfeSkew,
    PlanAfeRecover,
    PlanCross,
    PlanRtb,
    PlanCommitAbort
  } plan_e;

  plan_e plan = PlanNone;
  int plan_skews[$];
  int plan_sum_shifts[$];
  bit plan_done = 1'b0;

  initial begin
    wait (plan == PlanCase);
    run_case();
    plan_done = 1'b1;
  end

  initial begin
    wait (plan == PlanPhases);
    run_phases();
    plan_done = 1'b1;
  end

  initial begin
    wait (plan == PlanPartner);
    run_partner(plan_skews, plan_sum_shifts);
    plan_done = 1'b1;
  end

  initial begin
    wait (plan == PlanMissingSum);
    run_missing_sum();
    plan_done = 1'b1;
  end

  initial begin
    wait (plan == PlanTriggerFinish);
    run_trigger_finish();
    plan_done = 1'b1;
  end

  initial begin
    wait (plan == PlanCommitBoundary);
    run_commit_boundary();
    plan_done = 1'b1;
  end

  initial begin
    wait (plan == PlanPartnerReset);
    run_partner_reset();
    plan_done = 1'b1;
  end

  initial begin
    wait (plan == PlanAfeSkew);
    run_afe_skew();
    plan_done = 1'b1;
  end

  initial begin
    wait (plan == PlanAfeRecover);
    run_afe_recover();
    plan_done = 1'b1;
  end

  initial begin
    wait (plan == PlanRtb);
    run_rtb(variant == "rtb_refused");
    plan_done = 1'b1;
  end

  initial begin
    wait (plan == PlanCommitAbort);
    run_commit_abort(variant == "commit_marker_abort" ? CommitMarkerLoss :
                     variant == "commit_sum_abort" ? CommitSumLoss : CommitAfeReset,
                     variant == "commit_message_late" ? 3 : variant == "commit_message_early" ? 1 : -1);
    plan_done = 1'b1;
  end

  initial begin
    wait (plan == PlanCross);
    run_cross(variant == "cross_dec4");
    plan_done = 1'b1;
  end

  task automatic run_plan();
    if (have_case) plan = PlanCase;
    else if (variant == "") plan = PlanPhases;
    else if (variant == "skew_model_limit") begin
      plan_skews = '{SkewLimit, -SkewLimit};
      plan_sum_shifts = '{0, 0};
      plan = PlanPartner;
    end
    else if (variant == "skew_model_beyond") begin
      plan_skews = '{SkewLimit + 1, -SkewLimit - 1, 8, -8, 9, -9};
      plan_sum_shifts = '{0, 0, 0, 0, 0, 0};
      plan = PlanPartner;
    end
    else if (variant == "sum_model_limit") begin
      plan_skews = '{0, 0, 0, 0};
      plan_sum_shifts = '{-SumWindow, -4, 4, SumWindow};
      plan = PlanPartner;
    end
    else if (variant == "sum_model_beyond") begin
      plan_skews = '{0, 0};
      plan_sum_shifts = '{-SumWindow - 1, SumWindow + 1};
      plan = PlanPartner;
    end
    else if (variant == "skew_afe_p5" || variant == "skew_afe_m5") plan = PlanAfeSkew;
    else if (variant == "skew_afe_recover") plan = PlanAfeRecover;
    else if (variant == "missing_sum") plan = PlanMissingSum;
    else if (variant == "trigger_finish") plan = PlanTriggerFinish;
    else if (variant == "commit_boundary") plan = PlanCommitBoundary;
    else if (variant == "partner_reset") plan = PlanPartnerReset;
    else if (variant == "commit_afe_abort" || variant == "commit_marker_abort" ||
             variant == "commit_sum_abort" ||
             variant == "commit_message_late" || variant == "commit_message_early")
      plan = PlanCommitAbort;
    else if (variant == "cross_dec4" || variant == "cross_dec2") plan = PlanCross;
    else if (variant == "rtb_refused" || variant == "rtb_missing_sum") plan = PlanRtb;
    else $fatal(1, "unknown variant %s", variant);
    wait (plan_done);
  endtask
