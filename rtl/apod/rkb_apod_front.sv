`include "rkb_assert.svh"

module rkb_apod_front
  import rkb_pkg::*;
  import rkb_apod_pkg::*;
#(
    parameter int unsigned Copies = 1
) (
    input logic clk_i,
    input logic rst_ni,

    // beam slot, five cycles after its launch
    input logic                       start_i,
    input logic      [LineCountW-1:0] lines_i,
    input logic                       ch128_i,
    input logic                       dec4_i,
    input logic      [    DepthW-1:0] depth_i,
    input aperture_t                  aperture_i,

    // current event
    input event_params_t params_i,
    input dir_vec_t      cos_i,
    input dir_vec_t      sin_i,

    // identical register copies of the word
    output line_word_t [Copies-1:0] line_o
);

  localparam int unsigned DecShift2 = GeoFrac - 1;
  localparam int unsigned DecShift4 = GeoFrac;
  localparam int unsigned CycleCountW = SlotCycleW + 1;
  localparam int unsigned DirProductW = DirW + RecipW + 2;
  localparam int unsigned RangeProductW = DirW + RangeW + 2;

  typedef struct packed {
    logic valid;
    logic open;
    logic phase;
    logic [ExpW-1:0] exponent;
  } item_t;

  // fields read by the depth unit and the slices
  logic unused_params;
  assign unused_params = ^{params_i.lines, params_i.dec4, params_i.ch128, params_i.rtb,
                           params_i.window, params_i.depth_count, params_i.surface_range,
                           params_i.fnum_norm, params_i.fnum_shift, params_i.cut_squared};

  // lane cycle counter
  logic active_q;
  logic [SlotCycleW-1:0] cycle_q;
  logic [CycleCountW-1:0] cycle_count_q;
  logic ch128_q;
  aperture_t aperture_q;
  logic [RangeW-1:0] range_q;
  logic [CycleCountW-1:0] cycle_count;
  logic [CycleCountW-1:0] cycle_limit;

  assign cycle_limit = dec4_i ? CycleCountW'(SlotLanesDec4) : CycleCountW'(SlotLanesDec2);

  always_comb begin
    cycle_count = ch128_i ? CycleCountW'({lines_i, 1'b0}) : CycleCountW'(lines_i);
    if (cycle_count > cycle_limit) begin
      cycle_count = cycle_limit;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      cycle_q <= '0;
      cycle_count_q <= '0;
      ch128_q <= 1'b0;
    end else if (start_i) begin
      active_q <= cycle_count != '0;
      cycle_q <= '0;
      cycle_count_q <= cycle_count;
      ch128_q <= ch128_i;
    end else if (active_q) begin
      cycle_q <= cycle_q + 1'b1;
      if (CycleCountW'(cycle_q) == cycle_count_q - 1'b1) begin
        active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      aperture_q <= aperture_i;
      range_q <= RangeW'(params_i.start_range)
               + (RangeW'(depth_i) << (dec4_i ? DecShift4 : DecShift2));
    end
  end

  // direction and origin of the line
  logic [LineW-1:0] line;
  item_t read_item_q;
  logic [RecipW-1:0] read_recip_q;
  logic [RangeW-1:0] read_range_q;
  dir_t read_cos_q;
  dir_t read_sin_q;
  logic signed [PosW-1:0] part_x_q[2];
  logic signed [PosW-1:0] part_z_q[2];

  assign line = ch128_q ? LineW'(cycle_q >> 1) : LineW'(cycle_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_item_q <= '0;
    end else begin
      read_item_q.valid <= active_q;
      read_item_q.open <= aperture_q.open;
      read_item_q.phase <= ch128_q && cycle_q[0];
      read_item_q.exponent <= aperture_q.exponent;
    end
  end

  // o_l = o_0 + l step as two pairs of shifted steps
  always_ff @(posedge clk_i) begin
    read_recip_q <= aperture_q.recip;
    read_range_q <= range_q;
    read_cos_q <= cos_i[line];
    read_sin_q <= sin_i[line];
    part_x_q[0] <= (line[0] ? PosW'(params_i.step_x) : '0)
                 + (line[1] ? PosW'(params_i.step_x) <<< 1 : '0);
    part_x_q[1] <= (line[2] ? PosW'(params_i.step_x) <<< 2 : '0)
                 + (line[3] ? PosW'(params_i.step_x) <<< 3 : '0);
    part_z_q[0] <= (line[0] ? PosW'(params_i.step_z) : '0)
                 + (line[1] ? PosW'(params_i.step_z) <<< 1 : '0);
    part_z_q[1] <= (line[2] ? PosW'(params_i.step_z) <<< 2 : '0)
                 + (line[3] ? PosW'(params_i.step_z) <<< 3 : '0);
  end

  // slopes A, B and the range along the direction
  logic signed [  DirProductW-1:0] slope_product_x;
  logic signed [  DirProductW-1:0] slope_product_z;
  logic signed [RangeProductW-1:0] reach_product_x;
  logic signed [RangeProductW-1:0] reach_product_z;

  rkb_apod_mul #(
      .AW     (DirW),
      .BW     (RecipW),
      .ASigned(1'b1),
      .BSigned(1'b0)
  ) u_slope_x_mul (
      .clk_i    (clk_i),
      .a_i      (read_cos_q),
      .b_i      (read_recip_q),
      .product_o(slope_product_x)
  );

  rkb_apod_mul #(
      .AW     (DirW),
      .BW     (RecipW),
      .ASigned(1'b1),
      .BSigned(1'b0)
  ) u_slope_z_mul (
      .clk_i    (clk_i),
      .a_i      (read_sin_q),
      .b_i      (read_recip_q),
      .product_o(slope_product_z)
  );

  // u = (sin, cos), so x advances with sin and z with cos
  rkb_apod_mul #(
      .AW     (DirW),
      .BW     (RangeW),
      .ASigned(1'b1),
      .BSigned(1'b0)
  ) u_reach_x_mul (
      .clk_i    (clk_i),
      .a_i      (read_sin_q),
      .b_i      (read_range_q),
      .product_o(reach_product_x)
  );

  rkb_apod_mul #(
      .AW     (DirW),
      .BW     (RangeW),
      .ASigned(1'b1),
      .BSigned(1'b0)
  ) u_reach_z_mul (
      .clk_i    (clk_i),
      .a_i      (read_cos_q),
      .b_i      (read_range_q),
      .product_o(reach_product_z)
  );

  // origin alongside the multiplies
  item_t item_q[3];
  logic signed [PosW-1:0] origin_x_q[3];
  logic signed [PosW-1:0] origin_z_q[3];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < 3; s++) begin
        item_q[s] <= '0;
      end
    end else begin
      item_q[0] <= read_item_q;
      item_q[1] <= item_q[0];
      item_q[2] <= item_q[1];
    end
  end

  always_ff @(posedge clk_i) begin
    origin_x_q[0] <= PosW'(params_i.origin_x) + part_x_q[0] + part_x_q[1];
    origin_z_q[0] <= PosW'(params_i.origin_z) + part_z_q[0] + part_z_q[1];
    origin_x_q[1] <= origin_x_q[0];
    origin_z_q[1] <= origin_z_q[0];
    origin_x_q[2] <= origin_x_q[1];
    origin_z_q[2] <= origin_z_q[1];
  end

  // point p = o + r u and the broadcast word
  line_word_t word;
  line_word_t [Copies-1:0] line_q;

  always_comb begin
    word.valid = item_q[2].valid;
    word.open = item_q[2].open;
    word.phase = item_q[2].phase;
    word.exponent = item_q[2].exponent;
    word.origin_x = origin_x_q[2];
    word.origin_z = origin_z_q[2];
    word.point_x = PointW'(origin_x_q[2]) + PointW'(reach_product_x >>> DirFrac);
    word.point_z = PointW'(origin_z_q[2]) + PointW'(reach_product_z >>> DirFrac);
    word.slope_x = SlopeW'(slope_product_x >>> (DirFrac - SlopeExtra));
    word.slope_z = SlopeW'(slope_product_z >>> (DirFrac - SlopeExtra));
  end

  // keep stops synthesis from merging the identical copies into one register
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q <= '0;
    end else begin
      line_q <= {Copies{word}};
    end
  end

  assign line_o = line_q;

  `RKB_ASSERT(start_when_idle, start_i |-> !active_q)
  `RKB_ASSERT_KNOWN(line_valid_known, line_q[0].valid)

endmodule
