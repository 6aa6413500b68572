// =============================================================================
// pk_csr_apb.v : APB4 decode, access phase and read data
// =============================================================================

module pk_csr_apb #(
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
    prdata,
    pready,
    pslverr,
    wr_ctrl,
    wr_det_cfg,
    wr_integ,
    wr_len_reg,
    wr_irq_status,
    wr_irq_enable,
    wr_scalar,
    apb_scalar,
    tab_wr_en,
    tab_wr_sel,
    tab_index,
    csr_hist_bin,
    commit_state,
    commit_busy,
    commit_busy_nx,
    csr_enable,
    csr_hold,
    csr_len,
    sh_mode,
    sh_dir,
    sh_g,
    sh_n,
    sh_p,
    sh_kos,
    sh_m,
    sh_cmap_mode,
    csr_mode,
    csr_dir,
    csr_g,
    csr_n,
    csr_p,
    csr_kos,
    csr_cmap_mode,
    csr_ing_m,
    sh_scalars,
    irq_status,
    irq_enable,
    cnt_groups,
    cnt_overrun,
    cnt_proto,
    cnt_length,
    cnt_rpt_drop,
    cnt_sum_lost,
    cnt_sweeps,
    tab_rd_cen_full,
    tab_rd_thr_full,
    tab_rd_cen_edge,
    tab_rd_thr_edge,
    ing_bank_state,
    win_idle,
    rpt_held,
    rpt_hist_data,
    rpt_sum_seq,
    rpt_sum_time,
    rpt_sum_azim,
    rpt_sum_cells,
    rpt_sum_dets,
    rpt_sum_drops,
    rpt_sum_flags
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
  localparam DW = PK_APB_DW;
  localparam CNT_W = 32;
  localparam SCALARS = 12;
  localparam SCALAR_W = PK_LVL_W;
  localparam WORD_W = 6;
  localparam PAGE_W = PK_APB_AW - WORD_W - 2;
  localparam [PK_M_W-1:0] M_MAX = 5'd16;
  localparam [PK_N_W-1:0] N_MIN = 6'd8;
  localparam [PK_N_W-1:0] N_MAX = WIN_MAX[PK_N_W-1:0];
  localparam [PK_N_W-1:0] N_EDGE_MAX = K_MAX[PK_N_W-1:0];
  localparam [PK_LEN_W-1:0] LEN_MIN = L_MIN[PK_LEN_W-1:0];
  localparam [PK_LEN_W-1:0] LEN_MAX = BUF_DEPTH[PK_LEN_W-1:0];

  // Commit states, as pk_csr_cfg
  localparam COMMIT_W = 2;
  localparam [COMMIT_W-1:0] COMMIT_PENDING = 2'd1;
  localparam [COMMIT_W-1:0] COMMIT_TAGGED = 2'd2;

  // Register kinds
  localparam KIND_W = 3;
  localparam [KIND_W-1:0] KIND_NONE = 3'd0;
  localparam [KIND_W-1:0] KIND_RO = 3'd1;
  localparam [KIND_W-1:0] KIND_RW = 3'd2;
  localparam [KIND_W-1:0] KIND_SH = 3'd3;
  localparam [KIND_W-1:0] KIND_LIVE = 3'd4;
  localparam [KIND_W-1:0] KIND_W1C = 3'd5;

  // Address pages, 64 words each
  localparam [PAGE_W-1:0] PAGE_MISC = PK_REG_ID[PK_APB_AW-1:WORD_W+2];
  localparam [PAGE_W-1:0] PAGE_CEN_FULL = PK_REG_CEN_FULL[PK_APB_AW-1:WORD_W+2];
  localparam [PAGE_W-1:0] PAGE_THR_FULL = PK_REG_THR_FULL[PK_APB_AW-1:WORD_W+2];
  localparam [PAGE_W-1:0] PAGE_EDGE = PK_REG_CEN_EDGE[PK_APB_AW-1:WORD_W+2];
  localparam [PAGE_W-1:0] PAGE_HIST = PK_REG_HIST[PK_APB_AW-1:WORD_W+2];

  // Table select codes, as pk_csr_tables
  localparam [1:0] TAB_CEN_FULL = 2'd0;
  localparam [1:0] TAB_THR_FULL = 2'd1;
  localparam [1:0] TAB_CEN_EDGE = 2'd2;
  localparam [1:0] TAB_THR_EDGE = 2'd3;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [PK_APB_AW-1:0] paddr;
  // Only the fields that the range checks read are taken from a write.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [DW-1:0] pwdata;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [3:0] pstrb;
  output reg [DW-1:0] prdata;
  output reg pready;
  output reg pslverr;
  output wire wr_ctrl;
  output wire wr_det_cfg;
  output wire wr_integ;
  output wire wr_len_reg;
  output wire wr_irq_status;
  output wire wr_irq_enable;
  output wire wr_scalar;
  output wire [3:0] apb_scalar;
  output wire tab_wr_en;
  output reg [1:0] tab_wr_sel;
  output wire [PK_N_W-1:0] tab_index;
  output wire [PK_DEPTH_W-1:0] csr_hist_bin;
  input wire [COMMIT_W-1:0] commit_state;
  input wire commit_busy;
  input wire commit_busy_nx;
  input wire csr_enable;
  input wire csr_hold;
  input wire [PK_LEN_W-1:0] csr_len;
  input wire [PK_MODE_W-1:0] sh_mode;
  input wire sh_dir;
  input wire [PK_G_W-1:0] sh_g;
  input wire [PK_N_W-1:0] sh_n;
  input wire [PK_N_W-1:0] sh_p;
  input wire [PK_N_W-1:0] sh_kos;
  input wire [PK_M_W-1:0] sh_m;
  input wire [PK_CMAP_MODE_W-1:0] sh_cmap_mode;
  input wire [PK_MODE_W-1:0] csr_mode;
  input wire csr_dir;
  input wire [PK_G_W-1:0] csr_g;
  input wire [PK_N_W-1:0] csr_n;
  input wire [PK_N_W-1:0] csr_p;
  input wire [PK_N_W-1:0] csr_kos;
  input wire [PK_CMAP_MODE_W-1:0] csr_cmap_mode;
  input wire [PK_M_W-1:0] csr_ing_m;
  input wire [SCALARS*SCALAR_W-1:0] sh_scalars;
  input wire [PK_IRQ_W-1:0] irq_status;
  input wire [PK_IRQ_W-1:0] irq_enable;
  input wire [CNT_W-1:0] cnt_groups;
  input wire [CNT_W-1:0] cnt_overrun;
  input wire [CNT_W-1:0] cnt_proto;
  input wire [CNT_W-1:0] cnt_length;
  input wire [CNT_W-1:0] cnt_rpt_drop;
  input wire [CNT_W-1:0] cnt_sum_lost;
  input wire [CNT_W-1:0] cnt_sweeps;
  input wire [PK_TAB_W-1:0] tab_rd_cen_full;
  input wire [PK_TAB_W-1:0] tab_rd_thr_full;
  input wire [PK_TAB_W-1:0] tab_rd_cen_edge;
  input wire [PK_TAB_W-1:0] tab_rd_thr_edge;
  input wire [3:0] ing_bank_state;
  input wire win_idle;
  input wire rpt_held;
  input wire [DW-1:0] rpt_hist_data;
  input wire [PK_SEQ_W-1:0] rpt_sum_seq;
  input wire [PK_TIME_W-1:0] rpt_sum_time;
  input wire [PK_AZ_W-1:0] rpt_sum_azim;
  input wire [PK_LEN_W-1:0] rpt_sum_cells;
  input wire [PK_LEN_W-1:0] rpt_sum_dets;
  input wire [15:0] rpt_sum_drops;
  input wire [PK_FLAGS_W-1:0] rpt_sum_flags;

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  wire [PAGE_W-1:0] apb_page = paddr[PK_APB_AW-1:WORD_W+2];
  wire [WORD_W-1:0] apb_word = paddr[WORD_W+1:2];
  wire apb_aligned = (paddr[1:0] == 2'b00);
  wire apb_edge_thr = apb_word[WORD_W-1];
  wire [WORD_W-1:0] apb_edge_index = {1'b0, apb_word[WORD_W-2:0]};

  // Words 1 .. WIN_MAX-1, 1 .. WIN_MAX, 1 .. K_MAX-1, 1 .. K_MAX and 0 .. WIN_MAX
  wire tab_cen_full_hit = (apb_word != 0) && (apb_word < N_MAX);
  wire tab_thr_full_hit = (apb_word != 0) && (apb_word <= N_MAX);
  wire tab_cen_edge_hit = (apb_edge_index != 0) && (apb_edge_index < N_EDGE_MAX);
  wire tab_thr_edge_hit = (apb_edge_index != 0) && (apb_edge_index <= N_EDGE_MAX);
  wire hist_hit = (apb_word <= N_MAX);

  reg [KIND_W-1:0] misc_kind;

  always @(*) begin
    case ({
      apb_word, 2'b00
    })
      PK_REG_ID[7:0]: misc_kind = KIND_RO;
      PK_REG_CTRL[7:0]: misc_kind = KIND_RW;
      PK_REG_STATUS[7:0]: misc_kind = KIND_RO;
      PK_REG_DET_CFG[7:0]: misc_kind = KIND_SH;
      PK_REG_INTEG[7:0]: misc_kind = KIND_SH;
      PK_REG_SWEEP_LEN[7:0]: misc_kind = KIND_LIVE;
      PK_REG_ACT_CFG[7:0]: misc_kind = KIND_RO;
      PK_REG_ACT_INTEG[7:0]: misc_kind = KIND_RO;
      PK_REG_OFF_CA_FULL[7:0]: misc_kind = KIND_SH;
      PK_REG_OFF_GO_FULL[7:0]: misc_kind = KIND_SH;
      PK_REG_OFF_SO_FULL[7:0]: misc_kind = KIND_SH;
      PK_REG_OFF_OS_FULL[7:0]: misc_kind = KIND_SH;
      PK_REG_EXC_C0_FULL[7:0]: misc_kind = KIND_SH;
      PK_REG_EXC_GAM_FULL[7:0]: misc_kind = KIND_SH;
      PK_REG_OFF_CA_EDGE[7:0]: misc_kind = KIND_SH;
      PK_REG_OFF_GO_EDGE[7:0]: misc_kind = KIND_SH;
      PK_REG_OFF_SO_EDGE[7:0]: misc_kind = KIND_SH;
      PK_REG_OFF_OS_EDGE[7:0]: misc_kind = KIND_SH;
      PK_REG_EXC_C0_EDGE[7:0]: misc_kind = KIND_SH;
      PK_REG_EXC_GAM_EDGE[7:0]: misc_kind = KIND_SH;
      PK_REG_IRQ_STATUS[7:0]: misc_kind = KIND_W1C;
      PK_REG_IRQ_ENABLE[7:0]: misc_kind = KIND_RW;
      PK_REG_CNT_GROUPS[7:0]: misc_kind = KIND_RO;
      PK_REG_CNT_OVERRUN[7:0]: misc_kind = KIND_RO;
      PK_REG_CNT_PROTO[7:0]: misc_kind = KIND_RO;
      PK_REG_CNT_LENGTH[7:0]: misc_kind = KIND_RO;
      PK_REG_CNT_RPT_DROP[7:0]: misc_kind = KIND_RO;
      PK_REG_CNT_SUM_LOST[7:0]: misc_kind = KIND_RO;
      PK_REG_CNT_SWEEPS[7:0]: misc_kind = KIND_RO;
      PK_REG_SUM_SEQ[7:0]: misc_kind = KIND_RO;
      PK_REG_SUM_TIME_LO[7:0]: misc_kind = KIND_RO;
      PK_REG_SUM_TIME_HI[7:0]: misc_kind = KIND_RO;
      PK_REG_SUM_AZIM[7:0]: misc_kind = KIND_RO;
      PK_REG_SUM_CELLS[7:0]: misc_kind = KIND_RO;
      PK_REG_SUM_DETS[7:0]: misc_kind = KIND_RO;
      PK_REG_SUM_DROPS[7:0]: misc_kind = KIND_RO;
      PK_REG_SUM_FLAGS[7:0]: misc_kind = KIND_RO;
      default: misc_kind = KIND_NONE;
    endcase
  end

  reg [KIND_W-1:0] apb_kind;

  always @(*) begin
    if (!apb_aligned) begin
      apb_kind = KIND_NONE;
    end else begin
      case (apb_page)
        PAGE_MISC: apb_kind = misc_kind;
        PAGE_CEN_FULL: apb_kind = tab_cen_full_hit ? KIND_SH : KIND_NONE;
        PAGE_THR_FULL: apb_kind = tab_thr_full_hit ? KIND_SH : KIND_NONE;
        PAGE_EDGE: begin
          if (apb_edge_thr) begin
            apb_kind = tab_thr_edge_hit ? KIND_SH : KIND_NONE;
          end else begin
            apb_kind = tab_cen_edge_hit ? KIND_SH : KIND_NONE;
          end
        end
        PAGE_HIST: apb_kind = hist_hit ? KIND_RO : KIND_NONE;
        default: apb_kind = KIND_NONE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Range checks
  // ---------------------------------------------------------------------------
  wire [PK_MODE_W-1:0] wr_mode = pwdata[PK_CFG_MODE_LSB+:PK_MODE_W];
  wire [PK_G_W-1:0] wr_g = pwdata[PK_CFG_G_LSB+:PK_G_W];
  wire [PK_N_W-1:0] wr_n = pwdata[PK_CFG_N_LSB+:PK_N_W];
  wire [PK_N_W-1:0] wr_p = pwdata[PK_CFG_P_LSB+:PK_N_W];
  wire [PK_N_W-1:0] wr_kos = pwdata[PK_CFG_KOS_LSB+:PK_N_W];
  wire [PK_CMAP_MODE_W-1:0] wr_cmap = pwdata[PK_CFG_CMAP_LSB+:PK_CMAP_MODE_W];
  wire [PK_N_W-1:0] wr_half = {1'b0, wr_n[PK_N_W-1:1]};
  wire [PK_M_W-1:0] wr_m = pwdata[PK_M_W-1:0];
  wire [PK_LEN_W-1:0] wr_len = pwdata[PK_LEN_W-1:0];

  wire cfg_legal = (wr_mode <= PK_MODE_EXC) && (wr_g <= PK_G_MAX) && !wr_n[0] &&
      (wr_n >= N_MIN) && (wr_n <= N_MAX) && (wr_p >= wr_half) && (wr_p <= wr_n - 6'd4) &&
      (wr_kos >= wr_half) && (wr_kos <= wr_n) && (wr_cmap <= PK_CMAP_MODE_MAP);
  wire integ_legal = (wr_m != 0) && (wr_m <= M_MAX);
  wire len_legal = (wr_len >= LEN_MIN) && (wr_len <= LEN_MAX);

  reg wr_legal;

  always @(*) begin
    case ({
      apb_page, apb_word, 2'b00
    })
      PK_REG_DET_CFG: wr_legal = cfg_legal;
      PK_REG_INTEG: wr_legal = integ_legal;
      PK_REG_SWEEP_LEN: wr_legal = len_legal;
      default: wr_legal = 1'b1;
    endcase
  end

  // ---------------------------------------------------------------------------
  // APB access
  // ---------------------------------------------------------------------------
  // Read data and the error are registered one cycle ahead of the access
  // phase, on every cycle with psel high that does not complete an access.
  // That includes an access held by pready low through the end of reset.
  wire apb_done = psel && penable && pready;
  wire apb_capture = psel && !apb_done;
  wire apb_unmapped = (apb_kind == KIND_NONE);
  wire apb_wr_ro = (apb_kind == KIND_RO);
  wire apb_wr_shadow = (apb_kind == KIND_SH);
  wire apb_err = apb_unmapped || (pwrite && (apb_wr_ro || (pstrb != 4'hF) || !wr_legal ||
      (apb_wr_shadow && commit_busy_nx)));
  wire apb_wr = apb_done && pwrite && !pslverr;
  wire [DW-1:0] apb_rd_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready  <= 1'b0;
      pslverr <= 1'b0;
      prdata  <= {DW{1'b0}};
    end else begin
      pready  <= 1'b1;
      pslverr <= apb_capture && apb_err;
      if (apb_capture && !pwrite) begin
        prdata <= apb_rd_data;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write strobes
  // ---------------------------------------------------------------------------
  wire wr_misc = apb_wr && (apb_page == PAGE_MISC);
  assign wr_ctrl       = wr_misc && (apb_word == PK_REG_CTRL[7:2]);
  assign wr_det_cfg    = wr_misc && (apb_word == PK_REG_DET_CFG[7:2]);
  assign wr_integ      = wr_misc && (apb_word == PK_REG_INTEG[7:2]);
  assign wr_len_reg    = wr_misc && (apb_word == PK_REG_SWEEP_LEN[7:2]);
  assign wr_irq_status = wr_misc && (apb_word == PK_REG_IRQ_STATUS[7:2]);
  assign wr_irq_enable = wr_misc && (apb_word == PK_REG_IRQ_ENABLE[7:2]);
  assign wr_scalar     = wr_misc && (apb_kind == KIND_SH) && (apb_word >= PK_REG_OFF_CA_FULL[7:2]);

  // Slot s holds the full row's constant s and slot s + 6 the edge row's
  wire apb_edge_row = apb_word[4];
  assign apb_scalar = apb_edge_row ? 4'd6 + {1'b0, apb_word[2:0]} : {1'b0, apb_word[2:0]};

  always @(*) begin
    case (apb_page)
      PAGE_CEN_FULL: tab_wr_sel = TAB_CEN_FULL;
      PAGE_THR_FULL: tab_wr_sel = TAB_THR_FULL;
      default: tab_wr_sel = apb_edge_thr ? TAB_THR_EDGE : TAB_CEN_EDGE;
    endcase
  end

  assign tab_wr_en = apb_wr && (apb_page != PAGE_MISC) && (apb_kind == KIND_SH);
  assign tab_index = (apb_page == PAGE_EDGE) ? apb_edge_index : apb_word;

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  // The scalar slot is picked by comparing against each of the 12 slots,
  // because the 4-bit slot number could index past the end of the set.
  reg [SCALAR_W-1:0] rd_scalar;
  integer slot;

  always @(*) begin
    rd_scalar = {SCALAR_W{1'b0}};
    for (slot = 0; slot < SCALARS; slot = slot + 1) begin
      if (apb_scalar == slot[3:0]) begin
        rd_scalar = sh_scalars[slot*SCALAR_W+:SCALAR_W];
      end
    end
  end

  reg [DW-1:0] rd_misc;

  always @(*) begin
    rd_misc = {DW{1'b0}};
    case ({
      apb_word, 2'b00
    })
      PK_REG_ID[7:0]: rd_misc = PK_ID_VALUE;
      PK_REG_CTRL[7:0]: begin
        rd_misc[PK_CTRL_ENABLE] = csr_enable;
        rd_misc[PK_CTRL_COMMIT] = commit_busy;
        rd_misc[PK_CTRL_HOLD]   = csr_hold;
      end
      PK_REG_STATUS[7:0]: begin
        rd_misc[PK_STATUS_BANK0_LSB+:2] = ing_bank_state[1:0];
        rd_misc[PK_STATUS_BANK1_LSB+:2] = ing_bank_state[3:2];
        rd_misc[PK_STATUS_DET_BUSY]     = !win_idle;
        rd_misc[PK_STATUS_PENDING]      = (commit_state == COMMIT_PENDING);
        rd_misc[PK_STATUS_TAGGED]       = (commit_state == COMMIT_TAGGED);
        rd_misc[PK_STATUS_HELD]         = rpt_held;
      end
      PK_REG_DET_CFG[7:0]: begin
        rd_misc[PK_CFG_MODE_LSB+:PK_MODE_W]      = sh_mode;
        rd_misc[PK_CFG_DIR_BIT]                  = sh_dir;
        rd_misc[PK_CFG_G_LSB+:PK_G_W]            = sh_g;
        rd_misc[PK_CFG_N_LSB+:PK_N_W]            = sh_n;
        rd_misc[PK_CFG_P_LSB+:PK_N_W]            = sh_p;
        rd_misc[PK_CFG_KOS_LSB+:PK_N_W]          = sh_kos;
        rd_misc[PK_CFG_CMAP_LSB+:PK_CMAP_MODE_W] = sh_cmap_mode;
      end
      PK_REG_INTEG[7:0]: rd_misc[PK_M_W-1:0] = sh_m;
      PK_REG_SWEEP_LEN[7:0]: rd_misc[PK_LEN_W-1:0] = csr_len;
      PK_REG_ACT_CFG[7:0]: begin
        rd_misc[PK_CFG_MODE_LSB+:PK_MODE_W]      = csr_mode;
        rd_misc[PK_CFG_DIR_BIT]                  = csr_dir;
        rd_misc[PK_CFG_G_LSB+:PK_G_W]            = csr_g;
        rd_misc[PK_CFG_N_LSB+:PK_N_W]            = csr_n;
        rd_misc[PK_CFG_P_LSB+:PK_N_W]            = csr_p;
        rd_misc[PK_CFG_KOS_LSB+:PK_N_W]          = csr_kos;
        rd_misc[PK_CFG_CMAP_LSB+:PK_CMAP_MODE_W] = csr_cmap_mode;
      end
      PK_REG_ACT_INTEG[7:0]: rd_misc[PK_M_W-1:0] = csr_ing_m;
      PK_REG_OFF_CA_FULL[7:0],
      PK_REG_OFF_GO_FULL[7:0],
      PK_REG_OFF_SO_FULL[7:0],
      PK_REG_OFF_OS_FULL[7:0],
      PK_REG_EXC_C0_FULL[7:0],
      PK_REG_EXC_GAM_FULL[7:0],
      PK_REG_OFF_CA_EDGE[7:0],
      PK_REG_OFF_GO_EDGE[7:0],
      PK_REG_OFF_SO_EDGE[7:0],
      PK_REG_OFF_OS_EDGE[7:0],
      PK_REG_EXC_C0_EDGE[7:0],
      PK_REG_EXC_GAM_EDGE[7:0]:
      rd_misc[SCALAR_W-1:0] = rd_scalar;
      PK_REG_IRQ_STATUS[7:0]: rd_misc[PK_IRQ_W-1:0] = irq_status;
      PK_REG_IRQ_ENABLE[7:0]: rd_misc[PK_IRQ_W-1:0] = irq_enable;
      PK_REG_CNT_GROUPS[7:0]: rd_misc = cnt_groups;
      PK_REG_CNT_OVERRUN[7:0]: rd_misc = cnt_overrun;
      PK_REG_CNT_PROTO[7:0]: rd_misc = cnt_proto;
      PK_REG_CNT_LENGTH[7:0]: rd_misc = cnt_length;
      PK_REG_CNT_RPT_DROP[7:0]: rd_misc = cnt_rpt_drop;
      PK_REG_CNT_SUM_LOST[7:0]: rd_misc = cnt_sum_lost;
      PK_REG_CNT_SWEEPS[7:0]: rd_misc = cnt_sweeps;
      PK_REG_SUM_SEQ[7:0]: rd_misc[PK_SEQ_W-1:0] = rpt_sum_seq;
      PK_REG_SUM_TIME_LO[7:0]: rd_misc = rpt_sum_time[DW-1:0];
      PK_REG_SUM_TIME_HI[7:0]: rd_misc = rpt_sum_time[PK_TIME_W-1:DW];
      PK_REG_SUM_AZIM[7:0]: rd_misc[PK_AZ_W-1:0] = rpt_sum_azim;
      PK_REG_SUM_CELLS[7:0]: rd_misc[PK_LEN_W-1:0] = rpt_sum_cells;
      PK_REG_SUM_DETS[7:0]: rd_misc[PK_LEN_W-1:0] = rpt_sum_dets;
      PK_REG_SUM_DROPS[7:0]: rd_misc[15:0] = rpt_sum_drops;
      PK_REG_SUM_FLAGS[7:0]: rd_misc[PK_FLAGS_W-1:0] = rpt_sum_flags;
      default: rd_misc = {DW{1'b0}};
    endcase
  end

  reg [DW-1:0] rd_page;

  always @(*) begin
    rd_page = {DW{1'b0}};
    case (apb_page)
      PAGE_MISC: rd_page = rd_misc;
      PAGE_CEN_FULL: rd_page[PK_TAB_W-1:0] = tab_rd_cen_full;
      PAGE_THR_FULL: rd_page[PK_TAB_W-1:0] = tab_rd_thr_full;
      PAGE_EDGE: rd_page[PK_TAB_W-1:0] = apb_edge_thr ? tab_rd_thr_edge : tab_rd_cen_edge;
      PAGE_HIST: rd_page = rpt_hist_data;
      default: rd_page = {DW{1'b0}};
    endcase
  end

  // Unmapped and misaligned addresses read as zero
  assign apb_rd_data  = apb_unmapped ? {DW{1'b0}} : rd_page;
  assign csr_hist_bin = apb_word;

endmodule
