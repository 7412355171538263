`timescale 1ns / 1ps

module tb_tx_seq;
  import rkb_pkg::*;

  localparam real Pitch = 0.3;
  localparam real Sound = 1540.0;
  localparam int unsigned Watchdog = 400000;
  localparam longint GeoMax = (longint'(1) <<< (GeoW - 1)) - 1;
  localparam longint GeoMin = -(longint'(1) <<< (GeoW - 1));
  localparam int TxDelayMax = 65535;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.176 clk = ~clk;

  cfg_t                   cfg;
  table_req_t             table_req;
  table_rsp_t             table_rsp;
  geo_beat_t              geo;
  event_t                 next_event;
  logic                   prepare;
  logic                   prep_done;
  tx_ref_t                tx_ref;
  logic                   fire;
  logic                   first_pulse;
  logic                   tx_done;
  logic                   trig;
  logic [NumChannels-1:0] tx_pos;
  logic [NumChannels-1:0] tx_neg;
  logic                   tr;
  logic                   tgc_start;

  rkb_tx_seq dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .cfg_i        (cfg),
    .table_req_i  (table_req),
    .table_rsp_o  (table_rsp),
    .geo_i        (geo),
    .event_i      (next_event),
    .prepare_i    (prepare),
    .prep_done_o  (prep_done),
    .tx_ref_o     (tx_ref),
    .fire_i       (fire),
    .first_pulse_o(first_pulse),
    .tx_done_o    (tx_done),
    .trig_o       (trig),
    .tx_pos_o     (tx_pos),
    .tx_neg_o     (tx_neg),
    .tr_o         (tr),
    .tgc_start_o  (tgc_start)
  );

  int errors = 0;
  int near_half = 0;
  longint cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) $fatal(1, "watchdog expired");
  end

  // converted element geometry, kept by the testbench
  longint geo_x[NumChannels];
  longint geo_z[NumChannels];
  int     element_of[NumChannels];

  function automatic longint round_shift(longint value, int shift);
    return (value + (longint'(1) <<< (shift - 1))) >>> shift;
  endfunction

  // g(v), held in the signed GeoW-bit range
  function automatic longint convert(longint value_mm1024);
    longint converted;
    converted = round_shift(value_mm1024 * longint'(cfg.sound_scale), 18);
    if (converted > GeoMax) return GeoMax;
    if (converted < GeoMin) return GeoMin;
    return converted;
  endfunction

  // outermost word whose conversion is not held, on the upper or lower side
  function automatic longint edge_word(bit upper);
    longint word;
    word = upper ? (GeoMax <<< 18) / longint'(cfg.sound_scale)
                 : (GeoMin <<< 18) / longint'(cfg.sound_scale);
    if (upper) begin
      while (round_shift((word + 1) * longint'(cfg.sound_scale), 18) <= GeoMax) word++;
      while (round_shift(word * longint'(cfg.sound_scale), 18) > GeoMax) word--;
    end else begin
      while (round_shift((word - 1) * longint'(cfg.sound_scale), 18) >= GeoMin) word--;
      while (round_shift(word * longint'(cfg.sound_scale), 18) < GeoMin) word++;
    end
    return word;
  endfunction

  function automatic longint mm_to_reg(real mm);
    return longint'($floor(mm * 1024.0 + 0.5));
  endfunction

  task automatic table_write(table_e id, int index, logic [31:0] data);
    @(negedge clk);
    table_req.valid    = 1'b1;
    table_req.write    = 1'b1;
    table_req.table_id = id;
    table_req.index    = 12'(index);
    table_req.wdata    = data;
    do @(posedge clk); while (!table_rsp.ready);
    @(negedge clk);
    table_req = '0;
  endtask

  task automatic load_geometry(int dead_element, real shift_mm = 0.0);
    for (int channel = 0; channel < NumChannels; channel++) begin
      int element;
      real x_mm;
      element = NumChannels - 1 - channel;
      x_mm = (real'(element) - 63.5) * Pitch + shift_mm;
      element_of[channel] = element;
      geo_x[channel] = convert(mm_to_reg(x_mm));
      geo_z[channel] = 0;
      @(negedge clk);
      geo.valid    = 1'b1;
      geo.channel  = ChannelW'(channel);
      geo.element  = ElementW'(element);
      geo.x        = GeoW'(geo_x[channel]);
      geo.z        = GeoW'(geo_z[channel]);
      geo.normal_x = '0;
      geo.normal_z = 16'sd32767;
    end
    @(negedge clk);
    geo = '0;
    cfg.dead_mask = '0;
    if (dead_element >= 0) cfg.dead_mask[dead_element] = 1'b1;
  endtask

  // expected firing time of each channel, or -1
  int expected_delay[NumChannels];
  int expected_end_a;
  int expected_end_b;

  task automatic expect_delays(event_entry_t entry);
    real path[NumChannels];
    real reference;
    logic fires[NumChannels];
    logic any;
    real fx;
    real fz;
    real sx;
    real sz;
    fx = real'(convert(longint'(entry.tx_x))) / 4096.0;
    fz = real'(convert(longint'(entry.tx_z))) / 4096.0;
    sx = real'(entry.steer_sin) / 32768.0;
    sz = real'(entry.steer_cos) / 32768.0;
    any = 1'b0;
    reference = 0.0;
    for (int channel = 0; channel < NumChannels; channel++) begin
      real x;
      real z;
      x = real'(geo_x[channel]) / 4096.0;
      z = real'(geo_z[channel]) / 4096.0;
      fires[channel] = (element_of[channel] >= int'(entry.aperture_first))
                    && (element_of[channel] <= int'(entry.aperture_last))
                    && !cfg.dead_mask[element_of[channel]]
                    && (entry.ctrl.ch128 || channel < NumLanes);
      if (entry.ctrl.mode == ModePlane) path[channel] = x * sx + z * sz;
      else path[channel] = $sqrt((x - fx) ** 2 + (z - fz) ** 2);
      if (fires[channel]) begin
        if (!any) reference = path[channel];
        else if (entry.ctrl.mode == ModeFocused && path[channel] > reference) reference = path[channel];
        else if (entry.ctrl.mode != ModeFocused && path[channel] < reference) reference = path[channel];
        any = 1'b1;
      end
    end
    if (entry.ctrl.cascade_ref) reference = real'(convert(longint'($signed(entry.tx_ref)))) / 4096.0;
    // aperture ends in element order
    expected_end_a = -1;
    expected_end_b = -1;
    for (int channel = 0; channel < NumChannels; channel++) begin
      if (fires[channel]) begin
        if (expected_end_a < 0 || element_of[channel] < element_of[expected_end_a]) expected_end_a = channel;
        if (expected_end_b < 0 || element_of[channel] > element_of[expected_end_b]) expected_end_b = channel;
      end
    end
    for (int channel = 0; channel < NumChannels; channel++) begin
      real lead;
      real fraction;
      if (!fires[channel]) begin
        expected_delay[channel] = -1;
      end else begin
        lead = (entry.ctrl.mode == ModeFocused) ? 20.0 * (reference - path[channel])
                                                : 20.0 * (path[channel] - reference);
        expected_delay[channel] = int'($floor(lead + 0.5));
        fraction = lead - $floor(lead);
        if (expected_delay[channel] < 0) expected_delay[channel] = 0;
        else if (expected_delay[channel] > TxDelayMax) expected_delay[channel] = TxDelayMax;
        else if (expected_delay[channel] > 0 && fraction > 0.49 && fraction < 0.51)
          expected_delay[channel] = -2 - int'($floor(lead));
      end
    end
  endtask

  // pulser recorder
  longint fire_cycle;
  longint first_rise[NumChannels];
  longint trig_cycle;
  longint tr_rise;
  longint tr_fall;
  longint tgc_cycle;
  int     states_seen[$];

  always @(posedge clk) begin
    for (int channel = 0; channel < NumChannels; channel++) begin
      if ((tx_pos[channel] || tx_neg[channel]) && first_rise[channel] < 0) first_rise[channel] <= cycle;
    end
    if (rst_n && tx_pos[0] && tx_neg[0]) begin
      $error("both drives high");
      errors++;
    end
    if (trig && trig_cycle < 0) trig_cycle <= cycle;
    if (tr && tr_rise < 0) tr_rise <= cycle;
    if (!tr && tr_rise >= 0 && tr_fall < 0) tr_fall <= cycle;
    if (tgc_start && tgc_cycle < 0) tgc_cycle <= cycle;
  end

  task automatic run_event(event_entry_t entry, int check_channel);
    logic [1:0] trace[$];
    int wait_cycles;
    expect_delays(entry);
    wait_cycles = 12000;
    for (int channel = 0; channel < NumChannels; channel++) begin
      if (expected_delay[channel] + 1000 > wait_cycles) wait_cycles = expected_delay[channel] + 1000;
    end
    @(negedge clk);
    next_event = '0;
    next_event.entry = entry;
    prepare = 1'b1;
    @(negedge clk);
    prepare = 1'b0;
    while (!prep_done) @(negedge clk);
    if (expected_end_a >= 0 && (longint'(tx_ref.end_a_x) != geo_x[expected_end_a]
                             || longint'(tx_ref.end_a_z) != geo_z[expected_end_a]
                             || longint'(tx_ref.end_b_x) != geo_x[expected_end_b]
                             || longint'(tx_ref.end_b_z) != geo_z[expected_end_b])) begin
      $error("aperture ends (%0d, %0d) and (%0d, %0d), expected channels %0d and %0d",
             tx_ref.end_a_x, tx_ref.end_a_z, tx_ref.end_b_x, tx_ref.end_b_z,
             expected_end_a, expected_end_b);
      errors++;
    end
    if (longint'(tx_ref.focus_x) != convert(longint'(entry.tx_x))
        || longint'(tx_ref.focus_z) != convert(longint'(entry.tx_z))) begin
      $error("focus (%0d, %0d) handed on, expected g(TX_X) = %0d and g(TX_Z) = %0d", tx_ref.focus_x,
             tx_ref.focus_z, convert(longint'(entry.tx_x)), convert(longint'(entry.tx_z)));
      errors++;
    end
    if (entry.ctrl.cascade_ref && longint'(tx_ref.ref_distance) != convert(longint'($signed(entry.tx_ref)))) begin
      $error("reference %0d handed on, expected g(TX_REF) = %0d", tx_ref.ref_distance,
             convert(longint'($signed(entry.tx_ref))));
      errors++;
    end
    for (int channel = 0; channel < NumChannels; channel++) first_rise[channel] = -1;
    trig_cycle = -1;
    tr_rise = -1;
    tr_fall = -1;
    tgc_cycle = -1;
    fire = 1'b1;
    fire_cycle = cycle;
    @(negedge clk);
    fire = 1'b0;
    for (int wait_cycle = 0; wait_cycle < wait_cycles; wait_cycle++) begin
      @(negedge clk);
      if (check_channel >= 0 && (trace.size() > 0 || tx_pos[check_channel] || tx_neg[check_channel])) begin
        trace.push_back({tx_neg[check_channel], tx_pos[check_channel]});
      end
    end

    // first pulse and firing times
    if (trig_cycle - fire_cycle != TrigToFirstPulse) begin
      $error("first pulse %0d cycles after fire, expected %0d", trig_cycle - fire_cycle, TrigToFirstPulse);
      errors++;
    end
    for (int channel = 0; channel < NumChannels; channel++) begin
      longint seen;
      seen = (first_rise[channel] < 0) ? -1 : first_rise[channel] - trig_cycle;
      if (expected_delay[channel] <= -2) begin
        near_half++;
        if (seen != -2 - expected_delay[channel] && seen != -1 - expected_delay[channel]) begin
          $error("channel %0d fired at %0d, expected %0d or one more", channel, seen, -2 - expected_delay[channel]);
          errors++;
        end
      end else if (seen != expected_delay[channel]) begin
        $error("channel %0d fired at %0d, expected %0d", channel, seen, expected_delay[channel]);
        errors++;
      end
    end

    // T/R and TGC
    if (tr_rise != trig_cycle - longint'(cfg.tr_lead)) begin
      $error("T/R rose at %0d, first pulse at %0d, lead %0d", tr_rise, trig_cycle, cfg.tr_lead);
      errors++;
    end
    if (tgc_cycle != trig_cycle + longint'(cfg.tgc_delay)) begin
      $error("TGC start at %0d, expected %0d", tgc_cycle, trig_cycle + longint'(cfg.tgc_delay));
      errors++;
    end

    // pattern playback on one channel
    if (check_channel >= 0) begin
      logic [1:0] expected[$];
      int latest;
      int latest_late;
      expected = '{2'b01, 2'b01, 2'b01, 2'b10, 2'b10, 2'b10, 2'b01, 2'b01, 2'b01, 2'b00, 2'b00, 2'b00, 2'b00};
      for (int index = 0; index < expected.size(); index++) begin
        if (trace[index] != expected[index]) begin
          $error("pattern step %0d: saw %b expected %b", index, trace[index], expected[index]);
          errors++;
        end
      end

      // a time near a rounding boundary may end the firing one cycle later
      latest = -1;
      latest_late = -1;
      for (int channel = 0; channel < NumChannels; channel++) begin
        if (expected_delay[channel] <= -2) begin
          if (-2 - expected_delay[channel] > latest) latest = -2 - expected_delay[channel];
          if (-1 - expected_delay[channel] > latest_late) latest_late = -1 - expected_delay[channel];
        end else begin
          if (expected_delay[channel] > latest) latest = expected_delay[channel];
          if (expected_delay[channel] > latest_late) latest_late = expected_delay[channel];
        end
      end
      if (tr_fall < trig_cycle + longint'(latest) + 9 + longint'(cfg.tr_lag)
          || tr_fall > trig_cycle + longint'(latest_late) + 9 + longint'(cfg.tr_lag)) begin
        $error("T/R fell at %0d, expected %0d to %0d", tr_fall - trig_cycle,
               latest + 9 + int'(cfg.tr_lag), latest_late + 9 + int'(cfg.tr_lag));
        errors++;
      end
    end
  endtask

  event_entry_t entry;
  int           cascade_events = 0;
  int           held_events = 0;

  // plane wave on one half of a 256-element probe centred at x = 0, fired from
  // the reference of the whole probe, which is below zero at either steering
  task automatic cascade_plane(real angle_deg);
    real whole_min;
    entry = '0;
    entry.ctrl.mode = ModePlane;
    entry.ctrl.lines = 5'd1;
    entry.ctrl.dec4 = 1'b1;
    entry.ctrl.ch128 = 1'b1;
    entry.ctrl.pattern = 2'd1;
    entry.ctrl.cascade_ref = 1'b1;
    entry.steer_sin = 16'(int'($floor(32768.0 * $sin(angle_deg * 3.14159265358979 / 180.0) + 0.5)));
    entry.steer_cos = 16'(int'($floor(32768.0 * $cos(angle_deg * 3.14159265358979 / 180.0) + 0.5)));
    whole_min = -127.5 * Pitch * real'(entry.steer_sin) / 32768.0;
    if (whole_min > 0.0) whole_min = -whole_min;
    entry.tx_ref = 32'(mm_to_reg(whole_min));
    entry.aperture_first = 7'd0;
    entry.aperture_last = 7'd127;
    if ($signed(entry.tx_ref) >= 0) begin
      $error("TX_REF %0d is not below zero", entry.tx_ref);
      errors++;
    end
    run_event(entry, -1);
    cascade_events++;
  endtask

  initial begin
    cfg = '0;
    cfg.sound_scale = SoundScaleReset;
    cfg.state_length = 8'd3;
    cfg.tr_lead = 6'd20;
    cfg.tr_lag = 16'd15;
    cfg.tgc_delay = 16'd100;
    table_req = '0;
    geo = '0;
    next_event = '0;
    prepare = 1'b0;
    fire = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    // pattern 1: + + - then end, at 3 cycles per state
    table_write(TablePattern, 64 + 0, 32'd1);
    table_write(TablePattern, 64 + 1, 32'd2);
    table_write(TablePattern, 64 + 2, 32'd1);
    table_write(TablePattern, 64 + 3, 32'd3);
    load_geometry(-1);

    // focused at (0, 40) mm, full aperture
    entry = '0;
    entry.ctrl.mode = ModeFocused;
    entry.ctrl.lines = 5'd1;
    entry.ctrl.dec4 = 1'b1;
    entry.ctrl.ch128 = 1'b1;
    entry.ctrl.pattern = 2'd1;
    entry.tx_x = 32'(mm_to_reg(0.0));
    entry.tx_z = 32'(mm_to_reg(40.0));
    entry.aperture_first = 7'd0;
    entry.aperture_last = 7'd127;
    run_event(entry, 64);

    // focused off axis with a narrow aperture and a dead element
    load_geometry(70);
    entry.tx_x = 32'(mm_to_reg(5.25));
    entry.tx_z = 32'(mm_to_reg(25.0));
    entry.aperture_first = 7'd40;
    entry.aperture_last = 7'd100;
    run_event(entry, -1);

    // plane wave steered by 10 degrees, 64 channels
    entry.ctrl.mode = ModePlane;
    entry.ctrl.ch128 = 1'b0;
    entry.steer_sin = 16'(int'($floor(32768.0 * $sin(10.0 * 3.14159265358979 / 180.0) + 0.5)));
    entry.steer_cos = 16'(int'($floor(32768.0 * $cos(10.0 * 3.14159265358979 / 180.0) + 0.5)));
    entry.aperture_first = 7'd0;
    entry.aperture_last = 7'd127;
    run_event(entry, -1);

    // diverging from a virtual source behind the array
    entry.ctrl.mode = ModeDiverging;
    entry.ctrl.ch128 = 1'b1;
    entry.tx_x = 32'(mm_to_reg(3.0));
    entry.tx_z = 32'(mm_to_reg(-20.0));
    run_event(entry, -1);

    // cascaded plane waves at -10 and +10 degrees on both halves
    load_geometry(-1, 64.0 * Pitch);
    cascade_plane(-10.0);
    cascade_plane(10.0);
    load_geometry(-1, -64.0 * Pitch);
    cascade_plane(-10.0);
    cascade_plane(10.0);

    // a reference inside the chip's own range, so the elements below it fire at zero
    load_geometry(-1);
    entry.tx_ref = 32'(mm_to_reg(-1.5));
    run_event(entry, -1);
    cascade_events++;

    // diverging with a reference below zero, which delays every element alike
    entry.ctrl.mode = ModeDiverging;
    entry.tx_x = 32'(mm_to_reg(3.0));
    entry.tx_z = 32'(mm_to_reg(-20.0));
    entry.tx_ref = 32'(mm_to_reg(-0.75));
    run_event(entry, -1);
    cascade_events++;

    // words beyond the conversion range on either side, held at its limits
    load_geometry(-1);
    entry = '0;
    entry.ctrl.mode = ModeFocused;
    entry.ctrl.lines = 5'd1;
    entry.ctrl.dec4 = 1'b1;
    entry.ctrl.ch128 = 1'b1;
    entry.ctrl.pattern = 2'd1;
    entry.aperture_first = 7'd0;
    entry.aperture_last = 7'd127;
    entry.tx_x = 32'(mm_to_reg(600.0));
    entry.tx_z = 32'(mm_to_reg(40.0));
    run_event(entry, 64);
    held_events++;
    entry.tx_x = 32'h7FFF_FFFF;
    run_event(entry, -1);
    held_events++;
    entry.tx_x = 32'h8000_0000;
    entry.tx_z = 32'(mm_to_reg(700.0));
    run_event(entry, -1);
    held_events++;

    // last word inside and first word beyond each limit
    entry.tx_x = 32'(edge_word(1'b1));
    entry.tx_z = 32'(edge_word(1'b1) + 1);
    run_event(entry, -1);
    held_events++;
    entry.tx_x = 32'(edge_word(1'b0) - 1);
    entry.tx_z = 32'(edge_word(1'b0));
    run_event(entry, -1);
    held_events++;

    // virtual source beyond both lower limits
    entry.ctrl.mode = ModeDiverging;
    entry.tx_x = 32'(mm_to_reg(-600.0));
    entry.tx_z = 32'(mm_to_reg(-600.0));
    run_event(entry, -1);
    held_events++;

    // references beyond the upper limit, which leaves part of the aperture at zero,
    // and beyond the lower limit, which leaves all of it there
    entry.ctrl.mode = ModeFocused;
    entry.ctrl.cascade_ref = 1'b1;
    entry.tx_x = 32'(mm_to_reg(600.0));
    entry.tx_z = 32'(mm_to_reg(40.0));
    entry.tx_ref = 32'(mm_to_reg(600.0));
    run_event(entry, -1);
    held_events++;
    entry.tx_x = 32'(mm_to_reg(0.0));
    entry.tx_ref = 32'(mm_to_reg(-600.0));
    run_event(entry, -1);
    held_events++;

    // plane wave from a reference beyond the lower limit, every firing time at 65535
    entry.ctrl.mode = ModePlane;
    entry.steer_sin = 16'(int'($floor(32768.0 * $sin(10.0 * 3.14159265358979 / 180.0) + 0.5)));
    entry.steer_cos = 16'(int'($floor(32768.0 * $cos(10.0 * 3.14159265358979 / 180.0) + 0.5)));
    entry.tx_ref = 32'(mm_to_reg(-700.0));
    run_event(entry, 64);
    held_events++;
    for (int channel = 0; channel < NumChannels; channel++) begin
      if (expected_delay[channel] != TxDelayMax) begin
        $error("channel %0d expected at %0d, the case needs every firing time at %0d", channel,
               expected_delay[channel], TxDelayMax);
        errors++;
      end
    end

    $display("firing times checked, %0d near a rounding boundary, %0d cascaded events, %0d held words",
             near_half, cascade_events, held_events);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
