// ============================================================================
// skw_sched_formal.sv : window timeline, skip schedule and bank harness
// ============================================================================
module skw_sched_formal
  import skw_pkg::*;
#(
    parameter int M = 4
) (
    input logic           clk_i,
    input logic           rst_ni,
    input logic           lock_i,
    input skw_sched_cfg_t reg_sched_cfg,
    input skw_loop_cfg_t  reg_loop_cfg,
    input logic           store_sched_swap
);

  // verilog_format: off
  localparam int OFFSET_W      = LOG2_L_MAX + 1;
  localparam int COUNT_W       = 7;
  localparam int LOOKAHEAD     = SKIP_LEAD + 1;
  localparam int LOCK_SEEN     = 1;
  localparam int SAMPLE_FRAME  = FIRST_WINDOW_FRAME - SWAP_LEAD;
  localparam int DECIDE_OFFSET = GAP_FRAMES - DECIDE_LEAD;
  localparam int SWAP_OFFSET   = GAP_FRAMES - SWAP_LEAD;
  localparam int FRAME_W       = 16;
  localparam int DITHER_W      = 16;

  localparam logic [DITHER_W-1:0] DITHER_FIRST = 16'hACE1;
  localparam logic [DITHER_W-1:0] DITHER_TAPS  = 16'hB400;
  // verilog_format: on

  // ==========================================================================
  // Design
  // ==========================================================================
  logic                    cap_sched_lock;
  logic                    sched_div_skip_q;
  logic                    settings_sample;
  logic                    sched_reg_locked;
  logic        [ROT_W-1:0] sched_reg_rot;
  logic                    sched_reg_bank;
  logic                    sched_store_decide;
  logic                    sched_store_swap;
  skw_window_t             sched_loop_window_q;

  /* verilator lint_off PINCONNECTEMPTY */
  skw_sched #(
      .M(M)
  ) u_sched (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .cap_sched_lock       (cap_sched_lock),
      .reg_sched_cfg        (reg_sched_cfg),
      .reg_loop_cfg         (reg_loop_cfg),
      .store_sched_swap     (store_sched_swap),
      .sched_div_skip_q     (sched_div_skip_q),
      .sched_reg_locked     (sched_reg_locked),
      .sched_reg_rot        (sched_reg_rot),
      .sched_reg_bank       (sched_reg_bank),
      .sched_store_decide   (sched_store_decide),
      .sched_store_swap     (sched_store_swap),
      .sched_cap_rot_q      (),
      .sched_cap_skip_q     (),
      .sched_cap_skip_next_q(),
      .sched_cap_measured_q (),
      .sched_cap_out_en_q   (),
      .sched_cap_bank_q     (),
      .sched_cap_rate_q     (),
      .sched_loop_window_q  (sched_loop_window_q)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign settings_sample = u_sched.nominal_event.sample;

  // ==========================================================================
  // Reference timeline
  // ==========================================================================
  // The reference counts frame numbers and window offsets from the spec and
  // runs LOOKAHEAD frames ahead of the nominal frame, as a scheduler must to
  // place a request 4 clocks early. Its window events are then delayed to the
  // nominal clock of their frame. Capture reports lock once per reset, in the
  // nominal clock of frame 1.
  typedef struct packed {
    logic decide;
    logic swap;
    logic sample;
  } window_event_t;

  logic                         started_q;
  logic                         seen_lock_q;
  logic          [ COUNT_W-1:0] frame_q;
  logic                         in_window_q;
  logic          [OFFSET_W-1:0] offset_q;
  logic          [         4:0] log2_length_q;
  logic          [         4:0] next_log2_length_q;
  window_event_t [ LOOKAHEAD:1] event_q;
  window_event_t                lead_event;
  window_event_t                nominal;
  logic          [OFFSET_W-1:0] length;
  logic                         window_last;
  logic                         bank_q;
  logic                         store_q;

  initial started_q = 1'b0;

  assign cap_sched_lock = lock_i && !seen_lock_q && rst_ni;
  assign length = OFFSET_W'(1) << log2_length_q;
  assign window_last = in_window_q && (offset_q == length + OFFSET_W'(GAP_FRAMES - 1));
  assign lead_event.decide = in_window_q && (offset_q == length + OFFSET_W'(DECIDE_OFFSET));
  assign lead_event.swap = in_window_q && (offset_q == length + OFFSET_W'(SWAP_OFFSET));
  assign lead_event.sample = lead_event.swap ||
                             (seen_lock_q && !in_window_q && frame_q == COUNT_W'(SAMPLE_FRAME));
  assign nominal = event_q[LOOKAHEAD];

  // a plain always block, because its registers start from initial values
  always @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_lock_q        <= 1'b0;
      frame_q            <= '0;
      in_window_q        <= 1'b0;
      offset_q           <= '0;
      log2_length_q      <= '0;
      next_log2_length_q <= '0;
      event_q            <= '0;
      bank_q             <= 1'b0;
      store_q            <= 1'b0;
    end else begin
      bank_q  <= sched_reg_bank;
      store_q <= store_sched_swap;
      event_q <= {event_q[LOOKAHEAD-1:1], lead_event};
      if (cap_sched_lock) begin
        seen_lock_q <= 1'b1;
        frame_q     <= COUNT_W'(LOCK_SEEN + 1 + LOOKAHEAD);
      end else if (seen_lock_q && !in_window_q) begin
        frame_q <= frame_q + COUNT_W'(1);
        if (frame_q == COUNT_W'(FIRST_WINDOW_FRAME - 1)) begin
          in_window_q   <= 1'b1;
          offset_q      <= '0;
          log2_length_q <= next_log2_length_q;
        end
      end else if (in_window_q) begin
        if (window_last) begin
          offset_q      <= '0;
          log2_length_q <= next_log2_length_q;
        end else begin
          offset_q <= offset_q + OFFSET_W'(1);
        end
      end
      if (nominal.sample) begin
        next_log2_length_q <= reg_sched_cfg.log2_l;
      end
    end
  end

  // ==========================================================================
  // Reference skip schedule and window settings
  // ==========================================================================
  // The rate counts windows from window 0 modulo three, and a lookahead frame
  // is a skip frame when it lies PHASE plus the window's dither frames past a
  // multiple of the period of its window's rate. The dither steps once per
  // window from 0xACE1 at window 0. A LOG2_PERIOD below the rate is illegal
  // and is taken as a period of one frame.
  logic           [ FRAME_W-1:0] lead_number_q;
  skw_sched_cfg_t                next_settings_q;
  skw_loop_cfg_t                 next_loop_q;
  skw_sched_cfg_t                settings_q;
  skw_loop_cfg_t                 loop_q;
  logic           [  RATE_W-1:0] rate_q;
  logic           [DITHER_W-1:0] dither_q;
  logic           [DITHER_W-1:0] window_dither_q;
  logic                          restart_q;
  logic                          step_changed_q;
  logic                          skip_q;
  logic                          window_start;
  logic                          first_start;
  logic           [         4:0] period_log2;
  logic           [ FRAME_W-1:0] period_mask;
  logic           [ FRAME_W-1:0] lead_distance;
  logic                          lead_skip;
  logic                          step_differs;
  logic                          settings_differ;

  assign first_start = seen_lock_q && !in_window_q && frame_q == COUNT_W'(FIRST_WINDOW_FRAME - 1);
  assign window_start = first_start || window_last;
  assign period_log2 = (settings_q.log2_period >= 5'(rate_q)) ?
      settings_q.log2_period - 5'(rate_q) : '0;
  assign period_mask = (FRAME_W'(1) << period_log2) - FRAME_W'(1);
  assign lead_distance = lead_number_q - FRAME_W'(settings_q.phase) - FRAME_W'(window_dither_q);
  assign lead_skip = in_window_q && settings_q.intv_en && ((lead_distance & period_mask) == '0);
  assign step_differs = next_loop_q.skew_shift != loop_q.skew_shift ||
      next_loop_q.skew_shift_max != loop_q.skew_shift_max ||
      next_loop_q.ofs_shift != loop_q.ofs_shift || next_loop_q.gain_shift != loop_q.gain_shift;
  assign settings_differ = next_settings_q.log2_l != settings_q.log2_l ||
      next_settings_q.log2_period != settings_q.log2_period ||
      next_settings_q.phase != settings_q.phase || next_settings_q.intv_en != settings_q.intv_en;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_number_q   <= '0;
      next_settings_q <= '0;
      next_loop_q     <= '0;
      settings_q      <= '0;
      loop_q          <= '0;
      rate_q          <= '0;
      dither_q        <= DITHER_FIRST;
      window_dither_q <= '0;
      restart_q       <= 1'b0;
      step_changed_q  <= 1'b0;
      skip_q          <= 1'b0;
    end else begin
      skip_q <= lead_skip;
      if (cap_sched_lock) begin
        lead_number_q <= FRAME_W'(LOCK_SEEN + 1 + LOOKAHEAD);
      end else begin
        lead_number_q <= lead_number_q + FRAME_W'(1);
      end
      if (nominal.sample) begin
        next_settings_q <= reg_sched_cfg;
        next_loop_q     <= reg_loop_cfg;
      end
      if (window_start) begin
        settings_q      <= next_settings_q;
        loop_q          <= next_loop_q;
        rate_q          <= (first_start || rate_q == RATE_W'(RATE_NUM - 1)) ? '0 : rate_q + 1'b1;
        window_dither_q <= dither_q;
        dither_q        <= dither_q[0] ? ((dither_q >> 1) ^ DITHER_TAPS) : (dither_q >> 1);
        restart_q       <= !first_start && (step_differs || settings_differ);
        step_changed_q  <= !first_start && step_differs;
      end
    end
  end

  // ==========================================================================
  // Assumptions
  // ==========================================================================
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    assume (reg_sched_cfg.log2_l >= 5'(LOG2_L_MIN) && reg_sched_cfg.log2_l <= 5'(LOG2_L_MAX));
  end

  // ==========================================================================
  // Induction invariants
  // ==========================================================================
  // These tie the reference to the scheduler's own registers so that the
  // proof closes by induction at a small depth. The fourth encoding of the
  // scheduler state is unused.
  logic [OFFSET_W-1:0] decide_offset;
  logic [OFFSET_W-1:0] swap_offset;
  logic [OFFSET_W-1:0] last_offset;

  assign decide_offset = length + OFFSET_W'(DECIDE_OFFSET);
  assign swap_offset   = length + OFFSET_W'(SWAP_OFFSET);
  assign last_offset   = length + OFFSET_W'(GAP_FRAMES - 1);

  always @(posedge clk_i) begin
    if (rst_ni && started_q) begin
      assert (u_sched.state_q != 2'd3);
      assert (seen_lock_q == sched_reg_locked);
      assert (in_window_q == u_sched.running);
      assert (in_window_q || !seen_lock_q || (u_sched.lead_frame_q == 16'(frame_q)));
      assert (!seen_lock_q || in_window_q || frame_q < COUNT_W'(FIRST_WINDOW_FRAME));
      assert (!seen_lock_q || frame_q >= COUNT_W'(LOCK_SEEN + 1 + LOOKAHEAD));
      assert (!in_window_q || (u_sched.lead_offset_q == offset_q));
      assert (!in_window_q || (offset_q <= last_offset));
      assert (!in_window_q || (log2_length_q >= 5'(LOG2_L_MIN) && log2_length_q <= 5'(LOG2_L_MAX)));
      assert (!in_window_q || (u_sched.window_len_q == length));
      assert (!in_window_q || (u_sched.window_decide_q == decide_offset));
      assert (!in_window_q || (u_sched.window_swap_q == swap_offset));
      assert (!in_window_q || (u_sched.window_last_q == last_offset));
      assert (u_sched.next_cfg_q.log2_l == next_log2_length_q);
      assert (!seen_lock_q || (next_log2_length_q >= 5'(LOG2_L_MIN) &&
                               next_log2_length_q <= 5'(LOG2_L_MAX)) ||
              (!in_window_q && frame_q <= COUNT_W'(SAMPLE_FRAME + LOOKAHEAD)));
      for (int k = 0; k < LOOKAHEAD; k++) begin
        assert (u_sched.event_q[k] == event_q[k+1]);
      end
      assert (!seen_lock_q || (u_sched.lead_frame_q == lead_number_q));
      assert (u_sched.next_cfg_q == next_settings_q);
      assert (u_sched.next_loop_q == next_loop_q);
      assert (rate_q < RATE_W'(RATE_NUM));
      assert (!in_window_q || (u_sched.window_log2_period_q == settings_q.log2_period));
      assert (!in_window_q || (u_sched.window_phase_q == settings_q.phase));
      assert (!in_window_q || (u_sched.window_period_mask_q == period_mask));
      assert (u_sched.next_dither_q == dither_q);
      assert (!in_window_q || (u_sched.window_skip_phase_q ==
                               ((FRAME_W'(settings_q.phase) + FRAME_W'(window_dither_q)) &
                                period_mask)));
      assert (in_window_q || (sched_loop_window_q.intv_en == 1'b0));
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always @(posedge clk_i) begin
    if (rst_ni && started_q) begin
      assert (sched_store_swap == nominal.swap);
      assert (sched_store_decide == nominal.decide);
      assert (settings_sample == nominal.sample);
      assert ((sched_reg_bank == bank_q) || nominal.swap);
      assert (!nominal.swap || ((sched_reg_bank != bank_q) == store_q));
      assert (!sched_div_skip_q || in_window_q);
      assert (sched_div_skip_q == skip_q);
      assert (!in_window_q || (sched_loop_window_q.rate == rate_q));
      assert (!in_window_q || (sched_loop_window_q.loop == loop_q));
      assert (!in_window_q || (sched_loop_window_q.log2_l == settings_q.log2_l));
      assert (!in_window_q || (sched_loop_window_q.intv_en == settings_q.intv_en));
      assert (!in_window_q || (sched_loop_window_q.restart == restart_q));
      assert (!in_window_q || (sched_loop_window_q.step_changed == step_changed_q));
      cover (nominal.sample && seen_lock_q);
      cover (sched_div_skip_q);
    end
  end

endmodule
