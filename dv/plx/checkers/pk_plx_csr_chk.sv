// =============================================================================
// pk_plx_csr_chk.sv : plot extractor register assertions
// =============================================================================

module pk_plx_csr_chk (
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
    input logic        wr_flush,
    input logic        csr_enable,
    input logic        csr_flush_req,
    input logic [ 7:0] csr_ext_r,
    input logic [ 7:0] csr_ext_az,
    input logic [ 7:0] csr_min_cells,
    input logic [ 4:0] csr_min_sweeps,
    input logic        asc_flush_done,
    input logic [ 4:0] irq_status,
    input logic [ 4:0] irq_enable,
    input logic        irq
);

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

  a_apb_err_no_write :
  assert property (apb_wr |-> !pslverr)
  else $error("refused write took effect");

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
  // Configuration stays legal
  // ---------------------------------------------------------------------------
  a_cfg_legal :
  assert property (csr_ext_r != 0 && csr_ext_az != 0 && csr_min_cells != 0 &&
                   csr_min_sweeps != 0 && csr_min_sweeps <= 5'd16)
  else $error("configuration register holds an illegal value");

  // ---------------------------------------------------------------------------
  // FLUSH
  // ---------------------------------------------------------------------------
  a_flush_held :
  assert property (csr_flush_req && !asc_flush_done |=> csr_flush_req)
  else $error("FLUSH cleared before its flush ended");

  a_flush_cleared :
  assert property (asc_flush_done && !wr_flush |=> !csr_flush_req)
  else $error("FLUSH still pending after its flush ended");

  a_flush_rerequest :
  assert property (asc_flush_done && wr_flush |=> csr_flush_req)
  else $error("FLUSH written as a flush ended was lost");

  // ---------------------------------------------------------------------------
  // Interrupt
  // ---------------------------------------------------------------------------
  a_irq_level :
  assert property (irq == |(irq_status & irq_enable))
  else $error("irq disagrees with IRQ_STATUS and IRQ_ENABLE");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_apb_error :
  cover property (pslverr);
  c_flush_request :
  cover property ($rose(csr_flush_req));
  c_flush_rerequest :
  cover property (asc_flush_done && wr_flush);
  c_irq :
  cover property ($rose(irq));
  c_enable :
  cover property ($rose(csr_enable));

  // ---------------------------------------------------------------------------
  // STATUS.FLUSHING
  // ---------------------------------------------------------------------------
  // A due flush shows from the cycle no sweep is in progress until it ends,
  // so STATUS never reads idle between the pass before it and its start.
  a_flushing_due :
  assert property (csr_flush_req || pk_plx_csr.in_flush ||
                   (!csr_enable && pk_plx_csr.in_enabled && !pk_plx_csr.in_sweep) |->
                   pk_plx_csr.status_flushing)
  else $error("FLUSHING low while a flush is due and no sweep is in progress");

endmodule

bind pk_plx_csr pk_plx_csr_chk u_pk_plx_csr_chk (.*);
