// ============================================================================
// skw_og_stats.sv : per-tag sums of rounded samples and squares
// ============================================================================
module skw_og_stats
  import skw_pkg::*;
#(
    parameter int M      = 16,
    parameter int Y_W    = 18,
    parameter int MAG_W  = 12,
    parameter int SUM1_W = MAG_W + 1 + LOG2_L_MAX,
    parameter int SUM2_W = 2 * MAG_W + LOG2_L_MAX
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             og_stats_measured,
    input  logic [$clog2(M)-1:0]             og_stats_rot,
    input  logic [        M-1:0][   Y_W-1:0] og_stats_y,
    output logic                             stats_loop_valid_q,
    output logic [        M-1:0][SUM1_W-1:0] stats_loop_sum1_q,
    output logic [        M-1:0][SUM2_W-1:0] stats_loop_sum2_q
);

  // ==========================================================================
  // Formats
  // ==========================================================================
  // verilog_format: off
  localparam int YI_W   = MAG_W + 1;
  localparam int SQ_W   = 2 * MAG_W;
  localparam int LOW_W  = SUM2_W / 2 - 1;
  localparam int HIGH_W = SUM2_W - LOW_W;
  localparam int PART_W = SQ_W - LOW_W;
  localparam int ROWS   = MAG_W + 1;
  // verilog_format: on

  if (SQ_W <= LOW_W || PART_W > HIGH_W) begin : g_width_error
    $fatal(1, "square sum split does not fit %0d + %0d bits", LOW_W, HIGH_W);
  end

  // ==========================================================================
  // Frame marks through the stages
  // ==========================================================================
  // Stage 1 rounds and rotates, stage 2 adds the sample and forms the square,
  // stage 3 adds the square's low half and stage 4 its high half and carry.
  typedef struct packed {
    logic measured;
    logic first;
  } stats_mark_t;

  stats_mark_t [3:1] mark_q;
  stats_mark_t       mark_in;

  assign mark_in.measured = og_stats_measured;
  assign mark_in.first    = og_stats_measured && !mark_q[1].measured;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_q             <= '0;
      stats_loop_valid_q <= 1'b0;
    end else begin
      mark_q[1]          <= mark_in;
      mark_q[2]          <= mark_q[1];
      mark_q[3]          <= mark_q[2];
      stats_loop_valid_q <= mark_q[3].measured && !mark_q[2].measured;
    end
  end

  // ==========================================================================
  // Rounding and rotation to tag order
  // ==========================================================================
  logic [M-1:0][YI_W-1:0] rounded;
  logic [M-1:0][YI_W-1:0] sample_q;

  for (genvar p = 0; p < M; p++) begin : g_round
    assign rounded[p] = YI_W'(($signed(og_stats_y[p]) + (Y_W + 1)'(1 << (Y_FRAC - 1))) >>> Y_FRAC);
  end

  // entry t takes position (t - rot) mod M, whose tag is t
  skw_rotate #(
      .M      (M),
      .WIDTH  (YI_W),
      .INVERSE(1'b1)
  ) u_rotate (
      .clk_i   (clk_i),
      .enable_i(mark_in.measured),
      .rot_i   (og_stats_rot),
      .data_i  (rounded),
      .data_q  (sample_q)
  );

  // ==========================================================================
  // Per-tag sums
  // ==========================================================================
  for (genvar t = 0; t < M; t++) begin : g_tag
    logic [ MAG_W-1:0]             magnitude;
    logic                          negative;
    logic [  ROWS-1:0][  SQ_W-1:0] square_rows;
    logic [  SQ_W-1:0]             square_sum;
    logic [  SQ_W-1:0]             square_carry;
    logic [  SQ_W-1:0]             square_sum_q;
    logic [  SQ_W-1:0]             square_carry_q;
    logic [SUM1_W-1:0]             sample_extended;
    logic [SUM1_W-1:0]             sum1_q;
    logic [ LOW_W-1:0]             low_q;
    logic [       1:0]             low_carry_q;
    logic [PART_W-1:0]             part_q;
    logic [HIGH_W-1:0]             high_q;
    logic [       2:0][ LOW_W+1:0] low_rows;
    logic [ LOW_W+1:0]             low_sum;
    logic [ LOW_W+1:0]             low_carry;
    logic [ LOW_W+1:0]             low_next;
    logic [       2:0][HIGH_W-1:0] high_rows;
    logic [HIGH_W-1:0]             high_sum;
    logic [HIGH_W-1:0]             high_carry;

    // The first frame of a window selects the sample after the add rather
    // than clearing its operand, so the mark's wide fanout stays off the carry
    // chain.
    assign sample_extended = SUM1_W'($signed(sample_q[t]));

    // The sums are reset although the first measured frame clears them,
    // because a gate-level simulation from unknown state cannot resolve that
    // clear through the adder and would leave the power exponent unknown.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sum1_q <= '0;
      end else if (mark_q[1].measured) begin
        sum1_q <= mark_q[1].first ? sample_extended : sum1_q + sample_extended;
      end
    end

    // Squares are taken of the ones' complement magnitude a with the sign c,
    // as a^2 + c*(2a + 1), so no negation is needed before the tree. Row i
    // holds a_i * a_i * 4^i and the cross terms a_i * a_j * 2^(i+j+1), j > i.
    assign negative  = sample_q[t][YI_W-1];
    assign magnitude = sample_q[t][MAG_W-1:0] ^ {MAG_W{negative}};

    for (genvar i = 0; i < MAG_W - 1; i++) begin : g_row
      assign square_rows[i] = magnitude[i] ?
          (SQ_W'(magnitude >> (i + 1)) << (2 * i + 2)) | (SQ_W'(1) << (2 * i)) : '0;
    end

    assign square_rows[MAG_W-1] = magnitude[MAG_W-1] ? SQ_W'(1) << (SQ_W - 2) : '0;
    assign square_rows[MAG_W]   = negative ? SQ_W'({magnitude, 1'b1}) : '0;

    skw_csa_tree #(
        .ROWS (ROWS),
        .WIDTH(SQ_W)
    ) u_square (
        .rows_i (square_rows),
        .sum_o  (square_sum),
        .carry_o(square_carry)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        square_sum_q   <= '0;
        square_carry_q <= '0;
      end else if (mark_q[1].measured) begin
        square_sum_q   <= square_sum;
        square_carry_q <= square_carry;
      end
    end

    // Every row is non-negative and the total stays below the width, so the
    // two rows of each tree add to the exact value without a wrap, and so do
    // their high halves. Three low halves carry out at most two.
    assign low_rows[0] = mark_q[2].first ? '0 : (LOW_W + 2)'(low_q);
    assign low_rows[1] = (LOW_W + 2)'(square_sum_q[LOW_W-1:0]);
    assign low_rows[2] = (LOW_W + 2)'(square_carry_q[LOW_W-1:0]);

    skw_csa_tree #(
        .ROWS (3),
        .WIDTH(LOW_W + 2)
    ) u_low (
        .rows_i (low_rows),
        .sum_o  (low_sum),
        .carry_o(low_carry)
    );

    assign low_next = low_sum + low_carry;

    // square sum, low part, its carry and the square's high half
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        low_q       <= '0;
        low_carry_q <= '0;
        part_q      <= '0;
      end else if (mark_q[2].measured) begin
        low_q       <= low_next[LOW_W-1:0];
        low_carry_q <= low_next[LOW_W+1:LOW_W];
        part_q      <= PART_W'(square_sum_q[SQ_W-1:LOW_W]) + PART_W'(square_carry_q[SQ_W-1:LOW_W]);
      end
    end

    assign high_rows[0] = mark_q[3].first ? '0 : high_q;
    assign high_rows[1] = HIGH_W'(part_q);
    assign high_rows[2] = HIGH_W'(low_carry_q);

    skw_csa_tree #(
        .ROWS (3),
        .WIDTH(HIGH_W)
    ) u_high (
        .rows_i (high_rows),
        .sum_o  (high_sum),
        .carry_o(high_carry)
    );

    // square sum, high part
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        high_q <= '0;
      end else if (mark_q[3].measured) begin
        high_q <= high_sum + high_carry;
      end
    end

    assign stats_loop_sum1_q[t] = sum1_q;
    assign stats_loop_sum2_q[t] = {high_q, low_q};
  end

endmodule
