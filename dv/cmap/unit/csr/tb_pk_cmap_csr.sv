// =============================================================================
// tb_pk_cmap_csr.sv : pk_cmap_csr unit testbench
// =============================================================================

module tb;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic        psel = 1'b0;
  logic        penable = 1'b0;
  logic        pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [ 3:0] pstrb = '0;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        csr_enable;
  logic        csr_clear;
  logic [31:0] csr_base;
  logic [ 2:0] csr_rs;
  logic [ 3:0] csr_ab;
  logic [ 2:0] csr_k;
  logic [ 7:0] csr_learn;
  logic [15:0] csr_offset;
  logic [ 3:0] csr_axcache;
  logic [ 2:0] csr_axprot;
  logic [ 4:0] status = '0;
  logic [10:0] events = '0;
  logic        irq;

  pk_cmap_csr dut (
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
      .csr_clear     (csr_clear),
      .csr_base      (csr_base),
      .csr_rs        (csr_rs),
      .csr_ab        (csr_ab),
      .csr_k         (csr_k),
      .csr_learn     (csr_learn),
      .csr_offset    (csr_offset),
      .csr_axcache   (csr_axcache),
      .csr_axprot    (csr_axprot),
      .st_enabled    (status[0]),
      .st_visit      (status[1]),
      .st_upd_busy   (status[2]),
      .st_axi_busy   (status[3]),
      .st_clearing   (status[4]),
      .ev_group      (events[0]),
      .ev_mapped     (events[1]),
      .ev_unmapped   (events[2]),
      .ev_not_acc    (events[3]),
      .ev_visit      (events[4]),
      .ev_row_written(events[5]),
      .ev_read_err   (events[6]),
      .ev_write_err  (events[7]),
      .ev_oversize   (events[8]),
      .ev_flagged    (events[9]),
      .ev_acc_held   (events[10]),
      .irq           (irq)
  );

  tb_cycle_limit u_cycle_limit (.clk(clk));

  // ---------------------------------------------------------------------------
  // APB host
  // ---------------------------------------------------------------------------
  int errors = 0;

  task automatic fail(string text);
    errors++;
    $display("TB FAIL test=cmap_csr %s", text);
  endtask

  // The setup phase starts at a falling edge, and the access completes at
  // the second rising edge after it. pulse_setup and pulse_access raise
  // events in the setup or the access cycle.
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic err,
                     input logic [10:0] pulse_setup = '0, input logic [10:0] pulse_access = '0);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    pstrb   = write ? strb : 4'h0;
    events  = pulse_setup;
    @(negedge clk);
    penable = 1'b1;
    events  = pulse_access;
    @(posedge clk);
    if (!pready) fail("pready low in an access phase");
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    events  = '0;
  endtask

  task automatic write_expect(input logic [11:0] addr, input logic [31:0] data, input bit err_exp,
                              input logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    logic err;
    apb(1'b1, addr, data, strb, rdata, err);
    if (err !== err_exp)
      fail($sformatf("write %03h <= %08h pslverr %0b, expected %0b", addr, data, err, err_exp));
  endtask

  task automatic read_expect(input logic [11:0] addr, input logic [31:0] data_exp,
                             input bit err_exp = 1'b0);
    logic [31:0] rdata;
    logic err;
    apb(1'b0, addr, 32'h0, 4'h0, rdata, err);
    if (rdata !== data_exp || err !== err_exp)
      fail($sformatf("read %03h = %08h err %0b, expected %08h err %0b", addr, rdata, err,
                     data_exp, err_exp));
  endtask

  // ---------------------------------------------------------------------------
  // CLEAR pulses
  // ---------------------------------------------------------------------------
  int clear_pulses = 0;

  always @(posedge clk) if (csr_clear) clear_pulses++;

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  localparam logic [11:0] ID = 12'h000, CTRL = 12'h004, STATUS = 12'h008, BASE = 12'h00C;
  localparam logic [11:0] GEOM = 12'h010, UPDATE = 12'h014, OFFSET = 12'h018, ATTR = 12'h01C;
  localparam logic [11:0] IRQ_STATUS = 12'h060, IRQ_ENABLE = 12'h064, CNT = 12'h080;

  initial begin
    logic [31:0] rdata;
    logic err;
    u_cycle_limit.arm("cmap_csr", 5000);

    // an access set up in reset completes in the first cycle after it
    repeat (3) @(negedge clk);
    if (pready || irq) fail("pready or irq high in reset");
    psel  = 1'b1;
    paddr = ID;
    @(negedge clk);
    penable = 1'b1;
    rst_n   = 1'b1;
    @(posedge clk);
    if (!pready || prdata !== 32'h504B_434D || pslverr)
      fail("ID read in the first cycle after reset");
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;

    // reset values
    read_expect(ID, 32'h504B_434D);
    read_expect(CTRL, 32'h0);
    read_expect(STATUS, 32'h0);
    read_expect(BASE, 32'h0);
    read_expect(GEOM, 32'h0000_0802);
    read_expect(UPDATE, 32'h0000_0403);
    read_expect(OFFSET, 32'h0000_0C00);
    read_expect(ATTR, 32'h0000_0003);
    read_expect(IRQ_STATUS, 32'h0);
    read_expect(IRQ_ENABLE, 32'h0);
    for (int i = 0; i < 11; i++) read_expect(CNT + 12'(4 * i), 32'h0);

    // unmapped, unaligned and read-only
    read_expect(12'h020, 32'h0, 1'b1);
    read_expect(12'h005, 32'h0, 1'b1);
    read_expect(12'h0AC, 32'h0, 1'b1);
    write_expect(ID, 32'h1, 1'b1);
    write_expect(STATUS, 32'h1, 1'b1);
    write_expect(CNT, 32'h1, 1'b1);
    write_expect(OFFSET, 32'h1234, 1'b1, 4'h7);
    read_expect(OFFSET, 32'h0000_0C00);

    // range checks, each refused write changing nothing
    write_expect(GEOM, 32'h0000_0805, 1'b1);  // RS 5
    write_expect(GEOM, 32'h0000_0302, 1'b1);  // AB 3
    write_expect(GEOM, 32'h0000_0B02, 1'b1);  // AB 11
    write_expect(GEOM, 32'h0001_0802, 1'b1);  // bit outside the fields
    write_expect(GEOM, 32'h0000_0A04, 1'b0);
    read_expect(GEOM, 32'h0000_0A04);
    write_expect(UPDATE, 32'h0000_0007, 1'b1);  // LEARN 0
    write_expect(UPDATE, 32'h0000_FF0F, 1'b1);
    write_expect(UPDATE, 32'h0000_FF07, 1'b0);
    read_expect(UPDATE, 32'h0000_FF07);
    write_expect(OFFSET, 32'h0001_0000, 1'b1);
    write_expect(OFFSET, 32'h0000_FFFF, 1'b0);
    write_expect(ATTR, 32'h0000_0004, 1'b1);  // allocate without modifiable
    write_expect(ATTR, 32'h0000_0009, 1'b1);
    write_expect(ATTR, 32'h0000_0080, 1'b1);
    write_expect(ATTR, 32'h0000_007F, 1'b0);
    read_expect(ATTR, 32'h0000_007F);
    write_expect(BASE, 32'h0000_1800, 1'b1);

    // BASE against every AB: the map of 2^AB rows of 2 KiB must end at or
    // below 2^32, so the last legal base is 2^32 - 2^(AB + 11)
    for (int ab = 4; ab <= 10; ab++) begin
      logic [31:0] last_base;
      last_base = 32'(64'h1_0000_0000 - (64'd1 << (ab + 11)));
      write_expect(BASE, 32'h0, 1'b0);
      write_expect(GEOM, {20'h0, 4'(ab), 8'h00}, 1'b0);
      write_expect(BASE, last_base, 1'b0);
      write_expect(BASE, last_base + 32'h1000, 1'b1);
      write_expect(BASE, last_base - 32'h1000, 1'b0);
      write_expect(BASE, 32'hFFFF_F000, 1'b1);
    end
    write_expect(BASE, 32'h0, 1'b0);
    write_expect(GEOM, 32'h0000_0A04, 1'b0);

    // BASE against AB 10: the last legal base ends the map at 2^32
    write_expect(BASE, 32'hFFE0_0000, 1'b0);
    write_expect(BASE, 32'hFFE0_1000, 1'b1);
    read_expect(BASE, 32'hFFE0_0000);
    write_expect(GEOM, 32'h0000_0B00, 1'b1);
    write_expect(GEOM, 32'h0000_0900, 1'b0);  // a smaller map always fits
    write_expect(BASE, 32'hFFF0_0000, 1'b0);
    write_expect(GEOM, 32'h0000_0A00, 1'b1);  // a larger one is checked against BASE
    read_expect(GEOM, 32'h0000_0900);
    if (csr_base !== 32'hFFF0_0000 || csr_ab !== 4'd9 || csr_k !== 3'd7 || csr_learn !== 8'hFF ||
        csr_offset !== 16'hFFFF || csr_axcache !== 4'hF || csr_axprot !== 3'h7)
      fail("configuration outputs differ from the registers");

    // CTRL: ENABLE holds, CLEAR is one pulse and reads 0
    clear_pulses = 0;
    write_expect(CTRL, 32'hFFFF_FFFF, 1'b0);
    if (!csr_enable) fail("ENABLE not set");
    read_expect(CTRL, 32'h1);
    read_expect(STATUS, 32'h0);
    status = 5'h1F;
    read_expect(STATUS, 32'h1F);
    status = 5'h00;
    write_expect(CTRL, 32'h0, 1'b0);
    if (csr_enable || clear_pulses != 1) fail($sformatf("%0d CLEAR pulses", clear_pulses));

    // counters: an event in a read's setup cycle is not seen by that read
    for (int i = 0; i < 11; i++) begin
      apb(1'b0, CNT + 12'(4 * i), 32'h0, 4'h0, rdata, err, 11'(1 << i), 11'(1 << i));
      if (rdata !== 32'h0) fail($sformatf("counter %0d read %0d with its first event", i, rdata));
      read_expect(CNT + 12'(4 * i), 32'd2);
    end

    // interrupt: an event in the access cycle of its clearing write wins
    read_expect(IRQ_STATUS, 32'hF);
    if (irq) fail("irq with every source disabled");
    write_expect(IRQ_ENABLE, 32'hFFFF_FFFF, 1'b0);
    read_expect(IRQ_ENABLE, 32'hF);
    @(negedge clk);
    if (!irq) fail("irq low with sources set and enabled");
    apb(1'b1, IRQ_STATUS, 32'hF, 4'hF, rdata, err, '0, 11'h040);
    read_expect(IRQ_STATUS, 32'h1);
    write_expect(IRQ_STATUS, 32'h1, 1'b0);
    read_expect(IRQ_STATUS, 32'h0);
    @(negedge clk);
    if (irq) fail("irq high after every source was cleared");
    apb(1'b0, ID, 32'h0, 4'h0, rdata, err, 11'h100, '0);
    read_expect(IRQ_STATUS, 32'h4);
    if (!irq) fail("irq low after OVERSIZE");
    write_expect(IRQ_ENABLE, 32'h0, 1'b0);
    @(negedge clk);
    if (irq) fail("irq high with its source disabled");

    // reset in mid-traffic clears everything
    @(negedge clk);
    psel   = 1'b1;
    pwrite = 1'b0;
    paddr  = CNT;
    rst_n  = 1'b0;
    @(negedge clk);
    if (pready || irq || csr_enable) fail("outputs active in reset");
    penable = 1'b1;
    rst_n   = 1'b1;
    @(posedge clk);
    if (prdata !== 32'h0 || pslverr) fail("counter not cleared by reset");
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    read_expect(GEOM, 32'h0000_0802);
    read_expect(IRQ_STATUS, 32'h0);

    if (errors == 0) $display("TB PASS cmap_csr");
    else $display("TB FAIL cmap_csr, %0d errors", errors);
    if (errors != 0) $fatal(1, "cmap_csr failed");
    $finish;
  end

endmodule
