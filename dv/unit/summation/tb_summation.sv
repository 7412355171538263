`timescale 1ns / 1ps

module tb_summation;
  import rkb_pkg::*;

  localparam int unsigned Watchdog = 400000;
  localparam int unsigned EventGap = 120;
  localparam int unsigned LowW = 13;

  typedef enum int {
    LanesRandom,
    LanesCoherent,
    LanesSmall
  } lanes_e;

  // partner behaviour of one event in the primary role
  typedef enum int {
    PartnerNone,
    PartnerOnTime,
    PartnerMissing,
    PartnerMismatch
  } partner_e;

  typedef struct {
    int unsigned start;
    int unsigned finish;
    int          errors;
    string       name;
  } window_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.176 clk = ~clk;

  cascade_role_e role;
  lane_vec_t     lanes;
  lane_tag_t     tag;
  slot_t         slot;
  gain_vec_t     gain;
  casc_sum_t     partner;
  casc_sum_t     casc_sum;
  out_vec_t      sum;
  slot_t         sum_slot;
  logic          cascade_error;
  logic [EventW-1:0] cascade_error_event;
  logic [FiringW-1:0] cascade_error_firing;
  count_t        count;
  irq_src_t      irq;

  rkb_summation dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .role_i         (role),
      .lane_i         (lanes),
      .tag_i          (tag),
      .slot_i         (slot),
      .gain_i         (gain),
      .casc_sum_i     (partner),
      .casc_sum_o     (casc_sum),
      .sum_o          (sum),
      .slot_o         (sum_slot),
      .cascade_error_o(cascade_error),
      .cascade_error_event_o(cascade_error_event),
      .cascade_error_firing_o(cascade_error_firing),
      .count_o        (count),
      .irq_o          (irq)
  );

  longint cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(Watchdog)) $fatal(1, "watchdog expired");
  end

  // schedule, indexed by cycle after reset
  slot_t         slot_at                  [int unsigned];
  gain_vec_t     gain_at                  [int unsigned];
  lane_tag_t     tag_at                   [int unsigned];
  lane_vec_t     lanes_at                 [int unsigned];
  casc_sum_t     partner_at               [int unsigned];
  cascade_role_e role_at                  [int unsigned];
  casc_sum_t     casc_at                  [int unsigned];
  slot_t         out_slot_at              [int unsigned];
  out_vec_t      out_at                   [int unsigned];
  window_t       windows                  [                         $];
  int            expected_saturations = 0;
  int unsigned   schedule_end = 0;
  int            accepted_offsets         [] = '{-8, -7, -4, 0, 1, 4, 7, 8};
  int            mismatch_field = 0;

  // reference arithmetic
  function automatic longint rnd(longint value, int shift);
    return (value + (longint'(1) <<< (shift - 1))) >>> shift;
  endfunction

  function automatic longint sat(longint value, int bits, inout bit flag);
    longint high = (longint'(1) <<< (bits - 1)) - 1;
    longint low = -(longint'(1) <<< (bits - 1));
    if (value > high) begin
      flag = 1'b1;
      return high;
    end
    if (value < low) begin
      flag = 1'b1;
      return low;
    end
    return value;
  endfunction

  function automatic int random_range(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic lane_out_t lane_value(lanes_e mode, int sign);
    lane_out_t value;
    case (mode)
      LanesCoherent: begin
        value.i = LaneOutW'(sign * random_range(120000, 131071));
        value.q = LaneOutW'(-sign * random_range(120000, 131071));
      end
      LanesSmall: begin
        value.i = LaneOutW'(random_range(-64, 64));
        value.q = LaneOutW'(random_range(-64, 64));
      end
      default: begin
        value.i = LaneOutW'(random_range(-131072, 131071));
        value.q = LaneOutW'(random_range(-131072, 131071));
      end
    endcase
    return value;
  endfunction

  // stimulus and expected outputs of one slot
  task automatic add_slot(int unsigned launch, bit dec4, bit ch128, int lines, bit beam, int shift,
                          lanes_e mode, cascade_role_e slot_role, partner_e partner_mode,
                          int partner_offset, bit tags_when_idle, inout int event_errors);
    slot_t     word;
    gain_vec_t gains;
    int        phases = ch128 ? 2 : 1;
    int        cycles = lines * phases;
    longint    own_i                   [MaxLines];
    longint    own_q                   [MaxLines];
    out_vec_t  expected;

    word.valid = 1'b1;
    word.beam = beam;
    word.first = 1'($urandom);
    word.last = 1'($urandom);
    word.sample = SampleIdxW'($urandom);
    word.depth = DepthW'($urandom);
    word.event_index = EventW'($urandom);
    word.firing = FiringW'($urandom);
    word.lines = LineCountW'(lines);
    word.ch128 = ch128;
    word.dec4 = dec4;
    word.compound = compound_e'($urandom_range(3));
    word.shift = ShiftW'(shift);
    word.drop = 1'($urandom);
    slot_at[launch] = word;

    for (int l = 0; l < MaxLines; l++) begin
      case ($urandom_range(
          3
      ))
        0: gains[l] = GainW'(16384);
        1: gains[l] = GainW'($urandom_range(65535));
        2: gains[l] = GainW'(random_range(16384, 65535));
        default: gains[l] = GainW'(random_range(0, 16384));
      endcase
    end
    gain_at[launch+GenWordOffset] = gains;

    for (int l = 0; l < MaxLines; l++) begin
      own_i[l] = 0;
      own_q[l] = 0;
    end

    // lane cycles
    if (beam || tags_when_idle) begin
      for (int t = 0; t < cycles; t++) begin
        lane_tag_t cycle_tag;
        lane_vec_t values;
        int        line = t / phases;
        int        sign = ($urandom_range(1) == 0) ? 1 : -1;
        cycle_tag.valid = 1'b1;
        cycle_tag.line = LineW'(line);
        cycle_tag.phase = (t % phases) == 1;
        cycle_tag.line_last = (t % phases) == phases - 1;
        cycle_tag.cycle = SlotCycleW'(t);
        for (int k = 0; k < NumLanes; k++) begin
          values[k] = lane_value(mode, sign);
          own_i[line] += longint'(values[k].i);
          own_q[line] += longint'(values[k].q);
        end
        tag_at[launch+LaneOutOffset+t]   = cycle_tag;
        lanes_at[launch+LaneOutOffset+t] = values;
      end
    end

    // line sums, partner sums and the rounded vector
    expected = '0;
    if (beam) begin
      for (int l = 0; l < lines; l++) begin
        int unsigned ready = launch + LineSumOffset + (l + 1) * phases - 1;
        casc_sum_t   line_sum;
        raw_sum_t    own_sum;
        raw_sum_t    remote_sum;
        longint      total_i = own_i[l];
        longint      total_q = own_q[l];
        bit          flag = 1'b0;
        longint out_i, out_q;

        line_sum.valid = 1'b1;
        line_sum.line = LineW'(l);
        line_sum.depth = word.depth;
        line_sum.event_index = word.event_index;
        line_sum.firing = word.firing;
        line_sum.frame_tag = dec4 ? FrameTagW'(4 * word.sample + 3) : FrameTagW'(2 * word.sample + 1);
        own_sum.i = RawSumW'(own_i[l]);
        own_sum.q = RawSumW'(own_q[l]);
        line_sum.sum = own_sum;
        casc_at[ready] = line_sum;

        if (partner_mode != PartnerNone) begin
          casc_sum_t remote = line_sum;
          int        half_range = 1 << (RawSumW - 2);
          bit        missing = (partner_mode == PartnerMissing);
          remote_sum.i = RawSumW'(random_range(-half_range, half_range - 1));
          remote_sum.q = RawSumW'(random_range(-half_range, half_range - 1));
          remote.sum   = remote_sum;
          if (partner_mode == PartnerMismatch) begin
            case (mismatch_field)
              1: remote.frame_tag = remote.frame_tag + 1'b1;
              2: remote.event_index = remote.event_index ^ EventW'(1 << $urandom_range(EventW - 1));
              3: remote.firing = remote.firing ^ FiringW'(1 << $urandom_range(FiringW - 1));
              4: remote.line = remote.line + 1'b1;
              default: remote.depth = remote.depth + 1'b1;
            endcase
          end
          if (!missing) begin
            // the offset counts at the ports, from the cycle the own sum is driven
            partner_at[ready+partner_offset] = remote;
          end
          if (slot_role == RolePrimary) begin
            if (partner_mode == PartnerOnTime && partner_offset >= -int'(CascadeSumWindow)
                && partner_offset <= int'(CascadeSumWindow)) begin
              total_i += longint'(remote_sum.i);
              total_q += longint'(remote_sum.q);
            end else begin
              event_errors += expected_errors(partner_mode, partner_offset);
            end
          end
        end

        out_i = sat(rnd(total_i * longint'(gains[l]), 14 + shift), OutW, flag);
        out_q = sat(rnd(total_q * longint'(gains[l]), 14 + shift), OutW, flag);
        if (flag) expected_saturations++;
        expected[l].i = OutW'(out_i);
        expected[l].q = OutW'(out_q);
      end
    end

    out_slot_at[launch+SumSlotOffset] = word;
    out_at[launch+SumOutOffset] = expected;
    for (int n = launch; n <= launch + SumOutOffset + 2 * CascadeSumWindow + 4; n++) begin
      role_at[n] = slot_role;
    end
    if (launch + SumOutOffset + 40 > schedule_end) schedule_end = launch + SumOutOffset + 40;
  endtask

  // a late or mismatched partner sum of an isolated line fails its deadline and
  // is dropped as stale later, so it gives two error pulses. An early one is
  // dropped at the deadline itself
  function automatic int expected_errors(partner_e partner_mode, int partner_offset);
    if (partner_mode == PartnerMissing) return 1;
    if (partner_mode == PartnerMismatch) return 2;
    if (partner_offset > int'(CascadeSumWindow)) return 2;
    return 1;
  endfunction

  // slots of one event configuration
  task automatic add_event(inout int unsigned launch, input string name, bit dec4, bit ch128,
                           int lines, int slots, int shift, lanes_e mode, cascade_role_e event_role,
                           partner_e partner_mode, int partner_offset);
    window_t window;
    int      errors = 0;
    window.start = launch;
    for (int s = 0; s < slots; s++) begin
      bit beam = (s == 0 || s == slots - 1) ? 1'b1 : ($urandom_range(5) != 0);
      bit idle_tags = !beam && ($urandom_range(1) == 0);
      add_slot(launch, dec4, ch128, lines, beam, shift, mode, event_role, partner_mode,
               partner_offset, idle_tags, errors);
      launch += dec4 ? random_range(36, 44) : random_range(18, 22);
    end
    launch += SumOutOffset + EventGap;
    window.finish = launch;
    window.errors = errors;
    window.name   = name;
    windows.push_back(window);
  endtask

  function automatic int max_lines(bit dec4, bit ch128);
    int capacity = (dec4 ? SlotLanesDec4 : SlotLanesDec2) / (ch128 ? 2 : 1);
    return (capacity > int'(MaxLines)) ? int'(MaxLines) : capacity;
  endfunction

  task automatic build_schedule();
    int unsigned launch = 10;

    // every decimation, channel count and line count in the single role
    for (int d = 0; d < 2; d++) begin
      for (int c = 0; c < 2; c++) begin
        for (int lines = 1; lines <= max_lines(d[0], c[0]); lines++) begin
          add_event(launch, "single", d[0], c[0], lines, random_range(2, 6), random_range(0, 15),
                    LanesRandom, RoleSingle, PartnerNone, 0);
        end
      end
    end

    // rounding and saturation with small shifts
    for (int e = 0; e < 24; e++) begin
      bit dec4 = 1'($urandom);
      bit ch128 = 1'($urandom);
      add_event(launch, "saturation", dec4, ch128, random_range(1, max_lines(dec4, ch128)),
                random_range(2, 5), random_range(0, 3), ($urandom_range(1
                ) == 0) ? LanesCoherent : LanesRandom, RoleSingle, PartnerNone, 0);
    end
    for (int e = 0; e < 8; e++) begin
      add_event(launch, "small", 1'($urandom), 1'b0, random_range(1, 8), 3, random_range(0, 15),
                LanesSmall, RoleSingle, PartnerNone, 0);
    end

    // partner sums that the primary accepts, densest spacing included
    foreach (accepted_offsets[o]) begin
      add_event(launch, $sformatf("primary offset %0d", accepted_offsets[o]), 1'b0, 1'b0, MaxLines,
                6, random_range(0, 15), LanesRandom, RolePrimary, PartnerOnTime,
                accepted_offsets[o]);
      add_event(launch, $sformatf("primary offset %0d", accepted_offsets[o]), 1'b1, 1'b1, MaxLines,
                3, random_range(0, 15), LanesRandom, RolePrimary, PartnerOnTime,
                accepted_offsets[o]);
    end
    for (int e = 0; e < 12; e++) begin
      bit dec4 = 1'($urandom);
      bit ch128 = 1'($urandom);
      add_event(launch, "primary random", dec4, ch128, random_range(1, max_lines(dec4, ch128)),
                random_range(2, 5), random_range(0, 15), LanesRandom, RolePrimary, PartnerOnTime,
                random_range(-int'(CascadeSumWindow), CascadeSumWindow));
    end

    // cascade errors, one line per event so that every pulse is attributed
    add_event(launch, "late +9", 1'b1, 1'b0, 1, 1, 0, LanesRandom, RolePrimary, PartnerOnTime,
              CascadeSumWindow + 1);
    add_event(launch, "early -9", 1'b1, 1'b0, 1, 1, 0, LanesRandom, RolePrimary, PartnerOnTime,
              -int'(CascadeSumWindow) - 1);
    add_event(launch, "missing", 1'b0, 1'b1, 1, 1, 0, LanesRandom, RolePrimary, PartnerMissing, 0);
    begin
      static string fields[5] = '{"depth", "frame tag", "event", "firing", "line"};
      foreach (fields[f]) begin
        mismatch_field = f;
        add_event(launch, {fields[f], " mismatch"}, 1'b1, 1'b0, 1, 1, 0, LanesRandom, RolePrimary,
                  PartnerMismatch, random_range(-int'(CascadeSumWindow), CascadeSumWindow));
      end
      mismatch_field = 0;
    end
    add_event(launch, "late +12", 1'b0, 1'b0, 1, 1, 2, LanesRandom, RolePrimary, PartnerOnTime, 12);

    // the other roles ignore partner sums
    add_event(launch, "secondary", 1'b1, 1'b1, 6, 4, 5, LanesRandom, RoleSecondary, PartnerOnTime,
              3);
    add_event(launch, "single with partner", 1'b0, 1'b1, 8, 4, 5, LanesRandom, RoleSingle,
              PartnerMismatch, -2);
  endtask

  // run
  int errors = 0;
  int casc_checked = 0;
  int slots_checked = 0;
  int lines_checked = 0;
  int saturation_pulses = 0;
  int error_pulse_at[int unsigned];

  task automatic report(string what);
    errors++;
    if (errors <= 12) $error("cycle %0d: %s", cycle, what);
  endtask

  task automatic drive(int unsigned n);
    role = role_at.exists(n) ? role_at[n] : RoleSingle;
    if (slot_at.exists(n)) begin
      slot = slot_at[n];
    end else begin
      slot = slot_t'({$urandom, $urandom});
      slot.valid = 1'b0;
    end
    for (int l = 0; l < MaxLines; l++) gain[l] = GainW'($urandom);
    if (gain_at.exists(n)) gain = gain_at[n];
    if (tag_at.exists(n)) begin
      tag   = tag_at[n];
      lanes = lanes_at[n];
    end else begin
      tag = lane_tag_t'($urandom);
      tag.valid = 1'b0;
      for (int k = 0; k < NumLanes; k++) lanes[k] = lane_out_t'({$urandom, $urandom});
    end
    if (partner_at.exists(n)) begin
      partner = partner_at[n];
    end else begin
      partner = casc_sum_t'({$urandom, $urandom, $urandom});
      partner.valid = 1'b0;
    end
  endtask

  task automatic check(int unsigned n);
    irq_src_t other_irq;
    count_t   other_count;

    if (casc_at.exists(n)) begin
      casc_checked++;
      if (casc_sum !== casc_at[n]) begin
        report($sformatf("line sum %p, expected %p", casc_sum, casc_at[n]));
      end
    end else if (casc_sum.valid !== 1'b0) begin
      report("unexpected line sum");
    end

    if (out_slot_at.exists(n)) begin
      slots_checked++;
      if (sum_slot !== out_slot_at[n]) report("slot word mismatch");
    end else if (sum_slot.valid !== 1'b0) begin
      report("unexpected slot word");
    end

    // the vector follows its slot word by one cycle
    if (out_at.exists(n)) begin
      for (int l = 0; l < MaxLines; l++) begin
        out_sample_t actual = sum[l];
        out_sample_t wanted = out_at[n][l];
        if (actual !== wanted) begin
          report(
              $sformatf(
              "line %0d: (%0d, %0d), expected (%0d, %0d)", l, actual.i, actual.q, wanted.i, wanted.q
              ));
        end
        if (wanted != '0) lines_checked++;
      end
    end else if (sum !== '0) begin
      report("sum not zero without a slot");
    end

    // the sequencer counts cascade errors, so the summation only reports them
    if (cascade_error === 1'bx) report("cascade error unknown");
    if (cascade_error) error_pulse_at[n] = 1;
    if (count.saturation) saturation_pulses++;

    other_irq = irq;
    other_count = count;
    other_count.saturation = 1'b0;
    if (other_irq != '0 || other_count != '0) report("unexpected count or interrupt field");
  endtask

  initial begin
    void'($urandom(32'h5a11_0c40));
    build_schedule();
    drive(0);
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    for (int unsigned n = 0; n < schedule_end; n++) begin
      @(negedge clk);
      drive(n);
      check(n);
    end

    foreach (windows[w]) begin
      automatic int pulses = 0;
      for (int unsigned n = windows[w].start; n < windows[w].finish; n++) begin
        if (error_pulse_at.exists(n)) pulses++;
      end
      if (pulses != windows[w].errors) begin
        report(
            $sformatf(
            "%s: %0d cascade error pulses, expected %0d", windows[w].name, pulses, windows[w].errors
            ));
      end
    end
    if (saturation_pulses != expected_saturations) begin
      report($sformatf(
             "%0d saturation pulses, expected %0d", saturation_pulses, expected_saturations));
    end

    $display("line sums %0d, slots %0d, lines %0d, saturations %0d, cascade errors %0d",
             casc_checked, slots_checked, lines_checked, saturation_pulses, error_pulse_at.num());
    if (expected_saturations == 0 || error_pulse_at.num() == 0) $fatal(1, "stimulus too weak");
    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
