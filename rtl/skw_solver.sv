// ============================================================================
// skw_solver.sv : skew differences, residue and circulant update
// ============================================================================
module skw_solver
  import skw_pkg::*;
#(
    parameter  int M       = 16,
    parameter  int N       = 12,
    localparam int CORR_W  = 2 * N + 18,
    localparam int DERIV_W = 2 * N + 26
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     corr_solver_valid_q,
    input  logic        [      M-1:0][   CORR_W-1:0] corr_solver_sum_q,
    input  logic        [DERIV_W-1:0]                corr_solver_deriv_q,
    // The solver reads only the skew step fields of the window settings
    // verilator lint_off UNUSEDSIGNAL
    input  skw_window_t                              sched_loop_window_q,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        [ GEAR_W-1:0]                sup_solver_gear,
    input  logic                                     sup_solver_ready,
    output logic                                     solver_sup_done_q,
    output logic                                     solver_sup_deriv_pos_q,
    output logic        [  EXP_W-1:0]                solver_sup_deriv_exp_q,
    output logic        [  RES_W-1:0]                solver_sup_residue_q,
    output logic                                     solver_sup_dir_pos_q,
    output logic        [  GAP_W-1:0]                solver_sup_gap_q,
    output logic                                     solver_sup_near_q,
    output logic        [      M-1:0][TAU_UPD_W-1:0] solver_store_update_q
);

  // ==========================================================================
  // Formats
  // ==========================================================================
  // verilog_format: off
  localparam int LM          = $clog2(M);
  localparam int HALF        = M / 2;
  localparam int TERMS       = HALF + 1;
  localparam int TERM_W      = $clog2(TERMS);
  localparam int INDEX_W     = LM;
  localparam int DIFF_W      = CORR_W + 1;
  localparam int DIFF_LO_W   = CORR_W / 2;
  localparam int DIFF_HI_W   = DIFF_W - DIFF_LO_W;
  localparam int PRE_SHIFT   = TAU_FRAC - upinv_shift(M);
  localparam int WIDE_W      = DIFF_W + PRE_SHIFT;
  localparam int STEP_W      = 4;
  localparam int AMOUNT_W    = $clog2(DERIV_W + (1 << STEP_W));
  localparam int RHO_W       = RES_W;
  localparam int PAIR_W      = E_W + 1;
  localparam int PAIR_LO_W   = E_W / 2;
  localparam int U_W         = 2 * LM + 1;
  localparam int V_W         = PAIR_W + U_W + TERM_W + 1;
  localparam int DIR_LO_W    = DIR_W / 2;
  localparam int DSUM_W      = DIR_W + DIR_W + LM + 1;
  localparam int PREP_STAGES = 2;
  localparam int NEAR_SHIFT  = 2;
  localparam int DERIV_POS_W = $clog2(DERIV_W - 1);

  localparam logic [RES_W-1:0] RES_MAX = '1;
  // verilog_format: on

  if (DERIV_W > (1 << EXP_W)) begin : g_exponent_error
    $fatal(1, "skw_solver: EXP_W %0d cannot hold clog2 of a %0d-bit sum", EXP_W, DERIV_W);
  end

  // saturation inputs within WIDE_W
  if (V_W > WIDE_W || RHO_W > WIDE_W) begin : g_saturate_error
    $fatal(1, "skw_solver: V_W %0d or RHO_W %0d exceeds WIDE_W %0d", V_W, RHO_W, WIDE_W);
  end

  // ==========================================================================
  // Scaling and saturation
  // ==========================================================================
  // sh0 and sh can be negative. Shifting e * 2^PRE_SHIFT right by k or
  // k + step gives both as right shifts.
  function automatic logic signed [WIDE_W-1:0] scale(input logic [DIFF_W-1:0] diff,
                                                     input logic [AMOUNT_W-1:0] amount);
    logic signed [WIDE_W-1:0] wide;
    wide = {diff, PRE_SHIFT'(0)};
    return wide >>> amount;
  endfunction

  // saturation to width bits, sign-extended
  function automatic logic signed [WIDE_W-1:0] saturate(input logic signed [WIDE_W-1:0] value,
                                                        input int width);
    logic signed [WIDE_W-1:0] high;
    logic signed [WIDE_W-1:0] limit;
    logic signed [WIDE_W-1:0] result;
    high  = value >>> (width - 1);
    limit = (WIDE_W'(1) <<< (width - 1)) - WIDE_W'(1);
    if ((high == '0) || (high == '1)) begin
      result = value;
    end else begin
      result = value[WIDE_W-1] ? ~limit : limit;
    end
    return result;
  endfunction

  // ==========================================================================
  // Window start
  // ==========================================================================
  logic                   start;
  logic [PREP_STAGES-1:0] prep_q;
  logic                   prep_done;
  logic                   busy_q;
  logic                   prod_finished_q;
  logic                   rho_finished_q;
  logic                   gap_finished_q;

  assign start     = corr_solver_valid_q;
  assign prep_done = prep_q[PREP_STAGES-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prep_q <= '0;
    end else begin
      prep_q <= {prep_q[PREP_STAGES-2:0], start};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q            <= 1'b0;
      solver_sup_done_q <= 1'b0;
    end else if (start) begin
      busy_q            <= 1'b1;
      solver_sup_done_q <= 1'b0;
    end else if (busy_q && prod_finished_q && rho_finished_q && gap_finished_q) begin
      busy_q            <= 1'b0;
      solver_sup_done_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Derivative exponent and shift amounts
  // ==========================================================================
  // clog2(S) is the leading one plus one when a lower bit is set, so S needs
  // no decrement.
  logic                   deriv_pos;
  logic [DERIV_POS_W-1:0] deriv_floor;
  logic                   deriv_lower;
  logic [     STEP_W-1:0] skew_shift;
  logic [     STEP_W-1:0] skew_shift_max;
  logic [       STEP_W:0] step_sum;
  logic [     STEP_W-1:0] step;

  assign deriv_pos = !corr_solver_deriv_q[DERIV_W-1] && (corr_solver_deriv_q != '0);

  skw_leading_one #(
      .WIDTH(DERIV_W - 1)
  ) u_deriv_log (
      .value_i   (corr_solver_deriv_q[DERIV_W-2:0]),
      .position_o(deriv_floor),
      .lower_o   (deriv_lower)
  );

  // min(SKEW_SHIFT + gear, SKEW_SHIFT_MAX)
  assign skew_shift = sched_loop_window_q.loop.skew_shift;
  assign skew_shift_max = sched_loop_window_q.loop.skew_shift_max;
  assign step_sum = (STEP_W + 1)'(skew_shift) + (STEP_W + 1)'(sup_solver_gear);
  assign step = (step_sum > (STEP_W + 1)'(skew_shift_max)) ? skew_shift_max : step_sum[STEP_W-1:0];

  logic [   EXP_W-1:0] floor_q;
  logic                lower_q;
  logic [  STEP_W-1:0] step_q;
  logic [AMOUNT_W-1:0] rho_amount_q;
  logic [AMOUNT_W-1:0] e_amount_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      solver_sup_deriv_pos_q <= 1'b0;
    end else if (start) begin
      solver_sup_deriv_pos_q <= deriv_pos;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      floor_q <= deriv_pos ? EXP_W'(deriv_floor) : '0;
      lower_q <= deriv_pos && deriv_lower;
      step_q  <= step;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      solver_sup_deriv_exp_q <= '0;
    end else if (prep_q[0]) begin
      solver_sup_deriv_exp_q <= floor_q + EXP_W'(lower_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (prep_done) begin
      rho_amount_q <= AMOUNT_W'(solver_sup_deriv_exp_q);
      e_amount_q   <= AMOUNT_W'(solver_sup_deriv_exp_q) + AMOUNT_W'(step_q);
    end
  end

  // ==========================================================================
  // Differences, split subtraction
  // ==========================================================================
  logic [M-1:0][DIFF_LO_W-1:0] diff_lo_q;
  logic [M-1:0]                diff_carry_q;
  logic [M-1:0][   DIFF_W-1:0] diff_q;

  for (genvar m = 0; m < M; m++) begin : g_diff
    localparam int PREV = (m + M - 1) % M;

    logic [   DIFF_W-1:0] minuend;
    logic [   DIFF_W-1:0] subtrahend;
    logic [  DIFF_LO_W:0] low_sum;
    logic [DIFF_HI_W-1:0] high_sum;

    assign minuend = DIFF_W'($signed(corr_solver_sum_q[m]));
    assign subtrahend = ~DIFF_W'($signed(corr_solver_sum_q[PREV]));
    assign low_sum = (DIFF_LO_W + 1)'(minuend[DIFF_LO_W-1:0]) +
        (DIFF_LO_W + 1)'(subtrahend[DIFF_LO_W-1:0]) + (DIFF_LO_W + 1)'(1);
    assign high_sum = minuend[DIFF_W-1:DIFF_LO_W] + subtrahend[DIFF_W-1:DIFF_LO_W] +
        DIFF_HI_W'(diff_carry_q[m]);

    // The sums hold until the next window, so the upper half reads them again.
    always_ff @(posedge clk_i) begin
      if (start) begin
        diff_lo_q[m]    <= low_sum[DIFF_LO_W-1:0];
        diff_carry_q[m] <= low_sum[DIFF_LO_W];
      end
    end

    always_ff @(posedge clk_i) begin
      if (prep_q[0]) begin
        diff_q[m] <= {high_sum, diff_lo_q[m]};
      end
    end
  end

  // ==========================================================================
  // Circulant product sequence
  // ==========================================================================
  // Entry m pairs E(m+d) with E(m-d) for d = 0 to M/2. Distances 0 and M/2
  // name one entry twice and take it once.
  logic [  TERMS-1:0][U_W-1:0] upinv;
  logic                        prod_run_q;
  logic [INDEX_W-1:0]          prod_m_q;
  logic [INDEX_W-1:0]          prod_d_q;
  logic                        prod_last_d;

  for (genvar d = 0; d < TERMS; d++) begin : g_upinv
    assign upinv[d] = U_W'(upinv_entry(M, d));
  end

  assign prod_last_d = (prod_d_q == INDEX_W'(HALF));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_run_q <= 1'b0;
      prod_m_q   <= '0;
      prod_d_q   <= '0;
    end else if (start) begin
      prod_run_q <= 1'b0;
    end else if (prep_done) begin
      prod_run_q <= 1'b1;
      prod_m_q   <= '0;
      prod_d_q   <= '0;
    end else if (prod_run_q) begin
      if (prod_last_d) begin
        prod_run_q <= (prod_m_q != INDEX_W'(M - 1));
        prod_m_q   <= prod_m_q + INDEX_W'(1);
        prod_d_q   <= '0;
      end else begin
        prod_d_q <= prod_d_q + INDEX_W'(1);
      end
    end
  end

  // operand read
  logic                      read_valid_q;
  logic                      read_first_q;
  logic                      read_last_q;
  logic                      read_single_q;
  logic        [INDEX_W-1:0] read_index_q;
  logic signed [    U_W-1:0] read_upinv_q;
  logic        [ DIFF_W-1:0] read_diff_a_q;
  logic        [ DIFF_W-1:0] read_diff_b_q;
  logic        [INDEX_W-1:0] index_a;
  logic        [INDEX_W-1:0] index_b;

  assign index_a = prod_m_q + prod_d_q;
  assign index_b = prod_m_q - prod_d_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= prod_run_q && !start;
    end
  end

  always_ff @(posedge clk_i) begin
    if (prod_run_q) begin
      read_first_q  <= (prod_d_q == '0);
      read_last_q   <= prod_last_d;
      read_single_q <= (prod_d_q == '0) || prod_last_d;
      read_index_q  <= prod_m_q;
      read_upinv_q  <= upinv[prod_d_q];
      read_diff_a_q <= diff_q[index_a];
      read_diff_b_q <= diff_q[index_b];
    end
  end

  // scale and saturate
  logic                      scale_valid_q;
  logic                      scale_first_q;
  logic                      scale_last_q;
  logic                      scale_single_q;
  logic        [INDEX_W-1:0] scale_index_q;
  logic signed [    U_W-1:0] scale_upinv_q;
  logic        [    E_W-1:0] scale_a_q;
  logic        [    E_W-1:0] scale_b_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scale_valid_q <= 1'b0;
    end else begin
      scale_valid_q <= read_valid_q && !start;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_valid_q) begin
      scale_first_q  <= read_first_q;
      scale_last_q   <= read_last_q;
      scale_single_q <= read_single_q;
      scale_index_q  <= read_index_q;
      scale_upinv_q  <= read_upinv_q;
      scale_a_q      <= E_W'(saturate(scale(read_diff_a_q, e_amount_q), E_W));
      scale_b_q      <= E_W'(saturate(scale(read_diff_b_q, e_amount_q), E_W));
    end
  end

  // pair sum
  logic                      pair_valid_q;
  logic                      pair_first_q;
  logic                      pair_last_q;
  logic        [INDEX_W-1:0] pair_index_q;
  logic signed [    U_W-1:0] pair_upinv_q;
  logic        [ PAIR_W-1:0] pair_q;
  logic signed [ PAIR_W-1:0] pair_a;
  logic signed [ PAIR_W-1:0] pair_b;

  assign pair_a = PAIR_W'($signed(scale_a_q));
  assign pair_b = scale_single_q ? '0 : PAIR_W'($signed(scale_b_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_valid_q <= 1'b0;
    end else begin
      pair_valid_q <= scale_valid_q && !start;
    end
  end

  always_ff @(posedge clk_i) begin
    if (scale_valid_q) begin
      pair_first_q <= scale_first_q;
      pair_last_q  <= scale_last_q;
      pair_index_q <= scale_index_q;
      pair_upinv_q <= scale_upinv_q;
      pair_q       <= pair_a + pair_b;
    end
  end

  // U product over the distances
  logic               full_valid_q;
  logic [INDEX_W-1:0] full_index_q;
  logic [    V_W-1:0] full_q;

  skw_split_mac #(
      .A_W   (U_W),
      .B_W   (PAIR_W),
      .B_LO_W(PAIR_LO_W),
      .TERMS (TERMS),
      .TAG_W (INDEX_W)
  ) u_prod_mac (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(start),
      .valid_i(pair_valid_q),
      .first_i(pair_first_q),
      .last_i (pair_last_q),
      .tag_i  (pair_index_q),
      .a_i    (pair_upinv_q),
      .b_i    (pair_q),
      .done_q (full_valid_q),
      .tag_q  (full_index_q),
      .sum_q  (full_q)
  );

  // saturated update entry
  logic [TAU_UPD_W-1:0] update_entry;

  assign update_entry = TAU_UPD_W'(saturate(WIDE_W'($signed(full_q)), TAU_UPD_W));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_finished_q <= 1'b0;
    end else if (start) begin
      prod_finished_q <= 1'b0;
    end else if (full_valid_q) begin
      prod_finished_q <= (full_index_q == INDEX_W'(M - 1));
    end
  end

  // Every entry is rewritten before done rises and the vector is used only
  // under done, so these flops carry no reset.
  always_ff @(posedge clk_i) begin
    if (full_valid_q && !start) begin
      solver_store_update_q[full_index_q] <= update_entry;
    end
  end

  // ==========================================================================
  // Residue vector, residue and direction product
  // ==========================================================================
  logic               rho_run_q;
  logic [INDEX_W-1:0] rho_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rho_run_q   <= 1'b0;
      rho_index_q <= '0;
    end else if (start) begin
      rho_run_q <= 1'b0;
    end else if (prep_done) begin
      rho_run_q   <= 1'b1;
      rho_index_q <= '0;
    end else if (rho_run_q) begin
      rho_run_q   <= (rho_index_q != INDEX_W'(M - 1));
      rho_index_q <= rho_index_q + INDEX_W'(1);
    end
  end

  // entry read
  logic               rho_read_valid_q;
  logic               rho_read_first_q;
  logic               rho_read_last_q;
  logic [INDEX_W-1:0] rho_read_index_q;
  logic [ DIFF_W-1:0] rho_read_diff_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rho_read_valid_q <= 1'b0;
    end else begin
      rho_read_valid_q <= rho_run_q && !start;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rho_run_q) begin
      rho_read_first_q <= (rho_index_q == '0);
      rho_read_last_q  <= (rho_index_q == INDEX_W'(M - 1));
      rho_read_index_q <= rho_index_q;
      rho_read_diff_q  <= diff_q[rho_index_q];
    end
  end

  // rho = sat(e >>> sh0, 32)
  logic               rho_valid_q;
  logic               rho_first_q;
  logic               rho_last_q;
  logic [INDEX_W-1:0] rho_entry_index_q;
  logic [  RHO_W-1:0] rho_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rho_valid_q <= 1'b0;
    end else begin
      rho_valid_q <= rho_read_valid_q && !start;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rho_read_valid_q) begin
      rho_first_q       <= rho_read_first_q;
      rho_last_q        <= rho_read_last_q;
      rho_entry_index_q <= rho_read_index_q;
      rho_q             <= RHO_W'(saturate(scale(rho_read_diff_q, rho_amount_q), RHO_W));
    end
  end

  // magnitude and direction operands
  logic [    M-1:0][DIR_W-1:0] rho_current_q;
  logic [    M-1:0][DIR_W-1:0] rho_reference_q;
  logic                        mag_valid_q;
  logic                        mag_first_q;
  logic                        mag_last_q;
  logic [RHO_W-1:0]            mag_q;
  logic [DIR_W-1:0]            mag_rho_q;
  logic [DIR_W-1:0]            mag_reference_q;
  logic [RHO_W-1:0]            rho_negated;
  logic [DIR_W-1:0]            rho_entry;

  assign rho_negated = RHO_W'(0) - rho_q;
  assign rho_entry   = DIR_W'(saturate(WIDE_W'($signed(rho_q)), DIR_W));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mag_valid_q <= 1'b0;
    end else begin
      mag_valid_q <= rho_valid_q && !start;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rho_valid_q) begin
      mag_first_q     <= rho_first_q;
      mag_last_q      <= rho_last_q;
      mag_q           <= rho_q[RHO_W-1] ? rho_negated : rho_q;
      mag_rho_q       <= rho_entry;
      mag_reference_q <= rho_reference_q[rho_entry_index_q];
    end
  end

  always_ff @(posedge clk_i) begin
    if (rho_valid_q) begin
      rho_current_q[rho_entry_index_q] <= rho_entry;
    end
  end

  // vector of the last ready window as reference
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rho_reference_q <= '0;
    end else if (sup_solver_ready) begin
      rho_reference_q <= rho_current_q;
    end
  end

  // residue sum, saturated
  logic [RHO_W-1:0] residue_base;
  logic [  RHO_W:0] residue_sum;

  assign residue_base = mag_first_q ? '0 : solver_sup_residue_q;
  assign residue_sum  = {1'b0, residue_base} + {1'b0, mag_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      solver_sup_residue_q <= '0;
    end else if (mag_valid_q && !start) begin
      solver_sup_residue_q <= residue_sum[RHO_W] ? RES_MAX : residue_sum[RHO_W-1:0];
    end
  end

  // direction product
  logic              dir_done_q;
  logic [DSUM_W-1:0] dir_sum_q;

  skw_split_mac #(
      .A_W   (DIR_W),
      .B_W   (DIR_W),
      .B_LO_W(DIR_LO_W),
      .TERMS (M),
      .TAG_W (1)
  ) u_dir_mac (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(start),
      .valid_i(mag_valid_q),
      .first_i(mag_first_q),
      .last_i (mag_last_q),
      .tag_i  (1'b0),
      .a_i    (mag_rho_q),
      .b_i    (mag_reference_q),
      .done_q (dir_done_q),
      // The direction sum carries no entry index, so its tag stays open
      // verilator lint_off PINCONNECTEMPTY
      .tag_q  (),
      // verilator lint_on PINCONNECTEMPTY
      .sum_q  (dir_sum_q)
  );

  // Distance to the reference and size over the saturated entries, with
  // the difference, its magnitude and the sums in separate stages.
  logic                    gap_valid_q;
  logic                    gap_first_q;
  logic                    gap_last_q;
  logic signed [  DIR_W:0] gap_diff_q;
  logic signed [  DIR_W:0] gap_own_q;
  logic                    abs_valid_q;
  logic                    abs_first_q;
  logic                    abs_last_q;
  logic        [  DIR_W:0] abs_diff_q;
  logic        [  DIR_W:0] abs_own_q;
  logic        [GAP_W-1:0] gap_sum_q;
  logic        [GAP_W-1:0] size_sum_q;
  logic                    gap_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_valid_q <= 1'b0;
      abs_valid_q <= 1'b0;
      gap_done_q  <= 1'b0;
    end else begin
      gap_valid_q <= mag_valid_q && !start;
      abs_valid_q <= gap_valid_q && !start;
      gap_done_q  <= abs_valid_q && abs_last_q && !start;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mag_valid_q) begin
      gap_first_q <= mag_first_q;
      gap_last_q <= mag_last_q;
      gap_diff_q <= $signed(
          {mag_rho_q[DIR_W-1], mag_rho_q}
      ) - $signed(
          {mag_reference_q[DIR_W-1], mag_reference_q}
      );
      gap_own_q <= $signed({mag_rho_q[DIR_W-1], mag_rho_q});
    end
  end

  always_ff @(posedge clk_i) begin
    if (gap_valid_q) begin
      abs_first_q <= gap_first_q;
      abs_last_q  <= gap_last_q;
      abs_diff_q  <= gap_diff_q[DIR_W] ? (DIR_W + 1)'(0) - gap_diff_q : gap_diff_q;
      abs_own_q   <= gap_own_q[DIR_W] ? (DIR_W + 1)'(0) - gap_own_q : gap_own_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (abs_valid_q) begin
      gap_sum_q  <= (abs_first_q ? '0 : gap_sum_q) + GAP_W'(abs_diff_q);
      size_sum_q <= (abs_first_q ? '0 : size_sum_q) + GAP_W'(abs_own_q);
    end
  end

  // G and G <= Z >> 2
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      solver_sup_gap_q  <= '0;
      solver_sup_near_q <= 1'b0;
      gap_finished_q    <= 1'b0;
    end else if (start) begin
      gap_finished_q <= 1'b0;
    end else if (gap_done_q) begin
      solver_sup_gap_q  <= gap_sum_q;
      solver_sup_near_q <= gap_sum_q <= (size_sum_q >> NEAR_SHIFT);
      gap_finished_q    <= 1'b1;
    end
  end

  // D > 0
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      solver_sup_dir_pos_q <= 1'b0;
      rho_finished_q       <= 1'b0;
    end else if (start) begin
      rho_finished_q <= 1'b0;
    end else if (dir_done_q) begin
      solver_sup_dir_pos_q <= !dir_sum_q[DSUM_W-1] && (dir_sum_q != '0);
      rho_finished_q       <= 1'b1;
    end
  end

endmodule
