// =============================================================================
// pk_report_formal.sv : report FIFO and summary queue proof harness
// =============================================================================

module pk_report_formal #(
    parameter WIN_MAX = 8,
    parameter PART    = 0
) (
    input logic clk,
    input logic rst_n,

    // sweep hand-over
    input logic        win_take,
    input logic [15:0] ing_desc_seq,
    input logic [63:0] ing_desc_time,
    input logic [15:0] ing_desc_azim,
    input logic [15:0] ing_desc_flags,

    // decisions from the threshold unit
    input logic        thr_dec_valid,
    input logic        thr_dec_hit,
    input logic [11:0] thr_dec_range,
    input logic [15:0] thr_dec_level,
    input logic [15:0] thr_dec_threshold,
    input logic [ 5:0] thr_dec_depth,
    input logic        thr_dec_last,

    // registers and sink
    input logic       csr_hold,
    input logic [2:0] csr_mode,
    input logic [5:0] csr_hist_bin,
    input logic       m_axis_tready,

    // symbolic record and sweep
    input logic pick_det,
    input logic pick_sweep
);

  `include "pk_defs.vh"

  localparam DET_DEPTH = 16;
  localparam CNT_W = 8;

  // ---------------------------------------------------------------------------
  // Reset in the first cycle only
  // ---------------------------------------------------------------------------
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb assume (rst_n == !init_q);

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  logic        dec_valid;
  logic        dec_hit;
  logic [11:0] dec_range;
  logic [15:0] dec_level;
  logic [15:0] dec_threshold;
  logic [ 5:0] dec_depth;
  logic        dec_first;
  logic        dec_last;
  logic [15:0] dec_seq;
  logic        m_axis_tvalid;
  logic [63:0] m_axis_tdata;
  logic        m_axis_tlast;
  logic        rpt_sweep_done;
  logic        rpt_busy;
  logic        rpt_evt_drop;
  logic        rpt_evt_sum_lost;

  /* verilator lint_off PINCONNECTEMPTY */
  pk_rpt #(
      .WIN_MAX(WIN_MAX)
  ) u_rpt (
      .clk              (clk),
      .rst_n            (rst_n),
      .csr_hold         (csr_hold),
      .csr_mode         (csr_mode),
      .csr_hist_bin     (csr_hist_bin),
      .win_take         (win_take),
      .ing_desc_seq     (ing_desc_seq),
      .ing_desc_time    (ing_desc_time),
      .ing_desc_azim    (ing_desc_azim),
      .ing_desc_flags   (ing_desc_flags),
      .thr_dec_valid    (thr_dec_valid),
      .thr_dec_hit      (thr_dec_hit),
      .thr_dec_range    (thr_dec_range),
      .thr_dec_level    (thr_dec_level),
      .thr_dec_threshold(thr_dec_threshold),
      .thr_dec_depth    (thr_dec_depth),
      .thr_dec_first    (1'b0),
      .thr_dec_last     (thr_dec_last),
      .dec_valid        (dec_valid),
      .dec_hit          (dec_hit),
      .dec_range        (dec_range),
      .dec_level        (dec_level),
      .dec_threshold    (dec_threshold),
      .dec_depth        (dec_depth),
      .dec_first        (dec_first),
      .dec_last         (dec_last),
      .dec_seq          (dec_seq),
      .m_axis_tvalid    (m_axis_tvalid),
      .m_axis_tready    (m_axis_tready),
      .m_axis_tdata     (m_axis_tdata),
      .m_axis_tlast     (m_axis_tlast),
      .rpt_sweep_done   (rpt_sweep_done),
      .rpt_busy         (rpt_busy),
      .rpt_evt_drop     (rpt_evt_drop),
      .rpt_evt_sum_lost (rpt_evt_sum_lost),
      .rpt_hist_data    (),
      .rpt_sum_seq      (),
      .rpt_sum_time     (),
      .rpt_sum_azim     (),
      .rpt_sum_cells    (),
      .rpt_sum_dets     (),
      .rpt_sum_drops    (),
      .rpt_sum_flags    (),
      .rpt_held         ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Detector side of the protocol
  // ---------------------------------------------------------------------------
  // A sweep is handed over only when the previous one has drained, its
  // decisions follow the hand-over, the last one ends it, and the mode and
  // descriptor hold for the sweep.
  logic        sweep_q;
  logic [ 2:0] mode_q;
  logic [63:0] time_q;
  logic [15:0] azim_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_q <= 1'b0;
      mode_q  <= '0;
      time_q  <= '0;
      azim_q  <= '0;
    end else begin
      if (win_take) begin
        sweep_q <= 1'b1;
        time_q  <= ing_desc_time;
        azim_q  <= ing_desc_azim;
      end else if (thr_dec_valid && thr_dec_last) begin
        sweep_q <= 1'b0;
      end
      mode_q <= csr_mode;
    end
  end

  always_comb begin
    if (win_take) assume (!rpt_busy && !sweep_q);
    assume (!ing_desc_flags[PK_FLAG_OVERFLOW] && !ing_desc_flags[PK_FLAG_MERGED]);
    if (thr_dec_valid) assume (sweep_q && !win_take);
    if (rpt_busy && !win_take) assume (csr_mode == mode_q);
  end

  // ---------------------------------------------------------------------------
  // Output stream framing
  // ---------------------------------------------------------------------------
  logic [ 1:0] beat_q;
  logic        out_sum_q;
  logic [63:0] held_data_q;
  logic        held_last_q;
  logic        stall_q;
  wire         out_fire = m_axis_tvalid && m_axis_tready;
  wire         out_is_sum = (beat_q == 2'd0) ? (m_axis_tdata[63:60] == PK_REC_TYPE_SUM) : out_sum_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q      <= '0;
      out_sum_q   <= 1'b0;
      held_data_q <= '0;
      held_last_q <= 1'b0;
      stall_q     <= 1'b0;
    end else begin
      if (out_fire) begin
        beat_q    <= (beat_q == 2'd2) ? 2'd0 : beat_q + 1'b1;
        out_sum_q <= out_is_sum;
      end
      stall_q     <= m_axis_tvalid && !m_axis_tready;
      held_data_q <= m_axis_tdata;
      held_last_q <= m_axis_tlast;
    end
  end

  // ---------------------------------------------------------------------------
  // Detection records accepted and sent
  // ---------------------------------------------------------------------------
  logic [CNT_W-1:0] det_in_q;
  logic [CNT_W-1:0] det_out_q;
  wire              det_accept = dec_valid && dec_hit && !rpt_evt_drop;
  wire              det_sent = out_fire && (beat_q == 2'd2) && !out_is_sum;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_in_q  <= '0;
      det_out_q <= '0;
    end else begin
      if (det_accept) det_in_q <= det_in_q + 1'b1;
      if (det_sent) det_out_q <= det_out_q + 1'b1;
    end
  end

  // one accepted record followed from the decision port to the stream
  logic             det_picked_q;
  logic [CNT_W-1:0] det_ord_q;
  logic [     63:0] det_beat0_q;
  logic [     63:0] det_beat1_q;
  logic [     63:0] det_beat2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_picked_q <= 1'b0;
      det_ord_q    <= '0;
      det_beat0_q  <= '0;
      det_beat1_q  <= '0;
      det_beat2_q  <= '0;
    end else if (det_accept && pick_det && !det_picked_q) begin
      det_picked_q <= 1'b1;
      det_ord_q <= det_in_q;
      det_beat0_q <= {
        PK_REC_TYPE_DET, 1'b0, csr_mode, dec_range, dec_depth, 6'd0, dec_level, dec_threshold
      };
      det_beat1_q <= time_q;
      det_beat2_q <= {dec_seq, azim_q, 32'd0};
    end
  end

  wire              det_pick_out = det_picked_q && !out_is_sum && det_out_q == det_ord_q;

  // ---------------------------------------------------------------------------
  // Sweeps and their summaries
  // ---------------------------------------------------------------------------
  logic [CNT_W-1:0] sweeps_q;
  logic [CNT_W-1:0] covered_q;
  logic [      7:0] out_lost_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweeps_q   <= '0;
      covered_q  <= '0;
      out_lost_q <= '0;
    end else begin
      if (rpt_sweep_done) sweeps_q <= sweeps_q + 1'b1;
      if (out_fire && beat_q == 2'd0 && out_is_sum) out_lost_q <= m_axis_tdata[55:48];
      if (out_fire && beat_q == 2'd2 && out_is_sum) covered_q <= covered_q + 1'b1 + out_lost_q;
    end
  end

  // one sweep followed from its hand-over to its summary
  logic             sw_arm_q;
  logic             sw_open_q;
  logic             sw_done_q;
  logic [CNT_W-1:0] sw_ord_q;
  logic [CNT_W-1:0] sw_dets_in_q;
  logic [     15:0] sw_seq_q;
  logic [     63:0] sw_time_q;
  logic [     15:0] sw_azim_q;
  logic [     15:0] sw_flags_q;
  logic [     12:0] sw_cells_q;
  logic [     12:0] sw_dets_q;
  logic [     15:0] sw_drops_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sw_arm_q     <= 1'b0;
      sw_open_q    <= 1'b0;
      sw_done_q    <= 1'b0;
      sw_ord_q     <= '0;
      sw_dets_in_q <= '0;
      sw_seq_q     <= '0;
      sw_time_q    <= '0;
      sw_azim_q    <= '0;
      sw_flags_q   <= '0;
      sw_cells_q   <= '0;
      sw_dets_q    <= '0;
      sw_drops_q   <= '0;
    end else begin
      if (win_take && pick_sweep && !sw_arm_q) begin
        sw_arm_q   <= 1'b1;
        sw_open_q  <= 1'b1;
        sw_seq_q   <= ing_desc_seq;
        sw_time_q  <= ing_desc_time;
        sw_azim_q  <= ing_desc_azim;
        sw_flags_q <= ing_desc_flags;
        sw_cells_q <= '0;
        sw_dets_q  <= '0;
        sw_drops_q <= '0;
      end else if (sw_open_q) begin
        if (dec_valid) sw_cells_q <= sw_cells_q + 1'b1;
        if (dec_valid && dec_hit) sw_dets_q <= sw_dets_q + 1'b1;
        if (rpt_evt_drop) sw_drops_q <= sw_drops_q + 1'b1;
        if (rpt_evt_drop) sw_flags_q[PK_FLAG_OVERFLOW] <= 1'b1;
        if (rpt_sweep_done) begin
          sw_open_q    <= 1'b0;
          sw_done_q    <= 1'b1;
          sw_ord_q     <= sweeps_q;
          sw_dets_in_q <= det_in_q + CNT_W'(det_accept);
        end
      end
    end
  end

  wire sum_own = sw_done_q && out_is_sum && covered_q == sw_ord_q;
  wire sum_merged = sw_done_q && out_is_sum && beat_q == 2'd0 && covered_q < sw_ord_q &&
      sw_ord_q <= covered_q + m_axis_tdata[55:48];

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // PART selects the stream framing (0), detection records (1) or sweep
  // summaries (2), so each runs as a proof of its own.
  always_ff @(posedge clk) begin
    if (rst_n && PART == 0) begin
      // stream holds a stalled beat
      if (stall_q)
        a_hold :
        assert (m_axis_tvalid && m_axis_tdata == held_data_q && m_axis_tlast == held_last_q);

      // records are three beats, never split or interleaved
      if (m_axis_tvalid) a_tlast : assert (m_axis_tlast == (beat_q == 2'd2));
      if (m_axis_tvalid && beat_q == 2'd0) begin
        a_type :
        assert (m_axis_tdata[63:60] == PK_REC_TYPE_DET || m_axis_tdata[63:60] == PK_REC_TYPE_SUM);
      end

    end
    if (rst_n && PART == 1) begin
      // nothing sent that was not accepted, drops only when the FIFO is full
      a_no_extra : assert (det_out_q <= det_in_q);
      if (rpt_evt_drop) a_drop_full : assert (CNT_W'(det_in_q - det_out_q) >= DET_DEPTH);
      if (rpt_evt_drop) a_drop_hit : assert (dec_valid && dec_hit);

      // the picked record leaves in its place with its own fields
      if (out_fire && det_pick_out && beat_q == 2'd0)
        a_det_beat0 : assert (m_axis_tdata == det_beat0_q);
      if (out_fire && det_pick_out && beat_q == 2'd1)
        a_det_beat1 : assert (m_axis_tdata == det_beat1_q);
      if (out_fire && det_pick_out && beat_q == 2'd2)
        a_det_beat2 : assert (m_axis_tdata == det_beat2_q);

    end
    if (rst_n && PART == 2) begin
      // the picked sweep's summary, after its records and before later ones
      if (out_fire && sum_own && beat_q == 2'd0) begin
        a_sum_order : assert (det_out_q == sw_dets_in_q);
        a_sum_drops : assert (m_axis_tdata[31:16] == sw_drops_q);
        a_sum_flags : assert (m_axis_tdata[55:48] != 8'd0 || m_axis_tdata[47:32] == sw_flags_q);
        a_sum_own_flags : assert ((m_axis_tdata[47:32] & sw_flags_q) == sw_flags_q);
        a_sum_merged_flag :
        assert (m_axis_tdata[PK_FLAG_MERGED+32] == (m_axis_tdata[55:48] != 8'd0));
      end
      if (out_fire && sum_own && beat_q == 2'd1) a_sum_time : assert (m_axis_tdata == sw_time_q);
      if (out_fire && sum_own && beat_q == 2'd2) begin
        a_sum_fields :
        assert (m_axis_tdata[63:48] == sw_seq_q && m_axis_tdata[47:32] == sw_azim_q &&
                               m_axis_tdata[28:16] == sw_dets_q && m_axis_tdata[12:0] == sw_cells_q);
      end
      if (out_fire && sum_merged) begin
        a_merged_flags :
        assert ((m_axis_tdata[47:32] & sw_flags_q) == sw_flags_q &&
                                 m_axis_tdata[32+PK_FLAG_MERGED]);
      end

      // every summary accounts for sweeps that have ended
      a_no_extra_sum : assert (covered_q <= sweeps_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_drop : cover (rpt_evt_drop);
      c_merge : cover (rpt_evt_sum_lost);
      c_pick_out : cover (out_fire && det_pick_out && beat_q == 2'd2);
    end
  end

endmodule
