// Summing stages of the feed-forward array. Per symbol an adder tree adds the
// row's six echo products and two equalizer products, and two 40-bit
// accumulators take the row sums of the slot. After the slot's last row the
// sums are rounded, the echo estimate is subtracted and the eight z values
// are saturated.

`include "cec_defs.vh"

module cec_ff_sum (
    input  wire                                                 clk,
    input  wire [`CEC_EC_PER_ROW*`CEC_SYMS*`CEC_EC_PROD_W-1:0] ec_products,
    input  wire [`CEC_FF_PER_ROW*`CEC_SYMS*`CEC_FF_PROD_W-1:0] ff_products,
    input  wire [                                `CEC_SYMS-1:0] product_valid,
    input  wire [                                `CEC_SYMS-1:0] sum_valid,
    input  wire [                                `CEC_SYMS-1:0] sum_first,
    input  wire [                                `CEC_SYMS-1:0] final_take,
    input  wire [                                `CEC_SYMS-1:0] z_take,
    input  wire [                               `CEC_PAM_W-1:0] final_pam,
    output reg  [                       `CEC_SYMS*`CEC_Z_W-1:0] z_values,
    output reg  [                       `CEC_SYMS*`CEC_Z_W-1:0] z_est,
    output reg  [                                `CEC_SYMS-1:0] z_sat
);

  localparam EC_WORDS = `CEC_EC_PER_ROW;
  localparam FF_WORDS = `CEC_FF_PER_ROW;
  localparam EC_SUM_W = `CEC_EC_PROD_W + 3;
  localparam FF_SUM_W = `CEC_FF_PROD_W + 1;
  localparam ACC_W = `CEC_ACC_W;
  localparam ROUND_W = ACC_W - `CEC_FF_ROUND;
  localparam DIFF_W = ACC_W + 1;
  localparam Z_W = `CEC_Z_W;
  localparam signed [DIFF_W-1:0] Z_MAX = (1 <<< (Z_W - 1)) - 1;
  localparam signed [DIFF_W-1:0] Z_MIN = -(1 <<< (Z_W - 1));

  // Row sums and accumulators
  reg        [`CEC_SYMS*EC_SUM_W-1:0] ec_row_sum;
  reg        [`CEC_SYMS*FF_SUM_W-1:0] ff_row_sum;
  reg        [`CEC_SYMS*EC_SUM_W-1:0] ec_sum_reg;
  reg        [`CEC_SYMS*FF_SUM_W-1:0] ff_sum_reg;
  reg        [   `CEC_SYMS*ACC_W-1:0] ec_acc_reg;
  reg        [   `CEC_SYMS*ACC_W-1:0] ff_acc_reg;
  reg        [   `CEC_SYMS*ACC_W-1:0] ec_acc_next;
  reg        [   `CEC_SYMS*ACC_W-1:0] ff_acc_next;

  // Final sums of the finished slot
  reg        [ `CEC_SYMS*ROUND_W-1:0] ff_round_reg;
  reg        [   `CEC_SYMS*ACC_W-1:0] ec_final_reg;

  reg signed [            DIFF_W-1:0] difference;
  reg signed [            DIFF_W-1:0] estimate;
  reg        [     `CEC_SYMS*Z_W-1:0] z_values_next;
  reg        [     `CEC_SYMS*Z_W-1:0] z_est_next;
  reg        [         `CEC_SYMS-1:0] z_sat_next;

  // Adder trees, one per symbol and filter
  always @(*) begin : adder_tree
    integer j;
    integer s;
    ec_row_sum = {`CEC_SYMS * EC_SUM_W{1'b0}};
    ff_row_sum = {`CEC_SYMS * FF_SUM_W{1'b0}};
    for (s = 0; s < `CEC_SYMS; s = s + 1) begin
      for (j = 0; j < EC_WORDS; j = j + 1) begin
        ec_row_sum[s*EC_SUM_W+:EC_SUM_W] = ec_row_sum[s*EC_SUM_W+:EC_SUM_W] +
            ec_extend(ec_products, j, s);
      end
      for (j = 0; j < FF_WORDS; j = j + 1) begin
        ff_row_sum[s*FF_SUM_W+:FF_SUM_W] = ff_row_sum[s*FF_SUM_W+:FF_SUM_W] +
            ff_extend(ff_products, j, s);
      end
    end
  end

  always @(posedge clk) begin : row_sum_load
    integer s;
    for (s = 0; s < `CEC_SYMS; s = s + 1) begin
      if (product_valid[s]) begin
        ec_sum_reg[s*EC_SUM_W+:EC_SUM_W] <= ec_row_sum[s*EC_SUM_W+:EC_SUM_W];
        ff_sum_reg[s*FF_SUM_W+:FF_SUM_W] <= ff_row_sum[s*FF_SUM_W+:FF_SUM_W];
      end
    end
  end

  function automatic [EC_SUM_W-1:0] ec_extend;
    input [EC_WORDS*`CEC_SYMS*`CEC_EC_PROD_W-1:0] products;
    input integer word;
    input integer symbol;
    reg [`CEC_EC_PROD_W-1:0] product;
    begin
      product   = products[(word*`CEC_SYMS+symbol)*`CEC_EC_PROD_W+:`CEC_EC_PROD_W];
      ec_extend = {{(EC_SUM_W - `CEC_EC_PROD_W) {product[`CEC_EC_PROD_W-1]}}, product};
    end
  endfunction

  function automatic [FF_SUM_W-1:0] ff_extend;
    input [FF_WORDS*`CEC_SYMS*`CEC_FF_PROD_W-1:0] products;
    input integer word;
    input integer symbol;
    reg [`CEC_FF_PROD_W-1:0] product;
    begin
      product   = products[(word*`CEC_SYMS+symbol)*`CEC_FF_PROD_W+:`CEC_FF_PROD_W];
      ff_extend = {{(FF_SUM_W - `CEC_FF_PROD_W) {product[`CEC_FF_PROD_W-1]}}, product};
    end
  endfunction

  // Accumulate
  always @(*) begin : accumulate
    integer s;
    for (s = 0; s < `CEC_SYMS; s = s + 1) begin
      if (sum_first[s]) begin
        ec_acc_next[s*ACC_W+:ACC_W] = {
          {(ACC_W - EC_SUM_W) {ec_sum_reg[s*EC_SUM_W+EC_SUM_W-1]}}, ec_sum_reg[s*EC_SUM_W+:EC_SUM_W]
        };
        ff_acc_next[s*ACC_W+:ACC_W] = {
          {(ACC_W - FF_SUM_W) {ff_sum_reg[s*FF_SUM_W+FF_SUM_W-1]}}, ff_sum_reg[s*FF_SUM_W+:FF_SUM_W]
        };
      end else begin
        ec_acc_next[s*ACC_W+:ACC_W] = ec_acc_reg[s*ACC_W+:ACC_W] +
            {{(ACC_W - EC_SUM_W) {ec_sum_reg[s*EC_SUM_W+EC_SUM_W-1]}},
             ec_sum_reg[s*EC_SUM_W+:EC_SUM_W]};
        ff_acc_next[s*ACC_W+:ACC_W] = ff_acc_reg[s*ACC_W+:ACC_W] +
            {{(ACC_W - FF_SUM_W) {ff_sum_reg[s*FF_SUM_W+FF_SUM_W-1]}},
             ff_sum_reg[s*FF_SUM_W+:FF_SUM_W]};
      end
    end
  end

  always @(posedge clk) begin : acc_load
    integer s;
    for (s = 0; s < `CEC_SYMS; s = s + 1) begin
      if (sum_valid[s]) begin
        ec_acc_reg[s*ACC_W+:ACC_W] <= ec_acc_next[s*ACC_W+:ACC_W];
        ff_acc_reg[s*ACC_W+:ACC_W] <= ff_acc_next[s*ACC_W+:ACC_W];
      end
    end
  end

  // Final-sum register, so that the next slot's first row can reload the
  // accumulators in the cycle right after this slot's last row
  always @(posedge clk) begin : final_sum
    integer s;
    for (s = 0; s < `CEC_SYMS; s = s + 1) begin
      if (final_take[s]) begin
        ff_round_reg[s*ROUND_W+:ROUND_W] <= round_sum(ff_acc_reg[s*ACC_W+:ACC_W]);
        ec_final_reg[s*ACC_W+:ACC_W] <= ec_acc_reg[s*ACC_W+:ACC_W];
      end
    end
  end

  function automatic [ROUND_W-1:0] round_sum;
    input [ACC_W-1:0] value;
    // The rounding drops the low bits, and the top bit is a plain sign copy.
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed [ACC_W:0] biased;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      biased = $signed({value[ACC_W-1], value}) + (1 <<< (`CEC_FF_ROUND - 1));
      round_sum = biased[`CEC_FF_ROUND+:ROUND_W];
    end
  endfunction

  // Echo taps are scaled by the PAM order, so the estimate drops P bits
  function automatic signed [DIFF_W-1:0] round_echo;
    input [ACC_W-1:0] value;
    input [`CEC_PAM_W-1:0] pam;
    reg signed [DIFF_W-1:0] wide;
    begin
      wide = $signed({{(DIFF_W - ACC_W) {value[ACC_W-1]}}, value});
      case (pam)
        2'd0: round_echo = wide;
        2'd1: round_echo = (wide + 1) >>> 1;
        2'd2: round_echo = (wide + 2) >>> 2;
        default: round_echo = (wide + 4) >>> 3;
      endcase
    end
  endfunction

  // Subtract and saturate
  always @(*) begin : saturate
    integer s;
    z_values_next = {`CEC_SYMS * Z_W{1'b0}};
    z_est_next = {`CEC_SYMS * Z_W{1'b0}};
    z_sat_next = {`CEC_SYMS{1'b0}};
    for (s = 0; s < `CEC_SYMS; s = s + 1) begin
      estimate = round_echo(ec_final_reg[s*ACC_W+:ACC_W], final_pam);
      difference = {{(DIFF_W - ROUND_W) {ff_round_reg[s*ROUND_W+ROUND_W-1]}},
                    ff_round_reg[s*ROUND_W+:ROUND_W]} - estimate;
      if (difference > Z_MAX) begin
        z_values_next[s*Z_W+:Z_W] = Z_MAX[Z_W-1:0];
        z_sat_next[s] = 1'b1;
      end else if (difference < Z_MIN) begin
        z_values_next[s*Z_W+:Z_W] = Z_MIN[Z_W-1:0];
        z_sat_next[s] = 1'b1;
      end else begin
        z_values_next[s*Z_W+:Z_W] = difference[Z_W-1:0];
      end
      if (estimate > Z_MAX) begin
        z_est_next[s*Z_W+:Z_W] = Z_MAX[Z_W-1:0];
        z_sat_next[s] = 1'b1;
      end else if (estimate < Z_MIN) begin
        z_est_next[s*Z_W+:Z_W] = Z_MIN[Z_W-1:0];
        z_sat_next[s] = 1'b1;
      end else begin
        z_est_next[s*Z_W+:Z_W] = estimate[Z_W-1:0];
      end
    end
  end

  always @(posedge clk) begin : z_load
    integer s;
    for (s = 0; s < `CEC_SYMS; s = s + 1) begin
      if (z_take[s]) begin
        z_values[s*Z_W+:Z_W] <= z_values_next[s*Z_W+:Z_W];
        z_est[s*Z_W+:Z_W] <= z_est_next[s*Z_W+:Z_W];
        z_sat[s] <= z_sat_next[s];
      end
    end
  end

endmodule
