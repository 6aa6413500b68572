// =============================================================================
// pk_thr.v : thresholds of every mode and decision compare
// =============================================================================

module pk_thr #(
    parameter WIN_MAX = 48
) (
    clk,
    rst_n,
    csr_mode,
    csr_kos,
    csr_off_ca_full,
    csr_off_go_full,
    csr_off_so_full,
    csr_off_os_full,
    csr_off_ca_edge,
    csr_off_go_edge,
    csr_off_so_edge,
    csr_off_os_edge,
    csr_thr_full,
    csr_thr_edge,
    rank_walk_valid,
    rank_walk_first,
    rank_walk_lane_valid,
    rank_walk_rank,
    rank_walk_level,
    rank_n,
    rank_t1,
    rank_sum_lead,
    rank_sum_lag,
    rank_x1,
    rank_cut_range,
    rank_cut_level,
    rank_cut_first,
    rank_cut_last,
    rank_lead_use,
    rank_lag_use,
    cen_valid,
    cen_depth,
    cen_xd,
    cen_s1d,
    cen_s2d,
    exc_valid,
    exc_threshold,
    exc_kept,
    thr_dec_valid,
    thr_dec_hit,
    thr_dec_range,
    thr_dec_level,
    thr_dec_threshold,
    thr_dec_depth,
    thr_dec_first,
    thr_dec_last
);

  // Each module reads only a few of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "pk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam K_MAX = WIN_MAX / 2;
  localparam LANES = 4;
  localparam THR_F_W = WIN_MAX * PK_TAB_W;
  localparam THR_E_W = K_MAX * PK_TAB_W;

  localparam MEAN_W = PK_SUM1_W + 1;
  localparam ROOT_W = (PK_PROD_W + 1) / 2;
  localparam DEV_W = PK_GAIN_W + ROOT_W - PK_GAIN_FRAC + 1;
  localparam LOC_W = DEV_W + 1;
  localparam SPAN_W = PK_GAIN_W + PK_LVL_W;

  // ---------------------------------------------------------------------------
  // Schedule, in cycles after rank_walk_first
  // ---------------------------------------------------------------------------
  // Every stage register loads once per slot and holds for PK_SLOT cycles.
  // The ACCAD chain is the longest path and sets the decision cycle, so the
  // other modes are carried to it by slot-rate hold chains.
  localparam MUL_LAT = 2;
  localparam SQRT_STEPS = 2;
  localparam SQRT_LAT = (ROOT_W + SQRT_STEPS - 1) / SQRT_STEPS;

  localparam AT_RECIP = 1;
  localparam AT_MEAN = AT_RECIP + 1 + MUL_LAT;
  localparam AT_EARLY = PK_SLOT;
  localparam AT_CEN = PK_CEN_LAT;
  localparam AT_EXC = PK_EXC_LAT;
  localparam AT_VAR = AT_CEN + MUL_LAT;
  localparam AT_SPAN = AT_CEN + 1 + MUL_LAT;
  localparam AT_ROOT = AT_VAR + 1 + SQRT_LAT;
  localparam AT_LOC = AT_ROOT + MUL_LAT;
  localparam AT_CENS = AT_LOC + 1 + MUL_LAT;
  localparam AT_DEC = PK_THR_LAT - 1;
  localparam DLY_W = PK_THR_LAT;

  // hops needed to reach AT_DEC, and to reach the stages of the cen chain
  localparam HOPS_CTX = (AT_DEC - 1) / PK_SLOT;
  localparam HOPS_CTX_CEN = (AT_CEN - 1) / PK_SLOT;
  localparam HOPS_EARLY = (AT_DEC - AT_EARLY - 1) / PK_SLOT;
  localparam HOPS_EXC = (AT_DEC - AT_EXC - 1) / PK_SLOT;
  localparam HOPS_DEPTH = (AT_DEC - AT_CEN - 1) / PK_SLOT;
  localparam HOPS_GAIN = (AT_ROOT - AT_CEN - 1) / PK_SLOT;
  localparam HOPS_LOC = (AT_LOC - AT_CEN - 1) / PK_SLOT;
  localparam HOPS_SPAN = (AT_CENS - AT_SPAN - 1) / PK_SLOT;
  localparam HOPS_CENS = (AT_DEC - AT_CENS - 1) / PK_SLOT;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;

  input wire [PK_MODE_W-1:0] csr_mode;
  input wire [PK_N_W-1:0] csr_kos;
  input wire [PK_LVL_W-1:0] csr_off_ca_full;
  input wire [PK_LVL_W-1:0] csr_off_go_full;
  input wire [PK_LVL_W-1:0] csr_off_so_full;
  input wire [PK_LVL_W-1:0] csr_off_os_full;
  input wire [PK_LVL_W-1:0] csr_off_ca_edge;
  input wire [PK_LVL_W-1:0] csr_off_go_edge;
  input wire [PK_LVL_W-1:0] csr_off_so_edge;
  input wire [PK_LVL_W-1:0] csr_off_os_edge;
  input wire [THR_F_W-1:0] csr_thr_full;
  input wire [THR_E_W-1:0] csr_thr_edge;

  input wire rank_walk_valid;
  input wire rank_walk_first;
  input wire [LANES-1:0] rank_walk_lane_valid;
  input wire [LANES*PK_N_W-1:0] rank_walk_rank;
  input wire [LANES*PK_LVL_W-1:0] rank_walk_level;
  input wire [PK_N_W-1:0] rank_n;
  input wire [PK_SUM1_W-1:0] rank_t1;
  input wire [PK_SUM1_W-1:0] rank_sum_lead;
  input wire [PK_SUM1_W-1:0] rank_sum_lag;
  input wire [PK_LVL_W-1:0] rank_x1;
  input wire [PK_RNG_W-1:0] rank_cut_range;
  input wire [PK_LVL_W-1:0] rank_cut_level;
  input wire rank_cut_first;
  input wire rank_cut_last;
  input wire rank_lead_use;
  input wire rank_lag_use;

  input wire cen_valid;
  input wire [PK_DEPTH_W-1:0] cen_depth;
  input wire [PK_LVL_W-1:0] cen_xd;
  input wire [PK_SUM1_W-1:0] cen_s1d;
  input wire [PK_SUM2_W-1:0] cen_s2d;

  input wire exc_valid;
  input wire [PK_LVL_W-1:0] exc_threshold;
  input wire [PK_DEPTH_W-1:0] exc_kept;

  output reg thr_dec_valid;
  output reg thr_dec_hit;
  output reg [PK_RNG_W-1:0] thr_dec_range;
  output reg [PK_LVL_W-1:0] thr_dec_level;
  output reg [PK_LVL_W-1:0] thr_dec_threshold;
  output reg [PK_DEPTH_W-1:0] thr_dec_depth;
  output reg thr_dec_first;
  output reg thr_dec_last;

  // ---------------------------------------------------------------------------
  // Slot strobes
  // ---------------------------------------------------------------------------
  reg  [DLY_W-1:1] thr_first_q;
  wire [DLY_W-1:0] thr_strobe;

  assign thr_strobe = {thr_first_q, rank_walk_first};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thr_first_q <= {(DLY_W - 1) {1'b0}};
    end else begin
      thr_first_q <= thr_strobe[DLY_W-2:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Slot context
  // ---------------------------------------------------------------------------
  localparam CTX_W = PK_RNG_W + PK_LVL_W + 2 + PK_N_W;

  wire             ctx_row_full;
  wire [CTX_W-1:0] ctx_in;
  wire [CTX_W-1:0] ctx_hops;
  wire [CTX_W-1:0] ctx_dec;

  assign ctx_row_full = rank_lead_use & rank_lag_use;
  assign ctx_in = {rank_cut_range, rank_cut_level, rank_cut_first, rank_cut_last, rank_n};

  pk_thr_hold #(
      .W    (CTX_W),
      .CAP  (0),
      .HOPS (HOPS_CTX),
      .DLY_W(DLY_W),
      .SLOT (PK_SLOT)
  ) u_ctx_hold (
      .clk        (clk),
      .rst_n      (rst_n),
      .hold_load  (rank_walk_first),
      .hold_strobe(thr_strobe),
      .hold_in    (ctx_in),
      .hold_out   (ctx_hops)
  );

  assign ctx_dec = ctx_hops;

  // per-slot operands of the early modes
  reg                 slot_row_full_s0;
  reg                 slot_lead_use_s0;
  reg                 slot_lag_use_s0;
  reg [   PK_N_W-1:0] slot_n_s0;
  reg [PK_SUM1_W-1:0] slot_t1_s0;
  reg [PK_SUM1_W-1:0] slot_lead_s0;
  reg [PK_SUM1_W-1:0] slot_lag_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_row_full_s0 <= 1'b0;
      slot_lead_use_s0 <= 1'b0;
      slot_lag_use_s0  <= 1'b0;
      slot_n_s0        <= {PK_N_W{1'b0}};
      slot_t1_s0       <= {PK_SUM1_W{1'b0}};
      slot_lead_s0     <= {PK_SUM1_W{1'b0}};
      slot_lag_s0      <= {PK_SUM1_W{1'b0}};
    end else if (rank_walk_first) begin
      slot_row_full_s0 <= ctx_row_full;
      slot_lead_use_s0 <= rank_lead_use;
      slot_lag_use_s0  <= rank_lag_use;
      slot_n_s0        <= rank_n;
      slot_t1_s0       <= rank_t1;
      slot_lead_s0     <= rank_sum_lead;
      slot_lag_s0      <= rank_sum_lag;
    end
  end

  // row flag and X(1) carried to the cen stage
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
  // OS rank capture
  // ---------------------------------------------------------------------------
  wire    [  PK_N_W-1:0] os_rank;
  reg                    os_hit;
  reg     [PK_LVL_W-1:0] os_pick;
  reg     [PK_LVL_W-1:0] os_level_q;
  integer                lane;

  assign os_rank = ctx_row_full ? csr_kos : ((csr_kos + 1'b1) >> 1);

  always @(*) begin
    os_hit  = 1'b0;
    os_pick = {PK_LVL_W{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (rank_walk_lane_valid[lane] && (rank_walk_rank[lane*PK_N_W+:PK_N_W] == os_rank)) begin
        os_hit  = 1'b1;
        os_pick = rank_walk_level[lane*PK_LVL_W+:PK_LVL_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      os_level_q <= {PK_LVL_W{1'b0}};
    end else if (rank_walk_valid && os_hit) begin
      os_level_q <= os_pick;
    end
  end

  // ---------------------------------------------------------------------------
  // CA, GO and SO means
  // ---------------------------------------------------------------------------
  // CA shares the first multiplier with the leading mean, since the mode is
  // fixed for the whole sweep.
  wire                            mean_ca;
  wire [              PK_N_W-1:0] mean_k;
  wire [          PK_RECIP_W-1:0] recip_n;
  wire [          PK_RECIP_W-1:0] recip_k;
  reg  [          PK_RECIP_W-1:0] mean_recip_a_s1;
  reg  [          PK_RECIP_W-1:0] mean_recip_b_s1;
  reg  [           PK_SUM1_W-1:0] mean_sum_a_s1;
  reg  [           PK_SUM1_W-1:0] mean_sum_b_s1;
  wire [PK_SUM1_W+PK_RECIP_W-1:0] mean_prod_a;
  wire [PK_SUM1_W+PK_RECIP_W-1:0] mean_prod_b;
  reg  [              MEAN_W-1:0] mean_a_s4;
  reg  [              MEAN_W-1:0] mean_b_s4;

  // the unused mode code falls back to CA, like the final mux
  assign mean_ca = (csr_mode != PK_MODE_GO) && (csr_mode != PK_MODE_SO);
  assign mean_k  = slot_row_full_s0 ? (slot_n_s0 >> 1) : slot_n_s0;

  pk_recip #(
      .INDEX_W(PK_N_W),
      .VALUE_W(PK_RECIP_W)
  ) u_recip_n (
      .recip_index(slot_n_s0),
      .recip_value(recip_n)
  );

  pk_recip #(
      .INDEX_W(PK_N_W),
      .VALUE_W(PK_RECIP_W)
  ) u_recip_k (
      .recip_index(mean_k),
      .recip_value(recip_k)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mean_recip_a_s1 <= {PK_RECIP_W{1'b0}};
      mean_recip_b_s1 <= {PK_RECIP_W{1'b0}};
      mean_sum_a_s1   <= {PK_SUM1_W{1'b0}};
      mean_sum_b_s1   <= {PK_SUM1_W{1'b0}};
    end else if (thr_strobe[AT_RECIP]) begin
      mean_recip_a_s1 <= mean_ca ? recip_n : recip_k;
      mean_recip_b_s1 <= recip_k;
      mean_sum_a_s1   <= mean_ca ? slot_t1_s0 : slot_lead_s0;
      mean_sum_b_s1   <= slot_lag_s0;
    end
  end

  pk_mul2 #(
      .A_W(PK_SUM1_W),
      .B_W(PK_RECIP_W)
  ) u_mean_mul_a (
      .clk  (clk),
      .rst_n(rst_n),
      .a    (mean_sum_a_s1),
      .b    (mean_recip_a_s1),
      .p    (mean_prod_a)
  );

  pk_mul2 #(
      .A_W(PK_SUM1_W),
      .B_W(PK_RECIP_W)
  ) u_mean_mul_b (
      .clk  (clk),
      .rst_n(rst_n),
      .a    (mean_sum_b_s1),
      .b    (mean_recip_b_s1),
      .p    (mean_prod_b)
  );

  // mean rounding
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mean_a_s4 <= {MEAN_W{1'b0}};
      mean_b_s4 <= {MEAN_W{1'b0}};
    end else if (thr_strobe[AT_MEAN]) begin
      mean_a_s4 <= mean_prod_a[PK_SUM1_W+PK_RECIP_W-1:PK_RECIP_FRAC] +
          {{(MEAN_W - 1) {1'b0}}, mean_prod_a[PK_RECIP_FRAC-1]};
      mean_b_s4 <= mean_prod_b[PK_SUM1_W+PK_RECIP_W-1:PK_RECIP_FRAC] +
          {{(MEAN_W - 1) {1'b0}}, mean_prod_b[PK_RECIP_FRAC-1]};
    end
  end

  // ---------------------------------------------------------------------------
  // Early thresholds: CA, GO, SO and OS
  // ---------------------------------------------------------------------------
  reg  [  MEAN_W-1:0] early_mean;
  reg  [PK_LVL_W-1:0] early_off;
  wire [  MEAN_W+1:0] early_sum;
  wire [PK_LVL_W-1:0] early_threshold;
  wire                early_a_greater;

  wire [PK_LVL_W-1:0] early_hops;
  wire [PK_LVL_W-1:0] early_dec;

  assign early_a_greater = (mean_a_s4 > mean_b_s4);

  always @(*) begin
    case (csr_mode)
      PK_MODE_GO: begin
        early_off = slot_row_full_s0 ? csr_off_go_full : csr_off_go_edge;
        if (slot_lead_use_s0 && slot_lag_use_s0) begin
          early_mean = early_a_greater ? mean_a_s4 : mean_b_s4;
        end else begin
          early_mean = slot_lead_use_s0 ? mean_a_s4 : mean_b_s4;
        end
      end
      PK_MODE_SO: begin
        early_off = slot_row_full_s0 ? csr_off_so_full : csr_off_so_edge;
        if (slot_lead_use_s0 && slot_lag_use_s0) begin
          early_mean = early_a_greater ? mean_b_s4 : mean_a_s4;
        end else begin
          early_mean = slot_lead_use_s0 ? mean_a_s4 : mean_b_s4;
        end
      end
      PK_MODE_OS: begin
        early_off  = slot_row_full_s0 ? csr_off_os_full : csr_off_os_edge;
        early_mean = {{(MEAN_W - PK_LVL_W) {1'b0}}, os_level_q};
      end
      default: begin
        early_off  = slot_row_full_s0 ? csr_off_ca_full : csr_off_ca_edge;
        early_mean = mean_a_s4;
      end
    endcase
  end

  assign early_sum = {2'b00, early_mean} + {{(MEAN_W + 2 - PK_LVL_W) {1'b0}}, early_off};
  assign early_threshold = (|early_sum[MEAN_W+1:PK_LVL_W]) ? PK_LVL_MAX : early_sum[PK_LVL_W-1:0];

  // The OS level is only certain to belong to this slot in this one cycle,
  // because the next walk may overwrite it in its first beat.
  pk_thr_hold #(
      .W    (PK_LVL_W),
      .CAP  (AT_EARLY),
      .HOPS (HOPS_EARLY),
      .DLY_W(DLY_W),
      .SLOT (PK_SLOT)
  ) u_early_hold (
      .clk        (clk),
      .rst_n      (rst_n),
      .hold_load  (thr_strobe[AT_EARLY]),
      .hold_strobe(thr_strobe),
      .hold_in    (early_threshold),
      .hold_out   (early_hops)
  );

  assign early_dec = early_hops;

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
  wire [PK_LVL_W-1:0] cens_threshold;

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


  // ---------------------------------------------------------------------------
  // Delay matching to the decision cycle
  // ---------------------------------------------------------------------------
  localparam EXC_W = PK_LVL_W + PK_DEPTH_W;

  wire [     EXC_W-1:0] exc_hops;
  wire [PK_DEPTH_W-1:0] depth_hops;
  wire [  PK_LVL_W-1:0] cens_hops;
  wire [  PK_LVL_W-1:0] exc_dec;
  wire [PK_DEPTH_W-1:0] exc_kept_dec;
  wire [PK_DEPTH_W-1:0] cen_depth_dec;
  wire [  PK_LVL_W-1:0] cens_dec;

  pk_thr_hold #(
      .W    (EXC_W),
      .CAP  (AT_EXC),
      .HOPS (HOPS_EXC),
      .DLY_W(DLY_W),
      .SLOT (PK_SLOT)
  ) u_exc_hold (
      .clk        (clk),
      .rst_n      (rst_n),
      .hold_load  (exc_valid),
      .hold_strobe(thr_strobe),
      .hold_in    ({exc_threshold, exc_kept}),
      .hold_out   (exc_hops)
  );

  pk_thr_hold #(
      .W    (PK_DEPTH_W),
      .CAP  (AT_CEN),
      .HOPS (HOPS_DEPTH),
      .DLY_W(DLY_W),
      .SLOT (PK_SLOT)
  ) u_depth_hold (
      .clk        (clk),
      .rst_n      (rst_n),
      .hold_load  (cen_valid),
      .hold_strobe(thr_strobe),
      .hold_in    (cen_depth),
      .hold_out   (depth_hops)
  );

  pk_thr_hold #(
      .W    (PK_LVL_W),
      .CAP  (AT_CENS),
      .HOPS (HOPS_CENS),
      .DLY_W(DLY_W),
      .SLOT (PK_SLOT)
  ) u_cens_hold (
      .clk        (clk),
      .rst_n      (rst_n),
      .hold_load  (thr_strobe[AT_CENS]),
      .hold_strobe(thr_strobe),
      .hold_in    (cens_threshold),
      .hold_out   (cens_hops)
  );

  assign {exc_dec, exc_kept_dec} = exc_hops;
  assign cen_depth_dec = depth_hops;
  assign cens_dec = cens_hops;

  // ---------------------------------------------------------------------------
  // Decision
  // ---------------------------------------------------------------------------
  wire [  PK_RNG_W-1:0] dec_range;
  wire [  PK_LVL_W-1:0] dec_level;
  wire                  dec_first;
  wire                  dec_last;
  wire [    PK_N_W-1:0] dec_n;
  reg  [  PK_LVL_W-1:0] dec_threshold;
  reg  [PK_DEPTH_W-1:0] dec_depth;

  assign {dec_range, dec_level, dec_first, dec_last, dec_n} = ctx_dec;

  always @(*) begin
    case (csr_mode)
      PK_MODE_ACOSD, PK_MODE_ACCAD: begin
        dec_threshold = cens_dec;
        dec_depth     = cen_depth_dec;
      end
      PK_MODE_EXC: begin
        dec_threshold = exc_dec;
        dec_depth     = exc_kept_dec;
      end
      default: begin
        dec_threshold = early_dec;
        dec_depth     = dec_n;
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thr_dec_valid <= 1'b0;
    end else begin
      thr_dec_valid <= thr_strobe[AT_DEC];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thr_dec_hit       <= 1'b0;
      thr_dec_range     <= {PK_RNG_W{1'b0}};
      thr_dec_level     <= {PK_LVL_W{1'b0}};
      thr_dec_threshold <= {PK_LVL_W{1'b0}};
      thr_dec_depth     <= {PK_DEPTH_W{1'b0}};
      thr_dec_first     <= 1'b0;
      thr_dec_last      <= 1'b0;
    end else if (thr_strobe[AT_DEC]) begin
      thr_dec_hit       <= (dec_level > dec_threshold);
      thr_dec_range     <= dec_range;
      thr_dec_level     <= dec_level;
      thr_dec_threshold <= dec_threshold;
      thr_dec_depth     <= dec_depth;
      thr_dec_first     <= dec_first;
      thr_dec_last      <= dec_last;
    end
  end

endmodule
