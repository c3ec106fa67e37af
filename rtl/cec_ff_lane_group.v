// Eight lanes of one row word, one per symbol, through the three multiply stages

`include "cec_defs.vh"

// The defaults are those of the equalizer words. The echo words take 6-bit
// levels, a 20-bit operand from bit 4 and a 10-bit low part.
module cec_ff_lane_group #(
    parameter                   SAMPLE_W = `CEC_RX_W,
    parameter                   MULT_W   = `CEC_FF_MULT_W,
    parameter                   PROD_W   = `CEC_FF_PROD_W,
    parameter                   DROP     = `CEC_FF_DROP,
    parameter                   LO_W     = 9,
    parameter [`CEC_KIND_W-1:0] KIND     = `CEC_KIND_FF
) (
    input  wire                          clk,
    input  wire                          operand_valid,
    input  wire                          part_valid,
    input  wire [       `CEC_KIND_W-1:0] word_kind,
    // The low DROP bits of a stored word only collect the small updates.
    // verilator lint_off UNUSEDSIGNAL
    input  wire [       `CEC_COEF_W-1:0] word,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [`CEC_SYMS*SAMPLE_W-1:0] samples,
    output reg  [  `CEC_SYMS*PROD_W-1:0] products
);

  localparam SYMS = `CEC_SYMS;

  // The coefficient operand is split into an unsigned low part and a signed
  // high part
  localparam HI_W = MULT_W - LO_W;
  localparam PLO_W = SAMPLE_W + LO_W + 1;
  localparam PHI_W = SAMPLE_W + HI_W;

  // Operands. This stage loads on every cycle, because the later stages take
  // a row only under their own valid copies, so row_valid drives no enable
  // across the array.
  reg [       MULT_W-1:0] operand_reg;
  reg [SYMS*SAMPLE_W-1:0] samples_reg;

  always @(posedge clk) begin
    if (word_kind == KIND) begin
      operand_reg <= word[DROP+:MULT_W];
    end else begin
      operand_reg <= {MULT_W{1'b0}};
    end
    samples_reg <= samples;
  end

  // Partial products and products
  reg [SYMS*PLO_W-1:0] part_lo_reg;
  reg [SYMS*PHI_W-1:0] part_hi_reg;

  genvar symbol;
  generate
    for (symbol = 0; symbol < SYMS; symbol = symbol + 1) begin : g_lane
      wire signed [SAMPLE_W-1:0] sample = samples_reg[symbol*SAMPLE_W+:SAMPLE_W];
      wire signed [PLO_W-1:0] sample_lo = {{(PLO_W - SAMPLE_W) {sample[SAMPLE_W-1]}}, sample};
      wire signed [PLO_W-1:0] operand_lo = {{(PLO_W - LO_W) {1'b0}}, operand_reg[LO_W-1:0]};
      wire signed [PHI_W-1:0] sample_hi = {{(PHI_W - SAMPLE_W) {sample[SAMPLE_W-1]}}, sample};
      wire signed [PHI_W-1:0] operand_hi = {
        {(PHI_W - HI_W) {operand_reg[MULT_W-1]}}, operand_reg[LO_W+:HI_W]
      };
      wire [PLO_W-1:0] part_lo = part_lo_reg[symbol*PLO_W+:PLO_W];
      wire [PHI_W-1:0] part_hi = part_hi_reg[symbol*PHI_W+:PHI_W];

      always @(posedge clk) begin
        if (operand_valid) begin
          part_lo_reg[symbol*PLO_W+:PLO_W] <= sample_lo * operand_lo;
          part_hi_reg[symbol*PHI_W+:PHI_W] <= sample_hi * operand_hi;
        end
        if (part_valid) begin
          products[symbol*PROD_W+:PROD_W] <= {part_hi, {LO_W{1'b0}}} +
              {{(PROD_W - PLO_W) {part_lo[PLO_W-1]}}, part_lo};
        end
      end
    end
  endgenerate

endmodule
