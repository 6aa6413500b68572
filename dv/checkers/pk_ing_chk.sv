// =============================================================================
// pk_ing_chk.sv : ingest handshake, ownership and read-back assertions
// =============================================================================

module pk_ing_chk #(
    parameter BUF_DEPTH = 4096
) (
    clk,
    rst_n,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tdata,
    s_axis_tuser,
    s_axis_tlast,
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
    ing_evt_length,
    ing_claim_bank_s0,
    ing_tok_wr_s4,
    ing_tok_bank_s4,
    ing_tok_cell_s4,
    ing_sum_s4,
    chk_ram_en,
    chk_ram_we,
    chk_ram_addr
);

  // Only the formats, flags and bank states of the shared definitions are used.
  /* verilator lint_off UNUSEDPARAM */
  `include "pk_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ADDR_W = (BUF_DEPTH > 1) ? $clog2(BUF_DEPTH) : 1;
  localparam MARK_W = ADDR_W + 1;
  localparam BANKS = 2;
  localparam STATE_W = 2;

  input wire clk;
  // disable iff samples the reset that the shadow marks take asynchronously
  /* verilator lint_off SYNCASYNCNET */
  input wire rst_n;
  /* verilator lint_on SYNCASYNCNET */
  input wire s_axis_tvalid;
  input wire s_axis_tready;
  input wire [PK_AXIS_IN_W-1:0] s_axis_tdata;
  input wire s_axis_tuser;
  input wire s_axis_tlast;
  input wire win_take;
  input wire win_release;
  input wire win_rd_en;
  input wire [ADDR_W-1:0] win_rd_addr;
  input wire ing_desc_valid;
  input wire ing_desc_bank;
  input wire [PK_LEN_W-1:0] ing_desc_len;
  input wire [PK_M_W-1:0] ing_desc_m;
  input wire [PK_TIME_W-1:0] ing_desc_time;
  input wire [PK_AZ_W-1:0] ing_desc_azim;
  input wire [PK_SEQ_W-1:0] ing_desc_seq;
  input wire [PK_FLAGS_W-1:0] ing_desc_flags;
  input wire ing_desc_tag;
  input wire [PK_POW_W-1:0] ing_rd_data;
  input wire ing_group_start;
  input wire ing_tag_drop;
  input wire ing_banks_free;
  input wire [BANKS*STATE_W-1:0] ing_bank_state;
  input wire ing_evt_group;
  input wire ing_evt_overrun;
  input wire ing_evt_proto;
  input wire ing_evt_length;
  input wire ing_claim_bank_s0;
  input wire ing_tok_wr_s4;
  input wire ing_tok_bank_s4;
  input wire [ADDR_W-1:0] ing_tok_cell_s4;
  input wire [PK_POW_W-1:0] ing_sum_s4;
  input wire [BANKS-1:0] chk_ram_en;
  input wire [BANKS-1:0] chk_ram_we;
  input wire [BANKS*ADDR_W-1:0] chk_ram_addr;

  // -------------------------------------------------------------------------
  // Bank views
  // -------------------------------------------------------------------------
  wire [STATE_W-1:0] chk_state0 = ing_bank_state[0+:STATE_W];
  wire [STATE_W-1:0] chk_state1 = ing_bank_state[STATE_W+:STATE_W];
  wire [1:0] chk_integrating = {
    chk_state1 == PK_BANK_INTEGRATING, chk_state0 == PK_BANK_INTEGRATING
  };
  wire [1:0] chk_ready = {chk_state1 == PK_BANK_READY, chk_state0 == PK_BANK_READY};
  wire [1:0] chk_detecting = {chk_state1 == PK_BANK_DETECTING, chk_state0 == PK_BANK_DETECTING};
  wire [1:0] chk_free = {chk_state1 == PK_BANK_FREE, chk_state0 == PK_BANK_FREE};

  // -------------------------------------------------------------------------
  // Shadow of the written cells and marks
  // -------------------------------------------------------------------------
  logic [PK_POW_W-1:0] chk_mem0[0:BUF_DEPTH-1];
  logic [PK_POW_W-1:0] chk_mem1[0:BUF_DEPTH-1];
  logic [MARK_W-1:0] chk_mark[0:BANKS-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_mark[0] <= '0;
      chk_mark[1] <= '0;
    end else begin
      if (ing_group_start) begin
        chk_mark[ing_claim_bank_s0] <= '0;
      end
      if (ing_tok_wr_s4 && ({1'b0, ing_tok_cell_s4} >= chk_mark[ing_tok_bank_s4])) begin
        chk_mark[ing_tok_bank_s4] <= {1'b0, ing_tok_cell_s4} + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ing_tok_wr_s4 && !ing_tok_bank_s4) begin
      chk_mem0[ing_tok_cell_s4] <= ing_sum_s4;
    end
    if (ing_tok_wr_s4 && ing_tok_bank_s4) begin
      chk_mem1[ing_tok_cell_s4] <= ing_sum_s4;
    end
  end

  // bank the detector reads in this cycle
  wire chk_det_bank = chk_detecting[1] || (!chk_detecting[0] && ing_desc_bank);
  wire chk_det_any = (|chk_detecting) || (win_take && ing_desc_valid);

  logic [PK_POW_W-1:0] chk_rd_expect;

  always_comb begin
    chk_rd_expect = '0;
    if ({1'b0, win_rd_addr} < chk_mark[chk_det_bank]) begin
      chk_rd_expect = chk_det_bank ? chk_mem1[win_rd_addr] : chk_mem0[win_rd_addr];
    end
  end

  // -------------------------------------------------------------------------
  // Input stream
  // -------------------------------------------------------------------------
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_tready)
  else $error("s_axis_tready high in reset");

  // The sampled rst_n in the antecedent keeps the edge that releases reset
  // out, because disable iff sees the new value in that time step.
  a_ready_phase_high :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && s_axis_tready |=> !s_axis_tready)
  else $error("s_axis_tready high in two cycles in a row");

  a_ready_phase_low :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && !s_axis_tready |=> s_axis_tready)
  else $error("s_axis_tready low in two cycles in a row");

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(s_axis_tvalid))
  else $error("s_axis_tvalid unknown");

  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
        s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid)
  else $error("s_axis_tvalid dropped before the beat was accepted");

  a_beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n) s_axis_tvalid && !s_axis_tready |=> $stable(
      {s_axis_tdata, s_axis_tuser, s_axis_tlast}
  ))
  else $error("beat changed while waiting for s_axis_tready");

  // -------------------------------------------------------------------------
  // Bank ownership
  // -------------------------------------------------------------------------
  function automatic logic chk_legal(input logic [1:0] from, input logic [1:0] to);
    case (from)
      PK_BANK_FREE:        chk_legal = (to == PK_BANK_FREE) || (to == PK_BANK_INTEGRATING);
      PK_BANK_INTEGRATING: chk_legal = (to != PK_BANK_DETECTING);
      PK_BANK_READY:       chk_legal = (to == PK_BANK_READY) || (to == PK_BANK_DETECTING);
      default:             chk_legal = (to == PK_BANK_DETECTING) || (to == PK_BANK_FREE);
    endcase
  endfunction

  a_bank0_transition :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 chk_legal($past(chk_state0), chk_state0))
  else $error("bank 0 moved from %0d to %0d", $past(chk_state0), chk_state0);

  a_bank1_transition :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 chk_legal($past(chk_state1), chk_state1))
  else $error("bank 1 moved from %0d to %0d", $past(chk_state1), chk_state1);

  a_one_integrating :
  assert property (@(posedge clk) disable iff (!rst_n) !(&chk_integrating))
  else $error("both banks integrating");

  a_one_detecting :
  assert property (@(posedge clk) disable iff (!rst_n) !(&chk_detecting))
  else $error("both banks detecting");

  a_take_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
        win_take |-> ing_desc_valid && !(|chk_detecting))
  else $error("win_take without a ready group or with a bank still detecting");

  a_take_moves :
  assert property (@(posedge clk) disable iff (!rst_n)
        win_take && ing_desc_valid |=>
            ing_bank_state[$past(
      ing_desc_bank
  )*STATE_W+:STATE_W] == PK_BANK_DETECTING)
  else $error("taken bank not detecting");

  a_release_detecting :
  assert property (@(posedge clk) disable iff (!rst_n) win_release |-> |chk_detecting)
  else $error("win_release without a detecting bank");

  a_ready_means_valid :
  assert property (@(posedge clk) disable iff (!rst_n) ing_desc_valid == (|chk_ready))
  else $error("ing_desc_valid does not follow the ready banks");

  a_head_ready :
  assert property (@(posedge clk) disable iff (!rst_n) ing_desc_valid |-> chk_ready[ing_desc_bank])
  else $error("descriptor points at a bank that is not ready");

  a_desc_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
        ing_desc_valid && !win_take |=> ing_desc_valid &&
            $stable(
      {ing_desc_bank, ing_desc_len, ing_desc_m, ing_desc_time,
                     ing_desc_azim, ing_desc_seq, ing_desc_flags, ing_desc_tag}
  ))
  else $error("descriptor changed before it was taken");

  a_banks_free :
  assert property (@(posedge clk) disable iff (!rst_n) ing_banks_free |-> &chk_free)
  else $error("ing_banks_free with a bank in use");

  a_group_ready :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 ing_evt_group == (|(chk_ready & ~$past(
      chk_ready
  ) & $past(
      chk_integrating
  ))))
  else $error("ing_evt_group does not match a bank becoming ready");

  // -------------------------------------------------------------------------
  // Bank ports
  // -------------------------------------------------------------------------
  a_int_write_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
        ing_tok_wr_s4 |-> chk_integrating[ing_tok_bank_s4])
  else $error("integrator write to bank %0d that is not integrating", ing_tok_bank_s4);

  a_ram0_mark :
  assert property (@(posedge clk) disable iff (!rst_n)
        chk_ram_en[0] && !chk_ram_we[0] |->
            ({1'b0, chk_ram_addr[0+:ADDR_W]} < chk_mark[0]))
  else $error("bank 0 read at or beyond its mark");

  a_ram1_mark :
  assert property (@(posedge clk) disable iff (!rst_n)
        chk_ram_en[1] && !chk_ram_we[1] |->
            ({1'b0, chk_ram_addr[ADDR_W+:ADDR_W]} < chk_mark[1]))
  else $error("bank 1 read at or beyond its mark");

  a_det_read_owner :
  assert property (@(posedge clk) disable iff (!rst_n) win_rd_en |-> chk_det_any)
  else $error("win_rd_en without a detecting bank");

  property p_read_data;
    logic [PK_POW_W-1:0] expect_data;
    @(posedge clk) disable iff (!rst_n) (win_rd_en,
    expect_data = chk_rd_expect
    ) |-> ##PK_BANK_RD_LAT(ing_rd_data == expect_data);
  endproperty

  a_read_data :
  assert property (p_read_data)
  else $error("ing_rd_data wrong or late");

  // -------------------------------------------------------------------------
  // Event pulses
  // -------------------------------------------------------------------------
  a_evt_pulses :
  assert property (@(posedge clk) disable iff (!rst_n)
        ing_evt_group || ing_evt_overrun || ing_evt_proto || ing_evt_length |=>
            !(($past(
      ing_evt_group
  ) && ing_evt_group) || ($past(
      ing_evt_overrun
  ) && ing_evt_overrun) || ($past(
      ing_evt_proto
  ) && ing_evt_proto) || ($past(
      ing_evt_length
  ) && ing_evt_length)))
  else $error("event high in two cycles in a row");

  a_start_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ing_group_start |=> !ing_group_start)
  else $error("ing_group_start high in two cycles in a row");

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        s_axis_tready,
        ing_desc_valid,
        ing_group_start,
        ing_tag_drop,
        ing_banks_free,
        ing_bank_state,
        ing_evt_group,
        ing_evt_overrun,
        ing_evt_proto,
        ing_evt_length
      }
  ))
  else $error("ingest control output unknown");

  // -------------------------------------------------------------------------
  // Cover points
  // -------------------------------------------------------------------------
  c_both_ready :
  cover property (@(posedge clk) disable iff (!rst_n) &chk_ready);

  c_overrun :
  cover property (@(posedge clk) disable iff (!rst_n) ing_evt_overrun);

  c_discard :
  cover property (@(posedge clk) disable iff (!rst_n) chk_integrating[0] ##1 chk_free[0]);

  c_read_in_take :
  cover property (@(posedge clk) disable iff (!rst_n) win_take && win_rd_en);

  c_saturated :
  cover property (@(posedge clk) disable iff (!rst_n)
        ing_desc_valid && ing_desc_flags[PK_FLAG_SATURATED]);

endmodule

bind pk_ing pk_ing_chk #(
    .BUF_DEPTH(BUF_DEPTH)
) u_pk_ing_chk (
    .*,
    .chk_ram_en  ({u_bank.g_bank[1].bank_ram_en, u_bank.g_bank[0].bank_ram_en}),
    .chk_ram_we  ({u_bank.g_bank[1].bank_ram_we, u_bank.g_bank[0].bank_ram_we}),
    .chk_ram_addr({u_bank.g_bank[1].bank_ram_addr, u_bank.g_bank[0].bank_ram_addr})
);
