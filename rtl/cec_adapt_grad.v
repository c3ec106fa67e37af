// Gradient sum of one row word over the four error lanes

`include "cec_defs.vh"

module cec_adapt_grad #(
    parameter REGR_W = 16
) (
    input  wire                     clk,
    input  wire [4*`CEC_GERR_W-1:0] lane_err,
    input  wire [     4*REGR_W-1:0] regr_next,
    input  wire                     accumulate,
    output reg  [  `CEC_GRAD_W-1:0] grad_reg
);

  localparam LANES = 4;
  localparam ERR_W = `CEC_GERR_W;
  localparam GRAD_W = `CEC_GRAD_W;
  localparam PROD_W = ERR_W + REGR_W;
  localparam PAIR_W = PROD_W + 1;

  // Lane regressors
  reg [LANES*REGR_W-1:0] regr_reg;

  always @(posedge clk) begin
    regr_reg <= regr_next;
  end

  // Products, pairs and the half-row accumulation
  reg  [2*PAIR_W-1:0] pair_reg;
  wire [2*PAIR_W-1:0] pair_next;

  genvar e;
  generate
    if (REGR_W > 8) begin : g_wide
      // A 20 x 16 product does not close in one cycle, so we split the
      // regressor into a signed high byte and an unsigned low byte and add the
      // two partial products in the next stage.
      localparam HI_W = REGR_W - 8;
      localparam PHI_W = ERR_W + HI_W;
      localparam PLO_W = ERR_W + 9;

      reg  [ LANES*PHI_W-1:0] part_hi_reg;
      reg  [ LANES*PLO_W-1:0] part_lo_reg;
      wire [LANES*PROD_W-1:0] product;

      for (e = 0; e < LANES; e = e + 1) begin : g_lane
        wire signed [ERR_W-1:0] err = lane_err[e*ERR_W+:ERR_W];
        wire signed [HI_W-1:0] regr_hi = regr_reg[e*REGR_W+8+:HI_W];
        wire signed [8:0] regr_lo = {1'b0, regr_reg[e*REGR_W+:8]};
        wire signed [PHI_W-1:0] err_hi = {{HI_W{err[ERR_W-1]}}, err};
        wire signed [PHI_W-1:0] hi_ext = {{ERR_W{regr_hi[HI_W-1]}}, regr_hi};
        wire signed [PLO_W-1:0] err_lo = {{9{err[ERR_W-1]}}, err};
        wire signed [PLO_W-1:0] lo_ext = {{ERR_W{1'b0}}, regr_lo};
        wire signed [PHI_W-1:0] part_hi = err_hi * hi_ext;
        wire signed [PLO_W-1:0] part_lo = err_lo * lo_ext;
        wire [PHI_W-1:0] hi_q = part_hi_reg[e*PHI_W+:PHI_W];
        wire [PLO_W-1:0] lo_q = part_lo_reg[e*PLO_W+:PLO_W];

        always @(posedge clk) begin
          part_hi_reg[e*PHI_W+:PHI_W] <= part_hi;
          part_lo_reg[e*PLO_W+:PLO_W] <= part_lo;
        end

        assign product[e*PROD_W+:PROD_W] = {hi_q, 8'd0} + {{(PROD_W - PLO_W) {lo_q[PLO_W-1]}}, lo_q};
      end

      for (e = 0; e < 2; e = e + 1) begin : g_pair
        wire [PROD_W-1:0] first = product[2*e*PROD_W+:PROD_W];
        wire [PROD_W-1:0] second = product[(2*e+1)*PROD_W+:PROD_W];
        assign pair_next[e*PAIR_W+:PAIR_W] = {first[PROD_W-1], first} + {second[PROD_W-1], second};
      end
    end else begin : g_narrow
      reg [LANES*PROD_W-1:0] product_reg;

      for (e = 0; e < LANES; e = e + 1) begin : g_lane
        wire [ERR_W-1:0] err = lane_err[e*ERR_W+:ERR_W];
        wire [REGR_W-1:0] regr = regr_reg[e*REGR_W+:REGR_W];
        wire signed [PROD_W-1:0] err_ext = {{REGR_W{err[ERR_W-1]}}, err};
        wire signed [PROD_W-1:0] regr_ext = {{ERR_W{regr[REGR_W-1]}}, regr};
        wire signed [PROD_W-1:0] product = err_ext * regr_ext;

        always @(posedge clk) begin
          product_reg[e*PROD_W+:PROD_W] <= product;
        end
      end

      for (e = 0; e < 2; e = e + 1) begin : g_pair
        wire [PROD_W-1:0] first = product_reg[2*e*PROD_W+:PROD_W];
        wire [PROD_W-1:0] second = product_reg[(2*e+1)*PROD_W+:PROD_W];
        assign pair_next[e*PAIR_W+:PAIR_W] = {first[PROD_W-1], first} + {second[PROD_W-1], second};
      end
    end
  endgenerate

  always @(posedge clk) begin
    pair_reg <= pair_next;
  end

  // Row gradient
  wire [PAIR_W-1:0] pair_low = pair_reg[0+:PAIR_W];
  wire [PAIR_W-1:0] pair_high = pair_reg[PAIR_W+:PAIR_W];
  wire [GRAD_W-1:0] pair_low_ext = {{(GRAD_W - PAIR_W) {pair_low[PAIR_W-1]}}, pair_low};
  wire [GRAD_W-1:0] pair_high_ext = {{(GRAD_W - PAIR_W) {pair_high[PAIR_W-1]}}, pair_high};
  wire [GRAD_W-1:0] grad_prior = accumulate ? grad_reg : {GRAD_W{1'b0}};

  always @(posedge clk) begin
    grad_reg <= pair_low_ext + pair_high_ext + grad_prior;
  end

endmodule
