// =============================================================================
// tb_cmap_axi.sv : self-test of the memory model and interconnect
// =============================================================================

module tb_cmap_axi;

  import cmap_tb_pkg::*;

  localparam int HALF_PERIOD = 5;
  localparam int ROW_FIRST_0 = 16;
  localparam int ROW_FIRST_1 = 1024;
  localparam int ROWS        = 8;

  logic   clk;
  logic   rst_n;
  logic   stub_rst_n[2];
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // ===========================================================================
  // Master ports
  // ===========================================================================
  logic [31:0] awaddr [2];
  logic [ 7:0] awlen  [2];
  logic [ 2:0] awsize [2];
  logic [ 1:0] awburst[2];
  logic        awvalid[2];
  logic        awready[2];
  logic [63:0] wdata  [2];
  logic [ 7:0] wstrb  [2];
  logic        wlast  [2];
  logic        wvalid [2];
  logic        wready [2];
  logic [ 1:0] bresp  [2];
  logic        bvalid [2];
  logic        bready [2];
  logic [31:0] araddr [2];
  logic [ 7:0] arlen  [2];
  logic [ 2:0] arsize [2];
  logic [ 1:0] arburst[2];
  logic        arvalid[2];
  logic        arready[2];
  logic [63:0] rdata  [2];
  logic [ 1:0] rresp  [2];
  logic        rlast  [2];
  logic        rvalid [2];
  logic        rready [2];

  for (genvar i = 0; i < 2; i++) begin : g_port
    cmap_axi_stub #(
        .NAME     (i == 0 ? "stub0" : "stub1"),
        .ROW_FIRST(i == 0 ? ROW_FIRST_0 : ROW_FIRST_1),
        .ROWS     (ROWS)
    ) u_stub (
        .clk          (clk),
        .rst_n        (stub_rst_n[i]),
        .m_axi_awaddr (awaddr[i]),
        .m_axi_awlen  (awlen[i]),
        .m_axi_awsize (awsize[i]),
        .m_axi_awburst(awburst[i]),
        .m_axi_awvalid(awvalid[i]),
        .m_axi_awready(awready[i]),
        .m_axi_wdata  (wdata[i]),
        .m_axi_wstrb  (wstrb[i]),
        .m_axi_wlast  (wlast[i]),
        .m_axi_wvalid (wvalid[i]),
        .m_axi_wready (wready[i]),
        .m_axi_bresp  (bresp[i]),
        .m_axi_bvalid (bvalid[i]),
        .m_axi_bready (bready[i]),
        .m_axi_araddr (araddr[i]),
        .m_axi_arlen  (arlen[i]),
        .m_axi_arsize (arsize[i]),
        .m_axi_arburst(arburst[i]),
        .m_axi_arvalid(arvalid[i]),
        .m_axi_arready(arready[i]),
        .m_axi_rdata  (rdata[i]),
        .m_axi_rresp  (rresp[i]),
        .m_axi_rlast  (rlast[i]),
        .m_axi_rvalid (rvalid[i]),
        .m_axi_rready (rready[i])
    );

    cmap_axi_chk #(
        .NAME   (i == 0 ? "port0" : "port1"),
        .RELEASE(0)
    ) u_chk (
        .clk    (clk),
        .rst_n  (stub_rst_n[i]),
        .awaddr (awaddr[i]),
        .awlen  (awlen[i]),
        .awsize (awsize[i]),
        .awburst(awburst[i]),
        .awcache(4'b0011),
        .awprot (3'b000),
        .awvalid(awvalid[i]),
        .awready(awready[i]),
        .wdata  (wdata[i]),
        .wstrb  (wstrb[i]),
        .wlast  (wlast[i]),
        .wvalid (wvalid[i]),
        .wready (wready[i]),
        .bresp  (bresp[i]),
        .bvalid (bvalid[i]),
        .bready (bready[i]),
        .araddr (araddr[i]),
        .arlen  (arlen[i]),
        .arsize (arsize[i]),
        .arburst(arburst[i]),
        .arcache(4'b0011),
        .arprot (3'b000),
        .arvalid(arvalid[i]),
        .arready(arready[i]),
        .rdata  (rdata[i]),
        .rresp  (rresp[i]),
        .rlast  (rlast[i]),
        .rvalid (rvalid[i]),
        .rready (rready[i])
    );
  end

  // ===========================================================================
  // Interconnect and memory
  // ===========================================================================
  // With +test=single port 0 goes straight to the memory, whose port then
  // resets with the stub. Port 1 idles.
  bit          shared;
  logic        mem_rst_n;
  logic [31:0] m_awaddr;
  logic [ 7:0] m_awlen;
  logic [ 2:0] m_awsize;
  logic [ 1:0] m_awburst;
  logic        m_awvalid;
  logic        m_awready;
  logic [63:0] m_wdata;
  logic [ 7:0] m_wstrb;
  logic        m_wlast;
  logic        m_wvalid;
  logic        m_wready;
  logic [ 1:0] m_bresp;
  logic        m_bvalid;
  logic        m_bready;
  logic [31:0] m_araddr;
  logic [ 7:0] m_arlen;
  logic [ 2:0] m_arsize;
  logic [ 1:0] m_arburst;
  logic        m_arvalid;
  logic        m_arready;
  logic [63:0] m_rdata;
  logic [ 1:0] m_rresp;
  logic        m_rlast;
  logic        m_rvalid;
  logic        m_rready;

  logic [31:0] ic_awaddr;
  logic [ 7:0] ic_awlen;
  logic [ 2:0] ic_awsize;
  logic [ 1:0] ic_awburst;
  logic        ic_awvalid;
  logic [63:0] ic_wdata;
  logic [ 7:0] ic_wstrb;
  logic        ic_wlast;
  logic        ic_wvalid;
  logic        ic_bready;
  logic [31:0] ic_araddr;
  logic [ 7:0] ic_arlen;
  logic [ 2:0] ic_arsize;
  logic [ 1:0] ic_arburst;
  logic        ic_arvalid;
  logic        ic_rready;
  logic        ic_awready [2];
  logic        ic_wready  [2];
  logic [ 1:0] ic_bresp   [2];
  logic        ic_bvalid  [2];
  logic        ic_arready [2];
  logic [63:0] ic_rdata   [2];
  logic [ 1:0] ic_rresp   [2];
  logic        ic_rlast   [2];
  logic        ic_rvalid  [2];
  logic        port_rst_n [2];

  assign port_rst_n[0] = shared ? stub_rst_n[0] : 1'b1;
  assign port_rst_n[1] = stub_rst_n[1];

  cmap_axi_ic u_ic (
      .clk          (clk),
      .rst_n        (rst_n),
      .port_rst_n   (port_rst_n),
      .s_axi_awaddr (awaddr),
      .s_axi_awlen  (awlen),
      .s_axi_awsize (awsize),
      .s_axi_awburst(awburst),
      .s_axi_awvalid(awvalid),
      .s_axi_awready(ic_awready),
      .s_axi_wdata  (wdata),
      .s_axi_wstrb  (wstrb),
      .s_axi_wlast  (wlast),
      .s_axi_wvalid (wvalid),
      .s_axi_wready (ic_wready),
      .s_axi_bresp  (ic_bresp),
      .s_axi_bvalid (ic_bvalid),
      .s_axi_bready (bready),
      .s_axi_araddr (araddr),
      .s_axi_arlen  (arlen),
      .s_axi_arsize (arsize),
      .s_axi_arburst(arburst),
      .s_axi_arvalid(arvalid),
      .s_axi_arready(ic_arready),
      .s_axi_rdata  (ic_rdata),
      .s_axi_rresp  (ic_rresp),
      .s_axi_rlast  (ic_rlast),
      .s_axi_rvalid (ic_rvalid),
      .s_axi_rready (rready),
      .m_axi_awaddr (ic_awaddr),
      .m_axi_awlen  (ic_awlen),
      .m_axi_awsize (ic_awsize),
      .m_axi_awburst(ic_awburst),
      .m_axi_awvalid(ic_awvalid),
      .m_axi_awready(m_awready),
      .m_axi_wdata  (ic_wdata),
      .m_axi_wstrb  (ic_wstrb),
      .m_axi_wlast  (ic_wlast),
      .m_axi_wvalid (ic_wvalid),
      .m_axi_wready (m_wready),
      .m_axi_bresp  (m_bresp),
      .m_axi_bvalid (m_bvalid),
      .m_axi_bready (ic_bready),
      .m_axi_araddr (ic_araddr),
      .m_axi_arlen  (ic_arlen),
      .m_axi_arsize (ic_arsize),
      .m_axi_arburst(ic_arburst),
      .m_axi_arvalid(ic_arvalid),
      .m_axi_arready(m_arready),
      .m_axi_rdata  (m_rdata),
      .m_axi_rresp  (m_rresp),
      .m_axi_rlast  (m_rlast),
      .m_axi_rvalid (m_rvalid),
      .m_axi_rready (ic_rready)
  );

  always_comb begin
    if (shared) begin
      m_awaddr  = ic_awaddr;
      m_awlen   = ic_awlen;
      m_awsize  = ic_awsize;
      m_awburst = ic_awburst;
      m_awvalid = ic_awvalid;
      m_wdata   = ic_wdata;
      m_wstrb   = ic_wstrb;
      m_wlast   = ic_wlast;
      m_wvalid  = ic_wvalid;
      m_bready  = ic_bready;
      m_araddr  = ic_araddr;
      m_arlen   = ic_arlen;
      m_arsize  = ic_arsize;
      m_arburst = ic_arburst;
      m_arvalid = ic_arvalid;
      m_rready  = ic_rready;
    end else begin
      m_awaddr  = awaddr[0];
      m_awlen   = awlen[0];
      m_awsize  = awsize[0];
      m_awburst = awburst[0];
      m_awvalid = awvalid[0];
      m_wdata   = wdata[0];
      m_wstrb   = wstrb[0];
      m_wlast   = wlast[0];
      m_wvalid  = wvalid[0];
      m_bready  = bready[0];
      m_araddr  = araddr[0];
      m_arlen   = arlen[0];
      m_arsize  = arsize[0];
      m_arburst = arburst[0];
      m_arvalid = arvalid[0];
      m_rready  = rready[0];
    end
    for (int i = 0; i < 2; i++) begin
      awready[i] = ic_awready[i];
      wready[i]  = ic_wready[i];
      bresp[i]   = ic_bresp[i];
      bvalid[i]  = ic_bvalid[i];
      arready[i] = ic_arready[i];
      rdata[i]   = ic_rdata[i];
      rresp[i]   = ic_rresp[i];
      rlast[i]   = ic_rlast[i];
      rvalid[i]  = ic_rvalid[i];
    end
    if (!shared) begin
      awready[0] = m_awready;
      wready[0]  = m_wready;
      bresp[0]   = m_bresp;
      bvalid[0]  = m_bvalid;
      arready[0] = m_arready;
      rdata[0]   = m_rdata;
      rresp[0]   = m_rresp;
      rlast[0]   = m_rlast;
      rvalid[0]  = m_rvalid;
    end
  end

  assign mem_rst_n = shared ? rst_n : stub_rst_n[0];

  cmap_axi_mem u_mem (
      .clk          (clk),
      .rst_n        (mem_rst_n),
      .s_axi_awaddr (m_awaddr),
      .s_axi_awlen  (m_awlen),
      .s_axi_awsize (m_awsize),
      .s_axi_awburst(m_awburst),
      .s_axi_awvalid(m_awvalid),
      .s_axi_awready(m_awready),
      .s_axi_wdata  (m_wdata),
      .s_axi_wstrb  (m_wstrb),
      .s_axi_wlast  (m_wlast),
      .s_axi_wvalid (m_wvalid),
      .s_axi_wready (m_wready),
      .s_axi_bresp  (m_bresp),
      .s_axi_bvalid (m_bvalid),
      .s_axi_bready (m_bready),
      .s_axi_araddr (m_araddr),
      .s_axi_arlen  (m_arlen),
      .s_axi_arsize (m_arsize),
      .s_axi_arburst(m_arburst),
      .s_axi_arvalid(m_arvalid),
      .s_axi_arready(m_arready),
      .s_axi_rdata  (m_rdata),
      .s_axi_rresp  (m_rresp),
      .s_axi_rlast  (m_rlast),
      .s_axi_rvalid (m_rvalid),
      .s_axi_rready (m_rready)
  );

  // ===========================================================================
  // Run
  // ===========================================================================
  int     errors;
  int     seed;
  int     bursts;
  int     resets;
  int     cut_bursts;
  longint max_cycles;

  function automatic void fail(input string msg);
    errors++;
    $error("%s", msg);
  endfunction

  always @(posedge clk) begin
    if (cycle == max_cycles) begin
      $display("TB FAIL test=axi cycle limit %0d reached", max_cycles);
      $fatal(1, "cycle limit");
    end
  end

  // Resets of the port under test, at random points in its traffic
  task automatic reset_port(input int port, input logic [63:0] state_in);
    logic [63:0] state;
    state = state_in;
    for (int k = 0; k < resets; k++) begin
      repeat (draw_between(state, 2000, 6000)) @(posedge clk);
      if (port == 0 ? g_port[0].u_stub.writes.size() != 0 : g_port[1].u_stub.writes.size() != 0) cut_bursts++;
      @(negedge clk);
      stub_rst_n[port] = 1'b0;
      repeat (draw_between(state, 1, 20)) @(posedge clk);
      @(negedge clk);
      stub_rst_n[port] = 1'b1;
    end
  endtask

  initial begin
    string       test;
    int          lat_min;
    int          lat_max;
    int          ready_pct;
    int          port;
    logic [63:0] state;

    rst_n = 1'b0;
    stub_rst_n[0] = 1'b0;
    stub_rst_n[1] = 1'b0;
    cycle  = 0;
    errors = 0;
    cut_bursts = 0;
    if (!$value$plusargs("test=%s", test)) test = "shared";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("lat_min=%d", lat_min)) lat_min = 1;
    if (!$value$plusargs("lat_max=%d", lat_max)) lat_max = 200;
    if (!$value$plusargs("ready_pct=%d", ready_pct)) ready_pct = 60;
    if (!$value$plusargs("bursts=%d", bursts)) bursts = 2000;
    if (!$value$plusargs("resets=%d", resets)) resets = 3;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 64'd5_000_000;
    shared = test == "shared";
    port   = shared ? 1 : 0;

    u_mem.configure(lat_min, lat_max, ready_pct, seed);
    u_mem.set_base(0, 32'(ROW_FIRST_0 * ROW_BYTES));
    u_mem.set_base(1, 32'(ROW_FIRST_1 * ROW_BYTES));
    u_mem.add_rule("R", 0, 2, 0, 0, RESP_SLVERR);
    u_mem.add_rule("R", 0, 5, 1, 3, RESP_DECERR);
    u_mem.add_rule("W", 0, 3, 0, 0, RESP_SLVERR);
    u_mem.add_rule("W", 0, 6, 2, 0, RESP_DECERR);
    if (shared) begin
      u_mem.add_rule("R", 1, 1, 0, 0, RESP_DECERR);
      u_mem.add_rule("W", 1, 4, 1, 0, RESP_SLVERR);
    end
    g_port[0].u_stub.start(bursts, ready_pct, seed);
    g_port[1].u_stub.start(shared ? bursts : 0, ready_pct, seed + 1000);

    repeat (8) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    stub_rst_n[0] = 1'b1;
    stub_rst_n[1] = 1'b1;

    state = seed_state(seed, 21);
    fork
      reset_port(port, state);
    join_none
    while (!(g_port[0].u_stub.done() && g_port[1].u_stub.done() && cycle > 40000)) @(posedge clk);
    repeat (lat_max + 100) @(posedge clk);

    if (g_port[0].u_stub.mismatches + g_port[1].u_stub.mismatches != 0) fail("read data differs from what was written");
    if (g_port[0].u_stub.unexpected + g_port[1].u_stub.unexpected != 0) fail("response with nothing outstanding");
    if (g_port[0].u_stub.words_checked == 0) fail("no word was read back");
    if (u_mem.events.size() == 0) fail("no error was injected");
    if (resets != 0 && cut_bursts == 0) fail("no reset met a write burst in flight");
    if (shared && resets != 0 && u_ic.stale_r_beats + u_ic.stale_b == 0) fail("no stale response was dropped");
    if (u_mem.unwritten_reads == 0) fail("no read of unwritten memory");
    if (assert_failures != 0) fail($sformatf("%0d assertions failed", assert_failures));

    $display("TB %s test=axi-%s seed=%0d cycles=%0d words=%0d/%0d reads=%0d/%0d errors_injected=%0d seen=%0d/%0d resets=%0d cut_bursts=%0d stale_r=%0d stale_b=%0d filled_w=%0d peak=%0d/%0d",
             errors == 0 ? "PASS" : "FAIL", test, seed, cycle, g_port[0].u_stub.words_checked,
             g_port[1].u_stub.words_checked, g_port[0].u_stub.reads_checked, g_port[1].u_stub.reads_checked,
             u_mem.events.size(), g_port[0].u_stub.error_resps, g_port[1].u_stub.error_resps, resets,
             cut_bursts, u_ic.stale_r_beats, u_ic.stale_b, u_ic.filled_w, u_mem.peak_reads,
             u_mem.peak_writes);
    if (errors != 0) $fatal(1, "test failed");
    $finish;
  end

endmodule
