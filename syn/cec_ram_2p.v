// Two-port RAM wrapper for synthesis on SG13G2 SRAM macros
//
// Same ports and read behaviour as the behavioral wrapper. Arrays above the
// flow's 4,096-bit memory limit are tiled from two-port macros of 256 or 512
// words by 32 bits, with port A writing and port B reading, and smaller arrays
// stay in flip-flops. Deeper macros are too slow to read at 96 MHz.
module cec_ram_2p #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 512,
    parameter ADDR_W = 9
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire [ WIDTH-1:0] wr_mask,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);

  localparam FLOP_BITS = 4096;
  localparam MACRO_DEPTH = (DEPTH <= 256) ? 256 : 512;
  localparam MACRO_AW = (DEPTH <= 256) ? 8 : 9;
  localparam MACRO_W = 32;
  localparam COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam PAD_W = COLS * MACRO_W;
  localparam TILE_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  generate
    if (WIDTH * DEPTH <= FLOP_BITS) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      always @(posedge clk) begin
        if (wr_en) begin
          mem[wr_addr] <= (mem[wr_addr] & ~wr_mask) | (wr_data & wr_mask);
        end
      end

      always @(posedge clk) begin
        if (rd_en) begin
          rd_data_reg <= mem[rd_addr];
        end
      end

      assign rd_data = rd_data_reg;

    end else begin : g_macros
      // Address split
      wire [ADDR_W+MACRO_AW-1:0] wr_wide = {{MACRO_AW{1'b0}}, wr_addr};
      wire [ADDR_W+MACRO_AW-1:0] rd_wide = {{MACRO_AW{1'b0}}, rd_addr};
      wire [MACRO_AW-1:0] wr_macro_addr = wr_wide[MACRO_AW-1:0];
      wire [MACRO_AW-1:0] rd_macro_addr = rd_wide[MACRO_AW-1:0];
      wire [ADDR_W-1:0] wr_tile = wr_wide[ADDR_W+MACRO_AW-1:MACRO_AW];
      wire [ADDR_W-1:0] rd_tile = rd_wide[ADDR_W+MACRO_AW-1:MACRO_AW];
      wire [PAD_W-1:0] din;
      wire [PAD_W-1:0] bit_mask;
      wire [ROWS*PAD_W-1:0] dout;
      reg [TILE_W-1:0] tile_reg;

      // Column padding
      assign din[WIDTH-1:0] = wr_data;
      assign bit_mask[WIDTH-1:0] = wr_mask;
      if (PAD_W > WIDTH) begin : g_pad
        assign din[PAD_W-1:WIDTH] = {(PAD_W - WIDTH) {1'b0}};
        assign bit_mask[PAD_W-1:WIDTH] = {(PAD_W - WIDTH) {1'b0}};
      end

      always @(posedge clk) begin
        if (rd_en) begin
          tile_reg <= rd_tile[TILE_W-1:0];
        end
      end

      assign rd_data = dout[tile_reg*PAD_W+:WIDTH];

      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire wr_select = wr_en && (wr_tile == row);
        wire rd_select = rd_en && (rd_tile == row);
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          wire [MACRO_W-1:0] unused_a_dout;
          if (MACRO_DEPTH == 256) begin : g_256x32
            RM_IHPSG13_2P_256x32_c2_bm_bist u_macro (
                .A_CLK      (clk),
                .A_MEN      (wr_select),
                .A_WEN      (1'b1),
                .A_REN      (1'b0),
                .A_ADDR     (wr_macro_addr),
                .A_DIN      (din[col*MACRO_W+:MACRO_W]),
                .A_DLY      (1'b1),
                .A_DOUT     (unused_a_dout),
                .A_BM       (bit_mask[col*MACRO_W+:MACRO_W]),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR({MACRO_AW{1'b0}}),
                .A_BIST_DIN ({MACRO_W{1'b0}}),
                .A_BIST_BM  ({MACRO_W{1'b0}}),
                .B_CLK      (clk),
                .B_MEN      (rd_select),
                .B_WEN      (1'b0),
                .B_REN      (1'b1),
                .B_ADDR     (rd_macro_addr),
                .B_DIN      ({MACRO_W{1'b0}}),
                .B_DLY      (1'b1),
                .B_DOUT     (dout[row*PAD_W+col*MACRO_W+:MACRO_W]),
                .B_BM       ({MACRO_W{1'b0}}),
                .B_BIST_CLK (1'b0),
                .B_BIST_EN  (1'b0),
                .B_BIST_MEN (1'b0),
                .B_BIST_WEN (1'b0),
                .B_BIST_REN (1'b0),
                .B_BIST_ADDR({MACRO_AW{1'b0}}),
                .B_BIST_DIN ({MACRO_W{1'b0}}),
                .B_BIST_BM  ({MACRO_W{1'b0}})
            );
          end else begin : g_512x32
            RM_IHPSG13_2P_512x32_c2_bm_bist u_macro (
                .A_CLK      (clk),
                .A_MEN      (wr_select),
                .A_WEN      (1'b1),
                .A_REN      (1'b0),
                .A_ADDR     (wr_macro_addr),
                .A_DIN      (din[col*MACRO_W+:MACRO_W]),
                .A_DLY      (1'b1),
                .A_DOUT     (unused_a_dout),
                .A_BM       (bit_mask[col*MACRO_W+:MACRO_W]),
                .A_BIST_CLK (1'b0),
                .A_BIST_EN  (1'b0),
                .A_BIST_MEN (1'b0),
                .A_BIST_WEN (1'b0),
                .A_BIST_REN (1'b0),
                .A_BIST_ADDR({MACRO_AW{1'b0}}),
                .A_BIST_DIN ({MACRO_W{1'b0}}),
                .A_BIST_BM  ({MACRO_W{1'b0}}),
                .B_CLK      (clk),
                .B_MEN      (rd_select),
                .B_WEN      (1'b0),
                .B_REN      (1'b1),
                .B_ADDR     (rd_macro_addr),
                .B_DIN      ({MACRO_W{1'b0}}),
                .B_DLY      (1'b1),
                .B_DOUT     (dout[row*PAD_W+col*MACRO_W+:MACRO_W]),
                .B_BM       ({MACRO_W{1'b0}}),
                .B_BIST_CLK (1'b0),
                .B_BIST_EN  (1'b0),
                .B_BIST_MEN (1'b0),
                .B_BIST_WEN (1'b0),
                .B_BIST_REN (1'b0),
                .B_BIST_ADDR({MACRO_AW{1'b0}}),
                .B_BIST_DIN ({MACRO_W{1'b0}}),
                .B_BIST_BM  ({MACRO_W{1'b0}})
            );
          end
        end
      end
    end
  endgenerate

endmodule
