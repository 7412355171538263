`timescale 1ns / 1ps

module tb_apod_gen;
  import rkb_pkg::*;

  localparam longint Watchdog = 3000000;
  localparam real Half = 4096.0;
  localparam real IndexTolerance = 1.0 / 4096.0;
  localparam real CosineTolerance = 1.0 / 4096.0;
  localparam int unsigned PrepLimit = 1000;
  localparam int unsigned FireToSlot = 70;
  localparam int unsigned NumSets = 2;
  localparam logic [GainW-1:0] GainUnity = 16'd16384;

  typedef int unsigned uint_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.176 clk = ~clk;

  cfg_t cfg;
  table_req_t table_req;
  table_rsp_t table_rsp;
  geo_beat_t geo;
  event_t next_event;
  logic prepare;
  logic prep_done;
  logic fire;
  slot_t slot;
  weight_vec_t weight;
  gain_vec_t gain;

  rkb_apod_gen dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .cfg_i      (cfg),
      .table_req_i(table_req),
      .table_rsp_o(table_rsp),
      .geo_i      (geo),
      .event_i    (next_event),
      .prepare_i  (prepare),
      .prep_done_o(prep_done),
      .fire_i     (fire),
      .slot_i     (slot),
      .weight_o   (weight),
      .gain_o     (gain)
  );

  // cycle count and watchdog
  longint cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) $fatal(1, "watchdog expired");
  end

  // fixed-seed generator
  int unsigned seed = 32'h1234_5678;

  function automatic int unsigned rand32();
    seed ^= seed << 13;
    seed ^= seed >> 17;
    seed ^= seed << 5;
    return seed;
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'(rand32() % uint_t'(high - low + 1));
  endfunction

  function automatic real rand_real(real low, real high);
    return low + (high - low) * real'(rand32()) / 4294967296.0;
  endfunction

  // session state: probe, map, dead mask, windows
  int window_table[NumWindows][WindowTaps];
  longint elem_raw_x[NumChannels];
  longint elem_raw_z[NumChannels];
  int elem_nx[NumChannels];
  int elem_nz[NumChannels];
  int channel_element[NumChannels];
  bit dead[NumChannels];
  longint end_raw[4];
  int sound_scale;
  int gain_max;
  real probe_radius;

  // The line weights stay at zero for the sessions without rtb firings, which must
  // not see them.
  int line_weight[MaxLines];

  // events: one set is current, the other prepared
  typedef struct {
    int lines;
    bit ch128;
    bit dec4;
    int window;
    int count;
    int fnum;
    int cutoff;
    longint start_range;
    longint surface_range;
    longint origin_x;
    longint origin_z;
    longint step_x;
    longint step_z;
    real dir_cos[MaxLines];
    real dir_sin[MaxLines];
    bit held[MaxLines];
    bit rtb;
  } model_event_t;

  model_event_t model[NumSets];
  int current_set = 0;

  // statistics
  int unsigned checked_weights = 0;
  int unsigned live_weights = 0;
  int unsigned index_boundary = 0;
  int unsigned cutoff_boundary = 0;
  int unsigned checked_gains = 0;
  int unsigned gain_boundary = 0;
  int unsigned gain_limited = 0;
  int unsigned gain_renormalized = 0;
  int unsigned dead_in_aperture = 0;
  int unsigned directivity_zero = 0;
  int unsigned errors = 0;
  int unsigned max_prep_cycles = 0;
  int unsigned held_live = 0;
  int unsigned held_gains = 0;
  int unsigned rtb_gains = 0;
  int unsigned rtb_edge_weights[4] = '{0, 0, 0, 0};
  int unsigned rtb_limited = 0;
  int unsigned rtb_clear_gains = 0;

  task automatic fail(string message);
    $display("ERROR %s", message);
    errors++;
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  // specification model
  localparam real DirectionMax = 2.0 - 1.0 / 1073741824.0;
  localparam real EndOffsetMax = 32768.0 - 1.0 / 16777216.0;

  // saturation of a model value to a register range
  function automatic real hold(real value, real low, real high);
    if (value > high) return high;
    if (value < low) return low;
    return value;
  endfunction

  function automatic longint convert(longint value);
    longint product;
    longint rounded;
    product = value * longint'(sound_scale);
    rounded = (product + (longint'(1) <<< 17)) >>> 18;
    if (rounded > (longint'(1) <<< (GeoW - 1)) - 1) rounded = (longint'(1) <<< (GeoW - 1)) - 1;
    if (rounded < -(longint'(1) <<< (GeoW - 1))) rounded = -(longint'(1) <<< (GeoW - 1));
    return rounded;
  endfunction

  function automatic real spu(longint value);
    return real'(convert(value)) / Half;
  endfunction

  function automatic real range_at(int set, int depth);
    return spu(model[set].start_range) + real'(depth) * (model[set].dec4 ? 1.0 : 0.5);
  endfunction

  function automatic real origin_x(int set, int line);
    return (real'(convert(model[set].origin_x)) + real'(line) * real'(convert(model[set].step_x))) /
        Half;
  endfunction

  function automatic real origin_z(int set, int line);
    return (real'(convert(model[set].origin_z)) + real'(line) * real'(convert(model[set].step_z))) /
        Half;
  endfunction

  // window position 32 (1 + q / a) of a lateral offset q
  function automatic real window_position(int set, int depth, real offset);
    real aperture;
    if (model[set].fnum == 0) return 32.0;
    aperture = (range_at(set, depth) - spu(model[set].surface_range)) /
        (2.0 * real'(model[set].fnum) / 16.0);
    return 32.0 * (1.0 + offset / aperture);
  endfunction

  function automatic real lateral(int set, int line, real x, real z);
    return (x - origin_x(set, line)) * model[set].dir_cos[line] -
        (z - origin_z(set, line)) * model[set].dir_sin[line];
  endfunction

  function automatic real magnitude(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  function automatic int floor_int(real value);
    real f;
    f = $floor(value);
    if (f > 1.0e6) return 1000000;
    if (f < -1.0e6) return -1000000;
    return int'(f);
  endfunction

  function automatic bit near_integer(real value);
    return (magnitude(value - $floor(value + 0.5)) < IndexTolerance);
  endfunction

  function automatic int tap(int set, int index);
    if (index < 0 || index >= int'(WindowTaps)) return 0;
    return window_table[model[set].window][index];
  endfunction

  // index on the other side of a nearby integer
  function automatic int other_side(real position);
    return (position - $floor(position) < 0.5) ? floor_int(position) - 1 : floor_int(position) + 1;
  endfunction

  typedef int accept_t[4];

  // accepted weights, more than one only near an index or cutoff boundary
  function automatic void expect_weight(input int set, input int line, input int depth,
                                        input int channel, output accept_t accept,
                                        output bit index_edge, output bit cutoff_edge);
    int  element;
    real px;
    real pz;
    real position;
    real point_x;
    real point_z;
    real edge_x;
    real edge_z;
    real length;
    real cosine;
    real limit;
    int  index;
    int  alternative;
    bit  pass;
    bit  flipped;
    element = channel_element[channel];
    accept = '{0, 0, 0, 0};
    index_edge = 1'b0;
    cutoff_edge = 1'b0;
    if (range_at(set, depth) <= spu(model[set].surface_range)) return;
    px = spu(elem_raw_x[element]);
    pz = spu(elem_raw_z[element]);
    position = window_position(set, depth, lateral(set, line, px, pz));
    index = floor_int(position);
    if (dead[element]) begin
      if (tap(set, index) != 0) dead_in_aperture++;
      return;
    end
    index_edge = near_integer(position);
    alternative = index_edge ? other_side(position) : index;

    // directivity
    point_x = origin_x(set, line) + range_at(set, depth) * model[set].dir_sin[line];
    point_z = origin_z(set, line) + range_at(set, depth) * model[set].dir_cos[line];
    edge_x = point_x - px;
    edge_z = point_z - pz;
    length = $sqrt(edge_x * edge_x + edge_z * edge_z);
    limit = real'(model[set].cutoff) / 32768.0;
    cosine = (real'(elem_nx[element]) * edge_x + real'(elem_nz[element]) * edge_z) / 32768.0;
    pass = !(cosine < limit * length);
    if (length > 0.0 && magnitude(cosine / length - limit) < CosineTolerance) cutoff_edge = 1'b1;
    if (length < 1.0 / 256.0) cutoff_edge = 1'b1;
    if (!pass && tap(set, index) != 0) directivity_zero++;

    accept[0] = pass ? tap(set, index) : 0;
    accept[1] = pass ? tap(set, alternative) : 0;
    flipped   = cutoff_edge ? !pass : pass;
    accept[2] = flipped ? tap(set, index) : 0;
    accept[3] = flipped ? tap(set, alternative) : 0;
  endfunction

  function automatic int gain_rule(int set, int low, int high);
    longint total;
    longint in_sum;
    longint quotient;
    int k_low;
    int k_high;
    k_low  = (low < 0) ? 0 : low;
    k_high = (high > 63) ? 63 : high;
    if (k_low == 0 && k_high == 63) return 16384;
    if (k_low > k_high) return 16384;
    total  = 0;
    in_sum = 0;
    for (int k = 0; k < int'(WindowTaps); k++) begin
      total += tap(set, k);
      if (k >= k_low && k <= k_high) in_sum += tap(set, k);
    end
    if (in_sum == 0) return 16384;
    quotient = (16384 * total) / in_sum;
    return (quotient > gain_max) ? gain_max : int'(quotient);
  endfunction

  // held_change marks a gain where a saturated end offset gives another gain than the exact one
  function automatic void expect_gain(input int set, input int line, input int depth,
                                      output accept_t accept, output bit near_edge,
                                      output bit held_change);
    real offset;
    real position[2];
    real free_position[2];
    real low;
    real high;
    int k_low[2];
    int k_high[2];
    int free_gain;
    bit held;
    accept = '{16384, 16384, 16384, 16384};
    near_edge = 1'b0;
    held_change = 1'b0;
    held = 1'b0;
    if (line >= model[set].lines) return;
    if (range_at(set, depth) <= spu(model[set].surface_range)) return;
    for (int e = 0; e < 2; e++) begin
      offset = lateral(set, line, spu(end_raw[2*e]), spu(end_raw[2*e+1]));
      position[e] = window_position(set, depth, hold(offset, -32768.0, EndOffsetMax));
      free_position[e] = window_position(set, depth, offset);
      if (position[e] != free_position[e]) held = 1'b1;
    end
    low = (position[0] < position[1]) ? position[0] : position[1];
    high = (position[0] < position[1]) ? position[1] : position[0];
    k_low[0] = floor_int(low);
    k_high[0] = floor_int(high);
    k_low[1] = near_integer(low) ? other_side(low) : k_low[0];
    k_high[1] = near_integer(high) ? other_side(high) : k_high[0];
    near_edge = near_integer(low) || near_integer(high);
    for (int i = 0; i < 4; i++) begin
      accept[i] = gain_rule(set, k_low[i/2], k_high[i%2]);
    end

    if (held) begin
      low = (free_position[0] < free_position[1]) ? free_position[0] : free_position[1];
      high = (free_position[0] < free_position[1]) ? free_position[1] : free_position[0];
      free_gain = gain_rule(set, floor_int(low), floor_int(high));
      held_change = !(free_gain inside {accept[0], accept[1], accept[2], accept[3]});
    end
  endfunction

  // g' = rnd(g w, 15) of a line of an rtb firing
  function automatic int weighted_gain(int gain_value, int weight);
    return int'((longint'(gain_value) * longint'(weight) + 16384) >>> 15);
  endfunction

  // driving
  task automatic tick(int count = 1);
    repeat (count) @(negedge clk);
  endtask

  task automatic table_access(bit write, int index, int data, output int rdata, output bit error);
    int waited;
    table_req.valid = 1'b1;
    table_req.write = write;
    table_req.table_id = TableWindow;
    table_req.index = 12'(index);
    table_req.wdata = data;
    waited = 0;
    do begin
      tick();
      waited++;
      if (waited > 8) $fatal(1, "table access not answered");
    end while (!table_rsp.ready);
    rdata = table_rsp.rdata;
    error = table_rsp.error;
    table_req = '0;
  endtask

  task automatic load_windows();
    int rdata;
    bit error;
    for (int w = 0; w < int'(NumWindows); w++) begin
      for (int k = 0; k < int'(WindowTaps); k++) begin
        case (w)
          0: window_table[w][k] = 1000 + 400 * k;
          1:
          window_table[w][k] = int'(32000.0 * $sin(3.14159265358979 * (real'(k) + 0.5) / 64.0) *
                                    $sin(3.14159265358979 * (real'(k) + 0.5) / 64.0)) + k;
          2: window_table[w][k] = (k < 6 || k > 57) ? 0 : 500 + 300 * k;
          default: window_table[w][k] = rand_range(0, 32767);
        endcase
        table_access(1'b1, 64 * w + k, window_table[w][k], rdata, error);
        if (error) $fatal(1, "window write answered an error");
      end
    end
    for (int i = 0; i < 16; i++) begin
      int w;
      int k;
      w = rand_range(0, 3);
      k = rand_range(0, 63);
      table_access(1'b0, 64 * w + k, 0, rdata, error);
      if (error || rdata != window_table[w][k]) begin
        fail($sformatf("window read %0d/%0d gave %0d", w, k, rdata));
      end
    end
  endtask

  task automatic check_table_edges();
    int rdata;
    bit error;
    table_access(1'b1, 64 * 3 + 5, 32'h0000_FFFF, rdata, error);
    table_access(1'b0, 64 * 3 + 5, 0, rdata, error);
    if (rdata != 32767) begin
      fail($sformatf("weight above full scale read back as %0d", rdata));
    end
    table_access(1'b1, 64 * 3 + 5, window_table[3][5], rdata, error);
    table_access(1'b0, 256, 0, rdata, error);
    if (!error || rdata != 0) begin
      fail($sformatf("index beyond the table answered without error"));
    end
    // other tables are not answered
    table_req.valid = 1'b1;
    table_req.write = 1'b0;
    table_req.table_id = TableElement;
    table_req.index = 12'd3;
    repeat (4) begin
      tick();
      if (table_rsp != '0) begin
        fail($sformatf("response to another table"));
      end
    end
    table_req = '0;
  endtask

  // probe geometry
  typedef enum int {
    ProbeLinear,
    ProbeConvex,
    ProbePhased,
    ProbeScatter
  } probe_e;

  task automatic make_probe(probe_e kind, bit permute);
    real pitch;
    real radius;
    real angle;
    real step;
    int  swap_with;
    int  keep;
    pitch = rand_real(200.0, 320.0);
    radius = rand_real(30.0, 60.0) * 1024.0;
    probe_radius = radius;
    step = rand_real(0.3, 0.6) * 3.14159265358979 / 180.0;
    for (int e = 0; e < int'(NumChannels); e++) begin
      unique case (kind)
        ProbeLinear: begin
          elem_raw_x[e] = longint'($floor((real'(e) - 63.5) * pitch + 0.5));
          elem_raw_z[e] = 0;
          elem_nx[e] = 0;
          elem_nz[e] = 32767;
        end
        ProbeConvex: begin
          angle = (real'(e) - 63.5) * step;
          elem_raw_x[e] = longint'($floor(radius * $sin(angle) + 0.5));
          elem_raw_z[e] = longint'($floor(radius * $cos(angle) - radius + 0.5));
          elem_nx[e] = int'($floor(32767.0 * $sin(angle) + 0.5));
          elem_nz[e] = int'($floor(32767.0 * $cos(angle) + 0.5));
        end
        ProbePhased: begin
          elem_raw_x[e] = longint'($floor((real'(e % 64) - 31.5) * pitch * 0.5 + 0.5));
          elem_raw_z[e] = 0;
          elem_nx[e] = 0;
          elem_nz[e] = 32767;
        end
        default: begin
          elem_raw_x[e] = rand_range(-40000, 40000);
          elem_raw_z[e] = rand_range(-3000, 3000);
          angle = rand_real(-0.4, 0.4);
          elem_nx[e] = int'($floor(32767.0 * $sin(angle) + 0.5));
          elem_nz[e] = int'($floor(32767.0 * $cos(angle) + 0.5));
        end
      endcase
      channel_element[e] = e;
      dead[e] = 1'b0;
    end
    if (permute) begin
      for (int c = 0; c < int'(NumChannels); c++) begin
        swap_with = rand_range(0, int'(NumChannels) - 1);
        keep = channel_element[c];
        channel_element[c] = channel_element[swap_with];
        channel_element[swap_with] = keep;
      end
    end
    for (int i = 0; i < 3; i++) dead[rand_range(0, 127)] = 1'b1;
    end_raw[0] = elem_raw_x[0];
    end_raw[1] = elem_raw_z[0];
    end_raw[2] = elem_raw_x[kind==ProbePhased?63 : 127];
    end_raw[3] = elem_raw_z[kind==ProbePhased?63 : 127];
  endtask

  task automatic load_session(int scale, int limit);
    sound_scale = scale;
    gain_max = limit;
    cfg = '0;
    cfg.sound_scale = ScaleW'(scale);
    cfg.gain_max = GainW'(limit);
    for (int l = 0; l < int'(MaxLines); l++) cfg.line_weight[l] = LineWeightW'(line_weight[l]);
    cfg.probe_end0_x = 32'(end_raw[0]);
    cfg.probe_end0_z = 32'(end_raw[1]);
    cfg.probe_end1_x = 32'(end_raw[2]);
    cfg.probe_end1_z = 32'(end_raw[3]);
    for (int e = 0; e < int'(NumChannels); e++) cfg.dead_mask[e] = dead[e];
    tick();
    for (int c = 0; c < int'(NumChannels); c++) begin
      int e;
      e = channel_element[c];
      geo.valid = 1'b1;
      geo.channel = ChannelW'(c);
      geo.element = ElementW'(e);
      geo.x = GeoW'(convert(elem_raw_x[e]));
      geo.z = GeoW'(convert(elem_raw_z[e]));
      geo.normal_x = 16'(elem_nx[e]);
      geo.normal_z = 16'(elem_nz[e]);
      tick();
    end
    geo = '0;
    tick(4);
  endtask

  // -6801 in 1/1024 mm, the cascade reference of a 256-element probe steered by 10 degrees
  localparam logic signed [31:0] NegativeTxRef = 32'shFFFF_E56F;
  int cascade_ref_events = 0;

  // event entry from the model fields
  function automatic event_t encode_event(model_event_t m, int dir_cos, int dir_sin, int step_cos,
                                          int step_sin);
    event_t ev;
    ev = '0;
    ev.entry.ctrl.lines = LineCountW'(m.lines);
    ev.entry.ctrl.ch128 = m.ch128;
    ev.entry.ctrl.dec4 = m.dec4;
    ev.entry.ctrl.window = 2'(m.window);
    ev.entry.ctrl.rtb = m.rtb;
    ev.entry.ctrl.mode = ModeFocused;
    ev.entry.depth_count = DepthCountW'(m.count);
    ev.entry.origin_x = 32'(m.origin_x);
    ev.entry.origin_z = 32'(m.origin_z);
    ev.entry.origin_step_x = 16'(m.step_x);
    ev.entry.origin_step_z = 16'(m.step_z);
    ev.entry.dir_cos = 16'(dir_cos);
    ev.entry.dir_sin = 16'(dir_sin);
    ev.entry.dir_step_cos = 16'(step_cos);
    ev.entry.dir_step_sin = 16'(step_sin);
    ev.entry.start_range = 32'(m.start_range);
    ev.entry.surface_range = 32'(m.surface_range);
    ev.entry.fnum = 8'(m.fnum);
    ev.entry.cos_cutoff = 16'(m.cutoff);
    ev.entry.tx_x = 32'(rand32());
    ev.entry.angle = 16'(rand32());

    // The apodization does not depend on the transmit reference. Every event
    // with an odd line count is a cascaded plane wave with TX_REF below zero,
    // which must leave the weights and gains unchanged.
    if (m.lines % 2 == 1) begin
      ev.entry.ctrl.mode = ModePlane;
      ev.entry.ctrl.cascade_ref = 1'b1;
      ev.entry.tx_ref = NegativeTxRef;
      cascade_ref_events++;
    end
    return ev;
  endfunction

  // Lines from a virtual apex far behind a linear probe. The elements are
  // thousands of spu from the line origin while the aperture near the surface
  // is a few spu, so the low slope bits move the index by more than the
  // allowance at an index boundary.
  localparam int ApexDepth = 500000;
  bit apex_lines = 1'b0;
  int unsigned apex_live = 0;

  // rtb bit of the events made: none, every event, or every other event
  typedef enum int {
    RtbNone,
    RtbAll,
    RtbAlternate
  } rtb_pattern_e;

  rtb_pattern_e rtb_pattern = RtbNone;
  int rtb_count = 0;

  // random event for a probe
  task automatic make_event(probe_e kind, int set, bit edge_beam, output event_t ev);
    model_event_t m;
    real angle;
    real angle_step;
    int dir_cos;
    int dir_sin;
    int step_cos;
    int step_sin;
    int capacity;
    m.dec4   = rand_range(0, 1) == 1;
    m.ch128  = (kind == ProbePhased) ? 1'b0 : (rand_range(0, 3) != 0);
    capacity = (m.dec4 ? 32 : 16) / (m.ch128 ? 2 : 1);
    if (capacity > int'(MaxLines)) capacity = int'(MaxLines);
    m.lines  = rand_range(1, capacity);
    m.window = rand_range(0, 3);
    if (rand_range(0, 2) == 0) m.window = 0;
    m.count = rand_range(10, 40);
    m.fnum  = (rand_range(0, 15) == 0) ? rand_range(0, 8) : rand_range(12, 64);
    case (rand_range(
        0, 3
    ))
      0: m.cutoff = 0;
      1: m.cutoff = 16384;
      2: m.cutoff = 28378;
      default: m.cutoff = rand_range(0, 34000);
    endcase
    angle = 0.0;
    angle_step = 0.0;
    m.step_x = 0;
    m.step_z = 0;
    m.origin_z = 0;
    m.surface_range = 0;
    m.start_range = rand_range(0, 60 * 1024);
    unique case (kind)
      ProbeLinear, ProbeScatter: begin
        m.origin_x = (kind == ProbeLinear) ?
            rand_range(int'(elem_raw_x[0]), int'(elem_raw_x[127])) : rand_range(-30000, 30000);
        m.step_x = rand_range(-400, 400);
        if (rand_range(0, 1) == 1) angle = rand_real(-0.35, 0.35);
        if (rand_range(0, 3) == 0) angle_step = rand_real(-0.02, 0.02);
        if (rand_range(0, 2) == 0) m.surface_range = rand_range(0, 3000);
      end
      ProbeConvex: begin
        m.origin_x = 0;
        m.origin_z = -longint'($floor(probe_radius + 0.5));
        angle = rand_real(-0.5, 0.2);
        angle_step = rand_real(0.002, 0.03);
        m.surface_range = -m.origin_z;
        m.start_range = m.surface_range + rand_range(-2000, 40 * 1024);
      end
      default: begin
        m.origin_x = 0;
        angle = rand_real(-0.7, 0.0);
        angle_step = rand_real(0.01, 0.08);
      end
    endcase
    if (apex_lines) begin
      m.origin_x = rand_range(int'(elem_raw_x[32]), int'(elem_raw_x[95]));
      m.origin_z = -ApexDepth;
      m.step_x = 0;
      angle = rand_real(-0.012, 0.012);
      angle_step = rand_real(-0.0015, 0.0015);
      m.surface_range = ApexDepth;
      m.start_range = ApexDepth + rand_range(200, 400);
      m.lines = capacity;
      m.count = rand_range(30, 40);
      m.fnum = rand_range(128, 255);
      m.cutoff = 0;
      m.window = 0;
    end
    if (edge_beam) begin
      m.origin_x = elem_raw_x[127] + rand_range(-600, 600);
      m.step_x = rand_range(0, 300);
      angle = 0.0;
      angle_step = 0.0;
      m.surface_range = 0;
      m.start_range = rand_range(0, 4000);
      m.fnum = rand_range(16, 40);
      m.cutoff = rand_range(0, 1) ? 0 : 16384;
      m.window = rand_range(0, 1) ? 0 : 3;
    end
    dir_cos  = int'($floor(32767.0 * $cos(angle) + 0.5));
    dir_sin  = int'($floor(32767.0 * $sin(angle) + 0.5));
    step_cos = int'($floor(32767.0 * $cos(angle_step) + 0.5));
    step_sin = int'($floor(32767.0 * $sin(angle_step) + 0.5));
    unique case (rtb_pattern)
      RtbAll: m.rtb = 1'b1;
      RtbAlternate: m.rtb = (rtb_count % 2 == 0);
      default: m.rtb = 1'b0;
    endcase
    rtb_count++;
    set_event(m, set, dir_cos, dir_sin, step_cos, step_sin, ev);
  endtask

  // line directions from the Q1.15 words, then the entry
  task automatic set_event(input model_event_t m, input int set, input int dir_cos,
                           input int dir_sin, input int step_cos, input int step_sin,
                           output event_t ev);
    real cos_free;
    real sin_free;
    m.dir_cos[0] = real'(dir_cos) / 32768.0;
    m.dir_sin[0] = real'(dir_sin) / 32768.0;
    m.held[0] = 1'b0;
    for (int l = 1; l < int'(MaxLines); l++) begin
      cos_free = m.dir_cos[l-1] * real'(step_cos) / 32768.0
               - m.dir_sin[l-1] * real'(step_sin) / 32768.0;
      sin_free = m.dir_sin[l-1] * real'(step_cos) / 32768.0
               + m.dir_cos[l-1] * real'(step_sin) / 32768.0;
      m.dir_cos[l] = hold(cos_free, -2.0, DirectionMax);
      m.dir_sin[l] = hold(sin_free, -2.0, DirectionMax);
      m.held[l] = m.held[l-1] || (m.dir_cos[l] != cos_free) || (m.dir_sin[l] != sin_free);
    end

    model[set] = m;
    ev = encode_event(m, dir_cos, dir_sin, step_cos, step_sin);
  endtask

  // a dead element at the aperture centre of line 0
  task automatic kill_centre(int set);
    int  nearest;
    real best;
    real distance;
    nearest = 0;
    best = 1.0e30;
    for (int e = 0; e < int'(NumChannels); e++) begin
      distance = magnitude(real'(elem_raw_x[e] - model[set].origin_x)) +
          magnitude(real'(elem_raw_z[e] - model[set].origin_z));
      if (distance < best) begin
        best = distance;
        nearest = e;
      end
    end
    dead[nearest] = 1'b1;
  endtask

  // launched slots, checked at L + 20
  typedef struct {
    longint launch;
    int depth;
    int set;
    bit beam;
  } launch_t;

  launch_t launches[$];

  task automatic prepare_event(event_t ev);
    longint start;
    next_event = ev;
    prepare = 1'b1;
    tick();
    prepare = 1'b0;
    start   = cycle;
    while (!prep_done) begin
      tick();
      if (cycle - start > longint'(PrepLimit))
        $fatal(1, "preparation takes over %0d cycles", PrepLimit);
    end
    if (uint_t'(cycle - start) > max_prep_cycles) max_prep_cycles = uint_t'(cycle - start);
  endtask

  task automatic fire_event(int set);
    fire = 1'b1;
    current_set = set;
    tick();
    fire = 1'b0;
  endtask

  task automatic run_slots(int set, int leading);
    int gap_low;
    int gap_high;
    int dec;
    dec = model[set].dec4 ? 4 : 2;
    gap_low = 9 * dec;
    gap_high = 11 * dec;
    tick(FireToSlot);
    for (int s = 0; s < leading + model[set].count; s++) begin
      slot = '0;
      slot.valid = 1'b1;
      slot.beam = (s >= leading);
      slot.depth = DepthW'((s >= leading) ? s - leading : 0);
      slot.lines = LineCountW'(model[set].lines);
      slot.ch128 = model[set].ch128;
      slot.dec4 = model[set].dec4;
      slot.sample = SampleIdxW'(s);
      launches.push_back('{launch: cycle, depth: s - leading, set: set, beam: slot.beam});
      tick();
      slot = '0;
      tick(rand_range(gap_low, gap_high) - 1);
    end
  endtask

  // output checks
  localparam int EdgeWeights[4] = '{0, 1, 32767, 32768};
  gain_vec_t last_gain;
  bit gain_seen = 1'b0;

  always @(negedge clk) begin
    if (rst_n) begin
      automatic bit active = 1'b0;
      automatic launch_t at;
      automatic int t;
      automatic int line;
      automatic int phase;
      automatic int cycles;
      automatic accept_t accept;
      automatic bit index_edge;
      automatic bit cutoff_edge;
      automatic bit held_change;
      automatic bit gain_update = 1'b0;

      while (launches.size() > 0
             && cycle > launches[0].launch + longint'(GenWordOffset) + longint'(SlotLanesDec4)) begin
        void'(launches.pop_front());
      end
      foreach (launches[i]) begin
        if (launches[i].beam && cycle >= launches[i].launch + longint'(GenWordOffset)) begin
          at = launches[i];
          active = 1'b1;
        end
      end

      if (active) begin
        t = int'(cycle - at.launch - longint'(GenWordOffset));
        cycles = model[at.set].ch128 ? 2 * model[at.set].lines : model[at.set].lines;
        if (t == 0) gain_update = 1'b1;
      end

      // weights
      for (int k = 0; k < int'(NumLanes); k++) begin
        if (active && t < cycles) begin
          line  = model[at.set].ch128 ? t / 2 : t;
          phase = model[at.set].ch128 ? t % 2 : 0;
          expect_weight(at.set, line, at.depth, k + 64 * phase, accept, index_edge, cutoff_edge);
          checked_weights++;
          if (index_edge) index_boundary++;
          if (cutoff_edge) cutoff_boundary++;
          if (weight[k] != 0) live_weights++;
          if (weight[k] != 0 && apex_lines) apex_live++;
          if (weight[k] != 0 && model[at.set].held[line]) held_live++;
          if (!(int'(weight[k]) inside {accept[0], accept[1], accept[2], accept[3]})) begin
            fail($sformatf(
                 "cycle %0d depth %0d line %0d channel %0d weight %0d expected %0d",
                 cycle,
                 at.depth,
                 line,
                 k + 64 * phase,
                 weight[k],
                 accept[0]
                 ));
          end
        end else if (weight[k] != 0) begin
          fail($sformatf("cycle %0d lane %0d weight %0d outside a lane cycle", cycle, k, weight[k]
               ));
        end
      end

      // gains
      if (gain_update) begin
        for (int l = 0; l < int'(MaxLines); l++) begin
          expect_gain(at.set, l, at.depth, accept, index_edge, held_change);
          if (model[at.set].rtb) begin
            rtb_gains++;
            for (int w = 0; w < 4; w++) begin
              if (line_weight[l] == EdgeWeights[w] && accept[0] > 16384
                  && l < model[at.set].lines) begin
                rtb_edge_weights[w]++;
              end
            end
            if (accept[0] == gain_max && accept[0] > 16384 && line_weight[l] != 32768) begin
              rtb_limited++;
            end
            for (int i = 0; i < 4; i++) accept[i] = weighted_gain(accept[i], line_weight[l]);
          end else if (line_weight[l] != 32768) begin
            rtb_clear_gains++;
          end
          checked_gains++;
          if (index_edge) gain_boundary++;
          if (held_change) held_gains++;
          if (int'(gain[l]) == gain_max && accept[0] == gain_max) gain_limited++;
          if (gain[l] != GainUnity) gain_renormalized++;
          if (!(int'(gain[l]) inside {accept[0], accept[1], accept[2], accept[3]})) begin
            fail($sformatf(
                 "cycle %0d depth %0d line %0d gain %0d expected %0d",
                 cycle,
                 at.depth,
                 l,
                 gain[l],
                 accept[0]
                 ));
          end
        end
      end else if (gain_seen && gain != last_gain) begin
        fail($sformatf("cycle %0d gain changed outside a gain update", cycle));
      end
      last_gain = gain;
      gain_seen = 1'b1;
    end
  end

  // one session: probe, windows unchanged, several events with preparation overlapped
  task automatic run_session(probe_e kind, int events, bit edge_beam, int limit);
    event_t ev;
    event_t next;
    int set;
    make_probe(kind, rand_range(0, 1) == 1);
    set = 0;
    make_event(kind, set, edge_beam, ev);
    if (!edge_beam) kill_centre(set);
    load_session(14468987 + rand_range(-600000, 600000), limit);
    prepare_event(ev);
    for (int n = 0; n < events; n++) begin
      fire_event(set);
      if (n + 1 < events) begin
        // the next event is prepared while this one runs
        make_event(kind, 1 - set, edge_beam, next);
        fork
          begin
            tick(3);
            prepare_event(next);
          end
          run_slots(set, rand_range(0, 3));
        join
      end else begin
        run_slots(set, rand_range(0, 3));
      end
      tick(GenWordOffset + SlotLanesDec4 + 4);
      set = 1 - set;
    end
  endtask

  // saturating preparation
  localparam int ScaleMax = (1 << ScaleW) - 1;
  localparam longint WordMax = (longint'(1) <<< 31) - 1;
  localparam longint WordMin = -(longint'(1) <<< 31);
  localparam longint RangeMax = (longint'(1) <<< 32) - 1;
  localparam int SaturatingEvents = 5;
  int unsigned event_live[SaturatingEvents];

  task automatic saturating_event(
      input int set, input int lines, input int fnum, input longint origin_x,
      input longint origin_z, input longint step_x, input longint step_z, input longint start_range,
      input longint surface_range, input int dir_cos, input int dir_sin, input int step_cos,
      input int step_sin, output event_t ev);
    model_event_t m;
    m.lines = lines;
    m.ch128 = 1'b1;
    m.dec4 = 1'b1;
    m.window = 0;
    m.count = 24;
    m.fnum = fnum;
    m.cutoff = 16384;
    m.start_range = start_range;
    m.surface_range = surface_range;
    m.origin_x = origin_x;
    m.origin_z = origin_z;
    m.step_x = step_x;
    m.step_z = step_z;
    m.rtb = 1'b0;
    set_event(m, set, dir_cos, dir_sin, step_cos, step_sin, ev);
  endtask

  // At the largest SOUND_SCALE a word beyond 2^18 passes the 26-bit conversion range,
  // and the probe ends lie at both limits of x.
  // The first event aims its lines from an origin at the upper x limit back across the
  // probe. The second starts from the lower z limit with start and surface range at the
  // upper limit. Their weights depend on the saturated words. The third has a
  // DIRECTION_STEP of (-1, -1), which scales each direction by 1.41. Its two lines are
  // checked, and lines 4 to 15, which are prepared although the event does not use them,
  // reach the direction limit of 2 and probe-end offsets beyond 32768 spu.
  // The fourth uses 12 lines of that step from the probe centre. From line 4 on a
  // component reaches the limit, and lines 5, 8 and 11 point into the medium with
  // held directions of length 2.83, 2 and 2.83, so their weights follow the held values.
  // The fifth runs 16 lines from the lower x and z limits at F-number 1/16, where the
  // aperture half-width is about 36,000 spu. The upper probe end lies beyond 32768 spu
  // from lines 9 to 15, and their gains follow the held offset.
  task automatic run_saturation();
    event_t ev[SaturatingEvents];
    make_probe(ProbeLinear, 1'b0);
    end_raw = '{WordMin, 0, WordMax, 0};
    load_session(ScaleMax, 65535);
    saturating_event(0, 4, 16, WordMax, 3000, 0, 0, RangeMax, 0, 0, -32768, 32767, 0, ev[0]);
    prepare_event(ev[0]);
    for (int n = 0; n < SaturatingEvents; n++) begin
      int unsigned live_before;
      live_before = live_weights;
      fire_event(n % 2);
      if (n < SaturatingEvents - 1) begin
        // the model of a set is replaced only once its event has fired
        unique case (n)
          0: begin
            saturating_event(1, 4, 16, 0, WordMin, 0, 0, RangeMax, RangeMax, 32767, 0, 32767, 0,
                             ev[1]);
          end
          1: begin
            saturating_event(0, 2, 16, 0, 0, 32767, -32768, 2000, 0, 32767, 0, -32768, -32768,
                             ev[2]);
          end
          2: begin
            saturating_event(1, 12, 16, 0, 0, 0, 0, 2000, 0, 32767, 0, -32768, -32768, ev[3]);
          end
          default: begin
            saturating_event(0, 16, 1, WordMin, WordMin, -32768, 0, 144000, 0, 32767, -32768, 32767,
                             0, ev[4]);
          end
        endcase
        fork
          begin
            tick(3);
            prepare_event(ev[n+1]);
          end
          run_slots(n % 2, 1);
        join
      end else begin
        run_slots(n % 2, 1);
      end
      tick(GenWordOffset + SlotLanesDec4 + 4);
      event_live[n] = live_weights - live_before;
    end
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    cfg = '0;
    table_req = '0;
    geo = '0;
    next_event = '0;
    prepare = 1'b0;
    fire = 1'b0;
    slot = '0;
    tick(3);
    rst_n = 1'b1;
    tick(2);

    if (gain != {MaxLines{GainUnity}}) begin
      fail($sformatf("gain after reset is not unity"));
    end

    load_windows();
    check_table_edges();

    if ($test$plusargs("saturate")) begin
      run_saturation();
      tick(50);
      $display("weights checked %0d, non-zero %0d per event %0d %0d %0d %0d %0d", checked_weights,
               live_weights, event_live[0], event_live[1], event_live[2], event_live[3],
               event_live[4]);
      $display("non-zero weights of lines with a held direction %0d", held_live);
      $display("gains checked %0d, renormalized %0d, changed by a held probe-end offset %0d",
               checked_gains, gain_renormalized, held_gains);
      if (held_live == 0 || held_gains == 0) begin
        fail($sformatf("no weight of a held direction or no gain of a held offset was checked"));
      end
      if (event_live[0] == 0 || event_live[1] == 0 || event_live[2] == 0
          || gain_renormalized == 0) begin
        fail($sformatf("saturating events gave no live weight or no renormalized gain"));
      end
      if (errors != 0) $fatal(1, "%0d errors", errors);
      $display("TEST PASSED");
      $finish;
    end

    run_session(ProbeLinear, 6, 1'b0, 65535);
    run_session(ProbeLinear, 4, 1'b1, 65535);
    run_session(ProbeLinear, 4, 1'b1, 40000);
    run_session(ProbeConvex, 6, 1'b0, 65535);
    run_session(ProbePhased, 6, 1'b0, 30000);
    run_session(ProbeScatter, 4, 1'b0, 65535);
    run_session(ProbeLinear, 4, 1'b1, 16000);
    run_session(ProbeConvex, 4, 1'b0, 20000);
    run_session(ProbeLinear, 4, 1'b0, 15000);

    // random probes and limits
    for (int i = 0; i < 12; i++) begin
      run_session(probe_e'(rand_range(0, 3)), rand_range(2, 4), rand_range(0, 3) == 0, rand_range(
                  0, 1) ? 65535 : rand_range(12000, 65535));
    end

    // a preparation restarted before it is done
    begin
      event_t ev;
      make_probe(ProbeConvex, 1'b1);
      make_event(ProbeConvex, 0, 1'b0, ev);
      load_session(14468987, 65535);
      next_event = ev;
      prepare = 1'b1;
      tick();
      prepare = 1'b0;
      tick(rand_range(20, 300));
      make_event(ProbeConvex, 0, 1'b0, ev);
      prepare_event(ev);
      fire_event(0);
      run_slots(0, 0);
      tick(GenWordOffset + SlotLanesDec4 + 4);
    end

    // the same prepared event fired twice
    begin
      event_t ev;
      make_probe(ProbeLinear, 1'b0);
      make_event(ProbeLinear, 0, 1'b0, ev);
      load_session(14468987, 65535);
      prepare_event(ev);
      repeat (2) begin
        fire_event(0);
        run_slots(0, 1);
        tick(GenWordOffset + SlotLanesDec4 + 4);
      end
    end

    // lines from a virtual apex
    apex_lines = 1'b1;
    run_session(ProbeLinear, 12, 1'b0, 65535);
    apex_lines = 1'b0;

    // rtb firings near the array end, each edge weight on line 0 once, with GAIN_MAX
    // limits above unity so that limited gains are weighted as well
    rtb_pattern = RtbAll;
    for (int r = 0; r < 4; r++) begin
      for (int l = 0; l < int'(MaxLines); l++) begin
        line_weight[l] = (l < 8) ? EdgeWeights[(l + r) % 4] : rand_range(0, 32768);
      end
      run_session(ProbeLinear, 3, 1'b1, (r % 2 == 0) ? 65535 : 40000);
    end

    // rtb and rtb-clear firings in turn, each prepared while the other runs
    for (int l = 0; l < int'(MaxLines); l++) line_weight[l] = rand_range(0, 32768);
    rtb_pattern = RtbAlternate;
    rtb_count = 0;
    run_session(ProbeLinear, 4, 1'b1, 30000);
    run_session(ProbeConvex, 4, 1'b0, 65535);

    // rtb-clear firings after them, the weights still loaded
    rtb_pattern = RtbNone;
    run_session(ProbeLinear, 2, 1'b1, 65535);

    tick(50);
    $display("weights checked %0d, non-zero %0d", checked_weights, live_weights);
    $display("index boundary cases %0d, directivity boundary cases %0d", index_boundary,
             cutoff_boundary);
    $display("gains checked %0d, renormalized %0d, at the limit %0d, boundary cases %0d",
             checked_gains, gain_renormalized, gain_limited, gain_boundary);
    $display("dead elements in the aperture %0d, weights cut by directivity %0d", dead_in_aperture,
             directivity_zero);
    $display("longest preparation %0d cycles", max_prep_cycles);
    $display("non-zero weights of lines from a virtual apex %0d", apex_live);
    $display("events with a negative cascade reference %0d", cascade_ref_events);
    $display("rtb gains checked %0d, above unity with weight 0 %0d, 1 %0d, 32767 %0d, 32768 %0d",
             rtb_gains, rtb_edge_weights[0], rtb_edge_weights[1], rtb_edge_weights[2],
             rtb_edge_weights[3]);
    $display("rtb gains at the limit %0d, rtb-clear gains with a weight other than one %0d",
             rtb_limited, rtb_clear_gains);
    if (rtb_edge_weights[0] == 0 || rtb_edge_weights[1] == 0 || rtb_edge_weights[2] == 0
        || rtb_edge_weights[3] == 0 || rtb_limited == 0 || rtb_clear_gains == 0) begin
      fail($sformatf("rtb firings did not reach every edge weight, the limit and a clear firing"));
    end
    if (live_weights == 0 || gain_renormalized == 0 || gain_limited == 0 || dead_in_aperture == 0
        || directivity_zero == 0 || apex_live == 0 || cascade_ref_events == 0) begin
      fail($sformatf("scenarios did not reach live weights, renormalization and the gain limit"));
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
