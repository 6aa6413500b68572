// =============================================================================
// pk_plx_asc_chk.sv : association unit handshakes and invariants
// =============================================================================

module pk_plx_asc_chk #(
    parameter PLOT_MAX = 256
) (
    input logic clk,
    input logic rst_n
);

  `include "pk_plx_defs.vh"

  localparam IDS = 2 * PLOT_MAX;

  default clocking asc_cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------
  a_run_hold :
  assert property (pk_plx_asc.run_valid && !pk_plx_asc.asc_run_ready |=> pk_plx_asc.run_valid)
  else $error("run item withdrawn before it was taken");

  a_run_stable :
  assert property (pk_plx_asc.run_valid && !pk_plx_asc.asc_run_ready |=> $stable(
      pk_plx_asc.run_kind
  ) && $stable(
      pk_plx_asc.run_lo
  ) && $stable(
      pk_plx_asc.run_hi
  ) && $stable(
      pk_plx_asc.run_sw
  ) && $stable(
      pk_plx_asc.run_swr
  ) && $stable(
      pk_plx_asc.run_peak
  ) && $stable(
      pk_plx_asc.run_cut_lo
  ) && $stable(
      pk_plx_asc.run_cut_hi
  ) && $stable(
      pk_plx_asc.run_new_cut
  ))
  else $error("run item changed while waiting");

  a_st_rd_hold :
  assert property (pk_plx_asc.fin_st_rd && !pk_plx_asc.asc_st_gnt |=>
                   pk_plx_asc.fin_st_rd && $stable(
      pk_plx_asc.fin_st_id
  ))
  else $error("store read request changed before its grant");

  a_st_rvalid :
  assert property (pk_plx_asc.asc_st_gnt |=> pk_plx_asc.asc_st_rvalid)
  else $error("store data missing one cycle after the grant");

  a_id_hold :
  assert property (pk_plx_asc.fin_id_free && !pk_plx_asc.asc_id_ready |=>
                   pk_plx_asc.fin_id_free && $stable(
      pk_plx_asc.fin_id
  ))
  else $error("id return changed before it was taken");

  a_bq_loaded :
  assert property (pk_plx_asc.run_valid && (pk_plx_asc.run_kind == 2'd1) && pk_plx_asc.asc_run_ready
                   |-> pk_plx_asc.asc_bq_loaded)
  else $error("run taken before the boundary head was loaded");

  a_bq_pop :
  assert property (pk_plx_asc.run_bq_pop |-> pk_plx_asc.asc_bq_valid)
  else $error("boundary popped from an empty queue");

  a_in_flush_idle :
  assert property (pk_plx_asc.in_flush |-> pk_plx_asc.asc_idle)
  else $error("flush requested during a pass or flush");

  // ---------------------------------------------------------------------------
  // Close queue and store port
  // ---------------------------------------------------------------------------
  a_cq_full :
  assert property (pk_plx_asc.asc_cq_push |-> !pk_plx_asc.fin_cq_full)
  else $error("close pushed into a full queue");

  a_one_close :
  assert property (!(pk_plx_asc.end_close_req && pk_plx_asc.lh_pop_flush))
  else $error("pass and flush close in one cycle");

  a_one_free :
  assert property (!(pk_plx_asc.merge_free && pk_plx_asc.asc_dropped))
  else $error("merge and drop free an id in one cycle");

  a_st_read_write :
  assert property (!(pk_plx_asc.st_wr && pk_plx_asc.pass_st_rd))
  else $error("pass read and store write in one cycle");

  a_split_slot :
  assert property (pk_plx_asc.u_end.e_split_hold_q |-> !pk_plx_asc.u_end.s6_fin &&
                   !pk_plx_asc.u_end.s6_cls && !pk_plx_asc.u_end.s6_free)
  else $error("split close met another slot event");

  // ---------------------------------------------------------------------------
  // Free ids
  // ---------------------------------------------------------------------------
  a_alloc_avail :
  assert property (pk_plx_asc.id_alloc |-> pk_plx_asc.u_ids.avail)
  else $error("new plot with no free id");

  a_pool_bound :
  assert property (pk_plx_asc.u_ids.ids_cnt_q <= 4'd8)
  else $error("id pool overflow");

  // Shadow of every id: set while the id is free.
  logic [IDS-1:0] chk_free;
  logic [IDS-1:0] chk_free_next;
  logic [PLX_ID_W:0] chk_counted;
  logic chk_dup;

  always_comb begin
    chk_free_next = chk_free;
    chk_dup = 1'b0;
    if (pk_plx_asc.u_ids.ids_counting && pk_plx_asc.u_ids.ids_refill) begin
      chk_free_next[pk_plx_asc.u_ids.ids_count_q[PLX_ID_W-1:0]] = 1'b1;
    end
    if (pk_plx_asc.id_alloc) begin
      chk_dup = chk_dup || !chk_free[pk_plx_asc.id_alloc_id];
      chk_free_next[pk_plx_asc.id_alloc_id] = 1'b0;
    end
    if (pk_plx_asc.u_ids.free_valid) begin
      chk_dup = chk_dup || chk_free[pk_plx_asc.u_ids.free_id];
      chk_free_next[pk_plx_asc.u_ids.free_id] = 1'b1;
    end
    if (pk_plx_asc.u_ids.ids_ret) begin
      chk_dup = chk_dup || chk_free[pk_plx_asc.u_ids.ret_id];
      chk_free_next[pk_plx_asc.u_ids.ret_id] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_free <= '0;
    end else begin
      chk_free <= chk_free_next;
    end
  end

  a_id_unique :
  assert property (!chk_dup)
  else $error("id allocated while in use or returned while free");

  // ---------------------------------------------------------------------------
  // Lists and boundaries
  // ---------------------------------------------------------------------------
  logic chk_lo_valid;
  logic [PLX_RNG_W-1:0] chk_last_hi;
  logic chk_bq_valid;
  logic [PLX_RNG_W-1:0] chk_last_bq;
  logic [PLX_RNG_W-1:0] chk_head_lo;
  logic [PLX_RNG_W-1:0] chk_head_hi;

  assign chk_head_lo = pk_plx_asc.lh_entry[PLX_LE_LO_LSB+:PLX_RNG_W];
  assign chk_head_hi = pk_plx_asc.lh_entry[PLX_LE_HI_LSB+:PLX_RNG_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_lo_valid <= 1'b0;
      chk_last_hi  <= '0;
      chk_bq_valid <= 1'b0;
      chk_last_bq  <= '0;
    end else begin
      if (pk_plx_asc.lh_start) begin
        chk_lo_valid <= 1'b0;
      end else if (pk_plx_asc.u_list_rdq.rdq_pop) begin
        chk_lo_valid <= 1'b1;
        chk_last_hi  <= chk_head_hi;
      end
      if (pk_plx_asc.pass_start) begin
        chk_bq_valid <= 1'b0;
      end else if (pk_plx_asc.bq_wr) begin
        chk_bq_valid <= 1'b1;
        chk_last_bq  <= pk_plx_asc.bq_wr_data[PLX_RNG_W-1:0];
      end
    end
  end

  a_list_order :
  assert property (pk_plx_asc.u_list_rdq.rdq_pop && chk_lo_valid |-> chk_head_lo > chk_last_hi)
  else $error("old list not in ascending disjoint intervals");

  a_list_interval :
  assert property (pk_plx_asc.lh_valid |-> chk_head_lo <= chk_head_hi)
  else $error("list entry with lo above hi");

  a_bq_order :
  assert property (pk_plx_asc.bq_wr && chk_bq_valid |->
                   pk_plx_asc.bq_wr_data[PLX_RNG_W-1:0] > chk_last_bq)
  else $error("boundary positions do not rise within a bank");

  a_open_count :
  assert property (pk_plx_asc.pass_done |=> pk_plx_asc.asc_open == pk_plx_asc.asc_lst_cnt_q)
  else $error("open count differs from the entries written by the pass");

  a_open_bound :
  assert property (pk_plx_asc.asc_open <= PLOT_MAX)
  else $error("%0d plots open, more than PLOT_MAX", pk_plx_asc.asc_open);

  a_flush_empty :
  assert property (pk_plx_asc.asc_flush_done |-> pk_plx_asc.asc_open == '0)
  else $error("plots left open after a flush");

endmodule

bind pk_plx_asc pk_plx_asc_chk #(
    .PLOT_MAX(PLOT_MAX)
) u_pk_plx_asc_chk (
    .clk  (clk),
    .rst_n(rst_n)
);
