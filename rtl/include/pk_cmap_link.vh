// =============================================================================
// pk_cmap_link.vh : detector to clutter map link
// =============================================================================
// Read by pk_cfar and pk_cmap alike, inside module bodies.
/* verilator lint_off UNUSEDPARAM */

// -----------------------------------------------------------------------------
// Return latency
// -----------------------------------------------------------------------------
// map_valid and map_threshold answer a tap beat exactly this many cycles
// after it, for every cell and configuration.
localparam PK_CMAP_LAT        = 6;

// -----------------------------------------------------------------------------
// Tap fields
// -----------------------------------------------------------------------------
localparam PK_CMAP_RNG_W      = 12;   // range index
localparam PK_CMAP_LVL_W      = 16;   // level and map threshold, Q6.10
localparam PK_CMAP_LEN_W      = 13;   // group length L, 1 .. 4096
localparam PK_CMAP_M_W        = 5;    // sweeps per group, 1 .. 16
localparam PK_CMAP_AZ_W       = 16;   // azimuth tag
localparam PK_CMAP_SEQ_W      = 16;   // group sequence number

// -----------------------------------------------------------------------------
// Threshold combination in the detector (DET_CFG.CMAP_MODE)
// -----------------------------------------------------------------------------
localparam PK_CMAP_MODE_W     = 2;
localparam PK_CMAP_MODE_CFAR  = 2'd0;   // CFAR threshold alone
localparam PK_CMAP_MODE_MAX   = 2'd1;   // greater of CFAR and map
localparam PK_CMAP_MODE_MAP   = 2'd2;   // map threshold alone

/* verilator lint_on UNUSEDPARAM */
