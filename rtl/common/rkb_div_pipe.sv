`include "rkb_assert.svh"

module rkb_div_pipe #(
    parameter int unsigned NumW = 32,
    parameter int unsigned DenW = 16,
    parameter int unsigned QuoW = 16,
    parameter int unsigned TagW = 1
) (
    input logic clk_i,
    input logic rst_ni,

    // quo_o = floor(num_i / den_i), Latency = QuoW + 1 cycles after valid_i
    input  logic            valid_i,
    input  logic [NumW-1:0] num_i,
    input  logic [DenW-1:0] den_i,
    input  logic [TagW-1:0] tag_i,
    output logic            valid_o,
    output logic [QuoW-1:0] quo_o,
    output logic            overflow_o,
    output logic [TagW-1:0] tag_o
);

  localparam int unsigned Latency = QuoW + 1;
  localparam int unsigned HighW = (NumW > QuoW) ? NumW - QuoW : 1;
  localparam int unsigned PadW = QuoW + HighW;
  localparam int unsigned CompareW = (HighW > DenW) ? HighW : DenW;

  // numerator bits still to come, followed by the quotient bits found so far
  logic [QuoW:0][QuoW-1:0] work_q;
  logic [QuoW-1:0][DenW-1:0] remainder_q;
  logic [QuoW-1:0][DenW-1:0] den_q;
  logic [QuoW:0] overflow_q;
  logic [Latency-1:0] valid_q;
  logic [Latency-1:0][TagW-1:0] tag_q;

  // The quotient fits in QuoW bits exactly when the numerator bits above
  // QuoW are below the denominator, and those bits seed the remainder.
  logic [PadW-1:0] num_pad;
  logic [HighW-1:0] num_high;
  logic overflow;

  assign num_pad  = PadW'(num_i);
  assign num_high = num_pad[PadW-1:QuoW];
  assign overflow = (den_i == '0) || (CompareW'(num_high) >= CompareW'(den_i));

  always_ff @(posedge clk_i) begin
    work_q[0] <= num_pad[QuoW-1:0];
    remainder_q[0] <= DenW'(num_high);
    den_q[0] <= den_i;
    overflow_q[0] <= overflow;
  end

  // restoring stages, one quotient bit each
  for (genvar k = 1; k <= QuoW; k++) begin : gen_stage
    logic [DenW:0] partial;
    logic [DenW:0] diff;
    logic quotient_bit;
    logic [QuoW-1:0] work;

    assign partial = {remainder_q[k-1], work_q[k-1][QuoW-1]};
    assign diff = partial - {1'b0, den_q[k-1]};
    assign quotient_bit = !diff[DenW];
    assign work = QuoW'({work_q[k-1], quotient_bit});

    if (k < QuoW) begin : gen_carry
      always_ff @(posedge clk_i) begin
        work_q[k] <= work;
        remainder_q[k] <= quotient_bit ? diff[DenW-1:0] : partial[DenW-1:0];
        den_q[k] <= den_q[k-1];
        overflow_q[k] <= overflow_q[k-1];
      end
    end else begin : gen_last
      always_ff @(posedge clk_i) begin
        work_q[k] <= overflow_q[k-1] ? '1 : work;
        overflow_q[k] <= overflow_q[k-1];
      end
    end
  end

  assign quo_o = work_q[QuoW];
  assign overflow_o = overflow_q[QuoW];

  // valid and tag
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Latency-2:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    tag_q <= {tag_q[Latency-2:0], tag_i};
  end

  assign valid_o = valid_q[Latency-1];
  assign tag_o   = tag_q[Latency-1];

  `RKB_ASSERT_INIT(DivQuoWMin, QuoW >= 1)
  `RKB_ASSERT_KNOWN(DivValidKnown, valid_o)
  `RKB_ASSERT(DivSaturated, valid_o && overflow_o |-> quo_o == '1)

endmodule
