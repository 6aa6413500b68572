// =============================================================================
// pk_csr_tables.v : shadow and active per-depth constant tables
// =============================================================================

module pk_csr_tables #(
    parameter WIN_MAX = 48
) (
    clk,
    rst_n,
    tab_wr_en,
    tab_wr_sel,
    tab_index,
    tab_wr_data,
    tab_copy,
    tab_rd_cen_full,
    tab_rd_thr_full,
    tab_rd_cen_edge,
    tab_rd_thr_edge,
    csr_cen_full,
    csr_thr_full,
    csr_cen_edge,
    csr_thr_edge
);

  // The shared definitions hold every unit's figures, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam K_MAX = WIN_MAX / 2;
  localparam CEN_F_N = WIN_MAX - 1;
  localparam THR_F_N = WIN_MAX;
  localparam CEN_E_N = K_MAX - 1;
  localparam THR_E_N = K_MAX;
  localparam CEN_F_W = CEN_F_N * PK_TAB_W;
  localparam THR_F_W = THR_F_N * PK_TAB_W;
  localparam CEN_E_W = CEN_E_N * PK_TAB_W;
  localparam THR_E_W = THR_E_N * PK_TAB_W;
  localparam SEL_W = 2;

  // Table select codes
  localparam [SEL_W-1:0] TAB_CEN_FULL = 2'd0;
  localparam [SEL_W-1:0] TAB_THR_FULL = 2'd1;
  localparam [SEL_W-1:0] TAB_CEN_EDGE = 2'd2;
  localparam [SEL_W-1:0] TAB_THR_EDGE = 2'd3;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire tab_wr_en;
  input wire [SEL_W-1:0] tab_wr_sel;
  input wire [PK_N_W-1:0] tab_index;
  input wire [PK_TAB_W-1:0] tab_wr_data;
  input wire tab_copy;
  output wire [PK_TAB_W-1:0] tab_rd_cen_full;
  output wire [PK_TAB_W-1:0] tab_rd_thr_full;
  output wire [PK_TAB_W-1:0] tab_rd_cen_edge;
  output wire [PK_TAB_W-1:0] tab_rd_thr_edge;
  output wire [CEN_F_W-1:0] csr_cen_full;
  output wire [THR_F_W-1:0] csr_thr_full;
  output wire [CEN_E_W-1:0] csr_cen_edge;
  output wire [THR_E_W-1:0] csr_thr_edge;

  // ---------------------------------------------------------------------------
  // Shadow tables
  // ---------------------------------------------------------------------------
  // Entry k of a table sits in word k-1. The address decoder only passes
  // indices that exist in the selected table.
  reg [PK_TAB_W-1:0] sh_cen_full_q[0:CEN_F_N-1];
  reg [PK_TAB_W-1:0] sh_thr_full_q[0:THR_F_N-1];
  reg [PK_TAB_W-1:0] sh_cen_edge_q[0:CEN_E_N-1];
  reg [PK_TAB_W-1:0] sh_thr_edge_q[0:THR_E_N-1];

  reg [PK_TAB_W-1:0] act_cen_full[0:CEN_F_N-1];
  reg [PK_TAB_W-1:0] act_thr_full[0:THR_F_N-1];
  reg [PK_TAB_W-1:0] act_cen_edge[0:CEN_E_N-1];
  reg [PK_TAB_W-1:0] act_thr_edge[0:THR_E_N-1];

  wire [PK_N_W-1:0] tab_word = tab_index - 1'b1;

  genvar entry;
  generate
    for (entry = 0; entry < CEN_F_N; entry = entry + 1) begin : g_cen_full
      wire entry_wr = tab_wr_en && (tab_wr_sel == TAB_CEN_FULL) && (tab_word == entry);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sh_cen_full_q[entry] <= {PK_TAB_W{1'b0}};
        end else if (entry_wr) begin
          sh_cen_full_q[entry] <= tab_wr_data;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          act_cen_full[entry] <= {PK_TAB_W{1'b0}};
        end else if (tab_copy) begin
          act_cen_full[entry] <= sh_cen_full_q[entry];
        end
      end

      assign csr_cen_full[entry*PK_TAB_W+:PK_TAB_W] = act_cen_full[entry];
    end

    for (entry = 0; entry < THR_F_N; entry = entry + 1) begin : g_thr_full
      wire entry_wr = tab_wr_en && (tab_wr_sel == TAB_THR_FULL) && (tab_word == entry);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sh_thr_full_q[entry] <= {PK_TAB_W{1'b0}};
        end else if (entry_wr) begin
          sh_thr_full_q[entry] <= tab_wr_data;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          act_thr_full[entry] <= {PK_TAB_W{1'b0}};
        end else if (tab_copy) begin
          act_thr_full[entry] <= sh_thr_full_q[entry];
        end
      end

      assign csr_thr_full[entry*PK_TAB_W+:PK_TAB_W] = act_thr_full[entry];
    end

    for (entry = 0; entry < CEN_E_N; entry = entry + 1) begin : g_cen_edge
      wire entry_wr = tab_wr_en && (tab_wr_sel == TAB_CEN_EDGE) && (tab_word == entry);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sh_cen_edge_q[entry] <= {PK_TAB_W{1'b0}};
        end else if (entry_wr) begin
          sh_cen_edge_q[entry] <= tab_wr_data;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          act_cen_edge[entry] <= {PK_TAB_W{1'b0}};
        end else if (tab_copy) begin
          act_cen_edge[entry] <= sh_cen_edge_q[entry];
        end
      end

      assign csr_cen_edge[entry*PK_TAB_W+:PK_TAB_W] = act_cen_edge[entry];
    end

    for (entry = 0; entry < THR_E_N; entry = entry + 1) begin : g_thr_edge
      wire entry_wr = tab_wr_en && (tab_wr_sel == TAB_THR_EDGE) && (tab_word == entry);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sh_thr_edge_q[entry] <= {PK_TAB_W{1'b0}};
        end else if (entry_wr) begin
          sh_thr_edge_q[entry] <= tab_wr_data;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          act_thr_edge[entry] <= {PK_TAB_W{1'b0}};
        end else if (tab_copy) begin
          act_thr_edge[entry] <= sh_thr_edge_q[entry];
        end
      end

      assign csr_thr_edge[entry*PK_TAB_W+:PK_TAB_W] = act_thr_edge[entry];
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Shadow read ports
  // ---------------------------------------------------------------------------
  // Each table is read through a power-of-two view whose spare words are
  // zero, so that no index can pass the end of an array. Out-of-range words
  // read as zero and are refused by the address decoder.
  localparam CEN_F_IW = (CEN_F_N > 1) ? $clog2(CEN_F_N) : 1;
  localparam THR_F_IW = (THR_F_N > 1) ? $clog2(THR_F_N) : 1;
  localparam CEN_E_IW = (CEN_E_N > 1) ? $clog2(CEN_E_N) : 1;
  localparam THR_E_IW = (THR_E_N > 1) ? $clog2(THR_E_N) : 1;
  localparam CEN_F_SLOTS = 1 << CEN_F_IW;
  localparam THR_F_SLOTS = 1 << THR_F_IW;
  localparam CEN_E_SLOTS = 1 << CEN_E_IW;
  localparam THR_E_SLOTS = 1 << THR_E_IW;

  localparam [PK_N_W-1:0] CEN_F_LIM = CEN_F_N[PK_N_W-1:0];
  localparam [PK_N_W-1:0] THR_F_LIM = THR_F_N[PK_N_W-1:0];
  localparam [PK_N_W-1:0] CEN_E_LIM = CEN_E_N[PK_N_W-1:0];
  localparam [PK_N_W-1:0] THR_E_LIM = THR_E_N[PK_N_W-1:0];

  wire [PK_TAB_W-1:0] sh_cen_full[0:CEN_F_SLOTS-1];
  wire [PK_TAB_W-1:0] sh_thr_full[0:THR_F_SLOTS-1];
  wire [PK_TAB_W-1:0] sh_cen_edge[0:CEN_E_SLOTS-1];
  wire [PK_TAB_W-1:0] sh_thr_edge[0:THR_E_SLOTS-1];

  genvar slot;
  generate
    for (slot = 0; slot < CEN_F_SLOTS; slot = slot + 1) begin : g_cen_full_view
      if (slot < CEN_F_N) begin : g_word
        assign sh_cen_full[slot] = sh_cen_full_q[slot];
      end else begin : g_spare
        assign sh_cen_full[slot] = {PK_TAB_W{1'b0}};
      end
    end

    for (slot = 0; slot < THR_F_SLOTS; slot = slot + 1) begin : g_thr_full_view
      if (slot < THR_F_N) begin : g_word
        assign sh_thr_full[slot] = sh_thr_full_q[slot];
      end else begin : g_spare
        assign sh_thr_full[slot] = {PK_TAB_W{1'b0}};
      end
    end

    for (slot = 0; slot < CEN_E_SLOTS; slot = slot + 1) begin : g_cen_edge_view
      if (slot < CEN_E_N) begin : g_word
        assign sh_cen_edge[slot] = sh_cen_edge_q[slot];
      end else begin : g_spare
        assign sh_cen_edge[slot] = {PK_TAB_W{1'b0}};
      end
    end

    for (slot = 0; slot < THR_E_SLOTS; slot = slot + 1) begin : g_thr_edge_view
      if (slot < THR_E_N) begin : g_word
        assign sh_thr_edge[slot] = sh_thr_edge_q[slot];
      end else begin : g_spare
        assign sh_thr_edge[slot] = {PK_TAB_W{1'b0}};
      end
    end
  endgenerate

  wire [CEN_F_IW-1:0] cen_full_word = tab_word[CEN_F_IW-1:0];
  wire [THR_F_IW-1:0] thr_full_word = tab_word[THR_F_IW-1:0];
  wire [CEN_E_IW-1:0] cen_edge_word = tab_word[CEN_E_IW-1:0];
  wire [THR_E_IW-1:0] thr_edge_word = tab_word[THR_E_IW-1:0];

  assign tab_rd_cen_full = (tab_word < CEN_F_LIM) ? sh_cen_full[cen_full_word] : {PK_TAB_W{1'b0}};
  assign tab_rd_thr_full = (tab_word < THR_F_LIM) ? sh_thr_full[thr_full_word] : {PK_TAB_W{1'b0}};
  assign tab_rd_cen_edge = (tab_word < CEN_E_LIM) ? sh_cen_edge[cen_edge_word] : {PK_TAB_W{1'b0}};
  assign tab_rd_thr_edge = (tab_word < THR_E_LIM) ? sh_thr_edge[thr_edge_word] : {PK_TAB_W{1'b0}};

endmodule
