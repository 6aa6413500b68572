// =============================================================================
// pk_plx_run.v : run builder with valley split and range cuts
// =============================================================================

module pk_plx_run #(
    parameter PLOT_MAX = 256
) (
    clk,
    rst_n,
    in_valid,
    run_in_ready,
    in_kind,
    in_range,
    in_level,
    in_weight,
    in_incomplete,
    in_cfg_gap_r,
    in_cfg_split_drop,
    in_cfg_ext_r,
    asc_bq_loaded,
    asc_bq_valid,
    asc_bq_pos,
    asc_bq_kind,
    run_bq_pop,
    run_valid,
    asc_run_ready,
    run_kind,
    run_lo,
    run_hi,
    run_cells,
    run_sw,
    run_swr,
    run_peak,
    run_peak_range,
    run_cut_lo,
    run_cut_hi,
    run_new_cut,
    run_incomplete
);

  `include "pk_plx_defs.vh"

  // ---------------------------------------------------------------------------
  // Item kinds and sizes
  // ---------------------------------------------------------------------------
  localparam KIND_W = 2;
  localparam [KIND_W-1:0] KIND_START = 2'd0;
  localparam [KIND_W-1:0] KIND_BODY = 2'd1;  // DET on the input, RUN on the output
  localparam [KIND_W-1:0] KIND_END = 2'd2;

  localparam CUT_W = 2;
  localparam [CUT_W-1:0] CUT_NONE = 2'b00;
  localparam [CUT_W-1:0] CUT_AT_VALLEY = {PLX_CUT_VALLEY, 1'b1};
  localparam [CUT_W-1:0] CUT_AT_EXTENT = {PLX_CUT_EXTENT, 1'b1};

  localparam WR_W = PLX_LVL_W + PLX_RNG_W;
  localparam REACH_W = PLX_RNG_W + 1;
  localparam THR_W = PLX_LVL_W + 1;
  localparam ITEM_W = KIND_W + PLX_RNG_W + 2 * PLX_LVL_W + WR_W + 1;

  localparam BQ_W = 2;
  localparam [BQ_W-1:0] BQ_READY = 2'd0;
  localparam [BQ_W-1:0] BQ_OFFER = 2'd1;
  localparam [BQ_W-1:0] BQ_LOAD = 2'd2;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire in_valid;
  output wire run_in_ready;
  input wire [KIND_W-1:0] in_kind;
  input wire [PLX_RNG_W-1:0] in_range;
  input wire [PLX_LVL_W-1:0] in_level;
  input wire [PLX_LVL_W-1:0] in_weight;
  input wire in_incomplete;
  input wire [PLX_GAP_R_W-1:0] in_cfg_gap_r;
  input wire [PLX_SPLIT_DROP_W-1:0] in_cfg_split_drop;
  input wire [PLX_EXT_R_W-1:0] in_cfg_ext_r;
  input wire asc_bq_loaded;
  input wire asc_bq_valid;
  input wire [PLX_RNG_W-1:0] asc_bq_pos;
  input wire asc_bq_kind;
  output wire run_bq_pop;
  output reg run_valid;
  input wire asc_run_ready;
  output reg [KIND_W-1:0] run_kind;
  output reg [PLX_RNG_W-1:0] run_lo;
  output reg [PLX_RNG_W-1:0] run_hi;
  output reg [PLX_RUN_CNT_W-1:0] run_cells;
  output reg [PLX_RUN_SW_W-1:0] run_sw;
  output reg [PLX_RUN_SWR_W-1:0] run_swr;
  output reg [PLX_LVL_W-1:0] run_peak;
  output reg [PLX_RNG_W-1:0] run_peak_range;
  output reg [CUT_W-1:0] run_cut_lo;
  output reg [CUT_W-1:0] run_cut_hi;
  output reg run_new_cut;
  output reg run_incomplete;

  // ---------------------------------------------------------------------------
  // Input buffer
  // ---------------------------------------------------------------------------
  // Two entries give a ready that depends on flops alone, so the sequencer
  // in front never waits on the run decisions below.
  wire [ITEM_W-1:0] item_wr_data;
  wire [ITEM_W-1:0] item_rd_data;
  wire item_empty;
  wire item_full;
  wire item_push;
  wire item_pop;
  wire [WR_W-1:0] item_wr_product;

  assign item_wr_product = in_weight * in_range;
  assign item_wr_data = {in_kind, in_range, in_level, in_weight, item_wr_product, in_incomplete};
  assign run_in_ready = !item_full;
  assign item_push = in_valid && !item_full;

  pk_fifo #(
      .WIDTH(ITEM_W),
      .DEPTH(2),
      .PTR_W(1)
  ) u_item_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (item_push),
      .wr_data(item_wr_data),
      .rd_en  (item_pop),
      .rd_data(item_rd_data),
      .empty  (item_empty),
      .full   (item_full)
  );

  wire hd_valid = !item_empty;
  wire [KIND_W-1:0] hd_kind;
  wire [PLX_RNG_W-1:0] hd_range;
  wire [PLX_LVL_W-1:0] hd_level;
  wire [PLX_LVL_W-1:0] hd_weight;
  wire [WR_W-1:0] hd_wr;
  wire hd_incomplete;

  assign {hd_kind, hd_range, hd_level, hd_weight, hd_wr, hd_incomplete} = item_rd_data;

  // ---------------------------------------------------------------------------
  // Current run, valley candidate and snapshot
  // ---------------------------------------------------------------------------
  reg cur_active_q;
  reg [PLX_RNG_W-1:0] cur_lo_q;
  reg [PLX_RNG_W-1:0] cur_last_q;
  reg [REACH_W-1:0] cur_reach_q;
  reg [PLX_RUN_CNT_W-1:0] cur_cells_q;
  reg [PLX_RUN_SW_W-1:0] cur_sw_q;
  reg [PLX_RUN_SWR_W-1:0] cur_swr_q;
  reg [PLX_LVL_W-1:0] cur_peak_q;
  reg [PLX_RNG_W-1:0] cur_peak_range_q;
  reg [CUT_W-1:0] cur_cut_lo_q;

  reg cand_valid_q;
  reg [PLX_LVL_W-1:0] cand_level_q;
  reg [THR_W-1:0] cand_thr_q;

  reg [PLX_RNG_W-1:0] snap_last_q;
  reg [PLX_RUN_CNT_W-1:0] snap_cells_q;
  reg [PLX_RUN_SW_W-1:0] snap_sw_q;
  reg [PLX_RUN_SWR_W-1:0] snap_swr_q;

  // Cells after the candidate, which become the current run at a valley
  reg [PLX_RNG_W-1:0] tail_lo_q;
  reg [PLX_RUN_CNT_W-1:0] tail_cells_q;
  reg [PLX_RUN_SW_W-1:0] tail_sw_q;
  reg [PLX_RUN_SWR_W-1:0] tail_swr_q;

  reg [BQ_W-1:0] bq_state_q;

  // ---------------------------------------------------------------------------
  // Detection tests
  // ---------------------------------------------------------------------------
  wire out_free = !run_valid || asc_run_ready;
  wire is_start = hd_valid && (hd_kind == KIND_START);
  wire is_det = hd_valid && (hd_kind == KIND_BODY) && (bq_state_q == BQ_READY);
  wire is_end = hd_valid && (hd_kind == KIND_END);

  // Boundaries below the run's last cell no longer cut anything
  wire bq_stale = asc_bq_valid && (asc_bq_pos < cur_last_q);
  wire bq_below = asc_bq_valid && (asc_bq_pos < hd_range);
  wire stale_pop = is_det && cur_active_q && bq_stale;
  wire det_here = is_det && !stale_pop;

  wire split_on = (in_cfg_split_drop != {PLX_SPLIT_DROP_W{1'b0}});
  wire gap_ok = ({1'b0, hd_range} <= cur_reach_q);
  wire ext_ok = (cur_cells_q < in_cfg_ext_r);
  wire valley_ok = split_on && cand_valid_q && ({1'b0, cur_peak_q} >= cand_thr_q) &&
      ({1'b0, hd_level} >= cand_thr_q);
  wire above_peak = (hd_level > cur_peak_q);
  wire below_cand = !cand_valid_q || (hd_level < cand_level_q);

  wire c_first = !cur_active_q;
  wire c_gap = cur_active_q && !gap_ok;
  wire c_cross = cur_active_q && gap_ok && bq_below;
  wire c_extent = cur_active_q && gap_ok && !bq_below && !ext_ok;
  wire c_join = cur_active_q && gap_ok && !bq_below && ext_ok;
  wire c_valley = c_join && valley_ok;
  wire c_peak = c_join && !valley_ok && above_peak;
  wire c_cand = c_join && !valley_ok && !above_peak && below_cand;
  wire c_restart = c_first || c_gap || c_cross || c_extent;

  wire det_emit = c_gap || c_cross || c_extent || c_valley;
  wire det_take = det_here && (!det_emit || out_free);
  wire end_emit_run = is_end && cur_active_q && out_free;
  wire end_go = is_end && !cur_active_q && out_free;
  wire start_go = is_start && out_free;

  assign item_pop   = start_go || end_go || det_take;
  assign run_bq_pop = stale_pop || (det_take && bq_below);

  // ---------------------------------------------------------------------------
  // Sums with the new cell
  // ---------------------------------------------------------------------------
  wire [PLX_RUN_SW_W-1:0] add_w = {{(PLX_RUN_SW_W - PLX_LVL_W) {1'b0}}, hd_weight};
  wire [PLX_RUN_SWR_W-1:0] add_wr = {{(PLX_RUN_SWR_W - WR_W) {1'b0}}, hd_wr};
  wire [PLX_RUN_CNT_W-1:0] one_cell = {{(PLX_RUN_CNT_W - 1) {1'b0}}, 1'b1};
  wire [REACH_W-1:0] next_reach = {1'b0, hd_range} + {{(REACH_W - PLX_GAP_R_W) {1'b0}}, in_cfg_gap_r}
      + 1'b1;

  wire [PLX_RUN_CNT_W-1:0] cur_cells_nx = cur_cells_q + one_cell;
  wire [PLX_RUN_SW_W-1:0] cur_sw_nx = cur_sw_q + add_w;
  wire [PLX_RUN_SWR_W-1:0] cur_swr_nx = cur_swr_q + add_wr;
  wire [PLX_RUN_CNT_W-1:0] tail_cells_nx = tail_cells_q + one_cell;
  wire [PLX_RUN_SW_W-1:0] tail_sw_nx = tail_sw_q + add_w;
  wire [PLX_RUN_SWR_W-1:0] tail_swr_nx = tail_swr_q + add_wr;
  wire tail_empty = (tail_cells_q == {PLX_RUN_CNT_W{1'b0}});

  // Kind of cut at the restart
  wire [CUT_W-1:0] restart_cut = c_cross ? {asc_bq_kind, 1'b1} :
      c_extent ? CUT_AT_EXTENT : CUT_NONE;

  // ---------------------------------------------------------------------------
  // Run state update
  // ---------------------------------------------------------------------------
  // The start, restart and valley loads are exclusive, so these registers take
  // an explicit next value with the hold as its default. This keeps an unknown
  // default out of the reference of the equivalence check.
  reg [PLX_RNG_W-1:0] cur_lo_nx;
  reg [CUT_W-1:0] cur_cut_lo_nx;
  reg cand_valid_nx;

  always @(*) begin
    cur_lo_nx     = cur_lo_q;
    cur_cut_lo_nx = cur_cut_lo_q;
    cand_valid_nx = cand_valid_q;
    if (start_go || end_emit_run) begin
      cand_valid_nx = 1'b0;
    end else if (det_take) begin
      if (c_restart) begin
        cur_lo_nx     = hd_range;
        cur_cut_lo_nx = restart_cut;
        cand_valid_nx = 1'b0;
      end else if (c_valley) begin
        cur_lo_nx     = tail_empty ? hd_range : tail_lo_q;
        cur_cut_lo_nx = CUT_AT_VALLEY;
        cand_valid_nx = 1'b0;
      end else if (c_peak) begin
        cand_valid_nx = 1'b0;
      end else if (c_cand) begin
        cand_valid_nx = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_lo_q     <= {PLX_RNG_W{1'b0}};
      cur_cut_lo_q <= CUT_NONE;
      cand_valid_q <= 1'b0;
    end else begin
      cur_lo_q     <= cur_lo_nx;
      cur_cut_lo_q <= cur_cut_lo_nx;
      cand_valid_q <= cand_valid_nx;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_active_q     <= 1'b0;
      cur_last_q       <= {PLX_RNG_W{1'b0}};
      cur_reach_q      <= {REACH_W{1'b0}};
      cur_cells_q      <= {PLX_RUN_CNT_W{1'b0}};
      cur_sw_q         <= {PLX_RUN_SW_W{1'b0}};
      cur_swr_q        <= {PLX_RUN_SWR_W{1'b0}};
      cur_peak_q       <= {PLX_LVL_W{1'b0}};
      cur_peak_range_q <= {PLX_RNG_W{1'b0}};
    end else if (start_go || end_emit_run) begin
      cur_active_q <= 1'b0;
    end else if (det_take) begin
      cur_active_q <= 1'b1;
      cur_last_q   <= hd_range;
      cur_reach_q  <= next_reach;

      if (c_restart) begin
        cur_cells_q      <= one_cell;
        cur_sw_q         <= add_w;
        cur_swr_q        <= add_wr;
        cur_peak_q       <= hd_level;
        cur_peak_range_q <= hd_range;
      end else if (c_valley) begin
        cur_cells_q      <= tail_cells_nx;
        cur_sw_q         <= tail_sw_nx;
        cur_swr_q        <= tail_swr_nx;
        cur_peak_q       <= hd_level;
        cur_peak_range_q <= hd_range;
      end else begin
        cur_cells_q <= cur_cells_nx;
        cur_sw_q    <= cur_sw_nx;
        cur_swr_q   <= cur_swr_nx;
        if (c_peak) begin
          cur_peak_q       <= hd_level;
          cur_peak_range_q <= hd_range;
        end
      end
    end
  end

  // Candidate level, snapshot at the candidate, and the cells after it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_level_q <= {PLX_LVL_W{1'b0}};
      cand_thr_q   <= {THR_W{1'b0}};
      snap_last_q  <= {PLX_RNG_W{1'b0}};
      snap_cells_q <= {PLX_RUN_CNT_W{1'b0}};
      snap_sw_q    <= {PLX_RUN_SW_W{1'b0}};
      snap_swr_q   <= {PLX_RUN_SWR_W{1'b0}};
      tail_lo_q    <= {PLX_RNG_W{1'b0}};
      tail_cells_q <= {PLX_RUN_CNT_W{1'b0}};
      tail_sw_q    <= {PLX_RUN_SW_W{1'b0}};
      tail_swr_q   <= {PLX_RUN_SWR_W{1'b0}};
    end else if (det_take && c_cand) begin
      cand_level_q <= hd_level;
      cand_thr_q   <= {1'b0, hd_level} + {1'b0, in_cfg_split_drop};
      snap_last_q  <= hd_range;
      snap_cells_q <= cur_cells_nx;
      snap_sw_q    <= cur_sw_nx;
      snap_swr_q   <= cur_swr_nx;
      tail_cells_q <= {PLX_RUN_CNT_W{1'b0}};
      tail_sw_q    <= {PLX_RUN_SW_W{1'b0}};
      tail_swr_q   <= {PLX_RUN_SWR_W{1'b0}};
    end else if (det_take && c_join && !c_valley) begin
      if (tail_empty) begin
        tail_lo_q <= hd_range;
      end
      tail_cells_q <= tail_cells_nx;
      tail_sw_q    <= tail_sw_nx;
      tail_swr_q   <= tail_swr_nx;
    end
  end

  // ---------------------------------------------------------------------------
  // Boundary queue head after START
  // ---------------------------------------------------------------------------
  // The association swaps the boundary banks when it takes START, and its
  // loaded flag is only meaningful from the cycle after that. A new START
  // can be loaded in the cycle the previous sweep's head arrives.
  wire start_taken = run_valid && (run_kind == KIND_START) && asc_run_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bq_state_q <= BQ_READY;
    end else begin
      if (start_go) begin
        bq_state_q <= BQ_OFFER;
      end else begin
        case (bq_state_q)
          BQ_OFFER: begin
            if (start_taken) begin
              bq_state_q <= BQ_LOAD;
            end
          end
          BQ_LOAD: begin
            if (asc_bq_loaded) begin
              bq_state_q <= BQ_READY;
            end
          end
          default: bq_state_q <= BQ_READY;
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------
  wire out_load = start_go || end_go || end_emit_run || (det_take && det_emit);
  wire out_snap = det_take && c_valley;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_valid      <= 1'b0;
      run_kind       <= KIND_START;
      run_lo         <= {PLX_RNG_W{1'b0}};
      run_hi         <= {PLX_RNG_W{1'b0}};
      run_cells      <= {PLX_RUN_CNT_W{1'b0}};
      run_sw         <= {PLX_RUN_SW_W{1'b0}};
      run_swr        <= {PLX_RUN_SWR_W{1'b0}};
      run_peak       <= {PLX_LVL_W{1'b0}};
      run_peak_range <= {PLX_RNG_W{1'b0}};
      run_cut_lo     <= CUT_NONE;
      run_cut_hi     <= CUT_NONE;
      run_new_cut    <= 1'b0;
      run_incomplete <= 1'b0;
    end else if (out_free) begin
      run_valid <= out_load;
      if (start_go) begin
        run_kind       <= KIND_START;
        run_incomplete <= 1'b0;
      end else if (end_go) begin
        run_kind       <= KIND_END;
        run_incomplete <= hd_incomplete;
      end else if (out_load) begin
        run_kind       <= KIND_BODY;
        run_lo         <= cur_lo_q;
        run_hi         <= out_snap ? snap_last_q : cur_last_q;
        run_cells      <= out_snap ? snap_cells_q : cur_cells_q;
        run_sw         <= out_snap ? snap_sw_q : cur_sw_q;
        run_swr        <= out_snap ? snap_swr_q : cur_swr_q;
        run_peak       <= cur_peak_q;
        run_peak_range <= cur_peak_range_q;
        run_cut_lo     <= cur_cut_lo_q;
        run_cut_hi     <= end_emit_run ? CUT_NONE : out_snap ? CUT_AT_VALLEY : restart_cut;
        run_new_cut    <= det_take && (c_extent || c_valley);
        run_incomplete <= 1'b0;
      end
    end
  end

endmodule
