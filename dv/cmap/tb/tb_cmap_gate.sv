// =============================================================================
// tb_cmap_gate.sv : pk_cmap netlist beside its RTL probe copy
// =============================================================================

// The netlist no longer holds the group and visit probes that the checker
// replays, so an RTL copy runs on the same inputs and supplies them. The
// netlist drives every output, and each must match the copy.
module tb_cmap_gate (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        tap_valid,
    input  logic [11:0] tap_range,
    input  logic [15:0] tap_level,
    input  logic        tap_first,
    input  logic        tap_last,
    input  logic [12:0] tap_len,
    input  logic [ 4:0] tap_m,
    input  logic [15:0] tap_azim,
    input  logic [15:0] tap_seq,
    input  logic        tap_short,
    input  logic        tap_lost,
    output logic        map_valid,
    output logic [15:0] map_threshold,
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [11:0] paddr,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,
    output logic        irq,
    output logic [31:0] m_axi_awaddr,
    output logic [ 7:0] m_axi_awlen,
    output logic [ 2:0] m_axi_awsize,
    output logic [ 1:0] m_axi_awburst,
    output logic [ 3:0] m_axi_awcache,
    output logic [ 2:0] m_axi_awprot,
    output logic        m_axi_awvalid,
    input  logic        m_axi_awready,
    output logic [63:0] m_axi_wdata,
    output logic [ 7:0] m_axi_wstrb,
    output logic        m_axi_wlast,
    output logic        m_axi_wvalid,
    input  logic        m_axi_wready,
    input  logic [ 1:0] m_axi_bresp,
    input  logic        m_axi_bvalid,
    output logic        m_axi_bready,
    output logic [31:0] m_axi_araddr,
    output logic [ 7:0] m_axi_arlen,
    output logic [ 2:0] m_axi_arsize,
    output logic [ 1:0] m_axi_arburst,
    output logic [ 3:0] m_axi_arcache,
    output logic [ 2:0] m_axi_arprot,
    output logic        m_axi_arvalid,
    input  logic        m_axi_arready,
    input  logic [63:0] m_axi_rdata,
    input  logic [ 1:0] m_axi_rresp,
    input  logic        m_axi_rlast,
    input  logic        m_axi_rvalid,
    output logic        m_axi_rready
);

  `include "pk_cmap_link.vh"
  `include "pk_cmap_defs.vh"

  // ===========================================================================
  // Netlist
  // ===========================================================================
  pk_cmap_net u_net (
      .clk          (clk),
      .rst_n        (rst_n),
      .tap_valid    (tap_valid),
      .tap_range    (tap_range),
      .tap_level    (tap_level),
      .tap_first    (tap_first),
      .tap_last     (tap_last),
      .tap_len      (tap_len),
      .tap_m        (tap_m),
      .tap_azim     (tap_azim),
      .tap_seq      (tap_seq),
      .tap_short    (tap_short),
      .tap_lost     (tap_lost),
      .map_valid    (map_valid),
      .map_threshold(map_threshold),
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
      .irq          (irq),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

  // ===========================================================================
  // RTL probe copy
  // ===========================================================================
  logic        ref_map_valid;
  logic [15:0] ref_map_threshold;
  logic [31:0] ref_prdata;
  logic        ref_pready;
  logic        ref_pslverr;
  logic        ref_irq;
  logic [31:0] ref_awaddr;
  logic [ 7:0] ref_awlen;
  logic [ 2:0] ref_awsize;
  logic [ 1:0] ref_awburst;
  logic [ 3:0] ref_awcache;
  logic [ 2:0] ref_awprot;
  logic        ref_awvalid;
  logic [63:0] ref_wdata;
  logic [ 7:0] ref_wstrb;
  logic        ref_wlast;
  logic        ref_wvalid;
  logic        ref_bready;
  logic [31:0] ref_araddr;
  logic [ 7:0] ref_arlen;
  logic [ 2:0] ref_arsize;
  logic [ 1:0] ref_arburst;
  logic [ 3:0] ref_arcache;
  logic [ 2:0] ref_arprot;
  logic        ref_arvalid;
  logic        ref_rready;

  pk_cmap u_rtl (
      .clk          (clk),
      .rst_n        (rst_n),
      .tap_valid    (tap_valid),
      .tap_range    (tap_range),
      .tap_level    (tap_level),
      .tap_first    (tap_first),
      .tap_last     (tap_last),
      .tap_len      (tap_len),
      .tap_m        (tap_m),
      .tap_azim     (tap_azim),
      .tap_seq      (tap_seq),
      .tap_short    (tap_short),
      .tap_lost     (tap_lost),
      .map_valid    (ref_map_valid),
      .map_threshold(ref_map_threshold),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (ref_prdata),
      .pready       (ref_pready),
      .pslverr      (ref_pslverr),
      .irq          (ref_irq),
      .m_axi_awaddr (ref_awaddr),
      .m_axi_awlen  (ref_awlen),
      .m_axi_awsize (ref_awsize),
      .m_axi_awburst(ref_awburst),
      .m_axi_awcache(ref_awcache),
      .m_axi_awprot (ref_awprot),
      .m_axi_awvalid(ref_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (ref_wdata),
      .m_axi_wstrb  (ref_wstrb),
      .m_axi_wlast  (ref_wlast),
      .m_axi_wvalid (ref_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (ref_bready),
      .m_axi_araddr (ref_araddr),
      .m_axi_arlen  (ref_arlen),
      .m_axi_arsize (ref_arsize),
      .m_axi_arburst(ref_arburst),
      .m_axi_arcache(ref_arcache),
      .m_axi_arprot (ref_arprot),
      .m_axi_arvalid(ref_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (ref_rready)
  );

  // Probes, under the names that the lane logs
  wire                     grp_event = u_rtl.grp_event;
  wire [PK_CMAP_SEQ_W-1:0] grp_seq = u_rtl.grp_seq;
  wire [   CMAP_BIN_W-1:0] grp_bin = u_rtl.grp_bin;
  wire                     grp_mapped = u_rtl.grp_mapped;
  wire                     grp_valid = u_rtl.grp_valid;
  wire                     grp_accumulated = u_rtl.grp_accumulated;
  wire                     vis_event = u_rtl.vis_event;
  wire [   CMAP_BIN_W-1:0] vis_bin = u_rtl.vis_bin;
  wire [CMAP_GROUPS_W-1:0] vis_groups = u_rtl.vis_groups;
  wire                     vis_read_err = u_rtl.vis_read_err;

  // ===========================================================================
  // Netlist outputs
  // ===========================================================================
  default clocking gate_cb @(posedge clk);
  endclocking

  // A run starts from unknown values, so the first edge is skipped.
  logic clock_seen = 1'b0;

  always_ff @(posedge clk) clock_seen <= 1'b1;

  wire [7:0] controls = {
    map_valid, pready, irq, m_axi_awvalid, m_axi_wvalid, m_axi_bready, m_axi_arvalid, m_axi_rready
  };
  wire [7:0] ref_controls = {
    ref_map_valid, ref_pready, ref_irq, ref_awvalid, ref_wvalid, ref_bready, ref_arvalid, ref_rready
  };

  a_ctrl_known :
  assert property (rst_n && clock_seen |-> !$isunknown(controls))
  else $error("gate: control output unknown after reset (%b)", controls);

  a_ctrl_match :
  assert property (rst_n && clock_seen |-> controls === ref_controls)
  else $error("gate: control outputs %b, RTL %b", controls, ref_controls);

  a_map_match :
  assert property (rst_n && clock_seen && ref_map_valid |-> map_threshold === ref_map_threshold)
  else $error("gate: map_threshold %h, RTL %h", map_threshold, ref_map_threshold);

  a_apb_match :
  assert property (rst_n && clock_seen && psel && penable && ref_pready |->
      prdata === ref_prdata && pslverr === ref_pslverr)
  else $error("gate: prdata %h pslverr %b, RTL %h %b", prdata, pslverr, ref_prdata, ref_pslverr);

  a_aw_match :
  assert property (rst_n && clock_seen && ref_awvalid |->
      {m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awcache, m_axi_awprot} ===
      {ref_awaddr, ref_awlen, ref_awsize, ref_awburst, ref_awcache, ref_awprot})
  else
    $error(
        "gate: write address %h len %0d, RTL %h %0d",
        m_axi_awaddr,
        m_axi_awlen,
        ref_awaddr,
        ref_awlen
    );

  a_w_match :
  assert property (rst_n && clock_seen && ref_wvalid |->
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast} === {ref_wdata, ref_wstrb, ref_wlast})
  else
    $error(
        "gate: write data %h last %b, RTL %h %b", m_axi_wdata, m_axi_wlast, ref_wdata, ref_wlast
    );

  a_ar_match :
  assert property (rst_n && clock_seen && ref_arvalid |->
      {m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arcache, m_axi_arprot} ===
      {ref_araddr, ref_arlen, ref_arsize, ref_arburst, ref_arcache, ref_arprot})
  else
    $error(
        "gate: read address %h len %0d, RTL %h %0d",
        m_axi_araddr,
        m_axi_arlen,
        ref_araddr,
        ref_arlen
    );

endmodule
