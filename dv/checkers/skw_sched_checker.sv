// ============================================================================
// skw_sched_checker.sv : skip request, rotation and bank assertions
// ============================================================================
module skw_sched_checker
  import skw_pkg::*;
#(
    parameter int M           = 16,
    parameter int CAPTURE_LAG = 2
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             cap_sched_lock,
    input logic             store_sched_swap,
    input logic             sched_div_skip_q,
    input logic             sched_reg_sample,
    input logic             sched_reg_locked,
    input logic [ROT_W-1:0] sched_reg_rot,
    input logic             sched_reg_bank,
    input logic             sched_store_decide,
    input logic             sched_store_swap,
    input logic [ROT_W-1:0] sched_cap_rot_q,
    input logic             sched_cap_skip_q,
    input logic             sched_cap_skip_next_q,
    input logic             sched_cap_measured_q,
    input logic             sched_cap_bank_q
);

  // verilog_format: off
  localparam int REQUEST_LAG = SKIP_LEAD + CAPTURE_LAG;
  localparam int SWAP_DELAY  = DECIDE_LEAD - SWAP_LEAD;
  localparam int LOCK_SEEN   = 1;
  localparam int COUNT_W     = 8;
  localparam int COUNT_SAT   = (1 << COUNT_W) - 1;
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
    sched_store_swap |-> (sched_reg_sample && decide_line_q[SWAP_DELAY-1]))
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
    sched_reg_sample |-> (sched_store_swap ||
                          (nominal_count_q == COUNT_W'(FIRST_WINDOW_FRAME - SWAP_LEAD))))
  else begin
    fail_count++;
    $error("settings sampled outside frame 48 and the swap frames");
  end

endmodule
