// ============================================================================
// skw_netlist_pins.svh : block pins and netlist instance
// ============================================================================

  // ==========================================================================
  // Block pins
  // ==========================================================================

  logic            clk_i;
  logic            rst_ni;
  logic [ M*N-1:0] adc_skw_word_i;
  logic [   M-1:0] adc_skw_valid_i;
  logic [   M-1:0] adc_skw_early_i;
  wire             skw_div_skip_o;
  wire  [16*M-1:0] skw_axis_tdata_o;
  wire  [   M-1:0] skw_axis_tuser_o;
  wire             skw_axis_tvalid_o;
  logic            axis_skw_tready_i;
  logic            apb_skw_psel_i;
  logic            apb_skw_penable_i;
  logic            apb_skw_pwrite_i;
  logic [    11:0] apb_skw_paddr_i;
  logic [    31:0] apb_skw_pwdata_i;
  logic [     3:0] apb_skw_pstrb_i;
  logic [     2:0] apb_skw_pprot_i;
  wire  [    31:0] skw_apb_prdata_o;
  wire             skw_apb_pready_o;
  wire             skw_apb_pslverr_o;
  wire             skw_irq_o;

  skw_top u_skw_top (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .adc_skw_word_i   (adc_skw_word_i),
      .adc_skw_valid_i  (adc_skw_valid_i),
      .adc_skw_early_i  (adc_skw_early_i),
      .skw_div_skip_o   (skw_div_skip_o),
      .skw_axis_tdata_o (skw_axis_tdata_o),
      .skw_axis_tuser_o (skw_axis_tuser_o),
      .skw_axis_tvalid_o(skw_axis_tvalid_o),
      .axis_skw_tready_i(axis_skw_tready_i),
      .apb_skw_psel_i   (apb_skw_psel_i),
      .apb_skw_penable_i(apb_skw_penable_i),
      .apb_skw_pwrite_i (apb_skw_pwrite_i),
      .apb_skw_paddr_i  (apb_skw_paddr_i),
      .apb_skw_pwdata_i (apb_skw_pwdata_i),
      .apb_skw_pstrb_i  (apb_skw_pstrb_i),
      .apb_skw_pprot_i  (apb_skw_pprot_i),
      .skw_apb_prdata_o (skw_apb_prdata_o),
      .skw_apb_pready_o (skw_apb_pready_o),
      .skw_apb_pslverr_o(skw_apb_pslverr_o),
      .skw_irq_o        (skw_irq_o)
  );
