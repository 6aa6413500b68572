// =============================================================================
// tb_pk_cmap_smoke.sv : clutter map bring-up with a simple memory
// =============================================================================

module tb;

  `include "pk_cmap_link.vh"
  `include "pk_cmap_defs.vh"

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int BASE = 32'h0001_0000;
  localparam int OFFSET = 16'h0400;
  localparam int GAP = 80;  // cycles between the last beat and the next group
  localparam int TIMEOUT = 4000000;

  int           lat_min = 5;
  int           lat_max = 60;
  int           ready_pct = 70;
  int           rerr_pct = 0;
  int           werr_pct = 0;
  string        test = "smoke";

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  logic         tap_valid = 1'b0;
  logic  [11:0] tap_range = '0;
  logic  [15:0] tap_level = '0;
  logic         tap_first = 1'b0;
  logic         tap_last = 1'b0;
  logic  [12:0] tap_len = '0;
  logic  [ 4:0] tap_m = 5'd1;
  logic  [15:0] tap_azim = '0;
  logic  [15:0] tap_seq = '0;
  logic         tap_short = 1'b0;
  logic         tap_lost = 1'b0;
  logic         map_valid;
  logic  [15:0] map_threshold;
  logic         psel = 1'b0;
  logic         penable = 1'b0;
  logic         pwrite = 1'b0;
  logic  [11:0] paddr = '0;
  logic  [31:0] pwdata = '0;
  logic  [ 3:0] pstrb = 4'hF;
  logic  [31:0] prdata;
  logic         pready;
  logic         pslverr;
  logic         irq;

  logic  [31:0] awaddr;
  logic  [ 7:0] awlen;
  logic  [ 2:0] awsize;
  logic  [ 1:0] awburst;
  logic  [ 3:0] awcache;
  logic  [ 2:0] awprot;
  logic         awvalid;
  logic         awready = 1'b0;
  logic  [63:0] wdata;
  logic  [ 7:0] wstrb;
  logic         wlast;
  logic         wvalid;
  logic         wready = 1'b0;
  logic  [ 1:0] bresp = 2'b00;
  logic         bvalid = 1'b0;
  logic         bready;
  logic  [31:0] araddr;
  logic  [ 7:0] arlen;
  logic  [ 2:0] arsize;
  logic  [ 1:0] arburst;
  logic  [ 3:0] arcache;
  logic  [ 2:0] arprot;
  logic         arvalid;
  logic         arready = 1'b0;
  logic  [63:0] rdata = '0;
  logic  [ 1:0] rresp = 2'b00;
  logic         rlast = 1'b0;
  logic         rvalid = 1'b0;
  logic         rready;

  pk_cmap dut (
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
      .pprot        (3'b000),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq),
      .m_axi_awaddr (awaddr),
      .m_axi_awlen  (awlen),
      .m_axi_awsize (awsize),
      .m_axi_awburst(awburst),
      .m_axi_awcache(awcache),
      .m_axi_awprot (awprot),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(awready),
      .m_axi_wdata  (wdata),
      .m_axi_wstrb  (wstrb),
      .m_axi_wlast  (wlast),
      .m_axi_wvalid (wvalid),
      .m_axi_wready (wready),
      .m_axi_bresp  (bresp),
      .m_axi_bvalid (bvalid),
      .m_axi_bready (bready),
      .m_axi_araddr (araddr),
      .m_axi_arlen  (arlen),
      .m_axi_arsize (arsize),
      .m_axi_arburst(arburst),
      .m_axi_arcache(arcache),
      .m_axi_arprot (arprot),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(arready),
      .m_axi_rdata  (rdata),
      .m_axi_rresp  (rresp),
      .m_axi_rlast  (rlast),
      .m_axi_rvalid (rvalid),
      .m_axi_rready (rready)
  );

  // The reset synchronizer's stages start unknown in silicon, and the block
  // is undefined until two edges with rst_n low have passed. They start at 0
  // here, as after those edges, so that the bound checkers see the block in
  // reset from the first edge. Every other register keeps its start state.
  initial dut.u_rst_sync.rst_sync_q = '0;

  always #5 clk = !clk;

  longint cycle = 0;
  int errors = 0;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (cycle == TIMEOUT) begin
      $display("TB FAIL test=%s cycle limit %0d reached", test, TIMEOUT);
      $fatal(1, "cycle limit");
    end
  end

  // ---------------------------------------------------------------------------
  // Memory
  // ---------------------------------------------------------------------------
  typedef struct {
    longint      due;
    logic [31:0] addr;
    int          beats;
    bit          err;
  } burst_t;

  logic [63:0] mem[longint];
  burst_t rd_q[$];
  burst_t aw_q[$];
  burst_t b_q[$];
  int rd_beat = 0;
  int w_beat = 0;

  // A directed scene may fix the latency of one bin's reads or writes
  int read_hold[int];
  int write_hold[int];

  function automatic longint latency(input logic [31:0] addr, input bit write);
    int bin = (addr - BASE) >> 11;
    if (!write && read_hold.exists(bin)) return cycle + read_hold[bin];
    if (write && write_hold.exists(bin)) return cycle + write_hold[bin];
    return cycle + $urandom_range(lat_max, lat_min);
  endfunction

  function automatic logic [63:0] mem_word(input logic [31:0] addr);
    return mem.exists(addr) ? mem[addr] : 64'hDEAD_BEEF_DEAD_BEEF;
  endfunction

  // The memory port is reset with the block, so that no old response
  // answers a new request. The block's valids must be low while rst_n is low.
  always @(posedge clk) begin
    burst_t b;
    if (!rst_n && (arvalid || awvalid || wvalid)) begin
      $display("TB FAIL test=%s valid high while rst_n is low, ar %0d aw %0d w %0d", test,
               arvalid, awvalid, wvalid);
      errors++;
    end
    if (!rst_n) begin
      rd_q.delete();
      aw_q.delete();
      b_q.delete();
      rd_beat = 0;
      w_beat  = 0;
      rvalid <= 1'b0;
      bvalid <= 1'b0;
    end
    arready <= rst_n && ($urandom_range(99) < ready_pct);
    awready <= rst_n && ($urandom_range(99) < ready_pct);
    wready  <= rst_n && ($urandom_range(99) < ready_pct);

    if (rst_n && arvalid && arready) begin
      if (arsize != 3'd3 || arburst != 2'b01 || arlen > 8'd15 ||
          (araddr[11:0] + (arlen + 1) * 8 > 13'h1000)) begin
        $display("TB FAIL test=%s bad read burst %h len %0d", test, araddr, arlen);
        errors++;
      end
      b.due   = latency(araddr, 1'b0);
      b.addr  = araddr;
      b.beats = arlen + 1;
      rd_q.push_back(b);
    end

    if (rst_n && rvalid && rready) begin
      rd_beat++;
      if (rlast) begin
        void'(rd_q.pop_front());
        rd_beat = 0;
      end
    end
    if (!rvalid || rready) begin
      rvalid <= 1'b0;
      if (rd_q.size() > 0 && rd_q[0].due <= cycle && !(rvalid && rlast) && ($urandom_range(
              99
          ) < ready_pct)) begin
        rvalid <= 1'b1;
        rdata  <= rd_q[0].err ? 64'hBAD0_BAD0_BAD0_BAD0 : mem_word(rd_q[0].addr + rd_beat * 8);
        rresp  <= rd_q[0].err ? 2'b10 : 2'b00;
        rlast  <= (rd_beat == rd_q[0].beats - 1);
      end
    end

    if (rst_n && awvalid && awready) begin
      if (awsize != 3'd3 || awburst != 2'b01 || awlen > 8'd15 ||
          (awaddr[11:0] + (awlen + 1) * 8 > 13'h1000)) begin
        $display("TB FAIL test=%s bad write burst %h len %0d", test, awaddr, awlen);
        errors++;
      end
      b.due   = 0;
      b.addr  = awaddr;
      b.beats = awlen + 1;
      aw_q.push_back(b);
    end

    if (rst_n && wvalid && wready) begin
      if (aw_q.size() == 0) begin
        $display("TB FAIL test=%s write data before its address", test);
        errors++;
      end else begin
        if (wstrb != 8'hFF || wlast != (w_beat == aw_q[0].beats - 1)) begin
          $display("TB FAIL test=%s bad write beat", test);
          errors++;
        end
        mem[aw_q[0].addr+w_beat*8] = wdata;
        if (w_beat < aw_q[0].beats - 1) check_word(aw_q[0].addr + w_beat * 8, wdata);
        w_beat++;
        if (wlast) begin
          b = aw_q.pop_front();
          w_beat = 0;
          b.due = latency(b.addr, 1'b1);
          b.err = ($urandom_range(99) < werr_pct);
          b_q.push_back(b);
        end
      end
    end

    if (rst_n && bvalid && bready) begin
      void'(b_q.pop_front());
    end
    if (!bvalid || bready) begin
      bvalid <= 1'b0;
      if (b_q.size() > 0 && b_q[0].due <= cycle) begin
        bvalid <= 1'b1;
        bresp  <= b_q[0].err ? 2'b10 : 2'b00;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Scene levels and the return check
  // ---------------------------------------------------------------------------
  int rs = 1;
  int ab = 4;

  function automatic logic [15:0] cell_peak(input int bin, input int map_cell);
    return 16'h1000 + 16'(bin * 16'h100) + 16'(map_cell * 16'h10);
  endfunction

  // A map cell's peak sits on its first range cell
  function automatic logic [15:0] range_level(input int bin, input int range);
    return cell_peak(bin, range >> rs) - 16'((range & ((1 << rs) - 1)) * 3);
  endfunction

  typedef struct {
    longint at;
    int     bin;
    int     map_cell;
    int     group;
    bit     first;
  } beat_t;

  beat_t ret_q[$];
  bit group_valid[int];
  int valid_groups = 0;

  // Every entry of a written word other than the row's last word is its map
  // cell's peak, whatever the visits, errors and clears before it.
  function automatic void check_word(input logic [31:0] addr, input logic [63:0] data);
    int bin = (addr - BASE) >> 11;
    int word = ((addr - BASE) >> 3) & 255;
    for (int lane = 0; lane < 4; lane++) begin
      if (data[16*lane+:16] != cell_peak(bin, 4 * word + lane)) begin
        $display("TB FAIL test=%s row %0d entry %0d written as %h, expected %h", test, bin,
                 4 * word + lane, data[16*lane+:16], cell_peak(bin, 4 * word + lane));
        errors++;
      end
    end
  endfunction

  always @(posedge clk) begin
    beat_t beat;
    if (tap_valid) begin
      beat.at = cycle + PK_CMAP_LAT;
      beat.bin = tap_azim >> (16 - ab);
      beat.map_cell = tap_range >> rs;
      beat.group = tap_seq;
      beat.first = tap_first;
      ret_q.push_back(beat);
    end
    if (ret_q.size() > 0 && ret_q[0].at == cycle) begin
      beat = ret_q.pop_front();
      if (beat.first) begin
        group_valid[beat.group] = map_valid;
        if (map_valid) valid_groups++;
      end else if (group_valid[beat.group] != map_valid) begin
        $display("TB FAIL test=%s group %0d changed validity at cell %0d", test, beat.group,
                 beat.map_cell);
        errors++;
      end
      if (map_valid && map_threshold != cell_peak(beat.bin, beat.map_cell) + OFFSET) begin
        $display("TB FAIL test=%s group %0d bin %0d cell %0d threshold %h expected %h", test,
                 beat.group, beat.bin, beat.map_cell, map_threshold, cell_peak(
                 beat.bin, beat.map_cell) + OFFSET);
        errors++;
      end
    end else if (map_valid) begin
      $display("TB FAIL test=%s return valid outside a return slot at cycle %0d", test, cycle);
      errors++;
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  int seq = 0;
  int gap = GAP;
  bit enabled = 1'b0;
  int accepted = 0;
  logic [4:0] sweeps = 5'd1;

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data);
    @(posedge clk);
    psel   <= 1'b1;
    pwrite <= 1'b1;
    paddr  <= addr;
    pwdata <= data;
    @(posedge clk);
    penable <= 1'b1;
    do @(posedge clk); while (!pready);
    if (pslverr) begin
      $display("TB FAIL test=%s write of %h to %h refused", test, data, addr);
      errors++;
    end
    psel    <= 1'b0;
    penable <= 1'b0;
    if (addr == CMAP_REG_CTRL) enabled = data[0];
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data);
    @(posedge clk);
    psel   <= 1'b1;
    pwrite <= 1'b0;
    paddr  <= addr;
    @(posedge clk);
    penable <= 1'b1;
    do @(posedge clk); while (!pready);
    data = prdata;
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  // A group sent with fewer beats than its length is cut by the next one
  task automatic group(input int bin, input int len, input bit short = 1'b0, input int sent = 0);
    for (int range = 0; range < (sent > 0 ? sent : len); range++) begin
      @(posedge clk);
      if (range == 0 && enabled) accepted++;
      tap_valid <= 1'b1;
      tap_range <= 12'(range);
      tap_level <= range_level(bin, range);
      tap_first <= (range == 0);
      tap_last  <= (range == len - 1);
      tap_len   <= 13'(len);
      tap_m     <= sweeps;
      tap_azim  <= 16'(bin << (16 - ab));
      tap_seq   <= 16'(seq);
      tap_short <= short;
      @(posedge clk);
      tap_valid <= 1'b0;
      repeat (6) @(posedge clk);
    end
    seq++;
    repeat (gap) @(posedge clk);
  endtask

  task automatic configure(input int learn);
    apb_write(CMAP_REG_BASE, BASE);
    apb_write(CMAP_REG_GEOM, 32'((ab << 8) | rs));
    apb_write(CMAP_REG_UPDATE, 32'((learn << 8) | 3));
    apb_write(CMAP_REG_OFFSET, OFFSET);
    apb_write(CMAP_REG_CTRL, 32'h1);
  endtask

  task automatic reset_block();
    @(posedge clk);
    rst_n <= 1'b0;
    repeat ($urandom_range(8, 2)) @(posedge clk);
    rst_n <= 1'b1;
    enabled = 1'b0;
    accepted = 0;
    rs = 2;
    ab = 8;
    repeat (2) @(posedge clk);
  endtask

  function automatic void expect_valid(input int first, input int last, input string what);
    for (int g = first; g <= last; g++) begin
      if (!group_valid.exists(g) || !group_valid[g]) begin
        $display("TB FAIL test=%s %s group %0d not valid", test, what, g);
        errors++;
      end
    end
  endfunction

  function automatic void expect_invalid(input int first, input int last, input string what);
    for (int g = first; g <= last; g++) begin
      if (!group_valid.exists(g) || group_valid[g]) begin
        $display("TB FAIL test=%s %s group %0d valid", test, what, g);
        errors++;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Directed scenes
  // ---------------------------------------------------------------------------
  task automatic smoke();
    int rotation_first;
    int stare_first;

    // Rotation at L = 64, RS 1, 16 bins, LEARN 2
    rs = 1;
    ab = 4;
    configure(2);
    rotation_first = seq;
    for (int scan = 0; scan < 6; scan++) begin
      for (int bin = 0; bin < 16; bin++) begin
        group(bin, 64);
      end
    end
    repeat (PK_CMAP_LAT + 2) @(posedge clk);
    expect_valid(rotation_first + 32, rotation_first + 95, "rotation");

    // Sector scan with reversals
    for (int sweep = 0; sweep < 3; sweep++) begin
      for (int bin = 3; bin <= 7; bin++) group(bin, 64);
      for (int bin = 6; bin >= 4; bin--) group(bin, 64);
    end

    // Staring antenna past VISIT_MAX at L = 16, LEARN 1, after a clear
    apb_write(CMAP_REG_UPDATE, 32'h0000_0103);
    apb_write(CMAP_REG_CTRL, 32'h3);
    stare_first = seq;
    for (int g = 0; g < 300; g++) begin
      group(9, 16);
    end
    repeat (PK_CMAP_LAT + 2) @(posedge clk);
    expect_valid(stare_first + 256, stare_first + 299, "staring");
    for (int g = stare_first; g < stare_first + 255; g++) begin
      if (group_valid[g]) begin
        $display("TB FAIL test=%s staring group %0d valid before its row learned", test, g);
        errors++;
      end
    end
  endtask

  // A group in bin 6 is cut by a group in the same bin while no buffer is
  // free, because the bin of 8 writes its row to a slow memory and the
  // prefetch of bin 4 is in flight. The new visit takes the cut visit's
  // buffer a cycle after its first cell, and its second group is mapped
  // from that row. The second group is cut in turn about 50 cycles after its
  // first cell, and the visit after it takes the same buffer.
  task automatic cut_same_bin();
    int second;
    int third;

    rs = 1;
    ab = 4;
    configure(1);
    group(2, 16);
    group(4, 16);
    group(6, 16);

    write_hold[8] = 4000;
    read_hold[6]  = 20;
    read_hold[4]  = 3000;
    group(8, 16);
    gap = 200;
    group(6, 16, 1'b0, 5);
    gap = GAP;
    group(6, 16);
    second = seq;
    gap = 2;
    group(6, 16, 1'b0, 6);
    gap = GAP;
    group(6, 16);
    third = seq;
    group(6, 16);
    repeat (PK_CMAP_LAT + 2) @(posedge clk);
    expect_valid(second, second, "cut successor");
    expect_valid(third, third, "second cut successor");
    repeat (5000) @(posedge clk);
  endtask

  // As cut_same_bin at M = 4, but the group that cuts the group in bin 6
  // comes at M = 1, as after a reset of the detector alone. The map is
  // cleared before the new group's lookup, so no group of the new visit may
  // take the cut visit's row, and every one of them is invalid. The next
  // visit in bin 6 reads the row that the new visit wrote, and its second
  // group is valid.
  task automatic cut_geom();
    int first;
    int later;

    rs = 1;
    ab = 4;
    configure(1);
    sweeps = 5'd4;
    group(2, 16);
    group(4, 16);
    group(6, 16);
    group(8, 16);
    group(6, 16);
    group(6, 16);
    expect_valid(seq - 1, seq - 1, "M = 4");

    write_hold[8] = 4000;
    read_hold[6]  = 20;
    read_hold[4]  = 3000;
    group(8, 16);
    gap = 200;
    group(6, 16, 1'b0, 5);
    gap = GAP;
    sweeps = 5'd1;
    first = seq;
    group(6, 16);
    group(6, 16);
    group(6, 16);
    group(7, 16);
    repeat (6000) @(posedge clk);
    group(6, 16);
    later = seq;
    group(6, 16);
    repeat (PK_CMAP_LAT + 2) @(posedge clk);
    expect_invalid(first, first + 2, "after the cut at M = 1");
    expect_valid(later, later, "M = 1");
  endtask

  // ---------------------------------------------------------------------------
  // Random scene: jumps, reversals, staring, clears, geometry and ENABLE
  // changes, resets, flagged groups, over a slow memory with errors
  // ---------------------------------------------------------------------------
  task automatic stress(input int groups, input bit resets);
    int bin = 0;
    int step = 1;
    int len = 64;
    int lens[3] = '{16, 40, 64};

    rs = 1;
    ab = 4;
    configure(2);
    for (int n = 0; n < groups; n++) begin
      int pick = $urandom_range(999);
      if (pick < 15) begin
        apb_write(CMAP_REG_CTRL, 32'h3);
      end else if (pick < 30) begin
        rs = $urandom_range(2);
        ab = 4 + $urandom_range(1);
        apb_write(CMAP_REG_GEOM, 32'((ab << 8) | rs));
      end else if (pick < 45) begin
        len = lens[$urandom_range(2)];
      end else if (pick < 50) begin
        sweeps = (sweeps == 5'd1) ? 5'd4 : 5'd1;
      end else if (pick < 65) begin
        apb_write(CMAP_REG_CTRL, 32'h0);
        if (pick < 58) group(bin, len);
        apb_write(CMAP_REG_CTRL, 32'h1);
      end else if (pick < 70 && resets) begin
        reset_block();
        rs = 1;
        ab = 4;
        configure(2);
      end

      pick = $urandom_range(99);
      if (pick < 55) begin
        bin += step;
      end else if (pick < 65) begin
        bin += 0;
      end else if (pick < 75) begin
        step = -step;
        bin += step;
      end else if (pick < 85) begin
        bin += 2 * step;
      end else begin
        bin = $urandom;
      end
      bin &= (1 << ab) - 1;
      gap  = $urandom_range(300, 20);

      pick = $urandom_range(99);
      if (pick < 3) begin
        // CLEAR or ENABLE cleared while the group is open
        fork
          group(bin, len, $urandom_range(99) < 4);
          begin
            repeat (24) @(posedge clk);
            apb_write(CMAP_REG_CTRL, (pick < 1) ? 32'h3 : 32'h0);
          end
        join
        if (!enabled) apb_write(CMAP_REG_CTRL, 32'h1);
      end else begin
        group(bin, len, $urandom_range(99) < 4);
      end
    end
  endtask

  logic [31:0] rd;
  logic [31:0] rd_mapped;
  logic [31:0] rd_unmapped;
  int stress_groups = 600;
  int resets = 1;

  initial begin
    void'($value$plusargs("test=%s", test));
    void'($value$plusargs("lat_min=%d", lat_min));
    void'($value$plusargs("lat_max=%d", lat_max));
    void'($value$plusargs("ready_pct=%d", ready_pct));
    void'($value$plusargs("rerr_pct=%d", rerr_pct));
    void'($value$plusargs("werr_pct=%d", werr_pct));
    void'($value$plusargs("groups=%d", stress_groups));
    void'($value$plusargs("resets=%d", resets));

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    if (test == "smoke") begin
      smoke();
    end else if (test == "stress") begin
      stress(stress_groups, resets != 0);
    end else if (test == "cut_same_bin") begin
      cut_same_bin();
    end else if (test == "cut_geom") begin
      cut_geom();
    end else begin
      $display("TB FAIL test=%s unknown test", test);
      $fatal(1, "unknown test");
    end

    // Let every write drain, then check memory and counters
    apb_write(CMAP_REG_CTRL, 32'h0);
    repeat (20 * lat_max + 2000) @(posedge clk);
    if (test == "smoke") begin
      for (int bin = 0; bin < 16; bin++) begin
        for (int map_cell = 0; map_cell < 32; map_cell++) begin
          logic [63:0] word;
          word = mem_word(BASE + bin * 2048 + (map_cell / 4) * 8);
          if (word[16*(map_cell%4)+:16] != cell_peak(bin, map_cell)) begin
            $display("TB FAIL test=%s memory bin %0d cell %0d holds %h", test, bin, map_cell,
                     word[16*(map_cell%4)+:16]);
            errors++;
          end
        end
      end
    end
    apb_read(CMAP_REG_STATUS, rd);
    if (rd[3:1] != 3'b000) begin
      $display("TB FAIL test=%s block still busy after the memory went idle, STATUS %h", test, rd);
      errors++;
    end
    apb_read(CMAP_REG_CNT_GROUPS, rd);
    apb_read(CMAP_REG_CNT_MAPPED, rd_mapped);
    apb_read(CMAP_REG_CNT_UNMAPPED, rd_unmapped);
    if (rd != accepted || rd_mapped + rd_unmapped != rd) begin
      $display("TB FAIL test=%s CNT_GROUPS %0d, mapped %0d, unmapped %0d, %0d accepted", test, rd,
               rd_mapped, rd_unmapped, accepted);
      errors++;
    end
    // A memory much slower than a visit may leave every group unmapped
    if (valid_groups == 0 && lat_max <= 1000) begin
      $display("TB FAIL test=%s no group ever had a valid return", test);
      errors++;
    end
    $display("%s: %0d groups sent, %0d accepted since reset, %0d mapped, %0d valid", test, seq, rd,
             rd_mapped, valid_groups);

    if (errors == 0) begin
      $display("TB PASS %s", test);
    end else begin
      $display("TB FAIL test=%s %0d errors", test, errors);
    end
    $finish;
  end

endmodule
