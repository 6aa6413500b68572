// =============================================================================
// pk_cmap_upd_chk.sv : row update rate and port ownership assertions
// =============================================================================

module pk_cmap_upd_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        upd_start,
    input logic        upd_busy,
    input logic        upd_done,
    input logic        acc_rd_en,
    input logic [ 9:0] acc_rd_addr,
    input logic        acc_wr_en,
    input logic [ 9:0] acc_wr_addr,
    input logic [23:0] acc_wr_data,
    input logic        row_en,
    input logic        row_we,
    input logic [ 7:0] row_addr,
    input logic        iss_row_rd,
    input logic        row_wr,
    input logic [10:0] row_cells_q,
    input logic [ 7:0] row_last_word_q
);

  // A map cell per 4 cycles, and the pipeline behind the last issue
  localparam int CYCLES_PER_CELL = 4;
  localparam int FILL = 16;

  default clocking upd_cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Start and status
  // ---------------------------------------------------------------------------
  a_start_idle :
  assert property (upd_start |-> !upd_busy)
  else $error("update started while busy");

  a_done_pulse :
  assert property (upd_done |=> !upd_done)
  else $error("upd_done longer than one cycle");

  a_done_ends_busy :
  assert property (upd_done |-> !upd_busy && $past(upd_busy))
  else $error("upd_done outside the end of an update");

  // ---------------------------------------------------------------------------
  // Port ownership
  // ---------------------------------------------------------------------------
  a_quiet_idle :
  assert property (!upd_busy |-> !acc_rd_en && !acc_wr_en && !row_en)
  else $error("accumulator or row buffer used while idle");

  a_acc_one_access :
  assert property (!(acc_rd_en && acc_wr_en))
  else $error("accumulator read and written in one cycle");

  a_row_one_access :
  assert property (!(iss_row_rd && row_wr))
  else $error("row buffer read and written in one cycle");

  a_acc_in_row :
  assert property (acc_rd_en || acc_wr_en |->
                   {1'b0, (acc_rd_en ? acc_rd_addr : acc_wr_addr)} < row_cells_q)
  else $error("accumulator entry past n touched");

  a_acc_cleared :
  assert property (acc_rd_en |=> acc_wr_en && acc_wr_addr == $past(acc_rd_addr) &&
                   acc_wr_data == 24'd0)
  else $error("accumulator entry not cleared after its read");

  a_row_in_row :
  assert property (row_en |-> row_addr <= row_last_word_q)
  else $error("row word past ceil(n/4) touched");

  // Every word of the row is read once and then written once
  logic [255:0] word_read;
  logic [255:0] word_written;
  int busy_cycles;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_read    <= '0;
      word_written <= '0;
      busy_cycles  <= 0;
    end else begin
      if (upd_start) begin
        word_read    <= '0;
        word_written <= '0;
        busy_cycles  <= 0;
      end else begin
        if (upd_busy) busy_cycles <= busy_cycles + 1;
        if (row_en && !row_we) begin
          a_read_once :
          assert (!word_read[row_addr])
          else $error("row word %0d read twice", row_addr);
          word_read[row_addr] <= 1'b1;
        end
        if (row_en && row_we) begin
          a_write_after_read :
          assert (word_read[row_addr] && !word_written[row_addr])
          else $error("row word %0d written before its read or twice", row_addr);
          word_written[row_addr] <= 1'b1;
        end
      end

      if (upd_done) begin
        for (int w = 0; w < 256; w++) begin
          a_all_written :
          assert (word_written[w] == (w <= int'(row_last_word_q)))
          else $error("row word %0d written %0b at the end of the update", w, word_written[w]);
        end
      end

      // rate
      a_rate :
      assert (busy_cycles <= CYCLES_PER_CELL * 4 * (int'(row_last_word_q) + 1) + FILL)
      else $error("update slower than a map cell per %0d cycles", CYCLES_PER_CELL);
    end
  end

  c_back_to_back :
  cover property (upd_done && upd_start);

endmodule

bind pk_cmap_upd pk_cmap_upd_chk u_pk_cmap_upd_chk (.*);
