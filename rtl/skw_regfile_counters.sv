// ============================================================================
// skw_regfile_counters.sv : status bits, event counters, diagnostics
// ============================================================================
module skw_regfile_counters
  import skw_pkg::*;
#(
    parameter int M = 16
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    // events
    input  logic [$clog2(M+1)-1:0]                cap_reg_missing,
    input  logic                                  cap_reg_et_err,
    input  logic                                  cap_reg_rot_err,
    input  logic                                  cap_reg_lock_timeout,
    input  logic                                  out_reg_overflow,
    input  logic                                  sup_reg_window_done,
    input  logic                                  sup_reg_reject,
    input  logic                                  sup_reg_hold,
    input  logic [    CAUSE_W-1:0]                sup_reg_cause,
    input  logic [      EXP_W-1:0]                sup_reg_deriv_exp,
    input  logic                                  sup_reg_deriv_pos,
    input  logic [      RES_W-1:0]                sup_reg_residue,
    input  logic [      EXP_W-1:0]                sup_reg_power_exp,
    input  logic                                  sup_reg_snapshot,
    input  logic                                  store_reg_saturate,
    input  logic                                  store_reg_rollback,
    input  logic                                  store_reg_load_done,
    input  logic                                  store_reg_load_refused,
    // register access
    input  logic [   STATUS_W-1:0]                reg_cnt_status_clear,
    input  logic                                  reg_cnt_count_clear,
    input  logic [   STATUS_W-1:0]                reg_cnt_irq_en,
    output logic [   STATUS_W-1:0]                cnt_reg_status,
    output logic [    CNT_NUM-1:0][COUNTER_W-1:0] cnt_reg_count,
    output logic [      EXP_W-1:0]                cnt_reg_deriv_exp,
    output logic                                  cnt_reg_deriv_pos,
    output logic [      RES_W-1:0]                cnt_reg_residue,
    output logic [    CAUSE_W-1:0]                cnt_reg_cause,
    output logic [      EXP_W-1:0]                cnt_reg_power_exp,
    output logic                                  skw_irq_o
);

  // a frame's missing count is the widest event
  // verilog_format: off
  localparam int INCREMENT_W = $clog2(M + 1);
  // verilog_format: on

  // ==========================================================================
  // Status and interrupt
  // ==========================================================================
  logic [STATUS_W-1:0] status_event;
  logic [STATUS_W-1:0] status_q;
  logic                irq_q;

  always_comb begin
    status_event                  = '0;
    status_event[ST_LOCK_TIMEOUT] = cap_reg_lock_timeout;
    status_event[ST_MISSING]      = (cap_reg_missing != '0);
    status_event[ST_ET_ERR]       = cap_reg_et_err;
    status_event[ST_ROT_ERR]      = cap_reg_rot_err;
    status_event[ST_OVERFLOW]     = out_reg_overflow;
    status_event[ST_WIN_DONE]     = sup_reg_window_done;
    status_event[ST_WIN_REJECT]   = sup_reg_reject;
    status_event[ST_SATURATE]     = store_reg_saturate;
    status_event[ST_LOAD_DONE]    = store_reg_load_done;
    status_event[ST_LOAD_REFUSED] = store_reg_load_refused;
    status_event[ST_ROLLBACK]     = store_reg_rollback;
    status_event[ST_SNAPSHOT]     = sup_reg_snapshot;
    status_event[ST_HOLD]         = sup_reg_hold;
  end

  // an event in the clock of its clear keeps the bit set
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
    end else begin
      status_q <= (status_q & ~reg_cnt_status_clear) | status_event;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(status_q & reg_cnt_irq_en);
    end
  end

  assign cnt_reg_status = status_q;
  assign skw_irq_o      = irq_q;

  // ==========================================================================
  // Event counters
  // ==========================================================================
  logic [CNT_NUM-1:0][INCREMENT_W-1:0] count_increment;
  logic [CNT_NUM-1:0][  COUNTER_W-1:0] count_q;

  always_comb begin
    count_increment               = '0;
    count_increment[CNT_WINDOW]   = INCREMENT_W'(sup_reg_window_done);
    count_increment[CNT_MISSING]  = cap_reg_missing;
    count_increment[CNT_ET_ERR]   = INCREMENT_W'(cap_reg_et_err);
    count_increment[CNT_ROT_ERR]  = INCREMENT_W'(cap_reg_rot_err);
    count_increment[CNT_OVERFLOW] = INCREMENT_W'(out_reg_overflow);
    count_increment[CNT_REJECT]   = INCREMENT_W'(sup_reg_reject);
    count_increment[CNT_SAT]      = INCREMENT_W'(store_reg_saturate);
    count_increment[CNT_ROLLBACK] = INCREMENT_W'(store_reg_rollback);
    count_increment[CNT_REFUSED]  = INCREMENT_W'(store_reg_load_refused);
  end

  // the events of a clearing clock are counted from zero
  for (genvar i = 0; i < CNT_NUM; i++) begin : g_counter
    logic [COUNTER_W:0] count_sum;

    assign count_sum = {1'b0, count_q[i]} + (COUNTER_W + 1)'(count_increment[i]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[i] <= '0;
      end else if (reg_cnt_count_clear) begin
        count_q[i] <= COUNTER_W'(count_increment[i]);
      end else if (count_increment[i] != '0) begin
        count_q[i] <= count_sum[COUNTER_W] ? '1 : count_sum[COUNTER_W-1:0];
      end
    end
  end

  assign cnt_reg_count = count_q;

  // ==========================================================================
  // Last window diagnostics
  // ==========================================================================
  logic [  EXP_W-1:0] diag_deriv_exp_q;
  logic               diag_deriv_pos_q;
  logic [  RES_W-1:0] diag_residue_q;
  logic [CAUSE_W-1:0] diag_cause_q;
  logic [  EXP_W-1:0] diag_power_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      diag_deriv_exp_q <= '0;
      diag_deriv_pos_q <= 1'b0;
      diag_residue_q   <= '0;
      diag_cause_q     <= '0;
      diag_power_q     <= '0;
    end else if (sup_reg_window_done) begin
      diag_deriv_exp_q <= sup_reg_deriv_exp;
      diag_deriv_pos_q <= sup_reg_deriv_pos;
      diag_residue_q   <= sup_reg_residue;
      diag_cause_q     <= sup_reg_cause;
      diag_power_q     <= sup_reg_power_exp;
    end
  end

  assign cnt_reg_deriv_exp = diag_deriv_exp_q;
  assign cnt_reg_deriv_pos = diag_deriv_pos_q;
  assign cnt_reg_residue   = diag_residue_q;
  assign cnt_reg_cause     = diag_cause_q;
  assign cnt_reg_power_exp = diag_power_q;

endmodule
