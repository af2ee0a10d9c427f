// ============================================================================
// skw_rotate.sv : registered barrel rotator over M entries
// ============================================================================
module skw_rotate #(
    parameter int M       = 16,
    parameter int WIDTH   = 16,
    parameter bit INVERSE = 1'b0
) (
    input  logic                            clk_i,
    input  logic                            enable_i,
    input  logic [$clog2(M)-1:0]            rot_i,
    input  logic [        M-1:0][WIDTH-1:0] data_i,
    output logic [        M-1:0][WIDTH-1:0] data_q
);

  localparam int LM = $clog2(M);

  // ==========================================================================
  // Barrel rotation
  // ==========================================================================
  // Entry i ends up holding input entry (i + rot) mod M. INVERSE undoes that
  // rotation, so entry i then holds input entry (i - rot) mod M.
  logic [M-1:0][WIDTH-1:0] rotated[LM+1];

  assign rotated[0] = data_i;

  for (genvar s = 0; s < LM; s++) begin : g_step
    for (genvar i = 0; i < M; i++) begin : g_entry
      localparam int SOURCE = INVERSE ? (i + M - 2 ** s) % M : (i + 2 ** s) % M;

      assign rotated[s+1][i] = rot_i[s] ? rotated[s][SOURCE] : rotated[s][i];
    end
  end

  // ==========================================================================
  // Output register
  // ==========================================================================
  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      data_q <= rotated[LM];
    end
  end

endmodule
