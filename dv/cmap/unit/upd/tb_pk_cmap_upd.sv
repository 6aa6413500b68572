// =============================================================================
// tb_pk_cmap_upd.sv : pk_cmap_upd unit testbench
// =============================================================================

module tb;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic        upd_start = 1'b0;
  logic [10:0] upd_cells = '0;
  logic [ 7:0] upd_groups = '0;
  logic [ 2:0] upd_k = '0;
  logic [ 7:0] upd_count = '0;
  logic        upd_busy;
  logic        upd_done;
  logic        acc_rd_en;
  logic [ 9:0] acc_rd_addr;
  logic [23:0] acc_rd_data = '0;
  logic        acc_wr_en;
  logic [ 9:0] acc_wr_addr;
  logic [23:0] acc_wr_data;
  logic        row_en;
  logic        row_we;
  logic [ 7:0] row_addr;
  logic [63:0] row_wdata;
  logic [63:0] row_rdata = '0;

  pk_cmap_upd dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .upd_start  (upd_start),
      .upd_cells  (upd_cells),
      .upd_groups (upd_groups),
      .upd_k      (upd_k),
      .upd_count  (upd_count),
      .upd_busy   (upd_busy),
      .upd_done   (upd_done),
      .acc_rd_en  (acc_rd_en),
      .acc_rd_addr(acc_rd_addr),
      .acc_rd_data(acc_rd_data),
      .acc_wr_en  (acc_wr_en),
      .acc_wr_addr(acc_wr_addr),
      .acc_wr_data(acc_wr_data),
      .row_en     (row_en),
      .row_we     (row_we),
      .row_addr   (row_addr),
      .row_wdata  (row_wdata),
      .row_rdata  (row_rdata)
  );

  tb_cycle_limit u_cycle_limit (.clk(clk));

  longint cycle = 0;
  int     errors = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string text);
    errors++;
    $display("TB FAIL test=cmap_upd cycle %0d %s", cycle, text);
  endtask

  // ---------------------------------------------------------------------------
  // Accumulator and row buffer
  // ---------------------------------------------------------------------------
  // Read data outside a read's answer cycle is noise, so that the unit cannot
  // lean on a RAM output that happens to hold.
  logic [23:0] acc_mem[1024];
  logic [63:0] row_mem[256];

  always @(posedge clk) begin
    if (acc_rd_en && acc_wr_en) fail("accumulator read and written in one cycle");
    if (acc_rd_en) acc_rd_data <= acc_mem[acc_rd_addr];
    else acc_rd_data <= 24'($urandom());
    if (acc_wr_en) acc_mem[acc_wr_addr] <= acc_wr_data;

    if (row_en && !row_we) row_rdata <= row_mem[row_addr];
    else row_rdata <= {$urandom(), $urandom()};
    if (row_en && row_we) row_mem[row_addr] <= row_wdata;
  end

  // ---------------------------------------------------------------------------
  // Vectors
  // ---------------------------------------------------------------------------
  int          fd;
  string       vector_path = "";
  int          cells;
  int          groups;
  int          k_max;
  int          count;
  int          reset_after;
  int          gap;
  logic [23:0] acc_init[1024];
  logic [63:0] row_expect[256];

  function automatic bit read_case();
    string tag;
    if ($fscanf(fd, "%s", tag) != 1 || tag != "C") return 0;
    if ($fscanf(fd, "%d %d %d %d %d %d", cells, groups, k_max, count, reset_after, gap) != 6)
      $fatal(1, "short case header in %s", vector_path);
    foreach (acc_init[i]) if ($fscanf(fd, "%h", acc_init[i]) != 1) $fatal(1, "short sums");
    foreach (row_mem[i]) if ($fscanf(fd, "%h", row_mem[i]) != 1) $fatal(1, "short row");
    foreach (row_expect[i]) if ($fscanf(fd, "%h", row_expect[i]) != 1) $fatal(1, "short row");
    foreach (acc_mem[i]) acc_mem[i] = acc_init[i];
    return 1;
  endfunction

  // Cases and cycles, read ahead of the run to set the cycle limit
  function automatic longint stimulus_cycles(string path);
    int    scan;
    string line;
    int    n;
    longint total = 1000;
    scan = $fopen(path, "r");
    if (scan == 0) $fatal(1, "cannot open %s", path);
    while ($fgets(line, scan) > 0) begin
      if (line.substr(0, 1) == "C ") begin
        void'($sscanf(line.substr(2, line.len() - 1), "%d", n));
        total += 16 * ((n + 3) / 4) + 100;
      end
    end
    $fclose(scan);
    return total;
  endfunction

  // ---------------------------------------------------------------------------
  // Result checks
  // ---------------------------------------------------------------------------
  longint start_cycle;
  int     full_row_cycles = 0;
  int     passed = 0;

  task automatic check_case(input int index);
    int bad = 0;
    int words = (cells + 3) / 4;
    int took = int'(cycle - start_cycle);

    for (int w = 0; w < 256; w++) begin
      if (row_mem[w] !== row_expect[w]) begin
        if (bad < 4)
          fail($sformatf("case %0d word %0d is %016h, expected %016h (n %0d g %0d K %0d c %0d)",
                         index, w, row_mem[w], row_expect[w], cells, groups, k_max, count));
        bad++;
      end
    end
    for (int j = 0; j < 1024; j++) begin
      logic [23:0] want = (j < cells) ? 24'd0 : acc_init[j];
      if (acc_mem[j] !== want) begin
        if (bad < 4)
          fail($sformatf("case %0d accumulator %0d is %06h, expected %06h", index, j,
                         acc_mem[j], want));
        bad++;
      end
    end

    // one map cell per 4 cycles or better, plus the pipeline fill
    if (took > 16 * words + 32)
      fail($sformatf("case %0d took %0d cycles for %0d words", index, took, words));
    if (words == 256 && took > full_row_cycles) full_row_cycles = took;
    if (bad == 0) passed++;
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  // Starts are driven at the falling edge, so that a gap of 0 starts the next
  // case in the cycle of the previous upd_done.
  task automatic start_case();
    upd_start   = 1'b1;
    upd_cells   = 11'(cells);
    upd_groups  = 8'(groups);
    upd_k       = 3'(k_max);
    upd_count   = 8'(count);
    start_cycle = cycle;
    @(negedge clk);
    upd_start  = 1'b0;
    upd_cells  = 11'($urandom());
    upd_groups = 8'($urandom());
    upd_k      = 3'($urandom());
    upd_count  = 8'($urandom());
  endtask

  initial begin
    automatic int index = 0;
    automatic int resets = 0;
    if (!$value$plusargs("vectors=%s", vector_path)) $fatal(1, "+vectors= is required");
    u_cycle_limit.arm("cmap_upd", stimulus_cycles(vector_path));
    fd = $fopen(vector_path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", vector_path);

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    while (read_case()) begin
      repeat (gap) @(negedge clk);
      start_case();

      if (reset_after > 0) begin
        // reset in mid-update, then the next case starts in the first cycle
        // after it
        repeat (reset_after - 1) @(negedge clk);
        rst_n = 1'b0;
        #1;
        if (upd_busy || upd_done || acc_rd_en || acc_wr_en || row_en)
          fail($sformatf("case %0d outputs active in reset", index));
        repeat (2) @(negedge clk);
        rst_n = 1'b1;
        resets++;
        index++;
        if (!read_case()) break;
        start_case();
      end

      while (!upd_done) @(negedge clk);
      check_case(index);
      index++;
    end

    $display("cmap_upd: %0d cases, %0d passed, %0d cut by reset, %0d cycles for 1,024 cells",
             index, passed, resets, full_row_cycles);
    if (errors == 0) $display("TB PASS cmap_upd");
    else $display("TB FAIL cmap_upd, %0d errors", errors);
    if (errors != 0) $fatal(1, "cmap_upd failed");
    $finish;
  end

endmodule
