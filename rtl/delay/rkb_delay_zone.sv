`include "rkb_assert.svh"

module rkb_delay_zone
  import rkb_pkg::*;
  import rkb_delay_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // end distances, ranges and sides of one line
    input logic                    valid_i,
    input logic        [LineW-1:0] line_i,
    input logic signed [ QuoW-1:0] dist_a_i,
    input logic signed [ QuoW-1:0] dist_b_i,
    input logic signed [ QuoW-1:0] range_a_i,
    input logic signed [ QuoW-1:0] range_b_i,
    input logic                    beyond_a_i,
    input logic                    beyond_b_i,
    input logic                    crossing_i,
    input logic signed [ RefW-1:0] reference_i,
    input logic signed [ GeoW-1:0] range0_i,

    // zone of every line, written four to six cycles after its operands
    output logic signed [     JhW-1:0] zone_lo_o     [MaxLines],
    output logic signed [     JhW-1:0] zone_hi_o     [MaxLines],
    output logic        [MaxLines-1:0] zone_o,
    output logic signed [   DiffW-1:0] anchor_range_o[MaxLines],
    output logic signed [   DiffW-1:0] anchor_value_o[MaxLines],
    output logic signed [NormTopBit:0] run_o         [MaxLines],
    output logic signed [NormTopBit:0] rise_o        [MaxLines]
);

  localparam int unsigned Stages = 5;
  localparam int unsigned LowW = DiffW / 2;
  localparam int unsigned HighW = DiffW - LowW;

  logic [Stages-1:0] valid_q;
  logic [Stages-1:0][LineW-1:0] line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    line_q <= {line_q[Stages-2:0], line_i};
  end

  function automatic logic signed [JhW-1:0] sat_jh(logic signed [DiffW-1:0] value);
    if (value > DiffW'((2 ** (JhW - 1)) - 1)) return JhW'((2 ** (JhW - 1)) - 1);
    if (value < -DiffW'(2 ** (JhW - 1))) return JhW'(-(2 ** (JhW - 1)));
    return JhW'(value);
  endfunction

  // stage 1: operands, the ranges and distances with ZoneFrac fraction bits
  logic signed [DistW-1:0] dist_a1_q;
  logic signed [DistW-1:0] dist_b1_q;
  logic beyond_a1_q;
  logic beyond_b1_q;
  logic signed [QuoW-1:0] range_a1_q;
  logic signed [QuoW-1:0] range_b1_q;
  logic crossing1_q;

  always_ff @(posedge clk_i) begin
    dist_a1_q   <= DistW'(dist_a_i);
    dist_b1_q   <= DistW'(dist_b_i);
    beyond_a1_q <= beyond_a_i;
    beyond_b1_q <= beyond_b_i;
    range_a1_q  <= range_a_i;
    range_b1_q  <= range_b_i;
    crossing1_q <= crossing_i;
  end

  // stage 2: end values and order
  logic signed [DistW-1:0] value_a2_q;
  logic signed [DistW-1:0] value_b2_q;
  logic signed [QuoW-1:0] range_a2_q;
  logic signed [QuoW-1:0] range_b2_q;
  logic swap2_q;
  logic crossing2_q;
  logic signed [DistW-1:0] reference;

  assign reference = DistW'(reference_i) <<< (ZoneFrac - RefFrac);

  always_ff @(posedge clk_i) begin
    value_a2_q <= beyond_a1_q ? reference + dist_a1_q : reference - dist_a1_q;
    value_b2_q <= beyond_b1_q ? reference + dist_b1_q : reference - dist_b1_q;
    range_a2_q <= range_a1_q;
    range_b2_q <= range_b1_q;
    swap2_q <= range_a1_q > range_b1_q;
    crossing2_q <= crossing1_q;
  end

  // Both differences of the end values, low half and its carry first. The
  // reference cancels, so each is a sum of the two signed distances, with
  // a negated distance taken as its complement plus one.
  logic [DiffW-1:0] pos_a;
  logic [DiffW-1:0] pos_b;
  logic [ LowW-1:0] neg_a;
  logic [ LowW-1:0] neg_b;
  logic [ LowW+1:0] low_ba;
  logic [ LowW+1:0] low_ab;
  logic [ LowW+1:0] low_ba2_q;
  logic [ LowW+1:0] low_ab2_q;
  logic [HighW-1:0] pos_a2_q;
  logic [HighW-1:0] pos_b2_q;

  assign pos_a = DiffW'(dist_a1_q) ^ {DiffW{!beyond_a1_q}};
  assign pos_b = DiffW'(dist_b1_q) ^ {DiffW{!beyond_b1_q}};
  assign neg_a = ~pos_a[LowW-1:0];
  assign neg_b = ~pos_b[LowW-1:0];
  assign low_ba = (LowW + 2)'(pos_b[LowW-1:0]) + (LowW + 2)'(neg_a)
                + (LowW + 2)'(!beyond_b1_q) + (LowW + 2)'(beyond_a1_q);
  assign low_ab = (LowW + 2)'(pos_a[LowW-1:0]) + (LowW + 2)'(neg_b)
                + (LowW + 2)'(!beyond_a1_q) + (LowW + 2)'(beyond_b1_q);

  // both differences of the end ranges, low half and its carry first
  logic [LowW-1:0] range_a_neg;
  logic [LowW-1:0] range_b_neg;
  logic [  LowW:0] run_low_ba2_q;
  logic [  LowW:0] run_low_ab2_q;

  assign range_a_neg = ~range_a1_q[LowW-1:0];
  assign range_b_neg = ~range_b1_q[LowW-1:0];

  always_ff @(posedge clk_i) begin
    low_ba2_q <= low_ba;
    low_ab2_q <= low_ab;
    pos_a2_q <= pos_a[DiffW-1:LowW];
    pos_b2_q <= pos_b[DiffW-1:LowW];
    run_low_ba2_q <= (LowW + 1)'(range_b1_q[LowW-1:0]) + (LowW + 1)'(range_a_neg) + (LowW + 1)'(1);
    run_low_ab2_q <= (LowW + 1)'(range_a1_q[LowW-1:0]) + (LowW + 1)'(range_b_neg) + (LowW + 1)'(1);
  end

  // stage 3: span and offsets from the start range
  logic signed [QuoW-1:0] range_lo;
  logic signed [QuoW-1:0] range_hi;
  logic signed [DistW-1:0] value_lo;
  logic signed [DistW-1:0] value_hi;
  logic signed [DiffW-1:0] run3_q;
  logic signed [DiffW-1:0] rise3_q;
  logic signed [DiffW-1:0] from_lo3_q;
  logic signed [DiffW-1:0] from_hi3_q;
  logic signed [QuoW-1:0] range_lo3_q;
  logic signed [QuoW-1:0] range_hi3_q;
  logic signed [DistW-1:0] value_lo3_q;
  logic signed [DistW-1:0] value_hi3_q;
  logic zone_valid3_q;

  logic signed [DiffW-1:0] rise_ba;
  logic signed [DiffW-1:0] rise_ab;
  logic [HighW-1:0] range_a_high;
  logic [HighW-1:0] range_b_high;
  logic signed [DiffW-1:0] run_ba;
  logic signed [DiffW-1:0] run_ab;

  assign rise_ba = {pos_b2_q + ~pos_a2_q + HighW'(low_ba2_q[LowW+1:LowW]), low_ba2_q[LowW-1:0]};
  assign rise_ab = {pos_a2_q + ~pos_b2_q + HighW'(low_ab2_q[LowW+1:LowW]), low_ab2_q[LowW-1:0]};
  assign range_a_high = HighW'(DiffW'(range_a2_q) >>> LowW);
  assign range_b_high = HighW'(DiffW'(range_b2_q) >>> LowW);
  assign run_ba = {
    range_b_high + ~range_a_high + HighW'(run_low_ba2_q[LowW]), run_low_ba2_q[LowW-1:0]
  };
  assign run_ab = {
    range_a_high + ~range_b_high + HighW'(run_low_ab2_q[LowW]), run_low_ab2_q[LowW-1:0]
  };
  assign range_lo = swap2_q ? range_b2_q : range_a2_q;
  assign range_hi = swap2_q ? range_a2_q : range_b2_q;
  assign value_lo = swap2_q ? value_b2_q : value_a2_q;
  assign value_hi = swap2_q ? value_a2_q : value_b2_q;

  always_ff @(posedge clk_i) begin
    run3_q <= swap2_q ? run_ab : run_ba;
    rise3_q <= swap2_q ? rise_ab : rise_ba;
    from_lo3_q <= DiffW'(range_lo) - (DiffW'(range0_i) <<< ZoneFrac);
    from_hi3_q <= DiffW'(range_hi) - (DiffW'(range0_i) <<< ZoneFrac);
    range_lo3_q <= range_lo;
    range_hi3_q <= range_hi;
    value_lo3_q <= value_lo;
    value_hi3_q <= value_hi;
    zone_valid3_q <= crossing2_q && (range_a2_q != range_b2_q);
  end

  // stage 4: sample bounds, anchor distances and span bits
  logic [DiffW-1:0] near4_lo_q;
  logic [DiffW-1:0] near4_hi_q;
  logic [DiffW-1:0] span4_q;
  logic signed [DiffW-1:0] run4_q;
  logic signed [DiffW-1:0] rise4_q;
  logic signed [QuoW-1:0] range_lo4_q;
  logic signed [QuoW-1:0] range_hi4_q;
  logic signed [DistW-1:0] value_lo4_q;
  logic signed [DistW-1:0] value_hi4_q;
  logic zone_valid4_q;

  always_ff @(posedge clk_i) begin
    near4_lo_q <= from_lo3_q[DiffW-1] ? DiffW'(-from_lo3_q) : DiffW'(from_lo3_q);
    near4_hi_q <= from_hi3_q[DiffW-1] ? DiffW'(-from_hi3_q) : DiffW'(from_hi3_q);
    span4_q <= (rise3_q[DiffW-1] ? DiffW'(-rise3_q) : DiffW'(rise3_q)) | DiffW'(run3_q);
    run4_q <= run3_q;
    rise4_q <= rise3_q;
    range_lo4_q <= range_lo3_q;
    range_hi4_q <= range_hi3_q;
    value_lo4_q <= value_lo3_q;
    value_hi4_q <= value_hi3_q;
    zone_valid4_q <= zone_valid3_q;
    if (valid_q[2]) begin
      zone_lo_o[line_q[2]] <= sat_jh((from_lo3_q + DiffW'((2 ** RangeShift) - 1)) >>> RangeShift);
      zone_hi_o[line_q[2]] <= sat_jh(from_hi3_q >>> RangeShift);
    end
  end

  // stage 5: anchor at the end nearer the start, common shift of rise and
  // run so the quotient fits
  logic [NormShiftW-1:0] norm_shift;
  logic [NormShiftW-1:0] norm5_q;
  logic signed [DiffW-1:0] run5_q;
  logic signed [DiffW-1:0] rise5_q;

  always_comb begin
    norm_shift = '0;
    for (int b = int'(NormTopBit); b < int'(DiffW); b++) begin
      if (span4_q[b] && (b - int'(NormTopBit) + 1) < (2 ** NormShiftW)) begin
        norm_shift = NormShiftW'(b - int'(NormTopBit) + 1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    norm5_q <= norm_shift;
    run5_q  <= run4_q;
    rise5_q <= rise4_q;
    if (valid_q[3]) begin
      anchor_range_o[line_q[3]] <= (near4_lo_q <= near4_hi_q) ? DiffW'(range_lo4_q)
                                                              : DiffW'(range_hi4_q);
      anchor_value_o[line_q[3]] <= (near4_lo_q <= near4_hi_q) ? DiffW'(value_lo4_q)
                                                              : DiffW'(value_hi4_q);
      zone_o[line_q[3]] <= zone_valid4_q;
    end
  end

  // stage 6: rise and run for the slope division
  always_ff @(posedge clk_i) begin
    if (valid_q[4]) begin
      run_o[line_q[4]]  <= (NormTopBit + 1)'(run5_q >>> norm5_q);
      rise_o[line_q[4]] <= (NormTopBit + 1)'(rise5_q >>> norm5_q);
    end
  end

  `RKB_ASSERT_KNOWN(ZoneValidKnown, valid_q)

endmodule
