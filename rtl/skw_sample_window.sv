// ============================================================================
// skw_sample_window.sv : sample history around a delayed frame
// ============================================================================
module skw_sample_window #(
    parameter  int M     = 16,
    parameter  int WIDTH = 16,
    parameter  int HALF  = 1,
    localparam int SPAN  = M + 2 * HALF
) (
    input  logic                       clk_i,
    input  logic [   M-1:0][WIDTH-1:0] sample_i,
    // entry HALF + p is position p of the frame AHEAD clocks old
    output logic [SPAN-1:0][WIDTH-1:0] window_o
);

  // ==========================================================================
  // Span in aggregate samples
  // ==========================================================================
  // verilog_format: off
  localparam int AHEAD  = (HALF + M - 1) / M;
  localparam int CENTER = AHEAD * M;
  localparam int NEWEST = 2 * AHEAD * M;
  localparam int OLDEST = CENTER - HALF;
  // verilog_format: on

  // ==========================================================================
  // History
  // ==========================================================================
  logic [NEWEST+M-1:OLDEST][WIDTH-1:0] window;
  logic [  NEWEST-1:OLDEST][WIDTH-1:0] history_q;

  assign window = {sample_i, history_q};

  always_ff @(posedge clk_i) begin
    history_q <= window[NEWEST+M-1:OLDEST+M];
  end

  assign window_o = window[CENTER+HALF+M-1:OLDEST];

endmodule
