// Assertions for the feed-forward array

`include "cec_defs.vh"

module cec_ff_array_chk (
    input wire                                    clk,
    input wire                                    rst,
    input wire                                    row_valid,
    input wire                                    row_first,
    input wire                                    row_last,
    input wire                                    row_phase,
    input wire                                    z_valid,
    input wire                                    z_phase,
    input wire [                             6:0] lane_count,
    input wire                                    acc_update,
    input wire                                    acc_first,
    input wire [`CEC_SYMS*(`CEC_EC_PROD_W+3)-1:0] ec_sum,
    input wire [`CEC_SYMS*(`CEC_FF_PROD_W+1)-1:0] ff_sum,
    input wire [        `CEC_SYMS*`CEC_ACC_W-1:0] ec_acc,
    input wire [        `CEC_SYMS*`CEC_ACC_W-1:0] ff_acc
);

  localparam ACC_W = `CEC_ACC_W;
  localparam EC_SUM_W = `CEC_EC_PROD_W + 3;
  localparam FF_SUM_W = `CEC_FF_PROD_W + 1;
  localparam Z_LATENCY = 7;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // Row bus framing
  row_first_needs_valid :
  assert property (row_first |-> row_valid);
  row_last_needs_valid :
  assert property (row_last |-> row_valid);

  // Fixed latency from the last row to the bundle
  z_follows_last_row :
  assert property (row_valid && row_last |-> ##Z_LATENCY z_valid && z_phase == $past(
      row_phase, Z_LATENCY
  ));
  z_only_after_last_row :
  assert property (z_valid |-> $past(row_valid && row_last, Z_LATENCY));

  // Lane count
  lane_count_idle_zero :
  assert property (!row_valid |-> lane_count == 7'd0);
  lane_count_range :
  assert property (lane_count[2:0] == 3'd0 && lane_count <= 7'd64);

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
      assert property (acc_update && !acc_first |-> ec_total[ACC_W] == ec_total[ACC_W-1]);
      ff_acc_no_wrap :
      assert property (acc_update && !acc_first |-> ff_total[ACC_W] == ff_total[ACC_W-1]);
    end
  endgenerate

endmodule

bind cec_ff_array cec_ff_array_chk u_cec_ff_array_chk (
    .clk       (clk),
    .rst       (rst),
    .row_valid (row_valid),
    .row_first (row_first),
    .row_last  (row_last),
    .row_phase (row_phase),
    .z_valid   (z_valid),
    .z_phase   (z_phase),
    .lane_count(lane_count),
    .acc_update(valid_pipe_reg[3]),
    .acc_first (first_pipe_reg[3]),
    .ec_sum    (ec_sum_reg),
    .ff_sum    (ff_sum_reg),
    .ec_acc    (ec_acc_reg),
    .ff_acc    (ff_acc_reg)
);
