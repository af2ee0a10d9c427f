// ============================================================================
// skw_supervisor.sv : window acceptance, agreement check and residue watch
// ============================================================================
module skw_supervisor
  import skw_pkg::*;
#(
    parameter int M = 16,
    parameter int N = 12
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // window timing and settings
    input  logic                             sched_store_decide,
    // The supervisor reads neither the window length nor the offset and gain steps
    // verilator lint_off UNUSEDSIGNAL
    input  skw_window_t                      sched_loop_window_q,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                             reg_store_load_pending,
    input  logic                             store_reg_load_done,
    // capture statistics
    input  logic                             cap_sup_stats_valid,
    input  logic          [CLIP_COUNT_W-1:0] cap_sup_clip_count,
    input  logic          [           M-1:0] cap_sup_stuck,
    input  logic                             cap_sup_bad,
    input  logic                             cap_reg_rot_fault,
    // window results
    // The done flags are read by the bound checker only.
    // verilator lint_off UNUSEDSIGNAL
    input  logic                             solver_sup_done_q,
    input  logic                             og_sup_done_q,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                             solver_sup_deriv_pos_q,
    input  logic                             solver_sup_dir_pos_q,
    input  logic          [       EXP_W-1:0] solver_sup_deriv_exp_q,
    input  logic          [       RES_W-1:0] solver_sup_residue_q,
    input  logic signed   [ POWER_EXP_W-1:0] og_sup_power_exp_q,
    input  logic          [      NORM_W-1:0] og_sup_norm_ofs_q,
    input  logic          [      NORM_W-1:0] og_sup_norm_gain_q,
    input  logic          [    LOOP_NUM-1:0] store_sup_saturate,
    // verdict and feedback
    output skw_decision_t                    sup_store_decision_q,
    output logic          [      GEAR_W-1:0] sup_solver_gear,
    output logic                             sup_solver_ready,
    // registers
    output logic                             sup_reg_window_done,
    output logic                             sup_reg_reject,
    output logic                             sup_reg_hold,
    output logic          [     CAUSE_W-1:0] sup_reg_cause,
    output logic          [       EXP_W-1:0] sup_reg_deriv_exp,
    output logic                             sup_reg_deriv_pos,
    output logic          [       RES_W-1:0] sup_reg_residue,
    output logic          [       EXP_W-1:0] sup_reg_power_exp,
    output logic          [      GEAR_W-1:0] sup_reg_gear,
    output logic                             sup_reg_snapshot
);

  // ==========================================================================
  // Parameters
  // ==========================================================================
  // verilog_format: off
  localparam int GEAR_MAX      = (1 << GEAR_W) - 1;
  localparam int GEAR_RUN_W    = RUN_LEN_W + GEAR_MAX;
  localparam int AGREE_MAX     = (1 << SHIFT_W) - 1;
  localparam int GROWTH_MAX    = (1 << GROWTH_W) - 1;
  localparam int BOUND_W       = NORM_W + AGREE_MAX;
  localparam int GROWN_W       = REF_W + GROWTH_MAX;
  localparam int DIFF_W        = REF_W + 1;
  localparam int RISE_RUN_W    = RUN_LEN_W + 1;
  localparam int POWER_EXP_MAX = 2 * N + 2;
  localparam int POWER_EXP_MIN = -(LOG2_L_MAX + $clog2(M));
  localparam int GUARD_SCALE   = 8;
  // verilog_format: on

  // power exponent range within DIAG_POWER
  if ((POWER_EXP_MAX >= (1 << (EXP_W - 1))) || (POWER_EXP_MIN < -(1 << (EXP_W - 1))))
  begin : g_power_exp_error
    $fatal(1, "power exponent range exceeds %0d bits", EXP_W);
  end

  typedef logic [LOOP_NUM-1:0][NORM_W-1:0] norm_set_t;

  // the offset and gain steps are fields of the same settings word
  // verilator lint_off UNUSEDSIGNAL
  skw_loop_cfg_t                cfg;
  // verilator lint_on UNUSEDSIGNAL
  logic                         any_loop_en;
  logic          [LOOP_NUM-1:0] loop_en;
  norm_set_t                    norm_now;

  assign cfg         = sched_loop_window_q.loop;
  assign any_loop_en = cfg.skew_en || cfg.ofs_en || cfg.gain_en;

  always_comb begin
    loop_en[LOOP_SKEW]  = cfg.skew_en;
    loop_en[LOOP_OFS]   = cfg.ofs_en;
    loop_en[LOOP_GAIN]  = cfg.gain_en;
    norm_now[LOOP_SKEW] = solver_sup_residue_q;
    norm_now[LOOP_OFS]  = og_sup_norm_ofs_q;
    norm_now[LOOP_GAIN] = og_sup_norm_gain_q;
  end

  // ==========================================================================
  // Capture statistics
  // ==========================================================================
  logic [CLIP_COUNT_W-1:0] stat_clip_count_q;
  logic                    stat_stuck_q;
  logic                    stat_bad_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_clip_count_q <= '0;
      stat_stuck_q      <= 1'b0;
      stat_bad_q        <= 1'b0;
    end else if (cap_sup_stats_valid) begin
      stat_clip_count_q <= cap_sup_clip_count;
      stat_stuck_q      <= |cap_sup_stuck;
      stat_bad_q        <= cap_sup_bad;
    end
  end

  // ==========================================================================
  // Reject causes
  // ==========================================================================
  // The compares are registered in every clock, which is safe because each
  // result is stable from 8 clocks before the decision. The rotation fault
  // alone is taken live in the decision clock.
  logic signed [POWER_EXP_W-1:0] power_min;
  logic                          low_power;
  logic                          clip_excess;
  logic                          deriv_low;
  logic                          deriv_high;
  logic                          deriv_bad;
  logic                          low_power_q;
  logic                          clip_q;
  logic                          deriv_q;

  assign power_min   = POWER_EXP_W'({1'b0, cfg.pwr_min_exp});
  assign low_power   = og_sup_power_exp_q < power_min;
  assign clip_excess = stat_clip_count_q > CLIP_COUNT_W'(cfg.clip_max);
  assign deriv_low   = solver_sup_deriv_exp_q < cfg.dexp_min;
  assign deriv_high  = solver_sup_deriv_exp_q > cfg.dexp_max;
  assign deriv_bad   = !solver_sup_deriv_pos_q || deriv_low || deriv_high;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_power_q <= 1'b0;
      clip_q      <= 1'b0;
      deriv_q     <= 1'b0;
    end else begin
      low_power_q <= low_power;
      clip_q      <= clip_excess;
      deriv_q     <= deriv_bad;
    end
  end

  // ==========================================================================
  // Rates left out of the agreement check
  // ==========================================================================
  // The miss counts change only at a decision, so the comparison with
  // HOLD_LIMIT is registered from them well before the next one.
  logic [RATE_NUM-1:0][MISS_COUNT_W-1:0] miss_count_q;
  logic [RATE_NUM-1:0]                   left_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_out_q <= '0;
    end else begin
      for (int r = 0; r < RATE_NUM; r++) begin
        left_out_q[r] <= (cfg.hold_limit != '0) && (miss_count_q[r] >= cfg.hold_limit);
      end
    end
  end

  // ==========================================================================
  // Agreement check
  // ==========================================================================
  norm_set_t [RATE_NUM-1:0]                         history_norm_q;
  logic      [RATE_NUM-1:0]                         history_valid_q;
  logic      [RATE_NUM-1:0]                         history_valid;
  logic      [  RATE_W-1:0]                         rate;
  logic      [         1:0][RATE_W-1:0]             other_rate;
  logic      [         1:0]                         other_left_out;
  logic      [LOOP_NUM-1:0][       1:0]             bound_over_q;
  logic      [LOOP_NUM-1:0][       1:0][NORM_W-1:0] bound_low_q;
  logic      [LOOP_NUM-1:0]                         agree_q;

  // entries of the two other rates
  assign rate          = sched_loop_window_q.rate;
  assign other_rate[0] = (rate == RATE_W'(0)) ? RATE_W'(1) : RATE_W'(0);
  assign other_rate[1] = (rate == RATE_W'(2)) ? RATE_W'(1) : RATE_W'(2);
  assign history_valid = sched_loop_window_q.restart ? '0 : history_valid_q;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      other_left_out[k] = left_out_q[other_rate[k]];
    end
  end

  // entry norm << AGREE_SHIFT as overflow and low word
  for (genvar l = 0; l < LOOP_NUM; l++) begin : g_agree_loop
    logic [1:0] bound_ok;

    for (genvar k = 0; k < 2; k++) begin : g_other
      logic [BOUND_W-1:0] bound;

      assign bound = BOUND_W'(history_norm_q[other_rate[k]][l]) << cfg.agree_shift;
      assign bound_ok[k] = other_left_out[k] || (history_valid[other_rate[k]] &&
          (bound_over_q[l][k] || (norm_now[l] <= bound_low_q[l][k])));

      always_ff @(posedge clk_i) begin
        bound_over_q[l][k] <= |bound[BOUND_W-1:NORM_W];
        bound_low_q[l][k]  <= bound[NORM_W-1:0];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        agree_q[l] <= 1'b0;
      end else begin
        agree_q[l] <= !sched_loop_window_q.intv_en || (&bound_ok);
      end
    end
  end

  // ==========================================================================
  // Residue comparisons
  // ==========================================================================
  // R = RES << REF_FRAC has REF_FRAC zero bits, so R > X holds exactly when
  // RES > (X >> REF_FRAC), and each bound is compared above its fraction.
  logic        [  RES_W-1:0] residue;
  logic        [  REF_W-1:0] residue_scaled;
  logic        [  REF_W-1:0] ref_q;
  logic                      ref_grown_over_q;
  logic        [  RES_W-1:0] ref_grown_low_q;
  logic signed [ DIFF_W-1:0] ref_diff_q;
  // the fraction bits of the bounds only carry into the compared part
  // verilator lint_off UNUSEDSIGNAL
  logic        [GROWN_W-1:0] ref_grown;
  logic        [    REF_W:0] ref_climb_q;
  logic        [    REF_W:0] ref_rise_q;
  // verilator lint_on UNUSEDSIGNAL
  logic                      res_jump_q;
  logic                      res_good_q;
  logic                      res_not_below_q;
  logic                      res_climb_q;
  logic                      res_rise_q;

  assign residue        = solver_sup_residue_q;
  assign residue_scaled = {residue, REF_FRAC'(0)};
  assign ref_grown      = GROWN_W'(ref_q) << cfg.growth_shift;

  // REF << GROWTH_SHIFT, R - REF, REF + (REF >> 3) and REF + (REF >> 1)
  always_ff @(posedge clk_i) begin
    ref_grown_over_q <= |ref_grown[GROWN_W-1:REF_W];
    ref_grown_low_q  <= ref_grown[REF_W-1:REF_FRAC];
    ref_diff_q       <= $signed({1'b0, residue_scaled}) - $signed({1'b0, ref_q});
    ref_climb_q      <= {1'b0, ref_q} + {4'b0000, ref_q[REF_W-1:3]};
    ref_rise_q       <= {1'b0, ref_q} + {2'b00, ref_q[REF_W-1:1]};
  end

  // jump, good, not-below, climb and rise flags
  // The flags are pipeline registers of the compares above, loaded in every
  // clock and read only at a decision, so they carry no reset.
  always_ff @(posedge clk_i) begin
    res_jump_q      <= !ref_grown_over_q && (residue > ref_grown_low_q);
    res_good_q      <= ({1'b0, residue} <= ref_q[REF_W-1:REF_FRAC-1]);
    res_not_below_q <= !ref_diff_q[DIFF_W-1];
    res_climb_q     <= ({1'b0, residue} > ref_climb_q[REF_W:REF_FRAC]);
    res_rise_q      <= ({1'b0, residue} > ref_rise_q[REF_W:REF_FRAC]);
  end

  // ==========================================================================
  // REF step toward R
  // ==========================================================================
  // A positive R - REF is raised by 2^REF_SHIFT - 1 before the shift, so the
  // step rounds toward R. Either way the new REF lies between REF and R and
  // fits REF_W.
  logic                     ref_raise_q;
  logic        [ REF_W-1:0] ref_round_mask;
  logic        [   REF_W:0] ref_diff_up_q;
  logic        [DIFF_W-1:0] ref_step_up;
  logic signed [DIFF_W-1:0] ref_step_down;
  logic        [ REF_W-1:0] ref_step_q;
  logic        [ REF_W-1:0] ref_average_q;

  assign ref_round_mask = ~({REF_W{1'b1}} << cfg.ref_shift);
  assign ref_step_up    = ref_diff_up_q >> cfg.ref_shift;
  assign ref_step_down  = ref_diff_q >>> cfg.ref_shift;

  // R > REF and R - REF + 2^REF_SHIFT - 1
  always_ff @(posedge clk_i) begin
    ref_raise_q   <= !ref_diff_q[DIFF_W-1] && (|ref_diff_q);
    ref_diff_up_q <= {1'b0, ref_diff_q[REF_W-1:0]} + {1'b0, ref_round_mask};
  end

  always_ff @(posedge clk_i) begin
    ref_step_q    <= REF_W'(ref_raise_q ? ref_step_up : ref_step_down);
    ref_average_q <= ref_q + ref_step_q;
  end

  // ==========================================================================
  // Growth agreement
  // ==========================================================================
  // An applied skew update with intervention enabled agreed with every entry
  // that is not left out, so the entries compared here are valid.
  logic [BOUND_W-1:0] res_bound;
  logic               res_bound_over_q;
  logic [ NORM_W-1:0] res_bound_low_q;
  logic [        1:0] res_bound_ok;
  logic               res_steady_q;

  assign res_bound = BOUND_W'(residue) << cfg.agree_shift;

  // RES << AGREE_SHIFT as overflow and low word
  always_ff @(posedge clk_i) begin
    res_bound_over_q <= |res_bound[BOUND_W-1:NORM_W];
    res_bound_low_q  <= res_bound[NORM_W-1:0];
  end

  // other skew norms within the bound
  for (genvar k = 0; k < 2; k++) begin : g_res_other
    assign res_bound_ok[k] = other_left_out[k] || res_bound_over_q ||
        (history_norm_q[other_rate[k]][LOOP_SKEW] <= res_bound_low_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_steady_q <= 1'b0;
    end else begin
      res_steady_q <= !sched_loop_window_q.intv_en || (&res_bound_ok);
    end
  end

  // ==========================================================================
  // Gear run limit
  // ==========================================================================
  // GEAR_RUN << gear is kept at full width for any 4-bit gear. Gear and run
  // change only at a decision or a carried-out load, so the comparison is
  // registered from them well before the next decision.
  logic [    GEAR_W-1:0] gear_q;
  logic [    GEAR_W-1:0] gear_base;
  logic [GEAR_RUN_W-1:0] gear_run_q;
  logic [GEAR_RUN_W-1:0] gear_run_base;
  logic [GEAR_RUN_W-1:0] gear_limit;
  logic [GEAR_RUN_W-1:0] gear_limit_q;
  logic [  GEAR_RUN_W:0] gear_count_q;
  logic                  gear_reach_q;

  // a STEP change returns the gear and its run to zero before the window's solve
  assign gear_base     = sched_loop_window_q.step_changed ? '0 : gear_q;
  assign gear_run_base = sched_loop_window_q.step_changed ? '0 : gear_run_q;
  assign gear_limit    = GEAR_RUN_W'(cfg.gear_run) << gear_base;

  // limit and run after one more window
  always_ff @(posedge clk_i) begin
    gear_limit_q <= gear_limit;
    gear_count_q <= {1'b0, gear_run_base} + 1'b1;
  end

  // run at its limit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gear_reach_q <= 1'b0;
    end else begin
      gear_reach_q <= gear_count_q >= {1'b0, gear_limit_q};
    end
  end

  // ==========================================================================
  // Snapshot guard bound, level and limit
  // ==========================================================================
  // SNAP_RES << (REF_FRAC + 1) has REF_FRAC + 1 zero bits, so the bits of REF
  // below them compare as one sticky bit. REF, SNAP_RES and the guard count
  // change only at a decision or a carried-out load, so the comparisons and
  // the rounded level are registered from them well before the next decision.
  logic [  RES_W-1:0] snap_res_q;
  logic               guard_q;
  logic [GUARD_W-1:0] guard_count_q;
  logic [GUARD_W-1:0] guard_count_up_q;
  logic [GUARD_W-1:0] guard_limit_q;
  logic               guard_full_q;
  logic               guard_reach_q;
  logic               ref_guard_ok_q;
  logic [  RES_W-1:0] ref_level_q;

  // REF <= SNAP_RES << (REF_FRAC + 1)
  always_ff @(posedge clk_i) begin
    ref_guard_ok_q <= ({1'b0, ref_q[REF_W-1:REF_FRAC+1], |ref_q[REF_FRAC:0]} <= {snap_res_q, 1'b0});
  end

  // REF rounded up to an integer, limited to 32 bits
  always_ff @(posedge clk_i) begin
    if (&ref_q[REF_W-1:REF_FRAC]) begin
      ref_level_q <= ref_q[REF_W-1:REF_FRAC];
    end else begin
      ref_level_q <= ref_q[REF_W-1:REF_FRAC] + RES_W'(|ref_q[REF_FRAC-1:0]);
    end
  end

  // count after one more window and 8 << REF_SHIFT
  always_ff @(posedge clk_i) begin
    guard_count_up_q <= guard_count_q + 1'b1;
    guard_limit_q    <= GUARD_W'(GUARD_SCALE) << cfg.ref_shift;
  end

  // count at its limit with and without one more window
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      guard_full_q  <= 1'b0;
      guard_reach_q <= 1'b0;
    end else begin
      guard_full_q  <= guard_count_q >= guard_limit_q;
      guard_reach_q <= guard_count_up_q >= guard_limit_q;
    end
  end

  // ==========================================================================
  // Verdict
  // ==========================================================================
  logic [REJECT_CAUSES-1:0] reject_cause;
  logic                     accepted;
  logic [     LOOP_NUM-1:0] hold;
  logic [     LOOP_NUM-1:0] apply_ready;
  logic [     LOOP_NUM-1:0] apply_held;
  logic [     LOOP_NUM-1:0] apply;
  logic                     skew_ready;
  logic                     skew_applied;
  logic                     skew_held;
  logic                     loops_open;

  always_comb begin
    reject_cause[CAUSE_BAD_FRAME]  = stat_bad_q;
    reject_cause[CAUSE_ROTATION]   = cap_reg_rot_fault;
    reject_cause[CAUSE_LOW_POWER]  = low_power_q;
    reject_cause[CAUSE_CLIP]       = clip_q;
    reject_cause[CAUSE_STUCK]      = stat_stuck_q;
    reject_cause[CAUSE_DERIVATIVE] = deriv_q;
  end

  assign accepted     = !(|reject_cause);
  assign hold         = accepted ? ~agree_q : '0;
  assign loops_open   = accepted && !reg_store_load_pending && !cfg.freeze && any_loop_en;

  // apply or hold on saturation
  assign apply_ready  = (loops_open ? loop_en : '0) & agree_q;
  assign apply_held   = apply_ready & store_sup_saturate;
  assign apply        = apply_ready & ~store_sup_saturate;
  assign skew_ready   = apply_ready[LOOP_SKEW];
  assign skew_applied = apply[LOOP_SKEW];
  assign skew_held    = apply_held[LOOP_SKEW];

  // ==========================================================================
  // Residue watch
  // ==========================================================================
  logic [     REF_W-1:0] ref_next;
  logic                  ref_valid_q;
  logic                  ref_valid_next;
  logic [ RUN_LEN_W-1:0] good_run_q;
  logic [ RUN_LEN_W-1:0] good_run_next;
  logic [ RUN_LEN_W-1:0] growth_run_q;
  logic [ RUN_LEN_W-1:0] growth_run_next;
  logic [RISE_RUN_W-1:0] rise_run_q;
  logic [RISE_RUN_W-1:0] rise_run_next;
  logic [ RUN_LEN_W-1:0] saturate_run_q;
  logic [ RUN_LEN_W-1:0] saturate_run_next;
  logic [GEAR_RUN_W-1:0] gear_run_next;
  logic [    GEAR_W-1:0] gear_next;
  logic [   RUN_LEN_W:0] good_count;
  logic [   RUN_LEN_W:0] growth_count;
  logic [  RISE_RUN_W:0] rise_count;
  logic [  RISE_RUN_W:0] rise_limit;
  logic [   RUN_LEN_W:0] saturate_count;
  logic [      GEAR_W:0] shift_sum;
  logic                  growth;
  logic                  climb;
  logic                  rise;
  logic                  good;
  logic                  growth_reach;
  logic                  rise_reach;
  logic                  saturate_reach;
  logic                  snapshot;
  logic                  rollback;
  logic                  climb_window;

  assign growth         = res_jump_q && solver_sup_dir_pos_q && res_steady_q;
  assign climb          = res_climb_q && solver_sup_dir_pos_q;
  assign rise           = climb && res_rise_q;
  assign good           = res_good_q && !climb && (!guard_q || ref_guard_ok_q);
  assign good_count     = good ? ({1'b0, good_run_q} + 1'b1) : '0;
  assign growth_count   = growth ? ({1'b0, growth_run_q} + 1'b1) : '0;
  assign rise_count     = rise ? ({1'b0, rise_run_q} + 1'b1) : '0;
  assign rise_limit     = {1'b0, cfg.roll_run, 1'b0};
  assign growth_reach   = growth && (growth_count >= {1'b0, cfg.roll_run});
  assign rise_reach     = rise && (rise_count >= rise_limit);
  assign saturate_count = {1'b0, saturate_run_q} + 1'b1;
  assign saturate_reach = skew_held && (saturate_count >= {1'b0, cfg.roll_run});
  assign shift_sum      = {1'b0, cfg.skew_shift} + {1'b0, gear_base};

  always_comb begin
    ref_next        = ref_q;
    ref_valid_next  = ref_valid_q;
    good_run_next   = good_run_q;
    growth_run_next = growth_run_q;
    rise_run_next   = rise_run_q;
    gear_run_next   = gear_run_base;
    gear_next       = gear_base;
    snapshot        = 1'b0;
    rollback        = 1'b0;
    climb_window    = 1'b0;

    if (skew_applied) begin
      if (!ref_valid_q) begin
        ref_next       = residue_scaled;
        ref_valid_next = 1'b1;
      end else if (res_jump_q && !growth) begin
        ref_next        = residue_scaled;
        good_run_next   = '0;
        growth_run_next = '0;
        rise_run_next   = '0;
      end else begin
        // good run and snapshot
        climb_window    = climb;
        snapshot        = good && (good_count >= {1'b0, cfg.snap_run});
        good_run_next   = snapshot ? '0 : good_count[RUN_LEN_W-1:0];

        // growth and rise runs and rollback
        rollback        = growth_reach || rise_reach;
        growth_run_next = rollback ? '0 : growth_count[RUN_LEN_W-1:0];
        rise_run_next   = rollback ? '0 : rise_count[RISE_RUN_W-1:0];

        // gear run and gear
        if (!growth && res_not_below_q) begin
          if (gear_reach_q) begin
            gear_run_next = '0;
            if (shift_sum < {1'b0, cfg.skew_shift_max}) begin
              gear_next = gear_base + 1'b1;
            end
          end else begin
            gear_run_next = gear_count_q[GEAR_RUN_W-1:0];
          end
        end

        ref_next = ref_average_q;
      end
    end

    if (saturate_reach) begin
      rollback = 1'b1;
    end

    if (rollback) begin
      ref_valid_next  = 1'b0;
      good_run_next   = '0;
      growth_run_next = '0;
      rise_run_next   = '0;
      gear_next       = '0;
      gear_run_next   = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_q        <= '0;
      ref_valid_q  <= 1'b0;
      good_run_q   <= '0;
      growth_run_q <= '0;
      rise_run_q   <= '0;
      gear_run_q   <= '0;
      gear_q       <= '0;
    end else if (sched_store_decide) begin
      ref_q        <= ref_next;
      ref_valid_q  <= ref_valid_next;
      good_run_q   <= good_run_next;
      growth_run_q <= growth_run_next;
      rise_run_q   <= rise_run_next;
      gear_run_q   <= gear_run_next;
      gear_q       <= gear_next;
    end else if (store_reg_load_done) begin
      ref_valid_q  <= 1'b0;
      good_run_q   <= '0;
      growth_run_q <= '0;
      rise_run_q   <= '0;
      gear_run_q   <= '0;
      gear_q       <= '0;
    end
  end

  // ==========================================================================
  // Saturation run
  // ==========================================================================
  always_comb begin
    saturate_run_next = saturate_run_q;
    if (skew_applied || rollback) begin
      saturate_run_next = '0;
    end else if (skew_held) begin
      saturate_run_next = saturate_count[RUN_LEN_W-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      saturate_run_q <= '0;
    end else if (sched_store_decide) begin
      saturate_run_q <= saturate_run_next;
    end else if (store_reg_load_done) begin
      saturate_run_q <= '0;
    end
  end

  // ==========================================================================
  // Snapshot guard
  // ==========================================================================
  // The guard clears its count whenever it turns off, so the count is zero
  // while the guard is off. A window that sets or restarts REF is never a
  // climb window. A climb window adds nothing to the count but still ends a
  // guard whose limit was lowered to the count or below. A rollback restarts
  // the guard even in the window whose count reaches the limit.
  logic [  RES_W-1:0] snap_res_next;
  logic               guard_next;
  logic [GUARD_W-1:0] guard_count_next;

  always_comb begin
    snap_res_next    = snap_res_q;
    guard_next       = guard_q;
    guard_count_next = guard_count_q;

    if (snapshot) begin
      snap_res_next = ref_level_q;
    end

    if (skew_applied && guard_q) begin
      if (snapshot || (climb_window ? guard_full_q : guard_reach_q)) begin
        guard_next       = 1'b0;
        guard_count_next = '0;
      end else if (!climb_window) begin
        guard_count_next = guard_count_up_q;
      end
    end

    if (rollback) begin
      guard_next       = 1'b1;
      guard_count_next = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_res_q    <= '0;
      guard_q       <= 1'b0;
      guard_count_q <= '0;
    end else if (sched_store_decide) begin
      snap_res_q    <= snap_res_next;
      guard_q       <= guard_next;
      guard_count_q <= guard_count_next;
    end else if (store_reg_load_done) begin
      snap_res_q    <= '0;
      guard_q       <= 1'b0;
      guard_count_q <= '0;
    end
  end

  // ==========================================================================
  // Miss counts
  // ==========================================================================
  // Loads, rollbacks and settings changes leave the counts alone, because the
  // input, not the loop, starves a rate.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      miss_count_q <= '0;
    end else if (sched_store_decide) begin
      for (int r = 0; r < RATE_NUM; r++) begin
        if (rate == RATE_W'(r)) begin
          if (accepted) begin
            miss_count_q[r] <= '0;
          end else if (miss_count_q[r] != '1) begin
            miss_count_q[r] <= miss_count_q[r] + 1'b1;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Agreement history
  // ==========================================================================
  // An accepted window writes its entry even under FREEZE, a pending load or
  // disabled loops. A rollback, a carried-out load and a settings change clear
  // every entry.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_valid_q <= '0;
    end else if (sched_store_decide) begin
      for (int r = 0; r < RATE_NUM; r++) begin
        if (rollback) begin
          history_valid_q[r] <= 1'b0;
        end else if (accepted && (rate == RATE_W'(r))) begin
          history_valid_q[r] <= 1'b1;
        end else begin
          history_valid_q[r] <= history_valid[r];
        end
      end
    end else if (store_reg_load_done) begin
      history_valid_q <= '0;
    end
  end

  // Entries need no reset because every use is qualified by the valid flags.
  always_ff @(posedge clk_i) begin
    if (sched_store_decide && accepted) begin
      for (int r = 0; r < RATE_NUM; r++) begin
        if (rate == RATE_W'(r)) begin
          history_norm_q[r] <= norm_now;
        end
      end
    end
  end

  // ==========================================================================
  // Decision and register outputs
  // ==========================================================================
  skw_decision_t verdict;

  always_comb begin
    verdict          = '0;
    verdict.valid    = !reg_store_load_pending;
    verdict.rollback = rollback;
    verdict.snapshot = snapshot;
    verdict.saturate = !rollback && (|apply_held);
    verdict.skew     = !rollback && apply[LOOP_SKEW];
    verdict.ofs      = !rollback && apply[LOOP_OFS];
    verdict.gain     = !rollback && apply[LOOP_GAIN];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sup_store_decision_q <= '0;
      sup_solver_ready     <= 1'b0;
      sup_reg_window_done  <= 1'b0;
      sup_reg_reject       <= 1'b0;
      sup_reg_hold         <= 1'b0;
      sup_reg_snapshot     <= 1'b0;
    end else begin
      sup_store_decision_q <= sched_store_decide ? verdict : '0;
      sup_solver_ready     <= sched_store_decide && skew_ready;
      sup_reg_window_done  <= sched_store_decide;
      sup_reg_reject       <= sched_store_decide && !accepted;
      sup_reg_hold         <= sched_store_decide && (|hold);
      sup_reg_snapshot     <= sched_store_decide && snapshot;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sup_reg_cause     <= '0;
      sup_reg_deriv_exp <= '0;
      sup_reg_deriv_pos <= 1'b0;
      sup_reg_residue   <= '0;
      sup_reg_power_exp <= '0;
    end else if (sched_store_decide) begin
      sup_reg_cause     <= {hold, reject_cause};
      sup_reg_deriv_exp <= solver_sup_deriv_exp_q;
      sup_reg_deriv_pos <= solver_sup_deriv_pos_q;
      sup_reg_residue   <= solver_sup_residue_q;
      sup_reg_power_exp <= EXP_W'(og_sup_power_exp_q);
    end
  end

  assign sup_solver_gear = gear_base;
  assign sup_reg_gear    = gear_q;

endmodule
