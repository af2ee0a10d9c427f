// ============================================================================
// skw_store_checker.sv : coefficient store and swap request assertions
// ============================================================================
module skw_store_checker
  import skw_pkg::*;
#(
    parameter int M           = 16,
    parameter bit THIRD_ORDER = 1'b0
) (
    input logic                                        clk_i,
    input logic                                        rst_ni,
    input logic                                        sched_store_decide,
    input logic                                        sched_store_swap,
    input logic                                        sched_reg_bank,
    input logic                                        store_sched_swap,
    input logic                                        reg_store_load_pending,
    input logic          [    M-1:0][       TAU_W-1:0] reg_store_stage_skew,
    input logic          [    M-1:0][       OFS_W-1:0] reg_store_stage_ofs,
    input logic          [    M-1:0][      GAIN_W-1:0] reg_store_stage_gain,
    input logic                                        store_reg_load_taken,
    input logic                                        store_reg_load_done,
    input logic                                        store_reg_load_refused,
    input logic                                        store_bank_we,
    input logic                                        store_bank_sel,
    input logic          [ROT_W-1:0]                   store_bank_index,
    input skw_coef_t                                   store_bank_entry,
    input skw_coef_t     [    M-1:0]                   store_reg_snap,
    input logic                                        store_write_en,
    input logic                                        snap_write_en,
    input logic                                        pass_active_q,
    input logic          [    M-1:0][       TAU_W-1:0] store_tau_q,
    input logic          [    M-1:0][ OFS_STORE_W-1:0] store_ofs_q,
    input logic          [    M-1:0][GAIN_STORE_W-1:0] store_gain_q,
    input logic          [    M-1:0][       TAU_W-1:0] snap_tau_q,
    input logic          [    M-1:0][ OFS_STORE_W-1:0] snap_ofs_q,
    input logic          [    M-1:0][GAIN_STORE_W-1:0] snap_gain_q,
    input logic          [    M-1:0][   TAU_UPD_W-1:0] solver_store_update_q,
    input logic                                        solver_sup_done_q,
    input logic          [    M-1:0][   OFS_UPD_W-1:0] og_store_ofs_update_q,
    input logic          [    M-1:0][  GAIN_UPD_W-1:0] og_store_gain_update_q,
    input logic                                        og_sup_done_q,
    input logic          [      2:0]                   store_sup_saturate,
    input skw_decision_t                               sup_store_decision_q,
    input logic                                        store_reg_saturate,
    input logic                                        store_reg_rollback,
    input logic                                        load_busy,
    input logic                                        load_commit
);
  import skw_tb_report_pkg::report_failure;

  // verilog_format: off
  localparam int LM           = $clog2(M);
  localparam int OUTCOME_LAG  = LM + 2;
  localparam int SWAP_DELAY   = DECIDE_LEAD - SWAP_LEAD;
  localparam int SWAP_BUDGET  = SWAP_DELAY - OUTCOME_LAG;
  localparam int VERDICT_LAG  = 1;
  localparam int READY_MARGIN = 8;
  localparam int PASS_LAG     = M + (THIRD_ORDER ? 5 : 3);
  localparam int RUN_W        = 4;
  localparam int TAU1_SHIFT   = TAU_FRAC - TAU1_FRAC;
  localparam int TAU2_SHIFT   = 2 * TAU_FRAC + 1 - TAU2_FRAC;

  localparam longint TAU_LIMIT      = longint'(1) << (TAU_W - 1);
  localparam longint OFS_LIMIT      = longint'(1) << (OFS_STORE_W - 1);
  localparam longint GAIN_LIMIT     = longint'(1) << (GAIN_STORE_W - 1);
  localparam longint STAGE_SUM_HALF = longint'(M) << (OFS_W - 2);
  // verilog_format: on

  function automatic longint skew_sum(input logic [M-1:0][TAU_W-1:0] tau);
    longint total;
    total = 0;
    for (int m = 0; m < M; m++) begin
      total += longint'($signed(tau[m]));
    end
    return total;
  endfunction

  function automatic longint ofs_sum(input logic [M-1:0][OFS_STORE_W-1:0] ofs);
    longint total;
    total = 0;
    for (int m = 0; m < M; m++) begin
      total += longint'($signed(ofs[m]));
    end
    return total;
  endfunction

  function automatic longint gain_sum(input logic [M-1:0][GAIN_STORE_W-1:0] gain);
    longint total;
    total = 0;
    for (int m = 0; m < M; m++) begin
      total += longint'($signed(gain[m]));
    end
    return total;
  endfunction

  // {gain, ofs, skew}: some entry of the loop's candidate leaves its format
  function automatic logic [2:0] outside_ref(
      input logic [M-1:0][TAU_W-1:0] tau, input logic [M-1:0][OFS_STORE_W-1:0] ofs,
      input logic [M-1:0][GAIN_STORE_W-1:0] gain, input logic [M-1:0][TAU_UPD_W-1:0] tau_update,
      input logic [M-1:0][OFS_UPD_W-1:0] ofs_update,
      input logic [M-1:0][GAIN_UPD_W-1:0] gain_update);
    logic   [2:0] outside;
    longint       value;
    outside = '0;
    for (int m = 0; m < M; m++) begin
      value = longint'($signed(tau[m])) + longint'($signed(tau_update[m]));
      outside[0] |= (value < -TAU_LIMIT) || (value >= TAU_LIMIT);
      value = longint'($signed(ofs[m])) + longint'($signed(ofs_update[m]));
      outside[1] |= (value < -OFS_LIMIT) || (value >= OFS_LIMIT);
      value = longint'($signed(gain[m])) + longint'($signed(gain_update[m]));
      outside[2] |= (value < -GAIN_LIMIT) || (value >= GAIN_LIMIT);
    end
    return outside;
  endfunction

  // every entry is its old value plus its update, at full width
  function automatic bit tau_added(input logic [M-1:0][TAU_W-1:0] old_tau,
                                   input logic [M-1:0][TAU_UPD_W-1:0] update,
                                   input logic [M-1:0][TAU_W-1:0] new_tau);
    bit exact;
    exact = 1'b1;
    for (int m = 0; m < M; m++) begin
      exact &= longint'($signed(new_tau[m])) ==
          longint'($signed(old_tau[m])) + longint'($signed(update[m]));
    end
    return exact;
  endfunction

  function automatic bit ofs_added(input logic [M-1:0][OFS_STORE_W-1:0] old_ofs,
                                   input logic [M-1:0][OFS_UPD_W-1:0] update,
                                   input logic [M-1:0][OFS_STORE_W-1:0] new_ofs);
    bit exact;
    exact = 1'b1;
    for (int m = 0; m < M; m++) begin
      exact &= longint'($signed(new_ofs[m])) ==
          longint'($signed(old_ofs[m])) + longint'($signed(update[m]));
    end
    return exact;
  endfunction

  function automatic bit gain_added(input logic [M-1:0][GAIN_STORE_W-1:0] old_gain,
                                    input logic [M-1:0][GAIN_UPD_W-1:0] update,
                                    input logic [M-1:0][GAIN_STORE_W-1:0] new_gain);
    bit exact;
    exact = 1'b1;
    for (int m = 0; m < M; m++) begin
      exact &= longint'($signed(new_gain[m])) ==
          longint'($signed(old_gain[m])) + longint'($signed(update[m]));
    end
    return exact;
  endfunction

  // zero-mean projection, entries below R losing q + 1
  function automatic logic [M-1:0][63:0] projected_skews(input logic [M-1:0][TAU_W-1:0] staged);
    logic   [M-1:0][63:0] projected;
    longint               total;
    longint               quotient;
    longint               remainder;
    total = 0;
    for (int m = 0; m < M; m++) begin
      total += longint'($signed(staged[m]));
    end
    quotient  = total >>> LM;
    remainder = total - quotient * M;
    for (int m = 0; m < M; m++) begin
      projected[m] = longint'($signed(staged[m])) - quotient - ((longint'(m) < remainder) ? 1 : 0);
    end
    return projected;
  endfunction

  function automatic bit projection_in_range(input logic [M-1:0][63:0] projected);
    bit in_range;
    in_range = 1'b1;
    for (int m = 0; m < M; m++) begin
      in_range &= ($signed(projected[m]) >= -TAU_LIMIT) && ($signed(projected[m]) < TAU_LIMIT);
    end
    return in_range;
  endfunction

  // sums of the staged offsets and of the staged gains each in -M * 2^14 to M * 2^14 - 1
  function automatic bit stage_inner_half(input logic [M-1:0][OFS_W-1:0] ofs,
                                          input logic [M-1:0][GAIN_W-1:0] gain);
    longint ofs_total;
    longint gain_total;
    ofs_total  = 0;
    gain_total = 0;
    for (int m = 0; m < M; m++) begin
      ofs_total += longint'($signed(ofs[m]));
      gain_total += longint'($signed(gain[m]));
    end
    return (ofs_total >= -STAGE_SUM_HALF) && (ofs_total < STAGE_SUM_HALF) &&
        (gain_total >= -STAGE_SUM_HALF) && (gain_total < STAGE_SUM_HALF);
  endfunction

  // each store entry is its staged value shifted into the store format
  function automatic bit stage_loaded(input logic [M-1:0][OFS_W-1:0] staged,
                                      input logic [M-1:0][OFS_STORE_W-1:0] stored);
    bit exact;
    exact = 1'b1;
    for (int m = 0; m < M; m++) begin
      exact &= longint'($signed(stored[m])) == (longint'($signed(staged[m])) <<< EXTRA_FRAC);
    end
    return exact;
  endfunction

  function automatic bit skews_equal(input logic [M-1:0][TAU_W-1:0] tau,
                                     input logic [M-1:0][63:0] expected);
    bit equal;
    equal = 1'b1;
    for (int m = 0; m < M; m++) begin
      equal &= longint'($signed(tau[m])) == $signed(expected[m]);
    end
    return equal;
  endfunction

  // offset or gain as a bank takes it
  function automatic longint bank_value(input longint value, input int width);
    longint rounded;
    rounded = (value + (longint'(1) << (EXTRA_FRAC - 1))) >>> EXTRA_FRAC;
    if (rounded >= (longint'(1) << (width - 1))) return (longint'(1) << (width - 1)) - 1;
    if (rounded < -(longint'(1) << (width - 1))) return -(longint'(1) << (width - 1));
    return rounded;
  endfunction

  // tau1 and tau2 of a store skew
  function automatic bit tau_terms_match(input logic [TAU_W-1:0] tau, input logic [TAU1_W-1:0] tau1,
                                         input logic [TAU2_W-1:0] tau2);
    longint value;
    longint first;
    longint second;
    value  = longint'($signed(tau));
    first  = (value + (longint'(1) << (TAU1_SHIFT - 1))) >>> TAU1_SHIFT;
    second = (value * value + (longint'(1) << (TAU2_SHIFT - 1))) >>> TAU2_SHIFT;
    return (longint'($signed(tau1)) == first) && (longint'(tau2) == second);
  endfunction

  // tau3 of a bank entry from its own tau1 and tau2, zero without the term
  function automatic longint tau3_value(input logic [TAU1_W-1:0] tau1,
                                        input logic [TAU2_W-1:0] tau2);
    longint product;
    if (!THIRD_ORDER) return 0;
    product = longint'($signed(tau1)) * longint'(tau2) * longint'(TAU3_MUL);
    return (product + (longint'(1) << (TAU3_SHIFT - 1))) >>> TAU3_SHIFT;
  endfunction

  // ==========================================================================
  // Verdict as the store must read it
  // ==========================================================================
  logic   [  2:0]                                     outside;
  logic                                               verdict;
  logic                                               verdict_empty;
  logic                                               verdict_rollback;
  logic                                               verdict_loops;
  logic   [  2:0]                                     verdict_order;
  logic   [  2:0]                                     verdict_apply;
  logic                                               verdict_held;
  longint                                             ofs_total;
  longint                                             gain_total;
  logic   [M-1:0][TAU_W+OFS_STORE_W+GAIN_STORE_W-1:0] store_image;
  logic   [M-1:0][TAU_W+OFS_STORE_W+GAIN_STORE_W-1:0] snap_image;

  assign outside = outside_ref(
      store_tau_q,
      store_ofs_q,
      store_gain_q,
      solver_store_update_q,
      og_store_ofs_update_q,
      og_store_gain_update_q
  );
  assign verdict = sup_store_decision_q.valid && !load_busy;
  assign verdict_empty = !sup_store_decision_q.rollback && !sup_store_decision_q.snapshot &&
      !sup_store_decision_q.skew && !sup_store_decision_q.ofs && !sup_store_decision_q.gain;
  assign verdict_rollback = verdict && sup_store_decision_q.rollback;
  assign verdict_loops = verdict && !sup_store_decision_q.rollback;
  assign verdict_order = {
    sup_store_decision_q.gain, sup_store_decision_q.ofs, sup_store_decision_q.skew
  };
  assign verdict_apply = verdict_order & ~outside & {3{verdict_loops}};
  assign verdict_held = verdict_loops && (|(verdict_order & outside));
  assign ofs_total = ofs_sum(store_ofs_q);
  assign gain_total = gain_sum(store_gain_q);

  for (genvar m = 0; m < M; m++) begin : g_image
    assign store_image[m] = {store_tau_q[m], store_ofs_q[m], store_gain_q[m]};
    assign snap_image[m]  = {snap_tau_q[m], snap_ofs_q[m], snap_gain_q[m]};
  end

  // ==========================================================================
  // Store contents
  // ==========================================================================
  a_store_zero_sum :
  assert property (@(posedge clk_i) disable iff (!rst_ni) skew_sum(store_tau_q) == 0)
  else report_failure("store: skews do not sum to zero");

  a_snapshot_zero_sum :
  assert property (@(posedge clk_i) disable iff (!rst_ni) skew_sum(snap_tau_q) == 0)
  else report_failure("store: snapshot skews do not sum to zero");

  a_store_written_only_by_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$stable(
      store_tau_q
  ) || !$stable(
      store_ofs_q
  ) || !$stable(
      store_gain_q
  ) |-> $past(
      store_write_en
  ))
  else report_failure("store: entry changed without a load or update");

  a_snapshot_written_only_by_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$stable(
      snap_tau_q
  ) || !$stable(
      snap_ofs_q
  ) || !$stable(
      snap_gain_q
  ) |-> $past(
      snap_write_en
  ))
  else report_failure("store: snapshot changed without a load or snapshot");

  // The store only changes at a decision, so the pass can be checked against it.
  a_bank_entry_format :
  assert property (@(posedge clk_i) disable iff (!rst_ni) store_bank_we |->
    store_bank_entry.tau == store_tau_q[store_bank_index[LM-1:0]] && longint'($signed(
      store_bank_entry.ofs
  )) == bank_value(
      longint'($signed(store_ofs_q[store_bank_index[LM-1:0]])), OFS_W
  ) && longint'($signed(
      store_bank_entry.gain
  )) == bank_value(
      longint'($signed(store_gain_q[store_bank_index[LM-1:0]])), GAIN_W
  ))
  else report_failure("store: bank skew, offset or gain is not the store value as a bank takes it");

  a_bank_tau_terms :
  assert property (@(posedge clk_i) disable iff (!rst_ni) store_bank_we |-> tau_terms_match(
      store_tau_q[store_bank_index[LM-1:0]], store_bank_entry.tau1, store_bank_entry.tau2
  ))
  else report_failure("store: bank tau1 or tau2 is not rounded from the store skew");

  a_bank_tau3 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) store_bank_we |-> longint'($signed(
      store_bank_entry.tau3
  )) == tau3_value(
      store_bank_entry.tau1, store_bank_entry.tau2
  ))
  else report_failure("store: bank tau3 is not rounded from the tau1 and tau2 of its entry");

  for (genvar m = 0; m < M; m++) begin : g_snap_format
    a_snapshot_format :
    assert property (@(posedge clk_i) disable iff (!rst_ni) longint'($signed(
        store_reg_snap[m].ofs
    )) == bank_value(
        longint'($signed(snap_ofs_q[m])), OFS_W
    ) && longint'($signed(
        store_reg_snap[m].gain
    )) == bank_value(
        longint'($signed(snap_gain_q[m])), GAIN_W
    ) && store_reg_snap[m].tau == snap_tau_q[m])
    else report_failure("store: snapshot readback is not the rounded snapshot");
  end

  // ==========================================================================
  // Loop updates
  // ==========================================================================
  // An update is never partly applied and never wraps.
  a_skew_update_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) verdict_loops |=> (tau_added(
      $past(store_tau_q), $past(solver_store_update_q), store_tau_q
  ) && $past(
      verdict_apply[0]
  )) || ($stable(
      store_tau_q
  ) && !$past(
      verdict_apply[0]
  )))
  else report_failure("store: skew update not applied whole and exactly as ordered");

  a_ofs_update_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) verdict_loops |=> (ofs_added(
      $past(store_ofs_q), $past(og_store_ofs_update_q), store_ofs_q
  ) && $past(
      verdict_apply[1]
  )) || ($stable(
      store_ofs_q
  ) && !$past(
      verdict_apply[1]
  )))
  else report_failure("store: offset update not applied whole and exactly as ordered");

  a_gain_update_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) verdict_loops |=> (gain_added(
      $past(store_gain_q), $past(og_store_gain_update_q), store_gain_q
  ) && $past(
      verdict_apply[2]
  )) || ($stable(
      store_gain_q
  ) && !$past(
      verdict_apply[2]
  )))
  else report_failure("store: gain update not applied whole and exactly as ordered");

  // offset and gain sums kept
  a_ofs_sum_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !load_commit && !verdict_rollback |=> ofs_total == $past(
      ofs_total
  ))
  else report_failure("store: offset sum changed by a loop update");

  a_gain_sum_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !load_commit && !verdict_rollback |=> gain_total == $past(
      gain_total
  ))
  else report_failure("store: gain sum changed by a loop update");

  a_freeze_changes_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    verdict && verdict_empty && !load_commit |-> !store_write_en && !snap_write_en)
  else report_failure("store: a verdict with no action wrote the store or the snapshot");

  a_rollback_restores :
  assert property (@(posedge clk_i) disable iff (!rst_ni) verdict_rollback |=> store_image == $past(
      snap_image
  ))
  else report_failure("store: rollback did not restore the snapshot");

  a_snapshot_before_update :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    verdict_loops && sup_store_decision_q.snapshot |=> snap_image == $past(
      store_image
  ))
  else report_failure("store: snapshot is not the store before the update");

  // ==========================================================================
  // Verdict and saturation flags
  // ==========================================================================
  a_saturate_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni) store_sup_saturate == ($past(
      outside
  ) & {3{$past(
      solver_sup_done_q && og_sup_done_q
  )}}))
  else report_failure("store: saturation flags differ from the candidates");

  // The store applies a loop by its registered flags, which must still hold
  // the range of the candidates when the verdict arrives.
  a_verdict_after_decision :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sup_store_decision_q.valid |-> $past(
      sched_store_decide
  ))
  else report_failure("store: verdict not in the clock after a decision");

  a_results_held_at_verdict :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sup_store_decision_q.valid |-> $past(
      solver_sup_done_q && og_sup_done_q
  ) && $stable(
      solver_store_update_q
  ) && $stable(
      og_store_ofs_update_q
  ) && $stable(
      og_store_gain_update_q
  ))
  else report_failure("store: loop results not done and held from the decision to its verdict");

  a_flags_stand_at_verdict :
  assert property (@(posedge clk_i) disable iff (!rst_ni) verdict |-> store_sup_saturate == outside)
  else report_failure("store: saturation flags changed between the decision and its verdict");

  a_verdict_heeds_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !verdict_held)
  else report_failure("store: verdict applies a loop whose candidate is out of range");

  a_verdict_empty_in_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sup_store_decision_q.valid && load_busy |-> verdict_empty)
  else report_failure("store: verdict orders an action in a host load window");

  a_saturate_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni) store_reg_saturate == $past(
      verdict && (sup_store_decision_q.saturate || verdict_held), VERDICT_LAG
  ))
  else report_failure("store: saturation event differs from the verdict");

  a_rollback_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni) store_reg_rollback == $past(
      verdict_rollback, VERDICT_LAG
  ))
  else report_failure("store: rollback event differs from the verdict");

  // ==========================================================================
  // Results ready before the decision
  // ==========================================================================
  // Counted once the solver has delivered a window since reset, so a bench
  // without the loop units still runs the store's own checks.
  logic [RUN_W-1:0] solver_run_q;
  logic [RUN_W-1:0] flags_run_q;
  logic             flags_valid_q;
  logic             results_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      solver_run_q   <= '0;
      flags_run_q    <= '0;
      flags_valid_q  <= 1'b0;
      results_seen_q <= 1'b0;
    end else begin
      flags_valid_q <= solver_sup_done_q && og_sup_done_q;
      if (solver_sup_done_q) begin
        results_seen_q <= 1'b1;
      end
      if (!solver_sup_done_q) begin
        solver_run_q <= '0;
      end else if (solver_run_q != '1) begin
        solver_run_q <= solver_run_q + RUN_W'(1);
      end
      if (!(flags_valid_q && solver_sup_done_q && og_sup_done_q)) begin
        flags_run_q <= '0;
      end else if (flags_run_q != '1) begin
        flags_run_q <= flags_run_q + RUN_W'(1);
      end
    end
  end

  a_solver_ready_before_decide :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sched_store_decide && results_seen_q |-> solver_run_q >= RUN_W'(READY_MARGIN))
  else report_failure("store: solver results not up 8 clocks before the decision");

  a_flags_ready_before_decide :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sched_store_decide && results_seen_q |-> flags_run_q >= RUN_W'(READY_MARGIN))
  else report_failure("store: saturation flags not valid 8 clocks before the decision");

  // ==========================================================================
  // Host load handshake
  // ==========================================================================
  a_taken_at_decision :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    store_reg_load_taken == (sched_store_decide && reg_store_load_pending))
  else report_failure("store: load taken outside a decision with a pending request");

  a_one_outcome :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    store_reg_load_taken |-> ##OUTCOME_LAG (store_reg_load_done != store_reg_load_refused))
  else report_failure("store: load taken without exactly one outcome");

  a_outcome_after_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    store_reg_load_done || store_reg_load_refused |-> $past(
      store_reg_load_taken, OUTCOME_LAG
  ))
  else report_failure("store: load outcome without a load taken");

  a_refused_writes_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) store_reg_load_refused |-> !$past(
      store_write_en
  ) && !$past(
      snap_write_en
  ))
  else report_failure("store: refused load wrote the store");

  a_decision_while_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sched_store_decide |-> !pass_active_q && !store_bank_we && !store_sched_swap)
  else report_failure("store: decision while the previous one is in progress");

  // ==========================================================================
  // Host load projection
  // ==========================================================================
  // projection at full width
  logic [M-1:0][      63:0] load_expected_q;
  logic [M-1:0][ OFS_W-1:0] load_ofs_expected_q;
  logic [M-1:0][GAIN_W-1:0] load_gain_expected_q;
  logic                     load_in_range_q;
  logic                     load_inner_half_q;
  logic                     load_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_open_q <= 1'b0;
      load_in_range_q <= 1'b0;
      load_inner_half_q <= 1'b0;
    end else if (store_reg_load_taken) begin
      load_open_q <= 1'b1;
      load_in_range_q <= projection_in_range(projected_skews(reg_store_stage_skew));
      load_inner_half_q <= stage_inner_half(reg_store_stage_ofs, reg_store_stage_gain);
    end else if (store_reg_load_done || store_reg_load_refused) begin
      load_open_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (store_reg_load_taken) begin
      load_expected_q      <= projected_skews(reg_store_stage_skew);
      load_ofs_expected_q  <= reg_store_stage_ofs;
      load_gain_expected_q <= reg_store_stage_gain;
    end
  end

  a_load_outcome_by_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    store_reg_load_done || store_reg_load_refused |->
      load_open_q && (store_reg_load_done == (load_in_range_q && load_inner_half_q)))
  else report_failure("store: load outcome differs from the range of its skews, offsets and gains");

  a_load_offset_gain :
  assert property (@(posedge clk_i) disable iff (!rst_ni) store_reg_load_done |-> stage_loaded(
      load_ofs_expected_q, store_ofs_q
  ) && stage_loaded(
      load_ofs_expected_q, snap_ofs_q
  ) && stage_loaded(
      load_gain_expected_q, store_gain_q
  ) && stage_loaded(
      load_gain_expected_q, snap_gain_q
  ))
  else report_failure("store: loaded offsets or gains are not the staged values in store format");

  a_load_projection :
  assert property (@(posedge clk_i) disable iff (!rst_ni) store_reg_load_done |-> skews_equal(
      store_tau_q, load_expected_q
  ) && skews_equal(
      snap_tau_q, load_expected_q
  ))
  else report_failure("store: loaded skews are not the zero-mean projection of the staged skews");

  // ==========================================================================
  // Shadow bank writes and swap request
  // ==========================================================================
  a_write_shadow_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    store_bank_we |-> (store_bank_sel == !sched_reg_bank) && (int'(store_bank_index) < M) &&
    !store_sched_swap)
  else report_failure("store: bank write outside the shadow bank");

  a_swap_after_last_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      store_sched_swap
  ) |-> $past(
      store_bank_we && (store_bank_index == ROT_W'(M - 1))
  ))
  else report_failure("store: swap request before the shadow bank was written");

  a_swap_held_until_swap_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(
      store_sched_swap
  ) |-> $past(
      sched_store_swap
  ))
  else report_failure("store: swap request withdrawn before the swap frame");

  a_swap_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    store_reg_load_done |-> ##SWAP_BUDGET store_sched_swap)
  else report_failure("store: shadow bank not ready at the swap frame");

  a_swap_in_time_after_verdict :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    store_write_en && !load_commit |-> ##(SWAP_DELAY - VERDICT_LAG) store_sched_swap)
  else report_failure("store: shadow bank not ready at the swap frame after a verdict");

  // read, square, entry and, with the term, two product stages
  a_pass_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    store_write_en |-> ##PASS_LAG store_bank_we && (store_bank_index == ROT_W'(M - 1)))
  else report_failure("store: last bank write not at the pass length after the store write");

  a_pass_done_at_swap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sched_store_swap |-> !pass_active_q && !store_bank_we)
  else report_failure("store: bank write pass still running at the swap frame");

endmodule

bind skw_coef_store skw_store_checker #(
    .M          (M),
    .THIRD_ORDER(THIRD_ORDER)
) u_store_checker (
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
    .store_reg_load_taken  (store_reg_load_taken),
    .store_reg_load_done   (store_reg_load_done),
    .store_reg_load_refused(store_reg_load_refused),
    .store_bank_we         (store_bank_we),
    .store_bank_sel        (store_bank_sel),
    .store_bank_index      (store_bank_index),
    .store_bank_entry      (store_bank_entry),
    .store_reg_snap        (store_reg_snap),
    .store_write_en        (store_write_en),
    .snap_write_en         (snap_write_en),
    .pass_active_q         (pass_active_q),
    .store_tau_q           (store_tau_q),
    .store_ofs_q           (store_ofs_q),
    .store_gain_q          (store_gain_q),
    .snap_tau_q            (snap_tau_q),
    .snap_ofs_q            (snap_ofs_q),
    .snap_gain_q           (snap_gain_q),
    .solver_store_update_q (solver_store_update_q),
    .solver_sup_done_q     (solver_sup_done_q),
    .og_store_ofs_update_q (og_store_ofs_update_q),
    .og_store_gain_update_q(og_store_gain_update_q),
    .og_sup_done_q         (og_sup_done_q),
    .store_sup_saturate    (store_sup_saturate),
    .sup_store_decision_q  (sup_store_decision_q),
    .store_reg_saturate    (store_reg_saturate),
    .store_reg_rollback    (store_reg_rollback),
    .load_busy             (load_busy),
    .load_commit           (load_commit)
);
