// =============================================================================
// pk_cmap_buf.v : row buffer table and row engine
// =============================================================================

module pk_cmap_buf (
    clk,
    rst_n,
    clear_apply,
    cur_have,
    cur_idx,
    vis_open,
    pf_bin,
    link_take,
    link_idx,
    blank_take,
    blank_idx,
    alloc_take,
    alloc_bin,
    alloc_blank,
    alloc_tagged,
    slot_valid,
    slot_buf_valid,
    slot_wait,
    slot_buf,
    slot_bin,
    slot_head,
    own_upd_run,
    own_upd_buf,
    own_wout_buf,
    upd_done,
    upd_enters,
    upd_bin,
    upd_newcnt,
    wr_done,
    wr_kill,
    wq_have,
    wq_bin,
    wf_have,
    wf_bin,
    geo_base,
    geo_cells,
    cnt_rd_en,
    cnt_rd_ready,
    cnt_rd_bin,
    cnt_rd_count,
    rd_cmd_valid,
    rd_cmd_ready,
    rd_cmd_addr,
    rd_cmd_beats,
    rd_cmd_bin,
    rd_done,
    rd_done_err,
    own_fill_buf,
    cur_link,
    slot_ref,
    alloc_any,
    alloc_idx,
    buf_tag,
    buf_tagv,
    buf_full,
    buf_err,
    buf_need,
    buf_wr,
    buf_eng,
    buf_cnt,
    eng_busy
);

  `include "pk_cmap_defs.vh"

  // ---------------------------------------------------------------------------
  // Sizes and states
  // ---------------------------------------------------------------------------
  localparam BIN_W = CMAP_BIN_W;
  localparam COUNT_W = CMAP_COUNT_W;
  localparam CELLS_W = CMAP_CELLS_W;
  localparam BASE_W = CMAP_BASE_W;
  localparam AW = CMAP_AXI_AW;
  localparam NB = 3;  // row buffers
  localparam NS = 4;  // buffer index space, the last entry never used
  localparam BUF_W = 2;

  localparam ENG_W = 3;
  localparam [ENG_W-1:0] ENG_IDLE = 3'd0;  // no row request taken
  localparam [ENG_W-1:0] ENG_LOOK = 3'd1;  // count read issued
  localparam [ENG_W-1:0] ENG_DEC = 3'd2;  // count known
  localparam [ENG_W-1:0] ENG_REQ = 3'd3;  // row read offered
  localparam [ENG_W-1:0] ENG_FILL = 3'd4;  // row read in flight

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire clear_apply;
  input wire cur_have;
  input wire [BUF_W-1:0] cur_idx;
  input wire vis_open;
  input wire [BIN_W-1:0] pf_bin;
  input wire link_take;
  input wire [BUF_W-1:0] link_idx;
  input wire blank_take;
  input wire [BUF_W-1:0] blank_idx;
  input wire alloc_take;
  input wire [BIN_W-1:0] alloc_bin;
  input wire alloc_blank;
  input wire alloc_tagged;
  input wire [1:0] slot_valid;
  input wire [1:0] slot_buf_valid;
  input wire [1:0] slot_wait;
  input wire [2*BUF_W-1:0] slot_buf;
  input wire [2*BIN_W-1:0] slot_bin;
  input wire slot_head;
  input wire own_upd_run;
  input wire [BUF_W-1:0] own_upd_buf;
  input wire [BUF_W-1:0] own_wout_buf;
  input wire upd_done;
  input wire upd_enters;
  input wire [BIN_W-1:0] upd_bin;
  input wire [COUNT_W-1:0] upd_newcnt;
  input wire wr_done;
  input wire wr_kill;
  input wire wq_have;
  input wire [BIN_W-1:0] wq_bin;
  input wire wf_have;
  input wire [BIN_W-1:0] wf_bin;
  input wire [BASE_W-1:0] geo_base;
  input wire [CELLS_W-1:0] geo_cells;
  output wire cnt_rd_en;
  input wire cnt_rd_ready;
  output wire [BIN_W-1:0] cnt_rd_bin;
  input wire [COUNT_W-1:0] cnt_rd_count;
  output wire rd_cmd_valid;
  input wire rd_cmd_ready;
  output wire [AW-1:0] rd_cmd_addr;
  output wire [CMAP_BEATS_W-1:0] rd_cmd_beats;
  output wire [BIN_W-1:0] rd_cmd_bin;
  input wire rd_done;
  input wire rd_done_err;
  output wire [BUF_W-1:0] own_fill_buf;
  output reg [NS-1:0] cur_link;
  output reg [NS-1:0] slot_ref;
  output reg alloc_any;
  output reg [BUF_W-1:0] alloc_idx;
  output wire [NS*BIN_W-1:0] buf_tag;
  output wire [NS-1:0] buf_tagv;
  output wire [NS-1:0] buf_full;
  output wire [NS-1:0] buf_err;
  output wire [NS-1:0] buf_need;
  output wire [NS-1:0] buf_wr;
  output wire [NS-1:0] buf_eng;
  output wire [NS*COUNT_W-1:0] buf_cnt;
  output wire eng_busy;

  integer i;

  // ===========================================================================
  // State
  // ===========================================================================
  // Row buffers
  reg [BIN_W-1:0] buf_tag_q[0:NS-1];
  reg [NS-1:0] buf_tagv_q;  // holds, or will hold, the newest row of its tag
  reg [NS-1:0] buf_full_q;  // row complete
  reg [NS-1:0] buf_err_q;  // row read ended with an error
  reg [NS-1:0] buf_need_q;  // waiting for the row engine
  reg [NS-1:0] buf_wr_q;  // row write queued or without its last response
  reg [COUNT_W-1:0] buf_cnt_q[0:NS-1];

  // Row engine
  reg [ENG_W-1:0] eng_state_q;
  reg [BUF_W-1:0] eng_buf_q;
  reg [BIN_W-1:0] eng_bin_q;
  reg [COUNT_W-1:0] eng_cnt_q;

  // ===========================================================================
  // Buffer roles
  // ===========================================================================
  wire [BUF_W-1:0] slot_buf_0 = slot_buf[0+:BUF_W];
  wire [BUF_W-1:0] slot_buf_1 = slot_buf[BUF_W+:BUF_W];
  wire [BIN_W-1:0] slot_bin_0 = slot_bin[0+:BIN_W];
  wire [BIN_W-1:0] slot_bin_1 = slot_bin[BIN_W+:BIN_W];

  // Slot buffers, the older first
  wire [BUF_W-1:0] head_buf = slot_head ? slot_buf_1 : slot_buf_0;
  wire [BUF_W-1:0] tail_buf = slot_head ? slot_buf_0 : slot_buf_1;
  wire head_holds = slot_valid[slot_head] && slot_buf_valid[slot_head];
  wire tail_holds = slot_valid[!slot_head] && slot_buf_valid[!slot_head];

  reg [NS-1:0] eng_own;
  reg [NS-1:0] vis_hold;
  reg [NS-1:0] buf_free;
  reg [NS-1:0] buf_free_clean;

  // A buffer that the open visit takes in this cycle is held from this
  // cycle, so that no drop, cancel or allocation meets the take.
  always @(*) begin
    cur_link       = {NS{1'b0}};
    slot_ref       = {NS{1'b0}};
    eng_own        = {NS{1'b0}};
    vis_hold       = {NS{1'b0}};
    buf_free       = {NS{1'b0}};
    buf_free_clean = {NS{1'b0}};
    for (i = 0; i < NB; i = i + 1) begin
      cur_link[i] = cur_have && (cur_idx == i[BUF_W-1:0]);
      slot_ref[i] = (slot_valid[0] && slot_buf_valid[0] && (slot_buf_0 == i[BUF_W-1:0])) ||
          (slot_valid[1] && slot_buf_valid[1] && (slot_buf_1 == i[BUF_W-1:0]));
      eng_own[i] = (eng_state_q != ENG_IDLE) && (eng_buf_q == i[BUF_W-1:0]);
      vis_hold[i] = cur_link[i] || (link_take && (link_idx == i[BUF_W-1:0]));
      buf_free[i] = !vis_hold[i] && !slot_ref[i] && !buf_wr_q[i] && !buf_need_q[i] && !eng_own[i];
      buf_free_clean[i] = buf_free[i] && !buf_tagv_q[i];
    end
  end

  // Free buffer to allocate, one without a useful row first
  always @(*) begin
    alloc_any = |buf_free;
    alloc_idx = {BUF_W{1'b0}};
    for (i = NB - 1; i >= 0; i = i - 1) begin
      if (buf_free[i]) begin
        alloc_idx = i[BUF_W-1:0];
      end
    end
    for (i = NB - 1; i >= 0; i = i - 1) begin
      if (buf_free_clean[i]) begin
        alloc_idx = i[BUF_W-1:0];
      end
    end
  end

  // A queued request for a bin that is no longer wanted is dropped. A row
  // is kept only while it is filled, prefetched for the open visit, in use
  // or pending, because a visit takes no row but those.
  reg [NS-1:0] need_cancel;
  reg [NS-1:0] buf_drop;

  always @(*) begin
    need_cancel = {NS{1'b0}};
    buf_drop    = {NS{1'b0}};
    for (i = 0; i < NB; i = i + 1) begin
      buf_drop[i] = buf_free[i] && buf_tagv_q[i] && (!vis_open || (buf_tag_q[i] != pf_bin));
      need_cancel[i] = buf_need_q[i] && !vis_hold[i] && !slot_ref[i] && !eng_own[i] &&
          (!vis_open || (buf_tag_q[i] != pf_bin));
    end
  end

  // ===========================================================================
  // Pending rows
  // ===========================================================================
  // A waiting slot makes its bin pending
  wire eng_slot_pend = (slot_wait[0] && (slot_bin_0 == eng_bin_q)) ||
      (slot_wait[1] && (slot_bin_1 == eng_bin_q));

  // A row is not read while an update or a write of it is outstanding. The
  // engine's own buffer is left out, since a visit that ended before its
  // row arrived still needs that read.
  reg [NS-1:0] pend_hit;

  always @(*) begin
    pend_hit = {NS{1'b0}};
    for (i = 0; i < NB; i = i + 1) begin
      pend_hit[i] = (eng_buf_q != i[BUF_W-1:0]) && (slot_ref[i] || buf_wr_q[i]) &&
          (buf_tag_q[i] == eng_bin_q);
    end
  end

  wire eng_pending = (|pend_hit) || eng_slot_pend ||
      (own_upd_run && (own_upd_buf != eng_buf_q) && (upd_bin == eng_bin_q)) ||
      (wq_have && (wq_bin == eng_bin_q)) || (wf_have && (wf_bin == eng_bin_q));

  // ===========================================================================
  // Row engine: count lookup, then a row read
  // ===========================================================================
  reg eng_pick_any;
  reg [BUF_W-1:0] eng_pick;

  always @(*) begin
    eng_pick_any = |(buf_need_q & ~need_cancel);
    eng_pick = {BUF_W{1'b0}};
    for (i = NB - 1; i >= 0; i = i - 1) begin
      if (buf_need_q[i] && !need_cancel[i]) begin
        eng_pick = i[BUF_W-1:0];
      end
    end
    if (tail_holds && buf_need_q[tail_buf]) begin
      eng_pick = tail_buf;
    end
    if (head_holds && buf_need_q[head_buf]) begin
      eng_pick = head_buf;
    end
    if (cur_have && buf_need_q[cur_idx]) begin
      eng_pick = cur_idx;
    end
  end

  wire eng_live = buf_need_q[eng_buf_q] && !clear_apply;
  wire eng_zero = (eng_state_q == ENG_DEC) && eng_live && (cnt_rd_count == {COUNT_W{1'b0}});
  wire eng_issue = (eng_state_q == ENG_REQ) && eng_live && rd_cmd_ready;
  wire eng_filled = (eng_state_q == ENG_FILL) && rd_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_state_q <= ENG_IDLE;
      eng_buf_q   <= {BUF_W{1'b0}};
      eng_bin_q   <= {BIN_W{1'b0}};
      eng_cnt_q   <= {COUNT_W{1'b0}};
    end else begin
      case (eng_state_q)
        ENG_IDLE: begin
          if (eng_pick_any && !clear_apply) begin
            eng_state_q <= ENG_LOOK;
            eng_buf_q   <= eng_pick;
            eng_bin_q   <= buf_tag_q[eng_pick];
          end
        end
        ENG_LOOK: begin
          if (!eng_live) begin
            eng_state_q <= ENG_IDLE;
          end else if (cnt_rd_ready) begin
            eng_state_q <= ENG_DEC;
          end
        end
        ENG_DEC: begin
          eng_cnt_q <= cnt_rd_count;
          if (!eng_live || eng_zero || eng_pending) begin
            eng_state_q <= ENG_IDLE;
          end else begin
            eng_state_q <= ENG_REQ;
          end
        end
        ENG_REQ: begin
          if (!eng_live) begin
            eng_state_q <= ENG_IDLE;
          end else if (rd_cmd_ready) begin
            eng_state_q <= ENG_FILL;
          end
        end
        default: begin
          if (rd_done) begin
            eng_state_q <= ENG_IDLE;
          end
        end
      endcase
    end
  end

  assign cnt_rd_en = (eng_state_q == ENG_LOOK) && eng_live;
  assign cnt_rd_bin = eng_bin_q;

  assign rd_cmd_valid = (eng_state_q == ENG_REQ) && eng_live;
  assign rd_cmd_addr = {geo_base, {(AW - BASE_W) {1'b0}}} +
      {{(AW - BIN_W - 11) {1'b0}}, eng_bin_q, 11'd0};
  // Only the word bits are kept.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CELLS_W:0] geo_cells_up = {1'b0, geo_cells} + {{(CELLS_W - 1) {1'b0}}, 2'd3};
  /* verilator lint_on UNUSEDSIGNAL */

  assign rd_cmd_beats = geo_cells_up[CMAP_BEATS_W+1:2];
  assign rd_cmd_bin   = eng_bin_q;
  assign own_fill_buf = eng_buf_q;
  assign eng_busy     = eng_state_q != ENG_IDLE;

  // ===========================================================================
  // Buffer table
  // ===========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_tagv_q <= {NS{1'b0}};
      buf_full_q <= {NS{1'b0}};
      buf_err_q  <= {NS{1'b0}};
      buf_need_q <= {NS{1'b0}};
      buf_wr_q   <= {NS{1'b0}};
      for (i = 0; i < NS; i = i + 1) begin
        buf_tag_q[i] <= {BIN_W{1'b0}};
        buf_cnt_q[i] <= {COUNT_W{1'b0}};
      end
    end else begin
      // Requests no longer wanted
      buf_need_q <= buf_need_q & ~need_cancel;
      buf_tagv_q <= buf_tagv_q & ~need_cancel & ~buf_drop;

      // Row engine
      if (eng_zero) begin
        buf_need_q[eng_buf_q] <= 1'b0;
        buf_full_q[eng_buf_q] <= 1'b1;
        buf_err_q[eng_buf_q]  <= 1'b0;
        buf_cnt_q[eng_buf_q]  <= {COUNT_W{1'b0}};
      end
      if (eng_issue) begin
        buf_need_q[eng_buf_q] <= 1'b0;
      end
      if (eng_filled) begin
        if (buf_tagv_q[eng_buf_q]) begin
          buf_full_q[eng_buf_q] <= !rd_done_err;
          buf_err_q[eng_buf_q]  <= rd_done_err;
          buf_cnt_q[eng_buf_q]  <= eng_cnt_q;
          if (rd_done_err && !vis_hold[eng_buf_q] && !slot_ref[eng_buf_q]) begin
            buf_tagv_q[eng_buf_q] <= 1'b0;
          end
        end else begin
          buf_full_q[eng_buf_q] <= 1'b0;
          buf_err_q[eng_buf_q]  <= 1'b0;
        end
      end

      // Update and write back
      if (upd_done) begin
        buf_wr_q[own_upd_buf] <= 1'b1;
        if (upd_enters) begin
          buf_full_q[own_upd_buf] <= 1'b1;
          buf_err_q[own_upd_buf]  <= 1'b0;
          buf_cnt_q[own_upd_buf]  <= upd_newcnt;
        end
      end
      if (wr_done) begin
        buf_wr_q[own_wout_buf] <= 1'b0;
      end
      if (wr_kill && buf_tagv_q[own_wout_buf] && (buf_tag_q[own_wout_buf] == wf_bin)) begin
        buf_cnt_q[own_wout_buf] <= {COUNT_W{1'b0}};
      end

      // A row of count 0 taken from a waiting buffer needs no lookup
      if (blank_take) begin
        buf_need_q[blank_idx] <= 1'b0;
        buf_full_q[blank_idx] <= 1'b1;
        buf_err_q[blank_idx]  <= 1'b0;
        buf_cnt_q[blank_idx]  <= {COUNT_W{1'b0}};
      end

      // Clear: no row is kept and no request stands
      if (clear_apply) begin
        buf_tagv_q <= {NS{1'b0}};
        buf_need_q <= {NS{1'b0}};
      end

      // Allocation, after the clear so that a geometry change keeps it. A
      // row known to have count 0 is complete at once, and the buffer of a
      // slot from before a clear holds no row for later visits.
      if (alloc_take) begin
        buf_tag_q[alloc_idx]  <= alloc_bin;
        buf_tagv_q[alloc_idx] <= alloc_tagged;
        buf_full_q[alloc_idx] <= alloc_blank;
        buf_err_q[alloc_idx]  <= 1'b0;
        buf_need_q[alloc_idx] <= !alloc_blank;
        if (alloc_blank) begin
          buf_cnt_q[alloc_idx] <= {COUNT_W{1'b0}};
        end
      end
    end
  end

  assign buf_tag  = {buf_tag_q[3], buf_tag_q[2], buf_tag_q[1], buf_tag_q[0]};
  assign buf_tagv = buf_tagv_q;
  assign buf_full = buf_full_q;
  assign buf_err  = buf_err_q;
  assign buf_need = buf_need_q;
  assign buf_wr   = buf_wr_q;
  assign buf_eng  = eng_own;
  assign buf_cnt  = {buf_cnt_q[3], buf_cnt_q[2], buf_cnt_q[1], buf_cnt_q[0]};

endmodule
