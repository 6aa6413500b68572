// =============================================================================
// pk_cmap_axi.v : clutter map AXI4 row read and write engine
// =============================================================================

module pk_cmap_axi (
    clk,
    rst_n,
    axcache,
    axprot,
    axi_busy,
    rd_cmd_valid,
    rd_cmd_ready,
    rd_cmd_addr,
    rd_cmd_beats,
    rd_cmd_bin,
    rd_beat_valid,
    rd_beat_data,
    rd_beat_index,
    rd_done,
    rd_done_bin,
    rd_done_err,
    wr_cmd_valid,
    wr_cmd_ready,
    wr_cmd_addr,
    wr_cmd_beats,
    wr_cmd_bin,
    wr_fetch_valid,
    wr_fetch_index,
    wr_fetch_ready,
    wr_fetch_data,
    wr_done,
    wr_done_bin,
    wr_done_err,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arcache,
    m_axi_arprot,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready
);

  `include "pk_cmap_defs.vh"

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam AW = CMAP_AXI_AW;
  localparam DW = CMAP_AXI_DW;
  localparam LEN_W = CMAP_AXI_LEN_W;
  localparam BEATS_W = CMAP_BEATS_W;
  localparam BEAT_W = CMAP_BEAT_W;
  localparam BIN_W = CMAP_BIN_W;
  localparam CACHE_W = CMAP_AXI_CACHE_W;
  localparam PROT_W = CMAP_AXI_PROT_W;
  localparam OUT_W = $clog2(CMAP_OUTSTANDING + 1);
  localparam INBURST_W = $clog2(CMAP_BURST_BEATS);
  localparam BURSTS_W = BEATS_W - INBURST_W;  // up to 16 bursts of a row
  localparam WQ_DEPTH = 4;
  localparam WQ_W = $clog2(WQ_DEPTH + 1);

  localparam [OUT_W-1:0] OUT_MAX = CMAP_OUTSTANDING[OUT_W-1:0];
  localparam [BEATS_W-1:0] BURST_FULL = CMAP_BURST_BEATS[BEATS_W-1:0];
  localparam [AW-1:0] BURST_STEP = CMAP_BURST_BYTES[AW-1:0];
  localparam [WQ_W-1:0] WQ_FULL = WQ_DEPTH[WQ_W-1:0];
  localparam [INBURST_W-1:0] INBURST_LAST = {INBURST_W{1'b1}};

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire [CACHE_W-1:0] axcache;
  input wire [PROT_W-1:0] axprot;
  output wire axi_busy;

  input wire rd_cmd_valid;
  output wire rd_cmd_ready;
  input wire [AW-1:0] rd_cmd_addr;
  input wire [BEATS_W-1:0] rd_cmd_beats;
  input wire [BIN_W-1:0] rd_cmd_bin;
  output reg rd_beat_valid;
  output reg [DW-1:0] rd_beat_data;
  output reg [BEAT_W-1:0] rd_beat_index;
  output reg rd_done;
  output wire [BIN_W-1:0] rd_done_bin;
  output wire rd_done_err;

  input wire wr_cmd_valid;
  output wire wr_cmd_ready;
  input wire [AW-1:0] wr_cmd_addr;
  input wire [BEATS_W-1:0] wr_cmd_beats;
  input wire [BIN_W-1:0] wr_cmd_bin;
  output wire wr_fetch_valid;
  output wire [BEAT_W-1:0] wr_fetch_index;
  input wire wr_fetch_ready;
  input wire [DW-1:0] wr_fetch_data;
  output reg wr_done;
  output wire [BIN_W-1:0] wr_done_bin;
  output wire wr_done_err;

  output reg [AW-1:0] m_axi_awaddr;
  output reg [LEN_W-1:0] m_axi_awlen;
  output wire [2:0] m_axi_awsize;
  output wire [1:0] m_axi_awburst;
  output wire [CACHE_W-1:0] m_axi_awcache;
  output wire [PROT_W-1:0] m_axi_awprot;
  output reg m_axi_awvalid;
  input wire m_axi_awready;
  output wire [DW-1:0] m_axi_wdata;
  output wire [CMAP_AXI_STRB_W-1:0] m_axi_wstrb;
  output wire m_axi_wlast;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  input wire [1:0] m_axi_bresp;
  input wire m_axi_bvalid;
  output wire m_axi_bready;
  output reg [AW-1:0] m_axi_araddr;
  output reg [LEN_W-1:0] m_axi_arlen;
  output wire [2:0] m_axi_arsize;
  output wire [1:0] m_axi_arburst;
  output wire [CACHE_W-1:0] m_axi_arcache;
  output wire [PROT_W-1:0] m_axi_arprot;
  output reg m_axi_arvalid;
  input wire m_axi_arready;
  input wire [DW-1:0] m_axi_rdata;
  input wire [1:0] m_axi_rresp;
  // Beats are counted, so the row ends on its own length.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire m_axi_rlast;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire m_axi_rvalid;
  output wire m_axi_rready;

  // ---------------------------------------------------------------------------
  // Fixed attributes
  // ---------------------------------------------------------------------------
  assign m_axi_awsize  = CMAP_AXI_SIZE;
  assign m_axi_arsize  = CMAP_AXI_SIZE;
  assign m_axi_awburst = CMAP_AXI_BURST_INCR;
  assign m_axi_arburst = CMAP_AXI_BURST_INCR;
  assign m_axi_wstrb   = {CMAP_AXI_STRB_W{1'b1}};

  // Responses are taken in every cycle out of reset
  assign m_axi_rready  = rst_n;
  assign m_axi_bready  = rst_n;

  // ===========================================================================
  // Row read
  // ===========================================================================
  reg rd_active_q;
  reg rd_err_q;
  reg [BIN_W-1:0] rd_bin_q;
  reg [CACHE_W-1:0] rd_cache_q;
  reg [PROT_W-1:0] rd_prot_q;
  reg [AW-1:0] rd_next_addr_q;
  reg [BEATS_W-1:0] rd_issue_left_q;
  reg [BEATS_W-1:0] rd_recv_left_q;
  reg [OUT_W-1:0] rd_out_q;

  wire rd_cmd_take = rd_cmd_valid && rd_cmd_ready;
  wire ar_hs = m_axi_arvalid && m_axi_arready;
  wire r_take = m_axi_rvalid && m_axi_rready && rd_active_q;
  wire r_row_end = r_take && (rd_recv_left_q == {{(BEATS_W - 1) {1'b0}}, 1'b1});

  // A burst ends on its sixteenth beat or on the last beat of the row. The
  // lengths issued decide it, not RLAST, so a slave that drops RLAST cannot
  // leave a burst counted as in flight.
  reg [INBURST_W-1:0] rd_inburst_q;
  wire r_burst_end = r_take && ((rd_inburst_q == INBURST_LAST) || r_row_end);

  assign rd_cmd_ready = !rd_active_q;

  // Burst issue
  wire rd_can_issue = rd_active_q && (rd_issue_left_q != 0) && (rd_out_q != OUT_MAX);
  wire ar_slot_free = !m_axi_arvalid || m_axi_arready;
  wire ar_load = rd_can_issue && ar_slot_free;
  wire [BEATS_W-1:0] ar_beats = (rd_issue_left_q > BURST_FULL) ? BURST_FULL : rd_issue_left_q;
  wire [LEN_W-1:0] ar_len = ar_beats[LEN_W-1:0] - 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_arvalid <= 1'b0;
      m_axi_araddr  <= {AW{1'b0}};
      m_axi_arlen   <= {LEN_W{1'b0}};
    end else if (ar_load) begin
      m_axi_arvalid <= 1'b1;
      m_axi_araddr  <= rd_next_addr_q;
      m_axi_arlen   <= ar_len;
    end else if (ar_hs) begin
      m_axi_arvalid <= 1'b0;
    end
  end

  assign m_axi_arcache = rd_cache_q;
  assign m_axi_arprot  = rd_prot_q;

  // Row state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_active_q     <= 1'b0;
      rd_done         <= 1'b0;
      rd_err_q        <= 1'b0;
      rd_bin_q        <= {BIN_W{1'b0}};
      rd_cache_q      <= CMAP_RST_CACHE;
      rd_prot_q       <= CMAP_RST_PROT;
      rd_next_addr_q  <= {AW{1'b0}};
      rd_issue_left_q <= {BEATS_W{1'b0}};
      rd_recv_left_q  <= {BEATS_W{1'b0}};
    end else begin
      rd_done <= r_row_end;

      if (rd_cmd_take) begin
        rd_active_q     <= 1'b1;
        rd_err_q        <= 1'b0;
        rd_bin_q        <= rd_cmd_bin;
        rd_cache_q      <= axcache;
        rd_prot_q       <= axprot;
        rd_next_addr_q  <= rd_cmd_addr;
        rd_issue_left_q <= rd_cmd_beats;
        rd_recv_left_q  <= rd_cmd_beats;
      end else begin
        if (r_row_end) begin
          rd_active_q <= 1'b0;
        end
        if (ar_load) begin
          rd_next_addr_q  <= rd_next_addr_q + BURST_STEP;
          rd_issue_left_q <= rd_issue_left_q - ar_beats;
        end
        if (r_take) begin
          rd_recv_left_q <= rd_recv_left_q - 1'b1;
          if (m_axi_rresp != CMAP_AXI_RESP_OKAY) begin
            rd_err_q <= 1'b1;
          end
        end
      end
    end
  end

  assign rd_done_bin = rd_bin_q;
  assign rd_done_err = rd_err_q;

  // Bursts in flight, reserved when the address is loaded. The counters of
  // this engine take their hold value explicitly, because exclusive loads
  // left implicit give an unknown default in the equivalence reference.
  reg [OUT_W-1:0] rd_out_nx;

  always @(*) begin
    rd_out_nx = rd_out_q;
    if (ar_load && !r_burst_end) begin
      rd_out_nx = rd_out_q + 1'b1;
    end else if (r_burst_end && !ar_load) begin
      rd_out_nx = rd_out_q - 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_out_q     <= {OUT_W{1'b0}};
      rd_inburst_q <= {INBURST_W{1'b0}};
    end else begin
      rd_out_q <= rd_out_nx;
      if (r_burst_end) begin
        rd_inburst_q <= {INBURST_W{1'b0}};
      end else if (r_take) begin
        rd_inburst_q <= rd_inburst_q + 1'b1;
      end
    end
  end

  // Beat to the row buffer
  reg [BEAT_W-1:0] rd_index_q;
  reg [BEAT_W-1:0] rd_index_nx;

  always @(*) begin
    rd_index_nx = rd_index_q;
    if (rd_cmd_take) begin
      rd_index_nx = {BEAT_W{1'b0}};
    end else if (r_take) begin
      rd_index_nx = rd_index_q + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_beat_valid <= 1'b0;
      rd_beat_data  <= {DW{1'b0}};
      rd_beat_index <= {BEAT_W{1'b0}};
      rd_index_q    <= {BEAT_W{1'b0}};
    end else begin
      rd_beat_valid <= r_take;
      rd_index_q    <= rd_index_nx;
      if (!rd_cmd_take && r_take) begin
        rd_beat_data  <= m_axi_rdata;
        rd_beat_index <= rd_index_q;
      end
    end
  end

  // ===========================================================================
  // Row write
  // ===========================================================================
  reg wr_active_q;
  reg wr_err_q;
  reg [BIN_W-1:0] wr_bin_q;
  reg [CACHE_W-1:0] wr_cache_q;
  reg [PROT_W-1:0] wr_prot_q;
  reg [AW-1:0] wr_next_addr_q;
  reg [BEATS_W-1:0] wr_issue_left_q;
  reg [OUT_W-1:0] wr_out_q;
  reg [BURSTS_W-1:0] wr_aw_done_q;
  reg [BURSTS_W-1:0] wr_w_done_q;
  reg [BURSTS_W-1:0] wr_b_left_q;

  wire wr_cmd_take = wr_cmd_valid && wr_cmd_ready;
  wire aw_hs = m_axi_awvalid && m_axi_awready;
  wire w_hs = m_axi_wvalid && m_axi_wready;
  wire b_hs = m_axi_bvalid && m_axi_bready;
  wire b_row_end = b_hs && wr_active_q && (wr_b_left_q == {{(BURSTS_W - 1) {1'b0}}, 1'b1});

  assign wr_cmd_ready = !wr_active_q;

  // Bursts of the row, at most 16
  wire [BURSTS_W-1:0] wr_cmd_bursts = wr_cmd_beats[BEATS_W-1:INBURST_W] +
      {{(BURSTS_W - 1) {1'b0}}, (wr_cmd_beats[INBURST_W-1:0] != 0)};

  // Burst issue
  wire wr_can_issue = wr_active_q && (wr_issue_left_q != 0) && (wr_out_q != OUT_MAX);
  wire aw_slot_free = !m_axi_awvalid || m_axi_awready;
  wire aw_load = wr_can_issue && aw_slot_free;
  wire [BEATS_W-1:0] aw_beats = (wr_issue_left_q > BURST_FULL) ? BURST_FULL : wr_issue_left_q;
  wire [LEN_W-1:0] aw_len = aw_beats[LEN_W-1:0] - 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_awvalid <= 1'b0;
      m_axi_awaddr  <= {AW{1'b0}};
      m_axi_awlen   <= {LEN_W{1'b0}};
    end else if (aw_load) begin
      m_axi_awvalid <= 1'b1;
      m_axi_awaddr  <= wr_next_addr_q;
      m_axi_awlen   <= aw_len;
    end else if (aw_hs) begin
      m_axi_awvalid <= 1'b0;
    end
  end

  assign m_axi_awcache = wr_cache_q;
  assign m_axi_awprot  = wr_prot_q;

  // Row state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_active_q     <= 1'b0;
      wr_done         <= 1'b0;
      wr_err_q        <= 1'b0;
      wr_bin_q        <= {BIN_W{1'b0}};
      wr_cache_q      <= CMAP_RST_CACHE;
      wr_prot_q       <= CMAP_RST_PROT;
      wr_next_addr_q  <= {AW{1'b0}};
      wr_issue_left_q <= {BEATS_W{1'b0}};
      wr_b_left_q     <= {BURSTS_W{1'b0}};
    end else begin
      wr_done <= b_row_end;

      if (wr_cmd_take) begin
        wr_active_q     <= 1'b1;
        wr_err_q        <= 1'b0;
        wr_bin_q        <= wr_cmd_bin;
        wr_cache_q      <= axcache;
        wr_prot_q       <= axprot;
        wr_next_addr_q  <= wr_cmd_addr;
        wr_issue_left_q <= wr_cmd_beats;
        wr_b_left_q     <= wr_cmd_bursts;
      end else begin
        if (b_row_end) begin
          wr_active_q <= 1'b0;
        end
        if (aw_load) begin
          wr_next_addr_q  <= wr_next_addr_q + BURST_STEP;
          wr_issue_left_q <= wr_issue_left_q - aw_beats;
        end
        if (b_hs && wr_active_q) begin
          wr_b_left_q <= wr_b_left_q - 1'b1;
          if (m_axi_bresp != CMAP_AXI_RESP_OKAY) begin
            wr_err_q <= 1'b1;
          end
        end
      end
    end
  end

  assign wr_done_bin = wr_bin_q;
  assign wr_done_err = wr_err_q;

  // Bursts awaiting their response, reserved when the address is loaded
  reg [OUT_W-1:0] wr_out_nx;

  always @(*) begin
    wr_out_nx = wr_out_q;
    if (aw_load && !b_hs) begin
      wr_out_nx = wr_out_q + 1'b1;
    end else if (b_hs && !aw_load) begin
      wr_out_nx = wr_out_q - 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_out_q <= {OUT_W{1'b0}};
    end else begin
      wr_out_q <= wr_out_nx;
    end
  end

  // Address handshakes of the row, which release its data bursts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_aw_done_q <= {BURSTS_W{1'b0}};
    end else if (wr_cmd_take) begin
      wr_aw_done_q <= {BURSTS_W{1'b0}};
    end else if (aw_hs) begin
      wr_aw_done_q <= wr_aw_done_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Beat fetch from the row buffer
  // ---------------------------------------------------------------------------
  // wq_used counts the beats in the queue and the one fetch in flight, so
  // that the fetched data always finds room one cycle later.
  reg [BEATS_W-1:0] fetch_left_q;
  reg [BEAT_W-1:0] fetch_index_q;
  reg fetch_pend_q;
  reg [WQ_W-1:0] wq_used_q;

  reg [BEATS_W-1:0] fetch_left_nx;
  reg [BEAT_W-1:0] fetch_index_nx;
  reg [WQ_W-1:0] wq_used_nx;

  wire fetch_take = wr_fetch_valid && wr_fetch_ready;

  assign wr_fetch_valid = wr_active_q && (fetch_left_q != 0) && (wq_used_q != WQ_FULL);
  assign wr_fetch_index = fetch_index_q;

  always @(*) begin
    fetch_left_nx  = fetch_left_q;
    fetch_index_nx = fetch_index_q;
    if (wr_cmd_take) begin
      fetch_left_nx  = wr_cmd_beats;
      fetch_index_nx = {BEAT_W{1'b0}};
    end else if (fetch_take) begin
      fetch_left_nx  = fetch_left_q - 1'b1;
      fetch_index_nx = fetch_index_q + 1'b1;
    end
  end

  always @(*) begin
    wq_used_nx = wq_used_q;
    if (fetch_take && !w_hs) begin
      wq_used_nx = wq_used_q + 1'b1;
    end else if (w_hs && !fetch_take) begin
      wq_used_nx = wq_used_q - 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_left_q  <= {BEATS_W{1'b0}};
      fetch_index_q <= {BEAT_W{1'b0}};
      fetch_pend_q  <= 1'b0;
      wq_used_q     <= {WQ_W{1'b0}};
    end else begin
      fetch_pend_q  <= fetch_take;
      fetch_left_q  <= fetch_left_nx;
      fetch_index_q <= fetch_index_nx;
      wq_used_q     <= wq_used_nx;
    end
  end

  // ---------------------------------------------------------------------------
  // Write data
  // ---------------------------------------------------------------------------
  wire wq_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  wire wq_full;
  /* verilator lint_on UNUSEDSIGNAL */

  pk_fifo #(
      .WIDTH(DW),
      .DEPTH(WQ_DEPTH)
  ) u_wq (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (fetch_pend_q),
      .wr_data(wr_fetch_data),
      .rd_en  (w_hs),
      .rd_data(m_axi_wdata),
      .empty  (wq_empty),
      .full   (wq_full)
  );

  // A data burst goes out only after its address, so that a slave that
  // waits for the address before taking data cannot stall the engine.
  reg [  BEATS_W-1:0] w_left_q;
  reg [INBURST_W-1:0] w_inburst_q;

  assign m_axi_wvalid = !wq_empty && (wr_w_done_q != wr_aw_done_q);
  assign m_axi_wlast  = (w_inburst_q == INBURST_LAST) || (w_left_q == {{(BEATS_W - 1) {1'b0}}, 1'b1});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_left_q    <= {BEATS_W{1'b0}};
      w_inburst_q <= {INBURST_W{1'b0}};
      wr_w_done_q <= {BURSTS_W{1'b0}};
    end else if (wr_cmd_take) begin
      w_left_q    <= wr_cmd_beats;
      w_inburst_q <= {INBURST_W{1'b0}};
      wr_w_done_q <= {BURSTS_W{1'b0}};
    end else if (w_hs) begin
      w_left_q <= w_left_q - 1'b1;
      if (m_axi_wlast) begin
        w_inburst_q <= {INBURST_W{1'b0}};
        wr_w_done_q <= wr_w_done_q + 1'b1;
      end else begin
        w_inburst_q <= w_inburst_q + 1'b1;
      end
    end
  end

  assign axi_busy = rd_active_q || wr_active_q;

endmodule
