// =============================================================================
// cmap_axi_mem.sv : sparse AXI4 memory with random timing
// =============================================================================

module cmap_axi_mem #(
    parameter int OUTSTANDING = 8
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic [31:0] s_axi_awaddr,
    input  logic [ 7:0] s_axi_awlen,
    input  logic [ 2:0] s_axi_awsize,
    input  logic [ 1:0] s_axi_awburst,
    input  logic        s_axi_awvalid,
    output logic        s_axi_awready,
    input  logic [63:0] s_axi_wdata,
    input  logic [ 7:0] s_axi_wstrb,
    input  logic        s_axi_wlast,
    input  logic        s_axi_wvalid,
    output logic        s_axi_wready,
    output logic [ 1:0] s_axi_bresp,
    output logic        s_axi_bvalid,
    input  logic        s_axi_bready,
    input  logic [31:0] s_axi_araddr,
    input  logic [ 7:0] s_axi_arlen,
    input  logic [ 2:0] s_axi_arsize,
    input  logic [ 1:0] s_axi_arburst,
    input  logic        s_axi_arvalid,
    output logic        s_axi_arready,
    output logic [63:0] s_axi_rdata,
    output logic [ 1:0] s_axi_rresp,
    output logic        s_axi_rlast,
    output logic        s_axi_rvalid,
    input  logic        s_axi_rready
);

  import cmap_tb_pkg::*;

  localparam int PORTS = 2;

  typedef struct {
    logic [31:0] addr;
    int          len;
    longint      due;
    int          err_beat;
    logic [1:0]  resp;
    int          rule;
  } read_t;

  typedef struct {
    logic [31:0] addr;
    int          len;
    longint      start;
    longint      due;
    int          latency;
    bit          timed;
    logic [1:0]  resp;
    int          rule;
  } write_t;

  // ===========================================================================
  // Settings, written by the testbench before traffic starts
  // ===========================================================================
  int          lat_min   = 1;
  int          lat_max   = 1;
  int          ready_pct = 100;
  logic [31:0] base      [PORTS] = '{default: '0};
  err_rule_t   rules     [$];
  err_event_t  events    [$];
  longint      cycle     = 0;

  logic [63:0] ar_state = seed_state(1, 1);
  logic [63:0] aw_state = seed_state(1, 2);
  logic [63:0] w_state = seed_state(1, 3);
  logic [63:0] r_state = seed_state(1, 4);
  logic [63:0] b_state = seed_state(1, 5);
  logic [63:0] lat_state = seed_state(1, 6);

  function automatic void configure(input int min_cycles, input int max_cycles, input int pct,
                                    input int seed);
    lat_min   = min_cycles;
    lat_max   = max_cycles;
    ready_pct = pct;
    ar_state  = seed_state(seed, 1);
    aw_state  = seed_state(seed, 2);
    w_state   = seed_state(seed, 3);
    r_state   = seed_state(seed, 4);
    b_state   = seed_state(seed, 5);
    lat_state = seed_state(seed, 6);
  endfunction

  function automatic void add_rule(input byte kind, input int port, input int bin, input int n,
                                   input int place, input logic [1:0] resp);
    rules.push_back('{kind: kind, port: port, bin: bin, n: n, place: place, resp: resp, seen: 0,
                      armed: 0});
  endfunction

  function automatic void set_latency(input int min_cycles, input int max_cycles);
    lat_min = min_cycles;
    lat_max = max_cycles;
  endfunction

  function automatic void set_base(input int port, input logic [31:0] value);
    base[port] = value;
  endfunction

  // ===========================================================================
  // Sparse store, one 64-bit word per key
  // ===========================================================================
  logic [63:0] mem             [logic [28:0]];
  int          unwritten_reads = 0;

  function automatic logic [63:0] read_word(input logic [28:0] word);
    if (mem.exists(word)) return mem[word];
    unwritten_reads++;
    return {3'b0, word, 3'b0, word};
  endfunction

  function automatic void write_word(input logic [28:0] word, input logic [63:0] data,
                                     input logic [7:0] strb);
    logic [63:0] old;
    old = mem.exists(word) ? mem[word] : '0;
    for (int i = 0; i < 8; i++) if (strb[i]) old[8*i+:8] = data[8*i+:8];
    if (strb != 0) mem[word] = old;
  endfunction

  // ===========================================================================
  // Error rules
  // ===========================================================================
  // A burst at a row start begins a new row access. The rule fires in the
  // burst that holds its beat (reads) or that is its burst (writes), and
  // returns the beat of that burst that carries the error.
  localparam int BURST_BYTES = 128;

  function automatic int match_rule(input byte kind, input logic [31:0] addr, input int len,
                                    output int beat);
    int hit;
    int burst;
    hit   = -1;
    beat  = -1;
    burst = int'(addr[ROW_SHIFT-1:0]) / BURST_BYTES;
    foreach (rules[i]) begin
      if (rules[i].kind != kind ||
          addr[31:ROW_SHIFT] != (base[rules[i].port] >> ROW_SHIFT) + rules[i].bin)
        continue;
      if (burst == 0) begin
        rules[i].armed = rules[i].seen == rules[i].n;
        rules[i].seen++;
      end
      if (!rules[i].armed || hit >= 0) continue;
      if (kind == "R" && rules[i].place / 16 == burst && rules[i].place % 16 <= len) begin
        hit  = i;
        beat = rules[i].place % 16;
      end
      if (kind == "W" && rules[i].place == burst) hit = i;
      if (hit >= 0) rules[i].armed = 0;
    end
    return hit;
  endfunction

  // ===========================================================================
  // Delay rules
  // ===========================================================================
  // A delay rule gives every burst of the n-th row read or write of one bin
  // a fixed latency in place of the drawn one. Responses stay in order, so
  // a delayed row also holds back the rows behind it.
  typedef struct {
    byte kind;
    int  port;
    int  bin;
    int  n;
    int  cycles;
    int  seen;
    bit  armed;
  } delay_rule_t;

  delay_rule_t delays[$];

  function automatic void add_delay(input byte kind, input int port, input int bin, input int n,
                                    input int cycles);
    delays.push_back('{kind: kind, port: port, bin: bin, n: n, cycles: cycles, seen: 0, armed: 0});
  endfunction

  function automatic int rule_latency(input byte kind, input logic [31:0] addr);
    int cycles;
    cycles = -1;
    foreach (delays[i]) begin
      if (delays[i].kind != kind ||
          addr[31:ROW_SHIFT] != (base[delays[i].port] >> ROW_SHIFT) + delays[i].bin)
        continue;
      if (addr[ROW_SHIFT-1:0] == 0) begin
        delays[i].armed = delays[i].seen == delays[i].n;
        delays[i].seen++;
      end
      if (delays[i].armed && cycles < 0) cycles = delays[i].cycles;
    end
    return cycles;
  endfunction

  function automatic void note_error(input int rule, input byte kind, input logic [1:0] resp);
    events.push_back('{cycle: cycle, kind: kind, port: rules[rule].port, bin: rules[rule].bin,
                       resp: resp});
  endfunction

  // ===========================================================================
  // Queues
  // ===========================================================================
  read_t       reads     [$];
  write_t      writes    [$];
  logic [63:0] w_data    [$];
  logic [ 7:0] w_strb    [$];
  longint      w_ends    [$];
  int          w_lens    [$];
  int          w_beats;
  int          r_beat;
  longint      r_last_due;
  longint      b_last_due;

  int          reads_done  = 0;
  int          writes_done = 0;
  int          peak_reads  = 0;
  int          peak_writes = 0;

  function automatic int draw_latency();
    return draw_between(lat_state, lat_min, lat_max);
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // ===========================================================================
  // Channels
  // ===========================================================================
  a_reset_idle :
  assert property (@(posedge clk) !rst_n |-> !s_axi_arvalid && !s_axi_awvalid && !s_axi_wvalid)
  else begin
    assert_failures++;
    $error("memory: master valid high while rst_n is low");
  end

  always @(posedge clk or negedge rst_n) begin
    read_t  rd;
    write_t wr;
    int     rule;
    int     beat;
    int     latency;
    bit     r_free;
    bit     b_free;

    if (!rst_n) begin
      reads.delete();
      writes.delete();
      w_data.delete();
      w_strb.delete();
      w_ends.delete();
      w_lens.delete();
      w_beats       = 0;
      r_beat        = 0;
      r_last_due    = 0;
      b_last_due    = 0;
      s_axi_arready <= 1'b0;
      s_axi_awready <= 1'b0;
      s_axi_wready  <= 1'b0;
      s_axi_rvalid  <= 1'b0;
      s_axi_rlast   <= 1'b0;
      s_axi_rdata   <= '0;
      s_axi_rresp   <= '0;
      s_axi_bvalid  <= 1'b0;
      s_axi_bresp   <= '0;
    end else begin

      // Address and data acceptance
      if (s_axi_arvalid && s_axi_arready) begin
        rule = match_rule("R", s_axi_araddr, int'(s_axi_arlen), beat);
        rd = '{addr: s_axi_araddr, len: int'(s_axi_arlen), due: 0, err_beat: beat, resp: RESP_OKAY,
               rule: rule};
        latency = rule_latency("R", s_axi_araddr);
        rd.due  = cycle + longint'(latency >= 0 ? latency : draw_latency());
        if (rd.due < r_last_due) rd.due = r_last_due;
        r_last_due = rd.due;
        if (rule >= 0) rd.resp = rules[rule].resp;
        reads.push_back(rd);
        if (reads.size() > peak_reads) peak_reads = reads.size();
      end

      if (s_axi_awvalid && s_axi_awready) begin
        rule = match_rule("W", s_axi_awaddr, int'(s_axi_awlen), beat);
        wr = '{addr: s_axi_awaddr, len: int'(s_axi_awlen), start: cycle, due: 0,
               latency: rule_latency("W", s_axi_awaddr), timed: 0,
               resp: rule >= 0 ? rules[rule].resp : RESP_OKAY, rule: rule};
        writes.push_back(wr);
        if (writes.size() > peak_writes) peak_writes = writes.size();
      end

      if (s_axi_wvalid && s_axi_wready) begin
        w_data.push_back(s_axi_wdata);
        w_strb.push_back(s_axi_wstrb);
        w_beats++;
        if (s_axi_wlast) begin
          w_ends.push_back(cycle);
          w_lens.push_back(w_beats);
          w_beats = 0;
        end
      end

      s_axi_arready <= reads.size() < OUTSTANDING && chance(ar_state, ready_pct);
      s_axi_awready <= writes.size() < OUTSTANDING && chance(aw_state, ready_pct);
      s_axi_wready  <= w_data.size() < 16 * OUTSTANDING && chance(w_state, ready_pct);

      // Read data, sampled from the store as each beat is offered
      r_free = !s_axi_rvalid;
      if (s_axi_rvalid && s_axi_rready) begin
        rd = reads[0];
        if (r_beat == rd.err_beat) note_error(rd.rule, "R", rd.resp);
        r_free = 1;
        if (r_beat == rd.len) begin
          void'(reads.pop_front());
          r_beat = 0;
          reads_done++;
        end else begin
          r_beat++;
        end
      end
      if (r_free) begin
        if (reads.size() != 0 && reads[0].due <= cycle && chance(r_state, ready_pct)) begin
          rd = reads[0];
          s_axi_rvalid <= 1'b1;
          s_axi_rdata  <= read_word(29'((rd.addr >> 3) + 32'(r_beat)));
          s_axi_rresp  <= r_beat == rd.err_beat ? rd.resp : RESP_OKAY;
          s_axi_rlast  <= r_beat == rd.len;
        end else begin
          s_axi_rvalid <= 1'b0;
        end
      end

      // Write responses, in order, once a burst's data is in and its time is up
      b_free = !s_axi_bvalid;
      if (s_axi_bvalid && s_axi_bready) begin
        wr = writes.pop_front();
        if (wr.rule >= 0) note_error(wr.rule, "W", wr.resp);
        b_free = 1;
        writes_done++;
      end
      if (writes.size() != 0 && !writes[0].timed && w_ends.size() != 0) begin
        writes[0].due = (w_ends[0] > writes[0].start ? w_ends[0] : writes[0].start) +
            longint'(writes[0].latency >= 0 ? writes[0].latency : draw_latency());
        if (writes[0].due < b_last_due) writes[0].due = b_last_due;
        b_last_due = writes[0].due;
        writes[0].timed = 1;
      end
      if (b_free) begin
        if (writes.size() != 0 && writes[0].timed && writes[0].due <= cycle &&
            chance(b_state, ready_pct)) begin
          commit(writes[0]);
          s_axi_bvalid <= 1'b1;
          s_axi_bresp  <= writes[0].resp;
        end else begin
          s_axi_bvalid <= 1'b0;
        end
      end
    end
  end

  // The burst's data is stored when its response is given, so that a read
  // that overtakes an unanswered write returns the old row. A burst answered
  // with an error is stored all the same.
  task automatic commit(input write_t wr);
    int beats;
    beats = w_lens.pop_front();
    void'(w_ends.pop_front());
    if (beats != wr.len + 1) begin
      assert_failures++;
      $error("memory: write burst at %08h carried %0d beats for AWLEN %0d", wr.addr, beats, wr.len);
    end
    for (int i = 0; i < beats; i++) begin
      write_word(29'((wr.addr >> 3) + 32'(i)), w_data[0], w_strb[0]);
      void'(w_data.pop_front());
      void'(w_strb.pop_front());
    end
  endtask

  // ===========================================================================
  // Final image, one line per word ever written
  // ===========================================================================
  function automatic void dump(input int fd, input logic [31:0] low, input logic [31:0] high);
    foreach (mem[word]) begin
      if ({word, 3'b0} >= low && {word, 3'b0} < high) $fdisplay(fd, "Z %08h %016h", {word, 3'b0}, mem[word]);
    end
  endfunction

endmodule
