// ============================================================================
// skw_mitchell_mult.sv : pipelined Mitchell and leading-one products
// ============================================================================
module skw_mitchell_mult #(
    parameter  int A_W      = 12,
    parameter  int B_W      = 12,
    parameter  bit FRACTION = 1'b1,
    localparam int MAG_W    = A_W + B_W - 1
) (
    input  logic             clk_i,
    input  logic [  A_W-1:0] a_i,
    input  logic [  B_W-1:0] b_i,
    output logic [MAG_W-1:0] magnitude_q,
    output logic             negative_q
);

  // ==========================================================================
  // Parameters
  // ==========================================================================
  // verilog_format: off
  localparam int Q      = 16;
  localparam int KA_W   = $clog2(A_W);
  localparam int KB_W   = $clog2(B_W);
  localparam int K_W    = $clog2(MAG_W);
  localparam int WIDE_W = Q + MAG_W;
  // verilog_format: on

  // operand width against the Q-bit fraction
  if (FRACTION && (A_W > Q + 1 || B_W > Q + 1)) begin : g_width_error
    $fatal(1, "Mitchell operands are limited to %0d bits", Q + 1);
  end

  // ==========================================================================
  // Stage 1: magnitudes and sign
  // ==========================================================================
  // unsigned, 2^(W-1) for the most negative operand
  logic [A_W-1:0] magnitude_a_q1;
  logic [B_W-1:0] magnitude_b_q1;
  logic           negative_q1;

  always_ff @(posedge clk_i) begin
    magnitude_a_q1 <= a_i[A_W-1] ? -a_i : a_i;
    magnitude_b_q1 <= b_i[B_W-1] ? -b_i : b_i;
    negative_q1    <= a_i[A_W-1] ^ b_i[B_W-1];
  end

  // ==========================================================================
  // Stage 2: leading ones and fractions
  // ==========================================================================
  logic [KA_W-1:0] lead_a;
  logic [KB_W-1:0] lead_b;
  logic            zero;
  logic [ K_W-1:0] exponent;

  always_comb begin
    lead_a = '0;
    for (int i = 1; i < A_W; i++) begin
      if (magnitude_a_q1[i]) lead_a = KA_W'(i);
    end
    lead_b = '0;
    for (int i = 1; i < B_W; i++) begin
      if (magnitude_b_q1[i]) lead_b = KB_W'(i);
    end
    zero     = (magnitude_a_q1 == '0) || (magnitude_b_q1 == '0);
    exponent = K_W'(lead_a) + K_W'(lead_b);
  end

  logic [K_W-1:0] exponent_q2;
  logic           zero_q2;
  logic           negative_q2;

  always_ff @(posedge clk_i) begin
    exponent_q2 <= exponent;
    zero_q2     <= zero;
    negative_q2 <= negative_q1 && !zero;
  end

  if (FRACTION) begin : g_mitchell
    logic [A_W-2:0] below_a;
    logic [B_W-2:0] below_b;
    logic [A_W-2:0] below_a_q2;
    logic [B_W-2:0] below_b_q2;

    // normalize, dropping the leading one
    assign below_a = (A_W - 1)'(magnitude_a_q1 << (KA_W'(A_W - 1) - lead_a));
    assign below_b = (B_W - 1)'(magnitude_b_q1 << (KB_W'(B_W - 1) - lead_b));

    always_ff @(posedge clk_i) begin
      below_a_q2 <= below_a;
      below_b_q2 <= below_b;
    end

    // ========================================================================
    // Stage 3: fraction sum and antilogarithm
    // ========================================================================
    logic [    Q-1:0] fraction_a;
    logic [    Q-1:0] fraction_b;
    logic [      Q:0] fraction_sum;
    logic [    Q+1:0] mantissa;
    logic [MAG_W-1:0] product;

    assign fraction_a = Q'(below_a_q2) << (Q - A_W + 1);
    assign fraction_b = Q'(below_b_q2) << (Q - B_W + 1);
    assign fraction_sum = (Q + 1)'(fraction_a) + (Q + 1)'(fraction_b);

    // A sum at or above 2^Q carries its own leading one and takes one more
    // place of shift. The mantissa is doubled for it rather than the shift
    // incremented, so no add sits between the sum and the shifter.
    assign mantissa = fraction_sum[Q] ? {fraction_sum, 1'b0} : {2'b01, fraction_sum[Q-1:0]};
    assign product = MAG_W'((WIDE_W'(mantissa) << exponent_q2) >> Q);

    always_ff @(posedge clk_i) begin
      magnitude_q <= zero_q2 ? '0 : product;
      negative_q  <= negative_q2;
    end
  end else begin : g_leading_one

    // ========================================================================
    // Stage 3: power of two
    // ========================================================================
    always_ff @(posedge clk_i) begin
      magnitude_q <= zero_q2 ? '0 : MAG_W'(1) << exponent_q2;
      negative_q  <= negative_q2;
    end
  end

endmodule
