// ============================================================================
// skw_coef_store.sv : coefficient store, snapshot and bank writer
// ============================================================================
module skw_coef_store
  import skw_pkg::*;
#(
    parameter int M           = 16,
    parameter bit THIRD_ORDER = 1'b0
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // window timing
    input  logic                                      sched_store_decide,
    input  logic                                      sched_store_swap,
    input  logic                                      sched_reg_bank,
    output logic                                      store_sched_swap,
    // host load
    input  logic                                      reg_store_load_pending,
    input  logic          [    M-1:0][     TAU_W-1:0] reg_store_stage_skew,
    input  logic          [    M-1:0][     OFS_W-1:0] reg_store_stage_ofs,
    input  logic          [    M-1:0][    GAIN_W-1:0] reg_store_stage_gain,
    output logic                                      store_reg_load_taken,
    output logic                                      store_reg_load_done,
    output logic                                      store_reg_load_refused,
    output skw_coef_t     [    M-1:0]                 store_reg_snap,
    // loop updates and decisions
    input  logic          [    M-1:0][ TAU_UPD_W-1:0] solver_store_update_q,
    input  logic                                      solver_sup_done_q,
    input  logic          [    M-1:0][ OFS_UPD_W-1:0] og_store_ofs_update_q,
    input  logic          [    M-1:0][GAIN_UPD_W-1:0] og_store_gain_update_q,
    input  logic                                      og_sup_done_q,
    output logic          [      2:0]                 store_sup_saturate,
    input  skw_decision_t                             sup_store_decision_q,
    output logic                                      store_reg_saturate,
    output logic                                      store_reg_rollback,
    // shadow bank writes
    output logic                                      store_bank_we,
    output logic                                      store_bank_sel,
    output logic          [ROT_W-1:0]                 store_bank_index,
    output skw_coef_t                                 store_bank_entry
);

  // ==========================================================================
  // Widths
  // ==========================================================================
  // verilog_format: off
  localparam int LM         = $clog2(M);
  localparam int INDEX_W    = LM;
  localparam int SUM_W      = TAU_W + LM;
  localparam int STAGE_SUM_W = OFS_W + LM;
  localparam int PROJ_W     = TAU_W + 2;
  localparam int TAU1_SH    = TAU_FRAC - TAU1_FRAC;
  localparam int TAU2_SH    = 2 * TAU_FRAC + 1 - TAU2_FRAC;
  localparam int OFS_HI_W   = OFS_UPD_W - EXTRA_FRAC + 1;
  localparam int GAIN_HI_W  = GAIN_UPD_W - EXTRA_FRAC + 1;
  localparam int BANK_W     = OFS_W;
  localparam int STORE_W    = OFS_STORE_W;
  localparam int ROUND_W    = STORE_W - EXTRA_FRAC + 1;
  localparam int MAG_W      = TAU_W - 1;
  localparam int SQ_W       = TAU2_SH + TAU2_W;
  localparam int SQ_ROWS    = MAG_W + 2;
  localparam int SQ_LEVELS  = $clog2(SQ_ROWS) - 1;
  localparam int TREE_ROWS  = 2 ** (SQ_LEVELS + 1);
  localparam int SCALED_W   = 32;

  localparam logic [SQ_W-1:0] ROUND_ROW = SQ_W'(1) << (TAU2_SH - 1);
  // verilog_format: on

  // one rounding for offset and gain
  if (GAIN_W != BANK_W || GAIN_STORE_W != STORE_W) begin : g_format_error
    $fatal(1, "offset and gain formats differ");
  end

  // ==========================================================================
  // Host load sequencing
  // ==========================================================================
  logic          load_start;
  logic [LM+1:1] load_step_q;
  logic [LM+1:0] load_step;
  logic          load_busy;

  assign load_start           = sched_store_decide && reg_store_load_pending;
  assign load_busy            = |load_step_q;
  assign store_reg_load_taken = load_start;
  assign load_step            = {load_step_q, load_start};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_step_q <= '0;
    end else begin
      load_step_q <= load_step[LM:0];
    end
  end

  // staged values at the decision
  logic [M-1:0][ TAU_W-1:0] load_skew_q;
  logic [M-1:0][ OFS_W-1:0] load_ofs_q;
  logic [M-1:0][GAIN_W-1:0] load_gain_q;

  always_ff @(posedge clk_i) begin
    if (load_start) begin
      load_skew_q <= reg_store_stage_skew;
      load_ofs_q  <= reg_store_stage_ofs;
      load_gain_q <= reg_store_stage_gain;
    end
  end

  // ==========================================================================
  // Staged sums, one tree level per clock
  // ==========================================================================
  // node i sums nodes 2i and 2i+1
  logic [M-1:1][      SUM_W-1:0] sum_node_q;
  logic [M-1:1][STAGE_SUM_W-1:0] ofs_node_q;
  logic [M-1:1][STAGE_SUM_W-1:0] gain_node_q;

  for (genvar i = 1; i < M; i++) begin : g_sum_node
    localparam int LEVEL = LM + 1 - $clog2(i + 1);

    logic signed [      SUM_W-1:0] left_operand;
    logic signed [      SUM_W-1:0] right_operand;
    logic signed [STAGE_SUM_W-1:0] ofs_left;
    logic signed [STAGE_SUM_W-1:0] ofs_right;
    logic signed [STAGE_SUM_W-1:0] gain_left;
    logic signed [STAGE_SUM_W-1:0] gain_right;

    if (2 * i >= M) begin : g_leaf
      assign left_operand  = SUM_W'($signed(reg_store_stage_skew[2*i-M]));
      assign right_operand = SUM_W'($signed(reg_store_stage_skew[2*i+1-M]));
      assign ofs_left      = STAGE_SUM_W'($signed(reg_store_stage_ofs[2*i-M]));
      assign ofs_right     = STAGE_SUM_W'($signed(reg_store_stage_ofs[2*i+1-M]));
      assign gain_left     = STAGE_SUM_W'($signed(reg_store_stage_gain[2*i-M]));
      assign gain_right    = STAGE_SUM_W'($signed(reg_store_stage_gain[2*i+1-M]));
    end else begin : g_inner
      assign left_operand  = $signed(sum_node_q[2*i]);
      assign right_operand = $signed(sum_node_q[2*i+1]);
      assign ofs_left      = $signed(ofs_node_q[2*i]);
      assign ofs_right     = $signed(ofs_node_q[2*i+1]);
      assign gain_left     = $signed(gain_node_q[2*i]);
      assign gain_right    = $signed(gain_node_q[2*i+1]);
    end

    always_ff @(posedge clk_i) begin
      if (load_step[LEVEL-1]) begin
        sum_node_q[i]  <= left_operand + right_operand;
        ofs_node_q[i]  <= ofs_left + ofs_right;
        gain_node_q[i] <= gain_left + gain_right;
      end
    end
  end

  // ==========================================================================
  // Zero-mean projection and range check
  // ==========================================================================
  logic signed [  TAU_W-1:0]             skew_quotient;
  logic        [INDEX_W-1:0]             skew_remainder;
  logic        [      M-1:0]             remainder_mask;
  logic        [      M-1:0][PROJ_W-1:0] proj_skew_q;
  logic        [      M-1:0]             proj_out_of_range_q;

  // quotient and remainder by M
  assign skew_quotient  = TAU_W'($signed(sum_node_q[1]) >>> LM);
  assign skew_remainder = sum_node_q[1][LM-1:0];
  assign remainder_mask = ~({M{1'b1}} << skew_remainder);

  for (genvar m = 0; m < M; m++) begin : g_project
    logic signed [PROJ_W-1:0] staged;
    logic signed [PROJ_W-1:0] projected;

    // staged - q - (m < R) in one adder
    assign staged    = PROJ_W'($signed(load_skew_q[m]));
    assign projected = staged + ~PROJ_W'(skew_quotient) + PROJ_W'(!remainder_mask[m]);

    always_ff @(posedge clk_i) begin
      if (load_step[LM]) begin
        proj_skew_q[m] <= projected;
        proj_out_of_range_q[m] <= (projected[PROJ_W-1:TAU_W-1] != '0) &&
            (projected[PROJ_W-1:TAU_W-1] != '1);
      end
    end
  end

  // ==========================================================================
  // Offset and gain sum check
  // ==========================================================================
  // A sum of M staged values lies in -M * 2^14 to M * 2^14 - 1 when its two
  // upper bits agree.
  logic [STAGE_SUM_W-1:0] ofs_sum;
  logic [STAGE_SUM_W-1:0] gain_sum;
  logic                   ofs_sum_outside_q;
  logic                   gain_sum_outside_q;
  logic                   stage_sum_outside;

  assign ofs_sum           = ofs_node_q[1];
  assign gain_sum          = gain_node_q[1];
  assign stage_sum_outside = ofs_sum_outside_q || gain_sum_outside_q;

  always_ff @(posedge clk_i) begin
    if (load_step[LM]) begin
      ofs_sum_outside_q  <= ofs_sum[STAGE_SUM_W-1] != ofs_sum[STAGE_SUM_W-2];
      gain_sum_outside_q <= gain_sum[STAGE_SUM_W-1] != gain_sum[STAGE_SUM_W-2];
    end
  end

  // ==========================================================================
  // Load outcome
  // ==========================================================================
  logic load_reject;
  logic load_commit;
  logic load_refuse;
  logic load_done_q;
  logic load_refused_q;

  assign load_reject = (|proj_out_of_range_q) || stage_sum_outside;
  assign load_commit = load_step[LM+1] && !load_reject;
  assign load_refuse = load_step[LM+1] && load_reject;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_done_q    <= 1'b0;
      load_refused_q <= 1'b0;
    end else begin
      load_done_q    <= load_commit;
      load_refused_q <= load_refuse;
    end
  end

  assign store_reg_load_done    = load_done_q;
  assign store_reg_load_refused = load_refused_q;

  // ==========================================================================
  // Loop candidates and range flags
  // ==========================================================================
  // An offset or gain candidate is wider than one 32-bit add. Its upper part
  // is formed for both carries out of the low EXTRA_FRAC bits, and the low
  // part's carry picks one.
  logic [M-1:0][       TAU_W-1:0] cand_tau;
  logic [M-1:0][ OFS_STORE_W-1:0] cand_ofs;
  logic [M-1:0][GAIN_STORE_W-1:0] cand_gain;
  logic [M-1:0]                   tau_outside;
  logic [M-1:0]                   ofs_outside;
  logic [M-1:0]                   gain_outside;
  logic [M-1:0][       TAU_W-1:0] store_tau_q;
  logic [M-1:0][ OFS_STORE_W-1:0] store_ofs_q;
  logic [M-1:0][GAIN_STORE_W-1:0] store_gain_q;

  for (genvar m = 0; m < M; m++) begin : g_candidate
    logic signed [    TAU_W-1:0]                tau_old;
    logic signed [TAU_UPD_W-1:0]                tau_update;
    logic signed [  TAU_UPD_W:0]                tau_sum;
    logic        [ EXTRA_FRAC:0]                ofs_low;
    logic        [ EXTRA_FRAC:0]                gain_low;
    logic        [ OFS_HI_W-1:0]                ofs_store_high;
    logic        [ OFS_HI_W-1:0]                ofs_update_high;
    logic        [GAIN_HI_W-1:0]                gain_store_high;
    logic        [GAIN_HI_W-1:0]                gain_update_high;
    logic        [          1:0][ OFS_HI_W-1:0] ofs_high;
    logic        [          1:0][GAIN_HI_W-1:0] gain_high;
    logic        [          1:0]                ofs_beyond;
    logic        [          1:0]                gain_beyond;

    assign tau_old = store_tau_q[m];
    assign tau_update = solver_store_update_q[m];
    assign tau_sum = (TAU_UPD_W + 1)'(tau_old) + (TAU_UPD_W + 1)'(tau_update);

    // low parts
    assign ofs_low = {1'b0, store_ofs_q[m][EXTRA_FRAC-1:0]} +
        {1'b0, og_store_ofs_update_q[m][EXTRA_FRAC-1:0]};
    assign gain_low = {1'b0, store_gain_q[m][EXTRA_FRAC-1:0]} +
        {1'b0, og_store_gain_update_q[m][EXTRA_FRAC-1:0]};

    // upper parts for both carries
    assign ofs_store_high = OFS_HI_W'($signed(store_ofs_q[m][OFS_STORE_W-1:EXTRA_FRAC]));
    assign ofs_update_high = OFS_HI_W'($signed(og_store_ofs_update_q[m][OFS_UPD_W-1:EXTRA_FRAC]));
    assign gain_store_high = GAIN_HI_W'($signed(store_gain_q[m][GAIN_STORE_W-1:EXTRA_FRAC]));
    assign gain_update_high = GAIN_HI_W'($signed(
        og_store_gain_update_q[m][GAIN_UPD_W-1:EXTRA_FRAC]
    ));

    // range test above the sign bit
    for (genvar carry = 0; carry < 2; carry++) begin : g_carry
      assign ofs_high[carry] = ofs_store_high + ofs_update_high + OFS_HI_W'(carry);
      assign gain_high[carry] = gain_store_high + gain_update_high + GAIN_HI_W'(carry);
      assign ofs_beyond[carry] = !(&ofs_high[carry][OFS_HI_W-1:OFS_W-1]) &&
          (|ofs_high[carry][OFS_HI_W-1:OFS_W-1]);
      assign gain_beyond[carry] = !(&gain_high[carry][GAIN_HI_W-1:GAIN_W-1]) &&
          (|gain_high[carry][GAIN_HI_W-1:GAIN_W-1]);
    end

    assign cand_tau[m] = tau_sum[TAU_W-1:0];
    assign cand_ofs[m] = {ofs_high[ofs_low[EXTRA_FRAC]][OFS_W-1:0], ofs_low[EXTRA_FRAC-1:0]};
    assign cand_gain[m] = {gain_high[gain_low[EXTRA_FRAC]][GAIN_W-1:0], gain_low[EXTRA_FRAC-1:0]};

    assign tau_outside[m] = !(&tau_sum[TAU_UPD_W:TAU_W-1]) && (|tau_sum[TAU_UPD_W:TAU_W-1]);
    assign ofs_outside[m] = ofs_beyond[ofs_low[EXTRA_FRAC]];
    assign gain_outside[m] = gain_beyond[gain_low[EXTRA_FRAC]];
  end

  // {gain, ofs, skew}, zero until both loops are done
  logic [2:0] saturate_q;
  logic [2:0] outside;

  assign outside = {|gain_outside, |ofs_outside, |tau_outside};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      saturate_q <= '0;
    end else begin
      saturate_q <= outside & {3{solver_sup_done_q && og_sup_done_q}};
    end
  end

  assign store_sup_saturate = saturate_q;

  // ==========================================================================
  // Decision
  // ==========================================================================
  // The apply enables take the registered range flags to keep the candidate
  // adders out of the store's enable path. The flags stand for the verdict
  // clock, because the store and the loop results hold from the decision
  // clock to its verdict.
  logic decision_take;
  logic rollback_take;
  logic snapshot_take;
  logic tau_apply;
  logic ofs_apply;
  logic gain_apply;
  logic range_held;
  logic [2:0] order;
  logic saturate_event_q;
  logic rollback_event_q;

  assign decision_take = sup_store_decision_q.valid && !load_busy;
  assign rollback_take = decision_take && sup_store_decision_q.rollback;
  assign snapshot_take = decision_take && sup_store_decision_q.snapshot && !rollback_take;
  assign tau_apply = decision_take && !rollback_take && sup_store_decision_q.skew && !saturate_q[0];
  assign ofs_apply = decision_take && !rollback_take && sup_store_decision_q.ofs && !saturate_q[1];
  assign gain_apply = decision_take && !rollback_take && sup_store_decision_q.gain &&
      !saturate_q[2];
  assign order = {sup_store_decision_q.gain, sup_store_decision_q.ofs, sup_store_decision_q.skew};
  assign range_held = decision_take && !rollback_take && (|(order & saturate_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      saturate_event_q <= 1'b0;
      rollback_event_q <= 1'b0;
    end else begin
      saturate_event_q <= decision_take && (sup_store_decision_q.saturate || range_held);
      rollback_event_q <= rollback_take;
    end
  end

  assign store_reg_saturate = saturate_event_q;
  assign store_reg_rollback = rollback_event_q;

  // ==========================================================================
  // Store and snapshot
  // ==========================================================================
  logic                           store_write_en;
  logic                           tau_write_en;
  logic                           ofs_write_en;
  logic                           gain_write_en;
  logic [M-1:0][       TAU_W-1:0] store_tau_next;
  logic [M-1:0][ OFS_STORE_W-1:0] store_ofs_next;
  logic [M-1:0][GAIN_STORE_W-1:0] store_gain_next;
  logic                           snap_write_en;
  logic [M-1:0][       TAU_W-1:0] snap_tau_next;
  logic [M-1:0][ OFS_STORE_W-1:0] snap_ofs_next;
  logic [M-1:0][GAIN_STORE_W-1:0] snap_gain_next;
  logic [M-1:0][       TAU_W-1:0] load_tau;
  logic [M-1:0][ OFS_STORE_W-1:0] load_ofs;
  logic [M-1:0][GAIN_STORE_W-1:0] load_gain;

  logic [M-1:0][       TAU_W-1:0] snap_tau_q;
  logic [M-1:0][ OFS_STORE_W-1:0] snap_ofs_q;
  logic [M-1:0][GAIN_STORE_W-1:0] snap_gain_q;

  // staged values in store format
  for (genvar m = 0; m < M; m++) begin : g_load_value
    assign load_tau[m]  = proj_skew_q[m][TAU_W-1:0];
    assign load_ofs[m]  = {load_ofs_q[m], EXTRA_FRAC'(0)};
    assign load_gain[m] = {load_gain_q[m], EXTRA_FRAC'(0)};
  end

  // write sources
  assign tau_write_en   = load_commit || rollback_take || tau_apply;
  assign ofs_write_en   = load_commit || rollback_take || ofs_apply;
  assign gain_write_en  = load_commit || rollback_take || gain_apply;
  assign store_write_en = tau_write_en || ofs_write_en || gain_write_en;
  assign snap_write_en  = load_commit || snapshot_take;

  always_comb begin
    if (load_commit) begin
      store_tau_next  = load_tau;
      store_ofs_next  = load_ofs;
      store_gain_next = load_gain;
    end else if (rollback_take) begin
      store_tau_next  = snap_tau_q;
      store_ofs_next  = snap_ofs_q;
      store_gain_next = snap_gain_q;
    end else begin
      store_tau_next  = cand_tau;
      store_ofs_next  = cand_ofs;
      store_gain_next = cand_gain;
    end
  end

  // snapshot of the store before its update
  always_comb begin
    if (load_commit) begin
      snap_tau_next  = load_tau;
      snap_ofs_next  = load_ofs;
      snap_gain_next = load_gain;
    end else begin
      snap_tau_next  = store_tau_q;
      snap_ofs_next  = store_ofs_q;
      snap_gain_next = store_gain_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_tau_q <= '0;
    end else if (tau_write_en) begin
      store_tau_q <= store_tau_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_ofs_q <= '0;
    end else if (ofs_write_en) begin
      store_ofs_q <= store_ofs_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_gain_q <= '0;
    end else if (gain_write_en) begin
      store_gain_q <= store_gain_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_tau_q  <= '0;
      snap_ofs_q  <= '0;
      snap_gain_q <= '0;
    end else if (snap_write_en) begin
      snap_tau_q  <= snap_tau_next;
      snap_ofs_q  <= snap_ofs_next;
      snap_gain_q <= snap_gain_next;
    end
  end

  // ==========================================================================
  // Bank format
  // ==========================================================================
  // The limit is one-sided because rounding can only leave the range at the top.
  function automatic logic [ROUND_W-1:0] bank_round(input logic [STORE_W-1:0] value);
    return ROUND_W'($signed(value[STORE_W-1:EXTRA_FRAC])) + ROUND_W'(value[EXTRA_FRAC-1]);
  endfunction

  function automatic logic [BANK_W-1:0] bank_limit(input logic [ROUND_W-1:0] value);
    return (value[ROUND_W-1] != value[BANK_W-1]) ? {1'b0, {(BANK_W - 1) {1'b1}}} :
        value[BANK_W-1:0];
  endfunction

  // snapshot as a bank takes it
  for (genvar m = 0; m < M; m++) begin : g_snap
    assign store_reg_snap[m] = '{
            tau: snap_tau_q[m],
            tau1: '0,
            tau2: '0,
            tau3: '0,
            ofs: bank_limit(bank_round(snap_ofs_q[m])),
            gain: bank_limit(bank_round(snap_gain_q[m]))
        };
  end

  // ==========================================================================
  // Shadow bank write pass, one entry per clock
  // ==========================================================================
  // one-hot entry select
  logic               pass_active_q;
  logic [INDEX_W-1:0] pass_index_q;
  logic [      M-1:0] pass_select_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_active_q <= 1'b0;
      pass_index_q  <= '0;
      pass_select_q <= '0;
    end else if (store_write_en) begin
      pass_active_q <= 1'b1;
      pass_index_q  <= '0;
      pass_select_q <= M'(1);
    end else if (pass_active_q) begin
      pass_active_q <= !pass_select_q[M-1];
      pass_index_q  <= pass_index_q + 1'b1;
      pass_select_q <= pass_select_q << 1;
    end
  end

  // entry read
  logic                           read_valid_q;
  logic        [     INDEX_W-1:0] read_index_q;
  logic signed [       TAU_W-1:0] read_tau_q;
  logic        [ OFS_STORE_W-1:0] read_ofs_q;
  logic        [GAIN_STORE_W-1:0] read_gain_q;
  logic        [       TAU_W-1:0] read_tau;
  logic        [ OFS_STORE_W-1:0] read_ofs;
  logic        [GAIN_STORE_W-1:0] read_gain;

  always_comb begin
    read_tau  = '0;
    read_ofs  = '0;
    read_gain = '0;
    for (int m = 0; m < M; m++) begin
      read_tau |= store_tau_q[m] & {TAU_W{pass_select_q[m]}};
      read_ofs |= store_ofs_q[m] & {OFS_STORE_W{pass_select_q[m]}};
      read_gain |= store_gain_q[m] & {GAIN_STORE_W{pass_select_q[m]}};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= pass_active_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pass_active_q) begin
      read_index_q <= pass_index_q;
      read_tau_q   <= read_tau;
      read_ofs_q   <= read_ofs;
      read_gain_q  <= read_gain;
    end
  end

  // ==========================================================================
  // tau2 square in carry-save form
  // ==========================================================================
  // The square of tau is that of its ones' complement magnitude y, plus 2y + 1
  // when tau is negative. Rows below the tau2 field only give its carry in.
  logic                           square_sign;
  logic [    MAG_W-1:0]           square_magnitude;
  logic [TREE_ROWS-1:0][SQ_W-1:0] square_rows;

  assign square_sign      = read_tau_q[TAU_W-1];
  assign square_magnitude = read_tau_q[MAG_W-1:0] ^ {MAG_W{square_sign}};

  // row i: y_i at 2i, y_i y_j (j > i) at i + j + 1
  for (genvar i = 0; i < MAG_W; i++) begin : g_square_row
    assign square_rows[i] = square_magnitude[i] ?
        (SQ_W'(square_magnitude >> (i + 1)) << (2 * i + 2)) | (SQ_W'(1) << (2 * i)) : '0;
  end

  assign square_rows[MAG_W]   = square_sign ? SQ_W'({square_magnitude, 1'b1}) : '0;
  assign square_rows[MAG_W+1] = ROUND_ROW;

  for (genvar r = SQ_ROWS; r < TREE_ROWS; r++) begin : g_square_pad
    assign square_rows[r] = '0;
  end

  // {carry, sum} of three rows
  function automatic logic [1:0][SQ_W-1:0] carry_save(
      input logic [SQ_W-1:0] a, input logic [SQ_W-1:0] b, input logic [SQ_W-1:0] c);
    return {((a & b) | (a & c) | (b & c)) << 1, a ^ b ^ c};
  endfunction

  // four rows to two per level
  for (genvar l = 0; l <= SQ_LEVELS; l++) begin : g_square_level
    logic [(TREE_ROWS>>l)-1:0][SQ_W-1:0] rows;

    if (l == 0) begin : g_input
      assign rows = square_rows;
    end else begin : g_compress
      for (genvar g = 0; g < (TREE_ROWS >> (l + 1)); g++) begin : g_group
        logic [1:0][SQ_W-1:0] first;

        assign first = carry_save(
            g_square_level[l-1].rows[4*g],
            g_square_level[l-1].rows[4*g+1],
            g_square_level[l-1].rows[4*g+2]
        );
        assign rows[2*g+1:2*g] = carry_save(first[0], first[1], g_square_level[l-1].rows[4*g+3]);
      end
    end
  end

  // ==========================================================================
  // Entry formats
  // ==========================================================================
  logic                      square_valid_q;
  logic        [INDEX_W-1:0] square_index_q;
  logic        [  TAU_W-1:0] square_tau_q;
  logic        [ TAU1_W-1:0] square_tau1_q;
  logic        [ROUND_W-1:0] square_ofs_q;
  logic        [ROUND_W-1:0] square_gain_q;
  logic        [ TAU2_W-1:0] square_sum_q;
  logic        [ TAU2_W-1:0] square_carry_q;
  logic                      square_round_q;
  logic        [   SQ_W-1:0] tree_sum;
  logic        [   SQ_W-1:0] tree_carry;
  logic signed [    TAU_W:0] tau1_sum;

  assign tree_sum   = g_square_level[SQ_LEVELS].rows[0];
  assign tree_carry = g_square_level[SQ_LEVELS].rows[1];
  assign tau1_sum   = (TAU_W + 1)'(read_tau_q) + (TAU_W + 1)'(2 ** (TAU1_SH - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      square_valid_q <= 1'b0;
    end else begin
      square_valid_q <= read_valid_q;
    end
  end

  // low-part carry, a + b overflows exactly when a > ~b
  always_ff @(posedge clk_i) begin
    if (read_valid_q) begin
      square_index_q <= read_index_q;
      square_tau_q   <= read_tau_q;
      square_tau1_q  <= TAU1_W'(tau1_sum >>> TAU1_SH);
      square_ofs_q   <= bank_round(read_ofs_q);
      square_gain_q  <= bank_round(read_gain_q);
      square_sum_q   <= tree_sum[SQ_W-1:TAU2_SH];
      square_carry_q <= tree_carry[SQ_W-1:TAU2_SH];
      square_round_q <= tree_sum[TAU2_SH-1:0] > ~tree_carry[TAU2_SH-1:0];
    end
  end

  logic                    entry_valid_q;
  logic      [INDEX_W-1:0] entry_index_q;
  skw_coef_t               entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= 1'b0;
    end else begin
      entry_valid_q <= square_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (square_valid_q) begin
      entry_index_q <= square_index_q;
      entry_q.tau   <= square_tau_q;
      entry_q.tau1  <= square_tau1_q;
      entry_q.tau2  <= square_sum_q + square_carry_q + TAU2_W'(square_round_q);
      entry_q.tau3  <= '0;
      entry_q.ofs   <= bank_limit(square_ofs_q);
      entry_q.gain  <= bank_limit(square_gain_q);
    end
  end

  // ==========================================================================
  // tau3 and bank write
  // ==========================================================================
  logic                    bank_we;
  logic      [INDEX_W-1:0] bank_index;
  skw_coef_t               bank_entry;

  if (THIRD_ORDER) begin : g_third_order
    // tau1 * TAU3_MUL fits SCALED_W bits, and its product with tau2 fits the
    // multiplier tree, because neither tau1 nor tau2 exceeds 2^15 in magnitude.
    logic      [SCALED_W-1:0] scaled_sum;
    logic      [SCALED_W-1:0] scaled_carry;
    logic      [SCALED_W-1:0] tau1_scaled_q;
    logic      [  TAU3_W-1:0] product_sum_q;
    logic      [  TAU3_W-1:0] product_carry_q;
    logic                     product_round_q;
    logic                     product_valid_q;
    logic      [ INDEX_W-1:0] product_index_q;
    skw_coef_t                product_entry_q;
    logic                     cube_valid_q;
    logic      [ INDEX_W-1:0] cube_index_q;
    skw_coef_t                cube_entry;
    skw_coef_t                cube_entry_q;

    // tau1 * TAU3_MUL beside the tau2 add
    skw_csa_fir #(
        .TERMS (1),
        .TERM_W(TAU1_W),
        .OUT_W (SCALED_W),
        .COEF  (32'(TAU3_MUL))
    ) u_scale (
        .terms_i(square_tau1_q),
        .sum_o  (scaled_sum),
        .carry_o(scaled_carry)
    );

    always_ff @(posedge clk_i) begin
      if (square_valid_q) begin
        tau1_scaled_q <= scaled_sum + scaled_carry;
      end
    end

    // product with tau2, rounded at TAU3_SHIFT
    skw_csa_mult #(
        .A_W     (SCALED_W),
        .B_W     (TAU2_W),
        .B_SIGNED(1'b0),
        .SHIFT   (TAU3_SHIFT),
        .OUT_W   (TAU3_W)
    ) u_product (
        .clk_i  (clk_i),
        .a_i    (tau1_scaled_q),
        .b_i    (entry_q.tau2),
        .sum_q  (product_sum_q),
        .carry_q(product_carry_q),
        .round_q(product_round_q)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        product_valid_q <= 1'b0;
        cube_valid_q    <= 1'b0;
      end else begin
        product_valid_q <= entry_valid_q;
        cube_valid_q    <= product_valid_q;
      end
    end

    always_ff @(posedge clk_i) begin
      if (entry_valid_q) begin
        product_index_q <= entry_index_q;
        product_entry_q <= entry_q;
      end
    end

    // final add of the product
    always_comb begin
      cube_entry      = product_entry_q;
      cube_entry.tau3 = product_sum_q + product_carry_q + TAU3_W'(product_round_q);
    end

    always_ff @(posedge clk_i) begin
      if (product_valid_q) begin
        cube_index_q <= product_index_q;
        cube_entry_q <= cube_entry;
      end
    end

    assign bank_we    = cube_valid_q;
    assign bank_index = cube_index_q;
    assign bank_entry = cube_entry_q;
  end else begin : g_second_order
    assign bank_we    = entry_valid_q;
    assign bank_index = entry_index_q;
    assign bank_entry = entry_q;
  end

  assign store_bank_we    = bank_we;
  assign store_bank_sel   = !sched_reg_bank;
  assign store_bank_index = ROT_W'(bank_index);
  assign store_bank_entry = bank_entry;

  // ==========================================================================
  // Swap request
  // ==========================================================================
  logic swap_request_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      swap_request_q <= 1'b0;
    end else if (bank_we && (bank_index == INDEX_W'(M - 1))) begin
      swap_request_q <= 1'b1;
    end else if (sched_store_swap) begin
      swap_request_q <= 1'b0;
    end
  end

  assign store_sched_swap = swap_request_q;

endmodule
