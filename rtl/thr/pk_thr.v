// =============================================================================
// pk_thr.v : thresholds of every mode and decision compare
// =============================================================================

module pk_thr #(
    parameter WIN_MAX = 48
) (
    clk,
    rst_n,
    csr_mode,
    csr_cmap_mode,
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
    map_valid,
    map_threshold,
    thr_dec_valid,
    thr_dec_hit,
    thr_dec_range,
    thr_dec_level,
    thr_dec_threshold,
    thr_dec_depth,
    thr_dec_first,
    thr_dec_last,
    thr_dec_map
);

  // Each module reads only a few of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "pk_defs.vh"
  `include "pk_thr_sched.vh"
  `include "pk_cmap_link.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam K_MAX = WIN_MAX / 2;
  localparam LANES = 4;
  localparam THR_F_W = WIN_MAX * PK_TAB_W;
  localparam THR_E_W = K_MAX * PK_TAB_W;

  // hops needed to reach AT_DEC
  localparam HOPS_CTX = (AT_DEC - 1) / PK_SLOT;
  localparam HOPS_EARLY = (AT_DEC - AT_EARLY - 1) / PK_SLOT;
  localparam HOPS_EXC = (AT_DEC - AT_EXC - 1) / PK_SLOT;
  localparam HOPS_DEPTH = (AT_DEC - AT_CEN - 1) / PK_SLOT;
  localparam HOPS_CENS = (AT_DEC - AT_CENS - 1) / PK_SLOT;

  // The return of a slot's tap beat, in cycles after rank_walk_first
  localparam AT_MAP = PK_TAP_LAT + PK_CMAP_LAT - PK_RANK_LAT;
  localparam HOPS_MAP = (AT_DEC - AT_MAP - 1) / PK_SLOT;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;

  input wire [PK_MODE_W-1:0] csr_mode;
  input wire [PK_CMAP_MODE_W-1:0] csr_cmap_mode;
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

  input wire map_valid;
  input wire [PK_LVL_W-1:0] map_threshold;

  output reg thr_dec_valid;
  output reg thr_dec_hit;
  output reg [PK_RNG_W-1:0] thr_dec_range;
  output reg [PK_LVL_W-1:0] thr_dec_level;
  output reg [PK_LVL_W-1:0] thr_dec_threshold;
  output reg [PK_DEPTH_W-1:0] thr_dec_depth;
  output reg thr_dec_first;
  output reg thr_dec_last;
  output reg thr_dec_map;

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

  // ---------------------------------------------------------------------------
  // CA, GO, SO and OS thresholds
  // ---------------------------------------------------------------------------
  wire [PK_LVL_W-1:0] early_threshold;
  wire [PK_LVL_W-1:0] early_hops;
  wire [PK_LVL_W-1:0] early_dec;

  pk_thr_early u_early (
      .clk                 (clk),
      .rst_n               (rst_n),
      .csr_mode            (csr_mode),
      .csr_kos             (csr_kos),
      .csr_off_ca_full     (csr_off_ca_full),
      .csr_off_go_full     (csr_off_go_full),
      .csr_off_so_full     (csr_off_so_full),
      .csr_off_os_full     (csr_off_os_full),
      .csr_off_ca_edge     (csr_off_ca_edge),
      .csr_off_go_edge     (csr_off_go_edge),
      .csr_off_so_edge     (csr_off_so_edge),
      .csr_off_os_edge     (csr_off_os_edge),
      .thr_strobe          (thr_strobe),
      .ctx_row_full        (ctx_row_full),
      .rank_walk_valid     (rank_walk_valid),
      .rank_walk_first     (rank_walk_first),
      .rank_walk_lane_valid(rank_walk_lane_valid),
      .rank_walk_rank      (rank_walk_rank),
      .rank_walk_level     (rank_walk_level),
      .rank_n              (rank_n),
      .rank_t1             (rank_t1),
      .rank_sum_lead       (rank_sum_lead),
      .rank_sum_lag        (rank_sum_lag),
      .rank_lead_use       (rank_lead_use),
      .rank_lag_use        (rank_lag_use),
      .early_threshold     (early_threshold)
  );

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
  // Censored ACOSD and ACCAD thresholds
  // ---------------------------------------------------------------------------
  wire [PK_LVL_W-1:0] cens_threshold;

  pk_thr_cens #(
      .WIN_MAX(WIN_MAX)
  ) u_cens (
      .clk            (clk),
      .rst_n          (rst_n),
      .csr_mode       (csr_mode),
      .csr_thr_full   (csr_thr_full),
      .csr_thr_edge   (csr_thr_edge),
      .thr_strobe     (thr_strobe),
      .ctx_row_full   (ctx_row_full),
      .rank_walk_first(rank_walk_first),
      .rank_x1        (rank_x1),
      .cen_valid      (cen_valid),
      .cen_depth      (cen_depth),
      .cen_xd         (cen_xd),
      .cen_s1d        (cen_s1d),
      .cen_s2d        (cen_s2d),
      .cens_threshold (cens_threshold)
  );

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
  // Map threshold return
  // ---------------------------------------------------------------------------
  // The return reaches the detector long before the CFAR threshold, so its
  // compare with the cell level and the mode decode are taken at capture and
  // only the choice between the two thresholds is left to the decision cycle.
  localparam MAP_W = 3 + PK_LVL_W;

  wire                map_capture;
  reg  [PK_LVL_W-1:0] map_level_q;
  wire                map_force;
  wire                map_greater;
  wire                map_hit;
  wire [   MAP_W-1:0] map_hops;
  wire                map_force_dec;
  wire                map_greater_dec;
  wire                map_hit_dec;
  wire [PK_LVL_W-1:0] map_threshold_dec;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_level_q <= {PK_LVL_W{1'b0}};
    end else if (rank_walk_first) begin
      map_level_q <= rank_cut_level;
    end
  end

  assign map_capture = thr_strobe[AT_MAP];
  assign map_force   = map_valid && (csr_cmap_mode == PK_CMAP_MODE_MAP);
  assign map_greater = map_valid && (csr_cmap_mode == PK_CMAP_MODE_MAX);
  assign map_hit     = (map_level_q > map_threshold);

  pk_thr_hold #(
      .W    (MAP_W),
      .CAP  (AT_MAP),
      .HOPS (HOPS_MAP),
      .DLY_W(DLY_W),
      .SLOT (PK_SLOT)
  ) u_map_hold (
      .clk        (clk),
      .rst_n      (rst_n),
      .hold_load  (map_capture),
      .hold_strobe(thr_strobe),
      .hold_in    ({map_force, map_greater, map_hit, map_threshold}),
      .hold_out   (map_hops)
  );

  assign {map_force_dec, map_greater_dec, map_hit_dec, map_threshold_dec} = map_hops;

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
  wire                  dec_load;
  wire                  dec_cfar_hit;
  wire                  dec_map_above;
  wire                  dec_map_used;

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

  // map and CFAR compares side by side
  assign dec_load      = thr_strobe[AT_DEC];
  assign dec_cfar_hit  = (dec_level > dec_threshold);
  assign dec_map_above = (map_threshold_dec > dec_threshold);
  assign dec_map_used  = map_force_dec || (map_greater_dec && dec_map_above);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thr_dec_valid <= 1'b0;
    end else begin
      thr_dec_valid <= dec_load;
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
      thr_dec_map       <= 1'b0;
    end else if (dec_load) begin
      thr_dec_hit       <= dec_map_used ? map_hit_dec : dec_cfar_hit;
      thr_dec_range     <= dec_range;
      thr_dec_level     <= dec_level;
      thr_dec_threshold <= dec_map_used ? map_threshold_dec : dec_threshold;
      thr_dec_depth     <= dec_depth;
      thr_dec_first     <= dec_first;
      thr_dec_last      <= dec_last;
      thr_dec_map       <= dec_map_used;
    end
  end

endmodule
