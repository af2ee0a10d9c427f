// ============================================================================
// skw_capture_scoreboard.sv : expected frames and schedule from the spec
// ============================================================================
module skw_capture_scoreboard
  import skw_pkg::*;
#(
    parameter int M = 16,
    parameter int N = 12
) (
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic           [           M-1:0][N-1:0] adc_word_i,
    input logic           [           M-1:0]        adc_valid_i,
    input logic           [           M-1:0]        adc_early_i,
    input skw_sched_cfg_t                           reg_sched_cfg,
    input logic                                     store_sched_swap,
    input skw_frame_t                               cap_og_frame_q,
    input logic           [           M-1:0][N-1:0] cap_og_word_q,
    input skw_mark_t      [           M-1:0]        cap_og_mark_q,
    input logic           [ $clog2(M+1)-1:0]        cap_reg_missing,
    input logic                                     cap_reg_et_err,
    input logic                                     cap_reg_rot_err,
    input logic                                     cap_reg_rot_fault,
    input logic                                     cap_reg_lock_timeout,
    input logic                                     cap_sup_stats_valid,
    input logic           [CLIP_COUNT_W-1:0]        cap_sup_clip_count,
    input logic           [           M-1:0]        cap_sup_stuck,
    input logic                                     cap_sup_bad,
    input logic                                     sched_div_skip_q,
    input logic                                     settings_sample,
    input logic                                     sched_reg_locked,
    input logic           [       ROT_W-1:0]        sched_reg_rot,
    input logic                                     sched_reg_bank,
    input logic                                     sched_store_decide,
    input logic                                     sched_store_swap
);

  // verilog_format: off
  localparam int GROUP_LANES   = M / 2;
  localparam int UNRESOLVED    = (N + M - 1) / M;
  localparam int RING          = 64;
  localparam int STATUS_DELAY  = 8;
  localparam int TIMEOUT_CLOCK = 1024;
  localparam int DECIDE_OFFSET = 208;
  localparam int SWAP_OFFSET   = 240;
  localparam int WINDOW_GAP    = 256;
  localparam int PERIOD_MIN    = 2;
  localparam int DITHER_FIRST  = 'hACE1;
  localparam int DITHER_TAPS   = 'hB400;
  // verilog_format: on

  typedef struct {
    int start;
    int length;
    int log2_period;
    int phase;
    int dither;
    bit intv_en;
    int rate;
  } window_t;

  typedef struct {
    int                  clip_count;
    logic [M-1:0][N-1:0] first_word;
    logic [M-1:0]        differ;
    bit                  bad;
  } window_stats_t;

  // ==========================================================================
  // Case state
  // ==========================================================================
  int                           latency;
  int unsigned                  error_count;
  int unsigned                  frames_checked;
  int unsigned                  windows_checked;
  int                           clock;
  int                           lock_clock;
  window_t                      windows          [   $];
  int                           rot_of           [int];
  bit                           skip_of          [int];
  bit                           bank_of          [int];
  int                           rot_known;

  logic          [M-1:0][N-1:0] record_word      [RING];
  logic          [M-1:0]        record_valid     [RING];
  logic          [M-1:0]        record_early     [RING];

  int                           expected_missing;
  int                           expected_et;
  int                           expected_rot;
  int                           first_rot_clock;
  int                           observed_missing;
  int                           observed_et;
  int                           observed_rot;
  int                           observed_timeout;
  int                           timeout_clock;

  window_stats_t                stats;
  bit                           stats_pending;
  int                           stats_deadline;
  int                           stats_clip;
  logic          [M-1:0]        stats_stuck;
  bit                           stats_bad;

  bit                           seen_reset;

  int unsigned                  skip_frames;
  int unsigned                  double_skips;
  int unsigned                  rot_wraps;
  int unsigned                  bank_changes;
  int unsigned                  stuck_windows;
  int unsigned                  bad_windows;
  int unsigned                  early_clips;
  int unsigned                  rate_windows     [   3];

  initial begin
    seen_reset  = 1'b0;
    latency     = 0;
    error_count = 0;
    clear_case();
    restart();
  end

  function automatic void clear_case();
    frames_checked   = 0;
    windows_checked  = 0;
    skip_frames      = 0;
    double_skips     = 0;
    rot_wraps        = 0;
    bank_changes     = 0;
    stuck_windows    = 0;
    bad_windows      = 0;
    early_clips      = 0;
    rate_windows     = '{0, 0, 0};
    expected_missing = 0;
    expected_et      = 0;
    expected_rot     = 0;
    observed_missing = 0;
    observed_et      = 0;
    observed_rot     = 0;
    observed_timeout = 0;
  endfunction

  function automatic void restart();
    clock      = -1;
    lock_clock = -1;
    windows.delete();
    rot_of.delete();
    skip_of.delete();
    bank_of.delete();
    rot_known       = -1;
    first_rot_clock = -1;
    timeout_clock   = -1;
    stats_pending   = 1'b0;
  endfunction

  function automatic string describe(skw_frame_t frame);
    return $sformatf(
        "valid %0b out_en %0b measured %0b skip %0b skip_next %0b bank %0b bad %0b rate %0d rot %0d",
        frame.valid,
        frame.out_en,
        frame.measured,
        frame.skip,
        frame.skip_next,
        frame.bank,
        frame.bad,
        frame.rate,
        frame.rot
    );
  endfunction

  function automatic void fail(string message);
    error_count++;
    if (error_count <= 20) $display("[%0t] scoreboard: %s", $time, message);
  endfunction

  // ==========================================================================
  // Schedule of the specification
  // ==========================================================================
  function automatic int window_of(int frame);
    for (int w = windows.size() - 1; w >= 0; w--) begin
      if (frame >= windows[w].start) begin
        if (frame >= windows[w].start + windows[w].length + WINDOW_GAP) return -2;
        return w;
      end
    end
    return -1;
  endfunction

  // Window w has rate w mod 3 and skips every 2^(LOG2_PERIOD - rate) frames,
  // with PHASE plus the window's dither taken modulo that period.
  function automatic bit frame_skip(int frame);
    int w;
    int period;
    if (frame < FIRST_WINDOW_FRAME) return 1'b0;
    w = window_of(frame);
    if (w < 0) begin
      fail($sformatf("frame %0d has no window settings", frame));
      return 1'b0;
    end
    if (windows[w].log2_period < PERIOD_MIN) begin
      fail($sformatf("window %0d has the illegal LOG2_PERIOD %0d", w, windows[w].log2_period));
      return 1'b0;
    end
    period = 1 << (windows[w].log2_period - windows[w].rate);
    return windows[w].intv_en &&
        ((frame % period) == ((windows[w].phase + windows[w].dither) % period));
  endfunction

  // frames before window 0 carry rate 0
  function automatic int rate_of(int frame);
    int w;
    w = window_of(frame);
    return (w < 0) ? 0 : windows[w].rate;
  endfunction

  function automatic int offset_of(int frame);
    int w;
    w = window_of(frame);
    return (w < 0) ? -1 : frame - windows[w].start;
  endfunction

  function automatic bit frame_measured(int frame);
    int w;
    w = window_of(frame);
    return (w >= 0) && (frame - windows[w].start < windows[w].length);
  endfunction

  function automatic bit frame_event(int frame, int event_offset);
    int w;
    w = window_of(frame);
    return (w >= 0) && (frame - windows[w].start == windows[w].length + event_offset);
  endfunction

  function automatic void extend_schedule(int frame);
    while (rot_known < frame) begin
      rot_known++;
      skip_of[rot_known] = frame_skip(rot_known);
      if (rot_known == 0) rot_of[0] = 0;
      else rot_of[rot_known] = (rot_of[rot_known-1] + int'(skip_of[rot_known])) % M;
    end
  endfunction

  // 16-bit Galois shift register, stepped once per window from window 0
  function automatic int dither_after(int dither);
    return (dither >> 1) ^ (((dither & 1) != 0) ? DITHER_TAPS : 0);
  endfunction

  function automatic void sample_settings(int frame);
    window_t entry;
    if (frame == FIRST_WINDOW_FRAME - SWAP_LEAD) begin
      entry.start = FIRST_WINDOW_FRAME;
    end else if (frame_event(frame, SWAP_OFFSET)) begin
      entry.start = windows[$].start + windows[$].length + WINDOW_GAP;
    end else begin
      return;
    end
    entry.length      = 1 << reg_sched_cfg.log2_l;
    entry.log2_period = int'(reg_sched_cfg.log2_period);
    entry.phase       = int'(reg_sched_cfg.phase);
    entry.intv_en     = reg_sched_cfg.intv_en;
    entry.rate        = windows.size() % 3;
    entry.dither      = (windows.size() == 0) ? DITHER_FIRST : dither_after(windows[$].dither);
    windows.push_back(entry);
  endfunction

  // ==========================================================================
  // Expected frame
  // ==========================================================================
  // A conversion cut short resolved only its upper N - U bits, and the sample
  // is clipped when those sit at a rail.
  function automatic bit rail_word(logic [N-1:0] word, bit early);
    int resolved;
    int value;
    resolved = early ? N - UNRESOLVED : N;
    value    = int'($signed(word)) >>> (N - resolved);
    return (value == -(1 << (resolved - 1))) || (value == (1 << (resolved - 1)) - 1);
  endfunction

  function automatic void check_frame(int frame);
    int                        rot;
    bit                        skip_next;
    logic       [M-1:0]        expect_flags;
    logic       [M-1:0]        received_flags;
    logic       [M-1:0]        valid;
    logic       [M-1:0][N-1:0] word;
    logic       [M-1:0]        early;
    logic       [M-1:0]        missing;
    int                        flagged;
    bit                        et_err;
    bit                        rot_err;
    bit                        bad;
    int                        clips;
    skw_frame_t                expect_frame;

    rot       = rot_of[frame];
    skip_next = skip_of[frame+1];
    clips     = 0;
    for (int s = 0; s < M; s++) begin
      int slot;
      slot              = (lock_clock + frame + ((s < GROUP_LANES) ? 0 : 1)) % RING;
      valid[s]          = record_valid[slot][s];
      word[s]           = record_word[slot][s];
      early[s]          = record_early[slot][s];
      expect_flags[s]   = skip_next && (s != rot);
      received_flags[s] = valid[s] ? early[s] : expect_flags[s];
      missing[s]        = !valid[s];
    end

    // early-termination table
    flagged = $countones(received_flags);
    et_err  = 1'b0;
    rot_err = 1'b0;
    if (received_flags != expect_flags) begin
      if (flagged == M - 1) rot_err = 1'b1;
      else et_err = 1'b1;
    end
    bad                    = (missing != '0) || et_err;

    expect_frame           = FRAME_IDLE;
    expect_frame.valid     = 1'b1;
    expect_frame.out_en    = (frame >= FIRST_OUTPUT_FRAME);
    expect_frame.measured  = frame_measured(frame);
    expect_frame.skip      = skip_of[frame];
    expect_frame.skip_next = skip_next;
    expect_frame.bank      = bank_of[frame];
    expect_frame.bad       = bad;
    expect_frame.rate      = RATE_W'(rate_of(frame));
    expect_frame.rot       = ROT_W'(rot);
    if (cap_og_frame_q != expect_frame) begin
      fail($sformatf(
           "frame %0d descriptor %s, expected %s",
           frame,
           describe(
               cap_og_frame_q
           ),
           describe(
               expect_frame
           )
           ));
    end

    for (int p = 0; p < M; p++) begin
      int           s;
      logic [N-1:0] value;
      bit           clip;
      s = (p + rot) % M;
      clip = valid[s] && rail_word(word[s], early[s]);
      clips += int'(clip);
      if (clip && early[s] && !rail_word(word[s], 1'b0)) early_clips++;
      if (!valid[s]) value = '0;
      else if (early[s])
        value = ((word[s] >> UNRESOLVED) << UNRESOLVED) | (N'(1) << (UNRESOLVED - 1));
      else value = word[s];
      if (cap_og_word_q[p] !== value) begin
        fail($sformatf(
             "frame %0d position %0d word %h, expected %h", frame, p, cap_og_word_q[p], value));
      end
      if (cap_og_mark_q[p].tag !== ROT_W'(s) || cap_og_mark_q[p].early !== received_flags[s] ||
          cap_og_mark_q[p].missing !== missing[s] || cap_og_mark_q[p].clip !== clip) begin
        fail($sformatf(
             "frame %0d position %0d mark %p, expected tag %0d early %0b missing %0b clip %0b",
             frame,
             p,
             cap_og_mark_q[p],
             s,
             received_flags[s],
             missing[s],
             clip
             ));
      end
    end

    expected_missing += $countones(missing);
    expected_et += int'(et_err);
    expected_rot += int'(rot_err);
    if (rot_err && first_rot_clock < 0) first_rot_clock = clock;
    frames_checked++;
    if (skip_of[frame]) begin
      skip_frames++;
      if (skip_of[frame-1]) double_skips++;
      if (rot == 0) rot_wraps++;
    end
    if (frame > 0 && bank_of[frame] != bank_of[frame-1]) bank_changes++;
    if (offset_of(frame) == 0) rate_windows[rate_of(frame)]++;

    // window statistics
    if (frame_measured(frame)) begin
      logic [M-1:0][N-1:0] lane_word;
      for (int s = 0; s < M; s++) lane_word[s] = word[s] >> UNRESOLVED;
      if (offset_of(frame) == 0) begin
        stats.clip_count = 0;
        stats.first_word = lane_word;
        stats.differ     = '0;
        stats.bad        = 1'b0;
      end
      stats.clip_count += clips;
      for (int s = 0; s < M; s++) begin
        if (!valid[s] || lane_word[s] != stats.first_word[s]) stats.differ[s] = 1'b1;
      end
      stats.bad = stats.bad || bad;
    end else if (frame >= FIRST_WINDOW_FRAME && frame_measured(frame - 1)) begin
      if (stats_pending) fail("window statistics of the previous window never came");
      stats_pending  = 1'b1;
      stats_deadline = clock + STATUS_DELAY;
      stats_clip     = (stats.clip_count > 262143) ? 262143 : stats.clip_count;
      stats_stuck    = ~stats.differ;
      stats_bad      = stats.bad || bad;
    end
  endfunction

  // ==========================================================================
  // Monitor
  // ==========================================================================
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      seen_reset = 1'b1;
      restart();
      if (cap_og_frame_q.valid || sched_div_skip_q || sched_reg_locked || cap_reg_rot_fault ||
          sched_reg_bank || sched_reg_rot != '0 || cap_sup_stats_valid) begin
        fail("outputs active in reset");
      end
    end else if (seen_reset) begin
      int slot;
      clock++;
      slot = clock % RING;
      record_word[slot] = adc_word_i;
      record_valid[slot] = adc_valid_i;
      record_early[slot] = adc_early_i;
      if (lock_clock < 0 && adc_valid_i[0]) lock_clock = clock;

      // status pulses
      observed_missing += int'(cap_reg_missing);
      observed_et += int'(cap_reg_et_err);
      observed_rot += int'(cap_reg_rot_err);
      if (cap_reg_lock_timeout) begin
        observed_timeout++;
        timeout_clock = clock;
      end

      // scheduler at the nominal frame
      if (lock_clock < 0) begin
        if (sched_div_skip_q || sched_reg_locked || settings_sample || sched_store_decide ||
            sched_store_swap || sched_reg_bank || sched_reg_rot != '0) begin
          fail($sformatf("scheduler active before lock in clock %0d", clock));
        end
      end else begin
        int nominal;
        bit swap_now;
        nominal = clock - lock_clock;
        sample_settings(nominal);
        extend_schedule(nominal + SKIP_LEAD + 1);
        swap_now = frame_event(nominal, SWAP_OFFSET);
        bank_of[nominal] = (nominal == 0) ? 1'b0 :
                           bank_of[nominal-1] ^ (swap_now && store_sched_swap);
        if (sched_div_skip_q !== skip_of[nominal+SKIP_LEAD]) begin
          fail($sformatf(
               "skip request %0b in frame %0d, expected %0b",
               sched_div_skip_q,
               nominal,
               skip_of[nominal+SKIP_LEAD]
               ));
        end
        if (sched_reg_rot !== ROT_W'(rot_of[nominal]) || sched_reg_bank !== bank_of[nominal]) begin
          fail($sformatf(
               "nominal frame %0d rot %0d bank %0b, expected %0d %0b",
               nominal,
               sched_reg_rot,
               sched_reg_bank,
               rot_of[nominal],
               bank_of[nominal]
               ));
        end
        if (sched_store_decide !== frame_event(
                nominal, DECIDE_OFFSET
            ) || sched_store_swap !== swap_now ||
                settings_sample !== (swap_now || nominal == FIRST_WINDOW_FRAME - SWAP_LEAD)) begin
          fail($sformatf(
               "window events in frame %0d: decide %0b swap %0b sample %0b",
               nominal,
               sched_store_decide,
               sched_store_swap,
               settings_sample
               ));
        end
        if (nominal >= latency && !sched_reg_locked) fail("scheduler not locked");
      end

      // released frame
      if (lock_clock >= 0 && clock >= lock_clock + latency) begin
        check_frame(clock - lock_clock - latency);
      end else if (cap_og_frame_q.valid) begin
        fail($sformatf("frame released before lock in clock %0d", clock));
      end

      // window statistics
      if (cap_sup_stats_valid) begin
        if (!stats_pending) begin
          fail("window statistics without a window");
        end else begin
          if (cap_sup_clip_count !== CLIP_COUNT_W'(stats_clip) || cap_sup_stuck !== stats_stuck ||
              cap_sup_bad !== stats_bad) begin
            fail($sformatf(
                 "window statistics clip %0d stuck %b bad %0b, expected %0d %b %0b",
                 cap_sup_clip_count,
                 cap_sup_stuck,
                 cap_sup_bad,
                 stats_clip,
                 stats_stuck,
                 stats_bad
                 ));
          end
          windows_checked++;
          if (stats_stuck != '0) stuck_windows++;
          if (stats_bad) bad_windows++;
        end
        stats_pending = 1'b0;
      end else if (stats_pending && clock > stats_deadline) begin
        fail("window statistics late");
        stats_pending = 1'b0;
      end

      // rotation fault and lock timeout
      if (cap_reg_rot_fault && first_rot_clock < 0) fail("rotation fault without a rotation error");
      if (!cap_reg_rot_fault && first_rot_clock >= 0 &&
          clock > first_rot_clock + STATUS_DELAY) begin
        fail("rotation fault not latched");
      end
      if (cap_reg_lock_timeout && (clock < TIMEOUT_CLOCK || clock > TIMEOUT_CLOCK + STATUS_DELAY ||
                                   (lock_clock >= 0 && lock_clock < TIMEOUT_CLOCK))) begin
        fail($sformatf("lock timeout in clock %0d", clock));
      end
      if (clock == TIMEOUT_CLOCK + STATUS_DELAY &&
          (lock_clock < 0 || lock_clock >= TIMEOUT_CLOCK) &&
          observed_timeout != 1) begin
        fail("lock timeout missing");
      end
    end
  end

  // ==========================================================================
  // End of case
  // ==========================================================================
  function automatic void finish_case(int min_frames, int min_windows, bit expect_timeout);
    if (frames_checked < min_frames) fail($sformatf("only %0d frames checked", frames_checked));
    if (windows_checked < min_windows) fail($sformatf("only %0d windows checked", windows_checked));
    if (observed_missing != expected_missing) begin
      fail($sformatf("missing count %0d, expected %0d", observed_missing, expected_missing));
    end
    if (observed_et != expected_et) begin
      fail($sformatf("et error count %0d, expected %0d", observed_et, expected_et));
    end
    if (observed_rot != expected_rot) begin
      fail($sformatf("rotation error count %0d, expected %0d", observed_rot, expected_rot));
    end
    if (observed_timeout != int'(expect_timeout)) begin
      fail($sformatf("lock timeout count %0d, expected %0d", observed_timeout, expect_timeout));
    end
  endfunction

endmodule
