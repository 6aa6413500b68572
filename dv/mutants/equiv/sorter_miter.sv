// =============================================================================
// sorter_miter.sv : sorter against a mutant copy on valid entries
// =============================================================================

module sorter_miter (
    input logic        clk,
    input logic        rst_n,
    input logic        srt_clear,
    input logic        srt_ins,
    input logic [15:0] srt_ins_level,
    input logic [11:0] srt_ins_range,
    input logic        srt_rem
);

    localparam int DEPTH = 4;

    logic [15:0]       gold_rem_level;
    logic [15:0]       gate_rem_level;
    logic [DEPTH*16-1:0] gold_level;
    logic [DEPTH*16-1:0] gate_level;
    logic [DEPTH-1:0]  gold_valid;
    logic [DEPTH-1:0]  gate_valid;

    pk_sorter #(
        .DEPTH(DEPTH)
    ) u_gold (
        .clk          (clk),
        .rst_n        (rst_n),
        .srt_clear    (srt_clear),
        .srt_ins      (srt_ins),
        .srt_ins_level(srt_ins_level),
        .srt_ins_range(srt_ins_range),
        .srt_rem      (srt_rem),
        .srt_rem_level(gold_rem_level),
        .srt_level    (gold_level),
        .srt_valid    (gold_valid)
    );

    pk_sorter_gate #(
        .DEPTH(DEPTH)
    ) u_gate (
        .clk          (clk),
        .rst_n        (rst_n),
        .srt_clear    (srt_clear),
        .srt_ins      (srt_ins),
        .srt_ins_level(srt_ins_level),
        .srt_ins_range(srt_ins_range),
        .srt_rem      (srt_rem),
        .srt_rem_level(gate_rem_level),
        .srt_level    (gate_level),
        .srt_valid    (gate_valid)
    );

    // cells arrive in range order within a sweep, as the sequencer sends them
    logic [12:0] next_range;
    logic        init_done = 1'b0;

    always_ff @(posedge clk) begin
        init_done <= 1'b1;
        if (!rst_n || srt_clear) begin
            next_range <= '0;
        end else if (srt_ins) begin
            next_range <= {1'b0, srt_ins_range} + 13'd1;
        end
    end

    always_comb begin
        if (!init_done) assume (!rst_n);
        assume (!(srt_clear && (srt_ins || srt_rem)));
        if (srt_ins) assume ({1'b0, srt_ins_range} >= next_range);
    end

    // both copies agree on every valid entry, and every valid entry is older
    always_comb begin
        if (init_done && rst_n) begin
            assert (gold_valid == gate_valid);
            assert (gold_rem_level == gate_rem_level);
            assert (u_gold.ent_range == u_gate.ent_range);
            assert (u_gold.ent_tag == u_gate.ent_tag);
            assert (u_gold.ent_head == u_gate.ent_head);
            assert (u_gold.ent_tail == u_gate.ent_tail);
            for (int e = 0; e < DEPTH; e++) begin
                if (gold_valid[e]) begin
                    assert (gold_level[e*16+:16] == gate_level[e*16+:16]);
                    assert ({1'b0, u_gold.ent_range[e*12+:12]} < next_range);
                end
            end
        end
    end

endmodule
