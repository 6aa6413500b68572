// =============================================================================
// pk_win_chk.sv : sequencer protocol assertions
// =============================================================================

module pk_win_chk #(
    parameter WIN_MAX   = 48,
    parameter BUF_DEPTH = 4096
) (
    input logic                                                 clk,
    // disable iff samples the reset that the tracking flops take asynchronously
    /* verilator lint_off SYNCASYNCNET */
    input logic                                                 rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic [                                          5:0] csr_n,
    input logic [                                          2:0] csr_g,
    input logic                                                 ing_desc_valid,
    input logic [                                         12:0] ing_desc_len,
    input logic                                                 rpt_busy,
    input logic                                                 win_take,
    input logic                                                 win_release,
    input logic                                                 win_idle,
    input logic                                                 win_rd_en,
    input logic [((BUF_DEPTH > 1) ? $clog2(BUF_DEPTH) : 1)-1:0] win_rd_addr,
    input logic                                                 win_upd_valid,
    input logic                                                 win_upd_clear,
    input logic                                                 win_upd_slot,
    input logic                                                 win_lead_ins,
    input logic                                                 win_lead_rem,
    input logic                                                 win_lag_ins,
    input logic                                                 win_lag_rem,
    input logic [                                         11:0] win_cut_range,
    input logic                                                 win_cut_first,
    input logic                                                 win_cut_last,
    input logic                                                 win_lead_use,
    input logic                                                 win_lag_use
);

  // Only the schedule figures of the shared definitions are used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Slot r's beat leaves when its leading insert, read in the third cycle of
  // the slot, has passed the bank and the converter. The release follows the
  // data of that read.
  localparam LEAD_READ = 2;
  localparam BEAT_OFFSET = LEAD_READ + PK_BANK_RD_LAT + PK_LOG2_LAT + 1;
  localparam RELEASE_OFFSET = LEAD_READ + PK_BANK_RD_LAT + 1;
  localparam FIRST_BEAT = PK_PROLOGUE + BEAT_OFFSET;
  localparam RELEASE_TO_LAST_BEAT = BEAT_OFFSET - RELEASE_OFFSET;
  localparam AGE_W = 4;

  // ---------------------------------------------------------------------------
  // Sweep tracking
  // ---------------------------------------------------------------------------
  logic chk_sweep_q;
  logic chk_reading_q;
  logic chk_slots_q;
  logic [12:0] chk_len_q;
  logic [AGE_W-1:0] chk_read_age_q;
  logic chk_take_q;
  logic [5:0] chk_csr_n_q;
  logic [2:0] chk_csr_g_q;
  logic [11:0] chk_next_range_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_take_q       <= 1'b0;
      chk_csr_n_q      <= '0;
      chk_csr_g_q      <= '0;
      chk_next_range_q <= '0;
    end else begin
      chk_take_q  <= win_take;
      chk_csr_n_q <= csr_n;
      chk_csr_g_q <= csr_g;
      if (win_upd_slot) chk_next_range_q <= win_cut_range + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_read_age_q <= '1;
    end else if (win_rd_en) begin
      chk_read_age_q <= '0;
    end else if (chk_read_age_q != '1) begin
      chk_read_age_q <= chk_read_age_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_sweep_q   <= 1'b0;
      chk_reading_q <= 1'b0;
      chk_slots_q   <= 1'b0;
      chk_len_q     <= '0;
    end else begin
      if (win_take) begin
        chk_sweep_q   <= 1'b1;
        chk_reading_q <= 1'b1;
        chk_slots_q   <= 1'b0;
        chk_len_q     <= ing_desc_len;
      end else begin
        if (win_release) chk_reading_q <= 1'b0;
        if (win_upd_slot) chk_slots_q <= 1'b1;
        if (win_upd_slot && win_cut_last) chk_sweep_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Hand-over
  // ---------------------------------------------------------------------------
  a_take_ready :
  assert property (@(posedge clk) disable iff (!rst_n) win_take |-> ing_desc_valid && !rpt_busy);

  a_take_once :
  assert property (@(posedge clk) disable iff (!rst_n) win_take |-> !chk_sweep_q);

  a_take_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) win_take |=> !win_take until win_release);

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n) win_idle == (!chk_sweep_q && !rpt_busy));

  a_config_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_take |=> csr_n >= 8 && csr_n <= WIN_MAX && !csr_n[0] && csr_g <= PK_G_MAX);

  a_config_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_sweep_q && !chk_take_q |-> csr_n == chk_csr_n_q && csr_g == chk_csr_g_q);

  // ---------------------------------------------------------------------------
  // Bank reads and release
  // ---------------------------------------------------------------------------
  a_read_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) win_rd_en |-> chk_reading_q);

  a_release_once :
  assert property (@(posedge clk) disable iff (!rst_n) win_release |-> chk_reading_q);

  a_read_in_length :
  assert property (@(posedge clk) disable iff (!rst_n) win_rd_en |-> 13'(win_rd_addr) < chk_len_q);

  // the age counts from 0 in the cycle after a read
  a_release_after_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_release |-> !win_rd_en && chk_read_age_q >= PK_BANK_RD_LAT);

  a_release_before_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_release |-> ##RELEASE_TO_LAST_BEAT win_upd_slot && win_cut_last);

  // ---------------------------------------------------------------------------
  // Update beats
  // ---------------------------------------------------------------------------
  a_beat_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) win_upd_valid |-> chk_sweep_q);

  a_clear_bare :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_upd_clear |-> win_upd_valid && !win_upd_slot && !win_lead_ins && !win_lag_ins &&
      !win_lead_rem && !win_lag_rem);

  a_slot_valid :
  assert property (@(posedge clk) disable iff (!rst_n) win_upd_slot |-> win_upd_valid);

  a_load_lag_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_upd_valid && !win_upd_clear && !win_upd_slot |->
      win_lag_ins && !win_lead_ins && !win_lead_rem && !win_lag_rem && !chk_slots_q);

  a_first_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_take |-> ##FIRST_BEAT win_upd_slot && win_cut_first && win_cut_range == '0);

  a_slot_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_upd_slot && !win_cut_last |=> !win_upd_slot [* PK_SLOT - 1] ##1 win_upd_slot);

  a_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_upd_slot && chk_slots_q |-> win_cut_range == chk_next_range_q && !win_cut_first);

  a_in_use :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_upd_slot |-> win_lead_use || win_lag_use);

  a_lag_use :
  assert property (@(posedge clk) disable iff (!rst_n) win_upd_slot |-> win_lag_use == win_lag_ins);

  a_lead_remove :
  assert property (@(posedge clk) disable iff (!rst_n) win_lead_rem |-> win_lead_use && win_lead_ins);

  a_lag_remove :
  assert property (@(posedge clk) disable iff (!rst_n) win_lag_rem |-> win_upd_slot && !win_cut_first);

endmodule

bind pk_win pk_win_chk #(
    .WIN_MAX  (WIN_MAX),
    .BUF_DEPTH(BUF_DEPTH)
) u_pk_win_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .csr_n         (csr_n),
    .csr_g         (csr_g),
    .ing_desc_valid(ing_desc_valid),
    .ing_desc_len  (ing_desc_len),
    .rpt_busy      (rpt_busy),
    .win_take      (win_take),
    .win_release   (win_release),
    .win_idle      (win_idle),
    .win_rd_en     (win_rd_en),
    .win_rd_addr   (win_rd_addr),
    .win_upd_valid (win_upd_valid),
    .win_upd_clear (win_upd_clear),
    .win_upd_slot  (win_upd_slot),
    .win_lead_ins  (win_lead_ins),
    .win_lead_rem  (win_lead_rem),
    .win_lag_ins   (win_lag_ins),
    .win_lag_rem   (win_lag_rem),
    .win_cut_range (win_cut_range),
    .win_cut_first (win_cut_first),
    .win_cut_last  (win_cut_last),
    .win_lead_use  (win_lead_use),
    .win_lag_use   (win_lag_use)
);
