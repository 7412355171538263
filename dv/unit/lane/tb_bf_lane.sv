`timescale 1ns / 1ps

module tb_bf_lane;
  import rkb_pkg::*;

  localparam int unsigned Watchdog = 200000;
  localparam int unsigned TapCycles = 2;
  localparam int unsigned ItemsPerMode = 6000;
  localparam int unsigned RotSteps = 2 ** RotIdxW;
  localparam int unsigned SweepItems = RotSteps * 2;
  localparam real MaxFloatError = 24.0;
  localparam int unsigned ClampItems = 8;
  localparam int unsigned ClampRepeats = 4;

  typedef enum int {
    ModeRandom,
    ModeSaturate,
    ModeHeavyWeight,
    ModeGated,
    ModeSweep,
    ModeClamp
  } mode_e;

  typedef enum int {
    StageInterp,
    StageRotate,
    StageWeight
  } stage_e;

  typedef struct {
    bit valid;
    bit live;
    bit out_of_window;
    int frac;
    int phase;
    int weight;
    int tap_i[LagrangeTaps];
    int tap_q[LagrangeTaps];
  } item_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.176 clk = ~clk;

  logic                      valid;
  logic                      live;
  logic                      out_of_window;
  logic      [DelayFrac-1:0] frac;
  logic      [  RotIdxW-1:0] phase;
  weight_t                   weight;
  tap_set_t                  taps;
  lane_out_t                 lane;
  logic                      saturated;

  rkb_bf_lane dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .valid_i        (valid),
      .live_i         (live),
      .out_of_window_i(out_of_window),
      .frac_i         (frac),
      .phase_i        (phase),
      .weight_i       (weight),
      .taps_i         (taps),
      .lane_o         (lane),
      .saturated_o    (saturated)
  );

  longint cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(Watchdog)) $fatal(1, "watchdog expired");
  end

  // integer model
  function automatic longint rnd(longint value, int shift);
    return (value + (longint'(1) <<< (shift - 1))) >>> shift;
  endfunction

  // saturations of the model per stage, high and low
  int clamp_high[3] = '{0, 0, 0};
  int clamp_low[3] = '{0, 0, 0};
  string stage_names[3] = '{"interpolation", "rotation", "weighted output"};

  function automatic longint sat(longint value, int bits, stage_e stage, inout bit flag);
    longint high = (longint'(1) <<< (bits - 1)) - 1;
    longint low = -(longint'(1) <<< (bits - 1));
    if (value > high) begin
      flag = 1'b1;
      clamp_high[stage]++;
      return high;
    end
    if (value < low) begin
      flag = 1'b1;
      clamp_low[stage]++;
      return low;
    end
    return value;
  endfunction

  `include "rkb_dv_lane_tables.svh"

  function automatic int coefficient(int tap, int index);
    return int'(lagrange[index][tap]);
  endfunction

  function automatic void model(item_t item, output longint out_i, output longint out_q,
                                output bit flag);
    longint sum_i = 0;
    longint sum_q = 0;
    longint y_i, y_q, z_i, z_q, cos_value, sin_value, w;
    bit any_sat = 1'b0;
    for (int t = 0; t < LagrangeTaps; t++) begin
      sum_i += longint'(item.tap_i[t]) * coefficient(t, item.frac);
      sum_q += longint'(item.tap_q[t]) * coefficient(t, item.frac);
    end
    y_i = sat(rnd(sum_i, 14), 16, StageInterp, any_sat);
    y_q = sat(rnd(sum_q, 14), 16, StageInterp, any_sat);
    cos_value = rot_cos[item.phase];
    sin_value = rot_sin[item.phase];
    z_i = sat(rnd(y_i * cos_value - y_q * sin_value, 15), 16, StageRotate, any_sat);
    z_q = sat(rnd(y_i * sin_value + y_q * cos_value, 15), 16, StageRotate, any_sat);
    w = (item.valid && item.live && !item.out_of_window) ? longint'(item.weight) : 0;
    out_i = sat(rnd(z_i * w, 13), 18, StageWeight, any_sat);
    out_q = sat(rnd(z_q * w, 13), 18, StageWeight, any_sat);
    flag = any_sat && (w != 0);
  endfunction

  // float64 reference of the same chain without quantization
  function automatic void reference(item_t item, output real out_i, output real out_q);
    real mu = real'(item.frac) / 64.0;
    real weights[LagrangeTaps];
    real y_i = 0.0;
    real y_q = 0.0;
    real angle = 2.0 * 3.14159265358979323846 * real'(item.phase) / real'(RotSteps);
    real scale = real'(item.weight) / 8192.0;
    weights[0] = -mu * (mu - 1.0) * (mu - 2.0) / 6.0;
    weights[1] = (mu + 1.0) * (mu - 1.0) * (mu - 2.0) / 2.0;
    weights[2] = -(mu + 1.0) * mu * (mu - 2.0) / 2.0;
    weights[3] = (mu + 1.0) * mu * (mu - 1.0) / 6.0;
    for (int t = 0; t < LagrangeTaps; t++) begin
      y_i += weights[t] * real'(item.tap_i[t]);
      y_q += weights[t] * real'(item.tap_q[t]);
    end
    out_i = (y_i * $cos(angle) - y_q * $sin(angle)) * scale;
    out_q = (y_i * $sin(angle) + y_q * $cos(angle)) * scale;
  endfunction

  // stimulus
  function automatic int random_range(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  // Full-scale taps of alternating sign at mu = 1/2 overshoot the interpolation by a quarter
  // (L = -1024, 9216, 9216, -1024), and full-scale I and Q at an odd multiple of 45 degrees
  // overshoot the rotation by sqrt(2). With a weight in the window range of 0 to 32767 the
  // weighted output stays within 18 bits (|z w| / 8192 <= 131068), so its clamp needs a
  // weight above that range.
  function automatic item_t clamp_item(int index);
    item_t item;
    int tap;
    item.valid = 1'b1;
    item.live = 1'b1;
    item.out_of_window = 1'b0;
    item.frac = 0;
    item.phase = 0;
    item.weight = 8192;
    tap = 32767;
    case (index % ClampItems)
      0, 1: begin
        item.frac = FracSteps / 2;
        for (int t = 0; t < LagrangeTaps; t++) begin
          item.tap_i[t] = (t == 0 || t == 3) ? -32768 : 32767;
          if (index % ClampItems == 1) item.tap_i[t] = -1 - item.tap_i[t];
          item.tap_q[t] = item.tap_i[t];
        end
        return item;
      end
      2: item.phase = RotSteps * 7 / 8;
      3: item.phase = RotSteps * 3 / 8;
      4: item.phase = RotSteps / 8;
      5: item.phase = RotSteps * 5 / 8;
      6: item.weight = 65535;
      default: begin
        tap = -32768;
        item.weight = 65535;
      end
    endcase
    for (int t = 0; t < LagrangeTaps; t++) begin
      item.tap_i[t] = tap;
      item.tap_q[t] = tap;
    end
    return item;
  endfunction

  function automatic item_t make_item(mode_e mode, int index);
    item_t item;
    item.valid = 1'b1;
    item.live = 1'b1;
    item.out_of_window = 1'b0;
    item.frac = random_range(0, FracSteps - 1);
    item.phase = random_range(0, RotSteps - 1);
    item.weight = ($urandom_range(15) == 0) ? 0 : random_range(0, 32767);
    for (int t = 0; t < LagrangeTaps; t++) begin
      item.tap_i[t] = random_range(-32768, 32767);
      item.tap_q[t] = random_range(-32768, 32767);
    end
    case (mode)
      ModeSaturate: begin
        // extreme taps of alternating sign overshoot the interpolation, and
        // odd multiples of 45 degrees push full-scale I and Q past the rotation range
        int polarity = ($urandom_range(1) == 0) ? 1 : -1;
        for (int t = 0; t < LagrangeTaps; t++) begin
          item.tap_i[t] = ((t == 0 || t == 3) ? -polarity : polarity) * 32767;
          item.tap_q[t] = ($urandom_range(1) == 0) ? item.tap_i[t] : random_range(-32768, 32767);
        end
        if ($urandom_range(1) == 0) item.phase = RotSteps / 8 + RotSteps / 4 * random_range(0, 3);
        item.weight = ($urandom_range(1) == 0) ? 32767 : random_range(1, 32767);
      end
      ModeHeavyWeight: begin
        item.weight = random_range(32768, 65535);
      end
      ModeGated: begin
        item.valid = ($urandom_range(3) != 0);
        item.live = ($urandom_range(3) != 0);
        item.out_of_window = ($urandom_range(2) == 0);
        item.weight = random_range(0, 65535);
      end
      ModeSweep: begin
        item.phase  = index % RotSteps;
        item.frac   = index % FracSteps;
        item.weight = 32767;
      end
      ModeClamp: item = clamp_item(index);
      default: ;
    endcase
    return item;
  endfunction

  task automatic drive(item_t delay_item, item_t tap_item);
    valid = delay_item.valid;
    live = delay_item.live;
    out_of_window = delay_item.out_of_window;
    frac = DelayFrac'(delay_item.frac);
    phase = RotIdxW'(delay_item.phase);
    weight = WeightW'(delay_item.weight);
    for (int t = 0; t < LagrangeTaps; t++) begin
      taps[t].i = IqW'(tap_item.tap_i[t]);
      taps[t].q = IqW'(tap_item.tap_q[t]);
    end
  endtask

  // Clamp inputs of the lane past the stage range. Verilator counts no branch of an if whose
  // body is a bare return, so these show in the coverage data that the clamps saturate.
  cov_lane_interp_high: cover property (@(posedge clk) dut.interp_i_q > 32767 || dut.interp_q_q > 32767);
  cov_lane_interp_low: cover property (@(posedge clk) dut.interp_i_q < -32768 || dut.interp_q_q < -32768);
  cov_lane_rotate_high: cover property (@(posedge clk) dut.rot_round_i_q > 32767 || dut.rot_round_q_q > 32767);
  cov_lane_rotate_low: cover property (@(posedge clk) dut.rot_round_i_q < -32768 || dut.rot_round_q_q < -32768);
  cov_lane_weight_high: cover property (@(posedge clk) dut.weighted_round_i_q > 131071 || dut.weighted_round_q_q > 131071);
  cov_lane_weight_low: cover property (@(posedge clk) dut.weighted_round_i_q < -131072 || dut.weighted_round_q_q < -131072);

  // run
  item_t items              [$];
  int    errors = 0;
  int    checked = 0;
  int    saturations = 0;
  int    float_count = 0;
  real   float_max = 0.0;
  real   float_square = 0.0;

  task automatic check(int index);
    longint expected_i, expected_q;
    bit expected_sat;
    real float_i, float_q, error;
    model(items[index], expected_i, expected_q, expected_sat);
    checked++;
    if (expected_sat) saturations++;
    if (longint'(lane.i) != expected_i || longint'(lane.q) != expected_q
        || saturated != expected_sat) begin
      errors++;
      if (errors <= 10) begin
        $error("item %0d: lane (%0d, %0d) sat %0b, expected (%0d, %0d) sat %0b", index, lane.i,
               lane.q, saturated, expected_i, expected_q, expected_sat);
      end
    end
    if (!expected_sat && items[index].valid && items[index].live && !items[index].out_of_window
        && items[index].weight != 0 && items[index].weight <= 32767) begin
      reference(items[index], float_i, float_q);
      error = (real'(expected_i) - float_i) ** 2 + (real'(expected_q) - float_q) ** 2;
      float_square += error;
      float_count++;
      if (error ** 0.5 > float_max) float_max = error ** 0.5;
    end
  endtask

  initial begin
    item_t idle;
    int total;
    void'($urandom(32'h1a2b_0017));
    build_tables();
    idle = make_item(ModeRandom, 0);
    idle.valid = 1'b0;
    drive(idle, idle);

    for (int m = ModeRandom; m <= ModeClamp; m++) begin
      automatic int count = (m == ModeSweep) ? SweepItems :
          (m == ModeClamp) ? ClampItems * ClampRepeats : ItemsPerMode;
      for (int n = 0; n < count; n++) items.push_back(make_item(mode_e'(m), n));
    end
    total = items.size();

    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    for (int n = 0; n < total + LaneDepth + 1; n++) begin
      @(negedge clk);
      drive((n < total) ? items[n] : idle,
            (n >= TapCycles && n - TapCycles < total) ? items[n-TapCycles] : idle);
      if (n >= LaneDepth && n - LaneDepth < total) check(n - LaneDepth);
    end

    $display("lane items checked: %0d, saturating: %0d", checked, saturations);
    $display("float64 reference: %0d items, max error %0.3f LSB, rms %0.3f LSB", float_count,
             float_max, (float_square / real'(float_count)) ** 0.5);
    if (checked != total) $fatal(1, "checked %0d of %0d items", checked, total);
    if (saturations == 0) $fatal(1, "no saturating item was generated");
    foreach (stage_names[stage]) begin
      $display("%s clamp: %0d high, %0d low", stage_names[stage], clamp_high[stage],
               clamp_low[stage]);
      if (clamp_high[stage] == 0 || clamp_low[stage] == 0)
        $fatal(1, "%s clamp not saturated both ways", stage_names[stage]);
    end
    if (float_max > MaxFloatError) $fatal(1, "float64 error above %0.1f LSB", MaxFloatError);
    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
