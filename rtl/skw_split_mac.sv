// ============================================================================
// skw_split_mac.sv : split-operand multiply-accumulate with term clear
// ============================================================================
module skw_split_mac #(
    parameter  int A_W    = 16,
    parameter  int B_W    = 16,
    parameter  int B_LO_W = B_W / 2,
    parameter  int TERMS  = 16,
    parameter  int TAG_W  = 1,
    localparam int SUM_W  = A_W + B_W + $clog2(TERMS) + 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             flush_i,
    input  logic             valid_i,
    input  logic             first_i,
    input  logic             last_i,
    input  logic [TAG_W-1:0] tag_i,
    input  logic [  A_W-1:0] a_i,
    input  logic [  B_W-1:0] b_i,
    output logic             done_q,
    output logic [TAG_W-1:0] tag_q,
    output logic [SUM_W-1:0] sum_q
);

  // ==========================================================================
  // Formats
  // ==========================================================================
  // verilog_format: off
  localparam int B_HI_W    = B_W - B_LO_W;
  localparam int GROW_W    = $clog2(TERMS);
  localparam int PROD_HI_W = A_W + B_HI_W;
  localparam int PROD_LO_W = A_W + B_LO_W + 1;
  localparam int ACC_HI_W  = PROD_HI_W + GROW_W;
  localparam int ACC_LO_W  = PROD_LO_W + GROW_W;
  localparam int UPPER_W   = ACC_HI_W + 1;
  localparam int PART_MAX  = 16 * 9;
  // verilog_format: on

  // A partial product is a whole multiply in one stage, so its array is
  // capped at the size of a 16 x 9 product.
  if (A_W * B_HI_W > PART_MAX || A_W * (B_LO_W + 1) > PART_MAX) begin : g_part_error
    $fatal(1, "skw_split_mac: a partial product array exceeds %0d bits", PART_MAX);
  end

  // ==========================================================================
  // Partial products
  // ==========================================================================
  // The low part gets a zero sign bit, so both partial products are signed
  // and need no correction term.
  logic                        prod_valid_q;
  logic                        prod_first_q;
  logic                        prod_last_q;
  logic        [    TAG_W-1:0] prod_tag_q;
  logic signed [PROD_HI_W-1:0] prod_hi_q;
  logic signed [PROD_LO_W-1:0] prod_lo_q;
  logic signed [      A_W-1:0] a_signed;
  logic signed [   B_HI_W-1:0] b_hi;
  logic signed [     B_LO_W:0] b_lo;

  assign a_signed = $signed(a_i);
  assign b_hi     = $signed(b_i[B_W-1:B_LO_W]);
  assign b_lo     = $signed({1'b0, b_i[B_LO_W-1:0]});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_valid_q <= 1'b0;
    end else begin
      prod_valid_q <= valid_i && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      prod_first_q <= first_i;
      prod_last_q  <= last_i;
      prod_tag_q   <= tag_i;
      prod_hi_q    <= PROD_HI_W'(b_hi) * PROD_HI_W'(a_signed);
      prod_lo_q    <= PROD_LO_W'(b_lo) * PROD_LO_W'(a_signed);
    end
  end

  // ==========================================================================
  // Accumulation
  // ==========================================================================
  logic                       acc_done_q;
  logic        [   TAG_W-1:0] acc_tag_q;
  logic signed [ACC_HI_W-1:0] acc_hi_q;
  logic signed [ACC_LO_W-1:0] acc_lo_q;
  logic signed [ACC_HI_W-1:0] acc_hi_base;
  logic signed [ACC_LO_W-1:0] acc_lo_base;

  assign acc_hi_base = prod_first_q ? '0 : acc_hi_q;
  assign acc_lo_base = prod_first_q ? '0 : acc_lo_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_done_q <= 1'b0;
    end else begin
      acc_done_q <= prod_valid_q && prod_last_q && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (prod_valid_q) begin
      acc_tag_q <= prod_tag_q;
      acc_hi_q  <= acc_hi_base + ACC_HI_W'(prod_hi_q);
      acc_lo_q  <= acc_lo_base + ACC_LO_W'(prod_lo_q);
    end
  end

  // ==========================================================================
  // Recombination
  // ==========================================================================
  // acc_hi * 2^B_LO_W + acc_lo, low bits passed through
  logic signed [UPPER_W-1:0] upper;

  assign upper = UPPER_W'(acc_hi_q) + UPPER_W'(acc_lo_q >>> B_LO_W);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else begin
      done_q <= acc_done_q && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (acc_done_q) begin
      tag_q <= acc_tag_q;
      sum_q <= {upper, acc_lo_q[B_LO_W-1:0]};
    end
  end

endmodule
