// =============================================================================
// pk_detector_pipe_formal.sv : slot beat to decision latency proof harness
// =============================================================================

module pk_detector_pipe_formal #(
    parameter WIN_MAX = 8
) (
    input logic clk,
    input logic rst_n,

    // update beats from the sequencer
    input logic        win_upd_valid,
    input logic        win_upd_clear,
    input logic        win_upd_slot,
    input logic        win_lead_ins,
    input logic [15:0] win_lead_ins_level,
    input logic [11:0] win_lead_ins_range,
    input logic        win_lead_rem,
    input logic        win_lag_ins,
    input logic [15:0] win_lag_ins_level,
    input logic [11:0] win_lag_ins_range,
    input logic        win_lag_rem,
    input logic [11:0] win_cut_range,
    input logic [15:0] win_cut_level,
    input logic        win_cut_first,
    input logic        win_cut_last,
    input logic        win_lead_use,
    input logic        win_lag_use,
    input logic        win_take,
    input logic [15:0] ing_desc_seq,

    // configuration offered while no cell is in flight
    input logic [ 2:0] cfg_mode_in,
    input logic        cfg_dir_in,
    input logic [ 5:0] cfg_kos_in,
    input logic [ 2:0] cfg_g_in,
    input logic [15:0] cfg_scalar_in   [         12],
    input logic [19:0] cfg_cen_full_in [  WIN_MAX-1],
    input logic [19:0] cfg_thr_full_in [    WIN_MAX],
    input logic [19:0] cfg_cen_edge_in [WIN_MAX/2-1],
    input logic [19:0] cfg_thr_edge_in [  WIN_MAX/2],
    input logic [ 1:0] cfg_cmap_mode_in,

    // clutter map return, any value in any cycle
    input logic        map_valid,
    input logic [15:0] map_threshold,

    // report side
    input logic       csr_hold,
    input logic [5:0] csr_hist_bin,
    input logic       m_axis_tready
);

  `include "pk_defs.vh"

  localparam K_MAX = WIN_MAX / 2;

  // Cycles from a slot beat to its decision on the decision port
  localparam PIPE_LAT = PK_RANK_LAT + PK_THR_LAT + PK_RPT_LAT;
  localparam CELL_W = 1 + 1 + PK_RNG_W + PK_LVL_W;

  // ---------------------------------------------------------------------------
  // Reset in the first cycle only
  // ---------------------------------------------------------------------------
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb assume (rst_n == !init_q);

  // ---------------------------------------------------------------------------
  // Slot beats in flight
  // ---------------------------------------------------------------------------
  logic [       PIPE_LAT-1:0] slot_hist_q;
  logic [PIPE_LAT*CELL_W-1:0] cell_hist_q;
  wire                        pipe_empty = (slot_hist_q == '0) && !win_upd_valid;
  wire  [         CELL_W-1:0] cell_out = cell_hist_q[PIPE_LAT*CELL_W-1-:CELL_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_hist_q <= '0;
    end else begin
      slot_hist_q <= {slot_hist_q[PIPE_LAT-2:0], win_upd_slot};
    end
  end

  always_ff @(posedge clk) begin
    cell_hist_q <= {
      cell_hist_q[(PIPE_LAT-1)*CELL_W-1:0],
      win_cut_first,
      win_cut_last,
      win_cut_range,
      win_cut_level
    };
  end

  // ---------------------------------------------------------------------------
  // Sequencer protocol
  // ---------------------------------------------------------------------------
  always_comb begin
    if (win_upd_clear)
      assume (win_upd_valid && !win_upd_slot && !win_lead_ins && !win_lag_ins &&
                               !win_lead_rem && !win_lag_rem);
    if (win_upd_slot) assume (win_upd_valid && slot_hist_q[PK_SLOT-2:0] == '0);
    if (win_upd_valid && !win_upd_clear && !win_upd_slot) begin
      assume (win_lag_ins && !win_lead_ins && !win_lead_rem && !win_lag_rem);
    end
    if (win_upd_slot) assume ((win_lead_use || win_lag_use) && win_lag_use == win_lag_ins);
    if (!win_upd_slot) assume (!win_lead_use && !win_lag_use && !win_cut_first && !win_cut_last);
    if (win_lead_rem) assume (win_lead_use && win_lead_ins);
    if (win_lag_rem) assume (win_upd_slot && !win_cut_first);
    if (!win_upd_valid) assume (!win_lead_ins && !win_lag_ins && !win_lead_rem && !win_lag_rem);
    if (win_take) assume (pipe_empty);
  end

  // ---------------------------------------------------------------------------
  // Active configuration, loaded only while no cell is in flight
  // ---------------------------------------------------------------------------
  logic [     PK_MODE_W-1:0] csr_mode;
  logic [               1:0] csr_cmap_mode;
  logic                      csr_dir;
  logic [        PK_N_W-1:0] csr_kos;
  logic [        PK_G_W-1:0] csr_g;
  logic [              15:0] cfg_scalar_q                 [       12];
  logic [              19:0] cfg_cen_full_q               [WIN_MAX-1];
  logic [              19:0] cfg_thr_full_q               [  WIN_MAX];
  logic [              19:0] cfg_cen_edge_q               [  K_MAX-1];
  logic [              19:0] cfg_thr_edge_q               [    K_MAX];
  logic [(WIN_MAX-1)*20-1:0] csr_cen_full;
  logic [    WIN_MAX*20-1:0] csr_thr_full;
  logic [  (K_MAX-1)*20-1:0] csr_cen_edge;
  logic [      K_MAX*20-1:0] csr_thr_edge;

  // At WIN_MAX = 8 the only legal window is N = 8 with p = 4.
  wire  [        PK_N_W-1:0] csr_n = PK_N_W'(WIN_MAX);
  wire  [        PK_N_W-1:0] csr_p = PK_N_W'(WIN_MAX / 2);

  always_ff @(posedge clk) begin
    if (pipe_empty) begin
      csr_mode       <= cfg_mode_in;
      csr_cmap_mode  <= cfg_cmap_mode_in;
      csr_dir        <= cfg_dir_in;
      csr_kos        <= cfg_kos_in;
      csr_g          <= cfg_g_in;
      cfg_scalar_q   <= cfg_scalar_in;
      cfg_cen_full_q <= cfg_cen_full_in;
      cfg_thr_full_q <= cfg_thr_full_in;
      cfg_cen_edge_q <= cfg_cen_edge_in;
      cfg_thr_edge_q <= cfg_thr_edge_in;
    end
  end

  always_comb begin
    assume (csr_mode <= PK_MODE_EXC);
    assume (csr_kos >= WIN_MAX / 2 && csr_kos <= WIN_MAX);
    assume (csr_g <= PK_G_MAX);
  end

  genvar e;
  generate
    for (e = 0; e < WIN_MAX - 1; e = e + 1) begin : g_cen_full
      assign csr_cen_full[e*20+:20] = cfg_cen_full_q[e];
    end
    for (e = 0; e < WIN_MAX; e = e + 1) begin : g_thr_full
      assign csr_thr_full[e*20+:20] = cfg_thr_full_q[e];
    end
    for (e = 0; e < K_MAX - 1; e = e + 1) begin : g_cen_edge
      assign csr_cen_edge[e*20+:20] = cfg_cen_edge_q[e];
    end
    for (e = 0; e < K_MAX; e = e + 1) begin : g_thr_edge
      assign csr_thr_edge[e*20+:20] = cfg_thr_edge_q[e];
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Downstream units
  // ---------------------------------------------------------------------------
  logic                      rpt_busy;
  logic                      rank_walk_valid;
  logic                      rank_walk_first;
  logic                      rank_walk_last;
  logic [               3:0] rank_walk_lane_valid;
  logic [      4*PK_N_W-1:0] rank_walk_rank;
  logic [    4*PK_LVL_W-1:0] rank_walk_level;
  logic [   4*PK_SUM1_W-1:0] rank_walk_s1;
  logic [   4*PK_SUM2_W-1:0] rank_walk_s2;
  logic [        PK_N_W-1:0] rank_n;
  logic [     PK_SUM1_W-1:0] rank_t1;
  logic [     PK_SUM2_W-1:0] rank_t2;
  logic [     PK_SUM1_W-1:0] rank_sum_lead;
  logic [     PK_SUM1_W-1:0] rank_sum_lag;
  logic [      PK_LVL_W-1:0] rank_x1;
  logic [      PK_RNG_W-1:0] rank_cut_range;
  logic [      PK_LVL_W-1:0] rank_cut_level;
  logic                      rank_cut_first;
  logic                      rank_cut_last;
  logic                      rank_lead_use;
  logic                      rank_lag_use;
  logic [K_MAX*PK_LVL_W-1:0] rank_lead_level;
  logic [         K_MAX-1:0] rank_lead_valid;
  logic [K_MAX*PK_LVL_W-1:0] rank_lag_level;
  logic [         K_MAX-1:0] rank_lag_valid;

  logic                      cen_valid;
  logic [    PK_DEPTH_W-1:0] cen_depth;
  logic [      PK_LVL_W-1:0] cen_xd;
  logic [     PK_SUM1_W-1:0] cen_s1d;
  logic [     PK_SUM2_W-1:0] cen_s2d;
  logic                      exc_valid;
  logic [      PK_LVL_W-1:0] exc_threshold;
  logic [    PK_DEPTH_W-1:0] exc_kept;

  logic                      thr_dec_valid;
  logic                      thr_dec_hit;
  logic [      PK_RNG_W-1:0] thr_dec_range;
  logic [      PK_LVL_W-1:0] thr_dec_level;
  logic [      PK_LVL_W-1:0] thr_dec_threshold;
  logic [    PK_DEPTH_W-1:0] thr_dec_depth;
  logic                      thr_dec_first;
  logic                      thr_dec_last;
  logic                      thr_dec_map;

  logic                      dec_valid;
  logic                      dec_hit;
  logic [      PK_RNG_W-1:0] dec_range;
  logic [      PK_LVL_W-1:0] dec_level;
  logic [      PK_LVL_W-1:0] dec_threshold;
  logic [    PK_DEPTH_W-1:0] dec_depth;
  logic                      dec_first;
  logic                      dec_last;
  logic [      PK_SEQ_W-1:0] dec_seq;

  /* verilator lint_off PINCONNECTEMPTY */
  pk_rank #(
      .WIN_MAX(WIN_MAX)
  ) u_rank (
      .clk                 (clk),
      .rst_n               (rst_n),
      .csr_n               (csr_n),
      .win_upd_valid       (win_upd_valid),
      .win_upd_clear       (win_upd_clear),
      .win_upd_slot        (win_upd_slot),
      .win_lead_ins        (win_lead_ins),
      .win_lead_ins_level  (win_lead_ins_level),
      .win_lead_ins_range  (win_lead_ins_range),
      .win_lead_rem        (win_lead_rem),
      .win_lag_ins         (win_lag_ins),
      .win_lag_ins_level   (win_lag_ins_level),
      .win_lag_ins_range   (win_lag_ins_range),
      .win_lag_rem         (win_lag_rem),
      .win_cut_range       (win_cut_range),
      .win_cut_level       (win_cut_level),
      .win_cut_first       (win_cut_first),
      .win_cut_last        (win_cut_last),
      .win_lead_use        (win_lead_use),
      .win_lag_use         (win_lag_use),
      .rank_walk_valid     (rank_walk_valid),
      .rank_walk_first     (rank_walk_first),
      .rank_walk_last      (rank_walk_last),
      .rank_walk_lane_valid(rank_walk_lane_valid),
      .rank_walk_rank      (rank_walk_rank),
      .rank_walk_level     (rank_walk_level),
      .rank_walk_s1        (rank_walk_s1),
      .rank_walk_s2        (rank_walk_s2),
      .rank_n              (rank_n),
      .rank_t1             (rank_t1),
      .rank_t2             (rank_t2),
      .rank_sum_lead       (rank_sum_lead),
      .rank_sum_lag        (rank_sum_lag),
      .rank_x1             (rank_x1),
      .rank_cut_range      (rank_cut_range),
      .rank_cut_level      (rank_cut_level),
      .rank_cut_first      (rank_cut_first),
      .rank_cut_last       (rank_cut_last),
      .rank_lead_use       (rank_lead_use),
      .rank_lag_use        (rank_lag_use),
      .rank_lead_level     (rank_lead_level),
      .rank_lead_valid     (rank_lead_valid),
      .rank_lag_level      (rank_lag_level),
      .rank_lag_valid      (rank_lag_valid)
  );

  pk_cen #(
      .WIN_MAX(WIN_MAX)
  ) u_cen (
      .clk                 (clk),
      .rst_n               (rst_n),
      .csr_mode            (csr_mode),
      .csr_dir             (csr_dir),
      .csr_p               (csr_p),
      .csr_cen_full        (csr_cen_full),
      .csr_cen_edge        (csr_cen_edge),
      .rank_walk_valid     (rank_walk_valid),
      .rank_walk_first     (rank_walk_first),
      .rank_walk_last      (rank_walk_last),
      .rank_walk_lane_valid(rank_walk_lane_valid),
      .rank_walk_rank      (rank_walk_rank),
      .rank_walk_level     (rank_walk_level),
      .rank_walk_s1        (rank_walk_s1),
      .rank_walk_s2        (rank_walk_s2),
      .rank_n              (rank_n),
      .rank_t1             (rank_t1),
      .rank_t2             (rank_t2),
      .rank_lead_use       (rank_lead_use),
      .rank_lag_use        (rank_lag_use),
      .cen_valid           (cen_valid),
      .cen_depth           (cen_depth),
      .cen_xd              (cen_xd),
      .cen_s1d             (cen_s1d),
      .cen_s2d             (cen_s2d)
  );

  pk_exc #(
      .WIN_MAX(WIN_MAX)
  ) u_exc (
      .clk               (clk),
      .rst_n             (rst_n),
      .csr_exc_c0_full   (cfg_scalar_q[4]),
      .csr_exc_gamma_full(cfg_scalar_q[5]),
      .csr_exc_c0_edge   (cfg_scalar_q[10]),
      .csr_exc_gamma_edge(cfg_scalar_q[11]),
      .rank_walk_first   (rank_walk_first),
      .rank_cut_first    (rank_cut_first),
      .rank_lead_use     (rank_lead_use),
      .rank_lag_use      (rank_lag_use),
      .rank_lead_level   (rank_lead_level),
      .rank_lead_valid   (rank_lead_valid),
      .rank_lag_level    (rank_lag_level),
      .rank_lag_valid    (rank_lag_valid),
      .exc_valid         (exc_valid),
      .exc_threshold     (exc_threshold),
      .exc_kept          (exc_kept)
  );

  pk_thr #(
      .WIN_MAX(WIN_MAX)
  ) u_thr (
      .clk                 (clk),
      .rst_n               (rst_n),
      .csr_mode            (csr_mode),
      .csr_kos             (csr_kos),
      .csr_cmap_mode       (csr_cmap_mode),
      .csr_off_ca_full     (cfg_scalar_q[0]),
      .csr_off_go_full     (cfg_scalar_q[1]),
      .csr_off_so_full     (cfg_scalar_q[2]),
      .csr_off_os_full     (cfg_scalar_q[3]),
      .csr_off_ca_edge     (cfg_scalar_q[6]),
      .csr_off_go_edge     (cfg_scalar_q[7]),
      .csr_off_so_edge     (cfg_scalar_q[8]),
      .csr_off_os_edge     (cfg_scalar_q[9]),
      .csr_thr_full        (csr_thr_full),
      .csr_thr_edge        (csr_thr_edge),
      .rank_walk_valid     (rank_walk_valid),
      .rank_walk_first     (rank_walk_first),
      .rank_walk_lane_valid(rank_walk_lane_valid),
      .rank_walk_rank      (rank_walk_rank),
      .rank_walk_level     (rank_walk_level),
      .rank_n              (rank_n),
      .rank_t1             (rank_t1),
      .rank_sum_lead       (rank_sum_lead),
      .rank_sum_lag        (rank_sum_lag),
      .rank_x1             (rank_x1),
      .rank_cut_range      (rank_cut_range),
      .rank_cut_level      (rank_cut_level),
      .rank_cut_first      (rank_cut_first),
      .rank_cut_last       (rank_cut_last),
      .rank_lead_use       (rank_lead_use),
      .rank_lag_use        (rank_lag_use),
      .cen_valid           (cen_valid),
      .cen_depth           (cen_depth),
      .cen_xd              (cen_xd),
      .cen_s1d             (cen_s1d),
      .cen_s2d             (cen_s2d),
      .exc_valid           (exc_valid),
      .exc_threshold       (exc_threshold),
      .exc_kept            (exc_kept),
      .map_valid           (map_valid),
      .map_threshold       (map_threshold),
      .thr_dec_valid       (thr_dec_valid),
      .thr_dec_hit         (thr_dec_hit),
      .thr_dec_range       (thr_dec_range),
      .thr_dec_level       (thr_dec_level),
      .thr_dec_threshold   (thr_dec_threshold),
      .thr_dec_depth       (thr_dec_depth),
      .thr_dec_first       (thr_dec_first),
      .thr_dec_last        (thr_dec_last),
      .thr_dec_map         (thr_dec_map)
  );

  pk_rpt #(
      .WIN_MAX(WIN_MAX)
  ) u_rpt (
      .clk              (clk),
      .rst_n            (rst_n),
      .csr_hold         (csr_hold),
      .csr_mode         (csr_mode),
      .csr_hist_bin     (csr_hist_bin),
      .win_take         (win_take),
      .ing_desc_seq     (ing_desc_seq),
      .ing_desc_time    (64'd0),
      .ing_desc_azim    (16'd0),
      .ing_desc_flags   (16'd0),
      .thr_dec_valid    (thr_dec_valid),
      .thr_dec_hit      (thr_dec_hit),
      .thr_dec_range    (thr_dec_range),
      .thr_dec_level    (thr_dec_level),
      .thr_dec_threshold(thr_dec_threshold),
      .thr_dec_depth    (thr_dec_depth),
      .thr_dec_first    (thr_dec_first),
      .thr_dec_last     (thr_dec_last),
      .thr_dec_map      (thr_dec_map),
      .dec_valid        (dec_valid),
      .dec_hit          (dec_hit),
      .dec_range        (dec_range),
      .dec_level        (dec_level),
      .dec_threshold    (dec_threshold),
      .dec_depth        (dec_depth),
      .dec_first        (dec_first),
      .dec_last         (dec_last),
      .dec_seq          (dec_seq),
      .m_axis_tvalid    (),
      .m_axis_tready    (m_axis_tready),
      .m_axis_tdata     (),
      .m_axis_tlast     (),
      .rpt_sweep_done   (),
      .rpt_busy         (rpt_busy),
      .rpt_evt_drop     (),
      .rpt_evt_sum_lost (),
      .rpt_hist_data    (),
      .rpt_sum_seq      (),
      .rpt_sum_time     (),
      .rpt_sum_azim     (),
      .rpt_sum_cells    (),
      .rpt_sum_dets     (),
      .rpt_sum_drops    (),
      .rpt_sum_flags    (),
      .rpt_held         ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic last_dec_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_dec_q <= 1'b0;
    end else begin
      last_dec_q <= dec_valid && dec_last;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // one decision per slot beat, a fixed time later, carrying its cell
      a_dec_slot : assert (dec_valid == slot_hist_q[PIPE_LAT-1]);
      if (dec_valid) begin
        a_dec_cell : assert ({dec_first, dec_last, dec_range, dec_level} == cell_out);
      end

      // the report side hands the detector back the cycle after the last
      // decision, as the schedule proof assumes
      if (last_dec_q) a_busy_clear : assert (!rpt_busy);
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_two_decisions : cover (dec_valid && slot_hist_q[PIPE_LAT-1-PK_SLOT]);
      c_edge_decision : cover (dec_valid && dec_last && csr_mode == PK_MODE_ACCAD);
      c_map_decision : cover (thr_dec_valid && thr_dec_map);
    end
  end

endmodule
