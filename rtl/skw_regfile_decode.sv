// ============================================================================
// skw_regfile_decode.sv : APB setup decode, read data and legality
// ============================================================================
module skw_regfile_decode
  import skw_pkg::*;
#(
    parameter int M           = 16,
    parameter int N           = 12,
    parameter bit THIRD_ORDER = 1'b0
) (
    // APB4 setup phase
    input  logic                                        apb_skw_pwrite_i,
    input  logic           [ ADDR_W-1:0]                apb_skw_paddr_i,
    input  logic           [ DATA_W-1:0]                apb_skw_pwdata_i,
    input  logic           [ STRB_W-1:0]                apb_skw_pstrb_i,
    // register state
    input  skw_reg_words_t                              reg_dec_words,
    input  logic           [ LOG2_W-1:0]                reg_dec_log2_l,
    input  logic           [ LOG2_W-1:0]                reg_dec_log2_period,
    input  logic           [      M-1:0][    TAU_W-1:0] reg_dec_stage_skew,
    input  logic           [      M-1:0][    OFS_W-1:0] reg_dec_stage_ofs,
    input  logic           [      M-1:0][   GAIN_W-1:0] reg_dec_stage_gain,
    input  logic           [CNT_NUM-1:0][COUNTER_W-1:0] cnt_reg_count,
    input  logic           [  RES_W-1:0]                cnt_reg_residue,
    input  logic           [CAUSE_W-1:0]                cnt_reg_cause,
    input  logic           [  EXP_W-1:0]                cnt_reg_power_exp,
    input  logic                                        sched_reg_bank,
    // tau1 of the banks and tau1, tau2 of the snapshot are not readable registers
    /* verilator lint_off UNUSEDSIGNAL */
    input  skw_coef_t      [      M-1:0]                store_reg_snap,
    input  skw_coef_t      [        1:0][        M-1:0] bank_reg_coef,
    /* verilator lint_on UNUSEDSIGNAL */
    // response
    output logic           [ DATA_W-1:0]                dec_reg_rdata,
    output logic                                        dec_reg_error
);

  // ==========================================================================
  // Parameters
  // ==========================================================================
  // verilog_format: off
  localparam int LM              = $clog2(M);
  localparam int BLOCK_W         = ADDR_W - 6;
  localparam int LOG2_SUM_W      = LOG2_W + 1;
  localparam int LOG2_PERIOD_MIN = 2;
  // verilog_format: on

  function automatic logic fits_signed(input logic [DATA_W-1:0] value, input int width);
    logic signed [DATA_W-1:0] upper;
    upper = $signed(value) >>> (width - 1);
    return (upper == '0) || (upper == '1);
  endfunction

  // ==========================================================================
  // Address fields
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
  // tau1 of the active bank is not a readable register
  /* verilator lint_off UNUSEDSIGNAL */
  skw_coef_t               setup_act_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [ DATA_W-1:0] setup_rdata;

  assign setup_word       = apb_skw_paddr_i[ADDR_W-1:2];
  assign setup_block      = apb_skw_paddr_i[ADDR_W-1:6];
  assign setup_index      = apb_skw_paddr_i[2+:LM];
  assign setup_byte_mask  = expand_strobe(apb_skw_pstrb_i);
  assign setup_stage_skew = DATA_W'($signed(reg_dec_stage_skew[setup_index]));
  assign setup_stage_ofs  = DATA_W'($signed(reg_dec_stage_ofs[setup_index]));
  assign setup_stage_gain = DATA_W'($signed(reg_dec_stage_gain[setup_index]));
  assign setup_act_entry  = bank_reg_coef[sched_reg_bank][setup_index];

  // entries at and above M are unmapped
  if (LM < 4) begin : g_entry_check
    assign setup_entry_ok = (apb_skw_paddr_i[5:2+LM] == '0);
  end else begin : g_entry_full
    assign setup_entry_ok = 1'b1;
  end

  // ==========================================================================
  // Legality
  // ==========================================================================
  // Each register is judged on its own merged word in parallel with the
  // decode, so the check does not wait for the address.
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
    logic [ DATA_W-1:0] window_merged;
    logic [ DATA_W-1:0] intv_merged;
    logic [ DATA_W-1:0] step_merged;
    logic [ DATA_W-1:0] reject_merged;
    logic [ DATA_W-1:0] supv_merged;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [ LOG2_W-1:0] new_log2_l;
    logic [ LOG2_W-1:0] new_log2_period;
    logic [SHIFT_W-1:0] new_skew_shift;

    window_merged = merge_word(reg_dec_words.window, apb_skw_pwdata_i, setup_byte_mask);
    intv_merged = merge_word(reg_dec_words.intv, apb_skw_pwdata_i, setup_byte_mask);
    step_merged = merge_word(reg_dec_words.step, apb_skw_pwdata_i, setup_byte_mask);
    reject_merged = merge_word(reg_dec_words.reject, apb_skw_pwdata_i, setup_byte_mask);
    supv_merged = merge_word(reg_dec_words.supv, apb_skw_pwdata_i, setup_byte_mask);
    new_log2_l = window_merged[WINDOW_LOG2_L+:LOG2_W];
    new_log2_period = intv_merged[INTV_LOG2_PERIOD+:LOG2_W];
    new_skew_shift = step_merged[STEP_SKEW_SHIFT+:SHIFT_W];

    // window length against the current period
    window_legal = (new_log2_l >= LOG2_W'(LOG2_L_MIN)) && (new_log2_l <= LOG2_W'(LOG2_L_MAX)) &&
        (LOG2_SUM_W'(new_log2_l) >=
         LOG2_SUM_W'(reg_dec_log2_period) + LOG2_SUM_W'(LM));

    // period against the current length, phase within the period
    intv_legal = (new_log2_period >= LOG2_W'(LOG2_PERIOD_MIN)) &&
        (LOG2_SUM_W'(new_log2_period) + LOG2_SUM_W'(LM) <=
         LOG2_SUM_W'(reg_dec_log2_l)) &&
        ((DATA_W'(intv_merged[INTV_PHASE+:PHASE_W]) >> new_log2_period) == '0);

    // nonzero steps, skew step within its maximum
    step_legal = (new_skew_shift != '0) &&
        (step_merged[STEP_SKEW_SHIFT_MAX+:SHIFT_W] >= new_skew_shift) &&
        (step_merged[STEP_OFS_SHIFT+:SHIFT_W] != '0) &&
        (step_merged[STEP_GAIN_SHIFT+:SHIFT_W] != '0);

    // derivative bounds in order
    reject_legal = (reject_merged[REJECT_DEXP_MAX+:EXP_W] >= reject_merged[REJECT_DEXP_MIN+:EXP_W]);

    // nonzero runs and growth shift
    supv_legal = (supv_merged[SUPV_SNAP_RUN+:RUN_LEN_W] != '0) &&
        (supv_merged[SUPV_ROLL_RUN+:RUN_LEN_W] != '0) &&
        (supv_merged[SUPV_GROWTH_SHIFT+:GROWTH_W] != '0) &&
        (supv_merged[SUPV_GEAR_RUN+:RUN_LEN_W] != '0);

    // staging entries within their coefficient range
    stage_skew_legal =
        fits_signed(merge_word(setup_stage_skew, apb_skw_pwdata_i, setup_byte_mask), TAU_W);
    stage_ofs_legal =
        fits_signed(merge_word(setup_stage_ofs, apb_skw_pwdata_i, setup_byte_mask), OFS_W);
    stage_gain_legal =
        fits_signed(merge_word(setup_stage_gain, apb_skw_pwdata_i, setup_byte_mask), GAIN_W);
  end

  // ==========================================================================
  // Address decode and read words
  // ==========================================================================
  // The ACT arrays are read from the bank active in the setup clock.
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
            setup_rdata    = reg_dec_words.ctrl;
            setup_writable = 1'b1;
          end
          REG_CMD[ADDR_W-1:2]:          setup_writable = 1'b1;
          REG_WINDOW[ADDR_W-1:2]: begin
            setup_rdata    = reg_dec_words.window;
            setup_writable = 1'b1;
            setup_legal    = window_legal;
          end
          REG_INTV[ADDR_W-1:2]: begin
            setup_rdata    = reg_dec_words.intv;
            setup_writable = 1'b1;
            setup_legal    = intv_legal;
          end
          REG_STEP[ADDR_W-1:2]: begin
            setup_rdata    = reg_dec_words.step;
            setup_writable = 1'b1;
            setup_legal    = step_legal;
          end
          REG_REJECT[ADDR_W-1:2]: begin
            setup_rdata    = reg_dec_words.reject;
            setup_writable = 1'b1;
            setup_legal    = reject_legal;
          end
          REG_CLIP_MAX[ADDR_W-1:2]: begin
            setup_rdata    = reg_dec_words.clip;
            setup_writable = 1'b1;
          end
          REG_SUPV[ADDR_W-1:2]: begin
            setup_rdata    = reg_dec_words.supv;
            setup_writable = 1'b1;
            setup_legal    = supv_legal;
          end
          REG_AGREE[ADDR_W-1:2]: begin
            setup_rdata    = reg_dec_words.agree;
            setup_writable = 1'b1;
          end
          REG_STATUS[ADDR_W-1:2]: begin
            setup_rdata    = reg_dec_words.status;
            setup_writable = 1'b1;
          end
          REG_IRQ_EN[ADDR_W-1:2]: begin
            setup_rdata    = reg_dec_words.irq_en;
            setup_writable = 1'b1;
          end
          REG_STATE[ADDR_W-1:2]:        setup_rdata = reg_dec_words.state;
          REG_WINDOW_CNT[ADDR_W-1:2]:   setup_rdata = cnt_reg_count[CNT_WINDOW];
          REG_MISSING_CNT[ADDR_W-1:2]:  setup_rdata = cnt_reg_count[CNT_MISSING];
          REG_ET_ERR_CNT[ADDR_W-1:2]:   setup_rdata = cnt_reg_count[CNT_ET_ERR];
          REG_ROT_ERR_CNT[ADDR_W-1:2]:  setup_rdata = cnt_reg_count[CNT_ROT_ERR];
          REG_OVERFLOW_CNT[ADDR_W-1:2]: setup_rdata = cnt_reg_count[CNT_OVERFLOW];
          REG_REJECT_CNT[ADDR_W-1:2]:   setup_rdata = cnt_reg_count[CNT_REJECT];
          REG_SAT_CNT[ADDR_W-1:2]:      setup_rdata = cnt_reg_count[CNT_SAT];
          REG_ROLLBACK_CNT[ADDR_W-1:2]: setup_rdata = cnt_reg_count[CNT_ROLLBACK];
          REG_REFUSED_CNT[ADDR_W-1:2]:  setup_rdata = cnt_reg_count[CNT_REFUSED];
          REG_DIAG_DERIV[ADDR_W-1:2]:   setup_rdata = reg_dec_words.deriv;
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
      REG_ACT_SKEW3[ADDR_W-1:6]: begin
        setup_rdata  = THIRD_ORDER ? DATA_W'($signed(setup_act_entry.tau3)) : '0;
        setup_mapped = THIRD_ORDER && setup_entry_ok;
      end
      default: setup_mapped = 1'b0;
    endcase
  end

  // ==========================================================================
  // Response
  // ==========================================================================
  assign dec_reg_rdata = setup_rdata;
  assign dec_reg_error = (apb_skw_paddr_i[1:0] != 2'b00) || !setup_mapped ||
      (apb_skw_pwrite_i && !(setup_writable && setup_legal));

endmodule
