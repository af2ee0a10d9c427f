// ============================================================================
// skw_og_loop.sv : serial offset and gain updates over the gap
// ============================================================================
module skw_og_loop
  import skw_pkg::*;
#(
    parameter int M      = 16,
    parameter int MAG_W  = 12,
    parameter int SUM1_W = MAG_W + 1 + LOG2_L_MAX,
    parameter int SUM2_W = 2 * MAG_W + LOG2_L_MAX
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic        [            4:0]                 sched_loop_log2_l,
    input  logic        [            3:0]                 sched_loop_ofs_shift,
    input  logic        [            3:0]                 sched_loop_gain_shift,
    input  logic        [     GEAR_W-1:0]                 sup_loop_gear,
    input  logic                                          sup_loop_compared,
    input  logic                                          stats_loop_valid_q,
    input  logic        [          M-1:0][    SUM1_W-1:0] stats_loop_sum1_q,
    input  logic        [          M-1:0][    SUM2_W-1:0] stats_loop_sum2_q,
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
  // Formats
  // ==========================================================================
  // A sample sum over 2^LL frames stays below 2^(LL + MAG_W), so A is below
  // 2^(MAG_W + 21 - LM) at every legal L and OFS_SHIFT with gear 0. B never
  // exceeds 2^30, because no square sum of a tag exceeds the power-of-two
  // ceiling of their total, and neither does the total of B. A larger gear
  // only shrinks A and B. Adds wider than LOW_W + 1 bits are split at LOW_W
  // with a registered carry, low enough for a norm's add after its complement.
  // verilog_format: off
  localparam int LM          = $clog2(M);
  localparam int LOW_W       = 20;
  localparam int SHIFT1_W    = 6;
  localparam int FIELD_MAX   = 15;
  localparam int GEAR_MAX    = 2 ** GEAR_W - 1;
  localparam int GAIN_STEP_W = $clog2(FIELD_MAX + GEAR_MAX + 1);
  localparam int PRESHIFT1   = OFS_STORE_FRAC - LOG2_L_MIN - 1 - LM;
  localparam int A_W         = MAG_W + 22 - LM;
  localparam int A_SUM_W     = A_W + LM;
  localparam int A_HIGH_W    = A_SUM_W - LOW_W;
  localparam int DO_W        = A_SUM_W + 1;
  localparam int DO_HIGH_W   = DO_W - LOW_W;
  localparam int NO_W        = DO_W + LM;
  localparam int NO_HIGH_W   = NO_W - LOW_W;
  localparam int POWER_W     = SUM2_W + LM;
  localparam int HIGH_W      = POWER_W - LOW_W;
  localparam int LOG_W       = $clog2(POWER_W + 1);
  localparam int BASE_W      = 6;
  localparam int SCALE_SH_W  = $clog2(POWER_W + FIELD_MAX + GEAR_MAX + 1);
  localparam int PRESHIFT2   = GAIN_STORE_FRAC - 1;
  localparam int B_W         = GAIN_STORE_FRAC - 1;
  localparam int DG_HIGH_W   = B_W + 1;
  localparam int DG_W        = DG_HIGH_W + LM;
  localparam int NG_W        = DG_W + LM;
  localparam int NG_HIGH_W   = NG_W - LOW_W;
  localparam int PASS_TAIL   = 4;
  localparam int STEP_W      = $clog2(M + PASS_TAIL);
  localparam int POWER_POS_W = $clog2(POWER_W);
  localparam int INDEX_W     = (LM > 0) ? LM : 1;
  localparam int MATCH_W     = LM + 2;
  // verilog_format: on

  // Neither norm reaches 2^32 after the shift at any configuration, so their
  // limit never acts and is left out.
  if (NO_W - EXTRA_FRAC > NORM_W || NG_W - EXTRA_FRAC > NORM_W) begin : g_norm_error
    $fatal(1, "update norm exceeds %0d bits", NORM_W);
  end

  if (SUM1_W != MAG_W + 1 + LOG2_L_MAX || PRESHIFT1 < 1 || A_HIGH_W < 1) begin : g_sum_error
    $fatal(1, "sample sum format does not match the offset shift");
  end

  if (DO_HIGH_W > 32 || NO_HIGH_W > 32 || NG_HIGH_W > 32 || HIGH_W > 32 || HIGH_W < 1 ||
      NG_HIGH_W < 1 || DG_HIGH_W > 32) begin : g_add_error
    $fatal(1, "loop add wider than 32 bits");
  end

  if (LOG2_L_MAX + FIELD_MAX + GEAR_MAX - LOG2_L_MIN - 1 >= 2 ** SHIFT1_W) begin : g_shift_error
    $fatal(1, "offset shift exceeds %0d bits", SHIFT1_W);
  end

  if (LOG_W + 1 > POWER_EXP_W) begin : g_power_error
    $fatal(1, "power exponent exceeds %0d bits", POWER_EXP_W);
  end

  // ==========================================================================
  // Passes over the tags
  // ==========================================================================
  // Each pass reads the M tags one per clock and then waits PASS_TAIL clocks
  // for the read and the four arithmetic stages to drain. The sums pass forms
  // the totals of A and of the squares, the scale pass the total of B and the
  // update pass the updates and their norms.
  typedef enum logic [1:0] {
    PASS_IDLE,
    PASS_SUMS,
    PASS_SCALE,
    PASS_UPDATE
  } pass_e;

  typedef struct packed {
    logic  valid;
    pass_e pass;
  } stage_t;

  pass_e               pass_q;
  logic   [STEP_W-1:0] step_q;
  logic                issue;
  logic                pass_end;
  stage_t              read_q;
  stage_t              first_q;
  stage_t              second_q;
  stage_t              third_q;

  assign issue    = (pass_q != PASS_IDLE) && (step_q < STEP_W'(M));
  assign pass_end = (pass_q != PASS_IDLE) && (step_q == STEP_W'(M + PASS_TAIL - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_q        <= PASS_IDLE;
      step_q        <= '0;
      og_sup_done_q <= 1'b0;
      read_q        <= '0;
      first_q       <= '0;
      second_q      <= '0;
      third_q       <= '0;
    end else begin
      read_q.valid <= issue;
      read_q.pass  <= pass_q;
      first_q      <= read_q;
      second_q     <= first_q;
      third_q      <= second_q;

      if (stats_loop_valid_q) begin
        pass_q        <= PASS_SUMS;
        step_q        <= '0;
        og_sup_done_q <= 1'b0;
      end else if (pass_end) begin
        step_q <= '0;
        unique case (pass_q)
          PASS_SUMS:  pass_q <= PASS_SCALE;
          PASS_SCALE: pass_q <= PASS_UPDATE;
          default: begin
            pass_q        <= PASS_IDLE;
            og_sup_done_q <= 1'b1;
          end
        endcase
      end else if (pass_q != PASS_IDLE) begin
        step_q <= step_q + STEP_W'(1);
      end
    end
  end

  // ==========================================================================
  // Window settings
  // ==========================================================================
  // Taken with the gear when the sums arrive, so a settings or gear change
  // later in the gap cannot reach the passes. The offset shift
  // ko = LL + LM + OFS_SHIFT + gear - 22 is applied to the sum moved up by
  // PRESHIFT1, which keeps it non-negative.
  logic [SHIFT1_W-1:0] ofs_shift_d;
  logic [SHIFT1_W-1:0] ofs_shift_q;
  logic [GAIN_STEP_W-1:0] gain_step_d;
  logic [GAIN_STEP_W-1:0] gain_step_q;
  logic [BASE_W-1:0] power_base_q;

  assign ofs_shift_d = SHIFT1_W'(sched_loop_log2_l) + SHIFT1_W'(sched_loop_ofs_shift)
      + SHIFT1_W'(sup_loop_gear) - SHIFT1_W'(LOG2_L_MIN + 1);
  assign gain_step_d = GAIN_STEP_W'(sched_loop_gain_shift) + GAIN_STEP_W'(sup_loop_gear);

  always_ff @(posedge clk_i) begin
    if (stats_loop_valid_q) begin
      ofs_shift_q  <= ofs_shift_d;
      gain_step_q  <= gain_step_d;
      power_base_q <= BASE_W'(sched_loop_log2_l) + BASE_W'(LM);
    end
  end

  // ==========================================================================
  // Read stage
  // ==========================================================================
  // B = S2 >>> kg with kg = clog2(sum S2) + GAIN_SHIFT + gear - 31, taken as
  // (S2 << 31) >> (clog2(sum S2) + GAIN_SHIFT + gear) so the shift is never
  // negative.
  logic [        LM-1:0] index;
  logic [    SUM1_W-1:0] read_sum1;
  logic [    SUM2_W-1:0] read_sum2;
  logic [SCALE_SH_W-1:0] scale_shift;
  logic [     LOG_W-1:0] power_log_q;
  logic [       A_W-1:0] read_a;
  logic [       B_W-1:0] read_b;
  logic [       A_W-1:0] read_a_q;
  logic [       B_W-1:0] read_b_q;
  logic [    SUM2_W-1:0] read_square_q;

  assign index       = step_q[LM-1:0];
  assign read_sum1   = stats_loop_sum1_q[index];
  assign read_sum2   = stats_loop_sum2_q[index];
  assign read_a      = A_W'($signed({read_sum1, PRESHIFT1'(0)}) >>> ofs_shift_q);
  assign scale_shift = SCALE_SH_W'(power_log_q) + SCALE_SH_W'(gain_step_q);
  assign read_b      = B_W'({read_sum2, PRESHIFT2'(0)} >> scale_shift);

  always_ff @(posedge clk_i) begin
    if (issue) begin
      read_a_q      <= read_a;
      read_b_q      <= read_b;
      read_square_q <= read_sum2;
    end
  end

  // ==========================================================================
  // First stage
  // ==========================================================================
  // Totals are cleared when the sums of a window arrive. The sums pass adds
  // the low parts of A and of the squares, the update pass subtracts the low
  // part of the total of A from M * A and forms dG whole.
  //
  // dG = sum B - M * B is taken as (sum B >> LM) - B above the low LM bits of
  // sum B, which are those of dG, so its add is no wider than B.
  logic [    LOW_W-1:0] sum_a_low_q;
  logic                 sum_a_carry_q;
  logic [ A_HIGH_W-1:0] sum_a_part_q;
  logic [ A_HIGH_W-1:0] sum_a_high_q;
  logic [    LOW_W-1:0] power_low_q;
  logic                 power_carry_q;
  logic [   HIGH_W-1:0] power_part_q;
  logic [   HIGH_W-1:0] power_high_q;
  logic [      B_W-1:0] sum_b_q;
  logic [    LOW_W-1:0] ofs_low_q;
  logic                 ofs_carry_q;
  logic [DO_HIGH_W-1:0] ofs_part_q;
  logic [     DG_W-1:0] gain_delta_q;

  logic [  A_SUM_W-1:0] a_extended;
  logic [  A_SUM_W-1:0] sum_a;
  logic [     DO_W-1:0] a_scaled;
  logic [     DO_W-1:0] sum_a_inverted;
  logic [      LOW_W:0] sum_a_low_next;
  logic [      LOW_W:0] power_low_next;
  logic [      LOW_W:0] ofs_low_next;
  logic [DG_HIGH_W-1:0] gain_delta_high;

  assign a_extended = A_SUM_W'($signed(read_a_q));
  assign sum_a = {sum_a_high_q, sum_a_low_q};
  assign a_scaled = DO_W'($signed(read_a_q)) <<< LM;
  assign sum_a_inverted = ~DO_W'($signed(sum_a));
  assign sum_a_low_next = {1'b0, sum_a_low_q} + {1'b0, a_extended[LOW_W-1:0]};
  assign power_low_next = {1'b0, power_low_q} + (LOW_W + 1)'(read_square_q[LOW_W-1:0]);
  assign ofs_low_next    = {1'b0, a_scaled[LOW_W-1:0]} + {1'b0, sum_a_inverted[LOW_W-1:0]}
      + (LOW_W + 1)'(1);
  assign gain_delta_high = DG_HIGH_W'(sum_b_q >> LM) - DG_HIGH_W'(read_b_q);

  always_ff @(posedge clk_i) begin
    if (stats_loop_valid_q) begin
      sum_a_low_q <= '0;
      power_low_q <= '0;
      sum_b_q     <= '0;
    end else if (read_q.valid) begin
      unique case (read_q.pass)
        PASS_SUMS: begin
          sum_a_low_q   <= sum_a_low_next[LOW_W-1:0];
          sum_a_carry_q <= sum_a_low_next[LOW_W];
          sum_a_part_q  <= a_extended[A_SUM_W-1:LOW_W];
          power_low_q   <= power_low_next[LOW_W-1:0];
          power_carry_q <= power_low_next[LOW_W];
          power_part_q  <= HIGH_W'(read_square_q[SUM2_W-1:LOW_W]);
        end
        PASS_SCALE: begin
          sum_b_q <= sum_b_q + read_b_q;
        end
        default: begin
          ofs_low_q    <= ofs_low_next[LOW_W-1:0];
          ofs_carry_q  <= ofs_low_next[LOW_W];
          ofs_part_q   <= a_scaled[DO_W-1:LOW_W];
          gain_delta_q <= {gain_delta_high, sum_b_q[LM-1:0]};
        end
      endcase
    end
  end

  // ==========================================================================
  // Second stage
  // ==========================================================================
  // High parts of the totals, and dO = M * A - sum A whole
  logic [DO_W-1:0] ofs_delta_q;
  logic [DG_W-1:0] gain_delta_second_q;

  always_ff @(posedge clk_i) begin
    if (stats_loop_valid_q) begin
      sum_a_high_q <= '0;
      power_high_q <= '0;
    end else if (first_q.valid) begin
      unique case (first_q.pass)
        PASS_SUMS: begin
          sum_a_high_q <= sum_a_high_q + sum_a_part_q + A_HIGH_W'(sum_a_carry_q);
          power_high_q <= power_high_q + power_part_q + HIGH_W'(power_carry_q);
        end
        PASS_UPDATE: begin
          ofs_delta_q <= {
            ofs_part_q + sum_a_inverted[DO_W-1:LOW_W] + DO_HIGH_W'(ofs_carry_q), ofs_low_q
          };
          gain_delta_second_q <= gain_delta_q;
        end
        default: ;
      endcase
    end
  end

  // ==========================================================================
  // Power exponent
  // ==========================================================================
  // clog2(v) is the leading one plus one when a lower bit is set
  logic [POWER_POS_W-1:0] power_top;
  logic                   power_lower;

  skw_leading_one #(
      .WIDTH(POWER_W)
  ) u_power_log (
      .value_i   ({power_high_q, power_low_q}),
      .position_o(power_top),
      .lower_o   (power_lower)
  );

  always_ff @(posedge clk_i) begin
    if (pass_end && (pass_q == PASS_SUMS)) begin
      power_log_q <= LOG_W'(power_top) + LOG_W'(power_lower);
    end
  end

  // ==========================================================================
  // Third stage
  // ==========================================================================
  // Updates leave saturated to the store's update width. Each norm adds the
  // low part of the magnitude, a negative update as its complement with a
  // carry in.
  logic [ OFS_UPD_W-1:0] ofs_clamped;
  logic [GAIN_UPD_W-1:0] gain_clamped;
  logic                  ofs_negative;
  logic                  gain_negative;
  logic [      NO_W-1:0] ofs_magnitude;
  logic [      NG_W-1:0] gain_magnitude;
  logic [       LOW_W:0] norm_ofs_low_next;
  logic [       LOW_W:0] norm_gain_low_next;
  logic [     LOW_W-1:0] norm_ofs_low_q;
  logic                  norm_ofs_carry_q;
  logic [ NO_HIGH_W-1:0] norm_ofs_part_q;
  logic [ NO_HIGH_W-1:0] norm_ofs_high_q;
  logic [     LOW_W-1:0] norm_gain_low_q;
  logic                  norm_gain_carry_q;
  logic [ NG_HIGH_W-1:0] norm_gain_part_q;
  logic [ NG_HIGH_W-1:0] norm_gain_high_q;

  assign ofs_negative = ofs_delta_q[DO_W-1];
  assign gain_negative = gain_delta_second_q[DG_W-1];
  assign ofs_magnitude = NO_W'(ofs_delta_q ^ {DO_W{ofs_negative}});
  assign gain_magnitude = NG_W'(gain_delta_second_q ^ {DG_W{gain_negative}});

  assign norm_ofs_low_next = {1'b0, norm_ofs_low_q} + {1'b0, ofs_magnitude[LOW_W-1:0]}
      + (LOW_W + 1)'(ofs_negative);
  assign norm_gain_low_next = {1'b0, norm_gain_low_q} + {1'b0, gain_magnitude[LOW_W-1:0]}
      + (LOW_W + 1)'(gain_negative);

  if (DO_W > OFS_UPD_W) begin : g_ofs_saturate
    logic [DO_W-OFS_UPD_W:0] upper;

    assign upper = ofs_delta_q[DO_W-1:OFS_UPD_W-1];
    assign ofs_clamped = (&upper || !(|upper)) ? ofs_delta_q[OFS_UPD_W-1:0] :
        {ofs_negative, {(OFS_UPD_W - 1) {!ofs_negative}}};
  end else begin : g_ofs_extend
    assign ofs_clamped = OFS_UPD_W'($signed(ofs_delta_q));
  end

  if (DG_W > GAIN_UPD_W) begin : g_gain_saturate
    logic [DG_W-GAIN_UPD_W:0] upper;

    assign upper = gain_delta_second_q[DG_W-1:GAIN_UPD_W-1];
    assign gain_clamped = (&upper || !(|upper)) ? gain_delta_second_q[GAIN_UPD_W-1:0] :
        {gain_negative, {(GAIN_UPD_W - 1) {!gain_negative}}};
  end else begin : g_gain_extend
    assign gain_clamped = GAIN_UPD_W'($signed(gain_delta_second_q));
  end

  always_ff @(posedge clk_i) begin
    if (stats_loop_valid_q) begin
      norm_ofs_low_q  <= '0;
      norm_gain_low_q <= '0;
    end else if (second_q.valid && (second_q.pass == PASS_UPDATE)) begin
      norm_ofs_low_q         <= norm_ofs_low_next[LOW_W-1:0];
      norm_ofs_carry_q       <= norm_ofs_low_next[LOW_W];
      norm_ofs_part_q        <= ofs_magnitude[NO_W-1:LOW_W];
      norm_gain_low_q        <= norm_gain_low_next[LOW_W-1:0];
      norm_gain_carry_q      <= norm_gain_low_next[LOW_W];
      norm_gain_part_q       <= gain_magnitude[NG_W-1:LOW_W];
      og_store_ofs_update_q  <= {ofs_clamped, og_store_ofs_update_q[M-1:1]};
      og_store_gain_update_q <= {gain_clamped, og_store_gain_update_q[M-1:1]};
    end
  end

  // ==========================================================================
  // Update signs
  // ==========================================================================
  // The third stage also keeps the sign of each update entry and adds its
  // product with the sign of the same entry in the last compared window,
  // which the supervisor marks after its decision.
  typedef struct packed {
    logic negative;
    logic nonzero;
  } sign_t;

  sign_t [      M-1:0] ofs_sign_q;
  sign_t [      M-1:0] gain_sign_q;
  sign_t [      M-1:0] ofs_compared_q;
  sign_t [      M-1:0] gain_compared_q;
  sign_t               ofs_sign;
  sign_t               gain_sign;
  logic  [INDEX_W-1:0] sign_index_q;
  logic  [MATCH_W-1:0] ofs_match_q;
  logic  [MATCH_W-1:0] gain_match_q;

  // sign product with the compared entry, -1, 0 or +1
  function automatic logic [MATCH_W-1:0] sign_product(input sign_t current, input sign_t compared);
    if (!current.nonzero || !compared.nonzero) begin
      return '0;
    end
    return (current.negative == compared.negative) ? MATCH_W'(1) : '1;
  endfunction

  assign ofs_sign.negative  = ofs_negative;
  assign ofs_sign.nonzero   = |ofs_delta_q;
  assign gain_sign.negative = gain_negative;
  assign gain_sign.nonzero  = |gain_delta_second_q;

  always_ff @(posedge clk_i) begin
    if (stats_loop_valid_q) begin
      sign_index_q <= '0;
      ofs_match_q  <= '0;
      gain_match_q <= '0;
    end else if (second_q.valid && (second_q.pass == PASS_UPDATE)) begin
      sign_index_q <= sign_index_q + INDEX_W'(1);
      ofs_match_q  <= ofs_match_q + sign_product(ofs_sign, ofs_compared_q[sign_index_q]);
      gain_match_q <= gain_match_q + sign_product(gain_sign, gain_compared_q[sign_index_q]);
      ofs_sign_q   <= {ofs_sign, ofs_sign_q[M-1:1]};
      gain_sign_q  <= {gain_sign, gain_sign_q[M-1:1]};
    end
  end

  // signs of the last compared window
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ofs_compared_q  <= '0;
      gain_compared_q <= '0;
    end else if (sup_loop_compared) begin
      ofs_compared_q  <= ofs_sign_q;
      gain_compared_q <= gain_sign_q;
    end
  end

  // positive sums, ready with the norms
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      og_sup_ofs_dir_pos_q  <= 1'b0;
      og_sup_gain_dir_pos_q <= 1'b0;
    end else if (pass_end && (pass_q == PASS_UPDATE)) begin
      og_sup_ofs_dir_pos_q  <= !ofs_match_q[MATCH_W-1] && (ofs_match_q != '0);
      og_sup_gain_dir_pos_q <= !gain_match_q[MATCH_W-1] && (gain_match_q != '0);
    end
  end

  // ==========================================================================
  // Fourth stage
  // ==========================================================================
  always_ff @(posedge clk_i) begin
    if (stats_loop_valid_q) begin
      norm_ofs_high_q  <= '0;
      norm_gain_high_q <= '0;
    end else if (third_q.valid && (third_q.pass == PASS_UPDATE)) begin
      norm_ofs_high_q  <= norm_ofs_high_q + norm_ofs_part_q + NO_HIGH_W'(norm_ofs_carry_q);
      norm_gain_high_q <= norm_gain_high_q + norm_gain_part_q + NG_HIGH_W'(norm_gain_carry_q);
    end
  end

  // norms carry the store's extra fraction bits, which they drop
  assign og_sup_norm_ofs_q  = NORM_W'({norm_ofs_high_q, norm_ofs_low_q} >> EXTRA_FRAC);
  assign og_sup_norm_gain_q = NORM_W'({norm_gain_high_q, norm_gain_low_q} >> EXTRA_FRAC);

  // power exponent EP = clog2(sum S2) - LL - LM
  always_ff @(posedge clk_i) begin
    if (pass_end && (pass_q == PASS_UPDATE)) begin
      og_sup_power_exp_q <= POWER_EXP_W'($signed({1'b0, power_log_q})) -
          POWER_EXP_W'($signed({1'b0, power_base_q}));
    end
  end

endmodule
