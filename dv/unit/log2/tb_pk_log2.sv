// =============================================================================
// tb_pk_log2.sv : log2 converter unit testbench
// =============================================================================

module tb;

  `include "pk_defs.vh"

  localparam real BOUND = 0.002;
  localparam int REPORT_MAX = 10;

  logic                clk;
  logic                rst_n;
  logic [PK_POW_W-1:0] power;
  logic [PK_LVL_W-1:0] level;

  pk_log2 u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .power(power),
      .level(level)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  tb_cycle_limit u_cycle_limit (
      .clk(clk)
  );

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  logic                hist_valid   [PK_LOG2_LAT];
  logic [PK_POW_W-1:0] hist_power   [PK_LOG2_LAT];
  logic [PK_LVL_W-1:0] hist_expect  [PK_LOG2_LAT];

  int                  passed;
  int                  failed;
  int                  bound_failed;
  real                 worst;

  function automatic real log2_of(input logic [PK_POW_W-1:0] value);
    return $ln(real'(value)) / $ln(2.0);
  endfunction

  task automatic check_output();
    real error;
    if (!hist_valid[PK_LOG2_LAT-1]) return;

    if (level === hist_expect[PK_LOG2_LAT-1]) begin
      passed++;
    end else begin
      failed++;
      if (failed <= REPORT_MAX)
        $display(
            "log2: P=%0d level %0d, expected %0d",
            hist_power[PK_LOG2_LAT-1],
            level,
            hist_expect[PK_LOG2_LAT-1]
        );
    end

    if (hist_power[PK_LOG2_LAT-1] != 0) begin
      error = real'(level) / 1024.0 - log2_of(hist_power[PK_LOG2_LAT-1]);
      if (error < 0.0) error = -error;
      if (error > worst) worst = error;
      if (error > BOUND) begin
        bound_failed++;
        if (bound_failed <= REPORT_MAX)
          $display(
              "log2: P=%0d level %0d is %f log2 units off", hist_power[PK_LOG2_LAT-1], level, error
          );
      end
    end
  endtask

  task automatic push(input logic valid, input logic [PK_POW_W-1:0] value,
                      input logic [PK_LVL_W-1:0] expect_level);
    for (int i = PK_LOG2_LAT - 1; i > 0; i--) begin
      hist_valid[i]  = hist_valid[i-1];
      hist_power[i]  = hist_power[i-1];
      hist_expect[i] = hist_expect[i-1];
    end
    hist_valid[0]  = valid;
    hist_power[0]  = value;
    hist_expect[0] = expect_level;
    power          = value;
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  initial begin
    string path;
    int fd;
    int fields;
    int vectors;
    string line;
    logic [PK_POW_W-1:0] value;
    logic [PK_LVL_W-1:0] expect_level;

    passed       = 0;
    failed       = 0;
    bound_failed = 0;
    worst        = 0.0;
    for (int i = 0; i < PK_LOG2_LAT; i++) hist_valid[i] = 1'b0;

    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "log2: no +vectors=FILE given");
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "log2: cannot open %s", path);

    // one vector a cycle, with a margin of twice that
    vectors = 0;
    while ($fgets(line, fd) > 0) vectors++;
    u_cycle_limit.arm("log2", 2 * (longint'(vectors) + PK_LOG2_LAT) + 100);
    $fclose(fd);
    fd = $fopen(path, "r");

    // reset
    power = '0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    if (level !== '0) $fatal(1, "log2: level %0d during reset", level);
    rst_n = 1'b1;

    // one vector per cycle
    while (!$feof(
        fd
    )) begin
      fields = $fscanf(fd, "%h %h\n", value, expect_level);
      if (fields != 2) break;
      @(negedge clk);
      check_output();
      push(1'b1, value, expect_level);
    end
    $fclose(fd);

    repeat (PK_LOG2_LAT) begin
      @(negedge clk);
      check_output();
      push(1'b0, '0, '0);
    end

    $display("log2: worst error %f log2 units", worst);
    $display("log2: %0d passed, %0d failed", passed, failed + bound_failed);
    if (passed == 0 || failed != 0 || bound_failed != 0) $fatal(1, "log2: FAILED");
    $finish;
  end

endmodule
