// =============================================================================
// tb_pk_plx_in.sv : input unit against the model's item stream
// =============================================================================

module tb;

  localparam int PLOT_MAX = 8;
  localparam logic [1:0] KIND_START = 2'd0;
  localparam logic [1:0] KIND_DET = 2'd1;
  localparam logic [1:0] KIND_END = 2'd2;
  localparam int TIMEOUT = 200000;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic        clk = 1'b0;
  logic        rst_n = 1'b1;
  logic        s_axis_tvalid = 1'b0;
  logic        s_axis_tready;
  logic [63:0] s_axis_tdata = '0;
  logic        s_axis_tlast = 1'b0;
  logic        csr_enable = 1'b0;
  logic        csr_flush_req = 1'b0;
  logic [ 1:0] csr_gap_r = 2'd1;
  logic        in_valid;
  logic        run_in_ready = 1'b0;
  logic [ 1:0] in_kind;
  logic [11:0] in_range;
  logic [15:0] in_level;
  logic [15:0] in_weight;
  logic        in_incomplete;
  logic [15:0] in_sw_seq;
  logic [15:0] in_sw_az;
  logic [63:0] in_sw_time;
  logic [15:0] in_sw_elapsed;
  logic [ 1:0] in_cfg_gap_r;
  logic [ 3:0] in_cfg_gap_az;
  logic [15:0] in_cfg_split_drop;
  logic [ 7:0] in_cfg_ext_r;
  logic [ 7:0] in_cfg_ext_az;
  logic [ 7:0] in_cfg_min_cells;
  logic [ 4:0] in_cfg_min_sweeps;
  logic        in_enabled;
  logic        in_sweep;
  logic        in_discard;
  logic        in_flush;
  logic        asc_flush_done = 1'b0;
  logic        asc_pass_done = 1'b0;
  logic        in_rec_ok;
  logic        in_rec_err;
  logic        in_sweep_end;

  pk_plx_in #(
      .PLOT_MAX(PLOT_MAX)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_tvalid    (s_axis_tvalid),
      .s_axis_tready    (s_axis_tready),
      .s_axis_tdata     (s_axis_tdata),
      .s_axis_tlast     (s_axis_tlast),
      .csr_enable       (csr_enable),
      .csr_flush_req    (csr_flush_req),
      .csr_gap_r        (csr_gap_r),
      .csr_gap_az       (4'd2),
      .csr_split_drop   (16'h0800),
      .csr_ext_r        (8'd64),
      .csr_ext_az       (8'd64),
      .csr_min_cells    (8'd1),
      .csr_min_sweeps   (5'd1),
      .in_valid         (in_valid),
      .run_in_ready     (run_in_ready),
      .in_kind          (in_kind),
      .in_range         (in_range),
      .in_level         (in_level),
      .in_weight        (in_weight),
      .in_incomplete    (in_incomplete),
      .in_sw_seq        (in_sw_seq),
      .in_sw_az         (in_sw_az),
      .in_sw_time       (in_sw_time),
      .in_sw_elapsed    (in_sw_elapsed),
      .in_cfg_gap_r     (in_cfg_gap_r),
      .in_cfg_gap_az    (in_cfg_gap_az),
      .in_cfg_split_drop(in_cfg_split_drop),
      .in_cfg_ext_r     (in_cfg_ext_r),
      .in_cfg_ext_az    (in_cfg_ext_az),
      .in_cfg_min_cells (in_cfg_min_cells),
      .in_cfg_min_sweeps(in_cfg_min_sweeps),
      .in_enabled       (in_enabled),
      .in_sweep         (in_sweep),
      .in_discard       (in_discard),
      .in_flush         (in_flush),
      .asc_flush_done   (asc_flush_done),
      .asc_pass_done    (asc_pass_done),
      .in_rec_ok        (in_rec_ok),
      .in_rec_err       (in_rec_err),
      .in_sweep_end     (in_sweep_end)
  );

  always #5 clk = ~clk;

  tb_cycle_limit u_cycle_limit (
      .clk(clk)
  );

  // ---------------------------------------------------------------------------
  // Expected items
  // ---------------------------------------------------------------------------
  string expect_q[$];
  int passed = 0;
  int failed = 0;
  int seed = 1;
  int stall_pct = 20;
  int pass_max = 40;
  int count_ok = 0;
  int count_err = 0;
  int count_sweeps = 0;
  int tready_low = 0;

  task automatic mismatch(string got);
    failed++;
    if (failed <= 10) begin
      $display("in: got %s", got);
      $display("in: want %s", (expect_q.size() != 0) ? expect_q[0] : "nothing");
    end
  endtask

  task automatic check_item(string got);
    if (expect_q.size() != 0 && expect_q[0] == got) begin
      passed++;
      void'(expect_q.pop_front());
    end else begin
      mismatch(got);
      if (expect_q.size() != 0) begin
        void'(expect_q.pop_front());
      end
    end
  endtask

  // Azimuth and time of a sweep without detections are not defined, so the
  // expected ones stand in for them
  function automatic string start_line();
    int want_seq;
    int want_az;
    longint want_time;
    int want_elapsed;
    int want_gap;
    int want_det;
    want_det = 1;
    if (expect_q.size() != 0 && expect_q[0].substr(0, 0) == "S") begin
      void'($sscanf(
          expect_q[0],
          "S %h %h %h %h %h %d",
          want_seq,
          want_az,
          want_time,
          want_elapsed,
          want_gap,
          want_det
      ));
    end
    if (want_det != 0) begin
      return $sformatf("S %0h %0h %0h %0h %0h 1", in_sw_seq, in_sw_az, in_sw_time, in_sw_elapsed,
                       in_cfg_gap_r);
    end
    return $sformatf(
        "S %0h %0h %0h %0h %0h 0", in_sw_seq, want_az, want_time, in_sw_elapsed, in_cfg_gap_r
    );
  endfunction

  always @(posedge clk) begin
    if (rst_n && in_valid && run_in_ready) begin
      case (in_kind)
        KIND_START: check_item(start_line());
        KIND_DET: check_item($sformatf("D %0h %0h %0h", in_range, in_level, in_weight));
        KIND_END: check_item($sformatf("E %0d", in_incomplete));
        default: mismatch($sformatf("kind %0d", in_kind));
      endcase
    end
    if (rst_n && in_flush) begin
      check_item("F");
    end
    if (in_rec_ok) count_ok++;
    if (in_rec_err) count_err++;
    if (in_sweep_end) count_sweeps++;
    if (s_axis_tvalid && !s_axis_tready) tready_low++;
  end

  // ---------------------------------------------------------------------------
  // Association and register stand-ins
  // ---------------------------------------------------------------------------
  // The pass ends a random time after END is taken, up to pass_max cycles,
  // and a flush a random time after it starts. FLUSH pending clears on done.
  int pass_timer = 0;
  int flush_timer = 0;

  always @(negedge clk) begin
    run_in_ready <= ($urandom_range(99) >= stall_pct);
  end

  always @(posedge clk) begin
    asc_pass_done  <= 1'b0;
    asc_flush_done <= 1'b0;
    if (in_valid && run_in_ready && in_kind == KIND_END) begin
      pass_timer <= 1 + $urandom_range(pass_max);
    end else if (pass_timer == 1) begin
      asc_pass_done <= 1'b1;
      pass_timer <= 0;
    end else if (pass_timer > 1) begin
      pass_timer <= pass_timer - 1;
    end
    if (in_flush) begin
      flush_timer <= 1 + $urandom_range(pass_max);
    end else if (flush_timer == 1) begin
      asc_flush_done <= 1'b1;
      csr_flush_req  <= 1'b0;
      flush_timer    <= 0;
    end else if (flush_timer > 1) begin
      flush_timer <= flush_timer - 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  task automatic send_beat(logic [63:0] data, bit last);
    @(negedge clk);
    s_axis_tvalid = 1'b0;
    while ($urandom_range(
        99
    ) < stall_pct) begin
      @(negedge clk);
    end
    s_axis_tvalid = 1'b1;
    s_axis_tdata  = data;
    s_axis_tlast  = last;
    while (!s_axis_tready) begin
      @(negedge clk);
    end
    @(posedge clk);
  endtask

  // Every record so far has reached the sequencer, which waits for more
  function automatic bit drained();
    return !s_axis_tvalid && !dut.u_parse.bt_valid_q && !dut.prs_wr &&
        (dut.fifo_count == 0) && !dut.fifo_rd_inflight && dut.pf_empty && !in_valid &&
        ((dut.u_seq.sq_state_q == 2'd0) || (dut.u_seq.sq_state_q == 2'd1)) &&
        (pass_timer == 0) && (flush_timer == 0) &&
        !((dut.u_seq.sq_state_q == 2'd0) && dut.u_seq.flush_due);
  endfunction

  task automatic wait_drained();
    int cycles;
    @(negedge clk);
    s_axis_tvalid = 1'b0;
    cycles = 0;
    while (!drained() && cycles < TIMEOUT) begin
      @(negedge clk);
      cycles++;
    end
    if (cycles >= TIMEOUT) begin
      $display("in: state %0d, FIFO %0d, prefetch empty %0d, item %0d, flush %0d, %0d items left",
               dut.u_seq.sq_state_q, dut.fifo_count, dut.pf_empty, in_valid, csr_flush_req,
               expect_q.size());
      $fatal(1, "in: the unit did not drain");
    end
    repeat (2) @(negedge clk);
  endtask

  initial begin
    string stim_path;
    string expect_path;
    string line;
    string tag;
    int fd;
    longint data;
    int last;
    int value;
    int want_ok;
    int want_err;
    int want_sweeps;
    longint beats;
    longint ends;

    // Reset falls after time 0 so that every flop sees the edge
    #1 rst_n = 1'b0;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("stall=%d", stall_pct));
    void'($value$plusargs("pass=%d", pass_max));
    void'($urandom(seed));
    if (!$value$plusargs("stim=%s", stim_path) || !$value$plusargs("expect=%s", expect_path)) begin
      $fatal(1, "in: +stim= and +expect= are required");
    end

    fd = $fopen(expect_path, "r");
    if (fd == 0) $fatal(1, "in: cannot open %s", expect_path);
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() > 0 && line[line.len()-1] == "\n") line = line.substr(0, line.len() - 2);
      if (line.len() > 0) expect_q.push_back(line);
    end
    $fclose(fd);
    if (expect_q.size() == 0 || expect_q[$][0] != "N") $fatal(1, "in: expected file has no totals");
    void'($sscanf(expect_q[$], "N %h %h %h", want_ok, want_err, want_sweeps));
    void'(expect_q.pop_back());

    // Every beat and item takes a cycle with its stalls, and every pass and
    // flush up to pass_max more.
    fd = $fopen(stim_path, "r");
    if (fd == 0) $fatal(1, "in: cannot open %s", stim_path);
    beats = 0;
    while ($fgets(line, fd) > 0) beats++;
    $fclose(fd);
    ends = 0;
    foreach (expect_q[i]) if (expect_q[i][0] == "E" || expect_q[i][0] == "F") ends++;
    u_cycle_limit.arm("plx_in", 2 * ((beats + expect_q.size()) * 100 / (100 - stall_pct) +
                                     ends * (pass_max + 2)) + 1000);

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    fd = $fopen(stim_path, "r");
    if (fd == 0) $fatal(1, "in: cannot open %s", stim_path);
    while ($fgets(
        line, fd
    ) > 0) begin
      tag = line.substr(0, 0);
      if (tag == "B") begin
        void'($sscanf(line, "B %h %d", data, last));
        send_beat(data, last != 0);
      end else if (tag == "W") begin
        void'($sscanf(line, "W %h", value));
        wait_drained();
        csr_enable = value[0];
        if (value[1]) csr_flush_req = 1'b1;
      end else if (tag == "G") begin
        void'($sscanf(line, "G %h", value));
        wait_drained();
        csr_gap_r = 2'(value);
      end else begin
        $fatal(1, "in: unknown stimulus line %s", line);
      end
    end
    $fclose(fd);
    wait_drained();

    if (expect_q.size() != 0) begin
      failed += expect_q.size();
      $display("in: %0d expected items missing, next %s", expect_q.size(), expect_q[0]);
    end
    if (count_ok != want_ok || count_err != want_err || count_sweeps != want_sweeps) begin
      failed++;
      $display("in: counts %0d/%0d/%0d, model %0d/%0d/%0d (records, errors, sweeps)", count_ok,
               count_err, count_sweeps, want_ok, want_err, want_sweeps);
    end
    $display("in: seed %0d, %0d records, %0d cycles with tready low", seed, count_ok, tready_low);
    $display("in: %0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) begin
      $fatal(1, "in: unit test failed");
    end
    $finish;
  end

endmodule
