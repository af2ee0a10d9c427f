// ============================================================================
// skw_supervisor.sv : window acceptance, agreement, precision and residue watch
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
    input  logic                             solver_sup_near_q,
    input  logic                             og_sup_ofs_dir_pos_q,
    input  logic                             og_sup_gain_dir_pos_q,
    input  logic          [       EXP_W-1:0] solver_sup_deriv_exp_q,
    input  logic          [       RES_W-1:0] solver_sup_residue_q,
    input  logic          [       GAP_W-1:0] solver_sup_gap_q,
    input  logic signed   [ POWER_EXP_W-1:0] og_sup_power_exp_q,
    input  logic          [      NORM_W-1:0] og_sup_norm_ofs_q,
    input  logic          [      NORM_W-1:0] og_sup_norm_gain_q,
    input  logic          [    LOOP_NUM-1:0] store_sup_saturate,
    // verdict and feedback
    output skw_decision_t                    sup_store_decision_q,
    output logic          [      GEAR_W-1:0] sup_solver_gear,
    output logic                             sup_solver_ready,
    output logic                             sup_og_compared,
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
  localparam int PREC_SHIFT    = 4;
  localparam int KREF_COUNT_W  = 4;
  localparam int DIRECTED_DEFICIT = 2;
  localparam int SKEW_JUMP = 2;
  localparam int LOOP_JUMP = 3;
  localparam int EXP_SUM_W     = EXP_W + 1;
  localparam int LEVEL_TOP_W   = $clog2(REF_W);
  localparam int VALUE_TOP_W   = $clog2(NORM_W);
  localparam int GROWN_REF_W   = REF_W + 1;
  localparam int GROW_LO_W     = 24;
  localparam int GROW_HI_W     = GROWN_REF_W - GROW_LO_W;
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
  // Precision levels
  // ==========================================================================
  // Each loop keeps a level in REF format: PREC of the skew residue and the
  // levels of the offset and gain norms. The value compared with a level is
  // RES for the skew loop and max(norm, 1) for the others.
  //
  // clog2(ceil(X / 2^REF_FRAC)) equals max(0, clog2(X) - REF_FRAC), and clog2
  // is the leading one plus one when a lower bit is set, so neither the
  // rounded level nor a decrement is formed. The levels change only at a
  // decision, so their exponents and growth are registered from them well
  // before the next decision.
  typedef logic [LOOP_NUM-1:0][REF_W-1:0] level_set_t;

  level_set_t                               level_q;
  logic       [LOOP_NUM-1:0]                level_valid_q;
  level_set_t                               level_step_q;
  norm_set_t                                value;
  logic       [LOOP_NUM-1:0][EXP_SUM_W-1:0] value_gap_q;

  always_comb begin
    value[LOOP_SKEW] = residue;
    value[LOOP_OFS] = {
      og_sup_norm_ofs_q[NORM_W-1:1], og_sup_norm_ofs_q[0] || (og_sup_norm_ofs_q == '0)
    };
    value[LOOP_GAIN] = {
      og_sup_norm_gain_q[NORM_W-1:1], og_sup_norm_gain_q[0] || (og_sup_norm_gain_q == '0)
    };
  end

  logic [LOOP_NUM-1:0] value_below;

  for (genvar l = 0; l < LOOP_NUM; l++) begin : g_level
    localparam int LEVEL_JUMP = (l == LOOP_SKEW) ? SKEW_JUMP : LOOP_JUMP;

    logic [      REF_W-1:0] value_scaled;
    logic [LEVEL_TOP_W-1:0] level_top;
    logic                   level_lower;
    logic [LEVEL_TOP_W-1:0] level_top_q;
    logic                   level_lower_q;
    logic [  EXP_SUM_W-1:0] level_sum_q;
    logic [  EXP_SUM_W-1:0] level_bound_lower_q;
    logic [  EXP_SUM_W-1:0] level_bound_exact_q;
    logic [VALUE_TOP_W-1:0] value_top;
    logic                   value_lower;
    logic [VALUE_TOP_W-1:0] value_top_q;
    logic                   value_lower_q;
    logic [  EXP_SUM_W-1:0] value_bound;
    logic [    GROW_LO_W:0] grown_low;
    logic [  GROW_HI_W-1:0] grown_high;
    logic [  GROW_LO_W-1:0] grown_low_q;
    logic                   grown_carry_q;
    logic [GROWN_REF_W-1:0] grown_q;
    logic                   value_below_q;
    logic                   grown_cap_q;

    assign value_scaled = {value[l], REF_FRAC'(0)};

    // exponent of the level plus the deficit bound
    skw_leading_one #(
        .WIDTH(REF_W)
    ) u_level_log (
        .value_i   (level_q[l]),
        .position_o(level_top),
        .lower_o   (level_lower)
    );

    always_ff @(posedge clk_i) begin
      level_top_q   <= level_top;
      level_lower_q <= level_lower;
      level_sum_q   <= EXP_SUM_W'(level_top_q) + EXP_SUM_W'(level_lower_q);
    end

    always_ff @(posedge clk_i) begin
      if (level_sum_q > EXP_SUM_W'(REF_FRAC)) begin
        level_bound_lower_q <= level_sum_q - EXP_SUM_W'(REF_FRAC + 1 - LEVEL_JUMP);
        level_bound_exact_q <= level_sum_q - EXP_SUM_W'(REF_FRAC - LEVEL_JUMP);
      end else begin
        level_bound_lower_q <= EXP_SUM_W'(LEVEL_JUMP - 1);
        level_bound_exact_q <= EXP_SUM_W'(LEVEL_JUMP);
      end
    end

    // clog2(value) - clog2(level) - LEVEL_JUMP as the leading one less the
    // bound
    skw_leading_one #(
        .WIDTH(NORM_W)
    ) u_value_log (
        .value_i   (value[l]),
        .position_o(value_top),
        .lower_o   (value_lower)
    );

    always_ff @(posedge clk_i) begin
      value_top_q   <= value_top;
      value_lower_q <= value_lower;
    end

    assign value_bound = value_lower_q ? level_bound_lower_q : level_bound_exact_q;

    always_ff @(posedge clk_i) begin
      value_gap_q[l] <= EXP_SUM_W'(value_top_q) - value_bound;
    end

    // level + (level >> PREC_SHIFT), split at GROW_LO_W with a registered
    // carry, and the upper half added from the level, which is stable
    assign grown_low = {1'b0, level_q[l][GROW_LO_W-1:0]} +
        {1'b0, level_q[l][GROW_LO_W+PREC_SHIFT-1:PREC_SHIFT]};
    assign grown_high = GROW_HI_W'(level_q[l][REF_W-1:GROW_LO_W]) +
        GROW_HI_W'(level_q[l][REF_W-1:GROW_LO_W+PREC_SHIFT]) + GROW_HI_W'(grown_carry_q);

    always_ff @(posedge clk_i) begin
      grown_low_q   <= grown_low[GROW_LO_W-1:0];
      grown_carry_q <= grown_low[GROW_LO_W];
      grown_q       <= {grown_high, grown_low_q};
    end

    // value << REF_FRAC below the level, and the grown level at or above it
    always_ff @(posedge clk_i) begin
      value_below_q <= {value[l], 1'b0} < {level_q[l][REF_W-1:REF_FRAC], |level_q[l][REF_FRAC-1:0]};
      grown_cap_q <= grown_q[GROWN_REF_W-1:REF_FRAC] >= {1'b0, value[l]};
    end

    assign value_below[l] = value_below_q;

    // The skew level falls by half its distance, rounded toward the level,
    // as (level + value << REF_FRAC + 1) >> 1. The others fall to the value.
    if (l == LOOP_SKEW) begin : g_half
      logic [RES_W:0] mean_high_q;
      logic [REF_FRAC-2:0] mean_low_q;

      always_ff @(posedge clk_i) begin
        mean_high_q <= {1'b0, level_q[l][REF_W-1:REF_FRAC]} + {1'b0, value[l]} +
            (RES_W + 1)'(&level_q[l][REF_FRAC-1:0]);
        mean_low_q <= (REF_FRAC - 1)'((level_q[l][REF_FRAC-1:0] + REF_FRAC'(1)) >> 1);
      end

      always_ff @(posedge clk_i) begin
        if (value_below_q) begin
          level_step_q[l] <= {mean_high_q, mean_low_q};
        end else begin
          level_step_q[l] <= grown_cap_q ? value_scaled : grown_q[REF_W-1:0];
        end
      end
    end else begin : g_drop
      always_ff @(posedge clk_i) begin
        level_step_q[l] <= (value_below_q || grown_cap_q) ? value_scaled : grown_q[REF_W-1:0];
      end
    end
  end

  // ==========================================================================
  // Skew deficit, direction and confirmation
  // ==========================================================================
  // d = max(0, clog2(RES) - clog2(level) - 2) + max(0, KREF - k - 1). A ready
  // window is directed by D > 0 against the last ready window with
  // k >= KREF - 1, and confirmed when its distance G to that window is also
  // at most four times the rounded-up level or a quarter of its own size.
  // The raised gear below is five registers from RES and k, so it settles
  // within the 8 clocks by which they lead the decision.
  logic [       EXP_W-1:0] deriv_exp;
  logic [       EXP_W-1:0] kref_q;
  logic [KREF_COUNT_W-1:0] kref_count_q;
  logic [   EXP_SUM_W-1:0] kref_gap_q;
  logic                    kref_up_q;
  logic                    last_valid_q;
  logic                    dir_pos;
  logic [       RES_W+2:0] level_room_q;
  logic                    skew_near_q;
  logic                    skew_directed_q;
  logic                    skew_confirmed_q;
  logic                    skew_deficit_q;
  logic                    deficit_wide_q;
  logic [   EXP_SUM_W-1:0] deficit_sum_q;
  logic [   EXP_SUM_W-1:0] residue_part;
  logic [   EXP_SUM_W-1:0] kref_part;

  assign deriv_exp = solver_sup_deriv_exp_q;
  assign dir_pos   = last_valid_q && solver_sup_dir_pos_q;

  // KREF - k - 1 and k >= KREF
  always_ff @(posedge clk_i) begin
    kref_gap_q <= {1'b0, kref_q} + ~{1'b0, deriv_exp};
    kref_up_q  <= deriv_exp >= kref_q;
  end

  // four times the level rounded up, and G within it or within Z >> 2
  always_ff @(posedge clk_i) begin
    level_room_q <= {
      {1'b0, level_q[LOOP_SKEW][REF_W-1:REF_FRAC]} + (RES_W + 1)'(|level_q[LOOP_SKEW][REF_FRAC-1:0]),
      2'b00
    };
    skew_near_q <= solver_sup_near_q || ((RES_W + 3)'(solver_sup_gap_q) <= level_room_q);
  end

  assign residue_part = value_gap_q[LOOP_SKEW][EXP_SUM_W-1] ? '0 : value_gap_q[LOOP_SKEW];
  assign kref_part    = kref_gap_q[EXP_SUM_W-1] ? '0 : kref_gap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skew_directed_q  <= 1'b0;
      skew_confirmed_q <= 1'b0;
      skew_deficit_q   <= 1'b0;
    end else begin
      skew_directed_q  <= dir_pos && (kref_part == '0);
      skew_confirmed_q <= dir_pos && (kref_part == '0) && skew_near_q;
      skew_deficit_q   <= (residue_part != '0) || (kref_part != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    deficit_sum_q  <= residue_part + kref_part;
    deficit_wide_q <= deficit_sum_q > EXP_SUM_W'(DIRECTED_DEFICIT);
  end

  // ==========================================================================
  // Raised gear
  // ==========================================================================
  // max(gear, min(2 * (d + 2), SKEW_SHIFT_MAX - SKEW_SHIFT)) with its room
  // and its run limit after one window. 2 * (d + 2) stays within the limit
  // exactly when d <= (limit >> 1) - 2, which is compared instead.
  logic [GEAR_W-1:0] shift_limit_q;
  logic [GEAR_W-1:0] raise_span_q;
  logic              raise_open_q;
  logic [GEAR_W-1:0] raise_target_q;
  logic [GEAR_W-1:0] raise_gear_q;
  logic              raise_room_q;
  logic              raise_reach_q;
  logic [GEAR_W-1:0] shift_half;

  assign shift_half = shift_limit_q >> 1;

  always_ff @(posedge clk_i) begin
    shift_limit_q <= (cfg.skew_shift_max > cfg.skew_shift) ? (cfg.skew_shift_max - cfg.skew_shift) : '0;
    raise_open_q <= shift_half >= GEAR_W'(2);
    raise_span_q <= shift_half - GEAR_W'(2);
  end

  always_ff @(posedge clk_i) begin
    if (raise_open_q && (deficit_sum_q <= EXP_SUM_W'(raise_span_q))) begin
      raise_target_q <= {deficit_sum_q[GEAR_W-2:0] + (GEAR_W - 1)'(2), 1'b0};
    end else begin
      raise_target_q <= shift_limit_q;
    end
  end

  always_ff @(posedge clk_i) begin
    raise_gear_q <= (raise_target_q > gear_base) ? raise_target_q : gear_base;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raise_room_q  <= 1'b0;
      raise_reach_q <= 1'b0;
    end else begin
      raise_room_q <= (gear_base < shift_limit_q) && (raise_target_q < shift_limit_q);
      raise_reach_q <= (cfg.gear_run == '0) ||
          ((cfg.gear_run == RUN_LEN_W'(1)) && (gear_base == '0) && (raise_target_q == '0));
    end
  end

  // ==========================================================================
  // Offset and gain precision holds
  // ==========================================================================
  // A loop is confirmed when both other rates are compared and valid, the
  // value lies within AGREE_SHIFT of each of their entries, and its update
  // signs agree with those of the last compared window.
  logic [LOOP_GAIN:LOOP_OFS] sign_valid_q;
  logic [LOOP_GAIN:LOOP_OFS] og_dir_pos;
  logic [      LOOP_NUM-1:0] precision_hold;
  logic                      others_compared;

  assign og_dir_pos[LOOP_OFS] = og_sup_ofs_dir_pos_q;
  assign og_dir_pos[LOOP_GAIN] = og_sup_gain_dir_pos_q;
  assign precision_hold[LOOP_SKEW] = 1'b0;
  assign others_compared = !(|other_left_out) && history_valid[other_rate[0]] &&
      history_valid[other_rate[1]];

  for (genvar l = LOOP_OFS; l <= LOOP_GAIN; l++) begin : g_loop_hold
    logic [1:0] span_ok_q;
    logic       confirmed_q;
    logic       hold_q;

    for (genvar k = 0; k < 2; k++) begin : g_other
      logic [NORM_W-1:0] floor_q;

      // entry >> AGREE_SHIFT <= value <= entry << AGREE_SHIFT
      always_ff @(posedge clk_i) begin
        floor_q <= history_norm_q[other_rate[k]][l] >> cfg.agree_shift;
        span_ok_q[k] <= (bound_over_q[l][k] || (value[l] <= bound_low_q[l][k])) && (floor_q <= value[l]);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        confirmed_q <= 1'b0;
        hold_q      <= 1'b0;
      end else begin
        confirmed_q <= others_compared && (&span_ok_q) && sign_valid_q[l] && og_dir_pos[l];
        hold_q      <= sched_loop_window_q.intv_en && level_valid_q[l] &&
            !value_gap_q[l][EXP_SUM_W-1] && (value_gap_q[l] != '0) && !confirmed_q;
      end
    end

    assign precision_hold[l] = hold_q;
  end

  // ==========================================================================
  // Verdict
  // ==========================================================================
  // A ready window is one whose skew update the loop would take, before the
  // precision watch and the saturation check. A deficit hold holds every loop
  // and is neither a reject nor a saturation.
  logic [REJECT_CAUSES-1:0] reject_cause;
  logic                     accepted;
  logic                     loops_open;
  logic                     loops_compared;
  logic                     skew_ready;
  logic                     skew_watched;
  logic                     deficit_hold;
  logic [     LOOP_NUM-1:0] agree;
  logic [     LOOP_NUM-1:0] hold;
  logic [     LOOP_NUM-1:0] apply_ready;
  logic [     LOOP_NUM-1:0] apply_held;
  logic [     LOOP_NUM-1:0] apply;
  logic                     skew_applied;
  logic                     skew_held;

  always_comb begin
    reject_cause[CAUSE_BAD_FRAME]  = stat_bad_q;
    reject_cause[CAUSE_ROTATION]   = cap_reg_rot_fault;
    reject_cause[CAUSE_LOW_POWER]  = low_power_q;
    reject_cause[CAUSE_CLIP]       = clip_q;
    reject_cause[CAUSE_STUCK]      = stat_stuck_q;
    reject_cause[CAUSE_DERIVATIVE] = deriv_q;
  end

  assign accepted       = !(|reject_cause);
  assign loops_open     = accepted && !reg_store_load_pending && !cfg.freeze && any_loop_en;
  assign loops_compared = accepted && sched_loop_window_q.intv_en;
  assign skew_ready     = loops_open && cfg.skew_en && agree_q[LOOP_SKEW];
  assign skew_watched   = skew_ready && !store_sup_saturate[LOOP_SKEW];
  assign agree          = deficit_hold ? '0 : (agree_q & ~precision_hold);
  assign hold           = accepted ? ~agree : '0;

  // apply or hold on saturation
  assign apply_ready    = (loops_open ? loop_en : '0) & agree;
  assign apply_held     = apply_ready & store_sup_saturate;
  assign apply          = apply_ready & ~store_sup_saturate;
  assign skew_applied   = apply[LOOP_SKEW];
  assign skew_held      = apply_held[LOOP_SKEW];

  // ==========================================================================
  // Precision watch of a ready window
  // ==========================================================================
  // KREF is forgotten by one after 16 ready windows below it. SAVED is the
  // saved gear after a STEP change has dropped it.
  logic [GEAR_W-1:0] saved_gear_q;
  logic              saved_valid_q;
  logic              precision_steps;
  logic              skew_directed;
  logic              kref_forget;
  logic              saved_valid;
  logic              gear_save;
  logic              gear_raise;
  logic              gear_restore;

  // A directed window is applied at the gear in effect before any hold and
  // with a deficit of at most DIRECTED_DEFICIT.
  assign precision_steps = skew_ready && level_valid_q[LOOP_SKEW];
  assign skew_directed = level_valid_q[LOOP_SKEW] && skew_directed_q;
  assign kref_forget = precision_steps && !kref_up_q && (kref_count_q == '1);
  assign saved_valid = saved_valid_q && !sched_loop_window_q.step_changed;
  assign deficit_hold    = precision_steps && skew_deficit_q && !skew_confirmed_q &&
      (!skew_directed_q || saved_valid || deficit_wide_q);
  assign gear_save = deficit_hold && !saved_valid;
  assign gear_raise = deficit_hold && saved_valid && !skew_directed_q;
  assign gear_restore    = precision_steps && skew_confirmed_q && saved_valid &&
      (skew_deficit_q || !value_below[LOOP_SKEW]);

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
  logic                  gear_run_reach;
  logic                  gear_run_room;
  logic [GEAR_RUN_W-1:0] gear_run_count;

  assign growth         = res_jump_q && skew_directed;
  assign climb          = res_climb_q && dir_pos;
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

  // a raised gear starts its run at the window that raises it
  assign gear_run_reach = gear_raise ? raise_reach_q : gear_reach_q;
  assign gear_run_room  = gear_raise ? raise_room_q : (shift_sum < {1'b0, cfg.skew_shift_max});
  assign gear_run_count = gear_raise ? GEAR_RUN_W'(1) : gear_count_q[GEAR_RUN_W-1:0];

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

    // gear raised by a deficit hold or restored by a confirmed window
    if (gear_raise) begin
      gear_next     = raise_gear_q;
      gear_run_next = '0;
    end else if (gear_restore) begin
      gear_next     = saved_gear_q;
      gear_run_next = '0;
    end

    // A window that restores the gear restarts REF as a jump does, unless it
    // is a growth window.
    if (skew_watched) begin
      if (!ref_valid_q) begin
        ref_next       = residue_scaled;
        ref_valid_next = 1'b1;
      end else if ((gear_restore || res_jump_q) && !growth) begin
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
          if (gear_run_reach) begin
            gear_run_next = '0;
            if (gear_run_room) begin
              gear_next = gear_next + 1'b1;
            end
          end else begin
            gear_run_next = gear_run_count;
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
  // Precision watch state
  // ==========================================================================
  // A rollback and a carried-out load invalidate every level, SAVED, LAST and
  // the stored update signs. A STEP change drops SAVED with the gear.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_valid_q <= '0;
      sign_valid_q  <= '0;
      last_valid_q  <= 1'b0;
      saved_valid_q <= 1'b0;
      saved_gear_q  <= '0;
      kref_q        <= '0;
      kref_count_q  <= '0;
    end else if (sched_store_decide) begin
      if (rollback) begin
        level_valid_q <= '0;
        sign_valid_q  <= '0;
        last_valid_q  <= 1'b0;
        saved_valid_q <= 1'b0;
      end else begin
        if (skew_ready) begin
          level_valid_q[LOOP_SKEW] <= 1'b1;
          last_valid_q             <= 1'b1;
        end
        if (loops_compared) begin
          level_valid_q[LOOP_GAIN:LOOP_OFS] <= '1;
          sign_valid_q                      <= '1;
        end
        saved_valid_q <= gear_save || (saved_valid && !gear_restore);
      end

      if (gear_save) begin
        saved_gear_q <= gear_base;
      end

      // KREF follows k up at once, restarts at a restore and comes down by
      // one per 16 windows
      if (skew_ready) begin
        if (!level_valid_q[LOOP_SKEW] || kref_up_q || gear_restore) begin
          kref_q       <= deriv_exp;
          kref_count_q <= '0;
        end else if (kref_forget) begin
          kref_q       <= kref_q - 1'b1;
          kref_count_q <= '0;
        end else begin
          kref_count_q <= kref_count_q + 1'b1;
        end
      end
    end else if (store_reg_load_done) begin
      level_valid_q <= '0;
      sign_valid_q  <= '0;
      last_valid_q  <= 1'b0;
      saved_valid_q <= 1'b0;
    end
  end

  // The levels need no reset because every use is qualified by their flags.
  always_ff @(posedge clk_i) begin
    if (sched_store_decide) begin
      for (int l = LOOP_OFS; l <= LOOP_GAIN; l++) begin
        if (loops_compared) begin
          level_q[l] <= level_valid_q[l] ? level_step_q[l] : {value[l], REF_FRAC'(0)};
        end
      end

      // PREC restarts at a restore and does not rise while a gear is saved
      if (skew_ready) begin
        if (!level_valid_q[LOOP_SKEW] || gear_restore) begin
          level_q[LOOP_SKEW] <= {value[LOOP_SKEW], REF_FRAC'(0)};
        end else if (value_below[LOOP_SKEW] || !saved_valid) begin
          level_q[LOOP_SKEW] <= level_step_q[LOOP_SKEW];
        end
      end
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

    if (skew_watched && guard_q) begin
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
      sup_og_compared      <= 1'b0;
      sup_reg_window_done  <= 1'b0;
      sup_reg_reject       <= 1'b0;
      sup_reg_hold         <= 1'b0;
      sup_reg_snapshot     <= 1'b0;
    end else begin
      sup_store_decision_q <= sched_store_decide ? verdict : '0;
      sup_solver_ready     <= sched_store_decide && skew_ready;
      sup_og_compared      <= sched_store_decide && loops_compared;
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
