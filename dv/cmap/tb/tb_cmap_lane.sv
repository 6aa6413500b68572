// =============================================================================
// tb_cmap_lane.sv : pk_cfar, pk_cmap and pk_plx of one instance
// =============================================================================

module tb_cmap_lane #(
    parameter int INDEX     = 0,
    parameter int INSTANCES = 1,
    parameter int WIN_MAX   = 48,
    parameter int BUF_DEPTH = 4096
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic [63:0] timebase,
    input  longint      cycle,
    input  int          log_fd,
    input  logic        finish,
    output logic        cmap_rst_n,
    output logic        cmap_done,
    output logic        lane_done,
    output int          errors,
    // memory port of pk_cmap
    output logic [31:0] m_axi_awaddr,
    output logic [ 7:0] m_axi_awlen,
    output logic [ 2:0] m_axi_awsize,
    output logic [ 1:0] m_axi_awburst,
    output logic        m_axi_awvalid,
    input  logic        m_axi_awready,
    output logic [63:0] m_axi_wdata,
    output logic [ 7:0] m_axi_wstrb,
    output logic        m_axi_wlast,
    output logic        m_axi_wvalid,
    input  logic        m_axi_wready,
    input  logic [ 1:0] m_axi_bresp,
    input  logic        m_axi_bvalid,
    output logic        m_axi_bready,
    output logic [31:0] m_axi_araddr,
    output logic [ 7:0] m_axi_arlen,
    output logic [ 2:0] m_axi_arsize,
    output logic [ 1:0] m_axi_arburst,
    output logic        m_axi_arvalid,
    input  logic        m_axi_arready,
    input  logic [63:0] m_axi_rdata,
    input  logic [ 1:0] m_axi_rresp,
    input  logic        m_axi_rlast,
    input  logic        m_axi_rvalid,
    output logic        m_axi_rready
);

  import tb_pkg::stim_cmd_t;
  import tb_pkg::apb_cmd_t;
  import cmap_tb_pkg::*;

`include "pk_regs.vh"
`include "pk_cmap_link.vh"

  localparam int          REC_BEATS    = 3;
  localparam int          DRAIN_CYCLES = 2000;
  localparam int          BURST_WAIT   = 1000000;
  localparam int          RETURN_SEARCH = 4096;
  localparam int          RESET_OFFSET = 3;
  localparam int          AT_RETURN    = -2;
  localparam int          CMAP_OUTPUTS_W = 1 + 16 + 32 + 3 + 32 + 8 + 3 + 2 + 4 + 3 + 1 + 64 + 8 + 1 + 1 + 1 +
                                           32 + 8 + 3 + 2 + 4 + 3 + 1 + 1;
  localparam logic [11:0] CM_ID        = 12'h000;
  localparam logic [11:0] CM_BASE      = 12'h00C;
  localparam logic [31:0] CM_ID_VALUE  = 32'h504B_434D;
  localparam logic [11:0] PLX_CTRL     = 12'h004;
  localparam int          CUTS_MAX     = 4;

  // final counter reads, in register order from 0x080
  localparam int COUNTERS = 11;
  localparam string COUNTER_NAME[COUNTERS] = '{
      "CNT_GROUPS", "CNT_MAPPED", "CNT_UNMAPPED", "CNT_NOT_ACC", "CNT_VISITS", "CNT_ROWS_WR",
      "CNT_READ_ERR", "CNT_WRITE_ERR", "CNT_OVERSIZE", "CNT_FLAGGED", "CNT_ACC_HELD"
  };

  // ===========================================================================
  // Detector
  // ===========================================================================
  logic        s_axis_tvalid;
  logic        s_axis_tready;
  logic [47:0] s_axis_tdata;
  logic        s_axis_tuser;
  logic        s_axis_tlast;
  logic        trig;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        dec_valid;
  logic        dec_hit;
  logic [11:0] dec_range;
  logic [15:0] dec_level;
  logic [15:0] dec_threshold;
  logic [ 5:0] dec_depth;
  logic        dec_first;
  logic        dec_last;
  logic [15:0] dec_seq;
  logic        m_axis_tvalid;
  logic        m_axis_tready;
  logic [63:0] m_axis_tdata;
  logic        m_axis_tlast;
  logic        irq;
  logic        beat_trig;
  logic        trig_pulse;

  logic        tap_valid;
  logic [11:0] tap_range;
  logic [15:0] tap_level;
  logic        tap_first;
  logic        tap_last;
  logic [12:0] tap_len;
  logic [ 4:0] tap_m;
  logic [15:0] tap_azim;
  logic [15:0] tap_seq;
  logic        tap_short;
  logic        tap_lost;
  logic        map_valid;
  logic [15:0] map_threshold;
  logic        cm_tap_valid;

  assign trig = trig_pulse | (beat_trig & s_axis_tvalid & s_axis_tready);

  pk_cfar #(
      .WIN_MAX  (WIN_MAX),
      .BUF_DEPTH(BUF_DEPTH)
  ) u_cfar (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tlast (s_axis_tlast),
      .trig         (trig),
      .timebase     (timebase),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (3'b000),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .dec_valid    (dec_valid),
      .dec_hit      (dec_hit),
      .dec_range    (dec_range),
      .dec_level    (dec_level),
      .dec_threshold(dec_threshold),
      .dec_depth    (dec_depth),
      .dec_first    (dec_first),
      .dec_last     (dec_last),
      .dec_seq      (dec_seq),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast),
      .tap_valid    (tap_valid),
      .tap_range    (tap_range),
      .tap_level    (tap_level),
      .tap_first    (tap_first),
      .tap_last     (tap_last),
      .tap_len      (tap_len),
      .tap_m        (tap_m),
      .tap_azim     (tap_azim),
      .tap_seq      (tap_seq),
      .tap_short    (tap_short),
      .tap_lost     (tap_lost),
      .map_valid    (map_valid),
      .map_threshold(map_threshold),
      .irq          (irq)
  );

  // ===========================================================================
  // Clutter map
  // ===========================================================================
  logic        cm_psel;
  logic        cm_penable;
  logic        cm_pwrite;
  logic [11:0] cm_paddr;
  logic [31:0] cm_pwdata;
  logic [31:0] cm_prdata;
  logic        cm_pready;
  logic        cm_pslverr;
  logic        cm_irq;
  logic [ 3:0] m_axi_awcache;
  logic [ 2:0] m_axi_awprot;
  logic [ 3:0] m_axi_arcache;
  logic [ 2:0] m_axi_arprot;

  // The gate-level build runs the netlist, with an RTL copy for the probes.
`ifdef PK_CMAP_GATE
  tb_cmap_gate u_cmap (
`else
  pk_cmap u_cmap (
`endif
      .clk          (clk),
      .rst_n        (cmap_rst_n),
      .tap_valid    (cm_tap_valid),
      .tap_range    (tap_range),
      .tap_level    (tap_level),
      .tap_first    (tap_first),
      .tap_last     (tap_last),
      .tap_len      (tap_len),
      .tap_m        (tap_m),
      .tap_azim     (tap_azim),
      .tap_seq      (tap_seq),
      .tap_short    (tap_short),
      .tap_lost     (tap_lost),
      .map_valid    (map_valid),
      .map_threshold(map_threshold),
      .psel         (cm_psel),
      .penable      (cm_penable),
      .pwrite       (cm_pwrite),
      .paddr        (cm_paddr),
      .pwdata       (cm_pwdata),
      .pstrb        (4'hF),
      .pprot        (3'b000),
      .prdata       (cm_prdata),
      .pready       (cm_pready),
      .pslverr      (cm_pslverr),
      .irq          (cm_irq),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

`ifndef PK_CMAP_GATE
  // The reset synchronizer's stages start unknown in silicon, and the block
  // is undefined until two edges with rst_n low have passed. They start at 0
  // here, as after those edges, so that the bound checkers see the block in
  // reset from the first edge. Every other register keeps its start state.
  initial u_cmap.u_rst_sync.rst_sync_q = '0;
`else
  // The netlist starts from X and leaves it during the long reset. Its RTL
  // copy carries the bound checkers, so its synchronizer starts at 0 as in
  // the RTL builds.
  initial u_cmap.u_rtl.u_rst_sync.rst_sync_q = '0;
`endif

  // ===========================================================================
  // Plot extractor, behind the detector when the case asks for it
  // ===========================================================================
  logic        use_plx;
  logic        plx_psel;
  logic        plx_penable;
  logic        plx_pwrite;
  logic [11:0] plx_paddr;
  logic [31:0] plx_pwdata;
  logic [31:0] plx_prdata;
  logic        plx_pready;
  logic        plx_pslverr;
  logic        plx_tvalid;
  logic        plx_tready;
  logic        plot_tvalid;
  logic        plot_tready;
  logic [63:0] plot_tdata;
  logic        plot_tlast;
  logic        plx_irq;
  logic        sink_ready;

  assign plx_tvalid    = use_plx && m_axis_tvalid;
  assign m_axis_tready = use_plx ? plx_tready : sink_ready;

  pk_plx u_plx (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(plx_tvalid),
      .s_axis_tready(plx_tready),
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
  initial u_cfar.u_rst_sync.rst_sync_q = '0;
  initial u_plx.u_rst_sync.rst_sync_q = '0;

  // ===========================================================================
  // Case data
  // ===========================================================================
  typedef struct {
    byte         kind;
    string       label;
    logic [11:0] addr;
    logic [31:0] data;
    int          hold;
    int          beats;
    int          line;
  } cmap_item_t;

  string       case_dir;
  string       tag;
  int          seed;
  int          watchdog;
  int          max_errors;
  int          sink_pct;
  int          dec_expected;
  cmap_item_t  items[$];
  err_rule_t   rules[$];
  bit          mem_given;
  int          cut_seq[CUTS_MAX];
  int          cut_from[CUTS_MAX];
  int          cuts;
  int          mem_lat_min;
  int          mem_lat_max;
  int          mem_ready_pct;
  int          mem_seed;

  // A cut group reaches pk_cmap only up to a given beat, as when pk_cfar is
  // reset partway through it. The detector itself runs on.
  always_comb begin
    cm_tap_valid = tap_valid;
    for (int i = 0; i < CUTS_MAX; i++)
      if (i < cuts && int'(tap_seq) == cut_seq[i] && int'(tap_range) >= cut_from[i]) cm_tap_valid = 1'b0;
  end

  // ===========================================================================
  // Run state
  // ===========================================================================
  string       first_error;
  bit          hung;
  bit          last_seen[int];
  int          decisions;
  int          records;
  int          rec_beat;
  int          plots;
  longint      last_progress;
  logic [63:0] sink_state;
  logic [63:0] base_now;
  int          resets;
  int          stray_returns;
  longint      aw_handshakes;
  longint      w_inner_beats;
  longint      tap_cycles[$];
  bit          words_written[logic [28:0]];
  logic [63:0] rec_beats[REC_BEATS];

`include "tb_cfar_host.svh"

  // ===========================================================================
  // Reporting
  // ===========================================================================
  function automatic void fail(input string msg);
    errors++;
    if (first_error == "") first_error = msg;
    $error("%s %s", tag, msg);
    if (errors >= max_errors) begin
      $display("TB FAIL test=cmap case=%s %s stopped after %0d errors, first: %s", base_name(case_dir),
               tag, errors, first_error);
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic void setup_fail(input string msg);
    $display("TB FAIL test=cmap case=%s %s %s", base_name(case_dir), tag, msg);
    $fatal(1, "%s", msg);
  endfunction

  function automatic string context_text();
    return $sformatf("[cycle %0d, stim line %0d, apb line %0d]", cycle, stim_line, apb_line);
  endfunction

  function automatic string base_name(input string path);
    int start;
    start = 0;
    for (int i = 0; i < path.len(); i++) if (path.getc(i) == "/" && i + 1 < path.len()) start = i + 1;
    return path.substr(start, path.len() - 1);
  endfunction

  // Lines of a two-instance log carry the instance in front
  function automatic void log_line(input string text);
    if (log_fd == 0) return;
    if (INSTANCES == 1) $fdisplay(log_fd, "%s", text);
    else $fdisplay(log_fd, "I%0d %s", INDEX, text);
  endfunction

  // ===========================================================================
  // Case files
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
    fd = open_case_file({case_dir, "/params.txt"});
    line_no = 0;
    while (next_line(fd, line_no, line)) begin
      if ($sscanf(line, "%s %d", key, value) != 2) setup_fail($sformatf("params.txt unreadable: %s", line));
      if (key == "instances" && value != INSTANCES)
        setup_fail($sformatf("case has %0d instances, testbench built for %0d", value, INSTANCES));
      if (key == "watchdog") watchdog = value;
      if (key == "sink_ready_pct") sink_pct = value;
    end
    $fclose(fd);
  endtask

  // cmap.txt: CW, MEM, LAT, DLY, RERR, WERR, TCUT and RST items
  task automatic load_cmap();
    int          fd;
    int          line_no;
    int          fields;
    int          bin;
    int          n;
    int          place;
    string       line;
    string       kind;
    string       place_word;
    cmap_item_t  c;
    fd = open_case_file(lane_file("cmap"));
    line_no = 0;
    while (next_line(fd, line_no, line)) begin
      c = '{kind: "?", label: "", addr: '0, data: '0, hold: 0, beats: -1, line: line_no};
      void'($sscanf(line, "%s", kind));
      if (kind == "CW") begin
        if ($sscanf(line, "CW %s %h %h", c.label, c.addr, c.data) == 3) c.kind = "W";
      end else if (kind == "RST") begin
        place_word = "";
        if (word_count(line) == 4) void'($sscanf(line, "RST %s %d %s", c.label, c.hold, place_word));
        if (place_word == "return") begin
          c.beats = AT_RETURN;
          fields  = 2;
        end else begin
          fields = word_count(line) == 4 ? $sscanf(line, "RST %s %d %d", c.label, c.hold, c.beats) - 1 :
              $sscanf(line, "RST %s %d", c.label, c.hold);
        end
        if (fields == 2 && c.hold > 0) c.kind = "X";
      end else if (kind == "OPT") begin
        c.kind = "M";
      end else if (kind == "LAT") begin
        if ($sscanf(line, "LAT %s %d %d", c.label, c.hold, c.beats) == 3) c.kind = "L";
      end else if (kind == "DLY") begin
        if ($sscanf(line, "DLY %s %d %d %d", kind, bin, n, place) == 4 && (kind == "R" || kind == "W")) begin
          c.kind = "M";
          tb_cmap.u_mem.add_delay(kind == "R" ? "R" : "W", INDEX, bin, n, place);
        end
      end else if (kind == "TCUT") begin
        if ($sscanf(line, "TCUT %d %d", bin, n) == 2 && cuts < CUTS_MAX) begin
          c.kind = "M";
          cut_seq[cuts]  = bin;
          cut_from[cuts] = n;
          cuts++;
        end
      end else if (kind == "MEM") begin
        if ($sscanf(line, "MEM %d %d %d %d", mem_lat_min, mem_lat_max, mem_ready_pct, mem_seed) == 4) begin
          mem_given = 1;
          c.kind = "M";
        end
      end else if (kind == "RERR" || kind == "WERR") begin
        place  = 0;
        fields = word_count(line) == 4 ? $sscanf(line, "%s %d %d %d", kind, bin, n, place) - 1 :
            $sscanf(line, "%s %d %d", kind, bin, n) - 1;
        if (fields >= 2) begin
          c.kind = "M";
          rules.push_back('{kind: kind == "RERR" ? "R" : "W", port: INDEX, bin: bin, n: n, place: place,
                            resp: rules.size() % 2 == 0 ? RESP_SLVERR : RESP_DECERR, seen: 0,
                            armed: 0});
        end
      end
      if (c.kind == "?") setup_fail($sformatf("%s line %0d unreadable: %s", lane_file("cmap"), line_no, line));
      if (c.kind != "M") items.push_back(c);
    end
    $fclose(fd);
  endtask

  function automatic int word_count(input string line);
    int  words;
    bit  in_word;
    byte ch;
    words  = 0;
    in_word = 0;
    for (int i = 0; i < line.len(); i++) begin
      ch = line.getc(i);
      if (ch == " " || ch == "\t" || ch == "\n") in_word = 0;
      else if (!in_word) begin
        in_word = 1;
        words++;
      end
    end
    return words;
  endfunction

  function automatic int count_lines(input string path);
    int    fd;
    int    line_no;
    int    count;
    string line;
    fd = open_case_file(path);
    line_no = 0;
    count = 0;
    while (next_line(fd, line_no, line)) count++;
    $fclose(fd);
    return count;
  endfunction

  // ===========================================================================
  // Clutter map and plot extractor hosts
  // ===========================================================================
  // With now set the access starts in the current cycle, which the caller
  // has reached at a falling edge.
  task automatic cmap_access(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                             input bit now, output logic [31:0] rdata, output logic err);
    if (!now) @(negedge clk);
    cm_psel    = 1'b1;
    cm_penable = 1'b0;
    cm_pwrite  = write;
    cm_paddr   = addr;
    cm_pwdata  = write ? wdata : 32'h0;
    @(negedge clk);
    cm_penable = 1'b1;
    @(posedge clk);
    while (!cm_pready) @(posedge clk);
    rdata = cm_prdata;
    err   = cm_pslverr;
    if (write) begin
      log_line($sformatf("W %0d %03h %08h %0d", cycle, addr, wdata, err));
      if (addr == CM_BASE && err == 1'b0) base_now = 64'(wdata);
    end
    @(negedge clk);
    cm_psel    = 1'b0;
    cm_penable = 1'b0;
  endtask

  task automatic plx_write(input logic [11:0] addr, input logic [31:0] data);
    @(negedge clk);
    plx_psel    = 1'b1;
    plx_penable = 1'b0;
    plx_pwrite  = 1'b1;
    plx_paddr   = addr;
    plx_pwdata  = data;
    @(negedge clk);
    plx_penable = 1'b1;
    @(posedge clk);
    while (!plx_pready) @(posedge clk);
    if (plx_pslverr !== 1'b0) fail($sformatf("extractor write %03h <= %08h refused", addr, data));
    @(negedge clk);
    plx_psel    = 1'b0;
    plx_penable = 1'b0;
  endtask

  // The reset of pk_cmap and its memory port falls RESET_OFFSET after a
  // rising edge. The next access, a write of the same label or else an ID
  // read, starts in the first cycle after it.
  task automatic cmap_reset(input int hold, input bit write_next, input cmap_item_t next,
                            input bit placed);
    logic [31:0] rdata;
    logic        err;
    if (!placed) begin
      @(posedge clk);
      #RESET_OFFSET;
    end
    log_line($sformatf("X %0d", cycle));
    cmap_rst_n = 1'b0;
    base_now   = '0;
    resets++;
    repeat (hold) @(negedge clk);
    cmap_rst_n = 1'b1;
    if (write_next) begin
      cmap_access(1'b1, next.addr, next.data, 1, rdata, err);
    end else begin
      cmap_access(1'b0, CM_ID, '0, 1, rdata, err);
      if (rdata !== CM_ID_VALUE || err !== 1'b0)
        fail($sformatf("ID read after reset gave %08h pslverr %0d", rdata, err));
    end
  endtask

  // A reset placed in a write burst waits for the burst's AW handshake, or
  // for its given count of W beats that are not the last of their burst.
  // The counters are sampled at the falling edge, after the monitor has
  // seen the rising one.
  task automatic wait_burst(input int beats);
    longint aw_start;
    longint w_start;
    longint waited;
    @(negedge clk);
    aw_start = aw_handshakes;
    w_start  = w_inner_beats;
    waited   = 0;
    while (beats == 0 ? aw_handshakes == aw_start : w_inner_beats - w_start < longint'(beats)) begin
      if (waited++ == BURST_WAIT) begin
        fail($sformatf("no write burst within %0d cycles for a reset after %0d beats", BURST_WAIT, beats));
        return;
      end
      @(negedge clk);
    end
  endtask

  // A reset placed in a return falls RESET_OFFSET after the rising edge of
  // a cycle in which pk_cmap returns a valid map threshold, with an AXI valid
  // high as well when such a cycle comes within RETURN_SEARCH cycles.
  task automatic wait_return();
    longint waited;
    waited = 0;
    forever begin
      @(posedge clk);
      #RESET_OFFSET;
      if (map_valid === 1'b1 &&
          (waited >= RETURN_SEARCH || m_axi_arvalid || m_axi_awvalid || m_axi_wvalid))
        break;
      if (waited++ == BURST_WAIT) begin
        fail($sformatf("no valid return within %0d cycles for a reset", BURST_WAIT));
        return;
      end
    end
    $display("%s reset in a return at cycle %0d, arvalid %0d awvalid %0d wvalid %0d rready %0d bready %0d",
             tag, cycle, m_axi_arvalid, m_axi_awvalid, m_axi_wvalid, m_axi_rready, m_axi_bready);
  endtask

  // Items of a label run when the detector's APB thread reaches that barrier
  task automatic run_items(input string label);
    logic [31:0] rdata;
    logic        err;
    for (int i = 0; i < items.size(); i++) begin
      if (items[i].label != label) continue;
      if (items[i].kind == "X") begin
        if (items[i].beats >= 0) wait_burst(items[i].beats);
        if (items[i].beats == AT_RETURN) wait_return();
        if (i + 1 < items.size() && items[i+1].label == label && items[i+1].kind == "W") begin
          cmap_reset(items[i].hold, 1, items[i+1], items[i].beats == AT_RETURN);
          i++;
        end else begin
          cmap_reset(items[i].hold, 0, items[i], items[i].beats == AT_RETURN);
        end
      end else if (items[i].kind == "L") begin
        tb_cmap.u_mem.set_latency(items[i].hold, items[i].beats);
      end else begin
        cmap_access(1'b1, items[i].addr, items[i].data, 0, rdata, err);
      end
    end
  endtask

  task automatic drive_cmap();
    int seen;
    run_items("0");
    seen = 0;
    while (!(apb_end && seen == apb_barrier.size()) && !hung) begin
      if (seen < apb_barrier.size()) begin
        run_items(apb_barrier[seen]);
        seen++;
      end else begin
        @(posedge clk);
      end
    end
  endtask

  // ===========================================================================
  // Outputs across a fall of rst_n
  // ===========================================================================
  // pk_cmap's rst_n may fall anywhere in a cycle. ARVALID, AWVALID and WVALID
  // must be low from the fall on, since rst_n is also ARESETn of the memory
  // port. Every other output must hold its value until the next rising edge.
  // Its inputs from pk_cfar and APB do not change in that time, and the
  // memory port's outputs into pk_cmap reach no output of it within the
  // cycle. The valids are read one time unit after the fall, which comes
  // RESET_OFFSET after an edge, and all outputs again at the next edge,
  // before its own updates.
  logic [CMAP_OUTPUTS_W-1:0] held_outputs;
  logic [CMAP_OUTPUTS_W-1:0] fall_outputs;
  logic [               2:0] cmap_valids;
  bit                        clock_running = 0;
  int                        reset_falls = 0;

  // every output, with the three valids at 0
  assign held_outputs = {
    map_valid,
    map_threshold,
    cm_prdata,
    cm_pready,
    cm_pslverr,
    cm_irq,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awcache,
    m_axi_awprot,
    1'b0,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    1'b0,
    m_axi_bready,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arcache,
    m_axi_arprot,
    1'b0,
    m_axi_rready
  };

  assign cmap_valids = {m_axi_arvalid, m_axi_awvalid, m_axi_wvalid};

  always @(posedge clk) clock_running = 1;

  always @(negedge cmap_rst_n) begin
    if (clock_running && rst_n === 1'b1) begin
      fall_outputs = held_outputs;
      reset_falls++;
      #1;
      if (cmap_valids !== 3'b000)
        fail($sformatf("reset: pk_cmap ARVALID, AWVALID, WVALID %b after the fall of its rst_n",
                       cmap_valids));
      @(posedge clk);
      if (cmap_valids !== 3'b000)
        fail($sformatf("reset: pk_cmap ARVALID, AWVALID, WVALID %b at the edge after the fall of its rst_n",
                       cmap_valids));
      if (held_outputs !== fall_outputs)
        fail($sformatf("reset: pk_cmap outputs changed between the fall of its rst_n and the next edge, bits %h",
                       held_outputs ^ fall_outputs));
    end
  end

  // ===========================================================================
  // Monitors and log
  // ===========================================================================
  // Every tap beat is answered exactly PK_CMAP_LAT cycles later, and
  // map_valid is low in every other cycle.
  always @(posedge clk) begin
    if (rst_n && cm_tap_valid) begin
      log_line($sformatf("T %0d %0d %0d %04h", cycle, tap_seq, tap_range, tap_level));
      tap_cycles.push_back(cycle + PK_CMAP_LAT);
    end
    if (tap_cycles.size() != 0 && tap_cycles[0] == cycle) begin
      void'(tap_cycles.pop_front());
      log_line($sformatf("M %0d %0d %04h", cycle, map_valid, map_threshold));
    end else if (map_valid === 1'b1) begin
      log_line($sformatf("M %0d %0d %04h", cycle, map_valid, map_threshold));
      stray_returns++;
      fail($sformatf("map_valid high at cycle %0d with no tap beat %0d cycles before", cycle, PK_CMAP_LAT));
    end
  end

  // pk_cmap is in reset in each cycle that comes two cycles after one in
  // which its rst_n is low.
  logic [1:0] cmap_rst_seen = 2'b00;
  logic       cmap_live;

  always @(posedge clk) cmap_rst_seen <= {cmap_rst_seen[0], cmap_rst_n};

  assign cmap_live = cmap_rst_seen[1];

  always @(posedge clk) begin
    if (cmap_live && u_cmap.grp_event)
      log_line($sformatf("G %0d %0d %0d %0d %0d %0d", cycle, u_cmap.grp_seq, u_cmap.grp_bin,
                         u_cmap.grp_mapped, u_cmap.grp_valid, u_cmap.grp_accumulated));
    if (cmap_live && u_cmap.vis_event)
      log_line($sformatf("V %0d %0d %0d %0d", cycle, u_cmap.vis_bin, u_cmap.vis_groups,
                         u_cmap.vis_read_err));
  end

  // time-base value the detector latches at each trigger pulse
  always @(posedge clk) begin
    if (rst_n && trig) log_line($sformatf("P %0d %016h", cycle, timebase));
  end

  always @(posedge clk) begin
    if (rst_n && dec_valid) begin
      decisions++;
      last_progress = cycle;
      if (dec_last) last_seen[int'(dec_seq)] = 1;
      log_line($sformatf("D %0d %0d %0d %0d %04h %04h", cycle, dec_seq, dec_range, dec_hit, dec_level,
                         dec_threshold));
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rec_beat = 0;
    end else if (m_axis_tvalid && m_axis_tready) begin
      last_progress = cycle;
      if (rec_beat < REC_BEATS) rec_beats[rec_beat] = m_axis_tdata;
      rec_beat++;
      if (m_axis_tlast) begin
        if (rec_beat != REC_BEATS) fail($sformatf("record %0d framed over %0d beats", records, rec_beat));
        else log_line($sformatf("R %016h %016h %016h", rec_beats[0], rec_beats[1], rec_beats[2]));
        records++;
        rec_beat = 0;
      end
    end
  end

  always @(posedge clk) begin
    if (plot_tvalid && plot_tready && plot_tlast) plots++;
  end

  // Every burst at its last R beat or its B response, with the cycle of its
  // address handshake and whether any response was an error
  longint      ar_issue [$];
  logic [31:0] ar_addr  [$];
  longint      aw_issue [$];
  logic [31:0] aw_addr  [$];
  bit          r_error;

  always @(posedge clk) begin
    if (!cmap_rst_n) begin
      ar_issue.delete();
      ar_addr.delete();
      aw_issue.delete();
      aw_addr.delete();
      r_error = 0;
    end else begin
      if (m_axi_arvalid && m_axi_arready) begin
        ar_issue.push_back(cycle);
        ar_addr.push_back(m_axi_araddr);
      end
      if (m_axi_awvalid && m_axi_awready) begin
        aw_issue.push_back(cycle);
        aw_addr.push_back(m_axi_awaddr);
      end
      if (m_axi_rvalid && m_axi_rready && ar_issue.size() != 0) begin
        if (m_axi_rresp != RESP_OKAY) r_error = 1;
        if (m_axi_rlast) begin
          log_line($sformatf("Q %0d R %08h %0d %0d", cycle, ar_addr[0], ar_issue[0], r_error));
          void'(ar_issue.pop_front());
          void'(ar_addr.pop_front());
          r_error = 0;
        end
      end
      if (m_axi_bvalid && m_axi_bready && aw_issue.size() != 0) begin
        log_line($sformatf("Q %0d W %08h %0d %0d", cycle, aw_addr[0], aw_issue[0], m_axi_bresp != RESP_OKAY));
        void'(aw_issue.pop_front());
        void'(aw_addr.pop_front());
      end
    end
  end

  always @(posedge clk) begin
    if (cmap_rst_n && m_axi_awvalid && m_axi_awready) aw_handshakes++;
    if (cmap_rst_n && m_axi_wvalid && m_axi_wready && !m_axi_wlast) w_inner_beats++;
  end

  // Words the map wrote through this port, for the final image. Data may
  // come ahead of its address, so bursts of data and addresses pair in
  // order.
  logic [28:0] aw_words  [$];
  int          w_lens    [$];
  int          w_count;

  always @(posedge clk) begin
    logic [28:0] start;
    if (!cmap_rst_n) begin
      aw_words.delete();
      w_lens.delete();
      w_count = 0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) aw_words.push_back(m_axi_awaddr[31:3]);
      if (m_axi_wvalid && m_axi_wready) begin
        w_count++;
        if (m_axi_wlast) begin
          w_lens.push_back(w_count);
          w_count = 0;
        end
      end
      while (aw_words.size() != 0 && w_lens.size() != 0) begin
        start = aw_words.pop_front();
        for (int i = 0; i < w_lens[0]; i++) words_written[start+29'(i)] = 1;
        void'(w_lens.pop_front());
      end
    end
  end

  // report sink with random ready
  always @(posedge clk) begin
    if (!rst_n) begin
      sink_ready  <= 1'b0;
      plot_tready <= 1'b0;
    end else begin
      sink_ready  <= chance(sink_state, sink_pct);
      plot_tready <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && !hung && !cmap_done && cycle - last_progress > longint'(watchdog)) begin
      hung = 1;
      fail($sformatf("watchdog: %0d cycles without progress, decisions %0d of %0d", watchdog, decisions,
                     dec_expected));
    end
  end

  // ===========================================================================
  // Sequencing
  // ===========================================================================
  // The memory is shared, so its timing comes from the first instance's
  // items and each instance adds its own error rules.
  function automatic void setup_memory();
    foreach (rules[k]) tb_cmap.u_mem.rules.push_back(rules[k]);
    if (INDEX == 0) tb_cmap.u_mem.configure(mem_lat_min, mem_lat_max, mem_ready_pct, mem_seed);
  endfunction

  // final image, with no instance in front since the memory is shared
  function automatic void dump_image();
    foreach (words_written[word]) begin
      if (tb_cmap.u_mem.mem.exists(word) && log_fd != 0)
        $fdisplay(log_fd, "Z %08h %016h", {word, 3'b000}, tb_cmap.u_mem.mem[word]);
    end
  endfunction

  task automatic read_counters();
    logic [31:0] rdata;
    logic        err;
    for (int i = 0; i < COUNTERS; i++) begin
      cmap_access(1'b0, 12'h080 + 12'(4 * i), '0, 0, rdata, err);
      if (err !== 1'b0) fail($sformatf("%s read refused", COUNTER_NAME[i]));
      log_line($sformatf("C %s %0d", COUNTER_NAME[i], rdata));
    end
  endtask

  // A random initial state can start the reset low, with no edge for the
  // asynchronous reset, so it is driven high for a moment first.
  initial begin
    cmap_rst_n   = 1'b1;
    #1 cmap_rst_n = 1'b0;
  end

  initial begin
    errors       = 0;
    first_error  = "";
    hung         = 0;
    stim_end     = 0;
    apb_end      = 0;
    decisions    = 0;
    records      = 0;
    plots        = 0;
    resets       = 0;
    aw_handshakes = 0;
    w_inner_beats = 0;
    stray_returns = 0;
    last_progress = 0;
    lane_done    = 1'b0;
    cmap_done    = 1'b0;
    base_now     = '0;
    use_plx      = 1'b0;
    watchdog     = 100000;
    sink_pct     = 100;
    mem_given    = 0;
    cuts         = 0;
    mem_lat_min  = 1;
    mem_lat_max  = 64;
    mem_ready_pct = 100;
    mem_seed     = 1;
    apb_release  = 1'b1;
    cm_psel      = 1'b0;
    cm_penable   = 1'b0;
    cm_pwrite    = 1'b0;
    cm_paddr     = '0;
    cm_pwdata    = '0;
    plx_psel     = 1'b0;
    plx_penable  = 1'b0;
    plx_pwrite   = 1'b0;
    plx_paddr    = '0;
    plx_pwdata   = '0;
    idle_ports();
    tag = $sformatf("inst%0d", INDEX);
    if (!$value$plusargs("case=%s", case_dir)) setup_fail("no +case=DIR given");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_errors=%d", max_errors)) max_errors = 20;
    load_params();
    void'($value$plusargs("sink_ready_pct=%d", sink_pct));
    if ($test$plusargs("plx")) use_plx = 1'b1;
    load_stim(lane_file("stim"));
    load_apb(lane_file("apb"));
    load_cmap();
    dec_expected = count_lines(lane_file("dec_exp"));
    setup_memory();
    sink_state = seed_state(seed, 40 + INDEX);

    #2 wait (rst_n === 1'b1);
    cmap_rst_n = 1'b1;
    @(posedge clk);
    if (use_plx) plx_write(PLX_CTRL, 32'h1);

    fork
      drive_stim();
      drive_apb();
      drive_cmap();
    join

    while (decisions < dec_expected && !hung) @(posedge clk);
    repeat (DRAIN_CYCLES) @(posedge clk);
    if (decisions != dec_expected) fail($sformatf("%0d of %0d decisions seen", decisions, dec_expected));
    if (rec_beat != 0) fail($sformatf("record stream stopped %0d beats into a record", rec_beat));
    cmap_done = 1'b1;

    // counters once the top has seen the memory go quiet
    while (!finish) @(posedge clk);
    read_counters();
    dump_image();
    lane_done = 1'b1;
  end

endmodule
