// ============================================================================
// skw_corr_bank.sv : adjacent-pair and derivative correlators
// ============================================================================
module skw_corr_bank
  import skw_pkg::*;
#(
    parameter  int M       = 16,
    parameter  int N       = 12,
    localparam int YD_W    = N + 8,
    localparam int CORR_W  = 2 * N + 18,
    localparam int DERIV_W = 2 * N + 26
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // the correlators read only the window, skip and rotation fields
    // verilator lint_off UNUSEDSIGNAL
    input  skw_frame_t                           out_corr_frame_q,
    // verilator lint_on UNUSEDSIGNAL
    input  logic       [      M-1:0][     N-1:0] out_corr_sample_q,
    input  logic       [      M-1:0][  YD_W-1:0] fine_corr_yd_q,
    output logic                                 corr_solver_valid_q,
    output logic       [      M-1:0][CORR_W-1:0] corr_solver_sum_q,
    output logic       [DERIV_W-1:0]             corr_solver_deriv_q
);

  // ==========================================================================
  // Parameters
  // ==========================================================================
  // verilog_format: off
  localparam int LM          = $clog2(M);
  localparam int LANES       = M + 1;
  localparam int MULT_STAGES = 3;
  localparam int LOW_W       = 32;
  localparam int LOW_STAGE   = MULT_STAGES + 1;
  localparam int HIGH_STAGE  = MULT_STAGES + 2;
  // verilog_format: on

  // lag to the low accumulators, for the checker binding
  /* verilator lint_off UNUSEDPARAM */
  localparam int ACCUMULATE_LAG = LOW_STAGE + 1;
  /* verilator lint_on UNUSEDPARAM */

  typedef struct packed {
    logic measured;
    logic first;
    logic last;
  } pair_ctrl_t;

  // ==========================================================================
  // Frame registers
  // ==========================================================================
  // A frame's derivative arrives one clock ahead of its samples, so tag 0's
  // derivative is picked with the rotation of the frame still at the input.
  logic                      pair_measured_q;
  logic                      pair_skip_next_q;
  logic [  LM-1:0]           pair_rot_q;
  logic                      before_measured_q;
  logic [   M-1:0][   N-1:0] sample_q;
  logic [   M-1:0][YD_W-1:0] yd_ahead_q;
  logic [YD_W-1:0]           tag0_yd_q;
  logic [  LM-1:0]           tag0_position;
  logic                      input_measured;

  assign tag0_position  = -out_corr_frame_q.rot[LM-1:0];
  assign input_measured = out_corr_frame_q.valid && out_corr_frame_q.measured;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_measured_q   <= 1'b0;
      pair_skip_next_q  <= 1'b0;
      pair_rot_q        <= '0;
      before_measured_q <= 1'b0;
    end else begin
      pair_measured_q   <= input_measured;
      pair_skip_next_q  <= out_corr_frame_q.skip_next;
      pair_rot_q        <= out_corr_frame_q.rot[LM-1:0];
      before_measured_q <= pair_measured_q;
    end
  end

  always_ff @(posedge clk_i) begin
    sample_q   <= out_corr_sample_q;
    yd_ahead_q <= fine_corr_yd_q;
    tag0_yd_q  <= yd_ahead_q[tag0_position];
  end

  // ==========================================================================
  // Pairs and rotation to tags
  // ==========================================================================
  pair_ctrl_t                  pair_ctrl;
  logic       [M-1:0][  N-1:0] second;
  logic       [M-1:0][2*N-1:0] pair;

  // last pair reaches into the next frame, zero when a skip breaks it
  always_comb begin
    for (int p = 0; p < M - 1; p++) begin
      second[p] = sample_q[p+1];
    end
    second[M-1] = pair_skip_next_q ? '0 : out_corr_sample_q[0];
    for (int p = 0; p < M; p++) begin
      pair[p] = {sample_q[p], second[p]};
    end
    pair_ctrl.measured = pair_measured_q;
    pair_ctrl.first    = pair_measured_q && !before_measured_q;
    pair_ctrl.last     = pair_measured_q && !input_measured;
  end

  logic [   M-1:0][2*N-1:0] tag_pair_q;
  logic [YD_W-1:0]          tag0_yd_q2;

  // position p to tag (p + rot) mod M
  skw_rotate #(
      .M      (M),
      .WIDTH  (2 * N),
      .INVERSE(1'b1)
  ) u_rotate (
      .clk_i   (clk_i),
      .enable_i(pair_measured_q),
      .rot_i   (pair_rot_q),
      .data_i  (pair),
      .data_q  (tag_pair_q)
  );

  always_ff @(posedge clk_i) begin
    if (pair_measured_q) begin
      tag0_yd_q2 <= tag0_yd_q;
    end
  end

  // ==========================================================================
  // Control line
  // ==========================================================================
  // window flags beside the products
  pair_ctrl_t [HIGH_STAGE:1] ctrl_q;
  logic                      latch_q;
  logic                      low_enable;
  logic                      low_clear;
  logic                      high_enable;
  logic                      high_clear;

  assign low_enable  = ctrl_q[LOW_STAGE].measured;
  assign low_clear   = ctrl_q[LOW_STAGE].first;
  assign high_enable = ctrl_q[HIGH_STAGE].measured;
  assign high_clear  = ctrl_q[HIGH_STAGE].first;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q              <= '0;
      latch_q             <= 1'b0;
      corr_solver_valid_q <= 1'b0;
    end else begin
      ctrl_q              <= {ctrl_q[HIGH_STAGE-1:1], pair_ctrl};
      latch_q             <= high_enable && ctrl_q[HIGH_STAGE].last;
      corr_solver_valid_q <= latch_q;
    end
  end

  // ==========================================================================
  // Products and accumulators
  // ==========================================================================
  // Lane M correlates the second sample of tag 0's pair with the derivative
  // at its first sample.
  for (genvar m = 0; m < LANES; m++) begin : g_lane
    localparam bit DERIVATIVE = (m == M);
    localparam int B_W = DERIVATIVE ? YD_W : N;
    localparam int MAG_W = N + B_W - 1;
    localparam int ACC_W = DERIVATIVE ? DERIV_W : CORR_W;
    localparam int HIGH_W = ACC_W - LOW_W;

    logic [     N-1:0] operand_a;
    logic [   B_W-1:0] operand_b;
    logic [ MAG_W-1:0] magnitude_q;
    logic              negative_q;
    logic [ ACC_W-1:0] addend;
    logic [   LOW_W:0] low_load;
    logic [   LOW_W:0] low_sum;
    logic [   LOW_W:0] low_next;
    logic [ LOW_W-1:0] low_q;
    logic              carry_q;
    logic [HIGH_W-1:0] addend_high_q;
    logic [HIGH_W-1:0] high_q;

    if (DERIVATIVE) begin : g_derivative
      assign operand_a = tag_pair_q[0][N-1:0];
      assign operand_b = tag0_yd_q2;
    end else begin : g_pair
      assign operand_a = tag_pair_q[m][2*N-1:N];
      assign operand_b = tag_pair_q[m][N-1:0];
    end

    skw_mitchell_mult #(
        .A_W     (N),
        .B_W     (B_W),
        .FRACTION(!DERIVATIVE)
    ) u_mult (
        .clk_i      (clk_i),
        .a_i        (operand_a),
        .b_i        (operand_b),
        .magnitude_q(magnitude_q),
        .negative_q (negative_q)
    );

    // complement and carry in
    assign addend = negative_q ? ~ACC_W'(magnitude_q) : ACC_W'(magnitude_q);

    // The first frame of a window selects the loaded product after the add
    // instead of clearing the operand, which keeps the flag's fanout to every
    // lane off the carry chain.
    assign low_load = (LOW_W + 1)'(addend[LOW_W-1:0]) + (LOW_W + 1)'(negative_q);
    assign low_sum = (LOW_W + 1)'(low_q) + (LOW_W + 1)'(addend[LOW_W-1:0]) +
        (LOW_W + 1)'(negative_q);
    assign low_next = low_clear ? low_load : low_sum;

    // low part, carry to the high part one clock later
    always_ff @(posedge clk_i) begin
      if (low_enable) begin
        low_q         <= low_next[LOW_W-1:0];
        carry_q       <= low_next[LOW_W];
        addend_high_q <= addend[ACC_W-1:LOW_W];
      end
      if (high_enable) begin
        high_q <= (high_clear ? '0 : high_q) + addend_high_q + HIGH_W'(carry_q);
      end
    end

    // window sums
    if (DERIVATIVE) begin : g_derivative_sum
      always_ff @(posedge clk_i) begin
        if (latch_q) begin
          corr_solver_deriv_q <= {high_q, low_q};
        end
      end
    end else begin : g_pair_sum
      always_ff @(posedge clk_i) begin
        if (latch_q) begin
          corr_solver_sum_q[m] <= {high_q, low_q};
        end
      end
    end
  end

endmodule
