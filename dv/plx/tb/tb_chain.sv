// =============================================================================
// tb_chain.sv : pk_cfar feeding pk_plx, from a detector case
// =============================================================================

module tb_chain;

  import tb_plx_pkg::*;

  localparam int HALF_PERIOD  = 5;
  localparam int RESET_CYCLES = 16;
  localparam int DRAIN_CYCLES = 2000;
  localparam int POLL_LIMIT   = 200000;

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
  logic        in_tvalid;
  logic        in_tready;
  logic [47:0] in_tdata;
  logic        in_tuser;
  logic        in_tlast;
  logic        trig;
  logic        beat_trig;
  logic        trig_pulse;
  logic        cfar_psel;
  logic        cfar_penable;
  logic        cfar_pwrite;
  logic [11:0] cfar_paddr;
  logic [31:0] cfar_pwdata;
  logic [ 3:0] cfar_pstrb;
  logic [31:0] cfar_prdata;
  logic        cfar_pready;
  logic        cfar_pslverr;
  logic        dec_valid;
  logic        dec_hit;
  logic [11:0] dec_range;
  logic [15:0] dec_level;
  logic [15:0] dec_threshold;
  logic [ 5:0] dec_depth;
  logic        dec_first;
  logic        dec_last;
  logic [15:0] dec_seq;
  logic        cfar_irq;

  // record stream between the blocks
  logic        rec_tvalid;
  logic        rec_tready;
  logic [63:0] rec_tdata;
  logic        rec_tlast;

  assign trig = trig_pulse | (beat_trig & in_tvalid & in_tready);

  pk_cfar u_cfar (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(in_tvalid),
      .s_axis_tready(in_tready),
      .s_axis_tdata (in_tdata),
      .s_axis_tuser (in_tuser),
      .s_axis_tlast (in_tlast),
      .trig         (trig),
      .timebase     (timebase),
      .psel         (cfar_psel),
      .penable      (cfar_penable),
      .pwrite       (cfar_pwrite),
      .paddr        (cfar_paddr),
      .pwdata       (cfar_pwdata),
      .pstrb        (cfar_pstrb),
      .pprot        (3'b000),
      .prdata       (cfar_prdata),
      .pready       (cfar_pready),
      .pslverr      (cfar_pslverr),
      .dec_valid    (dec_valid),
      .dec_hit      (dec_hit),
      .dec_range    (dec_range),
      .dec_level    (dec_level),
      .dec_threshold(dec_threshold),
      .dec_depth    (dec_depth),
      .dec_first    (dec_first),
      .dec_last     (dec_last),
      .dec_seq      (dec_seq),
      .m_axis_tvalid(rec_tvalid),
      .m_axis_tready(rec_tready),
      .m_axis_tdata (rec_tdata),
      .m_axis_tlast (rec_tlast),
      .irq          (cfar_irq)
  );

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

  pk_plx u_plx (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(rec_tvalid),
      .s_axis_tready(rec_tready),
      .s_axis_tdata (rec_tdata),
      .s_axis_tlast (rec_tlast),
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

  // ===========================================================================
  // Case data
  // ===========================================================================
  typedef struct {
    byte         kind;
    int          user;
    int          last;
    int          trig;
    logic [47:0] data;
    int          count;
    string       label;
    int          line;
  } stim_cmd_t;

  typedef struct {
    byte         kind;
    logic [11:0] addr;
    logic [31:0] data;
    logic [31:0] mask;
    logic [3:0]  strb;
    int          err;
    int          count;
    string       label;
    int          line;
  } cfar_cmd_t;

  string       case_dir;
  string       log_name;
  int          log_fd;
  int          seed;
  int          ready_pct;
  int          watchdog;
  int          max_errors;
  longint      max_cycles;
  stim_cmd_t   stim_q[$];
  cfar_cmd_t   cfar_q[$];
  int          dec_expected;
  int          rec_expected;

  // ===========================================================================
  // Run state
  // ===========================================================================
  int          errors;
  string       first_error;
  bit          hung;
  bit          stim_end;
  bit          apb_end;
  string       stim_barrier[$];
  string       apb_barrier[$];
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

  // ===========================================================================
  // Detector case files
  // ===========================================================================
  function automatic bit blank(input string line);
    return line.len() == 0 || line.getc(0) == "#" || line.getc(0) == "\n";
  endfunction

  task automatic load_params();
    int    fd;
    string line;
    string key;
    int    value;
    watchdog = 100000;
    fd = $fopen({case_dir, "/params.txt"}, "r");
    if (fd == 0) setup_fail($sformatf("cannot open %s/params.txt", case_dir));
    while ($fgets(line, fd) > 0) begin
      if (blank(line)) continue;
      if ($sscanf(line, "%s %d", key, value) != 2) setup_fail($sformatf("params.txt unreadable: %s", line));
      if (key == "instances" && value != 1) setup_fail("the chain takes a single-instance case");
      if (key == "watchdog") watchdog = value;
    end
    $fclose(fd);
  endtask

  task automatic load_stim();
    int        fd;
    int        line_no;
    string     line;
    stim_cmd_t c;
    fd = $fopen({case_dir, "/stim.txt"}, "r");
    if (fd == 0) setup_fail($sformatf("cannot open %s/stim.txt", case_dir));
    line_no = 0;
    while ($fgets(line, fd) > 0) begin
      line_no++;
      if (blank(line)) continue;
      c = '{kind: line.getc(0), user: 0, last: 0, trig: 0, data: '0, count: 0, label: "", line: line_no};
      case (c.kind)
        "S": if ($sscanf(line, "S %d %d %d %h", c.user, c.last, c.trig, c.data) != 4) c.kind = "?";
        "G", "D": if ($sscanf(line.substr(1, line.len() - 1), "%d", c.count) != 1) c.kind = "?";
        "B": if ($sscanf(line, "B %s", c.label) != 1) c.kind = "?";
        "T", "E": ;
        default: c.kind = "?";
      endcase
      if (c.kind == "?") setup_fail($sformatf("stim.txt line %0d unreadable: %s", line_no, line));
      stim_q.push_back(c);
    end
    $fclose(fd);
  endtask

  task automatic load_cfar_apb();
    int        fd;
    int        line_no;
    string     line;
    cfar_cmd_t c;
    fd = $fopen({case_dir, "/apb.txt"}, "r");
    if (fd == 0) setup_fail($sformatf("cannot open %s/apb.txt", case_dir));
    line_no = 0;
    while ($fgets(line, fd) > 0) begin
      line_no++;
      if (blank(line)) continue;
      c = '{kind: line.getc(0), addr: '0, data: '0, mask: '0, strb: 4'hF, err: 0, count: 0, label: "",
            line: line_no};
      case (c.kind)
        "W": if ($sscanf(line, "W %h %h %d", c.addr, c.data, c.err) != 3) c.kind = "?";
        "X": if ($sscanf(line, "X %h %h %h %d", c.addr, c.data, c.strb, c.err) != 4) c.kind = "?";
        "R": if ($sscanf(line, "R %h %h %h %d", c.addr, c.data, c.mask, c.err) != 4) c.kind = "?";
        "P": if ($sscanf(line, "P %h %h %h", c.addr, c.mask, c.data) != 3) c.kind = "?";
        "I", "D": if ($sscanf(line.substr(1, line.len() - 1), "%d", c.count) != 1) c.kind = "?";
        "B": if ($sscanf(line, "B %s", c.label) != 1) c.kind = "?";
        "E": ;
        default: c.kind = "?";
      endcase
      if (c.kind == "?") setup_fail($sformatf("apb.txt line %0d unreadable: %s", line_no, line));
      cfar_q.push_back(c);
    end
    $fclose(fd);
  endtask

  function automatic int count_lines(input string name, input byte first);
    int    fd;
    int    count;
    string line;
    fd = $fopen({case_dir, "/", name}, "r");
    if (fd == 0) setup_fail($sformatf("cannot open %s/%s", case_dir, name));
    count = 0;
    while ($fgets(line, fd) > 0) if (!blank(line) && (first == 0 || line.getc(0) == first)) count++;
    $fclose(fd);
    return count;
  endfunction

  // ===========================================================================
  // Detector drivers
  // ===========================================================================
  task automatic barrier(input bit from_stim, input string label, input int line_no);
    int own;
    if (from_stim) begin
      stim_barrier.push_back(label);
      own = stim_barrier.size();
      while (apb_barrier.size() < own && !apb_end) @(posedge clk);
    end else begin
      apb_barrier.push_back(label);
      own = apb_barrier.size();
      while (stim_barrier.size() < own && !stim_end) @(posedge clk);
    end
    if (stim_barrier.size() < own || apb_barrier.size() < own)
      fail($sformatf("barrier %s at line %0d: other thread ended first", label, line_no));
    else if (stim_barrier[own-1] != apb_barrier[own-1])
      fail($sformatf("barrier mismatch: stim %s, apb %s", stim_barrier[own-1], apb_barrier[own-1]));
  endtask

  task automatic wait_group(input int seq);
    while (!last_seen.exists(seq & 32'hFFFF) && !hung) @(posedge clk);
  endtask

  task automatic stim_idle();
    @(negedge clk);
    in_tvalid  = 1'b0;
    beat_trig  = 1'b0;
    trig_pulse = 1'b0;
  endtask

  task automatic drive_stim();
    stim_cmd_t c;
    foreach (stim_q[i]) begin
      c = stim_q[i];
      case (c.kind)
        "S": begin
          @(negedge clk);
          trig_pulse = 1'b0;
          in_tvalid  = 1'b1;
          in_tuser   = c.user[0];
          in_tlast   = c.last[0];
          in_tdata   = c.data;
          beat_trig  = c.trig[0];
          @(posedge clk);
          while (!in_tready) @(posedge clk);
        end
        "G": begin
          stim_idle();
          repeat (c.count) @(posedge clk);
        end
        "T": begin
          stim_idle();
          trig_pulse = 1'b1;
          @(posedge clk);
        end
        "B": begin
          stim_idle();
          barrier(1, c.label, c.line);
        end
        "D": begin
          stim_idle();
          wait_group(c.count);
        end
        "E": break;
        default: ;
      endcase
    end
    stim_idle();
    stim_end = 1;
  endtask

  task automatic cfar_access(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                             input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    @(negedge clk);
    cfar_psel    = 1'b1;
    cfar_penable = 1'b0;
    cfar_pwrite  = write;
    cfar_paddr   = addr;
    cfar_pwdata  = write ? wdata : 32'h0;
    cfar_pstrb   = write ? strb : 4'h0;
    @(negedge clk);
    cfar_penable = 1'b1;
    @(posedge clk);
    while (!cfar_pready) @(posedge clk);
    rdata = cfar_prdata;
    err   = cfar_pslverr;
    @(negedge clk);
    cfar_psel    = 1'b0;
    cfar_penable = 1'b0;
  endtask

  task automatic drive_cfar_apb();
    cfar_cmd_t   c;
    logic [31:0] rdata;
    logic        err;
    int          polls;
    foreach (cfar_q[i]) begin
      c = cfar_q[i];
      case (c.kind)
        "W", "X": begin
          cfar_access(1'b1, c.addr, c.data, c.strb, rdata, err);
          if (err !== c.err[0])
            fail($sformatf("detector APB write %03h (apb.txt line %0d): pslverr %0d", c.addr, c.line, err));
        end
        "R": begin
          cfar_access(1'b0, c.addr, '0, '0, rdata, err);
          if (err !== c.err[0] || (rdata & c.mask) !== (c.data & c.mask))
            fail($sformatf("detector APB read %03h (apb.txt line %0d): expected %08h mask %08h, seen %08h",
                           c.addr, c.line, c.data, c.mask, rdata));
        end
        "P": begin
          polls = 0;
          do begin
            cfar_access(1'b0, c.addr, '0, '0, rdata, err);
            polls += 3;
          end while ((rdata & c.mask) !== c.data && polls < POLL_LIMIT && !hung);
          if ((rdata & c.mask) !== c.data)
            fail($sformatf("detector APB poll %03h (apb.txt line %0d) timed out", c.addr, c.line));
        end
        "I": repeat (c.count) @(posedge clk);
        "B": barrier(0, c.label, c.line);
        "D": wait_group(c.count);
        "E": break;
        default: ;
      endcase
    end
    apb_end = 1;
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
      tready_up = 0;
      rec_beat  = 0;
    end else begin
      if (tready_up && !rec_tready) tready_low++;
      if (rec_tready) tready_up = 1;
      if (rec_tvalid && rec_tready) begin
        last_progress = cycle;
        log_line($sformatf("I %016h %0d", rec_tdata, rec_tlast));
        if (rec_beat == 0 && rec_tdata[PLX_B0_TYPE_LSB+:PLX_TYPE_W] == PLX_TYPE_SUM) summaries_in++;
        rec_beat++;
        if (rec_tlast) begin
          records_in++;
          rec_beat = 0;
        end
      end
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

    plx_write(PLX_REG_CTRL, 32'(1) << PLX_CTRL_ENABLE);
    fork
      drive_stim();
      drive_cfar_apb();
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
    string verdict;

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
    in_tvalid    = 1'b0;
    in_tdata     = '0;
    in_tuser     = 1'b0;
    in_tlast     = 1'b0;
    beat_trig    = 1'b0;
    trig_pulse   = 1'b0;
    cfar_psel    = 1'b0;
    cfar_penable = 1'b0;
    cfar_pwrite  = 1'b0;
    cfar_paddr   = '0;
    cfar_pwdata  = '0;
    cfar_pstrb   = '0;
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
    if ($value$plusargs("chain_log=%s", log_name)) begin
      log_fd = $fopen(log_name, "w");
      if (log_fd == 0) setup_fail($sformatf("cannot open %s", log_name));
    end
    load_params();
    load_stim();
    load_cfar_apb();
    dec_expected = count_lines("dec_exp.txt", 0);
    rec_expected = count_lines("rpt_exp.txt", 0);
    rng_state = {32'h2545_F491 ^ seed, 32'h4F6C_DD1D} | 64'h1;

    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    run_chain();

    if (decisions != dec_expected) fail($sformatf("%0d of %0d decisions seen", decisions, dec_expected));
    if (records_in != rec_expected)
      fail($sformatf("%0d records passed to the extractor, the detector case expects %0d", records_in,
                     rec_expected));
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
    if (log_fd != 0) $fclose(log_fd);

    verdict = errors == 0 ? "PASS" : "FAIL";
    $display("TB %s test=chain case=%s seed=%0d cycles=%0d decisions=%0d/%0d records=%0d/%0d plots=%0d tready_low=%0d errors=%0d",
             verdict, base_name(case_dir), seed, cycle, decisions, dec_expected, records_in, rec_expected,
             plots_out, tready_low, errors);
    if (errors != 0) $fatal(1, "test failed");
    $finish;
  end

endmodule
