// =============================================================================
// pk_cmap_own_chk.sv : row buffer and accumulator port ownership
// =============================================================================

module pk_cmap_own_chk (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] buf_fill,
    input logic [2:0] buf_zero,
    input logic [2:0] buf_upd,
    input logic [2:0] buf_cell,
    input logic [2:0] buf_fetch,
    input logic       rd_beat_valid,
    input logic       fill_active,
    input logic [1:0] own_fill_buf,
    input logic       own_upd_run,
    input logic [1:0] own_upd_buf,
    input logic       own_upd_acc,
    input logic       wout_active,
    input logic [1:0] own_wout_buf,
    input logic       upd_row_en,
    input logic       upd_acc_rd_en,
    input logic       upd_acc_wr_en,
    input logic       cell_rd_en,
    input logic [1:0] cell_rd_buf,
    input logic       cell_acc_en,
    input logic       cell_acc_sel,
    input logic       wr_fetch_valid,
    input logic       wr_fetch_ready
);

  default clocking own_cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // One user per buffer port and cycle
  // ---------------------------------------------------------------------------
  for (genvar row = 0; row < 3; row++) begin : g_row
    a_port_single :
    assert property ($onehot0(
        {buf_fill[row], buf_zero[row], buf_upd[row], buf_cell[row], buf_fetch[row]}
    ))
    else $error("row buffer %0d driven by two users in one cycle", row);
  end

  a_cell_index :
  assert property (cell_rd_en |-> cell_rd_buf != 2'd3)
  else $error("cell path reads a buffer that does not exist");

  // ---------------------------------------------------------------------------
  // Owners
  // ---------------------------------------------------------------------------
  a_beat_owned :
  assert property (rd_beat_valid |-> fill_active)
  else $error("read beat arrived with no row read in flight");

  a_cell_not_filling :
  assert property (cell_rd_en && fill_active |-> cell_rd_buf != own_fill_buf)
  else $error("cell path reads buffer %0d while it is filled", cell_rd_buf);

  a_cell_not_updating :
  assert property (cell_rd_en && own_upd_run |-> cell_rd_buf != own_upd_buf)
  else $error("cell path reads buffer %0d while the update rewrites it", cell_rd_buf);

  a_upd_not_filling :
  assert property (own_upd_run && fill_active |-> own_upd_buf != own_fill_buf)
  else $error("update and row read share buffer %0d", own_upd_buf);

  a_upd_not_written :
  assert property (own_upd_run && wout_active |-> own_upd_buf != own_wout_buf)
  else $error("update rewrites buffer %0d while it is written out", own_upd_buf);

  a_fill_not_written :
  assert property (fill_active && wout_active |-> own_fill_buf != own_wout_buf)
  else $error("row read fills buffer %0d while it is written out", own_fill_buf);

  a_upd_port_owner :
  assert property (upd_row_en || upd_acc_rd_en || upd_acc_wr_en |-> own_upd_run)
  else $error("update drives a port it does not own");

  a_acc_owner :
  assert property (cell_acc_en && own_upd_run |-> cell_acc_sel != own_upd_acc)
  else $error("cell path writes accumulator %0d while the update owns it", cell_acc_sel);

  // The cell path keeps its slot and a fetch from the same buffer waits
  a_fetch_yields :
  assert property (wr_fetch_valid && cell_rd_en && (cell_rd_buf == own_wout_buf) |->
                   !wr_fetch_ready)
  else $error("fetch granted against a cell path read");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_fetch_refused :
  cover property (wr_fetch_valid && !wr_fetch_ready);
  c_cell_reads_written_row :
  cover property (cell_rd_en && wout_active && (cell_rd_buf == own_wout_buf));

endmodule

bind pk_cmap pk_cmap_own_chk u_pk_cmap_own_chk (
    .clk           (clk),
    .rst_n         (rst_sync_n),
    .buf_fill      (buf_fill),
    .buf_zero      (buf_zero),
    .buf_upd       (buf_upd),
    .buf_cell      (buf_cell),
    .buf_fetch     (buf_fetch),
    .rd_beat_valid (rd_beat_valid),
    .fill_active   (u_vis.u_buf.eng_state_q == 3'd4),
    .own_fill_buf  (own_fill_buf),
    .own_upd_run   (own_upd_run),
    .own_upd_buf   (own_upd_buf),
    .own_upd_acc   (own_upd_acc),
    .wout_active   (wf_have),
    .own_wout_buf  (own_wout_buf),
    .upd_row_en    (upd_row_en),
    .upd_acc_rd_en (upd_acc_rd_en),
    .upd_acc_wr_en (upd_acc_wr_en),
    .cell_rd_en    (cell_rd_en),
    .cell_rd_buf   (cell_rd_buf),
    .cell_acc_en   (cell_acc_en),
    .cell_acc_sel  (cell_acc_sel),
    .wr_fetch_valid(wr_fetch_valid),
    .wr_fetch_ready(wr_fetch_ready)
);
