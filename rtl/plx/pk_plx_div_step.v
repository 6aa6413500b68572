// =============================================================================
// pk_plx_div_step.v : one radix-4 restoring division step
// =============================================================================

module pk_plx_div_step #(
    parameter DIV_W = 37
) (
    step_rem,
    step_bits,
    step_d,
    step_d3,
    step_digit,
    step_rem_nx
);

  localparam REM_W = DIV_W + 2;

  input wire [DIV_W-1:0] step_rem;
  input wire [1:0] step_bits;
  input wire [DIV_W-1:0] step_d;
  input wire [REM_W-1:0] step_d3;
  output reg [1:0] step_digit;
  output reg [DIV_W-1:0] step_rem_nx;

  // ---------------------------------------------------------------------------
  // Trial subtractions
  // ---------------------------------------------------------------------------
  wire [REM_W-1:0] step_shifted = {step_rem, step_bits};
  wire [  REM_W:0] step_try1 = {1'b0, step_shifted} - {3'b000, step_d};
  wire [  REM_W:0] step_try2 = {1'b0, step_shifted} - {2'b00, step_d, 1'b0};
  wire [  REM_W:0] step_try3 = {1'b0, step_shifted} - {1'b0, step_d3};

  // Digit and remainder
  // A partial remainder below d needs only its low DIV_W bits.
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [  REM_W:0] step_pick;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    if (!step_try3[REM_W]) begin
      step_digit = 2'd3;
      step_pick  = step_try3;
    end else if (!step_try2[REM_W]) begin
      step_digit = 2'd2;
      step_pick  = step_try2;
    end else if (!step_try1[REM_W]) begin
      step_digit = 2'd1;
      step_pick  = step_try1;
    end else begin
      step_digit = 2'd0;
      step_pick  = {1'b0, step_shifted};
    end
    step_rem_nx = step_pick[DIV_W-1:0];
  end

endmodule
