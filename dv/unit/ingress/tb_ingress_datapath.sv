module tb_ingress_datapath;
  import rkb_pkg::*;

  localparam int ClkHalf = 1176;
  localparam int ClkPeriod = 2 * ClkHalf;
  localparam int FramePeriod = 10;
  localparam int Slots = ChPerAfeLane;
  localparam int ErrorMax = 65535;
  localparam int WatchdogCycles = 2000000;

  // clocks and resets
  logic clk = 1'b0;
  logic afe_clk = 1'b0;
  logic rst_n = 1'b1;
  logic afe_rst_n = 1'b1;

  always #(ClkHalf) clk = !clk;

  // afe period in ps, or a whole number of cycles drawn per edge when gap_max is set
  int afe_period = FramePeriod * ClkPeriod;
  int afe_gap_min = 0;
  int afe_gap_max = 0;

  initial begin
    int period;
    #(ClkHalf + ClkHalf / 2);
    forever begin
      period = afe_period;
      if (afe_gap_max != 0) period = $urandom_range(afe_gap_max, afe_gap_min) * ClkPeriod;
      afe_clk = 1'b1;
      #(period / 2);
      afe_clk = 1'b0;
      #(period - period / 2);
    end
  end

  // device under test
  logic                                          afe_valid = 1'b0;
  afe_frame_t                                    afe_data = '0;
  test_pattern_e                                 test_pattern = PatternOff;
  table_req_t                                    table_req = '0;
  table_rsp_t                                    table_rsp;
  logic                                          frame_entry;
  logic                                          frame_valid;
  frame_t                                        frame;
  logic                                          afe_in_reset;
  logic                                          rate_error;
  logic          [NumChannels-1:0][ElementW-1:0] element_map;
  logic          [NumAfeLanes-1:0][        15:0] pattern_errors;
  count_t                                        count;

  rkb_afe_ingress dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .afe_clk_i       (afe_clk),
      .afe_rst_ni      (afe_rst_n),
      .afe_valid_i     (afe_valid),
      .afe_data_i      (afe_data),
      .test_pattern_i  (test_pattern),
      .table_req_i     (table_req),
      .table_rsp_o     (table_rsp),
      .frame_entry_o   (frame_entry),
      .frame_valid_o   (frame_valid),
      .frame_o         (frame),
      .afe_in_reset_o  (afe_in_reset),
      .rate_error_o    (rate_error),
      .element_map_o   (element_map),
      .pattern_errors_o(pattern_errors),
      .count_o         (count)
  );

  int            errors = 0;

  // reference channel tables
  int            ref_offset              [NumChannels];
  int            ref_gain                [NumChannels];
  int            ref_map                 [NumChannels];

  // reference checker state
  bit            model_armed = 1'b0;
  test_pattern_e model_mode = PatternOff;
  adc_t          model_previous          [NumChannels];
  int            model_count             [NumAfeLanes];

  function automatic adc_t ramp_step(adc_t value);
    return adc_t'(int'(value) + 1);
  endfunction

  function automatic adc_t prbs_step(adc_t value);
    logic [13:0] v;
    v = value;
    return adc_t'({v[12:0], v[13] ^ v[12] ^ v[11] ^ v[1]});
  endfunction

  function automatic sample_t scale(adc_t sample, int offset, int gain);
    longint product;
    longint rounded;
    product = (longint'(sample) - longint'(offset)) * longint'(gain);
    rounded = (product + 8192) >>> 14;
    if (rounded > 32767) return 16'sd32767;
    if (rounded < -32768) return -16'sd32768;
    return sample_t'(rounded);
  endfunction

  // frames in flight
  typedef struct {
    afe_frame_t raw;
    longint     entry;
    longint     start;
  } open_t;

  afe_frame_t sent_queue              [$];
  afe_frame_t entered_queue           [$];
  longint     entry_queue             [$];
  longint     entries                 [$];
  open_t      open_frames             [$];
  longint     cycle = 0;
  longint     previous_entry = -1;
  int         frames_checked = 0;
  longint     last_checked_entry = -1;
  int         frames_cut = 0;
  int         slots_checked = 0;
  int         rate_errors_seen = 0;

  always @(posedge afe_clk) begin
    if (afe_valid) sent_queue.push_back(afe_data);
  end

  // a later entry in cycles E + 1 to E + 1 + j drops slot j of the frame entered in E
  function automatic bit slot_dropped(longint entry, int slot);
    foreach (entries[i]) begin
      if (entries[i] > entry && entries[i] <= entry + 1 + slot) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic check_slots(open_t record, int last);
    for (int j = 0; j <= last; j++) begin
      for (int k = 0; k < NumAfeLanes; k++) begin
        int      c;
        sample_t want;
        c = k * Slots + j;
        want = scale(record.raw[c], ref_offset[c], ref_gain[c]);
        if (frame[c] != want) begin
          $error(
              "cycle %0d slot %0d channel %0d: sample %0d offset %0d gain %0d gave %0d, expected %0d",
              cycle, j, c, record.raw[c], ref_offset[c], ref_gain[c], frame[c], want);
          errors++;
        end
      end
      slots_checked++;
    end
  endtask

  always @(posedge clk) begin
    afe_frame_t raw;
    bit         lane_error;
    bit         expect_error;
    open_t      still_open   [$];

    cycle <= cycle + 1;

    // frame-rate rule
    if (afe_in_reset) previous_entry = -1;
    `include "rkb_dv_rate_check.svh"

    if (frame_entry) begin
      if (sent_queue.size() == 0) $fatal(1, "entry without a frame");
      raw = sent_queue.pop_front();
      entered_queue.push_back(raw);
      entry_queue.push_back(cycle);
      entries.push_back(cycle);
      if (entries.size() > 16) void'(entries.pop_front());
      previous_entry = cycle;

      // counts settle within two cycles of an entry
      for (int k = 0; k < NumAfeLanes; k++) begin
        if (int'(pattern_errors[k]) != model_count[k]) begin
          $error("lane %0d pattern errors %0d, expected %0d", k, pattern_errors[k], model_count[k]);
          errors++;
        end
      end

      if (model_armed && (model_mode == PatternRamp || model_mode == PatternPrbs)) begin
        for (int k = 0; k < NumAfeLanes; k++) begin
          lane_error = 1'b0;
          for (int j = 0; j < ChPerAfeLane; j++) begin
            adc_t expected;
            expected = (model_mode == PatternRamp) ? ramp_step(model_previous[8*k+j]) :
                prbs_step(model_previous[8*k+j]);
            if (raw[8*k+j] != expected) lane_error = 1'b1;
          end
          if (lane_error && model_count[k] < ErrorMax) model_count[k]++;
        end
      end
      for (int c = 0; c < NumChannels; c++) model_previous[c] = raw[c];
      model_armed = 1'b1;
    end

    if (frame_valid) begin
      if (entered_queue.size() == 0) $fatal(1, "output without an entry");
      if (cycle != entry_queue[0] + IngressDepth) begin
        $error("output at cycle %0d for the entry in cycle %0d", cycle, entry_queue[0]);
        errors++;
      end
      open_frames.push_back('{raw: entered_queue.pop_front(), entry: entry_queue.pop_front(),
                            start: cycle});
    end

    // slot j of every lane is out from j cycles after frame_valid_o, earlier slots held
    still_open.delete();
    foreach (open_frames[i]) begin
      int slot;
      slot = int'(cycle - open_frames[i].start);
      if (slot_dropped(open_frames[i].entry, slot)) begin
        if (slot > 0) check_slots(open_frames[i], slot - 1);
        frames_cut++;
      end else if (slot == Slots - 1) begin
        check_slots(open_frames[i], slot);
        frames_checked++;
        last_checked_entry = open_frames[i].entry;
      end else begin
        check_slots(open_frames[i], slot);
        still_open.push_back(open_frames[i]);
      end
    end
    open_frames = still_open;
  end

  // table access as the register file does it, request held until ready
  task automatic table_access(table_e id, int index, bit write, logic [31:0] wdata,
                              output logic [31:0] rdata, output bit error);
    int waited;
    @(posedge clk);
    table_req <= '{valid: 1'b1, write: write, table_id: id, index: 12'(index), wdata: wdata};
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!table_rsp.ready && waited < 4);
    if (!table_rsp.ready || waited > 2) begin
      $error("table %0d index %0d answered after %0d cycles", id, index, waited);
      errors++;
    end
    rdata = table_rsp.rdata;
    error = table_rsp.error;
    table_req <= '0;
    @(posedge clk);
    if (table_rsp != '0) begin
      $error("table response not cleared");
      errors++;
    end
  endtask

  task automatic table_write(table_e id, int index, logic [31:0] wdata);
    logic [31:0] rdata;
    bit          error;
    table_access(id, index, 1'b1, wdata, rdata, error);
    if (error) begin
      $error("table %0d write %0d failed", id, index);
      errors++;
    end
  endtask

  task automatic table_expect(table_e id, int index, logic [31:0] expected);
    logic [31:0] rdata;
    bit          error;
    table_access(id, index, 1'b0, '0, rdata, error);
    if (error || rdata !== expected) begin
      $error("table %0d read %0d: %08x error %0b, expected %08x", id, index, rdata, error,
             expected);
      errors++;
    end
  endtask

  // frame sources
  typedef enum int {
    SourceRandom,
    SourceExtreme,
    SourceRamp,
    SourcePrbs,
    SourceConstant
  } source_e;

  source_e source = SourceRandom;
  adc_t    stream                [NumChannels];
  int      inject_rate = 0;

  function automatic afe_frame_t next_frame();
    afe_frame_t data;
    for (int c = 0; c < NumChannels; c++) begin
      case (source)
        SourceRandom: data[c] = adc_t'($urandom);
        SourceExtreme: data[c] = ($urandom_range(1) != 0) ? 14'sh1FFF : -14'sh2000;
        SourceRamp: begin
          stream[c] = ramp_step(stream[c]);
          data[c]   = stream[c];
        end
        SourcePrbs: begin
          stream[c] = prbs_step(stream[c]);
          data[c]   = stream[c];
        end
        default: data[c] = stream[c];
      endcase
    end
    if (inject_rate != 0 && $urandom_range(inject_rate - 1) == 0) begin
      int channel;
      channel = $urandom_range(NumChannels - 1);
      data[channel] = data[channel] ^ adc_t'(1 << $urandom_range(AdcW - 1));
    end
    return data;
  endfunction

  always @(negedge afe_clk) afe_data <= next_frame();

  task automatic frames(int count_frames);
    repeat (count_frames) @(posedge afe_clk);
  endtask

  task automatic set_mode(test_pattern_e mode);
    @(posedge frame_entry);
    repeat (4) @(posedge clk);
    test_pattern <= mode;
    model_mode  = mode;
    model_armed = 1'b0;
    for (int k = 0; k < NumAfeLanes; k++) model_count[k] = 0;
  endtask

  task automatic settle();
    frames(3);
    repeat (FramePeriod) @(posedge clk);
  endtask

  // watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

  initial begin
    logic [31:0] rdata;
    bit          error;
    int          total_errors;

    void'($urandom(32'h5eed_0002));
    for (int c = 0; c < NumChannels; c++) begin
      ref_offset[c] = 0;
      ref_gain[c] = 16384;
      ref_map[c] = c;
      stream[c] = adc_t'($urandom);
    end
    for (int k = 0; k < NumAfeLanes; k++) model_count[k] = 0;
    #1;
    rst_n = 1'b0;
    afe_rst_n = 1'b0;
    repeat (30) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge afe_clk);
    afe_rst_n <= 1'b1;
    repeat (3) @(posedge afe_clk);

    // reset values
    for (int c = 0; c < NumChannels; c++) begin
      if (element_map[c] != ElementW'(c)) begin
        $error("map reset value of channel %0d", c);
        errors++;
      end
    end
    table_expect(TableChannel, 5, 32'h4000_0000);
    table_expect(TableMap, 77, 32'd77);

    // unity tables, random and extreme samples
    afe_valid <= 1'b1;
    source = SourceRandom;
    frames(40);
    source = SourceExtreme;
    frames(20);

    // random tables, written between frames
    afe_valid <= 1'b0;
    settle();
    for (int c = 0; c < NumChannels; c++) begin
      int offset;
      int gain;
      offset = $urandom_range(16383) - 8192;
      case (c % 4)
        0: gain = $urandom_range(65535);
        1: gain = 65535;
        2: gain = $urandom_range(16384 + 2000, 16384 - 2000);
        default: gain = $urandom_range(3);
      endcase
      table_write(TableChannel, c, {16'(gain), 2'b11, 14'(offset)});
      ref_offset[c] = offset;
      ref_gain[c]   = gain;
    end
    afe_valid <= 1'b1;
    source = SourceRandom;
    frames(60);
    source = SourceExtreme;
    frames(40);
    for (int c = 0; c < NumChannels; c += 9) begin
      table_expect(TableChannel, c, {16'(ref_gain[c]), 2'b00, 14'(ref_offset[c])});
    end
    $display("offset and gain: %0d frames checked", frames_checked);

    // frames back to back at the shortest period, then drifting
    afe_period = MinFramePeriod * ClkPeriod;
    source = SourceRandom;
    frames(100);
    afe_period = MinFramePeriod * ClkPeriod + 881;
    frames(100);
    afe_period = MaxFramePeriod * ClkPeriod - 1;
    frames(100);
    afe_gap_min = MinFramePeriod;
    afe_gap_max = MaxFramePeriod;
    source = SourceExtreme;
    frames(200);
    if (rate_errors_seen != 0 || frames_cut != 0) begin
      $error("%0d frame-rate errors and %0d frames cut at legal periods", rate_errors_seen,
             frames_cut);
      errors++;
    end
    $display("periods 9 to 11 and drift: %0d frames checked", frames_checked);

    // frames closer than the frame period keep the slots scaled before the next entry
    afe_gap_min = 3;
    source = SourceRandom;
    frames(300);
    afe_gap_min = MinFramePeriod;
    frames(10);
    $display("frames 3 to 11 cycles apart: %0d frame-rate errors, %0d frames cut",
             rate_errors_seen, frames_cut);
    if (rate_errors_seen == 0 || frames_cut == 0) begin
      $error("no frame closer than the frame period");
      errors++;
    end

    // AFE reset from 1 to 9 cycles after an entry, while the slots run
    // Sampling stops at the entry so that every frame taken has entered before the reset.
    for (int offset = 1; offset <= Slots + 1; offset++) begin
      int     cut;
      longint target;
      cut = frames_cut;
      @(posedge frame_entry);
      afe_valid <= 1'b0;
      repeat (offset) @(posedge clk);
      #1;
      target = entries[$];
      afe_rst_n <= 1'b0;
      frames(3);
      afe_rst_n <= 1'b1;
      frames(6);
      if (last_checked_entry != target || frames_cut != cut || open_frames.size() != 0) begin
        $error("AFE reset %0d cycles after the entry in cycle %0d: last frame checked %0d", offset,
               target, last_checked_entry);
        errors++;
      end
      afe_valid <= 1'b1;
      frames(6);
    end
    afe_gap_min = 0;
    afe_gap_max = 0;
    afe_period  = FramePeriod * ClkPeriod;
    $display("AFE reset during the slots: %0d frames checked", frames_checked);

    // map table
    for (int c = 0; c < NumChannels; c++) begin
      ref_map[c] = $urandom_range(NumChannels - 1);
      table_write(TableMap, c, {25'h1FF_FFFF, 7'(ref_map[c])});
    end
    for (int c = 0; c < NumChannels; c++) begin
      if (element_map[c] != ElementW'(ref_map[c])) begin
        $error("map of channel %0d", c);
        errors++;
      end
    end
    table_expect(TableMap, 100, 32'(ref_map[100]));

    // other tables and indices beyond the table
    table_access(TableChannel, NumChannels, 1'b0, '0, rdata, error);
    if (!error || rdata != '0) begin
      $error("index past the table answered without error");
      errors++;
    end
    fork
      begin
        @(posedge clk);
        table_req <= '{valid: 1'b1, write: 1'b0, table_id: TableFir, index: 12'd1, wdata: '0};
        @(posedge clk);
        table_req <= '0;
      end
      begin
        repeat (4) begin
          @(posedge clk);
          if (table_rsp != '0) begin
            $error("answer to another unit's table");
            errors++;
          end
        end
      end
    join

    // one-cycle request
    @(posedge clk);
    table_req <= '{valid: 1'b1, write: 1'b0, table_id: TableMap, index: 12'd9, wdata: '0};
    @(posedge clk);
    table_req <= '0;
    @(posedge clk);
    if (!table_rsp.ready || table_rsp.rdata != 32'(ref_map[9])) begin
      $error("one-cycle request not answered");
      errors++;
    end
    @(posedge clk);
    if (table_rsp.ready) begin
      $error("one-cycle request answered twice");
      errors++;
    end

    // ramp with injected errors
    source = SourceRamp;
    set_mode(PatternRamp);
    frames(300);
    inject_rate = 4;
    frames(600);
    inject_rate = 0;
    frames(20);
    total_errors = 0;
    for (int k = 0; k < NumAfeLanes; k++) total_errors += model_count[k];
    $display("ramp: %0d lane errors counted", total_errors);
    if (total_errors == 0) begin
      $error("no ramp errors were injected");
      errors++;
    end

    // PRBS with injected errors, after a mode change that clears the counts
    source = SourcePrbs;
    set_mode(PatternPrbs);
    frames(2);
    for (int k = 0; k < NumAfeLanes; k++) begin
      if (pattern_errors[k] != '0) begin
        $error("counts not cleared by the mode change");
        errors++;
      end
    end
    frames(300);
    inject_rate = 3;
    frames(600);
    inject_rate = 0;
    frames(20);
    total_errors = 0;
    for (int k = 0; k < NumAfeLanes; k++) total_errors += model_count[k];
    $display("prbs: %0d lane errors counted", total_errors);
    if (total_errors == 0) begin
      $error("no PRBS errors were injected");
      errors++;
    end

    // checker off holds nothing
    set_mode(PatternOff);
    frames(20);

    // saturation: a constant stream fails the ramp in every lane and frame
    source = SourceConstant;
    set_mode(PatternRamp);
    frames(ErrorMax + 20);
    for (int k = 0; k < NumAfeLanes; k++) begin
      if (pattern_errors[k] != 16'hFFFF) begin
        $error("lane %0d count %0d did not saturate", k, pattern_errors[k]);
        errors++;
      end
    end
    set_mode(PatternOff);
    afe_valid <= 1'b0;
    settle();

    if (sent_queue.size() > 1 || entered_queue.size() != 0 || open_frames.size() != 0) begin
      $error("frames left in flight: %0d sent, %0d entered, %0d open", sent_queue.size(),
             entered_queue.size(), open_frames.size());
      errors++;
    end
    $display("%0d frames checked, %0d slot checks", frames_checked, slots_checked);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
