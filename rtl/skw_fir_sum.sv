// ============================================================================
// skw_fir_sum.sv : constant-coefficient FIR with a registered total
// ============================================================================
module skw_fir_sum #(
    parameter  int                           TERMS      = 1,
    parameter  int                           TERM_W     = 8,
    parameter  int                           OUT_W      = 16,
    localparam int                           COEF_W     = 32,
    parameter  logic [TERMS-1:0][COEF_W-1:0] COEF       = '0,
    parameter  bit                           SPLIT      = 1'b0,
    parameter  int                           ADD_STAGES = 1
) (
    input  logic                         clk_i,
    input  logic [TERMS-1:0][TERM_W-1:0] terms_i,
    output logic [OUT_W-1:0]             total_q
);

  // ==========================================================================
  // Carry-save tree
  // ==========================================================================
  logic [OUT_W-1:0] tree_sum;
  logic [OUT_W-1:0] tree_carry;

  skw_csa_fir #(
      .TERMS (TERMS),
      .TERM_W(TERM_W),
      .OUT_W (OUT_W),
      .COEF  (COEF)
  ) u_tree (
      .terms_i(terms_i),
      .sum_o  (tree_sum),
      .carry_o(tree_carry)
  );

  // ==========================================================================
  // Split register and carry-propagate add
  // ==========================================================================
  logic [OUT_W-1:0] add_sum;
  logic [OUT_W-1:0] add_carry;

  if (SPLIT) begin : g_split
    logic [OUT_W-1:0] split_sum_q;
    logic [OUT_W-1:0] split_carry_q;

    always_ff @(posedge clk_i) begin
      split_sum_q   <= tree_sum;
      split_carry_q <= tree_carry;
    end

    assign add_sum   = split_sum_q;
    assign add_carry = split_carry_q;
  end else begin : g_direct
    assign add_sum   = tree_sum;
    assign add_carry = tree_carry;
  end

  skw_carry_add #(
      .WIDTH (OUT_W),
      .STAGES(ADD_STAGES)
  ) u_add (
      .clk_i  (clk_i),
      .sum_i  (add_sum),
      .carry_i(add_carry),
      .total_q(total_q)
  );

endmodule
