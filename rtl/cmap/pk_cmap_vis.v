// =============================================================================
// pk_cmap_vis.v : azimuth visits, row buffers and update hand-off
// =============================================================================

module pk_cmap_vis (
    clk,
    rst_n,
    tap_valid,
    tap_first,
    tap_len,
    tap_m,
    tap_azim,
    tap_seq,
    tap_short,
    tap_lost,
    s1_valid,
    s1_first,
    s1_last,
    csr_enable,
    csr_clear,
    csr_base,
    csr_rs,
    csr_ab,
    csr_k,
    csr_learn,
    csr_offset,
    csr_axcache,
    csr_axprot,
    dec_beat,
    dec_load,
    dec_valid,
    dec_acc,
    dec_acc_first,
    dec_buf,
    dec_acc_sel,
    dec_rs,
    dec_offset,
    cnt_clear,
    cnt_look_bin,
    cnt_look_valid,
    cnt_rd_en,
    cnt_rd_ready,
    cnt_rd_bin,
    cnt_rd_count,
    axi_axcache,
    axi_axprot,
    rd_cmd_valid,
    rd_cmd_ready,
    rd_cmd_addr,
    rd_cmd_beats,
    rd_cmd_bin,
    rd_done,
    rd_done_err,
    wr_done,
    own_fill_buf,
    own_upd_run,
    own_upd_buf,
    own_wout_buf,
    upd_done,
    upd_enters,
    upd_bin,
    upd_newcnt,
    slot_valid,
    slot_buf_valid,
    slot_buf,
    slot_bin,
    slot_head,
    slot_stale,
    slot_alloc,
    slot_alloc_bin,
    slot_alloc_blank,
    slot_alloc_stale,
    wq_have,
    wq_bin,
    wf_have,
    wf_bin,
    wr_kill,
    end_valid,
    end_acc,
    end_ready,
    end_cnt_valid,
    end_cnt,
    end_buf_valid,
    end_buf,
    end_bin,
    end_groups,
    end_k,
    end_cells,
    end_base,
    vis_clear,
    buf_full,
    buf_err,
    buf_need,
    buf_wr,
    buf_eng,
    buf_cnt,
    alloc_any,
    alloc_idx,
    ev_group,
    ev_mapped,
    ev_unmapped,
    ev_not_acc,
    ev_oversize,
    ev_flagged,
    ev_acc_held,
    st_enabled,
    st_visit,
    st_row_busy,
    grp_event,
    grp_seq,
    grp_bin,
    grp_mapped,
    grp_valid,
    grp_accumulated
);

  `include "pk_cmap_link.vh"
  `include "pk_cmap_defs.vh"

  // ---------------------------------------------------------------------------
  // Sizes and states
  // ---------------------------------------------------------------------------
  localparam BIN_W = CMAP_BIN_W;
  localparam COUNT_W = CMAP_COUNT_W;
  localparam GROUPS_W = CMAP_GROUPS_W;
  localparam CELLS_W = CMAP_CELLS_W;
  localparam BASE_W = CMAP_BASE_W;
  localparam AW = CMAP_AXI_AW;
  localparam NB = 3;  // row buffers
  localparam NS = 4;  // buffer index space, the last entry never used
  localparam BUF_W = 2;
  localparam TAP_CELLS_W = PK_CMAP_LEN_W;  // n before the oversize check
  localparam GEO_W = CMAP_RS_W + CMAP_AB_W + BASE_W + PK_CMAP_LEN_W + PK_CMAP_M_W;
  localparam EV_DELAY = PK_CMAP_LAT - 1;  // group events reach the counters at t + 6

  localparam [GROUPS_W-1:0] VISIT_MAX = CMAP_VISIT_MAX;
  localparam [TAP_CELLS_W-1:0] CELLS_MAX = CMAP_CELLS_MAX;
  localparam [BIN_W-1:0] STEP_RESET = 1;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire tap_valid;
  input wire tap_first;
  input wire [PK_CMAP_LEN_W-1:0] tap_len;
  input wire [PK_CMAP_M_W-1:0] tap_m;
  input wire [PK_CMAP_AZ_W-1:0] tap_azim;
  input wire [PK_CMAP_SEQ_W-1:0] tap_seq;
  input wire tap_short;
  input wire tap_lost;
  input wire s1_valid;
  input wire s1_first;
  input wire s1_last;
  input wire csr_enable;
  input wire csr_clear;
  // BASE is 4 KiB aligned, so its low bits are zero.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AW-1:0] csr_base;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [CMAP_RS_W-1:0] csr_rs;
  input wire [CMAP_AB_W-1:0] csr_ab;
  input wire [CMAP_K_W-1:0] csr_k;
  input wire [CMAP_LEARN_W-1:0] csr_learn;
  input wire [CMAP_OFFSET_W-1:0] csr_offset;
  input wire [CMAP_AXI_CACHE_W-1:0] csr_axcache;
  input wire [CMAP_AXI_PROT_W-1:0] csr_axprot;
  output wire dec_beat;
  output wire dec_load;
  output wire dec_valid;
  output wire dec_acc;
  output wire dec_acc_first;
  output wire [BUF_W-1:0] dec_buf;
  output wire dec_acc_sel;
  output wire [CMAP_RS_W-1:0] dec_rs;
  output wire [CMAP_OFFSET_W-1:0] dec_offset;
  output wire cnt_clear;
  output wire [BIN_W-1:0] cnt_look_bin;
  input wire cnt_look_valid;
  output wire cnt_rd_en;
  input wire cnt_rd_ready;
  output wire [BIN_W-1:0] cnt_rd_bin;
  input wire [COUNT_W-1:0] cnt_rd_count;
  output wire [CMAP_AXI_CACHE_W-1:0] axi_axcache;
  output wire [CMAP_AXI_PROT_W-1:0] axi_axprot;
  output wire rd_cmd_valid;
  input wire rd_cmd_ready;
  output wire [AW-1:0] rd_cmd_addr;
  output wire [CMAP_BEATS_W-1:0] rd_cmd_beats;
  output wire [BIN_W-1:0] rd_cmd_bin;
  input wire rd_done;
  input wire rd_done_err;
  input wire wr_done;
  output wire [BUF_W-1:0] own_fill_buf;
  input wire own_upd_run;
  input wire [BUF_W-1:0] own_upd_buf;
  input wire [BUF_W-1:0] own_wout_buf;
  input wire upd_done;
  input wire upd_enters;
  input wire [BIN_W-1:0] upd_bin;
  input wire [COUNT_W-1:0] upd_newcnt;
  input wire [1:0] slot_valid;
  input wire [1:0] slot_buf_valid;
  input wire [2*BUF_W-1:0] slot_buf;
  input wire [2*BIN_W-1:0] slot_bin;
  input wire slot_head;
  input wire [1:0] slot_stale;
  input wire slot_alloc;
  input wire [BIN_W-1:0] slot_alloc_bin;
  input wire slot_alloc_blank;
  input wire slot_alloc_stale;
  input wire wq_have;
  input wire [BIN_W-1:0] wq_bin;
  input wire wf_have;
  input wire [BIN_W-1:0] wf_bin;
  input wire wr_kill;
  output wire end_valid;
  output wire end_acc;
  output wire end_ready;
  output wire end_cnt_valid;
  output wire [COUNT_W-1:0] end_cnt;
  output wire end_buf_valid;
  output wire [BUF_W-1:0] end_buf;
  output wire [BIN_W-1:0] end_bin;
  output wire [GROUPS_W-1:0] end_groups;
  output wire [CMAP_K_W-1:0] end_k;
  output wire [CELLS_W-1:0] end_cells;
  output wire [BASE_W-1:0] end_base;
  output wire vis_clear;
  output wire [NS-1:0] buf_full;
  output wire [NS-1:0] buf_err;
  output wire [NS-1:0] buf_need;
  output wire [NS-1:0] buf_wr;
  output wire [NS-1:0] buf_eng;
  output wire [NS*COUNT_W-1:0] buf_cnt;
  output wire alloc_any;
  output wire [BUF_W-1:0] alloc_idx;
  output wire ev_group;
  output wire ev_mapped;
  output wire ev_unmapped;
  output wire ev_not_acc;
  output wire ev_oversize;
  output wire ev_flagged;
  output wire ev_acc_held;
  output wire st_enabled;
  output wire st_visit;
  output wire st_row_busy;
  output reg grp_event;
  output reg [PK_CMAP_SEQ_W-1:0] grp_seq;
  output reg [BIN_W-1:0] grp_bin;
  output reg grp_mapped;
  output reg grp_valid;
  output reg grp_accumulated;

  integer i;

  // ===========================================================================
  // Group fields at the first cell
  // ===========================================================================
  // The bin and n are formed from the tap and the registers in the cycle of
  // the first cell, so that the lookup in the next cycle starts from flops.
  wire [4:0] tap_shift = 5'd16 - {1'b0, csr_ab};
  // AB is at most 10, so the upper bits are zero.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PK_CMAP_AZ_W-1:0] tap_azim_shifted = tap_azim >> tap_shift;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [BIN_W-1:0] tap_bin = tap_azim_shifted[BIN_W-1:0];
  wire [TAP_CELLS_W:0] tap_len_up = {1'b0, tap_len} +
      ({{TAP_CELLS_W{1'b0}}, 1'b1} << csr_rs) - 1'b1;
  // n is at most 4,096.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TAP_CELLS_W:0] tap_cells_wide = tap_len_up >> csr_rs;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TAP_CELLS_W-1:0] tap_cells = tap_cells_wide[TAP_CELLS_W-1:0];
  wire tap_take = tap_valid && tap_first;

  reg [BIN_W-1:0] s1_bin_q;
  reg [TAP_CELLS_W-1:0] s1_cells_q;
  reg [PK_CMAP_LEN_W-1:0] s1_len_q;
  reg [PK_CMAP_M_W-1:0] s1_m_q;
  reg [PK_CMAP_SEQ_W-1:0] s1_seq_q;
  reg s1_short_q;
  reg s1_lost_q;
  reg s1_enable_q;
  reg [BASE_W-1:0] s1_base_q;
  reg [CMAP_RS_W-1:0] s1_rs_q;
  reg [CMAP_AB_W-1:0] s1_ab_q;
  reg [CMAP_K_W-1:0] s1_k_q;
  reg [CMAP_LEARN_W-1:0] s1_learn_q;
  reg [CMAP_OFFSET_W-1:0] s1_offset_q;
  reg [CMAP_AXI_CACHE_W-1:0] s1_cache_q;
  reg [CMAP_AXI_PROT_W-1:0] s1_prot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_bin_q    <= {BIN_W{1'b0}};
      s1_cells_q  <= {TAP_CELLS_W{1'b0}};
      s1_len_q    <= {PK_CMAP_LEN_W{1'b0}};
      s1_m_q      <= {PK_CMAP_M_W{1'b0}};
      s1_seq_q    <= {PK_CMAP_SEQ_W{1'b0}};
      s1_short_q  <= 1'b0;
      s1_lost_q   <= 1'b0;
      s1_enable_q <= 1'b0;
      s1_base_q   <= CMAP_RST_BASE;
      s1_rs_q     <= CMAP_RST_RS;
      s1_ab_q     <= CMAP_RST_AB;
      s1_k_q      <= CMAP_RST_K;
      s1_learn_q  <= CMAP_RST_LEARN;
      s1_offset_q <= CMAP_RST_OFFSET;
      s1_cache_q  <= CMAP_RST_CACHE;
      s1_prot_q   <= CMAP_RST_PROT;
    end else if (tap_take) begin
      s1_bin_q    <= tap_bin;
      s1_cells_q  <= tap_cells;
      s1_len_q    <= tap_len;
      s1_m_q      <= tap_m;
      s1_seq_q    <= tap_seq;
      s1_short_q  <= tap_short;
      s1_lost_q   <= tap_lost;
      s1_enable_q <= csr_enable;
      s1_base_q   <= csr_base[AW-1:AW-BASE_W];
      s1_rs_q     <= csr_rs;
      s1_ab_q     <= csr_ab;
      s1_k_q      <= csr_k;
      s1_learn_q  <= csr_learn;
      s1_offset_q <= csr_offset;
      s1_cache_q  <= csr_axcache;
      s1_prot_q   <= csr_axprot;
    end
  end

  // ===========================================================================
  // State
  // ===========================================================================
  // Groups and the open visit
  reg grp_open_q;  // an accepted group is between its first and last beat
  reg grp_live_q;  // ... and is not oversize
  reg vis_open_q;
  reg [BIN_W-1:0] vis_bin_q;
  reg vis_acc_q;  // accumulator of the visit
  reg [GROUPS_W-1:0] vis_groups_q;  // groups of the visit, to VISIT_MAX
  reg [GROUPS_W-1:0] vis_g_q;  // groups accumulated
  reg vis_drop_q;  // CLEAR seen while a group was open
  reg vis_complete_q;  // the visit has taken its row's count
  reg [COUNT_W-1:0] vis_cnt_q;
  reg cur_have_q;
  reg [BUF_W-1:0] cur_idx_q;
  reg acc_next_q;
  reg enabled_q;

  // Geometry of the last accepted group, prefetch step
  reg geo_valid_q;
  reg [GEO_W-1:0] geo_q;
  reg [BASE_W-1:0] geo_base_q;
  reg [CMAP_AB_W-1:0] geo_ab_q;
  reg [CELLS_W-1:0] geo_cells_q;
  reg [CMAP_AXI_CACHE_W-1:0] attr_cache_q;
  reg [CMAP_AXI_PROT_W-1:0] attr_prot_q;
  reg last_bin_valid_q;
  reg [BIN_W-1:0] last_bin_q;
  reg [BIN_W-1:0] step_q;

  // Buffer table and row engine
  wire [NS-1:0] cur_link;
  wire [NS-1:0] slot_ref;
  wire [NS*BIN_W-1:0] buf_tag;
  wire [NS-1:0] buf_tagv;
  wire eng_busy;

  // ===========================================================================
  // Slot fields and buffer rows
  // ===========================================================================
  wire [BIN_W-1:0] slot_bin_0 = slot_bin[0+:BIN_W];
  wire [BIN_W-1:0] slot_bin_1 = slot_bin[BIN_W+:BIN_W];

  // A slot from before a clear makes no row pending, because every count
  // is 0 after the clear.
  wire [1:0] slot_wait = slot_valid & ~slot_buf_valid & ~slot_stale;

  // Tag and count of each buffer
  reg [BIN_W-1:0] row_tag[0:NS-1];
  reg [COUNT_W-1:0] row_count[0:NS-1];

  always @(*) begin
    for (i = 0; i < NS; i = i + 1) begin
      row_tag[i]   = buf_tag[i*BIN_W+:BIN_W];
      row_count[i] = buf_cnt[i*COUNT_W+:COUNT_W];
    end
  end

  // ===========================================================================
  // Decisions at the first cell
  // ===========================================================================
  wire first_beat = s1_valid && s1_first;
  wire cut = first_beat && grp_open_q;
  wire accept = first_beat && s1_enable_q;
  wire over = (s1_cells_q > CELLS_MAX);
  wire flagged = s1_short_q || s1_lost_q;
  wire [GEO_W-1:0] geo_new = {s1_rs_q, s1_ab_q, s1_base_q, s1_len_q, s1_m_q};
  wire geo_change = accept && geo_valid_q && (geo_new != geo_q);

  // CLEAR and a geometry change zero the counts at the end of this cycle,
  // after the group in this cycle has taken its decisions.
  wire clear_apply = csr_clear || geo_change;

  // The open visit ends or is dropped
  reg vis_drop_now;
  reg vis_end_now;
  reg [CMAP_K_W-1:0] visit_end_k;
  reg end_by_enable;

  always @(*) begin
    vis_drop_now  = 1'b0;
    vis_end_now   = 1'b0;
    visit_end_k   = csr_k;
    end_by_enable = 1'b0;
    if (vis_open_q) begin
      if (cut || geo_change) begin
        vis_drop_now = 1'b1;
      end else if (first_beat) begin
        visit_end_k = s1_k_q;
        if (!accept || over || (s1_bin_q != vis_bin_q) || (vis_groups_q == VISIT_MAX)) begin
          vis_end_now   = 1'b1;
          end_by_enable = !accept;
        end
      end else if (!grp_open_q) begin
        if (vis_drop_q || csr_clear) begin
          vis_drop_now = 1'b1;
        end else if (!csr_enable) begin
          vis_end_now   = 1'b1;
          end_by_enable = 1'b1;
        end
      end
    end
  end

  wire vis_closes = vis_drop_now || vis_end_now;
  wire hand_over = vis_end_now && (vis_g_q != {GROUPS_W{1'b0}});
  wire start_now = accept && !over && (!vis_open_q || vis_closes);
  wire cont_now = accept && !over && vis_open_q && !vis_closes;

  // Row state of the open visit
  wire cur_full = buf_full[cur_idx_q];
  wire cur_err = buf_err[cur_idx_q];
  wire cur_ready = cur_have_q && cur_full && !cur_err && !slot_ref[cur_idx_q];
  wire vis_ready = vis_complete_q || cur_ready;
  wire [COUNT_W-1:0] vis_count = vis_complete_q ? vis_cnt_q : row_count[cur_idx_q];

  // A buffer that the ending visit gives up keeps no row for the next one
  reg [NS-1:0] release_now;

  always @(*) begin
    release_now = {NS{1'b0}};
    for (i = 0; i < NB; i = i + 1) begin
      release_now[i] = cur_link[i] && vis_closes && !hand_over && !slot_ref[i] && !buf_wr[i];
    end
  end

  // Lookup of a new visit's bin. A geometry change clears the map before it.
  reg [NS-1:0] match;
  reg match_any;
  reg [BUF_W-1:0] match_idx;
  reg [NS-1:0] ref_now;

  always @(*) begin
    match_any = 1'b0;
    match_idx = {BUF_W{1'b0}};
    match     = {NS{1'b0}};
    ref_now   = {NS{1'b0}};
    // Over the whole index space, so that no read by match_idx meets an
    // entry that this block leaves unassigned
    for (i = 0; i < NS; i = i + 1) begin
      match[i]   = !geo_change && buf_tagv[i] && (row_tag[i] == s1_bin_q) && !release_now[i];
      ref_now[i] = slot_ref[i] || (hand_over && cur_link[i]);
      if (match[i]) begin
        match_any = 1'b1;
        match_idx = i[BUF_W-1:0];
      end
    end
  end

  assign cnt_look_bin = s1_bin_q;
  assign cnt_clear = clear_apply;

  // A row of count 0 is complete at once, even when its buffer still waits
  // for the row engine to look the count up.
  wire match_full = buf_full[match_idx] && !buf_err[match_idx];
  wire match_zero = buf_need[match_idx] && !cnt_look_valid;
  wire match_ready = match_any && !ref_now[match_idx] && (match_full || match_zero);
  wire new_slot_pend = (slot_wait[0] && (slot_bin_0 == s1_bin_q)) ||
      (slot_wait[1] && (slot_bin_1 == s1_bin_q));
  wire new_pend = !geo_change &&
      (new_slot_pend || (hand_over && !cur_have_q && (vis_bin_q == s1_bin_q)));
  wire new_zero = !match_any && !new_pend && (geo_change || !cnt_look_valid);
  wire new_ready = match_ready || new_zero;
  wire [COUNT_W-1:0] new_cnt = (match_ready && match_full) ? row_count[match_idx] : {COUNT_W{1'b0}};
  wire new_alloc = start_now && !match_any && !new_pend && alloc_any && !slot_alloc;
  wire blank_take = start_now && match_ready && !match_full;

  // The group's own decisions
  wire g_mapped = start_now ? new_ready : vis_ready;
  wire [COUNT_W-1:0] g_cnt = start_now ? new_cnt : vis_count;
  wire g_valid = g_mapped && (g_cnt >= s1_learn_q);
  wire g_acc_sel = start_now ? acc_next_q : vis_acc_q;
  wire g_held = slot_valid[g_acc_sel];
  wire g_acc = !flagged && !g_held;
  wire g_acc_first = start_now || (vis_g_q == {GROUPS_W{1'b0}});
  wire [BUF_W-1:0] g_buf = start_now ? (match_any ? match_idx : alloc_idx) : cur_idx_q;
  wire g_live = start_now || cont_now;

  assign dec_load = g_live;
  assign dec_beat = s1_valid && (s1_first ? g_live : grp_live_q);
  assign dec_valid = g_valid;
  assign dec_acc = g_acc;
  assign dec_acc_first = g_acc_first;
  assign dec_buf = g_buf;
  assign dec_acc_sel = g_acc_sel;
  assign dec_rs = s1_rs_q;
  assign dec_offset = s1_offset_q;

  // ===========================================================================
  // Groups and the open visit
  // ===========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grp_open_q <= 1'b0;
      grp_live_q <= 1'b0;
    end else if (first_beat) begin
      grp_open_q <= accept && !s1_last;
      grp_live_q <= g_live && !s1_last;
    end else if (s1_valid && s1_last) begin
      grp_open_q <= 1'b0;
      grp_live_q <= 1'b0;
    end
  end

  // An open visit without a buffer takes the buffer of its bin once one
  // holds it, and otherwise a free one unless its row is pending.
  reg cur_match_any;
  reg [BUF_W-1:0] cur_match_idx;

  always @(*) begin
    cur_match_any = 1'b0;
    cur_match_idx = {BUF_W{1'b0}};
    for (i = 0; i < NB; i = i + 1) begin
      if (buf_tagv[i] && (row_tag[i] == vis_bin_q)) begin
        cur_match_any = 1'b1;
        cur_match_idx = i[BUF_W-1:0];
      end
    end
  end

  wire cur_seek = vis_open_q && !vis_closes && !cur_have_q && !vis_drop_q && !clear_apply;
  wire cur_link_now = cur_seek && cur_match_any;
  wire cur_slot_pend = (slot_wait[0] && (slot_bin_0 == vis_bin_q)) ||
      (slot_wait[1] && (slot_bin_1 == vis_bin_q));
  wire cur_alloc = cur_seek && !cur_match_any && !cur_slot_pend && alloc_any && !slot_alloc;

  // The buffer that the visit takes, at its start or later
  wire link_take = (start_now && match_any) || cur_link_now;
  wire [BUF_W-1:0] link_idx = start_now ? match_idx : cur_match_idx;

  wire vis_takes = vis_open_q && !vis_closes && !vis_complete_q && cur_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vis_open_q     <= 1'b0;
      vis_bin_q      <= {BIN_W{1'b0}};
      vis_acc_q      <= 1'b0;
      vis_groups_q   <= {GROUPS_W{1'b0}};
      vis_g_q        <= {GROUPS_W{1'b0}};
      vis_drop_q     <= 1'b0;
      vis_complete_q <= 1'b0;
      vis_cnt_q      <= {COUNT_W{1'b0}};
      cur_have_q     <= 1'b0;
      cur_idx_q      <= {BUF_W{1'b0}};
      acc_next_q     <= 1'b0;
    end else begin
      if (vis_closes) begin
        vis_open_q <= 1'b0;
        cur_have_q <= 1'b0;
        vis_drop_q <= 1'b0;
      end

      if (start_now) begin
        vis_open_q     <= 1'b1;
        vis_bin_q      <= s1_bin_q;
        vis_acc_q      <= acc_next_q;
        acc_next_q     <= !acc_next_q;
        vis_groups_q   <= {{(GROUPS_W - 1) {1'b0}}, 1'b1};
        vis_g_q        <= {{(GROUPS_W - 1) {1'b0}}, g_acc};
        vis_drop_q     <= csr_clear;
        vis_complete_q <= new_ready;
        vis_cnt_q      <= new_cnt;
        cur_have_q     <= match_any || new_alloc;
        cur_idx_q      <= g_buf;
      end else begin
        if (cont_now) begin
          vis_groups_q <= vis_groups_q + 1'b1;
          vis_g_q      <= vis_g_q + {{(GROUPS_W - 1) {1'b0}}, g_acc};
        end
        if (csr_clear && vis_open_q && !vis_closes && (grp_open_q || cont_now)) begin
          vis_drop_q <= 1'b1;
        end
        if (vis_takes) begin
          vis_complete_q <= 1'b1;
          vis_cnt_q      <= vis_count;
        end
        if (cur_link_now) begin
          cur_have_q <= 1'b1;
          cur_idx_q  <= cur_match_idx;
        end else if (cur_alloc) begin
          cur_have_q <= 1'b1;
          cur_idx_q  <= alloc_idx;
        end
      end
    end
  end

  // ENABLE in force, for STATUS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enabled_q <= 1'b0;
    end else if (accept) begin
      enabled_q <= 1'b1;
    end else if (vis_end_now && end_by_enable) begin
      enabled_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Geometry, memory attributes and prefetch step
  // ===========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      geo_valid_q      <= 1'b0;
      geo_q            <= {GEO_W{1'b0}};
      geo_base_q       <= CMAP_RST_BASE;
      geo_ab_q         <= CMAP_RST_AB;
      geo_cells_q      <= {CELLS_W{1'b0}};
      attr_cache_q     <= CMAP_RST_CACHE;
      attr_prot_q      <= CMAP_RST_PROT;
      last_bin_valid_q <= 1'b0;
      last_bin_q       <= {BIN_W{1'b0}};
      step_q           <= STEP_RESET;
    end else if (accept) begin
      geo_valid_q      <= 1'b1;
      geo_q            <= geo_new;
      geo_base_q       <= s1_base_q;
      geo_ab_q         <= s1_ab_q;
      geo_cells_q      <= s1_cells_q[CELLS_W-1:0];
      attr_cache_q     <= s1_cache_q;
      attr_prot_q      <= s1_prot_q;
      last_bin_valid_q <= 1'b1;
      last_bin_q       <= s1_bin_q;
      if (last_bin_valid_q && !geo_change && (s1_bin_q != last_bin_q)) begin
        step_q <= s1_bin_q - last_bin_q;
      end
    end
  end

  assign axi_axcache = attr_cache_q;
  assign axi_axprot  = attr_prot_q;

  wire [BIN_W-1:0] bin_mask = ~({BIN_W{1'b1}} << geo_ab_q);
  wire [BIN_W-1:0] pf_bin = (vis_bin_q + step_q) & bin_mask;

  wire pf_slot_pend = (slot_wait[0] && (slot_bin_0 == pf_bin)) ||
      (slot_wait[1] && (slot_bin_1 == pf_bin));
  reg pf_hit;

  always @(*) begin
    pf_hit = 1'b0;
    for (i = 0; i < NB; i = i + 1) begin
      if (buf_tagv[i] && (row_tag[i] == pf_bin)) begin
        pf_hit = 1'b1;
      end
    end
  end

  wire pf_alloc = vis_open_q && !vis_closes && cur_have_q && !vis_drop_q && !first_beat &&
      !slot_alloc && !pf_slot_pend && !clear_apply && !pf_hit && (pf_bin != vis_bin_q) &&
      alloc_any;

  // ===========================================================================
  // Buffer table and row engine
  // ===========================================================================
  // A slot allocates first, then a new visit, the open visit and the prefetch
  wire alloc_take = slot_alloc || new_alloc || cur_alloc || pf_alloc;
  wire [BIN_W-1:0] alloc_bin = slot_alloc ? slot_alloc_bin :
      new_alloc ? s1_bin_q : cur_alloc ? vis_bin_q : pf_bin;

  // Rows of count 0 are allocated complete. An open visit that took its
  // count without a buffer took count 0.
  wire alloc_blank = slot_alloc ? slot_alloc_blank :
      new_alloc ? new_zero : cur_alloc && vis_complete_q;
  wire alloc_tagged = !(slot_alloc && slot_alloc_stale);

  pk_cmap_buf u_buf (
      .clk(clk),
      .rst_n(rst_n),
      .clear_apply(clear_apply),
      .cur_have(cur_have_q),
      .cur_idx(cur_idx_q),
      .vis_open(vis_open_q),
      .pf_bin(pf_bin),
      .link_take(link_take),
      .link_idx(link_idx),
      .blank_take(blank_take),
      .blank_idx(match_idx),
      .alloc_take(alloc_take),
      .alloc_bin(alloc_bin),
      .alloc_blank(alloc_blank),
      .alloc_tagged(alloc_tagged),
      .slot_valid(slot_valid),
      .slot_buf_valid(slot_buf_valid),
      .slot_wait(slot_wait),
      .slot_buf(slot_buf),
      .slot_bin(slot_bin),
      .slot_head(slot_head),
      .own_upd_run(own_upd_run),
      .own_upd_buf(own_upd_buf),
      .own_wout_buf(own_wout_buf),
      .upd_done(upd_done),
      .upd_enters(upd_enters),
      .upd_bin(upd_bin),
      .upd_newcnt(upd_newcnt),
      .wr_done(wr_done),
      .wr_kill(wr_kill),
      .wq_have(wq_have),
      .wq_bin(wq_bin),
      .wf_have(wf_have),
      .wf_bin(wf_bin),
      .geo_base(geo_base_q),
      .geo_cells(geo_cells_q),
      .cnt_rd_en(cnt_rd_en),
      .cnt_rd_ready(cnt_rd_ready),
      .cnt_rd_bin(cnt_rd_bin),
      .cnt_rd_count(cnt_rd_count),
      .rd_cmd_valid(rd_cmd_valid),
      .rd_cmd_ready(rd_cmd_ready),
      .rd_cmd_addr(rd_cmd_addr),
      .rd_cmd_beats(rd_cmd_beats),
      .rd_cmd_bin(rd_cmd_bin),
      .rd_done(rd_done),
      .rd_done_err(rd_done_err),
      .own_fill_buf(own_fill_buf),
      .cur_link(cur_link),
      .slot_ref(slot_ref),
      .alloc_any(alloc_any),
      .alloc_idx(alloc_idx),
      .buf_tag(buf_tag),
      .buf_tagv(buf_tagv),
      .buf_full(buf_full),
      .buf_err(buf_err),
      .buf_need(buf_need),
      .buf_wr(buf_wr),
      .buf_eng(buf_eng),
      .buf_cnt(buf_cnt),
      .eng_busy(eng_busy)
  );

  // ===========================================================================
  // Visit hand-off to the slots
  // ===========================================================================
  assign end_valid = hand_over;
  assign end_acc = vis_acc_q;
  assign end_ready = vis_ready || (cur_have_q && cur_err && !slot_ref[cur_idx_q]);
  assign end_cnt_valid = vis_ready;
  assign end_cnt = vis_count;
  assign end_buf_valid = cur_have_q;
  assign end_buf = cur_idx_q;
  assign end_bin = vis_bin_q;
  assign end_groups = vis_g_q;
  assign end_k = visit_end_k;
  assign end_cells = geo_cells_q;
  assign end_base = geo_base_q;
  assign vis_clear = clear_apply;

  // ===========================================================================
  // Events, status and probes
  // ===========================================================================
  wire ev_mapped_now = accept && !over && g_mapped;
  wire ev_acc_now = accept && !over && g_acc;
  wire ev_held_now = accept && !over && !flagged && g_held;

  localparam EV_W = 7;
  wire [EV_W-1:0] ev_now = {
    accept,
    ev_mapped_now,
    accept && !ev_mapped_now,
    accept && !ev_acc_now,
    accept && over,
    accept && flagged,
    ev_held_now
  };
  reg [EV_W-1:0] ev_pipe_q[0:EV_DELAY-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < EV_DELAY; i = i + 1) begin
        ev_pipe_q[i] <= {EV_W{1'b0}};
      end
    end else begin
      ev_pipe_q[0] <= ev_now;
      for (i = 1; i < EV_DELAY; i = i + 1) begin
        ev_pipe_q[i] <= ev_pipe_q[i-1];
      end
    end
  end

  assign {ev_group, ev_mapped, ev_unmapped, ev_not_acc, ev_oversize, ev_flagged, ev_acc_held} =
      ev_pipe_q[EV_DELAY-1];

  assign st_enabled = enabled_q;
  assign st_visit = vis_open_q;
  assign st_row_busy = eng_busy || wq_have || wf_have;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grp_event       <= 1'b0;
      grp_seq         <= {PK_CMAP_SEQ_W{1'b0}};
      grp_bin         <= {BIN_W{1'b0}};
      grp_mapped      <= 1'b0;
      grp_valid       <= 1'b0;
      grp_accumulated <= 1'b0;
    end else begin
      grp_event <= accept;
      if (accept) begin
        grp_seq         <= s1_seq_q;
        grp_bin         <= s1_bin_q;
        grp_mapped      <= ev_mapped_now;
        grp_valid       <= ev_mapped_now && g_valid;
        grp_accumulated <= ev_acc_now;
      end
    end
  end

endmodule
