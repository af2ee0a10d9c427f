// ============================================================================
// skw_supervisor_checker.sv : supervisor verdict and input timing assertions
// ============================================================================
module skw_supervisor_checker
  import skw_pkg::*;
#(
    parameter int GEAR_RUN_W = 19,
    parameter int RISE_RUN_W = 5
) (
    input logic                                                         clk_i,
    input logic                                                         rst_ni,
    input logic                                                         sched_store_decide,
    // only the enables, FREEZE, the skew steps, GEAR_RUN and the change flags are checked
    // verilator lint_off UNUSEDSIGNAL
    input skw_window_t                                                  sched_loop_window_q,
    // verilator lint_on UNUSEDSIGNAL
    input logic                                                         reg_store_load_pending,
    input logic                                                         store_reg_load_done,
    input logic                                                         cap_sup_stats_valid,
    input logic                                                         solver_sup_done_q,
    input logic                                                         og_sup_done_q,
    input logic          [  LOOP_NUM-1:0]                               store_sup_saturate,
    input logic          [     RES_W-1:0]                               solver_sup_residue_q,
    input logic                                                         solver_sup_dir_pos_q,
    input logic                                                         solver_sup_near_q,
    input logic          [     GAP_W-1:0]                               solver_sup_gap_q,
    input logic          [     EXP_W-1:0]                               solver_sup_deriv_exp_q,
    input logic          [    NORM_W-1:0]                               og_sup_norm_ofs_q,
    input logic          [    NORM_W-1:0]                               og_sup_norm_gain_q,
    input skw_decision_t                                                sup_store_decision_q,
    input logic          [    GEAR_W-1:0]                               sup_solver_gear,
    input logic                                                         sup_solver_ready,
    input logic                                                         sup_og_compared,
    input logic                                                         sup_reg_window_done,
    input logic                                                         sup_reg_reject,
    input logic                                                         sup_reg_hold,
    input logic          [   CAUSE_W-1:0]                               sup_reg_cause,
    input logic          [    GEAR_W-1:0]                               sup_reg_gear,
    input logic                                                         sup_reg_snapshot,
    // gear run and its registered comparison inside the supervisor
    input logic          [GEAR_RUN_W-1:0]                               gear_run_q,
    input logic                                                         gear_reach_q,
    // reference, its step, the climb and rise flags and the runs inside the supervisor
    input logic          [     REF_W-1:0]                               ref_q,
    input logic                                                         ref_valid_q,
    input logic          [     REF_W-1:0]                               ref_average_q,
    input logic                                                         res_climb_q,
    input logic                                                         res_rise_q,
    input logic          [ RUN_LEN_W-1:0]                               good_run_q,
    input logic          [RISE_RUN_W-1:0]                               rise_run_q,
    input logic          [ RUN_LEN_W-1:0]                               saturate_run_q,
    // snapshot guard, its count and bound, and the snapshot residue
    input logic                                                         guard_q,
    input logic          [   GUARD_W-1:0]                               guard_count_q,
    input logic                                                         guard_full_q,
    input logic                                                         guard_reach_q,
    input logic                                                         ref_guard_ok_q,
    input logic          [     RES_W-1:0]                               snap_res_q,
    // miss counts, left-out rates, agreement history and its outcome
    input logic          [  RATE_NUM-1:0][MISS_COUNT_W-1:0]             miss_count_q,
    input logic          [  RATE_NUM-1:0]                               left_out_q,
    input logic          [  RATE_NUM-1:0][    LOOP_NUM-1:0][NORM_W-1:0] history_norm_q,
    input logic          [  RATE_NUM-1:0]                               history_valid_q,
    input logic          [  LOOP_NUM-1:0]                               agree_q,
    // precision watch of the skew loop
    input logic          [     REF_W-1:0]                               prec_q,
    input logic                                                         prec_valid_q,
    input logic          [     REF_W-1:0]                               oprec_q,
    input logic                                                         oprec_valid_q,
    input logic          [     REF_W-1:0]                               gprec_q,
    input logic                                                         gprec_valid_q,
    input logic          [     EXP_W-1:0]                               kref_q,
    input logic          [           3:0]                               kref_count_q,
    input logic          [    GEAR_W-1:0]                               saved_gear_q,
    input logic                                                         saved_valid_q,
    input logic                                                         last_valid_q,
    input logic                                                         skew_directed_q,
    input logic                                                         skew_confirmed_q
);
  import skw_tb_report_pkg::report_failure;

  // Every window result must be stable this many clocks before the decision
  // verilog_format: off
  localparam int READY_MARGIN = 8;
  localparam int SINCE_W      = 8;
  localparam int GEAR_RUN_MAX = 15;
  localparam int GEAR_TOP     = 14;
  localparam int ROLL_RUN_MAX = 15;
  localparam int MISS_MAX     = 15;
  localparam int GUARD_SCALE  = 8;
  localparam int SHIFT_MAX    = 15;
  localparam int JUMP_SHIFT   = 2;
  localparam int PREC_SHIFT   = 4;
  localparam int KREF_FORGET  = 16;
  localparam int NEAR_SHIFT   = 2;
  localparam int DIRECTED_DEFICIT = 2;
  localparam longint RES_MAX   = (longint'(1) << RES_W) - 1;
  // verilog_format: on

  // verilator lint_off UNUSEDSIGNAL
  skw_loop_cfg_t cfg;
  // verilator lint_on UNUSEDSIGNAL
  longint        residue_scaled;
  logic          any_action;
  logic          gear_in_range;
  logic          solver_gear_in_range;

  assign cfg = sched_loop_window_q.loop;
  assign residue_scaled = longint'(solver_sup_residue_q) << REF_FRAC;
  assign any_action = sup_store_decision_q.rollback || sup_store_decision_q.snapshot ||
      sup_store_decision_q.skew || sup_store_decision_q.ofs || sup_store_decision_q.gain;
  assign gear_in_range = (int'(sup_reg_gear) + int'(cfg.skew_shift)) <= int'(cfg.skew_shift_max);
  assign solver_gear_in_range =
      (int'(sup_solver_gear) + int'(cfg.skew_shift)) <= int'(cfg.skew_shift_max);

  // step 7 at full width, rounded toward R
  function automatic longint ref_step(input longint reference, input longint target,
                                      input int shift);
    longint difference;
    difference = target - reference;
    if (difference > 0) begin
      return reference + ((difference + (longint'(1) << shift) - 1) >>> shift);
    end
    return reference + (difference >>> shift);
  endfunction

  // ==========================================================================
  // Outcome of a ready window
  // ==========================================================================
  // It shows one clock after its decision. A ready window agrees, so its skew
  // hold bit is set only by a deficit hold. A ready window whose skew update
  // does not saturate is watched, and it is applied unless the deficit holds it.
  logic skew_saturate_q;
  logic deficit_seen;
  logic watched_seen;
  logic skew_applied_seen;
  logic skew_held_seen;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skew_saturate_q <= 1'b0;
    end else begin
      skew_saturate_q <= !reg_store_load_pending && store_sup_saturate[LOOP_SKEW];
    end
  end

  assign deficit_seen = sup_solver_ready && sup_reg_cause[CAUSE_SKEW_HOLD];
  assign watched_seen = sup_solver_ready && !skew_saturate_q;
  assign skew_applied_seen = watched_seen && !deficit_seen;
  assign skew_held_seen = sup_solver_ready && skew_saturate_q && !deficit_seen;

  // ==========================================================================
  // Precision watch of the skew loop at the decision
  // ==========================================================================
  function automatic int clog2_of(input longint value);
    int     bits;
    longint rest;
    bits = 0;
    if (value > 1) begin
      rest = value - 1;
      while (rest != 0) begin
        bits++;
        rest = rest >> 1;
      end
    end
    return bits;
  endfunction

  int     k_now;
  int     kref_int_now;
  longint prec_now;
  longint prec_level_now;
  longint prec_next_now;
  int     residue_deficit_now;
  int     exponent_deficit_now;
  int     deficit_now;
  int     gear_limit_room_now;
  int     gear_raise_now;
  int     gear_after_now;
  int     kref_next_now;
  int     kref_count_next_now;
  logic   directed_now;
  logic   near_now;
  logic   confirmed_now;
  logic   forget_now;
  logic   saved_valid_now;
  logic   directed_pass_now;
  logic   hold_now;
  logic   restore_now;

  always_comb begin
    k_now = int'(solver_sup_deriv_exp_q);
    kref_int_now = int'(kref_q);
    prec_now = longint'(prec_q);
    prec_level_now = (prec_now + (longint'(1) << REF_FRAC) - 1) >> REF_FRAC;
    residue_deficit_now = clog2_of(longint'(solver_sup_residue_q)) - clog2_of(prec_level_now) -
        JUMP_SHIFT;
    exponent_deficit_now = kref_int_now - k_now - 1;
    deficit_now = 0;
    if (residue_deficit_now > 0) deficit_now += residue_deficit_now;
    if (exponent_deficit_now > 0) deficit_now += exponent_deficit_now;
    if (!prec_valid_q) deficit_now = 0;

    // directed by D > 0 and k, confirmed when G also lies within P << 2 or Z >> 2
    directed_now  = prec_valid_q && last_valid_q && solver_sup_dir_pos_q && (k_now >= kref_int_now - 1);
    near_now = (longint'(solver_sup_gap_q) <= (prec_level_now << NEAR_SHIFT)) || solver_sup_near_q;
    confirmed_now = directed_now && near_now;

    // SAVED before the window, after a STEP change has dropped it
    saved_valid_now = saved_valid_q && !sched_loop_window_q.step_changed;

    // PREC falls by half its distance, and rises by at most a sixteenth only while SAVED is invalid
    if (!prec_valid_q) begin
      prec_next_now = residue_scaled;
    end else if (residue_scaled < prec_now) begin
      prec_next_now = prec_now - ((prec_now - residue_scaled) >> 1);
    end else if (saved_valid_now) begin
      prec_next_now = prec_now;
    end else begin
      prec_next_now = prec_now + (prec_now >> PREC_SHIFT);
      if (residue_scaled < prec_next_now) prec_next_now = residue_scaled;
    end

    // KREF and its count, which leave SAVED alone
    forget_now          = 1'b0;
    kref_next_now       = k_now;
    kref_count_next_now = 0;
    if (prec_valid_q && (k_now < kref_int_now)) begin
      kref_next_now       = kref_int_now;
      kref_count_next_now = int'(kref_count_q) + 1;
      if (kref_count_next_now >= KREF_FORGET) begin
        forget_now          = 1'b1;
        kref_next_now       = kref_int_now - 1;
        kref_count_next_now = 0;
      end
    end

    // step 7 on PREC before the window and the gear that the solver of the window uses
    directed_pass_now = directed_now && !saved_valid_now && (deficit_now <= DIRECTED_DEFICIT);
    hold_now = (deficit_now > 0) && !confirmed_now && !directed_pass_now;
    restore_now         = confirmed_now && saved_valid_now &&
        ((deficit_now > 0) || (residue_scaled >= prec_now));
    gear_limit_room_now = int'(cfg.skew_shift_max) - int'(cfg.skew_shift);
    gear_raise_now = 2 * (deficit_now + JUMP_SHIFT);
    if (gear_raise_now > gear_limit_room_now) gear_raise_now = gear_limit_room_now;
    gear_after_now = int'(sup_solver_gear);
    if (hold_now && saved_valid_now && !directed_now && (gear_raise_now > gear_after_now)) begin
      gear_after_now = gear_raise_now;
    end
    if (restore_now) gear_after_now = int'(saved_gear_q);

    // a restore starts PREC, KREF and its count again
    if (restore_now) begin
      prec_next_now       = residue_scaled;
      kref_next_now       = k_now;
      kref_count_next_now = 0;
    end
  end

  // OPREC and GPREC of a compared window: set, or capped at N << REF_FRAC from above and below
  function automatic longint loop_level_next(input logic valid, input longint level,
                                             input longint norm);
    longint scaled;
    longint grown;
    scaled = ((norm == 0) ? longint'(1) : norm) << REF_FRAC;
    grown  = level + (level >> PREC_SHIFT);
    if (!valid || (scaled < level) || (scaled < grown)) return scaled;
    return grown;
  endfunction

  longint oprec_next_now;
  longint gprec_next_now;

  assign oprec_next_now = loop_level_next(
      oprec_valid_q, longint'(oprec_q), longint'(og_sup_norm_ofs_q)
  );
  assign gprec_next_now = loop_level_next(
      gprec_valid_q, longint'(gprec_q), longint'(og_sup_norm_gain_q)
  );

  a_loop_level_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sup_og_compared && !sup_store_decision_q.rollback |-> oprec_valid_q && gprec_valid_q &&
      (longint'(oprec_q) == $past(
      oprec_next_now
  )) && (longint'(gprec_q) == $past(
      gprec_next_now
  )))
  else report_failure("supervisor: offset or gain precision level not stepped as the rules give");

  a_loop_level_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sup_reg_window_done && !sup_og_compared |-> $stable(
      {oprec_q, oprec_valid_q, gprec_q, gprec_valid_q}
  ) || sup_store_decision_q.rollback)
  else report_failure("supervisor: offset or gain precision level moved without a compared window");

  a_deficit_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sup_solver_ready |-> deficit_seen == $past(
      hold_now
  ))
  else report_failure("supervisor: deficit hold differs from the deficit and confirmation rules");

  a_precision_valid_after_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sup_solver_ready && !sup_store_decision_q.rollback |-> prec_valid_q && last_valid_q)
  else report_failure("supervisor: PREC or LAST invalid after a ready window");

  a_precision_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sup_solver_ready && !sup_store_decision_q.rollback |-> (longint'(prec_q) == $past(
      prec_next_now
  )) && (int'(kref_q) == $past(
      kref_next_now
  )) && (int'(kref_count_q) == $past(
      kref_count_next_now
  )))
  else report_failure("supervisor: PREC, KREF or its count not stepped as the rules give");

  // the residue watch may add one by the gear run, except after a restore, which restarts it
  a_gear_after_precision :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sup_solver_ready && !sup_store_decision_q.rollback |-> (int'(sup_reg_gear) == $past(
      gear_after_now
  )) || (watched_seen && !$past(
      restore_now
  ) && (int'(sup_reg_gear) == $past(
      gear_after_now
  ) + 1)))
  else
    report_failure("supervisor: gear after a ready window is not the saved, raised or kept gear");

  a_first_deficit_keeps_gear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) deficit_seen && !sup_store_decision_q.rollback &&
    !$past(
      saved_valid_now
  ) |-> saved_valid_q && (saved_gear_q == $past(
      sup_solver_gear
  )) && (int'(sup_reg_gear) <= int'($past(
      sup_solver_gear
  )) + 1))
  else report_failure("supervisor: first deficit window raised the gear or did not save it");

  a_restore_needs_saved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sup_reg_window_done &&
    !sup_store_decision_q.rollback && (sup_reg_gear < $past(
      sup_solver_gear
  )) |-> sup_solver_ready && !deficit_seen && $past(
      saved_valid_now && restore_now
  ) && !saved_valid_q)
  else report_failure("supervisor: gear lowered at a decision without a valid SAVED to restore");

  a_precision_cleared :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sup_store_decision_q.rollback || $past(
      store_reg_load_done
  ) |-> !prec_valid_q && !saved_valid_q && !last_valid_q)
  else report_failure("supervisor: rollback or carried-out load left the precision watch valid");

  a_saved_dropped_by_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sup_reg_window_done && sched_loop_window_q.step_changed && !deficit_seen |-> !saved_valid_q)
  else report_failure("supervisor: STEP change kept SAVED");

  a_precision_moves_at_events :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$stable(
      {prec_q, prec_valid_q, kref_q, kref_count_q, last_valid_q}
  ) |-> sup_solver_ready || sup_store_decision_q.rollback || $past(
      store_reg_load_done
  ))
  else
    report_failure("supervisor: precision watch changed outside a ready window, rollback or load");

  a_direction_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sched_store_decide && prec_valid_q |->
    (skew_directed_q == directed_now) && (skew_confirmed_q == confirmed_now))
  else report_failure("supervisor: registered direction or confirmation stale at the decision");

  a_confirmed_not_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sup_solver_ready && $past(
      confirmed_now || directed_pass_now
  ) |-> !deficit_seen)
  else
    report_failure(
        "supervisor: confirmed window, or directed window with d <= 2 and no SAVED, held");

  // the gear run may still add one to the gear of a watched window
  a_directed_hold_keeps_gear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) deficit_seen && !sup_store_decision_q.rollback && $past(
      directed_now
  ) |-> (sup_reg_gear == $past(
      sup_solver_gear
  )) || (watched_seen && (int'(sup_reg_gear) == int'($past(
      sup_solver_gear
  )) + 1)))
  else report_failure("supervisor: held directed window raised the gear");

  a_restore_restarts_precision :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sup_solver_ready && !sup_store_decision_q.rollback &&
    $past(
      restore_now
  ) |-> !saved_valid_q && (sup_reg_gear == $past(
      saved_gear_q
  )) && (longint'(prec_q) == $past(
      residue_scaled
  )) && (kref_q == $past(
      solver_sup_deriv_exp_q
  )) && (kref_count_q == '0))
  else report_failure("supervisor: restore did not set the gear, PREC, KREF and its count");

  a_saved_dropped_by_restore :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sup_reg_window_done && !sup_store_decision_q.rollback &&
    $past(
      saved_valid_now
  ) && !saved_valid_q |-> sup_solver_ready && $past(
      restore_now
  ))
  else report_failure("supervisor: SAVED dropped by a window that did not restore it");

  a_forget_keeps_saved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sup_solver_ready && !sup_store_decision_q.rollback &&
    $past(
      forget_now && saved_valid_now && !restore_now
  ) |-> saved_valid_q && (saved_gear_q == $past(
      saved_gear_q
  )))
  else report_failure("supervisor: fall of KREF dropped or changed SAVED");

  a_saved_keeps_precision :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sup_solver_ready && !sup_store_decision_q.rollback &&
    $past(
      prec_valid_q && saved_valid_now && !restore_now && (residue_scaled >= prec_now)
  ) |-> prec_q == $past(
      prec_q
  ))
  else report_failure("supervisor: PREC rose while SAVED was valid");

  a_gap_stable_while_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) solver_sup_done_q && $past(
      solver_sup_done_q
  ) |-> $stable(
      {solver_sup_gap_q, solver_sup_near_q, solver_sup_dir_pos_q}
  ))
  else report_failure("supervisor: distance or direction of the solver changed after its done");

  // ==========================================================================
  // Capture statistics seen in this window, and how long ago
  // ==========================================================================
  logic               stats_seen_q;
  logic [SINCE_W-1:0] stats_since_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stats_seen_q  <= 1'b0;
      stats_since_q <= '0;
    end else begin
      if (cap_sup_stats_valid) begin
        stats_seen_q  <= 1'b1;
        stats_since_q <= '0;
      end else begin
        if (sched_store_decide) begin
          stats_seen_q <= 1'b0;
        end
        if (stats_since_q != '1) begin
          stats_since_q <= stats_since_q + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Inputs ready before the decision
  // ==========================================================================
  a_results_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sched_store_decide |->
    solver_sup_done_q && og_sup_done_q && $past(
      solver_sup_done_q, READY_MARGIN
  ) && $past(
      og_sup_done_q, READY_MARGIN
  ))
  else
    report_failure(
        "supervisor: solver or offset-gain result not ready 8 clocks before the decision");

  a_stats_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sched_store_decide |->
    stats_seen_q && (int'(stats_since_q) >= READY_MARGIN - 1))
  else report_failure("supervisor: capture statistics not delivered 8 clocks before the decision");

  a_load_done_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    store_reg_load_done |-> !sched_store_decide)
  else report_failure("supervisor: load outcome in a decision clock");

  // ==========================================================================
  // One verdict per decision
  // ==========================================================================
  a_window_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sup_reg_window_done == $past(
      sched_store_decide
  ))
  else report_failure("supervisor: window done is not the clock after a decision");

  a_one_verdict :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sup_store_decision_q.valid == $past(
      sched_store_decide && !reg_store_load_pending
  ))
  else report_failure("supervisor: verdict not exactly once per decision without a pending load");

  a_verdict_fields_with_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (any_action || sup_store_decision_q.saturate) |-> sup_store_decision_q.valid)
  else report_failure("supervisor: verdict field set without a valid verdict");

  a_pulses_with_window_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (sup_reg_reject || sup_reg_hold || sup_reg_snapshot || sup_solver_ready || sup_og_compared) |->
      sup_reg_window_done)
  else report_failure("supervisor: register event outside a decision");

  // ==========================================================================
  // Nothing applied when frozen, disabled or with a load pending
  // ==========================================================================
  a_nothing_when_load_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      sched_store_decide && reg_store_load_pending
  ) |-> (sup_store_decision_q == '0) && !sup_solver_ready && !sup_reg_snapshot)
  else report_failure("supervisor: action ordered while a host load is pending");

  a_nothing_when_frozen :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sup_reg_window_done && (cfg.freeze || !(cfg.skew_en || cfg.ofs_en || cfg.gain_en)) |->
      !any_action && !sup_store_decision_q.saturate && !sup_solver_ready)
  else report_failure("supervisor: action ordered while frozen or with every loop disabled");

  a_disabled_loop_still :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!cfg.skew_en -> !sup_store_decision_q.skew && !sup_solver_ready) &&
    (!cfg.ofs_en -> !sup_store_decision_q.ofs) && (!cfg.gain_en -> !sup_store_decision_q.gain))
  else report_failure("supervisor: disabled loop applied");

  a_rejected_applies_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sup_reg_reject |-> !any_action && !sup_store_decision_q.saturate &&
      (sup_reg_cause[CAUSE_W-1:REJECT_CAUSES] == '0))
  else report_failure("supervisor: rejected window applied or held a loop");

  a_reject_matches_causes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sup_reg_window_done |-> (sup_reg_reject == (|sup_reg_cause[REJECT_CAUSES-1:0])) &&
      (sup_reg_hold == (|sup_reg_cause[CAUSE_W-1:REJECT_CAUSES])))
  else report_failure("supervisor: reject or hold flag disagrees with the causes");

  a_hold_needs_intervention :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sup_reg_window_done && !sched_loop_window_q.intv_en |-> !sup_reg_hold || deficit_seen)
  else report_failure("supervisor: loop held with intervention off by other than a deficit hold");

  a_held_loop_still :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sup_reg_window_done |->
      !(sup_reg_cause[CAUSE_SKEW_HOLD] && sup_store_decision_q.skew) &&
      !(sup_reg_cause[CAUSE_OFS_HOLD] && sup_store_decision_q.ofs) &&
      !(sup_reg_cause[CAUSE_GAIN_HOLD] && sup_store_decision_q.gain))
  else report_failure("supervisor: loop applied against the agreement check");

  a_rollback_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sup_store_decision_q.rollback |-> !sup_store_decision_q.snapshot &&
      !sup_store_decision_q.saturate && !sup_store_decision_q.skew && !sup_store_decision_q.ofs &&
      !sup_store_decision_q.gain && sup_solver_ready)
  else
    report_failure("supervisor: rollback ordered beside another action or by a window not ready");

  // ready: accepted, no load pending, FREEZE clear, SKEW_EN set and the skew loop agrees
  a_ready_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sup_reg_window_done |-> sup_solver_ready == (!sup_reg_reject && $past(
      !reg_store_load_pending && agree_q[LOOP_SKEW]
  ) && !cfg.freeze && cfg.skew_en))
  else report_failure("supervisor: ready pulse differs from the ready rule");

  a_og_compared_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sup_reg_window_done |-> sup_og_compared == (!sup_reg_reject && sched_loop_window_q.intv_en))
  else
    report_failure(
        "supervisor: compared pulse not exactly after an accepted window with intervention");

  a_deficit_writes_no_store :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    deficit_seen |-> (sup_reg_cause[CAUSE_GAIN_HOLD:CAUSE_SKEW_HOLD] == '1) && !sup_store_decision_q.skew &&
      !sup_store_decision_q.ofs && !sup_store_decision_q.gain && !sup_store_decision_q.saturate)
  else
    report_failure("supervisor: deficit hold wrote a store, set SATURATE or left a hold bit clear");

  a_saturated_loop_still :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sup_reg_window_done |-> !($past(
      store_sup_saturate[LOOP_SKEW]
  ) && sup_store_decision_q.skew) && !($past(
      store_sup_saturate[LOOP_OFS]
  ) && sup_store_decision_q.ofs) && !($past(
      store_sup_saturate[LOOP_GAIN]
  ) && sup_store_decision_q.gain))
  else report_failure("supervisor: saturating update applied");

  a_saturate_flag_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sup_store_decision_q.saturate |-> $past(
      |store_sup_saturate
  ))
  else report_failure("supervisor: saturation reported without a saturating candidate");

  // ==========================================================================
  // Gear
  // ==========================================================================
  a_gear_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sup_reg_window_done |-> gear_in_range)
  else report_failure("supervisor: gear above SKEW_SHIFT_MAX - SKEW_SHIFT after a decision");

  a_solver_gear_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) solver_gear_in_range)
  else report_failure("supervisor: solver gear above SKEW_SHIFT_MAX - SKEW_SHIFT");

  a_gear_zero_on_step_change :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sched_loop_window_q.step_changed |-> sup_solver_gear == '0)
  else report_failure("supervisor: solver gear not zero in a window with a STEP change");

  // Only a rollback, a STEP change or a restore of the saved gear lowers it
  // at a decision
  a_gear_drops_at_events :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sup_reg_window_done && (sup_reg_gear < $past(
      sup_reg_gear
  )) |-> sup_store_decision_q.rollback || $past(
      sched_loop_window_q.step_changed
  ) || (sup_solver_ready && !deficit_seen && $past(
      restore_now
  )))
  else
    report_failure(
        "supervisor: gear lowered at a decision without a rollback, STEP change or restore");

  // the gear run adds at most one, so a larger step is a raise by the deficit
  a_gear_steps_by_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sup_reg_window_done && (int'(sup_reg_gear) > int'($past(
      sup_solver_gear
  )) + 1) |-> deficit_seen && $past(
      saved_valid_now && !directed_now
  ))
  else
    report_failure(
        "supervisor: gear grew by more than one without an undirected deficit hold and a saved gear");

  a_gear_moves_at_events :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$stable(
      sup_reg_gear
  ) |-> sup_reg_window_done || ($past(
      store_reg_load_done
  ) && (sup_reg_gear == '0)))
  else report_failure("supervisor: gear changed outside a decision or carried-out load");

  // ==========================================================================
  // Gear run
  // ==========================================================================
  // The legal STEP values keep the gear at most 14, so the run stays below
  // the largest limit 15 << 14.
  longint gear_now;
  longint gear_run_now;
  longint gear_limit_now;
  logic   gear_reach_now;

  assign gear_now       = sched_loop_window_q.step_changed ? 0 : longint'(sup_reg_gear);
  assign gear_run_now   = sched_loop_window_q.step_changed ? 0 : longint'(gear_run_q);
  assign gear_limit_now = longint'(cfg.gear_run) << gear_now;
  assign gear_reach_now = (gear_run_now + 1) >= gear_limit_now;

  a_gear_reach_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sched_store_decide |-> gear_reach_q == gear_reach_now)
  else report_failure("supervisor: registered gear run comparison stale at the decision");

  a_gear_run_below_top :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    longint'(gear_run_q) < (longint'(GEAR_RUN_MAX) << GEAR_TOP))
  else report_failure("supervisor: gear run at or above GEAR_RUN_MAX << 14");

  // a raise by the deficit restarts the run before the residue watch counts the window
  a_gear_up_clears_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sup_reg_window_done && (sup_reg_gear > $past(
      sup_reg_gear
  )) |-> (gear_run_q == '0) || (deficit_seen && (gear_run_q == GEAR_RUN_W'(1))))
  else report_failure("supervisor: gear grew without restarting the gear run");

  a_gear_run_moves_at_events :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$stable(
      gear_run_q
  ) |-> sup_reg_window_done || ($past(
      store_reg_load_done
  ) && (gear_run_q == '0)))
  else report_failure("supervisor: gear run changed outside a decision or carried-out load");

  // ==========================================================================
  // Rise run
  // ==========================================================================
  longint ref_rise_now;
  logic   res_rise_now;

  assign ref_rise_now = longint'(ref_q) + (longint'(ref_q) >> 1);
  assign res_rise_now = residue_scaled > ref_rise_now;

  a_rise_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sched_store_decide |-> res_rise_q == res_rise_now)
  else report_failure("supervisor: registered rise comparison stale at the decision");

  // A lowered ROLL_RUN fires at the next rise window, so the run stays below
  // the largest limit 15 << 1.
  a_rise_run_below_top :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(rise_run_q) < (ROLL_RUN_MAX << 1))
  else report_failure("supervisor: rise run at or above ROLL_RUN_MAX << 1");

  a_rise_run_clear_at_rollback :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sup_store_decision_q.rollback |-> rise_run_q == '0)
  else report_failure("supervisor: rise run not restarted by a rollback");

  a_rise_run_moves_at_events :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$stable(
      rise_run_q
  ) |-> sup_reg_window_done || ($past(
      store_reg_load_done
  ) && (rise_run_q == '0)))
  else report_failure("supervisor: rise run changed outside a decision or carried-out load");

  // ==========================================================================
  // REF step toward R
  // ==========================================================================
  longint ref_step_now;

  assign ref_step_now = ref_step(longint'(ref_q), residue_scaled, int'(cfg.ref_shift));

  a_ref_step_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sched_store_decide |-> longint'(ref_average_q) == ref_step_now)
  else report_failure("supervisor: REF step is not the rounded step toward R at the decision");

  // every R that differs from REF moves it, and no step passes R
  a_ref_step_toward_r :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sched_store_decide && (residue_scaled != longint'(ref_q)) |->
      (longint'(ref_average_q) != longint'(ref_q)) &&
      ((residue_scaled > longint'(ref_q)) ? (longint'(ref_average_q) <= residue_scaled) :
                                            (longint'(ref_average_q) >= residue_scaled)))
  else report_failure("supervisor: REF step stands still or passes R");

  a_ref_held_unless_watched :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sup_reg_window_done && !watched_seen |-> ref_q == $past(
      ref_q
  ))
  else report_failure("supervisor: REF changed at a decision without a watched window");

  a_ref_set_or_stepped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    watched_seen && ref_valid_q |-> (longint'(ref_q) == $past(
      residue_scaled
  )) || (ref_q == $past(
      ref_average_q
  )))
  else report_failure("supervisor: REF after a watched window is neither R nor the step toward it");

  // a restore and a jump restart REF at R unless they are growth windows
  a_ref_restart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) watched_seen && $past(
      ref_valid_q && restart_now
  ) |-> ref_valid_q && (longint'(ref_q) == $past(
      residue_scaled
  )))
  else report_failure("supervisor: restore or undirected jump did not restart REF at R");

  a_restore_growth_steps_ref :
  assert property (@(posedge clk_i) disable iff (!rst_ni) watched_seen && $past(
      ref_valid_q && restore_now && growth_now
  ) |-> sup_store_decision_q.rollback || (ref_q == $past(
      ref_average_q
  )))
  else report_failure("supervisor: restoring growth window restarted REF");

  // ==========================================================================
  // Climb window
  // ==========================================================================
  longint ref_climb_now;
  logic   res_climb_now;

  assign ref_climb_now = longint'(ref_q) + (longint'(ref_q) >> 3);
  assign res_climb_now = residue_scaled > ref_climb_now;

  a_climb_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sched_store_decide |-> res_climb_q == res_climb_now)
  else report_failure("supervisor: registered climb comparison stale at the decision");

  // a climb window clears the good run and takes no snapshot, whatever step it stops at
  a_climb_blocks_good_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni) watched_seen && $past(
      ref_valid_q && last_valid_q && res_climb_now && solver_sup_dir_pos_q
  ) |-> (good_run_q == '0) && !sup_reg_snapshot)
  else report_failure("supervisor: climb window counted in the good run or took a snapshot");

  // ==========================================================================
  // Snapshot guard
  // ==========================================================================
  longint guard_bound_now;
  longint guard_limit_now;
  longint guard_added_now;
  longint ref_ceil_now;
  longint ref_level_now;
  logic   guard_forbids_now;
  logic   jump_now;
  logic   growth_now;
  logic   restart_now;
  logic   climb_window_now;
  logic   guard_full_now;
  logic   guard_reach_now;
  logic   guard_ends_now;

  assign guard_bound_now = longint'(snap_res_q) << (REF_FRAC + 1);
  assign guard_forbids_now = guard_q && (longint'(ref_q) > guard_bound_now);
  assign guard_limit_now = longint'(GUARD_SCALE) << cfg.ref_shift;
  assign guard_full_now = longint'(guard_count_q) >= guard_limit_now;
  assign guard_reach_now = (longint'(guard_count_q) + 1) >= guard_limit_now;

  // REF rounded up and limited to 32 bits, as recorded by a snapshot
  assign ref_ceil_now = (longint'(ref_q) + (longint'(1) << REF_FRAC) - 1) >> REF_FRAC;
  assign ref_level_now = (ref_ceil_now > RES_MAX) ? RES_MAX : ref_ceil_now;

  // a climb window that gets past the restart and jump checks adds nothing to the count
  assign jump_now = residue_scaled > (longint'(ref_q) << cfg.growth_shift);
  assign growth_now = jump_now && directed_now;
  assign restart_now = (restore_now || jump_now) && !growth_now;
  assign climb_window_now = ref_valid_q && last_valid_q && res_climb_now && solver_sup_dir_pos_q &&
      !restart_now;
  assign guard_added_now = longint'(guard_count_q) + (climb_window_now ? 0 : 1);
  assign guard_ends_now = guard_added_now >= guard_limit_now;

  a_guard_bound_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sched_store_decide |-> ref_guard_ok_q == (longint'(ref_q) <= guard_bound_now))
  else report_failure("supervisor: registered guard bound stale at the decision");

  a_guard_reach_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sched_store_decide |-> (guard_reach_q == guard_reach_now) && (guard_full_q == guard_full_now))
  else report_failure("supervisor: registered guard limit comparison stale at the decision");

  a_guard_blocks_snapshot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sup_reg_window_done && $past(
      guard_forbids_now
  ) |-> !sup_store_decision_q.snapshot && !sup_reg_snapshot)
  else report_failure("supervisor: snapshot taken while REF is above twice the guarded residue");

  a_guard_on_at_rollback :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sup_store_decision_q.rollback |-> guard_q && (guard_count_q == '0))
  else report_failure("supervisor: rollback did not restart the snapshot guard");

  a_guard_on_only_at_rollback :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      guard_q
  ) |-> sup_store_decision_q.rollback)
  else report_failure("supervisor: snapshot guard turned on without a rollback");

  a_guard_off_at_events :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(
      guard_q
  ) |-> sup_reg_snapshot || $past(
      store_reg_load_done
  ) || (watched_seen && $past(
      guard_ends_now
  )))
  else report_failure("supervisor: snapshot guard turned off without a snapshot, load or limit");

  a_guard_off_at_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) watched_seen && $past(
      guard_q && guard_ends_now
  ) |-> !guard_q || sup_store_decision_q.rollback)
  else report_failure("supervisor: snapshot guard outlived 8 << REF_SHIFT counted windows");

  a_guard_off_at_snapshot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sup_reg_snapshot |-> !guard_q && (longint'(snap_res_q) == $past(
      ref_level_now
  )))
  else report_failure("supervisor: snapshot left the guard on or did not record REF rounded up");

  a_guard_off_at_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      store_reg_load_done
  ) |-> !guard_q && (guard_count_q == '0) && (snap_res_q == '0))
  else report_failure("supervisor: carried-out load left the guard on or kept SNAP_RES");

  // windows that are not watched and climb windows leave the count alone
  a_guard_count_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sup_reg_window_done && $past(
      guard_q
  ) && guard_q &&
      !sup_store_decision_q.rollback |-> longint'(guard_count_q) == (watched_seen ? $past(
      guard_added_now
  ) : longint'($past(
      guard_count_q
  ))))
  else
    report_failure(
        "supervisor: guard count did not count exactly the watched windows that do not climb");

  a_guard_off_count_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !guard_q |-> guard_count_q == '0)
  else report_failure("supervisor: guard count not zero while the guard is off");

  a_guard_count_below_top :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    longint'(guard_count_q) < (longint'(GUARD_SCALE) << SHIFT_MAX))
  else report_failure("supervisor: guard count at or above 8 << 15");

  a_guard_moves_at_events :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$stable(
      guard_q
  ) || !$stable(
      guard_count_q
  ) |-> sup_reg_window_done || $past(
      store_reg_load_done
  ))
  else report_failure("supervisor: guard changed outside a decision or carried-out load");

  a_snap_res_moves_at_events :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$stable(
      snap_res_q
  ) |-> sup_reg_snapshot || $past(
      store_reg_load_done
  ))
  else report_failure("supervisor: SNAP_RES changed without a snapshot or carried-out load");

  // ==========================================================================
  // Saturation run
  // ==========================================================================
  logic [RUN_LEN_W-1:0] saturate_before_q;
  int                   saturate_count;

  assign saturate_count = int'(saturate_before_q) + 1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      saturate_before_q <= '0;
    end else if (sched_store_decide) begin
      saturate_before_q <= saturate_run_q;
    end
  end

  a_saturate_run_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    skew_held_seen |-> (sup_store_decision_q.rollback == (saturate_count >= int'(cfg.roll_run))) &&
      (int'(saturate_run_q) == ((saturate_count >= int'(cfg.roll_run)) ? 0 : saturate_count)))
  else report_failure("supervisor: saturation run did not count a held skew update or roll back");

  a_saturate_run_applied :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    skew_applied_seen |-> saturate_run_q == '0)
  else report_failure("supervisor: saturation run not cleared by an applied skew update");

  // a deficit hold leaves the run alone, and only a watched one can roll back
  a_saturate_run_other :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sup_reg_window_done && !skew_applied_seen && !skew_held_seen |->
      (saturate_run_q == saturate_before_q) && (!sup_store_decision_q.rollback || watched_seen))
  else
    report_failure("supervisor: saturation run moved at a decision that neither applied nor held");

  a_saturate_run_moves_at_events :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$stable(
      saturate_run_q
  ) |-> sup_reg_window_done || ($past(
      store_reg_load_done
  ) && (saturate_run_q == '0)))
  else report_failure("supervisor: saturation run changed outside a decision or carried-out load");

  a_saturate_run_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      store_reg_load_done
  ) |-> saturate_run_q == '0)
  else report_failure("supervisor: saturation run not cleared by a carried-out load");

  a_saturate_run_below_top :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(saturate_run_q) < ROLL_RUN_MAX)
  else report_failure("supervisor: saturation run at or above ROLL_RUN_MAX");

  // ==========================================================================
  // Miss counts
  // ==========================================================================
  logic [  RATE_W-1:0]                   decide_rate_q;
  logic [RATE_NUM-1:0][MISS_COUNT_W-1:0] miss_before_q;
  logic [RATE_NUM-1:0][MISS_COUNT_W-1:0] miss_expected;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decide_rate_q <= '0;
      miss_before_q <= '0;
    end else if (sched_store_decide) begin
      decide_rate_q <= sched_loop_window_q.rate;
      miss_before_q <= miss_count_q;
    end
  end

  // a rejected window adds one up to 15, an accepted one clears, other rates keep theirs
  always_comb begin
    miss_expected = miss_before_q;
    for (int r = 0; r < RATE_NUM; r++) begin
      if (int'(decide_rate_q) == r) begin
        if (!sup_reg_reject) begin
          miss_expected[r] = '0;
        end else if (int'(miss_before_q[r]) < MISS_MAX) begin
          miss_expected[r] = miss_before_q[r] + 1'b1;
        end
      end
    end
  end

  a_miss_count_update :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sup_reg_window_done |-> miss_count_q == miss_expected)
  else report_failure("supervisor: miss count not counted or cleared by the window of its rate");

  a_miss_count_moves_at_decisions :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$stable(
      miss_count_q
  ) |-> sup_reg_window_done)
  else report_failure("supervisor: miss count changed outside a decision");

  // ==========================================================================
  // Left-out rates and agreement
  // ==========================================================================
  logic [RATE_NUM-1:0] left_out_now;
  logic [LOOP_NUM-1:0] agree_now;
  logic                nothing_compared;

  always_comb begin
    longint norms[LOOP_NUM];
    norms[LOOP_SKEW] = longint'(solver_sup_residue_q);
    norms[LOOP_OFS]  = longint'(og_sup_norm_ofs_q);
    norms[LOOP_GAIN] = longint'(og_sup_norm_gain_q);

    for (int r = 0; r < RATE_NUM; r++) begin
      left_out_now[r] = (cfg.hold_limit != '0) && (miss_count_q[r] >= cfg.hold_limit);
    end

    // every entry not left out is valid and within its bound
    agree_now        = '1;
    nothing_compared = 1'b1;
    for (int r = 0; r < RATE_NUM; r++) begin
      if ((r != int'(sched_loop_window_q.rate)) && !left_out_now[r]) begin
        nothing_compared = 1'b0;
        for (int l = 0; l < LOOP_NUM; l++) begin
          if (sched_loop_window_q.restart || !history_valid_q[r] ||
              (norms[l] > (longint'(history_norm_q[r][l]) << cfg.agree_shift))) begin
            agree_now[l] = 1'b0;
          end
        end
      end
    end
    if (!sched_loop_window_q.intv_en) begin
      agree_now = '1;
    end
  end

  a_left_out_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sched_store_decide |-> left_out_q == left_out_now)
  else report_failure("supervisor: left-out rates differ from the miss counts and HOLD_LIMIT");

  a_agree_rule :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sched_store_decide |-> agree_q == agree_now)
  else report_failure("supervisor: agreement differs from the entries that are not left out");

  a_nothing_compared_agrees :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sched_store_decide && nothing_compared |-> &agree_q)
  else report_failure("supervisor: a loop held with both other rates left out");

endmodule

bind skw_supervisor skw_supervisor_checker #(
    .GEAR_RUN_W(GEAR_RUN_W),
    .RISE_RUN_W(RISE_RUN_W)
) u_supervisor_checker (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .sched_store_decide    (sched_store_decide),
    .sched_loop_window_q   (sched_loop_window_q),
    .reg_store_load_pending(reg_store_load_pending),
    .store_reg_load_done   (store_reg_load_done),
    .cap_sup_stats_valid   (cap_sup_stats_valid),
    .solver_sup_done_q     (solver_sup_done_q),
    .og_sup_done_q         (og_sup_done_q),
    .store_sup_saturate    (store_sup_saturate),
    .solver_sup_residue_q  (solver_sup_residue_q),
    .solver_sup_dir_pos_q  (solver_sup_dir_pos_q),
    .solver_sup_near_q     (solver_sup_near_q),
    .solver_sup_gap_q      (solver_sup_gap_q),
    .solver_sup_deriv_exp_q(solver_sup_deriv_exp_q),
    .og_sup_norm_ofs_q     (og_sup_norm_ofs_q),
    .og_sup_norm_gain_q    (og_sup_norm_gain_q),
    .sup_store_decision_q  (sup_store_decision_q),
    .sup_solver_gear       (sup_solver_gear),
    .sup_solver_ready      (sup_solver_ready),
    .sup_og_compared       (sup_og_compared),
    .sup_reg_window_done   (sup_reg_window_done),
    .sup_reg_reject        (sup_reg_reject),
    .sup_reg_hold          (sup_reg_hold),
    .sup_reg_cause         (sup_reg_cause),
    .sup_reg_gear          (sup_reg_gear),
    .sup_reg_snapshot      (sup_reg_snapshot),
    .gear_run_q            (gear_run_q),
    .gear_reach_q          (gear_reach_q),
    .ref_q                 (ref_q),
    .ref_valid_q           (ref_valid_q),
    .ref_average_q         (ref_average_q),
    .res_climb_q           (res_climb_q),
    .res_rise_q            (res_rise_q),
    .good_run_q            (good_run_q),
    .rise_run_q            (rise_run_q),
    .saturate_run_q        (saturate_run_q),
    .guard_q               (guard_q),
    .guard_count_q         (guard_count_q),
    .guard_full_q          (guard_full_q),
    .guard_reach_q         (guard_reach_q),
    .ref_guard_ok_q        (ref_guard_ok_q),
    .snap_res_q            (snap_res_q),
    .miss_count_q          (miss_count_q),
    .left_out_q            (left_out_q),
    .history_norm_q        (history_norm_q),
    .history_valid_q       (history_valid_q),
    .agree_q               (agree_q),
    .prec_q                (level_q[LOOP_SKEW]),
    .prec_valid_q          (level_valid_q[LOOP_SKEW]),
    .oprec_q               (level_q[LOOP_OFS]),
    .oprec_valid_q         (level_valid_q[LOOP_OFS]),
    .gprec_q               (level_q[LOOP_GAIN]),
    .gprec_valid_q         (level_valid_q[LOOP_GAIN]),
    .kref_q                (kref_q),
    .kref_count_q          (kref_count_q),
    .saved_gear_q          (saved_gear_q),
    .saved_valid_q         (saved_valid_q),
    .last_valid_q          (last_valid_q),
    .skew_directed_q       (skew_directed_q),
    .skew_confirmed_q      (skew_confirmed_q)
);
