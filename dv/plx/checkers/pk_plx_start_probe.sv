// =============================================================================
// pk_plx_start_probe.sv : sweep sequencer strobes and sampled configuration
// =============================================================================

module pk_plx_start_probe (
    input logic        clk,
    input logic        rst_n,
    input logic        go_start,
    input logic        go_flush,
    input logic        hd_valid,
    input logic        asc_pass_done,
    input logic        asc_flush_done,
    input logic        in_enabled,
    input logic [ 1:0] in_cfg_gap_r,
    input logic [ 3:0] in_cfg_gap_az,
    input logic [15:0] in_cfg_split_drop,
    input logic [ 7:0] in_cfg_ext_r,
    input logic [ 7:0] in_cfg_ext_az,
    input logic [ 7:0] in_cfg_min_cells,
    input logic [ 4:0] in_cfg_min_sweeps
);

  // ---------------------------------------------------------------------------
  // Strobes
  // ---------------------------------------------------------------------------
  logic start;
  logic flush;
  logic pass_end;
  logic flush_end;
  logic waiting;

  assign start     = rst_n && go_start;
  assign flush     = rst_n && go_flush;
  assign pass_end  = rst_n && asc_pass_done;
  assign flush_end = rst_n && asc_flush_done;
  assign waiting   = rst_n && hd_valid;

  // ---------------------------------------------------------------------------
  // Configuration in force, in register order
  // ---------------------------------------------------------------------------
  logic [ 1:0] gap_r;
  logic [ 3:0] gap_az;
  logic [15:0] split_drop;
  logic [ 7:0] ext_r;
  logic [ 7:0] ext_az;
  logic [ 7:0] min_cells;
  logic [ 4:0] min_sweeps;
  logic        enabled;

  assign gap_r      = in_cfg_gap_r;
  assign gap_az     = in_cfg_gap_az;
  assign split_drop = in_cfg_split_drop;
  assign ext_r      = in_cfg_ext_r;
  assign ext_az     = in_cfg_ext_az;
  assign min_cells  = in_cfg_min_cells;
  assign min_sweeps = in_cfg_min_sweeps;
  assign enabled    = in_enabled;

endmodule

bind pk_plx_in_seq pk_plx_start_probe u_start_probe (.*);

// =============================================================================
// FLUSH write at a pass end
// =============================================================================
// The write is taken from the register unit's own strobe, so a request that
// reaches the sequencer a cycle late still fails.
module pk_plx_flush_start_chk (
    input logic clk,
    input logic rst_n,
    input logic wr_flush,
    input logic asc_pass_done,
    input logic go_start
);

  a_flush_pass_end_no_start :
  assert property (@(posedge clk) disable iff (!rst_n) wr_flush && asc_pass_done |-> !go_start)
  else $error("sweep started as a pass ended in the access cycle of a FLUSH write");

endmodule

bind pk_plx pk_plx_flush_start_chk u_flush_start_chk (
    .clk          (clk),
    .rst_n        (rst_sync_n),
    .wr_flush     (u_csr.wr_flush),
    .asc_pass_done(asc_pass_done),
    .go_start     (u_in.u_seq.go_start)
);

// =============================================================================
// Input hold at a pass end
// =============================================================================
// The input FIFO is sized for HOLD cycles from the END of a sweep to the next
// start, covering the rest of the pass and one flush. A second flush in the
// same hold is requested by software and ends the check.
module pk_plx_hold_chk #(
    parameter int HOLD = 800
) (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] sq_state_q,
    input logic       flush_due,
    input logic       in_flush
);

  localparam logic [1:0] SQ_IDLE = 2'd0;
  localparam logic [1:0] SQ_SWEEP = 2'd1;
  localparam logic [1:0] SQ_PASS = 2'd2;

  int   hold_cycles;
  int   hold_flushes;
  logic holding;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      holding      <= 1'b0;
      hold_cycles  <= 0;
      hold_flushes <= 0;
    end else if (sq_state_q == SQ_SWEEP) begin
      holding      <= 1'b0;
      hold_cycles  <= 0;
      hold_flushes <= 0;
    end else if (sq_state_q == SQ_PASS && !holding) begin
      holding     <= 1'b1;
      hold_cycles <= 1;
    end else if (holding) begin
      if (sq_state_q == SQ_IDLE && !flush_due) begin
        holding <= 1'b0;
      end
      hold_cycles <= hold_cycles + 1;
      if (in_flush) hold_flushes <= hold_flushes + 1;
    end
  end

  a_input_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      holding && hold_flushes <= 1 |-> hold_cycles <= HOLD)
  else $error("input held for %0d cycles at a pass end, over %0d", hold_cycles, HOLD);

endmodule

bind pk_plx_in_seq pk_plx_hold_chk #(
    .HOLD(PLX_IN_HOLD)
) u_hold_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .sq_state_q(sq_state_q),
    .flush_due (flush_due),
    .in_flush  (in_flush)
);
