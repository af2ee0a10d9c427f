// ============================================================================
// skw_coarse_corr.sv : coarse first-order skew correction
// ============================================================================
module skw_coarse_corr
  import skw_pkg::*;
  import skw_filter_pkg::*;
#(
    parameter  int M    = 16,
    parameter  int N    = 12,
    localparam int Y_W  = y_width(N),
    localparam int YC_W = N + 8
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  skw_frame_t                   og_coarse_frame_q,
    input  logic       [M-1:0][ Y_W-1:0] og_coarse_y_q,
    // Each stage reads only its own fields of a bank entry
    // verilator lint_off UNUSEDSIGNAL
    input  skw_coef_t  [  1:0][   M-1:0] bank_dp_coef,
    // verilator lint_on UNUSEDSIGNAL
    output skw_frame_t                   coarse_fine_frame_q,
    output logic       [M-1:0][ Y_W-1:0] coarse_fine_y_q,
    output logic       [M-1:0][YC_W-1:0] coarse_fine_yc_q
);

  // ==========================================================================
  // Filter span and formats
  // ==========================================================================
  // verilog_format: off
  localparam int LM         = $clog2(M);
  localparam int HALF       = (HC_TAPS - 1) / 2;
  localparam int AHEAD      = (HALF + M - 1) / M;
  localparam int PAIR_W     = Y_W + 1;
  localparam int CORR_SHIFT = HC_FRAC + TAU1_FRAC;
  localparam int COEF_W     = $bits(hc_coef(0));
  // verilog_format: on

  typedef logic [HALF-1:0][COEF_W-1:0] coef_list_t;

  function automatic coef_list_t pair_coefs();
    coef_list_t coefs;
    for (int k = 0; k < HALF; k++) coefs[k] = hc_coef(k);
    return coefs;
  endfunction

  function automatic int coef_abs_sum();
    int sum;
    sum = 0;
    for (int k = 0; k < HC_TAPS; k++) sum += (hc_coef(k) < 0) ? -hc_coef(k) : hc_coef(k);
    return sum;
  endfunction

  localparam int C_W = $clog2(coef_abs_sum()) + Y_W;

  // bound of |yc| over all inputs
  function automatic longint yc_bound();
    longint c_bound;
    c_bound = longint'(coef_abs_sum()) <<< (Y_W - 1);
    return (longint'(1) <<< (Y_W - 1)) + ((c_bound <<< (TAU1_W - 1)) >>> CORR_SHIFT) + 1;
  endfunction

  localparam longint YC_BOUND = yc_bound();

  if (YC_BOUND >= (longint'(1) <<< (YC_W - 1))) begin : g_width_error
    $fatal(1, "coarse-corrected sample exceeds %0d bits", YC_W);
  end

  // ==========================================================================
  // Tree depth and stage timing
  // ==========================================================================
  function automatic int deriv_rows();
    int rows;
    rows = 1;
    for (int k = 0; k < HALF; k++) rows += csd_weight(hc_coef(k));
    return rows;
  endfunction

  // verilog_format: off
  localparam bit SPLIT          = tree_levels(deriv_rows()) > FIR_LEVELS_MAX;
  localparam int ADD_STAGES     = (C_W > ADD_W_MAX) ? 2 : 1;
  localparam int STAGE_PAIR     = AHEAD + 1;
  localparam int STAGE_DERIV    = STAGE_PAIR + int'(SPLIT) + ADD_STAGES;
  localparam int STAGE_PRODUCT  = STAGE_DERIV + 1;
  localparam int COARSE_LATENCY = STAGE_PRODUCT + 1;
  // verilog_format: on

  // ==========================================================================
  // Frame descriptors
  // ==========================================================================
  skw_frame_t [COARSE_LATENCY:0] frame_pipe;

  skw_frame_delay #(
      .DEPTH(COARSE_LATENCY)
  ) u_frame_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .frame_i(og_coarse_frame_q),
      .frame_o(frame_pipe)
  );

  assign coarse_fine_frame_q = frame_pipe[COARSE_LATENCY];

  // ==========================================================================
  // Sample history and center samples
  // ==========================================================================
  logic [             M+2*HALF-1:0][Y_W-1:0]          window;
  logic [COARSE_LATENCY:STAGE_PAIR][  M-1:0][Y_W-1:0] y_pipe_q;

  skw_sample_window #(
      .M    (M),
      .WIDTH(Y_W),
      .HALF (HALF)
  ) u_window (
      .clk_i   (clk_i),
      .sample_i(og_coarse_y_q),
      .window_o(window)
  );

  always_ff @(posedge clk_i) begin
    y_pipe_q[STAGE_PAIR] <= window[HALF+:M];
    y_pipe_q[COARSE_LATENCY:STAGE_PAIR+1] <= y_pipe_q[COARSE_LATENCY-1:STAGE_PAIR];
  end

  assign coarse_fine_y_q = y_pipe_q[COARSE_LATENCY];

  // ==========================================================================
  // tau1 by position
  // ==========================================================================
  logic [  1:0][     M-1:0][TAU1_W-1:0] bank_tau1;
  logic [M-1:0][TAU1_W-1:0]             tau1_q;

  for (genvar b = 0; b < 2; b++) begin : g_bank
    for (genvar m = 0; m < M; m++) begin : g_entry
      assign bank_tau1[b][m] = bank_dp_coef[b][m].tau1;
    end
  end

  skw_coef_rotate #(
      .M    (M),
      .WIDTH(TAU1_W)
  ) u_tau1_rotate (
      .clk_i (clk_i),
      .bank_i(frame_pipe[STAGE_DERIV-1].bank),
      .rot_i (frame_pipe[STAGE_DERIV-1].rot[LM-1:0]),
      .coef_i(bank_tau1),
      .coef_q(tau1_q)
  );

  // ==========================================================================
  // Per-position correction
  // ==========================================================================
  for (genvar p = 0; p < M; p++) begin : g_position
    logic [HALF-1:0][PAIR_W-1:0] pair_q;
    logic [ C_W-1:0]             deriv_sum;
    logic [ C_W-1:0]             deriv_carry;
    logic [ C_W-1:0]             deriv_q;
    logic [YC_W-1:0]             product_sum_q;
    logic [YC_W-1:0]             product_carry_q;
    logic                        product_round_q;

    // antisymmetric pre-add
    for (genvar k = 0; k < HALF; k++) begin : g_pair
      always_ff @(posedge clk_i) begin
        pair_q[k] <= PAIR_W'($signed(window[p+2*HALF-k])) - PAIR_W'($signed(window[p+k]));
      end
    end

    // differentiator
    skw_csa_fir #(
        .TERMS (HALF),
        .TERM_W(PAIR_W),
        .OUT_W (C_W),
        .COEF  (pair_coefs())
    ) u_deriv (
        .terms_i(pair_q),
        .sum_o  (deriv_sum),
        .carry_o(deriv_carry)
    );

    logic [C_W-1:0] deriv_add_sum;
    logic [C_W-1:0] deriv_add_carry;

    if (SPLIT) begin : g_split
      logic [C_W-1:0] deriv_sum_q;
      logic [C_W-1:0] deriv_carry_q;

      always_ff @(posedge clk_i) begin
        deriv_sum_q   <= deriv_sum;
        deriv_carry_q <= deriv_carry;
      end

      assign deriv_add_sum   = deriv_sum_q;
      assign deriv_add_carry = deriv_carry_q;
    end else begin : g_direct
      assign deriv_add_sum   = deriv_sum;
      assign deriv_add_carry = deriv_carry;
    end

    skw_carry_add #(
        .WIDTH (C_W),
        .STAGES(ADD_STAGES)
    ) u_deriv_add (
        .clk_i  (clk_i),
        .sum_i  (deriv_add_sum),
        .carry_i(deriv_add_carry),
        .total_q(deriv_q)
    );

    // product with tau1
    skw_csa_mult #(
        .A_W     (C_W),
        .B_W     (TAU1_W),
        .B_SIGNED(1'b1),
        .SHIFT   (CORR_SHIFT),
        .OUT_W   (YC_W)
    ) u_product (
        .clk_i  (clk_i),
        .a_i    (deriv_q),
        .b_i    (tau1_q[p]),
        .sum_q  (product_sum_q),
        .carry_q(product_carry_q),
        .round_q(product_round_q)
    );

    // y minus the rounded product
    skw_product_subtract #(
        .PRODUCTS(1),
        .Y_W     (Y_W),
        .OUT_W   (YC_W)
    ) u_subtract (
        .clk_i       (clk_i),
        .y_i         (y_pipe_q[STAGE_PRODUCT][p]),
        .sum_i       (product_sum_q),
        .carry_i     (product_carry_q),
        .round_i     (product_round_q),
        .difference_q(coarse_fine_yc_q[p])
    );
  end

endmodule
