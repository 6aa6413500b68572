// =============================================================================
// pk_cmap_axi_chk.sv : clutter map AXI4 master protocol assertions
// =============================================================================

module pk_cmap_axi_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        rd_cmd_valid,
    input logic        rd_cmd_ready,
    input logic [31:0] rd_cmd_addr,
    input logic [ 8:0] rd_cmd_beats,
    input logic        rd_beat_valid,
    input logic        rd_done,
    input logic        wr_cmd_valid,
    input logic        wr_cmd_ready,
    input logic [31:0] wr_cmd_addr,
    input logic [ 8:0] wr_cmd_beats,
    input logic        wr_fetch_valid,
    input logic        wr_fetch_ready,
    input logic        wr_done,
    input logic        axi_busy,
    input logic [31:0] m_axi_awaddr,
    input logic [ 7:0] m_axi_awlen,
    input logic [ 2:0] m_axi_awsize,
    input logic [ 1:0] m_axi_awburst,
    input logic [ 3:0] m_axi_awcache,
    input logic [ 2:0] m_axi_awprot,
    input logic        m_axi_awvalid,
    input logic        m_axi_awready,
    input logic [63:0] m_axi_wdata,
    input logic [ 7:0] m_axi_wstrb,
    input logic        m_axi_wlast,
    input logic        m_axi_wvalid,
    input logic        m_axi_wready,
    input logic        m_axi_bvalid,
    input logic        m_axi_bready,
    input logic [31:0] m_axi_araddr,
    input logic [ 7:0] m_axi_arlen,
    input logic [ 2:0] m_axi_arsize,
    input logic [ 1:0] m_axi_arburst,
    input logic [ 3:0] m_axi_arcache,
    input logic [ 2:0] m_axi_arprot,
    input logic        m_axi_arvalid,
    input logic        m_axi_arready,
    input logic        m_axi_rlast,
    input logic        m_axi_rvalid,
    input logic        m_axi_rready
);

  localparam int OUTSTANDING = 4;
  localparam int BURST_BEATS = 16;

  default clocking axi_cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  wire ar_hs = m_axi_arvalid && m_axi_arready;
  wire aw_hs = m_axi_awvalid && m_axi_awready;
  wire w_hs = m_axi_wvalid && m_axi_wready;
  wire r_hs = m_axi_rvalid && m_axi_rready;
  wire b_hs = m_axi_bvalid && m_axi_bready;

  // ---------------------------------------------------------------------------
  // Valid held with a stable payload
  // ---------------------------------------------------------------------------
  a_ar_held :
  assert property (m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arcache, m_axi_arprot}
  ))
  else $error("AR valid or payload changed before its handshake");

  a_aw_held :
  assert property (m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awcache, m_axi_awprot}
  ))
  else $error("AW valid or payload changed before its handshake");

  a_w_held :
  assert property (m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ))
  else $error("W valid or payload changed before its handshake");

  // ---------------------------------------------------------------------------
  // Burst form
  // ---------------------------------------------------------------------------
  a_ar_form :
  assert property (m_axi_arvalid |-> m_axi_arsize == 3'd3 && m_axi_arburst == 2'b01 &&
                   m_axi_arlen < BURST_BEATS && m_axi_araddr[2:0] == 3'd0)
  else $error("AR burst of a wrong size, type or length");

  a_aw_form :
  assert property (m_axi_awvalid |-> m_axi_awsize == 3'd3 && m_axi_awburst == 2'b01 &&
                   m_axi_awlen < BURST_BEATS && m_axi_awaddr[2:0] == 3'd0)
  else $error("AW burst of a wrong size, type or length");

  a_ar_4k :
  assert property (m_axi_arvalid |->
                   {1'b0, m_axi_araddr[11:0]} + ({5'd0, m_axi_arlen} + 13'd1) * 13'd8 <= 13'h1000)
  else $error("AR burst crosses a 4 KiB boundary");

  a_aw_4k :
  assert property (m_axi_awvalid |->
                   {1'b0, m_axi_awaddr[11:0]} + ({5'd0, m_axi_awlen} + 13'd1) * 13'd8 <= 13'h1000)
  else $error("AW burst crosses a 4 KiB boundary");

  a_w_strobes :
  assert property (m_axi_wvalid |-> m_axi_wstrb == 8'hFF)
  else $error("write strobes not all set");

  // Responses are always taken out of reset
  a_resp_ready :
  assert property (m_axi_rready && m_axi_bready)
  else $error("rready or bready low out of reset");

  // ---------------------------------------------------------------------------
  // Valids low in reset
  // ---------------------------------------------------------------------------
  // A random initial state gets no reset edge, so the first edge is skipped.
  logic chk_edge_seen = 1'b0;
  always @(posedge clk) chk_edge_seen <= 1'b1;

  a_reset_quiet :
  assert property (@(posedge clk) disable iff (1'b0)
                   chk_edge_seen && !rst_n |-> !m_axi_arvalid && !m_axi_awvalid &&
                   !m_axi_wvalid && !m_axi_rready && !m_axi_bready)
  else $error("AXI valid or ready high in reset");

  // ---------------------------------------------------------------------------
  // Commands from the row buffers
  // ---------------------------------------------------------------------------
  a_rd_cmd_form :
  assert property (rd_cmd_valid && rd_cmd_ready |->
                   rd_cmd_beats >= 9'd1 && rd_cmd_beats <= 9'd256 && rd_cmd_addr[6:0] == 7'd0)
  else $error("row read command with a bad length or alignment");

  a_wr_cmd_form :
  assert property (wr_cmd_valid && wr_cmd_ready |->
                   wr_cmd_beats >= 9'd1 && wr_cmd_beats <= 9'd256 && wr_cmd_addr[6:0] == 7'd0)
  else $error("row write command with a bad length or alignment");

  // ---------------------------------------------------------------------------
  // Bursts in flight, WLAST and the order of data behind addresses
  // ---------------------------------------------------------------------------
  int rd_out = 0;
  int wr_out = 0;
  int aw_seen = 0;
  int w_bursts = 0;
  int w_beat = 0;
  int aw_len_q[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_out = 0;
      wr_out = 0;
      aw_seen = 0;
      w_bursts = 0;
      w_beat = 0;
      aw_len_q.delete();
    end else begin
      if (ar_hs) rd_out++;
      if (r_hs && m_axi_rlast) rd_out--;
      if (aw_hs) begin
        wr_out++;
        aw_seen++;
        aw_len_q.push_back(int'(m_axi_awlen));
      end
      if (b_hs) wr_out--;

      if (w_hs) begin
        a_w_after_aw :
        assert (aw_len_q.size() > 0)
        else $error("W beat ahead of its burst's address");
        if (aw_len_q.size() > 0) begin
          a_w_last :
          assert (m_axi_wlast == (w_beat == aw_len_q[0]))
          else $error("WLAST %0b on beat %0d of a burst of %0d", m_axi_wlast, w_beat,
                      aw_len_q[0] + 1);
          if (w_beat == aw_len_q[0]) begin
            void'(aw_len_q.pop_front());
            w_beat = 0;
            w_bursts++;
          end else begin
            w_beat++;
          end
        end
      end

      a_rd_out :
      assert (rd_out >= 0 && rd_out <= OUTSTANDING)
      else $error("%0d read bursts outstanding", rd_out);
      a_wr_out :
      assert (wr_out >= 0 && wr_out <= OUTSTANDING)
      else $error("%0d write bursts outstanding", wr_out);
    end
  end

  // ---------------------------------------------------------------------------
  // Row commands and their ends
  // ---------------------------------------------------------------------------
  a_rd_done_busy :
  assert property (rd_done |-> $past(axi_busy))
  else $error("row read ended with no row in progress");

  a_wr_done_busy :
  assert property (wr_done |-> $past(axi_busy))
  else $error("row write ended with no row in progress");

  a_fetch_busy :
  assert property (wr_fetch_valid |-> axi_busy)
  else $error("beat fetch with no row write in progress");

  // ---------------------------------------------------------------------------
  // Cover
  // ---------------------------------------------------------------------------
  c_rd_full :
  cover property (ar_hs && rd_out == OUTSTANDING - 1);
  c_wr_full :
  cover property (aw_hs && wr_out == OUTSTANDING - 1);
  c_fetch_refused :
  cover property (wr_fetch_valid && !wr_fetch_ready);
  c_both_rows :
  cover property (rd_beat_valid && w_hs);

endmodule

bind pk_cmap_axi pk_cmap_axi_chk u_pk_cmap_axi_chk (.*);
