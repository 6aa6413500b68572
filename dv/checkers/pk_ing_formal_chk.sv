// =============================================================================
// pk_ing_formal_chk.sv : bank ownership and integration assertions
// =============================================================================

module pk_ing_formal_chk #(
    parameter BUF_DEPTH = 4096
) (
    input logic                                                 clk,
    // disable iff samples the reset that the tracking flops take asynchronously
    /* verilator lint_off SYNCASYNCNET */
    input logic                                                 rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input logic                                                 s_axis_tvalid,
    input logic                                                 s_axis_tready,
    // the lane bits above each 18-bit component are ignored by definition
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [                                         47:0] s_axis_tdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                                 s_axis_tuser,
    input logic                                                 win_take,
    input logic                                                 win_release,
    input logic                                                 win_rd_en,
    input logic [((BUF_DEPTH > 1) ? $clog2(BUF_DEPTH) : 1)-1:0] win_rd_addr,
    input logic                                                 ing_desc_valid,
    input logic                                                 ing_desc_bank,
    input logic [                                         35:0] ing_rd_data,
    input logic                                                 ing_banks_free,
    input logic [                                          3:0] ing_bank_state,
    input logic                                                 ing_evt_overrun,
    input logic                                                 wr_en,
    input logic                                                 wr_bank,
    input logic [((BUF_DEPTH > 1) ? $clog2(BUF_DEPTH) : 1)-1:0] wr_addr,
    input logic [                                         35:0] wr_data
);

  // Only the formats and bank states of the shared definitions are used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "pk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WR_LAT = 4;
  localparam BEAT_W = PK_LEN_W + PK_POW_W;
  localparam [PK_POW_W-1:0] POW_MAX = {PK_POW_W{1'b1}};

  wire [1:0] state0 = ing_bank_state[1:0];
  wire [1:0] state1 = ing_bank_state[3:2];

  // ---------------------------------------------------------------------------
  // Detector ownership
  // ---------------------------------------------------------------------------
  logic det_own_q;
  logic det_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_own_q  <= 1'b0;
      det_bank_q <= 1'b0;
    end else if (win_take) begin
      det_own_q  <= 1'b1;
      det_bank_q <= ing_desc_bank;
    end else if (win_release) begin
      det_own_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Beats followed to their bank write
  // ---------------------------------------------------------------------------
  wire signed [      PK_IQ_W-1:0] in_i = s_axis_tdata[PK_IQ_W-1:0];
  wire signed [      PK_IQ_W-1:0] in_q = s_axis_tdata[PK_LANE_W+:PK_IQ_W];
  wire                            beat_smp = s_axis_tvalid && s_axis_tready && !s_axis_tuser;
  wire                            beat_hdr = s_axis_tvalid && s_axis_tready && s_axis_tuser;
  wire        [     PK_POW_W-1:0] beat_pow = PK_POW_W'(in_i * in_i) + PK_POW_W'(in_q * in_q);

  logic       [     PK_LEN_W-1:0] index_q;
  logic       [WR_LAT*BEAT_W-1:0] beat_hist_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_q     <= '0;
      beat_hist_q <= '0;
    end else begin
      if (beat_hdr) begin
        index_q <= '0;
      end else if (beat_smp && index_q != '1) begin
        index_q <= index_q + 1'b1;
      end
      beat_hist_q <= {beat_hist_q[(WR_LAT-1)*BEAT_W-1:0], index_q, beat_pow};
    end
  end

  wire [PK_LEN_W-1:0] wr_index = beat_hist_q[WR_LAT*BEAT_W-1-:PK_LEN_W];
  wire [PK_POW_W-1:0] wr_pow = beat_hist_q[(WR_LAT-1)*BEAT_W+:PK_POW_W];

  // ---------------------------------------------------------------------------
  // Shadow of both banks
  // ---------------------------------------------------------------------------
  logic [PK_POW_W-1:0] shadow_q[2][BUF_DEPTH];
  logic [BUF_DEPTH-1:0] written_q[2];
  logic [1:0] state_q[2];
  logic rd_q;
  logic rd2_q;
  logic exp_written_q;
  logic [PK_POW_W-1:0] exp_value_q;
  logic rd_written;
  logic [PK_POW_W-1:0] rd_value;
  logic rd_bank;
  logic rd_written_q;
  logic [PK_POW_W-1:0] rd_value_q;

  wire [PK_POW_W:0] wr_sum = {1'b0, written_q[wr_bank][wr_addr] ? shadow_q[wr_bank][wr_addr] : '0} +
      {1'b0, wr_pow};
  wire [PK_POW_W-1:0] wr_expect = wr_sum[PK_POW_W] ? POW_MAX : wr_sum[PK_POW_W-1:0];

  assign rd_bank    = win_take ? ing_desc_bank : det_bank_q;
  assign rd_written = written_q[rd_bank][win_rd_addr];
  assign rd_value   = shadow_q[rd_bank][win_rd_addr];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q[0]  <= '0;
      written_q[1]  <= '0;
      state_q[0]    <= PK_BANK_FREE;
      state_q[1]    <= PK_BANK_FREE;
      rd_q          <= 1'b0;
      rd2_q         <= 1'b0;
      exp_written_q <= 1'b0;
      exp_value_q   <= '0;
    end else begin
      state_q[0] <= state0;
      state_q[1] <= state1;
      for (int b = 0; b < 2; b++) begin
        if (ing_bank_state[b*2+:2] == PK_BANK_INTEGRATING && state_q[b] != PK_BANK_INTEGRATING) begin
          written_q[b] <= '0;
        end
      end
      if (wr_en) begin
        written_q[wr_bank][wr_addr] <= 1'b1;
        shadow_q[wr_bank][wr_addr]  <= wr_data;
      end
      rd_q  <= win_rd_en && (det_own_q || win_take);
      rd2_q <= rd_q;
      if (rd_q) begin
        exp_written_q <= rd_written_q;
        exp_value_q   <= rd_value_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    rd_written_q <= rd_written;
    rd_value_q   <= rd_value;
  end

  // ---------------------------------------------------------------------------
  // Bank ownership
  // ---------------------------------------------------------------------------
  a_one_integrating :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(state0 == PK_BANK_INTEGRATING && state1 == PK_BANK_INTEGRATING));

  a_one_detecting :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(state0 == PK_BANK_DETECTING && state1 == PK_BANK_DETECTING));

  a_detecting_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state0 == PK_BANK_DETECTING || state1 == PK_BANK_DETECTING) == det_own_q);

  a_take_detecting :
  assert property (@(posedge clk) disable iff (!rst_n)
      det_own_q |-> (det_bank_q ? state1 : state0) == PK_BANK_DETECTING);

  a_write_integrating :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_en |-> (wr_bank ? state1 : state0) == PK_BANK_INTEGRATING);

  // ---------------------------------------------------------------------------
  // Hand-over
  // ---------------------------------------------------------------------------
  a_desc_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_desc_valid == (state0 == PK_BANK_READY || state1 == PK_BANK_READY));

  a_desc_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_desc_valid |-> (ing_desc_bank ? state1 : state0) == PK_BANK_READY);

  a_overrun_busy :
  assert property (@(posedge clk) disable iff (!rst_n) ing_evt_overrun |-> !ing_banks_free);

  // ---------------------------------------------------------------------------
  // Integration and read-back
  // ---------------------------------------------------------------------------
  a_write_cell :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_en |-> PK_LEN_W'(wr_addr) == wr_index && wr_index < BUF_DEPTH);

  a_integrate :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> wr_data == wr_expect);

  a_read_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd2_q |-> ing_rd_data == (exp_written_q ? exp_value_q : '0));

endmodule

bind pk_ing pk_ing_formal_chk #(
    .BUF_DEPTH(BUF_DEPTH)
) u_pk_ing_formal_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_axis_tvalid  (s_axis_tvalid),
    .s_axis_tready  (s_axis_tready),
    .s_axis_tdata   (s_axis_tdata),
    .s_axis_tuser   (s_axis_tuser),
    .win_take       (win_take),
    .win_release    (win_release),
    .win_rd_en      (win_rd_en),
    .win_rd_addr    (win_rd_addr),
    .ing_desc_valid (ing_desc_valid),
    .ing_desc_bank  (ing_desc_bank),
    .ing_rd_data    (ing_rd_data),
    .ing_banks_free (ing_banks_free),
    .ing_bank_state (ing_bank_state),
    .ing_evt_overrun(ing_evt_overrun),
    .wr_en          (ing_tok_wr_s4),
    .wr_bank        (ing_tok_bank_s4),
    .wr_addr        (ing_tok_cell_s4),
    .wr_data        (ing_sum_s4)
);
