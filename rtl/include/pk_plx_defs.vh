// =============================================================================
// pk_plx_defs.vh : plot extractor formats, registers and sizes
// =============================================================================
// Included inside module bodies. The sizes at the end depend on PLOT_MAX,
// so every module that includes this file declares that parameter.
/* verilator lint_off UNUSEDPARAM */

// -----------------------------------------------------------------------------
// Rates and limits
// -----------------------------------------------------------------------------
localparam PLX_SLOT               = 8;          // cycles per plot on the report path
localparam PLX_PASS_LAT           = 32;         // pipeline budget of one pass
localparam PLX_PLOT_MAX_MIN       = 8;
localparam PLX_PLOT_MAX_MAX       = 2048;
localparam PLX_CFAR_BURST         = 20;         // detection FIFO plus summary queue of pk_cfar
localparam PLX_FIN_HELD           = 2;          // plots held past the close queue
localparam PLX_STALL_CYCLES       = 65536;      // idle input cycles before an open sweep stalls
localparam PLX_ID_POOL            = 8;          // free ids held in flops

// -----------------------------------------------------------------------------
// Field widths
// -----------------------------------------------------------------------------
localparam PLX_RNG_W              = 12;
localparam PLX_LVL_W              = 16;         // level, threshold and weight, Q6.10
localparam PLX_AZ_W               = 16;
localparam PLX_SEQ_W              = 16;
localparam PLX_TIME_W             = 64;
localparam PLX_SFLAGS_W           = 16;         // summary sweep flags

localparam PLX_RUN_CNT_W          = 8;          // cells of one run, 1 .. 255
localparam PLX_RUN_SW_W           = 24;         // sum of w over one run
localparam PLX_RUN_SWR_W          = 36;         // sum of w*r over one run

localparam PLX_CNT_W              = 20;         // cells of one plot
localparam PLX_SW_W               = 36;         // sum of w
localparam PLX_SWR_W              = 48;         // sum of w*r, r absolute
localparam PLX_SWA_W              = 52;         // sum of w*da, signed
localparam PLX_SWEEPS_W           = 8;          // sweeps spanned, 1 .. 255
localparam PLX_AGE_W              = 5;          // missed sweeps, saturating at 31
localparam PLX_AGE_MAX            = 5'd31;
localparam PLX_RC_W               = 16;         // range centroid, 12.4
localparam PLX_AC_W               = 20;         // azimuth centroid, 16.4
localparam PLX_CEN_FRAC           = 4;
localparam PLX_LOST_W             = 16;         // saturating
localparam PLX_PSEQ_W             = 16;         // plot sequence number, wrapping
localparam PLX_PFLAGS_W           = 8;

// -----------------------------------------------------------------------------
// Input records, three 64-bit beats each
// -----------------------------------------------------------------------------
localparam PLX_AXIS_W             = 64;
localparam PLX_IN_BEATS           = 3;
localparam PLX_TYPE_W             = 4;
localparam PLX_TYPE_DET           = 4'h1;
localparam PLX_TYPE_SUM           = 4'h2;
localparam PLX_TYPE_PLOT          = 4'h3;

// beat 0, both types
localparam PLX_B0_TYPE_LSB        = 60;         // [63:60]
// beat 0, detection
localparam PLX_B0_RANGE_LSB       = 44;         // [55:44]
localparam PLX_B0_LEVEL_LSB       = 16;         // [31:16]
localparam PLX_B0_THR_LSB         = 0;          // [15:0]
// beat 0, summary
localparam PLX_B0_SFLAGS_LSB      = 32;         // [47:32]
// beat 1 is the trigger time
// beat 2, both types
localparam PLX_B2_SEQ_LSB         = 48;         // [63:48]
localparam PLX_B2_AZ_LSB          = 32;         // [47:32]

// summary flags read by the extractor
localparam PLX_SFLAG_OVERFLOW     = 0;
localparam PLX_SFLAG_MERGED       = 6;

// -----------------------------------------------------------------------------
// Plot record, five 64-bit beats
// -----------------------------------------------------------------------------
localparam PLX_OUT_BEATS          = 5;

// beat 0
localparam PLX_P0_TYPE_LSB        = 60;         // [63:60]
localparam PLX_P0_FLAGS_LSB       = 52;         // [59:52]
localparam PLX_P0_PSEQ_LSB        = 36;         // [51:36]
localparam PLX_P0_LOST_LSB        = 20;         // [35:20]
localparam PLX_P0_CELLS_LSB       = 0;          // [19:0]
// beat 1
localparam PLX_P1_RC_LSB          = 48;         // [63:48]
localparam PLX_P1_AC_LSB          = 28;         // [47:28]
localparam PLX_P1_RMIN_LSB        = 16;         // [27:16]
localparam PLX_P1_RMAX_LSB        = 0;          // [11:0]
// beat 2
localparam PLX_P2_AZ_FIRST_LSB    = 48;         // [63:48]
localparam PLX_P2_AZ_LAST_LSB     = 32;         // [47:32]
localparam PLX_P2_PEAK_LSB        = 16;         // [31:16]
localparam PLX_P2_PEAK_R_LSB      = 0;          // [11:0]
// beat 3
localparam PLX_P3_PEAK_AZ_LSB     = 48;         // [63:48]
localparam PLX_P3_SWEEPS_LSB      = 40;         // [47:40]
localparam PLX_P3_SW_LSB          = 0;          // [35:0]
// beat 4 is the trigger time of the peak sweep

// plot flags
localparam PLX_PF_MERGED          = 0;
localparam PLX_PF_SPLIT           = 1;
localparam PLX_PF_TRUNCATED       = 2;
localparam PLX_PF_INCOMPLETE      = 3;
localparam PLX_PF_FLUSHED         = 4;

// cut kinds
localparam PLX_CUT_VALLEY         = 1'b0;
localparam PLX_CUT_EXTENT         = 1'b1;

// -----------------------------------------------------------------------------
// Plot store entry
// -----------------------------------------------------------------------------
localparam PLX_ST_N_LSB           = 0;          // [19:0]    cell count
localparam PLX_ST_SW_LSB          = 20;         // [55:20]   sum of w
localparam PLX_ST_SWR_LSB         = 56;         // [103:56]  sum of w*r
localparam PLX_ST_SWA_LSB         = 104;        // [155:104] sum of w*da, signed
localparam PLX_ST_RMIN_LSB        = 156;        // [167:156]
localparam PLX_ST_RMAX_LSB        = 168;        // [179:168]
localparam PLX_ST_FIRST_LSB       = 180;        // [195:180] first sequence number
localparam PLX_ST_AZ_FIRST_LSB    = 196;        // [211:196]
localparam PLX_ST_LAST_LSB        = 212;        // [227:212] last sequence number
localparam PLX_ST_AZ_LAST_LSB     = 228;        // [243:228]
localparam PLX_ST_PEAK_LSB        = 244;        // [259:244]
localparam PLX_ST_PEAK_R_LSB      = 260;        // [271:260]
localparam PLX_ST_PEAK_AZ_LSB     = 272;        // [287:272]
localparam PLX_ST_TIME_LSB        = 288;        // [351:288] trigger time of the peak sweep
localparam PLX_ST_VALLEY          = 352;        // azimuth valley flag
localparam PLX_ST_VLEVEL_LSB      = 353;        // [368:353] valley level V
localparam PLX_ST_FLAGS_LSB       = 369;        // [376:369] plot flags
localparam PLX_ST_W               = 377;

// -----------------------------------------------------------------------------
// Registers
// -----------------------------------------------------------------------------
localparam PLX_APB_AW             = 12;
localparam PLX_APB_DW             = 32;
localparam PLX_ID_VALUE           = 32'h504B_5058;

localparam PLX_REG_ID             = 12'h000;
localparam PLX_REG_CTRL           = 12'h004;
localparam PLX_REG_STATUS         = 12'h008;
localparam PLX_REG_PARAM          = 12'h00C;
localparam PLX_REG_GAP_R          = 12'h010;
localparam PLX_REG_GAP_AZ         = 12'h014;
localparam PLX_REG_SPLIT_DROP     = 12'h018;
localparam PLX_REG_EXT_R          = 12'h01C;
localparam PLX_REG_EXT_AZ         = 12'h020;
localparam PLX_REG_MIN_CELLS      = 12'h024;
localparam PLX_REG_MIN_SWEEPS     = 12'h028;
localparam PLX_REG_IRQ_STATUS     = 12'h060;
localparam PLX_REG_IRQ_ENABLE     = 12'h064;
localparam PLX_REG_CNT_RECORDS    = 12'h080;
localparam PLX_REG_CNT_SWEEPS     = 12'h084;
localparam PLX_REG_CNT_REPORTED   = 12'h088;
localparam PLX_REG_CNT_REJECTED   = 12'h08C;
localparam PLX_REG_CNT_DROPPED    = 12'h090;
localparam PLX_REG_CNT_PLOT_FULL  = 12'h094;
localparam PLX_REG_CNT_INPUT_ERR  = 12'h098;

// CTRL
localparam PLX_CTRL_ENABLE        = 0;
localparam PLX_CTRL_FLUSH         = 1;

// STATUS
localparam PLX_STATUS_ENABLED     = 0;          // ENABLE in force
localparam PLX_STATUS_FLUSHING    = 1;          // flush requested or running
localparam PLX_STATUS_SWEEP       = 2;          // sweep in progress
localparam PLX_STATUS_DISCARD     = 3;          // erroneous record being dropped
localparam PLX_STATUS_OPEN_LSB    = 16;         // [28:16] open plots
localparam PLX_STATUS_OPEN_W      = 13;

// PARAM
localparam PLX_PARAM_PLOT_MAX_LSB = 0;          // [12:0]

// interrupt sources
localparam PLX_IRQ_W              = 5;
localparam PLX_IRQ_PLOT           = 0;          // plot record sent
localparam PLX_IRQ_PLOT_FULL      = 1;          // plot not started, PLOT_MAX open
localparam PLX_IRQ_DROPPED        = 2;          // plot dropped at a full close queue
localparam PLX_IRQ_INPUT_ERR      = 3;          // input record dropped as an error
localparam PLX_IRQ_FLUSH_DONE     = 4;

// -----------------------------------------------------------------------------
// Configuration fields, ranges and reset values
// -----------------------------------------------------------------------------
localparam PLX_GAP_R_W            = 2;
localparam PLX_GAP_AZ_W           = 4;
localparam PLX_SPLIT_DROP_W       = 16;         // Q6.10, 0 turns splitting off
localparam PLX_EXT_R_W            = 8;
localparam PLX_EXT_AZ_W           = 8;
localparam PLX_MIN_CELLS_W        = 8;
localparam PLX_MIN_SWEEPS_W       = 5;

localparam PLX_GAP_R_MAX          = 3;
localparam PLX_GAP_AZ_MAX         = 15;
localparam PLX_EXT_R_MIN          = 1;
localparam PLX_EXT_R_MAX          = 255;
localparam PLX_EXT_AZ_MIN         = 1;
localparam PLX_EXT_AZ_MAX         = 255;
localparam PLX_MIN_CELLS_MIN      = 1;
localparam PLX_MIN_CELLS_MAX      = 255;
localparam PLX_MIN_SWEEPS_MIN     = 1;
localparam PLX_MIN_SWEEPS_MAX     = 16;

localparam PLX_RST_GAP_R          = 2'd1;
localparam PLX_RST_GAP_AZ         = 4'd2;
localparam PLX_RST_SPLIT_DROP     = 16'h0800;   // 2.0 in log2 units
localparam PLX_RST_EXT_R          = 8'd64;
localparam PLX_RST_EXT_AZ         = 8'd64;
localparam PLX_RST_MIN_CELLS      = 8'd1;
localparam PLX_RST_MIN_SWEEPS     = 5'd1;

// -----------------------------------------------------------------------------
// Sizes that follow from PLOT_MAX
// -----------------------------------------------------------------------------
localparam PLX_ID_W               = $clog2(PLOT_MAX) + 1;
localparam PLX_STORE_DEPTH        = 2 * PLOT_MAX;
localparam PLX_LIST_DEPTH         = PLOT_MAX;
localparam PLX_BQ_DEPTH           = PLOT_MAX;
localparam PLX_CLOSE_DEPTH        = PLOT_MAX;
localparam PLX_OPEN_W             = $clog2(PLOT_MAX) + 1;
localparam PLX_RUN_DEPTH          = 8;

// List entry, one open plot with the live boundary above it
localparam PLX_LE_ID_LSB          = 0;
localparam PLX_LE_LO_LSB          = PLX_LE_ID_LSB + PLX_ID_W;
localparam PLX_LE_HI_LSB          = PLX_LE_LO_LSB + PLX_RNG_W;
localparam PLX_LE_AGE_LSB         = PLX_LE_HI_LSB + PLX_RNG_W;
localparam PLX_LE_FIRST_LSB       = PLX_LE_AGE_LSB + PLX_AGE_W;
localparam PLX_LE_LAZY            = PLX_LE_FIRST_LSB + PLX_SEQ_W;  // INCOMPLETE not yet in the store
localparam PLX_LE_BVALID          = PLX_LE_LAZY + 1;
localparam PLX_LE_BKIND           = PLX_LE_BVALID + 1;
localparam PLX_LE_BPOS_LSB        = PLX_LE_BKIND + 1;
localparam PLX_LE_W               = PLX_LE_BPOS_LSB + PLX_RNG_W;
localparam PLX_BQ_W               = PLX_RNG_W + 1;                 // kind above position

// Input hold at a pass end and a flush, one cycle per plot in each
localparam PLX_IN_HOLD            = 2 * PLOT_MAX + PLX_PASS_LAT;

// Records pk_cfar can send during that hold, rounded up to a power of two
localparam PLX_IN_NEED            = PLX_CFAR_BURST + PLX_IN_HOLD / 8 + 1;
localparam PLX_IN_DEPTH           = 1 << $clog2(PLX_IN_NEED);

/* verilator lint_on UNUSEDPARAM */
