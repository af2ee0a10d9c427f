// ============================================================================
// skw_leading_one.sv : leading-one position and lower-bits flag
// ============================================================================
module skw_leading_one #(
    parameter  int WIDTH  = 32,
    localparam int LEVELS = $clog2(WIDTH),
    localparam int LEAVES = 1 << LEVELS
) (
    input  logic [ WIDTH-1:0] value_i,
    output logic [LEVELS-1:0] position_o,
    output logic              lower_o
);

  if (WIDTH < 2) begin : g_width_error
    $fatal(1, "skw_leading_one: WIDTH %0d is below 2", WIDTH);
  end

  // ==========================================================================
  // Pair tree
  // ==========================================================================
  // Each level overwrites the low half of the node arrays in place. Node k
  // reads nodes 2k and 2k+1 before any write reaches them.
  logic [LEAVES-1:0]             node_any;
  logic [LEAVES-1:0]             node_many;
  logic [LEAVES-1:0][LEVELS-1:0] node_top;
  logic                          high_any;
  logic                          low_any;

  always_comb begin
    node_any  = LEAVES'(value_i);
    node_many = '0;
    node_top  = '0;
    high_any  = 1'b0;
    low_any   = 1'b0;
    for (int level = 0; level < LEVELS; level++) begin
      for (int node = 0; node < (LEAVES >> (level + 1)); node++) begin
        high_any        = node_any[2*node+1];
        low_any         = node_any[2*node];
        node_many[node] = node_many[2*node+1] || node_many[2*node] || (high_any && low_any);
        node_top[node]  = high_any ? (node_top[2*node+1] | LEVELS'(1 << level)) : node_top[2*node];
        node_any[node]  = high_any || low_any;
      end
    end
  end

  // More than one set bit means one below the leading one.
  assign position_o = node_top[0];
  assign lower_o    = node_many[0];

endmodule
