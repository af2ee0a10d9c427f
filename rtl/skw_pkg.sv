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
  localparam int NORM_W       = 32;
  localparam int E_W          = 24;
  localparam int DIR_W        = 16;
  localparam int GEAR_W       = 4;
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
    logic signed [OFS_W-1:0]  ofs;
    logic signed [GAIN_W-1:0] gain;
  } skw_coef_t;

  // ==========================================================================
  // Register fields as seen by the units
  // ==========================================================================
  typedef struct packed {
    logic [4:0]  log2_l;
    logic [4:0]  log2_period;
    logic [15:0] phase;
    logic        intv_en;
  } skw_sched_cfg_t;

  typedef struct packed {
    logic        skew_en;
    logic        ofs_en;
    logic        gain_en;
    logic        freeze;
    logic [3:0]  skew_shift;
    logic [3:0]  skew_shift_max;
    logic [3:0]  ofs_shift;
    logic [3:0]  gain_shift;
    logic [5:0]  pwr_min_exp;
    logic [5:0]  dexp_min;
    logic [5:0]  dexp_max;
    logic [16:0] clip_max;
    logic [3:0]  ref_shift;
    logic [3:0]  snap_run;
    logic [3:0]  roll_run;
    logic [2:0]  growth_shift;
    logic [3:0]  gear_run;
    logic [3:0]  agree_shift;
  } skw_loop_cfg_t;

  // ==========================================================================
  // Settings in effect for one window
  // ==========================================================================
  // restart clears the agreement history and step_changed also returns the
  // gear to zero, both from a comparison with the previous window's settings
  typedef struct packed {
    skw_loop_cfg_t     loop;
    logic [4:0]        log2_l;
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
  // Action taken at a window decision
  // ==========================================================================
  typedef enum logic [2:0] {
    ACT_NONE     = 3'd0,
    ACT_LOAD     = 3'd1,
    ACT_REFUSE   = 3'd2,
    ACT_ROLLBACK = 3'd3,
    ACT_COMMIT   = 3'd4,
    ACT_SATURATE = 3'd5
  } skw_action_e;

  // ==========================================================================
  // Register map
  // ==========================================================================
  // verilog_format: off
  localparam int ADDR_W = 12;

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
  // verilog_format: on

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

  // 12M times the pseudo-inverse of U, entry at circular distance d
  function automatic int upinv_entry(input int m, input int d);
    return (m * m - 1) - 6 * d * (m - d);
  endfunction

  function automatic int upinv_shift(input int m);
    return $clog2(m) + 4;
  endfunction

endpackage
