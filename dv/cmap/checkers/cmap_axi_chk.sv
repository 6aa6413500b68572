// =============================================================================
// cmap_axi_chk.sv : AXI4 rules of the clutter map master port
// =============================================================================

module cmap_axi_chk #(
    parameter string NAME         = "axi",
    parameter int    OUTSTANDING  = 4,
    parameter bit    FULL_STROBES = 1,
    parameter bit    RELEASE      = 1
) (
    input logic        clk,
    input logic        rst_n,
    input logic [31:0] awaddr,
    input logic [ 7:0] awlen,
    input logic [ 2:0] awsize,
    input logic [ 1:0] awburst,
    input logic [ 3:0] awcache,
    input logic [ 2:0] awprot,
    input logic        awvalid,
    input logic        awready,
    input logic [63:0] wdata,
    input logic [ 7:0] wstrb,
    input logic        wlast,
    input logic        wvalid,
    input logic        wready,
    input logic [ 1:0] bresp,
    input logic        bvalid,
    input logic        bready,
    input logic [31:0] araddr,
    input logic [ 7:0] arlen,
    input logic [ 2:0] arsize,
    input logic [ 1:0] arburst,
    input logic [ 3:0] arcache,
    input logic [ 2:0] arprot,
    input logic        arvalid,
    input logic        arready,
    input logic [63:0] rdata,
    input logic [ 1:0] rresp,
    input logic        rlast,
    input logic        rvalid,
    input logic        rready
);

  localparam int ROW_SHIFT  = 11;
  localparam int PAGE_BYTES = 4096;
  localparam int MAX_LEN    = 15;

  default clocking axi_cb @(posedge clk);
  endclocking

  // A random initial state can leave the reset low from the first edge
  logic clock_seen = 1'b0;

  always_ff @(posedge clk) clock_seen <= 1'b1;

  wire aw_fire = awvalid && awready;
  wire w_fire  = wvalid && wready;
  wire b_fire  = bvalid && bready;
  wire ar_fire = arvalid && arready;
  wire r_fire  = rvalid && rready;

  // ===========================================================================
  // Burst tracking
  // ===========================================================================
  // State is updated with blocking statements at the clock edge, so the
  // concurrent assertions sample it as it stood after the previous edge.
  int          aw_lens     [$];
  int          ar_lens     [$];
  int          early_lens  [$];
  logic [20:0] write_rows  [$];
  int          row_writes  [logic [20:0]];
  int          w_beat;
  int          r_beat;
  int          aw_taken;
  int          w_started;
  int          b_taken;
  int          reads_open;
  int          writes_open;
  bit          ar_waiting;
  bit          aw_head_valid;
  int          aw_head_len;
  bit          early_valid;
  int          early_len;
  int          r_expected;

  // counters for the run summary
  int          ar_count    = 0;
  int          aw_count    = 0;
  int          w_ahead     = 0;
  int          peak_reads  = 0;
  int          peak_writes = 0;
  int          error_resps = 0;
  int          raw_errors  = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_lens.delete();
      ar_lens.delete();
      early_lens.delete();
      write_rows.delete();
      row_writes.delete();
      w_beat      = 0;
      r_beat      = 0;
      aw_taken    = 0;
      w_started   = 0;
      b_taken     = 0;
      reads_open  = 0;
      ar_waiting  = 1'b0;
    end else begin

      // read of a row with a write unanswered, at the cycle the read is issued
      if (arvalid && !ar_waiting) begin
        if (row_writes.exists(araddr[31:ROW_SHIFT]) ||
            (awvalid && awaddr[31:ROW_SHIFT] == araddr[31:ROW_SHIFT])) begin
          raw_errors++;
          cmap_tb_pkg::assert_failures++;
          $error("%s: read of row %06h issued while a write of it is unanswered", NAME,
                 araddr[31:ROW_SHIFT]);
        end
      end
      ar_waiting = arvalid && !arready;

      // Write data may run ahead of its address, so each completed data
      // burst pairs with the oldest address still without data, or waits.
      if (aw_fire) begin
        aw_count++;
        aw_taken++;
        if (early_lens.size() != 0) void'(early_lens.pop_front());
        else aw_lens.push_back(int'(awlen));
        write_rows.push_back(awaddr[31:ROW_SHIFT]);
        if (row_writes.exists(awaddr[31:ROW_SHIFT])) row_writes[awaddr[31:ROW_SHIFT]]++;
        else row_writes[awaddr[31:ROW_SHIFT]] = 1;
      end

      if (w_fire) begin
        if (w_beat == 0) w_started++;
        if (wlast) begin
          if (aw_lens.size() != 0) begin
            void'(aw_lens.pop_front());
          end else begin
            early_lens.push_back(w_beat + 1);
            w_ahead++;
          end
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end

      if (b_fire) begin
        b_taken++;
        if (bresp != 2'b00) error_resps++;
        if (write_rows.size() != 0) begin
          row_writes[write_rows[0]]--;
          if (row_writes[write_rows[0]] == 0) row_writes.delete(write_rows[0]);
          void'(write_rows.pop_front());
        end
      end

      if (ar_fire) begin
        ar_count++;
        ar_lens.push_back(int'(arlen));
        reads_open++;
      end
      if (r_fire) begin
        if (rresp != 2'b00) error_resps++;
        if (rlast) begin
          r_beat = 0;
          if (ar_lens.size() != 0) void'(ar_lens.pop_front());
          reads_open--;
        end else begin
          r_beat++;
        end
      end
    end

    // A write is open from its address or its first data beat, whichever
    // comes first, until its response.
    writes_open   = (aw_taken > w_started ? aw_taken : w_started) - b_taken;
    aw_head_valid = aw_lens.size() != 0;
    aw_head_len   = aw_head_valid ? aw_lens[0] : 0;
    early_valid   = early_lens.size() != 0;
    early_len     = early_valid ? early_lens[0] : 0;
    r_expected    = ar_lens.size() != 0 ? ar_lens[0] : -1;
    if (reads_open > peak_reads) peak_reads = reads_open;
    if (writes_open > peak_writes) peak_writes = writes_open;
  end

  wire w_known     = aw_head_valid || (aw_fire && !early_valid);
  wire [7:0] w_len = aw_head_valid ? 8'(aw_head_len) : awlen;

  // ===========================================================================
  // Reset
  // ===========================================================================
  // Valids are low while rst_n is low, as the protocol requires of ARESETn.
  // A master behind a reset synchronizer (RELEASE) is also in reset in each
  // cycle that comes two cycles after one in which rst_n is low.
  logic [1:0] rst_seen = 2'b11;

  always_ff @(posedge clk) rst_seen <= {rst_seen[0], rst_n};

  wire in_reset = !rst_n || (RELEASE && !rst_seen[1]);

  a_reset_idle :
  assert property (in_reset && clock_seen |-> !awvalid && !wvalid && !arvalid)
  else begin
    cmap_tb_pkg::assert_failures++;
    $error("%s: master valid high during reset", NAME);
  end

  // With rst_n rising in cycle r, valids stay low through cycle r + 2 and
  // the response readies are high from cycle r + 2 on.
  int since_reset;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_reset = 0;
    else if (since_reset < 3) since_reset++;
  end

  a_release_idle :
  assert property (disable iff (!rst_n) RELEASE && clock_seen && since_reset < 3 |->
      !awvalid && !wvalid && !arvalid)
  else begin
    cmap_tb_pkg::assert_failures++;
    $error("%s: master valid high within three cycles of reset", NAME);
  end

  a_release_ready :
  assert property (disable iff (!rst_n) RELEASE && since_reset >= 2 |-> rready && bready)
  else begin
    cmap_tb_pkg::assert_failures++;
    $error("%s: rready %0d bready %0d after reset", NAME, rready, bready);
  end

  a_known :
  assert property (rst_n |-> !$isunknown({awvalid, wvalid, arvalid, bready, rready}))
  else begin
    cmap_tb_pkg::assert_failures++;
    $error("%s: master handshake signal unknown", NAME);
  end

  // ===========================================================================
  // Valid held, payload stable
  // ===========================================================================
  a_aw_hold :
  assert property (disable iff (!rst_n) awvalid && !awready |=>
      awvalid && $stable({awaddr, awlen, awsize, awburst, awcache, awprot}))
  else begin
    cmap_tb_pkg::assert_failures++;
    $error("%s: AW withdrawn or changed before its handshake", NAME);
  end

  a_w_hold :
  assert property (disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable({wdata, wstrb, wlast}))
  else begin
    cmap_tb_pkg::assert_failures++;
    $error("%s: W withdrawn or changed before its handshake", NAME);
  end

  a_ar_hold :
  assert property (disable iff (!rst_n) arvalid && !arready |=>
      arvalid && $stable({araddr, arlen, arsize, arburst, arcache, arprot}))
  else begin
    cmap_tb_pkg::assert_failures++;
    $error("%s: AR withdrawn or changed before its handshake", NAME);
  end

  a_r_hold :
  assert property (disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable({rdata, rresp, rlast}))
  else begin
    cmap_tb_pkg::assert_failures++;
    $error("%s: R withdrawn or changed before its handshake", NAME);
  end

  a_b_hold :
  assert property (disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(bresp))
  else begin
    cmap_tb_pkg::assert_failures++;
    $error("%s: B withdrawn or changed before its handshake", NAME);
  end

  // ===========================================================================
  // Burst form
  // ===========================================================================
  a_aw_form :
  assert property (disable iff (!rst_n) awvalid |->
      awsize == 3'd3 && awburst == 2'b01 && awlen <= MAX_LEN && awaddr[2:0] == 3'd0)
  else begin
    cmap_tb_pkg::assert_failures++;
    $error("%s: AW size %0d burst %0d len %0d addr %08h", NAME, awsize, awburst, awlen, awaddr);
  end

  a_ar_form :
  assert property (disable iff (!rst_n) arvalid |->
      arsize == 3'd3 && arburst == 2'b01 && arlen <= MAX_LEN && araddr[2:0] == 3'd0)
  else begin
    cmap_tb_pkg::assert_failures++;
    $error("%s: AR size %0d burst %0d len %0d addr %08h", NAME, arsize, arburst, arlen, araddr);
  end

  a_aw_page :
  assert property (disable iff (!rst_n) awvalid |->
      int'(awaddr[11:0]) + 8 * (int'(awlen) + 1) <= PAGE_BYTES)
  else begin
    cmap_tb_pkg::assert_failures++;
    $error("%s: write burst at %08h len %0d crosses 4 KiB", NAME, awaddr, awlen);
  end

  a_ar_page :
  assert property (disable iff (!rst_n) arvalid |->
      int'(araddr[11:0]) + 8 * (int'(arlen) + 1) <= PAGE_BYTES)
  else begin
    cmap_tb_pkg::assert_failures++;
    $error("%s: read burst at %08h len %0d crosses 4 KiB", NAME, araddr, arlen);
  end

  a_w_strobes :
  assert property (disable iff (!rst_n) wvalid && FULL_STROBES |-> wstrb == 8'hFF)
  else begin
    cmap_tb_pkg::assert_failures++;
    $error("%s: WSTRB %02h", NAME, wstrb);
  end

  // ===========================================================================
  // Write data against its address
  // ===========================================================================
  a_wlast :
  assert property (disable iff (!rst_n) wvalid && w_known |-> wlast == (w_beat == int'(w_len)))
  else begin
    cmap_tb_pkg::assert_failures++;
    $error("%s: WLAST %0d on beat %0d of a %0d-beat burst", NAME, wlast, w_beat, w_len + 1);
  end

  a_w_ahead_len :
  assert property (disable iff (!rst_n) aw_fire && early_valid |-> int'(awlen) + 1 == early_len)
  else begin
    cmap_tb_pkg::assert_failures++;
    $error("%s: AWLEN %0d after %0d data beats sent ahead", NAME, awlen, early_len);
  end

  a_w_ahead_len_max :
  assert property (disable iff (!rst_n) wvalid && !w_known |-> w_beat <= MAX_LEN)
  else begin
    cmap_tb_pkg::assert_failures++;
    $error("%s: more than 16 data beats ahead of their address", NAME);
  end

  // ===========================================================================
  // Outstanding bursts and responses
  // ===========================================================================
  a_reads_open :
  assert property (disable iff (!rst_n) reads_open <= OUTSTANDING)
  else begin
    cmap_tb_pkg::assert_failures++;
    $error("%s: %0d read bursts outstanding", NAME, reads_open);
  end

  a_writes_open :
  assert property (disable iff (!rst_n) writes_open <= OUTSTANDING)
  else begin
    cmap_tb_pkg::assert_failures++;
    $error("%s: %0d write bursts outstanding", NAME, writes_open);
  end

  a_r_expected :
  assert property (disable iff (!rst_n) rvalid |-> reads_open > 0)
  else begin
    cmap_tb_pkg::assert_failures++;
    $error("%s: read data with no read outstanding", NAME);
  end

  a_rlast :
  assert property (disable iff (!rst_n) rvalid && reads_open > 0 |-> rlast == (r_beat == r_expected))
  else begin
    cmap_tb_pkg::assert_failures++;
    $error("%s: RLAST %0d on beat %0d of a %0d-beat burst", NAME, rlast, r_beat, r_expected + 1);
  end

  a_b_expected :
  assert property (disable iff (!rst_n) bvalid |-> aw_taken > b_taken && w_started > b_taken)
  else begin
    cmap_tb_pkg::assert_failures++;
    $error("%s: write response with no write outstanding", NAME);
  end

  final
    $display("AXI %s ar=%0d aw=%0d peak_reads=%0d peak_writes=%0d w_ahead=%0d error_resps=%0d read_after_write=%0d",
             NAME, ar_count, aw_count, peak_reads, peak_writes, w_ahead, error_resps, raw_errors);

endmodule
