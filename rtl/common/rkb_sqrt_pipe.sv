`include "rkb_assert.svh"

module rkb_sqrt_pipe #(
    parameter int unsigned InW  = 52,
    parameter int unsigned TagW = 1
) (
    input logic clk_i,
    input logic rst_ni,

    // root_o = floor(sqrt(radicand_i)), Latency = InW / 4 cycles after valid_i
    input  logic             valid_i,
    input  logic [  InW-1:0] radicand_i,
    input  logic [ TagW-1:0] tag_i,
    output logic             valid_o,
    output logic [InW/2-1:0] root_o,
    output logic [ TagW-1:0] tag_o
);

  localparam int unsigned Latency = InW / 4;
  localparam int unsigned ChunkW = 4;
  localparam int unsigned DigitW = 2;

  // Each stage appends a base-4 digit d to the root r and takes
  // (4r + d)^2 - 16r^2, that is 8r + 1, 16r + 4 or 24r + 9, off the shifted
  // remainder. The stages carry q = 3r + 1 next to r, so 24r + 9 = 8q + 1
  // needs no adder and the next q is picked from q - 1, q and q + 1.
  for (genvar s = 0; s < Latency; s++) begin : gen_stage
    localparam int unsigned PartW = DigitW * s + 5;
    localparam int unsigned TripleInW = DigitW * s + 2;
    localparam int unsigned RootOutW = DigitW * (s + 1);
    localparam int unsigned RemOutW = RootOutW + 1;
    localparam int unsigned TripleOutW = RootOutW + 2;
    localparam int unsigned RestOutW = InW - ChunkW * (s + 1);

    logic [PartW-1:0] partial;
    logic [PartW-1:0] trial_one;
    logic [PartW-1:0] trial_two;
    logic [PartW-1:0] trial_three;
    logic [PartW:0] diff_one;
    logic [PartW:0] diff_two;
    logic [PartW:0] diff_three;
    logic [DigitW-1:0] digit;
    logic [RootOutW-1:0] root;
    logic [TripleInW-1:0] triple_in;

    // stage inputs
    if (s == 0) begin : gen_first
      assign partial = PartW'(radicand_i[InW-1-:ChunkW]);
      assign trial_one = PartW'(1);
      assign trial_two = PartW'(4);
      assign triple_in = TripleInW'(1);
      assign root = digit;
    end else begin : gen_next
      localparam int unsigned RootInW = DigitW * s;

      logic [RootInW-1:0] root_in;

      assign root_in = gen_stage[s-1].root_q;
      assign triple_in = gen_stage[s-1].gen_carry.triple_q;
      assign partial = {
        gen_stage[s-1].gen_carry.remainder_q,
        gen_stage[s-1].gen_carry.rest_q[InW-ChunkW*s-1-:ChunkW]
      };
      assign trial_one = PartW'({root_in, 3'b001});
      assign trial_two = PartW'({root_in, 4'b0100});
      assign root = {root_in, digit};
    end

    assign trial_three = {triple_in, 3'b001};

    // digit selection
    assign diff_one = {1'b0, partial} - {1'b0, trial_one};
    assign diff_two = {1'b0, partial} - {1'b0, trial_two};
    assign diff_three = {1'b0, partial} - {1'b0, trial_three};

    always_comb begin
      if (!diff_three[PartW]) begin
        digit = 2'd3;
      end else if (!diff_two[PartW]) begin
        digit = 2'd2;
      end else if (!diff_one[PartW]) begin
        digit = 2'd1;
      end else begin
        digit = 2'd0;
      end
    end

    // stage registers
    logic [RootOutW-1:0] root_q;

    always_ff @(posedge clk_i) begin
      root_q <= root;
    end

    if (s < Latency - 1) begin : gen_carry
      logic [  RemOutW-1:0] remainder;
      logic [ TripleInW-1:0] triple_less;
      logic [ TripleInW-1:0] triple_more;
      logic [TripleOutW-1:0] triple;
      logic [ RestOutW-1:0] rest;
      logic [  RemOutW-1:0] remainder_q;
      logic [TripleOutW-1:0] triple_q;
      logic [ RestOutW-1:0] rest_q;

      // the remainder is at most 2r, so its top bits are dropped
      always_comb begin
        case (digit)
          2'd0: remainder = RemOutW'(partial);
          2'd1: remainder = RemOutW'(diff_one);
          2'd2: remainder = RemOutW'(diff_two);
          default: remainder = RemOutW'(diff_three);
        endcase
      end

      // next q = 12r + 3d + 1
      assign triple_less = triple_in - TripleInW'(1);
      assign triple_more = triple_in + TripleInW'(1);

      always_comb begin
        case (digit)
          2'd0: triple = {triple_less, 2'b01};
          2'd1: triple = {triple_in, 2'b00};
          2'd2: triple = {triple_in, 2'b11};
          default: triple = {triple_more, 2'b10};
        endcase
      end

      if (s == 0) begin : gen_rest_first
        assign rest = radicand_i[RestOutW-1:0];
      end else begin : gen_rest_next
        assign rest = gen_stage[s-1].gen_carry.rest_q[RestOutW-1:0];
      end

      always_ff @(posedge clk_i) begin
        remainder_q <= remainder;
        triple_q <= triple;
        rest_q <= rest;
      end
    end
  end

  assign root_o = gen_stage[Latency-1].root_q;

  // valid and tag
  logic [Latency-1:0] valid_q;
  logic [Latency-1:0][TagW-1:0] tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q[0] <= valid_i;
      for (int i = 1; i < int'(Latency); i++) begin
        valid_q[i] <= valid_q[i-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    tag_q[0] <= tag_i;
    for (int i = 1; i < int'(Latency); i++) begin
      tag_q[i] <= tag_q[i-1];
    end
  end

  assign valid_o = valid_q[Latency-1];
  assign tag_o   = tag_q[Latency-1];

  `RKB_ASSERT_INIT(SqrtInWMultipleOfFour, InW % ChunkW == 0 && InW >= ChunkW)
  `RKB_ASSERT_KNOWN(SqrtValidKnown, valid_o)

endmodule
