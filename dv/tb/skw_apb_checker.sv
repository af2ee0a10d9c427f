// ============================================================================
// skw_apb_checker.sv : APB4 slave protocol checks
// ============================================================================

module skw_apb_checker (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        apb_skw_psel_i,
    input logic        apb_skw_penable_i,
    input logic        apb_skw_pwrite_i,
    input logic [11:0] apb_skw_paddr_i,
    input logic [31:0] apb_skw_pwdata_i,
    input logic [ 3:0] apb_skw_pstrb_i,
    input logic        skw_apb_pready_o,
    input logic        skw_apb_pslverr_o
);
  import skw_tb_report_pkg::report_failure;

  // ==========================================================================
  // Reset history
  // ==========================================================================

  logic        armed_q;
  logic [ 2:0] reset_recent_q;
  logic        in_reset;
  logic        first_out;
  logic        setup_phase;
  logic        access_phase;
  logic        waiting;
  logic        error_response;
  logic [48:0] request;

  // Checks start at the first reset, before which the block has no defined
  // state. An initial block clears the flags because a declaration value
  // beside the process that writes them fails the lint.
  initial begin
    armed_q        = 1'b0;
    reset_recent_q = 3'b000;
  end

  // reset, the two synchronizer edges and the first clock out of reset
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q        <= 1'b1;
      reset_recent_q <= 3'b111;
    end else begin
      reset_recent_q <= {reset_recent_q[1:0], 1'b0};
    end
  end

  assign in_reset       = |reset_recent_q[1:0];
  assign first_out      = reset_recent_q[2] & ~in_reset;
  assign setup_phase    = apb_skw_psel_i & ~apb_skw_penable_i;
  assign access_phase   = apb_skw_psel_i & apb_skw_penable_i;
  assign error_response = access_phase & skw_apb_pslverr_o;
  assign waiting        = armed_q & access_phase & ~skw_apb_pready_o;
  assign request        = {apb_skw_pwrite_i, apb_skw_paddr_i, apb_skw_pwdata_i, apb_skw_pstrb_i};

  // ==========================================================================
  // Slave response
  // ==========================================================================

  a_pready_low_in_reset :
  assert property (@(posedge clk_i) armed_q && in_reset |-> !skw_apb_pready_o)
  else report_failure("apb: PREADY high during reset or the reset synchronizer");

  // An access held through reset takes its response at the end of the first
  // clock out of reset and completes in the clock after.
  a_wait_in_first_clock :
  assert property (@(posedge clk_i) armed_q && access_phase && first_out |-> !skw_apb_pready_o)
  else report_failure("apb: access held through reset completes in the first clock out of reset");

  a_no_wait_after_reset :
  assert property (@(posedge clk_i)
      armed_q && access_phase && !in_reset && !first_out |-> skw_apb_pready_o)
  else report_failure("apb: wait state after the first clock out of reset");

  a_pslverr_with_pready :
  assert property (@(posedge clk_i) armed_q && error_response |-> skw_apb_pready_o)
  else report_failure("apb: PSLVERR without PREADY");

  // ==========================================================================
  // Requester sequence
  // ==========================================================================

  a_setup_then_access :
  assert property (@(posedge clk_i) armed_q && setup_phase |=> access_phase)
  else report_failure("apb: setup phase not followed by an access phase");

  a_enable_with_select :
  assert property (@(posedge clk_i) armed_q && apb_skw_penable_i |-> apb_skw_psel_i)
  else report_failure("apb: PENABLE without PSEL");

  a_request_held_until_ready :
  assert property (@(posedge clk_i) waiting |=> access_phase && $stable(request))
  else report_failure("apb: request changed before PREADY");

endmodule

bind skw_top skw_apb_checker u_skw_apb_checker (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .apb_skw_psel_i   (apb_skw_psel_i),
    .apb_skw_penable_i(apb_skw_penable_i),
    .apb_skw_pwrite_i (apb_skw_pwrite_i),
    .apb_skw_paddr_i  (apb_skw_paddr_i),
    .apb_skw_pwdata_i (apb_skw_pwdata_i),
    .apb_skw_pstrb_i  (apb_skw_pstrb_i),
    .skw_apb_pready_o (skw_apb_pready_o),
    .skw_apb_pslverr_o(skw_apb_pslverr_o)
);
