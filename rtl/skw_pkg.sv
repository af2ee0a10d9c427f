// ============================================================================
// skw_pkg.sv : shared widths, formats and frame descriptor
// ============================================================================
package skw_pkg;

  // ==========================================================================
  // Configuration limits
  // ==========================================================================
  // verilog_format: off
  localparam int M_MAX       = 16;
  localparam int N_MIN       = 10;
  localparam int N_MAX       = 14;
  localparam int ROT_W       = 4;
  localparam int LANE_W      = 16;
  // verilog_format: on

  // ==========================================================================
  // Sample and coefficient formats
  // ==========================================================================
  // verilog_format: off
  localparam int Y_FRAC      = 4;
  localparam int OFS_W       = 16;
  localparam int OFS_FRAC    = 6;
  localparam int GAIN_W      = 16;
  localparam int GAIN_FRAC   = 16;
  localparam int TAU_W       = 22;
  localparam int TAU_FRAC    = 24;
  localparam int TAU1_W      = 17;
  localparam int TAU1_FRAC   = 18;
  localparam int TAU2_W      = 16;
  localparam int TAU2_FRAC   = 22;
  localparam int TAU3_W      = 17;
  localparam int TAU3_FRAC   = 27;
  // verilog_format: on

  // tau^3/6 as tau1 * tau2 / 3, with 1/3 taken as TAU3_MUL / 2^17
  // verilog_format: off
  localparam int TAU3_MUL    = 43691;
  localparam int TAU3_SHIFT  = TAU1_FRAC + TAU2_FRAC + 17 - TAU3_FRAC;
  // verilog_format: on

  // Offset and gain stores carry EXTRA_FRAC fraction bits more than a bank
  // verilog_format: off
  localparam int EXTRA_FRAC      = 16;
  localparam int OFS_STORE_W     = OFS_W + EXTRA_FRAC;
  localparam int OFS_STORE_FRAC  = OFS_FRAC + EXTRA_FRAC;
  localparam int GAIN_STORE_W    = GAIN_W + EXTRA_FRAC;
  localparam int GAIN_STORE_FRAC = GAIN_FRAC + EXTRA_FRAC;
  // verilog_format: on

  // ==========================================================================
  // Frame and window timing
  // ==========================================================================
  // verilog_format: off
  localparam int SKIP_LEAD           = 4;
  localparam int LOCK_TIMEOUT_CLOCKS = 1024;
  localparam int FIRST_OUTPUT_FRAME  = 16;
  localparam int FIRST_WINDOW_FRAME  = 64;
  localparam int GAP_FRAMES          = 256;
  localparam int DECIDE_LEAD         = 48;
  localparam int SWAP_LEAD           = 16;
  localparam int LOG2_L_MIN          = 10;
  localparam int LOG2_L_MAX          = 16;
  localparam int LOG2_L_RESET        = 13;
  localparam int RESET_SYNC_STAGES   = 2;
  // verilog_format: on

  // One bit wider than CLIP_MAX, so a count past the largest legal CLIP_MAX
  // still saturates above it
  // verilog_format: off
  localparam int CLIP_MAX_W          = 17;
  localparam int CLIP_COUNT_W        = CLIP_MAX_W + 1;
  // verilog_format: on

  // ==========================================================================
  // Loop arithmetic
  // ==========================================================================
  // verilog_format: off
  localparam int RATE_NUM     = 3;
  localparam int RATE_W       = 2;
  localparam int EXP_W        = 6;
  localparam int POWER_EXP_W  = 7;
  localparam int RES_W        = 32;
  localparam int REF_FRAC     = 15;
  localparam int REF_W        = RES_W + REF_FRAC;
  localparam int NORM_W       = 32;
  localparam int E_W          = 24;
  localparam int DIR_W        = 16;
  localparam int GAP_W        = DIR_W + 1 + $clog2(M_MAX);
  localparam int GEAR_W       = 4;
  localparam int GUARD_W      = 19;
  localparam int CAUSE_W      = 9;
  localparam int TAU_UPD_W    = TAU_W + 2;
  localparam int OFS_UPD_W    = OFS_STORE_W + 2;
  localparam int GAIN_UPD_W   = GAIN_STORE_W + 2;
  // verilog_format: on

  // reject and hold cause bits of DIAG_CAUSE
  // verilog_format: off
  localparam int CAUSE_BAD_FRAME  = 0;
  localparam int CAUSE_ROTATION   = 1;
  localparam int CAUSE_LOW_POWER  = 2;
  localparam int CAUSE_CLIP       = 3;
  localparam int CAUSE_STUCK      = 4;
  localparam int CAUSE_DERIVATIVE = 5;
  localparam int CAUSE_SKEW_HOLD  = 6;
  localparam int CAUSE_OFS_HOLD   = 7;
  localparam int CAUSE_GAIN_HOLD  = 8;
  localparam int REJECT_CAUSES    = 6;
  // verilog_format: on

  // loop order of the per-loop flags
  // verilog_format: off
  localparam int LOOP_SKEW = 0;
  localparam int LOOP_OFS  = 1;
  localparam int LOOP_GAIN = 2;
  localparam int LOOP_NUM  = 3;
  // verilog_format: on

  // ==========================================================================
  // Frame descriptor
  // ==========================================================================
  typedef struct packed {
    logic              valid;
    logic              out_en;
    logic              measured;
    logic              skip;
    logic              skip_next;
    logic              bank;
    logic              bad;
    logic [RATE_W-1:0] rate;
    logic [ROT_W-1:0]  rot;
  } skw_frame_t;

  // verilog_format: off
  localparam skw_frame_t FRAME_IDLE = '0;
  // verilog_format: on

  // ==========================================================================
  // Per-position sample marks from capture
  // ==========================================================================
  typedef struct packed {
    logic [ROT_W-1:0] tag;
    logic             early;
    logic             missing;
    logic             clip;
  } skw_mark_t;

  // ==========================================================================
  // Coefficient bank entry
  // ==========================================================================
  typedef struct packed {
    logic signed [TAU_W-1:0]  tau;
    logic signed [TAU1_W-1:0] tau1;
    logic [TAU2_W-1:0]        tau2;
    logic signed [TAU3_W-1:0] tau3;
    logic signed [OFS_W-1:0]  ofs;
    logic signed [GAIN_W-1:0] gain;
  } skw_coef_t;

  // ==========================================================================
  // Register fields as seen by the units
  // ==========================================================================
  // verilog_format: off
  localparam int LOG2_W       = 5;
  localparam int PHASE_W      = 16;
  localparam int SHIFT_W      = 4;
  localparam int RUN_LEN_W    = 4;
  localparam int GROWTH_W     = 3;
  localparam int MISS_COUNT_W = 4;
  // verilog_format: on

  typedef struct packed {
    logic [LOG2_W-1:0]  log2_l;
    logic [LOG2_W-1:0]  log2_period;
    logic [PHASE_W-1:0] phase;
    logic               intv_en;
  } skw_sched_cfg_t;

  typedef struct packed {
    logic                    skew_en;
    logic                    ofs_en;
    logic                    gain_en;
    logic                    freeze;
    logic [SHIFT_W-1:0]      skew_shift;
    logic [SHIFT_W-1:0]      skew_shift_max;
    logic [SHIFT_W-1:0]      ofs_shift;
    logic [SHIFT_W-1:0]      gain_shift;
    logic [EXP_W-1:0]        pwr_min_exp;
    logic [EXP_W-1:0]        dexp_min;
    logic [EXP_W-1:0]        dexp_max;
    logic [CLIP_MAX_W-1:0]   clip_max;
    logic [SHIFT_W-1:0]      ref_shift;
    logic [RUN_LEN_W-1:0]    snap_run;
    logic [RUN_LEN_W-1:0]    roll_run;
    logic [GROWTH_W-1:0]     growth_shift;
    logic [RUN_LEN_W-1:0]    gear_run;
    logic [SHIFT_W-1:0]      agree_shift;
    logic [MISS_COUNT_W-1:0] hold_limit;
  } skw_loop_cfg_t;

  // ==========================================================================
  // Settings in effect for one window
  // ==========================================================================
  // restart clears the agreement history and step_changed also returns the
  // gear to zero, both from a comparison with the previous window's settings
  typedef struct packed {
    skw_loop_cfg_t     loop;
    logic [LOG2_W-1:0] log2_l;
    logic              intv_en;
    logic [RATE_W-1:0] rate;
    logic              restart;
    logic              step_changed;
  } skw_window_t;

  // ==========================================================================
  // Supervisor verdict, carried out by the coefficient store
  // ==========================================================================
  typedef struct packed {
    logic valid;
    logic rollback;
    logic snapshot;
    logic saturate;
    logic skew;
    logic ofs;
    logic gain;
  } skw_decision_t;

  // ==========================================================================
  // Register map
  // ==========================================================================
  // verilog_format: off
  localparam int ADDR_W = 12;
  localparam int DATA_W = 32;
  localparam int STRB_W = DATA_W / 8;
  localparam int WORD_W = ADDR_W - 2;

  localparam logic [ADDR_W-1:0] REG_ID           = 12'h000;
  localparam logic [ADDR_W-1:0] REG_CTRL         = 12'h004;
  localparam logic [ADDR_W-1:0] REG_CMD          = 12'h008;
  localparam logic [ADDR_W-1:0] REG_WINDOW       = 12'h00C;
  localparam logic [ADDR_W-1:0] REG_INTV         = 12'h010;
  localparam logic [ADDR_W-1:0] REG_STEP         = 12'h014;
  localparam logic [ADDR_W-1:0] REG_REJECT       = 12'h018;
  localparam logic [ADDR_W-1:0] REG_CLIP_MAX     = 12'h01C;
  localparam logic [ADDR_W-1:0] REG_SUPV         = 12'h020;
  localparam logic [ADDR_W-1:0] REG_AGREE        = 12'h024;
  localparam logic [ADDR_W-1:0] REG_STATUS       = 12'h040;
  localparam logic [ADDR_W-1:0] REG_IRQ_EN       = 12'h044;
  localparam logic [ADDR_W-1:0] REG_STATE        = 12'h048;
  localparam logic [ADDR_W-1:0] REG_WINDOW_CNT   = 12'h04C;
  localparam logic [ADDR_W-1:0] REG_MISSING_CNT  = 12'h050;
  localparam logic [ADDR_W-1:0] REG_ET_ERR_CNT   = 12'h054;
  localparam logic [ADDR_W-1:0] REG_ROT_ERR_CNT  = 12'h058;
  localparam logic [ADDR_W-1:0] REG_OVERFLOW_CNT = 12'h05C;
  localparam logic [ADDR_W-1:0] REG_REJECT_CNT   = 12'h060;
  localparam logic [ADDR_W-1:0] REG_SAT_CNT      = 12'h064;
  localparam logic [ADDR_W-1:0] REG_ROLLBACK_CNT = 12'h068;
  localparam logic [ADDR_W-1:0] REG_REFUSED_CNT  = 12'h06C;
  localparam logic [ADDR_W-1:0] REG_DIAG_DERIV   = 12'h070;
  localparam logic [ADDR_W-1:0] REG_DIAG_RESIDUE = 12'h074;
  localparam logic [ADDR_W-1:0] REG_DIAG_CAUSE   = 12'h078;
  localparam logic [ADDR_W-1:0] REG_DIAG_POWER   = 12'h07C;
  localparam logic [ADDR_W-1:0] REG_STAGE_SKEW   = 12'h100;
  localparam logic [ADDR_W-1:0] REG_STAGE_OFS    = 12'h140;
  localparam logic [ADDR_W-1:0] REG_STAGE_GAIN   = 12'h180;
  localparam logic [ADDR_W-1:0] REG_ACT_SKEW     = 12'h200;
  localparam logic [ADDR_W-1:0] REG_ACT_SKEW2    = 12'h240;
  localparam logic [ADDR_W-1:0] REG_ACT_OFS      = 12'h280;
  localparam logic [ADDR_W-1:0] REG_ACT_GAIN     = 12'h2C0;
  localparam logic [ADDR_W-1:0] REG_SNAP_SKEW    = 12'h300;
  localparam logic [ADDR_W-1:0] REG_SNAP_OFS     = 12'h340;
  localparam logic [ADDR_W-1:0] REG_SNAP_GAIN    = 12'h380;
  localparam logic [ADDR_W-1:0] REG_ACT_SKEW3    = 12'h3C0;

  localparam logic [15:0] ID_MAGIC = 16'h534B;
  // verilog_format: on

  // status and interrupt bit positions
  // verilog_format: off
  localparam int ST_LOCK_TIMEOUT = 0;
  localparam int ST_MISSING      = 1;
  localparam int ST_ET_ERR       = 2;
  localparam int ST_ROT_ERR      = 3;
  localparam int ST_OVERFLOW     = 4;
  localparam int ST_WIN_DONE     = 5;
  localparam int ST_WIN_REJECT   = 6;
  localparam int ST_SATURATE     = 7;
  localparam int ST_LOAD_DONE    = 8;
  localparam int ST_LOAD_REFUSED = 9;
  localparam int ST_ROLLBACK     = 10;
  localparam int ST_SNAPSHOT     = 11;
  localparam int ST_HOLD         = 12;
  localparam int STATUS_W        = 13;
  // verilog_format: on

  // counters in map order from WINDOW_CNT on
  // verilog_format: off
  localparam int CNT_WINDOW   = 0;
  localparam int CNT_MISSING  = 1;
  localparam int CNT_ET_ERR   = 2;
  localparam int CNT_ROT_ERR  = 3;
  localparam int CNT_OVERFLOW = 4;
  localparam int CNT_REJECT   = 5;
  localparam int CNT_SAT      = 6;
  localparam int CNT_ROLLBACK = 7;
  localparam int CNT_REFUSED  = 8;
  localparam int CNT_NUM      = 9;
  localparam int COUNTER_W    = DATA_W;
  // verilog_format: on

  // ==========================================================================
  // Register fields and words
  // ==========================================================================
  // verilog_format: off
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
  localparam int CLIP_MAX_FIELD      = 0;
  localparam int SUPV_REF_SHIFT      = 0;
  localparam int SUPV_SNAP_RUN       = 8;
  localparam int SUPV_ROLL_RUN       = 16;
  localparam int SUPV_GROWTH_SHIFT   = 24;
  localparam int SUPV_GEAR_RUN       = 28;
  localparam int AGREE_SHIFT_FIELD   = 0;
  localparam int AGREE_HOLD_LIMIT    = 4;
  localparam int STATE_LOCKED        = 0;
  localparam int STATE_LOAD_PENDING  = 1;
  localparam int STATE_BANK          = 2;
  localparam int STATE_ROT_FAULT     = 3;
  localparam int STATE_ROT           = 4;
  localparam int STATE_GEAR          = 8;
  localparam int DIAG_DERIV_EXP      = 0;
  localparam int DIAG_DERIV_POS      = 8;
  // verilog_format: on

  // words the register file reads back and merges writes into
  typedef struct packed {
    logic [DATA_W-1:0] ctrl;
    logic [DATA_W-1:0] window;
    logic [DATA_W-1:0] intv;
    logic [DATA_W-1:0] step;
    logic [DATA_W-1:0] reject;
    logic [DATA_W-1:0] clip;
    logic [DATA_W-1:0] supv;
    logic [DATA_W-1:0] agree;
    logic [DATA_W-1:0] status;
    logic [DATA_W-1:0] irq_en;
    logic [DATA_W-1:0] state;
    logic [DATA_W-1:0] deriv;
  } skw_reg_words_t;

  function automatic logic [DATA_W-1:0] expand_strobe(input logic [STRB_W-1:0] strobe);
    logic [DATA_W-1:0] mask;
    for (int b = 0; b < STRB_W; b++) begin
      mask[8*b+:8] = {8{strobe[b]}};
    end
    return mask;
  endfunction

  function automatic logic [DATA_W-1:0] merge_word(input logic [DATA_W-1:0] current,
                                                   input logic [DATA_W-1:0] data,
                                                   input logic [DATA_W-1:0] byte_mask);
    return (data & byte_mask) | (current & ~byte_mask);
  endfunction

  // ==========================================================================
  // Elaboration-time helpers
  // ==========================================================================
  function automatic int unresolved_bits(input int m, input int n);
    return (n + m - 1) / m;
  endfunction

  function automatic int y_width(input int n);
    return n + 2 + Y_FRAC;
  endfunction

  function automatic int lane_delay(input int lane, input int m);
    return (lane >= m / 2) ? 1 : 0;
  endfunction

  // A constant-coefficient tree deeper than FIR_LEVELS_MAX full adders leaves
  // too little of the clock for its final add, so its sum and carry are
  // registered first.
  localparam int FIR_LEVELS_MAX = 6;

  // Widest carry-propagate add of one stage. A wider carry-save pair is added
  // over two stages with a registered carry.
  localparam int ADD_W_MAX = 32;

  function automatic int csd_weight(input int value);
    int rest;
    int weight;
    rest   = value;
    weight = 0;
    while (rest != 0) begin
      if (rest[0]) begin
        weight++;
        rest = rest - (2 - (rest & 3));
      end
      rest = rest >>> 1;
    end
    return weight;
  endfunction

  function automatic int tree_levels(input int rows);
    int count;
    int levels;
    count  = rows;
    levels = 0;
    while (count > 2) begin
      count = 2 * (count / 3) + count % 3;
      levels++;
    end
    return levels;
  endfunction

  // 12M times the pseudo-inverse of U, entry at circular distance d
  function automatic int upinv_entry(input int m, input int d);
    return (m * m - 1) - 6 * d * (m - d);
  endfunction

  function automatic int upinv_shift(input int m);
    return $clog2(m) + 4;
  endfunction

endpackage
