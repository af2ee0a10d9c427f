// ============================================================================
// skw_tb.sv : top-level testbench with array and divider models
// ============================================================================

module skw_tb #(
    parameter int M = 16,
    parameter int N = 12
);
  import skw_tb_pkg::*;
  import skw_array_pkg::*;

  localparam int unsigned DefaultMargin = 1000;

  // ==========================================================================
  // Block pins
  // ==========================================================================

  logic            clk_i;
  logic            rst_ni;
  logic [ M*N-1:0] adc_skw_word_i;
  logic [   M-1:0] adc_skw_valid_i;
  logic [   M-1:0] adc_skw_early_i;
  logic            skw_div_skip_o;
  logic [16*M-1:0] skw_axis_tdata_o;
  logic [   M-1:0] skw_axis_tuser_o;
  logic            skw_axis_tvalid_o;
  logic            axis_skw_tready_i;
  logic            apb_skw_psel_i;
  logic            apb_skw_penable_i;
  logic            apb_skw_pwrite_i;
  logic [    11:0] apb_skw_paddr_i;
  logic [    31:0] apb_skw_pwdata_i;
  logic [     3:0] apb_skw_pstrb_i;
  logic [     2:0] apb_skw_pprot_i;
  logic [    31:0] skw_apb_prdata_o;
  logic            skw_apb_pready_o;
  logic            skw_apb_pslverr_o;
  logic            skw_irq_o;

  skw_top #(
      .M(M),
      .N(N)
  ) u_skw_top (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .adc_skw_word_i   (adc_skw_word_i),
      .adc_skw_valid_i  (adc_skw_valid_i),
      .adc_skw_early_i  (adc_skw_early_i),
      .skw_div_skip_o   (skw_div_skip_o),
      .skw_axis_tdata_o (skw_axis_tdata_o),
      .skw_axis_tuser_o (skw_axis_tuser_o),
      .skw_axis_tvalid_o(skw_axis_tvalid_o),
      .axis_skw_tready_i(axis_skw_tready_i),
      .apb_skw_psel_i   (apb_skw_psel_i),
      .apb_skw_penable_i(apb_skw_penable_i),
      .apb_skw_pwrite_i (apb_skw_pwrite_i),
      .apb_skw_paddr_i  (apb_skw_paddr_i),
      .apb_skw_pwdata_i (apb_skw_pwdata_i),
      .apb_skw_pstrb_i  (apb_skw_pstrb_i),
      .apb_skw_pprot_i  (apb_skw_pprot_i),
      .skw_apb_prdata_o (skw_apb_prdata_o),
      .skw_apb_pready_o (skw_apb_pready_o),
      .skw_apb_pslverr_o(skw_apb_pslverr_o),
      .skw_irq_o        (skw_irq_o)
  );

  // ==========================================================================
  // Testbench components
  // ==========================================================================

  skw_tb_log         log;
  skw_scenario       scenario;
  skw_clock_reader   records;
  skw_apb_driver     apb;
  skw_axis_sink #(M) axis;
  skw_divider_model  divider;
  skw_array_model    array;
  skw_irq_monitor    irq;
  skw_watchdog       watchdog;

  // The divider moves first, so the array samples with this clock's rotation.
  task automatic apply_cycle(input int unsigned clock, input clock_record_t record);
    divider_state_t divider_state;
    lane_set_t      lane_set;

    divider_state     = divider.advance(clock, record.rst_n);
    lane_set          = array.present(clock, record.rst_n, divider_state, record.array);
    rst_ni            = record.rst_n;
    axis_skw_tready_i = record.tready;
    adc_skw_valid_i   = lane_set.valid[M-1:0];
    adc_skw_early_i   = lane_set.early[M-1:0];
    for (int s = 0; s < M; s++) adc_skw_word_i[s*N+:N] = lane_set.word[s][N-1:0];
  endtask

  task automatic apply_apb(input apb_request_t request);
    apb_skw_psel_i    = request.psel;
    apb_skw_penable_i = request.penable;
    apb_skw_pwrite_i  = request.pwrite;
    apb_skw_paddr_i   = request.paddr;
    apb_skw_pwdata_i  = request.pwdata;
    apb_skw_pstrb_i   = request.pstrb;
    apb_skw_pprot_i   = 3'b000;
  endtask

  function automatic void drain_failures();
    while (skw_tb_report_pkg::failure_text.size() != 0) begin
      log.error(skw_tb_report_pkg::failure_clock.pop_front(),
                skw_tb_report_pkg::failure_text.pop_front());
    end
  endfunction

  // ==========================================================================
  // Clock loop
  // ==========================================================================

  // Clock c runs from edge c-1 to edge c. Its record is applied at time
  // 10c+1, its outputs are sampled at 10c+4 and edge c falls at 10c+5.
  initial begin : replay
    string               scenario_path;
    string               log_path;
    int unsigned         margin;
    clock_record_t       cycle;
    clock_record_t       next_cycle;
    int                  status;
    bit                  have_cycle;
    bit                  stop;
    int unsigned         clock;
    int unsigned         last_clock;
    logic          [1:0] reset_recent;
    string               alarm;

    clk_i = 1'b0;
    apply_apb('0);

    if (!$value$plusargs("scenario=%s", scenario_path))
      $fatal(1, "skw_tb: +scenario=<file> missing");
    if (!$value$plusargs("log=%s", log_path)) $fatal(1, "skw_tb: +log=<file> missing");
    if (!$value$plusargs("margin=%d", margin)) margin = DefaultMargin;

    log = new();
    if (!log.open(log_path)) $fatal(1, "skw_tb: cannot write %s", log_path);

    scenario = new();
    stop     = 1'b0;
    if (!scenario.load(scenario_path, M, N)) begin
      log.error(0, scenario.error());
      stop = 1'b1;
    end
    records = new(M);
    if (!stop && !records.open(scenario_path)) begin
      log.error(0, $sformatf("scenario: cannot open %s", scenario_path));
      stop = 1'b1;
    end

    apb        = new(log, scenario.apb_queue);
    axis       = new(log);
    divider    = new(log, M, scenario);
    array      = new(log, scenario, M, N);
    irq        = new(log);
    watchdog   = new(scenario.cycle_count, margin);

    // first record
    have_cycle = 1'b0;
    cycle      = '0;
    if (!stop) begin
      status = records.next(cycle);
      if (status < 0) begin
        log.error(0, records.error());
        stop = 1'b1;
      end else if (status == 0) begin
        log.error(0, "scenario: no c record");
        stop = 1'b1;
      end
      have_cycle = status > 0;
    end

    // The pins start idle with reset released so that a reset in record 0
    // gives the asynchronous reset a falling edge to act on.
    rst_ni            = 1'b1;
    axis_skw_tready_i = 1'b0;
    adc_skw_valid_i   = '0;
    adc_skw_early_i   = '0;
    adc_skw_word_i    = '0;

    // Simulation models the asynchronous clear as an edge-triggered process,
    // so a flop whose reset net starts low keeps its random value until a
    // clock edge. One edge under reset before clock 0 clears it, as the
    // level-sensitive clear does in silicon.
    if (have_cycle && !cycle.rst_n) begin
      #1 rst_ni = 1'b0;
      #1 clk_i = 1'b1;
      #1 clk_i = 1'b0;
    end

    clock        = 0;
    last_clock   = 0;
    reset_recent = 2'b00;
    while (!stop) begin
      #1;
      skw_tb_report_pkg::clock_now = clock;
      apply_cycle(clock, cycle);
      apply_apb(apb.drive(clock));

      // outputs of this clock
      #3;
      axis.sample(clock, skw_axis_tvalid_o, axis_skw_tready_i, skw_axis_tuser_o, skw_axis_tdata_o);
      apb.sample(clock, skw_apb_pready_o, skw_apb_prdata_o, skw_apb_pslverr_o,
                 ~rst_ni | (|reset_recent));
      divider.sample(clock, rst_ni, skw_div_skip_o);
      irq.sample(clock, skw_irq_o);
      last_clock = clock;

      alarm = apb.stuck();
      if (alarm.len() != 0) begin
        log.error(clock, alarm);
        stop = 1'b1;
      end
      if (array.stopped()) stop = 1'b1;

      // edge
      #1 clk_i = 1'b1;
      reset_recent = {reset_recent[0], ~rst_ni};
      #5 clk_i = 1'b0;
      drain_failures();

      // next record; past the last one the pins hold and the array is idle
      // while APB operations remain
      if (have_cycle) begin
        status = records.next(next_cycle);
        if (status < 0) begin
          log.error(clock, records.error());
          stop = 1'b1;
        end
        have_cycle = status > 0;
        if (have_cycle) cycle = next_cycle;
        else begin
          cycle.array.known   = 1'b0;
          cycle.array.sampled = 1'b0;
        end
      end
      if (!stop && !have_cycle) begin
        alarm = watchdog.check_clock(clock);
        if (!apb.busy()) stop = 1'b1;
        else if (alarm.len() != 0) begin
          log.error(clock, alarm);
          stop = 1'b1;
        end
      end
      clock++;
    end

    drain_failures();
    divider.finish(last_clock);
    array.finish(last_clock);
    log.close(last_clock);
    if (log.error_count != 0) $fatal(1, "skw_tb: %0d testbench errors", log.error_count);
    $finish;
  end

`ifdef SKW_TB_TRACE
  initial begin : trace
    string trace_path;
    if ($value$plusargs("trace=%s", trace_path)) begin
      $dumpfile(trace_path);
      $dumpvars(0, skw_tb);
    end
  end
`endif

endmodule
