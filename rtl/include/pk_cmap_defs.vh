// =============================================================================
// pk_cmap_defs.vh : clutter map formats, registers and limits
// =============================================================================
// Included inside module bodies, next to pk_cmap_link.vh.
/* verilator lint_off UNUSEDPARAM */

// -----------------------------------------------------------------------------
// Geometry and limits
// -----------------------------------------------------------------------------
localparam CMAP_VISIT_MAX         = 255;        // groups per visit
localparam CMAP_COUNT_MAX         = 255;        // visits a row has absorbed
localparam CMAP_CELLS_MAX         = 1024;       // map cells per row
localparam CMAP_BINS_MAX          = 1024;       // azimuth bins at AB = 10
localparam CMAP_ROW_BYTES         = 2048;       // row pitch in memory
localparam CMAP_ROW_BEATS_MAX     = 256;        // 64-bit beats of a full row
localparam CMAP_ENTRIES_PER_BEAT  = 4;
localparam CMAP_RS_MIN            = 0;
localparam CMAP_RS_MAX            = 4;
localparam CMAP_AB_MIN            = 4;
localparam CMAP_AB_MAX            = 10;
localparam CMAP_K_MAX             = 7;
localparam CMAP_LEARN_MIN         = 1;
localparam CMAP_LEARN_MAX         = 255;

// -----------------------------------------------------------------------------
// Field widths
// -----------------------------------------------------------------------------
localparam CMAP_ENTRY_W           = 16;         // map entry, Q6.10
localparam CMAP_SUM_W             = 24;         // sum of up to 255 levels
localparam CMAP_DIFF_W            = 17;         // x - m, signed
localparam CMAP_GROUPS_W          = 8;          // g, 1 .. 255
localparam CMAP_COUNT_W           = 8;          // c, saturating
localparam CMAP_CELLS_W           = 11;         // n, 1 .. 1024
localparam CMAP_CELL_W            = 10;         // map cell index j
localparam CMAP_BIN_W             = 10;
localparam CMAP_RS_W              = 3;
localparam CMAP_AB_W              = 4;
localparam CMAP_K_W               = 3;
localparam CMAP_LEARN_W           = 8;
localparam CMAP_OFFSET_W          = 16;         // Q6.10

// -----------------------------------------------------------------------------
// AXI4 master
// -----------------------------------------------------------------------------
localparam CMAP_AXI_AW            = 32;
localparam CMAP_AXI_DW            = 64;
localparam CMAP_AXI_STRB_W        = 8;
localparam CMAP_AXI_LEN_W         = 8;
localparam CMAP_AXI_SIZE          = 3'd3;       // 8 bytes per beat
localparam CMAP_AXI_BURST_INCR    = 2'b01;
localparam CMAP_AXI_RESP_OKAY     = 2'b00;
localparam CMAP_AXI_CACHE_W       = 4;
localparam CMAP_AXI_PROT_W        = 3;
localparam CMAP_BURST_BEATS       = 16;
localparam CMAP_BURST_BYTES       = 128;
localparam CMAP_OUTSTANDING       = 4;          // bursts per direction
localparam CMAP_BEATS_W           = 9;          // beats of a row, 1 .. 256
localparam CMAP_BEAT_W            = 8;          // beat index within a row

// -----------------------------------------------------------------------------
// Registers
// -----------------------------------------------------------------------------
localparam CMAP_APB_AW            = 12;
localparam CMAP_APB_DW            = 32;
localparam CMAP_ID_VALUE          = 32'h504B_434D;  // "PKCM"

localparam CMAP_REG_ID            = 12'h000;
localparam CMAP_REG_CTRL          = 12'h004;
localparam CMAP_REG_STATUS        = 12'h008;
localparam CMAP_REG_BASE          = 12'h00C;
localparam CMAP_REG_GEOM          = 12'h010;
localparam CMAP_REG_UPDATE        = 12'h014;
localparam CMAP_REG_OFFSET        = 12'h018;
localparam CMAP_REG_AXI_ATTR      = 12'h01C;
localparam CMAP_REG_IRQ_STATUS    = 12'h060;
localparam CMAP_REG_IRQ_ENABLE    = 12'h064;
localparam CMAP_REG_CNT_GROUPS    = 12'h080;
localparam CMAP_REG_CNT_MAPPED    = 12'h084;
localparam CMAP_REG_CNT_UNMAPPED  = 12'h088;
localparam CMAP_REG_CNT_NOT_ACC   = 12'h08C;
localparam CMAP_REG_CNT_VISITS    = 12'h090;
localparam CMAP_REG_CNT_ROWS_WR   = 12'h094;
localparam CMAP_REG_CNT_READ_ERR  = 12'h098;
localparam CMAP_REG_CNT_WRITE_ERR = 12'h09C;
localparam CMAP_REG_CNT_OVERSIZE  = 12'h0A0;
localparam CMAP_REG_CNT_FLAGGED   = 12'h0A4;
localparam CMAP_REG_CNT_ACC_HELD  = 12'h0A8;

// CTRL
localparam CMAP_CTRL_ENABLE       = 0;
localparam CMAP_CTRL_CLEAR        = 1;

// STATUS
localparam CMAP_STATUS_ENABLED    = 0;          // ENABLE in force
localparam CMAP_STATUS_VISIT      = 1;          // visit open
localparam CMAP_STATUS_UPD_BUSY   = 2;
localparam CMAP_STATUS_AXI_BUSY   = 3;
localparam CMAP_STATUS_CLEARING   = 4;
localparam CMAP_STATUS_W          = 5;

// BASE
localparam CMAP_BASE_LSB          = 12;         // [31:12], [11:0] must be 0
localparam CMAP_BASE_W            = 20;

// GEOM
localparam CMAP_GEOM_RS_LSB       = 0;          // [2:0]
localparam CMAP_GEOM_AB_LSB       = 8;          // [11:8]

// UPDATE
localparam CMAP_UPDATE_K_LSB      = 0;          // [2:0]
localparam CMAP_UPDATE_LEARN_LSB  = 8;          // [15:8]

// OFFSET
localparam CMAP_OFFSET_LSB        = 0;          // [15:0]

// AXI_ATTR
localparam CMAP_ATTR_CACHE_LSB    = 0;          // [3:0]
localparam CMAP_ATTR_PROT_LSB     = 4;          // [6:4]

// interrupt sources
localparam CMAP_IRQ_W             = 4;
localparam CMAP_IRQ_READ_ERR      = 0;
localparam CMAP_IRQ_WRITE_ERR     = 1;
localparam CMAP_IRQ_OVERSIZE      = 2;
localparam CMAP_IRQ_NOT_ACC       = 3;          // accumulator still held

// counters, in address order from CNT_GROUPS
localparam CMAP_CNT_NUM           = 11;
localparam CMAP_CNT_W             = 32;
localparam CMAP_CNT_GROUPS        = 0;
localparam CMAP_CNT_MAPPED        = 1;
localparam CMAP_CNT_UNMAPPED      = 2;
localparam CMAP_CNT_NOT_ACC       = 3;
localparam CMAP_CNT_VISITS        = 4;
localparam CMAP_CNT_ROWS_WR       = 5;
localparam CMAP_CNT_READ_ERR      = 6;
localparam CMAP_CNT_WRITE_ERR     = 7;
localparam CMAP_CNT_OVERSIZE      = 8;
localparam CMAP_CNT_FLAGGED       = 9;
localparam CMAP_CNT_ACC_HELD      = 10;

// -----------------------------------------------------------------------------
// Reset values, a legal configuration with ENABLE clear
// -----------------------------------------------------------------------------
localparam CMAP_RST_BASE          = 20'h0_0000;
localparam CMAP_RST_RS            = 3'd2;
localparam CMAP_RST_AB            = 4'd8;
localparam CMAP_RST_K             = 3'd3;
localparam CMAP_RST_LEARN         = 8'd4;
localparam CMAP_RST_OFFSET        = 16'h0C00;   // 3.0 in log2 units
localparam CMAP_RST_CACHE         = 4'b0011;
localparam CMAP_RST_PROT          = 3'b000;

/* verilator lint_on UNUSEDPARAM */
