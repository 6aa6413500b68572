// =============================================================================
// tb_pk_plx_fin.sv : pk_plx_fin unit testbench against generated vectors
// =============================================================================

module tb #(
    parameter PLOT_MAX = 8
);

  `include "pk_plx_defs.vh"

  localparam ST_W = 377;
  localparam IDS = PLX_STORE_DEPTH;
  localparam PLOTS_MAX = 100000;
  localparam TIMEOUT = 2000;
  localparam PUSH_TIMEOUT = 20000;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic                        asc_cq_push = 1'b0;
  logic [        PLX_ID_W-1:0] asc_cq_id = '0;
  logic [      PLX_LOST_W-1:0] asc_cq_lost = '0;
  logic [ PLX_MIN_CELLS_W-1:0] asc_cq_min_cells = '0;
  logic [PLX_MIN_SWEEPS_W-1:0] asc_cq_min_sweeps = '0;
  logic [    PLX_PFLAGS_W-1:0] asc_cq_flags = '0;
  logic                        fin_cq_full;
  logic                        fin_st_rd;
  logic [        PLX_ID_W-1:0] fin_st_id;
  logic                        asc_st_gnt = 1'b0;
  logic                        asc_st_rvalid = 1'b0;
  logic [            ST_W-1:0] asc_st_rdata = '0;
  logic                        fin_id_free;
  logic [        PLX_ID_W-1:0] fin_id;
  logic                        asc_id_ready = 1'b0;
  logic                        m_axis_tvalid;
  logic                        m_axis_tready = 1'b0;
  logic [      PLX_AXIS_W-1:0] m_axis_tdata;
  logic                        m_axis_tlast;
  logic                        fin_reported;
  logic                        fin_rejected;

  pk_plx_fin #(
      .PLOT_MAX(PLOT_MAX)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .asc_cq_push      (asc_cq_push),
      .asc_cq_id        (asc_cq_id),
      .asc_cq_lost      (asc_cq_lost),
      .asc_cq_min_cells (asc_cq_min_cells),
      .asc_cq_min_sweeps(asc_cq_min_sweeps),
      .asc_cq_flags     (asc_cq_flags),
      .fin_cq_full      (fin_cq_full),
      .fin_st_rd        (fin_st_rd),
      .fin_st_id        (fin_st_id),
      .asc_st_gnt       (asc_st_gnt),
      .asc_st_rvalid    (asc_st_rvalid),
      .asc_st_rdata     (asc_st_rdata),
      .fin_id_free      (fin_id_free),
      .fin_id           (fin_id),
      .asc_id_ready     (asc_id_ready),
      .m_axis_tvalid    (m_axis_tvalid),
      .m_axis_tready    (m_axis_tready),
      .m_axis_tdata     (m_axis_tdata),
      .m_axis_tlast     (m_axis_tlast),
      .fin_reported     (fin_reported),
      .fin_rejected     (fin_rejected)
  );

  // ---------------------------------------------------------------------------
  // Vectors
  // ---------------------------------------------------------------------------
  logic [      PLX_LOST_W-1:0] vec_lost      [PLOTS_MAX];
  logic [ PLX_MIN_CELLS_W-1:0] vec_min_cells [PLOTS_MAX];
  logic [PLX_MIN_SWEEPS_W-1:0] vec_min_sweeps[PLOTS_MAX];
  logic [    PLX_PFLAGS_W-1:0] vec_flags     [PLOTS_MAX];
  logic [            ST_W-1:0] vec_store     [PLOTS_MAX];
  logic [      PLX_AXIS_W-1:0] vec_beat      [PLOTS_MAX] [PLX_OUT_BEATS];
  int                          report_index  [PLOTS_MAX];
  int                          plots;
  int                          reports;
  int                          rejects;

  task automatic load_vectors(string path);
    int fd;
    int got;
    int reported;
    string tag;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    plots   = 0;
    reports = 0;
    rejects = 0;
    forever begin
      got = $fscanf(fd, "%s", tag);
      if (got != 1) $fatal(1, "vector file %s ends without E", path);
      if (tag == "E") break;
      if (tag != "P") $fatal(1, "unknown vector tag %s", tag);
      got = $fscanf(
          fd,
          "%h %h %h %h %h %d %h %h %h %h %h",
          vec_lost[plots],
          vec_min_cells[plots],
          vec_min_sweeps[plots],
          vec_flags[plots],
          vec_store[plots],
          reported,
          vec_beat[plots][0],
          vec_beat[plots][1],
          vec_beat[plots][2],
          vec_beat[plots][3],
          vec_beat[plots][4]
      );
      if (got != 11) $fatal(1, "malformed vector line %0d", plots + 1);
      if (reported != 0) begin
        report_index[reports] = plots;
        reports++;
      end else begin
        rejects++;
      end
      plots++;
    end
    $fclose(fd);
  endtask

  // ---------------------------------------------------------------------------
  // Test settings
  // ---------------------------------------------------------------------------
  int errors = 0;
  bit rate_mode = 0;
  int grant_pct = 60;
  int ready_pct = 70;
  int free_pct = 80;
  int drop_pct = 20;

  task automatic fail(string text);
    errors++;
    $error("%s", text);
  endtask

  // ---------------------------------------------------------------------------
  // Plot store and ids
  // ---------------------------------------------------------------------------
  logic [ST_W-1:0] store[IDS];
  bit id_used[IDS];
  int free_ids[$];
  int pushed_id[PLOTS_MAX];
  int pushed = 0;
  int taken = 0;
  int returned = 0;
  logic gnt_seen = 1'b0;
  logic [PLX_ID_W-1:0] gnt_id = '0;

  initial begin
    for (int id = 0; id < IDS; id++) free_ids.push_back(id);
  end

  // Store port: grant at random, data one cycle later
  always @(posedge clk) begin
    gnt_seen <= rst_n && fin_st_rd && asc_st_gnt;
    gnt_id   <= fin_st_id;
    if (rst_n && fin_st_rd && asc_st_gnt) begin
      if (taken >= pushed) fail("store read with nothing queued");
      else if (fin_st_id != pushed_id[taken])
        fail($sformatf("store read of id %0d, expected %0d", fin_st_id, pushed_id[taken]));
      taken++;
    end
  end

  always @(negedge clk) begin
    asc_st_rvalid <= gnt_seen;
    asc_st_rdata  <= gnt_seen ? store[gnt_id] : {12{$urandom}};
    asc_st_gnt    <= fin_st_rd && (rate_mode || ($urandom_range(99) < grant_pct));
    asc_id_ready  <= rate_mode || ($urandom_range(99) < free_pct);
    m_axis_tready <= rate_mode || ($urandom_range(99) < ready_pct);
  end

  // Id return, in the order the plots were taken
  always @(posedge clk) begin
    if (rst_n && fin_id_free && asc_id_ready) begin
      if (returned >= taken) fail("id returned before its plot was taken");
      else if (fin_id != pushed_id[returned])
        fail($sformatf("id %0d returned, expected %0d", fin_id, pushed_id[returned]));
      else if (!id_used[fin_id]) fail($sformatf("id %0d returned while free", fin_id));
      id_used[fin_id] = 1'b0;
      free_ids.push_back(int'(fin_id));
      returned++;
    end
  end

  // ---------------------------------------------------------------------------
  // Close queue pushes
  // ---------------------------------------------------------------------------
  // A push into a full queue is a drop, so the plot is pushed again later.
  // The task starts at a falling edge and drives its first push at once.
  bit abort = 1'b0;

  task automatic push_all();
    int id;
    int gap;
    int index = 0;
    int last = 0;
    int waited = 0;
    while (index < plots && !abort) begin
      waited = (index == last) ? waited + 1 : 0;
      last   = index;
      if (waited > PUSH_TIMEOUT) $fatal(1, "no plot pushed in %0d tries", waited);
      asc_cq_push = 1'b0;
      gap = (rate_mode || index == 0) ? 0 : ($urandom_range(3) == 0 ? $urandom_range(20) : 0);
      repeat (gap) @(negedge clk);
      if (fin_cq_full) begin
        if (!rate_mode && $urandom_range(99) < drop_pct) begin
          asc_cq_push = 1'b1;
          asc_cq_id   = PLX_ID_W'($urandom);
          asc_cq_lost = PLX_LOST_W'($urandom);
        end
      end else if (free_ids.size() != 0) begin
        id = free_ids.pop_front();
        if (id_used[id]) fail($sformatf("id %0d allocated twice", id));
        id_used[id]       = 1'b1;
        store[id]         = vec_store[index];
        pushed_id[index]  = id;
        asc_cq_push       = 1'b1;
        asc_cq_id         = PLX_ID_W'(id);
        asc_cq_lost       = vec_lost[index];
        asc_cq_min_cells  = vec_min_cells[index];
        asc_cq_min_sweeps = vec_min_sweeps[index];
        asc_cq_flags      = vec_flags[index];
        pushed++;
        index++;
      end
      @(negedge clk);
    end
    asc_cq_push = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Record sink
  // ---------------------------------------------------------------------------
  int received = 0;
  int beat = 0;
  int rejected_seen = 0;
  int reported_seen = 0;
  logic [PLX_AXIS_W-1:0] expect_beat;

  always @(posedge clk) begin
    if (rst_n && m_axis_tvalid && m_axis_tready) begin
      if (received >= reports) begin
        fail("record beyond the expected ones");
      end else begin
        expect_beat = vec_beat[report_index[received]][beat];
        if (m_axis_tdata !== expect_beat)
          fail($sformatf(
               "record %0d (plot %0d) beat %0d: %016h, expected %016h",
               received,
               report_index[received],
               beat,
               m_axis_tdata,
               expect_beat
               ));
        if (m_axis_tlast !== (beat == PLX_OUT_BEATS - 1))
          fail($sformatf("record %0d beat %0d: tlast %b", received, beat, m_axis_tlast));
      end
      if (beat == PLX_OUT_BEATS - 1) begin
        beat = 0;
        received++;
      end else begin
        beat++;
      end
    end
    if (rst_n && fin_rejected) rejected_seen++;
    if (rst_n && fin_reported) reported_seen++;
  end

  // ---------------------------------------------------------------------------
  // Report path rate
  // ---------------------------------------------------------------------------
  // With every port ready and the queue never empty, plots are taken exactly
  // every PLX_SLOT cycles.
  longint cycle = 0;
  longint last_grant = -1;
  int slow_grants = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && fin_st_rd && asc_st_gnt) begin
      if (rate_mode && last_grant >= 0 && pushed < plots && cycle - last_grant != PLX_SLOT)
        slow_grants++;
      last_grant <= cycle;
    end
  end

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  // Bookkeeping of a new run after a reset
  task automatic clear_books();
    free_ids.delete();
    for (int id = 0; id < IDS; id++) begin
      free_ids.push_back(id);
      id_used[id] = 1'b0;
    end
    pushed        = 0;
    taken         = 0;
    returned      = 0;
    received      = 0;
    beat          = 0;
    rejected_seen = 0;
    reported_seen = 0;
    last_grant    = -1;
  endtask

  string  path;
  string  mode;
  longint idle;
  int     reset_at = 0;
  int     first_received = 0;

  initial begin
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors given");
    if ($value$plusargs("mode=%s", mode)) rate_mode = (mode == "rate");
    void'($value$plusargs("ready_pct=%d", ready_pct));
    void'($value$plusargs("grant_pct=%d", grant_pct));
    load_vectors(path);

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // Reset in mid-traffic, then a second file from the first cycle after it
    if ($value$plusargs("reset_at=%d", reset_at) && $value$plusargs("after=%s", path)) begin
      fork
        push_all();
        begin
          repeat (reset_at) @(posedge clk);
          abort = 1'b1;
        end
      join
      @(negedge clk);
      asc_cq_push = 1'b0;
      rst_n = 1'b0;
      first_received = received;
      repeat (3) begin
        @(negedge clk);
        if (m_axis_tvalid || fin_id_free || fin_st_rd || fin_cq_full)
          fail("report path active in reset");
      end
      load_vectors(path);
      clear_books();
      abort = 1'b0;
      rst_n = 1'b1;
    end

    push_all();

    idle = 0;
    while ((received < reports || returned < plots) && idle < TIMEOUT) begin
      @(posedge clk);
      idle++;
      if (m_axis_tvalid && m_axis_tready) idle = 0;
      if (fin_id_free && asc_id_ready) idle = 0;
    end
    repeat (4) @(posedge clk);

    if (received != reports) fail($sformatf("%0d records, expected %0d", received, reports));
    if (reported_seen != reports)
      fail($sformatf("%0d reported pulses, expected %0d", reported_seen, reports));
    if (rejected_seen != rejects)
      fail($sformatf("%0d rejected pulses, expected %0d", rejected_seen, rejects));
    if (returned != plots) fail($sformatf("%0d ids returned, expected %0d", returned, plots));
    if (rate_mode && slow_grants != 0)
      fail($sformatf("%0d plots taken later than PLX_SLOT cycles after the previous", slow_grants));

    $display("fin: PLOT_MAX %0d, %s mode, %0d plots, %0d records, %0d rejected, %0d cycles%s: %s",
             PLOT_MAX, rate_mode ? "rate" : "random", plots, received, rejected_seen, cycle,
             reset_at > 0 ? $sformatf(", %0d records before a reset", first_received) : "",
             errors == 0 ? "PASS" : "FAIL");
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $finish;
  end

endmodule
