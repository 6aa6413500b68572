// =============================================================================
// pk_rank_formal.sv : pk_rank proof harness at WIN_MAX = 8
// =============================================================================

module pk_rank_formal (
    input logic        clk,
    input logic        rst_n,
    input logic        win_upd_valid,
    input logic        win_upd_clear,
    input logic        win_upd_slot,
    input logic        win_lead_ins,
    input logic [15:0] win_lead_ins_level,
    input logic [11:0] win_lead_ins_range,
    input logic        win_lead_rem,
    input logic        win_lag_ins,
    input logic [15:0] win_lag_ins_level,
    input logic [11:0] win_lag_ins_range,
    input logic        win_lag_rem,
    input logic [11:0] win_cut_range,
    input logic [15:0] win_cut_level,
    input logic        win_cut_first,
    input logic        win_cut_last,
    input logic        win_lead_use,
    input logic        win_lag_use
);

    // The shared definitions cover every unit, so most are unused here.
    /* verilator lint_off UNUSEDPARAM */
    `include "pk_defs.vh"
    /* verilator lint_on UNUSEDPARAM */

    localparam int WIN_MAX = 8;
    localparam int K_MAX = WIN_MAX / 2;
    localparam int TAG_W = $clog2(K_MAX + 1);
    localparam int HIST = PK_RANK_LAT + PK_SLOT;

    // -------------------------------------------------------------------------
    // Device
    // -------------------------------------------------------------------------
    logic                    rank_walk_valid;
    logic                    rank_walk_first;
    logic                    rank_walk_last;
    logic [3:0]              rank_walk_lane_valid;
    logic [4*6-1:0]          rank_walk_rank;
    logic [4*16-1:0]         rank_walk_level;
    logic [4*21-1:0]         rank_walk_s1;
    logic [4*36-1:0]         rank_walk_s2;
    logic [5:0]              rank_n;
    logic [20:0]             rank_t1;
    logic [35:0]             rank_t2;
    logic [20:0]             rank_sum_lead;
    logic [20:0]             rank_sum_lag;
    logic [15:0]             rank_x1;
    logic [11:0]             rank_cut_range;
    logic [15:0]             rank_cut_level;
    logic                    rank_cut_first;
    logic                    rank_cut_last;
    logic                    rank_lead_use;
    logic                    rank_lag_use;
    logic [K_MAX*16-1:0]     rank_lead_level;
    logic [K_MAX-1:0]        rank_lead_valid;
    logic [K_MAX*16-1:0]     rank_lag_level;
    logic [K_MAX-1:0]        rank_lag_valid;

    pk_rank #(
        .WIN_MAX (WIN_MAX)
    ) u_rank (
        .clk                  (clk),
        .rst_n                (rst_n),
        .csr_n                (6'd8),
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
        .win_cut_range        (win_cut_range),
        .win_cut_level        (win_cut_level),
        .win_cut_first        (win_cut_first),
        .win_cut_last         (win_cut_last),
        .win_lead_use         (win_lead_use),
        .win_lag_use          (win_lag_use),
        .rank_walk_valid      (rank_walk_valid),
        .rank_walk_first      (rank_walk_first),
        .rank_walk_last       (rank_walk_last),
        .rank_walk_lane_valid (rank_walk_lane_valid),
        .rank_walk_rank       (rank_walk_rank),
        .rank_walk_level      (rank_walk_level),
        .rank_walk_s1         (rank_walk_s1),
        .rank_walk_s2         (rank_walk_s2),
        .rank_n               (rank_n),
        .rank_t1              (rank_t1),
        .rank_t2              (rank_t2),
        .rank_sum_lead        (rank_sum_lead),
        .rank_sum_lag         (rank_sum_lag),
        .rank_x1              (rank_x1),
        .rank_cut_range       (rank_cut_range),
        .rank_cut_level       (rank_cut_level),
        .rank_cut_first       (rank_cut_first),
        .rank_cut_last        (rank_cut_last),
        .rank_lead_use        (rank_lead_use),
        .rank_lag_use         (rank_lag_use),
        .rank_lead_level      (rank_lead_level),
        .rank_lead_valid      (rank_lead_valid),
        .rank_lag_level       (rank_lag_level),
        .rank_lag_valid       (rank_lag_valid)
    );

    // -------------------------------------------------------------------------
    // Reset once at the start, then run free
    // -------------------------------------------------------------------------
    logic started = 1'b0;

    always @(posedge clk) started <= 1'b1;

    always @* begin
        if (!started) assume (!rst_n);
        else assume (rst_n);
    end

    // -------------------------------------------------------------------------
    // Beat decode and slot spacing
    // -------------------------------------------------------------------------
    wire f_clear = win_upd_valid & win_upd_clear;
    wire f_step = win_upd_valid & ~win_upd_clear;
    wire f_slot = f_step & win_upd_slot;

    logic [HIST-1:0] slot_hist = '0;

    always @(posedge clk) slot_hist <= {slot_hist[HIST-2:0], f_slot & rst_n};

    // no beat in the seven cycles after a slot beat
    always @* begin
        if (|slot_hist[PK_SLOT-2:0]) assume (!win_upd_valid);
    end

    // -------------------------------------------------------------------------
    // Sorters against their arrival-order shadows
    // -------------------------------------------------------------------------
    pk_sorter_shadow #(
        .DEPTH (K_MAX),
        .TAG_W (TAG_W)
    ) u_lead_shadow (
        .clk       (clk),
        .rst_n     (rst_n),
        .started   (started),
        .clear     (f_clear),
        .ins       (f_step & win_lead_ins),
        .ins_level (win_lead_ins_level),
        .ins_range (win_lead_ins_range),
        .rem       (f_step & win_lead_rem),
        .ent_valid (u_rank.u_lead.ent_valid),
        .ent_level (u_rank.u_lead.ent_level),
        .ent_range (u_rank.u_lead.ent_range),
        .ent_tag   (u_rank.u_lead.ent_tag),
        .ent_head  (u_rank.u_lead.ent_head),
        .ent_tail  (u_rank.u_lead.ent_tail)
    );

    pk_sorter_shadow #(
        .DEPTH (K_MAX),
        .TAG_W (TAG_W)
    ) u_lag_shadow (
        .clk       (clk),
        .rst_n     (rst_n),
        .started   (started),
        .clear     (f_clear),
        .ins       (f_step & win_lag_ins),
        .ins_level (win_lag_ins_level),
        .ins_range (win_lag_ins_range),
        .rem       (f_step & win_lag_rem),
        .ent_valid (u_rank.u_lag.ent_valid),
        .ent_level (u_rank.u_lag.ent_level),
        .ent_range (u_rank.u_lag.ent_range),
        .ent_tag   (u_rank.u_lag.ent_tag),
        .ent_head  (u_rank.u_lag.ent_head),
        .ent_tail  (u_rank.u_lag.ent_tail)
    );

    // -------------------------------------------------------------------------
    // Walk: exactly eight beats, PK_RANK_LAT cycles after each slot beat
    // -------------------------------------------------------------------------
    always @(posedge clk) begin
        if (started && rst_n) begin
            assert (rank_walk_first == slot_hist[PK_RANK_LAT-1]);
            assert (rank_walk_last == slot_hist[PK_RANK_LAT+PK_SLOT-2]);
            assert (rank_walk_valid == |slot_hist[PK_RANK_LAT+PK_SLOT-2:PK_RANK_LAT-1]);
        end
    end

    // Helper invariants for induction: slot beats stay 8 cycles apart, and
    // every walk stage holds the beat of one slot at a fixed age.
    always @(posedge clk) begin
        if (started && rst_n) begin
            for (int i = 0; i < HIST; i++) begin
                for (int j = i + 1; j < HIST && j < i + PK_SLOT; j++) begin
                    assert (!(slot_hist[i] && slot_hist[j]));
                end
            end
            assert (u_rank.rd_active == |slot_hist[PK_SLOT-1:0]);
            for (int i = 0; i < PK_SLOT; i++) begin
                assert (!slot_hist[i] || u_rank.rd_beat == i);
            end
            assert (u_rank.walk_valid_s1 == |slot_hist[PK_SLOT:1]);
            assert (u_rank.walk_first_s1 == slot_hist[1]);
            assert (u_rank.walk_last_s1 == slot_hist[PK_SLOT]);
            assert (u_rank.walk_valid_s2 == |slot_hist[PK_SLOT+1:2]);
            assert (u_rank.walk_first_s2 == slot_hist[2]);
            assert (u_rank.walk_last_s2 == slot_hist[PK_SLOT+1]);
            assert (u_rank.walk_valid_s3 == |slot_hist[PK_SLOT+2:3]);
            assert (u_rank.walk_first_s3 == slot_hist[3]);
            assert (u_rank.walk_last_s3 == slot_hist[PK_SLOT+2]);
            assert (u_rank.walk_valid_s4 == |slot_hist[PK_SLOT+3:4]);
            assert (u_rank.walk_first_s4 == slot_hist[4]);
            assert (u_rank.walk_last_s4 == slot_hist[PK_SLOT+3]);
        end
    end

endmodule
