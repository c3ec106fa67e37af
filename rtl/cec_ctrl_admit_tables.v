// Port and excess tables of admission
//
// The port table holds the region, load term and tap lengths of every port's
// current configuration, and the excess table the surplus that a change from a
// larger load still owes. A commit reads the port table, the pending stage reads
// the excess table, and a release reads both in a cycle that the other two leave
// free. An accepted configuration writes both at its finish.
`include "cec_defs.vh"

module cec_ctrl_admit_tables #(
    parameter BASE_W      = `CEC_POOL_ADDR_W - $clog2(`CEC_REGION_ALIGN),
    parameter END_W       = BASE_W + 1,
    parameter TAPS_W      = `CEC_NEC_W + `CEC_NFF_W + `CEC_NFB_W,
    parameter PORT_WORD_W = END_W + BASE_W + `CEC_LOAD_W + TAPS_W
) (
    input  wire                   clk,
    input  wire                   shadow_rd_en,
    input  wire [`CEC_PORT_W-1:0] commit_port,
    input  wire                   issue_valid,
    input  wire [`CEC_PORT_W-1:0] issue_port,
    input  wire                   release_read,
    input  wire [`CEC_PORT_W-1:0] release_port,
    input  wire                   finish_config,
    input  wire [`CEC_PORT_W-1:0] eval_port,
    input  wire [      END_W-1:0] new_end,
    input  wire [     BASE_W-1:0] new_base,
    input  wire [`CEC_LOAD_W-1:0] u_new,
    input  wire [     TAPS_W-1:0] cand_taps,
    input  wire [`CEC_LOAD_W-1:0] surplus,
    output wire [PORT_WORD_W-1:0] port_word,
    output wire [`CEC_LOAD_W-1:0] excess_word
);

  // Port table, read by a commit and by a release
  wire port_rd_en = shadow_rd_en || release_read;
  wire [`CEC_PORT_W-1:0] port_rd_addr = shadow_rd_en ? commit_port : release_port;

  cec_ram_2p #(
      .WIDTH (PORT_WORD_W),
      .DEPTH (`CEC_NUM_PORTS),
      .ADDR_W(`CEC_PORT_W)
  ) u_port_ram (
      .clk    (clk),
      .wr_en  (finish_config),
      .wr_addr(eval_port),
      .wr_data({new_end, new_base, u_new, cand_taps}),
      .wr_mask({PORT_WORD_W{1'b1}}),
      .rd_en  (port_rd_en),
      .rd_addr(port_rd_addr),
      .rd_data(port_word)
  );

  // Excess table, read by the pending stage and by a release
  wire excess_rd_en = issue_valid || release_read;
  wire [`CEC_PORT_W-1:0] excess_rd_addr = issue_valid ? issue_port : release_port;

  cec_ram_2p #(
      .WIDTH (`CEC_LOAD_W),
      .DEPTH (`CEC_NUM_PORTS),
      .ADDR_W(`CEC_PORT_W)
  ) u_excess_ram (
      .clk    (clk),
      .wr_en  (finish_config),
      .wr_addr(eval_port),
      .wr_data(surplus),
      .wr_mask({`CEC_LOAD_W{1'b1}}),
      .rd_en  (excess_rd_en),
      .rd_addr(excess_rd_addr),
      .rd_data(excess_word)
  );

endmodule
