`include "rkb_assert.svh"

module rkb_apod_depth
  import rkb_pkg::*;
  import rkb_apod_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // current event, valid from the cycle after fire_i
    input logic                      fire_i,
    input event_params_t             params_i,
    input offset_vec_t               offset_lo_i,
    input offset_vec_t               offset_hi_i,
    input cum_table_t                cum_i,
    input logic          [GainW-1:0] gain_max_i,
    input line_weight_vec_t          line_weight_i,

    // aperture scale of a slot, read at its front start
    input  logic      [DepthW-1:0] aperture_depth_i,
    output aperture_t              aperture_o,
    output logic                   aperture_ready_o,

    // gains of a slot, read and released one cycle before gain_o
    input  logic                   release_i,
    input  logic      [DepthW-1:0] gain_depth_i,
    output gain_vec_t              gains_o,
    output logic                   gains_ready_o
);

  localparam int unsigned JobSpacing = MaxLines;
  localparam int unsigned SpacingW = $clog2(JobSpacing);
  localparam int unsigned DecShift2 = GeoFrac - 1;
  localparam int unsigned DecShift4 = GeoFrac;
  localparam int unsigned NumW = FnumW + RecipNumShift;
  localparam int unsigned RecipTagW = RingIdxW + 1 + 1 + DistShiftW + DepthW;
  localparam int unsigned GainNumW = CumW + GainFrac;
  localparam int unsigned GainTagW = LineW + RingIdxW + 1 + 1 + 1;
  localparam int unsigned WeightedW = GainW + LineWeightW;
  localparam int unsigned WeightShift = 15;
  localparam int unsigned OffsetHighW = OffsetW - OffsetLowW;
  localparam int unsigned HighProductW = OffsetHighW + RecipW + 2;
  localparam int unsigned LowProductW = RecipW + OffsetLowW + 2;
  localparam int unsigned ProductW = HighProductW + OffsetLowW + 1;
  localparam int unsigned ScaledW = ProductW - OffsetShift;
  localparam int unsigned CoarseStep = 8;
  localparam int unsigned IndexHalf = WindowTaps / 2;
  localparam int unsigned IdxW = WindowIdxW + 2;

  typedef logic signed [IdxW-1:0] idx_t;

  // job issue
  logic active_q;
  logic epoch_q;
  logic [DepthCountW-1:0] next_depth_q;
  logic [SpacingW-1:0] spacing_q;
  logic [RingDepth-1:0] busy_q;
  logic [RingDepth-1:0] aperture_ok_q;
  logic [RingDepth-1:0] gains_ok_q;
  logic [RingIdxW-1:0] next_index;
  logic issue;

  // ring
  aperture_t aperture_q[RingDepth];
  logic [DepthW-1:0] ring_depth_q[RingDepth];
  gain_vec_t gains_q[RingDepth];

  // fields read by the front and the slices
  logic unused_params;
  assign unused_params = ^{params_i.ch128, params_i.window, params_i.cut_squared,
                           params_i.origin_x, params_i.origin_z, params_i.step_x,
                           params_i.step_z};

  assign next_index = next_depth_q[RingIdxW-1:0];
  assign issue = active_q && (next_depth_q < params_i.depth_count) && !busy_q[next_index]
              && (spacing_q == '0);

  // reciprocal jobs
  typedef struct packed {
    logic valid;
    logic epoch;
    logic [RingIdxW-1:0] index;
    logic [DepthW-1:0] depth;
  } job_t;

  typedef struct packed {
    logic [RingIdxW-1:0] index;
    logic epoch;
    logic open;
    logic [DistShiftW-1:0] dist_shift;
    logic [DepthW-1:0] depth;
  } recip_tag_t;

  job_t job_q;
  job_t range_job_q;
  job_t dist_job_q;
  job_t norm_job_q;
  logic [RangeW-1:0] range_q;
  logic signed [RangeW:0] dist_q;
  logic norm_open_q;
  logic [DistW-1:0] norm_dist_q;
  logic [DistShiftW-1:0] dist_shift;
  logic [DistW-1:0] den_q;
  logic den_valid_q;
  recip_tag_t den_tag_q;
  logic recip_valid;
  logic [RecipW-1:0] recip_quo;
  logic recip_overflow;
  recip_tag_t recip_tag;
  logic recip_current;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      epoch_q <= 1'b0;
      next_depth_q <= '0;
      spacing_q <= '0;
      busy_q <= '0;
    end else if (fire_i) begin
      active_q <= 1'b1;
      epoch_q <= !epoch_q;
      next_depth_q <= '0;
      spacing_q <= '0;
      busy_q <= '0;
    end else begin
      if (spacing_q != '0) begin
        spacing_q <= spacing_q - 1'b1;
      end
      if (issue) begin
        next_depth_q <= next_depth_q + 1'b1;
        spacing_q <= SpacingW'(JobSpacing - 1);
        busy_q[next_index] <= 1'b1;
      end
      if (release_i) begin
        busy_q[gain_depth_i[RingIdxW-1:0]] <= 1'b0;
      end
    end
  end

  // r_j, r_j - r_s and its normalization
  always_comb begin
    dist_shift = '0;
    for (int b = 0; b < DistW; b++) begin
      if (norm_dist_q[b]) begin
        dist_shift = DistShiftW'(DistW - 1 - b);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_q <= '0;
      range_job_q <= '0;
      dist_job_q <= '0;
      norm_job_q <= '0;
      den_valid_q <= 1'b0;
    end else begin
      job_q.valid <= issue && !fire_i;
      job_q.epoch <= epoch_q;
      job_q.index <= next_index;
      job_q.depth <= next_depth_q[DepthW-1:0];
      range_job_q <= job_q;
      dist_job_q  <= range_job_q;
      norm_job_q  <= dist_job_q;
      den_valid_q <= norm_job_q.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    range_q <= RangeW'(params_i.start_range)
             + (RangeW'(job_q.depth) << (params_i.dec4 ? DecShift4 : DecShift2));
    dist_q <= $signed({1'b0, range_q}) - $signed((RangeW + 1)'(params_i.surface_range));
    norm_dist_q <= DistW'(dist_q);
    norm_open_q <= (dist_q > 0);
    den_q <= norm_dist_q << dist_shift;
    den_tag_q.index <= norm_job_q.index;
    den_tag_q.epoch <= norm_job_q.epoch;
    den_tag_q.open <= norm_open_q;
    den_tag_q.dist_shift <= dist_shift;
    den_tag_q.depth <= norm_job_q.depth;
  end

  rkb_div_pipe #(
      .NumW(NumW),
      .DenW(DistW),
      .QuoW(RecipW),
      .TagW(RecipTagW)
  ) u_recip_div (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (den_valid_q),
      .num_i     ({params_i.fnum_norm, RecipNumShift'(0)}),
      .den_i     (den_q),
      .tag_i     (den_tag_q),
      .valid_o   (recip_valid),
      .quo_o     (recip_quo),
      .overflow_o(recip_overflow),
      .tag_o     (recip_tag)
  );

  assign recip_current = recip_valid && (recip_tag.epoch == epoch_q) && !fire_i;

  // aperture part of the ring
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aperture_ok_q <= '0;
      for (int i = 0; i < RingDepth; i++) begin
        aperture_q[i]   <= '0;
        ring_depth_q[i] <= '0;
      end
    end else if (fire_i) begin
      aperture_ok_q <= '0;
    end else begin
      if (recip_current) begin
        aperture_ok_q[recip_tag.index] <= 1'b1;
        aperture_q[recip_tag.index].open <= recip_tag.open;
        aperture_q[recip_tag.index].recip <= recip_quo;
        aperture_q[recip_tag.index].exponent <= ExpW'(ExpBias) + ExpW'(params_i.fnum_shift)
                                              - ExpW'(recip_tag.dist_shift);
        ring_depth_q[recip_tag.index] <= recip_tag.depth;
      end
      if (issue) begin
        aperture_ok_q[next_index] <= 1'b0;
      end
    end
  end

  // per-line gain jobs
  typedef struct packed {
    logic valid;
    logic epoch;
    logic [RingIdxW-1:0] index;
    logic [LineW-1:0] line;
    logic over;
    logic open;
    logic [ExpW-1:0] exponent;
  } line_job_t;

  logic loop_active_q;
  logic [LineW-1:0] loop_line_q;
  logic [RingIdxW-1:0] loop_index_q;
  logic loop_epoch_q;
  logic loop_open_q;
  logic [RecipW-1:0] loop_recip_q;
  logic [ExpW-1:0] loop_exponent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loop_active_q <= 1'b0;
      loop_line_q   <= '0;
    end else if (recip_current) begin
      loop_active_q <= 1'b1;
      loop_line_q   <= '0;
    end else if (loop_active_q) begin
      loop_line_q <= loop_line_q + 1'b1;
      if (loop_line_q == LineW'(MaxLines - 1)) begin
        loop_active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (recip_current) begin
      loop_index_q <= recip_tag.index;
      loop_epoch_q <= recip_tag.epoch;
      loop_open_q <= recip_tag.open;
      loop_recip_q <= recip_overflow ? '1 : recip_quo;
      loop_exponent_q <= ExpW'(ExpBias) + ExpW'(params_i.fnum_shift) - ExpW'(recip_tag.dist_shift);
    end
  end

  // offset times scale, then floor to an index clamped to -1 .. 64
  line_job_t read_job_q;
  line_job_t piece_job_q;
  line_job_t mid_job_q;
  line_job_t product_job_q;
  line_job_t join_job_q;
  line_job_t coarse_job_q;
  line_job_t index_job_q;
  line_job_t bound_job_q;
  line_job_t sum_job_q;
  logic [RecipW-1:0] read_recip_q;
  offset_t read_offset_q[2];

  logic signed [HighProductW-1:0] high_product[2];
  logic signed [LowProductW-1:0] low_product[2];
  logic signed [ProductW-1:0] product_q[2];
  logic signed [ScaledW-1:0] coarse_q[2];
  idx_t index_q[2];
  logic [WindowIdxW-1:0] k_low_q;
  logic [WindowIdxW-1:0] k_high_q;
  logic bound_empty_q;
  logic bound_full_q;
  cum_t sum_high_q;
  cum_t sum_low_q;
  logic sum_special_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_job_q <= '0;
      piece_job_q <= '0;
      mid_job_q <= '0;
      product_job_q <= '0;
      join_job_q <= '0;
      coarse_job_q <= '0;
      index_job_q <= '0;
      bound_job_q <= '0;
      sum_job_q <= '0;
    end else begin
      read_job_q.valid <= loop_active_q;
      read_job_q.epoch <= loop_epoch_q;
      read_job_q.index <= loop_index_q;
      read_job_q.line <= loop_line_q;
      read_job_q.over <= {1'b0, loop_line_q} >= params_i.lines;
      read_job_q.open <= loop_open_q;
      read_job_q.exponent <= loop_exponent_q;
      piece_job_q <= read_job_q;
      mid_job_q <= piece_job_q;
      product_job_q <= mid_job_q;
      join_job_q <= product_job_q;
      coarse_job_q <= join_job_q;
      index_job_q <= coarse_job_q;
      bound_job_q <= index_job_q;
      sum_job_q <= bound_job_q;
    end
  end

  always_ff @(posedge clk_i) begin
    read_offset_q[0] <= offset_lo_i[loop_line_q];
    read_offset_q[1] <= offset_hi_i[loop_line_q];
    read_recip_q <= loop_recip_q;

    for (int e = 0; e < 2; e++) begin
      product_q[e] <= (ProductW'(high_product[e]) <<< OffsetLowW) + ProductW'(low_product[e]);
      coarse_q[e] <= ScaledW'(product_q[e] >>> (OffsetShift
                                               + CoarseStep * join_job_q.exponent[ExpW-1:3]));
    end
  end

  // offsets split into a signed high part and OffsetLowW unsigned low bits
  for (genvar e = 0; e < 2; e++) begin : gen_offset_mul
    rkb_apod_mul #(
        .AW     (OffsetHighW),
        .BW     (RecipW),
        .ASigned(1'b1),
        .BSigned(1'b0)
    ) u_high_mul (
        .clk_i    (clk_i),
        .a_i      (read_offset_q[e][OffsetW-1:OffsetLowW]),
        .b_i      (read_recip_q),
        .product_o(high_product[e])
    );

    rkb_apod_mul #(
        .AW     (RecipW),
        .BW     (OffsetLowW),
        .ASigned(1'b0),
        .BSigned(1'b0)
    ) u_low_mul (
        .clk_i    (clk_i),
        .a_i      (read_recip_q),
        .b_i      (read_offset_q[e][OffsetLowW-1:0]),
        .product_o(low_product[e])
    );
  end

  // floor(x) + 32, clamped to -1 .. 64
  function automatic idx_t clamp_index(logic signed [ScaledW-1:0] value);
    if (value < -$signed(ScaledW'(IndexHalf))) return -idx_t'(1);
    if (value >= $signed(ScaledW'(IndexHalf))) return idx_t'(WindowTaps);
    return idx_t'(value) + idx_t'(IndexHalf);
  endfunction

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < 2; e++) begin
      index_q[e] <= clamp_index(coarse_q[e] >>> coarse_job_q.exponent[2:0]);
    end

    // aperture limits on the window
    k_low_q <= (index_q[0] < 0) ? '0 : WindowIdxW'(index_q[0]);
    k_high_q <= (index_q[1] >= idx_t'(WindowTaps)) ? '1 : WindowIdxW'(index_q[1]);
    bound_empty_q <= (index_q[0] >= idx_t'(WindowTaps)) || (index_q[1] < 0)
                   || (index_q[0] > index_q[1]);
    bound_full_q <= (index_q[0] <= 0) && (index_q[1] >= idx_t'(WindowTaps - 1));

    // W_in from the cumulative sums
    sum_high_q <= cum_i[k_high_q];
    sum_low_q <= (k_low_q == '0) ? '0 : cum_i[k_low_q-1'b1];
    sum_special_q <= !bound_job_q.open || bound_job_q.over || bound_empty_q || bound_full_q;
  end

  // flags and exponent of the last line stage are folded into sum_special_q
  logic unused_sum_job;
  assign unused_sum_job = ^{sum_job_q.over, sum_job_q.open, sum_job_q.exponent};

  // 16384 W_tot / W_in
  typedef struct packed {
    logic [LineW-1:0] line;
    logic [RingIdxW-1:0] index;
    logic epoch;
    logic rtb;
    logic special;
  } gain_tag_t;

  logic [CumW-1:0] w_in_q;
  logic gain_valid_q;
  gain_tag_t gain_tag_q;
  logic quo_valid;
  logic [GainW-1:0] quo;
  logic quo_overflow;
  gain_tag_t quo_tag;
  logic [GainW-1:0] gain;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gain_valid_q <= 1'b0;
    end else begin
      gain_valid_q <= sum_job_q.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    w_in_q <= sum_high_q - sum_low_q;
    gain_tag_q.line <= sum_job_q.line;
    gain_tag_q.index <= sum_job_q.index;
    gain_tag_q.epoch <= sum_job_q.epoch;
    gain_tag_q.rtb <= params_i.rtb;
    gain_tag_q.special <= sum_special_q || (sum_high_q == sum_low_q);
  end

  rkb_div_pipe #(
      .NumW(GainNumW),
      .DenW(CumW),
      .QuoW(GainW),
      .TagW(GainTagW)
  ) u_gain_div (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (gain_valid_q),
      .num_i     ({cum_i[WindowTaps-1], GainFrac'(0)}),
      .den_i     (w_in_q),
      .tag_i     (gain_tag_q),
      .valid_o   (quo_valid),
      .quo_o     (quo),
      .overflow_o(quo_overflow),
      .tag_o     (quo_tag)
  );

  always_comb begin
    if (quo_tag.special) begin
      gain = GainUnity;
    end else if (quo_overflow || (quo > gain_max_i)) begin
      gain = gain_max_i;
    end else begin
      gain = quo;
    end
  end

  // line weight of an rtb firing, one otherwise
  typedef struct packed {
    logic [LineW-1:0] line;
    logic [RingIdxW-1:0] index;
    logic epoch;
  } weight_tag_t;

  logic clamped_valid_q;
  weight_tag_t clamped_tag_q;
  logic [GainW-1:0] clamped_gain_q;
  logic [LineWeightW-1:0] line_weight_q;
  logic weighted_valid_q;
  weight_tag_t weighted_tag_q;
  logic [WeightedW-1:0] weighted_q;
  logic [GainW-1:0] weighted_gain;
  logic gain_current;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clamped_valid_q <= 1'b0;
      weighted_valid_q <= 1'b0;
    end else begin
      clamped_valid_q <= quo_valid;
      weighted_valid_q <= clamped_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    clamped_tag_q.line <= quo_tag.line;
    clamped_tag_q.index <= quo_tag.index;
    clamped_tag_q.epoch <= quo_tag.epoch;
    clamped_gain_q <= gain;
    line_weight_q <= quo_tag.rtb ? line_weight_i[quo_tag.line] : LineWeightOne;
  end

  // 16x16 multiply, rounded on the ring write
  always_ff @(posedge clk_i) begin
    weighted_tag_q <= clamped_tag_q;
    weighted_q <= clamped_gain_q * line_weight_q;
  end

  // rtb-clear firings pass the multiply with a weight of one, which returns the gain
  // exactly. Weights are at most 32768, and the rounded product fits in the gain width.
  assign weighted_gain = GainW'((weighted_q + WeightedW'(1 << (WeightShift - 1))) >> WeightShift);

  assign gain_current = weighted_valid_q && (weighted_tag_q.epoch == epoch_q) && !fire_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gains_ok_q <= '0;
      for (int i = 0; i < RingDepth; i++) begin
        gains_q[i] <= '0;
      end
    end else if (fire_i) begin
      gains_ok_q <= '0;
    end else begin
      if (gain_current) begin
        gains_q[weighted_tag_q.index][weighted_tag_q.line] <= weighted_gain;
        if (weighted_tag_q.line == LineW'(MaxLines - 1)) begin
          gains_ok_q[weighted_tag_q.index] <= 1'b1;
        end
      end
      if (issue) begin
        gains_ok_q[next_index] <= 1'b0;
      end
    end
  end

  // slot reads
  assign aperture_o = aperture_q[aperture_depth_i[RingIdxW-1:0]];
  assign aperture_ready_o = aperture_ok_q[aperture_depth_i[RingIdxW-1:0]]
                         && (ring_depth_q[aperture_depth_i[RingIdxW-1:0]] == aperture_depth_i);
  assign gains_o = gains_q[gain_depth_i[RingIdxW-1:0]];
  assign gains_ready_o = gains_ok_q[gain_depth_i[RingIdxW-1:0]]
                      && (ring_depth_q[gain_depth_i[RingIdxW-1:0]] == gain_depth_i);

  `RKB_ASSERT(loop_no_overlap,
              recip_current |-> !loop_active_q || (loop_line_q == LineW'(MaxLines - 1)))
  `RKB_ASSERT(recip_in_range, recip_current && recip_tag.open |-> !recip_overflow)
  `RKB_ASSERT(weight_in_range, clamped_valid_q |-> line_weight_q <= LineWeightOne)
  `RKB_ASSERT(release_of_busy, release_i |-> busy_q[gain_depth_i[RingIdxW-1:0]])
  `RKB_ASSERT_KNOWN(issue_known, issue)

endmodule
