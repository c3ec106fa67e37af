// Simulation model of one port of the SG13G2 SRAM macros
//
// A read returns the word on the clock edge after the access and the output
// holds until the next read. A write merges the data under the bit mask, and
// a write with the read enable also set passes the merged word to the output.
// The BIST port is not modelled, so it must stay disabled, and the delay
// select must be tied high as the datasheet demands.
module cec_sram_1p_model #(
    parameter DATA_W = 32,
    parameter ADDR_W = 9
) (
    input  wire              clk,
    input  wire              men,
    input  wire              wen,
    input  wire              ren,
    input  wire [ADDR_W-1:0] addr,
    input  wire [DATA_W-1:0] din,
    input  wire [DATA_W-1:0] bm,
    input  wire              dly,
    input  wire              bist_en,
    output wire [DATA_W-1:0] dout
);

  localparam DEPTH = 1 << ADDR_W;

  reg [DATA_W-1:0] mem[0:DEPTH-1];
  reg [DATA_W-1:0] dout_reg;

  wire [DATA_W-1:0] merged = (mem[addr] & ~bm) | (din & bm);

  always @(posedge clk) begin
    if (bist_en !== 1'b0 || dly !== 1'b1) begin
      $error("%m: BIST enable must be 0 and DLY 1");
    end
    if (men && wen) begin
      mem[addr] <= merged;
      if (ren) begin
        dout_reg <= merged;
      end
    end else if (men && ren) begin
      dout_reg <= mem[addr];
    end
  end

  assign dout = dout_reg;

endmodule
