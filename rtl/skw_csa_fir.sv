// ============================================================================
// skw_csa_fir.sv : constant-coefficient shift-add carry-save tree
// ============================================================================
module skw_csa_fir #(
    parameter  int                           TERMS  = 1,
    parameter  int                           TERM_W = 8,
    parameter  int                           OUT_W  = 16,
    localparam int                           COEF_W = 32,
    parameter  logic [TERMS-1:0][COEF_W-1:0] COEF   = '0
) (
    // A term whose coefficient is zero contributes no row and is left unread
    // verilator lint_off UNUSEDSIGNAL
    input  logic [TERMS-1:0][TERM_W-1:0] terms_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic [OUT_W-1:0]             sum_o,
    output logic [OUT_W-1:0]             carry_o
);

  localparam int DIGITS = COEF_W + 1;

  // ==========================================================================
  // Canonical signed digits of the coefficients
  // ==========================================================================
  function automatic int csd_digit(input int value, input int position);
    int rest;
    int digit;
    rest  = value;
    digit = 0;
    for (int i = 0; i <= position; i++) begin
      digit = rest[0] ? 2 - (rest & 3) : 0;
      rest  = (rest - digit) >>> 1;
    end
    return digit;
  endfunction

  function automatic int row_count();
    int count;
    count = 0;
    for (int t = 0; t < TERMS; t++) begin
      for (int i = 0; i < DIGITS; i++) begin
        if (csd_digit(int'(COEF[t]), i) != 0) count++;
      end
    end
    return count;
  endfunction

  // verilog_format: off
  localparam int DIGIT_ROWS = row_count();
  localparam int ROWS       = DIGIT_ROWS + 1;
  // verilog_format: on

  // Row r takes term ROW_TERM[r], shifted left by ROW_SHIFT[r], negated when
  // ROW_NEGATIVE[r] is set
  typedef logic [DIGIT_ROWS-1:0][COEF_W-1:0] row_table_t;

  function automatic row_table_t row_table(input int field);
    row_table_t table_value;
    int row;
    int digit;
    table_value = '0;
    row = 0;
    for (int t = 0; t < TERMS; t++) begin
      for (int i = 0; i < DIGITS; i++) begin
        digit = csd_digit(int'(COEF[t]), i);
        if (digit != 0) begin
          case (field)
            0:       table_value[row] = COEF_W'(t);
            1:       table_value[row] = COEF_W'(i);
            default: table_value[row] = COEF_W'(digit < 0);
          endcase
          row++;
        end
      end
    end
    return table_value;
  endfunction

  localparam row_table_t ROW_TERM = row_table(0);
  localparam row_table_t ROW_SHIFT = row_table(1);
  localparam row_table_t ROW_NEGATIVE = row_table(2);

  // ==========================================================================
  // Sign corrections
  // ==========================================================================
  function automatic logic [OUT_W-1:0] constant_row();
    logic [OUT_W-1:0] value;
    value = '0;
    for (int r = 0; r < DIGIT_ROWS; r++) begin
      value = value - (OUT_W'(1) << (TERM_W - 1 + int'(ROW_SHIFT[r])));
      if (ROW_NEGATIVE[r][0]) value = value + (OUT_W'(1) << int'(ROW_SHIFT[r]));
    end
    return value;
  endfunction

  // ==========================================================================
  // Shifted terms
  // ==========================================================================
  logic [ROWS-1:0][OUT_W-1:0] rows;

  for (genvar r = 0; r < DIGIT_ROWS; r++) begin : g_row
    // verilog_format: off
    localparam int TERM  = int'(ROW_TERM[r]);
    localparam int SHIFT = int'(ROW_SHIFT[r]);
    // verilog_format: on

    logic [TERM_W-1:0] term;

    assign term = terms_i[TERM];

    if (ROW_NEGATIVE[r][0]) begin : g_negative
      assign rows[r] = OUT_W'({term[TERM_W-1], ~term[TERM_W-2:0]}) << SHIFT;
    end else begin : g_positive
      assign rows[r] = OUT_W'({~term[TERM_W-1], term[TERM_W-2:0]}) << SHIFT;
    end
  end

  assign rows[DIGIT_ROWS] = constant_row();

  // ==========================================================================
  // Reduction
  // ==========================================================================
  skw_csa_tree #(
      .ROWS (ROWS),
      .WIDTH(OUT_W)
  ) u_tree (
      .rows_i (rows),
      .sum_o  (sum_o),
      .carry_o(carry_o)
  );

endmodule
