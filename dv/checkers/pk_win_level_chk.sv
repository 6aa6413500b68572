// =============================================================================
// pk_win_level_chk.sv : CUT level assertions of the sequencer
// =============================================================================

module pk_win_level_chk #(
    parameter BUF_DEPTH = 4096
) (
    input logic                                                 clk,
    // disable iff samples the reset that the tracking flops take asynchronously
    /* verilator lint_off SYNCASYNCNET */
    input logic                                                 rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic                                                 win_rd_en,
    input logic [((BUF_DEPTH > 1) ? $clog2(BUF_DEPTH) : 1)-1:0] win_rd_addr,
    input logic [                                         35:0] ing_rd_data,
    input logic [                                         15:0] win_level_cnv,
    input logic                                                 win_upd_slot,
    input logic [                                         11:0] win_cut_range,
    input logic [                                         15:0] win_cut_level
);

  // Only the schedule figures of the shared definitions are used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Schedule figures
  // ---------------------------------------------------------------------------
  localparam ADDR_W = $bits(win_rd_addr);
  localparam READ_TO_BEAT = 9;
  localparam DATA_TO_BEAT = READ_TO_BEAT - PK_BANK_RD_LAT;
  localparam CNV_TO_BEAT = DATA_TO_BEAT - PK_LOG2_LAT;

  // ---------------------------------------------------------------------------
  // Reads, bank data and converter levels in flight
  // ---------------------------------------------------------------------------
  logic [        READ_TO_BEAT-1:0] read_hist_q;
  logic [ READ_TO_BEAT*ADDR_W-1:0] addr_hist_q;
  logic [     DATA_TO_BEAT*36-1:0] data_hist_q;
  logic [CNV_TO_BEAT*PK_LVL_W-1:0] cnv_hist_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_hist_q <= '0;
      addr_hist_q <= '0;
      data_hist_q <= '0;
      cnv_hist_q  <= '0;
    end else begin
      read_hist_q <= {read_hist_q[READ_TO_BEAT-2:0], win_rd_en};
      addr_hist_q <= {addr_hist_q[(READ_TO_BEAT-1)*ADDR_W-1:0], win_rd_addr};
      data_hist_q <= {data_hist_q[(DATA_TO_BEAT-1)*36-1:0], ing_rd_data};
      cnv_hist_q  <= {cnv_hist_q[(CNV_TO_BEAT-1)*PK_LVL_W-1:0], win_level_cnv};
    end
  end

  wire                 cut_read = read_hist_q[READ_TO_BEAT-1];
  wire  [  ADDR_W-1:0] cut_addr = addr_hist_q[READ_TO_BEAT*ADDR_W-1-:ADDR_W];
  wire  [        35:0] cut_data = data_hist_q[DATA_TO_BEAT*36-1-:36];
  wire  [PK_LVL_W-1:0] cut_cnv = cnv_hist_q[CNV_TO_BEAT*PK_LVL_W-1-:PK_LVL_W];

  // exact level of zero and of a power of two
  wire                 cut_single = $countones(cut_data) <= 1;
  logic [PK_LVL_W-1:0] cut_exact;

  always_comb begin
    cut_exact = '0;
    for (int i = 0; i < 36; i++) begin
      if (cut_data[i]) cut_exact = PK_LVL_W'(i * 1024);
    end
  end

  // ---------------------------------------------------------------------------
  // CUT level
  // ---------------------------------------------------------------------------
  a_cut_level :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_upd_slot && cut_read |->
      win_cut_range[ADDR_W-1:0] == cut_addr && win_cut_level == cut_cnv);

  a_cut_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_upd_slot && cut_read && cut_single |-> win_cut_level == cut_exact);

endmodule

bind pk_win pk_win_level_chk #(
    .BUF_DEPTH(BUF_DEPTH)
) u_pk_win_level_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .win_rd_en    (win_rd_en),
    .win_rd_addr  (win_rd_addr),
    .ing_rd_data  (ing_rd_data),
    .win_level_cnv(win_level_cnv),
    .win_upd_slot (win_upd_slot),
    .win_cut_range(win_cut_range),
    .win_cut_level(win_cut_level)
);
