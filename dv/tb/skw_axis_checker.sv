// ============================================================================
// skw_axis_checker.sv : AXI4-Stream master protocol checks
// ============================================================================

module skw_axis_checker #(
    parameter int M = 16
) (
    input logic            clk_i,
    input logic            rst_ni,
    input logic [16*M-1:0] skw_axis_tdata_o,
    input logic [   M-1:0] skw_axis_tuser_o,
    input logic            skw_axis_tvalid_o,
    input logic            axis_skw_tready_i
);
  import skw_tb_report_pkg::report_failure;

  // ==========================================================================
  // Reset history
  // ==========================================================================

  logic            armed_q;
  logic [     1:0] reset_recent_q;
  logic            in_reset;
  logic [17*M-1:0] beat;
  logic            stalled;

  // Checks start at the first reset, before which the block has no defined
  // state. An initial block clears the flags because a declaration value
  // beside the process that writes them fails the lint.
  initial begin
    armed_q        = 1'b0;
    reset_recent_q = 2'b00;
  end

  // reset and the two synchronizer edges
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q        <= 1'b1;
      reset_recent_q <= 2'b11;
    end else begin
      reset_recent_q <= {reset_recent_q[0], 1'b0};
    end
  end

  assign in_reset = |reset_recent_q;
  assign beat     = {skw_axis_tuser_o, skw_axis_tdata_o};
  assign stalled  = armed_q & ~in_reset & skw_axis_tvalid_o & ~axis_skw_tready_i;

  // ==========================================================================
  // Stream rules
  // ==========================================================================

  a_tvalid_low_in_reset :
  assert property (@(posedge clk_i) armed_q && in_reset |-> !skw_axis_tvalid_o)
  else report_failure("axis: TVALID high during reset or the reset synchronizer");

  a_beat_held_while_stalled :
  assert property (@(posedge clk_i) stalled |=> in_reset || skw_axis_tvalid_o && $stable(beat))
  else report_failure("axis: beat changed or withdrawn while TREADY was low");

endmodule

bind skw_top skw_axis_checker #(
    .M(M)
) u_skw_axis_checker (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .skw_axis_tdata_o (skw_axis_tdata_o),
    .skw_axis_tuser_o (skw_axis_tuser_o),
    .skw_axis_tvalid_o(skw_axis_tvalid_o),
    .axis_skw_tready_i(axis_skw_tready_i)
);
