module tb_iq_demod;
  import rkb_pkg::*;

  localparam int ClkHalf = 1176;
  localparam int MaxFrames = 1024;
  localparam int FirWords = Fir2Taps + Fir4Taps;
  localparam int Latency = DemodDepth;
  localparam int WatchdogCycles = 400000;
  localparam int MixerDelay = 5;
  localparam real Pi = 3.14159265358979323846;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #(ClkHalf) clk = !clk;

  // device under test
  logic                        frame_valid = 1'b0;
  frame_t                      frame_data = '0;
  rx_tag_t                     tag = '0;
  logic       [      NcoW-1:0] nco_increment = '0;
  table_req_t                  table_req = '0;
  table_rsp_t                  table_rsp;
  logic                        iq_valid;
  iq_frame_t                   iq;
  logic       [SampleIdxW-1:0] iq_index;

  rkb_iq_demod dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .frame_valid_i  (frame_valid),
      .frame_i        (frame_data),
      .tag_i          (tag),
      .nco_increment_i(nco_increment),
      .table_req_i    (table_req),
      .table_rsp_o    (table_rsp),
      .iq_valid_o     (iq_valid),
      .iq_o           (iq),
      .iq_index_o     (iq_index)
  );

  int     errors = 0;
  longint cycle = -1;

  always @(posedge clk) cycle <= cycle + 1;

  // reference trigonometric table, round half away from zero
  int cos_ref[RotTableSize];
  int sin_ref[RotTableSize];

  function automatic int round_away(real value);
    if (value >= 0.0) return int'($floor(value + 0.5));
    return -int'($floor(-value + 0.5));
  endfunction

  function automatic longint rnd(longint value, int bits);
    return (value + (longint'(1) <<< (bits - 1))) >>> bits;
  endfunction

  function automatic int sat16(longint value);
    if (value > 32767) return 32767;
    if (value < -32768) return -32768;
    return int'(value);
  endfunction

  // reference model state of the current receive event
  int     coef            [   FirWords];
  int     model_dec;
  longint model_increment;
  int     mixed_i         [NumChannels] [MaxFrames];
  int     mixed_q         [NumChannels] [MaxFrames];

  typedef struct {
    longint    cycle;
    int        index;
    iq_frame_t data;
  } expect_t;

  expect_t expected            [$];
  int      outputs_checked = 0;
  int      saturated = 0;

  // model of one frame n of the event, and of the IQ sample it completes
  task automatic model_frame(int n, frame_t samples, bit done, int index, longint at_cycle);
    longint    phase;
    int        k;
    iq_frame_t result;
    phase = (longint'(n) * model_increment) & 64'hFFFF_FFFF;
    k = int'(rnd(phase, NcoW - RotIdxW) & (RotTableSize - 1));
    for (int c = 0; c < NumChannels; c++) begin
      mixed_i[c][n] = sat16(rnd(longint'(samples[c]) * cos_ref[k], 15));
      mixed_q[c][n] = sat16(rnd(-longint'(samples[c]) * sin_ref[k], 15));
    end
    if (!done) return;
    for (int c = 0; c < NumChannels; c++) begin
      longint sum_i;
      longint sum_q;
      int     base;
      int     taps;
      int     y_i;
      int     y_q;
      sum_i = 0;
      sum_q = 0;
      base  = (model_dec == 4) ? Fir2Taps : 0;
      taps  = 8 * model_dec;
      for (int t = 0; t < taps; t++) begin
        int m;
        m = n - t;
        if (m >= 0) begin
          sum_i += longint'(coef[base+t]) * mixed_i[c][m];
          sum_q += longint'(coef[base+t]) * mixed_q[c][m];
        end
      end
      y_i = sat16(rnd(sum_i, 15));
      y_q = sat16(rnd(sum_q, 15));
      if (y_i != int'(rnd(sum_i, 15)) || y_q != int'(rnd(sum_q, 15))) saturated++;
      result[c].i = 16'(y_i);
      result[c].q = 16'(y_q);
    end
    expected.push_back('{cycle: at_cycle + Latency, index: index, data: result});
  endtask

  // output monitor
  iq_frame_t                  held_data;
  logic      [SampleIdxW-1:0] held_index;
  bit                         held = 1'b0;
  bit                         unchecked = 1'b0;
  int                         outputs_unchecked = 0;

  always @(posedge clk) begin
    expect_t e;
    if (iq_valid && unchecked) begin
      outputs_unchecked++;
      held_data = iq;
      held_index = iq_index;
      held = 1'b1;
    end else if (iq_valid) begin
      if (expected.size() == 0) begin
        $error("unexpected output at cycle %0d", cycle);
        errors++;
      end else begin
        e = expected.pop_front();
        if (cycle != e.cycle) begin
          $error("output at cycle %0d, expected %0d", cycle, e.cycle);
          errors++;
        end
        if (iq_index != SampleIdxW'(e.index)) begin
          $error("index %0d, expected %0d", iq_index, e.index);
          errors++;
        end
        for (int c = 0; c < NumChannels; c++) begin
          if (iq[c] != e.data[c]) begin
            $error("sample %0d channel %0d: %0d %0d, expected %0d %0d", e.index, c,
                   $signed(iq[c].i), $signed(iq[c].q), $signed(e.data[c].i), $signed(e.data[c].q));
            errors++;
            break;
          end
        end
        outputs_checked++;
      end
      held_data = iq;
      held_index = iq_index;
      held = 1'b1;
    end else if (held && (iq != held_data || iq_index != held_index)) begin
      $error("output changed between valid cycles at cycle %0d", cycle);
      errors++;
    end
  end

  // every table answer follows a request seen one cycle before
  logic request_seen_q = 1'b0;

  always @(posedge clk) begin
    if (rst_n && table_rsp.ready && !request_seen_q) begin
      $error("FIR table answered without a request at cycle %0d", cycle);
      errors++;
    end
    request_seen_q <= rst_n && table_req.valid;
  end

  // table access, request held until ready
  task automatic table_access(int index, bit write, logic [31:0] wdata, output logic [31:0] rdata,
                              output bit error);
    int waited;
    table_req <= '{
        valid: 1'b1,
        write: write,
        table_id: TableFir,
        index: 12'(index),
        wdata: wdata
    };
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!table_rsp.ready && waited < 4);
    if (!table_rsp.ready || waited > 2) begin
      $error("FIR table word %0d answered after %0d cycles", index, waited);
      errors++;
    end
    rdata = table_rsp.rdata;
    error = table_rsp.error;
    table_req <= '0;
    @(posedge clk);
  endtask

  task automatic write_coef(int index, int value);
    logic [31:0] rdata;
    bit          error;
    table_access(index, 1'b1, {16'hFFFF, 16'(value)}, rdata, error);
    if (error) begin
      $error("FIR write %0d failed", index);
      errors++;
    end
    coef[index] = value;
  endtask

  // one frame on the input, spaced by gap cycles from the previous one
  int frame_gap_min = MinFramePeriod;
  int frame_gap_max = MaxFramePeriod;

  typedef enum int {
    InputRandom,
    InputExtreme,
    InputTone,
    InputFullScale
  } input_e;

  input_e input_kind = InputRandom;

  function automatic frame_t make_frame(int n);
    frame_t data;
    for (int c = 0; c < NumChannels; c++) begin
      case (input_kind)
        InputExtreme: data[c] = ($urandom_range(1) != 0) ? 16'sh7FFF : 16'sh8000;
        InputTone: begin
          real angle;
          angle = 2.0 * 3.14159265358979 * (real'(n) * real'(model_increment) / 4294967296.0
                + real'(c) / 16.0);
          data[c] = sample_t'(round_away(30000.0 * $cos(angle)));
        end
        InputFullScale: begin
          real angle;
          angle = 2.0 * Pi * (real'(n) * real'(model_increment) / 4294967296.0 + real'(c) / 128.0);
          data[c] = sample_t'(round_away(32767.0 * $cos(angle)));
        end
        default: data[c] = sample_t'($urandom);
      endcase
    end
    return data;
  endfunction

  // mixer outputs against float64 trigonometry
  typedef struct {
    longint start;
    longint phase;
    frame_t data;
  } mixer_frame_t;

  bit           mixer_watch = 1'b0;
  mixer_frame_t mixer_frames            [          $];
  int           mixer_checked = 0;
  int           mixer_failures = 0;
  real          mixer_worst_error = 0.0;
  real          mixer_worst_ratio = 0.0;
  iq_t          mixer_out               [NumAfeLanes];

  for (genvar k = 0; k < NumAfeLanes; k++) begin : gen_mixer_probe
    assign mixer_out[k] = dut.gen_lane[k].u_lane.mixed_q;
  end

  always @(posedge clk) begin
    int     slot;
    frame_t data;
    if (mixer_frames.size() != 0) begin
      slot = int'(cycle - mixer_frames[0].start) - MixerDelay;
      data = mixer_frames[0].data;
      if (slot >= 0) begin
        for (int k = 0; k < NumAfeLanes; k++) begin
          int      channel;
          sample_t sample;
          iq_t     mixed;
          int      out_i;
          int      out_q;
          real     x;
          real     angle;
          real     bound;
          real     error_i;
          real     error_q;
          real     error;
          channel = k * ChPerAfeLane + slot;
          sample = data[channel];
          mixed = mixer_out[k];
          out_i = int'(mixed.i);
          out_q = int'(mixed.q);
          x = real'(sample);
          angle = 2.0 * Pi * real'(mixer_frames[0].phase) / 4294967296.0;
          // index off by up to half of a 4096 step (pi / 4096 rad) plus 2 LSB of scale and rounding
          bound = ((x < 0.0) ? -x : x) * Pi / 4096.0 + 2.0;
          error_i = real'(out_i) - x * $cos(angle);
          error_q = real'(out_q) + x * $sin(angle);
          if (error_i < 0.0) error_i = -error_i;
          if (error_q < 0.0) error_q = -error_q;
          error = (error_q > error_i) ? error_q : error_i;
          if (error > mixer_worst_error) mixer_worst_error = error;
          if (error / bound > mixer_worst_ratio) mixer_worst_ratio = error / bound;
          if (error > bound) begin
            if (mixer_failures < 5) begin
              $display("mixer channel %0d phase %08x: %0d %0d for x %0d, error %f over bound %f",
                       channel, mixer_frames[0].phase, out_i, out_q, sample, error, bound);
            end
            mixer_failures++;
          end
          mixer_checked++;
        end
        if (slot == ChPerAfeLane - 1) void'(mixer_frames.pop_front());
      end
    end
  end

  // the ingress puts slot j of every lane out j cycles after frame_valid and holds it
  // until slot j of the next frame
  frame_t slot_data;
  longint slot_start = -MaxFrames;

  always @(posedge clk) begin
    longint slot;
    slot = cycle - slot_start;
    if (slot >= 1 && slot < ChPerAfeLane) begin
      for (int k = 0; k < NumAfeLanes; k++) begin
        frame_data[k*ChPerAfeLane+int'(slot)] <= slot_data[k*ChPerAfeLane+int'(slot)];
      end
    end
  end

  task automatic send_frame(bit sample0, bit dec4, bit done, int index, frame_t data);
    repeat ($urandom_range(frame_gap_max, frame_gap_min) - 1) @(posedge clk);
    frame_valid <= 1'b1;
    for (int k = 0; k < NumAfeLanes; k++) begin
      frame_data[k*ChPerAfeLane] <= data[k*ChPerAfeLane];
    end
    slot_data  = data;
    slot_start = cycle;
    tag <= '{sample0: sample0, dec4: dec4, iq_done: done, iq_index: SampleIdxW'(index)};
    @(posedge clk);
    frame_valid <= 1'b0;
    tag <= '0;
  endtask

  // idle frames outside a receive event, no tag bits
  task automatic idle_frames(int count);
    for (int i = 0; i < count; i++) send_frame(1'b0, 1'b0, 1'b0, 0, make_frame(i));
  endtask

  // one receive event from sample 0
  task automatic run_event(int dec, longint increment, int frames, int first_index);
    model_dec = dec;
    model_increment = increment;
    nco_increment <= NcoW'(increment);
    idle_frames(2);
    for (int n = 0; n < frames; n++) begin
      frame_t data;
      bit     done;
      int     index;
      data  = make_frame(n);
      done  = (n % dec) == dec - 1;
      index = first_index + n / dec;
      send_frame(n == 0, dec == 4, done, index, data);
      if (mixer_watch) begin
        mixer_frames.push_back('{start: slot_start,
                               phase: (longint'(n) * increment) & 64'hFFFF_FFFF, data: data});
      end
      model_frame(n, data, done, index, cycle);
    end
    idle_frames(3);
  endtask

  // watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

  initial begin
    logic [31:0] rdata;
    logic [31:0] first_read;
    bit error;
    int total;
    longint increments[] = '{505290270, 0, 32'h8000_0000, 32'h1234_5679, 32'hF000_0001, 1010580540};
    real tone_mhz[] = '{1.0, 5.0, 15.0};

    void'($urandom(32'h5eed_0003));
    for (int k = 0; k < RotTableSize; k++) begin
      cos_ref[k] = round_away(32767.0 * $cos(2.0 * Pi * k / real'(RotTableSize)));
      sin_ref[k] = round_away(32767.0 * $sin(2.0 * Pi * k / real'(RotTableSize)));
    end
    for (int k = 0; k < RotTableSize / 4; k++) begin
      if (cos_ref[k] != int'(rkb_tables_pkg::RotCosQuarter[k])
          || sin_ref[k] != int'(rkb_tables_pkg::RotSinQuarter[k])) begin
        $error("quarter-wave table entry %0d", k);
        errors++;
      end
    end
    #1;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // a read in the first cycle out of reset completes normally
    table_access(Fir2Taps / 2, 1'b0, '0, first_read, error);
    if (error) begin
      $error("first read after reset answered an error");
      errors++;
    end
    repeat (2) @(posedge clk);

    // default banks are symmetric low-pass filters of unity DC gain
    for (int t = 0; t < FirWords; t++) begin
      table_access(t, 1'b0, '0, rdata, error);
      if (error || rdata[31:16] != '0) begin
        $error("FIR word %0d read %08x", t, rdata);
        errors++;
      end
      coef[t] = int'($signed(rdata[15:0]));
    end
    if (first_read != {16'h0, 16'(coef[Fir2Taps/2])}) begin
      $error("first read after reset gave %08x, later %04x", first_read, coef[Fir2Taps/2]);
      errors++;
    end
    for (int dec = 2; dec <= 4; dec += 2) begin
      int base;
      int taps;
      base  = (dec == 4) ? Fir2Taps : 0;
      taps  = 8 * dec;
      total = 0;
      for (int t = 0; t < taps; t++) begin
        total += coef[base+t];
        if (coef[base+t] != coef[base+taps-1-t]) begin
          $error("default dec %0d bank not symmetric at tap %0d", dec, t);
          errors++;
        end
      end
      if (total != 32768) begin
        $error("default dec %0d bank sums to %0d", dec, total);
        errors++;
      end
    end
    table_access(FirWords, 1'b0, '0, rdata, error);
    if (!error) begin
      $error("word past the FIR table answered without error");
      errors++;
    end

    // full-scale tone at the NCO frequency, every mixer output against float64
    if ($test$plusargs("mixer_tone")) begin
      input_kind  = InputFullScale;
      mixer_watch = 1'b1;
      $display("mixer bound |x| pi / 4096 + 2 LSB");
      foreach (tone_mhz[i]) begin
        longint increment;
        increment = longint'($floor(4294967296.0 * tone_mhz[i] / 42.5 + 0.5));
        mixer_worst_error = 0.0;
        mixer_worst_ratio = 0.0;
        run_event(2, increment, 400, 0);
        repeat (MixerDelay + ChPerAfeLane) @(posedge clk);
        $display("mixer %0.0f MHz (NCO_INC %0d): worst error %0.3f LSB, %0.3f of the bound",
                 tone_mhz[i], increment, mixer_worst_error, mixer_worst_ratio);
      end
      mixer_watch = 1'b0;
      if (mixer_failures != 0) begin
        $error("%0d mixer outputs outside the bound", mixer_failures);
        errors++;
      end
      if (mixer_checked != 3 * 400 * NumChannels) begin
        $error("%0d mixer outputs checked", mixer_checked);
        errors++;
      end
      if (expected.size() != 0) begin
        $error("%0d outputs missing", expected.size());
        errors++;
      end
      $display("%0d mixer outputs and %0d IQ frames checked", mixer_checked, outputs_checked);
      if (errors != 0) $fatal(1, "%0d errors", errors);
      $display("TEST PASSED");
      $finish;
    end

    // default filters, tone at the centre frequency and random data
    input_kind = InputTone;
    run_event(2, 505290270, 120, 0);
    run_event(4, 505290270, 200, 7);
    input_kind = InputRandom;
    run_event(2, 505290270, 80, 100);
    run_event(4, 505290270, 120, 3);
    $display("default banks: %0d IQ frames checked", outputs_checked);

    // random banks, several centre frequencies, both decimations
    foreach (increments[i]) begin
      for (int t = 0; t < FirWords; t++) write_coef(t, $urandom_range(65535) - 32768);
      input_kind = (i == 2) ? InputExtreme : InputRandom;
      run_event(2, increments[i], 64 + 2 * i, 10 * i);
      run_event(4, increments[i], 96 + 4 * i, 20 * i);
    end
    $display("random banks: %0d IQ frames checked, %0d saturated samples", outputs_checked,
             saturated);

    // tightest frame spacing with small taps, then a restart mid-event
    frame_gap_max = MinFramePeriod;
    for (int t = 0; t < FirWords; t++) write_coef(t, $urandom_range(4095) - 2048);
    run_event(4, 32'h2345_6789, 130, 0);
    run_event(2, 32'h0765_4321, 33, 0);
    frame_gap_max = MaxFramePeriod;
    run_event(2, 32'h0765_4321, 70, 5);
    idle_frames(4);
    repeat (30) @(posedge clk);

    // frames closer than the frame period mixed with spaced ones, in an event and
    // between events
    // Their outputs are garbage and not checked, and the next event must be exact.
    unchecked = 1'b1;
    frame_gap_min = 2;
    frame_gap_max = MaxFramePeriod;
    for (int n = 0; n < 48; n++) begin
      send_frame(n == 0, 1'b1, (n % 4) == 3, n / 4, make_frame(n));
    end
    idle_frames(12);
    frame_gap_min = MinFramePeriod;
    frame_gap_max = MaxFramePeriod;
    idle_frames(2);
    repeat (30) @(posedge clk);
    unchecked = 1'b0;
    $display("frames too close: %0d outputs not checked", outputs_unchecked);
    if (outputs_unchecked == 0) begin
      $error("no output seen from frames too close together");
      errors++;
    end
    run_event(4, 32'h2345_6789, 64, 9);
    run_event(2, 505290270, 40, 2);
    idle_frames(4);
    repeat (30) @(posedge clk);

    // core reset while the slots of a frame run, then an exact event
    for (int offset = 1; offset <= ChPerAfeLane + 2; offset += 3) begin
      unchecked = 1'b1;
      fork
        run_event(4, 32'h2345_6789, 60, 0);
      join_none
      repeat (30 * (offset + 4)) @(posedge clk);
      @(posedge frame_valid);
      repeat (offset) @(posedge clk);
      rst_n <= 1'b0;
      held = 1'b0;
      disable fork;
      frame_valid <= 1'b0;
      tag <= '0;
      repeat (3) @(posedge clk);
      rst_n <= 1'b1;
      @(posedge clk);
      expected.delete();
      unchecked = 1'b0;
      for (int t = 0; t < FirWords; t++) write_coef(t, $urandom_range(4095) - 2048);
      run_event(2, 32'h0765_4321, 40, 1);
      idle_frames(4);
      repeat (30) @(posedge clk);
    end
    $display("core resets during the slots: %0d IQ frames checked", outputs_checked);

    if (expected.size() != 0) begin
      $error("%0d outputs missing", expected.size());
      errors++;
    end
    if (saturated == 0) begin
      $error("no saturated output was exercised");
      errors++;
    end
    $display("%0d IQ frames checked", outputs_checked);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
