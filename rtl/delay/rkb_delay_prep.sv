`include "rkb_assert.svh"

module rkb_delay_prep
  import rkb_pkg::*;
  import rkb_delay_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic [     ScaleW-1:0] sound_scale_i,
    input logic [      LensW-1:0] lens_delay_i,
    input logic [NumChannels-1:0] dead_mask_i,

    // preparation, from the event entry's geometry words
    // verilator lint_off UNUSEDSIGNAL
    input  event_t  event_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic    prepare_i,
    output logic    prep_done_o,
    // the reference distance is taken again from the positions
    // verilator lint_off UNUSEDSIGNAL
    input  tx_ref_t tx_ref_i,
    // verilator lint_on UNUSEDSIGNAL

    // element positions for the transmit reference, one cycle after the read
    output logic        [ChannelW-1:0] ref_channel_o,
    input  logic        [ElementW-1:0] ref_element_i,
    input  logic signed [    GeoW-1:0] ref_x_i,
    input  logic signed [    GeoW-1:0] ref_z_i,

    // parameters of the current event, taken over on fire_i
    input  logic          fire_i,
    output event_param_t  event_o,
    output line_geo_vec_t line_geo_o,
    output line_tx_vec_t  line_tx_o
);

  localparam int unsigned DivDenW = EndCrossW + 1;
  localparam int unsigned RatioShift = 14 + ZoneFrac + EndCrossExtra;
  localparam int unsigned LambdaShift = ZoneFrac - RefFrac + EndCrossExtra;
  localparam int unsigned AluStages = 6;

  // event capture, of which the receive geometry words are read
  // verilator lint_off UNUSEDSIGNAL
  event_entry_t entry_q;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [GeoW-1:0] origin_x_q;
  logic signed [GeoW-1:0] origin_z_q;
  logic signed [GeoW-1:0] step_x_q;
  logic signed [GeoW-1:0] step_z_q;
  logic signed [GeoW-1:0] range0_q;
  logic signed [GeoW-1:0] focus_x_q;
  logic signed [GeoW-1:0] focus_z_q;
  logic signed [GeoW-1:0] cascade_ref_q;
  logic signed [GeoW-1:0] lens2_q;

  always_ff @(posedge clk_i) begin
    if (prepare_i) begin
      entry_q <= event_i.entry;
    end
  end

  // transmit reference, taken from the first valid cycle after prepare_i
  logic ref_seen_q;
  logic signed [GeoW:0] end_a_x_q;
  logic signed [GeoW:0] end_a_z_q;
  logic signed [GeoW:0] end_b_x_q;
  logic signed [GeoW:0] end_b_z_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_seen_q <= 1'b0;
    end else if (prepare_i) begin
      ref_seen_q <= 1'b0;
    end else if (tx_ref_i.valid && !ref_seen_q) begin
      ref_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!prepare_i && tx_ref_i.valid && !ref_seen_q) begin
      end_a_x_q <= (GeoW + 1)'(tx_ref_i.end_a_x) - (GeoW + 1)'(tx_ref_i.focus_x);
      end_a_z_q <= (GeoW + 1)'(tx_ref_i.end_a_z) - (GeoW + 1)'(tx_ref_i.focus_z);
      end_b_x_q <= (GeoW + 1)'(tx_ref_i.end_b_x) - (GeoW + 1)'(tx_ref_i.focus_x);
      end_b_z_q <= (GeoW + 1)'(tx_ref_i.end_b_z) - (GeoW + 1)'(tx_ref_i.focus_z);
    end
  end

  // The transmit side hands over R or M rounded to the geometry unit, which
  // alone moves D by up to 1/64 sample at dec 2. The reference is taken
  // again here from the element positions with RefFrac more bits.
  logic ref_start;
  logic ref_start_q;
  logic dir_start_q;
  logic ref_done;
  logic signed [RefW-1:0] ref_fine;
  logic signed [RefW-1:0] reference;

  rkb_delay_ref u_ref (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (ref_start_q),
      .mode_i        (entry_q.ctrl.mode),
      .ch128_i       (entry_q.ctrl.ch128),
      .first_i       (entry_q.aperture_first),
      .last_i        (entry_q.aperture_last),
      .dead_mask_i   (dead_mask_i),
      .focus_x_i     (focus_x_q),
      .focus_z_i     (focus_z_q),
      .steer_sin_i   (entry_q.steer_sin),
      .steer_cos_i   (entry_q.steer_cos),
      .read_channel_o(ref_channel_o),
      .element_i     (ref_element_i),
      .element_x_i   (ref_x_i),
      .element_z_i   (ref_z_i),
      .done_o        (ref_done),
      .reference_o   (ref_fine)
  );

  assign reference = entry_q.ctrl.cascade_ref ? (RefW'(cascade_ref_q) <<< RefFrac) : ref_fine;

  // per-line working registers
  logic signed [PosW-1:0] orig_x_q[MaxLines];
  logic signed [PosW-1:0] orig_z_q[MaxLines];
  logic signed [PosW-1:0] to_focus_x_q[MaxLines];
  logic signed [PosW-1:0] to_focus_z_q[MaxLines];
  logic signed [DirW-1:0] dir_x_q[MaxLines];
  logic signed [DirW-1:0] dir_z_q[MaxLines];
  logic signed [PointW-1:0] point_x_q[MaxLines];
  logic signed [PointW-1:0] point_z_q[MaxLines];
  logic signed [PrepProjW-1:0] dot_uw_q[MaxLines];
  logic signed [PrepNormW-1:0] norm_u_q[MaxLines];
  logic signed [PlaneW-1:0] plane_q[MaxLines];
  logic signed [SlopeW-1:0] plane_slope_q[MaxLines];
  logic signed [QuoW-1:0] foot_q[MaxLines];
  logic signed [EndCrossW-1:0] cross_a_q[MaxLines];
  logic signed [EndCrossW-1:0] cross_b_q[MaxLines];
  logic signed [PrepAreaW-1:0] area_a_q[MaxLines];
  logic signed [PrepAreaW-1:0] area_b_q[MaxLines];
  logic signed [PrepNumW-1:0] lambda_a_q[MaxLines];
  logic signed [PrepNumW-1:0] lambda_b_q[MaxLines];
  logic signed [QuoW-1:0] range_a_q[MaxLines];
  logic signed [QuoW-1:0] range_b_q[MaxLines];
  logic signed [QuoW-1:0] dist_a_q[MaxLines];
  logic signed [QuoW-1:0] dist_b_q[MaxLines];
  logic signed [DiffW-1:0] anchor_range_q[MaxLines];
  logic signed [DiffW-1:0] anchor_value_q[MaxLines];
  logic signed [NormTopBit:0] rise_q[MaxLines];
  logic signed [NormTopBit:0] run_q[MaxLines];
  logic signed [JhW-1:0] zone_lo_q[MaxLines];
  logic signed [JhW-1:0] zone_hi_q[MaxLines];
  logic [MaxLines-1:0] zone_q;
  logic signed [SigmaW-1:0] slope_q[MaxLines];
  logic signed [LinW-1:0] lin_q[MaxLines];
  logic [EndSquareW-1:0] end_square_q[2];

  // step sequencing
  step_e step_q;
  logic [IdxW-1:0] index_q;
  unit_e unit;
  logic go;
  logic issue;
  logic focused;
  logic convert_done;
  logic dot_done;
  logic div_done;
  logic root_done;
  logic alu_done;

  assign focused = entry_q.ctrl.mode == ModeFocused;

  rkb_delay_steps u_steps (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .prepare_i  (prepare_i),
      .lines_i    (entry_q.ctrl.lines),
      .focused_i  (focused),
      .ref_ready_i(ref_seen_q && ref_done),
      .retire_i   ({convert_done, dot_done, div_done, root_done, alu_done}),
      .step_o     (step_q),
      .index_o    (index_q),
      .unit_o     (unit),
      .go_o       (go),
      .issue_o    (issue),
      .prep_done_o(prep_done_o)
  );

  prep_tag_t issue_tag;
  logic [LineW-1:0] line;
  logic [LineW-1:0] line_before;

  // the sweep starts once every event word is converted
  assign ref_start = step_q == StepRotate && index_q == '0 && go;

  // one copy for the reference sweep, one for the first line's direction
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_start_q <= 1'b0;
      dir_start_q <= 1'b0;
    end else begin
      ref_start_q <= ref_start;
      dir_start_q <= ref_start;
    end
  end

  assign issue_tag.step = step_q;
  assign issue_tag.index = index_q;
  assign line = (step_q == StepRotate) ? index_q[LineW:1] : index_q[LineW-1:0];
  assign line_before = line - LineW'(1);

  // The line registers are read and written a cycle after the issue, through
  // registered one-hot line selects. Every read and every register group has
  // its own copy of the select, so that no select drives more than one
  // register's width. keep stops synthesis from merging the copies.
  logic [MaxLines-1:0] line_hot;
  logic [MaxLines-1:0] before_hot;

  assign line_hot   = MaxLines'(1) << line;
  assign before_hot = MaxLines'(1) << line_before;

  // conversion of the event words
  logic signed [32:0] convert_value;
  logic [ScaleW-1:0] convert_scale;
  logic signed [GeoW-1:0] convert_geo;
  logic [IdxW-1:0] convert_index;

  always_comb begin
    convert_scale = sound_scale_i;
    case (index_q)
      6'd0: convert_value = 33'(entry_q.origin_x);
      6'd1: convert_value = 33'(entry_q.origin_z);
      6'd2: convert_value = 33'(entry_q.origin_step_x);
      6'd3: convert_value = 33'(entry_q.origin_step_z);
      6'd4: convert_value = {1'b0, entry_q.start_range};
      6'd5: convert_value = 33'(entry_q.tx_x);
      6'd6: convert_value = 33'(entry_q.tx_z);
      6'd7: convert_value = 33'(entry_q.tx_ref);
      default: begin
        convert_value = 33'({lens_delay_i, LensShift'(0)});
        convert_scale = ScaleW'(LensScale);
      end
    endcase
  end

  // the word select has a cycle of its own ahead of the multiplier
  logic convert_valid_q;
  logic signed [32:0] convert_value_q;
  logic [ScaleW-1:0] convert_scale_q;
  logic [IdxW-1:0] convert_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      convert_valid_q <= 1'b0;
    end else begin
      convert_valid_q <= issue && unit == UnitConvert;
    end
  end

  always_ff @(posedge clk_i) begin
    convert_value_q <= convert_value;
    convert_scale_q <= convert_scale;
    convert_tag_q   <= index_q;
  end

  rkb_delay_convert #(
      .TagW(IdxW)
  ) u_convert (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(convert_valid_q),
      .value_i(convert_value_q),
      .scale_i(convert_scale_q),
      .tag_i  (convert_tag_q),
      .valid_o(convert_done),
      .geo_o  (convert_geo),
      .tag_o  (convert_index)
  );

  always_ff @(posedge clk_i) begin
    if (convert_done) begin
      case (convert_index)
        6'd0: origin_x_q <= convert_geo;
        6'd1: origin_z_q <= convert_geo;
        6'd2: step_x_q <= convert_geo;
        6'd3: step_z_q <= convert_geo;
        6'd4: range0_q <= convert_geo;
        6'd5: focus_x_q <= convert_geo;
        6'd6: focus_z_q <= convert_geo;
        6'd7: cascade_ref_q <= convert_geo;
        default: lens2_q <= convert_geo;
      endcase
    end
  end

  // line origins and offsets to the focus
  function automatic logic signed [PosW-1:0] sat_pos(logic signed [PosW+1:0] value);
    if (value > (PosW + 2)'((2 ** (PosW - 1)) - 1)) return PosW'((2 ** (PosW - 1)) - 1);
    if (value < -(PosW + 2)'(2 ** (PosW - 1))) return PosW'(-(2 ** (PosW - 1)));
    return PosW'(value);
  endfunction

  localparam int unsigned OrigGroups = 4;

  logic orig_write;
  logic [OrigGroups-1:0][MaxLines-1:0] orig_write_q;
  logic [1:0][MaxLines-1:0] focus_write_q;
  logic [1:0][MaxLines-1:0] orig_before_q;
  logic orig_first_q;

  assign orig_write = step_q == StepRotate && !index_q[0] && go;

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      orig_write_q  <= '0;
      focus_write_q <= '0;
    end else begin
      orig_write_q  <= {OrigGroups{orig_write ? line_hot : '0}};
      focus_write_q <= orig_write_q[3:2];
    end
  end

  (* keep *)
  always_ff @(posedge clk_i) begin
    orig_before_q <= {2{before_hot}};
    orig_first_q  <= line == '0;
  end

  logic signed [PosW-1:0] orig_x_before;
  logic signed [PosW-1:0] orig_z_before;
  logic signed [PosW-1:0] next_orig_x;
  logic signed [PosW-1:0] next_orig_z;
  logic signed [PosW-1:0] focus_orig_x_q;
  logic signed [PosW-1:0] focus_orig_z_q;
  logic signed [PosW-1:0] next_to_focus_x;
  logic signed [PosW-1:0] next_to_focus_z;

  always_comb begin
    orig_x_before = '0;
    orig_z_before = '0;
    for (int l = 0; l < MaxLines; l++) begin
      orig_x_before |= orig_x_q[l] & {PosW{orig_before_q[0][l]}};
      orig_z_before |= orig_z_q[l] & {PosW{orig_before_q[1][l]}};
    end
  end

  assign next_orig_x = orig_first_q ? PosW'(origin_x_q) : sat_pos(
      (PosW + 2)'(orig_x_before) + (PosW + 2)'(step_x_q)
  );
  assign next_orig_z = orig_first_q ? PosW'(origin_z_q) : sat_pos(
      (PosW + 2)'(orig_z_before) + (PosW + 2)'(step_z_q)
  );
  // The offsets to the focus are written a cycle after the origins, from a
  // copy of the origin, so that the two saturating adds are in different
  // cycles. The first step to read them comes after a barrier.
  always_ff @(posedge clk_i) begin
    focus_orig_x_q <= next_orig_x;
    focus_orig_z_q <= next_orig_z;
  end

  assign next_to_focus_x = sat_pos((PosW + 2)'(focus_x_q) - (PosW + 2)'(focus_orig_x_q));
  assign next_to_focus_z = sat_pos((PosW + 2)'(focus_z_q) - (PosW + 2)'(focus_orig_z_q));

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < MaxLines; l++) begin
      if (orig_write_q[0][l]) orig_x_q[l] <= next_orig_x;
      if (orig_write_q[1][l]) orig_z_q[l] <= next_orig_z;
      if (focus_write_q[0][l]) to_focus_x_q[l] <= next_to_focus_x;
      if (focus_write_q[1][l]) to_focus_z_q[l] <= next_to_focus_z;
    end
  end

  // multiply-add steps and their line registers
  logic [EndLengthW-1:0] end_length_q[2];
  logic beyond_a;
  logic beyond_b;
  logic crossing;

  rkb_delay_products u_products (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .valid_i       (issue && unit == UnitDot),
      .step_i        (step_q),
      .index_i       (index_q),
      .line_i        (line),
      .line_before_i (line_before),
      .start_i       (dir_start_q),
      .done_o        (dot_done),
      .entry_i       (entry_q),
      .range0_i      (range0_q),
      .lens_i        (lens2_q),
      .end_a_x_i     (end_a_x_q),
      .end_a_z_i     (end_a_z_q),
      .end_b_x_i     (end_b_x_q),
      .end_b_z_i     (end_b_z_q),
      .end_length_i  (end_length_q),
      .orig_x_i      (orig_x_q),
      .orig_z_i      (orig_z_q),
      .to_focus_x_i  (to_focus_x_q),
      .to_focus_z_i  (to_focus_z_q),
      .anchor_range_i(anchor_range_q),
      .anchor_value_i(anchor_value_q),
      .slope_i       (slope_q),
      .dir_x_o       (dir_x_q),
      .dir_z_o       (dir_z_q),
      .point_x_o     (point_x_q),
      .point_z_o     (point_z_q),
      .cross_a_o     (cross_a_q),
      .cross_b_o     (cross_b_q),
      .dot_uw_o      (dot_uw_q),
      .norm_u_o      (norm_u_q),
      .plane_o       (plane_q),
      .plane_slope_o (plane_slope_q),
      .area_a_o      (area_a_q),
      .area_b_o      (area_b_q),
      .lambda_a_o    (lambda_a_q),
      .lambda_b_o    (lambda_b_q),
      .lin_o         (lin_q),
      .end_square_o  (end_square_q),
      .beyond_a_o    (beyond_a),
      .beyond_b_o    (beyond_b),
      .crossing_o    (crossing)
  );

  // Shared divider. The quotients of the focal zone are rounded, half the
  // denominator being added before the floor division, so that the ends and
  // the slope carry no bias into the interpolated distance.
  logic signed [DivNumW-1:0] div_num;
  logic signed [DivDenW-1:0] div_den;
  logic div_ceil;
  logic signed [QuoW-1:0] div_quo;
  // a saturated quotient is used as it is, it only occurs for lines nearly
  // parallel to an aperture edge, where the zone end lies beyond any depth
  // verilator lint_off UNUSEDSIGNAL
  logic div_saturated;
  // verilator lint_on UNUSEDSIGNAL
  prep_tag_t div_tag;

  localparam int unsigned DivFoot = 0;
  localparam int unsigned DivRangeA = 1;
  localparam int unsigned DivRangeB = 2;
  localparam int unsigned DivDistA = 3;
  localparam int unsigned DivDistB = 4;
  localparam int unsigned DivSlope = 5;
  localparam int unsigned DivSources = 6;

  localparam int unsigned DivReadDotUW = 0;
  localparam int unsigned DivReadNormU = 1;
  localparam int unsigned DivReadAreaA = 2;
  localparam int unsigned DivReadAreaB = 3;
  localparam int unsigned DivReadCrossA = 4;
  localparam int unsigned DivReadCrossB = 5;
  localparam int unsigned DivReadLambdaA = 6;
  localparam int unsigned DivReadLambdaB = 7;
  localparam int unsigned DivReadRise = 8;
  localparam int unsigned DivReadRun = 9;
  localparam int unsigned DivReads = 10;

  logic [DivSources-1:0] div_source;
  logic div_read_valid_q;
  prep_tag_t div_read_tag_q;
  logic [DivSources-1:0] div_read_source_q;
  logic [DivReads-1:0][MaxLines-1:0] div_line_q;

  always_comb begin
    div_source = '0;
    case (step_q)
      StepFoot: div_source[DivFoot] = 1'b1;
      StepRangeA: div_source[DivRangeA] = 1'b1;
      StepRangeB: div_source[DivRangeB] = 1'b1;
      StepDistA: div_source[DivDistA] = 1'b1;
      StepDistB: div_source[DivDistB] = 1'b1;
      StepSlope: div_source[DivSlope] = 1'b1;
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      div_read_valid_q <= 1'b0;
    end else begin
      div_read_valid_q <= issue && unit == UnitDiv;
    end
  end

  (* keep *)
  always_ff @(posedge clk_i) begin
    div_read_tag_q <= issue_tag;
    div_read_source_q <= div_source;
    div_line_q <= {DivReads{line_hot}};
  end

  // line values of the operands
  logic signed [PrepProjW-1:0] dot_uw_line;
  logic signed [PrepNormW-1:0] norm_u_line;
  logic signed [PrepAreaW-1:0] area_a_line;
  logic signed [PrepAreaW-1:0] area_b_line;
  logic signed [EndCrossW-1:0] cross_a_line;
  logic signed [EndCrossW-1:0] cross_b_line;
  logic signed [ PrepNumW-1:0] lambda_a_line;
  logic signed [ PrepNumW-1:0] lambda_b_line;
  logic signed [ NormTopBit:0] rise_line;
  logic signed [ NormTopBit:0] run_line;

  always_comb begin
    dot_uw_line = '0;
    norm_u_line = '0;
    area_a_line = '0;
    area_b_line = '0;
    cross_a_line = '0;
    cross_b_line = '0;
    lambda_a_line = '0;
    lambda_b_line = '0;
    rise_line = '0;
    run_line = '0;
    for (int l = 0; l < MaxLines; l++) begin
      dot_uw_line |= dot_uw_q[l] & {PrepProjW{div_line_q[DivReadDotUW][l]}};
      norm_u_line |= norm_u_q[l] & {PrepNormW{div_line_q[DivReadNormU][l]}};
      area_a_line |= area_a_q[l] & {PrepAreaW{div_line_q[DivReadAreaA][l]}};
      area_b_line |= area_b_q[l] & {PrepAreaW{div_line_q[DivReadAreaB][l]}};
      cross_a_line |= cross_a_q[l] & {EndCrossW{div_line_q[DivReadCrossA][l]}};
      cross_b_line |= cross_b_q[l] & {EndCrossW{div_line_q[DivReadCrossB][l]}};
      lambda_a_line |= lambda_a_q[l] & {PrepNumW{div_line_q[DivReadLambdaA][l]}};
      lambda_b_line |= lambda_b_q[l] & {PrepNumW{div_line_q[DivReadLambdaB][l]}};
      rise_line |= rise_q[l] & {(NormTopBit + 1) {div_line_q[DivReadRise][l]}};
      run_line |= run_q[l] & {(NormTopBit + 1) {div_line_q[DivReadRun][l]}};
    end
  end

  // operand stage, the line values registered after their select, with the
  // magnitudes of the end cross products
  logic div_valid_q;
  prep_tag_t div_issue_tag_q;
  logic [1:0][DivSources-1:0] div_source_q;
  logic signed [PrepProjW-1:0] dot_uw_line_q;
  logic signed [PrepNormW-1:0] norm_u_line_q;
  logic signed [PrepAreaW-1:0] area_a_line_q;
  logic signed [PrepAreaW-1:0] area_b_line_q;
  logic signed [EndCrossW-1:0] cross_a_line_q;
  logic signed [EndCrossW-1:0] cross_b_line_q;
  logic signed [EndCrossW-1:0] cross_a_abs_q;
  logic signed [EndCrossW-1:0] cross_b_abs_q;
  logic signed [PrepNumW-1:0] lambda_a_line_q;
  logic signed [PrepNumW-1:0] lambda_b_line_q;
  logic signed [NormTopBit:0] rise_line_q;
  logic signed [NormTopBit:0] run_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      div_valid_q <= 1'b0;
    end else begin
      div_valid_q <= div_read_valid_q;
    end
  end

  (* keep *)
  always_ff @(posedge clk_i) begin
    div_source_q <= {2{div_read_source_q}};
  end

  always_ff @(posedge clk_i) begin
    div_issue_tag_q <= div_read_tag_q;
    dot_uw_line_q <= dot_uw_line;
    norm_u_line_q <= norm_u_line;
    area_a_line_q <= area_a_line;
    area_b_line_q <= area_b_line;
    cross_a_line_q <= cross_a_line;
    cross_b_line_q <= cross_b_line;
    cross_a_abs_q <= cross_a_line[EndCrossW-1] ? -cross_a_line : cross_a_line;
    cross_b_abs_q <= cross_b_line[EndCrossW-1] ? -cross_b_line : cross_b_line;
    lambda_a_line_q <= lambda_a_line;
    lambda_b_line_q <= lambda_b_line;
    rise_line_q <= rise_line;
    run_line_q <= run_line;
  end

  always_comb begin
    div_num = '0;
    div_num |= {DivNumW{div_source_q[0][DivFoot]}} & DivNumW'(dot_uw_line_q);
    div_num |= {DivNumW{div_source_q[0][DivRangeA]}}
             & ((DivNumW'(area_a_line_q) <<< RatioShift) + DivNumW'(cross_a_line_q >>> 1));
    div_num |= {DivNumW{div_source_q[0][DivRangeB]}}
             & ((DivNumW'(area_b_line_q) <<< RatioShift) + DivNumW'(cross_b_line_q >>> 1));
    div_num |= {DivNumW{div_source_q[0][DivDistA]}}
             & ((DivNumW'(lambda_a_line_q) <<< LambdaShift) + DivNumW'(cross_a_abs_q >>> 1));
    div_num |= {DivNumW{div_source_q[0][DivDistB]}}
             & ((DivNumW'(lambda_b_line_q) <<< LambdaShift) + DivNumW'(cross_b_abs_q >>> 1));
    div_num |= {DivNumW{div_source_q[0][DivSlope]}}
             & ((DivNumW'(rise_line_q) <<< LinFrac) + DivNumW'(run_line_q >>> 1));
  end

  always_comb begin
    div_den = '0;
    div_den |= {DivDenW{div_source_q[1][DivFoot]}} & DivDenW'(norm_u_line_q);
    div_den |= {DivDenW{div_source_q[1][DivRangeA]}} & DivDenW'(cross_a_line_q);
    div_den |= {DivDenW{div_source_q[1][DivRangeB]}} & DivDenW'(cross_b_line_q);
    div_den |= {DivDenW{div_source_q[1][DivDistA]}} & DivDenW'(cross_a_abs_q);
    div_den |= {DivDenW{div_source_q[1][DivDistB]}} & DivDenW'(cross_b_abs_q);
    div_den |= {DivDenW{div_source_q[1][DivSlope]}} & DivDenW'(run_line_q);
  end

  assign div_ceil = div_source_q[1][DivFoot];

  rkb_delay_sdiv #(
      .NumW(DivNumW),
      .DenW(DivDenW),
      .QuoW(DivQuoW),
      .TagW($bits(prep_tag_t))
  ) u_div (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (div_valid_q),
      .num_i      (div_num),
      .den_i      (div_den),
      .ceil_i     (div_ceil),
      .tag_i      (div_issue_tag_q),
      .valid_o    (div_done),
      .quo_o      (div_quo),
      .saturated_o(div_saturated),
      .tag_o      (div_tag)
  );

  function automatic logic signed [SigmaW-1:0] sat_sigma(logic signed [QuoW-1:0] value);
    if (value > QuoW'((2 ** (SigmaW - 1)) - 1)) return SigmaW'((2 ** (SigmaW - 1)) - 1);
    if (value < -QuoW'((2 ** (SigmaW - 1)) - 1)) return SigmaW'(-((2 ** (SigmaW - 1)) - 1));
    return SigmaW'(value);
  endfunction

  always_ff @(posedge clk_i) begin
    if (div_done) begin
      case (div_tag.step)
        StepFoot: foot_q[div_tag.index[LineW-1:0]] <= div_quo;
        StepRangeA: range_a_q[div_tag.index[LineW-1:0]] <= div_quo;
        StepRangeB: range_b_q[div_tag.index[LineW-1:0]] <= div_quo;
        StepDistA: dist_a_q[div_tag.index[LineW-1:0]] <= div_quo;
        StepDistB: dist_b_q[div_tag.index[LineW-1:0]] <= div_quo;
        StepSlope: slope_q[div_tag.index[LineW-1:0]] <= sat_sigma(div_quo);
        default: ;
      endcase
    end
  end

  // lengths of the aperture ends from the focus
  logic [EndLengthW-1:0] root;
  logic [0:0] root_tag;
  logic root_valid_q;
  logic root_odd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      root_valid_q <= 1'b0;
    end else begin
      root_valid_q <= issue && unit == UnitRoot;
    end
  end

  always_ff @(posedge clk_i) begin
    root_odd_q <= index_q[0];
  end

  rkb_sqrt_pipe #(
      .InW (EndSquareW),
      .TagW(1)
  ) u_root (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (root_valid_q),
      .radicand_i(end_square_q[root_odd_q]),
      .tag_i     (root_odd_q),
      .valid_o   (root_done),
      .root_o    (root),
      .tag_o     (root_tag)
  );

  always_ff @(posedge clk_i) begin
    if (root_done) begin
      end_length_q[root_tag] <= root;
    end
  end

  // focal zone and final parameters, one line per cycle
  logic [AluStages-1:0] alu_valid_q;
  step_e alu_step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alu_valid_q <= '0;
    end else begin
      alu_valid_q <= {alu_valid_q[AluStages-2:0], issue && unit == UnitAlu};
    end
  end

  always_ff @(posedge clk_i) begin
    alu_step_q <= step_q;
  end

  assign alu_done = alu_valid_q[AluStages-1];

  // zone operands, read a cycle after the issue as the sides are
  localparam int unsigned ZoneReads = 4;

  logic zone_valid_q;
  logic [LineW-1:0] zone_line_q;
  logic [ZoneReads-1:0][MaxLines-1:0] zone_read_q;
  logic signed [QuoW-1:0] zone_dist_a;
  logic signed [QuoW-1:0] zone_dist_b;
  logic signed [QuoW-1:0] zone_range_a;
  logic signed [QuoW-1:0] zone_range_b;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zone_valid_q <= 1'b0;
    end else begin
      zone_valid_q <= issue && step_q == StepZone;
    end
  end

  (* keep *)
  always_ff @(posedge clk_i) begin
    zone_line_q <= line;
    zone_read_q <= {ZoneReads{line_hot}};
  end

  always_comb begin
    zone_dist_a  = '0;
    zone_dist_b  = '0;
    zone_range_a = '0;
    zone_range_b = '0;
    for (int l = 0; l < MaxLines; l++) begin
      zone_dist_a |= dist_a_q[l] & {QuoW{zone_read_q[0][l]}};
      zone_dist_b |= dist_b_q[l] & {QuoW{zone_read_q[1][l]}};
      zone_range_a |= range_a_q[l] & {QuoW{zone_read_q[2][l]}};
      zone_range_b |= range_b_q[l] & {QuoW{zone_read_q[3][l]}};
    end
  end

  rkb_delay_zone u_zone (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .valid_i       (zone_valid_q),
      .line_i        (zone_line_q),
      .dist_a_i      (zone_dist_a),
      .dist_b_i      (zone_dist_b),
      .range_a_i     (zone_range_a),
      .range_b_i     (zone_range_b),
      .beyond_a_i    (beyond_a),
      .beyond_b_i    (beyond_b),
      .crossing_i    (crossing),
      .reference_i   (reference),
      .range0_i      (range0_q),
      .zone_lo_o     (zone_lo_q),
      .zone_hi_o     (zone_hi_q),
      .zone_o        (zone_q),
      .anchor_range_o(anchor_range_q),
      .anchor_value_o(anchor_value_q),
      .run_o         (run_q),
      .rise_o        (rise_q)
  );

  // final parameters
  localparam int unsigned FinalReads = 12;

  logic final_issue;
  logic [ParamGroups-1:0][MaxLines-1:0] final_write_q;
  logic [FinalReads-1:0][MaxLines-1:0] final_read_q;

  assign final_issue = issue && unit == UnitAlu && step_q == StepFinal;

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      final_write_q <= '0;
    end else begin
      final_write_q <= {ParamGroups{final_issue ? line_hot : '0}};
    end
  end

  (* keep *)
  always_ff @(posedge clk_i) begin
    final_read_q <= {FinalReads{line_hot}};
  end

  logic signed [PointW-1:0] final_point_x;
  logic signed [PointW-1:0] final_point_z;
  logic signed [DirW-1:0] final_dir_x;
  logic signed [DirW-1:0] final_dir_z;
  logic signed [QuoW-1:0] final_foot;
  logic final_zone;
  logic signed [JhW-1:0] final_zone_lo;
  logic signed [JhW-1:0] final_zone_hi;
  logic signed [LinW-1:0] final_lin;
  logic signed [SigmaW-1:0] final_slope;
  logic signed [PlaneW-1:0] final_plane;
  logic signed [SlopeW-1:0] final_plane_slope;

  always_comb begin
    final_point_x = '0;
    final_point_z = '0;
    final_dir_x = '0;
    final_dir_z = '0;
    final_foot = '0;
    final_zone = 1'b0;
    final_zone_lo = '0;
    final_zone_hi = '0;
    final_lin = '0;
    final_slope = '0;
    final_plane = '0;
    final_plane_slope = '0;
    for (int l = 0; l < MaxLines; l++) begin
      final_point_x |= point_x_q[l] & {PointW{final_read_q[0][l]}};
      final_point_z |= point_z_q[l] & {PointW{final_read_q[1][l]}};
      final_dir_x |= dir_x_q[l] & {DirW{final_read_q[2][l]}};
      final_dir_z |= dir_z_q[l] & {DirW{final_read_q[3][l]}};
      final_foot |= foot_q[l] & {QuoW{final_read_q[4][l]}};
      final_zone |= zone_q[l] & final_read_q[5][l];
      final_zone_lo |= zone_lo_q[l] & {JhW{final_read_q[6][l]}};
      final_zone_hi |= zone_hi_q[l] & {JhW{final_read_q[7][l]}};
      final_lin |= lin_q[l] & {LinW{final_read_q[8][l]}};
      final_slope |= slope_q[l] & {SigmaW{final_read_q[9][l]}};
      final_plane |= plane_q[l] & {PlaneW{final_read_q[10][l]}};
      final_plane_slope |= plane_slope_q[l] & {SlopeW{final_read_q[11][l]}};
    end
  end

  // The line values and their write selects are registered once more, so that
  // the line select is a cycle ahead of the adds and limits of the shadow set.
  logic param_valid_q;
  logic [ParamGroups-1:0][MaxLines-1:0] param_write_q;
  logic signed [PointW-1:0] final_point_x_q;
  logic signed [PointW-1:0] final_point_z_q;
  logic signed [DirW-1:0] final_dir_x_q;
  logic signed [DirW-1:0] final_dir_z_q;
  logic signed [QuoW-1:0] final_foot_q;
  logic final_zone_q;
  logic signed [JhW-1:0] final_zone_lo_q;
  logic signed [JhW-1:0] final_zone_hi_q;
  logic signed [LinW-1:0] final_lin_q;
  logic signed [SigmaW-1:0] final_slope_q;
  logic signed [PlaneW-1:0] final_plane_q;
  logic signed [SlopeW-1:0] final_plane_slope_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      param_valid_q <= 1'b0;
    end else begin
      param_valid_q <= alu_valid_q[0] && alu_step_q == StepFinal;
    end
  end

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      param_write_q <= '0;
    end else begin
      param_write_q <= final_write_q;
    end
  end

  always_ff @(posedge clk_i) begin
    final_point_x_q <= final_point_x;
    final_point_z_q <= final_point_z;
    final_dir_x_q <= final_dir_x;
    final_dir_z_q <= final_dir_z;
    final_foot_q <= final_foot;
    final_zone_q <= final_zone;
    final_zone_lo_q <= final_zone_lo;
    final_zone_hi_q <= final_zone_hi;
    final_lin_q <= final_lin;
    final_slope_q <= final_slope;
    final_plane_q <= final_plane;
    final_plane_slope_q <= final_plane_slope;
  end

  rkb_delay_params u_params (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (param_valid_q),
      .write_i      (param_write_q),
      .mode_i       (entry_q.ctrl.mode),
      .point_x_i    (final_point_x_q),
      .point_z_i    (final_point_z_q),
      .dir_x_i      (final_dir_x_q),
      .dir_z_i      (final_dir_z_q),
      .foot_i       (final_foot_q),
      .zone_i       (final_zone_q),
      .zone_lo_i    (final_zone_lo_q),
      .zone_hi_i    (final_zone_hi_q),
      .lin_i        (final_lin_q),
      .slope_i      (final_slope_q),
      .plane_i      (final_plane_q),
      .plane_slope_i(final_plane_slope_q),
      .done_i       (step_q == StepDone),
      .entry_i      (entry_q),
      .focus_x_i    (focus_x_q),
      .focus_z_i    (focus_z_q),
      .range0_i     (range0_q),
      .reference_i  (reference),
      .lens_i       (lens2_q),
      .fire_i       (fire_i),
      .event_o      (event_o),
      .line_geo_o   (line_geo_o),
      .line_tx_o    (line_tx_o)
  );

  `RKB_ASSERT(PrepFireWhenDone, fire_i |-> prep_done_o)
  `RKB_ASSERT_KNOWN(PrepDoneKnown, prep_done_o)

endmodule
