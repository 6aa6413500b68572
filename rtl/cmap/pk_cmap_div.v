// =============================================================================
// pk_cmap_div.v : pipelined rounded mean of a map cell
// =============================================================================

module pk_cmap_div #(
    parameter TAG_W = 17
) (
    clk,
    rst_n,
    div_in_valid,
    div_in_sum,
    div_in_groups,
    div_in_tag,
    div_out_valid,
    div_out_mean,
    div_out_tag
);

  `include "pk_cmap_defs.vh"

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  // The quotient of (2 S + g) / (2 g) is taken two bits per stage by
  // restoring steps against the divisor 2 g.
  localparam QUO_W = CMAP_ENTRY_W;
  localparam NUM_W = CMAP_SUM_W + 2;
  localparam DEN_W = CMAP_GROUPS_W + 1;
  localparam REM_W = DEN_W;
  localparam HI_W = NUM_W - QUO_W;
  localparam STAGES = QUO_W / 2;
  localparam [QUO_W-1:0] MEAN_SAT = {QUO_W{1'b1}};

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire div_in_valid;
  input wire [CMAP_SUM_W-1:0] div_in_sum;
  input wire [CMAP_GROUPS_W-1:0] div_in_groups;
  input wire [TAG_W-1:0] div_in_tag;
  output wire div_out_valid;
  output wire [QUO_W-1:0] div_out_mean;
  output wire [TAG_W-1:0] div_out_tag;

  // ---------------------------------------------------------------------------
  // Operands
  // ---------------------------------------------------------------------------
  wire [NUM_W-1:0] in_num = {1'b0, div_in_sum, 1'b0} + {{(NUM_W - CMAP_GROUPS_W) {1'b0}}, div_in_groups};
  wire [DEN_W-1:0] in_den = {div_in_groups, 1'b0};

  // A mean above 16 bits only follows from a sum that no visit can build,
  // so it saturates rather than wraps. The same test covers g = 0.
  wire [HI_W-1:0] in_hi = in_num[NUM_W-1:QUO_W];
  wire in_sat = (in_hi >= {{(HI_W - DEN_W) {1'b0}}, in_den});

  // ---------------------------------------------------------------------------
  // Stages
  // ---------------------------------------------------------------------------
  reg [STAGES:0] st_valid;
  reg [STAGES:0] st_sat;
  reg [REM_W-1:0] st_rem[0:STAGES];
  reg [QUO_W-1:0] st_low[0:STAGES];
  reg [QUO_W-1:0] st_quo[0:STAGES];
  reg [DEN_W-1:0] st_den[0:STAGES];
  reg [TAG_W-1:0] st_tag[0:STAGES];

  // Stage 0 holds the operands
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_valid[0] <= 1'b0;
      st_sat[0]   <= 1'b0;
      st_rem[0]   <= {REM_W{1'b0}};
      st_low[0]   <= {QUO_W{1'b0}};
      st_quo[0]   <= {QUO_W{1'b0}};
      st_den[0]   <= {DEN_W{1'b0}};
      st_tag[0]   <= {TAG_W{1'b0}};
    end else begin
      st_valid[0] <= div_in_valid;
      if (div_in_valid) begin
        st_sat[0] <= in_sat;
        st_rem[0] <= in_hi[REM_W-1:0];
        st_low[0] <= in_num[QUO_W-1:0];
        st_quo[0] <= {QUO_W{1'b0}};
        st_den[0] <= in_den;
        st_tag[0] <= div_in_tag;
      end
    end
  end

  genvar stage;
  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
      // Two restoring steps. A remainder stays below 2 g, so its top bit
      // after a step is always zero.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [REM_W:0] try_a = {st_rem[stage], st_low[stage][QUO_W-1]};
      wire take_a = (try_a >= {1'b0, st_den[stage]});
      wire [REM_W:0] rem_a = take_a ? try_a - {1'b0, st_den[stage]} : try_a;

      wire [REM_W:0] try_b = {rem_a[REM_W-1:0], st_low[stage][QUO_W-2]};
      wire take_b = (try_b >= {1'b0, st_den[stage]});
      wire [REM_W:0] rem_b = take_b ? try_b - {1'b0, st_den[stage]} : try_b;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          st_valid[stage+1] <= 1'b0;
          st_sat[stage+1]   <= 1'b0;
          st_rem[stage+1]   <= {REM_W{1'b0}};
          st_low[stage+1]   <= {QUO_W{1'b0}};
          st_quo[stage+1]   <= {QUO_W{1'b0}};
          st_den[stage+1]   <= {DEN_W{1'b0}};
          st_tag[stage+1]   <= {TAG_W{1'b0}};
        end else begin
          st_valid[stage+1] <= st_valid[stage];
          if (st_valid[stage]) begin
            st_sat[stage+1] <= st_sat[stage];
            st_rem[stage+1] <= rem_b[REM_W-1:0];
            st_low[stage+1] <= {st_low[stage][QUO_W-3:0], 2'b00};
            st_quo[stage+1] <= {st_quo[stage][QUO_W-3:0], take_a, take_b};
            st_den[stage+1] <= st_den[stage];
            st_tag[stage+1] <= st_tag[stage];
          end
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------
  assign div_out_valid = st_valid[STAGES];
  assign div_out_mean  = st_sat[STAGES] ? MEAN_SAT : st_quo[STAGES];
  assign div_out_tag   = st_tag[STAGES];

endmodule
