// =============================================================================
// pk_plx_fin_cells_formal.sv : report unit close and cell harness
// =============================================================================

module pk_plx_fin_cells_formal #(
    parameter PLOT_MAX = 4,
    parameter PART     = 0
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
    input logic         asc_st_gnt,
    input logic [376:0] st_rdata_free,
    input logic         asc_id_ready,
    input logic         m_axis_tready
);

  `include "pk_plx_defs.vh"

  localparam IDS = 2 * PLOT_MAX;
  // Counts wrap at 256, above the cells and drops the unit can hold at the
  // cell counts below
  localparam SUM_W = 8;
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
  logic [ PLX_CNT_W-1:0] id_cells_q   [IDS];
  logic [PLX_LOST_W-1:0] id_lost_q    [IDS];
  logic [           7:0] id_min_cells_q [IDS];
  logic [           4:0] id_min_sweeps_q[IDS];
  logic [PLX_LOST_W-1:0] drops_q;
  logic                  rd_pending_q;
  logic [  PLX_ID_W-1:0] rd_id_q;

  wire id_return = fin_id_free && asc_id_ready;

  // The sums only feed the centroid dividers, so they are held at SW = 1 to
  // keep the divisions out of the solver.
  always_comb begin
    if (close_req) assume (!held_q[close_id]);
    if (close_req) assume (close_cells != '0 && close_cells <= 20'd7);
    if (asc_st_gnt) assume (fin_st_rd);
    assume (st_rdata_free[PLX_ST_SW_LSB+:PLX_SW_W] == PLX_SW_W'(1));
    assume (st_rdata_free[PLX_ST_SWR_LSB+:PLX_SWR_W] == '0);
    assume (st_rdata_free[PLX_ST_SWA_LSB+:PLX_SWA_W] == '0);
  end

  assign asc_cq_lost = drops_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int id = 0; id < IDS; id++) held_q[id] <= 1'b0;
      drops_q      <= '0;
      rd_pending_q <= 1'b0;
      rd_id_q      <= '0;
    end else begin
      if (id_return) held_q[fin_id] <= 1'b0;
      if (asc_cq_push) begin
        held_q[close_id]          <= 1'b1;
        id_cells_q[close_id]      <= close_cells;
        id_lost_q[close_id]       <= drops_q;
        id_min_cells_q[close_id]  <= close_min_cells;
        id_min_sweeps_q[close_id] <= close_min_sweeps;
      end
      if (asc_cq_push) drops_q <= '0;
      else if (close_drop && drops_q != LOST_MAX) drops_q <= drops_q + 1'b1;
      rd_pending_q <= asc_st_gnt;
      if (asc_st_gnt) rd_id_q <= fin_st_id;
    end
  end

  // The store entry is free apart from the cell count of the plot read
  assign asc_st_rvalid = rd_pending_q;

  always_comb begin
    asc_st_rdata = st_rdata_free;
    asc_st_rdata[PLX_ST_N_LSB+:PLX_CNT_W] = id_cells_q[rd_id_q];
  end

  // ---------------------------------------------------------------------------
  // Expected verdicts and records
  // ---------------------------------------------------------------------------
  wire [PLX_CNT_W-1:0] take_cells = id_cells_q[rd_id_q];
  wire [PLX_LOST_W-1:0] take_lost = id_lost_q[rd_id_q];
  wire [PLX_SEQ_W-1:0] take_span = asc_st_rdata[PLX_ST_LAST_LSB+:PLX_SEQ_W] -
      asc_st_rdata[PLX_ST_FIRST_LSB+:PLX_SEQ_W];
  wire take_ok = (take_cells >= PLX_CNT_W'(id_min_cells_q[rd_id_q])) &&
      ((PLX_SEQ_W + 1)'(take_span) + 1'b1 >= (PLX_SEQ_W + 1)'(id_min_sweeps_q[rd_id_q]));

  logic                  verdict_due_q;
  logic                  verdict_ok_q;
  logic [ PLX_CNT_W-1:0] verdict_cells_q;
  logic [PLX_LOST_W-1:0] verdict_lost_q;
  logic [PLX_LOST_W-1:0] carry_q;
  logic [PLX_LOST_W:0]   carry_sum;
  logic [PLX_LOST_W-1:0] carry_total;

  assign carry_sum   = (PLX_LOST_W + 1)'(carry_q) + (PLX_LOST_W + 1)'(verdict_lost_q);
  assign carry_total = carry_sum[PLX_LOST_W] ? LOST_MAX : carry_sum[PLX_LOST_W-1:0];

  // Records in close order, at most two waiting
  logic [ PLX_CNT_W-1:0] exp_cells_q[2];
  logic [PLX_LOST_W-1:0] exp_lost_q [2];
  logic [           1:0] exp_used_q;
  logic [           2:0] out_beat_q;

  wire record_start = m_axis_tvalid && m_axis_tready && (out_beat_q == 3'd0);
  wire exp_push = verdict_due_q && verdict_ok_q;
  wire [PLX_CNT_W-1:0] rec_cells = m_axis_tdata[PLX_P0_CELLS_LSB+:PLX_CNT_W];
  wire [PLX_LOST_W-1:0] rec_lost = m_axis_tdata[PLX_P0_LOST_LSB+:PLX_LOST_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_due_q   <= 1'b0;
      verdict_ok_q    <= 1'b0;
      verdict_cells_q <= '0;
      verdict_lost_q  <= '0;
      carry_q         <= '0;
      exp_used_q      <= '0;
      out_beat_q      <= '0;
    end else begin
      verdict_due_q   <= asc_st_rvalid;
      verdict_ok_q    <= take_ok;
      verdict_cells_q <= take_cells;
      verdict_lost_q  <= take_lost;
      if (verdict_due_q) carry_q <= verdict_ok_q ? '0 : carry_total;

      if (record_start) begin
        exp_cells_q[0] <= exp_cells_q[1];
        exp_lost_q[0]  <= exp_lost_q[1];
      end
      if (exp_push) begin
        exp_cells_q[exp_used_q-record_start] <= verdict_cells_q;
        exp_lost_q[exp_used_q-record_start]  <= carry_total;
      end
      exp_used_q <= exp_used_q + exp_push - record_start;

      if (m_axis_tvalid && m_axis_tready) out_beat_q <= m_axis_tlast ? 3'd0 : out_beat_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Counts
  // ---------------------------------------------------------------------------
  logic [SUM_W-1:0] cells_pushed_q;
  logic [SUM_W-1:0] cells_reported_q;
  logic [SUM_W-1:0] cells_rejected_q;
  logic [SUM_W-1:0] drops_total_q;
  logic [SUM_W-1:0] lost_reported_q;
  logic [SUM_W-1:0] cells_queued;
  logic [SUM_W-1:0] lost_queued;
  logic [SUM_W-1:0] cells_waiting;
  logic [SUM_W-1:0] lost_waiting;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cells_pushed_q   <= '0;
      cells_reported_q <= '0;
      cells_rejected_q <= '0;
      drops_total_q    <= '0;
      lost_reported_q  <= '0;
    end else begin
      if (asc_cq_push) cells_pushed_q <= cells_pushed_q + SUM_W'(close_cells);
      if (record_start) cells_reported_q <= cells_reported_q + SUM_W'(rec_cells);
      if (fin_rejected) cells_rejected_q <= cells_rejected_q + SUM_W'(verdict_cells_q);
      if (close_drop) drops_total_q <= drops_total_q + 1'b1;
      if (record_start) lost_reported_q <= lost_reported_q + SUM_W'(rec_lost);
    end
  end

  // Plots still with the report unit: queued or read and not yet judged,
  // judged and waiting for their record
  always_comb begin
    cells_queued = '0;
    lost_queued  = '0;
    for (int id = 0; id < IDS; id++) begin
      if (held_q[id] && !(fin_id_free && fin_id == PLX_ID_W'(id))) begin
        cells_queued += SUM_W'(id_cells_q[id]);
        lost_queued += SUM_W'(id_lost_q[id]);
      end
    end
    cells_waiting = '0;
    lost_waiting  = '0;
    for (int slot = 0; slot < 2; slot++) begin
      if (2'(slot) < exp_used_q) begin
        cells_waiting += SUM_W'(exp_cells_q[slot]);
        lost_waiting += SUM_W'(exp_lost_q[slot]);
      end
    end
  end

  wire [SUM_W-1:0] cells_verdict = verdict_due_q ? SUM_W'(verdict_cells_q) : '0;
  wire [SUM_W-1:0] lost_verdict = verdict_due_q ? SUM_W'(verdict_lost_q) : '0;

  // Once a lost count has saturated, the counts no longer add up
  logic lost_sat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) lost_sat_q <= 1'b0;
    else if ((close_drop && drops_q == LOST_MAX) || (verdict_due_q && carry_sum[PLX_LOST_W]))
      lost_sat_q <= 1'b1;
  end

  always_comb begin
    if (live) begin
      a_fin_cells : assert (cells_pushed_q == cells_reported_q + cells_rejected_q + cells_queued +
                            cells_verdict + cells_waiting);
      a_fin_verdict : assert (!verdict_due_q || (fin_rejected == !verdict_ok_q));
      a_fin_rejected : assert (!fin_rejected || verdict_due_q);
      a_fin_record : assert (!record_start || (exp_used_q != 2'd0 && rec_cells == exp_cells_q[0] &&
                             rec_lost == exp_lost_q[0]));
      a_fin_waiting : assert (exp_used_q <= 2'd2);
      if (!lost_sat_q) begin
        a_fin_drops : assert (drops_total_q == lost_reported_q + SUM_W'(carry_q) + lost_queued +
                              lost_verdict + lost_waiting + SUM_W'(drops_q));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  always_comb begin
    if (live) begin
      c_fin_drop : cover (close_drop);
      c_fin_record : cover (fin_reported);
      c_fin_reject : cover (fin_rejected);
      c_fin_lost : cover (record_start && rec_lost != '0);
      c_fin_carried : cover (record_start && rec_lost != '0 && cells_rejected_q != '0);
    end
  end

endmodule
