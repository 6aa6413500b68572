// =============================================================================
// pk_defs.vh : shared formats, codes and pipeline timing
// =============================================================================
// Included inside module bodies, so everything here is a localparam. Each
// module uses only some of these names, so the unused-parameter warning is
// off for this file alone.
/* verilator lint_off UNUSEDPARAM */

// -----------------------------------------------------------------------------
// Sample and level formats
// -----------------------------------------------------------------------------
localparam PK_IQ_W          = 18;   // signed I and Q
localparam PK_LANE_W        = 24;   // AXI lane per component
localparam PK_AXIS_IN_W     = 48;
localparam PK_POW_W         = 36;   // power and integrated power
localparam PK_LVL_W         = 16;   // level, Q6.10 log2
localparam PK_LVL_FRAC      = 10;
localparam PK_LVL_MAX       = 16'hFFFF;
localparam PK_SUM1_W        = 21;   // sum of up to 48 levels
localparam PK_SUM2_W        = 36;   // sum of up to 48 squared levels
localparam PK_PROD_W        = 42;   // k*S2 and S1*S1
localparam PK_DIFF_W        = 22;   // signed k*X - S1

// -----------------------------------------------------------------------------
// Log2 converter arithmetic
// -----------------------------------------------------------------------------
localparam PK_LOG_SEG_W     = 6;    // 64 chord segments
localparam PK_LOG_INT_W     = 10;   // interpolation fraction
localparam PK_LOG_TAB_FRAC  = 14;   // table fraction bits
localparam PK_LOG_TAB_W     = 15;   // table entry, 0 .. 16384
localparam PK_LOG_DELTA_W   = 9;    // chord rise per segment

// -----------------------------------------------------------------------------
// Constants
// -----------------------------------------------------------------------------
localparam PK_RECIP_W       = 21;   // R[j] = round(2^20 / j)
localparam PK_RECIP_FRAC    = 20;
localparam PK_GAIN_W        = 20;   // gamma_d, g_d, c_k, unsigned Q8.12
localparam PK_GAIN_FRAC     = 12;
localparam PK_TAB_W         = 20;   // one per-depth table entry

// -----------------------------------------------------------------------------
// Tags and counts
// -----------------------------------------------------------------------------
localparam PK_RNG_W         = 12;
localparam PK_DEPTH_W       = 6;
localparam PK_AZ_W          = 16;
localparam PK_TIME_W        = 64;
localparam PK_SEQ_W         = 16;
localparam PK_LEN_W         = 13;   // sweep length, 1 .. 4096
localparam PK_M_W           = 5;    // sweeps per group, 1 .. 16
localparam PK_N_W           = 6;    // window and rank fields
localparam PK_G_W           = 3;    // guard cells, 0 .. 4
localparam PK_G_MAX         = 4;
localparam PK_FLAGS_W       = 16;

// -----------------------------------------------------------------------------
// Detector modes
// -----------------------------------------------------------------------------
localparam PK_MODE_W        = 3;
localparam PK_MODE_CA       = 3'd0;
localparam PK_MODE_GO       = 3'd1;
localparam PK_MODE_SO       = 3'd2;
localparam PK_MODE_OS       = 3'd3;
localparam PK_MODE_ACOSD    = 3'd4;
localparam PK_MODE_ACCAD    = 3'd5;
localparam PK_MODE_EXC      = 3'd6;

localparam PK_DIR_FORWARD   = 1'b0;
localparam PK_DIR_BACKWARD  = 1'b1;

// -----------------------------------------------------------------------------
// Sweep flags, carried by descriptors, summaries and the FLAGS register
// -----------------------------------------------------------------------------
localparam PK_FLAG_OVERFLOW   = 0;  // detection record dropped
localparam PK_FLAG_SHORT      = 1;  // tlast or header before L beats
localparam PK_FLAG_LONG       = 2;  // beats past L dropped
localparam PK_FLAG_NO_TRIG    = 3;  // header without a new trigger
localparam PK_FLAG_OVERRUN    = 4;  // a sweep was dropped before this group
localparam PK_FLAG_SATURATED  = 5;  // integrator clipped at least one cell
localparam PK_FLAG_MERGED     = 6;  // summary carries lost summaries
localparam PK_FLAG_COMMIT     = 7;  // first group after a COMMIT

// -----------------------------------------------------------------------------
// Report records
// -----------------------------------------------------------------------------
localparam PK_RPT_W         = 64;
localparam PK_REC_BEATS     = 3;
localparam PK_REC_W         = PK_RPT_W * PK_REC_BEATS;
localparam PK_REC_TYPE_DET  = 4'h1;
localparam PK_REC_TYPE_SUM  = 4'h2;

// -----------------------------------------------------------------------------
// Bank ownership states
// -----------------------------------------------------------------------------
localparam PK_BANK_FREE        = 2'd0;
localparam PK_BANK_INTEGRATING = 2'd1;
localparam PK_BANK_READY       = 2'd2;
localparam PK_BANK_DETECTING   = 2'd3;

// -----------------------------------------------------------------------------
// Detector schedule and unit latencies
// -----------------------------------------------------------------------------
// Each latency is exact and independent of data, mode and depth. The owner
// of a unit keeps its figure here in step with the RTL, and pk_thr uses the
// figures to align every mode to one decision cycle.
localparam PK_SLOT          = 8;    // cycles per cell under test
localparam PK_PROLOGUE      = 32;   // hand-over to first slot
localparam PK_BANK_RD_LAT   = 2;    // win_rd_en to ing_rd_data
localparam PK_LOG2_LAT      = 4;    // converter input to level
localparam PK_RANK_LAT      = 6;    // win_upd_slot to rank_walk_first
localparam PK_CEN_LAT       = 24;   // rank_walk_first to cen_valid
localparam PK_EXC_LAT       = 7;    // rank_walk_first to exc_valid
localparam PK_THR_LAT       = PK_CEN_LAT + 21;  // rank_walk_first to thr_dec_valid
localparam PK_RPT_LAT       = 1;    // thr_dec_valid to dec_valid
localparam PK_TAP_LAT       = 1;    // win_upd_slot to tap_valid

/* verilator lint_on UNUSEDPARAM */
