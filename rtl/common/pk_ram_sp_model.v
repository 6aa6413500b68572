// =============================================================================
// pk_ram_sp_model.v : behavioral single-port RAM for simulation
// =============================================================================

module pk_ram_sp_model #(
    parameter DEPTH = 4096,
    parameter WIDTH = 36
) (
    clk,
    en,
    we,
    addr,
    wdata,
    rdata
);

  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  input wire clk;
  input wire en;
  input wire we;
  input wire [ADDR_W-1:0] addr;
  input wire [WIDTH-1:0] wdata;
  output wire [WIDTH-1:0] rdata;

  // Neither the array nor the read register is reset, like the macros.
  reg [WIDTH-1:0] ram_mem[0:DEPTH-1];
  reg [WIDTH-1:0] ram_rdata_q;

  always @(posedge clk) begin
    if (en) begin
      if (we) begin
        ram_mem[addr] <= wdata;
      end else begin
        ram_rdata_q <= ram_mem[addr];
      end
    end
  end

  assign rdata = ram_rdata_q;

endmodule
