// =============================================================================
// pk_plx_run_chk.sv : run builder handshake and run invariants
// =============================================================================

module pk_plx_run_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        in_valid,
    input logic        run_in_ready,
    input logic [ 1:0] in_kind,
    input logic [ 7:0] in_cfg_ext_r,
    input logic        asc_bq_loaded,
    input logic        asc_bq_valid,
    input logic [11:0] asc_bq_pos,
    input logic        run_bq_pop,
    input logic        run_valid,
    input logic        asc_run_ready,
    input logic [ 1:0] run_kind,
    input logic [11:0] run_lo,
    input logic [11:0] run_hi,
    input logic [ 7:0] run_cells,
    input logic [23:0] run_sw,
    input logic [35:0] run_swr,
    input logic [15:0] run_peak,
    input logic [11:0] run_peak_range,
    input logic [ 1:0] run_cut_lo,
    input logic [ 1:0] run_cut_hi,
    input logic        run_new_cut,
    input logic        run_incomplete,
    input logic        det_take,
    input logic        c_valley,
    input logic        stale_pop,
    input logic        cur_active_q,
    input logic [ 7:0] cur_cells_q
);

  default clocking run_cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam logic [1:0] KIND_START = 2'd0;
  localparam logic [1:0] KIND_BODY = 2'd1;
  localparam logic [1:0] KIND_END = 2'd2;

  wire out_take = run_valid && asc_run_ready;
  wire take_start = out_take && (run_kind == KIND_START);
  wire take_run = out_take && (run_kind == KIND_BODY);
  wire take_end = out_take && (run_kind == KIND_END);

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------
  a_run_hold :
  assert property (run_valid && !asc_run_ready |=> run_valid && $stable(
      {
        run_kind,
        run_lo,
        run_hi,
        run_cells,
        run_sw,
        run_swr,
        run_peak,
        run_peak_range,
        run_cut_lo,
        run_cut_hi,
        run_new_cut,
        run_incomplete
      }
  ))
  else $error("run item changed or dropped while stalled");

  a_run_kind :
  assert property (run_valid |-> run_kind != 2'd3)
  else $error("run item of unknown kind");

  a_pop_valid :
  assert property (run_bq_pop |-> asc_bq_valid)
  else $error("boundary popped from an empty queue");

  // ---------------------------------------------------------------------------
  // Item order and run shape
  // ---------------------------------------------------------------------------
  logic        chk_in_sweep;
  logic        chk_have_run;
  logic [11:0] chk_prev_hi;
  logic [ 1:0] chk_prev_cut;
  logic [19:0] chk_dets;
  logic [19:0] chk_cells;
  logic        chk_have_pop;
  logic [11:0] chk_prev_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_in_sweep <= 1'b0;
      chk_have_run <= 1'b0;
      chk_prev_hi  <= '0;
      chk_prev_cut <= '0;
      chk_cells    <= '0;
      chk_have_pop <= 1'b0;
      chk_prev_pop <= '0;
    end else begin
      if (take_start) begin
        chk_in_sweep <= 1'b1;
        chk_have_run <= 1'b0;
        chk_cells    <= '0;
        chk_have_pop <= 1'b0;
      end else if (take_end) begin
        chk_in_sweep <= 1'b0;
      end else if (take_run) begin
        chk_have_run <= 1'b1;
        chk_prev_hi  <= run_hi;
        chk_prev_cut <= run_cut_hi;
        chk_cells    <= chk_cells + 20'(run_cells);
      end
      if (run_bq_pop) begin
        chk_have_pop <= 1'b1;
        chk_prev_pop <= asc_bq_pos;
      end
    end
  end

  // Detections taken since the START left, valleys emitting the snapshot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_dets <= '0;
    end else if (take_start) begin
      chk_dets <= 20'(det_take);
    end else if (det_take) begin
      chk_dets <= chk_dets + 20'd1;
    end
  end

  a_start_outside :
  assert property (take_start |-> !chk_in_sweep)
  else $error("START inside a sweep");

  a_body_inside :
  assert property (take_run || take_end |-> chk_in_sweep)
  else $error("run or END outside a sweep");

  a_run_shape :
  assert property (take_run |-> (run_lo <= run_hi) && (run_peak_range >= run_lo) &&
                   (run_peak_range <= run_hi) && (run_cells != 8'd0) &&
                   (run_cells <= in_cfg_ext_r) && (13'(run_cells) <= 13'(run_hi - run_lo) + 13'd1))
  else $error("run %0d..%0d with %0d cells is malformed", run_lo, run_hi, run_cells);

  a_run_weight :
  assert property (take_run |-> (run_sw >= 24'(run_cells)) && (run_swr >= 36'(run_sw) * run_lo) &&
                   (run_swr <= 36'(run_sw) * run_hi))
  else $error("run sums outside the bounds of its cells");

  a_run_rising :
  assert property (take_run && chk_have_run |-> run_lo > chk_prev_hi)
  else $error("run at %0d not above the previous run ending at %0d", run_lo, chk_prev_hi);

  a_cut_facing :
  assert property (take_run |-> run_cut_lo == (chk_have_run ? chk_prev_cut : 2'b00))
  else $error("low cut %b does not face the previous high cut %b", run_cut_lo, chk_prev_cut);

  a_new_cut_kind :
  assert property (take_run && run_new_cut |-> run_cut_hi[0])
  else $error("new cut without a cut");

  a_end_no_cut :
  assert property (take_end |-> !chk_have_run || chk_prev_cut == 2'b00)
  else $error("last run of a sweep carries a high cut");

  a_cells_conserved :
  assert property (take_end |-> chk_cells == chk_dets)
  else $error("%0d detections taken but %0d cells in runs", chk_dets, chk_cells);

  // Cells held in the unit: detections not yet taken from the item buffer,
  // the current run and a run in the output register
  logic [15:0] chk_cells_in;
  logic [15:0] chk_cells_out;
  logic [15:0] chk_dets_taken;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_cells_in   <= '0;
      chk_cells_out  <= '0;
      chk_dets_taken <= '0;
    end else begin
      if (in_valid && run_in_ready && in_kind == KIND_BODY) chk_cells_in <= chk_cells_in + 16'd1;
      if (take_run) chk_cells_out <= chk_cells_out + 16'(run_cells);
      if (det_take) chk_dets_taken <= chk_dets_taken + 16'd1;
    end
  end

  wire [15:0] chk_cells_held = (chk_cells_in - chk_dets_taken) +
      (cur_active_q ? 16'(cur_cells_q) : 16'd0) +
      ((run_valid && run_kind == KIND_BODY) ? 16'(run_cells) : 16'd0);

  a_run_cells :
  assert property (chk_cells_in - chk_cells_out == chk_cells_held)
  else $error("%0d cells in, %0d out, %0d held", chk_cells_in, chk_cells_out, chk_cells_held);

  // No detection between a taken START and the new bank's head
  logic chk_bq_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_bq_wait <= 1'b0;
    end else if (take_start) begin
      chk_bq_wait <= 1'b1;
    end else if (asc_bq_loaded) begin
      chk_bq_wait <= 1'b0;
    end
  end

  a_det_after_head :
  assert property (chk_bq_wait |-> !det_take)
  else $error("detection taken before the boundary head of the sweep was loaded");

  a_bq_rising :
  assert property (run_bq_pop && chk_have_pop |-> asc_bq_pos > chk_prev_pop)
  else $error("boundary %0d popped after %0d", asc_bq_pos, chk_prev_pop);

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_valley_split :
  cover property (det_take && c_valley);
  c_stale_boundary :
  cover property (stale_pop);
  c_run_stall :
  cover property (run_valid && !asc_run_ready && run_kind == KIND_BODY);
  c_input_full :
  cover property (in_valid && !run_in_ready && in_kind == KIND_BODY);

endmodule

bind pk_plx_run pk_plx_run_chk u_pk_plx_run_chk (.*);
