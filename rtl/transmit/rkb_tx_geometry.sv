`include "rkb_assert.svh"

// per-channel transmit path: distance to a point, or projection on a direction
module rkb_tx_geometry
  import rkb_pkg::*;
#(
    parameter int unsigned PathW = 30
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       valid_i,
    input  logic        [ChannelW-1:0] channel_i,
    input  logic signed [    GeoW-1:0] x_i,
    input  logic signed [    GeoW-1:0] z_i,
    input  logic signed [    GeoW-1:0] point_x_i,
    input  logic signed [    GeoW-1:0] point_z_i,
    input  logic signed [        15:0] dir_x_i,
    input  logic signed [        15:0] dir_z_i,
    input  logic                       plane_i,
    output logic                       valid_o,
    output logic        [ChannelW-1:0] channel_o,
    output logic signed [   PathW-1:0] path_o
);

  localparam int unsigned DiffW = GeoW + 1;
  localparam int unsigned LowW = 14;
  localparam int unsigned HighW = DiffW - LowW;
  localparam int unsigned SquareW = 2 * DiffW + 2;
  localparam int unsigned RadicandW = 56;
  localparam int unsigned RootW = RadicandW / 2;
  localparam int unsigned GeoLowW = 13;
  localparam int unsigned GeoHighW = GeoW - GeoLowW;
  localparam int unsigned DotW = GeoW + 16 + 2;
  localparam int unsigned FrontDepth = 5;
  localparam int unsigned TagW = 1 + ChannelW + PathW;

  logic [FrontDepth-1:0] valid_q;
  logic [  ChannelW-1:0] channel_q[FrontDepth];
  logic                  plane_q  [FrontDepth];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[FrontDepth-2:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    channel_q[0] <= channel_i;
    plane_q[0]   <= plane_i;
    for (int stage = 1; stage < FrontDepth; stage++) begin
      channel_q[stage] <= channel_q[stage-1];
      plane_q[stage]   <= plane_q[stage-1];
    end
  end

  // stage 1: differences
  logic signed [DiffW-1:0] dx_q;
  logic signed [DiffW-1:0] dz_q;
  logic signed [ GeoW-1:0] x_q;
  logic signed [ GeoW-1:0] z_q;
  logic signed [     15:0] dir_x_q;
  logic signed [     15:0] dir_z_q;

  always_ff @(posedge clk_i) begin
    dx_q    <= DiffW'(x_i) - DiffW'(point_x_i);
    dz_q    <= DiffW'(z_i) - DiffW'(point_z_i);
    x_q     <= x_i;
    z_q     <= z_i;
    dir_x_q <= dir_x_i;
    dir_z_q <= dir_z_i;
  end

  // stage 2: partial products
  logic signed [  2*HighW-1:0] x_high_high_q;
  logic signed [ HighW+LowW:0] x_high_low_q;
  logic        [   2*LowW-1:0] x_low_low_q;
  logic signed [  2*HighW-1:0] z_high_high_q;
  logic signed [ HighW+LowW:0] z_high_low_q;
  logic        [   2*LowW-1:0] z_low_low_q;
  logic signed [GeoHighW+15:0] dot_x_high_q;
  logic signed [ GeoLowW+16:0] dot_x_low_q;
  logic signed [GeoHighW+15:0] dot_z_high_q;
  logic signed [ GeoLowW+16:0] dot_z_low_q;

  always_ff @(posedge clk_i) begin
    x_high_high_q <= $signed(dx_q[DiffW-1:LowW]) * $signed(dx_q[DiffW-1:LowW]);
    x_high_low_q  <= $signed(dx_q[DiffW-1:LowW]) * $signed({1'b0, dx_q[LowW-1:0]});
    x_low_low_q   <= dx_q[LowW-1:0] * dx_q[LowW-1:0];
    z_high_high_q <= $signed(dz_q[DiffW-1:LowW]) * $signed(dz_q[DiffW-1:LowW]);
    z_high_low_q  <= $signed(dz_q[DiffW-1:LowW]) * $signed({1'b0, dz_q[LowW-1:0]});
    z_low_low_q   <= dz_q[LowW-1:0] * dz_q[LowW-1:0];
    dot_x_high_q  <= $signed(x_q[GeoW-1:GeoLowW]) * dir_x_q;
    dot_x_low_q   <= $signed({1'b0, x_q[GeoLowW-1:0]}) * dir_x_q;
    dot_z_high_q  <= $signed(z_q[GeoW-1:GeoLowW]) * dir_z_q;
    dot_z_low_q   <= $signed({1'b0, z_q[GeoLowW-1:0]}) * dir_z_q;
  end

  // stage 3: cross terms
  logic signed [SquareW-1:0] x_partial_q;
  logic signed [SquareW-1:0] z_partial_q;
  logic signed [2*HighW-1:0] x_top_q;
  logic signed [2*HighW-1:0] z_top_q;
  logic signed [DotW-1:0]    dot_x_q;
  logic signed [DotW-1:0]    dot_z_q;

  always_ff @(posedge clk_i) begin
    x_partial_q <= (SquareW'(x_high_low_q) <<< (LowW + 1)) + SquareW'($signed({1'b0, x_low_low_q}));
    z_partial_q <= (SquareW'(z_high_low_q) <<< (LowW + 1)) + SquareW'($signed({1'b0, z_low_low_q}));
    x_top_q <= x_high_high_q;
    z_top_q <= z_high_high_q;
    dot_x_q <= (DotW'(dot_x_high_q) <<< GeoLowW) + DotW'(dot_x_low_q);
    dot_z_q <= (DotW'(dot_z_high_q) <<< GeoLowW) + DotW'(dot_z_low_q);
  end

  // stage 4: squares and dot product
  logic signed [SquareW-1:0] x_square_q;
  logic signed [SquareW-1:0] z_square_q;
  logic signed [     DotW:0] dot_q;

  always_ff @(posedge clk_i) begin
    x_square_q <= (SquareW'(x_top_q) <<< (2 * LowW)) + x_partial_q;
    z_square_q <= (SquareW'(z_top_q) <<< (2 * LowW)) + z_partial_q;
    dot_q      <= (DotW + 1)'(dot_x_q) + (DotW + 1)'(dot_z_q);
  end

  // stage 5: radicand and rounded projection
  logic        [RadicandW-1:0] radicand_q;
  logic signed [    PathW-1:0] projection_q;
  logic signed [       DotW:0] dot_rounded;

  assign dot_rounded = dot_q + (DotW + 1)'(1 <<< 14);

  always_ff @(posedge clk_i) begin
    radicand_q   <= RadicandW'(x_square_q) + RadicandW'(z_square_q);
    projection_q <= PathW'(dot_rounded >>> 15);
  end

  // stage 6 onwards: square root, projection rides in the tag
  logic [ TagW-1:0] tag_out;
  logic [RootW-1:0] root;
  logic             root_valid;

  rkb_sqrt_pipe #(
      .InW (RadicandW),
      .TagW(TagW)
  ) u_sqrt (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (valid_q[FrontDepth-1]),
      .radicand_i(radicand_q),
      .tag_i     ({plane_q[FrontDepth-1], channel_q[FrontDepth-1], projection_q}),
      .valid_o   (root_valid),
      .root_o    (root),
      .tag_o     (tag_out)
  );

  logic                    plane_out;
  logic signed [PathW-1:0] projection_out;

  assign plane_out      = tag_out[TagW-1];
  assign channel_o      = tag_out[PathW+:ChannelW];
  assign projection_out = tag_out[PathW-1:0];
  assign valid_o        = root_valid;
  assign path_o         = plane_out ? projection_out : $signed(PathW'(root));

  `RKB_ASSERT_INIT(RootFitsPath, RootW < PathW + 1)

endmodule
