// =============================================================================
// pk_plx_in_cells_formal.sv : input unit record and detection harness
// =============================================================================

module pk_plx_in_cells_formal #(
    parameter PLOT_MAX = 8,
    parameter PART     = 0
) (
    input logic clk,
    input logic rst_n,

    // input stream
    input logic        s_axis_tvalid,
    input logic [63:0] s_axis_tdata,
    input logic        s_axis_tlast,

    // registers
    input logic        csr_enable,
    input logic        csr_flush_req,
    input logic [ 1:0] csr_gap_r,
    input logic [ 3:0] csr_gap_az,
    input logic [15:0] csr_split_drop,
    input logic [ 7:0] csr_ext_r,
    input logic [ 7:0] csr_ext_az,
    input logic [ 7:0] csr_min_cells,
    input logic [ 4:0] csr_min_sweeps,

    // run builder and association
    input logic run_in_ready,
    input logic asc_flush_done,
    input logic asc_pass_done,

    // symbolic record
    input logic [7:0] sym_index,
    input logic       sym_arm
);

  `include "pk_plx_defs.vh"

  // Counts wrap at 128, well above the 38 detections the unit can hold
  localparam SUM_W = 7;
  localparam [1:0] KIND_START = 2'd0;
  localparam [1:0] KIND_DET = 2'd1;
  localparam [1:0] KIND_END = 2'd2;
  localparam [1:0] SQ_IDLE = 2'd0;
  localparam [1:0] SQ_SWEEP = 2'd1;
  localparam [1:0] SQ_PASS = 2'd2;
  localparam [1:0] SQ_FLUSH = 2'd3;
  localparam IN_PTR_W = $clog2(PLX_IN_DEPTH);
  localparam ENTRY_W = 3 + PLX_SEQ_W + PLX_AZ_W + PLX_TIME_W + PLX_RNG_W + 2 * PLX_LVL_W;
  localparam ENTRY_SUM = ENTRY_W - 1;
  localparam PF_DEPTH = 4;

  // ---------------------------------------------------------------------------
  // Reset in the first cycle only
  // ---------------------------------------------------------------------------
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb assume (rst_n == !init_q);

  wire live = !init_q && rst_n;

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  logic                         s_axis_tready;
  logic                         in_valid;
  logic [                  1:0] in_kind;
  logic [        PLX_RNG_W-1:0] in_range;
  logic [        PLX_LVL_W-1:0] in_level;
  logic [        PLX_LVL_W-1:0] in_weight;
  logic                         in_incomplete;
  logic [        PLX_SEQ_W-1:0] in_sw_seq;
  logic [         PLX_AZ_W-1:0] in_sw_az;
  logic [       PLX_TIME_W-1:0] in_sw_time;
  logic [        PLX_SEQ_W-1:0] in_sw_elapsed;
  logic [      PLX_GAP_R_W-1:0] in_cfg_gap_r;
  logic [     PLX_GAP_AZ_W-1:0] in_cfg_gap_az;
  logic [ PLX_SPLIT_DROP_W-1:0] in_cfg_split_drop;
  logic [      PLX_EXT_R_W-1:0] in_cfg_ext_r;
  logic [     PLX_EXT_AZ_W-1:0] in_cfg_ext_az;
  logic [  PLX_MIN_CELLS_W-1:0] in_cfg_min_cells;
  logic [ PLX_MIN_SWEEPS_W-1:0] in_cfg_min_sweeps;
  logic                         in_enabled;
  logic                         in_sweep;
  logic                         in_discard;
  logic                         in_flush;
  logic                         in_rec_ok;
  logic                         in_rec_err;
  logic                         in_sweep_end;

  pk_plx_in #(
      .PLOT_MAX(PLOT_MAX)
  ) u_in (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_tvalid    (s_axis_tvalid),
      .s_axis_tready    (s_axis_tready),
      .s_axis_tdata     (s_axis_tdata),
      .s_axis_tlast     (s_axis_tlast),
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
      .in_sweep         (in_sweep),
      .in_discard       (in_discard),
      .in_flush         (in_flush),
      .asc_flush_done   (asc_flush_done),
      .asc_pass_done    (asc_pass_done),
      .in_rec_ok        (in_rec_ok),
      .in_rec_err       (in_rec_err),
      .in_sweep_end     (in_sweep_end)
  );

  wire beat_in = s_axis_tvalid && s_axis_tready;
  wire item_take = in_valid && run_in_ready;
  wire [1:0] sq_state = u_in.u_seq.sq_state_q;
  wire det_go = u_in.u_seq.det_go;

  // ---------------------------------------------------------------------------
  // Association
  // ---------------------------------------------------------------------------
  // A pass ends only after its END was taken, and a flush only after it
  // started, each once.
  logic env_pass_q;
  logic env_flush_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      env_pass_q  <= 1'b0;
      env_flush_q <= 1'b0;
    end else begin
      if (item_take && in_kind == KIND_END) env_pass_q <= 1'b1;
      else if (asc_pass_done) env_pass_q <= 1'b0;
      if (in_flush) env_flush_q <= 1'b1;
      else if (asc_flush_done) env_flush_q <= 1'b0;
    end
  end

  always_comb begin
    if (asc_pass_done) assume (env_pass_q);
    if (asc_flush_done) assume (env_flush_q);
  end

  // ---------------------------------------------------------------------------
  // Records at the port, seen two cycles late
  // ---------------------------------------------------------------------------
  // A verdict leaves two cycles after the beat that decides it, so the port
  // beats are delayed by as much and each tlast group is judged in step.
  logic        port_beat_q[2];
  logic        port_last_q[2];
  logic [ 3:0] port_type_q[2];
  logic        grp_open_q;
  logic [ 3:0] grp_type_q;
  logic        grp_judged_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_beat_q[0] <= 1'b0;
      port_beat_q[1] <= 1'b0;
      port_last_q[0] <= 1'b0;
      port_last_q[1] <= 1'b0;
      port_type_q[0] <= '0;
      port_type_q[1] <= '0;
    end else begin
      port_beat_q[0] <= beat_in;
      port_last_q[0] <= s_axis_tlast;
      port_type_q[0] <= s_axis_tdata[PLX_B0_TYPE_LSB+:PLX_TYPE_W];
      port_beat_q[1] <= port_beat_q[0];
      port_last_q[1] <= port_last_q[0];
      port_type_q[1] <= port_type_q[0];
    end
  end

  wire grp_beat = port_beat_q[1];
  wire grp_end = grp_beat && port_last_q[1];
  wire [3:0] grp_type = grp_open_q ? grp_type_q : port_type_q[1];
  wire verdict = in_rec_ok || in_rec_err;
  wire grp_open_nx = grp_beat ? !port_last_q[1] : grp_open_q;
  wire grp_judged_nx = grp_beat ? (!port_last_q[1] && (grp_judged_q || verdict)) : grp_judged_q;
  wire [3:0] grp_type_nx = grp_beat ? grp_type : grp_type_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grp_open_q   <= 1'b0;
      grp_type_q   <= '0;
      grp_judged_q <= 1'b0;
    end else if (grp_beat) begin
      grp_open_q   <= !port_last_q[1];
      grp_type_q   <= grp_type;
      grp_judged_q <= !port_last_q[1] && (grp_judged_q || verdict);
    end
  end

  // ---------------------------------------------------------------------------
  // Detection counts
  // ---------------------------------------------------------------------------
  logic [SUM_W-1:0] det_ok_q;
  logic [SUM_W-1:0] det_sent_q;
  logic [SUM_W-1:0] det_skip_q;

  wire det_accept = in_rec_ok && !u_in.prs_sum;
  wire det_sent = item_take && (in_kind == KIND_DET);
  wire det_skip = det_go && !in_enabled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_ok_q   <= '0;
      det_sent_q <= '0;
      det_skip_q <= '0;
    end else begin
      if (det_accept) det_ok_q <= det_ok_q + 1'b1;
      if (det_sent) det_sent_q <= det_sent_q + 1'b1;
      if (det_skip) det_skip_q <= det_skip_q + 1'b1;
    end
  end

  wire [IN_PTR_W:0] fifo_wr_ptr = u_in.fifo_wr_ptr;
  wire [IN_PTR_W:0] fifo_rd_ptr = u_in.fifo_rd_ptr;
  wire [IN_PTR_W:0] fifo_count = fifo_wr_ptr - fifo_rd_ptr;
  wire [2:0] pf_wr_ptr = u_in.u_prefetch.fifo_wr_ptr;
  wire [2:0] pf_rd_ptr = u_in.u_prefetch.fifo_rd_ptr;
  wire [2:0] pf_used = pf_wr_ptr - pf_rd_ptr;

  // ---------------------------------------------------------------------------
  // Item stream
  // ---------------------------------------------------------------------------
  logic out_sweep_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_sweep_q <= 1'b0;
    else if (item_take && in_kind == KIND_START) out_sweep_q <= 1'b1;
    else if (item_take && in_kind == KIND_END) out_sweep_q <= 1'b0;
  end

  // ---------------------------------------------------------------------------
  // Records and detections
  // ---------------------------------------------------------------------------
  if (PART == 0 || PART == 1) begin : g_count
    // The parser's beat position and the records it may still write
    wire bt_tail = u_in.u_parse.bt_valid_q && u_in.u_parse.bt_last_q &&
        !u_in.in_discard && (u_in.u_parse.prs_beat_q == 2'd2);
    wire [IN_PTR_W+1:0] fifo_claim = (IN_PTR_W + 2)'(fifo_count) + (IN_PTR_W + 2)'(u_in.prs_wr) +
        (IN_PTR_W + 2)'(bt_tail);

    // Storage and item invariants, proved here and assumed by the count
    wire fifo_room = fifo_claim <= (IN_PTR_W + 2)'(PLX_IN_DEPTH);
    wire pf_count = u_in.pf_count == pf_used;
    wire pf_room = 4'(pf_used) + 4'(u_in.fifo_rd_inflight) <= 4'(PF_DEPTH);
    wire item_state = !in_valid || (in_enabled && ((in_kind == KIND_END) ? (sq_state == SQ_PASS) :
                                                   (sq_state == SQ_SWEEP)));

    always_comb begin
      if (live && PART == 1) assume (fifo_room && pf_count && pf_room && item_state);
    end

    always_comb begin
      if (live && PART == 0) begin
        a_in_verdict_one : assert (!(in_rec_ok && in_rec_err));
        a_in_verdict_beat : assert (!verdict || grp_beat);
        a_in_verdict_once : assert (!verdict || !grp_open_q || !grp_judged_q);
        a_in_verdict_end : assert (!grp_end || (grp_open_q && grp_judged_q) || verdict);
        a_in_verdict_type : assert (!in_rec_ok || (grp_type == (u_in.prs_sum ? PLX_TYPE_SUM :
                                                                PLX_TYPE_DET)));
        a_in_item_kind : assert (!in_valid || in_kind != 2'd3);
        a_in_item_order : assert (!in_valid || ((in_kind == KIND_START) == !out_sweep_q));

        // helper invariants
        a_in_fifo_room : assert (fifo_room);
        a_in_pf_count : assert (pf_count);
        a_in_pf_room : assert (pf_room);
        a_in_item_state : assert (item_state);
        a_in_pass_state : assert (!env_pass_q || (sq_state == SQ_PASS && !in_valid));
        a_in_pass_wait : assert (sq_state != SQ_PASS || env_pass_q || (in_valid &&
                                 in_kind == KIND_END));
        a_in_flush_state : assert ((sq_state == SQ_FLUSH) == (in_flush || env_flush_q));
        a_in_flush_once : assert (!(in_flush && env_flush_q));
        a_in_out_sweep : assert (out_sweep_q == ((sq_state == SQ_SWEEP && in_enabled &&
                                 !(in_valid && in_kind == KIND_START)) ||
                                 (in_valid && in_kind == KIND_END)));
        a_in_prs_beat : assert (u_in.u_parse.prs_beat_q != 2'd3 &&
                                (!u_in.in_discard || u_in.u_parse.prs_beat_q == 2'd0));
        a_in_bt_beat : assert (u_in.u_parse.bt_valid_q == port_beat_q[0] && (!port_beat_q[0] ||
                               (u_in.u_parse.bt_last_q == port_last_q[0] &&
                                u_in.u_parse.bt_type == port_type_q[0])));
        a_in_grp_open : assert (grp_open_nx == (u_in.u_parse.prs_beat_q != 2'd0 || u_in.in_discard));
        a_in_grp_judged : assert (grp_judged_nx == u_in.in_discard);
        a_in_grp_kind : assert (u_in.u_parse.prs_beat_q == 2'd0 || u_in.in_discard ||
                                (grp_type_nx == (u_in.u_parse.hd_sum_q ? PLX_TYPE_SUM : PLX_TYPE_DET)));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // One symbolic record through the FIFO
  // ---------------------------------------------------------------------------
  // A record written at pointer value sym_index is followed through the RAM,
  // the read in flight and the prefetch buffer. It must stay intact, leave
  // exactly once, and a detection must leave as one DET item with its own
  // range, level and weight, or be consumed while ENABLE is not in force.
  if (PART == 1) begin : g_record
    localparam [2:0] SYM_WAIT = 3'd0;
    localparam [2:0] SYM_RAM = 3'd1;
    localparam [2:0] SYM_READ = 3'd2;
    localparam [2:0] SYM_PREFETCH = 3'd3;
    localparam [2:0] SYM_ITEM = 3'd4;
    localparam [2:0] SYM_DONE = 3'd5;
    localparam RANGE_LSB = 2 * PLX_LVL_W;

    logic [        2:0] sym_state_q;
    logic [ENTRY_W-1:0] sym_entry_q;
    logic [        1:0] sym_slot_q;

    wire [IN_PTR_W:0] sym_ptr = sym_index[IN_PTR_W:0];
    wire [ENTRY_W-1:0] pf_entry = u_in.u_prefetch.fifo_mem[sym_slot_q];
    wire sym_det = !sym_entry_q[ENTRY_SUM];
    wire sym_pop = (sym_state_q == SYM_PREFETCH) && u_in.seq_pop && (pf_rd_ptr[1:0] == sym_slot_q);
    wire [PLX_RNG_W-1:0] sym_range = sym_entry_q[RANGE_LSB+:PLX_RNG_W];
    wire [PLX_LVL_W-1:0] sym_level = sym_entry_q[PLX_LVL_W+:PLX_LVL_W];
    wire [PLX_LVL_W-1:0] sym_weight = sym_entry_q[0+:PLX_LVL_W];

    logic [7:0] sym_index_q;

    always_ff @(posedge clk) sym_index_q <= sym_index;

    always_comb begin
      if (!init_q) assume (sym_index == sym_index_q);
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sym_state_q <= SYM_WAIT;
        sym_entry_q <= '0;
        sym_slot_q  <= '0;
      end else begin
        case (sym_state_q)
          SYM_WAIT: begin
            if (sym_arm && u_in.prs_wr && fifo_wr_ptr == sym_ptr) begin
              sym_state_q <= SYM_RAM;
              sym_entry_q <= u_in.fifo_wdata;
            end
          end
          SYM_RAM: begin
            if (u_in.fifo_rd && fifo_rd_ptr == sym_ptr) sym_state_q <= SYM_READ;
          end
          SYM_READ: begin
            sym_state_q <= SYM_PREFETCH;
            sym_slot_q  <= pf_wr_ptr[1:0];
          end
          SYM_PREFETCH: begin
            if (sym_pop) sym_state_q <= (sym_det && in_enabled) ? SYM_ITEM : SYM_DONE;
          end
          SYM_ITEM: begin
            if (item_take) sym_state_q <= SYM_DONE;
          end
          default: sym_state_q <= SYM_DONE;
        endcase
      end
    end

    always_comb begin
      if (live) begin
        a_in_written : assert (in_rec_ok == u_in.prs_wr);
        if (sym_pop) begin
          a_in_record_pop : assert (sym_det ? det_go : u_in.u_seq.sum_go);
        end
        if (sym_state_q == SYM_ITEM) begin
          a_in_det_item : assert (in_valid && in_kind == KIND_DET && in_range == sym_range &&
                                  in_level == sym_level && in_weight == sym_weight);
        end

        // helper invariants
        a_in_sym_state : assert (sym_state_q <= SYM_DONE);
        if (sym_state_q == SYM_RAM) begin
          a_in_sym_ram : assert ((IN_PTR_W + 1)'(sym_ptr - fifo_rd_ptr) < fifo_count &&
                                 u_in.u_fifo_ram.g_model.u_model.ram_mem[sym_ptr[IN_PTR_W-1:0]] ==
                                 sym_entry_q);
        end
        if (sym_state_q == SYM_READ) begin
          a_in_sym_read : assert (u_in.fifo_rd_inflight &&
                                  u_in.u_fifo_ram.g_model.u_model.ram_rdata_q == sym_entry_q);
        end
        if (sym_state_q == SYM_PREFETCH) begin
          a_in_sym_prefetch : assert (3'(2'(sym_slot_q - pf_rd_ptr[1:0])) < pf_used &&
                                      pf_entry == sym_entry_q);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // One symbolic detection and its sweep
  // ---------------------------------------------------------------------------
  // The detection accepted as number sym_index leaves as item number
  // sym_index, or is consumed in a sweep started with ENABLE clear, with its
  // range and in the sweep of its sequence number.
  if (PART == 3) begin : g_sweep
    logic                 sym_seen_q;
    logic [PLX_SEQ_W-1:0] sym_seq_q;
    logic [PLX_RNG_W-1:0] sym_range_q;
    wire [SUM_W-1:0] det_out = det_sent_q + det_skip_q;

    logic [7:0] sym_index_q;

    always_ff @(posedge clk) sym_index_q <= sym_index;

    always_comb begin
      if (!init_q) assume (sym_index == sym_index_q);
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sym_seen_q  <= 1'b0;
        sym_seq_q   <= '0;
        sym_range_q <= '0;
      end else if (det_accept && det_ok_q == SUM_W'(sym_index) && sym_index < 8'd128) begin
        sym_seen_q  <= 1'b1;
        sym_seq_q   <= u_in.prs_seq;
        sym_range_q <= u_in.prs_range;
      end
    end

    wire sym_out = det_out == SUM_W'(sym_index) && sym_index < 8'd128;

    always_comb begin
      if (live) begin
        if (det_sent && sym_out) begin
          a_in_det_sweep : assert (sym_seen_q && in_range == sym_range_q && in_sw_seq == sym_seq_q);
        end
        if (det_skip && sym_out) begin
          a_in_skip_sweep : assert (sym_seen_q && u_in.hd_range == sym_range_q &&
                                    u_in.hd_seq == sym_seq_q);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  if (PART == 2) begin : g_cover
    always_comb begin
      if (live) begin
        c_in_det_sent : cover (det_sent && det_sent_q == SUM_W'(1));
        c_in_det_skip : cover (det_skip);
        c_in_error : cover (in_rec_err && grp_type == PLX_TYPE_DET);
      end
    end
  end

  // The FIFO fills only after 32 records of three beats, so this cover
  // drives one fixed sweep of detections at full rate into a stalled run
  // builder to keep the search short.
  if (PART == 4) begin : g_full
    logic [1:0] beat_q;
    logic [PLX_RNG_W-1:0] range_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        beat_q  <= '0;
        range_q <= '0;
      end else if (beat_in) begin
        beat_q  <= s_axis_tlast ? 2'd0 : beat_q + 1'b1;
        if (s_axis_tlast) range_q <= range_q + 1'b1;
      end
    end

    always_comb begin
      assume (s_axis_tvalid && !run_in_ready && csr_enable && !csr_flush_req);
      assume (s_axis_tlast == (beat_q == 2'd2));
      if (beat_q == 2'd0) begin
        assume (s_axis_tdata == {PLX_TYPE_DET, 4'd0, range_q, 12'd0, 16'h2000, 16'h1000});
      end else begin
        assume (s_axis_tdata == 64'd0);
      end
    end

    always_comb begin
      if (live) c_in_fifo_full : cover (s_axis_tvalid && !s_axis_tready);
    end
  end

endmodule
