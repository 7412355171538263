`include "rkb_assert.svh"

module rkb_apod_mul #(
    parameter int unsigned AW = 32,
    parameter int unsigned BW = 26,
    parameter bit ASigned = 1'b1,
    parameter bit BSigned = 1'b0,
    localparam int unsigned ProductW = AW + BW + 2
) (
    input  logic                       clk_i,
    input  logic        [      AW-1:0] a_i,
    input  logic        [      BW-1:0] b_i,
    output logic signed [ProductW-1:0] product_o
);

  localparam int unsigned HalfW = 16;
  localparam int unsigned AHighW = AW - HalfW + 1;
  localparam int unsigned LowW = HalfW + 1;

  logic signed [AHighW-1:0] a_high;
  logic signed [  LowW-1:0] a_low;

  // high halves carry the sign, low halves are unsigned
  assign a_high = ASigned ? $signed(
      {a_i[AW-1], a_i[AW-1:HalfW]}
  ) : $signed(
      {1'b0, a_i[AW-1:HalfW]}
  );
  assign a_low = $signed({1'b0, a_i[HalfW-1:0]});

  if (BW > HalfW) begin : gen_wide
    localparam int unsigned BHighW = BW - HalfW + 1;
    localparam int unsigned HighHighW = AHighW + BHighW;
    localparam int unsigned CrossW = ((AHighW > BHighW) ? AHighW : BHighW) + LowW + 1;

    logic signed [BHighW-1:0] b_high;
    logic signed [  LowW-1:0] b_low;

    assign b_high = BSigned ? $signed(
        {b_i[BW-1], b_i[BW-1:HalfW]}
    ) : $signed(
        {1'b0, b_i[BW-1:HalfW]}
    );
    assign b_low = $signed({1'b0, b_i[HalfW-1:0]});

    // partial products
    logic signed [HighHighW-1:0] high_high_q;
    logic signed [CrossW-1:0] high_low_q;
    logic signed [CrossW-1:0] low_high_q;
    logic [2*HalfW-1:0] low_low_q;

    always_ff @(posedge clk_i) begin
      high_high_q <= a_high * b_high;
      high_low_q  <= CrossW'(a_high) * CrossW'(b_low);
      low_high_q  <= CrossW'(a_low) * CrossW'(b_high);
      low_low_q   <= a_i[HalfW-1:0] * b_i[HalfW-1:0];
    end

    // cross terms
    logic signed [HighHighW-1:0] mid_high_q;
    logic signed [CrossW-1:0] mid_cross_q;
    logic [2*HalfW-1:0] mid_low_q;

    always_ff @(posedge clk_i) begin
      mid_high_q  <= high_high_q;
      mid_cross_q <= high_low_q + low_high_q;
      mid_low_q   <= low_low_q;
    end

    // high and low products do not overlap, so they are concatenated
    always_ff @(posedge clk_i) begin
      product_o <= ProductW'($signed({mid_high_q, mid_low_q})) + (ProductW'(mid_cross_q) <<< HalfW);
    end
  end else begin : gen_narrow
    localparam int unsigned BExtW = BW + 1;
    localparam int unsigned HighW = AHighW + BExtW;
    localparam int unsigned LowProductW = LowW + BExtW;

    logic signed [BExtW-1:0] b_ext;

    assign b_ext = BSigned ? $signed({b_i[BW-1], b_i}) : $signed({1'b0, b_i});

    // partial products
    logic signed [HighW-1:0] high_q;
    logic signed [LowProductW-1:0] low_q;

    always_ff @(posedge clk_i) begin
      high_q <= HighW'(a_high) * HighW'(b_ext);
      low_q  <= LowProductW'(a_low) * LowProductW'(b_ext);
    end

    // balance the latency of the wide form
    logic signed [HighW-1:0] mid_high_q;
    logic signed [LowProductW-1:0] mid_low_q;

    always_ff @(posedge clk_i) begin
      mid_high_q <= high_q;
      mid_low_q  <= low_q;
    end

    always_ff @(posedge clk_i) begin
      product_o <= (ProductW'(mid_high_q) <<< HalfW) + ProductW'(mid_low_q);
    end
  end

  `RKB_ASSERT_INIT(operand_widths, AW > HalfW && AW <= 2 * HalfW && BW <= 2 * HalfW)

endmodule
