// =============================================================================
// pk_cmap_cell_formal.sv : clutter map cell path return latency harness
// =============================================================================

module pk_cmap_cell_formal (
    input logic clk,
    input logic rst_n,

    // tap and the visit unit's decisions
    input logic        tap_valid,
    input logic [11:0] tap_range,
    input logic [15:0] tap_level,
    input logic        tap_first,
    input logic        tap_last,
    input logic        dec_beat,
    input logic        dec_load,
    input logic        dec_valid,
    input logic        dec_acc,
    input logic        dec_acc_first,
    input logic [ 1:0] dec_buf,
    input logic        dec_acc_sel,
    input logic [ 2:0] dec_rs,
    input logic [15:0] dec_offset,

    // buffer and accumulator read data
    input logic [191:0] buf_rdata,
    input logic [ 47:0] acc_rdata
);

  localparam int LAT = 6;

  // ---------------------------------------------------------------------------
  // Reset in the first cycle, then at any time
  // ---------------------------------------------------------------------------
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb if (init_q) assume (!rst_n);

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  logic        s1_valid;
  logic        s1_first;
  logic        s1_last;
  logic        cell_rd_en;
  logic [ 1:0] cell_rd_buf;
  logic [ 7:0] cell_rd_addr;
  logic        cell_acc_en;
  logic        cell_acc_we;
  logic        cell_acc_sel;
  logic [ 9:0] cell_acc_addr;
  logic [23:0] cell_acc_wdata;
  logic [ 1:0] cell_acc_busy;
  logic        map_valid;
  logic [15:0] map_threshold;

  pk_cmap_cell u_cell (
      .clk           (clk),
      .rst_n         (rst_n),
      .tap_valid     (tap_valid),
      .tap_range     (tap_range),
      .tap_level     (tap_level),
      .tap_first     (tap_first),
      .tap_last      (tap_last),
      .s1_valid      (s1_valid),
      .s1_first      (s1_first),
      .s1_last       (s1_last),
      .dec_beat      (dec_beat),
      .dec_load      (dec_load),
      .dec_valid     (dec_valid),
      .dec_acc       (dec_acc),
      .dec_acc_first (dec_acc_first),
      .dec_buf       (dec_buf),
      .dec_acc_sel   (dec_acc_sel),
      .dec_rs        (dec_rs),
      .dec_offset    (dec_offset),
      .cell_rd_en    (cell_rd_en),
      .cell_rd_buf   (cell_rd_buf),
      .cell_rd_addr  (cell_rd_addr),
      .buf_rdata     (buf_rdata),
      .cell_acc_en   (cell_acc_en),
      .cell_acc_we   (cell_acc_we),
      .cell_acc_sel  (cell_acc_sel),
      .cell_acc_addr (cell_acc_addr),
      .cell_acc_wdata(cell_acc_wdata),
      .acc_rdata     (acc_rdata),
      .cell_acc_busy (cell_acc_busy),
      .map_valid     (map_valid),
      .map_threshold (map_threshold)
  );

  // ---------------------------------------------------------------------------
  // Decisions as the visit unit takes them
  // ---------------------------------------------------------------------------
  // A group is loaded at its first beat, one stage after the tap, and its
  // later beats follow it only while it is live. The proof of the whole
  // block checks these rules on the visit unit.
  always_comb begin
    if (dec_beat) assume (s1_valid);
    if (dec_load) assume (s1_valid && s1_first && dec_beat);
    if (s1_valid && s1_first) assume (dec_beat == dec_load);
    if (dec_load) assume (dec_buf != 2'd3);
  end

  // ---------------------------------------------------------------------------
  // Expected return
  // ---------------------------------------------------------------------------
  logic [LAT-1:0] beat_q;
  logic [LAT-2:0] expect_q;
  logic           group_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q        <= '0;
      expect_q      <= '0;
      group_valid_q <= 1'b0;
    end else begin
      beat_q   <= {beat_q[LAT-2:0], tap_valid};
      expect_q <= {expect_q[LAT-3:0], dec_beat && (dec_load ? dec_valid : group_valid_q)};
      if (dec_load) group_valid_q <= dec_valid;
    end
  end

  always_comb if (rst_n) begin
    if (map_valid) assert (beat_q[LAT-1]);
    assert (map_valid == expect_q[LAT-2]);
    if (!map_valid) assert (map_threshold == 16'h0000);
  end

  // ---------------------------------------------------------------------------
  // Invariants for the induction
  // ---------------------------------------------------------------------------
  always_comb if (rst_n) begin
    assert (s1_valid == beat_q[0]);
    assert (group_valid_q == u_cell.grp_valid_q);
    if (u_cell.s2_beat) assert (beat_q[1]);
    assert (u_cell.cell_rd_en == expect_q[1]);
    assert (u_cell.s4_valid == expect_q[2]);
    assert (u_cell.s5_valid == expect_q[3]);
    if (expect_q[1]) assert (beat_q[2]);
    if (expect_q[2]) assert (beat_q[3]);
    if (expect_q[3]) assert (beat_q[4]);
    if (expect_q[4]) assert (beat_q[5]);
    if (expect_q[0]) assert (beat_q[1] && u_cell.s2_beat);
    if (u_cell.s2_beat) assert (expect_q[0] == u_cell.grp_valid_q);
  end

endmodule
