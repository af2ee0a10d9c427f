// ============================================================================
// skw_supervisor_formal.sv : supervisor snapshot guard harness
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
  localparam int EVENT_GAP   = 4;
  localparam int CHANGE_END  = 1;
  localparam int GUARD_SCALE = 8;
  localparam int SHIFT_MAX   = (1 << SHIFT_W) - 1;
  localparam int BOUND_W     = REF_W + 1;
  localparam int LIMIT_W     = GUARD_W + 1;
  localparam int GROWN_W     = REF_W + (1 << GROWTH_W);
  localparam int JUMP_SHIFT  = 2;
  localparam int KREF_FORGET = 16;
  // verilog_format: on

  // ==========================================================================
  // Design
  // ==========================================================================
  // only the rollback and snapshot fields of the verdict are checked
  // verilator lint_off UNUSEDSIGNAL
  skw_decision_t sup_store_decision_q;
  // verilator lint_on UNUSEDSIGNAL
  logic          sup_solver_ready;
  logic          sup_reg_snapshot;
  logic [CAUSE_W-1:0] sup_reg_cause;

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
  // A decision or a carried-out load comes at least EVENT_GAP clocks after the
  // last of either. The window settings and the solver results change only in
  // the clock after such an event, so they hold for EVENT_GAP - 1 clocks before
  // a decision, because the supervisor registers its precision comparisons
  // from them and from the levels that the last decision left. The settings
  // keep the nonzero runs and GROWTH_SHIFT that the register file enforces.
  // Every other input is free in every clock.
  logic                      started_q;
  logic        [SINCE_W-1:0] since_event_q;
  skw_window_t               window_q;
  logic        [  RES_W-1:0] residue_q;
  logic        [  EXP_W-1:0] deriv_exp_q;
  logic                      dir_pos_q;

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
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    if (sched_store_decide || store_reg_load_done) begin
      assume (since_event_q >= SINCE_W'(EVENT_GAP));
    end
    assume (!(sched_store_decide && store_reg_load_done));
    assume (sched_loop_window_q.loop.snap_run != '0);
    assume (sched_loop_window_q.loop.roll_run != '0);
    assume (sched_loop_window_q.loop.growth_shift != '0);
    assume (sched_loop_window_q.loop.gear_run != '0);
    if (since_event_q >= SINCE_W'(CHANGE_END)) begin
      assume (sched_loop_window_q == window_q);
      assume (solver_sup_residue_q == residue_q);
      assume (solver_sup_deriv_exp_q == deriv_exp_q);
      assume (solver_sup_dir_pos_q == dir_pos_q);
    end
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
  logic               confirmed;
  logic               forget;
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
    confirmed = u_sup.level_valid_q[LOOP_SKEW] && u_sup.last_valid_q && solver_sup_dir_pos_q &&
        (int'(solver_sup_deriv_exp_q) >= int'(u_sup.kref_q) - 1);
    forget = (solver_sup_deriv_exp_q < u_sup.kref_q) && (int'(u_sup.kref_count_q) + 1 >= KREF_FORGET);
    restore = u_sup.level_valid_q[LOOP_SKEW] && (deficit > 0) && confirmed && u_sup.saved_valid_q && !forget &&
        !sched_loop_window_q.step_changed;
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
      (residue_scaled > ref_full + (ref_full >> 3)) && !restore && !(jump && !confirmed);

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

  always_ff @(posedge clk_i) begin
    past_rst_q       <= rst_ni;
    past_decide_q    <= sched_store_decide;
    past_saturate_q  <= store_sup_saturate[LOOP_SKEW];
    past_still_q     <= sched_store_decide && decide_still;
    past_load_done_q <= store_reg_load_done;
    past_forbid_q    <= sched_store_decide && guard_forbids;
    past_ends_q      <= guard_ends;
    past_added_q     <= guard_added;
    past_level_q     <= ref_level;
    past_guard_q     <= u_sup.guard_q;
    past_count_q     <= u_sup.guard_count_q;
    past_snap_res_q  <= u_sup.snap_res_q;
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
      assert (!guard_off || sup_reg_snapshot || past_load_done_q ||
              (watched && past_ends_q));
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
      assert (!(past_decide_q && !watched && !sup_store_decision_q.rollback) ||
              guard_kept);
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
    end
  end

endmodule
