// ============================================================================
// skw_coef_banks.sv : coefficient banks A and B in flops
// ============================================================================
module skw_coef_banks
  import skw_pkg::*;
#(
    parameter int M = 16
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // shadow bank writes from the store
    input  logic                         store_bank_we,
    input  logic                         store_bank_sel,
    input  logic      [ROT_W-1:0]        store_bank_index,
    input  skw_coef_t                    store_bank_entry,
    // both banks to the datapath and the register file
    output skw_coef_t [      1:0][M-1:0] bank_dp_coef
);

  skw_coef_t [1:0][M-1:0] bank_entry_q;

  for (genvar b = 0; b < 2; b++) begin : g_bank
    for (genvar m = 0; m < M; m++) begin : g_entry
      logic entry_we;

      assign entry_we = store_bank_we && (store_bank_sel == 1'(b)) &&
          (store_bank_index == ROT_W'(m));

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          bank_entry_q[b][m] <= '0;
        end else if (entry_we) begin
          bank_entry_q[b][m] <= store_bank_entry;
        end
      end
    end
  end

  assign bank_dp_coef = bank_entry_q;

endmodule
