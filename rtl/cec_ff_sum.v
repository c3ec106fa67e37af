// Summing stages of the feed-forward array for one symbol. An adder tree adds
// the row's six echo products and two equalizer products, and two 40-bit
// accumulators take the row sums of the slot. After the slot's last row the
// sums are rounded, the echo estimate is subtracted and z is saturated.

`include "cec_defs.vh"

module cec_ff_sum (
    input  wire                                      clk,
    input  wire [`CEC_EC_PER_ROW*`CEC_EC_PROD_W-1:0] ec_products,
    input  wire [`CEC_FF_PER_ROW*`CEC_FF_PROD_W-1:0] ff_products,
    input  wire                                      product_valid,
    input  wire                                      sum_valid,
    input  wire                                      sum_first,
    input  wire                                      final_take,
    input  wire                                      z_take,
    input  wire [                    `CEC_PAM_W-1:0] slot_pam,
    output reg  [                      `CEC_Z_W-1:0] z_value,
    output reg  [                      `CEC_Z_W-1:0] z_est,
    output reg                                       z_sat
);

  localparam EC_WORDS = `CEC_EC_PER_ROW;
  localparam FF_WORDS = `CEC_FF_PER_ROW;
  localparam EC_PROD_W = `CEC_EC_PROD_W;
  localparam FF_PROD_W = `CEC_FF_PROD_W;
  localparam EC_SUM_W = EC_PROD_W + 3;
  localparam FF_SUM_W = FF_PROD_W + 1;
  localparam ACC_W = `CEC_ACC_W;
  localparam ROUND_W = ACC_W - `CEC_FF_ROUND;
  localparam DIFF_W = ACC_W + 1;
  localparam Z_W = `CEC_Z_W;
  localparam signed [DIFF_W-1:0] Z_MAX = (1 <<< (Z_W - 1)) - 1;
  localparam signed [DIFF_W-1:0] Z_MIN = -(1 <<< (Z_W - 1));

  // Row sums and accumulators
  reg        [  EC_SUM_W-1:0] ec_row_sum;
  reg        [  FF_SUM_W-1:0] ff_row_sum;
  reg        [  EC_SUM_W-1:0] ec_sum_reg;
  reg        [  FF_SUM_W-1:0] ff_sum_reg;
  reg        [     ACC_W-1:0] ec_acc_reg;
  reg        [     ACC_W-1:0] ff_acc_reg;
  reg        [     ACC_W-1:0] ec_acc_next;
  reg        [     ACC_W-1:0] ff_acc_next;

  // Final sums of the finished slot
  reg        [   ROUND_W-1:0] ff_round_reg;
  reg        [     ACC_W-1:0] ec_final_reg;
  reg        [`CEC_PAM_W-1:0] final_pam_reg;

  reg signed [    DIFF_W-1:0] difference;
  reg signed [    DIFF_W-1:0] estimate;
  reg        [       Z_W-1:0] z_value_next;
  reg        [       Z_W-1:0] z_est_next;
  reg                         z_sat_next;

  // Adder trees
  always @(*) begin : adder_tree
    integer j;
    reg [EC_PROD_W-1:0] ec_product;
    reg [FF_PROD_W-1:0] ff_product;
    ec_row_sum = {EC_SUM_W{1'b0}};
    ff_row_sum = {FF_SUM_W{1'b0}};
    for (j = 0; j < EC_WORDS; j = j + 1) begin
      ec_product = ec_products[j*EC_PROD_W+:EC_PROD_W];
      ec_row_sum = ec_row_sum + {{(EC_SUM_W - EC_PROD_W) {ec_product[EC_PROD_W-1]}}, ec_product};
    end
    for (j = 0; j < FF_WORDS; j = j + 1) begin
      ff_product = ff_products[j*FF_PROD_W+:FF_PROD_W];
      ff_row_sum = ff_row_sum + {{(FF_SUM_W - FF_PROD_W) {ff_product[FF_PROD_W-1]}}, ff_product};
    end
  end

  always @(posedge clk) begin
    if (product_valid) begin
      ec_sum_reg <= ec_row_sum;
      ff_sum_reg <= ff_row_sum;
    end
  end

  // Accumulate
  wire [ACC_W-1:0] ec_sum_ext = {{(ACC_W - EC_SUM_W) {ec_sum_reg[EC_SUM_W-1]}}, ec_sum_reg};
  wire [ACC_W-1:0] ff_sum_ext = {{(ACC_W - FF_SUM_W) {ff_sum_reg[FF_SUM_W-1]}}, ff_sum_reg};

  always @(*) begin
    if (sum_first) begin
      ec_acc_next = ec_sum_ext;
      ff_acc_next = ff_sum_ext;
    end else begin
      ec_acc_next = ec_acc_reg + ec_sum_ext;
      ff_acc_next = ff_acc_reg + ff_sum_ext;
    end
  end

  always @(posedge clk) begin
    if (sum_valid) begin
      ec_acc_reg <= ec_acc_next;
      ff_acc_reg <= ff_acc_next;
    end
  end

  // Final-sum register, so that the next slot's first row can reload the
  // accumulators in the cycle right after this slot's last row
  always @(posedge clk) begin
    if (final_take) begin
      ff_round_reg  <= round_sum(ff_acc_reg);
      ec_final_reg  <= ec_acc_reg;
      final_pam_reg <= slot_pam;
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
  always @(*) begin
    estimate   = round_echo(ec_final_reg, final_pam_reg);
    difference = {{(DIFF_W - ROUND_W) {ff_round_reg[ROUND_W-1]}}, ff_round_reg} - estimate;
    z_sat_next = 1'b0;
    if (difference > Z_MAX) begin
      z_value_next = Z_MAX[Z_W-1:0];
      z_sat_next   = 1'b1;
    end else if (difference < Z_MIN) begin
      z_value_next = Z_MIN[Z_W-1:0];
      z_sat_next   = 1'b1;
    end else begin
      z_value_next = difference[Z_W-1:0];
    end
    if (estimate > Z_MAX) begin
      z_est_next = Z_MAX[Z_W-1:0];
      z_sat_next = 1'b1;
    end else if (estimate < Z_MIN) begin
      z_est_next = Z_MIN[Z_W-1:0];
      z_sat_next = 1'b1;
    end else begin
      z_est_next = estimate[Z_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (z_take) begin
      z_value <= z_value_next;
      z_est   <= z_est_next;
      z_sat   <= z_sat_next;
    end
  end

endmodule
