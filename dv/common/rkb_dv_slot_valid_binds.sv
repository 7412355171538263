bind rkb_slot_valid rkb_dv_slot_valid_env #(
    .Slots(Slots),
    .Hold (Hold)
) u_slot_valid_env (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .start_i      (start_i),
    .start_group_i(start_group_i),
    .start_last_i (start_last_i),
    .drain_i      (drain_i)
);
