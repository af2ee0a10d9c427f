// ============================================================================
// skw_reset_sync.sv : reset synchronizer, asynchronous assert
// ============================================================================
module skw_reset_sync
  import skw_pkg::*;
(
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_sync_no
);

  logic [RESET_SYNC_STAGES-1:0] sync_stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_stage_q <= '0;
    end else begin
      sync_stage_q <= {sync_stage_q[RESET_SYNC_STAGES-2:0], 1'b1};
    end
  end

  assign rst_sync_no = sync_stage_q[RESET_SYNC_STAGES-1];

endmodule
