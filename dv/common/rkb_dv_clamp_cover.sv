// The then-branch of `if (c) return x;` gets no count from Verilator 5.052, so each clamp
// of the datapath is shown taken here instead. The instance sees the clamp's operand, as
// (value + addend + Round) >>> Shift, and the enable under which the call is made.
module rkb_dv_clamp_cover #(
    parameter string       Clamp = "",
    parameter int unsigned Count = 1,
    parameter int unsigned Width = 8,
    parameter int unsigned Shift = 0,
    parameter longint      Round = 0,
    parameter longint      High  = 0,
    parameter longint      Low   = 0
) (
    input logic                        clk_i,
    input logic                        enable_i,
    input logic [Count-1:0][Width-1:0] value_i,
    input logic [Count-1:0][Width-1:0] addend_i
);

  localparam int unsigned SumW = Width + 2;
  localparam int unsigned CompareW = SumW > 64 ? SumW : 64;

  logic above;
  logic below;

  always_comb begin
    logic signed [SumW-1:0] sum;
    above = 1'b0;
    below = 1'b0;
    for (int n = 0; n < Count; n++) begin
      sum = SumW'($signed(value_i[n])) + SumW'($signed(addend_i[n])) + SumW'(Round);
      sum = sum >>> Shift;
      above |= CompareW'(sum) > CompareW'(High);
      below |= CompareW'(sum) < CompareW'(Low);
    end
  end

  logic high;
  logic low;

  assign high = enable_i && above;
  assign low  = enable_i && below;

  if (Clamp == "demod_out") begin : gen_demod_out
    cov_demod_out_high: cover property (@(posedge clk_i) high);
    cov_demod_out_low: cover property (@(posedge clk_i) low);
  end else if (Clamp == "ingress_gain") begin : gen_ingress_gain
    cov_ingress_gain_high: cover property (@(posedge clk_i) high);
    cov_ingress_gain_low: cover property (@(posedge clk_i) low);
  end else if (Clamp == "compound_sum") begin : gen_compound_sum
    cov_compound_sum_high: cover property (@(posedge clk_i) high);
    cov_compound_sum_low: cover property (@(posedge clk_i) low);
  end else if (Clamp == "apod_index") begin : gen_apod_index
    cov_apod_index_high: cover property (@(posedge clk_i) high);
    cov_apod_index_low: cover property (@(posedge clk_i) low);
  end else if (Clamp == "apod_geo") begin : gen_apod_geo
    cov_apod_geo_high: cover property (@(posedge clk_i) high);
    cov_apod_geo_low: cover property (@(posedge clk_i) low);
  end else if (Clamp == "apod_dir") begin : gen_apod_dir
    cov_apod_dir_high: cover property (@(posedge clk_i) high);
    cov_apod_dir_low: cover property (@(posedge clk_i) low);
  end else if (Clamp == "apod_offset") begin : gen_apod_offset
    cov_apod_offset_high: cover property (@(posedge clk_i) high);
    cov_apod_offset_low: cover property (@(posedge clk_i) low);
  end else if (Clamp == "sum_renorm") begin : gen_sum_renorm
    cov_sum_renorm_high: cover property (@(posedge clk_i) high);
    cov_sum_renorm_low: cover property (@(posedge clk_i) low);
  end else if (Clamp == "delay_front_point") begin : gen_delay_front_point
    cov_delay_front_point_high: cover property (@(posedge clk_i) high);
    cov_delay_front_point_low: cover property (@(posedge clk_i) low);
  end else if (Clamp == "delay_front_lin") begin : gen_delay_front_lin
    cov_delay_front_lin_high: cover property (@(posedge clk_i) high);
    cov_delay_front_lin_low: cover property (@(posedge clk_i) low);
  end else if (Clamp == "delay_front_dtx") begin : gen_delay_front_dtx
    cov_delay_front_dtx_high: cover property (@(posedge clk_i) high);
    cov_delay_front_dtx_low: cover property (@(posedge clk_i) low);
  end else if (Clamp == "delay_params_sign") begin : gen_delay_params_sign
    cov_delay_params_sign_high: cover property (@(posedge clk_i) high);
    cov_delay_params_sign_low: cover property (@(posedge clk_i) low);
  end else if (Clamp == "delay_params_plane") begin : gen_delay_params_plane
    cov_delay_params_plane_high: cover property (@(posedge clk_i) high);
    cov_delay_params_plane_low: cover property (@(posedge clk_i) low);
  end else if (Clamp == "delay_zone_end") begin : gen_delay_zone_end
    cov_delay_zone_end_high: cover property (@(posedge clk_i) high);
    cov_delay_zone_end_low: cover property (@(posedge clk_i) low);
  end else if (Clamp == "delay_slice_diff") begin : gen_delay_slice_diff
    cov_delay_slice_diff_high: cover property (@(posedge clk_i) high);
    cov_delay_slice_diff_low: cover property (@(posedge clk_i) low);
  end else if (Clamp == "delay_prep_origin") begin : gen_delay_prep_origin
    cov_delay_prep_origin_high: cover property (@(posedge clk_i) high);
    cov_delay_prep_origin_low: cover property (@(posedge clk_i) low);
  end else if (Clamp == "delay_prep_focus") begin : gen_delay_prep_focus
    cov_delay_prep_focus_high: cover property (@(posedge clk_i) high);
    cov_delay_prep_focus_low: cover property (@(posedge clk_i) low);
  end else if (Clamp == "delay_prep_slope") begin : gen_delay_prep_slope
    cov_delay_prep_slope_high: cover property (@(posedge clk_i) high);
    cov_delay_prep_slope_low: cover property (@(posedge clk_i) low);
  end else if (Clamp == "delay_products_dir") begin : gen_delay_products_dir
    cov_delay_products_dir_high: cover property (@(posedge clk_i) high);
    cov_delay_products_dir_low: cover property (@(posedge clk_i) low);
  end else if (Clamp == "delay_products_lin") begin : gen_delay_products_lin
    cov_delay_products_lin_high: cover property (@(posedge clk_i) high);
    cov_delay_products_lin_low: cover property (@(posedge clk_i) low);
  end else if (Clamp == "delay_products_anchor") begin : gen_delay_products_anchor
    cov_delay_products_anchor_high: cover property (@(posedge clk_i) high);
    cov_delay_products_anchor_low: cover property (@(posedge clk_i) low);
  end else if (Clamp == "delay_mult_a") begin : gen_delay_mult_a
    cov_delay_mult_a_negative: cover property (@(posedge clk_i) low);
  end else if (Clamp == "delay_mult_b") begin : gen_delay_mult_b
    cov_delay_mult_b_negative: cover property (@(posedge clk_i) low);
  end else if (Clamp == "sum_frame_tag") begin : gen_sum_frame_tag
    cov_sum_frame_tag_dec4: cover property (@(posedge clk_i) high);
  end else if (Clamp == "pattern_prbs") begin : gen_pattern_prbs
    cov_pattern_prbs_checked: cover property (@(posedge clk_i) high);
  end else begin : gen_unknown
    initial $fatal(1, "rkb_dv_clamp_cover: no cover points for clamp '%s'", Clamp);
  end

endmodule
