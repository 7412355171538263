`include "rkb_assert.svh"

module rkb_delay_mult #(
    parameter int unsigned AW = 32,
    parameter int unsigned BW = 16
) (
    input  logic                    clk_i,
    input  logic signed [   AW-1:0] a_i,
    input  logic signed [   BW-1:0] b_i,
    output logic signed [AW+BW-1:0] p_o
);

  // a_i * b_i, three cycles after the operands
  localparam int unsigned Latency = 3;
  localparam int unsigned ChunkW = 15;
  localparam int unsigned PartW = 32;
  localparam int unsigned ProdW = AW + BW;
  localparam int unsigned NumA = (AW <= ChunkW + 1) ? 1 : (AW - 2) / ChunkW + 1;
  localparam int unsigned NumB = (BW <= ChunkW + 1) ? 1 : (BW - 2) / ChunkW + 1;
  localparam int unsigned NumTerms = NumA * NumB;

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

  // The lower part of the product is added after the compressors, so it is
  // shorter than the upper part by about two carry bits per level.
  localparam int unsigned LowW = ProdW / 2 - Levels;
  localparam int unsigned HighW = ProdW - LowW;

  // Every operand is cut into unsigned 15-bit pieces and a signed top piece of
  // at most 16 bits, so each partial product is a signed 16x16 multiply. Only
  // the selected piece of each shifted operand is used.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic signed [15:0] chunk_a(logic signed [AW-1:0] value, int unsigned index);
    logic signed [AW+ChunkW:0] shifted;
    shifted = (AW + ChunkW + 1)'(value) >>> (ChunkW * index);
    if (index == NumA - 1) return 16'(shifted);
    return {1'b0, shifted[ChunkW-1:0]};
  endfunction

  function automatic logic signed [15:0] chunk_b(logic signed [BW-1:0] value, int unsigned index);
    logic signed [BW+ChunkW:0] shifted;
    shifted = (BW + ChunkW + 1)'(value) >>> (ChunkW * index);
    if (index == NumB - 1) return 16'(shifted);
    return {1'b0, shifted[ChunkW-1:0]};
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // partial products
  logic [NumA-1:0][NumB-1:0][PartW-1:0] part_q;

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < int'(NumA); i++) begin
      for (int j = 0; j < int'(NumB); j++) begin
        part_q[i][j] <= chunk_a(a_i, i) * chunk_b(b_i, j);
      end
    end
  end

  // The partial products are reduced to a sum and a carry word without carry
  // propagation. Entries beyond a level's count are tied to zero.
  // verilator lint_off UNUSEDSIGNAL
  logic [Levels:0][NumTerms:0][ProdW-1:0] terms;
  // verilator lint_on UNUSEDSIGNAL

  for (genvar i = 0; i < NumA; i++) begin : gen_a
    for (genvar j = 0; j < NumB; j++) begin : gen_b
      logic signed [ProdW-1:0] part;

      assign part = ProdW'($signed(part_q[i][j]));
      assign terms[0][i*NumB+j] = part << (ChunkW * (i + j));
    end
  end

  assign terms[0][NumTerms] = '0;

  for (genvar k = 0; k < Levels; k++) begin : gen_level
    localparam int unsigned Terms = level_terms(k);
    localparam int unsigned Groups = Terms / 3;

    for (genvar g = 0; g < Groups; g++) begin : gen_compress
      logic [ProdW-1:0] x;
      logic [ProdW-1:0] y;
      logic [ProdW-1:0] z;

      assign x = terms[k][3*g];
      assign y = terms[k][3*g+1];
      assign z = terms[k][3*g+2];
      assign terms[k+1][2*g] = x ^ y ^ z;
      assign terms[k+1][2*g+1] = ((x & y) | (x & z) | (y & z)) << 1;
    end

    for (genvar r = 3 * Groups; r < Terms; r++) begin : gen_pass
      assign terms[k+1][r-Groups] = terms[k][r];
    end

    for (genvar r = Terms - Groups; r <= NumTerms; r++) begin : gen_zero
      assign terms[k+1][r] = '0;
    end
  end

  // lower part, and the upper part with the carry out of it
  logic [ProdW-1:0] sum;
  logic [ProdW-1:0] carry;
  logic [LowW:0] low;
  logic [LowW-1:0] low_q;
  logic low_carry_q;
  logic [HighW-1:0] sum_high_q;
  logic [HighW-1:0] carry_high_q;

  assign sum   = terms[Levels][0];
  assign carry = terms[Levels][1];
  assign low   = (LowW + 1)'(sum[LowW-1:0]) + (LowW + 1)'(carry[LowW-1:0]);

  always_ff @(posedge clk_i) begin
    low_q <= low[LowW-1:0];
    low_carry_q <= low[LowW];
    sum_high_q <= sum[ProdW-1:LowW];
    carry_high_q <= carry[ProdW-1:LowW];
  end

  always_ff @(posedge clk_i) begin
    p_o <= {sum_high_q + carry_high_q + HighW'(low_carry_q), low_q};
  end

  `RKB_ASSERT_INIT(DelayMultTopChunk,
                   AW - ChunkW * (NumA - 1) <= 16 && BW - ChunkW * (NumB - 1) <= 16)
  `RKB_ASSERT_INIT(DelayMultLatency, Latency == 3)
  `RKB_ASSERT_INIT(DelayMultSplit, LowW >= 1 && HighW >= 1)

endmodule
