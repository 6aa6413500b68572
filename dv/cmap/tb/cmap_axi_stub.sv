// =============================================================================
// cmap_axi_stub.sv : random AXI4 master for the memory self-test
// =============================================================================

module cmap_axi_stub #(
    parameter string NAME      = "stub",
    parameter int    ROW_FIRST = 0,
    parameter int    ROWS      = 8
) (
    input  logic        clk,
    input  logic        rst_n,
    output logic [31:0] m_axi_awaddr,
    output logic [ 7:0] m_axi_awlen,
    output logic [ 2:0] m_axi_awsize,
    output logic [ 1:0] m_axi_awburst,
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
    output logic        m_axi_arvalid,
    input  logic        m_axi_arready,
    input  logic [63:0] m_axi_rdata,
    input  logic [ 1:0] m_axi_rresp,
    input  logic        m_axi_rlast,
    input  logic        m_axi_rvalid,
    output logic        m_axi_rready
);

  import cmap_tb_pkg::*;

  localparam int OUTSTANDING = 4;
  localparam int ROW_BEATS   = ROW_BYTES / 8;

  typedef struct {
    logic [31:0] addr;
    int          len;
    int          row;
  } burst_t;

  // ===========================================================================
  // Settings and results
  // ===========================================================================
  int          bursts_wanted = 0;
  int          ready_pct     = 100;
  logic [63:0] state;
  burst_t      reads         [$];
  burst_t      writes        [$];
  int          issued        = 0;
  int          reads_checked = 0;
  int          words_checked = 0;
  int          error_resps   = 0;
  int          mismatches    = 0;
  int          unexpected    = 0;

  function automatic void start(input int bursts, input int pct, input int seed);
    bursts_wanted = bursts;
    ready_pct     = pct;
    state         = seed_state(seed, 11);
  endfunction

  function automatic bit done();
    return issued >= bursts_wanted && reads.size() == 0 && writes.size() == 0;
  endfunction

  // ===========================================================================
  // Expected memory
  // ===========================================================================
  // A word is expected once its write is answered with OKAY. A word whose
  // write failed or was cut by reset is unknown until it is written again.
  logic [63:0] expect_mem [logic [28:0]];
  int          row_writes [int];
  int          row_reads  [int];

  function automatic void mark_unknown(input burst_t b);
    for (int i = 0; i <= b.len; i++) expect_mem.delete(29'((b.addr >> 3) + 32'(i)));
  endfunction

  function automatic void count_write(input int row, input int step);
    if (!row_writes.exists(row)) row_writes[row] = 0;
    row_writes[row] += step;
    if (row_writes[row] == 0) row_writes.delete(row);
  endfunction

  function automatic void count_read(input int row, input int step);
    if (!row_reads.exists(row)) row_reads[row] = 0;
    row_reads[row] += step;
    if (row_reads[row] == 0) row_reads.delete(row);
  endfunction

  // ===========================================================================
  // Traffic
  // ===========================================================================
  burst_t      aw_q       [$];
  logic [63:0] w_q        [$];
  bit          w_last_q   [$];
  logic [63:0] data_q     [$];
  int          r_beat;
  int          aw_delay;

  function automatic burst_t pick_burst();
    burst_t b;
    int     first;
    b.row  = ROW_FIRST + draw_between(state, 0, ROWS - 1);
    b.len  = draw_between(state, 0, 15);
    first  = chance(state, 25) ? 0 : draw_between(state, 0, ROW_BEATS - 1 - b.len);
    b.addr = 32'(b.row * ROW_BYTES + 8 * first);
    return b;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    burst_t      b;
    logic [63:0] word;
    logic [63:0] seen;
    logic [28:0] index;

    if (!rst_n) begin
      foreach (writes[i]) mark_unknown(writes[i]);
      reads.delete();
      writes.delete();
      aw_q.delete();
      w_q.delete();
      w_last_q.delete();
      data_q.delete();
      row_writes.delete();
      row_reads.delete();
      r_beat   = 0;
      aw_delay = 0;
      m_axi_awvalid <= 1'b0;
      m_axi_wvalid  <= 1'b0;
      m_axi_arvalid <= 1'b0;
      m_axi_rready  <= 1'b0;
      m_axi_bready  <= 1'b0;
      m_axi_awsize  <= SIZE_8;
      m_axi_arsize  <= SIZE_8;
      m_axi_awburst <= BURST_INCR;
      m_axi_arburst <= BURST_INCR;
      m_axi_wstrb   <= 8'hFF;
      m_axi_awaddr  <= '0;
      m_axi_awlen   <= '0;
      m_axi_araddr  <= '0;
      m_axi_arlen   <= '0;
      m_axi_wdata   <= '0;
      m_axi_wlast   <= 1'b0;
    end else begin

      // responses
      if (m_axi_rvalid && m_axi_rready) begin
        if (reads.size() == 0) begin
          unexpected++;
          $error("%s: read data with no read outstanding", NAME);
        end else begin
          b     = reads[0];
          index = 29'((b.addr >> 3) + 32'(r_beat));
          if (m_axi_rresp != RESP_OKAY) error_resps++;
          else if (expect_mem.exists(index)) begin
            words_checked++;
            if (m_axi_rdata !== expect_mem[index]) begin
              mismatches++;
              $error("%s: word %08h reads %016h, %016h was written", NAME, {index, 3'b0}, m_axi_rdata,
                     expect_mem[index]);
            end
          end
          if (m_axi_rlast != (r_beat == b.len)) $error("%s: RLAST on beat %0d of %0d", NAME, r_beat, b.len + 1);
          if (m_axi_rlast) begin
            void'(reads.pop_front());
            count_read(b.row, -1);
            reads_checked++;
            r_beat = 0;
          end else begin
            r_beat++;
          end
        end
      end

      if (m_axi_bvalid && m_axi_bready) begin
        if (writes.size() == 0) begin
          unexpected++;
          $error("%s: write response with no write outstanding", NAME);
        end else begin
          b = writes.pop_front();
          count_write(b.row, -1);
          if (m_axi_bresp != RESP_OKAY) begin
            error_resps++;
            mark_unknown(b);
            repeat (b.len + 1) void'(data_q.pop_front());
          end else begin
            for (int i = 0; i <= b.len; i++) begin
              index = 29'((b.addr >> 3) + 32'(i));
              expect_mem[index] = data_q.pop_front();
            end
          end
        end
      end

      // address and data handshakes
      if (m_axi_arvalid && m_axi_arready) m_axi_arvalid <= 1'b0;
      if (m_axi_awvalid && m_axi_awready) begin
        m_axi_awvalid <= 1'b0;
        void'(aw_q.pop_front());
      end
      if (m_axi_wvalid && m_axi_wready) begin
        void'(w_q.pop_front());
        void'(w_last_q.pop_front());
        m_axi_wvalid <= 1'b0;
      end

      // New bursts, a read only of a row with no write unanswered and a write
      // only of a row with no read in flight.
      if (issued < bursts_wanted && (!m_axi_arvalid || m_axi_arready) && reads.size() < OUTSTANDING &&
          chance(state, 30)) begin
        b = pick_burst();
        if (!row_writes.exists(b.row)) begin
          reads.push_back(b);
          count_read(b.row, 1);
          issued++;
          m_axi_arvalid <= 1'b1;
          m_axi_araddr  <= b.addr;
          m_axi_arlen   <= 8'(b.len);
        end
      end
      if (issued < bursts_wanted && writes.size() < OUTSTANDING && aw_q.size() < 2 && chance(state, 30)) begin
        b = pick_burst();
        if (!row_reads.exists(b.row)) begin
          writes.push_back(b);
          aw_q.push_back(b);
          count_write(b.row, 1);
          issued++;
          for (int i = 0; i <= b.len; i++) begin
            state = next_random(state);
            word  = state ^ {32'(b.row), 32'(i)};
            data_q.push_back(word);
            w_q.push_back(word);
            w_last_q.push_back(i == b.len);
          end
        end
      end

      // The address of a write may follow its first data beats.
      if (aw_q.size() != 0 && (!m_axi_awvalid || m_axi_awready)) begin
        if (aw_delay == 0) aw_delay = draw_between(state, 1, 4);
        aw_delay--;
        if (aw_delay == 0) begin
          m_axi_awvalid <= 1'b1;
          m_axi_awaddr  <= aw_q[0].addr;
          m_axi_awlen   <= 8'(aw_q[0].len);
        end
      end
      if (w_q.size() != 0 && (!m_axi_wvalid || m_axi_wready) && chance(state, 80)) begin
        m_axi_wvalid <= 1'b1;
        m_axi_wdata  <= w_q[0];
        m_axi_wlast  <= w_last_q[0];
      end

      m_axi_rready <= chance(state, ready_pct);
      m_axi_bready <= chance(state, ready_pct);
    end
  end

endmodule
