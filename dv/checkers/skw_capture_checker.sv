// ============================================================================
// skw_capture_checker.sv : frame release and descriptor assertions
// ============================================================================
module skw_capture_checker
  import skw_pkg::*;
#(
    parameter int M               = 16,
    parameter int N               = 12,
    parameter int CAPTURE_LATENCY = 3
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic                                 cap_sched_lock,
    input logic       [           M-1:0][N-1:0] adc_cap_word_i,
    input logic       [           M-1:0]        adc_cap_valid_i,
    input logic       [           M-1:0]        adc_cap_early_i,
    input logic       [       ROT_W-1:0]        sched_cap_rot_q,
    input skw_frame_t                           cap_og_frame_q,
    input logic       [           M-1:0][N-1:0] cap_og_word_q,
    input skw_mark_t  [           M-1:0]        cap_og_mark_q,
    input logic                                 cap_reg_et_err,
    input logic                                 cap_reg_rot_err,
    input logic                                 cap_reg_rot_fault,
    input logic                                 cap_reg_lock_timeout,
    input logic                                 cap_sup_stats_valid,
    input logic       [CLIP_COUNT_W-1:0]        cap_sup_clip_count
);

  // verilog_format: off
  localparam int SPAN      = SWAP_LEAD;
  localparam int COUNT_W   = 8;
  localparam int COUNT_SAT = (1 << COUNT_W) - 1;
  localparam int CLIP_SAT  = (1 << CLIP_COUNT_W) - 1;
  // verilog_format: on

  int unsigned fail_count;

  initial fail_count = 0;

  // ==========================================================================
  // Frame numbering
  // ==========================================================================
  logic [COUNT_W-1:0] frame_count_q;
  logic [        1:0] timeout_count_q;
  logic               frame_past_valid_q;
  logic               frame_past_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_count_q      <= '0;
      timeout_count_q    <= '0;
      frame_past_valid_q <= 1'b0;
      frame_past_bank_q  <= 1'b0;
    end else begin
      frame_past_valid_q <= cap_og_frame_q.valid;
      frame_past_bank_q  <= cap_og_frame_q.bank;
      if (cap_og_frame_q.valid && (frame_count_q != COUNT_W'(COUNT_SAT))) begin
        frame_count_q <= frame_count_q + COUNT_W'(1);
      end
      if (cap_reg_lock_timeout && (timeout_count_q != 2'd3)) begin
        timeout_count_q <= timeout_count_q + 2'd1;
      end
    end
  end

  // ==========================================================================
  // Bank span of measured frames
  // ==========================================================================
  // A bank change at frame g is legal only when no measured frame lies in
  // g - SPAN to g + SPAN - 1, so the check waits SPAN - 1 frames after g.
  logic [2*SPAN-1:0] measured_line_q;
  logic [  SPAN-1:0] change_line_q;
  logic              bank_change;

  assign bank_change = cap_og_frame_q.valid && frame_past_valid_q &&
                       (cap_og_frame_q.bank != frame_past_bank_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      measured_line_q <= '0;
      change_line_q   <= '0;
    end else begin
      measured_line_q <= {
        measured_line_q[2*SPAN-2:0], cap_og_frame_q.valid && cap_og_frame_q.measured
      };
      change_line_q <= {change_line_q[SPAN-2:0], bank_change};
    end
  end

  // ==========================================================================
  // Release order
  // ==========================================================================
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cap_og_frame_q.valid |=> cap_og_frame_q.valid)
  else begin
    fail_count++;
    $error("frame release stopped after lock");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cap_sched_lock |-> ##(CAPTURE_LATENCY - 1) (cap_og_frame_q.valid && !frame_past_valid_q))
  else begin
    fail_count++;
    $error("frame 0 not released at t_0 + CAPTURE_LATENCY");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (cap_og_frame_q.valid && !frame_past_valid_q) |-> $past(
      cap_sched_lock, CAPTURE_LATENCY - 1
  ))
  else begin
    fail_count++;
    $error("frame released without lock");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cap_og_frame_q.valid |->
      (cap_og_frame_q.out_en == (frame_count_q >= COUNT_W'(FIRST_OUTPUT_FRAME))))
  else begin
    fail_count++;
    $error("out_en does not follow the frame number");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (cap_og_frame_q.valid && (frame_count_q < COUNT_W'(FIRST_WINDOW_FRAME))) |->
      (!cap_og_frame_q.measured && !cap_og_frame_q.skip))
  else begin
    fail_count++;
    $error("measured or skip frame before the first window");
  end

  // ==========================================================================
  // Rotation and skips
  // ==========================================================================
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (cap_og_frame_q.valid && !frame_past_valid_q) |-> (cap_og_frame_q.rot == '0))
  else begin
    fail_count++;
    $error("frame 0 rotation not 0");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (cap_og_frame_q.valid && frame_past_valid_q) |->
      (cap_og_frame_q.rot == (cap_og_frame_q.skip ?
        ROT_W'((int'($past(
      cap_og_frame_q.rot
  )) + 1) % M) : $past(
      cap_og_frame_q.rot
  ))))
  else begin
    fail_count++;
    $error("rotation changed other than by one at a skip frame");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (cap_og_frame_q.valid && frame_past_valid_q) |->
      (cap_og_frame_q.skip == $past(
      cap_og_frame_q.skip_next
  )))
  else begin
    fail_count++;
    $error("skip disagrees with skip_next of the previous frame");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cap_og_frame_q.valid |-> (cap_og_frame_q.rot == $past(
      sched_cap_rot_q
  )))
  else begin
    fail_count++;
    $error("descriptor rotation differs from the scheduler");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    change_line_q[SPAN-1] |-> (measured_line_q == '0))
  else begin
    fail_count++;
    $error("bank changed within the filter span of a measured frame");
  end

  // ==========================================================================
  // Tags and marks
  // ==========================================================================
  for (genvar p = 0; p < M; p++) begin : g_position
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      cap_og_frame_q.valid |->
        (cap_og_mark_q[p].tag == ROT_W'((p + int'(cap_og_frame_q.rot)) % M)))
    else begin
      fail_count++;
      $error("position %0d carries the wrong tag", p);
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (cap_og_frame_q.valid && cap_og_mark_q[p].missing) |->
        ((cap_og_word_q[p] == '0) && cap_og_frame_q.bad && !cap_og_mark_q[p].clip))
    else begin
      fail_count++;
      $error("missing word at position %0d not zeroed or frame not bad", p);
    end
  end

  // ==========================================================================
  // Word delivery
  // ==========================================================================
  // The simulation twin of the re-sequencer proof. The word of frame f taken by
  // sub-ADC s arrives on lane s in t_f + d_s and leaves at position
  // (s - rot_f) mod M in t_f + CAPTURE_LATENCY, filled when it came flagged and
  // zero when it did not come.
  localparam int UNRESOLVED = unresolved_bits(M, N);

  logic [CAPTURE_LATENCY:1][M-1:0][N-1:0] lane_word_line_q;
  logic [CAPTURE_LATENCY:1][M-1:0]        lane_valid_line_q;
  logic [CAPTURE_LATENCY:1][M-1:0]        lane_early_line_q;

  always_ff @(posedge clk_i) begin
    lane_word_line_q  <= {lane_word_line_q[CAPTURE_LATENCY-1:1], adc_cap_word_i};
    lane_valid_line_q <= {lane_valid_line_q[CAPTURE_LATENCY-1:1], adc_cap_valid_i};
    lane_early_line_q <= {lane_early_line_q[CAPTURE_LATENCY-1:1], adc_cap_early_i};
  end

  for (genvar p = 0; p < M; p++) begin : g_delivery
    int           lane;
    int           age;
    logic [N-1:0] arrived_word;
    logic         arrived_valid;
    logic         arrived_early;
    logic [N-1:0] expected_word;
    logic         expected_clip;
    int           compared_bits;

    // A flagged word is at a rail when its upper N - U bits are, whatever its
    // low bits hold. Other words are compared whole.
    always_comb begin
      lane          = (p + int'(cap_og_frame_q.rot)) % M;
      age           = CAPTURE_LATENCY - lane_delay(lane, M);
      arrived_word  = lane_word_line_q[age][lane];
      arrived_valid = lane_valid_line_q[age][lane];
      arrived_early = lane_early_line_q[age][lane];
      expected_word = arrived_word;
      if (!arrived_valid) expected_word = '0;
      else if (arrived_early) begin
        expected_word = (arrived_word >> UNRESOLVED) << UNRESOLVED;
        expected_word[UNRESOLVED-1] = 1'b1;
      end
      compared_bits = arrived_early ? N - UNRESOLVED : N;
      expected_clip = arrived_valid &&
          ((($signed(arrived_word) >>> (N - compared_bits)) == -(1 << (compared_bits - 1))) ||
           (($signed(arrived_word) >>> (N - compared_bits)) == (1 << (compared_bits - 1)) - 1));
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni)
      cap_og_frame_q.valid |->
        ((cap_og_word_q[p] == expected_word) && (cap_og_mark_q[p].missing == !arrived_valid) &&
         (!arrived_valid || (cap_og_mark_q[p].early == arrived_early))))
    else begin
      fail_count++;
      $error("position %0d does not carry the word of sub-ADC %0d that arrived for its frame", p,
             lane);
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni)
      cap_og_frame_q.valid |-> (cap_og_mark_q[p].clip == expected_clip))
    else begin
      fail_count++;
      $error("position %0d clip mark differs from the rails of the word of sub-ADC %0d", p, lane);
    end
  end

  // ==========================================================================
  // Window clip count
  // ==========================================================================
  // The marks of the released measured frames are summed and saturate at the
  // width of the count.
  localparam int CLIP_TOTAL_W = CLIP_COUNT_W + 1;

  logic [CLIP_TOTAL_W-1:0] clip_frame;
  logic [CLIP_TOTAL_W-1:0] clip_total_q;
  logic [CLIP_TOTAL_W-1:0] clip_start;
  logic                    clip_open_q;

  always_comb begin
    clip_frame = '0;
    for (int p = 0; p < M; p++) begin
      clip_frame = clip_frame + CLIP_TOTAL_W'(cap_og_mark_q[p].clip);
    end
    clip_start = clip_open_q ? clip_total_q : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clip_total_q <= '0;
      clip_open_q  <= 1'b0;
    end else if (cap_og_frame_q.valid) begin
      clip_open_q <= cap_og_frame_q.measured;
      if (cap_og_frame_q.measured) begin
        clip_total_q <= (clip_start + clip_frame > CLIP_TOTAL_W'(CLIP_SAT)) ?
            CLIP_TOTAL_W'(CLIP_SAT) : clip_start + clip_frame;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cap_sup_stats_valid |-> (CLIP_TOTAL_W'(cap_sup_clip_count) == clip_total_q))
  else begin
    fail_count++;
    $error("window clip count %0d differs from the %0d clip marks of its measured frames",
           cap_sup_clip_count, clip_total_q);
  end

  // ==========================================================================
  // Early-termination outcome
  // ==========================================================================
  // Each lane's flag for the released frame is compared with the schedule, a
  // missing word counting as matching. A pattern with exactly M - 1 flags is a
  // skip pattern, so a difference with M - 1 flags is a rotation error and any
  // other difference an early-termination error, which marks the frame bad.
  logic [M-1:0] outcome_expected_flags;
  logic [M-1:0] outcome_received_flags;
  logic         outcome_missing;
  logic         outcome_differs;
  logic         outcome_rot_err;
  logic         outcome_et_err;

  always_comb begin
    outcome_missing = 1'b0;
    for (int s = 0; s < M; s++) begin
      int age;
      age = CAPTURE_LATENCY - lane_delay(s, M);
      outcome_expected_flags[s] = cap_og_frame_q.skip_next && (cap_og_frame_q.rot != ROT_W'(s));
      outcome_received_flags[s] = lane_valid_line_q[age][s] ? lane_early_line_q[age][s] :
          outcome_expected_flags[s];
      outcome_missing = outcome_missing || !lane_valid_line_q[age][s];
    end
    outcome_differs = (outcome_received_flags != outcome_expected_flags);
    outcome_rot_err = outcome_differs && ($countones(outcome_received_flags) == M - 1);
    outcome_et_err  = outcome_differs && !outcome_rot_err;
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cap_og_frame_q.valid |-> (cap_reg_rot_err == outcome_rot_err))
  else begin
    fail_count++;
    $error("rotation error differs from the early-termination outcome table");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !cap_og_frame_q.valid |-> !cap_reg_rot_err)
  else begin
    fail_count++;
    $error("rotation error without a released frame");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cap_og_frame_q.valid |-> (cap_og_frame_q.bad == (outcome_missing || outcome_et_err)))
  else begin
    fail_count++;
    $error("bad frame mark differs from missing words and the early-termination outcome");
  end

  // The error pulse goes with the release of the frame whose flags caused it,
  // once per such frame.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cap_og_frame_q.valid |-> (cap_reg_et_err == outcome_et_err))
  else begin
    fail_count++;
    $error("early-termination error differs from the early-termination outcome table");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) !cap_og_frame_q.valid |-> !cap_reg_et_err)
  else begin
    fail_count++;
    $error("early-termination error without a released frame");
  end

  // ==========================================================================
  // Status
  // ==========================================================================
  assert property (@(posedge clk_i) disable iff (!rst_ni) cap_reg_rot_err |=> cap_reg_rot_fault)
  else begin
    fail_count++;
    $error("rotation error did not latch the fault");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) cap_reg_rot_fault |=> cap_reg_rot_fault)
  else begin
    fail_count++;
    $error("rotation fault cleared without reset");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cap_reg_lock_timeout |-> (timeout_count_q == 2'd0) && !cap_og_frame_q.valid)
  else begin
    fail_count++;
    $error("lock timeout repeated or after lock");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cap_sup_stats_valid |=> !cap_sup_stats_valid)
  else begin
    fail_count++;
    $error("window statistics valid for more than one clock");
  end

endmodule
