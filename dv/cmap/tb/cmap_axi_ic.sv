// =============================================================================
// cmap_axi_ic.sv : two AXI4 masters onto one in-order memory
// =============================================================================

module cmap_axi_ic (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        port_rst_n    [2],
    // master side, one port per instance
    input  logic [31:0] s_axi_awaddr  [2],
    input  logic [ 7:0] s_axi_awlen   [2],
    input  logic [ 2:0] s_axi_awsize  [2],
    input  logic [ 1:0] s_axi_awburst [2],
    input  logic        s_axi_awvalid [2],
    output logic        s_axi_awready [2],
    input  logic [63:0] s_axi_wdata   [2],
    input  logic [ 7:0] s_axi_wstrb   [2],
    input  logic        s_axi_wlast   [2],
    input  logic        s_axi_wvalid  [2],
    output logic        s_axi_wready  [2],
    output logic [ 1:0] s_axi_bresp   [2],
    output logic        s_axi_bvalid  [2],
    input  logic        s_axi_bready  [2],
    input  logic [31:0] s_axi_araddr  [2],
    input  logic [ 7:0] s_axi_arlen   [2],
    input  logic [ 2:0] s_axi_arsize  [2],
    input  logic [ 1:0] s_axi_arburst [2],
    input  logic        s_axi_arvalid [2],
    output logic        s_axi_arready [2],
    output logic [63:0] s_axi_rdata   [2],
    output logic [ 1:0] s_axi_rresp   [2],
    output logic        s_axi_rlast   [2],
    output logic        s_axi_rvalid  [2],
    input  logic        s_axi_rready  [2],
    // memory side
    output logic [31:0] m_axi_awaddr,
    output logic [ 7:0] m_axi_awlen,
    output logic [ 2:0] m_axi_awsize,
    output logic [ 1:0] m_axi_awburst,
    output logic        m_axi_awvalid,
    input  logic        m_axi_awready,
    output logic [63:0] m_axi_wdata,
    output logic [ 7:0] m_axi_wstrb,
    output logic        m_axi_wlast,
    output logic        m_axi_wvalid,
    input  logic        m_axi_wready,
    input  logic [ 1:0] m_axi_bresp,
    input  logic        m_axi_bvalid,
    output logic        m_axi_bready,
    output logic [31:0] m_axi_araddr,
    output logic [ 7:0] m_axi_arlen,
    output logic [ 2:0] m_axi_arsize,
    output logic [ 1:0] m_axi_arburst,
    output logic        m_axi_arvalid,
    input  logic        m_axi_arready,
    input  logic [63:0] m_axi_rdata,
    input  logic [ 1:0] m_axi_rresp,
    input  logic        m_axi_rlast,
    input  logic        m_axi_rvalid,
    output logic        m_axi_rready
);

  // A port's transactions carry the epoch of its reset count. Once the port
  // has been reset, the memory still finishes them, but their responses are
  // taken here and never reach the restarted master, and write data that the
  // master did not send goes out with no byte strobe.
  typedef struct {
    int         port;
    logic [7:0] epoch;
    int         len;
  } route_t;

  logic [7:0] epoch   [2];
  bit         in_reset[2];
  route_t     r_route [$];
  route_t     w_route [$];
  route_t     b_route [$];

  // ===========================================================================
  // Valids low while a port's rst_n is low
  // ===========================================================================
  for (genvar port = 0; port < 2; port++) begin : g_reset_idle
    a_reset_idle :
    assert property (@(posedge clk) !port_rst_n[port] |->
        !s_axi_arvalid[port] && !s_axi_awvalid[port] && !s_axi_wvalid[port])
    else begin
      cmap_tb_pkg::assert_failures++;
      $error("interconnect: port %0d valid high while its rst_n is low", port);
    end
  end

  // ===========================================================================
  // Address channels, one holding register each
  // ===========================================================================
  logic        ar_full;
  int          ar_port;
  logic [ 7:0] ar_epoch;
  int          ar_grant;
  bit          ar_turn;
  logic        aw_full;
  int          aw_port;
  logic [ 7:0] aw_epoch;
  int          aw_grant;
  bit          aw_turn;

  // round robin between the two ports
  always_comb begin
    ar_grant = -1;
    if (s_axi_arvalid[int'(ar_turn)]) ar_grant = int'(ar_turn);
    else if (s_axi_arvalid[int'(!ar_turn)]) ar_grant = int'(!ar_turn);
    aw_grant = -1;
    if (s_axi_awvalid[int'(aw_turn)]) aw_grant = int'(aw_turn);
    else if (s_axi_awvalid[int'(!aw_turn)]) aw_grant = int'(!aw_turn);
    for (int i = 0; i < 2; i++) begin
      s_axi_arready[i] = !ar_full && ar_grant == i;
      s_axi_awready[i] = !aw_full && aw_grant == i;
    end
  end

  // ===========================================================================
  // Response heads
  // ===========================================================================
  logic       r_head;
  int         r_port;
  logic [7:0] r_epoch;
  logic       w_head;
  int         w_port;
  logic [7:0] w_epoch;
  int         w_len;
  int         w_beat;
  logic       b_head;
  int         b_port;
  logic [7:0] b_epoch;
  logic       r_stale;
  logic       w_stale;
  logic       b_stale;

  always_comb begin
    r_stale = !port_rst_n[r_port] || epoch[r_port] != r_epoch;
    w_stale = !port_rst_n[w_port] || epoch[w_port] != w_epoch;
    b_stale = !port_rst_n[b_port] || epoch[b_port] != b_epoch;

    // read data
    m_axi_rready = r_head && (r_stale || s_axi_rready[r_port]);
    for (int i = 0; i < 2; i++) begin
      s_axi_rvalid[i] = m_axi_rvalid && r_head && !r_stale && r_port == i;
      s_axi_rdata[i]  = m_axi_rdata;
      s_axi_rresp[i]  = m_axi_rresp;
      s_axi_rlast[i]  = m_axi_rlast;
    end

    // write data, filled in for a port that was reset mid-burst
    if (!w_head) begin
      m_axi_wvalid = 1'b0;
      m_axi_wdata  = '0;
      m_axi_wstrb  = '0;
      m_axi_wlast  = 1'b0;
    end else if (w_stale) begin
      m_axi_wvalid = 1'b1;
      m_axi_wdata  = '0;
      m_axi_wstrb  = '0;
      m_axi_wlast  = w_beat == w_len;
    end else begin
      m_axi_wvalid = s_axi_wvalid[w_port];
      m_axi_wdata  = s_axi_wdata[w_port];
      m_axi_wstrb  = s_axi_wstrb[w_port];
      m_axi_wlast  = s_axi_wlast[w_port];
    end
    for (int i = 0; i < 2; i++) s_axi_wready[i] = w_head && !w_stale && w_port == i && m_axi_wready;

    // write responses
    m_axi_bready = b_head && (b_stale || s_axi_bready[b_port]);
    for (int i = 0; i < 2; i++) begin
      s_axi_bvalid[i] = m_axi_bvalid && b_head && !b_stale && b_port == i;
      s_axi_bresp[i]  = m_axi_bresp;
    end
  end

  // ===========================================================================
  // Routing state
  // ===========================================================================
  // Everything that the channel logic above reads changes by nonblocking
  // assignment only, so a master sampling at the same edge sees the old
  // values.
  int stale_r_beats = 0;
  int stale_b       = 0;
  int filled_w      = 0;

  always @(posedge clk or negedge rst_n) begin
    logic [7:0] epoch_next[2];
    logic       ar_next;
    logic       aw_next;
    int         beat_next;

    if (!rst_n) begin
      r_route.delete();
      w_route.delete();
      b_route.delete();
      for (int i = 0; i < 2; i++) begin
        epoch[i]    <= '0;
        in_reset[i] <= 1'b0;
      end
      ar_full       <= 1'b0;
      aw_full       <= 1'b0;
      ar_turn       <= 1'b0;
      aw_turn       <= 1'b0;
      ar_port       <= 0;
      aw_port       <= 0;
      ar_epoch      <= '0;
      aw_epoch      <= '0;
      w_beat        <= 0;
      r_head        <= 1'b0;
      w_head        <= 1'b0;
      b_head        <= 1'b0;
      r_port        <= 0;
      w_port        <= 0;
      b_port        <= 0;
      r_epoch       <= '0;
      w_epoch       <= '0;
      b_epoch       <= '0;
      w_len         <= 0;
      m_axi_arvalid <= 1'b0;
      m_axi_awvalid <= 1'b0;
    end else begin
      ar_next   = ar_full;
      aw_next   = aw_full;
      beat_next = w_beat;

      // responses and data leaving
      if (m_axi_rvalid && m_axi_rready) begin
        if (r_stale) stale_r_beats++;
        if (m_axi_rlast) void'(r_route.pop_front());
      end
      if (m_axi_wvalid && m_axi_wready) begin
        if (w_stale) filled_w++;
        if (m_axi_wlast) begin
          void'(w_route.pop_front());
          beat_next = 0;
        end else begin
          beat_next++;
        end
      end
      if (m_axi_bvalid && m_axi_bready) begin
        if (b_stale) stale_b++;
        void'(b_route.pop_front());
      end

      // addresses forwarded
      if (m_axi_arvalid && m_axi_arready) begin
        r_route.push_back('{port: ar_port, epoch: ar_epoch, len: int'(m_axi_arlen)});
        ar_next = 1'b0;
        m_axi_arvalid <= 1'b0;
      end
      if (m_axi_awvalid && m_axi_awready) begin
        w_route.push_back('{port: aw_port, epoch: aw_epoch, len: int'(m_axi_awlen)});
        b_route.push_back('{port: aw_port, epoch: aw_epoch, len: int'(m_axi_awlen)});
        aw_next = 1'b0;
        m_axi_awvalid <= 1'b0;
      end

      // addresses taken from the ports
      if (ar_grant >= 0 && s_axi_arready[ar_grant]) begin
        ar_next = 1'b1;
        ar_port  <= ar_grant;
        ar_epoch <= epoch[ar_grant];
        ar_turn  <= !ar_grant[0];
        m_axi_arvalid <= 1'b1;
        m_axi_araddr  <= s_axi_araddr[ar_grant];
        m_axi_arlen   <= s_axi_arlen[ar_grant];
        m_axi_arsize  <= s_axi_arsize[ar_grant];
        m_axi_arburst <= s_axi_arburst[ar_grant];
      end
      if (aw_grant >= 0 && s_axi_awready[aw_grant]) begin
        aw_next = 1'b1;
        aw_port  <= aw_grant;
        aw_epoch <= epoch[aw_grant];
        aw_turn  <= !aw_grant[0];
        m_axi_awvalid <= 1'b1;
        m_axi_awaddr  <= s_axi_awaddr[aw_grant];
        m_axi_awlen   <= s_axi_awlen[aw_grant];
        m_axi_awsize  <= s_axi_awsize[aw_grant];
        m_axi_awburst <= s_axi_awburst[aw_grant];
      end
      ar_full <= ar_next;
      aw_full <= aw_next;
      w_beat  <= beat_next;

      // a new epoch at each port reset
      for (int i = 0; i < 2; i++) begin
        epoch_next[i] = epoch[i];
        if (!port_rst_n[i] && !in_reset[i]) epoch_next[i] = epoch[i] + 8'd1;
        epoch[i]    <= epoch_next[i];
        in_reset[i] <= !port_rst_n[i];
      end

      // heads of the routes for the next cycle
      r_head <= r_route.size() != 0;
      if (r_route.size() != 0) begin
        r_port  <= r_route[0].port;
        r_epoch <= r_route[0].epoch;
      end
      w_head <= w_route.size() != 0;
      if (w_route.size() != 0) begin
        w_port  <= w_route[0].port;
        w_epoch <= w_route[0].epoch;
        w_len   <= w_route[0].len;
      end
      b_head <= b_route.size() != 0;
      if (b_route.size() != 0) begin
        b_port  <= b_route[0].port;
        b_epoch <= b_route[0].epoch;
      end
    end
  end

endmodule
