// =============================================================================
// pk_csr_chk.sv : APB and commit state assertions
// =============================================================================

module pk_csr_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic        pready,
    input logic        pslverr,
    input logic        irq,
    input logic [ 6:0] irq_status,
    input logic [ 6:0] irq_enable,
    input logic [ 1:0] commit_state,
    input logic        csr_ing_tag,
    input logic        ing_group_start,
    input logic        ing_tag_drop,
    input logic        ing_desc_tag,
    input logic        win_take,
    input logic        commit_copy,
    input logic        win_idle,
    input logic        ing_banks_free
);

  localparam logic [1:0] IDLE = 2'd0;
  localparam logic [1:0] PENDING = 2'd1;
  localparam logic [1:0] TAGGED = 2'd2;

  default clocking csr_cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // APB slave rules
  // ---------------------------------------------------------------------------
  a_apb_ready :
  assert property ($past(rst_n) |-> pready)
  else $error("pready low out of reset");

  a_apb_err_access :
  assert property (pslverr |-> psel && penable && pready)
  else $error("pslverr outside the access phase");

  // A random initial state gets no reset edge in simulation, so the outputs
  // clear only at the first clock edge, which is skipped.
  reg chk_edge_seen = 1'b0;
  always @(posedge clk) chk_edge_seen <= 1'b1;

  a_apb_reset :
  assert property (@(posedge clk) disable iff (1'b0) chk_edge_seen && !rst_n |-> !pready && !irq)
  else $error("pready or irq high in reset");

  // Host rules the registers rely on
  a_apb_setup_access :
  assume property (psel && !penable |=> psel && penable)
  else $error("setup phase not followed by an access phase");

  a_apb_stable :
  assume property (psel && !penable |=> $stable({pwrite, paddr, pwdata, pstrb}))
  else $error("APB request changed between setup and access");

  // ---------------------------------------------------------------------------
  // Commit state
  // ---------------------------------------------------------------------------
  a_commit_legal :
  assert property (commit_state inside {IDLE, PENDING, TAGGED})
  else $error("illegal commit state %0d", commit_state);

  a_commit_tag_pending :
  assert property (csr_ing_tag == (commit_state == PENDING))
  else $error("commit tag offered outside PENDING");

  a_commit_take_tagged :
  assert property (win_take && ing_desc_tag |-> commit_state == TAGGED)
  else $error("tagged sweep started with no tagged commit");

  a_commit_drop_tagged :
  assert property (ing_tag_drop |-> commit_state == TAGGED)
  else $error("tag dropped with no tagged group");

  a_commit_drop_start :
  assert property (!(ing_tag_drop && ing_group_start))
  else $error("tag drop and group start in one cycle");

  a_commit_copy_safe :
  assert property (commit_copy && commit_state == IDLE |-> win_idle && ing_banks_free && !ing_group_start)
  else $error("immediate commit while the detector or ingest was busy");

  // ---------------------------------------------------------------------------
  // Interrupt
  // ---------------------------------------------------------------------------
  a_irq_level :
  assert property (irq == |(irq_status & irq_enable))
  else $error("irq disagrees with IRQ_STATUS and IRQ_ENABLE");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_commit_immediate :
  cover property (commit_copy && commit_state == IDLE);
  c_commit_tagged :
  cover property (commit_copy && commit_state == TAGGED);
  c_commit_dropped :
  cover property (commit_state == TAGGED && ing_tag_drop);
  c_apb_error :
  cover property (pslverr);

endmodule

bind pk_csr pk_csr_chk u_pk_csr_chk (.*);
