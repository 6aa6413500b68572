// =============================================================================
// pk_isqrt.v : pipelined integer square root
// =============================================================================

module pk_isqrt #(
    parameter IN_W  = 42,
    parameter STEPS = 2
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire [      IN_W-1:0] sqrt_in,
    output wire [(IN_W+1)/2-1:0] sqrt_root
);

  // One root bit per step and STEPS steps per stage. The remainder stays at
  // or below twice the partial root, so ROOT_W+2 bits always hold it.
  localparam ROOT_W = (IN_W + 1) / 2;
  localparam STAGES = (ROOT_W + STEPS - 1) / STEPS;
  localparam RAD_W = 2 * STEPS * STAGES;
  localparam REM_W = ROOT_W + 2;

  genvar stage;
  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
      wire    [ RAD_W-1:0] stage_rad_in;
      wire    [ REM_W-1:0] stage_rem_in;
      wire    [ROOT_W-1:0] stage_root_in;
      reg     [ RAD_W-1:0] step_rad;
      reg     [ REM_W-1:0] step_rem;
      reg     [ROOT_W-1:0] step_root;
      reg     [ REM_W-1:0] step_trial;
      reg     [ROOT_W-1:0] stage_root_q;
      integer              step;

      // Stage input
      if (stage == 0) begin : g_first
        assign stage_rad_in  = {{(RAD_W - IN_W) {1'b0}}, sqrt_in};
        assign stage_rem_in  = {REM_W{1'b0}};
        assign stage_root_in = {ROOT_W{1'b0}};
      end else begin : g_next
        assign stage_rad_in  = g_stage[stage-1].g_carry.stage_rad_q;
        assign stage_rem_in  = g_stage[stage-1].g_carry.stage_rem_q;
        assign stage_root_in = g_stage[stage-1].stage_root_q;
      end

      // Restoring steps
      always @(*) begin
        step_rad   = stage_rad_in;
        step_rem   = stage_rem_in;
        step_root  = stage_root_in;
        step_trial = {REM_W{1'b0}};
        for (step = 0; step < STEPS; step = step + 1) begin
          step_rem   = {step_rem[REM_W-3:0], step_rad[RAD_W-1-:2]};
          step_rad   = {step_rad[RAD_W-3:0], 2'b00};
          step_trial = {step_root, 2'b01};
          if (step_rem >= step_trial) begin
            step_rem  = step_rem - step_trial;
            step_root = {step_root[ROOT_W-2:0], 1'b1};
          end else begin
            step_root = {step_root[ROOT_W-2:0], 1'b0};
          end
        end
      end

      // Stage registers, the last stage keeps only its root
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          stage_root_q <= {ROOT_W{1'b0}};
        end else begin
          stage_root_q <= step_root;
        end
      end

      if (stage < STAGES - 1) begin : g_carry
        reg [RAD_W-1:0] stage_rad_q;
        reg [REM_W-1:0] stage_rem_q;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            stage_rad_q <= {RAD_W{1'b0}};
            stage_rem_q <= {REM_W{1'b0}};
          end else begin
            stage_rad_q <= step_rad;
            stage_rem_q <= step_rem;
          end
        end
      end
    end
  endgenerate

  assign sqrt_root = g_stage[STAGES-1].stage_root_q;

endmodule
