// ============================================================================
// skw_capture_formal.sv : tracked-word harness for the re-sequencer
// ============================================================================
module skw_capture_formal
  import skw_pkg::*;
#(
    parameter int M = 4,
    parameter int N = 8
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic [        M-1:0][N-1:0] adc_word_i,
    input logic [        M-1:0]        adc_valid_i,
    input logic [        M-1:0]        adc_early_i,
    input logic                        skip_choice_i,
    input logic                        measured_i,
    input logic                        out_en_i,
    input logic                        bank_i,
    input logic                        track_now_i,
    input logic [$clog2(M)-1:0]        track_lane_i,
    input logic [        N-1:0]        track_value_i
);

  // verilog_format: off
  localparam int LM          = $clog2(M);
  localparam int GROUP_LANES = M / 2;
  localparam int UNRESOLVED  = unresolved_bits(M, N);
  localparam int HIGH_W      = N - UNRESOLVED;
  localparam int LATENCY     = 3;
  localparam int COUNT_W     = 2;
  // verilog_format: on

  // verilog_format: off
  localparam logic [N-1:0] FILL_MASK = N'((1 << UNRESOLVED) - 1);
  localparam logic [N-1:0] FILL_CODE = N'(1 << (UNRESOLVED - 1));
  // verilog_format: on

  // ==========================================================================
  // Design
  // ==========================================================================
  logic                          cap_sched_lock;
  skw_frame_t                    cap_og_frame_q;
  logic       [    M-1:0][N-1:0] cap_og_word_q;
  skw_mark_t  [    M-1:0]        cap_og_mark_q;
  logic       [ROT_W-1:0]        sched_rot_q;
  logic                          sched_skip_q;
  logic                          sched_skip_next_q;

  /* verilator lint_off PINCONNECTEMPTY */
  skw_capture #(
      .M(M),
      .N(N)
  ) u_capture (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .adc_cap_word_i       (adc_word_i),
      .adc_cap_valid_i      (adc_valid_i),
      .adc_cap_early_i      (adc_early_i),
      .cap_sched_lock       (cap_sched_lock),
      .sched_cap_rot_q      (sched_rot_q),
      .sched_cap_skip_q     (sched_skip_q),
      .sched_cap_skip_next_q(sched_skip_next_q),
      .sched_cap_measured_q (measured_i),
      .sched_cap_out_en_q   (out_en_i),
      .sched_cap_bank_q     (bank_i),
      .cap_og_frame_q       (cap_og_frame_q),
      .cap_og_word_q        (cap_og_word_q),
      .cap_og_mark_q        (cap_og_mark_q),
      .cap_reg_missing      (),
      .cap_reg_et_err       (),
      .cap_reg_rot_err      (),
      .cap_reg_rot_fault    (),
      .cap_reg_lock_timeout (),
      .cap_sup_stats_valid  (),
      .cap_sup_clip_count   (),
      .cap_sup_stuck        (),
      .cap_sup_bad          ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Free skip pattern
  // ==========================================================================
  // Any sequence of skip decisions is legal, consecutive skips included. The
  // frame presented to capture carries the rotation that the decisions imply.
  logic [LM-1:0] rot_q;
  logic [LM-1:0] rot_release_q;
  logic          skip_release_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rot_q             <= '0;
      rot_release_q     <= '0;
      skip_release_q    <= 1'b0;
      sched_skip_q      <= 1'b0;
      sched_skip_next_q <= 1'b0;
    end else begin
      sched_skip_next_q <= skip_choice_i;
      sched_skip_q      <= sched_skip_next_q;
      rot_q             <= rot_q + LM'(sched_skip_next_q);
      rot_release_q     <= rot_q;
      skip_release_q    <= sched_skip_q;
    end
  end

  assign sched_rot_q = ROT_W'(rot_q);

  // ==========================================================================
  // Lock from the lane interface
  // ==========================================================================
  logic locked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_q <= 1'b0;
    end else if (adc_valid_i[0]) begin
      locked_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Tracked word
  // ==========================================================================
  // One lane word per trace is tracked. Its resolved bits carry a marker that
  // no other lane word carries in any clock, so wherever the marker shows at
  // the output it must come from the tracked word.
  logic               started_q;
  logic               chosen_q;
  logic               pending_q;
  logic [COUNT_W-1:0] count_q;
  logic [     LM-1:0] lane_q;
  logic [      N-1:0] value_q;
  logic               valid_q;
  logic               early_q;
  logic               group_one_q;
  logic               expect_early_q;
  logic [ HIGH_W-1:0] marker_q;
  logic [ HIGH_W-1:0] marker;
  logic               choose;
  logic               expected_slot;
  logic               group_one;

  initial started_q = 1'b0;
  initial chosen_q = 1'b0;

  assign marker        = started_q ? marker_q : track_value_i[N-1:UNRESOLVED];
  assign choose        = track_now_i && !chosen_q;
  assign group_one     = (int'(track_lane_i) >= GROUP_LANES);
  assign expected_slot = rst_ni && (locked_q || (!group_one && adc_valid_i[0]));

  // a plain always block, because its registers start from initial values
  always @(posedge clk_i) begin
    started_q <= 1'b1;
    if (!started_q) begin
      marker_q <= track_value_i[N-1:UNRESOLVED];
    end
    if (choose) begin
      chosen_q <= 1'b1;
      lane_q <= track_lane_i;
      value_q <= adc_word_i[track_lane_i];
      valid_q <= adc_valid_i[track_lane_i];
      early_q <= adc_early_i[track_lane_i];
      group_one_q <= group_one;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      count_q   <= '0;
    end else if (choose && expected_slot) begin
      pending_q <= 1'b1;
      count_q   <= group_one ? COUNT_W'(LATENCY - 2) : COUNT_W'(LATENCY - 1);
    end else if (pending_q && count_q != '0) begin
      count_q <= count_q - COUNT_W'(1);
    end else begin
      pending_q <= 1'b0;
    end
  end

  // flag taken for a missing word, from the frame presented with the word
  always_ff @(posedge clk_i) begin
    if (pending_q && count_q == COUNT_W'(1)) begin
      expect_early_q <= sched_skip_next_q && (rot_q != lane_q);
    end
  end

  // ==========================================================================
  // Assumptions
  // ==========================================================================
  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
    assume (marker != '0);
    for (int s = 0; s < M; s++) begin
      if (choose && track_lane_i == LM'(s)) begin
        assume (adc_word_i[s][N-1:UNRESOLVED] == marker);
      end else begin
        assume (adc_word_i[s][N-1:UNRESOLVED] != marker);
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  logic                  release_now;
  logic [LM-1:0]         position;
  logic [ N-1:0]         expect_word;
  logic [ M-1:0][LM-1:0] position_tag;

  always_comb begin
    for (int p = 0; p < M; p++) begin
      position_tag[p] = LM'(p) + rot_release_q;
    end
  end

  assign release_now = pending_q && (count_q == '0);
  assign position    = lane_q - rot_release_q;
  assign expect_word = !valid_q ? '0 :
                       early_q ? ((value_q & ~FILL_MASK) | FILL_CODE) : value_q;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (release_now) begin
        assert (cap_og_frame_q.valid);
        assert (cap_og_word_q[position] == expect_word);
        assert (cap_og_mark_q[position].tag == ROT_W'(lane_q));
        assert (cap_og_mark_q[position].missing == !valid_q);
        assert (cap_og_mark_q[position].early == (valid_q ? early_q : expect_early_q));
      end
      for (int p = 0; p < M; p++) begin
        if (cap_og_frame_q.valid && cap_og_word_q[p][N-1:UNRESOLVED] == marker) begin
          assert (release_now && valid_q && position == LM'(p));
        end
        if (cap_og_frame_q.valid) begin
          assert (cap_og_mark_q[p].tag == ROT_W'(position_tag[p]));
          assert (!cap_og_mark_q[p].missing || cap_og_frame_q.bad);
        end
      end
      if (cap_og_frame_q.valid) begin
        assert (cap_og_frame_q.rot == ROT_W'(rot_release_q));
        assert (cap_og_frame_q.skip == skip_release_q);
      end

      // reachability
      cover (release_now && valid_q && early_q && lane_q != rot_release_q);
      cover (release_now && !valid_q && group_one_q);
      cover (release_now && valid_q && skip_release_q && rot_release_q == '0 &&
             lane_q == LM'(M - 1));
    end
  end

endmodule
