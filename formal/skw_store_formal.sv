// ============================================================================
// skw_store_formal.sv : coefficient store and solver update harness
// ============================================================================
module skw_store_formal
  import skw_pkg::*;
#(
    parameter  int M           = 4,
    parameter  int N           = 10,
    parameter  bit SOLVER_FEED = 1'b0,
    parameter  int GROUP       = 0,
    localparam int CORR_W      = 2 * N + 18,
    localparam int DERIV_W     = 2 * N + 26
) (
    input logic                                        clk_i,
    input logic                                        rst_ni,
    // window timing and host load
    input logic                                        sched_store_decide,
    input logic                                        sched_store_swap,
    input logic                                        sched_reg_bank,
    input logic                                        reg_store_load_pending,
    input logic          [      M-1:0][     TAU_W-1:0] reg_store_stage_skew,
    input logic          [      M-1:0][     OFS_W-1:0] reg_store_stage_ofs,
    input logic          [      M-1:0][    GAIN_W-1:0] reg_store_stage_gain,
    // loop results and verdict
    input logic          [      M-1:0][ TAU_UPD_W-1:0] free_update,
    input logic                                        free_solver_done,
    input logic          [      M-1:0][ OFS_UPD_W-1:0] og_store_ofs_update_q,
    input logic          [      M-1:0][GAIN_UPD_W-1:0] og_store_gain_update_q,
    input logic                                        og_sup_done_q,
    input skw_decision_t                               sup_store_decision_q,
    // solver inputs
    input logic                                        corr_solver_valid_q,
    input logic          [      M-1:0][    CORR_W-1:0] corr_solver_sum_q,
    input logic          [DERIV_W-1:0]                 corr_solver_deriv_q,
    input skw_window_t                                 sched_loop_window_q,
    input logic          [ GEAR_W-1:0]                 sup_solver_gear,
    input logic                                        sup_solver_ready
);

  // verilog_format: off
  localparam int LM        = $clog2(M);
  localparam int SINCE_W   = 4;
  localparam int LOAD_GAP  = LM + 4;
  localparam int ENTRY_W   = OFS_UPD_W + 2;
  localparam int NODE_W    = TAU_W + LM;
  localparam int OSUM_W    = OFS_STORE_W + LM;
  localparam int GSUM_W    = GAIN_STORE_W + LM;
  localparam int USUM_W    = TAU_UPD_W + LM;
  localparam int OUSUM_W   = OFS_UPD_W + LM;
  localparam int GUSUM_W   = GAIN_UPD_W + LM;
  localparam int STAGE_W   = OFS_W + LM;

  localparam logic signed [ENTRY_W-1:0] TAU_LIMIT  = ENTRY_W'(1) <<< (TAU_W - 1);
  localparam logic signed [ENTRY_W-1:0] OFS_LIMIT  = ENTRY_W'(1) <<< (OFS_STORE_W - 1);
  localparam logic signed [ENTRY_W-1:0] GAIN_LIMIT = ENTRY_W'(1) <<< (GAIN_STORE_W - 1);
  localparam logic signed [ENTRY_W-1:0] STAGE_HALF = ENTRY_W'(M) <<< (OFS_W - 2);

  // property groups, one proof task each
  localparam int ZERO_SUM  = 0;
  localparam int WHOLE     = 1;
  localparam int OFS_SUM   = 2;
  localparam int FREEZE    = 3;
  localparam int UPDATE    = 4;
  localparam int GAIN_SUM  = 5;
  // verilog_format: on

  // ==========================================================================
  // Design
  // ==========================================================================
  logic [M-1:0][TAU_UPD_W-1:0] solver_store_update_q;
  logic                        solver_sup_done_q;
  logic                        store_sched_swap;
  logic [  2:0]                store_sup_saturate;
  logic                        store_reg_saturate;
  logic                        store_reg_rollback;

  if (SOLVER_FEED) begin : g_solver
    /* verilator lint_off PINCONNECTEMPTY */
    skw_solver #(
        .M(M),
        .N(N)
    ) u_solver (
        .clk_i                 (clk_i),
        .rst_ni                (rst_ni),
        .corr_solver_valid_q   (corr_solver_valid_q),
        .corr_solver_sum_q     (corr_solver_sum_q),
        .corr_solver_deriv_q   (corr_solver_deriv_q),
        .sched_loop_window_q   (sched_loop_window_q),
        .sup_solver_gear       (sup_solver_gear),
        .sup_solver_ready      (sup_solver_ready),
        .solver_sup_done_q     (solver_sup_done_q),
        .solver_sup_deriv_pos_q(),
        .solver_sup_deriv_exp_q(),
        .solver_sup_residue_q  (),
        .solver_sup_dir_pos_q  (),
        .solver_sup_gap_q      (),
        .solver_sup_near_q     (),
        .solver_store_update_q (solver_store_update_q)
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end else begin : g_free
    assign solver_store_update_q = free_update;
    assign solver_sup_done_q     = free_solver_done;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  skw_coef_store #(
      .M(M)
  ) u_store (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .sched_store_decide    (sched_store_decide),
      .sched_store_swap      (sched_store_swap),
      .sched_reg_bank        (sched_reg_bank),
      .store_sched_swap      (store_sched_swap),
      .reg_store_load_pending(reg_store_load_pending),
      .reg_store_stage_skew  (reg_store_stage_skew),
      .reg_store_stage_ofs   (reg_store_stage_ofs),
      .reg_store_stage_gain  (reg_store_stage_gain),
      .store_reg_load_taken  (),
      .store_reg_load_done   (),
      .store_reg_load_refused(),
      .store_reg_snap        (),
      .solver_store_update_q (solver_store_update_q),
      .solver_sup_done_q     (solver_sup_done_q),
      .og_store_ofs_update_q (og_store_ofs_update_q),
      .og_store_gain_update_q(og_store_gain_update_q),
      .og_sup_done_q         (og_sup_done_q),
      .store_sup_saturate    (store_sup_saturate),
      .sup_store_decision_q  (sup_store_decision_q),
      .store_reg_saturate    (store_reg_saturate),
      .store_reg_rollback    (store_reg_rollback),
      .store_bank_we         (),
      .store_bank_sel        (),
      .store_bank_index      (),
      .store_bank_entry      ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Sums and range checks at full width
  // ==========================================================================
  // Every sum is taken modulo a width that holds it exactly, which keeps the
  // solver in one modular ring and makes a zero test exact.
  function automatic logic [NODE_W-1:0] tau_sum(input logic [M-1:0][TAU_W-1:0] tau);
    logic [NODE_W-1:0] total;
    total = '0;
    for (int m = 0; m < M; m++) begin
      total = total + NODE_W'($signed(tau[m]));
    end
    return total;
  endfunction

  function automatic logic [OSUM_W-1:0] ofs_sum(input logic [M-1:0][OFS_STORE_W-1:0] ofs);
    logic [OSUM_W-1:0] total;
    total = '0;
    for (int m = 0; m < M; m++) begin
      total = total + OSUM_W'($signed(ofs[m]));
    end
    return total;
  endfunction

  function automatic logic [GSUM_W-1:0] gain_sum(input logic [M-1:0][GAIN_STORE_W-1:0] gain);
    logic [GSUM_W-1:0] total;
    total = '0;
    for (int m = 0; m < M; m++) begin
      total = total + GSUM_W'($signed(gain[m]));
    end
    return total;
  endfunction

  // the update vector sums to zero, or one entry sits at a saturation limit
  function automatic bit tau_update_legal(input logic [M-1:0][TAU_UPD_W-1:0] update);
    logic [USUM_W-1:0] total;
    bit                limit;
    total = '0;
    limit = 1'b0;
    for (int m = 0; m < M; m++) begin
      total = total + USUM_W'($signed(update[m]));
      limit |= (update[m] == {1'b0, {(TAU_UPD_W - 1) {1'b1}}}) ||
          (update[m] == {1'b1, {(TAU_UPD_W - 1) {1'b0}}});
    end
    return (total == '0) || limit;
  endfunction

  function automatic bit ofs_update_legal(input logic [M-1:0][OFS_UPD_W-1:0] update);
    logic [OUSUM_W-1:0] total;
    bit                 limit;
    total = '0;
    limit = 1'b0;
    for (int m = 0; m < M; m++) begin
      total = total + OUSUM_W'($signed(update[m]));
      limit |= (update[m] == {1'b0, {(OFS_UPD_W - 1) {1'b1}}}) ||
          (update[m] == {1'b1, {(OFS_UPD_W - 1) {1'b0}}});
    end
    return (total == '0) || limit;
  endfunction

  function automatic bit gain_update_legal(input logic [M-1:0][GAIN_UPD_W-1:0] update);
    logic [GUSUM_W-1:0] total;
    bit                 limit;
    total = '0;
    limit = 1'b0;
    for (int m = 0; m < M; m++) begin
      total = total + GUSUM_W'($signed(update[m]));
      limit |= (update[m] == {1'b0, {(GAIN_UPD_W - 1) {1'b1}}}) ||
          (update[m] == {1'b1, {(GAIN_UPD_W - 1) {1'b0}}});
    end
    return (total == '0) || limit;
  endfunction

  // every entry moved by exactly its update
  function automatic bit tau_added(input logic [M-1:0][TAU_W-1:0] old_tau,
                                   input logic [M-1:0][TAU_UPD_W-1:0] update,
                                   input logic [M-1:0][TAU_W-1:0] new_tau);
    bit exact;
    exact = 1'b1;
    for (int m = 0; m < M; m++) begin
      exact &= (ENTRY_W'($signed(new_tau[m])) ==
                ENTRY_W'($signed(old_tau[m])) + ENTRY_W'($signed(update[m])));
    end
    return exact;
  endfunction

  function automatic bit ofs_added(input logic [M-1:0][OFS_STORE_W-1:0] old_ofs,
                                   input logic [M-1:0][OFS_UPD_W-1:0] update,
                                   input logic [M-1:0][OFS_STORE_W-1:0] new_ofs);
    bit exact;
    exact = 1'b1;
    for (int m = 0; m < M; m++) begin
      exact &= (ENTRY_W'($signed(new_ofs[m])) ==
                ENTRY_W'($signed(old_ofs[m])) + ENTRY_W'($signed(update[m])));
    end
    return exact;
  endfunction

  function automatic bit gain_added(input logic [M-1:0][GAIN_STORE_W-1:0] old_gain,
                                    input logic [M-1:0][GAIN_UPD_W-1:0] update,
                                    input logic [M-1:0][GAIN_STORE_W-1:0] new_gain);
    bit exact;
    exact = 1'b1;
    for (int m = 0; m < M; m++) begin
      exact &= (ENTRY_W'($signed(new_gain[m])) ==
                ENTRY_W'($signed(old_gain[m])) + ENTRY_W'($signed(update[m])));
    end
    return exact;
  endfunction

  // a loop's candidate has an entry outside the store's format
  function automatic bit tau_outside(input logic [M-1:0][TAU_W-1:0] tau,
                                     input logic [M-1:0][TAU_UPD_W-1:0] update);
    logic signed [ENTRY_W-1:0] value;
    bit                        outside;
    outside = 1'b0;
    for (int m = 0; m < M; m++) begin
      value = ENTRY_W'($signed(tau[m])) + ENTRY_W'($signed(update[m]));
      outside |= (value < -TAU_LIMIT) || (value >= TAU_LIMIT);
    end
    return outside;
  endfunction

  function automatic bit ofs_outside(input logic [M-1:0][OFS_STORE_W-1:0] ofs,
                                     input logic [M-1:0][OFS_UPD_W-1:0] update);
    logic signed [ENTRY_W-1:0] value;
    bit                        outside;
    outside = 1'b0;
    for (int m = 0; m < M; m++) begin
      value = ENTRY_W'($signed(ofs[m])) + ENTRY_W'($signed(update[m]));
      outside |= (value < -OFS_LIMIT) || (value >= OFS_LIMIT);
    end
    return outside;
  endfunction

  function automatic bit gain_outside(input logic [M-1:0][GAIN_STORE_W-1:0] gain,
                                      input logic [M-1:0][GAIN_UPD_W-1:0] update);
    logic signed [ENTRY_W-1:0] value;
    bit                        outside;
    outside = 1'b0;
    for (int m = 0; m < M; m++) begin
      value = ENTRY_W'($signed(gain[m])) + ENTRY_W'($signed(update[m]));
      outside |= (value < -GAIN_LIMIT) || (value >= GAIN_LIMIT);
    end
    return outside;
  endfunction

  // a sum of the staged offsets or of the staged gains outside -M * 2^14 to M * 2^14 - 1
  function automatic bit stage_beyond_half(input logic [M-1:0][OFS_W-1:0] ofs,
                                           input logic [M-1:0][GAIN_W-1:0] gain);
    logic signed [ENTRY_W-1:0] ofs_total;
    logic signed [ENTRY_W-1:0] gain_total;
    ofs_total  = '0;
    gain_total = '0;
    for (int m = 0; m < M; m++) begin
      ofs_total  = ofs_total + ENTRY_W'($signed(ofs[m]));
      gain_total = gain_total + ENTRY_W'($signed(gain[m]));
    end
    return (ofs_total < -STAGE_HALF) || (ofs_total >= STAGE_HALF) ||
        (gain_total < -STAGE_HALF) || (gain_total >= STAGE_HALF);
  endfunction

  // ==========================================================================
  // Reset and assumptions
  // ==========================================================================
  // Decisions come at least LOAD_GAP clocks apart, far closer than the
  // specification's window period. In the store groups a verdict comes in the
  // clock after a decision, on loop results that were done and held in the
  // decision clock. It is free in every clock for the solver update.
  logic               started_q;
  logic [SINCE_W-1:0] since_decide_q;

  initial started_q = 1'b0;

  // a plain always block, because its register starts from an initial value
  always @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_decide_q <= '1;
    end else if (sched_store_decide) begin
      since_decide_q <= '0;
    end else if (since_decide_q != '1) begin
      since_decide_q <= since_decide_q + SINCE_W'(1);
    end
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    if (sched_store_decide) begin
      assume (since_decide_q >= SINCE_W'(LOAD_GAP));
    end
    assume (ofs_update_legal(og_store_ofs_update_q));
    assume (gain_update_legal(og_store_gain_update_q));
  end

  if (SOLVER_FEED) begin : g_solver_contract
    // One window is latched in the first clock out of reset and its sums are
    // held. The solver starts every window from the same idle state, so its
    // update does not depend on when the latch comes.
    logic [      M-1:0][CORR_W-1:0] sum_q;
    logic [DERIV_W-1:0]             deriv_q;
    logic                           latched_q;

    initial latched_q = 1'b0;

    always_ff @(posedge clk_i) begin
      sum_q   <= corr_solver_sum_q;
      deriv_q <= corr_solver_deriv_q;
    end

    // a plain always block, because its register starts from an initial value
    always @(posedge clk_i) begin
      if (started_q && rst_ni) begin
        latched_q <= 1'b1;
      end
    end

    always_comb begin
      assume (corr_solver_valid_q == (started_q && rst_ni && !latched_q));
      if (latched_q) begin
        assume (rst_ni);
        assume (corr_solver_sum_q == sum_q);
        assume (corr_solver_deriv_q == deriv_q);
      end
    end
  end else begin : g_update_contract
    always_comb begin
      assume (tau_update_legal(free_update));
    end
  end

  // ==========================================================================
  // Previous clock
  // ==========================================================================
  logic                           past_valid_q;
  logic                           past_done_q;
  logic [M-1:0][       TAU_W-1:0] past_tau_q;
  logic [M-1:0][ OFS_STORE_W-1:0] past_ofs_q;
  logic [M-1:0][GAIN_STORE_W-1:0] past_gain_q;
  logic [M-1:0][       TAU_W-1:0] past_snap_tau_q;
  logic [M-1:0][ OFS_STORE_W-1:0] past_snap_ofs_q;
  logic [M-1:0][GAIN_STORE_W-1:0] past_snap_gain_q;
  logic [M-1:0][   TAU_UPD_W-1:0] past_tau_update_q;
  logic [M-1:0][   OFS_UPD_W-1:0] past_ofs_update_q;
  logic [M-1:0][  GAIN_UPD_W-1:0] past_gain_update_q;
  logic                           past_loops_q;
  logic                           past_rollback_q;
  logic                           past_empty_q;
  logic                           past_snapshot_q;
  logic                           past_load_commit_q;
  logic                           past_pass_active_q;
  logic [  2:0]                   past_apply_q;
  logic                           verdict;
  logic                           verdict_loops;
  logic                           verdict_empty;
  logic [  2:0]                   order;
  logic [  2:0]                   outside;

  assign verdict = sup_store_decision_q.valid && !u_store.load_busy;
  assign verdict_loops = verdict && !sup_store_decision_q.rollback;
  assign verdict_empty = !sup_store_decision_q.rollback && !sup_store_decision_q.snapshot &&
      !sup_store_decision_q.skew && !sup_store_decision_q.ofs && !sup_store_decision_q.gain;
  assign order = {sup_store_decision_q.gain, sup_store_decision_q.ofs, sup_store_decision_q.skew};
  assign outside = {
    gain_outside(u_store.store_gain_q, og_store_gain_update_q),
    ofs_outside(u_store.store_ofs_q, og_store_ofs_update_q),
    tau_outside(u_store.store_tau_q, solver_store_update_q)
  };

  always_ff @(posedge clk_i) begin
    past_valid_q       <= started_q && rst_ni;
    past_done_q        <= solver_sup_done_q && og_sup_done_q;
    past_tau_q         <= u_store.store_tau_q;
    past_ofs_q         <= u_store.store_ofs_q;
    past_gain_q        <= u_store.store_gain_q;
    past_snap_tau_q    <= u_store.snap_tau_q;
    past_snap_ofs_q    <= u_store.snap_ofs_q;
    past_snap_gain_q   <= u_store.snap_gain_q;
    past_tau_update_q  <= solver_store_update_q;
    past_ofs_update_q  <= og_store_ofs_update_q;
    past_gain_update_q <= og_store_gain_update_q;
    past_loops_q       <= verdict_loops;
    past_rollback_q    <= verdict && sup_store_decision_q.rollback;
    past_empty_q       <= verdict && verdict_empty;
    past_snapshot_q    <= verdict_loops && sup_store_decision_q.snapshot;
    past_load_commit_q <= u_store.load_commit;
    past_pass_active_q <= u_store.pass_active_q;
    past_apply_q       <= order & ~outside & {3{verdict_loops}};
  end

  // verdict timing for the store groups
  always_comb begin
    if (GROUP != UPDATE && sup_store_decision_q.valid) begin
      assume (since_decide_q == '0);
      assume (past_done_q);
      assume (solver_store_update_q == past_tau_update_q);
      assume (og_store_ofs_update_q == past_ofs_update_q);
      assume (og_store_gain_update_q == past_gain_update_q);
    end
  end

  // ==========================================================================
  // Induction invariants
  // ==========================================================================
  // A load in progress started at the last decision, each node of the skew sum
  // tree holds the sum of its staged entries from the step after its level on,
  // and the projected entries sum to zero. These split the zero-sum argument
  // into one adder level per step. The first also keeps a load commit out of
  // the clock before a verdict for the whole-update group.
  always_comb begin
    if ((GROUP == ZERO_SUM || GROUP == WHOLE) && rst_ni && started_q) begin
      for (int i = 1; i <= LM + 1; i++) begin
        assert (!u_store.load_step_q[i] || (since_decide_q == SINCE_W'(i - 1)));
      end
    end
  end

  // In the last step of a load the registered offset and gain sum flags
  // stand for the staged values.
  logic stage_beyond;

  assign stage_beyond = stage_beyond_half(u_store.load_ofs_q, u_store.load_gain_q);

  always_comb begin
    if (GROUP == WHOLE && rst_ni && started_q && u_store.load_step_q[LM+1]) begin
      assert (u_store.stage_sum_outside == stage_beyond);
    end
  end

  for (genvar i = 1; i < M; i++) begin : g_node
    localparam int DEPTH = $clog2(i + 1) - 1;
    localparam int LEVEL = LM - DEPTH;
    localparam int COUNT = M >> DEPTH;
    localparam int FIRST = (i - (1 << DEPTH)) * COUNT;

    logic [ NODE_W-1:0] leaves;
    logic [STAGE_W-1:0] ofs_leaves;
    logic [STAGE_W-1:0] gain_leaves;

    always_comb begin
      leaves      = '0;
      ofs_leaves  = '0;
      gain_leaves = '0;
      for (int k = FIRST; k < FIRST + COUNT; k++) begin
        leaves      = leaves + NODE_W'($signed(u_store.load_skew_q[k]));
        ofs_leaves  = ofs_leaves + STAGE_W'($signed(u_store.load_ofs_q[k]));
        gain_leaves = gain_leaves + STAGE_W'($signed(u_store.load_gain_q[k]));
      end
    end

    always_comb begin
      if (GROUP == ZERO_SUM && rst_ni && started_q && (|u_store.load_step_q[LM+1:LEVEL])) begin
        assert (u_store.sum_node_q[i] == leaves);
      end
      if (GROUP == WHOLE && rst_ni && started_q && (|u_store.load_step_q[LM+1:LEVEL])) begin
        assert (u_store.ofs_node_q[i] == ofs_leaves);
        assert (u_store.gain_node_q[i] == gain_leaves);
      end
    end
  end

  logic [NODE_W-1:0] projected_sum;

  always_comb begin
    projected_sum = '0;
    for (int m = 0; m < M; m++) begin
      projected_sum = projected_sum + NODE_W'($signed(u_store.proj_skew_q[m]));
    end
  end

  always_comb begin
    if (GROUP == ZERO_SUM && rst_ni && started_q && u_store.load_step_q[LM+1]) begin
      assert (projected_sum == '0);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  logic checked;

  assign checked = rst_ni && started_q && past_valid_q;

  always_comb begin
    // a load is carried out only with the offset and gain sums in the inner half
    if (GROUP == WHOLE && rst_ni && started_q && u_store.load_commit) begin
      assert (!stage_beyond);
    end

    if (GROUP == ZERO_SUM && rst_ni && started_q) begin
      // zero-sum skews in the store and the snapshot
      assert (tau_sum(u_store.store_tau_q) == '0);
      assert (tau_sum(u_store.snap_tau_q) == '0);
    end

    if (checked) begin
      // The registered range flags stand at a verdict. This is proved in the
      // whole-update group and taken as given in the other store groups.
      if (GROUP == WHOLE && verdict) begin
        assert (u_store.saturate_q == u_store.outside);
        assert (store_sup_saturate == outside);
      end else if (GROUP != UPDATE && verdict) begin
        assume (u_store.saturate_q == u_store.outside);
      end

      // an ordered loop in range moves every entry by exactly its update,
      // any other loop moves none
      if (GROUP == WHOLE && past_loops_q) begin
        assert ((past_apply_q[0] && tau_added(
            past_tau_q, past_tau_update_q, u_store.store_tau_q
        )) || (!past_apply_q[0] && (u_store.store_tau_q == past_tau_q)));
        assert ((past_apply_q[1] && ofs_added(
            past_ofs_q, past_ofs_update_q, u_store.store_ofs_q
        )) || (!past_apply_q[1] && (u_store.store_ofs_q == past_ofs_q)));
        assert ((past_apply_q[2] && gain_added(
            past_gain_q, past_gain_update_q, u_store.store_gain_q
        )) || (!past_apply_q[2] && (u_store.store_gain_q == past_gain_q)));
      end

      // loop updates keep the offset and gain sums
      if (!past_load_commit_q && !past_rollback_q) begin
        if (GROUP == OFS_SUM) begin
          assert (ofs_sum(u_store.store_ofs_q) == ofs_sum(past_ofs_q));
        end
        if (GROUP == GAIN_SUM) begin
          assert (gain_sum(u_store.store_gain_q) == gain_sum(past_gain_q));
        end
      end

      // a verdict with no action changes nothing and starts no bank write
      if (GROUP == FREEZE && past_empty_q && !past_load_commit_q) begin
        assert (u_store.store_tau_q == past_tau_q);
        assert (u_store.store_ofs_q == past_ofs_q);
        assert (u_store.store_gain_q == past_gain_q);
        assert (u_store.snap_tau_q == past_snap_tau_q);
        assert (u_store.snap_ofs_q == past_snap_ofs_q);
        assert (u_store.snap_gain_q == past_snap_gain_q);
        assert (!u_store.pass_active_q || past_pass_active_q);
      end

      // rollback restores the snapshot, a snapshot copies the store before the update
      if (GROUP == FREEZE && past_rollback_q) begin
        assert (u_store.store_tau_q == past_snap_tau_q);
        assert (u_store.store_ofs_q == past_snap_ofs_q);
        assert (u_store.store_gain_q == past_snap_gain_q);
      end
      if (GROUP == FREEZE && past_snapshot_q) begin
        assert (u_store.snap_tau_q == past_tau_q);
        assert (u_store.snap_ofs_q == past_ofs_q);
        assert (u_store.snap_gain_q == past_gain_q);
      end
    end
  end

  if (SOLVER_FEED) begin : g_solver_properties
    // the results stand within the bound, so the check below is not vacuous
    localparam int READY = M * (M / 2 + 1) + 10;

    logic [SINCE_W+2:0] since_latch_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        since_latch_q <= '0;
      end else if (corr_solver_valid_q) begin
        since_latch_q <= (SINCE_W + 3)'(1);
      end else if (since_latch_q != '0 && since_latch_q != '1) begin
        since_latch_q <= since_latch_q + (SINCE_W + 3)'(1);
      end
    end

    always_comb begin
      if (GROUP == UPDATE && rst_ni && started_q) begin
        assert (since_latch_q < (SINCE_W + 3)'(READY) || solver_sup_done_q);
        if (solver_sup_done_q) begin
          assert (tau_update_legal(solver_store_update_q));
        end
      end
      if (rst_ni && started_q) begin
        cover (solver_sup_done_q && (solver_store_update_q[0] != '0));
      end
    end
  end

  // ==========================================================================
  // Reachability of the store actions
  // ==========================================================================
  always_comb begin
    if (rst_ni && started_q) begin
      cover (u_store.load_commit);
      cover (u_store.load_commit && (u_store.load_ofs_q[0] == OFS_W'(1 << (OFS_W - 1))));
      cover (u_store.load_refuse && !(|u_store.proj_out_of_range_q) &&
             u_store.ofs_sum_outside_q && !u_store.gain_sum_outside_q);
      cover (u_store.load_refuse && !(|u_store.proj_out_of_range_q) &&
             u_store.gain_sum_outside_q && !u_store.ofs_sum_outside_q);
      cover (checked && past_apply_q[0] && (past_tau_update_q != '0));
      cover (checked && past_apply_q[1] && (past_ofs_update_q != '0));
      cover (checked && past_apply_q[2] && (past_gain_update_q != '0));
      cover (checked && past_rollback_q && (past_snap_tau_q != '0));
      cover (checked && past_snapshot_q && (past_tau_q != '0));
      cover (store_reg_saturate);
    end
  end

endmodule
