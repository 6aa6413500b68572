// =============================================================================
// pk_plx_asc_lists_formal.sv : list bank reader harness for induction
// =============================================================================

module pk_plx_asc_lists_formal #(
    parameter PLOT_MAX = 8
) (
    input logic clk,
    input logic rst_n,

    // reader control
    input logic                      start,
    input logic [$clog2(PLOT_MAX):0] count,
    input logic                      pop,

    // bank writes between reads
    input logic                        bank_we,
    input logic [$clog2(PLOT_MAX)-1:0] bank_addr,
    input logic [                70:0] bank_wdata
);

  `include "pk_plx_defs.vh"

  localparam AW = $clog2(PLX_LIST_DEPTH);

  // ---------------------------------------------------------------------------
  // Reset in the first cycle only
  // ---------------------------------------------------------------------------
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb assume (rst_n == !init_q);

  // ---------------------------------------------------------------------------
  // Reader and one list bank
  // ---------------------------------------------------------------------------
  logic                  head_valid;
  logic [  PLX_LE_W-1:0] head_data;
  logic                  done;
  logic                  ram_rd;
  logic [        AW-1:0] ram_addr;
  logic [  PLX_LE_W-1:0] ram_rdata;

  pk_plx_asc_rdq #(
      .DEPTH(PLX_LIST_DEPTH),
      .WIDTH(PLX_LE_W)
  ) u_rdq (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (start),
      .count     (count),
      .pop       (pop),
      .head_valid(head_valid),
      .head_data (head_data),
      .done      (done),
      .ram_rd    (ram_rd),
      .ram_addr  (ram_addr),
      .ram_rdata (ram_rdata)
  );

  pk_ram_sp #(
      .DEPTH(PLX_LIST_DEPTH),
      .WIDTH(PLX_LE_W)
  ) u_bank (
      .clk  (clk),
      .en   (ram_rd || bank_we),
      .we   (bank_we),
      .addr (bank_we ? bank_addr : ram_addr),
      .wdata(bank_wdata[PLX_LE_W-1:0]),
      .rdata(ram_rdata)
  );

  function automatic logic [PLX_LE_W-1:0] word(input int addr);
    return u_bank.g_model.u_model.ram_mem[addr];
  endfunction

  function automatic logic [PLX_RNG_W-1:0] lo_of(input logic [PLX_LE_W-1:0] entry);
    return entry[PLX_LE_LO_LSB+:PLX_RNG_W];
  endfunction

  function automatic logic [PLX_RNG_W-1:0] hi_of(input logic [PLX_LE_W-1:0] entry);
    return entry[PLX_LE_HI_LSB+:PLX_RNG_W];
  endfunction

  // words 0 .. limit-1 hold ascending disjoint intervals
  function automatic logic sorted(input int limit);
    sorted = 1'b1;
    for (int addr = 0; addr < PLX_LIST_DEPTH; addr++) begin
      if (addr < limit && lo_of(word(addr)) > hi_of(word(addr))) sorted = 1'b0;
      if (addr + 1 < limit && lo_of(word(addr + 1)) <= hi_of(word(addr))) sorted = 1'b0;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Pass and list writer
  // ---------------------------------------------------------------------------
  // The bank that is read was written whole by the pass before, in
  // ascending order, and the pass writes only the other bank while a read
  // runs. The association harness asserts the write order (a_list_wr_order).
  always_comb begin
    assume (count <= PLX_LIST_DEPTH);
    if (start) assume (sorted(int'(count)));
    if (bank_we) assume (done && !start);
  end

  // ---------------------------------------------------------------------------
  // Words taken since the start
  // ---------------------------------------------------------------------------
  wire rd_pop = u_rdq.rdq_pop;
  wire [PLX_RNG_W-1:0] rd_lo = lo_of(head_data);
  wire [PLX_RNG_W-1:0] rd_hi = hi_of(head_data);

  logic [AW:0] popped_q;
  logic rd_seen_q;
  logic [PLX_RNG_W-1:0] rd_last_hi_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      popped_q     <= '0;
      rd_seen_q    <= 1'b0;
      rd_last_hi_q <= '0;
    end else if (start) begin
      popped_q  <= '0;
      rd_seen_q <= 1'b0;
    end else if (rd_pop) begin
      popped_q     <= popped_q + 1'b1;
      rd_seen_q    <= 1'b1;
      rd_last_hi_q <= rd_hi;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  wire [AW:0] held = (AW + 1)'(u_rdq.rdq_cnt_q) + (AW + 1)'(u_rdq.rdq_inflight_q);

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (head_valid) a_list_interval : assert (rd_lo <= rd_hi);
      if (rd_pop && rd_seen_q) a_list_order : assert (rd_lo > rd_last_hi_q);
      if (head_valid) a_rdq_word : assert (head_data == word(int'(popped_q)));
      a_rdq_done : assert (done == (popped_q == u_rdq.rdq_end_q));
    end
  end

  // ---------------------------------------------------------------------------
  // Invariants for induction
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_rdq_end : assert (u_rdq.rdq_end_q <= PLX_LIST_DEPTH);
      a_rdq_ptr : assert (u_rdq.rdq_ptr_q <= u_rdq.rdq_end_q);
      a_rdq_popped : assert (popped_q <= u_rdq.rdq_ptr_q);
      a_rdq_held : assert (u_rdq.rdq_cnt_q <= 2'd2 && held <= 2);
      a_rdq_taken : assert (popped_q + held == u_rdq.rdq_ptr_q);
      a_rdq_sorted : assert (done || sorted(int'(u_rdq.rdq_end_q)));
      if (u_rdq.rdq_cnt_q == 2'd2) a_rdq_next : assert (u_rdq.rdq_buf1_q == word(int'(popped_q) + 1));
      if (u_rdq.rdq_inflight_q) begin
        a_rdq_inflight : assert (ram_rdata == word(int'(u_rdq.rdq_ptr_q) - 1));
      end
      if (rd_seen_q && !done) begin
        a_rdq_last : assert (popped_q != '0 && rd_last_hi_q == hi_of(word(int'(popped_q) - 1)));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reach
  // ---------------------------------------------------------------------------
  logic [1:0] reads_q;
  logic rewritten_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_q     <= '0;
      rewritten_q <= 1'b0;
    end else begin
      if (start && reads_q != 2'd3) reads_q <= reads_q + 1'b1;
      if (bank_we && reads_q != '0) rewritten_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_rdq_full : cover (done && rd_seen_q && popped_q == PLX_LIST_DEPTH);
      c_rdq_second : cover (rd_pop && rd_seen_q && reads_q == 2'd2 && rewritten_q);
    end
  end

endmodule
