// =============================================================================
// pk_plx_asc_ids_formal.sv : free id pool harness for induction
// =============================================================================

module pk_plx_asc_ids_formal #(
    parameter PLOT_MAX = 8
) (
    input logic clk,
    input logic rst_n,

    // id events of the pass and the report unit
    input logic                      alloc,
    input logic                      free_valid,
    input logic [$clog2(PLOT_MAX):0] free_id,
    input logic                      ret_valid,
    input logic [$clog2(PLOT_MAX):0] ret_id
);

  `include "pk_plx_defs.vh"

  localparam IDS = 2 * PLOT_MAX;
  localparam RAM_AW = $clog2(IDS);
  localparam [3:0] POOL_RET_MAX = 4'd5;

  // ---------------------------------------------------------------------------
  // Reset in the first cycle only
  // ---------------------------------------------------------------------------
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb assume (rst_n == !init_q);

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  logic [PLX_ID_W-1:0] alloc_id;
  logic                avail;
  logic                ret_ready;

  pk_plx_asc_ids #(
      .PLOT_MAX(PLOT_MAX)
  ) u_ids (
      .clk       (clk),
      .rst_n     (rst_n),
      .alloc     (alloc),
      .alloc_id  (alloc_id),
      .avail     (avail),
      .free_valid(free_valid),
      .free_id   (free_id),
      .ret_valid (ret_valid),
      .ret_id    (ret_id),
      .ret_ready (ret_ready)
  );

  wire id_take = alloc && avail;
  wire id_ret = ret_valid && ret_ready;

  // ---------------------------------------------------------------------------
  // Shadow of free ids
  // ---------------------------------------------------------------------------
  logic [IDS-1:0] free_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q <= '1;
    end else begin
      if (id_take) free_q[alloc_id] <= 1'b0;
      if (free_valid) free_q[free_id] <= 1'b1;
      if (id_ret) free_q[ret_id] <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Rest of the unit and the report unit
  // ---------------------------------------------------------------------------
  // A merge or a dropped close gives back an open id and a return a closed
  // one, so neither names a free id. The association harness asserts the
  // first (a_merge_open, a_close_open, a_one_free) and assumes the second of
  // the report unit.
  always_comb begin
    if (free_valid) assume (!free_q[free_id]);
    if (ret_valid) assume (!free_q[ret_id]);
    if (free_valid && ret_valid) assume (free_id != ret_id);
  end

  always_ff @(posedge clk) begin
    if (rst_n && !init_q) begin
      if ($past(ret_valid && !ret_ready && rst_n)) assume (ret_valid && ret_id == $past(ret_id));
    end
  end

  // ---------------------------------------------------------------------------
  // Places of every free id
  // ---------------------------------------------------------------------------
  wire [RAM_AW:0] spill_used = u_ids.ids_wr_ptr_q - u_ids.ids_rd_ptr_q;
  wire [PLX_ID_W-1:0] inflight_id = u_ids.u_ram.g_model.u_model.ram_rdata_q;

  // One bit per place, so a free id must match exactly one of them.
  localparam PLACES = PLX_ID_POOL + IDS + 2;

  logic [PLACES-1:0] free_places[IDS];

  always_comb begin
    for (int id = 0; id < IDS; id++) begin
      for (int slot = 0; slot < PLX_ID_POOL; slot++) begin
        free_places[id][slot] = slot < u_ids.ids_cnt_q && u_ids.ids_pool_q[slot] == id;
      end
      for (int addr = 0; addr < IDS; addr++) begin
        free_places[id][PLX_ID_POOL+addr] = RAM_AW'(addr - u_ids.ids_rd_ptr_q) < spill_used &&
                                            u_ids.u_ram.g_model.u_model.ram_mem[addr] == id;
      end
      free_places[id][PLACES-2] = u_ids.ids_inflight_q && inflight_id == id;
      free_places[id][PLACES-1] = u_ids.ids_counting && id >= u_ids.ids_count_q;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_comb begin
    if (rst_n) begin
      a_alloc_free : assert (!id_take || free_q[alloc_id]);
      a_pool_bound : assert (u_ids.ids_cnt_q <= 4'd8);
      a_spill_bound : assert (spill_used <= IDS);
    end
  end

  for (genvar id = 0; id < IDS; id++) begin : g_place
    always_comb begin
      if (rst_n) begin
        a_free_place :
        assert (free_q[id] ? (free_places[id] != '0 && (free_places[id] & (free_places[id] - 1'b1)) == '0) :
                             free_places[id] == '0);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Invariants for induction
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      a_ids_ret_ready : assert (!ret_ready || u_ids.ids_cnt_q <= POOL_RET_MAX);
      a_ids_count : assert (u_ids.ids_count_q <= IDS);
      a_ids_counting : assert (!u_ids.ids_counting || (u_ids.ids_rd_ptr_q == '0 && !u_ids.ids_inflight_q));
      a_ids_inflight : assert (!u_ids.ids_inflight_q || u_ids.ids_cnt_q <= 4'd5);
    end
  end

  // ---------------------------------------------------------------------------
  // Reach
  // ---------------------------------------------------------------------------
  logic [IDS-1:0] taken_q;
  logic counted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q   <= '0;
      counted_q <= 1'b0;
    end else begin
      if (id_take) taken_q[alloc_id] <= 1'b1;
      if (!u_ids.ids_counting) counted_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_ids_spill : cover (u_ids.ids_spill && counted_q);
      c_ids_refill : cover (u_ids.ids_inflight_q && counted_q);
      c_ids_reuse : cover (id_take && taken_q[alloc_id]);
    end
  end

endmodule
