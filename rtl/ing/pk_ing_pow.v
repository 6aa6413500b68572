// =============================================================================
// pk_ing_pow.v : square-law power in two pipeline stages
// =============================================================================

module pk_ing_pow (
    clk,
    rst_n,
    ing_i_s1,
    ing_q_s1,
    ing_pow_s3
);

  // The shared definitions cover every unit, so most are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // -------------------------------------------------------------------------
  // Sizes
  // -------------------------------------------------------------------------
  localparam LO_W = PK_IQ_W / 2;
  localparam HI_W = PK_IQ_W - LO_W;
  localparam PART_W = PK_IQ_W + HI_W;

  // -------------------------------------------------------------------------
  // Ports
  // -------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire [PK_IQ_W-1:0] ing_i_s1;
  input wire [PK_IQ_W-1:0] ing_q_s1;
  output reg [PK_POW_W-1:0] ing_pow_s3;

  // -------------------------------------------------------------------------
  // Partial products
  // -------------------------------------------------------------------------
  // Each square is x*x = (x*x_hi) * 2^LO_W + x*x_lo, with x_hi the signed
  // upper half and x_lo the unsigned lower half. Both products fit PART_W
  // bits signed, so the operands are extended to PART_W and the product
  // is kept modulo 2^PART_W.
  wire signed [PART_W-1:0] ing_i_ext_s1;
  wire signed [PART_W-1:0] ing_i_hi_s1;
  wire signed [PART_W-1:0] ing_i_lo_s1;
  wire signed [PART_W-1:0] ing_q_ext_s1;
  wire signed [PART_W-1:0] ing_q_hi_s1;
  wire signed [PART_W-1:0] ing_q_lo_s1;

  assign ing_i_ext_s1 = {{HI_W{ing_i_s1[PK_IQ_W-1]}}, ing_i_s1};
  assign ing_i_hi_s1  = {{PK_IQ_W{ing_i_s1[PK_IQ_W-1]}}, ing_i_s1[PK_IQ_W-1:LO_W]};
  assign ing_i_lo_s1  = {{(PART_W - LO_W) {1'b0}}, ing_i_s1[LO_W-1:0]};
  assign ing_q_ext_s1 = {{HI_W{ing_q_s1[PK_IQ_W-1]}}, ing_q_s1};
  assign ing_q_hi_s1  = {{PK_IQ_W{ing_q_s1[PK_IQ_W-1]}}, ing_q_s1[PK_IQ_W-1:LO_W]};
  assign ing_q_lo_s1  = {{(PART_W - LO_W) {1'b0}}, ing_q_s1[LO_W-1:0]};

  reg signed [PART_W-1:0] ing_i_hi_s2;
  reg signed [PART_W-1:0] ing_i_lo_s2;
  reg signed [PART_W-1:0] ing_q_hi_s2;
  reg signed [PART_W-1:0] ing_q_lo_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_i_hi_s2 <= {PART_W{1'b0}};
      ing_i_lo_s2 <= {PART_W{1'b0}};
      ing_q_hi_s2 <= {PART_W{1'b0}};
      ing_q_lo_s2 <= {PART_W{1'b0}};
    end else begin
      ing_i_hi_s2 <= ing_i_ext_s1 * ing_i_hi_s1;
      ing_i_lo_s2 <= ing_i_ext_s1 * ing_i_lo_s1;
      ing_q_hi_s2 <= ing_q_ext_s1 * ing_q_hi_s1;
      ing_q_lo_s2 <= ing_q_ext_s1 * ing_q_lo_s1;
    end
  end

  // -------------------------------------------------------------------------
  // Sum of the four terms
  // -------------------------------------------------------------------------
  // P lies in 0 .. 2^35, so the sum modulo 2^36 is exact.
  wire [PK_POW_W-1:0] ing_i_hi_sh_s2;
  wire [PK_POW_W-1:0] ing_i_lo_sx_s2;
  wire [PK_POW_W-1:0] ing_q_hi_sh_s2;
  wire [PK_POW_W-1:0] ing_q_lo_sx_s2;

  assign ing_i_hi_sh_s2 = {ing_i_hi_s2, {LO_W{1'b0}}};
  assign ing_i_lo_sx_s2 = {{(PK_POW_W - PART_W) {ing_i_lo_s2[PART_W-1]}}, ing_i_lo_s2};
  assign ing_q_hi_sh_s2 = {ing_q_hi_s2, {LO_W{1'b0}}};
  assign ing_q_lo_sx_s2 = {{(PK_POW_W - PART_W) {ing_q_lo_s2[PART_W-1]}}, ing_q_lo_s2};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_pow_s3 <= {PK_POW_W{1'b0}};
    end else begin
      ing_pow_s3 <= ing_i_hi_sh_s2 + ing_i_lo_sx_s2 + ing_q_hi_sh_s2 + ing_q_lo_sx_s2;
    end
  end

endmodule
