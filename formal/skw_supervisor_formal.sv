// ============================================================================
// skw_supervisor_formal.sv : supervisor snapshot guard and precision watch harness
// ============================================================================
module skw_supervisor_formal
  import skw_pkg::*;
#(
    parameter int M = 2,
    parameter int N = 10
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           sched_store_decide,
    input skw_window_t                    sched_loop_window_q,
    input logic                           reg_store_load_pending,
    input logic                           store_reg_load_done,
    input logic                           cap_sup_stats_valid,
    input logic        [CLIP_COUNT_W-1:0] cap_sup_clip_count,
    input logic        [           M-1:0] cap_sup_stuck,
    input logic                           cap_sup_bad,
    input logic                           cap_reg_rot_fault,
    input logic                           solver_sup_done_q,
    input logic                           og_sup_done_q,
    input logic                           solver_sup_deriv_pos_q,
    input logic                           solver_sup_dir_pos_q,
    input logic                           solver_sup_near_q,
    input logic        [       GAP_W-1:0] solver_sup_gap_q,
    input logic        [       EXP_W-1:0] solver_sup_deriv_exp_q,
    input logic        [       RES_W-1:0] solver_sup_residue_q,
    input logic signed [ POWER_EXP_W-1:0] og_sup_power_exp_q,
    input logic        [      NORM_W-1:0] og_sup_norm_ofs_q,
    input logic        [      NORM_W-1:0] og_sup_norm_gain_q,
    input logic                           og_sup_ofs_dir_pos_q,
    input logic                           og_sup_gain_dir_pos_q,
    input logic        [    LOOP_NUM-1:0] store_sup_saturate
);

  // verilog_format: off
  localparam int SINCE_W     = 3;
  localparam int LOAD_GAP    = 4;
  localparam int SETTLE_W    = 4;
  localparam int SETTLE_MIN  = 8;
  localparam int GUARD_SCALE = 8;
  localparam int SHIFT_MAX   = (1 << SHIFT_W) - 1;
  localparam int BOUND_W     = REF_W + 1;
  localparam int LIMIT_W     = GUARD_W + 1;
  localparam int GROWN_W     = REF_W + (1 << GROWTH_W);
  localparam int JUMP_SHIFT  = 2;
  localparam int LOOP_JUMP_SHIFT = 3;
  localparam int KREF_FORGET = 16;
  localparam int NEAR_SHIFT  = 2;
  localparam int DIRECTED_DEFICIT = 2;
  // verilog_format: on

  // ==========================================================================
  // Design
  // ==========================================================================
  // only the rollback and snapshot fields of the verdict are checked
  // verilator lint_off UNUSEDSIGNAL
  skw_decision_t               sup_store_decision_q;
  // verilator lint_on UNUSEDSIGNAL
  logic                        sup_solver_ready;
  logic                        sup_reg_snapshot;
  logic          [CAUSE_W-1:0] sup_reg_cause;

  /* verilator lint_off PINCONNECTEMPTY */
  skw_supervisor #(
      .M(M),
      .N(N)
  ) u_sup (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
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
      .og_sup_done_q         (og_sup_done_q),
      .solver_sup_deriv_pos_q(solver_sup_deriv_pos_q),
      .solver_sup_dir_pos_q  (solver_sup_dir_pos_q),
      .solver_sup_near_q     (solver_sup_near_q),
      .solver_sup_gap_q      (solver_sup_gap_q),
      .solver_sup_deriv_exp_q(solver_sup_deriv_exp_q),
      .solver_sup_residue_q  (solver_sup_residue_q),
      .og_sup_power_exp_q    (og_sup_power_exp_q),
      .og_sup_norm_ofs_q     (og_sup_norm_ofs_q),
      .og_sup_norm_gain_q    (og_sup_norm_gain_q),
      .og_sup_ofs_dir_pos_q  (og_sup_ofs_dir_pos_q),
      .og_sup_gain_dir_pos_q (og_sup_gain_dir_pos_q),
      .store_sup_saturate    (store_sup_saturate),
      .sup_store_decision_q  (sup_store_decision_q),
      .sup_solver_gear       (),
      .sup_solver_ready      (sup_solver_ready),
      .sup_og_compared       (),
      .sup_reg_window_done   (),
      .sup_reg_reject        (),
      .sup_reg_hold          (),
      .sup_reg_cause         (sup_reg_cause),
      .sup_reg_deriv_exp     (),
      .sup_reg_deriv_pos     (),
      .sup_reg_residue       (),
      .sup_reg_power_exp     (),
      .sup_reg_gear          (),
      .sup_reg_snapshot      (sup_reg_snapshot)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Reset and assumptions
  // ==========================================================================
  // A decision comes at least SETTLE_MIN clocks after the last decision or
  // carried-out load and after the last change of the window settings, RES, k,
  // the direction flag, G, the near flag and the offset and gain norms, as in
  // the block, where every result is stable from 8 clocks before the decision.
  // A carried-out load comes at least LOAD_GAP clocks after the last event.
  // The settings keep the nonzero runs and GROWTH_SHIFT that the register file
  // enforces. Every other input is free in every clock.
  logic                       started_q;
  logic        [ SINCE_W-1:0] since_event_q;
  logic        [SETTLE_W-1:0] settle_q;
  logic        [SETTLE_W-1:0] settled;
  logic                       sources_changed;
  skw_window_t                window_q;
  logic        [   RES_W-1:0] residue_q;
  logic        [   EXP_W-1:0] deriv_exp_q;
  logic                       dir_pos_q;
  logic                       near_q;
  logic        [   GAP_W-1:0] gap_q;
  logic        [  NORM_W-1:0] norm_ofs_q;
  logic        [  NORM_W-1:0] norm_gain_q;

  initial started_q = 1'b0;

  // a plain always block, because its register starts from an initial value
  always @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_event_q <= '1;
    end else if (sched_store_decide || store_reg_load_done) begin
      since_event_q <= '0;
    end else if (since_event_q != '1) begin
      since_event_q <= since_event_q + SINCE_W'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    window_q    <= sched_loop_window_q;
    residue_q   <= solver_sup_residue_q;
    deriv_exp_q <= solver_sup_deriv_exp_q;
    dir_pos_q   <= solver_sup_dir_pos_q;
    near_q      <= solver_sup_near_q;
    gap_q       <= solver_sup_gap_q;
    norm_ofs_q  <= og_sup_norm_ofs_q;
    norm_gain_q <= og_sup_norm_gain_q;
  end

  // clock edges over which the state and the sources have stayed as they are now
  assign sources_changed = (sched_loop_window_q != window_q) || (solver_sup_residue_q != residue_q) ||
      (solver_sup_deriv_exp_q != deriv_exp_q) || (solver_sup_dir_pos_q != dir_pos_q) ||
      (solver_sup_near_q != near_q) || (solver_sup_gap_q != gap_q) || (og_sup_norm_ofs_q != norm_ofs_q) ||
      (og_sup_norm_gain_q != norm_gain_q);
  assign settled = sources_changed ? '0 : settle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else if (sched_store_decide || store_reg_load_done) begin
      settle_q <= '0;
    end else if (settled != '1) begin
      settle_q <= settled + SETTLE_W'(1);
    end else begin
      settle_q <= settled;
    end
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    if (sched_store_decide) begin
      assume (settled >= SETTLE_W'(SETTLE_MIN));
    end
    if (store_reg_load_done) begin
      assume (since_event_q >= SINCE_W'(LOAD_GAP));
    end
    assume (!(sched_store_decide && store_reg_load_done));
    assume (sched_loop_window_q.loop.snap_run != '0);
    assume (sched_loop_window_q.loop.roll_run != '0);
    assume (sched_loop_window_q.loop.growth_shift != '0);
    assume (sched_loop_window_q.loop.gear_run != '0);
  end

  // ==========================================================================
  // Confirmation and restore of the precision watch
  // ==========================================================================
  function automatic int clog2_of(input logic [BOUND_W-1:0] value);
    logic [BOUND_W-1:0] rest;
    int                 bits;
    rest = value - BOUND_W'(1);
    bits = 0;
    for (int i = 0; i < BOUND_W; i++) begin
      if (rest[i]) bits = i + 1;
    end
    return (value <= BOUND_W'(1)) ? 0 : bits;
  endfunction

  logic [BOUND_W-1:0] prec_level;
  int                 deficit;
  logic               directed;
  logic               near;
  logic               confirmed;
  logic               forget;
  logic               saved_valid;
  logic               hold;
  logic               restore;

  always_comb begin
    prec_level = (BOUND_W'(u_sup.level_q[LOOP_SKEW]) + BOUND_W'((1 << REF_FRAC) - 1)) >> REF_FRAC;
    deficit    = 0;
    if (clog2_of(BOUND_W'(solver_sup_residue_q)) - clog2_of(prec_level) - JUMP_SHIFT > 0) begin
      deficit += clog2_of(BOUND_W'(solver_sup_residue_q)) - clog2_of(prec_level) - JUMP_SHIFT;
    end
    if (int'(u_sup.kref_q) - int'(solver_sup_deriv_exp_q) - 1 > 0) begin
      deficit += int'(u_sup.kref_q) - int'(solver_sup_deriv_exp_q) - 1;
    end
    directed = u_sup.level_valid_q[LOOP_SKEW] && u_sup.last_valid_q && solver_sup_dir_pos_q &&
        (int'(solver_sup_deriv_exp_q) >= int'(u_sup.kref_q) - 1);
    near = solver_sup_near_q || ((BOUND_W + NEAR_SHIFT)'(solver_sup_gap_q) <=
        ((BOUND_W + NEAR_SHIFT)'(prec_level) << NEAR_SHIFT));
    confirmed = directed && near;
    forget = (solver_sup_deriv_exp_q < u_sup.kref_q) && (int'(u_sup.kref_count_q) + 1 >= KREF_FORGET);
    saved_valid = u_sup.saved_valid_q && !sched_loop_window_q.step_changed;
    hold = u_sup.level_valid_q[LOOP_SKEW] && (deficit > 0) && !confirmed &&
        !(directed && !saved_valid && (deficit <= DIRECTED_DEFICIT));
    restore = u_sup.level_valid_q[LOOP_SKEW] && confirmed && saved_valid &&
        ((deficit > 0) || ((BOUND_W'(solver_sup_residue_q) << REF_FRAC) >= BOUND_W'(u_sup.level_q[LOOP_SKEW])));
  end

  // ==========================================================================
  // Guard bound, level, climb window and limit at full width
  // ==========================================================================
  // only the enables, FREEZE and the supervisor settings are read
  // verilator lint_off UNUSEDSIGNAL
  skw_loop_cfg_t               cfg;
  // verilator lint_on UNUSEDSIGNAL
  logic          [BOUND_W-1:0] residue_scaled;
  logic          [BOUND_W-1:0] ref_full;
  logic          [GROWN_W-1:0] ref_grown;
  logic          [BOUND_W-1:0] ref_ceil;
  logic          [  RES_W-1:0] ref_level;
  logic                        jump;
  logic                        climb_window;
  logic          [LIMIT_W-1:0] guard_limit;
  logic          [LIMIT_W-1:0] guard_added;
  logic                        guard_ends;
  logic                        guard_forbids;
  logic                        decide_still;

  assign cfg = sched_loop_window_q.loop;
  assign residue_scaled = BOUND_W'(solver_sup_residue_q) << REF_FRAC;
  assign ref_full = BOUND_W'(u_sup.ref_q);
  assign ref_grown = GROWN_W'(u_sup.ref_q) << cfg.growth_shift;
  assign ref_ceil = (ref_full + BOUND_W'((1 << REF_FRAC) - 1)) >> REF_FRAC;
  assign ref_level = (ref_ceil > BOUND_W'({RES_W{1'b1}})) ? '1 : RES_W'(ref_ceil);

  // a climb window that gets past the restart and jump checks adds nothing to the count
  assign jump = GROWN_W'(residue_scaled) > ref_grown;
  assign climb_window = u_sup.ref_valid_q && u_sup.last_valid_q && solver_sup_dir_pos_q &&
      (residue_scaled > ref_full + (ref_full >> 3)) && !((restore || jump) && !(jump && directed));

  assign guard_limit = LIMIT_W'(GUARD_SCALE) << cfg.ref_shift;
  assign guard_added = LIMIT_W'(u_sup.guard_count_q) + LIMIT_W'(!climb_window);
  assign guard_ends = guard_added >= guard_limit;
  assign guard_forbids = u_sup.guard_q &&
      ({1'b0, u_sup.ref_q} > {u_sup.snap_res_q, (BOUND_W - RES_W)'(0)});
  assign decide_still = cfg.freeze || reg_store_load_pending ||
      !(cfg.skew_en || cfg.ofs_en || cfg.gain_en);

  // ==========================================================================
  // Values of the previous clock
  // ==========================================================================
  logic               past_rst_q;
  logic               past_decide_q;
  logic               past_saturate_q;
  logic               past_still_q;
  logic               past_load_done_q;
  logic               past_forbid_q;
  logic               past_ends_q;
  logic [LIMIT_W-1:0] past_added_q;
  logic [  RES_W-1:0] past_level_q;
  logic               past_guard_q;
  logic [GUARD_W-1:0] past_count_q;
  logic [  RES_W-1:0] past_snap_res_q;
  logic               past_restore_q;
  logic               past_directed_hold_q;
  logic [BOUND_W-1:0] past_residue_q;
  logic [  EXP_W-1:0] past_deriv_exp_q;
  logic [ GEAR_W-1:0] past_gear_base_q;
  logic               past_forget_saved_q;
  logic [ GEAR_W-1:0] past_saved_gear_q;
  logic               past_prec_kept_q;
  logic               past_prec_above_q;
  logic               past_prec_step_q;
  logic [  REF_W-1:0] past_prec_q;
  logic [  REF_W-1:0] past_prec_next_q;

  always_ff @(posedge clk_i) begin
    past_rst_q <= rst_ni;
    past_decide_q <= sched_store_decide;
    past_saturate_q <= store_sup_saturate[LOOP_SKEW];
    past_still_q <= sched_store_decide && decide_still;
    past_load_done_q <= store_reg_load_done;
    past_forbid_q <= sched_store_decide && guard_forbids;
    past_ends_q <= guard_ends;
    past_added_q <= guard_added;
    past_level_q <= ref_level;
    past_guard_q <= u_sup.guard_q;
    past_count_q <= u_sup.guard_count_q;
    past_snap_res_q <= u_sup.snap_res_q;
    past_restore_q <= sched_store_decide && u_sup.skew_ready && restore && !u_sup.rollback;
    past_directed_hold_q <= sched_store_decide && u_sup.skew_ready && hold && directed && !u_sup.rollback;
    past_residue_q <= residue_scaled;
    past_deriv_exp_q <= solver_sup_deriv_exp_q;
    past_gear_base_q <= u_sup.gear_base;
    past_forget_saved_q <= sched_store_decide && u_sup.skew_ready && u_sup.level_valid_q[LOOP_SKEW] && forget &&
        saved_valid && !restore && !u_sup.rollback;
    past_saved_gear_q <= u_sup.saved_gear_q;
    past_prec_kept_q <= sched_store_decide && u_sup.skew_ready && u_sup.level_valid_q[LOOP_SKEW] && saved_valid &&
        !restore && (residue_scaled >= BOUND_W'(u_sup.level_q[LOOP_SKEW]));
    past_prec_above_q <= residue_scaled > BOUND_W'(u_sup.level_q[LOOP_SKEW]);
    past_prec_step_q <= sched_store_decide && u_sup.skew_ready && u_sup.level_valid_q[LOOP_SKEW] && !restore &&
        (!saved_valid || (residue_scaled < BOUND_W'(u_sup.level_q[LOOP_SKEW])));
    past_prec_q <= u_sup.level_q[LOOP_SKEW];
    past_prec_next_q <= u_sup.level_step_q[LOOP_SKEW];
  end

  // ==========================================================================
  // Snapshot guard
  // ==========================================================================
  logic checked;
  logic watched;
  logic guard_kept;
  logic guard_on;
  logic guard_off;

  assign checked = started_q && rst_ni && past_rst_q;
  assign watched = sup_solver_ready && !past_saturate_q;
  assign guard_kept = (u_sup.guard_q == past_guard_q) && (u_sup.guard_count_q == past_count_q) &&
      (u_sup.snap_res_q == past_snap_res_q);
  assign guard_on = !past_guard_q && u_sup.guard_q;
  assign guard_off = past_guard_q && !u_sup.guard_q;

  always_comb begin
    if (checked) begin
      // no snapshot while the guard is on and REF is above twice SNAP_RES
      assert (!(past_forbid_q && (sup_store_decision_q.snapshot || sup_reg_snapshot)));

      // turned on by a rollback only, with its count at zero
      assert (!sup_store_decision_q.rollback || (u_sup.guard_q && (u_sup.guard_count_q == '0)));
      assert (!guard_on || sup_store_decision_q.rollback);

      // turned off by a snapshot, a carried-out load or the count at its limit
      assert (!guard_off || sup_reg_snapshot || past_load_done_q || (watched && past_ends_q));
      assert (!(past_guard_q && watched && past_ends_q) || !u_sup.guard_q ||
              sup_store_decision_q.rollback);
      assert (!past_load_done_q ||
              (!u_sup.guard_q && (u_sup.guard_count_q == '0) && (u_sup.snap_res_q == '0)));

      // counts watched windows that do not climb
      assert (!(past_guard_q && u_sup.guard_q && watched &&
                !sup_store_decision_q.rollback) || (LIMIT_W'(u_sup.guard_count_q) == past_added_q));
      assert (u_sup.guard_q || (u_sup.guard_count_q == '0));
      assert (u_sup.guard_count_q < (GUARD_W'(GUARD_SCALE) << SHIFT_MAX));

      // left alone by FREEZE, disabled loops, a pending load and windows that are not watched
      assert (!past_still_q || guard_kept);
      assert (!(past_decide_q && !watched && !sup_store_decision_q.rollback) || guard_kept);
      assert (past_decide_q || past_load_done_q || guard_kept);

      // the precision levels never pass the largest norm at the REF scale
      for (int l = 0; l < LOOP_NUM; l++) begin
        assert (!u_sup.level_valid_q[l] || (u_sup.level_q[l] <= (REF_W'({RES_W{1'b1}}) << REF_FRAC)));
      end

      // SNAP_RES is REF rounded up, written by a snapshot and a carried-out load only
      assert (!sup_reg_snapshot || ((u_sup.snap_res_q == past_level_q) && !u_sup.guard_q));
      assert ((u_sup.snap_res_q == past_snap_res_q) || sup_reg_snapshot || past_load_done_q);
    end
  end

  // ==========================================================================
  // Direction, confirmation and restore
  // ==========================================================================
  always_comb begin
    if (checked) begin
      // holds and restores of a ready window follow the deficit, direction and distance
      if (sched_store_decide) begin
        assert (u_sup.deficit_hold == (u_sup.skew_ready && hold));
        assert (u_sup.gear_restore == (u_sup.skew_ready && restore));
      end

      // a held directed window leaves the gear to the gear run
      assert (!past_directed_hold_q || ({1'b0, u_sup.gear_q} <= {1'b0, past_gear_base_q} + (GEAR_W + 1)'(1)));

      // a restore starts PREC, KREF and its count again and drops SAVED
      assert (!past_restore_q || ((BOUND_W'(u_sup.level_q[LOOP_SKEW]) == past_residue_q) &&
              (u_sup.kref_q == past_deriv_exp_q) && (u_sup.kref_count_q == '0) && !u_sup.saved_valid_q));

      // a fall of KREF keeps SAVED
      assert (!past_forget_saved_q || (u_sup.saved_valid_q && (u_sup.saved_gear_q == past_saved_gear_q)));

      // PREC keeps its value at R >= PREC while SAVED is valid, and steps otherwise
      assert (!past_prec_kept_q || (u_sup.level_q[LOOP_SKEW] == past_prec_q));
      assert (!past_prec_step_q || (u_sup.level_q[LOOP_SKEW] == past_prec_next_q));
    end
  end

  // ==========================================================================
  // Settled compare pipelines
  // ==========================================================================
  // Each pipeline register that the supervisor reads at a decision holds the
  // value computed from its stable sources once they have stood for as many
  // clocks as the register lies stages behind them. The induction needs these,
  // as it otherwise starts from stale registers that the block cannot reach.
  // Compares that read a free input (S, the power exponent, the offset and
  // gain direction flags and the capture statistics) are left out.
  localparam int DIFF_W = REF_W + 1;
  localparam int SUM_W = EXP_W + 1;
  localparam int GEAR_RUN_W = RUN_LEN_W + (1 << GEAR_W) - 1;
  localparam int GROW_LO_W = 24;
  localparam int GROW_REF_W = REF_W + 1;
  localparam int PREC_SHIFT = 4;

  always_comb begin
    if (checked && (settled >= SETTLE_W'(1))) begin
      // residue watch and guard
      assert (u_sup.ref_grown_over_q == |(u_sup.ref_grown >> REF_W));
      assert (u_sup.ref_grown_low_q == u_sup.ref_grown[REF_W-1:REF_FRAC]);
      assert (u_sup.ref_diff_q == DIFF_W'($signed(
          {1'b0, u_sup.residue_scaled}
      ) - $signed(
          {1'b0, u_sup.ref_q}
      )));
      assert (u_sup.ref_climb_q == ({1'b0, u_sup.ref_q} + {4'b0000, u_sup.ref_q[REF_W-1:3]}));
      assert (u_sup.ref_rise_q == ({1'b0, u_sup.ref_q} + {2'b00, u_sup.ref_q[REF_W-1:1]}));
      assert (u_sup.res_good_q == ({1'b0, solver_sup_residue_q} <= u_sup.ref_q[REF_W-1:REF_FRAC-1]));
      assert (u_sup.ref_guard_ok_q ==
              ({1'b0, u_sup.ref_q[REF_W-1:REF_FRAC+1], |u_sup.ref_q[REF_FRAC:0]} <= {u_sup.snap_res_q, 1'b0}));
      assert (u_sup.ref_level_q == (&u_sup.ref_q[REF_W-1:REF_FRAC] ? u_sup.ref_q[REF_W-1:REF_FRAC] :
              u_sup.ref_q[REF_W-1:REF_FRAC] + RES_W'(|u_sup.ref_q[REF_FRAC-1:0])));
      assert (u_sup.guard_count_up_q == u_sup.guard_count_q + GUARD_W'(1));
      assert (u_sup.guard_limit_q == GUARD_W'(GUARD_W'(GUARD_SCALE) << cfg.ref_shift));

      // gear run
      assert (u_sup.gear_limit_q == u_sup.gear_limit);
      assert (u_sup.gear_count_q == ({1'b0, u_sup.gear_run_base} + (GEAR_RUN_W + 1)'(1)));

      // four times the rounded-up PREC
      assert (u_sup.level_room_q == {({1'b0, u_sup.level_q[LOOP_SKEW][REF_W-1:REF_FRAC]} +
              (RES_W + 1)'(|u_sup.level_q[LOOP_SKEW][REF_FRAC-1:0])), 2'b00});

      // KREF and the gear limit
      assert (u_sup.kref_gap_q == ({1'b0, u_sup.kref_q} + ~{1'b0, solver_sup_deriv_exp_q}));
      assert (u_sup.kref_up_q == (solver_sup_deriv_exp_q >= u_sup.kref_q));
      assert (u_sup.shift_limit_q == ((cfg.skew_shift_max > cfg.skew_shift) ?
              GEAR_W'(cfg.skew_shift_max - cfg.skew_shift) : '0));

      // left-out rates
      for (int r = 0; r < RATE_NUM; r++) begin
        assert (u_sup.left_out_q[r] == ((cfg.hold_limit != '0) && (u_sup.miss_count_q[r] >= cfg.hold_limit)));
      end
    end

    if (checked && (settled >= SETTLE_W'(2))) begin
      assert (u_sup.res_jump_q == (!u_sup.ref_grown_over_q && (solver_sup_residue_q > u_sup.ref_grown_low_q)));
      assert (u_sup.res_not_below_q == !u_sup.ref_diff_q[DIFF_W-1]);
      assert (u_sup.res_climb_q == ({1'b0, solver_sup_residue_q} > u_sup.ref_climb_q[REF_W:REF_FRAC]));
      assert (u_sup.res_rise_q == ({1'b0, solver_sup_residue_q} > u_sup.ref_rise_q[REF_W:REF_FRAC]));
      assert (u_sup.ref_raise_q == (!u_sup.ref_diff_q[DIFF_W-1] && (|u_sup.ref_diff_q)));
      assert (u_sup.ref_diff_up_q == ({1'b0, u_sup.ref_diff_q[REF_W-1:0]} + {1'b0, u_sup.ref_round_mask}));
      assert (u_sup.guard_full_q == (u_sup.guard_count_q >= u_sup.guard_limit_q));
      assert (u_sup.guard_reach_q == (u_sup.guard_count_up_q >= u_sup.guard_limit_q));
      assert (u_sup.gear_reach_q == (u_sup.gear_count_q >= {1'b0, u_sup.gear_limit_q}));
      assert (u_sup.skew_directed_q == (u_sup.dir_pos && (u_sup.kref_part == '0)));
      assert (u_sup.skew_near_q == (solver_sup_near_q || ((RES_W + 3)'(solver_sup_gap_q) <= u_sup.level_room_q)));
      assert (u_sup.raise_open_q == (u_sup.shift_half >= GEAR_W'(2)));
      assert (u_sup.raise_span_q == (u_sup.shift_half - GEAR_W'(2)));
    end

    if (checked && (settled >= SETTLE_W'(3))) begin
      assert (u_sup.ref_step_q == REF_W'(u_sup.ref_raise_q ? u_sup.ref_step_up : u_sup.ref_step_down));
      assert (u_sup.skew_confirmed_q == (u_sup.dir_pos && (u_sup.kref_part == '0) && u_sup.skew_near_q));
    end

    if (checked && (settled >= SETTLE_W'(4))) begin
      assert (u_sup.ref_average_q == (u_sup.ref_q + u_sup.ref_step_q));
    end

    if (checked && (settled >= SETTLE_W'(5))) begin
      assert (u_sup.skew_deficit_q == ((u_sup.residue_part != '0) || (u_sup.kref_part != '0)));
      assert (u_sup.deficit_sum_q == (u_sup.residue_part + u_sup.kref_part));
    end

    if (checked && (settled >= SETTLE_W'(6))) begin
      assert (u_sup.deficit_wide_q == (u_sup.deficit_sum_q > SUM_W'(DIRECTED_DEFICIT)));
      assert (u_sup.raise_target_q ==
              ((u_sup.raise_open_q && (u_sup.deficit_sum_q <= SUM_W'(u_sup.raise_span_q))) ?
              {u_sup.deficit_sum_q[GEAR_W-2:0] + (GEAR_W - 1)'(2), 1'b0} : u_sup.shift_limit_q));
    end

    if (checked && (settled >= SETTLE_W'(7))) begin
      assert (u_sup.raise_gear_q ==
              ((u_sup.raise_target_q > u_sup.gear_base) ? u_sup.raise_target_q : u_sup.gear_base));
      assert (u_sup.raise_room_q ==
              ((u_sup.gear_base < u_sup.shift_limit_q) && (u_sup.raise_target_q < u_sup.shift_limit_q)));
      assert (u_sup.raise_reach_q == ((cfg.gear_run == '0) || ((cfg.gear_run == RUN_LEN_W'(1)) &&
              (u_sup.gear_base == '0) && (u_sup.raise_target_q == '0))));
    end
  end

  // agreement bounds
  for (genvar l = 0; l < LOOP_NUM; l++) begin : g_agree_settle
    for (genvar k = 0; k < 2; k++) begin : g_other
      always_comb begin
        if (checked && (settled >= SETTLE_W'(1))) begin
          assert (u_sup.bound_over_q[l][k] == |(u_sup.g_agree_loop[l].g_other[k].bound >> NORM_W));
          assert (u_sup.bound_low_q[l][k] == u_sup.g_agree_loop[l].g_other[k].bound[NORM_W-1:0]);
        end
      end
    end

    always_comb begin
      if (checked && (settled >= SETTLE_W'(2))) begin
        assert (u_sup.agree_q[l] == (!sched_loop_window_q.intv_en || (&u_sup.g_agree_loop[l].bound_ok)));
      end
    end
  end

  // offset and gain spans
  for (genvar l = LOOP_OFS; l <= LOOP_GAIN; l++) begin : g_span_settle
    for (genvar k = 0; k < 2; k++) begin : g_other
      always_comb begin
        if (checked && (settled >= SETTLE_W'(1))) begin
          assert (u_sup.g_loop_hold[l].g_other[k].floor_q ==
                  (u_sup.history_norm_q[u_sup.other_rate[k]][l] >> cfg.agree_shift));
        end
        if (checked && (settled >= SETTLE_W'(2))) begin
          assert (u_sup.g_loop_hold[l].span_ok_q[k] == ((u_sup.bound_over_q[l][k] ||
                  (u_sup.value[l] <= u_sup.bound_low_q[l][k])) &&
                  (u_sup.g_loop_hold[l].g_other[k].floor_q <= u_sup.value[l])));
        end
      end
    end
  end

  // precision levels, their exponents, growth and next value
  for (genvar l = 0; l < LOOP_NUM; l++) begin : g_level_settle
    localparam int LEVEL_JUMP = (l == LOOP_SKEW) ? JUMP_SHIFT : LOOP_JUMP_SHIFT;

    logic [    SUM_W-1:0] value_bound;
    logic [GROW_LO_W-1:0] level_low;
    logic [GROW_LO_W-1:0] level_low_shifted;

    assign value_bound = u_sup.g_level[l].value_lower_q ? u_sup.g_level[l].level_bound_lower_q :
        u_sup.g_level[l].level_bound_exact_q;
    assign level_low = u_sup.level_q[l][GROW_LO_W-1:0];
    assign level_low_shifted = u_sup.level_q[l][GROW_LO_W+PREC_SHIFT-1:PREC_SHIFT];

    always_comb begin
      if (checked && (settled >= SETTLE_W'(1))) begin
        assert (u_sup.g_level[l].level_top_q == u_sup.g_level[l].level_top);
        assert (u_sup.g_level[l].level_lower_q == u_sup.g_level[l].level_lower);
        assert (u_sup.g_level[l].value_top_q == u_sup.g_level[l].value_top);
        assert (u_sup.g_level[l].value_lower_q == u_sup.g_level[l].value_lower);
        assert ({u_sup.g_level[l].grown_carry_q, u_sup.g_level[l].grown_low_q} ==
                ({1'b0, level_low} + {1'b0, level_low_shifted}));
        assert (u_sup.g_level[l].value_below_q == ({u_sup.value[l], 1'b0} <
                {u_sup.level_q[l][REF_W-1:REF_FRAC], |u_sup.level_q[l][REF_FRAC-1:0]}));
      end

      if (checked && (settled >= SETTLE_W'(2))) begin
        assert (u_sup.g_level[l].level_sum_q ==
                (SUM_W'(u_sup.g_level[l].level_top_q) + SUM_W'(u_sup.g_level[l].level_lower_q)));
        assert (u_sup.g_level[l].grown_q ==
                GROW_REF_W'(u_sup.level_q[l]) + GROW_REF_W'(u_sup.level_q[l] >> PREC_SHIFT));
      end

      if (checked && (settled >= SETTLE_W'(3))) begin
        if (u_sup.g_level[l].level_sum_q > SUM_W'(REF_FRAC)) begin
          assert (u_sup.g_level[l].level_bound_lower_q ==
                  u_sup.g_level[l].level_sum_q - SUM_W'(REF_FRAC + 1 - LEVEL_JUMP));
          assert (u_sup.g_level[l].level_bound_exact_q == u_sup.g_level[l].level_sum_q - SUM_W'(REF_FRAC - LEVEL_JUMP));
        end else begin
          assert (u_sup.g_level[l].level_bound_lower_q == SUM_W'(LEVEL_JUMP - 1));
          assert (u_sup.g_level[l].level_bound_exact_q == SUM_W'(LEVEL_JUMP));
        end
        assert (u_sup.g_level[l].grown_cap_q ==
                (u_sup.g_level[l].grown_q[GROW_REF_W-1:REF_FRAC] >= {1'b0, u_sup.value[l]}));
      end

      if (checked && (settled >= SETTLE_W'(4))) begin
        assert (u_sup.value_gap_q[l] == (SUM_W'(u_sup.g_level[l].value_top_q) - value_bound));
      end
    end
  end

  // skew level falls by half its distance
  always_comb begin
    if (checked && (settled >= SETTLE_W'(1))) begin
      assert (u_sup.g_level[LOOP_SKEW].g_half.mean_high_q ==
              ({1'b0, u_sup.level_q[LOOP_SKEW][REF_W-1:REF_FRAC]} + {1'b0, solver_sup_residue_q} +
              (RES_W + 1)'(&u_sup.level_q[LOOP_SKEW][REF_FRAC-1:0])));
      assert (u_sup.g_level[LOOP_SKEW].g_half.mean_low_q ==
              (REF_FRAC - 1)'((u_sup.level_q[LOOP_SKEW][REF_FRAC-1:0] + REF_FRAC'(1)) >> 1));
    end

    if (checked && (settled >= SETTLE_W'(4))) begin
      if (u_sup.g_level[LOOP_SKEW].value_below_q) begin
        assert (u_sup.level_step_q[LOOP_SKEW] ==
                {u_sup.g_level[LOOP_SKEW].g_half.mean_high_q, u_sup.g_level[LOOP_SKEW].g_half.mean_low_q});
      end else begin
        assert (u_sup.level_step_q[LOOP_SKEW] == (u_sup.g_level[LOOP_SKEW].grown_cap_q ?
                u_sup.g_level[LOOP_SKEW].value_scaled : u_sup.g_level[LOOP_SKEW].grown_q[REF_W-1:0]));
      end
    end
  end

  // offset and gain levels fall to the value
  for (genvar l = LOOP_OFS; l <= LOOP_GAIN; l++) begin : g_drop_settle
    always_comb begin
      if (checked && (settled >= SETTLE_W'(4))) begin
        assert (u_sup.level_step_q[l] ==
                ((u_sup.g_level[l].value_below_q || u_sup.g_level[l].grown_cap_q) ?
                u_sup.g_level[l].value_scaled : u_sup.g_level[l].grown_q[REF_W-1:0]));
      end
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  always_comb begin
    if (checked) begin
      cover (past_guard_q && sup_reg_snapshot);
      cover (guard_off && watched && !sup_reg_snapshot);
      cover (past_guard_q && sup_store_decision_q.rollback);
      cover (past_guard_q && u_sup.guard_q && watched && (past_count_q != '0) &&
             (u_sup.guard_count_q == past_count_q));
      cover (guard_off && past_load_done_q);
      cover (past_guard_q && u_sup.guard_q && watched && sup_reg_cause[CAUSE_SKEW_HOLD] &&
             (u_sup.guard_count_q != past_count_q));
      cover (sched_store_decide && u_sup.skew_watched && u_sup.res_good_q && !u_sup.climb &&
             guard_forbids && (u_sup.snap_res_q != '0));
      cover (past_restore_q && (u_sup.gear_q != past_gear_base_q));
      cover (past_directed_hold_q && u_sup.saved_valid_q);
      cover (past_prec_kept_q && past_prec_above_q && u_sup.saved_valid_q);
    end
  end

endmodule
