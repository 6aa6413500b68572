// =============================================================================
// pk_plx_cov.sv : test plan cover points for pk_plx
// =============================================================================

module pk_plx_cov #(
    parameter int PLOT_MAX = 256
) (
    input logic clk,
    input logic rst_sync_n,

    // ports
    input logic        s_axis_tvalid,
    input logic        s_axis_tready,
    input logic [63:0] s_axis_tdata,
    input logic        s_axis_tlast,
    input logic        m_axis_tvalid,
    input logic        m_axis_tready,
    input logic [63:0] m_axis_tdata,
    input logic        m_axis_tlast,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic        irq,

    // input errors
    input logic err_type,
    input logic err_short,
    input logic err_long,
    input logic rec_done,
    input logic err_order,
    input logic err_level,
    input logic err_ended,
    input logic in_rec_ok,

    // sweeps, flush and enable
    input logic sum_go,
    input logic end_prev_go,
    input logic stall_go,
    input logic go_flush,
    input logic go_start,
    input logic hd_valid,
    input logic stall_full,
    input logic asc_pass_done,
    input logic in_sweep,
    input logic in_enabled,
    input logic csr_enable,
    input logic csr_flush_req,
    input logic asc_flush_done,

    // runs
    input logic run_det_take,
    input logic run_c_valley,
    input logic run_c_extent,
    input logic run_c_cross,

    // association
    input logic pass_advance,
    input logic pass_ageout,
    input logic pass_plot,
    input logic pass_join,
    input logic pass_over,
    input logic pass_first_close,
    input logic end_age_close,
    input logic end_extend,
    input logic end_split,
    input logic merge_free,
    input logic asc_plot_full,
    input logic asc_dropped,

    // unit handshakes
    input logic in_valid,
    input logic run_in_ready,
    input logic run_valid,
    input logic asc_run_ready,

    // report path
    input logic fin_reported,
    input logic fin_rejected,
    input logic asc_cq_push,
    input logic fin_cq_full,
    input logic fin_id_free
);

  `include "pk_plx_defs.vh"

  default clocking cov_cb @(posedge clk);
  endclocking

  // ---------------------------------------------------------------------------
  // Record beats
  // ---------------------------------------------------------------------------
  localparam int TYPE_LSB = 60;
  localparam int FLAG_LSB = 52;

  logic       in_first;
  logic       out_first;
  logic       in_beat;
  logic       out_beat;
  logic [3:0] in_type;
  logic [3:0] out_type;

  assign in_beat  = s_axis_tvalid && s_axis_tready;
  assign out_beat = m_axis_tvalid && m_axis_tready;
  assign in_type  = s_axis_tdata[TYPE_LSB+:4];
  assign out_type = m_axis_tdata[TYPE_LSB+:4];

  logic apb_read;
  logic apb_write;

  assign apb_read  = psel && penable && !pwrite;
  assign apb_write = psel && penable && pwrite;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      in_first  <= 1'b1;
      out_first <= 1'b1;
    end else begin
      if (in_beat) in_first <= s_axis_tlast;
      if (out_beat) out_first <= m_axis_tlast;
    end
  end

  // ===========================================================================
  // Record types
  // ===========================================================================
  c_plx_in_detection :
  cover property (disable iff (!rst_sync_n) in_beat && in_first && in_type == 4'(PLX_TYPE_DET));
  c_plx_in_summary :
  cover property (disable iff (!rst_sync_n) in_beat && in_first && in_type == 4'(PLX_TYPE_SUM));
  c_plx_out_plot :
  cover property (disable iff (!rst_sync_n) out_beat && out_first && out_type == 4'(PLX_TYPE_PLOT));
  c_plx_rec_ok :
  cover property (disable iff (!rst_sync_n) in_rec_ok);

  // ===========================================================================
  // Input errors
  // ===========================================================================
  c_plx_err_type :
  cover property (disable iff (!rst_sync_n) err_type);
  c_plx_err_short :
  cover property (disable iff (!rst_sync_n) err_short);
  c_plx_err_long :
  cover property (disable iff (!rst_sync_n) err_long);
  c_plx_err_order :
  cover property (disable iff (!rst_sync_n) rec_done && err_order && !err_ended);
  c_plx_err_level :
  cover property (disable iff (!rst_sync_n) rec_done && err_level);
  c_plx_err_ended :
  cover property (disable iff (!rst_sync_n) rec_done && err_ended);

  // ===========================================================================
  // Sweep ends, flush and enable
  // ===========================================================================
  c_plx_end_summary :
  cover property (disable iff (!rst_sync_n) sum_go);
  c_plx_end_sequence :
  cover property (disable iff (!rst_sync_n) end_prev_go);
  c_plx_end_stall :
  cover property (disable iff (!rst_sync_n) stall_go);
  c_plx_flush_boundary :
  cover property (disable iff (!rst_sync_n) $rose(csr_flush_req) && !in_sweep);
  c_plx_flush_midsweep :
  cover property (disable iff (!rst_sync_n) $rose(csr_flush_req) && in_sweep);
  c_plx_flush_run :
  cover property (disable iff (!rst_sync_n) go_flush);
  c_plx_flush_done :
  cover property (disable iff (!rst_sync_n) asc_flush_done);
  c_plx_enable_cleared_midsweep :
  cover property (disable iff (!rst_sync_n) $fell(csr_enable) && in_sweep && in_enabled);
  c_plx_enable_set :
  cover property (disable iff (!rst_sync_n) $rose(in_enabled));

  // ===========================================================================
  // Requests in one cycle
  // ===========================================================================
  logic cfg_write;
  logic ctrl_write;
  logic flush_write;
  logic flush_due;

  assign cfg_write   = apb_write && paddr >= PLX_REG_GAP_R && paddr <= PLX_REG_MIN_SWEEPS;
  assign ctrl_write  = apb_write && paddr == PLX_REG_CTRL;
  assign flush_write = ctrl_write && pwdata[PLX_CTRL_FLUSH];
  assign flush_due   = csr_flush_req || (!csr_enable && in_enabled);

  c_plx_start_cfg_write :
  cover property (disable iff (!rst_sync_n) go_start && cfg_write);
  c_plx_start_enable_write :
  cover property (disable iff (!rst_sync_n) go_start && ctrl_write && pwdata[PLX_CTRL_ENABLE] != csr_enable);
  c_plx_start_flush_write :
  cover property (disable iff (!rst_sync_n) go_start && flush_write);
  c_plx_flush_pass_end :
  cover property (disable iff (!rst_sync_n) asc_pass_done && flush_write && hd_valid);
  c_plx_flush_end_write :
  cover property (disable iff (!rst_sync_n) asc_flush_done && flush_write);
  c_plx_stall_beat :
  cover property (disable iff (!rst_sync_n) stall_full && in_beat && in_sweep && flush_due);
  c_plx_flush_before_start :
  cover property (disable iff (!rst_sync_n) go_flush && hd_valid);
  c_plx_flush_disabled :
  cover property (disable iff (!rst_sync_n) go_flush && csr_flush_req && !csr_enable && !in_enabled);
  c_plx_enable_reset_midsweep :
  cover property (disable iff (!rst_sync_n) $rose(csr_enable) && in_sweep && in_enabled);
  c_plx_irq_clear_event :
  cover property (disable iff (!rst_sync_n)
      asc_flush_done && apb_write && paddr == PLX_REG_IRQ_STATUS && pwdata[PLX_IRQ_FLUSH_DONE]);
  // An input counter increments two cycles after the tlast beat of its record
  logic read_setup;
  logic in_last;
  logic in_last_d1;
  logic in_last_d2;

  assign read_setup = psel && !penable && !pwrite;
  assign in_last    = in_beat && s_axis_tlast;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      in_last_d1 <= 1'b0;
      in_last_d2 <= 1'b0;
    end else begin
      in_last_d1 <= in_last;
      in_last_d2 <= in_last_d1;
    end
  end

  c_plx_count_read_increment :
  cover property (disable iff (!rst_sync_n)
      read_setup && (in_last_d2 && (paddr == PLX_REG_CNT_RECORDS || paddr == PLX_REG_CNT_SWEEPS ||
                                    paddr == PLX_REG_CNT_INPUT_ERR) ||
                     out_beat && m_axis_tlast && paddr == PLX_REG_CNT_REPORTED));
  // A close that finds the queue full is dropped without a push, so both count.
  c_plx_close_at_free :
  cover property (disable iff (!rst_sync_n) (asc_cq_push || asc_dropped) && fin_cq_full && fin_id_free);

  // ===========================================================================
  // Range cuts
  // ===========================================================================
  c_plx_cut_valley :
  cover property (disable iff (!rst_sync_n) run_det_take && run_c_valley);
  c_plx_cut_extent :
  cover property (disable iff (!rst_sync_n) run_det_take && run_c_extent);
  c_plx_cut_live :
  cover property (disable iff (!rst_sync_n) run_det_take && run_c_cross);

  // ===========================================================================
  // Association and closes
  // ===========================================================================
  c_plx_merge :
  cover property (disable iff (!rst_sync_n) merge_free);
  c_plx_split_az :
  cover property (disable iff (!rst_sync_n) end_extend && end_split);
  c_plx_close_extent :
  cover property (disable iff (!rst_sync_n) pass_advance && pass_plot && pass_join && pass_over);
  c_plx_close_extent_first :
  cover property (disable iff (!rst_sync_n) pass_advance && pass_first_close);
  c_plx_close_ageout :
  cover property (disable iff (!rst_sync_n) pass_advance && pass_ageout);
  c_plx_close_age_alone :
  cover property (disable iff (!rst_sync_n) end_age_close);
  c_plx_capacity_drop :
  cover property (disable iff (!rst_sync_n) asc_plot_full);
  c_plx_queue_drop :
  cover property (disable iff (!rst_sync_n) asc_dropped);

  // ===========================================================================
  // Report path
  // ===========================================================================
  c_plx_reported :
  cover property (disable iff (!rst_sync_n) fin_reported);
  c_plx_rejected :
  cover property (disable iff (!rst_sync_n) fin_rejected);
  c_plx_sink_stall :
  cover property (disable iff (!rst_sync_n) m_axis_tvalid && !m_axis_tready && !out_first);
  c_plx_flag_merged :
  cover property (disable iff (!rst_sync_n) out_beat && out_first && m_axis_tdata[FLAG_LSB+PLX_PF_MERGED]);
  c_plx_flag_split :
  cover property (disable iff (!rst_sync_n) out_beat && out_first && m_axis_tdata[FLAG_LSB+PLX_PF_SPLIT]);
  c_plx_flag_truncated :
  cover property (disable iff (!rst_sync_n)
      out_beat && out_first && m_axis_tdata[FLAG_LSB+PLX_PF_TRUNCATED]);
  c_plx_flag_incomplete :
  cover property (disable iff (!rst_sync_n)
      out_beat && out_first && m_axis_tdata[FLAG_LSB+PLX_PF_INCOMPLETE]);
  c_plx_flag_flushed :
  cover property (disable iff (!rst_sync_n) out_beat && out_first && m_axis_tdata[FLAG_LSB+PLX_PF_FLUSHED]);

  // ===========================================================================
  // Parameters and interrupt
  // ===========================================================================

  c_plx_param_read :
  cover property (disable iff (!rst_sync_n) apb_read && paddr == PLX_REG_PARAM);
  c_plx_irq_enable_write :
  cover property (disable iff (!rst_sync_n) apb_write && paddr == PLX_REG_IRQ_ENABLE);
  c_plx_irq_set :
  cover property (disable iff (!rst_sync_n) $rose(irq));
  c_plx_irq_clear :
  cover property (disable iff (!rst_sync_n) $fell(irq));

  // ===========================================================================
  // Unit handshakes held
  // ===========================================================================
  c_plx_in_wait :
  cover property (disable iff (!rst_sync_n) in_valid && !run_in_ready);
  c_plx_run_wait :
  cover property (disable iff (!rst_sync_n) run_valid && !asc_run_ready);

endmodule

bind pk_plx pk_plx_cov #(
    .PLOT_MAX(PLOT_MAX)
) u_plx_cov (
    .clk             (clk),
    .rst_sync_n      (rst_sync_n),
    .s_axis_tvalid   (s_axis_tvalid),
    .s_axis_tready   (s_axis_tready),
    .s_axis_tdata    (s_axis_tdata),
    .s_axis_tlast    (s_axis_tlast),
    .m_axis_tvalid   (m_axis_tvalid),
    .m_axis_tready   (m_axis_tready),
    .m_axis_tdata    (m_axis_tdata),
    .m_axis_tlast    (m_axis_tlast),
    .psel            (psel),
    .penable         (penable),
    .pwrite          (pwrite),
    .paddr           (paddr),
    .pwdata          (pwdata),
    .irq             (irq),
    .err_type        (u_in.u_parse.err_type),
    .err_short       (u_in.u_parse.err_short),
    .err_long        (u_in.u_parse.err_long),
    .rec_done        (u_in.u_parse.rec_done),
    .err_order       (u_in.u_parse.err_order),
    .err_level       (u_in.u_parse.err_level),
    .err_ended       (u_in.u_parse.err_ended),
    .in_rec_ok       (in_rec_ok),
    .sum_go          (u_in.u_seq.sum_go),
    .end_prev_go     (u_in.u_seq.end_prev_go),
    .stall_go        (u_in.u_seq.stall_go),
    .go_flush        (u_in.u_seq.go_flush),
    .go_start        (u_in.u_seq.go_start),
    .hd_valid        (u_in.u_seq.hd_valid),
    .stall_full      (u_in.stall_full),
    .asc_pass_done   (asc_pass_done),
    .in_sweep        (in_sweep),
    .in_enabled      (in_enabled),
    .csr_enable      (csr_enable),
    .csr_flush_req   (csr_flush_req),
    .asc_flush_done  (asc_flush_done),
    .run_det_take    (u_run.det_take),
    .run_c_valley    (u_run.c_valley),
    .run_c_extent    (u_run.c_extent),
    .run_c_cross     (u_run.c_cross),
    .pass_advance    (u_asc.u_pass.asc_adv_s1),
    .pass_ageout     (u_asc.u_pass.ageout),
    .pass_plot       (u_asc.u_pass.is_plot),
    .pass_join       (u_asc.u_pass.p_join),
    .pass_over       (u_asc.u_pass.over),
    .pass_first_close(u_asc.u_pass.first_close),
    .end_age_close   (u_asc.u_end.age_close),
    .end_extend      (u_asc.u_end.fin_ext),
    .end_split       (u_asc.u_end.f_split_s6),
    .merge_free      (u_asc.merge_free),
    .asc_plot_full   (asc_plot_full),
    .asc_dropped     (asc_dropped),
    .in_valid        (in_valid),
    .run_in_ready    (run_in_ready),
    .run_valid       (run_valid),
    .asc_run_ready   (asc_run_ready),
    .fin_reported    (fin_reported),
    .fin_rejected    (fin_rejected),
    .asc_cq_push     (asc_cq_push),
    .fin_cq_full     (fin_cq_full),
    .fin_id_free     (fin_id_free)
);
