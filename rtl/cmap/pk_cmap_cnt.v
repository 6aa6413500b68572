// =============================================================================
// pk_cmap_cnt.v : per-bin visit counts with a one-cycle clear
// =============================================================================

module pk_cmap_cnt (
    clk,
    rst_n,
    cnt_clear,
    cnt_look_bin,
    cnt_look_valid,
    cnt_rd_en,
    cnt_rd_ready,
    cnt_rd_bin,
    cnt_rd_count,
    cnt_set_en,
    cnt_set_bin,
    cnt_set_count,
    cnt_kill_en,
    cnt_kill_bin
);

  `include "pk_cmap_defs.vh"

  localparam BIN_W = CMAP_BIN_W;
  localparam COUNT_W = CMAP_COUNT_W;
  localparam BINS = CMAP_BINS_MAX;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire cnt_clear;
  input wire [BIN_W-1:0] cnt_look_bin;
  output wire cnt_look_valid;
  input wire cnt_rd_en;
  output wire cnt_rd_ready;
  input wire [BIN_W-1:0] cnt_rd_bin;
  output wire [COUNT_W-1:0] cnt_rd_count;
  input wire cnt_set_en;
  input wire [BIN_W-1:0] cnt_set_bin;
  input wire [COUNT_W-1:0] cnt_set_count;
  input wire cnt_kill_en;
  input wire [BIN_W-1:0] cnt_kill_bin;

  // ---------------------------------------------------------------------------
  // Valid bits
  // ---------------------------------------------------------------------------
  // A count is nonzero only while its bit is set. The bits sit in flops so
  // that reset, CLEAR and a geometry change zero every count in one cycle
  // and the RAM below is never walked.
  reg [BINS-1:0] cnt_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_valid_q <= {BINS{1'b0}};
    end else if (cnt_clear) begin
      cnt_valid_q <= {BINS{1'b0}};
    end else begin
      if (cnt_set_en) begin
        cnt_valid_q[cnt_set_bin] <= 1'b1;
      end
      if (cnt_kill_en) begin
        cnt_valid_q[cnt_kill_bin] <= 1'b0;
      end
    end
  end

  assign cnt_look_valid = cnt_valid_q[cnt_look_bin];

  // ---------------------------------------------------------------------------
  // Count RAM
  // ---------------------------------------------------------------------------
  // A write takes the port, and a read waits for the next cycle.
  wire ram_en = cnt_set_en || cnt_rd_en;
  wire [BIN_W-1:0] ram_addr = cnt_set_en ? cnt_set_bin : cnt_rd_bin;
  wire [COUNT_W-1:0] ram_rdata;

  assign cnt_rd_ready = !cnt_set_en;

  pk_ram_sp #(
      .DEPTH(BINS),
      .WIDTH(COUNT_W)
  ) u_count_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (cnt_set_en),
      .addr (ram_addr),
      .wdata(cnt_set_count),
      .rdata(ram_rdata)
  );

  reg rd_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q <= 1'b0;
    end else if (cnt_rd_en && cnt_rd_ready) begin
      rd_valid_q <= cnt_valid_q[cnt_rd_bin];
    end
  end

  assign cnt_rd_count = rd_valid_q ? ram_rdata : {COUNT_W{1'b0}};

endmodule
