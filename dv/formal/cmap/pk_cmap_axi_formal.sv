// =============================================================================
// pk_cmap_axi_formal.sv : AXI master protocol harness of the row engine
// =============================================================================

module pk_cmap_axi_formal #(
    parameter int PART = 0
) (
    input logic clk,
    input logic rst_n,

    // row commands and the write buffer port
    input logic [ 3:0] axcache,
    input logic [ 2:0] axprot,
    input logic        rd_cmd_valid,
    input logic [31:0] rd_cmd_addr,
    input logic [ 8:0] rd_cmd_beats,
    input logic [ 9:0] rd_cmd_bin,
    input logic        wr_cmd_valid,
    input logic [31:0] wr_cmd_addr,
    input logic [ 8:0] wr_cmd_beats,
    input logic [ 9:0] wr_cmd_bin,
    input logic        wr_fetch_ready,
    input logic [63:0] wr_fetch_data,

    // slave side
    input logic        m_axi_awready,
    input logic        m_axi_wready,
    input logic [ 1:0] m_axi_bresp,
    input logic        m_axi_bvalid,
    input logic        m_axi_arready,
    input logic [63:0] m_axi_rdata,
    input logic [ 1:0] m_axi_rresp,
    input logic        m_axi_rlast,
    input logic        m_axi_rvalid
);

  localparam int OUTSTANDING = 4;
  localparam int QUEUE_W = 2;
  localparam int COUNT_W = 4;

  // ---------------------------------------------------------------------------
  // Reset in the first cycle, then at any time
  // ---------------------------------------------------------------------------
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb if (init_q) assume (!rst_n);

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  logic        axi_busy;
  logic        rd_cmd_ready;
  logic        rd_beat_valid;
  logic [63:0] rd_beat_data;
  logic [ 7:0] rd_beat_index;
  logic        rd_done;
  logic [ 9:0] rd_done_bin;
  logic        rd_done_err;
  logic        wr_cmd_ready;
  logic        wr_fetch_valid;
  logic [ 7:0] wr_fetch_index;
  logic        wr_done;
  logic [ 9:0] wr_done_bin;
  logic        wr_done_err;
  logic [31:0] m_axi_awaddr;
  logic [ 7:0] m_axi_awlen;
  logic [ 2:0] m_axi_awsize;
  logic [ 1:0] m_axi_awburst;
  logic [ 3:0] m_axi_awcache;
  logic [ 2:0] m_axi_awprot;
  logic        m_axi_awvalid;
  logic [63:0] m_axi_wdata;
  logic [ 7:0] m_axi_wstrb;
  logic        m_axi_wlast;
  logic        m_axi_wvalid;
  logic        m_axi_bready;
  logic [31:0] m_axi_araddr;
  logic [ 7:0] m_axi_arlen;
  logic [ 2:0] m_axi_arsize;
  logic [ 1:0] m_axi_arburst;
  logic [ 3:0] m_axi_arcache;
  logic [ 2:0] m_axi_arprot;
  logic        m_axi_arvalid;
  logic        m_axi_rready;

  pk_cmap_axi u_axi (
      .clk           (clk),
      .rst_n         (rst_n),
      .axcache       (axcache),
      .axprot        (axprot),
      .axi_busy      (axi_busy),
      .rd_cmd_valid  (rd_cmd_valid),
      .rd_cmd_ready  (rd_cmd_ready),
      .rd_cmd_addr   (rd_cmd_addr),
      .rd_cmd_beats  (rd_cmd_beats),
      .rd_cmd_bin    (rd_cmd_bin),
      .rd_beat_valid (rd_beat_valid),
      .rd_beat_data  (rd_beat_data),
      .rd_beat_index (rd_beat_index),
      .rd_done       (rd_done),
      .rd_done_bin   (rd_done_bin),
      .rd_done_err   (rd_done_err),
      .wr_cmd_valid  (wr_cmd_valid),
      .wr_cmd_ready  (wr_cmd_ready),
      .wr_cmd_addr   (wr_cmd_addr),
      .wr_cmd_beats  (wr_cmd_beats),
      .wr_cmd_bin    (wr_cmd_bin),
      .wr_fetch_valid(wr_fetch_valid),
      .wr_fetch_index(wr_fetch_index),
      .wr_fetch_ready(wr_fetch_ready),
      .wr_fetch_data (wr_fetch_data),
      .wr_done       (wr_done),
      .wr_done_bin   (wr_done_bin),
      .wr_done_err   (wr_done_err),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready)
  );

  wire ar_hs = m_axi_arvalid && m_axi_arready;
  wire r_hs = m_axi_rvalid && m_axi_rready;
  wire aw_hs = m_axi_awvalid && m_axi_awready;
  wire w_hs = m_axi_wvalid && m_axi_wready;
  wire b_hs = m_axi_bvalid && m_axi_bready;

  // ---------------------------------------------------------------------------
  // Row commands
  // ---------------------------------------------------------------------------
  // Rows start on their 2,048-byte pitch and move 1 to 256 beats.
  always_comb begin
    assume (rd_cmd_addr[10:0] == 11'd0 && rd_cmd_beats >= 9'd1 && rd_cmd_beats <= 9'd256);
    assume (wr_cmd_addr[10:0] == 11'd0 && wr_cmd_beats >= 9'd1 && wr_cmd_beats <= 9'd256);
  end

  // ---------------------------------------------------------------------------
  // Read bursts in flight
  // ---------------------------------------------------------------------------
  logic [COUNT_W-1:0] rd_out_q;
  logic [QUEUE_W-1:0] rd_head_q;
  logic [QUEUE_W-1:0] rd_tail_q;
  logic [        7:0] rd_len_q  [0:OUTSTANDING-1];
  logic [        7:0] rd_beat_q;
  logic [        9:0] rd_owed_q;

  wire                rd_burst_end = r_hs && (rd_beat_q == rd_len_q[rd_head_q]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_out_q  <= '0;
      rd_head_q <= '0;
      rd_tail_q <= '0;
      rd_beat_q <= '0;
      rd_owed_q <= '0;
    end else begin
      rd_out_q  <= rd_out_q + COUNT_W'(ar_hs) - COUNT_W'(rd_burst_end);
      rd_owed_q <= rd_owed_q + (ar_hs ? {2'b0, m_axi_arlen} + 10'd1 : 10'd0) - 10'(r_hs);
      if (ar_hs) rd_tail_q <= rd_tail_q + 1'b1;
      if (rd_burst_end) begin
        rd_head_q <= rd_head_q + 1'b1;
        rd_beat_q <= '0;
      end else if (r_hs) begin
        rd_beat_q <= rd_beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) if (ar_hs) rd_len_q[rd_tail_q] <= m_axi_arlen;

  // The memory answers only bursts it was given, and marks their last beat
  always_comb begin
    if (m_axi_rvalid) assume (rd_out_q != '0);
    if (m_axi_rvalid) assume (m_axi_rlast == (rd_beat_q == rd_len_q[rd_head_q]));
  end

  // ---------------------------------------------------------------------------
  // Write bursts: addresses, data and responses
  // ---------------------------------------------------------------------------
  logic [COUNT_W-1:0] wr_out_q;
  logic [COUNT_W-1:0] w_owed_q;
  logic [COUNT_W-1:0] b_owed_q;
  logic [QUEUE_W-1:0] aw_head_q;
  logic [QUEUE_W-1:0] aw_tail_q;
  logic [        7:0] aw_len_q  [0:OUTSTANDING-1];
  logic [        7:0] w_beat_q;
  logic [        9:0] w_beats_owed_q;

  wire                w_burst_end = w_hs && m_axi_wlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_out_q  <= '0;
      w_owed_q  <= '0;
      b_owed_q  <= '0;
      aw_head_q <= '0;
      aw_tail_q <= '0;
      w_beat_q  <= '0;
      w_beats_owed_q <= '0;
    end else begin
      wr_out_q <= wr_out_q + COUNT_W'(aw_hs) - COUNT_W'(b_hs);
      w_beats_owed_q <= w_beats_owed_q + (aw_hs ? {2'b0, m_axi_awlen} + 10'd1 : 10'd0) -
          10'(w_hs);
      w_owed_q <= w_owed_q + COUNT_W'(aw_hs) - COUNT_W'(w_burst_end);
      b_owed_q <= b_owed_q + COUNT_W'(w_burst_end) - COUNT_W'(b_hs);
      if (aw_hs) aw_tail_q <= aw_tail_q + 1'b1;
      if (w_burst_end) begin
        aw_head_q <= aw_head_q + 1'b1;
        w_beat_q  <= '0;
      end else if (w_hs) begin
        w_beat_q <= w_beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) if (aw_hs) aw_len_q[aw_tail_q] <= m_axi_awlen;

  // A response follows the last data beat of its burst
  always_comb if (m_axi_bvalid) assume (b_owed_q != '0);

  // ---------------------------------------------------------------------------
  // Invariants for the induction
  // ---------------------------------------------------------------------------
  // They tie the engine's counters to the bursts that the memory has seen,
  // so that the step from an unreachable state is ruled out. Every burst of
  // a row but its last has 16 beats.
  logic [QUEUE_W-1:0] rd_young;
  logic [QUEUE_W-1:0] aw_young;
  logic [9:0] rd_left_expect;
  logic [9:0] w_left_expect;
  logic [9:0] rd_owed_expect;
  logic [9:0] w_owed_expect;
  logic [5:0] b_left_expect;
  logic [2:0] fifo_diff;
  logic [3:0] fifo_count;

  always_comb begin
    rd_young       = rd_tail_q - 1'b1;
    aw_young       = aw_tail_q - 1'b1;
    rd_owed_expect = (rd_out_q == '0) ? 10'd0 :
        {rd_out_q - 1'b1, 4'd0} + {2'b0, rd_len_q[rd_young]} + 10'd1 - {2'b0, rd_beat_q};
    w_owed_expect  = (w_owed_q == '0) ? 10'd0 :
        {w_owed_q - 1'b1, 4'd0} + {2'b0, aw_len_q[aw_young]} + 10'd1 - {2'b0, w_beat_q};
    rd_left_expect = {1'b0, u_axi.rd_issue_left_q} + rd_owed_q +
        (m_axi_arvalid ? {2'b0, m_axi_arlen} + 10'd1 : 10'd0);
    w_left_expect  = {1'b0, u_axi.wr_issue_left_q} + w_beats_owed_q +
        (m_axi_awvalid ? {2'b0, m_axi_awlen} + 10'd1 : 10'd0);
    b_left_expect  = 6'((u_axi.wr_issue_left_q + 9'd15) >> 4) + 6'(m_axi_awvalid) + 6'(wr_out_q);
    fifo_diff      = u_axi.u_wq.fifo_wr_ptr - u_axi.u_wq.fifo_rd_ptr;
    fifo_count     = {1'b0, fifo_diff};
  end

  always_comb if (rst_n) begin
    // read side
    assert (u_axi.rd_next_addr_q[6:0] == 7'd0 && m_axi_araddr[6:0] == 7'd0);
    assert (m_axi_arlen <= 8'd15 && u_axi.rd_issue_left_q <= 9'd256);
    assert (u_axi.rd_out_q == 3'(rd_out_q) + 3'(m_axi_arvalid) && u_axi.rd_out_q <= 3'd4);
    assert (rd_out_q <= 4'd4);
    assert (rd_owed_q == rd_owed_expect && rd_beat_q <= 8'd15);
    assert (u_axi.rd_inburst_q == rd_beat_q[3:0]);
    assert (QUEUE_W'(rd_tail_q - rd_head_q) == rd_out_q[QUEUE_W-1:0]);
    if (rd_out_q != '0) assert (rd_len_q[rd_young] <= 8'd15);
    if (rd_out_q != '0) assert (rd_beat_q <= rd_len_q[rd_head_q]);
    else assert (rd_beat_q == '0);
    for (int k = 0; k < OUTSTANDING; k++) begin
      if (k + 1 < rd_out_q) assert (rd_len_q[rd_head_q + QUEUE_W'(k)] == 8'd15);
    end
    if (rd_out_q != '0 && (u_axi.rd_issue_left_q != '0 || m_axi_arvalid)) begin
      assert (rd_len_q[rd_young] == 8'd15);
    end
    if (m_axi_arvalid && u_axi.rd_issue_left_q != '0) assert (m_axi_arlen == 8'd15);
    if (u_axi.rd_active_q) begin
      assert ({1'b0, u_axi.rd_recv_left_q} == rd_left_expect && u_axi.rd_recv_left_q != '0);
    end else begin
      assert (u_axi.rd_issue_left_q == '0 && u_axi.rd_recv_left_q == '0 && !m_axi_arvalid);
      assert (rd_out_q == '0 && rd_beat_q == '0);
    end

    // write side
    assert (u_axi.wr_next_addr_q[6:0] == 7'd0 && m_axi_awaddr[6:0] == 7'd0);
    assert (m_axi_awlen <= 8'd15 && u_axi.wr_issue_left_q <= 9'd256);
    assert (u_axi.wr_out_q == 3'(wr_out_q) + 3'(m_axi_awvalid) && u_axi.wr_out_q <= 3'd4);
    assert (wr_out_q <= 4'd4);
    assert (w_owed_q <= wr_out_q && b_owed_q == wr_out_q - w_owed_q);
    assert (5'(u_axi.wr_aw_done_q - u_axi.wr_w_done_q) == 5'(w_owed_q));
    assert (w_beats_owed_q == w_owed_expect && w_beat_q <= 8'd15);
    assert (u_axi.w_inburst_q == w_beat_q[3:0]);
    assert (QUEUE_W'(aw_tail_q - aw_head_q) == w_owed_q[QUEUE_W-1:0]);
    if (w_owed_q != '0) assert (aw_len_q[aw_young] <= 8'd15);
    if (w_owed_q != '0) assert (w_beat_q <= aw_len_q[aw_head_q]);
    else assert (w_beat_q == '0);
    for (int k = 0; k < OUTSTANDING; k++) begin
      if (k + 1 < w_owed_q) assert (aw_len_q[aw_head_q + QUEUE_W'(k)] == 8'd15);
    end
    if (w_owed_q != '0 && (u_axi.wr_issue_left_q != '0 || m_axi_awvalid)) begin
      assert (aw_len_q[aw_young] == 8'd15);
    end
    if (m_axi_awvalid && u_axi.wr_issue_left_q != '0) assert (m_axi_awlen == 8'd15);
    assert (fifo_count <= 4'd4);
    assert (u_axi.wq_used_q == 3'(fifo_count) + 3'(u_axi.fetch_pend_q));
    if (u_axi.wr_active_q) begin
      assert ({1'b0, u_axi.w_left_q} == w_left_expect);
      assert ({1'b0, u_axi.w_left_q} ==
              {1'b0, u_axi.fetch_left_q} + 10'(fifo_count) + 10'(u_axi.fetch_pend_q));
      assert (6'(u_axi.wr_b_left_q) == b_left_expect && u_axi.wr_b_left_q != '0);
    end else begin
      assert (u_axi.wr_issue_left_q == '0 && !m_axi_awvalid && wr_out_q == '0);
      assert (u_axi.fetch_left_q == '0 && fifo_count == '0 && !u_axi.fetch_pend_q);
      assert (u_axi.w_left_q == '0 && w_beat_q == '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Valid held with a stable payload
  // ---------------------------------------------------------------------------
  logic        past_live_q;
  logic        ar_wait_q;
  logic        aw_wait_q;
  logic        w_wait_q;
  logic [48:0] ar_payload_q;
  logic [48:0] aw_payload_q;
  logic [72:0] w_payload_q;

  wire  [48:0] ar_payload = {
    m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arcache, m_axi_arprot
  };
  wire  [48:0] aw_payload = {
    m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awcache, m_axi_awprot
  };
  wire  [72:0] w_payload = {m_axi_wdata, m_axi_wstrb, m_axi_wlast};

  always_ff @(posedge clk) begin
    past_live_q  <= rst_n;
    ar_wait_q    <= m_axi_arvalid && !m_axi_arready;
    aw_wait_q    <= m_axi_awvalid && !m_axi_awready;
    w_wait_q     <= m_axi_wvalid && !m_axi_wready;
    ar_payload_q <= ar_payload;
    aw_payload_q <= aw_payload;
    w_payload_q  <= w_payload;
  end

  wire live = rst_n && past_live_q && !init_q;

  always_comb if (PART == 0) begin
    if (live && ar_wait_q) assert (m_axi_arvalid && ar_payload == ar_payload_q);
    if (live && aw_wait_q) assert (m_axi_awvalid && aw_payload == aw_payload_q);
    if (live && w_wait_q) assert (m_axi_wvalid && w_payload == w_payload_q);
  end

  // ---------------------------------------------------------------------------
  // Burst form and the 4 KiB boundary
  // ---------------------------------------------------------------------------
  always_comb if (PART == 1) begin
    if (rst_n && m_axi_arvalid) begin
      assert (m_axi_arlen <= 8'd15 && m_axi_arsize == 3'd3 && m_axi_arburst == 2'b01);
      assert ({1'b0, m_axi_araddr[11:0]} + {2'b0, m_axi_arlen, 3'b0} + 13'd8 <= 13'h1000);
    end
    if (rst_n && m_axi_awvalid) begin
      assert (m_axi_awlen <= 8'd15 && m_axi_awsize == 3'd3 && m_axi_awburst == 2'b01);
      assert ({1'b0, m_axi_awaddr[11:0]} + {2'b0, m_axi_awlen, 3'b0} + 13'd8 <= 13'h1000);
    end
    if (rst_n && m_axi_wvalid) assert (m_axi_wstrb == 8'hFF);
  end

  // ---------------------------------------------------------------------------
  // Data behind its address, WLAST on the last beat
  // ---------------------------------------------------------------------------
  always_comb if (PART == 2) begin
    if (rst_n && m_axi_wvalid) begin
      assert (w_owed_q != '0);
      assert (m_axi_wlast == (w_beat_q == aw_len_q[aw_head_q]));
    end
  end

  // ---------------------------------------------------------------------------
  // Bursts outstanding, and quiet in reset
  // ---------------------------------------------------------------------------
  always_comb if (PART == 3) begin
    if (rst_n) begin
      assert (rd_out_q <= COUNT_W'(OUTSTANDING));
      assert (wr_out_q <= COUNT_W'(OUTSTANDING));
      assert (m_axi_rready && m_axi_bready);
    end else begin
      assert (!m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid);
      assert (!m_axi_rready && !m_axi_bready);
    end
  end

  // A full row of reads and one of writes, four bursts outstanding each way
  always_comb if (PART == 4) begin
    if (rst_n) begin
      cover (rd_out_q == COUNT_W'(OUTSTANDING) && wr_out_q == COUNT_W'(OUTSTANDING));
      cover (rd_done && wr_done);
    end
  end

endmodule
