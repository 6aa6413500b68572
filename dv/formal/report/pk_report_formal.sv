// =============================================================================
// pk_report_formal.sv : report FIFO and summary queue proof harness
// =============================================================================

module pk_report_formal #(
    parameter WIN_MAX   = 8,
    parameter DET_DEPTH = 4,
    parameter SUM_DEPTH = 2,
    parameter PART      = 0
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
    input logic        thr_dec_map,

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

  localparam CNT_W = 8;
  localparam DET_PTR_W = $clog2(DET_DEPTH);
  localparam SUM_PTR_W = $clog2(SUM_DEPTH);
  localparam SUM_CNT_W = 9;
  localparam [SUM_CNT_W-1:0] SUM_CNT_MAX = {SUM_CNT_W{1'b1}};

  // lost count that a summary standing for count sweeps carries
  function automatic [7:0] lost_of(input logic [SUM_CNT_W-1:0] count);
    lost_of = (count > 9'd256) ? 8'd255 : 8'(count - 1'b1);
  endfunction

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
      .WIN_MAX  (WIN_MAX),
      .DET_DEPTH(DET_DEPTH),
      .SUM_DEPTH(SUM_DEPTH)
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
      .thr_dec_map      (thr_dec_map),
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
  // descriptor hold for the sweep. A sweep may be of any length.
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
  // The counters wrap, and only their difference is used.
  logic [CNT_W-1:0] det_in_q;
  logic [CNT_W-1:0] det_out_q;
  wire              det_accept = dec_valid && dec_hit && !rpt_evt_drop;
  wire              det_sent = out_fire && (beat_q == 2'd2) && !out_is_sum;
  wire  [CNT_W-1:0] det_flight = det_in_q - det_out_q;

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
  logic             det_done_q;
  logic [CNT_W-1:0] det_ord_q;
  logic [     63:0] det_beat0_q;
  logic [     63:0] det_beat1_q;
  logic [     63:0] det_beat2_q;
  wire              det_pending = det_picked_q && !det_done_q;
  wire  [CNT_W-1:0] det_pos = det_ord_q - det_out_q;
  wire              det_pick_out = det_pending && !out_is_sum && det_pos == '0;

  // MAP bit of the decision on the port, which carries no such field
  logic dec_map_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_map_q <= 1'b0;
    end else if (thr_dec_valid) begin
      dec_map_q <= thr_dec_map;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_picked_q <= 1'b0;
      det_done_q   <= 1'b0;
      det_ord_q    <= '0;
      det_beat0_q  <= '0;
      det_beat1_q  <= '0;
      det_beat2_q  <= '0;
    end else if (det_accept && pick_det && !det_picked_q) begin
      det_picked_q <= 1'b1;
      det_ord_q <= det_in_q;
      det_beat0_q <= {
        PK_REC_TYPE_DET, 1'b0, csr_mode, dec_range, dec_depth, 5'd0, dec_map_q, dec_level, dec_threshold
      };
      det_beat1_q <= time_q;
      det_beat2_q <= {dec_seq, azim_q, 32'd0};
    end else if (det_sent && det_pick_out) begin
      det_done_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Expected summary queue
  // ---------------------------------------------------------------------------
  // A summary entry is freed when the second beat of its record leaves. Each
  // entry counts the sweeps it stands for, and marks whether the picked
  // sweep is its own or merged into it.
  logic [SUM_PTR_W:0] exp_wr_q;
  logic [SUM_PTR_W:0] exp_rd_q;
  logic [SUM_CNT_W-1:0] exp_count_q[SUM_DEPTH];
  logic exp_own_q[SUM_DEPTH];
  logic exp_merged_q[SUM_DEPTH];
  wire [SUM_PTR_W:0] exp_used = exp_wr_q - exp_rd_q;
  wire exp_full = exp_used == SUM_DEPTH;
  wire [SUM_PTR_W-1:0] exp_head = exp_rd_q[SUM_PTR_W-1:0];
  wire [SUM_PTR_W-1:0] exp_tail = exp_wr_q[SUM_PTR_W-1:0] - 1'b1;
  wire exp_pop = out_fire && out_is_sum && beat_q == 2'd1;

  // the picked sweep, from its hand-over to its summary
  logic sw_arm_q;
  logic sw_open_q;
  logic [CNT_W-1:0] sw_dets_in_q;
  logic [15:0] sw_seq_q;
  logic [63:0] sw_time_q;
  logic [15:0] sw_azim_q;
  logic [15:0] sw_flags_q;
  logic [12:0] sw_cells_q;
  logic [12:0] sw_dets_q;
  logic [15:0] sw_drops_q;
  wire sw_end = sw_open_q && rpt_sweep_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sw_arm_q     <= 1'b0;
      sw_open_q    <= 1'b0;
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
        if (rpt_evt_drop && sw_drops_q != '1) sw_drops_q <= sw_drops_q + 1'b1;
        if (rpt_evt_drop) sw_flags_q[PK_FLAG_OVERFLOW] <= 1'b1;
        if (rpt_sweep_done) begin
          sw_open_q    <= 1'b0;
          sw_dets_in_q <= det_in_q + CNT_W'(det_accept);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exp_wr_q <= '0;
      exp_rd_q <= '0;
      for (int e = 0; e < SUM_DEPTH; e++) begin
        exp_count_q[e]  <= '0;
        exp_own_q[e]    <= 1'b0;
        exp_merged_q[e] <= 1'b0;
      end
    end else begin
      if (rpt_sweep_done && !exp_full) begin
        exp_wr_q <= exp_wr_q + 1'b1;
        exp_count_q[exp_wr_q[SUM_PTR_W-1:0]] <= 9'd1;
        exp_own_q[exp_wr_q[SUM_PTR_W-1:0]] <= sw_end;
        exp_merged_q[exp_wr_q[SUM_PTR_W-1:0]] <= 1'b0;
      end else if (rpt_sweep_done) begin
        if (exp_count_q[exp_tail] != SUM_CNT_MAX)
          exp_count_q[exp_tail] <= exp_count_q[exp_tail] + 1'b1;
        if (sw_end) exp_merged_q[exp_tail] <= 1'b1;
      end
      if (exp_pop) exp_rd_q <= exp_rd_q + 1'b1;
    end
  end

  // the summary record on the stream, from its first beat on
  logic        chk_own_q;
  wire         sum_start = out_fire && out_is_sum && beat_q == 2'd0;
  wire         sum_own = sum_start && exp_own_q[exp_head];
  wire         sum_merged = sum_start && exp_merged_q[exp_head];
  wire  [63:0] sw_beat2 = {sw_seq_q, sw_azim_q, 3'd0, sw_dets_q, 3'd0, sw_cells_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_own_q <= 1'b0;
    end else if (sum_start) begin
      chk_own_q <= exp_own_q[exp_head];
    end else if (out_fire && beat_q == 2'd2) begin
      chk_own_q <= 1'b0;
    end
  end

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
      if (det_sent) a_no_extra : assert (det_flight != '0);
      if (rpt_evt_drop) a_drop_full : assert (det_flight >= DET_DEPTH);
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
      // every summary stands for sweeps that have ended, none lost
      if (sum_start) begin
        a_no_extra_sum : assert (exp_used != '0);
        a_sum_lost : assert (m_axis_tdata[55:48] == lost_of(exp_count_q[exp_head]));
        a_sum_merged_flag :
        assert (m_axis_tdata[PK_FLAG_MERGED+32] == (m_axis_tdata[55:48] != 8'd0));
      end

      // the picked sweep's summary, after its records and before later ones
      if (sum_own) begin
        a_sum_order : assert (det_out_q == sw_dets_in_q);
        a_sum_drops : assert (m_axis_tdata[31:16] == sw_drops_q);
        a_sum_flags : assert (m_axis_tdata[55:48] != 8'd0 || m_axis_tdata[47:32] == sw_flags_q);
        a_sum_own_flags : assert ((m_axis_tdata[47:32] & sw_flags_q) == sw_flags_q);
      end
      if (out_fire && chk_own_q && beat_q == 2'd1) a_sum_time : assert (m_axis_tdata == sw_time_q);
      if (out_fire && chk_own_q && beat_q == 2'd2) a_sum_fields : assert (m_axis_tdata == sw_beat2);

      // a sweep merged into another summary leaves its flags there
      if (sum_merged) begin
        a_merged_flags :
        assert ((m_axis_tdata[47:32] & sw_flags_q) == sw_flags_q && m_axis_tdata[32+PK_FLAG_MERGED]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Invariants for induction
  // ---------------------------------------------------------------------------
  // These tie the unit's pointers, output stage and queue entries to the
  // counts above. They are proved together with the properties.
  wire [DET_PTR_W:0] fifo_wr = u_rpt.u_det_fifo.fifo_wr_ptr;
  wire [DET_PTR_W:0] fifo_rd = u_rpt.u_det_fifo.fifo_rd_ptr;
  wire [DET_PTR_W:0] fifo_used = fifo_wr - fifo_rd;
  wire [SUM_PTR_W:0] sum_used = u_rpt.sum_wr_ptr - u_rpt.sum_rd_ptr;
  wire rtl_sum = u_rpt.out_sum_q;
  wire [1:0] rtl_beat = u_rpt.out_beat_q;
  wire det_tail = m_axis_tvalid && !rtl_sum && rtl_beat == 2'd0;
  wire [DET_PTR_W-1:0] pick_slot = fifo_rd[DET_PTR_W-1:0] + DET_PTR_W'(det_pos) -
      DET_PTR_W'(det_tail);

  function automatic logic det_slot_used(input int slot);
    det_slot_used = DET_PTR_W'(slot - int'(fifo_rd[DET_PTR_W-1:0])) < fifo_used;
  endfunction

  function automatic logic sum_slot_used(input int slot);
    sum_slot_used = SUM_PTR_W'(slot - int'(exp_head)) < exp_used;
  endfunction

  // mark of a queued summary, counted from the FIFO read pointer
  function automatic logic [DET_PTR_W:0] mark_rel(input int slot);
    mark_rel = u_rpt.sum_mark_q[slot] - fifo_rd;
  endfunction

  // a detection record has left the FIFO head for the stream but not popped
  wire det_started = m_axis_tvalid && !rtl_sum && rtl_beat != 2'd0;

  int  own_slots;
  int  merged_slots;

  always_comb begin
    own_slots    = 0;
    merged_slots = 0;
    for (int slot = 0; slot < SUM_DEPTH; slot++) begin
      if (sum_slot_used(slot) && exp_own_q[slot]) own_slots = own_slots + 1;
      if (sum_slot_used(slot) && exp_merged_q[slot]) merged_slots = merged_slots + 1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // output stage
      i_beat_code : assert (rtl_beat != 2'd3 && u_rpt.out_busy_q == (rtl_beat != 2'd0));
      if (m_axis_tvalid) begin
        i_beat_out : assert (beat_q == ((rtl_beat == 2'd0) ? 2'd2 : rtl_beat - 1'b1));
        i_beat_last : assert (m_axis_tlast == (rtl_beat == 2'd0));
        i_beat_type : assert (out_is_sum == rtl_sum);
      end else begin
        i_beat_idle : assert (beat_q == 2'd0 && rtl_beat == 2'd0);
      end
      if (m_axis_tvalid && rtl_beat == 2'd1 && !rtl_sum)
        i_det_head0 : assert (m_axis_tdata == u_rpt.det_rd_data[63:0]);
      if (m_axis_tvalid && rtl_beat == 2'd2 && !rtl_sum)
        i_det_head1 : assert (m_axis_tdata == u_rpt.det_rd_data[127:64]);
      if (m_axis_tvalid && rtl_beat == 2'd1 && rtl_sum)
        i_sum_head0 : assert (m_axis_tdata == u_rpt.sum_beat0);
      if (m_axis_tvalid && rtl_beat == 2'd2 && rtl_sum)
        i_sum_head1 : assert (m_axis_tdata == u_rpt.sum_beat1);
      if (u_rpt.out_busy_q) i_busy_det : assert (rtl_sum || fifo_used != '0);
      if (u_rpt.out_busy_q) i_busy_sum : assert (!rtl_sum || sum_used != '0);

      // detection FIFO
      i_fifo_used : assert (fifo_used <= DET_DEPTH);
      i_fifo_marks :
      assert (u_rpt.det_push_mark == fifo_wr && u_rpt.det_pop_mark == fifo_rd &&
                            fifo_wr == (DET_PTR_W + 1)'(det_in_q));
      i_det_flight : assert (det_flight == CNT_W'(fifo_used) + CNT_W'(det_tail));
      i_desc :
      assert (time_q == u_rpt.rpt_time_q && azim_q == u_rpt.rpt_azim_q &&
              !u_rpt.rpt_flags_q[PK_FLAG_MERGED] && !u_rpt.rpt_flags_q[PK_FLAG_OVERFLOW]);
      i_busy : assert (rpt_busy == (sweep_q || (dec_valid && dec_last)));
      if (dec_valid) i_dec_busy : assert (rpt_busy);
      if (!rpt_busy) begin
        i_idle_counts :
        assert (u_rpt.cnt_cells_q == '0 && u_rpt.cnt_dets_q == '0 && u_rpt.cnt_drops_q == '0 &&
                !u_rpt.cnt_overflow_q);
      end

      // picked record
      if (det_pending) begin
        i_pick_flight : assert (det_pos < det_flight);
        if (det_pos == '0 && det_tail) begin
          i_pick_tail : assert (m_axis_tdata == det_beat2_q);
        end else begin
          i_pick_slot :
          assert (u_rpt.u_det_fifo.fifo_mem[pick_slot] == {det_beat2_q, det_beat1_q, det_beat0_q});
        end
      end

      // summary queue against the expected queue
      i_sum_ptrs : assert (u_rpt.sum_wr_ptr == exp_wr_q && u_rpt.sum_rd_ptr == exp_rd_q);
      i_sum_used : assert (exp_used <= SUM_DEPTH);
      if (m_axis_tvalid && rtl_sum && rtl_beat == 2'd1 && exp_own_q[exp_head])
        i_sum_ready : assert (det_out_q == sw_dets_in_q);
      i_own_once : assert (own_slots + (chk_own_q && rtl_beat == 2'd0) <= 1);
      if (sw_open_q) i_sweep_armed : assert (sw_arm_q);
      if (own_slots != 0 || merged_slots != 0 || chk_own_q)
        i_sweep_ended : assert (sw_arm_q && !sw_open_q);
      if (chk_own_q) begin
        i_chk_own : assert (m_axis_tvalid && rtl_sum && beat_q != 2'd0 && !sw_open_q);
        if (rtl_beat == 2'd2) i_chk_head : assert (exp_own_q[exp_head]);
        if (rtl_beat == 2'd0) i_chk_tail : assert (m_axis_tdata == sw_beat2);
      end

      // picked sweep in progress
      if (sw_open_q) begin
        i_sweep_open :
        assert (rpt_busy && u_rpt.rpt_seq_q == sw_seq_q && u_rpt.rpt_time_q == sw_time_q &&
                u_rpt.rpt_azim_q == sw_azim_q && u_rpt.cnt_cells_q == sw_cells_q &&
                u_rpt.cnt_dets_q == sw_dets_q && u_rpt.cnt_drops_q == sw_drops_q &&
                (u_rpt.rpt_flags_q | (16'(u_rpt.cnt_overflow_q) << PK_FLAG_OVERFLOW)) ==
                sw_flags_q && !sw_flags_q[PK_FLAG_MERGED]);
      end
    end
  end

  for (genvar slot = 0; slot < DET_DEPTH; slot++) begin : g_fifo_slot
    always_ff @(posedge clk) begin
      if (rst_n && det_slot_used(slot))
        i_fifo_type : assert (u_rpt.u_det_fifo.fifo_mem[slot][63:60] == PK_REC_TYPE_DET);
    end
  end

  for (genvar slot = 0; slot < SUM_DEPTH; slot++) begin : g_sum_slot
    always_ff @(posedge clk) begin
      if (rst_n && sum_slot_used(slot)) begin
        i_sum_mark : assert (mark_rel(slot) <= fifo_used && (mark_rel(slot) != '0 || !det_started));
        if (SUM_PTR_W'(slot - int'(exp_head)) + 1 < exp_used)
          i_sum_mark_order : assert (mark_rel(slot) <= mark_rel((slot + 1) % SUM_DEPTH));
        i_sum_count :
        assert (exp_count_q[slot] != '0 && u_rpt.sum_lost_q[slot] == lost_of(
            exp_count_q[slot]
        ) && u_rpt.sum_flags_q[slot][PK_FLAG_MERGED] == (exp_count_q[slot] != 9'd1));
        if (exp_own_q[slot]) begin
          i_sum_own :
          assert (!sw_open_q && u_rpt.sum_seq_q[slot] == sw_seq_q &&
                    u_rpt.sum_time_q[slot] == sw_time_q &&
                    u_rpt.sum_azim_q[slot] == sw_azim_q &&
                    u_rpt.sum_cells_q[slot] == sw_cells_q &&
                    u_rpt.sum_dets_q[slot] == sw_dets_q &&
                    u_rpt.sum_drops_q[slot] == sw_drops_q &&
                    (u_rpt.sum_flags_q[slot] & sw_flags_q) == sw_flags_q &&
                    (exp_count_q[slot] != 9'd1 || u_rpt.sum_flags_q[slot] == sw_flags_q) &&
                    u_rpt.sum_mark_q[slot] == (DET_PTR_W + 1)'(sw_dets_in_q) &&
                    CNT_W'(sw_dets_in_q - det_out_q) <= det_flight &&
                    (sw_dets_in_q != det_out_q || !m_axis_tvalid || rtl_sum));
        end
        if (exp_merged_q[slot]) begin
          i_sum_merged :
          assert (!sw_open_q && (u_rpt.sum_flags_q[slot] & sw_flags_q) == sw_flags_q &&
                    exp_count_q[slot] != 9'd1);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  // A full FIFO, a drop, a full queue, a merge and a merged summary on the
  // stream are all reached at the reduced depths.
  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_fifo_full : cover (fifo_used == DET_DEPTH);
      c_drop : cover (rpt_evt_drop);
      c_queue_full : cover (exp_full);
      c_merge : cover (rpt_evt_sum_lost);
      c_merged_out : cover (sum_start && m_axis_tdata[55:48] != 8'd0);
      c_pick_out : cover (out_fire && det_pick_out && beat_q == 2'd2);
      c_own_merged_out : cover (sum_own && m_axis_tdata[55:48] >= 8'd2);
    end
  end

endmodule
