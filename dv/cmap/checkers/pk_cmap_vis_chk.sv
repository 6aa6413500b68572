// =============================================================================
// pk_cmap_vis_chk.sv : memory order, mapping rule and ownership
// =============================================================================

module pk_cmap_vis_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       rd_cmd_valid,
    input logic       rd_cmd_ready,
    input logic [9:0] rd_cmd_bin,
    input logic       wr_cmd_valid,
    input logic       wr_cmd_ready,
    input logic [9:0] wr_cmd_bin,
    input logic       wr_done,
    input logic [1:0] slot_v_q,
    input logic [9:0] slot_bin_0,
    input logic [9:0] slot_bin_1,
    input logic [1:0] slot_buf_v_q,
    input logic [1:0] slot_buf_0,
    input logic [1:0] slot_buf_1,
    input logic [1:0] slot_stale_q,
    input logic [1:0] slot_blank,
    input logic [1:0] slot_row_done,
    input logic [1:0] slot_buf_eng,
    input logic [1:0] eng_buf_q,
    input logic       wq_have_q,
    input logic [9:0] wq_bin_q,
    input logic       upd_run_q,
    input logic       upd_done,
    input logic       upd_start,
    input logic       upd_eng_own,
    input logic       head_row_done,
    input logic       head_wr_busy,
    input logic [1:0] cell_acc_busy,
    input logic       slot_head_q,
    input logic       g_live,
    input logic       g_mapped,
    input logic       g_acc,
    input logic       g_acc_sel,
    input logic       start_now,
    input logic       match_any,
    input logic       cnt_look_valid,
    input logic       geo_change,
    input logic       vis_complete_q,
    input logic [7:0] vis_cnt_q,
    input logic [9:0] s1_bin_q,
    input logic       dec_buf_full,
    input logic       dec_buf_err,
    input logic       dec_buf_tagv,
    input logic [9:0] dec_buf_tag,
    input logic       dec_buf_ref,
    input logic       dec_buf_eng,
    input logic       dec_buf_need,
    input logic       cur_have_q,
    input logic       vis_drop_q,
    input logic [9:0] vis_bin_q,
    input logic       cur_buf_tagv,
    input logic [9:0] cur_buf_tag,
    input logic       clear_apply
);

  default clocking vis_cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  wire        rd_issue = rd_cmd_valid && rd_cmd_ready;
  wire        wr_issue = wr_cmd_valid && wr_cmd_ready;

  // ---------------------------------------------------------------------------
  // Read after write
  // ---------------------------------------------------------------------------
  // Row writes from their command to their last response
  logic       chk_wr_busy;
  logic [9:0] chk_wr_bin;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_wr_busy <= 1'b0;
      chk_wr_bin  <= '0;
    end else if (wr_issue) begin
      chk_wr_busy <= 1'b1;
      chk_wr_bin  <= wr_cmd_bin;
    end else if (wr_done) begin
      chk_wr_busy <= 1'b0;
    end
  end

  a_one_row_write :
  assert property (wr_issue |-> !chk_wr_busy || wr_done)
  else $error("row write issued while another is unanswered");

  a_no_read_after_write :
  assert property (rd_issue |-> !(chk_wr_busy && !wr_done && (chk_wr_bin == rd_cmd_bin)))
  else $error("read of bin %0d while its write is unanswered", rd_cmd_bin);

  // A visit that ended before its own row arrived still reads that row
  // into its own buffer, and no other read of a pending row is issued.
  wire chk_own_0 = slot_buf_v_q[0] && (slot_buf_0 == eng_buf_q);
  wire chk_own_1 = slot_buf_v_q[1] && (slot_buf_1 == eng_buf_q);

  a_no_read_of_pending :
  assert property (rd_issue |-> !(slot_v_q[0] && !chk_own_0 && (slot_bin_0 == rd_cmd_bin)) &&
                   !(slot_v_q[1] && !chk_own_1 && (slot_bin_1 == rd_cmd_bin)) &&
                   !(wq_have_q && (wq_bin_q == rd_cmd_bin)))
  else $error("read of bin %0d while its update is outstanding", rd_cmd_bin);

  // ---------------------------------------------------------------------------
  // Mapping rule
  // ---------------------------------------------------------------------------
  // A group is mapped only when its row is complete in its buffer, or when
  // the row was taken with count 0 and needs none.
  wire chk_row_complete = dec_buf_full && !dec_buf_err && dec_buf_tagv &&
      (dec_buf_tag == s1_bin_q) && !dec_buf_ref && !dec_buf_eng;

  // A row of count 0 is complete at once, unless a buffer holds its pending
  // row, and a visit keeps the count it took. A slot from before a clear
  // makes no row pending.
  wire [1:0] chk_wait = slot_v_q & ~slot_buf_v_q & ~slot_stale_q;
  wire chk_pend = (chk_wait[0] && (slot_bin_0 == s1_bin_q)) ||
      (chk_wait[1] && (slot_bin_1 == s1_bin_q));
  wire chk_zero_start = start_now && (geo_change || (!cnt_look_valid && !chk_pend &&
      (!match_any || (dec_buf_need && !dec_buf_ref))));
  wire chk_zero_taken = !start_now && vis_complete_q && (vis_cnt_q == 8'd0);

  a_mapped_complete :
  assert property (g_live && g_mapped |-> chk_row_complete || chk_zero_start || chk_zero_taken)
  else $error("group in bin %0d mapped before its row was complete", s1_bin_q);

  // The buffer that the open visit takes keeps its row's tag until the
  // visit is dropped, whether the visit took it at its start or later.
  a_held_tagged :
  assert property (cur_have_q && !vis_drop_q |-> cur_buf_tagv && (cur_buf_tag == vis_bin_q))
  else $error("open visit in bin %0d holds a buffer without its tag", vis_bin_q);

  // An ended visit that took count 0 waits for neither the row engine nor
  // the memory once it holds a buffer.
  for (genvar slot = 0; slot < 2; slot++) begin : g_slot
    a_blank_row_done :
    assert property (slot_v_q[slot] && slot_buf_v_q[slot] && slot_blank[slot] &&
                     !slot_buf_eng[slot] |-> slot_row_done[slot])
    else $error("slot %0d of count 0 still waits for its row", slot);
  end

  // ---------------------------------------------------------------------------
  // Accumulator and buffer ownership
  // ---------------------------------------------------------------------------
  a_acc_free :
  assert property (g_live && g_acc |-> !slot_v_q[g_acc_sel])
  else $error("group accumulated into a held accumulator");

  a_upd_acc_drained :
  assert property (upd_start |-> !cell_acc_busy[slot_head_q])
  else $error("update started while the cell path still writes its accumulator");

  a_upd_row_ready :
  assert property (upd_start |-> head_row_done && !head_wr_busy && !upd_run_q)
  else $error("update started before its row was complete or its buffer free");

  a_upd_buffer_own :
  assert property (upd_run_q |-> !upd_eng_own)
  else $error("update buffer also held by the row engine");

  a_upd_done_running :
  assert property (upd_done |-> upd_run_q)
  else $error("update done without an update running");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_two_slots :
  cover property (slot_v_q == 2'b11);
  c_clear_with_slot :
  cover property (clear_apply && (slot_v_q != 2'b00));
  c_read_after_write :
  cover property (wr_done ##[1:20] rd_issue);

endmodule

bind pk_cmap pk_cmap_vis_chk u_pk_cmap_vis_chk (
    .clk           (clk),
    .rst_n         (rst_sync_n),
    .rd_cmd_valid  (rd_cmd_valid),
    .rd_cmd_ready  (rd_cmd_ready),
    .rd_cmd_bin    (rd_cmd_bin),
    .wr_cmd_valid  (wr_cmd_valid),
    .wr_cmd_ready  (wr_cmd_ready),
    .wr_cmd_bin    (wr_cmd_bin),
    .wr_done       (wr_done),
    .slot_v_q      (slot_valid),
    .slot_bin_0    (slot_bin[9:0]),
    .slot_bin_1    (slot_bin[19:10]),
    .slot_buf_v_q  (slot_buf_valid),
    .slot_buf_0    (slot_buf[1:0]),
    .slot_buf_1    (slot_buf[3:2]),
    .slot_stale_q  (slot_stale),
    .slot_blank    (u_slot.slot_blank),
    .slot_row_done (u_slot.slot_row_done),
    .slot_buf_eng  ({buf_eng[slot_buf[3:2]], buf_eng[slot_buf[1:0]]}),
    .eng_buf_q     (u_vis.u_buf.eng_buf_q),
    .wq_have_q     (wq_have),
    .wq_bin_q      (wq_bin),
    .upd_run_q     (own_upd_run),
    .upd_done      (upd_done),
    .upd_start     (upd_start),
    .upd_eng_own   (buf_eng[own_upd_buf]),
    .head_row_done (u_slot.slot_row_done[slot_head]),
    .head_wr_busy  (buf_wr[u_slot.head_buf]),
    .cell_acc_busy (cell_acc_busy),
    .slot_head_q   (slot_head),
    .g_live        (u_vis.g_live),
    .g_mapped      (u_vis.g_mapped),
    .g_acc         (u_vis.g_acc),
    .g_acc_sel     (u_vis.g_acc_sel),
    .start_now     (u_vis.start_now),
    .match_any     (u_vis.match_any),
    .cnt_look_valid(cnt_look_valid),
    .geo_change    (u_vis.geo_change),
    .vis_complete_q(u_vis.vis_complete_q),
    .vis_cnt_q     (u_vis.vis_cnt_q),
    .s1_bin_q      (u_vis.s1_bin_q),
    .dec_buf_full  (buf_full[u_vis.g_buf]),
    .dec_buf_err   (buf_err[u_vis.g_buf]),
    .dec_buf_tagv  (u_vis.u_buf.buf_tagv_q[u_vis.g_buf]),
    .dec_buf_tag   (u_vis.u_buf.buf_tag_q[u_vis.g_buf]),
    .dec_buf_ref   (u_vis.ref_now[u_vis.g_buf]),
    .dec_buf_eng   (buf_eng[u_vis.g_buf]),
    .dec_buf_need  (buf_need[u_vis.g_buf]),
    .cur_have_q    (u_vis.cur_have_q),
    .vis_drop_q    (u_vis.vis_drop_q),
    .vis_bin_q     (u_vis.vis_bin_q),
    .cur_buf_tagv  (u_vis.u_buf.buf_tagv_q[u_vis.cur_idx_q]),
    .cur_buf_tag   (u_vis.u_buf.buf_tag_q[u_vis.cur_idx_q]),
    .clear_apply   (vis_clear)
);
