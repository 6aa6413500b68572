// =============================================================================
// pk_rank_chk.sv : sorter and walk assertions for pk_rank
// =============================================================================

module pk_rank_chk #(
    parameter int WIN_MAX = 48
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          win_upd_valid,
    input logic                          win_upd_clear,
    input logic                          win_upd_slot,
    input logic                          win_lead_ins,
    input logic [15:0]                   win_lead_ins_level,
    input logic [11:0]                   win_lead_ins_range,
    input logic                          win_lead_rem,
    input logic                          win_lag_ins,
    input logic [15:0]                   win_lag_ins_level,
    input logic [11:0]                   win_lag_ins_range,
    input logic                          win_lag_rem,
    input logic                          rank_walk_valid,
    input logic                          rank_walk_first,
    input logic                          rank_walk_last,
    input logic [3:0]                    rank_walk_lane_valid,
    input logic [4*6-1:0]                rank_walk_rank,
    input logic [4*16-1:0]               rank_walk_level,
    input logic [WIN_MAX/2-1:0]          lead_valid,
    input logic [WIN_MAX/2*16-1:0]       lead_level,
    input logic [WIN_MAX/2*12-1:0]       lead_range,
    input logic [WIN_MAX/2-1:0]          lag_valid,
    input logic [WIN_MAX/2*16-1:0]       lag_level,
    input logic [WIN_MAX/2*12-1:0]       lag_range
);

    // The shared definitions cover every unit, so most are unused here.
    /* verilator lint_off UNUSEDPARAM */
    `include "pk_defs.vh"
    /* verilator lint_on UNUSEDPARAM */

    localparam int K_MAX = WIN_MAX / 2;
    localparam int LANES = 4;

    // -------------------------------------------------------------------------
    // Beat decode
    // -------------------------------------------------------------------------
    wire chk_clear = win_upd_valid & win_upd_clear;
    wire chk_step = win_upd_valid & ~win_upd_clear;
    wire chk_slot = chk_step & win_upd_slot;

    // -------------------------------------------------------------------------
    // Sorted order, valid entries first
    // -------------------------------------------------------------------------
    function automatic bit sorted_ok(logic [K_MAX-1:0] valid, logic [K_MAX*16-1:0] level,
                                     logic [K_MAX*12-1:0] range);
        for (int i = 0; i + 1 < K_MAX; i++) begin
            if (valid[i+1]) begin
                if (!valid[i]) return 1'b0;
                if ({level[i*16+:16], range[i*12+:12]} >= {level[(i+1)*16+:16], range[(i+1)*12+:12]})
                    return 1'b0;
            end
        end
        return 1'b1;
    endfunction

    a_lead_sorted :
    assert property (@(posedge clk) disable iff (!rst_n) sorted_ok(lead_valid, lead_level, lead_range));
    a_lag_sorted :
    assert property (@(posedge clk) disable iff (!rst_n) sorted_ok(lag_valid, lag_level, lag_range));

    // -------------------------------------------------------------------------
    // Multiset, inserted minus removed in arrival order
    // -------------------------------------------------------------------------
    int lead_shadow[$];
    int lag_shadow[$];
    bit lead_match = 1'b1;
    bit lag_match = 1'b1;
    bit lead_legal = 1'b1;
    bit lag_legal = 1'b1;

    function automatic bit same_cells(int shadow[$], logic [K_MAX-1:0] valid,
                                      logic [K_MAX*16-1:0] level, logic [K_MAX*12-1:0] range);
        int sorted[$];
        int count = 0;
        foreach (shadow[i]) sorted.push_back(shadow[i]);
        sorted.sort();
        for (int i = 0; i < K_MAX; i++) begin
            if (valid[i]) begin
                if (count >= sorted.size()) return 1'b0;
                if (sorted[count] != int'({level[i*16+:16], range[i*12+:12]})) return 1'b0;
                count++;
            end
        end
        return count == sorted.size();
    endfunction

    // Compare before the beat of this edge lands, then apply the beat.
    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            lead_shadow.delete();
            lag_shadow.delete();
            lead_match <= 1'b1;
            lag_match  <= 1'b1;
            lead_legal <= 1'b1;
            lag_legal  <= 1'b1;
        end else begin
            lead_match <= same_cells(lead_shadow, lead_valid, lead_level, lead_range);
            lag_match  <= same_cells(lag_shadow, lag_valid, lag_level, lag_range);
            lead_legal <= !(chk_step && ((win_lead_rem && lead_shadow.size() == 0) ||
                            (win_lead_ins && !win_lead_rem && lead_shadow.size() == K_MAX)));
            lag_legal  <= !(chk_step && ((win_lag_rem && lag_shadow.size() == 0) ||
                            (win_lag_ins && !win_lag_rem && lag_shadow.size() == K_MAX)));
            if (chk_clear) begin
                lead_shadow.delete();
                lag_shadow.delete();
            end else if (chk_step) begin
                if (win_lead_rem && lead_shadow.size() > 0) void'(lead_shadow.pop_front());
                if (win_lead_ins) lead_shadow.push_back(int'({win_lead_ins_level, win_lead_ins_range}));
                if (win_lag_rem && lag_shadow.size() > 0) void'(lag_shadow.pop_front());
                if (win_lag_ins) lag_shadow.push_back(int'({win_lag_ins_level, win_lag_ins_range}));
            end
        end
    end

    a_lead_cells : assert property (@(posedge clk) disable iff (!rst_n) lead_match);
    a_lag_cells : assert property (@(posedge clk) disable iff (!rst_n) lag_match);
    a_lead_legal : assert property (@(posedge clk) disable iff (!rst_n) lead_legal);
    a_lag_legal : assert property (@(posedge clk) disable iff (!rst_n) lag_legal);

    // -------------------------------------------------------------------------
    // Slot spacing, so the walk reads settled sorters
    // -------------------------------------------------------------------------
    a_slot_quiet :
    assert property (@(posedge clk) disable iff (!rst_n) chk_slot |=> !win_upd_valid [* PK_SLOT - 1]);

    // -------------------------------------------------------------------------
    // Walk: eight beats at a fixed distance from each slot beat
    // -------------------------------------------------------------------------
    a_walk_follows_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        chk_slot |-> ##PK_RANK_LAT (rank_walk_valid && rank_walk_first && !rank_walk_last)
                     ##1 (rank_walk_valid && !rank_walk_first && !rank_walk_last) [* PK_SLOT - 2]
                     ##1 (rank_walk_valid && !rank_walk_first && rank_walk_last));

    a_walk_from_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        rank_walk_first |-> $past(chk_slot, PK_RANK_LAT));

    a_walk_continues :
    assert property (@(posedge clk) disable iff (!rst_n)
        rank_walk_valid && !rank_walk_first |-> $past(rank_walk_valid) && !$past(rank_walk_last));

    // -------------------------------------------------------------------------
    // Walk ranks descend, one per lane, lane 3 repeated as the next lane 0
    // -------------------------------------------------------------------------
    function automatic bit lanes_descend(logic [3:0] lane_valid, logic [4*6-1:0] rank,
                                         logic [4*16-1:0] level);
        for (int i = 0; i + 1 < LANES; i++) begin
            if (lane_valid[i+1]) begin
                if (!lane_valid[i]) return 1'b0;
                if (rank[(i+1)*6+:6] + 6'd1 != rank[i*6+:6]) return 1'b0;
                if (level[(i+1)*16+:16] > level[i*16+:16]) return 1'b0;
            end
        end
        return 1'b1;
    endfunction

    a_walk_descends :
    assert property (@(posedge clk) disable iff (!rst_n)
        rank_walk_valid |-> lanes_descend(rank_walk_lane_valid, rank_walk_rank, rank_walk_level));

    a_walk_overlap :
    assert property (@(posedge clk) disable iff (!rst_n)
        rank_walk_valid && !rank_walk_first && rank_walk_lane_valid[0] |->
            $past(rank_walk_lane_valid[3]) && rank_walk_rank[5:0] == $past(rank_walk_rank[23:18]) &&
            rank_walk_level[15:0] == $past(rank_walk_level[63:48]));

    a_walk_ends :
    assert property (@(posedge clk) disable iff (!rst_n)
        rank_walk_valid && !rank_walk_first && !rank_walk_lane_valid[0] |->
            !$past(rank_walk_lane_valid[3]));

endmodule

bind pk_rank pk_rank_chk #(
    .WIN_MAX (WIN_MAX)
) u_pk_rank_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .win_upd_valid        (win_upd_valid),
    .win_upd_clear        (win_upd_clear),
    .win_upd_slot         (win_upd_slot),
    .win_lead_ins         (win_lead_ins),
    .win_lead_ins_level   (win_lead_ins_level),
    .win_lead_ins_range   (win_lead_ins_range),
    .win_lead_rem         (win_lead_rem),
    .win_lag_ins          (win_lag_ins),
    .win_lag_ins_level    (win_lag_ins_level),
    .win_lag_ins_range    (win_lag_ins_range),
    .win_lag_rem          (win_lag_rem),
    .rank_walk_valid      (rank_walk_valid),
    .rank_walk_first      (rank_walk_first),
    .rank_walk_last       (rank_walk_last),
    .rank_walk_lane_valid (rank_walk_lane_valid),
    .rank_walk_rank       (rank_walk_rank),
    .rank_walk_level      (rank_walk_level),
    .lead_valid           (u_lead.ent_valid),
    .lead_level           (u_lead.ent_level),
    .lead_range           (u_lead.ent_range),
    .lag_valid            (u_lag.ent_valid),
    .lag_level            (u_lag.ent_level),
    .lag_range            (u_lag.ent_range)
);
