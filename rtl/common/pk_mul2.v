// =============================================================================
// pk_mul2.v : unsigned multiplier in two pipeline stages
// =============================================================================

module pk_mul2 #(
    parameter A_W = 16,
    parameter B_W = 16
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire [    A_W-1:0] a,
    input  wire [    B_W-1:0] b,
    output reg  [A_W+B_W-1:0] p
);

  localparam LO_W = B_W / 2;
  localparam HI_W = B_W - LO_W;

  // partial products
  reg [A_W+LO_W-1:0] mul_lo_s1;
  reg [A_W+HI_W-1:0] mul_hi_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_lo_s1 <= {(A_W + LO_W) {1'b0}};
      mul_hi_s1 <= {(A_W + HI_W) {1'b0}};
    end else begin
      mul_lo_s1 <= a * b[LO_W-1:0];
      mul_hi_s1 <= a * b[B_W-1:LO_W];
    end
  end

  // final sum
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p <= {(A_W + B_W) {1'b0}};
    end else begin
      p <= {mul_hi_s1, {LO_W{1'b0}}} + {{HI_W{1'b0}}, mul_lo_s1};
    end
  end

endmodule
