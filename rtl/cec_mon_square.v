// Two-stage squarer: half products, then their sum
module cec_mon_square #(
    parameter WIDTH = 24
) (
    input  wire               clk,
    input  wire [  WIDTH-1:0] value,
    output reg  [2*WIDTH-2:0] square
);

  localparam HALF = WIDTH / 2;
  localparam SUM_W = 2 * WIDTH + 1;

  wire signed [HALF-1:0] high = value[WIDTH-1:HALF];
  wire signed [HALF:0] low = {1'b0, value[HALF-1:0]};

  // Half products
  reg signed [2*HALF-1:0] high_square_reg;
  reg signed [2*HALF+1:0] cross_reg;
  reg signed [2*HALF+1:0] low_square_reg;

  always @(posedge clk) begin
    high_square_reg <= high * high;
    cross_reg <= high * low;
    low_square_reg <= low * low;
  end

  // value^2 = high^2 2^(2 HALF) + 2 high low 2^HALF + low^2
  wire signed [SUM_W-1:0] square_sum = ($signed(
      {{(SUM_W - 2 * HALF) {high_square_reg[2*HALF-1]}}, high_square_reg}
  ) <<< (2 * HALF)) + ($signed(
      {{(SUM_W - 2 * HALF - 2) {cross_reg[2*HALF+1]}}, cross_reg}
  ) <<< (HALF + 1)) + $signed(
      {{(SUM_W - 2 * HALF - 2) {1'b0}}, low_square_reg}
  );

  // A square is never negative and stays below 2^(2 WIDTH - 2) + 1.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SUM_W-1:0] square_bits = square_sum;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    square <= square_bits[2*WIDTH-2:0];
  end

endmodule
