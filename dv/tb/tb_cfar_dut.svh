// =============================================================================
// tb_cfar_dut.svh : pk_cfar and its port signals
// =============================================================================
// The including module has clk, rst_n and timebase, and the parameters
// WIN_MAX and BUF_DEPTH.

  logic        s_axis_tvalid;
  logic        s_axis_tready;
  logic [47:0] s_axis_tdata;
  logic        s_axis_tuser;
  logic        s_axis_tlast;
  logic        trig;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        dec_valid;
  logic        dec_hit;
  logic [11:0] dec_range;
  logic [15:0] dec_level;
  logic [15:0] dec_threshold;
  logic [ 5:0] dec_depth;
  logic        dec_first;
  logic        dec_last;
  logic [15:0] dec_seq;
  logic        tap_valid;
  logic [11:0] tap_range;
  logic [15:0] tap_level;
  logic        tap_first;
  logic        tap_last;
  logic [12:0] tap_len;
  logic [ 4:0] tap_m;
  logic [15:0] tap_azim;
  logic [15:0] tap_seq;
  logic        tap_short;
  logic        tap_lost;
  logic        map_valid;
  logic [15:0] map_threshold;
  logic        m_axis_tvalid;
  logic        m_axis_tready;
  logic [63:0] m_axis_tdata;
  logic        m_axis_tlast;
  logic        irq;
  logic        beat_trig;
  logic        trig_pulse;

  assign trig  = trig_pulse | (beat_trig & s_axis_tvalid & s_axis_tready);
  assign pprot = 3'b000;

  // A netlist has no parameters, so the gate-level build takes the defaults.
`ifdef PK_GATE
  pk_cfar dut (
`else
  pk_cfar #(
      .WIN_MAX  (WIN_MAX),
      .BUF_DEPTH(BUF_DEPTH)
  ) dut (
`endif
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tlast (s_axis_tlast),
      .trig         (trig),
      .timebase     (timebase),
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
      .dec_valid    (dec_valid),
      .dec_hit      (dec_hit),
      .dec_range    (dec_range),
      .dec_level    (dec_level),
      .dec_threshold(dec_threshold),
      .dec_depth    (dec_depth),
      .dec_first    (dec_first),
      .dec_last     (dec_last),
      .dec_seq      (dec_seq),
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
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast),
      .irq          (irq)
  );

`ifndef PK_GATE
  // The reset synchronizer's stages start unknown in silicon, and the block
  // is undefined until two edges with rst_n low have passed. They start at 0
  // here, as after those edges, so that the bound checkers see the block in
  // reset from the first edge. Every other register keeps its start state.
  initial dut.u_rst_sync.rst_sync_q = '0;
`endif
