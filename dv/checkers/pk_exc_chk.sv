// =============================================================================
// pk_exc_chk.sv : pk_exc schedule and loop state assertions
// =============================================================================

module pk_exc_chk #(
    parameter K_MAX    = 24,
    parameter LVL_W    = 16,
    parameter DEPTH_W  = 6,
    parameter MEAN_W   = 22,
    parameter AT_STATE = 5
) (
    input logic               clk,
    input logic               rst_n,
    input logic               rank_walk_first,
    input logic [  K_MAX-1:0] rank_lead_valid,
    input logic [  K_MAX-1:0] rank_lag_valid,
    input logic               state_strobe,
    input logic [ MEAN_W-1:0] exc_mean_q,
    input logic               exc_off_q,
    input logic               keep_all,
    input logic [  K_MAX-1:0] lead_keep,
    input logic [  K_MAX-1:0] lag_keep,
    input logic               exc_valid,
    input logic [  LVL_W-1:0] exc_threshold,
    input logic [DEPTH_W-1:0] exc_kept
);

  // Each module reads only a few of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "pk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  default clocking cb @(posedge clk);
  endclocking

  // history of the walk strobe and the loop state
  logic [PK_EXC_LAT:1] walk_q;
  logic                state_strobe_q;
  logic [  MEAN_W-1:0] exc_mean_prev;
  logic                exc_off_prev;
  logic [   K_MAX-1:0] lead_valid_prev;
  logic [   K_MAX-1:0] lag_valid_prev;
  logic                keep_all_prev;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q          <= '0;
      state_strobe_q  <= 1'b0;
      exc_mean_prev   <= '0;
      exc_off_prev    <= 1'b0;
      lead_valid_prev <= '0;
      lag_valid_prev  <= '0;
      keep_all_prev   <= 1'b0;
    end else begin
      walk_q          <= {walk_q[PK_EXC_LAT-1:1], rank_walk_first};
      state_strobe_q  <= state_strobe;
      exc_mean_prev   <= exc_mean_q;
      exc_off_prev    <= exc_off_q;
      lead_valid_prev <= rank_lead_valid;
      lag_valid_prev  <= rank_lag_valid;
      keep_all_prev   <= keep_all;
    end
  end

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Schedule
  // ---------------------------------------------------------------------------
  initial begin
    a_loop_fits :
    assert (AT_STATE < PK_SLOT)
    else $error("excision state update at cycle %0d misses the slot", AT_STATE);
  end

  a_exc_lat :
  assert property (rank_walk_first |-> ##PK_EXC_LAT exc_valid);

  a_exc_src :
  assert property (exc_valid |-> walk_q[PK_EXC_LAT]);

  a_exc_gap :
  assert property (exc_valid |=> !exc_valid [* PK_SLOT - 1]);

  a_out_held :
  assert property (!exc_valid |-> $stable(exc_threshold) && $stable(exc_kept));

  // ---------------------------------------------------------------------------
  // Loop state, written once per slot
  // ---------------------------------------------------------------------------
  a_state_slot :
  assert property (state_strobe |=> !state_strobe [* PK_SLOT - 1]);

  a_state_src :
  assert property (state_strobe |-> walk_q[AT_STATE]);

  a_state_held :
  assert property (!state_strobe_q |-> exc_mean_q == exc_mean_prev && exc_off_q == exc_off_prev);

  // a wholly excised cell is never followed by another
  a_off_once :
  assert property (state_strobe && exc_off_q |=> !exc_off_q);

  // ---------------------------------------------------------------------------
  // Sorted inputs and prefix masks
  // ---------------------------------------------------------------------------
  a_lead_valid_prefix :
  assert property (rank_walk_first |-> (rank_lead_valid & (rank_lead_valid + 1'b1)) == '0);

  a_lag_valid_prefix :
  assert property (rank_walk_first |-> (rank_lag_valid & (rank_lag_valid + 1'b1)) == '0);

  a_lead_keep_prefix :
  assert property (walk_q[1] |-> (lead_keep & (lead_keep + 1'b1)) == '0);

  a_lag_keep_prefix :
  assert property (walk_q[1] |-> (lag_keep & (lag_keep + 1'b1)) == '0);

  // with excision disabled every valid cell is kept
  a_keep_all :
  assert property (walk_q[1] && keep_all_prev |->
                   lead_keep == lead_valid_prev && lag_keep == lag_valid_prev);

  a_kept_range :
  assert property (exc_valid |-> exc_kept <= 2 * K_MAX);

endmodule

bind pk_exc pk_exc_chk #(
    .K_MAX   (K_MAX),
    .LVL_W   (PK_LVL_W),
    .DEPTH_W (PK_DEPTH_W),
    .MEAN_W  (MEAN_W),
    .AT_STATE(AT_STATE)
) u_pk_exc_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .rank_walk_first(rank_walk_first),
    .rank_lead_valid(rank_lead_valid),
    .rank_lag_valid (rank_lag_valid),
    .state_strobe   (exc_first_q[AT_STATE]),
    .exc_mean_q     (exc_mean_q),
    .exc_off_q      (exc_off_q),
    .keep_all       (keep_all),
    .lead_keep      (u_lead.keep_s1),
    .lag_keep       (u_lag.keep_s1),
    .exc_valid      (exc_valid),
    .exc_threshold  (exc_threshold),
    .exc_kept       (exc_kept)
);
