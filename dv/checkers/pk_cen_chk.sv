// =============================================================================
// pk_cen_chk.sv : censoring timing and depth range assertions
// =============================================================================

module pk_cen_chk #(
    parameter WIN_MAX = 48
) (
    clk,
    rst_n,
    csr_p,
    rank_walk_first,
    rank_n,
    rank_lead_use,
    rank_lag_use,
    cen_valid,
    cen_depth,
    cen_xd,
    cen_s1d,
    cen_s2d
);

  `include "pk_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [PK_N_W-1:0] csr_p;
  input wire rank_walk_first;
  input wire [PK_N_W-1:0] rank_n;
  input wire rank_lead_use;
  input wire rank_lag_use;
  input wire cen_valid;
  input wire [PK_DEPTH_W-1:0] cen_depth;
  input wire [PK_LVL_W-1:0] cen_xd;
  input wire [PK_SUM1_W-1:0] cen_s1d;
  input wire [PK_SUM2_W-1:0] cen_s2d;

  // -------------------------------------------------------------------------
  // Censoring start of the walk in progress
  // -------------------------------------------------------------------------
  wire            chk_edge;
  wire [PK_N_W:0] chk_start;

  assign chk_edge  = !(rank_lead_use && rank_lag_use);
  assign chk_start = chk_edge ? ({1'b0, csr_p} + 1'b1) >> 1 : {1'b0, csr_p};

  // -------------------------------------------------------------------------
  // Timing
  // -------------------------------------------------------------------------
  a_cen_latency :
  assert property (@(posedge clk) disable iff (!rst_n) rank_walk_first |-> ##PK_CEN_LAT cen_valid)
  else $error("cen_valid missing %0d cycles after rank_walk_first", PK_CEN_LAT);

  a_cen_no_stray :
  assert property (@(posedge clk) disable iff (!rst_n) cen_valid |-> $past(
      rank_walk_first, PK_CEN_LAT
  ))
  else $error("cen_valid without rank_walk_first %0d cycles before", PK_CEN_LAT);

  a_cen_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cen_valid |=> !cen_valid)
  else $error("cen_valid longer than one cycle");

  // -------------------------------------------------------------------------
  // Depth range and held outputs
  // -------------------------------------------------------------------------
  a_cen_depth_range :
  assert property (@(posedge clk) disable iff (!rst_n) cen_valid |-> ({1'b0, cen_depth} >= $past(
      chk_start, PK_CEN_LAT
  )) && (cen_depth <= $past(
      rank_n, PK_CEN_LAT
  )))
  else $error("cen_depth %0d outside [p_e, n]", cen_depth);

  a_cen_held :
  assert property (@(posedge clk) disable iff (!rst_n) !cen_valid |-> $stable(
      {cen_depth, cen_xd, cen_s1d, cen_s2d}
  ))
  else $error("censoring result changed between pulses");

  a_cen_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      cen_valid
  ) && (!cen_valid || !$isunknown(
      {cen_depth, cen_xd, cen_s1d, cen_s2d}
  )))
  else $error("censoring result unknown");

  // -------------------------------------------------------------------------
  // Cover points
  // -------------------------------------------------------------------------
  c_cen_depth_n :
  cover property (@(posedge clk) disable iff (!rst_n) cen_valid && (cen_depth == $past(
      rank_n, PK_CEN_LAT
  )));

  c_cen_depth_start :
  cover property (@(posedge clk) disable iff (!rst_n) cen_valid && ({1'b0, cen_depth} == $past(
      chk_start, PK_CEN_LAT
  )));

  c_cen_depth_inner :
  cover property (@(posedge clk) disable iff (!rst_n) cen_valid && ({1'b0, cen_depth} > $past(
      chk_start, PK_CEN_LAT
  )) && (cen_depth < $past(
      rank_n, PK_CEN_LAT
  )));

  c_cen_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) cen_valid ##PK_SLOT cen_valid);

endmodule

bind pk_cen pk_cen_chk #(.WIN_MAX(WIN_MAX)) u_pk_cen_chk (.*);
