// ============================================================================
// skw_frame_delay.sv : frame descriptor delay line with taps
// ============================================================================
module skw_frame_delay
  import skw_pkg::*;
#(
    parameter int DEPTH = 1
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  skw_frame_t           frame_i,
    // tap 0 is the input itself
    output skw_frame_t [DEPTH:0] frame_o
);

  if (DEPTH < 1) begin : g_depth_error
    $fatal(1, "frame delay depth %0d is below one clock", DEPTH);
  end

  // ==========================================================================
  // Delay line
  // ==========================================================================
  skw_frame_t [DEPTH:0] frame_pipe;

  assign frame_pipe[0] = frame_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_pipe[DEPTH:1] <= '0;
    end else begin
      frame_pipe[DEPTH:1] <= frame_pipe[DEPTH-1:0];
    end
  end

  assign frame_o = frame_pipe;

endmodule
