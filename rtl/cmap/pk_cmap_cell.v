// =============================================================================
// pk_cmap_cell.v : per-cell map lookup and level accumulation
// =============================================================================

module pk_cmap_cell (
    clk,
    rst_n,
    tap_valid,
    tap_range,
    tap_level,
    tap_first,
    tap_last,
    s1_valid,
    s1_first,
    s1_last,
    dec_beat,
    dec_load,
    dec_valid,
    dec_acc,
    dec_acc_first,
    dec_buf,
    dec_acc_sel,
    dec_rs,
    dec_offset,
    cell_rd_en,
    cell_rd_buf,
    cell_rd_addr,
    buf_rdata,
    cell_acc_en,
    cell_acc_we,
    cell_acc_sel,
    cell_acc_addr,
    cell_acc_wdata,
    acc_rdata,
    cell_acc_busy,
    map_valid,
    map_threshold
);

  `include "pk_cmap_link.vh"
  `include "pk_cmap_defs.vh"

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam RNG_W = PK_CMAP_RNG_W;
  localparam LVL_W = PK_CMAP_LVL_W;
  localparam CELL_W = CMAP_CELL_W;
  localparam SUM_W = CMAP_SUM_W;
  localparam WORD_W = CMAP_AXI_DW;
  localparam ROW_AW = CMAP_BEAT_W;
  localparam NB = 3;
  localparam BUF_W = 2;
  localparam LANE_W = 2;
  localparam PIPE_LAT = 6;  // tap to return through the stages below
  localparam PAD = PK_CMAP_LAT - PIPE_LAT;

  localparam [LVL_W-1:0] LVL_MAX = {LVL_W{1'b1}};

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire tap_valid;
  input wire [RNG_W-1:0] tap_range;
  input wire [LVL_W-1:0] tap_level;
  input wire tap_first;
  input wire tap_last;
  output reg s1_valid;
  output reg s1_first;
  output reg s1_last;
  input wire dec_beat;
  input wire dec_load;
  input wire dec_valid;
  input wire dec_acc;
  input wire dec_acc_first;
  input wire [BUF_W-1:0] dec_buf;
  input wire dec_acc_sel;
  input wire [CMAP_RS_W-1:0] dec_rs;
  input wire [CMAP_OFFSET_W-1:0] dec_offset;
  output reg cell_rd_en;
  output reg [BUF_W-1:0] cell_rd_buf;
  output reg [ROW_AW-1:0] cell_rd_addr;
  input wire [NB*WORD_W-1:0] buf_rdata;
  output wire cell_acc_en;
  output wire cell_acc_we;
  output wire cell_acc_sel;
  output wire [CELL_W-1:0] cell_acc_addr;
  output wire [SUM_W-1:0] cell_acc_wdata;
  input wire [2*SUM_W-1:0] acc_rdata;
  output wire [1:0] cell_acc_busy;
  output wire map_valid;
  output wire [LVL_W-1:0] map_threshold;

  // ===========================================================================
  // Stage 1: tap capture
  // ===========================================================================
  reg [RNG_W-1:0] s1_range;
  reg [LVL_W-1:0] s1_level;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_first <= 1'b0;
      s1_last  <= 1'b0;
      s1_range <= {RNG_W{1'b0}};
      s1_level <= {LVL_W{1'b0}};
    end else begin
      s1_valid <= tap_valid;
      if (tap_valid) begin
        s1_first <= tap_first;
        s1_last  <= tap_last;
        s1_range <= tap_range;
        s1_level <= tap_level;
      end
    end
  end

  // ===========================================================================
  // Stage 2: group state and map cell index
  // ===========================================================================
  reg s2_beat;
  reg s2_first;
  reg s2_last;
  reg [RNG_W-1:0] s2_range;
  reg [LVL_W-1:0] s2_level;

  reg grp_valid_q;
  reg grp_acc_q;
  reg grp_acc_first_q;
  reg [BUF_W-1:0] grp_buf_q;
  reg grp_sel_q;
  reg [CMAP_RS_W-1:0] grp_rs_q;
  reg [CMAP_OFFSET_W-1:0] grp_offset_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_beat  <= 1'b0;
      s2_first <= 1'b0;
      s2_last  <= 1'b0;
      s2_range <= {RNG_W{1'b0}};
      s2_level <= {LVL_W{1'b0}};
    end else begin
      s2_beat <= dec_beat;
      if (dec_beat) begin
        s2_first <= s1_first;
        s2_last  <= s1_last;
        s2_range <= s1_range;
        s2_level <= s1_level;
      end
    end
  end

  // Loaded with the first beat, held for the whole group
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grp_valid_q     <= 1'b0;
      grp_acc_q       <= 1'b0;
      grp_acc_first_q <= 1'b0;
      grp_buf_q       <= {BUF_W{1'b0}};
      grp_sel_q       <= 1'b0;
      grp_rs_q        <= {CMAP_RS_W{1'b0}};
      grp_offset_q    <= {CMAP_OFFSET_W{1'b0}};
    end else if (dec_load) begin
      grp_valid_q     <= dec_valid;
      grp_acc_q       <= dec_acc;
      grp_acc_first_q <= dec_acc_first;
      grp_buf_q       <= dec_buf;
      grp_sel_q       <= dec_acc_sel;
      grp_rs_q        <= dec_rs;
      grp_offset_q    <= dec_offset;
    end
  end

  // The map cell of a live group is below 1,024.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RNG_W-1:0] s2_cell_wide = s2_range >> grp_rs_q;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CELL_W-1:0] s2_cell = s2_cell_wide[CELL_W-1:0];
  wire [RNG_W-1:0] rs_mask = ~({RNG_W{1'b1}} << grp_rs_q);
  wire [RNG_W-1:0] s2_offset_in_cell = s2_range & rs_mask;
  wire s2_cell_start = s2_first || (s2_offset_in_cell == {RNG_W{1'b0}});
  wire s2_cell_end = s2_last || (s2_offset_in_cell == rs_mask);

  // Largest level of the map cell so far
  reg [LVL_W-1:0] peak_q;
  wire [LVL_W-1:0] peak = (s2_cell_start || (s2_level > peak_q)) ? s2_level : peak_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_q <= {LVL_W{1'b0}};
    end else if (s2_beat) begin
      peak_q <= peak;
    end
  end

  // ===========================================================================
  // Stage 3: row buffer read
  // ===========================================================================
  reg [LANE_W-1:0] s3_lane;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_rd_en   <= 1'b0;
      cell_rd_buf  <= {BUF_W{1'b0}};
      cell_rd_addr <= {ROW_AW{1'b0}};
      s3_lane      <= {LANE_W{1'b0}};
    end else begin
      cell_rd_en <= s2_beat && grp_valid_q;
      if (s2_beat) begin
        cell_rd_buf  <= grp_buf_q;
        cell_rd_addr <= s2_cell[CELL_W-1:LANE_W];
        s3_lane      <= s2_cell[LANE_W-1:0];
      end
    end
  end

  // ===========================================================================
  // Stage 4: entry select
  // ===========================================================================
  reg s4_valid;
  reg [BUF_W-1:0] s4_buf;
  reg [LANE_W-1:0] s4_lane;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid <= 1'b0;
      s4_buf   <= {BUF_W{1'b0}};
      s4_lane  <= {LANE_W{1'b0}};
    end else begin
      s4_valid <= cell_rd_en;
      if (cell_rd_en) begin
        s4_buf  <= cell_rd_buf;
        s4_lane <= s3_lane;
      end
    end
  end

  reg [WORD_W-1:0] s4_word;

  always @(*) begin
    case (s4_buf)
      2'd1:    s4_word = buf_rdata[WORD_W+:WORD_W];
      2'd2:    s4_word = buf_rdata[2*WORD_W+:WORD_W];
      default: s4_word = buf_rdata[0+:WORD_W];
    endcase
  end

  wire [LVL_W-1:0] s4_entry = s4_word[s4_lane*LVL_W+:LVL_W];

  // ===========================================================================
  // Stage 5: offset and saturation, then the return register
  // ===========================================================================
  reg s5_valid;
  reg [LVL_W-1:0] s5_entry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s5_valid <= 1'b0;
      s5_entry <= {LVL_W{1'b0}};
    end else begin
      s5_valid <= s4_valid;
      if (s4_valid) begin
        s5_entry <= s4_entry;
      end
    end
  end

  wire [LVL_W:0] s5_sum = {1'b0, s5_entry} + {1'b0, grp_offset_q};
  wire [LVL_W-1:0] s5_threshold = s5_sum[LVL_W] ? LVL_MAX : s5_sum[LVL_W-1:0];

  reg ret_valid_q;
  reg [LVL_W-1:0] ret_threshold_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_valid_q     <= 1'b0;
      ret_threshold_q <= {LVL_W{1'b0}};
    end else begin
      ret_valid_q     <= s5_valid;
      ret_threshold_q <= s5_valid ? s5_threshold : {LVL_W{1'b0}};
    end
  end

  // Padding when the shared latency is set above this pipeline
  generate
    if (PAD > 0) begin : g_pad
      reg [PAD-1:0] pad_valid_q;
      reg [PAD*LVL_W-1:0] pad_threshold_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pad_valid_q     <= {PAD{1'b0}};
          pad_threshold_q <= {(PAD * LVL_W) {1'b0}};
        end else begin
          pad_valid_q     <= {pad_valid_q, ret_valid_q} >> 1;
          pad_threshold_q <= {pad_threshold_q, ret_threshold_q} >> LVL_W;
        end
      end

      assign map_valid     = pad_valid_q[0];
      assign map_threshold = pad_threshold_q[LVL_W-1:0];
    end else begin : g_direct
      assign map_valid     = ret_valid_q;
      assign map_threshold = ret_threshold_q;
    end
  endgenerate

  // ===========================================================================
  // Accumulation: read at stage 3, add at stage 5, write at stage 6
  // ===========================================================================
  // The first accumulated group of a visit writes its peaks without a read,
  // so that an accumulator never needs clearing after reset or a drop.
  reg a3_valid;
  reg a3_first;
  reg a3_sel;
  reg [CELL_W-1:0] a3_addr;
  reg [LVL_W-1:0] a3_peak;

  reg a4_valid;
  reg a4_first;
  reg a4_sel;
  reg [CELL_W-1:0] a4_addr;
  reg [LVL_W-1:0] a4_peak;

  reg a5_valid;
  reg a5_sel;
  reg [CELL_W-1:0] a5_addr;
  reg [LVL_W-1:0] a5_peak;
  reg [SUM_W-1:0] a5_sum;

  reg a6_valid;
  reg a6_sel;
  reg [CELL_W-1:0] a6_addr;
  reg [SUM_W-1:0] a6_sum;

  wire a2_take = s2_beat && grp_acc_q && s2_cell_end;
  wire [SUM_W-1:0] a4_old = acc_rdata[a4_sel*SUM_W+:SUM_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a3_valid <= 1'b0;
      a3_first <= 1'b0;
      a3_sel   <= 1'b0;
      a3_addr  <= {CELL_W{1'b0}};
      a3_peak  <= {LVL_W{1'b0}};
      a4_valid <= 1'b0;
      a4_first <= 1'b0;
      a4_sel   <= 1'b0;
      a4_addr  <= {CELL_W{1'b0}};
      a4_peak  <= {LVL_W{1'b0}};
      a5_valid <= 1'b0;
      a5_sel   <= 1'b0;
      a5_addr  <= {CELL_W{1'b0}};
      a5_peak  <= {LVL_W{1'b0}};
      a5_sum   <= {SUM_W{1'b0}};
      a6_valid <= 1'b0;
      a6_sel   <= 1'b0;
      a6_addr  <= {CELL_W{1'b0}};
      a6_sum   <= {SUM_W{1'b0}};
    end else begin
      a3_valid <= a2_take;
      if (a2_take) begin
        a3_first <= grp_acc_first_q;
        a3_sel   <= grp_sel_q;
        a3_addr  <= s2_cell;
        a3_peak  <= peak;
      end

      a4_valid <= a3_valid;
      if (a3_valid) begin
        a4_first <= a3_first;
        a4_sel   <= a3_sel;
        a4_addr  <= a3_addr;
        a4_peak  <= a3_peak;
      end

      a5_valid <= a4_valid;
      if (a4_valid) begin
        a5_sel  <= a4_sel;
        a5_addr <= a4_addr;
        a5_peak <= a4_peak;
        a5_sum  <= a4_first ? {SUM_W{1'b0}} : a4_old;
      end

      a6_valid <= a5_valid;
      if (a5_valid) begin
        a6_sel  <= a5_sel;
        a6_addr <= a5_addr;
        a6_sum  <= a5_sum + {{(SUM_W - LVL_W) {1'b0}}, a5_peak};
      end
    end
  end

  // One access per cycle: beats are 8 cycles apart, so a read at stage 3
  // never meets the write of an earlier beat at stage 6.
  wire a3_read = a3_valid && !a3_first;

  assign cell_acc_en    = a3_read || a6_valid;
  assign cell_acc_we    = a6_valid;
  assign cell_acc_sel   = a6_valid ? a6_sel : a3_sel;
  assign cell_acc_addr  = a6_valid ? a6_addr : a3_addr;
  assign cell_acc_wdata = a6_sum;

  genvar acc;
  generate
    for (acc = 0; acc < 2; acc = acc + 1) begin : g_busy
      assign cell_acc_busy[acc] = (a2_take && (grp_sel_q == acc)) || (a3_valid && (a3_sel == acc)) ||
          (a4_valid && (a4_sel == acc)) || (a5_valid && (a5_sel == acc)) ||
          (a6_valid && (a6_sel == acc));
    end
  endgenerate

endmodule
