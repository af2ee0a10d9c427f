// ============================================================================
// skw_corr_checker.sv : correlator window, latch and frame order assertions
// ============================================================================
module skw_corr_checker
  import skw_pkg::*;
#(
    parameter int M              = 16,
    parameter int N              = 12,
    parameter int ACCUMULATE_LAG = 5
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    // only the window, skip and rotation fields are checked here
    // verilator lint_off UNUSEDSIGNAL
    input skw_frame_t                          out_corr_frame_q,
    // verilator lint_on UNUSEDSIGNAL
    input logic                                low_enable,
    input logic                                corr_solver_valid_q,
    input logic       [     M-1:0][2*N+18-1:0] corr_solver_sum_q,
    input logic       [2*N+26-1:0]             corr_solver_deriv_q
);
  import skw_tb_report_pkg::report_failure;

  // ==========================================================================
  // Parameters
  // ==========================================================================
  // The decision clock t_D lies 209 frames after the nominal clock of a
  // window's last measured frame, and the sums must be latched by t_D - 8.
  // That frame reaches this unit at most LATENCY_MAX - 1 clocks after its
  // nominal clock, because the stream register follows. A latch within
  // LATCH_DEADLINE clocks of the frame's arrival here therefore meets t_D - 8
  // at every latency the specification allows.
  // verilog_format: off
  localparam int LM             = $clog2(M);
  localparam int LATENCY_MAX    = 40;
  localparam int DECIDE_AFTER   = GAP_FRAMES - DECIDE_LEAD + 1;
  localparam int READY_MARGIN   = 8;
  localparam int LATCH_DEADLINE = DECIDE_AFTER - READY_MARGIN - (LATENCY_MAX - 1);
  // verilog_format: on

  // ==========================================================================
  // Window ends awaiting their latch
  // ==========================================================================
  // Short windows in the unit test can end again before the previous latch,
  // so the end clocks queue up and the oldest one sets the deadline.
  logic                             measured;
  logic                             measured_q;
  logic                             window_end;
  logic        [ACCUMULATE_LAG-1:0] measured_line_q;
  int unsigned                      clock_q;
  int unsigned                      end_clock_q     [$];
  int unsigned                      outstanding;
  int unsigned                      oldest_age;

  assign measured   = out_corr_frame_q.valid && out_corr_frame_q.measured;
  assign window_end = measured_q && !measured;

  always_comb begin
    outstanding = end_clock_q.size();
    oldest_age  = (outstanding == 0) ? 0 : clock_q - end_clock_q[0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      measured_q      <= 1'b0;
      measured_line_q <= '0;
      clock_q         <= 0;
      end_clock_q.delete();
    end else begin
      measured_q      <= measured;
      measured_line_q <= {measured_line_q[ACCUMULATE_LAG-2:0], measured};
      clock_q         <= clock_q + 1;
      if (corr_solver_valid_q && outstanding != 0) void'(end_clock_q.pop_front());
      if (window_end) end_clock_q.push_back(clock_q);
    end
  end

  a_latch_after_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    corr_solver_valid_q |-> (outstanding != 0))
  else report_failure("corr: sums latched without a finished window");

  a_latch_deadline :
  assert property (@(posedge clk_i) disable iff (!rst_ni) oldest_age <= LATCH_DEADLINE)
  else report_failure("corr: sums not latched before t_D - 8");

  a_sums_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !corr_solver_valid_q |-> ($stable(
      corr_solver_sum_q
  ) && $stable(
      corr_solver_deriv_q
  )))
  else report_failure("corr: sums changed between latch pulses");

  // ==========================================================================
  // Accumulation only in measured frames
  // ==========================================================================
  a_accumulate_measured :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    low_enable == measured_line_q[ACCUMULATE_LAG-1])
  else report_failure("corr: accumulation does not follow the measured frames");

  // ==========================================================================
  // Frame descriptors in order
  // ==========================================================================
  a_frames_continue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      out_corr_frame_q.valid
  ) |-> out_corr_frame_q.valid)
  else report_failure("corr: frame stream interrupted");

  a_skip_follows_skip_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      out_corr_frame_q.valid
  ) |-> (out_corr_frame_q.skip == $past(
      out_corr_frame_q.skip_next
  )))
  else report_failure("corr: skip frame not announced by the previous frame");

  a_rotation_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      out_corr_frame_q.valid
  ) |-> (out_corr_frame_q.rot[LM-1:0] == $past(
      out_corr_frame_q.rot[LM-1:0]
  ) + LM'(out_corr_frame_q.skip)))
  else report_failure("corr: rotation changed other than by one at a skip frame");

endmodule

bind skw_corr_bank skw_corr_checker #(
    .M             (M),
    .N             (N),
    .ACCUMULATE_LAG(ACCUMULATE_LAG)
) u_corr_checker (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .out_corr_frame_q   (out_corr_frame_q),
    .low_enable         (low_enable),
    .corr_solver_valid_q(corr_solver_valid_q),
    .corr_solver_sum_q  (corr_solver_sum_q),
    .corr_solver_deriv_q(corr_solver_deriv_q)
);
