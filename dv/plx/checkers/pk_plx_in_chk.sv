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
    input logic           seq_stall_end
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

  a_one_verdict :
  assert property (!(in_rec_ok && in_rec_err))
  else $error("record counted as accepted and as an error");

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
    .seq_stall_end(seq_stall_end)
);
