// =============================================================================
// cmap_tb_pkg.sv : clutter map testbench types and helpers
// =============================================================================

package cmap_tb_pkg;

  // ---------------------------------------------------------------------------
  // AXI codes
  // ---------------------------------------------------------------------------
  localparam logic [1:0] RESP_OKAY   = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;
  localparam logic [1:0] BURST_INCR  = 2'b01;
  localparam logic [2:0] SIZE_8      = 3'd3;

  // map row stride in bytes and address bits
  localparam int ROW_BYTES = 2048;
  localparam int ROW_SHIFT = 11;

  // ---------------------------------------------------------------------------
  // Error injection
  // ---------------------------------------------------------------------------
  // A rule picks the n-th row read or write (0-based) of one bin of one
  // instance, counted from the start of the run, and within it one beat of
  // the read or one burst of the write. The row address follows the BASE
  // that the testbench last wrote to that instance.
  typedef struct {
    byte        kind;
    int         port;
    int         bin;
    int         n;
    int         place;
    logic [1:0] resp;
    int         seen;
    bit         armed;
  } err_rule_t;

  typedef struct {
    longint     cycle;
    byte        kind;
    int         port;
    int         bin;
    logic [1:0] resp;
  } err_event_t;

  // ---------------------------------------------------------------------------
  // Seeded randomness
  // ---------------------------------------------------------------------------
  // failed assertions of the bound testbench checkers, for the pass line
  int assert_failures = 0;

  function automatic logic [63:0] next_random(input logic [63:0] state);
    logic [63:0] x;
    x = state;
    x = x ^ (x << 13);
    x = x ^ (x >> 7);
    x = x ^ (x << 17);
    return x;
  endfunction

  function automatic logic [63:0] seed_state(input int seed, input int stream);
    return {32'h9E37_79B9 ^ 32'(seed), 32'h7F4A_7C15 ^ 32'(stream * 32'h0101_0101)} | 64'h1;
  endfunction

  // percentage draw: 1 with probability pct/100
  function automatic bit chance(inout logic [63:0] state, input int pct);
    state = next_random(state);
    return (state % 100) < 64'(pct);
  endfunction

  function automatic int draw_between(inout logic [63:0] state, input int low, input int high);
    state = next_random(state);
    if (high <= low) return low;
    return low + int'(state % 64'(high - low + 1));
  endfunction

  function automatic string resp_name(input logic [1:0] resp);
    case (resp)
      RESP_OKAY:   return "OKAY";
      RESP_SLVERR: return "SLVERR";
      RESP_DECERR: return "DECERR";
      default:     return "EXOKAY";
    endcase
  endfunction

endpackage
