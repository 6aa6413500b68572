// =============================================================================
// pk_cfar.v : Papakura-CFAR detector top level
// =============================================================================

module pk_cfar #(
    parameter WIN_MAX   = 48,
    parameter BUF_DEPTH = 4096
) (
    input wire clk,
    input wire rst_n,

    // sample input
    input  wire        s_axis_tvalid,
    output wire        s_axis_tready,
    input  wire [47:0] s_axis_tdata,
    input  wire        s_axis_tuser,
    input  wire        s_axis_tlast,

    // time base
    input wire        trig,
    input wire [63:0] timebase,

    // APB4
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [11:0] paddr,
    input  wire [31:0] pwdata,
    input  wire [ 3:0] pstrb,
    input  wire [ 2:0] pprot,
    output wire [31:0] prdata,
    output wire        pready,
    output wire        pslverr,

    // decisions
    output wire        dec_valid,
    output wire        dec_hit,
    output wire [11:0] dec_range,
    output wire [15:0] dec_level,
    output wire [15:0] dec_threshold,
    output wire [ 5:0] dec_depth,
    output wire        dec_first,
    output wire        dec_last,
    output wire [15:0] dec_seq,

    // clutter map tap
    output wire        tap_valid,
    output wire [11:0] tap_range,
    output wire [15:0] tap_level,
    output wire        tap_first,
    output wire        tap_last,
    output wire [12:0] tap_len,
    output wire [ 4:0] tap_m,
    output wire [15:0] tap_azim,
    output wire [15:0] tap_seq,
    output wire        tap_short,
    output wire        tap_lost,

    // clutter map return
    input wire        map_valid,
    input wire [15:0] map_threshold,

    // reports
    output wire        m_axis_tvalid,
    input  wire        m_axis_tready,
    output wire [63:0] m_axis_tdata,
    output wire        m_axis_tlast,

    output wire irq
);

  `include "pk_defs.vh"
  `include "pk_cmap_link.vh"

  // -------------------------------------------------------------------------
  // Derived sizes
  // -------------------------------------------------------------------------
  localparam K_MAX = WIN_MAX / 2;
  localparam ADDR_W = (BUF_DEPTH > 1) ? $clog2(BUF_DEPTH) : 1;
  localparam L_MIN = ((2 * (PK_G_MAX + K_MAX) + 1 + 7) / 8) * 8;
  localparam CEN_F_W = (WIN_MAX - 1) * PK_TAB_W;
  localparam THR_F_W = WIN_MAX * PK_TAB_W;
  localparam CEN_E_W = (K_MAX - 1) * PK_TAB_W;
  localparam THR_E_W = K_MAX * PK_TAB_W;

  // -------------------------------------------------------------------------
  // Reset
  // -------------------------------------------------------------------------
  wire rst_sync_n;

  pk_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n    (rst_n),
      .rst_n_out(rst_sync_n)
  );

  // -------------------------------------------------------------------------
  // Register outputs
  // -------------------------------------------------------------------------
  wire                      csr_enable;
  wire [        PK_M_W-1:0] csr_ing_m;
  wire                      csr_ing_tag;
  wire [      PK_LEN_W-1:0] csr_len;
  wire                      csr_hold;

  wire [     PK_MODE_W-1:0] csr_mode;
  wire                      csr_dir;
  wire [        PK_N_W-1:0] csr_n;
  wire [        PK_N_W-1:0] csr_p;
  wire [        PK_N_W-1:0] csr_kos;
  wire [        PK_G_W-1:0] csr_g;
  wire [PK_CMAP_MODE_W-1:0] csr_cmap_mode;

  wire [      PK_LVL_W-1:0] csr_off_ca_full;
  wire [      PK_LVL_W-1:0] csr_off_go_full;
  wire [      PK_LVL_W-1:0] csr_off_so_full;
  wire [      PK_LVL_W-1:0] csr_off_os_full;
  wire [      PK_LVL_W-1:0] csr_exc_c0_full;
  wire [      PK_LVL_W-1:0] csr_exc_gamma_full;
  wire [      PK_LVL_W-1:0] csr_off_ca_edge;
  wire [      PK_LVL_W-1:0] csr_off_go_edge;
  wire [      PK_LVL_W-1:0] csr_off_so_edge;
  wire [      PK_LVL_W-1:0] csr_off_os_edge;
  wire [      PK_LVL_W-1:0] csr_exc_c0_edge;
  wire [      PK_LVL_W-1:0] csr_exc_gamma_edge;

  wire [       CEN_F_W-1:0] csr_cen_full;
  wire [       THR_F_W-1:0] csr_thr_full;
  wire [       CEN_E_W-1:0] csr_cen_edge;
  wire [       THR_E_W-1:0] csr_thr_edge;

  wire [    PK_DEPTH_W-1:0] csr_hist_bin;

  // -------------------------------------------------------------------------
  // Ingest outputs
  // -------------------------------------------------------------------------
  wire                      ing_desc_valid;
  wire [      PK_LEN_W-1:0] ing_desc_len;
  // bank of the ready group, read only by the bound checkers
  /* verilator lint_off UNUSEDSIGNAL */
  wire                      ing_desc_bank;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [        PK_M_W-1:0] ing_desc_m;
  wire [     PK_TIME_W-1:0] ing_desc_time;
  wire [       PK_AZ_W-1:0] ing_desc_azim;
  wire [      PK_SEQ_W-1:0] ing_desc_seq;
  wire [    PK_FLAGS_W-1:0] ing_desc_flags;
  wire                      ing_desc_tag;
  wire [      PK_POW_W-1:0] ing_rd_data;
  wire                      ing_group_start;
  wire                      ing_tag_drop;
  wire                      ing_banks_free;
  wire [               3:0] ing_bank_state;
  wire                      ing_evt_group;
  wire                      ing_evt_overrun;
  wire                      ing_evt_proto;
  wire                      ing_evt_length;

  // -------------------------------------------------------------------------
  // Sequencer outputs
  // -------------------------------------------------------------------------
  wire                      win_take;
  wire                      win_release;
  wire                      win_idle;
  wire                      win_rd_en;
  wire [        ADDR_W-1:0] win_rd_addr;
  wire                      win_upd_valid;
  wire                      win_upd_clear;
  wire                      win_upd_slot;
  wire                      win_lead_ins;
  wire [      PK_LVL_W-1:0] win_lead_ins_level;
  wire [      PK_RNG_W-1:0] win_lead_ins_range;
  wire                      win_lead_rem;
  wire                      win_lag_ins;
  wire [      PK_LVL_W-1:0] win_lag_ins_level;
  wire [      PK_RNG_W-1:0] win_lag_ins_range;
  wire                      win_lag_rem;
  wire [      PK_RNG_W-1:0] win_cut_range;
  wire [      PK_LVL_W-1:0] win_cut_level;
  wire                      win_cut_first;
  wire                      win_cut_last;
  wire                      win_lead_use;
  wire                      win_lag_use;

  // -------------------------------------------------------------------------
  // Ranking outputs
  // -------------------------------------------------------------------------
  wire                      rank_walk_valid;
  wire                      rank_walk_first;
  wire                      rank_walk_last;
  wire [             4-1:0] rank_walk_lane_valid;
  wire [      4*PK_N_W-1:0] rank_walk_rank;
  wire [    4*PK_LVL_W-1:0] rank_walk_level;
  wire [   4*PK_SUM1_W-1:0] rank_walk_s1;
  wire [   4*PK_SUM2_W-1:0] rank_walk_s2;
  wire [        PK_N_W-1:0] rank_n;
  wire [     PK_SUM1_W-1:0] rank_t1;
  wire [     PK_SUM2_W-1:0] rank_t2;
  wire [     PK_SUM1_W-1:0] rank_sum_lead;
  wire [     PK_SUM1_W-1:0] rank_sum_lag;
  wire [      PK_LVL_W-1:0] rank_x1;
  wire [      PK_RNG_W-1:0] rank_cut_range;
  wire [      PK_LVL_W-1:0] rank_cut_level;
  wire                      rank_cut_first;
  wire                      rank_cut_last;
  wire                      rank_lead_use;
  wire                      rank_lag_use;
  wire [K_MAX*PK_LVL_W-1:0] rank_lead_level;
  wire [         K_MAX-1:0] rank_lead_valid;
  wire [K_MAX*PK_LVL_W-1:0] rank_lag_level;
  wire [         K_MAX-1:0] rank_lag_valid;

  // -------------------------------------------------------------------------
  // Censoring, excision and threshold outputs
  // -------------------------------------------------------------------------
  wire                      cen_valid;
  wire [    PK_DEPTH_W-1:0] cen_depth;
  wire [      PK_LVL_W-1:0] cen_xd;
  wire [     PK_SUM1_W-1:0] cen_s1d;
  wire [     PK_SUM2_W-1:0] cen_s2d;

  wire                      exc_valid;
  wire [      PK_LVL_W-1:0] exc_threshold;
  wire [    PK_DEPTH_W-1:0] exc_kept;

  wire                      thr_dec_valid;
  wire                      thr_dec_hit;
  wire [      PK_RNG_W-1:0] thr_dec_range;
  wire [      PK_LVL_W-1:0] thr_dec_level;
  wire [      PK_LVL_W-1:0] thr_dec_threshold;
  wire [    PK_DEPTH_W-1:0] thr_dec_depth;
  wire                      thr_dec_first;
  wire                      thr_dec_last;
  wire                      thr_dec_map;

  // -------------------------------------------------------------------------
  // Report outputs
  // -------------------------------------------------------------------------
  wire                      rpt_sweep_done;
  wire                      rpt_busy;
  wire                      rpt_evt_drop;
  wire                      rpt_evt_sum_lost;
  wire [              31:0] rpt_hist_data;
  wire [      PK_SEQ_W-1:0] rpt_sum_seq;
  wire [     PK_TIME_W-1:0] rpt_sum_time;
  wire [       PK_AZ_W-1:0] rpt_sum_azim;
  wire [      PK_LEN_W-1:0] rpt_sum_cells;
  wire [      PK_LEN_W-1:0] rpt_sum_dets;
  wire [              15:0] rpt_sum_drops;
  wire [    PK_FLAGS_W-1:0] rpt_sum_flags;
  wire                      rpt_held;

  // -------------------------------------------------------------------------
  // Ingest
  // -------------------------------------------------------------------------
  pk_ing #(
      .BUF_DEPTH(BUF_DEPTH),
      .L_MIN    (L_MIN)
  ) u_ing (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .s_axis_tvalid  (s_axis_tvalid),
      .s_axis_tready  (s_axis_tready),
      .s_axis_tdata   (s_axis_tdata),
      .s_axis_tuser   (s_axis_tuser),
      .s_axis_tlast   (s_axis_tlast),
      .trig           (trig),
      .timebase       (timebase),
      .csr_enable     (csr_enable),
      .csr_ing_m      (csr_ing_m),
      .csr_ing_tag    (csr_ing_tag),
      .csr_len        (csr_len),
      .win_take       (win_take),
      .win_release    (win_release),
      .win_rd_en      (win_rd_en),
      .win_rd_addr    (win_rd_addr),
      .ing_desc_valid (ing_desc_valid),
      .ing_desc_bank  (ing_desc_bank),
      .ing_desc_len   (ing_desc_len),
      .ing_desc_m     (ing_desc_m),
      .ing_desc_time  (ing_desc_time),
      .ing_desc_azim  (ing_desc_azim),
      .ing_desc_seq   (ing_desc_seq),
      .ing_desc_flags (ing_desc_flags),
      .ing_desc_tag   (ing_desc_tag),
      .ing_rd_data    (ing_rd_data),
      .ing_group_start(ing_group_start),
      .ing_tag_drop   (ing_tag_drop),
      .ing_banks_free (ing_banks_free),
      .ing_bank_state (ing_bank_state),
      .ing_evt_group  (ing_evt_group),
      .ing_evt_overrun(ing_evt_overrun),
      .ing_evt_proto  (ing_evt_proto),
      .ing_evt_length (ing_evt_length)
  );

  // -------------------------------------------------------------------------
  // Sequencer and log2 converter
  // -------------------------------------------------------------------------
  pk_win #(
      .WIN_MAX  (WIN_MAX),
      .BUF_DEPTH(BUF_DEPTH)
  ) u_win (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .csr_n             (csr_n),
      .csr_g             (csr_g),
      .ing_desc_valid    (ing_desc_valid),
      .ing_desc_len      (ing_desc_len),
      .ing_rd_data       (ing_rd_data),
      .rpt_busy          (rpt_busy),
      .win_take          (win_take),
      .win_release       (win_release),
      .win_idle          (win_idle),
      .win_rd_en         (win_rd_en),
      .win_rd_addr       (win_rd_addr),
      .win_upd_valid     (win_upd_valid),
      .win_upd_clear     (win_upd_clear),
      .win_upd_slot      (win_upd_slot),
      .win_lead_ins      (win_lead_ins),
      .win_lead_ins_level(win_lead_ins_level),
      .win_lead_ins_range(win_lead_ins_range),
      .win_lead_rem      (win_lead_rem),
      .win_lag_ins       (win_lag_ins),
      .win_lag_ins_level (win_lag_ins_level),
      .win_lag_ins_range (win_lag_ins_range),
      .win_lag_rem       (win_lag_rem),
      .win_cut_range     (win_cut_range),
      .win_cut_level     (win_cut_level),
      .win_cut_first     (win_cut_first),
      .win_cut_last      (win_cut_last),
      .win_lead_use      (win_lead_use),
      .win_lag_use       (win_lag_use)
  );

  // -------------------------------------------------------------------------
  // Clutter map tap
  // -------------------------------------------------------------------------
  pk_win_tap u_tap (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .win_take      (win_take),
      .ing_desc_len  (ing_desc_len),
      .ing_desc_m    (ing_desc_m),
      .ing_desc_azim (ing_desc_azim),
      .ing_desc_seq  (ing_desc_seq),
      .ing_desc_flags(ing_desc_flags),
      .win_upd_slot  (win_upd_slot),
      .win_cut_range (win_cut_range),
      .win_cut_level (win_cut_level),
      .win_cut_first (win_cut_first),
      .win_cut_last  (win_cut_last),
      .tap_valid     (tap_valid),
      .tap_range     (tap_range),
      .tap_level     (tap_level),
      .tap_first     (tap_first),
      .tap_last      (tap_last),
      .tap_len       (tap_len),
      .tap_m         (tap_m),
      .tap_azim      (tap_azim),
      .tap_seq       (tap_seq),
      .tap_short     (tap_short),
      .tap_lost      (tap_lost)
  );

  // -------------------------------------------------------------------------
  // Ranking
  // -------------------------------------------------------------------------
  pk_rank #(
      .WIN_MAX(WIN_MAX)
  ) u_rank (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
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

  // -------------------------------------------------------------------------
  // Censoring
  // -------------------------------------------------------------------------
  pk_cen #(
      .WIN_MAX(WIN_MAX)
  ) u_cen (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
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

  // -------------------------------------------------------------------------
  // Excision
  // -------------------------------------------------------------------------
  pk_exc #(
      .WIN_MAX(WIN_MAX)
  ) u_exc (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .csr_exc_c0_full   (csr_exc_c0_full),
      .csr_exc_gamma_full(csr_exc_gamma_full),
      .csr_exc_c0_edge   (csr_exc_c0_edge),
      .csr_exc_gamma_edge(csr_exc_gamma_edge),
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

  // -------------------------------------------------------------------------
  // Thresholds and decision
  // -------------------------------------------------------------------------
  pk_thr #(
      .WIN_MAX(WIN_MAX)
  ) u_thr (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .csr_mode            (csr_mode),
      .csr_cmap_mode       (csr_cmap_mode),
      .csr_kos             (csr_kos),
      .csr_off_ca_full     (csr_off_ca_full),
      .csr_off_go_full     (csr_off_go_full),
      .csr_off_so_full     (csr_off_so_full),
      .csr_off_os_full     (csr_off_os_full),
      .csr_off_ca_edge     (csr_off_ca_edge),
      .csr_off_go_edge     (csr_off_go_edge),
      .csr_off_so_edge     (csr_off_so_edge),
      .csr_off_os_edge     (csr_off_os_edge),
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

  // -------------------------------------------------------------------------
  // Reports
  // -------------------------------------------------------------------------
  pk_rpt #(
      .WIN_MAX(WIN_MAX)
  ) u_rpt (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .csr_hold         (csr_hold),
      .csr_mode         (csr_mode),
      .csr_hist_bin     (csr_hist_bin),
      .win_take         (win_take),
      .ing_desc_seq     (ing_desc_seq),
      .ing_desc_time    (ing_desc_time),
      .ing_desc_azim    (ing_desc_azim),
      .ing_desc_flags   (ing_desc_flags),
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
      .m_axis_tvalid    (m_axis_tvalid),
      .m_axis_tready    (m_axis_tready),
      .m_axis_tdata     (m_axis_tdata),
      .m_axis_tlast     (m_axis_tlast),
      .rpt_sweep_done   (rpt_sweep_done),
      .rpt_busy         (rpt_busy),
      .rpt_evt_drop     (rpt_evt_drop),
      .rpt_evt_sum_lost (rpt_evt_sum_lost),
      .rpt_hist_data    (rpt_hist_data),
      .rpt_sum_seq      (rpt_sum_seq),
      .rpt_sum_time     (rpt_sum_time),
      .rpt_sum_azim     (rpt_sum_azim),
      .rpt_sum_cells    (rpt_sum_cells),
      .rpt_sum_dets     (rpt_sum_dets),
      .rpt_sum_drops    (rpt_sum_drops),
      .rpt_sum_flags    (rpt_sum_flags),
      .rpt_held         (rpt_held)
  );

  // -------------------------------------------------------------------------
  // Registers
  // -------------------------------------------------------------------------
  pk_csr #(
      .WIN_MAX  (WIN_MAX),
      .BUF_DEPTH(BUF_DEPTH),
      .L_MIN    (L_MIN)
  ) u_csr (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .paddr             (paddr),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pprot             (pprot),
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr),
      .irq               (irq),
      .csr_enable        (csr_enable),
      .csr_ing_m         (csr_ing_m),
      .csr_ing_tag       (csr_ing_tag),
      .csr_len           (csr_len),
      .csr_hold          (csr_hold),
      .csr_mode          (csr_mode),
      .csr_dir           (csr_dir),
      .csr_n             (csr_n),
      .csr_p             (csr_p),
      .csr_kos           (csr_kos),
      .csr_g             (csr_g),
      .csr_cmap_mode     (csr_cmap_mode),
      .csr_off_ca_full   (csr_off_ca_full),
      .csr_off_go_full   (csr_off_go_full),
      .csr_off_so_full   (csr_off_so_full),
      .csr_off_os_full   (csr_off_os_full),
      .csr_exc_c0_full   (csr_exc_c0_full),
      .csr_exc_gamma_full(csr_exc_gamma_full),
      .csr_off_ca_edge   (csr_off_ca_edge),
      .csr_off_go_edge   (csr_off_go_edge),
      .csr_off_so_edge   (csr_off_so_edge),
      .csr_off_os_edge   (csr_off_os_edge),
      .csr_exc_c0_edge   (csr_exc_c0_edge),
      .csr_exc_gamma_edge(csr_exc_gamma_edge),
      .csr_cen_full      (csr_cen_full),
      .csr_thr_full      (csr_thr_full),
      .csr_cen_edge      (csr_cen_edge),
      .csr_thr_edge      (csr_thr_edge),
      .csr_hist_bin      (csr_hist_bin),
      .ing_group_start   (ing_group_start),
      .ing_tag_drop      (ing_tag_drop),
      .ing_banks_free    (ing_banks_free),
      .ing_bank_state    (ing_bank_state),
      .ing_desc_tag      (ing_desc_tag),
      .ing_evt_group     (ing_evt_group),
      .ing_evt_overrun   (ing_evt_overrun),
      .ing_evt_proto     (ing_evt_proto),
      .ing_evt_length    (ing_evt_length),
      .win_take          (win_take),
      .win_idle          (win_idle),
      .rpt_sweep_done    (rpt_sweep_done),
      .rpt_evt_drop      (rpt_evt_drop),
      .rpt_evt_sum_lost  (rpt_evt_sum_lost),
      .rpt_hist_data     (rpt_hist_data),
      .rpt_sum_seq       (rpt_sum_seq),
      .rpt_sum_time      (rpt_sum_time),
      .rpt_sum_azim      (rpt_sum_azim),
      .rpt_sum_cells     (rpt_sum_cells),
      .rpt_sum_dets      (rpt_sum_dets),
      .rpt_sum_drops     (rpt_sum_drops),
      .rpt_sum_flags     (rpt_sum_flags),
      .rpt_held          (rpt_held)
  );

endmodule
