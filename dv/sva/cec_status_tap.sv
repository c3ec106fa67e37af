// Feedback-done, status request and stop events for the status word checks of the testbench
module cec_status_tap (
    input logic       clk,
    input logic       rst,
    input logic       fbs_done_valid,
    input logic [5:0] fbs_done_port,
    input logic       slot_rd_valid,
    input logic       stat_rd_valid,
    input logic [5:0] stat_rd_port,
    input logic [3:0] stat_rd_word
);

  import cec_tb_pkg::*;

  // Counts edges as the testbench top does, so both name a cycle alike
  longint cycle = 0;

  initial tap_bound = 1'b1;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst && fbs_done_valid) tap_done[fbs_done_port].push_back(cycle);
    if (!rst && stat_rd_valid) begin
      stat_request_t item;
      item.cycle  = cycle;
      item.port   = int'(stat_rd_port);
      item.word   = int'(stat_rd_word);
      item.behind = slot_rd_valid;
      tap_requests.push_back(item);
    end
  end

endmodule

module cec_stop_tap (
    input logic       clk,
    input logic       rst,
    input logic       stop_valid,
    input logic [5:0] stop_port
);

  import cec_tb_pkg::*;

  longint cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst && stop_valid) tap_stop[stop_port].push_back(cycle);
  end

endmodule

bind cec_loops cec_status_tap u_status_tap (
    .clk           (clk),
    .rst           (rst),
    .fbs_done_valid(fbs_done_valid),
    .fbs_done_port (fbs_done_port),
    .slot_rd_valid (slot_rd_valid),
    .stat_rd_valid (stat_rd_valid),
    .stat_rd_port  (stat_rd_port),
    .stat_rd_word  (stat_rd_word)
);

bind cec_afe_if cec_stop_tap u_stop_tap (
    .clk       (clk),
    .rst       (rst),
    .stop_valid(stop_valid),
    .stop_port (stop_port)
);
