`timescale 1ns / 1ps

module tb_delay_gen;
  import rkb_pkg::*;

  localparam int DefaultLayouts = 2000;
  localparam int EventsPerLayout = 2;
  localparam longint CycleLimit = 64'd400_000_000;
  localparam real Pi = 3.14159265358979323846;
  localparam int NumElements = 128;
  localparam real ErrorLimit = 1.0;
  localparam real RoundingApartLimit = 0.1;  // percent of words
  localparam real EitherWayWindow = 1.0 / 128.0;
  localparam int unsigned LaneGroups = 8;
  localparam int PrepBudget = 1000;  // cycles from prepare_i

  // clock, reset, watchdog
  logic   clk_i = 1'b0;
  logic   rst_ni = 1'b0;
  longint cycle = 0;

  always #1 clk_i = ~clk_i;

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > CycleLimit) begin
      $fatal(1, "watchdog: no completion after %0d cycles", cycle);
    end
  end

  // design under test
  cfg_t cfg;
  table_req_t table_req;
  table_rsp_t table_rsp;
  logic [NumChannels-1:0][ElementW-1:0] element_map;
  logic load_start;
  logic load_done;
  geo_beat_t geo;
  event_t next_event;
  logic prepare;
  logic prep_done;
  tx_ref_t tx_ref;
  logic fire;
  logic signed [TcW-1:0] tc;
  logic tc_valid;
  slot_t slot;
  delay_vec_t delay;
  lane_tag_t tag;
  lane_tag_t [LaneGroups-1:0] tag_copy;

  rkb_delay_gen #(
      .SliceGroups(LaneGroups)
  ) dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg),
      .table_req_i  (table_req),
      .table_rsp_o  (table_rsp),
      .element_map_i(element_map),
      .load_start_i (load_start),
      .load_done_o  (load_done),
      .geo_o        (geo),
      .event_i      (next_event),
      .prepare_i    (prepare),
      .prep_done_o  (prep_done),
      .tx_ref_i     (tx_ref),
      .fire_i       (fire),
      .tc_i         (tc),
      .tc_valid_i   (tc_valid),
      .slot_i       (slot),
      .delay_o      (delay),
      .tag_o        (tag),
      .tag_copy_o   (tag_copy)
  );

  // random helpers
  function automatic real urand(real lo, real hi);
    return lo + (hi - lo) * (real'($urandom) / 4294967296.0);
  endfunction

  function automatic int irand(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic int q15(real value);
    int v;
    v = $rtoi(value * 32767.0 + (value >= 0.0 ? 0.5 : -0.5));
    if (v > 32767) v = 32767;
    if (v < -32767) v = -32767;
    return v;
  endfunction

  function automatic int mm_word(real mm);
    return $rtoi(mm * 1024.0 + (mm >= 0.0 ? 0.5 : -0.5));
  endfunction

  // specification rules
  function automatic longint rnd(longint value, int shift);
    return (value + (longint'(1) <<< (shift - 1))) >>> shift;
  endfunction

  function automatic longint geo_convert(longint value);
    return rnd(value * longint'(cfg.sound_scale), 18);
  endfunction

  function automatic longint sat_geo(longint value);
    if (value > 33554431) return 33554431;
    if (value < -33554432) return -33554432;
    return value;
  endfunction

  // range of the delay geometry, interface specification, Two-way delay
  localparam real OriginHigh = 16384.0 - 2.0 ** -12;
  localparam real DirectionHigh = 2.0 - 2.0 ** -30;
  localparam real PointHigh = 16384.0 - 2.0 ** -17;
  localparam real PathHigh = 32768.0 - 2.0 ** -18;
  localparam real OffsetHigh = 8192.0 - 2.0 ** -17;
  localparam real SlopeHigh = 512.0;
  localparam real DelayHigh = 2097151.0;
  localparam int IndexHigh = 32767;

  function automatic real clamp(real value, real low, real high);
    if (value > high) return high;
    if (value < low) return low;
    return value;
  endfunction

  // probe and event state seen by the reference
  int elem_x_word[NumElements];
  int elem_z_word[NumElements];
  int elem_n_word[NumElements];
  int map[NumChannels];
  real elem_x[NumElements];
  real elem_z[NumElements];

  int ev_mode;
  int ev_lines;
  int ev_dec;
  bit ev_ch128;
  real ev_r0;
  real ev_ox[MaxLines];
  real ev_oz[MaxLines];
  real ev_ux[MaxLines];
  real ev_uz[MaxLines];
  real ev_fx;
  real ev_fz;
  real ev_nx;
  real ev_nz;
  real ev_ref;
  real ev_ax;
  real ev_az;
  real ev_bx;
  real ev_bz;
  bit ev_zone_ok[MaxLines];
  real ev_zone_lo[MaxLines];
  real ev_zone_hi[MaxLines];
  real ev_lens;
  int ev_tc;
  int ev_group;

  // the distance from the focus is taken from the held point, its sign from the point itself
  function automatic real outside_dtx(int line, real range, bit hold);
    real px;
    real pz;
    real dx;
    real dz;
    real distance;
    px = ev_ox[line] + range * ev_ux[line];
    pz = ev_oz[line] + range * ev_uz[line];
    dx = px - ev_fx;
    dz = pz - ev_fz;
    if (hold) begin
      dx = clamp(px, -16384.0, PointHigh) - ev_fx;
      dz = clamp(pz, -16384.0, PointHigh) - ev_fz;
    end
    distance = $sqrt(dx * dx + dz * dz);
    dx = px - ev_fx;
    dz = pz - ev_fz;
    if (dx * ev_ux[line] + dz * ev_uz[line] < 0.0) return ev_ref - distance;
    return ev_ref + distance;
  endfunction

  function automatic real ref_dtx(int line, real range);
    real px;
    real pz;
    real dx;
    real dz;
    real lo;
    real hi;
    px = ev_ox[line] + range * ev_ux[line];
    pz = ev_oz[line] + range * ev_uz[line];
    case (ev_mode)
      1: return px * ev_nx + pz * ev_nz - ev_ref;
      2: begin
        dx = clamp(px, -16384.0, PointHigh) - ev_fx;
        dz = clamp(pz, -16384.0, PointHigh) - ev_fz;
        return $sqrt(dx * dx + dz * dz) - ev_ref;
      end
      default: begin
        if (ev_zone_ok[line] && range >= ev_zone_lo[line] && range <= ev_zone_hi[line]) begin
          lo = outside_dtx(line, ev_zone_lo[line], 1'b0);
          hi = outside_dtx(line, ev_zone_hi[line], 1'b0);
          // a steeper zone rises at the limit from the end nearer r_0
          if (hi - lo > SlopeHigh * (ev_zone_hi[line] - ev_zone_lo[line])) begin
            if (ev_zone_hi[line] + ev_zone_lo[line] >= 2.0 * ev_r0) begin
              return lo + (range - ev_zone_lo[line]) * SlopeHigh;
            end
            return hi + (range - ev_zone_hi[line]) * SlopeHigh;
          end
          return lo + (range - ev_zone_lo[line]) * (hi - lo)
               / (ev_zone_hi[line] - ev_zone_lo[line]);
        end
        return outside_dtx(line, range, 1'b1);
      end
    endcase
  endfunction

  function automatic int dtx_rule(int line, int depth);
    real range;
    range = ev_r0 + real'(depth) * real'(ev_dec) / 4.0;
    if (ev_mode == 1) return 0;
    if (ev_mode == 2) return 1;
    if (ev_zone_ok[line] && range >= ev_zone_lo[line] && range <= ev_zone_hi[line]) return 3;
    return 2;
  endfunction

  function automatic real ref_delay64(int line, int channel, int depth);
    real range;
    real px;
    real pz;
    real dx;
    real dz;
    real path;
    real tau;
    int  e;
    range = ev_r0 + real'(depth) * real'(ev_dec) / 4.0;
    px = ev_ox[line] + range * ev_ux[line];
    pz = ev_oz[line] + range * ev_uz[line];
    e = map[channel];
    dx = clamp(px - elem_x[e], -OffsetHigh, OffsetHigh);
    dz = clamp(pz - elem_z[e], -OffsetHigh, OffsetHigh);
    path = clamp(ref_dtx(line, range) + 2.0 * ev_lens, -32768.0, PathHigh)
         + $sqrt(dx * dx + dz * dz);
    tau = path * 2.0 / real'(ev_dec) - real'(ev_tc) / (10.0 * real'(ev_dec));
    return clamp(64.0 * tau, -DelayHigh - 1.0, DelayHigh);
  endfunction

  // table access, held until answered
  task automatic table_access(input bit write, input int index, input logic [31:0] wdata,
                              output logic [31:0] rdata, output bit error);
    int waited;
    @(negedge clk_i);
    table_req.valid = 1'b1;
    table_req.write = write;
    table_req.table_id = TableElement;
    table_req.index = 12'(index);
    table_req.wdata = wdata;
    waited = 0;
    do begin
      @(posedge clk_i);
      #0.1;
      waited++;
      if (waited > 8) $fatal(1, "element table did not answer within 8 cycles");
    end while (!table_rsp.ready);
    rdata = table_rsp.rdata;
    error = table_rsp.error;
    @(negedge clk_i);
    table_req = '0;
  endtask

  // responses of other tables stay zero
  always @(negedge clk_i) begin
    if (rst_ni && table_req.valid && table_req.table_id != TableElement && table_rsp != '0) begin
      $fatal(1, "element table answered a request for table %0d", table_req.table_id);
    end
  end

  int table_checks = 0;

  task automatic table_check(input int index, input logic [31:0] expected);
    logic [31:0] rdata;
    bit error;
    table_access(1'b0, index, '0, rdata, error);
    if (error || rdata !== expected) begin
      $fatal(1, "table word %0d read %h error %0d, expected %h", index, rdata, error, expected);
    end
    table_checks++;
  endtask

  // probe layouts
  task automatic make_layout(input int kind);
    real pitch;
    real radius;
    real angle;
    real x;
    real z;
    pitch  = (kind == 2) ? urand(0.1, 0.25) : urand(0.1, 0.5);
    radius = urand(15.0, 80.0);
    for (int e = 0; e < NumElements; e++) begin
      if (kind == 1) begin
        angle = (real'(e) - 63.5) * pitch / radius;
        x = radius * $sin(angle);
        z = radius * ($cos(angle) - 1.0);
        elem_n_word[e] = (q15($cos(angle)) << 16) | (q15($sin(angle)) & 32'hFFFF);
      end else begin
        x = (real'(e) - 63.5) * pitch;
        z = 0.0;
        elem_n_word[e] = 32767 << 16;
      end
      elem_x_word[e] = mm_word(x + urand(-0.005, 0.005));
      elem_z_word[e] = mm_word(z + urand(-0.005, 0.005));
    end
    draw_map();
  endtask

  task automatic write_layout();
    logic [31:0] rdata;
    bit error;
    for (int e = 0; e < NumElements; e++) begin
      table_access(1'b1, 4 * e, elem_x_word[e], rdata, error);
      table_access(1'b1, 4 * e + 1, elem_z_word[e], rdata, error);
      table_access(1'b1, 4 * e + 2, elem_n_word[e], rdata, error);
      if (e % 37 == 0) table_access(1'b1, 4 * e + 3, 32'hDEAD_BEEF, rdata, error);
    end
    table_check(4 * 17, elem_x_word[17]);
    table_check(4 * 90 + 1, elem_z_word[90]);
    table_check(4 * 127 + 2, elem_n_word[127]);
    table_check(4 * 37 + 3, 32'h0);
  endtask

  // geometry load and beat check
  int beat_count;
  int beats_checked = 0;

  always @(negedge clk_i) begin
    longint x;
    longint z;
    int e;
    if (rst_ni && geo.valid) begin
      e = map[geo.channel];
      x = sat_geo(geo_convert(longint'(elem_x_word[e])));
      z = sat_geo(geo_convert(longint'(elem_z_word[e])));
      if (geo.channel != ChannelW'(beat_count) || geo.element != ElementW'(e)
          || longint'(geo.x) != x || longint'(geo.z) != z
          || geo.normal_x != 16'(elem_n_word[e]) || geo.normal_z != 16'(elem_n_word[e] >>> 16)) begin
        $fatal(1, "beat %0d: channel %0d element %0d x %0d z %0d, expected element %0d x %0d z %0d",
               beat_count, geo.channel, geo.element, geo.x, geo.z, e, x, z);
      end
      beat_count++;
      beats_checked++;
    end
  end

  bit load_seen;

  always @(posedge clk_i) begin
    if (load_start) load_seen <= 1'b0;
    else if (load_done) load_seen <= 1'b1;
  end

  // a table read in the middle of the load takes the RAM from the loader
  task automatic load_layout();
    int waited;
    int probe;
    beat_count = 0;
    probe = irand(0, NumElements - 1);
    @(negedge clk_i);
    load_start = 1'b1;
    @(negedge clk_i);
    load_start = 1'b0;
    waited = 0;
    while (!load_seen) begin
      if (waited == 100) table_check(4 * probe, elem_x_word[probe]);
      @(negedge clk_i);
      waited++;
      if (waited > 2000) $fatal(1, "geometry load did not finish");
    end
    if (beat_count != NumChannels) $fatal(1, "load gave %0d beats", beat_count);
    for (int e = 0; e < NumElements; e++) begin
      elem_x[e] = real'(sat_geo(geo_convert(longint'(elem_x_word[e])))) / 4096.0;
      elem_z[e] = real'(sat_geo(geo_convert(longint'(elem_z_word[e])))) / 4096.0;
    end
  endtask

  // output check
  typedef struct {
    longint launch;
    int depth;
    int sample;
  } slot_rec_t;

  slot_rec_t slot_queue[$];
  real worst_error = 0.0;
  longint words_checked = 0;
  longint words_rounded_apart = 0;
  real worst_apart_distance = 0.0;
  longint delay_held_words = 0;
  longint index_held_words = 0;

  // rounding mismatches by transmit distance rule: plane, diverging, focused
  // outside and inside the focal zone
  localparam int NumRules = 4;
  localparam string RuleName[NumRules] = '{"plane", "diverging", "focused", "focal zone"};
  longint rule_words[NumRules];
  longint rule_apart[NumRules];
  longint oow_seen = 0;
  int last_delay[MaxLines][NumChannels];
  real last_reference[MaxLines][NumChannels];
  int max_step = 0;
  real max_reference_step = 0.0;
  bit track_steps = 1'b0;
  int prev_depth = -1;

  // A run that asks for it counts the delay words that break the rule and fails at the end,
  // so that it reports them all. Every other run stops at the first.
  bit keep_going = 1'b0;
  longint delay_faults = 0;
  string ev_note = "";
  string fault_note = "";

  int note_faults = 0;

  function automatic void delay_fault(input string message);
    if (!keep_going) $fatal(1, "%s", message);
    delay_faults++;
    if (ev_note != fault_note) begin
      $display("fault in %s", ev_note);
      fault_note  = ev_note;
      note_faults = 0;
    end
    note_faults++;
    if (note_faults <= 3) $display("  %s", message);
  endfunction

  // focal zone words by the ratio of the zone end's range to the firing spacing
  localparam int NumRatioBins = 4;
  localparam real RatioEdge[NumRatioBins] = '{1000.0, 4400.0, 15000.0, 1.0e30};
  bit zone_stats = 1'b0;
  longint zone_words[NumRatioBins][2];
  longint zone_apart[NumRatioBins][2];
  longint zone_faults[NumRatioBins][2];
  real zone_worst[NumRatioBins][2];
  real zone_worst_apart[NumRatioBins][2];
  longint event_zone_words;
  real event_zone_worst;

  function automatic real zone_slope(int line);
    real lo;
    real hi;
    lo = outside_dtx(line, ev_zone_lo[line], 1'b0);
    hi = outside_dtx(line, ev_zone_hi[line], 1'b0);
    return (hi - lo) / (ev_zone_hi[line] - ev_zone_lo[line]);
  endfunction

  function automatic real zone_ratio(int line);
    real range;
    real spacing;
    range = ev_zone_hi[line];
    if (-ev_zone_lo[line] > range) range = -ev_zone_lo[line];
    spacing = $sqrt((ev_bx - ev_ax) ** 2 + (ev_bz - ev_az) ** 2);
    return range / spacing;
  endfunction

  function automatic void zone_record(int line, real error, bit apart, real distance, bit fault);
    int bin;
    int clamped;
    real ratio;
    ratio = zone_ratio(line);
    bin = 0;
    while (ratio > RatioEdge[bin]) bin++;
    clamped = zone_slope(line) > SlopeHigh ? 1 : 0;
    zone_words[bin][clamped]++;
    if (apart) zone_apart[bin][clamped]++;
    if (fault) zone_faults[bin][clamped]++;
    if (error > zone_worst[bin][clamped]) zone_worst[bin][clamped] = error;
    if (distance > zone_worst_apart[bin][clamped]) zone_worst_apart[bin][clamped] = distance;
    event_zone_words++;
    if (error > event_zone_worst) event_zone_worst = error;
  endfunction

  always @(negedge clk_i) begin
    int t;
    int cycles;
    int slot_cycles;
    int line;
    int phase;
    int channel;
    int position;
    int d;
    int base;
    int index;
    int expected_phase;
    bit expected_oow;
    int rule;
    longint product;
    real expected;
    real error;
    real distance;
    if (rst_ni) begin
      if (tag_copy != {LaneGroups{tag}}) $fatal(1, "tag copies differ from the tag at cycle %0d", cycle);
      if (slot_queue.size() == 0 || cycle < slot_queue[0].launch + GenWordOffset) begin
        if (tag.valid || delay != '0) $fatal(1, "words outside a beam slot at cycle %0d", cycle);
      end else begin
        t = int'(cycle - (slot_queue[0].launch + GenWordOffset));
        cycles = ev_ch128 ? 2 * ev_lines : ev_lines;
        slot_cycles = (ev_dec == 4) ? SlotLanesDec4 : SlotLanesDec2;
        if (t >= cycles) begin
          if (tag.valid || delay != '0) $fatal(1, "idle lane cycle %0d carries a word", t);
        end else begin
          line  = ev_ch128 ? t / 2 : t;
          phase = ev_ch128 ? t % 2 : 0;
          if (!tag.valid || tag.line != LineW'(line) || tag.phase != phase[0]
              || tag.cycle != SlotCycleW'(t) || tag.line_last != (!ev_ch128 || phase == 1)) begin
            $fatal(1, "tag at lane cycle %0d: %p", t, tag);
          end
          for (int k = 0; k < NumLanes; k++) begin
            channel = k + 64 * phase;
            expected = ref_delay64(line, channel, slot_queue[0].depth);
            base = int'(delay[k].base);
            position = 64 * (base + 1) + int'(delay[k].frac);
            // A base held at its limit hides the whole read position. It is then taken as the
            // one nearest the rule's D + G with the word's fraction.
            if (base == IndexHigh || base == -IndexHigh - 1) begin
              position = int'($floor(expected + 0.5)) + ev_group;
              position += ((int'(delay[k].frac) - position) % 64 + 96) % 64 - 32;
            end
            index = (position >>> 6) - 1;
            if (base != int'(clamp(real'(index), -real'(IndexHigh) - 1.0, real'(IndexHigh)))) begin
              $fatal(1, "depth %0d line %0d channel %0d: base %0d for the tap index %0d",
                     slot_queue[0].depth, line, channel, base, index);
            end
            d = position - ev_group;
            if (d == int'(DelayHigh) || d == -int'(DelayHigh) - 1) delay_held_words++;
            if (index > IndexHigh || index < -IndexHigh - 1) index_held_words++;
            error = real'(d) - expected;
            if (error < 0.0) error = -error;
            if (error > worst_error) worst_error = error;
            rule = dtx_rule(line, slot_queue[0].depth);
            rule_words[rule]++;
            distance = 0.0;
            if (real'(d) != $floor(expected + 0.5)) begin
              words_rounded_apart++;
              rule_apart[rule]++;
              distance = expected - $floor(expected) - 0.5;
              if (distance < 0.0) distance = -distance;
              if (distance > worst_apart_distance) worst_apart_distance = distance;
              if (distance > EitherWayWindow) begin
                delay_fault($sformatf(
                            "depth %0d line %0d channel %0d (element words %0d %0d): D %0d rounds apart with 64 tau %f, %f from a half-integer",
                            slot_queue[0].depth, line, channel, elem_x_word[map[channel]],
                            elem_z_word[map[channel]], d, expected, distance));
              end
            end
            if (error > ErrorLimit) begin
              delay_fault($sformatf(
                          "depth %0d line %0d channel %0d (element words %0d %0d): D %0d, reference %f (mode %0d dec %0d)",
                          slot_queue[0].depth, line, channel, elem_x_word[map[channel]],
                          elem_z_word[map[channel]], d, expected, ev_mode, ev_dec));
            end
            if (zone_stats && rule == 3) begin
              zone_record(line, error, real'(d) != $floor(expected + 0.5), distance,
                          error > ErrorLimit || distance > EitherWayWindow);
            end
            product = longint'(cfg.nco_increment) * longint'(d) * longint'(ev_dec);
            expected_phase = int'((((product & ((longint'(1) <<< 38) - 1)) + (longint'(1) <<< 25))
                                   >>> 26) % (longint'(1) <<< RotIdxW));
            expected_oow = (index < slot_queue[0].sample - 511)
                        || (index + 3 > slot_queue[0].sample);
            if (!delay[k].live || delay[k].phase != RotIdxW'(expected_phase)
                || delay[k].out_of_window != expected_oow) begin
              $fatal(
                  1,
                  "lane %0d live %0d base %0d frac %0d phase %0d window flag %0d, expected phase %0d flag %0d (d_j %0d)",
                  k, delay[k].live, base, delay[k].frac, delay[k].phase, delay[k].out_of_window,
                  expected_phase, expected_oow, slot_queue[0].sample);
            end
            if (expected_oow) oow_seen++;
            if (track_steps && prev_depth >= 0) begin
              if (d - last_delay[line][channel] > max_step)
                max_step = d - last_delay[line][channel];
              if (last_delay[line][channel] - d > max_step)
                max_step = last_delay[line][channel] - d;
              error = expected - last_reference[line][channel];
              if (error < 0.0) error = -error;
              if (error > max_reference_step) max_reference_step = error;
            end
            last_delay[line][channel] = d;
            last_reference[line][channel] = expected;
            words_checked++;
          end
        end
        if (t == slot_cycles - 1) begin
          prev_depth = slot_queue[0].depth;
          void'(slot_queue.pop_front());
        end
      end
    end
  end

  // firing set and transmit reference
  int fire_first;
  int fire_last;
  int prep_cycles_max = 0;
  int prep_total_max = 0;
  int events_run = 0;

  function automatic bit channel_used(int element);
    for (int c = 0; c < NumChannels; c++) begin
      if (map[c] == element) return ev_ch128 || c < 64;
    end
    return 1'b0;
  endfunction

  task automatic run_event(input event_entry_t entry_in, input int slots, input int tc_value,
                           input bit track, input bit place);
    event_entry_t entry;
    real newest;
    int placed;
    int first_fire;
    int last_fire;
    real best;
    real value;
    real dx;
    real dz;
    real sin_step;
    real cos_step;
    real sin_next;
    real cross_a;
    real cross_b;
    real range_a;
    real range_b;
    longint ref_word;
    int ref_delay;
    int waited;
    longint launch;
    bit level_ref;

    // reference view of the event
    entry = entry_in;
    ev_mode = int'(entry.ctrl.mode);
    ev_lines = int'(entry.ctrl.lines);
    ev_dec = entry.ctrl.dec4 ? 4 : 2;
    ev_ch128 = entry.ctrl.ch128;
    ev_r0 = real'(sat_geo(geo_convert(longint'(entry.start_range)))) / 4096.0;
    ev_fx = real'(sat_geo(geo_convert(longint'(entry.tx_x)))) / 4096.0;
    ev_fz = real'(sat_geo(geo_convert(longint'(entry.tx_z)))) / 4096.0;
    ev_nx = real'(entry.steer_sin) / 32768.0;
    ev_nz = real'(entry.steer_cos) / 32768.0;
    ev_ux[0] = real'(entry.dir_sin) / 32768.0;
    ev_uz[0] = real'(entry.dir_cos) / 32768.0;
    sin_step = real'(entry.dir_step_sin) / 32768.0;
    cos_step = real'(entry.dir_step_cos) / 32768.0;
    for (int l = 0; l < MaxLines; l++) begin
      value = real'(sat_geo(geo_convert(longint'(entry.origin_x))) +
                    l * sat_geo(geo_convert(longint'(entry.origin_step_x)))) / 4096.0;
      ev_ox[l] = clamp(value, -16384.0, OriginHigh);
      value = real'(sat_geo(geo_convert(longint'(entry.origin_z))) +
                    l * sat_geo(geo_convert(longint'(entry.origin_step_z)))) / 4096.0;
      ev_oz[l] = clamp(value, -16384.0, OriginHigh);
      if (l > 0) begin
        sin_next = ev_ux[l-1] * cos_step + ev_uz[l-1] * sin_step;
        ev_uz[l] = clamp(ev_uz[l-1] * cos_step - ev_ux[l-1] * sin_step, -2.0, DirectionHigh);
        ev_ux[l] = clamp(sin_next, -2.0, DirectionHigh);
      end
    end
    ev_lens = real'(cfg.lens_delay) / 16.0 * 0.02125;
    ev_tc = tc_value;
    ev_group = entry.ctrl.dec4 ? int'(cfg.group_delay4) : int'(cfg.group_delay2);

    // firing elements and reference distance
    first_fire = -1;
    last_fire = -1;
    for (int e = int'(entry.aperture_first); e <= int'(entry.aperture_last); e++) begin
      if (channel_used(e)) begin
        if (first_fire < 0) first_fire = e;
        last_fire = e;
      end
    end
    if (first_fire < 0) $fatal(1, "event without firing elements");
    best = (ev_mode == 0) ? -1.0e30 : 1.0e30;
    for (int e = first_fire; e <= last_fire; e++) begin
      if (channel_used(e)) begin
        dx = elem_x[e] - ev_fx;
        dz = elem_z[e] - ev_fz;
        case (ev_mode)
          1: value = elem_x[e] * ev_nx + elem_z[e] * ev_nz;
          default: value = $sqrt(dx * dx + dz * dz);
        endcase
        if (ev_mode == 0 && value > best) best = value;
        if (ev_mode != 0 && value < best) best = value;
      end
    end
    ev_ref   = best;
    ref_word = longint'($floor(best * 4096.0 + 0.5));
    if (entry.ctrl.cascade_ref) begin
      ev_ref = real'(sat_geo(geo_convert(longint'($signed(entry.tx_ref))))) / 4096.0;
    end
    ev_ax = elem_x[first_fire];
    ev_az = elem_z[first_fire];
    ev_bx = elem_x[last_fire];
    ev_bz = elem_z[last_fire];
    for (int l = 0; l < MaxLines; l++) begin
      cross_a = (ev_ax - ev_fx) * ev_uz[l] - (ev_az - ev_fz) * ev_ux[l];
      cross_b = (ev_bx - ev_fx) * ev_uz[l] - (ev_bz - ev_fz) * ev_ux[l];
      ev_zone_ok[l] = cross_a != 0.0 && cross_b != 0.0;
      if (ev_zone_ok[l]) begin
        range_a = ((ev_ax - ev_fx) * (ev_fz - ev_oz[l]) - (ev_az - ev_fz) * (ev_fx - ev_ox[l]))
                / cross_a;
        range_b = ((ev_bx - ev_fx) * (ev_fz - ev_oz[l]) - (ev_bz - ev_fz) * (ev_fx - ev_ox[l]))
                / cross_b;
        ev_zone_lo[l] = (range_a < range_b) ? range_a : range_b;
        ev_zone_hi[l] = (range_a < range_b) ? range_b : range_a;
      end
    end

    // first due sample placed as firmware would, or left as drawn
    if (place) begin
      newest = -1.0e30;
      for (int l = 0; l < ev_lines; l++) begin
        for (int c = 0; c < (ev_ch128 ? NumChannels : NumLanes); c++) begin
          value = ref_delay64(l, c, 0) + real'(ev_group);
          if (value > newest) newest = value;
        end
      end
      placed = $rtoi($floor(newest / 64.0)) + 2 + irand(-2, 1);
      if (placed < 0) placed = 0;
      entry.first_sample = SampleIdxW'(placed);
    end
    if (int'(entry.first_sample) + slots > 65535) entry.first_sample = SampleIdxW'(65535 - slots);

    // preparation
    @(negedge clk_i);
    next_event = '0;
    next_event.entry = entry;
    prepare = 1'b1;
    @(negedge clk_i);
    prepare   = 1'b0;
    ref_delay = irand(5, 400);
    level_ref = $urandom % 2 == 1;
    repeat (ref_delay) @(negedge clk_i);
    tx_ref.valid = 1'b1;
    tx_ref.ref_distance = GeoW'(ref_word);
    tx_ref.focus_x = GeoW'(sat_geo(geo_convert(longint'(entry.tx_x))));
    tx_ref.focus_z = GeoW'(sat_geo(geo_convert(longint'(entry.tx_z))));
    tx_ref.end_a_x = GeoW'($rtoi(ev_ax * 4096.0));
    tx_ref.end_a_z = GeoW'($rtoi(ev_az * 4096.0));
    tx_ref.end_b_x = GeoW'($rtoi(ev_bx * 4096.0));
    tx_ref.end_b_z = GeoW'($rtoi(ev_bz * 4096.0));
    @(negedge clk_i);
    if (!level_ref) tx_ref.valid = 1'b0;
    waited = ref_delay + 1;
    while (!prep_done) begin
      @(negedge clk_i);
      waited++;
      if (waited > 4000) $fatal(1, "preparation did not finish");
    end
    if (waited - ref_delay > prep_cycles_max) prep_cycles_max = waited - ref_delay;
    if (waited > prep_total_max) prep_total_max = waited;

    // firing, time correction and slots
    repeat (irand(1, 20)) @(negedge clk_i);
    fire = 1'b1;
    @(negedge clk_i);
    fire = 1'b0;
    tx_ref.valid = 1'b0;
    repeat (65) @(negedge clk_i);
    tc = TcW'(tc_value);
    tc_valid = 1'b1;
    @(negedge clk_i);
    tc_valid = 1'b0;
    repeat (irand(12, 40)) @(negedge clk_i);
    for (int n = 0; n < irand(0, 3); n++) begin
      slot = '0;
      slot.valid = 1'b1;
      slot.dec4 = entry.ctrl.dec4;
      slot.lines = entry.ctrl.lines;
      slot.ch128 = entry.ctrl.ch128;
      @(negedge clk_i);
      slot = '0;
      repeat (ev_dec * irand(9, 11) - 1) @(negedge clk_i);
    end
    track_steps = track;
    prev_depth  = -1;
    for (int j = 0; j < slots; j++) begin
      slot = '0;
      slot.valid = 1'b1;
      slot.beam = 1'b1;
      slot.first = j == 0;
      slot.last = j == slots - 1;
      slot.depth = DepthW'(j);
      slot.sample = SampleIdxW'(int'(entry.first_sample) + j);
      slot.lines = entry.ctrl.lines;
      slot.ch128 = entry.ctrl.ch128;
      slot.dec4 = entry.ctrl.dec4;
      launch = cycle;
      slot_queue.push_back('{launch: launch, depth: j, sample : int'(entry.first_sample) + j});
      @(negedge clk_i);
      slot   = '0;
      waited = 0;
      for (int f = 0; f < ev_dec; f++) waited += irand(9, 11);
      repeat (waited - 1) @(negedge clk_i);
    end
    while (slot_queue.size() != 0) @(negedge clk_i);
    repeat (90) @(negedge clk_i);
    track_steps = 1'b0;
    events_run++;
  endtask

  // random events
  task automatic random_event(input int kind);
    event_entry_t entry;
    real angle;
    real step;
    real depth;
    int lines;
    int slots;
    int first;
    entry = '0;
    entry.ctrl.mode = tx_mode_e'(irand(0, 2));
    entry.ctrl.dec4 = $urandom % 2 == 1;
    entry.ctrl.ch128 = $urandom % 3 != 0;
    lines = irand(1, (entry.ctrl.dec4 ? 32 : 16) / (entry.ctrl.ch128 ? 2 : 1));
    if (lines > MaxLines) lines = MaxLines;
    entry.ctrl.lines = LineCountW'(lines);
    entry.ctrl.cascade_ref = $urandom % 10 == 0;
    slots = irand(8, 24);
    entry.depth_count = DepthCountW'(slots + (($urandom % 2 == 1) ? irand(1, 500) : 0));
    entry.first_sample = SampleIdxW'(irand(0, 1500));
    angle = (kind == 2) ? urand(-45.0, 45.0) : urand(-30.0, 30.0);
    step = urand(-3.0, 3.0);
    entry.dir_sin = 16'(q15($sin(angle * Pi / 180.0)));
    entry.dir_cos = 16'(q15($cos(angle * Pi / 180.0)));
    entry.dir_step_sin = 16'(q15($sin(step * Pi / 180.0)));
    entry.dir_step_cos = 16'(q15($cos(step * Pi / 180.0)));
    entry.origin_x = mm_word(kind == 2 ? urand(-2.0, 2.0) : urand(-15.0, 15.0));
    entry.origin_z = mm_word(urand(-2.0, 2.0));
    entry.origin_step_x = 16'(mm_word(kind == 2 ? urand(-0.2, 0.2) : urand(-1.5, 1.5)));
    entry.origin_step_z = 16'(mm_word(urand(-0.2, 0.2)));
    entry.start_range = 32'(mm_word(urand(0.0, 120.0)));
    depth = urand(8.0, 100.0);
    angle = urand(-30.0, 30.0);
    if (entry.ctrl.mode == ModeDiverging) begin
      entry.tx_x = mm_word(urand(-10.0, 10.0));
      entry.tx_z = mm_word(-urand(2.0, 40.0));
    end else begin
      entry.tx_x = mm_word(depth * $sin(angle * Pi / 180.0) + urand(-5.0, 5.0));
      entry.tx_z = mm_word(depth * $cos(angle * Pi / 180.0));
    end
    angle = urand(-30.0, 30.0);
    entry.steer_sin = 16'(q15($sin(angle * Pi / 180.0)));
    entry.steer_cos = 16'(q15($cos(angle * Pi / 180.0)));
    entry.tx_ref = 32'(mm_word(urand(entry.ctrl.mode == ModeFocused ? 0.0 : -60.0, 60.0)));
    do begin
      first = irand(0, 110);
      entry.aperture_first = ElementW'(first);
      entry.aperture_last = ElementW'(irand(first + 8, 127));
      ev_ch128 = entry.ctrl.ch128;
      fire_first = -1;
      for (int e = first; e <= int'(entry.aperture_last); e++) begin
        if (channel_used(e)) fire_first = e;
      end
    end while (fire_first < 0);
    run_event(entry, slots, irand(-2, 8), 1'b0, $urandom % 4 != 0);
  endtask

  // focal zone: a line 0.525 mm beside a focus at 40 mm
  task automatic focal_zone_event();
    event_entry_t entry;
    entry = '0;
    entry.ctrl.mode = ModeFocused;
    entry.ctrl.dec4 = 1'b0;
    entry.ctrl.ch128 = 1'b1;
    entry.ctrl.lines = LineCountW'(1);
    entry.depth_count = DepthCountW'(300);
    entry.first_sample = SampleIdxW'(1200);
    entry.dir_sin = '0;
    entry.dir_cos = 16'(32767);
    entry.dir_step_cos = 16'(32767);
    entry.origin_x = mm_word(-0.525);
    entry.tx_x = 0;
    entry.tx_z = mm_word(40.0);
    entry.start_range = 32'(mm_word(35.0));
    entry.aperture_first = '0;
    entry.aperture_last = 7'd127;
    max_step = 0;
    run_event(entry, 300, 3, 1'b1, 1'b1);
  endtask

  // far zone end: the focus lies one table unit beside the first firing
  // element, so the line meets the edge through it some 10^5 spu away
  task automatic far_zone_event();
    event_entry_t entry;
    entry = '0;
    entry.ctrl.mode = ModeFocused;
    entry.ctrl.dec4 = 1'b1;
    entry.ctrl.ch128 = 1'b1;
    entry.ctrl.lines = LineCountW'(2);
    entry.depth_count = DepthCountW'(200);
    entry.dir_sin = '0;
    entry.dir_cos = 16'(32767);
    entry.dir_step_cos = 16'(32767);
    entry.origin_x = mm_word(-6.0);
    entry.origin_step_x = 16'(mm_word(0.5));
    entry.tx_x = elem_x_word[40] + 1;
    entry.tx_z = mm_word(30.0);
    entry.start_range = 32'(mm_word(24.0));
    entry.aperture_first = 7'd40;
    entry.aperture_last = 7'd100;
    run_event(entry, 200, -2, 1'b0, 1'b1);
  endtask

  // A line across the beam at 20 mm depth, running toward the focus side. The
  // focus lies 30 mm below the first firing element, so the zone end through that
  // element is exactly the foot of the focus on the line, where the sign is +1.
  task automatic foot_zone_event();
    event_entry_t entry;
    entry = '0;
    entry.ctrl.mode = ModeFocused;
    entry.ctrl.dec4 = 1'b0;
    entry.ctrl.ch128 = 1'b1;
    entry.ctrl.lines = LineCountW'(1);
    entry.depth_count = DepthCountW'(300);
    entry.dir_sin = 16'sh8000;
    entry.dir_cos = '0;
    entry.dir_step_cos = 16'(32767);
    entry.origin_x = elem_x_word[40] + mm_word(20.0);
    entry.origin_z = mm_word(20.0);
    entry.tx_x = elem_x_word[40];
    entry.tx_z = mm_word(30.0);
    entry.start_range = 32'(mm_word(12.0));
    entry.aperture_first = 7'd40;
    entry.aperture_last = 7'd100;
    run_event(entry, 300, 0, 1'b0, 1'b1);
  endtask

  // The same line 1 mm from a focus set one table unit beside the first firing element,
  // and tilted by one Q1.15 unit. The zone end through that element then lies a fraction
  // of a quotient unit past the foot of the focus, where the sign is still +1.
  task automatic near_foot_zone_event();
    event_entry_t entry;
    entry = '0;
    entry.ctrl.mode = ModeFocused;
    entry.ctrl.dec4 = 1'b0;
    entry.ctrl.ch128 = 1'b1;
    entry.ctrl.lines = LineCountW'(1);
    entry.depth_count = DepthCountW'(300);
    entry.dir_sin = 16'sh8000;
    entry.dir_cos = 16'sd1;
    entry.dir_step_cos = 16'(32767);
    entry.origin_x = elem_x_word[40] + mm_word(20.0);
    entry.origin_z = mm_word(29.0);
    entry.tx_x = elem_x_word[40] + 1;
    entry.tx_z = mm_word(30.0);
    entry.start_range = 32'(mm_word(12.0));
    entry.aperture_first = 7'd40;
    entry.aperture_last = 7'd100;
    run_event(entry, 300, 5, 1'b0, 1'b1);
  endtask

  // A plane wave on one half of a 256-element probe centred at x = 0, steered by
  // angle and fired from the whole probe's reference, which is below zero.
  // tc covers the secondary's range of -6 to 12.
  task automatic cascade_plane_event(input real angle);
    event_entry_t entry;
    real whole_min;
    entry = '0;
    entry.ctrl.mode = ModePlane;
    entry.ctrl.dec4 = 1'b1;
    entry.ctrl.ch128 = 1'b1;
    entry.ctrl.lines = LineCountW'(4);
    entry.ctrl.cascade_ref = 1'b1;
    entry.depth_count = DepthCountW'(200);
    entry.steer_sin = 16'(q15($sin(angle * Pi / 180.0)));
    entry.steer_cos = 16'(q15($cos(angle * Pi / 180.0)));
    entry.dir_sin = 16'(q15($sin(angle * Pi / 180.0)));
    entry.dir_cos = 16'(q15($cos(angle * Pi / 180.0)));
    entry.dir_step_cos = 16'(32767);
    entry.origin_x = (elem_x_word[40] + elem_x_word[41]) / 2;
    entry.origin_step_x = 16'(mm_word(4.0));
    entry.start_range = 32'(mm_word(3.0));
    whole_min = -127.5 * 0.3 * $sin(angle * Pi / 180.0);
    if (whole_min > 0.0) whole_min = -whole_min;
    entry.tx_ref = 32'(mm_word(whole_min));
    entry.aperture_first = '0;
    entry.aperture_last = 7'd127;
    run_event(entry, 200, irand(-6, 12), 1'b0, 1'b1);
  endtask

  int layouts;
  real overall_worst;

  // Saturation events. Geometry words at the conversion limits, and a SOUND_SCALE of
  // 2^25 - 1 where the line origins must go further, take the delay geometry past its
  // range, and the words are checked against the held quantities of the specification.
  localparam int WordHigh = 32'sh7FFF_FFFF;
  localparam int WordLow = 32'sh8000_0000;
  localparam logic [ScaleW-1:0] ScaleHigh = '1;

  // geometry word that converts to a length in spu at the present SOUND_SCALE
  function automatic int spu_word(real spu);
    return $rtoi(spu * 1073741824.0 / real'(cfg.sound_scale) + (spu >= 0.0 ? 0.5 : -0.5));
  endfunction

  // linear array of 0.3 mm pitch, element e at (e - centre) x 0.3 mm, channel c on element c
  task automatic linear_layout(input real centre);
    for (int e = 0; e < NumElements; e++) begin
      elem_x_word[e] = mm_word((real'(e) - centre) * 0.3);
      elem_z_word[e] = 0;
      elem_n_word[e] = 32767 << 16;
      map[e] = e;
      element_map[e] = 7'(e);
    end
  endtask

  // linear array at the centre, first and last elements at the corners of the limits
  task automatic corner_layout();
    linear_layout(63.5);
    elem_x_word[0] = WordLow;
    elem_z_word[0] = WordLow;
    elem_x_word[NumElements-1] = WordHigh;
    elem_z_word[NumElements-1] = WordHigh;
    write_layout();
    load_layout();
  endtask

  function automatic event_entry_t saturation_entry(input tx_mode_e mode, input bit dec4,
                                                    input int lines, input int slots);
    event_entry_t entry;
    entry = '0;
    entry.ctrl.mode = mode;
    entry.ctrl.dec4 = dec4;
    entry.ctrl.ch128 = 1'b1;
    entry.ctrl.lines = LineCountW'(lines);
    entry.depth_count = DepthCountW'(slots);
    entry.dir_cos = 16'(32767);
    entry.dir_step_cos = 16'(32767);
    entry.aperture_first = '0;
    entry.aperture_last = 7'(NumElements - 1);
    return entry;
  endfunction

  task automatic saturation_run(input string name, input event_entry_t entry, input int tc_value);
    worst_error = 0.0;
    run_event(entry, int'(entry.depth_count), tc_value, 1'b0, 1'b1);
    $display("%s: worst error %f", name, worst_error);
    if (worst_error > overall_worst) overall_worst = worst_error;
  endtask

  // a line across the beam of the two middle elements, halfway to the focus
  function automatic event_entry_t steep_entry(input real depth, input real foot,
                                               input real start);
    event_entry_t entry;
    entry = saturation_entry(ModeFocused, 1'b0, 1, 40);
    entry.aperture_first = 7'd63;
    entry.aperture_last = 7'd64;
    entry.tx_z = spu_word(depth);
    entry.origin_x = spu_word(-foot);
    entry.origin_z = spu_word(depth / 2.0);
    entry.dir_sin = 16'sh7FFF;
    entry.dir_cos = '0;
    entry.start_range = 32'(spu_word(start));
    return entry;
  endfunction

  // Steep focal zones with samples inside, at foci of 500, 1000 and 8000 spu (36, 72 and
  // 580 mm), where the zone would rise at 240, 480 and 3855 and the last rises at the
  // slope limit. The slope multiplies any error in the ranges of the zone ends.
  task automatic run_steep_zones();
    real depth;
    cfg.sound_scale = SoundScaleReset;
    corner_layout();
    for (int n = 0; n < 30; n++) begin
      depth = (n % 3 == 0) ? 500.0 : ((n % 3 == 1) ? 1000.0 : 8000.0);
      cfg.lens_delay = LensW'(irand(0, 2000));
      saturation_run($sformatf("zone at %0.0f spu", depth),
                     steep_entry(depth, 200.0, 190.0 + urand(0.0, 0.5)),
                     irand(-2, 8));
    end
    worst_error = overall_worst;
  endtask

  // converted geometry word in spu
  function automatic real spu_of(input int word);
    return real'(sat_geo(geo_convert(longint'(word)))) / 4096.0;
  endfunction

  function automatic real log_rand(real lo, real hi);
    return lo * $exp(urand(0.0, $ln(hi / lo)));
  endfunction

  // fine linear array at a random tilt and place, each coordinate jittered by up to two
  // table units
  task automatic tilted_layout(input real pitch, input real tilt, input real centre,
                               input real place_x, input real place_z);
    real along;
    for (int e = 0; e < NumElements; e++) begin
      along = (real'(e) - centre) * pitch;
      elem_x_word[e] = spu_word(place_x + along * $cos(tilt)) + irand(-2, 2);
      elem_z_word[e] = spu_word(place_z + along * $sin(tilt)) + irand(-2, 2);
      elem_n_word[e] = (q15($cos(tilt)) << 16) | (q15(-$sin(tilt)) & 32'hFFFF);
    end
    write_layout();
    load_layout();
  endtask

  // channel map, mostly permuted
  task automatic draw_map();
    int order[NumChannels];
    int swap;
    int other;
    for (int c = 0; c < NumChannels; c++) order[c] = c;
    if ($urandom % 4 != 0) begin
      for (int c = NumChannels - 1; c > 0; c--) begin
        other = irand(0, c);
        swap = order[c];
        order[c] = order[other];
        order[other] = swap;
      end
    end
    for (int c = 0; c < NumChannels; c++) begin
      map[c] = order[c];
      element_map[c] = 7'(order[c]);
    end
  endtask

  // One steep focal zone at a random focus. The focus lies off the firing pair at an angle
  // of up to 60 degrees and at the distance that gives the wanted slope, near 2 F / s for
  // a line across the beam. The line runs at right angles to the beam through a point
  // between the pair and the focus or beyond the focus, and its origin lies back along the
  // line by the wanted ratio times the firing spacing. r_0 is put a few samples ahead of
  // the zone with a random phase, so that samples fall inside even a short zone.
  task automatic steep_random_event(input int number, input bit beyond);
    event_entry_t entry;
    int   lines;
    int   slots;
    int   first;
    int   last;
    int   tc_value;
    int   ahead;
    real  tilt;
    real  pitch;
    real  ratio;
    real  slope;
    real  angle;
    real  spacing;
    real  across;
    real  focus_distance;
    real  ax, az, bx, bz;
    real  cx, cz;
    real  fx, fz;
    real  qx, qz;
    real  wx, wz;
    real  ux, uz;
    real  ox, oz;
    real  length;
    real  range;
    real  lo;
    real  hi;
    real  range_a;
    real  range_b;
    real  start;
    real  step;
    real  fraction;
    real  reach;
    longint faults;
    string firing;
    int words[8];

    entry = '0;
    entry.ctrl.mode = ModeFocused;
    entry.ctrl.dec4 = $urandom % 2 == 1;
    entry.ctrl.ch128 = $urandom % 3 != 0;
    lines = irand(1, 4);
    entry.ctrl.lines = LineCountW'(lines);
    slots = 32;
    entry.depth_count = DepthCountW'(slots);
    entry.dir_step_cos = 16'(32767);
    step = real'(entry.ctrl.dec4 ? 4 : 2) / 4.0;

    // ratio class, then a firing spacing that leaves the range within 8000 spu
    if (beyond) ratio = log_rand(4400.0, 40000.0);
    else ratio = log_rand(20.0, 4400.0);
    spacing = log_rand(0.15, 8000.0 / ratio < 15.0 ? 8000.0 / ratio : 15.0);

    // layout and firing pair
    cfg.sound_scale = ScaleW'($rtoi(1048576.0 * 21250.0 / urand(1400.0, 1650.0) + 0.5));
    cfg.lens_delay = LensW'(irand(0, 2000));
    cfg.nco_increment = $urandom;
    cfg.group_delay2 = GroupDelayW'(irand(0, 4095));
    cfg.group_delay4 = GroupDelayW'(irand(0, 4095));
    draw_map();
    ev_ch128 = entry.ctrl.ch128;
    do begin
      first = irand(0, 124);
      last  = first + irand(1, 3);
      entry.aperture_first = ElementW'(first);
      entry.aperture_last = ElementW'(last);
      fire_first = -1;
      fire_last  = -1;
      for (int e = first; e <= last; e++) begin
        if (channel_used(e)) begin
          if (fire_first < 0) fire_first = e;
          fire_last = e;
        end
      end
    end while (fire_first < 0 || fire_first == fire_last);
    pitch = spacing / real'(fire_last - fire_first);
    tilt  = urand(-25.0, 25.0) * Pi / 180.0;
    tilted_layout(pitch, tilt, 0.5 * real'(fire_first + fire_last), urand(-500.0, 500.0),
                  urand(-50.0, 50.0));
    ax = elem_x[fire_first];
    az = elem_z[fire_first];
    bx = elem_x[fire_last];
    bz = elem_z[fire_last];
    spacing = $sqrt((bx - ax) ** 2 + (bz - az) ** 2);

    // focus for the wanted slope, a quarter of the events past the limit
    if ($urandom % 4 == 0) slope = log_rand(512.0, 2000.0);
    else slope = log_rand(60.0, 512.0);
    angle = urand(-60.0, 60.0) * Pi / 180.0;
    cx = 0.5 * (ax + bx);
    cz = 0.5 * (az + bz);
    wx = -(bz - az) / spacing;
    wz = (bx - ax) / spacing;
    across = spacing * $cos(angle);
    focus_distance = clamp(slope * across / 2.0, 10.0, 6000.0);
    fx = cx + focus_distance * ($cos(angle) * wx + $sin(angle) * (bx - ax) / spacing);
    fz = cz + focus_distance * ($cos(angle) * wz + $sin(angle) * (bz - az) / spacing);
    entry.tx_x = spu_word(fx);
    entry.tx_z = spu_word(fz);
    fx = spu_of(entry.tx_x);
    fz = spu_of(entry.tx_z);

    // crossing point and line direction
    fraction = urand(0.1, 0.9);
    cx = ax + fraction * (bx - ax);
    cz = az + fraction * (bz - az);
    reach = ($urandom % 4 == 0) ? -urand(0.2, 1.5) : urand(0.2, 0.95);
    qx = fx + reach * (cx - fx);
    qz = fz + reach * (cz - fz);
    length = $sqrt((qx - fx) ** 2 + (qz - fz) ** 2);
    ux = -(qz - fz) / length;
    uz = (qx - fx) / length;
    if ($urandom % 2 == 1) begin
      ux = -ux;
      uz = -uz;
    end
    entry.dir_sin = 16'(q15(ux));
    entry.dir_cos = 16'(q15(uz));
    ux = real'($signed(entry.dir_sin)) / 32768.0;
    uz = real'($signed(entry.dir_cos)) / 32768.0;

    // origin back along the line, kept inside the conversion range
    range = ratio * spacing;
    if (range < 15.0) range = 15.0;
    if (qx - range * ux > 8100.0) range = (qx - 8100.0) / ux;
    if (qx - range * ux < -8100.0) range = (qx + 8100.0) / ux;
    if (qz - range * uz > 8100.0) range = (qz - 8100.0) / uz;
    if (qz - range * uz < -8100.0) range = (qz + 8100.0) / uz;
    entry.origin_x = spu_word(qx - range * ux);
    entry.origin_z = spu_word(qz - range * uz);
    ox = spu_of(entry.origin_x);
    oz = spu_of(entry.origin_z);
    entry.origin_step_x = 16'(spu_word(urand(-0.4, 0.4) * ux + urand(-2.0, 2.0) * (fx - qx) / length));
    entry.origin_step_z = 16'(spu_word(urand(-0.4, 0.4) * uz + urand(-2.0, 2.0) * (fz - qz) / length));

    // zone of line 0, and r_0 a few samples ahead of it
    range_a = ((ax - fx) * (fz - oz) - (az - fz) * (fx - ox)) / ((ax - fx) * uz - (az - fz) * ux);
    range_b = ((bx - fx) * (fz - oz) - (bz - fz) * (fx - ox)) / ((bx - fx) * uz - (bz - fz) * ux);
    lo = range_a < range_b ? range_a : range_b;
    hi = range_a < range_b ? range_b : range_a;
    ahead = irand(2, slots / 2);
    start = lo + urand(0.0, (hi - lo) < step ? (hi - lo) : step) - real'(ahead) * step;
    if (start < 0.0) start = 0.0;
    entry.start_range = 32'(spu_word(start));
    tc_value = irand(-2, 8);

    words = '{int'($signed(entry.tx_x)), int'($signed(entry.tx_z)), int'($signed(entry.origin_x)),
              int'($signed(entry.origin_z)), int'($signed(entry.origin_step_x)),
              int'($signed(entry.origin_step_z)), int'($signed(entry.dir_sin)),
              int'($signed(entry.dir_cos))};
    firing = "";
    for (int e = first; e <= last; e++) begin
      if (channel_used(e)) firing = {firing, $sformatf(" %0d %0d", elem_x_word[e], elem_z_word[e])};
    end
    ev_note = $sformatf(
        "steep event %0d: elements %0d to %0d, firing x, z words%s, SOUND_SCALE %0d, TX_X %0d TX_Z %0d, ORIGIN %0d %0d step %0d %0d, DIRECTION %0d %0d, START_RANGE %0d, dec %0d, lines %0d, ch128 %0d, LENS_DELAY %0d, tc %0d",
        number, first, last, firing, cfg.sound_scale, words[0], words[1], words[2], words[3],
        words[4], words[5], words[6], words[7], entry.start_range,
        entry.ctrl.dec4 ? 4 : 2, lines, entry.ctrl.ch128, cfg.lens_delay, tc_value);
    event_zone_words = 0;
    event_zone_worst = 0.0;
    faults = delay_faults;
    run_event(entry, slots, tc_value, 1'b0, 1'b1);
    $display("steep %0d: spacing %.3f spu, focus %.1f spu, zone words %0d, worst %f, faults %0d",
             number, spacing, focus_distance, event_zone_words, event_zone_worst,
             delay_faults - faults);
    for (int l = 0; l < lines; l++) begin
      $display("  line %0d: zone %.4f to %.4f (%.4f long), slope %.1f, ratio %.0f", l,
               ev_zone_lo[l], ev_zone_hi[l], ev_zone_hi[l] - ev_zone_lo[l], zone_slope(l),
               zone_ratio(l));
    end
  endtask

  task automatic run_steep_random(input int events);
    string name[2] = '{"below 512", "clamped"};
    keep_going = 1'b1;
    zone_stats = 1'b1;
    for (int n = 0; n < events; n++) steep_random_event(n, n % 2 == 1);
    $display("focal zone words by the ratio of the zone end's range to the firing spacing:");
    for (int b = 0; b < NumRatioBins; b++) begin
      for (int c = 0; c < 2; c++) begin
        $display(
            "  ratio %6.0f to %6.0f, slope %-7s: %0d words, worst %f, %0d rounded apart (worst %f from a half-integer), %0d beyond the rule",
            b == 0 ? 0.0 : RatioEdge[b-1], b == NumRatioBins - 1 ? 99999.0 : RatioEdge[b],
            name[c], zone_words[b][c], zone_worst[b][c], zone_apart[b][c],
            zone_worst_apart[b][c], zone_faults[b][c]);
      end
    end
  endtask

  task automatic run_saturation();
    event_entry_t entry;

    // Origins stepped past 16384 spu at the largest SOUND_SCALE, x up and z down, from a
    // virtual source at the opposite corner, so that the offsets to the focus, the points
    // and the offsets to the elements are held as well.
    cfg.sound_scale = ScaleHigh;
    cfg.lens_delay = '0;
    corner_layout();
    entry = saturation_entry(ModeDiverging, 1'b1, 16, 24);
    entry.origin_x = WordHigh;
    entry.origin_z = WordLow;
    entry.origin_step_x = 16'sh7FFF;
    entry.origin_step_z = 16'sh8000;
    entry.dir_sin = 16'(q15(0.6));
    entry.dir_cos = 16'(q15(-0.8));
    entry.start_range = 32'(spu_word(50.0));
    entry.tx_x = WordLow;
    entry.tx_z = WordHigh;
    saturation_run("origins and points held", entry, 3);

    // Focused lines stepped to the opposite corner of a focus on the last element, which
    // alone fires. R is zero and the held points lie 34755 spu before the focus, so d_tx
    // is held low.
    entry = saturation_entry(ModeFocused, 1'b1, 16, 16);
    entry.origin_x = WordLow;
    entry.origin_z = WordLow;
    entry.origin_step_x = 16'sh8000;
    entry.origin_step_z = 16'sh8000;
    entry.dir_sin = 16'(q15(0.6));
    entry.dir_cos = 16'(q15(0.8));
    entry.tx_x = WordHigh;
    entry.tx_z = WordHigh;
    entry.aperture_first = 7'(NumElements - 1);
    saturation_run("transmit distance held low", entry, -2);

    // directions scaled by 1.41 at each DIRECTION_STEP of (-1, -1)
    cfg.sound_scale = SoundScaleReset;
    corner_layout();
    entry = saturation_entry(ModeDiverging, 1'b1, 16, 16);
    entry.dir_sin = 16'(q15(0.6));
    entry.dir_cos = 16'(q15(0.8));
    entry.dir_step_sin = 16'sh8000;
    entry.dir_step_cos = 16'sh8000;
    entry.start_range = 32'(spu_word(100.0));
    entry.tx_z = spu_word(-300.0);
    saturation_run("directions held", entry, 0);

    // Lines from a focus at one corner along (1, 1), at the largest START_RANGE, with the
    // element at the other corner firing. d_tx + 2 lens passes 32768 spu and D its high
    // limit at dec 2, and the tap index passes 32767 with the largest group delay.
    cfg.lens_delay = '1;
    cfg.group_delay2 = '1;
    entry = saturation_entry(ModeFocused, 1'b0, 2, 20);
    entry.origin_x = WordHigh;
    entry.origin_z = WordHigh;
    entry.tx_x = WordHigh;
    entry.tx_z = WordHigh;
    entry.dir_sin = 16'sh7FFF;
    entry.dir_cos = 16'sh7FFF;
    entry.start_range = 32'hFFFF_FFFF;
    saturation_run("transmit distance and D held high", entry, -2);

    // A plane wave fired from the last element alone, STEER (1, 1). Line 0 starts on the
    // first element, where p . n - M is -32767 spu and the tap index passes -32768 without
    // a group delay, and line 1 starts 441 spu further out, past -32768 spu.
    cfg.lens_delay = '0;
    cfg.group_delay2 = '0;
    entry = saturation_entry(ModePlane, 1'b0, 2, 12);
    entry.steer_sin = 16'sh7FFF;
    entry.steer_cos = 16'sh7FFF;
    entry.origin_x = WordLow;
    entry.origin_z = WordLow;
    entry.origin_step_x = 16'sh8000;
    entry.origin_step_z = 16'sh8000;
    entry.dir_sin = '0;
    entry.dir_cos = 16'sh8000;
    entry.aperture_first = 7'(NumElements - 1);
    saturation_run("plane wave held low", entry, 8);

    // the same steering from a cascade reference at the low limit, lines going up
    cfg.group_delay2 = GroupDelay2Reset;
    entry = saturation_entry(ModePlane, 1'b1, 2, 16);
    entry.ctrl.cascade_ref = 1'b1;
    entry.tx_ref = WordLow;
    entry.steer_sin = 16'sh7FFF;
    entry.steer_cos = 16'sh7FFF;
    entry.origin_x = WordHigh;
    entry.origin_z = WordHigh;
    entry.dir_sin = 16'(q15(0.6));
    entry.dir_cos = 16'(q15(0.8));
    entry.start_range = 32'(spu_word(8000.0));
    saturation_run("plane wave held high", entry, 5);

    // a focus at the low x limit and z = 0, 16384 spu behind the line origin along the line
    entry = saturation_entry(ModeFocused, 1'b1, 1, 16);
    entry.origin_x = WordHigh;
    entry.origin_z = WordHigh;
    entry.tx_x = WordLow;
    entry.dir_sin = 16'(q15(0.6));
    entry.dir_cos = 16'(q15(0.8));
    entry.start_range = 32'(spu_word(100.0));
    saturation_run("sign change behind the origin", entry, 1);

    // Two firing elements 4.15 spu apart under a focus at 8000 spu, and a line across the
    // beam 4000 spu above it. The zone is 2.08 spu long and would rise at 3855, so it rises
    // at the slope limit. Started 209 spu before the zone, its value at r_0 passes
    // -32768 spu, while no sample reaches the zone.
    entry = steep_entry(8000.0, 3000.0, 2790.0);
    saturation_run("focal zone value at r_0 held low", entry, 0);

    // A line across the whole aperture's beam at 23170 spu from a focus at the low corner,
    // started 20 spu before the zone's far end. The zone's value at r_0 passes 32768 spu.
    entry = saturation_entry(ModeFocused, 1'b1, 1, 24);
    entry.aperture_first = 7'd1;
    entry.aperture_last = 7'(NumElements - 2);
    entry.tx_x = WordLow;
    entry.tx_z = WordLow;
    entry.origin_x = WordHigh;
    entry.origin_z = WordHigh;
    entry.dir_sin = 16'sh5A82;
    entry.dir_cos = 16'shA57E;
    entry.start_range = 32'(spu_word(340.0));
    saturation_run("focal zone value at r_0 held high", entry, 4);

    // Line 1 runs along x, tilted by 2^-30. The zone end through element 10, level with the
    // focus, lies past the divider's range, and the end through element 1, one table unit
    // lower, lies 8 x 10^8 spu away, so the offset of the nearer end from r_0 is held.
    linear_layout(63.5);
    elem_x_word[1] = spu_word(-2671.0);
    elem_z_word[1] = -1;
    elem_x_word[10] = spu_word(4700.0);
    write_layout();
    load_layout();
    for (int side = -1; side <= 1; side += 2) begin
      entry = saturation_entry(ModeFocused, 1'b1, 2, 12);
      entry.aperture_first = 7'd1;
      entry.aperture_last = 7'd10;
      entry.tx_x = spu_word(2700.0);
      entry.origin_x = spu_word(2700.0);
      entry.origin_z = spu_word(4000.0 * side);
      entry.dir_sin = 16'sh8000;
      entry.dir_cos = 16'sh7FFF;
      entry.dir_step_sin = -16'sd32766;
      entry.dir_step_cos = 16'sh7FFF;
      entry.start_range = 32'(spu_word(50.0));
      saturation_run(side < 0 ? "zone ends far ahead" : "zone ends far behind", entry, 2);
    end
    worst_error = overall_worst;
  endtask


  initial begin
    int kind;
    int seed;
    int steep_events;
    if (!$value$plusargs("layouts=%d", layouts)) layouts = DefaultLayouts;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    else void'($urandom(20240917));
    cfg = '0;
    cfg.sound_scale = SoundScaleReset;
    cfg.nco_increment = NcoIncrementReset;
    cfg.group_delay2 = GroupDelay2Reset;
    cfg.group_delay4 = GroupDelay4Reset;
    table_req = '0;
    element_map = '0;
    load_start = 1'b0;
    next_event = '0;
    prepare = 1'b0;
    tx_ref = '0;
    fire = 1'b0;
    tc = '0;
    tc_valid = 1'b0;
    slot = '0;
    repeat (4) @(negedge clk_i);
    rst_ni = 1'b1;

    // reset contents and unmapped words
    table_check(4 * 5, 32'h0);
    table_check(4 * 100 + 2, 32'h0);
    begin
      logic [31:0] rdata;
      bit error;
      table_access(1'b0, 700, '0, rdata, error);
      if (!error) $fatal(1, "word beyond the element table answered without error");
    end

    if ($test$plusargs("saturate")) begin
      layouts = 0;
      run_saturation();
    end else if ($test$plusargs("steep_zone")) begin
      layouts = 0;
      run_steep_zones();
    end else if ($value$plusargs("steep_random=%d", steep_events)) begin
      layouts = 0;
      run_steep_random(steep_events);
    end else begin
      // directed focal zone on a linear array at the reset sound speed
      linear_layout(63.5);
      write_layout();
      load_layout();
      focal_zone_event();
      // The interpolated transmit distance rises faster than the range inside the zone
      // (slope 1.11 here), so the reference itself steps by slightly more than one
      // sample. The design must follow it, where a jump at the focus would be 14 spu.
      $display("focal zone: worst error %f, largest step %0d/64 sample, reference %f", worst_error,
               max_step, max_reference_step);
      if (real'(max_step) > max_reference_step + 2.0 || max_step > 80) begin
        $fatal(1, "delay step of %0d/64 sample across the focal zone", max_step);
      end
      far_zone_event();
      $display("far zone end at %f spu: worst error %f", ev_zone_hi[0], worst_error);
      foot_zone_event();
      $display("zone end on the focus foot at %f spu: worst error %f", ev_zone_hi[0], worst_error);
      near_foot_zone_event();
      $display("zone end just past the focus foot at %f spu: worst error %f", ev_zone_hi[0],
               worst_error);

      // random layouts
      for (int n = 0; n < layouts; n++) begin
        kind = irand(0, 2);
        cfg.sound_scale = ScaleW'($rtoi(1048576.0 * 21250.0 / urand(1400.0, 1650.0) + 0.5));
        cfg.lens_delay = LensW'(($urandom % 2 == 1) ? irand(0, 65535) : irand(0, 2000));
        cfg.nco_increment = $urandom;
        cfg.group_delay2 = GroupDelayW'(irand(0, 4095));
        cfg.group_delay4 = GroupDelayW'(irand(0, 4095));
        make_layout(kind);
        write_layout();
        load_layout();
        for (int k = 0; k < EventsPerLayout; k++) random_event(kind);
        if (n % 200 == 199) begin
          $display("%0d layouts, %0d words, worst error %f", n + 1, words_checked, worst_error);
        end
      end

      // cascaded plane waves at -10 and +10 degrees on both halves of a
      // 256-element probe, then a diverging wave from a reference below zero
      overall_worst = worst_error;
      cfg.sound_scale = SoundScaleReset;
      cfg.lens_delay = LensW'(400);
      for (int half = 0; half < 2; half++) begin
        linear_layout(127.5 - real'(NumElements * half));
        write_layout();
        load_layout();
        for (int side = -1; side <= 1; side += 2) begin
          worst_error = 0.0;
          cascade_plane_event(10.0 * side);
          $display("cascade half %0d at %0d degrees, TX_REF %0d: worst error %f", half, 10 * side,
                   $signed(next_event.entry.tx_ref), worst_error);
          if (worst_error > overall_worst) overall_worst = worst_error;
        end
      end
      begin
        event_entry_t entry;
        entry = next_event.entry;
        entry.ctrl.mode = ModeDiverging;
        entry.tx_x = mm_word(2.0);
        entry.tx_z = mm_word(-15.0);
        entry.tx_ref = 32'(mm_word(-1.0));
        worst_error = 0.0;
        run_event(entry, 200, irand(-6, 12), 1'b0, 1'b1);
        $display("diverging, TX_REF %0d: worst error %f", $signed(entry.tx_ref), worst_error);
        if (worst_error > overall_worst) overall_worst = worst_error;
      end
      worst_error = overall_worst;
    end

    $display(
        "layouts %0d, events %0d, words %0d, out-of-window words %0d, beats %0d, table reads %0d",
        layouts, events_run, words_checked, oow_seen, beats_checked, table_checks);
    $display("worst |D - 64 tau| = %f (1/64 sample), longest preparation %0d cycles", worst_error,
             prep_cycles_max);
    $display("longest preparation from prepare_i %0d cycles", prep_total_max);
    if (prep_total_max > PrepBudget)
      $fatal(1, "longest preparation %0d cycles from prepare_i, beyond the budget of %0d", prep_total_max,
             PrepBudget);
    $display("D differs from floor(64 tau + 1/2) on %0d of %0d words (%.4f%%)", words_rounded_apart,
             words_checked, 100.0 * real'(words_rounded_apart) / real'(words_checked));
    $display("worst distance of 64 tau from a half-integer where D rounds apart: %f (window %f)",
             worst_apart_distance, EitherWayWindow);
    $display("words with D at a limit %0d, with the tap index held %0d", delay_held_words,
             index_held_words);
    for (int r = 0; r < NumRules; r++) begin
      $display("  %s: %0d of %0d words (%.4f%%)", RuleName[r], rule_apart[r], rule_words[r],
               rule_words[r] == 0 ? 0.0 : 100.0 * real'(rule_apart[r]) / real'(rule_words[r]));
    end
    if (delay_faults != 0) begin
      $fatal(1, "%0d delay words break the rule of the specification", delay_faults);
    end
    if (100.0 * real'(words_rounded_apart) > RoundingApartLimit * real'(words_checked)) begin
      $fatal(1, "D rounds apart from the rule on more than %.2f%% of words", RoundingApartLimit);
    end

    $display("TEST PASSED");
    $finish;
  end

endmodule
