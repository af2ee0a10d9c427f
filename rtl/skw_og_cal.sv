// ============================================================================
// skw_og_cal.sv : per-sub-ADC offset and gain correction and loops
// ============================================================================
module skw_og_cal
  import skw_pkg::*;
#(
    parameter  int M   = 16,
    parameter  int N   = 12,
    localparam int Y_W = y_width(N)
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  skw_frame_t                                    cap_og_frame_q,
    input  logic        [          M-1:0][         N-1:0] cap_og_word_q,
    // Each stage reads only its own fields of a bank entry
    // verilator lint_off UNUSEDSIGNAL
    input  skw_coef_t   [            1:0][         M-1:0] bank_dp_coef,
    // The loops read only L and their own step shifts
    input  skw_window_t                                   sched_loop_window_q,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        [     GEAR_W-1:0]                 sup_og_gear,
    input  logic                                          sup_og_compared,
    output skw_frame_t                                    og_coarse_frame_q,
    output logic        [          M-1:0][       Y_W-1:0] og_coarse_y_q,
    output logic                                          og_sup_done_q,
    output logic signed [POWER_EXP_W-1:0]                 og_sup_power_exp_q,
    output logic        [     NORM_W-1:0]                 og_sup_norm_ofs_q,
    output logic        [     NORM_W-1:0]                 og_sup_norm_gain_q,
    output logic                                          og_sup_ofs_dir_pos_q,
    output logic                                          og_sup_gain_dir_pos_q,
    output logic        [          M-1:0][ OFS_UPD_W-1:0] og_store_ofs_update_q,
    output logic        [          M-1:0][GAIN_UPD_W-1:0] og_store_gain_update_q
);

  // ==========================================================================
  // Formats and stage timing
  // ==========================================================================
  // verilog_format: off
  localparam int LM       = $clog2(M);
  localparam int D_W      = ((N + OFS_FRAC > OFS_W) ? N + OFS_FRAC : OFS_W) + 1;
  localparam int FACTOR_W = GAIN_W + 1;
  localparam int Y_SHIFT  = OFS_FRAC + GAIN_FRAC - Y_FRAC;
  // verilog_format: on

  // bound of |y| over all inputs
  function automatic longint y_bound();
    longint diff_bound;
    diff_bound = (longint'(1) <<< (N - 1 + OFS_FRAC)) + (longint'(1) <<< (OFS_W - 1));
    return ((diff_bound * ((longint'(3) <<< (GAIN_FRAC - 1)))) >>> Y_SHIFT) + 1;
  endfunction

  localparam longint Y_BOUND = y_bound();

  if (Y_BOUND >= (longint'(1) <<< (Y_W - 1))) begin : g_width_error
    $fatal(1, "offset- and gain-corrected sample exceeds %0d bits", Y_W);
  end

  // verilog_format: off
  localparam int STAGE_DIFF    = 1;
  localparam int STAGE_PRODUCT = 2;
  localparam int OG_LATENCY    = STAGE_PRODUCT + 2;
  // verilog_format: on

  // ==========================================================================
  // Frame descriptors
  // ==========================================================================
  skw_frame_t [OG_LATENCY:0] frame_pipe;

  skw_frame_delay #(
      .DEPTH(OG_LATENCY)
  ) u_frame_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .frame_i(cap_og_frame_q),
      .frame_o(frame_pipe)
  );

  assign og_coarse_frame_q = frame_pipe[OG_LATENCY];

  // ==========================================================================
  // Coefficients by position
  // ==========================================================================
  logic [  1:0][     M-1:0][ OFS_W-1:0] bank_offset;
  logic [  1:0][     M-1:0][GAIN_W-1:0] bank_gain;
  logic [M-1:0][ OFS_W-1:0]             offset_q;
  logic [M-1:0][GAIN_W-1:0]             gain_q;

  for (genvar b = 0; b < 2; b++) begin : g_bank
    for (genvar m = 0; m < M; m++) begin : g_entry
      assign bank_offset[b][m] = bank_dp_coef[b][m].ofs;
      assign bank_gain[b][m]   = bank_dp_coef[b][m].gain;
    end
  end

  skw_coef_rotate #(
      .M    (M),
      .WIDTH(OFS_W)
  ) u_offset_rotate (
      .clk_i (clk_i),
      .bank_i(frame_pipe[STAGE_DIFF-1].bank),
      .rot_i (frame_pipe[STAGE_DIFF-1].rot[LM-1:0]),
      .coef_i(bank_offset),
      .coef_q(offset_q)
  );

  skw_coef_rotate #(
      .M    (M),
      .WIDTH(GAIN_W)
  ) u_gain_rotate (
      .clk_i (clk_i),
      .bank_i(frame_pipe[STAGE_PRODUCT-1].bank),
      .rot_i (frame_pipe[STAGE_PRODUCT-1].rot[LM-1:0]),
      .coef_i(bank_gain),
      .coef_q(gain_q)
  );

  // ==========================================================================
  // Per-position arithmetic
  // ==========================================================================
  logic [M-1:0][  N-1:0] word_q;
  logic [M-1:0][D_W-1:0] diff_q;

  always_ff @(posedge clk_i) begin
    word_q <= cap_og_word_q;
  end

  for (genvar p = 0; p < M; p++) begin : g_position
    logic [FACTOR_W-1:0]          factor;
    logic [     Y_W-1:0]          product_sum_q;
    logic [     Y_W-1:0]          product_carry_q;
    logic                         product_round_q;
    logic [         2:0][Y_W-1:0] sum_rows;
    logic [     Y_W-1:0]          sum_tree;
    logic [     Y_W-1:0]          sum_tree_carry;

    // offset removal
    always_ff @(posedge clk_i) begin
      diff_q[p] <= D_W'($signed({word_q[p], OFS_FRAC'(0)})) - D_W'($signed(offset_q[p]));
    end

    // gain factor 2^16 + g, unsigned
    assign factor = {~gain_q[p][GAIN_W-1], gain_q[p]};

    skw_csa_mult #(
        .A_W     (D_W),
        .B_W     (FACTOR_W),
        .B_SIGNED(1'b0),
        .SHIFT   (Y_SHIFT),
        .OUT_W   (Y_W)
    ) u_product (
        .clk_i  (clk_i),
        .a_i    (diff_q[p]),
        .b_i    (factor),
        .sum_q  (product_sum_q),
        .carry_q(product_carry_q),
        .round_q(product_round_q)
    );

    // rounded product
    assign sum_rows[0] = product_sum_q;
    assign sum_rows[1] = product_carry_q;
    assign sum_rows[2] = Y_W'(product_round_q);

    skw_csa_tree #(
        .ROWS (3),
        .WIDTH(Y_W)
    ) u_sum (
        .rows_i (sum_rows),
        .sum_o  (sum_tree),
        .carry_o(sum_tree_carry)
    );

    always_ff @(posedge clk_i) begin
      og_coarse_y_q[p] <= sum_tree + sum_tree_carry;
    end
  end

  // ==========================================================================
  // Window sums and loops
  // ==========================================================================
  // Sums of rounded samples and of their squares hold 2^16 frames of the
  // largest |yi| without a wrap.
  // verilog_format: off
  localparam longint YI_BOUND = (Y_BOUND + (1 << Y_FRAC) - 1) >>> Y_FRAC;
  localparam int     MAG_W    = $clog2(YI_BOUND + 1);
  localparam int     SUM1_W   = MAG_W + 1 + LOG2_L_MAX;
  localparam int     SUM2_W   = 2 * MAG_W + LOG2_L_MAX;
  // verilog_format: on

  logic                     stats_loop_valid_q;
  logic [M-1:0][SUM1_W-1:0] stats_loop_sum1_q;
  logic [M-1:0][SUM2_W-1:0] stats_loop_sum2_q;

  skw_og_stats #(
      .M     (M),
      .Y_W   (Y_W),
      .MAG_W (MAG_W),
      .SUM1_W(SUM1_W),
      .SUM2_W(SUM2_W)
  ) u_stats (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .og_stats_measured (og_coarse_frame_q.measured),
      .og_stats_rot      (og_coarse_frame_q.rot[LM-1:0]),
      .og_stats_y        (og_coarse_y_q),
      .stats_loop_valid_q(stats_loop_valid_q),
      .stats_loop_sum1_q (stats_loop_sum1_q),
      .stats_loop_sum2_q (stats_loop_sum2_q)
  );

  skw_og_loop #(
      .M     (M),
      .MAG_W (MAG_W),
      .SUM1_W(SUM1_W),
      .SUM2_W(SUM2_W)
  ) u_loop (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .sched_loop_log2_l     (sched_loop_window_q.log2_l),
      .sched_loop_ofs_shift  (sched_loop_window_q.loop.ofs_shift),
      .sched_loop_gain_shift (sched_loop_window_q.loop.gain_shift),
      .sup_loop_gear         (sup_og_gear),
      .sup_loop_compared     (sup_og_compared),
      .stats_loop_valid_q    (stats_loop_valid_q),
      .stats_loop_sum1_q     (stats_loop_sum1_q),
      .stats_loop_sum2_q     (stats_loop_sum2_q),
      .og_sup_done_q         (og_sup_done_q),
      .og_sup_power_exp_q    (og_sup_power_exp_q),
      .og_sup_norm_ofs_q     (og_sup_norm_ofs_q),
      .og_sup_norm_gain_q    (og_sup_norm_gain_q),
      .og_sup_ofs_dir_pos_q  (og_sup_ofs_dir_pos_q),
      .og_sup_gain_dir_pos_q (og_sup_gain_dir_pos_q),
      .og_store_ofs_update_q (og_store_ofs_update_q),
      .og_store_gain_update_q(og_store_gain_update_q)
  );

endmodule
