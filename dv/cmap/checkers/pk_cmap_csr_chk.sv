// =============================================================================
// pk_cmap_csr_chk.sv : clutter map register assertions
// =============================================================================

module pk_cmap_csr_chk (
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
    input logic        apb_wr,
    input logic        csr_enable,
    input logic        csr_clear,
    input logic [31:0] csr_base,
    input logic [ 2:0] csr_rs,
    input logic [ 3:0] csr_ab,
    input logic [ 2:0] csr_k,
    input logic [ 7:0] csr_learn,
    input logic [15:0] csr_offset,
    input logic [ 3:0] csr_axcache,
    input logic [ 2:0] csr_axprot,
    input logic [ 3:0] irq_status,
    input logic [ 3:0] irq_enable,
    input logic [ 3:0] irq_evt,
    input logic        irq
);

  default clocking csr_cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // APB slave rules
  // ---------------------------------------------------------------------------
  a_apb_ready :
  assert property (pready)
  else $error("pready low out of reset");

  a_apb_err_access :
  assert property (pslverr |-> psel && penable && pready)
  else $error("pslverr outside the access phase");

  a_apb_err_no_write :
  assert property (apb_wr |-> !pslverr)
  else $error("refused write took effect");

  a_apb_refused_stable :
  assert property (psel && penable && pwrite && pslverr |=> $stable(
      {csr_enable, csr_base, csr_rs, csr_ab, csr_k, csr_learn, csr_offset, csr_axcache,
       csr_axprot, irq_enable}
  ))
  else $error("refused write changed a register");

  // A random initial state gets no reset edge, so the first edge is skipped.
  logic chk_edge_seen = 1'b0;
  always @(posedge clk) chk_edge_seen <= 1'b1;

  a_apb_reset :
  assert property (@(posedge clk) disable iff (1'b0)
                   chk_edge_seen && !rst_n |-> !pready && !irq && !csr_clear && !csr_enable)
  else $error("pready, irq, CLEAR or ENABLE high in reset");

  // ---------------------------------------------------------------------------
  // Configuration stays legal
  // ---------------------------------------------------------------------------
  a_cfg_legal :
  assert property (csr_rs <= 3'd4 && csr_ab >= 4'd4 && csr_ab <= 4'd10 && csr_learn != 0 &&
                   csr_base[11:0] == 12'd0 &&
                   {1'b0, csr_base[31:12]} + (21'd1 << (csr_ab - 4'd1)) <= 21'h10_0000 &&
                   (csr_axcache[1] || csr_axcache[3:2] == 2'b00))
  else $error("configuration register holds an illegal value");

  // ---------------------------------------------------------------------------
  // CLEAR and the interrupt
  // ---------------------------------------------------------------------------
  a_clear_pulse :
  assert property (csr_clear |=> !csr_clear)
  else $error("CLEAR pulse longer than one cycle");

  a_irq_set_wins :
  assert property (|irq_evt |=> (irq_status & $past(irq_evt)) == $past(irq_evt))
  else $error("interrupt event lost");

  a_irq_line :
  assert property (irq == |(irq_status & irq_enable))
  else $error("irq differs from IRQ_STATUS and IRQ_ENABLE");

endmodule

bind pk_cmap_csr pk_cmap_csr_chk u_pk_cmap_csr_chk (.*);
