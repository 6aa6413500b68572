// =============================================================================
// plx_asc_miter.sv : association unit against a mutant copy
// =============================================================================

module plx_asc_miter #(
    parameter PLOT_MAX = 8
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
    run_bq_pop,
    fin_cq_full,
    fin_st_rd,
    fin_st_id,
    fin_id_free,
    fin_id
);

  `include "pk_plx_defs.vh"

  localparam IDS = 2 * PLOT_MAX;

  // ---------------------------------------------------------------------------
  // Inputs, shared by both copies
  // ---------------------------------------------------------------------------
  input logic clk;
  input logic rst_n;
  input logic run_valid;
  input logic [1:0] run_kind;
  input logic [PLX_RNG_W-1:0] run_lo;
  input logic [PLX_RNG_W-1:0] run_hi;
  input logic [PLX_RUN_CNT_W-1:0] run_cells;
  input logic [PLX_RUN_SW_W-1:0] run_sw;
  input logic [PLX_RUN_SWR_W-1:0] run_swr;
  input logic [PLX_LVL_W-1:0] run_peak;
  input logic [PLX_RNG_W-1:0] run_peak_range;
  input logic [1:0] run_cut_lo;
  input logic [1:0] run_cut_hi;
  input logic run_new_cut;
  input logic run_incomplete;
  input logic [PLX_SEQ_W-1:0] in_sw_seq;
  input logic [PLX_AZ_W-1:0] in_sw_az;
  input logic [PLX_TIME_W-1:0] in_sw_time;
  input logic [PLX_SEQ_W-1:0] in_sw_elapsed;
  input logic [PLX_GAP_R_W-1:0] in_cfg_gap_r;
  input logic [PLX_GAP_AZ_W-1:0] in_cfg_gap_az;
  input logic [PLX_SPLIT_DROP_W-1:0] in_cfg_split_drop;
  input logic [PLX_EXT_AZ_W-1:0] in_cfg_ext_az;
  input logic [PLX_MIN_CELLS_W-1:0] in_cfg_min_cells;
  input logic [PLX_MIN_SWEEPS_W-1:0] in_cfg_min_sweeps;
  input logic in_flush;
  input logic run_bq_pop;
  input logic fin_cq_full;
  input logic fin_st_rd;
  input logic [PLX_ID_W-1:0] fin_st_id;
  input logic fin_id_free;
  input logic [PLX_ID_W-1:0] fin_id;

  // ---------------------------------------------------------------------------
  // Outputs of each copy
  // ---------------------------------------------------------------------------
  logic gold_asc_run_ready;
  logic gold_asc_flush_done;
  logic gold_asc_pass_done;
  logic gold_asc_bq_loaded;
  logic gold_asc_bq_valid;
  logic [PLX_RNG_W-1:0] gold_asc_bq_pos;
  logic gold_asc_bq_kind;
  logic gold_asc_cq_push;
  logic [PLX_ID_W-1:0] gold_asc_cq_id;
  logic [PLX_LOST_W-1:0] gold_asc_cq_lost;
  logic [PLX_MIN_CELLS_W-1:0] gold_asc_cq_min_cells;
  logic [PLX_MIN_SWEEPS_W-1:0] gold_asc_cq_min_sweeps;
  logic [PLX_PFLAGS_W-1:0] gold_asc_cq_flags;
  logic gold_asc_st_gnt;
  logic gold_asc_st_rvalid;
  logic [PLX_ST_W-1:0] gold_asc_st_rdata;
  logic gold_asc_id_ready;
  logic [PLX_OPEN_W-1:0] gold_asc_open;
  logic gold_asc_plot_full;
  logic gold_asc_dropped;
  logic gate_asc_run_ready;
  logic gate_asc_flush_done;
  logic gate_asc_pass_done;
  logic gate_asc_bq_loaded;
  logic gate_asc_bq_valid;
  logic [PLX_RNG_W-1:0] gate_asc_bq_pos;
  logic gate_asc_bq_kind;
  logic gate_asc_cq_push;
  logic [PLX_ID_W-1:0] gate_asc_cq_id;
  logic [PLX_LOST_W-1:0] gate_asc_cq_lost;
  logic [PLX_MIN_CELLS_W-1:0] gate_asc_cq_min_cells;
  logic [PLX_MIN_SWEEPS_W-1:0] gate_asc_cq_min_sweeps;
  logic [PLX_PFLAGS_W-1:0] gate_asc_cq_flags;
  logic gate_asc_st_gnt;
  logic gate_asc_st_rvalid;
  logic [PLX_ST_W-1:0] gate_asc_st_rdata;
  logic gate_asc_id_ready;
  logic [PLX_OPEN_W-1:0] gate_asc_open;
  logic gate_asc_plot_full;
  logic gate_asc_dropped;

  // ---------------------------------------------------------------------------
  // Both copies
  // ---------------------------------------------------------------------------
  pk_plx_asc #(
      .PLOT_MAX(PLOT_MAX)
  ) u_gold (
      .clk              (clk),
      .rst_n            (rst_n),
      .run_valid        (run_valid),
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
      .run_incomplete   (run_incomplete),
      .asc_run_ready    (gold_asc_run_ready),
      .in_sw_seq        (in_sw_seq),
      .in_sw_az         (in_sw_az),
      .in_sw_time       (in_sw_time),
      .in_sw_elapsed    (in_sw_elapsed),
      .in_cfg_gap_r     (in_cfg_gap_r),
      .in_cfg_gap_az    (in_cfg_gap_az),
      .in_cfg_split_drop(in_cfg_split_drop),
      .in_cfg_ext_az    (in_cfg_ext_az),
      .in_cfg_min_cells (in_cfg_min_cells),
      .in_cfg_min_sweeps(in_cfg_min_sweeps),
      .in_flush         (in_flush),
      .asc_flush_done   (gold_asc_flush_done),
      .asc_pass_done    (gold_asc_pass_done),
      .asc_bq_loaded    (gold_asc_bq_loaded),
      .asc_bq_valid     (gold_asc_bq_valid),
      .asc_bq_pos       (gold_asc_bq_pos),
      .asc_bq_kind      (gold_asc_bq_kind),
      .run_bq_pop       (run_bq_pop),
      .asc_cq_push      (gold_asc_cq_push),
      .fin_cq_full      (fin_cq_full),
      .asc_cq_id        (gold_asc_cq_id),
      .asc_cq_lost      (gold_asc_cq_lost),
      .asc_cq_min_cells (gold_asc_cq_min_cells),
      .asc_cq_min_sweeps(gold_asc_cq_min_sweeps),
      .asc_cq_flags     (gold_asc_cq_flags),
      .fin_st_rd        (fin_st_rd),
      .fin_st_id        (fin_st_id),
      .asc_st_gnt       (gold_asc_st_gnt),
      .asc_st_rvalid    (gold_asc_st_rvalid),
      .asc_st_rdata     (gold_asc_st_rdata),
      .fin_id_free      (fin_id_free),
      .fin_id           (fin_id),
      .asc_id_ready     (gold_asc_id_ready),
      .asc_open         (gold_asc_open),
      .asc_plot_full    (gold_asc_plot_full),
      .asc_dropped      (gold_asc_dropped)
  );

  pk_plx_asc_gate #(
      .PLOT_MAX(PLOT_MAX)
  ) u_gate (
      .clk              (clk),
      .rst_n            (rst_n),
      .run_valid        (run_valid),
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
      .run_incomplete   (run_incomplete),
      .asc_run_ready    (gate_asc_run_ready),
      .in_sw_seq        (in_sw_seq),
      .in_sw_az         (in_sw_az),
      .in_sw_time       (in_sw_time),
      .in_sw_elapsed    (in_sw_elapsed),
      .in_cfg_gap_r     (in_cfg_gap_r),
      .in_cfg_gap_az    (in_cfg_gap_az),
      .in_cfg_split_drop(in_cfg_split_drop),
      .in_cfg_ext_az    (in_cfg_ext_az),
      .in_cfg_min_cells (in_cfg_min_cells),
      .in_cfg_min_sweeps(in_cfg_min_sweeps),
      .in_flush         (in_flush),
      .asc_flush_done   (gate_asc_flush_done),
      .asc_pass_done    (gate_asc_pass_done),
      .asc_bq_loaded    (gate_asc_bq_loaded),
      .asc_bq_valid     (gate_asc_bq_valid),
      .asc_bq_pos       (gate_asc_bq_pos),
      .asc_bq_kind      (gate_asc_bq_kind),
      .run_bq_pop       (run_bq_pop),
      .asc_cq_push      (gate_asc_cq_push),
      .fin_cq_full      (fin_cq_full),
      .asc_cq_id        (gate_asc_cq_id),
      .asc_cq_lost      (gate_asc_cq_lost),
      .asc_cq_min_cells (gate_asc_cq_min_cells),
      .asc_cq_min_sweeps(gate_asc_cq_min_sweeps),
      .asc_cq_flags     (gate_asc_cq_flags),
      .fin_st_rd        (fin_st_rd),
      .fin_st_id        (fin_st_id),
      .asc_st_gnt       (gate_asc_st_gnt),
      .asc_st_rvalid    (gate_asc_st_rvalid),
      .asc_st_rdata     (gate_asc_st_rdata),
      .fin_id_free      (fin_id_free),
      .fin_id           (fin_id),
      .asc_id_ready     (gate_asc_id_ready),
      .asc_open         (gate_asc_open),
      .asc_plot_full    (gate_asc_plot_full),
      .asc_dropped      (gate_asc_dropped)
  );

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  always_comb begin
    assert (gold_asc_run_ready == gate_asc_run_ready);
    assert (gold_asc_flush_done == gate_asc_flush_done);
    assert (gold_asc_pass_done == gate_asc_pass_done);
    assert (gold_asc_bq_loaded == gate_asc_bq_loaded);
    assert (gold_asc_bq_valid == gate_asc_bq_valid);
    assert (gold_asc_bq_pos == gate_asc_bq_pos);
    assert (gold_asc_bq_kind == gate_asc_bq_kind);
    assert (gold_asc_cq_push == gate_asc_cq_push);
    assert (gold_asc_cq_id == gate_asc_cq_id);
    assert (gold_asc_cq_lost == gate_asc_cq_lost);
    assert (gold_asc_cq_min_cells == gate_asc_cq_min_cells);
    assert (gold_asc_cq_min_sweeps == gate_asc_cq_min_sweeps);
    assert (gold_asc_cq_flags == gate_asc_cq_flags);
    assert (gold_asc_st_gnt == gate_asc_st_gnt);
    assert (gold_asc_st_rvalid == gate_asc_st_rvalid);
    assert (gold_asc_st_rdata == gate_asc_st_rdata);
    assert (gold_asc_id_ready == gate_asc_id_ready);
    assert (gold_asc_open == gate_asc_open);
    assert (gold_asc_plot_full == gate_asc_plot_full);
    assert (gold_asc_dropped == gate_asc_dropped);
  end

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  // Every register and array word stays equal in both copies, with reset
  // free in every cycle. The exception is the read data of boundary bank 0,
  // which the extra reads of the mutant reload, so it is compared only in the
  // cycle in which the boundary reader takes it.
`define PK_SAME(path) assert (u_gold.path == u_gate.path);

  // Sequencing, sweep fields, list and queue pointers
  always_comb begin
    `PK_SAME(asc_az_q)
    `PK_SAME(asc_bq_cur_q)
    `PK_SAME(asc_bq_loaded)
    `PK_SAME(asc_bq_wr_ptr_q)
    `PK_SAME(asc_busy_q)
    `PK_SAME(asc_elapsed_q)
    `PK_SAME(asc_ext_az_q)
    `PK_SAME(asc_flush_done)
    `PK_SAME(asc_flush_run_q)
    `PK_SAME(asc_flushing_q)
    `PK_SAME(asc_gap_az_q)
    `PK_SAME(asc_gap_r_q)
    `PK_SAME(asc_lost_q)
    `PK_SAME(asc_lst_cnt_q)
    `PK_SAME(asc_lst_cur_q)
    `PK_SAME(asc_lst_load_q)
    `PK_SAME(asc_lst_wr_ptr_q)
    `PK_SAME(asc_min_cells_q)
    `PK_SAME(asc_min_sweeps_q)
    `PK_SAME(asc_open_q)
    `PK_SAME(asc_pass_done)
    `PK_SAME(asc_pass_tail_q)
    `PK_SAME(asc_prev_inc_q)
    `PK_SAME(asc_seq_q)
    `PK_SAME(asc_split_drop_q)
    `PK_SAME(asc_st_rvalid)
    `PK_SAME(asc_time_q)
    `PK_SAME(asc_verdict_q)
  end

  // Pass pipeline
  always_comb begin
    `PK_SAME(u_pass.u_acc.acc_age_q)
    `PK_SAME(u_pass.u_acc.acc_azf_q)
    `PK_SAME(u_pass.u_acc.acc_azl_q)
    `PK_SAME(u_pass.u_acc.acc_first_q)
    `PK_SAME(u_pass.u_acc.acc_flags_q)
    `PK_SAME(u_pass.u_acc.acc_hi_q)
    `PK_SAME(u_pass.u_acc.acc_id_q)
    `PK_SAME(u_pass.u_acc.acc_last_q)
    `PK_SAME(u_pass.u_acc.acc_lazy_q)
    `PK_SAME(u_pass.u_acc.acc_lo_q)
    `PK_SAME(u_pass.u_acc.acc_n_q)
    `PK_SAME(u_pass.u_acc.acc_paz_q)
    `PK_SAME(u_pass.u_acc.acc_peak_q)
    `PK_SAME(u_pass.u_acc.acc_pr_q)
    `PK_SAME(u_pass.u_acc.acc_ptime_q)
    `PK_SAME(u_pass.u_acc.acc_rmax_q)
    `PK_SAME(u_pass.u_acc.acc_rmin_q)
    `PK_SAME(u_pass.u_acc.acc_sw_q)
    `PK_SAME(u_pass.u_acc.acc_swr_q)
    `PK_SAME(u_pass.u_acc.acc_valley_q)
    `PK_SAME(u_pass.u_acc.acc_vlevel_q)
    `PK_SAME(u_pass.asc_active_q)
    `PK_SAME(u_pass.asc_age_s2)
    `PK_SAME(u_pass.asc_bkind_s1)
    `PK_SAME(u_pass.asc_bkind_s2)
    `PK_SAME(u_pass.asc_bnd_s2)
    `PK_SAME(u_pass.asc_bpos_s1)
    `PK_SAME(u_pass.asc_bpos_s2)
    `PK_SAME(u_pass.asc_bubble_q)
    `PK_SAME(u_pass.asc_cls_flags_s2)
    `PK_SAME(u_pass.asc_cls_id_s2)
    `PK_SAME(u_pass.asc_cls_s2)
    `PK_SAME(u_pass.asc_end_s2)
    `PK_SAME(u_pass.asc_fin_s2)
    `PK_SAME(u_pass.asc_fin_trunc_s2)
    `PK_SAME(u_pass.asc_fin_type_s2)
    `PK_SAME(u_pass.asc_hi_s2)
    `PK_SAME(u_pass.asc_id_s2)
    `PK_SAME(u_pass.asc_item_s1)
    `PK_SAME(u_pass.asc_le_s1)
    `PK_SAME(u_pass.asc_lo_s2)
    `PK_SAME(u_pass.asc_mark_s2)
    `PK_SAME(u_pass.asc_mem_first_s2)
    `PK_SAME(u_pass.asc_mem_s2)
    `PK_SAME(u_pass.asc_nc_kind_q)
    `PK_SAME(u_pass.asc_nc_pos_q)
    `PK_SAME(u_pass.asc_nc_valid_q)
    `PK_SAME(u_pass.asc_pbnd_s1)
    `PK_SAME(u_pass.asc_ptaken_q)
    `PK_SAME(u_pass.asc_rcells_s1)
    `PK_SAME(u_pass.asc_rcells_s2)
    `PK_SAME(u_pass.asc_rcut_hi_s1)
    `PK_SAME(u_pass.asc_rcut_lo_s1)
    `PK_SAME(u_pass.asc_rflags_s2)
    `PK_SAME(u_pass.asc_rhi_s1)
    `PK_SAME(u_pass.asc_rhi_s2)
    `PK_SAME(u_pass.asc_rlo_s1)
    `PK_SAME(u_pass.asc_rlo_s2)
    `PK_SAME(u_pass.asc_rpeak_s1)
    `PK_SAME(u_pass.asc_rpeak_s2)
    `PK_SAME(u_pass.asc_rpr_s1)
    `PK_SAME(u_pass.asc_rpr_s2)
    `PK_SAME(u_pass.asc_rsw_s1)
    `PK_SAME(u_pass.asc_rsw_s2)
    `PK_SAME(u_pass.asc_rswr_s1)
    `PK_SAME(u_pass.asc_rswr_s2)
    `PK_SAME(u_pass.asc_run_first_s2)
    `PK_SAME(u_pass.asc_run_s2)
    `PK_SAME(u_pass.asc_valid_s1)
    `PK_SAME(u_pass.bnd_kind_s3)
    `PK_SAME(u_pass.bnd_pos_s3)
    `PK_SAME(u_pass.bnd_s3)
    `PK_SAME(u_pass.cls_flags_s3)
    `PK_SAME(u_pass.cls_id_s3)
    `PK_SAME(u_pass.cls_s3)
    `PK_SAME(u_pass.cmp_first_id_q)
    `PK_SAME(u_pass.cmp_first_inc_q)
    `PK_SAME(u_pass.cmp_first_over_q)
    `PK_SAME(u_pass.cmp_live_q)
    `PK_SAME(u_pass.cmp_max_e_q)
    `PK_SAME(u_pass.cmp_max_hi_q)
    `PK_SAME(u_pass.cmp_pend_q)
    `PK_SAME(u_pass.cmp_plot_q)
    `PK_SAME(u_pass.cmp_run_q)
    `PK_SAME(u_pass.cmp_seal_bnd_q)
    `PK_SAME(u_pass.cmp_seal_kind_q)
    `PK_SAME(u_pass.cmp_seal_pos_q)
    `PK_SAME(u_pass.cmp_seal_q)
    `PK_SAME(u_pass.cmp_trunc_q)
    `PK_SAME(u_pass.cmp_valid_q)
    `PK_SAME(u_pass.end_s3)
    `PK_SAME(u_pass.fin_age_s3)
    `PK_SAME(u_pass.fin_entry_s3)
    `PK_SAME(u_pass.fin_hi_s3)
    `PK_SAME(u_pass.fin_id_s3)
    `PK_SAME(u_pass.fin_lazy_s3)
    `PK_SAME(u_pass.fin_lo_s3)
    `PK_SAME(u_pass.fin_mag_s3)
    `PK_SAME(u_pass.fin_neg_s3)
    `PK_SAME(u_pass.fin_rflags_s3)
    `PK_SAME(u_pass.fin_rhi_s3)
    `PK_SAME(u_pass.fin_rlo_s3)
    `PK_SAME(u_pass.fin_rn_s3)
    `PK_SAME(u_pass.fin_rq_s3)
    `PK_SAME(u_pass.fin_rqr_s3)
    `PK_SAME(u_pass.fin_rsw_s3)
    `PK_SAME(u_pass.fin_rswr_s3)
    `PK_SAME(u_pass.fin_s3)
    `PK_SAME(u_pass.fin_trunc_s3)
    `PK_SAME(u_pass.fin_type_s3)
    `PK_SAME(u_pass.free_id_s3)
    `PK_SAME(u_pass.free_s3)
    `PK_SAME(u_pass.mem_first_s3)
    `PK_SAME(u_pass.mem_mag_s3)
    `PK_SAME(u_pass.mem_neg_s3)
    `PK_SAME(u_pass.mem_s3)
    `PK_SAME(u_pass.mem_swa_s3)
    `PK_SAME(u_pass.mem_x_s3)
    `PK_SAME(u_pass.u_acc.racc_flags_q)
    `PK_SAME(u_pass.u_acc.racc_hi_q)
    `PK_SAME(u_pass.u_acc.racc_lo_q)
    `PK_SAME(u_pass.u_acc.racc_n_q)
    `PK_SAME(u_pass.u_acc.racc_q_q)
    `PK_SAME(u_pass.u_acc.racc_qr_q)
    `PK_SAME(u_pass.u_acc.racc_sw_q)
    `PK_SAME(u_pass.u_acc.racc_swr_q)
  end

  // Pass end and multipliers
  always_comb begin
    `PK_SAME(u_end.u_ext_mul.mul_hi_s1)
    `PK_SAME(u_end.u_ext_mul.mul_lo_s1)
    `PK_SAME(u_end.e_bkind_s4)
    `PK_SAME(u_end.e_bkind_s5)
    `PK_SAME(u_end.e_bkind_s6)
    `PK_SAME(u_end.e_bpos_s4)
    `PK_SAME(u_end.e_bpos_s5)
    `PK_SAME(u_end.e_bpos_s6)
    `PK_SAME(u_end.e_cls_flags_s4)
    `PK_SAME(u_end.e_cls_flags_s5)
    `PK_SAME(u_end.e_cls_flags_s6)
    `PK_SAME(u_end.e_cls_id_s4)
    `PK_SAME(u_end.e_cls_id_s5)
    `PK_SAME(u_end.e_cls_id_s6)
    `PK_SAME(u_end.e_free_id_s4)
    `PK_SAME(u_end.e_free_id_s5)
    `PK_SAME(u_end.e_free_id_s6)
    `PK_SAME(u_end.e_grp_below_q)
    `PK_SAME(u_end.e_grp_kind_q)
    `PK_SAME(u_end.e_grp_pos_q)
    `PK_SAME(u_end.e_grp_q)
    `PK_SAME(u_end.e_held_entry_q)
    `PK_SAME(u_end.e_held_q)
    `PK_SAME(u_end.e_mem_s4)
    `PK_SAME(u_end.e_mem_s5)
    `PK_SAME(u_end.e_slot_s4)
    `PK_SAME(u_end.e_slot_s5)
    `PK_SAME(u_end.e_slot_s6)
    `PK_SAME(u_end.e_split_hold_q)
    `PK_SAME(u_end.e_swa_acc_q)
    `PK_SAME(u_end.e_swa_s4)
    `PK_SAME(u_end.e_swa_s5)
    `PK_SAME(u_end.e_tail_q)
    `PK_SAME(u_end.f_age_close_s4)
    `PK_SAME(u_end.f_age_close_s5)
    `PK_SAME(u_end.f_age_close_s6)
    `PK_SAME(u_end.f_age_s4)
    `PK_SAME(u_end.f_age_s5)
    `PK_SAME(u_end.f_age_s6)
    `PK_SAME(u_end.f_entry_s4)
    `PK_SAME(u_end.f_entry_s5)
    `PK_SAME(u_end.f_entry_s6)
    `PK_SAME(u_end.f_ext_neg_s4)
    `PK_SAME(u_end.f_ext_neg_s5)
    `PK_SAME(u_end.f_hi_s4)
    `PK_SAME(u_end.f_hi_s5)
    `PK_SAME(u_end.f_hi_s6)
    `PK_SAME(u_end.f_id_s4)
    `PK_SAME(u_end.f_id_s5)
    `PK_SAME(u_end.f_id_s6)
    `PK_SAME(u_end.f_lazy_s4)
    `PK_SAME(u_end.f_lazy_s5)
    `PK_SAME(u_end.f_lazy_s6)
    `PK_SAME(u_end.f_lo_s4)
    `PK_SAME(u_end.f_lo_s5)
    `PK_SAME(u_end.f_lo_s6)
    `PK_SAME(u_end.f_rflags_s4)
    `PK_SAME(u_end.f_rflags_s5)
    `PK_SAME(u_end.f_rflags_s6)
    `PK_SAME(u_end.f_rhi_s4)
    `PK_SAME(u_end.f_rhi_s5)
    `PK_SAME(u_end.f_rhi_s6)
    `PK_SAME(u_end.f_rlo_s4)
    `PK_SAME(u_end.f_rlo_s5)
    `PK_SAME(u_end.f_rlo_s6)
    `PK_SAME(u_end.f_rn_s4)
    `PK_SAME(u_end.f_rn_s5)
    `PK_SAME(u_end.f_rn_s6)
    `PK_SAME(u_end.f_rq_s4)
    `PK_SAME(u_end.f_rq_s5)
    `PK_SAME(u_end.f_rq_s6)
    `PK_SAME(u_end.f_rqr_s4)
    `PK_SAME(u_end.f_rqr_s5)
    `PK_SAME(u_end.f_rqr_s6)
    `PK_SAME(u_end.f_rsw_s4)
    `PK_SAME(u_end.f_rsw_s5)
    `PK_SAME(u_end.f_rsw_s6)
    `PK_SAME(u_end.f_rswr_s4)
    `PK_SAME(u_end.f_rswr_s5)
    `PK_SAME(u_end.f_rswr_s6)
    `PK_SAME(u_end.f_split_s4)
    `PK_SAME(u_end.f_split_s5)
    `PK_SAME(u_end.f_split_s6)
    `PK_SAME(u_end.f_swa_s6)
    `PK_SAME(u_end.f_trunc_s4)
    `PK_SAME(u_end.f_trunc_s5)
    `PK_SAME(u_end.f_trunc_s6)
    `PK_SAME(u_end.f_type_s4)
    `PK_SAME(u_end.f_type_s5)
    `PK_SAME(u_end.f_type_s6)
    `PK_SAME(u_end.f_valley_s4)
    `PK_SAME(u_end.f_valley_s5)
    `PK_SAME(u_end.f_valley_s6)
    `PK_SAME(u_end.f_vlevel_s4)
    `PK_SAME(u_end.f_vlevel_s5)
    `PK_SAME(u_end.f_vlevel_s6)
    `PK_SAME(u_end.u_ext_mul.p)
    `PK_SAME(u_end.u_mem_mul.mul_hi_s1)
    `PK_SAME(u_end.u_mem_mul.mul_lo_s1)
    `PK_SAME(u_end.u_mem_mul.p)
  end

  // Free ids
  always_comb begin
    `PK_SAME(u_ids.ids_cnt_q)
    `PK_SAME(u_ids.ids_count_q)
    `PK_SAME(u_ids.ids_inflight_q)
    `PK_SAME(u_ids.ids_rd_ptr_q)
    `PK_SAME(u_ids.ids_wr_ptr_q)
    `PK_SAME(u_ids.ret_ready)
  end

  // List reader
  always_comb begin
    `PK_SAME(u_list_rdq.rdq_buf0_q)
    `PK_SAME(u_list_rdq.rdq_buf1_q)
    `PK_SAME(u_list_rdq.rdq_cnt_q)
    `PK_SAME(u_list_rdq.rdq_end_q)
    `PK_SAME(u_list_rdq.rdq_inflight_q)
    `PK_SAME(u_list_rdq.rdq_ptr_q)
  end

  // Boundary reader
  always_comb begin
    `PK_SAME(u_bq_rdq.rdq_buf0_q)
    `PK_SAME(u_bq_rdq.rdq_buf1_q)
    `PK_SAME(u_bq_rdq.rdq_cnt_q)
    `PK_SAME(u_bq_rdq.rdq_end_q)
    `PK_SAME(u_bq_rdq.rdq_inflight_q)
    `PK_SAME(u_bq_rdq.rdq_ptr_q)
  end

  // Arrays and read data
  always_comb begin
    `PK_SAME(u_list0.g_model.u_model.ram_rdata_q)
    `PK_SAME(u_list1.g_model.u_model.ram_rdata_q)
    `PK_SAME(u_bq1.g_model.u_model.ram_rdata_q)
    `PK_SAME(u_store.g_model.u_model.ram_rdata_q)
    `PK_SAME(u_ids.u_ram.g_model.u_model.ram_rdata_q)
    for (int w = 0; w < PLX_LIST_DEPTH; w++) begin
      `PK_SAME(u_list0.g_model.u_model.ram_mem[w])
      `PK_SAME(u_list1.g_model.u_model.ram_mem[w])
    end
    for (int w = 0; w < PLX_BQ_DEPTH; w++) begin
      `PK_SAME(u_bq0.g_model.u_model.ram_mem[w])
      `PK_SAME(u_bq1.g_model.u_model.ram_mem[w])
    end
    for (int w = 0; w < PLX_STORE_DEPTH; w++) begin
      `PK_SAME(u_store.g_model.u_model.ram_mem[w])
    end
    for (int w = 0; w < IDS; w++) begin
      `PK_SAME(u_ids.u_ram.g_model.u_model.ram_mem[w])
    end
    for (int w = 0; w < PLX_ID_POOL; w++) begin
      `PK_SAME(u_ids.ids_pool_q[w])
    end
  end

  // Bank 0 read data, taken by the boundary reader only in the cycle after
  // its own read of that bank
  always_comb begin
    if (u_gold.u_bq_rdq.rdq_inflight_q && !u_gold.asc_bq_cur_q) begin
      assert (u_gold.u_bq0.g_model.u_model.ram_rdata_q ==
              u_gate.u_bq0.g_model.u_model.ram_rdata_q);
    end
  end

`undef PK_SAME

endmodule
