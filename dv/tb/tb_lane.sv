// =============================================================================
// tb_lane.sv : one pk_cfar instance with its drivers and scoreboards
// =============================================================================

module tb_lane #(
    parameter int INDEX     = 0,
    parameter int INSTANCES = 1,
    parameter int WIN_MAX   = 48,
    parameter int BUF_DEPTH = 4096
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic [63:0] timebase,
    input  logic [63:0] cycle,
    input  int          command,
    input  logic        sink_hold,
    output logic        lane_done,
    output int          errors,
    output int          dec_seen,
    output int          dec_total,
    output int          rec_seen,
    output int          rec_total,
    output int          rec_dropped,
    output int          sum_merged,
    output int          beats_accepted,
    output int          out_waiting,
    output int          first_ready_cycles,
    output int          first_pready_cycles
);

  import tb_pkg::*;

  localparam int OUTPUTS_W = 255;

  `include "pk_regs.vh"
  `include "pk_cmap_link.vh"

  // ===========================================================================
  // DUT
  // ===========================================================================
`include "tb_cfar_dut.svh"

  // ===========================================================================
  // Case data
  // ===========================================================================
  string      case_dir;
  string      tag;
  string      declog_name;
  int         declog_fd = 0;
  dec_rec_t   dec_q[$];
  rpt_rec_t   rpt_q[$];
  tap_grp_t   tap_groups[int];
  bit         tap_known;
  logic [16:0] map_plan[int];

  int         ready_pct;
  int         stall_from;
  int         stall_until;
  int         watchdog;
  int         case_instances;
  int         seed;
  int         sweep_budget;
  int         max_errors;
  logic       map_idle_valid;

  // ===========================================================================
  // Run state
  // ===========================================================================
  logic       active;
  logic       directed;
  logic       dir_stall;
  logic       drops_allowed;
  logic       stalling;
  logic       hung;
  int         pready_lag;
  int         release_count;
  logic [63:0] rng_state;

  bit         last_seen[int];
  bit         first_seen[int];

  logic [63:0] trig_times[$];
  int         dec_pos;
  int         tap_pos;
  int         rpt_pos;
  int         drops_of[int];
  merge_chk_t merge_checks[$];
  logic [63:0] out_beats[3];
  int         out_count;
  int         idle_cycles;
  string      first_error;

  // timing figures
  longint     sweep_end_cycle;
  longint     last_dec_cycle;
  longint     first_dec_cycle[int];
  longint     start_ref_cycle[int];
  bit         start_idle[int];
  int         cells_of[int];
  int         lat_idle;
  int         lat_busy;
  int         lat_idle_count;
  int         lat_busy_count;
  int         lat_varied;
  longint     prev_dec_cycle;
  int         spacing_min;
  int         spacing_max;

`include "tb_cfar_host.svh"

  // ===========================================================================
  // Reporting
  // ===========================================================================
  function automatic void fail(input string msg);
    errors = errors + 1;
    if (first_error == "") first_error = msg;
    $error("%s %s", tag, msg);
    if (errors >= max_errors) begin
      $display("TB FAIL %s stopped after %0d errors, first: %s", tag, errors, first_error);
      $fatal(1, "%s too many errors", tag);
    end
  endfunction

  function automatic void setup_fail(input string msg);
    $fatal(1, "%s %s", tag, msg);
  endfunction

  function automatic string dec_text(input dec_rec_t d);
    return $sformatf("seq %0d range %0d hit %0d level %04h thr %04h depth %0d first %0d last %0d",
                     d.seq, d.range, d.hit, d.level, d.threshold, d.depth, d.first, d.last);
  endfunction

  function automatic string context_text();
    return $sformatf("[cycle %0d, stim line %0d, apb line %0d]", cycle, stim_line, apb_line);
  endfunction

  // ===========================================================================
  // File loading
  // ===========================================================================
  function automatic string lane_file(input string base);
    if (INSTANCES == 1) return {case_dir, "/", base, ".txt"};
    return $sformatf("%s/%s%0d.txt", case_dir, base, INDEX);
  endfunction

  task automatic load_params();
    int    fd;
    int    line_no;
    string line;
    string key;
    int    value;
    ready_pct      = 100;
    stall_from     = -1;
    stall_until    = -1;
    watchdog       = 100000;
    case_instances = 1;
    map_idle_valid = 1'b0;
    seed           = 1;
    fd = open_case_file({case_dir, "/params.txt"});
    line_no = 0;
    while (next_line(fd, line_no, line)) begin
      if ($sscanf(line, "%s %d", key, value) != 2) continue;
      case (key)
        "seed":             seed = value;
        "sink_ready_pct":   ready_pct = value;
        "sink_stall_from":  stall_from = value;
        "sink_stall_until": stall_until = value;
        "watchdog":         watchdog = value;
        "instances":        case_instances = value;
        "map_idle_valid":   map_idle_valid = value != 0;
        default:            ;
      endcase
    end
    $fclose(fd);
  endtask

  task automatic load_dec();
    int       fd;
    int       line_no;
    string    line;
    dec_rec_t d;
    fd = open_case_file(lane_file("dec_exp"));
    line_no = 0;
    while (next_line(fd, line_no, line)) begin
      d.line = line_no;
      if ($sscanf(line, "%d %d %d %h %h %d %d %d", d.seq, d.range, d.hit, d.level, d.threshold,
                  d.depth, d.first, d.last) != 8)
        $fatal(1, "%s %s line %0d unreadable: %s", tag, lane_file("dec_exp"), line_no, line);
      dec_q.push_back(d);
    end
    $fclose(fd);
  endtask

  task automatic load_rpt();
    int       fd;
    int       line_no;
    string    line;
    rpt_rec_t r;
    fd = open_case_file(lane_file("rpt_exp"));
    line_no = 0;
    while (next_line(fd, line_no, line)) begin
      r = '{summary: 0, seq: 0, range: 0, mode: 0, depth: 0, level: '0, threshold: '0, trig: -1,
            azim: '0, map: 0, flags: '0, dets: 0, cells: 0, absent: 0, line: line_no};
      if (line.getc(0) == "D") begin
        if ($sscanf(line, "D %d %d %d %d %h %h %d %h %d", r.seq, r.range, r.mode, r.depth, r.level,
                    r.threshold, r.trig, r.azim, r.map) != 9)
          $fatal(1, "%s %s line %0d unreadable: %s", tag, lane_file("rpt_exp"), line_no, line);
      end else if (line.getc(0) == "U") begin
        r.summary = 1;
        if ($sscanf(line, "U %d %h %d %d %d %h", r.seq, r.flags, r.dets, r.cells, r.trig,
                    r.azim) != 6)
          $fatal(1, "%s %s line %0d unreadable: %s", tag, lane_file("rpt_exp"), line_no, line);
      end else begin
        $fatal(1, "%s %s line %0d unreadable: %s", tag, lane_file("rpt_exp"), line_no, line);
      end
      rpt_q.push_back(r);
    end
    $fclose(fd);
  endtask

  // Older case folders carry no tap file, and then the tap is not checked.
  task automatic load_tap();
    int       fd;
    int       line_no;
    string    line;
    tap_grp_t t;
    fd = $fopen(lane_file("tap_exp"), "r");
    tap_known = fd != 0;
    if (fd == 0) return;
    line_no = 0;
    while (next_line(fd, line_no, line)) begin
      t.line = line_no;
      if ($sscanf(line, "%d %d %d %h %d %d", t.seq, t.len, t.m, t.azim, t.short_flag,
                  t.lost) != 6)
        $fatal(1, "%s %s line %0d unreadable: %s", tag, lane_file("tap_exp"), line_no, line);
      tap_groups[t.seq] = t;
    end
    $fclose(fd);
  endtask

  // map.txt gives the return of each tap beat by sequence and range
  task automatic load_map();
    int          fd;
    int          line_no;
    string       line;
    int          seq;
    int          range;
    int          valid;
    logic [15:0] threshold;
    fd = $fopen(lane_file("map"), "r");
    if (fd == 0) return;
    line_no = 0;
    while (next_line(fd, line_no, line)) begin
      if ($sscanf(line, "%d %d %d %h", seq, range, valid, threshold) != 4)
        $fatal(1, "%s %s line %0d unreadable: %s", tag, lane_file("map"), line_no, line);
      map_plan[map_key(seq, range)] = {valid[0], threshold};
    end
    $fclose(fd);
  endtask

  function automatic int map_key(input int seq, input int range);
    return ((seq & 32'hFFFF) << 12) | (range & 32'hFFF);
  endfunction

  // ===========================================================================
  // Seeded sink randomness
  // ===========================================================================
  function automatic logic [63:0] next_random(input logic [63:0] state);
    logic [63:0] x;
    x = state;
    x = x ^ (x << 13);
    x = x ^ (x >> 7);
    x = x ^ (x << 17);
    return x;
  endfunction

  // ===========================================================================
  // Run control
  // ===========================================================================
  task automatic clear_run_state();
    stim_line       = 0;
    apb_line        = 0;
    stim_end        = 0;
    apb_end         = 0;
    stim_barrier.delete();
    apb_barrier.delete();
    last_seen.delete();
    first_seen.delete();
    trig_times.delete();
    dec_pos         = 0;
    tap_pos         = 0;
    rpt_pos         = 0;
    drops_of.delete();
    merge_checks.delete();
    foreach (rpt_q[i]) rpt_q[i].absent = 0;
    out_count       = 0;
    idle_cycles     = 0;
    dec_seen        = 0;
    rec_seen        = 0;
    rec_dropped     = 0;
    sum_merged      = 0;
    beats_accepted  = 0;
    sweep_end_cycle = -1;
    last_dec_cycle  = -1;
    first_dec_cycle.delete();
    start_ref_cycle.delete();
    start_idle.delete();
    cells_of.delete();
    lat_idle        = -1;
    lat_busy        = -1;
    lat_idle_count  = 0;
    lat_busy_count  = 0;
    lat_varied      = 0;
    prev_dec_cycle  = -1;
    spacing_min     = 1 << 30;
    spacing_max     = 0;
  endtask

  initial begin
    errors         = 0;
    first_error    = "";
    lane_done      = 1'b0;
    active         = 1'b0;
    directed       = 1'b0;
    dir_stall      = 1'b0;
    stalling       = 1'b0;
    hung           = 1'b0;
    pready_lag     = 1 << 30;
    out_waiting    = 0;
    first_ready_cycles  = -1;
    first_pready_cycles = -1;
    m_axis_tready  = 1'b0;
    idle_ports();
    tag            = $sformatf("inst%0d", INDEX);
    if (!$value$plusargs("case=%s", case_dir)) $fatal(1, "%s no +case=DIR given", tag);
    if (!$value$plusargs("sweep_budget=%d", sweep_budget)) sweep_budget = 0;
    if (!$value$plusargs("max_errors=%d", max_errors)) max_errors = 20;
    if ($value$plusargs("declog=%s", declog_name)) begin
      if (INSTANCES > 1) declog_name = $sformatf("%s.%0d", declog_name, INDEX);
      declog_fd = $fopen(declog_name, "w");
      if (declog_fd == 0) $fatal(1, "%s cannot open decision log %s", tag, declog_name);
    end
    load_params();
    if (case_instances != INSTANCES)
      $fatal(1, "%s case has %0d instances, testbench built for %0d", tag, case_instances, INSTANCES);
    load_stim(lane_file("stim"));
    load_apb(lane_file("apb"));
    load_dec();
    load_rpt();
    load_tap();
    load_map();
    rng_state = {32'h9E37_79B9 ^ seed, 32'h7F4A_7C15 + INDEX} | 64'h1;
    drops_allowed = ready_pct < 100 || stall_from >= 0;
    dec_total = dec_q.size();
    rec_total = rpt_q.size();
    clear_run_state();

    forever begin
      wait (command != CMD_IDLE);
      case (command)
        CMD_RUN: begin
          fork
            run_case();
            @(negedge rst_n);
          join_any
          disable fork;
          active = 1'b0;
          hold_after_fall();
          idle_ports();
        end
        CMD_PROBE: post_reset_probe();
        CMD_SAME: begin
          fork
            same_cycle_run();
            @(negedge rst_n);
          join_any
          disable fork;
          directed = 1'b0;
          hold_after_fall();
          idle_ports();
        end
        default: ;
      endcase
      lane_done = 1'b1;
      wait (command == CMD_IDLE);
      lane_done = 1'b0;
    end
  end

  // The block keeps taking transfers for two edges after rst_n falls, so the
  // inputs wind down as a source that follows the protocol would. They stay
  // as they were until the next edge. A beat or an access that completed
  // there is then dropped, an access in its setup phase moves on to its
  // access phase, and every input goes idle once the block is in reset.
  task automatic hold_after_fall();
    bit beat_taken;
    bit access_done;
    if (rst_n !== 1'b0) return;
    @(posedge clk);
    beat_taken  = s_axis_tvalid && s_axis_tready;
    access_done = psel && penable && pready;
    @(negedge clk);
    trig_pulse = 1'b0;
    beat_trig  = 1'b0;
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

  // ===========================================================================
  // One pass over the case
  // ===========================================================================
  task automatic run_case();
    longint quiet_end;
    clear_run_state();
    @(posedge clk);
    active = 1'b1;
    hung   = 1'b0;
    fork
      begin
        fork
          drive_stim();
          drive_apb();
        join
        while (!(dec_pos == dec_q.size() && records_drained())) @(posedge clk);
      end
      wait (hung);
    join_any
    disable fork;
    @(negedge clk);
    idle_ports();
    quiet_end = cycle + 200;
    while (cycle < quiet_end) @(posedge clk);
    end_checks();
    active = 1'b0;
  endtask

  function automatic bit records_drained();
    for (int i = rpt_pos; i < rpt_q.size(); i++) if (!rpt_q[i].absent) return 0;
    return 1;
  endfunction

  task automatic end_checks();
    int dropped_total;
    if (dec_pos != dec_q.size())
      fail($sformatf("end: %0d of %0d decisions seen", dec_pos, dec_q.size()));
    if (tap_known && tap_pos != dec_q.size())
      fail($sformatf("end: %0d of %0d tap beats seen", tap_pos, dec_q.size()));
    if (!records_drained()) fail($sformatf("end: records left from rpt_exp line %0d", rpt_q[rpt_pos].line));
    if (out_count != 0) fail($sformatf("end: record cut after %0d beats", out_count));
    foreach (merge_checks[i]) check_merge(merge_checks[i]);
    dropped_total = 0;
    foreach (drops_of[s]) dropped_total += drops_of[s];
    rec_dropped = dropped_total;
    if (lat_varied != 0) fail("timing: hand-over latency varied");
    if (lat_idle_count > 0)
      $display("TIMING %s latency_complete_to_first=%0d over %0d sweeps", tag, lat_idle, lat_idle_count);
    if (spacing_max > 0)
      $display("TIMING %s spacing_min=%0d spacing_max=%0d", tag, spacing_min, spacing_max);
    if (lat_busy_count > 0)
      $display("TIMING %s latency_last_to_first=%0d over %0d back-to-back sweeps", tag, lat_busy,
               lat_busy_count);
  endtask

  // ===========================================================================
  // First access after reset
  // ===========================================================================
  // The cycle in which pready first rises after reset is taken from the
  // power-on reset. The probe places its APB setup phase in the cycle before
  // and holds an input beat from reset on, so both complete in the first
  // cycle in which their port is ready.
  always @(posedge clk) begin
    if (!rst_n) begin
      release_count <= 0;
    end else begin
      release_count <= release_count + 1;
      if (pready && release_count < pready_lag) pready_lag <= release_count;
    end
  end

  task automatic post_reset_probe();
    logic [31:0] rdata;
    logic        err;
    int          lag;
    bit          beat_done;
    bit          apb_done;
    lag = pready_lag > 1000 ? 0 : pready_lag;
    @(negedge clk);
    s_axis_tvalid = 1'b1;
    s_axis_tuser  = 1'b0;
    s_axis_tlast  = 1'b0;
    s_axis_tdata  = 48'h0000_0100_0000;
    pwrite        = 1'b0;
    paddr         = PK_REG_ID;
    pstrb         = 4'h0;
    psel          = lag == 0;
    penable       = 1'b0;
    @(posedge rst_n);
    beat_done = 0;
    apb_done  = 0;
    for (int cycle_index = 0; !(beat_done && apb_done); cycle_index++) begin
      @(negedge clk);
      if (cycle_index == lag - 1) psel = 1'b1;
      if (cycle_index >= lag && !apb_done) penable = 1'b1;
      @(posedge clk);
      if (!beat_done && s_axis_tready) begin
        first_ready_cycles = cycle_index;
        beat_done = 1;
        s_axis_tvalid = 1'b0;
      end
      if (!apb_done && psel && penable && pready) begin
        first_pready_cycles = cycle_index;
        rdata = prdata;
        err   = pslverr;
        if (rdata !== PK_ID_VALUE || err !== 1'b0)
          fail($sformatf("reset probe: ID read in the first pready cycle gave %08h pslverr %0d",
                         rdata, err));
        if (cycle_index != lag)
          fail($sformatf("reset probe: pready rose in cycle %0d after release, %0d after power-on",
                         cycle_index, lag));
        apb_done = 1;
      end
      if (cycle_index > 1000) begin
        fail("reset probe: no pready or s_axis_tready within 1000 cycles of reset release");
        break;
      end
    end
    @(negedge clk);
    idle_ports();

    // the beat met ENABLE clear, so it must be dropped without counting
    apb_access(1'b0, PK_REG_CNT_PROTO, '0, '0, rdata, err);
    if (rdata !== 32'h0 || err !== 1'b0)
      fail($sformatf("reset probe: CNT_PROTO %08h after a beat with ENABLE clear", rdata));
    apb_access(1'b0, PK_REG_STATUS, '0, '0, rdata, err);
    if (rdata !== 32'h0) fail($sformatf("reset probe: STATUS %08h after reset", rdata));
    apb_idle();
    $display("RESET %s first pready in cycle %0d, first s_axis_tready in cycle %0d after release",
             tag, first_pready_cycles, first_ready_cycles);
  endtask

  // ===========================================================================
  // Outputs across a fall of rst_n
  // ===========================================================================
  // rst_n may fall anywhere in a cycle, and every output must hold its value
  // until the next rising edge. The drivers leave the inputs as they were
  // until after that edge, so any change is the block's own. The outputs are
  // read at the edge, before its own updates.
  logic [OUTPUTS_W-1:0] port_outputs;
  logic [OUTPUTS_W-1:0] fall_outputs;
  bit                   clock_running = 0;
  int                   reset_falls = 0;

  assign port_outputs = {
    s_axis_tready,
    prdata,
    pready,
    pslverr,
    dec_valid,
    dec_hit,
    dec_range,
    dec_level,
    dec_threshold,
    dec_depth,
    dec_first,
    dec_last,
    dec_seq,
    tap_valid,
    tap_range,
    tap_level,
    tap_first,
    tap_last,
    tap_len,
    tap_m,
    tap_azim,
    tap_seq,
    tap_short,
    tap_lost,
    m_axis_tvalid,
    m_axis_tdata,
    m_axis_tlast,
    irq
  };

  always @(posedge clk) clock_running = 1;

  always @(negedge rst_n) begin
    if (clock_running) begin
      fall_outputs = port_outputs;
      reset_falls++;
      @(posedge clk);
      if (port_outputs !== fall_outputs)
        fail($sformatf("reset: outputs changed between the fall of rst_n and the next edge, bits %h %s",
                       port_outputs ^ fall_outputs, context_text()));
    end
  end

  // ===========================================================================
  // Trigger capture
  // ===========================================================================
  always @(posedge clk) begin
    if (active && rst_n && trig) trig_times.push_back(timebase);
  end

  // ===========================================================================
  // Report sink
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n || !(active || directed)) begin
      m_axis_tready <= 1'b0;
      stalling      <= 1'b0;
    end else begin
      logic stall_now;
      stall_now = stalling;
      if (stall_from >= 0 && dec_valid && dec_first && dec_seq == stall_from[15:0]) stall_now = 1'b1;
      if (stall_until >= 0 && last_seen.exists(stall_until & 32'hFFFF)) stall_now = 1'b0;
      stalling  <= stall_now;
      rng_state  = next_random(rng_state);
      m_axis_tready <= !stall_now && !sink_hold && !dir_stall && (rng_state % 100) < 64'(ready_pct);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) out_waiting <= 0;
    else if (m_axis_tvalid && !m_axis_tready) out_waiting <= out_waiting + 1;
    else out_waiting <= 0;
  end

  // ===========================================================================
  // Watchdog
  // ===========================================================================
  always @(posedge clk) begin
    if (active && rst_n) begin
      if ((s_axis_tvalid && s_axis_tready) || (psel && penable && pready) || dec_valid ||
          (m_axis_tvalid && m_axis_tready) || trig) begin
        idle_cycles <= 0;
      end else begin
        idle_cycles <= idle_cycles + 1;
        if (idle_cycles == watchdog) begin
          hung <= 1'b1;
          fail($sformatf("watchdog: %0d cycles without port activity, decisions %0d/%0d, records at rpt_exp line %0d %s",
                         watchdog, dec_pos, dec_q.size(),
                         rpt_pos < rpt_q.size() ? rpt_q[rpt_pos].line : -1, context_text()));
        end
      end
    end else begin
      idle_cycles <= 0;
    end
  end

  // ===========================================================================
  // Input monitor and sweep ends
  // ===========================================================================
  always @(posedge clk) begin
    if (active && rst_n && s_axis_tvalid && s_axis_tready) begin
      beats_accepted <= beats_accepted + 1;
      if (!s_axis_tuser && s_axis_tlast) sweep_end_cycle <= longint'(cycle);
    end
  end

  // ===========================================================================
  // Clutter map responder
  // ===========================================================================
  // Each tap beat is answered exactly PK_CMAP_LAT cycles later from the case's
  // plan. Every other cycle carries a random threshold, so a return taken in
  // the wrong cycle shows, and map_valid low, or high when the case sets
  // map_idle_valid.
  logic [PK_CMAP_LAT-1:0] resp_beat;
  logic [           16:0] resp_data  [PK_CMAP_LAT];
  logic [           63:0] junk_state;

  initial junk_state = 64'h2545_F491_4F6C_DD1D ^ (64'(INDEX) << 32);

  always @(posedge clk) begin
    logic [16:0] answer;
    junk_state <= next_random(junk_state);
    if (!rst_n) begin
      resp_beat <= '0;
    end else begin
      answer = {1'b0, junk_state[15:0]};
      if (tap_valid && map_plan.exists(map_key(int'(tap_seq), int'(tap_range))))
        answer = map_plan[map_key(int'(tap_seq), int'(tap_range))];
      resp_beat <= {resp_beat[PK_CMAP_LAT-2:0], tap_valid};
      resp_data[0] <= answer;
      for (int i = 1; i < PK_CMAP_LAT; i++) resp_data[i] <= resp_data[i-1];
    end
  end

  assign map_valid     = resp_beat[PK_CMAP_LAT-1] ? resp_data[PK_CMAP_LAT-1][16] : map_idle_valid;
  assign map_threshold = resp_beat[PK_CMAP_LAT-1] ? resp_data[PK_CMAP_LAT-1][15:0] : junk_state[31:16];

  // ===========================================================================
  // Tap scoreboard
  // ===========================================================================
  // Tap beats follow the expected decisions cell by cell, with the fields of
  // their group from tap_exp.txt.
  always @(posedge clk) begin
    if (rst_n && tap_valid && !directed) begin
      dec_rec_t exp;
      tap_grp_t grp;
      if (!active) begin
        fail($sformatf("tap beat outside a test: seq %0d range %0d", tap_seq, tap_range));
      end else if (tap_known) begin
        if (tap_pos >= dec_q.size()) begin
          fail($sformatf("tap beat after the last expected cell: seq %0d range %0d %s", tap_seq,
                         tap_range, context_text()));
        end else begin
          exp = dec_q[tap_pos];
          if (int'(tap_seq) != (exp.seq & 32'hFFFF) || int'(tap_range) != exp.range ||
              tap_level != exp.level || int'(tap_first) != exp.first || int'(tap_last) != exp.last)
            fail($sformatf("tap mismatch at dec_exp line %0d: expected %s, seen seq %0d range %0d level %04h first %0d last %0d %s",
                           exp.line, dec_text(exp), tap_seq, tap_range, tap_level, tap_first,
                           tap_last, context_text()));
          if (!tap_groups.exists(exp.seq)) begin
            fail($sformatf("tap: no tap_exp line for seq %0d", exp.seq));
          end else begin
            grp = tap_groups[exp.seq];
            if (int'(tap_len) != grp.len || int'(tap_m) != grp.m || tap_azim != grp.azim ||
                int'(tap_short) != grp.short_flag || int'(tap_lost) != grp.lost)
              fail($sformatf("tap group fields at tap_exp line %0d: expected len %0d m %0d azim %04h short %0d lost %0d, seen %0d %0d %04h %0d %0d %s",
                             grp.line, grp.len, grp.m, grp.azim, grp.short_flag, grp.lost, tap_len,
                             tap_m, tap_azim, tap_short, tap_lost, context_text()));
          end
          tap_pos = tap_pos + 1;
        end
      end
    end
  end

  // ===========================================================================
  // Decision scoreboard
  // ===========================================================================
  always @(posedge clk) begin
    if (rst_n && dec_valid) begin
      dec_rec_t seen;
      dec_rec_t exp;
      seen = '{seq: int'(dec_seq), range: int'(dec_range), hit: int'(dec_hit), level: dec_level,
               threshold: dec_threshold, depth: int'(dec_depth), first: int'(dec_first),
               last: int'(dec_last), line: 0};
      if (directed) begin
        same_decision(seen);
      end else if (!active) begin
        fail($sformatf("decision outside a test: %s", dec_text(seen)));
      end else if (dec_pos >= dec_q.size()) begin
        fail($sformatf("unexpected decision after the last expected one: %s %s", dec_text(seen),
                       context_text()));
      end else begin
        exp = dec_q[dec_pos];
        if (seen.seq != (exp.seq & 32'hFFFF) || seen.range != exp.range || seen.hit != exp.hit ||
            seen.level != exp.level || seen.threshold != exp.threshold || seen.depth != exp.depth ||
            seen.first != exp.first || seen.last != exp.last)
          fail($sformatf("decision mismatch at dec_exp line %0d: expected %s, seen %s %s", exp.line,
                         dec_text(exp), dec_text(seen), context_text()));
        dec_pos = dec_pos + 1;
      end
      dec_seen = dec_seen + 1;
      if (declog_fd != 0)
        $fdisplay(declog_fd, "%0d %0d %0d %04h %04h %0d %0d %0d", seen.seq, seen.range, seen.hit,
                  seen.level, seen.threshold, seen.depth, seen.first, seen.last);
      if (!dec_first && prev_dec_cycle >= 0) begin
        if (int'(longint'(cycle) - prev_dec_cycle) < spacing_min) spacing_min = int'(longint'(cycle) - prev_dec_cycle);
        if (int'(longint'(cycle) - prev_dec_cycle) > spacing_max) spacing_max = int'(longint'(cycle) - prev_dec_cycle);
      end
      prev_dec_cycle = longint'(cycle);
      if (dec_first && !directed) note_first(int'(dec_seq));
      if (dec_last && !directed) begin
        last_seen[int'(dec_seq)] = 1;
        check_duration(int'(dec_seq), int'(dec_range) + 1);
        last_dec_cycle = longint'(cycle);
      end
    end
  end

  // hand-over latency, from the completing beat when the detector was idle and
  // from the previous last decision when it was busy
  function automatic void note_first(input int seq);
    longint now;
    int     latency;
    now = longint'(cycle);
    first_dec_cycle[seq] = now;
    if (sweep_end_cycle > last_dec_cycle && sweep_end_cycle >= 0) begin
      start_ref_cycle[seq] = sweep_end_cycle;
      start_idle[seq] = 1;
      latency = int'(now - sweep_end_cycle);
      if (lat_idle_count > 0 && latency != lat_idle) begin
        lat_varied++;
        fail($sformatf("timing: seq %0d first decision %0d cycles after its completing beat, earlier %0d",
                       seq, latency, lat_idle));
      end
      lat_idle = latency;
      lat_idle_count++;
    end else if (last_dec_cycle >= 0) begin
      start_ref_cycle[seq] = last_dec_cycle;
      start_idle[seq] = 0;
      latency = int'(now - last_dec_cycle);
      if (lat_busy_count > 0 && latency != lat_busy) begin
        lat_varied++;
        fail($sformatf("timing: seq %0d first decision %0d cycles after the previous last decision, earlier %0d",
                       seq, latency, lat_busy));
      end
      lat_busy = latency;
      lat_busy_count++;
    end
  endfunction

  function automatic void check_duration(input int seq, input int cells);
    longint duration;
    if (!start_ref_cycle.exists(seq) || !start_idle[seq]) return;
    duration = longint'(cycle) - start_ref_cycle[seq];
    $display("TIMING %s seq=%0d cells=%0d complete_to_first=%0d complete_to_last=%0d", tag, seq, cells,
             first_dec_cycle[seq] - start_ref_cycle[seq], duration);
    if (sweep_budget > 0 && cells == BUF_DEPTH && duration > longint'(sweep_budget))
      fail($sformatf("timing: seq %0d sweep of %0d cells took %0d cycles, budget %0d", seq, cells,
                     duration, sweep_budget));
  endfunction

  // ===========================================================================
  // Record scoreboard
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      out_count = 0;
    end else if (m_axis_tvalid && m_axis_tready) begin
      out_beats[out_count] = m_axis_tdata;
      out_count = out_count + 1;
      if (out_count == 3) begin
        out_count = 0;
        if (directed) same_record(out_beats[0], out_beats[1], out_beats[2]);
        else if (!active) fail("record outside a test");
        else check_record(out_beats[0], out_beats[1], out_beats[2]);
        rec_seen = rec_seen + 1;
      end
    end
  end

  function automatic logic [63:0] trig_time(input int index);
    if (index < 0) return 64'h0;
    if (index >= trig_times.size()) begin
      fail($sformatf("trigger %0d expected but only %0d pulses seen", index, trig_times.size()));
      return 64'h0;
    end
    return trig_times[index];
  endfunction

  // Expected detection records before position limit that were not seen are
  // taken as dropped. Absent summaries are stepped over.
  function automatic void take_dropped(input int limit);
    for (int i = rpt_pos; i < limit; i++) begin
      if (rpt_q[i].summary) continue;
      if (!drops_allowed && !sink_hold)
        fail($sformatf("detection record missing with an unstalled sink: rpt_exp line %0d seq %0d range %0d %s",
                       rpt_q[i].line, rpt_q[i].seq, rpt_q[i].range, context_text()));
      if (drops_of.exists(rpt_q[i].seq)) drops_of[rpt_q[i].seq]++;
      else drops_of[rpt_q[i].seq] = 1;
    end
    rpt_pos = limit;
  endfunction

  function automatic string head_text();
    rpt_rec_t r;
    if (rpt_pos >= rpt_q.size()) return "none";
    r = rpt_q[rpt_pos];
    if (r.summary) return $sformatf("summary seq %0d (rpt_exp line %0d)", r.seq, r.line);
    return $sformatf("detection seq %0d range %0d (rpt_exp line %0d)", r.seq, r.range, r.line);
  endfunction

  function automatic void check_record(input logic [63:0] b0, input logic [63:0] b1,
                                       input logic [63:0] b2);
    int found;
    int seq;
    seq = int'(b2[63:48]);
    found = -1;
    if (b0[63:60] == 4'h1) begin
      // detection record
      for (int i = rpt_pos; i < rpt_q.size(); i++) begin
        if (rpt_q[i].summary && !rpt_q[i].absent) break;
        if (!rpt_q[i].summary && (rpt_q[i].seq & 32'hFFFF) == seq && rpt_q[i].range == int'(b0[55:44])) begin
          found = i;
          break;
        end
      end
      if (found < 0) begin
        fail($sformatf("unexpected detection record seq %0d range %0d, next expected %s %s", seq,
                       b0[55:44], head_text(), context_text()));
        return;
      end
      take_dropped(found);
      check_detection(rpt_q[found], b0, b1, b2);
      rpt_pos = found + 1;
    end else if (b0[63:60] == 4'h2) begin
      // summary record
      for (int i = rpt_pos; i < rpt_q.size(); i++) begin
        if (rpt_q[i].summary && !rpt_q[i].absent) begin
          found = i;
          break;
        end
      end
      if (found < 0 || (rpt_q[found].seq & 32'hFFFF) != seq) begin
        fail($sformatf("unexpected summary seq %0d, next expected %s %s", seq, head_text(),
                       context_text()));
        return;
      end
      take_dropped(found);
      check_summary(found, b0, b1, b2);
      rpt_pos = found + 1;
    end else begin
      fail($sformatf("record of unknown type %0h: %016h %016h %016h", b0[63:60], b0, b1, b2));
    end
  endfunction

  function automatic void check_detection(input rpt_rec_t r, input logic [63:0] b0,
                                          input logic [63:0] b1, input logic [63:0] b2);
    logic [63:0] e0;
    logic [63:0] e1;
    logic [63:0] e2;
    e0 = {4'h1, 4'(r.mode), 12'(r.range), 6'(r.depth), 5'h0, 1'(r.map), r.level, r.threshold};
    e1 = trig_time(r.trig);
    e2 = {16'(r.seq), r.azim, 32'h0};
    if (b0 !== e0 || b1 !== e1 || b2 !== e2)
      fail($sformatf("detection record mismatch at rpt_exp line %0d: expected %016h %016h %016h, seen %016h %016h %016h %s",
                     r.line, e0, e1, e2, b0, b1, b2, context_text()));
  endfunction

  function automatic void check_summary(input int index, input logic [63:0] b0,
                                        input logic [63:0] b1, input logic [63:0] b2);
    rpt_rec_t    r;
    int          lost;
    int          drops;
    logic [15:0] flags;
    logic [15:0] seen_flags;
    logic [63:0] e1;
    logic [63:0] e2;
    merge_chk_t  m;
    r = rpt_q[index];
    lost  = int'(b0[55:48]);
    drops = drops_of.exists(r.seq) ? drops_of[r.seq] : 0;
    seen_flags = b0[47:32];

    // summaries merged into this one are absent from the stream
    flags = r.flags;
    m = '{line: r.line, seq: r.seq, seen_flags: seen_flags, first: index, last: index};
    if (lost > 0) begin
      int taken;
      if (!drops_allowed && !sink_hold)
        fail($sformatf("summary seq %0d merged %0d others with an unstalled sink %s", r.seq, lost,
                       context_text()));
      sum_merged = sum_merged + lost;
      taken = 0;
      for (int i = index + 1; i < rpt_q.size() && taken < lost; i++) begin
        if (rpt_q[i].summary) begin
          rpt_q[i].absent = 1;
          flags |= rpt_q[i].flags;
          m.last = i;
          taken++;
        end
      end
      if (taken < lost)
        fail($sformatf("summary seq %0d claims %0d merged summaries, only %0d expected later",
                       r.seq, lost, taken));
    end
    merge_checks.push_back(m);

    e1 = trig_time(r.trig);
    e2 = {16'(r.seq), r.azim, 3'h0, 13'(r.dets), 3'h0, 13'(r.cells)};
    if (b0[59:56] !== 4'h0 || b0[15:0] !== 16'h0 || b1 !== e1 || b2 !== e2 ||
        int'(b0[31:16]) != drops ||
        (seen_flags & ~16'h0041) !== (flags & ~16'h0041) || seen_flags[6] !== (lost > 0))
      fail($sformatf("summary mismatch at rpt_exp line %0d: expected flags %04h (+sink bits) drops %0d lost %0d time %016h beat2 %016h, seen %016h %016h %016h %s",
                     r.line, flags & ~16'h0041, drops, lost, e1, e2, b0, b1, b2, context_text()));
  endfunction

  // OVERFLOW of a surviving summary also reflects drops in the sweeps merged
  // into it, which are known only once their records have passed.
  function automatic void check_merge(input merge_chk_t m);
    bit dropped;
    dropped = 0;
    for (int i = m.first; i <= m.last; i++)
      if (rpt_q[i].summary && drops_of.exists(rpt_q[i].seq) && drops_of[rpt_q[i].seq] > 0) dropped = 1;
    if (m.seen_flags[0] !== dropped)
      fail($sformatf("summary seq %0d (rpt_exp line %0d): OVERFLOW %0d but %0s record of its sweeps dropped",
                     m.seq, m.line, m.seen_flags[0], dropped ? "a" : "no"));
  endfunction

  // ===========================================================================
  // Same-cycle tests
  // ===========================================================================
`include "tb_same.svh"

endmodule
