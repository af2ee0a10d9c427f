// ============================================================================
// skw_product_subtract.sv : sample minus rounded carry-save products
// ============================================================================
module skw_product_subtract #(
    parameter int PRODUCTS = 1,
    parameter int Y_W      = 16,
    parameter int OUT_W    = 20
) (
    input  logic                           clk_i,
    input  logic [     Y_W-1:0]            y_i,
    input  logic [PRODUCTS-1:0][OUT_W-1:0] sum_i,
    input  logic [PRODUCTS-1:0][OUT_W-1:0] carry_i,
    input  logic [PRODUCTS-1:0]            round_i,
    output logic [   OUT_W-1:0]            difference_q
);

  // verilog_format: off
  localparam int ROWS    = 2 * PRODUCTS + 2;
  localparam int ROUND_W = $clog2(2 * PRODUCTS + 1);
  // verilog_format: on

  if (ROUND_W >= Y_W - 1 || Y_W > OUT_W) begin : g_width_error
    $fatal(1, "sample of %0d bits does not fit the %0d-bit difference", Y_W, OUT_W);
  end

  // ==========================================================================
  // Rounding carries
  // ==========================================================================
  // Each negated product in carry-save form leaves 2 - r, so all rounding
  // carries enter as the one small value 2 * PRODUCTS minus their count.
  function automatic logic [ROUND_W-1:0] round_constant(input logic [PRODUCTS-1:0] round);
    logic [ROUND_W-1:0] value;
    value = ROUND_W'(2 * PRODUCTS);
    for (int k = 0; k < PRODUCTS; k++) value = value - ROUND_W'(round[k]);
    return value;
  endfunction

  // ==========================================================================
  // Rows and final add
  // ==========================================================================
  // The sample enters with its sign bit inverted, offset by 2^(Y_W-1), and
  // the constant row takes the offset back.
  logic [ ROWS-1:0][OUT_W-1:0] rows;
  logic [OUT_W-1:0]            tree_sum;
  logic [OUT_W-1:0]            tree_carry;

  assign rows[0] = OUT_W'({~y_i[Y_W-1], y_i[Y_W-2:0]});

  for (genvar k = 0; k < PRODUCTS; k++) begin : g_product
    assign rows[2*k+1] = ~sum_i[k];
    assign rows[2*k+2] = ~carry_i[k];
  end

  assign rows[ROWS-1] = -(OUT_W'(1) << (Y_W - 1)) | OUT_W'(round_constant(round_i));

  skw_csa_tree #(
      .ROWS (ROWS),
      .WIDTH(OUT_W)
  ) u_tree (
      .rows_i (rows),
      .sum_o  (tree_sum),
      .carry_o(tree_carry)
  );

  always_ff @(posedge clk_i) begin
    difference_q <= tree_sum + tree_carry;
  end

endmodule
