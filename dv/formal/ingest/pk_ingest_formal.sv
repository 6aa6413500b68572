// =============================================================================
// pk_ingest_formal.sv : integration and bank ownership proof harness
// =============================================================================

module pk_ingest_formal #(
    parameter BUF_DEPTH = 32,
    parameter L_MIN     = 24,
    parameter PART      = 0
) (
    input logic clk,
    input logic rst_n,

    // sample input
    input logic        s_axis_tvalid,
    input logic [47:0] s_axis_tdata,
    input logic        s_axis_tuser,
    input logic        s_axis_tlast,
    input logic        trig,
    input logic [63:0] timebase,

    // live settings
    input logic        csr_enable,
    input logic [ 4:0] csr_ing_m,
    input logic        csr_ing_tag,
    input logic [12:0] csr_len,

    // detector
    input logic                         take_req,
    input logic                         release_req,
    input logic                         win_rd_en,
    input logic [$clog2(BUF_DEPTH)-1:0] win_rd_addr,

    // symbolic cell
    input logic                         sym_bank_in,
    input logic [$clog2(BUF_DEPTH)-1:0] sym_cell_in
);

  `include "pk_defs.vh"

  localparam ADDR_W = $clog2(BUF_DEPTH);
  localparam [PK_POW_W-1:0] POW_MAX = {PK_POW_W{1'b1}};

  // ---------------------------------------------------------------------------
  // Reset in the first cycle only
  // ---------------------------------------------------------------------------
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb assume (rst_n == !init_q);

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // Legal live settings. Sample components are small or full scale, which
  // reaches saturation and keeps the power products easy for the solver.
  wire signed [17:0] in_i = s_axis_tdata[17:0];
  wire signed [17:0] in_q = s_axis_tdata[41:24];

  always_comb begin
    assume (csr_len >= L_MIN && csr_len <= BUF_DEPTH);
    assume (csr_ing_m >= 5'd1 && csr_ing_m <= 5'd16);
    assume ((in_i >= -18'sd3 && in_i <= 18'sd3) || in_i == -18'sd131072);
    assume ((in_q >= -18'sd3 && in_q <= 18'sd3) || in_q == -18'sd131072);
  end

  // The detector takes only a ready group, reads only while it owns a bank,
  // and releases once after its reads.
  logic det_own_q;
  logic ing_desc_valid;
  logic win_take;
  logic win_release;

  assign win_take    = take_req && ing_desc_valid && !det_own_q;
  assign win_release = release_req && det_own_q && !win_rd_en;

  always_comb begin
    if (win_rd_en) assume (det_own_q || win_take);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_own_q <= 1'b0;
    end else if (win_take) begin
      det_own_q <= 1'b1;
    end else if (win_release) begin
      det_own_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  logic                s_axis_tready;
  logic                ing_desc_bank;
  logic [PK_POW_W-1:0] ing_rd_data;
  logic [         3:0] ing_bank_state;
  logic                ing_banks_free;
  logic                ing_evt_overrun;

  /* verilator lint_off PINCONNECTEMPTY */
  pk_ing #(
      .BUF_DEPTH(BUF_DEPTH),
      .L_MIN    (L_MIN)
  ) u_ing (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axis_tvalid  (s_axis_tvalid),
      .s_axis_tready  (s_axis_tready),
      .s_axis_tdata   (s_axis_tdata),
      .s_axis_tuser   (s_axis_tuser),
      .s_axis_tlast   (s_axis_tlast),
      .trig           (trig),
      .timebase       (timebase),
      .csr_enable     (csr_enable),
      .csr_ing_m      (csr_ing_m),
      .csr_ing_tag    (csr_ing_tag),
      .csr_len        (csr_len),
      .win_take       (win_take),
      .win_release    (win_release),
      .win_rd_en      (win_rd_en),
      .win_rd_addr    (win_rd_addr),
      .ing_desc_valid (ing_desc_valid),
      .ing_desc_bank  (ing_desc_bank),
      .ing_desc_len   (),
      .ing_desc_m     (),
      .ing_desc_time  (),
      .ing_desc_azim  (),
      .ing_desc_seq   (),
      .ing_desc_flags (),
      .ing_desc_tag   (),
      .ing_rd_data    (ing_rd_data),
      .ing_group_start(),
      .ing_tag_drop   (),
      .ing_banks_free (ing_banks_free),
      .ing_bank_state (ing_bank_state),
      .ing_evt_group  (),
      .ing_evt_overrun(ing_evt_overrun),
      .ing_evt_proto  (),
      .ing_evt_length ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wire [1:0] state0 = ing_bank_state[1:0];
  wire [1:0] state1 = ing_bank_state[3:2];

  // ---------------------------------------------------------------------------
  // Beats followed from acceptance to their bank write
  // ---------------------------------------------------------------------------
  // The beat's sample index counts samples since the last header, and its
  // power is squared here from the input lanes.
  localparam WR_LAT = 4;

  wire                             beat_smp = s_axis_tvalid && s_axis_tready && !s_axis_tuser;
  wire                             beat_hdr = s_axis_tvalid && s_axis_tready && s_axis_tuser;
  logic [                    12:0] index_q;
  logic [WR_LAT*(13+PK_POW_W)-1:0] beat_hist_q;
  wire  [            PK_POW_W-1:0] beat_pow = PK_POW_W'(in_i * in_i) + PK_POW_W'(in_q * in_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_q <= '0;
    end else if (beat_hdr) begin
      index_q <= '0;
    end else if (beat_smp && index_q != 13'h1FFF) begin
      index_q <= index_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    beat_hist_q <= {beat_hist_q[(WR_LAT-1)*(13+PK_POW_W)-1:0], index_q, beat_pow};
  end

  wire  [        12:0] wr_index = beat_hist_q[WR_LAT*(13+PK_POW_W)-1-:13];
  wire  [PK_POW_W-1:0] wr_pow = beat_hist_q[(WR_LAT-1)*(13+PK_POW_W)+PK_POW_W-1-:PK_POW_W];

  // bank write port, named from pk_ing
  wire                 wr_en = u_ing.ing_tok_wr_s4;
  wire                 wr_bank = u_ing.ing_tok_bank_s4;
  wire  [  ADDR_W-1:0] wr_addr = u_ing.ing_tok_cell_s4;
  wire  [PK_POW_W-1:0] wr_data = u_ing.ing_sum_s4;

  // Bank owned by the detector, from the descriptor at the take
  logic                ing_desc_bank_own_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_desc_bank_own_q <= 1'b0;
    end else if (win_take) begin
      ing_desc_bank_own_q <= ing_desc_bank;
    end
  end

  // ---------------------------------------------------------------------------
  // Symbolic cell of one bank
  // ---------------------------------------------------------------------------
  logic sym_bank_q;
  logic [ADDR_W-1:0] sym_cell_q;
  logic sym_written_q;
  logic [PK_POW_W-1:0] sym_value_q;
  logic [1:0] sym_state_q;
  logic sym_rd_q;
  logic sym_rd2_q;
  logic sym_exp_written_q;
  logic [PK_POW_W-1:0] sym_exp_value_q;

  wire [1:0] sym_state = sym_bank_q ? state1 : state0;
  wire sym_claimed = (sym_state == PK_BANK_INTEGRATING) && (sym_state_q != PK_BANK_INTEGRATING);
  wire sym_write = wr_en && wr_bank == sym_bank_q && wr_addr == sym_cell_q;
  wire [PK_POW_W:0] sym_sum = {1'b0, sym_written_q ? sym_value_q : {PK_POW_W{1'b0}}} +
      {1'b0, wr_pow};
  wire [PK_POW_W-1:0] sym_expect = sym_sum[PK_POW_W] ? POW_MAX : sym_sum[PK_POW_W-1:0];
  wire sym_det_read = win_rd_en && win_rd_addr == sym_cell_q && (det_own_q || win_take) &&
      ing_desc_bank_own_q == sym_bank_q;

  // chosen in the reset cycle and held
  always_ff @(posedge clk) begin
    if (init_q) begin
      sym_bank_q <= sym_bank_in;
      sym_cell_q <= sym_cell_in;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_written_q     <= 1'b0;
      sym_value_q       <= '0;
      sym_state_q       <= PK_BANK_FREE;
      sym_rd_q          <= 1'b0;
      sym_rd2_q         <= 1'b0;
      sym_exp_written_q <= 1'b0;
      sym_exp_value_q   <= '0;
    end else begin
      sym_state_q <= sym_state;
      if (sym_write) begin
        sym_written_q <= 1'b1;
        sym_value_q   <= wr_data;
      end else if (sym_claimed) begin
        sym_written_q <= 1'b0;
      end
      sym_rd_q  <= win_take ? (win_rd_en && win_rd_addr == sym_cell_q && ing_desc_bank == sym_bank_q)
                            : sym_det_read;
      sym_rd2_q <= sym_rd_q;
      if (sym_rd_q) begin
        sym_exp_written_q <= sym_written_q;
        sym_exp_value_q   <= sym_value_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Ownership properties as one term, for the data proof
  // ---------------------------------------------------------------------------
  wire ownership_ok =
      !(state0 == PK_BANK_INTEGRATING && state1 == PK_BANK_INTEGRATING) &&
      !(state0 == PK_BANK_DETECTING && state1 == PK_BANK_DETECTING) &&
      ((state0 == PK_BANK_DETECTING || state1 == PK_BANK_DETECTING) == det_own_q) &&
      (!wr_en || ((wr_bank ? state1 : state0) == PK_BANK_INTEGRATING &&
                  13'(wr_addr) == wr_index && wr_index < BUF_DEPTH)) &&
      (ing_desc_valid == (state0 == PK_BANK_READY || state1 == PK_BANK_READY)) &&
      (!ing_desc_valid || (ing_desc_bank ? state1 : state0) == PK_BANK_READY) &&
      (!det_own_q || (ing_desc_bank_own_q ? state1 : state0) == PK_BANK_DETECTING);

  // ---------------------------------------------------------------------------
  // Invariants of the symbolic cell for induction
  // ---------------------------------------------------------------------------
  // The cell is written exactly when it lies below its bank's written-length
  // mark, and the RAM word and the read registers hold its value.
  wire [ADDR_W:0] sym_mark = sym_bank_q ? u_ing.u_bank.g_bank[1].bank_mark_q :
      u_ing.u_bank.g_bank[0].bank_mark_q;
  wire [PK_POW_W-1:0] sym_ram = sym_bank_q ?
      u_ing.u_bank.g_bank[1].u_ram.g_model.u_model.ram_mem[sym_cell_q] :
      u_ing.u_bank.g_bank[0].u_ram.g_model.u_model.ram_mem[sym_cell_q];
  wire [PK_POW_W-1:0] sym_ram_out = sym_bank_q ?
      u_ing.u_bank.g_bank[1].u_ram.g_model.u_model.ram_rdata_q :
      u_ing.u_bank.g_bank[0].u_ram.g_model.u_model.ram_rdata_q;

  wire sym_claim_fly = (u_ing.ing_tok_claim_s1 && u_ing.ing_claim_bank_s1 == sym_bank_q) ||
      (u_ing.ing_tok_claim_s2 && u_ing.ing_claim_bank_s2 == sym_bank_q) ||
      (u_ing.ing_tok_claim_s3 && u_ing.ing_claim_bank_s3 == sym_bank_q) ||
      (u_ing.ing_tok_claim_s4 && u_ing.ing_claim_bank_s4 == sym_bank_q);

  // Writes of the symbolic bank in flight, oldest first, then the next cell
  // of its open sweep. Each is one past the one before it or restarts at
  // cell 0, and the oldest never lies past the mark, so the written cells
  // always form a prefix.
  localparam CHAIN = 5;

  logic [CHAIN-1:0] chain_valid;
  logic [ADDR_W-1:0] chain_cell[CHAIN];
  logic chain_ok;

  always_comb begin
    logic seen;
    logic [ADDR_W-1:0] last;
    chain_valid = {
      u_ing.ing_in_state_q == 2'd1 && u_ing.ing_grp_open_q && u_ing.ing_grp_bank_q == sym_bank_q,
      u_ing.ing_tok_wr_s1 && u_ing.ing_tok_bank_s1 == sym_bank_q,
      u_ing.ing_tok_wr_s2 && u_ing.ing_tok_bank_s2 == sym_bank_q,
      u_ing.ing_tok_wr_s3 && u_ing.ing_tok_bank_s3 == sym_bank_q,
      u_ing.ing_tok_wr_s4 && u_ing.ing_tok_bank_s4 == sym_bank_q
    };
    chain_cell[0] = u_ing.ing_tok_cell_s4;
    chain_cell[1] = u_ing.ing_tok_cell_s3;
    chain_cell[2] = u_ing.ing_tok_cell_s2;
    chain_cell[3] = u_ing.ing_tok_cell_s1;
    chain_cell[4] = u_ing.ing_cell_q[ADDR_W-1:0];
    chain_ok = 1'b1;
    seen = 1'b0;
    last = '0;
    for (int k = 0; k < CHAIN; k++) begin
      if (chain_valid[k]) begin
        if (!seen) chain_ok = chain_ok && ({1'b0, chain_cell[k]} <= sym_mark);
        else chain_ok = chain_ok && (chain_cell[k] == last + 1'b1 || chain_cell[k] == '0);
        seen = 1'b1;
        last = chain_cell[k];
      end
    end
    if (chain_valid[4]) chain_ok = chain_ok && u_ing.ing_cell_q < BUF_DEPTH;
  end

  always_ff @(posedge clk) begin
    if (rst_n && PART == 1) begin
      i_cell_range :
      assert (u_ing.ing_cell_last_q < BUF_DEPTH &&
              (u_ing.ing_in_state_q != 2'd1 ||
               (u_ing.ing_grp_open_q && u_ing.ing_cell_q <= u_ing.ing_cell_last_q)));
      if (sym_state == PK_BANK_INTEGRATING || sym_state == PK_BANK_FREE)
        i_sym_chain : assert (chain_ok);
      if (sym_written_q) i_sym_ram : assert (sym_ram == sym_value_q);
      if (sym_state != PK_BANK_FREE && !sym_claimed)
        i_sym_mark : assert (sym_written_q == ({1'b0, sym_cell_q} < sym_mark));
      if (sym_claim_fly) i_claim_mark : assert (sym_mark == '0 && sym_state == PK_BANK_FREE);
      if (u_ing.ing_grp_open_q && u_ing.ing_grp_bank_q == sym_bank_q)
        i_group_bank : assert (sym_state == PK_BANK_INTEGRATING || sym_claim_fly);
      if (sym_rd_q) begin
        i_sym_read :
        assert (u_ing.u_bank.ing_det_valid_s1 == sym_written_q &&
                (!sym_written_q || (u_ing.u_bank.ing_det_bank_s1 == sym_bank_q && sym_ram_out == sym_value_q)));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // PART selects bank ownership and hand-over (0) or the integrated data (1).
  always_ff @(posedge clk) begin
    if (rst_n && PART == 0) begin
      // bank ownership is exclusive
      a_one_integrating :
      assert (!(state0 == PK_BANK_INTEGRATING && state1 == PK_BANK_INTEGRATING));
      a_one_detecting : assert (!(state0 == PK_BANK_DETECTING && state1 == PK_BANK_DETECTING));
      a_detecting_owned :
      assert ((state0 == PK_BANK_DETECTING || state1 == PK_BANK_DETECTING) == det_own_q);
      if (wr_en) begin
        a_write_integrating : assert ((wr_bank ? state1 : state0) == PK_BANK_INTEGRATING);
        a_write_cell : assert (13'(wr_addr) == wr_index && wr_index < BUF_DEPTH);
      end

      // hand-over of a ready group
      a_desc_ready :
      assert (ing_desc_valid == (state0 == PK_BANK_READY || state1 == PK_BANK_READY));
      if (ing_desc_valid) a_desc_bank : assert ((ing_desc_bank ? state1 : state0) == PK_BANK_READY);
      if (det_own_q) begin
        a_take_detecting : assert ((ing_desc_bank_own_q ? state1 : state0) == PK_BANK_DETECTING);
      end

      // overrun only when no bank can be claimed
      if (ing_evt_overrun) a_overrun_busy : assert (!ing_banks_free);
    end
    if (rst_n && PART == 1) begin
      // The ownership proof holds for every cycle, so it is assumed here.
      p_ownership : assume (ownership_ok);

      // integration of the symbolic cell, and the detector reading it back
      if (sym_write) a_integrate : assert (wr_data == sym_expect);
      if (sym_rd2_q) begin
        a_read_back : assert (ing_rd_data == (sym_exp_written_q ? sym_exp_value_q : '0));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_read_back : cover (sym_rd2_q && sym_exp_written_q);
      c_second_sweep : cover (sym_write && sym_written_q);
      c_write : cover (wr_en);
      c_sym_write : cover (sym_write);
      c_sym_read : cover (sym_rd_q);
      c_both_busy : cover (state0 == PK_BANK_DETECTING && state1 == PK_BANK_INTEGRATING);
      c_full_sweep : cover (wr_en && 32'(wr_addr) == BUF_DEPTH - 1);
      c_saturate : cover (sym_write && sym_sum[PK_POW_W]);
      c_last_read_back : cover (sym_rd2_q && sym_exp_written_q && 32'(sym_cell_q) == BUF_DEPTH - 1);
    end
  end

endmodule
