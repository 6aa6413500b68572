// =============================================================================
// pk_plx_run_cells_formal.sv : run builder cell conservation harness
// =============================================================================

module pk_plx_run_cells_formal #(
    parameter PLOT_MAX = 8
) (
    input logic clk,
    input logic rst_n,

    // item stream
    input logic        in_valid,
    input logic [ 1:0] in_kind,
    input logic [11:0] in_range,
    input logic [15:0] in_level,
    input logic [15:0] in_weight,
    input logic        in_incomplete,
    input logic [ 1:0] in_cfg_gap_r,
    input logic [15:0] in_cfg_split_drop,
    input logic [ 7:0] in_cfg_ext_r,

    // boundary queue head and association
    input logic        asc_bq_loaded,
    input logic        asc_bq_valid,
    input logic [11:0] asc_bq_pos,
    input logic        asc_bq_kind,
    input logic        asc_run_ready
);

  `include "pk_plx_defs.vh"

  localparam SUM_W = 16;
  localparam [1:0] KIND_START = 2'd0;
  localparam [1:0] KIND_BODY = 2'd1;
  localparam [1:0] KIND_END = 2'd2;

  // ---------------------------------------------------------------------------
  // Reset in the first cycle only
  // ---------------------------------------------------------------------------
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb assume (rst_n == !init_q);

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  logic                     run_in_ready;
  logic                     run_bq_pop;
  logic                     run_valid;
  logic [              1:0] run_kind;
  logic [    PLX_RNG_W-1:0] run_lo;
  logic [    PLX_RNG_W-1:0] run_hi;
  logic [PLX_RUN_CNT_W-1:0] run_cells;
  logic [ PLX_RUN_SW_W-1:0] run_sw;
  logic [PLX_RUN_SWR_W-1:0] run_swr;
  logic [    PLX_LVL_W-1:0] run_peak;
  logic [    PLX_RNG_W-1:0] run_peak_range;
  logic [              1:0] run_cut_lo;
  logic [              1:0] run_cut_hi;
  logic                     run_new_cut;
  logic                     run_incomplete;

  pk_plx_run #(
      .PLOT_MAX(PLOT_MAX)
  ) u_run (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_valid         (in_valid),
      .run_in_ready     (run_in_ready),
      .in_kind          (in_kind),
      .in_range         (in_range),
      .in_level         (in_level),
      .in_weight        (in_weight),
      .in_incomplete    (in_incomplete),
      .in_cfg_gap_r     (in_cfg_gap_r),
      .in_cfg_split_drop(in_cfg_split_drop),
      .in_cfg_ext_r     (in_cfg_ext_r),
      .asc_bq_loaded    (asc_bq_loaded),
      .asc_bq_valid     (asc_bq_valid),
      .asc_bq_pos       (asc_bq_pos),
      .asc_bq_kind      (asc_bq_kind),
      .run_bq_pop       (run_bq_pop),
      .run_valid        (run_valid),
      .asc_run_ready    (asc_run_ready),
      .run_kind         (run_kind),
      .run_lo           (run_lo),
      .run_hi           (run_hi),
      .run_cells        (run_cells),
      .run_sw           (run_sw),
      .run_swr          (run_swr),
      .run_peak         (run_peak),
      .run_peak_range   (run_peak_range),
      .run_cut_lo       (run_cut_lo),
      .run_cut_hi       (run_cut_hi),
      .run_new_cut      (run_new_cut),
      .run_incomplete   (run_incomplete)
  );

  wire in_take = in_valid && run_in_ready;
  wire det_in = in_take && (in_kind == KIND_BODY);
  wire out_take = run_valid && asc_run_ready;
  wire run_out = out_take && (run_kind == KIND_BODY);

  // ---------------------------------------------------------------------------
  // Item stream as the sequencer sends it
  // ---------------------------------------------------------------------------
  // Items come in START, DET, END order. The boundary head, the levels and
  // the configuration are left free, because no cell count depends on them.
  logic env_sweep_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) env_sweep_q <= 1'b0;
    else if (in_take && in_kind == KIND_START) env_sweep_q <= 1'b1;
    else if (in_take && in_kind == KIND_END) env_sweep_q <= 1'b0;
  end

  always_comb begin
    assume (in_kind != 2'd3);
    if (in_valid && in_kind == KIND_START) assume (!env_sweep_q);
    if (in_valid && in_kind != KIND_START) assume (env_sweep_q);
  end

  // ---------------------------------------------------------------------------
  // Cell counts
  // ---------------------------------------------------------------------------
  logic [SUM_W-1:0] cells_in_q;
  logic [SUM_W-1:0] cells_out_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cells_in_q  <= '0;
      cells_out_q <= '0;
    end else begin
      if (det_in) cells_in_q <= cells_in_q + 1'b1;
      if (run_out) cells_out_q <= cells_out_q + SUM_W'(run_cells);
    end
  end

  // Cells held in the unit: detections in the item buffer, the current run
  // and a run in the output register.
  localparam ITEM_W = 2 + PLX_RNG_W + 3 * PLX_LVL_W + PLX_RNG_W + 1;

  wire [1:0] item_wr_ptr = u_run.u_item_fifo.fifo_wr_ptr;
  wire [1:0] item_rd_ptr = u_run.u_item_fifo.fifo_rd_ptr;
  wire [1:0] item_used = item_wr_ptr - item_rd_ptr;
  wire [1:0] head_kind = u_run.u_item_fifo.fifo_mem[item_rd_ptr[0]][ITEM_W-1-:2];
  wire [1:0] next_kind = u_run.u_item_fifo.fifo_mem[!item_rd_ptr[0]][ITEM_W-1-:2];
  wire [1:0] tail_kind = (item_used == 2'd2) ? next_kind : head_kind;
  wire [SUM_W-1:0] item_dets = SUM_W'((item_used != 2'd0) && (head_kind == KIND_BODY)) +
      SUM_W'((item_used == 2'd2) && (next_kind == KIND_BODY));
  wire [SUM_W-1:0] cur_cells = u_run.cur_active_q ? SUM_W'(u_run.cur_cells_q) : '0;
  wire [SUM_W-1:0] out_cells = (run_valid && run_kind == KIND_BODY) ? SUM_W'(run_cells) : '0;
  wire [SUM_W-1:0] cells_held = item_dets + cur_cells + out_cells;

  always_comb begin
    if (!init_q && rst_n) begin
      a_run_cells : assert (cells_in_q - cells_out_q == cells_held);

      // Helper invariants. The buffer holds a slice of the item stream, so an
      // END ends it exactly when no sweep is open at the port, and a START
      // follows an END. A START reaches the head only once the last run has
      // left, and a candidate splits the current run into snapshot and tail.
      a_run_item_used : assert (item_used <= 2'd2);
      a_run_item_kind : assert ((item_used == 2'd0 || head_kind != 2'd3) &&
                                (item_used != 2'd2 || next_kind != 2'd3));
      a_run_item_tail : assert (item_used == 2'd0 || ((tail_kind == KIND_END) == !env_sweep_q));
      a_run_item_pair : assert (item_used != 2'd2 ||
                                ((head_kind == KIND_END) == (next_kind == KIND_START)));
      a_run_start_idle : assert (item_used == 2'd0 || head_kind != KIND_START ||
                                 !u_run.cur_active_q);
      a_run_idle : assert (env_sweep_q || item_used != 2'd0 || !u_run.cur_active_q);
      a_run_cand_split :
      assert (!u_run.cand_valid_q || (u_run.cur_active_q && u_run.snap_cells_q != '0 &&
              9'(u_run.snap_cells_q) + 9'(u_run.tail_cells_q) == 9'(u_run.cur_cells_q)));
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  always_comb begin
    if (!init_q && rst_n) begin
      c_run_valley : cover (u_run.det_take && u_run.c_valley && asc_run_ready);
      c_run_extent : cover (u_run.det_take && u_run.c_extent);
      c_run_cross : cover (u_run.det_take && u_run.c_cross);
      c_run_end : cover (out_take && run_kind == KIND_END && cells_out_q >= 16'd3);
      c_run_item_full : cover (in_valid && !run_in_ready && in_kind == KIND_BODY);
    end
  end

endmodule
