// =============================================================================
// pk_cmap_cell_chk.sv : fixed return latency and group validity
// =============================================================================

module pk_cmap_cell_chk #(
    parameter int LAT = 6
) (
    input logic        clk,
    input logic        rst_n,
    input logic        tap_valid,
    input logic        tap_first,
    input logic        dec_beat,
    input logic        dec_load,
    input logic        dec_valid,
    input logic        s1_valid,
    input logic        s1_last,
    input logic        cell_acc_en,
    input logic        cell_acc_we,
    input logic        a3_valid,
    input logic        a3_first,
    input logic        a6_valid,
    input logic        map_valid,
    input logic [15:0] map_threshold
);

  default clocking cell_cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Tap spacing
  // ---------------------------------------------------------------------------
  // The detector sends one beat per 8 cycles, which the fixed slots of the
  // row buffer and accumulator ports rely on.
  a_tap_spacing :
  assert property (tap_valid |=> !tap_valid [* 7])
  else $error("tap beats closer than 8 cycles");

  // ---------------------------------------------------------------------------
  // Return latency
  // ---------------------------------------------------------------------------
  // Beats and validity of the group they belong to, as seen at the tap and
  // at the decision stage, delayed to the return
  logic [LAT-1:0] chk_beat;
  logic [LAT-1:0] chk_first;
  logic [LAT-2:0] chk_live;
  logic [LAT-2:0] chk_dec_valid;
  logic           chk_group_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_beat        <= '0;
      chk_first       <= '0;
      chk_live        <= '0;
      chk_dec_valid   <= '0;
      chk_group_valid <= 1'b0;
    end else begin
      chk_beat  <= {chk_beat[LAT-2:0], tap_valid};
      chk_first <= {chk_first[LAT-2:0], tap_valid && tap_first};
      chk_live  <= {chk_live[LAT-3:0], dec_beat};
      if (dec_load) begin
        chk_group_valid <= dec_valid;
      end
      chk_dec_valid <= {
        chk_dec_valid[LAT-3:0], dec_beat && (dec_load ? dec_valid : chk_group_valid)
      };
    end
  end

  a_return_slot :
  assert property (map_valid |-> chk_beat[LAT-1])
  else $error("map return valid with no tap beat %0d cycles before", LAT);

  a_return_decided :
  assert property (chk_beat[LAT-1] |-> map_valid == chk_dec_valid[LAT-2])
  else $error("map return validity differs from its group's decision");

  a_return_live :
  assert property (map_valid |-> chk_live[LAT-2])
  else $error("map return valid for a beat outside an accepted group");

  a_invalid_zero :
  assert property (!map_valid |-> map_threshold == 16'h0000)
  else $error("invalid map return carries threshold %h", map_threshold);

  // Every beat of a group after its first returns what the first returned
  logic chk_ret_group_valid;
  logic chk_ret_in_group;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_ret_group_valid <= 1'b0;
    end else if (chk_first[LAT-1]) begin
      chk_ret_group_valid <= map_valid;
    end
  end

  a_group_constant :
  assert property (chk_beat[LAT-1] && !chk_first[LAT-1] && chk_live[LAT-2] && map_valid |->
                   chk_ret_group_valid)
  else $error("map return became valid partway through a group");

  a_group_constant_low :
  assert property (chk_beat[LAT-1] && !chk_first[LAT-1] && chk_live[LAT-2] && !map_valid |->
                   !chk_ret_group_valid)
  else $error("map return became invalid partway through a group");

  // ---------------------------------------------------------------------------
  // Accumulator port
  // ---------------------------------------------------------------------------
  a_acc_one_access :
  assert property (!((a3_valid && !a3_first) && a6_valid))
  else $error("accumulator read and write in one cycle");

  a_acc_write_slot :
  assert property (cell_acc_we |-> cell_acc_en)
  else $error("accumulator write without enable");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_valid_return :
  cover property (map_valid);
  c_one_beat_group :
  cover property (s1_valid && dec_load && s1_last);

endmodule

bind pk_cmap_cell pk_cmap_cell_chk #(
    .LAT(PK_CMAP_LAT)
) u_pk_cmap_cell_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .tap_valid    (tap_valid),
    .tap_first    (tap_first),
    .dec_beat     (dec_beat),
    .dec_load     (dec_load),
    .dec_valid    (dec_valid),
    .s1_valid     (s1_valid),
    .s1_last      (s1_last),
    .cell_acc_en  (cell_acc_en),
    .cell_acc_we  (cell_acc_we),
    .a3_valid     (a3_valid),
    .a3_first     (a3_first),
    .a6_valid     (a6_valid),
    .map_valid    (map_valid),
    .map_threshold(map_threshold)
);
