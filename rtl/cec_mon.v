// Per-port monitors: MSE, residual echo power, echo estimate power,
// convergence count and the far-end mark of echo-training blocks.
//
// Each port's state sits in a two-port RAM (cec_mon_state) that is read when
// the port's slot issues and written once after the block has left the
// feedback unit. The two feedback phases each keep their own contexts and
// square one symbol a cycle. Status reads share the RAM read port.
`include "cec_defs.vh"

module cec_mon (
    input  wire                             clk,
    input  wire                             rst,
    input  wire                             slot_valid,
    // Only the port, per-block fields, mode and MON of the descriptor are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [          `CEC_DESC_W-1:0] slot_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                             slot_rd_valid,
    input  wire [          `CEC_PORT_W-1:0] slot_rd_port,
    input  wire                             z_valid,
    input  wire                             z_phase,
    input  wire [   `CEC_SYMS*`CEC_Z_W-1:0] z_values,
    input  wire [   `CEC_SYMS*`CEC_Z_W-1:0] z_est,
    input  wire                             fbw_valid,
    input  wire [          `CEC_PORT_W-1:0] fbw_port,
    input  wire [`CEC_SYMS*`CEC_GERR_W-1:0] fbw_err,
    input  wire                             stat_rd_valid,
    input  wire [          `CEC_PORT_W-1:0] stat_rd_port,
    input  wire [                      3:0] stat_rd_word,
    output wire                             fe_valid,
    output wire                             fe_phase,
    output wire                             fe_mark,
    output wire                             farend_valid,
    output wire [          `CEC_PORT_W-1:0] farend_port,
    output wire                             conv_valid,
    output wire [          `CEC_PORT_W-1:0] conv_port,
    output wire                             stat_rd_ack,
    output wire [      `CEC_APB_DATA_W-1:0] stat_rd_data
);

  localparam PORT_W = `CEC_PORT_W;
  localparam MON_W = `CEC_MONREG_W;
  localparam ST_W = `CEC_MON_ST_W;
  localparam THRESH_W = `CEC_MON_THRESH_W;

  // Phase outputs
  wire [1:0] phase_wr_valid;
  wire [2*PORT_W-1:0] phase_wr_port;
  wire [2*ST_W-1:0] phase_wr_state;
  wire [1:0] phase_fe_valid;
  wire [1:0] phase_fe_mark;
  wire [PORT_W-1:0] phase_fe_port[0:1];
  wire [1:0] phase_conv_valid;
  // The phases' exit matches are read by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] phase_exit_match;
  /* verilator lint_on UNUSEDSIGNAL */

  // State RAM, slot contexts and status reads
  wire issue_valid;
  wire issue_phase;
  wire [PORT_W-1:0] issue_port;
  wire issue_train;
  wire issue_data;
  wire issue_clip;
  wire [MON_W-1:0] issue_mon;
  wire [ST_W-1:0] issue_state;
  wire [THRESH_W-1:0] issue_thresh;
  wire [PORT_W-1:0] wr_port;

  cec_mon_state u_state (
      .clk           (clk),
      .rst           (rst),
      .slot_valid    (slot_valid),
      .slot_desc     (slot_desc),
      .slot_rd_valid (slot_rd_valid),
      .slot_rd_port  (slot_rd_port),
      .phase_wr_valid(phase_wr_valid),
      .phase_wr_port (phase_wr_port),
      .phase_wr_state(phase_wr_state),
      .stat_rd_valid (stat_rd_valid),
      .stat_rd_port  (stat_rd_port),
      .stat_rd_word  (stat_rd_word),
      .issue_valid   (issue_valid),
      .issue_phase   (issue_phase),
      .issue_port    (issue_port),
      .issue_train   (issue_train),
      .issue_data    (issue_data),
      .issue_clip    (issue_clip),
      .issue_mon     (issue_mon),
      .issue_state   (issue_state),
      .issue_thresh  (issue_thresh),
      .wr_port       (wr_port),
      .stat_rd_ack   (stat_rd_ack),
      .stat_rd_data  (stat_rd_data)
  );

  // Feedback phases
  genvar p;
  generate
    for (p = 0; p < 2; p = p + 1) begin : g_phase
      cec_mon_phase #(
          .PHASE(p)
      ) u_phase (
          .clk        (clk),
          .rst        (rst),
          .push_valid (issue_valid && (issue_phase == p)),
          .push_port  (issue_port),
          .push_train (issue_train),
          .push_data  (issue_data),
          .push_clip  (issue_clip),
          .push_mon   (issue_mon),
          .push_state (issue_state),
          .push_thresh(issue_thresh),
          .z_valid    (z_valid),
          .z_phase    (z_phase),
          .z_values   (z_values),
          .z_est      (z_est),
          .fbw_valid  (fbw_valid),
          .fbw_port   (fbw_port),
          .fbw_err    (fbw_err),
          .fe_valid   (phase_fe_valid[p]),
          .fe_mark    (phase_fe_mark[p]),
          .fe_port    (phase_fe_port[p]),
          .exit_match (phase_exit_match[p]),
          .wr_valid   (phase_wr_valid[p]),
          .wr_port    (phase_wr_port[p*PORT_W+:PORT_W]),
          .wr_state   (phase_wr_state[p*ST_W+:ST_W]),
          .conv_valid (phase_conv_valid[p])
      );
    end
  endgenerate

  // Far-end marks and flags. The phases never answer in the same cycle,
  // because z bundles and block exits come one at a time.
  wire fe_select = phase_fe_valid[1];

  assign fe_valid = |phase_fe_valid;
  assign fe_phase = fe_select;
  assign fe_mark = phase_fe_mark[fe_select];
  assign farend_valid = fe_valid & fe_mark;
  assign farend_port = phase_fe_port[fe_select];
  assign conv_valid = |phase_conv_valid;
  assign conv_port = wr_port;

endmodule
