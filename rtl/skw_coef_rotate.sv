// ============================================================================
// skw_coef_rotate.sv : bank select and tag-to-position coefficient rotator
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

  // position p takes tag (p + rot) mod M
  skw_rotate #(
      .M      (M),
      .WIDTH  (WIDTH),
      .INVERSE(1'b0)
  ) u_rotate (
      .clk_i   (clk_i),
      .enable_i(1'b1),
      .rot_i   (rot_i),
      .data_i  (coef_i[bank_i]),
      .data_q  (coef_q)
  );

endmodule
