// =============================================================================
// pk_rank_sum.v : subwindow running sums of levels and squares
// =============================================================================

module pk_rank_sum (
    clk,
    rst_n,
    sum_clear,
    sum_ins_level,
    sum_rem_level,
    sum_s1,
    sum_s2
);

  // The shared definitions cover every unit, so most are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // -------------------------------------------------------------------------
  // Sizes
  // -------------------------------------------------------------------------
  localparam DIFF_W = PK_LVL_W + 1;
  localparam PROD_W = PK_LVL_W + DIFF_W;

  // -------------------------------------------------------------------------
  // Ports
  // -------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire sum_clear;
  input wire [PK_LVL_W-1:0] sum_ins_level;
  input wire [PK_LVL_W-1:0] sum_rem_level;
  output reg [PK_SUM1_W-1:0] sum_s1;
  output reg [PK_SUM2_W-1:0] sum_s2;

  // -------------------------------------------------------------------------
  // Stage 1: difference and sum of the two levels
  // -------------------------------------------------------------------------
  // The square term is ins^2 - rem^2 = (ins - rem) * (ins + rem), so one
  // multiplier per subwindow serves both cells. An absent cell has level 0.
  wire [  DIFF_W-1:0] sum_diff = {1'b0, sum_ins_level} - {1'b0, sum_rem_level};
  wire [  DIFF_W-1:0] sum_both = {1'b0, sum_ins_level} + {1'b0, sum_rem_level};

  reg  [  DIFF_W-1:0] sum_diff_s1;
  reg  [  DIFF_W-1:0] sum_both_s1;
  reg  [PK_LVL_W-1:0] sum_mag_s1;
  reg                 sum_neg_s1;
  reg                 sum_clear_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_diff_s1  <= {DIFF_W{1'b0}};
      sum_both_s1  <= {DIFF_W{1'b0}};
      sum_mag_s1   <= {PK_LVL_W{1'b0}};
      sum_neg_s1   <= 1'b0;
      sum_clear_s1 <= 1'b0;
    end else begin
      sum_diff_s1 <= sum_diff;
      sum_both_s1 <= sum_both;
      sum_mag_s1   <= sum_diff[DIFF_W-1] ? sum_rem_level - sum_ins_level :
                                                 sum_ins_level - sum_rem_level;
      sum_neg_s1 <= sum_diff[DIFF_W-1];
      sum_clear_s1 <= sum_clear;
    end
  end

  // -------------------------------------------------------------------------
  // Level sum
  // -------------------------------------------------------------------------
  wire [PK_SUM1_W-1:0] sum_delta1 = {{(PK_SUM1_W - DIFF_W) {sum_diff_s1[DIFF_W-1]}}, sum_diff_s1};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_s1 <= {PK_SUM1_W{1'b0}};
    end else if (sum_clear_s1) begin
      sum_s1 <= {PK_SUM1_W{1'b0}};
    end else begin
      sum_s1 <= sum_s1 + sum_delta1;
    end
  end

  // -------------------------------------------------------------------------
  // Square sum, two multiplier stages behind stage 1
  // -------------------------------------------------------------------------
  wire [PROD_W-1:0] sum_prod_s3;
  reg               sum_neg_s2;
  reg               sum_neg_s3;
  reg               sum_clear_s2;
  reg               sum_clear_s3;

  pk_mul2 #(
      .A_W(PK_LVL_W),
      .B_W(DIFF_W)
  ) u_mul (
      .clk  (clk),
      .rst_n(rst_n),
      .a    (sum_mag_s1),
      .b    (sum_both_s1),
      .p    (sum_prod_s3)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_neg_s2   <= 1'b0;
      sum_neg_s3   <= 1'b0;
      sum_clear_s2 <= 1'b0;
      sum_clear_s3 <= 1'b0;
    end else begin
      sum_neg_s2   <= sum_neg_s1;
      sum_neg_s3   <= sum_neg_s2;
      sum_clear_s2 <= sum_clear_s1;
      sum_clear_s3 <= sum_clear_s2;
    end
  end

  wire [PK_SUM2_W-1:0] sum_term2 = {{(PK_SUM2_W - PROD_W) {1'b0}}, sum_prod_s3};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_s2 <= {PK_SUM2_W{1'b0}};
    end else if (sum_clear_s3) begin
      sum_s2 <= {PK_SUM2_W{1'b0}};
    end else if (sum_neg_s3) begin
      sum_s2 <= sum_s2 - sum_term2;
    end else begin
      sum_s2 <= sum_s2 + sum_term2;
    end
  end

endmodule
