// ============================================================================
// skw_fine_corr.sv : fine skew correction up to the third order
// ============================================================================
module skw_fine_corr
  import skw_pkg::*;
  import skw_filter_pkg::*;
#(
    parameter  int M           = 16,
    parameter  int N           = 12,
    parameter  bit THIRD_ORDER = (N == 14),
    localparam int Y_W         = y_width(N),
    localparam int YC_W        = N + 8,
    localparam int XF_W        = N + 10,
    localparam int YD_W        = N + 8
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  skw_frame_t                   coarse_fine_frame_q,
    input  logic       [M-1:0][ Y_W-1:0] coarse_fine_y_q,
    input  logic       [M-1:0][YC_W-1:0] coarse_fine_yc_q,
    // Each stage reads only its own fields of a bank entry
    // verilator lint_off UNUSEDSIGNAL
    input  skw_coef_t  [  1:0][   M-1:0] bank_dp_coef,
    // verilator lint_on UNUSEDSIGNAL
    output skw_frame_t                   fine_out_frame_q,
    output logic       [M-1:0][XF_W-1:0] fine_out_xf_q,
    output logic       [M-1:0][YD_W-1:0] fine_corr_yd_q
);

  // ==========================================================================
  // Filter spans and formats
  // ==========================================================================
  // verilog_format: off
  localparam int LM       = $clog2(M);
  localparam int H1       = (h1_taps(M, N) - 1) / 2;
  localparam int H2       = (h2_taps(M, N) - 1) / 2;
  localparam int H3       = THIRD_ORDER ? (h3_taps(M, N) - 1) / 2 : 0;
  localparam int B1       = h1_frac(M, N);
  localparam int B2       = h2_frac(M, N);
  localparam int B3       = THIRD_ORDER ? h3_frac(M, N) : 0;
  localparam int H12      = (H1 > H2) ? H1 : H2;
  localparam int HALF     = (H12 > H3) ? H12 : H3;
  localparam int AHEAD    = (HALF + M - 1) / M;
  localparam int PAIR_W   = YC_W + 1;
  localparam int SHIFT1   = B1 + TAU1_FRAC;
  localparam int SHIFT2   = B2 + TAU2_FRAC;
  localparam int SHIFT3   = B3 + TAU3_FRAC;
  localparam int H3_TERMS = (H3 > 0) ? H3 : 1;
  localparam int YD_SHIFT = B1 + Y_FRAC;
  localparam int COEF_W   = $bits(h1_coef(M, N, 0));
  // verilog_format: on

  typedef logic [H1-1:0][COEF_W-1:0] first_list_t;
  typedef logic [H2:0][COEF_W-1:0] second_list_t;
  typedef logic [H3_TERMS-1:0][COEF_W-1:0] third_list_t;

  function automatic first_list_t first_coefs();
    first_list_t coefs;
    for (int k = 0; k < H1; k++) coefs[k] = h1_coef(M, N, k);
    return coefs;
  endfunction

  function automatic second_list_t second_coefs();
    second_list_t coefs;
    for (int k = 0; k <= H2; k++) coefs[k] = h2_coef(M, N, k);
    return coefs;
  endfunction

  function automatic third_list_t third_coefs();
    third_list_t coefs;
    coefs = '0;
    for (int k = 0; k < H3; k++) coefs[k] = h3_coef(M, N, k);
    return coefs;
  endfunction

  function automatic int magnitude(input int value);
    return (value < 0) ? -value : value;
  endfunction

  function automatic int first_abs_sum();
    int sum;
    sum = 0;
    for (int k = 0; k < h1_taps(M, N); k++) sum += magnitude(h1_coef(M, N, k));
    return sum;
  endfunction

  function automatic int second_abs_sum();
    int sum;
    sum = 0;
    for (int k = 0; k < h2_taps(M, N); k++) sum += magnitude(h2_coef(M, N, k));
    return sum;
  endfunction

  function automatic int third_abs_sum();
    int sum;
    sum = 0;
    for (int k = 0; k < 2 * H3 + 1; k++) sum += magnitude(h3_coef(M, N, k));
    return sum;
  endfunction

  // verilog_format: off
  localparam int D1_W = $clog2(first_abs_sum()) + YC_W;
  localparam int D2_W = $clog2(second_abs_sum()) + YC_W;
  localparam int D3_W = $clog2(third_abs_sum()) + YC_W;
  // verilog_format: on

  if (THIRD_ORDER && h3_taps(M, N) == 0) begin : g_third_order_error
    $fatal(1, "the filter package holds no third-derivative filter for M = %0d, N = %0d", M, N);
  end

  if (THIRD_ORDER && H3 > H1) begin : g_reach_error
    $fatal(1, "the third-derivative filter reaches past h1");
  end

  // the pre-add takes h1 as antisymmetric
  for (genvar k = 0; k <= H1; k++) begin : g_first_taps
    if (h1_coef(M, N, k) != -h1_coef(M, N, 2 * H1 - k)) begin : g_error
      $fatal(1, "first-derivative tap %0d is not antisymmetric", k);
    end
  end

  // the pre-add takes h2 as symmetric
  for (genvar k = 0; k <= H2; k++) begin : g_second_taps
    if (h2_coef(M, N, k) != h2_coef(M, N, 2 * H2 - k)) begin : g_error
      $fatal(1, "second-derivative tap %0d is not symmetric", k);
    end
  end

  // the pre-add takes h3 as antisymmetric
  for (genvar k = 0; k <= H3; k++) begin : g_third_taps
    if (THIRD_ORDER && h3_coef(M, N, k) != -h3_coef(M, N, 2 * H3 - k)) begin : g_error
      $fatal(1, "third-derivative tap %0d is not antisymmetric", k);
    end
  end

  // ==========================================================================
  // Output ranges
  // ==========================================================================
  function automatic longint deriv_bound(input int abs_sum);
    return longint'(abs_sum) <<< (YC_W - 1);
  endfunction

  function automatic longint xf_bound();
    longint first_term;
    longint second_term;
    longint third_term;
    first_term = ((deriv_bound(first_abs_sum()) <<< (TAU1_W - 1)) >>> SHIFT1) + 1;
    second_term = ((deriv_bound(second_abs_sum()) * ((longint'(1) <<< TAU2_W) - 1)) >>> SHIFT2) + 1;
    third_term = 0;
    if (THIRD_ORDER) third_term = ((deriv_bound(third_abs_sum()) <<< (TAU3_W - 1)) >>> SHIFT3) + 1;
    return (longint'(1) <<< (Y_W - 1)) + first_term + second_term + third_term;
  endfunction

  localparam longint XF_BOUND = xf_bound();

  if (XF_BOUND >= (longint'(1) <<< (XF_W - 1))) begin : g_xf_width_error
    $fatal(1, "fine-corrected sample exceeds %0d bits", XF_W);
  end

  localparam longint YD_BOUND = deriv_bound(first_abs_sum()) >>> YD_SHIFT;

  if (YD_BOUND >= (longint'(1) <<< (YD_W - 1))) begin : g_yd_width_error
    $fatal(1, "derivative output exceeds %0d bits", YD_W);
  end

  // ==========================================================================
  // Tree depth and stage timing
  // ==========================================================================
  function automatic int first_rows();
    int rows;
    rows = 1;
    for (int k = 0; k < H1; k++) rows += csd_weight(h1_coef(M, N, k));
    return rows;
  endfunction

  function automatic int second_rows();
    int rows;
    rows = 1;
    for (int k = 0; k <= H2; k++) rows += csd_weight(h2_coef(M, N, k));
    return rows;
  endfunction

  function automatic int third_rows();
    int rows;
    rows = 1;
    for (int k = 0; k < H3; k++) rows += csd_weight(h3_coef(M, N, k));
    return rows;
  endfunction

  // verilog_format: off
  localparam int FIRST_LEVELS  = tree_levels(first_rows());
  localparam int SECOND_LEVELS = tree_levels(second_rows());
  localparam int THIRD_LEVELS  = THIRD_ORDER ? tree_levels(third_rows()) : 0;
  localparam bit SPLIT         = (FIRST_LEVELS > FIR_LEVELS_MAX) ||
                                 (SECOND_LEVELS > FIR_LEVELS_MAX) ||
                                 (THIRD_LEVELS > FIR_LEVELS_MAX);
  localparam int ADD_STAGES    = (D1_W > ADD_W_MAX || D2_W > ADD_W_MAX ||
                                  (THIRD_ORDER && D3_W > ADD_W_MAX)) ? 2 : 1;
  // verilog_format: on

  // verilog_format: off
  localparam int STAGE_PAIR    = AHEAD + 1;
  localparam int STAGE_DERIV   = STAGE_PAIR + int'(SPLIT) + ADD_STAGES;
  localparam int STAGE_PRODUCT = STAGE_DERIV + 1;
  localparam int FINE_LATENCY  = STAGE_DERIV + 2;
  // verilog_format: on

  // ==========================================================================
  // Frame descriptors and delayed y
  // ==========================================================================
  skw_frame_t [ FINE_LATENCY:0]                 frame_pipe;
  logic       [STAGE_PRODUCT:1][M-1:0][Y_W-1:0] y_pipe_q;

  skw_frame_delay #(
      .DEPTH(FINE_LATENCY)
  ) u_frame_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .frame_i(coarse_fine_frame_q),
      .frame_o(frame_pipe)
  );

  always_ff @(posedge clk_i) begin
    y_pipe_q[1] <= coarse_fine_y_q;
    y_pipe_q[STAGE_PRODUCT:2] <= y_pipe_q[STAGE_PRODUCT-1:1];
  end

  assign fine_out_frame_q = frame_pipe[FINE_LATENCY];

  // ==========================================================================
  // Coarse-corrected sample history
  // ==========================================================================
  logic [M+2*HALF-1:0][YC_W-1:0] window;

  skw_sample_window #(
      .M    (M),
      .WIDTH(YC_W),
      .HALF (HALF)
  ) u_window (
      .clk_i   (clk_i),
      .sample_i(coarse_fine_yc_q),
      .window_o(window)
  );

  // ==========================================================================
  // tau1, tau2 and, for the third order, tau3 by position
  // ==========================================================================
  // tau3 is placed above the pair to keep tau1 and tau2 at the same bits in both orders
  // verilog_format: off
  localparam int TAU_PAIR_W = TAU1_W + TAU2_W;
  localparam int TAU_SET_W  = THIRD_ORDER ? TAU_PAIR_W + TAU3_W : TAU_PAIR_W;
  // verilog_format: on

  logic [  1:0][        M-1:0][TAU_SET_W-1:0] bank_tau;
  logic [M-1:0][TAU_SET_W-1:0]                tau_q;

  for (genvar b = 0; b < 2; b++) begin : g_bank
    for (genvar m = 0; m < M; m++) begin : g_entry
      if (THIRD_ORDER) begin : g_set
        assign bank_tau[b][m] = {
          bank_dp_coef[b][m].tau3, bank_dp_coef[b][m].tau1, bank_dp_coef[b][m].tau2
        };
      end else begin : g_pair
        assign bank_tau[b][m] = {bank_dp_coef[b][m].tau1, bank_dp_coef[b][m].tau2};
      end
    end
  end

  skw_coef_rotate #(
      .M    (M),
      .WIDTH(TAU_SET_W)
  ) u_tau_rotate (
      .clk_i (clk_i),
      .bank_i(frame_pipe[STAGE_DERIV-1].bank),
      .rot_i (frame_pipe[STAGE_DERIV-1].rot[LM-1:0]),
      .coef_i(bank_tau),
      .coef_q(tau_q)
  );

  // ==========================================================================
  // Per-position correction
  // ==========================================================================
  for (genvar p = 0; p < M; p++) begin : g_position
    logic [  H1-1:0][PAIR_W-1:0] first_pair_q;
    logic [    H2:0][PAIR_W-1:0] second_pair_q;
    logic [D1_W-1:0]             first_deriv_q;
    logic [D2_W-1:0]             second_deriv_q;
    logic [XF_W-1:0]             first_sum_q;
    logic [XF_W-1:0]             first_carry_q;
    logic                        first_round_q;
    logic [XF_W-1:0]             second_sum_q;
    logic [XF_W-1:0]             second_carry_q;
    logic                        second_round_q;
    logic [YD_W-1:0]             yd_q;

    // first-derivative differences
    for (genvar k = 0; k < H1; k++) begin : g_first_pair
      always_ff @(posedge clk_i) begin
        first_pair_q[k] <= PAIR_W'($signed(window[HALF+p+H1-k])) -
            PAIR_W'($signed(window[HALF+p-H1+k]));
      end
    end

    // second-derivative sums and center tap
    for (genvar k = 0; k < H2; k++) begin : g_second_pair
      always_ff @(posedge clk_i) begin
        second_pair_q[k] <= PAIR_W'($signed(window[HALF+p+H2-k])) +
            PAIR_W'($signed(window[HALF+p-H2+k]));
      end
    end

    always_ff @(posedge clk_i) begin
      second_pair_q[H2] <= PAIR_W'($signed(window[HALF+p]));
    end

    // derivative filters
    skw_fir_sum #(
        .TERMS     (H1),
        .TERM_W    (PAIR_W),
        .OUT_W     (D1_W),
        .COEF      (first_coefs()),
        .SPLIT     (SPLIT),
        .ADD_STAGES(ADD_STAGES)
    ) u_first (
        .clk_i  (clk_i),
        .terms_i(first_pair_q),
        .total_q(first_deriv_q)
    );

    skw_fir_sum #(
        .TERMS     (H2 + 1),
        .TERM_W    (PAIR_W),
        .OUT_W     (D2_W),
        .COEF      (second_coefs()),
        .SPLIT     (SPLIT),
        .ADD_STAGES(ADD_STAGES)
    ) u_second (
        .clk_i  (clk_i),
        .terms_i(second_pair_q),
        .total_q(second_deriv_q)
    );

    // products with tau1 and tau2
    skw_csa_mult #(
        .A_W     (D1_W),
        .B_W     (TAU1_W),
        .B_SIGNED(1'b1),
        .SHIFT   (SHIFT1),
        .OUT_W   (XF_W)
    ) u_first_product (
        .clk_i  (clk_i),
        .a_i    (first_deriv_q),
        .b_i    (tau_q[p][TAU_PAIR_W-1:TAU2_W]),
        .sum_q  (first_sum_q),
        .carry_q(first_carry_q),
        .round_q(first_round_q)
    );

    skw_csa_mult #(
        .A_W     (D2_W),
        .B_W     (TAU2_W),
        .B_SIGNED(1'b0),
        .SHIFT   (SHIFT2),
        .OUT_W   (XF_W)
    ) u_second_product (
        .clk_i  (clk_i),
        .a_i    (second_deriv_q),
        .b_i    (tau_q[p][TAU2_W-1:0]),
        .sum_q  (second_sum_q),
        .carry_q(second_carry_q),
        .round_q(second_round_q)
    );

    if (THIRD_ORDER) begin : g_third_order
      logic [  H3-1:0][PAIR_W-1:0] third_pair_q;
      logic [D3_W-1:0]             third_deriv_q;
      logic [XF_W-1:0]             third_sum_q;
      logic [XF_W-1:0]             third_carry_q;
      logic                        third_round_q;

      // third-derivative differences
      for (genvar k = 0; k < H3; k++) begin : g_third_pair
        always_ff @(posedge clk_i) begin
          third_pair_q[k] <= PAIR_W'($signed(window[HALF+p+H3-k])) -
              PAIR_W'($signed(window[HALF+p-H3+k]));
        end
      end

      skw_fir_sum #(
          .TERMS     (H3),
          .TERM_W    (PAIR_W),
          .OUT_W     (D3_W),
          .COEF      (third_coefs()),
          .SPLIT     (SPLIT),
          .ADD_STAGES(ADD_STAGES)
      ) u_third (
          .clk_i  (clk_i),
          .terms_i(third_pair_q),
          .total_q(third_deriv_q)
      );

      // product with tau3
      skw_csa_mult #(
          .A_W     (D3_W),
          .B_W     (TAU3_W),
          .B_SIGNED(1'b1),
          .SHIFT   (SHIFT3),
          .OUT_W   (XF_W)
      ) u_third_product (
          .clk_i  (clk_i),
          .a_i    (third_deriv_q),
          .b_i    (tau_q[p][TAU_SET_W-1:TAU_PAIR_W]),
          .sum_q  (third_sum_q),
          .carry_q(third_carry_q),
          .round_q(third_round_q)
      );

      // y minus the three rounded products
      skw_product_subtract #(
          .PRODUCTS(3),
          .Y_W     (Y_W),
          .OUT_W   (XF_W)
      ) u_subtract (
          .clk_i       (clk_i),
          .y_i         (y_pipe_q[STAGE_PRODUCT][p]),
          .sum_i       ({third_sum_q, second_sum_q, first_sum_q}),
          .carry_i     ({third_carry_q, second_carry_q, first_carry_q}),
          .round_i     ({third_round_q, second_round_q, first_round_q}),
          .difference_q(fine_out_xf_q[p])
      );
    end else begin : g_second_order
      // y minus both rounded products
      skw_product_subtract #(
          .PRODUCTS(2),
          .Y_W     (Y_W),
          .OUT_W   (XF_W)
      ) u_subtract (
          .clk_i       (clk_i),
          .y_i         (y_pipe_q[STAGE_PRODUCT][p]),
          .sum_i       ({second_sum_q, first_sum_q}),
          .carry_i     ({second_carry_q, first_carry_q}),
          .round_i     ({second_round_q, first_round_q}),
          .difference_q(fine_out_xf_q[p])
      );
    end

    // derivative for the estimator
    always_ff @(posedge clk_i) begin
      yd_q <= YD_W'($signed(first_deriv_q[D1_W-1:YD_SHIFT]));
      fine_corr_yd_q[p] <= yd_q;
    end
  end

endmodule
