// ============================================================================
// skw_carry_add.sv : registered add of a carry-save pair
// ============================================================================
module skw_carry_add
  import skw_pkg::*;
#(
    parameter int WIDTH  = 32,
    parameter int STAGES = 1
) (
    input  logic             clk_i,
    input  logic [WIDTH-1:0] sum_i,
    input  logic [WIDTH-1:0] carry_i,
    output logic [WIDTH-1:0] total_q
);

  if (STAGES == 1) begin : g_one_stage
    if (WIDTH > ADD_W_MAX) begin : g_width_error
      $fatal(1, "skw_carry_add: a %0d-bit add does not fit one stage", WIDTH);
    end

    always_ff @(posedge clk_i) begin
      total_q <= sum_i + carry_i;
    end
  end else begin : g_two_stages
    // verilog_format: off
    localparam int LOW_W  = WIDTH / 2;
    localparam int HIGH_W = WIDTH - LOW_W;
    // verilog_format: on

    if (STAGES != 2 || HIGH_W > ADD_W_MAX) begin : g_width_error
      $fatal(1, "skw_carry_add: a %0d-bit add does not fit %0d stages", WIDTH, STAGES);
    end

    logic [   LOW_W:0] low;
    logic [ LOW_W-1:0] low_q;
    logic              low_carry_q;
    logic [HIGH_W-1:0] high_sum_q;
    logic [HIGH_W-1:0] high_carry_q;

    // low half, carry out registered
    assign low = {1'b0, sum_i[LOW_W-1:0]} + {1'b0, carry_i[LOW_W-1:0]};

    always_ff @(posedge clk_i) begin
      low_q        <= low[LOW_W-1:0];
      low_carry_q  <= low[LOW_W];
      high_sum_q   <= sum_i[WIDTH-1:LOW_W];
      high_carry_q <= carry_i[WIDTH-1:LOW_W];
    end

    // high half with the low carry
    always_ff @(posedge clk_i) begin
      total_q <= {high_sum_q + high_carry_q + HIGH_W'(low_carry_q), low_q};
    end
  end

endmodule
