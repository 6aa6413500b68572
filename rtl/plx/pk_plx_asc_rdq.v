// =============================================================================
// pk_plx_asc_rdq.v : in-order RAM reader with a prefetched head
// =============================================================================

module pk_plx_asc_rdq #(
    parameter DEPTH      = 256,
    parameter WIDTH      = 69,
    parameter FIRST_READ = 0
) (
    clk,
    rst_n,
    start,
    count,
    pop,
    head_valid,
    head_data,
    done,
    last,
    ram_rd,
    ram_addr,
    ram_rdata
);

  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam CNT_W = ADDR_W + 1;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire start;
  input wire [CNT_W-1:0] count;
  input wire pop;
  output wire head_valid;
  output wire [WIDTH-1:0] head_data;
  output wire done;
  output wire last;
  output wire ram_rd;
  output wire [ADDR_W-1:0] ram_addr;
  input wire [WIDTH-1:0] ram_rdata;

  // ---------------------------------------------------------------------------
  // Read issue
  // ---------------------------------------------------------------------------
  reg [CNT_W-1:0] rdq_ptr_q;
  reg [CNT_W-1:0] rdq_end_q;
  reg [1:0] rdq_cnt_q;
  reg rdq_inflight_q;
  wire [1:0] rdq_held;
  wire rdq_pop;
  wire rdq_more;
  wire rdq_first;

  assign rdq_pop  = pop && (rdq_cnt_q != 2'd0);
  assign rdq_more = (rdq_ptr_q != rdq_end_q);
  assign rdq_held = rdq_cnt_q + {1'b0, rdq_inflight_q};

  // Keep at most two entries held or in flight, so one pop per cycle is served.
  // With FIRST_READ the first word is read in the cycle of the start.
  assign rdq_first = (FIRST_READ != 0) && start && (count != {CNT_W{1'b0}});
  assign ram_rd    = rdq_first || (!start && rdq_more && ((rdq_held < 2'd2) || rdq_pop));
  assign ram_addr  = ((FIRST_READ != 0) && start) ? {ADDR_W{1'b0}} : rdq_ptr_q[ADDR_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdq_ptr_q      <= {CNT_W{1'b0}};
      rdq_end_q      <= {CNT_W{1'b0}};
      rdq_inflight_q <= 1'b0;
    end else if (start) begin
      rdq_ptr_q      <= {{(CNT_W - 1) {1'b0}}, rdq_first};
      rdq_end_q      <= count;
      rdq_inflight_q <= rdq_first;
    end else begin
      rdq_inflight_q <= ram_rd;
      if (ram_rd) begin
        rdq_ptr_q <= rdq_ptr_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Two-entry head buffer
  // ---------------------------------------------------------------------------
  reg [WIDTH-1:0] rdq_buf0_q;
  reg [WIDTH-1:0] rdq_buf1_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdq_cnt_q <= 2'd0;
    end else if (start) begin
      rdq_cnt_q <= 2'd0;
    end else begin
      rdq_cnt_q <= rdq_cnt_q + {1'b0, rdq_inflight_q} - {1'b0, rdq_pop};
    end
  end

  always @(posedge clk) begin
    if (rdq_pop) begin
      if (rdq_inflight_q && (rdq_cnt_q == 2'd1)) begin
        rdq_buf0_q <= ram_rdata;
      end else begin
        rdq_buf0_q <= rdq_buf1_q;
      end
      if (rdq_inflight_q && (rdq_cnt_q == 2'd2)) begin
        rdq_buf1_q <= ram_rdata;
      end
    end else if (rdq_inflight_q) begin
      if (rdq_cnt_q == 2'd0) begin
        rdq_buf0_q <= ram_rdata;
      end else begin
        rdq_buf1_q <= ram_rdata;
      end
    end
  end

  assign head_valid = (rdq_cnt_q != 2'd0);
  assign head_data  = rdq_buf0_q;
  assign done       = !rdq_more && !rdq_inflight_q && (rdq_cnt_q == 2'd0);
  assign last       = !rdq_more && !rdq_inflight_q && (rdq_cnt_q == 2'd1);

endmodule
