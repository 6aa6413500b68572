// =============================================================================
// tb_cycle_limit.sv : cycle watchdog of the unit testbenches
// =============================================================================

module tb_cycle_limit (
    input logic clk
);

  string  test = "";
  longint limit = 0;
  longint forced = 0;
  longint cycle = 0;
  longint stop_at;

  // +max_cycles=N takes the place of the limit that the testbench derives
  // from its stimulus
  initial void'($value$plusargs("max_cycles=%d", forced));

  // The testbench calls this before the first rising edge
  function automatic void arm(input string name, input longint cycles);
    test  = name;
    limit = cycles;
  endfunction

  always @(posedge clk) begin
    stop_at = forced > 0 ? forced : limit;
    if (stop_at <= 0) begin
      $display("TB FAIL test=%s no cycle limit set", test);
      $fatal(1, "no cycle limit");
    end
    if (cycle == stop_at) begin
      $display("TB FAIL test=%s cycle limit %0d reached", test, stop_at);
      $fatal(1, "cycle limit");
    end
    cycle <= cycle + 1;
  end

endmodule
