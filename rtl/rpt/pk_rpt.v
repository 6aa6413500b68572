// =============================================================================
// pk_rpt.v : decision port, report records, sweep counts
// =============================================================================

module pk_rpt #(
    parameter WIN_MAX   = 48,
    parameter DET_DEPTH = 16,
    parameter SUM_DEPTH = 4
) (
    clk,
    rst_n,
    csr_hold,
    csr_mode,
    csr_hist_bin,
    win_take,
    ing_desc_seq,
    ing_desc_time,
    ing_desc_azim,
    ing_desc_flags,
    thr_dec_valid,
    thr_dec_hit,
    thr_dec_range,
    thr_dec_level,
    thr_dec_threshold,
    thr_dec_depth,
    thr_dec_first,
    thr_dec_last,
    thr_dec_map,
    dec_valid,
    dec_hit,
    dec_range,
    dec_level,
    dec_threshold,
    dec_depth,
    dec_first,
    dec_last,
    dec_seq,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tlast,
    rpt_sweep_done,
    rpt_busy,
    rpt_evt_drop,
    rpt_evt_sum_lost,
    rpt_hist_data,
    rpt_sum_seq,
    rpt_sum_time,
    rpt_sum_azim,
    rpt_sum_cells,
    rpt_sum_dets,
    rpt_sum_drops,
    rpt_sum_flags,
    rpt_held
);

  // The shared definitions hold every unit's figures, most unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam BINS = WIN_MAX + 1;
  localparam DET_PTR_W = $clog2(DET_DEPTH);
  localparam SUM_PTR_W = $clog2(SUM_DEPTH);
  localparam DROPS_W = 16;
  localparam LOST_W = 8;
  localparam [DROPS_W-1:0] DROPS_MAX = {DROPS_W{1'b1}};
  localparam [LOST_W-1:0] LOST_MAX = {LOST_W{1'b1}};
  localparam HIST_DATA_W = 32;
  localparam BEAT_W = 2;
  localparam [BEAT_W-1:0] BEAT_LAST = PK_REC_BEATS - 1;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire csr_hold;
  input wire [PK_MODE_W-1:0] csr_mode;
  input wire [PK_DEPTH_W-1:0] csr_hist_bin;
  input wire win_take;
  input wire [PK_SEQ_W-1:0] ing_desc_seq;
  input wire [PK_TIME_W-1:0] ing_desc_time;
  input wire [PK_AZ_W-1:0] ing_desc_azim;
  input wire [PK_FLAGS_W-1:0] ing_desc_flags;
  input wire thr_dec_valid;
  input wire thr_dec_hit;
  input wire [PK_RNG_W-1:0] thr_dec_range;
  input wire [PK_LVL_W-1:0] thr_dec_level;
  input wire [PK_LVL_W-1:0] thr_dec_threshold;
  input wire [PK_DEPTH_W-1:0] thr_dec_depth;
  input wire thr_dec_first;
  input wire thr_dec_last;
  input wire thr_dec_map;
  output reg dec_valid;
  output reg dec_hit;
  output reg [PK_RNG_W-1:0] dec_range;
  output reg [PK_LVL_W-1:0] dec_level;
  output reg [PK_LVL_W-1:0] dec_threshold;
  output reg [PK_DEPTH_W-1:0] dec_depth;
  output reg dec_first;
  output reg dec_last;
  output reg [PK_SEQ_W-1:0] dec_seq;
  output reg m_axis_tvalid;
  input wire m_axis_tready;
  output reg [PK_RPT_W-1:0] m_axis_tdata;
  output reg m_axis_tlast;
  output wire rpt_sweep_done;
  output reg rpt_busy;
  output wire rpt_evt_drop;
  output wire rpt_evt_sum_lost;
  output wire [HIST_DATA_W-1:0] rpt_hist_data;
  output reg [PK_SEQ_W-1:0] rpt_sum_seq;
  output reg [PK_TIME_W-1:0] rpt_sum_time;
  output reg [PK_AZ_W-1:0] rpt_sum_azim;
  output reg [PK_LEN_W-1:0] rpt_sum_cells;
  output reg [PK_LEN_W-1:0] rpt_sum_dets;
  output reg [DROPS_W-1:0] rpt_sum_drops;
  output reg [PK_FLAGS_W-1:0] rpt_sum_flags;
  output wire rpt_held;

  // ---------------------------------------------------------------------------
  // Descriptor latch
  // ---------------------------------------------------------------------------
  reg [PK_SEQ_W-1:0] rpt_seq_q;
  reg [PK_TIME_W-1:0] rpt_time_q;
  reg [PK_AZ_W-1:0] rpt_azim_q;
  reg [PK_FLAGS_W-1:0] rpt_flags_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rpt_seq_q   <= {PK_SEQ_W{1'b0}};
      rpt_time_q  <= {PK_TIME_W{1'b0}};
      rpt_azim_q  <= {PK_AZ_W{1'b0}};
      rpt_flags_q <= {PK_FLAGS_W{1'b0}};
    end else if (win_take) begin
      rpt_seq_q   <= ing_desc_seq;
      rpt_time_q  <= ing_desc_time;
      rpt_azim_q  <= ing_desc_azim;
      rpt_flags_q <= ing_desc_flags;
    end
  end

  // ---------------------------------------------------------------------------
  // Decision port
  // ---------------------------------------------------------------------------
  // MAP bit of the record, which the decision port does not carry
  reg rpt_map_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rpt_map_q <= 1'b0;
    end else if (thr_dec_valid) begin
      rpt_map_q <= thr_dec_map;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid     <= 1'b0;
      dec_hit       <= 1'b0;
      dec_range     <= {PK_RNG_W{1'b0}};
      dec_level     <= {PK_LVL_W{1'b0}};
      dec_threshold <= {PK_LVL_W{1'b0}};
      dec_depth     <= {PK_DEPTH_W{1'b0}};
      dec_first     <= 1'b0;
      dec_last      <= 1'b0;
      dec_seq       <= {PK_SEQ_W{1'b0}};
    end else begin
      dec_valid <= thr_dec_valid;
      if (thr_dec_valid) begin
        dec_hit       <= thr_dec_hit;
        dec_range     <= thr_dec_range;
        dec_level     <= thr_dec_level;
        dec_threshold <= thr_dec_threshold;
        dec_depth     <= thr_dec_depth;
        dec_first     <= thr_dec_first;
        dec_last      <= thr_dec_last;
        dec_seq       <= rpt_seq_q;
      end
    end
  end

  // Sweep end, seen on the registered decision
  wire rpt_sweep_end = dec_valid && dec_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rpt_busy <= 1'b0;
    end else if (win_take) begin
      rpt_busy <= 1'b1;
    end else if (rpt_sweep_end) begin
      rpt_busy <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Detection FIFO
  // ---------------------------------------------------------------------------
  wire [PK_REC_W-1:0] det_wr_data;
  wire [PK_REC_W-1:0] det_rd_data;
  wire det_empty;
  wire det_full;
  wire det_push;
  wire det_pop;
  wire det_drop;

  assign det_push = dec_valid && dec_hit && !det_full;
  assign det_drop = dec_valid && dec_hit && det_full;

  // beat 0, type and cell fields
  assign det_wr_data[PK_RPT_W-1:0] = {
    PK_REC_TYPE_DET,
    {(4 - PK_MODE_W) {1'b0}},
    csr_mode,
    dec_range,
    dec_depth,
    {(PK_RPT_W - 33 - 4 - 4 - PK_RNG_W - PK_DEPTH_W) {1'b0}},
    rpt_map_q,
    dec_level,
    dec_threshold
  };

  // beat 1, trigger time
  assign det_wr_data[2*PK_RPT_W-1:PK_RPT_W] = rpt_time_q;

  // beat 2, sequence and azimuth
  assign det_wr_data[3*PK_RPT_W-1:2*PK_RPT_W] = {
    dec_seq, rpt_azim_q, {(PK_RPT_W - PK_SEQ_W - PK_AZ_W) {1'b0}}
  };

  pk_fifo #(
      .WIDTH(PK_REC_W),
      .DEPTH(DET_DEPTH),
      .PTR_W(DET_PTR_W)
  ) u_det_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (det_push),
      .wr_data(det_wr_data),
      .rd_en  (det_pop),
      .rd_data(det_rd_data),
      .empty  (det_empty),
      .full   (det_full)
  );

  // Records pushed and sent, modulo twice the depth, mark summary release
  reg [DET_PTR_W:0] det_push_mark;
  reg [DET_PTR_W:0] det_pop_mark;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_push_mark <= {(DET_PTR_W + 1) {1'b0}};
      det_pop_mark  <= {(DET_PTR_W + 1) {1'b0}};
    end else begin
      if (det_push) begin
        det_push_mark <= det_push_mark + 1'b1;
      end
      if (det_pop) begin
        det_pop_mark <= det_pop_mark + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Per-sweep counts
  // ---------------------------------------------------------------------------
  reg [PK_LEN_W-1:0] cnt_cells_q;
  reg [PK_LEN_W-1:0] cnt_dets_q;
  reg [DROPS_W-1:0] cnt_drops_q;
  reg cnt_overflow_q;

  wire [PK_LEN_W-1:0] cnt_cells_nx = cnt_cells_q + {{(PK_LEN_W - 1) {1'b0}}, dec_valid};
  wire [PK_LEN_W-1:0] cnt_dets_nx = cnt_dets_q + {{(PK_LEN_W - 1) {1'b0}}, (dec_valid && dec_hit)};
  wire [DROPS_W-1:0] cnt_drops_nx =
      (det_drop && (cnt_drops_q != DROPS_MAX)) ? cnt_drops_q + 1'b1 : cnt_drops_q;
  wire cnt_overflow_nx = cnt_overflow_q || det_drop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_cells_q    <= {PK_LEN_W{1'b0}};
      cnt_dets_q     <= {PK_LEN_W{1'b0}};
      cnt_drops_q    <= {DROPS_W{1'b0}};
      cnt_overflow_q <= 1'b0;
    end else if (rpt_sweep_end) begin
      cnt_cells_q    <= {PK_LEN_W{1'b0}};
      cnt_dets_q     <= {PK_LEN_W{1'b0}};
      cnt_drops_q    <= {DROPS_W{1'b0}};
      cnt_overflow_q <= 1'b0;
    end else begin
      cnt_cells_q    <= cnt_cells_nx;
      cnt_dets_q     <= cnt_dets_nx;
      cnt_drops_q    <= cnt_drops_nx;
      cnt_overflow_q <= cnt_overflow_nx;
    end
  end

  // Flags of the ending sweep
  wire [PK_FLAGS_W-1:0] sum_new_flags = rpt_flags_q | ({{(PK_FLAGS_W - 1) {1'b0}}, cnt_overflow_nx}
      << PK_FLAG_OVERFLOW);

  // ---------------------------------------------------------------------------
  // Depth histogram, working and readable copies
  // ---------------------------------------------------------------------------
  reg [PK_LEN_W-1:0] hist_work_q[0:BINS-1];
  reg [PK_LEN_W-1:0] hist_read_q[0:BINS-1];
  wire rpt_publish = rpt_sweep_end && !csr_hold;

  genvar bin;
  generate
    for (bin = 0; bin < BINS; bin = bin + 1) begin : g_hist
      wire hist_hit = dec_valid && (dec_depth == bin);
      wire [PK_LEN_W-1:0] hist_work_nx = hist_work_q[bin] + {{(PK_LEN_W - 1) {1'b0}}, hist_hit};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          hist_work_q[bin] <= {PK_LEN_W{1'b0}};
        end else if (rpt_sweep_end) begin
          hist_work_q[bin] <= {PK_LEN_W{1'b0}};
        end else begin
          hist_work_q[bin] <= hist_work_nx;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          hist_read_q[bin] <= {PK_LEN_W{1'b0}};
        end else if (rpt_publish) begin
          hist_read_q[bin] <= hist_work_nx;
        end
      end
    end
  endgenerate

  localparam BIN_IW = $clog2(BINS);
  localparam BIN_SLOTS = 1 << BIN_IW;
  localparam [PK_DEPTH_W-1:0] BIN_LIM = BINS[PK_DEPTH_W-1:0];

  // Read through a power-of-two view whose spare slots are zero, so that no
  // index of BIN_IW bits can pass the end of the histogram.
  wire [PK_LEN_W-1:0] hist_read_view[0:BIN_SLOTS-1];

  genvar slot;
  generate
    for (slot = 0; slot < BIN_SLOTS; slot = slot + 1) begin : g_hist_view
      if (slot < BINS) begin : g_bin
        assign hist_read_view[slot] = hist_read_q[slot];
      end else begin : g_spare
        assign hist_read_view[slot] = {PK_LEN_W{1'b0}};
      end
    end
  endgenerate

  wire [BIN_IW-1:0] hist_bin_index = csr_hist_bin[BIN_IW-1:0];
  wire hist_bin_valid = (csr_hist_bin < BIN_LIM);
  wire [PK_LEN_W-1:0] hist_bin_data =
      hist_bin_valid ? hist_read_view[hist_bin_index] : {PK_LEN_W{1'b0}};

  assign rpt_hist_data = {{(HIST_DATA_W - PK_LEN_W) {1'b0}}, hist_bin_data};

  // ---------------------------------------------------------------------------
  // Readable summary
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rpt_sum_seq   <= {PK_SEQ_W{1'b0}};
      rpt_sum_time  <= {PK_TIME_W{1'b0}};
      rpt_sum_azim  <= {PK_AZ_W{1'b0}};
      rpt_sum_cells <= {PK_LEN_W{1'b0}};
      rpt_sum_dets  <= {PK_LEN_W{1'b0}};
      rpt_sum_drops <= {DROPS_W{1'b0}};
      rpt_sum_flags <= {PK_FLAGS_W{1'b0}};
    end else if (rpt_publish) begin
      rpt_sum_seq   <= rpt_seq_q;
      rpt_sum_time  <= rpt_time_q;
      rpt_sum_azim  <= rpt_azim_q;
      rpt_sum_cells <= cnt_cells_nx;
      rpt_sum_dets  <= cnt_dets_nx;
      rpt_sum_drops <= cnt_drops_nx;
      rpt_sum_flags <= sum_new_flags;
    end
  end

  assign rpt_held       = csr_hold;
  assign rpt_sweep_done = rpt_sweep_end;
  assign rpt_evt_drop   = det_drop;

  // ---------------------------------------------------------------------------
  // Summary queue
  // ---------------------------------------------------------------------------
  // A new summary that finds the queue full is merged into the newest entry.
  // The oldest entry may be in transmission, but with the queue full the
  // newest entry is never the oldest, so the merge never touches a record that
  // has started.
  reg [PK_SEQ_W-1:0] sum_seq_q[0:SUM_DEPTH-1];
  reg [PK_TIME_W-1:0] sum_time_q[0:SUM_DEPTH-1];
  reg [PK_AZ_W-1:0] sum_azim_q[0:SUM_DEPTH-1];
  reg [PK_LEN_W-1:0] sum_cells_q[0:SUM_DEPTH-1];
  reg [PK_LEN_W-1:0] sum_dets_q[0:SUM_DEPTH-1];
  reg [DROPS_W-1:0] sum_drops_q[0:SUM_DEPTH-1];
  reg [PK_FLAGS_W-1:0] sum_flags_q[0:SUM_DEPTH-1];
  reg [LOST_W-1:0] sum_lost_q[0:SUM_DEPTH-1];
  reg [DET_PTR_W:0] sum_mark_q[0:SUM_DEPTH-1];

  reg [SUM_PTR_W:0] sum_wr_ptr;
  reg [SUM_PTR_W:0] sum_rd_ptr;
  wire sum_empty = (sum_wr_ptr == sum_rd_ptr);
  wire sum_full = (sum_wr_ptr[SUM_PTR_W-1:0] == sum_rd_ptr[SUM_PTR_W-1:0]) &&
      (sum_wr_ptr[SUM_PTR_W] != sum_rd_ptr[SUM_PTR_W]);
  wire [SUM_PTR_W-1:0] sum_tail = sum_wr_ptr[SUM_PTR_W-1:0] - 1'b1;
  wire [SUM_PTR_W-1:0] sum_head = sum_rd_ptr[SUM_PTR_W-1:0];
  wire sum_push = rpt_sweep_end && !sum_full;
  wire sum_merge = rpt_sweep_end && sum_full;
  wire sum_pop;

  // The summary follows every record pushed up to and including this cycle
  wire [DET_PTR_W:0] sum_new_mark = det_push_mark + {{DET_PTR_W{1'b0}}, det_push};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_wr_ptr <= {(SUM_PTR_W + 1) {1'b0}};
      sum_rd_ptr <= {(SUM_PTR_W + 1) {1'b0}};
    end else begin
      if (sum_push) begin
        sum_wr_ptr <= sum_wr_ptr + 1'b1;
      end
      if (sum_pop) begin
        sum_rd_ptr <= sum_rd_ptr + 1'b1;
      end
    end
  end

  // A push and a merge never meet, so the entry written by either takes one
  // explicit slot and value. Left implicit, the two exclusive writes become a
  // parallel mux with an unknown default in the reference of the equivalence
  // check.
  wire sum_wr_en = sum_push || sum_merge;
  wire [SUM_PTR_W-1:0] sum_wr_slot = sum_merge ? sum_tail : sum_wr_ptr[SUM_PTR_W-1:0];
  wire [PK_FLAGS_W-1:0] sum_tail_flags = sum_flags_q[sum_tail];
  wire [LOST_W-1:0] sum_tail_lost = sum_lost_q[sum_tail];

  reg [PK_FLAGS_W-1:0] sum_flags_nx;
  reg [LOST_W-1:0] sum_lost_nx;

  always @(*) begin
    sum_flags_nx = sum_new_flags;
    sum_lost_nx  = {LOST_W{1'b0}};
    if (sum_merge) begin
      sum_flags_nx = sum_tail_flags | sum_new_flags |
          ({{(PK_FLAGS_W - 1) {1'b0}}, 1'b1} << PK_FLAG_MERGED);
      sum_lost_nx = sum_tail_lost;
      if (sum_tail_lost != LOST_MAX) begin
        sum_lost_nx = sum_tail_lost + 1'b1;
      end
    end
  end

  // Entries are written before they are read, so they carry no reset.
  always @(posedge clk) begin
    if (sum_push) begin
      sum_seq_q[sum_wr_ptr[SUM_PTR_W-1:0]]   <= rpt_seq_q;
      sum_time_q[sum_wr_ptr[SUM_PTR_W-1:0]]  <= rpt_time_q;
      sum_azim_q[sum_wr_ptr[SUM_PTR_W-1:0]]  <= rpt_azim_q;
      sum_cells_q[sum_wr_ptr[SUM_PTR_W-1:0]] <= cnt_cells_nx;
      sum_dets_q[sum_wr_ptr[SUM_PTR_W-1:0]]  <= cnt_dets_nx;
      sum_drops_q[sum_wr_ptr[SUM_PTR_W-1:0]] <= cnt_drops_nx;
      sum_mark_q[sum_wr_ptr[SUM_PTR_W-1:0]]  <= sum_new_mark;
    end
    if (sum_wr_en) begin
      sum_flags_q[sum_wr_slot] <= sum_flags_nx;
      sum_lost_q[sum_wr_slot]  <= sum_lost_nx;
    end
  end

  assign rpt_evt_sum_lost = sum_merge;

  // ---------------------------------------------------------------------------
  // Record selection
  // ---------------------------------------------------------------------------
  // A summary leaves once every detection record pushed before it has left.
  wire sum_ready = !sum_empty && (sum_mark_q[sum_head] == det_pop_mark);
  wire out_take;
  reg out_busy_q;
  reg out_sum_q;
  reg [BEAT_W-1:0] out_beat_q;

  wire out_next_sum = out_busy_q ? out_sum_q : sum_ready;
  wire out_have = out_busy_q || sum_ready || !det_empty;
  wire out_last = (out_beat_q == BEAT_LAST);

  assign out_take = (!m_axis_tvalid || m_axis_tready) && out_have;
  assign det_pop  = out_take && out_last && !out_next_sum;
  assign sum_pop  = out_take && out_last && out_next_sum;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_busy_q <= 1'b0;
      out_sum_q  <= 1'b0;
      out_beat_q <= {BEAT_W{1'b0}};
    end else if (out_take) begin
      out_busy_q <= !out_last;
      out_sum_q  <= out_next_sum;
      out_beat_q <= out_last ? {BEAT_W{1'b0}} : out_beat_q + 1'b1;
    end
  end

  // Summary record beats
  wire [PK_RPT_W-1:0] sum_beat0 = {
    PK_REC_TYPE_SUM,
    4'h0,
    sum_lost_q[sum_head],
    sum_flags_q[sum_head],
    sum_drops_q[sum_head],
    {(PK_RPT_W - 4 - 4 - LOST_W - PK_FLAGS_W - DROPS_W) {1'b0}}
  };
  wire [PK_RPT_W-1:0] sum_beat1 = sum_time_q[sum_head];
  wire [PK_RPT_W-1:0] sum_beat2 = {
    sum_seq_q[sum_head],
    sum_azim_q[sum_head],
    {(16 - PK_LEN_W) {1'b0}},
    sum_dets_q[sum_head],
    {(16 - PK_LEN_W) {1'b0}},
    sum_cells_q[sum_head]
  };

  reg [PK_RPT_W-1:0] out_beat_data;

  always @(*) begin
    case ({
      out_next_sum, out_beat_q
    })
      {1'b0, 2'd0} : out_beat_data = det_rd_data[PK_RPT_W-1:0];
      {1'b0, 2'd1} : out_beat_data = det_rd_data[2*PK_RPT_W-1:PK_RPT_W];
      {1'b0, 2'd2} : out_beat_data = det_rd_data[3*PK_RPT_W-1:2*PK_RPT_W];
      {1'b1, 2'd0} : out_beat_data = sum_beat0;
      {1'b1, 2'd1} : out_beat_data = sum_beat1;
      default:       out_beat_data = sum_beat2;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Stream output register
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axis_tvalid <= 1'b0;
      m_axis_tdata  <= {PK_RPT_W{1'b0}};
      m_axis_tlast  <= 1'b0;
    end else if (out_take) begin
      m_axis_tvalid <= 1'b1;
      m_axis_tdata  <= out_beat_data;
      m_axis_tlast  <= out_last;
    end else if (m_axis_tready) begin
      m_axis_tvalid <= 1'b0;
    end
  end

endmodule
