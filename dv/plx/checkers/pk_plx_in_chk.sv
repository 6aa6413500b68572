// =============================================================================
// pk_plx_in_chk.sv : input port, record FIFO and sequencer assertions
// =============================================================================

module pk_plx_in_chk #(
    parameter int DEPTH = 128,
    parameter int PTR_W = 7
) (
    input logic           clk,
    input logic           rst_n,
    input logic           s_axis_tvalid,
    input logic           s_axis_tready,
    input logic [   63:0] s_axis_tdata,
    input logic           s_axis_tlast,
    input logic           prs_wr,
    input logic [PTR_W:0] fifo_count,
    input logic           fifo_rd_inflight,
    input logic           pf_full,
    input logic           pf_empty,
    input logic           seq_pop,
    input logic           in_valid,
    input logic           run_in_ready,
    input logic [    1:0] in_kind,
    input logic [   11:0] in_range,
    input logic [   15:0] in_level,
    input logic [   15:0] in_weight,
    input logic           in_incomplete,
    input logic [   15:0] in_sw_seq,
    input logic           in_enabled,
    input logic           in_sweep,
    input logic           in_flush,
    input logic           asc_flush_done,
    input logic           asc_pass_done,
    input logic           in_rec_ok,
    input logic           in_rec_err,
    input logic           hd_end_prev,
    input logic [   15:0] hd_seq,
    input logic [    1:0] sq_state,
    input logic           sq_prev_done,
    input logic           in_stalled,
    input logic           seq_stall_end,
    input logic           prs_sum,
    input logic [   15:0] prs_seq,
    input logic [   11:0] prs_range,
    input logic [   15:0] prs_level,
    input logic [   15:0] prs_weight,
    input logic [PTR_W:0] fifo_wr_ptr,
    input logic [PTR_W:0] fifo_rd_ptr,
    input logic           fifo_rdata_sum,
    input logic           hd_sum,
    input logic [   11:0] hd_range,
    input logic           det_go
);

  default clocking in_cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam logic [1:0] KIND_START = 2'd0;
  localparam logic [1:0] SQ_IDLE = 2'd0;
  localparam logic [1:0] SQ_SWEEP = 2'd1;
  localparam logic [1:0] SQ_PASS = 2'd2;
  localparam logic [1:0] SQ_FLUSH = 2'd3;

  // ---------------------------------------------------------------------------
  // Port and FIFO
  // ---------------------------------------------------------------------------
  a_tready_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !s_axis_tready)
  else $error("tready high in reset");

  a_fifo_no_overflow :
  assert property (prs_wr |-> fifo_count < (PTR_W + 1)'(DEPTH))
  else $error("record written into a full input FIFO");

  a_prefetch_no_overflow :
  assert property (fifo_rd_inflight |-> !pf_full)
  else $error("prefetch written while full");

  a_prefetch_no_underflow :
  assert property (seq_pop |-> !pf_empty)
  else $error("record taken from an empty prefetch");

  // ---------------------------------------------------------------------------
  // Item handshake
  // ---------------------------------------------------------------------------
  a_item_hold :
  assert property (in_valid && !run_in_ready |=> in_valid && $stable(
      {in_kind, in_range, in_level, in_weight, in_incomplete}
  ))
  else $error("item changed or dropped while stalled");

  a_item_enabled :
  assert property (in_valid |-> in_enabled)
  else $error("item sent while plots are not formed");

  // ---------------------------------------------------------------------------
  // Sweep sequencing
  // ---------------------------------------------------------------------------
  a_flush_between :
  assert property (in_flush |-> !in_sweep && !in_valid && sq_state == SQ_FLUSH)
  else $error("flush started inside a sweep or with an item pending");

  a_start_idle :
  assert property (in_valid && in_kind == KIND_START && !$past(
      in_valid && !run_in_ready
  ) |-> $past(
      sq_state == SQ_IDLE || (sq_state == SQ_PASS && asc_pass_done)
  ))
  else $error("START while a sweep was in progress");

  a_pass_expected :
  assert property (asc_pass_done |-> sq_state == SQ_PASS)
  else $error("pass done without a pass");

  a_flush_expected :
  assert property (asc_flush_done |-> sq_state == SQ_FLUSH)
  else $error("flush done without a flush");

  a_stall_end_idle :
  assert property (seq_stall_end |-> in_stalled && pf_empty && sq_state == SQ_SWEEP)
  else $error("sweep ended by a stall while its records were still coming");

  // The parser and the sequencer agree on where sweeps end
  a_idle_head_starts :
  assert property (sq_state == SQ_IDLE && !pf_empty && hd_end_prev |-> sq_prev_done)
  else $error("head ends a sweep that is not in progress");

  a_sweep_head_belongs :
  assert property (sq_state == SQ_SWEEP && !pf_empty && !sq_prev_done && hd_seq != in_sw_seq |->
                   hd_end_prev)
  else $error("head of sequence %0h inside sweep %0h", hd_seq, in_sw_seq);

  // ---------------------------------------------------------------------------
  // One verdict per record
  // ---------------------------------------------------------------------------
  // A verdict leaves two cycles after the beat that decides it, so the port
  // beats are delayed by as much and each tlast group is judged in step.
  localparam logic [3:0] TYPE_DET = 4'h1;
  localparam logic [3:0] TYPE_SUM = 4'h2;
  localparam logic [1:0] KIND_DET = 2'd1;
  localparam logic [1:0] KIND_END = 2'd2;

  logic [1:0] chk_beat_q;
  logic [1:0] chk_last_q;
  logic [3:0] chk_type_q[2];
  logic       chk_grp_open;
  logic [3:0] chk_grp_type;
  logic       chk_grp_judged;

  wire chk_verdict = in_rec_ok || in_rec_err;
  wire chk_grp_end = chk_beat_q[1] && chk_last_q[1];
  wire [3:0] chk_type = chk_grp_open ? chk_grp_type : chk_type_q[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_beat_q     <= '0;
      chk_last_q     <= '0;
      chk_type_q[0]  <= '0;
      chk_type_q[1]  <= '0;
      chk_grp_open   <= 1'b0;
      chk_grp_type   <= '0;
      chk_grp_judged <= 1'b0;
    end else begin
      chk_beat_q    <= {chk_beat_q[0], s_axis_tvalid && s_axis_tready};
      chk_last_q    <= {chk_last_q[0], s_axis_tlast};
      chk_type_q[0] <= s_axis_tdata[63:60];
      chk_type_q[1] <= chk_type_q[0];
      if (chk_beat_q[1]) begin
        chk_grp_open   <= !chk_last_q[1];
        chk_grp_type   <= chk_type;
        chk_grp_judged <= !chk_last_q[1] && (chk_grp_judged || chk_verdict);
      end
    end
  end

  a_in_verdict_one :
  assert property (!(in_rec_ok && in_rec_err))
  else $error("record counted as accepted and as an error");

  a_in_verdict_beat :
  assert property (chk_verdict |-> chk_beat_q[1])
  else $error("verdict without its beat");

  a_in_verdict_once :
  assert property (chk_verdict |-> !(chk_grp_open && chk_grp_judged))
  else $error("second verdict for one record");

  a_in_verdict_end :
  assert property (chk_grp_end |-> (chk_grp_open && chk_grp_judged) || chk_verdict)
  else $error("record ended without a verdict");

  a_in_verdict_type :
  assert property (in_rec_ok |-> chk_type == (prs_sum ? TYPE_SUM : TYPE_DET))
  else $error("record of type %0h accepted as another type", chk_type);

  // ---------------------------------------------------------------------------
  // Detections
  // ---------------------------------------------------------------------------
  // Every accepted detection leaves as one DET item of its sweep or is
  // consumed in a sweep started with ENABLE clear. The RAM part is counted
  // from what was written to each slot, the rest from what was read back.
  logic        chk_out_sweep;
  logic [15:0] chk_det_ok;
  logic [15:0] chk_det_sent;
  logic [15:0] chk_det_skip;
  logic [15:0] chk_det_read;
  logic [15:0] chk_det_popped;
  logic        chk_slot_det[DEPTH];
  logic [15:0] chk_ram_dets;

  wire chk_det_accept = in_rec_ok && !prs_sum;
  wire chk_det_sent_now = in_valid && run_in_ready && in_kind == KIND_DET;
  wire chk_det_skip_now = det_go && !in_enabled;
  wire [PTR_W:0] chk_fifo_used = fifo_wr_ptr - fifo_rd_ptr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_out_sweep  <= 1'b0;
      chk_det_ok     <= '0;
      chk_det_sent   <= '0;
      chk_det_skip   <= '0;
      chk_det_read   <= '0;
      chk_det_popped <= '0;
    end else begin
      if (in_valid && run_in_ready && in_kind == KIND_START) chk_out_sweep <= 1'b1;
      else if (in_valid && run_in_ready && in_kind == KIND_END) chk_out_sweep <= 1'b0;
      if (chk_det_accept) chk_det_ok <= chk_det_ok + 16'd1;
      if (chk_det_sent_now) chk_det_sent <= chk_det_sent + 16'd1;
      if (chk_det_skip_now) chk_det_skip <= chk_det_skip + 16'd1;
      if (fifo_rd_inflight && !fifo_rdata_sum) chk_det_read <= chk_det_read + 16'd1;
      if (seq_pop && !hd_sum) chk_det_popped <= chk_det_popped + 16'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (prs_wr) chk_slot_det[fifo_wr_ptr[PTR_W-1:0]] <= !prs_sum;
  end

  always_comb begin
    chk_ram_dets = '0;
    for (int slot = 0; slot < DEPTH; slot++) begin
      if ((PTR_W + 1)'(slot) < chk_fifo_used) begin
        chk_ram_dets += 16'(chk_slot_det[PTR_W'(fifo_rd_ptr + slot)]);
      end
    end
  end

  wire [15:0] chk_det_held = chk_ram_dets + 16'(fifo_rd_inflight && !fifo_rdata_sum) +
      (chk_det_read - chk_det_popped) + 16'(in_valid && in_kind == KIND_DET);

  a_in_dets :
  assert property (chk_det_ok == chk_det_sent + chk_det_skip + chk_det_held)
  else $error("%0d detections accepted, %0d sent, %0d consumed, %0d held", chk_det_ok,
              chk_det_sent, chk_det_skip, chk_det_held);

  a_in_item_kind :
  assert property (in_valid |-> in_kind != 2'd3)
  else $error("item of unknown kind");

  a_in_item_order :
  assert property (in_valid |-> (in_kind == KIND_START) == !chk_out_sweep)
  else $error("item kind %0d out of START, DET, END order", in_kind);

  // Range and sequence number of each accepted detection, in order
  localparam RING = 256;

  logic [15:0] chk_ring_seq   [RING];
  logic [11:0] chk_ring_range [RING];
  logic [15:0] chk_ring_level [RING];
  logic [15:0] chk_ring_weight[RING];

  always_ff @(posedge clk) begin
    if (chk_det_accept) begin
      chk_ring_seq[chk_det_ok[7:0]]    <= prs_seq;
      chk_ring_range[chk_det_ok[7:0]]  <= prs_range;
      chk_ring_level[chk_det_ok[7:0]]  <= prs_level;
      chk_ring_weight[chk_det_ok[7:0]] <= prs_weight;
    end
  end

  wire [7:0] chk_det_out = 8'(chk_det_sent + chk_det_skip);

  a_in_written :
  assert property (in_rec_ok == prs_wr)
  else $error("accepted record not written into the FIFO");

  a_in_record_pop :
  assert property (seq_pop |-> (hd_sum ? !det_go : det_go))
  else $error("record taken from the FIFO by the wrong path");

  a_in_det_item :
  assert property (chk_det_sent_now |-> in_range == chk_ring_range[chk_det_out] &&
                   in_level == chk_ring_level[chk_det_out] &&
                   in_weight == chk_ring_weight[chk_det_out])
  else $error("detection item at %0d is not the next accepted detection", in_range);

  a_in_det_sweep :
  assert property (chk_det_sent_now |-> in_sw_seq == chk_ring_seq[chk_det_out])
  else $error("detection item at %0d in sweep %0h, accepted in sweep %0h", in_range, in_sw_seq,
              chk_ring_seq[chk_det_out]);

  a_in_skip_sweep :
  assert property (chk_det_skip_now |-> hd_range == chk_ring_range[chk_det_out] &&
                   hd_seq == chk_ring_seq[chk_det_out])
  else $error("consumed detection at %0d is not the next accepted detection", hd_range);

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_tready_low :
  cover property (s_axis_tvalid && !s_axis_tready);
  c_flush :
  cover property (in_flush);
  c_prefetch_full :
  cover property (pf_full);
  c_item_stall :
  cover property (in_valid && !run_in_ready);
  c_stall_end :
  cover property (seq_stall_end);

  // ---------------------------------------------------------------------------
  // STATUS.SWEEP
  // ---------------------------------------------------------------------------
  // A record that passed its checks starts its sweep at once when no pass or
  // flush holds it, so SWEEP must not read low while it travels through the
  // FIFO to the sequencer.
  logic chk_rec_waiting;

  assign chk_rec_waiting = pk_plx_in.u_parse.rec_ok || prs_wr || (fifo_count != '0) ||
      fifo_rd_inflight || !pf_empty;

  a_sweep_waiting :
  assert property (sq_state == SQ_IDLE && !pk_plx_in.u_seq.flush_due && chk_rec_waiting |->
                   in_sweep)
  else $error("SWEEP low while a record of a startable sweep waits");

  a_sweep_until_pass :
  assert property ((sq_state == SQ_PASS) |-> in_sweep)
  else $error("SWEEP low before the pass ended");

endmodule

bind pk_plx_in pk_plx_in_chk #(
    .DEPTH(PLX_IN_DEPTH),
    .PTR_W(IN_PTR_W)
) u_pk_plx_in_chk (
    .*,
    .hd_end_prev (hd_end_prev),
    .hd_seq      (hd_seq),
    .sq_state    (u_seq.sq_state_q),
    .sq_prev_done(u_seq.sq_prev_done_q),
    .in_stalled   (in_stalled),
    .seq_stall_end(seq_stall_end),
    .fifo_rdata_sum(fifo_rdata[ENTRY_W-1]),
    .det_go       (u_seq.det_go)
);
