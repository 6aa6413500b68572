// =============================================================================
// pk_cmap_axi_order_chk.sv : AXI bursts in flight and WLAST
// =============================================================================

module pk_cmap_axi_order_chk (
    input logic       clk,
    input logic       rst_n,
    input logic [7:0] m_axi_awlen,
    input logic       m_axi_awvalid,
    input logic       m_axi_awready,
    input logic       m_axi_wlast,
    input logic       m_axi_wvalid,
    input logic       m_axi_wready,
    input logic       m_axi_bvalid,
    input logic       m_axi_bready,
    input logic [7:0] m_axi_arlen,
    input logic       m_axi_arvalid,
    input logic       m_axi_arready,
    input logic       m_axi_rvalid,
    input logic       m_axi_rready
);

  localparam int OUTSTANDING = 4;
  localparam int QUEUE = 8;

  default clocking order_cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  wire ar_hs = m_axi_arvalid && m_axi_arready;
  wire r_hs = m_axi_rvalid && m_axi_rready;
  wire aw_hs = m_axi_awvalid && m_axi_awready;
  wire w_hs = m_axi_wvalid && m_axi_wready;
  wire b_hs = m_axi_bvalid && m_axi_bready;

  // ---------------------------------------------------------------------------
  // Burst lengths in handshake order
  // ---------------------------------------------------------------------------
  logic [7:0] rd_len_q    [QUEUE];
  logic [2:0] rd_head_q;
  logic [2:0] rd_tail_q;
  logic [3:0] rd_out_q;
  logic [7:0] rd_beat_q;
  logic [7:0] aw_len_q    [QUEUE];
  logic [2:0] aw_head_q;
  logic [2:0] aw_tail_q;
  logic [3:0] w_owed_q;
  logic [3:0] wr_out_q;
  logic [7:0] w_beat_q;

  wire        rd_burst_end = r_hs && rd_out_q != 0 && rd_beat_q == rd_len_q[rd_head_q];
  wire        w_burst_end = w_hs && m_axi_wlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_head_q <= '0;
      rd_tail_q <= '0;
      rd_out_q  <= '0;
      rd_beat_q <= '0;
      aw_head_q <= '0;
      aw_tail_q <= '0;
      w_owed_q  <= '0;
      wr_out_q  <= '0;
      w_beat_q  <= '0;
    end else begin
      if (ar_hs) begin
        rd_len_q[rd_tail_q] <= m_axi_arlen;
        rd_tail_q           <= rd_tail_q + 1'b1;
      end
      rd_out_q <= rd_out_q + 4'(ar_hs) - 4'(rd_burst_end);
      if (rd_burst_end) begin
        rd_head_q <= rd_head_q + 1'b1;
        rd_beat_q <= '0;
      end else if (r_hs) begin
        rd_beat_q <= rd_beat_q + 1'b1;
      end

      if (aw_hs) begin
        aw_len_q[aw_tail_q] <= m_axi_awlen;
        aw_tail_q           <= aw_tail_q + 1'b1;
      end
      w_owed_q <= w_owed_q + 4'(aw_hs) - 4'(w_burst_end);
      wr_out_q <= wr_out_q + 4'(aw_hs) - 4'(b_hs);
      if (w_burst_end) begin
        aw_head_q <= aw_head_q + 1'b1;
        w_beat_q  <= '0;
      end else if (w_hs) begin
        w_beat_q <= w_beat_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  a_rd_outstanding :
  assert property (rd_out_q <= OUTSTANDING)
  else $error("%0d read bursts outstanding", rd_out_q);

  a_wr_outstanding :
  assert property (wr_out_q <= OUTSTANDING)
  else $error("%0d write bursts outstanding", wr_out_q);

  a_w_behind_aw :
  assert property (m_axi_wvalid |-> w_owed_q != 0)
  else $error("W beat offered ahead of its burst's address");

  a_w_last :
  assert property (m_axi_wvalid && w_owed_q != 0 |-> m_axi_wlast == (w_beat_q == aw_len_q[aw_head_q]))
  else $error("WLAST %0b on beat %0d of a burst of %0d", m_axi_wlast, w_beat_q,
              aw_len_q[aw_head_q] + 1);

  c_both_full :
  cover property (rd_out_q == OUTSTANDING && wr_out_q == OUTSTANDING);

endmodule

bind pk_cmap_axi pk_cmap_axi_order_chk u_pk_cmap_axi_order_chk (.*);
