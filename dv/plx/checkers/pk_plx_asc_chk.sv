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

  a_flush_head :
  assert property (pk_plx_asc.in_flush |-> pk_plx_asc.lh_valid || pk_plx_asc.lh_done)
  else $error("flush started before the list head was loaded");

  a_flush_one :
  assert property (pk_plx_asc.flush_walk |-> pk_plx_asc.lh_pop_flush || pk_plx_asc.flush_last)
  else $error("flush cycle without a close");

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
  // Pass and flush sequencing
  // ---------------------------------------------------------------------------
  logic chk_pipe_empty;

  assign chk_pipe_empty = !pk_plx_asc.u_pass.asc_active_q && !pk_plx_asc.u_pass.asc_valid_s1 &&
      !pk_plx_asc.u_pass.asc_run_s2 && !pk_plx_asc.u_pass.asc_bnd_s2 &&
      !pk_plx_asc.u_pass.asc_end_s2 && !pk_plx_asc.u_pass.asc_mem_s2 &&
      !pk_plx_asc.u_pass.asc_cls_s2 && !pk_plx_asc.u_pass.asc_fin_s2 && !pk_plx_asc.bnd_s3 &&
      !pk_plx_asc.end_s3 && !pk_plx_asc.cls_s3 && !pk_plx_asc.free_s3 && !pk_plx_asc.mem_s3 &&
      !pk_plx_asc.fin_s3 && pk_plx_asc.u_end.e_slot_s4 == '0 && pk_plx_asc.u_end.e_slot_s5 == '0 &&
      !pk_plx_asc.u_end.e_tail_q && !pk_plx_asc.u_end.e_split_hold_q && !pk_plx_asc.u_end.e_held_q;

  a_pass_flush :
  assert property (!(pk_plx_asc.asc_busy_q && pk_plx_asc.asc_flushing_q))
  else $error("pass and flush run at once");

  a_bank_counts :
  assert property (pk_plx_asc.asc_lst_cnt_q <= PLOT_MAX && pk_plx_asc.asc_lst_wr_ptr_q <= PLOT_MAX &&
                   pk_plx_asc.asc_bq_wr_ptr_q <= PLOT_MAX)
  else $error("list or boundary bank count above PLOT_MAX");

  a_pass_active :
  assert property (pk_plx_asc.u_pass.asc_active_q |-> pk_plx_asc.asc_busy_q)
  else $error("pass selection active outside a pass");

  a_seal_valid :
  assert property (pk_plx_asc.u_pass.cmp_seal_q |-> pk_plx_asc.u_pass.cmp_valid_q)
  else $error("sealed component without a component");

  a_seal_idle :
  assert property (!pk_plx_asc.asc_busy_q |-> !pk_plx_asc.u_pass.cmp_seal_q)
  else $error("component still sealed outside a pass");

  a_one_close_slot :
  assert property (pk_plx_asc.u_pass.asc_adv_s1 && pk_plx_asc.u_pass.trigger |->
                   !pk_plx_asc.u_pass.own_close)
  else $error("finish and own close in one slot");

  c_plot_with_bnd :
  cover property (pk_plx_asc.u_pass.asc_adv_s1 && pk_plx_asc.u_pass.with_bnd);

  c_seal_ageout :
  cover property (pk_plx_asc.u_pass.asc_adv_s1 && pk_plx_asc.u_pass.is_plot &&
                  pk_plx_asc.u_pass.cmp_seal_q && pk_plx_asc.u_pass.ageout_raw);

  a_pipe_empty :
  assert property (!pk_plx_asc.asc_busy_q |-> chk_pipe_empty)
  else $error("pass pipeline holds work outside a pass");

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

  // Owner of every id, as the formal harness keeps it
  localparam [1:0] OWN_FREE = 2'd0;
  localparam [1:0] OWN_OPEN = 2'd1;
  localparam [1:0] OWN_CLOSED = 2'd2;
  localparam RAM_AW = $clog2(IDS);

  logic [1:0] chk_own[IDS];
  logic [PLX_ID_W:0] chk_open_cnt;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int id = 0; id < IDS; id++) chk_own[id] <= OWN_FREE;
    end else begin
      if (pk_plx_asc.fin_id_free && pk_plx_asc.asc_id_ready) chk_own[pk_plx_asc.fin_id] <= OWN_FREE;
      if (pk_plx_asc.merge_free) chk_own[pk_plx_asc.merge_free_id] <= OWN_FREE;
      if (pk_plx_asc.asc_dropped) chk_own[pk_plx_asc.close_id] <= OWN_FREE;
      if (pk_plx_asc.asc_cq_push) chk_own[pk_plx_asc.close_id] <= OWN_CLOSED;
      if (pk_plx_asc.id_alloc) chk_own[pk_plx_asc.id_alloc_id] <= OWN_OPEN;
    end
  end

  always_comb begin
    chk_open_cnt = '0;
    for (int id = 0; id < IDS; id++) chk_open_cnt += (chk_own[id] == OWN_OPEN);
  end

  // Places of free ids (pool, spill RAM, RAM read, reset count) and of open
  // ids between passes (current list bank)
  logic [PLX_ID_W-1:0] chk_spill[IDS];
  logic [PLX_ID_W-1:0] chk_list_id[2][PLOT_MAX];
  logic [RAM_AW:0] chk_spill_used;
  logic [RAM_AW-1:0] chk_spill_last;
  logic [PLX_ID_W+1:0] chk_free_places[IDS];
  logic [PLX_ID_W+1:0] chk_list_places[IDS];

  always_ff @(posedge clk) begin
    if (pk_plx_asc.u_ids.ids_spill) begin
      chk_spill[pk_plx_asc.u_ids.ids_wr_ptr_q[RAM_AW-1:0]] <= pk_plx_asc.u_ids.ids_top;
    end
    if (pk_plx_asc.lst_we0) begin
      chk_list_id[0][pk_plx_asc.lst_wr_addr] <= pk_plx_asc.list_wr_data[PLX_ID_W-1:0];
    end
    if (pk_plx_asc.lst_we1) begin
      chk_list_id[1][pk_plx_asc.lst_wr_addr] <= pk_plx_asc.list_wr_data[PLX_ID_W-1:0];
    end
  end

  assign chk_spill_used = pk_plx_asc.u_ids.ids_wr_ptr_q - pk_plx_asc.u_ids.ids_rd_ptr_q;
  assign chk_spill_last = pk_plx_asc.u_ids.ids_rd_ptr_q[RAM_AW-1:0] - 1'b1;

  // Each place adds one to the count of the id it holds.
  always_comb begin
    for (int id = 0; id < IDS; id++) begin
      chk_free_places[id] = '0;
      chk_list_places[id] = '0;
    end
    for (int slot = 0; slot < 8; slot++) begin
      if (slot < pk_plx_asc.u_ids.ids_cnt_q) begin
        chk_free_places[pk_plx_asc.u_ids.ids_pool_q[slot]] += 1'b1;
      end
    end
    for (int addr = 0; addr < IDS; addr++) begin
      if (RAM_AW'(addr - pk_plx_asc.u_ids.ids_rd_ptr_q) < chk_spill_used) begin
        chk_free_places[chk_spill[addr]] += 1'b1;
      end
    end
    if (pk_plx_asc.u_ids.ids_inflight_q) chk_free_places[chk_spill[chk_spill_last]] += 1'b1;
    if (pk_plx_asc.u_ids.ids_counting) begin
      for (int id = 0; id < IDS; id++) begin
        if (id >= pk_plx_asc.u_ids.ids_count_q) chk_free_places[id] += 1'b1;
      end
    end
    for (int addr = 0; addr < PLOT_MAX; addr++) begin
      if (addr < pk_plx_asc.asc_lst_cnt_q) begin
        chk_list_places[chk_list_id[pk_plx_asc.asc_lst_cur_q][addr]] += 1'b1;
      end
    end
  end

  a_alloc_free :
  assert property (pk_plx_asc.id_alloc |-> chk_own[pk_plx_asc.id_alloc_id] == OWN_FREE)
  else $error("id %0d allocated while not free", pk_plx_asc.id_alloc_id);

  a_close_open :
  assert property (pk_plx_asc.close_req |-> chk_own[pk_plx_asc.close_id] == OWN_OPEN)
  else $error("id %0d closed while not open", pk_plx_asc.close_id);

  a_merge_open :
  assert property (pk_plx_asc.merge_free |-> chk_own[pk_plx_asc.merge_free_id] == OWN_OPEN)
  else $error("merged id %0d freed while not open", pk_plx_asc.merge_free_id);

  a_spill_bound :
  assert property (chk_spill_used <= IDS)
  else $error("spilled ids exceed the id count");

  a_open_owned :
  assert property (pk_plx_asc.asc_idle |-> pk_plx_asc.asc_open == chk_open_cnt)
  else $error("open count differs from the open ids");

  for (genvar id = 0; id < IDS; id++) begin : g_place
    a_free_place :
    assert property (chk_free_places[id] == ((chk_own[id] == OWN_FREE) ? 1 : 0))
    else $error("free id %0d held in %0d places", id, chk_free_places[id]);

    a_open_place :
    assert property (pk_plx_asc.asc_idle |->
                     chk_list_places[id] == ((chk_own[id] == OWN_OPEN) ? 1 : 0))
    else $error("open id %0d held in %0d list entries", id, chk_list_places[id]);
  end

  // Pool and spill pointers, as the id proof needs them
  a_ids_ret_ready :
  assert property (pk_plx_asc.u_ids.ret_ready |-> pk_plx_asc.u_ids.ids_cnt_q <= 4'd5)
  else $error("id return accepted with more than five ids in the pool");

  a_ids_count :
  assert property (pk_plx_asc.u_ids.ids_count_q <= IDS)
  else $error("reset count past the last id");

  a_ids_counting :
  assert property (pk_plx_asc.u_ids.ids_counting |->
                   pk_plx_asc.u_ids.ids_rd_ptr_q == '0 && !pk_plx_asc.u_ids.ids_inflight_q)
  else $error("spill RAM read before the reset count ended");

  a_ids_inflight :
  assert property (pk_plx_asc.u_ids.ids_inflight_q |-> pk_plx_asc.u_ids.ids_cnt_q <= 4'd5)
  else $error("spill RAM read with the pool above five ids");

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

  // List reader against the bank it reads
`ifndef PK_USE_MACROS
  localparam LIST_AW = $clog2(PLX_LIST_DEPTH);

  logic [LIST_AW:0] chk_popped;
  logic [LIST_AW:0] chk_held;
  logic [LIST_AW-1:0] chk_head_addr;
  logic [LIST_AW-1:0] chk_next_addr;
  logic [LIST_AW-1:0] chk_prev_addr;
  logic [LIST_AW-1:0] chk_read_addr;
  logic [PLX_LE_W-1:0] chk_bank[PLX_LIST_DEPTH];
  logic chk_sorted;

  always_comb begin
    for (int addr = 0; addr < PLX_LIST_DEPTH; addr++) begin
      chk_bank[addr] = pk_plx_asc.asc_lst_cur_q ? pk_plx_asc.u_list1.g_model.u_model.ram_mem[addr] :
          pk_plx_asc.u_list0.g_model.u_model.ram_mem[addr];
    end
    chk_sorted = 1'b1;
    for (int addr = 0; addr < PLX_LIST_DEPTH; addr++) begin
      if (addr < pk_plx_asc.u_list_rdq.rdq_end_q &&
          chk_bank[addr][PLX_LE_LO_LSB+:PLX_RNG_W] > chk_bank[addr][PLX_LE_HI_LSB+:PLX_RNG_W]) begin
        chk_sorted = 1'b0;
      end
      if (addr + 1 < pk_plx_asc.u_list_rdq.rdq_end_q && addr + 1 < PLX_LIST_DEPTH &&
          chk_bank[addr+1][PLX_LE_LO_LSB+:PLX_RNG_W] <= chk_bank[addr][PLX_LE_HI_LSB+:PLX_RNG_W]) begin
        chk_sorted = 1'b0;
      end
    end
  end

  assign chk_held = (LIST_AW + 1)'(pk_plx_asc.u_list_rdq.rdq_cnt_q) +
      (LIST_AW + 1)'(pk_plx_asc.u_list_rdq.rdq_inflight_q);

  // Words are named below the bank depth, which every checked index is.
  assign chk_head_addr = chk_popped[LIST_AW-1:0];
  assign chk_next_addr = chk_head_addr + 1'b1;
  assign chk_prev_addr = chk_head_addr - 1'b1;
  assign chk_read_addr = pk_plx_asc.u_list_rdq.rdq_ptr_q[LIST_AW-1:0] - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_popped <= '0;
    end else if (pk_plx_asc.lh_start) begin
      chk_popped <= '0;
    end else if (pk_plx_asc.u_list_rdq.rdq_pop) begin
      chk_popped <= chk_popped + 1'b1;
    end
  end

  a_rdq_word :
  assert property (pk_plx_asc.lh_valid |-> pk_plx_asc.lh_entry == chk_bank[chk_head_addr])
  else $error("list head is not word %0d of the bank", chk_popped);

  a_rdq_done :
  assert property (pk_plx_asc.lh_done == (chk_popped == pk_plx_asc.u_list_rdq.rdq_end_q))
  else $error("list walk ended after %0d of %0d entries", chk_popped,
              pk_plx_asc.u_list_rdq.rdq_end_q);

  a_rdq_end :
  assert property (pk_plx_asc.u_list_rdq.rdq_end_q <= PLX_LIST_DEPTH)
  else $error("list walk longer than the bank");

  a_rdq_ptr :
  assert property (pk_plx_asc.u_list_rdq.rdq_ptr_q <= pk_plx_asc.u_list_rdq.rdq_end_q)
  else $error("list read past its end");

  a_rdq_popped :
  assert property (chk_popped <= pk_plx_asc.u_list_rdq.rdq_ptr_q)
  else $error("list entry popped before it was read");

  a_rdq_held :
  assert property (pk_plx_asc.u_list_rdq.rdq_cnt_q <= 2'd2 && chk_held <= 2)
  else $error("list reader holds more than two entries");

  a_rdq_taken :
  assert property (chk_popped + chk_held == pk_plx_asc.u_list_rdq.rdq_ptr_q)
  else $error("list reader lost or repeated an entry");

  a_rdq_sorted :
  assert property (pk_plx_asc.lh_done || chk_sorted)
  else $error("bank under read not in ascending disjoint intervals");

  a_rdq_next :
  assert property (pk_plx_asc.u_list_rdq.rdq_cnt_q == 2'd2 |->
                   pk_plx_asc.u_list_rdq.rdq_buf1_q == chk_bank[chk_next_addr])
  else $error("second held list entry is not the next word");

  a_rdq_inflight :
  assert property (pk_plx_asc.u_list_rdq.rdq_inflight_q |->
                   pk_plx_asc.u_list_rdq.ram_rdata == chk_bank[chk_read_addr])
  else $error("list read in flight is not the word below the pointer");

  a_rdq_last :
  assert property (chk_lo_valid && !pk_plx_asc.lh_done |-> chk_popped != '0 &&
                   chk_last_hi == chk_bank[chk_prev_addr][PLX_LE_HI_LSB+:PLX_RNG_W])
  else $error("last popped hi is not that of the word below the head");

  c_rdq_full :
  cover property (pk_plx_asc.lh_done && chk_lo_valid && chk_popped == PLX_LIST_DEPTH);
`endif

  // New list, as it is written
  logic chk_wr_valid;
  logic [PLX_RNG_W-1:0] chk_wr_last_hi;
  logic [PLX_RNG_W-1:0] chk_wr_lo;
  logic [PLX_RNG_W-1:0] chk_wr_hi;
  logic [PLX_RNG_W-1:0] chk_wr_bpos;

  assign chk_wr_lo   = pk_plx_asc.list_wr_data[PLX_LE_LO_LSB+:PLX_RNG_W];
  assign chk_wr_hi   = pk_plx_asc.list_wr_data[PLX_LE_HI_LSB+:PLX_RNG_W];
  assign chk_wr_bpos = pk_plx_asc.list_wr_data[PLX_LE_BPOS_LSB+:PLX_RNG_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_wr_valid   <= 1'b0;
      chk_wr_last_hi <= '0;
    end else if (pk_plx_asc.pass_start) begin
      chk_wr_valid <= 1'b0;
    end else if (pk_plx_asc.list_wr) begin
      chk_wr_valid   <= 1'b1;
      chk_wr_last_hi <= chk_wr_hi;
    end
  end

  a_list_wr_interval :
  assert property (pk_plx_asc.list_wr |-> chk_wr_lo <= chk_wr_hi)
  else $error("list entry written with lo above hi");

  a_list_wr_order :
  assert property (pk_plx_asc.list_wr && chk_wr_valid |-> chk_wr_lo > chk_wr_last_hi)
  else $error("new list not written in ascending disjoint intervals");

  a_list_wr_bnd :
  assert property (pk_plx_asc.list_wr && pk_plx_asc.list_wr_data[PLX_LE_BVALID] |->
                   chk_wr_bpos >= chk_wr_hi)
  else $error("boundary kept below its plot");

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

  // ---------------------------------------------------------------------------
  // Reach
  // ---------------------------------------------------------------------------
  logic [1:0] chk_passes;
  logic [IDS-1:0] chk_closed_once;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_passes      <= '0;
      chk_closed_once <= '0;
    end else begin
      if (pk_plx_asc.asc_pass_done && chk_passes != 2'd3) chk_passes <= chk_passes + 1'b1;
      if (pk_plx_asc.asc_cq_push) chk_closed_once[pk_plx_asc.close_id] <= 1'b1;
    end
  end

  c_list_second :
  cover property (pk_plx_asc.u_list_rdq.rdq_pop && pk_plx_asc.asc_busy_q && chk_passes == 2'd1);

  c_list_full :
  cover property (pk_plx_asc.asc_lst_cnt_q == PLOT_MAX);

  c_id_reuse :
  cover property (pk_plx_asc.id_alloc && chk_closed_once[pk_plx_asc.id_alloc_id]);

  // Pool reach, as the pool proof covers it
  logic [IDS-1:0] chk_taken;
  logic chk_counted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_taken   <= '0;
      chk_counted <= 1'b0;
    end else begin
      if (pk_plx_asc.id_alloc) chk_taken[pk_plx_asc.id_alloc_id] <= 1'b1;
      if (!pk_plx_asc.u_ids.ids_counting) chk_counted <= 1'b1;
    end
  end

  c_ids_spill :
  cover property (pk_plx_asc.u_ids.ids_spill && chk_counted);

  c_ids_refill :
  cover property (pk_plx_asc.u_ids.ids_inflight_q && chk_counted);

  c_ids_reuse :
  cover property (pk_plx_asc.id_alloc && chk_taken[pk_plx_asc.id_alloc_id]);

  // ---------------------------------------------------------------------------
  // Cells
  // ---------------------------------------------------------------------------
  // Cells taken in runs equal, between passes, the cells of the open plots
  // plus those closed, dropped at the close queue or lost at PLOT_MAX.
  localparam SUM_W = 32;

  logic [SUM_W-1:0] chk_cells[IDS];
  logic [SUM_W-1:0] chk_cells_in;
  logic [SUM_W-1:0] chk_cells_closed;
  logic [SUM_W-1:0] chk_cells_dropped;
  logic [SUM_W-1:0] chk_cells_full;
  logic [SUM_W-1:0] chk_cells_open;
  logic [SUM_W-1:0] chk_close_cells;
  logic [SUM_W-1:0] chk_wr_cells;

  assign chk_wr_cells = SUM_W'(pk_plx_asc.st_wr_data[PLX_ST_N_LSB+:PLX_CNT_W]);
  assign chk_close_cells = (pk_plx_asc.st_wr && pk_plx_asc.st_wr_id == pk_plx_asc.close_id) ?
      chk_wr_cells : chk_cells[pk_plx_asc.close_id];

  always_comb begin
    chk_cells_open = '0;
    for (int id = 0; id < IDS; id++) begin
      if (chk_own[id] == OWN_OPEN) chk_cells_open += chk_cells[id];
    end
  end

  always_ff @(posedge clk) begin
    if (pk_plx_asc.st_wr) chk_cells[pk_plx_asc.st_wr_id] <= chk_wr_cells;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_cells_in      <= '0;
      chk_cells_closed  <= '0;
      chk_cells_dropped <= '0;
      chk_cells_full    <= '0;
    end else begin
      if (pk_plx_asc.run_valid && pk_plx_asc.asc_run_ready && pk_plx_asc.run_kind == 2'd1) begin
        chk_cells_in <= chk_cells_in + SUM_W'(pk_plx_asc.run_cells);
      end
      if (pk_plx_asc.asc_cq_push) chk_cells_closed <= chk_cells_closed + chk_close_cells;
      if (pk_plx_asc.asc_dropped) chk_cells_dropped <= chk_cells_dropped + chk_close_cells;
      if (pk_plx_asc.asc_plot_full) begin
        chk_cells_full <= chk_cells_full + SUM_W'(pk_plx_asc.u_end.f_rn_s6);
      end
    end
  end

  a_cells :
  assert property (pk_plx_asc.asc_idle |->
                   chk_cells_in == chk_cells_open + chk_cells_closed + chk_cells_dropped + chk_cells_full)
  else $error("cells lost or counted twice: %0d in, %0d open, %0d closed, %0d dropped, %0d lost",
              chk_cells_in, chk_cells_open, chk_cells_closed, chk_cells_dropped, chk_cells_full);

  // ---------------------------------------------------------------------------
  // Id budget
  // ---------------------------------------------------------------------------
  // Open plots own at most PLOT_MAX ids in every cycle, inside a pass too,
  // and closed plots at most PLOT_MAX until their ids come back, so every
  // allocation leaves one of the 2 PLOT_MAX ids free.
  logic [PLX_ID_W:0] chk_closed_cnt;

  always_comb begin
    chk_closed_cnt = '0;
    for (int id = 0; id < IDS; id++) chk_closed_cnt += (chk_own[id] == OWN_CLOSED);
  end

  a_open_ids_count :
  assert property (pk_plx_asc.asc_open == chk_open_cnt)
  else $error("open count %0d differs from the %0d open ids", pk_plx_asc.asc_open, chk_open_cnt);

  a_open_ids :
  assert property (chk_open_cnt <= PLOT_MAX)
  else $error("%0d ids owned by open plots, more than PLOT_MAX", chk_open_cnt);

  a_closed_ids :
  assert property (chk_closed_cnt <= PLOT_MAX)
  else $error("%0d ids owned by closed plots, more than PLOT_MAX", chk_closed_cnt);

  // OPEN is final once the pass or flush has reported its end. A flush
  // closes its first plot in the cycle it starts.
  a_open_idle :
  assert property (pk_plx_asc.asc_idle && !pk_plx_asc.in_flush |=> $stable(pk_plx_asc.asc_open))
  else $error("open count changed outside a pass or flush");

  a_alloc_budget :
  assert property (pk_plx_asc.id_alloc |-> chk_open_cnt < PLOT_MAX)
  else $error("new plot while PLOT_MAX ids are owned by open plots");

  // ===========================================================================
  // Id budget across the close queue
  // ===========================================================================
  // Closed ids stay counted until the report unit returns them, so open and
  // closed ids together leave one free id at every allocation.
  logic [PLX_ID_W+1:0] chk_budget_owned;

  assign chk_budget_owned = chk_open_cnt + chk_closed_cnt;

  a_budget_alloc :
  assert property (pk_plx_asc.id_alloc |-> chk_budget_owned < IDS)
  else $error("new plot with all %0d ids owned (%0d open, %0d closed)", IDS, chk_open_cnt,
              chk_closed_cnt);

  a_push_room :
  assert property (pk_plx_asc.close_req && !pk_plx_asc.fin_cq_full |-> pk_plx_asc.asc_cq_push)
  else $error("close lost with room in the close queue");

  a_drop_full :
  assert property (pk_plx_asc.close_req && pk_plx_asc.fin_cq_full |->
                   pk_plx_asc.asc_dropped && !pk_plx_asc.asc_cq_push &&
                   pk_plx_asc.u_ids.free_valid && pk_plx_asc.u_ids.free_id == pk_plx_asc.close_id)
  else $error("close %0d at a full queue not dropped with its id freed", pk_plx_asc.close_id);

  c_flush :
  cover property (pk_plx_asc.asc_flush_done && chk_passes == 2'd2);

  c_drop :
  cover property (pk_plx_asc.asc_dropped);

  // A merge that gives an id back while PLOT_MAX plots are open and the close
  // queue is full, and the new plot that takes that id
  logic [IDS-1:0] chk_room;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_room <= '0;
    end else begin
      if (pk_plx_asc.id_alloc) chk_room[pk_plx_asc.id_alloc_id] <= 1'b0;
      if (pk_plx_asc.merge_free && pk_plx_asc.fin_cq_full && pk_plx_asc.asc_open == PLOT_MAX) begin
        chk_room[pk_plx_asc.merge_free_id] <= 1'b1;
      end
    end
  end

  c_merge_full :
  cover property (pk_plx_asc.merge_free && pk_plx_asc.fin_cq_full && pk_plx_asc.asc_open == PLOT_MAX);

  c_merge_room :
  cover property (pk_plx_asc.id_alloc && pk_plx_asc.fin_cq_full && chk_room[pk_plx_asc.id_alloc_id]);

endmodule

bind pk_plx_asc pk_plx_asc_chk #(
    .PLOT_MAX(PLOT_MAX)
) u_pk_plx_asc_chk (
    .clk  (clk),
    .rst_n(rst_n)
);
