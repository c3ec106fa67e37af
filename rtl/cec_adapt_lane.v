// Coefficient update of one row word: round, leak, add and saturate

`include "cec_defs.vh"

module cec_adapt_lane (
    input  wire                    clk,
    input  wire [ `CEC_GRAD_W-1:0] grad,
    input  wire [`CEC_SHIFT_W-1:0] step,
    input  wire [ `CEC_LEAK_W-1:0] leak,
    input  wire                    negate,
    input  wire [ `CEC_COEF_W-1:0] word,
    output wire [ `CEC_COEF_W-1:0] word_next,
    output wire                    clamped
);

  localparam GRAD_W = `CEC_GRAD_W;
  localparam COEF_W = `CEC_COEF_W;
  localparam ROUND_W = GRAD_W + 1;
  localparam SUM_W = GRAD_W + 2;

  // Rounding offset and leakage
  wire [ROUND_W-1:0] grad_ext = {grad[GRAD_W-1], grad};
  wire signed [COEF_W-1:0] word_signed = word;
  wire signed [COEF_W-1:0] word_shifted = word_signed >>> leak;
  wire [COEF_W-1:0] leak_term = (leak == {`CEC_LEAK_W{1'b0}}) ? {COEF_W{1'b0}} : word_shifted;

  // Round half to even: add one less than half a step, plus the lowest bit
  // that the shift keeps. Rounding every tie up would push the small updates
  // of a converged filter one way, and the idle taps of a long canceller drift.
  wire step_on = (step != {`CEC_SHIFT_W{1'b0}});
  wire [`CEC_SHIFT_W-1:0] round_pos = step - 1'b1;
  wire kept_lsb = (step >= ROUND_W) ? grad[GRAD_W-1] : grad_ext[step];
  wire [ROUND_W-1:0] below_half = step_on ? ~({ROUND_W{1'b1}} << round_pos) : {ROUND_W{1'b0}};
  wire [ROUND_W-1:0] kept_odd = {{(ROUND_W - 1) {1'b0}}, step_on & kept_lsb};

  reg [ROUND_W-1:0] rounded_reg;
  reg [COEF_W-1:0] base_reg;
  reg [`CEC_SHIFT_W-1:0] step_reg;
  reg negate_reg;

  always @(posedge clk) begin
    rounded_reg <= grad_ext + below_half + kept_odd;
    base_reg <= word - leak_term;
    step_reg <= step;
    negate_reg <= negate;
  end

  // Step shift
  wire signed [ROUND_W-1:0] rounded_signed = rounded_reg;
  reg         [ROUND_W-1:0] delta_reg;
  reg         [ COEF_W-1:0] base_delay_reg;
  reg                       negate_delay_reg;

  always @(posedge clk) begin
    delta_reg <= rounded_signed >>> step_reg;
    base_delay_reg <= base_reg;
    negate_delay_reg <= negate_reg;
  end

  // Signed sum
  //
  // The equalizer subtracts the delta. We fold the negation into the adder as
  // inverted bits plus a carry in, to keep a second carry chain out of this stage.
  wire [SUM_W-1:0] delta_ext = {delta_reg[ROUND_W-1], delta_reg};
  wire [SUM_W-1:0] delta_flip = delta_ext ^ {SUM_W{negate_delay_reg}};
  wire [SUM_W-1:0] base_ext = {{(SUM_W - COEF_W) {base_delay_reg[COEF_W-1]}}, base_delay_reg};
  wire [SUM_W-1:0] carry_in = {{(SUM_W - 1) {1'b0}}, negate_delay_reg};
  reg  [SUM_W-1:0] sum_reg;

  always @(posedge clk) begin
    sum_reg <= base_ext + delta_flip + carry_in;
  end

  // Saturation to the word
  wire sum_high_ones = &sum_reg[SUM_W-1:COEF_W-1];
  wire sum_high_zeros = ~|sum_reg[SUM_W-1:COEF_W-1];

  assign clamped = ~(sum_high_ones | sum_high_zeros);
  assign word_next = !clamped ? sum_reg[COEF_W-1:0] :
      sum_reg[SUM_W-1] ? {1'b1, {(COEF_W - 1) {1'b0}}} : {1'b0, {(COEF_W - 1) {1'b1}}};

endmodule
