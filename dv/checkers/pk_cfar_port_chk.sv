// =============================================================================
// pk_cfar_port_chk.sv : port protocol assertions for pk_cfar
// =============================================================================

module pk_cfar_port_chk #(
    parameter int WIN_MAX   = 48,
    parameter int BUF_DEPTH = 4096
) (
    input logic        clk,
    input logic        rst_n,
    input logic        s_axis_tvalid,
    input logic        s_axis_tready,
    input logic [47:0] s_axis_tdata,
    input logic        s_axis_tuser,
    input logic        s_axis_tlast,
    input logic        trig,
    input logic [63:0] timebase,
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
    input logic        dec_valid,
    input logic        dec_hit,
    input logic [11:0] dec_range,
    input logic [15:0] dec_level,
    input logic [15:0] dec_threshold,
    input logic [ 5:0] dec_depth,
    input logic        dec_first,
    input logic        dec_last,
    input logic [15:0] dec_seq,
    input logic        tap_valid,
    input logic [11:0] tap_range,
    input logic [15:0] tap_level,
    input logic        tap_first,
    input logic        tap_last,
    input logic [12:0] tap_len,
    input logic [ 4:0] tap_m,
    input logic [15:0] tap_azim,
    input logic [15:0] tap_seq,
    input logic        tap_short,
    input logic        tap_lost,
    input logic        map_valid,
    input logic [15:0] map_threshold,
    input logic        m_axis_tvalid,
    input logic        m_axis_tready,
    input logic [63:0] m_axis_tdata,
    input logic        m_axis_tlast,
    input logic        irq
);

  `include "pk_defs.vh"
  `include "pk_cmap_link.vh"

  // tap beat of a cell to its decision
  localparam int TAP_TO_DEC = PK_RANK_LAT + PK_THR_LAT + PK_RPT_LAT - PK_TAP_LAT;

  default clocking port_cb @(posedge clk);
  endclocking

  // ---------------------------------------------------------------------------
  // Tracking state
  // ---------------------------------------------------------------------------
  logic        ready_seen;
  logic [ 1:0] out_beat;
  logic        in_sweep;
  logic        seq_seen;
  logic [11:0] last_range;
  logic [15:0] last_seq;
  logic        tap_in_sweep;
  logic        tap_seen;
  logic [11:0] tap_last_range;
  logic [15:0] tap_last_seq;
  logic [12:0] tap_last_len;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_seen <= 1'b0;
      out_beat   <= 2'd0;
      in_sweep   <= 1'b0;
      seq_seen   <= 1'b0;
      last_range <= '0;
      last_seq   <= '0;
      tap_in_sweep   <= 1'b0;
      tap_seen       <= 1'b0;
      tap_last_range <= '0;
      tap_last_seq   <= '0;
      tap_last_len   <= '0;
    end else begin
      if (tap_valid) begin
        tap_in_sweep   <= !tap_last;
        tap_seen       <= 1'b1;
        tap_last_range <= tap_range;
        tap_last_seq   <= tap_seq;
        tap_last_len   <= tap_len;
      end
      if (s_axis_tready) ready_seen <= 1'b1;
      if (m_axis_tvalid && m_axis_tready) out_beat <= (out_beat == 2'd2) ? 2'd0 : out_beat + 2'd1;
      if (dec_valid) begin
        in_sweep   <= !dec_last;
        seq_seen   <= 1'b1;
        last_range <= dec_range;
        last_seq   <= dec_seq;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs during reset
  // ---------------------------------------------------------------------------
  // The first edge of the run is skipped. A random initial state can start an
  // internal reset net already low, so the asynchronous reset gets no falling
  // edge in simulation and the outputs clear only at the first clock edge.
  logic clock_seen = 1'b0;

  always_ff @(posedge clk) clock_seen <= 1'b1;

  // The block is in reset in each cycle that comes two cycles after one in
  // which rst_n is low.
  logic [1:0] rst_seen = 2'b11;

  always_ff @(posedge clk) rst_seen <= {rst_seen[0], rst_n};

  a_reset_quiet :
  assert property (!rst_seen[1] && clock_seen |-> !s_axis_tready && !m_axis_tvalid && !dec_valid && !pready && !irq && !tap_valid)
  else $error("port: output high during reset (tready %b tvalid %b dec_valid %b pready %b irq %b tap_valid %b)",
               s_axis_tready, m_axis_tvalid, dec_valid, pready, irq, tap_valid);

  a_ctrl_known :
  assert property (rst_n |-> !$isunknown({s_axis_tready, m_axis_tvalid, dec_valid, pready, irq, tap_valid}))
  else $error("port: control output unknown");

  // ---------------------------------------------------------------------------
  // Sample input stream
  // ---------------------------------------------------------------------------
  a_in_hold :
  assert property (disable iff (!rst_n) s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid)
  else $error("port: s_axis_tvalid withdrawn before acceptance");

  a_in_stable :
  assert property (disable iff (!rst_n) s_axis_tvalid && !s_axis_tready |=> $stable(
      s_axis_tdata
  ) && $stable(
      s_axis_tuser
  ) && $stable(
      s_axis_tlast
  ))
  else $error("port: s_axis payload changed while stalled");

  a_in_ready_alternate :
  assert property (disable iff (!rst_n) s_axis_tready |=> !s_axis_tready)
  else $error("port: s_axis_tready high in two consecutive cycles");

  a_in_ready_phase :
  assert property (disable iff (!rst_n) ready_seen && !s_axis_tready |=> s_axis_tready)
  else $error("port: s_axis_tready missed its phase");

  // ---------------------------------------------------------------------------
  // Report stream
  // ---------------------------------------------------------------------------
  a_out_hold :
  assert property (disable iff (!rst_n) m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid)
  else $error("port: m_axis_tvalid withdrawn before acceptance");

  a_out_stable :
  assert property (disable iff (!rst_n) m_axis_tvalid && !m_axis_tready |=> $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ))
  else $error("port: m_axis payload changed while stalled");

  a_out_last :
  assert property (disable iff (!rst_n) m_axis_tvalid |-> m_axis_tlast == (out_beat == 2'd2))
  else $error("port: m_axis_tlast not on the third beat of a record");

  a_out_type :
  assert property (disable iff (!rst_n) m_axis_tvalid && out_beat == 2'd0 |->
      m_axis_tdata[63:60] == PK_REC_TYPE_DET || m_axis_tdata[63:60] == PK_REC_TYPE_SUM)
  else $error("port: record type %0h unknown", m_axis_tdata[63:60]);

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
  assert property (disable iff (!rst_n) psel && !penable |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ) && $stable(
      pprot
  ))
  else $error("port: APB setup not followed by its access phase");

  a_apb_wait :
  assert property (disable iff (!rst_n) psel && penable && !pready |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ) && $stable(
      pprot
  ))
  else $error("port: APB access changed during wait");

  a_apb_end :
  assert property (disable iff (!rst_n) psel && penable && pready |=> !penable)
  else $error("port: penable held after a completed access");

  // no wait states once the port is out of reset
  a_apb_ready_held :
  assert property (disable iff (!rst_n) pready |=> pready)
  else $error("port: pready dropped outside reset");

  a_apb_known :
  assert property (disable iff (!rst_n) psel && penable && pready && !pwrite |-> !$isunknown(
      {prdata, pslverr}
  ))
  else $error("port: APB read data unknown");

  // ---------------------------------------------------------------------------
  // Decision port
  // ---------------------------------------------------------------------------
  a_dec_gap :
  assert property (disable iff (!rst_n) dec_valid |=> !dec_valid [* PK_SLOT - 1])
  else $error("port: decisions closer than %0d cycles", PK_SLOT);

  a_dec_slot :
  assert property (disable iff (!rst_n) dec_valid && !dec_last |-> ##PK_SLOT dec_valid)
  else $error("port: next decision of a sweep not exactly %0d cycles later", PK_SLOT);

  a_dec_first_range :
  assert property (disable iff (!rst_n) dec_valid && dec_first |-> dec_range == '0 && !in_sweep)
  else $error("port: dec_first at range %0d or inside a sweep", dec_range);

  a_dec_order :
  assert property (disable iff (!rst_n) dec_valid && !dec_first |->
      in_sweep && dec_range == last_range + 12'd1 && dec_seq == last_seq)
  else
    $error(
        "port: decision out of order (range %0d after %0d, seq %0d after %0d)",
        dec_range,
        last_range,
        dec_seq,
        last_seq
    );

  a_dec_seq_next :
  assert property (disable iff (!rst_n) dec_valid && dec_first |->
      dec_seq == (seq_seen ? last_seq + 16'd1 : 16'd0))
  else $error("port: sweep sequence %0d does not follow %0d", dec_seq, last_seq);

  a_dec_bounds :
  assert property (disable iff (!rst_n) dec_valid |-> 32'(dec_depth) <= WIN_MAX && 32'(dec_range) < BUF_DEPTH)
  else $error("port: dec_depth %0d or dec_range %0d out of range", dec_depth, dec_range);

  a_dec_known :
  assert property (disable iff (!rst_n) dec_valid |-> !$isunknown(
      {dec_hit, dec_range, dec_level, dec_threshold, dec_depth, dec_first, dec_last, dec_seq}
  ))
  else $error("port: decision fields unknown");

  // ---------------------------------------------------------------------------
  // Clutter map tap and return
  // ---------------------------------------------------------------------------
  a_tap_gap :
  assert property (disable iff (!rst_n) tap_valid |=> !tap_valid [* PK_SLOT - 1])
  else $error("port: tap beats closer than %0d cycles", PK_SLOT);

  a_tap_slot :
  assert property (disable iff (!rst_n) tap_valid && !tap_last |-> ##PK_SLOT tap_valid)
  else $error("port: next tap beat of a sweep not exactly %0d cycles later", PK_SLOT);

  a_tap_first :
  assert property (disable iff (!rst_n) tap_valid |-> tap_first == (tap_range == '0))
  else $error("port: tap_first %b at range %0d", tap_first, tap_range);

  a_tap_last :
  assert property (disable iff (!rst_n) tap_valid |-> tap_last == (13'(tap_range) == tap_len - 13'd1))
  else $error("port: tap_last %b at range %0d of %0d", tap_last, tap_range, tap_len);

  a_tap_start :
  assert property (disable iff (!rst_n) tap_valid && tap_first |-> !tap_in_sweep &&
      tap_seq == (tap_seen ? tap_last_seq + 16'd1 : 16'd0))
  else $error("port: tap sweep %0d starts inside a sweep or after %0d", tap_seq, tap_last_seq);

  a_tap_order :
  assert property (disable iff (!rst_n) tap_valid && !tap_first |-> tap_in_sweep &&
      tap_range == tap_last_range + 12'd1 && tap_seq == tap_last_seq && tap_len == tap_last_len)
  else $error("port: tap beat out of order (range %0d after %0d, seq %0d after %0d)", tap_range,
               tap_last_range, tap_seq, tap_last_seq);

  a_tap_group :
  assert property (disable iff (!rst_n) tap_valid |-> 32'(tap_len) >= 1 && 32'(tap_len) <= BUF_DEPTH &&
      tap_m >= 5'd1 && tap_m <= 5'd16)
  else $error("port: tap_len %0d or tap_m %0d out of range", tap_len, tap_m);

  a_tap_known :
  assert property (disable iff (!rst_n) tap_valid |-> !$isunknown(
      {tap_range, tap_level, tap_first, tap_last, tap_len, tap_m, tap_azim, tap_seq, tap_short, tap_lost}
  ))
  else $error("port: tap fields unknown");

  // every tap beat is followed by the decision of its cell
  a_tap_dec :
  assert property (disable iff (!rst_n) tap_valid |-> ##TAP_TO_DEC dec_valid)
  else $error("port: no decision %0d cycles after a tap beat", TAP_TO_DEC);

  a_tap_dec_cell :
  assert property (disable iff (!rst_n) dec_valid |-> $past(tap_valid, TAP_TO_DEC) &&
      $past(tap_range, TAP_TO_DEC) == dec_range && $past(tap_level, TAP_TO_DEC) == dec_level &&
      $past(tap_seq, TAP_TO_DEC) == dec_seq)
  else $error("port: decision of range %0d without its tap beat %0d cycles before", dec_range,
               TAP_TO_DEC);

  // The detector samples the return only PK_CMAP_LAT cycles after a tap
  // beat, so both inputs may take any value in every other cycle.
  a_map_known :
  assert property (disable iff (!rst_n) $past(tap_valid, PK_CMAP_LAT) |-> !$isunknown(map_valid) &&
      (!map_valid || !$isunknown(map_threshold)))
  else $error("port: map return unknown in a return cycle");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_tap_sweep_end :
  cover property (tap_valid && tap_last);
  c_map_return :
  cover property ($past(tap_valid, PK_CMAP_LAT) && map_valid);
  c_in_stall :
  cover property (s_axis_tvalid && !s_axis_tready);
  c_out_stall :
  cover property (m_axis_tvalid && !m_axis_tready);
  c_apb_error :
  cover property (psel && penable && pready && pslverr);
  c_sweep_end :
  cover property (dec_valid && dec_last);
  c_irq :
  cover property (irq);

endmodule

// A netlist has no parameters, so the gate-level build binds the defaults.
`ifdef PK_GATE
bind pk_cfar pk_cfar_port_chk u_port_chk (
`else
bind pk_cfar pk_cfar_port_chk #(
    .WIN_MAX  (WIN_MAX),
    .BUF_DEPTH(BUF_DEPTH)
) u_port_chk (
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
