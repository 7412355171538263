bind rkb_demod_lane rkb_dv_clamp_cover #(
    .Clamp("demod_out"),
    .Count(2),
    .Width(AccW),
    .Shift(FirFrac),
    .Round(longint'(AccHalf)),
    .High (longint'(IqMax)),
    .Low  (longint'(IqMin))
) u_clamp_out (
    .clk_i   (clk_i),
    .enable_i(collect_q != '0),
    .value_i ({out_q_q, out_i_q}),
    .addend_i('0)
);

bind rkb_afe_ingress rkb_dv_clamp_cover #(
    .Clamp("ingress_gain"),
    .Count(NumAfeLanes),
    .Width(ProductW),
    .Shift(GainFrac),
    .Round(longint'(RoundHalf)),
    .High (longint'(SampleMax)),
    .Low  (longint'(SampleMin))
) u_clamp_gain (
    .clk_i   (clk_i),
    .enable_i(scale_q),
    .value_i (product_q),
    .addend_i('0)
);

bind rkb_compound_buf rkb_dv_clamp_cover #(
    .Clamp("compound_sum"),
    .Count(2 * MaxLines),
    .Width(OutW),
    .High (longint'(SampleMax)),
    .Low  (longint'(SampleMin))
) u_clamp_sum (
    .clk_i   (clk_i),
    .enable_i(slot_mid_q.valid && slot_mid_q.beam
              && slot_mid_q.compound inside {CompoundAccumulate, CompoundLast}),
    .value_i (acc_vec),
    .addend_i(sum_i)
);

bind rkb_apod_depth rkb_dv_clamp_cover #(
    .Clamp("apod_index"),
    .Count(2),
    .Width(ScaledW),
    .High (longint'(IndexHalf) - 1),
    .Low  (-longint'(IndexHalf))
) u_clamp_index (
    .clk_i   (clk_i),
    .enable_i(coarse_job_q.valid && !coarse_job_q.over),
    .value_i ({ScaledW'(coarse_q[1] >>> coarse_job_q.exponent[2:0]),
               ScaledW'(coarse_q[0] >>> coarse_job_q.exponent[2:0])}),
    .addend_i('0)
);

bind rkb_apod_prep rkb_dv_clamp_cover #(
    .Clamp("apod_geo"),
    .Width(AccW),
    .Shift(ConvShift),
    .High ((longint'(1) <<< (GeoW - 1)) - 1),
    .Low  (-(longint'(1) <<< (GeoW - 1)))
) u_clamp_geo (
    .clk_i   (clk_i),
    .enable_i(high_valid_q && high_last_q && high_dest_q == DestConv),
    .value_i (acc_value),
    .addend_i('0)
);

bind rkb_apod_prep rkb_dv_clamp_cover #(
    .Clamp("apod_dir"),
    .Width(AccW),
    .Shift(RotShift),
    .High ((longint'(1) <<< (DirW - 1)) - 1),
    .Low  (-(longint'(1) <<< (DirW - 1)))
) u_clamp_dir (
    .clk_i   (clk_i),
    .enable_i(high_valid_q && high_last_q && high_dest_q inside {DestCos, DestSin}),
    .value_i (acc_value),
    .addend_i('0)
);

bind rkb_apod_prep rkb_dv_clamp_cover #(
    .Clamp("apod_offset"),
    .Width(AccW),
    .Shift(OffsetDrop),
    .High ((longint'(1) <<< (OffsetW - 1)) - 1),
    .Low  (-(longint'(1) <<< (OffsetW - 1)))
) u_clamp_offset (
    .clk_i   (clk_i),
    .enable_i(high_valid_q && high_last_q && high_dest_q inside {DestOffset0, DestOffset1}),
    .value_i (acc_value),
    .addend_i('0)
);

bind rkb_sum_renorm rkb_dv_clamp_cover #(
    .Clamp("sum_renorm"),
    .Count(2),
    .Width(ScaledW),
    .High (longint'(OutMax)),
    .Low  (longint'(OutMin))
) u_clamp_renorm (
    .clk_i   (clk_i),
    .enable_i(valid_2_q),
    .value_i ({rounded_q, rounded_i}),
    .addend_i('0)
);
