module tb_top_regs;

  localparam longint unsigned WatchdogCycles = 2000000;

  `include "rkb_dv_top_harness.svh"

  typedef struct {
    logic [ApbAddrW-1:0] addr;
    logic [31:0] value;
  } reg_value_t;

  typedef struct {
    logic [ApbAddrW-1:0] addr;
    logic [31:0] first;
    logic [31:0] second;
    logic [31:0] mask;
    logic [31:0] restore;
  } reg_field_t;

  localparam int unsigned NumCounters = 9;
  localparam logic [ApbAddrW-1:0] Counters[NumCounters] = '{
    RegFrameCount, RegDropCount, RegOverflowCount, RegRejectCount, RegMissedTrigCount,
    RegOutOfWindowCount, RegSaturationCount, RegAfeErrorCount, RegCascadeErrorCount
  };

  localparam longint unsigned RingBase = 64'h12_3450_0000;
  localparam int unsigned RingBytes = 32'h0001_0000;

  int unsigned errors = 0;
  reg_value_t reset_values[$];
  logic [31:0] fir_defaults[48];
  probe_setup_t setup;
  event_words_t small_event;
  window_fit_t fit;

  function automatic void fail(string message);
    errors++;
    dv_error(message);
  endfunction

  function automatic void build_reset_values();
    reset_values = '{
      '{RegId, BlockId}, '{RegVersion, BlockVersion}, '{RegCtrl, 0}, '{RegCmd, 0},
      '{RegStatus, 0}, '{RegFrameLen, 0}, '{RegFrameLenActive, 0},
      '{RegPrfPeriod, PrfPeriodReset}, '{RegTrLead, 0}, '{RegTrLag, 0}, '{RegTgcDelay, 0},
      '{RegStateLength, 1}, '{RegSoundScale, 32'(SoundScaleReset)}, '{RegLensDelay, 0},
      '{RegNcoIncrement, NcoIncrementReset}, '{RegGroupDelay2, 32'(GroupDelay2Reset)},
      '{RegGroupDelay4, 32'(GroupDelay4Reset)}, '{RegTestPattern, 0},
      '{RegGainMax, 32'(GainMaxReset)}, '{RegProbeEnd0X, 0}, '{RegProbeEnd0Z, 0},
      '{RegProbeEnd1X, 0}, '{RegProbeEnd1Z, 0}, '{RegRingBaseLo, 0}, '{RegRingBaseHi, 0},
      '{RegRingSize, 0}, '{RegRingWrite, 0}, '{RegRingRead, 0}, '{RegIntStatus, 0},
      '{RegIntEnable, 0}, '{RegSequence, 0}
    };
    for (int w = 0; w < 4; w++) reset_values.push_back('{RegDeadMask0 + 16'(4 * w), 0});
    foreach (Counters[k]) reset_values.push_back('{Counters[k], 0});
    for (int k = 0; k < NumAfeLanes; k++)
      reset_values.push_back('{RegPatternError0 + 16'(4 * k), 0});
  endfunction

  task automatic check_reset_values(string when);
    logic [31:0] data;
    foreach (reset_values[k]) begin
      u_fw.read_reg(reset_values[k].addr, data);
      if (data !== reset_values[k].value)
        fail($sformatf("%s: 0x%04h reads 0x%08h, reset value 0x%08h", when,
                       reset_values[k].addr, data, reset_values[k].value));
    end
  endtask

  // table reset values
  task automatic check_table_reset(string when, bit full);
    logic [31:0] data;
    int step;
    step = full ? 1 : 7;
    for (int e = 0; e < NumChannels; e += step)
    for (int w = 0; w < 3; w++) begin
      u_fw.read_reg(element_addr(e, w), data);
      if (data !== 0) fail($sformatf("%s: element %0d word %0d = 0x%08h", when, e, w, data));
    end
    for (int k = 0; k < NumWindows * WindowTaps; k += step) begin
      u_fw.read_reg(TableWindowBase + 16'(4 * k), data);
      if (data !== 0) fail($sformatf("%s: window word %0d = 0x%08h", when, k, data));
      u_fw.read_reg(TablePatternBase + 16'(4 * k), data);
      if (data !== 0) fail($sformatf("%s: pattern word %0d = 0x%08h", when, k, data));
    end
    for (int c = 0; c < NumChannels; c += step) begin
      u_fw.read_reg(TableChannelBase + 16'(4 * c), data);
      if (data !== 32'h4000_0000) fail($sformatf("%s: channel %0d = 0x%08h", when, c, data));
      u_fw.read_reg(TableMapBase + 16'(4 * c), data);
      if (data !== 32'(c)) fail($sformatf("%s: map %0d = 0x%08h", when, c, data));
    end
    for (int t = 0; t < 48; t++) begin
      u_fw.read_reg(TableFirBase + 16'(4 * t), data);
      if (data !== fir_defaults[t])
        fail($sformatf("%s: FIR word %0d = 0x%08h, default 0x%08h", when, t, data,
                       fir_defaults[t]));
    end
    for (int n = 0; n < NumEvents; n += full ? 1 : 17)
    for (int k = 0; k < EventWords; k++) begin
      u_fw.read_reg(event_addr(n, k), data);
      if (data !== 0) fail($sformatf("%s: shadow event %0d word %0d = 0x%08h", when, n, k, data));
      u_fw.read_reg(event_addr(n, k, 1'b1), data);
      if (data !== 0) fail($sformatf("%s: active event %0d word %0d = 0x%08h", when, n, k, data));
    end
  endtask

  task automatic check_read_only();
    logic [ApbAddrW-1:0] read_only[$];
    logic [31:0] old_value;
    logic [31:0] new_value;
    read_only = '{RegId, RegVersion, RegStatus, RegFrameLenActive, RegRingWrite, RegSequence};
    for (int k = 0; k < NumAfeLanes; k++) read_only.push_back(RegPatternError0 + 16'(4 * k));
    read_only.push_back(event_addr(0, 0, 1'b1));
    read_only.push_back(event_addr(255, 15, 1'b1));
    foreach (read_only[k]) begin
      u_fw.read_reg(read_only[k], old_value);
      u_fw.write_expect(read_only[k], ~old_value, 1'b1);
      u_fw.read_reg(read_only[k], new_value);
      if (new_value !== old_value) fail($sformatf("RO 0x%04h changed by a write", read_only[k]));
    end
  endtask

  task automatic check_unmapped();
    logic [ApbAddrW-1:0] unmapped[$];
    unmapped = '{16'h001C, 16'h00B4, 16'h00B8, 16'h00BC, 16'h0100, 16'h0400, 16'h07FC, 16'h18C0,
                 16'h18FC, 16'h1B00, 16'h1BFC, 16'h1E40, 16'h3FFC, 16'hC000, 16'hFFFC};
    foreach (unmapped[k]) begin
      u_fw.read_expect(unmapped[k], 0, 1'b1);
      u_fw.write_expect(unmapped[k], 32'hFFFF_FFFF, 1'b1);
    end
  endtask

  // writable fields and reserved bits
  task automatic check_fields();
    reg_field_t fields[$];
    fields = '{
      '{RegCtrl, 32'hFFFF_FFF2, 32'hFFFF_FFF5, 32'h0000_000F, 0},
      '{RegFrameLen, 32'hFFFF_FE0A, 32'hFFFF_FF00, 32'h0000_01FF, 0},
      '{RegPrfPeriod, 32'hA5A5_A5A5, 32'h5A5A_5A5A, 32'hFFFF_FFFF, PrfPeriodReset},
      '{RegTrLead, 32'hFFFF_FFEA, 32'h0000_0015, 32'h0000_003F, 0},
      '{RegTrLag, 32'hA5A5_A5A5, 32'h5A5A_5A5A, 32'h0000_FFFF, 0},
      '{RegTgcDelay, 32'hA5A5_A5A5, 32'h5A5A_5A5A, 32'h0000_FFFF, 0},
      '{RegStateLength, 32'hA5A5_A5A5, 32'h5A5A_5A5A, 32'h0000_00FF, 1},
      '{RegSoundScale, 32'hA5A5_A5A5, 32'h5A5A_5A5A, 32'h01FF_FFFF, 32'(SoundScaleReset)},
      '{RegLensDelay, 32'hA5A5_A5A5, 32'h5A5A_5A5A, 32'h0000_FFFF, 0},
      '{RegNcoIncrement, 32'hA5A5_A5A5, 32'h5A5A_5A5A, 32'hFFFF_FFFF, NcoIncrementReset},
      '{RegGroupDelay2, 32'hA5A5_A5A5, 32'h5A5A_5A5A, 32'h0000_0FFF, 32'(GroupDelay2Reset)},
      '{RegGroupDelay4, 32'hA5A5_A5A5, 32'h5A5A_5A5A, 32'h0000_0FFF, 32'(GroupDelay4Reset)},
      '{RegTestPattern, 32'hFFFF_FFF1, 32'hFFFF_FFF2, 32'h0000_0003, 0},
      '{RegGainMax, 32'hA5A5_A5A5, 32'h5A5A_5A5A, 32'h0000_FFFF, 32'(GainMaxReset)},
      '{RegProbeEnd0X, 32'hA5A5_A5A5, 32'h5A5A_5A5A, 32'hFFFF_FFFF, 0},
      '{RegProbeEnd0Z, 32'hA5A5_A5A5, 32'h5A5A_5A5A, 32'hFFFF_FFFF, 0},
      '{RegProbeEnd1X, 32'hA5A5_A5A5, 32'h5A5A_5A5A, 32'hFFFF_FFFF, 0},
      '{RegProbeEnd1Z, 32'hA5A5_A5A5, 32'h5A5A_5A5A, 32'hFFFF_FFFF, 0},
      '{RegDeadMask0, 32'hA5A5_A5A5, 32'h5A5A_5A5A, 32'hFFFF_FFFF, 0},
      '{RegDeadMask0 + 16'hC, 32'hA5A5_A5A5, 32'h5A5A_5A5A, 32'hFFFF_FFFF, 0},
      '{RegRingBaseLo, 32'hA5A5_A5A5, 32'h5A5A_5A5A, 32'hFFFF_F000, 0},
      '{RegRingBaseHi, 32'hA5A5_A5A5, 32'h5A5A_5A5A, 32'h0000_00FF, 0},
      '{RegRingSize, 32'hA5A5_A5A5, 32'h5A5A_5A5A, 32'hFFFF_F000, 0},
      '{RegRingRead, 32'hA5A5_A5A5, 32'h5A5A_5A5A, 32'hFFFF_FFC0, 0},
      '{RegIntEnable, 32'hA5A5_A5A5, 32'h5A5A_5A5A, 32'h0000_07FF, 0}
    };
    foreach (fields[k]) begin
      u_fw.write_reg(fields[k].addr, fields[k].first);
      u_fw.read_expect(fields[k].addr, fields[k].first & fields[k].mask);
      u_fw.write_reg(fields[k].addr, fields[k].second);
      u_fw.read_expect(fields[k].addr, fields[k].second & fields[k].mask);
      u_fw.write_reg(fields[k].addr, fields[k].restore);
    end

    // the strobes and protection bits are ignored
    u_fw.u_host.strobe = 4'h0;
    u_fw.u_host.protection = 3'b111;
    u_fw.write_reg(RegPrfPeriod, 32'h1234_5678);
    u_fw.u_host.strobe = 4'hF;
    u_fw.u_host.protection = 3'b000;
    u_fw.read_expect(RegPrfPeriod, 32'h1234_5678);
    u_fw.write_reg(RegPrfPeriod, PrfPeriodReset);

    // a write-only register reads zero
    u_fw.read_expect(RegCmd, 0);
  endtask

  task automatic check_counters();
    foreach (Counters[k]) begin
      u_fw.write_reg(Counters[k], 32'h8000_0001 + 32'(k));
      u_fw.read_expect(Counters[k], 32'h8000_0001 + 32'(k));
      u_fw.write_reg(Counters[k], 32'hFFFF_FFFF);
      u_fw.read_expect(Counters[k], 32'hFFFF_FFFF);
      u_fw.write_reg(Counters[k], 0);
      u_fw.read_expect(Counters[k], 0);
    end
  endtask

  // ARM with an empty active frame, then the W1C rules on ARM_REFUSED
  task automatic check_arm_refused();
    u_fw.write_reg(RegIntEnable, 32'(1) << IntArmRefused);
    if (irq !== 1'b0) fail("irq_o high before any interrupt");
    u_fw.write_reg(RegCmd, CmdArm);
    u_fw.read_expect(RegStatus, 0, 1'b0, 32'h1);
    u_fw.read_expect(RegIntStatus, 32'(1) << IntArmRefused);
    if (irq !== 1'b1) fail("irq_o low with ARM_REFUSED set and enabled");
    u_fw.write_reg(RegIntStatus, ~(32'(1) << IntArmRefused));
    u_fw.read_expect(RegIntStatus, 32'(1) << IntArmRefused);
    u_fw.write_reg(RegIntEnable, 0);
    repeat (2) @(posedge clk);
    if (irq !== 1'b0) fail("irq_o high with every source disabled");
    u_fw.write_reg(RegIntEnable, 32'(1) << IntArmRefused);
    u_fw.write_reg(RegIntStatus, 32'(1) << IntArmRefused);
    u_fw.read_expect(RegIntStatus, 0);
    repeat (2) @(posedge clk);
    if (irq !== 1'b0) fail("irq_o high after W1C");
    u_fw.write_reg(RegIntEnable, 0);
  endtask

  function automatic logic [31:0] table_value(int unsigned salt, int unsigned index);
    return $urandom(salt * 65537 + index);
  endfunction

  // every table except the event table, random words against their field masks
  function automatic void build_fir_defaults();
    int taps[$];
    fir_default_bank(2, taps);
    foreach (taps[t]) fir_defaults[t] = {16'd0, 16'(taps[t])};
    fir_default_bank(4, taps);
    foreach (taps[t]) fir_defaults[Fir2Taps+t] = {16'd0, 16'(taps[t])};
  endfunction

  task automatic check_tables();
    logic [31:0] value;
    for (int e = 0; e < NumChannels; e++)
    for (int w = 0; w < 3; w++) u_fw.write_reg(element_addr(e, w), table_value(1, 3 * e + w));
    for (int k = 0; k < NumWindows * WindowTaps; k++) begin
      u_fw.write_reg(TableWindowBase + 16'(4 * k), table_value(2, k) & 32'hFFFF_7FFF);
      u_fw.write_reg(TablePatternBase + 16'(4 * k), table_value(3, k));
    end
    for (int t = 0; t < 48; t++) u_fw.write_reg(TableFirBase + 16'(4 * t), table_value(4, t));
    for (int c = 0; c < NumChannels; c++) begin
      u_fw.write_reg(TableChannelBase + 16'(4 * c), table_value(5, c));
      u_fw.write_reg(TableMapBase + 16'(4 * c), table_value(6, c));
    end

    for (int e = 0; e < NumChannels; e++)
    for (int w = 0; w < 3; w++) u_fw.read_expect(element_addr(e, w), table_value(1, 3 * e + w));
    for (int k = 0; k < NumWindows * WindowTaps; k++) begin
      u_fw.read_expect(TableWindowBase + 16'(4 * k), table_value(2, k) & 32'h0000_7FFF);
      u_fw.read_expect(TablePatternBase + 16'(4 * k), table_value(3, k) & 32'h3);
    end
    for (int t = 0; t < 48; t++)
      u_fw.read_expect(TableFirBase + 16'(4 * t), table_value(4, t) & 32'hFFFF);
    for (int c = 0; c < NumChannels; c++) begin
      value = table_value(5, c);
      u_fw.read_expect(TableChannelBase + 16'(4 * c), value & 32'hFFFF_3FFF);
      u_fw.read_expect(TableMapBase + 16'(4 * c), table_value(6, c) & 32'h7F);
    end
  endtask

  function automatic logic [31:0] event_mask(int unsigned word);
    case (word)
      EvCtrl: return 32'h3FFF_FFFF;
      EvTiming: return 32'h0FFF_FFFF;
      EvAperture: return 32'h007F_7FFF;
      EvDirectivity: return 32'h0000_FFFF;
      EvAngle: return 32'h1FFF_FFFF;
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  // random entry whose control word passes the capacity check
  function automatic event_words_t random_event(int unsigned n);
    event_words_t words;
    for (int k = 0; k < EventWords; k++) words[k] = table_value(7 + k, n);
    words[EvCtrl][6:2] = 5'(1 + n % 8);
    words[EvCtrl][1:0] = 2'(n % 3);
    return words;
  endfunction

  // reserved bits are counted apart, so one storage rule shows as one error
  task automatic check_event_table();
    event_words_t words;
    logic [31:0] data;
    int unsigned reserved_kept;
    reserved_kept = 0;
    for (int n = 0; n < NumEvents; n++) u_fw.seq_event(n, random_event(n));
    for (int n = 0; n < NumEvents; n++) begin
      words = random_event(n);
      for (int k = 0; k < EventWords; k++) begin
        u_fw.read_reg(event_addr(n, k), data);
        if (((data ^ words[k]) & event_mask(k)) != 0)
          fail($sformatf("event %0d word %0d reads 0x%08h, written 0x%08h", n, k, data, words[k]));
        else if ((data & ~event_mask(k)) != 0) reserved_kept++;
      end
    end
    if (reserved_kept != 0)
      fail($sformatf("%0d shadow event words read back reserved bits that were written",
                     reserved_kept));
  endtask

  // lines, dec 4, 128 channels and whether the capacity check accepts them
  task automatic check_capacity();
    int unsigned rejects;
    logic [31:0] good;
    logic [31:0] ctrl;
    event_words_t words;
    int cases[10][4] = '{
      '{0, 0, 0, 0}, '{1, 0, 0, 1}, '{16, 0, 0, 1}, '{17, 0, 0, 0}, '{8, 0, 1, 1},
      '{9, 0, 1, 0}, '{16, 1, 1, 1}, '{17, 1, 0, 0}, '{16, 1, 0, 1}, '{31, 1, 1, 0}
    };
    rejects = 0;
    good = event_ctrl_word(0, 3, 1'b1, 1'b1);
    u_fw.write_reg(RegRejectCount, 0);
    words = random_event(200);
    foreach (cases[k]) begin
      u_fw.write_reg(event_addr(200, EvCtrl), good);
      ctrl = event_ctrl_word(1, cases[k][0], cases[k][1] != 0, cases[k][2] != 0, 2, 5);
      if (capacity_accepts(ctrl) != (cases[k][3] != 0))
        fail($sformatf("capacity rule of the testbench disagrees on case %0d", k));
      words[EvCtrl] = ctrl;
      u_fw.seq_event(200, words);
      if (cases[k][3] == 0) begin
        rejects++;
        u_fw.read_expect(event_addr(200, EvCtrl), good);
      end else begin
        u_fw.read_expect(event_addr(200, EvCtrl), ctrl);
      end
      u_fw.read_expect(RegRejectCount, rejects);
    end
  endtask

  // small focused event for the running checks
  task automatic load_geometry();
    focused_event_t ev;
    logic [1:0] states[$];
    setup = linear_hann_setup(0.3);
    u_fw.probe_load(setup);
    u_fw.window_load(setup, 0);
    states = '{rkb_pkg::PulsePositive, rkb_pkg::PulseNegative, rkb_pkg::PulseEnd};
    u_fw.pattern_load(0, states);
    u_fw.write_reg(RegStateLength, 4);
    u_fw.write_reg(RegProbeEnd0X, setup.elem_x[0]);
    u_fw.write_reg(RegProbeEnd1X, setup.elem_x[NumChannels-1]);
    for (int t = 0; t < 48; t++) u_fw.write_reg(TableFirBase + 16'(4 * t), fir_defaults[t]);
    for (int c = 0; c < NumChannels; c++) u_fw.write_reg(TableChannelBase + 16'(4 * c), 32'h4000_0000);
    ev = '{focus_x_mm: 0.0, focus_z_mm: 20.0, lines: 1, line_step_mm: 0.0, dec4: 1'b0,
           ch128: 1'b0, start_mm: 5.0, end_mm: 5.6, surface_mm: 0.0, fnum: 1.5,
           first_element: 0, last_element: 63, pattern: 0, window: 0, shift: 0, angle: 77,
           firings: 1, directivity_cos: 0.0};
    small_event = encode_focused(setup, ev, fit);
    u_fw.ring_setup(RingBase, RingBytes);
    u_ring.configure(RingBase, RingBytes);
  endtask

  task automatic wait_ring_write(int unsigned bytes, int unsigned max_polls);
    logic [31:0] ring_write;
    int unsigned polls;
    polls = 0;
    do begin
      repeat (50) @(posedge clk);
      u_fw.read_reg(RegRingWrite, ring_write);
      polls++;
    end while (ring_write != bytes && polls < max_polls);
    if (ring_write != bytes) fail($sformatf("RING_WRITE 0x%0h, expected 0x%0h", ring_write, bytes));
  endtask

  task automatic check_commit_and_arm();
    logic [31:0] status;
    longint unsigned done_edge;
    longint unsigned irq_cycle;
    event_words_t words;
    logic err;
    logic [31:0] unused_rdata;

    // commit while stopped: swap two cycles after the CMD write
    u_fw.seq_event(0, small_event);
    u_fw.write_reg(RegFrameLen, 1);
    u_fw.write_reg(RegIntEnable, 32'(1) << IntCommitDone);
    fork
      begin
        u_fw.u_host.apb_transfer(1'b1, RegCmd, CmdCommit, unused_rdata, err);
        done_edge = u_fw.u_host.last_done_edge;
      end
      begin
        irq_cycle = 0;
        while (irq_cycle == 0) begin
          @(posedge clk);
          if (irq === 1'b1) irq_cycle = cycle;
        end
      end
    join
    if (err) fail("COMMIT answered PSLVERR");
    $display("commit write done at edge %0d, irq_o first high in cycle %0d", done_edge, irq_cycle);
    if (irq_cycle < done_edge + CommitSwapCycles || irq_cycle > done_edge + CommitSwapCycles + 1)
      fail($sformatf("COMMIT_DONE seen in cycle %0d, swap due at edge %0d", irq_cycle,
                     done_edge + CommitSwapCycles));
    u_fw.read_reg(RegStatus, status);
    if (status[StatusCommitPending] || !status[StatusActiveBank] || status[StatusRunning])
      fail($sformatf("STATUS 0x%08h after the first commit", status));
    u_fw.read_expect(RegFrameLenActive, 1);
    u_fw.read_expect(RegFrameLen, 1);
    for (int n = 0; n < NumEvents; n += 51) begin
      words = n == 0 ? small_event : random_event(n);
      for (int k = 0; k < EventWords; k++) begin
        u_fw.read_expect(event_addr(n, k, 1'b1), words[k] & event_mask(k), 1'b0, event_mask(k));
        u_fw.read_expect(event_addr(n, k), 0);
      end
    end
    u_fw.write_reg(RegIntStatus, 32'(1) << IntCommitDone);
    u_fw.write_reg(RegIntEnable, 0);

    // running: RWL writes refused, RW writes accepted
    u_fw.trig_arm(int'(TrigSoftware));
    u_fw.read_expect(RegStatus, 1, 1'b0, 32'h1);
    u_fw.write_expect(RegCtrl, 0, 1'b1);
    u_fw.write_expect(RegTrLead, 3, 1'b1);
    u_fw.write_expect(RegStateLength, 9, 1'b1);
    u_fw.write_expect(RegDeadMask0, 1, 1'b1);
    u_fw.write_expect(element_addr(5, 0), 1, 1'b1);
    u_fw.write_expect(window_addr(1, 3), 1, 1'b1);
    u_fw.write_expect(TableMapBase, 1, 1'b1);
    u_fw.read_expect(RegStateLength, 4);
    u_fw.read_expect(element_addr(5, 0), setup.elem_x[5]);
    u_fw.write_reg(RegPrfPeriod, 50000);
    u_fw.write_reg(RegPrfPeriod, PrfPeriodReset);

    // commit while running waits for the frame boundary of the next firing
    u_fw.seq_event(0, small_event);
    u_fw.write_reg(RegFrameLen, 1);
    u_fw.seq_commit();
    u_fw.read_reg(RegStatus, status);
    $display("STATUS 0x%08h after a commit while running", status);
    if (status[1:0] != 2'b11) fail("commit while running is not pending");
    u_fw.write_expect(event_addr(3, 1), 5, 1'b1);
    u_fw.write_expect(RegFrameLen, 2, 1'b1);
    u_fw.read_expect(RegFrameLen, 1);

    u_latency.expect_firing(2, ev_first_sample(small_event), ev_count(small_event));
    u_ring.expect_record(0, 0, 0, 0, 0, 77, ev_count(small_event), ev_first_sample(small_event));
    repeat (3000) @(posedge clk);
    u_fw.soft_trigger(done_edge);
    u_fw.wait_commit();
    u_fw.read_expect(RegStatus, 32'h1, 1'b0, 32'h7);
    wait_ring_write(RecordAlignBytes * record_units(ev_count(small_event)), 400);
    void'(u_ring.check_until(RecordAlignBytes * record_units(ev_count(small_event))));
    u_fw.read_expect(RegFrameCount, 1);
    u_fw.read_expect(RegSequence, 1);
    u_fw.read_expect(RegMissedTrigCount, 0);
    u_fw.stop_and_wait();
  endtask

  // ARM and COMMIT in one write: the commit acts as while stopped
  task automatic check_arm_commit();
    logic [31:0] status;
    logic [31:0] unused_rdata;
    logic err;
    longint unsigned done_edge;
    longint unsigned irq_cycle;
    bit bank;
    u_fw.seq_event(0, small_event);
    u_fw.write_reg(RegFrameLen, 1);
    u_fw.read_reg(RegStatus, status);
    bank = status[StatusActiveBank];
    u_fw.write_reg(RegIntStatus, 32'(1) << IntCommitDone);
    u_fw.write_reg(RegIntEnable, 32'(1) << IntCommitDone);
    fork
      begin
        u_fw.u_host.apb_transfer(1'b1, RegCmd, CmdArm | CmdCommit, unused_rdata, err);
        done_edge = u_fw.u_host.last_done_edge;
      end
      begin
        irq_cycle = 0;
        while (irq_cycle == 0) begin
          @(posedge clk);
          if (irq === 1'b1) irq_cycle = cycle;
        end
      end
    join
    if (err) fail("ARM with COMMIT answered PSLVERR");
    if (irq_cycle < done_edge + CommitSwapCycles || irq_cycle > done_edge + CommitSwapCycles + 1)
      fail($sformatf("ARM with COMMIT: COMMIT_DONE seen in cycle %0d, swap due at edge %0d",
                     irq_cycle, done_edge + CommitSwapCycles));
    u_fw.read_reg(RegStatus, status);
    if (!status[StatusRunning] || status[StatusCommitPending] || status[StatusActiveBank] == bank)
      fail($sformatf("STATUS 0x%08h after ARM with COMMIT, active bank was %0d", status, bank));
    u_fw.write_reg(RegIntStatus, 32'(1) << IntCommitDone);
    u_fw.write_reg(RegIntEnable, 0);
    u_fw.stop_and_wait();
  endtask

  // FRAME_LEN above 256 and window weights above 32767 are stored at the limit
  task automatic check_limits();
    logic [31:0] frame_lengths[$];
    logic [31:0] weights[$];
    int unsigned window;
    int unsigned tap;
    frame_lengths = '{32'd257, 32'd300, 32'd511, 32'hFFFF_FFFF};
    weights = '{32'd32768, 32'd65535, 32'hFFFF_8000};

    u_fw.write_reg(RegFrameLen, 256);
    u_fw.read_expect(RegFrameLen, 256);
    foreach (frame_lengths[k]) begin
      u_fw.write_reg(RegFrameLen, 5);
      u_fw.write_reg(RegFrameLen, frame_lengths[k]);
      u_fw.read_expect(RegFrameLen, 256);
    end
    u_fw.seq_commit();
    u_fw.wait_commit();
    u_fw.read_expect(RegFrameLenActive, 256);
    u_fw.read_expect(RegFrameLen, 256);

    u_fw.write_reg(window_addr(2, 40), 32767);
    u_fw.read_expect(window_addr(2, 40), 32767);
    foreach (weights[k]) begin
      window = k % NumWindows;
      tap = (31 * k + 7) % WindowTaps;
      u_fw.write_reg(window_addr(window, tap), 100);
      u_fw.write_reg(window_addr(window, tap), weights[k]);
      u_fw.read_expect(window_addr(window, tap), 32767);
    end
  endtask

  // register reads take exactly one wait state with registered read data, writes none
  realtime last_core_edge = 0;
  int unsigned prdata_glitches = 0;
  always @(posedge clk) last_core_edge = $realtime;
  always @(prdata) if (rst_n && $realtime != last_core_edge) prdata_glitches++;

  task automatic check_register_timing();
    logic [31:0] data;
    logic [31:0] held;
    logic err;
    bit changed;
    int unsigned wrong_reads;
    int unsigned wrong_writes;
    wrong_reads = 0;
    wrong_writes = 0;
    foreach (reset_values[k]) begin
      u_fw.u_host.apb_read(reset_values[k].addr, data, err);
      if (u_fw.u_host.last_wait_cycles != RegReadWaitCycles) begin
        wrong_reads++;
        if (wrong_reads <= 3)
          fail($sformatf("read of 0x%04h took %0d wait states, specified %0d",
                         reset_values[k].addr, u_fw.u_host.last_wait_cycles, RegReadWaitCycles));
      end
    end
    for (int k = 0; k < 4; k++) begin
      u_fw.u_host.apb_write(RegPrfPeriod, 32'(1000 + k), err);
      if (u_fw.u_host.last_wait_cycles != 0) wrong_writes++;
    end
    u_fw.write_reg(RegPrfPeriod, PrfPeriodReset);
    if (wrong_writes != 0) fail($sformatf("%0d of 4 register writes took wait states", wrong_writes));
    if (wrong_reads != 0)
      fail($sformatf("%0d of %0d register reads without exactly one wait state", wrong_reads,
                     reset_values.size()));

    // a setup phase that starts between edges must not reach prdata_o before the next edge
    u_fw.read_reg(RegId, data);
    u_fw.u_host.read_between_edges(RegVersion, data, err, changed);
    if (changed || err || data !== BlockVersion ||
        u_fw.u_host.last_wait_cycles != RegReadWaitCycles)
      fail($sformatf("read set up between edges: prdata_o %s in the setup phase, 0x%08h PSLVERR %0b after %0d wait states",
                     changed ? "changed" : "held", data, err, u_fw.u_host.last_wait_cycles));

    // with no transfer under way, an address change between edges must not reach prdata_o
    u_fw.read_reg(RegId, data);
    @(negedge clk);
    held = prdata;
    u_fw.u_host.idle_address(RegVersion);
    #1ps;
    if (prdata !== held)
      fail($sformatf("prdata_o followed an idle address change between clock edges: 0x%08h to 0x%08h",
                     held, prdata));
    @(posedge clk);
    if (prdata_glitches != 0)
      fail($sformatf("prdata_o changed %0d times between clock edges", prdata_glitches));
  endtask

  // accesses around a core reset
  task automatic check_reset_access();
    logic [31:0] data;
    logic err;
    longint unsigned done_edge;

    // a transfer started in reset completes normally once the core is out of it: a read
    // takes its wait state in the first cycle out of reset
    u_fw.timing_check = 1'b0;
    fork
      begin
        u_clock.assert_reset();
        repeat (10) @(posedge clk);
        u_clock.release_reset();
      end
      begin
        @(posedge clk);
        u_fw.u_host.apb_transfer(1'b0, RegId, 0, data, err);
        done_edge = u_fw.u_host.last_done_edge;
      end
    join
    if (err || data !== BlockId || done_edge != u_clock.exit_cycle + 1 + RegReadWaitCycles)
      fail($sformatf("read across reset: data 0x%08h err %0b done at edge %0d, core out of reset in cycle %0d",
                     data, err, done_edge, u_clock.exit_cycle));

    // a fresh transfer whose setup phase is the first cycle out of reset
    u_clock.reset_core(10);
    u_fw.u_host.apb_transfer(1'b0, RegVersion, 0, data, err, u_clock.exit_cycle);
    done_edge = u_fw.u_host.last_done_edge;
    if (err || data !== BlockVersion || done_edge != u_clock.exit_cycle + 2 + RegReadWaitCycles)
      fail($sformatf("first read after reset: data 0x%08h err %0b done at edge %0d, setup in cycle %0d",
                     data, err, done_edge, u_clock.exit_cycle));
    u_fw.u_host.apb_transfer(1'b1, RegPrfPeriod, 777, data, err);
    u_fw.timing_check = 1'b1;
    if (err) fail("write right after reset answered PSLVERR");
    u_fw.read_expect(RegPrfPeriod, 777);
    u_fw.write_reg(RegPrfPeriod, PrfPeriodReset);
  endtask

  initial begin
    build_reset_values();
    build_fir_defaults();
    harness_start();
    entry_check = 1'b1;

    check_reset_values("after reset");
    check_register_timing();
    check_table_reset("after reset", 1'b1);
    check_read_only();
    check_unmapped();
    check_fields();
    check_counters();
    check_arm_refused();
    check_tables();
    check_event_table();
    check_capacity();
    load_geometry();
    check_commit_and_arm();
    check_arm_commit();
    check_limits();
    void'(u_latency.report());
    void'(u_ring.report());

    // core reset restores every register and table
    entry_check = 1'b0;
    u_fw.write_reg(RegFrameCount, 5);
    u_fw.write_reg(RegIntEnable, 3);
    u_clock.reset_core(20);
    $display("second core reset over in cycle %0d", u_clock.exit_cycle);
    repeat (3) @(posedge clk);
    check_reset_values("after the second reset");
    check_table_reset("after the second reset", 1'b0);
    check_reset_access();
    if (prdata_glitches != 0)
      fail($sformatf("prdata_o changed %0d times between clock edges", prdata_glitches));

    harness_finish();
  end

endmodule
