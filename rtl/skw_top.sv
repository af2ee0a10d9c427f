// ============================================================================
// skw_top.sv : Sekondi-TIADC calibration subsystem top level
// ============================================================================
module skw_top
  import skw_pkg::*;
#(
    parameter int M           = 16,
    parameter int N           = 12,
    parameter bit THIRD_ORDER = (N == 14)
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // sub-ADC lanes
    input  logic [       M-1:0][N-1:0] adc_skw_word_i,
    input  logic [       M-1:0]        adc_skw_valid_i,
    input  logic [       M-1:0]        adc_skw_early_i,
    // ring divider
    output logic                       skw_div_skip_o,
    // corrected stream
    output logic [M*LANE_W-1:0]        skw_axis_tdata_o,
    output logic [       M-1:0]        skw_axis_tuser_o,
    output logic                       skw_axis_tvalid_o,
    input  logic                       axis_skw_tready_i,
    // configuration
    input  logic                       apb_skw_psel_i,
    input  logic                       apb_skw_penable_i,
    input  logic                       apb_skw_pwrite_i,
    input  logic [  ADDR_W-1:0]        apb_skw_paddr_i,
    input  logic [        31:0]        apb_skw_pwdata_i,
    input  logic [         3:0]        apb_skw_pstrb_i,
    input  logic [         2:0]        apb_skw_pprot_i,
    output logic [        31:0]        skw_apb_prdata_o,
    output logic                       skw_apb_pready_o,
    output logic                       skw_apb_pslverr_o,
    output logic                       skw_irq_o
);

  // ==========================================================================
  // Reset
  // ==========================================================================
  logic rst_sync_n;

  skw_reset_sync u_reset_sync (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rst_sync_no(rst_sync_n)
  );

  // ==========================================================================
  // Interconnect
  // ==========================================================================
  // verilog_format: off
  localparam int Y_W     = y_width(N);
  localparam int YC_W    = N + 8;
  localparam int XF_W    = N + 10;
  localparam int YD_W    = N + 8;
  localparam int CORR_W  = 2 * N + 18;
  localparam int DERIV_W = 2 * N + 26;
  // verilog_format: on

  // capture and scheduler
  logic                                              cap_sched_lock;
  logic           [       ROT_W-1:0]                 sched_cap_rot_q;
  logic                                              sched_cap_skip_q;
  logic                                              sched_cap_skip_next_q;
  logic                                              sched_cap_measured_q;
  logic                                              sched_cap_out_en_q;
  logic                                              sched_cap_bank_q;
  logic           [      RATE_W-1:0]                 sched_cap_rate_q;
  skw_window_t                                       sched_loop_window_q;
  logic                                              sched_reg_locked;
  logic           [       ROT_W-1:0]                 sched_reg_rot;
  logic                                              sched_reg_bank;
  logic                                              sched_store_decide;
  logic                                              sched_store_swap;
  logic                                              store_sched_swap;
  logic           [ $clog2(M+1)-1:0]                 cap_reg_missing;
  logic                                              cap_reg_et_err;
  logic                                              cap_reg_rot_err;
  logic                                              cap_reg_rot_fault;
  logic                                              cap_reg_lock_timeout;
  logic                                              cap_sup_stats_valid;
  logic           [CLIP_COUNT_W-1:0]                 cap_sup_clip_count;
  logic           [           M-1:0]                 cap_sup_stuck;
  logic                                              cap_sup_bad;

  // main path
  skw_frame_t                                        cap_og_frame_q;
  logic           [           M-1:0][         N-1:0] cap_og_word_q;
  // The sample marks are a capture test point that checkers read
  // verilator lint_off UNUSEDSIGNAL
  skw_mark_t      [           M-1:0]                 cap_og_mark_q;
  // verilator lint_on UNUSEDSIGNAL
  skw_frame_t                                        og_coarse_frame_q;
  logic           [           M-1:0][       Y_W-1:0] og_coarse_y_q;
  skw_frame_t                                        coarse_fine_frame_q;
  logic           [           M-1:0][       Y_W-1:0] coarse_fine_y_q;
  logic           [           M-1:0][      YC_W-1:0] coarse_fine_yc_q;
  skw_frame_t                                        fine_out_frame_q;
  logic           [           M-1:0][      XF_W-1:0] fine_out_xf_q;
  logic           [           M-1:0][      YD_W-1:0] fine_corr_yd_q;
  logic           [           M-1:0][    LANE_W-1:0] out_axis_tdata;
  logic                                              out_reg_overflow;
  skw_frame_t                                        out_corr_frame_q;
  logic           [           M-1:0][         N-1:0] out_corr_sample_q;

  // registers, store and banks
  skw_sched_cfg_t                                    reg_sched_cfg;
  skw_loop_cfg_t                                     reg_loop_cfg;
  logic                                              reg_store_load_pending;
  logic                                              store_reg_load_taken;
  logic           [           M-1:0][     TAU_W-1:0] reg_store_stage_skew;
  logic           [           M-1:0][     OFS_W-1:0] reg_store_stage_ofs;
  logic           [           M-1:0][    GAIN_W-1:0] reg_store_stage_gain;
  logic                                              store_reg_load_done;
  logic                                              store_reg_load_refused;
  skw_coef_t      [           M-1:0]                 store_reg_snap;
  logic                                              store_bank_we;
  logic                                              store_bank_sel;
  logic           [       ROT_W-1:0]                 store_bank_index;
  skw_coef_t                                         store_bank_entry;
  skw_coef_t      [             1:0][         M-1:0] bank_dp_coef;

  // calibration loop
  logic                                              corr_solver_valid_q;
  logic           [           M-1:0][    CORR_W-1:0] corr_solver_sum_q;
  logic           [     DERIV_W-1:0]                 corr_solver_deriv_q;
  logic                                              solver_sup_done_q;
  logic                                              solver_sup_deriv_pos_q;
  logic           [       EXP_W-1:0]                 solver_sup_deriv_exp_q;
  logic           [       RES_W-1:0]                 solver_sup_residue_q;
  logic                                              solver_sup_dir_pos_q;
  logic           [       GAP_W-1:0]                 solver_sup_gap_q;
  logic                                              solver_sup_near_q;
  logic           [           M-1:0][ TAU_UPD_W-1:0] solver_store_update_q;
  logic                                              og_sup_done_q;
  logic signed    [ POWER_EXP_W-1:0]                 og_sup_power_exp_q;
  logic           [      NORM_W-1:0]                 og_sup_norm_ofs_q;
  logic           [      NORM_W-1:0]                 og_sup_norm_gain_q;
  logic                                              og_sup_ofs_dir_pos_q;
  logic                                              og_sup_gain_dir_pos_q;
  logic           [           M-1:0][ OFS_UPD_W-1:0] og_store_ofs_update_q;
  logic           [           M-1:0][GAIN_UPD_W-1:0] og_store_gain_update_q;
  logic           [             2:0]                 store_sup_saturate;
  skw_decision_t                                     sup_store_decision_q;
  logic           [      GEAR_W-1:0]                 sup_solver_gear;
  logic                                              sup_solver_ready;
  logic                                              sup_og_compared;
  logic                                              sup_reg_window_done;
  logic                                              sup_reg_reject;
  logic                                              sup_reg_hold;
  logic           [     CAUSE_W-1:0]                 sup_reg_cause;
  logic           [       EXP_W-1:0]                 sup_reg_deriv_exp;
  logic                                              sup_reg_deriv_pos;
  logic           [       RES_W-1:0]                 sup_reg_residue;
  logic           [       EXP_W-1:0]                 sup_reg_power_exp;
  logic           [      GEAR_W-1:0]                 sup_reg_gear;
  logic                                              sup_reg_snapshot;
  logic                                              store_reg_saturate;
  logic                                              store_reg_rollback;

  // ==========================================================================
  // Capture and scheduler
  // ==========================================================================
  skw_capture #(
      .M(M),
      .N(N)
  ) u_capture (
      .clk_i                (clk_i),
      .rst_ni               (rst_sync_n),
      .adc_cap_word_i       (adc_skw_word_i),
      .adc_cap_valid_i      (adc_skw_valid_i),
      .adc_cap_early_i      (adc_skw_early_i),
      .cap_sched_lock       (cap_sched_lock),
      .sched_cap_rot_q      (sched_cap_rot_q),
      .sched_cap_skip_q     (sched_cap_skip_q),
      .sched_cap_skip_next_q(sched_cap_skip_next_q),
      .sched_cap_measured_q (sched_cap_measured_q),
      .sched_cap_out_en_q   (sched_cap_out_en_q),
      .sched_cap_bank_q     (sched_cap_bank_q),
      .sched_cap_rate_q     (sched_cap_rate_q),
      .cap_og_frame_q       (cap_og_frame_q),
      .cap_og_word_q        (cap_og_word_q),
      .cap_og_mark_q        (cap_og_mark_q),
      .cap_reg_missing      (cap_reg_missing),
      .cap_reg_et_err       (cap_reg_et_err),
      .cap_reg_rot_err      (cap_reg_rot_err),
      .cap_reg_rot_fault    (cap_reg_rot_fault),
      .cap_reg_lock_timeout (cap_reg_lock_timeout),
      .cap_sup_stats_valid  (cap_sup_stats_valid),
      .cap_sup_clip_count   (cap_sup_clip_count),
      .cap_sup_stuck        (cap_sup_stuck),
      .cap_sup_bad          (cap_sup_bad)
  );

  skw_sched #(
      .M(M)
  ) u_sched (
      .clk_i                (clk_i),
      .rst_ni               (rst_sync_n),
      .cap_sched_lock       (cap_sched_lock),
      .reg_sched_cfg        (reg_sched_cfg),
      .reg_loop_cfg         (reg_loop_cfg),
      .store_sched_swap     (store_sched_swap),
      .sched_div_skip_q     (skw_div_skip_o),
      .sched_reg_locked     (sched_reg_locked),
      .sched_reg_rot        (sched_reg_rot),
      .sched_reg_bank       (sched_reg_bank),
      .sched_store_decide   (sched_store_decide),
      .sched_store_swap     (sched_store_swap),
      .sched_cap_rot_q      (sched_cap_rot_q),
      .sched_cap_skip_q     (sched_cap_skip_q),
      .sched_cap_skip_next_q(sched_cap_skip_next_q),
      .sched_cap_measured_q (sched_cap_measured_q),
      .sched_cap_out_en_q   (sched_cap_out_en_q),
      .sched_cap_bank_q     (sched_cap_bank_q),
      .sched_cap_rate_q     (sched_cap_rate_q),
      .sched_loop_window_q  (sched_loop_window_q)
  );

  // ==========================================================================
  // Correction path
  // ==========================================================================
  skw_og_cal #(
      .M(M),
      .N(N)
  ) u_og_cal (
      .clk_i                 (clk_i),
      .rst_ni                (rst_sync_n),
      .cap_og_frame_q        (cap_og_frame_q),
      .cap_og_word_q         (cap_og_word_q),
      .bank_dp_coef          (bank_dp_coef),
      .og_coarse_frame_q     (og_coarse_frame_q),
      .og_coarse_y_q         (og_coarse_y_q),
      .sched_loop_window_q   (sched_loop_window_q),
      .sup_og_gear           (sup_solver_gear),
      .sup_og_compared       (sup_og_compared),
      .og_sup_done_q         (og_sup_done_q),
      .og_sup_power_exp_q    (og_sup_power_exp_q),
      .og_sup_norm_ofs_q     (og_sup_norm_ofs_q),
      .og_sup_norm_gain_q    (og_sup_norm_gain_q),
      .og_sup_ofs_dir_pos_q  (og_sup_ofs_dir_pos_q),
      .og_sup_gain_dir_pos_q (og_sup_gain_dir_pos_q),
      .og_store_ofs_update_q (og_store_ofs_update_q),
      .og_store_gain_update_q(og_store_gain_update_q)
  );

  skw_coarse_corr #(
      .M          (M),
      .N          (N),
      .THIRD_ORDER(THIRD_ORDER)
  ) u_coarse_corr (
      .clk_i              (clk_i),
      .rst_ni             (rst_sync_n),
      .og_coarse_frame_q  (og_coarse_frame_q),
      .og_coarse_y_q      (og_coarse_y_q),
      .bank_dp_coef       (bank_dp_coef),
      .coarse_fine_frame_q(coarse_fine_frame_q),
      .coarse_fine_y_q    (coarse_fine_y_q),
      .coarse_fine_yc_q   (coarse_fine_yc_q)
  );

  skw_fine_corr #(
      .M          (M),
      .N          (N),
      .THIRD_ORDER(THIRD_ORDER)
  ) u_fine_corr (
      .clk_i              (clk_i),
      .rst_ni             (rst_sync_n),
      .coarse_fine_frame_q(coarse_fine_frame_q),
      .coarse_fine_y_q    (coarse_fine_y_q),
      .coarse_fine_yc_q   (coarse_fine_yc_q),
      .bank_dp_coef       (bank_dp_coef),
      .fine_out_frame_q   (fine_out_frame_q),
      .fine_out_xf_q      (fine_out_xf_q),
      .fine_corr_yd_q     (fine_corr_yd_q)
  );

  skw_output #(
      .M(M),
      .N(N)
  ) u_output (
      .clk_i            (clk_i),
      .rst_ni           (rst_sync_n),
      .fine_out_frame_q (fine_out_frame_q),
      .fine_out_xf_q    (fine_out_xf_q),
      .axis_skw_tready_i(axis_skw_tready_i),
      .skw_axis_tdata_o (out_axis_tdata),
      .skw_axis_tuser_o (skw_axis_tuser_o),
      .skw_axis_tvalid_o(skw_axis_tvalid_o),
      .out_reg_overflow (out_reg_overflow),
      .out_corr_frame_q (out_corr_frame_q),
      .out_corr_sample_q(out_corr_sample_q)
  );

  assign skw_axis_tdata_o = out_axis_tdata;

  // ==========================================================================
  // Calibration loop
  // ==========================================================================
  skw_corr_bank #(
      .M(M),
      .N(N)
  ) u_corr_bank (
      .clk_i              (clk_i),
      .rst_ni             (rst_sync_n),
      .out_corr_frame_q   (out_corr_frame_q),
      .out_corr_sample_q  (out_corr_sample_q),
      .fine_corr_yd_q     (fine_corr_yd_q),
      .corr_solver_valid_q(corr_solver_valid_q),
      .corr_solver_sum_q  (corr_solver_sum_q),
      .corr_solver_deriv_q(corr_solver_deriv_q)
  );

  skw_solver #(
      .M(M),
      .N(N)
  ) u_solver (
      .clk_i                 (clk_i),
      .rst_ni                (rst_sync_n),
      .corr_solver_valid_q   (corr_solver_valid_q),
      .corr_solver_sum_q     (corr_solver_sum_q),
      .corr_solver_deriv_q   (corr_solver_deriv_q),
      .sched_loop_window_q   (sched_loop_window_q),
      .sup_solver_gear       (sup_solver_gear),
      .sup_solver_ready      (sup_solver_ready),
      .solver_sup_done_q     (solver_sup_done_q),
      .solver_sup_deriv_pos_q(solver_sup_deriv_pos_q),
      .solver_sup_deriv_exp_q(solver_sup_deriv_exp_q),
      .solver_sup_residue_q  (solver_sup_residue_q),
      .solver_sup_dir_pos_q  (solver_sup_dir_pos_q),
      .solver_sup_gap_q      (solver_sup_gap_q),
      .solver_sup_near_q     (solver_sup_near_q),
      .solver_store_update_q (solver_store_update_q)
  );

  skw_supervisor #(
      .M(M),
      .N(N)
  ) u_supervisor (
      .clk_i                 (clk_i),
      .rst_ni                (rst_sync_n),
      .sched_store_decide    (sched_store_decide),
      .sched_loop_window_q   (sched_loop_window_q),
      .reg_store_load_pending(reg_store_load_pending),
      .store_reg_load_done   (store_reg_load_done),
      .cap_sup_stats_valid   (cap_sup_stats_valid),
      .cap_sup_clip_count    (cap_sup_clip_count),
      .cap_sup_stuck         (cap_sup_stuck),
      .cap_sup_bad           (cap_sup_bad),
      .cap_reg_rot_fault     (cap_reg_rot_fault),
      .solver_sup_done_q     (solver_sup_done_q),
      .solver_sup_deriv_pos_q(solver_sup_deriv_pos_q),
      .solver_sup_dir_pos_q  (solver_sup_dir_pos_q),
      .solver_sup_gap_q      (solver_sup_gap_q),
      .solver_sup_near_q     (solver_sup_near_q),
      .solver_sup_deriv_exp_q(solver_sup_deriv_exp_q),
      .solver_sup_residue_q  (solver_sup_residue_q),
      .og_sup_done_q         (og_sup_done_q),
      .og_sup_power_exp_q    (og_sup_power_exp_q),
      .og_sup_norm_ofs_q     (og_sup_norm_ofs_q),
      .og_sup_norm_gain_q    (og_sup_norm_gain_q),
      .og_sup_ofs_dir_pos_q  (og_sup_ofs_dir_pos_q),
      .og_sup_gain_dir_pos_q (og_sup_gain_dir_pos_q),
      .store_sup_saturate    (store_sup_saturate),
      .sup_store_decision_q  (sup_store_decision_q),
      .sup_solver_gear       (sup_solver_gear),
      .sup_solver_ready      (sup_solver_ready),
      .sup_og_compared       (sup_og_compared),
      .sup_reg_window_done   (sup_reg_window_done),
      .sup_reg_reject        (sup_reg_reject),
      .sup_reg_hold          (sup_reg_hold),
      .sup_reg_cause         (sup_reg_cause),
      .sup_reg_deriv_exp     (sup_reg_deriv_exp),
      .sup_reg_deriv_pos     (sup_reg_deriv_pos),
      .sup_reg_residue       (sup_reg_residue),
      .sup_reg_power_exp     (sup_reg_power_exp),
      .sup_reg_gear          (sup_reg_gear),
      .sup_reg_snapshot      (sup_reg_snapshot)
  );

  // ==========================================================================
  // Registers, coefficient store and banks
  // ==========================================================================
  skw_regfile #(
      .M          (M),
      .N          (N),
      .THIRD_ORDER(THIRD_ORDER)
  ) u_regfile (
      .clk_i                 (clk_i),
      .rst_ni                (rst_sync_n),
      .apb_skw_psel_i        (apb_skw_psel_i),
      .apb_skw_penable_i     (apb_skw_penable_i),
      .apb_skw_pwrite_i      (apb_skw_pwrite_i),
      .apb_skw_paddr_i       (apb_skw_paddr_i),
      .apb_skw_pwdata_i      (apb_skw_pwdata_i),
      .apb_skw_pstrb_i       (apb_skw_pstrb_i),
      .skw_apb_prdata_o      (skw_apb_prdata_o),
      .skw_apb_pready_o      (skw_apb_pready_o),
      .skw_apb_pslverr_o     (skw_apb_pslverr_o),
      .skw_irq_o             (skw_irq_o),
      .reg_sched_cfg         (reg_sched_cfg),
      .reg_loop_cfg          (reg_loop_cfg),
      .sched_reg_locked      (sched_reg_locked),
      .sched_reg_rot         (sched_reg_rot),
      .sched_reg_bank        (sched_reg_bank),
      .cap_reg_missing       (cap_reg_missing),
      .cap_reg_et_err        (cap_reg_et_err),
      .cap_reg_rot_err       (cap_reg_rot_err),
      .cap_reg_rot_fault     (cap_reg_rot_fault),
      .cap_reg_lock_timeout  (cap_reg_lock_timeout),
      .out_reg_overflow      (out_reg_overflow),
      .reg_store_load_pending(reg_store_load_pending),
      .store_reg_load_taken  (store_reg_load_taken),
      .reg_store_stage_skew  (reg_store_stage_skew),
      .reg_store_stage_ofs   (reg_store_stage_ofs),
      .reg_store_stage_gain  (reg_store_stage_gain),
      .store_reg_load_done   (store_reg_load_done),
      .store_reg_load_refused(store_reg_load_refused),
      .store_reg_snap        (store_reg_snap),
      .bank_reg_coef         (bank_dp_coef),
      .sup_reg_window_done   (sup_reg_window_done),
      .sup_reg_reject        (sup_reg_reject),
      .sup_reg_hold          (sup_reg_hold),
      .sup_reg_cause         (sup_reg_cause),
      .sup_reg_deriv_exp     (sup_reg_deriv_exp),
      .sup_reg_deriv_pos     (sup_reg_deriv_pos),
      .sup_reg_residue       (sup_reg_residue),
      .sup_reg_power_exp     (sup_reg_power_exp),
      .sup_reg_gear          (sup_reg_gear),
      .sup_reg_snapshot      (sup_reg_snapshot),
      .store_reg_saturate    (store_reg_saturate),
      .store_reg_rollback    (store_reg_rollback)
  );

  skw_coef_store #(
      .M          (M),
      .THIRD_ORDER(THIRD_ORDER)
  ) u_coef_store (
      .clk_i                 (clk_i),
      .rst_ni                (rst_sync_n),
      .sched_store_decide    (sched_store_decide),
      .sched_store_swap      (sched_store_swap),
      .sched_reg_bank        (sched_reg_bank),
      .store_sched_swap      (store_sched_swap),
      .reg_store_load_pending(reg_store_load_pending),
      .reg_store_stage_skew  (reg_store_stage_skew),
      .reg_store_stage_ofs   (reg_store_stage_ofs),
      .reg_store_stage_gain  (reg_store_stage_gain),
      .store_reg_load_taken  (store_reg_load_taken),
      .store_reg_load_done   (store_reg_load_done),
      .store_reg_load_refused(store_reg_load_refused),
      .store_reg_snap        (store_reg_snap),
      .solver_store_update_q (solver_store_update_q),
      .solver_sup_done_q     (solver_sup_done_q),
      .og_store_ofs_update_q (og_store_ofs_update_q),
      .og_store_gain_update_q(og_store_gain_update_q),
      .og_sup_done_q         (og_sup_done_q),
      .store_sup_saturate    (store_sup_saturate),
      .sup_store_decision_q  (sup_store_decision_q),
      .store_reg_saturate    (store_reg_saturate),
      .store_reg_rollback    (store_reg_rollback),
      .store_bank_we         (store_bank_we),
      .store_bank_sel        (store_bank_sel),
      .store_bank_index      (store_bank_index),
      .store_bank_entry      (store_bank_entry)
  );

  skw_coef_banks #(
      .M(M)
  ) u_coef_banks (
      .clk_i           (clk_i),
      .rst_ni          (rst_sync_n),
      .store_bank_we   (store_bank_we),
      .store_bank_sel  (store_bank_sel),
      .store_bank_index(store_bank_index),
      .store_bank_entry(store_bank_entry),
      .bank_dp_coef    (bank_dp_coef)
  );

endmodule
