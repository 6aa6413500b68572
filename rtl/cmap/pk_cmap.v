// =============================================================================
// pk_cmap.v : Papakura clutter map top level
// =============================================================================

module pk_cmap (
    input wire clk,
    input wire rst_n,

    // cell tap and map return
    input  wire        tap_valid,
    input  wire [11:0] tap_range,
    input  wire [15:0] tap_level,
    input  wire        tap_first,
    input  wire        tap_last,
    input  wire [12:0] tap_len,
    input  wire [ 4:0] tap_m,
    input  wire [15:0] tap_azim,
    input  wire [15:0] tap_seq,
    input  wire        tap_short,
    input  wire        tap_lost,
    output wire        map_valid,
    output wire [15:0] map_threshold,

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

    output wire irq,

    // AXI4 master
    output wire [31:0] m_axi_awaddr,
    output wire [ 7:0] m_axi_awlen,
    output wire [ 2:0] m_axi_awsize,
    output wire [ 1:0] m_axi_awburst,
    output wire [ 3:0] m_axi_awcache,
    output wire [ 2:0] m_axi_awprot,
    output wire        m_axi_awvalid,
    input  wire        m_axi_awready,
    output wire [63:0] m_axi_wdata,
    output wire [ 7:0] m_axi_wstrb,
    output wire        m_axi_wlast,
    output wire        m_axi_wvalid,
    input  wire        m_axi_wready,
    input  wire [ 1:0] m_axi_bresp,
    input  wire        m_axi_bvalid,
    output wire        m_axi_bready,
    output wire [31:0] m_axi_araddr,
    output wire [ 7:0] m_axi_arlen,
    output wire [ 2:0] m_axi_arsize,
    output wire [ 1:0] m_axi_arburst,
    output wire [ 3:0] m_axi_arcache,
    output wire [ 2:0] m_axi_arprot,
    output wire        m_axi_arvalid,
    input  wire        m_axi_arready,
    input  wire [63:0] m_axi_rdata,
    input  wire [ 1:0] m_axi_rresp,
    input  wire        m_axi_rlast,
    input  wire        m_axi_rvalid,
    output wire        m_axi_rready
);

  `include "pk_cmap_link.vh"
  `include "pk_cmap_defs.vh"

  localparam NB = 3;
  localparam BUF_W = 2;
  localparam WORD_W = CMAP_AXI_DW;
  localparam ROW_AW = CMAP_BEAT_W;
  localparam ROW_DEPTH = CMAP_ROW_BEATS_MAX;
  localparam SUM_W = CMAP_SUM_W;
  localparam CELL_W = CMAP_CELL_W;
  localparam BIN_W = CMAP_BIN_W;
  localparam COUNT_W = CMAP_COUNT_W;
  localparam NS = 4;  // buffer index space of the visit unit

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  wire rst_sync_n;

  pk_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n    (rst_n),
      .rst_n_out(rst_sync_n)
  );

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  wire                        csr_enable;
  wire                        csr_clear;
  wire [     CMAP_AXI_AW-1:0] csr_base;
  wire [       CMAP_RS_W-1:0] csr_rs;
  wire [       CMAP_AB_W-1:0] csr_ab;
  wire [        CMAP_K_W-1:0] csr_k;
  wire [    CMAP_LEARN_W-1:0] csr_learn;
  wire [   CMAP_OFFSET_W-1:0] csr_offset;
  wire [CMAP_AXI_CACHE_W-1:0] csr_axcache;
  wire [ CMAP_AXI_PROT_W-1:0] csr_axprot;
  wire                        st_enabled;
  wire                        st_visit;
  wire                        st_upd_busy;
  wire                        st_row_busy;
  wire                        ev_group;
  wire                        ev_mapped;
  wire                        ev_unmapped;
  wire                        ev_not_acc;

  wire                        ev_oversize;
  wire                        ev_flagged;
  wire                        ev_acc_held;

  // ---------------------------------------------------------------------------
  // Cell path and visit decisions
  // ---------------------------------------------------------------------------
  wire                        s1_valid;
  wire                        s1_first;
  wire                        s1_last;
  wire                        dec_beat;
  wire                        dec_load;
  wire                        dec_valid;
  wire                        dec_acc;
  wire                        dec_acc_first;
  wire [           BUF_W-1:0] dec_buf;
  wire                        dec_acc_sel;
  wire [       CMAP_RS_W-1:0] dec_rs;
  wire [   CMAP_OFFSET_W-1:0] dec_offset;
  wire                        cell_rd_en;
  wire [           BUF_W-1:0] cell_rd_buf;
  wire [          ROW_AW-1:0] cell_rd_addr;
  wire                        cell_acc_en;
  wire                        cell_acc_we;
  wire                        cell_acc_sel;
  wire [          CELL_W-1:0] cell_acc_addr;
  wire [           SUM_W-1:0] cell_acc_wdata;
  wire [                 1:0] cell_acc_busy;
  wire [       NB*WORD_W-1:0] buf_rdata;
  wire [         2*SUM_W-1:0] acc_rdata;

  // ---------------------------------------------------------------------------
  // Count table
  // ---------------------------------------------------------------------------
  wire                        cnt_clear;
  wire [           BIN_W-1:0] cnt_look_bin;
  wire                        cnt_look_valid;
  wire                        cnt_rd_en;
  wire                        cnt_rd_ready;
  wire [           BIN_W-1:0] cnt_rd_bin;
  wire [         COUNT_W-1:0] cnt_rd_count;


  // ---------------------------------------------------------------------------
  // Row engine, update and buffer owners
  // ---------------------------------------------------------------------------
  wire [CMAP_AXI_CACHE_W-1:0] axi_axcache;
  wire [ CMAP_AXI_PROT_W-1:0] axi_axprot;
  wire                        axi_busy;
  wire                        axi_awvalid;
  wire                        axi_wvalid;
  wire                        axi_arvalid;
  wire                        rd_cmd_valid;
  wire                        rd_cmd_ready;
  wire [     CMAP_AXI_AW-1:0] rd_cmd_addr;
  wire [    CMAP_BEATS_W-1:0] rd_cmd_beats;
  wire [           BIN_W-1:0] rd_cmd_bin;
  wire                        rd_beat_valid;
  wire [          WORD_W-1:0] rd_beat_data;
  wire [          ROW_AW-1:0] rd_beat_index;
  wire                        rd_done;
  wire                        rd_done_err;
  wire                        wr_cmd_valid;
  wire                        wr_cmd_ready;
  wire [     CMAP_AXI_AW-1:0] wr_cmd_addr;
  wire [    CMAP_BEATS_W-1:0] wr_cmd_beats;
  wire [           BIN_W-1:0] wr_cmd_bin;
  wire                        wr_fetch_valid;
  wire [          ROW_AW-1:0] wr_fetch_index;
  wire                        wr_fetch_ready;
  wire [          WORD_W-1:0] wr_fetch_data;
  wire                        wr_done;
  wire                        wr_done_err;
  // bins of the finished rows, read only by the bound checkers
  /* verilator lint_off UNUSEDSIGNAL */
  wire [           BIN_W-1:0] rd_done_bin;
  wire [           BIN_W-1:0] wr_done_bin;
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Ended visits, buffer state and write queue
  // ---------------------------------------------------------------------------
  wire                        end_valid;
  wire                        end_acc;
  wire                        end_ready;
  wire                        end_cnt_valid;
  wire [         COUNT_W-1:0] end_cnt;
  wire                        end_buf_valid;
  wire [           BUF_W-1:0] end_buf;
  wire [           BIN_W-1:0] end_bin;
  wire [   CMAP_GROUPS_W-1:0] end_groups;
  wire [        CMAP_K_W-1:0] end_k;
  wire [    CMAP_CELLS_W-1:0] end_cells;
  wire [     CMAP_BASE_W-1:0] end_base;
  wire                        vis_clear;
  wire [              NS-1:0] buf_full;
  wire [              NS-1:0] buf_err;
  wire [              NS-1:0] buf_need;
  wire [              NS-1:0] buf_wr;
  wire [              NS-1:0] buf_eng;
  wire [      NS*COUNT_W-1:0] buf_cnt;
  wire                        alloc_any;
  wire [           BUF_W-1:0] alloc_idx;
  wire [                 1:0] slot_valid;
  wire [                 1:0] slot_buf_valid;
  wire [         2*BUF_W-1:0] slot_buf;
  wire [         2*BIN_W-1:0] slot_bin;
  wire                        slot_head;
  wire [                 1:0] slot_stale;
  wire                        slot_alloc;
  wire [           BIN_W-1:0] slot_alloc_bin;
  wire                        slot_alloc_blank;
  wire                        slot_alloc_stale;
  wire [           BIN_W-1:0] upd_bin;
  wire                        upd_enters;
  wire [         COUNT_W-1:0] upd_newcnt;
  wire                        wq_have;
  wire [           BIN_W-1:0] wq_bin;
  wire                        wf_have;
  wire [           BIN_W-1:0] wf_bin;
  wire                        wr_kill;

  wire [           BUF_W-1:0] own_fill_buf;
  wire                        own_upd_run;
  wire [           BUF_W-1:0] own_upd_buf;
  wire                        own_upd_acc;
  wire [           BUF_W-1:0] own_wout_buf;
  wire                        zero_en;
  wire [           BUF_W-1:0] zero_buf;
  wire [          ROW_AW-1:0] zero_addr;

  wire                        upd_start;
  wire [    CMAP_CELLS_W-1:0] upd_cells;
  wire [   CMAP_GROUPS_W-1:0] upd_groups;
  wire [        CMAP_K_W-1:0] upd_k;
  wire [         COUNT_W-1:0] upd_count;
  wire                        upd_busy;
  wire                        upd_done;
  wire                        upd_acc_rd_en;
  wire [          CELL_W-1:0] upd_acc_rd_addr;
  wire [           SUM_W-1:0] upd_acc_rd_data;
  wire                        upd_acc_wr_en;
  wire [          CELL_W-1:0] upd_acc_wr_addr;
  wire [           SUM_W-1:0] upd_acc_wr_data;
  wire                        upd_row_en;
  wire                        upd_row_we;
  wire [          ROW_AW-1:0] upd_row_addr;
  wire [          WORD_W-1:0] upd_row_wdata;
  wire [          WORD_W-1:0] upd_row_rdata;

  // ---------------------------------------------------------------------------
  // Probe of group and visit decisions, read by the testbench
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  wire                        grp_event;
  wire [   PK_CMAP_SEQ_W-1:0] grp_seq;
  wire [           BIN_W-1:0] grp_bin;
  wire                        grp_mapped;
  wire                        grp_valid;
  wire                        grp_accumulated;
  wire                        vis_event;
  wire [           BIN_W-1:0] vis_bin;
  wire [   CMAP_GROUPS_W-1:0] vis_groups;
  wire                        vis_read_err;
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Units
  // ===========================================================================
  pk_cmap_csr u_csr (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (pprot),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .csr_enable    (csr_enable),
      .csr_clear     (csr_clear),
      .csr_base      (csr_base),
      .csr_rs        (csr_rs),
      .csr_ab        (csr_ab),
      .csr_k         (csr_k),
      .csr_learn     (csr_learn),
      .csr_offset    (csr_offset),
      .csr_axcache   (csr_axcache),
      .csr_axprot    (csr_axprot),
      .st_enabled    (st_enabled),
      .st_visit      (st_visit),
      .st_upd_busy   (st_upd_busy || upd_busy),
      .st_axi_busy   (st_row_busy || axi_busy),
      .st_clearing   (1'b0),
      .ev_group      (ev_group),
      .ev_mapped     (ev_mapped),
      .ev_unmapped   (ev_unmapped),
      .ev_not_acc    (ev_not_acc),
      .ev_visit      (upd_start),
      .ev_row_written(wr_done),
      .ev_read_err   (rd_done && rd_done_err),
      .ev_write_err  (wr_done && wr_done_err),
      .ev_oversize   (ev_oversize),
      .ev_flagged    (ev_flagged),
      .ev_acc_held   (ev_acc_held),
      .irq           (irq)
  );

  pk_cmap_cell u_cell (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .tap_valid     (tap_valid),
      .tap_range     (tap_range),
      .tap_level     (tap_level),
      .tap_first     (tap_first),
      .tap_last      (tap_last),
      .s1_valid      (s1_valid),
      .s1_first      (s1_first),
      .s1_last       (s1_last),
      .dec_beat      (dec_beat),
      .dec_load      (dec_load),
      .dec_valid     (dec_valid),
      .dec_acc       (dec_acc),
      .dec_acc_first (dec_acc_first),
      .dec_buf       (dec_buf),
      .dec_acc_sel   (dec_acc_sel),
      .dec_rs        (dec_rs),
      .dec_offset    (dec_offset),
      .cell_rd_en    (cell_rd_en),
      .cell_rd_buf   (cell_rd_buf),
      .cell_rd_addr  (cell_rd_addr),
      .buf_rdata     (buf_rdata),
      .cell_acc_en   (cell_acc_en),
      .cell_acc_we   (cell_acc_we),
      .cell_acc_sel  (cell_acc_sel),
      .cell_acc_addr (cell_acc_addr),
      .cell_acc_wdata(cell_acc_wdata),
      .acc_rdata     (acc_rdata),
      .cell_acc_busy (cell_acc_busy),
      .map_valid     (map_valid),
      .map_threshold (map_threshold)
  );

  pk_cmap_vis u_vis (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .tap_valid     (tap_valid),
      .tap_first     (tap_first),
      .tap_len       (tap_len),
      .tap_m         (tap_m),
      .tap_azim      (tap_azim),
      .tap_seq       (tap_seq),
      .tap_short     (tap_short),
      .tap_lost      (tap_lost),
      .s1_valid      (s1_valid),
      .s1_first      (s1_first),
      .s1_last       (s1_last),
      .csr_enable    (csr_enable),
      .csr_clear     (csr_clear),
      .csr_base      (csr_base),
      .csr_rs        (csr_rs),
      .csr_ab        (csr_ab),
      .csr_k         (csr_k),
      .csr_learn     (csr_learn),
      .csr_offset    (csr_offset),
      .csr_axcache   (csr_axcache),
      .csr_axprot    (csr_axprot),
      .dec_beat      (dec_beat),
      .dec_load      (dec_load),
      .dec_valid     (dec_valid),
      .dec_acc       (dec_acc),
      .dec_acc_first (dec_acc_first),
      .dec_buf       (dec_buf),
      .dec_acc_sel   (dec_acc_sel),
      .dec_rs        (dec_rs),
      .dec_offset    (dec_offset),
      .cnt_clear     (cnt_clear),
      .cnt_look_bin  (cnt_look_bin),
      .cnt_look_valid(cnt_look_valid),
      .cnt_rd_en     (cnt_rd_en),
      .cnt_rd_ready  (cnt_rd_ready),
      .cnt_rd_bin    (cnt_rd_bin),
      .cnt_rd_count  (cnt_rd_count),

      .axi_axcache (axi_axcache),
      .axi_axprot  (axi_axprot),
      .rd_cmd_valid(rd_cmd_valid),
      .rd_cmd_ready(rd_cmd_ready),
      .rd_cmd_addr (rd_cmd_addr),
      .rd_cmd_beats(rd_cmd_beats),
      .rd_cmd_bin  (rd_cmd_bin),
      .rd_done     (rd_done),
      .rd_done_err (rd_done_err),
      .wr_done     (wr_done),
      .own_fill_buf(own_fill_buf),
      .own_upd_run (own_upd_run),
      .own_upd_buf (own_upd_buf),

      .own_wout_buf    (own_wout_buf),
      .upd_done        (upd_done),
      .upd_enters      (upd_enters),
      .upd_bin         (upd_bin),
      .upd_newcnt      (upd_newcnt),
      .slot_valid      (slot_valid),
      .slot_buf_valid  (slot_buf_valid),
      .slot_buf        (slot_buf),
      .slot_bin        (slot_bin),
      .slot_head       (slot_head),
      .slot_stale      (slot_stale),
      .slot_alloc      (slot_alloc),
      .slot_alloc_bin  (slot_alloc_bin),
      .slot_alloc_blank(slot_alloc_blank),
      .slot_alloc_stale(slot_alloc_stale),
      .wq_have         (wq_have),
      .wq_bin          (wq_bin),
      .wf_have         (wf_have),
      .wf_bin          (wf_bin),
      .wr_kill         (wr_kill),
      .end_valid       (end_valid),
      .end_acc         (end_acc),
      .end_ready       (end_ready),
      .end_cnt_valid   (end_cnt_valid),
      .end_cnt         (end_cnt),
      .end_buf_valid   (end_buf_valid),
      .end_buf         (end_buf),
      .end_bin         (end_bin),
      .end_groups      (end_groups),
      .end_k           (end_k),
      .end_cells       (end_cells),
      .end_base        (end_base),
      .vis_clear       (vis_clear),
      .buf_full        (buf_full),
      .buf_err         (buf_err),
      .buf_need        (buf_need),
      .buf_wr          (buf_wr),
      .buf_eng         (buf_eng),
      .buf_cnt         (buf_cnt),
      .alloc_any       (alloc_any),
      .alloc_idx       (alloc_idx),
      .ev_group        (ev_group),
      .ev_mapped       (ev_mapped),
      .ev_unmapped     (ev_unmapped),
      .ev_not_acc      (ev_not_acc),
      .ev_oversize     (ev_oversize),
      .ev_flagged      (ev_flagged),
      .ev_acc_held     (ev_acc_held),

      .st_enabled(st_enabled),
      .st_visit  (st_visit),

      .st_row_busy    (st_row_busy),
      .grp_event      (grp_event),
      .grp_seq        (grp_seq),
      .grp_bin        (grp_bin),
      .grp_mapped     (grp_mapped),
      .grp_valid      (grp_valid),
      .grp_accumulated(grp_accumulated)
  );

  pk_cmap_slot u_slot (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .end_valid       (end_valid),
      .end_acc         (end_acc),
      .end_ready       (end_ready),
      .end_cnt_valid   (end_cnt_valid),
      .end_cnt         (end_cnt),
      .end_buf_valid   (end_buf_valid),
      .end_buf         (end_buf),
      .end_bin         (end_bin),
      .end_groups      (end_groups),
      .end_k           (end_k),
      .end_cells       (end_cells),
      .end_base        (end_base),
      .vis_clear       (vis_clear),
      .buf_full        (buf_full),
      .buf_err         (buf_err),
      .buf_need        (buf_need),
      .buf_wr          (buf_wr),
      .buf_eng         (buf_eng),
      .buf_cnt         (buf_cnt),
      .alloc_any       (alloc_any),
      .alloc_idx       (alloc_idx),
      .cell_acc_busy   (cell_acc_busy),
      .slot_valid      (slot_valid),
      .slot_buf_valid  (slot_buf_valid),
      .slot_buf        (slot_buf),
      .slot_bin        (slot_bin),
      .slot_head       (slot_head),
      .slot_stale      (slot_stale),
      .slot_alloc      (slot_alloc),
      .slot_alloc_bin  (slot_alloc_bin),
      .slot_alloc_blank(slot_alloc_blank),
      .slot_alloc_stale(slot_alloc_stale),
      .upd_start       (upd_start),
      .upd_cells       (upd_cells),
      .upd_groups      (upd_groups),
      .upd_k           (upd_k),
      .upd_count       (upd_count),
      .upd_done        (upd_done),
      .own_upd_run     (own_upd_run),
      .own_upd_buf     (own_upd_buf),
      .own_upd_acc     (own_upd_acc),
      .upd_bin         (upd_bin),
      .upd_enters      (upd_enters),
      .upd_newcnt      (upd_newcnt),
      .zero_en         (zero_en),
      .zero_buf        (zero_buf),
      .zero_addr       (zero_addr),
      .wr_cmd_valid    (wr_cmd_valid),
      .wr_cmd_ready    (wr_cmd_ready),
      .wr_cmd_addr     (wr_cmd_addr),
      .wr_cmd_beats    (wr_cmd_beats),
      .wr_cmd_bin      (wr_cmd_bin),
      .wr_done         (wr_done),
      .wr_done_err     (wr_done_err),
      .wq_have         (wq_have),
      .wq_bin          (wq_bin),
      .wf_have         (wf_have),
      .own_wout_buf    (own_wout_buf),
      .wf_bin          (wf_bin),
      .wr_kill         (wr_kill),
      .st_upd_busy     (st_upd_busy),
      .vis_event       (vis_event),
      .vis_bin         (vis_bin),
      .vis_groups      (vis_groups),
      .vis_read_err    (vis_read_err)
  );

  pk_cmap_cnt u_cnt (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .cnt_clear     (cnt_clear),
      .cnt_look_bin  (cnt_look_bin),
      .cnt_look_valid(cnt_look_valid),
      .cnt_rd_en     (cnt_rd_en),
      .cnt_rd_ready  (cnt_rd_ready),
      .cnt_rd_bin    (cnt_rd_bin),
      .cnt_rd_count  (cnt_rd_count),
      .cnt_set_en    (upd_enters),
      .cnt_set_bin   (upd_bin),
      .cnt_set_count (upd_newcnt),
      .cnt_kill_en   (wr_kill),
      .cnt_kill_bin  (wf_bin)
  );

  pk_cmap_upd u_upd (
      .clk        (clk),
      .rst_n      (rst_sync_n),
      .upd_start  (upd_start),
      .upd_cells  (upd_cells),
      .upd_groups (upd_groups),
      .upd_k      (upd_k),
      .upd_count  (upd_count),
      .upd_busy   (upd_busy),
      .upd_done   (upd_done),
      .acc_rd_en  (upd_acc_rd_en),
      .acc_rd_addr(upd_acc_rd_addr),
      .acc_rd_data(upd_acc_rd_data),
      .acc_wr_en  (upd_acc_wr_en),
      .acc_wr_addr(upd_acc_wr_addr),
      .acc_wr_data(upd_acc_wr_data),
      .row_en     (upd_row_en),
      .row_we     (upd_row_we),
      .row_addr   (upd_row_addr),
      .row_wdata  (upd_row_wdata),
      .row_rdata  (upd_row_rdata)
  );

  pk_cmap_axi u_axi (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .axcache       (axi_axcache),
      .axprot        (axi_axprot),
      .axi_busy      (axi_busy),
      .rd_cmd_valid  (rd_cmd_valid),
      .rd_cmd_ready  (rd_cmd_ready),
      .rd_cmd_addr   (rd_cmd_addr),
      .rd_cmd_beats  (rd_cmd_beats),
      .rd_cmd_bin    (rd_cmd_bin),
      .rd_beat_valid (rd_beat_valid),
      .rd_beat_data  (rd_beat_data),
      .rd_beat_index (rd_beat_index),
      .rd_done       (rd_done),
      .rd_done_bin   (rd_done_bin),
      .rd_done_err   (rd_done_err),
      .wr_cmd_valid  (wr_cmd_valid),
      .wr_cmd_ready  (wr_cmd_ready),
      .wr_cmd_addr   (wr_cmd_addr),
      .wr_cmd_beats  (wr_cmd_beats),
      .wr_cmd_bin    (wr_cmd_bin),
      .wr_fetch_valid(wr_fetch_valid),
      .wr_fetch_index(wr_fetch_index),
      .wr_fetch_ready(wr_fetch_ready),
      .wr_fetch_data (wr_fetch_data),
      .wr_done       (wr_done),
      .wr_done_bin   (wr_done_bin),
      .wr_done_err   (wr_done_err),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_awvalid (axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_arvalid (axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready)
  );

  // Master valids in reset
  // rst_n is also ARESETn of the memory port, which is in reset from the
  // same fall, and the protocol wants the master's valids low while ARESETn
  // is low. The valids therefore drop with rst_n itself, ahead of the
  // synchronizer. That change between edges meets no running neighbour.
  assign m_axi_awvalid = axi_awvalid && rst_n;
  assign m_axi_wvalid  = axi_wvalid && rst_n;
  assign m_axi_arvalid = axi_arvalid && rst_n;

  // ===========================================================================
  // Row buffers
  // ===========================================================================
  // Each buffer has one owner at a time, except that the cell path may read
  // the buffer that a row write is fetching from. The cell path keeps its
  // fixed slot and the fetch waits a cycle.
  wire [NB-1:0] buf_fill;
  wire [NB-1:0] buf_zero;
  wire [NB-1:0] buf_upd;
  wire [NB-1:0] buf_cell;
  wire [NB-1:0] buf_fetch;

  genvar row;
  generate
    for (row = 0; row < NB; row = row + 1) begin : g_row
      wire              ram_en;
      wire              ram_we;
      wire [ROW_AW-1:0] ram_addr;
      wire [WORD_W-1:0] ram_wdata;

      assign buf_fill[row] = rd_beat_valid && (own_fill_buf == row);
      assign buf_zero[row] = zero_en && (zero_buf == row);
      assign buf_upd[row] = own_upd_run && (own_upd_buf == row) && upd_row_en;
      assign buf_cell[row] = cell_rd_en && (cell_rd_buf == row);
      assign buf_fetch[row] = wr_fetch_valid && (own_wout_buf == row) && !buf_cell[row];

      assign ram_en = buf_fill[row] || buf_zero[row] || buf_upd[row] || buf_cell[row] ||
          buf_fetch[row];
      assign ram_we = buf_fill[row] || buf_zero[row] || (buf_upd[row] && upd_row_we);
      assign ram_addr = buf_fill[row] ? rd_beat_index :
                        buf_zero[row] ? zero_addr :
                        buf_upd[row]  ? upd_row_addr :
                        buf_cell[row] ? cell_rd_addr : wr_fetch_index;
      assign ram_wdata = buf_fill[row] ? rd_beat_data :
                         buf_zero[row] ? {WORD_W{1'b0}} : upd_row_wdata;

      pk_ram_sp #(
          .DEPTH(ROW_DEPTH),
          .WIDTH(WORD_W)
      ) u_row_ram (
          .clk  (clk),
          .en   (ram_en),
          .we   (ram_we),
          .addr (ram_addr),
          .wdata(ram_wdata),
          .rdata(buf_rdata[row*WORD_W+:WORD_W])
      );
    end
  endgenerate

  assign wr_fetch_ready = !(cell_rd_en && (cell_rd_buf == own_wout_buf));

  reg [WORD_W-1:0] fetch_word;
  reg [WORD_W-1:0] upd_word;

  always @(*) begin
    case (own_wout_buf)
      2'd1:    fetch_word = buf_rdata[WORD_W+:WORD_W];
      2'd2:    fetch_word = buf_rdata[2*WORD_W+:WORD_W];
      default: fetch_word = buf_rdata[0+:WORD_W];
    endcase
    case (own_upd_buf)
      2'd1:    upd_word = buf_rdata[WORD_W+:WORD_W];
      2'd2:    upd_word = buf_rdata[2*WORD_W+:WORD_W];
      default: upd_word = buf_rdata[0+:WORD_W];
    endcase
  end

  assign wr_fetch_data = fetch_word;
  assign upd_row_rdata = upd_word;

  // ===========================================================================
  // Accumulators
  // ===========================================================================
  // The update owns the accumulator of the visit it works on, and the cell
  // path owns the other.
  genvar acc;
  generate
    for (acc = 0; acc < 2; acc = acc + 1) begin : g_acc
      wire              upd_owns;
      wire              ram_en;
      wire              ram_we;
      wire [CELL_W-1:0] ram_addr;
      wire [ SUM_W-1:0] ram_wdata;

      assign upd_owns = own_upd_run && (own_upd_acc == acc);
      assign ram_en = upd_owns ? (upd_acc_rd_en || upd_acc_wr_en) :
                                 (cell_acc_en && (cell_acc_sel == acc));
      assign ram_we = upd_owns ? upd_acc_wr_en : cell_acc_we;
      assign ram_addr = upd_owns ? (upd_acc_wr_en ? upd_acc_wr_addr : upd_acc_rd_addr) :
                                   cell_acc_addr;
      assign ram_wdata = upd_owns ? upd_acc_wr_data : cell_acc_wdata;

      pk_ram_sp #(
          .DEPTH(CMAP_CELLS_MAX),
          .WIDTH(SUM_W)
      ) u_acc_ram (
          .clk  (clk),
          .en   (ram_en),
          .we   (ram_we),
          .addr (ram_addr),
          .wdata(ram_wdata),
          .rdata(acc_rdata[acc*SUM_W+:SUM_W])
      );
    end
  endgenerate

  assign upd_acc_rd_data = acc_rdata[own_upd_acc*SUM_W+:SUM_W];

endmodule
