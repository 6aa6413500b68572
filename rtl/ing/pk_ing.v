// =============================================================================
// pk_ing.v : sample input, integration and bank hand-over
// =============================================================================

module pk_ing #(
    parameter BUF_DEPTH = 4096,
    // The length range is checked by the registers, so L_MIN is not used here.
    /* verilator lint_off UNUSEDPARAM */
    parameter L_MIN     = 64
    /* verilator lint_on UNUSEDPARAM */
) (
    clk,
    rst_n,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tdata,
    s_axis_tuser,
    s_axis_tlast,
    trig,
    timebase,
    csr_enable,
    csr_ing_m,
    csr_ing_tag,
    csr_len,
    win_take,
    win_release,
    win_rd_en,
    win_rd_addr,
    ing_desc_valid,
    ing_desc_bank,
    ing_desc_len,
    ing_desc_m,
    ing_desc_time,
    ing_desc_azim,
    ing_desc_seq,
    ing_desc_flags,
    ing_desc_tag,
    ing_rd_data,
    ing_group_start,
    ing_tag_drop,
    ing_banks_free,
    ing_bank_state,
    ing_evt_group,
    ing_evt_overrun,
    ing_evt_proto,
    ing_evt_length
);

  // The shared definitions cover every unit, so most are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // -------------------------------------------------------------------------
  // Sizes and states
  // -------------------------------------------------------------------------
  localparam ADDR_W = (BUF_DEPTH > 1) ? $clog2(BUF_DEPTH) : 1;
  localparam BANKS = 2;
  localparam STATE_W = 2;
  localparam Q_LSB = PK_LANE_W;

  // input sweep state
  localparam [1:0] IN_IDLE = 2'd0;  // no open sweep
  localparam [1:0] IN_OPEN = 2'd1;  // sweep open, samples integrated
  localparam [1:0] IN_LONG = 2'd2;  // ended at its L-th sample, up to tlast
  localparam [1:0] IN_DROP = 2'd3;  // dropped sweep, up to L, tlast or header

  // where the LONG flag of the sweep in IN_LONG goes
  localparam [1:0] LONG_GROUP = 2'd0;  // its group is still open
  localparam [1:0] LONG_NEXT = 2'd1;  // its group completed, next group
  localparam [1:0] LONG_NONE = 2'd2;  // its group was discarded

  // -------------------------------------------------------------------------
  // Ports
  // -------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;

  input wire s_axis_tvalid;
  output wire s_axis_tready;
  // The lane bits above each 18-bit component are ignored by definition.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PK_AXIS_IN_W-1:0] s_axis_tdata;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire s_axis_tuser;
  input wire s_axis_tlast;

  input wire trig;
  input wire [PK_TIME_W-1:0] timebase;

  input wire csr_enable;
  input wire [PK_M_W-1:0] csr_ing_m;
  input wire csr_ing_tag;
  input wire [PK_LEN_W-1:0] csr_len;

  input wire win_take;
  input wire win_release;
  input wire win_rd_en;
  input wire [ADDR_W-1:0] win_rd_addr;

  output wire ing_desc_valid;
  output wire ing_desc_bank;
  output wire [PK_LEN_W-1:0] ing_desc_len;
  output wire [PK_M_W-1:0] ing_desc_m;
  output wire [PK_TIME_W-1:0] ing_desc_time;
  output wire [PK_AZ_W-1:0] ing_desc_azim;
  output wire [PK_SEQ_W-1:0] ing_desc_seq;
  output wire [PK_FLAGS_W-1:0] ing_desc_flags;
  output wire ing_desc_tag;
  output wire [PK_POW_W-1:0] ing_rd_data;

  output wire ing_group_start;
  output wire ing_tag_drop;
  output wire ing_banks_free;
  output wire [BANKS*STATE_W-1:0] ing_bank_state;
  output reg ing_evt_group;
  output reg ing_evt_overrun;
  output reg ing_evt_proto;
  output reg ing_evt_length;

  // -------------------------------------------------------------------------
  // Input phase
  // -------------------------------------------------------------------------
  reg ing_phase_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_phase_q <= 1'b0;
    end else begin
      ing_phase_q <= !ing_phase_q;
    end
  end

  assign s_axis_tready = ing_phase_q;

  wire ing_hdr_s0;
  wire ing_smp_s0;

  assign ing_hdr_s0 = s_axis_tvalid && ing_phase_q && s_axis_tuser;
  assign ing_smp_s0 = s_axis_tvalid && ing_phase_q && !s_axis_tuser;

  // -------------------------------------------------------------------------
  // Trigger latch
  // -------------------------------------------------------------------------
  reg ing_trig_seen_q;
  reg [PK_TIME_W-1:0] ing_trig_time_q;
  wire [PK_TIME_W-1:0] ing_hdr_time_s0;
  wire ing_no_trig_s0;

  // A trigger in the header's own cycle belongs to that header.
  assign ing_hdr_time_s0 = trig ? timebase : ing_trig_time_q;
  assign ing_no_trig_s0  = !(ing_trig_seen_q || trig);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_trig_seen_q <= 1'b0;
      ing_trig_time_q <= {PK_TIME_W{1'b0}};
    end else begin
      ing_trig_seen_q <= !ing_hdr_s0 && (ing_trig_seen_q || trig);
      if (trig) begin
        ing_trig_time_q <= timebase;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Sweep and group state
  // -------------------------------------------------------------------------
  reg [1:0] ing_in_state_q;
  reg [PK_LEN_W-1:0] ing_cell_q;
  reg [PK_LEN_W-1:0] ing_cell_last_q;
  reg ing_grp_open_q;
  reg ing_grp_bank_q;
  reg ing_grp_tag_q;
  reg [PK_M_W-1:0] ing_grp_m_q;
  reg [PK_M_W-1:0] ing_sweep_cnt_q;
  reg ing_long_seen_q;
  reg [1:0] ing_long_dest_q;
  reg ing_pend_overrun_q;
  reg ing_pend_long_q;

  wire ing_in_idle;
  wire ing_in_open;
  wire ing_in_long;
  wire ing_in_drop;
  wire ing_at_last;
  wire [PK_M_W:0] ing_sweep_next;
  wire ing_sweep_final;

  assign ing_in_idle     = (ing_in_state_q == IN_IDLE);
  assign ing_in_open     = (ing_in_state_q == IN_OPEN);
  assign ing_in_long     = (ing_in_state_q == IN_LONG);
  assign ing_in_drop     = (ing_in_state_q == IN_DROP);
  assign ing_at_last     = (ing_cell_q == ing_cell_last_q);
  assign ing_sweep_next  = {1'b0, ing_sweep_cnt_q} + 1'b1;
  assign ing_sweep_final = (ing_sweep_next >= {1'b0, ing_grp_m_q});

  // -------------------------------------------------------------------------
  // Bank availability
  // -------------------------------------------------------------------------
  // A claim changes the bank state only when its token leaves the pipeline,
  // so a claim still in flight also marks its bank as taken.
  reg ing_tok_claim_s1;
  reg ing_tok_claim_s2;
  reg ing_tok_claim_s3;
  reg ing_tok_claim_s4;
  reg ing_claim_bank_s1;
  reg ing_claim_bank_s2;
  reg ing_claim_bank_s3;
  reg ing_claim_bank_s4;

  wire [BANKS-1:0] ing_claim_fly;
  wire [BANKS-1:0] ing_busy;
  wire ing_free_any;
  wire ing_claim_bank_s0;

  genvar b;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_busy
      localparam [0:0] ID = b;
      assign ing_claim_fly[b] = (ing_tok_claim_s1 && (ing_claim_bank_s1 == ID)) ||
                                      (ing_tok_claim_s2 && (ing_claim_bank_s2 == ID)) ||
                                      (ing_tok_claim_s3 && (ing_claim_bank_s3 == ID)) ||
                                      (ing_tok_claim_s4 && (ing_claim_bank_s4 == ID));
      assign ing_busy[b] = (ing_bank_state[b*STATE_W+:STATE_W] != PK_BANK_FREE) || ing_claim_fly[b];
    end
  endgenerate

  assign ing_free_any      = !(&ing_busy);
  assign ing_claim_bank_s0 = ing_busy[0];
  assign ing_banks_free    = !(|ing_busy);

  // -------------------------------------------------------------------------
  // Beat decode
  // -------------------------------------------------------------------------
  wire ing_wr_s0;
  wire ing_short_s0;
  wire ing_sweep_end_s0;
  wire ing_done_s0;
  wire ing_next_sweep_s0;
  wire ing_first_hdr_s0;
  wire ing_start_s0;
  wire ing_overrun_s0;
  wire ing_long_end_s0;
  wire ing_long_cnt_s0;
  wire ing_orphan_s0;
  wire ing_discard;

  // samples of the open sweep
  assign ing_wr_s0 = csr_enable && ing_smp_s0 && ing_in_open;

  // end of the open sweep
  assign ing_short_s0 = csr_enable && ing_in_open &&
                          (ing_hdr_s0 || (ing_smp_s0 && s_axis_tlast && !ing_at_last));
  assign ing_sweep_end_s0 = csr_enable && ing_in_open &&
                              (ing_hdr_s0 || (ing_smp_s0 && (s_axis_tlast || ing_at_last)));
  assign ing_done_s0 = ing_sweep_end_s0 && ing_sweep_final;

  // headers
  assign ing_next_sweep_s0 = csr_enable && ing_hdr_s0 && ing_grp_open_q && !ing_done_s0;
  assign ing_first_hdr_s0 = csr_enable && ing_hdr_s0 && !(ing_grp_open_q && !ing_done_s0);
  assign ing_start_s0 = ing_first_hdr_s0 && ing_free_any;
  assign ing_overrun_s0 = ing_first_hdr_s0 && !ing_free_any;

  // Samples past L are counted once, when tlast or the next header ends them.
  assign ing_long_end_s0 = ing_in_long && (ing_hdr_s0 || (ing_smp_s0 && s_axis_tlast));
  assign ing_long_cnt_s0 = csr_enable && ing_long_end_s0 && (ing_long_seen_q || ing_smp_s0);

  assign ing_orphan_s0 = csr_enable && ing_smp_s0 && ing_in_idle;

  // clearing ENABLE discards the open group
  assign ing_discard = ing_grp_open_q && !csr_enable;

  assign ing_group_start = ing_start_s0;
  assign ing_tag_drop = ing_discard && ing_grp_tag_q;

  // -------------------------------------------------------------------------
  // Flags
  // -------------------------------------------------------------------------
  reg [PK_FLAGS_W-1:0] ing_init_flags_s0;
  reg [PK_FLAGS_W-1:0] ing_flag_set_s0;

  always @(*) begin
    ing_init_flags_s0 = {PK_FLAGS_W{1'b0}};
    ing_init_flags_s0[PK_FLAG_COMMIT] = csr_ing_tag;
    ing_init_flags_s0[PK_FLAG_OVERRUN] = ing_pend_overrun_q;
    ing_init_flags_s0[PK_FLAG_LONG] = ing_pend_long_q ||
                                          (ing_long_cnt_s0 && (ing_long_dest_q == LONG_NEXT));
    ing_init_flags_s0[PK_FLAG_NO_TRIG] = ing_no_trig_s0;

    ing_flag_set_s0 = {PK_FLAGS_W{1'b0}};
    ing_flag_set_s0[PK_FLAG_SHORT] = ing_short_s0;
    ing_flag_set_s0[PK_FLAG_NO_TRIG] = ing_next_sweep_s0 && ing_no_trig_s0;
    ing_flag_set_s0[PK_FLAG_LONG] = ing_long_cnt_s0 && (ing_long_dest_q == LONG_GROUP);
  end

  // -------------------------------------------------------------------------
  // State update
  // -------------------------------------------------------------------------
  // Header and sample beats never meet, so the position takes its hold value
  // explicitly. Left implicit, the two exclusive loads become a parallel mux
  // with an unknown default in the reference of the equivalence check.
  reg [PK_LEN_W-1:0] ing_cell_nx;

  always @(*) begin
    ing_cell_nx = ing_cell_q;
    if (ing_hdr_s0) begin
      ing_cell_nx = {PK_LEN_W{1'b0}};
    end else if (ing_smp_s0 && (ing_in_open || ing_in_drop)) begin
      ing_cell_nx = ing_cell_q + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_in_state_q     <= IN_IDLE;
      ing_cell_q         <= {PK_LEN_W{1'b0}};
      ing_cell_last_q    <= {PK_LEN_W{1'b0}};
      ing_grp_open_q     <= 1'b0;
      ing_grp_bank_q     <= 1'b0;
      ing_grp_tag_q      <= 1'b0;
      ing_grp_m_q        <= {PK_M_W{1'b0}};
      ing_sweep_cnt_q    <= {PK_M_W{1'b0}};
      ing_long_seen_q    <= 1'b0;
      ing_long_dest_q    <= LONG_GROUP;
      ing_pend_overrun_q <= 1'b0;
      ing_pend_long_q    <= 1'b0;
    end else begin
      // group
      if (ing_start_s0) begin
        ing_grp_open_q  <= 1'b1;
        ing_grp_bank_q  <= ing_claim_bank_s0;
        ing_grp_tag_q   <= csr_ing_tag;
        ing_grp_m_q     <= csr_ing_m;
        ing_sweep_cnt_q <= {PK_M_W{1'b0}};
      end else begin
        if (ing_done_s0 || ing_discard) begin
          ing_grp_open_q <= 1'b0;
        end
        if (ing_sweep_end_s0) begin
          ing_sweep_cnt_q <= ing_sweep_next[PK_M_W-1:0];
        end
      end

      // sweep position, also counted through a dropped sweep
      ing_cell_q <= ing_cell_nx;
      if (ing_hdr_s0 && !ing_next_sweep_s0) begin
        ing_cell_last_q <= csr_len - 1'b1;
      end

      // input sweep state
      if (ing_hdr_s0) begin
        ing_in_state_q <= (ing_start_s0 || ing_next_sweep_s0) ? IN_OPEN : IN_DROP;
      end else if (ing_smp_s0) begin
        case (ing_in_state_q)
          IN_OPEN: begin
            if (csr_enable && ing_at_last && !s_axis_tlast) begin
              ing_in_state_q <= IN_LONG;
            end else if (ing_at_last || s_axis_tlast) begin
              ing_in_state_q <= IN_IDLE;
            end else if (!csr_enable) begin
              ing_in_state_q <= IN_DROP;
            end
          end
          IN_LONG: begin
            if (s_axis_tlast) begin
              ing_in_state_q <= IN_IDLE;
            end
          end
          IN_DROP: begin
            if (ing_at_last || s_axis_tlast) begin
              ing_in_state_q <= IN_IDLE;
            end
          end
          default: begin
            ing_in_state_q <= IN_IDLE;
          end
        endcase
      end else if (ing_discard && ing_in_open) begin
        ing_in_state_q <= IN_DROP;
      end

      // samples past L
      if (ing_wr_s0 && ing_at_last && !s_axis_tlast) begin
        ing_long_seen_q <= 1'b0;
        ing_long_dest_q <= ing_done_s0 ? LONG_NEXT : LONG_GROUP;
      end else begin
        if (ing_in_long && ing_smp_s0) begin
          ing_long_seen_q <= 1'b1;
        end
        if (ing_discard && (ing_long_dest_q == LONG_GROUP)) begin
          ing_long_dest_q <= LONG_NONE;
        end
      end

      // flags waiting for the next group
      if (ing_start_s0) begin
        ing_pend_overrun_q <= 1'b0;
        ing_pend_long_q    <= 1'b0;
      end else begin
        if (ing_overrun_s0) begin
          ing_pend_overrun_q <= 1'b1;
        end
        if (ing_long_cnt_s0 && (ing_long_dest_q == LONG_NEXT)) begin
          ing_pend_long_q <= 1'b1;
        end
      end
    end
  end

  // -------------------------------------------------------------------------
  // Events
  // -------------------------------------------------------------------------
  // Beats are accepted every other cycle at most, and each beat raises at
  // most one event of each kind, so a pulse never stands for two events.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_evt_overrun <= 1'b0;
      ing_evt_proto   <= 1'b0;
      ing_evt_length  <= 1'b0;
    end else begin
      ing_evt_overrun <= ing_overrun_s0;
      ing_evt_proto   <= ing_orphan_s0 || (csr_enable && ing_hdr_s0 && ing_no_trig_s0);
      ing_evt_length  <= ing_short_s0 || ing_long_cnt_s0;
    end
  end

  // -------------------------------------------------------------------------
  // Integration pipeline
  // -------------------------------------------------------------------------
  // s0 accept, s1 read and first multiply, s2 RAM data and power sum,
  // s3 add and saturate, s4 write and commit. The write lands three cycles
  // after its read, before the same cell can be read again four cycles
  // after that read.
  reg ing_tok_wr_s1;
  reg ing_tok_wr_s2;
  reg ing_tok_wr_s3;
  reg ing_tok_wr_s4;
  reg ing_tok_done_s1;
  reg ing_tok_done_s2;
  reg ing_tok_done_s3;
  reg ing_tok_done_s4;
  reg ing_tok_bank_s1;
  reg ing_tok_bank_s2;
  reg ing_tok_bank_s3;
  reg ing_tok_bank_s4;
  reg [ADDR_W-1:0] ing_tok_cell_s1;
  reg [ADDR_W-1:0] ing_tok_cell_s2;
  reg [ADDR_W-1:0] ing_tok_cell_s3;
  reg [ADDR_W-1:0] ing_tok_cell_s4;
  reg [PK_IQ_W-1:0] ing_i_s1;
  reg [PK_IQ_W-1:0] ing_q_s1;

  // Tokens of a discarded group are dropped on their way, so none of its
  // writes or claims reaches a bank that may be claimed again.
  wire ing_kill_wr_s1;
  wire ing_kill_wr_s2;
  wire ing_kill_wr_s3;
  wire ing_kill_claim_s1;
  wire ing_kill_claim_s2;
  wire ing_kill_claim_s3;

  assign ing_kill_wr_s1    = ing_discard && (ing_tok_bank_s1 == ing_grp_bank_q);
  assign ing_kill_wr_s2    = ing_discard && (ing_tok_bank_s2 == ing_grp_bank_q);
  assign ing_kill_wr_s3    = ing_discard && (ing_tok_bank_s3 == ing_grp_bank_q);
  assign ing_kill_claim_s1 = ing_discard && (ing_claim_bank_s1 == ing_grp_bank_q);
  assign ing_kill_claim_s2 = ing_discard && (ing_claim_bank_s2 == ing_grp_bank_q);
  assign ing_kill_claim_s3 = ing_discard && (ing_claim_bank_s3 == ing_grp_bank_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_tok_wr_s1     <= 1'b0;
      ing_tok_wr_s2     <= 1'b0;
      ing_tok_wr_s3     <= 1'b0;
      ing_tok_wr_s4     <= 1'b0;
      ing_tok_done_s1   <= 1'b0;
      ing_tok_done_s2   <= 1'b0;
      ing_tok_done_s3   <= 1'b0;
      ing_tok_done_s4   <= 1'b0;
      ing_tok_claim_s1  <= 1'b0;
      ing_tok_claim_s2  <= 1'b0;
      ing_tok_claim_s3  <= 1'b0;
      ing_tok_claim_s4  <= 1'b0;
      ing_tok_bank_s1   <= 1'b0;
      ing_tok_bank_s2   <= 1'b0;
      ing_tok_bank_s3   <= 1'b0;
      ing_tok_bank_s4   <= 1'b0;
      ing_claim_bank_s1 <= 1'b0;
      ing_claim_bank_s2 <= 1'b0;
      ing_claim_bank_s3 <= 1'b0;
      ing_claim_bank_s4 <= 1'b0;
      ing_tok_cell_s1   <= {ADDR_W{1'b0}};
      ing_tok_cell_s2   <= {ADDR_W{1'b0}};
      ing_tok_cell_s3   <= {ADDR_W{1'b0}};
      ing_tok_cell_s4   <= {ADDR_W{1'b0}};
    end else begin
      ing_tok_wr_s1     <= ing_wr_s0;
      ing_tok_wr_s2     <= ing_tok_wr_s1 && !ing_kill_wr_s1;
      ing_tok_wr_s3     <= ing_tok_wr_s2 && !ing_kill_wr_s2;
      ing_tok_wr_s4     <= ing_tok_wr_s3 && !ing_kill_wr_s3;
      ing_tok_done_s1   <= ing_done_s0;
      ing_tok_done_s2   <= ing_tok_done_s1;
      ing_tok_done_s3   <= ing_tok_done_s2;
      ing_tok_done_s4   <= ing_tok_done_s3;
      ing_tok_claim_s1  <= ing_start_s0;
      ing_tok_claim_s2  <= ing_tok_claim_s1 && !ing_kill_claim_s1;
      ing_tok_claim_s3  <= ing_tok_claim_s2 && !ing_kill_claim_s2;
      ing_tok_claim_s4  <= ing_tok_claim_s3 && !ing_kill_claim_s3;
      ing_tok_bank_s1   <= ing_grp_bank_q;
      ing_tok_bank_s2   <= ing_tok_bank_s1;
      ing_tok_bank_s3   <= ing_tok_bank_s2;
      ing_tok_bank_s4   <= ing_tok_bank_s3;
      ing_claim_bank_s1 <= ing_claim_bank_s0;
      ing_claim_bank_s2 <= ing_claim_bank_s1;
      ing_claim_bank_s3 <= ing_claim_bank_s2;
      ing_claim_bank_s4 <= ing_claim_bank_s3;
      ing_tok_cell_s1   <= ing_cell_q[ADDR_W-1:0];
      ing_tok_cell_s2   <= ing_tok_cell_s1;
      ing_tok_cell_s3   <= ing_tok_cell_s2;
      ing_tok_cell_s4   <= ing_tok_cell_s3;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_i_s1 <= {PK_IQ_W{1'b0}};
      ing_q_s1 <= {PK_IQ_W{1'b0}};
    end else if (ing_wr_s0) begin
      ing_i_s1 <= s_axis_tdata[PK_IQ_W-1:0];
      ing_q_s1 <= s_axis_tdata[Q_LSB+:PK_IQ_W];
    end
  end

  // -------------------------------------------------------------------------
  // Power
  // -------------------------------------------------------------------------
  wire [PK_POW_W-1:0] ing_pow_s3;

  pk_ing_pow u_pow (
      .clk       (clk),
      .rst_n     (rst_n),
      .ing_i_s1  (ing_i_s1),
      .ing_q_s1  (ing_q_s1),
      .ing_pow_s3(ing_pow_s3)
  );

  // -------------------------------------------------------------------------
  // Saturating sum
  // -------------------------------------------------------------------------
  wire [PK_POW_W-1:0] ing_rd_data_s3;
  wire [PK_POW_W:0] ing_sum_s3;
  reg [PK_POW_W-1:0] ing_sum_s4;
  reg ing_sat_s4;

  assign ing_sum_s3 = {1'b0, ing_rd_data_s3} + {1'b0, ing_pow_s3};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_sum_s4 <= {PK_POW_W{1'b0}};
      ing_sat_s4 <= 1'b0;
    end else begin
      ing_sum_s4 <= ing_sum_s3[PK_POW_W] ? {PK_POW_W{1'b1}} : ing_sum_s3[PK_POW_W-1:0];
      ing_sat_s4 <= ing_sum_s3[PK_POW_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_evt_group <= 1'b0;
    end else begin
      ing_evt_group <= ing_tok_done_s4;
    end
  end

  // -------------------------------------------------------------------------
  // Banks
  // -------------------------------------------------------------------------
  pk_ing_bank #(
      .BUF_DEPTH(BUF_DEPTH)
  ) u_bank (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ing_claim_s0            (ing_start_s0),
      .ing_claim_bank_s0       (ing_claim_bank_s0),
      .ing_len_s0              (csr_len),
      .ing_m_s0                (csr_ing_m),
      .ing_time_s0             (ing_hdr_time_s0),
      .ing_azim_s0             (s_axis_tdata[PK_AZ_W-1:0]),
      .ing_tag_s0              (csr_ing_tag),
      .ing_flags_s0            (ing_init_flags_s0),
      .ing_flag_set_s0         (ing_flag_set_s0),
      .ing_flag_bank_s0        (ing_grp_bank_q),
      .ing_discard             (ing_discard),
      .ing_discard_bank        (ing_grp_bank_q),
      .ing_rd_req_s1           (ing_tok_wr_s1),
      .ing_rd_bank_s1          (ing_tok_bank_s1),
      .ing_rd_addr_s1          (ing_tok_cell_s1),
      .ing_rd_data_s3          (ing_rd_data_s3),
      .ing_wr_s4               (ing_tok_wr_s4),
      .ing_wr_bank_s4          (ing_tok_bank_s4),
      .ing_wr_addr_s4          (ing_tok_cell_s4),
      .ing_wr_data_s4          (ing_sum_s4),
      .ing_wr_sat_s4           (ing_sat_s4),
      .ing_commit_claim_s4     (ing_tok_claim_s4),
      .ing_commit_claim_bank_s4(ing_claim_bank_s4),
      .ing_commit_done_s4      (ing_tok_done_s4),
      .ing_commit_done_bank_s4 (ing_tok_bank_s4),
      .win_take                (win_take),
      .win_release             (win_release),
      .win_rd_en               (win_rd_en),
      .win_rd_addr             (win_rd_addr),
      .ing_desc_valid          (ing_desc_valid),
      .ing_desc_bank           (ing_desc_bank),
      .ing_desc_len            (ing_desc_len),
      .ing_desc_m              (ing_desc_m),
      .ing_desc_time           (ing_desc_time),
      .ing_desc_azim           (ing_desc_azim),
      .ing_desc_seq            (ing_desc_seq),
      .ing_desc_flags          (ing_desc_flags),
      .ing_desc_tag            (ing_desc_tag),
      .ing_rd_data             (ing_rd_data),
      .ing_bank_state          (ing_bank_state)
  );

endmodule
