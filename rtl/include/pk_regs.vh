// =============================================================================
// pk_regs.vh : register addresses and fields
// =============================================================================
// Only pk_csr reads most of these names, so the unused-parameter warning is
// off for this file alone.
/* verilator lint_off UNUSEDPARAM */

localparam PK_APB_AW           = 12;
localparam PK_APB_DW           = 32;
localparam PK_ID_VALUE         = 32'h504B_4346;

// -----------------------------------------------------------------------------
// Control, status and configuration
// -----------------------------------------------------------------------------
localparam PK_REG_ID           = 12'h000;
localparam PK_REG_CTRL         = 12'h004;
localparam PK_REG_STATUS       = 12'h008;
localparam PK_REG_DET_CFG      = 12'h00C;
localparam PK_REG_INTEG        = 12'h010;
localparam PK_REG_SWEEP_LEN    = 12'h014;
localparam PK_REG_ACT_CFG      = 12'h018;
localparam PK_REG_ACT_INTEG    = 12'h01C;

// scalar constants, full row then edge row
localparam PK_REG_OFF_CA_FULL  = 12'h020;
localparam PK_REG_OFF_GO_FULL  = 12'h024;
localparam PK_REG_OFF_SO_FULL  = 12'h028;
localparam PK_REG_OFF_OS_FULL  = 12'h02C;
localparam PK_REG_EXC_C0_FULL  = 12'h030;
localparam PK_REG_EXC_GAM_FULL = 12'h034;
localparam PK_REG_OFF_CA_EDGE  = 12'h040;
localparam PK_REG_OFF_GO_EDGE  = 12'h044;
localparam PK_REG_OFF_SO_EDGE  = 12'h048;
localparam PK_REG_OFF_OS_EDGE  = 12'h04C;
localparam PK_REG_EXC_C0_EDGE  = 12'h050;
localparam PK_REG_EXC_GAM_EDGE = 12'h054;

localparam PK_REG_IRQ_STATUS   = 12'h060;
localparam PK_REG_IRQ_ENABLE   = 12'h064;

// counters
localparam PK_REG_CNT_GROUPS   = 12'h080;
localparam PK_REG_CNT_OVERRUN  = 12'h084;
localparam PK_REG_CNT_PROTO    = 12'h088;
localparam PK_REG_CNT_LENGTH   = 12'h08C;
localparam PK_REG_CNT_RPT_DROP = 12'h090;
localparam PK_REG_CNT_SUM_LOST = 12'h094;
localparam PK_REG_CNT_SWEEPS   = 12'h098;

// last sweep summary
localparam PK_REG_SUM_SEQ      = 12'h0A0;
localparam PK_REG_SUM_TIME_LO  = 12'h0A4;
localparam PK_REG_SUM_TIME_HI  = 12'h0A8;
localparam PK_REG_SUM_AZIM     = 12'h0AC;
localparam PK_REG_SUM_CELLS    = 12'h0B0;
localparam PK_REG_SUM_DETS     = 12'h0B4;
localparam PK_REG_SUM_DROPS    = 12'h0B8;
localparam PK_REG_SUM_FLAGS    = 12'h0BC;

// table windows, entry i at base + 4*i
localparam PK_REG_CEN_FULL     = 12'h100;   // k = 1 .. WIN_MAX-1
localparam PK_REG_THR_FULL     = 12'h200;   // d = 1 .. WIN_MAX
localparam PK_REG_CEN_EDGE     = 12'h300;   // k = 1 .. K_MAX-1
localparam PK_REG_THR_EDGE     = 12'h380;   // d = 1 .. K_MAX
localparam PK_REG_HIST         = 12'h400;   // bin 0 .. WIN_MAX

// -----------------------------------------------------------------------------
// Fields
// -----------------------------------------------------------------------------
localparam PK_CTRL_ENABLE      = 0;
localparam PK_CTRL_COMMIT      = 1;
localparam PK_CTRL_HOLD        = 2;

localparam PK_CFG_MODE_LSB     = 0;         // [2:0]
localparam PK_CFG_DIR_BIT      = 3;
localparam PK_CFG_G_LSB        = 4;         // [6:4]
localparam PK_CFG_N_LSB        = 8;         // [13:8]
localparam PK_CFG_P_LSB        = 16;        // [21:16]
localparam PK_CFG_KOS_LSB      = 24;        // [29:24]
localparam PK_CFG_CMAP_LSB     = 30;        // [31:30]

localparam PK_STATUS_BANK0_LSB = 0;         // [1:0]
localparam PK_STATUS_BANK1_LSB = 2;         // [3:2]
localparam PK_STATUS_DET_BUSY  = 4;
localparam PK_STATUS_PENDING   = 5;
localparam PK_STATUS_TAGGED    = 6;
localparam PK_STATUS_HELD      = 7;

localparam PK_IRQ_W            = 7;
localparam PK_IRQ_SWEEP_DONE   = 0;
localparam PK_IRQ_OVERFLOW     = 1;
localparam PK_IRQ_OVERRUN      = 2;
localparam PK_IRQ_PROTO        = 3;
localparam PK_IRQ_LENGTH       = 4;
localparam PK_IRQ_SUM_LOST     = 5;
localparam PK_IRQ_COMMIT_DONE  = 6;

// reset configuration: CA, N 48, p 24, kos 36, G 2, M 1, L 4096
localparam PK_RST_MODE         = 3'd0;
localparam PK_RST_N            = 6'd48;
localparam PK_RST_P            = 6'd24;
localparam PK_RST_KOS          = 6'd36;
localparam PK_RST_G            = 3'd2;
localparam PK_RST_M            = 5'd1;

/* verilator lint_on UNUSEDPARAM */
