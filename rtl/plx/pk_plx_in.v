// =============================================================================
// pk_plx_in.v : plot extractor input, record FIFO and sweep sequencer
// =============================================================================

module pk_plx_in #(
    parameter PLOT_MAX = 256
) (
    clk,
    rst_n,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tdata,
    s_axis_tlast,
    csr_enable,
    csr_flush_req,
    csr_gap_r,
    csr_gap_az,
    csr_split_drop,
    csr_ext_r,
    csr_ext_az,
    csr_min_cells,
    csr_min_sweeps,
    in_valid,
    run_in_ready,
    in_kind,
    in_range,
    in_level,
    in_weight,
    in_incomplete,
    in_sw_seq,
    in_sw_az,
    in_sw_time,
    in_sw_elapsed,
    in_cfg_gap_r,
    in_cfg_gap_az,
    in_cfg_split_drop,
    in_cfg_ext_r,
    in_cfg_ext_az,
    in_cfg_min_cells,
    in_cfg_min_sweeps,
    in_enabled,
    in_sweep,
    in_discard,
    in_flush,
    asc_flush_done,
    asc_pass_done,
    in_rec_ok,
    in_rec_err,
    in_sweep_end
);

  `include "pk_plx_defs.vh"

  // ---------------------------------------------------------------------------
  // FIFO entry and sizes
  // ---------------------------------------------------------------------------
  localparam KIND_W = 2;
  localparam FLAGS_W = 3;  // summary, ends previous, summary bad
  localparam ENTRY_W = FLAGS_W + PLX_SEQ_W + PLX_AZ_W + PLX_TIME_W + PLX_RNG_W + 2 * PLX_LVL_W;
  localparam IN_PTR_W = $clog2(PLX_IN_DEPTH);
  localparam STALL_W = $clog2(PLX_STALL_CYCLES) + 1;
  localparam [STALL_W-1:0] STALL_LIMIT = PLX_STALL_CYCLES[STALL_W-1:0];
  localparam COUNT_W = IN_PTR_W + 2;
  localparam [COUNT_W-1:0] IN_DEPTH = PLX_IN_DEPTH;

  // Prefetch after the one-cycle RAM read, deep enough to read every cycle
  localparam PF_DEPTH = 4;
  localparam PF_PTR_W = 2;
  localparam PF_COUNT_W = PF_PTR_W + 1;
  localparam [PF_COUNT_W-1:0] PF_LIMIT = PF_DEPTH;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire s_axis_tvalid;
  output wire s_axis_tready;
  input wire [PLX_AXIS_W-1:0] s_axis_tdata;
  input wire s_axis_tlast;
  input wire csr_enable;
  input wire csr_flush_req;
  input wire [PLX_GAP_R_W-1:0] csr_gap_r;
  input wire [PLX_GAP_AZ_W-1:0] csr_gap_az;
  input wire [PLX_SPLIT_DROP_W-1:0] csr_split_drop;
  input wire [PLX_EXT_R_W-1:0] csr_ext_r;
  input wire [PLX_EXT_AZ_W-1:0] csr_ext_az;
  input wire [PLX_MIN_CELLS_W-1:0] csr_min_cells;
  input wire [PLX_MIN_SWEEPS_W-1:0] csr_min_sweeps;
  output wire in_valid;
  input wire run_in_ready;
  output wire [KIND_W-1:0] in_kind;
  output wire [PLX_RNG_W-1:0] in_range;
  output wire [PLX_LVL_W-1:0] in_level;
  output wire [PLX_LVL_W-1:0] in_weight;
  output wire in_incomplete;
  output wire [PLX_SEQ_W-1:0] in_sw_seq;
  output wire [PLX_AZ_W-1:0] in_sw_az;
  output wire [PLX_TIME_W-1:0] in_sw_time;
  output wire [PLX_SEQ_W-1:0] in_sw_elapsed;
  output wire [PLX_GAP_R_W-1:0] in_cfg_gap_r;
  output wire [PLX_GAP_AZ_W-1:0] in_cfg_gap_az;
  output wire [PLX_SPLIT_DROP_W-1:0] in_cfg_split_drop;
  output wire [PLX_EXT_R_W-1:0] in_cfg_ext_r;
  output wire [PLX_EXT_AZ_W-1:0] in_cfg_ext_az;
  output wire [PLX_MIN_CELLS_W-1:0] in_cfg_min_cells;
  output wire [PLX_MIN_SWEEPS_W-1:0] in_cfg_min_sweeps;
  output wire in_enabled;
  output wire in_sweep;
  output wire in_discard;
  output wire in_flush;
  input wire asc_flush_done;
  input wire asc_pass_done;
  output wire in_rec_ok;
  output wire in_rec_err;
  output wire in_sweep_end;

  // ---------------------------------------------------------------------------
  // Parser
  // ---------------------------------------------------------------------------
  wire [1:0] prs_inflight;
  wire prs_rec;
  wire prs_wr;
  wire prs_sum;
  wire prs_end_prev;
  wire seq_stall_end;
  wire prs_sum_bad;
  wire [PLX_SEQ_W-1:0] prs_seq;
  wire [PLX_AZ_W-1:0] prs_az;
  wire [PLX_TIME_W-1:0] prs_time;
  wire [PLX_RNG_W-1:0] prs_range;
  wire [PLX_LVL_W-1:0] prs_level;
  wire [PLX_LVL_W-1:0] prs_weight;

  pk_plx_in_parse #(
      .PLOT_MAX(PLOT_MAX)
  ) u_parse (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tlast (s_axis_tlast),
      .prs_inflight (prs_inflight),
      .prs_rec      (prs_rec),
      .prs_wr       (prs_wr),
      .prs_sum      (prs_sum),
      .prs_end_prev (prs_end_prev),
      .prs_sum_bad  (prs_sum_bad),
      .prs_seq      (prs_seq),
      .prs_az       (prs_az),
      .prs_time     (prs_time),
      .prs_range    (prs_range),
      .prs_level    (prs_level),
      .prs_weight   (prs_weight),
      .in_rec_ok    (in_rec_ok),
      .in_rec_err   (in_rec_err),
      .in_sweep_end (in_sweep_end),
      .in_discard   (in_discard),
      .seq_stall_end(seq_stall_end)
  );

  // ---------------------------------------------------------------------------
  // Record FIFO
  // ---------------------------------------------------------------------------
  // The RAM takes the parser's write in its cycle and reads in every other
  // cycle, ahead of the sequencer, into the prefetch buffer.
  reg [IN_PTR_W:0] fifo_wr_ptr;
  reg [IN_PTR_W:0] fifo_rd_ptr;
  reg fifo_rd_inflight;
  reg [PF_COUNT_W-1:0] pf_count;
  wire [IN_PTR_W:0] fifo_count = fifo_wr_ptr - fifo_rd_ptr;
  wire fifo_has_data = (fifo_count != {(IN_PTR_W + 1) {1'b0}});
  wire pf_full;
  wire pf_room = !pf_full && !(fifo_rd_inflight && (pf_count == PF_LIMIT - 1'b1));
  wire fifo_rd = !prs_wr && fifo_has_data && pf_room;

  wire [ENTRY_W-1:0] fifo_wdata = {
    prs_sum, prs_end_prev, prs_sum_bad, prs_seq, prs_az, prs_time, prs_range, prs_level, prs_weight
  };
  wire [ENTRY_W-1:0] fifo_rdata;

  pk_ram_sp #(
      .DEPTH(PLX_IN_DEPTH),
      .WIDTH(ENTRY_W)
  ) u_fifo_ram (
      .clk  (clk),
      .en   (prs_wr || fifo_rd),
      .we   (prs_wr),
      .addr (prs_wr ? fifo_wr_ptr[IN_PTR_W-1:0] : fifo_rd_ptr[IN_PTR_W-1:0]),
      .wdata(fifo_wdata),
      .rdata(fifo_rdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_ptr      <= {(IN_PTR_W + 1) {1'b0}};
      fifo_rd_ptr      <= {(IN_PTR_W + 1) {1'b0}};
      fifo_rd_inflight <= 1'b0;
    end else begin
      if (prs_wr) begin
        fifo_wr_ptr <= fifo_wr_ptr + 1'b1;
      end
      if (fifo_rd) begin
        fifo_rd_ptr <= fifo_rd_ptr + 1'b1;
      end
      fifo_rd_inflight <= fifo_rd;
    end
  end

  // Ready while the RAM has room for every record already past the port
  wire [COUNT_W-1:0] fifo_claimed = {1'b0, fifo_count} + {{(COUNT_W - 2) {1'b0}}, prs_inflight};

  // The ready follows the synchronized reset, so that a beat is taken in the
  // first cycle out of reset.
  reg fifo_full_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_full_q <= 1'b0;
    end else begin
      fifo_full_q <= (fifo_claimed >= IN_DEPTH);
    end
  end

  assign s_axis_tready = rst_n && !fifo_full_q;

  // ---------------------------------------------------------------------------
  // Prefetch buffer
  // ---------------------------------------------------------------------------
  wire [ENTRY_W-1:0] pf_rdata;
  wire pf_empty;
  wire seq_pop;

  pk_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(PF_DEPTH),
      .PTR_W(PF_PTR_W)
  ) u_prefetch (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (fifo_rd_inflight),
      .wr_data(fifo_rdata),
      .rd_en  (seq_pop),
      .rd_data(pf_rdata),
      .empty  (pf_empty),
      .full   (pf_full)
  );

  // The two loads are exclusive, so the hold value is given explicitly to
  // keep an unknown default out of the reference of the equivalence check.
  reg [PF_COUNT_W-1:0] pf_count_nx;

  always @(*) begin
    pf_count_nx = pf_count;
    if (fifo_rd_inflight && !seq_pop) begin
      pf_count_nx = pf_count + 1'b1;
    end else if (!fifo_rd_inflight && seq_pop) begin
      pf_count_nx = pf_count - 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_count <= {PF_COUNT_W{1'b0}};
    end else begin
      pf_count <= pf_count_nx;
    end
  end

  wire hd_sum;
  wire hd_end_prev;
  wire hd_sum_bad;
  wire [PLX_SEQ_W-1:0] hd_seq;
  wire [PLX_AZ_W-1:0] hd_az;
  wire [PLX_TIME_W-1:0] hd_time;
  wire [PLX_RNG_W-1:0] hd_range;
  wire [PLX_LVL_W-1:0] hd_level;
  wire [PLX_LVL_W-1:0] hd_weight;

  assign {hd_sum, hd_end_prev, hd_sum_bad, hd_seq, hd_az, hd_time, hd_range, hd_level,
          hd_weight} = pf_rdata;

  // ---------------------------------------------------------------------------
  // Input stall
  // ---------------------------------------------------------------------------
  reg [STALL_W-1:0] stall_count;
  wire beat_taken = s_axis_tvalid && s_axis_tready;
  wire stall_full = (stall_count == STALL_LIMIT);
  wire in_stalled = stall_full && !beat_taken && !fifo_has_data && !fifo_rd_inflight && pf_empty;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_count <= {STALL_W{1'b0}};
    end else if (beat_taken) begin
      stall_count <= {STALL_W{1'b0}};
    end else if (!stall_full) begin
      stall_count <= stall_count + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  wire seq_sweep;
  wire seq_can_start;
  wire rec_waiting;

  pk_plx_in_seq #(
      .PLOT_MAX(PLOT_MAX)
  ) u_seq (
      .clk              (clk),
      .rst_n            (rst_n),
      .hd_valid         (!pf_empty),
      .hd_sum           (hd_sum),
      .hd_end_prev      (hd_end_prev),
      .hd_sum_bad       (hd_sum_bad),
      .hd_seq           (hd_seq),
      .hd_az            (hd_az),
      .hd_time          (hd_time),
      .hd_range         (hd_range),
      .hd_level         (hd_level),
      .hd_weight        (hd_weight),
      .in_stalled       (in_stalled),
      .seq_pop          (seq_pop),
      .seq_stall_end    (seq_stall_end),
      .csr_enable       (csr_enable),
      .csr_flush_req    (csr_flush_req),
      .csr_gap_r        (csr_gap_r),
      .csr_gap_az       (csr_gap_az),
      .csr_split_drop   (csr_split_drop),
      .csr_ext_r        (csr_ext_r),
      .csr_ext_az       (csr_ext_az),
      .csr_min_cells    (csr_min_cells),
      .csr_min_sweeps   (csr_min_sweeps),
      .in_valid         (in_valid),
      .run_in_ready     (run_in_ready),
      .in_kind          (in_kind),
      .in_range         (in_range),
      .in_level         (in_level),
      .in_weight        (in_weight),
      .in_incomplete    (in_incomplete),
      .in_sw_seq        (in_sw_seq),
      .in_sw_az         (in_sw_az),
      .in_sw_time       (in_sw_time),
      .in_sw_elapsed    (in_sw_elapsed),
      .in_cfg_gap_r     (in_cfg_gap_r),
      .in_cfg_gap_az    (in_cfg_gap_az),
      .in_cfg_split_drop(in_cfg_split_drop),
      .in_cfg_ext_r     (in_cfg_ext_r),
      .in_cfg_ext_az    (in_cfg_ext_az),
      .in_cfg_min_cells (in_cfg_min_cells),
      .in_cfg_min_sweeps(in_cfg_min_sweeps),
      .in_enabled       (in_enabled),
      .in_sweep         (seq_sweep),
      .in_flush         (in_flush),
      .asc_flush_done   (asc_flush_done),
      .asc_pass_done    (asc_pass_done),
      .seq_can_start    (seq_can_start)
  );


  // A sweep starts with its first record when no pass or flush holds it, so
  // SWEEP rises in the cycle after that record's last beat and does not wait
  // for the record to reach the sequencer through the FIFO.
  assign rec_waiting = prs_rec || prs_wr || fifo_has_data || fifo_rd_inflight || !pf_empty;
  assign in_sweep = seq_sweep || (seq_can_start && rec_waiting);

endmodule
