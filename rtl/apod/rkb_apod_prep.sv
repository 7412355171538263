`include "rkb_assert.svh"

module rkb_apod_prep
  import rkb_pkg::*;
  import rkb_apod_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic        [    ScaleW-1:0] sound_scale_i,
    input logic signed [          31:0] end0_x_i,
    input logic signed [          31:0] end0_z_i,
    input logic signed [          31:0] end1_x_i,
    input logic signed [          31:0] end1_z_i,
    input window_t     [NumWindows-1:0] windows_i,

    input  event_entry_t entry_i,
    input  logic         prepare_i,
    output logic         prep_done_o,

    output event_params_t params_o,
    output dir_vec_t      cos_o,
    output dir_vec_t      sin_o,
    output offset_vec_t   offset_lo_o,
    output offset_vec_t   offset_hi_o,
    output cum_table_t    cum_o
);

  localparam int unsigned PieceW = 17;
  localparam int unsigned ProductW = 2 * PieceW;
  localparam int unsigned AccW = 64;
  localparam int unsigned AccHalfW = AccW / 2;
  localparam int unsigned WordW = 32;
  localparam int unsigned HalfW = 16;
  localparam int unsigned NumConv = 10;
  localparam int unsigned ConvIdxW = $clog2(NumConv);
  localparam int unsigned ConvShift = 18;
  localparam int unsigned RotShift = 15;
  localparam int unsigned ConvPieces = 4;
  localparam int unsigned RotPieces = 8;
  localparam int unsigned OffsetPieces = 16;
  localparam int unsigned PieceIdxW = $clog2(OffsetPieces);
  localparam int unsigned TapW = $clog2(WindowTaps);

  typedef enum logic [2:0] {
    StIdle,
    StConvert,
    StRotate,
    StRotateWait,
    StOffsetSetup,
    StOffset,
    StDrain,
    StDone
  } state_e;

  typedef enum logic [2:0] {
    DestConv,
    DestCos,
    DestSin,
    DestOffset0,
    DestOffset1
  } dest_e;

  // conversion word order
  typedef enum logic [ConvIdxW-1:0] {
    ConvOriginX,
    ConvOriginZ,
    ConvStepX,
    ConvStepZ,
    ConvStartRange,
    ConvSurfaceRange,
    ConvEnd0X,
    ConvEnd0Z,
    ConvEnd1X,
    ConvEnd1Z
  } conv_e;

  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic negate;
    logic [1:0] shift;
    dest_e dest;
    logic [LineW-1:0] index;
  } mac_ctrl_t;

  state_e state_q;
  logic [LineW-1:0] line_q;
  logic [PieceIdxW-1:0] piece_q;
  logic [ConvIdxW-1:0] conv_q;

  // latched event fields
  event_entry_t entry;
  logic signed [WordW-1:0] origin_x_q;
  logic signed [WordW-1:0] origin_z_q;
  logic signed [HalfW-1:0] origin_step_x_q;
  logic signed [HalfW-1:0] origin_step_z_q;
  logic [WordW-1:0] start_range_q;
  logic [WordW-1:0] surface_range_q;
  logic signed [HalfW-1:0] step_cos_q;
  logic signed [HalfW-1:0] step_sin_q;
  logic [1:0] window_q;
  logic [LineCountW-1:0] lines_q;
  logic dec4_q;
  logic ch128_q;
  logic rtb_q;
  logic [DepthCountW-1:0] depth_count_q;
  logic [FnumW-1:0] fnum_norm_q;
  logic [FnumShiftW-1:0] fnum_shift_q;
  logic [CutW-1:0] cut_squared_q;

  // results
  logic signed [GeoW-1:0] conv_result_q[NumConv];
  dir_vec_t cos_q;
  dir_vec_t sin_q;
  offset_vec_t offset_lo_q;
  offset_vec_t offset_hi_q;
  offset_t offset_first_q;

  // per-line offset operands
  logic signed [PosW-1:0] line_x_q;
  logic signed [PosW-1:0] line_z_q;
  logic signed [DiffW-1:0] end0_dx_q;
  logic signed [DiffW-1:0] end0_dz_q;
  logic signed [DiffW-1:0] end1_dx_q;
  logic signed [DiffW-1:0] end1_dz_q;

  // window sums
  logic [TapW:0] cum_tap_q;
  cum_t cum_acc_q;
  cum_table_t cum_q;
  logic prep_done_q;

  // multiply-accumulate pipeline
  logic issue;
  logic signed [WordW-1:0] operand_a;
  logic signed [WordW-1:0] operand_b;
  logic a_high;
  logic b_high;
  logic b_narrow;
  mac_ctrl_t ctrl;
  logic signed [PieceW-1:0] piece_a;
  logic signed [PieceW-1:0] piece_b;
  logic signed [PieceW-1:0] issue_a_q;
  logic signed [PieceW-1:0] issue_b_q;
  mac_ctrl_t issue_q;
  logic signed [ProductW-1:0] product_q;
  mac_ctrl_t product_ctrl_q;
  logic signed [ProductW:0] signed_product;
  logic signed [AccW-1:0] addend_q;
  mac_ctrl_t addend_ctrl_q;
  logic [AccHalfW-1:0] bias;
  logic acc_valid_q;
  logic acc_first_q;
  logic acc_last_q;
  dest_e acc_dest_q;
  logic [LineW-1:0] acc_index_q;
  logic [AccHalfW-1:0] acc_low_q;
  logic acc_carry_q;
  logic [AccHalfW-1:0] addend_high_q;
  logic high_valid_q;
  logic high_last_q;
  dest_e high_dest_q;
  logic [LineW-1:0] high_index_q;
  logic [AccHalfW-1:0] acc_high_q;
  logic [AccHalfW-1:0] low_copy_q;
  logic signed [AccW-1:0] acc_value;
  logic busy;

  assign entry = entry_i;

  // transmit and record fields of the entry
  logic unused_entry;
  assign unused_entry = ^{entry.reserved15, entry.line_step, entry.line_base, entry.angle,
                          entry.reserved14, entry.reserved13, entry.aperture_last,
                          entry.reserved13b, entry.aperture_first, entry.tx_ref, entry.steer_sin,
                          entry.steer_cos, entry.tx_z, entry.tx_x, entry.reserved1,
                          entry.first_sample, entry.ctrl.reserved30, entry.ctrl.ensemble,
                          entry.ctrl.cascade_ref, entry.ctrl.shift, entry.ctrl.pattern,
                          entry.ctrl.repeat_count, entry.ctrl.compound, entry.ctrl.mode};

  // operand selection per piece
  always_comb begin
    operand_a = '0;
    operand_b = '0;
    a_high = 1'b0;
    b_high = 1'b0;
    b_narrow = 1'b0;
    ctrl = '0;
    issue = 1'b0;
    unique case (state_q)
      StConvert: begin
        issue = 1'b1;
        unique case (conv_e'(conv_q))
          ConvOriginX: operand_a = origin_x_q;
          ConvOriginZ: operand_a = origin_z_q;
          ConvStepX: operand_a = WordW'(origin_step_x_q);
          ConvStepZ: operand_a = WordW'(origin_step_z_q);
          ConvStartRange: operand_a = start_range_q;
          ConvSurfaceRange: operand_a = surface_range_q;
          ConvEnd0X: operand_a = end0_x_i;
          ConvEnd0Z: operand_a = end0_z_i;
          ConvEnd1X: operand_a = end1_x_i;
          default: operand_a = end1_z_i;
        endcase
        operand_b = WordW'(sound_scale_i);
        a_high = piece_q[1];
        b_high = piece_q[0];
        ctrl.first = piece_q[1:0] == 2'd0;
        ctrl.last = piece_q[1:0] == 2'd3;
        ctrl.dest = DestConv;
        ctrl.index = LineW'(conv_q);
      end
      StRotate: begin
        issue = 1'b1;
        b_narrow = 1'b1;
        a_high = piece_q[0];
        ctrl.first = piece_q[1:0] == 2'd0;
        ctrl.last = piece_q[1:0] == 2'd3;
        ctrl.index = line_q;
        if (!piece_q[2]) begin
          // cos(phi + dphi) = cos cos_d - sin sin_d
          operand_a   = piece_q[1] ? sin_q[line_q-1] : cos_q[line_q-1];
          operand_b   = piece_q[1] ? WordW'(step_sin_q) : WordW'(step_cos_q);
          ctrl.negate = piece_q[1];
          ctrl.dest   = DestCos;
        end else begin
          // sin(phi + dphi) = sin cos_d + cos sin_d
          operand_a = piece_q[1] ? cos_q[line_q-1] : sin_q[line_q-1];
          operand_b = piece_q[1] ? WordW'(step_sin_q) : WordW'(step_cos_q);
          ctrl.dest = DestSin;
        end
      end
      StOffset: begin
        issue = 1'b1;
        a_high = piece_q[1];
        b_high = piece_q[0];
        ctrl.first = piece_q[2:0] == 3'd0;
        ctrl.last = piece_q[2:0] == 3'd7;
        ctrl.index = line_q;
        // q = dx cos - dz sin for each probe end
        if (!piece_q[2]) begin
          operand_a = piece_q[3] ? WordW'(end1_dx_q) : WordW'(end0_dx_q);
          operand_b = cos_q[line_q];
        end else begin
          operand_a   = piece_q[3] ? WordW'(end1_dz_q) : WordW'(end0_dz_q);
          operand_b   = sin_q[line_q];
          ctrl.negate = 1'b1;
        end
        ctrl.dest = piece_q[3] ? DestOffset1 : DestOffset0;
      end
      default: ;
    endcase
    ctrl.valid = issue;
    ctrl.shift = {1'b0, a_high} + {1'b0, b_high};
  end

  // high halves are signed, low halves unsigned
  assign piece_a = a_high ? PieceW'($signed(
      operand_a[WordW-1:HalfW]
  )) : $signed(
      {1'b0, operand_a[HalfW-1:0]}
  );
  assign piece_b = b_narrow ? PieceW'($signed(
      operand_b[HalfW-1:0]
  )) : b_high ? PieceW'($signed(
      operand_b[WordW-1:HalfW]
  )) : $signed(
      {1'b0, operand_b[HalfW-1:0]}
  );

  // sequencer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      line_q  <= '0;
      piece_q <= '0;
      conv_q  <= '0;
    end else if (prepare_i) begin
      state_q <= StConvert;
      line_q  <= '0;
      piece_q <= '0;
      conv_q  <= '0;
    end else begin
      unique case (state_q)
        StConvert: begin
          piece_q <= piece_q + 1'b1;
          if (piece_q == PieceIdxW'(ConvPieces - 1)) begin
            piece_q <= '0;
            conv_q  <= conv_q + 1'b1;
            if (conv_q == ConvIdxW'(NumConv - 1)) begin
              state_q <= StRotate;
              line_q  <= LineW'(1);
            end
          end
        end
        StRotate: begin
          piece_q <= piece_q + 1'b1;
          if (piece_q == PieceIdxW'(RotPieces - 1)) begin
            piece_q <= '0;
            state_q <= StRotateWait;
          end
        end
        StRotateWait: begin
          if (!busy) begin
            if (line_q == LineW'(MaxLines - 1)) begin
              line_q  <= '0;
              state_q <= StOffsetSetup;
            end else begin
              line_q  <= line_q + 1'b1;
              state_q <= StRotate;
            end
          end
        end
        StOffsetSetup: begin
          state_q <= StOffset;
        end
        StOffset: begin
          piece_q <= piece_q + 1'b1;
          if (piece_q == PieceIdxW'(OffsetPieces - 1)) begin
            piece_q <= '0;
            line_q  <= line_q + 1'b1;
            state_q <= (line_q == LineW'(MaxLines - 1)) ? StDrain : StOffsetSetup;
          end
        end
        StDrain: begin
          if (!busy) begin
            state_q <= StDone;
          end
        end
        default: ;
      endcase
    end
  end

  // event fields
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      origin_x_q <= '0;
      origin_z_q <= '0;
      origin_step_x_q <= '0;
      origin_step_z_q <= '0;
      start_range_q <= '0;
      surface_range_q <= '0;
      step_cos_q <= '0;
      step_sin_q <= '0;
      window_q <= '0;
      lines_q <= '0;
      dec4_q <= 1'b0;
      ch128_q <= 1'b0;
      rtb_q <= 1'b0;
      depth_count_q <= '0;
      fnum_norm_q <= '0;
      fnum_shift_q <= '0;
      cut_squared_q <= '0;
    end else if (prepare_i) begin
      origin_x_q <= entry.origin_x;
      origin_z_q <= entry.origin_z;
      origin_step_x_q <= entry.origin_step_x;
      origin_step_z_q <= entry.origin_step_z;
      // ranges of 2^31 and above saturate the conversion anyway
      start_range_q <= entry.start_range[WordW-1] ? {1'b0, {(WordW - 1) {1'b1}}}
                                                  : entry.start_range;
      surface_range_q <= entry.surface_range[WordW-1] ? {1'b0, {(WordW - 1) {1'b1}}}
                                                      : entry.surface_range;
      step_cos_q <= entry.dir_step_cos;
      step_sin_q <= entry.dir_step_sin;
      window_q <= entry.ctrl.window;
      lines_q <= entry.ctrl.lines;
      dec4_q <= entry.ctrl.dec4;
      ch128_q <= entry.ctrl.ch128;
      rtb_q <= entry.ctrl.rtb;
      depth_count_q <= entry.depth_count;
      fnum_norm_q <= entry.fnum;
      fnum_shift_q <= '0;
      for (int b = 0; b < FnumW; b++) begin
        if (entry.fnum[b]) begin
          fnum_norm_q  <= entry.fnum << (FnumW - 1 - b);
          fnum_shift_q <= FnumShiftW'(FnumW - 1 - b);
        end
      end
      cut_squared_q <= entry.cos_cutoff * entry.cos_cutoff;
    end
  end

  // multiply-accumulate stages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q <= '0;
      product_ctrl_q <= '0;
      addend_ctrl_q <= '0;
      acc_valid_q <= 1'b0;
      acc_first_q <= 1'b0;
      acc_last_q <= 1'b0;
      acc_dest_q <= DestConv;
      acc_index_q <= '0;
      high_valid_q <= 1'b0;
      high_last_q <= 1'b0;
      high_dest_q <= DestConv;
      high_index_q <= '0;
    end else begin
      issue_q <= ctrl;
      product_ctrl_q <= issue_q;
      addend_ctrl_q <= product_ctrl_q;
      acc_valid_q <= addend_ctrl_q.valid;
      acc_first_q <= addend_ctrl_q.first;
      acc_last_q <= addend_ctrl_q.last;
      acc_dest_q <= addend_ctrl_q.dest;
      acc_index_q <= addend_ctrl_q.index;
      high_valid_q <= acc_valid_q;
      high_last_q <= acc_last_q;
      high_dest_q <= acc_dest_q;
      high_index_q <= acc_index_q;
    end
  end

  always_comb begin
    unique case (addend_ctrl_q.dest)
      DestConv: bias = AccHalfW'(1) << (ConvShift - 1);
      DestCos, DestSin: bias = AccHalfW'(1) << (RotShift - 1);
      default: bias = '0;
    endcase
  end

  // negate ahead of the accumulator so that stage holds a single carry chain
  assign signed_product = product_ctrl_q.negate ? -(ProductW + 1)'(product_q)
                                                : (ProductW + 1)'(product_q);

  always_ff @(posedge clk_i) begin
    issue_a_q <= piece_a;
    issue_b_q <= piece_b;
    product_q <= issue_a_q * issue_b_q;
    addend_q  <= AccW'(signed_product) <<< (HalfW * product_ctrl_q.shift);
  end

  // The accumulator is split into halves, and the carry of the low half is
  // added to the high half one cycle later, to keep each add at 32 bits.
  always_ff @(posedge clk_i) begin
    if (addend_ctrl_q.valid) begin
      {acc_carry_q, acc_low_q} <= {1'b0, addend_ctrl_q.first ? bias : acc_low_q}
                                + {1'b0, addend_q[AccHalfW-1:0]};
      addend_high_q <= addend_q[AccW-1:AccHalfW];
    end
    if (acc_valid_q) begin
      acc_high_q <= (acc_first_q ? '0 : acc_high_q) + addend_high_q + AccHalfW'(acc_carry_q);
      low_copy_q <= acc_low_q;
    end
  end

  assign acc_value = $signed({acc_high_q, low_copy_q});

  // shift and sign are applied before the accumulator stage
  logic unused_ctrl;
  assign unused_ctrl = ^{addend_ctrl_q.shift, addend_ctrl_q.negate};

  // result write with rounding shift and saturation
  function automatic logic signed [AccW-1:0] clamp(logic signed [AccW-1:0] value,
                                                   int unsigned width);
    logic signed [AccW-1:0] limit;
    limit = (AccW'(1) <<< (width - 1)) - 1;
    if (value > limit) return limit;
    if (value < -limit - 1) return -limit - 1;
    return value;
  endfunction

  // rounded and saturated group results
  logic result_valid_q;
  dest_e result_dest_q;
  logic [LineW-1:0] result_index_q;
  logic signed [GeoW-1:0] result_geo_q;
  dir_t result_dir_q;
  offset_t result_offset_q;
  offset_t result_low_q;
  offset_t result_high_q;
  offset_t offset_value;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
      result_dest_q  <= DestConv;
      result_index_q <= '0;
    end else begin
      result_valid_q <= high_valid_q && high_last_q;
      result_dest_q  <= high_dest_q;
      result_index_q <= high_index_q;
    end
  end

  assign offset_value = OffsetW'(clamp(acc_value >>> OffsetDrop, OffsetW));

  // the two probe ends of a line are stored as lower and upper offset
  always_ff @(posedge clk_i) begin
    result_geo_q <= GeoW'(clamp(acc_value >>> ConvShift, GeoW));
    result_dir_q <= DirW'(clamp(acc_value >>> RotShift, DirW));
    result_offset_q <= offset_value;
    result_low_q <= (offset_value < offset_first_q) ? offset_value : offset_first_q;
    result_high_q <= (offset_value < offset_first_q) ? offset_first_q : offset_value;
  end

  assign busy = issue_q.valid || product_ctrl_q.valid || addend_ctrl_q.valid || acc_valid_q
      || high_valid_q || result_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < NumConv; i++) begin
        conv_result_q[i] <= '0;
      end
      cos_q <= '0;
      sin_q <= '0;
      offset_lo_q <= '0;
      offset_hi_q <= '0;
      offset_first_q <= '0;
    end else if (prepare_i) begin
      cos_q[0] <= DirW'(entry.dir_cos) <<< (DirFrac - 15);
      sin_q[0] <= DirW'(entry.dir_sin) <<< (DirFrac - 15);
    end else if (result_valid_q) begin
      unique case (result_dest_q)
        DestConv: conv_result_q[result_index_q] <= result_geo_q;
        DestCos: cos_q[result_index_q] <= result_dir_q;
        DestSin: sin_q[result_index_q] <= result_dir_q;
        DestOffset0: offset_first_q <= result_offset_q;
        default: begin
          offset_lo_q[result_index_q] <= result_low_q;
          offset_hi_q[result_index_q] <= result_high_q;
        end
      endcase
    end
  end

  // probe ends relative to each line origin
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_x_q  <= '0;
      line_z_q  <= '0;
      end0_dx_q <= '0;
      end0_dz_q <= '0;
      end1_dx_q <= '0;
      end1_dz_q <= '0;
    end else if (state_q == StRotateWait) begin
      line_x_q <= PosW'(conv_result_q[ConvOriginX]);
      line_z_q <= PosW'(conv_result_q[ConvOriginZ]);
    end else if (state_q == StOffsetSetup) begin
      end0_dx_q <= DiffW'(conv_result_q[ConvEnd0X]) - DiffW'(line_x_q);
      end0_dz_q <= DiffW'(conv_result_q[ConvEnd0Z]) - DiffW'(line_z_q);
      end1_dx_q <= DiffW'(conv_result_q[ConvEnd1X]) - DiffW'(line_x_q);
      end1_dz_q <= DiffW'(conv_result_q[ConvEnd1Z]) - DiffW'(line_z_q);
      line_x_q  <= line_x_q + PosW'(conv_result_q[ConvStepX]);
      line_z_q  <= line_z_q + PosW'(conv_result_q[ConvStepZ]);
    end
  end

  // cumulative window sums
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cum_tap_q <= '0;
      cum_acc_q <= '0;
      cum_q <= '0;
    end else if (prepare_i) begin
      cum_tap_q <= '0;
      cum_acc_q <= '0;
    end else if (!cum_tap_q[TapW]) begin
      cum_q[cum_tap_q[TapW-1:0]] <= cum_acc_q + CumW'(windows_i[window_q][cum_tap_q[TapW-1:0]]);
      cum_acc_q <= cum_acc_q + CumW'(windows_i[window_q][cum_tap_q[TapW-1:0]]);
      cum_tap_q <= cum_tap_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prep_done_q <= 1'b0;
    end else if (prepare_i) begin
      prep_done_q <= 1'b0;
    end else if (state_q == StDone && cum_tap_q[TapW]) begin
      prep_done_q <= 1'b1;
    end
  end

  // outputs
  always_comb begin
    params_o.lines = lines_q;
    params_o.dec4 = dec4_q;
    params_o.ch128 = ch128_q;
    params_o.rtb = rtb_q;
    params_o.window = window_q;
    params_o.depth_count = depth_count_q;
    params_o.fnum_norm = fnum_norm_q;
    params_o.fnum_shift = fnum_shift_q;
    params_o.cut_squared = cut_squared_q;
    params_o.start_range = conv_result_q[ConvStartRange];
    params_o.surface_range = conv_result_q[ConvSurfaceRange];
    params_o.origin_x = conv_result_q[ConvOriginX];
    params_o.origin_z = conv_result_q[ConvOriginZ];
    params_o.step_x = conv_result_q[ConvStepX];
    params_o.step_z = conv_result_q[ConvStepZ];
  end

  assign prep_done_o = prep_done_q;
  assign cos_o = cos_q;
  assign sin_o = sin_q;
  assign offset_lo_o = offset_lo_q;
  assign offset_hi_o = offset_hi_q;
  assign cum_o = cum_q;

  `RKB_ASSERT(done_is_quiet, prep_done_q |-> !busy)
  `RKB_ASSERT_KNOWN(done_known, prep_done_q)

endmodule
