// =============================================================================
// pk_plx_asc.v : association pass, lists, plot store and ids
// =============================================================================

module pk_plx_asc #(
    parameter PLOT_MAX = 256
) (
    clk,
    rst_n,
    run_valid,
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
    run_incomplete,
    asc_run_ready,
    in_sw_seq,
    in_sw_az,
    in_sw_time,
    in_sw_elapsed,
    in_cfg_gap_r,
    in_cfg_gap_az,
    in_cfg_split_drop,
    in_cfg_ext_az,
    in_cfg_min_cells,
    in_cfg_min_sweeps,
    in_flush,
    asc_flush_done,
    asc_pass_done,
    asc_bq_loaded,
    asc_bq_valid,
    asc_bq_pos,
    asc_bq_kind,
    run_bq_pop,
    asc_cq_push,
    fin_cq_full,
    asc_cq_id,
    asc_cq_lost,
    asc_cq_min_cells,
    asc_cq_min_sweeps,
    asc_cq_flags,
    fin_st_rd,
    fin_st_id,
    asc_st_gnt,
    asc_st_rvalid,
    asc_st_rdata,
    fin_id_free,
    fin_id,
    asc_id_ready,
    asc_open,
    asc_plot_full,
    asc_dropped
);

  `include "pk_plx_defs.vh"

  localparam RSW_W = PLX_RNG_W + PLX_LVL_W;
  localparam MAG_W = PLX_AZ_W + 1;
  localparam LIST_AW = $clog2(PLX_LIST_DEPTH);
  localparam BQ_AW = $clog2(PLX_BQ_DEPTH);
  localparam [PLX_LOST_W-1:0] LOST_MAX = {PLX_LOST_W{1'b1}};

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire run_valid;
  input wire [1:0] run_kind;
  input wire [PLX_RNG_W-1:0] run_lo;
  input wire [PLX_RNG_W-1:0] run_hi;
  input wire [PLX_RUN_CNT_W-1:0] run_cells;
  input wire [PLX_RUN_SW_W-1:0] run_sw;
  input wire [PLX_RUN_SWR_W-1:0] run_swr;
  input wire [PLX_LVL_W-1:0] run_peak;
  input wire [PLX_RNG_W-1:0] run_peak_range;
  input wire [1:0] run_cut_lo;
  input wire [1:0] run_cut_hi;
  input wire run_new_cut;
  input wire run_incomplete;
  output wire asc_run_ready;
  input wire [PLX_SEQ_W-1:0] in_sw_seq;
  input wire [PLX_AZ_W-1:0] in_sw_az;
  input wire [PLX_TIME_W-1:0] in_sw_time;
  input wire [PLX_SEQ_W-1:0] in_sw_elapsed;
  input wire [PLX_GAP_R_W-1:0] in_cfg_gap_r;
  input wire [PLX_GAP_AZ_W-1:0] in_cfg_gap_az;
  input wire [PLX_SPLIT_DROP_W-1:0] in_cfg_split_drop;
  input wire [PLX_EXT_AZ_W-1:0] in_cfg_ext_az;
  input wire [PLX_MIN_CELLS_W-1:0] in_cfg_min_cells;
  input wire [PLX_MIN_SWEEPS_W-1:0] in_cfg_min_sweeps;
  input wire in_flush;
  output reg asc_flush_done;
  output reg asc_pass_done;
  output reg asc_bq_loaded;
  output wire asc_bq_valid;
  output wire [PLX_RNG_W-1:0] asc_bq_pos;
  output wire asc_bq_kind;
  input wire run_bq_pop;
  output wire asc_cq_push;
  input wire fin_cq_full;
  output wire [PLX_ID_W-1:0] asc_cq_id;
  output wire [PLX_LOST_W-1:0] asc_cq_lost;
  output wire [PLX_MIN_CELLS_W-1:0] asc_cq_min_cells;
  output wire [PLX_MIN_SWEEPS_W-1:0] asc_cq_min_sweeps;
  output wire [PLX_PFLAGS_W-1:0] asc_cq_flags;
  input wire fin_st_rd;
  input wire [PLX_ID_W-1:0] fin_st_id;
  output wire asc_st_gnt;
  output reg asc_st_rvalid;
  output wire [PLX_ST_W-1:0] asc_st_rdata;
  input wire fin_id_free;
  input wire [PLX_ID_W-1:0] fin_id;
  output wire asc_id_ready;
  output wire [PLX_OPEN_W-1:0] asc_open;
  output wire asc_plot_full;
  output wire asc_dropped;

  // ===========================================================================
  // Sweep fields and verdicts
  // ===========================================================================
  wire pass_start;
  wire pass_end;
  wire pass_done;
  reg [PLX_SEQ_W-1:0] asc_seq_q;
  reg [PLX_AZ_W-1:0] asc_az_q;
  reg [PLX_TIME_W-1:0] asc_time_q;
  reg [PLX_SEQ_W-1:0] asc_elapsed_q;
  reg [PLX_GAP_R_W-1:0] asc_gap_r_q;
  reg [PLX_GAP_AZ_W-1:0] asc_gap_az_q;
  reg [PLX_SPLIT_DROP_W-1:0] asc_split_drop_q;
  reg [PLX_EXT_AZ_W-1:0] asc_ext_az_q;
  reg [PLX_MIN_CELLS_W-1:0] asc_min_cells_q;
  reg [PLX_MIN_SWEEPS_W-1:0] asc_min_sweeps_q;
  reg asc_verdict_q;
  reg asc_prev_inc_q;
  reg asc_busy_q;
  reg asc_flushing_q;
  reg asc_flush_run_q;
  reg asc_pass_tail_q;
  wire asc_idle;
  wire bq_settled;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asc_seq_q        <= {PLX_SEQ_W{1'b0}};
      asc_az_q         <= {PLX_AZ_W{1'b0}};
      asc_time_q       <= {PLX_TIME_W{1'b0}};
      asc_elapsed_q    <= {PLX_SEQ_W{1'b0}};
      asc_gap_r_q      <= PLX_RST_GAP_R;
      asc_gap_az_q     <= PLX_RST_GAP_AZ;
      asc_split_drop_q <= PLX_RST_SPLIT_DROP;
      asc_ext_az_q     <= PLX_RST_EXT_AZ;
      asc_min_cells_q  <= PLX_RST_MIN_CELLS;
      asc_min_sweeps_q <= PLX_RST_MIN_SWEEPS;
    end else if (pass_start) begin
      asc_seq_q        <= in_sw_seq;
      asc_az_q         <= in_sw_az;
      asc_time_q       <= in_sw_time;
      asc_elapsed_q    <= in_sw_elapsed;
      asc_gap_r_q      <= in_cfg_gap_r;
      asc_gap_az_q     <= in_cfg_gap_az;
      asc_split_drop_q <= in_cfg_split_drop;
      asc_ext_az_q     <= in_cfg_ext_az;
      asc_min_cells_q  <= in_cfg_min_cells;
      asc_min_sweeps_q <= in_cfg_min_sweeps;
    end
  end

  // The verdict of a sweep marks plots in the next pass or flush.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asc_verdict_q  <= 1'b0;
      asc_prev_inc_q <= 1'b0;
    end else begin
      if (pass_end) begin
        asc_verdict_q <= run_incomplete;
      end
      if (pass_start) begin
        asc_prev_inc_q <= asc_verdict_q;
      end
    end
  end

  // Pass and flush sequencing. The end of a pass is reported once the
  // boundary queue head for the next sweep is in place. A flush takes one
  // list entry per cycle from its first cycle and ends with the last one.
  wire flush_go;
  wire flush_walk;
  wire flush_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asc_busy_q      <= 1'b0;
      asc_flushing_q  <= 1'b0;
      asc_flush_run_q <= 1'b0;
      asc_flush_done  <= 1'b0;
      asc_pass_done   <= 1'b0;
      asc_pass_tail_q <= 1'b0;
    end else begin
      if (pass_start) begin
        asc_busy_q <= 1'b1;
      end else if (asc_pass_done) begin
        asc_busy_q <= 1'b0;
      end
      if (flush_go) begin
        asc_flushing_q <= 1'b1;
      end else if (asc_flush_done) begin
        asc_flushing_q <= 1'b0;
      end
      asc_flush_run_q <= flush_walk && !flush_last;

      if (pass_done) begin
        asc_pass_tail_q <= 1'b1;
      end else if (bq_settled) begin
        asc_pass_tail_q <= 1'b0;
      end
      asc_pass_done  <= asc_pass_tail_q && bq_settled;
      asc_flush_done <= flush_last;
    end
  end

  assign asc_idle = !asc_busy_q && !asc_flushing_q;

  // ===========================================================================
  // List banks
  // ===========================================================================
  reg asc_lst_cur_q;
  reg asc_lst_load_q;
  reg [PLX_OPEN_W-1:0] asc_lst_cnt_q;
  reg [PLX_OPEN_W-1:0] asc_lst_wr_ptr_q;
  wire list_wr;
  wire [PLX_LE_W-1:0] list_wr_data;
  wire lh_start;
  wire lh_valid;
  wire [PLX_LE_W-1:0] lh_entry;
  wire lh_done;
  wire lh_last;
  wire lh_pop_pass;
  wire lh_pop_flush;
  wire lh_rd;
  wire [LIST_AW-1:0] lh_addr;
  wire [PLX_LE_W-1:0] lst_rdata0;
  wire [PLX_LE_W-1:0] lst_rdata1;

  // The reader loads the new list in the cycle after the pass ends, so that
  // the next pass or flush finds its head in place.
  assign lh_start = asc_lst_load_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asc_lst_cur_q    <= 1'b0;
      asc_lst_load_q   <= 1'b0;
      asc_lst_cnt_q    <= {PLX_OPEN_W{1'b0}};
      asc_lst_wr_ptr_q <= {PLX_OPEN_W{1'b0}};
    end else begin
      asc_lst_load_q <= pass_done;
      if (pass_start) begin
        asc_lst_wr_ptr_q <= {PLX_OPEN_W{1'b0}};
      end else if (list_wr) begin
        asc_lst_wr_ptr_q <= asc_lst_wr_ptr_q + 1'b1;
      end
      if (pass_done) begin
        asc_lst_cur_q <= !asc_lst_cur_q;
        asc_lst_cnt_q <= asc_lst_wr_ptr_q + {{(PLX_OPEN_W - 1) {1'b0}}, list_wr};
      end else if (flush_last) begin
        asc_lst_cnt_q <= {PLX_OPEN_W{1'b0}};
      end
    end
  end

  pk_plx_asc_rdq #(
      .DEPTH     (PLX_LIST_DEPTH),
      .WIDTH     (PLX_LE_W),
      .FIRST_READ(1)
  ) u_list_rdq (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (lh_start),
      .count     (asc_lst_cnt_q),
      .pop       (lh_pop_pass || lh_pop_flush),
      .head_valid(lh_valid),
      .head_data (lh_entry),
      .done      (lh_done),
      .last      (lh_last),
      .ram_rd    (lh_rd),
      .ram_addr  (lh_addr),
      .ram_rdata (asc_lst_cur_q ? lst_rdata1 : lst_rdata0)
  );

  // The current list is read while the next one is written to the other bank.
  wire lst_en0;
  wire lst_en1;
  wire lst_we0;
  wire lst_we1;
  wire [LIST_AW-1:0] lst_wr_addr;

  assign lst_wr_addr = asc_lst_wr_ptr_q[LIST_AW-1:0];
  assign lst_we0 = list_wr && asc_lst_cur_q;
  assign lst_we1 = list_wr && !asc_lst_cur_q;
  assign lst_en0 = lst_we0 || (lh_rd && !asc_lst_cur_q);
  assign lst_en1 = lst_we1 || (lh_rd && asc_lst_cur_q);

  pk_ram_sp #(
      .DEPTH(PLX_LIST_DEPTH),
      .WIDTH(PLX_LE_W)
  ) u_list0 (
      .clk  (clk),
      .en   (lst_en0),
      .we   (lst_we0),
      .addr (lst_we0 ? lst_wr_addr : lh_addr),
      .wdata(list_wr_data),
      .rdata(lst_rdata0)
  );

  pk_ram_sp #(
      .DEPTH(PLX_LIST_DEPTH),
      .WIDTH(PLX_LE_W)
  ) u_list1 (
      .clk  (clk),
      .en   (lst_en1),
      .we   (lst_we1),
      .addr (lst_we1 ? lst_wr_addr : lh_addr),
      .wdata(list_wr_data),
      .rdata(lst_rdata1)
  );

  // ===========================================================================
  // Boundary queue banks
  // ===========================================================================
  reg asc_bq_cur_q;
  reg [PLX_OPEN_W-1:0] asc_bq_wr_ptr_q;
  wire bq_wr;
  wire [PLX_BQ_W-1:0] bq_wr_data;
  wire bq_start;
  wire [PLX_OPEN_W-1:0] bq_count;
  wire [PLX_BQ_W-1:0] bq_head;
  wire bq_rd;
  wire [BQ_AW-1:0] bq_addr;
  wire [PLX_BQ_W-1:0] bq_rdata0;
  wire [PLX_BQ_W-1:0] bq_rdata1;

  // Reload the read side as soon as a pass ends, ahead of the next START. A
  // flush empties it in its first cycle.
  assign bq_start = pass_done || flush_go;
  assign bq_count = pass_done ? asc_bq_wr_ptr_q : {PLX_OPEN_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asc_bq_cur_q    <= 1'b0;
      asc_bq_wr_ptr_q <= {PLX_OPEN_W{1'b0}};
    end else begin
      if (pass_start) begin
        asc_bq_wr_ptr_q <= {PLX_OPEN_W{1'b0}};
      end else if (bq_wr) begin
        asc_bq_wr_ptr_q <= asc_bq_wr_ptr_q + 1'b1;
      end
      if (pass_done) begin
        asc_bq_cur_q <= !asc_bq_cur_q;
      end
    end
  end

  wire bq_done;

  /* verilator lint_off PINCONNECTEMPTY */
  pk_plx_asc_rdq #(
      .DEPTH(PLX_BQ_DEPTH),
      .WIDTH(PLX_BQ_W)
  ) u_bq_rdq (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (bq_start),
      .count     (bq_count),
      .pop       (run_bq_pop),
      .head_valid(asc_bq_valid),
      .head_data (bq_head),
      .done      (bq_done),
      .last      (),
      .ram_rd    (bq_rd),
      .ram_addr  (bq_addr),
      .ram_rdata (asc_bq_cur_q ? bq_rdata1 : bq_rdata0)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign bq_settled = asc_bq_valid || bq_done;

  // The bank is loaded before START is taken, so the head shows a cycle later.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asc_bq_loaded <= 1'b0;
    end else if (pass_start) begin
      asc_bq_loaded <= 1'b0;
    end else if (asc_busy_q && bq_settled) begin
      asc_bq_loaded <= 1'b1;
    end
  end

  assign asc_bq_pos  = bq_head[PLX_RNG_W-1:0];
  assign asc_bq_kind = bq_head[PLX_RNG_W];

  wire bq_en0;
  wire bq_en1;
  wire bq_we0;
  wire bq_we1;
  wire [BQ_AW-1:0] bq_wr_addr;

  assign bq_wr_addr = asc_bq_wr_ptr_q[BQ_AW-1:0];
  assign bq_we0 = bq_wr && asc_bq_cur_q;
  assign bq_we1 = bq_wr && !asc_bq_cur_q;
  assign bq_en0 = bq_we0 || (bq_rd && !asc_bq_cur_q);
  assign bq_en1 = bq_we1 || (bq_rd && asc_bq_cur_q);

  pk_ram_sp #(
      .DEPTH(PLX_BQ_DEPTH),
      .WIDTH(PLX_BQ_W)
  ) u_bq0 (
      .clk  (clk),
      .en   (bq_en0),
      .we   (bq_we0),
      .addr (bq_we0 ? bq_wr_addr : bq_addr),
      .wdata(bq_wr_data),
      .rdata(bq_rdata0)
  );

  pk_ram_sp #(
      .DEPTH(PLX_BQ_DEPTH),
      .WIDTH(PLX_BQ_W)
  ) u_bq1 (
      .clk  (clk),
      .en   (bq_en1),
      .we   (bq_we1),
      .addr (bq_we1 ? bq_wr_addr : bq_addr),
      .wdata(bq_wr_data),
      .rdata(bq_rdata1)
  );

  // ===========================================================================
  // Pass pipeline
  // ===========================================================================
  wire st_busy;
  wire pass_st_rd;
  wire [PLX_ID_W-1:0] pass_st_id;
  wire [PLX_ST_W-1:0] st_rdata;
  wire bnd_s3;
  wire [PLX_RNG_W-1:0] bnd_pos_s3;
  wire bnd_kind_s3;
  wire end_s3;
  wire cls_s3;
  wire [PLX_ID_W-1:0] cls_id_s3;
  wire [PLX_PFLAGS_W-1:0] cls_flags_s3;
  wire free_s3;
  wire [PLX_ID_W-1:0] free_id_s3;
  wire mem_s3;
  wire mem_first_s3;
  wire [PLX_SW_W-1:0] mem_x_s3;
  wire mem_neg_s3;
  wire [MAG_W-1:0] mem_mag_s3;
  wire [PLX_SWA_W-1:0] mem_swa_s3;
  wire fin_s3;
  wire [1:0] fin_type_s3;
  wire fin_trunc_s3;
  wire [PLX_ST_W-1:0] fin_entry_s3;
  wire [PLX_ID_W-1:0] fin_id_s3;
  wire [PLX_RNG_W-1:0] fin_lo_s3;
  wire [PLX_RNG_W-1:0] fin_hi_s3;
  wire [PLX_AGE_W-1:0] fin_age_s3;
  wire fin_lazy_s3;
  wire fin_neg_s3;
  wire [MAG_W-1:0] fin_mag_s3;
  wire [PLX_CNT_W-1:0] fin_rn_s3;
  wire [RSW_W-1:0] fin_rsw_s3;
  wire [PLX_SWR_W-1:0] fin_rswr_s3;
  wire [PLX_RNG_W-1:0] fin_rlo_s3;
  wire [PLX_RNG_W-1:0] fin_rhi_s3;
  wire [PLX_LVL_W-1:0] fin_rq_s3;
  wire [PLX_RNG_W-1:0] fin_rqr_s3;
  wire [PLX_PFLAGS_W-1:0] fin_rflags_s3;

  pk_plx_asc_pass #(
      .PLOT_MAX(PLOT_MAX)
  ) u_pass (
      .clk           (clk),
      .rst_n         (rst_n),
      .run_valid     (run_valid),
      .run_kind      (run_kind),
      .run_lo        (run_lo),
      .run_hi        (run_hi),
      .run_cells     (run_cells),
      .run_sw        (run_sw),
      .run_swr       (run_swr),
      .run_peak      (run_peak),
      .run_peak_range(run_peak_range),
      .run_cut_lo    (run_cut_lo),
      .run_cut_hi    (run_cut_hi),
      .run_new_cut   (run_new_cut),
      .asc_run_ready (asc_run_ready),
      .idle          (asc_idle),
      .pass_start    (pass_start),
      .pass_end      (pass_end),
      .sw_seq        (asc_seq_q),
      .sw_az         (asc_az_q),
      .sw_elapsed    (asc_elapsed_q),
      .cfg_gap_r     (asc_gap_r_q),
      .cfg_gap_az    (asc_gap_az_q),
      .cfg_ext_az    (asc_ext_az_q),
      .prev_inc      (asc_prev_inc_q),
      .lh_valid      (lh_valid && asc_busy_q),
      .lh_entry      (lh_entry),
      .lh_done       (lh_done && asc_busy_q),
      .lh_pop        (lh_pop_pass),
      .st_busy       (st_busy),
      .st_rd         (pass_st_rd),
      .st_rd_id      (pass_st_id),
      .st_rdata      (st_rdata),
      .bnd_s3        (bnd_s3),
      .bnd_pos_s3    (bnd_pos_s3),
      .bnd_kind_s3   (bnd_kind_s3),
      .end_s3        (end_s3),
      .cls_s3        (cls_s3),
      .cls_id_s3     (cls_id_s3),
      .cls_flags_s3  (cls_flags_s3),
      .free_s3       (free_s3),
      .free_id_s3    (free_id_s3),
      .mem_s3        (mem_s3),
      .mem_first_s3  (mem_first_s3),
      .mem_x_s3      (mem_x_s3),
      .mem_neg_s3    (mem_neg_s3),
      .mem_mag_s3    (mem_mag_s3),
      .mem_swa_s3    (mem_swa_s3),
      .fin_s3        (fin_s3),
      .fin_type_s3   (fin_type_s3),
      .fin_trunc_s3  (fin_trunc_s3),
      .fin_entry_s3  (fin_entry_s3),
      .fin_id_s3     (fin_id_s3),
      .fin_lo_s3     (fin_lo_s3),
      .fin_hi_s3     (fin_hi_s3),
      .fin_age_s3    (fin_age_s3),
      .fin_lazy_s3   (fin_lazy_s3),
      .fin_neg_s3    (fin_neg_s3),
      .fin_mag_s3    (fin_mag_s3),
      .fin_rn_s3     (fin_rn_s3),
      .fin_rsw_s3    (fin_rsw_s3),
      .fin_rswr_s3   (fin_rswr_s3),
      .fin_rlo_s3    (fin_rlo_s3),
      .fin_rhi_s3    (fin_rhi_s3),
      .fin_rq_s3     (fin_rq_s3),
      .fin_rqr_s3    (fin_rqr_s3),
      .fin_rflags_s3 (fin_rflags_s3)
  );

  wire id_alloc;
  wire [PLX_ID_W-1:0] id_alloc_id;
  wire st_wr;
  wire [PLX_ID_W-1:0] st_wr_id;
  wire [PLX_ST_W-1:0] st_wr_data;
  wire end_close_req;
  wire [PLX_ID_W-1:0] end_close_id;
  wire [PLX_PFLAGS_W-1:0] end_close_flags;
  wire merge_free;
  wire [PLX_ID_W-1:0] merge_free_id;
  wire new_plot;
  wire end_closed;
  reg [PLX_OPEN_W-1:0] asc_open_q;

  pk_plx_asc_end #(
      .PLOT_MAX(PLOT_MAX)
  ) u_end (
      .clk           (clk),
      .rst_n         (rst_n),
      .pass_start    (pass_start),
      .sw_seq        (asc_seq_q),
      .sw_az         (asc_az_q),
      .sw_time       (asc_time_q),
      .sw_elapsed    (asc_elapsed_q),
      .cfg_gap_az    (asc_gap_az_q),
      .cfg_split_drop(asc_split_drop_q),
      .open_cnt      (asc_open_q),
      .bnd_s3        (bnd_s3),
      .bnd_pos_s3    (bnd_pos_s3),
      .bnd_kind_s3   (bnd_kind_s3),
      .end_s3        (end_s3),
      .cls_s3        (cls_s3),
      .cls_id_s3     (cls_id_s3),
      .cls_flags_s3  (cls_flags_s3),
      .free_s3       (free_s3),
      .free_id_s3    (free_id_s3),
      .mem_s3        (mem_s3),
      .mem_first_s3  (mem_first_s3),
      .mem_x_s3      (mem_x_s3),
      .mem_neg_s3    (mem_neg_s3),
      .mem_mag_s3    (mem_mag_s3),
      .mem_swa_s3    (mem_swa_s3),
      .fin_s3        (fin_s3),
      .fin_type_s3   (fin_type_s3),
      .fin_trunc_s3  (fin_trunc_s3),
      .fin_entry_s3  (fin_entry_s3),
      .fin_id_s3     (fin_id_s3),
      .fin_lo_s3     (fin_lo_s3),
      .fin_hi_s3     (fin_hi_s3),
      .fin_age_s3    (fin_age_s3),
      .fin_lazy_s3   (fin_lazy_s3),
      .fin_neg_s3    (fin_neg_s3),
      .fin_mag_s3    (fin_mag_s3),
      .fin_rn_s3     (fin_rn_s3),
      .fin_rsw_s3    (fin_rsw_s3),
      .fin_rswr_s3   (fin_rswr_s3),
      .fin_rlo_s3    (fin_rlo_s3),
      .fin_rhi_s3    (fin_rhi_s3),
      .fin_rq_s3     (fin_rq_s3),
      .fin_rqr_s3    (fin_rqr_s3),
      .fin_rflags_s3 (fin_rflags_s3),
      .id_alloc_id   (id_alloc_id),
      .id_alloc      (id_alloc),
      .st_busy       (st_busy),
      .st_wr         (st_wr),
      .st_wr_id      (st_wr_id),
      .st_wr_data    (st_wr_data),
      .close_req     (end_close_req),
      .close_id      (end_close_id),
      .close_flags   (end_close_flags),
      .free_valid    (merge_free),
      .free_id       (merge_free_id),
      .new_plot      (new_plot),
      .closed        (end_closed),
      .plot_full     (asc_plot_full),
      .list_wr       (list_wr),
      .list_wr_data  (list_wr_data),
      .bq_wr         (bq_wr),
      .bq_wr_data    (bq_wr_data),
      .pass_done     (pass_done)
  );

  // ===========================================================================
  // Plot store port
  // ===========================================================================
  // Order: pass writes, pass reads, then reads for the report unit.
  wire st_en;
  wire [PLX_ID_W-1:0] st_addr;

  assign asc_st_gnt = fin_st_rd && !st_wr && !pass_st_rd;
  assign st_en = st_wr || pass_st_rd || asc_st_gnt;
  assign st_addr = st_wr ? st_wr_id : (pass_st_rd ? pass_st_id : fin_st_id);
  assign asc_st_rdata = st_rdata;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asc_st_rvalid <= 1'b0;
    end else begin
      asc_st_rvalid <= asc_st_gnt;
    end
  end

  pk_ram_sp #(
      .DEPTH(PLX_STORE_DEPTH),
      .WIDTH(PLX_ST_W)
  ) u_store (
      .clk  (clk),
      .en   (st_en),
      .we   (st_wr),
      .addr (st_addr),
      .wdata(st_wr_data),
      .rdata(st_rdata)
  );

  // ===========================================================================
  // Flush walk
  // ===========================================================================
  wire [PLX_PFLAGS_W-1:0] flush_flags;
  wire flush_mark;

  assign flush_go = in_flush && asc_idle;
  assign flush_walk = flush_go || asc_flush_run_q;
  assign lh_pop_flush = flush_walk && lh_valid;
  assign flush_last = flush_walk && (lh_done || lh_last);
  assign flush_mark = lh_entry[PLX_LE_LAZY] ||
                      ((lh_entry[PLX_LE_AGE_LSB+:PLX_AGE_W] == {PLX_AGE_W{1'b0}}) && asc_verdict_q);
  assign flush_flags = ({{(PLX_PFLAGS_W - 1) {1'b0}}, 1'b1} << PLX_PF_FLUSHED) |
                       ({{(PLX_PFLAGS_W - 1) {1'b0}}, flush_mark} << PLX_PF_INCOMPLETE);

  // ===========================================================================
  // Close queue port, drops and open count
  // ===========================================================================
  reg [PLX_LOST_W-1:0] asc_lost_q;
  wire close_req;
  wire [PLX_ID_W-1:0] close_id;

  assign close_req = end_close_req || lh_pop_flush;
  assign close_id = lh_pop_flush ? lh_entry[PLX_LE_ID_LSB+:PLX_ID_W] : end_close_id;

  assign asc_cq_push = close_req && !fin_cq_full;
  assign asc_dropped = close_req && fin_cq_full;
  assign asc_cq_id = close_id;
  assign asc_cq_flags = lh_pop_flush ? flush_flags : end_close_flags;
  assign asc_cq_lost = asc_lost_q;
  assign asc_cq_min_cells = asc_min_cells_q;
  assign asc_cq_min_sweeps = asc_min_sweeps_q;
  assign asc_open = asc_open_q;

  // The two loads are exclusive, so the hold value is given explicitly to
  // keep an unknown default out of the reference of the equivalence check.
  reg [PLX_LOST_W-1:0] asc_lost_nx;

  always @(*) begin
    asc_lost_nx = asc_lost_q;
    if (asc_cq_push) begin
      asc_lost_nx = {PLX_LOST_W{1'b0}};
    end else if (asc_dropped && (asc_lost_q != LOST_MAX)) begin
      asc_lost_nx = asc_lost_q + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asc_lost_q <= {PLX_LOST_W{1'b0}};
      asc_open_q <= {PLX_OPEN_W{1'b0}};
    end else begin
      asc_lost_q <= asc_lost_nx;
      asc_open_q <= asc_open_q + {{(PLX_OPEN_W - 1) {1'b0}}, new_plot}
                  - {{(PLX_OPEN_W - 1) {1'b0}}, (end_closed || lh_pop_flush)}
                  - {{(PLX_OPEN_W - 1) {1'b0}}, merge_free};
    end
  end

  // ===========================================================================
  // Free ids
  // ===========================================================================
  // A merge and a dropped close never fall in the same cycle.
  /* verilator lint_off PINCONNECTEMPTY */
  pk_plx_asc_ids #(
      .PLOT_MAX(PLOT_MAX)
  ) u_ids (
      .clk       (clk),
      .rst_n     (rst_n),
      .alloc     (id_alloc),
      .alloc_id  (id_alloc_id),
      .avail     (),
      .free_valid(merge_free || asc_dropped),
      .free_id   (asc_dropped ? close_id : merge_free_id),
      .ret_valid (fin_id_free),
      .ret_id    (fin_id),
      .ret_ready (asc_id_ready)
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
