// =============================================================================
// pk_win_tap.v : cell tap towards the clutter map
// =============================================================================

module pk_win_tap (
    clk,
    rst_n,
    win_take,
    ing_desc_len,
    ing_desc_m,
    ing_desc_azim,
    ing_desc_seq,
    ing_desc_flags,
    win_upd_slot,
    win_cut_range,
    win_cut_level,
    win_cut_first,
    win_cut_last,
    tap_valid,
    tap_range,
    tap_level,
    tap_first,
    tap_last,
    tap_len,
    tap_m,
    tap_azim,
    tap_seq,
    tap_short,
    tap_lost
);

  // Formats and flags, of which this unit uses a subset.
  /* verilator lint_off UNUSEDPARAM */
  `include "pk_defs.vh"
  `include "pk_cmap_link.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;

  input wire win_take;
  input wire [PK_LEN_W-1:0] ing_desc_len;
  input wire [PK_M_W-1:0] ing_desc_m;
  input wire [PK_AZ_W-1:0] ing_desc_azim;
  input wire [PK_SEQ_W-1:0] ing_desc_seq;
  // Only the SHORT, NO_TRIG and OVERRUN flags go to the map.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PK_FLAGS_W-1:0] ing_desc_flags;
  /* verilator lint_on UNUSEDSIGNAL */

  input wire win_upd_slot;
  input wire [PK_RNG_W-1:0] win_cut_range;
  input wire [PK_LVL_W-1:0] win_cut_level;
  input wire win_cut_first;
  input wire win_cut_last;

  output reg tap_valid;
  output reg [PK_CMAP_RNG_W-1:0] tap_range;
  output reg [PK_CMAP_LVL_W-1:0] tap_level;
  output reg tap_first;
  output reg tap_last;
  output reg [PK_CMAP_LEN_W-1:0] tap_len;
  output reg [PK_CMAP_M_W-1:0] tap_m;
  output reg [PK_CMAP_AZ_W-1:0] tap_azim;
  output reg [PK_CMAP_SEQ_W-1:0] tap_seq;
  output reg tap_short;
  output reg tap_lost;

  // ---------------------------------------------------------------------------
  // Group fields
  // ---------------------------------------------------------------------------
  // The previous sweep has made its last decision before a take, so these
  // never change under a tap beat.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_len   <= {PK_CMAP_LEN_W{1'b0}};
      tap_m     <= {PK_CMAP_M_W{1'b0}};
      tap_azim  <= {PK_CMAP_AZ_W{1'b0}};
      tap_seq   <= {PK_CMAP_SEQ_W{1'b0}};
      tap_short <= 1'b0;
      tap_lost  <= 1'b0;
    end else if (win_take) begin
      tap_len   <= ing_desc_len;
      tap_m     <= ing_desc_m;
      tap_azim  <= ing_desc_azim;
      tap_seq   <= ing_desc_seq;
      tap_short <= ing_desc_flags[PK_FLAG_SHORT];
      tap_lost  <= ing_desc_flags[PK_FLAG_NO_TRIG] || ing_desc_flags[PK_FLAG_OVERRUN];
    end
  end

  // ---------------------------------------------------------------------------
  // Cell fields
  // ---------------------------------------------------------------------------
  // Held between beats, so that the port toggles once per cell.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_valid <= 1'b0;
    end else begin
      tap_valid <= win_upd_slot;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_range <= {PK_CMAP_RNG_W{1'b0}};
      tap_level <= {PK_CMAP_LVL_W{1'b0}};
      tap_first <= 1'b0;
      tap_last  <= 1'b0;
    end else if (win_upd_slot) begin
      tap_range <= win_cut_range;
      tap_level <= win_cut_level;
      tap_first <= win_cut_first;
      tap_last  <= win_cut_last;
    end
  end

endmodule
