// ============================================================================
// skw_solver_tb.sv : solver and coefficient store window testbench
// ============================================================================
module skw_solver_tb
  import skw_pkg::*;
#(
    parameter int M = 16,
    parameter int N = 12
);
  import skw_tb_report_pkg::*;

  // ==========================================================================
  // Window timing and formats
  // ==========================================================================
  // The latch pulse is placed LATCH_LAG clocks after the last measured frame's
  // nominal clock, so the decision follows it by DECIDE_DELAY clocks.
  // verilog_format: off
  localparam int CORR_W        = 2 * N + 18;
  localparam int DERIV_W       = 2 * N + 26;
  localparam int HALF_PERIOD   = 5;
  localparam int LATCH_LAG     = 30;
  localparam int DECIDE_GAP    = GAP_FRAMES - DECIDE_LEAD + 1;
  localparam int DECIDE_DELAY  = DECIDE_GAP - LATCH_LAG;
  localparam int READY_MARGIN  = 8;
  localparam int OG_LEAD       = 12;
  localparam int SWAP_DELAY    = DECIDE_LEAD - SWAP_LEAD;
  localparam int RESET_CLOCKS  = 3;
  localparam int IDLE_MAX      = 20;
  localparam int WATCHDOG      = 4000000;
  localparam int REPORT_LIMIT  = 20;
  // verilog_format: on

  // ==========================================================================
  // Clock, reset and devices under test
  // ==========================================================================
  logic clk;
  logic rst_ni;

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = !clk;

  logic                                        corr_solver_valid_q;
  logic          [      M-1:0][    CORR_W-1:0] corr_solver_sum_q;
  logic          [DERIV_W-1:0]                 corr_solver_deriv_q;
  skw_window_t                                 sched_loop_window_q;
  logic          [ GEAR_W-1:0]                 sup_solver_gear;
  logic                                        sup_solver_ready;
  logic                                        solver_sup_done_q;
  logic                                        solver_sup_deriv_pos_q;
  logic          [  EXP_W-1:0]                 solver_sup_deriv_exp_q;
  logic          [  RES_W-1:0]                 solver_sup_residue_q;
  logic                                        solver_sup_dir_pos_q;
  logic          [  GAP_W-1:0]                 solver_sup_gap_q;
  logic                                        solver_sup_near_q;
  logic          [      M-1:0][ TAU_UPD_W-1:0] solver_store_update_q;

  logic                                        sched_store_decide;
  logic                                        sched_store_swap;
  logic                                        sched_reg_bank;
  logic                                        store_sched_swap;
  logic                                        reg_store_load_pending;
  logic          [      M-1:0][     TAU_W-1:0] reg_store_stage_skew;
  logic          [      M-1:0][     OFS_W-1:0] reg_store_stage_ofs;
  logic          [      M-1:0][    GAIN_W-1:0] reg_store_stage_gain;
  logic                                        store_reg_load_taken;
  logic                                        store_reg_load_done;
  logic                                        store_reg_load_refused;
  skw_coef_t     [      M-1:0]                 store_reg_snap;
  logic          [      M-1:0][ OFS_UPD_W-1:0] og_store_ofs_update_q;
  logic          [      M-1:0][GAIN_UPD_W-1:0] og_store_gain_update_q;
  logic                                        og_sup_done_q;
  logic          [        2:0]                 store_sup_saturate;
  skw_decision_t                               sup_store_decision_q;
  logic                                        store_reg_saturate;
  logic                                        store_reg_rollback;
  logic                                        store_bank_we;
  logic                                        store_bank_sel;
  logic          [  ROT_W-1:0]                 store_bank_index;
  skw_coef_t                                   store_bank_entry;

  skw_solver #(
      .M(M),
      .N(N)
  ) u_solver (
      .clk_i                 (clk),
      .rst_ni                (rst_ni),
      .corr_solver_valid_q   (corr_solver_valid_q),
      .corr_solver_sum_q     (corr_solver_sum_q),
      .corr_solver_deriv_q   (corr_solver_deriv_q),
      .sched_loop_window_q   (sched_loop_window_q),
      .sup_solver_gear       (sup_solver_gear),
      .sup_solver_ready      (sup_solver_ready),
      .solver_sup_done_q     (solver_sup_done_q),
      .solver_sup_deriv_pos_q(solver_sup_deriv_pos_q),
      .solver_sup_deriv_exp_q(solver_sup_deriv_exp_q),
      .solver_sup_residue_q  (solver_sup_residue_q),
      .solver_sup_dir_pos_q  (solver_sup_dir_pos_q),
      .solver_sup_gap_q      (solver_sup_gap_q),
      .solver_sup_near_q     (solver_sup_near_q),
      .solver_store_update_q (solver_store_update_q)
  );

  skw_coef_store #(
      .M(M)
  ) u_store (
      .clk_i                 (clk),
      .rst_ni                (rst_ni),
      .sched_store_decide    (sched_store_decide),
      .sched_store_swap      (sched_store_swap),
      .sched_reg_bank        (sched_reg_bank),
      .store_sched_swap      (store_sched_swap),
      .reg_store_load_pending(reg_store_load_pending),
      .reg_store_stage_skew  (reg_store_stage_skew),
      .reg_store_stage_ofs   (reg_store_stage_ofs),
      .reg_store_stage_gain  (reg_store_stage_gain),
      .store_reg_load_taken  (store_reg_load_taken),
      .store_reg_load_done   (store_reg_load_done),
      .store_reg_load_refused(store_reg_load_refused),
      .store_reg_snap        (store_reg_snap),
      .solver_store_update_q (solver_store_update_q),
      .solver_sup_done_q     (solver_sup_done_q),
      .og_store_ofs_update_q (og_store_ofs_update_q),
      .og_store_gain_update_q(og_store_gain_update_q),
      .og_sup_done_q         (og_sup_done_q),
      .store_sup_saturate    (store_sup_saturate),
      .sup_store_decision_q  (sup_store_decision_q),
      .store_reg_saturate    (store_reg_saturate),
      .store_reg_rollback    (store_reg_rollback),
      .store_bank_we         (store_bank_we),
      .store_bank_sel        (store_bank_sel),
      .store_bank_index      (store_bank_index),
      .store_bank_entry      (store_bank_entry)
  );

  // ==========================================================================
  // Failure log
  // ==========================================================================
  int unsigned edge_count;
  int          window_failures;
  int          tb_failures;
  int          latest_ready;
  string       first_failure;

  initial begin
    edge_count      = 0;
    window_failures = 0;
    tb_failures     = 0;
    latest_ready    = 0;
    first_failure   = "";
  end

  always @(posedge clk) begin
    edge_count <= edge_count + 1;
    clock_now  <= edge_count + 1;
  end

  function automatic void fail(input int window, input string text);
    string line;
    line = $sformatf("window %0d: %s", window, text);
    if (tb_failures < REPORT_LIMIT) begin
      $display("FAIL [%0d] %s", edge_count, line);
    end
    if (tb_failures == 0) begin
      first_failure = line;
    end
    tb_failures++;
    window_failures++;
  endfunction

  // signed values for messages
  function automatic longint update_value(input logic signed [TAU_UPD_W-1:0] value);
    return longint'(value);
  endfunction

  function automatic longint tau_value(input logic signed [TAU_W-1:0] value);
    return longint'(value);
  endfunction

  // ==========================================================================
  // Case file
  // ==========================================================================
  int fd;

  function automatic logic [63:0] next_word();
    logic [63:0] word;
    int          count;
    count = $fscanf(fd, "%h", word);
    if (count != 1) begin
      $display("FAIL case file ended early");
      $finish;
    end
    return word;
  endfunction

  typedef struct {
    bit                             reset;
    bit                             load_pending;
    logic [GEAR_W-1:0]              gear;
    logic [3:0]                     skew_shift;
    logic [3:0]                     skew_shift_max;
    logic [DERIV_W-1:0]             derivative;
    logic [M-1:0][CORR_W-1:0]       correlations;
    logic [M-1:0][OFS_UPD_W-1:0]    ofs_updates;
    logic [M-1:0][GAIN_UPD_W-1:0]   gain_updates;
    logic [M-1:0][TAU_W-1:0]        stage_skew;
    logic [M-1:0][OFS_W-1:0]        stage_ofs;
    logic [M-1:0][GAIN_W-1:0]       stage_gain;
    skw_decision_t                  decision;
    bit                             ready;
    bit                             positive;
    logic [EXP_W-1:0]               exponent;
    logic [RES_W-1:0]               residue;
    bit                             direction;
    logic [GAP_W-1:0]               gap;
    bit                             near;
    logic [M-1:0][TAU_UPD_W-1:0]    update;
    logic [2:0]                     flags;
    bit                             saturate_event;
    bit                             rollback_event;
    bit                             load_done;
    bit                             load_refused;
    bit                             written;
    logic [M-1:0][TAU_W-1:0]        tau;
    logic [M-1:0][TAU1_W-1:0]       tau1;
    logic [M-1:0][TAU2_W-1:0]       tau2;
    logic [M-1:0][OFS_STORE_W-1:0]  ofs;
    logic [M-1:0][GAIN_STORE_W-1:0] gain;
    logic [M-1:0][OFS_W-1:0]        bank_ofs;
    logic [M-1:0][GAIN_W-1:0]       bank_gain;
    logic [M-1:0][TAU_W-1:0]        snap_tau;
    logic [M-1:0][OFS_STORE_W-1:0]  snap_ofs;
    logic [M-1:0][GAIN_STORE_W-1:0] snap_gain;
    logic [M-1:0][OFS_W-1:0]        snap_bank_ofs;
    logic [M-1:0][GAIN_W-1:0]       snap_bank_gain;
  } window_case_t;

  function automatic window_case_t read_case();
    window_case_t c;
    c.reset          = next_word() != 0;
    c.load_pending   = next_word() != 0;
    c.gear           = GEAR_W'(next_word());
    c.skew_shift     = 4'(next_word());
    c.skew_shift_max = 4'(next_word());
    c.derivative     = DERIV_W'(next_word());
    for (int m = 0; m < M; m++) c.correlations[m] = CORR_W'(next_word());
    for (int m = 0; m < M; m++) c.ofs_updates[m] = OFS_UPD_W'(next_word());
    for (int m = 0; m < M; m++) c.gain_updates[m] = GAIN_UPD_W'(next_word());
    for (int m = 0; m < M; m++) c.stage_skew[m] = TAU_W'(next_word());
    for (int m = 0; m < M; m++) c.stage_ofs[m] = OFS_W'(next_word());
    for (int m = 0; m < M; m++) c.stage_gain[m] = GAIN_W'(next_word());
    c.decision  = skw_decision_t'(next_word());
    c.ready     = next_word() != 0;
    c.positive  = next_word() != 0;
    c.exponent  = EXP_W'(next_word());
    c.residue   = RES_W'(next_word());
    c.direction = next_word() != 0;
    c.gap       = GAP_W'(next_word());
    c.near      = next_word() != 0;
    for (int m = 0; m < M; m++) c.update[m] = TAU_UPD_W'(next_word());
    c.flags          = 3'(next_word());
    c.saturate_event = next_word() != 0;
    c.rollback_event = next_word() != 0;
    c.load_done      = next_word() != 0;
    c.load_refused   = next_word() != 0;
    c.written        = next_word() != 0;
    for (int m = 0; m < M; m++) c.tau[m] = TAU_W'(next_word());
    for (int m = 0; m < M; m++) c.tau1[m] = TAU1_W'(next_word());
    for (int m = 0; m < M; m++) c.tau2[m] = TAU2_W'(next_word());
    for (int m = 0; m < M; m++) c.ofs[m] = OFS_STORE_W'(next_word());
    for (int m = 0; m < M; m++) c.gain[m] = GAIN_STORE_W'(next_word());
    for (int m = 0; m < M; m++) c.bank_ofs[m] = OFS_W'(next_word());
    for (int m = 0; m < M; m++) c.bank_gain[m] = GAIN_W'(next_word());
    for (int m = 0; m < M; m++) c.snap_tau[m] = TAU_W'(next_word());
    for (int m = 0; m < M; m++) c.snap_ofs[m] = OFS_STORE_W'(next_word());
    for (int m = 0; m < M; m++) c.snap_gain[m] = GAIN_STORE_W'(next_word());
    for (int m = 0; m < M; m++) c.snap_bank_ofs[m] = OFS_W'(next_word());
    for (int m = 0; m < M; m++) c.snap_bank_gain[m] = GAIN_W'(next_word());
    return c;
  endfunction

  // ==========================================================================
  // Event monitors
  // ==========================================================================
  int        saturate_events;
  int        rollback_events;
  int        done_events;
  int        refused_events;
  int        bank_writes;
  skw_coef_t bank_seen       [M];
  bit        bank_sel_wrong;

  always @(posedge clk) begin
    if (rst_ni) begin
      if (store_reg_saturate) saturate_events <= saturate_events + 1;
      if (store_reg_rollback) rollback_events <= rollback_events + 1;
      if (store_reg_load_done) done_events <= done_events + 1;
      if (store_reg_load_refused) refused_events <= refused_events + 1;
      if (store_bank_we) begin
        bank_writes <= bank_writes + 1;
        bank_seen[int'(store_bank_index)] <= store_bank_entry;
        if (store_bank_sel == sched_reg_bank) bank_sel_wrong <= 1'b1;
      end
    end
  end

  task automatic clear_monitors();
    saturate_events = 0;
    rollback_events = 0;
    done_events     = 0;
    refused_events  = 0;
    bank_writes     = 0;
    bank_sel_wrong  = 1'b0;
  endtask

  // ==========================================================================
  // One window
  // ==========================================================================
  task automatic run_window(input int index, input window_case_t c);
    int     ready_clock;
    int     og_clock;
    longint seen;
    longint expected;

    if (c.reset) begin
      rst_ni = 1'b0;
      repeat (RESET_CLOCKS) @(negedge clk);
      rst_ni         = 1'b1;
      sched_reg_bank = 1'b0;
      @(negedge clk);
    end

    // latch pulse with the window's sums and settings
    corr_solver_sum_q                       = c.correlations;
    corr_solver_deriv_q                     = c.derivative;
    sched_loop_window_q.loop.skew_shift     = c.skew_shift;
    sched_loop_window_q.loop.skew_shift_max = c.skew_shift_max;
    sup_solver_gear                         = c.gear;
    reg_store_load_pending                  = c.load_pending;
    reg_store_stage_skew                    = c.stage_skew;
    reg_store_stage_ofs                     = c.stage_ofs;
    reg_store_stage_gain                    = c.stage_gain;
    og_sup_done_q                           = 1'b0;
    corr_solver_valid_q                     = 1'b1;
    ready_clock                             = -1;
    og_clock                                = -1;

    for (int clock = 1; clock <= DECIDE_DELAY; clock++) begin
      @(negedge clk);
      corr_solver_valid_q = 1'b0;
      if (solver_sup_done_q && ready_clock < 0) begin
        ready_clock = clock;
      end
      if (ready_clock >= 0 && og_clock < 0) begin
        og_clock               = clock;
        og_store_ofs_update_q  = c.ofs_updates;
        og_store_gain_update_q = c.gain_updates;
        og_sup_done_q          = 1'b1;
      end
    end
    if (ready_clock > latest_ready) begin
      latest_ready = ready_clock;
    end
    if (ready_clock < 0 || ready_clock > DECIDE_DELAY - READY_MARGIN) begin
      fail(index, $sformatf(
           "solver results at clock %0d, later than %0d", ready_clock, DECIDE_DELAY - READY_MARGIN
           ));
    end
    if (og_clock > DECIDE_DELAY - OG_LEAD) begin
      fail(index, "offset and gain results placed too late by the bench");
    end

    // solver results
    if (solver_sup_gap_q != c.gap) begin
      fail(index, $sformatf("G is %0d, expected %0d", solver_sup_gap_q, c.gap));
    end
    if (solver_sup_near_q != c.near) begin
      fail(index, $sformatf("G <= Z >> 2 is %0b, expected %0b", solver_sup_near_q, c.near));
    end
    if (solver_sup_deriv_pos_q != c.positive) begin
      fail(index, $sformatf("S > 0 is %0b, expected %0b", solver_sup_deriv_pos_q, c.positive));
    end
    if (solver_sup_deriv_exp_q != c.exponent) begin
      fail(index, $sformatf("k is %0d, expected %0d", solver_sup_deriv_exp_q, c.exponent));
    end
    if (c.positive) begin
      if (solver_sup_residue_q != c.residue) begin
        fail(index, $sformatf("RES is %0d, expected %0d", solver_sup_residue_q, c.residue));
      end
      if (solver_sup_dir_pos_q != c.direction) begin
        fail(index, $sformatf("D > 0 is %0b, expected %0b", solver_sup_dir_pos_q, c.direction));
      end
      for (int m = 0; m < M; m++) begin
        if (solver_store_update_q[m] != c.update[m]) begin
          seen     = update_value(solver_store_update_q[m]);
          expected = update_value(c.update[m]);
          fail(index, $sformatf("v[%0d] is %0d, expected %0d", m, seen, expected));
        end
      end
    end

    // decision clock: flags as the supervisor samples them
    clear_monitors();
    sched_store_decide = 1'b1;
    #1;
    if (store_reg_load_taken != c.load_pending) begin
      fail(index, $sformatf("load taken %0b, expected %0b", store_reg_load_taken, c.load_pending));
    end
    if (store_sup_saturate != c.flags) begin
      fail(index, $sformatf("saturation flags %03b, expected %03b", store_sup_saturate, c.flags));
    end
    @(negedge clk);
    sched_store_decide     = 1'b0;
    reg_store_load_pending = 1'b0;
    sup_store_decision_q   = c.decision;
    sup_solver_ready       = c.ready;
    @(negedge clk);
    sup_store_decision_q = '0;
    sup_solver_ready     = 1'b0;

    // swap frame
    repeat (SWAP_DELAY - 2) @(negedge clk);
    sched_store_swap = 1'b1;
    if (store_sched_swap != c.written) begin
      fail(index, $sformatf("swap request %0b, expected %0b", store_sched_swap, c.written));
    end
    @(negedge clk);
    sched_store_swap = 1'b0;
    if (c.written) begin
      sched_reg_bank = !sched_reg_bank;
    end

    // events and store contents
    if (saturate_events != int'(c.saturate_event)) begin
      fail(index, $sformatf("%0d saturation events, expected %0d", saturate_events, c.saturate_event
           ));
    end
    if (rollback_events != int'(c.rollback_event)) begin
      fail(index, $sformatf("%0d rollback events, expected %0d", rollback_events, c.rollback_event
           ));
    end
    if (done_events != int'(c.load_done) || refused_events != int'(c.load_refused)) begin
      fail(index, $sformatf(
           "load done %0d refused %0d, expected %0d and %0d",
           done_events,
           refused_events,
           c.load_done,
           c.load_refused
           ));
    end
    if (bank_writes != (c.written ? M : 0) || bank_sel_wrong) begin
      fail(index, $sformatf(
           "%0d bank writes, expected %0d, to the shadow bank only", bank_writes, c.written ? M : 0
           ));
    end
    for (int m = 0; m < M; m++) begin
      if (c.written && (bank_seen[m].tau != c.tau[m] || bank_seen[m].tau1 != c.tau1[m] ||
                        bank_seen[m].tau2 != c.tau2[m] || bank_seen[m].ofs != c.bank_ofs[m] ||
                        bank_seen[m].gain != c.bank_gain[m])) begin
        fail(index, $sformatf("bank entry %0d differs from the expected store", m));
      end
      if (u_store.store_tau_q[m] != c.tau[m] || u_store.store_ofs_q[m] != c.ofs[m] ||
          u_store.store_gain_q[m] != c.gain[m]) begin
        seen     = tau_value(u_store.store_tau_q[m]);
        expected = tau_value(c.tau[m]);
        fail(index, $sformatf("store entry %0d differs, skew %0d, expected %0d", m, seen, expected
             ));
      end
      if (store_reg_snap[m].tau != c.snap_tau[m] || store_reg_snap[m].ofs != c.snap_bank_ofs[m] ||
          store_reg_snap[m].gain != c.snap_bank_gain[m]) begin
        fail(index, $sformatf("snapshot entry %0d differs as a bank takes it", m));
      end
      if (u_store.snap_ofs_q[m] != c.snap_ofs[m] || u_store.snap_gain_q[m] != c.snap_gain[m]) begin
        fail(index, $sformatf("snapshot entry %0d differs in the store format", m));
      end
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    string        path;
    int           windows;
    int           width;
    int           passed;
    int           failed;
    int           idle;
    window_case_t c;

    rst_ni                 = 1'b0;
    corr_solver_valid_q    = 1'b0;
    corr_solver_sum_q      = '0;
    corr_solver_deriv_q    = '0;
    sched_loop_window_q    = '0;
    sup_solver_gear        = '0;
    sup_solver_ready       = 1'b0;
    sched_store_decide     = 1'b0;
    sched_store_swap       = 1'b0;
    sched_reg_bank         = 1'b0;
    reg_store_load_pending = 1'b0;
    reg_store_stage_skew   = '0;
    reg_store_stage_ofs    = '0;
    reg_store_stage_gain   = '0;
    og_store_ofs_update_q  = '0;
    og_store_gain_update_q = '0;
    og_sup_done_q          = 1'b0;
    sup_store_decision_q   = '0;
    clear_monitors();

    if (!$value$plusargs("cases=%s", path)) begin
      $display("FAIL no +cases= file given");
      $finish;
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL cannot open %s", path);
      $finish;
    end
    if ($fscanf(fd, "%h %h", windows, width) != 2 || width != N) begin
      $display("FAIL case file header does not match N = %0d", N);
      $finish;
    end

    repeat (RESET_CLOCKS) @(negedge clk);
    rst_ni = 1'b1;
    @(negedge clk);

    passed = 0;
    failed = 0;
    for (int index = 0; index < windows; index++) begin
      c = read_case();
      window_failures = 0;
      run_window(index, c);
      if (window_failures == 0) passed++;
      else failed++;
      idle = $urandom_range(IDLE_MAX);
      repeat (idle) @(negedge clk);
    end
    $fclose(fd);

    foreach (failure_text[i]) begin
      if (i < REPORT_LIMIT) begin
        $display("FAIL [%0d] %s", failure_clock[i], failure_text[i]);
      end
    end
    if (failure_text.size() > 0 && failed == 0) begin
      failed = 1;
    end
    $display("solver: results at most %0d clocks after the latch, decision at %0d", latest_ready,
             DECIDE_DELAY);
    $display("solver: %0d passed, %0d failed", passed, failed);
    if (failed == 0) begin
      $display("PASS");
    end else if (first_failure != "") begin
      $display("FAIL %s", first_failure);
    end else begin
      $display("FAIL %s", failure_text[0]);
    end
    $finish;
  end

  initial begin
    wait (edge_count >= WATCHDOG);
    $display("solver: 0 passed, 1 failed");
    $display("FAIL watchdog after %0d clocks", WATCHDOG);
    $finish;
  end

endmodule
