`include "rkb_assert.svh"

module rkb_delay_convert
  import rkb_pkg::*;
#(
    parameter int unsigned TagW = 1
) (
    input logic clk_i,
    input logic rst_ni,

    // g(v) = rnd(v x scale, 18), saturated to GeoW bits, Latency cycles later
    input  logic                     valid_i,
    input  logic signed [      32:0] value_i,
    input  logic        [ScaleW-1:0] scale_i,
    input  logic        [  TagW-1:0] tag_i,
    output logic                     valid_o,
    output logic signed [  GeoW-1:0] geo_o,
    output logic        [  TagW-1:0] tag_o
);

  localparam int unsigned Latency = 4;
  localparam int unsigned MultLatency = 3;
  localparam int unsigned ValueW = 33;
  localparam int unsigned FactorW = ScaleW + 1;
  localparam int unsigned ProdW = ValueW + FactorW;
  localparam int unsigned Shift = 18;
  localparam int unsigned RoundedW = ProdW - Shift;
  localparam logic signed [RoundedW-1:0] GeoMax = RoundedW'((2 ** (GeoW - 1)) - 1);
  localparam logic signed [RoundedW-1:0] GeoMin = -GeoMax - RoundedW'(1);

  logic signed [ProdW-1:0] product;

  rkb_delay_mult #(
      .AW(ValueW),
      .BW(FactorW)
  ) u_mult (
      .clk_i(clk_i),
      .a_i  (value_i),
      .b_i  ({1'b0, scale_i}),
      .p_o  (product)
  );

  // control alongside the multiplier
  logic [MultLatency-1:0] valid_q;
  logic [MultLatency-1:0][TagW-1:0] tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      valid_o <= 1'b0;
    end else begin
      valid_q <= {valid_q[MultLatency-2:0], valid_i};
      valid_o <= valid_q[MultLatency-1];
    end
  end

  always_ff @(posedge clk_i) begin
    tag_q <= {tag_q[MultLatency-2:0], tag_i};
    tag_o <= tag_q[MultLatency-1];
  end

  // round and saturate
  logic signed [ProdW-1:0] biased;
  logic signed [RoundedW-1:0] rounded;

  assign biased  = product + ProdW'(2 ** (Shift - 1));
  assign rounded = RoundedW'(biased >>> Shift);

  always_ff @(posedge clk_i) begin
    if (rounded > GeoMax) begin
      geo_o <= GeoMax[GeoW-1:0];
    end else if (rounded < GeoMin) begin
      geo_o <= GeoMin[GeoW-1:0];
    end else begin
      geo_o <= rounded[GeoW-1:0];
    end
  end

  `RKB_ASSERT_INIT(ConvertLatency, Latency == MultLatency + 1)
  `RKB_ASSERT_KNOWN(ConvertValidKnown, valid_o)

endmodule
