// ============================================================================
// skw_store_checker.sv : coefficient store and swap request assertions
// ============================================================================
module skw_store_checker
  import skw_pkg::*;
#(
    parameter int M = 16
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         sched_store_decide,
    input logic                         sched_store_swap,
    input logic                         sched_reg_bank,
    input logic                         store_sched_swap,
    input logic                         reg_store_load_pending,
    input logic                         store_reg_load_taken,
    input logic                         store_reg_load_done,
    input logic                         store_reg_load_refused,
    input logic                         store_bank_we,
    input logic                         store_bank_sel,
    input logic [ROT_W-1:0]             store_bank_index,
    input logic                         store_write_en,
    input logic                         snap_write_en,
    input logic                         pass_active_q,
    input logic [    M-1:0][ TAU_W-1:0] store_tau_q,
    input logic [    M-1:0][ OFS_W-1:0] store_ofs_q,
    input logic [    M-1:0][GAIN_W-1:0] store_gain_q,
    input logic [    M-1:0][ TAU_W-1:0] snap_tau_q,
    input logic [    M-1:0][ OFS_W-1:0] snap_ofs_q,
    input logic [    M-1:0][GAIN_W-1:0] snap_gain_q
);
  import skw_tb_report_pkg::report_failure;

  localparam int LM = $clog2(M);
  localparam int OUTCOME_LAG = LM + 2;
  localparam int SWAP_DELAY = DECIDE_LEAD - SWAP_LEAD;
  localparam int SWAP_BUDGET = SWAP_DELAY - OUTCOME_LAG;

  function automatic longint skew_sum(input logic [M-1:0][TAU_W-1:0] tau);
    longint total;
    total = 0;
    for (int m = 0; m < M; m++) begin
      total += longint'($signed(tau[m]));
    end
    return total;
  endfunction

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

  a_pass_done_at_swap :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sched_store_swap |-> !pass_active_q && !store_bank_we)
  else report_failure("store: bank write pass still running at the swap frame");

endmodule

bind skw_coef_store skw_store_checker #(
    .M(M)
) u_store_checker (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .sched_store_decide    (sched_store_decide),
    .sched_store_swap      (sched_store_swap),
    .sched_reg_bank        (sched_reg_bank),
    .store_sched_swap      (store_sched_swap),
    .reg_store_load_pending(reg_store_load_pending),
    .store_reg_load_taken  (store_reg_load_taken),
    .store_reg_load_done   (store_reg_load_done),
    .store_reg_load_refused(store_reg_load_refused),
    .store_bank_we         (store_bank_we),
    .store_bank_sel        (store_bank_sel),
    .store_bank_index      (store_bank_index),
    .store_write_en        (store_write_en),
    .snap_write_en         (snap_write_en),
    .pass_active_q         (pass_active_q),
    .store_tau_q           (store_tau_q),
    .store_ofs_q           (store_ofs_q),
    .store_gain_q          (store_gain_q),
    .snap_tau_q            (snap_tau_q),
    .snap_ofs_q            (snap_ofs_q),
    .snap_gain_q           (snap_gain_q)
);
