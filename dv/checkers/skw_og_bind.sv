// ============================================================================
// skw_og_bind.sv : checker bind for the offset and gain loops
// ============================================================================
bind skw_og_cal skw_og_checker #(
    .M     (M),
    .SUM1_W(SUM1_W),
    .SUM2_W(SUM2_W)
) u_og_checker (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .og_coarse_frame_q     (og_coarse_frame_q),
    .sched_loop_window_q   (sched_loop_window_q),
    .sup_og_gear           (sup_og_gear),
    .stats_loop_valid_q    (stats_loop_valid_q),
    .stats_loop_sum1_q     (stats_loop_sum1_q),
    .stats_loop_sum2_q     (stats_loop_sum2_q),
    .og_sup_done_q         (og_sup_done_q),
    .og_sup_power_exp_q    (og_sup_power_exp_q),
    .og_sup_norm_ofs_q     (og_sup_norm_ofs_q),
    .og_sup_norm_gain_q    (og_sup_norm_gain_q),
    .og_store_ofs_update_q (og_store_ofs_update_q),
    .og_store_gain_update_q(og_store_gain_update_q)
);
