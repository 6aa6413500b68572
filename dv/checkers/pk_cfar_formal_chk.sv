// =============================================================================
// pk_cfar_formal_chk.sv : detector schedule and latency assertions
// =============================================================================

module pk_cfar_formal_chk #(
    parameter BUF_DEPTH = 4096
) (
    input logic                                                 clk,
    // disable iff samples the reset that the tracking flops take asynchronously
    /* verilator lint_off SYNCASYNCNET */
    input logic                                                 rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic                                                 ing_desc_valid,
    input logic [                                         12:0] ing_desc_len,
    input logic [                                         15:0] ing_desc_seq,
    input logic                                                 win_take,
    input logic                                                 win_idle,
    input logic                                                 win_release,
    input logic                                                 win_rd_en,
    input logic [((BUF_DEPTH > 1) ? $clog2(BUF_DEPTH) : 1)-1:0] win_rd_addr,
    input logic                                                 win_upd_slot,
    input logic [                                         11:0] win_cut_range,
    input logic [                                         15:0] win_cut_level,
    input logic                                                 win_cut_first,
    input logic                                                 win_cut_last,
    input logic                                                 win_lead_use,
    input logic                                                 win_lag_use,
    input logic                                                 dec_valid,
    input logic [                                         11:0] dec_range,
    input logic [                                         15:0] dec_level,
    input logic                                                 dec_first,
    input logic                                                 dec_last,
    input logic [                                         15:0] dec_seq
);

  // Only the schedule figures of the shared definitions are used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Schedule figures
  // ---------------------------------------------------------------------------
  // The CUT is read in the cycle before its slot starts, and its slot beat
  // leaves once the slot's leading insert has passed the converter.
  localparam READ_TO_BEAT = 9;
  localparam FIRST_BEAT = PK_PROLOGUE + READ_TO_BEAT;
  localparam PIPE_LAT = PK_RANK_LAT + PK_THR_LAT + PK_RPT_LAT;
  localparam DEC_LAT = READ_TO_BEAT + PIPE_LAT;
  localparam AGE_W = 16;

  // ---------------------------------------------------------------------------
  // Sweep tracking
  // ---------------------------------------------------------------------------
  logic             sweep_q;
  logic             beats_q;
  logic [     12:0] len_q;
  logic [     15:0] seq_q;
  logic [     12:0] next_beat_q;
  logic [     12:0] next_dec_q;
  logic [AGE_W-1:0] age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_q     <= 1'b0;
      beats_q     <= 1'b0;
      len_q       <= '0;
      seq_q       <= '0;
      next_beat_q <= '0;
      next_dec_q  <= '0;
      age_q       <= '0;
    end else if (win_take) begin
      sweep_q     <= 1'b1;
      beats_q     <= 1'b1;
      len_q       <= ing_desc_len;
      seq_q       <= ing_desc_seq;
      next_beat_q <= '0;
      next_dec_q  <= '0;
      age_q       <= AGE_W'(1);
    end else begin
      if (win_upd_slot) next_beat_q <= next_beat_q + 1'b1;
      if (win_upd_slot && win_cut_last) beats_q <= 1'b0;
      if (dec_valid) next_dec_q <= next_dec_q + 1'b1;
      if (dec_valid && dec_last) sweep_q <= 1'b0;
      if (age_q != '1) age_q <= age_q + 1'b1;
    end
  end

  wire [AGE_W-1:0] beat_age = AGE_W'(FIRST_BEAT) + AGE_W'({next_beat_q, 3'b000});

  // Reads and slot beats in flight, kept as shift registers so the long
  // delays need no $past
  localparam ADDR_W = $bits(win_rd_addr);
  localparam CELL_W = 2 + PK_RNG_W + PK_LVL_W;

  logic [        DEC_LAT-1:0] read_hist_q;
  logic [ DEC_LAT*ADDR_W-1:0] addr_hist_q;
  logic [       PIPE_LAT-1:0] slot_hist_q;
  logic [PIPE_LAT*CELL_W-1:0] cell_hist_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_hist_q <= '0;
      addr_hist_q <= '0;
      slot_hist_q <= '0;
      cell_hist_q <= '0;
    end else begin
      read_hist_q <= {read_hist_q[DEC_LAT-2:0], win_rd_en};
      addr_hist_q <= {addr_hist_q[(DEC_LAT-1)*ADDR_W-1:0], win_rd_addr};
      slot_hist_q <= {slot_hist_q[PIPE_LAT-2:0], win_upd_slot};
      cell_hist_q <= {
        cell_hist_q[(PIPE_LAT-1)*CELL_W-1:0],
        win_cut_first,
        win_cut_last,
        win_cut_range,
        win_cut_level
      };
    end
  end

  wire              cut_read = read_hist_q[READ_TO_BEAT-1];
  wire [ADDR_W-1:0] cut_addr = addr_hist_q[READ_TO_BEAT*ADDR_W-1-:ADDR_W];
  wire              dec_read = read_hist_q[DEC_LAT-1];
  wire [ADDR_W-1:0] dec_addr = addr_hist_q[DEC_LAT*ADDR_W-1-:ADDR_W];
  wire [CELL_W-1:0] cell_out = cell_hist_q[PIPE_LAT*CELL_W-1-:CELL_W];

  // ---------------------------------------------------------------------------
  // Sequencer schedule
  // ---------------------------------------------------------------------------
  a_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_upd_slot |-> beats_q && win_cut_range == 12'(next_beat_q) && next_beat_q < len_q);

  a_beat_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_upd_slot |-> win_cut_first == (next_beat_q == '0) &&
      win_cut_last == (next_beat_q == len_q - 1'b1));

  a_beat_slot :
  assert property (@(posedge clk) disable iff (!rst_n) win_upd_slot |-> age_q == beat_age);

  a_beat_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) beats_q |-> age_q <= beat_age);

  a_beat_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_upd_slot |-> cut_read && cut_addr == win_cut_range[ADDR_W-1:0]);

  a_beat_use :
  assert property (@(posedge clk) disable iff (!rst_n) win_upd_slot |-> win_lead_use || win_lag_use);

  a_release_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) win_release |-> beats_q);

  // ---------------------------------------------------------------------------
  // Slot beat to decision
  // ---------------------------------------------------------------------------
  a_beat_to_dec :
  assert property (@(posedge clk) disable iff (!rst_n) dec_valid == slot_hist_q[PIPE_LAT-1]);

  a_dec_cell :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_valid |-> {dec_first, dec_last, dec_range, dec_level} == cell_out);

  // ---------------------------------------------------------------------------
  // Decisions: every cell once, in range order, a fixed time after its read
  // ---------------------------------------------------------------------------
  a_dec_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_valid |-> sweep_q && dec_range == 12'(next_dec_q) && next_dec_q < len_q);

  a_dec_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_valid |-> dec_first == (next_dec_q == '0) && dec_last == (next_dec_q == len_q - 1'b1) &&
      dec_seq == seq_q);

  a_dec_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_valid |-> dec_read && dec_addr == dec_range[ADDR_W-1:0]);

  a_take_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) win_take |-> !sweep_q);

  // ---------------------------------------------------------------------------
  // Progress
  // ---------------------------------------------------------------------------
  a_idle_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) dec_valid && dec_last |=> win_idle);

  a_take_ready :
  assert property (@(posedge clk) disable iff (!rst_n) win_idle && ing_desc_valid |-> win_take);

endmodule

bind pk_cfar pk_cfar_formal_chk #(
    .BUF_DEPTH(BUF_DEPTH)
) u_pk_cfar_formal_chk (
    .clk           (clk),
    .rst_n         (rst_sync_n),
    .ing_desc_valid(ing_desc_valid),
    .ing_desc_len  (ing_desc_len),
    .ing_desc_seq  (ing_desc_seq),
    .win_take      (win_take),
    .win_idle      (win_idle),
    .win_release   (win_release),
    .win_rd_en     (win_rd_en),
    .win_rd_addr   (win_rd_addr),
    .win_upd_slot  (win_upd_slot),
    .win_cut_range (win_cut_range),
    .win_cut_level (win_cut_level),
    .win_cut_first (win_cut_first),
    .win_cut_last  (win_cut_last),
    .win_lead_use  (win_lead_use),
    .win_lag_use   (win_lag_use),
    .dec_valid     (dec_valid),
    .dec_range     (dec_range),
    .dec_level     (dec_level),
    .dec_first     (dec_first),
    .dec_last      (dec_last),
    .dec_seq       (dec_seq)
);
