// =============================================================================
// pk_cmap_slot.v : ended visits, update start and row writes
// =============================================================================

module pk_cmap_slot (
    clk,
    rst_n,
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
    cell_acc_busy,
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
    upd_start,
    upd_cells,
    upd_groups,
    upd_k,
    upd_count,
    upd_done,
    own_upd_run,
    own_upd_buf,
    own_upd_acc,
    upd_bin,
    upd_enters,
    upd_newcnt,
    zero_en,
    zero_buf,
    zero_addr,
    wr_cmd_valid,
    wr_cmd_ready,
    wr_cmd_addr,
    wr_cmd_beats,
    wr_cmd_bin,
    wr_done,
    wr_done_err,
    wq_have,
    wq_bin,
    wf_have,
    own_wout_buf,
    wf_bin,
    wr_kill,
    st_upd_busy,
    vis_event,
    vis_bin,
    vis_groups,
    vis_read_err
);

  `include "pk_cmap_defs.vh"

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam BIN_W = CMAP_BIN_W;
  localparam COUNT_W = CMAP_COUNT_W;
  localparam GROUPS_W = CMAP_GROUPS_W;
  localparam CELLS_W = CMAP_CELLS_W;
  localparam BASE_W = CMAP_BASE_W;
  localparam AW = CMAP_AXI_AW;
  localparam NS = 4;  // buffer index space, the last entry never used
  localparam BUF_W = 2;

  localparam [COUNT_W-1:0] COUNT_MAX = CMAP_COUNT_MAX;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire end_valid;
  input wire end_acc;
  input wire end_ready;
  input wire end_cnt_valid;
  input wire [COUNT_W-1:0] end_cnt;
  input wire end_buf_valid;
  input wire [BUF_W-1:0] end_buf;
  input wire [BIN_W-1:0] end_bin;
  input wire [GROUPS_W-1:0] end_groups;
  input wire [CMAP_K_W-1:0] end_k;
  input wire [CELLS_W-1:0] end_cells;
  input wire [BASE_W-1:0] end_base;
  input wire vis_clear;
  input wire [NS-1:0] buf_full;
  input wire [NS-1:0] buf_err;
  input wire [NS-1:0] buf_need;
  input wire [NS-1:0] buf_wr;
  input wire [NS-1:0] buf_eng;
  input wire [NS*COUNT_W-1:0] buf_cnt;
  input wire alloc_any;
  input wire [BUF_W-1:0] alloc_idx;
  input wire [1:0] cell_acc_busy;
  output reg [1:0] slot_valid;
  output reg [1:0] slot_buf_valid;
  output wire [2*BUF_W-1:0] slot_buf;
  output wire [2*BIN_W-1:0] slot_bin;
  output reg slot_head;
  output wire [1:0] slot_stale;
  output wire slot_alloc;
  output wire [BIN_W-1:0] slot_alloc_bin;
  output wire slot_alloc_blank;
  output wire slot_alloc_stale;
  output wire upd_start;
  output wire [CELLS_W-1:0] upd_cells;
  output wire [GROUPS_W-1:0] upd_groups;
  output wire [CMAP_K_W-1:0] upd_k;
  output wire [COUNT_W-1:0] upd_count;
  input wire upd_done;
  output reg own_upd_run;
  output reg [BUF_W-1:0] own_upd_buf;
  output reg own_upd_acc;
  output reg [BIN_W-1:0] upd_bin;
  output wire upd_enters;
  output reg [COUNT_W-1:0] upd_newcnt;
  output wire zero_en;
  output wire [BUF_W-1:0] zero_buf;
  output wire [CMAP_BEAT_W-1:0] zero_addr;
  output wire wr_cmd_valid;
  input wire wr_cmd_ready;
  output wire [AW-1:0] wr_cmd_addr;
  output wire [CMAP_BEATS_W-1:0] wr_cmd_beats;
  output wire [BIN_W-1:0] wr_cmd_bin;
  input wire wr_done;
  input wire wr_done_err;
  output reg wq_have;
  output reg [BIN_W-1:0] wq_bin;
  output reg wf_have;
  output reg [BUF_W-1:0] own_wout_buf;
  output reg [BIN_W-1:0] wf_bin;
  output wire wr_kill;
  output wire st_upd_busy;
  output reg vis_event;
  output reg [BIN_W-1:0] vis_bin;
  output reg [GROUPS_W-1:0] vis_groups;
  output reg vis_read_err;

  integer i;

  // ---------------------------------------------------------------------------
  // Slots, one per accumulator
  // ---------------------------------------------------------------------------
  reg [1:0] slot_stale_q;  // started before a clear, so it enters no count
  reg [1:0] slot_cnt_valid_q;  // the visit took its count
  reg [BUF_W-1:0] slot_buf_q[0:1];
  reg [BIN_W-1:0] slot_bin_q[0:1];
  reg [GROUPS_W-1:0] slot_g_q[0:1];
  reg [CMAP_K_W-1:0] slot_k_q[0:1];
  reg [COUNT_W-1:0] slot_cnt_q[0:1];
  reg [CELLS_W-1:0] slot_cells_q[0:1];
  reg [BASE_W-1:0] slot_base_q[0:1];

  reg upd_stale_q;
  reg [AW-1:0] upd_addr_q;
  reg [CMAP_BEATS_W-1:0] upd_beats_q;

  reg [BUF_W-1:0] wq_buf_q;
  reg [AW-1:0] wq_addr_q;
  reg [CMAP_BEATS_W-1:0] wq_beats_q;
  reg wq_stale_q;
  reg wf_stale_q;

  assign slot_buf   = {slot_buf_q[1], slot_buf_q[0]};
  assign slot_bin   = {slot_bin_q[1], slot_bin_q[0]};
  assign slot_stale = slot_stale_q;

  // The visit took count 0, so its row needs nothing from memory
  reg [1:0] slot_blank;

  always @(*) begin
    for (i = 0; i < 2; i = i + 1) begin
      slot_blank[i] = slot_cnt_valid_q[i] && (slot_cnt_q[i] == {COUNT_W{1'b0}});
    end
  end

  // An ended visit without a buffer takes the next free one before any
  // other request, because its accumulator stays held until its update.
  wire [1:0] slot_wait = slot_valid & ~slot_buf_valid;
  wire slot_alloc_idx = slot_wait[slot_head] ? slot_head : !slot_head;

  assign slot_alloc = (|slot_wait) && alloc_any && !vis_clear;
  assign slot_alloc_bin = slot_bin_q[slot_alloc_idx];
  assign slot_alloc_blank = slot_blank[slot_alloc_idx];
  assign slot_alloc_stale = slot_stale_q[slot_alloc_idx];

  // A slot's row is done when read, taken from an update or read in error
  reg [1:0] slot_row_done;

  always @(*) begin
    for (i = 0; i < 2; i = i + 1) begin
      slot_row_done[i] = slot_buf_valid[i] &&
          (buf_full[slot_buf_q[i]] || buf_err[slot_buf_q[i]]) &&
          !buf_need[slot_buf_q[i]] && !buf_eng[slot_buf_q[i]];
    end
  end

  // ---------------------------------------------------------------------------
  // Update start
  // ---------------------------------------------------------------------------
  // The head slot starts once its row is done, its buffer has no write left
  // and the cell path has written the last sums of its accumulator.
  wire head = slot_head;
  wire [BUF_W-1:0] head_buf = slot_buf_q[head];
  wire head_go = slot_valid[head] && slot_row_done[head] && !buf_wr[head_buf] && !own_upd_run &&
      !upd_done && !wq_have && !cell_acc_busy[head];

  wire head_err = buf_err[head_buf];
  wire [COUNT_W-1:0] head_buf_cnt = buf_cnt[head_buf*COUNT_W+:COUNT_W];
  wire [COUNT_W-1:0] head_cnt = head_err ? {COUNT_W{1'b0}} :
      slot_cnt_valid_q[head] ? slot_cnt_q[head] : head_buf_cnt;
  wire [COUNT_W-1:0] head_newcnt = (head_cnt == COUNT_MAX) ? COUNT_MAX : head_cnt + 1'b1;
  wire [CELLS_W-1:0] head_cells = slot_cells_q[head];
  // Only the word bits are kept.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CELLS_W:0] head_cells_up = {1'b0, head_cells} + {{(CELLS_W - 1) {1'b0}}, 2'd3};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CMAP_BEATS_W-1:0] head_beats = head_cells_up[CMAP_BEATS_W+1:2];
  wire [AW-1:0] head_addr = {slot_base_q[head], {(AW - BASE_W) {1'b0}}} +
      {{(AW - BIN_W - 11) {1'b0}}, slot_bin_q[head], 11'd0};

  assign upd_start  = head_go;
  assign upd_cells  = head_cells;
  assign upd_groups = slot_g_q[head];
  assign upd_k      = slot_k_q[head];
  assign upd_count  = head_cnt;

  // A row taken with count 0 has its padding entries written back as 0, so
  // its last word is zeroed as the update starts, before the update reads
  // it. Only the word bits of n - 1 are kept.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CELLS_W-1:0] head_last_cell = head_cells - 1'b1;
  /* verilator lint_on UNUSEDSIGNAL */

  assign zero_en   = head_go && !head_err && (head_cnt == {COUNT_W{1'b0}});
  assign zero_buf  = head_buf;
  assign zero_addr = head_last_cell[CELLS_W-2:2];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_upd_run <= 1'b0;
      own_upd_acc <= 1'b0;
      own_upd_buf <= {BUF_W{1'b0}};
      upd_bin     <= {BIN_W{1'b0}};
      upd_addr_q  <= {AW{1'b0}};
      upd_beats_q <= {CMAP_BEATS_W{1'b0}};
      upd_newcnt  <= {COUNT_W{1'b0}};
      upd_stale_q <= 1'b0;
    end else if (head_go) begin
      own_upd_run <= 1'b1;
      own_upd_acc <= head;
      own_upd_buf <= head_buf;
      upd_bin     <= slot_bin_q[head];
      upd_addr_q  <= head_addr;
      upd_beats_q <= head_beats;
      upd_newcnt  <= head_newcnt;
      upd_stale_q <= slot_stale_q[head] || vis_clear;
    end else begin
      if (upd_done) begin
        own_upd_run <= 1'b0;
      end
      if (vis_clear) begin
        upd_stale_q <= 1'b1;
      end
    end
  end

  assign upd_enters = upd_done && !upd_stale_q && !vis_clear;

  // ---------------------------------------------------------------------------
  // Row writes: one queued behind the one in flight
  // ---------------------------------------------------------------------------
  wire wq_take = wq_have && wr_cmd_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_have      <= 1'b0;
      wq_buf_q     <= {BUF_W{1'b0}};
      wq_bin       <= {BIN_W{1'b0}};
      wq_addr_q    <= {AW{1'b0}};
      wq_beats_q   <= {CMAP_BEATS_W{1'b0}};
      wq_stale_q   <= 1'b0;
      wf_have      <= 1'b0;
      own_wout_buf <= {BUF_W{1'b0}};
      wf_bin       <= {BIN_W{1'b0}};
      wf_stale_q   <= 1'b0;
    end else begin
      if (upd_done) begin
        wq_have    <= 1'b1;
        wq_buf_q   <= own_upd_buf;
        wq_bin     <= upd_bin;
        wq_addr_q  <= upd_addr_q;
        wq_beats_q <= upd_beats_q;
        wq_stale_q <= upd_stale_q || vis_clear;
      end else if (wq_take) begin
        wq_have <= 1'b0;
      end else if (vis_clear) begin
        wq_stale_q <= 1'b1;
      end

      // The last response of the row before comes in the cycle that the
      // next row is taken, and still belongs to the row before.
      if (wq_take) begin
        wf_have      <= 1'b1;
        own_wout_buf <= wq_buf_q;
        wf_bin       <= wq_bin;
        wf_stale_q   <= wq_stale_q || vis_clear;
      end else if (wr_done) begin
        wf_have <= 1'b0;
      end else if (vis_clear) begin
        wf_stale_q <= 1'b1;
      end
    end
  end

  assign wr_cmd_valid = wq_have;
  assign wr_cmd_addr = wq_addr_q;
  assign wr_cmd_beats = wq_beats_q;
  assign wr_cmd_bin = wq_bin;

  // A write error on a row written since the last clear zeroes its count
  assign wr_kill = wr_done && wr_done_err && !wf_stale_q && !vis_clear;

  // ---------------------------------------------------------------------------
  // Slot state
  // ---------------------------------------------------------------------------
  // At a clear, a slot whose row is done or has count 0 still runs and
  // writes its row without a count, while a slot still waiting for its row
  // is dropped.
  reg [1:0] slot_valid_nx;
  reg slot_head_nx;

  always @(*) begin
    slot_valid_nx = slot_valid;
    if (upd_done) begin
      slot_valid_nx[own_upd_acc] = 1'b0;
    end
    if (vis_clear) begin
      for (i = 0; i < 2; i = i + 1) begin
        if (slot_valid[i] && !slot_row_done[i] && !slot_blank[i] &&
            !(own_upd_run && (own_upd_acc == i[0]))) begin
          slot_valid_nx[i] = 1'b0;
        end
      end
    end
    if (end_valid && !(vis_clear && !end_ready)) begin
      slot_valid_nx[end_acc] = 1'b1;
    end

    slot_head_nx = slot_head;
    if (end_valid && !slot_valid_nx[!end_acc]) begin
      slot_head_nx = end_acc;
    end
    if (!slot_valid_nx[slot_head_nx]) begin
      slot_head_nx = !slot_head_nx;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid       <= 2'b00;
      slot_head        <= 1'b0;
      slot_stale_q     <= 2'b00;
      slot_cnt_valid_q <= 2'b00;
      slot_buf_valid   <= 2'b00;
      for (i = 0; i < 2; i = i + 1) begin
        slot_buf_q[i]   <= {BUF_W{1'b0}};
        slot_bin_q[i]   <= {BIN_W{1'b0}};
        slot_g_q[i]     <= {GROUPS_W{1'b0}};
        slot_k_q[i]     <= {CMAP_K_W{1'b0}};
        slot_cnt_q[i]   <= {COUNT_W{1'b0}};
        slot_cells_q[i] <= {CELLS_W{1'b0}};
        slot_base_q[i]  <= {BASE_W{1'b0}};
      end
    end else begin
      slot_valid <= slot_valid_nx;
      slot_head  <= slot_head_nx;
      if (vis_clear) begin
        slot_stale_q <= 2'b11;
      end
      if (end_valid) begin
        slot_stale_q[end_acc]     <= vis_clear;
        slot_cnt_valid_q[end_acc] <= end_cnt_valid;
        slot_buf_valid[end_acc]   <= end_buf_valid;
        slot_buf_q[end_acc]       <= end_buf;
        slot_bin_q[end_acc]       <= end_bin;
        slot_g_q[end_acc]         <= end_groups;
        slot_k_q[end_acc]         <= end_k;
        slot_cnt_q[end_acc]       <= end_cnt;
        slot_cells_q[end_acc]     <= end_cells;
        slot_base_q[end_acc]      <= end_base;
      end
      if (slot_alloc) begin
        slot_buf_valid[slot_alloc_idx] <= 1'b1;
        slot_buf_q[slot_alloc_idx]     <= alloc_idx;
      end
    end
  end

  assign st_upd_busy = own_upd_run || (|slot_valid);

  // ---------------------------------------------------------------------------
  // Probe of the visit handed to the update
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vis_event    <= 1'b0;
      vis_bin      <= {BIN_W{1'b0}};
      vis_groups   <= {GROUPS_W{1'b0}};
      vis_read_err <= 1'b0;
    end else begin
      vis_event <= head_go;
      if (head_go) begin
        vis_bin      <= slot_bin_q[head];
        vis_groups   <= slot_g_q[head];
        vis_read_err <= head_err;
      end
    end
  end

endmodule
