// =============================================================================
// pk_cfar_cov.sv : test plan cover points for pk_cfar
// =============================================================================

module pk_cfar_cov (
    input logic clk,
    input logic rst_n,
    input logic rst_sync_n,

    // ports
    input logic        s_axis_tvalid,
    input logic        s_axis_tready,
    input logic        trig,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic        pready,
    input logic        pslverr,
    input logic        m_axis_tvalid,
    input logic        m_axis_tready,
    input logic        irq,

    // active configuration
    input logic [2:0] csr_mode,
    input logic       csr_dir,
    input logic [5:0] csr_p,
    input logic       csr_hold,
    input logic       csr_enable,

    // detector
    input logic       win_take,
    input logic [4:0] ing_desc_m,
    input logic       rpt_busy,
    input logic       rank_walk_first,
    input logic       rank_lead_use,
    input logic       rank_lag_use,
    input logic [5:0] rank_n,
    input logic       cen_valid,
    input logic [5:0] cen_depth,

    // ingest
    input logic       ing_hdr,
    input logic       ing_orphan,
    input logic       ing_no_trig,
    input logic       ing_short,
    input logic       ing_long_cnt,
    input logic       ing_overrun,
    input logic       ing_grp_open,
    input logic       ing_in_open,
    input logic       ing_discard,
    input logic       ing_sat_wr,
    input logic [4:0] ing_grp_m,
    input logic       ing_group_start,
    input logic       ing_tag_drop,

    // excision
    input logic exc_slot,
    input logic exc_excised,
    input logic exc_lead_use,
    input logic exc_lag_use,

    // reports
    input logic rpt_sweep_done,
    input logic rpt_det_drop,
    input logic rpt_sum_merge,
    input logic rpt_sum_ready,
    input logic rpt_det_empty,
    input logic rpt_out_busy,

    // registers
    input logic       apb_capture,
    input logic       apb_unmapped,
    input logic       apb_wr_ro,
    input logic       apb_wr_shadow,
    input logic       apb_wr_legal,
    input logic       commit_busy,
    input logic       commit_busy_nx,
    input logic       commit_req,
    input logic       commit_copy_all,
    input logic       commit_copy_det,
    input logic       commit_ing_load,
    input logic [6:0] irq_clear,
    input logic [6:0] cnt_evt,
    input logic [6:0] irq_evt,

    // clutter map return
    input logic [1:0] csr_cmap_mode,
    input logic       map_capture,
    input logic       map_valid,
    input logic       map_greater_dec,
    input logic       map_dec_load,
    input logic       map_used
);

  `include "pk_defs.vh"
  `include "pk_regs.vh"

  default clocking cov_cb @(posedge clk);
  endclocking

  // ---------------------------------------------------------------------------
  // Slot context
  // ---------------------------------------------------------------------------
  logic       slot;
  logic       row_full;
  logic       edge_start;
  logic       edge_end;
  logic [5:0] slot_n;
  logic [5:0] slot_start;
  logic       cens_mode;

  assign slot       = rank_walk_first;
  assign row_full   = rank_lead_use && rank_lag_use;
  assign edge_start = rank_lag_use && !rank_lead_use;
  assign edge_end   = rank_lead_use && !rank_lag_use;
  assign cens_mode  = (csr_mode == PK_MODE_ACOSD) || (csr_mode == PK_MODE_ACCAD);

  // The depth arrives PK_CEN_LAT cycles after its walk, when the window
  // fields may already belong to the next slot, so they are delayed here.
  logic [5:0] n_pipe    [PK_CEN_LAT];
  logic [5:0] start_pipe[PK_CEN_LAT];
  logic       full_pipe [PK_CEN_LAT];

  always_ff @(posedge clk) begin
    n_pipe[0]     <= rank_n;
    start_pipe[0] <= row_full ? csr_p : 6'((csr_p + 6'd1) >> 1);
    full_pipe[0]  <= row_full;
    for (int i = 1; i < PK_CEN_LAT; i++) begin
      n_pipe[i]     <= n_pipe[i-1];
      start_pipe[i] <= start_pipe[i-1];
      full_pipe[i]  <= full_pipe[i-1];
    end
  end

  assign slot_n     = n_pipe[PK_CEN_LAT-1];
  assign slot_start = start_pipe[PK_CEN_LAT-1];

  // ---------------------------------------------------------------------------
  // First cycle after reset
  // ---------------------------------------------------------------------------
  logic ready_seen;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      ready_seen <= 1'b0;
    end else if (s_axis_tready) begin
      ready_seen <= 1'b1;
    end
  end

  // ===========================================================================
  // Modes, rows and sweep ends
  // ===========================================================================
  c_ca_full :
  cover property (disable iff (!rst_sync_n) slot && csr_mode == PK_MODE_CA && row_full);
  c_ca_start :
  cover property (disable iff (!rst_sync_n) slot && csr_mode == PK_MODE_CA && edge_start);
  c_ca_end :
  cover property (disable iff (!rst_sync_n) slot && csr_mode == PK_MODE_CA && edge_end);
  c_go_full :
  cover property (disable iff (!rst_sync_n) slot && csr_mode == PK_MODE_GO && row_full);
  c_go_start :
  cover property (disable iff (!rst_sync_n) slot && csr_mode == PK_MODE_GO && edge_start);
  c_go_end :
  cover property (disable iff (!rst_sync_n) slot && csr_mode == PK_MODE_GO && edge_end);
  c_so_full :
  cover property (disable iff (!rst_sync_n) slot && csr_mode == PK_MODE_SO && row_full);
  c_so_start :
  cover property (disable iff (!rst_sync_n) slot && csr_mode == PK_MODE_SO && edge_start);
  c_so_end :
  cover property (disable iff (!rst_sync_n) slot && csr_mode == PK_MODE_SO && edge_end);
  c_os_full :
  cover property (disable iff (!rst_sync_n) slot && csr_mode == PK_MODE_OS && row_full);
  c_os_start :
  cover property (disable iff (!rst_sync_n) slot && csr_mode == PK_MODE_OS && edge_start);
  c_os_end :
  cover property (disable iff (!rst_sync_n) slot && csr_mode == PK_MODE_OS && edge_end);
  c_acosd_full :
  cover property (disable iff (!rst_sync_n) slot && csr_mode == PK_MODE_ACOSD && row_full);
  c_acosd_start :
  cover property (disable iff (!rst_sync_n) slot && csr_mode == PK_MODE_ACOSD && edge_start);
  c_acosd_end :
  cover property (disable iff (!rst_sync_n) slot && csr_mode == PK_MODE_ACOSD && edge_end);
  c_accad_full :
  cover property (disable iff (!rst_sync_n) slot && csr_mode == PK_MODE_ACCAD && row_full);
  c_accad_start :
  cover property (disable iff (!rst_sync_n) slot && csr_mode == PK_MODE_ACCAD && edge_start);
  c_accad_end :
  cover property (disable iff (!rst_sync_n) slot && csr_mode == PK_MODE_ACCAD && edge_end);
  c_exc_full :
  cover property (disable iff (!rst_sync_n) slot && csr_mode == PK_MODE_EXC && row_full);
  c_exc_start :
  cover property (disable iff (!rst_sync_n) slot && csr_mode == PK_MODE_EXC && edge_start);
  c_exc_end :
  cover property (disable iff (!rst_sync_n) slot && csr_mode == PK_MODE_EXC && edge_end);

  // ===========================================================================
  // Censoring direction and depth
  // ===========================================================================
  c_acosd_forward :
  cover property (disable iff (!rst_sync_n)
      cen_valid && csr_mode == PK_MODE_ACOSD && csr_dir == PK_DIR_FORWARD && cen_depth < slot_n);
  c_acosd_backward :
  cover property (disable iff (!rst_sync_n)
      cen_valid && csr_mode == PK_MODE_ACOSD && csr_dir == PK_DIR_BACKWARD && cen_depth < slot_n);
  c_accad_forward :
  cover property (disable iff (!rst_sync_n)
      cen_valid && csr_mode == PK_MODE_ACCAD && csr_dir == PK_DIR_FORWARD && cen_depth < slot_n);
  c_accad_backward :
  cover property (disable iff (!rst_sync_n)
      cen_valid && csr_mode == PK_MODE_ACCAD && csr_dir == PK_DIR_BACKWARD && cen_depth < slot_n);

  // buckets: lowest depth, between, one censored, none censored
  c_acosd_depth_low :
  cover property (disable iff (!rst_sync_n)
      cen_valid && csr_mode == PK_MODE_ACOSD && cen_depth == slot_start);
  c_acosd_depth_mid :
  cover property (disable iff (!rst_sync_n)
      cen_valid && csr_mode == PK_MODE_ACOSD && cen_depth > slot_start && cen_depth + 6'd1 < slot_n);
  c_acosd_depth_one :
  cover property (disable iff (!rst_sync_n)
      cen_valid && csr_mode == PK_MODE_ACOSD && cen_depth + 6'd1 == slot_n);
  c_acosd_depth_none :
  cover property (disable iff (!rst_sync_n)
      cen_valid && csr_mode == PK_MODE_ACOSD && cen_depth == slot_n);
  c_acosd_depth_edge :
  cover property (disable iff (!rst_sync_n)
      cen_valid && csr_mode == PK_MODE_ACOSD && !full_pipe[PK_CEN_LAT-1] && cen_depth < slot_n);
  c_accad_depth_low :
  cover property (disable iff (!rst_sync_n)
      cen_valid && csr_mode == PK_MODE_ACCAD && cen_depth == slot_start);
  c_accad_depth_mid :
  cover property (disable iff (!rst_sync_n)
      cen_valid && csr_mode == PK_MODE_ACCAD && cen_depth > slot_start && cen_depth + 6'd1 < slot_n);
  c_accad_depth_one :
  cover property (disable iff (!rst_sync_n)
      cen_valid && csr_mode == PK_MODE_ACCAD && cen_depth + 6'd1 == slot_n);
  c_accad_depth_none :
  cover property (disable iff (!rst_sync_n)
      cen_valid && csr_mode == PK_MODE_ACCAD && cen_depth == slot_n);
  c_accad_depth_edge :
  cover property (disable iff (!rst_sync_n)
      cen_valid && csr_mode == PK_MODE_ACCAD && !full_pipe[PK_CEN_LAT-1] && cen_depth < slot_n);

  // ===========================================================================
  // Wholly excised subwindow
  // ===========================================================================
  // Slots are exactly PK_SLOT cycles apart, so two slots on is the first in
  // which excision is enabled again.
  logic exc_hit;

  assign exc_hit = exc_slot && exc_excised && csr_mode == PK_MODE_EXC;

  c_excised_start :
  cover property (disable iff (!rst_sync_n) exc_hit && !exc_lead_use);
  c_excised_mid :
  cover property (disable iff (!rst_sync_n) exc_hit && exc_lead_use && exc_lag_use);
  c_excised_end :
  cover property (disable iff (!rst_sync_n) exc_hit && !exc_lag_use);
  c_excised_twice :
  cover property (disable iff (!rst_sync_n) exc_hit ##(2*PK_SLOT) exc_hit);

  // ===========================================================================
  // Input errors
  // ===========================================================================
  c_in_orphan :
  cover property (disable iff (!rst_sync_n) ing_orphan);
  c_in_no_trig :
  cover property (disable iff (!rst_sync_n) csr_enable && ing_hdr && ing_no_trig);
  c_in_hdr_short :
  cover property (disable iff (!rst_sync_n) ing_short && ing_hdr);
  c_in_tlast_short :
  cover property (disable iff (!rst_sync_n) ing_short && !ing_hdr);
  c_in_long :
  cover property (disable iff (!rst_sync_n) ing_long_cnt);
  c_in_overrun :
  cover property (disable iff (!rst_sync_n) ing_overrun);
  c_in_disabled_hdr :
  cover property (disable iff (!rst_sync_n) !csr_enable && ing_hdr && !ing_grp_open);
  c_in_disable_open :
  cover property (disable iff (!rst_sync_n) ing_discard && ing_in_open);
  c_in_disable_group :
  cover property (disable iff (!rst_sync_n) ing_discard);
  c_in_saturated :
  cover property (disable iff (!rst_sync_n) ing_sat_wr);
  c_in_saturated_m16 :
  cover property (disable iff (!rst_sync_n) ing_sat_wr && ing_grp_m == 5'd16);

  // ===========================================================================
  // Integration counts
  // ===========================================================================
  c_m1 :
  cover property (disable iff (!rst_sync_n) win_take && ing_desc_m == 5'd1);
  c_m8 :
  cover property (disable iff (!rst_sync_n) win_take && ing_desc_m == 5'd8);
  c_m16 :
  cover property (disable iff (!rst_sync_n) win_take && ing_desc_m == 5'd16);

  // ===========================================================================
  // Reports
  // ===========================================================================
  c_sweep_done :
  cover property (disable iff (!rst_sync_n) rpt_sweep_done);
  c_fifo_drop :
  cover property (disable iff (!rst_sync_n) rpt_det_drop);
  c_sum_merge :
  cover property (disable iff (!rst_sync_n) rpt_sum_merge);
  c_hold_sweep :
  cover property (disable iff (!rst_sync_n) rpt_sweep_done && csr_hold);

  // ===========================================================================
  // APB errors
  // ===========================================================================
  // Each cause is taken alone, in the setup cycle, with the error one on.
  c_err_unmapped :
  cover property (disable iff (!rst_sync_n)
      apb_capture && apb_unmapped ##1 psel && penable && pslverr);
  c_err_read_only :
  cover property (disable iff (!rst_sync_n)
      apb_capture && pwrite && apb_wr_ro ##1 psel && penable && pslverr);
  c_err_strobe :
  cover property (disable iff (!rst_sync_n)
      apb_capture && pwrite && !apb_unmapped && !apb_wr_ro && pstrb != 4'hF && apb_wr_legal &&
      !(apb_wr_shadow && commit_busy_nx) ##1 psel && penable && pslverr);
  c_err_range :
  cover property (disable iff (!rst_sync_n)
      apb_capture && pwrite && !apb_wr_legal && pstrb == 4'hF && !commit_busy_nx
      ##1 psel && penable && pslverr);
  c_err_pending :
  cover property (disable iff (!rst_sync_n)
      apb_capture && pwrite && apb_wr_shadow && commit_busy_nx && pstrb == 4'hF && apb_wr_legal
      ##1 psel && penable && pslverr);

  // ===========================================================================
  // COMMIT
  // ===========================================================================
  c_commit_immediate :
  cover property (disable iff (!rst_sync_n) commit_copy_all);
  c_commit_pending :
  cover property (disable iff (!rst_sync_n) commit_req && !commit_busy && !commit_copy_all);
  c_commit_tagged :
  cover property (disable iff (!rst_sync_n) commit_ing_load && !commit_copy_all);
  c_commit_at_take :
  cover property (disable iff (!rst_sync_n) commit_copy_det);
  c_commit_tag_drop :
  cover property (disable iff (!rst_sync_n) ing_tag_drop && commit_busy);

  // ===========================================================================
  // Interrupt sources
  // ===========================================================================
  c_irq_sweep_done :
  cover property (disable iff (!rst_sync_n) irq_evt[PK_IRQ_SWEEP_DONE]);
  c_irq_overflow :
  cover property (disable iff (!rst_sync_n) irq_evt[PK_IRQ_OVERFLOW]);
  c_irq_overrun :
  cover property (disable iff (!rst_sync_n) irq_evt[PK_IRQ_OVERRUN]);
  c_irq_proto :
  cover property (disable iff (!rst_sync_n) irq_evt[PK_IRQ_PROTO]);
  c_irq_length :
  cover property (disable iff (!rst_sync_n) irq_evt[PK_IRQ_LENGTH]);
  c_irq_sum_lost :
  cover property (disable iff (!rst_sync_n) irq_evt[PK_IRQ_SUM_LOST]);
  c_irq_commit_done :
  cover property (disable iff (!rst_sync_n) irq_evt[PK_IRQ_COMMIT_DONE]);
  c_irq_line :
  cover property (disable iff (!rst_sync_n) irq);

  // ===========================================================================
  // Requests meeting in one cycle
  // ===========================================================================
  // A write meets an event in its access cycle, a read in its setup cycle,
  // where the register is sampled.
  logic       apb_access;
  logic       apb_setup_read;
  logic       ctrl_write;
  logic       cnt_read;
  logic [2:0] cnt_index;
  logic       copy_read;

  assign apb_access     = psel && penable && pready;
  assign apb_setup_read = psel && !penable && !pwrite && !apb_unmapped;
  assign ctrl_write     = apb_access && pwrite && paddr == PK_REG_CTRL && !pslverr;
  assign cnt_read       = apb_setup_read && paddr >= PK_REG_CNT_GROUPS && paddr <= PK_REG_CNT_SWEEPS;
  assign cnt_index      = 3'((paddr - PK_REG_CNT_GROUPS) >> 2);
  assign copy_read      = apb_setup_read &&
      ((paddr >= PK_REG_SUM_SEQ && paddr <= PK_REG_SUM_FLAGS) || paddr >= PK_REG_HIST);

  c_same_shadow_copy :
  cover property (disable iff (!rst_sync_n)
      apb_access && pwrite && apb_wr_shadow && (commit_copy_all || commit_copy_det));
  c_same_commit_start :
  cover property (disable iff (!rst_sync_n) commit_req && ing_group_start);
  c_same_commit_take :
  cover property (disable iff (!rst_sync_n) commit_req && win_take);
  c_same_count_read :
  cover property (disable iff (!rst_sync_n) cnt_read && cnt_evt[cnt_index]);
  c_same_copy_read :
  cover property (disable iff (!rst_sync_n) copy_read && rpt_sweep_done);
  c_same_hold_end :
  cover property (disable iff (!rst_sync_n)
      ctrl_write && pwdata[PK_CTRL_HOLD] != csr_hold && rpt_sweep_done);
  c_same_irq_clear :
  cover property (disable iff (!rst_sync_n) |(irq_clear & irq_evt));
  c_same_enable_hdr :
  cover property (disable iff (!rst_sync_n)
      ctrl_write && pwdata[PK_CTRL_ENABLE] != csr_enable && ing_hdr);
  c_same_trig_hdr :
  cover property (disable iff (!rst_sync_n) trig && ing_hdr);
  c_same_sum_first :
  cover property (disable iff (!rst_sync_n) !rpt_out_busy && rpt_sum_ready && !rpt_det_empty);

  // ===========================================================================
  // Clutter map return
  // ===========================================================================
  c_cmap_cfar_valid :
  cover property (disable iff (!rst_sync_n) map_capture && map_valid && csr_cmap_mode == 2'd0);
  c_cmap_max_valid :
  cover property (disable iff (!rst_sync_n) map_capture && map_valid && csr_cmap_mode == 2'd1);
  c_cmap_map_valid :
  cover property (disable iff (!rst_sync_n) map_capture && map_valid && csr_cmap_mode == 2'd2);
  c_cmap_max_map :
  cover property (disable iff (!rst_sync_n) map_dec_load && map_greater_dec && map_used);
  c_cmap_max_cfar :
  cover property (disable iff (!rst_sync_n) map_dec_load && map_greater_dec && !map_used);
  c_cmap_invalid :
  cover property (disable iff (!rst_sync_n) map_capture && !map_valid && csr_cmap_mode != 2'd0);

  // ===========================================================================
  // Reset in mid-traffic and the first cycle after it
  // ===========================================================================
  // The reset input is asserted between edges, so the cycle before the edge
  // that samples it low shows the traffic it cut.
  c_reset_input :
  cover property (rst_n && ing_in_open ##1 !rst_n);
  c_reset_detect :
  cover property (rst_n && rpt_busy ##1 !rst_n);
  c_reset_sink :
  cover property (rst_n && m_axis_tvalid && !m_axis_tready ##1 !rst_n);
  c_reset_first_apb :
  cover property (disable iff (!rst_sync_n) $rose(pready) && psel && penable);
  c_reset_first_beat :
  cover property (disable iff (!rst_sync_n) s_axis_tready && !ready_seen && s_axis_tvalid);

endmodule

bind pk_cfar pk_cfar_cov u_cov (
    .clk            (clk),
    .rst_n          (rst_n),
    .rst_sync_n     (rst_sync_n),
    .s_axis_tvalid  (s_axis_tvalid),
    .s_axis_tready  (s_axis_tready),
    .trig           (trig),
    .psel           (psel),
    .penable        (penable),
    .pwrite         (pwrite),
    .paddr          (paddr),
    .pwdata         (pwdata),
    .pstrb          (pstrb),
    .pready         (pready),
    .pslverr        (pslverr),
    .m_axis_tvalid  (m_axis_tvalid),
    .m_axis_tready  (m_axis_tready),
    .irq            (irq),
    .csr_mode       (csr_mode),
    .csr_dir        (csr_dir),
    .csr_p          (csr_p),
    .csr_hold       (csr_hold),
    .csr_enable     (csr_enable),
    .win_take       (win_take),
    .ing_desc_m     (ing_desc_m),
    .rpt_busy       (rpt_busy),
    .rank_walk_first(rank_walk_first),
    .rank_lead_use  (rank_lead_use),
    .rank_lag_use   (rank_lag_use),
    .rank_n         (rank_n),
    .cen_valid      (cen_valid),
    .cen_depth      (cen_depth),
    .ing_hdr        (u_ing.ing_hdr_s0),
    .ing_orphan     (u_ing.ing_orphan_s0),
    .ing_no_trig    (u_ing.ing_no_trig_s0),
    .ing_short      (u_ing.ing_short_s0),
    .ing_long_cnt   (u_ing.ing_long_cnt_s0),
    .ing_overrun    (u_ing.ing_overrun_s0),
    .ing_grp_open   (u_ing.ing_grp_open_q),
    .ing_in_open    (u_ing.ing_in_open),
    .ing_discard    (u_ing.ing_discard),
    .ing_sat_wr     (u_ing.ing_tok_wr_s4 && u_ing.ing_sat_s4),
    .ing_grp_m      (u_ing.ing_grp_m_q),
    .ing_group_start(ing_group_start),
    .ing_tag_drop   (ing_tag_drop),
    .exc_slot       (u_exc.exc_first_q[5]),
    .exc_excised    (u_exc.excised),
    .exc_lead_use   (u_exc.exc_lead_use_q),
    .exc_lag_use    (u_exc.exc_lag_use_q),
    .rpt_sweep_done (rpt_sweep_done),
    .rpt_det_drop   (u_rpt.det_drop),
    .rpt_sum_merge  (u_rpt.sum_merge),
    .rpt_sum_ready  (u_rpt.sum_ready),
    .rpt_det_empty  (u_rpt.det_empty),
    .rpt_out_busy   (u_rpt.out_busy_q),
    .apb_capture    (u_csr.u_apb.apb_capture),
    .apb_unmapped   (u_csr.u_apb.apb_unmapped),
    .apb_wr_ro      (u_csr.u_apb.apb_wr_ro),
    .apb_wr_shadow  (u_csr.u_apb.apb_wr_shadow),
    .apb_wr_legal   (u_csr.u_apb.wr_legal),
    .commit_busy    (u_csr.commit_busy),
    .commit_busy_nx (u_csr.commit_busy_nx),
    .commit_req     (u_csr.u_cfg.commit_req),
    .commit_copy_all(u_csr.u_cfg.commit_copy_all),
    .commit_copy_det(u_csr.u_cfg.commit_copy_det),
    .commit_ing_load(u_csr.u_cfg.commit_ing_load),
    .irq_clear      (u_csr.u_status.irq_clear),
    .cnt_evt        (u_csr.u_status.cnt_evt),
    .irq_evt        (u_csr.u_status.irq_evt),
    .csr_cmap_mode  (csr_cmap_mode),
    .map_capture    (u_thr.map_capture),
    .map_valid      (map_valid),
    .map_greater_dec(u_thr.map_greater_dec),
    .map_dec_load   (u_thr.dec_load),
    .map_used       (u_thr.dec_map_used)
);
