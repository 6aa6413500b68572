// =============================================================================
// pk_plx_asc_ids.v : free plot ids, counted at reset
// =============================================================================

module pk_plx_asc_ids #(
    parameter PLOT_MAX = 256
) (
    clk,
    rst_n,
    alloc,
    alloc_id,
    avail,
    free_valid,
    free_id,
    ret_valid,
    ret_id,
    ret_ready
);

  `include "pk_plx_defs.vh"

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam IDS = 2 * PLOT_MAX;
  localparam RAM_AW = $clog2(IDS);
  localparam PTR_W = RAM_AW + 1;
  localparam POOL = PLX_ID_POOL;
  localparam POOL_W = 4;
  localparam SLOT_W = 3;
  localparam [POOL_W-1:0] POOL_SPILL = 4'd6;
  localparam [POOL_W-1:0] POOL_REFILL = 4'd4;
  localparam [POOL_W-1:0] POOL_RET_MAX = 4'd5;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire alloc;
  output wire [PLX_ID_W-1:0] alloc_id;
  output wire avail;
  input wire free_valid;
  input wire [PLX_ID_W-1:0] free_id;
  input wire ret_valid;
  input wire [PLX_ID_W-1:0] ret_id;
  output reg ret_ready;

  // ---------------------------------------------------------------------------
  // Pool and spill RAM control
  // ---------------------------------------------------------------------------
  // The pool is a small stack of flops in front of a RAM queue. Ids are
  // spilled to the RAM when the pool fills and read back when it runs low,
  // so the RAM sees at most one access per cycle and never a read of an
  // unwritten word.
  reg [PLX_ID_W-1:0] ids_pool_q[0:POOL-1];
  reg [POOL_W-1:0] ids_cnt_q;
  reg [PLX_ID_W:0] ids_count_q;
  reg [PTR_W-1:0] ids_wr_ptr_q;
  reg [PTR_W-1:0] ids_rd_ptr_q;
  reg ids_inflight_q;
  wire ids_counting;
  wire ids_ram_empty;
  wire ids_alloc;
  wire ids_spill;
  wire ids_refill;
  wire ids_ram_rd;
  wire ids_ret;
  wire [PLX_ID_W-1:0] ids_ram_rdata;
  wire [PLX_ID_W-1:0] ids_top;
  wire [SLOT_W-1:0] ids_top_slot;
  wire [POOL_W-1:0] ids_base;
  wire [POOL_W-1:0] ids_cnt_next;
  wire ids_in_refill;
  wire [PLX_ID_W-1:0] ids_in_refill_id;

  assign ids_counting = (ids_count_q != IDS[PLX_ID_W:0]);
  assign ids_ram_empty = (ids_wr_ptr_q == ids_rd_ptr_q);
  assign ids_alloc = alloc && (ids_cnt_q != {POOL_W{1'b0}});
  assign ids_spill = !ids_alloc && (ids_cnt_q >= POOL_SPILL);
  assign ids_refill     = !ids_spill && ((ids_cnt_q + {{(POOL_W-1){1'b0}}, ids_inflight_q}) < POOL_REFILL);
  assign ids_ram_rd = ids_refill && !ids_counting && !ids_ram_empty;
  assign ids_ret = ret_valid && ret_ready;
  assign ids_top_slot = ids_cnt_q[SLOT_W-1:0] - 1'b1;
  assign ids_top = ids_pool_q[ids_top_slot];

  assign alloc_id = ids_top;
  assign avail = (ids_cnt_q != {POOL_W{1'b0}});

  // An id from the reset count goes straight in, a RAM word one cycle later.
  assign ids_in_refill = ids_inflight_q || (ids_refill && ids_counting);
  assign ids_in_refill_id = ids_inflight_q ? ids_ram_rdata : ids_count_q[PLX_ID_W-1:0];

  assign ids_base = ids_cnt_q - {{(POOL_W - 1) {1'b0}}, (ids_alloc || ids_spill)};
  assign ids_cnt_next = ids_base + {{(POOL_W-1){1'b0}}, free_valid}
                      + {{(POOL_W-1){1'b0}}, ids_ret}
                      + {{(POOL_W-1){1'b0}}, ids_in_refill};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ids_cnt_q      <= {POOL_W{1'b0}};
      ids_count_q    <= {(PLX_ID_W + 1) {1'b0}};
      ids_wr_ptr_q   <= {PTR_W{1'b0}};
      ids_rd_ptr_q   <= {PTR_W{1'b0}};
      ids_inflight_q <= 1'b0;
      ret_ready      <= 1'b0;
    end else begin
      ids_cnt_q      <= ids_cnt_next;
      ids_inflight_q <= ids_ram_rd;
      ret_ready      <= (ids_cnt_next <= POOL_RET_MAX);
      if (ids_refill && ids_counting) begin
        ids_count_q <= ids_count_q + 1'b1;
      end
      if (ids_spill) begin
        ids_wr_ptr_q <= ids_wr_ptr_q + 1'b1;
      end
      if (ids_ram_rd) begin
        ids_rd_ptr_q <= ids_rd_ptr_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pool entries
  // ---------------------------------------------------------------------------
  // Entries above the count are free slots and are written in source order.
  wire [POOL_W-1:0] ids_slot_free;
  wire [POOL_W-1:0] ids_slot_ret;
  wire [POOL_W-1:0] ids_slot_refill;

  assign ids_slot_free   = ids_base;
  assign ids_slot_ret    = ids_base + {{(POOL_W-1){1'b0}}, free_valid};
  assign ids_slot_refill = ids_slot_ret + {{(POOL_W-1){1'b0}}, ids_ret};

  integer slot;
  always @(posedge clk) begin
    for (slot = 0; slot < POOL; slot = slot + 1) begin
      if (free_valid && (ids_slot_free == slot[POOL_W-1:0])) begin
        ids_pool_q[slot] <= free_id;
      end else if (ids_ret && (ids_slot_ret == slot[POOL_W-1:0])) begin
        ids_pool_q[slot] <= ret_id;
      end else if (ids_in_refill && (ids_slot_refill == slot[POOL_W-1:0])) begin
        ids_pool_q[slot] <= ids_in_refill_id;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Spill RAM
  // ---------------------------------------------------------------------------
  wire ids_ram_en;
  wire [RAM_AW-1:0] ids_ram_addr;

  assign ids_ram_en   = ids_spill || ids_ram_rd;
  assign ids_ram_addr = ids_spill ? ids_wr_ptr_q[RAM_AW-1:0] : ids_rd_ptr_q[RAM_AW-1:0];

  pk_ram_sp #(
      .DEPTH(IDS),
      .WIDTH(PLX_ID_W)
  ) u_ram (
      .clk  (clk),
      .en   (ids_ram_en),
      .we   (ids_spill),
      .addr (ids_ram_addr),
      .wdata(ids_top),
      .rdata(ids_ram_rdata)
  );

endmodule
