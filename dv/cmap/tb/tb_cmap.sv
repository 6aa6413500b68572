// =============================================================================
// tb_cmap.sv : pk_cfar chained into pk_cmap over a memory model
// =============================================================================

module tb_cmap #(
    parameter int INSTANCES = 1
);

  import cmap_tb_pkg::*;

  localparam int WIN_MAX      = 48;
  localparam int BUF_DEPTH    = 4096;
  localparam int HALF_PERIOD  = 5;
  localparam int RESET_CYCLES = 16;
  localparam int QUIET_CYCLES = 2000;

  // ===========================================================================
  // Clock, reset and time base
  // ===========================================================================
  logic        clk;
  logic        rst_n;
  logic [63:0] timebase;
  longint      cycle;

  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  always @(posedge clk) begin
    timebase <= timebase + 64'd1;
    cycle    <= cycle + 1;
  end

  // ===========================================================================
  // Instances
  // ===========================================================================
  logic [31:0] lane_awaddr [2];
  logic [ 7:0] lane_awlen [2];
  logic [ 2:0] lane_awsize [2];
  logic [ 1:0] lane_awburst [2];
  logic        lane_awvalid [2];
  logic        lane_awready [2];
  logic [63:0] lane_wdata [2];
  logic [ 7:0] lane_wstrb [2];
  logic        lane_wlast [2];
  logic        lane_wvalid [2];
  logic        lane_wready [2];
  logic [ 1:0] lane_bresp [2];
  logic        lane_bvalid [2];
  logic        lane_bready [2];
  logic [31:0] lane_araddr [2];
  logic [ 7:0] lane_arlen [2];
  logic [ 2:0] lane_arsize [2];
  logic [ 1:0] lane_arburst [2];
  logic        lane_arvalid [2];
  logic        lane_arready [2];
  logic [63:0] lane_rdata [2];
  logic [ 1:0] lane_rresp [2];
  logic        lane_rlast [2];
  logic        lane_rvalid [2];
  logic        lane_rready [2];
  logic        cmap_rst_n [2];
  logic        cmap_done  [2];
  logic        lane_done  [2];
  int          lane_errors[2];
  logic        finish;
  int          log_fd;

  for (genvar i = 0; i < INSTANCES; i++) begin : g_lane
    tb_cmap_lane #(
        .INDEX    (i),
        .INSTANCES(INSTANCES),
        .WIN_MAX  (WIN_MAX),
        .BUF_DEPTH(BUF_DEPTH)
    ) u_lane (
        .clk          (clk),
        .rst_n        (rst_n),
        .timebase     (timebase),
        .cycle        (cycle),
        .log_fd       (log_fd),
        .finish       (finish),
        .cmap_rst_n   (cmap_rst_n[i]),
        .cmap_done    (cmap_done[i]),
        .lane_done    (lane_done[i]),
        .errors       (lane_errors[i]),
        .m_axi_awaddr (lane_awaddr[i]),
        .m_axi_awlen  (lane_awlen[i]),
        .m_axi_awsize (lane_awsize[i]),
        .m_axi_awburst(lane_awburst[i]),
        .m_axi_awvalid(lane_awvalid[i]),
        .m_axi_awready(lane_awready[i]),
        .m_axi_wdata  (lane_wdata[i]),
        .m_axi_wstrb  (lane_wstrb[i]),
        .m_axi_wlast  (lane_wlast[i]),
        .m_axi_wvalid (lane_wvalid[i]),
        .m_axi_wready (lane_wready[i]),
        .m_axi_bresp  (lane_bresp[i]),
        .m_axi_bvalid (lane_bvalid[i]),
        .m_axi_bready (lane_bready[i]),
        .m_axi_araddr (lane_araddr[i]),
        .m_axi_arlen  (lane_arlen[i]),
        .m_axi_arsize (lane_arsize[i]),
        .m_axi_arburst(lane_arburst[i]),
        .m_axi_arvalid(lane_arvalid[i]),
        .m_axi_arready(lane_arready[i]),
        .m_axi_rdata  (lane_rdata[i]),
        .m_axi_rresp  (lane_rresp[i]),
        .m_axi_rlast  (lane_rlast[i]),
        .m_axi_rvalid (lane_rvalid[i]),
        .m_axi_rready (lane_rready[i])
    );
  end

  // An absent second instance idles on the interconnect.
  if (INSTANCES == 1) begin : g_idle
    assign cmap_rst_n[1]   = 1'b0;
    assign cmap_done[1]    = 1'b1;
    assign lane_done[1]    = 1'b1;
    assign lane_errors[1]  = 0;
    assign lane_awvalid[1] = 1'b0;
    assign lane_wvalid[1]  = 1'b0;
    assign lane_arvalid[1] = 1'b0;
    assign lane_bready[1]  = 1'b0;
    assign lane_rready[1]  = 1'b0;
    assign lane_awaddr[1]  = '0;
    assign lane_awlen[1]   = '0;
    assign lane_awsize[1]  = '0;
    assign lane_awburst[1] = '0;
    assign lane_wdata[1]   = '0;
    assign lane_wstrb[1]   = '0;
    assign lane_wlast[1]   = 1'b0;
    assign lane_araddr[1]  = '0;
    assign lane_arlen[1]   = '0;
    assign lane_arsize[1]  = '0;
    assign lane_arburst[1] = '0;
  end

  // ===========================================================================
  // Memory
  // ===========================================================================
  // A single instance's memory port, the interconnect included, resets with
  // it. Two instances share the memory through the interconnect, whose port
  // for each resets with it.
  logic [31:0] mem_awaddr;
  logic [ 7:0] mem_awlen;
  logic [ 2:0] mem_awsize;
  logic [ 1:0] mem_awburst;
  logic        mem_awvalid;
  logic        mem_awready;
  logic [63:0] mem_wdata;
  logic [ 7:0] mem_wstrb;
  logic        mem_wlast;
  logic        mem_wvalid;
  logic        mem_wready;
  logic [ 1:0] mem_bresp;
  logic        mem_bvalid;
  logic        mem_bready;
  logic [31:0] mem_araddr;
  logic [ 7:0] mem_arlen;
  logic [ 2:0] mem_arsize;
  logic [ 1:0] mem_arburst;
  logic        mem_arvalid;
  logic        mem_arready;
  logic [63:0] mem_rdata;
  logic [ 1:0] mem_rresp;
  logic        mem_rlast;
  logic        mem_rvalid;
  logic        mem_rready;
  logic        mem_rst_n;

  assign mem_rst_n = INSTANCES == 1 ? cmap_rst_n[0] : rst_n;

  cmap_axi_ic u_ic (
      .clk          (clk),
      .rst_n        (mem_rst_n),
      .port_rst_n   (cmap_rst_n),
      .s_axi_awaddr (lane_awaddr),
      .s_axi_awlen  (lane_awlen),
      .s_axi_awsize (lane_awsize),
      .s_axi_awburst(lane_awburst),
      .s_axi_awvalid(lane_awvalid),
      .s_axi_awready(lane_awready),
      .s_axi_wdata  (lane_wdata),
      .s_axi_wstrb  (lane_wstrb),
      .s_axi_wlast  (lane_wlast),
      .s_axi_wvalid (lane_wvalid),
      .s_axi_wready (lane_wready),
      .s_axi_bresp  (lane_bresp),
      .s_axi_bvalid (lane_bvalid),
      .s_axi_bready (lane_bready),
      .s_axi_araddr (lane_araddr),
      .s_axi_arlen  (lane_arlen),
      .s_axi_arsize (lane_arsize),
      .s_axi_arburst(lane_arburst),
      .s_axi_arvalid(lane_arvalid),
      .s_axi_arready(lane_arready),
      .s_axi_rdata  (lane_rdata),
      .s_axi_rresp  (lane_rresp),
      .s_axi_rlast  (lane_rlast),
      .s_axi_rvalid (lane_rvalid),
      .s_axi_rready (lane_rready),
      .m_axi_awaddr (mem_awaddr),
      .m_axi_awlen  (mem_awlen),
      .m_axi_awsize (mem_awsize),
      .m_axi_awburst(mem_awburst),
      .m_axi_awvalid(mem_awvalid),
      .m_axi_awready(mem_awready),
      .m_axi_wdata  (mem_wdata),
      .m_axi_wstrb  (mem_wstrb),
      .m_axi_wlast  (mem_wlast),
      .m_axi_wvalid (mem_wvalid),
      .m_axi_wready (mem_wready),
      .m_axi_bresp  (mem_bresp),
      .m_axi_bvalid (mem_bvalid),
      .m_axi_bready (mem_bready),
      .m_axi_araddr (mem_araddr),
      .m_axi_arlen  (mem_arlen),
      .m_axi_arsize (mem_arsize),
      .m_axi_arburst(mem_arburst),
      .m_axi_arvalid(mem_arvalid),
      .m_axi_arready(mem_arready),
      .m_axi_rdata  (mem_rdata),
      .m_axi_rresp  (mem_rresp),
      .m_axi_rlast  (mem_rlast),
      .m_axi_rvalid (mem_rvalid),
      .m_axi_rready (mem_rready)
  );

  cmap_axi_mem u_mem (
      .clk          (clk),
      .rst_n        (mem_rst_n),
      .s_axi_awaddr (mem_awaddr),
      .s_axi_awlen  (mem_awlen),
      .s_axi_awsize (mem_awsize),
      .s_axi_awburst(mem_awburst),
      .s_axi_awvalid(mem_awvalid),
      .s_axi_awready(mem_awready),
      .s_axi_wdata  (mem_wdata),
      .s_axi_wstrb  (mem_wstrb),
      .s_axi_wlast  (mem_wlast),
      .s_axi_wvalid (mem_wvalid),
      .s_axi_wready (mem_wready),
      .s_axi_bresp  (mem_bresp),
      .s_axi_bvalid (mem_bvalid),
      .s_axi_bready (mem_bready),
      .s_axi_araddr (mem_araddr),
      .s_axi_arlen  (mem_arlen),
      .s_axi_arsize (mem_arsize),
      .s_axi_arburst(mem_arburst),
      .s_axi_arvalid(mem_arvalid),
      .s_axi_arready(mem_arready),
      .s_axi_rdata  (mem_rdata),
      .s_axi_rresp  (mem_rresp),
      .s_axi_rlast  (mem_rlast),
      .s_axi_rvalid (mem_rvalid),
      .s_axi_rready (mem_rready)
  );

  // ===========================================================================
  // Memory errors, in the instance's own lines
  // ===========================================================================
  function automatic void log_line(input int index, input string text);
    if (log_fd == 0) return;
    if (INSTANCES == 1) $fdisplay(log_fd, "%s", text);
    else $fdisplay(log_fd, "I%0d %s", index, text);
  endfunction

  always @(posedge clk) begin
    err_event_t ev;
    while (u_mem.events.size() != 0) begin
      ev = u_mem.events.pop_front();
      log_line(ev.port, $sformatf("E %0d %s %0d %0d", ev.cycle, ev.kind == "R" ? "R" : "W", ev.bin,
                                  int'(ev.resp)));
    end
  end

  for (genvar i = 0; i < INSTANCES; i++) begin : g_base
    always @(posedge clk) u_mem.set_base(i, g_lane[i].u_lane.base_now[31:0]);
  end

  // ===========================================================================
  // Run
  // ===========================================================================
  function automatic bit all_set(input logic flags[2]);
    return flags[0] && flags[1];
  endfunction

  function automatic bit memory_busy();
    return u_mem.reads.size() != 0 || u_mem.writes.size() != 0 || mem_awvalid || mem_arvalid ||
        mem_wvalid;
  endfunction

  always @(posedge clk) begin
    if (cycle == max_cycles) begin
      $display("TB FAIL test=cmap case=%s cycle limit %0d reached", case_name, max_cycles);
      $fatal(1, "cycle limit");
    end
  end

  string  case_name;
  string  log_name;
  longint max_cycles;

  initial begin
    string  case_dir;
    int     errors;
    longint quiet;

    rst_n    = 1'b1;
    #1 rst_n = 1'b0;
    cycle    = 0;
    timebase = 64'h0000_0150_0000_0000;
    finish   = 1'b0;
    log_fd   = 0;
    if (!$value$plusargs("case=%s", case_dir)) case_dir = "";
    case_name = case_dir;
    for (int i = 0; i < case_dir.len(); i++)
      if (case_dir.getc(i) == "/" && i + 1 < case_dir.len()) case_name = case_dir.substr(i + 1, case_dir.len() - 1);
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 64'd40_000_000;
    if ($value$plusargs("log=%s", log_name)) begin
      log_fd = $fopen(log_name, "w");
      if (log_fd == 0) begin
        $display("TB FAIL test=cmap case=%s cannot open %s", case_name, log_name);
        $fatal(1, "no log");
      end
    end

    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;

    while (!all_set(cmap_done)) @(posedge clk);
    quiet = 0;
    while (quiet < QUIET_CYCLES) begin
      @(posedge clk);
      quiet = memory_busy() ? 0 : quiet + 1;
    end
    finish = 1'b1;
    while (!all_set(lane_done)) @(posedge clk);

    if (log_fd != 0) $fclose(log_fd);

    errors = lane_errors[0] + lane_errors[1] + assert_failures;
    $display("TB %s test=cmap case=%s instances=%0d cycles=%0d resets=%0d/%0d unwritten_reads=%0d stale=%0d/%0d assertions=%0d errors=%0d",
             errors == 0 ? "PASS" : "FAIL", case_name, INSTANCES, cycle, g_lane[0].u_lane.resets,
             INSTANCES > 1 ? g_lane[INSTANCES-1].u_lane.resets : 0, u_mem.unwritten_reads,
             u_ic.stale_r_beats, u_ic.stale_b, assert_failures, errors);
    if (errors != 0) $fatal(1, "test failed");
    $finish;
  end

endmodule
