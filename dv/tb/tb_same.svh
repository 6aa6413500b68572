// =============================================================================
// tb_same.svh : same-cycle request tests of one lane
// =============================================================================
// Included in the tb_lane module body. Internal strobes of the DUT only time
// the stimulus. Every outcome is checked at the ports and registers.

`include "pk_defs.vh"

// -----------------------------------------------------------------------------
// Stimulus values and configurations
// -----------------------------------------------------------------------------
localparam int          SAME_LEN      = 64;
localparam int          SAME_LONG     = 72;
localparam logic [47:0] SAME_NOISE    = 48'h000000_000010;  // I 16, level 8.0
localparam logic [47:0] SAME_TARGET   = 48'h000000_0186A0;  // I 100000
localparam logic [31:0] SAME_OFFSET   = 32'h0000_1000;      // 4.0
localparam logic [31:0] SAME_CFG_A    = 32'h2418_3020;      // CA, N 48, p 24, kos 36, G 2
localparam logic [31:0] SAME_CFG_B    = 32'h0C08_1010;      // CA, N 16, p 8, kos 12, G 1
localparam logic [31:0] SAME_CFG_C    = 32'h1810_2030;      // CA, N 32, p 16, kos 24, G 3
localparam int          SAME_TIMEOUT  = 20000;

// -----------------------------------------------------------------------------
// Event log
// -----------------------------------------------------------------------------
localparam int EV_TAKE      = 0;
localparam int EV_GSTART    = 1;
localparam int EV_DONE      = 2;
localparam int EV_COPY      = 3;
localparam int EV_ING_HDR   = 4;
localparam int EV_DEC_FIRST = 5;
localparam int EV_DEC_LAST  = 6;
localparam int EV_HDR       = 7;
localparam int EV_CNT       = 8;   // plus the counter index, 0 .. 6
localparam int EV_IRQ       = 15;  // plus the interrupt bit, 0 .. 6
localparam int EV_COUNT     = 22;

localparam int CNT_GROUPS_INDEX = 0;
localparam int CNT_PROTO_INDEX  = 2;
localparam int CNT_SWEEPS_INDEX = 6;

longint      ev_cycle[EV_COUNT];
int          ready_parity = -1;
logic [63:0] hdr_time;

// offsets from a port event to the strobe it causes, measured once
longint      d_gstart;
longint      d_ing_hdr;
longint      d_take;
longint      d_groups;
longint      d_done;
longint      d_sweeps;
longint      d_irq_done;
longint      d_proto;
longint      d_irq_proto;

// expected sweeps and records
same_sweep_t exp_sweeps[$];
same_rec_t   exp_recs[$];
int          dec_index;
int          next_seq;
logic [31:0] cur_cfg;
logic        cur_hold;
int          cur_len;
int          last_copy_seq;
int          last_copy_len;

initial foreach (ev_cycle[i]) ev_cycle[i] = -1;

function automatic void ev_mark(input int id);
  ev_cycle[id] = longint'(cycle);
endfunction

`ifndef PK_GATE
always @(posedge clk) begin
  if (rst_n && directed) begin
    if (dut.win_take) ev_mark(EV_TAKE);
    if (dut.ing_group_start) ev_mark(EV_GSTART);
    if (dut.rpt_sweep_done) ev_mark(EV_DONE);
    if (dut.u_csr.u_cfg.commit_copy_det) ev_mark(EV_COPY);
    if (dut.u_ing.ing_hdr_s0) ev_mark(EV_ING_HDR);
    if (dec_valid && dec_first) ev_mark(EV_DEC_FIRST);
    if (dec_valid && dec_last) ev_mark(EV_DEC_LAST);
    if (s_axis_tvalid && s_axis_tready && s_axis_tuser) begin
      ev_mark(EV_HDR);
      hdr_time = timebase;
    end
    for (int i = 0; i < 7; i++) begin
      if (dut.u_csr.u_status.cnt_evt[i]) ev_mark(EV_CNT + i);
      if (dut.u_csr.u_status.irq_evt[i]) ev_mark(EV_IRQ + i);
    end
  end
  if (rst_n && s_axis_tready) ready_parity = int'(cycle[0]);
end
`endif

// -----------------------------------------------------------------------------
// Cycle-exact scheduling
// -----------------------------------------------------------------------------
// A cycle number names the clock period that ends at the edge which samples
// the inputs. Drivers act on the falling edge inside that period.
task automatic wait_neg(input longint at);
  if (longint'(cycle) >= at) fail($sformatf("same: cycle %0d already passed, now %0d", at, cycle));
  while (longint'(cycle) < at) @(negedge clk);
endtask

function automatic longint next_ready(input longint at);
  return (int'(at[0]) == ready_parity) ? at : at + 1;
endfunction

task automatic wait_ev(input int id, input longint after, output longint at);
  longint start;
  start = longint'(cycle);
  while (ev_cycle[id] <= after) begin
    @(negedge clk);
    if (longint'(cycle) - start > SAME_TIMEOUT) begin
      fail($sformatf("same: event %0d not seen within %0d cycles after cycle %0d", id,
                     SAME_TIMEOUT, after));
      at = -1;
      return;
    end
  end
  at = ev_cycle[id];
endtask

task automatic wait_cycles(input int count);
  repeat (count) @(negedge clk);
endtask

// Setup phase in the period before, access phase in period at.
task automatic apb_at(input longint at, input logic write, input logic [11:0] addr,
                      input logic [31:0] wdata, output logic [31:0] rdata, output logic err);
  wait_neg(at - 1);
  psel    = 1'b1;
  penable = 1'b0;
  pwrite  = write;
  paddr   = addr;
  pwdata  = write ? wdata : 32'h0;
  pstrb   = write ? 4'hF : 4'h0;
  wait_neg(at);
  penable = 1'b1;
  @(posedge clk);
  if (pready !== 1'b1) fail($sformatf("same: pready low in the access at cycle %0d", at));
  rdata = prdata;
  err   = pslverr;
  @(negedge clk);
  psel    = 1'b0;
  penable = 1'b0;
endtask

task automatic drive_beat(input longint at, input logic user, input logic last,
                          input logic [47:0] data, input logic with_trig);
  wait_neg(at);
  if (s_axis_tready !== 1'b1) fail($sformatf("same: s_axis_tready low at cycle %0d", at));
  s_axis_tvalid = 1'b1;
  s_axis_tuser  = user;
  s_axis_tlast  = last;
  s_axis_tdata  = data;
  beat_trig     = with_trig;
  wait_neg(at + 1);
  s_axis_tvalid = 1'b0;
  s_axis_tuser  = 1'b0;
  s_axis_tlast  = 1'b0;
  beat_trig     = 1'b0;
endtask

// samples first .. first+count-1 of a sweep, one every two cycles from at
task automatic send_samples(input longint at, input int first, input int count, input int len,
                            input logic [127:0] hits);
  for (int i = first; i < first + count; i++)
    drive_beat(at + 2 * (i - first), 1'b0, i == len - 1, hits[i] ? SAME_TARGET : SAME_NOISE, 1'b0);
endtask

// ---------------------------------------------------------------------------
// Register access
// ---------------------------------------------------------------------------
task automatic reg_write(input logic [11:0] addr, input logic [31:0] data, input logic exp_err = 1'b0);
  logic [31:0] rdata;
  logic        err;
  apb_access(1'b1, addr, data, 4'hF, rdata, err);
  apb_idle();
  if (err !== exp_err)
    fail($sformatf("same: write %03h <= %08h pslverr %0d, expected %0d", addr, data, err, exp_err));
endtask

task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
  logic err;
  apb_access(1'b0, addr, '0, '0, data, err);
  apb_idle();
  if (err !== 1'b0) fail($sformatf("same: read %03h pslverr", addr));
endtask

task automatic reg_expect(input logic [11:0] addr, input logic [31:0] mask, input logic [31:0] value,
                          input string what);
  logic [31:0] data;
  reg_read(addr, data);
  if ((data & mask) !== (value & mask))
    fail($sformatf("same: %s: register %03h reads %08h, expected %08h under mask %08h %s", what,
                   addr, data, value, mask, context_text()));
endtask

function automatic logic [31:0] ctrl_word(input logic enable, input logic commit, input logic hold);
  logic [31:0] word;
  word = '0;
  word[PK_CTRL_ENABLE] = enable;
  word[PK_CTRL_COMMIT] = commit;
  word[PK_CTRL_HOLD]   = hold;
  return word;
endfunction

// ---------------------------------------------------------------------------
// Expected decisions and records
// ---------------------------------------------------------------------------
function automatic int cfg_n(input logic [31:0] cfg);
  return int'(cfg[PK_CFG_N_LSB+:6]);
endfunction

function automatic int cfg_g(input logic [31:0] cfg);
  return int'(cfg[PK_CFG_G_LSB+:3]);
endfunction

// CA reports the window size in use, K alone near the sweep ends
function automatic int depth_at(input int n, input int g, input int len, input int range);
  int half;
  half = n / 2;
  if (range >= g + half && range + g + half <= len - 1) return n;
  return half;
endfunction

function automatic int full_cells(input int n, input int g, input int len);
  int count;
  count = 0;
  for (int r = 0; r < len; r++) if (depth_at(n, g, len, r) == n) count++;
  return count;
endfunction

function automatic void expect_sweep(input int len, input logic [127:0] hits, input logic [31:0] cfg,
                                     input logic [15:0] flags, input logic [15:0] azim);
  same_sweep_t s;
  same_rec_t   r;
  int          dets;
  s = '{seq: next_seq, len: len, n: cfg_n(cfg), g: cfg_g(cfg), hits: hits, flags: flags,
        time_of: hdr_time, azim: azim};
  exp_sweeps.push_back(s);
  dets = 0;
  for (int i = 0; i < len; i++) begin
    if (!hits[i]) continue;
    dets++;
    r = '{summary: 1'b0, seq: next_seq, range: i, depth: depth_at(s.n, s.g, len, i), flags: '0,
          dets: 0, cells: 0, time_of: hdr_time, azim: azim};
    exp_recs.push_back(r);
  end
  r = '{summary: 1'b1, seq: next_seq, range: 0, depth: 0, flags: flags, dets: dets, cells: len,
        time_of: hdr_time, azim: azim};
  exp_recs.push_back(r);
  next_seq++;
endfunction

function automatic void same_decision(input dec_rec_t seen);
  same_sweep_t s;
  dec_rec_t    exp;
  if (exp_sweeps.size() == 0) begin
    fail($sformatf("same: unexpected decision %s %s", dec_text(seen), context_text()));
    return;
  end
  s = exp_sweeps[0];
  exp = '{seq: s.seq & 32'hFFFF, range: dec_index, hit: int'(s.hits[dec_index]), level: seen.level,
          threshold: seen.threshold, depth: depth_at(s.n, s.g, s.len, dec_index),
          first: int'(dec_index == 0), last: int'(dec_index == s.len - 1), line: 0};
  if (seen.seq != exp.seq || seen.range != exp.range || seen.hit != exp.hit ||
      seen.depth != exp.depth || seen.first != exp.first || seen.last != exp.last)
    fail($sformatf("same: decision expected %s, seen %s %s", dec_text(exp), dec_text(seen),
                   context_text()));
  dec_index++;
  if (dec_index == s.len) begin
    dec_index = 0;
    void'(exp_sweeps.pop_front());
  end
endfunction

function automatic void same_record(input logic [63:0] b0, input logic [63:0] b1, input logic [63:0] b2);
  same_rec_t   r;
  logic [63:0] e0;
  logic [63:0] e2;
  logic [63:0] mask0;
  if (exp_recs.size() == 0) begin
    fail($sformatf("same: unexpected record %016h %016h %016h %s", b0, b1, b2, context_text()));
    return;
  end
  r = exp_recs.pop_front();
  if (r.summary) begin
    e0    = {4'h2, 4'h0, 8'h0, r.flags, 16'h0, 16'h0};
    mask0 = '1;
    e2    = {16'(r.seq), r.azim, 3'h0, 13'(r.dets), 3'h0, 13'(r.cells)};
  end else begin
    e0    = {4'h1, 4'h0, 12'(r.range), 6'(r.depth), 38'h0};
    mask0 = {26'h3FF_FFFF, 6'h3F, 32'h0};
    e2    = {16'(r.seq), r.azim, 32'h0};
  end
  if ((b0 & mask0) !== e0 || b1 !== r.time_of || b2 !== e2)
    fail($sformatf("same: %s record seq %0d range %0d expected %016h %016h %016h, seen %016h %016h %016h %s",
                   r.summary ? "summary" : "detection", r.seq, r.range, e0, r.time_of, e2, b0, b1,
                   b2, context_text()));
endfunction

// every expected decision and record seen, and the output quiet
task automatic wait_quiet();
  longint start;
  int     idle;
  start = longint'(cycle);
  idle  = 0;
  while (idle < 64) begin
    @(negedge clk);
    if (exp_sweeps.size() == 0 && exp_recs.size() == 0 && !m_axis_tvalid && !dec_valid) idle++;
    else idle = 0;
    if (longint'(cycle) - start > 4 * SAME_TIMEOUT) begin
      fail($sformatf("same: %0d sweeps and %0d records still expected %s", exp_sweeps.size(),
                     exp_recs.size(), context_text()));
      return;
    end
  end
endtask

// ---------------------------------------------------------------------------
// Groups
// ---------------------------------------------------------------------------
function automatic logic [127:0] targets(input int first, input int second);
  logic [127:0] hits;
  hits = '0;
  if (first >= 0) hits[first] = 1'b1;
  if (second >= 0) hits[second] = 1'b1;
  return hits;
endfunction

// One M = 1 group with its trigger in the header cycle. Returns the header
// and completing beat cycles. The expectation is left to the caller.
task automatic send_group(input longint hdr_at, input int len, input logic [127:0] hits,
                          input logic [15:0] azim, output longint hdr_cycle,
                          output longint last_cycle);
  drive_beat(hdr_at, 1'b1, 1'b0, {32'h0, azim}, 1'b1);
  send_samples(hdr_at + 2, 0, len, len, hits);
  hdr_cycle  = hdr_at;
  last_cycle = hdr_at + 2 * len;
endtask

task automatic set_len(input int len);
  if (len == cur_len) return;
  reg_write(PK_REG_SWEEP_LEN, len);
  cur_len = len;
endtask

task automatic run_group(input int len, input logic [127:0] hits, input logic [15:0] azim);
  longint h;
  longint c;
  set_len(len);
  send_group(next_ready(longint'(cycle) + 4), len, hits, azim, h, c);
  expect_sweep(len, hits, cur_cfg, 16'h0, azim);
endtask

function automatic void check_aligned(input int id, input longint at, input string what);
  if (ev_cycle[id] != at)
    fail($sformatf("same: %s: the strobe came in cycle %0d, the access was in cycle %0d", what,
                   ev_cycle[id], at));
endfunction

// ---------------------------------------------------------------------------
// Set-up and offsets
// ---------------------------------------------------------------------------
task automatic same_setup();
  longint h;
  longint c;
  longint at;
  longint last;
  longint p;
  reg_write(PK_REG_SWEEP_LEN, SAME_LEN);
  cur_len = SAME_LEN;
  reg_write(PK_REG_OFF_CA_FULL, SAME_OFFSET);
  reg_write(PK_REG_OFF_CA_EDGE, SAME_OFFSET);
  reg_write(PK_REG_IRQ_ENABLE, 32'h7F);
  reg_write(PK_REG_CTRL, ctrl_word(1'b1, 1'b1, 1'b0));
  reg_expect(PK_REG_ACT_CFG, '1, SAME_CFG_A, "set-up commit at once");
  reg_expect(PK_REG_CTRL, '1, ctrl_word(1'b1, 1'b0, 1'b0), "set-up CTRL");
  cur_cfg  = SAME_CFG_A;
  cur_hold = 1'b0;
  while (ready_parity < 0) @(negedge clk);

  // one group from idle gives the offsets of its strobes
  send_group(next_ready(longint'(cycle) + 4), SAME_LEN, targets(12, 40), 16'hA000, h, c);
  expect_sweep(SAME_LEN, targets(12, 40), cur_cfg, 16'h0, 16'hA000);
  wait_ev(EV_GSTART, h - 1, at);
  d_gstart = at - h;
  wait_ev(EV_ING_HDR, h - 1, at);
  d_ing_hdr = at - h;
  wait_ev(EV_CNT + CNT_GROUPS_INDEX, c - 1, at);
  d_groups = at - c;
  wait_ev(EV_TAKE, c - 1, at);
  d_take = at - c;
  wait_ev(EV_DEC_LAST, c, last);
  wait_ev(EV_DONE, last - 1, at);
  d_done = at - last;
  wait_ev(EV_CNT + CNT_SWEEPS_INDEX, last - 1, at);
  d_sweeps = at - last;
  wait_ev(EV_IRQ + PK_IRQ_SWEEP_DONE, last - 1, at);
  d_irq_done = at - last;
  wait_quiet();
  last_copy_seq = 0;
  last_copy_len = SAME_LEN;

  // a sample with no open sweep
  p = next_ready(longint'(cycle) + 4);
  drive_beat(p, 1'b0, 1'b0, SAME_NOISE, 1'b0);
  wait_ev(EV_CNT + CNT_PROTO_INDEX, p - 1, at);
  d_proto = at - p;
  wait_ev(EV_IRQ + PK_IRQ_PROTO, p - 1, at);
  d_irq_proto = at - p;
  wait_cycles(8);

  $display("SAME %s offsets: header to group start %0d, to ingest decode %0d; completing beat to take %0d, to group count %0d; last decision to sweep end %0d, to sweep count %0d, to SWEEP_DONE %0d; orphan beat to proto count %0d, to PROTO %0d",
           tag, d_gstart, d_ing_hdr, d_take, d_groups, d_done, d_sweeps, d_irq_done, d_proto,
           d_irq_proto);
  if (d_take < 1 || d_done < 0 || d_sweeps < 0 || d_irq_done < 0 || d_gstart < 0 || d_groups < 0 ||
      d_proto < 0 || d_irq_proto < 0)
    fail("same: a strobe came before the port event that causes it");
endtask

// cycle of the last decision of the sweep whose first decision is awaited
task automatic last_decision_cycle(input int len, output longint last);
  longint first;
  wait_ev(EV_DEC_FIRST, longint'(cycle), first);
  last = first + PK_SLOT * (len - 1);
endtask

// =============================================================================
// Rows of the concurrent request table
// =============================================================================

// ---------------------------------------------------------------------------
// Trigger and header acceptance
// ---------------------------------------------------------------------------
task automatic same_trig_hdr();
  logic [31:0] proto;
  longint      pulse;
  reg_read(PK_REG_CNT_PROTO, proto);

  // an earlier lone trigger, so a missed header trigger shows in the time
  pulse = longint'(cycle) + 3;
  wait_neg(pulse);
  trig_pulse = 1'b1;
  wait_neg(pulse + 1);
  trig_pulse = 1'b0;
  wait_cycles(16);

  run_group(SAME_LEN, targets(30, -1), 16'hA100);
  wait_quiet();
  reg_expect(PK_REG_CNT_PROTO, '1, proto, "trigger and header: CNT_PROTO");
  reg_expect(PK_REG_SUM_FLAGS, 32'h0000_0008, 32'h0, "trigger and header: NO_TRIG");
  reg_expect(PK_REG_SUM_TIME_LO, '1, hdr_time[31:0], "trigger and header: SUM_TIME_LO");
  reg_expect(PK_REG_SUM_TIME_HI, '1, hdr_time[63:32], "trigger and header: SUM_TIME_HI");
  last_copy_seq = next_seq - 1;
  last_copy_len = SAME_LEN;
endtask

// ---------------------------------------------------------------------------
// ENABLE write and a header
// ---------------------------------------------------------------------------
// Headers here carry no trigger, so a header that opens a group is counted
// as NO_TRIG and one that is dropped is not.
task automatic enable_at_header(input logic enable, input longint skew, input string what);
  logic [31:0] proto;
  logic [31:0] rdata;
  logic        err;
  longint      h;
  reg_read(PK_REG_CNT_PROTO, proto);
  h = next_ready(longint'(cycle) + 6);
  fork
    drive_beat(h, 1'b1, 1'b0, 48'h0000_0000_A200, 1'b0);
    apb_at(h + skew, 1'b1, PK_REG_CTRL, ctrl_word(enable, 1'b0, cur_hold), rdata, err);
  join
  if (err !== 1'b0) fail($sformatf("same: %s: CTRL write refused", what));
  if (skew != 0) check_aligned(EV_ING_HDR, h + skew, what);
  wait_cycles(16);
  reg_expect(PK_REG_CNT_PROTO, '1, proto + (enable ? 32'd0 : 32'd1), {what, ": CNT_PROTO"});
  reg_expect(PK_REG_STATUS, 32'h0000_000F, 32'h0, {what, ": both banks free"});
endtask

task automatic same_enable_hdr();
  // set in the header cycle: the header is dropped
  reg_write(PK_REG_CTRL, ctrl_word(1'b0, 1'b0, cur_hold));
  enable_at_header(1'b1, 0, "ENABLE set with a header");

  // cleared in the header cycle: the group opens, then is discarded
  enable_at_header(1'b0, 0, "ENABLE cleared with a header");

  // the same at the cycle in which the ingest decodes the header
  if (d_ing_hdr != 0) begin
    enable_at_header(1'b1, d_ing_hdr, "ENABLE set at the header decode");
    enable_at_header(1'b0, d_ing_hdr, "ENABLE cleared at the header decode");
  end

  // a normal group follows
  reg_write(PK_REG_CTRL, ctrl_word(1'b1, 1'b0, cur_hold));
  run_group(SAME_LEN, targets(33, -1), 16'hA210);
  wait_quiet();
  last_copy_seq = next_seq - 1;
endtask

// ---------------------------------------------------------------------------
// COMMIT write and a group start
// ---------------------------------------------------------------------------
task automatic same_commit_start();
  logic [31:0] rdata;
  logic        err;
  longint      h;
  longint      c;
  longint      at;
  logic [31:0] next_cfg;
  next_cfg = (cur_cfg == SAME_CFG_A) ? SAME_CFG_B : SAME_CFG_A;
  set_len(SAME_LEN);
  reg_write(PK_REG_DET_CFG, next_cfg);
  h  = next_ready(longint'(cycle) + 6);
  at = h + d_gstart;
  fork
    send_group(h, SAME_LEN, targets(20, 50), 16'hA300, h, c);
    apb_at(at, 1'b1, PK_REG_CTRL, ctrl_word(1'b1, 1'b1, cur_hold), rdata, err);
  join
  expect_sweep(SAME_LEN, targets(20, 50), cur_cfg, 16'h0, 16'hA300);
  if (err !== 1'b0) fail("same: COMMIT and group start: CTRL write refused");
  check_aligned(EV_GSTART, at, "COMMIT and group start");
  reg_expect(PK_REG_STATUS, 32'h0000_0060, 32'h0000_0020, "COMMIT and group start: pending, untagged");
  reg_expect(PK_REG_CTRL, 32'h0000_0002, 32'h0000_0002, "COMMIT and group start: COMMIT reads 1");
  reg_expect(PK_REG_ACT_CFG, '1, cur_cfg, "COMMIT and group start: old active set");

  // the next group carries the tag
  run_group(SAME_LEN, targets(7, -1), 16'hA301);
  retag_last(next_cfg);
  reg_expect(PK_REG_STATUS, 32'h0000_0060, 32'h0000_0040, "COMMIT and group start: next group tagged");
  wait_quiet();
  reg_expect(PK_REG_ACT_CFG, '1, next_cfg, "COMMIT and group start: new set after the tagged sweep");
  reg_expect(PK_REG_STATUS, 32'h0000_0060, 32'h0, "COMMIT and group start: commit done");
  reg_expect(PK_REG_IRQ_STATUS, 32'h0000_0040, 32'h0000_0040, "COMMIT and group start: COMMIT_DONE");
  reg_write(PK_REG_IRQ_STATUS, 32'h0000_0040);
  cur_cfg = next_cfg;
  last_copy_seq = next_seq - 1;
endtask

// the newest expected sweep takes a new set and the COMMIT flag
function automatic void retag_last(input logic [31:0] cfg);
  same_sweep_t s;
  same_rec_t   r;
  s = exp_sweeps[exp_sweeps.size()-1];
  s.n = cfg_n(cfg);
  s.g = cfg_g(cfg);
  s.flags[PK_FLAG_COMMIT] = 1'b1;
  exp_sweeps[exp_sweeps.size()-1] = s;
  for (int i = 0; i < exp_recs.size(); i++) begin
    r = exp_recs[i];
    if (r.seq != s.seq) continue;
    if (r.summary) r.flags[PK_FLAG_COMMIT] = 1'b1;
    else r.depth = depth_at(s.n, s.g, s.len, r.range);
    exp_recs[i] = r;
  end
endfunction

// ---------------------------------------------------------------------------
// COMMIT write and a sweep start
// ---------------------------------------------------------------------------
task automatic same_commit_take();
  logic [31:0] rdata;
  logic        err;
  longint      h;
  longint      c;
  longint      at;
  logic [31:0] next_cfg;
  next_cfg = (cur_cfg == SAME_CFG_A) ? SAME_CFG_B : SAME_CFG_A;
  set_len(SAME_LEN);
  reg_write(PK_REG_DET_CFG, next_cfg);
  h  = next_ready(longint'(cycle) + 6);
  at = h + 2 * SAME_LEN + d_take;
  fork
    send_group(h, SAME_LEN, targets(3, 45), 16'hA400, h, c);
    apb_at(at, 1'b1, PK_REG_CTRL, ctrl_word(1'b1, 1'b1, cur_hold), rdata, err);
  join
  expect_sweep(SAME_LEN, targets(3, 45), cur_cfg, 16'h0, 16'hA400);
  if (err !== 1'b0) fail("same: COMMIT and sweep start: CTRL write refused");
  check_aligned(EV_TAKE, at, "COMMIT and sweep start");
  reg_expect(PK_REG_STATUS, 32'h0000_0070, 32'h0000_0030,
             "COMMIT and sweep start: detector busy, pending, untagged");
  reg_expect(PK_REG_CTRL, 32'h0000_0002, 32'h0000_0002, "COMMIT and sweep start: COMMIT reads 1");
  reg_expect(PK_REG_ACT_CFG, '1, cur_cfg, "COMMIT and sweep start: old active set");

  run_group(SAME_LEN, targets(60, -1), 16'hA401);
  retag_last(next_cfg);
  wait_quiet();
  reg_expect(PK_REG_ACT_CFG, '1, next_cfg, "COMMIT and sweep start: new set after the tagged sweep");
  reg_expect(PK_REG_STATUS, 32'h0000_0060, 32'h0, "COMMIT and sweep start: commit done");
  reg_write(PK_REG_IRQ_STATUS, 32'h0000_0040);
  cur_cfg = next_cfg;
  last_copy_seq = next_seq - 1;
endtask

// ---------------------------------------------------------------------------
// Shadow write and the commit copy
// ---------------------------------------------------------------------------
task automatic same_shadow_copy();
  logic [31:0] rdata;
  logic        err;
  longint      h;
  longint      c;
  longint      at;
  longint      last;
  logic [31:0] next_cfg;
  next_cfg = (cur_cfg == SAME_CFG_A) ? SAME_CFG_B : SAME_CFG_A;
  set_len(SAME_LEN);
  reg_write(PK_REG_DET_CFG, next_cfg);

  // an untagged group is open, so the commit waits
  h = next_ready(longint'(cycle) + 4);
  fork
    send_group(h, SAME_LEN, targets(15, -1), 16'hA500, h, c);
    begin
      wait_ev(EV_GSTART, h - 1, at);
      reg_write(PK_REG_CTRL, ctrl_word(1'b1, 1'b1, cur_hold));
    end
  join
  expect_sweep(SAME_LEN, targets(15, -1), cur_cfg, 16'h0, 16'hA500);
  reg_expect(PK_REG_STATUS, 32'h0000_0060, 32'h0000_0020, "shadow write and copy: pending");

  // the tagged group completes once the detector is idle again
  h = next_ready(longint'(cycle) + 4);
  drive_beat(h, 1'b1, 1'b0, 48'h0000_0000_A501, 1'b1);
  send_samples(h + 2, 0, SAME_LEN - 1, SAME_LEN, targets(44, -1));
  wait_ev(EV_DEC_LAST, h, last);
  wait_cycles(32);
  c  = next_ready(longint'(cycle) + 4);
  at = c + d_take;
  fork
    send_samples(c, SAME_LEN - 1, 1, SAME_LEN, targets(44, -1));
    apb_at(at, 1'b1, PK_REG_DET_CFG, SAME_CFG_C, rdata, err);
  join
  expect_sweep(SAME_LEN, targets(44, -1), next_cfg, 16'h0080, 16'hA501);
  if (err !== 1'b1) fail("same: shadow write and copy: write accepted, pslverr expected");
  check_aligned(EV_COPY, at, "shadow write and copy");
  reg_expect(PK_REG_DET_CFG, '1, next_cfg, "shadow write and copy: shadow unchanged");
  reg_expect(PK_REG_ACT_CFG, '1, next_cfg, "shadow write and copy: copied set");
  reg_expect(PK_REG_STATUS, 32'h0000_0060, 32'h0, "shadow write and copy: commit done");
  wait_quiet();
  reg_write(PK_REG_IRQ_STATUS, 32'h0000_0040);
  cur_cfg = next_cfg;
  last_copy_seq = next_seq - 1;
endtask

// ---------------------------------------------------------------------------
// Counter read and its increment
// ---------------------------------------------------------------------------
// A read samples its register in its setup cycle. Skew places that cycle
// relative to the increment: -1 and 0 read the old count, +1 the new one.
task automatic count_read_check(input logic [11:0] addr, input int index, input longint event_at,
                                input longint skew, input logic [31:0] old_count,
                                input logic [31:0] seen, input logic err, input string what);
  logic [31:0] want;
  want = (skew > 0) ? old_count + 32'd1 : old_count;
  if (err !== 1'b0) fail($sformatf("same: %s: read refused", what));
  check_aligned(EV_CNT + index, event_at, what);
  if (seen !== want)
    fail($sformatf("same: %s: read with its setup %0d cycles from the increment gave %0d, expected %0d",
                   what, skew, seen, want));
  reg_expect(addr, '1, old_count + 32'd1, {what, ": after the increment"});
endtask

task automatic proto_read(input longint skew, input string what);
  logic [31:0] old_count;
  logic [31:0] rdata;
  logic        err;
  longint      p;
  reg_read(PK_REG_CNT_PROTO, old_count);
  p = next_ready(longint'(cycle) + 6);
  fork
    drive_beat(p, 1'b0, 1'b0, SAME_NOISE, 1'b0);
    apb_at(p + d_proto + skew + 1, 1'b0, PK_REG_CNT_PROTO, '0, rdata, err);
  join
  count_read_check(PK_REG_CNT_PROTO, CNT_PROTO_INDEX, p + d_proto, skew, old_count, rdata, err,
                   what);
endtask

task automatic sweeps_read(input longint skew, input string what);
  logic [31:0] old_count;
  logic [31:0] rdata;
  logic        err;
  longint      last;
  reg_read(PK_REG_CNT_SWEEPS, old_count);
  run_group(SAME_LEN, targets(-1, -1), 16'hA601);
  last_decision_cycle(SAME_LEN, last);
  apb_at(last + d_sweeps + skew + 1, 1'b0, PK_REG_CNT_SWEEPS, '0, rdata, err);
  count_read_check(PK_REG_CNT_SWEEPS, CNT_SWEEPS_INDEX, last + d_sweeps, skew, old_count, rdata,
                   err, what);
  wait_quiet();
endtask

task automatic same_count_read();
  logic [31:0] old_count;
  logic [31:0] rdata;
  logic        err;
  longint      h;
  longint      c;
  longint      at;

  // protocol error from a sample with no open sweep
  set_len(SAME_LEN);
  proto_read(0, "CNT_PROTO read set up in the increment cycle");
  proto_read(-1, "CNT_PROTO read accessed in the increment cycle");
  proto_read(1, "CNT_PROTO read set up after the increment");

  // completed group
  reg_read(PK_REG_CNT_GROUPS, old_count);
  h  = next_ready(longint'(cycle) + 6);
  at = h + 2 * SAME_LEN + d_groups;
  fork
    send_group(h, SAME_LEN, targets(26, -1), 16'hA600, h, c);
    apb_at(at + 1, 1'b0, PK_REG_CNT_GROUPS, '0, rdata, err);
  join
  expect_sweep(SAME_LEN, targets(26, -1), cur_cfg, 16'h0, 16'hA600);
  count_read_check(PK_REG_CNT_GROUPS, CNT_GROUPS_INDEX, at, 0, old_count, rdata, err,
                   "CNT_GROUPS read set up in the increment cycle");
  wait_quiet();

  // completed sweep, counted with its last decision
  sweeps_read(0, "CNT_SWEEPS read set up at the last decision");
  sweeps_read(1, "CNT_SWEEPS read set up after the last decision");
  last_copy_seq = next_seq - 1;
endtask

// ---------------------------------------------------------------------------
// HIST or SUM read and the end of a sweep
// ---------------------------------------------------------------------------
// The copy is taken with the last decision. Skew places the setup cycle of
// the read relative to it.
task automatic copy_read_at_end(input int len, input logic [11:0] addr, input longint skew,
                                input logic [31:0] seen_value, input logic [31:0] new_value,
                                input string what);
  logic [31:0] rdata;
  logic        err;
  longint      last;
  run_group(len, targets(10, -1), 16'hA700);
  last_decision_cycle(len, last);
  apb_at(last + d_done + skew + 1, 1'b0, addr, '0, rdata, err);
  if (err !== 1'b0) fail($sformatf("same: %s: read refused", what));
  check_aligned(EV_DONE, last + d_done, what);
  if (rdata !== seen_value)
    fail($sformatf("same: %s: read gave %0d, expected %0d", what, rdata, seen_value));
  wait_quiet();
  reg_expect(addr, '1, new_value, {what, ": new copy"});
  last_copy_seq = next_seq - 1;
  last_copy_len = len;
endtask

task automatic same_copy_read();
  int n;
  int g;
  n = cfg_n(cur_cfg);
  g = cfg_g(cur_cfg);
  copy_read_at_end(SAME_LONG, PK_REG_SUM_CELLS, 0, last_copy_len, SAME_LONG,
                   "SUM_CELLS read set up at the sweep end");
  copy_read_at_end(SAME_LEN, PK_REG_HIST + 12'(4 * n), 0, full_cells(n, g, SAME_LONG),
                   full_cells(n, g, SAME_LEN), "HIST read set up at the sweep end");
  copy_read_at_end(SAME_LEN, PK_REG_SUM_SEQ, -1, next_seq - 1, next_seq,
                   "SUM_SEQ read accessed at the sweep end");
  copy_read_at_end(SAME_LEN, PK_REG_SUM_SEQ, 1, next_seq, next_seq,
                   "SUM_SEQ read set up after the sweep end");
endtask

// ---------------------------------------------------------------------------
// HOLD write and the end of a sweep
// ---------------------------------------------------------------------------
task automatic hold_at_end(input int len, input logic hold, input int copy_seq, input string what);
  logic [31:0] rdata;
  logic        err;
  longint      last;
  run_group(len, targets(-1, -1), 16'hA800);
  last_decision_cycle(len, last);
  apb_at(last + d_done, 1'b1, PK_REG_CTRL, ctrl_word(1'b1, 1'b0, hold), rdata, err);
  if (err !== 1'b0) fail($sformatf("same: %s: CTRL write refused", what));
  check_aligned(EV_DONE, last + d_done, what);
  cur_hold = hold;
  wait_quiet();
  reg_expect(PK_REG_SUM_SEQ, '1, copy_seq, {what, ": SUM_SEQ"});
  reg_expect(PK_REG_STATUS, 32'h0000_0080, {24'h0, hold, 7'h0}, {what, ": HOLD in force"});
endtask

task automatic same_hold_end();
  int seq;
  // set at the end: that sweep still updates the copy, the next does not
  seq = next_seq;
  hold_at_end(SAME_LONG, 1'b1, seq, "HOLD set at the sweep end");
  run_group(SAME_LEN, targets(-1, -1), 16'hA801);
  wait_quiet();
  reg_expect(PK_REG_SUM_SEQ, '1, seq, "HOLD set at the sweep end: frozen copy");
  reg_expect(PK_REG_SUM_CELLS, '1, SAME_LONG, "HOLD set at the sweep end: frozen cells");

  // cleared at the end: that sweep is discarded, the next updates the copy
  hold_at_end(SAME_LEN, 1'b0, seq, "HOLD cleared at the sweep end");
  run_group(SAME_LEN, targets(-1, -1), 16'hA802);
  wait_quiet();
  reg_expect(PK_REG_SUM_SEQ, '1, next_seq - 1, "HOLD cleared at the sweep end: copy updated");
  reg_expect(PK_REG_SUM_CELLS, '1, SAME_LEN, "HOLD cleared at the sweep end: cells updated");
  last_copy_seq = next_seq - 1;
  last_copy_len = SAME_LEN;
endtask

// ---------------------------------------------------------------------------
// IRQ_STATUS clear and a new event on that bit
// ---------------------------------------------------------------------------
task automatic irq_clear_check(input int bit_index, input longint at, input logic err,
                               input string what);
  logic [31:0] mask;
  mask = 32'h1 << bit_index;
  if (err !== 1'b0) fail($sformatf("same: %s: IRQ_STATUS write refused", what));
  check_aligned(EV_IRQ + bit_index, at, what);
  wait_cycles(2);
  reg_expect(PK_REG_IRQ_STATUS, mask, mask, {what, ": bit kept"});
  if (irq !== 1'b1) fail($sformatf("same: %s: irq low with the bit set and enabled", what));
  reg_write(PK_REG_IRQ_STATUS, mask);
  reg_expect(PK_REG_IRQ_STATUS, mask, 32'h0, {what, ": bit cleared by a later write"});
endtask

task automatic same_irq_clear();
  logic [31:0] rdata;
  logic        err;
  longint      last;
  longint      p;

  // SWEEP_DONE, already set by earlier sweeps
  reg_expect(PK_REG_IRQ_STATUS, 32'h1, 32'h1, "IRQ clear and SWEEP_DONE: set old_count");
  run_group(SAME_LEN, targets(-1, -1), 16'hA900);
  last_decision_cycle(SAME_LEN, last);
  apb_at(last + d_irq_done, 1'b1, PK_REG_IRQ_STATUS, 32'h1, rdata, err);
  irq_clear_check(PK_IRQ_SWEEP_DONE, last + d_irq_done, err, "IRQ clear and SWEEP_DONE");
  wait_quiet();

  // PROTO from a sample with no open sweep
  p = next_ready(longint'(cycle) + 6);
  drive_beat(p, 1'b0, 1'b0, SAME_NOISE, 1'b0);
  wait_cycles(8);
  reg_expect(PK_REG_IRQ_STATUS, 32'h8, 32'h8, "IRQ clear and PROTO: set old_count");
  p = next_ready(longint'(cycle) + 6);
  fork
    drive_beat(p, 1'b0, 1'b0, SAME_NOISE, 1'b0);
    apb_at(p + d_irq_proto, 1'b1, PK_REG_IRQ_STATUS, 32'h8, rdata, err);
  join
  irq_clear_check(PK_IRQ_PROTO, p + d_irq_proto, err, "IRQ clear and PROTO");
  last_copy_seq = next_seq - 1;
endtask

// ---------------------------------------------------------------------------
// Summary and a later sweep's detection waiting together
// ---------------------------------------------------------------------------
task automatic same_sum_first();
  longint first;
  longint at;
  dir_stall = 1'b1;
  run_group(SAME_LEN, targets(5, 20), 16'hAA00);
  run_group(SAME_LEN, targets(2, 30), 16'hAA01);

  // release once the second sweep's first detection is queued
  wait_ev(EV_DEC_LAST, longint'(cycle), at);
  wait_ev(EV_DEC_FIRST, at, first);
  wait_neg(first + PK_SLOT * 2 + 16);
  if (!m_axis_tvalid) fail("same: summary first: no record waiting at the sink");
  dir_stall = 1'b0;
  wait_quiet();
  last_copy_seq = next_seq - 1;
endtask

// =============================================================================
// Test entry
// =============================================================================
task automatic same_cycle_run();
  string test_name;
  bit    all;
`ifdef PK_GATE
  $fatal(1, "%s same-cycle tests time their stimulus on the RTL hierarchy", tag);
`endif
  if (!$value$plusargs("test=%s", test_name)) test_name = "same_cycle";
  all = test_name == "same_cycle";
  clear_run_state();
  ready_pct   = 100;
  stall_from  = -1;
  stall_until = -1;
  exp_sweeps.delete();
  exp_recs.delete();
  dec_index   = 0;
  next_seq    = 0;
  dir_stall   = 1'b0;
  directed    = 1'b1;
  wait_cycles(4);
  same_setup();
  if (all || test_name == "same_trig_hdr") same_trig_hdr();
  if (all || test_name == "same_enable_hdr") same_enable_hdr();
  if (all || test_name == "same_commit_start") same_commit_start();
  if (all || test_name == "same_commit_take") same_commit_take();
  if (all || test_name == "same_shadow_copy") same_shadow_copy();
  if (all || test_name == "same_count_read") same_count_read();
  if (all || test_name == "same_copy_read") same_copy_read();
  if (all || test_name == "same_hold_end") same_hold_end();
  if (all || test_name == "same_irq_clear") same_irq_clear();
  if (all || test_name == "same_sum_first") same_sum_first();
  wait_quiet();
  $display("SAME %s %s done: %0d groups, %0d decisions, %0d records", tag, test_name, next_seq,
           dec_seen, rec_seen);
  dec_total = dec_seen;
  rec_total = rec_seen;
  directed  = 1'b0;
  idle_ports();
endtask
