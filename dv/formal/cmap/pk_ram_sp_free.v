// =============================================================================
// pk_ram_sp_free.v : RAM wrapper with unconstrained read data
// =============================================================================

// The proofs of the clutter map's control take this in place of the RAM
// wrapper, so that the solver carries no array and every read may return
// any value. The undriven read data is made free by the proof script.
module pk_ram_sp #(
    parameter DEPTH = 4096,
    parameter WIDTH = 36
) (
    clk,
    en,
    we,
    addr,
    wdata,
    rdata
);

  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  /* verilator lint_off UNUSEDSIGNAL */
  input wire clk;
  input wire en;
  input wire we;
  input wire [ADDR_W-1:0] addr;
  input wire [WIDTH-1:0] wdata;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [WIDTH-1:0] rdata;

endmodule
