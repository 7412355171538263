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

  // Register the operands as issued. The numerator is formed by an add in the
  // cycle of the issue, so its magnitude is taken in the cycle after.
  logic in_valid_q;
  logic signed [NumW-1:0] in_num_q;
  logic signed [DenW-1:0] in_den_q;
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
    in_num_q  <= num_i;
    in_den_q  <= den_i;
    in_ceil_q <= ceil_i;
    in_tag_q  <= tag_i;
  end

  // magnitudes and quotient sign
  logic abs_valid_q;
  logic [NumW-1:0] abs_q;
  logic [DenW-1:0] abs_den_q;
  logic [NumW-1:0] bias_q;
  logic round_away_q;
  logic negative_q;
  logic [TagW-1:0] abs_tag_q;
  logic negative;

  assign negative = (in_num_q != '0) && (in_num_q[NumW-1] ^ in_den_q[DenW-1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abs_valid_q <= 1'b0;
    end else begin
      abs_valid_q <= in_valid_q;
    end
  end

  // The bias |den| - 1 is taken as ~den for a negative denominator, so that
  // it needs no negation ahead of the decrement.
  always_ff @(posedge clk_i) begin
    abs_q <= in_num_q[NumW-1] ? NumW'(-in_num_q) : NumW'(in_num_q);
    abs_den_q <= in_den_q[DenW-1] ? DenW'(-in_den_q) : DenW'(in_den_q);
    bias_q <= in_den_q[DenW-1] ? NumW'(~in_den_q) : NumW'(in_den_q) - NumW'(1);
    round_away_q <= negative ^ in_ceil_q;
    negative_q <= negative;
    abs_tag_q <= in_tag_q;
  end

  // bias of den - 1 where the quotient must round away from zero
  logic mag_valid_q;
  logic [NumW-1:0] mag_q;
  logic [DenW-1:0] den_mag_q;
  logic [TagW:0] div_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mag_valid_q <= 1'b0;
    end else begin
      mag_valid_q <= abs_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    mag_q <= round_away_q ? abs_q + bias_q : abs_q;
    den_mag_q <= abs_den_q;
    div_tag_q <= {negative_q, abs_tag_q};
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
  `RKB_ASSERT(SdivMagnitudeFits, in_valid_q |-> in_num_q != {1'b1, {(NumW - 1) {1'b0}}})

endmodule
