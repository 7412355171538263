`include "rkb_assert.svh"

// g(v) = rnd(v x scale, 18), saturated to GeoW bits, three pipeline stages
module rkb_tx_scale
  import rkb_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     valid_i,
    input  logic signed [      31:0] value_i,
    input  logic        [ScaleW-1:0] scale_i,
    output logic                     valid_o,
    output logic signed [  GeoW-1:0] geo_o
);

  localparam int unsigned LowW = 16;
  localparam int unsigned ScaleLowW = 13;
  localparam int unsigned ScaleHighW = ScaleW - ScaleLowW;
  localparam int unsigned RoundShift = ScaleFrac + MmFrac - GeoFrac;
  localparam int unsigned ProductW = 32 + ScaleW + 1;
  localparam int unsigned RoundedW = ProductW - RoundShift;
  localparam logic signed [RoundedW-1:0] GeoMax = RoundedW'((2 ** (GeoW - 1)) - 1);
  localparam logic signed [RoundedW-1:0] GeoMin = -GeoMax - RoundedW'(1);

  logic        [                2:0] valid_q;

  // partial products
  logic signed [           LowW-1:0] value_high;
  logic        [           LowW-1:0] value_low;
  logic        [      ScaleLowW-1:0] scale_low;
  logic        [     ScaleHighW-1:0] scale_high;
  logic signed [   LowW+ScaleLowW:0] high_low_q;
  logic signed [  LowW+ScaleHighW:0] high_high_q;
  logic        [ LowW+ScaleLowW-1:0] low_low_q;
  logic        [LowW+ScaleHighW-1:0] low_high_q;

  assign value_high = value_i[31:LowW];
  assign value_low  = value_i[LowW-1:0];
  assign scale_low  = scale_i[ScaleLowW-1:0];
  assign scale_high = scale_i[ScaleW-1:ScaleLowW];

  always_ff @(posedge clk_i) begin
    high_low_q  <= value_high * $signed({1'b0, scale_low});
    high_high_q <= value_high * $signed({1'b0, scale_high});
    low_low_q   <= value_low * scale_low;
    low_high_q  <= value_low * scale_high;
  end

  // middle terms
  logic signed [ProductW-1:0] middle_q;
  logic signed [ProductW-1:0] outer_q;

  logic signed [ProductW-1:0] high_low_term;
  logic signed [ProductW-1:0] low_high_term;
  logic signed [ProductW-1:0] high_high_term;
  logic signed [ProductW-1:0] low_low_term;

  assign high_low_term  = ProductW'(high_low_q) <<< LowW;
  assign low_high_term  = ProductW'($signed({1'b0, low_high_q})) <<< ScaleLowW;
  assign high_high_term = ProductW'(high_high_q) <<< (LowW + ScaleLowW);
  assign low_low_term   = ProductW'($signed({1'b0, low_low_q}));

  always_ff @(posedge clk_i) begin
    middle_q <= high_low_term + low_high_term;
    outer_q  <= high_high_term + low_low_term + (ProductW'(1) <<< (RoundShift - 1));
  end

  // sum, round and saturate
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [ProductW-1:0] product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [RoundedW-1:0] rounded;

  assign product = middle_q + outer_q;
  assign rounded = RoundedW'(product >>> RoundShift);

  always_ff @(posedge clk_i) begin
    if (rounded > GeoMax) begin
      geo_o <= GeoMax[GeoW-1:0];
    end else if (rounded < GeoMin) begin
      geo_o <= GeoMin[GeoW-1:0];
    end else begin
      geo_o <= rounded[GeoW-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[1:0], valid_i};
    end
  end

  assign valid_o = valid_q[2];

  `RKB_ASSERT_KNOWN(ScaleValidKnown, valid_o)

endmodule
