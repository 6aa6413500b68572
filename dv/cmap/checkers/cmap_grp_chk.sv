// =============================================================================
// cmap_grp_chk.sv : unmapped groups against row readiness, cover points
// =============================================================================

module cmap_grp_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        tap_valid,
    input logic        tap_first,
    input logic        tap_last,
    input logic [12:0] tap_len,
    input logic [ 4:0] tap_m,
    input logic [15:0] tap_azim,
    input logic        tap_short,
    input logic        tap_lost,
    input logic        map_valid,
    input logic [15:0] map_threshold,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic        pready,
    input logic        pslverr,
    input logic [31:0] m_axi_araddr,
    input logic        m_axi_arvalid,
    input logic        m_axi_arready,
    input logic [ 1:0] m_axi_rresp,
    input logic        m_axi_rlast,
    input logic        m_axi_rvalid,
    input logic        m_axi_rready,
    input logic        m_axi_awvalid,
    input logic        m_axi_awready,
    input logic        m_axi_wvalid,
    input logic        m_axi_wready,
    input logic        m_axi_wlast,
    input logic [ 1:0] m_axi_bresp,
    input logic        m_axi_bvalid,
    input logic        m_axi_bready,
    input logic        grp_event,
    input logic [15:0] grp_seq,
    input logic [ 9:0] grp_bin,
    input logic        grp_mapped,
    input logic        grp_valid,
    input logic        grp_accumulated,
    input logic        vis_event,
    input logic [ 9:0] vis_bin,
    input logic [ 7:0] vis_groups,
    input logic        vis_read_err
);

  localparam int          ROW_SHIFT  = 11;
  localparam int          CELLS_MAX  = 1024;
  localparam int          VISIT_MAX  = 255;
  localparam logic [11:0] REG_CTRL   = 12'h004;
  localparam logic [11:0] REG_BASE   = 12'h00C;
  localparam logic [11:0] REG_GEOM   = 12'h010;
  localparam logic [31:0] RESET_GEOM = 32'h0000_0802;

  // A row read must have ended this many cycles before a group's first cell
  // for the group to be required mapped
  localparam int READY_SLACK = 1;

  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // ===========================================================================
  // Register shadow, updated at the end of each write's access cycle
  // ===========================================================================
  logic        enable;
  logic [31:0] base;
  logic [ 2:0] rs;
  logic [ 3:0] ab;
  longint      last_clear;
  longint      last_disable;
  wire         reg_write = psel && penable && pwrite && pready && !pslverr;

  // ===========================================================================
  // Row reads seen on the port
  // ===========================================================================
  typedef struct {
    longint issued;
    longint done;
    int     words;
    bit     error;
  } row_read_t;

  row_read_t   reads       [logic [20:0]];
  logic [20:0] read_rows   [$];
  longint      last_read_issue;
  logic [20:0] last_read_row;
  int          words_needed;

  // ===========================================================================
  // Bins and visits
  // ===========================================================================
  bit          zero        [1024];
  longint      last_vis    [1024];
  int          updates     [1024];
  bit          geom_valid;
  logic [47:0] geom_last;
  int          visit_bin;
  int          visit_groups;
  longint      visit_start;
  logic [20:0] visit_read_row;
  bit          visit_read_seen;
  bit          visit_ended;
  bit          visit_first_mapped;
  bit          visit_later_mapped;
  bit          visit_read_during;
  bit          visit_acc;
  int          writes_open = 0;
  bit          reset_seen  = 0;
  bit          group_open;
  bit          zero_ended;
  bit          cut_same_bin;

  // state taken at a group's first cell, judged at its probe
  bit          first_seen;
  longint      first_cycle;
  bit          first_accepted;
  int          first_bin;
  int          first_cells;
  bit          first_zero;
  bit          first_ready;
  bit          first_flagged;
  bit          first_new_visit;

  // counts for the run summary
  int          groups_checked = 0;
  int          groups_required = 0;
  int          unmapped_errors = 0;

  function automatic int cells_of(input logic [12:0] length, input logic [2:0] shift);
    return (int'(length) + (1 << shift) - 1) >> shift;
  endfunction

  function automatic int bin_of(input logic [15:0] azim, input logic [3:0] bits);
    return int'(azim >> (16 - int'(bits)));
  endfunction

  function automatic logic [20:0] row_of(input int bin);
    return 21'((base >> ROW_SHIFT) + 32'(bin));
  endfunction

  // The row of a bin is ready at a first cell when its count is 0, or when
  // its latest read, issued after its last visit and the last clear, ended
  // without error before the cell, and that read serves this visit: it was
  // the last row read issued before the visit began, or was issued since.
  function automatic bit row_ready(input int bin, input bit new_visit);
    logic [20:0] row;
    row = row_of(bin);
    if (!reads.exists(row)) return 0;
    if (reads[row].error || reads[row].done < 0) return 0;
    if (reads[row].issued <= last_vis[bin] || reads[row].issued <= last_clear) return 0;
    if (reads[row].done + READY_SLACK > cycle) return 0;
    if (new_visit) return last_read_row == row;
    return reads[row].issued >= visit_start || (visit_read_seen && visit_read_row == row);
  endfunction

  // A visit that ends with a group accumulated makes its row pending, so
  // the bin counts as not 0 from then on, although its update has not
  // started and the count table still reads 0.
  function automatic void end_visit();
    if (visit_acc && visit_bin >= 0) zero[visit_bin] = 0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    logic [20:0] row;
    logic [47:0] geom_now;
    bit          accepted;
    bit          new_visit;
    int          bin;

    if (!rst_n) begin
      if (writes_open != 0) reset_seen = 1;
      enable           = 1'b0;
      base             = '0;
      rs               = RESET_GEOM[2:0];
      ab               = RESET_GEOM[11:8];
      last_clear       = cycle;
      last_disable     = cycle;
      reads.delete();
      read_rows.delete();
      last_read_issue  = -1;
      last_read_row    = '1;
      words_needed     = 0;
      for (int b = 0; b < 1024; b++) begin
        zero[b]     = 1;
        last_vis[b] = -1;
        updates[b]  = 0;
      end
      geom_valid       = 0;
      geom_last        = '0;
      visit_bin        = -1;
      visit_groups     = 0;
      visit_start      = -1;
      visit_ended      = 1;
      visit_read_seen  = 0;
      visit_acc        = 0;
      first_seen       = 0;
      writes_open      = 0;
      group_open       = 0;
      zero_ended       = 0;
      cut_same_bin     = 0;
    end else begin

      // Group's first cell, with the configuration before any write of this
      // cycle
      if (tap_valid && tap_first) begin
        accepted = enable;
        bin      = bin_of(tap_azim, ab);
        geom_now = {base[31:12], 1'b0, rs, ab, tap_len, tap_m, 2'b00};
        first_seen     = 1;
        first_cycle    = cycle;
        first_accepted = accepted;
        first_bin      = bin;
        first_cells    = cells_of(tap_len, rs);
        first_flagged  = tap_short || tap_lost;
        if (accepted) begin
          words_needed = (first_cells + 3) / 4;
          if (geom_valid && geom_now != geom_last) begin
            for (int b = 0; b < 1024; b++) zero[b] = 1;
            last_clear  = cycle;
            visit_ended = 1;
          end
          geom_valid = 1;
          geom_last  = geom_now;
          new_visit  = visit_ended || bin != visit_bin || visit_groups >= VISIT_MAX ||
              first_cells > CELLS_MAX;
          zero_ended   = !visit_ended && !group_open && bin != visit_bin && zero[visit_bin] &&
              read_rows.size() != 0;
          cut_same_bin = group_open && !visit_ended && bin == visit_bin;
          if (group_open) visit_ended = 1;
          new_visit  = new_visit || group_open;
          if (new_visit && !visit_ended) end_visit();
          if (new_visit) begin
            visit_bin          = bin;
            visit_groups       = 0;
            visit_start        = cycle;
            visit_read_row     = last_read_row;
            visit_read_seen    = last_read_issue >= 0;
            visit_ended        = first_cells > CELLS_MAX;
            visit_first_mapped = 0;
            visit_later_mapped = 0;
            visit_read_during  = 0;
            visit_acc          = 0;
          end
          visit_groups++;
          group_open      = 1;
          first_new_visit = new_visit;
          first_zero      = zero[bin];
          first_ready     = zero[bin] || row_ready(bin, new_visit);
        end
      end

      if (tap_valid && tap_last) group_open = 0;

      // Probe of the group's decisions
      if (grp_event && first_seen) begin
        first_seen = 0;
        if (first_accepted && first_cells <= CELLS_MAX) begin
          groups_checked++;
          if (first_ready) groups_required++;
          if (first_ready && !grp_mapped) begin
            unmapped_errors++;
            cmap_tb_pkg::assert_failures++;
            $error("cmap: group %0d in bin %0d unmapped although its row was %s at its first cell (cycle %0d)",
                   grp_seq, first_bin, first_zero ? "of count 0" : "read", first_cycle);
          end
          if (first_new_visit) visit_first_mapped = grp_mapped;
          else if (grp_mapped) visit_later_mapped = 1;
          if (grp_accumulated) visit_acc = 1;
        end
      end

      // Register writes
      if (reg_write) begin
        case (paddr)
          REG_CTRL: begin
            enable = pwdata[0];
            if (pwdata[1]) begin
              for (int b = 0; b < 1024; b++) zero[b] = 1;
              last_clear  = cycle;
              visit_ended = 1;
            end
            if (!pwdata[0]) begin
              if (!visit_ended) end_visit();
              last_disable = cycle;
              visit_ended  = 1;
            end
          end
          REG_BASE: base = pwdata;
          REG_GEOM: begin
            rs = pwdata[2:0];
            ab = pwdata[11:8];
          end
          default: ;
        endcase
      end

      // Visits handed to the update
      if (vis_event) begin
        zero[vis_bin]     = 0;
        last_vis[vis_bin] = cycle;
        updates[vis_bin]++;
      end

      // Row reads, from the burst at the row start to the last word
      if (m_axi_arvalid && m_axi_arready) begin
        row = m_axi_araddr[31:ROW_SHIFT];
        if (m_axi_araddr[ROW_SHIFT-1:0] == 0) begin
          reads[row] = '{issued: cycle, done: -1, words: 0, error: 0};
          last_read_issue = cycle;
          last_read_row   = row;
          if (row == row_of(visit_bin)) visit_read_during = 1;
        end
        read_rows.push_back(row);
      end
      if (m_axi_rvalid && m_axi_rready && read_rows.size() != 0) begin
        row = read_rows[0];
        if (reads.exists(row)) begin
          reads[row].words++;
          if (m_axi_rresp != 2'b00) reads[row].error = 1;
          if (reads[row].words >= words_needed && reads[row].done < 0) reads[row].done = cycle;
        end
        if (m_axi_rlast) void'(read_rows.pop_front());
      end

      // writes in flight, for the reset cover
      if (m_axi_awvalid && m_axi_awready) writes_open++;
      if (m_axi_bvalid && m_axi_bready) writes_open--;
    end
  end

  // ===========================================================================
  // Cover points
  // ===========================================================================
  default clocking cover_cb @(posedge clk);
  endclocking

  c_cmap_mapped :
  cover property (disable iff (!rst_n) grp_event && grp_mapped);

  c_cmap_prefetch_hit :
  cover property (disable iff (!rst_n) grp_event && first_new_visit && grp_mapped && !first_zero);

  c_cmap_on_demand :
  cover property (disable iff (!rst_n)
      grp_event && !first_new_visit && grp_mapped && !visit_first_mapped && visit_read_during);

  c_cmap_pending_takeover :
  cover property (disable iff (!rst_n)
      grp_event && !first_new_visit && grp_mapped && !visit_first_mapped && !visit_read_during);

  c_cmap_visit_max :
  cover property (disable iff (!rst_n) tap_valid && tap_first && enable && visit_groups == VISIT_MAX &&
      bin_of(tap_azim, ab) == visit_bin);

  c_cmap_enable_toggle :
  cover property (disable iff (!rst_n) reg_write && paddr == REG_CTRL && !pwdata[0] && !visit_ended);

  c_cmap_clear_drop :
  cover property (disable iff (!rst_n) reg_write && paddr == REG_CTRL && pwdata[1] && !visit_ended);

  c_cmap_geometry_drop :
  cover property (disable iff (!rst_n) tap_valid && tap_first && enable && geom_valid && !visit_ended &&
      {base[31:12], 1'b0, rs, ab, tap_len, tap_m, 2'b00} != geom_last);

  c_cmap_oversize :
  cover property (disable iff (!rst_n) tap_valid && tap_first && enable && cells_of(tap_len, rs) > CELLS_MAX);

  c_cmap_flagged :
  cover property (disable iff (!rst_n) grp_event && first_flagged && grp_mapped && !grp_accumulated);

  c_cmap_acc_held :
  cover property (disable iff (!rst_n)
      grp_event && first_accepted && !first_flagged && first_cells <= CELLS_MAX && !grp_accumulated);

  c_cmap_read_error :
  cover property (disable iff (!rst_n) vis_event && vis_read_err);

  c_cmap_write_error :
  cover property (disable iff (!rst_n) m_axi_bvalid && m_axi_bready && m_axi_bresp != 2'b00);

  c_cmap_count_saturated :
  cover property (disable iff (!rst_n) vis_event && updates[vis_bin] >= 255);

  c_cmap_threshold_saturated :
  cover property (disable iff (!rst_n) map_valid && map_threshold == 16'hFFFF);

  c_cmap_reset_mid_burst :
  cover property (reset_seen);

  c_cmap_zero_behind_read :
  cover property (disable iff (!rst_n) tap_valid && tap_first && enable && zero_ended);

  c_cmap_cut_same_bin :
  cover property (disable iff (!rst_n) tap_valid && tap_first && enable && cut_same_bin);

  c_cmap_clear_read_open :
  cover property (disable iff (!rst_n) reg_write && paddr == REG_CTRL && pwdata[1] && read_rows.size() != 0);

  final
    $display("CMAP groups=%0d required_mapped=%0d unmapped_errors=%0d", groups_checked, groups_required,
             unmapped_errors);

endmodule
