// =============================================================================
// pk_plx_fin.v : close queue, qualification and plot records
// =============================================================================

module pk_plx_fin #(
    parameter PLOT_MAX = 256
) (
    clk,
    rst_n,
    asc_cq_push,
    asc_cq_id,
    asc_cq_lost,
    asc_cq_min_cells,
    asc_cq_min_sweeps,
    asc_cq_flags,
    fin_cq_full,
    fin_st_rd,
    fin_st_id,
    asc_st_gnt,
    asc_st_rvalid,
    asc_st_rdata,
    fin_id_free,
    fin_id,
    asc_id_ready,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tlast,
    fin_reported,
    fin_rejected
);

  `include "pk_plx_defs.vh"

  // ---------------------------------------------------------------------------
  // Plot store entry
  // ---------------------------------------------------------------------------
  // Fields in the order of the store entry, lowest first
  localparam ST_N_LSB = 0;
  localparam ST_SW_LSB = ST_N_LSB + PLX_CNT_W;
  localparam ST_SWR_LSB = ST_SW_LSB + PLX_SW_W;
  localparam ST_SWA_LSB = ST_SWR_LSB + PLX_SWR_W;
  localparam ST_RMIN_LSB = ST_SWA_LSB + PLX_SWA_W;
  localparam ST_RMAX_LSB = ST_RMIN_LSB + PLX_RNG_W;
  localparam ST_FIRST_LSB = ST_RMAX_LSB + PLX_RNG_W;
  localparam ST_AZ_FIRST_LSB = ST_FIRST_LSB + PLX_SEQ_W;
  localparam ST_LAST_LSB = ST_AZ_FIRST_LSB + PLX_AZ_W;
  localparam ST_AZ_LAST_LSB = ST_LAST_LSB + PLX_SEQ_W;
  localparam ST_PEAK_LSB = ST_AZ_LAST_LSB + PLX_AZ_W;
  localparam ST_PEAK_R_LSB = ST_PEAK_LSB + PLX_LVL_W;
  localparam ST_PEAK_AZ_LSB = ST_PEAK_R_LSB + PLX_RNG_W;
  localparam ST_TIME_LSB = ST_PEAK_AZ_LSB + PLX_AZ_W;
  localparam ST_VALLEY = ST_TIME_LSB + PLX_TIME_W;
  localparam ST_VLEVEL_LSB = ST_VALLEY + 1;
  localparam ST_FLAGS_LSB = ST_VLEVEL_LSB + PLX_LVL_W;
  localparam ST_W = ST_FLAGS_LSB + PLX_PFLAGS_W;

  // ---------------------------------------------------------------------------
  // Close queue entry
  // ---------------------------------------------------------------------------
  localparam CQ_ID_LSB = 0;
  localparam CQ_LOST_LSB = CQ_ID_LSB + PLX_ID_W;
  localparam CQ_CELLS_LSB = CQ_LOST_LSB + PLX_LOST_W;
  localparam CQ_SWEEPS_LSB = CQ_CELLS_LSB + PLX_MIN_CELLS_W;
  localparam CQ_FLAGS_LSB = CQ_SWEEPS_LSB + PLX_MIN_SWEEPS_W;
  localparam CQ_W = CQ_FLAGS_LSB + PLX_PFLAGS_W;
  localparam CQ_PTR_W = $clog2(PLX_CLOSE_DEPTH);
  localparam [CQ_PTR_W:0] CQ_FULL = PLX_CLOSE_DEPTH[CQ_PTR_W:0];

  // ---------------------------------------------------------------------------
  // Sizes and states
  // ---------------------------------------------------------------------------
  localparam LANES = 2;
  localparam SLOT_W = $clog2(PLX_SLOT);
  localparam SLOT_LAST = PLX_SLOT - 1;
  localparam [SLOT_W-1:0] SLOT_RELOAD = SLOT_LAST[SLOT_W-1:0];
  localparam BEAT_W = 3;
  localparam BEAT_END = PLX_OUT_BEATS - 1;
  localparam [BEAT_W-1:0] BEAT_LAST = BEAT_END[BEAT_W-1:0];
  localparam [PLX_LOST_W-1:0] LOST_MAX = {PLX_LOST_W{1'b1}};

  // Head of the close queue
  localparam HEAD_W = 2;
  localparam [HEAD_W-1:0] HEAD_EMPTY = 2'd0;  // nothing fetched
  localparam [HEAD_W-1:0] HEAD_READ = 2'd1;  // queue RAM read in flight
  localparam [HEAD_W-1:0] HEAD_HELD = 2'd2;  // entry held, store read requested
  localparam [HEAD_W-1:0] HEAD_WAIT = 2'd3;  // store read granted

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire asc_cq_push;
  input wire [PLX_ID_W-1:0] asc_cq_id;
  input wire [PLX_LOST_W-1:0] asc_cq_lost;
  input wire [PLX_MIN_CELLS_W-1:0] asc_cq_min_cells;
  input wire [PLX_MIN_SWEEPS_W-1:0] asc_cq_min_sweeps;
  input wire [PLX_PFLAGS_W-1:0] asc_cq_flags;
  output wire fin_cq_full;
  output wire fin_st_rd;
  output wire [PLX_ID_W-1:0] fin_st_id;
  input wire asc_st_gnt;
  input wire asc_st_rvalid;
  // The valley state is the pass's own and is not reported.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [ST_W-1:0] asc_st_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg fin_id_free;
  output reg [PLX_ID_W-1:0] fin_id;
  input wire asc_id_ready;
  output reg m_axis_tvalid;
  input wire m_axis_tready;
  output reg [PLX_AXIS_W-1:0] m_axis_tdata;
  output reg m_axis_tlast;
  output wire fin_reported;
  output reg fin_rejected;

  // ---------------------------------------------------------------------------
  // Close queue
  // ---------------------------------------------------------------------------
  // A close is written first, and the head is read only in a cycle with no
  // close. A close that meets a full queue is a drop and is not written.
  reg [CQ_PTR_W:0] cq_wr_ptr;
  reg [CQ_PTR_W:0] cq_rd_ptr;
  reg [HEAD_W-1:0] head_state;
  wire cq_empty = (cq_wr_ptr == cq_rd_ptr);
  wire cq_write = asc_cq_push && !fin_cq_full;
  wire cq_read = (head_state == HEAD_EMPTY) && !cq_empty && !cq_write;
  wire head_take = (head_state == HEAD_WAIT) && asc_st_rvalid;
  wire [CQ_W-1:0] cq_wdata;
  wire [CQ_W-1:0] cq_rdata;

  // An entry stays counted until its id is accepted, so that a close can
  // never take the entry of an id that is not yet back in the pool.
  wire [CQ_PTR_W:0] cq_used = cq_wr_ptr - cq_rd_ptr;
  assign fin_cq_full = (cq_used == CQ_FULL) || ((cq_used == CQ_FULL - 1'b1) && fin_id_free);

  assign cq_wdata[CQ_ID_LSB+:PLX_ID_W] = asc_cq_id;
  assign cq_wdata[CQ_LOST_LSB+:PLX_LOST_W] = asc_cq_lost;
  assign cq_wdata[CQ_CELLS_LSB+:PLX_MIN_CELLS_W] = asc_cq_min_cells;
  assign cq_wdata[CQ_SWEEPS_LSB+:PLX_MIN_SWEEPS_W] = asc_cq_min_sweeps - 1'b1;
  assign cq_wdata[CQ_FLAGS_LSB+:PLX_PFLAGS_W] = asc_cq_flags;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_wr_ptr <= {(CQ_PTR_W + 1) {1'b0}};
      cq_rd_ptr <= {(CQ_PTR_W + 1) {1'b0}};
    end else begin
      if (cq_write) begin
        cq_wr_ptr <= cq_wr_ptr + 1'b1;
      end
      if (head_take) begin
        cq_rd_ptr <= cq_rd_ptr + 1'b1;
      end
    end
  end

  pk_ram_sp #(
      .DEPTH(PLX_CLOSE_DEPTH),
      .WIDTH(CQ_W)
  ) u_close_queue (
      .clk  (clk),
      .en   (cq_write || cq_read),
      .we   (cq_write),
      .addr (cq_write ? cq_wr_ptr[CQ_PTR_W-1:0] : cq_rd_ptr[CQ_PTR_W-1:0]),
      .wdata(cq_wdata),
      .rdata(cq_rdata)
  );

  // ---------------------------------------------------------------------------
  // Head entry and store read
  // ---------------------------------------------------------------------------
  reg [PLX_ID_W-1:0] head_id;
  reg [PLX_LOST_W-1:0] head_lost;
  reg [PLX_MIN_CELLS_W-1:0] head_min_cells;
  reg [PLX_MIN_SWEEPS_W-1:0] head_span_min;
  reg [PLX_PFLAGS_W-1:0] head_flags;
  reg [SLOT_W-1:0] slot_count;
  reg [LANES-1:0] lane_busy;
  reg lane_next;

  // A read waits for the slot timer, the lane it will fill and the return
  // of the previous id, and none of these can fall back once it is raised.
  assign fin_st_rd = (head_state == HEAD_HELD) && (slot_count == {SLOT_W{1'b0}}) &&
      !lane_busy[lane_next] && !fin_id_free;
  assign fin_st_id = head_id;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_state <= HEAD_EMPTY;
    end else begin
      case (head_state)
        HEAD_EMPTY: begin
          if (cq_read) begin
            head_state <= HEAD_READ;
          end
        end
        HEAD_READ: head_state <= HEAD_HELD;
        HEAD_HELD: begin
          if (fin_st_rd && asc_st_gnt) begin
            head_state <= HEAD_WAIT;
          end
        end
        HEAD_WAIT: begin
          if (asc_st_rvalid) begin
            head_state <= HEAD_EMPTY;
          end
        end
        default:   head_state <= HEAD_EMPTY;
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_id        <= {PLX_ID_W{1'b0}};
      head_lost      <= {PLX_LOST_W{1'b0}};
      head_min_cells <= {PLX_MIN_CELLS_W{1'b0}};
      head_span_min  <= {PLX_MIN_SWEEPS_W{1'b0}};
      head_flags     <= {PLX_PFLAGS_W{1'b0}};
    end else if (head_state == HEAD_READ) begin
      head_id        <= cq_rdata[CQ_ID_LSB+:PLX_ID_W];
      head_lost      <= cq_rdata[CQ_LOST_LSB+:PLX_LOST_W];
      head_min_cells <= cq_rdata[CQ_CELLS_LSB+:PLX_MIN_CELLS_W];
      head_span_min  <= cq_rdata[CQ_SWEEPS_LSB+:PLX_MIN_SWEEPS_W];
      head_flags     <= cq_rdata[CQ_FLAGS_LSB+:PLX_PFLAGS_W];
    end
  end

  // One store read per slot. The hold value is given explicitly to keep an
  // unknown default out of the reference of the equivalence check.
  reg [SLOT_W-1:0] slot_count_nx;

  always @(*) begin
    slot_count_nx = slot_count;
    if (fin_st_rd && asc_st_gnt) begin
      slot_count_nx = SLOT_RELOAD;
    end else if (slot_count != {SLOT_W{1'b0}}) begin
      slot_count_nx = slot_count - 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_count <= {SLOT_W{1'b0}};
    end else begin
      slot_count <= slot_count_nx;
    end
  end

  // ---------------------------------------------------------------------------
  // Id return
  // ---------------------------------------------------------------------------
  // The id goes back only after its store entry has been read.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fin_id_free <= 1'b0;
      fin_id      <= {PLX_ID_W{1'b0}};
    end else if (head_take) begin
      fin_id_free <= 1'b1;
      fin_id      <= head_id;
    end else if (asc_id_ready) begin
      fin_id_free <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Qualification
  // ---------------------------------------------------------------------------
  wire [PLX_CNT_W-1:0] st_cells = asc_st_rdata[ST_N_LSB+:PLX_CNT_W];
  wire [PLX_SEQ_W-1:0] st_first = asc_st_rdata[ST_FIRST_LSB+:PLX_SEQ_W];
  wire [PLX_SEQ_W-1:0] st_last = asc_st_rdata[ST_LAST_LSB+:PLX_SEQ_W];
  wire [PLX_SEQ_W-1:0] st_span = st_last - st_first;
  wire [PLX_SWEEPS_W-1:0] st_sweeps = st_span[PLX_SWEEPS_W-1:0] + 1'b1;

  // The store data arrives late in the cycle from the store macro, so the
  // queue holds MIN_SWEEPS - 1 and the sweep test needs no increment.
  wire take_qualified = (st_cells >= {{(PLX_CNT_W - PLX_MIN_CELLS_W) {1'b0}}, head_min_cells}) &&
      (st_span >= {{(PLX_SEQ_W - PLX_MIN_SWEEPS_W) {1'b0}}, head_span_min});
  wire lane_load = head_take && take_qualified;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fin_rejected <= 1'b0;
    end else begin
      fin_rejected <= head_take && !take_qualified;
    end
  end

  // Drops before a rejected plot go to the next reported one
  reg  [PLX_LOST_W-1:0] lost_carry;
  wire [  PLX_LOST_W:0] lost_sum = {1'b0, lost_carry} + {1'b0, head_lost};
  wire [PLX_LOST_W-1:0] lost_total = lost_sum[PLX_LOST_W] ? LOST_MAX : lost_sum[PLX_LOST_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_carry <= {PLX_LOST_W{1'b0}};
    end else if (head_take) begin
      lost_carry <= take_qualified ? {PLX_LOST_W{1'b0}} : lost_total;
    end
  end

  // ---------------------------------------------------------------------------
  // Record fields
  // ---------------------------------------------------------------------------
  // Beats 0 and 1 lack the sequence number and centroids, filled as sent
  wire [  PLX_AXIS_W-1:0] take_beat0;
  wire [  PLX_AXIS_W-1:0] take_beat1;
  wire [  PLX_AXIS_W-1:0] take_beat2;
  wire [  PLX_AXIS_W-1:0] take_beat3;
  wire [  PLX_AXIS_W-1:0] take_beat4;
  wire [PLX_PFLAGS_W-1:0] take_flags = asc_st_rdata[ST_FLAGS_LSB+:PLX_PFLAGS_W] | head_flags;

  assign take_beat0 = {
    PLX_TYPE_PLOT,
    take_flags,
    {(PLX_P0_FLAGS_LSB - PLX_P0_LOST_LSB - PLX_LOST_W) {1'b0}},
    lost_total,
    st_cells
  };
  assign take_beat1 = {
    {(PLX_AXIS_W - PLX_P1_RMIN_LSB - PLX_RNG_W) {1'b0}},
    asc_st_rdata[ST_RMIN_LSB+:PLX_RNG_W],
    {(PLX_P1_RMIN_LSB - PLX_RNG_W) {1'b0}},
    asc_st_rdata[ST_RMAX_LSB+:PLX_RNG_W]
  };
  assign take_beat2 = {
    asc_st_rdata[ST_AZ_FIRST_LSB+:PLX_AZ_W],
    asc_st_rdata[ST_AZ_LAST_LSB+:PLX_AZ_W],
    asc_st_rdata[ST_PEAK_LSB+:PLX_LVL_W],
    {(PLX_P2_PEAK_LSB - PLX_RNG_W) {1'b0}},
    asc_st_rdata[ST_PEAK_R_LSB+:PLX_RNG_W]
  };
  assign take_beat3 = {
    asc_st_rdata[ST_PEAK_AZ_LSB+:PLX_AZ_W],
    st_sweeps,
    {(PLX_P3_SWEEPS_LSB - PLX_SW_W) {1'b0}},
    asc_st_rdata[ST_SW_LSB+:PLX_SW_W]
  };
  assign take_beat4 = asc_st_rdata[ST_TIME_LSB+:PLX_TIME_W];

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  // Qualified plots alternate between the lanes, and a lane stays busy until
  // the last beat of its record is accepted, so records leave in close order.
  // Every taken plot is loaded into the next lane, and only the verdict
  // decides whether the lane becomes busy, which keeps the qualification
  // compare off the load enables.
  reg lane_out;
  reg [BEAT_W-1:0] out_beat;
  wire out_fire = m_axis_tvalid && m_axis_tready;
  wire out_end = out_fire && (out_beat == BEAT_LAST);

  reg [PLX_AXIS_W-1:0] lane_beat0[0:LANES-1];
  reg [PLX_AXIS_W-1:0] lane_beat1[0:LANES-1];
  reg [PLX_AXIS_W-1:0] lane_beat2[0:LANES-1];
  reg [PLX_AXIS_W-1:0] lane_beat3[0:LANES-1];
  reg [PLX_AXIS_W-1:0] lane_beat4[0:LANES-1];
  wire [LANES-1:0] lane_near;
  wire [PLX_RC_W-1:0] lane_rc[0:LANES-1];
  wire [PLX_AC_W-1:0] lane_ac[0:LANES-1];

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire lane_fill = head_take && (lane_next == lane);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          lane_busy[lane] <= 1'b0;
        end else if (lane_fill && take_qualified) begin
          lane_busy[lane] <= 1'b1;
        end else if (out_end && (lane_out == lane)) begin
          lane_busy[lane] <= 1'b0;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          lane_beat0[lane] <= {PLX_AXIS_W{1'b0}};
          lane_beat1[lane] <= {PLX_AXIS_W{1'b0}};
          lane_beat2[lane] <= {PLX_AXIS_W{1'b0}};
          lane_beat3[lane] <= {PLX_AXIS_W{1'b0}};
          lane_beat4[lane] <= {PLX_AXIS_W{1'b0}};
        end else if (lane_fill) begin
          lane_beat0[lane] <= take_beat0;
          lane_beat1[lane] <= take_beat1;
          lane_beat2[lane] <= take_beat2;
          lane_beat3[lane] <= take_beat3;
          lane_beat4[lane] <= take_beat4;
        end
      end

      pk_plx_div #(
          .PLOT_MAX(PLOT_MAX)
      ) u_div (
          .clk         (clk),
          .rst_n       (rst_n),
          .div_load    (lane_fill),
          .div_sw      (asc_st_rdata[ST_SW_LSB+:PLX_SW_W]),
          .div_swr     (asc_st_rdata[ST_SWR_LSB+:PLX_SWR_W]),
          .div_swa     (asc_st_rdata[ST_SWA_LSB+:PLX_SWA_W]),
          .div_az_first(asc_st_rdata[ST_AZ_FIRST_LSB+:PLX_AZ_W]),
          .div_near    (lane_near[lane]),
          .div_rc      (lane_rc[lane]),
          .div_ac      (lane_ac[lane])
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_next <= 1'b0;
    end else if (lane_load) begin
      lane_next <= !lane_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------
  // Beat 0 is loaded once the lane is a step from its result, so beat 1
  // finds the centroids however soon beat 0 is accepted.
  reg [PLX_PSEQ_W-1:0] out_pseq;
  wire out_free = !m_axis_tvalid || out_end;
  wire out_lane_nx = out_end ? !lane_out : lane_out;
  wire out_start = out_free && lane_busy[out_lane_nx] && lane_near[out_lane_nx];
  reg [PLX_AXIS_W-1:0] out_next;

  always @(*) begin
    case (out_beat)
      3'd0: begin
        out_next = lane_beat1[lane_out];
        out_next[PLX_P1_RC_LSB+:PLX_RC_W] = lane_rc[lane_out];
        out_next[PLX_P1_AC_LSB+:PLX_AC_W] = lane_ac[lane_out];
      end
      3'd1: out_next = lane_beat2[lane_out];
      3'd2: out_next = lane_beat3[lane_out];
      default: out_next = lane_beat4[lane_out];
    endcase
  end

  wire [PLX_AXIS_W-1:0] out_first = lane_beat0[out_lane_nx] |
      {{(PLX_AXIS_W - PLX_P0_PSEQ_LSB - PLX_PSEQ_W) {1'b0}}, out_pseq, {PLX_P0_PSEQ_LSB{1'b0}}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axis_tvalid <= 1'b0;
      m_axis_tdata  <= {PLX_AXIS_W{1'b0}};
      m_axis_tlast  <= 1'b0;
      out_beat      <= {BEAT_W{1'b0}};
      lane_out      <= 1'b0;
      out_pseq      <= {PLX_PSEQ_W{1'b0}};
    end else begin
      lane_out <= out_lane_nx;
      if (out_start) begin
        m_axis_tvalid <= 1'b1;
        m_axis_tdata  <= out_first;
        m_axis_tlast  <= 1'b0;
        out_beat      <= {BEAT_W{1'b0}};
        out_pseq      <= out_pseq + 1'b1;
      end else if (out_end) begin
        m_axis_tvalid <= 1'b0;
        m_axis_tlast  <= 1'b0;
      end else if (out_fire) begin
        m_axis_tdata <= out_next;
        m_axis_tlast <= (out_beat == BEAT_LAST - 1'b1);
        out_beat     <= out_beat + 1'b1;
      end
    end
  end

  assign fin_reported = out_end;

endmodule
