// ============================================================================
// skw_capture_tb.sv : capture and scheduler unit testbench
// ============================================================================
module skw_capture_tb
  import skw_pkg::*;
  import skw_capture_tb_pkg::*;
#(
    parameter int M = 4,
    parameter int N = 12
);

  // verilog_format: off
  localparam int WATCHDOG_CLOCKS = 200_000;
  localparam int LM              = $clog2(M);
  localparam int MISSING_W       = $clog2(M + 1);
  localparam int LAST_LANE       = M - 1;
  localparam int GROUP_LANE      = M / 2;
  // verilog_format: on

  typedef struct {
    int             frame;
    skw_sched_cfg_t cfg;
  } cfg_change_t;

  typedef struct {
    int            frame;
    skw_loop_cfg_t cfg;
  } loop_change_t;

  // ==========================================================================
  // Clock, reset and stimulus
  // ==========================================================================
  logic clk;
  logic rst_n;
  skw_sched_cfg_t reg_sched_cfg;
  skw_loop_cfg_t reg_loop_cfg;
  logic store_sched_swap;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ==========================================================================
  // Design and models
  // ==========================================================================
  logic        [           M-1:0][N-1:0] adc_word;
  logic        [           M-1:0]        adc_valid;
  logic        [           M-1:0]        adc_early;
  logic                                  cap_sched_lock;
  logic        [       ROT_W-1:0]        sched_cap_rot_q;
  logic                                  sched_cap_skip_q;
  logic                                  sched_cap_skip_next_q;
  logic                                  sched_cap_measured_q;
  logic                                  sched_cap_out_en_q;
  logic                                  sched_cap_bank_q;
  logic        [      RATE_W-1:0]        sched_cap_rate_q;
  skw_window_t                           sched_loop_window_q;
  skw_frame_t                            cap_og_frame_q;
  logic        [           M-1:0][N-1:0] cap_og_word_q;
  skw_mark_t   [           M-1:0]        cap_og_mark_q;
  logic        [   MISSING_W-1:0]        cap_reg_missing;
  logic                                  cap_reg_et_err;
  logic                                  cap_reg_rot_err;
  logic                                  cap_reg_rot_fault;
  logic                                  cap_reg_lock_timeout;
  logic                                  cap_sup_stats_valid;
  logic        [CLIP_COUNT_W-1:0]        cap_sup_clip_count;
  logic        [           M-1:0]        cap_sup_stuck;
  logic                                  cap_sup_bad;
  logic                                  sched_div_skip_q;
  logic                                  sched_reg_locked;
  logic        [       ROT_W-1:0]        sched_reg_rot;
  logic                                  sched_reg_bank;
  logic                                  sched_store_decide;
  logic                                  sched_store_swap;

  skw_lane_model #(
      .M(M),
      .N(N)
  ) u_model (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .div_skip_i (sched_div_skip_q),
      .adc_word_o (adc_word),
      .adc_valid_o(adc_valid),
      .adc_early_o(adc_early)
  );

  skw_capture #(
      .M(M),
      .N(N)
  ) u_capture (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .adc_cap_word_i       (adc_word),
      .adc_cap_valid_i      (adc_valid),
      .adc_cap_early_i      (adc_early),
      .cap_sched_lock       (cap_sched_lock),
      .sched_cap_rot_q      (sched_cap_rot_q),
      .sched_cap_skip_q     (sched_cap_skip_q),
      .sched_cap_skip_next_q(sched_cap_skip_next_q),
      .sched_cap_measured_q (sched_cap_measured_q),
      .sched_cap_out_en_q   (sched_cap_out_en_q),
      .sched_cap_bank_q     (sched_cap_bank_q),
      .sched_cap_rate_q     (sched_cap_rate_q),
      .cap_og_frame_q       (cap_og_frame_q),
      .cap_og_word_q        (cap_og_word_q),
      .cap_og_mark_q        (cap_og_mark_q),
      .cap_reg_missing      (cap_reg_missing),
      .cap_reg_et_err       (cap_reg_et_err),
      .cap_reg_rot_err      (cap_reg_rot_err),
      .cap_reg_rot_fault    (cap_reg_rot_fault),
      .cap_reg_lock_timeout (cap_reg_lock_timeout),
      .cap_sup_stats_valid  (cap_sup_stats_valid),
      .cap_sup_clip_count   (cap_sup_clip_count),
      .cap_sup_stuck        (cap_sup_stuck),
      .cap_sup_bad          (cap_sup_bad)
  );

  skw_sched #(
      .M(M)
  ) u_sched (
      .clk_i                (clk),
      .rst_ni               (rst_n),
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
      .sched_cap_rot_q      (sched_cap_rot_q),
      .sched_cap_skip_q     (sched_cap_skip_q),
      .sched_cap_skip_next_q(sched_cap_skip_next_q),
      .sched_cap_measured_q (sched_cap_measured_q),
      .sched_cap_out_en_q   (sched_cap_out_en_q),
      .sched_cap_bank_q     (sched_cap_bank_q),
      .sched_cap_rate_q     (sched_cap_rate_q),
      .sched_loop_window_q  (sched_loop_window_q)
  );

  skw_capture_scoreboard #(
      .M(M),
      .N(N)
  ) u_scoreboard (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .adc_word_i          (adc_word),
      .adc_valid_i         (adc_valid),
      .adc_early_i         (adc_early),
      .reg_sched_cfg       (reg_sched_cfg),
      .store_sched_swap    (store_sched_swap),
      .cap_og_frame_q      (cap_og_frame_q),
      .cap_og_word_q       (cap_og_word_q),
      .cap_og_mark_q       (cap_og_mark_q),
      .cap_reg_missing     (cap_reg_missing),
      .cap_reg_et_err      (cap_reg_et_err),
      .cap_reg_rot_err     (cap_reg_rot_err),
      .cap_reg_rot_fault   (cap_reg_rot_fault),
      .cap_reg_lock_timeout(cap_reg_lock_timeout),
      .cap_sup_stats_valid (cap_sup_stats_valid),
      .cap_sup_clip_count  (cap_sup_clip_count),
      .cap_sup_stuck       (cap_sup_stuck),
      .cap_sup_bad         (cap_sup_bad),
      .sched_div_skip_q    (sched_div_skip_q),
      .settings_sample     (u_sched.nominal_event.sample),
      .sched_reg_locked    (sched_reg_locked),
      .sched_reg_rot       (sched_reg_rot),
      .sched_reg_bank      (sched_reg_bank),
      .sched_store_decide  (sched_store_decide),
      .sched_store_swap    (sched_store_swap)
  );

  // ==========================================================================
  // Coefficient store stand-in
  // ==========================================================================
  // The shadow bank counts as written a few clocks after the decision of every
  // window whose bit is set in store_pattern, and the flag drops after the
  // swap frame as the store does.
  int unsigned store_pattern;
  int          decide_count;
  int          store_countdown;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_sched_swap <= 1'b0;
      decide_count    = 0;
      store_countdown = -1;
    end else begin
      if (sched_store_decide) begin
        if (store_pattern[decide_count%32]) store_countdown = 5;
        decide_count++;
      end
      if (store_countdown == 0) store_sched_swap <= 1'b1;
      if (store_countdown >= 0) store_countdown--;
      if (sched_store_swap) store_sched_swap <= 1'b0;
    end
  end

  // ==========================================================================
  // Window settings
  // ==========================================================================
  cfg_change_t cfg_changes[$];

  function automatic skw_sched_cfg_t make_cfg(int log2_l, int log2_period, int phase, bit intv_en);
    skw_sched_cfg_t cfg;
    cfg.log2_l      = 5'(log2_l);
    cfg.log2_period = 5'(log2_period);
    cfg.phase       = 16'(phase);
    cfg.intv_en     = intv_en;
    return cfg;
  endfunction

  // The loop settings start from the register reset values. Only their
  // sampling and the window comparison are under test here.
  loop_change_t loop_changes[$];

  function automatic skw_loop_cfg_t reset_loop_cfg();
    skw_loop_cfg_t cfg;
    cfg                = '0;
    cfg.skew_en        = 1'b1;
    cfg.ofs_en         = 1'b1;
    cfg.gain_en        = 1'b1;
    cfg.skew_shift     = 4'd1;
    cfg.skew_shift_max = 4'd12;
    cfg.ofs_shift      = 4'd2;
    cfg.gain_shift     = 4'd2;
    cfg.pwr_min_exp    = 6'(2 * N - 14);
    cfg.dexp_min       = 6'd8;
    cfg.dexp_max       = 6'd63;
    cfg.clip_max       = 17'd64;
    cfg.ref_shift      = 4'd2;
    cfg.snap_run       = 4'd4;
    cfg.roll_run       = 4'd3;
    cfg.growth_shift   = 3'd2;
    cfg.gear_run       = 4'd4;
    cfg.agree_shift    = 4'd1;
    cfg.hold_limit     = 4'd2;
    return cfg;
  endfunction

  function automatic void change_loop(int frame, skw_loop_cfg_t cfg);
    loop_change_t entry;
    entry.frame = frame;
    entry.cfg   = cfg;
    loop_changes.push_back(entry);
  endfunction

  function automatic void change_cfg(int frame, int log2_l, int log2_period, int phase,
                                     bit intv_en);
    cfg_change_t entry;
    entry.frame = frame;
    entry.cfg   = make_cfg(log2_l, log2_period, phase, intv_en);
    cfg_changes.push_back(entry);
  endfunction

  always @(negedge clk) begin
    int nominal;
    nominal = u_model.usable_count + 1 - u_model.start_delay;
    if (rst_n) begin
      foreach (cfg_changes[i]) begin
        if (cfg_changes[i].frame == nominal) reg_sched_cfg = cfg_changes[i].cfg;
      end
      foreach (loop_changes[i]) begin
        if (loop_changes[i].frame == nominal) reg_loop_cfg = loop_changes[i].cfg;
      end
    end
  end

  // ==========================================================================
  // Case control
  // ==========================================================================
  int passed;
  int failed;
  int total_clocks;

  always @(posedge clk) begin
    total_clocks++;
    if (total_clocks > WATCHDOG_CLOCKS) begin
      $display("capture: watchdog expired after %0d clocks", total_clocks);
      $display("capture: %0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  function automatic int unsigned checker_failures();
    return u_capture.u_capture_checker.fail_count + u_sched.u_sched_checker.fail_count;
  endfunction

  // Reset is asserted in the middle of a clock and released at a rising edge,
  // as the synchronizer of the top level releases it.
  task automatic begin_case(int start_delay, int log2_l, int log2_period, int phase, bit intv_en,
                            int unsigned pattern);
    @(negedge clk);
    #2 rst_n = 1'b0;
    u_model.clear_faults();
    u_model.start_delay   = start_delay;
    u_model.send_previous = 1'b1;
    u_model.early_noise   = 1'b0;
    u_model.data_seed     = $urandom;
    cfg_changes.delete();
    loop_changes.delete();
    reg_sched_cfg = make_cfg(log2_l, log2_period, phase, intv_en);
    reg_loop_cfg  = reset_loop_cfg();
    store_pattern = pattern;
    u_scoreboard.clear_case();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  function automatic void require(string kind, int unsigned count, int unsigned minimum);
    if (count < minimum) u_scoreboard.fail($sformatf("case produced %0d %s", count, kind));
  endfunction

  // A case must produce at least the events it was written for, and none of
  // a kind whose minimum is 0. A minimum of -1 leaves the count free.
  function automatic void check_exercised(string kind, int count, int minimum);
    if ((minimum == 0 && count != 0) || count < minimum) begin
      u_scoreboard.fail($sformatf("case produced %0d %s", count, kind));
    end
  endfunction

  task automatic end_case(string name, int clocks, int min_frames, int min_windows,
                          bit expect_timeout, int min_missing, int min_et, int min_rot,
                          int unsigned errors_before, int unsigned checks_before);
    int unsigned errors;
    repeat (clocks) @(posedge clk);
    @(negedge clk);
    u_scoreboard.finish_case(min_frames, min_windows, expect_timeout);
    check_exercised("missing words", u_scoreboard.expected_missing, min_missing);
    check_exercised("et errors", u_scoreboard.expected_et, min_et);
    check_exercised("rotation errors", u_scoreboard.expected_rot, min_rot);
    errors = (u_scoreboard.error_count - errors_before) + (checker_failures() - checks_before);
    if (errors == 0) passed++;
    else failed++;
    $display("capture: case %-16s M=%0d N=%0d frames %0d windows %0d (stuck %0d bad %0d) %s : %s",
             name, M, N, u_scoreboard.frames_checked, u_scoreboard.windows_checked,
             u_scoreboard.stuck_windows, u_scoreboard.bad_windows,
             $sformatf(
                 "skips %0d (double %0d wrap %0d) bank changes %0d missing %0d et %0d rot %0d %s",
                 u_scoreboard.skip_frames, u_scoreboard.double_skips, u_scoreboard.rot_wraps,
                 u_scoreboard.bank_changes, u_scoreboard.expected_missing, u_scoreboard.expected_et,
                 u_scoreboard.expected_rot, $sformatf("early clips %0d", u_scoreboard.early_clips)),
             (errors == 0) ? "pass" : "FAIL");
  endtask

  // ==========================================================================
  // Cases
  // ==========================================================================
  // Window 0 skips every fourth frame, so the skipped sub-ADC walks over every
  // lane and wraps, and a word is lost in the frame after its last measured
  // frame. Window 1 runs without intervention, with one sub-ADC stuck at 0 and
  // a word of another lost after its last measured frame. Window 2 has rate 2
  // and LOG2_PERIOD 2, so it skips in every frame. The settings change again
  // one clock after window 1 samples them.
  task automatic case_schedule();
    int unsigned e0 = u_scoreboard.error_count;
    int unsigned c0 = checker_failures();
    begin_case(3, 10, 2, 3, 1'b1, 32'b01);
    change_cfg(200, 10, 3, 1, 1'b1);
    change_cfg(1328, 10, 2, 0, 1'b0);
    change_cfg(1329, 10, 3, 1, 1'b1);
    change_cfg(1400, 10, 2, 1, 1'b1);
    change_cfg(2609, 11, 2, 0, 1'b1);
    u_model.add_fault(FAULT_LOSE, 0, 1088);
    u_model.add_fault(FAULT_STUCK, 1, 1300, 2400, 0);
    u_model.add_fault(FAULT_LOSE, 0, 2368);
    u_model.add_fault(FAULT_LOSE, 0, 3000);
    repeat (3 + 2624 + 1024 + 40) @(posedge clk);
    require("double skips", u_scoreboard.double_skips, 100);
    require("rotation wraps", u_scoreboard.rot_wraps, 10);
    require("bank changes", u_scoreboard.bank_changes, 1);
    require("stuck windows", u_scoreboard.stuck_windows, 1);
    require("bad windows", u_scoreboard.bad_windows, 3);
    require("flagged clipped words below the rail", u_scoreboard.early_clips, 1);
    end_case("schedule", 0, 3600, 3, 1'b0, 3, 0, 0, e0, c0);
  endtask

  // Four windows cycle through the three rates with a PHASE above half the
  // shorter periods. Window 1 changes a loop setting outside STEP, window 2 a
  // STEP field and window 3 PHASE, so only windows 2 and 3 restart and only
  // window 2 has a STEP change. Flagged words carry noise in their unresolved
  // bits, which neither the fill nor the clip mark may see.
  logic [3:0] restart_seen;
  logic [3:0] step_seen;
  int         decisions_seen;

  always @(posedge clk) begin
    if (sched_store_decide && decisions_seen < 4) begin
      restart_seen[decisions_seen] = sched_loop_window_q.restart;
      step_seen[decisions_seen]    = sched_loop_window_q.step_changed;
      decisions_seen++;
    end
  end

  task automatic case_rates();
    int unsigned   e0 = u_scoreboard.error_count;
    int unsigned   c0 = checker_failures();
    skw_loop_cfg_t loop;
    begin_case(4, 10, 3, 6, 1'b1, 32'b0110);
    u_model.early_noise = 1'b1;
    decisions_seen      = 0;
    loop                = reset_loop_cfg();
    loop.clip_max       = 17'd1000;
    change_loop(300, loop);
    loop.gain_shift = 4'd5;
    change_loop(1400, loop);
    change_cfg(2700, 10, 3, 7, 1'b1);
    repeat (4 + 64 + 4 * 1280 + 40) @(posedge clk);
    for (int r = 0; r < 3; r++)
      require($sformatf("windows at rate %0d", r), u_scoreboard.rate_windows[r], 1);
    require("flagged clipped words below the rail", u_scoreboard.early_clips, 1);
    if (decisions_seen != 4 || restart_seen != 4'b1100 || step_seen != 4'b0100) begin
      u_scoreboard.fail($sformatf(
                        "decisions %0d restart %b step change %b, expected 4 1100 0100",
                        decisions_seen,
                        restart_seen,
                        step_seen
                        ));
    end
    end_case("rates", 0, 5000, 4, 1'b0, 0, 0, 0, e0, c0);
  endtask

  // PHASE 0 and the dither of window 0 place the skip frames one frame past a
  // multiple of four, so the word of frame 103 arrives late in frame 104,
  // whose flags announce skip frame 105.
  task automatic case_lane_errors();
    int unsigned e0 = u_scoreboard.error_count;
    int unsigned c0 = checker_failures();
    begin_case(20, 10, 2, 0, 1'b1, 32'b0);
    u_model.add_fault(FAULT_SPURIOUS, 1, 5);
    u_model.add_fault(FAULT_SPURIOUS, LAST_LANE, 12);
    u_model.add_fault(FAULT_LOSE, GROUP_LANE, 70);
    u_model.add_fault(FAULT_LATE, LAST_LANE, 103);
    u_model.add_fault(FAULT_LOSE, 0, 130);
    repeat (20 + 64 + 1024 + 30) @(posedge clk);
    require("bad windows", u_scoreboard.bad_windows, 1);
    end_case("lane_errors", 0, 1100, 1, 1'b0, 3, 1, 0, e0, c0);
  endtask

  task automatic case_rotation_slip();
    int unsigned e0 = u_scoreboard.error_count;
    int unsigned c0 = checker_failures();
    begin_case(2, 10, 2, 0, 1'b1, 32'b0);
    u_model.add_fault(FAULT_SLIP, -1, 90);
    end_case("rotation_slip", 2 + 200, 190, 0, 1'b0, 0, 0, 1, e0, c0);
  endtask

  task automatic case_spontaneous_skip();
    int unsigned e0 = u_scoreboard.error_count;
    int unsigned c0 = checker_failures();
    begin_case(2, 10, 2, 0, 1'b0, 32'b0);
    u_model.add_fault(FAULT_SPONTANEOUS, -1, 80);
    end_case("spontaneous_skip", 2 + 150, 140, 0, 1'b0, 0, 0, 1, e0, c0);
  endtask

  // PHASE 1 and the dither 0xACE1 of window 0 place its skip frames two
  // frames past a multiple of four. Frames 81 and 89 are followed by skip
  // frames, frame 84 is not. Rotation 6 holds at frame 89, so the flipped lane
  // there is the one left unflagged. At M = 2 the flag of frame 84 is a skip
  // pattern and therefore a rotation error.
  task automatic case_wrong_flag();
    int unsigned e0 = u_scoreboard.error_count;
    int unsigned c0 = checker_failures();
    begin_case(2, 10, 2, 1, 1'b1, 32'b0);
    u_model.add_fault(FAULT_FLIP, 1, 81);
    u_model.add_fault(FAULT_FLIP, 0, 84);
    u_model.add_fault(FAULT_FLIP, 6 % M, 89);
    end_case("wrong_flag", 2 + 150, 140, 0, 1'b0, 0, (M == 2) ? 2 : 3, (M == 2) ? 1 : 0, e0, c0);
  endtask

  task automatic case_lock_timeout();
    int unsigned e0 = u_scoreboard.error_count;
    int unsigned c0 = checker_failures();
    begin_case(1100, 10, 2, 0, 1'b1, 32'b0);
    u_model.add_fault(FAULT_SPURIOUS, LAST_LANE, 10);
    u_model.add_fault(FAULT_SPURIOUS, 1, 500);
    u_model.add_fault(FAULT_SPURIOUS, LAST_LANE, 1050);
    end_case("lock_timeout", 1100 + 120, 110, 0, 1'b1, 0, 0, 0, e0, c0);
  endtask

  task automatic case_lock_edge(int start_delay, bit expect_timeout);
    int unsigned e0 = u_scoreboard.error_count;
    int unsigned c0 = checker_failures();
    begin_case(start_delay, 10, 2, 0, 1'b1, 32'b0);
    end_case($sformatf("lock_at_%0d", start_delay), start_delay + 100, 90, 0, expect_timeout, 0, 0,
             0, e0, c0);
  endtask

  // Traffic with a skip every fourth frame, so a request is always pending
  // when reset hits and the divider is away from rotation 0. Lane words are
  // present in the first clock after reset.
  task automatic case_reset_traffic();
    int unsigned e0 = u_scoreboard.error_count;
    int unsigned c0 = checker_failures();
    begin_case(0, 10, 2, 1, 1'b1, 32'b0);
    repeat (64 + 37) @(posedge clk);
    if (sched_reg_rot == '0) u_scoreboard.fail("rotation 0 when reset hit");
    #3 rst_n = 1'b0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    end_case("reset_traffic", 140, 130, 0, 1'b0, 0, 0, 0, e0, c0);
  endtask

  initial begin
    passed       = 0;
    failed       = 0;
    total_clocks = 0;
    rst_n        = 1'b1;
    #1 rst_n = 1'b0;
    store_pattern = 0;
    reg_sched_cfg = make_cfg(13, 13 - LM, 0, 1'b1);
    reg_loop_cfg = reset_loop_cfg();
    u_scoreboard.latency = u_capture.CAPTURE_LATENCY;

    case_schedule();
    case_rates();
    case_lane_errors();
    case_rotation_slip();
    case_spontaneous_skip();
    case_wrong_flag();
    case_lock_timeout();
    case_lock_edge(1023, 1'b0);
    case_lock_edge(1024, 1'b1);
    case_reset_traffic();

    $display("capture: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
