// Active configuration copies, two per port
//
// An accepted configuration is written with its rows and slot length into the
// copy of the port's new generation, and the scheduler reads the copy of the
// generation it issues. The RAM output is registered before it leaves, so the
// data follows the address by two cycles.
`include "cec_defs.vh"

module cec_ctrl_admit_active (
    input  wire                                        clk,
    input  wire                                        finish_config,
    input  wire [                       `CEC_PORT_W:0] new_entry,
    input  wire [`CEC_CFG_W-`CEC_ROW_W-`CEC_LEN_W-1:0] cand_reg,
    input  wire [                      `CEC_ROW_W-1:0] rows,
    input  wire [                      `CEC_LEN_W-1:0] slot_len,
    input  wire [                     `CEC_PORT_W-1:0] cfg_rd_port,
    input  wire                                        cfg_rd_gen,
    output wire [                      `CEC_CFG_W-1:0] cfg_rd_data
);

  wire [`CEC_CFG_W-1:0] active_rd_data;
  reg  [`CEC_CFG_W-1:0] cfg_rd_reg;

  cec_ram_2p #(
      .WIDTH (`CEC_CFG_W),
      .DEPTH (2 * `CEC_NUM_PORTS),
      .ADDR_W(`CEC_PORT_W + 1)
  ) u_active_ram (
      .clk    (clk),
      .wr_en  (finish_config),
      .wr_addr(new_entry),
      .wr_data({slot_len, rows, cand_reg}),
      .wr_mask({`CEC_CFG_W{1'b1}}),
      .rd_en  (1'b1),
      .rd_addr({cfg_rd_port, cfg_rd_gen}),
      .rd_data(active_rd_data)
  );

  always @(posedge clk) begin
    cfg_rd_reg <= active_rd_data;
  end

  assign cfg_rd_data = cfg_rd_reg;

endmodule
