// =============================================================================
// pk_rpt_formal_chk.sv : report stream order, drop and merge assertions
// =============================================================================

module pk_rpt_formal_chk (
    input logic        clk,
    // disable iff samples the reset that the tracking flops take asynchronously
    /* verilator lint_off SYNCASYNCNET */
    input logic        rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic        win_take,
    input logic [63:0] ing_desc_time,
    input logic [15:0] ing_desc_azim,
    input logic [15:0] ing_desc_flags,
    input logic [ 2:0] csr_mode,
    input logic        dec_valid,
    input logic        dec_hit,
    input logic [11:0] dec_range,
    input logic [15:0] dec_level,
    input logic [15:0] dec_threshold,
    input logic [ 5:0] dec_depth,
    input logic        dec_last,
    input logic [15:0] dec_seq,
    input logic        dec_map,
    input logic        m_axis_tvalid,
    input logic        m_axis_tready,
    input logic [63:0] m_axis_tdata,
    input logic        m_axis_tlast,
    input logic        rpt_sweep_done,
    input logic        rpt_evt_drop
);

  // Only the record and flag codes of the shared definitions are used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam DET_DEPTH = 16;
  localparam SUM_DEPTH = 4;
  localparam SUM_W = 192;

  // ---------------------------------------------------------------------------
  // Output framing
  // ---------------------------------------------------------------------------
  logic [1:0] beat_q;
  logic       out_sum_q;
  wire        out_fire = m_axis_tvalid && m_axis_tready;
  wire        out_is_sum = (beat_q == 2'd0) ? (m_axis_tdata[63:60] == PK_REC_TYPE_SUM) : out_sum_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q    <= '0;
      out_sum_q <= 1'b0;
    end else if (out_fire) begin
      beat_q    <= (beat_q == 2'd2) ? 2'd0 : beat_q + 1'b1;
      out_sum_q <= out_is_sum;
    end
  end

  // ---------------------------------------------------------------------------
  // Expected records
  // ---------------------------------------------------------------------------
  // Accepted detection records and completed sweeps are queued here in the
  // order the specification sends them.
  logic        [     63:0] time_q;
  logic        [     15:0] azim_q;
  logic        [     15:0] flags_q;
  logic        [     12:0] cells_q;
  logic        [     12:0] dets_q;
  logic        [     15:0] drops_q;
  logic        [     63:0] det_exp                                            [$];
  logic        [SUM_W-1:0] sum_exp                                            [$];
  int unsigned             sum_dets                                           [$];
  int unsigned             det_in;
  int unsigned             det_out;
  logic        [     63:0] sum_time_q;
  logic        [     63:0] sum_beat2_q;
  // the lost count of a queued summary is always zero, so it is never read
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [SUM_W-1:0] sum_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [     15:0] sum_flags_all;
  logic                    det_ok;
  logic                    sum_ok;
  logic                    order_ok;

  wire                     det_accept = dec_valid && dec_hit && !rpt_evt_drop;
  wire         [      7:0] out_lost = m_axis_tdata[55:48];

  // the oldest waiting summary, and the flags of those merged into it
  always_comb begin
    sum_head      = (sum_exp.size() != 0) ? sum_exp[0] : '0;
    sum_flags_all = sum_head[175:160];
    for (int i = 1; i < 256; i++) begin
      if (i <= int'(out_lost) && i < sum_exp.size())
        sum_flags_all = sum_flags_all | sum_exp[i][175:160];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_q      <= '0;
      azim_q      <= '0;
      flags_q     <= '0;
      cells_q     <= '0;
      dets_q      <= '0;
      drops_q     <= '0;
      det_in      <= 0;
      det_out     <= 0;
      det_ok      <= 1'b1;
      sum_ok      <= 1'b1;
      order_ok    <= 1'b1;
      sum_time_q  <= '0;
      sum_beat2_q <= '0;
      det_exp.delete();
      sum_exp.delete();
      sum_dets.delete();
    end else begin
      if (win_take) begin
        time_q  <= ing_desc_time;
        azim_q  <= ing_desc_azim;
        flags_q <= ing_desc_flags;
        cells_q <= '0;
        dets_q  <= '0;
        drops_q <= '0;
      end else begin
        if (dec_valid) cells_q <= cells_q + 1'b1;
        if (dec_valid && dec_hit) dets_q <= dets_q + 1'b1;
        if (rpt_evt_drop && drops_q != '1) drops_q <= drops_q + 1'b1;
      end

      // detection records, three beats each
      if (det_accept) begin
        det_exp.push_back(
            {PK_REC_TYPE_DET, 1'b0, csr_mode, dec_range, dec_depth, 5'd0, dec_map, dec_level, dec_threshold
            });
        det_exp.push_back(time_q);
        det_exp.push_back({dec_seq, azim_q, 32'd0});
        det_in <= det_in + 1;
      end

      // The sweep's own summary, before any merge
      if (rpt_sweep_done) begin
        sum_exp.push_back({
                          PK_REC_TYPE_SUM,
                          12'd0,
                          flags_q | (16'(rpt_evt_drop || drops_q != '0) << PK_FLAG_OVERFLOW),
                          (rpt_evt_drop && drops_q != '1) ? drops_q + 1'b1 : drops_q,
                          16'd0,
                          time_q,
                          dec_seq,
                          azim_q,
                          3'd0,
                          dets_q + 13'(dec_valid && dec_hit),
                          3'd0,
                          cells_q + 13'(dec_valid)
                          });
        sum_dets.push_back(det_in + 32'(det_accept));
      end

      // compare each detection beat as it leaves
      if (out_fire && !out_is_sum) begin
        if (det_exp.size() == 0) det_ok <= 1'b0;
        else det_ok <= det_exp.pop_front() == m_axis_tdata;
        if (beat_q == 2'd2) det_out <= det_out + 1;
      end

      // A summary leaves after its sweep's records and before later ones. A
      // merged summary keeps its own fields and stands for lost + 1 sweeps.
      if (out_fire && out_is_sum && beat_q == 2'd0) begin
        if (sum_exp.size() <= int'(out_lost)) begin
          sum_ok <= 1'b0;
        end else begin
          order_ok <= sum_dets[0] == det_out;
          sum_ok <= m_axis_tdata[63:56] == sum_head[191:184] &&
              m_axis_tdata[15:0] == sum_head[143:128] && m_axis_tdata[31:16] == sum_head[159:144] &&
              ((out_lost == 8'd0) ? m_axis_tdata[47:32] == sum_head[175:160] :
               m_axis_tdata[47:32] == (sum_flags_all | (16'd1 << PK_FLAG_MERGED)));
          sum_time_q <= sum_head[127:64];
          sum_beat2_q <= sum_head[63:0];
          for (int i = 0; i <= int'(out_lost); i++) begin
            void'(sum_exp.pop_front());
            void'(sum_dets.pop_front());
          end
        end
      end
      if (out_fire && out_is_sum && beat_q == 2'd1) sum_ok <= m_axis_tdata == sum_time_q;
      if (out_fire && out_is_sum && beat_q == 2'd2) sum_ok <= m_axis_tdata == sum_beat2_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Summary queue occupancy
  // ---------------------------------------------------------------------------
  // An entry is freed when the second beat of its record leaves. Each entry
  // counts the sweeps it stands for, so the lost count can be checked.
  int unsigned sum_count[$];
  wire sum_start = out_fire && out_is_sum && beat_q == 2'd0;
  wire sum_free = out_fire && out_is_sum && beat_q == 2'd1;
  wire   [7:0] head_lost = (sum_count.size() == 0) ? 8'd0 :
      (sum_count[0] > 256) ? 8'd255 : 8'(sum_count[0] - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_count.delete();
    end else begin
      if (rpt_sweep_done && sum_count.size() < SUM_DEPTH) begin
        sum_count.push_back(1);
      end else if (rpt_sweep_done) begin
        sum_count[sum_count.size()-1] = sum_count[sum_count.size()-1] + 1;
      end
      if (sum_free && sum_count.size() != 0) void'(sum_count.pop_front());
    end
  end

  // ---------------------------------------------------------------------------
  // Stream protocol
  // ---------------------------------------------------------------------------
  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ));

  a_tlast :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid |-> m_axis_tlast == (beat_q == 2'd2));

  a_type :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && beat_q == 2'd0 |->
      m_axis_tdata[63:60] == PK_REC_TYPE_DET || m_axis_tdata[63:60] == PK_REC_TYPE_SUM);

  // ---------------------------------------------------------------------------
  // Records: none lost but counted drops, none duplicated, order kept
  // ---------------------------------------------------------------------------
  a_drop_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      rpt_evt_drop |-> dec_valid && dec_hit && det_in - det_out >= DET_DEPTH);

  a_det_beats :
  assert property (@(posedge clk) disable iff (!rst_n) det_ok);

  a_sum_fields :
  assert property (@(posedge clk) disable iff (!rst_n) sum_ok);

  a_sum_order :
  assert property (@(posedge clk) disable iff (!rst_n) order_ok);

  a_no_extra :
  assert property (@(posedge clk) disable iff (!rst_n) det_out <= det_in);

  a_drop_hit :
  assert property (@(posedge clk) disable iff (!rst_n) rpt_evt_drop |-> dec_valid && dec_hit);

  // every summary stands for ended sweeps and counts those merged into it
  a_no_extra_sum :
  assert property (@(posedge clk) disable iff (!rst_n) sum_start |-> sum_count.size() != 0);

  a_sum_lost :
  assert property (@(posedge clk) disable iff (!rst_n) sum_start |-> out_lost == head_lost);

  a_sum_merged_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      sum_start |-> m_axis_tdata[PK_FLAG_MERGED+32] == (out_lost != 8'd0));

  // the sweep's last decision ends it
  a_sweep_done :
  assert property (@(posedge clk) disable iff (!rst_n) dec_valid && dec_last |-> rpt_sweep_done);

endmodule

bind pk_rpt pk_rpt_formal_chk u_pk_rpt_formal_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .win_take      (win_take),
    .ing_desc_time (ing_desc_time),
    .ing_desc_azim (ing_desc_azim),
    .ing_desc_flags(ing_desc_flags),
    .csr_mode      (csr_mode),
    .dec_valid     (dec_valid),
    .dec_hit       (dec_hit),
    .dec_range     (dec_range),
    .dec_level     (dec_level),
    .dec_threshold (dec_threshold),
    .dec_depth     (dec_depth),
    .dec_last      (dec_last),
    .dec_seq       (dec_seq),
    .dec_map       (rpt_map_q),
    .m_axis_tvalid (m_axis_tvalid),
    .m_axis_tready (m_axis_tready),
    .m_axis_tdata  (m_axis_tdata),
    .m_axis_tlast  (m_axis_tlast),
    .rpt_sweep_done(rpt_sweep_done),
    .rpt_evt_drop  (rpt_evt_drop)
);
