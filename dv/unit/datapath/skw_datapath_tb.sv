// ============================================================================
// skw_datapath_tb.sv : random-frame test of the correction datapath
// ============================================================================
module skw_datapath_tb
  import skw_pkg::*;
  import skw_filter_pkg::*;
#(
    parameter int M           = 16,
    parameter int N           = 12,
    parameter bit THIRD_ORDER = (N == 14)
);

  function automatic int larger(input int a, input int b);
    return (a > b) ? a : b;
  endfunction

  // ==========================================================================
  // Test size and port formats
  // ==========================================================================
  // verilog_format: off
  localparam int FRAMES            = 1500;
  localparam int EPOCHS            = 3;
  localparam int IDLE_FRAMES       = 5;
  localparam int DRAIN_FRAMES      = 60;
  localparam int BANK_QUIET_FRAMES = 48;
  localparam int CAPTURE_BUDGET    = 4;
  localparam int LATENCY_LIMIT     = 40;
  localparam int WATCHDOG_CLOCKS   = EPOCHS * (FRAMES + IDLE_FRAMES + DRAIN_FRAMES + 64) + 1000;
  localparam int REPORT_LIMIT      = 12;
  localparam int BLOCK_FRAMES      = 32;
  // verilog_format: on

  // verilog_format: off
  localparam int Y_W     = y_width(N);
  localparam int YC_W    = N + 8;
  localparam int XF_W    = N + 10;
  localparam int YD_W    = N + 8;
  localparam int SAMPLES = FRAMES * M;
  // verilog_format: on

  // verilog_format: off
  localparam int L1 = h1_taps(M, N);
  localparam int L2 = h2_taps(M, N);
  localparam int H1 = (L1 - 1) / 2;
  localparam int H2 = (L2 - 1) / 2;
  localparam int HC = (HC_TAPS - 1) / 2;
  localparam int B1 = h1_frac(M, N);
  localparam int B2 = h2_frac(M, N);
  // verilog_format: on

  // third-order filters, read only where THIRD_ORDER is set
  // verilog_format: off
  localparam int L3 = THIRD_ORDER ? h3_taps(M, N) : 0;
  localparam int H3 = (L3 > 0) ? (L3 - 1) / 2 : 0;
  localparam int B3 = h3_frac(M, N);
  localparam int C2 = (HC2_TAPS - 1) / 2;
  localparam int GI = (GIN_TAPS - 1) / 2;
  localparam int GO = (GOUT_TAPS - 1) / 2;
  // verilog_format: on

  // samples on either side of an output that its stage reads
  // verilog_format: off
  localparam int COARSE_REACH = THIRD_ORDER ? larger(HC, larger(C2, GI + GO)) : HC;
  localparam int FINE_REACH   = larger(H1, larger(H2, H3));
  localparam int REACH_FRAMES = (COARSE_REACH + FINE_REACH + M - 1) / M;
  // verilog_format: on

  // ==========================================================================
  // Clock, reset and the chain under test
  // ==========================================================================
  logic clk = 1'b0;
  logic rst_ni = 1'b0;

  always #1 clk = ~clk;

  skw_frame_t                     cap_og_frame_q;
  logic       [M-1:0][     N-1:0] cap_og_word_q;
  skw_coef_t  [  1:0][     M-1:0] bank_dp_coef;
  skw_frame_t                     og_coarse_frame_q;
  logic       [M-1:0][   Y_W-1:0] og_coarse_y_q;
  skw_frame_t                     coarse_fine_frame_q;
  logic       [M-1:0][   Y_W-1:0] coarse_fine_y_q;
  logic       [M-1:0][  YC_W-1:0] coarse_fine_yc_q;
  skw_frame_t                     fine_out_frame_q;
  logic       [M-1:0][  XF_W-1:0] fine_out_xf_q;
  logic       [M-1:0][  YD_W-1:0] fine_corr_yd_q;
  logic                           axis_skw_tready_i;
  logic       [M-1:0][LANE_W-1:0] skw_axis_tdata_o;
  logic       [M-1:0]             skw_axis_tuser_o;
  logic                           skw_axis_tvalid_o;
  logic                           out_reg_overflow;
  skw_frame_t                     out_corr_frame_q;
  logic       [M-1:0][     N-1:0] out_corr_sample_q;

  skw_og_cal #(
      .M(M),
      .N(N)
  ) u_og (
      .clk_i                 (clk),
      .rst_ni                (rst_ni),
      .cap_og_frame_q        (cap_og_frame_q),
      .cap_og_word_q         (cap_og_word_q),
      .bank_dp_coef          (bank_dp_coef),
      .og_coarse_frame_q     (og_coarse_frame_q),
      .og_coarse_y_q         (og_coarse_y_q),
      // the loop outputs are not part of this testbench
      .sched_loop_window_q   ('0),
      .sup_og_gear           ('0),
      .sup_og_compared       (1'b0),
      .og_sup_done_q         (),
      .og_sup_power_exp_q    (),
      .og_sup_norm_ofs_q     (),
      .og_sup_norm_gain_q    (),
      .og_sup_ofs_dir_pos_q  (),
      .og_sup_gain_dir_pos_q (),
      .og_store_ofs_update_q (),
      .og_store_gain_update_q()
  );

  skw_coarse_corr #(
      .M          (M),
      .N          (N),
      .THIRD_ORDER(THIRD_ORDER)
  ) u_coarse (
      .clk_i              (clk),
      .rst_ni             (rst_ni),
      .og_coarse_frame_q  (og_coarse_frame_q),
      .og_coarse_y_q      (og_coarse_y_q),
      .bank_dp_coef       (bank_dp_coef),
      .coarse_fine_frame_q(coarse_fine_frame_q),
      .coarse_fine_y_q    (coarse_fine_y_q),
      .coarse_fine_yc_q   (coarse_fine_yc_q)
  );

  skw_fine_corr #(
      .M          (M),
      .N          (N),
      .THIRD_ORDER(THIRD_ORDER)
  ) u_fine (
      .clk_i              (clk),
      .rst_ni             (rst_ni),
      .coarse_fine_frame_q(coarse_fine_frame_q),
      .coarse_fine_y_q    (coarse_fine_y_q),
      .coarse_fine_yc_q   (coarse_fine_yc_q),
      .bank_dp_coef       (bank_dp_coef),
      .fine_out_frame_q   (fine_out_frame_q),
      .fine_out_xf_q      (fine_out_xf_q),
      .fine_corr_yd_q     (fine_corr_yd_q)
  );

  skw_output #(
      .M(M),
      .N(N)
  ) u_output (
      .clk_i            (clk),
      .rst_ni           (rst_ni),
      .fine_out_frame_q (fine_out_frame_q),
      .fine_out_xf_q    (fine_out_xf_q),
      .axis_skw_tready_i(axis_skw_tready_i),
      .skw_axis_tdata_o (skw_axis_tdata_o),
      .skw_axis_tuser_o (skw_axis_tuser_o),
      .skw_axis_tvalid_o(skw_axis_tvalid_o),
      .out_reg_overflow (out_reg_overflow),
      .out_corr_frame_q (out_corr_frame_q),
      .out_corr_sample_q(out_corr_sample_q)
  );

  // ==========================================================================
  // Results
  // ==========================================================================
  int passed = 0;
  int failed = 0;
  int reloads = 0;
  int overranges = 0;
  int in_range = 0;

  function automatic void check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= REPORT_LIMIT) $display("FAIL %0t %s", $time, what);
    end
  endfunction

  // ==========================================================================
  // Reference arithmetic
  // ==========================================================================
  function automatic longint round_shift(input longint value, input int shift);
    if (shift == 0) return value;
    return (value + (longint'(1) <<< (shift - 1))) >>> shift;
  endfunction

  function automatic longint saturate(input longint value, input int width);
    longint high;
    longint low;
    high = (longint'(1) <<< (width - 1)) - 1;
    low  = -(longint'(1) <<< (width - 1));
    return (value > high) ? high : (value < low) ? low : value;
  endfunction

  function automatic longint signed_field(input longint bits, input int width);
    return (bits <<< (64 - width)) >>> (64 - width);
  endfunction

  function automatic longint random_range(input longint low, input longint high);
    longint span;
    span = high - low + 1;
    return low + longint'({$urandom(), $urandom()} % 64'(span));
  endfunction

  // tau1, tau2 and tau3 of a store skew, as a bank write forms them
  function automatic skw_coef_t derive_taus(input skw_coef_t coef, input longint tau);
    longint tau1;
    longint tau2;
    tau1      = round_shift(tau, TAU_FRAC - TAU1_FRAC);
    tau2      = round_shift(tau * tau, 2 * TAU_FRAC - TAU2_FRAC + 1);
    coef.tau  = TAU_W'(tau);
    coef.tau1 = TAU1_W'(tau1);
    coef.tau2 = TAU2_W'(tau2);
    coef.tau3 = TAU3_W'(round_shift(tau1 * tau2 * TAU3_MUL, TAU3_SHIFT));
    return coef;
  endfunction

  // ==========================================================================
  // Stimulus of one run
  // ==========================================================================
  // Coefficient modes of a bank load. The raw and field-limit modes fill every
  // field directly, so they reach bank values that no store writes. The others
  // draw a store skew and form tau1, tau2 and tau3 from it.
  typedef enum int {
    COEF_RAW,
    COEF_FULL_RANGE,
    COEF_TYPICAL,
    COEF_NEAR_ZERO,
    COEF_STORE_LIMITS,
    COEF_FIELD_LIMITS,
    COEF_MIXED,
    COEF_MODES
  } coef_mode_e;

  typedef enum int {
    ROTATION_RANDOM,
    ROTATION_HELD,
    ROTATION_SKIPS,
    ROTATION_EVERY_FRAME,
    ROTATION_MODES
  } rotation_mode_e;

  skw_frame_t         stim_frame       [    FRAMES];
  logic       [N-1:0] stim_word        [    FRAMES] [M];
  skw_coef_t          stim_coef        [    FRAMES] [M];
  skw_coef_t          bank_load        [    FRAMES] [2] [M];
  bit                 bank_write       [    FRAMES] [2];
  coef_mode_e         bank_load_mode   [    FRAMES] [2];
  bit                 rotation_free    [    FRAMES];

  skw_coef_t          bank_state       [         2] [M];
  int                 next_coef_mode;

  // scenarios that reached the chain
  int                 loads_of_mode    [COEF_MODES];
  int                 rotation_changes;
  int                 skip_frames;
  int                 bank_swaps;

  function automatic skw_coef_t random_coef(input coef_mode_e mode);
    skw_coef_t coef;
    longint    tau;
    int        magnitude;
    coef.ofs  = OFS_W'(random_range(-640, 640));
    coef.gain = GAIN_W'(random_range(-1300, 1300));
    case (mode)
      COEF_RAW: begin
        coef.ofs  = OFS_W'($urandom());
        coef.gain = GAIN_W'($urandom());
        coef.tau  = TAU_W'($urandom());
        coef.tau1 = TAU1_W'($urandom());
        coef.tau2 = TAU2_W'($urandom());
        coef.tau3 = TAU3_W'($urandom());
        return coef;
      end
      COEF_FULL_RANGE: begin
        coef.ofs  = OFS_W'($urandom());
        coef.gain = GAIN_W'($urandom());
        tau       = random_range(-(longint'(1) <<< (TAU_W - 1)), (longint'(1) <<< (TAU_W - 1)) - 1);
      end
      COEF_TYPICAL: begin
        tau = random_range(-335544, 335544);
      end
      COEF_NEAR_ZERO: begin
        // up to 2^17, past the first nonzero tau2 and tau3
        magnitude = $urandom_range(17);
        tau = random_range(-(longint'(1) <<< magnitude), longint'(1) <<< magnitude);
      end
      COEF_STORE_LIMITS: begin
        case ($urandom_range(
            2
        ))
          0:       tau = -(longint'(1) <<< (TAU_W - 1));
          1:       tau = -(longint'(1) <<< (TAU_W - 1)) + 1;
          default: tau = (longint'(1) <<< (TAU_W - 1)) - 1;
        endcase
      end
      default: begin
        // field limits
        coef.ofs = $urandom_range(1) == 1 ? OFS_W'(-(1 << (OFS_W - 1))) :
            OFS_W'((1 << (OFS_W - 1)) - 1);
        coef.gain = $urandom_range(1) == 1 ? GAIN_W'(-(1 << (GAIN_W - 1))) :
            GAIN_W'((1 << (GAIN_W - 1)) - 1);
        coef.tau = TAU_W'($urandom());
        coef.tau1 = $urandom_range(1) == 1 ? TAU1_W'(-(1 << (TAU1_W - 1))) :
            TAU1_W'((1 << (TAU1_W - 1)) - 1);
        coef.tau2 = $urandom_range(1) == 1 ? '1 : '0;
        coef.tau3 = $urandom_range(1) == 1 ? TAU3_W'(-(1 << (TAU3_W - 1))) :
            TAU3_W'((1 << (TAU3_W - 1)) - 1);
        return coef;
      end
    endcase
    return derive_taus(coef, tau);
  endfunction

  // Modes are taken in turn, so every run loads each of them
  function automatic void load_bank(input int frame, input int bank);
    coef_mode_e mode;
    coef_mode_e entry_mode;
    mode = coef_mode_e'(next_coef_mode);
    next_coef_mode = (next_coef_mode + 1) % COEF_MODES;
    bank_write[frame][bank] = 1'b1;
    bank_load_mode[frame][bank] = mode;
    for (int m = 0; m < M; m++) begin
      entry_mode = mode;
      if (mode == COEF_MIXED)
        entry_mode = coef_mode_e'($urandom_range(COEF_FULL_RANGE, COEF_STORE_LIMITS));
      bank_state[bank][m] = random_coef(entry_mode);
      bank_load[frame][bank][m] = bank_state[bank][m];
    end
  endfunction

  function automatic logic [N-1:0] sample_value(input int mode, input int n, input real omega,
                                                input real phase, input real amplitude);
    longint full;
    full = (longint'(1) <<< (N - 1)) - 1;
    case (mode)
      0: return N'($urandom());
      1: return N'(saturate(longint'($rtoi(amplitude * $sin(omega * n + phase))), N));
      2: return $urandom_range(1) == 1 ? N'(full) : N'(-full - 1);
      3: return n[0] ? N'(full) : N'(-full - 1);
      default: return n[3] ? N'(full) : N'(-full - 1);
    endcase
  endfunction

  function automatic void make_stimulus();
    int                         sample_mode;
    real                        omega;
    real                        phase;
    real                        amplitude;
    rotation_mode_e             rotation_mode;
    logic           [ROT_W-1:0] rotation;
    bit                         skip;
    int                         bank_mode;
    int                         mode_left;
    int                         quiet_bank;
    int                         swap_spacing;
    int                         hold_left;
    bit                         bank;
    int                         enable_gap;

    for (int f = 0; f < FRAMES; f++) bank_write[f] = '{default: 1'b0};
    next_coef_mode = $urandom_range(COEF_MODES - 1);
    load_bank(0, 0);
    load_bank(0, 1);

    sample_mode = 0;
    omega = 0.0;
    phase = 0.0;
    amplitude = 0.0;
    rotation_mode = ROTATION_RANDOM;
    rotation = ROT_W'($urandom_range(M - 1));
    bank_mode = 0;
    mode_left = 0;
    quiet_bank = 0;
    swap_spacing = 1;
    hold_left = 0;
    bank = 1'b0;
    enable_gap = 0;

    for (int f = 0; f < FRAMES; f++) begin
      // samples and rotation, in blocks of frames
      if (f % BLOCK_FRAMES == 0) begin
        sample_mode = $urandom_range(5);
        omega = 3.14159265 * real'($urandom_range(1000)) / 1000.0;
        phase = 6.2831853 * real'($urandom_range(1000)) / 1000.0;
        amplitude = real'(1 << (N - 1)) * (0.5 + real'($urandom_range(600)) / 1000.0);
        rotation_mode = rotation_mode_e'($urandom_range(ROTATION_MODES - 1));
      end
      for (int p = 0; p < M; p++) begin
        stim_word[f][p] =
            sample_value(sample_mode > 4 ? 0 : sample_mode, f * M + p, omega, phase, amplitude);
      end

      // Outside the random mode a skip frame advances the rotation by one, as
      // the capture gives it. The random mode jumps to any rotation.
      case (rotation_mode)
        ROTATION_RANDOM: begin
          rotation = ROT_W'($urandom_range(M - 1));
          skip = 1'($urandom_range(1));
        end
        ROTATION_HELD:        skip = 1'b0;
        ROTATION_SKIPS:       skip = $urandom_range(5) == 0;
        ROTATION_EVERY_FRAME: skip = 1'b1;
        default:              skip = 1'b0;
      endcase
      if (rotation_mode != ROTATION_RANDOM && skip) rotation = ROT_W'((int'(rotation) + 1) % M);
      rotation_free[f] = rotation_mode == ROTATION_RANDOM;

      // Bank selection: swaps at random spacing up to the filter reach, or one
      // bank only while the other is reloaded
      if (mode_left == 0) begin
        bank_mode    = (bank_mode == 0) ? 1 : 0;
        mode_left    = (bank_mode == 0) ? $urandom_range(80, 200) : BANK_QUIET_FRAMES;
        quiet_bank   = $urandom_range(1);
        swap_spacing = $urandom_range(1, REACH_FRAMES + 1);
        hold_left    = 0;
      end
      mode_left--;
      if (hold_left == 0) begin
        bank      = 1'($urandom_range(1));
        hold_left = $urandom_range(1, swap_spacing);
      end
      hold_left--;

      stim_frame[f] = '0;
      stim_frame[f].valid = 1'b1;
      stim_frame[f].rot = rotation;
      stim_frame[f].bank = (bank_mode == 0) ? bank : 1'(~quiet_bank);
      stim_frame[f].measured = 1'($urandom_range(1));
      stim_frame[f].skip = skip;
      stim_frame[f].skip_next = 1'($urandom_range(1));
      stim_frame[f].bad = 1'($urandom_range(1));

      if (enable_gap > 0) enable_gap--;
      else if ($urandom_range(99) < 2) enable_gap = $urandom_range(1, 12);
      stim_frame[f].out_en = (f >= FIRST_OUTPUT_FRAME) && (enable_gap == 0);

      if (bank_mode == 1 && mode_left == 0 && f + 1 < FRAMES) load_bank(f + 1, quiet_bank);

      for (int p = 0; p < M; p++) begin
        stim_coef[f][p] = bank_state[stim_frame[f].bank][(p+int'(stim_frame[f].rot))%M];
      end
    end

    // the frame before a skip frame announces it
    for (int f = 0; f + 1 < FRAMES; f++) begin
      if (!rotation_free[f]) stim_frame[f].skip_next = stim_frame[f+1].skip;
    end
  endfunction

  // ==========================================================================
  // Reference values of one run
  // ==========================================================================
  longint ref_y        [SAMPLES];
  longint ref_p        [SAMPLES];
  longint ref_yc       [SAMPLES];
  longint ref_r        [SAMPLES];
  longint ref_yd       [SAMPLES];
  bit     ref_over     [SAMPLES];
  bit     yc_known     [SAMPLES];
  bit     out_known    [SAMPLES];
  bit     frame_known  [ FRAMES];

  // samples whose third-order terms are nonzero
  int     coarse_terms;
  int     fine_terms;

  function automatic void make_reference();
    longint    x;
    longint    d;
    longint    c;
    longint    c2;
    longint    c3;
    longint    gi;
    longint    d1;
    longint    d2;
    longint    d3;
    longint    term2;
    longint    term3;
    longint    xf;
    longint    rounded;
    longint    tau1;
    skw_coef_t coef;

    // offset and gain
    for (int n = 0; n < SAMPLES; n++) begin
      coef = stim_coef[n/M][n%M];
      x = signed_field(longint'(stim_word[n/M][n%M]), N);
      d = (x <<< OFS_FRAC) - signed_field(longint'(coef.ofs), OFS_W);
      ref_y[n] = round_shift(
          d * ((longint'(1) <<< GAIN_FRAC) + signed_field(
              longint'(coef.gain), GAIN_W
          )),
          OFS_FRAC + GAIN_FRAC - Y_FRAC
      );
    end

    // cross-term input, each sample with its own tau1
    for (int n = 0; n < SAMPLES; n++) begin
      ref_p[n] = 0;
      if (THIRD_ORDER && n - GI >= 0 && n + GI < SAMPLES) begin
        coef = stim_coef[n/M][n%M];
        gi   = 0;
        for (int k = 0; k < GIN_TAPS; k++) gi += longint'(gin_coef(k)) * ref_y[n+GI-k];
        ref_p[n] =
            round_shift(gi * signed_field(longint'(coef.tau1), TAU1_W), GIN_FRAC + TAU1_FRAC);
      end
    end

    // coarse correction
    for (int n = 0; n < SAMPLES; n++) begin
      yc_known[n] = (n - COARSE_REACH >= 0) && (n + COARSE_REACH < SAMPLES);
      ref_yc[n]   = 0;
      if (yc_known[n]) begin
        coef = stim_coef[n/M][n%M];
        tau1 = signed_field(longint'(coef.tau1), TAU1_W);
        c    = 0;
        for (int k = 0; k < HC_TAPS; k++) c += longint'(hc_coef(k)) * ref_y[n+HC-k];
        ref_yc[n] = ref_y[n] - round_shift(c * tau1, HC_FRAC + TAU1_FRAC);
        if (THIRD_ORDER) begin
          c2 = 0;
          for (int k = 0; k < HC2_TAPS; k++) c2 += longint'(hc2_coef(k)) * ref_y[n+C2-k];
          c3 = 0;
          for (int k = 0; k < GOUT_TAPS; k++) c3 += longint'(gout_coef(k)) * ref_p[n+GO-k];
          term2 = round_shift(c2 * longint'(coef.tau2), HC2_FRAC + TAU2_FRAC);
          term3 = round_shift(c3 * tau1, GOUT_FRAC + TAU1_FRAC);
          ref_yc[n] = ref_yc[n] - term2 + term3;
          if (term2 != 0 && term3 != 0) coarse_terms++;
        end
      end
    end

    // fine correction and output rounding
    for (int n = 0; n < SAMPLES; n++) begin
      out_known[n] = 1'b1;
      for (int j = n - FINE_REACH; j <= n + FINE_REACH; j++) begin
        if (j < 0 || j >= SAMPLES || !yc_known[j]) out_known[n] = 1'b0;
      end
      ref_r[n] = 0;
      ref_yd[n] = 0;
      ref_over[n] = 1'b0;
      if (out_known[n]) begin
        coef = stim_coef[n/M][n%M];
        d1   = 0;
        for (int k = 0; k < L1; k++) d1 += longint'(h1_coef(M, N, k)) * ref_yc[n+H1-k];
        d2 = 0;
        for (int k = 0; k < L2; k++) d2 += longint'(h2_coef(M, N, k)) * ref_yc[n+H2-k];
        xf = ref_y[n] - round_shift(d1 * signed_field(longint'(coef.tau1), TAU1_W), B1 + TAU1_FRAC)
            - round_shift(d2 * longint'(coef.tau2), B2 + TAU2_FRAC);
        if (THIRD_ORDER) begin
          d3 = 0;
          for (int k = 0; k < L3; k++) d3 += longint'(h3_coef(M, N, k)) * ref_yc[n+H3-k];
          term3 = round_shift(d3 * signed_field(longint'(coef.tau3), TAU3_W), B3 + TAU3_FRAC);
          xf = xf - term3;
          if (term3 != 0) fine_terms++;
        end
        rounded = round_shift(xf, Y_FRAC);
        ref_r[n] = saturate(rounded, N);
        ref_over[n] = ref_r[n] != rounded;
        ref_yd[n] = d1 >>> (B1 + Y_FRAC);
      end
    end

    for (int f = 0; f < FRAMES; f++) begin
      frame_known[f] = 1'b1;
      for (int p = 0; p < M; p++) frame_known[f] &= out_known[f*M+p];
    end
  endfunction

  // ==========================================================================
  // Frame positions along the chain
  // ==========================================================================
  int og_latency;
  int coarse_latency;
  int fine_latency;
  int out_latency;
  int clock_count;
  int frame_zero_clock;
  bit run_active;

  initial begin
    og_latency = u_og.OG_LATENCY;
    coarse_latency = u_coarse.COARSE_LATENCY;
    fine_latency = u_fine.FINE_LATENCY;
    out_latency = u_output.OUT_LATENCY;
  end

  // frame held by a point of the chain that lags the chain input by lag clocks
  function automatic int frame_at(input int lag);
    return clock_count - frame_zero_clock - lag;
  endfunction

  function automatic bit frame_checkable(input int frame);
    return run_active && frame >= 0 && frame < FRAMES && frame_known[frame];
  endfunction

  // ==========================================================================
  // Stream model
  // ==========================================================================
  bit model_tvalid;
  int model_frame;
  bit model_overflow;
  int dropped;
  int presented;

  always @(posedge clk or negedge rst_ni) begin
    int         incoming;
    skw_frame_t descriptor;
    bit         beat;
    if (!rst_ni) begin
      model_tvalid   <= 1'b0;
      model_overflow <= 1'b0;
    end else begin
      clock_count = clock_count + 1;
      incoming = frame_at(og_latency + coarse_latency + fine_latency + out_latency);
      descriptor = (run_active && incoming >= 0 && incoming < FRAMES) ? stim_frame[incoming] : '0;
      beat = descriptor.valid && descriptor.out_en;
      model_overflow <= beat && model_tvalid && !axis_skw_tready_i;
      if (beat && model_tvalid && !axis_skw_tready_i) dropped++;
      if (!model_tvalid || axis_skw_tready_i) begin
        model_tvalid <= beat;
        if (beat) begin
          model_frame <= incoming;
          presented++;
        end
      end
    end
  end

  // ==========================================================================
  // Comparison, half a clock after each edge
  // ==========================================================================
  always @(negedge clk) begin
    int frame;
    int n;
    if (!rst_ni) begin
      check(!skw_axis_tvalid_o, "TVALID high in reset");
    end else begin
      check(skw_axis_tvalid_o == model_tvalid, $sformatf(
            "TVALID %0b expected %0b", skw_axis_tvalid_o, model_tvalid));
      check(out_reg_overflow == model_overflow, $sformatf(
            "overflow %0b expected %0b", out_reg_overflow, model_overflow));
      if (model_tvalid && frame_checkable(model_frame)) begin
        bit beat_ok;
        beat_ok = 1'b1;
        for (int p = 0; p < M; p++) begin
          n = model_frame * M + p;
          beat_ok &= skw_axis_tdata_o[p] == {N'(ref_r[n]), (LANE_W - N)'(0)};
          beat_ok &= skw_axis_tuser_o[p] == ref_over[n];
          if (ref_over[n]) overranges++;
          else in_range++;
        end
        check(beat_ok, $sformatf("beat of frame %0d", model_frame));
      end

      // rounded samples, flags and descriptor before the stream register
      frame = frame_at(og_latency + coarse_latency + fine_latency + out_latency - 1);
      if (run_active && frame >= 0 && frame < FRAMES) begin
        check(out_corr_frame_q == stim_frame[frame], $sformatf("descriptor of frame %0d", frame));
      end
      if (frame_checkable(frame) && frame > 0) begin
        if (stim_frame[frame].rot != stim_frame[frame-1].rot) rotation_changes++;
        if (stim_frame[frame].bank != stim_frame[frame-1].bank) bank_swaps++;
        if (!rotation_free[frame] && stim_frame[frame].skip) skip_frames++;
      end
      if (frame_checkable(frame)) begin
        for (int p = 0; p < M; p++) begin
          n = frame * M + p;
          check(signed_field(longint'(out_corr_sample_q[p]), N) == ref_r[n], $sformatf(
                "r frame %0d position %0d: %0d expected %0d",
                frame,
                p,
                signed_field(
                    longint'(out_corr_sample_q[p]), N
                ),
                ref_r[n]
                ));
        end
      end

      // derivative for the estimator
      frame = frame_at(og_latency + coarse_latency + fine_latency);
      if (frame_checkable(frame)) begin
        for (int p = 0; p < M; p++) begin
          n = frame * M + p;
          check(signed_field(longint'(fine_corr_yd_q[p]), YD_W) == ref_yd[n], $sformatf(
                "yd frame %0d position %0d: %0d expected %0d",
                frame,
                p,
                signed_field(
                    longint'(fine_corr_yd_q[p]), YD_W
                ),
                ref_yd[n]
                ));
        end
      end

      // offset and gain output
      frame = frame_at(og_latency);
      if (run_active && frame >= 0 && frame < FRAMES) begin
        for (int p = 0; p < M; p++) begin
          n = frame * M + p;
          check(signed_field(longint'(og_coarse_y_q[p]), Y_W) == ref_y[n], $sformatf(
                "y frame %0d position %0d", frame, p));
        end
      end
    end
  end

  // ==========================================================================
  // TREADY pattern
  // ==========================================================================
  int ready_mode;

  always @(negedge clk) begin
    if (clock_count % 64 == 0) ready_mode = $urandom_range(4);
    case (ready_mode)
      0, 1:    axis_skw_tready_i <= 1'b1;
      2:       axis_skw_tready_i <= $urandom_range(99) < 90;
      3:       axis_skw_tready_i <= $urandom_range(1) == 1;
      default: axis_skw_tready_i <= (clock_count % 64) > 20;
    endcase
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  task automatic drive_idle();
    cap_og_frame_q <= '0;
    for (int p = 0; p < M; p++) begin
      cap_og_word_q[p] <= N'($urandom());
    end
  endtask

  task automatic drive_frame(input int f);
    cap_og_frame_q <= stim_frame[f];
    for (int p = 0; p < M; p++) begin
      cap_og_word_q[p] <= stim_word[f][p];
    end
    for (int b = 0; b < 2; b++) begin
      if (bank_write[f][b]) begin
        for (int m = 0; m < M; m++) bank_dp_coef[b][m] <= bank_load[f][b][m];
        loads_of_mode[bank_load_mode[f][b]]++;
        if (f > 0) reloads++;
      end
    end
  endtask

  initial begin
    int total;
    int frames_run;

    clock_count = 0;
    frame_zero_clock = 0;
    run_active = 1'b0;
    dropped = 0;
    presented = 0;
    rotation_changes = 0;
    skip_frames = 0;
    bank_swaps = 0;
    coarse_terms = 0;
    fine_terms = 0;
    loads_of_mode = '{default: 0};
    drive_idle();
    bank_dp_coef = '0;

    #0;
    total = og_latency + coarse_latency + fine_latency + out_latency;
    $display(
        "datapath M=%0d N=%0d THIRD_ORDER=%0d latency og %0d coarse %0d fine %0d output %0d total %0d",
        M, N, THIRD_ORDER, og_latency, coarse_latency, fine_latency, out_latency, total);
    check(total + CAPTURE_BUDGET <= LATENCY_LIMIT, "latency budget");
    if (THIRD_ORDER) check(L3 > 0, "package holds h3 for this pair");

    for (int epoch = 0; epoch < EPOCHS; epoch++) begin
      // reset, in the middle of traffic after the first run
      if (epoch == 0) repeat (3) @(posedge clk);
      #0.3 rst_ni = 1'b0;
      run_active = 1'b0;

      make_stimulus();
      make_reference();
      check(frame_known[FIRST_OUTPUT_FRAME], "first output frame lies past the filter reach");
      repeat (3) @(posedge clk);
      drive_idle();
      @(negedge clk);
      rst_ni = 1'b1;
      clock_count = 0;

      for (int k = 0; k < IDLE_FRAMES; k++) begin
        @(posedge clk);
        drive_idle();
      end

      frame_zero_clock = IDLE_FRAMES + 1;
      run_active = 1'b1;
      frames_run = (epoch == EPOCHS - 1) ? FRAMES : $urandom_range(FRAMES / 2, FRAMES - 1);
      for (int f = 0; f < frames_run; f++) begin
        @(posedge clk);
        drive_frame(f);
      end
      if (epoch == EPOCHS - 1) begin
        for (int k = 0; k < DRAIN_FRAMES; k++) begin
          @(posedge clk);
          drive_idle();
        end
      end
    end

    @(negedge clk);
    $display("datapath: %0d beats presented, %0d frames dropped", presented, dropped);
    $display("datapath: %0d lanes in range, %0d overrange, %0d bank reloads in traffic", in_range,
             overranges, reloads);
    check(presented > 0 && dropped > 0, "stream saw both beats and drops");
    check(in_range > 0 && overranges > 0 && reloads > 0,
          "lanes in range, overrange and bank reloads");
    $display("datapath: %0d rotation changes, %0d skip frames, %0d bank swaps in checked frames",
             rotation_changes, skip_frames, bank_swaps);
    check(rotation_changes > 0 && skip_frames > 0 && bank_swaps > 0,
          "rotation changes, skip frames and bank swaps");
    for (int mode = 0; mode < COEF_MODES; mode++) begin
      check(loads_of_mode[mode] > 0, $sformatf("coefficient mode %0d loaded", mode));
    end
    if (THIRD_ORDER) begin
      $display("datapath: %0d coarse and %0d fine samples with nonzero third-order terms",
               coarse_terms, fine_terms);
      check(coarse_terms > 0 && fine_terms > 0, "third-order terms nonzero");
    end
    $display("datapath: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "datapath test failed");
    $finish;
  end

  // ==========================================================================
  // Watchdog
  // ==========================================================================
  initial begin
    repeat (WATCHDOG_CLOCKS) @(posedge clk);
    $display("datapath: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "datapath watchdog expired");
  end

endmodule
