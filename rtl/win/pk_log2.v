// =============================================================================
// pk_log2.v : pipelined log2 converter to Q6.10 level
// =============================================================================

module pk_log2 (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [35:0] power,
    output reg  [15:0] level
);

  // Only the converter formats of the shared definitions are used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam EXP_W = 6;
  localparam FRAC_W = PK_LOG_SEG_W + PK_LOG_INT_W;
  localparam PROD_W = PK_LOG_DELTA_W + PK_LOG_INT_W;
  localparam ROUND_W = PK_LOG_TAB_FRAC - PK_LVL_FRAC;
  localparam MANT_W = PK_LOG_TAB_W - ROUND_W;
  localparam [EXP_W-1:0] TOP_BIT = PK_POW_W - 1;

  // ---------------------------------------------------------------------------
  // Stage 1: leading-one detect
  // ---------------------------------------------------------------------------
  reg [EXP_W-1:0] log_exp_c;
  integer bit_index;

  always @(*) begin
    log_exp_c = {EXP_W{1'b0}};
    for (bit_index = 1; bit_index < PK_POW_W; bit_index = bit_index + 1) begin
      if (power[bit_index]) begin
        log_exp_c = bit_index[EXP_W-1:0];
      end
    end
  end

  reg [PK_POW_W-2:0] log_power_s1;
  reg [   EXP_W-1:0] log_exp_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_power_s1 <= {(PK_POW_W - 1) {1'b0}};
      log_exp_s1   <= {EXP_W{1'b0}};
    end else begin
      log_power_s1 <= power[PK_POW_W-2:0];
      log_exp_s1   <= log_exp_c;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: normalising shift
  // ---------------------------------------------------------------------------
  // The leading one is shifted out of the top, which leaves the segment and
  // the interpolation fraction in the upper FRAC_W bits.
  wire [   EXP_W-1:0] log_shift_s1 = TOP_BIT - log_exp_s1;

  // Bits below the interpolation fraction are dropped by the format.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PK_POW_W-2:0] log_norm_s1 = log_power_s1 << log_shift_s1;
  /* verilator lint_on UNUSEDSIGNAL */

  reg  [  FRAC_W-1:0] log_frac_s2;
  reg  [   EXP_W-1:0] log_exp_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_frac_s2 <= {FRAC_W{1'b0}};
      log_exp_s2  <= {EXP_W{1'b0}};
    end else begin
      log_frac_s2 <= log_norm_s1[PK_POW_W-2-:FRAC_W];
      log_exp_s2  <= log_exp_s1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: chord lookup and slope product
  // ---------------------------------------------------------------------------
  wire [  PK_LOG_SEG_W-1:0] log_seg_s2 = log_frac_s2[FRAC_W-1-:PK_LOG_SEG_W];
  wire [  PK_LOG_INT_W-1:0] log_interp_s2 = log_frac_s2[PK_LOG_INT_W-1:0];
  wire [  PK_LOG_TAB_W-1:0] log_base_s2;
  wire [PK_LOG_DELTA_W-1:0] log_delta_s2;

  pk_log2_tab u_tab (
      .seg  (log_seg_s2),
      .base (log_base_s2),
      .delta(log_delta_s2)
  );

  reg [PK_LOG_TAB_W-1:0] log_base_s3;
  reg [      PROD_W-1:0] log_prod_s3;
  reg [       EXP_W-1:0] log_exp_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_base_s3 <= {PK_LOG_TAB_W{1'b0}};
      log_prod_s3 <= {PROD_W{1'b0}};
      log_exp_s3  <= {EXP_W{1'b0}};
    end else begin
      log_base_s3 <= log_base_s2;
      log_prod_s3 <= log_delta_s2 * log_interp_s2;
      log_exp_s3  <= log_exp_s2;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: interpolate, round and place the exponent
  // ---------------------------------------------------------------------------
  wire [PK_LOG_DELTA_W-1:0] log_step_s3 = log_prod_s3[PROD_W-1:PK_LOG_INT_W] +
      {{(PK_LOG_DELTA_W - 1) {1'b0}}, log_prod_s3[PK_LOG_INT_W-1]};
  wire [PK_LOG_TAB_W-1:0] log_chord_s3 = log_base_s3 + {{(PK_LOG_TAB_W - PK_LOG_DELTA_W) {1'b0}},
                                                       log_step_s3};
  wire [MANT_W-1:0] log_mant_s3 = log_chord_s3[PK_LOG_TAB_W-1:ROUND_W] +
      {{(MANT_W - 1) {1'b0}}, log_chord_s3[ROUND_W-1]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level <= {PK_LVL_W{1'b0}};
    end else begin
      level <= {log_exp_s3, {PK_LVL_FRAC{1'b0}}} + {{(PK_LVL_W - MANT_W) {1'b0}}, log_mant_s3};
    end
  end

endmodule
