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

  tb_cycle_limit u_cycle_limit (
      .clk(clk)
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

  task automatic expect_mark(logic [1:0] kind, bit incomplete, bit in_front);
    item_t item;
    item = '{default: '0};
    item.kind = kind;
    item.incomplete = incomplete;
    if (in_front) expect_q.push_front(item);
    else expect_q.push_back(item);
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
    expect_mark(KIND_START, 1'b0, 1'b1);
    expect_mark(KIND_END, incomplete, 1'b0);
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
  // Cases worked by hand
  // ---------------------------------------------------------------------------
  // Levels and SPLIT_DROP are in eighths. Cells are listed from the first
  // range, with 0 for a cell without a detection. A boundary is a position
  // and its kind (V valley, E extent). A run is lo-hi and its cut kinds below
  // and above (N none, V valley, E extent), with + where it makes a new cut.
  // Sums are the totals of the first two runs as the worked example gives them.
  typedef struct {
    string name;
    int    gap;
    int    drop;
    int    ext;
    bit    incomplete;
    string cells;
    string boundaries;
    string runs;
    string sums;
  } worked_t;

  localparam int WORKED = 14;

  worked_t worked[WORKED] = '{
      '{"example 9.1 sweep 10", 0, 16, 64, 0, "100 48 72 60 52 56 76 48", "",
        "100-103 NV+ 104-106 VN", "3400 2A00"},
      '{"example 9.1 sweep 11", 0, 16, 64, 0, "100 56 68 64 62 61 69 56", "103V",
        "100-103 NV 104-106 VN", "3D00 2D00"},
      '{"example 9.2 sweep 20", 1, 16, 64, 0, "200 64 64 0 0 72 64", "",
        "200-201 NN 204-205 NN", ""},
      '{"example 9.2 sweep 21", 1, 16, 64, 1, "200 64 68 64 64 72 64", "",
        "200-205 NN", ""},
      '{"extent", 0, 16, 3, 0, "10 40 40 40 40 40 40 40", "",
        "10-12 NE+ 13-15 EE+ 16-16 EN", ""},
      '{"stale boundaries", 1, 16, 64, 0, "30 40 44 0 40 0 0 0 0 0 0 0 40 40", "5E 20V 22E 40V",
        "30-33 NN 41-42 NN", ""},
      '{"crossing", 3, 16, 64, 0, "50 40 0 0 40 0 0 0 0 0 0 40 40", "51E 52V 60V",
        "50-50 NE 53-53 EN 60-60 NV 61-61 VN", ""},
      '{"two valleys", 0, 16, 64, 0, "0 80 40 48 52 64 44 61", "",
        "0-1 NV+ 2-5 VV+ 6-6 VN", ""},
      '{"quick valley", 0, 16, 64, 0, "300 80 40 64 60", "",
        "300-301 NV+ 302-303 VN", ""},
      '{"candidate tie", 0, 16, 64, 0, "600 80 40 40 64", "",
        "600-601 NV+ 602-603 VN", ""},
      '{"exact drop", 0, 16, 64, 0, "400 64 48 64 0 0 0 0 0 0 0 64 49 64", "",
        "400-401 NV+ 402-402 VN 410-412 NN", ""},
      '{"no split", 0, 0, 64, 0, "500 72 72 32 33 72 80", "",
        "500-505 NN", ""},
      '{"empty sweep", 0, 16, 64, 1, "", "", "", ""},
      '{"last cell", 3, 16, 1, 0, "4095 60", "100V", "4095-4095 NN", ""}
  };

  function automatic void words(input string text, ref string list[$]);
    int start;
    list.delete();
    start = 0;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == " ") begin
        if (i > start) list.push_back(text.substr(start, i - 1));
        start = i + 1;
      end
    end
  endfunction

  function automatic logic [1:0] cut_kind(input byte letter);
    case (letter)
      "V": return CUT_VALLEY;
      "E": return CUT_EXTENT;
      default: return CUT_NONE;
    endcase
  endfunction

  task automatic run_worked(input worked_t w);
    string       list[$];
    int          first;
    int          value;
    int          lo;
    int          hi;
    logic [23:0] sw_first;
    logic [23:0] sw_second;

    case_name = w.name;
    words(w.cells, list);
    foreach (list[i]) begin
      value = list[i].atoi();
      if (i == 0) first = value;
      else if (value != 0) add_det(first + i - 1, eighths(value));
    end
    words(w.boundaries, list);
    foreach (list[i]) add_boundary(list[i].atoi(), list[i][list[i].len()-1] == "E");
    words(w.runs, list);
    for (int i = 0; i + 1 < list.size(); i += 2) begin
      lo = list[i].atoi();
      hi = lo;
      for (int k = 0; k < list[i].len(); k++)
        if (list[i][k] == "-") hi = list[i].substr(k + 1, list[i].len() - 1).atoi();
      expect_run(lo, hi, cut_kind(list[i+1][0]), cut_kind(list[i+1][1]), list[i+1].len() > 2);
    end
    if ($sscanf(w.sums, "%h %h", sw_first, sw_second) == 2 &&
        (expect_q[0].sw != sw_first || expect_q[1].sw != sw_second)) begin
      failed++;
      $display("run: %s expected sums disagree with the worked example", w.name);
    end
    run_sweep(w.name, w.gap, w.drop * 128, w.ext, w.incomplete);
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
        "C": void'($sscanf(line, "C %h %h %h", gap, drop, ext));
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

  function automatic longint stimulus_cycles(input string path);
    int     file;
    string  line;
    longint lines;
    longint sweeps;
    lines  = WORKED_ITEMS;
    sweeps = WORKED;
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
    u_cycle_limit.arm("plx_run", stimulus_cycles(vector_path));
    void'($urandom(seed));
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    foreach (worked[i]) run_worked(worked[i]);
    if (vector_path != "") run_vectors(vector_path);

    repeat (20) @(negedge clk);
    $display("run: seed %0d, %0d passed, %0d failed", seed, passed, failed);
    if (failed != 0 || passed == 0) begin
      $fatal(1, "run: unit test failed");
    end
    $finish;
  end

endmodule
