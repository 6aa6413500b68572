// =============================================================================
// pk_plx_div.v : radix-4 centroid divider lane
// =============================================================================

module pk_plx_div #(
    parameter PLOT_MAX = 256
) (
    clk,
    rst_n,
    div_load,
    div_sw,
    div_swr,
    div_swa,
    div_az_first,
    div_near,
    div_rc,
    div_ac
);

  `include "pk_plx_defs.vh"

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  // Both quotients are taken to PLX_AC_W bits, two per step. The range
  // quotient stays below 2^16, so its upper bits come out zero.
  localparam QUO_W = PLX_AC_W;
  localparam STEPS = QUO_W / 2;
  localparam STEP_W = $clog2(STEPS + 1);
  localparam LAST = STEPS - 1;
  localparam NEAR = STEPS - 2;
  localparam [STEP_W-1:0] STEP_LAST = LAST[STEP_W-1:0];
  localparam [STEP_W-1:0] STEP_NEAR = NEAR[STEP_W-1:0];
  localparam DIV_W = PLX_SW_W + 1;  // divisor 2 SW
  localparam REM_W = DIV_W + 2;  // 4 R plus the next two dividend bits
  localparam LO_W = QUO_W;  // dividend bits shifted in by the steps
  localparam SHIFT = PLX_CEN_FRAC + 1;  // dividend is 32 X + SW
  localparam RC_DIV_W = PLX_SWR_W + SHIFT + 1;
  localparam AO_DIV_W = PLX_SWA_W + SHIFT + 1;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire div_load;
  input wire [PLX_SW_W-1:0] div_sw;
  input wire [PLX_SWR_W-1:0] div_swr;
  input wire [PLX_SWA_W-1:0] div_swa;
  input wire [PLX_AZ_W-1:0] div_az_first;
  output wire div_near;
  output wire [PLX_RC_W-1:0] div_rc;
  output wire [PLX_AC_W-1:0] div_ac;

  // ---------------------------------------------------------------------------
  // Operands
  // ---------------------------------------------------------------------------
  // A negative SWA enters as its complement with a carry in, since
  // 32 (~SWA + 1) + SW = 32 ~SWA + SW + 32, and the low five bits of the
  // dividend are those of SW alone.
  wire div_sign = div_swa[PLX_SWA_W-1];
  wire [PLX_SWA_W-1:0] div_mag = div_swa ^ {PLX_SWA_W{div_sign}};
  wire [PLX_SW_W-SHIFT-1:0] div_sw_hi = div_sw[PLX_SW_W-1:SHIFT];

  wire [RC_DIV_W-SHIFT-1:0] rc_top = {1'b0, div_swr} + {{(RC_DIV_W - PLX_SW_W - 1) {1'b0}}, div_sw_hi};
  wire [AO_DIV_W-SHIFT-1:0] ao_top = {1'b0, div_mag} + {{(AO_DIV_W - PLX_SW_W - 1) {1'b0}}, div_sw_hi} +
      {{(AO_DIV_W - SHIFT - 1) {1'b0}}, div_sign};
  wire [RC_DIV_W-1:0] rc_dividend = {rc_top, div_sw[SHIFT-1:0]};
  wire [AO_DIV_W-1:0] ao_dividend = {ao_top, div_sw[SHIFT-1:0]};

  wire [DIV_W-1:0] div_d = {div_sw, 1'b0};
  wire [REM_W-1:0] div_d3 = {2'b00, div_d} + {1'b0, div_d, 1'b0};

  // The dividends are below d 2^QUO_W, so their upper parts fit a remainder.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RC_DIV_W-1:0] rc_dividend_hi = rc_dividend >> LO_W;
  wire [AO_DIV_W-1:0] ao_dividend_hi = ao_dividend >> LO_W;
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Step control
  // ---------------------------------------------------------------------------
  reg div_run_q;
  reg div_done_q;
  reg [STEP_W-1:0] div_step_q;
  wire div_last = div_run_q && (div_step_q == STEP_LAST);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_run_q  <= 1'b0;
      div_done_q <= 1'b0;
      div_step_q <= {STEP_W{1'b0}};
    end else if (div_load) begin
      div_run_q  <= 1'b1;
      div_done_q <= 1'b0;
      div_step_q <= {STEP_W{1'b0}};
    end else if (div_run_q) begin
      div_step_q <= div_step_q + 1'b1;
      if (div_last) begin
        div_run_q  <= 1'b0;
        div_done_q <= 1'b1;
      end
    end
  end

  assign div_near = (div_run_q && (div_step_q >= STEP_NEAR)) || div_done_q;

  // ---------------------------------------------------------------------------
  // Remainders and quotients
  // ---------------------------------------------------------------------------
  reg [DIV_W-1:0] div_d_q;
  reg [REM_W-1:0] div_d3_q;
  reg div_sign_q;
  reg [PLX_AC_W-1:0] div_base_q;
  reg [DIV_W-1:0] rc_rem_q;
  reg [DIV_W-1:0] ao_rem_q;
  reg [LO_W-1:0] rc_lo_q;
  reg [LO_W-1:0] ao_lo_q;
  reg [PLX_RC_W-3:0] rc_quo_q;
  reg [QUO_W-3:0] ao_quo_q;

  wire [1:0] rc_digit;
  wire [1:0] ao_digit;
  wire [DIV_W-1:0] rc_rem_nx;
  wire [DIV_W-1:0] ao_rem_nx;

  pk_plx_div_step #(
      .DIV_W(DIV_W)
  ) u_rc_step (
      .step_rem   (rc_rem_q),
      .step_bits  (rc_lo_q[LO_W-1:LO_W-2]),
      .step_d     (div_d_q),
      .step_d3    (div_d3_q),
      .step_digit (rc_digit),
      .step_rem_nx(rc_rem_nx)
  );

  pk_plx_div_step #(
      .DIV_W(DIV_W)
  ) u_ao_step (
      .step_rem   (ao_rem_q),
      .step_bits  (ao_lo_q[LO_W-1:LO_W-2]),
      .step_d     (div_d_q),
      .step_d3    (div_d3_q),
      .step_digit (ao_digit),
      .step_rem_nx(ao_rem_nx)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_d_q    <= {DIV_W{1'b0}};
      div_d3_q   <= {REM_W{1'b0}};
      div_sign_q <= 1'b0;
      div_base_q <= {PLX_AC_W{1'b0}};
      rc_rem_q   <= {DIV_W{1'b0}};
      ao_rem_q   <= {DIV_W{1'b0}};
      rc_lo_q    <= {LO_W{1'b0}};
      ao_lo_q    <= {LO_W{1'b0}};
      rc_quo_q   <= {(PLX_RC_W - 2) {1'b0}};
      ao_quo_q   <= {(QUO_W - 2) {1'b0}};
    end else if (div_load) begin
      div_d_q    <= div_d;
      div_d3_q   <= div_d3;
      div_sign_q <= div_sign;
      div_base_q <= {div_az_first, {PLX_CEN_FRAC{1'b0}}};
      rc_rem_q   <= rc_dividend_hi[DIV_W-1:0];
      ao_rem_q   <= ao_dividend_hi[DIV_W-1:0];
      rc_lo_q    <= rc_dividend[LO_W-1:0];
      ao_lo_q    <= ao_dividend[LO_W-1:0];
      rc_quo_q   <= {(PLX_RC_W - 2) {1'b0}};
      ao_quo_q   <= {(QUO_W - 2) {1'b0}};
    end else if (div_run_q && !div_last) begin
      rc_rem_q <= rc_rem_nx;
      ao_rem_q <= ao_rem_nx;
      rc_lo_q  <= {rc_lo_q[LO_W-3:0], 2'b00};
      ao_lo_q  <= {ao_lo_q[LO_W-3:0], 2'b00};
      rc_quo_q <= {rc_quo_q[PLX_RC_W-5:0], rc_digit};
      ao_quo_q <= {ao_quo_q[QUO_W-5:0], ao_digit};
    end
  end

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  // The last digit selects among four azimuth sums formed beside the last
  // step, so the record can take the centroids in the same cycle.
  wire [PLX_AC_W-1:0] ac_cand[0:3];

  genvar digit;
  generate
    for (digit = 0; digit < 4; digit = digit + 1) begin : g_cand
      wire [QUO_W-1:0] ao_quo_full = {ao_quo_q, digit[1:0]};
      assign ac_cand[digit] = div_base_q + (ao_quo_full ^ {QUO_W{div_sign_q}}) +
          {{(QUO_W - 1) {1'b0}}, div_sign_q};
    end
  endgenerate

  // The range quotient is below 2^16 by the bound on SWR, so its leading
  // digits, all zero, are shifted out.
  wire [PLX_RC_W-1:0] rc_quo_full = {rc_quo_q, rc_digit};
  reg  [PLX_RC_W-1:0] div_rc_q;
  reg  [PLX_AC_W-1:0] div_ac_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_rc_q <= {PLX_RC_W{1'b0}};
      div_ac_q <= {PLX_AC_W{1'b0}};
    end else if (div_last) begin
      div_rc_q <= rc_quo_full;
      div_ac_q <= ac_cand[ao_digit];
    end
  end

  assign div_rc = div_done_q ? div_rc_q : rc_quo_full;
  assign div_ac = div_done_q ? div_ac_q : ac_cand[ao_digit];

endmodule
