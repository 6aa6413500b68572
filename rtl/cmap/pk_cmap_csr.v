// =============================================================================
// pk_cmap_csr.v : clutter map APB4 registers and counters
// =============================================================================

module pk_cmap_csr (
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
    csr_enable,
    csr_clear,
    csr_base,
    csr_rs,
    csr_ab,
    csr_k,
    csr_learn,
    csr_offset,
    csr_axcache,
    csr_axprot,
    st_enabled,
    st_visit,
    st_upd_busy,
    st_axi_busy,
    st_clearing,
    ev_group,
    ev_mapped,
    ev_unmapped,
    ev_not_acc,
    ev_visit,
    ev_row_written,
    ev_read_err,
    ev_write_err,
    ev_oversize,
    ev_flagged,
    ev_acc_held,
    irq
);

  `include "pk_cmap_defs.vh"

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam DW = CMAP_APB_DW;
  localparam AW = CMAP_APB_AW;
  localparam CNT_W = CMAP_CNT_W;
  localparam CNTS = CMAP_CNT_NUM;
  localparam BASE_LSB = CMAP_BASE_LSB;

  // Register kinds
  localparam KIND_W = 2;
  localparam [KIND_W-1:0] KIND_NONE = 2'd0;
  localparam [KIND_W-1:0] KIND_RO = 2'd1;
  localparam [KIND_W-1:0] KIND_RW = 2'd2;
  localparam [KIND_W-1:0] KIND_W1C = 2'd3;

  // Bits that a configuration write may set
  localparam [DW-1:0] GEOM_MASK = 32'h0000_0F07;
  localparam [DW-1:0] UPDATE_MASK = 32'h0000_FF07;
  localparam [DW-1:0] OFFSET_MASK = 32'h0000_FFFF;
  localparam [DW-1:0] ATTR_MASK = 32'h0000_007F;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [AW-1:0] paddr;
  input wire [DW-1:0] pwdata;
  input wire [3:0] pstrb;
  // Protection attributes are ignored by this block.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [2:0] pprot;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [DW-1:0] prdata;
  output wire pready;
  output wire pslverr;
  output reg csr_enable;
  output reg csr_clear;
  output wire [CMAP_AXI_AW-1:0] csr_base;
  output reg [CMAP_RS_W-1:0] csr_rs;
  output reg [CMAP_AB_W-1:0] csr_ab;
  output reg [CMAP_K_W-1:0] csr_k;
  output reg [CMAP_LEARN_W-1:0] csr_learn;
  output reg [CMAP_OFFSET_W-1:0] csr_offset;
  output reg [CMAP_AXI_CACHE_W-1:0] csr_axcache;
  output reg [CMAP_AXI_PROT_W-1:0] csr_axprot;
  input wire st_enabled;
  input wire st_visit;
  input wire st_upd_busy;
  input wire st_axi_busy;
  input wire st_clearing;
  input wire ev_group;
  input wire ev_mapped;
  input wire ev_unmapped;
  input wire ev_not_acc;
  input wire ev_visit;
  input wire ev_row_written;
  input wire ev_read_err;
  input wire ev_write_err;
  input wire ev_oversize;
  input wire ev_flagged;
  input wire ev_acc_held;
  output reg irq;

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  reg [KIND_W-1:0] apb_kind;

  always @(*) begin
    case (paddr)
      CMAP_REG_ID:            apb_kind = KIND_RO;
      CMAP_REG_CTRL:          apb_kind = KIND_RW;
      CMAP_REG_STATUS:        apb_kind = KIND_RO;
      CMAP_REG_BASE:          apb_kind = KIND_RW;
      CMAP_REG_GEOM:          apb_kind = KIND_RW;
      CMAP_REG_UPDATE:        apb_kind = KIND_RW;
      CMAP_REG_OFFSET:        apb_kind = KIND_RW;
      CMAP_REG_AXI_ATTR:      apb_kind = KIND_RW;
      CMAP_REG_IRQ_STATUS:    apb_kind = KIND_W1C;
      CMAP_REG_IRQ_ENABLE:    apb_kind = KIND_RW;
      CMAP_REG_CNT_GROUPS:    apb_kind = KIND_RO;
      CMAP_REG_CNT_MAPPED:    apb_kind = KIND_RO;
      CMAP_REG_CNT_UNMAPPED:  apb_kind = KIND_RO;
      CMAP_REG_CNT_NOT_ACC:   apb_kind = KIND_RO;
      CMAP_REG_CNT_VISITS:    apb_kind = KIND_RO;
      CMAP_REG_CNT_ROWS_WR:   apb_kind = KIND_RO;
      CMAP_REG_CNT_READ_ERR:  apb_kind = KIND_RO;
      CMAP_REG_CNT_WRITE_ERR: apb_kind = KIND_RO;
      CMAP_REG_CNT_OVERSIZE:  apb_kind = KIND_RO;
      CMAP_REG_CNT_FLAGGED:   apb_kind = KIND_RO;
      CMAP_REG_CNT_ACC_HELD:  apb_kind = KIND_RO;
      default:                apb_kind = KIND_NONE;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Range checks
  // ---------------------------------------------------------------------------
  // A map of 2^AB rows spans 2^(AB-1) pages of 4 KiB and must end at or
  // below 2^32. It does unless the page bits from AB-1 up are all ones with
  // a page bit below them set. The test is a mask per AB, which is shallower
  // than the sum, because it sits on the path from paddr to pslverr.
  function automatic map_fits;
    input [CMAP_BASE_W-1:0] page;
    input [CMAP_AB_W-1:0] ab;
    begin
      case (ab)
        4'd4:    map_fits = !(&page[19:3] && |page[2:0]);
        4'd5:    map_fits = !(&page[19:4] && |page[3:0]);
        4'd6:    map_fits = !(&page[19:5] && |page[4:0]);
        4'd7:    map_fits = !(&page[19:6] && |page[5:0]);
        4'd8:    map_fits = !(&page[19:7] && |page[6:0]);
        4'd9:    map_fits = !(&page[19:8] && |page[7:0]);
        4'd10:   map_fits = !(&page[19:9] && |page[8:0]);
        default: map_fits = 1'b1;
      endcase
    end
  endfunction

  reg [CMAP_BASE_W-1:0] csr_base_q;

  // A configuration write with a bit set outside its fields fails the check.
  wire [CMAP_RS_W-1:0] wr_rs = pwdata[CMAP_GEOM_RS_LSB+:CMAP_RS_W];
  wire [CMAP_AB_W-1:0] wr_ab = pwdata[CMAP_GEOM_AB_LSB+:CMAP_AB_W];
  wire [CMAP_LEARN_W-1:0] wr_learn = pwdata[CMAP_UPDATE_LEARN_LSB+:CMAP_LEARN_W];

  // BASE and GEOM are each checked against the other's register
  wire base_legal = (pwdata[BASE_LSB-1:0] == 0) && map_fits(pwdata[DW-1:BASE_LSB], csr_ab);
  wire geom_legal = ((pwdata & ~GEOM_MASK) == 0) && (wr_rs <= CMAP_RS_MAX) &&
      (wr_ab >= CMAP_AB_MIN) && (wr_ab <= CMAP_AB_MAX) && map_fits(
      csr_base_q, wr_ab
  );
  wire update_legal = ((pwdata & ~UPDATE_MASK) == 0) && (wr_learn >= CMAP_LEARN_MIN);
  wire offset_legal = ((pwdata & ~OFFSET_MASK) == 0);
  // A non-modifiable memory type may be neither allocating nor cacheable
  wire wr_modifiable = pwdata[CMAP_ATTR_CACHE_LSB+1];
  wire [1:0] wr_allocate = pwdata[CMAP_ATTR_CACHE_LSB+2+:2];
  wire attr_legal = ((pwdata & ~ATTR_MASK) == 0) && (wr_modifiable || (wr_allocate == 2'b00));

  reg wr_legal;

  always @(*) begin
    case (paddr)
      CMAP_REG_BASE:     wr_legal = base_legal;
      CMAP_REG_GEOM:     wr_legal = geom_legal;
      CMAP_REG_UPDATE:   wr_legal = update_legal;
      CMAP_REG_OFFSET:   wr_legal = offset_legal;
      CMAP_REG_AXI_ATTR: wr_legal = attr_legal;
      default:           wr_legal = 1'b1;
    endcase
  end

  // ---------------------------------------------------------------------------
  // APB access
  // ---------------------------------------------------------------------------
  // Read data and the error are registered in every cycle with psel high
  // that does not complete an access, so a read samples its register in the
  // setup cycle and the error is ready for the access cycle.
  wire apb_done = psel && penable && pready;
  wire apb_capture = psel && !apb_done;
  wire apb_unmapped = (apb_kind == KIND_NONE);
  wire apb_err = apb_unmapped || (pwrite && ((apb_kind == KIND_RO) || (pstrb != 4'hF) || !wr_legal));
  wire apb_wr = apb_done && pwrite && !pslverr;
  reg [DW-1:0] apb_rd_data;

  // pready follows the block's synchronized reset
  assign pready = rst_n;

  reg [DW-1:0] apb_rd_q;
  reg apb_err_q;
  reg apb_held_q;
  wire [DW-1:0] apb_rd_now = (pwrite || apb_unmapped) ? {DW{1'b0}} : apb_rd_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_held_q <= 1'b0;
      apb_err_q  <= 1'b0;
      apb_rd_q   <= {DW{1'b0}};
    end else begin
      apb_held_q <= apb_capture;
      apb_err_q  <= apb_capture && apb_err;
      if (apb_capture) begin
        apb_rd_q <= apb_rd_now;
      end
    end
  end

  // An access whose setup cycle fell in reset completes in the first cycle
  // out of it without a captured value, so it is answered from the decode.
  assign prdata  = apb_held_q ? apb_rd_q : apb_rd_now;
  assign pslverr = apb_held_q ? apb_err_q : (apb_done && apb_err);

  wire wr_ctrl = apb_wr && (paddr == CMAP_REG_CTRL);
  wire wr_irq_status = apb_wr && (paddr == CMAP_REG_IRQ_STATUS);
  wire wr_irq_enable = apb_wr && (paddr == CMAP_REG_IRQ_ENABLE);

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_enable <= 1'b0;
      csr_clear  <= 1'b0;
    end else begin
      csr_clear <= wr_ctrl && pwdata[CMAP_CTRL_CLEAR];
      if (wr_ctrl) begin
        csr_enable <= pwdata[CMAP_CTRL_ENABLE];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_base_q  <= CMAP_RST_BASE;
      csr_rs      <= CMAP_RST_RS;
      csr_ab      <= CMAP_RST_AB;
      csr_k       <= CMAP_RST_K;
      csr_learn   <= CMAP_RST_LEARN;
      csr_offset  <= CMAP_RST_OFFSET;
      csr_axcache <= CMAP_RST_CACHE;
      csr_axprot  <= CMAP_RST_PROT;
    end else if (apb_wr) begin
      case (paddr)
        CMAP_REG_BASE:   csr_base_q <= pwdata[BASE_LSB+:CMAP_BASE_W];
        CMAP_REG_GEOM: begin
          csr_rs <= wr_rs;
          csr_ab <= wr_ab;
        end
        CMAP_REG_UPDATE: begin
          csr_k     <= pwdata[CMAP_UPDATE_K_LSB+:CMAP_K_W];
          csr_learn <= wr_learn;
        end
        CMAP_REG_OFFSET: csr_offset <= pwdata[CMAP_OFFSET_LSB+:CMAP_OFFSET_W];
        CMAP_REG_AXI_ATTR: begin
          csr_axcache <= pwdata[CMAP_ATTR_CACHE_LSB+:CMAP_AXI_CACHE_W];
          csr_axprot  <= pwdata[CMAP_ATTR_PROT_LSB+:CMAP_AXI_PROT_W];
        end
        default:         ;
      endcase
    end
  end

  assign csr_base = {csr_base_q, {BASE_LSB{1'b0}}};

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  reg  [CNT_W-1:0] cnt_q   [0:CNTS-1];
  wire [ CNTS-1:0] cnt_evt;

  assign cnt_evt[CMAP_CNT_GROUPS]    = ev_group;
  assign cnt_evt[CMAP_CNT_MAPPED]    = ev_mapped;
  assign cnt_evt[CMAP_CNT_UNMAPPED]  = ev_unmapped;
  assign cnt_evt[CMAP_CNT_NOT_ACC]   = ev_not_acc;
  assign cnt_evt[CMAP_CNT_VISITS]    = ev_visit;
  assign cnt_evt[CMAP_CNT_ROWS_WR]   = ev_row_written;
  assign cnt_evt[CMAP_CNT_READ_ERR]  = ev_read_err;
  assign cnt_evt[CMAP_CNT_WRITE_ERR] = ev_write_err;
  assign cnt_evt[CMAP_CNT_OVERSIZE]  = ev_oversize;
  assign cnt_evt[CMAP_CNT_FLAGGED]   = ev_flagged;
  assign cnt_evt[CMAP_CNT_ACC_HELD]  = ev_acc_held;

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
  reg  [CMAP_IRQ_W-1:0] irq_status;
  reg  [CMAP_IRQ_W-1:0] irq_enable;
  wire [CMAP_IRQ_W-1:0] irq_evt;

  assign irq_evt[CMAP_IRQ_READ_ERR]  = ev_read_err;
  assign irq_evt[CMAP_IRQ_WRITE_ERR] = ev_write_err;
  assign irq_evt[CMAP_IRQ_OVERSIZE]  = ev_oversize;
  assign irq_evt[CMAP_IRQ_NOT_ACC]   = ev_acc_held;

  // An event in the cycle of a clearing write leaves its bit set
  wire [CMAP_IRQ_W-1:0] irq_clear = wr_irq_status ? pwdata[CMAP_IRQ_W-1:0] : {CMAP_IRQ_W{1'b0}};
  wire [CMAP_IRQ_W-1:0] irq_status_nx = (irq_status & ~irq_clear) | irq_evt;
  wire [CMAP_IRQ_W-1:0] irq_enable_nx = wr_irq_enable ? pwdata[CMAP_IRQ_W-1:0] : irq_enable;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status <= {CMAP_IRQ_W{1'b0}};
      irq_enable <= {CMAP_IRQ_W{1'b0}};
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
  // CLEARING also covers the cycle of the clear pulse itself
  wire status_clearing = st_clearing || csr_clear;

  always @(*) begin
    apb_rd_data = {DW{1'b0}};
    case (paddr)
      CMAP_REG_ID:            apb_rd_data = CMAP_ID_VALUE;
      CMAP_REG_CTRL:          apb_rd_data[CMAP_CTRL_ENABLE] = csr_enable;
      CMAP_REG_STATUS: begin
        apb_rd_data[CMAP_STATUS_ENABLED]  = st_enabled;
        apb_rd_data[CMAP_STATUS_VISIT]    = st_visit;
        apb_rd_data[CMAP_STATUS_UPD_BUSY] = st_upd_busy;
        apb_rd_data[CMAP_STATUS_AXI_BUSY] = st_axi_busy;
        apb_rd_data[CMAP_STATUS_CLEARING] = status_clearing;
      end
      CMAP_REG_BASE:          apb_rd_data = csr_base;
      CMAP_REG_GEOM: begin
        apb_rd_data[CMAP_GEOM_RS_LSB+:CMAP_RS_W] = csr_rs;
        apb_rd_data[CMAP_GEOM_AB_LSB+:CMAP_AB_W] = csr_ab;
      end
      CMAP_REG_UPDATE: begin
        apb_rd_data[CMAP_UPDATE_K_LSB+:CMAP_K_W]         = csr_k;
        apb_rd_data[CMAP_UPDATE_LEARN_LSB+:CMAP_LEARN_W] = csr_learn;
      end
      CMAP_REG_OFFSET:        apb_rd_data[CMAP_OFFSET_LSB+:CMAP_OFFSET_W] = csr_offset;
      CMAP_REG_AXI_ATTR: begin
        apb_rd_data[CMAP_ATTR_CACHE_LSB+:CMAP_AXI_CACHE_W] = csr_axcache;
        apb_rd_data[CMAP_ATTR_PROT_LSB+:CMAP_AXI_PROT_W]   = csr_axprot;
      end
      CMAP_REG_IRQ_STATUS:    apb_rd_data[CMAP_IRQ_W-1:0] = irq_status;
      CMAP_REG_IRQ_ENABLE:    apb_rd_data[CMAP_IRQ_W-1:0] = irq_enable;
      CMAP_REG_CNT_GROUPS:    apb_rd_data = cnt_q[CMAP_CNT_GROUPS];
      CMAP_REG_CNT_MAPPED:    apb_rd_data = cnt_q[CMAP_CNT_MAPPED];
      CMAP_REG_CNT_UNMAPPED:  apb_rd_data = cnt_q[CMAP_CNT_UNMAPPED];
      CMAP_REG_CNT_NOT_ACC:   apb_rd_data = cnt_q[CMAP_CNT_NOT_ACC];
      CMAP_REG_CNT_VISITS:    apb_rd_data = cnt_q[CMAP_CNT_VISITS];
      CMAP_REG_CNT_ROWS_WR:   apb_rd_data = cnt_q[CMAP_CNT_ROWS_WR];
      CMAP_REG_CNT_READ_ERR:  apb_rd_data = cnt_q[CMAP_CNT_READ_ERR];
      CMAP_REG_CNT_WRITE_ERR: apb_rd_data = cnt_q[CMAP_CNT_WRITE_ERR];
      CMAP_REG_CNT_OVERSIZE:  apb_rd_data = cnt_q[CMAP_CNT_OVERSIZE];
      CMAP_REG_CNT_FLAGGED:   apb_rd_data = cnt_q[CMAP_CNT_FLAGGED];
      CMAP_REG_CNT_ACC_HELD:  apb_rd_data = cnt_q[CMAP_CNT_ACC_HELD];
      default:                apb_rd_data = {DW{1'b0}};
    endcase
  end

endmodule
