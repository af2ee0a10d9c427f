// ============================================================================
// skw_cover.sv : test plan cover points of the top level
// ============================================================================
module skw_cover
  import skw_pkg::*;
#(
    parameter int M = 16,
    parameter int N = 12,
    parameter bit THIRD_ORDER = (N == 14)
) (
    input logic                                           clk_i,
    input logic                                           rst_ni,
    // capture and scheduler
    input logic                                           cap_sched_lock,
    // only the frame valid, skip, rate and rotation fields are covered
    // verilator lint_off UNUSEDSIGNAL
    input skw_frame_t                                     cap_og_frame_q,
    input skw_mark_t   [                    M-1:0]        cap_og_mark_q,
    // verilator lint_on UNUSEDSIGNAL
    input logic        [                    M-1:0][N-1:0] cap_og_word_q,
    input logic        [          $clog2(M+1)-1:0]        cap_reg_missing,
    input logic                                           cap_reg_et_err,
    input logic                                           cap_reg_rot_err,
    input logic                                           cap_reg_lock_timeout,
    input logic                                           sched_store_decide,
    input logic                                           sched_store_swap,
    input logic                                           sched_reg_bank,
    // only the window length is covered
    // verilator lint_off UNUSEDSIGNAL
    input skw_window_t                                    sched_loop_window_q,
    // verilator lint_on UNUSEDSIGNAL
    // supervisor and store
    input logic        [                      2:0]        store_sup_saturate,
    input logic                                           sup_reg_window_done,
    input logic        [              CAUSE_W-1:0]        sup_reg_cause,
    input logic        [               GEAR_W-1:0]        sup_reg_gear,
    input logic                                           sup_reg_snapshot,
    input logic                                           store_reg_saturate,
    input logic                                           store_reg_rollback,
    input logic                                           store_reg_load_done,
    input logic                                           store_reg_load_refused,
    // agreement, residue watch and load check inside the supervisor and store
    input logic        [             RATE_NUM-1:0]        sup_left_out,
    input logic        [RATE_NUM*MISS_COUNT_W-1:0]        sup_miss_count,
    input logic        [             RATE_NUM-1:0]        sup_history_valid,
    input logic                                           sup_skew_applied,
    input logic                                           sup_ref_valid,
    input logic                                           sup_climb,
    input logic                                           sup_rise,
    input logic                                           sup_saturate_reach,
    input logic                                           store_ofs_sum_outside,
    input logic                                           store_gain_sum_outside,
    input logic        [                    M-1:0]        store_proj_outside,
    // stream
    input logic                                           skw_axis_tvalid_o,
    input logic                                           axis_skw_tready_i,
    input logic                                           out_reg_overflow,
    // APB
    input logic                                           apb_skw_psel_i,
    input logic                                           apb_skw_penable_i,
    input logic                                           apb_skw_pwrite_i,
    input logic        [               ADDR_W-1:0]        apb_skw_paddr_i,
    // read data is covered only in a build with the third-order term
    // verilator lint_off UNUSEDSIGNAL
    input logic        [               DATA_W-1:0]        skw_apb_prdata_o,
    // verilator lint_on UNUSEDSIGNAL
    input logic                                           skw_apb_pready_o,
    input logic                                           skw_apb_pslverr_o
);

  // ==========================================================================
  // Parameters
  // ==========================================================================
  // A tone at an odd multiple of fs/(2M) negates every sample from one frame
  // to the next. The tolerance allows for offsets, noise and the fill of
  // early-terminated samples at M = 2, and the level keeps silence out.
  // verilog_format: off
  localparam int TONE_TOLERANCE = 2 ** (N - 5);
  localparam int TONE_LEVEL     = 2 ** (N - 3);
  localparam int TONE_RUN       = 64;
  localparam int TONE_RUN_W     = $clog2(TONE_RUN + 1);
  localparam int GROUP_LANES    = M / 2;
  localparam int HELD_MAX       = 4;
  // verilog_format: on

  // offset of the last entry of a coefficient array
  localparam logic [ADDR_W-1:0] ARRAY_LAST = ADDR_W'(4 * (M_MAX - 1));

  // ==========================================================================
  // Frames, skips and rates
  // ==========================================================================
  logic skip_frame;

  assign skip_frame = cap_og_frame_q.valid && cap_og_frame_q.skip;

  // the sub-ADC on the last lane waits, so the rotation wraps to zero
  skip_last_lane :
  cover property (@(posedge clk_i) disable iff (!rst_ni) skip_frame && (cap_og_frame_q.rot == '0));

  skip_consecutive :
  cover property (@(posedge clk_i) disable iff (!rst_ni) skip_frame ##1 skip_frame);

  skip_rate_0 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    skip_frame && (cap_og_frame_q.rate == RATE_W'(0)));

  skip_rate_1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    skip_frame && (cap_og_frame_q.rate == RATE_W'(1)));

  skip_rate_2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    skip_frame && (cap_og_frame_q.rate == RATE_W'(2)));

  // ==========================================================================
  // Tone at an odd multiple of fs/(2M)
  // ==========================================================================
  logic [         M-1:0][N-1:0] word_last_q;
  logic                         frame_last_q;
  logic [         M-1:0]        pair_negated;
  logic [         M-1:0]        position_loud;
  logic [TONE_RUN_W-1:0]        tone_run_q;
  logic                         pair_counted;

  for (genvar p = 0; p < M; p++) begin : g_position
    logic signed [N:0] pair_sum;
    logic        [N:0] pair_magnitude;
    logic signed [N:0] word;
    logic        [N:0] word_magnitude;

    assign pair_sum = (N + 1)'($signed(cap_og_word_q[p])) + (N + 1)'($signed(word_last_q[p]));
    assign pair_magnitude = pair_sum[N] ? -pair_sum : pair_sum;
    assign word = (N + 1)'($signed(cap_og_word_q[p]));
    assign word_magnitude = word[N] ? -word : word;
    assign pair_negated[p] = pair_magnitude <= (N + 1)'(TONE_TOLERANCE);
    assign position_loud[p] = word_magnitude >= (N + 1)'(TONE_LEVEL);
  end

  // a skip frame changes the tags, so it neither counts nor breaks the run
  assign pair_counted = cap_og_frame_q.valid && frame_last_q && !cap_og_frame_q.skip;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_last_q  <= '0;
      frame_last_q <= 1'b0;
      tone_run_q   <= '0;
    end else begin
      frame_last_q <= cap_og_frame_q.valid;
      if (cap_og_frame_q.valid) begin
        word_last_q <= cap_og_word_q;
      end
      if (pair_counted) begin
        if (!(&pair_negated) || !(|position_loud)) begin
          tone_run_q <= '0;
        end else if (tone_run_q != TONE_RUN_W'(TONE_RUN)) begin
          tone_run_q <= tone_run_q + 1'b1;
        end
      end
    end
  end

  tone_half_bin :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tone_run_q == TONE_RUN_W'(TONE_RUN));

  // ==========================================================================
  // Lock and lane faults
  // ==========================================================================
  logic         timeout_seen_q;
  logic [M-1:0] missing_low;
  logic [M-1:0] missing_high;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timeout_seen_q <= 1'b0;
    end else if (cap_reg_lock_timeout) begin
      timeout_seen_q <= 1'b1;
    end
  end

  for (genvar p = 0; p < M; p++) begin : g_missing
    assign missing_low[p] = cap_og_frame_q.valid && cap_og_mark_q[p].missing &&
        (int'(cap_og_mark_q[p].tag) < GROUP_LANES);
    assign missing_high[p] = cap_og_frame_q.valid && cap_og_mark_q[p].missing &&
        (int'(cap_og_mark_q[p].tag) >= GROUP_LANES);
  end

  lock_timeout :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cap_reg_lock_timeout);

  lock_after_timeout :
  cover property (@(posedge clk_i) disable iff (!rst_ni) timeout_seen_q && cap_sched_lock);

  missing_word :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cap_reg_missing != '0);

  missing_group_0 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |missing_low);

  missing_group_1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |missing_high);

  early_termination_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cap_reg_et_err);

  rotation_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cap_reg_rot_err);

  // ==========================================================================
  // Stream
  // ==========================================================================
  overflow_tready_low :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    skw_axis_tvalid_o && !axis_skw_tready_i ##1 out_reg_overflow);

  // ==========================================================================
  // Window length and decisions
  // ==========================================================================
  window_l_min :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    sup_reg_window_done && (sched_loop_window_q.log2_l == 5'(LOG2_L_MIN)));

  window_l_other :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    sup_reg_window_done && (sched_loop_window_q.log2_l != 5'(LOG2_L_MIN)));

  reject_bad_frame :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    sup_reg_window_done && sup_reg_cause[CAUSE_BAD_FRAME]);

  reject_rotation :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    sup_reg_window_done && sup_reg_cause[CAUSE_ROTATION]);

  reject_low_power :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    sup_reg_window_done && sup_reg_cause[CAUSE_LOW_POWER]);

  reject_clip :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    sup_reg_window_done && sup_reg_cause[CAUSE_CLIP]);

  reject_stuck :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    sup_reg_window_done && sup_reg_cause[CAUSE_STUCK]);

  reject_derivative :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    sup_reg_window_done && sup_reg_cause[CAUSE_DERIVATIVE]);

  hold_skew :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    sup_reg_window_done && sup_reg_cause[CAUSE_SKEW_HOLD]);

  hold_offset :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    sup_reg_window_done && sup_reg_cause[CAUSE_OFS_HOLD]);

  hold_gain :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    sup_reg_window_done && sup_reg_cause[CAUSE_GAIN_HOLD]);

  // ==========================================================================
  // Miss counts and left-out rates
  // ==========================================================================
  logic                    decide_intervention;
  logic                    accepted_next;
  logic [    RATE_NUM-1:0] other_left_out;
  logic [    RATE_NUM-1:0] other_missed;
  logic [MISS_COUNT_W-1:0] own_miss;

  assign decide_intervention = sched_store_decide && sched_loop_window_q.intv_en;
  assign accepted_next       = sup_reg_window_done && (sup_reg_cause[REJECT_CAUSES-1:0] == '0);
  assign own_miss            = sup_miss_count[sched_loop_window_q.rate*MISS_COUNT_W+:MISS_COUNT_W];

  always_comb begin
    for (int r = 0; r < RATE_NUM; r++) begin
      other_left_out[r] = sup_left_out[r] && (r != int'(sched_loop_window_q.rate));
      other_missed[r]   = (sup_miss_count[r*MISS_COUNT_W+:MISS_COUNT_W] != '0) &&
          (r != int'(sched_loop_window_q.rate));
    end
  end

  rate_left_out :
  cover property (@(posedge clk_i) disable iff (!rst_ni) decide_intervention && ($countones(
      other_left_out
  ) == 1) ##1 accepted_next);

  nothing_compared :
  cover property (@(posedge clk_i) disable iff (!rst_ni) decide_intervention && ($countones(
      other_left_out
  ) == 2) ##1 accepted_next);

  left_out_valid_entry :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    decide_intervention && (|(other_left_out & sup_history_valid)) ##1 accepted_next);

  starved_hold :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    decide_intervention && (sched_loop_window_q.loop.hold_limit == '0) && (|other_missed) ##1
      accepted_next && (sup_reg_cause[CAUSE_W-1:REJECT_CAUSES] != '0));

  miss_count_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    sched_store_decide && (&own_miss) ##1 sup_reg_window_done && !accepted_next);

  starved_return :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    sched_store_decide && (own_miss != '0) && (own_miss >= sched_loop_window_q.loop.hold_limit) ##1
      accepted_next);

  // ==========================================================================
  // Residue watch, store and banks
  // ==========================================================================
  logic              bank_last_q;
  logic              bank_toggled;
  logic [GEAR_W-1:0] gear_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_last_q <= 1'b0;
      gear_last_q <= '0;
    end else begin
      bank_last_q <= sched_reg_bank;
      gear_last_q <= sup_reg_gear;
    end
  end

  assign bank_toggled = sched_store_swap && (sched_reg_bank != bank_last_q);

  rollback :
  cover property (@(posedge clk_i) disable iff (!rst_ni) store_reg_rollback);

  snapshot :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sup_reg_snapshot);

  gear_rise :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sup_reg_gear > gear_last_q);

  // a climb window below the rise margin
  climb_window :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    sched_store_decide && sup_skew_applied && sup_ref_valid && sup_climb && !sup_rise);

  saturation_rollback :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sched_store_decide && sup_saturate_reach);

  gear_return :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (sup_reg_gear == '0) && (gear_last_q != '0));

  saturate :
  cover property (@(posedge clk_i) disable iff (!rst_ni) store_reg_saturate);

  saturate_skew :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    sched_store_decide && store_sup_saturate[LOOP_SKEW]);

  saturate_offset :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    sched_store_decide && store_sup_saturate[LOOP_OFS]);

  saturate_gain :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    sched_store_decide && store_sup_saturate[LOOP_GAIN]);

  load_done :
  cover property (@(posedge clk_i) disable iff (!rst_ni) store_reg_load_done);

  load_refused :
  cover property (@(posedge clk_i) disable iff (!rst_ni) store_reg_load_refused);

  // refused by one sum alone, with every projected skew in range
  load_refused_offset_sum :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    store_reg_load_refused && store_ofs_sum_outside && !store_gain_sum_outside &&
      !(|store_proj_outside));

  load_refused_gain_sum :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    store_reg_load_refused && store_gain_sum_outside && !store_ofs_sum_outside &&
      !(|store_proj_outside));

  bank_swap :
  cover property (@(posedge clk_i) disable iff (!rst_ni) bank_toggled);

  // ==========================================================================
  // APB timing against swap and reset
  // ==========================================================================
  logic apb_setup;
  logic act_address;

  assign apb_setup   = apb_skw_psel_i && !apb_skw_penable_i;
  assign act_address = (apb_skw_paddr_i >= REG_ACT_SKEW) && (apb_skw_paddr_i < REG_SNAP_SKEW);

  act_read_at_swap :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    apb_setup && !apb_skw_pwrite_i && act_address && bank_toggled);

  act_read_before_swap :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    apb_setup && !apb_skw_pwrite_i && act_address ##1 bank_toggled);

  // reset itself is the event here, so this point has no disable condition
  apb_held_through_reset :
  cover property (@(posedge clk_i)
    (apb_skw_psel_i && !rst_ni) ##1
    (apb_skw_psel_i && !skw_apb_pready_o) [* 1: HELD_MAX] ##1
    (apb_skw_psel_i && apb_skw_penable_i && skw_apb_pready_o));

  // ==========================================================================
  // Third-order term
  // ==========================================================================
  logic act_skew3_read_end;

  assign act_skew3_read_end = rst_ni && apb_skw_psel_i && apb_skw_penable_i && skw_apb_pready_o &&
      !apb_skw_pwrite_i && (apb_skw_paddr_i >= REG_ACT_SKEW3) &&
      (apb_skw_paddr_i <= REG_ACT_SKEW3 + ARRAY_LAST);

  if (THIRD_ORDER) begin : g_third_order
    logic swapped_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        swapped_q <= 1'b0;
      end else if (bank_toggled) begin
        swapped_q <= 1'b1;
      end
    end

    // a beat corrected with the tau3 of a bank written since reset
    third_order_build :
    cover property (@(posedge clk_i) disable iff (!rst_ni) swapped_q && skw_axis_tvalid_o);

    // tau3 of a nonzero skew read back
    tau3_readback :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
      act_skew3_read_end && !skw_apb_pslverr_o && (skw_apb_prdata_o != '0));
  end else begin : g_second_order
    tau3_unlisted :
    cover property (@(posedge clk_i) disable iff (!rst_ni) act_skew3_read_end && skw_apb_pslverr_o);
  end

  // ==========================================================================
  // Every register written and read
  // ==========================================================================
  logic apb_done;
  logic apb_write_done;
  logic apb_read_done;

  assign apb_done = rst_ni && apb_skw_psel_i && apb_skw_penable_i && skw_apb_pready_o &&
      !skw_apb_pslverr_o;
  assign apb_write_done = apb_done && apb_skw_pwrite_i;
  assign apb_read_done = apb_done && !apb_skw_pwrite_i;

  // the built-in members of a covergroup are not read here
  // verilator lint_off UNUSEDSIGNAL
  covergroup register_access_cg @(posedge clk_i);
    written: coverpoint apb_skw_paddr_i iff (apb_write_done) {
      bins ctrl = {REG_CTRL};
      bins cmd = {REG_CMD};
      bins window = {REG_WINDOW};
      bins intv = {REG_INTV};
      bins step = {REG_STEP};
      bins reject = {REG_REJECT};
      bins clip_max = {REG_CLIP_MAX};
      bins supv = {REG_SUPV};
      bins agree = {REG_AGREE};
      bins status = {REG_STATUS};
      bins irq_en = {REG_IRQ_EN};
      bins stage_skew = {[REG_STAGE_SKEW : REG_STAGE_SKEW + ARRAY_LAST]};
      bins stage_ofs = {[REG_STAGE_OFS : REG_STAGE_OFS + ARRAY_LAST]};
      bins stage_gain = {[REG_STAGE_GAIN : REG_STAGE_GAIN + ARRAY_LAST]};
    }
    read: coverpoint apb_skw_paddr_i iff (apb_read_done) {
      bins id = {REG_ID};
      bins ctrl = {REG_CTRL};
      bins window = {REG_WINDOW};
      bins intv = {REG_INTV};
      bins step = {REG_STEP};
      bins reject = {REG_REJECT};
      bins clip_max = {REG_CLIP_MAX};
      bins supv = {REG_SUPV};
      bins agree = {REG_AGREE};
      bins status = {REG_STATUS};
      bins irq_en = {REG_IRQ_EN};
      bins state = {REG_STATE};
      bins window_cnt = {REG_WINDOW_CNT};
      bins missing_cnt = {REG_MISSING_CNT};
      bins et_err_cnt = {REG_ET_ERR_CNT};
      bins rot_err_cnt = {REG_ROT_ERR_CNT};
      bins overflow_cnt = {REG_OVERFLOW_CNT};
      bins reject_cnt = {REG_REJECT_CNT};
      bins sat_cnt = {REG_SAT_CNT};
      bins rollback_cnt = {REG_ROLLBACK_CNT};
      bins refused_cnt = {REG_REFUSED_CNT};
      bins diag_deriv = {REG_DIAG_DERIV};
      bins diag_residue = {REG_DIAG_RESIDUE};
      bins diag_cause = {REG_DIAG_CAUSE};
      bins diag_power = {REG_DIAG_POWER};
      bins stage_skew = {[REG_STAGE_SKEW : REG_STAGE_SKEW + ARRAY_LAST]};
      bins stage_ofs = {[REG_STAGE_OFS : REG_STAGE_OFS + ARRAY_LAST]};
      bins stage_gain = {[REG_STAGE_GAIN : REG_STAGE_GAIN + ARRAY_LAST]};
      bins act_skew = {[REG_ACT_SKEW : REG_ACT_SKEW + ARRAY_LAST]};
      bins act_skew2 = {[REG_ACT_SKEW2 : REG_ACT_SKEW2 + ARRAY_LAST]};
      bins act_ofs = {[REG_ACT_OFS : REG_ACT_OFS + ARRAY_LAST]};
      bins act_gain = {[REG_ACT_GAIN : REG_ACT_GAIN + ARRAY_LAST]};
      bins act_skew3 = {[REG_ACT_SKEW3 : REG_ACT_SKEW3 + ARRAY_LAST]};
      bins snap_skew = {[REG_SNAP_SKEW : REG_SNAP_SKEW + ARRAY_LAST]};
      bins snap_ofs = {[REG_SNAP_OFS : REG_SNAP_OFS + ARRAY_LAST]};
      bins snap_gain = {[REG_SNAP_GAIN : REG_SNAP_GAIN + ARRAY_LAST]};
    }
  endgroup
  // verilator lint_on UNUSEDSIGNAL

  register_access_cg register_access = new();

endmodule

bind skw_top skw_cover #(
    .M(M),
    .N(N)
) u_cover (
    .clk_i                 (clk_i),
    .rst_ni                (rst_sync_n),
    .cap_sched_lock        (cap_sched_lock),
    .cap_og_frame_q        (cap_og_frame_q),
    .cap_og_mark_q         (cap_og_mark_q),
    .cap_og_word_q         (cap_og_word_q),
    .cap_reg_missing       (cap_reg_missing),
    .cap_reg_et_err        (cap_reg_et_err),
    .cap_reg_rot_err       (cap_reg_rot_err),
    .cap_reg_lock_timeout  (cap_reg_lock_timeout),
    .sched_store_decide    (sched_store_decide),
    .sched_store_swap      (sched_store_swap),
    .sched_reg_bank        (sched_reg_bank),
    .sched_loop_window_q   (sched_loop_window_q),
    .store_sup_saturate    (store_sup_saturate),
    .sup_reg_window_done   (sup_reg_window_done),
    .sup_reg_cause         (sup_reg_cause),
    .sup_reg_gear          (sup_reg_gear),
    .sup_reg_snapshot      (sup_reg_snapshot),
    .store_reg_saturate    (store_reg_saturate),
    .store_reg_rollback    (store_reg_rollback),
    .store_reg_load_done   (store_reg_load_done),
    .store_reg_load_refused(store_reg_load_refused),
    .sup_left_out          (u_supervisor.left_out_q),
    .sup_miss_count        (u_supervisor.miss_count_q),
    .sup_history_valid     (u_supervisor.history_valid),
    .sup_skew_applied      (u_supervisor.skew_applied),
    .sup_ref_valid         (u_supervisor.ref_valid_q),
    .sup_climb             (u_supervisor.climb),
    .sup_rise              (u_supervisor.rise),
    .sup_saturate_reach    (u_supervisor.saturate_reach),
    .store_ofs_sum_outside (u_coef_store.ofs_sum_outside_q),
    .store_gain_sum_outside(u_coef_store.gain_sum_outside_q),
    .store_proj_outside    (u_coef_store.proj_out_of_range_q),
    .skw_axis_tvalid_o     (skw_axis_tvalid_o),
    .axis_skw_tready_i     (axis_skw_tready_i),
    .out_reg_overflow      (out_reg_overflow),
    .apb_skw_psel_i        (apb_skw_psel_i),
    .apb_skw_penable_i     (apb_skw_penable_i),
    .apb_skw_pwrite_i      (apb_skw_pwrite_i),
    .apb_skw_paddr_i       (apb_skw_paddr_i),
    .skw_apb_prdata_o      (skw_apb_prdata_o),
    .skw_apb_pready_o      (skw_apb_pready_o),
    .skw_apb_pslverr_o     (skw_apb_pslverr_o)
);
