// ============================================================================
// skw_datapath_checker.sv : latency, coefficient and stream rules of the main path
// ============================================================================
module skw_datapath_checker
  import skw_pkg::*;
#(
    parameter int M         = 16,
    parameter int N         = 12,
    parameter int LATENCY   = 1,
    parameter bit STREAM    = 1'b0,
    parameter int TAU_STAGE = 0,
    parameter int TAU_SET   = 0,
    parameter int TAU_SET_W = 1
) (
    input logic                              clk_i,
    // The reset clears the model pipeline and disables the properties
    // verilator lint_off SYNCASYNCNET
    input logic                              rst_ni,
    // verilator lint_on SYNCASYNCNET
    input skw_frame_t                        in_frame_i,
    input skw_frame_t                        out_frame_i,
    // The coefficient inputs are read only where the checker watches a
    // correction unit, and the stream inputs only where it watches the output
    // stage
    // verilator lint_off UNUSEDSIGNAL
    input skw_coef_t  [  1:0][        M-1:0] bank_i,
    input logic       [M-1:0][TAU_SET_W-1:0] tau_i,
    input logic       [M-1:0][        N-1:0] sample_i,
    input logic                              tvalid_i,
    input logic                              tready_i,
    input logic       [M-1:0][   LANE_W-1:0] tdata_i,
    input logic       [M-1:0]                tuser_i,
    input logic                              overflow_i
    // verilator lint_on UNUSEDSIGNAL
);

  // ==========================================================================
  // Constant latency and descriptor order
  // ==========================================================================
  // The model pipeline resets like the design, so the two agree from the first
  // clock after reset on.
  skw_frame_t [LATENCY:0] expected;

  assign expected[0] = in_frame_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected[LATENCY:1] <= '0;
    end else begin
      expected[LATENCY:1] <= expected[LATENCY-1:0];
    end
  end

  a_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_frame_i == expected[LATENCY]);

  // ==========================================================================
  // Coefficients at the product stage
  // ==========================================================================
  // The rotator loads, one clock ahead, the coefficients of every position's
  // tag from the bank of the frame that reaches the products next. The set
  // is tau1 (TAU_SET 0), tau1 and tau2 (1), or tau3, tau1 and tau2 (2).
  if (TAU_STAGE > 0) begin : g_tau
    skw_frame_t                        rotate_frame;
    logic       [M-1:0][TAU_SET_W-1:0] bank_set;

    assign rotate_frame = expected[TAU_STAGE-1];

    for (genvar p = 0; p < M; p++) begin : g_position
      skw_coef_t entry;

      assign entry = bank_i[rotate_frame.bank][(p+int'(rotate_frame.rot))%M];

      if (TAU_SET == 2) begin : g_three
        assign bank_set[p] = TAU_SET_W'({entry.tau3, entry.tau1, entry.tau2});
      end else if (TAU_SET == 1) begin : g_two
        assign bank_set[p] = TAU_SET_W'({entry.tau1, entry.tau2});
      end else begin : g_one
        assign bank_set[p] = TAU_SET_W'(entry.tau1);
      end

      a_tau :
      assert property (@(posedge clk_i) disable iff (!rst_ni) tau_i[p] == $past(bank_set[p]));
    end
  end

  // ==========================================================================
  // AXI4-Stream master
  // ==========================================================================
  if (STREAM) begin : g_stream
    logic beat_ready;

    assign beat_ready = out_frame_i.valid && out_frame_i.out_en;

    a_tvalid_in_reset :
    assert property (@(posedge clk_i) !rst_ni |-> !tvalid_i);

    a_hold :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      tvalid_i && !tready_i |=> tvalid_i && $stable(
        tdata_i
    ) && $stable(
        tuser_i
    ));

    a_load :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_ready && (!tvalid_i || tready_i) |=> tvalid_i && !overflow_i);

    for (genvar p = 0; p < M; p++) begin : g_lane
      a_lane :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        beat_ready && (!tvalid_i || tready_i) |=> tdata_i[p] == {$past(
          sample_i[p]
      ), (LANE_W - N)'(0)});
    end

    a_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !beat_ready && (!tvalid_i || tready_i) |=> !tvalid_i && !overflow_i);

    a_drop :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_ready && tvalid_i && !tready_i |=> overflow_i);

    a_overflow_cause :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(beat_ready && tvalid_i && !tready_i) |=> !overflow_i);

    for (genvar p = 0; p < M; p++) begin : g_low_bits
      a_lane :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        tvalid_i |-> tdata_i[p][LANE_W-N-1:0] == '0);
    end
  end

endmodule

// ============================================================================
// Binding into the main path
// ============================================================================
bind skw_og_cal skw_datapath_checker #(
    .M      (M),
    .N      (N),
    .LATENCY(OG_LATENCY),
    .STREAM (1'b0)
) u_datapath_checker (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_frame_i (cap_og_frame_q),
    .out_frame_i(og_coarse_frame_q),
    .bank_i     ('0),
    .tau_i      ('0),
    .sample_i   ('0),
    .tvalid_i   (1'b0),
    .tready_i   (1'b0),
    .tdata_i    ('0),
    .tuser_i    ('0),
    .overflow_i (1'b0)
);

bind skw_coarse_corr skw_datapath_checker #(
    .M        (M),
    .N        (N),
    .LATENCY  (COARSE_LATENCY),
    .STREAM   (1'b0),
    .TAU_STAGE(PRODUCT_IN),
    .TAU_SET  (int'(THIRD_ORDER)),
    .TAU_SET_W(TAU_SET_W)
) u_datapath_checker (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_frame_i (og_coarse_frame_q),
    .out_frame_i(coarse_fine_frame_q),
    .bank_i     (bank_dp_coef),
    .tau_i      (tau_q),
    .sample_i   ('0),
    .tvalid_i   (1'b0),
    .tready_i   (1'b0),
    .tdata_i    ('0),
    .tuser_i    ('0),
    .overflow_i (1'b0)
);

bind skw_fine_corr skw_datapath_checker #(
    .M        (M),
    .N        (N),
    .LATENCY  (FINE_LATENCY),
    .STREAM   (1'b0),
    .TAU_STAGE(STAGE_DERIV),
    .TAU_SET  (THIRD_ORDER ? 2 : 1),
    .TAU_SET_W(TAU_SET_W)
) u_datapath_checker (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_frame_i (coarse_fine_frame_q),
    .out_frame_i(fine_out_frame_q),
    .bank_i     (bank_dp_coef),
    .tau_i      (tau_q),
    .sample_i   ('0),
    .tvalid_i   (1'b0),
    .tready_i   (1'b0),
    .tdata_i    ('0),
    .tuser_i    ('0),
    .overflow_i (1'b0)
);

bind skw_output skw_datapath_checker #(
    .M      (M),
    .N      (N),
    .LATENCY(OUT_LATENCY - 1),
    .STREAM (1'b1)
) u_datapath_checker (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_frame_i (fine_out_frame_q),
    .out_frame_i(out_corr_frame_q),
    .bank_i     ('0),
    .tau_i      ('0),
    .sample_i   (out_corr_sample_q),
    .tvalid_i   (skw_axis_tvalid_o),
    .tready_i   (axis_skw_tready_i),
    .tdata_i    (skw_axis_tdata_o),
    .tuser_i    (skw_axis_tuser_o),
    .overflow_i (out_reg_overflow)
);
