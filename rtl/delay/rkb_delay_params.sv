`include "rkb_assert.svh"

module rkb_delay_params
  import rkb_pkg::*;
  import rkb_delay_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // results of one line, from registers of the preparation
    input logic                                        valid_i,
    input logic        [ParamGroups-1:0][MaxLines-1:0] write_i,
    input tx_mode_e                                    mode_i,
    input logic signed [     PointW-1:0]               point_x_i,
    input logic signed [     PointW-1:0]               point_z_i,
    input logic signed [       DirW-1:0]               dir_x_i,
    input logic signed [       DirW-1:0]               dir_z_i,
    input logic signed [       QuoW-1:0]               foot_i,
    input logic                                        zone_i,
    input logic signed [        JhW-1:0]               zone_lo_i,
    input logic signed [        JhW-1:0]               zone_hi_i,
    input logic signed [       LinW-1:0]               lin_i,
    input logic signed [     SigmaW-1:0]               slope_i,
    input logic signed [     PlaneW-1:0]               plane_i,
    input logic signed [     SlopeW-1:0]               plane_slope_i,

    // event words once every line is done, of which the control and depth
    // fields are read
    input logic                    done_i,
    // verilator lint_off UNUSEDSIGNAL
    input event_entry_t            entry_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic signed  [GeoW-1:0] focus_x_i,
    input logic signed  [GeoW-1:0] focus_z_i,
    input logic signed  [GeoW-1:0] range0_i,
    input logic signed  [RefW-1:0] reference_i,
    input logic signed  [GeoW-1:0] lens_i,

    // parameters of the current event, taken over on fire_i
    input  logic          fire_i,
    output event_param_t  event_o,
    output line_geo_vec_t line_geo_o,
    output line_tx_vec_t  line_tx_o
);

  localparam int unsigned BaseW = RefW + 2;
  localparam int unsigned OffsetW = PlaneW + 2;
  localparam int unsigned LowW = 36;
  localparam int unsigned TurnHighW = DiffW - LowW;
  localparam int unsigned PlaneHighW = OffsetW - LowW;

  function automatic logic signed [JhW-1:0] sat_jh(logic signed [DiffW-1:0] value);
    if (value > DiffW'((2 ** (JhW - 1)) - 1)) return JhW'((2 ** (JhW - 1)) - 1);
    if (value < -DiffW'(2 ** (JhW - 1))) return JhW'(-(2 ** (JhW - 1)));
    return JhW'(value);
  endfunction

  function automatic logic signed [LinW-1:0] sat_lin(logic signed [OffsetW-1:0] value);
    if (value > OffsetW'((2 ** (LinW - 1)) - 1)) return LinW'((2 ** (LinW - 1)) - 1);
    if (value < -OffsetW'(2 ** (LinW - 1))) return LinW'(-(2 ** (LinW - 1)));
    return LinW'(value);
  endfunction

  logic focused;

  assign focused = mode_i == ModeFocused;

  // reference and lens
  logic signed [BaseW-1:0] base_sum;
  logic signed [FineDtxW-1:0] tx_base;

  assign base_sum = (BaseW'(lens_i) <<< (RefFrac - FineFrac))
                  + (focused ? BaseW'(reference_i) : -BaseW'(reference_i));
  assign tx_base = FineDtxW'(base_sum <<< (DtxFrac - RefFrac));

  // Plane reference, lens and rounding, fixed once the reference is known.
  // The front truncates to 2^-DtxFrac, so one and a half of its units are
  // added here, half for that truncation and one for the half fine unit that
  // the truncated receive root loses on average.
  logic signed [OffsetW-1:0] plane_offset_q;

  always_ff @(posedge clk_i) begin
    plane_offset_q <= (OffsetW'(lens_i) <<< (LinFrac - FineFrac))
                    - (OffsetW'(reference_i) <<< (LinFrac - RefFrac))
                    + OffsetW'(3 * 2 ** (LinFrac - DtxFrac - 1));
  end

  // The sign of the transmit path turns at -floor((range0 - foot) / 2^JhShift),
  // taken as floor((foot + start_bias) / 2^JhShift) with one add.
  logic signed [DiffW-1:0] start_bias_q;

  always_ff @(posedge clk_i) begin
    start_bias_q <= DiffW'((2 ** JhShift) - 1) - DiffW'(range0_i);
  end

  // stage 1: points, slopes and the low halves of the two long sums, with their carries
  typedef struct packed {
    logic plane;
    logic signed [PointW-1:0] p0_x;
    logic signed [PointW-1:0] p0_z;
    logic signed [DirW-1:0] u_x;
    logic signed [DirW-1:0] u_z;
    logic [LowW:0] turn_low;
    logic [TurnHighW-1:0] foot_high;
    logic signed [JhW-1:0] zone_lo;
    logic signed [JhW-1:0] zone_hi;
    logic signed [LinW-1:0] lin;
    logic [LowW:0] plane_low;
    logic [PlaneHighW-1:0] plane_high;
    logic signed [SlopeW-1:0] lin1;
    logic zone;
  } line_sum_t;

  logic [ParamGroups-1:0][MaxLines-1:0] write1_q;
  line_sum_t sum1_q;
  logic signed [DiffW-1:0] foot_wide;
  logic signed [OffsetW-1:0] plane_wide;

  assign foot_wide  = DiffW'(foot_i);
  assign plane_wide = OffsetW'(plane_i);

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write1_q <= '0;
    end else begin
      write1_q <= write_i;
    end
  end

  always_ff @(posedge clk_i) begin
    sum1_q <= '{
        plane: mode_i == ModePlane,
        p0_x: point_x_i + PointW'(2 ** (PointFrac - FineFrac - 1)),
        p0_z: point_z_i + PointW'(2 ** (PointFrac - FineFrac - 1)),
        u_x: dir_x_i,
        u_z: dir_z_i,
        turn_low: (LowW + 1)'(foot_wide[LowW-1:0]) + (LowW + 1)'(start_bias_q[LowW-1:0]),
        foot_high: TurnHighW'(foot_wide >>> LowW),
        zone_lo: zone_lo_i,
        zone_hi: zone_hi_i,
        lin: lin_i,
        plane_low: (LowW + 1)'(plane_wide[LowW-1:0]) + (LowW + 1)'(plane_offset_q[LowW-1:0]),
        plane_high: PlaneHighW'(plane_wide >>> LowW),
        lin1: mode_i == ModePlane ? plane_slope_i : SlopeW'(slope_i) <<< JhShift,
        zone: mode_i != ModePlane && focused && zone_i
    };
  end

  // stage 2: high halves, limits and the shadow set
  logic [TurnHighW-1:0] turn_high;
  logic [PlaneHighW-1:0] plane_lin_high;
  logic signed [DiffW-1:0] turn_sum;
  logic signed [OffsetW-1:0] plane_lin;

  assign turn_high = sum1_q.foot_high + TurnHighW'(start_bias_q >>> LowW)
                   + TurnHighW'(sum1_q.turn_low[LowW]);
  assign plane_lin_high = sum1_q.plane_high + PlaneHighW'(plane_offset_q >>> LowW)
                        + PlaneHighW'(sum1_q.plane_low[LowW]);
  assign turn_sum = {turn_high, sum1_q.turn_low[LowW-1:0]};
  assign plane_lin = {plane_lin_high, sum1_q.plane_low[LowW-1:0]};

  line_geo_vec_t geo_shadow_q;
  line_tx_vec_t  tx_shadow_q;
  event_param_t  event_shadow_q;

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < MaxLines; l++) begin
      if (write1_q[0][l]) geo_shadow_q[l].p0_x <= sum1_q.p0_x;
      if (write1_q[1][l]) geo_shadow_q[l].p0_z <= sum1_q.p0_z;
      if (write1_q[2][l]) geo_shadow_q[l].u_x <= sum1_q.u_x;
      if (write1_q[3][l]) geo_shadow_q[l].u_z <= sum1_q.u_z;
      if (write1_q[4][l]) tx_shadow_q[l].sign_from <= sat_jh(turn_sum >>> JhShift);
      if (write1_q[5][l]) tx_shadow_q[l].zone_lo <= sum1_q.zone_lo;
      if (write1_q[6][l]) tx_shadow_q[l].zone_hi <= sum1_q.zone_hi;
      if (write1_q[7][l]) tx_shadow_q[l].lin0 <= sum1_q.plane ? sat_lin(plane_lin) : sum1_q.lin;
      if (write1_q[8][l]) tx_shadow_q[l].lin1 <= sum1_q.lin1;
      if (write1_q[9][l]) tx_shadow_q[l].zone <= sum1_q.zone;
    end
  end

  always_ff @(posedge clk_i) begin
    if (done_i) begin
      event_shadow_q.mode <= entry_i.ctrl.mode;
      event_shadow_q.lines <= entry_i.ctrl.lines;
      event_shadow_q.ch128 <= entry_i.ctrl.ch128;
      event_shadow_q.dec4 <= entry_i.ctrl.dec4;
      event_shadow_q.depth_count <= entry_i.depth_count;
      event_shadow_q.focus_x <= focus_x_i;
      event_shadow_q.focus_z <= focus_z_i;
      event_shadow_q.tx_base <= tx_base;
    end
  end

  // current event
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_o <= '0;
    end else if (fire_i) begin
      event_o <= event_shadow_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fire_i) begin
      line_geo_o <= geo_shadow_q;
      line_tx_o  <= tx_shadow_q;
    end
  end

  `RKB_ASSERT(ParamsNotDuringFire, valid_i |-> !fire_i)
  `RKB_ASSERT(ParamsWrittenBeforeFire, fire_i |-> write1_q == '0)
  `RKB_ASSERT_KNOWN(ParamsModeKnown, event_o.mode)

endmodule
