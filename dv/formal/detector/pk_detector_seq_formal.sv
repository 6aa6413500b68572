// =============================================================================
// pk_detector_seq_formal.sv : sequencer schedule proof harness
// =============================================================================

module pk_detector_seq_formal #(
    parameter WIN_MAX     = 8,
    parameter BUF_DEPTH   = 32,
    parameter CHECK_LEVEL = 0,
    parameter ZERO_DATA   = 0
) (
    input logic clk,
    input logic rst_n,

    // ready group
    input logic        desc_new,
    input logic [12:0] desc_len_in,
    input logic [35:0] ing_rd_data,

    // configuration offered while the detector is idle
    input logic [2:0] cfg_g_in,

    // symbolic bank read whose data is followed to its slot beat
    input logic pick
);

  `include "pk_defs.vh"

  // ---------------------------------------------------------------------------
  // Sizes and schedule figures
  // ---------------------------------------------------------------------------
  localparam K_MAX = WIN_MAX / 2;
  localparam ADDR_W = $clog2(BUF_DEPTH);
  localparam L_MIN = ((2 * (PK_G_MAX + K_MAX) + 1 + 7) / 8) * 8;

  // Cycles from the hand-over to the first slot beat, and from a CUT's bank
  // read to its slot beat. The pipeline proof adds PIPE_LAT to reach dec_valid.
  localparam FIRST_BEAT = 41;
  localparam READ_TO_BEAT = 9;
  localparam PIPE_LAT = PK_THR_LAT + PK_RANK_LAT + PK_RPT_LAT;
  localparam AGE_W = 10;
  localparam AGE_MAX = (1 << AGE_W) - 1;

  // ---------------------------------------------------------------------------
  // Reset in the first cycle only
  // ---------------------------------------------------------------------------
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb assume (rst_n == !init_q);

  // ---------------------------------------------------------------------------
  // Descriptor held until taken
  // ---------------------------------------------------------------------------
  logic        win_take;
  logic        desc_hold_q;
  logic [12:0] desc_len_q;
  logic        ing_desc_valid;
  logic [12:0] ing_desc_len;

  assign ing_desc_valid = desc_hold_q || desc_new;
  assign ing_desc_len   = desc_hold_q ? desc_len_q : desc_len_in;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_hold_q <= 1'b0;
      desc_len_q  <= '0;
    end else begin
      desc_hold_q <= ing_desc_valid && !win_take;
      desc_len_q  <= ing_desc_len;
    end
  end

  always_comb begin
    if (ing_desc_valid) assume (ing_desc_len >= L_MIN && ing_desc_len <= BUF_DEPTH);
  end

  // ---------------------------------------------------------------------------
  // Active configuration, loaded only while the detector is idle
  // ---------------------------------------------------------------------------
  logic win_idle;
  logic [PK_G_W-1:0] csr_g;
  wire [PK_N_W-1:0] csr_n = PK_N_W'(WIN_MAX);

  always_ff @(posedge clk) begin
    if (win_idle) csr_g <= cfg_g_in;
  end

  always_comb assume (csr_g <= PK_G_MAX);

  // ---------------------------------------------------------------------------
  // Report side: busy from the hand-over until the cycle after the last
  // decision, which the pipeline proof places PIPE_LAT after the last beat
  // ---------------------------------------------------------------------------
  logic                rpt_busy;
  logic [         7:0] drain_q;
  logic                draining_q;

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  logic                win_release;
  logic                win_rd_en;
  logic [  ADDR_W-1:0] win_rd_addr;
  logic                win_upd_valid;
  logic                win_upd_clear;
  logic                win_upd_slot;
  logic                win_lead_ins;
  logic [PK_LVL_W-1:0] win_lead_ins_level;
  logic [PK_RNG_W-1:0] win_lead_ins_range;
  logic                win_lead_rem;
  logic                win_lag_ins;
  logic [PK_LVL_W-1:0] win_lag_ins_level;
  logic [PK_RNG_W-1:0] win_lag_ins_range;
  logic                win_lag_rem;
  logic [PK_RNG_W-1:0] win_cut_range;
  logic [PK_LVL_W-1:0] win_cut_level;
  logic                win_cut_first;
  logic                win_cut_last;
  logic                win_lead_use;
  logic                win_lag_use;

  // The cover task ties the bank data to zero, which takes the converter out
  // of its deep unrolling. No data value changes the schedule.
  wire  [        35:0] bank_data = ZERO_DATA ? 36'd0 : ing_rd_data;

  pk_win #(
      .WIN_MAX  (WIN_MAX),
      .BUF_DEPTH(BUF_DEPTH)
  ) u_win (
      .clk               (clk),
      .rst_n             (rst_n),
      .csr_n             (csr_n),
      .csr_g             (csr_g),
      .ing_desc_valid    (ing_desc_valid),
      .ing_desc_len      (ing_desc_len),
      .ing_rd_data       (bank_data),
      .rpt_busy          (rpt_busy),
      .win_take          (win_take),
      .win_release       (win_release),
      .win_idle          (win_idle),
      .win_rd_en         (win_rd_en),
      .win_rd_addr       (win_rd_addr),
      .win_upd_valid     (win_upd_valid),
      .win_upd_clear     (win_upd_clear),
      .win_upd_slot      (win_upd_slot),
      .win_lead_ins      (win_lead_ins),
      .win_lead_ins_level(win_lead_ins_level),
      .win_lead_ins_range(win_lead_ins_range),
      .win_lead_rem      (win_lead_rem),
      .win_lag_ins       (win_lag_ins),
      .win_lag_ins_level (win_lag_ins_level),
      .win_lag_ins_range (win_lag_ins_range),
      .win_lag_rem       (win_lag_rem),
      .win_cut_range     (win_cut_range),
      .win_cut_level     (win_cut_level),
      .win_cut_first     (win_cut_first),
      .win_cut_last      (win_cut_last),
      .win_lead_use      (win_lead_use),
      .win_lag_use       (win_lag_use)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rpt_busy   <= 1'b0;
      draining_q <= 1'b0;
      drain_q    <= '0;
    end else begin
      if (win_take) begin
        rpt_busy <= 1'b1;
      end else if (draining_q && drain_q == 8'(PIPE_LAT)) begin
        rpt_busy   <= 1'b0;
        draining_q <= 1'b0;
      end
      if (win_upd_slot && win_cut_last) begin
        draining_q <= 1'b1;
        drain_q    <= 8'd1;
      end else if (draining_q) begin
        drain_q <= drain_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sweep tracking
  // ---------------------------------------------------------------------------
  logic                           sweep_q;
  logic                           reading_q;
  logic [                   12:0] len_q;
  logic [                   12:0] next_q;
  logic [              AGE_W-1:0] age_q;
  logic [       READ_TO_BEAT-1:0] read_hist_q;
  logic [READ_TO_BEAT*ADDR_W-1:0] addr_hist_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_q   <= 1'b0;
      reading_q <= 1'b0;
      len_q     <= '0;
      next_q    <= '0;
      age_q     <= '0;
    end else begin
      if (win_take) begin
        sweep_q   <= 1'b1;
        reading_q <= 1'b1;
        len_q     <= ing_desc_len;
        next_q    <= '0;
        age_q     <= AGE_W'(1);
      end else begin
        if (win_upd_slot) next_q <= next_q + 1'b1;
        if (win_upd_slot && win_cut_last) sweep_q <= 1'b0;
        if (win_release) reading_q <= 1'b0;
        if (age_q != AGE_W'(AGE_MAX)) age_q <= age_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_hist_q <= '0;
    end else begin
      read_hist_q <= {read_hist_q[READ_TO_BEAT-2:0], win_rd_en};
    end
  end

  always_ff @(posedge clk) begin
    addr_hist_q <= {addr_hist_q[(READ_TO_BEAT-1)*ADDR_W-1:0], win_rd_addr};
  end

  wire [ADDR_W-1:0] cut_addr = addr_hist_q[READ_TO_BEAT*ADDR_W-1-:ADDR_W];
  wire [ AGE_W-1:0] beat_age = AGE_W'(FIRST_BEAT) + AGE_W'({next_q, 3'b000});


  // ---------------------------------------------------------------------------
  // Sequencer state against the tracked sweep
  // ---------------------------------------------------------------------------
  // These name pk_win internals and make the properties below inductive.
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_PROLOGUE = 2'd1;
  localparam [1:0] ST_SLOTS = 2'd2;
  localparam [1:0] ST_DRAIN = 2'd3;
  localparam [13:0] K_POS = 14'(K_MAX);

  wire [1:0] st = u_win.win_state_q;
  wire [2:0] phase = u_win.win_phase_q;
  wire [4:0] tick = u_win.win_tick_q;
  wire [13:0] cut_pos = u_win.win_cut_pos_q;
  wire [13:0] slot_pos = cut_pos - 14'(phase == 3'd7);
  wire [13:0] g_pos = 14'(csr_g);
  wire [13:0] loaded = (tick < 5'd2) ? 14'd0 :
      (14'(tick) - 14'd2 < K_POS - 14'd1) ? 14'(tick) - 14'd2 : K_POS - 14'd1;
  wire [13:0] beats_done = (slot_pos == 14'd0) ? 14'd0 : slot_pos - 14'd1 + 14'(phase >= 3'd2);

  always_ff @(posedge clk) begin
    if (rst_n) begin
      h_state : assert (sweep_q == (st != ST_IDLE));
      if (sweep_q) h_len : assert (u_win.win_len_q == len_q && u_win.win_last_q == len_q - 1'b1);
      if (st == ST_PROLOGUE) begin
        h_prologue : assert (tick != 5'd0 && age_q == AGE_W'(tick) && next_q == '0);
        if (tick == 5'd1) h_load_idle : assert (u_win.win_load_left_q == '0);
        if (tick >= 5'd2) begin
          h_cut_start : assert (cut_pos == 14'd0);
          h_load :
          assert (14'(u_win.win_load_left_q) == K_POS - 14'd1 - loaded &&
                           u_win.win_load_pos_q == g_pos + 14'd1 + loaded);
        end
      end
      if (st == ST_SLOTS || st == ST_DRAIN || (st == ST_PROLOGUE && tick >= 5'd2)) begin
        h_lag :
        assert (u_win.win_lag_pos_q == cut_pos + g_pos + K_POS &&
                        u_win.win_lag_old_pos_q == cut_pos + g_pos);
        h_lead :
        assert (u_win.win_lead_pos_q == cut_pos - g_pos - 14'd1 &&
                         u_win.win_lead_top_pos_q == cut_pos - g_pos - K_POS);
      end
      if (st == ST_SLOTS) begin
        h_slots :
        assert (age_q == AGE_W'(32) + AGE_W'({slot_pos, 3'b000}) + AGE_W'(phase) &&
                          slot_pos < 14'(len_q) && next_q == 13'(beats_done));
      end
      if (st == ST_DRAIN) begin
        h_drain :
        assert (phase == 3'd7 && cut_pos == 14'(len_q) && next_q == len_q - 1'b1 &&
                          age_q >= AGE_W'({len_q, 3'b000}) + AGE_W'(31) &&
                          age_q <= AGE_W'({len_q, 3'b000}) + AGE_W'(33));
      end
      h_reading :
      assert (reading_q == (sweep_q && st != ST_DRAIN &&
                          !(st == ST_SLOTS && cut_pos == 14'(len_q) - 14'd1 && phase == 3'd6)));
      if (sweep_q) h_busy : assert (rpt_busy && !draining_q);
      if (!sweep_q) h_drain_busy : assert (rpt_busy == draining_q);
      if (draining_q) begin
        h_drain_count :
        assert (drain_q >= 8'd1 && drain_q <= 8'(PIPE_LAT) &&
                                age_q == AGE_W'({len_q, 3'b000}) + AGE_W'(33) + AGE_W'(drain_q));
      end
      if (sweep_q || draining_q) h_len_range : assert (len_q >= L_MIN && len_q <= BUF_DEPTH);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  generate
    if (CHECK_LEVEL == 0) begin : g_schedule
      always_ff @(posedge clk) begin
        if (rst_n) begin
          // every cell once, in range order, on its fixed cycle
          if (win_upd_slot) begin
            a_beat_in_sweep : assert (sweep_q);
            a_beat_order : assert (win_cut_range == PK_RNG_W'(next_q) && next_q < len_q);
            a_beat_first : assert (win_cut_first == (next_q == '0));
            a_beat_last : assert (win_cut_last == (next_q == len_q - 1'b1));
            a_beat_slot : assert (age_q == beat_age);
            a_beat_read :
            assert (read_hist_q[READ_TO_BEAT-1] && cut_addr == win_cut_range[ADDR_W-1:0]);
            a_beat_use : assert (win_lead_use || win_lag_use);
          end

          // beat protocol that the pipeline proof assumes
          if (win_upd_clear) begin
            a_clear_bare :
            assert (win_upd_valid && !win_upd_slot && !win_lead_ins && !win_lag_ins &&
                                   !win_lead_rem && !win_lag_rem);
          end
          if (win_upd_slot) a_slot_valid : assert (win_upd_valid && win_lag_use == win_lag_ins);
          if (win_upd_valid && !win_upd_clear && !win_upd_slot) begin
            a_load_lag : assert (win_lag_ins && !win_lead_ins && !win_lead_rem && !win_lag_rem);
          end
          if (!win_upd_slot) begin
            a_slot_fields :
            assert (!win_lead_use && !win_lag_use && !win_cut_first && !win_cut_last);
          end
          if (win_lead_rem) a_lead_rem : assert (win_lead_use && win_lead_ins);
          if (win_lag_rem) a_lag_rem : assert (win_upd_slot && !win_cut_first);
          if (!win_upd_valid) begin
            a_idle_beat : assert (!win_lead_ins && !win_lag_ins && !win_lead_rem && !win_lag_rem);
          end

          // bank reads stay inside the sweep and its own bank hold
          if (win_rd_en) a_read_len : assert (reading_q && 13'(win_rd_addr) < len_q);
          if (win_release) a_release : assert (reading_q);
          if (win_take) a_take_after_last : assert (!sweep_q && !reading_q);

          // progress: the last beat on time, then idle once the report side drains
          if (sweep_q) a_sweep_bounded : assert (age_q <= beat_age);
          if (!rpt_busy && !sweep_q) a_idle : assert (win_idle);
          if (win_idle && ing_desc_valid) a_take_ready : assert (win_take);
        end
      end


      always_ff @(posedge clk) begin
        if (rst_n) begin
          c_first_beat : cover (win_upd_slot && win_cut_first);
          c_second_beat : cover (win_upd_slot && next_q == 13'd1);
        end
      end
    end else begin : g_level
      // A read picked at random is followed to the slot beat READ_TO_BEAT
      // cycles later, with its bank data and the converter's level for it.
      localparam PICK_CNV = PK_BANK_RD_LAT + PK_LOG2_LAT;

      logic              picked_q;
      logic [ADDR_W-1:0] pick_addr_q;
      logic [ AGE_W-1:0] pick_age_q;
      logic [      35:0] pick_power_q;
      logic [      15:0] pick_cnv_q;
      logic [       1:0] pick_sweep_q;
      logic [       1:0] sweeps_q;
      logic [      15:0] pick_level;
      wire               pick_beat;

      assign pick_beat = win_upd_slot && picked_q && pick_age_q == AGE_W'(READ_TO_BEAT);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          picked_q     <= 1'b0;
          pick_addr_q  <= '0;
          pick_age_q   <= '0;
          pick_power_q <= '0;
          pick_cnv_q   <= '0;
          pick_sweep_q <= '0;
          sweeps_q     <= '0;
        end else begin
          if (win_take && sweeps_q != 2'd3) sweeps_q <= sweeps_q + 1'b1;
          if (!picked_q && pick && win_rd_en) begin
            picked_q     <= 1'b1;
            pick_addr_q  <= win_rd_addr;
            pick_age_q   <= AGE_W'(1);
            pick_sweep_q <= sweeps_q;
          end else if (picked_q && pick_age_q != AGE_W'(AGE_MAX)) begin
            pick_age_q <= pick_age_q + 1'b1;
          end
          if (picked_q && pick_age_q == AGE_W'(PK_BANK_RD_LAT)) pick_power_q <= bank_data;
          if (picked_q && pick_age_q == AGE_W'(PICK_CNV)) pick_cnv_q <= u_win.u_log2.level;
        end
      end

      // exact level of zero and of a power of two
      always_comb begin
        pick_level = '0;
        for (int i = 0; i < 36; i++) begin
          if (pick_power_q[i]) pick_level = 16'(i * 1024);
        end
      end

      always_ff @(posedge clk) begin
        if (rst_n && pick_beat) begin
          a_cut_level :
          assert (win_cut_range[ADDR_W-1:0] == pick_addr_q && win_cut_level == pick_cnv_q);
          if ($countones(pick_power_q) <= 1) a_cut_exact : assert (win_cut_level == pick_level);
        end
      end

      always_ff @(posedge clk) begin
        if (rst_n) begin
          c_level_second : cover (pick_beat && pick_sweep_q == 2'd2);
          c_level_first_row : cover (pick_beat && pick_sweep_q == 2'd2 && win_cut_first);
          c_level_last_row : cover (pick_beat && win_cut_last);
        end
      end
    end
  endgenerate

endmodule
