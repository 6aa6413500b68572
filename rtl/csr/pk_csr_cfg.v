// =============================================================================
// pk_csr_cfg.v : shadow and active configuration and their commit
// =============================================================================

module pk_csr_cfg #(
    parameter WIN_MAX   = 48,
    parameter BUF_DEPTH = 4096
) (
    clk,
    rst_n,
    pwdata,
    wr_ctrl,
    wr_det_cfg,
    wr_integ,
    wr_len_reg,
    wr_scalar,
    apb_scalar,
    ing_group_start,
    ing_tag_drop,
    ing_banks_free,
    ing_desc_tag,
    win_take,
    win_idle,
    commit_state,
    commit_busy,
    commit_busy_nx,
    commit_copy,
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
    sh_scalars,
    csr_mode,
    csr_dir,
    csr_n,
    csr_p,
    csr_kos,
    csr_g,
    csr_cmap_mode,
    csr_ing_m,
    csr_ing_tag,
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
    csr_exc_gamma_edge
);

  // The shared definitions hold every unit's figures, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pk_defs.vh"
  `include "pk_regs.vh"
  `include "pk_cmap_link.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Sizes and reset configuration
  // ---------------------------------------------------------------------------
  localparam DW = PK_APB_DW;
  localparam SCALARS = 12;
  localparam SCALAR_W = PK_LVL_W;
  localparam ROW = 6;

  localparam [PK_MODE_W-1:0] RST_MODE = PK_MODE_CA;
  localparam [PK_N_W-1:0] N_MAX = WIN_MAX[PK_N_W-1:0];
  localparam [PK_N_W-1:0] RST_N = N_MAX;
  localparam [PK_N_W-1:0] RST_P = N_MAX >> 1;
  localparam [PK_N_W-1:0] RST_KOS = (N_MAX >> 1) + (N_MAX >> 2);
  localparam [PK_G_W-1:0] RST_G = 2;
  localparam [PK_M_W-1:0] RST_M = 1;
  localparam [PK_LEN_W-1:0] RST_LEN = BUF_DEPTH[PK_LEN_W-1:0];

  // Commit states
  localparam COMMIT_W = 2;
  localparam [COMMIT_W-1:0] COMMIT_IDLE = 2'd0;
  localparam [COMMIT_W-1:0] COMMIT_PENDING = 2'd1;
  localparam [COMMIT_W-1:0] COMMIT_TAGGED = 2'd2;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire [DW-1:0] pwdata;
  input wire wr_ctrl;
  input wire wr_det_cfg;
  input wire wr_integ;
  input wire wr_len_reg;
  input wire wr_scalar;
  input wire [3:0] apb_scalar;
  input wire ing_group_start;
  input wire ing_tag_drop;
  input wire ing_banks_free;
  input wire ing_desc_tag;
  input wire win_take;
  input wire win_idle;
  output reg [COMMIT_W-1:0] commit_state;
  output wire commit_busy;
  output wire commit_busy_nx;
  output wire commit_copy;
  output reg csr_enable;
  output reg csr_hold;
  output reg [PK_LEN_W-1:0] csr_len;
  output reg [PK_MODE_W-1:0] sh_mode;
  output reg sh_dir;
  output reg [PK_G_W-1:0] sh_g;
  output reg [PK_N_W-1:0] sh_n;
  output reg [PK_N_W-1:0] sh_p;
  output reg [PK_N_W-1:0] sh_kos;
  output reg [PK_M_W-1:0] sh_m;
  output reg [PK_CMAP_MODE_W-1:0] sh_cmap_mode;
  output wire [SCALARS*SCALAR_W-1:0] sh_scalars;
  output reg [PK_MODE_W-1:0] csr_mode;
  output reg csr_dir;
  output reg [PK_N_W-1:0] csr_n;
  output reg [PK_N_W-1:0] csr_p;
  output reg [PK_N_W-1:0] csr_kos;
  output reg [PK_G_W-1:0] csr_g;
  output reg [PK_CMAP_MODE_W-1:0] csr_cmap_mode;
  output wire [PK_M_W-1:0] csr_ing_m;
  output wire csr_ing_tag;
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

  // ---------------------------------------------------------------------------
  // Commit state machine
  // ---------------------------------------------------------------------------
  reg [COMMIT_W-1:0] commit_state_nx;
  reg commit_copy_all;
  reg commit_copy_det;
  wire commit_req = wr_ctrl && pwdata[PK_CTRL_COMMIT];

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

  assign commit_busy = (commit_state != COMMIT_IDLE);
  assign commit_busy_nx = (commit_state_nx != COMMIT_IDLE);
  assign commit_copy = commit_copy_all || commit_copy_det;
  wire commit_ing_load = commit_copy_all || ((commit_state == COMMIT_PENDING) && ing_group_start);

  // ---------------------------------------------------------------------------
  // Control, ingest settings and shadow configuration
  // ---------------------------------------------------------------------------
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
        csr_len <= pwdata[PK_LEN_W-1:0];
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
      sh_cmap_mode <= PK_CMAP_MODE_CFAR;
    end else begin
      if (wr_det_cfg) begin
        sh_mode <= pwdata[PK_CFG_MODE_LSB+:PK_MODE_W];
        sh_dir  <= pwdata[PK_CFG_DIR_BIT];
        sh_g    <= pwdata[PK_CFG_G_LSB+:PK_G_W];
        sh_n    <= pwdata[PK_CFG_N_LSB+:PK_N_W];
        sh_p    <= pwdata[PK_CFG_P_LSB+:PK_N_W];
        sh_kos  <= pwdata[PK_CFG_KOS_LSB+:PK_N_W];
        sh_cmap_mode <= pwdata[PK_CFG_CMAP_LSB+:PK_CMAP_MODE_W];
      end
      if (wr_integ) begin
        sh_m <= pwdata[PK_M_W-1:0];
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
      csr_cmap_mode <= PK_CMAP_MODE_CFAR;
    end else if (commit_copy) begin
      csr_mode <= sh_mode;
      csr_dir  <= sh_dir;
      csr_g    <= sh_g;
      csr_n    <= sh_n;
      csr_p    <= sh_p;
      csr_kos  <= sh_kos;
      csr_cmap_mode <= sh_cmap_mode;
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
  reg [SCALAR_W-1:0] sh_scalar [0:SCALARS-1];
  reg [SCALAR_W-1:0] act_scalar[0:SCALARS-1];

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

      assign sh_scalars[slot*SCALAR_W+:SCALAR_W] = sh_scalar[slot];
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

endmodule
