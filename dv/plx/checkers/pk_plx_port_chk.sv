// =============================================================================
// pk_plx_port_chk.sv : port protocol assertions for pk_plx
// =============================================================================

module pk_plx_port_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        s_axis_tvalid,
    input logic        s_axis_tready,
    input logic [63:0] s_axis_tdata,
    input logic        s_axis_tlast,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic [ 2:0] pprot,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr,
    input logic        m_axis_tvalid,
    input logic        m_axis_tready,
    input logic [63:0] m_axis_tdata,
    input logic        m_axis_tlast,
    input logic        irq
);

  localparam int PLOT_MAX = 256;
  `include "pk_plx_defs.vh"

  localparam int READY_LAG = 2;

  default clocking port_cb @(posedge clk);
  endclocking

  // ---------------------------------------------------------------------------
  // Tracking state
  // ---------------------------------------------------------------------------
  logic [2:0] out_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_beat <= '0;
    end else if (m_axis_tvalid && m_axis_tready) begin
      out_beat <= (out_beat == 3'(PLX_OUT_BEATS - 1)) ? '0 : out_beat + 3'd1;
    end
  end

  // The first edge of the run is skipped. A random initial state can start an
  // internal reset net already low, so the asynchronous reset gets no falling
  // edge in simulation and the outputs clear only at the first clock edge.
  logic clock_seen = 1'b0;

  always_ff @(posedge clk) clock_seen <= 1'b1;

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  // The block is in reset in each cycle that comes two cycles after one in
  // which rst_n is low.
  logic [1:0] rst_seen = 2'b11;

  always_ff @(posedge clk) rst_seen <= {rst_seen[0], rst_n};

  a_reset_quiet :
  assert property (!rst_seen[1] && clock_seen |-> !s_axis_tready && !m_axis_tvalid && !pready && !irq)
  else $error("port: output high during reset (s_axis_tready %b m_axis_tvalid %b pready %b irq %b)",
               s_axis_tready, m_axis_tvalid, pready, irq);

  a_reset_release :
  assert property (disable iff (!rst_n) clock_seen && $rose(rst_n) |->
      !pready && !s_axis_tready ##1 !pready && !s_axis_tready ##1 pready && s_axis_tready)
  else $error("port: pready and s_axis_tready not raised together %0d cycles after reset", READY_LAG);

  a_ctrl_known :
  assert property (rst_n |-> !$isunknown({s_axis_tready, m_axis_tvalid, pready, irq}))
  else $error("port: control output unknown");

  // ---------------------------------------------------------------------------
  // Record input
  // ---------------------------------------------------------------------------
  a_in_hold :
  assert property (disable iff (!rst_n) s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid)
  else $error("port: s_axis_tvalid withdrawn before acceptance");

  a_in_stable :
  assert property (disable iff (!rst_n) s_axis_tvalid && !s_axis_tready |=>
      $stable(s_axis_tdata) && $stable(s_axis_tlast))
  else $error("port: s_axis payload changed while stalled");

  // ---------------------------------------------------------------------------
  // Plot output
  // ---------------------------------------------------------------------------
  a_out_hold :
  assert property (disable iff (!rst_n) m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid)
  else $error("port: m_axis_tvalid withdrawn before acceptance");

  a_out_stable :
  assert property (disable iff (!rst_n) m_axis_tvalid && !m_axis_tready |=>
      $stable(m_axis_tdata) && $stable(m_axis_tlast))
  else $error("port: m_axis payload changed while stalled");

  a_out_last :
  assert property (disable iff (!rst_n) m_axis_tvalid |->
      m_axis_tlast == (out_beat == 3'(PLX_OUT_BEATS - 1)))
  else $error("port: m_axis_tlast %b on beat %0d of a record", m_axis_tlast, out_beat);

  a_out_unbroken :
  assert property (disable iff (!rst_n) m_axis_tvalid && m_axis_tready && !m_axis_tlast |=> m_axis_tvalid)
  else $error("port: plot record broken off after beat %0d", out_beat);

  a_out_type :
  assert property (disable iff (!rst_n) m_axis_tvalid && out_beat == '0 |->
      m_axis_tdata[PLX_P0_TYPE_LSB+:PLX_TYPE_W] == PLX_TYPE_PLOT)
  else $error("port: plot record type %0h", m_axis_tdata[PLX_P0_TYPE_LSB+:PLX_TYPE_W]);

  a_out_known :
  assert property (disable iff (!rst_n) m_axis_tvalid |-> !$isunknown({m_axis_tdata, m_axis_tlast}))
  else $error("port: m_axis payload unknown");

  // ---------------------------------------------------------------------------
  // APB
  // ---------------------------------------------------------------------------
  a_apb_enable_sel :
  assert property (disable iff (!rst_n) penable |-> psel)
  else $error("port: penable without psel");

  a_apb_setup :
  assert property (disable iff (!rst_n) psel && !penable |=> psel && penable &&
      $stable(paddr) && $stable(pwrite) && $stable(pwdata) && $stable(pstrb) && $stable(pprot))
  else $error("port: APB setup not followed by its access phase");

  a_apb_wait :
  assert property (disable iff (!rst_n) psel && penable && !pready |=> psel && penable &&
      $stable(paddr) && $stable(pwrite) && $stable(pwdata) && $stable(pstrb) && $stable(pprot))
  else $error("port: APB access changed during wait");

  a_apb_end :
  assert property (disable iff (!rst_n) psel && penable && pready |=> !penable)
  else $error("port: penable held after a completed access");

  // no wait states once the port is out of reset
  a_apb_ready_held :
  assert property (disable iff (!rst_n) pready |=> pready)
  else $error("port: pready dropped outside reset");

  a_apb_known :
  assert property (disable iff (!rst_n) psel && penable && pready |-> !$isunknown(
      {prdata, pslverr}
  ))
  else $error("port: APB read data or pslverr unknown");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_in_stall :
  cover property (s_axis_tvalid && !s_axis_tready && rst_n);
  c_out_stall :
  cover property (m_axis_tvalid && !m_axis_tready && rst_n);
  c_out_record :
  cover property (m_axis_tvalid && m_axis_tready && m_axis_tlast && rst_n);
  c_apb_error :
  cover property (psel && penable && pready && pslverr);
  c_irq :
  cover property (irq);

endmodule

bind pk_plx pk_plx_port_chk u_plx_port_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tdata (s_axis_tdata),
    .s_axis_tlast (s_axis_tlast),
    .psel         (psel),
    .penable      (penable),
    .pwrite       (pwrite),
    .paddr        (paddr),
    .pwdata       (pwdata),
    .pstrb        (pstrb),
    .pprot        (pprot),
    .prdata       (prdata),
    .pready       (pready),
    .pslverr      (pslverr),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tlast (m_axis_tlast),
    .irq          (irq)
);
