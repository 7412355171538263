`include "rkb_assert.svh"

module rkb_delay_products
  import rkb_pkg::*;
  import rkb_delay_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // step issued to the multiply-add
    input  logic              valid_i,
    input  step_e             step_i,
    input  logic  [ IdxW-1:0] index_i,
    input  logic  [LineW-1:0] line_i,
    input  logic  [LineW-1:0] line_before_i,
    input  logic              start_i,
    output logic              done_o,

    // event values, of which the direction and steering words are read
    // verilator lint_off UNUSEDSIGNAL
    input event_entry_t                  entry_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic signed  [      GeoW-1:0] range0_i,
    input logic signed  [      GeoW-1:0] lens_i,
    input logic signed  [        GeoW:0] end_a_x_i,
    input logic signed  [        GeoW:0] end_a_z_i,
    input logic signed  [        GeoW:0] end_b_x_i,
    input logic signed  [        GeoW:0] end_b_z_i,
    input logic         [EndLengthW-1:0] end_length_i[2],

    // line values from the origins, the divider and the focal zone
    input logic signed [  PosW-1:0] orig_x_i      [MaxLines],
    input logic signed [  PosW-1:0] orig_z_i      [MaxLines],
    input logic signed [  PosW-1:0] to_focus_x_i  [MaxLines],
    input logic signed [  PosW-1:0] to_focus_z_i  [MaxLines],
    input logic signed [ DiffW-1:0] anchor_range_i[MaxLines],
    input logic signed [ DiffW-1:0] anchor_value_i[MaxLines],
    input logic signed [SigmaW-1:0] slope_i       [MaxLines],

    // results of every line
    output logic signed [      DirW-1:0] dir_x_o      [MaxLines],
    output logic signed [      DirW-1:0] dir_z_o      [MaxLines],
    output logic signed [    PointW-1:0] point_x_o    [MaxLines],
    output logic signed [    PointW-1:0] point_z_o    [MaxLines],
    output logic signed [PrepCrossW-1:0] cross_a_o    [MaxLines],
    output logic signed [PrepCrossW-1:0] cross_b_o    [MaxLines],
    output logic signed [ PrepProjW-1:0] dot_uw_o     [MaxLines],
    output logic signed [ PrepNormW-1:0] norm_u_o     [MaxLines],
    output logic signed [    PlaneW-1:0] plane_o      [MaxLines],
    output logic signed [    SlopeW-1:0] plane_slope_o[MaxLines],
    output logic signed [ PrepAreaW-1:0] area_a_o     [MaxLines],
    output logic signed [ PrepAreaW-1:0] area_b_o     [MaxLines],
    output logic signed [  PrepNumW-1:0] lambda_a_o   [MaxLines],
    output logic signed [  PrepNumW-1:0] lambda_b_o   [MaxLines],
    output logic signed [      LinW-1:0] lin_o        [MaxLines],
    output logic        [EndSquareW-1:0] end_square_o [       2],

    // sides of the zone ends of line_i
    output logic beyond_a_o,
    output logic beyond_b_o,
    output logic crossing_o
);

  localparam int unsigned OpAW = 48;
  localparam int unsigned OpBW = SigmaW;
  localparam int unsigned DotW = OpAW + OpBW + 2;
  localparam int unsigned RawW = DiffW;
  localparam int unsigned LengthFrac = RefFrac;
  localparam int unsigned RotateShift = 15;
  localparam int unsigned PointShift = DirFrac - PointFrac;
  localparam int unsigned CrossShift = DirFrac - 8;
  localparam logic signed [OpAW+OpBW+1:0] CrossHalf = (OpAW + OpBW + 2)'(2 ** (CrossShift - 1));
  localparam int unsigned NormShift = DirFrac;
  localparam int unsigned PlaneShift = PointFrac + 15 - LinFrac;
  localparam int unsigned SlopeShift = DirFrac + 15 - JhShift - LinFrac;

  // line registers
  logic signed [DirW-1:0] dir_x_q[MaxLines];
  logic signed [DirW-1:0] dir_z_q[MaxLines];
  logic signed [PointW-1:0] point_x_q[MaxLines];
  logic signed [PointW-1:0] point_z_q[MaxLines];
  logic signed [PrepCrossW-1:0] cross_uw_q[MaxLines];
  logic signed [PrepProjW-1:0] dot_uw_q[MaxLines];
  logic signed [PrepNormW-1:0] norm_u_q[MaxLines];
  logic signed [PlaneW-1:0] plane_q[MaxLines];
  logic signed [SlopeW-1:0] plane_slope_q[MaxLines];
  logic signed [PrepCrossW-1:0] cross_a_q[MaxLines];
  logic signed [PrepCrossW-1:0] cross_b_q[MaxLines];
  logic [MaxLines-1:0] cross_a_zero_q;
  logic [MaxLines-1:0] cross_b_zero_q;
  logic [MaxLines-1:0] cross_uw_neg_q;
  logic [MaxLines-1:0] cross_uw_zero_q;
  logic [MaxLines-1:0] cross_a_neg_q;
  logic [MaxLines-1:0] cross_b_neg_q;
  logic [MaxLines-1:0] along_a_neg_q;
  logic [MaxLines-1:0] along_a_zero_q;
  logic [MaxLines-1:0] along_b_neg_q;
  logic [MaxLines-1:0] along_b_zero_q;
  logic signed [PrepAreaW-1:0] area_a_q[MaxLines];
  logic signed [PrepAreaW-1:0] area_b_q[MaxLines];
  logic signed [PrepNumW-1:0] lambda_a_q[MaxLines];
  logic signed [PrepNumW-1:0] lambda_b_q[MaxLines];
  logic signed [LinW-1:0] lin_q[MaxLines];
  logic [EndSquareW-1:0] end_square_q[2];

  // operands
  logic signed [OpAW-1:0] dot_a1;
  logic signed [OpBW-1:0] dot_b1;
  logic signed [OpAW-1:0] dot_a2;
  logic signed [OpBW-1:0] dot_b2;
  logic dot_subtract;
  logic signed [DotW-1:0] dot_addend;
  logic signed [DotW-1:0] dot_result;
  prep_tag_t issue_tag;
  prep_tag_t dot_tag;
  logic signed [GeoW:0] end_x;
  logic signed [GeoW:0] end_z;
  logic signed [DiffW:0] lin_base;

  assign issue_tag.step = step_i;
  assign issue_tag.index = index_i;
  assign end_x = index_i[0] ? end_b_x_i : end_a_x_i;
  assign end_z = index_i[0] ? end_b_z_i : end_a_z_i;
  assign lin_base = (DiffW + 1)'(anchor_value_i[line_i]);

  // The operands are selected in the cycle of the issue and registered. The
  // absolute cross product and the anchor offset are formed in the next cycle,
  // so that neither sits behind the line select.
  typedef enum logic [1:0] {
    FormPlain,
    FormAbs,
    FormAnchor
  } form_e;

  logic signed [RawW-1:0] dot_raw;
  form_e dot_form;

  always_comb begin
    dot_raw = '0;
    dot_form = FormPlain;
    dot_b1 = '0;
    dot_a2 = '0;
    dot_b2 = '0;
    dot_subtract = 1'b0;
    dot_addend = '0;
    case (step_i)
      StepRotate: begin
        dot_raw = RawW'(index_i[0] ? dir_z_q[line_before_i] : dir_x_q[line_before_i]);
        dot_b1 = OpBW'(entry_i.dir_step_cos);
        dot_a2 = OpAW'(index_i[0] ? dir_x_q[line_before_i] : dir_z_q[line_before_i]);
        dot_b2 = OpBW'(entry_i.dir_step_sin);
        dot_subtract = index_i[0];
        dot_addend = DotW'(2 ** (RotateShift - 1));
      end
      StepPointX: begin
        dot_raw = RawW'(dir_x_q[line_i]);
        dot_b1 = OpBW'(range0_i);
        dot_addend = DotW'(orig_x_i[line_i]) <<< DirFrac;
      end
      StepPointZ: begin
        dot_raw = RawW'(dir_z_q[line_i]);
        dot_b1 = OpBW'(range0_i);
        dot_addend = DotW'(orig_z_i[line_i]) <<< DirFrac;
      end
      StepCrossUW: begin
        dot_raw = RawW'(dir_x_q[line_i]);
        dot_b1 = OpBW'(to_focus_z_i[line_i]);
        dot_a2 = OpAW'(dir_z_q[line_i]);
        dot_b2 = OpBW'(to_focus_x_i[line_i]);
        dot_subtract = 1'b1;
        dot_addend = CrossHalf;
      end
      StepDotUW: begin
        dot_raw = RawW'(dir_x_q[line_i]);
        dot_b1  = OpBW'(to_focus_x_i[line_i]);
        dot_a2  = OpAW'(dir_z_q[line_i]);
        dot_b2  = OpBW'(to_focus_z_i[line_i]);
      end
      StepNormU: begin
        dot_raw = RawW'(dir_x_q[line_i]);
        dot_b1  = OpBW'(dir_x_q[line_i]);
        dot_a2  = OpAW'(dir_z_q[line_i]);
        dot_b2  = OpBW'(dir_z_q[line_i]);
      end
      StepPlane: begin
        dot_raw = RawW'(point_x_q[line_i]);
        dot_b1  = OpBW'(entry_i.steer_sin);
        dot_a2  = OpAW'(point_z_q[line_i]);
        dot_b2  = OpBW'(entry_i.steer_cos);
      end
      StepPlaneSlope: begin
        dot_raw = RawW'(dir_x_q[line_i]);
        dot_b1  = OpBW'(entry_i.steer_sin);
        dot_a2  = OpAW'(dir_z_q[line_i]);
        dot_b2  = OpBW'(entry_i.steer_cos);
      end
      StepEndSquares: begin
        dot_raw = RawW'(end_x);
        dot_b1  = OpBW'(end_x);
        dot_a2  = OpAW'(end_z);
        dot_b2  = OpBW'(end_z);
      end
      StepCrossA, StepCrossB: begin
        dot_raw = RawW'(dir_z_q[line_i]);
        dot_b1 = OpBW'(step_i == StepCrossB ? end_b_x_i : end_a_x_i);
        dot_a2 = OpAW'(dir_x_q[line_i]);
        dot_b2 = OpBW'(step_i == StepCrossB ? end_b_z_i : end_a_z_i);
        dot_subtract = 1'b1;
        dot_addend = CrossHalf;
      end
      StepAlongA, StepAlongB: begin
        dot_raw = RawW'(dir_x_q[line_i]);
        dot_b1  = OpBW'(step_i == StepAlongB ? end_b_x_i : end_a_x_i);
        dot_a2  = OpAW'(dir_z_q[line_i]);
        dot_b2  = OpBW'(step_i == StepAlongB ? end_b_z_i : end_a_z_i);
      end
      StepAreaA, StepAreaB: begin
        dot_raw = RawW'(to_focus_z_i[line_i]);
        dot_b1 = OpBW'(step_i == StepAreaB ? end_b_x_i : end_a_x_i);
        dot_a2 = OpAW'(to_focus_x_i[line_i]);
        dot_b2 = OpBW'(step_i == StepAreaB ? end_b_z_i : end_a_z_i);
        dot_subtract = 1'b1;
      end
      StepLambdaA, StepLambdaB: begin
        dot_raw  = RawW'(cross_uw_q[line_i]);
        dot_form = FormAbs;
        dot_b1   = OpBW'({1'b0, end_length_i[step_i==StepLambdaB]});
      end
      StepLin: begin
        dot_raw = RawW'(anchor_range_i[line_i]);
        dot_form = FormAnchor;
        dot_b1 = OpBW'(slope_i[line_i]);
        dot_addend = (DotW'(lin_base) <<< LinFrac)
                   + (DotW'(lens_i) <<< (LinFrac + RefFrac - FineFrac))
                   + DotW'(3 * 2 ** (LinFrac + RefFrac - DtxFrac - 1));
      end
      default: ;
    endcase
  end

  logic op_valid_q;
  logic signed [RawW-1:0] op_raw_q;
  form_e op_form_q;
  logic signed [OpBW-1:0] op_b1_q;
  logic signed [OpAW-1:0] op_a2_q;
  logic signed [OpBW-1:0] op_b2_q;
  logic op_subtract_q;
  logic signed [DotW-1:0] op_addend_q;
  prep_tag_t op_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_valid_q <= 1'b0;
    end else begin
      op_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    op_raw_q <= dot_raw;
    op_form_q <= dot_form;
    op_b1_q <= dot_b1;
    op_a2_q <= dot_a2;
    op_b2_q <= dot_b2;
    op_subtract_q <= dot_subtract;
    op_addend_q <= dot_addend;
    op_tag_q <= issue_tag;
  end

  logic signed [PrepCrossW-1:0] cross_uw;
  logic signed [PrepCrossW-1:0] cross_uw_abs;
  logic signed [DiffW:0] anchor_full;
  logic signed [OpAW-1:0] anchor_offset;

  assign cross_uw = op_raw_q[PrepCrossW-1:0];
  assign cross_uw_abs = cross_uw[PrepCrossW-1] ? -cross_uw : cross_uw;
  assign anchor_full = ((DiffW + 1)'(range0_i) <<< RefFrac) - (DiffW + 1)'(op_raw_q);

  // an anchor this far from the start only occurs when both zone ends are far
  always_comb begin
    if (anchor_full > (DiffW + 1)'((2 ** (OpAW - 1)) - 1)) begin
      anchor_offset = OpAW'((2 ** (OpAW - 1)) - 1);
    end else if (anchor_full < -(DiffW + 1)'((2 ** (OpAW - 1)) - 1)) begin
      anchor_offset = -OpAW'((2 ** (OpAW - 1)) - 1);
    end else begin
      anchor_offset = OpAW'(anchor_full);
    end
  end

  always_comb begin
    case (op_form_q)
      FormAbs: dot_a1 = OpAW'(cross_uw_abs);
      FormAnchor: dot_a1 = anchor_offset;
      default: dot_a1 = OpAW'(op_raw_q);
    endcase
  end

  rkb_delay_dot2 #(
      .AW  (OpAW),
      .BW  (OpBW),
      .TagW($bits(prep_tag_t))
  ) u_dot (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (op_valid_q),
      .a1_i      (dot_a1),
      .b1_i      (op_b1_q),
      .a2_i      (op_a2_q),
      .b2_i      (op_b2_q),
      .subtract_i(op_subtract_q),
      .addend_i  (op_addend_q),
      .tag_i     (op_tag_q),
      .valid_o   (done_o),
      .result_o  (dot_result),
      .tag_o     (dot_tag)
  );

  // results
  logic [LineW-1:0] dot_line;
  logic signed [DotW-1:0] dot_rotated;

  assign dot_line = (dot_tag.step == StepRotate) ? dot_tag.index[LineW:1]
                                                 : dot_tag.index[LineW-1:0];
  assign dot_rotated = dot_result >>> RotateShift;

  function automatic logic signed [DirW-1:0] sat_dir(logic signed [DotW-1:0] value);
    if (value > DotW'((2 ** (DirW - 1)) - 1)) return DirW'((2 ** (DirW - 1)) - 1);
    if (value < -DotW'(2 ** (DirW - 1))) return DirW'(-(2 ** (DirW - 1)));
    return DirW'(value);
  endfunction

  function automatic logic signed [LinW-1:0] sat_lin(logic signed [DotW-1:0] value);
    if (value > DotW'((2 ** (LinW - 1)) - 1)) return LinW'((2 ** (LinW - 1)) - 1);
    if (value < -DotW'(2 ** (LinW - 1))) return LinW'(-(2 ** (LinW - 1)));
    return LinW'(value);
  endfunction

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      dir_x_q[0] <= DirW'(entry_i.dir_sin) <<< RotateShift;
      dir_z_q[0] <= DirW'(entry_i.dir_cos) <<< RotateShift;
    end
    if (done_o) begin
      case (dot_tag.step)
        StepRotate: begin
          if (dot_tag.index[0]) begin
            dir_z_q[dot_line] <= sat_dir(dot_rotated);
          end else begin
            dir_x_q[dot_line] <= sat_dir(dot_rotated);
          end
        end
        StepPointX: point_x_q[dot_line] <= PointW'(dot_result >>> PointShift);
        StepPointZ: point_z_q[dot_line] <= PointW'(dot_result >>> PointShift);
        StepCrossUW: begin
          cross_uw_q[dot_line] <= PrepCrossW'(dot_result >>> CrossShift);
          cross_uw_neg_q[dot_line] <= dot_result < CrossHalf;
          cross_uw_zero_q[dot_line] <= dot_result == CrossHalf;
        end
        StepDotUW: dot_uw_q[dot_line] <= PrepProjW'(dot_result);
        StepNormU: norm_u_q[dot_line] <= PrepNormW'(dot_result >>> NormShift);
        StepPlane: plane_q[dot_line] <= PlaneW'(dot_result >>> PlaneShift);
        StepPlaneSlope: plane_slope_q[dot_line] <= SlopeW'(dot_result >>> SlopeShift);
        StepEndSquares:
        end_square_q[dot_tag.index[0]] <= EndSquareW'(dot_result) << (2 * LengthFrac);
        StepCrossA: begin
          cross_a_q[dot_line] <= PrepCrossW'(dot_result >>> CrossShift);
          cross_a_zero_q[dot_line] <= dot_result == CrossHalf;
          cross_a_neg_q[dot_line] <= dot_result < CrossHalf;
        end
        StepCrossB: begin
          cross_b_q[dot_line] <= PrepCrossW'(dot_result >>> CrossShift);
          cross_b_zero_q[dot_line] <= dot_result == CrossHalf;
          cross_b_neg_q[dot_line] <= dot_result < CrossHalf;
        end
        StepAlongA: begin
          along_a_neg_q[dot_line]  <= dot_result < 0;
          along_a_zero_q[dot_line] <= dot_result == '0;
        end
        StepAlongB: begin
          along_b_neg_q[dot_line]  <= dot_result < 0;
          along_b_zero_q[dot_line] <= dot_result == '0;
        end
        StepAreaA: area_a_q[dot_line] <= PrepAreaW'(dot_result);
        StepAreaB: area_b_q[dot_line] <= PrepAreaW'(dot_result);
        StepLambdaA: lambda_a_q[dot_line] <= PrepNumW'(dot_result);
        StepLambdaB: lambda_b_q[dot_line] <= PrepNumW'(dot_result);
        StepLin: lin_q[dot_line] <= sat_lin(dot_result >>> RefFrac);
        default: ;
      endcase
    end
  end

  assign dir_x_o = dir_x_q;
  assign dir_z_o = dir_z_q;
  assign point_x_o = point_x_q;
  assign point_z_o = point_z_q;
  assign cross_a_o = cross_a_q;
  assign cross_b_o = cross_b_q;
  assign dot_uw_o = dot_uw_q;
  assign norm_u_o = norm_u_q;
  assign plane_o = plane_q;
  assign plane_slope_o = plane_slope_q;
  assign area_a_o = area_a_q;
  assign area_b_o = area_b_q;
  assign lambda_a_o = lambda_a_q;
  assign lambda_b_o = lambda_b_q;
  assign lin_o = lin_q;
  assign end_square_o = end_square_q;

  // Sides of the zone ends from the foot. The side comes from exact signs,
  // because r - foot = cross(u, F - o) (d . u) / (cross(d, u) |u|^2) for the
  // end direction d, and the rounded quotients cannot tell an end within one
  // unit of the foot.
  assign beyond_a_o = cross_uw_zero_q[line_i] || along_a_zero_q[line_i]
                   || !(cross_uw_neg_q[line_i] ^ along_a_neg_q[line_i] ^ cross_a_neg_q[line_i]);
  assign beyond_b_o = cross_uw_zero_q[line_i] || along_b_zero_q[line_i]
                   || !(cross_uw_neg_q[line_i] ^ along_b_neg_q[line_i] ^ cross_b_neg_q[line_i]);
  assign crossing_o = !cross_a_zero_q[line_i] && !cross_b_zero_q[line_i];

  `RKB_ASSERT_KNOWN(ProductsDoneKnown, done_o)
  `RKB_ASSERT(ProductsStartIsRotate, start_i |-> step_i == StepRotate && index_i == '0)
  `RKB_ASSERT(ProductsIssueKnown, valid_i |-> !$isunknown({step_i, index_i}))

endmodule
