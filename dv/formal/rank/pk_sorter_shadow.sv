// =============================================================================
// pk_sorter_shadow.sv : arrival-order shadow and sorter proof obligations
// =============================================================================

module pk_sorter_shadow #(
    parameter int DEPTH = 4,
    parameter int TAG_W = 3
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   started,
    input logic                   clear,
    input logic                   ins,
    input logic [15:0]            ins_level,
    input logic [11:0]            ins_range,
    input logic                   rem,
    input logic [DEPTH-1:0]       ent_valid,
    input logic [DEPTH*16-1:0]    ent_level,
    input logic [DEPTH*12-1:0]    ent_range,
    input logic [DEPTH*TAG_W-1:0] ent_tag,
    input logic [TAG_W-1:0]       ent_head,
    input logic [TAG_W-1:0]       ent_tail
);

    localparam int KEY_W = 28;
    localparam int OCC_W = $clog2(DEPTH + 1);

    // -------------------------------------------------------------------------
    // Cells in arrival order, oldest at position 0
    // -------------------------------------------------------------------------
    logic [DEPTH-1:0][KEY_W-1:0] fifo_key;
    logic [OCC_W-1:0] occ = '0;
    logic [11:0]      last_range = '0;

    wire  [OCC_W-1:0] occ_mid = occ - {{(OCC_W - 1) {1'b0}}, rem};

    // sequencer rules: removals find a cell, inserts find room, ranges rise
    always @* begin
        if (started) begin
            assume (!(rem && occ == 0));
            assume (!(ins && !rem && occ == DEPTH));
            assume (!(ins && occ_mid != 0 && ins_range <= last_range));
        end
    end

    always @(posedge clk) begin
        if (!rst_n || clear) begin
            occ <= '0;
        end else begin
            for (int i = 0; i < DEPTH; i++) begin
                logic [KEY_W-1:0] moved;
                moved = (rem && i + 1 < DEPTH) ? fifo_key[i+1] : fifo_key[i];
                fifo_key[i] <= (ins && i == occ_mid) ? {ins_level, ins_range} : moved;
            end
            occ <= occ_mid + {{(OCC_W - 1) {1'b0}}, ins};
            if (ins) last_range <= ins_range;
        end
    end

    // -------------------------------------------------------------------------
    // Obligations
    // -------------------------------------------------------------------------
    function automatic logic [KEY_W-1:0] key_of(int i);
        return {ent_level[i*16+:16], ent_range[i*12+:12]};
    endfunction

    function automatic logic [TAG_W-1:0] age_of(int i);
        return ent_tag[i*TAG_W+:TAG_W] - ent_head;
    endfunction

    logic [OCC_W-1:0] count;

    always @* begin
        count = '0;
        for (int i = 0; i < DEPTH; i++) count = count + ent_valid[i];
    end

    always @(posedge clk) begin
        if (started && rst_n) begin
            // sorted by key, valid entries first
            for (int i = 0; i + 1 < DEPTH; i++) begin
                assert (!ent_valid[i+1] || (ent_valid[i] && key_of(i) < key_of(i + 1)));
            end

            // Every valid entry is the cell at its own arrival position, no two
            // entries share a position, and the counts agree, so the sorter
            // holds exactly the cells inserted and not yet removed.
            assert (count == occ);
            for (int i = 0; i < DEPTH; i++) begin
                assert (!ent_valid[i] || (age_of(i) < occ && key_of(i) == fifo_key[age_of(i)]));
                for (int j = i + 1; j < DEPTH; j++) begin
                    assert (!(ent_valid[i] && ent_valid[j]) || age_of(i) != age_of(j));
                end
            end

            // helper invariants for induction
            assert (ent_tail - ent_head == occ);
            for (int p = 0; p < DEPTH; p++) begin
                assert (p >= occ || fifo_key[p][11:0] <= last_range);
                if (p + 1 < DEPTH) begin
                    assert (p + 1 >= occ || fifo_key[p][11:0] < fifo_key[p+1][11:0]);
                end
            end
        end
    end

endmodule
