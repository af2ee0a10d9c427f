// ============================================================================
// skw_coef_rotate.sv : registered tag-to-position coefficient rotator
// ============================================================================
module skw_coef_rotate #(
    parameter int M     = 16,
    parameter int WIDTH = 16
) (
    input  logic                                       clk_i,
    input  logic                                       bank_i,
    input  logic [$clog2(M)-1:0]                       rot_i,
    input  logic [          1:0][    M-1:0][WIDTH-1:0] coef_i,
    output logic [        M-1:0][WIDTH-1:0]            coef_q
);

  localparam int LM = $clog2(M);

  // ==========================================================================
  // Bank select and barrel rotation
  // ==========================================================================
  // Step s moves every entry down by 2^s positions, so position p ends up
  // holding tag (p + rot) mod M.
  logic [M-1:0][WIDTH-1:0] rotated[LM+1];

  assign rotated[0] = coef_i[bank_i];

  for (genvar s = 0; s < LM; s++) begin : g_step
    for (genvar p = 0; p < M; p++) begin : g_position
      assign rotated[s+1][p] = rot_i[s] ? rotated[s][(p+2**s)%M] : rotated[s][p];
    end
  end

  // ==========================================================================
  // Output register
  // ==========================================================================
  always_ff @(posedge clk_i) begin
    coef_q <= rotated[LM];
  end

endmodule
