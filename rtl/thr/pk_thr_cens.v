// =============================================================================
// pk_thr_cens.v : censored ACOSD and ACCAD thresholds
// =============================================================================

module pk_thr_cens #(
    parameter WIN_MAX = 48
) (
    clk,
    rst_n,
    csr_mode,
    csr_thr_full,
    csr_thr_edge,
    thr_strobe,
    ctx_row_full,
    rank_walk_first,
    rank_x1,
    cen_valid,
    cen_depth,
    cen_xd,
    cen_s1d,
    cen_s2d,
    cens_threshold
);

  // Each module reads only a few of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "pk_defs.vh"
  `include "pk_thr_sched.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam K_MAX = WIN_MAX / 2;
  localparam THR_F_W = WIN_MAX * PK_TAB_W;
  localparam THR_E_W = K_MAX * PK_TAB_W;

  // hops from the cen stage onwards
  localparam HOPS_CTX_CEN = (AT_CEN - 1) / PK_SLOT;
  localparam HOPS_GAIN = (AT_ROOT - AT_CEN - 1) / PK_SLOT;
  localparam HOPS_LOC = (AT_LOC - AT_CEN - 1) / PK_SLOT;
  localparam HOPS_SPAN = (AT_CENS - AT_SPAN - 1) / PK_SLOT;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;

  input wire [PK_MODE_W-1:0] csr_mode;
  input wire [THR_F_W-1:0] csr_thr_full;
  input wire [THR_E_W-1:0] csr_thr_edge;

  input wire [DLY_W-1:0] thr_strobe;
  input wire ctx_row_full;

  input wire rank_walk_first;
  input wire [PK_LVL_W-1:0] rank_x1;

  input wire cen_valid;
  input wire [PK_DEPTH_W-1:0] cen_depth;
  input wire [PK_LVL_W-1:0] cen_xd;
  input wire [PK_SUM1_W-1:0] cen_s1d;
  input wire [PK_SUM2_W-1:0] cen_s2d;

  output wire [PK_LVL_W-1:0] cens_threshold;

  // ---------------------------------------------------------------------------
  // Row flag and X(1) carried to the cen stage
  // ---------------------------------------------------------------------------
  localparam CEN_CTX_W = 1 + PK_LVL_W;

  wire [CEN_CTX_W-1:0] cen_ctx_hops;
  wire                 cen_row_full;
  wire [ PK_LVL_W-1:0] cen_x1;

  pk_thr_hold #(
      .W    (CEN_CTX_W),
      .CAP  (0),
      .HOPS (HOPS_CTX_CEN),
      .DLY_W(DLY_W),
      .SLOT (PK_SLOT)
  ) u_cen_ctx_hold (
      .clk        (clk),
      .rst_n      (rst_n),
      .hold_load  (rank_walk_first),
      .hold_strobe(thr_strobe),
      .hold_in    ({ctx_row_full, rank_x1}),
      .hold_out   (cen_ctx_hops)
  );

  assign {cen_row_full, cen_x1} = cen_ctx_hops;

  // ---------------------------------------------------------------------------
  // Censoring depth, per-depth factor and ACOSD span
  // ---------------------------------------------------------------------------
  reg     [PK_GAIN_W-1:0] gain_pick;
  reg     [PK_GAIN_W-1:0] gain_c0;
  reg     [ PK_LVL_W-1:0] span_c0;
  reg     [ PK_LVL_W-1:0] span_x1_c0;
  integer                 depth;

  always @(*) begin
    gain_pick = {PK_GAIN_W{1'b0}};
    for (depth = 1; depth <= WIN_MAX; depth = depth + 1) begin
      if (cen_depth == depth[PK_DEPTH_W-1:0]) begin
        if (cen_row_full) begin
          gain_pick = csr_thr_full[(depth-1)*PK_TAB_W+:PK_GAIN_W];
        end else if (depth <= K_MAX) begin
          gain_pick = csr_thr_edge[(depth-1)*PK_TAB_W+:PK_GAIN_W];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_c0    <= {PK_GAIN_W{1'b0}};
      span_c0    <= {PK_LVL_W{1'b0}};
      span_x1_c0 <= {PK_LVL_W{1'b0}};
    end else if (cen_valid) begin
      gain_c0    <= gain_pick;
      span_c0    <= cen_xd - cen_x1;
      span_x1_c0 <= cen_x1;
    end
  end

  // ACOSD: X(1) + gamma_d (X(d) - X(1))
  wire [SPAN_W-1:0] span_prod;
  wire [SPAN_W-PK_GAIN_FRAC:0] span_round;
  wire [SPAN_W-PK_GAIN_FRAC+1:0] span_sum;
  wire [PK_LVL_W-1:0] span_threshold;

  pk_mul2 #(
      .A_W(PK_GAIN_W),
      .B_W(PK_LVL_W)
  ) u_span_mul (
      .clk  (clk),
      .rst_n(rst_n),
      .a    (gain_c0),
      .b    (span_c0),
      .p    (span_prod)
  );

  assign span_round = {1'b0, span_prod[SPAN_W-1:PK_GAIN_FRAC]} +
      {{(SPAN_W - PK_GAIN_FRAC) {1'b0}}, span_prod[PK_GAIN_FRAC-1]};
  assign span_sum = {1'b0, span_round} +
      {{(SPAN_W - PK_GAIN_FRAC + 2 - PK_LVL_W) {1'b0}}, span_x1_c0};

  assign span_threshold = (|span_sum[SPAN_W-PK_GAIN_FRAC+1:PK_LVL_W]) ?
      PK_LVL_MAX : span_sum[PK_LVL_W-1:0];

  // ---------------------------------------------------------------------------
  // ACCAD: mean(S1 + g_d isqrt(d S2 - S1^2), d)
  // ---------------------------------------------------------------------------
  wire [PK_PROD_W-1:0] var_prod_s2;
  wire [PK_PROD_W-1:0] var_prod_s1;
  reg  [PK_PROD_W-1:0] var_s2;
  wire [   ROOT_W-1:0] var_root;

  pk_mul2 #(
      .A_W(PK_SUM2_W),
      .B_W(PK_DEPTH_W)
  ) u_var_mul_s2 (
      .clk  (clk),
      .rst_n(rst_n),
      .a    (cen_s2d),
      .b    (cen_depth),
      .p    (var_prod_s2)
  );

  pk_mul2 #(
      .A_W(PK_SUM1_W),
      .B_W(PK_SUM1_W)
  ) u_var_mul_s1 (
      .clk  (clk),
      .rst_n(rst_n),
      .a    (cen_s1d),
      .b    (cen_s1d),
      .p    (var_prod_s1)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      var_s2 <= {PK_PROD_W{1'b0}};
    end else if (thr_strobe[AT_VAR]) begin
      var_s2 <= var_prod_s2 - var_prod_s1;
    end
  end

  pk_isqrt #(
      .IN_W (PK_PROD_W),
      .STEPS(SQRT_STEPS)
  ) u_isqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .sqrt_in  (var_s2),
      .sqrt_root(var_root)
  );

  // depth, S1(d) and g_d carried alongside the square root
  localparam LOC_CTX_W = PK_DEPTH_W + PK_SUM1_W;

  wire [ PK_GAIN_W-1:0] gain_hops;
  wire [ LOC_CTX_W-1:0] loc_hops;
  wire [ PK_GAIN_W-1:0] gain_root;
  wire [PK_DEPTH_W-1:0] loc_depth;
  wire [ PK_SUM1_W-1:0] loc_s1;

  pk_thr_hold #(
      .W    (PK_GAIN_W),
      .CAP  (AT_CEN),
      .HOPS (HOPS_GAIN),
      .DLY_W(DLY_W),
      .SLOT (PK_SLOT)
  ) u_gain_hold (
      .clk        (clk),
      .rst_n      (rst_n),
      .hold_load  (cen_valid),
      .hold_strobe(thr_strobe),
      .hold_in    (gain_pick),
      .hold_out   (gain_hops)
  );

  pk_thr_hold #(
      .W    (LOC_CTX_W),
      .CAP  (AT_CEN),
      .HOPS (HOPS_LOC),
      .DLY_W(DLY_W),
      .SLOT (PK_SLOT)
  ) u_loc_hold (
      .clk        (clk),
      .rst_n      (rst_n),
      .hold_load  (cen_valid),
      .hold_strobe(thr_strobe),
      .hold_in    ({cen_depth, cen_s1d}),
      .hold_out   (loc_hops)
  );

  assign gain_root = gain_hops;
  assign {loc_depth, loc_s1} = loc_hops;

  // deviation term and location
  wire [PK_GAIN_W+ROOT_W-1:0] dev_prod;
  wire [           DEV_W-1:0] dev_round;
  wire [      PK_RECIP_W-1:0] recip_d;
  reg  [           LOC_W-1:0] loc_s;
  reg  [      PK_RECIP_W-1:0] loc_recip;

  pk_mul2 #(
      .A_W(PK_GAIN_W),
      .B_W(ROOT_W)
  ) u_dev_mul (
      .clk  (clk),
      .rst_n(rst_n),
      .a    (gain_root),
      .b    (var_root),
      .p    (dev_prod)
  );

  pk_recip #(
      .INDEX_W(PK_N_W),
      .VALUE_W(PK_RECIP_W)
  ) u_recip_d (
      .recip_index(loc_depth),
      .recip_value(recip_d)
  );

  assign dev_round = {1'b0, dev_prod[PK_GAIN_W+ROOT_W-1:PK_GAIN_FRAC]} +
      {{(DEV_W - 1) {1'b0}}, dev_prod[PK_GAIN_FRAC-1]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loc_s     <= {LOC_W{1'b0}};
      loc_recip <= {PK_RECIP_W{1'b0}};
    end else if (thr_strobe[AT_LOC]) begin
      loc_s     <= {{(LOC_W - DEV_W) {1'b0}}, dev_round} + {{(LOC_W - PK_SUM1_W) {1'b0}}, loc_s1};
      loc_recip <= recip_d;
    end
  end

  // location mean
  wire [LOC_W+PK_RECIP_W-1:0] cens_prod;
  wire [LOC_W+PK_RECIP_W-PK_RECIP_FRAC:0] cens_mean;
  wire [PK_LVL_W-1:0] accad_threshold;

  wire [PK_LVL_W-1:0] span_hops;
  wire [PK_LVL_W-1:0] acosd_threshold;

  pk_mul2 #(
      .A_W(LOC_W),
      .B_W(PK_RECIP_W)
  ) u_cens_mul (
      .clk  (clk),
      .rst_n(rst_n),
      .a    (loc_s),
      .b    (loc_recip),
      .p    (cens_prod)
  );

  assign cens_mean = {1'b0, cens_prod[LOC_W+PK_RECIP_W-1:PK_RECIP_FRAC]} +
      {{(LOC_W + PK_RECIP_W - PK_RECIP_FRAC) {1'b0}}, cens_prod[PK_RECIP_FRAC-1]};
  assign accad_threshold = (|cens_mean[LOC_W+PK_RECIP_W-PK_RECIP_FRAC:PK_LVL_W]) ?
      PK_LVL_MAX : cens_mean[PK_LVL_W-1:0];

  // ---------------------------------------------------------------------------
  // Mode select
  // ---------------------------------------------------------------------------
  pk_thr_hold #(
      .W    (PK_LVL_W),
      .CAP  (AT_SPAN),
      .HOPS (HOPS_SPAN),
      .DLY_W(DLY_W),
      .SLOT (PK_SLOT)
  ) u_span_hold (
      .clk        (clk),
      .rst_n      (rst_n),
      .hold_load  (thr_strobe[AT_SPAN]),
      .hold_strobe(thr_strobe),
      .hold_in    (span_threshold),
      .hold_out   (span_hops)
  );

  assign acosd_threshold = span_hops;

  assign cens_threshold  = (csr_mode == PK_MODE_ACOSD) ? acosd_threshold : accad_threshold;

endmodule
