// ============================================================================
// skw_sched.sv : frame timing, skip schedule and window timeline
// ============================================================================
module skw_sched
  import skw_pkg::*;
#(
    parameter int M = 16
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        cap_sched_lock,
    input  skw_sched_cfg_t              reg_sched_cfg,
    input  skw_loop_cfg_t               reg_loop_cfg,
    input  logic                        store_sched_swap,
    output logic                        sched_div_skip_q,
    output logic                        sched_reg_locked,
    output logic           [ ROT_W-1:0] sched_reg_rot,
    output logic                        sched_reg_bank,
    output logic                        sched_store_decide,
    output logic                        sched_store_swap,
    output logic           [ ROT_W-1:0] sched_cap_rot_q,
    output logic                        sched_cap_skip_q,
    output logic                        sched_cap_skip_next_q,
    output logic                        sched_cap_measured_q,
    output logic                        sched_cap_out_en_q,
    output logic                        sched_cap_bank_q,
    output logic           [RATE_W-1:0] sched_cap_rate_q,
    output skw_window_t                 sched_loop_window_q
);

  // ==========================================================================
  // Parameters
  // ==========================================================================
  // verilog_format: off
  localparam int LM           = $clog2(M);
  localparam int FRAME_W      = 16;
  localparam int OFFSET_W     = LOG2_L_MAX + 1;
  localparam int LOOKAHEAD    = SKIP_LEAD + 1;
  localparam int CAPTURE_LAG  = 2;
  localparam int INFO_DEPTH   = SKIP_LEAD + CAPTURE_LAG;
  localparam int LOCK_SEEN    = 1;
  localparam int SAMPLE_FRAME = FIRST_WINDOW_FRAME - SWAP_LEAD;
  localparam int DITHER_W     = 16;

  localparam logic [ FRAME_W-1:0] LOCK_LEAD_FRAME = FRAME_W'(LOCK_SEEN + 1 + LOOKAHEAD);
  localparam logic [ FRAME_W-1:0] OUTPUT_FRAME    = FRAME_W'(FIRST_OUTPUT_FRAME);
  localparam logic [ FRAME_W-1:0] SETTINGS_FRAME  = FRAME_W'(SAMPLE_FRAME);
  localparam logic [ FRAME_W-1:0] LAST_PRE_FRAME  = FRAME_W'(FIRST_WINDOW_FRAME - 1);
  localparam logic [OFFSET_W-1:0] DECIDE_OFFSET   = OFFSET_W'(GAP_FRAMES - DECIDE_LEAD);
  localparam logic [OFFSET_W-1:0] SWAP_OFFSET     = OFFSET_W'(GAP_FRAMES - SWAP_LEAD);
  localparam logic [OFFSET_W-1:0] LAST_OFFSET     = OFFSET_W'(GAP_FRAMES - 1);
  localparam logic [  RATE_W-1:0] LAST_RATE       = RATE_W'(RATE_NUM - 1);
  localparam logic [DITHER_W-1:0] DITHER_SEED     = 16'hACE1;
  localparam logic [DITHER_W-1:0] DITHER_TAPS     = 16'hB400;
  // verilog_format: on

  typedef enum logic [1:0] {
    SCHED_IDLE,
    SCHED_PRE,
    SCHED_RUN
  } sched_state_e;

  typedef struct packed {
    logic              skip;
    logic [ROT_W-1:0]  rot;
    logic              measured;
    logic              out_en;
    logic [RATE_W-1:0] rate;
  } frame_info_t;

  typedef struct packed {
    logic decide;
    logic swap;
    logic sample;
  } frame_event_t;

  // ==========================================================================
  // Lookahead frame
  // ==========================================================================
  // The lookahead frame a is held in clock t_a - LOOKAHEAD. Lock is seen in
  // t_0 + LOCK_SEEN, which places lookahead frame LOCK_LEAD_FRAME in the next
  // clock. Frames below it keep the reset values all the way down the line.
  sched_state_e                  state_q;
  logic           [ FRAME_W-1:0] lead_frame_q;
  logic           [OFFSET_W-1:0] lead_offset_q;
  logic           [  LOG2_W-1:0] window_log2_period_q;
  logic           [ PHASE_W-1:0] window_phase_q;
  logic           [ FRAME_W-1:0] window_period_mask_q;
  logic           [ FRAME_W-1:0] window_skip_phase_q;
  logic           [DITHER_W-1:0] next_dither_q;
  skw_sched_cfg_t                next_cfg_q;
  skw_loop_cfg_t                 next_loop_q;
  logic           [OFFSET_W-1:0] window_len_q;
  logic           [OFFSET_W-1:0] window_decide_q;
  logic           [OFFSET_W-1:0] window_swap_q;
  logic           [OFFSET_W-1:0] window_last_q;
  logic           [OFFSET_W-1:0] next_len;
  logic           [  RATE_W-1:0] next_rate;
  logic           [  LOG2_W-1:0] next_period_log2;
  logic           [ FRAME_W-1:0] next_period_mask;
  logic           [ FRAME_W-1:0] next_skip_phase;
  logic           [DITHER_W-1:0] dither_stepped;
  logic                          next_step_changed;
  logic                          next_restart;
  logic                          running;
  logic                          pre_window;
  logic                          phase_match;
  logic                          window_end;
  logic                          load_window;
  logic                          lead_skip;
  logic                          lead_measured;
  logic                          lead_out_en;
  frame_event_t                  lead_event;

  assign running     = (state_q == SCHED_RUN);
  assign pre_window  = (state_q == SCHED_PRE);
  assign window_end  = running && (lead_offset_q == window_last_q);
  assign load_window = (pre_window && (lead_frame_q == LAST_PRE_FRAME)) || window_end;
  assign next_len    = OFFSET_W'(1) << next_cfg_q.log2_l;
  assign phase_match = (lead_frame_q & window_period_mask_q) == window_skip_phase_q;

  always_comb begin
    lead_skip         = running && sched_loop_window_q.intv_en && phase_match;
    lead_measured     = running && (lead_offset_q < window_len_q);
    lead_out_en       = running || (pre_window && (lead_frame_q >= OUTPUT_FRAME));
    lead_event.decide = running && (lead_offset_q == window_decide_q);
    lead_event.swap   = running && (lead_offset_q == window_swap_q);
    lead_event.sample = lead_event.swap || (pre_window && (lead_frame_q == SETTINGS_FRAME));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= SCHED_IDLE;
      lead_frame_q  <= '0;
      lead_offset_q <= '0;
    end else begin
      unique case (state_q)
        SCHED_IDLE: begin
          if (cap_sched_lock) begin
            state_q      <= SCHED_PRE;
            lead_frame_q <= LOCK_LEAD_FRAME;
          end
        end
        SCHED_PRE: begin
          lead_frame_q <= lead_frame_q + FRAME_W'(1);
          if (load_window) begin
            state_q       <= SCHED_RUN;
            lead_offset_q <= '0;
          end
        end
        default: begin
          lead_frame_q  <= lead_frame_q + FRAME_W'(1);
          lead_offset_q <= window_end ? '0 : lead_offset_q + OFFSET_W'(1);
        end
      endcase
    end
  end

  // ==========================================================================
  // Window settings
  // ==========================================================================
  // The skip period is PERIOD shifted down by the rate. The shift saturates
  // at one frame, so an illegal LOG2_PERIOD below 2 still gives a defined
  // schedule.
  assign next_rate = (pre_window || (sched_loop_window_q.rate == LAST_RATE)) ?
      '0 : sched_loop_window_q.rate + RATE_W'(1);
  assign next_period_log2 = (next_cfg_q.log2_period > LOG2_W'(next_rate)) ?
      next_cfg_q.log2_period - LOG2_W'(next_rate) : '0;
  assign next_period_mask = ~({FRAME_W{1'b1}} << next_period_log2);

  // skip dither
  // The period divides 2^16, so the phase add may wrap at the frame width.
  assign dither_stepped = (next_dither_q >> 1) ^ (next_dither_q[0] ? DITHER_TAPS : '0);
  assign next_skip_phase = (next_cfg_q.phase + next_dither_q) & next_period_mask;

  // restart and step-change flags
  assign next_step_changed = (next_loop_q.skew_shift != sched_loop_window_q.loop.skew_shift) ||
      (next_loop_q.skew_shift_max != sched_loop_window_q.loop.skew_shift_max) ||
      (next_loop_q.ofs_shift != sched_loop_window_q.loop.ofs_shift) ||
      (next_loop_q.gain_shift != sched_loop_window_q.loop.gain_shift);
  assign next_restart = next_step_changed ||
      (next_cfg_q.log2_l != sched_loop_window_q.log2_l) ||
      (next_cfg_q.log2_period != window_log2_period_q) ||
      (next_cfg_q.phase != window_phase_q) ||
      (next_cfg_q.intv_en != sched_loop_window_q.intv_en);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_log2_period_q <= '0;
      window_phase_q       <= '0;
      window_period_mask_q <= '0;
      window_skip_phase_q  <= '0;
      next_dither_q        <= DITHER_SEED;
      window_len_q         <= '0;
      window_decide_q      <= '0;
      window_swap_q        <= '0;
      window_last_q        <= '0;
      sched_loop_window_q  <= '0;
    end else if (load_window) begin
      window_log2_period_q             <= next_cfg_q.log2_period;
      window_phase_q                   <= next_cfg_q.phase;
      window_period_mask_q             <= next_period_mask;
      window_skip_phase_q              <= next_skip_phase;
      next_dither_q                    <= dither_stepped;
      window_len_q                     <= next_len;
      window_decide_q                  <= next_len + DECIDE_OFFSET;
      window_swap_q                    <= next_len + SWAP_OFFSET;
      window_last_q                    <= next_len + LAST_OFFSET;
      sched_loop_window_q.loop         <= next_loop_q;
      sched_loop_window_q.log2_l       <= next_cfg_q.log2_l;
      sched_loop_window_q.intv_en      <= next_cfg_q.intv_en;
      sched_loop_window_q.rate         <= next_rate;
      sched_loop_window_q.restart      <= !pre_window && next_restart;
      sched_loop_window_q.step_changed <= !pre_window && next_step_changed;
    end
  end

  // ==========================================================================
  // Frame line
  // ==========================================================================
  frame_info_t  [ INFO_DEPTH:0] info_q;
  frame_event_t [  SKIP_LEAD:0] event_q;
  frame_event_t                 nominal_event;
  logic                         bank_q;
  logic         [CAPTURE_LAG:1] bank_delay_q;

  logic         [       LM-1:0] rot_next;

  assign nominal_event = event_q[SKIP_LEAD];
  assign rot_next      = info_q[0].rot[LM-1:0] + LM'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      info_q       <= '0;
      event_q      <= '0;
      bank_q       <= 1'b0;
      bank_delay_q <= '0;
    end else begin
      info_q[0].skip     <= lead_skip;
      info_q[0].measured <= lead_measured;
      info_q[0].out_en   <= lead_out_en;
      info_q[0].rate     <= sched_loop_window_q.rate;
      if (lead_skip) begin
        info_q[0].rot <= ROT_W'(rot_next);
      end
      event_q[0] <= lead_event;
      for (int k = 1; k <= INFO_DEPTH; k++) begin
        info_q[k] <= info_q[k-1];
      end
      for (int k = 1; k <= SKIP_LEAD; k++) begin
        event_q[k] <= event_q[k-1];
      end

      // The store flag is taken in the clock before the swap frame so that the
      // bank bit is already new in the swap frame's own clock.
      if (event_q[SKIP_LEAD-1].swap && store_sched_swap) begin
        bank_q <= !bank_q;
      end
      bank_delay_q[1] <= bank_q;
      for (int k = 2; k <= CAPTURE_LAG; k++) begin
        bank_delay_q[k] <= bank_delay_q[k-1];
      end
    end
  end

  // settings of the next window
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_cfg_q  <= '0;
      next_loop_q <= '0;
    end else if (nominal_event.sample) begin
      next_cfg_q  <= reg_sched_cfg;
      next_loop_q <= reg_loop_cfg;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign sched_div_skip_q      = info_q[0].skip;
  assign sched_reg_locked      = (state_q != SCHED_IDLE);
  assign sched_reg_rot         = info_q[SKIP_LEAD].rot;
  assign sched_reg_bank        = bank_q;
  assign sched_store_decide    = nominal_event.decide;
  assign sched_store_swap      = nominal_event.swap;
  assign sched_cap_rot_q       = info_q[INFO_DEPTH].rot;
  assign sched_cap_skip_q      = info_q[INFO_DEPTH].skip;
  assign sched_cap_skip_next_q = info_q[INFO_DEPTH-1].skip;
  assign sched_cap_measured_q  = info_q[INFO_DEPTH].measured;
  assign sched_cap_out_en_q    = info_q[INFO_DEPTH].out_en;
  assign sched_cap_bank_q      = bank_delay_q[CAPTURE_LAG];
  assign sched_cap_rate_q      = info_q[INFO_DEPTH].rate;

endmodule
