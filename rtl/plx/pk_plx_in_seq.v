// =============================================================================
// pk_plx_in_seq.v : sweep sequencer, flush and configuration sampling
// =============================================================================

module pk_plx_in_seq #(
    parameter PLOT_MAX = 256
) (
    clk,
    rst_n,
    hd_valid,
    hd_sum,
    hd_end_prev,
    hd_sum_bad,
    hd_seq,
    hd_az,
    hd_time,
    hd_range,
    hd_level,
    hd_weight,
    in_stalled,
    seq_pop,
    seq_stall_end,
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
    in_flush,
    asc_flush_done,
    asc_pass_done,
    seq_can_start
);

  `include "pk_plx_defs.vh"

  // ---------------------------------------------------------------------------
  // Item kinds and states
  // ---------------------------------------------------------------------------
  localparam KIND_W = 2;
  localparam [KIND_W-1:0] KIND_START = 2'd0;
  localparam [KIND_W-1:0] KIND_DET = 2'd1;
  localparam [KIND_W-1:0] KIND_END = 2'd2;

  localparam STATE_W = 2;
  localparam [STATE_W-1:0] SQ_IDLE = 2'd0;  // no sweep in progress
  localparam [STATE_W-1:0] SQ_SWEEP = 2'd1;  // records of a started sweep
  localparam [STATE_W-1:0] SQ_PASS = 2'd2;  // END sent, pass not yet done
  localparam [STATE_W-1:0] SQ_FLUSH = 2'd3;  // flush sent, not yet done

  localparam [PLX_SEQ_W-1:0] ONE_SWEEP = 16'd1;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire hd_valid;
  input wire hd_sum;
  input wire hd_end_prev;
  input wire hd_sum_bad;
  input wire [PLX_SEQ_W-1:0] hd_seq;
  input wire [PLX_AZ_W-1:0] hd_az;
  input wire [PLX_TIME_W-1:0] hd_time;
  input wire [PLX_RNG_W-1:0] hd_range;
  input wire [PLX_LVL_W-1:0] hd_level;
  input wire [PLX_LVL_W-1:0] hd_weight;
  input wire in_stalled;
  output wire seq_pop;
  output wire seq_stall_end;
  input wire csr_enable;
  input wire csr_flush_req;
  input wire [PLX_GAP_R_W-1:0] csr_gap_r;
  input wire [PLX_GAP_AZ_W-1:0] csr_gap_az;
  input wire [PLX_SPLIT_DROP_W-1:0] csr_split_drop;
  input wire [PLX_EXT_R_W-1:0] csr_ext_r;
  input wire [PLX_EXT_AZ_W-1:0] csr_ext_az;
  input wire [PLX_MIN_CELLS_W-1:0] csr_min_cells;
  input wire [PLX_MIN_SWEEPS_W-1:0] csr_min_sweeps;
  output reg in_valid;
  input wire run_in_ready;
  output reg [KIND_W-1:0] in_kind;
  output reg [PLX_RNG_W-1:0] in_range;
  output reg [PLX_LVL_W-1:0] in_level;
  output reg [PLX_LVL_W-1:0] in_weight;
  output reg in_incomplete;
  output reg [PLX_SEQ_W-1:0] in_sw_seq;
  output reg [PLX_AZ_W-1:0] in_sw_az;
  output reg [PLX_TIME_W-1:0] in_sw_time;
  output reg [PLX_SEQ_W-1:0] in_sw_elapsed;
  output reg [PLX_GAP_R_W-1:0] in_cfg_gap_r;
  output reg [PLX_GAP_AZ_W-1:0] in_cfg_gap_az;
  output reg [PLX_SPLIT_DROP_W-1:0] in_cfg_split_drop;
  output reg [PLX_EXT_R_W-1:0] in_cfg_ext_r;
  output reg [PLX_EXT_AZ_W-1:0] in_cfg_ext_az;
  output reg [PLX_MIN_CELLS_W-1:0] in_cfg_min_cells;
  output reg [PLX_MIN_SWEEPS_W-1:0] in_cfg_min_sweeps;
  output reg in_enabled;
  output wire in_sweep;
  output reg in_flush;
  input wire asc_flush_done;
  input wire asc_pass_done;
  output wire seq_can_start;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  reg [STATE_W-1:0] sq_state_q;
  reg sq_prev_done_q;  // the head's end of the previous sweep is handled
  reg sq_first_q;  // no sweep started since reset
  reg sq_sweep_bad_q;  // sweep in progress is incomplete from its start
  reg [PLX_SEQ_W-1:0] sq_prev_seq_q;

  wire out_free = !in_valid || run_in_ready;
  wire flush_due = csr_flush_req || (!csr_enable && in_enabled);
  wire enable_rise = csr_enable && !in_enabled;

  // ---------------------------------------------------------------------------
  // Decisions
  // ---------------------------------------------------------------------------
  wire idle = (sq_state_q == SQ_IDLE);
  wire in_progress = (sq_state_q == SQ_SWEEP);
  wire go_flush = idle && flush_due;

  // A waiting sweep starts in the cycle after the pass ends, so that a FLUSH
  // or ENABLE write in the last cycle of the pass is seen before it.
  wire go_start = idle && !flush_due && hd_valid && out_free;

  // The head ends the sweep in progress before its own part is taken
  wire head_ends_prev = hd_valid && hd_end_prev && !sq_prev_done_q;
  wire head_body = hd_valid && !head_ends_prev;
  wire end_prev_go = in_progress && head_ends_prev && (!in_enabled || out_free);
  wire sum_go = in_progress && head_body && hd_sum && (!in_enabled || out_free);
  wire det_go = in_progress && head_body && !hd_sum && (!in_enabled || out_free);
  wire stall_go = in_progress && !hd_valid && in_stalled && flush_due && (!in_enabled || out_free);
  wire sweep_done = end_prev_go || sum_go || stall_go;

  assign seq_pop = sum_go || det_go;
  assign seq_stall_end = stall_go;
  assign in_sweep = (sq_state_q == SQ_SWEEP) || (sq_state_q == SQ_PASS);
  assign seq_can_start = idle && !flush_due;

  // Registers with exclusive loads take an explicit next value with the hold
  // as its default, to keep an unknown default out of the reference of the
  // equivalence check.
  reg [STATE_W-1:0] sq_state_nx;
  reg sq_prev_done_nx;
  reg in_enabled_nx;
  reg [KIND_W-1:0] in_kind_nx;
  reg in_incomplete_nx;

  always @(*) begin
    sq_state_nx = sq_state_q;
    case (sq_state_q)
      SQ_IDLE: begin
        if (go_flush) begin
          sq_state_nx = SQ_FLUSH;
        end else if (go_start) begin
          sq_state_nx = SQ_SWEEP;
        end
      end
      SQ_SWEEP: begin
        if (sweep_done) begin
          sq_state_nx = in_enabled ? SQ_PASS : SQ_IDLE;
        end
      end
      SQ_PASS: begin
        if (asc_pass_done) begin
          sq_state_nx = SQ_IDLE;
        end
      end
      default: begin
        if (asc_flush_done) begin
          sq_state_nx = SQ_IDLE;
        end
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_state_q <= SQ_IDLE;
    end else begin
      sq_state_q <= sq_state_nx;
    end
  end

  always @(*) begin
    sq_prev_done_nx = sq_prev_done_q;
    if (seq_pop) begin
      sq_prev_done_nx = 1'b0;
    end else if (end_prev_go) begin
      sq_prev_done_nx = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_prev_done_q <= 1'b0;
    end else begin
      sq_prev_done_q <= sq_prev_done_nx;
    end
  end

  // ---------------------------------------------------------------------------
  // Enable and incomplete start
  // ---------------------------------------------------------------------------
  always @(*) begin
    in_enabled_nx = in_enabled;
    if (go_start) begin
      if (csr_enable) begin
        in_enabled_nx = 1'b1;
      end
    end else if ((sq_state_q == SQ_FLUSH) && asc_flush_done && !csr_enable) begin
      in_enabled_nx = 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_enabled     <= 1'b0;
      sq_first_q     <= 1'b1;
      sq_sweep_bad_q <= 1'b0;
      sq_prev_seq_q  <= {PLX_SEQ_W{1'b0}};
    end else begin
      in_enabled <= in_enabled_nx;
      if (go_start) begin
        sq_first_q     <= 1'b0;
        sq_sweep_bad_q <= sq_first_q || enable_rise;
        sq_prev_seq_q  <= hd_seq;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flush <= 1'b0;
    end else begin
      in_flush <= go_flush;
    end
  end

  // ---------------------------------------------------------------------------
  // Sweep fields and configuration, sampled at the start
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_sw_seq         <= {PLX_SEQ_W{1'b0}};
      in_sw_az          <= {PLX_AZ_W{1'b0}};
      in_sw_time        <= {PLX_TIME_W{1'b0}};
      in_sw_elapsed     <= ONE_SWEEP;
      in_cfg_gap_r      <= PLX_RST_GAP_R;
      in_cfg_gap_az     <= PLX_RST_GAP_AZ;
      in_cfg_split_drop <= PLX_RST_SPLIT_DROP;
      in_cfg_ext_r      <= PLX_RST_EXT_R;
      in_cfg_ext_az     <= PLX_RST_EXT_AZ;
      in_cfg_min_cells  <= PLX_RST_MIN_CELLS;
      in_cfg_min_sweeps <= PLX_RST_MIN_SWEEPS;
    end else if (go_start) begin
      in_sw_seq         <= hd_seq;
      in_sw_az          <= hd_az;
      in_sw_time        <= hd_time;
      in_sw_elapsed     <= sq_first_q ? ONE_SWEEP : hd_seq - sq_prev_seq_q;
      in_cfg_gap_r      <= csr_gap_r;
      in_cfg_gap_az     <= csr_gap_az;
      in_cfg_split_drop <= csr_split_drop;
      in_cfg_ext_r      <= csr_ext_r;
      in_cfg_ext_az     <= csr_ext_az;
      in_cfg_min_cells  <= csr_min_cells;
      in_cfg_min_sweeps <= csr_min_sweeps;
    end
  end

  // ---------------------------------------------------------------------------
  // Item output
  // ---------------------------------------------------------------------------
  // A sweep started with ENABLE clear is consumed here and sends no items.
  wire send_start = go_start && csr_enable;
  wire send_end = in_enabled && sweep_done;
  wire send_det = in_enabled && det_go;
  wire item_load = send_start || send_end || send_det;

  always @(*) begin
    in_kind_nx       = in_kind;
    in_incomplete_nx = in_incomplete;
    if (out_free) begin
      if (send_start) begin
        in_kind_nx       = KIND_START;
        in_incomplete_nx = 1'b0;
      end else if (send_end) begin
        in_kind_nx       = KIND_END;
        in_incomplete_nx = sq_sweep_bad_q || !sum_go || hd_sum_bad;
      end else if (send_det) begin
        in_kind_nx       = KIND_DET;
        in_incomplete_nx = 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid      <= 1'b0;
      in_kind       <= KIND_START;
      in_range      <= {PLX_RNG_W{1'b0}};
      in_level      <= {PLX_LVL_W{1'b0}};
      in_weight     <= {PLX_LVL_W{1'b0}};
      in_incomplete <= 1'b0;
    end else begin
      in_kind       <= in_kind_nx;
      in_incomplete <= in_incomplete_nx;
      if (out_free) begin
        in_valid <= item_load;
        if (send_det && !send_start && !send_end) begin
          in_range  <= hd_range;
          in_level  <= hd_level;
          in_weight <= hd_weight;
        end
      end
    end
  end

endmodule
