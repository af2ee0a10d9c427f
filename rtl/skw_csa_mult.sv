// ============================================================================
// skw_csa_mult.sv : carry-save product with rounding carry
// ============================================================================
module skw_csa_mult #(
    parameter int A_W      = 16,
    parameter int B_W      = 16,
    parameter bit B_SIGNED = 1'b1,
    parameter int SHIFT    = 8,
    parameter int OUT_W    = 16
) (
    input  logic             clk_i,
    input  logic [  A_W-1:0] a_i,
    input  logic [  B_W-1:0] b_i,
    output logic [OUT_W-1:0] sum_q,
    output logic [OUT_W-1:0] carry_q,
    output logic             round_q
);

  // verilog_format: off
  localparam int TREE_W = SHIFT + OUT_W;
  localparam int ROWS   = B_W + 1;
  // verilog_format: on

  // ==========================================================================
  // Sign corrections and rounding bias
  // ==========================================================================
  // Every row keeps its own width with an inverted sign bit. The offsets that
  // this leaves, the +1 of the negated last row of a signed multiplier and the
  // half-LSB of the rounding point are collected in one constant row.
  function automatic logic [TREE_W-1:0] constant_row();
    logic [TREE_W-1:0] value;
    value = TREE_W'(1) << (SHIFT - 1);
    for (int j = 0; j < B_W; j++) begin
      value = value - (TREE_W'(1) << (A_W - 1 + j));
      if (B_SIGNED && j == B_W - 1) value = value + (TREE_W'(1) << j);
    end
    return value;
  endfunction

  // ==========================================================================
  // Partial products
  // ==========================================================================
  logic [ROWS-1:0][TREE_W-1:0] rows;

  for (genvar j = 0; j < B_W; j++) begin : g_row
    logic [A_W-1:0] term;

    assign term = b_i[j] ? a_i : '0;

    if (B_SIGNED && j == B_W - 1) begin : g_negative
      assign rows[j] = TREE_W'({term[A_W-1], ~term[A_W-2:0]}) << j;
    end else begin : g_positive
      assign rows[j] = TREE_W'({~term[A_W-1], term[A_W-2:0]}) << j;
    end
  end

  assign rows[B_W] = constant_row();

  // ==========================================================================
  // Reduction and low-part carry
  // ==========================================================================
  logic [TREE_W-1:0] tree_sum;
  logic [TREE_W-1:0] tree_carry;

  skw_csa_tree #(
      .ROWS (ROWS),
      .WIDTH(TREE_W)
  ) u_tree (
      .rows_i (rows),
      .sum_o  (tree_sum),
      .carry_o(tree_carry)
  );

  // The low part only decides the carry into the rounded result, and
  // a + b >= 2^SHIFT exactly when a > ~b.
  always_ff @(posedge clk_i) begin
    sum_q   <= tree_sum[TREE_W-1:SHIFT];
    carry_q <= tree_carry[TREE_W-1:SHIFT];
    round_q <= tree_sum[SHIFT-1:0] > ~tree_carry[SHIFT-1:0];
  end

endmodule
