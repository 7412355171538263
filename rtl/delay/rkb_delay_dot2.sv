`include "rkb_assert.svh"

module rkb_delay_dot2 #(
    parameter int unsigned AW   = 48,
    parameter int unsigned BW   = 34,
    parameter int unsigned TagW = 1
) (
    input logic clk_i,
    input logic rst_ni,

    // a1 b1 +- a2 b2 + addend, Latency cycles after valid_i
    input  logic                    valid_i,
    input  logic signed [   AW-1:0] a1_i,
    input  logic signed [   BW-1:0] b1_i,
    input  logic signed [   AW-1:0] a2_i,
    input  logic signed [   BW-1:0] b2_i,
    input  logic                    subtract_i,
    input  logic signed [AW+BW+1:0] addend_i,
    input  logic        [ TagW-1:0] tag_i,
    output logic                    valid_o,
    output logic signed [AW+BW+1:0] result_o,
    output logic        [ TagW-1:0] tag_o
);

  localparam int unsigned MultLatency = 3;
  localparam int unsigned Latency = MultLatency + 2;
  localparam int unsigned ProdW = AW + BW;
  localparam int unsigned SumW = ProdW + 2;

  // operand registers
  logic signed [AW-1:0] a1_q;
  logic signed [BW-1:0] b1_q;
  logic signed [AW-1:0] a2_q;
  logic signed [BW-1:0] b2_q;

  // The subtraction negates a2 here rather than the product after the
  // multiplier, which leaves only the three-operand add in the last stage.
  // This is exact because a2 never takes the most negative value.
  always_ff @(posedge clk_i) begin
    a1_q <= a1_i;
    b1_q <= b1_i;
    a2_q <= subtract_i ? -a2_i : a2_i;
    b2_q <= b2_i;
  end

  logic signed [ProdW-1:0] product1;
  logic signed [ProdW-1:0] product2;

  rkb_delay_mult #(
      .AW(AW),
      .BW(BW)
  ) u_mult1 (
      .clk_i(clk_i),
      .a_i  (a1_q),
      .b_i  (b1_q),
      .p_o  (product1)
  );

  rkb_delay_mult #(
      .AW(AW),
      .BW(BW)
  ) u_mult2 (
      .clk_i(clk_i),
      .a_i  (a2_q),
      .b_i  (b2_q),
      .p_o  (product2)
  );

  // control alongside the multipliers
  logic [MultLatency:0] valid_q;
  logic [MultLatency:0][SumW-1:0] addend_q;
  logic [MultLatency:0][TagW-1:0] tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      valid_o <= 1'b0;
    end else begin
      valid_q <= {valid_q[MultLatency-1:0], valid_i};
      valid_o <= valid_q[MultLatency];
    end
  end

  always_ff @(posedge clk_i) begin
    addend_q <= {addend_q[MultLatency-1:0], addend_i};
    tag_q <= {tag_q[MultLatency-1:0], tag_i};
    tag_o <= tag_q[MultLatency];
  end

  // combine
  always_ff @(posedge clk_i) begin
    result_o <= SumW'(product1) + SumW'(product2) + $signed(addend_q[MultLatency]);
  end

  `RKB_ASSERT_INIT(Dot2Latency, Latency == 5)
  `RKB_ASSERT_KNOWN(Dot2ValidKnown, valid_o)
  `RKB_ASSERT(Dot2NegateExact, valid_i && subtract_i |-> a2_i != {1'b1, {(AW - 1) {1'b0}}})

endmodule
