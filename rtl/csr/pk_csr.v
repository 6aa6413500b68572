// =============================================================================
// pk_csr.v : APB4 registers, configuration sets and counters
// =============================================================================

module pk_csr #(
    parameter WIN_MAX   = 48,
    parameter BUF_DEPTH = 4096,
    parameter L_MIN     = 64
) (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    irq,
    csr_enable,
    csr_ing_m,
    csr_ing_tag,
    csr_len,
    csr_hold,
    csr_mode,
    csr_dir,
    csr_n,
    csr_p,
    csr_kos,
    csr_g,
    csr_cmap_mode,
    csr_off_ca_full,
    csr_off_go_full,
    csr_off_so_full,
    csr_off_os_full,
    csr_exc_c0_full,
    csr_exc_gamma_full,
    csr_off_ca_edge,
    csr_off_go_edge,
    csr_off_so_edge,
    csr_off_os_edge,
    csr_exc_c0_edge,
    csr_exc_gamma_edge,
    csr_cen_full,
    csr_thr_full,
    csr_cen_edge,
    csr_thr_edge,
    csr_hist_bin,
    ing_group_start,
    ing_tag_drop,
    ing_banks_free,
    ing_bank_state,
    ing_desc_tag,
    ing_evt_group,
    ing_evt_overrun,
    ing_evt_proto,
    ing_evt_length,
    win_take,
    win_idle,
    rpt_sweep_done,
    rpt_evt_drop,
    rpt_evt_sum_lost,
    rpt_hist_data,
    rpt_sum_seq,
    rpt_sum_time,
    rpt_sum_azim,
    rpt_sum_cells,
    rpt_sum_dets,
    rpt_sum_drops,
    rpt_sum_flags,
    rpt_held
);

  // The shared definitions hold every unit's figures, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pk_defs.vh"
  `include "pk_regs.vh"
  `include "pk_cmap_link.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam K_MAX = WIN_MAX / 2;
  localparam CEN_F_W = (WIN_MAX - 1) * PK_TAB_W;
  localparam THR_F_W = WIN_MAX * PK_TAB_W;
  localparam CEN_E_W = (K_MAX - 1) * PK_TAB_W;
  localparam THR_E_W = K_MAX * PK_TAB_W;
  localparam DW = PK_APB_DW;
  localparam CNT_W = 32;
  localparam SCALARS = 12;
  localparam SCALAR_W = PK_LVL_W;
  localparam COMMIT_W = 2;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [PK_APB_AW-1:0] paddr;
  input wire [DW-1:0] pwdata;
  input wire [3:0] pstrb;
  // Protection attributes are not used by this block.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [2:0] pprot;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [DW-1:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire irq;
  output wire csr_enable;
  output wire [PK_M_W-1:0] csr_ing_m;
  output wire csr_ing_tag;
  output wire [PK_LEN_W-1:0] csr_len;
  output wire csr_hold;
  output wire [PK_MODE_W-1:0] csr_mode;
  output wire csr_dir;
  output wire [PK_N_W-1:0] csr_n;
  output wire [PK_N_W-1:0] csr_p;
  output wire [PK_N_W-1:0] csr_kos;
  output wire [PK_G_W-1:0] csr_g;
  output wire [PK_CMAP_MODE_W-1:0] csr_cmap_mode;
  output wire [SCALAR_W-1:0] csr_off_ca_full;
  output wire [SCALAR_W-1:0] csr_off_go_full;
  output wire [SCALAR_W-1:0] csr_off_so_full;
  output wire [SCALAR_W-1:0] csr_off_os_full;
  output wire [SCALAR_W-1:0] csr_exc_c0_full;
  output wire [SCALAR_W-1:0] csr_exc_gamma_full;
  output wire [SCALAR_W-1:0] csr_off_ca_edge;
  output wire [SCALAR_W-1:0] csr_off_go_edge;
  output wire [SCALAR_W-1:0] csr_off_so_edge;
  output wire [SCALAR_W-1:0] csr_off_os_edge;
  output wire [SCALAR_W-1:0] csr_exc_c0_edge;
  output wire [SCALAR_W-1:0] csr_exc_gamma_edge;
  output wire [CEN_F_W-1:0] csr_cen_full;
  output wire [THR_F_W-1:0] csr_thr_full;
  output wire [CEN_E_W-1:0] csr_cen_edge;
  output wire [THR_E_W-1:0] csr_thr_edge;
  output wire [PK_DEPTH_W-1:0] csr_hist_bin;
  input wire ing_group_start;
  input wire ing_tag_drop;
  input wire ing_banks_free;
  input wire [3:0] ing_bank_state;
  input wire ing_desc_tag;
  input wire ing_evt_group;
  input wire ing_evt_overrun;
  input wire ing_evt_proto;
  input wire ing_evt_length;
  input wire win_take;
  input wire win_idle;
  input wire rpt_sweep_done;
  input wire rpt_evt_drop;
  input wire rpt_evt_sum_lost;
  input wire [DW-1:0] rpt_hist_data;
  input wire [PK_SEQ_W-1:0] rpt_sum_seq;
  input wire [PK_TIME_W-1:0] rpt_sum_time;
  input wire [PK_AZ_W-1:0] rpt_sum_azim;
  input wire [PK_LEN_W-1:0] rpt_sum_cells;
  input wire [PK_LEN_W-1:0] rpt_sum_dets;
  input wire [15:0] rpt_sum_drops;
  input wire [PK_FLAGS_W-1:0] rpt_sum_flags;
  input wire rpt_held;

  // ---------------------------------------------------------------------------
  // Connections between the register blocks
  // ---------------------------------------------------------------------------
  wire wr_ctrl;
  wire wr_det_cfg;
  wire wr_integ;
  wire wr_len_reg;
  wire wr_irq_status;
  wire wr_irq_enable;
  wire wr_scalar;
  wire [3:0] apb_scalar;
  wire tab_wr_en;
  wire [1:0] tab_wr_sel;
  wire [PK_N_W-1:0] tab_index;
  wire [COMMIT_W-1:0] commit_state;
  wire commit_busy;
  wire commit_busy_nx;
  wire commit_copy;
  wire [PK_MODE_W-1:0] sh_mode;
  wire sh_dir;
  wire [PK_G_W-1:0] sh_g;
  wire [PK_N_W-1:0] sh_n;
  wire [PK_N_W-1:0] sh_p;
  wire [PK_N_W-1:0] sh_kos;
  wire [PK_M_W-1:0] sh_m;
  wire [PK_CMAP_MODE_W-1:0] sh_cmap_mode;
  wire [SCALARS*SCALAR_W-1:0] sh_scalars;
  wire [PK_IRQ_W-1:0] irq_status;
  wire [PK_IRQ_W-1:0] irq_enable;
  wire [CNT_W-1:0] cnt_groups;
  wire [CNT_W-1:0] cnt_overrun;
  wire [CNT_W-1:0] cnt_proto;
  wire [CNT_W-1:0] cnt_length;
  wire [CNT_W-1:0] cnt_rpt_drop;
  wire [CNT_W-1:0] cnt_sum_lost;
  wire [CNT_W-1:0] cnt_sweeps;
  wire [PK_TAB_W-1:0] tab_rd_cen_full;
  wire [PK_TAB_W-1:0] tab_rd_thr_full;
  wire [PK_TAB_W-1:0] tab_rd_cen_edge;
  wire [PK_TAB_W-1:0] tab_rd_thr_edge;

  // ---------------------------------------------------------------------------
  // APB decode and read data
  // ---------------------------------------------------------------------------
  pk_csr_apb #(
      .WIN_MAX  (WIN_MAX),
      .BUF_DEPTH(BUF_DEPTH),
      .L_MIN    (L_MIN)
  ) u_apb (
      .clk            (clk),
      .rst_n          (rst_n),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .paddr          (paddr),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .wr_ctrl        (wr_ctrl),
      .wr_det_cfg     (wr_det_cfg),
      .wr_integ       (wr_integ),
      .wr_len_reg     (wr_len_reg),
      .wr_irq_status  (wr_irq_status),
      .wr_irq_enable  (wr_irq_enable),
      .wr_scalar      (wr_scalar),
      .apb_scalar     (apb_scalar),
      .tab_wr_en      (tab_wr_en),
      .tab_wr_sel     (tab_wr_sel),
      .tab_index      (tab_index),
      .csr_hist_bin   (csr_hist_bin),
      .commit_state   (commit_state),
      .commit_busy    (commit_busy),
      .commit_busy_nx (commit_busy_nx),
      .csr_enable     (csr_enable),
      .csr_hold       (csr_hold),
      .csr_len        (csr_len),
      .sh_mode        (sh_mode),
      .sh_dir         (sh_dir),
      .sh_g           (sh_g),
      .sh_n           (sh_n),
      .sh_p           (sh_p),
      .sh_kos         (sh_kos),
      .sh_m           (sh_m),
      .sh_cmap_mode   (sh_cmap_mode),
      .csr_mode       (csr_mode),
      .csr_dir        (csr_dir),
      .csr_g          (csr_g),
      .csr_n          (csr_n),
      .csr_p          (csr_p),
      .csr_kos        (csr_kos),
      .csr_cmap_mode  (csr_cmap_mode),
      .csr_ing_m      (csr_ing_m),
      .sh_scalars     (sh_scalars),
      .irq_status     (irq_status),
      .irq_enable     (irq_enable),
      .cnt_groups     (cnt_groups),
      .cnt_overrun    (cnt_overrun),
      .cnt_proto      (cnt_proto),
      .cnt_length     (cnt_length),
      .cnt_rpt_drop   (cnt_rpt_drop),
      .cnt_sum_lost   (cnt_sum_lost),
      .cnt_sweeps     (cnt_sweeps),
      .tab_rd_cen_full(tab_rd_cen_full),
      .tab_rd_thr_full(tab_rd_thr_full),
      .tab_rd_cen_edge(tab_rd_cen_edge),
      .tab_rd_thr_edge(tab_rd_thr_edge),
      .ing_bank_state (ing_bank_state),
      .win_idle       (win_idle),
      .rpt_held       (rpt_held),
      .rpt_hist_data  (rpt_hist_data),
      .rpt_sum_seq    (rpt_sum_seq),
      .rpt_sum_time   (rpt_sum_time),
      .rpt_sum_azim   (rpt_sum_azim),
      .rpt_sum_cells  (rpt_sum_cells),
      .rpt_sum_dets   (rpt_sum_dets),
      .rpt_sum_drops  (rpt_sum_drops),
      .rpt_sum_flags  (rpt_sum_flags)
  );

  // ---------------------------------------------------------------------------
  // Configuration sets and commit
  // ---------------------------------------------------------------------------
  pk_csr_cfg #(
      .WIN_MAX  (WIN_MAX),
      .BUF_DEPTH(BUF_DEPTH)
  ) u_cfg (
      .clk               (clk),
      .rst_n             (rst_n),
      .pwdata            (pwdata),
      .wr_ctrl           (wr_ctrl),
      .wr_det_cfg        (wr_det_cfg),
      .wr_integ          (wr_integ),
      .wr_len_reg        (wr_len_reg),
      .wr_scalar         (wr_scalar),
      .apb_scalar        (apb_scalar),
      .ing_group_start   (ing_group_start),
      .ing_tag_drop      (ing_tag_drop),
      .ing_banks_free    (ing_banks_free),
      .ing_desc_tag      (ing_desc_tag),
      .win_take          (win_take),
      .win_idle          (win_idle),
      .commit_state      (commit_state),
      .commit_busy       (commit_busy),
      .commit_busy_nx    (commit_busy_nx),
      .commit_copy       (commit_copy),
      .csr_enable        (csr_enable),
      .csr_hold          (csr_hold),
      .csr_len           (csr_len),
      .sh_mode           (sh_mode),
      .sh_dir            (sh_dir),
      .sh_g              (sh_g),
      .sh_n              (sh_n),
      .sh_p              (sh_p),
      .sh_kos            (sh_kos),
      .sh_m              (sh_m),
      .sh_cmap_mode      (sh_cmap_mode),
      .sh_scalars        (sh_scalars),
      .csr_mode          (csr_mode),
      .csr_dir           (csr_dir),
      .csr_n             (csr_n),
      .csr_p             (csr_p),
      .csr_kos           (csr_kos),
      .csr_g             (csr_g),
      .csr_cmap_mode     (csr_cmap_mode),
      .csr_ing_m         (csr_ing_m),
      .csr_ing_tag       (csr_ing_tag),
      .csr_off_ca_full   (csr_off_ca_full),
      .csr_off_go_full   (csr_off_go_full),
      .csr_off_so_full   (csr_off_so_full),
      .csr_off_os_full   (csr_off_os_full),
      .csr_exc_c0_full   (csr_exc_c0_full),
      .csr_exc_gamma_full(csr_exc_gamma_full),
      .csr_off_ca_edge   (csr_off_ca_edge),
      .csr_off_go_edge   (csr_off_go_edge),
      .csr_off_so_edge   (csr_off_so_edge),
      .csr_off_os_edge   (csr_off_os_edge),
      .csr_exc_c0_edge   (csr_exc_c0_edge),
      .csr_exc_gamma_edge(csr_exc_gamma_edge)
  );

  // ---------------------------------------------------------------------------
  // Tables
  // ---------------------------------------------------------------------------
  pk_csr_tables #(
      .WIN_MAX(WIN_MAX)
  ) u_tables (
      .clk            (clk),
      .rst_n          (rst_n),
      .tab_wr_en      (tab_wr_en),
      .tab_wr_sel     (tab_wr_sel),
      .tab_index      (tab_index),
      .tab_wr_data    (pwdata[PK_TAB_W-1:0]),
      .tab_copy       (commit_copy),
      .tab_rd_cen_full(tab_rd_cen_full),
      .tab_rd_thr_full(tab_rd_thr_full),
      .tab_rd_cen_edge(tab_rd_cen_edge),
      .tab_rd_thr_edge(tab_rd_thr_edge),
      .csr_cen_full   (csr_cen_full),
      .csr_thr_full   (csr_thr_full),
      .csr_cen_edge   (csr_cen_edge),
      .csr_thr_edge   (csr_thr_edge)
  );

  // ---------------------------------------------------------------------------
  // Counters and interrupt
  // ---------------------------------------------------------------------------
  pk_csr_status u_status (
      .clk             (clk),
      .rst_n           (rst_n),
      .pwdata          (pwdata),
      .wr_irq_status   (wr_irq_status),
      .wr_irq_enable   (wr_irq_enable),
      .commit_copy     (commit_copy),
      .ing_evt_group   (ing_evt_group),
      .ing_evt_overrun (ing_evt_overrun),
      .ing_evt_proto   (ing_evt_proto),
      .ing_evt_length  (ing_evt_length),
      .rpt_sweep_done  (rpt_sweep_done),
      .rpt_evt_drop    (rpt_evt_drop),
      .rpt_evt_sum_lost(rpt_evt_sum_lost),
      .cnt_groups      (cnt_groups),
      .cnt_overrun     (cnt_overrun),
      .cnt_proto       (cnt_proto),
      .cnt_length      (cnt_length),
      .cnt_rpt_drop    (cnt_rpt_drop),
      .cnt_sum_lost    (cnt_sum_lost),
      .cnt_sweeps      (cnt_sweeps),
      .irq_status      (irq_status),
      .irq_enable      (irq_enable),
      .irq             (irq)
  );

endmodule
