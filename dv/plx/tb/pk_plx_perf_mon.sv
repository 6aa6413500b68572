// =============================================================================
// pk_plx_perf_mon.sv : pass, flush and input FIFO figures
// =============================================================================

module pk_plx_perf_mon #(
    parameter int DEPTH      = 128,
    parameter int PTR_W      = 7,
    parameter int HOLD_LIMIT = 544
) (
    input logic           clk,
    input logic           rst_n,
    input logic           s_axis_tvalid,
    input logic           s_axis_tready,
    input logic           in_valid,
    input logic           run_in_ready,
    input logic [    1:0] in_kind,
    input logic           in_flush,
    input logic           asc_pass_done,
    input logic           asc_flush_done,
    input logic [PTR_W:0] fifo_count,
    input logic [    1:0] prs_inflight
);

  localparam logic [1:0] KIND_START = 2'd0;
  localparam logic [1:0] KIND_END = 2'd2;
  localparam int FLUSH_GAP = 4;

  longint cycle;
  longint pass_start;
  longint pass_end_item;
  longint pass_done_at;
  longint flush_start;
  bit     in_pass;
  bit     in_flush_run;
  bit     after_pass;
  bit     drained;
  int     pass_cycles;
  int     passes;
  int     flushes;
  int     fifo_peak;
  int     tready_low;
  int     fifo_over;

  // ===========================================================================
  // Events
  // ===========================================================================
  // The hold runs from the last item of a sweep to the end of its pass, and
  // on to the end of a flush that starts within FLUSH_GAP cycles of it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle        <= 0;
      passes       <= 0;
      flushes      <= 0;
      in_pass      <= 0;
      in_flush_run <= 0;
      after_pass   <= 0;
      drained      <= 0;
    end else begin
      cycle <= cycle + 1;

      if (in_valid && run_in_ready && in_kind == KIND_START) begin
        if (in_pass) $error("perf: sweep start inside a pass");
        in_pass    <= 1;
        after_pass <= 0;
        drained    <= 0;
        pass_start <= cycle;
      end
      if (in_valid && run_in_ready && in_kind == KIND_END) pass_end_item <= cycle;
      if (in_pass && fifo_count == 0) drained <= 1;

      if (asc_pass_done) begin
        if (!in_pass) $error("perf: pass done without a start");
        in_pass      <= 0;
        after_pass   <= 1;
        pass_done_at <= cycle;
        pass_cycles  <= int'(cycle - pass_start);
        passes       <= passes + 1;
        $display("PERF pass start=%0d cycles=%0d tail=%0d drained=%0d", pass_start, cycle - pass_start,
                 cycle - pass_end_item, drained);
      end

      if (in_flush) begin
        if (in_flush_run) $error("perf: flush start inside a flush");
        in_flush_run <= 1;
        flush_start  <= cycle;
      end
      if (asc_flush_done) begin
        if (!in_flush_run) $error("perf: flush done without a start");
        in_flush_run <= 0;
        flushes      <= flushes + 1;
        if (after_pass && flush_start - pass_done_at <= FLUSH_GAP)
          $display(
              "PERF flush start=%0d cycles=%0d pass=%0d hold=%0d",
              flush_start,
              cycle - flush_start,
              pass_cycles,
              cycle - pass_end_item
          );
        else
          $display(
              "PERF flush start=%0d cycles=%0d pass=0 hold=%0d",
              flush_start,
              cycle - flush_start,
              cycle - flush_start
          );
      end
    end
  end

  // ===========================================================================
  // Input FIFO and ready
  // ===========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_peak  <= 0;
      tready_low <= 0;
      fifo_over  <= 0;
    end else begin
      if (int'(fifo_count) + int'(prs_inflight) > fifo_peak)
        fifo_peak <= int'(fifo_count) + int'(prs_inflight);
      if (int'(fifo_count) > DEPTH) fifo_over <= fifo_over + 1;
      if (s_axis_tvalid && !s_axis_tready) tready_low <= tready_low + 1;
    end
  end

  final begin
    $display(
        "PERF end passes=%0d flushes=%0d fifo_peak=%0d fifo_depth=%0d fifo_over=%0d tready_low=%0d open=%0d hold_limit=%0d",
        passes, flushes, fifo_peak, DEPTH, fifo_over, tready_low, int'(in_pass) + int'(in_flush_run),
        HOLD_LIMIT);
  end

endmodule

bind pk_plx_in pk_plx_perf_mon #(
    .DEPTH     (PLX_IN_DEPTH),
    .PTR_W     (IN_PTR_W),
    .HOLD_LIMIT(PLX_IN_HOLD)
) u_pk_plx_perf_mon (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axis_tvalid (s_axis_tvalid),
    .s_axis_tready (s_axis_tready),
    .in_valid      (in_valid),
    .run_in_ready  (run_in_ready),
    .in_kind       (in_kind),
    .in_flush      (in_flush),
    .asc_pass_done (asc_pass_done),
    .asc_flush_done(asc_flush_done),
    .fifo_count    (fifo_count),
    .prs_inflight  (prs_inflight)
);
