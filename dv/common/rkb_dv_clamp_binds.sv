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
    .addend_i(sum_in_q)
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

bind rkb_delay_front rkb_dv_clamp_cover #(
    .Clamp("delay_front_point"),
    .Count(2),
    .Width(WholeW),
    .High ((longint'(1) <<< (FinePosW - 1)) - 1),
    .Low  (-(longint'(1) <<< (FinePosW - 1)))
) u_clamp_point (
    .clk_i   (clk_i),
    .enable_i(valid5_q),
    .value_i ({WholeW'(point_z5_q >>> PointShift), WholeW'(point_x5_q >>> PointShift)}),
    .addend_i('0)
);

bind rkb_delay_front rkb_dv_clamp_cover #(
    .Clamp("delay_front_lin"),
    .Width(SumW),
    .High ((longint'(1) <<< (FineDtxW - 1)) - 1),
    .Low  (-(longint'(1) <<< (FineDtxW - 1)))
) u_clamp_lin (
    .clk_i   (clk_i),
    .enable_i(valid5_q),
    .value_i (SumW'(lin5 >>> (LinFrac - DtxFrac))),
    .addend_i('0)
);

bind rkb_delay_front rkb_dv_clamp_cover #(
    .Clamp("delay_front_dtx"),
    .Width(SumW),
    .High ((longint'(1) <<< (FineDtxW - 1)) - 1),
    .Low  (-(longint'(1) <<< (FineDtxW - 1)))
) u_clamp_dtx (
    .clk_i   (clk_i),
    .enable_i(carry_valid_q[CarryStages-1]),
    .value_i (dtx),
    .addend_i('0)
);

bind rkb_delay_params rkb_dv_clamp_cover #(
    .Clamp("delay_params_sign"),
    .Width(DiffW),
    .High ((longint'(1) <<< (JhW - 1)) - 1),
    .Low  (-(longint'(1) <<< (JhW - 1)))
) u_clamp_sign (
    .clk_i   (clk_i),
    .enable_i(|write1_q[4]),
    .value_i (DiffW'(turn_sum >>> JhShift)),
    .addend_i('0)
);

bind rkb_delay_params rkb_dv_clamp_cover #(
    .Clamp("delay_params_plane"),
    .Width(OffsetW),
    .High ((longint'(1) <<< (LinW - 1)) - 1),
    .Low  (-(longint'(1) <<< (LinW - 1)))
) u_clamp_plane (
    .clk_i   (clk_i),
    .enable_i(|write1_q[7] && sum1_q.plane),
    .value_i (plane_lin),
    .addend_i('0)
);

bind rkb_delay_zone rkb_dv_clamp_cover #(
    .Clamp("delay_zone_end"),
    .Count(2),
    .Width(DiffW),
    .Shift(RangeShift),
    .High ((longint'(1) <<< (JhW - 1)) - 1),
    .Low  (-(longint'(1) <<< (JhW - 1)))
) u_clamp_end (
    .clk_i   (clk_i),
    .enable_i(valid_q[2]),
    .value_i ({from_hi3_q, from_lo3_q}),
    .addend_i({DiffW'(0), DiffW'((2 ** RangeShift) - 1)})
);

// the slice has no valid of its own, its point is live with calc_valid_q of the generator
bind rkb_delay_slice rkb_dv_clamp_cover #(
    .Clamp("delay_slice_diff"),
    .Count(2),
    .Width(ElemDiffW),
    .High (longint'(DiffMax)),
    .Low  (-longint'(DiffMax))
) u_clamp_diff (
    .clk_i   (clk_i),
    .enable_i(rkb_delay_gen.calc_valid_q),
    .value_i ({ElemDiffW'(calc_z_i) - (ElemDiffW'(elem_z_q[calc_phase_i]) <<< FineFrac),
               ElemDiffW'(calc_x_i) - (ElemDiffW'(elem_x_q[calc_phase_i]) <<< FineFrac)}),
    .addend_i('0)
);

bind rkb_delay_prep rkb_dv_clamp_cover #(
    .Clamp("delay_prep_origin"),
    .Count(2),
    .Width(PosW + 2),
    .High ((longint'(1) <<< (PosW - 1)) - 1),
    .Low  (-(longint'(1) <<< (PosW - 1)))
) u_clamp_origin (
    .clk_i   (clk_i),
    .enable_i(orig_write_q[0] != '0 && !orig_first_q),
    .value_i ({(PosW + 2)'(orig_z_before) + (PosW + 2)'(step_z_q),
               (PosW + 2)'(orig_x_before) + (PosW + 2)'(step_x_q)}),
    .addend_i('0)
);

bind rkb_delay_prep rkb_dv_clamp_cover #(
    .Clamp("delay_prep_focus"),
    .Count(2),
    .Width(PosW + 2),
    .High ((longint'(1) <<< (PosW - 1)) - 1),
    .Low  (-(longint'(1) <<< (PosW - 1)))
) u_clamp_focus (
    .clk_i   (clk_i),
    .enable_i(orig_write_q[2] != '0),
    .value_i ({(PosW + 2)'(focus_z_q) - (PosW + 2)'(next_orig_z),
               (PosW + 2)'(focus_x_q) - (PosW + 2)'(next_orig_x)}),
    .addend_i('0)
);

bind rkb_delay_prep rkb_dv_clamp_cover #(
    .Clamp("delay_prep_slope"),
    .Width(QuoW),
    .High ((longint'(1) <<< (SigmaW - 1)) - 1),
    .Low  (-((longint'(1) <<< (SigmaW - 1)) - 1))
) u_clamp_slope (
    .clk_i   (clk_i),
    .enable_i(div_done && div_tag.step == StepSlope),
    .value_i (div_quo),
    .addend_i('0)
);

bind rkb_delay_products rkb_dv_clamp_cover #(
    .Clamp("delay_products_dir"),
    .Width(DotW),
    .High (longint'(DirFineHigh)),
    .Low  (longint'(DirFineLow))
) u_clamp_dir (
    .clk_i   (clk_i),
    .enable_i(done_o && dot_tag.step == StepRotate),
    .value_i (dot_rotated),
    .addend_i('0)
);

bind rkb_delay_products rkb_dv_clamp_cover #(
    .Clamp("delay_products_lin"),
    .Width(DotW),
    .Shift(RefFrac),
    .High ((longint'(1) <<< (LinW - 1)) - 1),
    .Low  (-(longint'(1) <<< (LinW - 1)))
) u_clamp_lin (
    .clk_i   (clk_i),
    .enable_i(done_o && dot_tag.step == StepLin),
    .value_i (dot_result),
    .addend_i('0)
);

bind rkb_delay_products rkb_dv_clamp_cover #(
    .Clamp("delay_products_anchor"),
    .Width(DiffW + 1),
    .High ((longint'(1) <<< (OpAW - 1)) - 1),
    .Low  (-((longint'(1) <<< (OpAW - 1)) - 1))
) u_clamp_anchor (
    .clk_i   (clk_i),
    .enable_i(op_valid_q && op_form_q == FormAnchor),
    .value_i (anchor_full),
    .addend_i('0)
);

// The top piece of each multiplier operand keeps its sign and the others are zero-extended,
// so a negative operand shows the last-index return of chunk_a and chunk_b taken.
bind rkb_delay_mult rkb_dv_clamp_cover #(
    .Clamp("delay_mult_a"),
    .Width(AW),
    .High (-1),
    .Low  (0)
) u_cover_a (
    .clk_i   (clk_i),
    .enable_i(1'b1),
    .value_i (a_i),
    .addend_i('0)
);

bind rkb_delay_mult rkb_dv_clamp_cover #(
    .Clamp("delay_mult_b"),
    .Width(BW),
    .High (-1),
    .Low  (0)
) u_cover_b (
    .clk_i   (clk_i),
    .enable_i(1'b1),
    .value_i (b_i),
    .addend_i('0)
);

bind rkb_summation rkb_dv_clamp_cover #(
    .Clamp("sum_frame_tag"),
    .Width(2),
    .High (-1)
) u_cover_frame_tag (
    .clk_i   (clk_i),
    .enable_i(tree_tag.valid && slot_ring_q[tree_context].dec4),
    .value_i ('0),
    .addend_i('0)
);

bind rkb_pattern_check rkb_dv_clamp_cover #(
    .Clamp("pattern_prbs"),
    .Width(2),
    .High (-1)
) u_cover_prbs (
    .clk_i   (clk_i),
    .enable_i(entry_i && mode_q == PatternPrbs),
    .value_i ('0),
    .addend_i('0)
);
