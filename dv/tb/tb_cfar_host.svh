// =============================================================================
// tb_cfar_host.svh : detector case files, input driver and APB host
// =============================================================================
// The including module declares the detector's input and APB signals under
// their port names, beat_trig, trig_pulse, hung and last_seen, and the
// functions fail(), setup_fail() and context_text().

  // ===========================================================================
  // Driver state
  // ===========================================================================
  stim_cmd_t  stim_q[$];
  apb_cmd_t   apb_q[$];
  int         stim_line;
  int         apb_line;
  bit         stim_end;
  bit         apb_end;
  string      stim_barrier[$];
  string      apb_barrier[$];

  // Set to return the APB bus to idle for a cycle after every access
  bit         apb_release = 1'b0;

  // ===========================================================================
  // Case file reading
  // ===========================================================================
  function automatic int open_case_file(input string path);
    int fd;
    fd = $fopen(path, "r");
    if (fd == 0) setup_fail($sformatf("cannot open %s", path));
    return fd;
  endfunction

  // Next line that is neither blank nor a comment, 0 at the end of the file
  function automatic bit next_line(input int fd, inout int line_no, output string line);
    while ($fgets(line, fd) > 0) begin
      line_no++;
      if (line.len() != 0 && line.getc(0) != "#" && line.getc(0) != "\n") return 1;
    end
    return 0;
  endfunction

  task automatic load_stim(input string path);
    int        fd;
    int        line_no;
    string     line;
    stim_cmd_t c;
    fd = open_case_file(path);
    line_no = 0;
    while (next_line(fd, line_no, line)) begin
      c = '{kind: line.getc(0), user: 0, last: 0, trig: 0, data: '0, count: 0, label: "", line: line_no};
      case (c.kind)
        "S": if ($sscanf(line, "S %d %d %d %h", c.user, c.last, c.trig, c.data) != 4) c.kind = "?";
        "G", "D": if ($sscanf(line.substr(1, line.len() - 1), "%d", c.count) != 1) c.kind = "?";
        "B": if ($sscanf(line, "B %s", c.label) != 1) c.kind = "?";
        "T", "E": ;
        default: c.kind = "?";
      endcase
      if (c.kind == "?") setup_fail($sformatf("%s line %0d unreadable: %s", path, line_no, line));
      stim_q.push_back(c);
    end
    $fclose(fd);
  endtask

  task automatic load_apb(input string path);
    int       fd;
    int       line_no;
    string    line;
    apb_cmd_t c;
    fd = open_case_file(path);
    line_no = 0;
    while (next_line(fd, line_no, line)) begin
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
      if (c.kind == "?") setup_fail($sformatf("%s line %0d unreadable: %s", path, line_no, line));
      apb_q.push_back(c);
    end
    $fclose(fd);
  endtask

  // ===========================================================================
  // Barriers and waits shared by both command threads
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

  task automatic idle_ports();
    s_axis_tvalid = 1'b0;
    s_axis_tdata  = '0;
    s_axis_tuser  = 1'b0;
    s_axis_tlast  = 1'b0;
    beat_trig     = 1'b0;
    trig_pulse    = 1'b0;
    psel          = 1'b0;
    penable       = 1'b0;
    pwrite        = 1'b0;
    paddr         = '0;
    pwdata        = '0;
    pstrb         = '0;
  endtask

  // ===========================================================================
  // Input driver
  // ===========================================================================
  // Drivers assign with blocking statements on the falling edge and sample on
  // the rising edge. Nonblocking updates of one signal from a resumed process
  // in one time step were seen to lose the later value in Verilator.
  task automatic stim_idle();
    @(negedge clk);
    s_axis_tvalid = 1'b0;
    beat_trig     = 1'b0;
    trig_pulse    = 1'b0;
  endtask

  task automatic drive_stim();
    stim_cmd_t c;
    foreach (stim_q[i]) begin
      c = stim_q[i];
      stim_line = c.line;
      case (c.kind)
        "S": begin
          @(negedge clk);
          trig_pulse    = 1'b0;
          s_axis_tvalid = 1'b1;
          s_axis_tuser  = c.user[0];
          s_axis_tlast  = c.last[0];
          s_axis_tdata  = c.data;
          beat_trig     = c.trig[0];
          @(posedge clk);
          while (!s_axis_tready) @(posedge clk);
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

  // ===========================================================================
  // APB host
  // ===========================================================================
  task automatic apb_idle();
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_access(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = write ? wdata : 32'h0;
    pstrb   = write ? strb : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    while (!pready) @(posedge clk);
    rdata = prdata;
    err   = pslverr;
    if (apb_release) apb_idle();
  endtask

  // the bus before a wait, already idle when every access releases it
  task automatic apb_settle();
    if (!apb_release) apb_idle();
  endtask

  task automatic drive_apb();
    apb_cmd_t    c;
    logic [31:0] rdata;
    logic        err;
    int          polls;
    foreach (apb_q[i]) begin
      c = apb_q[i];
      apb_line = c.line;
      case (c.kind)
        "W", "X": begin
          apb_access(1'b1, c.addr, c.data, c.strb, rdata, err);
          if (err !== c.err[0])
            fail($sformatf("APB write %03h <= %08h strobes %h: pslverr expected %0d, seen %0d %s",
                           c.addr, c.data, c.strb, c.err, err, context_text()));
        end
        "R": begin
          apb_access(1'b0, c.addr, '0, '0, rdata, err);
          if (err !== c.err[0] || (rdata & c.mask) !== (c.data & c.mask))
            fail($sformatf("APB read %03h: expected %08h mask %08h pslverr %0d, seen %08h pslverr %0d %s",
                           c.addr, c.data, c.mask, c.err, rdata, err, context_text()));
        end
        "P": begin
          polls = 0;
          do begin
            apb_access(1'b0, c.addr, '0, '0, rdata, err);
            polls += apb_release ? 3 : 2;
          end while ((rdata & c.mask) !== c.data && polls < 200000 && !hung);
          if ((rdata & c.mask) !== c.data)
            fail($sformatf("APB poll %03h mask %08h for %08h: last read %08h after 200000 cycles %s",
                           c.addr, c.mask, c.data, rdata, context_text()));
        end
        "I": begin
          apb_settle();
          repeat (c.count) @(posedge clk);
        end
        "B": begin
          apb_settle();
          barrier(0, c.label, c.line);
        end
        "D": begin
          apb_settle();
          wait_group(c.count);
        end
        "E": break;
        default: ;
      endcase
    end
    apb_settle();
    apb_end = 1;
  endtask
