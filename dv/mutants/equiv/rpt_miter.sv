// =============================================================================
// rpt_miter.sv : report unit against a mutant copy
// =============================================================================

module rpt_miter (
    input logic        clk,
    input logic        rst_n,
    input logic        csr_hold,
    input logic [ 2:0] csr_mode,
    input logic [ 5:0] csr_hist_bin,
    input logic        win_take,
    input logic [15:0] ing_desc_seq,
    input logic [63:0] ing_desc_time,
    input logic [15:0] ing_desc_azim,
    input logic [15:0] ing_desc_flags,
    input logic        thr_dec_valid,
    input logic        thr_dec_hit,
    input logic [11:0] thr_dec_range,
    input logic [15:0] thr_dec_level,
    input logic [15:0] thr_dec_threshold,
    input logic [ 5:0] thr_dec_depth,
    input logic        thr_dec_first,
    input logic        thr_dec_last,
    input logic        thr_dec_map,
    input logic        m_axis_tready
);

  localparam int WIN_MAX = 8;
  localparam int DET_DEPTH = 2;
  localparam int SUM_DEPTH = 2;
  localparam int OUT_W = 295;

  // Every output but the histogram port, packed
  logic [OUT_W-1:0] gold_out;
  logic [OUT_W-1:0] gate_out;
  logic [     31:0] gold_hist;
  logic [     31:0] gate_hist;

  // ---------------------------------------------------------------------------
  // Both copies
  // ---------------------------------------------------------------------------
  pk_rpt #(
      .WIN_MAX  (WIN_MAX),
      .DET_DEPTH(DET_DEPTH),
      .SUM_DEPTH(SUM_DEPTH)
  ) u_gold (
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
      .thr_dec_first    (thr_dec_first),
      .thr_dec_last     (thr_dec_last),
      .thr_dec_map      (thr_dec_map),
      .dec_valid        (gold_out[0]),
      .dec_hit          (gold_out[1]),
      .dec_range        (gold_out[13:2]),
      .dec_level        (gold_out[29:14]),
      .dec_threshold    (gold_out[45:30]),
      .dec_depth        (gold_out[51:46]),
      .dec_first        (gold_out[52]),
      .dec_last         (gold_out[53]),
      .dec_seq          (gold_out[69:54]),
      .m_axis_tvalid    (gold_out[70]),
      .m_axis_tready    (m_axis_tready),
      .m_axis_tdata     (gold_out[134:71]),
      .m_axis_tlast     (gold_out[135]),
      .rpt_sweep_done   (gold_out[136]),
      .rpt_busy         (gold_out[137]),
      .rpt_evt_drop     (gold_out[138]),
      .rpt_evt_sum_lost (gold_out[139]),
      .rpt_hist_data    (gold_hist),
      .rpt_sum_seq      (gold_out[155:140]),
      .rpt_sum_time     (gold_out[219:156]),
      .rpt_sum_azim     (gold_out[235:220]),
      .rpt_sum_cells    (gold_out[248:236]),
      .rpt_sum_dets     (gold_out[261:249]),
      .rpt_sum_drops    (gold_out[277:262]),
      .rpt_sum_flags    (gold_out[293:278]),
      .rpt_held         (gold_out[294])
  );

  pk_rpt_gate #(
      .WIN_MAX  (WIN_MAX),
      .DET_DEPTH(DET_DEPTH),
      .SUM_DEPTH(SUM_DEPTH)
  ) u_gate (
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
      .thr_dec_first    (thr_dec_first),
      .thr_dec_last     (thr_dec_last),
      .thr_dec_map      (thr_dec_map),
      .dec_valid        (gate_out[0]),
      .dec_hit          (gate_out[1]),
      .dec_range        (gate_out[13:2]),
      .dec_level        (gate_out[29:14]),
      .dec_threshold    (gate_out[45:30]),
      .dec_depth        (gate_out[51:46]),
      .dec_first        (gate_out[52]),
      .dec_last         (gate_out[53]),
      .dec_seq          (gate_out[69:54]),
      .m_axis_tvalid    (gate_out[70]),
      .m_axis_tready    (m_axis_tready),
      .m_axis_tdata     (gate_out[134:71]),
      .m_axis_tlast     (gate_out[135]),
      .rpt_sweep_done   (gate_out[136]),
      .rpt_busy         (gate_out[137]),
      .rpt_evt_drop     (gate_out[138]),
      .rpt_evt_sum_lost (gate_out[139]),
      .rpt_hist_data    (gate_hist),
      .rpt_sum_seq      (gate_out[155:140]),
      .rpt_sum_time     (gate_out[219:156]),
      .rpt_sum_azim     (gate_out[235:220]),
      .rpt_sum_cells    (gate_out[248:236]),
      .rpt_sum_dets     (gate_out[261:249]),
      .rpt_sum_drops    (gate_out[277:262]),
      .rpt_sum_flags    (gate_out[293:278]),
      .rpt_held         (gate_out[294])
  );

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  logic init_done = 1'b0;

  always_ff @(posedge clk) init_done <= 1'b1;

  always_comb begin
    if (!init_done) assume (!rst_n);
  end

  // The register decode maps HIST words 0 to N_max only and reads every other
  // word of the page as 0, so the histogram port counts for those bins alone.
  // Every other output is compared in every cycle.
  always_comb begin
    if (init_done && rst_n) begin
      assert (gold_out == gate_out);
      if (csr_hist_bin <= WIN_MAX) assert (gold_hist == gate_hist);
    end
  end

  // Both copies hold the same state. Queue entries carry no reset, so only
  // those between the read and write pointers are compared.
  logic [1:0] det_count;
  logic [1:0] sum_count;

  assign det_count = u_gold.u_det_fifo.fifo_wr_ptr - u_gold.u_det_fifo.fifo_rd_ptr;
  assign sum_count = u_gold.sum_wr_ptr - u_gold.sum_rd_ptr;

  // Occupancy and beat bounds, and a record in transmission still sits in
  // its queue
  always_comb begin
    if (init_done && rst_n) begin
      assert (det_count <= DET_DEPTH);
      assert (sum_count <= SUM_DEPTH);
      assert (u_gold.out_beat_q <= 2'd2);
      assert (u_gold.out_busy_q || (u_gold.out_beat_q == 2'd0));
      if (u_gold.out_busy_q) assert (u_gold.out_sum_q ? (sum_count != 0) : (det_count != 0));
    end
  end

  always_comb begin
    if (init_done && rst_n) begin
      assert (u_gold.rpt_seq_q == u_gate.rpt_seq_q);
      assert (u_gold.rpt_time_q == u_gate.rpt_time_q);
      assert (u_gold.rpt_azim_q == u_gate.rpt_azim_q);
      assert (u_gold.rpt_flags_q == u_gate.rpt_flags_q);
      assert (u_gold.det_push_mark == u_gate.det_push_mark);
      assert (u_gold.det_pop_mark == u_gate.det_pop_mark);
      assert (u_gold.cnt_cells_q == u_gate.cnt_cells_q);
      assert (u_gold.cnt_dets_q == u_gate.cnt_dets_q);
      assert (u_gold.cnt_drops_q == u_gate.cnt_drops_q);
      assert (u_gold.cnt_overflow_q == u_gate.cnt_overflow_q);
      assert (u_gold.out_busy_q == u_gate.out_busy_q);
      assert (u_gold.out_sum_q == u_gate.out_sum_q);
      assert (u_gold.out_beat_q == u_gate.out_beat_q);
      assert (u_gold.u_det_fifo.fifo_wr_ptr == u_gate.u_det_fifo.fifo_wr_ptr);
      assert (u_gold.u_det_fifo.fifo_rd_ptr == u_gate.u_det_fifo.fifo_rd_ptr);
      assert (u_gold.sum_wr_ptr == u_gate.sum_wr_ptr);
      assert (u_gold.sum_rd_ptr == u_gate.sum_rd_ptr);
      for (int b = 0; b <= WIN_MAX; b++) begin
        assert (u_gold.hist_work_q[b] == u_gate.hist_work_q[b]);
        assert (u_gold.hist_read_q[b] == u_gate.hist_read_q[b]);
      end
      for (int e = 0; e < DET_DEPTH; e++) begin
        if (1'(e - u_gold.u_det_fifo.fifo_rd_ptr[0]) < det_count)
          assert (u_gold.u_det_fifo.fifo_mem[e] == u_gate.u_det_fifo.fifo_mem[e]);
      end
      for (int e = 0; e < SUM_DEPTH; e++) begin
        if (1'(e - u_gold.sum_rd_ptr[0]) < sum_count) begin
          assert (u_gold.sum_seq_q[e] == u_gate.sum_seq_q[e]);
          assert (u_gold.sum_time_q[e] == u_gate.sum_time_q[e]);
          assert (u_gold.sum_azim_q[e] == u_gate.sum_azim_q[e]);
          assert (u_gold.sum_cells_q[e] == u_gate.sum_cells_q[e]);
          assert (u_gold.sum_dets_q[e] == u_gate.sum_dets_q[e]);
          assert (u_gold.sum_drops_q[e] == u_gate.sum_drops_q[e]);
          assert (u_gold.sum_flags_q[e] == u_gate.sum_flags_q[e]);
          assert (u_gold.sum_lost_q[e] == u_gate.sum_lost_q[e]);
          assert (u_gold.sum_mark_q[e] == u_gate.sum_mark_q[e]);
        end
      end
    end
  end

endmodule
