// ============================================================================
// skw_regfile.sv : APB4 register file, status and interrupt
// ============================================================================
module skw_regfile
  import skw_pkg::*;
#(
    parameter int M = 16,
    parameter int N = 12
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    // APB4 slave
    input  logic                                         apb_skw_psel_i,
    input  logic                                         apb_skw_penable_i,
    input  logic                                         apb_skw_pwrite_i,
    input  logic           [     ADDR_W-1:0]             apb_skw_paddr_i,
    input  logic           [           31:0]             apb_skw_pwdata_i,
    input  logic           [            3:0]             apb_skw_pstrb_i,
    output logic           [           31:0]             skw_apb_prdata_o,
    output logic                                         skw_apb_pready_o,
    output logic                                         skw_apb_pslverr_o,
    output logic                                         skw_irq_o,
    // configuration
    output skw_sched_cfg_t                               reg_sched_cfg,
    output skw_loop_cfg_t                                reg_loop_cfg,
    // scheduler and capture
    input  logic                                         sched_reg_locked,
    input  logic           [      ROT_W-1:0]             sched_reg_rot,
    input  logic                                         sched_reg_bank,
    input  logic           [$clog2(M+1)-1:0]             cap_reg_missing,
    input  logic                                         cap_reg_et_err,
    input  logic                                         cap_reg_rot_err,
    input  logic                                         cap_reg_rot_fault,
    input  logic                                         cap_reg_lock_timeout,
    input  logic                                         out_reg_overflow,
    // coefficient store and banks
    output logic                                         reg_store_load_pending,
    input  logic                                         store_reg_load_taken,
    output logic           [          M-1:0][ TAU_W-1:0] reg_store_stage_skew,
    output logic           [          M-1:0][ OFS_W-1:0] reg_store_stage_ofs,
    output logic           [          M-1:0][GAIN_W-1:0] reg_store_stage_gain,
    input  logic                                         store_reg_load_done,
    input  logic                                         store_reg_load_refused,
    // tau1 of the banks and tau1, tau2 of the snapshot are not readable registers
    /* verilator lint_off UNUSEDSIGNAL */
    input  skw_coef_t      [          M-1:0]             store_reg_snap,
    input  skw_coef_t      [            1:0][     M-1:0] bank_reg_coef,
    /* verilator lint_on UNUSEDSIGNAL */
    // loop results
    input  logic                                         sup_reg_window_done,
    input  logic                                         sup_reg_reject,
    input  logic                                         sup_reg_hold,
    input  logic           [    CAUSE_W-1:0]             sup_reg_cause,
    input  logic           [      EXP_W-1:0]             sup_reg_deriv_exp,
    input  logic                                         sup_reg_deriv_pos,
    input  logic           [      RES_W-1:0]             sup_reg_residue,
    input  logic           [      EXP_W-1:0]             sup_reg_power_exp,
    input  logic           [     GEAR_W-1:0]             sup_reg_gear,
    input  logic                                         sup_reg_snapshot,
    input  logic                                         store_reg_saturate,
    input  logic                                         store_reg_rollback
);

  // ==========================================================================
  // Map constants
  // ==========================================================================
  // verilog_format: off
  localparam int LM      = $clog2(M);
  localparam int DATA_W  = 32;
  localparam int WORD_W  = ADDR_W - 2;
  localparam int BLOCK_W = ADDR_W - 6;

  // field positions
  localparam int CTRL_SKEW_EN        = 0;
  localparam int CTRL_OFS_EN         = 1;
  localparam int CTRL_GAIN_EN        = 2;
  localparam int CTRL_INTV_EN        = 3;
  localparam int CTRL_FREEZE         = 4;
  localparam int CMD_LOAD            = 0;
  localparam int CMD_CLEAR           = 1;
  localparam int WINDOW_LOG2_L       = 0;
  localparam int INTV_LOG2_PERIOD    = 0;
  localparam int INTV_PHASE          = 16;
  localparam int STEP_SKEW_SHIFT     = 0;
  localparam int STEP_SKEW_SHIFT_MAX = 8;
  localparam int STEP_OFS_SHIFT      = 16;
  localparam int STEP_GAIN_SHIFT     = 24;
  localparam int REJECT_PWR_MIN_EXP  = 0;
  localparam int REJECT_DEXP_MIN     = 8;
  localparam int REJECT_DEXP_MAX     = 16;
  localparam int SUPV_REF_SHIFT      = 0;
  localparam int SUPV_SNAP_RUN       = 8;
  localparam int SUPV_ROLL_RUN       = 16;
  localparam int SUPV_GROWTH_SHIFT   = 24;
  localparam int SUPV_GEAR_RUN       = 28;
  localparam int AGREE_SHIFT_FIELD   = 0;
  localparam int STATE_LOCKED        = 0;
  localparam int STATE_LOAD_PENDING  = 1;
  localparam int STATE_BANK          = 2;
  localparam int STATE_ROT_FAULT     = 3;
  localparam int STATE_ROT           = 4;
  localparam int STATE_GEAR          = 8;
  localparam int DIAG_DERIV_POS      = 8;

  // field limits that the field width does not give
  localparam int LOG2_PERIOD_MIN     = 2;
  // verilog_format: on

  localparam skw_sched_cfg_t SCHED_CFG_RESET = '{
      log2_l: 5'(LOG2_L_RESET),
      log2_period: 5'(LOG2_L_RESET - LM),
      phase: '0,
      intv_en: 1'b1
  };

  localparam skw_loop_cfg_t LOOP_CFG_RESET = '{
      skew_en: 1'b1,
      ofs_en: 1'b1,
      gain_en: 1'b1,
      freeze: 1'b0,
      skew_shift: 4'd1,
      skew_shift_max: 4'd12,
      ofs_shift: 4'd2,
      gain_shift: 4'd2,
      pwr_min_exp: 6'(2 * N - 14),
      dexp_min: 6'd8,
      dexp_max: 6'd63,
      clip_max: 17'd64,
      ref_shift: 4'd2,
      snap_run: 4'd4,
      roll_run: 4'd3,
      growth_shift: 3'd2,
      gear_run: 4'd1,
      agree_shift: 4'd1
  };

  // ==========================================================================
  // Register state
  // ==========================================================================
  skw_sched_cfg_t                            sched_cfg_q;
  skw_loop_cfg_t                             loop_cfg_q;
  logic           [       M-1:0][ TAU_W-1:0] stage_skew_q;
  logic           [       M-1:0][ OFS_W-1:0] stage_ofs_q;
  logic           [       M-1:0][GAIN_W-1:0] stage_gain_q;
  logic           [STATUS_W-1:0]             irq_en_q;
  logic                                      load_pending_q;
  logic           [STATUS_W-1:0]             cnt_reg_status;
  logic           [ CNT_NUM-1:0][DATA_W-1:0] cnt_reg_count;
  logic           [   EXP_W-1:0]             cnt_reg_deriv_exp;
  logic                                      cnt_reg_deriv_pos;
  logic           [   RES_W-1:0]             cnt_reg_residue;
  logic           [ CAUSE_W-1:0]             cnt_reg_cause;
  logic           [   EXP_W-1:0]             cnt_reg_power_exp;

  // ==========================================================================
  // Register words as read
  // ==========================================================================
  logic           [  DATA_W-1:0]             ctrl_word;
  logic           [  DATA_W-1:0]             window_word;
  logic           [  DATA_W-1:0]             intv_word;
  logic           [  DATA_W-1:0]             step_word;
  logic           [  DATA_W-1:0]             reject_word;
  logic           [  DATA_W-1:0]             clip_word;
  logic           [  DATA_W-1:0]             supv_word;
  logic           [  DATA_W-1:0]             agree_word;
  logic           [  DATA_W-1:0]             status_word;
  logic           [  DATA_W-1:0]             irq_en_word;
  logic           [  DATA_W-1:0]             state_word;
  logic           [  DATA_W-1:0]             deriv_word;

  always_comb begin
    ctrl_word                          = '0;
    ctrl_word[CTRL_SKEW_EN]            = loop_cfg_q.skew_en;
    ctrl_word[CTRL_OFS_EN]             = loop_cfg_q.ofs_en;
    ctrl_word[CTRL_GAIN_EN]            = loop_cfg_q.gain_en;
    ctrl_word[CTRL_INTV_EN]            = sched_cfg_q.intv_en;
    ctrl_word[CTRL_FREEZE]             = loop_cfg_q.freeze;

    window_word                        = '0;
    window_word[WINDOW_LOG2_L+:5]      = sched_cfg_q.log2_l;

    intv_word                          = '0;
    intv_word[INTV_LOG2_PERIOD+:5]     = sched_cfg_q.log2_period;
    intv_word[INTV_PHASE+:16]          = sched_cfg_q.phase;

    step_word                          = '0;
    step_word[STEP_SKEW_SHIFT+:4]      = loop_cfg_q.skew_shift;
    step_word[STEP_SKEW_SHIFT_MAX+:4]  = loop_cfg_q.skew_shift_max;
    step_word[STEP_OFS_SHIFT+:4]       = loop_cfg_q.ofs_shift;
    step_word[STEP_GAIN_SHIFT+:4]      = loop_cfg_q.gain_shift;

    reject_word                        = '0;
    reject_word[REJECT_PWR_MIN_EXP+:6] = loop_cfg_q.pwr_min_exp;
    reject_word[REJECT_DEXP_MIN+:6]    = loop_cfg_q.dexp_min;
    reject_word[REJECT_DEXP_MAX+:6]    = loop_cfg_q.dexp_max;

    clip_word                          = '0;
    clip_word[16:0]                    = loop_cfg_q.clip_max;

    supv_word                          = '0;
    supv_word[SUPV_REF_SHIFT+:4]       = loop_cfg_q.ref_shift;
    supv_word[SUPV_SNAP_RUN+:4]        = loop_cfg_q.snap_run;
    supv_word[SUPV_ROLL_RUN+:4]        = loop_cfg_q.roll_run;
    supv_word[SUPV_GROWTH_SHIFT+:3]    = loop_cfg_q.growth_shift;
    supv_word[SUPV_GEAR_RUN+:4]        = loop_cfg_q.gear_run;

    agree_word                         = '0;
    agree_word[AGREE_SHIFT_FIELD+:4]   = loop_cfg_q.agree_shift;

    status_word                        = DATA_W'(cnt_reg_status);
    irq_en_word                        = DATA_W'(irq_en_q);

    state_word                         = '0;
    state_word[STATE_LOCKED]           = sched_reg_locked;
    state_word[STATE_LOAD_PENDING]     = load_pending_q;
    state_word[STATE_BANK]             = sched_reg_bank;
    state_word[STATE_ROT_FAULT]        = cap_reg_rot_fault;
    state_word[STATE_ROT+:ROT_W]       = sched_reg_rot;
    state_word[STATE_GEAR+:GEAR_W]     = sup_reg_gear;

    deriv_word                         = '0;
    deriv_word[EXP_W-1:0]              = cnt_reg_deriv_exp;
    deriv_word[DIAG_DERIV_POS]         = cnt_reg_deriv_pos;
  end

  function automatic logic [DATA_W-1:0] merge_word(input logic [DATA_W-1:0] current,
                                                   input logic [DATA_W-1:0] data,
                                                   input logic [DATA_W-1:0] byte_mask);
    return (data & byte_mask) | (current & ~byte_mask);
  endfunction

  function automatic logic [DATA_W-1:0] expand_strobe(input logic [3:0] strobe);
    return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
  endfunction

  function automatic logic fits_signed(input logic [DATA_W-1:0] value, input int width);
    logic signed [DATA_W-1:0] upper;
    upper = $signed(value) >>> (width - 1);
    return (upper == '0) || (upper == '1);
  endfunction

  // ==========================================================================
  // Setup phase decode
  // ==========================================================================
  logic      [ WORD_W-1:0] setup_word;
  logic      [BLOCK_W-1:0] setup_block;
  logic      [     LM-1:0] setup_index;
  logic                    setup_entry_ok;
  logic      [ DATA_W-1:0] setup_byte_mask;
  logic      [ DATA_W-1:0] setup_stage_skew;
  logic      [ DATA_W-1:0] setup_stage_ofs;
  logic      [ DATA_W-1:0] setup_stage_gain;
  logic                    setup_mapped;
  logic                    setup_writable;
  logic                    setup_legal;
  logic                    setup_error;
  // tau1 of the active bank is not a readable register
  /* verilator lint_off UNUSEDSIGNAL */
  skw_coef_t               setup_act_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [ DATA_W-1:0] setup_rdata;

  assign setup_word       = apb_skw_paddr_i[ADDR_W-1:2];
  assign setup_block      = apb_skw_paddr_i[ADDR_W-1:6];
  assign setup_index      = apb_skw_paddr_i[2+:LM];
  assign setup_byte_mask  = expand_strobe(apb_skw_pstrb_i);
  assign setup_stage_skew = DATA_W'($signed(stage_skew_q[setup_index]));
  assign setup_stage_ofs  = DATA_W'($signed(stage_ofs_q[setup_index]));
  assign setup_stage_gain = DATA_W'($signed(stage_gain_q[setup_index]));
  assign setup_act_entry  = bank_reg_coef[sched_reg_bank][setup_index];

  if (LM < 4) begin : g_entry_check
    assign setup_entry_ok = (apb_skw_paddr_i[5:2+LM] == '0);
  end else begin : g_entry_full
    assign setup_entry_ok = 1'b1;
  end

  // legality of each register on its own merged word, in parallel with the decode
  logic window_legal;
  logic intv_legal;
  logic step_legal;
  logic reject_legal;
  logic supv_legal;
  logic stage_skew_legal;
  logic stage_ofs_legal;
  logic stage_gain_legal;

  always_comb begin
    // merged words carry the reserved bits of the map, and only the fields are kept
    /* verilator lint_off UNUSEDSIGNAL */
    logic [DATA_W-1:0] window_merged;
    logic [DATA_W-1:0] intv_merged;
    logic [DATA_W-1:0] step_merged;
    logic [DATA_W-1:0] reject_merged;
    logic [DATA_W-1:0] supv_merged;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [       4:0] new_log2_l;
    logic [       4:0] new_log2_period;
    logic [       3:0] new_skew_shift;

    window_merged = merge_word(window_word, apb_skw_pwdata_i, setup_byte_mask);
    intv_merged = merge_word(intv_word, apb_skw_pwdata_i, setup_byte_mask);
    step_merged = merge_word(step_word, apb_skw_pwdata_i, setup_byte_mask);
    reject_merged = merge_word(reject_word, apb_skw_pwdata_i, setup_byte_mask);
    supv_merged = merge_word(supv_word, apb_skw_pwdata_i, setup_byte_mask);
    new_log2_l = window_merged[WINDOW_LOG2_L+:5];
    new_log2_period = intv_merged[INTV_LOG2_PERIOD+:5];
    new_skew_shift = step_merged[STEP_SKEW_SHIFT+:4];

    window_legal = (new_log2_l >= 5'(LOG2_L_MIN)) && (new_log2_l <= 5'(LOG2_L_MAX)) &&
        (6'(new_log2_l) >= 6'(sched_cfg_q.log2_period) + 6'(LM));
    intv_legal = (new_log2_period >= 5'(LOG2_PERIOD_MIN)) &&
        (6'(new_log2_period) + 6'(LM) <= 6'(sched_cfg_q.log2_l)) &&
        ((DATA_W'(intv_merged[INTV_PHASE+:16]) >> new_log2_period) == '0);
    step_legal = (new_skew_shift != '0) && (step_merged[STEP_SKEW_SHIFT_MAX+:4] >= new_skew_shift) &&
        (step_merged[STEP_OFS_SHIFT+:4] != '0) && (step_merged[STEP_GAIN_SHIFT+:4] != '0);
    reject_legal = (reject_merged[REJECT_DEXP_MAX+:6] >= reject_merged[REJECT_DEXP_MIN+:6]);
    supv_legal = (supv_merged[SUPV_SNAP_RUN+:4] != '0) && (supv_merged[SUPV_ROLL_RUN+:4] != '0) &&
        (supv_merged[SUPV_GROWTH_SHIFT+:3] != '0) && (supv_merged[SUPV_GEAR_RUN+:4] != '0);
    stage_skew_legal =
        fits_signed(merge_word(setup_stage_skew, apb_skw_pwdata_i, setup_byte_mask), TAU_W);
    stage_ofs_legal =
        fits_signed(merge_word(setup_stage_ofs, apb_skw_pwdata_i, setup_byte_mask), OFS_W);
    stage_gain_legal =
        fits_signed(merge_word(setup_stage_gain, apb_skw_pwdata_i, setup_byte_mask), GAIN_W);
  end

  // address decode and read words, the ACT arrays from the bank active in the setup clock
  always_comb begin
    setup_rdata    = '0;
    setup_mapped   = 1'b1;
    setup_writable = 1'b0;
    setup_legal    = 1'b1;

    unique case (setup_block)
      REG_ID[ADDR_W-1:6], REG_STATUS[ADDR_W-1:6]: begin
        unique case (setup_word)
          REG_ID[ADDR_W-1:2]:           setup_rdata = {ID_MAGIC, 8'(M), 8'(N)};
          REG_CTRL[ADDR_W-1:2]: begin
            setup_rdata    = ctrl_word;
            setup_writable = 1'b1;
          end
          REG_CMD[ADDR_W-1:2]:          setup_writable = 1'b1;
          REG_WINDOW[ADDR_W-1:2]: begin
            setup_rdata    = window_word;
            setup_writable = 1'b1;
            setup_legal    = window_legal;
          end
          REG_INTV[ADDR_W-1:2]: begin
            setup_rdata    = intv_word;
            setup_writable = 1'b1;
            setup_legal    = intv_legal;
          end
          REG_STEP[ADDR_W-1:2]: begin
            setup_rdata    = step_word;
            setup_writable = 1'b1;
            setup_legal    = step_legal;
          end
          REG_REJECT[ADDR_W-1:2]: begin
            setup_rdata    = reject_word;
            setup_writable = 1'b1;
            setup_legal    = reject_legal;
          end
          REG_CLIP_MAX[ADDR_W-1:2]: begin
            setup_rdata    = clip_word;
            setup_writable = 1'b1;
          end
          REG_SUPV[ADDR_W-1:2]: begin
            setup_rdata    = supv_word;
            setup_writable = 1'b1;
            setup_legal    = supv_legal;
          end
          REG_AGREE[ADDR_W-1:2]: begin
            setup_rdata    = agree_word;
            setup_writable = 1'b1;
          end
          REG_STATUS[ADDR_W-1:2]: begin
            setup_rdata    = status_word;
            setup_writable = 1'b1;
          end
          REG_IRQ_EN[ADDR_W-1:2]: begin
            setup_rdata    = irq_en_word;
            setup_writable = 1'b1;
          end
          REG_STATE[ADDR_W-1:2]:        setup_rdata = state_word;
          REG_WINDOW_CNT[ADDR_W-1:2]:   setup_rdata = cnt_reg_count[CNT_WINDOW];
          REG_MISSING_CNT[ADDR_W-1:2]:  setup_rdata = cnt_reg_count[CNT_MISSING];
          REG_ET_ERR_CNT[ADDR_W-1:2]:   setup_rdata = cnt_reg_count[CNT_ET_ERR];
          REG_ROT_ERR_CNT[ADDR_W-1:2]:  setup_rdata = cnt_reg_count[CNT_ROT_ERR];
          REG_OVERFLOW_CNT[ADDR_W-1:2]: setup_rdata = cnt_reg_count[CNT_OVERFLOW];
          REG_REJECT_CNT[ADDR_W-1:2]:   setup_rdata = cnt_reg_count[CNT_REJECT];
          REG_SAT_CNT[ADDR_W-1:2]:      setup_rdata = cnt_reg_count[CNT_SAT];
          REG_ROLLBACK_CNT[ADDR_W-1:2]: setup_rdata = cnt_reg_count[CNT_ROLLBACK];
          REG_REFUSED_CNT[ADDR_W-1:2]:  setup_rdata = cnt_reg_count[CNT_REFUSED];
          REG_DIAG_DERIV[ADDR_W-1:2]:   setup_rdata = deriv_word;
          REG_DIAG_RESIDUE[ADDR_W-1:2]: setup_rdata = cnt_reg_residue;
          REG_DIAG_CAUSE[ADDR_W-1:2]:   setup_rdata = DATA_W'(cnt_reg_cause);
          REG_DIAG_POWER[ADDR_W-1:2]:   setup_rdata = DATA_W'(cnt_reg_power_exp);
          default:                      setup_mapped = 1'b0;
        endcase
      end
      REG_STAGE_SKEW[ADDR_W-1:6]: begin
        setup_rdata    = setup_stage_skew;
        setup_mapped   = setup_entry_ok;
        setup_writable = 1'b1;
        setup_legal    = stage_skew_legal;
      end
      REG_STAGE_OFS[ADDR_W-1:6]: begin
        setup_rdata    = setup_stage_ofs;
        setup_mapped   = setup_entry_ok;
        setup_writable = 1'b1;
        setup_legal    = stage_ofs_legal;
      end
      REG_STAGE_GAIN[ADDR_W-1:6]: begin
        setup_rdata    = setup_stage_gain;
        setup_mapped   = setup_entry_ok;
        setup_writable = 1'b1;
        setup_legal    = stage_gain_legal;
      end
      REG_ACT_SKEW[ADDR_W-1:6]: begin
        setup_rdata  = DATA_W'($signed(setup_act_entry.tau));
        setup_mapped = setup_entry_ok;
      end
      REG_ACT_SKEW2[ADDR_W-1:6]: begin
        setup_rdata  = DATA_W'(setup_act_entry.tau2);
        setup_mapped = setup_entry_ok;
      end
      REG_ACT_OFS[ADDR_W-1:6]: begin
        setup_rdata  = DATA_W'($signed(setup_act_entry.ofs));
        setup_mapped = setup_entry_ok;
      end
      REG_ACT_GAIN[ADDR_W-1:6]: begin
        setup_rdata  = DATA_W'($signed(setup_act_entry.gain));
        setup_mapped = setup_entry_ok;
      end
      REG_SNAP_SKEW[ADDR_W-1:6]: begin
        setup_rdata  = DATA_W'($signed(store_reg_snap[setup_index].tau));
        setup_mapped = setup_entry_ok;
      end
      REG_SNAP_OFS[ADDR_W-1:6]: begin
        setup_rdata  = DATA_W'($signed(store_reg_snap[setup_index].ofs));
        setup_mapped = setup_entry_ok;
      end
      REG_SNAP_GAIN[ADDR_W-1:6]: begin
        setup_rdata  = DATA_W'($signed(store_reg_snap[setup_index].gain));
        setup_mapped = setup_entry_ok;
      end
      default: setup_mapped = 1'b0;
    endcase
  end

  assign setup_error = (apb_skw_paddr_i[1:0] != 2'b00) || !setup_mapped ||
      (apb_skw_pwrite_i && !(setup_writable && setup_legal));

  // ==========================================================================
  // Access phase
  // ==========================================================================
  // The response is sampled in every clock in which PSEL is high and PREADY low, so an access
  // held through reset takes its response from the first clock out of reset. PREADY has a flop
  // of its own, not the synchronizer's output, so it rises only after that sample.
  logic              access_capture;
  logic              access_pready_q;
  logic              access_pslverr_q;
  logic [DATA_W-1:0] access_prdata_q;
  logic              access_write_q;
  logic [WORD_W-1:0] access_word_q;
  logic [DATA_W-1:0] access_wdata_q;
  logic [       3:0] access_strobe_q;
  logic              access_complete;
  logic              access_commit;
  logic [DATA_W-1:0] access_byte_mask;
  logic [DATA_W-1:0] access_set_bits;

  assign access_capture = apb_skw_psel_i && !access_pready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_pready_q  <= 1'b0;
      access_pslverr_q <= 1'b0;
      access_prdata_q  <= '0;
      access_write_q   <= 1'b0;
    end else begin
      access_pready_q  <= access_capture;
      access_pslverr_q <= access_capture && setup_error;
      if (access_capture) begin
        access_prdata_q <= (apb_skw_pwrite_i || setup_error) ? '0 : setup_rdata;
        access_write_q  <= apb_skw_pwrite_i && !setup_error;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (access_capture) begin
      access_word_q   <= setup_word;
      access_wdata_q  <= apb_skw_pwdata_i;
      access_strobe_q <= apb_skw_pstrb_i;
    end
  end

  assign skw_apb_pready_o  = access_pready_q;
  assign skw_apb_pslverr_o = access_pslverr_q;
  assign skw_apb_prdata_o  = access_prdata_q;

  // a write takes effect at the end of its completing clock
  assign access_complete  = apb_skw_psel_i && apb_skw_penable_i && access_pready_q;
  assign access_commit    = access_complete && access_write_q;
  assign access_byte_mask = expand_strobe(access_strobe_q);
  assign access_set_bits  = access_wdata_q & access_byte_mask;

  // ==========================================================================
  // Configuration and staging registers
  // ==========================================================================
  logic              commit_cmd;
  logic              commit_status;
  logic              commit_irq_en;
  // merged words carry the reserved bits of the map, and only the fields are kept
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DATA_W-1:0] ctrl_next;
  logic [DATA_W-1:0] window_next;
  logic [DATA_W-1:0] intv_next;
  logic [DATA_W-1:0] step_next;
  logic [DATA_W-1:0] reject_next;
  logic [DATA_W-1:0] clip_next;
  logic [DATA_W-1:0] supv_next;
  logic [DATA_W-1:0] agree_next;
  logic [DATA_W-1:0] irq_en_next;
  /* verilator lint_on UNUSEDSIGNAL */

  assign commit_cmd    = access_commit && (access_word_q == REG_CMD[ADDR_W-1:2]);
  assign commit_status = access_commit && (access_word_q == REG_STATUS[ADDR_W-1:2]);
  assign commit_irq_en = access_commit && (access_word_q == REG_IRQ_EN[ADDR_W-1:2]);
  assign ctrl_next     = merge_word(ctrl_word, access_wdata_q, access_byte_mask);
  assign window_next   = merge_word(window_word, access_wdata_q, access_byte_mask);
  assign intv_next     = merge_word(intv_word, access_wdata_q, access_byte_mask);
  assign step_next     = merge_word(step_word, access_wdata_q, access_byte_mask);
  assign reject_next   = merge_word(reject_word, access_wdata_q, access_byte_mask);
  assign clip_next     = merge_word(clip_word, access_wdata_q, access_byte_mask);
  assign supv_next     = merge_word(supv_word, access_wdata_q, access_byte_mask);
  assign agree_next    = merge_word(agree_word, access_wdata_q, access_byte_mask);
  assign irq_en_next   = merge_word(irq_en_word, access_wdata_q, access_byte_mask);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sched_cfg_q <= SCHED_CFG_RESET;
      loop_cfg_q  <= LOOP_CFG_RESET;
    end else if (access_commit) begin
      unique case (access_word_q)
        REG_CTRL[ADDR_W-1:2]: begin
          loop_cfg_q.skew_en  <= ctrl_next[CTRL_SKEW_EN];
          loop_cfg_q.ofs_en   <= ctrl_next[CTRL_OFS_EN];
          loop_cfg_q.gain_en  <= ctrl_next[CTRL_GAIN_EN];
          sched_cfg_q.intv_en <= ctrl_next[CTRL_INTV_EN];
          loop_cfg_q.freeze   <= ctrl_next[CTRL_FREEZE];
        end
        REG_WINDOW[ADDR_W-1:2]: begin
          sched_cfg_q.log2_l <= window_next[WINDOW_LOG2_L+:5];
        end
        REG_INTV[ADDR_W-1:2]: begin
          sched_cfg_q.log2_period <= intv_next[INTV_LOG2_PERIOD+:5];
          sched_cfg_q.phase       <= intv_next[INTV_PHASE+:16];
        end
        REG_STEP[ADDR_W-1:2]: begin
          loop_cfg_q.skew_shift     <= step_next[STEP_SKEW_SHIFT+:4];
          loop_cfg_q.skew_shift_max <= step_next[STEP_SKEW_SHIFT_MAX+:4];
          loop_cfg_q.ofs_shift      <= step_next[STEP_OFS_SHIFT+:4];
          loop_cfg_q.gain_shift     <= step_next[STEP_GAIN_SHIFT+:4];
        end
        REG_REJECT[ADDR_W-1:2]: begin
          loop_cfg_q.pwr_min_exp <= reject_next[REJECT_PWR_MIN_EXP+:6];
          loop_cfg_q.dexp_min    <= reject_next[REJECT_DEXP_MIN+:6];
          loop_cfg_q.dexp_max    <= reject_next[REJECT_DEXP_MAX+:6];
        end
        REG_CLIP_MAX[ADDR_W-1:2]: begin
          loop_cfg_q.clip_max <= clip_next[16:0];
        end
        REG_SUPV[ADDR_W-1:2]: begin
          loop_cfg_q.ref_shift    <= supv_next[SUPV_REF_SHIFT+:4];
          loop_cfg_q.snap_run     <= supv_next[SUPV_SNAP_RUN+:4];
          loop_cfg_q.roll_run     <= supv_next[SUPV_ROLL_RUN+:4];
          loop_cfg_q.growth_shift <= supv_next[SUPV_GROWTH_SHIFT+:3];
          loop_cfg_q.gear_run     <= supv_next[SUPV_GEAR_RUN+:4];
        end
        REG_AGREE[ADDR_W-1:2]: begin
          loop_cfg_q.agree_shift <= agree_next[AGREE_SHIFT_FIELD+:4];
        end
        default: ;
      endcase
    end
  end

  // each staging entry merges the written bytes with its own value
  for (genvar m = 0; m < M; m++) begin : g_stage
    logic              commit_entry;
    // merged words carry the reserved bits of the map, and only the fields are kept
    /* verilator lint_off UNUSEDSIGNAL */
    logic [DATA_W-1:0] skew_next;
    logic [DATA_W-1:0] ofs_next;
    logic [DATA_W-1:0] gain_next;
    /* verilator lint_on UNUSEDSIGNAL */

    assign commit_entry = access_commit && (access_word_q[LM-1:0] == LM'(m));
    assign skew_next = merge_word(
        DATA_W'($signed(stage_skew_q[m])), access_wdata_q, access_byte_mask
    );
    assign ofs_next = merge_word(
        DATA_W'($signed(stage_ofs_q[m])), access_wdata_q, access_byte_mask
    );
    assign gain_next = merge_word(
        DATA_W'($signed(stage_gain_q[m])), access_wdata_q, access_byte_mask
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stage_skew_q[m] <= '0;
        stage_ofs_q[m]  <= '0;
        stage_gain_q[m] <= '0;
      end else if (commit_entry) begin
        unique case (access_word_q[WORD_W-1:4])
          REG_STAGE_SKEW[ADDR_W-1:6]: stage_skew_q[m] <= skew_next[TAU_W-1:0];
          REG_STAGE_OFS[ADDR_W-1:6]: stage_ofs_q[m] <= ofs_next[OFS_W-1:0];
          REG_STAGE_GAIN[ADDR_W-1:6]: stage_gain_q[m] <= gain_next[GAIN_W-1:0];
          default: ;
        endcase
      end
    end
  end

  assign reg_sched_cfg        = sched_cfg_q;
  assign reg_loop_cfg         = loop_cfg_q;
  assign reg_store_stage_skew = stage_skew_q;
  assign reg_store_stage_ofs  = stage_ofs_q;
  assign reg_store_stage_gain = stage_gain_q;

  // ==========================================================================
  // Host load request
  // ==========================================================================
  // A LOAD written in the clock that takes the pending load wins, so it waits for the next decision.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_pending_q <= 1'b0;
    end else if (commit_cmd && access_set_bits[CMD_LOAD]) begin
      load_pending_q <= 1'b1;
    end else if (store_reg_load_taken) begin
      load_pending_q <= 1'b0;
    end
  end

  assign reg_store_load_pending = load_pending_q;

  // ==========================================================================
  // Status, interrupt, counters and diagnostics
  // ==========================================================================
  logic [STATUS_W-1:0] reg_cnt_status_clear;
  logic                reg_cnt_count_clear;

  assign reg_cnt_status_clear = commit_status ? access_set_bits[STATUS_W-1:0] : '0;
  assign reg_cnt_count_clear  = commit_cmd && access_set_bits[CMD_CLEAR];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_en_q <= '0;
    end else if (commit_irq_en) begin
      irq_en_q <= irq_en_next[STATUS_W-1:0];
    end
  end

  skw_regfile_counters #(
      .M(M)
  ) u_counters (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .cap_reg_missing       (cap_reg_missing),
      .cap_reg_et_err        (cap_reg_et_err),
      .cap_reg_rot_err       (cap_reg_rot_err),
      .cap_reg_lock_timeout  (cap_reg_lock_timeout),
      .out_reg_overflow      (out_reg_overflow),
      .sup_reg_window_done   (sup_reg_window_done),
      .sup_reg_reject        (sup_reg_reject),
      .sup_reg_hold          (sup_reg_hold),
      .sup_reg_cause         (sup_reg_cause),
      .sup_reg_deriv_exp     (sup_reg_deriv_exp),
      .sup_reg_deriv_pos     (sup_reg_deriv_pos),
      .sup_reg_residue       (sup_reg_residue),
      .sup_reg_power_exp     (sup_reg_power_exp),
      .sup_reg_snapshot      (sup_reg_snapshot),
      .store_reg_saturate    (store_reg_saturate),
      .store_reg_rollback    (store_reg_rollback),
      .store_reg_load_done   (store_reg_load_done),
      .store_reg_load_refused(store_reg_load_refused),
      .reg_cnt_status_clear  (reg_cnt_status_clear),
      .reg_cnt_count_clear   (reg_cnt_count_clear),
      .reg_cnt_irq_en        (irq_en_q),
      .cnt_reg_status        (cnt_reg_status),
      .cnt_reg_count         (cnt_reg_count),
      .cnt_reg_deriv_exp     (cnt_reg_deriv_exp),
      .cnt_reg_deriv_pos     (cnt_reg_deriv_pos),
      .cnt_reg_residue       (cnt_reg_residue),
      .cnt_reg_cause         (cnt_reg_cause),
      .cnt_reg_power_exp     (cnt_reg_power_exp),
      .skw_irq_o             (skw_irq_o)
  );

endmodule
