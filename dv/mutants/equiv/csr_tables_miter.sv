// =============================================================================
// csr_tables_miter.sv : table unit against a mutant copy
// =============================================================================

module csr_tables_miter (
    input logic        clk,
    input logic        rst_n,
    input logic        tab_wr_en,
    input logic [ 1:0] tab_wr_sel,
    input logic [ 5:0] tab_index,
    input logic [19:0] tab_wr_data,
    input logic        tab_copy
);

  localparam int WIN_MAX = 8;
  localparam int K_MAX = WIN_MAX / 2;
  localparam int TAB_W = 20;

  logic [TAB_W-1:0] gold_rd[4];
  logic [TAB_W-1:0] gate_rd[4];
  logic [(WIN_MAX-1)*TAB_W-1:0] gold_cen_full;
  logic [(WIN_MAX-1)*TAB_W-1:0] gate_cen_full;
  logic [WIN_MAX*TAB_W-1:0] gold_thr_full;
  logic [WIN_MAX*TAB_W-1:0] gate_thr_full;
  logic [(K_MAX-1)*TAB_W-1:0] gold_cen_edge;
  logic [(K_MAX-1)*TAB_W-1:0] gate_cen_edge;
  logic [K_MAX*TAB_W-1:0] gold_thr_edge;
  logic [K_MAX*TAB_W-1:0] gate_thr_edge;

  pk_csr_tables #(
      .WIN_MAX(WIN_MAX)
  ) u_gold (
      .clk            (clk),
      .rst_n          (rst_n),
      .tab_wr_en      (tab_wr_en),
      .tab_wr_sel     (tab_wr_sel),
      .tab_index      (tab_index),
      .tab_wr_data    (tab_wr_data),
      .tab_copy       (tab_copy),
      .tab_rd_cen_full(gold_rd[0]),
      .tab_rd_thr_full(gold_rd[1]),
      .tab_rd_cen_edge(gold_rd[2]),
      .tab_rd_thr_edge(gold_rd[3]),
      .csr_cen_full   (gold_cen_full),
      .csr_thr_full   (gold_thr_full),
      .csr_cen_edge   (gold_cen_edge),
      .csr_thr_edge   (gold_thr_edge)
  );

  pk_csr_tables_gate #(
      .WIN_MAX(WIN_MAX)
  ) u_gate (
      .clk            (clk),
      .rst_n          (rst_n),
      .tab_wr_en      (tab_wr_en),
      .tab_wr_sel     (tab_wr_sel),
      .tab_index      (tab_index),
      .tab_wr_data    (tab_wr_data),
      .tab_copy       (tab_copy),
      .tab_rd_cen_full(gate_rd[0]),
      .tab_rd_thr_full(gate_rd[1]),
      .tab_rd_cen_edge(gate_rd[2]),
      .tab_rd_thr_edge(gate_rd[3]),
      .csr_cen_full   (gate_cen_full),
      .csr_thr_full   (gate_thr_full),
      .csr_cen_edge   (gate_cen_edge),
      .csr_thr_edge   (gate_thr_edge)
  );

  logic init_done = 1'b0;

  always_ff @(posedge clk) init_done <= 1'b1;

  always_comb begin
    if (!init_done) assume (!rst_n);
  end

  // Every input is free, so both copies must agree on every read port, the
  // active tables and each shadow word.
  always_comb begin
    if (init_done && rst_n) begin
      for (int t = 0; t < 4; t++) assert (gold_rd[t] == gate_rd[t]);
      assert (gold_cen_full == gate_cen_full);
      assert (gold_thr_full == gate_thr_full);
      assert (gold_cen_edge == gate_cen_edge);
      assert (gold_thr_edge == gate_thr_edge);
      for (int e = 0; e < WIN_MAX - 1; e++)
      assert (u_gold.sh_cen_full_q[e] == u_gate.sh_cen_full_q[e]);
      for (int e = 0; e < WIN_MAX; e++) assert (u_gold.sh_thr_full_q[e] == u_gate.sh_thr_full_q[e]);
      for (int e = 0; e < K_MAX - 1; e++)
      assert (u_gold.sh_cen_edge_q[e] == u_gate.sh_cen_edge_q[e]);
      for (int e = 0; e < K_MAX; e++) assert (u_gold.sh_thr_edge_q[e] == u_gate.sh_thr_edge_q[e]);
    end
  end

endmodule
