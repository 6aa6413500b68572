// =============================================================================
// pk_cen_delay.v : fixed-length register delay line
// =============================================================================

module pk_cen_delay #(
    parameter WIDTH = 8,
    parameter DEPTH = 2
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [WIDTH-1:0] din,
    output wire [WIDTH-1:0] dout
);

  reg [WIDTH-1:0] delay_q[0:DEPTH-1];

  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 0; stage < DEPTH; stage = stage + 1) begin
        delay_q[stage] <= {WIDTH{1'b0}};
      end
    end else begin
      delay_q[0] <= din;
      for (stage = 1; stage < DEPTH; stage = stage + 1) begin
        delay_q[stage] <= delay_q[stage-1];
      end
    end
  end

  assign dout = delay_q[DEPTH-1];

endmodule
