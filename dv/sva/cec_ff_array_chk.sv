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
    input wire [                             4:0] valid_pipe,
    input wire                                    last_final,
    input wire                                    first_sum,
    input wire                                    final_valid,
    input wire [                   `CEC_SYMS-1:0] operand_valid,
    input wire [                   `CEC_SYMS-1:0] part_valid,
    input wire [                   `CEC_SYMS-1:0] product_valid,
    input wire [                   `CEC_SYMS-1:0] acc_update,
    input wire [                   `CEC_SYMS-1:0] acc_first,
    input wire [                   `CEC_SYMS-1:0] final_take,
    input wire [                   `CEC_SYMS-1:0] z_take
);

  localparam Z_LATENCY = 7;
  localparam META_STAGES = 3;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // Cycles since reset, so that no property looks back across it
  int unsigned since_reset;

  always_ff @(posedge clk) begin
    if (rst) since_reset <= 0;
    else if (since_reset < Z_LATENCY) since_reset <= since_reset + 1;
  end

  // Row bus framing. The row flags come through the coefficient store's
  // metadata registers, which are not reset, so they are checked once those
  // three stages hold rows from after the reset.
  row_first_needs_valid :
  assert property (since_reset >= META_STAGES && row_first |-> row_valid);
  row_last_needs_valid :
  assert property (since_reset >= META_STAGES && row_last |-> row_valid);

  // Fixed latency from the last row to the bundle
  z_follows_last_row :
  assert property (row_valid && row_last |-> ##Z_LATENCY z_valid && z_phase == $past(
      row_phase, Z_LATENCY
  ));
  z_only_after_last_row :
  assert property (z_valid |-> since_reset >= Z_LATENCY && $past(row_valid && row_last, Z_LATENCY));

  // Lane count
  lane_count_idle_zero :
  assert property (!row_valid |-> lane_count == 7'd0);
  lane_count_range :
  assert property (lane_count[2:0] == 3'd0 && lane_count <= 7'd64);

  // Group copies of the enables and the accumulator select
  localparam GROUPS = `CEC_SYMS;

  operand_valid_copies :
  assert property (operand_valid == {GROUPS{valid_pipe[0]}});
  part_valid_copies :
  assert property (part_valid == {GROUPS{valid_pipe[1]}});
  product_valid_copies :
  assert property (product_valid == {GROUPS{valid_pipe[2]}});
  sum_valid_copies :
  assert property (acc_update == {GROUPS{valid_pipe[3]}});
  final_take_copies :
  assert property (final_take == {GROUPS{valid_pipe[4] && last_final}});
  z_take_copies :
  assert property (z_take == {GROUPS{final_valid}});
  sum_first_copies :
  assert property (valid_pipe[3] |-> since_reset != 0 && acc_first == {GROUPS{$past(first_sum)}});

endmodule

bind cec_ff_array cec_ff_array_chk u_cec_ff_array_chk (
    .clk          (clk),
    .rst          (rst),
    .row_valid    (row_valid),
    .row_first    (row_first),
    .row_last     (row_last),
    .row_phase    (row_phase),
    .z_valid      (z_valid),
    .z_phase      (z_phase),
    .lane_count   (lane_count),
    .valid_pipe   (valid_pipe_reg),
    .last_final   (last_pipe_reg[4]),
    .first_sum    (first_pipe_reg[2]),
    .final_valid  (final_valid_reg),
    .operand_valid(operand_valid_reg),
    .part_valid   (part_valid_reg),
    .product_valid(product_valid_reg),
    .acc_update   (sum_valid_reg),
    .acc_first    (sum_first_reg),
    .final_take   (final_take_reg),
    .z_take       (z_take_reg)
);
