// =============================================================================
// pk_fifo_chk.sv : FIFO occupancy assertions
// =============================================================================

module pk_fifo_chk #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 16,
    parameter int PTR_W = 4
) (
    input logic           clk,
    input logic           rst_n,
    input logic           wr_en,
    input logic           rd_en,
    input logic           empty,
    input logic           full,
    input logic [PTR_W:0] fifo_wr_ptr,
    input logic [PTR_W:0] fifo_rd_ptr
);

  default clocking fifo_cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic [PTR_W:0] chk_count;
  assign chk_count = fifo_wr_ptr - fifo_rd_ptr;

  // ---------------------------------------------------------------------------
  // Occupancy
  // ---------------------------------------------------------------------------
  a_fifo_no_overflow :
  assert property (wr_en |-> !full)
  else $error("write to a full FIFO");

  a_fifo_no_underflow :
  assert property (rd_en |-> !empty)
  else $error("read from an empty FIFO");

  a_fifo_count_range :
  assert property (chk_count <= DEPTH)
  else $error("FIFO count %0d above depth %0d", chk_count, DEPTH);

  a_fifo_flags :
  assert property ((empty == (chk_count == 0)) && (full == (chk_count == DEPTH)))
  else $error("FIFO flags disagree with count %0d", chk_count);

  a_fifo_count_step :
  assert property (chk_count == $past(chk_count) + $past(wr_en && !full) - $past(rd_en && !empty))
  else $error("FIFO count stepped wrongly");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_fifo_full :
  cover property (full);
  c_fifo_full_to_empty :
  cover property (full ##[1:$] empty);
  c_fifo_push_pop_full :
  cover property (full && rd_en);

endmodule

bind pk_fifo pk_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .PTR_W(PTR_W)
) u_pk_fifo_chk (.*);
