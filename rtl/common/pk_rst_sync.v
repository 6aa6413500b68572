// =============================================================================
// pk_rst_sync.v : synchronous assert and release reset
// =============================================================================

module pk_rst_sync #(
    parameter STAGES = 2
) (
    input  wire clk,
    input  wire rst_n,
    output wire rst_n_out
);

  // rst_n is sampled on every edge with no asynchronous clear, so the block's
  // reset net, and every output behind it, changes only just after an edge.
  // The stages start unknown and need STAGES edges with rst_n low. The last
  // stage drives the asynchronous resets of the block, which is the purpose
  // of this synchronizer.
  /* verilator lint_off SYNCASYNCNET */
  reg [STAGES-1:0] rst_sync_q;
  /* verilator lint_on SYNCASYNCNET */

  always @(posedge clk) begin
    rst_sync_q <= {rst_sync_q[STAGES-2:0], rst_n};
  end

  assign rst_n_out = rst_sync_q[STAGES-1];

endmodule
