// =============================================================================
// pk_exc_sub.v : kept count and kept mean of one subwindow
// =============================================================================

module pk_exc_sub #(
    parameter K_MAX   = 24,
    parameter BOUND_W = 23,
    parameter COUNT_W = 5,
    parameter MEAN_W  = 22
) (
    clk,
    rst_n,
    sub_level,
    sub_valid,
    sub_bound,
    sub_keep_all,
    sub_count,
    sub_mean
);

  // Each module reads only a few of the shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "pk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam GROUP = 4;
  localparam GROUPS = (K_MAX + GROUP - 1) / GROUP;
  localparam PAD = GROUPS * GROUP;
  localparam LOCAL_W = PK_LVL_W + 2;
  localparam PROD_W = PK_SUM1_W + PK_RECIP_W;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire [K_MAX*PK_LVL_W-1:0] sub_level;
  input wire [K_MAX-1:0] sub_valid;
  input wire [BOUND_W-1:0] sub_bound;
  input wire sub_keep_all;
  output wire [COUNT_W-1:0] sub_count;
  output wire [MEAN_W-1:0] sub_mean;

  // ---------------------------------------------------------------------------
  // Stage 1: keep mask and group-local prefix sums
  // ---------------------------------------------------------------------------
  // Entries are sorted ascending with valid ones first, so the kept cells are
  // always a prefix and the kept sum is one of the prefix sums below.
  wire [PAD*PK_LVL_W-1:0] sub_level_pad;
  reg [K_MAX-1:0] keep_pick;
  reg [K_MAX-1:0] keep_s1;
  reg [PAD*LOCAL_W-1:0] local_pick;
  reg [PAD*LOCAL_W-1:0] local_s1;
  reg [LOCAL_W-1:0] local_acc;
  integer entry;

  assign sub_level_pad = {{((PAD - K_MAX) * PK_LVL_W) {1'b0}}, sub_level};

  always @(*) begin
    for (entry = 0; entry < K_MAX; entry = entry + 1) begin
      keep_pick[entry] = sub_valid[entry] &
          (sub_keep_all | ({{(BOUND_W - PK_LVL_W) {1'b0}},
                            sub_level[entry*PK_LVL_W+:PK_LVL_W]} <= sub_bound));
    end
    local_acc  = {LOCAL_W{1'b0}};
    local_pick = {(PAD * LOCAL_W) {1'b0}};
    for (entry = 0; entry < PAD; entry = entry + 1) begin
      if (entry % GROUP == 0) begin
        local_acc = {LOCAL_W{1'b0}};
      end
      local_acc = local_acc + {2'b00, sub_level_pad[entry*PK_LVL_W+:PK_LVL_W]};
      local_pick[entry*LOCAL_W+:LOCAL_W] = local_acc;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keep_s1  <= {K_MAX{1'b0}};
      local_s1 <= {(PAD * LOCAL_W) {1'b0}};
    end else begin
      keep_s1  <= keep_pick;
      local_s1 <= local_pick;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: count one-hot and full prefix sums
  // ---------------------------------------------------------------------------
  // sel_s2[c] is set when exactly c entries are kept. prefix_s2 entry i holds
  // the sum of entries 0 .. i.
  reg [K_MAX:0] sel_pick;
  reg [K_MAX:0] sel_s2;
  reg [K_MAX*PK_SUM1_W-1:0] prefix_pick;
  reg [K_MAX*PK_SUM1_W-1:0] prefix_s2;
  reg [PK_SUM1_W-1:0] group_base;

  always @(*) begin
    sel_pick[0] = ~keep_s1[0];
    for (entry = 1; entry < K_MAX; entry = entry + 1) begin
      sel_pick[entry] = keep_s1[entry-1] & ~keep_s1[entry];
    end
    sel_pick[K_MAX] = keep_s1[K_MAX-1];

    group_base = {PK_SUM1_W{1'b0}};
    prefix_pick = {(K_MAX * PK_SUM1_W) {1'b0}};
    for (entry = 0; entry < K_MAX; entry = entry + 1) begin
      if ((entry % GROUP == 0) && (entry != 0)) begin
        group_base = group_base + {{(PK_SUM1_W - LOCAL_W) {1'b0}},
                                   local_s1[(entry-1)*LOCAL_W+:LOCAL_W]};
      end
      prefix_pick[entry*PK_SUM1_W+:PK_SUM1_W] = group_base +
          {{(PK_SUM1_W - LOCAL_W) {1'b0}}, local_s1[entry*LOCAL_W+:LOCAL_W]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_s2    <= {(K_MAX + 1) {1'b0}};
      prefix_s2 <= {(K_MAX * PK_SUM1_W) {1'b0}};
    end else begin
      sel_s2    <= sel_pick;
      prefix_s2 <= prefix_pick;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: kept count, kept sum and reciprocal
  // ---------------------------------------------------------------------------
  reg [COUNT_W-1:0] count_pick;
  reg [PK_SUM1_W-1:0] sum_pick;
  wire [PK_RECIP_W-1:0] recip_pick;
  reg [COUNT_W-1:0] count_s3;
  reg [PK_SUM1_W-1:0] sum_s3;
  reg [PK_RECIP_W-1:0] recip_s3;

  always @(*) begin
    count_pick = {COUNT_W{1'b0}};
    sum_pick   = {PK_SUM1_W{1'b0}};
    for (entry = 1; entry <= K_MAX; entry = entry + 1) begin
      count_pick = count_pick | ({COUNT_W{sel_s2[entry]}} & entry[COUNT_W-1:0]);
      sum_pick   = sum_pick | ({PK_SUM1_W{sel_s2[entry]}} & prefix_s2[(entry-1)*PK_SUM1_W+:PK_SUM1_W]);
    end
  end

  pk_recip #(
      .INDEX_W(PK_N_W),
      .VALUE_W(PK_RECIP_W)
  ) u_recip (
      .recip_index({{(PK_N_W - COUNT_W) {1'b0}}, count_pick}),
      .recip_value(recip_pick)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_s3 <= {COUNT_W{1'b0}};
      sum_s3   <= {PK_SUM1_W{1'b0}};
      recip_s3 <= {PK_RECIP_W{1'b0}};
    end else begin
      count_s3 <= count_pick;
      sum_s3   <= sum_pick;
      recip_s3 <= recip_pick;
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 4 and 5: mean
  // ---------------------------------------------------------------------------
  wire [ PROD_W-1:0] mean_prod;
  reg  [COUNT_W-1:0] count_s4;
  reg  [COUNT_W-1:0] count_s5;

  pk_mul2 #(
      .A_W(PK_SUM1_W),
      .B_W(PK_RECIP_W)
  ) u_mean_mul (
      .clk  (clk),
      .rst_n(rst_n),
      .a    (sum_s3),
      .b    (recip_s3),
      .p    (mean_prod)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_s4 <= {COUNT_W{1'b0}};
      count_s5 <= {COUNT_W{1'b0}};
    end else begin
      count_s4 <= count_s3;
      count_s5 <= count_s4;
    end
  end

  assign sub_count = count_s5;
  assign sub_mean = mean_prod[PROD_W-1:PK_RECIP_FRAC] +
      {{(MEAN_W - 1) {1'b0}}, mean_prod[PK_RECIP_FRAC-1]};

endmodule
