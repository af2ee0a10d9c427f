// ============================================================================
// skw_regfile.sv : APB4 register file, status and interrupt
// ============================================================================
module skw_regfile
  import skw_pkg::*;
#(
    parameter int M           = 16,
    parameter int N           = 12,
    parameter bit THIRD_ORDER = 1'b0
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    // APB4 slave
    input  logic                                         apb_skw_psel_i,
    input  logic                                         apb_skw_penable_i,
    input  logic                                         apb_skw_pwrite_i,
    input  logic           [     ADDR_W-1:0]             apb_skw_paddr_i,
    input  logic           [     DATA_W-1:0]             apb_skw_pwdata_i,
    input  logic           [     STRB_W-1:0]             apb_skw_pstrb_i,
    output logic           [     DATA_W-1:0]             skw_apb_prdata_o,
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
    input  skw_coef_t      [          M-1:0]             store_reg_snap,
    input  skw_coef_t      [            1:0][     M-1:0] bank_reg_coef,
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
  // Reset values
  // ==========================================================================
  localparam int LM = $clog2(M);

  // verilog_format: off
  localparam skw_sched_cfg_t SCHED_CFG_RESET = '{
      log2_l:         LOG2_W'(LOG2_L_RESET),
      log2_period:    LOG2_W'(LOG2_L_RESET - LM),
      phase:          '0,
      intv_en:        1'b1
  };

  localparam skw_loop_cfg_t LOOP_CFG_RESET = '{
      skew_en:        1'b1,
      ofs_en:         1'b1,
      gain_en:        1'b1,
      freeze:         1'b0,
      skew_shift:     SHIFT_W'(1),
      skew_shift_max: SHIFT_W'(12),
      ofs_shift:      SHIFT_W'(2),
      gain_shift:     SHIFT_W'(2),
      pwr_min_exp:    EXP_W'(2 * N - 14),
      dexp_min:       EXP_W'(8),
      dexp_max:       EXP_W'(63),
      clip_max:       CLIP_MAX_W'(64),
      ref_shift:      SHIFT_W'(2),
      snap_run:       RUN_LEN_W'(4),
      roll_run:       RUN_LEN_W'(3),
      growth_shift:   GROWTH_W'(2),
      gear_run:       RUN_LEN_W'(1),
      agree_shift:    SHIFT_W'(1),
      hold_limit:     MISS_COUNT_W'(2)
  };
  // verilog_format: on

  // ==========================================================================
  // Register state
  // ==========================================================================
  skw_sched_cfg_t                               sched_cfg_q;
  skw_loop_cfg_t                                loop_cfg_q;
  logic           [       M-1:0][    TAU_W-1:0] stage_skew_q;
  logic           [       M-1:0][    OFS_W-1:0] stage_ofs_q;
  logic           [       M-1:0][   GAIN_W-1:0] stage_gain_q;
  logic           [STATUS_W-1:0]                irq_en_q;
  logic                                         load_pending_q;
  logic           [STATUS_W-1:0]                cnt_reg_status;
  logic           [ CNT_NUM-1:0][COUNTER_W-1:0] cnt_reg_count;
  logic           [   EXP_W-1:0]                cnt_reg_deriv_exp;
  logic                                         cnt_reg_deriv_pos;
  logic           [   RES_W-1:0]                cnt_reg_residue;
  logic           [ CAUSE_W-1:0]                cnt_reg_cause;
  logic           [   EXP_W-1:0]                cnt_reg_power_exp;

  // ==========================================================================
  // Register words as read
  // ==========================================================================
  skw_reg_words_t                               words;

  always_comb begin
    words                                       = '0;
    words.ctrl[CTRL_SKEW_EN]                    = loop_cfg_q.skew_en;
    words.ctrl[CTRL_OFS_EN]                     = loop_cfg_q.ofs_en;
    words.ctrl[CTRL_GAIN_EN]                    = loop_cfg_q.gain_en;
    words.ctrl[CTRL_INTV_EN]                    = sched_cfg_q.intv_en;
    words.ctrl[CTRL_FREEZE]                     = loop_cfg_q.freeze;

    words.window[WINDOW_LOG2_L+:LOG2_W]         = sched_cfg_q.log2_l;

    words.intv[INTV_LOG2_PERIOD+:LOG2_W]        = sched_cfg_q.log2_period;
    words.intv[INTV_PHASE+:PHASE_W]             = sched_cfg_q.phase;

    words.step[STEP_SKEW_SHIFT+:SHIFT_W]        = loop_cfg_q.skew_shift;
    words.step[STEP_SKEW_SHIFT_MAX+:SHIFT_W]    = loop_cfg_q.skew_shift_max;
    words.step[STEP_OFS_SHIFT+:SHIFT_W]         = loop_cfg_q.ofs_shift;
    words.step[STEP_GAIN_SHIFT+:SHIFT_W]        = loop_cfg_q.gain_shift;

    words.reject[REJECT_PWR_MIN_EXP+:EXP_W]     = loop_cfg_q.pwr_min_exp;
    words.reject[REJECT_DEXP_MIN+:EXP_W]        = loop_cfg_q.dexp_min;
    words.reject[REJECT_DEXP_MAX+:EXP_W]        = loop_cfg_q.dexp_max;

    words.clip[CLIP_MAX_FIELD+:CLIP_MAX_W]      = loop_cfg_q.clip_max;

    words.supv[SUPV_REF_SHIFT+:SHIFT_W]         = loop_cfg_q.ref_shift;
    words.supv[SUPV_SNAP_RUN+:RUN_LEN_W]        = loop_cfg_q.snap_run;
    words.supv[SUPV_ROLL_RUN+:RUN_LEN_W]        = loop_cfg_q.roll_run;
    words.supv[SUPV_GROWTH_SHIFT+:GROWTH_W]     = loop_cfg_q.growth_shift;
    words.supv[SUPV_GEAR_RUN+:RUN_LEN_W]        = loop_cfg_q.gear_run;

    words.agree[AGREE_SHIFT_FIELD+:SHIFT_W]     = loop_cfg_q.agree_shift;
    words.agree[AGREE_HOLD_LIMIT+:MISS_COUNT_W] = loop_cfg_q.hold_limit;

    words.status                                = DATA_W'(cnt_reg_status);
    words.irq_en                                = DATA_W'(irq_en_q);

    words.state[STATE_LOCKED]                   = sched_reg_locked;
    words.state[STATE_LOAD_PENDING]             = load_pending_q;
    words.state[STATE_BANK]                     = sched_reg_bank;
    words.state[STATE_ROT_FAULT]                = cap_reg_rot_fault;
    words.state[STATE_ROT+:ROT_W]               = sched_reg_rot;
    words.state[STATE_GEAR+:GEAR_W]             = sup_reg_gear;

    words.deriv[DIAG_DERIV_EXP+:EXP_W]          = cnt_reg_deriv_exp;
    words.deriv[DIAG_DERIV_POS]                 = cnt_reg_deriv_pos;
  end

  // ==========================================================================
  // Setup phase decode
  // ==========================================================================
  logic [WORD_W-1:0] setup_word;
  logic [DATA_W-1:0] setup_rdata;
  logic              setup_error;

  assign setup_word = apb_skw_paddr_i[ADDR_W-1:2];

  skw_regfile_decode #(
      .M          (M),
      .N          (N),
      .THIRD_ORDER(THIRD_ORDER)
  ) u_decode (
      .apb_skw_pwrite_i   (apb_skw_pwrite_i),
      .apb_skw_paddr_i    (apb_skw_paddr_i),
      .apb_skw_pwdata_i   (apb_skw_pwdata_i),
      .apb_skw_pstrb_i    (apb_skw_pstrb_i),
      .reg_dec_words      (words),
      .reg_dec_log2_l     (sched_cfg_q.log2_l),
      .reg_dec_log2_period(sched_cfg_q.log2_period),
      .reg_dec_stage_skew (stage_skew_q),
      .reg_dec_stage_ofs  (stage_ofs_q),
      .reg_dec_stage_gain (stage_gain_q),
      .cnt_reg_count      (cnt_reg_count),
      .cnt_reg_residue    (cnt_reg_residue),
      .cnt_reg_cause      (cnt_reg_cause),
      .cnt_reg_power_exp  (cnt_reg_power_exp),
      .sched_reg_bank     (sched_reg_bank),
      .store_reg_snap     (store_reg_snap),
      .bank_reg_coef      (bank_reg_coef),
      .dec_reg_rdata      (setup_rdata),
      .dec_reg_error      (setup_error)
  );

  // ==========================================================================
  // Access phase
  // ==========================================================================
  // The response is sampled in every clock with PSEL high and PREADY low, so
  // an access held through reset is answered from the first clock out of
  // reset. PREADY has its own flop and rises only after that sample.
  logic              access_capture;
  logic              access_pready_q;
  logic              access_pslverr_q;
  logic [DATA_W-1:0] access_prdata_q;
  logic              access_write_q;
  logic [WORD_W-1:0] access_word_q;
  logic [DATA_W-1:0] access_wdata_q;
  logic [STRB_W-1:0] access_strobe_q;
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
  assign ctrl_next     = merge_word(words.ctrl, access_wdata_q, access_byte_mask);
  assign window_next   = merge_word(words.window, access_wdata_q, access_byte_mask);
  assign intv_next     = merge_word(words.intv, access_wdata_q, access_byte_mask);
  assign step_next     = merge_word(words.step, access_wdata_q, access_byte_mask);
  assign reject_next   = merge_word(words.reject, access_wdata_q, access_byte_mask);
  assign clip_next     = merge_word(words.clip, access_wdata_q, access_byte_mask);
  assign supv_next     = merge_word(words.supv, access_wdata_q, access_byte_mask);
  assign agree_next    = merge_word(words.agree, access_wdata_q, access_byte_mask);
  assign irq_en_next   = merge_word(words.irq_en, access_wdata_q, access_byte_mask);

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
          sched_cfg_q.log2_l <= window_next[WINDOW_LOG2_L+:LOG2_W];
        end
        REG_INTV[ADDR_W-1:2]: begin
          sched_cfg_q.log2_period <= intv_next[INTV_LOG2_PERIOD+:LOG2_W];
          sched_cfg_q.phase       <= intv_next[INTV_PHASE+:PHASE_W];
        end
        REG_STEP[ADDR_W-1:2]: begin
          loop_cfg_q.skew_shift     <= step_next[STEP_SKEW_SHIFT+:SHIFT_W];
          loop_cfg_q.skew_shift_max <= step_next[STEP_SKEW_SHIFT_MAX+:SHIFT_W];
          loop_cfg_q.ofs_shift      <= step_next[STEP_OFS_SHIFT+:SHIFT_W];
          loop_cfg_q.gain_shift     <= step_next[STEP_GAIN_SHIFT+:SHIFT_W];
        end
        REG_REJECT[ADDR_W-1:2]: begin
          loop_cfg_q.pwr_min_exp <= reject_next[REJECT_PWR_MIN_EXP+:EXP_W];
          loop_cfg_q.dexp_min    <= reject_next[REJECT_DEXP_MIN+:EXP_W];
          loop_cfg_q.dexp_max    <= reject_next[REJECT_DEXP_MAX+:EXP_W];
        end
        REG_CLIP_MAX[ADDR_W-1:2]: begin
          loop_cfg_q.clip_max <= clip_next[CLIP_MAX_FIELD+:CLIP_MAX_W];
        end
        REG_SUPV[ADDR_W-1:2]: begin
          loop_cfg_q.ref_shift    <= supv_next[SUPV_REF_SHIFT+:SHIFT_W];
          loop_cfg_q.snap_run     <= supv_next[SUPV_SNAP_RUN+:RUN_LEN_W];
          loop_cfg_q.roll_run     <= supv_next[SUPV_ROLL_RUN+:RUN_LEN_W];
          loop_cfg_q.growth_shift <= supv_next[SUPV_GROWTH_SHIFT+:GROWTH_W];
          loop_cfg_q.gear_run     <= supv_next[SUPV_GEAR_RUN+:RUN_LEN_W];
        end
        REG_AGREE[ADDR_W-1:2]: begin
          loop_cfg_q.agree_shift <= agree_next[AGREE_SHIFT_FIELD+:SHIFT_W];
          loop_cfg_q.hold_limit  <= agree_next[AGREE_HOLD_LIMIT+:MISS_COUNT_W];
        end
        default: ;
      endcase
    end
  end

  // staging entries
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
  // A LOAD written in the clock that takes the pending load wins and waits
  // for the next decision.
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
