// ============================================================================
// skw_regs_tb.sv : register file, store and bank unit testbench
// ============================================================================
module skw_regs_tb
  import skw_pkg::*;
#(
    parameter int M           = 16,
    parameter int N           = 12,
    parameter bit THIRD_ORDER = (N == 14)
);
  import skw_tb_report_pkg::*;

  // verilog_format: off
  localparam int LM             = $clog2(M);
  localparam int MISS_W         = $clog2(M + 1);
  localparam int HALF_PERIOD    = 5;
  localparam int SAMPLE_DELAY   = 2;
  localparam int RESET_DELAY    = 1;
  localparam int WATCHDOG       = 200000;
  localparam int SWAP_DELAY     = DECIDE_LEAD - SWAP_LEAD;
  localparam int RANDOM_WRITES  = 600;
  localparam longint TAU_MIN    = -(longint'(1) << (TAU_W - 1));
  localparam longint TAU_MAX    = (longint'(1) << (TAU_W - 1)) - 1;
  localparam longint HALF_SUM   = longint'(M) << 14;
  localparam longint HALF_ENTRY = longint'(1) << 14;
  // verilog_format: on

  // ==========================================================================
  // Clock, reset and devices under test
  // ==========================================================================
  logic clk;
  logic rst_n;
  logic rst_sync_n;

  initial clk = 1'b0;
  always #(HALF_PERIOD) clk = !clk;

  logic                                         apb_psel;
  logic                                         apb_penable;
  logic                                         apb_pwrite;
  logic           [ ADDR_W-1:0]                 apb_paddr;
  logic           [       31:0]                 apb_pwdata;
  logic           [        3:0]                 apb_pstrb;
  logic           [       31:0]                 apb_prdata;
  logic                                         apb_pready;
  logic                                         apb_pslverr;
  logic                                         irq;

  skw_sched_cfg_t                               reg_sched_cfg;
  skw_loop_cfg_t                                reg_loop_cfg;
  logic                                         sched_locked;
  logic           [  ROT_W-1:0]                 sched_rot;
  logic                                         sched_bank;
  logic                                         sched_decide;
  logic                                         sched_swap;
  logic           [ MISS_W-1:0]                 cap_missing;
  logic                                         cap_et_err;
  logic                                         cap_rot_err;
  logic                                         cap_rot_fault;
  logic                                         cap_lock_timeout;
  logic                                         out_overflow;
  logic                                         sup_window_done;
  logic                                         sup_reject;
  logic                                         sup_hold;
  logic           [CAUSE_W-1:0]                 sup_cause;
  logic           [  EXP_W-1:0]                 sup_deriv_exp;
  logic                                         sup_deriv_pos;
  logic           [  RES_W-1:0]                 sup_residue;
  logic           [  EXP_W-1:0]                 sup_power_exp;
  logic           [ GEAR_W-1:0]                 sup_gear;
  logic                                         sup_snapshot;
  logic                                         store_saturate;
  logic                                         store_rollback;

  logic                                         load_pending;
  logic                                         load_taken;
  logic                                         load_done;
  logic                                         load_refused;
  logic           [      M-1:0][     TAU_W-1:0] stage_skew;
  logic           [      M-1:0][     OFS_W-1:0] stage_ofs;
  logic           [      M-1:0][    GAIN_W-1:0] stage_gain;
  skw_coef_t      [      M-1:0]                 snap;
  logic                                         swap_request;
  logic                                         bank_we;
  logic                                         bank_sel;
  logic           [  ROT_W-1:0]                 bank_index;
  skw_coef_t                                    bank_entry;
  skw_coef_t      [        1:0][         M-1:0] bank_coef;

  // Loop side of the store, idle here because this bench drives host loads only. The store's
  // candidate flags mean nothing without window results, and its decision pulses must stay low.
  logic           [      M-1:0][ TAU_UPD_W-1:0] solver_update;
  logic           [      M-1:0][ OFS_UPD_W-1:0] og_ofs_update;
  logic           [      M-1:0][GAIN_UPD_W-1:0] og_gain_update;
  skw_decision_t                                decision;
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [        2:0]                 store_candidate_saturate;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                         store_decision_saturate;
  logic                                         store_decision_rollback;

  assign solver_update  = '0;
  assign og_ofs_update  = '0;
  assign og_gain_update = '0;
  assign decision       = '0;

  skw_reset_sync u_reset_sync (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .rst_sync_no(rst_sync_n)
  );

  skw_regfile #(
      .M          (M),
      .N          (N),
      .THIRD_ORDER(THIRD_ORDER)
  ) u_regfile (
      .clk_i                 (clk),
      .rst_ni                (rst_sync_n),
      .apb_skw_psel_i        (apb_psel),
      .apb_skw_penable_i     (apb_penable),
      .apb_skw_pwrite_i      (apb_pwrite),
      .apb_skw_paddr_i       (apb_paddr),
      .apb_skw_pwdata_i      (apb_pwdata),
      .apb_skw_pstrb_i       (apb_pstrb),
      .skw_apb_prdata_o      (apb_prdata),
      .skw_apb_pready_o      (apb_pready),
      .skw_apb_pslverr_o     (apb_pslverr),
      .skw_irq_o             (irq),
      .reg_sched_cfg         (reg_sched_cfg),
      .reg_loop_cfg          (reg_loop_cfg),
      .sched_reg_locked      (sched_locked),
      .sched_reg_rot         (sched_rot),
      .sched_reg_bank        (sched_bank),
      .cap_reg_missing       (cap_missing),
      .cap_reg_et_err        (cap_et_err),
      .cap_reg_rot_err       (cap_rot_err),
      .cap_reg_rot_fault     (cap_rot_fault),
      .cap_reg_lock_timeout  (cap_lock_timeout),
      .out_reg_overflow      (out_overflow),
      .reg_store_load_pending(load_pending),
      .store_reg_load_taken  (load_taken),
      .reg_store_stage_skew  (stage_skew),
      .reg_store_stage_ofs   (stage_ofs),
      .reg_store_stage_gain  (stage_gain),
      .store_reg_load_done   (load_done),
      .store_reg_load_refused(load_refused),
      .store_reg_snap        (snap),
      .bank_reg_coef         (bank_coef),
      .sup_reg_window_done   (sup_window_done),
      .sup_reg_reject        (sup_reject),
      .sup_reg_hold          (sup_hold),
      .sup_reg_cause         (sup_cause),
      .sup_reg_deriv_exp     (sup_deriv_exp),
      .sup_reg_deriv_pos     (sup_deriv_pos),
      .sup_reg_residue       (sup_residue),
      .sup_reg_power_exp     (sup_power_exp),
      .sup_reg_gear          (sup_gear),
      .sup_reg_snapshot      (sup_snapshot),
      .store_reg_saturate    (store_saturate),
      .store_reg_rollback    (store_rollback)
  );

  skw_coef_store #(
      .M          (M),
      .THIRD_ORDER(THIRD_ORDER)
  ) u_store (
      .clk_i                 (clk),
      .rst_ni                (rst_sync_n),
      .sched_store_decide    (sched_decide),
      .sched_store_swap      (sched_swap),
      .sched_reg_bank        (sched_bank),
      .store_sched_swap      (swap_request),
      .reg_store_load_pending(load_pending),
      .reg_store_stage_skew  (stage_skew),
      .reg_store_stage_ofs   (stage_ofs),
      .reg_store_stage_gain  (stage_gain),
      .store_reg_load_taken  (load_taken),
      .store_reg_load_done   (load_done),
      .store_reg_load_refused(load_refused),
      .store_reg_snap        (snap),
      .solver_store_update_q (solver_update),
      .solver_sup_done_q     (1'b0),
      .og_store_ofs_update_q (og_ofs_update),
      .og_store_gain_update_q(og_gain_update),
      .og_sup_done_q         (1'b0),
      .store_sup_saturate    (store_candidate_saturate),
      .sup_store_decision_q  (decision),
      .store_reg_saturate    (store_decision_saturate),
      .store_reg_rollback    (store_decision_rollback),
      .store_bank_we         (bank_we),
      .store_bank_sel        (bank_sel),
      .store_bank_index      (bank_index),
      .store_bank_entry      (bank_entry)
  );

  skw_coef_banks #(
      .M(M)
  ) u_banks (
      .clk_i           (clk),
      .rst_ni          (rst_sync_n),
      .store_bank_we   (bank_we),
      .store_bank_sel  (bank_sel),
      .store_bank_index(bank_index),
      .store_bank_entry(bank_entry),
      .bank_dp_coef    (bank_coef)
  );

  // ==========================================================================
  // Scheduler stand-in: swap frame 32 clocks after each decision
  // ==========================================================================
  int unsigned edge_count;

  initial edge_count = 0;
  int unsigned since_decide;

  always @(posedge clk) begin
    edge_count <= edge_count + 1;
    clock_now  <= edge_count + 1;
    if (edge_count > WATCHDOG) begin
      $display("regs: watchdog expired after %0d clocks", edge_count);
      $fatal(1, "regs: watchdog");
    end
  end

  always @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      since_decide <= 0;
      sched_bank   <= 1'b0;
    end else begin
      if (sched_decide) begin
        since_decide <= 1;
      end else if ((since_decide != 0) && (since_decide < SWAP_DELAY)) begin
        since_decide <= since_decide + 1;
      end else begin
        since_decide <= 0;
      end
      if ((since_decide == SWAP_DELAY - 1) && swap_request) begin
        sched_bank <= !sched_bank;
      end
    end
  end

  assign sched_swap = (since_decide == SWAP_DELAY);

  // edge count in the last decision clock
  int unsigned decide_edge;

  // first clock, counted from the decision clock, in which the swap request is high
  int unsigned swap_ready_clock;
  logic        swap_request_seen;

  // the store carries out no decision here, so it never reports one
  int unsigned store_decision_pulses;

  always @(posedge clk) begin
    if (store_decision_saturate || store_decision_rollback) begin
      store_decision_pulses <= store_decision_pulses + 1;
    end
  end

  always @(posedge clk) begin
    swap_request_seen <= swap_request;
    if (swap_request && !swap_request_seen) swap_ready_clock <= edge_count - decide_edge;
  end

  // ==========================================================================
  // Result bookkeeping
  // ==========================================================================
  int unsigned pass_count = 0;
  int unsigned fail_count = 0;

  function automatic void check(input bit condition, input string text);
    if (condition) begin
      pass_count++;
    end else begin
      fail_count++;
      $display("FAIL [%0d] %s", edge_count, text);
    end
  endfunction

  function automatic void check_word(input string what, input logic [31:0] got,
                                     input logic [31:0] expected);
    check(got === expected, $sformatf("%s: read %08h, expected %08h", what, got, expected));
  endfunction

  // ==========================================================================
  // Outputs move only at the rising edge
  // ==========================================================================
  // Inputs change at the falling edge or just after it, so an output that moves
  // between that and the next rising edge follows an input through logic. A
  // reset asserted within the clock is the one allowed cause, and it holds the
  // synchronized reset low until a rising edge.
  logic        [34:0] output_word;
  logic        [34:0] output_after_edge;
  int unsigned        output_checks;

  assign output_word = {apb_prdata, apb_pready, apb_pslverr, irq};

  always @(posedge clk) begin
    #(SAMPLE_DELAY);
    output_after_edge <= output_word;
  end

  always @(negedge clk) begin
    #(HALF_PERIOD - 1);
    if (rst_sync_n) begin
      output_checks <= output_checks + 1;
      if (output_word !== output_after_edge) begin
        check(1'b0, $sformatf(
              "APB outputs moved between clock edges, %h after the edge, now %h",
              output_after_edge,
              output_word
              ));
      end
    end
  end

  // ==========================================================================
  // Stimulus primitives
  // ==========================================================================
  // Every stimulus change is made at a falling edge, and pulses last one clock.
  task automatic next_clock();
    @(negedge clk);
    sched_decide     = 1'b0;
    cap_missing      = '0;
    cap_et_err       = 1'b0;
    cap_rot_err      = 1'b0;
    cap_lock_timeout = 1'b0;
    out_overflow     = 1'b0;
    sup_window_done  = 1'b0;
    sup_reject       = 1'b0;
    sup_hold         = 1'b0;
    sup_snapshot     = 1'b0;
    store_saturate   = 1'b0;
    store_rollback   = 1'b0;
  endtask

  task automatic idle(input int clocks);
    repeat (clocks) begin
      next_clock();
      apb_psel    = 1'b0;
      apb_penable = 1'b0;
    end
  endtask

  // events driven in the access clock of the next transfer
  typedef struct {
    bit       decide;
    bit [7:0] missing;
    bit       et_err;
    bit       rot_err;
    bit       overflow;
    bit       window_done;
    bit       reject;
    bit       hold;
  } access_events_t;

  access_events_t access_events;
  int unsigned    last_access_edge;
  int unsigned    last_access_waits;

  task automatic drive_access_events();
    sched_decide    = access_events.decide;
    cap_missing     = MISS_W'(access_events.missing);
    cap_et_err      = access_events.et_err;
    cap_rot_err     = access_events.rot_err;
    out_overflow    = access_events.overflow;
    sup_window_done = access_events.window_done;
    sup_reject      = access_events.reject;
    sup_hold        = access_events.hold;
    access_events   = '{default: 0};
  endtask

  task automatic apb_transfer(input bit write, input logic [ADDR_W-1:0] address,
                              input logic [31:0] wdata, input logic [3:0] strobe,
                              output logic [31:0] rdata, output bit error);
    next_clock();
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = write;
    apb_paddr   = address;
    apb_pwdata  = wdata;
    apb_pstrb   = write ? strobe : 4'h0;
    next_clock();
    apb_penable = 1'b1;
    drive_access_events();
    last_access_waits = 0;
    #(SAMPLE_DELAY);
    while (apb_pready !== 1'b1) begin
      next_clock();
      #(SAMPLE_DELAY);
      last_access_waits++;
    end
    last_access_edge = edge_count;
    rdata = apb_prdata;
    error = apb_pslverr;
    check(last_access_waits == 0, $sformatf(
          "access to %03h completes without a wait state, took %0d", address, last_access_waits));
    if (write || error) begin
      check(rdata == '0, $sformatf(
            "PRDATA zero in the completing clock of %s %03h",
            write ? "a write to" : "a failed read of",
            address
            ));
    end
  endtask

  task automatic apb_write(input logic [ADDR_W-1:0] address, input logic [31:0] wdata,
                           input logic [3:0] strobe, output bit error);
    logic [31:0] unused_rdata;
    apb_transfer(1'b1, address, wdata, strobe, unused_rdata, error);
  endtask

  task automatic apb_read(input logic [ADDR_W-1:0] address, output logic [31:0] rdata,
                          output bit error);
    apb_transfer(1'b0, address, '0, 4'h0, rdata, error);
  endtask

  task automatic write_ok(input logic [ADDR_W-1:0] address, input logic [31:0] wdata);
    bit error;
    apb_write(address, wdata, 4'hF, error);
    check(!error, $sformatf("write %03h = %08h accepted", address, wdata));
  endtask

  task automatic expect_read(input logic [ADDR_W-1:0] address, input logic [31:0] expected,
                             input string what);
    logic [31:0] rdata;
    bit          error;
    apb_read(address, rdata, error);
    check(!error, $sformatf("%s: read of %03h without PSLVERR", what, address));
    check_word(what, rdata, expected);
  endtask

  task automatic read_value(input logic [ADDR_W-1:0] address, output logic [31:0] rdata);
    bit error;
    apb_read(address, rdata, error);
    check(!error, $sformatf("read of %03h without PSLVERR", address));
  endtask

  // ==========================================================================
  // Register map model
  // ==========================================================================
  // verilog_format: off
  localparam logic [31:0] CTRL_MASK   = 32'h0000_001F;
  localparam logic [31:0] WINDOW_MASK = 32'h0000_001F;
  localparam logic [31:0] INTV_MASK   = 32'hFFFF_001F;
  localparam logic [31:0] STEP_MASK   = 32'h0F0F_0F0F;
  localparam logic [31:0] REJECT_MASK = 32'h003F_3F3F;
  localparam logic [31:0] CLIP_MASK   = 32'h0001_FFFF;
  localparam logic [31:0] SUPV_MASK   = 32'hF70F_0F0F;
  localparam logic [31:0] AGREE_MASK  = 32'h0000_00FF;
  localparam logic [31:0] STATUS_MASK = 32'h0000_1FFF;
  // verilog_format: on

  localparam logic [ADDR_W-1:0] CONFIG_ADDRESSES[9] = '{
      12'h004,
      12'h00C,
      12'h010,
      12'h014,
      12'h018,
      12'h01C,
      12'h020,
      12'h024,
      12'h044
  };

  typedef enum int {
    KIND_UNMAPPED,
    KIND_RW,
    KIND_RO,
    KIND_WO,
    KIND_RW1C
  } register_kind_e;

  logic   [31:0] model_ctrl;
  logic   [31:0] model_window;
  logic   [31:0] model_intv;
  logic   [31:0] model_step;
  logic   [31:0] model_reject;
  logic   [31:0] model_clip;
  logic   [31:0] model_supv;
  logic   [31:0] model_agree;
  logic   [31:0] model_irq_en;
  longint        model_stage_skew[M_MAX];
  longint        model_stage_ofs [M_MAX];
  longint        model_stage_gain[M_MAX];

  function automatic register_kind_e kind_of(input logic [ADDR_W-1:0] address);
    /* verilator no_inline_task */
    int unsigned offset;
    int unsigned entry;
    offset = 32'(address);
    entry  = (offset % 64) / 4;
    if ((offset % 4) != 0) return KIND_UNMAPPED;
    case (offset)
      'h000: return KIND_RO;
      'h004, 'h00C, 'h010, 'h014, 'h018, 'h01C, 'h020, 'h024, 'h044: return KIND_RW;
      'h008: return KIND_WO;
      'h040: return KIND_RW1C;
      default: ;
    endcase
    if ((offset >= 'h048) && (offset <= 'h07C)) return KIND_RO;
    if ((offset >= 'h100) && (offset < 'h1C0)) return (entry < M) ? KIND_RW : KIND_UNMAPPED;
    if ((offset >= 'h200) && (offset < 'h3C0)) return (entry < M) ? KIND_RO : KIND_UNMAPPED;
    if (THIRD_ORDER && (offset >= 'h3C0) && (offset < 'h400)) begin
      return (entry < M) ? KIND_RO : KIND_UNMAPPED;
    end
    return KIND_UNMAPPED;
  endfunction

  function automatic logic [31:0] model_word(input logic [ADDR_W-1:0] address);
    logic [3:0] entry;
    entry = address[5:2];
    case (32'(address))
      'h004:   return model_ctrl;
      'h00C:   return model_window;
      'h010:   return model_intv;
      'h014:   return model_step;
      'h018:   return model_reject;
      'h01C:   return model_clip;
      'h020:   return model_supv;
      'h024:   return model_agree;
      'h044:   return model_irq_en;
      default: ;
    endcase
    if ((32'(address) >= 'h100) && (32'(address) < 'h140)) return 32'(model_stage_skew[entry]);
    if ((32'(address) >= 'h140) && (32'(address) < 'h180)) return 32'(model_stage_ofs[entry]);
    if ((32'(address) >= 'h180) && (32'(address) < 'h1C0)) return 32'(model_stage_gain[entry]);
    return '0;
  endfunction

  function automatic bit fits_signed(input logic [31:0] value, input int width);
    /* verilator no_inline_task */
    longint as_signed;
    as_signed = longint'($signed(value));
    return (as_signed >= -(longint'(1) << (width - 1))) &&
        (as_signed < (longint'(1) << (width - 1)));
  endfunction

  function automatic bit model_legal(input logic [ADDR_W-1:0] address, input logic [31:0] value);
    int log2_l;
    int log2_period;
    int phase;
    int skew_shift;
    log2_l      = int'(model_window[4:0]);
    log2_period = int'(model_intv[4:0]);
    case (32'(address))
      'h00C: begin
        return (int'(value[4:0]) >= 10) && (int'(value[4:0]) <= 16) &&
            (int'(value[4:0]) >= log2_period + LM);
      end
      'h010: begin
        phase = int'(value[31:16]);
        return (int'(value[4:0]) >= 2) && (int'(value[4:0]) <= log2_l - LM) &&
            (phase < (1 << int'(value[4:0])));
      end
      'h014: begin
        skew_shift = int'(value[3:0]);
        return (skew_shift >= 1) && (int'(value[11:8]) >= skew_shift) &&
            (int'(value[19:16]) >= 1) && (int'(value[27:24]) >= 1);
      end
      'h018:   return int'(value[21:16]) >= int'(value[13:8]);
      'h020: begin
        return (int'(value[11:8]) >= 1) && (int'(value[19:16]) >= 1) &&
            (int'(value[26:24]) >= 1) && (int'(value[31:28]) >= 1);
      end
      default: ;
    endcase
    if ((32'(address) >= 'h100) && (32'(address) < 'h140)) return fits_signed(value, TAU_W);
    if ((32'(address) >= 'h140) && (32'(address) < 'h1C0)) return fits_signed(value, 16);
    return 1'b1;
  endfunction

  function automatic void model_store(input logic [ADDR_W-1:0] address, input logic [31:0] value);
    logic [3:0] entry;
    entry = address[5:2];
    case (32'(address))
      'h004:   model_ctrl = value & CTRL_MASK;
      'h00C:   model_window = value & WINDOW_MASK;
      'h010:   model_intv = value & INTV_MASK;
      'h014:   model_step = value & STEP_MASK;
      'h018:   model_reject = value & REJECT_MASK;
      'h01C:   model_clip = value & CLIP_MASK;
      'h020:   model_supv = value & SUPV_MASK;
      'h024:   model_agree = value & AGREE_MASK;
      'h044:   model_irq_en = value & STATUS_MASK;
      default: ;
    endcase
    if ((32'(address) >= 'h100) && (32'(address) < 'h140)) begin
      model_stage_skew[entry] = longint'($signed(value));
    end
    if ((32'(address) >= 'h140) && (32'(address) < 'h180)) begin
      model_stage_ofs[entry] = longint'($signed(value));
    end
    if ((32'(address) >= 'h180) && (32'(address) < 'h1C0)) begin
      model_stage_gain[entry] = longint'($signed(value));
    end
  endfunction

  function automatic void model_reset();
    model_ctrl   = 32'h0000_000F;
    model_window = 32'd13;
    model_intv   = 32'(13 - LM);
    model_step   = 32'h0202_0C01;
    model_reject = (32'd63 << 16) | (32'd8 << 8) | 32'(2 * N - 14);
    model_clip   = 32'd64;
    model_supv   = 32'h1203_0402;
    model_agree  = 32'h0000_0021;
    model_irq_en = '0;
    for (int m = 0; m < M; m++) begin
      model_stage_skew[m] = 0;
      model_stage_ofs[m]  = 0;
      model_stage_gain[m] = 0;
    end
  endfunction

  function automatic logic [31:0] strobe_mask(input logic [3:0] strobe);
    /* verilator no_inline_task */
    return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
  endfunction

  // write checked against the model, with PSLVERR expected when illegal
  task automatic model_write(input logic [ADDR_W-1:0] address, input logic [31:0] wdata,
                             input logic [3:0] strobe, input string what);
    logic [31:0] merged;
    bit          legal;
    bit          error;
    merged = (wdata & strobe_mask(strobe)) | (model_word(address) & ~strobe_mask(strobe));
    legal = (kind_of(address) inside {KIND_RW, KIND_WO, KIND_RW1C}) && model_legal(address, merged);
    apb_write(address, wdata, strobe, error);
    check(error == !legal, $sformatf(
          "%s: write %03h = %08h strobe %h PSLVERR %0d, expected %0d",
          what,
          address,
          wdata,
          strobe,
          error,
          !legal
          ));
    if (legal) model_store(address, merged);
  endtask

  task automatic check_model_registers(input string what);
    logic [ADDR_W-1:0] address;
    foreach (CONFIG_ADDRESSES[i]) begin
      expect_read(CONFIG_ADDRESSES[i], model_word(CONFIG_ADDRESSES[i]), $sformatf(
                  "%s %03h", what, CONFIG_ADDRESSES[i]));
    end
    for (int m = 0; m < M; m++) begin
      for (int base = 'h100; base < 'h1C0; base += 'h40) begin
        address = ADDR_W'(base + 4 * m);
        expect_read(address, model_word(address), $sformatf("%s %03h", what, address));
      end
    end
  endtask

  // ==========================================================================
  // Coefficient arithmetic
  // ==========================================================================
  function automatic longint floor_divide(input longint numerator, input longint denominator);
    /* verilator no_inline_task */
    longint quotient;
    quotient = numerator / denominator;
    if (((numerator % denominator) != 0) && (numerator < 0)) quotient -= 1;
    return quotient;
  endfunction

  function automatic longint expected_tau1(input longint tau);
    /* verilator no_inline_task */
    return floor_divide(tau + 32, 64);
  endfunction

  function automatic longint expected_tau2(input longint tau);
    /* verilator no_inline_task */
    return floor_divide(tau * tau + (longint'(1) << 26), longint'(1) << 27);
  endfunction

  // zero where the build has no third-order term
  function automatic longint expected_tau3(input longint tau);
    /* verilator no_inline_task */
    longint product;
    if (!THIRD_ORDER) return 0;
    product = expected_tau1(tau) * expected_tau2(tau) * TAU3_MUL;
    return floor_divide(product + (longint'(1) << (TAU3_SHIFT - 1)), longint'(1) << TAU3_SHIFT);
  endfunction

  // Projection of the staged skews into model_projected, returning 0 for a refused load. A load
  // is also refused when the sum of the staged offsets or of the staged gains lies outside
  // -M * 2^14 to M * 2^14 - 1.
  longint model_projected[M];

  function automatic bit project();
    longint total;
    longint quotient;
    longint remainder;
    longint ofs_total;
    longint gain_total;
    bit     in_range;
    total      = 0;
    ofs_total  = 0;
    gain_total = 0;
    for (int m = 0; m < M; m++) begin
      total += model_stage_skew[m];
      ofs_total += model_stage_ofs[m];
      gain_total += model_stage_gain[m];
    end
    quotient = floor_divide(total, longint'(M));
    remainder = total - quotient * M;
    in_range  = (ofs_total >= -HALF_SUM) && (ofs_total < HALF_SUM) &&
        (gain_total >= -HALF_SUM) && (gain_total < HALF_SUM);
    for (int m = 0; m < M; m++) begin
      model_projected[m] = model_stage_skew[m] - quotient - ((longint'(m) < remainder) ? 1 : 0);
      if ((model_projected[m] < TAU_MIN) || (model_projected[m] > TAU_MAX)) in_range = 1'b0;
    end
    return in_range;
  endfunction

  longint expected_tau [M];
  longint expected_ofs [M];
  longint expected_gain[M];

  task automatic stage_entry(input int m, input logic [31:0] skew, input logic [31:0] ofs,
                             input logic [31:0] gain);
    model_write(ADDR_W'('h100 + 4 * m), skew, 4'hF, "stage skew");
    model_write(ADDR_W'('h140 + 4 * m), ofs, 4'hF, "stage offset");
    model_write(ADDR_W'('h180 + 4 * m), gain, 4'hF, "stage gain");
  endtask

  task automatic check_active_bank(input string what);
    for (int m = 0; m < M; m++) begin
      expect_read(ADDR_W'('h200 + 4 * m), 32'(expected_tau[m]), $sformatf(
                  "%s ACT_SKEW[%0d]", what, m));
      expect_read(ADDR_W'('h240 + 4 * m), 32'(expected_tau2(expected_tau[m])), $sformatf(
                  "%s ACT_SKEW2[%0d]", what, m));
      expect_read(ADDR_W'('h280 + 4 * m), 32'(expected_ofs[m]), $sformatf("%s ACT_OFS[%0d]", what, m
                  ));
      expect_read(ADDR_W'('h2C0 + 4 * m), 32'(expected_gain[m]), $sformatf(
                  "%s ACT_GAIN[%0d]", what, m));
      if (THIRD_ORDER) begin
        expect_read(REG_ACT_SKEW3 + ADDR_W'(4 * m), 32'(expected_tau3(expected_tau[m])), $sformatf(
                    "%s ACT_SKEW3[%0d]", what, m));
      end
    end
  endtask

  task automatic check_snapshot(input string what);
    longint        total;
    logic   [31:0] rdata;
    total = 0;
    for (int m = 0; m < M; m++) begin
      read_value(ADDR_W'('h300 + 4 * m), rdata);
      check_word($sformatf("%s SNAP_SKEW[%0d]", what, m), rdata, 32'(expected_tau[m]));
      total += longint'($signed(rdata));
      expect_read(ADDR_W'('h340 + 4 * m), 32'(expected_ofs[m]), $sformatf(
                  "%s SNAP_OFS[%0d]", what, m));
      expect_read(ADDR_W'('h380 + 4 * m), 32'(expected_gain[m]), $sformatf(
                  "%s SNAP_GAIN[%0d]", what, m));
    end
    check(total == 0, $sformatf("%s: snapshot skews sum to %0d", what, total));
  endtask

  task automatic check_bank_entries(input bit bank, input string what);
    for (int m = 0; m < M; m++) begin
      check(longint'($signed(bank_coef[bank][m].tau)) == expected_tau[m], $sformatf(
            "%s bank %0d entry %0d tau", what, bank, m));
      check(longint'($signed(bank_coef[bank][m].tau1)) == expected_tau1(expected_tau[m]), $sformatf(
            "%s bank %0d entry %0d tau1 %0d expected %0d",
            what,
            bank,
            m,
            longint'($signed(
                bank_coef[bank][m].tau1
            )),
            expected_tau1(
                expected_tau[m]
            )
            ));
      check(longint'(bank_coef[bank][m].tau2) == expected_tau2(expected_tau[m]), $sformatf(
            "%s bank %0d entry %0d tau2 %0d expected %0d",
            what,
            bank,
            m,
            longint'(bank_coef[bank][m].tau2),
            expected_tau2(
                expected_tau[m]
            )
            ));
      check(longint'($signed(bank_coef[bank][m].tau3)) == expected_tau3(expected_tau[m]), $sformatf(
            "%s bank %0d entry %0d tau3 %0d expected %0d",
            what,
            bank,
            m,
            longint'($signed(
                bank_coef[bank][m].tau3
            )),
            expected_tau3(
                expected_tau[m]
            )
            ));
      check(longint'($signed(bank_coef[bank][m].ofs)) == expected_ofs[m], $sformatf(
            "%s bank %0d entry %0d offset", what, bank, m));
      check(longint'($signed(bank_coef[bank][m].gain)) == expected_gain[m], $sformatf(
            "%s bank %0d entry %0d gain", what, bank, m));
    end
  endtask

  // decision pulse in the next clock, whose edge count is kept in decide_edge
  task automatic decide();
    next_clock();
    apb_psel     = 1'b0;
    apb_penable  = 1'b0;
    sched_decide = 1'b1;
    decide_edge  = edge_count;
  endtask

  // idle until the falling edge in clock (decision + offset)
  task automatic idle_until(input int offset);
    while (int'(edge_count - decide_edge) < offset) idle(1);
  endtask

  // status and interrupt follow a write within two clocks
  task automatic settle();
    idle(2);
  endtask

  task automatic clear_status();
    bit error;
    apb_write(REG_STATUS, 32'hFFFF_FFFF, 4'hF, error);
    check(!error, "STATUS clear accepted");
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  task automatic test_reset_values();
    logic [31:0] expected_state;
    expect_read(REG_ID, {16'h534B, 8'(M), 8'(N)}, "ID");
    check_model_registers("reset");
    check_loop_port("reset");
    expect_read(REG_CMD, '0, "CMD reads zero");
    expect_read(REG_STATUS, '0, "STATUS reset");
    expected_state = '0;
    expect_read(REG_STATE, expected_state, "STATE reset");
    for (int a = 'h04C; a <= 'h07C; a += 4) expect_read(ADDR_W'(a), '0, $sformatf("reset %03h", a));
    for (int a = 'h200; a < 'h400; a += 4) begin
      if (kind_of(ADDR_W'(a)) == KIND_RO) expect_read(ADDR_W'(a), '0, $sformatf("reset %03h", a));
    end
    check(irq == 1'b0, "interrupt low after reset");
  endtask

  task automatic test_map();
    logic           [31:0] rdata;
    bit                    error;
    register_kind_e        kind;
    for (int a = 0; a < (1 << ADDR_W); a += 4) begin
      kind = kind_of(ADDR_W'(a));
      apb_read(ADDR_W'(a), rdata, error);
      check(error == (kind == KIND_UNMAPPED), $sformatf("read %03h PSLVERR %0d", a, error));
      if (error) check_word($sformatf("failed read %03h", a), rdata, '0);
    end
    for (int a = 0; a < (1 << ADDR_W); a += 4) begin
      kind = kind_of(ADDR_W'(a));
      if ((kind == KIND_UNMAPPED) || (kind == KIND_RO)) begin
        apb_write(ADDR_W'(a), $urandom(), 4'(1 + $urandom_range(14)), error);
        check(error, $sformatf(
              "write to %s %03h answered with PSLVERR",
              (kind == KIND_RO) ? "read-only" : "unmapped",
              a
              ));
      end
    end
    for (int i = 0; i < 64; i++) begin
      logic [ADDR_W-1:0] address;
      address = ADDR_W'($urandom());
      if (address[1:0] == 2'b00) address[0] = 1'b1;
      apb_read(address, rdata, error);
      check(error && (rdata == '0), $sformatf("misaligned read %03h", address));
      apb_write(address, '0, 4'hF, error);
      check(error, $sformatf("misaligned write %03h", address));
    end
    check_model_registers("after map sweep");
    expect_read(REG_ID, {16'h534B, 8'(M), 8'(N)}, "ID after writes");
  endtask

  task automatic test_directed_writes();
    // legal writes at both ends of every range
    model_write(REG_STEP, 32'h0F0F_0F01, 4'hF, "step shifts high");
    model_write(REG_STEP, 32'h0000_0000, 4'hF, "every shift zero");
    model_write(REG_STEP, 32'h0202_0C00, 4'hF, "skew shift zero");
    model_write(REG_STEP, 32'h0101_0102, 4'hF, "skew shift max below skew shift");
    model_write(REG_STEP, 32'h0100_0101, 4'hF, "offset shift zero");
    model_write(REG_STEP, 32'h0001_0101, 4'hF, "gain shift zero");
    model_write(REG_STEP, 32'h0202_0C01, 4'hF, "step reset value");
    model_write(REG_WINDOW, 32'd9, 4'hF, "LOG2_L below range");
    model_write(REG_WINDOW, 32'd17, 4'hF, "LOG2_L above range");
    model_write(REG_WINDOW, 32'd16, 4'hF, "LOG2_L 16");
    model_write(REG_INTV, 32'(16 - LM), 4'hF, "LOG2_PERIOD at L/M");
    model_write(REG_WINDOW, 32'd15, 4'hF, "LOG2_L breaking M*PERIOD <= L");
    model_write(REG_INTV, 32'(17 - LM), 4'hF, "LOG2_PERIOD breaking M*PERIOD <= L");
    model_write(REG_INTV, (32'h3 << 16) | 32'd1, 4'hF, "PHASE above PERIOD");
    model_write(REG_INTV, (32'h1 << 16) | 32'd1, 4'hF, "LOG2_PERIOD 1 below range");
    model_write(REG_INTV, 32'h0000_0000, 4'hF, "LOG2_PERIOD 0 below range");
    model_write(REG_INTV, (32'h3 << 16) | 32'd2, 4'hF, "largest PHASE of LOG2_PERIOD 2");
    model_write(REG_INTV, (32'h4 << 16) | 32'd2, 4'hF, "PHASE 4 above LOG2_PERIOD 2");
    model_write(REG_INTV, 32'h0000_0001, 4'h1, "LOG2_PERIOD 1 by byte 0");
    model_write(REG_WINDOW, 32'd10, 4'hF, "LOG2_L 10");
    model_write(REG_INTV, 32'(11 - LM), 4'hF, "LOG2_PERIOD above 10 - LM");
    model_write(REG_INTV, 32'(10 - LM) | (32'((1 << (10 - LM)) - 1) << 16), 4'hF, "largest PHASE");
    model_write(REG_REJECT, 32'h0005_0600, 4'hF, "DEXP_MAX below DEXP_MIN");
    model_write(REG_REJECT, 32'h003F_3F3F, 4'hF, "REJECT all 63");
    model_write(REG_REJECT, 32'h0000_0000, 4'hF, "REJECT all 0");
    model_write(REG_SUPV, 32'h0000_0000, 4'hF, "SUPV zero runs");
    model_write(REG_SUPV, 32'hF70F_0F0F, 4'hF, "SUPV maximum");
    model_write(REG_SUPV, 32'h1100_0101, 4'hF, "SUPV minimum");
    model_write(REG_SUPV, 32'h1000_0101, 4'hF, "GROWTH_SHIFT zero");
    model_write(REG_CLIP_MAX, 32'hFFFF_FFFF, 4'hF, "CLIP_MAX reserved bits");
    model_write(REG_CTRL, 32'hFFFF_FFE0, 4'hF, "CTRL reserved bits only");
    model_write(REG_CMD, 32'hFFFF_FFFC, 4'hF, "CMD reserved bits only");
    model_write(REG_AGREE, 32'h0000_0000, 4'hF, "AGREE_SHIFT and HOLD_LIMIT 0");
    model_write(REG_AGREE, 32'h0000_000F, 4'hF, "AGREE_SHIFT 15");
    model_write(REG_AGREE, 32'h0000_00F0, 4'hF, "HOLD_LIMIT 15");
    model_write(REG_AGREE, 32'hFFFF_FF3C, 4'hF, "AGREE reserved bits");
    model_write(REG_AGREE, 32'h0000_0007, 4'hE, "AGREE without the byte 0 strobe");
    model_write(REG_AGREE, 32'h0000_0021, 4'h1, "AGREE reset value by byte 0");
    check(load_pending == 1'b0, "CMD reserved bits set no request");

    // byte strobes merge with the current value before the check
    model_write(REG_STEP, 32'h0202_0301, 4'hF, "SKEW_SHIFT_MAX 3");
    model_write(REG_STEP, 32'h0000_0005, 4'h1, "skew shift by byte 0 above SKEW_SHIFT_MAX");
    model_write(REG_STEP, 32'h0000_0F00, 4'h2, "SKEW_SHIFT_MAX by byte 1");
    model_write(REG_STEP, 32'h0000_0005, 4'h1, "skew shift by byte 0");
    model_write(REG_STEP, 32'h0000_0000, 4'h4, "offset shift zero by byte 2");
    model_write(REG_STEP, 32'h0A00_0000, 4'h8, "gain shift by byte 3");
    model_write(REG_STEP, 32'hFFFF_FFFF, 4'h0, "step without strobes");
    model_write(REG_INTV, 32'hFFFF_0000, 4'hC, "PHASE bytes only");
    check_model_registers("directed");
  endtask

  task automatic check_loop_port(input string what);
    skw_loop_cfg_t expected;
    expected = '{
        skew_en: model_ctrl[0],
        ofs_en: model_ctrl[1],
        gain_en: model_ctrl[2],
        freeze: model_ctrl[4],
        skew_shift: model_step[3:0],
        skew_shift_max: model_step[11:8],
        ofs_shift: model_step[19:16],
        gain_shift: model_step[27:24],
        pwr_min_exp: model_reject[5:0],
        dexp_min: model_reject[13:8],
        dexp_max: model_reject[21:16],
        clip_max: model_clip[16:0],
        ref_shift: model_supv[3:0],
        snap_run: model_supv[11:8],
        roll_run: model_supv[19:16],
        growth_shift: model_supv[26:24],
        gear_run: model_supv[31:28],
        agree_shift: model_agree[3:0],
        hold_limit: model_agree[7:4]
    };
    check(reg_loop_cfg == expected, $sformatf(
          "%s: loop configuration port %h, expected %h", what, reg_loop_cfg, expected));
  endtask

  task automatic test_random_writes();
    logic [ADDR_W-1:0] address;
    logic [      31:0] wdata;
    logic [       3:0] strobe;
    for (int i = 0; i < RANDOM_WRITES; i++) begin
      if ($urandom_range(3) == 0) begin
        address = ADDR_W'('h100 + 'h40 * $urandom_range(2) + 4 * $urandom_range(M - 1));
        case ($urandom_range(
            3
        ))
          0: wdata = 32'($signed(TAU_W'($urandom())));
          1: wdata = 32'($signed(16'($urandom())));
          2: wdata = $urandom();
          default: wdata = 32'($urandom_range(255)) << (8 * $urandom_range(3));
        endcase
      end else begin
        address = CONFIG_ADDRESSES[$urandom_range(8)];
        wdata   = 32'h0101_0101 * 32'($urandom_range(15)) | ($urandom() & 32'h1F1F_1F1F);
        if ($urandom_range(1) == 0) wdata = $urandom() & 32'h0F3F_3F1F;
        if (address == REG_INTV) wdata[31:16] = 16'($urandom_range(3)) << $urandom_range(15);
        if (address == REG_WINDOW) wdata[4:0] = 5'(8 + $urandom_range(10));
        if (address == REG_INTV) wdata[4:0] = 5'($urandom_range(16));
      end
      strobe = ($urandom_range(2) == 0) ? 4'($urandom()) : 4'hF;
      model_write(address, wdata, strobe, "random");
      if ((i % 100) == 99) check_model_registers($sformatf("random %0d", i));
    end
    check_model_registers("random end");
    check(reg_sched_cfg.log2_l == model_window[4:0], "LOG2_L at the scheduler port");
    check(reg_sched_cfg.log2_period == model_intv[4:0], "LOG2_PERIOD at the scheduler port");
    check(reg_sched_cfg.phase == model_intv[31:16], "PHASE at the scheduler port");
    check(reg_sched_cfg.intv_en == model_ctrl[3], "INTV_EN at the scheduler port");
    check_loop_port("random end");
  endtask

  task automatic test_staging_limits();
    model_write(ADDR_W'('h100), 32'(TAU_MAX), 4'hF, "largest staged skew");
    model_write(ADDR_W'('h100), 32'(TAU_MAX + 1), 4'hF, "staged skew above range");
    model_write(ADDR_W'('h104), 32'(TAU_MIN), 4'hF, "smallest staged skew");
    model_write(ADDR_W'('h104), 32'(TAU_MIN - 1), 4'hF, "staged skew below range");
    model_write(ADDR_W'('h104), 32'h0000_0000, 4'h4, "byte 2 breaks the sign extension");
    model_write(ADDR_W'('h104), 32'h0000_0012, 4'h1, "byte 0 of a negative skew");
    model_write(ADDR_W'('h140), 32'h0000_7FFF, 4'hF, "largest staged offset");
    model_write(ADDR_W'('h140), 32'h0000_8000, 4'hF, "staged offset above range");
    model_write(ADDR_W'('h180), 32'hFFFF_8000, 4'hF, "smallest staged gain");
    model_write(ADDR_W'('h180), 32'h0000_8000, 4'h3, "gain bytes 0 and 1 only");
    check_model_registers("staging limits");
  endtask

  task automatic test_status_and_interrupt();
    logic [31:0] rdata;
    bit          error;
    clear_status();
    write_ok(REG_IRQ_EN, 32'h0000_0000);
    model_irq_en = '0;

    // every event sets its own bit, sticky
    next_clock();
    cap_lock_timeout = 1'b1;
    cap_missing      = MISS_W'(1);
    cap_et_err       = 1'b1;
    cap_rot_err      = 1'b1;
    out_overflow     = 1'b1;
    sup_window_done  = 1'b1;
    sup_reject       = 1'b1;
    store_saturate   = 1'b1;
    store_rollback   = 1'b1;
    sup_snapshot     = 1'b1;
    sup_hold         = 1'b1;
    idle(3);
    expect_read(REG_STATUS, 32'h0000_1CFF, "every status event");
    check(irq == 1'b0, "no interrupt while disabled");

    // write-one-to-clear with strobes
    apb_write(REG_STATUS, 32'h0000_0401, 4'h2, error);
    check(!error, "STATUS clear by byte 1");
    expect_read(REG_STATUS, 32'h0000_18FF, "ROLLBACK cleared, LOCK_TIMEOUT kept");
    apb_write(REG_STATUS, 32'h0000_0003, 4'h0, error);
    expect_read(REG_STATUS, 32'h0000_18FF, "no strobes clear nothing");
    apb_write(REG_STATUS, 32'h0000_1000, 4'h1, error);
    expect_read(REG_STATUS, 32'h0000_18FF, "HOLD kept without the byte 1 strobe");
    apb_write(REG_STATUS, 32'h0000_1000, 4'h2, error);
    expect_read(REG_STATUS, 32'h0000_08FF, "HOLD cleared by byte 1");

    // event in the clock of the clear wins
    access_events.et_err = 1'b1;
    apb_write(REG_STATUS, 32'h0000_0004, 4'hF, error);
    idle(1);
    expect_read(REG_STATUS, 32'h0000_08FF, "ET_ERR event beats its clear");
    access_events.hold = 1'b1;
    apb_write(REG_STATUS, 32'h0000_1000, 4'hF, error);
    idle(1);
    expect_read(REG_STATUS, 32'h0000_18FF, "HOLD event beats its clear");
    apb_write(REG_STATUS, 32'h0000_1000, 4'hF, error);
    access_events.et_err = 1'b1;
    apb_write(REG_STATUS, 32'h0000_0002, 4'hF, error);
    idle(1);
    expect_read(REG_STATUS, 32'h0000_08FD, "other event does not hold a cleared bit");

    // interrupt is the OR of enabled status bits, within one clock
    write_ok(REG_IRQ_EN, 32'hFFFF_E000);
    expect_read(REG_IRQ_EN, 32'h0000_0000, "IRQ_EN reserved bits");
    settle();
    check(irq == 1'b0, "interrupt low with reserved enables");
    write_ok(REG_IRQ_EN, 32'h0000_0004);
    settle();
    check(irq == 1'b1, "interrupt on enabled ET_ERR");
    write_ok(REG_STATUS, 32'h0000_0004);
    settle();
    check(irq == 1'b0, "interrupt falls with its status bit");
    next_clock();
    cap_et_err = 1'b1;
    next_clock();
    #(SAMPLE_DELAY);
    check(irq == 1'b0, "interrupt not before the status bit");
    next_clock();
    #(SAMPLE_DELAY);
    check(irq == 1'b1, "interrupt one clock after the status bit");
    write_ok(REG_IRQ_EN, 32'h0000_0000);
    settle();
    check(irq == 1'b0, "interrupt falls with its enable");
    next_clock();
    sup_hold = 1'b1;
    write_ok(REG_IRQ_EN, 32'h0000_1000);
    settle();
    check(irq == 1'b1, "interrupt on enabled HOLD");
    write_ok(REG_STATUS, 32'h0000_1000);
    settle();
    check(irq == 1'b0, "interrupt falls with HOLD cleared");
    write_ok(REG_IRQ_EN, 32'h0000_1FFF);
    clear_status();
    settle();
    check(irq == 1'b0, "interrupt low with status clear");
    write_ok(REG_IRQ_EN, 32'h0000_0000);
    read_value(REG_STATUS, rdata);
    check_word("STATUS after clear", rdata, '0);
  endtask

  // counter values forced in for the saturation check
  logic [8:0][31:0] count_preset;

  task automatic test_counters();
    bit error;
    // clear everything first
    write_ok(REG_CMD, 32'h0000_0002);
    for (int a = 'h04C; a <= 'h06C; a += 4) expect_read(ADDR_W'(a), '0, "counter cleared");

    // one event of each kind, and M missing words in one clock
    next_clock();
    sup_window_done = 1'b1;
    cap_missing     = MISS_W'(M);
    cap_et_err      = 1'b1;
    cap_rot_err     = 1'b1;
    out_overflow    = 1'b1;
    sup_reject      = 1'b1;
    store_saturate  = 1'b1;
    store_rollback  = 1'b1;
    next_clock();
    cap_missing = MISS_W'(M - 1);
    cap_et_err  = 1'b1;
    idle(2);
    expect_read(REG_WINDOW_CNT, 32'd1, "WINDOW_CNT");
    expect_read(REG_MISSING_CNT, 32'(2 * M - 1), "MISSING_CNT adds the count");
    expect_read(REG_ET_ERR_CNT, 32'd2, "ET_ERR_CNT");
    expect_read(REG_ROT_ERR_CNT, 32'd1, "ROT_ERR_CNT");
    expect_read(REG_OVERFLOW_CNT, 32'd1, "OVERFLOW_CNT");
    expect_read(REG_REJECT_CNT, 32'd1, "REJECT_CNT");
    expect_read(REG_SAT_CNT, 32'd1, "SAT_CNT");
    expect_read(REG_ROLLBACK_CNT, 32'd1, "ROLLBACK_CNT");
    expect_read(REG_REFUSED_CNT, 32'd0, "REFUSED_CNT");

    // CLEAR with events in the same clock keeps those events
    access_events.missing  = 8'(M);
    access_events.overflow = 1'b1;
    apb_write(REG_CMD, 32'h0000_0002, 4'hF, error);
    check(!error, "CMD.CLEAR accepted");
    idle(1);
    expect_read(REG_MISSING_CNT, 32'(M), "MISSING_CNT holds the clearing clock's words");
    expect_read(REG_OVERFLOW_CNT, 32'd1, "OVERFLOW_CNT holds the clearing clock's event");
    expect_read(REG_ET_ERR_CNT, 32'd0, "ET_ERR_CNT cleared");
    expect_read(REG_WINDOW_CNT, 32'd0, "WINDOW_CNT cleared");

    // CLEAR by a byte strobe without byte 0 does nothing
    apb_write(REG_CMD, 32'h0000_0002, 4'hE, error);
    expect_read(REG_MISSING_CNT, 32'(M), "CLEAR without byte 0 strobe");

    // Saturation at 2^32 - 1 starts from counts placed just below it. The bound checker counts
    // the events at the ports, so its copy of the counters takes the same preset.
    next_clock();
    count_preset    = u_regfile.u_counters.count_q;
    count_preset[1] = 32'hFFFF_FFFF - 32'(M) - 32'd1;
    count_preset[4] = 32'hFFFF_FFFE;
    force u_regfile.u_counters.count_q = count_preset;
    force u_regfile.u_regfile_checker.count_model_q = count_preset;
    next_clock();
    release u_regfile.u_counters.count_q;
    release u_regfile.u_regfile_checker.count_model_q;
    cap_missing  = MISS_W'(M);
    out_overflow = 1'b1;
    next_clock();
    cap_missing  = MISS_W'(M);
    out_overflow = 1'b1;
    next_clock();
    out_overflow = 1'b1;
    idle(2);
    expect_read(REG_MISSING_CNT, 32'hFFFF_FFFF, "MISSING_CNT saturates");
    expect_read(REG_OVERFLOW_CNT, 32'hFFFF_FFFF, "OVERFLOW_CNT saturates");
    write_ok(REG_CMD, 32'h0000_0002);
    expect_read(REG_MISSING_CNT, 32'd0, "MISSING_CNT cleared after saturation");
    clear_status();
    expect_read(REG_STATUS, '0, "STATUS cleared after the counter test");
  endtask

  task automatic test_state_and_diagnostics();
    logic [31:0] expected;
    next_clock();
    sched_locked  = 1'b1;
    sched_rot     = ROT_W'(M - 1);
    cap_rot_fault = 1'b1;
    sup_gear      = 4'd5;
    idle(1);
    expected = 32'h0000_0001 | 32'h0000_0008 | (32'(M - 1) << 4) | (32'd5 << 8);
    expect_read(REG_STATE, expected, "STATE fields");
    next_clock();
    sched_locked  = 1'b0;
    sched_rot     = '0;
    cap_rot_fault = 1'b0;
    sup_gear      = '0;

    next_clock();
    sup_cause       = 9'h1AA;
    sup_deriv_exp   = 6'd33;
    sup_deriv_pos   = 1'b1;
    sup_residue     = 32'hDEAD_BEEF;
    sup_power_exp   = 6'd41;
    sup_window_done = 1'b1;
    next_clock();
    sup_cause     = 9'h055;
    sup_deriv_exp = 6'd1;
    sup_deriv_pos = 1'b0;
    sup_residue   = 32'h1234_5678;
    sup_power_exp = 6'd2;
    idle(2);
    expect_read(REG_DIAG_DERIV, 32'h0000_0121, "DIAG_DERIV of the last window");
    expect_read(REG_DIAG_RESIDUE, 32'hDEAD_BEEF, "DIAG_RESIDUE of the last window");
    expect_read(REG_DIAG_CAUSE, 32'h0000_01AA, "DIAG_CAUSE of the last window");
    expect_read(REG_DIAG_POWER, 32'd41, "DIAG_POWER of the last window");
    write_ok(REG_CMD, 32'h0000_0002);
    clear_status();
  endtask

  // full host load through one decision and its swap frame, with entry 0 of
  // swap_probe read on either side of the swap clock
  int unsigned              load_count = 0;
  logic        [ADDR_W-1:0] swap_probe = REG_ACT_SKEW;

  function automatic logic [31:0] probe_word();
    if (swap_probe == REG_ACT_SKEW3) return 32'(expected_tau3(expected_tau[0]));
    return 32'(expected_tau[0]);
  endfunction

  task automatic run_load(input string what, input bit refuse_expected);
    bit          accept;
    bit          old_bank;
    int          first_setup;
    logic [31:0] rdata;
    logic [31:0] old_act;
    bit          error;

    accept = project();
    check(accept == !refuse_expected, $sformatf("%s: model outcome %0d", what, accept));
    old_bank = sched_bank;
    write_ok(REG_CMD, 32'h0000_0001);
    expect_read(REG_STATE, (32'(old_bank) << 2) | 32'h2, $sformatf("%s: LOAD_PENDING", what));
    read_value(swap_probe, old_act);
    decide();
    next_clock();
    check(load_pending == 1'b0, $sformatf("%s: pending cleared at the decision", what));

    // status and counter within 8 clocks of the decision
    idle_until(8);
    read_value(REG_STATUS, rdata);
    check(rdata[ST_LOAD_DONE] == accept, $sformatf("%s: LOAD_DONE %0d", what, rdata[ST_LOAD_DONE]));
    check(rdata[ST_LOAD_REFUSED] == !accept, $sformatf(
          "%s: LOAD_REFUSED %0d", what, rdata[ST_LOAD_REFUSED]));
    if (accept) begin
      for (int m = 0; m < M; m++) begin
        expected_tau[m]  = model_projected[m];
        expected_ofs[m]  = model_stage_ofs[m];
        expected_gain[m] = model_stage_gain[m];
      end
    end

    // Two ACT reads back to back around the swap clock. The first is set up one or two clocks
    // before it and returns the old bank, the second is set up in it or one clock after it and
    // returns the new bank.
    first_setup = ((load_count % 2) == 0) ? SWAP_DELAY - 1 : SWAP_DELAY - 2;
    load_count++;
    idle_until(first_setup - 1);
    apb_read(swap_probe, rdata, error);
    check(!error, "first ACT readback accepted");
    check(int'(last_access_edge - decide_edge) == first_setup + 1, $sformatf(
          "%s: first readback set up in clock %0d", what, last_access_edge - decide_edge - 1));
    check_word($sformatf("%s: %03h read set up before the swap clock", what, swap_probe), rdata,
               old_act);
    apb_read(swap_probe, rdata, error);
    check(!error, "second ACT readback accepted");
    check(int'(last_access_edge - decide_edge) == first_setup + 3, $sformatf(
          "%s: second readback set up in clock %0d", what, last_access_edge - decide_edge - 1));
    check_word($sformatf("%s: %03h read set up from the swap clock on", what, swap_probe), rdata,
               probe_word());
    idle(2);
    check(sched_bank == (old_bank ^ accept), $sformatf("%s: bank bit after the swap frame", what));
    if (accept) begin
      check(swap_ready_clock < SWAP_DELAY, $sformatf(
            "%s: swap request from clock %0d", what, swap_ready_clock));
      if (load_count == 1) begin
        $display("regs: swap request raised in clock %0d after the decision clock",
                 swap_ready_clock);
      end
    end
    check_bank_entries(sched_bank, what);
    check_active_bank(what);
    check_snapshot(what);
    expect_read(REG_STATE, 32'(sched_bank) << 2, $sformatf("%s: STATE after the load", what));
    clear_status();
  endtask

  function automatic longint random_skew(input int magnitude_bits);
    return longint'($signed(TAU_W'($urandom()))) >>> (TAU_W - magnitude_bits);
  endfunction

  // Offsets and gains of field_bits bits. At 15 bits every entry lies in the inner half of its
  // field, so the sums always do.
  task automatic stage_random(input int magnitude_bits, input int field_bits = OFS_W - 1);
    for (int m = 0; m < M; m++) begin
      stage_entry(m, 32'($signed(TAU_W'($urandom()))) >>> (TAU_W - magnitude_bits), 32'($signed(
                  OFS_W'($urandom()))) >>> (OFS_W - field_bits), 32'($signed(GAIN_W'($urandom())
                  )) >>> (GAIN_W - field_bits));
    end
  endtask

  // Loads at the edges of the sum limit, whose skews are all in range. Entries at the field
  // limits with small sums are loaded, sums of M * 2^14 - 1 and -M * 2^14 are loaded, and one
  // unit beyond either refuses the load.
  task automatic test_edge_loads();
    logic   [31:0] refused_before;
    longint        ofs_edge;
    longint        gain_edge;
    for (int m = 0; m < M; m++) begin
      ofs_edge  = (m % 2 == 0) ? -32768 : 32767;
      gain_edge = (m % 2 == 0) ? 32767 : -32768;
      stage_entry(m, 32'(longint'(m) * 100 - 50), 32'(ofs_edge), 32'(gain_edge));
    end
    run_load("offsets and gains at the field limits with small sums", 1'b0);

    for (int m = 0; m < M; m++) begin
      stage_entry(m, 32'(longint'(m) * 10 - 30), 32'(HALF_ENTRY - ((m == 0) ? 1 : 0)),
                  32'(-HALF_ENTRY));
    end
    run_load("offset sum M * 2^14 - 1 and gain sum -M * 2^14", 1'b0);

    read_value(REG_REFUSED_CNT, refused_before);
    stage_entry(0, 32'd7, 32'(HALF_ENTRY), 32'(-HALF_ENTRY));
    run_load("offset sum one above the limit", 1'b1);
    expect_read(REG_REFUSED_CNT, refused_before + 1, "REFUSED_CNT after the offset refusal");

    stage_entry(0, 32'd7, 32'(HALF_ENTRY - 1), 32'(-HALF_ENTRY - 1));
    run_load("gain sum one below the limit", 1'b1);
    expect_read(REG_REFUSED_CNT, refused_before + 2, "REFUSED_CNT after the gain refusal");

    for (int m = 0; m < M; m++) stage_entry(m, 32'd0, 32'd32767, 32'(-32'sd32768));
    run_load("every offset and gain at a field limit", 1'b1);
    expect_read(REG_REFUSED_CNT, refused_before + 3, "REFUSED_CNT after the field-limit refusal");

    for (int m = 0; m < M; m++) begin
      stage_entry(m, 32'(longint'(m) - 1), 32'((m % 2 == 0) ? 32767 : -32768), 32'd5);
    end
    run_load("legal load after the offset and gain refusals", 1'b0);
  endtask

  task automatic test_host_loads();
    longint        tenth;
    bit            refuse;
    logic   [31:0] refused_before;
    clear_expected_coefficients();
    write_ok(REG_CMD, 32'h0000_0002);
    clear_status();

    // a small random load, then one near the range limit
    stage_random(18);
    run_load("first load", 1'b0);
    stage_random(TAU_W, OFS_W);
    refuse = !project();
    run_load("random full-range load", refuse);

    // refused load with +0.10 Ts on entry 0 and -0.10 Ts on the others
    tenth = longint'(0.10 * real'(longint'(1) << TAU_FRAC) + 0.5);
    if (M == 2) begin
      stage_entry(0, 32'(TAU_MIN), 32'd1, -32'sd1);
      stage_entry(1, 32'(TAU_MAX), -32'sd1, 32'd1);
    end else begin
      stage_entry(0, 32'(tenth), 32'd100, -32'sd100);
      for (int m = 1; m < M; m++) stage_entry(m, 32'(-tenth), -32'sd7, 32'd7);
    end
    read_value(REG_REFUSED_CNT, refused_before);
    run_load("refused load", 1'b1);
    expect_read(REG_REFUSED_CNT, refused_before + 1, "REFUSED_CNT after the refused load");

    // a legal load right after it
    stage_entry(0, 32'(tenth / 2), 32'd3, 32'd4);
    for (int m = 1; m < M; m++) stage_entry(m, 32'(-tenth / 4 + longint'(m)), -32'sd5, 32'd6);
    run_load("legal load after refusal", 1'b0);
  endtask

  // ACT_SKEW3 access rules on both sides of THIRD_ORDER
  task automatic test_skew3_map();
    logic [31:0] rdata;
    bit          error;
    for (int m = 0; m < M_MAX; m++) begin
      apb_read(REG_ACT_SKEW3 + ADDR_W'(4 * m), rdata, error);
      check(error == (!THIRD_ORDER || m >= M), $sformatf("read ACT_SKEW3[%0d] PSLVERR %0d", m, error
            ));
      if (error) check_word($sformatf("failed read of ACT_SKEW3[%0d]", m), rdata, '0);
      apb_write(REG_ACT_SKEW3 + ADDR_W'(4 * m), 32'h0001_2345, 4'hF, error);
      check(error, $sformatf("write to ACT_SKEW3[%0d] answered with PSLVERR", m));
    end
    for (int offset = 1; offset < 4; offset++) begin
      apb_read(REG_ACT_SKEW3 + ADDR_W'(offset), rdata, error);
      check(error && (rdata == '0), $sformatf(
            "misaligned read %03h", REG_ACT_SKEW3 + ADDR_W'(offset)));
      apb_write(REG_ACT_SKEW3 + ADDR_W'(offset), 32'hFFFF_FFFF, 4'hF, error);
      check(error, $sformatf("misaligned write %03h", REG_ACT_SKEW3 + ADDR_W'(offset)));
    end
    check_active_bank("after ACT_SKEW3 writes");
    check_model_registers("after ACT_SKEW3 writes");
  endtask

  // Loads whose tau3 reaches its limits, its first nonzero values and both
  // signs. Entry 0 changes at every load, so the reads around the swap clock
  // tell the banks apart.
  task automatic test_skew3_loads();
    longint tau;
    longint limit;
    limit = (longint'(1) << (TAU_W - 1)) - 1;
    if (THIRD_ORDER) swap_probe = REG_ACT_SKEW3;

    // -0.125 + 2^-24 and 0.125 - 2^-24 Ts, the rest in pairs of opposite sign
    stage_entry(0, 32'(-limit), 32'd0, 32'd0);
    stage_entry(1, 32'(limit), 32'd0, 32'd0);
    for (int m = 2; m + 1 < M; m += 2) begin
      tau = random_skew(TAU_W - 1);
      stage_entry(m, 32'(tau), 32'd0, 32'd0);
      stage_entry(m + 1, 32'(-tau), 32'd0, 32'd0);
    end
    run_load("tau3 at its limits", 1'b0);

    // skews about where tau3 first leaves zero
    stage_entry(0, 32'd47250, 32'd0, 32'd0);
    stage_entry(1, -32'sd47250, 32'd0, 32'd0);
    for (int m = 2; m + 1 < M; m += 2) begin
      tau = 40000 + longint'($urandom_range(20000));
      stage_entry(m, 32'(tau), 32'd0, 32'd0);
      stage_entry(m + 1, 32'(-tau), 32'd0, 32'd0);
    end
    run_load("tau3 near its first nonzero value", 1'b0);

    // small random skews, entry 0 close to zero
    stage_entry(0, 32'd0, 32'd0, 32'd0);
    for (int m = 1; m < M; m++) stage_entry(m, 32'(random_skew(17)), 32'd0, 32'd0);
    run_load("small random skews", 1'b0);
    swap_probe = REG_ACT_SKEW;
  endtask

  task automatic test_load_requests_meeting();
    logic [31:0] rdata;
    bit          error;
    bit          accept;
    bit          old_bank;

    // two LOAD writes before one decision give one load
    stage_random(16);
    write_ok(REG_CMD, 32'h0000_0001);
    run_load("load written twice", 1'b0);
    old_bank = sched_bank;
    decide();
    idle_until(SWAP_DELAY + 2);
    read_value(REG_STATUS, rdata);
    check(rdata[ST_LOAD_DONE] == 1'b0, "no second load from a repeated LOAD");
    check(sched_bank == old_bank, "no swap without a load");

    // LOAD in the decision clock waits for the next decision
    stage_random(16);
    access_events.decide = 1'b1;
    apb_write(REG_CMD, 32'h0000_0001, 4'hF, error);
    decide_edge = last_access_edge;
    next_clock();
    check(load_pending == 1'b1, "LOAD in the decision clock stays pending");
    idle_until(SWAP_DELAY + 2);
    read_value(REG_STATUS, rdata);
    check(rdata[ST_LOAD_DONE] == 1'b0, "LOAD in the decision clock not taken there");
    check(sched_bank == old_bank, "no swap for a LOAD in the decision clock");

    // the next decision takes it; a staging write in that clock is kept for later
    accept = project();
    old_bank = sched_bank;
    access_events.decide = 1'b1;
    apb_write(ADDR_W'('h100), 32'h0000_1234, 4'hF, error);
    check(!error, "staging write in the decision clock");
    decide_edge = last_access_edge;
    idle_until(SWAP_DELAY + 2);
    check(accept, "load model accepted");
    for (int m = 0; m < M; m++) begin
      expected_tau[m]  = model_projected[m];
      expected_ofs[m]  = model_stage_ofs[m];
      expected_gain[m] = model_stage_gain[m];
    end
    model_stage_skew[0] = 64'h1234;
    check(sched_bank != old_bank, "LOAD taken at the next decision");
    check_active_bank("pending load at the next decision");
    check_snapshot("pending load at the next decision");
    expect_read(ADDR_W'('h100), 32'h0000_1234, "staging write kept");

    // a LOAD written while the pending one is taken stays pending
    clear_status();
    stage_random(12);
    accept   = project();
    old_bank = sched_bank;
    write_ok(REG_CMD, 32'h0000_0001);
    access_events.decide = 1'b1;
    apb_write(REG_CMD, 32'h0000_0001, 4'hF, error);
    decide_edge = last_access_edge;
    next_clock();
    check(load_pending == 1'b1, "LOAD at the taking decision stays pending");
    idle_until(SWAP_DELAY + 2);
    for (int m = 0; m < M; m++) begin
      expected_tau[m]  = model_projected[m];
      expected_ofs[m]  = model_stage_ofs[m];
      expected_gain[m] = model_stage_gain[m];
    end
    check(sched_bank != old_bank, "pending load taken");
    check_active_bank("load taken while LOAD rewritten");
    old_bank = sched_bank;
    decide();
    idle_until(SWAP_DELAY + 2);
    check(sched_bank != old_bank, "rewritten LOAD taken at the following decision");
    check(load_pending == 1'b0, "no request left");
    check_active_bank("rewritten LOAD");
    clear_status();
  endtask

  task automatic clear_expected_coefficients();
    for (int m = 0; m < M; m++) begin
      expected_tau[m]  = 0;
      expected_ofs[m]  = 0;
      expected_gain[m] = 0;
    end
  endtask

  // Access held by a reset asserted in its setup or access clock. The block leaves reset at the
  // second edge with reset high, samples the response at the end of the first clock out of
  // reset and completes in the clock after.
  task automatic held_access(input bit write, input logic [ADDR_W-1:0] address,
                             input logic [31:0] wdata, input logic [3:0] strobe,
                             input bit reset_in_setup, output logic [31:0] rdata, output bit error);
    int unsigned release_edge;
    next_clock();
    if (reset_in_setup) rst_n = 1'b0;
    apb_psel    = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite  = write;
    apb_paddr   = address;
    apb_pwdata  = wdata;
    apb_pstrb   = write ? strobe : 4'h0;
    next_clock();
    apb_penable = 1'b1;
    #(RESET_DELAY);
    rst_n = 1'b0;
    #(SAMPLE_DELAY);
    check(apb_pready == 1'b0, "PREADY low as soon as reset is asserted");
    repeat (3) begin
      next_clock();
      #(SAMPLE_DELAY);
      check(apb_pready == 1'b0, "PREADY low in reset");
      check(apb_pslverr == 1'b0, "PSLVERR low in reset");
    end
    next_clock();
    rst_n        = 1'b1;
    release_edge = edge_count;
    #(SAMPLE_DELAY);
    check(apb_pready == 1'b0, "PREADY low before the first edge with reset high");
    next_clock();
    #(SAMPLE_DELAY);
    check(apb_pready == 1'b0, "PREADY low before the second edge with reset high");
    next_clock();
    #(SAMPLE_DELAY);
    check(apb_pready == 1'b0, "PREADY low in the first clock out of reset");
    check(apb_pslverr == 1'b0, "PSLVERR low in the first clock out of reset");
    next_clock();
    #(SAMPLE_DELAY);
    check(apb_pready == 1'b1, "PREADY high in the second clock out of reset");
    check(edge_count - release_edge == 3, "held access completes in the second clock out of reset");
    rdata = apb_prdata;
    error = apb_pslverr;
    model_reset();
    clear_expected_coefficients();
  endtask

  // reset pulse after which the next transfer is set up in the first clock out of reset
  task automatic reset_block();
    next_clock();
    rst_n       = 1'b0;
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
    next_clock();
    rst_n = 1'b1;
    idle(1);
    model_reset();
    clear_expected_coefficients();
  endtask

  task automatic test_reset_in_access();
    logic [31:0] rdata;
    bit          error;

    model_write(REG_WINDOW, 32'd14, 4'hF, "WINDOW before reset");
    model_write(REG_STEP, 32'h0F0F_0F01, 4'hF, "STEP before reset");
    model_write(ADDR_W'('h104), 32'h0000_0042, 4'hF, "staging before reset");

    // reset in the access clock of a write, completed after reset on the reset state
    held_access(1'b1, REG_STEP, 32'h0000_0003, 4'h1, 1'b0, rdata, error);
    check(!error, "held write completes without PSLVERR");
    check_word("PRDATA of a held write", rdata, '0);
    model_step = 32'h0202_0C03;
    apb_read(REG_STEP, rdata, error);
    check_word("STEP written through reset", rdata, model_step);
    check_model_registers("after reset in a write");
    check_active_bank("after reset");
    check_snapshot("after reset");
    expect_read(REG_STATUS, '0, "STATUS after reset");
    expect_read(REG_MISSING_CNT, '0, "counter after reset");
    check(sched_bank == 1'b0, "bank bit after reset");

    // reset in the access clock of a read returns the reset value
    model_write(REG_WINDOW, 32'd15, 4'hF, "WINDOW before the second reset");
    held_access(1'b0, REG_WINDOW, '0, 4'h0, 1'b0, rdata, error);
    check(!error, "held read without PSLVERR");
    check_word("WINDOW read held through reset", rdata, 32'd13);

    // a read whose setup phase falls in reset
    model_write(REG_WINDOW, 32'd15, 4'hF, "WINDOW before the third reset");
    held_access(1'b0, REG_WINDOW, '0, 4'h0, 1'b1, rdata, error);
    check(!error, "read set up in reset without PSLVERR");
    check_word("WINDOW read set up in reset", rdata, 32'd13);

    // ID and an unmapped address held from a setup in reset answer as out of reset
    held_access(1'b0, REG_ID, '0, 4'h0, 1'b1, rdata, error);
    check(!error, "ID read set up in reset without PSLVERR");
    check_word("ID read set up in reset", rdata, {ID_MAGIC, 8'(M), 8'(N)});
    held_access(1'b0, ADDR_W'('h030), '0, 4'h0, 1'b1, rdata, error);
    check(error, "unmapped read set up in reset answered with PSLVERR");
    check_word("PRDATA of an unmapped read set up in reset", rdata, '0);
    held_access(1'b1, REG_ID, 32'hFFFF_FFFF, 4'hF, 1'b0, rdata, error);
    check(error, "held write to ID answered with PSLVERR");
    check_word("PRDATA of a held write to ID", rdata, '0);

    // an illegal write held through reset is judged on the reset state
    model_write(REG_STEP, 32'h0F0F_0F01, 4'hF, "SKEW_SHIFT_MAX 15 before the fourth reset");
    held_access(1'b1, REG_STEP, 32'h0000_000D, 4'h1, 1'b0, rdata, error);
    check(error, "held write above SKEW_SHIFT_MAX of the reset state answered with PSLVERR");
    check_word("PRDATA of a refused held write", rdata, '0);
    check_model_registers("after a refused held write");

    // accesses whose setup phase is the first clock out of reset
    reset_block();
    apb_write(REG_WINDOW, 32'd9, 4'hF, error);
    check(error, "illegal write in the first clock after reset answered with PSLVERR");
    expect_read(REG_WINDOW, 32'd13, "WINDOW after the illegal write");

    model_write(REG_WINDOW, 32'd15, 4'hF, "WINDOW before a reset");
    reset_block();
    model_write(REG_WINDOW, 32'd14, 4'hF, "legal write in the first clock after reset");
    expect_read(REG_WINDOW, 32'd14, "WINDOW after the legal write");

    model_write(REG_AGREE, 32'd9, 4'hF, "AGREE before a reset");
    reset_block();
    expect_read(REG_AGREE, 32'h0000_0021, "AGREE read in the first clock after reset");

    reset_block();
    expect_read(REG_ID, {ID_MAGIC, 8'(M), 8'(N)}, "ID read in the first clock after reset");

    reset_block();
    apb_read(ADDR_W'('h0FC), rdata, error);
    check(error, "unmapped read in the first clock after reset answered with PSLVERR");
    check_word("PRDATA of an unmapped read in the first clock after reset", rdata, '0);
    check_model_registers("after the last reset");
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    rst_n                 = 1'b0;
    apb_psel              = 1'b0;
    apb_penable           = 1'b0;
    apb_pwrite            = 1'b0;
    apb_paddr             = '0;
    apb_pwdata            = '0;
    apb_pstrb             = '0;
    sched_locked          = 1'b0;
    sched_rot             = '0;
    cap_rot_fault         = 1'b0;
    sup_cause             = '0;
    sup_deriv_exp         = '0;
    sup_deriv_pos         = 1'b0;
    sup_residue           = '0;
    sup_power_exp         = '0;
    sup_gear              = '0;
    sup_hold              = 1'b0;
    output_checks         = 0;
    store_decision_pulses = 0;
    access_events         = '{default: 0};
    decide_edge           = 0;
    next_clock();
    model_reset();
    clear_expected_coefficients();
    idle(3);
    check(irq == 1'b0, "interrupt low while in reset");
    rst_n = 1'b1;
    idle(2);

    test_reset_values();
    test_map();
    test_directed_writes();
    test_random_writes();
    test_staging_limits();
    test_status_and_interrupt();
    test_counters();
    test_state_and_diagnostics();
    test_host_loads();
    test_edge_loads();
    test_skew3_map();
    test_skew3_loads();
    test_load_requests_meeting();
    test_reset_in_access();
    idle(4);
    check(output_checks > 1000, $sformatf("output monitor ran in %0d clocks", output_checks));
    check(store_decision_pulses == 0,
          "store reported no saturation or rollback without a decision");

    foreach (failure_text[i]) begin
      fail_count++;
      $display("FAIL [%0d] %s", failure_clock[i], failure_text[i]);
    end
    $display("regs: %0d passed, %0d failed", pass_count, fail_count);
    if (fail_count != 0) $fatal(1, "regs: failures");
    $finish;
  end

endmodule
