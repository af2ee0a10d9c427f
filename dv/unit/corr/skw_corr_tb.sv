// ============================================================================
// skw_corr_tb.sv : correlator bank and Mitchell multiplier unit testbench
// ============================================================================
module skw_corr_tb
  import skw_pkg::*;
#(
    parameter int M = 16,
    parameter int N = 12
);

  // verilog_format: off
  localparam int YD_W            = N + 8;
  localparam int CORR_W          = 2 * N + 18;
  localparam int DERIV_W         = 2 * N + 26;
  localparam int MULT_LATENCY    = 3;
  localparam int RESET_CLOCKS    = 3;
  localparam int WATCHDOG_CLOCKS = 400_000;
  // verilog_format: on

  typedef struct {
    int                          count;
    bit                          measured;
    bit                          skip;
    int                          rot;
    logic [M-1:0][N-1:0] sample;
    logic [M-1:0][YD_W-1:0]      yd;
  } record_t;

  typedef struct {
    int idle;
    int first;
    int stop;
  } run_t;

  typedef struct {
    logic [M-1:0][CORR_W-1:0] correlation;
    logic [DERIV_W-1:0]       derivative;
  } window_t;

  // ==========================================================================
  // Clock, reset and report
  // ==========================================================================
  logic        clk;
  logic        rst_n;
  int unsigned clock_count;
  int unsigned fail_count;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    clock_count++;
    skw_tb_report_pkg::clock_now = clock_count;
    if (clock_count > WATCHDOG_CLOCKS) begin
      $display("FAIL corr: watchdog expired after %0d clocks", clock_count);
      $fatal(1, "watchdog");
    end
  end

  function automatic void fail(string text);
    fail_count++;
    if (fail_count <= 20) $display("[%0d] corr: %s", clock_count, text);
  endfunction

  // ==========================================================================
  // Design
  // ==========================================================================
  skw_frame_t                           out_corr_frame_q;
  logic       [      M-1:0][     N-1:0] out_corr_sample_q;
  logic       [      M-1:0][  YD_W-1:0] fine_corr_yd_q;
  logic                                 corr_solver_valid_q;
  logic       [      M-1:0][CORR_W-1:0] corr_solver_sum_q;
  logic       [DERIV_W-1:0]             corr_solver_deriv_q;

  skw_corr_bank #(
      .M(M),
      .N(N)
  ) u_corr_bank (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .out_corr_frame_q   (out_corr_frame_q),
      .out_corr_sample_q  (out_corr_sample_q),
      .fine_corr_yd_q     (fine_corr_yd_q),
      .corr_solver_valid_q(corr_solver_valid_q),
      .corr_solver_sum_q  (corr_solver_sum_q),
      .corr_solver_deriv_q(corr_solver_deriv_q)
  );

  // ==========================================================================
  // Vector files
  // ==========================================================================
  record_t records [$];
  run_t    runs    [$];
  window_t expected[$];

  function automatic int open_file(string name);
    string path;
    int    fd;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors= directory");
    fd = $fopen({path, "/", name}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/%s", path, name);
    return fd;
  endfunction

  function automatic void read_stimulus();
    int             fd;
    string          kind;
    record_t        record;
    run_t           run;
    logic    [63:0] value;
    fd = open_file("stimulus.txt");
    forever begin
      if ($fscanf(fd, "%s", kind) != 1) $fatal(1, "stimulus ends without E");
      if (kind == "E") break;
      if (kind == "R") begin
        if (runs.size() != 0) runs[runs.size()-1].stop = records.size();
        if ($fscanf(fd, "%d", run.idle) != 1) $fatal(1, "bad run line");
        run.first = records.size();
        run.stop  = records.size();
        runs.push_back(run);
      end else if (kind == "F") begin
        if ($fscanf(fd, "%d %d %d %d", record.count, record.measured, record.skip, record.rot) != 4)
          $fatal(1, "bad frame line");
        for (int p = 0; p < M; p++) begin
          if ($fscanf(fd, "%h", value) != 1) $fatal(1, "bad sample");
          record.sample[p] = N'(value);
        end
        for (int p = 0; p < M; p++) begin
          if ($fscanf(fd, "%h", value) != 1) $fatal(1, "bad derivative");
          record.yd[p] = YD_W'(value);
        end
        records.push_back(record);
      end else begin
        $fatal(1, "unknown stimulus line %s", kind);
      end
    end
    if (runs.size() != 0) runs[runs.size()-1].stop = records.size();
    $fclose(fd);
  endfunction

  function automatic void read_expected();
    int             fd;
    string          kind;
    window_t        window;
    logic    [63:0] value;
    fd = open_file("expected.txt");
    forever begin
      if ($fscanf(fd, "%s", kind) != 1) $fatal(1, "expected sums end without E");
      if (kind == "E") break;
      if (kind != "W") $fatal(1, "unknown expected line %s", kind);
      for (int m = 0; m < M; m++) begin
        if ($fscanf(fd, "%h", value) != 1) $fatal(1, "bad correlation sum");
        window.correlation[m] = CORR_W'(value);
      end
      if ($fscanf(fd, "%h", value) != 1) $fatal(1, "bad derivative sum");
      window.derivative = DERIV_W'(value);
      expected.push_back(window);
    end
    $fclose(fd);
  endfunction

  // ==========================================================================
  // Frame driver
  // ==========================================================================
  // A frame's derivative is presented one clock ahead of its samples, as the
  // fine correction delivers it. Fields the correlators ignore are random.
  function automatic skw_frame_t frame_of(int index, int following);
    skw_frame_t frame;
    frame           = skw_frame_t'($urandom);
    frame.valid     = 1'b1;
    frame.measured  = records[index].measured;
    frame.skip      = records[index].skip;
    frame.skip_next = (following >= 0) ? records[following].skip : 1'b0;
    frame.rot       = ROT_W'(records[index].rot);
    return frame;
  endfunction

  task automatic drive_idle(logic [M-1:0][YD_W-1:0] yd);
    out_corr_frame_q = FRAME_IDLE;
    for (int p = 0; p < M; p++) out_corr_sample_q[p] = N'($urandom);
    fine_corr_yd_q = yd;
    @(negedge clk);
  endtask

  task automatic drive_run(run_t run);
    int frame_record[$];
    for (int i = run.first; i < run.stop; i++) begin
      for (int k = 0; k < records[i].count; k++) frame_record.push_back(i);
    end

    // the clock before the first frame, in reset or not, carries its derivative
    rst_n = 1'b0;
    for (int k = 1; k <= RESET_CLOCKS + run.idle; k++) begin
      drive_idle((k == RESET_CLOCKS + run.idle) ? records[frame_record[0]].yd : '0);
      if (k == RESET_CLOCKS) rst_n = 1'b1;
    end

    for (int f = 0; f < frame_record.size(); f++) begin
      int index = frame_record[f];
      int following = (f + 1 < frame_record.size()) ? frame_record[f+1] : -1;
      out_corr_frame_q  = frame_of(index, following);
      out_corr_sample_q = records[index].sample;
      fine_corr_yd_q    = (following >= 0) ? records[following].yd : '0;
      @(negedge clk);
    end
  endtask

  // ==========================================================================
  // Window sums
  // ==========================================================================
  int windows_seen;

  always @(posedge clk) begin
    if (rst_n && corr_solver_valid_q) begin
      if (windows_seen >= expected.size()) begin
        fail($sformatf(
             "sums latched for window %0d, only %0d expected", windows_seen, expected.size()));
      end else begin
        for (int m = 0; m < M; m++) begin
          if (corr_solver_sum_q[m] !== expected[windows_seen].correlation[m]) begin
            fail($sformatf(
                 "window %0d C[%0d] %h, expected %h",
                 windows_seen,
                 m,
                 corr_solver_sum_q[m],
                 expected[windows_seen].correlation[m]
                 ));
          end
        end
        if (corr_solver_deriv_q !== expected[windows_seen].derivative) begin
          fail($sformatf(
               "window %0d S %h, expected %h",
               windows_seen,
               corr_solver_deriv_q,
               expected[windows_seen].derivative
               ));
        end
      end
      windows_seen++;
    end
  end

  // ==========================================================================
  // Multipliers alone
  // ==========================================================================
  // Every product of the vector file enters in one clock and leaves
  // MULT_LATENCY clocks later.
  logic [   N-1:0] mitchell_a;
  logic [   N-1:0] mitchell_b;
  logic [ 2*N-2:0] mitchell_magnitude;
  logic            mitchell_negative;
  logic [   N-1:0] leading_a;
  logic [YD_W-1:0] leading_b;
  logic [ 2*N+6:0] leading_magnitude;
  logic            leading_negative;

  skw_mitchell_mult #(
      .A_W     (N),
      .B_W     (N),
      .FRACTION(1'b1)
  ) u_mitchell (
      .clk_i      (clk),
      .a_i        (mitchell_a),
      .b_i        (mitchell_b),
      .magnitude_q(mitchell_magnitude),
      .negative_q (mitchell_negative)
  );

  skw_mitchell_mult #(
      .A_W     (N),
      .B_W     (YD_W),
      .FRACTION(1'b0)
  ) u_leading_one (
      .clk_i      (clk),
      .a_i        (leading_a),
      .b_i        (leading_b),
      .magnitude_q(leading_magnitude),
      .negative_q (leading_negative)
  );

  task automatic check_products(string name, bit fraction, output int checked);
    int            fd;
    string         kind;
    logic   [63:0] a;
    logic   [63:0] b;
    longint        product;
    longint        pending [$];
    longint        seen;
    checked = 0;
    fd = open_file(name);
    forever begin
      if ($fscanf(fd, "%s", kind) != 1) $fatal(1, "%s ends without E", name);
      if (kind == "E") break;
      if ($fscanf(fd, "%h %h %d", a, b, product) != 3) $fatal(1, "bad product line in %s", name);
      @(negedge clk);
      if (fraction) begin
        mitchell_a = N'(a);
        mitchell_b = N'(b);
      end else begin
        leading_a = N'(a);
        leading_b = YD_W'(b);
      end
      pending.push_back(product);
      if (pending.size() > MULT_LATENCY) begin
        seen = fraction ? (mitchell_negative ? -longint'(mitchell_magnitude) :
                           longint'(mitchell_magnitude)) :
                          (leading_negative ? -longint'(leading_magnitude) :
                           longint'(leading_magnitude));
        if (seen != pending[0]) begin
          fail($sformatf("%s product %0d is %0d, expected %0d", name, checked, seen, pending[0]));
        end
        void'(pending.pop_front());
        checked++;
      end
    end
    repeat (MULT_LATENCY) begin
      @(negedge clk);
      seen = fraction ? (mitchell_negative ? -longint'(mitchell_magnitude) :
                         longint'(mitchell_magnitude)) :
                        (leading_negative ? -longint'(leading_magnitude) :
                         longint'(leading_magnitude));
      if (seen != pending[0]) begin
        fail($sformatf("%s product %0d is %0d, expected %0d", name, checked, seen, pending[0]));
      end
      void'(pending.pop_front());
      checked++;
    end
    $fclose(fd);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  int mitchell_checked;
  int leading_checked;
  bit products_done;

  initial begin
    products_done = 1'b0;
    @(negedge clk);
    check_products("mitchell.txt", 1'b1, mitchell_checked);
    check_products("leading_one.txt", 1'b0, leading_checked);
    products_done = 1'b1;
  end

  initial begin
    fail_count   = 0;
    clock_count  = 0;
    windows_seen = 0;
    rst_n        = 1'b0;
    read_stimulus();
    read_expected();
    @(negedge clk);
    foreach (runs[i]) drive_run(runs[i]);
    rst_n = 1'b0;
    repeat (RESET_CLOCKS) drive_idle('0);
    wait (products_done);

    if (windows_seen != expected.size()) begin
      fail($sformatf("%0d windows latched, %0d expected", windows_seen, expected.size()));
    end
    foreach (skw_tb_report_pkg::failure_text[i]) begin
      fail_count++;
      if (i < 10) begin
        $display("[%0d] %s", skw_tb_report_pkg::failure_clock[i],
                 skw_tb_report_pkg::failure_text[i]);
      end
    end
    $display("corr: M=%0d N=%0d windows %0d, Mitchell products %0d, leading-one products %0d", M,
             N, windows_seen, mitchell_checked, leading_checked);
    if (fail_count == 0) $display("PASS");
    else $display("FAIL corr: %0d failures", fail_count);
    $finish;
  end

endmodule
