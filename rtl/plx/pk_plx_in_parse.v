// =============================================================================
// pk_plx_in_parse.v : input record parser, checks and sweep tracking
// =============================================================================

module pk_plx_in_parse #(
    parameter PLOT_MAX = 256
) (
    clk,
    rst_n,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tdata,
    s_axis_tlast,
    prs_inflight,
    prs_rec,
    prs_wr,
    prs_sum,
    prs_end_prev,
    prs_sum_bad,
    prs_seq,
    prs_az,
    prs_time,
    prs_range,
    prs_level,
    prs_weight,
    in_rec_ok,
    in_rec_err,
    in_sweep_end,
    in_discard,
    seq_stall_end
);

  `include "pk_plx_defs.vh"

  // ---------------------------------------------------------------------------
  // Beat positions
  // ---------------------------------------------------------------------------
  localparam BEAT_W = 2;
  localparam [BEAT_W-1:0] BEAT_HEAD = 2'd0;
  localparam [BEAT_W-1:0] BEAT_TIME = 2'd1;
  localparam [BEAT_W-1:0] BEAT_TAIL = 2'd2;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire s_axis_tvalid;
  input wire s_axis_tready;
  input wire [PLX_AXIS_W-1:0] s_axis_tdata;
  input wire s_axis_tlast;
  output wire [1:0] prs_inflight;
  output wire prs_rec;
  output reg prs_wr;
  output reg prs_sum;
  output reg prs_end_prev;
  output reg prs_sum_bad;
  output reg [PLX_SEQ_W-1:0] prs_seq;
  output reg [PLX_AZ_W-1:0] prs_az;
  output reg [PLX_TIME_W-1:0] prs_time;
  output reg [PLX_RNG_W-1:0] prs_range;
  output reg [PLX_LVL_W-1:0] prs_level;
  output reg [PLX_LVL_W-1:0] prs_weight;
  output reg in_rec_ok;
  output reg in_rec_err;
  output reg in_sweep_end;
  output reg in_discard;
  input wire seq_stall_end;

  // ---------------------------------------------------------------------------
  // Beat register
  // ---------------------------------------------------------------------------
  reg bt_valid_q;
  reg bt_last_q;
  reg [PLX_AXIS_W-1:0] bt_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bt_valid_q <= 1'b0;
      bt_last_q  <= 1'b0;
      bt_data_q  <= {PLX_AXIS_W{1'b0}};
    end else begin
      bt_valid_q <= s_axis_tvalid && s_axis_tready;
      if (s_axis_tvalid && s_axis_tready) begin
        bt_last_q <= s_axis_tlast;
        bt_data_q <= s_axis_tdata;
      end
    end
  end

  // A record's last beat is counted against the FIFO room until written
  assign prs_inflight = {1'b0, bt_valid_q && bt_last_q} + {1'b0, prs_wr};

  // ---------------------------------------------------------------------------
  // Beat fields
  // ---------------------------------------------------------------------------
  wire [PLX_TYPE_W-1:0] bt_type = bt_data_q[PLX_B0_TYPE_LSB+:PLX_TYPE_W];
  wire [PLX_RNG_W-1:0] bt_range = bt_data_q[PLX_B0_RANGE_LSB+:PLX_RNG_W];
  wire [PLX_LVL_W-1:0] bt_level = bt_data_q[PLX_B0_LEVEL_LSB+:PLX_LVL_W];
  wire [PLX_LVL_W-1:0] bt_thr = bt_data_q[PLX_B0_THR_LSB+:PLX_LVL_W];
  wire [PLX_SFLAGS_W-1:0] bt_sflags = bt_data_q[PLX_B0_SFLAGS_LSB+:PLX_SFLAGS_W];
  wire [PLX_SEQ_W-1:0] bt_seq = bt_data_q[PLX_B2_SEQ_LSB+:PLX_SEQ_W];
  wire [PLX_AZ_W-1:0] bt_az = bt_data_q[PLX_B2_AZ_LSB+:PLX_AZ_W];
  wire bt_type_ok = (bt_type == PLX_TYPE_DET) || (bt_type == PLX_TYPE_SUM);

  // w = X0 - T, with the borrow telling whether X0 is above T
  wire [PLX_LVL_W:0] bt_weight = {1'b0, bt_level} - {1'b0, bt_thr};
  wire bt_level_ok = !bt_weight[PLX_LVL_W] && (bt_weight[PLX_LVL_W-1:0] != {PLX_LVL_W{1'b0}});

  // ---------------------------------------------------------------------------
  // Record framing
  // ---------------------------------------------------------------------------
  reg [BEAT_W-1:0] prs_beat_q;
  reg hd_sum_q;
  reg hd_level_ok_q;
  reg hd_sum_bad_q;
  reg [PLX_RNG_W-1:0] hd_range_q;
  reg [PLX_LVL_W-1:0] hd_level_q;
  reg [PLX_LVL_W-1:0] hd_weight_q;
  reg [PLX_TIME_W-1:0] hd_time_q;

  wire bt_take = bt_valid_q && !in_discard;
  wire at_head = bt_take && (prs_beat_q == BEAT_HEAD);
  wire at_time = bt_take && (prs_beat_q == BEAT_TIME);
  wire at_tail = bt_take && (prs_beat_q == BEAT_TAIL);

  wire err_type = at_head && !bt_type_ok;
  wire err_short = (at_head && bt_type_ok && bt_last_q) || (at_time && bt_last_q);
  wire err_long = at_tail && !bt_last_q;
  wire rec_done = at_tail && bt_last_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prs_beat_q <= BEAT_HEAD;
      in_discard <= 1'b0;
    end else if (bt_valid_q) begin
      if (in_discard) begin
        in_discard <= !bt_last_q;
      end else if (err_type || err_long) begin
        prs_beat_q <= BEAT_HEAD;
        in_discard <= !bt_last_q;
      end else if (bt_last_q || at_tail) begin
        prs_beat_q <= BEAT_HEAD;
      end else begin
        prs_beat_q <= prs_beat_q + 1'b1;
      end
    end
  end

  // Beat 0 and beat 1 fields
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hd_sum_q      <= 1'b0;
      hd_level_ok_q <= 1'b0;
      hd_sum_bad_q  <= 1'b0;
      hd_range_q    <= {PLX_RNG_W{1'b0}};
      hd_level_q    <= {PLX_LVL_W{1'b0}};
      hd_weight_q   <= {PLX_LVL_W{1'b0}};
      hd_time_q     <= {PLX_TIME_W{1'b0}};
    end else begin
      if (at_head) begin
        hd_sum_q      <= (bt_type == PLX_TYPE_SUM);
        hd_level_ok_q <= bt_level_ok;
        hd_sum_bad_q  <= bt_sflags[PLX_SFLAG_OVERFLOW] || bt_sflags[PLX_SFLAG_MERGED];
        hd_range_q    <= bt_range;
        hd_level_q    <= bt_level;
        hd_weight_q   <= bt_weight[PLX_LVL_W-1:0];
      end
      if (at_time) begin
        hd_time_q <= bt_data_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sweep tracking in record order
  // ---------------------------------------------------------------------------
  // A sweep in progress here always holds a detection, because a summary
  // ends its sweep at once.
  reg sw_active_q;
  reg [PLX_SEQ_W-1:0] sw_seq_q;
  reg [PLX_RNG_W-1:0] sw_last_q;
  reg ended_valid_q;
  reg [PLX_SEQ_W-1:0] ended_seq_q;
  reg sweep_end_extra_q;

  wire same_sweep = sw_active_q && (bt_seq == sw_seq_q);
  wire err_order = !hd_sum_q && same_sweep && (hd_range_q <= sw_last_q);
  wire err_level = !hd_sum_q && !hd_level_ok_q;
  wire err_ended = ended_valid_q && (bt_seq == ended_seq_q);
  wire rec_ok = rec_done && !err_order && !err_level && !err_ended;
  wire rec_err = err_type || err_short || err_long || (rec_done && !rec_ok);
  wire end_prev = sw_active_q && !same_sweep;

  assign prs_rec = rec_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sw_active_q   <= 1'b0;
      sw_seq_q      <= {PLX_SEQ_W{1'b0}};
      sw_last_q     <= {PLX_RNG_W{1'b0}};
      ended_valid_q <= 1'b0;
      ended_seq_q   <= {PLX_SEQ_W{1'b0}};
    end else if (seq_stall_end) begin
      sw_active_q   <= 1'b0;
      ended_valid_q <= 1'b1;
      ended_seq_q   <= sw_seq_q;
    end else if (rec_ok) begin
      if (hd_sum_q) begin
        sw_active_q   <= 1'b0;
        ended_valid_q <= 1'b1;
        ended_seq_q   <= bt_seq;
      end else begin
        sw_active_q <= 1'b1;
        sw_seq_q    <= bt_seq;
        sw_last_q   <= hd_range_q;
        if (end_prev) begin
          ended_valid_q <= 1'b1;
          ended_seq_q   <= sw_seq_q;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Entry and event outputs
  // ---------------------------------------------------------------------------
  // A summary of another sequence ends two sweeps. The second end is
  // signalled one cycle later, well before the next record can finish.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prs_wr            <= 1'b0;
      in_rec_ok         <= 1'b0;
      in_rec_err        <= 1'b0;
      in_sweep_end      <= 1'b0;
      sweep_end_extra_q <= 1'b0;
    end else begin
      prs_wr            <= rec_ok;
      in_rec_ok         <= rec_ok;
      in_rec_err        <= rec_err;
      in_sweep_end      <= (rec_ok && (end_prev || hd_sum_q)) || sweep_end_extra_q || seq_stall_end;
      sweep_end_extra_q <= rec_ok && end_prev && hd_sum_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prs_sum      <= 1'b0;
      prs_end_prev <= 1'b0;
      prs_sum_bad  <= 1'b0;
      prs_seq      <= {PLX_SEQ_W{1'b0}};
      prs_az       <= {PLX_AZ_W{1'b0}};
      prs_time     <= {PLX_TIME_W{1'b0}};
      prs_range    <= {PLX_RNG_W{1'b0}};
      prs_level    <= {PLX_LVL_W{1'b0}};
      prs_weight   <= {PLX_LVL_W{1'b0}};
    end else if (rec_ok) begin
      prs_sum      <= hd_sum_q;
      prs_end_prev <= end_prev;
      prs_sum_bad  <= hd_sum_bad_q;
      prs_seq      <= bt_seq;
      prs_az       <= bt_az;
      prs_time     <= hd_time_q;
      prs_range    <= hd_range_q;
      prs_level    <= hd_level_q;
      prs_weight   <= hd_weight_q;
    end
  end

endmodule
