// =============================================================================
// pk_fifo.v : synchronous FIFO with flop storage
// =============================================================================

module pk_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH = 16,
    parameter PTR_W = $clog2(DEPTH)
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             wr_en,
    input  wire [WIDTH-1:0] wr_data,
    input  wire             rd_en,
    output wire [WIDTH-1:0] rd_data,
    output wire             empty,
    output wire             full
);

  // ---------------------------------------------------------------------------
  // Pointers
  // ---------------------------------------------------------------------------
  // One extra pointer bit tells full from empty. DEPTH must be a power of two.
  reg  [PTR_W:0] fifo_wr_ptr;
  reg  [PTR_W:0] fifo_rd_ptr;
  wire           fifo_push;
  wire           fifo_pop;

  assign fifo_push = wr_en && !full;
  assign fifo_pop  = rd_en && !empty;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_ptr <= {(PTR_W + 1) {1'b0}};
      fifo_rd_ptr <= {(PTR_W + 1) {1'b0}};
    end else begin
      if (fifo_push) begin
        fifo_wr_ptr <= fifo_wr_ptr + 1'b1;
      end
      if (fifo_pop) begin
        fifo_rd_ptr <= fifo_rd_ptr + 1'b1;
      end
    end
  end

  assign empty = (fifo_wr_ptr == fifo_rd_ptr);
  assign full  = (fifo_wr_ptr[PTR_W-1:0] == fifo_rd_ptr[PTR_W-1:0]) &&
                   (fifo_wr_ptr[PTR_W] != fifo_rd_ptr[PTR_W]);

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  // Entries are not reset because an entry is never read before it is written.
  reg [WIDTH-1:0] fifo_mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (fifo_push) begin
      fifo_mem[fifo_wr_ptr[PTR_W-1:0]] <= wr_data;
    end
  end

  assign rd_data = fifo_mem[fifo_rd_ptr[PTR_W-1:0]];

endmodule
