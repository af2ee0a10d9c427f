// ============================================================================
// skw_netlist_reset_tb.sv : netlist reset from unknown state
// ============================================================================
`timescale 1ns / 1ps

module skw_netlist_reset_tb #(
    parameter int M = 2,
    parameter int N = 12
);

  // verilog_format: off
  localparam int          UnknownClocks  = 8;
  localparam int          ResetClocks    = 4;
  localparam int          LaneDelay      = 6;
  localparam int          FirstFrame     = 16;
  localparam int          BeatClocks     = 48;
  localparam int          WatchdogClocks = 2000;
  localparam int          ShownLimit     = 12;
  localparam logic [11:0] IdAddress      = 12'h000;
  localparam logic [31:0] IdValue        = {16'h534B, 8'(M), 8'(N)};
  // verilog_format: on

  `include "skw_netlist_pins.svh"

  // ==========================================================================
  // Failures and notes
  // ==========================================================================

  int unsigned failures;
  int unsigned data_unknown_idle;
  int unsigned prdata_unknown_idle;
  int unsigned unknown_before_reset;

  task automatic fail(input int unsigned clock, input string text);
    failures++;
    if (failures <= ShownLimit) $display("clock %0d: %s", clock, text);
  endtask

  // latency of each built configuration, the specification's table
  function automatic int latency_of();
    if (M == 16 && N == 12) return 20;
    if (M == 8 && N == 12) return 21;
    if (M == 4 && N == 12) return 22;
    if (M == 2 && N == 12) return 26;
    if (M == 16 && N == 10) return 19;
    if (M == 16 && N == 14) return 20;
    return -1;
  endfunction

  // ==========================================================================
  // Pin drivers
  // ==========================================================================

  task automatic drive_unknown();
    rst_ni            = 1'bx;
    adc_skw_word_i    = 'x;
    adc_skw_valid_i   = 'x;
    adc_skw_early_i   = 'x;
    axis_skw_tready_i = 1'bx;
    apb_skw_psel_i    = 1'bx;
    apb_skw_penable_i = 1'bx;
    apb_skw_pwrite_i  = 1'bx;
    apb_skw_paddr_i   = 'x;
    apb_skw_pwdata_i  = 'x;
    apb_skw_pstrb_i   = 'x;
    apb_skw_pprot_i   = 'x;
  endtask

  task automatic drive_idle();
    adc_skw_word_i    = '0;
    adc_skw_valid_i   = '0;
    adc_skw_early_i   = '0;
    axis_skw_tready_i = 1'b1;
    apb_skw_psel_i    = 1'b0;
    apb_skw_penable_i = 1'b0;
    apb_skw_pwrite_i  = 1'b0;
    apb_skw_paddr_i   = '0;
    apb_skw_pwdata_i  = '0;
    apb_skw_pstrb_i   = '0;
    apb_skw_pprot_i   = '0;
  endtask

  // every lane carries a word in every clock from lock on
  task automatic drive_lanes(input int unsigned clock);
    adc_skw_valid_i = '1;
    adc_skw_early_i = '0;
    for (int s = 0; s < M; s++) adc_skw_word_i[s*N+:N] = N'((clock * 37 + s * 11) * 13);
  endtask

  // read of ID: setup phase, then access phase until PREADY
  task automatic drive_read(input bit setup, input bit access);
    apb_skw_psel_i    = setup || access;
    apb_skw_penable_i = access;
    apb_skw_pwrite_i  = 1'b0;
    apb_skw_paddr_i   = IdAddress;
  endtask

  // ==========================================================================
  // Output checks
  // ==========================================================================

  task automatic check_low_in_reset(input int unsigned clock);
    if (skw_apb_pready_o !== 1'b0)
      fail(clock, $sformatf("PREADY %b in reset, 0 expected", skw_apb_pready_o));
    if (skw_axis_tvalid_o !== 1'b0)
      fail(clock, $sformatf("TVALID %b in reset, 0 expected", skw_axis_tvalid_o));
    if (skw_div_skip_o !== 1'b0)
      fail(clock, $sformatf("skip request %b in reset, 0 expected", skw_div_skip_o));
    if (skw_irq_o !== 1'b0) fail(clock, $sformatf("interrupt %b in reset, 0 expected", skw_irq_o));
  endtask

  task automatic check_known(input int unsigned clock);
    if ((^{skw_axis_tvalid_o, skw_apb_pready_o, skw_apb_pslverr_o, skw_div_skip_o, skw_irq_o}) === 1'bx)
      fail(clock, $sformatf(
           "control output unknown (tvalid %b pready %b pslverr %b skip %b irq %b)",
           skw_axis_tvalid_o,
           skw_apb_pready_o,
           skw_apb_pslverr_o,
           skw_div_skip_o,
           skw_irq_o
           ));
    if (skw_axis_tvalid_o === 1'b1 && (^{skw_axis_tuser_o, skw_axis_tdata_o}) === 1'bx)
      fail(clock, $sformatf(
           "TDATA %h TUSER %b unknown in a beat", skw_axis_tdata_o, skw_axis_tuser_o));
    if (skw_axis_tvalid_o === 1'b0 && (^{skw_axis_tuser_o, skw_axis_tdata_o}) === 1'bx)
      data_unknown_idle++;
  endtask

  // a read ending in this clock returns ID without PSLVERR, and no other
  // clock of the access has PREADY high
  task automatic check_read(input int unsigned clock, input bit ending);
    if (!ending) begin
      if (skw_apb_pready_o !== 1'b0)
        fail(clock, "PREADY high before the expected completing clock");
      if ((^skw_apb_prdata_o) === 1'bx) prdata_unknown_idle++;
      return;
    end
    if (skw_apb_pready_o !== 1'b1)
      fail(clock, $sformatf("PREADY %b, read of ID expected to complete", skw_apb_pready_o));
    if (skw_apb_prdata_o !== IdValue)
      fail(clock, $sformatf("PRDATA %h, ID %h expected", skw_apb_prdata_o, IdValue));
    if (skw_apb_pslverr_o !== 1'b0)
      fail(clock, $sformatf("PSLVERR %b on a read of ID", skw_apb_pslverr_o));
  endtask

  // TVALID is low until frame 16 of the lock is presented and high after it
  // while TREADY stays high
  task automatic check_stream(input int unsigned clock, input int unsigned first_beat);
    if (clock < first_beat && skw_axis_tvalid_o !== 1'b0)
      fail(clock, $sformatf(
           "TVALID %b before frame %0d reaches the output in clock %0d",
           skw_axis_tvalid_o,
           FirstFrame,
           first_beat
           ));
    if (clock >= first_beat && skw_axis_tvalid_o !== 1'b1)
      fail(clock, $sformatf(
           "TVALID %b, beats expected from clock %0d", skw_axis_tvalid_o, first_beat));
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  int unsigned clock;

  // from the sample time of a clock to the input time of the next
  task automatic next_clock();
    #1 clk_i = 1'b1;
    #5 clk_i = 1'b0;
    clock++;
    #1;
  endtask

  // Release away from the edge. The block stays in reset until the second
  // edge at which rst_ni is high, so the first clock out of reset is two
  // clocks on. A read set up in that clock, or held from reset, completes in
  // the clock after it.
  task automatic release_and_run(input bit read_held, input int latency);
    int unsigned first_out;
    int unsigned lock_clock;
    int unsigned first_beat;
    int unsigned stop_clock;

    rst_ni     = 1'b1;
    first_out  = clock + 2;
    lock_clock = first_out + LaneDelay;
    first_beat = lock_clock + FirstFrame + latency;
    stop_clock = first_beat + BeatClocks;
    while (clock < stop_clock) begin
      #3;
      if (clock < first_out) check_low_in_reset(clock);
      else check_known(clock);
      if ((read_held || clock >= first_out) && clock <= first_out + 1)
        check_read(clock, clock == first_out + 1);
      if (clock >= first_out) check_stream(clock, first_beat);
      next_clock();
      if (read_held) drive_read(1'b0, clock <= first_out + 1);
      else drive_read(clock == first_out, clock == first_out + 1);
      if (clock >= lock_clock) drive_lanes(clock);
    end
  endtask

  // Inputs change at 10c+1, an asynchronous reset at 10c+2, outputs are
  // sampled at 10c+4 and edge c, which ends clock c, falls at 10c+5.
  initial begin : sequence_run
    int unsigned release_clock;
    int          latency;

    failures             = 0;
    data_unknown_idle    = 0;
    prdata_unknown_idle  = 0;
    unknown_before_reset = 0;
    latency              = latency_of();
    if (latency < 0) begin
      $display("FAIL reset: no latency in the specification's table for M=%0d N=%0d", M, N);
      $finish;
    end

    clk_i = 1'b0;
    clock = 0;
    #1;

    // every input unknown with the clock running
    drive_unknown();
    repeat (UnknownClocks) begin
      #3;
      if ((^{skw_axis_tvalid_o, skw_apb_pready_o, skw_apb_pslverr_o, skw_div_skip_o, skw_irq_o}) === 1'bx)
        unknown_before_reset++;
      next_clock();
    end

    // the outputs must start unknown, or the run does not test a reset from
    // unknown state
    if (unknown_before_reset == 0) fail(clock, "no control output unknown before the first reset");

    // reset from unknown state, inputs idle
    drive_idle();
    #1 rst_ni = 1'b0;
    #2;
    check_low_in_reset(clock);
    next_clock();
    release_clock = clock + ResetClocks;
    while (clock < release_clock) begin
      #3;
      check_low_in_reset(clock);
      next_clock();
    end

    release_and_run(1'b0, latency);

    // Reset in mid-traffic with a read set up under reset, which waits until
    // the clock after the first clock out of reset
    drive_idle();
    #1 rst_ni = 1'b0;
    #2;
    check_low_in_reset(clock);
    next_clock();
    drive_read(1'b1, 1'b0);
    release_clock = clock + ResetClocks;
    while (clock < release_clock) begin
      #3;
      check_low_in_reset(clock);
      next_clock();
      drive_read(1'b0, 1'b1);
    end

    release_and_run(1'b1, latency);

    if (data_unknown_idle != 0)
      $display("note: TDATA or TUSER unknown in %0d clocks with TVALID low", data_unknown_idle);
    if (prdata_unknown_idle != 0)
      $display(
          "note: PRDATA unknown in %0d clocks of a read before its completing clock",
          prdata_unknown_idle
      );
    if (failures == 0) $display("PASS reset from unknown state, %0d clocks", clock);
    else $display("FAIL reset from unknown state: %0d checks failed", failures);
    $finish;
  end

  // cycle watchdog
  initial begin : watchdog
    #(WatchdogClocks * 10);
    $display("FAIL reset from unknown state: watchdog after %0d clocks", WatchdogClocks);
    $finish;
  end

endmodule
