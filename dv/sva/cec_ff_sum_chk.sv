// Assertions for the summing stages of the feed-forward array

`include "cec_defs.vh"

module cec_ff_sum_chk (
    input wire                                    clk,
    input wire [                   `CEC_SYMS-1:0] acc_update,
    input wire [                   `CEC_SYMS-1:0] acc_first,
    input wire [`CEC_SYMS*(`CEC_EC_PROD_W+3)-1:0] ec_sum,
    input wire [`CEC_SYMS*(`CEC_FF_PROD_W+1)-1:0] ff_sum,
    input wire [        `CEC_SYMS*`CEC_ACC_W-1:0] ec_acc,
    input wire [        `CEC_SYMS*`CEC_ACC_W-1:0] ff_acc
);

  localparam ACC_W = `CEC_ACC_W;
  localparam EC_SUM_W = `CEC_EC_PROD_W + 3;
  localparam FF_SUM_W = `CEC_FF_PROD_W + 1;

  default clocking cb @(posedge clk);
  endclocking

  // Accumulators never leave the signed 40-bit range
  genvar s;
  generate
    for (s = 0; s < `CEC_SYMS; s = s + 1) begin : g_symbol
      wire signed [ACC_W:0] ec_total = $signed(
          {ec_acc[s*ACC_W+ACC_W-1], ec_acc[s*ACC_W+:ACC_W]}
      ) + $signed(
          ec_sum[s*EC_SUM_W+:EC_SUM_W]
      );
      wire signed [ACC_W:0] ff_total = $signed(
          {ff_acc[s*ACC_W+ACC_W-1], ff_acc[s*ACC_W+:ACC_W]}
      ) + $signed(
          ff_sum[s*FF_SUM_W+:FF_SUM_W]
      );

      ec_acc_no_wrap :
      assert property (acc_update[s] && !acc_first[s] |-> ec_total[ACC_W] == ec_total[ACC_W-1]);
      ff_acc_no_wrap :
      assert property (acc_update[s] && !acc_first[s] |-> ff_total[ACC_W] == ff_total[ACC_W-1]);
    end
  endgenerate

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
