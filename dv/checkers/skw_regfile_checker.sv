// ============================================================================
// skw_regfile_checker.sv : APB slave, status and interrupt assertions
// ============================================================================
module skw_regfile_checker
  import skw_pkg::*;
#(
    parameter int M = 16,
    parameter int N = 12
) (
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input logic                                   apb_skw_psel_i,
    input logic                                   apb_skw_penable_i,
    input logic                                   apb_skw_pwrite_i,
    input logic           [     ADDR_W-1:0]       apb_skw_paddr_i,
    input logic           [           31:0]       skw_apb_prdata_o,
    input logic                                   skw_apb_pready_o,
    input logic                                   skw_apb_pslverr_o,
    input logic                                   skw_irq_o,
    input skw_sched_cfg_t                         reg_sched_cfg,
    input skw_loop_cfg_t                          reg_loop_cfg,
    input logic           [$clog2(M+1)-1:0]       cap_reg_missing,
    input logic                                   cap_reg_et_err,
    input logic                                   cap_reg_rot_err,
    input logic                                   cap_reg_lock_timeout,
    input logic                                   out_reg_overflow,
    input logic                                   sup_reg_window_done,
    input logic                                   sup_reg_reject,
    input logic                                   sup_reg_snapshot,
    input logic                                   store_reg_saturate,
    input logic                                   store_reg_rollback,
    input logic                                   store_reg_load_done,
    input logic                                   store_reg_load_refused,
    input logic           [   STATUS_W-1:0]       status_q,
    input logic           [   STATUS_W-1:0]       status_clear,
    input logic           [   STATUS_W-1:0]       irq_en_q,
    input logic                                   load_pending_q,
    input logic                                   store_reg_load_taken,
    input logic                                   load_request,
    input logic                                   count_clear,
    input logic           [            8:0][31:0] count_q
);
  import skw_tb_report_pkg::report_failure;

  localparam int LM = $clog2(M);
  localparam int CNT_NUM = 9;

  logic                completing;
  logic [STATUS_W-1:0] status_event;

  // status events in the order of the map
  assign status_event = {
    sup_reg_snapshot,
    store_reg_rollback,
    store_reg_load_refused,
    store_reg_load_done,
    store_reg_saturate,
    sup_reg_reject,
    sup_reg_window_done,
    out_reg_overflow,
    cap_reg_rot_err,
    cap_reg_et_err,
    (cap_reg_missing != '0),
    cap_reg_lock_timeout
  };
  logic completing_write;
  logic completing_read;

  assign completing       = apb_skw_psel_i && apb_skw_penable_i && skw_apb_pready_o;
  assign completing_write = completing && apb_skw_pwrite_i;
  assign completing_read  = completing && !apb_skw_pwrite_i;

  // ==========================================================================
  // Register map as the checker sees it
  // ==========================================================================
  function automatic bit is_mapped(input logic [ADDR_W-1:0] address);
    int unsigned offset;
    offset = 32'(address);
    if (address[1:0] != 2'b00) return 1'b0;
    if (offset <= 32'h020) return 1'b1;
    if ((offset >= 32'h040) && (offset <= 32'h07C)) return 1'b1;
    if ((offset >= 32'h100) && (offset < 32'h1C0)) return ((offset & 32'h3F) >> 2) < M;
    if ((offset >= 32'h200) && (offset < 32'h3C0)) return ((offset & 32'h3F) >> 2) < M;
    return 1'b0;
  endfunction

  function automatic bit is_read_only(input logic [ADDR_W-1:0] address);
    int unsigned offset;
    offset = 32'(address);
    if ((offset == 32'h000) || ((offset >= 32'h048) && (offset <= 32'h07C))) return 1'b1;
    return (offset >= 32'h200);
  endfunction

  // ==========================================================================
  // Slave response
  // ==========================================================================
  a_pready_low_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !skw_apb_pready_o)
  else report_failure("regfile: PREADY high in reset");

  a_no_wait_state :
  assert property (@(posedge clk_i) rst_ni |-> skw_apb_pready_o)
  else report_failure("regfile: wait state out of reset");

  a_pslverr_only_at_completion :
  assert property (@(posedge clk_i) skw_apb_pslverr_o |-> completing)
  else report_failure("regfile: PSLVERR outside a completing access");

  a_id_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    completing_read && (apb_skw_paddr_i == REG_ID)
    |-> !skw_apb_pslverr_o && (skw_apb_prdata_o == {ID_MAGIC, 8'(M), 8'(N)}))
  else report_failure("regfile: ID read");

  a_unmapped_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni) completing && !is_mapped(
      apb_skw_paddr_i
  ) |-> skw_apb_pslverr_o)
  else report_failure("regfile: unmapped or misaligned access without PSLVERR");

  a_read_only_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni) completing_write && is_read_only(
      apb_skw_paddr_i
  ) |-> skw_apb_pslverr_o)
  else report_failure("regfile: write to a read-only register without PSLVERR");

  a_error_read_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    completing_read && skw_apb_pslverr_o |-> (skw_apb_prdata_o == '0))
  else report_failure("regfile: failed read returned data");

  // ==========================================================================
  // Configuration changes only by a legal write and stays legal
  // ==========================================================================
  a_config_by_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$stable(
      reg_sched_cfg
  ) || !$stable(
      reg_loop_cfg
  ) || !$stable(
      irq_en_q
  ) |-> $past(
      completing_write && !skw_apb_pslverr_o
  ))
  else report_failure("regfile: configuration changed without a legal write");

  a_config_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (reg_sched_cfg.log2_l >= 5'(LOG2_L_MIN)) && (reg_sched_cfg.log2_l <= 5'(LOG2_L_MAX)) &&
    (6'(reg_sched_cfg.log2_period) + 6'(LM) <= 6'(reg_sched_cfg.log2_l)) &&
    ((32'(reg_sched_cfg.phase) >> reg_sched_cfg.log2_period) == 0) &&
    (reg_loop_cfg.skew_shift != 0) && (reg_loop_cfg.skew_shift_max >= reg_loop_cfg.skew_shift) &&
    (reg_loop_cfg.ofs_shift != 0) && (reg_loop_cfg.gain_shift != 0) &&
    (reg_loop_cfg.dexp_max >= reg_loop_cfg.dexp_min) && (reg_loop_cfg.snap_run != 0) &&
    (reg_loop_cfg.roll_run != 0) && (reg_loop_cfg.growth_shift != 0) &&
    (reg_loop_cfg.gear_run != 0))
  else report_failure("regfile: configuration holds an illegal value");

  // ==========================================================================
  // Status, interrupt and load request
  // ==========================================================================
  for (genvar i = 0; i < STATUS_W; i++) begin : g_status
    a_event_sets :
    assert property (@(posedge clk_i) disable iff (!rst_ni) status_event[i] |=> status_q[i])
    else report_failure($sformatf("regfile: STATUS bit %0d missed its event", i));

    a_sticky :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      status_q[i] && !status_clear[i] |=> status_q[i])
    else report_failure($sformatf("regfile: STATUS bit %0d fell without a clear", i));

    a_set_by_event :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !status_q[i] && !status_event[i] |=> !status_q[i])
    else report_failure($sformatf("regfile: STATUS bit %0d rose without an event", i));
  end

  a_irq_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> (skw_irq_o == $past(
      |(status_q & irq_en_q)
  )))
  else report_failure("regfile: interrupt is not the OR of enabled status");

  a_load_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_request |=> load_pending_q)
  else report_failure("regfile: LOAD did not set LOAD_PENDING");

  a_load_cleared_by_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(
      load_pending_q
  ) |-> $past(
      store_reg_load_taken
  ))
  else report_failure("regfile: LOAD_PENDING cleared without a load taken");

  for (genvar i = 0; i < CNT_NUM; i++) begin : g_count
    a_count_monotonic :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !count_clear |=> (count_q[i] >= $past(
        count_q[i]
    )))
    else report_failure($sformatf("regfile: counter %0d decreased without a clear", i));
  end

endmodule

bind skw_regfile skw_regfile_checker #(
    .M(M),
    .N(N)
) u_regfile_checker (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .apb_skw_psel_i        (apb_skw_psel_i),
    .apb_skw_penable_i     (apb_skw_penable_i),
    .apb_skw_pwrite_i      (apb_skw_pwrite_i),
    .apb_skw_paddr_i       (apb_skw_paddr_i),
    .skw_apb_prdata_o      (skw_apb_prdata_o),
    .skw_apb_pready_o      (skw_apb_pready_o),
    .skw_apb_pslverr_o     (skw_apb_pslverr_o),
    .skw_irq_o             (skw_irq_o),
    .reg_sched_cfg         (reg_sched_cfg),
    .reg_loop_cfg          (reg_loop_cfg),
    .cap_reg_missing       (cap_reg_missing),
    .cap_reg_et_err        (cap_reg_et_err),
    .cap_reg_rot_err       (cap_reg_rot_err),
    .cap_reg_lock_timeout  (cap_reg_lock_timeout),
    .out_reg_overflow      (out_reg_overflow),
    .sup_reg_window_done   (sup_reg_window_done),
    .sup_reg_reject        (sup_reg_reject),
    .sup_reg_snapshot      (sup_reg_snapshot),
    .store_reg_saturate    (store_reg_saturate),
    .store_reg_rollback    (store_reg_rollback),
    .store_reg_load_done   (store_reg_load_done),
    .store_reg_load_refused(store_reg_load_refused),
    .status_q              (cnt_reg_status),
    .status_clear          (reg_cnt_status_clear),
    .irq_en_q              (irq_en_q),
    .load_pending_q        (load_pending_q),
    .store_reg_load_taken  (store_reg_load_taken),
    .load_request          (commit_cmd && access_set_bits[0]),
    .count_clear           (reg_cnt_count_clear),
    .count_q               (cnt_reg_count)
);
