// ============================================================================
// skw_output.sv : output rounding and AXI4-Stream master
// ============================================================================
module skw_output
  import skw_pkg::*;
#(
    parameter  int M    = 16,
    parameter  int N    = 12,
    localparam int XF_W = N + 10
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  skw_frame_t                     fine_out_frame_q,
    input  logic       [M-1:0][  XF_W-1:0] fine_out_xf_q,
    input  logic                           axis_skw_tready_i,
    output logic       [M-1:0][LANE_W-1:0] skw_axis_tdata_o,
    output logic       [M-1:0]             skw_axis_tuser_o,
    output logic                           skw_axis_tvalid_o,
    output logic                           out_reg_overflow,
    output skw_frame_t                     out_corr_frame_q,
    output logic       [M-1:0][     N-1:0] out_corr_sample_q
);

  localparam int ROUND_W = XF_W - Y_FRAC + 1;
  // Read by the checkers for the latency budget
  // verilator lint_off UNUSEDPARAM
  localparam int OUT_LATENCY = 2;
  // verilator lint_on UNUSEDPARAM

  // ==========================================================================
  // Rounding and saturation
  // ==========================================================================
  skw_frame_t frame_q;
  logic [M-1:0] overrange_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_q <= '0;
    end else begin
      frame_q <= fine_out_frame_q;
    end
  end

  for (genvar p = 0; p < M; p++) begin : g_position
    logic [ROUND_W-1:0] rounded;
    logic               overrange;
    logic [      N-1:0] limited;

    // round half up at the sample LSB
    assign rounded = ROUND_W'(($signed(
        {fine_out_xf_q[p][XF_W-1], fine_out_xf_q[p]}
    ) + (XF_W + 1)'(1 << (Y_FRAC - 1))) >>> Y_FRAC);

    assign overrange = !(&rounded[ROUND_W-1:N-1]) && (|rounded[ROUND_W-1:N-1]);
    assign limited = overrange ? {rounded[ROUND_W-1], {(N - 1) {~rounded[ROUND_W-1]}}}
                               : rounded[N-1:0];

    always_ff @(posedge clk_i) begin
      out_corr_sample_q[p] <= limited;
      overrange_q[p]       <= overrange;
    end
  end

  assign out_corr_frame_q = frame_q;

  // ==========================================================================
  // Stream register
  // ==========================================================================
  // The stream never stalls. A frame that finds the pending beat unaccepted is
  // dropped and counted, and the pending beat stays as it is.
  logic                     beat_ready;
  logic                     beat_load;
  logic                     tvalid_q;
  logic                     overflow_q;
  logic [M-1:0][LANE_W-1:0] tdata_q;
  logic [M-1:0]             tuser_q;

  assign beat_ready = frame_q.valid && frame_q.out_en;
  assign beat_load  = beat_ready && (!tvalid_q || axis_skw_tready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tvalid_q   <= 1'b0;
      overflow_q <= 1'b0;
    end else begin
      if (!tvalid_q || axis_skw_tready_i) tvalid_q <= beat_ready;
      overflow_q <= beat_ready && tvalid_q && !axis_skw_tready_i;
    end
  end

  for (genvar p = 0; p < M; p++) begin : g_lane
    always_ff @(posedge clk_i) begin
      if (beat_load) begin
        tdata_q[p] <= {out_corr_sample_q[p], (LANE_W - N)'(0)};
        tuser_q[p] <= overrange_q[p];
      end
    end
  end

  assign skw_axis_tdata_o  = tdata_q;
  assign skw_axis_tuser_o  = tuser_q;
  assign skw_axis_tvalid_o = tvalid_q;
  assign out_reg_overflow  = overflow_q;

endmodule
