// =============================================================================
// pk_ram_sp.v : single-port RAM wrapper
// =============================================================================

module pk_ram_sp #(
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

`ifdef PK_USE_MACROS
  // -------------------------------------------------------------------------
  // Macro family, the shallowest that holds DEPTH
  // -------------------------------------------------------------------------
  localparam MACRO_DEPTH = (DEPTH > 2048) ? 4096 :
                           (DEPTH > 1024) ? 2048 :
                           (DEPTH > 512)  ? 1024 :
                           (DEPTH > 256)  ? 512  : 256;
  localparam MACRO_AW = $clog2(MACRO_DEPTH);
  localparam USE_MACROS = (DEPTH * WIDTH > 4096) && (DEPTH <= 4096);
`else
  localparam MACRO_DEPTH = 4096;
  localparam USE_MACROS = 0;
`endif

  generate
    if (USE_MACROS && (MACRO_DEPTH == 4096)) begin : g_macro
`ifdef PK_USE_MACROS
      // Columns of 16 bits, the last one on an 8-bit macro when it fits
      localparam WIDE_W = 16;
      localparam NARROW_W = 8;
      localparam REST_W = WIDTH % WIDE_W;
      localparam NARROW = (REST_W > 0) && (REST_W <= NARROW_W);
      localparam WIDE_COLS = WIDTH / WIDE_W + ((REST_W > NARROW_W) ? 1 : 0);
      localparam PAD_W = WIDE_COLS * WIDE_W + (NARROW ? NARROW_W : 0);

      wire [PAD_W-1:0] mac_wdata;
      // The padding bits above WIDTH are written as zero and never read.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [PAD_W-1:0] mac_rdata;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [MACRO_AW-1:0] mac_addr;
      wire mac_wen;
      wire mac_ren;

      if (PAD_W > WIDTH) begin : g_pad
        assign mac_wdata = {{(PAD_W - WIDTH) {1'b0}}, wdata};
      end else begin : g_nopad
        assign mac_wdata = wdata;
      end

      if (MACRO_AW > ADDR_W) begin : g_addr_pad
        assign mac_addr = {{(MACRO_AW - ADDR_W) {1'b0}}, addr};
      end else begin : g_addr
        assign mac_addr = addr;
      end

      assign mac_wen = en && we;
      assign mac_ren = en && !we;

      genvar col;
      for (col = 0; col < WIDE_COLS; col = col + 1) begin : g_wide
        RM_IHPSG13_1P_4096x16_c3_bm_bist u_sram (
            .A_CLK      (clk),
            .A_MEN      (en),
            .A_WEN      (mac_wen),
            .A_REN      (mac_ren),
            .A_ADDR     (mac_addr),
            .A_DIN      (mac_wdata[col*WIDE_W+:WIDE_W]),
            .A_DLY      (1'b1),
            .A_DOUT     (mac_rdata[col*WIDE_W+:WIDE_W]),
            .A_BM       ({WIDE_W{1'b1}}),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR({MACRO_AW{1'b0}}),
            .A_BIST_DIN ({WIDE_W{1'b0}}),
            .A_BIST_BM  ({WIDE_W{1'b0}})
        );
      end

      if (NARROW) begin : g_narrow
        RM_IHPSG13_1P_4096x8_c3_bm_bist u_sram (
            .A_CLK      (clk),
            .A_MEN      (en),
            .A_WEN      (mac_wen),
            .A_REN      (mac_ren),
            .A_ADDR     (mac_addr),
            .A_DIN      (mac_wdata[WIDE_COLS*WIDE_W+:NARROW_W]),
            .A_DLY      (1'b1),
            .A_DOUT     (mac_rdata[WIDE_COLS*WIDE_W+:NARROW_W]),
            .A_BM       ({NARROW_W{1'b1}}),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR({MACRO_AW{1'b0}}),
            .A_BIST_DIN ({NARROW_W{1'b0}}),
            .A_BIST_BM  ({NARROW_W{1'b0}})
        );
      end

      assign rdata = mac_rdata[WIDTH-1:0];
`endif
    end else if (USE_MACROS) begin : g_tile
`ifdef PK_USE_MACROS
      // -----------------------------------------------------------------------
      // Shallower macros, tiled in width
      // -----------------------------------------------------------------------
      localparam TILE_W = (MACRO_DEPTH == 256) ? 48 : 64;
      localparam TILES = (WIDTH + TILE_W - 1) / TILE_W;
      localparam PAD_W = TILES * TILE_W;

      wire [PAD_W-1:0] mac_wdata;
      // The padding bits above WIDTH are written as zero and never read.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [PAD_W-1:0] mac_rdata;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [MACRO_AW-1:0] mac_addr;
      wire mac_wen;
      wire mac_ren;

      if (PAD_W > WIDTH) begin : g_pad
        assign mac_wdata = {{(PAD_W - WIDTH) {1'b0}}, wdata};
      end else begin : g_nopad
        assign mac_wdata = wdata;
      end

      if (MACRO_AW > ADDR_W) begin : g_addr_pad
        assign mac_addr = {{(MACRO_AW - ADDR_W) {1'b0}}, addr};
      end else begin : g_addr
        assign mac_addr = addr;
      end

      assign mac_wen = en && we;
      assign mac_ren = en && !we;

      genvar col;
      for (col = 0; col < TILES; col = col + 1) begin : g_col
        if (MACRO_DEPTH == 2048) begin : g_2048
          RM_IHPSG13_1P_2048x64_c2_bm_bist u_sram (
              .A_CLK      (clk),
              .A_MEN      (en),
              .A_WEN      (mac_wen),
              .A_REN      (mac_ren),
              .A_ADDR     (mac_addr),
              .A_DIN      (mac_wdata[col*TILE_W+:TILE_W]),
              .A_DLY      (1'b1),
              .A_DOUT     (mac_rdata[col*TILE_W+:TILE_W]),
              .A_BM       ({TILE_W{1'b1}}),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR({MACRO_AW{1'b0}}),
              .A_BIST_DIN ({TILE_W{1'b0}}),
              .A_BIST_BM  ({TILE_W{1'b0}})
          );
        end else if (MACRO_DEPTH == 1024) begin : g_1024
          RM_IHPSG13_1P_1024x64_c2_bm_bist u_sram (
              .A_CLK      (clk),
              .A_MEN      (en),
              .A_WEN      (mac_wen),
              .A_REN      (mac_ren),
              .A_ADDR     (mac_addr),
              .A_DIN      (mac_wdata[col*TILE_W+:TILE_W]),
              .A_DLY      (1'b1),
              .A_DOUT     (mac_rdata[col*TILE_W+:TILE_W]),
              .A_BM       ({TILE_W{1'b1}}),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR({MACRO_AW{1'b0}}),
              .A_BIST_DIN ({TILE_W{1'b0}}),
              .A_BIST_BM  ({TILE_W{1'b0}})
          );
        end else if (MACRO_DEPTH == 512) begin : g_512
          RM_IHPSG13_1P_512x64_c2_bm_bist u_sram (
              .A_CLK      (clk),
              .A_MEN      (en),
              .A_WEN      (mac_wen),
              .A_REN      (mac_ren),
              .A_ADDR     (mac_addr),
              .A_DIN      (mac_wdata[col*TILE_W+:TILE_W]),
              .A_DLY      (1'b1),
              .A_DOUT     (mac_rdata[col*TILE_W+:TILE_W]),
              .A_BM       ({TILE_W{1'b1}}),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR({MACRO_AW{1'b0}}),
              .A_BIST_DIN ({TILE_W{1'b0}}),
              .A_BIST_BM  ({TILE_W{1'b0}})
          );
        end else begin : g_256
          RM_IHPSG13_1P_256x48_c2_bm_bist u_sram (
              .A_CLK      (clk),
              .A_MEN      (en),
              .A_WEN      (mac_wen),
              .A_REN      (mac_ren),
              .A_ADDR     (mac_addr),
              .A_DIN      (mac_wdata[col*TILE_W+:TILE_W]),
              .A_DLY      (1'b1),
              .A_DOUT     (mac_rdata[col*TILE_W+:TILE_W]),
              .A_BM       ({TILE_W{1'b1}}),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR({MACRO_AW{1'b0}}),
              .A_BIST_DIN ({TILE_W{1'b0}}),
              .A_BIST_BM  ({TILE_W{1'b0}})
          );
        end
      end

      assign rdata = mac_rdata[WIDTH-1:0];
`endif
    end else begin : g_model
      pk_ram_sp_model #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH)
      ) u_model (
          .clk  (clk),
          .en   (en),
          .we   (we),
          .addr (addr),
          .wdata(wdata),
          .rdata(rdata)
      );
    end
  endgenerate

endmodule
