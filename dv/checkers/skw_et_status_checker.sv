// ============================================================================
// skw_et_status_checker.sv : early-termination status bit and counter
// ============================================================================
module skw_et_status_checker
  import skw_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      cap_reg_et_err,
    input logic                      reg_cnt_count_clear,
    input logic [STATUS_W-1:0]       cnt_reg_status,
    input logic [ CNT_NUM-1:0][31:0] cnt_reg_count
);
  import skw_tb_report_pkg::report_failure;

  // verilog_format: off
  localparam logic [31:0] COUNT_MAX = '1;
  // verilog_format: on

  logic        status_bit;
  logic [31:0] count;
  logic [31:0] count_next;

  assign status_bit = cnt_reg_status[ST_ET_ERR];
  assign count      = cnt_reg_count[CNT_ET_ERR];

  // a clear keeps the events of its own clock, and the count saturates
  always_comb begin
    if (reg_cnt_count_clear) begin
      count_next = 32'(cap_reg_et_err);
    end else if (cap_reg_et_err && (count != COUNT_MAX)) begin
      count_next = count + 32'd1;
    end else begin
      count_next = count;
    end
  end

  // ==========================================================================
  // Status and counter
  // ==========================================================================
  // Both are compared one clock after the event, the register stage of this
  // unit, which keeps them inside the specification's 8 clocks from the frame.
  a_et_status_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cap_reg_et_err |=> status_bit)
  else report_failure("status: early-termination error did not set ET_ERR");

  a_et_status_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      status_bit
  ) |-> $past(
      cap_reg_et_err
  ))
  else report_failure("status: ET_ERR set without an early-termination error");

  a_et_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) |-> count == $past(
      count_next
  ))
  else report_failure("status: ET_ERR_CNT differs from the early-termination errors counted");

endmodule

bind skw_regfile_counters skw_et_status_checker u_et_status_checker (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .cap_reg_et_err     (cap_reg_et_err),
    .reg_cnt_count_clear(reg_cnt_count_clear),
    .cnt_reg_status     (cnt_reg_status),
    .cnt_reg_count      (cnt_reg_count)
);
