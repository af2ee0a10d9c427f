// ============================================================================
// skw_og_tb.sv : offset and gain loop test against the reference
// ============================================================================
module skw_og_tb
  import skw_pkg::*;
#(
    parameter int M = 16,
    parameter int N = 12
);

  // ==========================================================================
  // Test limits and port formats
  // ==========================================================================
  // verilog_format: off
  localparam int Y_W             = y_width(N);
  localparam int RESET_CLOCKS    = 4;
  localparam int READY_MARGIN    = 8;
  localparam int DRAIN_CLOCKS    = 20;
  localparam int WATCHDOG_CLOCKS = 400000;
  localparam int REPORT_LIMIT    = 12;
  // verilog_format: on

  // ==========================================================================
  // Clock, reset and the unit under test
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_ni = 1'b0;

  always #1 clk = ~clk;

  skw_frame_t                                    cap_og_frame_q;
  logic        [          M-1:0][         N-1:0] cap_og_word_q;
  skw_coef_t   [            1:0][         M-1:0] bank_dp_coef;
  skw_frame_t                                    og_coarse_frame_q;
  logic        [          M-1:0][       Y_W-1:0] og_coarse_y_q;
  skw_window_t                                   sched_loop_window_q;
  logic        [     GEAR_W-1:0]                 sup_og_gear;
  logic                                          sup_og_compared;
  logic                                          og_sup_done_q;
  logic signed [POWER_EXP_W-1:0]                 og_sup_power_exp_q;
  logic        [     NORM_W-1:0]                 og_sup_norm_ofs_q;
  logic        [     NORM_W-1:0]                 og_sup_norm_gain_q;
  logic                                          og_sup_ofs_dir_pos_q;
  logic                                          og_sup_gain_dir_pos_q;
  logic        [          M-1:0][ OFS_UPD_W-1:0] og_store_ofs_update_q;
  logic        [          M-1:0][GAIN_UPD_W-1:0] og_store_gain_update_q;

  skw_og_cal #(
      .M(M),
      .N(N)
  ) u_og (
      .clk_i                 (clk),
      .rst_ni                (rst_ni),
      .cap_og_frame_q        (cap_og_frame_q),
      .cap_og_word_q         (cap_og_word_q),
      .bank_dp_coef          (bank_dp_coef),
      .og_coarse_frame_q     (og_coarse_frame_q),
      .og_coarse_y_q         (og_coarse_y_q),
      .sched_loop_window_q   (sched_loop_window_q),
      .sup_og_gear           (sup_og_gear),
      .sup_og_compared       (sup_og_compared),
      .og_sup_done_q         (og_sup_done_q),
      .og_sup_power_exp_q    (og_sup_power_exp_q),
      .og_sup_norm_ofs_q     (og_sup_norm_ofs_q),
      .og_sup_norm_gain_q    (og_sup_norm_gain_q),
      .og_sup_ofs_dir_pos_q  (og_sup_ofs_dir_pos_q),
      .og_sup_gain_dir_pos_q (og_sup_gain_dir_pos_q),
      .og_store_ofs_update_q (og_store_ofs_update_q),
      .og_store_gain_update_q(og_store_gain_update_q)
  );

  // ==========================================================================
  // Results
  // ==========================================================================
  int          passed = 0;
  int          failed = 0;
  int          windows = 0;
  int unsigned cycle = 0;
  int          done_run = 0;

  function automatic void check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= REPORT_LIMIT) $display("FAIL clock %0d %s", cycle, what);
    end
  endfunction

  always @(posedge clk) begin
    cycle++;
    skw_tb_report_pkg::clock_now = cycle;
    done_run <= (rst_ni && og_sup_done_q) ? done_run + 1 : 0;
  end

  initial begin : watchdog
    repeat (WATCHDOG_CLOCKS) @(posedge clk);
    $display("FAIL watchdog: no end after %0d clocks", WATCHDOG_CLOCKS);
    $display("og: %0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

  // ==========================================================================
  // Drivers
  // ==========================================================================
  logic [       4:0] window_log2_l;
  logic [       3:0] window_ofs_shift;
  logic [       3:0] window_gain_shift;
  logic [GEAR_W-1:0] window_gear;
  logic              window_bank;

  function automatic skw_frame_t frame(input bit measured, input int rotation);
    skw_frame_t value;
    value          = skw_frame_t'({$urandom(), $urandom()});
    value.valid    = 1'b1;
    value.measured = measured;
    value.bank     = window_bank;
    value.rot      = ROT_W'(rotation);
    return value;
  endfunction

  // The fields the loops must not read carry random values
  task automatic set_window();
    skw_window_t value;
    value                 = skw_window_t'({$urandom(), $urandom(), $urandom(), $urandom()});
    value.log2_l          = window_log2_l;
    value.loop.ofs_shift  = window_ofs_shift;
    value.loop.gain_shift = window_gain_shift;
    sched_loop_window_q   = value;
    sup_og_gear           = window_gear;
  endtask

  task automatic idle_inputs();
    cap_og_frame_q = FRAME_IDLE;
    for (int p = 0; p < M; p++) begin
      cap_og_word_q[p] = N'($urandom());
    end
  endtask

  // ==========================================================================
  // Comparison at the decision frame
  // ==========================================================================
  longint expected_power;
  longint expected_norm_ofs;
  longint expected_norm_gain;
  longint expected_ofs[M];
  longint expected_gain[M];
  longint expected_known;
  longint expected_ofs_dir;
  longint expected_gain_dir;
  longint expected_compared;

  task automatic compare();
    longint seen_ofs;
    longint seen_gain;

    windows++;
    check(og_sup_done_q == 1'b1, $sformatf("window %0d: results not done at the decision", windows
          ));
    check(done_run > READY_MARGIN, $sformatf(
          "window %0d: results done only %0d clocks before the decision", windows, done_run));
    check(longint'(og_sup_power_exp_q) == expected_power, $sformatf(
          "window %0d: EP %0d, expected %0d", windows, og_sup_power_exp_q, expected_power));
    check(longint'(og_sup_norm_ofs_q) == expected_norm_ofs, $sformatf(
          "window %0d: NO %0d, expected %0d", windows, og_sup_norm_ofs_q, expected_norm_ofs));
    check(longint'(og_sup_norm_gain_q) == expected_norm_gain, $sformatf(
          "window %0d: NG %0d, expected %0d", windows, og_sup_norm_gain_q, expected_norm_gain));
    if (expected_known != 0) begin
      check(longint'(og_sup_ofs_dir_pos_q) == expected_ofs_dir, $sformatf(
            "window %0d: offset direction %0b, expected %0d", windows, og_sup_ofs_dir_pos_q,
            expected_ofs_dir));
      check(longint'(og_sup_gain_dir_pos_q) == expected_gain_dir, $sformatf(
            "window %0d: gain direction %0b, expected %0d", windows, og_sup_gain_dir_pos_q,
            expected_gain_dir));
    end
    for (int m = 0; m < M; m++) begin
      seen_ofs  = longint'($signed(og_store_ofs_update_q[m]));
      seen_gain = longint'($signed(og_store_gain_update_q[m]));
      check(seen_ofs == expected_ofs[m], $sformatf(
            "window %0d: dO[%0d] %0d, expected %0d", windows, m, seen_ofs, expected_ofs[m]));
      check(seen_gain == expected_gain[m], $sformatf(
            "window %0d: dG[%0d] %0d, expected %0d", windows, m, seen_gain, expected_gain[m]));
    end
  endtask

  // ==========================================================================
  // Stimulus file
  // ==========================================================================
  // Each line starts with a letter: W window settings, gear and bank, C both
  // banks' offsets and gains, X expected results, F frames (repeat count,
  // measured, rotation, decision mark, words), R a reset, Q the end. The
  // compared pulse follows a decision frame by one clock, as the supervisor
  // registers it.
  initial begin : stimulus
    string  path;
    int     file;
    int     count;
    byte    kind;
    longint value;
    longint repeat_count;
    longint measured;
    longint rotation;
    longint decision;
    longint words        [M];
    logic   compare_next;

    if (!$value$plusargs("stimulus=%s", path)) begin
      $display("FAIL no +stimulus= file given");
      $finish;
    end
    file = $fopen(path, "r");
    if (file == 0) begin
      $display("FAIL cannot open %s", path);
      $finish;
    end

    window_log2_l     = 5'(LOG2_L_RESET);
    window_ofs_shift  = 4'd1;
    window_gain_shift = 4'd1;
    window_gear       = '0;
    window_bank       = 1'b0;
    sup_og_compared   = 1'b0;
    compare_next      = 1'b0;
    set_window();
    idle_inputs();
    for (int b = 0; b < 2; b++) begin
      for (int m = 0; m < M; m++)
      bank_dp_coef[b][m] = skw_coef_t'({$urandom(), $urandom(), $urandom()});
    end
    repeat (RESET_CLOCKS) @(negedge clk);
    rst_ni = 1'b1;

    forever begin
      count = $fscanf(file, " %c", kind);
      if (count != 1) begin
        check(1'b0, "stimulus file ends without Q");
        break;
      end
      if (kind == "Q") break;
      unique case (kind)
        "W": begin
          count = $fscanf(file, "%d", value);
          window_log2_l = 5'(value);
          count += $fscanf(file, "%d", value);
          window_ofs_shift = 4'(value);
          count += $fscanf(file, "%d", value);
          window_gain_shift = 4'(value);
          count += $fscanf(file, "%d", value);
          window_gear = GEAR_W'(value);
          count += $fscanf(file, "%d", value);
          window_bank = 1'(value);
          check(count == 5, "malformed W line");
          set_window();
        end
        "C": begin
          count = 0;
          for (int b = 0; b < 2; b++) begin
            for (int m = 0; m < M; m++) begin
              count += $fscanf(file, "%d", value);
              bank_dp_coef[b][m].ofs = OFS_W'(value);
            end
            for (int m = 0; m < M; m++) begin
              count += $fscanf(file, "%d", value);
              bank_dp_coef[b][m].gain = GAIN_W'(value);
            end
          end
          check(count == 4 * M, "malformed C line");
        end
        "X": begin
          count = $fscanf(file, "%d", expected_power);
          count += $fscanf(file, "%d", expected_norm_ofs);
          count += $fscanf(file, "%d", expected_norm_gain);
          for (int m = 0; m < M; m++) count += $fscanf(file, "%d", expected_ofs[m]);
          for (int m = 0; m < M; m++) count += $fscanf(file, "%d", expected_gain[m]);
          count += $fscanf(file, "%d", expected_known);
          count += $fscanf(file, "%d", expected_ofs_dir);
          count += $fscanf(file, "%d", expected_gain_dir);
          count += $fscanf(file, "%d", expected_compared);
          check(count == 7 + 2 * M, "malformed X line");
        end
        "F": begin
          count = $fscanf(file, "%d", repeat_count);
          count += $fscanf(file, "%d", measured);
          count += $fscanf(file, "%d", rotation);
          count += $fscanf(file, "%d", decision);
          for (int p = 0; p < M; p++) count += $fscanf(file, "%d", words[p]);
          check(count == 4 + M, "malformed F line");
          for (longint r = 0; r < repeat_count; r++) begin
            @(negedge clk);
            sup_og_compared = compare_next;
            compare_next    = 1'b0;
            cap_og_frame_q  = frame(measured != 0, int'(rotation));
            for (int p = 0; p < M; p++) begin
              cap_og_word_q[p] = N'(words[p]);
            end
            if (decision != 0) begin
              compare();
              compare_next = expected_compared != 0;
            end
          end
        end
        "R": begin
          count = $fscanf(file, "%d", value);
          check(count == 1, "malformed R line");
          @(negedge clk);
          rst_ni          = 1'b0;
          sup_og_compared = 1'b0;
          compare_next    = 1'b0;
          idle_inputs();
          repeat (int'(value)) @(negedge clk);
          check(og_sup_done_q == 1'b0, "done set in reset");
          rst_ni = 1'b1;
        end
        default: begin
          check(1'b0, $sformatf("unknown stimulus line %c", kind));
          break;
        end
      endcase
    end
    $fclose(file);

    // ========================================================================
    // Summary
    // ========================================================================
    @(negedge clk);
    idle_inputs();
    repeat (DRAIN_CLOCKS) @(negedge clk);
    foreach (skw_tb_report_pkg::failure_text[i]) begin
      failed++;
      if (i < REPORT_LIMIT) begin
        $display("FAIL clock %0d checker: %s", skw_tb_report_pkg::failure_clock[i],
                 skw_tb_report_pkg::failure_text[i]);
      end
    end
    check(windows > 0, "no window was compared");
    $display("og: %0d windows compared", windows);
    $display("og: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
