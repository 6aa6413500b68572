// =============================================================================
// pk_rank.v : subwindow sorters, running sums and ranked walk
// =============================================================================

module pk_rank #(
    parameter WIN_MAX = 48
) (
    clk,
    rst_n,
    csr_n,
    win_upd_valid,
    win_upd_clear,
    win_upd_slot,
    win_lead_ins,
    win_lead_ins_level,
    win_lead_ins_range,
    win_lead_rem,
    win_lag_ins,
    win_lag_ins_level,
    win_lag_ins_range,
    win_lag_rem,
    win_cut_range,
    win_cut_level,
    win_cut_first,
    win_cut_last,
    win_lead_use,
    win_lag_use,
    rank_walk_valid,
    rank_walk_first,
    rank_walk_last,
    rank_walk_lane_valid,
    rank_walk_rank,
    rank_walk_level,
    rank_walk_s1,
    rank_walk_s2,
    rank_n,
    rank_t1,
    rank_t2,
    rank_sum_lead,
    rank_sum_lag,
    rank_x1,
    rank_cut_range,
    rank_cut_level,
    rank_cut_first,
    rank_cut_last,
    rank_lead_use,
    rank_lag_use,
    rank_lead_level,
    rank_lead_valid,
    rank_lag_level,
    rank_lag_valid
);

  // The shared definitions cover every unit, so most are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // -------------------------------------------------------------------------
  // Sizes
  // -------------------------------------------------------------------------
  localparam K_MAX = WIN_MAX / 2;
  localparam LANES = 4;
  localparam STEP = 3;
  localparam BEAT_W = $clog2(PK_SLOT);
  localparam BASE_W = PK_N_W + 2;
  localparam [BEAT_W-1:0] LAST_BEAT = {BEAT_W{1'b1}};
  localparam [BASE_W-1:0] BASE_STEP = STEP;
  localparam SQ_W = 2 * PK_LVL_W;

  // -------------------------------------------------------------------------
  // Ports
  // -------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire [PK_N_W-1:0] csr_n;

  input wire win_upd_valid;
  input wire win_upd_clear;
  input wire win_upd_slot;
  input wire win_lead_ins;
  input wire [PK_LVL_W-1:0] win_lead_ins_level;
  input wire [PK_RNG_W-1:0] win_lead_ins_range;
  input wire win_lead_rem;
  input wire win_lag_ins;
  input wire [PK_LVL_W-1:0] win_lag_ins_level;
  input wire [PK_RNG_W-1:0] win_lag_ins_range;
  input wire win_lag_rem;
  input wire [PK_RNG_W-1:0] win_cut_range;
  input wire [PK_LVL_W-1:0] win_cut_level;
  input wire win_cut_first;
  input wire win_cut_last;
  input wire win_lead_use;
  input wire win_lag_use;

  output reg rank_walk_valid;
  output reg rank_walk_first;
  output reg rank_walk_last;
  output reg [LANES-1:0] rank_walk_lane_valid;
  output reg [LANES*PK_N_W-1:0] rank_walk_rank;
  output reg [LANES*PK_LVL_W-1:0] rank_walk_level;
  output reg [LANES*PK_SUM1_W-1:0] rank_walk_s1;
  output reg [LANES*PK_SUM2_W-1:0] rank_walk_s2;

  output reg [PK_N_W-1:0] rank_n;
  output reg [PK_SUM1_W-1:0] rank_t1;
  output reg [PK_SUM2_W-1:0] rank_t2;
  output reg [PK_SUM1_W-1:0] rank_sum_lead;
  output reg [PK_SUM1_W-1:0] rank_sum_lag;
  output reg [PK_LVL_W-1:0] rank_x1;
  output reg [PK_RNG_W-1:0] rank_cut_range;
  output reg [PK_LVL_W-1:0] rank_cut_level;
  output reg rank_cut_first;
  output reg rank_cut_last;
  output reg rank_lead_use;
  output reg rank_lag_use;
  output reg [K_MAX*PK_LVL_W-1:0] rank_lead_level;
  output reg [K_MAX-1:0] rank_lead_valid;
  output reg [K_MAX*PK_LVL_W-1:0] rank_lag_level;
  output reg [K_MAX-1:0] rank_lag_valid;

  // -------------------------------------------------------------------------
  // Update beat
  // -------------------------------------------------------------------------
  wire rank_clear = win_upd_valid & win_upd_clear;
  wire rank_step = win_upd_valid & ~win_upd_clear;
  wire rank_slot = rank_step & win_upd_slot;
  wire rank_lead_ins = rank_step & win_lead_ins;
  wire rank_lead_rem = rank_step & win_lead_rem;
  wire rank_lag_ins = rank_step & win_lag_ins;
  wire rank_lag_rem = rank_step & win_lag_rem;

  // -------------------------------------------------------------------------
  // Sorters
  // -------------------------------------------------------------------------
  wire [PK_LVL_W-1:0] lead_rem_level;
  wire [K_MAX*PK_LVL_W-1:0] lead_level;
  wire [K_MAX-1:0] lead_valid;
  wire [PK_LVL_W-1:0] lag_rem_level;
  wire [K_MAX*PK_LVL_W-1:0] lag_level;
  wire [K_MAX-1:0] lag_valid;

  pk_sorter #(
      .DEPTH(K_MAX)
  ) u_lead (
      .clk          (clk),
      .rst_n        (rst_n),
      .srt_clear    (rank_clear),
      .srt_ins      (rank_lead_ins),
      .srt_ins_level(win_lead_ins_level),
      .srt_ins_range(win_lead_ins_range),
      .srt_rem      (rank_lead_rem),
      .srt_rem_level(lead_rem_level),
      .srt_level    (lead_level),
      .srt_valid    (lead_valid)
  );

  pk_sorter #(
      .DEPTH(K_MAX)
  ) u_lag (
      .clk          (clk),
      .rst_n        (rst_n),
      .srt_clear    (rank_clear),
      .srt_ins      (rank_lag_ins),
      .srt_ins_level(win_lag_ins_level),
      .srt_ins_range(win_lag_ins_range),
      .srt_rem      (rank_lag_rem),
      .srt_rem_level(lag_rem_level),
      .srt_level    (lag_level),
      .srt_valid    (lag_valid)
  );

  // -------------------------------------------------------------------------
  // Running sums
  // -------------------------------------------------------------------------
  wire [PK_SUM1_W-1:0] lead_s1;
  wire [PK_SUM2_W-1:0] lead_s2;
  wire [PK_SUM1_W-1:0] lag_s1;
  wire [PK_SUM2_W-1:0] lag_s2;

  pk_rank_sum u_lead_sum (
      .clk          (clk),
      .rst_n        (rst_n),
      .sum_clear    (rank_clear),
      .sum_ins_level(rank_lead_ins ? win_lead_ins_level : {PK_LVL_W{1'b0}}),
      .sum_rem_level(lead_rem_level),
      .sum_s1       (lead_s1),
      .sum_s2       (lead_s2)
  );

  pk_rank_sum u_lag_sum (
      .clk          (clk),
      .rst_n        (rst_n),
      .sum_clear    (rank_clear),
      .sum_ins_level(rank_lag_ins ? win_lag_ins_level : {PK_LVL_W{1'b0}}),
      .sum_rem_level(lag_rem_level),
      .sum_s1       (lag_s1),
      .sum_s2       (lag_s2)
  );

  // -------------------------------------------------------------------------
  // Slot context
  // -------------------------------------------------------------------------
  // Held from the slot beat until the next one, 8 cycles later.
  reg                 slot_lead_use;
  reg                 slot_lag_use;
  reg  [  PK_N_W-1:0] slot_n;
  reg  [PK_RNG_W-1:0] slot_cut_range;
  reg  [PK_LVL_W-1:0] slot_cut_level;
  reg                 slot_cut_first;
  reg                 slot_cut_last;

  wire [  PK_N_W-1:0] slot_half = {1'b0, csr_n[PK_N_W-1:1]};
  wire [  PK_N_W-1:0] slot_n_new = (win_lead_use & win_lag_use) ? csr_n : slot_half;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_lead_use  <= 1'b0;
      slot_lag_use   <= 1'b0;
      slot_n         <= {PK_N_W{1'b0}};
      slot_cut_range <= {PK_RNG_W{1'b0}};
      slot_cut_level <= {PK_LVL_W{1'b0}};
      slot_cut_first <= 1'b0;
      slot_cut_last  <= 1'b0;
    end else if (rank_slot) begin
      slot_lead_use  <= win_lead_use;
      slot_lag_use   <= win_lag_use;
      slot_n         <= slot_n_new;
      slot_cut_range <= win_cut_range;
      slot_cut_level <= win_cut_level;
      slot_cut_first <= win_cut_first;
      slot_cut_last  <= win_cut_last;
    end
  end

  // -------------------------------------------------------------------------
  // Merge read, cycles 1 to 8 after the slot beat
  // -------------------------------------------------------------------------
  // One-hot pointers mark the highest entry not yet walked in each sorter.
  // The sorters hold still for exactly these eight cycles, because the next
  // slot beat changes them at the end of the eighth.
  reg               rd_active;
  reg  [BEAT_W-1:0] rd_beat;
  reg  [BASE_W-1:0] rd_base;
  reg  [ K_MAX-1:0] rd_ptr_lead;
  reg  [ K_MAX-1:0] rd_ptr_lag;

  wire [ K_MAX-1:0] rd_ptr_top;
  wire [       1:0] rd_adv_lead;
  wire [       1:0] rd_adv_lag;

  genvar i;
  generate
    for (i = 0; i < K_MAX; i = i + 1) begin : g_top
      assign rd_ptr_top[i] = (slot_half == i + 1);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_active   <= 1'b0;
      rd_beat     <= {BEAT_W{1'b0}};
      rd_base     <= {BASE_W{1'b0}};
      rd_ptr_lead <= {K_MAX{1'b0}};
      rd_ptr_lag  <= {K_MAX{1'b0}};
    end else if (rank_slot) begin
      rd_active   <= 1'b1;
      rd_beat     <= {BEAT_W{1'b0}};
      rd_base     <= {2'b00, slot_n_new};
      rd_ptr_lead <= win_lead_use ? rd_ptr_top : {K_MAX{1'b0}};
      rd_ptr_lag  <= win_lag_use ? rd_ptr_top : {K_MAX{1'b0}};
    end else if (rd_active) begin
      rd_active   <= (rd_beat != LAST_BEAT);
      rd_beat     <= rd_beat + 1'b1;
      rd_base     <= rd_base - BASE_STEP;
      rd_ptr_lead <= rd_ptr_lead >> rd_adv_lead;
      rd_ptr_lag  <= rd_ptr_lag >> rd_adv_lag;
    end
  end

  // candidates c = 0..3 below each pointer
  reg [LANES*PK_LVL_W-1:0] cand_lead_level;
  reg [LANES-1:0] cand_lead_valid;
  reg [LANES*PK_LVL_W-1:0] cand_lag_level;
  reg [LANES-1:0] cand_lag_valid;
  integer c;
  integer k;

  always @* begin
    cand_lead_level = {(LANES * PK_LVL_W) {1'b0}};
    cand_lead_valid = {LANES{1'b0}};
    cand_lag_level  = {(LANES * PK_LVL_W) {1'b0}};
    cand_lag_valid  = {LANES{1'b0}};
    for (c = 0; c < LANES; c = c + 1) begin
      for (k = c; k < K_MAX; k = k + 1) begin
        cand_lead_level[c*PK_LVL_W+:PK_LVL_W] = cand_lead_level[c*PK_LVL_W+:PK_LVL_W] |
                    ({PK_LVL_W{rd_ptr_lead[k]}} & lead_level[(k-c)*PK_LVL_W+:PK_LVL_W]);
        cand_lead_valid[c] = cand_lead_valid[c] | (rd_ptr_lead[k] & lead_valid[k-c]);
        cand_lag_level[c*PK_LVL_W+:PK_LVL_W] = cand_lag_level[c*PK_LVL_W+:PK_LVL_W] |
                    ({PK_LVL_W{rd_ptr_lag[k]}} & lag_level[(k-c)*PK_LVL_W+:PK_LVL_W]);
        cand_lag_valid[c] = cand_lag_valid[c] | (rd_ptr_lag[k] & lag_valid[k-c]);
      end
    end
  end

  // Leading cells are always older than lagging cells, so a level tie
  // ranks the lagging cell higher. Empty candidates rank lowest.
  function above;
    input a_valid;
    input [PK_LVL_W-1:0] a_level;
    input g_valid;
    input [PK_LVL_W-1:0] g_level;
    begin
      above = a_valid & (~g_valid | (a_level > g_level));
    end
  endfunction

  // leading cells among the top m candidates, m = 1..4
  wire [2:0] rd_lead_in[0:LANES];
  wire [LANES*LANES-1:0] rd_above;

  generate
    genvar x;
    genvar y;
    for (x = 0; x < LANES; x = x + 1) begin : g_row
      for (y = 0; y < LANES; y = y + 1) begin : g_col
        if (x + y < LANES) begin : g_used
          assign rd_above[x*LANES+y] = above(
              cand_lead_valid[x],
              cand_lead_level[x*PK_LVL_W+:PK_LVL_W],
              cand_lag_valid[y],
              cand_lag_level[y*PK_LVL_W+:PK_LVL_W]
          );
        end else begin : g_unused
          assign rd_above[x*LANES+y] = 1'b0;
        end
      end
    end
  endgenerate

  assign rd_lead_in[0] = 3'd0;
  assign rd_lead_in[1] = {2'b00, rd_above[0*LANES+0]};
  assign rd_lead_in[2] = {2'b00, rd_above[0*LANES+1]} + {2'b00, rd_above[1*LANES+0]};
  assign rd_lead_in[3] = {2'b00, rd_above[0*LANES+2]} + {2'b00, rd_above[1*LANES+1]} +
                           {2'b00, rd_above[2*LANES+0]};
  assign rd_lead_in[4] = {2'b00, rd_above[0*LANES+3]} + {2'b00, rd_above[1*LANES+2]} +
                           {2'b00, rd_above[2*LANES+1]} + {2'b00, rd_above[3*LANES+0]};

  assign rd_adv_lead = rd_lead_in[STEP][1:0];
  assign rd_adv_lag = 2'd3 - rd_lead_in[STEP][1:0];

  // lane levels, merged position i from the top
  reg [LANES*PK_LVL_W-1:0] rd_level;
  reg [1:0] rd_lead_idx;
  reg [1:0] rd_lag_idx;

  always @* begin
    rd_level = {(LANES * PK_LVL_W) {1'b0}};
    rd_lead_idx = 2'd0;
    rd_lag_idx = 2'd0;
    for (c = 0; c < LANES; c = c + 1) begin
      rd_lead_idx = rd_lead_in[c][1:0];
      rd_lag_idx  = c[1:0] - rd_lead_in[c][1:0];
      if (rd_lead_in[c+1] != rd_lead_in[c]) begin
        rd_level[c*PK_LVL_W+:PK_LVL_W] = cand_lead_level[rd_lead_idx*PK_LVL_W+:PK_LVL_W];
      end else begin
        rd_level[c*PK_LVL_W+:PK_LVL_W] = cand_lag_level[rd_lag_idx*PK_LVL_W+:PK_LVL_W];
      end
    end
  end

  // -------------------------------------------------------------------------
  // Walk pipeline
  // -------------------------------------------------------------------------
  // s1: lane levels, s2 and s3: squares in flight, s4: suffix sums,
  // then the output register subtracts them from the totals.
  reg                        walk_valid_s1;
  reg                        walk_first_s1;
  reg                        walk_last_s1;
  reg  [         BASE_W-1:0] walk_base_s1;
  reg  [ LANES*PK_LVL_W-1:0] walk_level_s1;
  reg                        walk_valid_s2;
  reg                        walk_first_s2;
  reg                        walk_last_s2;
  reg  [         BASE_W-1:0] walk_base_s2;
  reg  [ LANES*PK_LVL_W-1:0] walk_level_s2;
  reg                        walk_valid_s3;
  reg                        walk_first_s3;
  reg                        walk_last_s3;
  reg  [         BASE_W-1:0] walk_base_s3;
  reg  [ LANES*PK_LVL_W-1:0] walk_level_s3;
  reg                        walk_valid_s4;
  reg                        walk_first_s4;
  reg                        walk_last_s4;
  reg  [         BASE_W-1:0] walk_base_s4;
  reg  [ LANES*PK_LVL_W-1:0] walk_level_s4;
  reg  [LANES*PK_SUM1_W-1:0] walk_u1_s4;
  reg  [LANES*PK_SUM2_W-1:0] walk_u2_s4;
  wire [      STEP*SQ_W-1:0] walk_sq_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_valid_s1 <= 1'b0;
      walk_first_s1 <= 1'b0;
      walk_last_s1  <= 1'b0;
      walk_base_s1  <= {BASE_W{1'b0}};
      walk_level_s1 <= {(LANES * PK_LVL_W) {1'b0}};
      walk_valid_s2 <= 1'b0;
      walk_first_s2 <= 1'b0;
      walk_last_s2  <= 1'b0;
      walk_base_s2  <= {BASE_W{1'b0}};
      walk_level_s2 <= {(LANES * PK_LVL_W) {1'b0}};
      walk_valid_s3 <= 1'b0;
      walk_first_s3 <= 1'b0;
      walk_last_s3  <= 1'b0;
      walk_base_s3  <= {BASE_W{1'b0}};
      walk_level_s3 <= {(LANES * PK_LVL_W) {1'b0}};
    end else begin
      walk_valid_s1 <= rd_active;
      walk_first_s1 <= rd_active & (rd_beat == {BEAT_W{1'b0}});
      walk_last_s1  <= rd_active & (rd_beat == LAST_BEAT);
      walk_base_s1  <= rd_base;
      walk_level_s1 <= rd_level;
      walk_valid_s2 <= walk_valid_s1;
      walk_first_s2 <= walk_first_s1;
      walk_last_s2  <= walk_last_s1;
      walk_base_s2  <= walk_base_s1;
      walk_level_s2 <= walk_level_s1;
      walk_valid_s3 <= walk_valid_s2;
      walk_first_s3 <= walk_first_s2;
      walk_last_s3  <= walk_last_s2;
      walk_base_s3  <= walk_base_s2;
      walk_level_s3 <= walk_level_s2;
    end
  end

  // squares of the three lanes that leave the walk each beat
  generate
    for (i = 0; i < STEP; i = i + 1) begin : g_square
      pk_mul2 #(
          .A_W(PK_LVL_W),
          .B_W(PK_LVL_W)
      ) u_square (
          .clk  (clk),
          .rst_n(rst_n),
          .a    (walk_level_s1[i*PK_LVL_W+:PK_LVL_W]),
          .b    (walk_level_s1[i*PK_LVL_W+:PK_LVL_W]),
          .p    (walk_sq_s3[i*SQ_W+:SQ_W])
      );
    end
  endgenerate

  // suffix sums of the ranks above each lane
  reg [PK_SUM1_W-1:0] walk_u1;
  reg [PK_SUM2_W-1:0] walk_u2;
  reg [LANES*PK_SUM1_W-1:0] walk_u1_lane;
  reg [LANES*PK_SUM2_W-1:0] walk_u2_lane;

  always @* begin
    walk_u1_lane[0+:PK_SUM1_W] = walk_first_s3 ? {PK_SUM1_W{1'b0}} : walk_u1;
    walk_u2_lane[0+:PK_SUM2_W] = walk_first_s3 ? {PK_SUM2_W{1'b0}} : walk_u2;
    for (c = 1; c < LANES; c = c + 1) begin
      walk_u1_lane[c*PK_SUM1_W+:PK_SUM1_W] = walk_u1_lane[(c-1)*PK_SUM1_W+:PK_SUM1_W] +
                {{(PK_SUM1_W - PK_LVL_W) {1'b0}}, walk_level_s3[(c-1)*PK_LVL_W+:PK_LVL_W]};
      walk_u2_lane[c*PK_SUM2_W+:PK_SUM2_W] = walk_u2_lane[(c-1)*PK_SUM2_W+:PK_SUM2_W] +
                {{(PK_SUM2_W - SQ_W) {1'b0}}, walk_sq_s3[(c-1)*SQ_W+:SQ_W]};
    end
  end

  // window totals, loaded once per slot for the whole walk
  reg [PK_SUM1_W-1:0] walk_t1;
  reg [PK_SUM2_W-1:0] walk_t2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_u1       <= {PK_SUM1_W{1'b0}};
      walk_u2       <= {PK_SUM2_W{1'b0}};
      walk_t1       <= {PK_SUM1_W{1'b0}};
      walk_t2       <= {PK_SUM2_W{1'b0}};
      walk_valid_s4 <= 1'b0;
      walk_first_s4 <= 1'b0;
      walk_last_s4  <= 1'b0;
      walk_base_s4  <= {BASE_W{1'b0}};
      walk_level_s4 <= {(LANES * PK_LVL_W) {1'b0}};
      walk_u1_s4    <= {(LANES * PK_SUM1_W) {1'b0}};
      walk_u2_s4    <= {(LANES * PK_SUM2_W) {1'b0}};
    end else begin
      walk_u1 <= walk_u1_lane[(LANES-1)*PK_SUM1_W+:PK_SUM1_W];
      walk_u2 <= walk_u2_lane[(LANES-1)*PK_SUM2_W+:PK_SUM2_W];
      if (walk_first_s3) begin
        walk_t1 <= (slot_lead_use ? lead_s1 : {PK_SUM1_W{1'b0}}) +
                           (slot_lag_use ? lag_s1 : {PK_SUM1_W{1'b0}});
        walk_t2 <= (slot_lead_use ? lead_s2 : {PK_SUM2_W{1'b0}}) +
                           (slot_lag_use ? lag_s2 : {PK_SUM2_W{1'b0}});
      end
      walk_valid_s4 <= walk_valid_s3;
      walk_first_s4 <= walk_first_s3;
      walk_last_s4  <= walk_last_s3;
      walk_base_s4  <= walk_base_s3;
      walk_level_s4 <= walk_level_s3;
      walk_u1_s4    <= walk_u1_lane;
      walk_u2_s4    <= walk_u2_lane;
    end
  end

  // -------------------------------------------------------------------------
  // Walk output
  // -------------------------------------------------------------------------
  reg [LANES-1:0] out_lane_valid;
  reg [LANES*PK_N_W-1:0] out_rank;
  reg [LANES*PK_SUM1_W-1:0] out_s1;
  reg [LANES*PK_SUM2_W-1:0] out_s2;
  reg [BASE_W-1:0] out_j;

  always @* begin
    out_lane_valid = {LANES{1'b0}};
    out_rank = {(LANES * PK_N_W) {1'b0}};
    out_j = {BASE_W{1'b0}};
    for (c = 0; c < LANES; c = c + 1) begin
      out_j = walk_base_s4 - c[BASE_W-1:0];
      out_lane_valid[c] = ~out_j[BASE_W-1] & (out_j != {BASE_W{1'b0}});
      out_rank[c*PK_N_W+:PK_N_W] = out_lane_valid[c] ? out_j[PK_N_W-1:0] : {PK_N_W{1'b0}};
      out_s1[c*PK_SUM1_W+:PK_SUM1_W] = walk_t1 - walk_u1_s4[c*PK_SUM1_W+:PK_SUM1_W];
      out_s2[c*PK_SUM2_W+:PK_SUM2_W] = walk_t2 - walk_u2_s4[c*PK_SUM2_W+:PK_SUM2_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rank_walk_valid      <= 1'b0;
      rank_walk_first      <= 1'b0;
      rank_walk_last       <= 1'b0;
      rank_walk_lane_valid <= {LANES{1'b0}};
      rank_walk_rank       <= {(LANES * PK_N_W) {1'b0}};
      rank_walk_level      <= {(LANES * PK_LVL_W) {1'b0}};
      rank_walk_s1         <= {(LANES * PK_SUM1_W) {1'b0}};
      rank_walk_s2         <= {(LANES * PK_SUM2_W) {1'b0}};
    end else begin
      rank_walk_valid      <= walk_valid_s4;
      rank_walk_first      <= walk_first_s4;
      rank_walk_last       <= walk_last_s4;
      rank_walk_lane_valid <= walk_valid_s4 ? out_lane_valid : {LANES{1'b0}};
      rank_walk_rank       <= out_rank;
      rank_walk_level      <= walk_level_s4;
      rank_walk_s1         <= out_s1;
      rank_walk_s2         <= out_s2;
    end
  end

  // -------------------------------------------------------------------------
  // Per-slot outputs, loaded with the first walk beat
  // -------------------------------------------------------------------------
  wire [PK_LVL_W-1:0] x1_lead = lead_level[0+:PK_LVL_W];
  wire [PK_LVL_W-1:0] x1_lag = lag_level[0+:PK_LVL_W];
  wire [PK_LVL_W-1:0] x1_both = (x1_lead <= x1_lag) ? x1_lead : x1_lag;
  wire [PK_LVL_W-1:0] x1_new = ~slot_lag_use ? x1_lead : ~slot_lead_use ? x1_lag : x1_both;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rank_n          <= {PK_N_W{1'b0}};
      rank_t1         <= {PK_SUM1_W{1'b0}};
      rank_t2         <= {PK_SUM2_W{1'b0}};
      rank_sum_lead   <= {PK_SUM1_W{1'b0}};
      rank_sum_lag    <= {PK_SUM1_W{1'b0}};
      rank_x1         <= {PK_LVL_W{1'b0}};
      rank_cut_range  <= {PK_RNG_W{1'b0}};
      rank_cut_level  <= {PK_LVL_W{1'b0}};
      rank_cut_first  <= 1'b0;
      rank_cut_last   <= 1'b0;
      rank_lead_use   <= 1'b0;
      rank_lag_use    <= 1'b0;
      rank_lead_level <= {(K_MAX * PK_LVL_W) {1'b0}};
      rank_lead_valid <= {K_MAX{1'b0}};
      rank_lag_level  <= {(K_MAX * PK_LVL_W) {1'b0}};
      rank_lag_valid  <= {K_MAX{1'b0}};
    end else if (walk_first_s4) begin
      rank_n          <= slot_n;
      rank_t1         <= walk_t1;
      rank_t2         <= walk_t2;
      rank_sum_lead   <= lead_s1;
      rank_sum_lag    <= lag_s1;
      rank_x1         <= x1_new;
      rank_cut_range  <= slot_cut_range;
      rank_cut_level  <= slot_cut_level;
      rank_cut_first  <= slot_cut_first;
      rank_cut_last   <= slot_cut_last;
      rank_lead_use   <= slot_lead_use;
      rank_lag_use    <= slot_lag_use;
      rank_lead_level <= lead_level;
      rank_lead_valid <= lead_valid;
      rank_lag_level  <= lag_level;
      rank_lag_valid  <= lag_valid;
    end
  end

endmodule
