// =============================================================================
// tb.sv : pk_cfar top-level testbench
// =============================================================================

module tb;

  import tb_pkg::*;

  parameter int INSTANCES = 1;
  parameter int WIN_MAX   = 48;
  parameter int BUF_DEPTH = 4096;

  localparam int HALF_PERIOD = 5;
  localparam int RESET_CYCLES = 16;

  // ===========================================================================
  // Clock, reset and time base
  // ===========================================================================
  logic        clk;
  logic        rst_n;
  logic [63:0] timebase;
  logic [63:0] cycle;
  int          seed;
  longint      max_cycles;
  string       test_name;
  string       case_dir;
  int          reset_at;

  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    timebase = 64'h0000_0150_0000_0000 + 64'(seed) * 64'h0000_0001_0003_0007;
    cycle    = '0;
  end

  always @(posedge clk) begin
    timebase <= timebase + 64'd1;
    cycle    <= cycle + 64'd1;
  end

  // ===========================================================================
  // Lanes
  // ===========================================================================
  int   command;
  logic sink_hold;
  logic lane_done    [INSTANCES];
  int   errors       [INSTANCES];
  int   dec_seen     [INSTANCES];
  int   dec_total    [INSTANCES];
  int   rec_seen     [INSTANCES];
  int   rec_total    [INSTANCES];
  int   rec_dropped  [INSTANCES];
  int   sum_merged   [INSTANCES];
  int   beats        [INSTANCES];
  int   out_waiting  [INSTANCES];
  int   first_ready  [INSTANCES];
  int   first_pready [INSTANCES];

  for (genvar i = 0; i < INSTANCES; i++) begin : g_lane
    tb_lane #(
        .INDEX    (i),
        .INSTANCES(INSTANCES),
        .WIN_MAX  (WIN_MAX),
        .BUF_DEPTH(BUF_DEPTH)
    ) u_lane (
        .clk                (clk),
        .rst_n              (rst_n),
        .timebase           (timebase),
        .cycle              (cycle),
        .command            (command),
        .sink_hold          (sink_hold),
        .lane_done          (lane_done[i]),
        .errors             (errors[i]),
        .dec_seen           (dec_seen[i]),
        .dec_total          (dec_total[i]),
        .rec_seen           (rec_seen[i]),
        .rec_total          (rec_total[i]),
        .rec_dropped        (rec_dropped[i]),
        .sum_merged         (sum_merged[i]),
        .beats_accepted     (beats[i]),
        .out_waiting        (out_waiting[i]),
        .first_ready_cycles (first_ready[i]),
        .first_pready_cycles(first_pready[i])
    );
  end

  // ===========================================================================
  // Sequencing
  // ===========================================================================
  function automatic bit all_done();
    for (int i = 0; i < INSTANCES; i++) if (!lane_done[i]) return 0;
    return 1;
  endfunction

  task automatic run_all(input int cmd);
    command = cmd;
    while (!all_done()) @(posedge clk);
    command = CMD_IDLE;
    @(posedge clk);
  endtask

  // Reset is asserted between clock edges and released on an edge. A reset
  // that is already placed falls at once.
  task automatic reset_mid_traffic(input bit placed);
    if (!placed) begin
      @(posedge clk);
      #(HALF_PERIOD / 2);
    end
    rst_n = 1'b0;
    while (!all_done()) @(posedge clk);
    command = CMD_IDLE;
    sink_hold = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    command = CMD_PROBE;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    while (!all_done()) @(posedge clk);
    command = CMD_IDLE;
    @(posedge clk);
  endtask

  function automatic bit reset_point_reached();
    case (test_name)
      "reset_input":  return beats[0] >= reset_at;
      "reset_detect": return dec_seen[0] >= reset_at;
      "reset_sink":   return out_waiting[0] >= reset_at;
      "reset_edge":   return rec_seen[0] >= reset_at;
      default:        return 0;
    endcase
  endfunction

  // The edge test lowers rst_n RESET_OFFSET after a rising edge, in a cycle
  // in which a report beat is offered and taken and s_axis_tready is high,
  // with a tap beat as well when one comes within EDGE_SEARCH cycles.
  localparam int RESET_OFFSET = 3;
  localparam int EDGE_SEARCH  = 4096;

  function automatic bit edge_handshake(input bit with_tap);
    return g_lane[0].u_lane.m_axis_tvalid && g_lane[0].u_lane.m_axis_tready &&
        g_lane[0].u_lane.s_axis_tready && (!with_tap || g_lane[0].u_lane.tap_valid);
  endfunction

  task automatic place_edge_reset();
    int waited;
    waited = 0;
    forever begin
      @(posedge clk);
      #RESET_OFFSET;
      if (edge_handshake(waited < EDGE_SEARCH)) break;
      if (all_done()) $fatal(1, "reset_edge: the case ended before a report beat was taken");
      waited++;
    end
    $display("RESET edge: report beat taken, s_axis_tready high, tap_valid %0d, %0d after the edge",
             g_lane[0].u_lane.tap_valid, RESET_OFFSET);
  endtask

  function automatic string base_name(input string path);
    int start;
    start = 0;
    for (int i = 0; i < path.len(); i++) if (path.getc(i) == "/" && i + 1 < path.len()) start = i + 1;
    return path.substr(start, path.len() - 1);
  endfunction

  initial begin
    int total_errors;
    int decisions;
    int decisions_expected;
    int records;
    int records_expected;
    int dropped;
    int merged;
    string verdict;

    // a falling edge at power-on, so that asynchronous resets act at once
    rst_n     = 1'b1;
    #1 rst_n  = 1'b0;
    command   = CMD_IDLE;
    sink_hold = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "case";
    if (!$value$plusargs("case=%s", case_dir)) case_dir = "";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 64'd50_000_000;
    if (!$value$plusargs("reset_at=%d", reset_at)) begin
      case (test_name)
        "reset_input":  reset_at = 300;
        "reset_detect": reset_at = 200;
        "reset_edge":   reset_at = 2;
        default:        reset_at = 64;
      endcase
    end

    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    case (test_name)
      "case": run_all(CMD_RUN);
      "reset_input", "reset_detect", "reset_sink", "reset_edge": begin
        sink_hold = test_name == "reset_sink";
        command   = CMD_RUN;
        while (!reset_point_reached()) begin
          @(posedge clk);
          if (all_done()) $fatal(1, "%s: the case ended before the reset point %0d", test_name, reset_at);
        end
        if (test_name == "reset_edge") place_edge_reset();
        $display("RESET asserted in cycle %0d: beats %0d decisions %0d report stall %0d", cycle,
                 beats[0], dec_seen[0], out_waiting[0]);
        reset_mid_traffic(test_name == "reset_edge");
        run_all(CMD_RUN);
      end
      "same_cycle", "same_shadow_copy", "same_commit_take", "same_commit_start", "same_count_read",
      "same_copy_read", "same_hold_end", "same_irq_clear", "same_enable_hdr", "same_trig_hdr",
      "same_sum_first": begin
        if (INSTANCES != 1) $fatal(1, "%s runs on one instance", test_name);
        run_all(CMD_SAME);
      end
      default: $fatal(1, "unknown +test=%s", test_name);
    endcase

    if (test_name == "reset_edge" && g_lane[0].u_lane.reset_falls == 0)
      $fatal(1, "reset_edge: no fall of rst_n was checked");

    total_errors = 0;
    decisions = 0;
    decisions_expected = 0;
    records = 0;
    records_expected = 0;
    dropped = 0;
    merged = 0;
    for (int i = 0; i < INSTANCES; i++) begin
      total_errors += errors[i];
      decisions += dec_seen[i];
      decisions_expected += dec_total[i];
      records += rec_seen[i];
      records_expected += rec_total[i];
      dropped += rec_dropped[i];
      merged += sum_merged[i];
    end
    verdict = total_errors == 0 ? "PASS" : "FAIL";
    $display("TB %s test=%s case=%s seed=%0d instances=%0d cycles=%0d decisions=%0d/%0d records=%0d/%0d dropped=%0d merged=%0d errors=%0d",
             verdict, test_name, base_name(case_dir), seed, INSTANCES, cycle, decisions,
             decisions_expected, records, records_expected, dropped, merged, total_errors);
    if (total_errors != 0) $fatal(1, "test failed");
    $finish;
  end

  // ===========================================================================
  // Global limit
  // ===========================================================================
  always @(posedge clk) begin
    if (cycle == max_cycles) begin
      $display("TB FAIL test=%s case=%s seed=%0d cycle limit %0d reached", test_name,
               base_name(case_dir), seed, max_cycles);
      $fatal(1, "cycle limit");
    end
  end

endmodule
