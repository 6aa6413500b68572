// =============================================================================
// pk_cen.v : automatic censoring, three depths per cycle
// =============================================================================

module pk_cen #(
    parameter WIN_MAX = 48
) (
    clk,
    rst_n,
    csr_mode,
    csr_dir,
    csr_p,
    csr_cen_full,
    csr_cen_edge,
    rank_walk_valid,
    rank_walk_first,
    rank_walk_last,
    rank_walk_lane_valid,
    rank_walk_rank,
    rank_walk_level,
    rank_walk_s1,
    rank_walk_s2,
    rank_n,
    rank_t1,
    rank_t2,
    rank_lead_use,
    rank_lag_use,
    cen_valid,
    cen_depth,
    cen_xd,
    cen_s1d,
    cen_s2d
);

  // The shared definitions cover every unit, so most are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // -------------------------------------------------------------------------
  // Sizes and timing
  // -------------------------------------------------------------------------
  localparam K_MAX = WIN_MAX / 2;
  localparam CEN_F_W = (WIN_MAX - 1) * PK_TAB_W;
  localparam CEN_E_W = (K_MAX - 1) * PK_TAB_W;
  localparam LANES = 4;
  localparam PAIRS = LANES - 1;
  localparam CAND_W = PK_LVL_W + PK_SUM1_W + PK_SUM2_W;
  localparam LINE_W = PAIRS + PK_N_W + PAIRS * CAND_W;
  localparam WALK_W = 3 + LANES * (1 + PK_N_W + PK_LVL_W + PK_SUM1_W + PK_SUM2_W);
  localparam TEST_LAT = 7;  // late walk beat to t_k
  localparam LINE_DEPTH = TEST_LAT - 1;  // candidates from stage 1
  localparam SWAP_STAGE = PK_SLOT;  // default moves to its second copy
  localparam OUT_STAGE = TEST_LAT + PK_SLOT;  // last beat folded in
  localparam FIRST_W = OUT_STAGE;

  input wire clk;
  input wire rst_n;
  input wire [PK_MODE_W-1:0] csr_mode;
  input wire csr_dir;
  input wire [PK_N_W-1:0] csr_p;
  input wire [CEN_F_W-1:0] csr_cen_full;
  input wire [CEN_E_W-1:0] csr_cen_edge;
  input wire rank_walk_valid;
  input wire rank_walk_first;
  // The result is timed from the first beat, because every walk has
  // exactly eight beats.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire rank_walk_last;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [LANES-1:0] rank_walk_lane_valid;
  input wire [LANES*PK_N_W-1:0] rank_walk_rank;
  input wire [LANES*PK_LVL_W-1:0] rank_walk_level;
  input wire [LANES*PK_SUM1_W-1:0] rank_walk_s1;
  input wire [LANES*PK_SUM2_W-1:0] rank_walk_s2;
  input wire [PK_N_W-1:0] rank_n;
  input wire [PK_SUM1_W-1:0] rank_t1;
  input wire [PK_SUM2_W-1:0] rank_t2;
  input wire rank_lead_use;
  input wire rank_lag_use;
  output reg cen_valid;
  output reg [PK_DEPTH_W-1:0] cen_depth;
  output reg [PK_LVL_W-1:0] cen_xd;
  output reg [PK_SUM1_W-1:0] cen_s1d;
  output reg [PK_SUM2_W-1:0] cen_s2d;

  integer              pair;
  integer              lane;
  integer              pick;

  // -------------------------------------------------------------------------
  // Row and censoring start
  // -------------------------------------------------------------------------
  wire                 cen_edge;
  wire    [PK_N_W-1:0] cen_p_half;
  wire    [PK_N_W-1:0] cen_start;
  wire                 cen_backward;
  wire                 cen_acosd;

  assign cen_edge     = !(rank_lead_use && rank_lag_use);
  assign cen_p_half   = {1'b0, csr_p[PK_N_W-1:1]} + {{(PK_N_W - 1) {1'b0}}, csr_p[0]};
  assign cen_start    = cen_edge ? cen_p_half : csr_p;
  assign cen_backward = (csr_dir == PK_DIR_BACKWARD);
  assign cen_acosd    = (csr_mode == PK_MODE_ACOSD);

  // -------------------------------------------------------------------------
  // Default depth: n forward, p_e backward
  // -------------------------------------------------------------------------
  // Taken from the walk as it passes. The backward default is also the
  // reference of every backward test.
  localparam DFLT_W = PK_DEPTH_W + CAND_W;

  reg              cen_dflt_hit;
  reg [DFLT_W-1:0] cen_dflt_in;
  reg [DFLT_W-1:0] cen_dflt_nx;
  reg [DFLT_W-1:0] cen_dflt_q;

  always @(*) begin
    cen_dflt_hit = 1'b0;
    cen_dflt_in  = {DFLT_W{1'b0}};
    for (lane = LANES - 1; lane >= 0; lane = lane - 1) begin
      if (rank_walk_valid && rank_walk_lane_valid[lane] &&
          (rank_walk_rank[lane*PK_N_W+:PK_N_W] == cen_start)) begin
        cen_dflt_hit = 1'b1;
        cen_dflt_in = {
          rank_walk_rank[lane*PK_N_W+:PK_N_W],
          rank_walk_level[lane*PK_LVL_W+:PK_LVL_W],
          rank_walk_s1[lane*PK_SUM1_W+:PK_SUM1_W],
          rank_walk_s2[lane*PK_SUM2_W+:PK_SUM2_W]
        };
      end
    end
  end

  // The two loads are exclusive, so the hold value is given explicitly to
  // keep an unknown default out of the reference of the equivalence check.
  always @(*) begin
    cen_dflt_nx = cen_dflt_q;
    if (!cen_backward && rank_walk_first) begin
      cen_dflt_nx = {rank_n, rank_walk_level[0+:PK_LVL_W], rank_t1, rank_t2};
    end else if (cen_backward && cen_dflt_hit) begin
      cen_dflt_nx = cen_dflt_in;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cen_dflt_q <= {DFLT_W{1'b0}};
    end else begin
      cen_dflt_q <= cen_dflt_nx;
    end
  end

  // -------------------------------------------------------------------------
  // Walk, one slot late
  // -------------------------------------------------------------------------
  // X(p_e) comes as late as the last beat of the walk, so the tests run on
  // a copy of the walk delayed by one slot.
  wire                       cen_late_valid;
  wire                       cen_late_first;
  wire                       cen_late_edge;
  wire [          LANES-1:0] cen_late_lane_valid;
  wire [   LANES*PK_N_W-1:0] cen_late_rank;
  wire [ LANES*PK_LVL_W-1:0] cen_late_level;
  wire [LANES*PK_SUM1_W-1:0] cen_late_sum1;
  wire [LANES*PK_SUM2_W-1:0] cen_late_sum2;
  wire [         PK_N_W-1:0] cen_late_start;

  pk_cen_delay #(
      .WIDTH(WALK_W),
      .DEPTH(PK_SLOT)
  ) u_walk (
      .clk(clk),
      .rst_n(rst_n),
      .din({
        rank_walk_valid,
        rank_walk_first,
        cen_edge,
        rank_walk_lane_valid,
        rank_walk_rank,
        rank_walk_level,
        rank_walk_s1,
        rank_walk_s2
      }),
      .dout({
        cen_late_valid,
        cen_late_first,
        cen_late_edge,
        cen_late_lane_valid,
        cen_late_rank,
        cen_late_level,
        cen_late_sum1,
        cen_late_sum2
      })
  );

  assign cen_late_start = cen_late_edge ? cen_p_half : csr_p;

  // -------------------------------------------------------------------------
  // Lanes of the late walk beat
  // -------------------------------------------------------------------------
  wire [PK_N_W-1:0] cen_rank_in[0:LANES-1];

  genvar lane_g;
  generate
    for (lane_g = 0; lane_g < LANES; lane_g = lane_g + 1) begin : g_lane_in
      assign cen_rank_in[lane_g] = cen_late_rank[lane_g*PK_N_W+:PK_N_W];
    end
  endgenerate

  // pair i tests k = rank of lane i+1 when k >= p_e
  reg [PAIRS-1:0] cen_en_in;

  always @(*) begin
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin
      cen_en_in[pair] = cen_late_valid && cen_late_lane_valid[pair+1] &&
                (cen_rank_in[pair+1] >= cen_late_start);
    end
  end

  // -------------------------------------------------------------------------
  // Stage 1: beat and reference registers
  // -------------------------------------------------------------------------
  reg [          PAIRS-1:0] cen_en_s1;
  reg                       cen_edge_s1;
  reg [   LANES*PK_N_W-1:0] cen_rank_s1;
  reg [ LANES*PK_LVL_W-1:0] cen_level_s1;
  reg [LANES*PK_SUM1_W-1:0] cen_sum1_s1;
  reg [LANES*PK_SUM2_W-1:0] cen_sum2_s1;
  reg [         DFLT_W-1:0] cen_ref_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cen_en_s1    <= {PAIRS{1'b0}};
      cen_edge_s1  <= 1'b0;
      cen_rank_s1  <= {(LANES * PK_N_W) {1'b0}};
      cen_level_s1 <= {(LANES * PK_LVL_W) {1'b0}};
      cen_sum1_s1  <= {(LANES * PK_SUM1_W) {1'b0}};
      cen_sum2_s1  <= {(LANES * PK_SUM2_W) {1'b0}};
    end else begin
      cen_en_s1    <= cen_en_in;
      cen_edge_s1  <= cen_late_edge;
      cen_rank_s1  <= cen_late_rank;
      cen_level_s1 <= cen_late_level;
      cen_sum1_s1  <= cen_late_sum1;
      cen_sum2_s1  <= cen_late_sum2;
    end
  end

  // The default of the next walk can load in the first late beat, so the
  // reference is copied in that beat and held for the whole late walk.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cen_ref_s1 <= {DFLT_W{1'b0}};
    end else if (cen_late_first) begin
      cen_ref_s1 <= cen_dflt_q;
    end
  end

  // -------------------------------------------------------------------------
  // Tests, three depths per beat
  // -------------------------------------------------------------------------
  // Forward test k takes lane i+1 as its own reference (j = k), backward
  // tests all take the held p_e row (j = p_e).
  wire [   PK_N_W-1:0] cen_ref_size_s1;
  wire [ PK_LVL_W-1:0] cen_ref_level_s1;
  wire [PK_SUM1_W-1:0] cen_ref_sum1_s1;
  wire [PK_SUM2_W-1:0] cen_ref_sum2_s1;
  wire [  PAIRS-1:0] cen_hit_s7;

  assign {cen_ref_size_s1, cen_ref_level_s1, cen_ref_sum1_s1, cen_ref_sum2_s1} = cen_ref_s1;

  genvar pair_g;
  generate
    for (pair_g = 0; pair_g < PAIRS; pair_g = pair_g + 1) begin : g_pair
      wire [   PK_N_W-1:0] pair_size_s1;
      wire [ PK_LVL_W-1:0] pair_lower_s1;
      wire [PK_SUM1_W-1:0] pair_sum1_s1;
      wire [PK_SUM2_W-1:0] pair_sum2_s1;

      assign pair_size_s1 = cen_backward ? cen_ref_size_s1 : cen_rank_s1[(pair_g+1)*PK_N_W+:PK_N_W];
      assign pair_lower_s1 = cen_backward ? cen_ref_level_s1 :
                             cen_level_s1[(pair_g+1)*PK_LVL_W+:PK_LVL_W];
      assign pair_sum1_s1  = cen_backward ? cen_ref_sum1_s1 :
                             cen_sum1_s1[(pair_g+1)*PK_SUM1_W+:PK_SUM1_W];
      assign pair_sum2_s1  = cen_backward ? cen_ref_sum2_s1 :
                             cen_sum2_s1[(pair_g+1)*PK_SUM2_W+:PK_SUM2_W];

      pk_cen_test #(
          .WIN_MAX(WIN_MAX)
      ) u_test (
          .clk         (clk),
          .rst_n       (rst_n),
          .csr_acosd   (cen_acosd),
          .csr_cen_full(csr_cen_full),
          .csr_cen_edge(csr_cen_edge),
          .cen_edge_s1 (cen_edge_s1),
          .cen_k_s1    (cen_rank_s1[(pair_g+1)*PK_N_W+:PK_N_W]),
          .cen_size_s1 (pair_size_s1),
          .cen_upper_s1(cen_level_s1[pair_g*PK_LVL_W+:PK_LVL_W]),
          .cen_lower_s1(pair_lower_s1),
          .cen_sum1_s1 (pair_sum1_s1),
          .cen_sum2_s1 (pair_sum2_s1),
          .cen_hit_s7  (cen_hit_s7[pair_g])
      );
    end
  endgenerate

  // -------------------------------------------------------------------------
  // Candidate line
  // -------------------------------------------------------------------------
  // Pair i yields lane i+1 forward (d = k) and lane i backward (d = k + 1),
  // so only three of the four lanes wait for the tests.
  wire [LINE_W-1:0] cen_line_s1;
  wire [LINE_W-1:0] cen_line_s7;
  wire              cen_shift;

  assign cen_shift = !cen_backward;

  generate
    for (pair_g = 0; pair_g < PAIRS; pair_g = pair_g + 1) begin : g_cand_in
      assign cen_line_s1[pair_g*CAND_W+:CAND_W] = cen_shift ?
                {cen_level_s1[(pair_g+1)*PK_LVL_W+:PK_LVL_W],
                 cen_sum1_s1[(pair_g+1)*PK_SUM1_W+:PK_SUM1_W],
                 cen_sum2_s1[(pair_g+1)*PK_SUM2_W+:PK_SUM2_W]} :
                {cen_level_s1[pair_g*PK_LVL_W+:PK_LVL_W],
                 cen_sum1_s1[pair_g*PK_SUM1_W+:PK_SUM1_W],
                 cen_sum2_s1[pair_g*PK_SUM2_W+:PK_SUM2_W]};
    end
  endgenerate

  assign cen_line_s1[PAIRS*CAND_W+:PK_N_W] = cen_shift ?
        cen_rank_s1[PK_N_W+:PK_N_W] : cen_rank_s1[0+:PK_N_W];
  assign cen_line_s1[PAIRS*CAND_W+PK_N_W+:PAIRS] = cen_en_s1;

  pk_cen_delay #(
      .WIDTH(LINE_W),
      .DEPTH(LINE_DEPTH)
  ) u_line (
      .clk  (clk),
      .rst_n(rst_n),
      .din  (cen_line_s1),
      .dout (cen_line_s7)
  );

  // -------------------------------------------------------------------------
  // First-beat timing
  // -------------------------------------------------------------------------
  reg [FIRST_W-1:0] cen_first_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cen_first_q <= {FIRST_W{1'b0}};
    end else begin
      cen_first_q <= {cen_first_q[FIRST_W-2:0], cen_late_first};
    end
  end

  // The next late walk reloads the reference before this slot's result is
  // formed, so the default moves to a second copy once the late walk ends.
  reg [DFLT_W-1:0] cen_dflt_hold_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cen_dflt_hold_q <= {DFLT_W{1'b0}};
    end else if (cen_first_q[SWAP_STAGE-1]) begin
      cen_dflt_hold_q <= cen_ref_s1;
    end
  end

  // -------------------------------------------------------------------------
  // Depth selection
  // -------------------------------------------------------------------------
  wire [ PAIRS-1:0] cen_en_s7;
  wire [PK_N_W-1:0] cen_rank_s7;
  wire [ PAIRS-1:0] cen_mark_s7;
  wire              cen_first_s7;
  reg               cen_found_q;
  reg               cen_take_s7;
  reg  [DFLT_W-1:0] cen_pick_s7;
  reg  [DFLT_W-1:0] cen_sel_q;

  assign cen_en_s7    = cen_line_s7[PAIRS*CAND_W+PK_N_W+:PAIRS];
  assign cen_rank_s7  = cen_line_s7[PAIRS*CAND_W+:PK_N_W];
  assign cen_first_s7 = cen_first_q[TEST_LAT-1];
  assign cen_mark_s7  = cen_backward ? (cen_en_s7 & ~cen_hit_s7) : (cen_en_s7 & cen_hit_s7);

  // forward keeps the deepest set test, backward the first clear one
  always @(*) begin
    cen_pick_s7 = {DFLT_W{1'b0}};
    if (cen_backward) begin
      for (pick = PAIRS - 1; pick >= 0; pick = pick - 1) begin
        if (cen_mark_s7[pick]) begin
          cen_pick_s7 = {cen_rank_s7 - pick[PK_N_W-1:0], cen_line_s7[pick*CAND_W+:CAND_W]};
        end
      end
      cen_take_s7 = (|cen_mark_s7) && (cen_first_s7 || !cen_found_q);
    end else begin
      for (pick = 0; pick < PAIRS; pick = pick + 1) begin
        if (cen_mark_s7[pick]) begin
          cen_pick_s7 = {cen_rank_s7 - pick[PK_N_W-1:0], cen_line_s7[pick*CAND_W+:CAND_W]};
        end
      end
      cen_take_s7 = |cen_mark_s7;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cen_found_q <= 1'b0;
      cen_sel_q   <= {DFLT_W{1'b0}};
    end else if (cen_take_s7) begin
      cen_found_q <= 1'b1;
      cen_sel_q   <= cen_pick_s7;
    end else if (cen_first_s7) begin
      cen_found_q <= 1'b0;
    end
  end

  // -------------------------------------------------------------------------
  // Result
  // -------------------------------------------------------------------------
  wire [DFLT_W-1:0] cen_result;

  assign cen_result = cen_found_q ? cen_sel_q : cen_dflt_hold_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cen_valid <= 1'b0;
      cen_depth <= {PK_DEPTH_W{1'b0}};
      cen_xd    <= {PK_LVL_W{1'b0}};
      cen_s1d   <= {PK_SUM1_W{1'b0}};
      cen_s2d   <= {PK_SUM2_W{1'b0}};
    end else begin
      cen_valid <= cen_first_q[OUT_STAGE-1];
      if (cen_first_q[OUT_STAGE-1]) begin
        {cen_depth, cen_xd, cen_s1d, cen_s2d} <= cen_result;
      end
    end
  end

endmodule
