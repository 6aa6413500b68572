// =============================================================================
// pk_win.v : detector sequencer, bank fetches and window updates
// =============================================================================

module pk_win #(
    parameter WIN_MAX   = 48,
    parameter BUF_DEPTH = 4096
) (
    input  wire                                                 clk,
    input  wire                                                 rst_n,
    // N is even, so bit 0 is never used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                                          5:0] csr_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                                          2:0] csr_g,
    input  wire                                                 ing_desc_valid,
    input  wire [                                         12:0] ing_desc_len,
    input  wire [                                         35:0] ing_rd_data,
    input  wire                                                 rpt_busy,
    output wire                                                 win_take,
    output reg                                                  win_release,
    output wire                                                 win_idle,
    output reg                                                  win_rd_en,
    output reg  [((BUF_DEPTH > 1) ? $clog2(BUF_DEPTH) : 1)-1:0] win_rd_addr,
    output reg                                                  win_upd_valid,
    output reg                                                  win_upd_clear,
    output reg                                                  win_upd_slot,
    output reg                                                  win_lead_ins,
    output reg  [                                         15:0] win_lead_ins_level,
    output reg  [                                         11:0] win_lead_ins_range,
    output reg                                                  win_lead_rem,
    output reg                                                  win_lag_ins,
    output reg  [                                         15:0] win_lag_ins_level,
    output reg  [                                         11:0] win_lag_ins_range,
    output reg                                                  win_lag_rem,
    output reg  [                                         11:0] win_cut_range,
    output reg  [                                         15:0] win_cut_level,
    output reg                                                  win_cut_first,
    output reg                                                  win_cut_last,
    output reg                                                  win_lead_use,
    output reg                                                  win_lag_use
);

  // Formats, codes and latencies, of which this unit uses a subset.
  /* verilator lint_off UNUSEDPARAM */
  `include "pk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Sizes, states and tags
  // ---------------------------------------------------------------------------
  localparam ADDR_W = (BUF_DEPTH > 1) ? $clog2(BUF_DEPTH) : 1;
  localparam K_MAX = WIN_MAX / 2;
  localparam POS_W = PK_LEN_W + 1;
  localparam PHASE_W = $clog2(PK_SLOT);
  localparam TICK_W = $clog2(PK_PROLOGUE);
  localparam COUNT_W = $clog2(K_MAX + 1);
  localparam TAG_DELAY = PK_BANK_RD_LAT + PK_LOG2_LAT;

  localparam STATE_W = 2;
  localparam [STATE_W-1:0] WIN_IDLE = 2'd0;
  localparam [STATE_W-1:0] WIN_PROLOGUE = 2'd1;
  localparam [STATE_W-1:0] WIN_SLOTS = 2'd2;
  localparam [STATE_W-1:0] WIN_DRAIN = 2'd3;

  localparam KIND_W = 3;
  localparam [KIND_W-1:0] TAG_NONE = 3'd0;
  localparam [KIND_W-1:0] TAG_CLEAR = 3'd1;
  localparam [KIND_W-1:0] TAG_LOAD = 3'd2;
  localparam [KIND_W-1:0] TAG_CUT = 3'd3;
  localparam [KIND_W-1:0] TAG_LAG = 3'd4;
  localparam [KIND_W-1:0] TAG_LEAD = 3'd5;
  localparam TAG_W = KIND_W + 1 + PK_RNG_W;

  localparam integer TICK_COUNT = PK_PROLOGUE - 1;
  localparam [TICK_W-1:0] TICK_LAST = TICK_COUNT[TICK_W-1:0];
  localparam [PHASE_W-1:0] PHASE_LAG = 3'd0;
  localparam [PHASE_W-1:0] PHASE_LEAD = 3'd1;
  localparam [PHASE_W-1:0] PHASE_RELEASE = 3'd4;
  localparam [PHASE_W-1:0] PHASE_ADVANCE = 3'd6;
  localparam [PHASE_W-1:0] PHASE_CUT = 3'd7;

  // ---------------------------------------------------------------------------
  // Sweep control
  // ---------------------------------------------------------------------------
  reg [STATE_W-1:0] win_state_q;
  reg [TICK_W-1:0] win_tick_q;
  reg [PHASE_W-1:0] win_phase_q;
  reg [PK_LEN_W-1:0] win_len_q;
  reg [PK_LEN_W-1:0] win_last_q;

  wire win_in_idle = (win_state_q == WIN_IDLE);
  wire win_in_prologue = (win_state_q == WIN_PROLOGUE);
  wire win_in_slots = (win_state_q == WIN_SLOTS);
  // The active configuration is valid from the cycle after the take.
  wire win_config_cycle = win_in_prologue && (win_tick_q == {{(TICK_W - 1) {1'b0}}, 1'b1});

  assign win_take = win_in_idle && ing_desc_valid && !rpt_busy;
  assign win_idle = win_in_idle && !rpt_busy;

  // ---------------------------------------------------------------------------
  // Window positions of the current slot
  // ---------------------------------------------------------------------------
  // Positions move at PHASE_ADVANCE, so from then until the next advance they
  // describe the slot whose CUT is read next.
  reg [POS_W-1:0] win_cut_pos_q;
  reg [POS_W-1:0] win_lag_pos_q;
  reg [POS_W-1:0] win_lag_old_pos_q;
  reg [POS_W-1:0] win_lead_pos_q;
  reg [POS_W-1:0] win_lead_top_pos_q;

  wire [POS_W-1:0] win_len_pos = {1'b0, win_len_q};
  wire [POS_W-1:0] win_k_pos = {{(POS_W - PK_N_W + 1) {1'b0}}, csr_n[PK_N_W-1:1]};
  wire [POS_W-1:0] win_g_pos = {{(POS_W - PK_G_W) {1'b0}}, csr_g};

  wire win_slot_lag_ins = (win_lag_pos_q < win_len_pos);
  wire win_slot_lag_rem = (win_cut_pos_q != {POS_W{1'b0}}) && (win_lag_old_pos_q < win_len_pos);
  wire win_slot_lead_ins = !win_lead_pos_q[POS_W-1];
  wire win_slot_lead_use = !win_lead_top_pos_q[POS_W-1];
  wire win_slot_lead_rem = win_slot_lead_use && (win_lead_top_pos_q != {POS_W{1'b0}});
  wire win_slot_first = (win_cut_pos_q == {POS_W{1'b0}});
  wire win_slot_last = (win_cut_pos_q == {1'b0, win_last_q});

  wire win_advance = win_in_slots && (win_phase_q == PHASE_ADVANCE);

  // The configuration cycle and an advance never meet, so every position
  // takes its hold value explicitly. Left implicit, the exclusive loads become
  // a parallel mux with an unknown default in the reference of the
  // equivalence check. The sequencer counters below follow the same rule.
  reg [POS_W-1:0] win_cut_pos_nx;
  reg [POS_W-1:0] win_lag_pos_nx;
  reg [POS_W-1:0] win_lag_old_pos_nx;
  reg [POS_W-1:0] win_lead_pos_nx;
  reg [POS_W-1:0] win_lead_top_pos_nx;

  always @(*) begin
    win_cut_pos_nx      = win_cut_pos_q;
    win_lag_pos_nx      = win_lag_pos_q;
    win_lag_old_pos_nx  = win_lag_old_pos_q;
    win_lead_pos_nx     = win_lead_pos_q;
    win_lead_top_pos_nx = win_lead_top_pos_q;
    if (win_config_cycle) begin
      win_cut_pos_nx      = {POS_W{1'b0}};
      win_lag_pos_nx      = win_g_pos + win_k_pos;
      win_lag_old_pos_nx  = win_g_pos;
      win_lead_pos_nx     = {POS_W{1'b1}} - win_g_pos;
      win_lead_top_pos_nx = {POS_W{1'b0}} - win_g_pos - win_k_pos;
    end else if (win_advance) begin
      win_cut_pos_nx      = win_cut_pos_q + 1'b1;
      win_lag_pos_nx      = win_lag_pos_q + 1'b1;
      win_lag_old_pos_nx  = win_lag_old_pos_q + 1'b1;
      win_lead_pos_nx     = win_lead_pos_q + 1'b1;
      win_lead_top_pos_nx = win_lead_top_pos_q + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_cut_pos_q      <= {POS_W{1'b0}};
      win_lag_pos_q      <= {POS_W{1'b0}};
      win_lag_old_pos_q  <= {POS_W{1'b0}};
      win_lead_pos_q     <= {POS_W{1'b0}};
      win_lead_top_pos_q <= {POS_W{1'b0}};
    end else begin
      win_cut_pos_q      <= win_cut_pos_nx;
      win_lag_pos_q      <= win_lag_pos_nx;
      win_lag_old_pos_q  <= win_lag_old_pos_nx;
      win_lead_pos_q     <= win_lead_pos_nx;
      win_lead_top_pos_q <= win_lead_top_pos_nx;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencer state
  // ---------------------------------------------------------------------------
  wire win_last_beat = win_upd_slot && win_cut_last;

  reg [TICK_W-1:0] win_tick_nx;
  reg [PHASE_W-1:0] win_phase_nx;

  always @(*) begin
    win_tick_nx  = win_tick_q;
    win_phase_nx = win_phase_q;
    if (win_in_idle) begin
      if (win_take) begin
        win_tick_nx = {{(TICK_W - 1) {1'b0}}, 1'b1};
      end
    end else if (win_in_prologue) begin
      win_tick_nx = win_tick_q + 1'b1;
      if (win_tick_q == TICK_LAST) begin
        win_phase_nx = {PHASE_W{1'b0}};
      end
    end else if (win_in_slots) begin
      win_phase_nx = win_phase_q + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_state_q <= WIN_IDLE;
      win_tick_q  <= {TICK_W{1'b0}};
      win_phase_q <= {PHASE_W{1'b0}};
      win_len_q   <= {PK_LEN_W{1'b0}};
      win_last_q  <= {PK_LEN_W{1'b0}};
      win_release <= 1'b0;
    end else begin
      win_release <= win_in_slots && (win_phase_q == PHASE_RELEASE) && win_slot_last;
      win_tick_q  <= win_tick_nx;
      win_phase_q <= win_phase_nx;

      case (win_state_q)
        WIN_IDLE: begin
          if (win_take) begin
            win_state_q <= WIN_PROLOGUE;
            win_len_q   <= ing_desc_len;
            win_last_q  <= ing_desc_len - 1'b1;
          end
        end

        WIN_PROLOGUE: begin
          if (win_tick_q == TICK_LAST) begin
            win_state_q <= WIN_SLOTS;
          end
        end

        WIN_SLOTS: begin
          if (win_advance && win_slot_last) begin
            win_state_q <= WIN_DRAIN;
          end
        end

        default: begin
          if (win_last_beat) begin
            win_state_q <= WIN_IDLE;
          end
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Prologue loads
  // ---------------------------------------------------------------------------
  reg  [  POS_W-1:0] win_load_pos_q;
  reg  [COUNT_W-1:0] win_load_left_q;

  wire               win_load = win_in_prologue && (win_load_left_q != {COUNT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_load_pos_q  <= {POS_W{1'b0}};
      win_load_left_q <= {COUNT_W{1'b0}};
    end else if (win_take) begin
      win_load_left_q <= {COUNT_W{1'b0}};
    end else if (win_config_cycle) begin
      win_load_pos_q  <= win_g_pos + 1'b1;
      win_load_left_q <= csr_n[COUNT_W:1] - 1'b1;
    end else if (win_load) begin
      win_load_pos_q  <= win_load_pos_q + 1'b1;
      win_load_left_q <= win_load_left_q - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Bank reads and their tags
  // ---------------------------------------------------------------------------
  reg [KIND_W-1:0] win_kind_iss;
  reg [PK_RNG_W-1:0] win_range_iss;

  reg [KIND_W-1:0] win_kind_c;
  reg win_read_c;
  reg [PK_RNG_W-1:0] win_pos_c;

  wire               win_issue_cut = (win_in_prologue && (win_tick_q == TICK_LAST)) ||
      (win_in_slots && (win_phase_q == PHASE_CUT));

  always @(*) begin
    win_kind_c = TAG_NONE;
    win_read_c = 1'b0;
    win_pos_c  = win_cut_pos_q[PK_RNG_W-1:0];
    if (win_config_cycle) begin
      win_kind_c = TAG_CLEAR;
    end else if (win_load) begin
      win_kind_c = (win_load_pos_q < win_len_pos) ? TAG_LOAD : TAG_NONE;
      win_read_c = (win_load_pos_q < win_len_pos);
      win_pos_c  = win_load_pos_q[PK_RNG_W-1:0];
    end else if (win_issue_cut) begin
      win_kind_c = TAG_CUT;
      win_read_c = 1'b1;
    end else if (win_in_slots && (win_phase_q == PHASE_LAG)) begin
      win_kind_c = TAG_LAG;
      win_read_c = win_slot_lag_ins;
      win_pos_c  = win_lag_pos_q[PK_RNG_W-1:0];
    end else if (win_in_slots && (win_phase_q == PHASE_LEAD)) begin
      win_kind_c = TAG_LEAD;
      win_read_c = win_slot_lead_ins;
      win_pos_c  = win_lead_pos_q[PK_RNG_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_rd_en     <= 1'b0;
      win_rd_addr   <= {ADDR_W{1'b0}};
      win_kind_iss  <= TAG_NONE;
      win_range_iss <= {PK_RNG_W{1'b0}};
    end else begin
      win_rd_en     <= win_read_c;
      win_rd_addr   <= win_read_c ? win_pos_c[ADDR_W-1:0] : {ADDR_W{1'b0}};
      win_kind_iss  <= win_kind_c;
      win_range_iss <= win_read_c ? win_pos_c : {PK_RNG_W{1'b0}};
    end
  end

  // Tags wait for the bank and the converter, so each meets its own level.
  reg [TAG_DELAY*TAG_W-1:0] win_tag_pipe_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_tag_pipe_q <= {(TAG_DELAY * TAG_W) {1'b0}};
    end else begin
      win_tag_pipe_q <= {
        win_tag_pipe_q[(TAG_DELAY-1)*TAG_W-1:0], win_kind_iss, win_rd_en, win_range_iss
      };
    end
  end

  wire [TAG_W-1:0] win_tag_cnv = win_tag_pipe_q[TAG_DELAY*TAG_W-1-:TAG_W];
  wire [KIND_W-1:0] win_kind_cnv = win_tag_cnv[TAG_W-1-:KIND_W];
  wire win_read_cnv = win_tag_cnv[PK_RNG_W];
  wire [PK_RNG_W-1:0] win_range_cnv = win_tag_cnv[PK_RNG_W-1:0];

  // ---------------------------------------------------------------------------
  // Log2 converter
  // ---------------------------------------------------------------------------
  wire [PK_LVL_W-1:0] win_level_cnv;

  pk_log2 u_log2 (
      .clk  (clk),
      .rst_n(rst_n),
      .power(ing_rd_data),
      .level(win_level_cnv)
  );

  // ---------------------------------------------------------------------------
  // Slot hold
  // ---------------------------------------------------------------------------
  // Slot flags are taken as the positions advance and used two cycles later,
  // when the leading insert of the same slot leaves the converter.
  reg                win_lag_rem_hold;
  reg                win_lead_rem_hold;
  reg                win_lead_use_hold;
  reg                win_lag_use_hold;
  reg                win_first_hold;
  reg                win_last_hold;
  reg [PK_RNG_W-1:0] win_cut_range_hold;
  reg [PK_LVL_W-1:0] win_cut_level_hold;
  reg                win_lag_ins_hold;
  reg [PK_LVL_W-1:0] win_lag_level_hold;
  reg [PK_RNG_W-1:0] win_lag_range_hold;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_lag_rem_hold   <= 1'b0;
      win_lead_rem_hold  <= 1'b0;
      win_lead_use_hold  <= 1'b0;
      win_lag_use_hold   <= 1'b0;
      win_first_hold     <= 1'b0;
      win_last_hold      <= 1'b0;
      win_cut_range_hold <= {PK_RNG_W{1'b0}};
    end else if (win_advance) begin
      win_lag_rem_hold   <= win_slot_lag_rem;
      win_lead_rem_hold  <= win_slot_lead_rem;
      win_lead_use_hold  <= win_slot_lead_use;
      win_lag_use_hold   <= win_slot_lag_ins;
      win_first_hold     <= win_slot_first;
      win_last_hold      <= win_slot_last;
      win_cut_range_hold <= win_cut_pos_q[PK_RNG_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_cut_level_hold <= {PK_LVL_W{1'b0}};
      win_lag_ins_hold   <= 1'b0;
      win_lag_level_hold <= {PK_LVL_W{1'b0}};
      win_lag_range_hold <= {PK_RNG_W{1'b0}};
    end else begin
      if (win_kind_cnv == TAG_CUT) begin
        win_cut_level_hold <= win_level_cnv;
      end
      if (win_kind_cnv == TAG_LAG) begin
        win_lag_ins_hold   <= win_read_cnv;
        win_lag_level_hold <= win_read_cnv ? win_level_cnv : {PK_LVL_W{1'b0}};
        win_lag_range_hold <= win_range_cnv;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Update beats
  // ---------------------------------------------------------------------------
  wire win_beat_clear = (win_kind_cnv == TAG_CLEAR);
  wire win_beat_load = (win_kind_cnv == TAG_LOAD);
  wire win_beat_slot = (win_kind_cnv == TAG_LEAD);
  wire win_beat_lead = win_beat_slot && win_read_cnv;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_upd_valid      <= 1'b0;
      win_upd_clear      <= 1'b0;
      win_upd_slot       <= 1'b0;
      win_lead_ins       <= 1'b0;
      win_lead_ins_level <= {PK_LVL_W{1'b0}};
      win_lead_ins_range <= {PK_RNG_W{1'b0}};
      win_lead_rem       <= 1'b0;
      win_lag_ins        <= 1'b0;
      win_lag_ins_level  <= {PK_LVL_W{1'b0}};
      win_lag_ins_range  <= {PK_RNG_W{1'b0}};
      win_lag_rem        <= 1'b0;
      win_cut_range      <= {PK_RNG_W{1'b0}};
      win_cut_level      <= {PK_LVL_W{1'b0}};
      win_cut_first      <= 1'b0;
      win_cut_last       <= 1'b0;
      win_lead_use       <= 1'b0;
      win_lag_use        <= 1'b0;
    end else begin
      win_upd_valid      <= win_beat_clear || win_beat_load || win_beat_slot;
      win_upd_clear      <= win_beat_clear;
      win_upd_slot       <= win_beat_slot;

      // leading subwindow
      win_lead_ins       <= win_beat_lead;
      win_lead_ins_level <= win_beat_lead ? win_level_cnv : {PK_LVL_W{1'b0}};
      win_lead_ins_range <= win_beat_lead ? win_range_cnv : {PK_RNG_W{1'b0}};
      win_lead_rem       <= win_beat_slot && win_lead_rem_hold;
      win_lead_use       <= win_beat_slot && win_lead_use_hold;

      // lagging subwindow
      if (win_beat_load) begin
        win_lag_ins       <= 1'b1;
        win_lag_ins_level <= win_level_cnv;
        win_lag_ins_range <= win_range_cnv;
      end else begin
        win_lag_ins       <= win_beat_slot && win_lag_ins_hold;
        win_lag_ins_level <= win_beat_slot ? win_lag_level_hold : {PK_LVL_W{1'b0}};
        win_lag_ins_range <= win_beat_slot ? win_lag_range_hold : {PK_RNG_W{1'b0}};
      end
      win_lag_rem   <= win_beat_slot && win_lag_rem_hold;
      win_lag_use   <= win_beat_slot && win_lag_use_hold;

      // cell under test
      win_cut_range <= win_beat_slot ? win_cut_range_hold : {PK_RNG_W{1'b0}};
      win_cut_level <= win_beat_slot ? win_cut_level_hold : {PK_LVL_W{1'b0}};
      win_cut_first <= win_beat_slot && win_first_hold;
      win_cut_last  <= win_beat_slot && win_last_hold;
    end
  end

endmodule
