// =============================================================================
// tb_pk_cmap_axi.sv : pk_cmap_axi unit testbench
// =============================================================================

module tb;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic        rd_cmd_valid = 1'b0;
  logic        rd_cmd_ready;
  logic [31:0] rd_cmd_addr = '0;
  logic [ 8:0] rd_cmd_beats = '0;
  logic [ 9:0] rd_cmd_bin = '0;
  logic        rd_beat_valid;
  logic [63:0] rd_beat_data;
  logic [ 7:0] rd_beat_index;
  logic        rd_done;
  logic [ 9:0] rd_done_bin;
  logic        rd_done_err;
  logic        wr_cmd_valid = 1'b0;
  logic        wr_cmd_ready;
  logic [31:0] wr_cmd_addr = '0;
  logic [ 8:0] wr_cmd_beats = '0;
  logic [ 9:0] wr_cmd_bin = '0;
  logic        wr_fetch_valid;
  logic [ 7:0] wr_fetch_index;
  logic        wr_fetch_ready = 1'b0;
  logic [63:0] wr_fetch_data = '0;
  logic        wr_done;
  logic [ 9:0] wr_done_bin;
  logic        wr_done_err;
  logic [ 3:0] axcache = 4'b0011;
  logic [ 2:0] axprot = 3'b000;
  logic        axi_busy;

  logic [31:0] m_axi_awaddr;
  logic [ 7:0] m_axi_awlen;
  logic [ 2:0] m_axi_awsize;
  logic [ 1:0] m_axi_awburst;
  logic [ 3:0] m_axi_awcache;
  logic [ 2:0] m_axi_awprot;
  logic        m_axi_awvalid;
  logic        m_axi_awready = 1'b0;
  logic [63:0] m_axi_wdata;
  logic [ 7:0] m_axi_wstrb;
  logic        m_axi_wlast;
  logic        m_axi_wvalid;
  logic        m_axi_wready = 1'b0;
  logic [ 1:0] m_axi_bresp = 2'b00;
  logic        m_axi_bvalid = 1'b0;
  logic        m_axi_bready;
  logic [31:0] m_axi_araddr;
  logic [ 7:0] m_axi_arlen;
  logic [ 2:0] m_axi_arsize;
  logic [ 1:0] m_axi_arburst;
  logic [ 3:0] m_axi_arcache;
  logic [ 2:0] m_axi_arprot;
  logic        m_axi_arvalid;
  logic        m_axi_arready = 1'b0;
  logic [63:0] m_axi_rdata = '0;
  logic [ 1:0] m_axi_rresp = 2'b00;
  logic        m_axi_rlast = 1'b0;
  logic        m_axi_rvalid = 1'b0;
  logic        m_axi_rready;

  pk_cmap_axi dut (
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

  tb_cycle_limit u_cycle_limit (.clk(clk));

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  int     seed = 1;
  int     rows = 40;  // rows each way, per phase
  int     ready_pct = 60;  // every ready and every slave valid
  int     grant_pct = 70;  // beat fetches granted by the row buffer
  int     lat_min = 0;
  int     lat_max = 40;
  int     err_pct = 10;  // bursts with an error response
  int     gap_max = 20;  // idle cycles between row commands
  int     reset_at = 0;  // cycle of the reset in mid-burst, 0 for none
  int     need_full = 0;  // fail unless four bursts were outstanding each way
  longint cycle = 0;
  int     errors = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string text);
    errors++;
    $display("TB FAIL test=cmap_axi cycle %0d %s", cycle, text);
  endtask

  // ---------------------------------------------------------------------------
  // Memory model
  // ---------------------------------------------------------------------------
  // Words never written read as a pattern of their own address.
  logic [63:0] mem[logic [28:0]];

  function automatic logic [63:0] mem_word(input logic [28:0] word);
    if (mem.exists(word)) return mem[word];
    return {3'b101, word, ~word, 3'b010};
  endfunction

  typedef struct {
    logic [31:0] addr;
    int          len;
    longint      due;
    int          err_beat;
    logic [1:0]  err_resp;
  } burst_t;

  function automatic logic [1:0] error_code();
    case ($urandom_range(2))
      0: return 2'b10;  // SLVERR
      1: return 2'b11;  // DECERR
      default: return 2'b01;  // EXOKAY, never asked for
    endcase
  endfunction

  function automatic int latency();
    return $urandom_range(lat_max, lat_min);
  endfunction

  // ---------------------------------------------------------------------------
  // Row commands
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [31:0] addr;
    int          beats;
    logic [9:0]  bin;
  } row_t;

  row_t        rd_rows[$];
  row_t        wr_rows[$];
  int          rd_issued = 0;
  int          wr_issued = 0;
  int          rd_ended = 0;
  int          wr_ended = 0;
  int          rd_gap = 0;
  int          wr_gap = 0;
  bit          running = 1'b0;
  logic [63:0] wr_image[256];

  function automatic row_t random_row();
    row_t row;
    logic [31:0] base;
    base = {$urandom_range(32'h7FF), 12'h000} << 8;
    row.bin = 10'($urandom_range(1023));
    row.addr = base + {row.bin, 11'h000};
    case ($urandom_range(5))
      0: row.beats = 256;
      1: row.beats = $urandom_range(16, 1);
      2: row.beats = 16 * $urandom_range(16, 1);
      3: row.beats = 16 * $urandom_range(15, 1) + 1;
      default: row.beats = $urandom_range(256, 1);
    endcase
    return row;
  endfunction

  // Command drivers. A command is offered through reset, so that one is
  // taken in the first cycle out of it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      automatic row_t rd_row = random_row();
      automatic row_t wr_row = random_row();
      rd_gap = 0;
      wr_gap = 0;
      rd_cmd_valid <= 1'b1;
      rd_cmd_addr  <= rd_row.addr;
      rd_cmd_beats <= 9'(rd_row.beats);
      rd_cmd_bin   <= rd_row.bin;
      wr_cmd_valid <= 1'b1;
      wr_cmd_addr  <= wr_row.addr;
      wr_cmd_beats <= 9'(wr_row.beats);
      wr_cmd_bin   <= wr_row.bin;
    end else begin
      if (rd_cmd_valid && rd_cmd_ready) begin
        rd_cmd_valid <= 1'b0;
        rd_gap = $urandom_range(gap_max);
      end else if (!rd_cmd_valid && running && rd_issued < rows) begin
        if (rd_gap > 0) begin
          rd_gap--;
        end else begin
          automatic row_t row = random_row();
          rd_cmd_valid <= 1'b1;
          rd_cmd_addr  <= row.addr;
          rd_cmd_beats <= 9'(row.beats);
          rd_cmd_bin   <= row.bin;
        end
      end

      if (wr_cmd_valid && wr_cmd_ready) begin
        wr_cmd_valid <= 1'b0;
        wr_gap = $urandom_range(gap_max);
      end else if (!wr_cmd_valid && running && wr_issued < rows) begin
        if (wr_gap > 0) begin
          wr_gap--;
        end else begin
          automatic row_t row = random_row();
          wr_cmd_valid <= 1'b1;
          wr_cmd_addr  <= row.addr;
          wr_cmd_beats <= 9'(row.beats);
          wr_cmd_bin   <= row.bin;
        end
      end

      // the attributes change under the engine, which keeps those of its row
      if ($urandom_range(99) < 5) begin
        axcache <= 4'($urandom());
        axprot  <= 3'($urandom());
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read slave
  // ---------------------------------------------------------------------------
  burst_t ar_q[$];
  int r_beat = 0;
  int rd_out = 0;
  int rd_out_max = 0;
  logic [3:0] rd_cache_exp;
  logic [2:0] rd_prot_exp;

  typedef struct {
    int          index;
    logic [63:0] data;
    logic [1:0]  resp;
  } beat_t;

  beat_t r_exp[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_q.delete();
      r_exp.delete();
      r_beat = 0;
      rd_out = 0;
      m_axi_rvalid  <= 1'b0;
      m_axi_arready <= 1'b0;
    end else begin
      if (m_axi_rvalid && m_axi_rready && ar_q.size() > 0) begin
        if (r_beat == ar_q[0].len) begin
          void'(ar_q.pop_front());
          r_beat = 0;
          rd_out--;
        end else begin
          r_beat++;
        end
      end

      if (m_axi_arvalid && m_axi_arready) begin
        burst_t burst;
        burst.addr = m_axi_araddr;
        burst.len = int'(m_axi_arlen);
        burst.due = cycle + latency();
        burst.err_beat = ($urandom_range(99) < err_pct) ? $urandom_range(burst.len) : -1;
        burst.err_resp = error_code();
        if (rd_rows.size() == 0) begin
          fail("AR with no row read in progress");
        end else begin
          automatic row_t row = rd_rows[0];
          automatic logic [31:0] offset = m_axi_araddr - row.addr;
          if (offset[6:0] != 0 || offset >= 32'(row.beats * 8))
            fail($sformatf("AR address %08h outside row %08h", m_axi_araddr, row.addr));
          else if (int'(m_axi_arlen) + 1 != ((row.beats - offset / 8) > 16 ?
                                               16 : (row.beats - offset / 8)))
            fail($sformatf("AR length %0d at offset %0d of a row of %0d beats",
                           m_axi_arlen + 1, offset / 8, row.beats));
          if (m_axi_arcache != rd_cache_exp || m_axi_arprot != rd_prot_exp)
            fail("AR attributes are not those of the row command");
        end
        ar_q.push_back(burst);
        rd_out++;
        if (rd_out > rd_out_max) rd_out_max = rd_out;
      end

      m_axi_arready <= ($urandom_range(99) < ready_pct);

      if (!(m_axi_rvalid && !m_axi_rready)) begin
        if (ar_q.size() > 0 && ar_q[0].due <= cycle && $urandom_range(99) < ready_pct) begin
          automatic burst_t burst = ar_q[0];
          automatic logic [31:0] addr = burst.addr + 32'(r_beat * 8);
          beat_t beat;
          beat.index = int'((addr - rd_rows[0].addr) / 8);
          beat.data = mem_word(addr[31:3]);
          beat.resp = (r_beat == burst.err_beat) ? burst.err_resp : 2'b00;
          r_exp.push_back(beat);
          m_axi_rvalid <= 1'b1;
          m_axi_rdata  <= beat.data;
          m_axi_rresp  <= beat.resp;
          m_axi_rlast  <= (r_beat == burst.len);
        end else begin
          m_axi_rvalid <= 1'b0;
          m_axi_rdata  <= {$urandom(), $urandom()};
          m_axi_rlast  <= 1'($urandom());
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write slave
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [63:0] data;
    logic        last;
  } wbeat_t;

  burst_t aw_q[$];
  wbeat_t w_q[$];
  burst_t b_q[$];
  int wr_out = 0;
  int wr_out_max = 0;
  logic [3:0] wr_cache_exp;
  logic [2:0] wr_prot_exp;
  int w_burst_beats = 0;  // beats of the burst in progress on W
  bit w_mid_burst = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_q.delete();
      w_q.delete();
      b_q.delete();
      wr_out = 0;
      w_burst_beats = 0;
      w_mid_burst = 1'b0;
      m_axi_awready <= 1'b0;
      m_axi_wready  <= 1'b0;
      m_axi_bvalid  <= 1'b0;
    end else begin
      if (m_axi_bvalid && m_axi_bready) begin
        void'(b_q.pop_front());
        wr_out--;
      end

      if (m_axi_awvalid && m_axi_awready) begin
        burst_t burst;
        burst.addr = m_axi_awaddr;
        burst.len = int'(m_axi_awlen);
        burst.due = 0;
        burst.err_beat = ($urandom_range(99) < err_pct) ? 0 : -1;
        burst.err_resp = error_code();
        if (wr_rows.size() == 0) begin
          fail("AW with no row write in progress");
        end else begin
          automatic row_t row = wr_rows[0];
          automatic logic [31:0] offset = m_axi_awaddr - row.addr;
          if (offset[6:0] != 0 || offset >= 32'(row.beats * 8))
            fail($sformatf("AW address %08h outside row %08h", m_axi_awaddr, row.addr));
          else if (int'(m_axi_awlen) + 1 != ((row.beats - offset / 8) > 16 ?
                                               16 : (row.beats - offset / 8)))
            fail($sformatf("AW length %0d at offset %0d of a row of %0d beats",
                           m_axi_awlen + 1, offset / 8, row.beats));
          if (m_axi_awcache != wr_cache_exp || m_axi_awprot != wr_prot_exp)
            fail("AW attributes are not those of the row command");
        end
        aw_q.push_back(burst);
        wr_out++;
        if (wr_out > wr_out_max) wr_out_max = wr_out;
      end

      if (m_axi_wvalid && m_axi_wready) begin
        w_q.push_back('{data: m_axi_wdata, last: m_axi_wlast});
        w_mid_burst = !m_axi_wlast;
      end

      // A burst lands once its address and all its beats are in
      while (aw_q.size() > 0 && w_q.size() > aw_q[0].len) begin
        automatic burst_t burst = aw_q.pop_front();
        for (int beat = 0; beat <= burst.len; beat++) begin
          automatic wbeat_t wbeat = w_q.pop_front();
          automatic logic [31:0] addr = burst.addr + 32'(beat * 8);
          if (wbeat.last != (beat == burst.len))
            fail($sformatf("WLAST %0b on beat %0d of %0d", wbeat.last, beat, burst.len + 1));
          mem[addr[31:3]] = wbeat.data;
        end
        burst.due = cycle + latency();
        b_q.push_back(burst);
      end

      m_axi_awready <= ($urandom_range(99) < ready_pct);
      m_axi_wready  <= ($urandom_range(99) < ready_pct);

      if (!(m_axi_bvalid && !m_axi_bready)) begin
        if (b_q.size() > 0 && b_q[0].due <= cycle && $urandom_range(99) < ready_pct) begin
          m_axi_bvalid <= 1'b1;
          m_axi_bresp  <= (b_q[0].err_beat >= 0) ? b_q[0].err_resp : 2'b00;
        end else begin
          m_axi_bvalid <= 1'b0;
          m_axi_bresp  <= 2'($urandom());
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Row buffer fetch port
  // ---------------------------------------------------------------------------
  int fetch_next = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_next = 0;
      wr_fetch_ready <= 1'b0;
    end else begin
      if (wr_fetch_valid && wr_fetch_ready) begin
        if (int'(wr_fetch_index) != fetch_next)
          fail($sformatf("fetch of beat %0d, expected %0d", wr_fetch_index, fetch_next));
        if (wr_rows.size() == 0 || int'(wr_fetch_index) >= wr_rows[0].beats)
          fail($sformatf("fetch of beat %0d outside the row", wr_fetch_index));
        fetch_next++;
        wr_fetch_data <= wr_image[wr_fetch_index];
      end else begin
        wr_fetch_data <= {$urandom(), $urandom()};
      end
      wr_fetch_ready <= ($urandom_range(99) < grant_pct);
    end
  end

  // ---------------------------------------------------------------------------
  // Row results
  // ---------------------------------------------------------------------------
  int rd_index_next = 0;
  bit rd_err_exp = 1'b0;
  bit wr_err_exp = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_index_next = 0;
      rd_err_exp = 1'b0;
      wr_err_exp = 1'b0;
      rd_rows.delete();
      wr_rows.delete();
    end else begin
      if (m_axi_bvalid && m_axi_bready && m_axi_bresp != 2'b00) wr_err_exp = 1'b1;

      if (rd_beat_valid) begin
        if (r_exp.size() == 0) begin
          fail("row beat with no beat sent");
        end else begin
          automatic beat_t beat = r_exp.pop_front();
          if (beat.resp != 2'b00) rd_err_exp = 1'b1;
          if (int'(rd_beat_index) != beat.index || rd_beat_index != 8'(rd_index_next) ||
              rd_beat_data != beat.data)
            fail($sformatf("row beat %0d data %016h, expected beat %0d data %016h",
                           rd_beat_index, rd_beat_data, beat.index, beat.data));
        end
        rd_index_next++;
      end

      if (rd_done) begin
        if (rd_rows.size() == 0) begin
          fail("row read done with no row");
        end else begin
          automatic row_t row = rd_rows.pop_front();
          if (rd_index_next != row.beats)
            fail($sformatf("row read done after %0d of %0d beats", rd_index_next, row.beats));
          if (rd_done_bin != row.bin || rd_done_err != rd_err_exp)
            fail($sformatf("row read done bin %0d err %0b, expected bin %0d err %0b",
                           rd_done_bin, rd_done_err, row.bin, rd_err_exp));
        end
        rd_index_next = 0;
        rd_err_exp = 1'b0;
        rd_ended++;
      end

      if (wr_done) begin
        if (wr_rows.size() == 0) begin
          fail("row write done with no row");
        end else begin
          automatic row_t row = wr_rows.pop_front();
          if (wr_done_bin != row.bin || wr_done_err != wr_err_exp)
            fail($sformatf("row write done bin %0d err %0b, expected bin %0d err %0b",
                           wr_done_bin, wr_done_err, row.bin, wr_err_exp));
          if (fetch_next != row.beats)
            fail($sformatf("%0d beats fetched for a row of %0d", fetch_next, row.beats));
          for (int beat = 0; beat < row.beats; beat++) begin
            automatic logic [31:0] addr = row.addr + 32'(beat * 8);
            if (mem_word(addr[31:3]) != wr_image[beat])
              fail($sformatf("row word %0d at %08h is %016h, expected %016h", beat, addr,
                             mem_word(addr[31:3]), wr_image[beat]));
          end
        end
        fetch_next = 0;
        wr_err_exp = 1'b0;
        wr_ended++;
      end

      // Commands taken, after the ends of the rows before them
      if (rd_cmd_valid && rd_cmd_ready) begin
        rd_rows.push_back('{addr: rd_cmd_addr, beats: int'(rd_cmd_beats), bin: rd_cmd_bin});
        rd_cache_exp = axcache;
        rd_prot_exp  = axprot;
        rd_issued++;
      end
      if (wr_cmd_valid && wr_cmd_ready) begin
        wr_rows.push_back('{addr: wr_cmd_addr, beats: int'(wr_cmd_beats), bin: wr_cmd_bin});
        foreach (wr_image[i]) wr_image[i] = {$urandom(), $urandom()};
        wr_cache_exp = axcache;
        wr_prot_exp  = axprot;
        wr_issued++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  task automatic run_rows();
    rd_issued = 0;
    wr_issued = 0;
    rd_ended  = 0;
    wr_ended  = 0;
    running   = 1'b1;
    while (rd_ended < rows || wr_ended < rows) @(posedge clk);
    running = 1'b0;
  endtask

  task automatic check_idle();
    repeat (lat_max + 20) @(posedge clk);
    if (axi_busy || m_axi_arvalid || m_axi_awvalid || m_axi_wvalid || wr_fetch_valid)
      fail("engine busy after every row ended");
    if (ar_q.size() != 0 || aw_q.size() != 0 || w_q.size() != 0 || b_q.size() != 0)
      fail("bursts left in the memory model");
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("rows=%d", rows));
    void'($value$plusargs("ready_pct=%d", ready_pct));
    void'($value$plusargs("grant_pct=%d", grant_pct));
    void'($value$plusargs("lat_min=%d", lat_min));
    void'($value$plusargs("lat_max=%d", lat_max));
    void'($value$plusargs("err_pct=%d", err_pct));
    void'($value$plusargs("gap_max=%d", gap_max));
    void'($value$plusargs("reset_at=%d", reset_at));
    void'($value$plusargs("need_full=%d", need_full));
    void'($urandom(seed));

    // A row moves at most 256 beats, each taking about 100 / ready_pct
    // cycles on two channels and a fetch, in at most 16 bursts that each
    // wait up to lat_max cycles.
    u_cycle_limit.arm("cmap_axi", 20000 + longint'(rows) * 2 * (256 * 200 / ready_pct +
                      256 * 100 / grant_pct + 16 * (lat_max + 8)) + longint'(reset_at));

    repeat (5) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;

    if (reset_at > 0) begin
      // traffic cut by a reset in the middle of a write burst
      running = 1'b1;
      repeat (reset_at) @(posedge clk);
      for (int wait_cycles = 0; wait_cycles < 5000; wait_cycles++) begin
        if (w_mid_burst && ar_q.size() > 0) break;
        @(posedge clk);
      end
      @(negedge clk) rst_n = 1'b0;
      $display("cmap_axi: reset at cycle %0d, write burst %0s, %0d read bursts in flight", cycle,
               w_mid_burst ? "cut" : "not cut", ar_q.size());
      running = 1'b0;
      repeat (3) @(posedge clk);
      @(negedge clk) rst_n = 1'b1;
    end

    run_rows();
    check_idle();

    $display("cmap_axi: seed %0d, %0d rows each way, outstanding read %0d write %0d", seed,
             rows, rd_out_max, wr_out_max);
    if (need_full != 0 && (rd_out_max != 4 || wr_out_max != 4))
      fail("four bursts were never outstanding in each direction");
    if (errors == 0) $display("TB PASS cmap_axi seed %0d", seed);
    else $display("TB FAIL cmap_axi seed %0d, %0d errors", seed, errors);
    if (errors != 0) $fatal(1, "cmap_axi failed");
    $finish;
  end

endmodule
