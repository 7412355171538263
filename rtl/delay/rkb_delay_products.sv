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
    // the first rotation, a cycle after its issue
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
    output logic signed [ EndCrossW-1:0] cross_a_o    [MaxLines],
    output logic signed [ EndCrossW-1:0] cross_b_o    [MaxLines],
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

    // sides of the zone ends of the line issued a cycle before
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
  localparam int unsigned DirExtra = 14;
  localparam int unsigned DirFineW = DirW + DirExtra;
  localparam logic signed [DirFineW-1:0] DirFineHigh = DirFineW'((2 ** (DirW - 1)) - 1) <<< DirExtra;
  localparam logic signed [DirFineW-1:0] DirFineLow = {1'b1, {(DirFineW - 1) {1'b0}}};
  localparam int unsigned PointShift = DirFrac - PointFrac;
  localparam int unsigned CrossShift = DirFrac - 14;
  localparam logic signed [OpAW+OpBW+1:0] CrossHalf = (OpAW + OpBW + 2)'(2 ** (CrossShift - 1));
  localparam int unsigned CrossFineShift = CrossShift + DirExtra - EndCrossExtra;
  localparam logic signed [OpAW+OpBW+1:0] CrossFineHalf = (OpAW + OpBW + 2)'(2 ** (CrossFineShift - 1));
  localparam int unsigned NormShift = DirFrac;
  localparam int unsigned PlaneShift = PointFrac + 15 - LinFrac;
  localparam int unsigned SlopeShift = DirFrac + 15 - JhShift - LinFrac;
  localparam int unsigned ZoneShift = ZoneFrac - RefFrac;

  // line registers
  logic signed [DirW-1:0] dir_x_q[MaxLines];
  logic signed [DirW-1:0] dir_z_q[MaxLines];
  logic signed [DirFineW-1:0] fine_x_q[MaxLines];
  logic signed [DirFineW-1:0] fine_z_q[MaxLines];
  logic signed [PointW-1:0] point_x_q[MaxLines];
  logic signed [PointW-1:0] point_z_q[MaxLines];
  logic signed [PrepCrossW-1:0] cross_uw_q[MaxLines];
  logic signed [PrepProjW-1:0] dot_uw_q[MaxLines];
  logic signed [PrepNormW-1:0] norm_u_q[MaxLines];
  logic signed [PlaneW-1:0] plane_q[MaxLines];
  logic signed [SlopeW-1:0] plane_slope_q[MaxLines];
  logic signed [EndCrossW-1:0] cross_a_q[MaxLines];
  logic signed [EndCrossW-1:0] cross_b_q[MaxLines];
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
  logic signed [DotW-1:0] dot_result;
  prep_tag_t issue_tag;
  prep_tag_t dot_tag;

  assign issue_tag.step  = step_i;
  assign issue_tag.index = index_i;

  // The absolute cross product and the anchor offset are formed after the
  // operand registers, so that neither sits behind the line select.
  typedef enum logic [1:0] {
    FormPlain,
    FormAbs,
    FormAnchor
  } form_e;

  // sources of each operand
  localparam int unsigned RawDirXBefore = 0;
  localparam int unsigned RawDirZBefore = 1;
  localparam int unsigned RawDirX = 2;
  localparam int unsigned RawDirZ = 3;
  localparam int unsigned RawPointX = 4;
  localparam int unsigned RawEndAX = 5;
  localparam int unsigned RawEndBX = 6;
  localparam int unsigned RawToFocusZ = 7;
  localparam int unsigned RawCrossUW = 8;
  localparam int unsigned RawAnchor = 9;
  localparam int unsigned RawFineZ = 10;
  localparam int unsigned RawSources = 11;

  localparam int unsigned A2DirXBefore = 0;
  localparam int unsigned A2DirZBefore = 1;
  localparam int unsigned A2DirX = 2;
  localparam int unsigned A2DirZ = 3;
  localparam int unsigned A2PointZ = 4;
  localparam int unsigned A2EndAZ = 5;
  localparam int unsigned A2EndBZ = 6;
  localparam int unsigned A2ToFocusX = 7;
  localparam int unsigned A2SlopeFine = 8;
  localparam int unsigned A2FineX = 9;
  localparam int unsigned A2Sources = 10;

  localparam int unsigned B1StepCos = 0;
  localparam int unsigned B1Range = 1;
  localparam int unsigned B1ToFocusZ = 2;
  localparam int unsigned B1ToFocusX = 3;
  localparam int unsigned B1DirX = 4;
  localparam int unsigned B1SteerSin = 5;
  localparam int unsigned B1EndAX = 6;
  localparam int unsigned B1EndBX = 7;
  localparam int unsigned B1LengthA = 8;
  localparam int unsigned B1LengthB = 9;
  localparam int unsigned B1Slope = 10;
  localparam int unsigned B1Sources = 11;

  localparam int unsigned B2StepSin = 0;
  localparam int unsigned B2ToFocusX = 1;
  localparam int unsigned B2ToFocusZ = 2;
  localparam int unsigned B2DirZ = 3;
  localparam int unsigned B2SteerCos = 4;
  localparam int unsigned B2EndAZ = 5;
  localparam int unsigned B2EndBZ = 6;
  localparam int unsigned B2AnchorFine = 7;
  localparam int unsigned B2Sources = 8;

  localparam int unsigned AddRotate = 0;
  localparam int unsigned AddOrigX = 1;
  localparam int unsigned AddOrigZ = 2;
  localparam int unsigned AddCross = 3;
  localparam int unsigned AddLin = 4;
  localparam int unsigned AddCrossFine = 5;
  localparam int unsigned AddSources = 6;

  // line reads, each with its own copy of the line select
  localparam int unsigned ReadDirX = 0;
  localparam int unsigned ReadDirZ = 1;
  localparam int unsigned ReadDirXBefore = 2;
  localparam int unsigned ReadDirZBefore = 3;
  localparam int unsigned ReadPointX = 4;
  localparam int unsigned ReadPointZ = 5;
  localparam int unsigned ReadOrigX = 6;
  localparam int unsigned ReadOrigZ = 7;
  localparam int unsigned ReadToFocusX = 8;
  localparam int unsigned ReadToFocusZ = 9;
  localparam int unsigned ReadCrossUW = 10;
  localparam int unsigned ReadAnchorRange = 11;
  localparam int unsigned ReadAnchorValue = 12;
  localparam int unsigned ReadSlope = 13;
  localparam int unsigned ReadSides = 14;
  localparam int unsigned ReadFineX = 15;
  localparam int unsigned ReadFineZ = 16;
  localparam int unsigned Reads = 17;

  // operand decode in the cycle of the issue
  logic [RawSources-1:0] raw_source;
  logic [A2Sources-1:0] a2_source;
  logic [B1Sources-1:0] b1_source;
  logic [B2Sources-1:0] b2_source;
  logic [AddSources-1:0] add_source;
  form_e dot_form;
  logic dot_subtract;
  logic odd;
  logic [MaxLines-1:0] line_hot;
  logic [MaxLines-1:0] before_hot;

  assign odd = index_i[0];
  assign line_hot = MaxLines'(1) << line_i;
  assign before_hot = MaxLines'(1) << line_before_i;

  always_comb begin
    raw_source = '0;
    a2_source = '0;
    b1_source = '0;
    b2_source = '0;
    add_source = '0;
    dot_form = FormPlain;
    dot_subtract = 1'b0;
    case (step_i)
      StepRotate: begin
        raw_source[RawDirZBefore] = odd;
        raw_source[RawDirXBefore] = !odd;
        a2_source[A2DirXBefore] = odd;
        a2_source[A2DirZBefore] = !odd;
        b1_source[B1StepCos] = 1'b1;
        b2_source[B2StepSin] = 1'b1;
        add_source[AddRotate] = 1'b1;
        dot_subtract = odd;
      end
      StepPointX: begin
        raw_source[RawDirX]  = 1'b1;
        b1_source[B1Range]   = 1'b1;
        add_source[AddOrigX] = 1'b1;
      end
      StepPointZ: begin
        raw_source[RawDirZ]  = 1'b1;
        b1_source[B1Range]   = 1'b1;
        add_source[AddOrigZ] = 1'b1;
      end
      StepCrossUW: begin
        raw_source[RawDirX] = 1'b1;
        b1_source[B1ToFocusZ] = 1'b1;
        a2_source[A2DirZ] = 1'b1;
        b2_source[B2ToFocusX] = 1'b1;
        add_source[AddCross] = 1'b1;
        dot_subtract = 1'b1;
      end
      StepDotUW: begin
        raw_source[RawDirX] = 1'b1;
        b1_source[B1ToFocusX] = 1'b1;
        a2_source[A2DirZ] = 1'b1;
        b2_source[B2ToFocusZ] = 1'b1;
      end
      StepNormU: begin
        raw_source[RawDirX] = 1'b1;
        b1_source[B1DirX]   = 1'b1;
        a2_source[A2DirZ]   = 1'b1;
        b2_source[B2DirZ]   = 1'b1;
      end
      StepPlane: begin
        raw_source[RawPointX] = 1'b1;
        b1_source[B1SteerSin] = 1'b1;
        a2_source[A2PointZ]   = 1'b1;
        b2_source[B2SteerCos] = 1'b1;
      end
      StepPlaneSlope: begin
        raw_source[RawDirX] = 1'b1;
        b1_source[B1SteerSin] = 1'b1;
        a2_source[A2DirZ] = 1'b1;
        b2_source[B2SteerCos] = 1'b1;
      end
      StepEndSquares: begin
        raw_source[RawEndBX] = odd;
        raw_source[RawEndAX] = !odd;
        b1_source[B1EndBX]   = odd;
        b1_source[B1EndAX]   = !odd;
        a2_source[A2EndBZ]   = odd;
        a2_source[A2EndAZ]   = !odd;
        b2_source[B2EndBZ]   = odd;
        b2_source[B2EndAZ]   = !odd;
      end
      // the zone slope multiplies any error of these, so they take the
      // direction before its rounding to 2^-30
      StepCrossA, StepCrossB: begin
        raw_source[RawFineZ] = 1'b1;
        b1_source[B1EndBX] = step_i == StepCrossB;
        b1_source[B1EndAX] = step_i == StepCrossA;
        a2_source[A2FineX] = 1'b1;
        b2_source[B2EndBZ] = step_i == StepCrossB;
        b2_source[B2EndAZ] = step_i == StepCrossA;
        add_source[AddCrossFine] = 1'b1;
        dot_subtract = 1'b1;
      end
      StepAlongA, StepAlongB: begin
        raw_source[RawDirX] = 1'b1;
        b1_source[B1EndBX]  = step_i == StepAlongB;
        b1_source[B1EndAX]  = step_i == StepAlongA;
        a2_source[A2DirZ]   = 1'b1;
        b2_source[B2EndBZ]  = step_i == StepAlongB;
        b2_source[B2EndAZ]  = step_i == StepAlongA;
      end
      StepAreaA, StepAreaB: begin
        raw_source[RawToFocusZ] = 1'b1;
        b1_source[B1EndBX] = step_i == StepAreaB;
        b1_source[B1EndAX] = step_i == StepAreaA;
        a2_source[A2ToFocusX] = 1'b1;
        b2_source[B2EndBZ] = step_i == StepAreaB;
        b2_source[B2EndAZ] = step_i == StepAreaA;
        dot_subtract = 1'b1;
      end
      StepLambdaA, StepLambdaB: begin
        raw_source[RawCrossUW] = 1'b1;
        b1_source[B1LengthB] = step_i == StepLambdaB;
        b1_source[B1LengthA] = step_i == StepLambdaA;
        dot_form = FormAbs;
      end
      // The anchor offset enters in steps of 2^-RefFrac, so that the operands
      // keep their widths, and the lower ZoneShift bits of the anchor range are
      // taken off as the second product, with the slope shifted down.
      StepLin: begin
        raw_source[RawAnchor] = 1'b1;
        b1_source[B1Slope] = 1'b1;
        a2_source[A2SlopeFine] = 1'b1;
        b2_source[B2AnchorFine] = 1'b1;
        add_source[AddLin] = 1'b1;
        dot_form = FormAnchor;
        dot_subtract = 1'b1;
      end
      default: ;
    endcase
  end

  // Select registers. Every line read and every operand has its own copy of
  // its select, so that no select drives more than one operand's width. keep
  // stops synthesis from merging the copies.
  logic sel_valid_q;
  prep_tag_t sel_tag_q;
  form_e sel_form_q;
  logic sel_subtract_q;
  logic [RawSources-1:0] raw_source_q;
  logic [A2Sources-1:0] a2_source_q;
  logic [B1Sources-1:0] b1_source_q;
  logic [B2Sources-1:0] b2_source_q;
  logic [AddSources-1:0] add_source_q;
  logic [Reads-1:0][MaxLines-1:0] read_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_valid_q <= 1'b0;
    end else begin
      sel_valid_q <= valid_i;
    end
  end

  (* keep *)
  always_ff @(posedge clk_i) begin
    sel_tag_q <= issue_tag;
    sel_form_q <= dot_form;
    sel_subtract_q <= dot_subtract;
    raw_source_q <= raw_source;
    a2_source_q <= a2_source;
    b1_source_q <= b1_source;
    b2_source_q <= b2_source;
    add_source_q <= add_source;
    for (int r = 0; r < Reads; r++) begin
      read_line_q[r] <= (r == ReadDirXBefore || r == ReadDirZBefore) ? before_hot : line_hot;
    end
  end

  // line values by and-or of the one-hot selects
  logic signed [DirW-1:0] dir_x_line;
  logic signed [DirW-1:0] dir_z_line;
  logic signed [DirFineW-1:0] dir_x_before;
  logic signed [DirFineW-1:0] dir_z_before;
  logic signed [DirFineW-1:0] fine_x_line;
  logic signed [DirFineW-1:0] fine_z_line;
  logic signed [PointW-1:0] point_x_line;
  logic signed [PointW-1:0] point_z_line;
  logic signed [PosW-1:0] orig_x_line;
  logic signed [PosW-1:0] orig_z_line;
  logic signed [PosW-1:0] to_focus_x_line;
  logic signed [PosW-1:0] to_focus_z_line;
  logic signed [PrepCrossW-1:0] cross_uw_line;
  logic signed [DiffW-1:0] anchor_range_line;
  logic signed [DiffW-1:0] anchor_value_line;
  logic signed [SigmaW-1:0] slope_line;

  always_comb begin
    dir_x_line = '0;
    dir_z_line = '0;
    dir_x_before = '0;
    dir_z_before = '0;
    fine_x_line = '0;
    fine_z_line = '0;
    point_x_line = '0;
    point_z_line = '0;
    orig_x_line = '0;
    orig_z_line = '0;
    to_focus_x_line = '0;
    to_focus_z_line = '0;
    cross_uw_line = '0;
    anchor_range_line = '0;
    anchor_value_line = '0;
    slope_line = '0;
    for (int l = 0; l < MaxLines; l++) begin
      dir_x_line |= dir_x_q[l] & {DirW{read_line_q[ReadDirX][l]}};
      dir_z_line |= dir_z_q[l] & {DirW{read_line_q[ReadDirZ][l]}};
      dir_x_before |= fine_x_q[l] & {DirFineW{read_line_q[ReadDirXBefore][l]}};
      dir_z_before |= fine_z_q[l] & {DirFineW{read_line_q[ReadDirZBefore][l]}};
      fine_x_line |= fine_x_q[l] & {DirFineW{read_line_q[ReadFineX][l]}};
      fine_z_line |= fine_z_q[l] & {DirFineW{read_line_q[ReadFineZ][l]}};
      point_x_line |= point_x_q[l] & {PointW{read_line_q[ReadPointX][l]}};
      point_z_line |= point_z_q[l] & {PointW{read_line_q[ReadPointZ][l]}};
      orig_x_line |= orig_x_i[l] & {PosW{read_line_q[ReadOrigX][l]}};
      orig_z_line |= orig_z_i[l] & {PosW{read_line_q[ReadOrigZ][l]}};
      to_focus_x_line |= to_focus_x_i[l] & {PosW{read_line_q[ReadToFocusX][l]}};
      to_focus_z_line |= to_focus_z_i[l] & {PosW{read_line_q[ReadToFocusZ][l]}};
      cross_uw_line |= cross_uw_q[l] & {PrepCrossW{read_line_q[ReadCrossUW][l]}};
      anchor_range_line |= anchor_range_i[l] & {DiffW{read_line_q[ReadAnchorRange][l]}};
      anchor_value_line |= anchor_value_i[l] & {DiffW{read_line_q[ReadAnchorValue][l]}};
      slope_line |= slope_i[l] & {SigmaW{read_line_q[ReadSlope][l]}};
    end
  end

  // operands by and-or of the registered sources
  logic signed [RawW-1:0] dot_raw;
  logic signed [OpAW-1:0] dot_a2;
  logic signed [OpBW-1:0] dot_b1;
  logic signed [OpBW-1:0] dot_b2;
  logic signed [DotW-1:0] dot_addend;
  logic signed [DotW-1:0] lin_addend;

  always_comb begin
    dot_raw = '0;
    dot_raw |= {RawW{raw_source_q[RawDirXBefore]}} & RawW'(dir_x_before);
    dot_raw |= {RawW{raw_source_q[RawDirZBefore]}} & RawW'(dir_z_before);
    dot_raw |= {RawW{raw_source_q[RawDirX]}} & RawW'(dir_x_line);
    dot_raw |= {RawW{raw_source_q[RawDirZ]}} & RawW'(dir_z_line);
    dot_raw |= {RawW{raw_source_q[RawPointX]}} & RawW'(point_x_line);
    dot_raw |= {RawW{raw_source_q[RawEndAX]}} & RawW'(end_a_x_i);
    dot_raw |= {RawW{raw_source_q[RawEndBX]}} & RawW'(end_b_x_i);
    dot_raw |= {RawW{raw_source_q[RawToFocusZ]}} & RawW'(to_focus_z_line);
    dot_raw |= {RawW{raw_source_q[RawCrossUW]}} & RawW'(cross_uw_line);
    dot_raw |= {RawW{raw_source_q[RawAnchor]}} & RawW'(anchor_range_line);
    dot_raw |= {RawW{raw_source_q[RawFineZ]}} & RawW'(fine_z_line);
  end

  always_comb begin
    dot_a2 = '0;
    dot_a2 |= {OpAW{a2_source_q[A2DirXBefore]}} & OpAW'(dir_x_before);
    dot_a2 |= {OpAW{a2_source_q[A2DirZBefore]}} & OpAW'(dir_z_before);
    dot_a2 |= {OpAW{a2_source_q[A2DirX]}} & OpAW'(dir_x_line);
    dot_a2 |= {OpAW{a2_source_q[A2DirZ]}} & OpAW'(dir_z_line);
    dot_a2 |= {OpAW{a2_source_q[A2PointZ]}} & OpAW'(point_z_line);
    dot_a2 |= {OpAW{a2_source_q[A2EndAZ]}} & OpAW'(end_a_z_i);
    dot_a2 |= {OpAW{a2_source_q[A2EndBZ]}} & OpAW'(end_b_z_i);
    dot_a2 |= {OpAW{a2_source_q[A2ToFocusX]}} & OpAW'(to_focus_x_line);
    dot_a2 |= {OpAW{a2_source_q[A2SlopeFine]}} & OpAW'(slope_line >>> ZoneShift);
    dot_a2 |= {OpAW{a2_source_q[A2FineX]}} & OpAW'(fine_x_line);
  end

  always_comb begin
    dot_b1 = '0;
    dot_b1 |= {OpBW{b1_source_q[B1StepCos]}} & OpBW'(entry_i.dir_step_cos);
    dot_b1 |= {OpBW{b1_source_q[B1Range]}} & OpBW'(range0_i);
    dot_b1 |= {OpBW{b1_source_q[B1ToFocusZ]}} & OpBW'(to_focus_z_line);
    dot_b1 |= {OpBW{b1_source_q[B1ToFocusX]}} & OpBW'(to_focus_x_line);
    dot_b1 |= {OpBW{b1_source_q[B1DirX]}} & OpBW'(dir_x_line);
    dot_b1 |= {OpBW{b1_source_q[B1SteerSin]}} & OpBW'(entry_i.steer_sin);
    dot_b1 |= {OpBW{b1_source_q[B1EndAX]}} & OpBW'(end_a_x_i);
    dot_b1 |= {OpBW{b1_source_q[B1EndBX]}} & OpBW'(end_b_x_i);
    dot_b1 |= {OpBW{b1_source_q[B1LengthA]}} & OpBW'({1'b0, end_length_i[0]});
    dot_b1 |= {OpBW{b1_source_q[B1LengthB]}} & OpBW'({1'b0, end_length_i[1]});
    dot_b1 |= {OpBW{b1_source_q[B1Slope]}} & OpBW'(slope_line);
  end

  always_comb begin
    dot_b2 = '0;
    dot_b2 |= {OpBW{b2_source_q[B2StepSin]}} & OpBW'(entry_i.dir_step_sin);
    dot_b2 |= {OpBW{b2_source_q[B2ToFocusX]}} & OpBW'(to_focus_x_line);
    dot_b2 |= {OpBW{b2_source_q[B2ToFocusZ]}} & OpBW'(to_focus_z_line);
    dot_b2 |= {OpBW{b2_source_q[B2DirZ]}} & OpBW'(dir_z_line);
    dot_b2 |= {OpBW{b2_source_q[B2SteerCos]}} & OpBW'(entry_i.steer_cos);
    dot_b2 |= {OpBW{b2_source_q[B2EndAZ]}} & OpBW'(end_a_z_i);
    dot_b2 |= {OpBW{b2_source_q[B2EndBZ]}} & OpBW'(end_b_z_i);
    dot_b2 |= {OpBW{b2_source_q[B2AnchorFine]}} & OpBW'(anchor_range_line[ZoneShift-1:0]);
  end

  assign lin_addend = (DotW'((DiffW + 1)'(anchor_value_line)) <<< (LinFrac - ZoneShift))
                    + (DotW'(lens_i) <<< (LinFrac + RefFrac - FineFrac))
                    + DotW'(3 * 2 ** (LinFrac + RefFrac - DtxFrac - 1));

  always_comb begin
    dot_addend = '0;
    dot_addend |= {DotW{add_source_q[AddRotate]}} & DotW'(2 ** (RotateShift - 1));
    dot_addend |= {DotW{add_source_q[AddOrigX]}} & (DotW'(orig_x_line) <<< DirFrac);
    dot_addend |= {DotW{add_source_q[AddOrigZ]}} & (DotW'(orig_z_line) <<< DirFrac);
    dot_addend |= {DotW{add_source_q[AddCross]}} & CrossHalf;
    dot_addend |= {DotW{add_source_q[AddLin]}} & lin_addend;
    dot_addend |= {DotW{add_source_q[AddCrossFine]}} & CrossFineHalf;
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
      op_valid_q <= sel_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    op_raw_q <= dot_raw;
    op_form_q <= sel_form_q;
    op_b1_q <= dot_b1;
    op_a2_q <= dot_a2;
    op_b2_q <= dot_b2;
    op_subtract_q <= sel_subtract_q;
    op_addend_q <= dot_addend;
    op_tag_q <= sel_tag_q;
  end

  logic signed [PrepCrossW-1:0] cross_uw;
  logic signed [PrepCrossW-1:0] cross_uw_abs;
  logic signed [DiffW:0] anchor_full;
  logic signed [OpAW-1:0] anchor_offset;

  assign cross_uw = op_raw_q[PrepCrossW-1:0];
  assign cross_uw_abs = cross_uw[PrepCrossW-1] ? -cross_uw : cross_uw;
  assign anchor_full = ((DiffW + 1)'(range0_i) <<< RefFrac) - (DiffW + 1)'(op_raw_q >>> ZoneShift);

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
  logic rotated_high;
  logic rotated_low;
  logic signed [DirFineW-1:0] rotated_fine;
  logic signed [DirW-1:0] rotated_round;
  logic signed [DirW-1:0] rotated_dir;

  assign dot_line = (dot_tag.step == StepRotate) ? dot_tag.index[LineW:1]
                                                 : dot_tag.index[LineW-1:0];
  assign dot_rotated = dot_result >>> RotateShift;

  // The rotation runs on the fine direction, held at the 2^-30 limits, and the
  // 2^-30 copy is rounded from it beside the limit compare.
  assign rotated_high = dot_rotated > DotW'(DirFineHigh);
  assign rotated_low = dot_rotated < DotW'(DirFineLow);
  assign rotated_round = DirW'(dot_rotated >>> DirExtra) + DirW'(dot_rotated[DirExtra-1]);

  always_comb begin
    if (rotated_high) begin
      rotated_fine = DirFineHigh;
      rotated_dir  = DirW'((2 ** (DirW - 1)) - 1);
    end else if (rotated_low) begin
      rotated_fine = DirFineLow;
      rotated_dir  = DirW'(-(2 ** (DirW - 1)));
    end else begin
      rotated_fine = DirFineW'(dot_rotated);
      rotated_dir  = rotated_round;
    end
  end

  function automatic logic signed [LinW-1:0] sat_lin(logic signed [DotW-1:0] value);
    if (value > DotW'((2 ** (LinW - 1)) - 1)) return LinW'((2 ** (LinW - 1)) - 1);
    if (value < -DotW'(2 ** (LinW - 1))) return LinW'(-(2 ** (LinW - 1)));
    return LinW'(value);
  endfunction

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      dir_x_q[0]  <= DirW'(entry_i.dir_sin) <<< RotateShift;
      dir_z_q[0]  <= DirW'(entry_i.dir_cos) <<< RotateShift;
      fine_x_q[0] <= DirFineW'(entry_i.dir_sin) <<< (RotateShift + DirExtra);
      fine_z_q[0] <= DirFineW'(entry_i.dir_cos) <<< (RotateShift + DirExtra);
    end
    if (done_o) begin
      case (dot_tag.step)
        StepRotate: begin
          if (dot_tag.index[0]) begin
            dir_z_q[dot_line]  <= rotated_dir;
            fine_z_q[dot_line] <= rotated_fine;
          end else begin
            dir_x_q[dot_line]  <= rotated_dir;
            fine_x_q[dot_line] <= rotated_fine;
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
          cross_a_q[dot_line] <= EndCrossW'(dot_result >>> CrossFineShift);
          cross_a_zero_q[dot_line] <= dot_result == CrossFineHalf;
          cross_a_neg_q[dot_line] <= dot_result < CrossFineHalf;
        end
        StepCrossB: begin
          cross_b_q[dot_line] <= EndCrossW'(dot_result >>> CrossFineShift);
          cross_b_zero_q[dot_line] <= dot_result == CrossFineHalf;
          cross_b_neg_q[dot_line] <= dot_result < CrossFineHalf;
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
  logic [MaxLines-1:0] sides;

  assign sides = read_line_q[ReadSides];
  assign beyond_a_o = |(sides & (cross_uw_zero_q | along_a_zero_q
                               | ~(cross_uw_neg_q ^ along_a_neg_q ^ cross_a_neg_q)));
  assign beyond_b_o = |(sides & (cross_uw_zero_q | along_b_zero_q
                               | ~(cross_uw_neg_q ^ along_b_neg_q ^ cross_b_neg_q)));
  assign crossing_o = |(sides & ~cross_a_zero_q & ~cross_b_zero_q);

  `RKB_ASSERT_KNOWN(ProductsDoneKnown, done_o)
  `RKB_ASSERT(ProductsStartIsRotate,
              start_i |-> sel_tag_q.step == StepRotate && sel_tag_q.index == '0)
  `RKB_ASSERT(ProductsIssueKnown, valid_i |-> !$isunknown({step_i, index_i}))

endmodule
