// Assertions for the summing stages of the feed-forward array

`include "cec_defs.vh"

module cec_ff_sum_chk (
    input wire                        clk,
    input wire                        acc_update,
    input wire                        acc_first,
    input wire [`CEC_EC_PROD_W+3-1:0] ec_sum,
    input wire [`CEC_FF_PROD_W+1-1:0] ff_sum,
    input wire [     `CEC_ACC_W-1:0] ec_acc,
    input wire [     `CEC_ACC_W-1:0] ff_acc
);

  localparam ACC_W = `CEC_ACC_W;

  default clocking cb @(posedge clk);
  endclocking

  // Accumulators never leave the signed 40-bit range
  wire signed [ACC_W:0] ec_total = $signed({ec_acc[ACC_W-1], ec_acc}) + $signed(ec_sum);
  wire signed [ACC_W:0] ff_total = $signed({ff_acc[ACC_W-1], ff_acc}) + $signed(ff_sum);

  ec_acc_no_wrap :
  assert property (acc_update && !acc_first |-> ec_total[ACC_W] == ec_total[ACC_W-1]);
  ff_acc_no_wrap :
  assert property (acc_update && !acc_first |-> ff_total[ACC_W] == ff_total[ACC_W-1]);

endmodule

bind cec_ff_sum cec_ff_sum_chk u_cec_ff_sum_chk (
    .clk       (clk),
    .acc_update(sum_valid),
    .acc_first (sum_first),
    .ec_sum    (ec_sum_reg),
    .ff_sum    (ff_sum_reg),
    .ec_acc    (ec_acc_reg),
    .ff_acc    (ff_acc_reg)
);
