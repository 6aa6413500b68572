// =============================================================================
// tb_pk_rank.sv : pk_rank unit testbench with a queue model
// =============================================================================

module tb;

    // The shared definitions cover every unit, so most are unused here.
    /* verilator lint_off UNUSEDPARAM */
    `include "pk_defs.vh"
    /* verilator lint_on UNUSEDPARAM */

    // -------------------------------------------------------------------------
    // Sizes
    // -------------------------------------------------------------------------
    localparam int WIN_MAX = 48;
    localparam int K_MAX = WIN_MAX / 2;
    localparam int LANES = 4;
    localparam int L_MIN = ((2 * (PK_G_MAX + K_MAX) + 1 + 7) / 8) * 8;
    localparam int LVL_TOP = 36864;  // largest level the converter gives
    localparam longint SUM2_MASK = (64'd1 << PK_SUM2_W) - 1;

    // -------------------------------------------------------------------------
    // Device under test
    // -------------------------------------------------------------------------
    logic                          clk = 1'b0;
    logic                          rst_n = 1'b0;
    logic [PK_N_W-1:0]             csr_n = '0;
    logic                          win_upd_valid = 1'b0;
    logic                          win_upd_clear = 1'b0;
    logic                          win_upd_slot = 1'b0;
    logic                          win_lead_ins = 1'b0;
    logic [PK_LVL_W-1:0]           win_lead_ins_level = '0;
    logic [PK_RNG_W-1:0]           win_lead_ins_range = '0;
    logic                          win_lead_rem = 1'b0;
    logic                          win_lag_ins = 1'b0;
    logic [PK_LVL_W-1:0]           win_lag_ins_level = '0;
    logic [PK_RNG_W-1:0]           win_lag_ins_range = '0;
    logic                          win_lag_rem = 1'b0;
    logic [PK_RNG_W-1:0]           win_cut_range = '0;
    logic [PK_LVL_W-1:0]           win_cut_level = '0;
    logic                          win_cut_first = 1'b0;
    logic                          win_cut_last = 1'b0;
    logic                          win_lead_use = 1'b0;
    logic                          win_lag_use = 1'b0;

    logic                          rank_walk_valid;
    logic                          rank_walk_first;
    logic                          rank_walk_last;
    logic [LANES-1:0]              rank_walk_lane_valid;
    logic [LANES*PK_N_W-1:0]       rank_walk_rank;
    logic [LANES*PK_LVL_W-1:0]     rank_walk_level;
    logic [LANES*PK_SUM1_W-1:0]    rank_walk_s1;
    logic [LANES*PK_SUM2_W-1:0]    rank_walk_s2;
    logic [PK_N_W-1:0]             rank_n;
    logic [PK_SUM1_W-1:0]          rank_t1;
    logic [PK_SUM2_W-1:0]          rank_t2;
    logic [PK_SUM1_W-1:0]          rank_sum_lead;
    logic [PK_SUM1_W-1:0]          rank_sum_lag;
    logic [PK_LVL_W-1:0]           rank_x1;
    logic [PK_RNG_W-1:0]           rank_cut_range;
    logic [PK_LVL_W-1:0]           rank_cut_level;
    logic                          rank_cut_first;
    logic                          rank_cut_last;
    logic                          rank_lead_use;
    logic                          rank_lag_use;
    logic [K_MAX*PK_LVL_W-1:0]     rank_lead_level;
    logic [K_MAX-1:0]              rank_lead_valid;
    logic [K_MAX*PK_LVL_W-1:0]     rank_lag_level;
    logic [K_MAX-1:0]              rank_lag_valid;

    pk_rank #(
        .WIN_MAX (WIN_MAX)
    ) dut (
        .clk                  (clk),
        .rst_n                (rst_n),
        .csr_n                (csr_n),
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

    always #5 clk = ~clk;

    tb_cycle_limit u_cycle_limit (
        .clk(clk)
    );

    // -------------------------------------------------------------------------
    // Random numbers, the same sequence on every simulator
    // -------------------------------------------------------------------------
    longint unsigned rng_state = 64'h9E37_79B9_7F4A_7C15;

    function automatic int unsigned rnd();
        rng_state ^= rng_state << 13;
        rng_state ^= rng_state >> 7;
        rng_state ^= rng_state << 17;
        return rng_state[31:0];
    endfunction

    function automatic int rnd_range(int lo, int hi);
        return lo + int'(rnd() % (hi - lo + 1));
    endfunction

    // -------------------------------------------------------------------------
    // Reference model: cells in arrival order, keys level * 4096 + range
    // -------------------------------------------------------------------------
    class walk_t;
        int     start;
        int     n;
        bit     lead_use;
        bit     lag_use;
        int     x[WIN_MAX + 1];
        longint s1[WIN_MAX + 1];
        longint s2[WIN_MAX + 1];
        longint sum_lead;
        longint sum_lag;
        int     lead_sorted[$];
        int     lag_sorted[$];
        int     cut_range;
        int     cut_level;
        bit     cut_first;
        bit     cut_last;
    endclass

    int     lead_q[$];
    int     lag_q[$];
    walk_t  exp_q[$];
    int     cycle = 0;
    int     errors = 0;
    int     walks_checked = 0;
    int     cur_n = 8;

    function automatic int key_level(int key);
        return key >> PK_RNG_W;
    endfunction

    function automatic walk_t model_walk(bit lead_use, bit lag_use, int cut_range, int cut_level,
                                         bit cut_first, bit cut_last);
        walk_t w = new();
        int    win[$];
        longint acc1;
        longint acc2;
        w.start = cycle + PK_RANK_LAT;
        w.lead_use = lead_use;
        w.lag_use = lag_use;
        w.n = (lead_use && lag_use) ? cur_n : cur_n / 2;
        w.cut_range = cut_range;
        w.cut_level = cut_level;
        w.cut_first = cut_first;
        w.cut_last = cut_last;
        if (lead_use) foreach (lead_q[i]) win.push_back(lead_q[i]);
        if (lag_use) foreach (lag_q[i]) win.push_back(lag_q[i]);
        win.sort();
        if (win.size() != w.n) begin
            $error("testbench: window holds %0d cells, expected %0d", win.size(), w.n);
            errors++;
        end
        acc1 = 0;
        acc2 = 0;
        w.x[0] = 0;
        w.s1[0] = 0;
        w.s2[0] = 0;
        for (int j = 1; j <= w.n; j++) begin
            w.x[j] = key_level(win[j-1]);
            acc1 += w.x[j];
            acc2 += longint'(w.x[j]) * longint'(w.x[j]);
            w.s1[j] = acc1;
            w.s2[j] = acc2;
        end
        w.sum_lead = 0;
        w.sum_lag = 0;
        foreach (lead_q[i]) begin
            w.sum_lead += key_level(lead_q[i]);
            w.lead_sorted.push_back(lead_q[i]);
        end
        foreach (lag_q[i]) begin
            w.sum_lag += key_level(lag_q[i]);
            w.lag_sorted.push_back(lag_q[i]);
        end
        w.lead_sorted.sort();
        w.lag_sorted.sort();
        return w;
    endfunction

    // -------------------------------------------------------------------------
    // Output check, once per cycle before the inputs change
    // -------------------------------------------------------------------------
    task automatic fail(string what, longint got, longint want);
        errors++;
        if (errors <= 20) begin
            $error("cycle %0d: %s is %0d, expected %0d", cycle, what, got, want);
        end
    endtask

    task automatic check_contents(string name, int sorted[$], logic [K_MAX*PK_LVL_W-1:0] level,
                                  logic [K_MAX-1:0] valid);
        for (int e = 0; e < K_MAX; e++) begin
            if (valid[e] !== (e < sorted.size())) begin
                fail($sformatf("%s_valid[%0d]", name, e), valid[e], e < sorted.size());
            end else if (e < sorted.size() && level[e*PK_LVL_W+:PK_LVL_W] !== key_level(sorted[e])) begin
                fail($sformatf("%s_level[%0d]", name, e), level[e*PK_LVL_W+:PK_LVL_W],
                     key_level(sorted[e]));
            end
        end
    endtask

    task automatic check_outputs();
        walk_t w;
        int    b;
        while (exp_q.size() > 0 && cycle >= exp_q[0].start + PK_SLOT) void'(exp_q.pop_front());
        if (exp_q.size() == 0 || cycle < exp_q[0].start) begin
            if (rank_walk_valid !== 1'b0) fail("rank_walk_valid", rank_walk_valid, 0);
            if (rank_walk_first !== 1'b0) fail("rank_walk_first", rank_walk_first, 0);
            return;
        end
        w = exp_q[0];
        b = cycle - w.start;
        if (rank_walk_valid !== 1'b1) fail("rank_walk_valid", rank_walk_valid, 1);
        if (rank_walk_first !== (b == 0)) fail("rank_walk_first", rank_walk_first, b == 0);
        if (rank_walk_last !== (b == PK_SLOT - 1)) fail("rank_walk_last", rank_walk_last, b == PK_SLOT - 1);
        for (int i = 0; i < LANES; i++) begin
            int j = w.n - 3 * b - i;
            if (rank_walk_lane_valid[i] !== (j >= 1)) begin
                fail($sformatf("lane_valid[%0d] beat %0d", i, b), rank_walk_lane_valid[i], j >= 1);
            end
            if (j >= 1) begin
                if (rank_walk_rank[i*PK_N_W+:PK_N_W] !== j[PK_N_W-1:0])
                    fail($sformatf("rank lane %0d", i), rank_walk_rank[i*PK_N_W+:PK_N_W], j);
                if (rank_walk_level[i*PK_LVL_W+:PK_LVL_W] !== w.x[j][PK_LVL_W-1:0])
                    fail($sformatf("X(%0d)", j), rank_walk_level[i*PK_LVL_W+:PK_LVL_W], w.x[j]);
                if (rank_walk_s1[i*PK_SUM1_W+:PK_SUM1_W] !== w.s1[j][PK_SUM1_W-1:0])
                    fail($sformatf("S1(%0d)", j), rank_walk_s1[i*PK_SUM1_W+:PK_SUM1_W], w.s1[j]);
                if (rank_walk_s2[i*PK_SUM2_W+:PK_SUM2_W] !== w.s2[j][PK_SUM2_W-1:0])
                    fail($sformatf("S2(%0d)", j), rank_walk_s2[i*PK_SUM2_W+:PK_SUM2_W], w.s2[j]);
            end
        end
        if (rank_n !== w.n[PK_N_W-1:0]) fail("rank_n", rank_n, w.n);
        if (rank_t1 !== w.s1[w.n][PK_SUM1_W-1:0]) fail("rank_t1", rank_t1, w.s1[w.n]);
        if (rank_t2 !== w.s2[w.n][PK_SUM2_W-1:0]) fail("rank_t2", rank_t2, w.s2[w.n]);
        if (rank_sum_lead !== w.sum_lead[PK_SUM1_W-1:0]) fail("rank_sum_lead", rank_sum_lead, w.sum_lead);
        if (rank_sum_lag !== w.sum_lag[PK_SUM1_W-1:0]) fail("rank_sum_lag", rank_sum_lag, w.sum_lag);
        if (rank_x1 !== w.x[1][PK_LVL_W-1:0]) fail("rank_x1", rank_x1, w.x[1]);
        if (rank_cut_range !== w.cut_range[PK_RNG_W-1:0]) fail("rank_cut_range", rank_cut_range, w.cut_range);
        if (rank_cut_level !== w.cut_level[PK_LVL_W-1:0]) fail("rank_cut_level", rank_cut_level, w.cut_level);
        if (rank_cut_first !== w.cut_first) fail("rank_cut_first", rank_cut_first, w.cut_first);
        if (rank_cut_last !== w.cut_last) fail("rank_cut_last", rank_cut_last, w.cut_last);
        if (rank_lead_use !== w.lead_use) fail("rank_lead_use", rank_lead_use, w.lead_use);
        if (rank_lag_use !== w.lag_use) fail("rank_lag_use", rank_lag_use, w.lag_use);
        check_contents("rank_lead", w.lead_sorted, rank_lead_level, rank_lead_valid);
        check_contents("rank_lag", w.lag_sorted, rank_lag_level, rank_lag_valid);
        if (b == PK_SLOT - 1) walks_checked++;
    endtask

    // -------------------------------------------------------------------------
    // One cycle, with or without an update beat
    // -------------------------------------------------------------------------
    typedef struct {
        bit valid;
        bit clear;
        bit slot;
        bit lead_ins;
        int lead_level;
        int lead_range;
        bit lead_rem;
        bit lag_ins;
        int lag_level;
        int lag_range;
        bit lag_rem;
        int cut_range;
        int cut_level;
        bit cut_first;
        bit cut_last;
        bit lead_use;
        bit lag_use;
    } beat_t;

    task automatic run_cycle(beat_t bt);
        @(negedge clk);
        check_outputs();
        win_upd_valid = bt.valid;
        win_upd_clear = bt.clear;
        win_upd_slot = bt.slot;
        win_lead_ins = bt.lead_ins;
        win_lead_ins_level = bt.lead_level[PK_LVL_W-1:0];
        win_lead_ins_range = bt.lead_range[PK_RNG_W-1:0];
        win_lead_rem = bt.lead_rem;
        win_lag_ins = bt.lag_ins;
        win_lag_ins_level = bt.lag_level[PK_LVL_W-1:0];
        win_lag_ins_range = bt.lag_range[PK_RNG_W-1:0];
        win_lag_rem = bt.lag_rem;
        win_cut_range = bt.cut_range[PK_RNG_W-1:0];
        win_cut_level = bt.cut_level[PK_LVL_W-1:0];
        win_cut_first = bt.cut_first;
        win_cut_last = bt.cut_last;
        win_lead_use = bt.lead_use;
        win_lag_use = bt.lag_use;
        if (bt.valid && bt.clear) begin
            lead_q.delete();
            lag_q.delete();
        end else if (bt.valid) begin
            if (bt.lead_rem) void'(lead_q.pop_front());
            if (bt.lead_ins) lead_q.push_back(bt.lead_level * (1 << PK_RNG_W) + bt.lead_range);
            if (bt.lag_rem) void'(lag_q.pop_front());
            if (bt.lag_ins) lag_q.push_back(bt.lag_level * (1 << PK_RNG_W) + bt.lag_range);
            if (bt.slot) begin
                exp_q.push_back(model_walk(bt.lead_use, bt.lag_use, bt.cut_range, bt.cut_level,
                                           bt.cut_first, bt.cut_last));
            end
        end
        @(posedge clk);
        cycle++;
    endtask

    task automatic idle(int cycles);
        beat_t bt = '{default: 0};
        for (int c = 0; c < cycles; c++) run_cycle(bt);
    endtask

    // -------------------------------------------------------------------------
    // Sweep levels
    // -------------------------------------------------------------------------
    localparam int DATA_RANDOM = 0;
    localparam int DATA_EQUAL = 1;
    localparam int DATA_FEW = 2;
    localparam int DATA_ZERO = 3;
    localparam int DATA_EDGE = 4;
    localparam int DATA_TOP = 5;
    localparam int DATA_KINDS = 6;

    function automatic int gen_level(int kind, int r, int len, int base);
        case (kind)
            DATA_EQUAL: return base;
            DATA_FEW:   return (rnd() % 4) * 1024 + base % 8;
            DATA_ZERO:  return (rnd() % 4 == 0) ? rnd_range(0, LVL_TOP) : 0;
            DATA_EDGE:  return ((r < len / 2) ? 8000 : 13000) + rnd_range(0, 700);
            DATA_TOP:   return (rnd() % 2 == 0) ? LVL_TOP : LVL_TOP - rnd_range(0, 3);
            default:    return rnd_range(0, LVL_TOP);
        endcase
    endfunction

    // -------------------------------------------------------------------------
    // One sweep, as the sequencer sends it
    // -------------------------------------------------------------------------
    // A reset_at cycle inside the sweep pulls rst_n low there for a few cycles
    // and abandons the rest of the sweep.
    task automatic run_sweep(int n, int g, int len, int kind, int drain, int reset_at = -1);
        int    k = n / 2;
        int    lv[];
        int    base = rnd_range(0, LVL_TOP);
        int    used;
        int    t;
        beat_t bt;
        beat_t quiet = '{default: 0};

        cur_n = n;
        csr_n = n[PK_N_W-1:0];
        lv = new[len];
        foreach (lv[i]) lv[i] = gen_level(kind, i, len, base);

        // clear and prologue
        bt = '{default: 0};
        bt.valid = 1;
        bt.clear = 1;
        run_cycle(bt);
        used = 1;
        for (int c = g + 1; c <= g + k - 1; c++) begin
            if (c >= len) break;
            if (used < PK_PROLOGUE - (g + k - c) && rnd() % 4 == 0) begin
                idle(1);
                used++;
            end
            bt = '{default: 0};
            bt.valid = 1;
            bt.lag_ins = 1;
            bt.lag_level = lv[c];
            bt.lag_range = c;
            run_cycle(bt);
            used++;
        end
        idle(PK_PROLOGUE - used);

        // slots
        t = PK_PROLOGUE;
        for (int r = 0; r < len; r++) begin
            bt = '{default: 0};
            bt.valid = 1;
            bt.slot = 1;
            bt.lag_ins = (r + g + k <= len - 1);
            bt.lag_level = bt.lag_ins ? lv[r+g+k] : 0;
            bt.lag_range = r + g + k;
            bt.lag_rem = (r >= 1) && (r + g <= len - 1);
            bt.lead_ins = (r - g - 1 >= 0);
            bt.lead_level = bt.lead_ins ? lv[r-g-1] : 0;
            bt.lead_range = r - g - 1;
            bt.lead_rem = (r - g - k - 1 >= 0);
            bt.cut_range = r;
            bt.cut_level = lv[r];
            bt.cut_first = (r == 0);
            bt.cut_last = (r == len - 1);
            bt.lead_use = (r - g - k >= 0);
            bt.lag_use = (r + g + k <= len - 1);
            for (int c = 0; c < PK_SLOT; c++) begin
                if (t == reset_at) begin
                    apply_reset();
                    return;
                end
                run_cycle(c == 0 ? bt : quiet);
                t++;
            end
        end
        idle(drain);
    endtask

    task automatic apply_reset();
        @(negedge clk);
        rst_n = 1'b0;
        win_upd_valid = 1'b0;
        exp_q.delete();
        lead_q.delete();
        lag_q.delete();
        repeat (3) begin
            @(negedge clk);
            if (rank_walk_valid !== 1'b0) fail("rank_walk_valid in reset", rank_walk_valid, 0);
        end
        rst_n = 1'b1;
        @(posedge clk);
        cycle += 4;
    endtask

    // -------------------------------------------------------------------------
    // Test sequence
    // -------------------------------------------------------------------------
    localparam int DIRECTED_SWEEPS = 12;

    // longest sweep that the test draws, with its drain and a reset
    localparam int SWEEP_CYCLES = PK_PROLOGUE + (L_MIN + 120) * PK_SLOT + 40 + 8;

    int unsigned seed = 1;
    int          sweeps = 40;

    initial begin
        if ($value$plusargs("seed=%d", seed)) rng_state ^= 64'(seed) * 64'h2545_F491_4F6C_DD1D;
        void'($value$plusargs("sweeps=%d", sweeps));
        u_cycle_limit.arm("rank", 2 * longint'(DIRECTED_SWEEPS + sweeps) * SWEEP_CYCLES);
        for (int i = 0; i < 8; i++) void'(rnd());

        repeat (3) @(posedge clk);
        rst_n = 1'b1;

        // directed corners: smallest and largest windows, every guard count
        run_sweep(8, 0, L_MIN, DATA_RANDOM, 8);
        run_sweep(8, 4, L_MIN, DATA_EQUAL, 9);
        run_sweep(10, 1, L_MIN, DATA_FEW, 20);
        run_sweep(10, 3, L_MIN + 8, DATA_ZERO, 8);
        run_sweep(48, 4, L_MIN, DATA_RANDOM, 8);
        run_sweep(48, 0, L_MIN + 16, DATA_EDGE, 12);
        run_sweep(48, 2, L_MIN, DATA_TOP, 8);
        run_sweep(48, 3, L_MIN + 40, DATA_FEW, 30);
        run_sweep(24, 2, L_MIN, DATA_EQUAL, 8);
        run_sweep(36, 1, L_MIN + 8, DATA_ZERO, 8);

        // reset in mid-sweep, then a sweep that starts at once
        run_sweep(16, 2, L_MIN, DATA_RANDOM, 8, PK_PROLOGUE + 8 * 20 + 3);
        run_sweep(16, 2, L_MIN, DATA_RANDOM, 8);

        // random configurations, back to back
        for (int s = 0; s < sweeps; s++) begin
            run_sweep(2 * rnd_range(4, 24), rnd_range(0, PK_G_MAX), L_MIN + rnd_range(0, 120),
                      rnd_range(0, DATA_KINDS - 1), rnd_range(8, 40));
        end
        idle(PK_RANK_LAT + PK_SLOT);

        if (errors != 0 || walks_checked == 0) begin
            $fatal(1, "tb_pk_rank: FAIL, %0d errors, %0d walks checked", errors, walks_checked);
        end
        $display("tb_pk_rank: PASS, %0d walks checked, seed %0d", walks_checked, seed);
        $finish;
    end

endmodule
