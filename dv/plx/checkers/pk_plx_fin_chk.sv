// =============================================================================
// pk_plx_fin_chk.sv : close queue, store port and record stream assertions
// =============================================================================

module pk_plx_fin_chk #(
    parameter PLOT_MAX = 256
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      asc_cq_push,
    input logic                      fin_cq_full,
    input logic                      cq_write,
    input logic [$clog2(PLOT_MAX):0] cq_wr_ptr,
    input logic [$clog2(PLOT_MAX):0] cq_rd_ptr,
    input logic [               1:0] head_state,
    input logic                      head_take,
    input logic                      fin_st_rd,
    input logic [$clog2(PLOT_MAX):0] fin_st_id,
    input logic                      asc_st_gnt,
    input logic                      asc_st_rvalid,
    input logic                      fin_id_free,
    input logic [$clog2(PLOT_MAX):0] fin_id,
    input logic                      asc_id_ready,
    input logic [               1:0] lane_busy,
    input logic                      lane_next,
    input logic                      lane_out,
    input logic                      m_axis_tvalid,
    input logic                      m_axis_tready,
    input logic [              63:0] m_axis_tdata,
    input logic                      m_axis_tlast,
    input logic                      fin_reported,
    input logic                      fin_rejected,
    input logic [              15:0] asc_cq_lost,
    input logic [               7:0] asc_cq_min_cells,
    input logic [               4:0] asc_cq_min_sweeps,
    input logic [             376:0] asc_st_rdata
);

  `include "pk_plx_defs.vh"

  localparam logic [1:0] HEAD_WAIT = 2'd3;

  default clocking fin_cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Close queue
  // ---------------------------------------------------------------------------
  wire [$clog2(PLOT_MAX):0] chk_occupancy = cq_wr_ptr - cq_rd_ptr;

  a_cq_no_write_full :
  assert property (cq_write |-> !fin_cq_full)
  else $error("close queue written while full");

  a_cq_occupancy :
  assert property ((chk_occupancy + fin_id_free) <= PLOT_MAX)
  else $error("close queue holds %0d entries", chk_occupancy);

  a_cq_full_flag :
  assert property (fin_cq_full == ((chk_occupancy + fin_id_free) == PLOT_MAX))
  else $error("full flag disagrees with the occupancy");

  a_cq_take_nonempty :
  assert property (head_take |-> chk_occupancy != 0)
  else $error("entry freed from an empty close queue");

  // ---------------------------------------------------------------------------
  // Store read port
  // ---------------------------------------------------------------------------
  a_st_hold :
  assert property (fin_st_rd && !asc_st_gnt |=> fin_st_rd && $stable(fin_st_id))
  else $error("store read dropped or changed before its grant");

  a_st_gnt_req :
  assert property (asc_st_gnt |-> fin_st_rd)
  else $error("store grant without a request");

  a_st_rvalid :
  assert property (asc_st_gnt |=> asc_st_rvalid)
  else $error("store data not one cycle after the grant");

  a_st_rvalid_gnt :
  assert property (asc_st_rvalid |-> $past(asc_st_gnt))
  else $error("store data without a grant");

  a_st_slot :
  assert property (asc_st_gnt |=> !asc_st_gnt [* PLX_SLOT - 1])
  else $error("plots taken closer than PLX_SLOT cycles");

  a_take_wait :
  assert property (asc_st_rvalid |-> head_state == HEAD_WAIT)
  else $error("store data outside a granted read");

  // ---------------------------------------------------------------------------
  // Id return
  // ---------------------------------------------------------------------------
  a_id_hold :
  assert property (fin_id_free && !asc_id_ready |=> fin_id_free && $stable(fin_id))
  else $error("id return dropped or changed before it was accepted");

  a_id_after_take :
  assert property ($rose(fin_id_free) |-> $past(head_take))
  else $error("id returned without its store entry");

  // ---------------------------------------------------------------------------
  // Plots held past the queue
  // ---------------------------------------------------------------------------
  a_held :
  assert property ($countones(lane_busy) <= PLX_FIN_HELD)
  else $error("more than PLX_FIN_HELD plots held");

  a_take_lane_free :
  assert property (head_take |-> !lane_busy[lane_next])
  else $error("plot taken with its lane busy");

  a_rejected_take :
  assert property (fin_rejected |-> $past(head_take))
  else $error("plot rejected outside a take");

  // ---------------------------------------------------------------------------
  // Record stream
  // ---------------------------------------------------------------------------
  logic [2:0] chk_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_beat <= 3'd0;
    end else if (m_axis_tvalid && m_axis_tready) begin
      chk_beat <= m_axis_tlast ? 3'd0 : chk_beat + 3'd1;
    end
  end

  a_axis_hold :
  assert property (m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid)
  else $error("tvalid dropped before tready");

  a_axis_stable :
  assert property (m_axis_tvalid && !m_axis_tready |=> $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ))
  else $error("plot beat changed while stalled");

  a_axis_tlast :
  assert property (m_axis_tvalid |-> (m_axis_tlast == (chk_beat == PLX_OUT_BEATS - 1)))
  else $error("tlast not on the fifth beat of a record");

  a_axis_gapless :
  assert property (m_axis_tvalid && m_axis_tready && !m_axis_tlast |=> m_axis_tvalid)
  else $error("record split by a cycle without tvalid");

  a_axis_type :
  assert property (m_axis_tvalid && (chk_beat == 3'd0) |-> m_axis_tdata[63:60] == PLX_TYPE_PLOT)
  else $error("record starts with type %0h", m_axis_tdata[63:60]);

  a_axis_lane :
  assert property (m_axis_tvalid |-> lane_busy[lane_out])
  else $error("record sent from an idle lane");

  a_reported :
  assert property (fin_reported == (m_axis_tvalid && m_axis_tready && m_axis_tlast))
  else $error("reported pulse without the last beat");

  a_axis_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !m_axis_tvalid)
  else $error("tvalid high in reset");

  // ---------------------------------------------------------------------------
  // Closes, verdicts and records
  // ---------------------------------------------------------------------------
  // Every plot taken from the queue is rejected as the qualification says or
  // leaves as one record with its cell count, in take order, carrying the
  // drops before it. The cell count of a close is its store entry's N.
  localparam int QUEUE = PLOT_MAX;
  localparam logic [15:0] LOST_MAX = 16'hFFFF;

  logic [15:0] chk_q_lost      [QUEUE];
  logic [ 7:0] chk_q_min_cells [QUEUE];
  logic [ 4:0] chk_q_min_sweeps[QUEUE];

  always_ff @(posedge clk) begin
    if (cq_write) begin
      chk_q_lost[cq_wr_ptr[$clog2(PLOT_MAX)-1:0]]       <= asc_cq_lost;
      chk_q_min_cells[cq_wr_ptr[$clog2(PLOT_MAX)-1:0]]  <= asc_cq_min_cells;
      chk_q_min_sweeps[cq_wr_ptr[$clog2(PLOT_MAX)-1:0]] <= asc_cq_min_sweeps;
    end
  end

  wire [$clog2(PLOT_MAX)-1:0] chk_head = cq_rd_ptr[$clog2(PLOT_MAX)-1:0];
  wire [19:0] chk_take_cells = asc_st_rdata[PLX_ST_N_LSB+:PLX_CNT_W];
  wire [15:0] chk_take_span = asc_st_rdata[PLX_ST_LAST_LSB+:PLX_SEQ_W] -
      asc_st_rdata[PLX_ST_FIRST_LSB+:PLX_SEQ_W];
  wire chk_take_ok = (chk_take_cells >= 20'(chk_q_min_cells[chk_head])) &&
      (17'(chk_take_span) + 17'd1 >= 17'(chk_q_min_sweeps[chk_head]));

  logic        chk_verdict_due;
  logic        chk_verdict_ok;
  logic [19:0] chk_verdict_cells;
  logic [15:0] chk_verdict_lost;
  logic [15:0] chk_carry;
  logic [19:0] chk_exp_cells[2];
  logic [15:0] chk_exp_lost [2];
  logic [ 1:0] chk_exp_used;

  wire [16:0] chk_carry_sum = 17'(chk_carry) + 17'(chk_verdict_lost);
  wire [15:0] chk_carry_total = chk_carry_sum[16] ? LOST_MAX : chk_carry_sum[15:0];
  wire chk_record_start = m_axis_tvalid && m_axis_tready && (chk_beat == 3'd0);
  wire chk_exp_push = chk_verdict_due && chk_verdict_ok;
  wire [19:0] chk_rec_cells = m_axis_tdata[PLX_P0_CELLS_LSB+:PLX_CNT_W];
  wire [15:0] chk_rec_lost = m_axis_tdata[PLX_P0_LOST_LSB+:PLX_LOST_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_verdict_due   <= 1'b0;
      chk_verdict_ok    <= 1'b0;
      chk_verdict_cells <= '0;
      chk_verdict_lost  <= '0;
      chk_carry         <= '0;
      chk_exp_used      <= '0;
    end else begin
      chk_verdict_due   <= head_take;
      chk_verdict_ok    <= chk_take_ok;
      chk_verdict_cells <= chk_take_cells;
      chk_verdict_lost  <= chk_q_lost[chk_head];
      if (chk_verdict_due) chk_carry <= chk_verdict_ok ? 16'd0 : chk_carry_total;
      if (chk_record_start) begin
        chk_exp_cells[0] <= chk_exp_cells[1];
        chk_exp_lost[0]  <= chk_exp_lost[1];
      end
      if (chk_exp_push) begin
        chk_exp_cells[1'(chk_exp_used-2'(chk_record_start))] <= chk_verdict_cells;
        chk_exp_lost[1'(chk_exp_used-2'(chk_record_start))]  <= chk_carry_total;
      end
      chk_exp_used <= chk_exp_used + 2'(chk_exp_push) - 2'(chk_record_start);
    end
  end

  // Cell and drop counts
  logic [23:0] chk_cells_taken;
  logic [23:0] chk_cells_reported;
  logic [23:0] chk_cells_rejected;
  logic [23:0] chk_lost_pushed;
  logic [23:0] chk_lost_reported;
  logic [23:0] chk_lost_queued;
  logic        chk_lost_sat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_cells_taken    <= '0;
      chk_cells_reported <= '0;
      chk_cells_rejected <= '0;
      chk_lost_pushed    <= '0;
      chk_lost_reported  <= '0;
      chk_lost_sat       <= 1'b0;
    end else begin
      if (chk_verdict_due && chk_carry_sum[16]) chk_lost_sat <= 1'b1;
      if (head_take) chk_cells_taken <= chk_cells_taken + 24'(chk_take_cells);
      if (chk_record_start) chk_cells_reported <= chk_cells_reported + 24'(chk_rec_cells);
      if (fin_rejected) chk_cells_rejected <= chk_cells_rejected + 24'(chk_verdict_cells);
      if (cq_write) chk_lost_pushed <= chk_lost_pushed + 24'(asc_cq_lost);
      if (chk_record_start) chk_lost_reported <= chk_lost_reported + 24'(chk_rec_lost);
    end
  end

  always_comb begin
    chk_lost_queued = '0;
    for (int slot = 0; slot < QUEUE; slot++) begin
      if (($clog2(PLOT_MAX) + 1)'(slot) < chk_occupancy) begin
        chk_lost_queued += 24'(chk_q_lost[$clog2(PLOT_MAX)'(cq_rd_ptr + slot)]);
      end
    end
  end

  wire [23:0] chk_cells_waiting = ((chk_exp_used > 2'd0) ? 24'(chk_exp_cells[0]) : 24'd0) +
      ((chk_exp_used > 2'd1) ? 24'(chk_exp_cells[1]) : 24'd0);
  wire [23:0] chk_lost_waiting = ((chk_exp_used > 2'd0) ? 24'(chk_exp_lost[0]) : 24'd0) +
      ((chk_exp_used > 2'd1) ? 24'(chk_exp_lost[1]) : 24'd0);

  a_fin_cell_sum :
  assert property (chk_cells_taken == chk_cells_reported + chk_cells_rejected +
                   (chk_verdict_due ? 24'(chk_verdict_cells) : 24'd0) + chk_cells_waiting)
  else $error("%0d cells taken, %0d reported, %0d rejected", chk_cells_taken,
              chk_cells_reported, chk_cells_rejected);

  a_fin_verdict :
  assert property (chk_verdict_due |-> fin_rejected == !chk_verdict_ok)
  else $error("plot of %0d cells judged against its qualification", chk_verdict_cells);

  a_fin_rejected :
  assert property (fin_rejected |-> chk_verdict_due)
  else $error("rejection without a taken plot");

  a_fin_cells :
  assert property (chk_record_start |-> chk_exp_used != 2'd0 && chk_rec_cells == chk_exp_cells[0])
  else $error("record with %0d cells, expected %0d", chk_rec_cells, chk_exp_cells[0]);

  a_fin_drops :
  assert property (chk_record_start |-> chk_exp_used != 2'd0 && chk_rec_lost == chk_exp_lost[0])
  else $error("record with %0d lost, expected %0d", chk_rec_lost, chk_exp_lost[0]);

  a_fin_waiting :
  assert property (chk_exp_used <= 2'd2 && (!chk_record_start || chk_exp_used != 2'd0))
  else $error("more than two plots wait for their records");

  // Once a lost count has saturated, the counts no longer add up
  a_fin_drop_sum :
  assert property (!chk_lost_sat |-> chk_lost_pushed == chk_lost_reported +
                   24'(chk_carry) + chk_lost_queued +
                   (chk_verdict_due ? 24'(chk_verdict_lost) : 24'd0) + chk_lost_waiting)
  else $error("%0d drops pushed, %0d reported", chk_lost_pushed, chk_lost_reported);

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_cq_full :
  cover property (fin_cq_full && asc_cq_push);
  c_both_lanes :
  cover property (lane_busy == 2'b11);
  c_back_to_back :
  cover property (m_axis_tvalid && m_axis_tready && m_axis_tlast ##1 m_axis_tvalid);
  c_rejected :
  cover property (fin_rejected);

endmodule

bind pk_plx_fin pk_plx_fin_chk #(.PLOT_MAX(PLOT_MAX)) u_pk_plx_fin_chk (.*);
