// =============================================================================
// pk_cmap_formal.sv : clutter map order, ownership and latency harness
// =============================================================================

module pk_cmap_formal #(
    parameter int LEN_MAX = 3
) (
    input logic clk,
    input logic rst_n,

    // cell tap
    input logic        tap_valid,
    input logic [11:0] tap_range,
    input logic [15:0] tap_level,
    input logic        tap_first,
    input logic        tap_last,
    input logic [12:0] tap_len,
    input logic [ 4:0] tap_m,
    input logic [15:0] tap_azim,
    input logic [15:0] tap_seq,
    input logic        tap_short,
    input logic        tap_lost,

    // APB
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic [ 2:0] pprot,

    // memory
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

  localparam int LAT = 6;

  // ---------------------------------------------------------------------------
  // Reset in the first RESET_CYCLES cycles only
  // ---------------------------------------------------------------------------
  localparam int RESET_CYCLES = 2;

  logic [1:0] init_count_q = 2'd0;

  always_ff @(posedge clk) begin
    if (init_count_q != 2'd3) init_count_q <= init_count_q + 2'd1;
  end

  always_comb assume (rst_n == (32'(init_count_q) >= RESET_CYCLES));

  // ---------------------------------------------------------------------------
  // Block under proof
  // ---------------------------------------------------------------------------
  logic        map_valid;
  logic [15:0] map_threshold;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq;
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

  pk_cmap u_cmap (
      .clk          (clk),
      .rst_n        (rst_n),
      .tap_valid    (tap_valid),
      .tap_range    (tap_range),
      .tap_level    (tap_level),
      .tap_first    (tap_first),
      .tap_last     (tap_last),
      .tap_len      (tap_len),
      .tap_m        (tap_m),
      .tap_azim     (tap_azim),
      .tap_seq      (tap_seq),
      .tap_short    (tap_short),
      .tap_lost     (tap_lost),
      .map_valid    (map_valid),
      .map_threshold(map_threshold),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

  // ---------------------------------------------------------------------------
  // Tap as the detector drives it
  // ---------------------------------------------------------------------------
  // One beat per 8 cycles, L beats in range order with the same group
  // fields, short groups. A first beat may cut an open group, as a reset of
  // the detector alone does.
  logic        grp_open_q;
  logic [11:0] grp_range_q;
  logic [12:0] grp_len_q;
  logic [15:0] grp_azim_q;
  logic [ 4:0] grp_m_q;
  logic [ 2:0] gap_q;
  logic        gap_full_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grp_open_q  <= 1'b0;
      grp_range_q <= '0;
      grp_len_q   <= '0;
      grp_azim_q  <= '0;
      grp_m_q     <= '0;
      gap_q       <= '0;
      gap_full_q  <= 1'b1;
    end else begin
      if (tap_valid) begin
        grp_open_q  <= !tap_last;
        grp_range_q <= tap_range;
        grp_len_q   <= tap_len;
        grp_azim_q  <= tap_azim;
        grp_m_q     <= tap_m;
        gap_q       <= '0;
        gap_full_q  <= 1'b0;
      end else if (!gap_full_q) begin
        gap_q      <= gap_q + 1'b1;
        gap_full_q <= (gap_q == 3'd6);
      end
    end
  end

  always_comb begin
    if (tap_valid) assume (gap_full_q);
    if (grp_open_q && gap_full_q && !(tap_valid && tap_first)) assume (tap_valid);
    if (tap_valid) begin
      assume (tap_len >= 13'd1 && tap_len <= 13'(LEN_MAX) && tap_m >= 5'd1 && tap_m <= 5'd16);
      assume (tap_last == (13'(tap_range) == tap_len - 13'd1));
      if (tap_first) begin
        assume (tap_range == 12'd0);
      end else begin
        assume (grp_open_q && tap_range == grp_range_q + 12'd1 && tap_len == grp_len_q);
        assume (tap_azim == grp_azim_q && tap_m == grp_m_q);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // APB host
  // ---------------------------------------------------------------------------
  logic        apb_setup_q;
  logic        apb_wait_q;
  logic [48:0] apb_req_q;

  wire  [48:0] apb_req = {pwrite, paddr, pwdata, pstrb};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_setup_q <= 1'b0;
      apb_wait_q  <= 1'b0;
      apb_req_q   <= '0;
    end else begin
      apb_setup_q <= psel && !penable;
      apb_wait_q  <= psel && penable && !pready;
      apb_req_q   <= apb_req;
    end
  end

  // Only CTRL is written, so that the geometry keeps its reset values, and
  // the azimuth falls in four bins of the reset AB.
  always_comb begin
    if (psel && pwrite) assume (paddr == 12'h004 && pstrb == 4'hF);
    if (tap_valid) assume (tap_azim[13:0] == 14'd0);
  end

  always_comb begin
    if (penable) assume (psel);
    if (apb_setup_q || apb_wait_q) assume (psel && penable && apb_req == apb_req_q);
    else assume (!penable);
  end

  // ---------------------------------------------------------------------------
  // Memory: answers only what it was asked
  // ---------------------------------------------------------------------------
  logic [9:0] rd_owed_q;
  logic [9:0] w_owed_q;
  logic [3:0] b_owed_q;

  wire        ar_hs = m_axi_arvalid && m_axi_arready;
  wire        r_hs = m_axi_rvalid && m_axi_rready;
  wire        aw_hs = m_axi_awvalid && m_axi_awready;
  wire        w_hs = m_axi_wvalid && m_axi_wready;
  wire        b_hs = m_axi_bvalid && m_axi_bready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_owed_q <= '0;
      w_owed_q  <= '0;
      b_owed_q  <= '0;
    end else begin
      rd_owed_q <= rd_owed_q + (ar_hs ? {2'b0, m_axi_arlen} + 10'd1 : 10'd0) - 10'(r_hs);
      w_owed_q  <= w_owed_q + (aw_hs ? {2'b0, m_axi_awlen} + 10'd1 : 10'd0) - 10'(w_hs);
      b_owed_q  <= b_owed_q + 4'(w_hs && m_axi_wlast) - 4'(b_hs);
    end
  end

  always_comb begin
    if (m_axi_rvalid) assume (rd_owed_q != '0);
    if (m_axi_bvalid) assume (b_owed_q != '0);
  end

  // The synchronizer's stages start free, so the checks wait until the
  // block's own reset has been seen and has ended.
  logic reset_seen_q = 1'b0;

  always_ff @(posedge clk) begin
    if (!u_cmap.rst_sync_n) reset_seen_q <= 1'b1;
  end

  wire live = rst_n && u_cmap.rst_sync_n && reset_seen_q;

  // ===========================================================================
  // AXI valids while rst_n is low
  // ===========================================================================
  // rst_n is low in the first cycles, while the synchronizer and the AXI
  // engine are still in any state, as a running engine is at a fall of
  // rst_n. The valids must be low all the same.
  always_comb if (!rst_n) assert (!m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid);

  // ===========================================================================
  // Read after write
  // ===========================================================================
  wire       rd_issue = u_cmap.rd_cmd_valid && u_cmap.rd_cmd_ready;
  wire       wr_issue = u_cmap.wr_cmd_valid && u_cmap.wr_cmd_ready;
  logic       wr_busy_q;
  logic [9:0] wr_bin_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_busy_q <= 1'b0;
      wr_bin_q  <= '0;
    end else if (wr_issue) begin
      wr_busy_q <= 1'b1;
      wr_bin_q  <= u_cmap.wr_cmd_bin;
    end else if (u_cmap.wr_done) begin
      wr_busy_q <= 1'b0;
    end
  end

  always_comb if (live) begin
    if (wr_issue) assert (!wr_busy_q || u_cmap.wr_done);
    if (rd_issue) assert (!(wr_busy_q && !u_cmap.wr_done && wr_bin_q == u_cmap.rd_cmd_bin));
  end

  // ===========================================================================
  // Row buffer and accumulator ownership
  // ===========================================================================
  wire       fill_active = u_cmap.u_vis.u_buf.eng_state_q == 3'd4;
  wire       wout_active = u_cmap.wf_have;

  always_comb if (live) begin
    for (int row = 0; row < 3; row++) begin
      assert (2'(u_cmap.buf_fill[row]) + 2'(u_cmap.buf_zero[row]) + 2'(u_cmap.buf_upd[row]) +
              2'(u_cmap.buf_cell[row]) + 2'(u_cmap.buf_fetch[row]) <= 2'd1);
    end
    if (u_cmap.cell_rd_en) assert (u_cmap.cell_rd_buf != 2'd3);
    if (u_cmap.rd_beat_valid) assert (fill_active);
    if (u_cmap.cell_rd_en && fill_active) assert (u_cmap.cell_rd_buf != u_cmap.own_fill_buf);
    if (u_cmap.cell_rd_en && u_cmap.own_upd_run) begin
      assert (u_cmap.cell_rd_buf != u_cmap.own_upd_buf);
    end
    if (u_cmap.own_upd_run && fill_active) assert (u_cmap.own_upd_buf != u_cmap.own_fill_buf);
    if (u_cmap.own_upd_run && wout_active) assert (u_cmap.own_upd_buf != u_cmap.own_wout_buf);
    if (fill_active && wout_active) assert (u_cmap.own_fill_buf != u_cmap.own_wout_buf);
    if (u_cmap.upd_row_en || u_cmap.upd_acc_rd_en || u_cmap.upd_acc_wr_en) begin
      assert (u_cmap.own_upd_run);
    end
    if (u_cmap.cell_acc_en && u_cmap.own_upd_run) begin
      assert (u_cmap.cell_acc_sel != u_cmap.own_upd_acc);
    end
    if (u_cmap.u_vis.g_live && u_cmap.u_vis.g_acc) begin
      assert (!u_cmap.slot_valid[u_cmap.u_vis.g_acc_sel]);
    end
    if (u_cmap.upd_start) begin
      assert (!u_cmap.cell_acc_busy[u_cmap.slot_head]);
      assert (!u_cmap.own_upd_run);
    end
    if (u_cmap.own_upd_run) assert (!u_cmap.buf_eng[u_cmap.own_upd_buf]);
  end

  // ===========================================================================
  // Return latency and whole groups
  // ===========================================================================
  logic [LAT-1:0] beat_q;
  logic [LAT-1:0] first_q;
  logic           ret_open_q;
  logic           ret_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q      <= '0;
      first_q     <= '0;
      ret_open_q  <= 1'b0;
      ret_valid_q <= 1'b0;
    end else begin
      beat_q  <= {beat_q[LAT-2:0], tap_valid};
      first_q <= {first_q[LAT-2:0], tap_valid && tap_first};
      if (beat_q[LAT-1]) begin
        ret_open_q  <= first_q[LAT-1] || ret_open_q;
        ret_valid_q <= first_q[LAT-1] ? map_valid : ret_valid_q;
      end
    end
  end

  // The rules under which the cell path alone is proved
  wire s1_first_beat = u_cmap.u_cell.s1_valid && u_cmap.u_cell.s1_first;

  always_comb if (live) begin
    if (u_cmap.dec_beat) assert (u_cmap.u_cell.s1_valid);
    if (u_cmap.dec_load) assert (s1_first_beat && u_cmap.dec_beat);
    if (s1_first_beat) assert (u_cmap.dec_beat == u_cmap.dec_load);
    if (u_cmap.dec_load) assert (u_cmap.dec_buf != 2'd3);
  end

  always_comb if (live) begin
    if (map_valid) assert (beat_q[LAT-1]);
    if (!map_valid) assert (map_threshold == 16'h0000);
    if (beat_q[LAT-1] && !first_q[LAT-1] && ret_open_q) assert (map_valid == ret_valid_q);
  end

  // ---------------------------------------------------------------------------
  // Reach
  // ---------------------------------------------------------------------------
  always_comb if (live) begin
    cover (u_cmap.upd_start);
  end

endmodule
