// =============================================================================
// pk_cen_test.v : ACOSD and ACCAD outlier test for one depth
// =============================================================================

module pk_cen_test #(
    parameter WIN_MAX = 48
) (
    clk,
    rst_n,
    csr_acosd,
    csr_cen_full,
    csr_cen_edge,
    cen_edge_s1,
    cen_k_s1,
    cen_size_s1,
    cen_upper_s1,
    cen_lower_s1,
    cen_sum1_s1,
    cen_sum2_s1,
    cen_hit_s7
);

  // The shared definitions cover every unit, so most are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // -------------------------------------------------------------------------
  // Sizes
  // -------------------------------------------------------------------------
  localparam K_MAX = WIN_MAX / 2;
  localparam CEN_F_W = (WIN_MAX - 1) * PK_TAB_W;
  localparam CEN_E_W = (K_MAX - 1) * PK_TAB_W;
  localparam TAB_SIZE = 1 << PK_N_W;
  localparam JX_W = PK_N_W + PK_LVL_W;  // j * X(k+1)
  localparam DIFF_W = JX_W + 1;  // signed D
  localparam SQ_W = 2 * JX_W;  // D * D
  localparam BOUND_W = PK_TAB_W + PK_PROD_W;  // c_k * V
  localparam SCALE_PAD = BOUND_W - SQ_W - PK_GAIN_FRAC;

  input wire clk;
  input wire rst_n;
  input wire csr_acosd;
  input wire [CEN_F_W-1:0] csr_cen_full;
  input wire [CEN_E_W-1:0] csr_cen_edge;
  input wire cen_edge_s1;
  input wire [PK_N_W-1:0] cen_k_s1;
  input wire [PK_N_W-1:0] cen_size_s1;
  input wire [PK_LVL_W-1:0] cen_upper_s1;
  input wire [PK_LVL_W-1:0] cen_lower_s1;
  input wire [PK_SUM1_W-1:0] cen_sum1_s1;
  input wire [PK_SUM2_W-1:0] cen_sum2_s1;
  output reg cen_hit_s7;

  // -------------------------------------------------------------------------
  // Table rows, padded to the depth range
  // -------------------------------------------------------------------------
  wire [PK_TAB_W-1:0] cen_full_entry[0:TAB_SIZE-1];
  wire [PK_TAB_W-1:0] cen_edge_entry[0:TAB_SIZE-1];

  genvar entry;
  generate
    for (entry = 0; entry < TAB_SIZE; entry = entry + 1) begin : g_entry
      if (entry >= 1 && entry < WIN_MAX) begin : g_full
        assign cen_full_entry[entry] = csr_cen_full[(entry-1)*PK_TAB_W+:PK_TAB_W];
      end else begin : g_full_pad
        assign cen_full_entry[entry] = {PK_TAB_W{1'b0}};
      end
      if (entry >= 1 && entry < K_MAX) begin : g_edge
        assign cen_edge_entry[entry] = csr_cen_edge[(entry-1)*PK_TAB_W+:PK_TAB_W];
      end else begin : g_edge_pad
        assign cen_edge_entry[entry] = {PK_TAB_W{1'b0}};
      end
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Stage 2: table read and j * X(k+1)
  // -------------------------------------------------------------------------
  reg [ PK_TAB_W-1:0] cen_coef_s2;
  reg [     JX_W-1:0] cen_jx_s2;
  reg [ PK_LVL_W-1:0] cen_upper_s2;
  reg [ PK_LVL_W-1:0] cen_lower_s2;
  reg [PK_SUM1_W-1:0] cen_sum1_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cen_coef_s2  <= {PK_TAB_W{1'b0}};
      cen_jx_s2    <= {JX_W{1'b0}};
      cen_upper_s2 <= {PK_LVL_W{1'b0}};
      cen_lower_s2 <= {PK_LVL_W{1'b0}};
      cen_sum1_s2  <= {PK_SUM1_W{1'b0}};
    end else begin
      cen_coef_s2  <= cen_edge_s1 ? cen_edge_entry[cen_k_s1] : cen_full_entry[cen_k_s1];
      cen_jx_s2    <= {{PK_LVL_W{1'b0}}, cen_size_s1} * {{PK_N_W{1'b0}}, cen_upper_s1};
      cen_upper_s2 <= cen_upper_s1;
      cen_lower_s2 <= cen_lower_s1;
      cen_sum1_s2  <= cen_sum1_s1;
    end
  end

  // S1 * S1 and j * S2, ready in stage 3
  wire [PK_PROD_W-1:0] cen_sum1_sq_s3;
  wire [PK_PROD_W-1:0] cen_j_sum2_s3;

  pk_mul2 #(
      .A_W(PK_SUM1_W),
      .B_W(PK_SUM1_W)
  ) u_sum1_sq (
      .clk  (clk),
      .rst_n(rst_n),
      .a    (cen_sum1_s1),
      .b    (cen_sum1_s1),
      .p    (cen_sum1_sq_s3)
  );

  pk_mul2 #(
      .A_W(PK_SUM2_W),
      .B_W(PK_N_W)
  ) u_j_sum2 (
      .clk  (clk),
      .rst_n(rst_n),
      .a    (cen_sum2_s1),
      .b    (cen_size_s1),
      .p    (cen_j_sum2_s3)
  );

  // -------------------------------------------------------------------------
  // Stage 3: D = j * X(k+1) - S1(j) and the ACOSD compare
  // -------------------------------------------------------------------------
  // Only the sign of D is kept, because D = 0 already fails the product
  // compare against c_k * V >= 0.
  wire [DIFF_W-1:0] cen_diff_s2;
  wire [PK_LVL_W:0] cen_lower_sum_s2;

  assign cen_diff_s2 = {1'b0, cen_jx_s2} - {{(DIFF_W - PK_SUM1_W) {1'b0}}, cen_sum1_s2};
  assign cen_lower_sum_s2 = {1'b0, cen_lower_s2} + {1'b0, cen_coef_s2[PK_LVL_W-1:0]};

  reg [    JX_W-1:0] cen_diff_s3;
  reg                cen_pos_s3;
  reg                cen_acosd_s3;
  reg [PK_TAB_W-1:0] cen_coef_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cen_diff_s3  <= {JX_W{1'b0}};
      cen_pos_s3   <= 1'b0;
      cen_acosd_s3 <= 1'b0;
      cen_coef_s3  <= {PK_TAB_W{1'b0}};
    end else begin
      cen_diff_s3  <= cen_diff_s2[JX_W-1:0];
      cen_pos_s3   <= !cen_diff_s2[DIFF_W-1];
      cen_acosd_s3 <= {1'b0, cen_upper_s2} > cen_lower_sum_s2;
      cen_coef_s3  <= cen_coef_s2;
    end
  end

  // -------------------------------------------------------------------------
  // Stage 4: V = j * S2(j) - S1(j)^2
  // -------------------------------------------------------------------------
  // V is never negative, because S1 and S2 are sums over the same j levels.
  reg [PK_PROD_W-1:0] cen_var_s4;
  reg [     JX_W-1:0] cen_diff_s4;
  reg                 cen_pos_s4;
  reg                 cen_acosd_s4;
  reg [ PK_TAB_W-1:0] cen_coef_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cen_var_s4   <= {PK_PROD_W{1'b0}};
      cen_diff_s4  <= {JX_W{1'b0}};
      cen_pos_s4   <= 1'b0;
      cen_acosd_s4 <= 1'b0;
      cen_coef_s4  <= {PK_TAB_W{1'b0}};
    end else begin
      cen_var_s4   <= cen_j_sum2_s3 - cen_sum1_sq_s3;
      cen_diff_s4  <= cen_diff_s3;
      cen_pos_s4   <= cen_pos_s3;
      cen_acosd_s4 <= cen_acosd_s3;
      cen_coef_s4  <= cen_coef_s3;
    end
  end

  // D * D and c_k * V, ready in stage 6
  wire [SQ_W-1:0]    cen_diff_sq_s6;
  wire [BOUND_W-1:0] cen_bound_s6;

  pk_mul2 #(
      .A_W(JX_W),
      .B_W(JX_W)
  ) u_diff_sq (
      .clk  (clk),
      .rst_n(rst_n),
      .a    (cen_diff_s4),
      .b    (cen_diff_s4),
      .p    (cen_diff_sq_s6)
  );

  pk_mul2 #(
      .A_W(PK_PROD_W),
      .B_W(PK_TAB_W)
  ) u_coef_var (
      .clk  (clk),
      .rst_n(rst_n),
      .a    (cen_var_s4),
      .b    (cen_coef_s4),
      .p    (cen_bound_s6)
  );

  // -------------------------------------------------------------------------
  // Stages 5 and 6: flags wait for the products
  // -------------------------------------------------------------------------
  reg cen_pos_s5;
  reg cen_acosd_s5;
  reg cen_pos_s6;
  reg cen_acosd_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cen_pos_s5   <= 1'b0;
      cen_acosd_s5 <= 1'b0;
      cen_pos_s6   <= 1'b0;
      cen_acosd_s6 <= 1'b0;
    end else begin
      cen_pos_s5   <= cen_pos_s4;
      cen_acosd_s5 <= cen_acosd_s4;
      cen_pos_s6   <= cen_pos_s5;
      cen_acosd_s6 <= cen_acosd_s5;
    end
  end

  // -------------------------------------------------------------------------
  // Stage 7: D * D * 4096 > c_k * V
  // -------------------------------------------------------------------------
  wire [BOUND_W-1:0] cen_scaled_s6;
  wire               cen_accad_s6;

  assign cen_scaled_s6 = {{SCALE_PAD{1'b0}}, cen_diff_sq_s6, {PK_GAIN_FRAC{1'b0}}};
  assign cen_accad_s6  = cen_pos_s6 && (cen_scaled_s6 > cen_bound_s6);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cen_hit_s7 <= 1'b0;
    end else begin
      cen_hit_s7 <= csr_acosd ? cen_acosd_s6 : cen_accad_s6;
    end
  end

endmodule
