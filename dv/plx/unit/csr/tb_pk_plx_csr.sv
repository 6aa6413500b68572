// =============================================================================
// tb_pk_plx_csr.sv : pk_plx_csr unit testbench
// =============================================================================

module tb #(
    parameter PLOT_MAX = 256
);

  `include "pk_plx_defs.vh"

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic                         psel = 1'b0;
  logic                         penable = 1'b0;
  logic                         pwrite = 1'b0;
  logic [                 11:0] paddr = '0;
  logic [                 31:0] pwdata = '0;
  logic [                  3:0] pstrb = '0;
  logic [                 31:0] prdata;
  logic                         pready;
  logic                         pslverr;
  logic                         csr_enable;
  logic                         csr_flush_req;
  logic [      PLX_GAP_R_W-1:0] csr_gap_r;
  logic [     PLX_GAP_AZ_W-1:0] csr_gap_az;
  logic [ PLX_SPLIT_DROP_W-1:0] csr_split_drop;
  logic [      PLX_EXT_R_W-1:0] csr_ext_r;
  logic [     PLX_EXT_AZ_W-1:0] csr_ext_az;
  logic [  PLX_MIN_CELLS_W-1:0] csr_min_cells;
  logic [ PLX_MIN_SWEEPS_W-1:0] csr_min_sweeps;
  logic                         in_enabled = 1'b0;
  logic                         in_sweep = 1'b0;
  logic                         in_discard = 1'b0;
  logic                         in_flush = 1'b0;
  logic [PLX_STATUS_OPEN_W-1:0] asc_open = '0;
  logic                         in_rec_ok = 1'b0;
  logic                         in_rec_err = 1'b0;
  logic                         in_sweep_end = 1'b0;
  logic                         asc_plot_full = 1'b0;
  logic                         asc_dropped = 1'b0;
  logic                         asc_flush_done = 1'b0;
  logic                         fin_reported = 1'b0;
  logic                         fin_rejected = 1'b0;
  logic                         irq;

  pk_plx_csr #(
      .PLOT_MAX(PLOT_MAX)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (3'b000),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .csr_enable    (csr_enable),
      .csr_flush_req (csr_flush_req),
      .csr_gap_r     (csr_gap_r),
      .csr_gap_az    (csr_gap_az),
      .csr_split_drop(csr_split_drop),
      .csr_ext_r     (csr_ext_r),
      .csr_ext_az    (csr_ext_az),
      .csr_min_cells (csr_min_cells),
      .csr_min_sweeps(csr_min_sweeps),
      .in_enabled    (in_enabled),
      .in_sweep      (in_sweep),
      .in_discard    (in_discard),
      .in_flush      (in_flush),
      .asc_open      (asc_open),
      .in_rec_ok     (in_rec_ok),
      .in_rec_err    (in_rec_err),
      .in_sweep_end  (in_sweep_end),
      .asc_plot_full (asc_plot_full),
      .asc_dropped   (asc_dropped),
      .asc_flush_done(asc_flush_done),
      .fin_reported  (fin_reported),
      .fin_rejected  (fin_rejected),
      .irq           (irq)
  );

  // ---------------------------------------------------------------------------
  // APB host
  // ---------------------------------------------------------------------------
  int errors = 0;

  task automatic fail(string text);
    errors++;
    $error("%s", text);
  endtask

  // The setup phase starts at a falling edge, and the access completes at
  // the second rising edge after it.
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    pstrb   = write ? strb : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    if (!pready) fail("pready low in an access phase");
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic expect_read(input logic [11:0] addr, input logic [31:0] value,
                             input bit err_expected = 0);
    logic [31:0] rdata;
    logic        err;
    apb(1'b0, addr, '0, '0, rdata, err);
    if (rdata !== value || err !== err_expected)
      fail($sformatf(
           "read %03h: %08h err %b, expected %08h err %b", addr, rdata, err, value, err_expected));
  endtask

  task automatic expect_write(input logic [11:0] addr, input logic [31:0] value,
                              input bit err_expected, input logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    logic        err;
    apb(1'b1, addr, value, strb, rdata, err);
    if (err !== err_expected)
      fail($sformatf("write %03h = %08h: err %b, expected %b", addr, value, err, err_expected));
  endtask

  // Event pulse on one port, one cycle long, from a falling edge
  task automatic pulse(ref logic event_port);
    @(negedge clk);
    event_port = 1'b1;
    @(negedge clk);
    event_port = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Register table
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [11:0] addr;
    logic [31:0] reset;
    logic [31:0] low;
    logic [31:0] high;
  } config_t;

  config_t configs[7] = '{
      '{PLX_REG_GAP_R, 32'd1, 32'd0, 32'd3},
      '{PLX_REG_GAP_AZ, 32'd2, 32'd0, 32'd15},
      '{PLX_REG_SPLIT_DROP, 32'h800, 32'd0, 32'd65535},
      '{PLX_REG_EXT_R, 32'd64, 32'd1, 32'd255},
      '{PLX_REG_EXT_AZ, 32'd64, 32'd1, 32'd255},
      '{PLX_REG_MIN_CELLS, 32'd1, 32'd1, 32'd255},
      '{PLX_REG_MIN_SWEEPS, 32'd1, 32'd1, 32'd16}
  };

  logic [11:0] counters[7] = '{
      PLX_REG_CNT_RECORDS,
      PLX_REG_CNT_SWEEPS,
      PLX_REG_CNT_REPORTED,
      PLX_REG_CNT_REJECTED,
      PLX_REG_CNT_DROPPED,
      PLX_REG_CNT_PLOT_FULL,
      PLX_REG_CNT_INPUT_ERR
  };

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  logic [31:0] rdata;
  logic err;

  initial begin
    // reset and release
    repeat (3) @(posedge clk);
    if (pready !== 1'b0 || irq !== 1'b0) fail("pready or irq high in reset");
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    #1;
    if (pready !== 1'b1) fail("pready not high in the cycle after the unit reset");

    // identity and reset values
    expect_read(PLX_REG_ID, PLX_ID_VALUE);
    expect_read(PLX_REG_CTRL, 32'h0);
    expect_read(PLX_REG_STATUS, 32'h0);
    expect_read(PLX_REG_PARAM, PLOT_MAX);
    foreach (configs[i]) expect_read(configs[i].addr, configs[i].reset);
    expect_read(PLX_REG_IRQ_STATUS, 32'h0);
    expect_read(PLX_REG_IRQ_ENABLE, 32'h0);
    foreach (counters[i]) expect_read(counters[i], 32'h0);

    // range checks on the whole word
    foreach (configs[i]) begin
      expect_write(configs[i].addr, configs[i].high, 0);
      expect_read(configs[i].addr, configs[i].high);
      expect_write(configs[i].addr, configs[i].high + 1, 1);
      expect_write(configs[i].addr, configs[i].low | 32'h8000_0000, 1);
      expect_write(configs[i].addr, configs[i].low, 1, 4'h7);
      expect_read(configs[i].addr, configs[i].high);
      if (configs[i].low != 0) expect_write(configs[i].addr, configs[i].low - 1, 1);
      expect_write(configs[i].addr, configs[i].low, 0);
      expect_read(configs[i].addr, configs[i].low);
      expect_write(configs[i].addr, configs[i].reset, 0);
    end
    if (csr_gap_r != PLX_RST_GAP_R || csr_split_drop != PLX_RST_SPLIT_DROP ||
        csr_min_sweeps != PLX_RST_MIN_SWEEPS)
      fail("configuration outputs differ from the registers");

    // read-only, unmapped and misaligned addresses
    expect_write(PLX_REG_ID, 32'h0, 1);
    expect_write(PLX_REG_STATUS, 32'h0, 1);
    expect_write(PLX_REG_PARAM, 32'h0, 1);
    expect_write(PLX_REG_CNT_RECORDS, 32'h0, 1);
    expect_read(PLX_REG_ID, PLX_ID_VALUE);
    expect_read(12'h02C, 32'h0, 1);
    expect_read(12'h05C, 32'h0, 1);
    expect_read(12'h09C, 32'h0, 1);
    expect_read(12'hFFC, 32'h0, 1);
    expect_read(12'h001, 32'h0, 1);
    expect_write(12'h012, 32'h0, 1);
    expect_read(PLX_REG_GAP_R, 32'd1);

    // STATUS fields
    in_enabled = 1'b1;
    in_sweep   = 1'b1;
    in_discard = 1'b1;
    asc_open   = 13'd300;
    expect_read(PLX_REG_STATUS, 32'h0000_000D | (32'd300 << 16));
    in_sweep   = 1'b0;
    in_discard = 1'b0;
    asc_open   = '0;

    // ENABLE and FLUSH
    expect_write(PLX_REG_CTRL, 32'hFFFF_FFFD, 0);
    expect_read(PLX_REG_CTRL, 32'h1);
    if (!csr_enable) fail("ENABLE not driven");
    expect_write(PLX_REG_CTRL, 32'h3, 0);
    expect_read(PLX_REG_CTRL, 32'h3);
    expect_read(PLX_REG_STATUS, 32'h3);
    expect_write(PLX_REG_CTRL, 32'h1, 0);
    expect_read(PLX_REG_CTRL, 32'h3);
    pulse(asc_flush_done);
    expect_read(PLX_REG_CTRL, 32'h1);
    expect_read(PLX_REG_IRQ_STATUS, 32'h1 << PLX_IRQ_FLUSH_DONE);
    expect_write(PLX_REG_IRQ_STATUS, 32'hFFFF_FFFF, 0);
    expect_read(PLX_REG_IRQ_STATUS, 32'h0);

    // a FLUSH write in the cycle a flush ends is a new request
    expect_write(PLX_REG_CTRL, 32'h3, 0);
    fork
      expect_write(PLX_REG_CTRL, 32'h3, 0);
      begin
        @(negedge clk);
        @(negedge clk);
        asc_flush_done = 1'b1;
        @(negedge clk);
        asc_flush_done = 1'b0;
      end
    join
    expect_read(PLX_REG_CTRL, 32'h3);
    pulse(asc_flush_done);
    expect_read(PLX_REG_CTRL, 32'h1);
    expect_write(PLX_REG_IRQ_STATUS, 32'hFFFF_FFFF, 0);

    // a flush run for a cleared ENABLE shows in STATUS.FLUSHING alone
    pulse(in_flush);
    expect_read(PLX_REG_STATUS, 32'h3);
    expect_read(PLX_REG_CTRL, 32'h1);
    pulse(asc_flush_done);
    expect_read(PLX_REG_STATUS, 32'h1);
    expect_write(PLX_REG_IRQ_STATUS, 32'h1F, 0);

    // counters and their interrupt bits
    expect_write(PLX_REG_IRQ_ENABLE, 32'hFFFF_FFFF, 0);
    expect_read(PLX_REG_IRQ_ENABLE, 32'h1F);
    pulse(in_rec_ok);
    pulse(in_rec_ok);
    pulse(in_sweep_end);
    pulse(fin_reported);
    pulse(fin_rejected);
    pulse(asc_dropped);
    pulse(asc_plot_full);
    pulse(in_rec_err);
    expect_read(PLX_REG_CNT_RECORDS, 32'd2);
    expect_read(PLX_REG_CNT_SWEEPS, 32'd1);
    expect_read(PLX_REG_CNT_REPORTED, 32'd1);
    expect_read(PLX_REG_CNT_REJECTED, 32'd1);
    expect_read(PLX_REG_CNT_DROPPED, 32'd1);
    expect_read(PLX_REG_CNT_PLOT_FULL, 32'd1);
    expect_read(PLX_REG_CNT_INPUT_ERR, 32'd1);
    expect_read(PLX_REG_IRQ_STATUS, 32'h0F);
    if (!irq) fail("irq low with enabled sources set");

    // a clear meeting a new event leaves the bit set
    fork
      expect_write(PLX_REG_IRQ_STATUS, 32'h1F, 0);
      begin
        @(negedge clk);
        @(negedge clk);
        fin_reported = 1'b1;
        @(negedge clk);
        fin_reported = 1'b0;
      end
    join
    expect_read(PLX_REG_IRQ_STATUS, 32'h1 << PLX_IRQ_PLOT);
    expect_write(PLX_REG_IRQ_ENABLE, 32'h0, 0);
    @(posedge clk);
    #1;
    if (irq) fail("irq high with every source disabled");
    expect_write(PLX_REG_IRQ_STATUS, 32'h1F, 0);

    // a read in the cycle of an increment returns the value before it
    fork
      expect_read(PLX_REG_CNT_RECORDS, 32'd2);
      begin
        @(negedge clk);
        in_rec_ok = 1'b1;
        @(negedge clk);
        in_rec_ok = 1'b0;
      end
    join
    expect_read(PLX_REG_CNT_RECORDS, 32'd3);

    // a reset clears counters and configuration
    expect_write(PLX_REG_GAP_AZ, 32'd9, 0);
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    expect_read(PLX_REG_GAP_AZ, 32'd2);
    expect_read(PLX_REG_CNT_RECORDS, 32'd0);
    expect_read(PLX_REG_CTRL, 32'd0);

    $display("csr: PLOT_MAX %0d: %s", PLOT_MAX, errors == 0 ? "PASS" : "FAIL");
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $finish;
  end

endmodule
