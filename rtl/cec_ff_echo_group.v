// Eight echo lanes of one row word, one per symbol, through the three multiply stages

`include "cec_defs.vh"

module cec_ff_echo_group (
    input  wire                                    clk,
    input  wire                                    operand_valid,
    input  wire                                    part_valid,
    input  wire [                 `CEC_KIND_W-1:0] word_kind,
    // The four low bits of a stored word only collect the small updates.
    // verilator lint_off UNUSEDSIGNAL
    input  wire [                 `CEC_COEF_W-1:0] word,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [         `CEC_SYMS*`CEC_TX_W-1:0] levels,
    output reg  [`CEC_SYMS*`CEC_EC_PROD_W-1:0]     products
);

  localparam SYMS = `CEC_SYMS;
  localparam MULT_W = `CEC_EC_MULT_W;
  localparam PROD_W = `CEC_EC_PROD_W;
  localparam LEVEL_W = `CEC_TX_W;

  // The coefficient operand is split into an unsigned low part and a signed
  // high part
  localparam LO_W = 10;
  localparam HI_W = MULT_W - LO_W;
  localparam PLO_W = LEVEL_W + LO_W + 1;
  localparam PHI_W = LEVEL_W + HI_W;

  // Operands. This stage loads on every cycle, because the later stages take
  // a row only under their own valid copies, so row_valid drives no enable
  // across the array.
  reg [        MULT_W-1:0] operand_reg;
  reg [SYMS*LEVEL_W-1:0] levels_reg;

  always @(posedge clk) begin
    if (word_kind == `CEC_KIND_EC) begin
      operand_reg <= word[`CEC_EC_DROP+:MULT_W];
    end else begin
      operand_reg <= {MULT_W{1'b0}};
    end
    levels_reg <= levels;
  end

  // Partial products and products
  reg [SYMS*PLO_W-1:0] part_lo_reg;
  reg [SYMS*PHI_W-1:0] part_hi_reg;

  genvar symbol;
  generate
    for (symbol = 0; symbol < SYMS; symbol = symbol + 1) begin : g_lane
      wire signed [LEVEL_W-1:0] level = levels_reg[symbol*LEVEL_W+:LEVEL_W];
      wire signed [PLO_W-1:0] level_lo = {{(PLO_W - LEVEL_W) {level[LEVEL_W-1]}}, level};
      wire signed [PLO_W-1:0] operand_lo = {{(PLO_W - LO_W) {1'b0}}, operand_reg[LO_W-1:0]};
      wire signed [PHI_W-1:0] level_hi = {{(PHI_W - LEVEL_W) {level[LEVEL_W-1]}}, level};
      wire signed [PHI_W-1:0] operand_hi = {
        {(PHI_W - HI_W) {operand_reg[MULT_W-1]}}, operand_reg[LO_W+:HI_W]
      };
      wire [PLO_W-1:0] part_lo = part_lo_reg[symbol*PLO_W+:PLO_W];
      wire [PHI_W-1:0] part_hi = part_hi_reg[symbol*PHI_W+:PHI_W];

      always @(posedge clk) begin
        if (operand_valid) begin
          part_lo_reg[symbol*PLO_W+:PLO_W] <= level_lo * operand_lo;
          part_hi_reg[symbol*PHI_W+:PHI_W] <= level_hi * operand_hi;
        end
        if (part_valid) begin
          products[symbol*PROD_W+:PROD_W] <= {part_hi, {LO_W{1'b0}}} +
              {{(PROD_W - PLO_W) {part_lo[PLO_W-1]}}, part_lo};
        end
      end
    end
  endgenerate

endmodule
