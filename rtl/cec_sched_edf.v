// Earliest-deadline pick over all ports, three register stages
`include "cec_defs.vh"

module cec_sched_edf (
    input  wire                                clk,
    input  wire                                rst,
    input  wire [          `CEC_NUM_PORTS-1:0] cand_valid,
    input  wire [`CEC_NUM_PORTS*`CEC_TS_W-1:0] cand_deadline,
    input  wire [          `CEC_NUM_PORTS-1:0] cand_gen,
    output wire                                win_valid,
    output wire [             `CEC_PORT_W-1:0] win_port,
    output wire                                win_gen
);

  // Node: {valid, deadline, gen, port}
  localparam NODE_W = 1 + `CEC_TS_W + 1 + `CEC_PORT_W;
  localparam STAGE1_NODES = (`CEC_NUM_PORTS + 3) / 4;
  localparam STAGE2_NODES = (STAGE1_NODES + 3) / 4;
  localparam LEAVES = 4 * STAGE1_NODES;
  localparam STAGE1_INPUTS = 4 * STAGE2_NODES;
  localparam STAGE3_INPUTS = 3;

  // Each node compares all pairs of its inputs at once and keeps the input
  // that wins every pair, so a stage costs one compare instead of two in a
  // row. The lower input wins unless the higher one has a strictly earlier
  // deadline, which sends ties to the lower port. Only the sign of the modulo
  // difference is used.
  /* verilator lint_off UNUSEDSIGNAL */
  function first_wins;
    input [NODE_W-1:0] first;
    input [NODE_W-1:0] second;
    reg [`CEC_TS_W-1:0] diff;
    begin
      diff = second[NODE_W-2-:`CEC_TS_W] - first[NODE_W-2-:`CEC_TS_W];
      first_wins = first[NODE_W-1] && (!second[NODE_W-1] || !diff[`CEC_TS_W-1]);
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function [NODE_W-1:0] pick4;
    input [NODE_W-1:0] node0;
    input [NODE_W-1:0] node1;
    input [NODE_W-1:0] node2;
    input [NODE_W-1:0] node3;
    reg win01, win02, win03, win12, win13, win23;
    begin
      win01 = first_wins(node0, node1);
      win02 = first_wins(node0, node2);
      win03 = first_wins(node0, node3);
      win12 = first_wins(node1, node2);
      win13 = first_wins(node1, node3);
      win23 = first_wins(node2, node3);
      pick4 = ({NODE_W{win01 && win02 && win03}} & node0) |
          ({NODE_W{!win01 && win12 && win13}} & node1) |
          ({NODE_W{!win02 && !win12 && win23}} & node2) |
          ({NODE_W{!win03 && !win13 && !win23}} & node3);
    end
  endfunction

  function [NODE_W-1:0] pick3;
    input [NODE_W-1:0] node0;
    input [NODE_W-1:0] node1;
    input [NODE_W-1:0] node2;
    reg win01, win02, win12;
    begin
      win01 = first_wins(node0, node1);
      win02 = first_wins(node0, node2);
      win12 = first_wins(node1, node2);
      pick3 = ({NODE_W{win01 && win02}} & node0) | ({NODE_W{!win01 && win12}} & node1) |
          ({NODE_W{!win02 && !win12}} & node2);
    end
  endfunction

  // Leaves
  // A port count that does not fill the tree (formal builds only) pads each
  // stage with empty nodes, so the tree keeps its three stages.
  wire [NODE_W-1:0] leaf[0:LEAVES-1];

  genvar p;
  generate
    for (p = 0; p < LEAVES; p = p + 1) begin : g_leaf
      if (p < `CEC_NUM_PORTS) begin : g_port
        assign leaf[p] = {
          cand_valid[p], cand_deadline[p*`CEC_TS_W+:`CEC_TS_W], cand_gen[p], p[`CEC_PORT_W-1:0]
        };
      end else begin : g_empty
        assign leaf[p] = {NODE_W{1'b0}};
      end
    end
  endgenerate

  // Stage 1, 48 to 12
  reg [NODE_W-1:0] stage1_reg[0:STAGE1_NODES-1];

  integer i;
  always @(posedge clk) begin
    for (i = 0; i < STAGE1_NODES; i = i + 1) begin
      stage1_reg[i] <= pick4(leaf[4*i], leaf[4*i+1], leaf[4*i+2], leaf[4*i+3]);
      if (rst) begin
        stage1_reg[i][NODE_W-1] <= 1'b0;
      end
    end
  end

  // Stage 2, 12 to 3
  wire [NODE_W-1:0] stage1_node[0:STAGE1_INPUTS-1];
  reg  [NODE_W-1:0] stage2_reg [ 0:STAGE2_NODES-1];

  generate
    for (p = 0; p < STAGE1_INPUTS; p = p + 1) begin : g_stage1_node
      if (p < STAGE1_NODES) begin : g_node
        assign stage1_node[p] = stage1_reg[p];
      end else begin : g_empty
        assign stage1_node[p] = {NODE_W{1'b0}};
      end
    end
  endgenerate

  integer j;
  always @(posedge clk) begin
    for (j = 0; j < STAGE2_NODES; j = j + 1) begin
      stage2_reg[j] <= pick4(
          stage1_node[4*j], stage1_node[4*j+1], stage1_node[4*j+2], stage1_node[4*j+3]
      );
      if (rst) begin
        stage2_reg[j][NODE_W-1] <= 1'b0;
      end
    end
  end

  // Stage 3, 3 to 1
  wire [NODE_W-1:0] stage2_node[0:STAGE3_INPUTS-1];
  reg  [NODE_W-1:0] win_reg;

  generate
    for (p = 0; p < STAGE3_INPUTS; p = p + 1) begin : g_stage2_node
      if (p < STAGE2_NODES) begin : g_node
        assign stage2_node[p] = stage2_reg[p];
      end else begin : g_empty
        assign stage2_node[p] = {NODE_W{1'b0}};
      end
    end
  endgenerate

  always @(posedge clk) begin
    win_reg <= pick3(stage2_node[0], stage2_node[1], stage2_node[2]);
    if (rst) begin
      win_reg[NODE_W-1] <= 1'b0;
    end
  end

  assign win_valid = win_reg[NODE_W-1];
  assign win_gen   = win_reg[`CEC_PORT_W];
  assign win_port  = win_reg[`CEC_PORT_W-1:0];

endmodule
