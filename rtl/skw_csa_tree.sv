// ============================================================================
// skw_csa_tree.sv : carry-save reduction of rows to two
// ============================================================================
module skw_csa_tree #(
    parameter int ROWS  = 3,
    parameter int WIDTH = 8
) (
    input  logic [ ROWS-1:0][WIDTH-1:0] rows_i,
    output logic [WIDTH-1:0]            sum_o,
    output logic [WIDTH-1:0]            carry_o
);

  // ==========================================================================
  // Level sizes
  // ==========================================================================
  function automatic int next_count(input int count);
    return 2 * (count / 3) + count % 3;
  endfunction

  function automatic int rows_at(input int level);
    int count;
    count = ROWS;
    for (int l = 0; l < level; l++) count = next_count(count);
    return count;
  endfunction

  function automatic int level_count();
    int count;
    int levels;
    count  = ROWS;
    levels = 0;
    while (count > 2) begin
      count = next_count(count);
      levels++;
    end
    return levels;
  endfunction

  // verilog_format: off
  localparam int LEVELS    = level_count();
  localparam int LAST_ROWS = rows_at(LEVELS);
  // verilog_format: on

  // ==========================================================================
  // Full-adder levels
  // ==========================================================================
  for (genvar l = 0; l <= LEVELS; l++) begin : g_level
    localparam int COUNT = rows_at(l);
    logic [COUNT-1:0][WIDTH-1:0] rows;

    if (l == 0) begin : g_input
      assign rows = rows_i;
    end else begin : g_reduce
      // verilog_format: off
      localparam int PREVIOUS = rows_at(l - 1);
      localparam int GROUPS   = PREVIOUS / 3;
      // verilog_format: on

      for (genvar g = 0; g < GROUPS; g++) begin : g_adder
        logic [WIDTH-1:0] a;
        logic [WIDTH-1:0] b;
        logic [WIDTH-1:0] c;

        assign a = g_level[l-1].rows[3*g];
        assign b = g_level[l-1].rows[3*g+1];
        assign c = g_level[l-1].rows[3*g+2];
        assign rows[2*g] = a ^ b ^ c;
        assign rows[2*g+1] = {
          (a[WIDTH-2:0] & b[WIDTH-2:0]) | (a[WIDTH-2:0] & c[WIDTH-2:0]) | (b[WIDTH-2:0] & c[WIDTH-2:0]),
          1'b0
        };
      end

      for (genvar r = 0; r < PREVIOUS % 3; r++) begin : g_pass
        assign rows[2*GROUPS+r] = g_level[l-1].rows[3*GROUPS+r];
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign sum_o = g_level[LEVELS].rows[0];

  if (LAST_ROWS > 1) begin : g_carry
    assign carry_o = g_level[LEVELS].rows[1];
  end else begin : g_no_carry
    assign carry_o = '0;
  end

endmodule
