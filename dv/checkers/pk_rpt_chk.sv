// =============================================================================
// pk_rpt_chk.sv : report stream and queue assertions
// =============================================================================

module pk_rpt_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        win_take,
    input logic        thr_dec_valid,
    input logic        thr_dec_last,
    input logic        dec_valid,
    input logic        dec_last,
    input logic        rpt_busy,
    input logic        m_axis_tvalid,
    input logic        m_axis_tready,
    input logic [63:0] m_axis_tdata,
    input logic        m_axis_tlast,
    input logic [ 2:0] sum_wr_ptr,
    input logic [ 2:0] sum_rd_ptr,
    input logic        sum_push,
    input logic        sum_merge,
    input logic        sum_pop,
    input logic        sum_full,
    input logic        sum_empty,
    input logic        det_pop,
    input logic        out_busy_q
);

  default clocking rpt_cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Stream master rules
  // ---------------------------------------------------------------------------
  logic [1:0] chk_beat;
  logic       chk_beat_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_beat <= 2'd0;
    end else if (m_axis_tvalid && m_axis_tready) begin
      chk_beat <= (chk_beat == 2'd2) ? 2'd0 : chk_beat + 2'd1;
    end
  end

  assign chk_beat_valid = m_axis_tvalid && m_axis_tready;

  a_axis_hold :
  assert property (m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid)
  else $error("tvalid dropped before tready");

  a_axis_stable :
  assert property (m_axis_tvalid && !m_axis_tready |=> $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ))
  else $error("report beat changed while stalled");

  a_axis_tlast :
  assert property (m_axis_tvalid |-> (m_axis_tlast == (chk_beat == 2'd2)))
  else $error("tlast not on the third beat of a record");

  a_axis_type :
  assert property (m_axis_tvalid && (chk_beat == 2'd0) |->
                   (m_axis_tdata[63:60] == 4'h1) || (m_axis_tdata[63:60] == 4'h2))
  else $error("record starts with type %0h", m_axis_tdata[63:60]);

  a_axis_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !m_axis_tvalid)
  else $error("tvalid high in reset");

  // ---------------------------------------------------------------------------
  // Decision port and sweep framing
  // ---------------------------------------------------------------------------
  a_dec_latency :
  assert property (dec_valid == $past(thr_dec_valid))
  else $error("decision port is not one cycle behind the threshold unit");

  a_take_idle :
  assert property (win_take |-> !rpt_busy)
  else $error("sweep taken while the previous one drains");

  a_busy_ends :
  assert property (dec_valid && dec_last |=> !rpt_busy)
  else $error("rpt_busy still high after the last decision");

  a_busy_starts :
  assert property (win_take |=> rpt_busy)
  else $error("rpt_busy not raised after win_take");

  a_no_decision_idle :
  assert property (thr_dec_valid |-> rpt_busy)
  else $error("decision outside a sweep");

  // ---------------------------------------------------------------------------
  // Summary queue
  // ---------------------------------------------------------------------------
  a_sum_count :
  assert property (3'(sum_wr_ptr - sum_rd_ptr) <= 3'd4)
  else $error("summary queue above four entries");

  a_sum_no_overflow :
  assert property (sum_push |-> !sum_full)
  else $error("summary pushed into a full queue");

  a_sum_merge_full :
  assert property (sum_merge |-> sum_full)
  else $error("summary merged while the queue had room");

  a_sum_no_underflow :
  assert property (sum_pop |-> !sum_empty)
  else $error("summary popped from an empty queue");

  a_one_pop :
  assert property (!(sum_pop && det_pop))
  else $error("two records completed in one cycle");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_sum_merge :
  cover property (sum_merge);
  c_stall_record :
  cover property (m_axis_tvalid && !m_axis_tready && chk_beat == 2'd1);
  c_back_to_back :
  cover property (chk_beat_valid && m_axis_tlast ##1 chk_beat_valid);
  c_busy_stream :
  cover property (out_busy_q && !m_axis_tready);

endmodule

bind pk_rpt pk_rpt_chk u_pk_rpt_chk (.*);
