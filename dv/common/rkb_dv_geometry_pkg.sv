package rkb_dv_geometry_pkg;

  import rkb_pkg::*;
  import rkb_dv_pkg::*;

  // register and table words that the geometry rules read
  typedef struct {
    int elem_x[NumChannels];
    int elem_z[NumChannels];
    int normal_x[NumChannels];
    int normal_z[NumChannels];
    logic [NumChannels-1:0] dead;
    int map[NumChannels];
    int unsigned sound_scale;
    int unsigned lens_delay;
    int unsigned group_delay2;
    int unsigned group_delay4;
    int window[NumWindows][WindowTaps];
  } probe_setup_t;

  // simple focused event in physical units
  typedef struct {
    real focus_x_mm;
    real focus_z_mm;
    int lines;
    real line_step_mm;
    bit dec4;
    bit ch128;
    real start_mm;
    real end_mm;
    real surface_mm;
    real fnum;
    int first_element;
    int last_element;
    int pattern;
    int window;
    int shift;
    int angle;
    int firings;
    real directivity_cos;
  } focused_event_t;

  typedef struct {
    int first_sample;
    int newest_margin;
    int oldest_margin;
    int live_taps;
  } window_fit_t;

  function automatic probe_setup_t default_setup();
    probe_setup_t setup;
    for (int c = 0; c < NumChannels; c++) begin
      setup.elem_x[c] = 0;
      setup.elem_z[c] = 0;
      setup.normal_x[c] = 0;
      setup.normal_z[c] = Q15One;
      setup.map[c] = c;
    end
    setup.dead = '0;
    setup.sound_scale = int'(SoundScaleReset);
    setup.lens_delay = 0;
    setup.group_delay2 = int'(GroupDelay2Reset);
    setup.group_delay4 = int'(GroupDelay4Reset);
    for (int w = 0; w < NumWindows; w++)
    for (int k = 0; k < WindowTaps; k++) setup.window[w][k] = 0;
    return setup;
  endfunction

  // linear probe on the x axis, centred, normals along +z
  function automatic void linear_probe(ref probe_setup_t setup, input real pitch_mm);
    for (int e = 0; e < NumChannels; e++) begin
      setup.elem_x[e] = mm_units((real'(e) - real'(NumChannels - 1) / 2.0) * pitch_mm);
      setup.elem_z[e] = 0;
      setup.normal_x[e] = 0;
      setup.normal_z[e] = Q15One;
    end
  endfunction

  function automatic int hann_tap(int k);
    real s;
    s = $sin(3.14159265358979 * (real'(k) + 0.5) / real'(WindowTaps));
    return int'(round_half_up(real'(Q15One) * s * s));
  endfunction

  // linear probe of the top-level tests with a Hann window in window 0
  function automatic probe_setup_t linear_hann_setup(real pitch_mm);
    probe_setup_t setup;
    setup = default_setup();
    linear_probe(setup, pitch_mm);
    for (int k = 0; k < WindowTaps; k++) setup.window[0][k] = hann_tap(k);
    return setup;
  endfunction

  // reset taps of one FIR bank: Hamming-windowed sinc at the output Nyquist rate, unity gain
  function automatic void fir_default_bank(int dec, ref int taps[$]);
    real h[$];
    real sum;
    real x;
    real cutoff;
    int length;
    int total;
    length = 8 * dec;
    cutoff = 0.5 / real'(dec);
    sum = 0.0;
    for (int t = 0; t < length; t++) begin
      x = 2.0 * cutoff * (real'(t) - real'(length - 1) / 2.0);
      h.push_back(2.0 * cutoff * (x == 0.0 ? 1.0 : $sin(3.14159265358979 * x) /
                                  (3.14159265358979 * x)) *
                  (0.54 - 0.46 * $cos(2.0 * 3.14159265358979 * real'(t) / real'(length - 1))));
      sum += h[t];
    end
    taps.delete();
    total = 0;
    for (int t = 0; t < length; t++) begin
      taps.push_back(int'(round_half_up(h[t] * 32768.0 / sum)));
      total += taps[t];
    end
    taps[length/2-1] += (32768 - total) / 2;
    taps[length/2] += (32768 - total) / 2;
  endfunction

  function automatic logic [31:0] normal_word(int normal_x, int normal_z);
    return {16'(normal_z), 16'(normal_x)};
  endfunction

  // decoded event fields
  function automatic int ev_lines(event_words_t words);
    return int'(words[EvCtrl][6:2]);
  endfunction

  function automatic int ev_dec(event_words_t words);
    return words[EvCtrl][7] ? 4 : 2;
  endfunction

  function automatic int ev_count(event_words_t words);
    return int'(words[EvTiming][27:16]);
  endfunction

  function automatic int ev_first_sample(event_words_t words);
    return int'(words[EvTiming][15:0]);
  endfunction

  function automatic bit channel_fires(const ref probe_setup_t setup, input event_words_t words, int channel);
    int element;
    int first;
    int last;
    element = setup.map[channel];
    first = int'(words[EvAperture][14:8]);
    last = int'(words[EvAperture][22:16]);
    return element >= first && element <= last && !setup.dead[element] &&
        (words[EvCtrl][8] || channel < NumLanes);
  endfunction

  function automatic bit channel_used(event_words_t words, int channel);
    return words[EvCtrl][8] || channel < NumLanes;
  endfunction

  function automatic real pos_x(const ref probe_setup_t setup, input int element);
    return geo_spu(setup.elem_x[element], setup.sound_scale);
  endfunction

  function automatic real pos_z(const ref probe_setup_t setup, input int element);
    return geo_spu(setup.elem_z[element], setup.sound_scale);
  endfunction

  // transmit path of element e before the reference is subtracted
  function automatic real tx_path(const ref probe_setup_t setup, input event_words_t words, int element);
    real px;
    real pz;
    real vx;
    real vz;
    px = pos_x(setup, element);
    pz = pos_z(setup, element);
    vx = geo_spu(int'(words[EvTxX]), setup.sound_scale);
    vz = geo_spu(int'(words[EvTxZ]), setup.sound_scale);
    case (words[EvCtrl][1:0])
      2'd1:
      return px * signed_q15(words[EvSteer][31:16]) + pz * signed_q15(words[EvSteer][15:0]);
      default: return hypot(px - vx, pz - vz);
    endcase
  endfunction

  // firing reference R (focused) or M (plane, diverging)
  function automatic real tx_reference(const ref probe_setup_t setup, input event_words_t words);
    real best;
    bit any;
    real path;
    any = 1'b0;
    best = 0.0;
    for (int c = 0; c < NumChannels; c++) begin
      if (!channel_fires(setup, words, c)) continue;
      path = tx_path(setup, words, setup.map[c]);
      if (!any) best = path;
      else if (words[EvCtrl][1:0] == 2'd0 && path > best) best = path;
      else if (words[EvCtrl][1:0] != 2'd0 && path < best) best = path;
      any = 1'b1;
    end
    return best;
  endfunction

  function automatic real firing_time_real(const ref probe_setup_t setup, input event_words_t words, int channel);
    real reference;
    real path;
    reference = tx_reference(setup, words);
    path = tx_path(setup, words, setup.map[channel]);
    if (words[EvCtrl][1:0] == 2'd0) return real'(SpuCycles) * (reference - path);
    return real'(SpuCycles) * (path - reference);
  endfunction

  // with the cascade reference set, R or M is g(TX_REF) in every role
  function automatic real event_firing_real(const ref probe_setup_t setup, input event_words_t words,
                                            int channel);
    real shift;
    if (!words[EvCtrl][27]) return firing_time_real(setup, words, channel);
    shift = real'(SpuCycles) * (geo_spu(int'(words[EvTxRef]), setup.sound_scale) -
                                tx_reference(setup, words));
    return firing_time_real(setup, words, channel) + (words[EvCtrl][1:0] == 2'd0 ? shift : -shift);
  endfunction

  function automatic int held_firing_time(real exact);
    longint rounded;
    rounded = round_half_up(exact);
    if (rounded < 0) return 0;
    if (rounded > longint'(FiringTimeMax)) return FiringTimeMax;
    return int'(rounded);
  endfunction

  // firing time per channel in core cycles, -1 for a silent channel
  function automatic channel_int_t firing_times(const ref probe_setup_t setup, input event_words_t words);
    channel_int_t times;
    for (int c = 0; c < NumChannels; c++) begin
      times[c] = channel_fires(setup, words, c) ?
          held_firing_time(event_firing_real(setup, words, c)) : -1;
    end
    return times;
  endfunction

  // line origin and direction
  function automatic void line_frame(const ref probe_setup_t setup, input event_words_t words, int line,
                                     output real origin_x, output real origin_z,
                                     output real dir_sin, output real dir_cos);
    real step_sin;
    real step_cos;
    real next_sin;
    origin_x = geo_spu(int'(words[EvOriginX]), setup.sound_scale) +
        real'(line) * geo_spu(int'($signed(words[EvOriginStep][31:16])), setup.sound_scale);
    origin_z = geo_spu(int'(words[EvOriginZ]), setup.sound_scale) +
        real'(line) * geo_spu(int'($signed(words[EvOriginStep][15:0])), setup.sound_scale);
    dir_sin = signed_q15(words[EvDirection][31:16]);
    dir_cos = signed_q15(words[EvDirection][15:0]);
    step_sin = signed_q15(words[EvDirectionStep][31:16]);
    step_cos = signed_q15(words[EvDirectionStep][15:0]);
    for (int l = 0; l < line; l++) begin
      next_sin = dir_sin * step_cos + dir_cos * step_sin;
      dir_cos = dir_cos * step_cos - dir_sin * step_sin;
      dir_sin = next_sin;
    end
  endfunction

  function automatic real cross2(real ax, real az, real bx, real bz);
    return ax * bz - az * bx;
  endfunction

  function automatic real focused_outside(real reference, real fx, real fz, real px, real pz,
                                          real ux, real uz);
    real sign;
    sign = ((px - fx) * ux + (pz - fz) * uz < 0.0) ? -1.0 : 1.0;
    return reference + sign * hypot(px - fx, pz - fz);
  endfunction

  // first and last firing elements in element order
  function automatic void firing_span(const ref probe_setup_t setup, input event_words_t words,
                                      output int first_element, output int last_element);
    first_element = -1;
    last_element = -1;
    for (int c = 0; c < NumChannels; c++) begin
      if (!channel_fires(setup, words, c)) continue;
      if (first_element < 0 || setup.map[c] < first_element) first_element = setup.map[c];
      if (setup.map[c] > last_element) last_element = setup.map[c];
    end
  endfunction

  // transmit distance d_tx at range r of a line
  function automatic real tx_distance(const ref probe_setup_t setup, input event_words_t words, real reference,
                                      int first_element, int last_element, real origin_x,
                                      real origin_z, real ux, real uz, real range);
    real px;
    real pz;
    real fx;
    real fz;
    real ax;
    real az;
    real bx;
    real bz;
    real den_a;
    real den_b;
    real range_a;
    real range_b;
    real low;
    real high;
    real d_low;
    real d_high;
    px = origin_x + range * ux;
    pz = origin_z + range * uz;
    fx = geo_spu(int'(words[EvTxX]), setup.sound_scale);
    fz = geo_spu(int'(words[EvTxZ]), setup.sound_scale);
    case (words[EvCtrl][1:0])
      2'd1:
      return px * signed_q15(words[EvSteer][31:16]) + pz * signed_q15(words[EvSteer][15:0]) -
          reference;
      2'd2: return hypot(px - fx, pz - fz) - reference;
      default: ;
    endcase

    if (first_element < 0) return focused_outside(reference, fx, fz, px, pz, ux, uz);
    ax = pos_x(setup, first_element);
    az = pos_z(setup, first_element);
    bx = pos_x(setup, last_element);
    bz = pos_z(setup, last_element);
    den_a = cross2(ax - fx, az - fz, ux, uz);
    den_b = cross2(bx - fx, bz - fz, ux, uz);
    if (den_a == 0.0 || den_b == 0.0) return focused_outside(reference, fx, fz, px, pz, ux, uz);
    range_a = cross2(ax - fx, az - fz, fx - origin_x, fz - origin_z) / den_a;
    range_b = cross2(bx - fx, bz - fz, fx - origin_x, fz - origin_z) / den_b;
    low = range_a < range_b ? range_a : range_b;
    high = range_a < range_b ? range_b : range_a;
    if (range < low || range > high || high == low)
      return focused_outside(reference, fx, fz, px, pz, ux, uz);
    d_low = focused_outside(reference, fx, fz, origin_x + low * ux, origin_z + low * uz, ux, uz);
    d_high = focused_outside(reference, fx, fz, origin_x + high * ux, origin_z + high * uz, ux, uz);
    return d_low + (d_high - d_low) * (range - low) / (high - low);
  endfunction

  // apodization weight of one channel at one point, zero for a dead or unused channel
  function automatic int apod_weight(const ref probe_setup_t setup, input event_words_t words, int channel,
                                     real origin_x, real origin_z, real ux, real uz, real range);
    int element;
    real px;
    real pz;
    real ex;
    real ez;
    real q;
    real half_width;
    real surface;
    real fnum;
    real nx;
    real nz;
    real distance;
    int k;
    element = setup.map[channel];
    if (!channel_used(words, channel) || setup.dead[element]) return 0;
    surface = geo_spu(int'(words[EvSurfaceRange]), setup.sound_scale);
    if (range <= surface) return 0;
    fnum = real'(words[EvAperture][7:0]) / 16.0;
    ex = pos_x(setup, element);
    ez = pos_z(setup, element);
    q = (ex - origin_x) * uz - (ez - origin_z) * ux;
    half_width = (range - surface) / (2.0 * fnum);
    k = int'($floor(32.0 * (1.0 + q / half_width)));
    if (k < 0 || k > WindowTaps - 1) return 0;
    px = origin_x + range * ux;
    pz = origin_z + range * uz;
    nx = real'(setup.normal_x[element]) / Q15Scale;
    nz = real'(setup.normal_z[element]) / Q15Scale;
    distance = hypot(px - ex, pz - ez);
    if (nx * (px - ex) + nz * (pz - ez) < real'(words[EvDirectivity][15:0]) / Q15Scale * distance)
      return 0;
    return setup.window[words[EvCtrl][22:21]][k];
  endfunction

  // two-way delay in IQ samples for time correction tc
  function automatic real two_way_delay(const ref probe_setup_t setup, input event_words_t words, real d_tx,
                                        int channel, real px, real pz, int tc);
    int element;
    real lens;
    real dec;
    element = setup.map[channel];
    lens = real'(setup.lens_delay) * LensSpuPerUnit;
    dec = real'(ev_dec(words));
    return (d_tx + hypot(px - pos_x(setup, element), pz - pos_z(setup, element)) + 2.0 * lens) *
        2.0 / dec - real'(tc) / (10.0 * dec);
  endfunction

  // smallest d_0 that holds every live tap over the tc range, and the window margins
  function automatic window_fit_t fit_window(const ref probe_setup_t setup, input event_words_t words, int tc_low,
                                             int tc_high);
    window_fit_t fit;
    real reference;
    real origin_x;
    real origin_z;
    real ux;
    real uz;
    real range;
    real r0;
    real d_tx;
    real tau;
    int group;
    longint delay;
    longint newest;
    longint oldest;
    longint worst_newest;
    longint worst_oldest;
    bit any;
    int first_element;
    int last_element;
    // a cascaded event measures d_tx from TX_REF on both chips, not from the chip's own elements
    reference = words[EvCtrl][27] ? geo_spu(int'(words[EvTxRef]), setup.sound_scale) :
        tx_reference(setup, words);
    firing_span(setup, words, first_element, last_element);
    r0 = geo_spu(int'(words[EvStartRange]), setup.sound_scale);
    group = int'(ev_dec(words) == 4 ? setup.group_delay4 : setup.group_delay2);
    any = 1'b0;
    worst_newest = 0;
    worst_oldest = 0;
    fit.live_taps = 0;
    for (int line = 0; line < ev_lines(words); line++) begin
      line_frame(setup, words, line, origin_x, origin_z, ux, uz);
      for (int j = 0; j < ev_count(words); j++) begin
        range = r0 + real'(j) * real'(ev_dec(words)) / 4.0;
        d_tx = tx_distance(setup, words, reference, first_element, last_element, origin_x,
                           origin_z, ux, uz, range);
        for (int c = 0; c < NumChannels; c++) begin
          if (apod_weight(setup, words, c, origin_x, origin_z, ux, uz, range) == 0) continue;
          fit.live_taps++;

          // the hardware may round D one unit either way
          tau = two_way_delay(setup, words, d_tx, c, origin_x + range * ux, origin_z + range * uz,
                              tc_low);
          delay = round_half_up(64.0 * tau) + 1 + longint'(group);
          newest = (delay >>> DelayFrac) + 2 - longint'(j);
          tau = two_way_delay(setup, words, d_tx, c, origin_x + range * ux, origin_z + range * uz,
                              tc_high);
          delay = round_half_up(64.0 * tau) - 1 + longint'(group);
          oldest = (delay >>> DelayFrac) - 1 - longint'(j);
          if (!any || newest > worst_newest) worst_newest = newest;
          if (!any || oldest < worst_oldest) worst_oldest = oldest;
          any = 1'b1;
        end
      end
    end
    fit.first_sample = worst_newest < 0 ? 0 : int'(worst_newest);
    fit.newest_margin = fit.first_sample - int'(worst_newest);
    fit.oldest_margin = int'(worst_oldest) - (fit.first_sample - (RingSamples - 1));
    return fit;
  endfunction

  // encoded entry of a focused event with straight lines along +z
  function automatic event_words_t encode_focused(const ref probe_setup_t setup, input focused_event_t ev,
                                                  output window_fit_t fit);
    event_words_t words;
    real range_step;
    int count;
    for (int k = 0; k < EventWords; k++) words[k] = '0;
    words[EvCtrl] = event_ctrl_word(0, ev.lines, ev.dec4, ev.ch128, 0, ev.firings, ev.pattern,
                                    ev.window, ev.shift);
    words[EvTxX] = mm_units(ev.focus_x_mm);
    words[EvTxZ] = mm_units(ev.focus_z_mm);
    words[EvSteer] = {16'd0, 16'(Q15One)};
    words[EvOriginX] = mm_units(-ev.line_step_mm * real'(ev.lines - 1) / 2.0);
    words[EvOriginZ] = 0;
    words[EvOriginStep] = {16'(mm_units(ev.line_step_mm)), 16'd0};
    words[EvDirection] = {16'd0, 16'(Q15One)};
    words[EvDirectionStep] = {16'd0, 16'(Q15One)};
    words[EvStartRange] = mm_units(ev.start_mm);
    words[EvSurfaceRange] = mm_units(ev.surface_mm);
    words[EvTxRef] = 0;
    words[EvAperture] = {9'd0, 7'(ev.last_element), 1'b0, 7'(ev.first_element),
                         8'(round_half_up(ev.fnum * 16.0))};
    words[EvDirectivity] = {16'd0, 16'(q15(ev.directivity_cos))};
    words[EvAngle] = {16'd0, 16'(ev.angle)};

    range_step = ev.dec4 ? 1.0 : 0.5;
    count = int'($floor((geo_spu(mm_units(ev.end_mm), setup.sound_scale) -
                         geo_spu(mm_units(ev.start_mm), setup.sound_scale)) / range_step)) + 1;
    if (count > MaxDepths) count = MaxDepths;
    words[EvTiming] = {4'd0, 12'(count), 16'd0};

    fit = fit_window(setup, words, -2, 8);
    words[EvTiming][15:0] = 16'(fit.first_sample);
    return words;
  endfunction

endpackage
