`include "rkb_assert.svh"

module rkb_delay_sdiv #(
    parameter int unsigned NumW = 64,
    parameter int unsigned DenW = 41,
    parameter int unsigned QuoW = 42,
    parameter int unsigned TagW = 1
) (
    input logic clk_i,
    input logic rst_ni,

    // floor (or ceil) of num_i / den_i, saturated to +-(2^QuoW - 1)
    input  logic                   valid_i,
    input  logic signed [NumW-1:0] num_i,
    input  logic signed [DenW-1:0] den_i,
    input  logic                   ceil_i,
    input  logic        [TagW-1:0] tag_i,
    output logic                   valid_o,
    output logic signed [  QuoW:0] quo_o,
    output logic                   saturated_o,
    output logic        [TagW-1:0] tag_o
);

  localparam int unsigned DivLatency = QuoW + 1;
  localparam int unsigned Latency = DivLatency + 4;
  localparam logic signed [QuoW:0] QuoMax = {1'b0, {QuoW{1'b1}}};

  // The magnitude is added in two parts. The lower part takes two thirds of
  // the denominator's width, so that the rest of the full add and the
  // increment above it take about as long.
  localparam int unsigned LowW = 2 * DenW / 3;
  localparam int unsigned HighW = NumW - LowW;

  // Register the operands as issued, with the denominator's magnitude and the
  // bias |den| - 1, which is ~den for a negative denominator. The numerator is
  // formed by an add in the cycle of the issue, so it is registered as it is.
  logic in_valid_q;
  logic signed [NumW-1:0] in_num_q;
  logic in_den_negative_q;
  logic [DenW-1:0] in_den_mag_q;
  logic [DenW-1:0] in_bias_q;
  logic in_ceil_q;
  logic [TagW-1:0] in_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    in_num_q <= num_i;
    in_den_negative_q <= den_i[DenW-1];
    in_den_mag_q <= den_i[DenW-1] ? DenW'(-den_i) : DenW'(den_i);
    in_bias_q <= den_i[DenW-1] ? DenW'(~den_i) : DenW'(den_i) - DenW'(1);
    in_ceil_q <= ceil_i;
    in_tag_q <= tag_i;
  end

  // Magnitude and bias in one add. With the numerator's sign s, |num| is
  // (num ^ s) + s, and a quotient that rounds away from zero adds |den| - 1,
  // so the addend is 0, 1, |den| - 1 or |den|. A zero numerator gives a zero
  // quotient whatever the sign taken for it.
  logic num_negative;
  logic negative;
  logic round_away;
  logic [NumW-1:0] flipped;
  logic [DenW-1:0] addend;
  logic [LowW:0] low;

  assign num_negative = in_num_q[NumW-1];
  assign negative = num_negative ^ in_den_negative_q;
  assign round_away = negative ^ in_ceil_q;
  assign flipped = in_num_q ^ {NumW{num_negative}};

  assign addend = num_negative ? (round_away ? in_den_mag_q : DenW'(1))
                              : (round_away ? in_bias_q : '0);

  assign low = (LowW + 1)'(flipped[LowW-1:0]) + (LowW + 1)'(addend[LowW-1:0]);

  // lower part of the magnitude
  logic low_valid_q;
  logic [LowW-1:0] low_q;
  logic low_carry_q;
  logic [HighW-1:0] flipped_high_q;
  logic [HighW-1:0] addend_high_q;
  logic [DenW-1:0] low_den_q;
  logic negative_q;
  logic [TagW-1:0] low_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_valid_q <= 1'b0;
    end else begin
      low_valid_q <= in_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    low_q <= low[LowW-1:0];
    low_carry_q <= low[LowW];
    flipped_high_q <= flipped[NumW-1:LowW];
    addend_high_q <= HighW'(addend[DenW-1:LowW]);
    low_den_q <= in_den_mag_q;
    negative_q <= negative;
    low_tag_q <= in_tag_q;
  end

  // upper part of the magnitude
  logic mag_valid_q;
  logic [NumW-1:0] mag_q;
  logic [DenW-1:0] den_mag_q;
  logic [TagW:0] div_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mag_valid_q <= 1'b0;
    end else begin
      mag_valid_q <= low_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    mag_q <= {flipped_high_q + addend_high_q + HighW'(low_carry_q), low_q};
    den_mag_q <= low_den_q;
    div_tag_q <= {negative_q, low_tag_q};
  end

  // unsigned division
  logic div_valid;
  logic [QuoW-1:0] div_quo;
  logic div_overflow;
  logic [TagW:0] div_tag;

  rkb_div_pipe #(
      .NumW(NumW),
      .DenW(DenW),
      .QuoW(QuoW),
      .TagW(TagW + 1)
  ) u_div (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (mag_valid_q),
      .num_i     (mag_q),
      .den_i     (den_mag_q),
      .tag_i     (div_tag_q),
      .valid_o   (div_valid),
      .quo_o     (div_quo),
      .overflow_o(div_overflow),
      .tag_o     (div_tag)
  );

  // sign and saturation
  logic signed [QuoW:0] quo_mag;

  assign quo_mag = div_overflow ? QuoMax : {1'b0, div_quo};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
    end else begin
      valid_o <= div_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    quo_o <= div_tag[TagW] ? -quo_mag : quo_mag;
    saturated_o <= div_overflow;
    tag_o <= div_tag[TagW-1:0];
  end

  `RKB_ASSERT_INIT(SdivLatency, Latency == QuoW + 5)
  `RKB_ASSERT_INIT(SdivSplit, LowW >= 1 && LowW < DenW)
  `RKB_ASSERT(SdivMagnitudeFits, in_valid_q |-> in_num_q != {1'b1, {(NumW - 1) {1'b0}}})

endmodule
