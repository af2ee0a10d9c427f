// ============================================================================
// skw_coef_store.sv : coefficient store, snapshot and bank writer
// ============================================================================
module skw_coef_store
  import skw_pkg::*;
#(
    parameter int M = 16
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // window timing
    input  logic                              sched_store_decide,
    input  logic                              sched_store_swap,
    input  logic                              sched_reg_bank,
    output logic                              store_sched_swap,
    // host load
    input  logic                              reg_store_load_pending,
    input  logic      [    M-1:0][ TAU_W-1:0] reg_store_stage_skew,
    input  logic      [    M-1:0][ OFS_W-1:0] reg_store_stage_ofs,
    input  logic      [    M-1:0][GAIN_W-1:0] reg_store_stage_gain,
    output logic                              store_reg_load_taken,
    output logic                              store_reg_load_done,
    output logic                              store_reg_load_refused,
    output skw_coef_t [    M-1:0]             store_reg_snap,
    // shadow bank writes
    output logic                              store_bank_we,
    output logic                              store_bank_sel,
    output logic      [ROT_W-1:0]             store_bank_index,
    output skw_coef_t                         store_bank_entry
);

  // ==========================================================================
  // Widths
  // ==========================================================================
  // verilog_format: off
  localparam int LM         = $clog2(M);
  localparam int INDEX_W    = LM;
  localparam int SUM_W      = TAU_W + LM;
  localparam int PROJ_W     = TAU_W + 2;
  localparam int SPLIT      = TAU_W / 2;
  localparam int SQ_HI_W    = TAU_W + (TAU_W - SPLIT);
  localparam int SQ_LO_W    = TAU_W + SPLIT + 1;
  localparam int SQ_SUM_W   = SQ_LO_W;
  localparam int TAU1_SH    = TAU_FRAC - TAU1_FRAC;
  localparam int TAU2_SH    = 2 * TAU_FRAC + 1 - TAU2_FRAC;
  localparam int TAU2_SH_HI = TAU2_SH - SPLIT;

  localparam logic signed [SQ_LO_W-1:0] ROUND_LO = SQ_LO_W'(2 ** (TAU2_SH - 1));
  // verilog_format: on

  // ==========================================================================
  // Host load sequencing
  // ==========================================================================
  logic          load_start;
  logic [LM+1:1] load_step_q;
  logic [LM+1:0] load_step;

  assign load_start           = sched_store_decide && reg_store_load_pending;
  assign store_reg_load_taken = load_start;
  assign load_step            = {load_step_q, load_start};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_step_q <= '0;
    end else begin
      load_step_q <= load_step[LM:0];
    end
  end

  // staged values taken at the decision clock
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
  // Skew sum, one tree level per clock
  // ==========================================================================
  // Node i adds nodes 2i and 2i+1, and nodes M to 2M-1 are the staged skews.
  logic [M-1:1][SUM_W-1:0] sum_node_q;

  for (genvar i = 1; i < M; i++) begin : g_sum_node
    localparam int LEVEL = LM + 1 - $clog2(i + 1);

    logic signed [SUM_W-1:0] left_operand;
    logic signed [SUM_W-1:0] right_operand;

    if (2 * i >= M) begin : g_leaf
      assign left_operand  = SUM_W'($signed(reg_store_stage_skew[2*i-M]));
      assign right_operand = SUM_W'($signed(reg_store_stage_skew[2*i+1-M]));
    end else begin : g_inner
      assign left_operand  = $signed(sum_node_q[2*i]);
      assign right_operand = $signed(sum_node_q[2*i+1]);
    end

    always_ff @(posedge clk_i) begin
      if (load_step[LEVEL-1]) begin
        sum_node_q[i] <= left_operand + right_operand;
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

  // quotient and remainder of the sum by M
  assign skew_quotient  = TAU_W'($signed(sum_node_q[1]) >>> LM);
  assign skew_remainder = sum_node_q[1][LM-1:0];
  assign remainder_mask = ~({M{1'b1}} << skew_remainder);

  for (genvar m = 0; m < M; m++) begin : g_project
    logic signed [PROJ_W-1:0] staged;
    logic signed [PROJ_W-1:0] projected;

    // staged - quotient - (m < remainder) as one adder with carry in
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
  // Load outcome
  // ==========================================================================
  logic load_commit;
  logic load_refuse;
  logic load_done_q;
  logic load_refused_q;

  assign load_commit = load_step[LM+1] && !(|proj_out_of_range_q);
  assign load_refuse = load_step[LM+1] && (|proj_out_of_range_q);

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
  // Store and snapshot
  // ==========================================================================
  logic                     store_write_en;
  logic [M-1:0][ TAU_W-1:0] store_tau_next;
  logic [M-1:0][ OFS_W-1:0] store_ofs_next;
  logic [M-1:0][GAIN_W-1:0] store_gain_next;
  logic                     snap_write_en;

  logic [M-1:0][ TAU_W-1:0] store_tau_q;
  logic [M-1:0][ OFS_W-1:0] store_ofs_q;
  logic [M-1:0][GAIN_W-1:0] store_gain_q;
  logic [M-1:0][ TAU_W-1:0] snap_tau_q;
  logic [M-1:0][ OFS_W-1:0] snap_ofs_q;
  logic [M-1:0][GAIN_W-1:0] snap_gain_q;

  // write sources
  assign store_write_en  = load_commit;
  assign snap_write_en   = load_commit;
  assign store_ofs_next  = load_ofs_q;
  assign store_gain_next = load_gain_q;

  for (genvar m = 0; m < M; m++) begin : g_store_tau_next
    assign store_tau_next[m] = proj_skew_q[m][TAU_W-1:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_tau_q  <= '0;
      store_ofs_q  <= '0;
      store_gain_q <= '0;
    end else if (store_write_en) begin
      store_tau_q  <= store_tau_next;
      store_ofs_q  <= store_ofs_next;
      store_gain_q <= store_gain_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_tau_q  <= '0;
      snap_ofs_q  <= '0;
      snap_gain_q <= '0;
    end else if (snap_write_en) begin
      snap_tau_q  <= store_tau_next;
      snap_ofs_q  <= store_ofs_next;
      snap_gain_q <= store_gain_next;
    end
  end

  for (genvar m = 0; m < M; m++) begin : g_snap
    assign store_reg_snap[m] = '{
            tau: snap_tau_q[m],
            tau1: '0,
            tau2: '0,
            ofs: snap_ofs_q[m],
            gain: snap_gain_q[m]
        };
  end

  // ==========================================================================
  // Shadow bank write pass, one entry per clock
  // ==========================================================================
  // The entry select is one-hot so that each select bit drives one entry's read gates.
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
  logic                      read_valid_q;
  logic        [INDEX_W-1:0] read_index_q;
  logic signed [  TAU_W-1:0] read_tau_q;
  logic        [  OFS_W-1:0] read_ofs_q;
  logic        [ GAIN_W-1:0] read_gain_q;
  logic        [  TAU_W-1:0] read_tau;
  logic        [  OFS_W-1:0] read_ofs;
  logic        [ GAIN_W-1:0] read_gain;

  always_comb begin
    read_tau  = '0;
    read_ofs  = '0;
    read_gain = '0;
    for (int m = 0; m < M; m++) begin
      read_tau |= store_tau_q[m] & {TAU_W{pass_select_q[m]}};
      read_ofs |= store_ofs_q[m] & {OFS_W{pass_select_q[m]}};
      read_gain |= store_gain_q[m] & {GAIN_W{pass_select_q[m]}};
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

  // partial squares and tau1
  logic                      square_valid_q;
  logic        [INDEX_W-1:0] square_index_q;
  logic        [  TAU_W-1:0] square_tau_q;
  logic        [ TAU1_W-1:0] square_tau1_q;
  logic        [  OFS_W-1:0] square_ofs_q;
  logic        [ GAIN_W-1:0] square_gain_q;
  logic signed [SQ_HI_W-1:0] square_hi_q;
  logic signed [SQ_LO_W-1:0] square_lo_q;
  logic signed [    TAU_W:0] tau1_sum;

  assign tau1_sum = (TAU_W + 1)'(read_tau_q) + (TAU_W + 1)'(2 ** (TAU1_SH - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      square_valid_q <= 1'b0;
    end else begin
      square_valid_q <= read_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_valid_q) begin
      square_index_q <= read_index_q;
      square_tau_q   <= read_tau_q;
      square_tau1_q  <= TAU1_W'(tau1_sum >>> TAU1_SH);
      square_ofs_q   <= read_ofs_q;
      square_gain_q  <= read_gain_q;
      square_hi_q    <= read_tau_q * $signed(read_tau_q[TAU_W-1:SPLIT]);
      square_lo_q    <= read_tau_q * $signed({1'b0, read_tau_q[SPLIT-1:0]}) + ROUND_LO;
    end
  end

  // tau2 = round(tau * tau, TAU2_SH), the rounding constant riding in the
  // lower partial square so that the sum below has two operands
  logic signed [SQ_SUM_W-1:0] square_sum;
  logic                       bank_we_q;
  logic        [ INDEX_W-1:0] bank_index_q;
  skw_coef_t                  bank_entry_q;

  assign square_sum = SQ_SUM_W'(square_hi_q) + SQ_SUM_W'(square_lo_q >>> SPLIT);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_we_q <= 1'b0;
    end else begin
      bank_we_q <= square_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (square_valid_q) begin
      bank_index_q      <= square_index_q;
      bank_entry_q.tau  <= square_tau_q;
      bank_entry_q.tau1 <= square_tau1_q;
      bank_entry_q.tau2 <= TAU2_W'(square_sum >>> TAU2_SH_HI);
      bank_entry_q.ofs  <= square_ofs_q;
      bank_entry_q.gain <= square_gain_q;
    end
  end

  assign store_bank_we    = bank_we_q;
  assign store_bank_sel   = !sched_reg_bank;
  assign store_bank_index = ROT_W'(bank_index_q);
  assign store_bank_entry = bank_entry_q;

  // ==========================================================================
  // Swap request
  // ==========================================================================
  logic swap_request_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      swap_request_q <= 1'b0;
    end else if (bank_we_q && (bank_index_q == INDEX_W'(M - 1))) begin
      swap_request_q <= 1'b1;
    end else if (sched_store_swap) begin
      swap_request_q <= 1'b0;
    end
  end

  assign store_sched_swap = swap_request_q;

endmodule
