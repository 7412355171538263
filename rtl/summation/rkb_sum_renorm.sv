`include "rkb_assert.svh"

module rkb_sum_renorm
  import rkb_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  valid_i,
    input  logic     [ LineW-1:0] line_i,
    input  logic                  bank_i,
    input  raw_sum_t              sum_i,
    input  gain_t                 gain_i,
    input  logic     [ShiftW-1:0] shift_i,
    input  logic                  clear_i,
    input  logic                  clear_bank_i,
    input  logic                  read_bank_i,
    output out_vec_t              out_o,
    output logic                  saturated_o
);

  // the 26-bit sum is split so that each product stays within 16 x 16
  localparam int unsigned LowW = 13;
  localparam int unsigned HighW = RawSumW - LowW;
  localparam int unsigned HighProductW = HighW + GainW + 1;
  localparam int unsigned LowProductW = LowW + GainW;
  localparam int unsigned ScaledW = HighProductW;
  localparam int unsigned NumBanks = 2;

  localparam logic signed [ScaledW-1:0] OutMax = ScaledW'((1 <<< (OutW - 1)) - 1);
  localparam logic signed [ScaledW-1:0] OutMin = -ScaledW'(1 <<< (OutW - 1));

  // partial products
  logic                           valid_1_q;
  logic        [       LineW-1:0] line_1_q;
  logic                           bank_1_q;
  logic        [      ShiftW-1:0] shift_1_q;
  logic signed [HighProductW-1:0] high_i_q;
  logic signed [HighProductW-1:0] high_q_q;
  logic        [ LowProductW-1:0] low_i_q;
  logic        [ LowProductW-1:0] low_q_q;

  always_ff @(posedge clk_i) begin
    line_1_q  <= line_i;
    bank_1_q  <= bank_i;
    shift_1_q <= shift_i;
    high_i_q  <= $signed(sum_i.i[RawSumW-1:LowW]) * $signed({1'b0, gain_i});
    high_q_q  <= $signed(sum_i.q[RawSumW-1:LowW]) * $signed({1'b0, gain_i});
    low_i_q   <= sum_i.i[LowW-1:0] * gain_i;
    low_q_q   <= sum_i.q[LowW-1:0] * gain_i;
  end

  // recombine at 2^-13 with the rounding half of 2^(14 + shift) folded in
  logic                      valid_2_q;
  logic        [  LineW-1:0] line_2_q;
  logic                      bank_2_q;
  logic        [ ShiftW-1:0] shift_2_q;
  logic signed [ScaledW-1:0] scaled_i_q;
  logic signed [ScaledW-1:0] scaled_q_q;
  logic signed [ScaledW-1:0] round_half;

  assign round_half = ScaledW'(1) <<< shift_1_q;

  always_ff @(posedge clk_i) begin
    line_2_q   <= line_1_q;
    bank_2_q   <= bank_1_q;
    shift_2_q  <= shift_1_q;
    scaled_i_q <= high_i_q + ScaledW'(low_i_q >> LowW) + round_half;
    scaled_q_q <= high_q_q + ScaledW'(low_q_q >> LowW) + round_half;
  end

  // final shift and saturation into the line's slot in the bank
  logic signed [ScaledW-1:0] rounded_i;
  logic signed [ScaledW-1:0] rounded_q;
  logic                      saturate_i;
  logic                      saturate_q;

  logic        [   ShiftW:0] final_shift;

  assign final_shift = {1'b0, shift_2_q} + 1'b1;
  assign rounded_i   = scaled_i_q >>> final_shift;
  assign rounded_q   = scaled_q_q >>> final_shift;
  assign saturate_i  = (rounded_i > OutMax) || (rounded_i < OutMin);
  assign saturate_q  = (rounded_q > OutMax) || (rounded_q < OutMin);

  function automatic logic signed [OutW-1:0] clamp(logic signed [ScaledW-1:0] value);
    if (value > OutMax) return OutW'(OutMax);
    if (value < OutMin) return OutW'(OutMin);
    return OutW'(value);
  endfunction

  out_sample_t                bank_q   [NumBanks] [MaxLines];
  logic        [MaxLines-1:0] written_q[NumBanks];

  always_ff @(posedge clk_i) begin
    if (valid_2_q) begin
      bank_q[bank_2_q][line_2_q].i <= clamp(rounded_i);
      bank_q[bank_2_q][line_2_q].q <= clamp(rounded_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_1_q   <= 1'b0;
      valid_2_q   <= 1'b0;
      saturated_o <= 1'b0;
      for (int b = 0; b < NumBanks; b++) written_q[b] <= '0;
    end else begin
      valid_1_q   <= valid_i;
      valid_2_q   <= valid_1_q;
      saturated_o <= valid_2_q && (saturate_i || saturate_q);
      if (clear_i) written_q[clear_bank_i] <= '0;
      if (valid_2_q) written_q[bank_2_q][line_2_q] <= 1'b1;
    end
  end

  // lines not written in the slot read as zero
  for (genvar l = 0; l < MaxLines; l++) begin : g_out
    assign out_o[l] = written_q[read_bank_i][l] ? bank_q[read_bank_i][l] : '0;
  end

  `RKB_ASSERT(ClearNotWritten, clear_i && valid_2_q |-> clear_bank_i != bank_2_q)
  `RKB_ASSERT(NoRewrite, valid_2_q |-> !written_q[bank_2_q][line_2_q])

endmodule
