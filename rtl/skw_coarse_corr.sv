// ============================================================================
// skw_coarse_corr.sv : coarse skew correction, first or second order
// ============================================================================
module skw_coarse_corr
  import skw_pkg::*;
  import skw_filter_pkg::*;
#(
    parameter  int M           = 16,
    parameter  int N           = 12,
    parameter  bit THIRD_ORDER = (N == 14),
    localparam int Y_W         = y_width(N),
    localparam int YC_W        = N + 8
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
  localparam int LM           = $clog2(M);
  localparam int HALF         = (HC_TAPS - 1) / 2;
  localparam int AHEAD        = (HALF + M - 1) / M;
  localparam int PAIR_W       = Y_W + 1;
  localparam int CORR_SHIFT   = HC_FRAC + TAU1_FRAC;
  localparam int COEF_W       = $bits(hc_coef(0));
  localparam int C2           = (HC2_TAPS - 1) / 2;
  localparam int GI           = (GIN_TAPS - 1) / 2;
  localparam int GO           = (GOUT_TAPS - 1) / 2;
  localparam int SECOND_SHIFT = HC2_FRAC + TAU2_FRAC;
  localparam int INNER_SHIFT  = GIN_FRAC + TAU1_FRAC;
  localparam int OUTER_SHIFT  = GOUT_FRAC + TAU1_FRAC;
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

  // ==========================================================================
  // Second-order filters
  // ==========================================================================
  // hc2 on y, g_in on y and g_out on the tau1-weighted g_in stream
  // verilog_format: off
  localparam int SECOND   = 0;
  localparam int INNER    = 1;
  localparam int OUTER    = 2;
  localparam int LIST_MAX = (HC2_TAPS > GIN_TAPS) ?
                            ((HC2_TAPS > GOUT_TAPS) ? HC2_TAPS : GOUT_TAPS) :
                            ((GIN_TAPS > GOUT_TAPS) ? GIN_TAPS : GOUT_TAPS);
  // verilog_format: on

  typedef logic [LIST_MAX-1:0][COEF_W-1:0] tap_list_t;

  function automatic int tap(input int filter, input int k);
    case (filter)
      SECOND:  return hc2_coef(k);
      INNER:   return gin_coef(k);
      default: return gout_coef(k);
    endcase
  endfunction

  function automatic int tap_count(input int filter);
    case (filter)
      SECOND:  return HC2_TAPS;
      INNER:   return GIN_TAPS;
      default: return GOUT_TAPS;
    endcase
  endfunction

  function automatic int tap_abs_sum(input int filter);
    int sum;
    sum = 0;
    for (int k = 0; k < tap_count(filter); k++) begin
      sum += (tap(filter, k) < 0) ? -tap(filter, k) : tap(filter, k);
    end
    return sum;
  endfunction

  function automatic tap_list_t tap_list(input int filter);
    tap_list_t coefs;
    coefs = '0;
    for (int k = 0; k < tap_count(filter); k++) coefs[k] = tap(filter, k);
    return coefs;
  endfunction

  // verilog_format: off
  localparam tap_list_t SECOND_COEFS = tap_list(SECOND);
  localparam tap_list_t INNER_COEFS  = tap_list(INNER);
  localparam tap_list_t OUTER_COEFS  = tap_list(OUTER);
  // verilog_format: on

  // sum widths, with |p| bounded over the full tau1 range
  // verilog_format: off
  localparam int     SECOND_W     = $clog2(tap_abs_sum(SECOND)) + Y_W;
  localparam int     INNER_W      = $clog2(tap_abs_sum(INNER)) + Y_W;
  localparam longint STREAM_BOUND = (((longint'(tap_abs_sum(INNER)) <<< (Y_W - 1)) <<< (TAU1_W - 1))
                                     >>> INNER_SHIFT) + 1;
  localparam int     STREAM_W     = $clog2(STREAM_BOUND + 1) + 1;
  localparam int     OUTER_W      = $clog2(tap_abs_sum(OUTER)) + STREAM_W;
  // verilog_format: on

  if (THIRD_ORDER && h3_taps(M, N) == 0) begin : g_third_order_error
    $fatal(1, "the filter package holds no third-derivative filter for M = %0d, N = %0d", M, N);
  end

  if (THIRD_ORDER && (GI + GO > HALF || HC2_TAPS > HC_TAPS)) begin : g_reach_error
    $fatal(1, "second-order coarse filters reach past hc");
  end

  // the pre-add takes hc as antisymmetric, with a zero center tap
  for (genvar k = 0; k <= HALF; k++) begin : g_first_taps
    if (hc_coef(k) != -hc_coef(2 * HALF - k)) begin : g_error
      $fatal(1, "first-derivative tap %0d is not antisymmetric", k);
    end
  end

  // the pre-add takes hc2 as symmetric
  for (genvar k = 0; k <= C2; k++) begin : g_second_taps
    if (THIRD_ORDER && hc2_coef(k) != hc2_coef(2 * C2 - k)) begin : g_error
      $fatal(1, "second-derivative tap %0d is not symmetric", k);
    end
  end

  if (THIRD_ORDER && STREAM_W > ADD_W_MAX) begin : g_stream_width_error
    $fatal(1, "a %0d-bit product stream does not resolve in one stage", STREAM_W);
  end

  // ==========================================================================
  // Output range
  // ==========================================================================
  // bound of |yc| over all inputs
  function automatic longint yc_bound();
    longint c_bound;
    longint bound;
    c_bound = longint'(coef_abs_sum()) <<< (Y_W - 1);
    bound   = (longint'(1) <<< (Y_W - 1)) + ((c_bound <<< (TAU1_W - 1)) >>> CORR_SHIFT) + 1;
    if (THIRD_ORDER) begin
      c_bound = longint'(tap_abs_sum(SECOND)) <<< (Y_W - 1);
      bound += ((c_bound * ((longint'(1) <<< TAU2_W) - 1)) >>> SECOND_SHIFT) + 1;
      c_bound = longint'(tap_abs_sum(OUTER)) * STREAM_BOUND;
      bound += ((c_bound <<< (TAU1_W - 1)) >>> OUTER_SHIFT) + 1;
    end
    return bound;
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

  // digit rows of taps 0 to count - 1, and the sign-correction row
  function automatic int tap_rows(input int filter, input int count);
    int rows;
    rows = 1;
    for (int k = 0; k < count; k++) rows += csd_weight(tap(filter, k));
    return rows;
  endfunction

  // verilog_format: off
  localparam bit SPLIT       = tree_levels(deriv_rows()) > FIR_LEVELS_MAX ||
                               (THIRD_ORDER && tree_levels(tap_rows(SECOND, C2 + 1)) > FIR_LEVELS_MAX);
  localparam int ADD_STAGES  = (C_W > ADD_W_MAX || (THIRD_ORDER && SECOND_W > ADD_W_MAX)) ? 2 : 1;
  localparam int STAGE_PAIR  = AHEAD + 1;
  localparam int STAGE_DERIV = STAGE_PAIR + int'(SPLIT) + ADD_STAGES;
  // verilog_format: on

  // The cross-term chain (g_in, product, g_out, product) is longer than that
  // of hc, so its first half works on the frame FRAMES_AHEAD ahead of the
  // window center, as far as the newest frame allows. Where a history of p
  // would then fall short, the stream instead takes GO extra samples from
  // each neighbouring frame, each weighted with tau1 of its own frame.
  // verilog_format: off
  localparam bit INNER_SPLIT  = tree_levels(tap_rows(INNER, GIN_TAPS)) > FIR_LEVELS_MAX;
  localparam int INNER_ADD    = (INNER_W > ADD_W_MAX) ? 2 : 1;
  localparam bit OUTER_SPLIT  = tree_levels(tap_rows(OUTER, GOUT_TAPS)) > FIR_LEVELS_MAX;
  localparam int OUTER_ADD    = (OUTER_W > ADD_W_MAX) ? 2 : 1;
  localparam int STAGE_INNER  = AHEAD + int'(INNER_SPLIT) + INNER_ADD;
  localparam int STAGE_STREAM = STAGE_INNER + 2;
  localparam int OUTER_READY  = STAGE_STREAM + int'(OUTER_SPLIT) + OUTER_ADD;
  localparam int LEAD_WANT    = OUTER_READY - STAGE_DERIV;
  localparam int STREAM_AHEAD = (GO + M - 1) / M;
  localparam int WINDOW_LEAD  = (AHEAD * M - GI) / M - STREAM_AHEAD;
  localparam int EXTEND_LEAD  = (AHEAD * M - GI - GO) / M;
  localparam bit EXTEND       = WINDOW_LEAD < LEAD_WANT && EXTEND_LEAD > WINDOW_LEAD;
  localparam int LEAD_LOW     = EXTEND ? 0 : -STREAM_AHEAD;
  localparam int LEAD_HIGH    = EXTEND ? EXTEND_LEAD : WINDOW_LEAD;
  localparam int LEAD         = (LEAD_WANT < LEAD_LOW) ? LEAD_LOW :
                                (LEAD_WANT > LEAD_HIGH) ? LEAD_HIGH : LEAD_WANT;
  localparam int FRAMES_AHEAD = EXTEND ? LEAD : LEAD + STREAM_AHEAD;
  localparam int EDGE         = EXTEND ? GO : 0;
  localparam int NEIGHBOURS   = EXTEND ? STREAM_AHEAD : 0;
  localparam int STREAM_SPAN  = M + 2 * EDGE;
  localparam int OUTER_STAGE  = OUTER_READY - LEAD;
  // verilog_format: on

  // verilog_format: off
  localparam int PRODUCT_IN     = (THIRD_ORDER && OUTER_STAGE > STAGE_DERIV) ? OUTER_STAGE : STAGE_DERIV;
  localparam int STAGE_PRODUCT  = PRODUCT_IN + 1;
  localparam int COARSE_LATENCY = STAGE_PRODUCT + 1;
  localparam int DERIV_DELAY    = PRODUCT_IN - STAGE_DERIV;
  localparam int OUTER_DELAY    = PRODUCT_IN - OUTER_STAGE;
  localparam int STREAM_ROTATE  = STAGE_INNER - 1 - FRAMES_AHEAD - NEIGHBOURS;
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
  // tau1, and tau2 of the second order, by position
  // ==========================================================================
  localparam int TAU_SET_W = THIRD_ORDER ? TAU1_W + TAU2_W : TAU1_W;

  logic [  1:0][        M-1:0][TAU_SET_W-1:0] bank_tau;
  logic [M-1:0][TAU_SET_W-1:0]                tau_q;

  for (genvar b = 0; b < 2; b++) begin : g_bank
    for (genvar m = 0; m < M; m++) begin : g_entry
      if (THIRD_ORDER) begin : g_pair
        assign bank_tau[b][m] = {bank_dp_coef[b][m].tau1, bank_dp_coef[b][m].tau2};
      end else begin : g_single
        assign bank_tau[b][m] = bank_dp_coef[b][m].tau1;
      end
    end
  end

  skw_coef_rotate #(
      .M    (M),
      .WIDTH(TAU_SET_W)
  ) u_tau_rotate (
      .clk_i (clk_i),
      .bank_i(frame_pipe[PRODUCT_IN-1].bank),
      .rot_i (frame_pipe[PRODUCT_IN-1].rot[LM-1:0]),
      .coef_i(bank_tau),
      .coef_q(tau_q)
  );

  // ==========================================================================
  // Cross-term stream
  // ==========================================================================
  // Only the second-order products read the cross term
  // verilator lint_off UNUSEDSIGNAL
  logic [M-1:0][OUTER_W-1:0] outer_q;
  // verilator lint_on UNUSEDSIGNAL

  if (THIRD_ORDER) begin : g_cross
    localparam int VIEW = (AHEAD + 1) * M + HALF;

    logic [VIEW-1:0][   Y_W-1:0]             view;
    logic [     1:0][     M-1:0][TAU1_W-1:0] bank_tau1;
    logic [   M-1:0][TAU1_W-1:0]             stream_rotated_q;

    // the window and the rest of the newest frame
    if (AHEAD * M > HALF) begin : g_view_newest
      assign view = {og_coarse_y_q[M-1:HALF+M-AHEAD*M], window};
    end else begin : g_view_window
      assign view = window;
    end

    for (genvar b = 0; b < 2; b++) begin : g_bank
      for (genvar m = 0; m < M; m++) begin : g_entry
        assign bank_tau1[b][m] = bank_dp_coef[b][m].tau1;
      end
    end

    // tau1 of the newest frame that the stream reaches
    skw_coef_rotate #(
        .M    (M),
        .WIDTH(TAU1_W)
    ) u_stream_rotate (
        .clk_i (clk_i),
        .bank_i(frame_pipe[STREAM_ROTATE].bank),
        .rot_i (frame_pipe[STREAM_ROTATE].rot[LM-1:0]),
        .coef_i(bank_tau1),
        .coef_q(stream_rotated_q)
    );

    // p = round(gi * tau1), entry i at position i - EDGE of the frame
    // FRAMES_AHEAD ahead of the window center
    logic [STREAM_SPAN-1:0][STREAM_W-1:0] stream_q;

    for (genvar i = 0; i < STREAM_SPAN; i++) begin : g_stream
      // verilog_format: off
      localparam int OFFSET = (i - EDGE + NEIGHBOURS * M) / M - NEIGHBOURS;
      localparam int SOURCE = i - EDGE - OFFSET * M;
      localparam int DELAY  = NEIGHBOURS - OFFSET;
      localparam int NEWEST = HALF + FRAMES_AHEAD * M + i - EDGE + GI;
      // verilog_format: on

      logic [GIN_TAPS-1:0][Y_W-1:0] inner_terms;
      logic [ INNER_W-1:0]          inner_q;
      logic [  TAU1_W-1:0]          stream_tau1;
      logic [STREAM_W-1:0]          stream_sum_q;
      logic [STREAM_W-1:0]          stream_carry_q;
      logic                         stream_round_q;

      // g_in takes the samples as rows of its own tree, with no pre-add
      // stage, to keep the serial chain short
      for (genvar k = 0; k < GIN_TAPS; k++) begin : g_term
        assign inner_terms[k] = view[NEWEST-k];
      end

      skw_fir_sum #(
          .TERMS     (GIN_TAPS),
          .TERM_W    (Y_W),
          .OUT_W     (INNER_W),
          .COEF      (INNER_COEFS[GIN_TAPS-1:0]),
          .SPLIT     (INNER_SPLIT),
          .ADD_STAGES(INNER_ADD)
      ) u_inner (
          .clk_i  (clk_i),
          .terms_i(inner_terms),
          .total_q(inner_q)
      );

      // tau1 of the sample's own frame
      if (DELAY == 0) begin : g_tau1_now
        assign stream_tau1 = stream_rotated_q[SOURCE];
      end else begin : g_tau1_delay
        logic [DELAY-1:0][TAU1_W-1:0] tau1_pipe_q;

        always_ff @(posedge clk_i) begin
          tau1_pipe_q[0] <= stream_rotated_q[SOURCE];
          for (int d = 1; d < DELAY; d++) tau1_pipe_q[d] <= tau1_pipe_q[d-1];
        end

        assign stream_tau1 = tau1_pipe_q[DELAY-1];
      end

      skw_csa_mult #(
          .A_W     (INNER_W),
          .B_W     (TAU1_W),
          .B_SIGNED(1'b1),
          .SHIFT   (INNER_SHIFT),
          .OUT_W   (STREAM_W)
      ) u_stream (
          .clk_i  (clk_i),
          .a_i    (inner_q),
          .b_i    (stream_tau1),
          .sum_q  (stream_sum_q),
          .carry_q(stream_carry_q),
          .round_q(stream_round_q)
      );

      always_ff @(posedge clk_i) begin
        stream_q[i] <= stream_sum_q + stream_carry_q + STREAM_W'(stream_round_q);
      end
    end

    // p around the frame LEAD ahead of the window center
    logic [M+2*GO-1:0][STREAM_W-1:0] stream_line;

    if (EXTEND) begin : g_extended
      assign stream_line = stream_q;
    end else begin : g_history
      skw_sample_window #(
          .M    (M),
          .WIDTH(STREAM_W),
          .HALF (GO)
      ) u_stream_window (
          .clk_i   (clk_i),
          .sample_i(stream_q),
          .window_o(stream_line)
      );
    end

    // g_out on the stream, delayed to the product stage
    for (genvar p = 0; p < M; p++) begin : g_outer
      logic [GOUT_TAPS-1:0][STREAM_W-1:0] outer_terms;
      logic [  OUTER_W-1:0]               outer_ready_q;

      for (genvar k = 0; k < GOUT_TAPS; k++) begin : g_term
        assign outer_terms[k] = stream_line[p+2*GO-k];
      end

      skw_fir_sum #(
          .TERMS     (GOUT_TAPS),
          .TERM_W    (STREAM_W),
          .OUT_W     (OUTER_W),
          .COEF      (OUTER_COEFS[GOUT_TAPS-1:0]),
          .SPLIT     (OUTER_SPLIT),
          .ADD_STAGES(OUTER_ADD)
      ) u_outer (
          .clk_i  (clk_i),
          .terms_i(outer_terms),
          .total_q(outer_ready_q)
      );

      if (OUTER_DELAY == 0) begin : g_outer_now
        assign outer_q[p] = outer_ready_q;
      end else begin : g_outer_delay
        logic [OUTER_DELAY-1:0][OUTER_W-1:0] outer_pipe_q;

        always_ff @(posedge clk_i) begin
          outer_pipe_q[0] <= outer_ready_q;
          for (int d = 1; d < OUTER_DELAY; d++) outer_pipe_q[d] <= outer_pipe_q[d-1];
        end

        assign outer_q[p] = outer_pipe_q[OUTER_DELAY-1];
      end
    end
  end else begin : g_no_cross
    assign outer_q = '0;
  end

  // ==========================================================================
  // Per-position correction
  // ==========================================================================
  for (genvar p = 0; p < M; p++) begin : g_position
    logic [HALF-1:0][PAIR_W-1:0] pair_q;
    logic [ C_W-1:0]             deriv_q;
    logic [ C_W-1:0]             deriv_late;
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
    skw_fir_sum #(
        .TERMS     (HALF),
        .TERM_W    (PAIR_W),
        .OUT_W     (C_W),
        .COEF      (pair_coefs()),
        .SPLIT     (SPLIT),
        .ADD_STAGES(ADD_STAGES)
    ) u_deriv (
        .clk_i  (clk_i),
        .terms_i(pair_q),
        .total_q(deriv_q)
    );

    // wait for the cross term
    if (DERIV_DELAY == 0) begin : g_deriv_now
      assign deriv_late = deriv_q;
    end else begin : g_deriv_delay
      logic [DERIV_DELAY-1:0][C_W-1:0] deriv_pipe_q;

      always_ff @(posedge clk_i) begin
        deriv_pipe_q[0] <= deriv_q;
        for (int d = 1; d < DERIV_DELAY; d++) deriv_pipe_q[d] <= deriv_pipe_q[d-1];
      end

      assign deriv_late = deriv_pipe_q[DERIV_DELAY-1];
    end

    // product with tau1
    skw_csa_mult #(
        .A_W     (C_W),
        .B_W     (TAU1_W),
        .B_SIGNED(1'b1),
        .SHIFT   (CORR_SHIFT),
        .OUT_W   (YC_W)
    ) u_product (
        .clk_i  (clk_i),
        .a_i    (deriv_late),
        .b_i    (tau_q[p][TAU_SET_W-1:TAU_SET_W-TAU1_W]),
        .sum_q  (product_sum_q),
        .carry_q(product_carry_q),
        .round_q(product_round_q)
    );

    if (THIRD_ORDER) begin : g_second_order
      logic [        C2:0][PAIR_W-1:0] second_pair_q;
      logic [SECOND_W-1:0]             second_q;
      logic [SECOND_W-1:0]             second_late;
      logic [    YC_W-1:0]             second_sum_q;
      logic [    YC_W-1:0]             second_carry_q;
      logic                            second_round_q;
      logic [    YC_W-1:0]             outer_sum_q;
      logic [    YC_W-1:0]             outer_carry_q;
      logic                            outer_round_q;

      // symmetric pre-add and center tap
      for (genvar k = 0; k < C2; k++) begin : g_second_pair
        always_ff @(posedge clk_i) begin
          second_pair_q[k] <= PAIR_W'($signed(window[HALF+p+C2-k])) +
              PAIR_W'($signed(window[HALF+p-C2+k]));
        end
      end

      always_ff @(posedge clk_i) begin
        second_pair_q[C2] <= PAIR_W'($signed(window[HALF+p]));
      end

      // second derivative
      skw_fir_sum #(
          .TERMS     (C2 + 1),
          .TERM_W    (PAIR_W),
          .OUT_W     (SECOND_W),
          .COEF      (SECOND_COEFS[C2:0]),
          .SPLIT     (SPLIT),
          .ADD_STAGES(ADD_STAGES)
      ) u_second (
          .clk_i  (clk_i),
          .terms_i(second_pair_q),
          .total_q(second_q)
      );

      if (DERIV_DELAY == 0) begin : g_second_now
        assign second_late = second_q;
      end else begin : g_second_delay
        logic [DERIV_DELAY-1:0][SECOND_W-1:0] second_pipe_q;

        always_ff @(posedge clk_i) begin
          second_pipe_q[0] <= second_q;
          for (int d = 1; d < DERIV_DELAY; d++) second_pipe_q[d] <= second_pipe_q[d-1];
        end

        assign second_late = second_pipe_q[DERIV_DELAY-1];
      end

      // products with tau2 and, for the cross term, tau1
      skw_csa_mult #(
          .A_W     (SECOND_W),
          .B_W     (TAU2_W),
          .B_SIGNED(1'b0),
          .SHIFT   (SECOND_SHIFT),
          .OUT_W   (YC_W)
      ) u_second_product (
          .clk_i  (clk_i),
          .a_i    (second_late),
          .b_i    (tau_q[p][TAU2_W-1:0]),
          .sum_q  (second_sum_q),
          .carry_q(second_carry_q),
          .round_q(second_round_q)
      );

      skw_csa_mult #(
          .A_W     (OUTER_W),
          .B_W     (TAU1_W),
          .B_SIGNED(1'b1),
          .SHIFT   (OUTER_SHIFT),
          .OUT_W   (YC_W)
      ) u_outer_product (
          .clk_i  (clk_i),
          .a_i    (outer_q[p]),
          .b_i    (tau_q[p][TAU_SET_W-1:TAU_SET_W-TAU1_W]),
          .sum_q  (outer_sum_q),
          .carry_q(outer_carry_q),
          .round_q(outer_round_q)
      );

      // y minus the hc and hc2 products plus the cross product. The sample
      // enters with its sign bit inverted and each subtracted carry-save pair
      // as its complement, which the constant row takes back together with
      // the rounding carries.
      logic [     7:0][YC_W-1:0] rows;
      logic [     2:0]           round_base;
      logic [YC_W-1:0]           tree_sum;
      logic [YC_W-1:0]           tree_carry;

      assign round_base = 3'd4 - 3'(product_round_q) - 3'(second_round_q) + 3'(outer_round_q);

      assign rows[0] = YC_W'({
        ~y_pipe_q[STAGE_PRODUCT][p][Y_W-1], y_pipe_q[STAGE_PRODUCT][p][Y_W-2:0]
      });
      assign rows[1] = ~product_sum_q;
      assign rows[2] = ~product_carry_q;
      assign rows[3] = ~second_sum_q;
      assign rows[4] = ~second_carry_q;
      assign rows[5] = outer_sum_q;
      assign rows[6] = outer_carry_q;
      assign rows[7] = -(YC_W'(1) << (Y_W - 1)) | YC_W'(round_base);

      skw_csa_tree #(
          .ROWS (8),
          .WIDTH(YC_W)
      ) u_combine (
          .rows_i (rows),
          .sum_o  (tree_sum),
          .carry_o(tree_carry)
      );

      always_ff @(posedge clk_i) begin
        coarse_fine_yc_q[p] <= tree_sum + tree_carry;
      end
    end else begin : g_first_order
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
  end

endmodule
