// ============================================================================
// skw_sched_checker.sv : skip schedule, rotation and bank assertions
// ============================================================================
module skw_sched_checker
  import skw_pkg::*;
#(
    parameter int M           = 16,
    parameter int CAPTURE_LAG = 2
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        cap_sched_lock,
    input skw_sched_cfg_t              reg_sched_cfg,
    input skw_loop_cfg_t               reg_loop_cfg,
    input logic                        store_sched_swap,
    input logic                        sched_div_skip_q,
    input logic                        settings_sample,
    input logic                        sched_reg_locked,
    input logic           [ ROT_W-1:0] sched_reg_rot,
    input logic                        sched_reg_bank,
    input logic                        sched_store_decide,
    input logic                        sched_store_swap,
    input logic           [ ROT_W-1:0] sched_cap_rot_q,
    input logic                        sched_cap_skip_q,
    input logic                        sched_cap_skip_next_q,
    input logic                        sched_cap_measured_q,
    input logic                        sched_cap_bank_q,
    input logic           [RATE_W-1:0] sched_cap_rate_q,
    input skw_window_t                 sched_loop_window_q
);

  // verilog_format: off
  localparam int REQUEST_LAG = SKIP_LEAD + CAPTURE_LAG;
  localparam int SWAP_DELAY  = DECIDE_LEAD - SWAP_LEAD;
  localparam int LOCK_SEEN   = 1;
  localparam int COUNT_W     = 8;
  localparam int COUNT_SAT   = (1 << COUNT_W) - 1;
  localparam int DECIDE_AT   = GAP_FRAMES - DECIDE_LEAD;
  localparam int HOLD_AFTER  = 2;
  localparam int DITHER_W    = 16;

  localparam logic [DITHER_W-1:0] DITHER_FIRST = 16'hACE1;
  localparam logic [DITHER_W-1:0] DITHER_TAPS  = 16'hB400;
  // verilog_format: on

  int unsigned fail_count;

  initial fail_count = 0;

  // ==========================================================================
  // Nominal frame count since lock
  // ==========================================================================
  logic [COUNT_W-1:0] nominal_count_q;
  logic               counting_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nominal_count_q <= '0;
      counting_q      <= 1'b0;
    end else begin
      if (cap_sched_lock && !counting_q) begin
        counting_q      <= 1'b1;
        nominal_count_q <= COUNT_W'(LOCK_SEEN + 1);
      end else if (counting_q && (nominal_count_q != COUNT_W'(COUNT_SAT))) begin
        nominal_count_q <= nominal_count_q + COUNT_W'(1);
      end
    end
  end

  // decisions of the last SWAP_DELAY clocks
  logic [SWAP_DELAY-1:0] decide_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decide_line_q <= '0;
    end else begin
      decide_line_q <= {decide_line_q[SWAP_DELAY-2:0], sched_store_decide};
    end
  end

  // ==========================================================================
  // Skip request
  // ==========================================================================
  // The frame line presents frame f to capture in clock t_f + CAPTURE_LAG, so a
  // request for f lies REQUEST_LAG clocks earlier.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sched_div_skip_q |-> ##REQUEST_LAG sched_cap_skip_q)
  else begin
    fail_count++;
    $error("skip request without a skip frame 4 clocks later");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) sched_cap_skip_q |-> $past(
      sched_div_skip_q, REQUEST_LAG
  ))
  else begin
    fail_count++;
    $error("skip frame without a request 4 clocks ahead");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sched_div_skip_q |->
      (sched_reg_locked && (nominal_count_q >= COUNT_W'(FIRST_WINDOW_FRAME - SKIP_LEAD))))
  else begin
    fail_count++;
    $error("skip request before frame 64");
  end

  // ==========================================================================
  // Rotation
  // ==========================================================================
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sched_cap_rot_q == (sched_cap_skip_q ?
      ROT_W'((int'($past(
      sched_cap_rot_q
  )) + 1) % M) : $past(
      sched_cap_rot_q
  )))
  else begin
    fail_count++;
    $error("rotation changed other than by one at a skip frame");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) sched_cap_skip_q == $past(
      sched_cap_skip_next_q
  ))
  else begin
    fail_count++;
    $error("skip_next disagrees with the following frame");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) sched_cap_rot_q == $past(
      sched_reg_rot, CAPTURE_LAG
  ))
  else begin
    fail_count++;
    $error("rotation to capture not the nominal one");
  end

  // ==========================================================================
  // Window events and bank
  // ==========================================================================
  assert property (@(posedge clk_i) disable iff (!rst_ni) $changed(
      sched_reg_bank
  ) |-> sched_store_swap)
  else begin
    fail_count++;
    $error("bank bit changed outside a swap frame");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sched_store_swap |-> (sched_reg_bank != $past(
      sched_reg_bank
  )) == $past(
      store_sched_swap
  ))
  else begin
    fail_count++;
    $error("bank bit does not follow the store at the swap frame");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) sched_cap_bank_q == $past(
      sched_reg_bank, CAPTURE_LAG
  ))
  else begin
    fail_count++;
    $error("bank to capture not the nominal one");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sched_store_decide |-> ##SWAP_DELAY sched_store_swap)
  else begin
    fail_count++;
    $error("decision not followed by a swap 32 frames later");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sched_store_swap |-> (settings_sample && decide_line_q[SWAP_DELAY-1]))
  else begin
    fail_count++;
    $error("swap frame without its decision or settings sample");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (sched_store_decide || sched_store_swap) |-> ##CAPTURE_LAG !sched_cap_measured_q)
  else begin
    fail_count++;
    $error("decision or swap inside the measured frames");
  end

  // ==========================================================================
  // Skip schedule and window settings
  // ==========================================================================
  // The settings sampled at frame 48 and at every swap frame belong to the
  // next window. The checker follows the window starts on the nominal frame
  // number and derives each frame's rate, period, dither and skip from the
  // sampled registers and the window count alone. The window settings must
  // be in effect from the clock before the window's first frame until two
  // clocks after its decision.
  typedef struct packed {
    skw_sched_cfg_t sched;
    skw_loop_cfg_t  loop;
  } settings_t;

  logic           [           31:0]             frame_number_q;
  logic           [           31:0]             next_start_q;
  logic           [           31:0]             window_start_q;
  logic           [           31:0]             window_count_q;
  logic           [   DITHER_W-1:0]             window_dither_q;
  settings_t                                    pending_q;
  skw_sched_cfg_t                               current_q;
  skw_window_t                                  window_expect_q;
  logic                                         window_open_q;
  logic           [CAPTURE_LAG-1:0]             skip_line_q;
  logic           [CAPTURE_LAG-1:0][RATE_W-1:0] rate_line_q;
  logic           [CAPTURE_LAG-1:0]             windowed_line_q;

  logic                                         window_starting;
  logic           [            4:0]             frame_log2_period;
  logic           [           15:0]             frame_phase;
  logic                                         frame_intv_en;
  logic           [           31:0]             frame_window;
  logic           [     RATE_W-1:0]             frame_rate;
  logic           [   DITHER_W-1:0]             frame_dither;
  logic                                         frame_windowed;
  logic                                         frame_skip;
  skw_window_t                                  window_expect;
  logic                                         window_hold;

  // A LOG2_PERIOD below the rate is illegal, and the period is then one frame.
  function automatic logic skip_of(input logic [31:0] frame, input logic [4:0] log2_period,
                                   input logic [15:0] phase, input logic [DITHER_W-1:0] dither,
                                   input logic [RATE_W-1:0] rate);
    int          period_log2;
    logic [31:0] period;
    period_log2 = int'(log2_period) - int'(rate);
    period = (period_log2 > 0) ? (32'd1 << period_log2) : 32'd1;
    return (frame % period) == ((32'(phase) + 32'(dither)) % period);
  endfunction

  // Galois shift register step
  function automatic logic [DITHER_W-1:0] dither_after(input logic [DITHER_W-1:0] dither);
    return dither[0] ? ((dither >> 1) ^ DITHER_TAPS) : (dither >> 1);
  endfunction

  always_comb begin
    window_starting = counting_q && (frame_number_q == next_start_q);
    frame_log2_period = window_starting ? pending_q.sched.log2_period : current_q.log2_period;
    frame_phase = window_starting ? pending_q.sched.phase : current_q.phase;
    frame_intv_en = window_starting ? pending_q.sched.intv_en : current_q.intv_en;
    frame_window = window_starting ? window_count_q : window_count_q - 32'd1;
    frame_rate = RATE_W'(frame_window % RATE_NUM);
    if (!window_starting) frame_dither = window_dither_q;
    else if (window_count_q == 0) frame_dither = DITHER_FIRST;
    else frame_dither = dither_after(window_dither_q);
    frame_windowed = counting_q && (window_starting || window_open_q);
    frame_skip = frame_windowed && frame_intv_en &&
        skip_of(frame_number_q, frame_log2_period, frame_phase, frame_dither, frame_rate);

    window_expect = window_expect_q;
    if (window_starting) begin
      window_expect.loop = pending_q.loop;
      window_expect.log2_l = pending_q.sched.log2_l;
      window_expect.intv_en = pending_q.sched.intv_en;
      window_expect.rate = frame_rate;
      window_expect.step_changed = window_open_q &&
          ((pending_q.loop.skew_shift != window_expect_q.loop.skew_shift) ||
           (pending_q.loop.skew_shift_max != window_expect_q.loop.skew_shift_max) ||
           (pending_q.loop.ofs_shift != window_expect_q.loop.ofs_shift) ||
           (pending_q.loop.gain_shift != window_expect_q.loop.gain_shift));
      window_expect.restart      = window_expect.step_changed || (window_open_q &&
          ((pending_q.sched.log2_l != current_q.log2_l) ||
           (pending_q.sched.log2_period != current_q.log2_period) ||
           (pending_q.sched.phase != current_q.phase) ||
           (pending_q.sched.intv_en != current_q.intv_en)));
    end
    window_hold = frame_windowed && ((frame_number_q - (window_starting ? frame_number_q :
        window_start_q)) <= (32'd1 << window_expect.log2_l) + 32'(DECIDE_AT + HOLD_AFTER));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_number_q  <= '0;
      next_start_q    <= 32'(FIRST_WINDOW_FRAME);
      window_start_q  <= '0;
      window_count_q  <= '0;
      window_dither_q <= '0;
      pending_q       <= '0;
      current_q       <= '0;
      window_expect_q <= '0;
      window_open_q   <= 1'b0;
      skip_line_q     <= '0;
      rate_line_q     <= '0;
      windowed_line_q <= '0;
    end else begin
      if (cap_sched_lock && !counting_q) begin
        frame_number_q <= 32'(LOCK_SEEN + 1);
      end else if (counting_q) begin
        frame_number_q <= frame_number_q + 32'd1;
      end
      if (settings_sample) begin
        pending_q <= '{sched: reg_sched_cfg, loop: reg_loop_cfg};
      end
      if (window_starting) begin
        current_q       <= pending_q.sched;
        window_expect_q <= window_expect;
        window_start_q  <= frame_number_q;
        window_count_q  <= window_count_q + 32'd1;
        window_dither_q <= frame_dither;
        window_open_q   <= 1'b1;
        next_start_q    <= frame_number_q + (32'd1 << pending_q.sched.log2_l) + 32'(GAP_FRAMES);
      end
      skip_line_q     <= {skip_line_q[CAPTURE_LAG-2:0], frame_skip};
      rate_line_q     <= {rate_line_q[CAPTURE_LAG-2:0], frame_rate};
      windowed_line_q <= {windowed_line_q[CAPTURE_LAG-2:0], frame_windowed};
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    windowed_line_q[CAPTURE_LAG-1] |-> (sched_cap_skip_q == skip_line_q[CAPTURE_LAG-1]))
  else begin
    fail_count++;
    $error("skip frame disagrees with PERIOD, PHASE, the dither and the window's rate");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    windowed_line_q[CAPTURE_LAG-1] |-> (sched_cap_rate_q == rate_line_q[CAPTURE_LAG-1]))
  else begin
    fail_count++;
    $error("frame rate is not the window number modulo three");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    window_hold |-> (sched_loop_window_q == window_expect))
  else begin
    fail_count++;
    $error("window settings not the sampled ones during the window");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) window_starting |-> $stable(
      sched_loop_window_q
  ))
  else begin
    fail_count++;
    $error("window settings not in effect before the window's first frame");
  end

  // ==========================================================================
  // One bank across every measured frame's filter span
  // ==========================================================================
  // The coarse and fine filters reach fewer than BANK_SPAN frames to either
  // side at every configuration, so the bank of the frames presented to
  // capture must hold for BANK_SPAN frames before a window's first measured
  // frame and after its last one. The counts start at zero in the frame after
  // the event, hence the comparison with BANK_SPAN - 1.
  localparam int BANK_SPAN = 16;

  logic [COUNT_W-1:0] since_bank_change_q;
  logic [COUNT_W-1:0] since_measured_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_bank_change_q <= COUNT_W'(COUNT_SAT);
      since_measured_q    <= COUNT_W'(COUNT_SAT);
    end else begin
      if (sched_cap_bank_q != $past(sched_cap_bank_q)) begin
        since_bank_change_q <= '0;
      end else if (since_bank_change_q != COUNT_W'(COUNT_SAT)) begin
        since_bank_change_q <= since_bank_change_q + COUNT_W'(1);
      end
      if (sched_cap_measured_q) begin
        since_measured_q <= '0;
      end else if (since_measured_q != COUNT_W'(COUNT_SAT)) begin
        since_measured_q <= since_measured_q + COUNT_W'(1);
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      sched_cap_measured_q
  ) |-> since_bank_change_q >= COUNT_W'(BANK_SPAN - 1))
  else begin
    fail_count++;
    $error("bank changed within the filter span before a window's first measured frame");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) (sched_cap_bank_q != $past(
      sched_cap_bank_q
  )) |-> (!sched_cap_measured_q && since_measured_q >= COUNT_W'(BANK_SPAN - 1)))
  else begin
    fail_count++;
    $error("bank changed within the filter span after a window's last measured frame");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    settings_sample |-> (sched_store_swap ||
                         (nominal_count_q == COUNT_W'(FIRST_WINDOW_FRAME - SWAP_LEAD))))
  else begin
    fail_count++;
    $error("settings sampled outside frame 48 and the swap frames");
  end

endmodule
