// =============================================================================
// pk_thr_sched.vh : threshold unit widths and stage schedule
// =============================================================================
// Included after pk_defs.vh inside the threshold modules, so everything here
// is a localparam. Each module uses only part of it.
/* verilator lint_off UNUSEDPARAM */

// -----------------------------------------------------------------------------
// Widths
// -----------------------------------------------------------------------------
localparam MEAN_W           = PK_SUM1_W + 1;
localparam ROOT_W           = (PK_PROD_W + 1) / 2;
localparam DEV_W            = PK_GAIN_W + ROOT_W - PK_GAIN_FRAC + 1;
localparam LOC_W            = DEV_W + 1;
localparam SPAN_W           = PK_GAIN_W + PK_LVL_W;

// -----------------------------------------------------------------------------
// Schedule, in cycles after rank_walk_first
// -----------------------------------------------------------------------------
// Every stage register loads once per slot and holds for PK_SLOT cycles.
// The ACCAD chain is the longest path and sets the decision cycle, so the
// other modes are carried to it by slot-rate hold chains.
localparam MUL_LAT          = 2;
localparam SQRT_STEPS       = 2;
localparam SQRT_LAT         = (ROOT_W + SQRT_STEPS - 1) / SQRT_STEPS;

localparam AT_RECIP         = 1;
localparam AT_MEAN          = AT_RECIP + 1 + MUL_LAT;
localparam AT_EARLY         = PK_SLOT;
localparam AT_CEN           = PK_CEN_LAT;
localparam AT_EXC           = PK_EXC_LAT;
localparam AT_VAR           = AT_CEN + MUL_LAT;
localparam AT_SPAN          = AT_CEN + 1 + MUL_LAT;
localparam AT_ROOT          = AT_VAR + 1 + SQRT_LAT;
localparam AT_LOC           = AT_ROOT + MUL_LAT;
localparam AT_CENS          = AT_LOC + 1 + MUL_LAT;
localparam AT_DEC           = PK_THR_LAT - 1;
localparam DLY_W            = PK_THR_LAT;

/* verilator lint_on UNUSEDPARAM */
