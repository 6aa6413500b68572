// =============================================================================
// pk_plx_csr.v : plot extractor APB4 registers and counters
// =============================================================================

module pk_plx_csr #(
    parameter PLOT_MAX = 256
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
    csr_enable,
    csr_flush_req,
    csr_gap_r,
    csr_gap_az,
    csr_split_drop,
    csr_ext_r,
    csr_ext_az,
    csr_min_cells,
    csr_min_sweeps,
    in_enabled,
    in_sweep,
    in_discard,
    in_flush,
    asc_open,
    in_rec_ok,
    in_rec_err,
    in_sweep_end,
    asc_plot_full,
    asc_dropped,
    asc_flush_done,
    fin_reported,
    fin_rejected,
    irq
);

  `include "pk_plx_defs.vh"

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam DW = PLX_APB_DW;
  localparam AW = PLX_APB_AW;
  localparam CNT_W = 32;
  localparam PARAM_W = 13;
  localparam [PARAM_W-1:0] PARAM_VALUE = PLOT_MAX[PARAM_W-1:0];

  // Register kinds
  localparam KIND_W = 2;
  localparam [KIND_W-1:0] KIND_NONE = 2'd0;
  localparam [KIND_W-1:0] KIND_RO = 2'd1;
  localparam [KIND_W-1:0] KIND_RW = 2'd2;
  localparam [KIND_W-1:0] KIND_W1C = 2'd3;

  // Counter slots
  localparam CNTS = 7;
  localparam CNT_RECORDS = 0;
  localparam CNT_SWEEPS = 1;
  localparam CNT_REPORTED = 2;
  localparam CNT_REJECTED = 3;
  localparam CNT_DROPPED = 4;
  localparam CNT_PLOT_FULL = 5;
  localparam CNT_INPUT_ERR = 6;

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
  output reg csr_flush_req;
  output reg [PLX_GAP_R_W-1:0] csr_gap_r;
  output reg [PLX_GAP_AZ_W-1:0] csr_gap_az;
  output reg [PLX_SPLIT_DROP_W-1:0] csr_split_drop;
  output reg [PLX_EXT_R_W-1:0] csr_ext_r;
  output reg [PLX_EXT_AZ_W-1:0] csr_ext_az;
  output reg [PLX_MIN_CELLS_W-1:0] csr_min_cells;
  output reg [PLX_MIN_SWEEPS_W-1:0] csr_min_sweeps;
  input wire in_enabled;
  input wire in_sweep;
  input wire in_discard;
  input wire in_flush;
  input wire [PLX_STATUS_OPEN_W-1:0] asc_open;
  input wire in_rec_ok;
  input wire in_rec_err;
  input wire in_sweep_end;
  input wire asc_plot_full;
  input wire asc_dropped;
  input wire asc_flush_done;
  input wire fin_reported;
  input wire fin_rejected;
  output reg irq;

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  reg [KIND_W-1:0] apb_kind;

  always @(*) begin
    case (paddr)
      PLX_REG_ID: apb_kind = KIND_RO;
      PLX_REG_CTRL: apb_kind = KIND_RW;
      PLX_REG_STATUS: apb_kind = KIND_RO;
      PLX_REG_PARAM: apb_kind = KIND_RO;
      PLX_REG_GAP_R: apb_kind = KIND_RW;
      PLX_REG_GAP_AZ: apb_kind = KIND_RW;
      PLX_REG_SPLIT_DROP: apb_kind = KIND_RW;
      PLX_REG_EXT_R: apb_kind = KIND_RW;
      PLX_REG_EXT_AZ: apb_kind = KIND_RW;
      PLX_REG_MIN_CELLS: apb_kind = KIND_RW;
      PLX_REG_MIN_SWEEPS: apb_kind = KIND_RW;
      PLX_REG_IRQ_STATUS: apb_kind = KIND_W1C;
      PLX_REG_IRQ_ENABLE: apb_kind = KIND_RW;
      PLX_REG_CNT_RECORDS: apb_kind = KIND_RO;
      PLX_REG_CNT_SWEEPS: apb_kind = KIND_RO;
      PLX_REG_CNT_REPORTED: apb_kind = KIND_RO;
      PLX_REG_CNT_REJECTED: apb_kind = KIND_RO;
      PLX_REG_CNT_DROPPED: apb_kind = KIND_RO;
      PLX_REG_CNT_PLOT_FULL: apb_kind = KIND_RO;
      PLX_REG_CNT_INPUT_ERR: apb_kind = KIND_RO;
      default: apb_kind = KIND_NONE;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Range checks
  // ---------------------------------------------------------------------------
  // The whole word is compared, so a bit set above a field fails the check.
  reg wr_legal;

  always @(*) begin
    case (paddr)
      PLX_REG_GAP_R: wr_legal = (pwdata <= PLX_GAP_R_MAX);
      PLX_REG_GAP_AZ: wr_legal = (pwdata <= PLX_GAP_AZ_MAX);
      PLX_REG_SPLIT_DROP: wr_legal = (pwdata[DW-1:PLX_SPLIT_DROP_W] == 0);
      PLX_REG_EXT_R: wr_legal = (pwdata >= PLX_EXT_R_MIN) && (pwdata <= PLX_EXT_R_MAX);
      PLX_REG_EXT_AZ: wr_legal = (pwdata >= PLX_EXT_AZ_MIN) && (pwdata <= PLX_EXT_AZ_MAX);
      PLX_REG_MIN_CELLS: wr_legal = (pwdata >= PLX_MIN_CELLS_MIN) && (pwdata <= PLX_MIN_CELLS_MAX);
      PLX_REG_MIN_SWEEPS:
      wr_legal = (pwdata >= PLX_MIN_SWEEPS_MIN) && (pwdata <= PLX_MIN_SWEEPS_MAX);
      default: wr_legal = 1'b1;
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

  // pready follows the synchronized reset, so that an access is taken in
  // the first cycle out of reset, together with the first input beat.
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
  // out of it without a captured value, so that one access is answered from
  // the decode directly.
  assign prdata  = apb_held_q ? apb_rd_q : apb_rd_now;
  assign pslverr = apb_held_q ? apb_err_q : (apb_done && apb_err);

  wire wr_ctrl = apb_wr && (paddr == PLX_REG_CTRL);
  wire wr_irq_status = apb_wr && (paddr == PLX_REG_IRQ_STATUS);
  wire wr_irq_enable = apb_wr && (paddr == PLX_REG_IRQ_ENABLE);

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  // Every flush end clears the pending request, and a FLUSH write in that
  // same cycle is a new request that runs a second flush.
  wire wr_flush = wr_ctrl && pwdata[PLX_CTRL_FLUSH];
  reg  csr_flush_run;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_enable    <= 1'b0;
      csr_flush_req <= 1'b0;
    end else begin
      if (wr_ctrl) begin
        csr_enable <= pwdata[PLX_CTRL_ENABLE];
      end
      if (asc_flush_done) begin
        csr_flush_req <= wr_flush;
      end else if (wr_flush) begin
        csr_flush_req <= 1'b1;
      end
    end
  end

  // flush in progress, requested or not
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_flush_run <= 1'b0;
    end else if (in_flush) begin
      csr_flush_run <= 1'b1;
    end else if (asc_flush_done) begin
      csr_flush_run <= 1'b0;
    end
  end

  // A flush is also due while ENABLE is clear and ENABLED still set. It shows
  // as soon as no sweep is in progress, in the cycle SWEEP falls, because
  // only the ENABLE value at the end of the pass counts. The start pulse
  // covers a flush whose ENABLE was set again as it started.
  wire enable_flush = !csr_enable && in_enabled && !in_sweep;
  wire status_flushing = csr_flush_req || csr_flush_run || in_flush || enable_flush;

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_gap_r      <= PLX_RST_GAP_R;
      csr_gap_az     <= PLX_RST_GAP_AZ;
      csr_split_drop <= PLX_RST_SPLIT_DROP;
      csr_ext_r      <= PLX_RST_EXT_R;
      csr_ext_az     <= PLX_RST_EXT_AZ;
      csr_min_cells  <= PLX_RST_MIN_CELLS;
      csr_min_sweeps <= PLX_RST_MIN_SWEEPS;
    end else if (apb_wr) begin
      case (paddr)
        PLX_REG_GAP_R: csr_gap_r <= pwdata[PLX_GAP_R_W-1:0];
        PLX_REG_GAP_AZ: csr_gap_az <= pwdata[PLX_GAP_AZ_W-1:0];
        PLX_REG_SPLIT_DROP: csr_split_drop <= pwdata[PLX_SPLIT_DROP_W-1:0];
        PLX_REG_EXT_R: csr_ext_r <= pwdata[PLX_EXT_R_W-1:0];
        PLX_REG_EXT_AZ: csr_ext_az <= pwdata[PLX_EXT_AZ_W-1:0];
        PLX_REG_MIN_CELLS: csr_min_cells <= pwdata[PLX_MIN_CELLS_W-1:0];
        PLX_REG_MIN_SWEEPS: csr_min_sweeps <= pwdata[PLX_MIN_SWEEPS_W-1:0];
        default: ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  reg  [CNT_W-1:0] cnt_q   [0:CNTS-1];
  wire [ CNTS-1:0] cnt_evt;

  assign cnt_evt[CNT_RECORDS]   = in_rec_ok;
  assign cnt_evt[CNT_SWEEPS]    = in_sweep_end;
  assign cnt_evt[CNT_REPORTED]  = fin_reported;
  assign cnt_evt[CNT_REJECTED]  = fin_rejected;
  assign cnt_evt[CNT_DROPPED]   = asc_dropped;
  assign cnt_evt[CNT_PLOT_FULL] = asc_plot_full;
  assign cnt_evt[CNT_INPUT_ERR] = in_rec_err;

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
  reg  [PLX_IRQ_W-1:0] irq_status;
  reg  [PLX_IRQ_W-1:0] irq_enable;
  wire [PLX_IRQ_W-1:0] irq_evt;

  assign irq_evt[PLX_IRQ_PLOT]       = fin_reported;
  assign irq_evt[PLX_IRQ_PLOT_FULL]  = asc_plot_full;
  assign irq_evt[PLX_IRQ_DROPPED]    = asc_dropped;
  assign irq_evt[PLX_IRQ_INPUT_ERR]  = in_rec_err;
  assign irq_evt[PLX_IRQ_FLUSH_DONE] = asc_flush_done;

  // An event in the cycle of a clearing write leaves its bit set
  wire [PLX_IRQ_W-1:0] irq_clear = wr_irq_status ? pwdata[PLX_IRQ_W-1:0] : {PLX_IRQ_W{1'b0}};
  wire [PLX_IRQ_W-1:0] irq_status_nx = (irq_status & ~irq_clear) | irq_evt;
  wire [PLX_IRQ_W-1:0] irq_enable_nx = wr_irq_enable ? pwdata[PLX_IRQ_W-1:0] : irq_enable;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status <= {PLX_IRQ_W{1'b0}};
      irq_enable <= {PLX_IRQ_W{1'b0}};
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
  always @(*) begin
    apb_rd_data = {DW{1'b0}};
    case (paddr)
      PLX_REG_ID:            apb_rd_data = PLX_ID_VALUE;
      PLX_REG_CTRL: begin
        apb_rd_data[PLX_CTRL_ENABLE] = csr_enable;
        apb_rd_data[PLX_CTRL_FLUSH]  = csr_flush_req;
      end
      PLX_REG_STATUS: begin
        apb_rd_data[PLX_STATUS_ENABLED]                     = in_enabled;
        apb_rd_data[PLX_STATUS_FLUSHING]                    = status_flushing;
        apb_rd_data[PLX_STATUS_SWEEP]                       = in_sweep;
        apb_rd_data[PLX_STATUS_DISCARD]                     = in_discard;
        apb_rd_data[PLX_STATUS_OPEN_LSB+:PLX_STATUS_OPEN_W] = asc_open;
      end
      PLX_REG_PARAM:         apb_rd_data[PLX_PARAM_PLOT_MAX_LSB+:PARAM_W] = PARAM_VALUE;
      PLX_REG_GAP_R:         apb_rd_data[PLX_GAP_R_W-1:0] = csr_gap_r;
      PLX_REG_GAP_AZ:        apb_rd_data[PLX_GAP_AZ_W-1:0] = csr_gap_az;
      PLX_REG_SPLIT_DROP:    apb_rd_data[PLX_SPLIT_DROP_W-1:0] = csr_split_drop;
      PLX_REG_EXT_R:         apb_rd_data[PLX_EXT_R_W-1:0] = csr_ext_r;
      PLX_REG_EXT_AZ:        apb_rd_data[PLX_EXT_AZ_W-1:0] = csr_ext_az;
      PLX_REG_MIN_CELLS:     apb_rd_data[PLX_MIN_CELLS_W-1:0] = csr_min_cells;
      PLX_REG_MIN_SWEEPS:    apb_rd_data[PLX_MIN_SWEEPS_W-1:0] = csr_min_sweeps;
      PLX_REG_IRQ_STATUS:    apb_rd_data[PLX_IRQ_W-1:0] = irq_status;
      PLX_REG_IRQ_ENABLE:    apb_rd_data[PLX_IRQ_W-1:0] = irq_enable;
      PLX_REG_CNT_RECORDS:   apb_rd_data = cnt_q[CNT_RECORDS];
      PLX_REG_CNT_SWEEPS:    apb_rd_data = cnt_q[CNT_SWEEPS];
      PLX_REG_CNT_REPORTED:  apb_rd_data = cnt_q[CNT_REPORTED];
      PLX_REG_CNT_REJECTED:  apb_rd_data = cnt_q[CNT_REJECTED];
      PLX_REG_CNT_DROPPED:   apb_rd_data = cnt_q[CNT_DROPPED];
      PLX_REG_CNT_PLOT_FULL: apb_rd_data = cnt_q[CNT_PLOT_FULL];
      PLX_REG_CNT_INPUT_ERR: apb_rd_data = cnt_q[CNT_INPUT_ERR];
      default:               apb_rd_data = {DW{1'b0}};
    endcase
  end

endmodule
