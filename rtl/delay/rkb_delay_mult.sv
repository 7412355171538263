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
  localparam int unsigned RowW = BW + ChunkW + 2;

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

  // row sums
  logic [NumA-1:0][RowW-1:0] row_q;

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < int'(NumA); i++) begin
      logic signed [RowW-1:0] row;
      row = '0;
      for (int j = 0; j < int'(NumB); j++) begin
        row = row + (RowW'($signed(part_q[i][j])) <<< (ChunkW * j));
      end
      row_q[i] <= row;
    end
  end

  // final sum
  always_ff @(posedge clk_i) begin
    logic signed [ProdW-1:0] sum;
    sum = '0;
    for (int i = 0; i < int'(NumA); i++) begin
      sum = sum + (ProdW'($signed(row_q[i])) <<< (ChunkW * i));
    end
    p_o <= sum;
  end

  `RKB_ASSERT_INIT(DelayMultTopChunk,
                   AW - ChunkW * (NumA - 1) <= 16 && BW - ChunkW * (NumB - 1) <= 16)
  `RKB_ASSERT_INIT(DelayMultLatency, Latency == 3)

endmodule
