// =============================================================================
// tb_plx.sv : pk_plx testbench driven from a case folder
// =============================================================================

module tb_plx;

  import tb_plx_pkg::*;

  parameter int PLOT_MAX = 256;

  localparam int HALF_PERIOD  = 5;
  localparam int RESET_CYCLES = 16;
  localparam int READY_LAG    = 2;     // cycles from rst_n rising to pready and s_axis_tready
  localparam int QUIET_CYCLES = 400;
  localparam int POLL_LIMIT   = 200000;
  localparam int OUTPUTS_W    = 1 + 32 + 1 + 1 + 1 + 64 + 1 + 1;

  // ===========================================================================
  // Clock and reset
  // ===========================================================================
  logic   clk;
  logic   rst_n;
  longint cycle;
  int     run_cycle;
  int     base_cycle;

  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // The count reads n in the half cycle before the edge of cycle n, where
  // cycle 0 is the first edge that samples rst_n high.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) run_cycle <= 0;
    else run_cycle <= run_cycle + 1;
  end

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic        s_axis_tvalid;
  logic        s_axis_tready;
  logic [63:0] s_axis_tdata;
  logic        s_axis_tlast;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        m_axis_tvalid;
  logic        m_axis_tready;
  logic [63:0] m_axis_tdata;
  logic        m_axis_tlast;
  logic        irq;

  // A netlist has no parameters, so the gate-level build takes the default.
`ifdef PK_GATE
  pk_plx dut (
`else
  pk_plx #(
      .PLOT_MAX(PLOT_MAX)
  ) dut (
`endif
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tlast (s_axis_tlast),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast),
      .irq          (irq)
  );

`ifndef PK_GATE
  // The reset synchronizer's stages start unknown in silicon, and the block
  // is undefined until two edges with rst_n low have passed. They start at 0
  // here, as after those edges, so that the bound checkers see the block in
  // reset from the first edge. Every other register keeps its start state.
  initial dut.u_rst_sync.rst_sync_q = '0;
`endif

  assign pprot = 3'b000;

  // ===========================================================================
  // Case data and settings
  // ===========================================================================
  string       test_name;
  string       case_dir;
  int          seed;
  longint      max_cycles;
  int          max_errors;
  int          reset_at;

  in_beat_t    in_q[$];
  apb_cmd_t    apb_q[$];
  logic [63:0] exp_beats[$];
  int          exp_lines[$];
  int          exp_records;

  int          case_seed;
  int          case_plot_max;
  int          ready_pct;
  int          stall_from;
  int          stall_until;
  int          tready_may_fall;
  int          watchdog;

  // ===========================================================================
  // Run state
  // ===========================================================================
  bit          active;
  bit          hung;
  bit          input_done;
  bit          apb_done;
  bit          input_timed;
  bit          apb_timed;
  bit          replay;
  int          errors;
  string       first_error;

  int          in_pos;
  int          beats_accepted;
  int          records_accepted;
  int          record_beat;
  int          apb_pos;
  int          apb_line;
  int          accesses_done;
  int          out_records;
  int          out_count;
  logic [63:0] out_beats      [REC_BEATS];
  bit          out_lasts      [REC_BEATS];
  int          tready_low;
  bit          tready_seen;
  longint      last_progress;
  logic [63:0] rng_state;

  // ===========================================================================
  // Reporting
  // ===========================================================================
  function automatic string where_text();
    return $sformatf("[cycle %0d, run cycle %0d, rec_in line %0d, apb line %0d]", cycle,
                     run_cycle - base_cycle, in_pos < in_q.size() ? in_q[in_pos].line : -1, apb_line);
  endfunction

  function automatic void fail(input string msg);
    errors++;
    if (first_error == "") first_error = msg;
    $error("%s", msg);
    if (errors >= max_errors) begin
      $display("TB FAIL test=%s case=%s seed=%0d stopped after %0d errors, first: %s", test_name,
               base_name(case_dir), seed, errors, first_error);
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic void setup_fail(input string msg);
    $display("TB FAIL test=%s case=%s %s", test_name, base_name(case_dir), msg);
    $fatal(1, "%s", msg);
  endfunction

  // ===========================================================================
  // Case files
  // ===========================================================================
  function automatic bit blank(input string line);
    return line.len() == 0 || line.getc(0) == "#" || line.getc(0) == "\n";
  endfunction

  task automatic load_params();
    int    fd;
    string line;
    string key;
    int    value;
    case_seed       = 1;
    case_plot_max   = -1;
    ready_pct       = 100;
    stall_from      = -1;
    stall_until     = -1;
    tready_may_fall = 0;
    watchdog        = 20000;
    expect_cfg_races    = '{-1, -1, -1};
    expect_enable_races = -1;
    expect_flush_races  = '{-1, -1};
    expect_waiting_flushes = -1;
    expect_count_reads  = '{-1, -1, -1};
    flush_tlast_gap     = 0;
    flush_tlast_race    = 0;
    reset_at            = -1;
    expect_pass_end_flushes = 0;
    expect_flush_end_clears = 0;
    fd = $fopen({case_dir, "/params.txt"}, "r");
    if (fd == 0) setup_fail($sformatf("cannot open %s/params.txt", case_dir));
    while ($fgets(line, fd) > 0) begin
      if (blank(line)) continue;
      if ($sscanf(line, "%s %d", key, value) != 2) setup_fail($sformatf("params.txt unreadable: %s", line));
      case (key)
        "seed":                case_seed = value;
        "plot_max":            case_plot_max = value;
        "sink_ready_pct":      ready_pct = value;
        "sink_stall_from":     stall_from = value;
        "sink_stall_until":    stall_until = value;
        "tready_may_fall":     tready_may_fall = value;
        "watchdog":            watchdog = value;
        "start_cfg_before":    expect_cfg_races[0] = value;
        "start_cfg_at":        expect_cfg_races[1] = value;
        "start_cfg_after":     expect_cfg_races[2] = value;
        "start_enable_at":     expect_enable_races = value;
        "start_flush_at":      expect_flush_races[0] = value;
        "start_flush_after":   expect_flush_races[1] = value;
        "flush_sweep_waiting": expect_waiting_flushes = value;
        "count_read_before":   expect_count_reads[0] = value;
        "count_read_at":       expect_count_reads[1] = value;
        "count_read_after":    expect_count_reads[2] = value;
        "flush_tlast_gap": begin
          flush_tlast_gap  = value;
          flush_tlast_race = 1;
        end
        "reset_at":            reset_at = value;
        "flush_pass_end_min":  expect_pass_end_flushes = value;
        "flush_end_clear_min": expect_flush_end_clears = value;
        default:               ;
      endcase
    end
    $fclose(fd);
    if (case_plot_max != PLOT_MAX)
      setup_fail($sformatf("case needs PLOT_MAX %0d, testbench built for %0d", case_plot_max, PLOT_MAX));
  endtask

  task automatic load_input();
    int       fd;
    int       line_no;
    int       hold;
    string    line;
    in_beat_t b;
    int       last;
    fd = $fopen({case_dir, "/rec_in.txt"}, "r");
    if (fd == 0) setup_fail($sformatf("cannot open %s/rec_in.txt", case_dir));
    line_no = 0;
    hold = -1;
    while ($fgets(line, fd) > 0) begin
      line_no++;
      if (blank(line)) continue;
      if (line.getc(0) == "@") begin
        if ($sscanf(line, "@ %d", hold) != 1) setup_fail($sformatf("rec_in.txt line %0d unreadable: %s", line_no, line));
        continue;
      end
      if ($sscanf(line, "%h %d", b.data, last) != 2 || last < 0 || last > 1)
        setup_fail($sformatf("rec_in.txt line %0d unreadable: %s", line_no, line));
      b.last = last[0];
      b.hold = hold;
      b.line = line_no;
      hold = -1;
      in_q.push_back(b);
    end
    $fclose(fd);
  endtask

  // $sscanf in Verilator gives -1 once the line runs out, so optional
  // fields are found by counting words first.
  function automatic int word_count(input string line);
    int  count;
    bit  in_word;
    byte ch;
    count = 0;
    in_word = 0;
    for (int i = 0; i < line.len(); i++) begin
      ch = line.getc(i);
      if (ch == " " || ch == "\t" || ch == "\n" || ch == "\r") in_word = 0;
      else if (!in_word) begin
        in_word = 1;
        count++;
      end
    end
    return count;
  endfunction

  function automatic anchor_e parse_anchor(input string text, output int at, input int line_no);
    at = 0;
    if (text == "end") return ANCHOR_END;
    if (text.len() > 1 && (text.getc(0) == "r" || text.getc(0) == "c")) begin
      at = text.substr(1, text.len() - 1).atoi();
      return text.getc(0) == "r" ? ANCHOR_RECORDS : ANCHOR_CYCLE;
    end
    setup_fail($sformatf("apb.txt line %0d: unknown anchor %s", line_no, text));
    return ANCHOR_END;
  endfunction

  task automatic load_apb();
    int       fd;
    int       line_no;
    int       fields;
    int       err;
    string    line;
    string    kind;
    string    anchor;
    apb_cmd_t c;
    fd = $fopen({case_dir, "/apb.txt"}, "r");
    if (fd == 0) setup_fail($sformatf("cannot open %s/apb.txt", case_dir));
    line_no = 0;
    while ($fgets(line, fd) > 0) begin
      line_no++;
      if (blank(line)) continue;
      c = '{write: 0, pin: 0, anchor: ANCHOR_END, at: 0, addr: '0, data: '0, mask: '1, err: 0,
            line: line_no};
      err = 0;
      fields = word_count(line);
      kind = "?";
      if (fields == 3) void'($sscanf(line, "%s %s %h", kind, anchor, c.data));
      else if (fields == 5) void'($sscanf(line, "%s %s %h %h %h", kind, anchor, c.addr, c.data, c.mask));
      else if (fields == 6) void'($sscanf(line, "%s %s %h %h %h %d", kind, anchor, c.addr, c.data, c.mask, err));
      if (kind == "W" && fields == 5) begin
        c.write = 1;
        err = int'(c.mask);
        c.mask = '1;
      end else if (kind == "I" && fields == 3) begin
        c.pin = 1;
      end else if (kind != "R" || fields < 5) begin
        setup_fail($sformatf("apb.txt line %0d unreadable: %s", line_no, line));
      end
      if (err < 0 || err > 1) setup_fail($sformatf("apb.txt line %0d: pslverr %0d", line_no, err));
      c.err = err[0];
      c.anchor = parse_anchor(anchor, c.at, line_no);
      apb_q.push_back(c);
    end
    $fclose(fd);
  endtask

  task automatic load_expected();
    int          fd;
    int          line_no;
    int          last;
    string       line;
    logic [63:0] data;
    fd = $fopen({case_dir, "/plot_exp.txt"}, "r");
    if (fd == 0) setup_fail($sformatf("cannot open %s/plot_exp.txt", case_dir));
    line_no = 0;
    while ($fgets(line, fd) > 0) begin
      line_no++;
      if (blank(line)) continue;
      if ($sscanf(line, "%h %d", data, last) != 2)
        setup_fail($sformatf("plot_exp.txt line %0d unreadable: %s", line_no, line));
      if (last != (exp_beats.size() % REC_BEATS == REC_BEATS - 1))
        setup_fail($sformatf("plot_exp.txt line %0d: tlast %0d off the record framing", line_no, last));
      exp_beats.push_back(data);
      exp_lines.push_back(line_no);
    end
    $fclose(fd);
    if (exp_beats.size() % REC_BEATS != 0)
      setup_fail($sformatf("plot_exp.txt holds %0d beats, not whole records", exp_beats.size()));
    exp_records = exp_beats.size() / REC_BEATS;
  endtask

  // ===========================================================================
  // Port idling and run state
  // ===========================================================================
  task automatic idle_ports();
    s_axis_tvalid = 1'b0;
    s_axis_tdata  = '0;
    s_axis_tlast  = 1'b0;
    psel          = 1'b0;
    penable       = 1'b0;
    pwrite        = 1'b0;
    paddr         = '0;
    pwdata        = '0;
    pstrb         = '0;
  endtask

  task automatic clear_run_state();
    input_done       = 0;
    apb_done         = 0;
    input_timed      = 0;
    apb_timed        = 0;
    hung             = 0;
    in_pos           = 0;
    beats_accepted   = 0;
    records_accepted = 0;
    record_beat      = 0;
    apb_pos          = 0;
    apb_line         = 0;
    accesses_done    = 0;
    out_records      = 0;
    out_count        = 0;
    base_cycle       = run_cycle;
    last_progress    = cycle;
  endtask

  // ===========================================================================
  // Input driver
  // ===========================================================================
  // Drivers assign with blocking statements on the falling edge, and the
  // monitors sample on the rising edge.
  function automatic bit anchor_holds(input int record);
    for (int i = apb_pos; i < apb_q.size(); i++)
      if (apb_q[i].anchor == ANCHOR_RECORDS && apb_q[i].at <= record) return 1;
    return 0;
  endfunction

  task automatic drive_input();
    in_beat_t b;
    bit       record_start;
    record_start = 1;
    @(negedge clk);
    for (int i = 0; i < in_q.size(); i++) begin
      b = in_q[i];
      in_pos = i;
      if (record_start) begin
        while (b.hold >= 0 && run_cycle - base_cycle < b.hold) begin
          s_axis_tvalid = 1'b0;
          input_timed = 1;
          @(negedge clk);
        end
        input_timed = 0;
        while (anchor_holds(records_accepted)) begin
          s_axis_tvalid = 1'b0;
          @(negedge clk);
        end
      end
      s_axis_tvalid = 1'b1;
      s_axis_tdata  = b.data;
      s_axis_tlast  = b.last;
      @(posedge clk);
      while (!s_axis_tready) @(posedge clk);
      record_start = b.last;
      @(negedge clk);
    end
    s_axis_tvalid = 1'b0;
    s_axis_tlast  = 1'b0;
    in_pos = in_q.size();
    input_done = 1;
  endtask

  // ===========================================================================
  // APB host
  // ===========================================================================
  task automatic apb_access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output logic err);
    int waits;
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = write ? wdata : 32'h0;
    pstrb   = write ? 4'hF : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    waits = 0;
    while (!pready && waits < POLL_LIMIT) begin
      waits++;
      @(posedge clk);
    end
    if (!pready) fail($sformatf("APB %03h: no pready in %0d cycles %s", addr, POLL_LIMIT, where_text()));
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  // STATUS polls are not case accesses, so they do not feed the watchdog.
  task automatic wait_settled();
    logic [31:0] status;
    logic        err;
    longint      start;
    start = cycle;
    do begin
      apb_access(0, PLX_REG_STATUS, '0, status, err);
      if (err !== 1'b0) fail($sformatf("STATUS read gave pslverr %s", where_text()));
    end while ((status[PLX_STATUS_SWEEP] !== 1'b0 || status[PLX_STATUS_FLUSHING] !== 1'b0) &&
               cycle - start < longint'(watchdog) && !hung);
    if (status[PLX_STATUS_SWEEP] !== 1'b0 || status[PLX_STATUS_FLUSHING] !== 1'b0)
      fail($sformatf("STATUS %08h still shows a sweep or flush after %0d cycles %s", status,
                     watchdog, where_text()));
  endtask

  // The record cut by the reset test's reset costs one input error.
  function automatic logic [31:0] expected_read(input apb_cmd_t c);
    if (replay && c.addr == PLX_REG_CNT_INPUT_ERR) return c.data + 32'd1;
    return c.data;
  endfunction

  task automatic drive_apb();
    apb_cmd_t    c;
    logic [31:0] rdata;
    logic [31:0] want;
    logic        err;
    for (int i = 0; i < apb_q.size(); i++) begin
      c = apb_q[i];
      apb_line = c.line;
      case (c.anchor)
        ANCHOR_RECORDS: begin
          while (records_accepted < c.at && !input_done) @(negedge clk);
          wait_settled();
        end
        ANCHOR_CYCLE: begin
          apb_timed = 1;
          while (run_cycle - base_cycle < c.at - 1) @(negedge clk);
          apb_timed = 0;
        end
        default: begin
          while (!input_done || out_records < exp_records) @(negedge clk);
          wait_settled();
        end
      endcase
      // irq is registered, so it follows IRQ_STATUS and IRQ_ENABLE one cycle late
      if (c.pin) begin
        @(posedge clk);
        @(negedge clk);
        if (irq !== c.data[0])
          fail($sformatf("irq pin: expected %0d, seen %b %s", c.data[0], irq, where_text()));
        accesses_done++;
        apb_pos = i + 1;
        continue;
      end

      apb_access(c.write, c.addr, c.data, rdata, err);
      want = expected_read(c);
      if (c.write && err !== c.err)
        fail($sformatf("APB write %03h <= %08h: pslverr expected %0d, seen %0d %s", c.addr, c.data,
                       c.err, err, where_text()));
      if (!c.write && (err !== c.err || (rdata & c.mask) !== (want & c.mask)))
        fail($sformatf("APB read %03h: expected %08h mask %08h pslverr %0d, seen %08h pslverr %0d %s",
                       c.addr, want, c.mask, c.err, rdata, err, where_text()));
      accesses_done++;
      apb_pos = i + 1;
    end
    apb_done = 1;
  endtask

  // ===========================================================================
  // Plot sink
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n || !active) begin
      m_axis_tready <= 1'b0;
    end else begin
      rng_state = next_random(rng_state);
      m_axis_tready <= !stall_now() && (rng_state % 100) < 64'(ready_pct);
    end
  end

  function automatic bit stall_now();
    int now;
    now = run_cycle - base_cycle + 1;
    return stall_from >= 0 && now >= stall_from && now <= stall_until;
  endfunction

  // ===========================================================================
  // Input monitor
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      tready_seen = 0;
    end else begin
      if (s_axis_tvalid && !s_axis_tready && tready_seen && active) tready_low++;
      if (s_axis_tready) tready_seen = 1;
      if (s_axis_tvalid && s_axis_tready && active) begin
        beats_accepted++;
        record_beat++;
        last_progress = cycle;
        if (s_axis_tlast) begin
          records_accepted++;
          record_beat = 0;
        end
      end
    end
  end

  // ===========================================================================
  // Plot scoreboard
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      out_count = 0;
    end else if (m_axis_tvalid && m_axis_tready) begin
      last_progress = cycle;
      if (out_count < REC_BEATS) begin
        out_beats[out_count] = m_axis_tdata;
        out_lasts[out_count] = m_axis_tlast;
      end
      out_count++;
      if (m_axis_tlast || out_count == REC_BEATS) begin
        check_plot();
        out_count = 0;
      end
    end
  end

  function automatic void check_plot();
    plot_rec_t expected;
    plot_rec_t seen;
    string     diff;
    int        first;
    foreach (seen[i]) seen[i] = i < out_count ? out_beats[i] : 64'h0;
    if (!active) begin
      fail($sformatf("plot record outside a test: %s", plot_text(seen)));
      return;
    end
    if (out_records >= exp_records) begin
      fail($sformatf("extra plot record %0d after %0d expected: %s %s", out_records + 1, exp_records,
                     plot_text(seen), where_text()));
      out_records++;
      return;
    end
    first = out_records * REC_BEATS;
    foreach (expected[i]) expected[i] = exp_beats[first+i];
    if (out_count != REC_BEATS)
      fail($sformatf("plot record %0d (plot_exp line %0d): tlast on beat %0d of %0d %s", out_records,
                     exp_lines[first], out_count - 1, REC_BEATS, where_text()));
    else if (!out_lasts[REC_BEATS-1])
      fail($sformatf("plot record %0d (plot_exp line %0d): no tlast on the last beat %s", out_records,
                     exp_lines[first], where_text()));
    diff = plot_diff(expected, seen);
    if (diff != "")
      fail($sformatf("plot record %0d (plot_exp line %0d) differs:%s; expected %s; seen %s %s",
                     out_records, exp_lines[first], diff, plot_text(expected), plot_text(seen),
                     where_text()));
    out_records++;
  endfunction

  // ===========================================================================
  // Sweep start anchor
  // ===========================================================================
  // The register shadow follows the writes seen at the port, so that the
  // configuration sampled at a start is checked against the values before
  // the write of that cycle without trusting the register unit.
  int start_count;
  int start_cfg_races[3];
  int start_enable_races;
  int expect_cfg_races[3];
  int expect_enable_races;
  int start_flush_races[2];
  int expect_flush_races[2];
  int waiting_flushes;
  int expect_waiting_flushes;
  int pass_end_flushes;
  int expect_pass_end_flushes;
  int flush_end_clears;
  int expect_flush_end_clears;

`ifndef PK_GATE
  localparam int CFG_W = 2 + 4 + 16 + 8 + 8 + 8 + 5;

  logic             write_taken;
  logic             cfg_write;
  logic             enable_write;
  logic [CFG_W-1:0] shadow_cfg;
  logic             shadow_enable;
  logic [CFG_W-1:0] sampled_cfg;
  logic             sweep_start;
  logic             flush_write;
  logic             pass_end;
  logic             flush_start;
  logic             flush_end;
  logic             done_clear;
  logic             write_before;
  logic             start_before;

  assign write_taken  = psel && penable && pready && pwrite && !pslverr;
  assign cfg_write    = write_taken && paddr >= PLX_REG_GAP_R && paddr <= PLX_REG_MIN_SWEEPS;
  assign enable_write = write_taken && paddr == PLX_REG_CTRL && pwdata[PLX_CTRL_ENABLE] != shadow_enable;
  assign flush_write  = write_taken && paddr == PLX_REG_CTRL && pwdata[PLX_CTRL_FLUSH];
  assign sweep_start  = dut.u_in.u_seq.u_start_probe.start;
  assign pass_end     = dut.u_in.u_seq.u_start_probe.pass_end;
  assign flush_start  = dut.u_in.u_seq.u_start_probe.flush;
  assign flush_end    = dut.u_in.u_seq.u_start_probe.flush_end;
  assign done_clear   = write_taken && paddr == PLX_REG_IRQ_STATUS && pwdata[PLX_IRQ_FLUSH_DONE];
  assign sampled_cfg  = {
    dut.u_in.u_seq.u_start_probe.gap_r,
    dut.u_in.u_seq.u_start_probe.gap_az,
    dut.u_in.u_seq.u_start_probe.split_drop,
    dut.u_in.u_seq.u_start_probe.ext_r,
    dut.u_in.u_seq.u_start_probe.ext_az,
    dut.u_in.u_seq.u_start_probe.min_cells,
    dut.u_in.u_seq.u_start_probe.min_sweeps
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_cfg    <= {PLX_RST_GAP_R, PLX_RST_GAP_AZ, PLX_RST_SPLIT_DROP, PLX_RST_EXT_R, PLX_RST_EXT_AZ,
                        PLX_RST_MIN_CELLS, PLX_RST_MIN_SWEEPS};
      shadow_enable <= 1'b0;
    end else if (write_taken) begin
      case (paddr)
        PLX_REG_CTRL:       shadow_enable <= pwdata[PLX_CTRL_ENABLE];
        PLX_REG_GAP_R:      shadow_cfg[50:49] <= pwdata[1:0];
        PLX_REG_GAP_AZ:     shadow_cfg[48:45] <= pwdata[3:0];
        PLX_REG_SPLIT_DROP: shadow_cfg[44:29] <= pwdata[15:0];
        PLX_REG_EXT_R:      shadow_cfg[28:21] <= pwdata[7:0];
        PLX_REG_EXT_AZ:     shadow_cfg[20:13] <= pwdata[7:0];
        PLX_REG_MIN_CELLS:  shadow_cfg[12:5] <= pwdata[7:0];
        PLX_REG_MIN_SWEEPS: shadow_cfg[4:0] <= pwdata[4:0];
        default:            ;
      endcase
    end
  end

  a_start_config :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_start |=> sampled_cfg == $past(shadow_cfg) && dut.u_in.u_seq.u_start_probe.enabled == $past(shadow_enable))
  else fail($sformatf("sweep start: configuration %h enable %0d sampled, %h enable %0d before the write %s",
                      sampled_cfg, dut.u_in.u_seq.u_start_probe.enabled, $past(shadow_cfg),
                      $past(shadow_enable), where_text()));

  // A FLUSH write is owed from the next cycle until a flush starts, and no
  // sweep may start meanwhile. In its own cycle a start is allowed, except
  // as a pass ends. A write while a flush runs has no effect unless it meets
  // the flush's end, so it owes nothing.
  logic flush_owed;
  logic flush_running;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) flush_running <= 1'b0;
    else if (flush_end) flush_running <= 1'b0;
    else if (flush_start) flush_running <= 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) flush_owed <= 1'b0;
    else if (flush_start) flush_owed <= 1'b0;
    else if (flush_write && !(flush_running && !flush_end)) flush_owed <= 1'b1;
  end

  a_flush_first :
  assert property (@(posedge clk) disable iff (!rst_n) (pass_end && flush_write || flush_owed) |-> !sweep_start)
  else fail($sformatf("a sweep started after a FLUSH write and before its flush %s", where_text()));

  a_irq_clear_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush_end && done_clear |=> dut.u_csr.irq_status[PLX_IRQ_FLUSH_DONE])
  else fail($sformatf("FLUSH_DONE cleared by a write in the cycle a flush ended %s", where_text()));

  // Writes one cycle before, in and one cycle after each start
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_before <= 1'b0;
      start_before <= 1'b0;
    end else begin
      write_before <= cfg_write;
      start_before <= sweep_start;
      if (active) begin
        if (sweep_start) start_count++;
        if (sweep_start && write_before) begin
          start_cfg_races[0]++;
          $display("START run cycle %0d: configuration write in the cycle before", run_cycle - base_cycle);
        end
        if (sweep_start && cfg_write) begin
          start_cfg_races[1]++;
          $display("START run cycle %0d: configuration write %03h in the start cycle", run_cycle - base_cycle,
                   paddr);
        end
        if (start_before && cfg_write) begin
          start_cfg_races[2]++;
          $display("START run cycle %0d: configuration write %03h in the cycle after", run_cycle - base_cycle - 1,
                   paddr);
        end
        if (sweep_start && flush_write) begin
          start_flush_races[0]++;
          $display("START run cycle %0d: FLUSH write in the start cycle", run_cycle - base_cycle);
        end
        if (start_before && flush_write) begin
          start_flush_races[1]++;
          $display("START run cycle %0d: FLUSH write in the cycle after", run_cycle - base_cycle - 1);
        end
        if (flush_start && dut.u_in.u_seq.u_start_probe.waiting) begin
          waiting_flushes++;
          $display("START run cycle %0d: flush started with a sweep waiting", run_cycle - base_cycle);
        end
        if (pass_end && flush_write && dut.u_in.u_seq.u_start_probe.waiting) begin
          pass_end_flushes++;
          $display("START run cycle %0d: FLUSH written as a pass ended with a sweep waiting",
                   run_cycle - base_cycle);
        end
        if (flush_end && done_clear) begin
          flush_end_clears++;
          $display("START run cycle %0d: FLUSH_DONE cleared as a flush ended", run_cycle - base_cycle);
        end
        if (sweep_start && enable_write) begin
          start_enable_races++;
          $display("START run cycle %0d: ENABLE written to %0d in the start cycle", run_cycle - base_cycle,
                   pwdata[PLX_CTRL_ENABLE]);
        end
      end
    end
  end
`endif

  // ===========================================================================
  // Counter reads and queue frees against their events
  // ===========================================================================
  // Both are placed from the ports alone. An input counter increments two
  // cycles after the tlast beat of its record, and CNT_REPORTED in the cycle
  // of the m_axis_tlast beat. A FLUSH write may have its access cycle from
  // one cycle before an m_axis_tlast beat (gap -1) to two cycles after it.
  localparam int COUNT_LAG = 2;

  int                 count_reads[3];
  int                 expect_count_reads[3];
  int                 flush_tlast_gap;
  bit                 flush_tlast_race;
  int                 flush_tlast_races;
  logic [COUNT_LAG:0] in_last_seen;
  logic [2:0]         out_last_seen;
  logic               read_setup;
  logic               input_count_read;
  logic               port_flush_write;
  logic               port_flush_write_d1;
  logic               out_last;

  assign read_setup       = psel && !penable && !pwrite;
  assign input_count_read = read_setup && (paddr == PLX_REG_CNT_RECORDS || paddr == PLX_REG_CNT_SWEEPS ||
                                           paddr == PLX_REG_CNT_INPUT_ERR);
  assign port_flush_write = psel && penable && pready && pwrite && !pslverr && paddr == PLX_REG_CTRL &&
                            pwdata[PLX_CTRL_FLUSH];

  assign out_last = m_axis_tvalid && m_axis_tready && m_axis_tlast;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_last_seen        <= '0;
      out_last_seen       <= '0;
      port_flush_write_d1 <= 1'b0;
    end else begin
      in_last_seen        <= {in_last_seen[COUNT_LAG-1:0], s_axis_tvalid && s_axis_tready && s_axis_tlast};
      out_last_seen       <= {out_last_seen[1:0], out_last};
      port_flush_write_d1 <= port_flush_write;
      if (active) begin
        for (int gap = 0; gap < 3; gap++) begin
          if (input_count_read && in_last_seen[COUNT_LAG+gap-2]) begin
            count_reads[gap]++;
            $display("COUNT run cycle %0d: read of %03h at offset %0d from its increment", run_cycle - base_cycle,
                     paddr, gap - 1);
          end
        end
        if (read_setup && paddr == PLX_REG_CNT_REPORTED && m_axis_tvalid && m_axis_tready && m_axis_tlast) begin
          count_reads[1]++;
          $display("COUNT run cycle %0d: read of CNT_REPORTED in the cycle of its increment",
                   run_cycle - base_cycle);
        end
        if (flush_tlast_race && (flush_tlast_gap < 0 ? port_flush_write_d1 && out_last :
                                 port_flush_write && (flush_tlast_gap == 0 ? out_last :
                                                                             out_last_seen[flush_tlast_gap-1]))) begin
          flush_tlast_races++;
          $display("COUNT run cycle %0d: FLUSH written at gap %0d after an m_axis_tlast beat",
                   run_cycle - base_cycle, flush_tlast_gap);
        end
      end
    end
  end

  task automatic check_count_races();
    string names[3] = '{"before", "in", "after"};
    $display("COUNT counter reads before/in/after an increment %0d %0d %0d, FLUSH writes at the tlast gap %0d",
             count_reads[0], count_reads[1], count_reads[2], flush_tlast_races);
    if (test_name != "case") return;
    foreach (names[i])
      if (expect_count_reads[i] >= 0 && count_reads[i] != expect_count_reads[i])
        fail($sformatf("%0d counter reads %s the cycle of an increment, the case places %0d", count_reads[i],
                       names[i], expect_count_reads[i]));
    if (flush_tlast_race && flush_tlast_races != 1)
      fail($sformatf("%0d FLUSH writes %0d cycles after an m_axis_tlast beat, the case places 1",
                     flush_tlast_races, flush_tlast_gap));
  endtask

  task automatic check_start_races();
    string names[3] = '{"before", "at", "after"};
    $display("START %0d sweep starts, configuration writes before/at/after a start %0d %0d %0d", start_count,
             start_cfg_races[0], start_cfg_races[1], start_cfg_races[2]);
    $display("START ENABLE writes at a start %0d, FLUSH writes at a pass end %0d, FLUSH_DONE clears at a flush end %0d",
             start_enable_races, pass_end_flushes, flush_end_clears);
    $display("START FLUSH writes at/after a start %0d %0d, flushes started with a sweep waiting %0d",
             start_flush_races[0], start_flush_races[1], waiting_flushes);
    if (test_name != "case") return;
    foreach (names[i])
      if (expect_cfg_races[i] >= 0 && start_cfg_races[i] != expect_cfg_races[i])
        fail($sformatf("%0d configuration writes %s a sweep start, the case places %0d", start_cfg_races[i],
                       names[i], expect_cfg_races[i]));
    foreach (expect_flush_races[i])
      if (expect_flush_races[i] >= 0 && start_flush_races[i] != expect_flush_races[i])
        fail($sformatf("%0d FLUSH writes %s a sweep start, the case places %0d", start_flush_races[i],
                       names[i+1], expect_flush_races[i]));
    if (expect_waiting_flushes >= 0 && waiting_flushes != expect_waiting_flushes)
      fail($sformatf("%0d flushes started with a sweep waiting, the case places %0d", waiting_flushes,
                     expect_waiting_flushes));
    if (expect_enable_races >= 0 && start_enable_races != expect_enable_races)
      fail($sformatf("%0d ENABLE writes in a sweep start cycle, the case places %0d", start_enable_races,
                     expect_enable_races));
    if (pass_end_flushes < expect_pass_end_flushes)
      fail($sformatf("%0d FLUSH writes met the end of a pass, the case needs %0d", pass_end_flushes,
                     expect_pass_end_flushes));
    if (flush_end_clears < expect_flush_end_clears)
      fail($sformatf("%0d FLUSH_DONE clears met the end of a flush, the case needs %0d", flush_end_clears,
                     expect_flush_end_clears));
  endtask

  // ===========================================================================
  // Watchdog and cycle limit
  // ===========================================================================
  // Cycles in which the testbench itself holds traffic back count as
  // progress, and so does every completed case access.
  int accesses_seen;

  always @(posedge clk) begin
    if (!active || !rst_n || input_timed || apb_timed || stall_now() || accesses_done != accesses_seen) begin
      accesses_seen = accesses_done;
      last_progress = cycle;
    end else if (!hung && cycle - last_progress > longint'(watchdog)) begin
      hung = 1;
      fail($sformatf("watchdog: %0d cycles without progress, %0d of %0d beats in, %0d of %0d plots out %s",
                     watchdog, beats_accepted, in_q.size(), out_records, exp_records, where_text()));
    end
    if (cycle == max_cycles) begin
      $display("TB FAIL test=%s case=%s seed=%0d cycle limit %0d reached", test_name,
               base_name(case_dir), seed, max_cycles);
      $fatal(1, "cycle limit");
    end
  end

  // ===========================================================================
  // One pass over the case
  // ===========================================================================
  task automatic run_case();
    longint quiet_end;
    clear_run_state();
    active = 1;
    fork
      begin
        fork
          drive_input();
          drive_apb();
        join
        while (out_records < exp_records) @(posedge clk);
      end
      wait (hung);
    join_any
    disable fork;
    @(negedge clk);
    idle_ports();
    quiet_end = cycle + QUIET_CYCLES;
    while (cycle < quiet_end && !hung) @(posedge clk);
    end_checks();
  endtask

  task automatic end_checks();
    if (beats_accepted != in_q.size())
      fail($sformatf("end: %0d of %0d input beats accepted", beats_accepted, in_q.size()));
    if (!apb_done) fail($sformatf("end: APB stopped at apb.txt line %0d", apb_line));
    if (out_records < exp_records)
      fail($sformatf("end: %0d of %0d plot records seen, first missing (plot_exp line %0d): %s",
                     out_records, exp_records, exp_lines[out_records*REC_BEATS],
                     plot_text(expected_plot(out_records))));
    if (out_count != 0) fail($sformatf("end: plot record cut after %0d beats", out_count));
    $display("INPUT s_axis_tready low for %0d cycles with s_axis_tvalid high (may fall: %0d)", tready_low,
             tready_may_fall);
    if (tready_low != 0 && tready_may_fall == 0)
      fail($sformatf("s_axis_tready fell for %0d cycles with a beat offered", tready_low));
    check_start_races();
    check_count_races();
  endtask

  function automatic plot_rec_t expected_plot(input int index);
    plot_rec_t rec;
    foreach (rec[i]) rec[i] = exp_beats[index*REC_BEATS+i];
    return rec;
  endfunction

  // ===========================================================================
  // Outputs across a fall of rst_n
  // ===========================================================================
  // rst_n may fall anywhere in a cycle, and every output must hold its value
  // until the next rising edge. The inputs stay as they were until after
  // that edge, so any change is the block's own. The outputs are read at the
  // edge, before its own updates.
  logic [OUTPUTS_W-1:0] port_outputs;
  logic [OUTPUTS_W-1:0] fall_outputs;
  bit                   clock_running = 0;
  int                   reset_falls = 0;

  assign port_outputs = {s_axis_tready, prdata, pready, pslverr, m_axis_tvalid, m_axis_tdata, m_axis_tlast, irq};

  always @(posedge clk) clock_running = 1;

  always @(negedge rst_n) begin
    if (clock_running) begin
      fall_outputs = port_outputs;
      reset_falls++;
      @(posedge clk);
      if (port_outputs !== fall_outputs)
        fail($sformatf("reset: outputs changed between the fall of rst_n and the next edge, bits %h %s",
                       port_outputs ^ fall_outputs, where_text()));
    end
  end

  // ===========================================================================
  // Reset in mid-traffic
  // ===========================================================================
  // Reset falls once reset_at records are in, RESET_OFFSET after a falling
  // edge, while a beat that is not the first of its record is offered with
  // s_axis_tready high. The rest of that record is offered from the first
  // cycle after release, as the upstream block would, with an ID read timed
  // to complete in the same cycle. The case then runs again from its start.
  localparam int RESET_OFFSET = 3;

  task automatic place_reset();
    wait (records_accepted >= reset_at && record_beat > 0);
    do begin
      @(negedge clk);
      #RESET_OFFSET;
    end while (!(s_axis_tvalid && s_axis_tready && record_beat > 0));
  endtask

  // The block keeps taking transfers for two edges after rst_n falls, so the
  // inputs wind down as a source that follows the protocol would. They stay
  // as they were until the next edge. A beat or an access that completed
  // there is then dropped, an access in its setup phase moves on to its
  // access phase, and every input goes idle once the block is in reset.
  task automatic wind_down();
    bit beat_taken;
    bit access_done;
    @(posedge clk);
    beat_taken  = s_axis_tvalid && s_axis_tready;
    access_done = psel && penable && pready;
    @(negedge clk);
    if (beat_taken) s_axis_tvalid = 1'b0;
    if (access_done) begin
      psel    = 1'b0;
      penable = 1'b0;
    end else if (psel) begin
      penable = 1'b1;
    end
    @(posedge clk);
    @(negedge clk);
  endtask

  task automatic reset_mid_traffic();
    in_beat_t    fragment[$];
    logic [31:0] rdata;
    logic        err;
    int          ready_cycle;
    int          pready_cycle;

    fork
      run_case();
      place_reset();
    join_any
    disable fork;
    if (records_accepted < reset_at || record_beat == 0)
      setup_fail($sformatf("the case ended before reset point %0d", reset_at));
    rst_n = 1'b0;
    $display("RESET asserted in cycle %0d after %0d records, %0d beats into a record, %0d plots out, m_axis_tvalid %0d",
             cycle, records_accepted, record_beat, out_records, m_axis_tvalid);
    for (int i = beats_accepted; i < in_q.size(); i++) begin
      fragment.push_back(in_q[i]);
      if (in_q[i].last) break;
    end
    active = 0;
    wind_down();
    idle_ports();
    repeat (RESET_CYCLES) @(posedge clk);

    @(negedge clk);
    s_axis_tvalid = 1'b1;
    s_axis_tdata  = fragment[0].data;
    s_axis_tlast  = fragment[0].last;
    @(posedge clk);
    rst_n <= 1'b1;

    ready_cycle  = -1;
    pready_cycle = -1;
    for (int beat = 0; beat < fragment.size() || pready_cycle < 0;) begin
      @(negedge clk);
      if (run_cycle == READY_LAG - 1 && pready_cycle < 0) begin
        psel    = 1'b1;
        penable = 1'b0;
        pwrite  = 1'b0;
        paddr   = PLX_REG_ID;
      end else if (psel && pready_cycle < 0) begin
        penable = 1'b1;
      end else begin
        psel    = 1'b0;
        penable = 1'b0;
      end
      if (beat < fragment.size()) begin
        s_axis_tdata = fragment[beat].data;
        s_axis_tlast = fragment[beat].last;
      end else begin
        s_axis_tvalid = 1'b0;
      end
      @(posedge clk);
      if (psel && penable && pready && pready_cycle < 0) begin
        pready_cycle = run_cycle;
        if (prdata !== PLX_ID_VALUE || pslverr !== 1'b0)
          fail($sformatf("reset: ID read in the first ready cycle gave %08h pslverr %0d", prdata, pslverr));
      end
      if (s_axis_tvalid && s_axis_tready) begin
        if (ready_cycle < 0) ready_cycle = run_cycle;
        beat++;
      end
      if (run_cycle > 1000) begin
        fail("reset: no s_axis_tready or pready within 1000 cycles of release");
        break;
      end
    end
    @(negedge clk);
    idle_ports();
    $display("RESET first pready in cycle %0d, first s_axis_tready in cycle %0d after release",
             pready_cycle, ready_cycle);
    if (pready_cycle != READY_LAG || ready_cycle != READY_LAG)
      fail($sformatf("reset: pready in cycle %0d and s_axis_tready in cycle %0d, both expected in cycle %0d",
                     pready_cycle, ready_cycle, READY_LAG));

    repeat (4) @(posedge clk);
    check_read(PLX_REG_CNT_INPUT_ERR, 32'd1, "the cut record");
    check_read(PLX_REG_CNT_RECORDS, 32'd0, "the cut record");
    check_read(PLX_REG_STATUS, 32'd0, "the cut record");
    check_read(PLX_REG_IRQ_STATUS, 32'(1) << PLX_IRQ_INPUT_ERR, "the cut record");
    apb_access(1, PLX_REG_IRQ_STATUS, 32'(1) << PLX_IRQ_INPUT_ERR, rdata, err);
    check_read(PLX_REG_IRQ_STATUS, 32'd0, "clearing INPUT_ERR");

    replay = 1;
    run_case();
  endtask

  task automatic check_read(input logic [11:0] addr, input logic [31:0] want, input string after);
    logic [31:0] rdata;
    logic        err;
    apb_access(0, addr, '0, rdata, err);
    if (rdata !== want || err !== 1'b0)
      fail($sformatf("reset: register %03h after %s reads %08h pslverr %0d, expected %08h", addr, after,
                     rdata, err, want));
  endtask

  // ===========================================================================
  // Sequencing
  // ===========================================================================
  initial begin
    string verdict;

    // a falling edge at power-on, so that asynchronous resets act at once
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    cycle         = 0;
    errors        = 0;
    first_error   = "";
    active        = 0;
    replay        = 0;
    tready_low    = 0;
    accesses_seen = 0;
    idle_ports();
    if (!$value$plusargs("test=%s", test_name)) test_name = "case";
    if (!$value$plusargs("case=%s", case_dir)) setup_fail("no +case=DIR given");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 64'd20_000_000;
    if (!$value$plusargs("max_errors=%d", max_errors)) max_errors = 20;
    load_params();
    load_input();
    load_apb();
    load_expected();
    if (!$value$plusargs("reset_at=%d", reset_at) && reset_at < 0)
      reset_at = (in_q.size() / 3 + 1) / 2;
    void'($value$plusargs("watchdog=%d", watchdog));
    void'($value$plusargs("sink_ready_pct=%d", ready_pct));
    rng_state = {32'h9E37_79B9 ^ seed, 32'h7F4A_7C15 ^ case_seed} | 64'h1;

    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;

    case (test_name)
      "case":  run_case();
      "reset": reset_mid_traffic();
      default: setup_fail($sformatf("unknown +test=%s", test_name));
    endcase
    active = 0;

    verdict = errors == 0 ? "PASS" : "FAIL";
    $display("TB %s test=%s case=%s seed=%0d plot_max=%0d cycles=%0d beats=%0d/%0d plots=%0d/%0d accesses=%0d/%0d tready_low=%0d errors=%0d",
             verdict, test_name, base_name(case_dir), seed, PLOT_MAX, cycle, beats_accepted,
             in_q.size(), out_records, exp_records, accesses_done, apb_q.size(), tready_low, errors);
    if (test_name == "reset" && reset_falls == 0) setup_fail("no fall of rst_n was checked");
    if (errors != 0) $fatal(1, "test failed");
    $finish;
  end

endmodule
