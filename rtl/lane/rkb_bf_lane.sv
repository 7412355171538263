`include "rkb_assert.svh"

module rkb_bf_lane
  import rkb_pkg::*;
  import rkb_tables_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      valid_i,
    input  logic                      live_i,
    input  logic                      out_of_window_i,
    input  logic      [DelayFrac-1:0] frac_i,
    input  logic      [  RotIdxW-1:0] phase_i,
    input  weight_t                   weight_i,
    input  tap_set_t                  taps_i,
    output lane_out_t                 lane_o,
    output logic                      saturated_o
);

  // stage counts, in cycles after the delay word
  localparam int unsigned TapCycles = 2;
  localparam int unsigned TrigLookupCycle = 6;
  localparam int unsigned WeightUseCycle = 12;
  localparam int unsigned ContribStages = LaneDepth - 1;
  localparam int unsigned RotSatDelay = 3;

  // arithmetic widths
  localparam int unsigned CoefFrac = 14;
  localparam int unsigned TrigFrac = 15;
  localparam int unsigned WeightFrac = 13;
  localparam int unsigned ProductW = SampleW + CoefW;
  localparam int unsigned PairW = ProductW + 1;
  localparam int unsigned TotalW = ProductW + 2;
  localparam int unsigned InterpW = TotalW - CoefFrac;
  localparam int unsigned RotProductW = IqW + TrigW;
  localparam int unsigned RotSumW = RotProductW + 1;
  localparam int unsigned RotRoundW = RotSumW - TrigFrac;
  localparam int unsigned WeightedW = IqW + WeightW + 1;
  localparam int unsigned WeightedRoundW = WeightedW - WeightFrac;
  localparam int unsigned QuarterW = RotIdxW - 2;

  localparam logic signed [TotalW-1:0] InterpHalf = TotalW'(1) <<< (CoefFrac - 1);
  localparam logic signed [RotSumW-1:0] RotHalf = RotSumW'(1) <<< (TrigFrac - 1);
  localparam logic signed [WeightedW-1:0] WeightHalf = WeightedW'(1) <<< (WeightFrac - 1);

  localparam logic signed [InterpW-1:0] InterpMax = InterpW'((1 <<< (IqW - 1)) - 1);
  localparam logic signed [InterpW-1:0] InterpMin = -InterpW'(1 <<< (IqW - 1));
  localparam logic signed [RotRoundW-1:0] RotMax = RotRoundW'((1 <<< (IqW - 1)) - 1);
  localparam logic signed [RotRoundW-1:0] RotMin = -RotRoundW'(1 <<< (IqW - 1));
  localparam logic signed [WeightedRoundW-1:0] LaneMax = WeightedRoundW'((1 <<< (LaneOutW - 1)) - 1);
  localparam logic signed [WeightedRoundW-1:0] LaneMin = -WeightedRoundW'(1 <<< (LaneOutW - 1));

  // saturation to the stage output width
  function automatic logic signed [InterpW-1:0] clamp_interp(logic signed [InterpW-1:0] value);
    if (value > InterpMax) return InterpMax;
    if (value < InterpMin) return InterpMin;
    return value;
  endfunction

  function automatic logic signed [RotRoundW-1:0] clamp_rot(logic signed [RotRoundW-1:0] value);
    if (value > RotMax) return RotMax;
    if (value < RotMin) return RotMin;
    return value;
  endfunction

  function automatic logic signed [WeightedRoundW-1:0] clamp_lane(
      logic signed [WeightedRoundW-1:0] value);
    if (value > LaneMax) return LaneMax;
    if (value < LaneMin) return LaneMin;
    return value;
  endfunction

  // control and coefficient delays
  logic    [DelayFrac-1:0] frac_q   [      TapCycles];
  logic    [  RotIdxW-1:0] phase_q  [TrigLookupCycle];
  weight_t                 weight_q [ WeightUseCycle];
  logic                    contrib_q[  ContribStages];

  always_ff @(posedge clk_i) begin
    frac_q[0]   <= frac_i;
    phase_q[0]  <= phase_i;
    weight_q[0] <= (valid_i && live_i && !out_of_window_i) ? weight_i : '0;
    for (int n = 1; n < TapCycles; n++) frac_q[n] <= frac_q[n-1];
    for (int n = 1; n < TrigLookupCycle; n++) phase_q[n] <= phase_q[n-1];
    for (int n = 1; n < WeightUseCycle; n++) weight_q[n] <= weight_q[n-1];
  end

  // a lane contributes only with a non-zero weight, and only then counts saturation
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int n = 0; n < ContribStages; n++) contrib_q[n] <= 1'b0;
    end else begin
      contrib_q[0] <= valid_i && live_i && !out_of_window_i && (weight_i != '0);
      for (int n = 1; n < ContribStages; n++) contrib_q[n] <= contrib_q[n-1];
    end
  end

  // tap capture and Lagrange coefficients
  iq_t                     tap_q [LagrangeTaps];
  logic signed [CoefW-1:0] coef_q[LagrangeTaps];

  always_ff @(posedge clk_i) begin
    for (int t = 0; t < LagrangeTaps; t++) tap_q[t] <= taps_i[t];
    coef_q[0] <= LagrangeTap0[frac_q[TapCycles-1]];
    coef_q[1] <= LagrangeTap1[frac_q[TapCycles-1]];
    coef_q[2] <= LagrangeTap2[frac_q[TapCycles-1]];
    coef_q[3] <= LagrangeTap3[frac_q[TapCycles-1]];
  end

  // interpolation
  logic signed [ProductW-1:0] product_i_q  [LagrangeTaps];
  logic signed [ProductW-1:0] product_q_q  [LagrangeTaps];
  logic signed [   PairW-1:0] pair_i_q     [           2];
  logic signed [   PairW-1:0] pair_q_q     [           2];
  logic signed [  TotalW-1:0] total_i_q;
  logic signed [  TotalW-1:0] total_q_q;
  logic signed [ InterpW-1:0] interp_i_q;
  logic signed [ InterpW-1:0] interp_q_q;
  logic signed [     IqW-1:0] y_i_q;
  logic signed [     IqW-1:0] y_q_q;
  logic                       interp_sat_q;

  always_ff @(posedge clk_i) begin
    for (int t = 0; t < LagrangeTaps; t++) begin
      product_i_q[t] <= tap_q[t].i * coef_q[t];
      product_q_q[t] <= tap_q[t].q * coef_q[t];
    end

    for (int p = 0; p < 2; p++) begin
      pair_i_q[p] <= PairW'(product_i_q[2*p]) + PairW'(product_i_q[2*p+1]);
      pair_q_q[p] <= PairW'(product_q_q[2*p]) + PairW'(product_q_q[2*p+1]);
    end

    total_i_q <= TotalW'(pair_i_q[0]) + TotalW'(pair_i_q[1]);
    total_q_q <= TotalW'(pair_q_q[0]) + TotalW'(pair_q_q[1]);

    interp_i_q <= InterpW'((total_i_q + InterpHalf) >>> CoefFrac);
    interp_q_q <= InterpW'((total_q_q + InterpHalf) >>> CoefFrac);

    y_i_q <= IqW'(clamp_interp(interp_i_q));
    y_q_q <= IqW'(clamp_interp(interp_q_q));
    interp_sat_q <= (interp_i_q > InterpMax) || (interp_i_q < InterpMin)
                 || (interp_q_q > InterpMax) || (interp_q_q < InterpMin);
  end

  // quarter-wave cos and sin tables
  logic        [         1:0] quadrant_q;
  logic signed [   TrigW-1:0] quarter_cos_q;
  logic signed [   TrigW-1:0] quarter_sin_q;
  logic signed [   TrigW-1:0] cos_q;
  logic signed [   TrigW-1:0] sin_q;
  logic        [QuarterW-1:0] quarter_index;
  trig_t                      folded;

  assign quarter_index = phase_q[TrigLookupCycle-1][QuarterW-1:0];
  assign folded = fold_quadrant(quadrant_q, quarter_cos_q, quarter_sin_q);

  always_ff @(posedge clk_i) begin
    quadrant_q    <= phase_q[TrigLookupCycle-1][RotIdxW-1:QuarterW];
    quarter_cos_q <= RotCosQuarter[quarter_index];
    quarter_sin_q <= RotSinQuarter[quarter_index];
    cos_q         <= folded.cos;
    sin_q         <= folded.sin;
  end

  // rotation
  logic signed [RotProductW-1:0] rot_ic_q;
  logic signed [RotProductW-1:0] rot_qs_q;
  logic signed [RotProductW-1:0] rot_is_q;
  logic signed [RotProductW-1:0] rot_qc_q;
  logic signed [    RotSumW-1:0] rot_sum_i_q;
  logic signed [    RotSumW-1:0] rot_sum_q_q;
  logic signed [  RotRoundW-1:0] rot_round_i_q;
  logic signed [  RotRoundW-1:0] rot_round_q_q;
  logic signed [        IqW-1:0] z_i_q;
  logic signed [        IqW-1:0] z_q_q;
  logic                          rot_sat_q;
  logic                          interp_sat_delay_q[RotSatDelay];

  always_ff @(posedge clk_i) begin
    rot_ic_q <= y_i_q * cos_q;
    rot_qs_q <= y_q_q * sin_q;
    rot_is_q <= y_i_q * sin_q;
    rot_qc_q <= y_q_q * cos_q;

    rot_sum_i_q <= RotSumW'(rot_ic_q) - RotSumW'(rot_qs_q);
    rot_sum_q_q <= RotSumW'(rot_is_q) + RotSumW'(rot_qc_q);

    rot_round_i_q <= RotRoundW'((rot_sum_i_q + RotHalf) >>> TrigFrac);
    rot_round_q_q <= RotRoundW'((rot_sum_q_q + RotHalf) >>> TrigFrac);

    interp_sat_delay_q[0] <= interp_sat_q;
    for (int n = 1; n < RotSatDelay; n++) interp_sat_delay_q[n] <= interp_sat_delay_q[n-1];

    z_i_q <= IqW'(clamp_rot(rot_round_i_q));
    z_q_q <= IqW'(clamp_rot(rot_round_q_q));
    rot_sat_q <= interp_sat_delay_q[RotSatDelay-1]
              || (rot_round_i_q > RotMax) || (rot_round_i_q < RotMin)
              || (rot_round_q_q > RotMax) || (rot_round_q_q < RotMin);
  end

  // weighting, the weight taken as unsigned
  logic signed [     WeightedW-1:0] weighted_i_q;
  logic signed [     WeightedW-1:0] weighted_q_q;
  logic signed [WeightedRoundW-1:0] weighted_round_i_q;
  logic signed [WeightedRoundW-1:0] weighted_round_q_q;
  logic                             weight_sat_q       [2];

  always_ff @(posedge clk_i) begin
    weighted_i_q <= z_i_q * $signed({1'b0, weight_q[WeightUseCycle-1]});
    weighted_q_q <= z_q_q * $signed({1'b0, weight_q[WeightUseCycle-1]});
    weight_sat_q[0] <= rot_sat_q;

    weighted_round_i_q <= WeightedRoundW'((weighted_i_q + WeightHalf) >>> WeightFrac);
    weighted_round_q_q <= WeightedRoundW'((weighted_q_q + WeightHalf) >>> WeightFrac);
    weight_sat_q[1] <= weight_sat_q[0];

    lane_o.i <= LaneOutW'(clamp_lane(weighted_round_i_q));
    lane_o.q <= LaneOutW'(clamp_lane(weighted_round_q_q));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      saturated_o <= 1'b0;
    end else begin
      saturated_o <= contrib_q[ContribStages-1]
                  && (weight_sat_q[1]
                      || (weighted_round_i_q > LaneMax) || (weighted_round_i_q < LaneMin)
                      || (weighted_round_q_q > LaneMax) || (weighted_round_q_q < LaneMin));
    end
  end

  `RKB_ASSERT_INIT(DepthMatchesStages, LaneDepth == 15)
  `RKB_ASSERT_INIT(QuarterTableSize, $size(RotCosQuarter) == 2 ** QuarterW)
  `RKB_ASSERT(WeightKnown, valid_i && live_i |-> !$isunknown(weight_i))

endmodule
