// =============================================================================
// pk_plx.v : Papakura plot extractor top level
// =============================================================================

module pk_plx #(
    parameter PLOT_MAX = 256
) (
    input wire clk,
    input wire rst_n,

    // detection records
    input  wire        s_axis_tvalid,
    output wire        s_axis_tready,
    input  wire [63:0] s_axis_tdata,
    input  wire        s_axis_tlast,

    // APB4
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [11:0] paddr,
    input  wire [31:0] pwdata,
    input  wire [ 3:0] pstrb,
    input  wire [ 2:0] pprot,
    output wire [31:0] prdata,
    output wire        pready,
    output wire        pslverr,

    // plot records
    output wire        m_axis_tvalid,
    input  wire        m_axis_tready,
    output wire [63:0] m_axis_tdata,
    output wire        m_axis_tlast,

    output wire irq
);

  `include "pk_plx_defs.vh"

  localparam KIND_W = 2;
  localparam CUT_W = 2;

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  wire rst_sync_n;

  pk_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n    (rst_n),
      .rst_n_out(rst_sync_n)
  );

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  wire                         csr_enable;
  wire                         csr_flush_req;
  wire [      PLX_GAP_R_W-1:0] csr_gap_r;
  wire [     PLX_GAP_AZ_W-1:0] csr_gap_az;
  wire [ PLX_SPLIT_DROP_W-1:0] csr_split_drop;
  wire [      PLX_EXT_R_W-1:0] csr_ext_r;
  wire [     PLX_EXT_AZ_W-1:0] csr_ext_az;
  wire [  PLX_MIN_CELLS_W-1:0] csr_min_cells;
  wire [ PLX_MIN_SWEEPS_W-1:0] csr_min_sweeps;

  // ---------------------------------------------------------------------------
  // Input items and sweep fields
  // ---------------------------------------------------------------------------
  wire                         in_valid;
  wire                         run_in_ready;
  wire [           KIND_W-1:0] in_kind;
  wire [        PLX_RNG_W-1:0] in_range;
  wire [        PLX_LVL_W-1:0] in_level;
  wire [        PLX_LVL_W-1:0] in_weight;
  wire                         in_incomplete;
  wire [        PLX_SEQ_W-1:0] in_sw_seq;
  wire [         PLX_AZ_W-1:0] in_sw_az;
  wire [       PLX_TIME_W-1:0] in_sw_time;
  wire [        PLX_SEQ_W-1:0] in_sw_elapsed;
  wire [      PLX_GAP_R_W-1:0] in_cfg_gap_r;
  wire [     PLX_GAP_AZ_W-1:0] in_cfg_gap_az;
  wire [ PLX_SPLIT_DROP_W-1:0] in_cfg_split_drop;
  wire [      PLX_EXT_R_W-1:0] in_cfg_ext_r;
  wire [     PLX_EXT_AZ_W-1:0] in_cfg_ext_az;
  wire [  PLX_MIN_CELLS_W-1:0] in_cfg_min_cells;
  wire [ PLX_MIN_SWEEPS_W-1:0] in_cfg_min_sweeps;
  wire                         in_enabled;
  wire                         in_sweep;
  wire                         in_discard;
  wire                         in_flush;
  wire                         in_rec_ok;
  wire                         in_rec_err;
  wire                         in_sweep_end;

  // ---------------------------------------------------------------------------
  // Runs and the boundary queue
  // ---------------------------------------------------------------------------
  wire                         run_valid;
  wire                         asc_run_ready;
  wire [           KIND_W-1:0] run_kind;
  wire [        PLX_RNG_W-1:0] run_lo;
  wire [        PLX_RNG_W-1:0] run_hi;
  wire [    PLX_RUN_CNT_W-1:0] run_cells;
  wire [     PLX_RUN_SW_W-1:0] run_sw;
  wire [    PLX_RUN_SWR_W-1:0] run_swr;
  wire [        PLX_LVL_W-1:0] run_peak;
  wire [        PLX_RNG_W-1:0] run_peak_range;
  wire [            CUT_W-1:0] run_cut_lo;
  wire [            CUT_W-1:0] run_cut_hi;
  wire                         run_new_cut;
  wire                         run_incomplete;
  wire                         asc_bq_valid;
  wire [        PLX_RNG_W-1:0] asc_bq_pos;
  wire                         asc_bq_kind;
  wire                         run_bq_pop;
  // boundary head loaded, read only by the bound checkers
  /* verilator lint_off UNUSEDSIGNAL */
  wire                         asc_bq_loaded;
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Association to report path
  // ---------------------------------------------------------------------------
  wire                         asc_flush_done;
  wire                         asc_pass_done;
  wire                         asc_cq_push;
  wire                         fin_cq_full;
  wire [         PLX_ID_W-1:0] asc_cq_id;
  wire [       PLX_LOST_W-1:0] asc_cq_lost;
  wire [  PLX_MIN_CELLS_W-1:0] asc_cq_min_cells;
  wire [ PLX_MIN_SWEEPS_W-1:0] asc_cq_min_sweeps;
  wire [     PLX_PFLAGS_W-1:0] asc_cq_flags;
  wire                         fin_st_rd;
  wire [         PLX_ID_W-1:0] fin_st_id;
  wire                         asc_st_gnt;
  wire                         asc_st_rvalid;
  wire [         PLX_ST_W-1:0] asc_st_rdata;
  wire                         fin_id_free;
  wire [         PLX_ID_W-1:0] fin_id;
  wire                         asc_id_ready;
  wire [       PLX_OPEN_W-1:0] asc_open;
  wire                         asc_plot_full;
  wire                         asc_dropped;
  wire                         fin_reported;
  wire                         fin_rejected;
  wire [PLX_STATUS_OPEN_W-1:0] csr_open = {{(PLX_STATUS_OPEN_W - PLX_OPEN_W) {1'b0}}, asc_open};

  // ---------------------------------------------------------------------------
  // Units
  // ---------------------------------------------------------------------------
  pk_plx_in #(
      .PLOT_MAX(PLOT_MAX)
  ) u_in (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .s_axis_tvalid    (s_axis_tvalid),
      .s_axis_tready    (s_axis_tready),
      .s_axis_tdata     (s_axis_tdata),
      .s_axis_tlast     (s_axis_tlast),
      .csr_enable       (csr_enable),
      .csr_flush_req    (csr_flush_req),
      .csr_gap_r        (csr_gap_r),
      .csr_gap_az       (csr_gap_az),
      .csr_split_drop   (csr_split_drop),
      .csr_ext_r        (csr_ext_r),
      .csr_ext_az       (csr_ext_az),
      .csr_min_cells    (csr_min_cells),
      .csr_min_sweeps   (csr_min_sweeps),
      .in_valid         (in_valid),
      .run_in_ready     (run_in_ready),
      .in_kind          (in_kind),
      .in_range         (in_range),
      .in_level         (in_level),
      .in_weight        (in_weight),
      .in_incomplete    (in_incomplete),
      .in_sw_seq        (in_sw_seq),
      .in_sw_az         (in_sw_az),
      .in_sw_time       (in_sw_time),
      .in_sw_elapsed    (in_sw_elapsed),
      .in_cfg_gap_r     (in_cfg_gap_r),
      .in_cfg_gap_az    (in_cfg_gap_az),
      .in_cfg_split_drop(in_cfg_split_drop),
      .in_cfg_ext_r     (in_cfg_ext_r),
      .in_cfg_ext_az    (in_cfg_ext_az),
      .in_cfg_min_cells (in_cfg_min_cells),
      .in_cfg_min_sweeps(in_cfg_min_sweeps),
      .in_enabled       (in_enabled),
      .in_sweep         (in_sweep),
      .in_discard       (in_discard),
      .in_flush         (in_flush),
      .asc_flush_done   (asc_flush_done),
      .asc_pass_done    (asc_pass_done),
      .in_rec_ok        (in_rec_ok),
      .in_rec_err       (in_rec_err),
      .in_sweep_end     (in_sweep_end)
  );

  pk_plx_run #(
      .PLOT_MAX(PLOT_MAX)
  ) u_run (
      .clk              (clk),
      .rst_n            (rst_sync_n),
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

  pk_plx_asc #(
      .PLOT_MAX(PLOT_MAX)
  ) u_asc (
      .clk              (clk),
      .rst_n            (rst_sync_n),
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
      .asc_run_ready    (asc_run_ready),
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
      .asc_flush_done   (asc_flush_done),
      .asc_pass_done    (asc_pass_done),
      .asc_bq_valid     (asc_bq_valid),
      .asc_bq_pos       (asc_bq_pos),
      .asc_bq_kind      (asc_bq_kind),
      .asc_bq_loaded    (asc_bq_loaded),
      .run_bq_pop       (run_bq_pop),
      .asc_cq_push      (asc_cq_push),
      .fin_cq_full      (fin_cq_full),
      .asc_cq_id        (asc_cq_id),
      .asc_cq_lost      (asc_cq_lost),
      .asc_cq_min_cells (asc_cq_min_cells),
      .asc_cq_min_sweeps(asc_cq_min_sweeps),
      .asc_cq_flags     (asc_cq_flags),
      .fin_st_rd        (fin_st_rd),
      .fin_st_id        (fin_st_id),
      .asc_st_gnt       (asc_st_gnt),
      .asc_st_rvalid    (asc_st_rvalid),
      .asc_st_rdata     (asc_st_rdata),
      .fin_id_free      (fin_id_free),
      .fin_id           (fin_id),
      .asc_id_ready     (asc_id_ready),
      .asc_open         (asc_open),
      .asc_plot_full    (asc_plot_full),
      .asc_dropped      (asc_dropped)
  );

  pk_plx_fin #(
      .PLOT_MAX(PLOT_MAX)
  ) u_fin (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .asc_cq_push      (asc_cq_push),
      .asc_cq_id        (asc_cq_id),
      .asc_cq_lost      (asc_cq_lost),
      .asc_cq_min_cells (asc_cq_min_cells),
      .asc_cq_min_sweeps(asc_cq_min_sweeps),
      .asc_cq_flags     (asc_cq_flags),
      .fin_cq_full      (fin_cq_full),
      .fin_st_rd        (fin_st_rd),
      .fin_st_id        (fin_st_id),
      .asc_st_gnt       (asc_st_gnt),
      .asc_st_rvalid    (asc_st_rvalid),
      .asc_st_rdata     (asc_st_rdata),
      .fin_id_free      (fin_id_free),
      .fin_id           (fin_id),
      .asc_id_ready     (asc_id_ready),
      .m_axis_tvalid    (m_axis_tvalid),
      .m_axis_tready    (m_axis_tready),
      .m_axis_tdata     (m_axis_tdata),
      .m_axis_tlast     (m_axis_tlast),
      .fin_reported     (fin_reported),
      .fin_rejected     (fin_rejected)
  );

  pk_plx_csr #(
      .PLOT_MAX(PLOT_MAX)
  ) u_csr (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (pprot),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .csr_enable    (csr_enable),
      .csr_flush_req (csr_flush_req),
      .csr_gap_r     (csr_gap_r),
      .csr_gap_az    (csr_gap_az),
      .csr_split_drop(csr_split_drop),
      .csr_ext_r     (csr_ext_r),
      .csr_ext_az    (csr_ext_az),
      .csr_min_cells (csr_min_cells),
      .csr_min_sweeps(csr_min_sweeps),
      .in_enabled    (in_enabled),
      .in_sweep      (in_sweep),
      .in_discard    (in_discard),
      .in_flush      (in_flush),
      .asc_open      (csr_open),
      .in_rec_ok     (in_rec_ok),
      .in_rec_err    (in_rec_err),
      .in_sweep_end  (in_sweep_end),
      .asc_plot_full (asc_plot_full),
      .asc_dropped   (asc_dropped),
      .asc_flush_done(asc_flush_done),
      .fin_reported  (fin_reported),
      .fin_rejected  (fin_rejected),
      .irq           (irq)
  );

endmodule
