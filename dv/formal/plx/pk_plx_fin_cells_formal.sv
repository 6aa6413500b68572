// =============================================================================
// pk_plx_fin_cells_formal.sv : report unit close and cell harness
// =============================================================================

module pk_plx_fin_cells_formal #(
    parameter PLOT_MAX = 4
) (
    input logic clk,
    input logic rst_n,

    // closes of the association
    input logic        close_req,
    input logic [ 2:0] close_id,
    input logic [19:0] close_cells,
    input logic [ 7:0] close_min_cells,
    input logic [ 4:0] close_min_sweeps,
    input logic [ 7:0] close_flags,

    // store, id pool and sink
    input logic         sym_arm,
    input logic         asc_st_gnt,
    input logic [376:0] st_rdata_free,
    input logic         asc_id_ready,
    input logic         m_axis_tready
);

  `include "pk_plx_defs.vh"

  localparam IDS = 2 * PLOT_MAX;
  localparam [PLX_LOST_W-1:0] LOST_MAX = {PLX_LOST_W{1'b1}};

  // ---------------------------------------------------------------------------
  // Reset in the first cycle only
  // ---------------------------------------------------------------------------
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb assume (rst_n == !init_q);

  wire live = !init_q && rst_n;

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  logic                  fin_cq_full;
  logic                  fin_st_rd;
  logic [  PLX_ID_W-1:0] fin_st_id;
  logic                  asc_st_rvalid;
  logic [  PLX_ST_W-1:0] asc_st_rdata;
  logic                  fin_id_free;
  logic [  PLX_ID_W-1:0] fin_id;
  logic                  m_axis_tvalid;
  logic [PLX_AXIS_W-1:0] m_axis_tdata;
  logic                  m_axis_tlast;
  logic                  fin_reported;
  logic                  fin_rejected;
  logic [PLX_LOST_W-1:0] asc_cq_lost;

  wire asc_cq_push = close_req && !fin_cq_full;
  wire close_drop = close_req && fin_cq_full;

  pk_plx_fin #(
      .PLOT_MAX(PLOT_MAX)
  ) u_fin (
      .clk              (clk),
      .rst_n            (rst_n),
      .asc_cq_push      (asc_cq_push),
      .asc_cq_id        (close_id),
      .asc_cq_lost      (asc_cq_lost),
      .asc_cq_min_cells (close_min_cells),
      .asc_cq_min_sweeps(close_min_sweeps),
      .asc_cq_flags     (close_flags),
      .fin_cq_full      (fin_cq_full),
      .fin_st_rd        (fin_st_rd),
      .fin_st_id        (fin_st_id),
      .asc_st_gnt       (asc_st_gnt),
      .asc_st_rvalid    (asc_st_rvalid),
      .asc_st_rdata     (asc_st_rdata),
      .fin_id_free      (fin_id_free),
      .fin_id           (fin_id),
      .asc_id_ready     (asc_id_ready),
      .m_axis_tvalid    (m_axis_tvalid),
      .m_axis_tready    (m_axis_tready),
      .m_axis_tdata     (m_axis_tdata),
      .m_axis_tlast     (m_axis_tlast),
      .fin_reported     (fin_reported),
      .fin_rejected     (fin_rejected)
  );

  // ---------------------------------------------------------------------------
  // Association side
  // ---------------------------------------------------------------------------
  // A plot closes with an id that the report unit does not hold, keeps its
  // store entry until the id comes back, and a close that meets a full queue
  // is counted in the lost count of the next push.
  logic                  held_q       [IDS];
  logic [PLX_LOST_W-1:0] id_lost_q    [IDS];
  logic [PLX_LOST_W-1:0] drops_q;
  logic                  rd_pending_q;
  logic [  PLX_ID_W-1:0] rd_id_q;

  wire id_return = fin_id_free && asc_id_ready;

  // The qualification values are those of the registers, whose writes are
  // checked against the legal ranges. Only the cell count and the low five
  // bits of the first and last sequence numbers are left free in the store
  // entry, which is all that qualification reads. The sums only feed the
  // centroid dividers and are held at SW = 1 to keep the solver off the
  // divisions.
  logic [PLX_ST_W-1:0] st_fixed;

  always_comb begin
    st_fixed = '0;
    st_fixed[PLX_ST_N_LSB+:PLX_CNT_W] = st_rdata_free[PLX_ST_N_LSB+:PLX_CNT_W];
    st_fixed[PLX_ST_FIRST_LSB+:5] = st_rdata_free[PLX_ST_FIRST_LSB+:5];
    st_fixed[PLX_ST_LAST_LSB+:5] = st_rdata_free[PLX_ST_LAST_LSB+:5];
    st_fixed[PLX_ST_SW_LSB+:PLX_SW_W] = PLX_SW_W'(1);
  end

  always_comb begin
    if (close_req) assume (!held_q[close_id]);
    assume (close_min_cells != '0);
    assume (close_min_sweeps != '0 && close_min_sweeps <= PLX_MIN_SWEEPS_MAX);
    assume (close_flags == '0);
    if (asc_st_gnt) assume (fin_st_rd);
  end

  assign asc_cq_lost   = drops_q;
  assign asc_st_rvalid = rd_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int id = 0; id < IDS; id++) held_q[id] <= 1'b0;
      drops_q      <= '0;
      rd_pending_q <= 1'b0;
      rd_id_q      <= '0;
    end else begin
      if (id_return) held_q[fin_id] <= 1'b0;
      if (asc_cq_push) begin
        held_q[close_id]    <= 1'b1;
        id_lost_q[close_id] <= drops_q;
      end
      if (asc_cq_push) drops_q <= '0;
      else if (close_drop && drops_q != LOST_MAX) drops_q <= drops_q + 1'b1;
      rd_pending_q <= asc_st_gnt;
      if (asc_st_gnt) rd_id_q <= fin_st_id;
    end
  end

  // ---------------------------------------------------------------------------
  // Carried drops
  // ---------------------------------------------------------------------------
  wire                  take = asc_st_rvalid;
  wire [PLX_LOST_W-1:0] take_lost = id_lost_q[rd_id_q];
  wire [PLX_SEQ_W-1:0]  take_span = asc_st_rdata[PLX_ST_LAST_LSB+:PLX_SEQ_W] -
      asc_st_rdata[PLX_ST_FIRST_LSB+:PLX_SEQ_W];
  wire [PLX_CNT_W-1:0]  take_cells = asc_st_rdata[PLX_ST_N_LSB+:PLX_CNT_W];
  logic                 verdict_due_q;
  logic [PLX_LOST_W-1:0] verdict_lost_q;
  logic [PLX_LOST_W-1:0] carry_q;
  logic [PLX_LOST_W:0]   carry_sum;
  logic [PLX_LOST_W-1:0] carry_total;

  assign carry_sum   = (PLX_LOST_W + 1)'(carry_q) + (PLX_LOST_W + 1)'(verdict_lost_q);
  assign carry_total = carry_sum[PLX_LOST_W] ? LOST_MAX : carry_sum[PLX_LOST_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_due_q  <= 1'b0;
      verdict_lost_q <= '0;
      carry_q        <= '0;
    end else begin
      verdict_due_q  <= take;
      verdict_lost_q <= take_lost;
      if (verdict_due_q) carry_q <= fin_rejected ? carry_total : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------
  logic [2:0] out_beat_q;
  logic [1:0] waiting_q;

  wire record_start = m_axis_tvalid && m_axis_tready && (out_beat_q == 3'd0);
  wire [PLX_CNT_W-1:0] rec_cells = m_axis_tdata[PLX_P0_CELLS_LSB+:PLX_CNT_W];
  wire [PLX_LOST_W-1:0] rec_lost = m_axis_tdata[PLX_P0_LOST_LSB+:PLX_LOST_W];
  wire qualified = verdict_due_q && !fin_rejected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_beat_q <= '0;
      waiting_q  <= '0;
    end else begin
      if (m_axis_tvalid && m_axis_tready) out_beat_q <= m_axis_tlast ? 3'd0 : out_beat_q + 1'b1;
      waiting_q <= waiting_q + 2'(qualified) - 2'(record_start);
    end
  end

  // ---------------------------------------------------------------------------
  // One symbolic close
  // ---------------------------------------------------------------------------
  // The close pushed when sym_arm is high is followed through the queue, the
  // store read and its verdict to its record. Its store entry holds the cell
  // count it closed with.
  localparam [2:0] SYM_WAIT = 3'd0;
  localparam [2:0] SYM_QUEUED = 3'd1;
  localparam [2:0] SYM_VERDICT = 3'd2;
  localparam [2:0] SYM_RECORD = 3'd3;
  localparam [2:0] SYM_DONE = 3'd4;
  localparam CQ_PTR_W = $clog2(PLOT_MAX);

  logic [           2:0] sym_state_q;
  logic [  PLX_ID_W-1:0] sym_id_q;
  logic [ PLX_CNT_W-1:0] sym_cells_q;
  logic [PLX_LOST_W-1:0] sym_lost_q;
  logic [           7:0] sym_min_cells_q;
  logic [           4:0] sym_min_sweeps_q;
  logic [    CQ_PTR_W:0] sym_slot_q;
  logic                  sym_ok_q;
  logic [PLX_LOST_W-1:0] sym_expect_lost_q;
  logic [           1:0] sym_ahead_q;
  logic                  sym_lane_q;

  wire sym_take = (sym_state_q == SYM_QUEUED) && take && (rd_id_q == sym_id_q);
  wire sym_ok = (take_cells >= PLX_CNT_W'(sym_min_cells_q)) &&
      ((PLX_SEQ_W + 1)'(take_span) + 1'b1 >= (PLX_SEQ_W + 1)'(sym_min_sweeps_q));
  wire sym_record = (sym_state_q == SYM_RECORD) && record_start && (sym_ahead_q == 2'd0);

  always_comb begin
    asc_st_rdata = st_fixed;
    if (sym_state_q == SYM_QUEUED && rd_id_q == sym_id_q) begin
      asc_st_rdata[PLX_ST_N_LSB+:PLX_CNT_W] = sym_cells_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_state_q       <= SYM_WAIT;
      sym_id_q          <= '0;
      sym_cells_q       <= '0;
      sym_lost_q        <= '0;
      sym_min_cells_q   <= '0;
      sym_min_sweeps_q  <= '0;
      sym_slot_q        <= '0;
      sym_ok_q          <= 1'b0;
      sym_expect_lost_q <= '0;
      sym_ahead_q       <= '0;
      sym_lane_q        <= 1'b0;
    end else begin
      case (sym_state_q)
        SYM_WAIT: begin
          if (asc_cq_push && sym_arm) begin
            sym_state_q      <= SYM_QUEUED;
            sym_id_q         <= close_id;
            sym_cells_q      <= close_cells;
            sym_lost_q       <= drops_q;
            sym_min_cells_q  <= close_min_cells;
            sym_min_sweeps_q <= close_min_sweeps;
            sym_slot_q       <= u_fin.cq_wr_ptr;
          end
        end
        SYM_QUEUED: begin
          if (sym_take) begin
            sym_state_q <= SYM_VERDICT;
            sym_ok_q    <= sym_ok;
            sym_lane_q  <= u_fin.lane_next;
          end
        end
        SYM_VERDICT: begin
          sym_state_q       <= sym_ok_q ? SYM_RECORD : SYM_DONE;
          sym_expect_lost_q <= carry_total;
          sym_ahead_q       <= waiting_q - 2'(record_start);
        end
        SYM_RECORD: begin
          if (sym_record) sym_state_q <= SYM_DONE;
          else if (record_start) sym_ahead_q <= sym_ahead_q - 1'b1;
        end
        default: sym_state_q <= SYM_DONE;
      endcase
    end
  end

  // Queue and lane views
  localparam CQ_W = PLX_ID_W + PLX_LOST_W + 8 + 5 + PLX_PFLAGS_W;

  wire [CQ_PTR_W:0] cq_used = u_fin.cq_wr_ptr - u_fin.cq_rd_ptr;
  wire [CQ_W-1:0] cq_rdata_q = u_fin.u_close_queue.g_model.u_model.ram_rdata_q;
  wire [CQ_W-1:0] cq_head_entry =
      u_fin.u_close_queue.g_model.u_model.ram_mem[u_fin.cq_rd_ptr[CQ_PTR_W-1:0]];
  wire [CQ_W-1:0] cq_sym_entry = u_fin.u_close_queue.g_model.u_model.ram_mem[sym_slot_q[CQ_PTR_W-1:0]];
  wire sym_in_window = (CQ_PTR_W + 1)'(sym_slot_q - u_fin.cq_rd_ptr) < cq_used;
  wire sym_entry_ok = cq_sym_entry[0+:PLX_ID_W] == sym_id_q &&
      cq_sym_entry[PLX_ID_W+:PLX_LOST_W] == sym_lost_q &&
      cq_sym_entry[PLX_ID_W+PLX_LOST_W+:8] == sym_min_cells_q &&
      cq_sym_entry[PLX_ID_W+PLX_LOST_W+8+:5] == sym_min_sweeps_q - 1'b1;
  wire in_progress = out_beat_q != 3'd0;
  wire [1:0] busy_count = 2'(u_fin.lane_busy[0]) + 2'(u_fin.lane_busy[1]);
  logic [PLOT_MAX-1:0] queue_ids_ok;
  logic [PLOT_MAX-1:0] slot_queued;
  logic [PLX_ID_W-1:0] slot_id[PLOT_MAX];
  logic [PLOT_MAX-1:0] slot_distinct;

  // Every queued entry holds a held id of its own, with its lost count, and
  // the close being followed is the only one with its id.
  for (genvar slot = 0; slot < PLOT_MAX; slot++) begin : g_slot
    wire [CQ_W-1:0] entry = u_fin.u_close_queue.g_model.u_model.ram_mem[slot];
    wire [CQ_PTR_W-1:0] offset = CQ_PTR_W'(slot) - u_fin.cq_rd_ptr[CQ_PTR_W-1:0];
    wire other = (sym_state_q == SYM_QUEUED) && (CQ_PTR_W'(slot) != sym_slot_q[CQ_PTR_W-1:0]);

    assign slot_id[slot] = entry[0+:PLX_ID_W];
    assign slot_queued[slot] = (CQ_PTR_W + 1)'(offset) < cq_used;
    assign queue_ids_ok[slot] = !slot_queued[slot] || (held_q[slot_id[slot]] &&
        slot_distinct[slot] && id_lost_q[slot_id[slot]] == entry[PLX_ID_W+:PLX_LOST_W] &&
        !(fin_id_free && fin_id == slot_id[slot]) && !(other && slot_id[slot] == sym_id_q));
  end

  always_comb begin
    for (int slot = 0; slot < PLOT_MAX; slot++) begin
      slot_distinct[slot] = 1'b1;
      for (int later = 0; later < PLOT_MAX; later++) begin
        if (later > slot && slot_queued[later] && slot_id[later] == slot_id[slot])
          slot_distinct[slot] = 1'b0;
      end
    end
  end

  always_comb begin
    if (live) begin
      if (sym_state_q == SYM_VERDICT) begin
        a_fin_verdict : assert (verdict_due_q && fin_rejected == !sym_ok_q);
      end
      a_fin_rejected : assert (!fin_rejected || verdict_due_q);
      if (sym_record) begin
        a_fin_cells : assert (rec_cells == sym_cells_q);
        a_fin_drops : assert (rec_lost == sym_expect_lost_q);
      end
      a_fin_waiting : assert (!record_start || waiting_q != 2'd0);

      // The close is still held: in the queue window, under its own id
      if (sym_state_q == SYM_QUEUED) begin
        a_fin_sym_queued : assert (held_q[sym_id_q] && !(fin_id_free && fin_id == sym_id_q) &&
                                   sym_in_window && sym_entry_ok &&
                                   id_lost_q[sym_id_q] == sym_lost_q &&
                                   sym_min_sweeps_q != '0 &&
                                   sym_min_sweeps_q <= PLX_MIN_SWEEPS_MAX);
      end
      if (sym_state_q == SYM_VERDICT || sym_state_q == SYM_RECORD) begin
        a_fin_sym_lane : assert (u_fin.lane_beat0[sym_lane_q][PLX_P0_CELLS_LSB+:PLX_CNT_W] ==
                                 sym_cells_q);
      end
      if (sym_state_q == SYM_RECORD) begin
        a_fin_sym_record : assert (u_fin.lane_busy[sym_lane_q] &&
                                   u_fin.lane_beat0[sym_lane_q][PLX_P0_LOST_LSB+:PLX_LOST_W] ==
                                   sym_expect_lost_q &&
                                   (u_fin.lane_out != sym_lane_q || !in_progress) &&
                                   (u_fin.lane_out == sym_lane_q || u_fin.lane_busy[!sym_lane_q]) &&
                                   sym_ahead_q == 2'((u_fin.lane_out != sym_lane_q) && !in_progress));
      end
      a_fin_sym_state : assert (sym_state_q <= SYM_DONE);
    end
  end

  // ---------------------------------------------------------------------------
  // Helper invariants of the queue, head, lanes and output
  // ---------------------------------------------------------------------------
  always_comb begin
    if (live) begin
        a_fin_queue_used : assert ((CQ_PTR_W + 2)'(cq_used) + (CQ_PTR_W + 2)'(fin_id_free) <=
                                   (CQ_PTR_W + 2)'(PLOT_MAX));
        a_fin_head_used : assert (u_fin.head_state == 2'd0 || cq_used != '0);
        a_fin_head_read : assert (u_fin.head_state != 2'd1 || cq_rdata_q == cq_head_entry);
        a_fin_head_fields : assert (!(u_fin.head_state == 2'd2 || u_fin.head_state == 2'd3) ||
                                    (u_fin.head_id == cq_head_entry[0+:PLX_ID_W] &&
                                     u_fin.head_lost == cq_head_entry[PLX_ID_W+:PLX_LOST_W] &&
                                     u_fin.head_min_cells ==
                                     cq_head_entry[PLX_ID_W+PLX_LOST_W+:8] &&
                                     u_fin.head_span_min ==
                                     cq_head_entry[PLX_ID_W+PLX_LOST_W+8+:5]));
        a_fin_head_wait : assert ((u_fin.head_state == 2'd3) == rd_pending_q &&
                                  (!rd_pending_q || rd_id_q == u_fin.head_id));
        a_fin_queue_ids : assert (&queue_ids_ok);
        a_fin_id_return : assert (!fin_id_free || held_q[fin_id]);
        a_fin_carry : assert (verdict_due_q ? (u_fin.lost_carry == (fin_rejected ? carry_total : '0))
                                            : (u_fin.lost_carry == carry_q));
        a_fin_verdict_lost : assert (!verdict_due_q || verdict_lost_q == u_fin.head_lost);
        a_fin_lanes : assert (busy_count == 2'd0 ? (u_fin.lane_next == u_fin.lane_out) :
                              busy_count == 2'd1 ? (u_fin.lane_busy[u_fin.lane_out] &&
                                                    u_fin.lane_next != u_fin.lane_out) :
                                                   (u_fin.lane_next == u_fin.lane_out));
        a_fin_lane_waiting : assert (3'(waiting_q) + 3'(qualified) + 3'(in_progress) == 3'(busy_count));
        a_fin_out_beat : assert (m_axis_tvalid ? (u_fin.out_beat == out_beat_q &&
                                                  m_axis_tlast == (out_beat_q == 3'd4) &&
                                                  u_fin.lane_busy[u_fin.lane_out])
                                               : (out_beat_q == 3'd0));
        a_fin_out_first : assert (!(m_axis_tvalid && out_beat_q == 3'd0) ||
                                  m_axis_tdata[35:0] == u_fin.lane_beat0[u_fin.lane_out][35:0]);
        a_fin_out_range : assert (out_beat_q < 3'd5);
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  always_comb begin
    if (live) begin
      c_fin_drop : cover (close_drop);
      c_fin_drop_pushed : cover (sym_state_q == SYM_QUEUED && sym_lost_q != '0);
      c_fin_reject : cover (sym_state_q == SYM_VERDICT && fin_rejected);
      c_fin_record : cover (sym_record);
    end
  end

endmodule
