// =============================================================================
// pk_sorter.v : subwindow sorter with oldest-entry removal
// =============================================================================

module pk_sorter #(
    parameter DEPTH = 24
) (
    clk,
    rst_n,
    srt_clear,
    srt_ins,
    srt_ins_level,
    srt_ins_range,
    srt_rem,
    srt_rem_level,
    srt_level,
    srt_valid
);

  // The shared definitions cover every unit, so most are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // -------------------------------------------------------------------------
  // Sizes
  // -------------------------------------------------------------------------
  localparam TAG_W = $clog2(DEPTH + 1);
  localparam KEY_W = PK_LVL_W + PK_RNG_W;

  // -------------------------------------------------------------------------
  // Ports
  // -------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire srt_clear;
  input wire srt_ins;
  input wire [PK_LVL_W-1:0] srt_ins_level;
  input wire [PK_RNG_W-1:0] srt_ins_range;
  input wire srt_rem;
  output reg [PK_LVL_W-1:0] srt_rem_level;
  output wire [DEPTH*PK_LVL_W-1:0] srt_level;
  output wire [DEPTH-1:0] srt_valid;

  // -------------------------------------------------------------------------
  // Entries, ascending by (level, range), valid entries first
  // -------------------------------------------------------------------------
  // Every entry carries an insertion tag. Entries leave in insertion order,
  // so the oldest entry is the one whose tag equals ent_head.
  reg  [             DEPTH-1:0] ent_valid;
  reg  [    DEPTH*PK_LVL_W-1:0] ent_level;
  reg  [    DEPTH*PK_RNG_W-1:0] ent_range;
  reg  [       DEPTH*TAG_W-1:0] ent_tag;
  reg  [             TAG_W-1:0] ent_head;
  reg  [             TAG_W-1:0] ent_tail;

  wire [             KEY_W-1:0] ins_key = {srt_ins_level, srt_ins_range};

  // -------------------------------------------------------------------------
  // Removal and insertion position
  // -------------------------------------------------------------------------
  // rem_hit is one-hot or zero. rem_below[i] is set when the removed entry
  // sits at or below entry i, so entries from there up move down one place.
  // ins_above[i] is set when entry i ranks above the new cell. Invalid
  // entries rank above everything, so both vectors are thermometers.
  wire [             DEPTH-1:0] rem_hit;
  wire [             DEPTH-1:0] rem_below;
  wire [               DEPTH:0] ins_above;

  // entries padded with an empty slot at each end
  wire [             DEPTH+1:0] ext_valid;
  wire [(DEPTH+2)*PK_LVL_W-1:0] ext_level;
  wire [(DEPTH+2)*PK_RNG_W-1:0] ext_range;
  wire [   (DEPTH+2)*TAG_W-1:0] ext_tag;

  assign ext_valid = {1'b0, ent_valid, 1'b0};
  assign ext_level = {{PK_LVL_W{1'b0}}, ent_level, {PK_LVL_W{1'b0}}};
  assign ext_range = {{PK_RNG_W{1'b0}}, ent_range, {PK_RNG_W{1'b0}}};
  assign ext_tag   = {{TAG_W{1'b0}}, ent_tag, {TAG_W{1'b0}}};

  genvar i;
  generate
    for (i = 0; i < DEPTH; i = i + 1) begin : g_cmp
      wire [KEY_W-1:0] ent_key;

      assign ent_key = {ent_level[i*PK_LVL_W+:PK_LVL_W], ent_range[i*PK_RNG_W+:PK_RNG_W]};
      assign rem_hit[i] = srt_rem & ent_valid[i] & (ent_tag[i*TAG_W+:TAG_W] == ent_head);
      assign rem_below[i] = |rem_hit[i:0];
      assign ins_above[i] = srt_ins & (~ent_valid[i] | (ent_key > ins_key));
    end
  endgenerate

  assign ins_above[DEPTH] = srt_ins;

  // -------------------------------------------------------------------------
  // Next entries
  // -------------------------------------------------------------------------
  // Entry i takes its own entry, the one above or below, or the new cell.
  localparam PICK_OWN = 2'd0;
  localparam PICK_ABOVE = 2'd1;
  localparam PICK_BELOW = 2'd2;
  localparam PICK_NEW = 2'd3;

  wire [DEPTH*2-1:0] ent_pick;

  generate
    for (i = 0; i < DEPTH; i = i + 1) begin : g_pick
      wire above_here;
      wire above_prev;
      wire shift_prev;

      // compacted list after removal
      assign above_here = rem_below[i] ? ins_above[i+1] : ins_above[i];
      if (i == 0) begin : g_bottom
        assign above_prev = 1'b0;
        assign shift_prev = 1'b0;
      end else begin : g_upper
        assign above_prev = rem_below[i-1] ? ins_above[i] : ins_above[i-1];
        assign shift_prev = rem_below[i-1];
      end

      assign ent_pick[i*2+:2] = ~above_here ? (rem_below[i] ? PICK_ABOVE : PICK_OWN) :
                                      ~above_prev ? PICK_NEW :
                                      shift_prev  ? PICK_OWN : PICK_BELOW;
    end
  endgenerate

  reg [   DEPTH-1:0] nxt_valid;
  reg [DEPTH*PK_LVL_W-1:0] nxt_level;
  reg [DEPTH*PK_RNG_W-1:0] nxt_range;
  reg [ DEPTH*TAG_W-1:0] nxt_tag;
  integer k;

  always @* begin
    for (k = 0; k < DEPTH; k = k + 1) begin
      case (ent_pick[k*2+:2])
        PICK_ABOVE: begin
          nxt_valid[k] = ext_valid[k+2];
          nxt_level[k*PK_LVL_W+:PK_LVL_W] = ext_level[(k+2)*PK_LVL_W+:PK_LVL_W];
          nxt_range[k*PK_RNG_W+:PK_RNG_W] = ext_range[(k+2)*PK_RNG_W+:PK_RNG_W];
          nxt_tag[k*TAG_W+:TAG_W] = ext_tag[(k+2)*TAG_W+:TAG_W];
        end
        PICK_BELOW: begin
          nxt_valid[k] = ext_valid[k];
          nxt_level[k*PK_LVL_W+:PK_LVL_W] = ext_level[k*PK_LVL_W+:PK_LVL_W];
          nxt_range[k*PK_RNG_W+:PK_RNG_W] = ext_range[k*PK_RNG_W+:PK_RNG_W];
          nxt_tag[k*TAG_W+:TAG_W] = ext_tag[k*TAG_W+:TAG_W];
        end
        PICK_NEW: begin
          nxt_valid[k] = 1'b1;
          nxt_level[k*PK_LVL_W+:PK_LVL_W] = srt_ins_level;
          nxt_range[k*PK_RNG_W+:PK_RNG_W] = srt_ins_range;
          nxt_tag[k*TAG_W+:TAG_W] = ent_tail;
        end
        default: begin
          nxt_valid[k] = ext_valid[k+1];
          nxt_level[k*PK_LVL_W+:PK_LVL_W] = ext_level[(k+1)*PK_LVL_W+:PK_LVL_W];
          nxt_range[k*PK_RNG_W+:PK_RNG_W] = ext_range[(k+1)*PK_RNG_W+:PK_RNG_W];
          nxt_tag[k*TAG_W+:TAG_W] = ext_tag[(k+1)*TAG_W+:TAG_W];
        end
      endcase
    end
  end

  // -------------------------------------------------------------------------
  // Entry registers
  // -------------------------------------------------------------------------
  wire rem_any = |rem_hit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_valid <= {DEPTH{1'b0}};
      ent_level <= {(DEPTH * PK_LVL_W) {1'b0}};
      ent_range <= {(DEPTH * PK_RNG_W) {1'b0}};
      ent_tag   <= {(DEPTH * TAG_W) {1'b0}};
      ent_head  <= {TAG_W{1'b0}};
      ent_tail  <= {TAG_W{1'b0}};
    end else if (srt_clear) begin
      ent_valid <= {DEPTH{1'b0}};
      ent_head  <= {TAG_W{1'b0}};
      ent_tail  <= {TAG_W{1'b0}};
    end else if (srt_ins | rem_any) begin
      ent_valid <= nxt_valid;
      ent_level <= nxt_level;
      ent_range <= nxt_range;
      ent_tag   <= nxt_tag;
      ent_head  <= ent_head + {{(TAG_W - 1) {1'b0}}, rem_any};
      ent_tail  <= ent_tail + {{(TAG_W - 1) {1'b0}}, srt_ins};
    end
  end

  // -------------------------------------------------------------------------
  // Removed level
  // -------------------------------------------------------------------------

  always @* begin
    srt_rem_level = {PK_LVL_W{1'b0}};
    for (k = 0; k < DEPTH; k = k + 1) begin
      srt_rem_level = srt_rem_level | ({PK_LVL_W{rem_hit[k]}} & ent_level[k*PK_LVL_W+:PK_LVL_W]);
    end
  end

  assign srt_level = ent_level;
  assign srt_valid = ent_valid;

endmodule
