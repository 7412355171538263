`include "rkb_assert.svh"

module rkb_apod_slice
  import rkb_pkg::*;
  import rkb_apod_pkg::*;
#(
    parameter int unsigned Lane = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // geometry beats, one per channel
    input geo_beat_t geo_i,
    input logic      dead_i,

    // lane cycle word from the front
    input line_word_t            line_i,
    input logic       [CutW-1:0] cut_squared_i,
    input window_t               window_i,

    output weight_t weight_o
);

  localparam int unsigned HalfW = 16;
  localparam int unsigned NormW = $clog2(EdgeW);
  localparam int unsigned SlopeHighW = SlopeW - SlopeExtra;
  localparam int unsigned HighProductW = DiffW + SlopeHighW + 2;
  localparam int unsigned LowProductW = DiffW + SlopeExtra + 2;
  localparam int unsigned SpreadW = HighProductW + SlopeExtra + 2;
  localparam int unsigned ScaledW = SpreadW - SliceShift;
  localparam int unsigned CoarseStep = 8;
  localparam int unsigned IndexHalf = WindowTaps / 2;
  localparam int unsigned DotW = 2 * HalfW + 1;
  localparam int unsigned DotShift = HalfW - 1;
  localparam int unsigned LhsShift = 14;
  localparam int unsigned CompareW = CutW + HalfW;
  localparam int unsigned LiveDelay = 9;
  localparam int unsigned ExpDelay = 7;

  // own channels, k and k + 64
  logic signed [GeoW-1:0] pos_x_q[NumPhases];
  logic signed [GeoW-1:0] pos_z_q[NumPhases];
  logic signed [15:0] normal_x_q[NumPhases];
  logic signed [15:0] normal_z_q[NumPhases];
  logic [NumPhases-1:0] dead_q;
  logic [NumPhases-1:0] loaded_q;
  logic beat_phase;

  assign beat_phase = geo_i.channel[ChannelW-1];

  // the element index is only needed for the dead flag, which comes with the beat
  logic unused_element;
  assign unused_element = ^geo_i.element;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dead_q   <= '0;
      loaded_q <= '0;
    end else if (geo_i.valid && (geo_i.channel[LaneW-1:0] == LaneW'(Lane))) begin
      dead_q[beat_phase]   <= dead_i;
      loaded_q[beat_phase] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (geo_i.valid && (geo_i.channel[LaneW-1:0] == LaneW'(Lane))) begin
      pos_x_q[beat_phase] <= geo_i.x;
      pos_z_q[beat_phase] <= geo_i.z;
      normal_x_q[beat_phase] <= geo_i.normal_x;
      normal_z_q[beat_phase] <= geo_i.normal_z;
    end
  end

  // offsets from the line origin and from the point
  logic live_q[LiveDelay];
  logic signed [DiffW-1:0] diff_x_q;
  logic signed [DiffW-1:0] diff_z_q;
  logic signed [SlopeW-1:0] slope_x_q;
  logic signed [SlopeW-1:0] slope_z_q;
  logic signed [EdgeW-1:0] edge_x_q;
  logic signed [EdgeW-1:0] edge_z_q;
  logic signed [15:0] normal_x_sel_q;
  logic signed [15:0] normal_z_sel_q;
  logic [ExpW-1:0] exponent_q[ExpDelay];
  logic sel;

  assign sel = line_i.phase;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < LiveDelay; s++) begin
        live_q[s] <= 1'b0;
      end
    end else begin
      live_q[0] <= line_i.valid && line_i.open && loaded_q[sel] && !dead_q[sel];
      for (int s = 1; s < LiveDelay; s++) begin
        live_q[s] <= live_q[s-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    diff_x_q <= DiffW'(pos_x_q[sel]) - DiffW'(line_i.origin_x);
    diff_z_q <= DiffW'(pos_z_q[sel]) - DiffW'(line_i.origin_z);
    slope_x_q <= line_i.slope_x;
    slope_z_q <= line_i.slope_z;
    edge_x_q <= EdgeW'(line_i.point_x) - EdgeW'(pos_x_q[sel]);
    edge_z_q <= EdgeW'(line_i.point_z) - EdgeW'(pos_z_q[sel]);
    normal_x_sel_q <= normal_x_q[sel];
    normal_z_sel_q <= normal_z_q[sel];
    exponent_q[0] <= line_i.exponent;
    for (int s = 1; s < ExpDelay; s++) begin
      exponent_q[s] <= exponent_q[s-1];
    end
  end

  // index: y = dx A - dz B, k = floor(y / 2^(SliceShift + exponent)) + 32
  logic signed [HighProductW-1:0] high_x;
  logic signed [HighProductW-1:0] high_z;
  logic signed [LowProductW-1:0] low_x;
  logic signed [LowProductW-1:0] low_z;
  logic signed [HighProductW:0] high_diff_q;
  logic signed [LowProductW:0] low_diff_q;
  logic signed [SpreadW-1:0] spread_q;
  logic signed [ScaledW-1:0] coarse_q;
  logic [WindowIdxW-1:0] index_q;
  logic in_range_q;
  logic signed [ScaledW-1:0] fine;

  // slopes split into a signed high part and SlopeExtra unsigned low bits
  rkb_apod_mul #(
      .AW     (DiffW),
      .BW     (SlopeHighW),
      .ASigned(1'b1),
      .BSigned(1'b1)
  ) u_high_x_mul (
      .clk_i    (clk_i),
      .a_i      (diff_x_q),
      .b_i      (slope_x_q[SlopeW-1:SlopeExtra]),
      .product_o(high_x)
  );

  rkb_apod_mul #(
      .AW     (DiffW),
      .BW     (SlopeHighW),
      .ASigned(1'b1),
      .BSigned(1'b1)
  ) u_high_z_mul (
      .clk_i    (clk_i),
      .a_i      (diff_z_q),
      .b_i      (slope_z_q[SlopeW-1:SlopeExtra]),
      .product_o(high_z)
  );

  rkb_apod_mul #(
      .AW     (DiffW),
      .BW     (SlopeExtra),
      .ASigned(1'b1),
      .BSigned(1'b0)
  ) u_low_x_mul (
      .clk_i    (clk_i),
      .a_i      (diff_x_q),
      .b_i      (slope_x_q[SlopeExtra-1:0]),
      .product_o(low_x)
  );

  rkb_apod_mul #(
      .AW     (DiffW),
      .BW     (SlopeExtra),
      .ASigned(1'b1),
      .BSigned(1'b0)
  ) u_low_z_mul (
      .clk_i    (clk_i),
      .a_i      (diff_z_q),
      .b_i      (slope_z_q[SlopeExtra-1:0]),
      .product_o(low_z)
  );

  assign fine = coarse_q >>> exponent_q[ExpDelay-1][2:0];

  always_ff @(posedge clk_i) begin
    high_diff_q <= (HighProductW + 1)'(high_x) - (HighProductW + 1)'(high_z);
    low_diff_q <= (LowProductW + 1)'(low_x) - (LowProductW + 1)'(low_z);
    spread_q <= (SpreadW'(high_diff_q) <<< SlopeExtra) + SpreadW'(low_diff_q);
    coarse_q <= ScaledW'(spread_q >>> (SliceShift + CoarseStep * exponent_q[ExpDelay-2][ExpW-1:3]));
    in_range_q <= (fine >= -$signed(ScaledW'(IndexHalf))) && (fine < $signed(ScaledW'(IndexHalf)));
    index_q <= WindowIdxW'(fine) ^ WindowIdxW'(IndexHalf);
  end

  // directivity: normalize p - P to 16 bits before the products
  logic [EdgeW-2:0] redundant_x;
  logic [EdgeW-2:0] redundant_z;
  logic [EdgeW-2:0] redundant;
  logic [NormW-1:0] norm;
  logic [NormW-1:0] norm_q;
  logic signed [EdgeW-1:0] norm_x_q;
  logic signed [EdgeW-1:0] norm_z_q;
  logic signed [15:0] norm_normal_x_q;
  logic signed [15:0] norm_normal_z_q;
  logic signed [HalfW-1:0] mant_x_q;
  logic signed [HalfW-1:0] mant_z_q;
  logic signed [15:0] mant_normal_x_q;
  logic signed [15:0] mant_normal_z_q;

  assign redundant_x = edge_x_q[EdgeW-2:0] ^ {(EdgeW - 1) {edge_x_q[EdgeW-1]}};
  assign redundant_z = edge_z_q[EdgeW-2:0] ^ {(EdgeW - 1) {edge_z_q[EdgeW-1]}};
  assign redundant   = redundant_x | redundant_z;

  always_comb begin
    norm = NormW'(EdgeW - 1);
    for (int b = 0; b < EdgeW - 1; b++) begin
      if (redundant[b]) begin
        norm = NormW'(EdgeW - 2 - b);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    norm_q <= norm;
    norm_x_q <= edge_x_q;
    norm_z_q <= edge_z_q;
    norm_normal_x_q <= normal_x_sel_q;
    norm_normal_z_q <= normal_z_sel_q;
    mant_x_q <= HalfW'((norm_x_q <<< norm_q) >>> (EdgeW - HalfW));
    mant_z_q <= HalfW'((norm_z_q <<< norm_q) >>> (EdgeW - HalfW));
    mant_normal_x_q <= norm_normal_x_q;
    mant_normal_z_q <= norm_normal_z_q;
  end

  // n . e and |e|^2
  logic signed [2*HalfW-1:0] dot_x_q;
  logic signed [2*HalfW-1:0] dot_z_q;
  logic [2*HalfW-1:0] square_x_q;
  logic [2*HalfW-1:0] square_z_q;
  logic signed [DotW-1:0] dot_q;
  logic [HalfW-1:0] magnitude_q;
  logic [HalfW-1:0] dot_high;
  logic dot_negative_q;
  logic [2*HalfW-1:0] lhs_product_q;
  logic [CutW-1:0] rhs_high_q;
  logic [CutW-1:0] rhs_low_q;
  logic [CompareW-1:0] lhs_q;
  logic [CompareW-1:0] rhs_q;
  logic lhs_negative_q;

  always_ff @(posedge clk_i) begin
    dot_x_q <= mant_normal_x_q * mant_x_q;
    dot_z_q <= mant_normal_z_q * mant_z_q;
    square_x_q <= $unsigned((2 * HalfW)'(mant_x_q) * (2 * HalfW)'(mant_x_q));
    square_z_q <= $unsigned((2 * HalfW)'(mant_z_q) * (2 * HalfW)'(mant_z_q));
  end

  always_ff @(posedge clk_i) begin
    dot_q <= DotW'(dot_x_q) + DotW'(dot_z_q);
    magnitude_q <= HalfW'((square_x_q + square_z_q) >> HalfW);
  end

  // dot^2 2^14 against cut^2 |e|^2 / 2^16, with the top 16 bits of each
  assign dot_high = (dot_q >= $signed(
      DotW'(1) <<< (2 * HalfW - 1)
  )) ? '1 : HalfW'(dot_q >>> DotShift);

  always_ff @(posedge clk_i) begin
    dot_negative_q <= dot_q < 0;
    lhs_product_q <= dot_high * dot_high;
    rhs_high_q <= cut_squared_i[CutW-1:HalfW] * magnitude_q;
    rhs_low_q <= cut_squared_i[HalfW-1:0] * magnitude_q;
    lhs_negative_q <= dot_negative_q;
    lhs_q <= CompareW'(lhs_product_q) << LhsShift;
    rhs_q <= (CompareW'(rhs_high_q) << HalfW) + CompareW'(rhs_low_q);
  end

  // window lookup and masks
  weight_t weight_q;
  weight_t tap_q;
  logic keep_q;
  logic pass_early_q;
  logic pass_q;

  always_ff @(posedge clk_i) begin
    pass_early_q <= !lhs_negative_q && (lhs_q >= rhs_q);
    tap_q <= window_i[index_q];
    keep_q <= in_range_q;
    pass_q <= pass_early_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      weight_q <= '0;
    end else begin
      weight_q <= (live_q[LiveDelay-1] && keep_q && pass_q) ? tap_q : '0;
    end
  end

  assign weight_o = weight_q;

  `RKB_ASSERT(weight_in_range, weight_q <= WeightMax)
  `RKB_ASSERT_KNOWN(weight_known, weight_q)

endmodule
