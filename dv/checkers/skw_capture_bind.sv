// ============================================================================
// skw_capture_bind.sv : checker binds for capture and scheduler
// ============================================================================
bind skw_capture skw_capture_checker #(
    .M              (M),
    .N              (N),
    .CAPTURE_LATENCY(CAPTURE_LATENCY)
) u_capture_checker (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .cap_sched_lock      (cap_sched_lock),
    .adc_cap_word_i      (adc_cap_word_i),
    .adc_cap_valid_i     (adc_cap_valid_i),
    .adc_cap_early_i     (adc_cap_early_i),
    .sched_cap_rot_q     (sched_cap_rot_q),
    .cap_og_frame_q      (cap_og_frame_q),
    .cap_og_word_q       (cap_og_word_q),
    .cap_og_mark_q       (cap_og_mark_q),
    .cap_reg_et_err      (cap_reg_et_err),
    .cap_reg_rot_err     (cap_reg_rot_err),
    .cap_reg_rot_fault   (cap_reg_rot_fault),
    .cap_reg_lock_timeout(cap_reg_lock_timeout),
    .cap_sup_stats_valid (cap_sup_stats_valid),
    .cap_sup_clip_count  (cap_sup_clip_count)
);

bind skw_sched skw_sched_checker #(
    .M          (M),
    .CAPTURE_LAG(CAPTURE_LAG)
) u_sched_checker (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .cap_sched_lock       (cap_sched_lock),
    .reg_sched_cfg        (reg_sched_cfg),
    .reg_loop_cfg         (reg_loop_cfg),
    .store_sched_swap     (store_sched_swap),
    .sched_div_skip_q     (sched_div_skip_q),
    .settings_sample      (nominal_event.sample),
    .sched_reg_locked     (sched_reg_locked),
    .sched_reg_rot        (sched_reg_rot),
    .sched_reg_bank       (sched_reg_bank),
    .sched_store_decide   (sched_store_decide),
    .sched_store_swap     (sched_store_swap),
    .sched_cap_rot_q      (sched_cap_rot_q),
    .sched_cap_skip_q     (sched_cap_skip_q),
    .sched_cap_skip_next_q(sched_cap_skip_next_q),
    .sched_cap_measured_q (sched_cap_measured_q),
    .sched_cap_bank_q     (sched_cap_bank_q),
    .sched_cap_rate_q     (sched_cap_rate_q),
    .sched_loop_window_q  (sched_loop_window_q)
);
