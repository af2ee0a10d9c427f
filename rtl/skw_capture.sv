// ============================================================================
// skw_capture.sv : lane capture and re-sequencer
// ============================================================================
module skw_capture
  import skw_pkg::*;
#(
    parameter int M = 16,
    parameter int N = 12
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic       [           M-1:0][N-1:0] adc_cap_word_i,
    input  logic       [           M-1:0]        adc_cap_valid_i,
    input  logic       [           M-1:0]        adc_cap_early_i,
    output logic                                 cap_sched_lock,
    input  logic       [       ROT_W-1:0]        sched_cap_rot_q,
    input  logic                                 sched_cap_skip_q,
    input  logic                                 sched_cap_skip_next_q,
    input  logic                                 sched_cap_measured_q,
    input  logic                                 sched_cap_out_en_q,
    input  logic                                 sched_cap_bank_q,
    input  logic       [      RATE_W-1:0]        sched_cap_rate_q,
    output skw_frame_t                           cap_og_frame_q,
    output logic       [           M-1:0][N-1:0] cap_og_word_q,
    output skw_mark_t  [           M-1:0]        cap_og_mark_q,
    output logic       [ $clog2(M+1)-1:0]        cap_reg_missing,
    output logic                                 cap_reg_et_err,
    output logic                                 cap_reg_rot_err,
    output logic                                 cap_reg_rot_fault,
    output logic                                 cap_reg_lock_timeout,
    output logic                                 cap_sup_stats_valid,
    output logic       [CLIP_COUNT_W-1:0]        cap_sup_clip_count,
    output logic       [           M-1:0]        cap_sup_stuck,
    output logic                                 cap_sup_bad
);

  // ==========================================================================
  // Parameters
  // ==========================================================================
  // verilog_format: off
  localparam int LM          = $clog2(M);
  localparam int GROUP_LANES = M / 2;
  localparam int UNRESOLVED  = unresolved_bits(M, N);
  localparam int LANE_CNT_W  = $clog2(M + 1);
  localparam int TIMEOUT_W   = $clog2(LOCK_TIMEOUT_CLOCKS);
  // verilog_format: on

  // Frame f is released in clock t_f + CAPTURE_LATENCY. Only the checker
  // binding reads it.
  /* verilator lint_off UNUSEDPARAM */
  localparam int CAPTURE_LATENCY = 3;
  /* verilator lint_on UNUSEDPARAM */

  // verilog_format: off
  localparam logic [N-1:0] FILL_MASK = N'((1 << UNRESOLVED) - 1);
  localparam logic [N-1:0] FILL_CODE = N'(1 << (UNRESOLVED - 1));
  localparam logic [N-1:0] WORD_MIN  = N'(1) << (N - 1);
  localparam logic [N-1:0] WORD_MAX  = ~WORD_MIN;
  // verilog_format: on

  typedef enum logic [1:0] {
    CAP_START,
    CAP_WAIT,
    CAP_LATE,
    CAP_LOCKED
  } cap_state_e;

  typedef struct packed {
    logic [N-1:0] word;
    skw_mark_t    mark;
  } lane_sample_t;

  // Every resolved bit at one rail is a clipped sample. A flagged word never
  // resolved its low bits, so only its upper N - U bits are compared.
  function automatic logic at_rail(input logic [N-1:0] word, input logic early);
    logic high_min;
    logic high_max;
    logic low_min;
    logic low_max;
    high_min = word[N-1:UNRESOLVED] == WORD_MIN[N-1:UNRESOLVED];
    high_max = word[N-1:UNRESOLVED] == WORD_MAX[N-1:UNRESOLVED];
    low_min  = early || (word[UNRESOLVED-1:0] == WORD_MIN[UNRESOLVED-1:0]);
    low_max  = early || (word[UNRESOLVED-1:0] == WORD_MAX[UNRESOLVED-1:0]);
    return (high_min && low_min) || (high_max && low_max);
  endfunction

  // ==========================================================================
  // Lane registers
  // ==========================================================================
  logic [          M-1:0][N-1:0] lane_word_q1;
  logic [          M-1:0]        lane_valid_q1;
  logic [          M-1:0]        lane_early_q1;
  logic [GROUP_LANES-1:0][N-1:0] group_word_q2;
  logic [GROUP_LANES-1:0]        group_valid_q2;
  logic [GROUP_LANES-1:0]        group_early_q2;

  always_ff @(posedge clk_i) begin
    lane_word_q1   <= adc_cap_word_i;
    lane_early_q1  <= adc_cap_early_i;
    group_word_q2  <= lane_word_q1[GROUP_LANES-1:0];
    group_early_q2 <= lane_early_q1[GROUP_LANES-1:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_valid_q1  <= '0;
      group_valid_q2 <= '0;
    end else begin
      lane_valid_q1  <= adc_cap_valid_i;
      group_valid_q2 <= lane_valid_q1[GROUP_LANES-1:0];
    end
  end

  // ==========================================================================
  // Lock
  // ==========================================================================
  cap_state_e                 state_q;
  logic       [TIMEOUT_W-1:0] wait_count_q;
  logic                       lock_timeout_q;
  logic                       waiting;
  logic                       timeout_now;
  logic                       frame_valid;

  assign waiting        = (state_q == CAP_WAIT) || (state_q == CAP_LATE);
  assign cap_sched_lock = waiting && lane_valid_q1[0];
  assign timeout_now    = (state_q == CAP_WAIT) && !lane_valid_q1[0] && (&wait_count_q);
  assign frame_valid    = (state_q == CAP_LOCKED);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= CAP_START;
      wait_count_q   <= '0;
      lock_timeout_q <= 1'b0;
    end else begin
      lock_timeout_q <= timeout_now;
      unique case (state_q)
        CAP_START: state_q <= CAP_WAIT;
        CAP_WAIT: begin
          if (cap_sched_lock) begin
            state_q <= CAP_LOCKED;
          end else if (timeout_now) begin
            state_q <= CAP_LATE;
          end
          wait_count_q <= wait_count_q + TIMEOUT_W'(1);
        end
        CAP_LATE: begin
          if (cap_sched_lock) begin
            state_q <= CAP_LOCKED;
          end
        end
        default:   state_q <= CAP_LOCKED;
      endcase
    end
  end

  assign cap_reg_lock_timeout = lock_timeout_q;

  // ==========================================================================
  // Frame alignment
  // ==========================================================================
  // Group 0 words of frame f arrive one clock ahead of group 1, so they take
  // one extra register and the aligned frame appears in clock t_f + 2.
  logic [M-1:0][N-1:0] align_word;
  logic [M-1:0]        align_valid;
  logic [M-1:0]        align_early;

  always_comb begin
    align_word                   = lane_word_q1;
    align_valid                  = lane_valid_q1;
    align_early                  = lane_early_q1;
    align_word[GROUP_LANES-1:0]  = group_word_q2;
    align_valid[GROUP_LANES-1:0] = group_valid_q2;
    align_early[GROUP_LANES-1:0] = group_early_q2;
  end

  // ==========================================================================
  // Early-termination check
  // ==========================================================================
  logic [M-1:0] expect_early;
  logic [M-1:0] effective_early;
  logic [M-1:0] flag_diff;
  logic         skip_pattern;
  logic         et_err;
  logic         rot_err;

  // A skip pattern leaves exactly one lane unflagged. The count is folded as a
  // tree of (any, several) pairs to keep the check shallow at M = 16.
  function automatic logic exactly_one(input logic [M-1:0] bits);
    logic [M-1:0] any;
    logic [M-1:0] several;
    any     = bits;
    several = '0;
    for (int width = M; width > 1; width = width / 2) begin
      for (int i = 0; i < width / 2; i++) begin
        several[i] = several[2*i] || several[2*i+1] || (any[2*i] && any[2*i+1]);
        any[i]     = any[2*i] || any[2*i+1];
      end
    end
    return any[0] && !several[0];
  endfunction

  always_comb begin
    for (int s = 0; s < M; s++) begin
      expect_early[s]    = sched_cap_skip_next_q && (sched_cap_rot_q != ROT_W'(s));
      effective_early[s] = align_valid[s] ? align_early[s] : expect_early[s];
    end
    flag_diff    = effective_early ^ expect_early;
    skip_pattern = exactly_one(~effective_early);
    et_err       = frame_valid && (|flag_diff) && !skip_pattern;
    rot_err      = frame_valid && (|flag_diff) && skip_pattern;
  end

  // ==========================================================================
  // Fill, marks and rotation
  // ==========================================================================
  lane_sample_t [         M-1:0] lane_sample;
  lane_sample_t [         M-1:0] position_sample_q;
  logic         [         M-1:0] lane_clip;
  logic         [LANE_CNT_W-1:0] missing_count;
  logic         [LANE_CNT_W-1:0] clip_count;

  always_comb begin
    for (int s = 0; s < M; s++) begin
      lane_clip[s]                = align_valid[s] && at_rail(align_word[s], align_early[s]);
      lane_sample[s].mark.tag     = ROT_W'(s);
      lane_sample[s].mark.early   = effective_early[s];
      lane_sample[s].mark.missing = !align_valid[s];
      lane_sample[s].mark.clip    = lane_clip[s];
      if (!align_valid[s]) begin
        lane_sample[s].word = '0;
      end else if (align_early[s]) begin
        lane_sample[s].word = (align_word[s] & ~FILL_MASK) | FILL_CODE;
      end else begin
        lane_sample[s].word = align_word[s];
      end
    end
  end

  // position p takes lane (p + rot) mod M and its tag
  skw_rotate #(
      .M      (M),
      .WIDTH  ($bits(lane_sample_t)),
      .INVERSE(1'b0)
  ) u_rotate (
      .clk_i   (clk_i),
      .enable_i(frame_valid),
      .rot_i   (sched_cap_rot_q[LM-1:0]),
      .data_i  (lane_sample),
      .data_q  (position_sample_q)
  );

  // lanes set, summed as a balanced tree
  function automatic logic [LANE_CNT_W-1:0] popcount(input logic [M-1:0] bits);
    logic [M-1:0][LANE_CNT_W-1:0] sum;
    for (int s = 0; s < M; s++) begin
      sum[s] = LANE_CNT_W'(bits[s]);
    end
    for (int width = M; width > 1; width = width / 2) begin
      for (int i = 0; i < width / 2; i++) begin
        sum[i] = sum[2*i] + sum[2*i+1];
      end
    end
    return sum[0];
  endfunction

  assign missing_count = popcount(~align_valid);
  assign clip_count    = popcount(lane_clip);

  // ==========================================================================
  // Frame release
  // ==========================================================================
  for (genvar p = 0; p < M; p++) begin : g_release
    assign cap_og_word_q[p] = position_sample_q[p].word;
    assign cap_og_mark_q[p] = position_sample_q[p].mark;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_og_frame_q    <= FRAME_IDLE;
      cap_reg_missing   <= '0;
      cap_reg_et_err    <= 1'b0;
      cap_reg_rot_err   <= 1'b0;
      cap_reg_rot_fault <= 1'b0;
    end else begin
      cap_og_frame_q <= FRAME_IDLE;
      if (frame_valid) begin
        cap_og_frame_q.valid     <= 1'b1;
        cap_og_frame_q.out_en    <= sched_cap_out_en_q;
        cap_og_frame_q.measured  <= sched_cap_measured_q;
        cap_og_frame_q.skip      <= sched_cap_skip_q;
        cap_og_frame_q.skip_next <= sched_cap_skip_next_q;
        cap_og_frame_q.bank      <= sched_cap_bank_q;
        cap_og_frame_q.bad       <= (~&align_valid) || et_err;
        cap_og_frame_q.rot       <= sched_cap_rot_q;
        cap_og_frame_q.rate      <= sched_cap_rate_q;
      end
      cap_reg_missing   <= frame_valid ? missing_count : '0;
      cap_reg_et_err    <= et_err;
      cap_reg_rot_err   <= rot_err;
      cap_reg_rot_fault <= cap_reg_rot_fault || rot_err;
    end
  end

  // ==========================================================================
  // Window statistics
  // ==========================================================================
  logic                                    stat_measured;
  logic                                    stat_first;
  logic                                    stat_after;
  logic                                    stat_measured_q3;
  logic                                    stat_first_q3;
  logic                                    stat_after_q3;
  logic [  LANE_CNT_W-1:0]                 stat_clip_q3;
  logic [           M-1:0][N-1:UNRESOLVED] stuck_word_q;
  logic [           M-1:0]                 stuck_differ_q;
  logic [CLIP_COUNT_W-1:0]                 clip_total_q;
  logic [  CLIP_COUNT_W:0]                 clip_sum;
  logic                                    bad_total_q;

  assign stat_measured = frame_valid && sched_cap_measured_q;
  assign stat_first    = stat_measured && !stat_measured_q3;
  assign stat_after    = frame_valid && !sched_cap_measured_q && stat_measured_q3;
  assign clip_sum      = {1'b0, clip_total_q} + (CLIP_COUNT_W + 1)'(stat_clip_q3);

  // Stuck compare on the resolved bits only. An early-terminated word of a
  // stuck sub-ADC would otherwise differ in its unresolved bits.
  always_ff @(posedge clk_i) begin
    if (stat_first) begin
      for (int s = 0; s < M; s++) begin
        stuck_word_q[s] <= align_word[s][N-1:UNRESOLVED];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_measured_q3 <= 1'b0;
      stat_first_q3    <= 1'b0;
      stat_after_q3    <= 1'b0;
      stat_clip_q3     <= '0;
      stuck_differ_q   <= '0;
    end else begin
      stat_measured_q3 <= stat_measured;
      stat_first_q3    <= stat_first;
      stat_after_q3    <= stat_after;
      stat_clip_q3     <= clip_count;
      if (stat_first) begin
        stuck_differ_q <= ~align_valid;
      end else if (stat_measured) begin
        for (int s = 0; s < M; s++) begin
          if (!align_valid[s] || align_word[s][N-1:UNRESOLVED] != stuck_word_q[s]) begin
            stuck_differ_q[s] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clip_total_q        <= '0;
      bad_total_q         <= 1'b0;
      cap_sup_stats_valid <= 1'b0;
      cap_sup_clip_count  <= '0;
      cap_sup_stuck       <= '0;
      cap_sup_bad         <= 1'b0;
    end else begin
      if (stat_first_q3) begin
        clip_total_q <= CLIP_COUNT_W'(stat_clip_q3);
      end else if (stat_measured_q3) begin
        clip_total_q <= clip_sum[CLIP_COUNT_W] ? '1 : clip_sum[CLIP_COUNT_W-1:0];
      end

      if (stat_first_q3) begin
        bad_total_q <= cap_og_frame_q.bad;
      end else if (stat_measured_q3) begin
        bad_total_q <= bad_total_q || cap_og_frame_q.bad;
      end

      cap_sup_stats_valid <= stat_after_q3;
      if (stat_after_q3) begin
        cap_sup_clip_count <= clip_total_q;
        cap_sup_stuck      <= ~stuck_differ_q;
        cap_sup_bad        <= bad_total_q || cap_og_frame_q.bad;
      end
    end
  end

endmodule
