// ============================================================================
// skw_supervisor_tb.sv : loop supervisor unit testbench
// ============================================================================
module skw_supervisor_tb
  import skw_pkg::*;
#(
    parameter int M = 16,
    parameter int N = 12
);
  import skw_tb_report_pkg::*;

  // verilog_format: off
  localparam int LM           = $clog2(M);
  localparam int HALF_PERIOD  = 5;
  localparam int WATCHDOG     = 10000000;
  localparam int READY_MARGIN = 8;
  localparam int LOAD_LAG     = LM + 2;
  localparam int FAIL_SHOWN   = 40;
  // verilog_format: on

  // ==========================================================================
  // Clock, reset and device under test
  // ==========================================================================
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = !clk;

  logic                             decide;
  skw_window_t                      window;
  logic                             load_pending;
  logic                             load_done;
  logic                             stats_valid;
  logic          [CLIP_COUNT_W-1:0] clip_count;
  logic          [           M-1:0] stuck;
  logic                             bad;
  logic                             rot_fault;
  logic                             solver_done;
  logic                             deriv_pos;
  logic                             dir_pos;
  logic                             near;
  logic          [       GAP_W-1:0] gap;
  logic          [       EXP_W-1:0] deriv_exp;
  logic          [       RES_W-1:0] residue;
  logic                             og_done;
  logic signed   [ POWER_EXP_W-1:0] power_exp;
  logic          [      NORM_W-1:0] norm_ofs;
  logic          [      NORM_W-1:0] norm_gain;
  logic                             ofs_dir_pos;
  logic                             gain_dir_pos;
  logic          [             2:0] saturate;
  skw_decision_t                    decision;
  logic          [      GEAR_W-1:0] solver_gear;
  logic                             ready;
  logic                             og_compared;
  logic                             window_done;
  logic                             reject;
  logic                             hold;
  logic          [     CAUSE_W-1:0] cause;
  logic          [       EXP_W-1:0] reg_deriv_exp;
  logic                             reg_deriv_pos;
  logic          [       RES_W-1:0] reg_residue;
  logic          [       EXP_W-1:0] reg_power_exp;
  logic          [      GEAR_W-1:0] reg_gear;
  logic                             snapshot;

  skw_supervisor #(
      .M(M),
      .N(N)
  ) u_supervisor (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .sched_store_decide    (decide),
      .sched_loop_window_q   (window),
      .reg_store_load_pending(load_pending),
      .store_reg_load_done   (load_done),
      .cap_sup_stats_valid   (stats_valid),
      .cap_sup_clip_count    (clip_count),
      .cap_sup_stuck         (stuck),
      .cap_sup_bad           (bad),
      .cap_reg_rot_fault     (rot_fault),
      .solver_sup_done_q     (solver_done),
      .solver_sup_deriv_pos_q(deriv_pos),
      .solver_sup_dir_pos_q  (dir_pos),
      .solver_sup_near_q     (near),
      .solver_sup_gap_q      (gap),
      .solver_sup_deriv_exp_q(deriv_exp),
      .solver_sup_residue_q  (residue),
      .og_sup_done_q         (og_done),
      .og_sup_power_exp_q    (power_exp),
      .og_sup_norm_ofs_q     (norm_ofs),
      .og_sup_norm_gain_q    (norm_gain),
      .og_sup_ofs_dir_pos_q  (ofs_dir_pos),
      .og_sup_gain_dir_pos_q (gain_dir_pos),
      .store_sup_saturate    (saturate),
      .sup_store_decision_q  (decision),
      .sup_solver_gear       (solver_gear),
      .sup_solver_ready      (ready),
      .sup_og_compared       (og_compared),
      .sup_reg_window_done   (window_done),
      .sup_reg_reject        (reject),
      .sup_reg_hold          (hold),
      .sup_reg_cause         (cause),
      .sup_reg_deriv_exp     (reg_deriv_exp),
      .sup_reg_deriv_pos     (reg_deriv_pos),
      .sup_reg_residue       (reg_residue),
      .sup_reg_power_exp     (reg_power_exp),
      .sup_reg_gear          (reg_gear),
      .sup_reg_snapshot      (snapshot)
  );

  // ==========================================================================
  // Watchdog and result bookkeeping
  // ==========================================================================
  int unsigned edge_count;
  int unsigned pass_count = 0;
  int unsigned fail_count = 0;

  initial edge_count = 0;

  always @(posedge clk) begin
    edge_count <= edge_count + 1;
    clock_now  <= edge_count + 1;
    if (edge_count > WATCHDOG) begin
      $display("FAIL supervisor: watchdog expired after %0d clocks", edge_count);
      $fatal(1, "supervisor: watchdog");
    end
  end

  function automatic void check(input bit condition, input string text);
    if (condition) begin
      pass_count++;
    end else begin
      fail_count++;
      if (fail_count <= FAIL_SHOWN) $display("FAIL [%0d] %s", edge_count, text);
    end
  endfunction

  // ==========================================================================
  // Vector file
  // ==========================================================================
  // The first line names the fields of every record and ends with "end", so
  // fields are looked up by name and a reordered generator cannot shift them.
  int     vector_file;
  int     position    [string];
  int     field_count;
  longint record      [$];

  function automatic longint value(input string name);
    if (!position.exists(name)) begin
      $display("FAIL supervisor: vector file has no field %s", name);
      $fatal(1, "supervisor: vector header");
    end
    return record[position[name]];
  endfunction

  task automatic open_vectors();
    string path;
    string name;
    if (!$value$plusargs("vectors=%s", path)) begin
      $display("FAIL supervisor: no +vectors= file given");
      $fatal(1, "supervisor: vectors");
    end
    vector_file = $fopen(path, "r");
    if (vector_file == 0) begin
      $display("FAIL supervisor: cannot open %s", path);
      $fatal(1, "supervisor: vectors");
    end
    field_count = 0;
    forever begin
      if ($fscanf(vector_file, "%s", name) != 1) begin
        $display("FAIL supervisor: vector header has no end");
        $fatal(1, "supervisor: vector header");
      end
      if (name == "end") break;
      position[name] = field_count;
      field_count++;
    end
  endtask

  function automatic bit read_record();
    longint item;
    record.delete();
    for (int i = 0; i < field_count; i++) begin
      if ($fscanf(vector_file, "%d", item) != 1) begin
        if (i != 0) begin
          $display("FAIL supervisor: truncated vector record");
          $fatal(1, "supervisor: vector record");
        end
        return 1'b0;
      end
      record.push_back(item);
    end
    return 1'b1;
  endfunction

  // ==========================================================================
  // Stimulus primitives
  // ==========================================================================
  // Every change is made at a falling edge. Results that are not marked done
  // carry random values, which the supervisor must not read.
  task automatic next_clock();
    @(negedge clk);
    if (!solver_done) begin
      deriv_pos = 1'($urandom);
      dir_pos   = 1'($urandom);
      near      = 1'($urandom);
      gap       = GAP_W'($urandom);
      deriv_exp = EXP_W'($urandom);
      residue   = $urandom;
    end
    if (!og_done) begin
      power_exp    = POWER_EXP_W'($urandom);
      norm_ofs     = $urandom;
      norm_gain    = $urandom;
      ofs_dir_pos  = 1'($urandom);
      gain_dir_pos = 1'($urandom);
    end
    if (!(solver_done && og_done)) begin
      saturate = 3'($urandom);
    end
    if (!stats_valid) begin
      clip_count = CLIP_COUNT_W'($urandom);
      stuck      = M'($urandom);
      bad        = 1'($urandom);
    end
  endtask

  task automatic idle(input int clocks);
    repeat (clocks) next_clock();
  endtask

  task automatic drive_settings();
    window                     = '0;
    window.loop.skew_en        = 1'(value("skew_en"));
    window.loop.ofs_en         = 1'(value("ofs_en"));
    window.loop.gain_en        = 1'(value("gain_en"));
    window.loop.freeze         = 1'(value("freeze"));
    window.loop.skew_shift     = 4'(value("skew_shift"));
    window.loop.skew_shift_max = 4'(value("skew_shift_max"));
    window.loop.ofs_shift      = 4'(value("ofs_shift"));
    window.loop.gain_shift     = 4'(value("gain_shift"));
    window.loop.pwr_min_exp    = 6'(value("pwr_min_exp"));
    window.loop.dexp_min       = 6'(value("dexp_min"));
    window.loop.dexp_max       = 6'(value("dexp_max"));
    window.loop.clip_max       = 17'(value("clip_max"));
    window.loop.ref_shift      = 4'(value("ref_shift"));
    window.loop.snap_run       = 4'(value("snap_run"));
    window.loop.roll_run       = 4'(value("roll_run"));
    window.loop.growth_shift   = 3'(value("growth_shift"));
    window.loop.gear_run       = 4'(value("gear_run"));
    window.loop.agree_shift    = 4'(value("agree_shift"));
    window.loop.hold_limit     = 4'(value("hold_limit"));
    window.log2_l              = 5'(value("log2_l"));
    window.intv_en             = 1'(value("intv_en"));
    window.rate                = RATE_W'(value("rate"));
    window.restart             = 1'(value("restart"));
    window.step_changed        = 1'(value("step_changed"));
  endtask

  // the three producers deliver in a random order within a few clocks
  task automatic deliver_results();
    int stats_at;
    int solver_at;
    int og_at;
    stats_at  = $urandom_range(0, 5);
    solver_at = $urandom_range(0, 5);
    og_at     = $urandom_range(0, 5);
    for (int c = 0; c <= 5; c++) begin
      stats_valid = 1'b0;
      if (c == stats_at) begin
        stats_valid = 1'b1;
        clip_count  = CLIP_COUNT_W'(value("clip_count"));
        stuck       = M'(value("stuck"));
        bad         = 1'(value("bad"));
      end
      if (c == solver_at) begin
        solver_done = 1'b1;
        deriv_pos   = 1'(value("deriv_pos"));
        dir_pos     = 1'(value("dir_pos"));
        near        = 1'(value("near"));
        gap         = GAP_W'(value("gap"));
        deriv_exp   = EXP_W'(value("deriv_exp"));
        residue     = RES_W'(value("residue"));
      end
      if (c == og_at) begin
        og_done      = 1'b1;
        power_exp    = POWER_EXP_W'(value("power_exp"));
        norm_ofs     = NORM_W'(value("norm_ofs"));
        norm_gain    = NORM_W'(value("norm_gain"));
        ofs_dir_pos  = 1'(value("ofs_dir_pos"));
        gain_dir_pos = 1'(value("gain_dir_pos"));
      end
      if (solver_done && og_done) begin
        saturate = 3'(value("saturate"));
      end
      next_clock();
    end
    stats_valid = 1'b0;
  endtask

  // ==========================================================================
  // One window
  // ==========================================================================
  task automatic run_window(input int index);
    string mismatch;
    int    wait_clocks;
    int    fault_at;

    // window start: settings of the window, results of the previous one dropped
    drive_settings();
    solver_done  = 1'b0;
    og_done      = 1'b0;
    load_pending = 1'(value("load_pending"));
    idle($urandom_range(1, 6));
    check(solver_gear == GEAR_W'(value("exp_solver_gear")), $sformatf(
          "window %0d: solver gear %0d, expected %0d", index, solver_gear, value("exp_solver_gear")
          ));
    check(reg_gear == GEAR_W'(value("exp_gear_before")), $sformatf(
          "window %0d: gear before the decision %0d, expected %0d",
          index,
          reg_gear,
          value(
              "exp_gear_before"
          )
          ));

    deliver_results();

    // the rotation fault may latch as late as the decision clock
    wait_clocks = READY_MARGIN + $urandom_range(0, 12);
    fault_at    = $urandom_range(0, wait_clocks);
    for (int c = 0; c < wait_clocks; c++) begin
      if (c == fault_at) rot_fault = 1'(value("rot_fault"));
      next_clock();
    end
    if (fault_at == wait_clocks) rot_fault = 1'(value("rot_fault"));
    check(solver_gear == GEAR_W'(value("exp_solver_gear")), $sformatf(
          "window %0d: solver gear at the decision %0d, expected %0d",
          index,
          solver_gear,
          value(
              "exp_solver_gear"
          )
          ));

    decide = 1'b1;
    next_clock();
    decide   = 1'b0;

    // verdict and registers in t_D + 1
    mismatch = "";
    if (!window_done) mismatch = {mismatch, " window_done"};
    if (decision.valid != 1'(value("exp_valid"))) mismatch = {mismatch, " valid"};
    if (decision.rollback != 1'(value("exp_rollback"))) mismatch = {mismatch, " rollback"};
    if (decision.snapshot != 1'(value("exp_snapshot"))) mismatch = {mismatch, " snapshot"};
    if (decision.saturate != 1'(value("exp_saturate"))) mismatch = {mismatch, " saturate"};
    if (decision.skew != 1'(value("exp_skew"))) mismatch = {mismatch, " skew"};
    if (decision.ofs != 1'(value("exp_ofs"))) mismatch = {mismatch, " ofs"};
    if (decision.gain != 1'(value("exp_gain"))) mismatch = {mismatch, " gain"};
    if (ready != 1'(value("exp_ready"))) mismatch = {mismatch, " ready"};
    if (og_compared != 1'(value("exp_og_compared"))) mismatch = {mismatch, " og_compared"};
    if (reject != 1'(value("exp_reject"))) mismatch = {mismatch, " reject"};
    if (hold != 1'(value("exp_hold"))) mismatch = {mismatch, " hold"};
    if (snapshot != 1'(value("exp_snapshot"))) mismatch = {mismatch, " reg_snapshot"};
    if (cause != CAUSE_W'(value("exp_cause")))
      mismatch = {mismatch, $sformatf(" cause(%03h/%03h)", cause, value("exp_cause"))};
    if (reg_deriv_exp != EXP_W'(value("exp_deriv_exp"))) mismatch = {mismatch, " deriv_exp"};
    if (reg_deriv_pos != 1'(value("exp_deriv_pos"))) mismatch = {mismatch, " deriv_pos"};
    if (reg_residue != RES_W'(value("exp_residue"))) mismatch = {mismatch, " residue"};
    if (reg_power_exp != EXP_W'(value("exp_power_exp"))) mismatch = {mismatch, " power_exp"};
    if (reg_gear != GEAR_W'(value("exp_gear")))
      mismatch = {mismatch, $sformatf(" gear(%0d/%0d)", reg_gear, value("exp_gear"))};
    check(mismatch == "", $sformatf("window %0d: mismatch in%s", index, mismatch));

    // outcome of a host load, some clocks after the decision
    load_pending = 1'b0;
    if ((value("load_pending") != 0) && (value("load_carried") != 0)) begin
      idle(LOAD_LAG - 1);
      load_done = 1'b1;
      next_clock();
      load_done = 1'b0;
    end
    idle($urandom_range(2, 8));
  endtask

  // ==========================================================================
  // Reset in mid-window
  // ==========================================================================
  task automatic reset_window();
    int clocks;
    clocks      = $urandom_range(0, 16);
    solver_done = 1'b0;
    og_done     = 1'b0;
    for (int c = 0; c < clocks; c++) begin
      stats_valid  = 1'($urandom_range(0, 3) == 0);
      solver_done  = solver_done || 1'($urandom);
      og_done      = og_done || 1'($urandom);
      load_pending = 1'($urandom);
      next_clock();
    end
    stats_valid = 1'b0;

    // asserted between edges, released at a falling edge
    #(HALF_PERIOD / 2);
    rst_n = 1'b0;
    idle($urandom_range(1, 3));
    check((decision == '0) && !window_done && !ready && !og_compared && (reg_gear == '0) &&
          (solver_gear == '0),
          "outputs idle in reset");
    rot_fault    = 1'b0;
    load_pending = 1'b0;
    rst_n        = 1'b1;
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    int windows;
    int resets;

    rst_n        = 1'b0;
    decide       = 1'b0;
    window       = '0;
    load_pending = 1'b0;
    load_done    = 1'b0;
    stats_valid  = 1'b0;
    rot_fault    = 1'b0;
    solver_done  = 1'b0;
    og_done      = 1'b0;
    windows      = 0;
    resets       = 0;

    open_vectors();
    idle(3);
    rst_n = 1'b1;
    idle(2);

    while (read_record()) begin
      if (value("kind") != 0) begin
        reset_window();
        resets++;
      end else begin
        run_window(windows);
        windows++;
      end
    end
    $fclose(vector_file);
    idle(4);

    check(windows > 0, "vector file holds windows");
    foreach (failure_text[i]) begin
      fail_count++;
      if (i < FAIL_SHOWN) $display("FAIL [%0d] %s", failure_clock[i], failure_text[i]);
    end
    $display("supervisor: %0d windows, %0d resets", windows, resets);
    $display("supervisor: %0d passed, %0d failed", pass_count, fail_count);
    if (fail_count == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL supervisor: %0d checks failed", fail_count);
    end
    $finish;
  end

endmodule
