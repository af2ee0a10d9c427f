// ============================================================================
// skw_solver_checker.sv : skew solver handshake and result assertions
// ============================================================================
module skw_solver_checker
  import skw_pkg::*;
#(
    parameter  int M       = 16,
    parameter  int CORR_W  = 42,
    parameter  int DERIV_W = 50,
    localparam int INDEX_W = $clog2(M)
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic                              corr_solver_valid_q,
    input logic [      M-1:0][   CORR_W-1:0] corr_solver_sum_q,
    input logic [DERIV_W-1:0]                corr_solver_deriv_q,
    input logic                              sup_solver_ready,
    input logic                              solver_sup_done_q,
    input logic                              solver_sup_deriv_pos_q,
    input logic [  EXP_W-1:0]                solver_sup_deriv_exp_q,
    input logic [  RES_W-1:0]                solver_sup_residue_q,
    input logic                              solver_sup_dir_pos_q,
    input logic [  GAP_W-1:0]                solver_sup_gap_q,
    input logic                              solver_sup_near_q,
    input logic [      M-1:0][TAU_UPD_W-1:0] solver_store_update_q,
    input logic                              busy_q,
    input logic                              pair_valid_q,
    input logic                              pair_first_q,
    input logic                              pair_last_q,
    input logic                              mag_valid_q,
    input logic                              mag_first_q,
    input logic                              mag_last_q,
    input logic                              abs_valid_q,
    input logic                              abs_first_q,
    input logic                              abs_last_q,
    input logic                              gap_done_q,
    input logic [  GAP_W-1:0]                gap_sum_q,
    input logic [  GAP_W-1:0]                size_sum_q,
    input logic                              full_valid_q,
    input logic [INDEX_W-1:0]                full_index_q
);
  import skw_tb_report_pkg::report_failure;

  // ==========================================================================
  // Ready budget
  // ==========================================================================
  // The decision frame comes GAP_FRAMES - DECIDE_LEAD + 1 clocks after the
  // last measured frame's nominal clock. The correlator latch is taken to
  // follow that clock by at most the specification's 40-clock latency limit,
  // and results must stand 8 clocks before the decision.
  // verilog_format: off
  localparam int DECIDE_GAP    = GAP_FRAMES - DECIDE_LEAD + 1;
  localparam int LATENCY_LIMIT = 40;
  localparam int READY_MARGIN  = 8;
  localparam int READY_BUDGET  = DECIDE_GAP - LATENCY_LIMIT - READY_MARGIN;
  localparam int WAIT_W        = $clog2(DECIDE_GAP + 1);
  localparam longint UPDATE_MAX = (longint'(1) << (TAU_UPD_W - 1)) - 1;
  localparam longint UPDATE_MIN = -(longint'(1) << (TAU_UPD_W - 1));
  localparam int     NEAR_SHIFT = 2;
  // verilog_format: on

  logic [WAIT_W-1:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (corr_solver_valid_q) begin
      wait_q <= '0;
    end else if (busy_q && (wait_q != '1)) begin
      wait_q <= wait_q + WAIT_W'(1);
    end
  end

  a_ready_in_budget :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    busy_q |-> wait_q <= WAIT_W'(READY_BUDGET))
  else report_failure("solver: window results not ready within the budget after the latch");

  // ==========================================================================
  // Window handover
  // ==========================================================================
  a_sums_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !corr_solver_valid_q |-> $stable(
      corr_solver_sum_q
  ) && $stable(
      corr_solver_deriv_q
  ))
  else report_failure("solver: correlator sums changed without a latch pulse");

  a_latch_while_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) corr_solver_valid_q |-> !busy_q)
  else report_failure("solver: new window sums arrived before the previous results");

  a_done_cleared_by_latch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    corr_solver_valid_q |=> !solver_sup_done_q)
  else report_failure("solver: done still set after a new latch");

  a_done_fell_by_latch :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(
      solver_sup_done_q
  ) |-> $past(
      corr_solver_valid_q
  ))
  else report_failure("solver: done fell without new window sums");

  a_ready_while_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sup_solver_ready |-> solver_sup_done_q)
  else report_failure("solver: ready pulse without window results");

  a_results_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) solver_sup_done_q && $past(
      solver_sup_done_q
  ) |-> $stable(
      solver_store_update_q
  ) && $stable(
      solver_sup_residue_q
  ) && $stable(
      solver_sup_dir_pos_q
  ) && $stable(
      solver_sup_deriv_pos_q
  ) && $stable(
      solver_sup_deriv_exp_q
  ) && $stable(
      solver_sup_gap_q
  ) && $stable(
      solver_sup_near_q
  ))
  else report_failure("solver: results changed while done");

  // ==========================================================================
  // Accumulator term framing
  // ==========================================================================
  // A term that enters a shared accumulator on a latch pulse is dropped, and
  // the pulse abandons any sum left open.
  logic prod_open_q;
  logic dir_open_q;
  logic gap_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_open_q <= 1'b0;
    end else if (corr_solver_valid_q) begin
      prod_open_q <= 1'b0;
    end else if (pair_valid_q) begin
      prod_open_q <= !pair_last_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dir_open_q <= 1'b0;
    end else if (corr_solver_valid_q) begin
      dir_open_q <= 1'b0;
    end else if (mag_valid_q) begin
      dir_open_q <= !mag_last_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_open_q <= 1'b0;
    end else if (corr_solver_valid_q) begin
      gap_open_q <= 1'b0;
    end else if (abs_valid_q) begin
      gap_open_q <= !abs_last_q;
    end
  end

  a_prod_terms_framed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pair_valid_q && !corr_solver_valid_q |-> pair_first_q == !prod_open_q)
  else report_failure("solver: update term outside its entry's first-to-last run");

  a_dir_terms_framed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mag_valid_q && !corr_solver_valid_q |-> mag_first_q == !dir_open_q)
  else report_failure("solver: direction term outside the first-to-last run");

  a_gap_terms_framed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    abs_valid_q && !corr_solver_valid_q |-> abs_first_q == !gap_open_q)
  else report_failure("solver: distance term outside the first-to-last run");

  // ==========================================================================
  // Results
  // ==========================================================================
  // The update entries are sums of integer multiples of every E_j with
  // coefficients summing to zero, so only saturation can break the zero sum.
  function automatic bit zero_sum_or_saturated(input logic [M-1:0][TAU_UPD_W-1:0] update);
    longint total;
    bit     saturated;
    total     = 0;
    saturated = 1'b0;
    for (int m = 0; m < M; m++) begin
      total += longint'($signed(update[m]));
      saturated |= (longint'($signed(
          update[m]
      )) == UPDATE_MAX) || (longint'($signed(
          update[m]
      )) == UPDATE_MIN);
    end
    return (total == 0) || saturated;
  endfunction

  a_update_zero_sum :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    solver_sup_done_q |-> zero_sum_or_saturated(
      solver_store_update_q
  ))
  else report_failure("solver: update vector does not sum to zero and has no saturated entry");

  a_exponent_without_derivative :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    solver_sup_done_q && !solver_sup_deriv_pos_q |-> solver_sup_deriv_exp_q == '0)
  else report_failure("solver: exponent set for a derivative sum that is not positive");

  // ==========================================================================
  // Distance and size
  // ==========================================================================
  // Each term is at most 2^16 - 1 and every sum starts from zero, so a sum
  // that falls within its run has wrapped.
  a_gap_sums_grow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    abs_valid_q && !abs_first_q |=> gap_sum_q >= $past(
      gap_sum_q
  ) && size_sum_q >= $past(
      size_sum_q
  ))
  else report_failure("solver: distance or size sum wrapped");

  a_gap_from_sums :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    gap_done_q && !corr_solver_valid_q |=> solver_sup_gap_q == $past(
      gap_sum_q
  ) && solver_sup_near_q == ($past(
      gap_sum_q
  ) <= ($past(
      size_sum_q
  ) >> NEAR_SHIFT)))
  else report_failure("solver: G or G <= Z >> 2 differs from the finished sums");

  a_gap_only_when_finished :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !gap_done_q || corr_solver_valid_q |=> $stable(
      solver_sup_gap_q
  ) && $stable(
      solver_sup_near_q
  ))
  else report_failure("solver: G or G <= Z >> 2 changed without a finished distance sum");

  a_exponent_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    solver_sup_done_q |-> int'(solver_sup_deriv_exp_q) < DERIV_W)
  else report_failure("solver: exponent beyond the derivative sum width");

  // ==========================================================================
  // Update entries written before use
  // ==========================================================================
  // The update flops carry no reset, so every entry must be written after
  // the latch before done rises.
  logic [M-1:0] written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else if (corr_solver_valid_q) begin
      written_q <= '0;
    end else if (full_valid_q) begin
      written_q[full_index_q] <= 1'b1;
    end
  end

  a_update_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni) solver_sup_done_q |-> &written_q)
  else report_failure("solver: done with an update entry not written since the latch");

  logic gap_written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_written_q <= 1'b0;
    end else if (corr_solver_valid_q) begin
      gap_written_q <= 1'b0;
    end else if (gap_done_q) begin
      gap_written_q <= 1'b1;
    end
  end

  a_gap_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni) solver_sup_done_q |-> gap_written_q)
  else report_failure("solver: done with G not written since the latch");

endmodule

bind skw_solver skw_solver_checker #(
    .M      (M),
    .CORR_W (CORR_W),
    .DERIV_W(DERIV_W)
) u_solver_checker (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .corr_solver_valid_q   (corr_solver_valid_q),
    .corr_solver_sum_q     (corr_solver_sum_q),
    .corr_solver_deriv_q   (corr_solver_deriv_q),
    .sup_solver_ready      (sup_solver_ready),
    .solver_sup_done_q     (solver_sup_done_q),
    .solver_sup_deriv_pos_q(solver_sup_deriv_pos_q),
    .solver_sup_deriv_exp_q(solver_sup_deriv_exp_q),
    .solver_sup_residue_q  (solver_sup_residue_q),
    .solver_sup_dir_pos_q  (solver_sup_dir_pos_q),
    .solver_sup_gap_q      (solver_sup_gap_q),
    .solver_sup_near_q     (solver_sup_near_q),
    .solver_store_update_q (solver_store_update_q),
    .busy_q                (busy_q),
    .pair_valid_q          (pair_valid_q),
    .pair_first_q          (pair_first_q),
    .pair_last_q           (pair_last_q),
    .mag_valid_q           (mag_valid_q),
    .mag_first_q           (mag_first_q),
    .mag_last_q            (mag_last_q),
    .abs_valid_q           (abs_valid_q),
    .abs_first_q           (abs_first_q),
    .abs_last_q            (abs_last_q),
    .gap_done_q            (gap_done_q),
    .gap_sum_q             (gap_sum_q),
    .size_sum_q            (size_sum_q),
    .full_valid_q          (full_valid_q),
    .full_index_q          (full_index_q)
);
