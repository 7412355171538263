`include "rkb_assert.svh"

module rkb_sum_tree #(
    parameter int unsigned NumInputs = 64,
    parameter int unsigned InW = 18,
    parameter int unsigned OutW = 24,
    parameter int unsigned LevelsPerStage = 2
) (
    input  logic                                 clk_i,
    input  logic        [NumInputs-1:0][InW-1:0] in_i,
    output logic signed [     OutW-1:0]          sum_o
);

  // 4:2 compressor levels halve the vector count down to a sum and carry pair
  localparam int unsigned Levels = $clog2(NumInputs) - 1;

  for (genvar level = 0; level <= Levels; level++) begin : g_level
    localparam int unsigned Count = NumInputs >> level;

    logic [OutW-1:0] vec[Count];

    if (level == 0) begin : g_leaf
      for (genvar n = 0; n < Count; n++) begin : g_input
        assign vec[n] = OutW'($signed(in_i[n]));
      end
    end else begin : g_node
      logic [OutW-1:0] reduced[Count];

      for (genvar g = 0; g < Count / 2; g++) begin : g_group
        logic [OutW-1:0] a, b, c, d;
        logic [OutW-1:0] partial_sum;
        logic [OutW-1:0] partial_carry;

        assign a = g_level[level-1].vec[4*g];
        assign b = g_level[level-1].vec[4*g+1];
        assign c = g_level[level-1].vec[4*g+2];
        assign d = g_level[level-1].vec[4*g+3];

        assign partial_sum = a ^ b ^ c;
        assign partial_carry = ((a & b) | (a & c) | (b & c)) << 1;
        assign reduced[2*g] = partial_sum ^ partial_carry ^ d;
        assign reduced[2*g+1] = ((partial_sum & partial_carry) | (partial_sum & d)
                              | (partial_carry & d)) << 1;
      end

      if ((level % LevelsPerStage == 0) || (level == Levels)) begin : g_stage
        always_ff @(posedge clk_i) begin
          for (int n = 0; n < Count; n++) vec[n] <= reduced[n];
        end
      end else begin : g_comb
        for (genvar n = 0; n < Count; n++) begin : g_pass
          assign vec[n] = reduced[n];
        end
      end
    end
  end

  // carry-propagate add, modulo 2^OutW like the compressors
  always_ff @(posedge clk_i) begin
    sum_o <= g_level[Levels].vec[0] + g_level[Levels].vec[1];
  end

  `RKB_ASSERT_INIT(InputsPowerOfTwo, NumInputs >= 4 && (NumInputs & (NumInputs - 1)) == 0)
  `RKB_ASSERT_INIT(OutputHoldsSum, OutW >= InW + $clog2(NumInputs))

endmodule
