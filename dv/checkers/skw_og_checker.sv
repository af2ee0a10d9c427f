// ============================================================================
// skw_og_checker.sv : offset and gain loop assertions
// ============================================================================
module skw_og_checker
  import skw_pkg::*;
#(
    parameter int M      = 16,
    parameter int SUM1_W = 29,
    parameter int SUM2_W = 40
) (
    input logic                                          clk_i,
    input logic                                          rst_ni,
    // Only the measured mark of a frame is checked here
    // verilator lint_off UNUSEDSIGNAL
    input skw_frame_t                                    og_coarse_frame_q,
    input skw_window_t                                   sched_loop_window_q,
    // verilator lint_on UNUSEDSIGNAL
    input logic        [     GEAR_W-1:0]                 sup_og_gear,
    input logic                                          stats_loop_valid_q,
    input logic        [          M-1:0][    SUM1_W-1:0] stats_loop_sum1_q,
    input logic        [          M-1:0][    SUM2_W-1:0] stats_loop_sum2_q,
    input logic                                          og_sup_done_q,
    input logic signed [POWER_EXP_W-1:0]                 og_sup_power_exp_q,
    input logic        [     NORM_W-1:0]                 og_sup_norm_ofs_q,
    input logic        [     NORM_W-1:0]                 og_sup_norm_gain_q,
    input logic        [          M-1:0][ OFS_UPD_W-1:0] og_store_ofs_update_q,
    input logic        [          M-1:0][GAIN_UPD_W-1:0] og_store_gain_update_q
);
  import skw_tb_report_pkg::report_failure;

  // ==========================================================================
  // Ready budget
  // ==========================================================================
  // The decision frame comes GAP_FRAMES - DECIDE_LEAD + 1 clocks after the
  // last measured frame's nominal clock, and no frame reaches the output of
  // the offset and gain stage later than the specification's 40-clock latency
  // limit. Results must stand 8 clocks before the decision.
  // verilog_format: off
  localparam int DECIDE_GAP    = GAP_FRAMES - DECIDE_LEAD + 1;
  localparam int LATENCY_LIMIT = 40;
  localparam int READY_MARGIN  = 8;
  localparam int READY_BUDGET  = DECIDE_GAP - LATENCY_LIMIT - READY_MARGIN;
  localparam int WAIT_W        = $clog2(DECIDE_GAP + 1);
  // verilog_format: on

  logic              measured_q;
  logic              done_q;
  logic              pending_q;
  logic              started_q;
  logic [WAIT_W-1:0] wait_q;
  logic              measured_end;

  assign measured_end = measured_q && !og_coarse_frame_q.measured;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      measured_q <= 1'b0;
      done_q     <= 1'b0;
      pending_q  <= 1'b0;
      started_q  <= 1'b0;
      wait_q     <= '0;
    end else begin
      measured_q <= og_coarse_frame_q.measured;
      done_q     <= og_sup_done_q;
      if (stats_loop_valid_q) begin
        started_q <= 1'b1;
      end
      if (measured_end) begin
        pending_q <= 1'b1;
        wait_q    <= '0;
      end else if (pending_q && og_sup_done_q && !done_q) begin
        pending_q <= 1'b0;
      end else if (pending_q && wait_q != '1) begin
        wait_q <= wait_q + WAIT_W'(1);
      end
    end
  end

  a_ready_before_decision :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_q |-> wait_q <= WAIT_W'(READY_BUDGET))
  else report_failure("og: window results not ready within the budget before the decision");

  // ==========================================================================
  // Gear of the window
  // ==========================================================================
  // The gear is latched with the sums and changes only between decisions and
  // the next window, so it holds through the measured frames.
  a_gear_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    og_coarse_frame_q.measured || stats_loop_valid_q |-> $stable(
      sup_og_gear
  ))
  else report_failure("og: gear changed during the measurement of a window");

  // ==========================================================================
  // Accumulation only in measured frames
  // ==========================================================================
  // A frame at the stage output reaches the sample sums two clocks later and
  // the square sums three and four clocks later.
  a_sum1_measured_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$stable(
      stats_loop_sum1_q
  ) |-> $past(
      og_coarse_frame_q.measured, 2
  ))
  else report_failure("og: sample sum changed outside the measured frames");

  a_sum2_measured_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$stable(
      stats_loop_sum2_q
  ) |-> $past(
      og_coarse_frame_q.measured, 3
  ) || $past(
      og_coarse_frame_q.measured, 4
  ))
  else report_failure("og: square sum changed outside the measured frames");

  // ==========================================================================
  // Window handover
  // ==========================================================================
  a_sums_after_results :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stats_loop_valid_q && started_q |-> og_sup_done_q)
  else report_failure("og: new window sums arrived before the previous results");

  a_done_cleared_by_sums :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(
      og_sup_done_q
  ) |-> $past(
      stats_loop_valid_q
  ))
  else report_failure("og: done fell without new window sums");

  a_results_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) og_sup_done_q && $past(
      og_sup_done_q
  ) |-> $stable(
      og_sup_power_exp_q
  ) && $stable(
      og_sup_norm_ofs_q
  ) && $stable(
      og_sup_norm_gain_q
  ) && $stable(
      og_store_ofs_update_q
  ) && $stable(
      og_store_gain_update_q
  ))
  else report_failure("og: results changed while done");

  // The offset loop holds A at its width only for sums over at most 2^LL
  // measured frames, as every window of the specification has
  localparam int COUNT_W = LOG2_L_MAX + 2;

  logic [COUNT_W-1:0] measured_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      measured_count_q <= '0;
    end else if (og_coarse_frame_q.measured && !measured_q) begin
      measured_count_q <= COUNT_W'(1);
    end else if (og_coarse_frame_q.measured && measured_count_q != '1) begin
      measured_count_q <= measured_count_q + COUNT_W'(1);
    end
  end

  a_window_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stats_loop_valid_q |-> measured_count_q <= (COUNT_W'(1) << sched_loop_window_q.log2_l))
  else report_failure("og: more measured frames in a window than its length");

  a_settings_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    stats_loop_valid_q |-> sched_loop_window_q.log2_l >= 5'(LOG2_L_MIN) &&
      sched_loop_window_q.log2_l <= 5'(LOG2_L_MAX) && sched_loop_window_q.loop.ofs_shift != '0 &&
      sched_loop_window_q.loop.gain_shift != '0)
  else report_failure("og: window settings outside the legal range");

  // ==========================================================================
  // Zero-sum updates and their norms
  // ==========================================================================
  // An entry at a saturation limit may have been clamped, and then neither
  // the zero sum nor the norm can be judged from the outputs.
  function automatic bit ofs_clamped(input logic [M-1:0][OFS_UPD_W-1:0] update);
    for (int m = 0; m < M; m++) begin
      if (update[m] == {1'b0, {(OFS_UPD_W - 1) {1'b1}}} || update[m] == {1'b1, {(OFS_UPD_W - 1) {1'b0}}}) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit gain_clamped(input logic [M-1:0][GAIN_UPD_W-1:0] update);
    for (int m = 0; m < M; m++) begin
      if (update[m] == {1'b0, {(GAIN_UPD_W - 1) {1'b1}}} || update[m] == {1'b1, {(GAIN_UPD_W - 1) {1'b0}}}) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic longint ofs_total(input logic [M-1:0][OFS_UPD_W-1:0] update,
                                       input bit magnitude);
    longint total;
    longint value;
    total = 0;
    for (int m = 0; m < M; m++) begin
      value = longint'($signed(update[m]));
      total += (magnitude && value < 0) ? -value : value;
    end
    return total;
  endfunction

  function automatic longint gain_total(input logic [M-1:0][GAIN_UPD_W-1:0] update,
                                        input bit magnitude);
    longint total;
    longint value;
    total = 0;
    for (int m = 0; m < M; m++) begin
      value = longint'($signed(update[m]));
      total += (magnitude && value < 0) ? -value : value;
    end
    return total;
  endfunction

  a_ofs_zero_sum :
  assert property (@(posedge clk_i) disable iff (!rst_ni) og_sup_done_q && !ofs_clamped(
      og_store_ofs_update_q
  ) |-> ofs_total(
      og_store_ofs_update_q, 1'b0
  ) == 0)
  else report_failure("og: offset updates do not sum to zero");

  a_gain_zero_sum :
  assert property (@(posedge clk_i) disable iff (!rst_ni) og_sup_done_q && !gain_clamped(
      og_store_gain_update_q
  ) |-> gain_total(
      og_store_gain_update_q, 1'b0
  ) == 0)
  else report_failure("og: gain updates do not sum to zero");

  // norms drop the store's extra fraction bits
  a_ofs_norm :
  assert property (@(posedge clk_i) disable iff (!rst_ni) og_sup_done_q && !ofs_clamped(
      og_store_ofs_update_q
  ) |-> longint'(og_sup_norm_ofs_q) == (ofs_total(
      og_store_ofs_update_q, 1'b1
  ) >>> EXTRA_FRAC))
  else report_failure("og: offset norm differs from the sum of update magnitudes");

  a_gain_norm :
  assert property (@(posedge clk_i) disable iff (!rst_ni) og_sup_done_q && !gain_clamped(
      og_store_gain_update_q
  ) |-> longint'(og_sup_norm_gain_q) == (gain_total(
      og_store_gain_update_q, 1'b1
  ) >>> EXTRA_FRAC))
  else report_failure("og: gain norm differs from the sum of update magnitudes");

endmodule
