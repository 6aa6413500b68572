// =============================================================================
// pk_rst_sync.v : asynchronous assert, synchronous release reset
// =============================================================================

module pk_rst_sync #(
    parameter STAGES = 2
) (
    input  wire clk,
    input  wire rst_n,
    output wire rst_n_out
);

  // The last stage drives the asynchronous resets of the block, which is
  // the purpose of this synchronizer.
  /* verilator lint_off SYNCASYNCNET */
  reg [STAGES-1:0] rst_sync_q;
  /* verilator lint_on SYNCASYNCNET */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rst_sync_q <= {STAGES{1'b0}};
    end else begin
      rst_sync_q <= {rst_sync_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_n_out = rst_sync_q[STAGES-1];

endmodule
