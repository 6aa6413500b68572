// =============================================================================
// pk_thr_chk.sv : pk_thr schedule and decision assertions
// =============================================================================

module pk_thr_chk #(
    parameter WIN_MAX = 48,
    parameter LVL_W   = 16,
    parameter DEPTH_W = 6,
    parameter AT_CENS = 0,
    parameter AT_MAP  = 1
) (
    input logic               clk,
    input logic               rst_n,
    input logic               rank_walk_first,
    input logic               cen_valid,
    input logic               exc_valid,
    input logic               thr_dec_valid,
    input logic               thr_dec_hit,
    input logic [  LVL_W-1:0] thr_dec_level,
    input logic [  LVL_W-1:0] thr_dec_threshold,
    input logic [DEPTH_W-1:0] thr_dec_depth,
    input logic               thr_dec_last,
    input logic [        1:0] csr_cmap_mode,
    input logic               map_capture,
    input logic               thr_dec_map
);

  // Each module reads only a few of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "pk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Schedule
  // ---------------------------------------------------------------------------
  // The decision cycle must leave room for the longest mode
  initial begin
    a_lat_fits :
    assert (PK_THR_LAT >= AT_CENS + 2)
    else $error("PK_THR_LAT %0d is shorter than the ACCAD chain", PK_THR_LAT);
    // The return is captured after the walk starts, which holds the level it
    // is compared with, and before the decision.
    a_map_fits :
    assert (AT_MAP >= 1 && AT_MAP < PK_THR_LAT - 1)
    else $error("map return at cycle %0d of the walk, outside 1 .. %0d", AT_MAP, PK_THR_LAT - 2);
  end

  default clocking cb @(posedge clk);
  endclocking

  // walk history
  logic [PK_THR_LAT:1] walk_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q <= '0;
    end else begin
      walk_q <= {walk_q[PK_THR_LAT-1:1], rank_walk_first};
    end
  end

  default disable iff (!rst_n); a_cen_lat :
  assert property (rank_walk_first |-> ##PK_CEN_LAT cen_valid);

  a_cen_src :
  assert property (cen_valid |-> walk_q[PK_CEN_LAT]);

  a_exc_lat :
  assert property (rank_walk_first |-> ##PK_EXC_LAT exc_valid);

  a_exc_src :
  assert property (exc_valid |-> walk_q[PK_EXC_LAT]);

  a_dec_lat :
  assert property (rank_walk_first |-> ##PK_THR_LAT thr_dec_valid);

  a_dec_src :
  assert property (thr_dec_valid |-> walk_q[PK_THR_LAT]);

  // one decision per slot, back to back within a sweep
  a_dec_gap :
  assert property (thr_dec_valid |=> !thr_dec_valid [* PK_SLOT - 1]);

  a_dec_next :
  assert property (thr_dec_valid && !thr_dec_last |-> ##PK_SLOT thr_dec_valid);

  // ---------------------------------------------------------------------------
  // Decision fields
  // ---------------------------------------------------------------------------
  a_dec_hit :
  assert property (thr_dec_valid |-> thr_dec_hit == (thr_dec_level > thr_dec_threshold));

  a_map_capture :
  assert property (map_capture |-> walk_q[AT_MAP]);

  a_map_mode0 :
  assert property (thr_dec_valid && csr_cmap_mode == 2'd0 |-> !thr_dec_map);

  a_map_mode_legal :
  assert property (thr_dec_valid |-> csr_cmap_mode != 2'd3);

  a_dec_depth :
  assert property (thr_dec_valid |-> thr_dec_depth <= WIN_MAX);

  // A random initial state gets no reset edge in simulation, so the outputs
  // clear only at the first clock edge, which is skipped.
  reg chk_edge_seen = 1'b0;
  always @(posedge clk) chk_edge_seen <= 1'b1;

  a_dec_reset :
  assert property (@(posedge clk) disable iff (1'b0) chk_edge_seen && !rst_n |-> !thr_dec_valid);

endmodule

bind pk_thr pk_thr_chk #(
    .WIN_MAX(WIN_MAX),
    .LVL_W  (PK_LVL_W),
    .DEPTH_W(PK_DEPTH_W),
    .AT_CENS(AT_CENS),
    .AT_MAP (AT_MAP)
) u_pk_thr_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .rank_walk_first  (rank_walk_first),
    .cen_valid        (cen_valid),
    .exc_valid        (exc_valid),
    .thr_dec_valid    (thr_dec_valid),
    .thr_dec_hit      (thr_dec_hit),
    .thr_dec_level    (thr_dec_level),
    .thr_dec_threshold(thr_dec_threshold),
    .thr_dec_depth    (thr_dec_depth),
    .thr_dec_last     (thr_dec_last),
    .csr_cmap_mode    (csr_cmap_mode),
    .map_capture      (map_capture),
    .thr_dec_map      (thr_dec_map)
);
