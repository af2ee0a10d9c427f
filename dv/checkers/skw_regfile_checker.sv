// ============================================================================
// skw_regfile_checker.sv : APB slave, registers, status and counters
// ============================================================================
module skw_regfile_checker
  import skw_pkg::*;
#(
    parameter int M           = 16,
    parameter int N           = 12,
    parameter bit THIRD_ORDER = 1'b0
) (
    input logic                                         clk_i,
    input logic                                         rst_ni,
    input logic                                         apb_skw_psel_i,
    input logic                                         apb_skw_penable_i,
    input logic                                         apb_skw_pwrite_i,
    input logic           [     ADDR_W-1:0]             apb_skw_paddr_i,
    input logic           [           31:0]             apb_skw_pwdata_i,
    input logic           [            3:0]             apb_skw_pstrb_i,
    input logic           [           31:0]             skw_apb_prdata_o,
    input logic                                         skw_apb_pready_o,
    input logic                                         skw_apb_pslverr_o,
    input logic                                         skw_irq_o,
    input skw_sched_cfg_t                               reg_sched_cfg,
    input skw_loop_cfg_t                                reg_loop_cfg,
    input logic                                         sched_reg_locked,
    input logic           [      ROT_W-1:0]             sched_reg_rot,
    input logic                                         sched_reg_bank,
    input logic           [$clog2(M+1)-1:0]             cap_reg_missing,
    input logic                                         cap_reg_et_err,
    input logic                                         cap_reg_rot_err,
    input logic                                         cap_reg_rot_fault,
    input logic                                         cap_reg_lock_timeout,
    input logic                                         out_reg_overflow,
    input logic                                         reg_store_load_pending,
    input logic                                         store_reg_load_taken,
    input logic           [          M-1:0][ TAU_W-1:0] reg_store_stage_skew,
    input logic           [          M-1:0][ OFS_W-1:0] reg_store_stage_ofs,
    input logic           [          M-1:0][GAIN_W-1:0] reg_store_stage_gain,
    input logic                                         store_reg_load_done,
    input logic                                         store_reg_load_refused,
    input skw_coef_t      [          M-1:0]             store_reg_snap,
    input skw_coef_t      [            1:0][     M-1:0] bank_reg_coef,
    input logic                                         sup_reg_window_done,
    input logic                                         sup_reg_reject,
    input logic                                         sup_reg_hold,
    input logic           [    CAUSE_W-1:0]             sup_reg_cause,
    input logic           [      EXP_W-1:0]             sup_reg_deriv_exp,
    input logic                                         sup_reg_deriv_pos,
    input logic           [      RES_W-1:0]             sup_reg_residue,
    input logic           [      EXP_W-1:0]             sup_reg_power_exp,
    input logic           [     GEAR_W-1:0]             sup_reg_gear,
    input logic                                         sup_reg_snapshot,
    input logic                                         store_reg_saturate,
    input logic                                         store_reg_rollback
);
  import skw_tb_report_pkg::report_failure;

  // The checker keeps its own copy of the register map, written only from the APB ports and
  // the event inputs, and compares every completed access and every configuration output
  // with it.

  // verilog_format: off
  localparam int LM          = $clog2(M);
  localparam int MISS_W      = $clog2(M + 1);
  localparam int CONFIG_NUM  = 9;

  // configuration words in map order
  localparam int CFG_CTRL    = 0;
  localparam int CFG_WINDOW  = 1;
  localparam int CFG_INTV    = 2;
  localparam int CFG_STEP    = 3;
  localparam int CFG_REJECT  = 4;
  localparam int CFG_CLIP    = 5;
  localparam int CFG_SUPV    = 6;
  localparam int CFG_AGREE   = 7;
  localparam int CFG_IRQ_EN  = 8;

  localparam logic [CONFIG_NUM-1:0][31:0] CONFIG_MASK = {
    32'h0000_1FFF,
    32'h0000_00FF,
    32'hF70F_0F0F,
    32'h0001_FFFF,
    32'h003F_3F3F,
    32'h0F0F_0F0F,
    32'hFFFF_001F,
    32'h0000_001F,
    32'h0000_001F
  };

  localparam logic [CONFIG_NUM-1:0][31:0] CONFIG_RESET = {
    32'h0000_0000,
    32'h0000_0021,
    32'h1203_0402,
    32'h0000_0040,
    32'h003F_0800 | 32'(2 * N - 14),
    32'h0202_0C01,
    32'(13 - LM),
    32'h0000_000D,
    32'h0000_000F
  };
  // verilog_format: on

  // ==========================================================================
  // Access phases as seen at the ports
  // ==========================================================================
  logic sample;
  logic completing;
  logic completing_write;
  logic completing_read;

  assign sample           = apb_skw_psel_i && !skw_apb_pready_o && rst_ni;
  assign completing       = apb_skw_psel_i && apb_skw_penable_i && skw_apb_pready_o;
  assign completing_write = completing && apb_skw_pwrite_i;
  assign completing_read  = completing && !apb_skw_pwrite_i;

  // ==========================================================================
  // Register map model
  // ==========================================================================
  logic [CONFIG_NUM-1:0][31:0] config_q;
  logic [         M-1:0][31:0] stage_skew_q;
  logic [         M-1:0][31:0] stage_ofs_q;
  logic [         M-1:0][31:0] stage_gain_q;
  logic [  STATUS_W-1:0]       status_q;
  logic [   CNT_NUM-1:0][31:0] count_model_q;
  logic                        load_pending_q;
  logic [     EXP_W-1:0]       diag_deriv_exp_q;
  logic                        diag_deriv_pos_q;
  logic [     RES_W-1:0]       diag_residue_q;
  logic [   CAUSE_W-1:0]       diag_cause_q;
  logic [     EXP_W-1:0]       diag_power_q;

  function automatic logic [31:0] strobe_mask(input logic [3:0] strobe);
    return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
  endfunction

  function automatic bit fits_signed(input logic [31:0] value, input int width);
    longint as_signed;
    as_signed = longint'($signed(value));
    return (as_signed >= -(longint'(1) << (width - 1))) &&
        (as_signed < (longint'(1) << (width - 1)));
  endfunction

  // configuration word index of an address, -1 for any other address
  function automatic int config_index(input logic [ADDR_W-1:0] address);
    case (address)
      REG_CTRL:     return CFG_CTRL;
      REG_WINDOW:   return CFG_WINDOW;
      REG_INTV:     return CFG_INTV;
      REG_STEP:     return CFG_STEP;
      REG_REJECT:   return CFG_REJECT;
      REG_CLIP_MAX: return CFG_CLIP;
      REG_SUPV:     return CFG_SUPV;
      REG_AGREE:    return CFG_AGREE;
      REG_IRQ_EN:   return CFG_IRQ_EN;
      default:      return -1;
    endcase
  endfunction

  // array block of an address: 0 to 2 staging, 3 to 6 ACT, 7 to 9 snapshot,
  // 10 ACT_SKEW3 where the build lists it, -1 otherwise
  function automatic int array_block(input logic [ADDR_W-1:0] address);
    int offset;
    int last;
    offset = int'(address);
    last   = THIRD_ORDER ? 'h400 : 'h3C0;
    if ((offset < 'h100) || (offset >= last) || ((offset >= 'h1C0) && (offset < 'h200))) begin
      return -1;
    end
    if (((offset % 'h40) / 4) >= M) return -1;
    return (offset < 'h200) ? (offset - 'h100) / 'h40 : 3 + (offset - 'h200) / 'h40;
  endfunction

  function automatic bit is_mapped(input logic [ADDR_W-1:0] address);
    int offset;
    offset = int'(address);
    if (address[1:0] != 2'b00) return 1'b0;
    if (offset <= 'h024) return 1'b1;
    if ((offset >= 'h040) && (offset <= 'h07C)) return 1'b1;
    return array_block(address) >= 0;
  endfunction

  function automatic bit is_writable(input logic [ADDR_W-1:0] address);
    if ((config_index(address) >= 0) || (address == REG_CMD) || (address == REG_STATUS)) begin
      return 1'b1;
    end
    return (array_block(address) >= 0) && (array_block(address) <= 2);
  endfunction

  // field ranges of the map, judged on the merged word
  function automatic bit is_legal(input logic [ADDR_W-1:0] address, input logic [31:0] value);
    int log2_l;
    int log2_period;
    int skew_shift;
    log2_l      = int'(config_q[CFG_WINDOW][4:0]);
    log2_period = int'(config_q[CFG_INTV][4:0]);
    case (address)
      REG_WINDOW: begin
        return (int'(value[4:0]) >= LOG2_L_MIN) && (int'(value[4:0]) <= LOG2_L_MAX) &&
            (int'(value[4:0]) >= log2_period + LM);
      end
      REG_INTV: begin
        return (int'(value[4:0]) >= 2) && (int'(value[4:0]) + LM <= log2_l) &&
            (int'(value[31:16]) < (1 << int'(value[4:0])));
      end
      REG_STEP: begin
        skew_shift = int'(value[3:0]);
        return (skew_shift >= 1) && (int'(value[11:8]) >= skew_shift) &&
            (value[19:16] != 4'd0) && (value[27:24] != 4'd0);
      end
      REG_REJECT: return value[21:16] >= value[13:8];
      REG_SUPV: begin
        return (value[11:8] != 4'd0) && (value[19:16] != 4'd0) && (value[26:24] != 3'd0) &&
            (value[31:28] != 4'd0);
      end
      default: ;
    endcase
    case (array_block(
        address
    ))
      0:       return fits_signed(value, TAU_W);
      1:       return fits_signed(value, OFS_W);
      2:       return fits_signed(value, GAIN_W);
      default: return 1'b1;
    endcase
  endfunction

  // current value of a word, the ACT arrays from the bank of this clock
  function automatic logic [31:0] read_word(input logic [ADDR_W-1:0] address);
    int        index;
    // tau1 of the banks and tau1, tau2, tau3 of the snapshot are not readable
    /* verilator lint_off UNUSEDSIGNAL */
    skw_coef_t active;
    skw_coef_t snapshot;
    /* verilator lint_on UNUSEDSIGNAL */
    index    = int'(address[2+:LM]);
    active   = bank_reg_coef[sched_reg_bank][index];
    snapshot = store_reg_snap[index];
    if (config_index(address) >= 0) return config_q[config_index(address)];
    case (address)
      REG_ID:           return {ID_MAGIC, 8'(M), 8'(N)};
      REG_STATUS:       return 32'(status_q);
      REG_STATE: begin
        return 32'(sched_reg_locked) | (32'(reg_store_load_pending) << 1) |
            (32'(sched_reg_bank) << 2) | (32'(cap_reg_rot_fault) << 3) |
            (32'(sched_reg_rot) << 4) | (32'(sup_reg_gear) << 8);
      end
      REG_WINDOW_CNT:   return count_model_q[CNT_WINDOW];
      REG_MISSING_CNT:  return count_model_q[CNT_MISSING];
      REG_ET_ERR_CNT:   return count_model_q[CNT_ET_ERR];
      REG_ROT_ERR_CNT:  return count_model_q[CNT_ROT_ERR];
      REG_OVERFLOW_CNT: return count_model_q[CNT_OVERFLOW];
      REG_REJECT_CNT:   return count_model_q[CNT_REJECT];
      REG_SAT_CNT:      return count_model_q[CNT_SAT];
      REG_ROLLBACK_CNT: return count_model_q[CNT_ROLLBACK];
      REG_REFUSED_CNT:  return count_model_q[CNT_REFUSED];
      REG_DIAG_DERIV:   return 32'(diag_deriv_exp_q) | (32'(diag_deriv_pos_q) << 8);
      REG_DIAG_RESIDUE: return 32'(diag_residue_q);
      REG_DIAG_CAUSE:   return 32'(diag_cause_q);
      REG_DIAG_POWER:   return 32'(diag_power_q);
      default:          ;
    endcase
    case (array_block(
        address
    ))
      0:       return stage_skew_q[index];
      1:       return stage_ofs_q[index];
      2:       return stage_gain_q[index];
      3:       return 32'($signed(active.tau));
      4:       return 32'(active.tau2);
      5:       return 32'($signed(active.ofs));
      6:       return 32'($signed(active.gain));
      7:       return 32'($signed(snapshot.tau));
      8:       return 32'($signed(snapshot.ofs));
      9:       return 32'($signed(snapshot.gain));
      10:      return 32'($signed(active.tau3));
      default: return '0;
    endcase
  endfunction

  // ==========================================================================
  // Expected response, taken where the slave samples its own
  // ==========================================================================
  logic [31:0] request_merged;
  logic        request_error;
  logic        expected_error_q;
  logic [31:0] expected_rdata_q;

  always_comb begin
    request_merged = (apb_skw_pwdata_i & strobe_mask(apb_skw_pstrb_i)) |
        (read_word(apb_skw_paddr_i) & ~strobe_mask(apb_skw_pstrb_i));
    request_error = !is_mapped(apb_skw_paddr_i) ||
        (apb_skw_pwrite_i &&
         !(is_writable(apb_skw_paddr_i) && is_legal(apb_skw_paddr_i, request_merged)));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_error_q <= 1'b0;
      expected_rdata_q <= '0;
    end else if (sample) begin
      expected_error_q <= request_error;
      expected_rdata_q <= (apb_skw_pwrite_i || request_error) ? '0 : read_word(apb_skw_paddr_i);
    end
  end

  // ==========================================================================
  // Model updates
  // ==========================================================================
  logic                            commit;
  logic [STATUS_W-1:0]             commit_set_bits;
  logic [STATUS_W-1:0]             status_event;
  logic [ CNT_NUM-1:0][MISS_W-1:0] count_increment;
  logic                            count_clear;

  assign commit          = completing_write && !expected_error_q;
  assign commit_set_bits = STATUS_W'(apb_skw_pwdata_i & strobe_mask(apb_skw_pstrb_i));
  assign count_clear     = commit && (apb_skw_paddr_i == REG_CMD) && commit_set_bits[1];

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

    count_increment               = '0;
    count_increment[CNT_WINDOW]   = MISS_W'(sup_reg_window_done);
    count_increment[CNT_MISSING]  = cap_reg_missing;
    count_increment[CNT_ET_ERR]   = MISS_W'(cap_reg_et_err);
    count_increment[CNT_ROT_ERR]  = MISS_W'(cap_reg_rot_err);
    count_increment[CNT_OVERFLOW] = MISS_W'(out_reg_overflow);
    count_increment[CNT_REJECT]   = MISS_W'(sup_reg_reject);
    count_increment[CNT_SAT]      = MISS_W'(store_reg_saturate);
    count_increment[CNT_ROLLBACK] = MISS_W'(store_reg_rollback);
    count_increment[CNT_REFUSED]  = MISS_W'(store_reg_load_refused);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      config_q     <= CONFIG_RESET;
      stage_skew_q <= '0;
      stage_ofs_q  <= '0;
      stage_gain_q <= '0;
    end else if (commit) begin
      if (config_index(apb_skw_paddr_i) >= 0) begin
        config_q[config_index(apb_skw_paddr_i)] <= request_merged &
            CONFIG_MASK[config_index(apb_skw_paddr_i)];
      end
      case (array_block(
          apb_skw_paddr_i
      ))
        0:       stage_skew_q[apb_skw_paddr_i[2+:LM]] <= request_merged;
        1:       stage_ofs_q[apb_skw_paddr_i[2+:LM]] <= request_merged;
        2:       stage_gain_q[apb_skw_paddr_i[2+:LM]] <= request_merged;
        default: ;
      endcase
    end
  end

  // an event in the clock of its clear keeps the bit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
    end else if (commit && (apb_skw_paddr_i == REG_STATUS)) begin
      status_q <= (status_q & ~commit_set_bits) | status_event;
    end else begin
      status_q <= status_q | status_event;
    end
  end

  // counters saturate, and a clear keeps the events of its own clock
  for (genvar i = 0; i < CNT_NUM; i++) begin : g_count
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_model_q[i] <= '0;
      end else if (count_clear) begin
        count_model_q[i] <= 32'(count_increment[i]);
      end else if (longint'(count_model_q[i]) + longint'(count_increment[i]) > 64'hFFFF_FFFF) begin
        count_model_q[i] <= '1;
      end else begin
        count_model_q[i] <= count_model_q[i] + 32'(count_increment[i]);
      end
    end
  end

  // a LOAD in the clock that takes the pending load stays pending
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_pending_q <= 1'b0;
    end else if (commit && (apb_skw_paddr_i == REG_CMD) && commit_set_bits[0]) begin
      load_pending_q <= 1'b1;
    end else if (store_reg_load_taken) begin
      load_pending_q <= 1'b0;
    end
  end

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

  // ==========================================================================
  // Outputs the model predicts
  // ==========================================================================
  skw_sched_cfg_t expected_sched_cfg;
  skw_loop_cfg_t  expected_loop_cfg;
  logic           irq_expected;

  always_comb begin
    expected_sched_cfg = '{
        log2_l: config_q[CFG_WINDOW][4:0],
        log2_period: config_q[CFG_INTV][4:0],
        phase: config_q[CFG_INTV][31:16],
        intv_en: config_q[CFG_CTRL][3]
    };
    expected_loop_cfg = '{
        skew_en: config_q[CFG_CTRL][0],
        ofs_en: config_q[CFG_CTRL][1],
        gain_en: config_q[CFG_CTRL][2],
        freeze: config_q[CFG_CTRL][4],
        skew_shift: config_q[CFG_STEP][3:0],
        skew_shift_max: config_q[CFG_STEP][11:8],
        ofs_shift: config_q[CFG_STEP][19:16],
        gain_shift: config_q[CFG_STEP][27:24],
        pwr_min_exp: config_q[CFG_REJECT][5:0],
        dexp_min: config_q[CFG_REJECT][13:8],
        dexp_max: config_q[CFG_REJECT][21:16],
        clip_max: config_q[CFG_CLIP][16:0],
        ref_shift: config_q[CFG_SUPV][3:0],
        snap_run: config_q[CFG_SUPV][11:8],
        roll_run: config_q[CFG_SUPV][19:16],
        growth_shift: config_q[CFG_SUPV][26:24],
        gear_run: config_q[CFG_SUPV][31:28],
        agree_shift: config_q[CFG_AGREE][3:0],
        hold_limit: config_q[CFG_AGREE][7:4]
    };
    irq_expected = |(status_q & config_q[CFG_IRQ_EN][STATUS_W-1:0]);
  end

  // ==========================================================================
  // Slave response
  // ==========================================================================
  a_pready_low_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !skw_apb_pready_o)
  else report_failure("regfile: PREADY high in reset");

  a_pready_after_sample :
  assert property (@(posedge clk_i) disable iff (!rst_ni) skw_apb_pready_o == $past(
      apb_skw_psel_i && !skw_apb_pready_o && rst_ni
  ))
  else report_failure("regfile: PREADY not high exactly in the clock after a sampled access");

  a_no_wait_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_skw_psel_i && !apb_skw_penable_i && !skw_apb_pready_o |=> skw_apb_pready_o)
  else report_failure("regfile: wait state after a setup clock out of reset");

  a_pslverr_only_at_completion :
  assert property (@(posedge clk_i) skw_apb_pslverr_o |-> completing)
  else report_failure("regfile: PSLVERR outside a completing access");

  a_response_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    completing |-> (skw_apb_pslverr_o == expected_error_q))
  else report_failure("regfile: PSLVERR differs from the register map");

  a_response_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    completing |-> (skw_apb_prdata_o == expected_rdata_q))
  else report_failure("regfile: PRDATA differs from the state at the end of the setup clock");

  a_write_data_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    completing_write || (completing_read && skw_apb_pslverr_o) |-> (skw_apb_prdata_o == '0))
  else report_failure("regfile: PRDATA not zero in a write or failed access");

  // ==========================================================================
  // tau3 readback
  // ==========================================================================
  // Where the build lists ACT_SKEW3, a read returns tau3 of the bank active in
  // its setup clock. Elsewhere the address gets PSLVERR.
  logic        skew3_read_q;
  logic        skew3_listed_q;
  logic [31:0] skew3_value_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skew3_read_q   <= 1'b0;
      skew3_listed_q <= 1'b0;
      skew3_value_q  <= '0;
    end else if (sample) begin
      skew3_read_q <= !apb_skw_pwrite_i && (apb_skw_paddr_i[1:0] == 2'b00) &&
          (apb_skw_paddr_i[ADDR_W-1:6] == REG_ACT_SKEW3[ADDR_W-1:6]);
      skew3_listed_q <= THIRD_ORDER && (int'(apb_skw_paddr_i[5:2]) < M);
      skew3_value_q <= 32'($signed(bank_reg_coef[sched_reg_bank][apb_skw_paddr_i[2+:LM]].tau3));
    end
  end

  a_act_skew3_readback :
  assert property (@(posedge clk_i) disable iff (!rst_ni) completing_read && skew3_read_q |->
    (skw_apb_pslverr_o == !skew3_listed_q) &&
    (skw_apb_prdata_o == (skew3_listed_q ? skew3_value_q : '0)))
  else report_failure("regfile: ACT_SKEW3 read is not tau3 of the bank active in its setup clock");

  // ==========================================================================
  // Configuration, staging and load request at the unit ports
  // ==========================================================================
  a_config_ports :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (reg_sched_cfg == expected_sched_cfg) && (reg_loop_cfg == expected_loop_cfg))
  else report_failure("regfile: configuration output differs from the written registers");

  a_config_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (reg_sched_cfg.log2_l >= 5'(LOG2_L_MIN)) && (reg_sched_cfg.log2_l <= 5'(LOG2_L_MAX)) &&
    (reg_sched_cfg.log2_period >= 5'd2) &&
    (6'(reg_sched_cfg.log2_period) + 6'(LM) <= 6'(reg_sched_cfg.log2_l)) &&
    ((32'(reg_sched_cfg.phase) >> reg_sched_cfg.log2_period) == 0) &&
    (reg_loop_cfg.skew_shift != 0) && (reg_loop_cfg.skew_shift_max >= reg_loop_cfg.skew_shift) &&
    (reg_loop_cfg.ofs_shift != 0) && (reg_loop_cfg.gain_shift != 0) &&
    (reg_loop_cfg.dexp_max >= reg_loop_cfg.dexp_min) && (reg_loop_cfg.snap_run != 0) &&
    (reg_loop_cfg.roll_run != 0) && (reg_loop_cfg.growth_shift != 0) &&
    (reg_loop_cfg.gear_run != 0))
  else report_failure("regfile: configuration holds an illegal value");

  for (genvar m = 0; m < M; m++) begin : g_stage
    a_stage_ports :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (32'($signed(
        reg_store_stage_skew[m]
    )) == stage_skew_q[m]) && (32'($signed(
        reg_store_stage_ofs[m]
    )) == stage_ofs_q[m]) && (32'($signed(
        reg_store_stage_gain[m]
    )) == stage_gain_q[m]))
    else report_failure($sformatf("regfile: staging entry %0d differs from its writes", m));
  end

  a_load_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reg_store_load_pending == load_pending_q)
  else report_failure("regfile: LOAD_PENDING differs from the LOAD writes and loads taken");

  // ==========================================================================
  // Interrupt
  // ==========================================================================
  a_irq_low_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !skw_irq_o)
  else report_failure("regfile: interrupt high in reset");

  a_irq_within_one_clock :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (skw_irq_o == irq_expected) || (skw_irq_o == $past(
      irq_expected
  )))
  else report_failure("regfile: interrupt is not the OR of enabled status within one clock");

  a_irq_settled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $stable(
      irq_expected
  ) |-> (skw_irq_o == irq_expected))
  else report_failure("regfile: interrupt differs from a settled OR of enabled status");

endmodule

bind skw_regfile skw_regfile_checker #(
    .M          (M),
    .N          (N),
    .THIRD_ORDER(THIRD_ORDER)
) u_regfile_checker (
    .clk_i                 (clk_i),
    .rst_ni                (rst_ni),
    .apb_skw_psel_i        (apb_skw_psel_i),
    .apb_skw_penable_i     (apb_skw_penable_i),
    .apb_skw_pwrite_i      (apb_skw_pwrite_i),
    .apb_skw_paddr_i       (apb_skw_paddr_i),
    .apb_skw_pwdata_i      (apb_skw_pwdata_i),
    .apb_skw_pstrb_i       (apb_skw_pstrb_i),
    .skw_apb_prdata_o      (skw_apb_prdata_o),
    .skw_apb_pready_o      (skw_apb_pready_o),
    .skw_apb_pslverr_o     (skw_apb_pslverr_o),
    .skw_irq_o             (skw_irq_o),
    .reg_sched_cfg         (reg_sched_cfg),
    .reg_loop_cfg          (reg_loop_cfg),
    .sched_reg_locked      (sched_reg_locked),
    .sched_reg_rot         (sched_reg_rot),
    .sched_reg_bank        (sched_reg_bank),
    .cap_reg_missing       (cap_reg_missing),
    .cap_reg_et_err        (cap_reg_et_err),
    .cap_reg_rot_err       (cap_reg_rot_err),
    .cap_reg_rot_fault     (cap_reg_rot_fault),
    .cap_reg_lock_timeout  (cap_reg_lock_timeout),
    .out_reg_overflow      (out_reg_overflow),
    .reg_store_load_pending(reg_store_load_pending),
    .store_reg_load_taken  (store_reg_load_taken),
    .reg_store_stage_skew  (reg_store_stage_skew),
    .reg_store_stage_ofs   (reg_store_stage_ofs),
    .reg_store_stage_gain  (reg_store_stage_gain),
    .store_reg_load_done   (store_reg_load_done),
    .store_reg_load_refused(store_reg_load_refused),
    .store_reg_snap        (store_reg_snap),
    .bank_reg_coef         (bank_reg_coef),
    .sup_reg_window_done   (sup_reg_window_done),
    .sup_reg_reject        (sup_reg_reject),
    .sup_reg_hold          (sup_reg_hold),
    .sup_reg_cause         (sup_reg_cause),
    .sup_reg_deriv_exp     (sup_reg_deriv_exp),
    .sup_reg_deriv_pos     (sup_reg_deriv_pos),
    .sup_reg_residue       (sup_reg_residue),
    .sup_reg_power_exp     (sup_reg_power_exp),
    .sup_reg_gear          (sup_reg_gear),
    .sup_reg_snapshot      (sup_reg_snapshot),
    .store_reg_saturate    (store_reg_saturate),
    .store_reg_rollback    (store_reg_rollback)
);
