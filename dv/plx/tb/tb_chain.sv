// =============================================================================
// tb_chain.sv : pk_cfar feeding pk_plx, from a detector case
// =============================================================================

module tb_chain #(
    parameter int PLOT_MAX = 256
);

  import tb_pkg::stim_cmd_t;
  import tb_pkg::apb_cmd_t;
  import tb_plx_pkg::*;

  localparam int WIN_MAX      = 48;
  localparam int BUF_DEPTH    = 4096;
  localparam int HALF_PERIOD  = 5;
  localparam int RESET_CYCLES = 16;
  localparam int DRAIN_CYCLES = 2000;

  // lost summaries field of a detector summary, beat 0
  localparam int SUM_LOST_LSB = 48;
  localparam int SUM_LOST_W   = 8;

`include "pk_regs.vh"

  // ===========================================================================
  // Clock, reset and time base
  // ===========================================================================
  logic        clk;
  logic        rst_n;
  logic [63:0] timebase;
  longint      cycle;

  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  always @(posedge clk) begin
    timebase <= timebase + 64'd1;
    cycle    <= cycle + 1;
  end

  // ===========================================================================
  // Detector
  // ===========================================================================
`include "tb_cfar_dut.svh"

  // no clutter map behind this detector
  assign map_valid     = 1'b0;
  assign map_threshold = '0;

  // ===========================================================================
  // Plot extractor
  // ===========================================================================
  logic        plx_psel;
  logic        plx_penable;
  logic        plx_pwrite;
  logic [11:0] plx_paddr;
  logic [31:0] plx_pwdata;
  logic [31:0] plx_prdata;
  logic        plx_pready;
  logic        plx_pslverr;
  logic        plot_tvalid;
  logic        plot_tready;
  logic [63:0] plot_tdata;
  logic        plot_tlast;
  logic        plx_irq;
  logic        link_tvalid;
  logic        link_tready;
  logic        link_hold;
  logic        link_pending;

  // Link hold
  // A held beat that pk_plx has already seen stays offered until it is
  // taken, so the hold never withdraws tvalid on either side.
  assign link_tvalid   = m_axis_tvalid && !link_hold;
  assign m_axis_tready = link_tready && !link_hold;

  pk_plx #(
      .PLOT_MAX(PLOT_MAX)
  ) u_plx (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(link_tvalid),
      .s_axis_tready(link_tready),
      .s_axis_tdata (m_axis_tdata),
      .s_axis_tlast (m_axis_tlast),
      .psel         (plx_psel),
      .penable      (plx_penable),
      .pwrite       (plx_pwrite),
      .paddr        (plx_paddr),
      .pwdata       (plx_pwdata),
      .pstrb        (4'hF),
      .pprot        (3'b000),
      .prdata       (plx_prdata),
      .pready       (plx_pready),
      .pslverr      (plx_pslverr),
      .m_axis_tvalid(plot_tvalid),
      .m_axis_tready(plot_tready),
      .m_axis_tdata (plot_tdata),
      .m_axis_tlast (plot_tlast),
      .irq          (plx_irq)
  );

  // The reset synchronizer's stages start unknown in silicon, and the block
  // is undefined until two edges with rst_n low have passed. They start at 0
  // here, as after those edges, so that the bound checkers see the block in
  // reset from the first edge. Every other register keeps its start state.
  initial u_plx.u_rst_sync.rst_sync_q = '0;

  // ===========================================================================
  // Case data
  // ===========================================================================
  string       case_dir;
  string       log_name;
  int          log_fd;
  int          seed;
  int          ready_pct;
  int          watchdog;
  int          max_errors;
  longint      max_cycles;
  int          dec_expected;
  int          rec_expected;
  int          sink_pct;
  int          hold_mean;
  int          free_mean;
  logic [11:0] plx_reg_addr[$];
  logic [31:0] plx_reg_data[$];

  // ===========================================================================
  // Run state
  // ===========================================================================
  int          errors;
  string       first_error;
  bit          hung;
  bit          last_seen[int];
  int          decisions;
  int          records_in;
  int          summaries_in;
  int          rec_beat;
  int          plots_out;
  int          plot_beat;
  int          tready_low;
  bit          tready_up;
  longint      last_progress;
  logic [63:0] rng_state;
  logic [63:0] plot_beats[REC_BEATS];
  logic [63:0] hold_state;
  int          hold_left;
  int          holds;
  longint      held_cycles;
  int          overflow_sums;
  int          merged_sums;
  int          lost_sums;

`include "tb_cfar_host.svh"

  // ===========================================================================
  // Reporting
  // ===========================================================================
  function automatic void fail(input string msg);
    errors++;
    if (first_error == "") first_error = msg;
    $error("%s", msg);
    if (errors >= max_errors) begin
      $display("TB FAIL test=chain case=%s seed=%0d stopped after %0d errors, first: %s",
               base_name(case_dir), seed, errors, first_error);
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic void setup_fail(input string msg);
    $display("TB FAIL test=chain case=%s %s", base_name(case_dir), msg);
    $fatal(1, "%s", msg);
  endfunction

  function automatic string context_text();
    return $sformatf("[cycle %0d, stim line %0d, apb line %0d]", cycle, stim_line, apb_line);
  endfunction

  // ===========================================================================
  // Detector case files
  // ===========================================================================
  task automatic load_params();
    int    fd;
    int    line_no;
    string line;
    string key;
    int    value;
    watchdog = 100000;
    fd = open_case_file({case_dir, "/params.txt"});
    line_no = 0;
    while (next_line(fd, line_no, line)) begin
      if ($sscanf(line, "%s %d", key, value) != 2) setup_fail($sformatf("params.txt unreadable: %s", line));
      if (key == "instances" && value != 1) setup_fail("the chain takes a single-instance case");
      if (key == "watchdog") watchdog = value;
      if (key == "sink_ready_pct") sink_pct = value;
    end
    $fclose(fd);
  endtask

  // uniform over mean/2 .. 3 mean/2 cycles
  function automatic int stretch(input int mean, input logic [63:0] state);
    return mean / 2 + int'(state % 64'(mean + 1));
  endfunction

  function automatic int count_lines(input string name, input byte first);
    int    fd;
    int    line_no;
    int    count;
    string line;
    fd = open_case_file({case_dir, "/", name});
    line_no = 0;
    count = 0;
    while (next_line(fd, line_no, line)) if (first == 0 || line.getc(0) == first) count++;
    $fclose(fd);
    return count;
  endfunction

  // Extractor settings of the case, one line per register with its name,
  // address and value. Without the file pk_plx runs at its reset values.
  task automatic load_plx_regs();
    int          fd;
    int          line_no;
    string       line;
    string       name;
    logic [11:0] addr;
    logic [31:0] data;
    fd = $fopen({case_dir, "/plx_regs.txt"}, "r");
    if (fd == 0) return;
    line_no = 0;
    while (next_line(fd, line_no, line)) begin
      if ($sscanf(line, "%s %h %h", name, addr, data) != 3)
        setup_fail($sformatf("plx_regs.txt line %0d unreadable: %s", line_no, line));
      plx_reg_addr.push_back(addr);
      plx_reg_data.push_back(data);
    end
    $fclose(fd);
  endtask

  // ===========================================================================
  // Plot extractor host
  // ===========================================================================
  task automatic plx_access(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output logic err);
    @(negedge clk);
    plx_psel    = 1'b1;
    plx_penable = 1'b0;
    plx_pwrite  = write;
    plx_paddr   = addr;
    plx_pwdata  = write ? wdata : 32'h0;
    @(negedge clk);
    plx_penable = 1'b1;
    @(posedge clk);
    while (!plx_pready) @(posedge clk);
    rdata = plx_prdata;
    err   = plx_pslverr;
    @(negedge clk);
    plx_psel    = 1'b0;
    plx_penable = 1'b0;
  endtask

  task automatic plx_write(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    logic        err;
    plx_access(1'b1, addr, data, rdata, err);
    if (err !== 1'b0) fail($sformatf("extractor write %03h <= %08h refused", addr, data));
  endtask

  function automatic void log_line(input string text);
    if (log_fd != 0) $fdisplay(log_fd, "%s", text);
  endfunction

  task automatic plx_check(input logic [11:0] addr, input string name, input int want);
    logic [31:0] rdata;
    logic        err;
    plx_access(1'b0, addr, '0, rdata, err);
    log_line($sformatf("C %s %0d", name, rdata));
    if (want >= 0 && (rdata !== 32'(want) || err !== 1'b0))
      fail($sformatf("extractor %s reads %0d pslverr %0d, expected %0d", name, rdata, err, want));
  endtask

  // ===========================================================================
  // Monitors
  // ===========================================================================
  always @(posedge clk) begin
    if (rst_n && dec_valid) begin
      decisions++;
      last_progress = cycle;
      if (dec_last) last_seen[int'(dec_seq)] = 1;
    end
  end

  // record stream: pk_plx must never hold pk_cfar back
  always @(posedge clk) begin
    if (!rst_n) begin
      tready_up    = 0;
      rec_beat     = 0;
      link_pending = 1'b0;
    end else begin
      if (tready_up && !link_tready) tready_low++;
      if (link_tready) tready_up = 1;
      link_pending = link_tvalid && !link_tready;
      if (m_axis_tvalid && m_axis_tready) begin
        last_progress = cycle;
        log_line($sformatf("I %016h %0d", m_axis_tdata, m_axis_tlast));
        if (rec_beat == 0 && m_axis_tdata[PLX_B0_TYPE_LSB+:PLX_TYPE_W] == PLX_TYPE_SUM) begin
          summaries_in++;
          if (m_axis_tdata[PLX_B0_SFLAGS_LSB+PLX_SFLAG_OVERFLOW]) overflow_sums++;
          if (m_axis_tdata[PLX_B0_SFLAGS_LSB+PLX_SFLAG_MERGED]) merged_sums++;
          lost_sums += int'(m_axis_tdata[SUM_LOST_LSB+:SUM_LOST_W]);
        end
        rec_beat++;
        if (m_axis_tlast) begin
          records_in++;
          rec_beat = 0;
        end
      end
    end
  end

  // Stretches of random length around the means, held only while the
  // detector input runs, so that the last summaries always reach pk_plx.
  always @(negedge clk) begin
    if (!rst_n || hold_mean <= 0 || stim_end) begin
      link_hold = 1'b0;
    end else if (hold_left > 0) begin
      hold_left--;
      if (link_hold) held_cycles++;
    end else if (link_hold || !link_pending) begin
      link_hold  = !link_hold;
      hold_state = next_random(hold_state);
      hold_left  = stretch(link_hold ? hold_mean : free_mean, hold_state);
      if (link_hold) holds++;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      plot_tready <= 1'b0;
    end else begin
      rng_state = next_random(rng_state);
      plot_tready <= (rng_state % 100) < 64'(ready_pct);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      plot_beat = 0;
    end else if (plot_tvalid && plot_tready) begin
      last_progress = cycle;
      log_line($sformatf("O %016h %0d", plot_tdata, plot_tlast));
      if (plot_beat < REC_BEATS) plot_beats[plot_beat] = plot_tdata;
      plot_beat++;
      if (plot_tlast || plot_beat == REC_BEATS) begin
        if (plot_beat != REC_BEATS || !plot_tlast)
          fail($sformatf("plot record %0d framed over %0d beats, tlast %0d", plots_out, plot_beat, plot_tlast));
        else $display("PLOT %s", plot_text(plot_beats));
        plots_out++;
        plot_beat = 0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && !hung && cycle - last_progress > longint'(watchdog)) begin
      hung = 1;
      fail($sformatf("watchdog: %0d cycles without progress, decisions %0d of %0d, records %0d", watchdog,
                     decisions, dec_expected, records_in));
    end
    if (cycle == max_cycles) begin
      $display("TB FAIL test=chain case=%s cycle limit %0d reached", base_name(case_dir), max_cycles);
      $fatal(1, "cycle limit");
    end
  end

  // ===========================================================================
  // Sequencing
  // ===========================================================================
  // +flush_every=K writes FLUSH each time K more summaries have entered the
  // extractor, so that a flush meets many open plots and the next sweep.
  task automatic flush_midstream();
    int every;
    int next;
    if (!$value$plusargs("flush_every=%d", every) || every <= 0) return;
    next = every;
    while (!hung && !(stim_end && decisions >= dec_expected)) begin
      if (summaries_in >= next) begin
        log_line("F");
        plx_write(PLX_REG_CTRL, (32'(1) << PLX_CTRL_ENABLE) | (32'(1) << PLX_CTRL_FLUSH));
        next += every;
      end else begin
        @(posedge clk);
      end
    end
  endtask

  task automatic run_chain();
    logic [31:0] status;
    logic        err;
    longint      quiet;

    foreach (plx_reg_addr[i]) begin
      log_line($sformatf("W %03h %08h", plx_reg_addr[i], plx_reg_data[i]));
      plx_write(plx_reg_addr[i], plx_reg_data[i]);
    end
    plx_write(PLX_REG_CTRL, 32'(1) << PLX_CTRL_ENABLE);
    fork
      drive_stim();
      drive_apb();
      flush_midstream();
    join

    // let the last decisions and records drain
    while (decisions < dec_expected && !hung) @(posedge clk);
    quiet = cycle + DRAIN_CYCLES;
    while (cycle < quiet && !hung) @(posedge clk);

    plx_write(PLX_REG_CTRL, (32'(1) << PLX_CTRL_ENABLE) | (32'(1) << PLX_CTRL_FLUSH));
    do begin
      plx_access(1'b0, PLX_REG_STATUS, '0, status, err);
    end while (status[PLX_STATUS_FLUSHING] && !hung);

    // A flush of PLOT_MAX plots reports for longer than a fixed drain, so
    // wait for the plot stream to go quiet instead.
    last_progress = cycle;
    while (cycle - last_progress < DRAIN_CYCLES && !hung) @(posedge clk);
  endtask

  initial begin
    string       verdict;
    logic [31:0] rpt_drop;
    logic [31:0] sum_lost;
    logic        err;

    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    cycle        = 0;
    timebase     = 64'h0000_0150_0000_0000;
    errors       = 0;
    first_error  = "";
    hung         = 0;
    stim_end     = 0;
    apb_end      = 0;
    decisions    = 0;
    records_in   = 0;
    summaries_in = 0;
    plots_out    = 0;
    tready_low   = 0;
    last_progress = 0;
    log_fd       = 0;
    sink_pct     = 100;
    link_hold    = 1'b0;
    link_pending = 1'b0;
    hold_left    = 0;
    holds        = 0;
    held_cycles  = 0;
    overflow_sums = 0;
    merged_sums  = 0;
    lost_sums    = 0;
    apb_release  = 1'b1;
    idle_ports();
    plx_psel     = 1'b0;
    plx_penable  = 1'b0;
    plx_pwrite   = 1'b0;
    plx_paddr    = '0;
    plx_pwdata   = '0;
    if (!$value$plusargs("case=%s", case_dir)) setup_fail("no +case=DIR given");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("sink_ready_pct=%d", ready_pct)) ready_pct = 70;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 64'd20_000_000;
    if (!$value$plusargs("max_errors=%d", max_errors)) max_errors = 20;
    if (!$value$plusargs("link_hold=%d", hold_mean)) hold_mean = 0;
    if (!$value$plusargs("link_free=%d", free_mean)) free_mean = hold_mean;
    if ($value$plusargs("chain_log=%s", log_name)) begin
      log_fd = $fopen(log_name, "w");
      if (log_fd == 0) setup_fail($sformatf("cannot open %s", log_name));
    end
    load_params();
    load_plx_regs();
    if (hold_mean > 0 && (free_mean <= 0 || sink_pct >= 100))
      setup_fail("+link_hold needs +link_free above 0 and a case that expects report backpressure");
    load_stim({case_dir, "/stim.txt"});
    load_apb({case_dir, "/apb.txt"});
    dec_expected = count_lines("dec_exp.txt", 0);
    rec_expected = count_lines("rpt_exp.txt", 0);
    rng_state = {32'h2545_F491 ^ seed, 32'h4F6C_DD1D} | 64'h1;
    hold_state = {32'h6A09_E667 ^ seed, 32'hBB67_AE85} | 64'h1;

    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    run_chain();

    if (decisions != dec_expected) fail($sformatf("%0d of %0d decisions seen", decisions, dec_expected));

    // Every record of the case either reaches pk_plx or is counted as lost
    // by pk_cfar.
    apb_access(1'b0, PK_REG_CNT_RPT_DROP, '0, '0, rpt_drop, err);
    if (err !== 1'b0) fail("detector CNT_RPT_DROP read refused");
    apb_access(1'b0, PK_REG_CNT_SUM_LOST, '0, '0, sum_lost, err);
    if (err !== 1'b0) fail("detector CNT_SUM_LOST read refused");
    if (records_in + int'(rpt_drop) + int'(sum_lost) != rec_expected)
      fail($sformatf("%0d records passed to the extractor, %0d dropped and %0d summaries merged, the detector case expects %0d in all",
                     records_in, rpt_drop, sum_lost, rec_expected));
    if (lost_sums != int'(sum_lost))
      fail($sformatf("summaries on the link carry %0d lost summaries, CNT_SUM_LOST reads %0d", lost_sums,
                     sum_lost));
    if (hold_mean == 0 && (rpt_drop != 0 || sum_lost != 0))
      fail($sformatf("detector lost %0d records and %0d summaries with the link never held", rpt_drop,
                     sum_lost));
    if (rec_beat != 0) fail($sformatf("record stream stopped %0d beats into a record", rec_beat));
    if (plot_beat != 0) fail($sformatf("plot stream stopped %0d beats into a record", plot_beat));
    if (tready_low != 0) fail($sformatf("extractor s_axis_tready fell for %0d cycles", tready_low));
    plx_check(PLX_REG_CNT_RECORDS, "CNT_RECORDS", records_in);
    plx_check(PLX_REG_CNT_SWEEPS, "CNT_SWEEPS", summaries_in);
    plx_check(PLX_REG_CNT_REPORTED, "CNT_REPORTED", plots_out);
    plx_check(PLX_REG_CNT_INPUT_ERR, "CNT_INPUT_ERR", 0);
    plx_check(PLX_REG_CNT_REJECTED, "CNT_REJECTED", -1);
    plx_check(PLX_REG_CNT_DROPPED, "CNT_DROPPED", -1);
    plx_check(PLX_REG_CNT_PLOT_FULL, "CNT_PLOT_FULL", -1);
    log_line($sformatf("L %0d %0d %0d %0d", overflow_sums, merged_sums, rpt_drop, sum_lost));
    if (log_fd != 0) $fclose(log_fd);

    verdict = errors == 0 ? "PASS" : "FAIL";
    $display("TB %s test=chain case=%s seed=%0d cycles=%0d decisions=%0d/%0d records=%0d/%0d plots=%0d tready_low=%0d holds=%0d held=%0d dropped=%0d overflow_sums=%0d merged_sums=%0d errors=%0d",
             verdict, base_name(case_dir), seed, cycle, decisions, dec_expected, records_in, rec_expected,
             plots_out, tready_low, holds, held_cycles, rpt_drop, overflow_sums, merged_sums, errors);
    if (errors != 0) $fatal(1, "test failed");
    $finish;
  end

endmodule
