// =============================================================================
// tb_pk_cen.sv : pk_cen unit testbench against generated vectors
// =============================================================================

module tb #(
    parameter WIN_MAX = 48
);

  `include "pk_defs.vh"

  localparam K_MAX = WIN_MAX / 2;
  localparam LANES = 4;
  localparam BEATS = 8;
  localparam CEN_F_W = (WIN_MAX - 1) * PK_TAB_W;
  localparam CEN_E_W = (K_MAX - 1) * PK_TAB_W;
  localparam DRAIN = PK_CEN_LAT + 4;

  // -------------------------------------------------------------------------
  // Clock, reset and DUT
  // -------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  tb_cycle_limit u_cycle_limit (
      .clk(clk)
  );

  logic [      PK_MODE_W-1:0] csr_mode;
  logic                       csr_dir;
  logic [         PK_N_W-1:0] csr_p;
  logic [        CEN_F_W-1:0] csr_cen_full;
  logic [        CEN_E_W-1:0] csr_cen_edge;
  logic                       rank_walk_valid;
  logic                       rank_walk_first;
  logic                       rank_walk_last;
  logic [          LANES-1:0] rank_walk_lane_valid;
  logic [   LANES*PK_N_W-1:0] rank_walk_rank;
  logic [ LANES*PK_LVL_W-1:0] rank_walk_level;
  logic [LANES*PK_SUM1_W-1:0] rank_walk_s1;
  logic [LANES*PK_SUM2_W-1:0] rank_walk_s2;
  logic [         PK_N_W-1:0] rank_n;
  logic [      PK_SUM1_W-1:0] rank_t1;
  logic [      PK_SUM2_W-1:0] rank_t2;
  logic                       rank_lead_use;
  logic                       rank_lag_use;
  logic                       cen_valid;
  logic [     PK_DEPTH_W-1:0] cen_depth;
  logic [       PK_LVL_W-1:0] cen_xd;
  logic [      PK_SUM1_W-1:0] cen_s1d;
  logic [      PK_SUM2_W-1:0] cen_s2d;

  pk_cen #(
      .WIN_MAX(WIN_MAX)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .csr_mode            (csr_mode),
      .csr_dir             (csr_dir),
      .csr_p               (csr_p),
      .csr_cen_full        (csr_cen_full),
      .csr_cen_edge        (csr_cen_edge),
      .rank_walk_valid     (rank_walk_valid),
      .rank_walk_first     (rank_walk_first),
      .rank_walk_last      (rank_walk_last),
      .rank_walk_lane_valid(rank_walk_lane_valid),
      .rank_walk_rank      (rank_walk_rank),
      .rank_walk_level     (rank_walk_level),
      .rank_walk_s1        (rank_walk_s1),
      .rank_walk_s2        (rank_walk_s2),
      .rank_n              (rank_n),
      .rank_t1             (rank_t1),
      .rank_t2             (rank_t2),
      .rank_lead_use       (rank_lead_use),
      .rank_lag_use        (rank_lag_use),
      .cen_valid           (cen_valid),
      .cen_depth           (cen_depth),
      .cen_xd              (cen_xd),
      .cen_s1d             (cen_s1d),
      .cen_s2d             (cen_s2d)
  );

  // -------------------------------------------------------------------------
  // Expected results
  // -------------------------------------------------------------------------
  typedef struct {
    int unsigned         due;
    bit                  check;
    bit [PK_DEPTH_W-1:0] depth;
    bit [PK_LVL_W-1:0]   xd;
    bit [PK_SUM1_W-1:0]  s1d;
    bit [PK_SUM2_W-1:0]  s2d;
  } expect_t;

  expect_t     expect_q       [$];
  int unsigned cycle = 0;
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned timed_only = 0;

  // -------------------------------------------------------------------------
  // Monitor
  // -------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n && cen_valid) begin
      if (expect_q.size() == 0) begin
        failed++;
        $display("cen: unexpected result at cycle %0d", cycle);
      end else begin
        expect_t exp_item;
        exp_item = expect_q.pop_front();
        if (exp_item.due != cycle) begin
          failed++;
          $display("cen: result at cycle %0d, due at %0d", cycle, exp_item.due);
        end else if (!exp_item.check) begin
          timed_only++;
        end else if (cen_depth == exp_item.depth && cen_xd == exp_item.xd &&
                             cen_s1d == exp_item.s1d && cen_s2d == exp_item.s2d) begin
          passed++;
        end else begin
          failed++;
          $display(
              "cen: cycle %0d got d %0d x %0h s1 %0h s2 %0h, expected d %0d x %0h s1 %0h s2 %0h",
              cycle, cen_depth, cen_xd, cen_s1d, cen_s2d, exp_item.depth, exp_item.xd,
              exp_item.s1d, exp_item.s2d);
        end
      end
    end
    if (rst_n && expect_q.size() != 0 && cycle > expect_q[0].due) begin
      failed++;
      $display("cen: no result at cycle %0d", expect_q[0].due);
      void'(expect_q.pop_front());
    end
    cycle <= cycle + 1;
  end

  // -------------------------------------------------------------------------
  // Driver
  // -------------------------------------------------------------------------
  int fd;
  string tag;
  logic [63:0] field;

  function automatic logic [63:0] read_field();
    logic [63:0] value;
    if ($fscanf(fd, "%h", value) != 1) begin
      $fatal(1, "cen: vector file ends inside a record");
    end
    return value;
  endfunction

  task automatic idle_inputs();
    rank_walk_valid      = 1'b0;
    rank_walk_first      = 1'b0;
    rank_walk_last       = 1'b0;
    rank_walk_lane_valid = LANES'($urandom);
    rank_walk_rank       = {$urandom, $urandom};
    rank_walk_level      = {$urandom, $urandom};
    rank_walk_s1         = {$urandom, $urandom, $urandom};
    rank_walk_s2         = {$urandom, $urandom, $urandom, $urandom, $urandom};
  endtask

  task automatic read_config();
    csr_mode = PK_MODE_W'(read_field());
    csr_dir  = 1'(read_field());
    csr_p    = PK_N_W'(read_field());
    for (int entry = 0; entry < WIN_MAX - 1; entry++) begin
      csr_cen_full[entry*PK_TAB_W+:PK_TAB_W] = PK_TAB_W'(read_field());
    end
    for (int entry = 0; entry < K_MAX - 1; entry++) begin
      csr_cen_edge[entry*PK_TAB_W+:PK_TAB_W] = PK_TAB_W'(read_field());
    end
  endtask

  // one walk beat, driven after the falling edge
  task automatic drive_beat(input int beat);
    string beat_tag;
    if ($fscanf(fd, "%s", beat_tag) != 1 || beat_tag != "B") begin
      $fatal(1, "cen: walk beat missing");
    end
    rank_walk_valid      = 1'b1;
    rank_walk_first      = (beat == 0);
    rank_walk_last       = (beat == BEATS - 1);
    rank_walk_lane_valid = LANES'(read_field());
    for (int lane = 0; lane < LANES; lane++) begin
      rank_walk_rank[lane*PK_N_W+:PK_N_W] = PK_N_W'(read_field());
    end
    for (int lane = 0; lane < LANES; lane++) begin
      rank_walk_level[lane*PK_LVL_W+:PK_LVL_W] = PK_LVL_W'(read_field());
    end
    for (int lane = 0; lane < LANES; lane++) begin
      rank_walk_s1[lane*PK_SUM1_W+:PK_SUM1_W] = PK_SUM1_W'(read_field());
    end
    for (int lane = 0; lane < LANES; lane++) begin
      rank_walk_s2[lane*PK_SUM2_W+:PK_SUM2_W] = PK_SUM2_W'(read_field());
    end
  endtask

  task automatic run_walk(input bit after_reset);
    expect_t exp_item;
    int gap;
    gap            = int'(read_field());
    rank_n         = PK_N_W'(read_field());
    rank_lead_use  = 1'(read_field());
    rank_lag_use   = 1'(read_field());
    rank_t1        = PK_SUM1_W'(read_field());
    rank_t2        = PK_SUM2_W'(read_field());
    exp_item.check = 1'(read_field());
    exp_item.depth = PK_DEPTH_W'(read_field());
    exp_item.xd    = PK_LVL_W'(read_field());
    exp_item.s1d   = PK_SUM1_W'(read_field());
    exp_item.s2d   = PK_SUM2_W'(read_field());
    if (!after_reset) begin
      repeat (gap) begin
        idle_inputs();
        @(negedge clk);
      end
    end
    exp_item.due = cycle + PK_CEN_LAT;
    expect_q.push_back(exp_item);
    for (int beat = 0; beat < BEATS; beat++) begin
      drive_beat(beat);
      @(negedge clk);
    end
    idle_inputs();
  endtask

  // a walk cut short by reset, with random lanes
  task automatic cut_walk(input int beats, input int cycles);
    for (int beat = 0; beat < beats; beat++) begin
      idle_inputs();
      rank_walk_valid = 1'b1;
      rank_walk_first = (beat == 0);
      @(negedge clk);
    end
    idle_inputs();
    #2 rst_n = 1'b0;
    expect_q.delete();
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // cycles that each record takes at the most, twice over
  function automatic longint stimulus_cycles(input string path);
    int     file;
    string  line;
    int     first;
    int     second;
    longint cycles;
    file   = $fopen(path, "r");
    cycles = 0;
    while ($fgets(line, file) > 0) begin
      case (line.substr(0, 0))
        "B": cycles += 1;
        "S": if ($sscanf(line, "S %h", first) == 1) cycles += first;
        "C": cycles += DRAIN;
        "R": if ($sscanf(line, "R %h %h", first, second) == 2) cycles += first + second + 1;
        default: ;
      endcase
    end
    $fclose(file);
    return 2 * cycles + 100;
  endfunction

  initial begin
    string path;
    bit after_reset;
    int walks;
    if (!$value$plusargs("vectors=%s", path)) begin
      path = "cen_vectors.txt";
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "cen: cannot open %s", path);
    end
    u_cycle_limit.arm("cen", stimulus_cycles(path));

    idle_inputs();
    rank_n        = '0;
    rank_t1       = '0;
    rank_t2       = '0;
    rank_lead_use = 1'b1;
    rank_lag_use  = 1'b1;
    csr_mode      = PK_MODE_CA;
    csr_dir       = PK_DIR_FORWARD;
    csr_p         = '0;
    csr_cen_full  = '0;
    csr_cen_edge  = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    after_reset = 1'b0;
    walks = 0;
    forever begin
      if ($fscanf(fd, "%s", tag) != 1) begin
        $fatal(1, "cen: vector file has no end record");
      end
      if (tag == "E") begin
        break;
      end else if (tag == "C") begin
        // the active set changes only once the pipeline has drained
        while (expect_q.size() != 0) @(negedge clk);
        repeat (2) @(negedge clk);
        read_config();
      end else if (tag == "S") begin
        run_walk(after_reset);
        after_reset = 1'b0;
        walks++;
      end else if (tag == "R") begin
        int beats;
        int cycles;
        beats  = int'(read_field());
        cycles = int'(read_field());
        cut_walk(beats, cycles);
        after_reset = 1'b1;
      end else begin
        $fatal(1, "cen: unknown record %s", tag);
      end
    end
    $fclose(fd);

    repeat (DRAIN) @(negedge clk);
    if (expect_q.size() != 0) begin
      failed += expect_q.size();
      $display("cen: %0d results missing", expect_q.size());
    end
    $display("cen: %0d walks, %0d checked for timing only", walks, timed_only);
    $display("cen: %0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) begin
      $fatal(1, "cen: unit test failed");
    end
    $finish;
  end

endmodule
