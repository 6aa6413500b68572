// =============================================================================
// tb_pk_plx_run.sv : run builder cases worked by hand
// =============================================================================

module tb;

  localparam int PLOT_MAX = 256;
  `include "pk_plx_defs.vh"

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam logic [1:0] KIND_START = 2'd0;
  localparam logic [1:0] KIND_BODY = 2'd1;
  localparam logic [1:0] KIND_END = 2'd2;
  localparam logic [1:0] CUT_NONE = 2'b00;
  localparam logic [1:0] CUT_VALLEY = 2'b01;
  localparam logic [1:0] CUT_EXTENT = 2'b11;
  localparam int THR_4 = 4096;  // threshold 4.0 in Q6.10
  localparam int BQ_SETTLE = 5;  // cycles after START before the head is good
  localparam int TIMEOUT = 20000;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        in_valid = 1'b0;
  logic        run_in_ready;
  logic [ 1:0] in_kind = KIND_START;
  logic [11:0] in_range = '0;
  logic [15:0] in_level = '0;
  logic [15:0] in_weight = '0;
  logic        in_incomplete = 1'b0;
  logic [ 1:0] in_cfg_gap_r = '0;
  logic [15:0] in_cfg_split_drop = '0;
  logic [ 7:0] in_cfg_ext_r = 8'd64;
  logic        asc_bq_loaded;
  logic        asc_bq_valid;
  logic [11:0] asc_bq_pos;
  logic        asc_bq_kind;
  logic        run_bq_pop;
  logic        run_valid;
  logic        asc_run_ready = 1'b0;
  logic [ 1:0] run_kind;
  logic [11:0] run_lo;
  logic [11:0] run_hi;
  logic [ 7:0] run_cells;
  logic [23:0] run_sw;
  logic [35:0] run_swr;
  logic [15:0] run_peak;
  logic [11:0] run_peak_range;
  logic [ 1:0] run_cut_lo;
  logic [ 1:0] run_cut_hi;
  logic        run_new_cut;
  logic        run_incomplete;

  pk_plx_run #(
      .PLOT_MAX(PLOT_MAX)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_valid         (in_valid),
      .run_in_ready     (run_in_ready),
      .in_kind          (in_kind),
      .in_range         (in_range),
      .in_level         (in_level),
      .in_weight        (in_weight),
      .in_incomplete    (in_incomplete),
      .in_cfg_gap_r     (in_cfg_gap_r),
      .in_cfg_split_drop(in_cfg_split_drop),
      .in_cfg_ext_r     (in_cfg_ext_r),
      .asc_bq_loaded    (asc_bq_loaded),
      .asc_bq_valid     (asc_bq_valid),
      .asc_bq_pos       (asc_bq_pos),
      .asc_bq_kind      (asc_bq_kind),
      .run_bq_pop       (run_bq_pop),
      .run_valid        (run_valid),
      .asc_run_ready    (asc_run_ready),
      .run_kind         (run_kind),
      .run_lo           (run_lo),
      .run_hi           (run_hi),
      .run_cells        (run_cells),
      .run_sw           (run_sw),
      .run_swr          (run_swr),
      .run_peak         (run_peak),
      .run_peak_range   (run_peak_range),
      .run_cut_lo       (run_cut_lo),
      .run_cut_hi       (run_cut_hi),
      .run_new_cut      (run_new_cut),
      .run_incomplete   (run_incomplete)
  );

  always #5 clk = ~clk;

  longint cycle_limit = 0;

  tb_cycle_limit #(
      .TEST("plx_run")
  ) u_cycle_limit (
      .clk  (clk),
      .limit(cycle_limit)
  );

  // ---------------------------------------------------------------------------
  // Case under construction
  // ---------------------------------------------------------------------------
  int det_range [$];
  int det_level [$];
  int det_weight[$];
  int next_pos  [$];
  bit next_kind [$];

  typedef struct {
    logic [1:0]  kind;
    logic [11:0] lo;
    logic [11:0] hi;
    logic [7:0]  cells;
    logic [23:0] sw;
    logic [35:0] swr;
    logic [15:0] peak;
    logic [11:0] peak_range;
    logic [1:0]  cut_lo;
    logic [1:0]  cut_hi;
    logic        new_cut;
    logic        incomplete;
  } item_t;

  item_t expect_q[$];
  int passed = 0;
  int failed = 0;
  int seed = 1;
  int stall_pct = 30;
  string case_name = "";
  string vector_path;

  // Levels are written in 1/8 units of log2 to keep the cases readable
  function automatic int eighths(int value);
    return value * 128;
  endfunction

  task automatic add_det(int range, int level, int weight = level - THR_4);
    det_range.push_back(range);
    det_level.push_back(level);
    det_weight.push_back(weight);
  endtask

  task automatic add_boundary(int pos, bit kind);
    next_pos.push_back(pos);
    next_kind.push_back(kind);
  endtask

  // A run's sums and peak come from the case's detections in [lo, hi]
  task automatic expect_run(int lo, int hi, logic [1:0] cut_lo, logic [1:0] cut_hi, bit new_cut);
    item_t item;
    item = '{default: '0};
    item.kind = KIND_BODY;
    item.lo = 12'(lo);
    item.hi = 12'(hi);
    item.cut_lo = cut_lo;
    item.cut_hi = cut_hi;
    item.new_cut = new_cut;
    for (int i = 0; i < det_range.size(); i++) begin
      if (det_range[i] >= lo && det_range[i] <= hi) begin
        item.cells += 1;
        item.sw += 24'(det_weight[i]);
        item.swr += 36'(det_weight[i] * det_range[i]);
        if (item.cells == 1 || det_level[i] > int'(item.peak)) begin
          item.peak = 16'(det_level[i]);
          item.peak_range = 12'(det_range[i]);
        end
      end
    end
    expect_q.push_back(item);
  endtask

  task automatic expect_mark(logic [1:0] kind, bit incomplete);
    item_t item;
    item = '{default: '0};
    item.kind = kind;
    item.incomplete = incomplete;
    expect_q.push_back(item);
  endtask

  // ---------------------------------------------------------------------------
  // Boundary queue of the association
  // ---------------------------------------------------------------------------
  // The bank swaps when START is taken. During the settle cycles the head
  // shows a boundary at 0, which the run builder must neither use nor pop.
  localparam int BANK_MAX = 16;
  int bank_pos[BANK_MAX];
  bit bank_kind[BANK_MAX];
  int bank_size = 0;
  int bank_index = 0;
  int bank_settle = 0;
  bit start_taken;
  bit bank_loaded = 1'b0;

  assign start_taken = run_valid && asc_run_ready && (run_kind == KIND_START);
  assign asc_bq_loaded = bank_loaded;
  assign asc_bq_valid = (bank_settle > 0) || (bank_index < bank_size);
  assign asc_bq_pos = (bank_settle > 0) ? 12'd0 :
      (bank_index < bank_size) ? 12'(bank_pos[bank_index]) : 12'hFFF;
  assign asc_bq_kind = (bank_settle > 0) ? 1'b0 :
      (bank_index < bank_size) ? bank_kind[bank_index] : 1'b0;

  always @(posedge clk) begin
    if (run_bq_pop) begin
      if (bank_settle > 0 || bank_index >= bank_size) begin
        failed++;
        $display("run: %s pop with no boundary at the head", case_name);
      end else begin
        bank_index <= bank_index + 1;
      end
    end
    if (start_taken) begin
      for (int i = 0; i < BANK_MAX; i++) begin
        bank_pos[i]  = (i < next_pos.size()) ? next_pos[i] : 0;
        bank_kind[i] = (i < next_kind.size()) ? next_kind[i] : 1'b0;
      end
      bank_size = next_pos.size();
      bank_index  <= 0;
      bank_settle <= BQ_SETTLE - 1;
      bank_loaded <= 1'b0;
    end else begin
      if (bank_settle > 0) begin
        bank_settle <= bank_settle - 1;
      end
      if (bank_settle <= 1) begin
        bank_loaded <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output check with random backpressure
  // ---------------------------------------------------------------------------
  always @(negedge clk) begin
    asc_run_ready <= ($urandom_range(99) >= stall_pct);
  end

  always @(posedge clk) begin
    if (rst_n && run_valid && asc_run_ready) begin
      item_t want;
      item_t got;
      got = '{default: '0};
      got.kind = run_kind;
      got.incomplete = (run_kind == KIND_END) ? run_incomplete : 1'b0;
      if (run_kind == KIND_BODY) begin
        got.lo = run_lo;
        got.hi = run_hi;
        got.cells = run_cells;
        got.sw = run_sw;
        got.swr = run_swr;
        got.peak = run_peak;
        got.peak_range = run_peak_range;
        got.cut_lo = run_cut_lo;
        got.cut_hi = run_cut_hi;
        got.new_cut = run_new_cut;
      end
      if (expect_q.size() == 0) begin
        failed++;
        $display("run: %s unexpected item of kind %0d", case_name, run_kind);
      end else begin
        want = expect_q.pop_front();
        if (got == want) begin
          passed++;
        end else begin
          failed++;
          $display("run: %s item mismatch", case_name);
          $display(
              "  got  kind %0d lo %0d hi %0d cells %0d sw %0h swr %0h peak %0h@%0d cut %b/%b new %0d inc %0d",
              got.kind, got.lo, got.hi, got.cells, got.sw, got.swr, got.peak, got.peak_range,
              got.cut_lo, got.cut_hi, got.new_cut, got.incomplete);
          $display(
              "  want kind %0d lo %0d hi %0d cells %0d sw %0h swr %0h peak %0h@%0d cut %b/%b new %0d inc %0d",
              want.kind, want.lo, want.hi, want.cells, want.sw, want.swr, want.peak,
              want.peak_range, want.cut_lo, want.cut_hi, want.new_cut, want.incomplete);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Item driver
  // ---------------------------------------------------------------------------
  // Inputs change at the falling edge, so ready seen there decides the transfer
  task automatic send(logic [1:0] kind, int range, int level, int weight, bit incomplete);
    @(negedge clk);
    in_valid = 1'b0;
    while ($urandom_range(
        99
    ) < stall_pct / 2) begin
      @(negedge clk);
    end
    in_valid = 1'b1;
    in_kind = kind;
    in_range = 12'(range);
    in_level = 16'(level);
    in_weight = 16'(weight);
    in_incomplete = incomplete;
    while (!run_in_ready) begin
      @(negedge clk);
    end
    @(posedge clk);
  endtask

  task automatic run_sweep(string name, int gap, int drop, int ext, bit incomplete);
    int cycles;
    case_name = name;
    in_cfg_gap_r = 2'(gap);
    in_cfg_split_drop = 16'(drop);
    in_cfg_ext_r = 8'(ext);
    send(KIND_START, 0, 0, 0, 1'b0);
    for (int i = 0; i < det_range.size(); i++) begin
      send(KIND_BODY, det_range[i], det_level[i], det_weight[i], 1'b0);
    end
    send(KIND_END, 0, 0, 0, incomplete);
    @(negedge clk);
    in_valid = 1'b0;
    cycles   = 0;
    while (expect_q.size() != 0 && cycles < TIMEOUT) begin
      @(negedge clk);
      cycles++;
    end
    if (expect_q.size() != 0) begin
      failed += expect_q.size();
      $display("run: %s %0d items missing", name, expect_q.size());
      expect_q.delete();
    end
    det_range.delete();
    det_level.delete();
    det_weight.delete();
    next_pos.delete();
    next_kind.delete();
  endtask

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------
  // Worked example 9.1, sweep 10: valley at 103 confirmed by 105
  task automatic case_example_10();
    int levels[7] = '{48, 72, 60, 52, 56, 76, 48};
    for (int i = 0; i < 7; i++) add_det(100 + i, eighths(levels[i]));
    expect_mark(KIND_START, 1'b0);
    expect_run(100, 103, CUT_NONE, CUT_VALLEY, 1'b1);
    expect_run(104, 106, CUT_VALLEY, CUT_NONE, 1'b0);
    expect_mark(KIND_END, 1'b0);
    check_sums(0, 1, 24'h3400, 24'h2A00);
    run_sweep("example 9.1 sweep 10", 0, 16'h0800, 64, 1'b0);
  endtask

  // Worked example 9.1, sweep 11: shallow valley, cut by the live boundary
  task automatic case_example_11();
    int levels[7] = '{56, 68, 64, 62, 61, 69, 56};
    for (int i = 0; i < 7; i++) add_det(100 + i, eighths(levels[i]));
    add_boundary(103, PLX_CUT_VALLEY);
    expect_mark(KIND_START, 1'b0);
    expect_run(100, 103, CUT_NONE, CUT_VALLEY, 1'b0);
    expect_run(104, 106, CUT_VALLEY, CUT_NONE, 1'b0);
    expect_mark(KIND_END, 1'b0);
    check_sums(0, 1, 24'h3D00, 24'h2D00);
    run_sweep("example 9.1 sweep 11", 0, 16'h0800, 64, 1'b0);
  endtask

  // Worked example 9.2, sweep 20: two runs apart by two missing cells
  task automatic case_example_20();
    add_det(200, eighths(64));
    add_det(201, eighths(64));
    add_det(204, eighths(72));
    add_det(205, eighths(64));
    expect_mark(KIND_START, 1'b0);
    expect_run(200, 201, CUT_NONE, CUT_NONE, 1'b0);
    expect_run(204, 205, CUT_NONE, CUT_NONE, 1'b0);
    expect_mark(KIND_END, 1'b0);
    run_sweep("example 9.2 sweep 20", 1, 16'h0800, 64, 1'b0);
  endtask

  // Worked example 9.2, sweep 21: one run, the dip at 202 is too shallow
  task automatic case_example_21();
    int levels[6] = '{64, 68, 64, 64, 72, 64};
    for (int i = 0; i < 6; i++) add_det(200 + i, eighths(levels[i]));
    expect_mark(KIND_START, 1'b0);
    expect_run(200, 205, CUT_NONE, CUT_NONE, 1'b0);
    expect_mark(KIND_END, 1'b1);
    run_sweep("example 9.2 sweep 21", 1, 16'h0800, 64, 1'b1);
  endtask

  // Extent cuts every three cells, with the cut kinds on both sides
  task automatic case_extent();
    for (int i = 0; i < 7; i++) add_det(10 + i, eighths(40));
    expect_mark(KIND_START, 1'b0);
    expect_run(10, 12, CUT_NONE, CUT_EXTENT, 1'b1);
    expect_run(13, 15, CUT_EXTENT, CUT_EXTENT, 1'b1);
    expect_run(16, 16, CUT_EXTENT, CUT_NONE, 1'b0);
    expect_mark(KIND_END, 1'b0);
    run_sweep("extent", 0, 16'h0800, 3, 1'b0);
  endtask

  // Boundaries below the run are popped, one in the gap ends no run with a cut
  task automatic case_stale_boundaries();
    add_det(30, eighths(40));
    add_det(31, eighths(44));
    add_det(33, eighths(40));
    add_det(41, eighths(40));
    add_det(42, eighths(40));
    add_boundary(5, PLX_CUT_EXTENT);
    add_boundary(20, PLX_CUT_VALLEY);
    add_boundary(22, PLX_CUT_EXTENT);
    add_boundary(40, PLX_CUT_VALLEY);
    expect_mark(KIND_START, 1'b0);
    expect_run(30, 33, CUT_NONE, CUT_NONE, 1'b0);
    expect_run(41, 42, CUT_NONE, CUT_NONE, 1'b0);
    expect_mark(KIND_END, 1'b0);
    run_sweep("stale boundaries", 1, 16'h0800, 64, 1'b0);
  endtask

  // Live boundaries inside the gap and at the run's last cell; the lowest one cuts
  task automatic case_crossing();
    add_det(50, eighths(40));
    add_det(53, eighths(40));
    add_det(60, eighths(40));
    add_det(61, eighths(40));
    add_boundary(51, PLX_CUT_EXTENT);
    add_boundary(52, PLX_CUT_VALLEY);
    add_boundary(60, PLX_CUT_VALLEY);
    expect_mark(KIND_START, 1'b0);
    expect_run(50, 50, CUT_NONE, CUT_EXTENT, 1'b0);
    expect_run(53, 53, CUT_EXTENT, CUT_NONE, 1'b0);
    expect_run(60, 60, CUT_NONE, CUT_VALLEY, 1'b0);
    expect_run(61, 61, CUT_VALLEY, CUT_NONE, 1'b0);
    expect_mark(KIND_END, 1'b0);
    run_sweep("crossing", 3, 16'h0800, 64, 1'b0);
  endtask

  // Two valleys in one run, the first confirmed after a tail of two cells
  task automatic case_two_valleys();
    int levels[7] = '{80, 40, 48, 52, 64, 44, 61};
    for (int i = 0; i < 7; i++) add_det(i, eighths(levels[i]));
    expect_mark(KIND_START, 1'b0);
    expect_run(0, 1, CUT_NONE, CUT_VALLEY, 1'b1);
    expect_run(2, 5, CUT_VALLEY, CUT_VALLEY, 1'b1);
    expect_run(6, 6, CUT_VALLEY, CUT_NONE, 1'b0);
    expect_mark(KIND_END, 1'b0);
    run_sweep("two valleys", 0, 16'h0800, 64, 1'b0);
  endtask

  // Equal lows keep the earlier candidate, so the cut falls after it
  task automatic case_candidate_tie();
    add_det(600, eighths(80));
    add_det(601, eighths(40));
    add_det(602, eighths(40));
    add_det(603, eighths(64));
    expect_mark(KIND_START, 1'b0);
    expect_run(600, 601, CUT_NONE, CUT_VALLEY, 1'b1);
    expect_run(602, 603, CUT_VALLEY, CUT_NONE, 1'b0);
    expect_mark(KIND_END, 1'b0);
    run_sweep("candidate tie", 0, 16'h0800, 64, 1'b0);
  endtask

  // The cell after the valley confirms it at once
  task automatic case_quick_valley();
    add_det(300, eighths(80));
    add_det(301, eighths(40));
    add_det(302, eighths(64));
    add_det(303, eighths(60));
    expect_mark(KIND_START, 1'b0);
    expect_run(300, 301, CUT_NONE, CUT_VALLEY, 1'b1);
    expect_run(302, 303, CUT_VALLEY, CUT_NONE, 1'b0);
    expect_mark(KIND_END, 1'b0);
    run_sweep("quick valley", 0, 16'h0800, 64, 1'b0);
  endtask

  // A drop of exactly D on both sides confirms, one eighth less does not
  task automatic case_exact_drop();
    add_det(400, eighths(64));
    add_det(401, eighths(48));
    add_det(402, eighths(64));
    add_det(410, eighths(64));
    add_det(411, eighths(49));
    add_det(412, eighths(64));
    expect_mark(KIND_START, 1'b0);
    expect_run(400, 401, CUT_NONE, CUT_VALLEY, 1'b1);
    expect_run(402, 402, CUT_VALLEY, CUT_NONE, 1'b0);
    expect_run(410, 412, CUT_NONE, CUT_NONE, 1'b0);
    expect_mark(KIND_END, 1'b0);
    run_sweep("exact drop", 0, 16'h0800, 64, 1'b0);
  endtask

  // SPLIT_DROP of 0 never splits; equal peaks keep the first
  task automatic case_no_split();
    int levels[6] = '{72, 72, 32, 33, 72, 80};
    for (int i = 0; i < 6; i++) add_det(500 + i, eighths(levels[i]));
    expect_mark(KIND_START, 1'b0);
    expect_run(500, 505, CUT_NONE, CUT_NONE, 1'b0);
    expect_mark(KIND_END, 1'b0);
    run_sweep("no split", 0, 0, 64, 1'b0);
  endtask

  // A sweep without detections, and one with a single cell at range 4095
  task automatic case_empty_and_edge();
    expect_mark(KIND_START, 1'b0);
    expect_mark(KIND_END, 1'b1);
    run_sweep("empty sweep", 0, 16'h0800, 64, 1'b1);
    add_det(4095, eighths(60));
    add_boundary(100, PLX_CUT_VALLEY);
    expect_mark(KIND_START, 1'b0);
    expect_run(4095, 4095, CUT_NONE, CUT_NONE, 1'b0);
    expect_mark(KIND_END, 1'b0);
    run_sweep("last cell", 3, 16'h0800, 1, 1'b0);
  endtask

  // Totals of the first two expected runs, as given in the worked example
  task automatic check_sums(int first, int second, logic [23:0] sw_first, logic [23:0] sw_second);
    int base;
    base = expect_q.size() - 4;
    if (expect_q[base+1+first].sw != sw_first || expect_q[base+1+second].sw != sw_second) begin
      failed++;
      $display("run: %s expected sums disagree with the worked example", case_name);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Random cases with the model's runs
  // ---------------------------------------------------------------------------
  task automatic run_vectors(string path);
    int fd;
    int cases;
    string line;
    int gap;
    int drop;
    int ext;
    int value[10];
    item_t item;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "run: cannot open %s", path);
    end
    cases = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      case (line.substr(
          0, 0
      ))
        "C": begin
          void'($sscanf(line, "C %h %h %h", gap, drop, ext));
          expect_mark(KIND_START, 1'b0);
        end
        "X": begin
          void'($sscanf(line, "X %h %h", value[0], value[1]));
          add_boundary(value[0], value[1][0]);
        end
        "D": begin
          void'($sscanf(line, "D %h %h %h", value[0], value[1], value[2]));
          add_det(value[0], value[1], value[2]);
        end
        "R": begin
          void'($sscanf(
              line,
              "R %h %h %h %h %h %h %h %h %h %h",
              value[0],
              value[1],
              value[2],
              value[3],
              item.swr,
              value[5],
              value[6],
              value[7],
              value[8],
              value[9]
          ));
          item.kind = KIND_BODY;
          item.lo = 12'(value[0]);
          item.hi = 12'(value[1]);
          item.cells = 8'(value[2]);
          item.sw = 24'(value[3]);
          item.peak = 16'(value[5]);
          item.peak_range = 12'(value[6]);
          item.cut_lo = 2'(value[7]);
          item.cut_hi = 2'(value[8]);
          item.new_cut = value[9][0];
          item.incomplete = 1'b0;
          expect_q.push_back(item);
        end
        "E": begin
          expect_mark(KIND_END, 1'b0);
          cases++;
          run_sweep($sformatf("random case %0d", cases), gap, drop, ext, 1'b0);
        end
        default: $fatal(1, "run: unknown vector line %s", line);
      endcase
    end
    $fclose(fd);
    if (cases == 0) begin
      $fatal(1, "run: no cases in %s", path);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  // An item takes a cycle at each end with the stalls on both sides, and a
  // sweep drains in a few more.
  localparam int WORKED_ITEMS = 120;
  localparam int WORKED_SWEEPS = 14;

  function automatic longint stimulus_cycles(input string path);
    int     file;
    string  line;
    longint lines;
    longint sweeps;
    lines  = WORKED_ITEMS;
    sweeps = WORKED_SWEEPS;
    file   = path == "" ? 0 : $fopen(path, "r");
    if (file != 0) begin
      while ($fgets(line, file) > 0) begin
        lines++;
        if (line.substr(0, 0) == "E") sweeps++;
      end
      $fclose(file);
    end
    return 2 * (lines * 4 * 100 / (100 - stall_pct) + sweeps * 64) + 1000;
  endfunction

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("stall=%d", stall_pct));
    if (!$value$plusargs("vectors=%s", vector_path)) vector_path = "";
    cycle_limit = stimulus_cycles(vector_path);
    void'($urandom(seed));
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    case_example_10();
    case_example_11();
    case_example_20();
    case_example_21();
    case_extent();
    case_stale_boundaries();
    case_crossing();
    case_two_valleys();
    case_quick_valley();
    case_candidate_tie();
    case_exact_drop();
    case_no_split();
    case_empty_and_edge();
    if (vector_path != "") run_vectors(vector_path);

    repeat (20) @(negedge clk);
    $display("run: seed %0d, %0d passed, %0d failed", seed, passed, failed);
    if (failed != 0 || passed == 0) begin
      $fatal(1, "run: unit test failed");
    end
    $finish;
  end

endmodule
