// =============================================================================
// pk_plx_asc_formal.sv : association unit ids, lists and cells harness
// =============================================================================

module pk_plx_asc_formal #(
    parameter PLOT_MAX   = 8,
    parameter PART       = 0,
    parameter RANGE_ENDS = 0,
    parameter DATA_FREE  = 0,
    parameter PLAN       = 0,
    parameter ID_W       = $clog2(PLOT_MAX) + 1
) (
    input logic clk,
    input logic rst_n,

    // run stream
    input logic        run_valid,
    input logic [ 1:0] run_kind,
    input logic [11:0] run_lo,
    input logic [11:0] run_hi,
    input logic [ 7:0] run_cells,
    input logic [23:0] run_sw,
    input logic [35:0] run_swr,
    input logic [15:0] run_peak,
    input logic [11:0] run_peak_range,
    input logic [ 1:0] run_cut_lo,
    input logic [ 1:0] run_cut_hi,
    input logic        run_new_cut,
    input logic        run_incomplete,
    input logic        run_bq_pop,

    // sweep fields and configuration
    input logic [15:0] in_sw_seq,
    input logic [15:0] in_sw_az,
    input logic [63:0] in_sw_time,
    input logic [15:0] in_sw_elapsed,
    input logic [ 1:0] in_cfg_gap_r,
    input logic [ 3:0] in_cfg_gap_az,
    input logic [15:0] in_cfg_split_drop,
    input logic [ 7:0] in_cfg_ext_az,
    input logic [ 7:0] in_cfg_min_cells,
    input logic [ 4:0] in_cfg_min_sweeps,
    input logic        in_flush,

    // report unit
    input logic            fin_st_rd,
    input logic [ID_W-1:0] fin_st_id,
    input logic            fin_id_free,
    input logic [ID_W-1:0] fin_id
);

  `include "pk_plx_defs.vh"

  localparam IDS = 2 * PLOT_MAX;
  localparam RAM_AW = $clog2(IDS);
  localparam SUM_W = 16;
  localparam [1:0] KIND_START = 2'd0;
  localparam [1:0] KIND_RUN = 2'd1;
  localparam [1:0] KIND_END = 2'd2;

  // id owners in the shadow map
  localparam [1:0] OWN_FREE = 2'd0;
  localparam [1:0] OWN_OPEN = 2'd1;
  localparam [1:0] OWN_CLOSED = 2'd2;

  // ---------------------------------------------------------------------------
  // Reset in the first cycle only
  // ---------------------------------------------------------------------------
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb assume (rst_n == !init_q);

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  logic                    asc_run_ready;
  logic                    asc_flush_done;
  logic                    asc_pass_done;
  logic                    asc_bq_loaded;
  logic                    asc_bq_valid;
  logic [   PLX_RNG_W-1:0] asc_bq_pos;
  logic                    asc_bq_kind;
  logic                    asc_cq_push;
  logic                    fin_cq_full;
  logic [    PLX_ID_W-1:0] asc_cq_id;
  logic                    asc_st_gnt;
  logic                    asc_id_ready;
  logic [  PLX_OPEN_W-1:0] asc_open;
  logic                    asc_plot_full;
  logic                    asc_dropped;

  /* verilator lint_off PINCONNECTEMPTY */
  pk_plx_asc #(
      .PLOT_MAX(PLOT_MAX)
  ) u_asc (
      .clk              (clk),
      .rst_n            (rst_n),
      .run_valid        (run_valid),
      .run_kind         (run_kind),
      .run_lo           (run_lo),
      .run_hi           (run_hi),
      .run_cells        (run_cells),
      .run_sw           (run_sw),
      .run_swr          (run_swr),
      .run_peak         (run_peak),
      .run_peak_range   (run_peak_range),
      .run_cut_lo       (run_cut_lo),
      .run_cut_hi       (run_cut_hi),
      .run_new_cut      (run_new_cut),
      .run_incomplete   (run_incomplete),
      .asc_run_ready    (asc_run_ready),
      .in_sw_seq        (in_sw_seq),
      .in_sw_az         (in_sw_az),
      .in_sw_time       (in_sw_time),
      .in_sw_elapsed    (in_sw_elapsed),
      .in_cfg_gap_r     (in_cfg_gap_r),
      .in_cfg_gap_az    (in_cfg_gap_az),
      .in_cfg_split_drop(in_cfg_split_drop),
      .in_cfg_ext_az    (in_cfg_ext_az),
      .in_cfg_min_cells (in_cfg_min_cells),
      .in_cfg_min_sweeps(in_cfg_min_sweeps),
      .in_flush         (in_flush),
      .asc_flush_done   (asc_flush_done),
      .asc_pass_done    (asc_pass_done),
      .asc_bq_loaded    (asc_bq_loaded),
      .asc_bq_valid     (asc_bq_valid),
      .asc_bq_pos       (asc_bq_pos),
      .asc_bq_kind      (asc_bq_kind),
      .run_bq_pop       (run_bq_pop),
      .asc_cq_push      (asc_cq_push),
      .fin_cq_full      (fin_cq_full),
      .asc_cq_id        (asc_cq_id),
      .asc_cq_lost      (),
      .asc_cq_min_cells (),
      .asc_cq_min_sweeps(),
      .asc_cq_flags     (),
      .fin_st_rd        (fin_st_rd),
      .fin_st_id        (fin_st_id),
      .asc_st_gnt       (asc_st_gnt),
      .asc_st_rvalid    (),
      .asc_st_rdata     (),
      .fin_id_free      (fin_id_free),
      .fin_id           (fin_id),
      .asc_id_ready     (asc_id_ready),
      .asc_open         (asc_open),
      .asc_plot_full    (asc_plot_full),
      .asc_dropped      (asc_dropped)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wire asc_idle = u_asc.asc_idle;
  wire run_take = run_valid && asc_run_ready;
  wire run_start = run_take && (run_kind == KIND_START);
  wire run_det = run_take && (run_kind == KIND_RUN);
  wire run_end = run_take && (run_kind == KIND_END);

  // ---------------------------------------------------------------------------
  // Shadow id owners
  // ---------------------------------------------------------------------------
  logic [1:0] own_q[IDS];
  logic [$clog2(IDS):0] closed_cnt;
  logic [$clog2(IDS):0] open_cnt;

  always_comb begin
    closed_cnt = '0;
    open_cnt   = '0;
    for (int id = 0; id < IDS; id++) begin
      closed_cnt += (own_q[id] == OWN_CLOSED);
      open_cnt += (own_q[id] == OWN_OPEN);
    end
  end

  wire id_alloc = u_asc.id_alloc;
  wire [PLX_ID_W-1:0] alloc_id = u_asc.id_alloc_id;
  wire merge_free = u_asc.merge_free;
  wire [PLX_ID_W-1:0] merge_id = u_asc.merge_free_id;
  wire close_req = u_asc.close_req;
  wire [PLX_ID_W-1:0] close_id = u_asc.close_id;
  wire id_ret = fin_id_free && asc_id_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int id = 0; id < IDS; id++) own_q[id] <= OWN_FREE;
    end else begin
      if (id_ret) own_q[fin_id] <= OWN_FREE;
      if (merge_free) own_q[merge_id] <= OWN_FREE;
      if (asc_dropped) own_q[close_id] <= OWN_FREE;
      if (asc_cq_push) own_q[close_id] <= OWN_CLOSED;
      if (id_alloc) own_q[alloc_id] <= OWN_OPEN;
    end
  end

  // ---------------------------------------------------------------------------
  // Report unit
  // ---------------------------------------------------------------------------
  // The close queue holds PLOT_MAX entries in close order, and an entry is in
  // use until its id is returned. The report path takes the head at most once
  // every PLX_SLOT cycles and returns its id once the sums are read. The plots
  // that it holds after that own no id, so they are not modelled. Every
  // request holds until it is taken. Store reads are left out of the ids and
  // lists proofs, because the pass takes the store port first.
  localparam QUEUE_W = $clog2(PLOT_MAX) + 1;

  logic [PLX_ID_W-1:0] queue_id_q[PLOT_MAX];
  logic [QUEUE_W-1:0] queue_used_q;
  logic [QUEUE_W-1:0] queue_base;
  logic [3:0] slot_wait_q;

  assign fin_cq_full = (queue_used_q == PLOT_MAX[QUEUE_W-1:0]);
  assign queue_base = queue_used_q - QUEUE_W'(id_ret);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_used_q <= '0;
      slot_wait_q  <= '0;
    end else begin
      queue_used_q <= queue_base + QUEUE_W'(asc_cq_push);
      if (id_ret) begin
        slot_wait_q <= 4'(PLX_SLOT - 1);
      end else if (slot_wait_q != '0) begin
        slot_wait_q <= slot_wait_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < PLOT_MAX; entry++) begin
      if (asc_cq_push && entry == queue_base) begin
        queue_id_q[entry] <= asc_cq_id;
      end else if (id_ret && entry + 1 < PLOT_MAX) begin
        queue_id_q[entry] <= queue_id_q[entry+1];
      end
    end
  end

  always_comb begin
    if (fin_id_free) assume (queue_used_q != '0 && fin_id == queue_id_q[0]);
    if (PART != 2) assume (!fin_st_rd);
  end

  always_ff @(posedge clk) begin
    if (rst_n && !init_q) begin
      if ($past(fin_id_free && !asc_id_ready && rst_n)) begin
        assume (fin_id_free && fin_id == $past(fin_id));
      end else if (slot_wait_q != '0) begin
        assume (!fin_id_free);
      end
      if ($past(fin_st_rd && !asc_st_gnt && rst_n)) assume (fin_st_rd && fin_st_id == $past(fin_st_id));
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencer and run builder
  // ---------------------------------------------------------------------------
  // START only between passes and flushes, RUN once the boundary head is
  // loaded, END after the runs. A flush pulse only while nothing runs.
  logic env_sweep_q;
  logic env_ended_q;
  logic env_flush_q;
  logic env_run_seen_q;
  logic [PLX_RNG_W:0] env_floor_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      env_sweep_q    <= 1'b0;
      env_ended_q    <= 1'b0;
      env_flush_q    <= 1'b0;
      env_run_seen_q <= 1'b0;
      env_floor_q    <= '0;
    end else begin
      if (run_start) begin
        env_sweep_q <= 1'b1;
      end else if (asc_pass_done) begin
        env_sweep_q <= 1'b0;
      end
      if (run_start) begin
        env_ended_q <= 1'b0;
      end else if (run_end) begin
        env_ended_q <= 1'b1;
      end
      if (in_flush) begin
        env_flush_q <= 1'b1;
      end else if (asc_flush_done) begin
        env_flush_q <= 1'b0;
      end
      if (run_start) begin
        env_run_seen_q <= 1'b0;
        env_floor_q    <= '0;
      end else begin
        if (run_det) begin
          env_run_seen_q <= 1'b1;
          env_floor_q    <= {1'b0, run_hi} + 1'b1;
        end
        if (run_bq_pop && ({1'b0, asc_bq_pos} + 1'b1 > env_floor_q)) begin
          env_floor_q <= {1'b0, asc_bq_pos} + 1'b1;
        end
      end
    end
  end

  // With PLAN set, the items follow one order of kinds over three passes and
  // each is offered as soon as it may be, with no id returns and no flush.
  // Every other input stays free. The close queue then fills in the second
  // pass and a merge meets it in the third.
  localparam PLAN_ITEMS = 13;
  localparam [2*PLAN_ITEMS-1:0] PLAN_KINDS = {
    KIND_END, KIND_RUN, KIND_RUN, KIND_RUN, KIND_START,
    KIND_END, KIND_RUN, KIND_RUN, KIND_START,
    KIND_END, KIND_RUN, KIND_RUN, KIND_START
  };

  logic [3:0] plan_item_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_item_q <= '0;
    end else if (run_take && plan_item_q != 4'(PLAN_ITEMS)) begin
      plan_item_q <= plan_item_q + 1'b1;
    end
  end

  wire [1:0] plan_kind = PLAN_KINDS[2*plan_item_q+:2];
  wire plan_ready = (plan_kind == KIND_START) ? (!env_sweep_q && !env_flush_q) :
      (env_sweep_q && !env_ended_q && asc_bq_loaded);

  always_comb begin
    if (PLAN) begin
      assume (!in_flush && !fin_id_free);
      if (plan_item_q != 4'(PLAN_ITEMS)) begin
        if (run_valid) assume (run_kind == plan_kind);
        if (plan_ready) assume (run_valid);
      end
    end
  end

  always_comb begin
    if (run_valid && run_kind == KIND_START) assume (!env_sweep_q && !env_flush_q && !in_flush);
    if (run_valid && run_kind != KIND_START) assume (env_sweep_q && !env_ended_q && asc_bq_loaded);
    if (in_flush) assume (asc_idle && !env_sweep_q && !env_flush_q);
    assume (run_kind != 2'd3);

    // Runs rise, stay inside the live boundaries and hold their cells. With
    // DATA_FREE set the proof cuts every range, age and extent comparison, so
    // these assumptions on ranges are left out.
    if (!DATA_FREE && run_valid && run_kind == KIND_RUN) begin
      assume (run_lo <= run_hi);
      assume ({1'b0, run_lo} >= env_floor_q);
      assume (!asc_bq_valid || run_hi <= asc_bq_pos);
      assume (!(run_new_cut && asc_bq_valid && asc_bq_pos == run_hi));
      assume (run_cells != '0 && {4'd0, run_cells} <= run_hi - run_lo + 1'b1);
      assume (run_cells <= 8'd3);
    end

    // a boundary is popped only once the runs have passed it
    if (run_bq_pop) assume (asc_bq_valid && asc_bq_loaded && env_sweep_q && !env_ended_q);
    if (!DATA_FREE && run_bq_pop && env_run_seen_q) begin
      assume ({1'b0, asc_bq_pos} + 1'b1 >= env_floor_q);
    end

    // legal sweep fields and configuration
    assume (in_sw_elapsed != '0);
    assume (in_cfg_gap_az <= PLX_GAP_AZ_MAX);
    assume (in_cfg_ext_az != '0);
    assume (in_cfg_min_cells != '0);
    assume (in_cfg_min_sweeps != '0 && in_cfg_min_sweeps <= PLX_MIN_SWEEPS_MAX);

    // Runs lie in the first and last eight cells only. The last cells keep
    // the touch test where hi + GAP_R + 1 passes the top of the range, and
    // the proof goes deeper.
    if (RANGE_ENDS && !DATA_FREE) begin
      assume (run_lo[PLX_RNG_W-1:3] == '0 || run_lo[PLX_RNG_W-1:3] == '1);
      assume (run_hi[PLX_RNG_W-1:3] == '0 || run_hi[PLX_RNG_W-1:3] == '1);
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && !init_q) begin
      if ($past(run_valid && !asc_run_ready && rst_n)) begin
        assume (run_valid && run_kind == $past(run_kind) && run_new_cut == $past(run_new_cut));
      end
      if (!DATA_FREE && $past(run_valid && !asc_run_ready && rst_n)) begin
        assume (run_lo == $past(run_lo) &&
                run_hi == $past(run_hi) && run_cells == $past(run_cells) &&
                run_sw == $past(run_sw) && run_swr == $past(run_swr) &&
                run_peak == $past(run_peak) && run_peak_range == $past(run_peak_range) &&
                run_cut_lo == $past(run_cut_lo) && run_cut_hi == $past(run_cut_hi) &&
                run_incomplete == $past(run_incomplete));
      end
    end
  end

  // ===========================================================================
  // Ids: every id in exactly one place
  // ===========================================================================
  // Free ids are counted in the pool, the spill RAM, the RAM read in flight
  // and the reset count. Open ids are in the list between passes, closed ids
  // with the report unit.
  wire [PLX_ID_W-1:0] spill_q[IDS];
  wire [PLX_ID_W-1:0] inflight_id = u_asc.u_ids.u_ram.g_model.u_model.ram_rdata_q;

  for (genvar addr = 0; addr < IDS; addr++) begin : g_spill
    assign spill_q[addr] = u_asc.u_ids.u_ram.g_model.u_model.ram_mem[addr];
  end

  // list bank shadow of ids
  logic [PLX_ID_W-1:0] list_id_q[2][PLOT_MAX];

  always_ff @(posedge clk) begin
    if (u_asc.lst_we0) list_id_q[0][u_asc.lst_wr_addr] <= u_asc.list_wr_data[PLX_ID_W-1:0];
    if (u_asc.lst_we1) list_id_q[1][u_asc.lst_wr_addr] <= u_asc.list_wr_data[PLX_ID_W-1:0];
  end

  wire [RAM_AW:0] spill_used = u_asc.u_ids.ids_wr_ptr_q - u_asc.u_ids.ids_rd_ptr_q;

  logic [5:0] free_places[IDS];
  logic [5:0] list_places[IDS];

  always_comb begin
    for (int id = 0; id < IDS; id++) begin
      free_places[id] = '0;
      list_places[id] = '0;
      for (int slot = 0; slot < 8; slot++) begin
        if (slot < u_asc.u_ids.ids_cnt_q && u_asc.u_ids.ids_pool_q[slot] == id) free_places[id] += 1'b1;
      end
      for (int addr = 0; addr < IDS; addr++) begin
        if (RAM_AW'(addr - u_asc.u_ids.ids_rd_ptr_q) < spill_used && spill_q[addr] == id) begin
          free_places[id] += 1'b1;
        end
      end
      if (u_asc.u_ids.ids_inflight_q && inflight_id == id) free_places[id] += 1'b1;
      if (u_asc.u_ids.ids_counting && id >= u_asc.u_ids.ids_count_q) free_places[id] += 1'b1;
      for (int addr = 0; addr < PLOT_MAX; addr++) begin
        if (addr < u_asc.asc_lst_cnt_q && list_id_q[u_asc.asc_lst_cur_q][addr] == id) begin
          list_places[id] += 1'b1;
        end
      end
    end
  end

  // Pipeline empty outside a pass
  wire pipe_empty = !u_asc.u_pass.asc_active_q && !u_asc.u_pass.asc_valid_s1 &&
      !u_asc.u_pass.asc_run_s2 && !u_asc.u_pass.asc_bnd_s2 && !u_asc.u_pass.asc_end_s2 &&
      !u_asc.u_pass.asc_mem_s2 && !u_asc.u_pass.asc_cls_s2 && !u_asc.u_pass.asc_fin_s2 &&
      !u_asc.bnd_s3 && !u_asc.end_s3 && !u_asc.cls_s3 && !u_asc.free_s3 && !u_asc.mem_s3 &&
      !u_asc.fin_s3 && u_asc.u_end.e_slot_s4 == '0 && u_asc.u_end.e_slot_s5 == '0 &&
      !u_asc.u_end.e_tail_q && !u_asc.u_end.e_split_hold_q && !u_asc.u_end.e_held_q;

  // Sequencing, pool and close port (PART 3 holds these alone)
  generate
    if (PART == 0 || PART == 3) begin : g_seq
      always_ff @(posedge clk) begin
        if (rst_n) begin
          a_pass_flush : assert (!(u_asc.asc_busy_q && u_asc.asc_flushing_q));
          a_pass_active : assert (!u_asc.u_pass.asc_active_q || u_asc.asc_busy_q);
          if (!u_asc.asc_busy_q) a_pipe_empty : assert (pipe_empty);
          a_one_free : assert (!(merge_free && asc_dropped));
          a_pool_bound : assert (u_asc.u_ids.ids_cnt_q <= 4'd8);
          a_ids_ret_ready : assert (!asc_id_ready || u_asc.u_ids.ids_cnt_q <= 4'd5);
          a_ids_count : assert (u_asc.u_ids.ids_count_q <= IDS);
          a_ids_counting : assert (!u_asc.u_ids.ids_counting ||
                                   (u_asc.u_ids.ids_rd_ptr_q == '0 && !u_asc.u_ids.ids_inflight_q));
          a_ids_inflight : assert (!u_asc.u_ids.ids_inflight_q || u_asc.u_ids.ids_cnt_q <= 4'd5);
          a_push_room : assert (!close_req || fin_cq_full || asc_cq_push);
          a_drop_full : assert (!close_req || !fin_cq_full ||
                                (asc_dropped && !asc_cq_push && u_asc.u_ids.free_valid &&
                                 u_asc.u_ids.free_id == close_id));
        end
      end
    end
  endgenerate

  generate
    if (PART == 0) begin : g_ids
      always_ff @(posedge clk) begin
        if (rst_n) begin
          a_bank_counts : assert (u_asc.asc_lst_cnt_q <= PLOT_MAX && u_asc.asc_lst_wr_ptr_q <= PLOT_MAX &&
                                  u_asc.asc_bq_wr_ptr_q <= PLOT_MAX);
        end
      end

      always_ff @(posedge clk) begin
        if (rst_n) begin
          a_alloc_free : assert (!id_alloc || own_q[alloc_id] == OWN_FREE);
          a_close_open : assert (!close_req || own_q[close_id] == OWN_OPEN);
          a_merge_open : assert (!merge_free || own_q[merge_id] == OWN_OPEN);
          a_alloc_avail : assert (!id_alloc || u_asc.u_ids.avail);
          a_spill_bound : assert (spill_used <= IDS);
          if (asc_idle) a_open_owned : assert (asc_open == open_cnt);
          a_open_bound : assert (asc_open <= PLOT_MAX);
        end
      end

      // Id budget
      wire [$clog2(IDS)+1:0] owned = open_cnt + closed_cnt;

      always_ff @(posedge clk) begin
        if (rst_n) begin
          a_budget_alloc : assert (!id_alloc || owned < IDS);
          a_alloc_budget : assert (!id_alloc || open_cnt < PLOT_MAX);
          a_open_ids : assert (open_cnt <= PLOT_MAX);
          a_closed_ids : assert (closed_cnt <= PLOT_MAX);
          a_open_ids_count : assert (asc_open == open_cnt);
        end
      end

      for (genvar id = 0; id < IDS; id++) begin : g_place
        always_ff @(posedge clk) begin
          if (rst_n) begin
            a_free_place : assert (free_places[id] == ((own_q[id] == OWN_FREE) ? 6'd1 : 6'd0));
            if (asc_idle) begin
              a_open_place : assert (list_places[id] == ((own_q[id] == OWN_OPEN) ? 6'd1 : 6'd0));
            end
          end
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Reach
  // ---------------------------------------------------------------------------
  logic [1:0] passes_q;
  logic [IDS-1:0] closed_once_q;
  logic [IDS-1:0] room_q;

  // An id that a merge gave back while PLOT_MAX plots were open and the
  // close queue was full
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passes_q      <= '0;
      closed_once_q <= '0;
      room_q        <= '0;
    end else begin
      if (asc_pass_done && passes_q != 2'd3) passes_q <= passes_q + 1'b1;
      if (asc_cq_push) closed_once_q[close_id] <= 1'b1;
      if (id_alloc) room_q[alloc_id] <= 1'b0;
      if (merge_free && fin_cq_full && asc_open == PLOT_MAX) room_q[merge_id] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_drop : cover (asc_dropped);
    end
  end

  generate
    if (PLAN) begin : g_plan_reach
      always_ff @(posedge clk) begin
        if (rst_n) begin
          c_merge_full : cover (merge_free && fin_cq_full && asc_open == PLOT_MAX);
          c_merge_room : cover (id_alloc && fin_cq_full && room_q[alloc_id]);
        end
      end
    end else begin : g_reach
      always_ff @(posedge clk) begin
        if (rst_n) begin
          c_pass : cover (asc_pass_done && open_cnt != '0);
          c_second_pass : cover (asc_pass_done && passes_q == 2'd1 && open_cnt >= 2);
          c_close : cover (asc_cq_push && passes_q != '0);
          c_list_second : cover (u_asc.u_list_rdq.rdq_pop && u_asc.asc_busy_q && passes_q == 2'd1);
          c_list_full : cover (u_asc.asc_lst_cnt_q == PLOT_MAX);
          c_id_reuse : cover (id_alloc && closed_once_q[alloc_id]);
          c_flush : cover (asc_flush_done && passes_q == 2'd2);
        end
      end
    end
  endgenerate

  // ===========================================================================
  // Lists: ascending disjoint intervals, rising boundaries
  // ===========================================================================
  wire [PLX_RNG_W-1:0] wr_lo = u_asc.list_wr_data[PLX_LE_LO_LSB+:PLX_RNG_W];
  wire [PLX_RNG_W-1:0] wr_hi = u_asc.list_wr_data[PLX_LE_HI_LSB+:PLX_RNG_W];
  wire [PLX_RNG_W-1:0] wr_bpos = u_asc.list_wr_data[PLX_LE_BPOS_LSB+:PLX_RNG_W];
  wire wr_bvalid = u_asc.list_wr_data[PLX_LE_BVALID];
  wire [PLX_RNG_W-1:0] rd_lo = u_asc.lh_entry[PLX_LE_LO_LSB+:PLX_RNG_W];
  wire [PLX_RNG_W-1:0] rd_hi = u_asc.lh_entry[PLX_LE_HI_LSB+:PLX_RNG_W];
  wire rd_pop = u_asc.u_list_rdq.rdq_pop;
  wire [PLX_RNG_W-1:0] bq_pos = u_asc.bq_wr_data[PLX_RNG_W-1:0];

  logic wr_seen_q;
  logic [PLX_RNG_W-1:0] wr_last_hi_q;
  logic rd_seen_q;
  logic [PLX_RNG_W-1:0] rd_last_hi_q;
  logic bq_seen_q;
  logic [PLX_RNG_W-1:0] bq_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_seen_q    <= 1'b0;
      wr_last_hi_q <= '0;
      rd_seen_q    <= 1'b0;
      rd_last_hi_q <= '0;
      bq_seen_q    <= 1'b0;
      bq_last_q    <= '0;
    end else begin
      if (u_asc.pass_start) begin
        wr_seen_q <= 1'b0;
      end else if (u_asc.list_wr) begin
        wr_seen_q    <= 1'b1;
        wr_last_hi_q <= wr_hi;
      end
      if (u_asc.lh_start) begin
        rd_seen_q <= 1'b0;
      end else if (rd_pop) begin
        rd_seen_q    <= 1'b1;
        rd_last_hi_q <= rd_hi;
      end
      if (u_asc.pass_start) begin
        bq_seen_q <= 1'b0;
      end else if (u_asc.bq_wr) begin
        bq_seen_q <= 1'b1;
        bq_last_q <= bq_pos;
      end
    end
  end

  generate
    if (PART == 1) begin : g_lists
      always_ff @(posedge clk) begin
        if (rst_n) begin
          if (u_asc.list_wr) begin
            a_list_wr_interval : assert (wr_lo <= wr_hi);
            a_list_wr_order : assert (!wr_seen_q || wr_lo > wr_last_hi_q);
            a_list_wr_bnd : assert (!wr_bvalid || (wr_bpos >= wr_hi));
          end
          if (u_asc.lh_valid) a_list_interval : assert (rd_lo <= rd_hi);
          if (rd_pop && rd_seen_q) a_list_order : assert (rd_lo > rd_last_hi_q);
          if (u_asc.bq_wr && bq_seen_q) a_bq_order : assert (bq_pos > bq_last_q);
        end
      end
    end
  endgenerate

  // ===========================================================================
  // Cells: every accepted cell in one plot or one counted drop
  // ===========================================================================
  // Cells of a plot are read from a shadow of the store's N field, updated
  // as the pass writes the store.
  wire st_wr = u_asc.st_wr;
  wire [PLX_ID_W-1:0] st_wr_id = u_asc.st_wr_id;
  wire [SUM_W-1:0] st_wr_n = SUM_W'(u_asc.st_wr_data[PLX_ST_N_LSB+:PLX_CNT_W]);

  logic [SUM_W-1:0] cells_q[IDS];
  logic [SUM_W-1:0] cells_in_q;
  logic [SUM_W-1:0] cells_closed_q;
  logic [SUM_W-1:0] cells_dropped_q;
  logic [SUM_W-1:0] cells_full_q;
  logic [SUM_W-1:0] cells_open;
  logic [SUM_W-1:0] close_cells;

  assign close_cells = (st_wr && st_wr_id == close_id) ? st_wr_n : cells_q[close_id];

  always_comb begin
    cells_open = '0;
    for (int id = 0; id < IDS; id++) begin
      if (own_q[id] == OWN_OPEN) cells_open += cells_q[id];
    end
  end

  always_ff @(posedge clk) begin
    if (st_wr) cells_q[st_wr_id] <= st_wr_n;
  end

  // The proof cuts the store's read data, and only its N field is tied to
  // the shadow, so every other field is free.
  logic [SUM_W-1:0] st_rd_n_q;

  always_ff @(posedge clk) begin
    if (u_asc.st_en && !st_wr) st_rd_n_q <= cells_q[u_asc.st_addr];
  end

  always_comb begin
    if (PART == 2 && !init_q) assume (SUM_W'(u_asc.st_rdata[PLX_ST_N_LSB+:PLX_CNT_W]) == st_rd_n_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cells_in_q      <= '0;
      cells_closed_q  <= '0;
      cells_dropped_q <= '0;
      cells_full_q    <= '0;
    end else begin
      if (run_det) cells_in_q <= cells_in_q + SUM_W'(run_cells);
      if (asc_cq_push) cells_closed_q <= cells_closed_q + close_cells;
      if (asc_dropped) cells_dropped_q <= cells_dropped_q + close_cells;
      if (asc_plot_full) cells_full_q <= cells_full_q + SUM_W'(u_asc.u_end.f_rn_s6);
    end
  end

  generate
    if (PART == 2) begin : g_cells
      always_ff @(posedge clk) begin
        if (rst_n && asc_idle) begin
          a_cells : assert (cells_in_q == cells_open + cells_closed_q + cells_dropped_q + cells_full_q);
        end
      end
    end
  endgenerate

endmodule
