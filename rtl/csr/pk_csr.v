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
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Sizes and reset configuration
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
  localparam WORD_W = 6;
  localparam PAGE_W = PK_APB_AW - WORD_W - 2;
  localparam [PK_M_W-1:0] M_MAX = 5'd16;
  localparam [PK_N_W-1:0] N_MIN = 6'd8;

  localparam [PK_MODE_W-1:0] RST_MODE = PK_MODE_CA;
  localparam [PK_N_W-1:0] N_MAX = WIN_MAX[PK_N_W-1:0];
  localparam [PK_N_W-1:0] N_EDGE_MAX = K_MAX[PK_N_W-1:0];
  localparam [PK_N_W-1:0] RST_N = N_MAX;
  localparam [PK_N_W-1:0] RST_P = N_MAX >> 1;
  localparam [PK_N_W-1:0] RST_KOS = (N_MAX >> 1) + (N_MAX >> 2);
  localparam [PK_G_W-1:0] RST_G = 2;
  localparam [PK_M_W-1:0] RST_M = 1;
  localparam [PK_LEN_W-1:0] LEN_MIN = L_MIN[PK_LEN_W-1:0];
  localparam [PK_LEN_W-1:0] LEN_MAX = BUF_DEPTH[PK_LEN_W-1:0];
  localparam [PK_LEN_W-1:0] RST_LEN = LEN_MAX;

  // Commit states
  localparam COMMIT_W = 2;
  localparam [COMMIT_W-1:0] COMMIT_IDLE = 2'd0;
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

  // Counter slots
  localparam CNTS = 7;
  localparam CNT_GROUPS = 0;
  localparam CNT_OVERRUN = 1;
  localparam CNT_PROTO = 2;
  localparam CNT_LENGTH = 3;
  localparam CNT_RPT_DROP = 4;
  localparam CNT_SUM_LOST = 5;
  localparam CNT_SWEEPS = 6;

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
  output reg [DW-1:0] prdata;
  output reg pready;
  output reg pslverr;
  output reg irq;
  output reg csr_enable;
  output wire [PK_M_W-1:0] csr_ing_m;
  output wire csr_ing_tag;
  output reg [PK_LEN_W-1:0] csr_len;
  output reg csr_hold;
  output reg [PK_MODE_W-1:0] csr_mode;
  output reg csr_dir;
  output reg [PK_N_W-1:0] csr_n;
  output reg [PK_N_W-1:0] csr_p;
  output reg [PK_N_W-1:0] csr_kos;
  output reg [PK_G_W-1:0] csr_g;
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
  wire wr_dir = pwdata[PK_CFG_DIR_BIT];
  wire [PK_G_W-1:0] wr_g = pwdata[PK_CFG_G_LSB+:PK_G_W];
  wire [PK_N_W-1:0] wr_n = pwdata[PK_CFG_N_LSB+:PK_N_W];
  wire [PK_N_W-1:0] wr_p = pwdata[PK_CFG_P_LSB+:PK_N_W];
  wire [PK_N_W-1:0] wr_kos = pwdata[PK_CFG_KOS_LSB+:PK_N_W];
  wire [PK_N_W-1:0] wr_half = {1'b0, wr_n[PK_N_W-1:1]};
  wire [PK_M_W-1:0] wr_m = pwdata[PK_M_W-1:0];
  wire [PK_LEN_W-1:0] wr_len = pwdata[PK_LEN_W-1:0];

  wire cfg_legal = (wr_mode <= PK_MODE_EXC) && (wr_g <= PK_G_MAX) && !wr_n[0] &&
      (wr_n >= N_MIN) && (wr_n <= N_MAX) && (wr_p >= wr_half) && (wr_p <= wr_n - 6'd4) &&
      (wr_kos >= wr_half) && (wr_kos <= wr_n);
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
  // Commit state machine
  // ---------------------------------------------------------------------------
  reg [COMMIT_W-1:0] commit_state;
  reg [COMMIT_W-1:0] commit_state_nx;
  reg commit_copy_all;
  reg commit_copy_det;
  wire commit_req;

  always @(*) begin
    commit_state_nx = commit_state;
    commit_copy_all = 1'b0;
    commit_copy_det = 1'b0;
    case (commit_state)
      COMMIT_IDLE: begin
        if (commit_req) begin
          if (win_idle && ing_banks_free && !ing_group_start) begin
            commit_copy_all = 1'b1;
          end else begin
            commit_state_nx = COMMIT_PENDING;
          end
        end
      end
      COMMIT_PENDING: begin
        if (ing_group_start) begin
          commit_state_nx = COMMIT_TAGGED;
        end else if (win_idle && ing_banks_free) begin
          // Input stopped with the commit waiting, so no group can take the
          // tag. Copy now rather than hold the shadow set locked.
          commit_copy_all = 1'b1;
          commit_state_nx = COMMIT_IDLE;
        end
      end
      COMMIT_TAGGED: begin
        if (win_take && ing_desc_tag) begin
          commit_copy_det = 1'b1;
          commit_state_nx = COMMIT_IDLE;
        end else if (ing_tag_drop) begin
          commit_state_nx = COMMIT_PENDING;
        end
      end
      default: commit_state_nx = COMMIT_IDLE;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_state <= COMMIT_IDLE;
    end else begin
      commit_state <= commit_state_nx;
    end
  end

  wire commit_busy = (commit_state != COMMIT_IDLE);
  wire commit_busy_nx = (commit_state_nx != COMMIT_IDLE);
  wire commit_copy = commit_copy_all || commit_copy_det;
  wire commit_ing_load = commit_copy_all || ((commit_state == COMMIT_PENDING) && ing_group_start);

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

  wire wr_misc = apb_wr && (apb_page == PAGE_MISC);
  wire wr_ctrl = wr_misc && (apb_word == PK_REG_CTRL[7:2]);
  wire wr_det_cfg = wr_misc && (apb_word == PK_REG_DET_CFG[7:2]);
  wire wr_integ = wr_misc && (apb_word == PK_REG_INTEG[7:2]);
  wire wr_len_reg = wr_misc && (apb_word == PK_REG_SWEEP_LEN[7:2]);
  wire wr_irq_status = wr_misc && (apb_word == PK_REG_IRQ_STATUS[7:2]);
  wire wr_irq_enable = wr_misc && (apb_word == PK_REG_IRQ_ENABLE[7:2]);
  wire wr_scalar = wr_misc && (apb_kind == KIND_SH) && (apb_word >= PK_REG_OFF_CA_FULL[7:2]);

  assign commit_req = wr_ctrl && pwdata[PK_CTRL_COMMIT];

  // ---------------------------------------------------------------------------
  // Control, ingest settings and shadow configuration
  // ---------------------------------------------------------------------------
  reg [PK_MODE_W-1:0] sh_mode;
  reg sh_dir;
  reg [PK_G_W-1:0] sh_g;
  reg [PK_N_W-1:0] sh_n;
  reg [PK_N_W-1:0] sh_p;
  reg [PK_N_W-1:0] sh_kos;
  reg [PK_M_W-1:0] sh_m;
  reg [PK_M_W-1:0] ing_m;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_enable <= 1'b0;
      csr_hold   <= 1'b0;
      csr_len    <= RST_LEN;
    end else begin
      if (wr_ctrl) begin
        csr_enable <= pwdata[PK_CTRL_ENABLE];
        csr_hold   <= pwdata[PK_CTRL_HOLD];
      end
      if (wr_len_reg) begin
        csr_len <= wr_len;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sh_mode <= RST_MODE;
      sh_dir  <= PK_DIR_FORWARD;
      sh_g    <= RST_G;
      sh_n    <= RST_N;
      sh_p    <= RST_P;
      sh_kos  <= RST_KOS;
      sh_m    <= RST_M;
    end else begin
      if (wr_det_cfg) begin
        sh_mode <= wr_mode;
        sh_dir  <= wr_dir;
        sh_g    <= wr_g;
        sh_n    <= wr_n;
        sh_p    <= wr_p;
        sh_kos  <= wr_kos;
      end
      if (wr_integ) begin
        sh_m <= wr_m;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Active configuration and ingest M
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_mode <= RST_MODE;
      csr_dir  <= PK_DIR_FORWARD;
      csr_g    <= RST_G;
      csr_n    <= RST_N;
      csr_p    <= RST_P;
      csr_kos  <= RST_KOS;
    end else if (commit_copy) begin
      csr_mode <= sh_mode;
      csr_dir  <= sh_dir;
      csr_g    <= sh_g;
      csr_n    <= sh_n;
      csr_p    <= sh_p;
      csr_kos  <= sh_kos;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_m <= RST_M;
    end else if (commit_ing_load) begin
      ing_m <= sh_m;
    end
  end

  // A pending commit hands the shadow M and the tag to the next group.
  assign csr_ing_tag = (commit_state == COMMIT_PENDING);
  assign csr_ing_m   = csr_ing_tag ? sh_m : ing_m;

  // ---------------------------------------------------------------------------
  // Scalar constants
  // ---------------------------------------------------------------------------
  // Slot s holds the full row's constant s and slot s + 6 the edge row's, in
  // register order (CA, GO, SO, OS offsets, C0, gamma_D).
  localparam ROW = 6;

  reg [SCALAR_W-1:0] sh_scalar[0:SCALARS-1];
  reg [SCALAR_W-1:0] act_scalar[0:SCALARS-1];
  wire apb_edge_row = apb_word[4];
  wire [3:0] apb_scalar = apb_edge_row ? 4'd6 + {1'b0, apb_word[2:0]} : {1'b0, apb_word[2:0]};

  genvar slot;
  generate
    for (slot = 0; slot < SCALARS; slot = slot + 1) begin : g_scalar
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sh_scalar[slot] <= {SCALAR_W{1'b0}};
        end else if (wr_scalar && (apb_scalar == slot)) begin
          sh_scalar[slot] <= pwdata[SCALAR_W-1:0];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          act_scalar[slot] <= {SCALAR_W{1'b0}};
        end else if (commit_copy) begin
          act_scalar[slot] <= sh_scalar[slot];
        end
      end
    end
  endgenerate

  assign csr_off_ca_full    = act_scalar[0];
  assign csr_off_go_full    = act_scalar[1];
  assign csr_off_so_full    = act_scalar[2];
  assign csr_off_os_full    = act_scalar[3];
  assign csr_exc_c0_full    = act_scalar[4];
  assign csr_exc_gamma_full = act_scalar[5];
  assign csr_off_ca_edge    = act_scalar[ROW+0];
  assign csr_off_go_edge    = act_scalar[ROW+1];
  assign csr_off_so_edge    = act_scalar[ROW+2];
  assign csr_off_os_edge    = act_scalar[ROW+3];
  assign csr_exc_c0_edge    = act_scalar[ROW+4];
  assign csr_exc_gamma_edge = act_scalar[ROW+5];

  // ---------------------------------------------------------------------------
  // Tables
  // ---------------------------------------------------------------------------
  wire [PK_TAB_W-1:0] tab_rd_cen_full;
  wire [PK_TAB_W-1:0] tab_rd_thr_full;
  wire [PK_TAB_W-1:0] tab_rd_cen_edge;
  wire [PK_TAB_W-1:0] tab_rd_thr_edge;
  reg [1:0] tab_wr_sel;

  always @(*) begin
    case (apb_page)
      PAGE_CEN_FULL: tab_wr_sel = TAB_CEN_FULL;
      PAGE_THR_FULL: tab_wr_sel = TAB_THR_FULL;
      default: tab_wr_sel = apb_edge_thr ? TAB_THR_EDGE : TAB_CEN_EDGE;
    endcase
  end

  wire tab_wr_en = apb_wr && (apb_page != PAGE_MISC) && (apb_kind == KIND_SH);
  wire [WORD_W-1:0] tab_index = (apb_page == PAGE_EDGE) ? apb_edge_index : apb_word;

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
  // Counters
  // ---------------------------------------------------------------------------
  reg [CNT_W-1:0] cnt_q[0:CNTS-1];
  wire [CNTS-1:0] cnt_evt;

  assign cnt_evt[CNT_GROUPS]   = ing_evt_group;
  assign cnt_evt[CNT_OVERRUN]  = ing_evt_overrun;
  assign cnt_evt[CNT_PROTO]    = ing_evt_proto;
  assign cnt_evt[CNT_LENGTH]   = ing_evt_length;
  assign cnt_evt[CNT_RPT_DROP] = rpt_evt_drop;
  assign cnt_evt[CNT_SUM_LOST] = rpt_evt_sum_lost;
  assign cnt_evt[CNT_SWEEPS]   = rpt_sweep_done;

  genvar counter;
  generate
    for (counter = 0; counter < CNTS; counter = counter + 1) begin : g_cnt
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cnt_q[counter] <= {CNT_W{1'b0}};
        end else if (cnt_evt[counter]) begin
          cnt_q[counter] <= cnt_q[counter] + 1'b1;
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Interrupt
  // ---------------------------------------------------------------------------
  reg  [PK_IRQ_W-1:0] irq_status;
  reg  [PK_IRQ_W-1:0] irq_enable;
  wire [PK_IRQ_W-1:0] irq_evt;

  assign irq_evt[PK_IRQ_SWEEP_DONE]  = rpt_sweep_done;
  assign irq_evt[PK_IRQ_OVERFLOW]    = rpt_evt_drop;
  assign irq_evt[PK_IRQ_OVERRUN]     = ing_evt_overrun;
  assign irq_evt[PK_IRQ_PROTO]       = ing_evt_proto;
  assign irq_evt[PK_IRQ_LENGTH]      = ing_evt_length;
  assign irq_evt[PK_IRQ_SUM_LOST]    = rpt_evt_sum_lost;
  assign irq_evt[PK_IRQ_COMMIT_DONE] = commit_copy;

  // An event in the cycle of a clearing write leaves its bit set
  wire [PK_IRQ_W-1:0] irq_clear = wr_irq_status ? pwdata[PK_IRQ_W-1:0] : {PK_IRQ_W{1'b0}};
  wire [PK_IRQ_W-1:0] irq_status_nx = (irq_status & ~irq_clear) | irq_evt;
  wire [PK_IRQ_W-1:0] irq_enable_nx = wr_irq_enable ? pwdata[PK_IRQ_W-1:0] : irq_enable;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status <= {PK_IRQ_W{1'b0}};
      irq_enable <= {PK_IRQ_W{1'b0}};
      irq        <= 1'b0;
    end else begin
      irq_status <= irq_status_nx;
      irq_enable <= irq_enable_nx;
      irq        <= |(irq_status_nx & irq_enable_nx);
    end
  end

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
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
        rd_misc[PK_CFG_MODE_LSB+:PK_MODE_W] = sh_mode;
        rd_misc[PK_CFG_DIR_BIT]             = sh_dir;
        rd_misc[PK_CFG_G_LSB+:PK_G_W]       = sh_g;
        rd_misc[PK_CFG_N_LSB+:PK_N_W]       = sh_n;
        rd_misc[PK_CFG_P_LSB+:PK_N_W]       = sh_p;
        rd_misc[PK_CFG_KOS_LSB+:PK_N_W]     = sh_kos;
      end
      PK_REG_INTEG[7:0]: rd_misc[PK_M_W-1:0] = sh_m;
      PK_REG_SWEEP_LEN[7:0]: rd_misc[PK_LEN_W-1:0] = csr_len;
      PK_REG_ACT_CFG[7:0]: begin
        rd_misc[PK_CFG_MODE_LSB+:PK_MODE_W] = csr_mode;
        rd_misc[PK_CFG_DIR_BIT]             = csr_dir;
        rd_misc[PK_CFG_G_LSB+:PK_G_W]       = csr_g;
        rd_misc[PK_CFG_N_LSB+:PK_N_W]       = csr_n;
        rd_misc[PK_CFG_P_LSB+:PK_N_W]       = csr_p;
        rd_misc[PK_CFG_KOS_LSB+:PK_N_W]     = csr_kos;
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
      rd_misc[SCALAR_W-1:0] = sh_scalar[apb_scalar];
      PK_REG_IRQ_STATUS[7:0]: rd_misc[PK_IRQ_W-1:0] = irq_status;
      PK_REG_IRQ_ENABLE[7:0]: rd_misc[PK_IRQ_W-1:0] = irq_enable;
      PK_REG_CNT_GROUPS[7:0]: rd_misc = cnt_q[CNT_GROUPS];
      PK_REG_CNT_OVERRUN[7:0]: rd_misc = cnt_q[CNT_OVERRUN];
      PK_REG_CNT_PROTO[7:0]: rd_misc = cnt_q[CNT_PROTO];
      PK_REG_CNT_LENGTH[7:0]: rd_misc = cnt_q[CNT_LENGTH];
      PK_REG_CNT_RPT_DROP[7:0]: rd_misc = cnt_q[CNT_RPT_DROP];
      PK_REG_CNT_SUM_LOST[7:0]: rd_misc = cnt_q[CNT_SUM_LOST];
      PK_REG_CNT_SWEEPS[7:0]: rd_misc = cnt_q[CNT_SWEEPS];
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
