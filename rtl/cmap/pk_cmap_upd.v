// =============================================================================
// pk_cmap_upd.v : end-of-visit row update
// =============================================================================

module pk_cmap_upd (
    clk,
    rst_n,
    upd_start,
    upd_cells,
    upd_groups,
    upd_k,
    upd_count,
    upd_busy,
    upd_done,
    acc_rd_en,
    acc_rd_addr,
    acc_rd_data,
    acc_wr_en,
    acc_wr_addr,
    acc_wr_data,
    row_en,
    row_we,
    row_addr,
    row_wdata,
    row_rdata
);

  `include "pk_cmap_defs.vh"

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam ENTRY_W = CMAP_ENTRY_W;
  localparam WORD_W = CMAP_AXI_DW;
  localparam CELLS_W = CMAP_CELLS_W;
  localparam CELL_W = CMAP_CELL_W;
  localparam ROW_AW = CMAP_BEAT_W;
  localparam PHASE_W = 3;  // two cycles per map cell, four cells per word
  localparam LANE_W = 2;
  localparam TAG_W = ENTRY_W + 1;
  localparam STEP_W = CMAP_DIFF_W + 1;
  localparam LOG_W = 4;

  localparam [PHASE_W-1:0] PHASE_READ = 3'd0;
  localparam [PHASE_W-1:0] PHASE_LAST = 3'd7;
  localparam [LANE_W-1:0] LANE_LAST = 2'd3;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire upd_start;
  input wire [CELLS_W-1:0] upd_cells;
  input wire [CMAP_GROUPS_W-1:0] upd_groups;
  input wire [CMAP_K_W-1:0] upd_k;
  input wire [CMAP_COUNT_W-1:0] upd_count;
  output reg upd_busy;
  output reg upd_done;
  output wire acc_rd_en;
  output wire [CELL_W-1:0] acc_rd_addr;
  input wire [CMAP_SUM_W-1:0] acc_rd_data;
  output wire acc_wr_en;
  output wire [CELL_W-1:0] acc_wr_addr;
  output wire [CMAP_SUM_W-1:0] acc_wr_data;
  output wire row_en;
  output wire row_we;
  output wire [ROW_AW-1:0] row_addr;
  output wire [WORD_W-1:0] row_wdata;
  input wire [WORD_W-1:0] row_rdata;

  // ---------------------------------------------------------------------------
  // Row parameters
  // ---------------------------------------------------------------------------
  // floor(log2(c + 1)) for c of 0 to 255
  function automatic [LOG_W-1:0] log2_floor;
    input [CMAP_COUNT_W:0] value;
    integer bit_index;
    begin
      log2_floor = {LOG_W{1'b0}};
      for (bit_index = 1; bit_index <= CMAP_COUNT_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) begin
          log2_floor = bit_index[LOG_W-1:0];
        end
      end
    end
  endfunction

  // A new row (c = 0) gets k = 0 and so takes x, like K = 0.
  wire [LOG_W-1:0] start_log = log2_floor({1'b0, upd_count} + 1'b1);
  wire [CMAP_K_W-1:0] start_k = (start_log > {1'b0, upd_k}) ? upd_k : start_log[CMAP_K_W-1:0];
  // Only the word bits of n - 1 are kept, and n is at most 1024.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CELLS_W-1:0] start_last_cell = upd_cells - 1'b1;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [CELLS_W-1:0] row_cells_q;
  reg [CMAP_GROUPS_W-1:0] row_groups_q;
  reg [CMAP_K_W-1:0] row_k_q;
  reg row_plain_q;
  reg [ROW_AW-1:0] row_last_word_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_cells_q     <= {CELLS_W{1'b0}};
      row_groups_q    <= {CMAP_GROUPS_W{1'b0}};
      row_k_q         <= {CMAP_K_W{1'b0}};
      row_plain_q     <= 1'b0;
      row_last_word_q <= {ROW_AW{1'b0}};
    end else if (upd_start && !upd_busy) begin
      row_cells_q     <= upd_cells;
      row_groups_q    <= upd_groups;
      row_k_q         <= start_k;
      row_plain_q     <= (start_k == 0);
      row_last_word_q <= start_last_cell[CELLS_W-2:LANE_W];
    end
  end

  // ---------------------------------------------------------------------------
  // Issue: row word read, then read and clear of four accumulator entries
  // ---------------------------------------------------------------------------
  reg iss_active_q;
  reg [ROW_AW-1:0] iss_word_q;
  reg [PHASE_W-1:0] iss_phase_q;

  wire iss_last = iss_active_q && (iss_phase_q == PHASE_LAST) && (iss_word_q == row_last_word_q);
  wire [LANE_W-1:0] iss_lane = iss_phase_q[PHASE_W-1:1];
  wire [CELL_W-1:0] iss_cell = {iss_word_q, iss_lane};
  wire iss_live = ({1'b0, iss_cell} < row_cells_q);
  wire iss_token = iss_active_q && !iss_phase_q[0];
  wire iss_row_rd = iss_active_q && (iss_phase_q == PHASE_READ);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_active_q <= 1'b0;
      iss_word_q   <= {ROW_AW{1'b0}};
      iss_phase_q  <= {PHASE_W{1'b0}};
    end else if (upd_start && !upd_busy) begin
      iss_active_q <= 1'b1;
      iss_word_q   <= {ROW_AW{1'b0}};
      iss_phase_q  <= {PHASE_W{1'b0}};
    end else if (iss_active_q) begin
      iss_phase_q <= iss_phase_q + 1'b1;
      if (iss_phase_q == PHASE_LAST) begin
        iss_word_q <= iss_word_q + 1'b1;
      end
      if (iss_last) begin
        iss_active_q <= 1'b0;
      end
    end
  end

  // Entries past n pass through unchanged and touch no accumulator entry
  assign acc_rd_en   = iss_token && iss_live;
  assign acc_rd_addr = iss_cell;
  assign acc_wr_en   = iss_active_q && iss_phase_q[0] && iss_live;
  assign acc_wr_addr = iss_cell;
  assign acc_wr_data = {CMAP_SUM_W{1'b0}};

  // ---------------------------------------------------------------------------
  // Operands of each map cell
  // ---------------------------------------------------------------------------
  reg tok_valid_q;
  reg tok_live_q;
  reg [LANE_W-1:0] tok_lane_q;
  reg row_rd_q;
  reg [WORD_W-1:0] old_word_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tok_valid_q <= 1'b0;
      tok_live_q  <= 1'b0;
      tok_lane_q  <= {LANE_W{1'b0}};
      row_rd_q    <= 1'b0;
      old_word_q  <= {WORD_W{1'b0}};
    end else begin
      tok_valid_q <= iss_token;
      tok_live_q  <= iss_live;
      tok_lane_q  <= iss_lane;
      row_rd_q    <= iss_row_rd;
      if (row_rd_q) begin
        old_word_q <= row_rdata;
      end
    end
  end

  // The row word arrives with the first cell's sum
  wire [WORD_W-1:0] old_word = row_rd_q ? row_rdata : old_word_q;
  wire [ENTRY_W-1:0] tok_old = old_word[tok_lane_q*ENTRY_W+:ENTRY_W];
  wire [CMAP_SUM_W-1:0] tok_sum = tok_live_q ? acc_rd_data : {CMAP_SUM_W{1'b0}};

  // ---------------------------------------------------------------------------
  // Mean
  // ---------------------------------------------------------------------------
  wire div_valid;
  wire [ENTRY_W-1:0] div_mean;
  wire [TAG_W-1:0] div_tag;

  pk_cmap_div #(
      .TAG_W(TAG_W)
  ) u_div (
      .clk          (clk),
      .rst_n        (rst_n),
      .div_in_valid (tok_valid_q),
      .div_in_sum   (tok_sum),
      .div_in_groups(row_groups_q),
      .div_in_tag   ({tok_live_q, tok_old}),
      .div_out_valid(div_valid),
      .div_out_mean (div_mean),
      .div_out_tag  (div_tag)
  );

  // ---------------------------------------------------------------------------
  // Recursive update
  // ---------------------------------------------------------------------------
  wire div_live = div_tag[TAG_W-1];
  wire [ENTRY_W-1:0] div_old = div_tag[ENTRY_W-1:0];

  wire [CMAP_DIFF_W-1:0] upd_diff = {1'b0, div_mean} - {1'b0, div_old};
  wire [STEP_W-1:0] upd_half = {{(STEP_W - 1) {1'b0}}, 1'b1} << row_k_q >> 1;
  wire signed [STEP_W-1:0] upd_biased = $signed(
      {upd_diff[CMAP_DIFF_W-1], upd_diff}
  ) + $signed(
      upd_half
  );
  wire signed [STEP_W-1:0] upd_step = upd_biased >>> row_k_q;
  // m' lies between m and x, so its upper bits are zero.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [STEP_W-1:0] upd_sum = {2'b00, div_old} + upd_step;
  /* verilator lint_on UNUSEDSIGNAL */

  reg upd_valid_q;
  reg [ENTRY_W-1:0] upd_entry_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_valid_q <= 1'b0;
      upd_entry_q <= {ENTRY_W{1'b0}};
    end else begin
      upd_valid_q <= div_valid;
      if (div_valid) begin
        if (!div_live) begin
          upd_entry_q <= div_old;
        end else if (row_plain_q) begin
          upd_entry_q <= div_mean;
        end else begin
          upd_entry_q <= upd_sum[ENTRY_W-1:0];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Word assembly and write back
  // ---------------------------------------------------------------------------
  reg [LANE_W-1:0] asm_lane_q;
  reg [3*ENTRY_W-1:0] asm_low_q;
  reg [ROW_AW-1:0] wr_word_q;

  wire row_wr = upd_valid_q && (asm_lane_q == LANE_LAST);
  wire row_wr_last = row_wr && (wr_word_q == row_last_word_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asm_lane_q <= {LANE_W{1'b0}};
      asm_low_q  <= {(3 * ENTRY_W) {1'b0}};
      wr_word_q  <= {ROW_AW{1'b0}};
    end else if (upd_start && !upd_busy) begin
      asm_lane_q <= {LANE_W{1'b0}};
      wr_word_q  <= {ROW_AW{1'b0}};
    end else if (upd_valid_q) begin
      asm_lane_q <= asm_lane_q + 1'b1;
      asm_low_q  <= {upd_entry_q, asm_low_q[3*ENTRY_W-1:ENTRY_W]};
      if (row_wr) begin
        wr_word_q <= wr_word_q + 1'b1;
      end
    end
  end

  // Reads fall on phase 0 and writes on phase 1, so the port never sees both.
  assign row_en    = iss_row_rd || row_wr;
  assign row_we    = row_wr;
  assign row_addr  = row_wr ? wr_word_q : iss_word_q;
  assign row_wdata = {upd_entry_q, asm_low_q};

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_busy <= 1'b0;
      upd_done <= 1'b0;
    end else begin
      upd_done <= row_wr_last;
      if (upd_start && !upd_busy) begin
        upd_busy <= 1'b1;
      end else if (row_wr_last) begin
        upd_busy <= 1'b0;
      end
    end
  end

endmodule
