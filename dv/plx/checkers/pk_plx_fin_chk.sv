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
    input logic                      fin_rejected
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
