// =============================================================================
// pk_csr_status.v : event counters and interrupt
// =============================================================================

module pk_csr_status (
    clk,
    rst_n,
    pwdata,
    wr_irq_status,
    wr_irq_enable,
    commit_copy,
    ing_evt_group,
    ing_evt_overrun,
    ing_evt_proto,
    ing_evt_length,
    rpt_sweep_done,
    rpt_evt_drop,
    rpt_evt_sum_lost,
    cnt_groups,
    cnt_overrun,
    cnt_proto,
    cnt_length,
    cnt_rpt_drop,
    cnt_sum_lost,
    cnt_sweeps,
    irq_status,
    irq_enable,
    irq
);

  // The shared definitions hold every unit's figures, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pk_defs.vh"
  `include "pk_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Sizes and counter slots
  // ---------------------------------------------------------------------------
  localparam DW = PK_APB_DW;
  localparam CNT_W = 32;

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
  // Only the interrupt bits of a write are used here.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [DW-1:0] pwdata;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire wr_irq_status;
  input wire wr_irq_enable;
  input wire commit_copy;
  input wire ing_evt_group;
  input wire ing_evt_overrun;
  input wire ing_evt_proto;
  input wire ing_evt_length;
  input wire rpt_sweep_done;
  input wire rpt_evt_drop;
  input wire rpt_evt_sum_lost;
  output wire [CNT_W-1:0] cnt_groups;
  output wire [CNT_W-1:0] cnt_overrun;
  output wire [CNT_W-1:0] cnt_proto;
  output wire [CNT_W-1:0] cnt_length;
  output wire [CNT_W-1:0] cnt_rpt_drop;
  output wire [CNT_W-1:0] cnt_sum_lost;
  output wire [CNT_W-1:0] cnt_sweeps;
  output reg [PK_IRQ_W-1:0] irq_status;
  output reg [PK_IRQ_W-1:0] irq_enable;
  output reg irq;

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

  assign cnt_groups   = cnt_q[CNT_GROUPS];
  assign cnt_overrun  = cnt_q[CNT_OVERRUN];
  assign cnt_proto    = cnt_q[CNT_PROTO];
  assign cnt_length   = cnt_q[CNT_LENGTH];
  assign cnt_rpt_drop = cnt_q[CNT_RPT_DROP];
  assign cnt_sum_lost = cnt_q[CNT_SUM_LOST];
  assign cnt_sweeps   = cnt_q[CNT_SWEEPS];

  // ---------------------------------------------------------------------------
  // Interrupt
  // ---------------------------------------------------------------------------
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

endmodule
