// =============================================================================
// pk_thr_hold.v : slot-rate hold chain for delay matching
// =============================================================================

module pk_thr_hold #(
    parameter W     = 16,
    parameter CAP   = 0,
    parameter HOPS  = 0,
    parameter DLY_W = 64,
    parameter SLOT  = 8
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             hold_load,
    // Only the taps of this chain's hops are read from the shared strobe line
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [DLY_W-1:0] hold_strobe,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [    W-1:0] hold_in,
    output wire [    W-1:0] hold_out
);

  // Hop 0 loads on hold_load, which the parent pulses in cycle CAP of the
  // slot. Hop j loads SLOT*j cycles later, so each hop holds the slot's value
  // for exactly one slot and the chain never needs a clock enable per cycle.
  genvar hop;
  generate
    for (hop = 0; hop <= HOPS; hop = hop + 1) begin : g_hop
      wire         hop_load;
      wire [W-1:0] hop_in;
      reg  [W-1:0] hop_q;

      if (hop == 0) begin : g_first
        assign hop_load = hold_load;
        assign hop_in   = hold_in;
      end else begin : g_next
        assign hop_load = hold_strobe[CAP+SLOT*hop];
        assign hop_in   = g_hop[hop-1].hop_q;
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          hop_q <= {W{1'b0}};
        end else if (hop_load) begin
          hop_q <= hop_in;
        end
      end

    end
  endgenerate

  assign hold_out = g_hop[HOPS].hop_q;

endmodule
