// Single-port RAM wrapper for synthesis on SG13G2 SRAM macros
//
// Same ports and read behaviour as the behavioral wrapper. Arrays above the
// flow's 4,096-bit memory limit are tiled from 512-word macros, and smaller
// arrays stay in flip-flops. Deeper macros are not used because their read
// access at the slow corner takes most of the 96 MHz cycle (9.0 ns at 2,048
// words against 6.4 ns at 512).
module cec_ram_1p #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 512,
    parameter ADDR_W = 9
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    input  wire [ WIDTH-1:0] wmask,
    output wire [ WIDTH-1:0] rdata
);

  localparam FLOP_BITS = 4096;
  localparam MACRO_DEPTH = 512;
  localparam MACRO_AW = 9;
  localparam MACRO_W = (WIDTH <= 32) ? 32 : 64;
  localparam COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam PAD_W = COLS * MACRO_W;
  localparam TILE_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  generate
    if (WIDTH * DEPTH <= FLOP_BITS) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            mem[addr] <= (mem[addr] & ~wmask) | (wdata & wmask);
          end else begin
            rdata_reg <= mem[addr];
          end
        end
      end

      assign rdata = rdata_reg;

    end else begin : g_macros
      // Address split
      wire [ADDR_W+MACRO_AW-1:0] addr_wide = {{MACRO_AW{1'b0}}, addr};
      wire [MACRO_AW-1:0] macro_addr = addr_wide[MACRO_AW-1:0];
      wire [ADDR_W-1:0] tile = addr_wide[ADDR_W+MACRO_AW-1:MACRO_AW];
      wire [PAD_W-1:0] din;
      wire [PAD_W-1:0] bit_mask;
      wire [ROWS*PAD_W-1:0] dout;
      reg [TILE_W-1:0] tile_reg;

      // Column padding
      assign din[WIDTH-1:0] = wdata;
      assign bit_mask[WIDTH-1:0] = wmask;
      if (PAD_W > WIDTH) begin : g_pad
        assign din[PAD_W-1:WIDTH] = {(PAD_W - WIDTH) {1'b0}};
        assign bit_mask[PAD_W-1:WIDTH] = {(PAD_W - WIDTH) {1'b0}};
      end

      // Read data holds in the macro until its next read, so the tile
      // select is only updated by reads.
      always @(posedge clk) begin
        if (en && !we) begin
          tile_reg <= tile[TILE_W-1:0];
        end
      end

      assign rdata = dout[tile_reg*PAD_W+:WIDTH];

      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire select = en && (tile == row);
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          if (MACRO_W == 32) begin : g_512x32
            RM_IHPSG13_1P_512x32_c2_bm_bist u_macro (
                .A_CLK      (clk),
                .A_MEN      (select),
                .A_WEN      (we),
                .A_REN      (!we),
                .A_ADDR     (macro_addr),
                .A_DIN      (din[col*MACRO_W+:MACRO_W]),
                .A_DLY      (1'b1),
                .A_DOUT     (dout[row*PAD_W+col*MACRO_W+:MACRO_W]),
                .A_BM       (bit_mask[col*MACRO_W+:MACRO_W]),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR({MACRO_AW{1'b0}}),
                .A_BIST_DIN ({MACRO_W{1'b0}}),
                .A_BIST_BM  ({MACRO_W{1'b0}})
            );
          end else begin : g_512x64
            RM_IHPSG13_1P_512x64_c2_bm_bist u_macro (
                .A_CLK      (clk),
                .A_MEN      (select),
                .A_WEN      (we),
                .A_REN      (!we),
                .A_ADDR     (macro_addr),
                .A_DIN      (din[col*MACRO_W+:MACRO_W]),
                .A_DLY      (1'b1),
                .A_DOUT     (dout[row*PAD_W+col*MACRO_W+:MACRO_W]),
                .A_BM       (bit_mask[col*MACRO_W+:MACRO_W]),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR({MACRO_AW{1'b0}}),
                .A_BIST_DIN ({MACRO_W{1'b0}}),
                .A_BIST_BM  ({MACRO_W{1'b0}})
            );
          end
        end
      end
    end
  endgenerate

endmodule
