// =============================================================================
// pk_thr_early.v : CA, GO, SO and OS thresholds
// =============================================================================

module pk_thr_early (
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
    thr_strobe,
    ctx_row_full,
    rank_walk_valid,
    rank_walk_first,
    rank_walk_lane_valid,
    rank_walk_rank,
    rank_walk_level,
    rank_n,
    rank_t1,
    rank_sum_lead,
    rank_sum_lag,
    rank_lead_use,
    rank_lag_use,
    early_threshold
);

  // Each module reads only a few of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "pk_defs.vh"
  `include "pk_thr_sched.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LANES = 4;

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

  // Only the taps of this path's stages are read from the shared strobe line
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [DLY_W-1:0] thr_strobe;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire ctx_row_full;

  input wire rank_walk_valid;
  input wire rank_walk_first;
  input wire [LANES-1:0] rank_walk_lane_valid;
  input wire [LANES*PK_N_W-1:0] rank_walk_rank;
  input wire [LANES*PK_LVL_W-1:0] rank_walk_level;
  input wire [PK_N_W-1:0] rank_n;
  input wire [PK_SUM1_W-1:0] rank_t1;
  input wire [PK_SUM1_W-1:0] rank_sum_lead;
  input wire [PK_SUM1_W-1:0] rank_sum_lag;
  input wire rank_lead_use;
  input wire rank_lag_use;

  output wire [PK_LVL_W-1:0] early_threshold;

  // ---------------------------------------------------------------------------
  // Slot operands
  // ---------------------------------------------------------------------------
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
  // Threshold
  // ---------------------------------------------------------------------------
  reg  [  MEAN_W-1:0] early_mean;
  reg  [PK_LVL_W-1:0] early_off;
  wire [  MEAN_W+1:0] early_sum;
  wire                early_a_greater;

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

endmodule
