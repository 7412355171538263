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

  localparam int unsigned Latency = 5;
  localparam int unsigned AddendStages = 2;
  localparam int unsigned ChunkW = 15;
  localparam int unsigned PartW = 32;
  localparam int unsigned SumW = AW + BW + 2;
  localparam int unsigned LowW = SumW / 4;
  localparam int unsigned MidW = (SumW - LowW) / 2;
  localparam int unsigned HighW = SumW - LowW - MidW;
  localparam int unsigned NumA = (AW <= ChunkW + 1) ? 1 : (AW - 2) / ChunkW + 1;
  localparam int unsigned NumB = (BW <= ChunkW + 1) ? 1 : (BW - 2) / ChunkW + 1;
  localparam int unsigned NumParts = NumA * NumB;
  localparam int unsigned NumTerms = 2 * NumParts + 1;

  // operands left after each level of 3:2 compressors
  function automatic int unsigned level_terms(int unsigned level);
    int unsigned terms = NumTerms;
    for (int unsigned k = 0; k < level; k++) terms -= terms / 3;
    return terms;
  endfunction

  function automatic int unsigned tree_levels();
    int unsigned levels = 0;
    while (level_terms(levels) > 2) levels++;
    return levels;
  endfunction

  localparam int unsigned Levels = tree_levels();

  // Every operand is cut into unsigned 15-bit pieces and a signed top piece of
  // at most 16 bits, so each partial product is a signed 16x16 multiply. Only
  // the selected piece of each shifted operand is used.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic signed [15:0] chunk_a(logic signed [AW-1:0] value, int unsigned index);
    logic signed [AW+ChunkW:0] shifted;
    shifted = (AW + ChunkW + 1)'(value) >>> (ChunkW * index);
    return (index == NumA - 1) ? 16'(shifted) : {1'b0, shifted[ChunkW-1:0]};
  endfunction

  function automatic logic signed [15:0] chunk_b(logic signed [BW-1:0] value, int unsigned index);
    logic signed [BW+ChunkW:0] shifted;
    shifted = (BW + ChunkW + 1)'(value) >>> (ChunkW * index);
    return (index == NumB - 1) ? 16'(shifted) : {1'b0, shifted[ChunkW-1:0]};
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // operand registers
  logic signed [AW-1:0] a1_q;
  logic signed [BW-1:0] b1_q;
  logic signed [AW-1:0] a2_q;
  logic signed [BW-1:0] b2_q;

  // The subtraction negates a2 here rather than the product after the
  // multiplier. This is exact because a2 never takes the most negative value.
  always_ff @(posedge clk_i) begin
    a1_q <= a1_i;
    b1_q <= b1_i;
    a2_q <= subtract_i ? -a2_i : a2_i;
    b2_q <= b2_i;
  end

  // partial products
  logic [1:0][NumA-1:0][NumB-1:0][PartW-1:0] part_q;

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < int'(NumA); i++) begin
      for (int j = 0; j < int'(NumB); j++) begin
        part_q[0][i][j] <= chunk_a(a1_q, i) * chunk_b(b1_q, j);
        part_q[1][i][j] <= chunk_a(a2_q, i) * chunk_b(b2_q, j);
      end
    end
  end

  // control alongside the products
  logic [Latency-2:0] valid_q;
  logic [AddendStages-1:0][SumW-1:0] addend_q;
  logic [Latency-2:0][TagW-1:0] tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      valid_o <= 1'b0;
    end else begin
      valid_q <= {valid_q[Latency-3:0], valid_i};
      valid_o <= valid_q[Latency-2];
    end
  end

  always_ff @(posedge clk_i) begin
    addend_q <= {addend_q[AddendStages-2:0], addend_i};
    tag_q <= {tag_q[Latency-3:0], tag_i};
    tag_o <= tag_q[Latency-2];
  end

  // The partial products of both terms and the addend are reduced to a sum
  // and a carry word without carry propagation, and the carries are then
  // propagated over three stages, a quarter of the width in the first.
  // Entries beyond a level's count are tied to zero.
  // verilator lint_off UNUSEDSIGNAL
  logic [Levels:0][NumTerms-1:0][SumW-1:0] terms;
  // verilator lint_on UNUSEDSIGNAL

  for (genvar t = 0; t < 2; t++) begin : gen_term
    for (genvar i = 0; i < NumA; i++) begin : gen_a
      for (genvar j = 0; j < NumB; j++) begin : gen_b
        logic signed [SumW-1:0] part;

        assign part = SumW'($signed(part_q[t][i][j]));
        assign terms[0][t*NumParts+i*NumB+j] = part << (ChunkW * (i + j));
      end
    end
  end

  assign terms[0][NumTerms-1] = addend_q[AddendStages-1];

  for (genvar k = 0; k < Levels; k++) begin : gen_level
    localparam int unsigned Terms = level_terms(k);
    localparam int unsigned Groups = Terms / 3;

    for (genvar g = 0; g < Groups; g++) begin : gen_compress
      logic [SumW-1:0] x;
      logic [SumW-1:0] y;
      logic [SumW-1:0] z;

      assign x = terms[k][3*g];
      assign y = terms[k][3*g+1];
      assign z = terms[k][3*g+2];
      assign terms[k+1][2*g] = x ^ y ^ z;
      assign terms[k+1][2*g+1] = ((x & y) | (x & z) | (y & z)) << 1;
    end

    for (genvar r = 3 * Groups; r < Terms; r++) begin : gen_pass
      assign terms[k+1][r-Groups] = terms[k][r];
    end

    for (genvar r = Terms - Groups; r < NumTerms; r++) begin : gen_zero
      assign terms[k+1][r] = '0;
    end
  end

  // lower quarter
  logic [SumW-1:0] sum;
  logic [SumW-1:0] carry;
  logic [LowW:0] low;
  logic [LowW-1:0] low_q;
  logic low_carry_q;
  logic [SumW-LowW-1:0] sum_upper_q;
  logic [SumW-LowW-1:0] carry_upper_q;

  assign sum   = terms[Levels][0];
  assign carry = terms[Levels][1];
  assign low   = (LowW + 1)'(sum[LowW-1:0]) + (LowW + 1)'(carry[LowW-1:0]);

  always_ff @(posedge clk_i) begin
    low_q <= low[LowW-1:0];
    low_carry_q <= low[LowW];
    sum_upper_q <= sum[SumW-1:LowW];
    carry_upper_q <= carry[SumW-1:LowW];
  end

  // middle part
  logic [MidW:0] mid;
  logic [LowW+MidW-1:0] mid_q;
  logic mid_carry_q;
  logic [HighW-1:0] sum_high_q;
  logic [HighW-1:0] carry_high_q;

  assign mid = (MidW + 1)'(sum_upper_q[MidW-1:0]) + (MidW + 1)'(carry_upper_q[MidW-1:0])
             + (MidW + 1)'(low_carry_q);

  always_ff @(posedge clk_i) begin
    mid_q <= {mid[MidW-1:0], low_q};
    mid_carry_q <= mid[MidW];
    sum_high_q <= sum_upper_q[SumW-LowW-1:MidW];
    carry_high_q <= carry_upper_q[SumW-LowW-1:MidW];
  end

  // upper part
  always_ff @(posedge clk_i) begin
    result_o <= {sum_high_q + carry_high_q + HighW'(mid_carry_q), mid_q};
  end

  `RKB_ASSERT_INIT(Dot2TopChunk, AW - ChunkW * (NumA - 1) <= 16 && BW - ChunkW * (NumB - 1) <= 16)
  `RKB_ASSERT_INIT(Dot2Latency, Latency == 5 && AddendStages == 2)
  `RKB_ASSERT_KNOWN(Dot2ValidKnown, valid_o)
  `RKB_ASSERT(Dot2NegateExact, valid_i && subtract_i |-> a2_i != {1'b1, {(AW - 1) {1'b0}}})

endmodule
