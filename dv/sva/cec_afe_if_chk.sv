`include "cec_defs.vh"

// Bound checker for the AFE interface
module cec_afe_if_chk (
    input wire                      clk,
    input wire                      rst,
    input wire                      s_tdm_frame,
    input wire                      s_tdm_strobe,
    input wire [`CEC_NUM_PORTS-1:0] port_run,
    input wire                      stop_valid,
    input wire [   `CEC_PORT_W-1:0] stop_port,
    input wire                      m_cmd_valid,
    input wire                      rdy_valid,
    input wire [   `CEC_PORT_W-1:0] rdy_port,
    input wire [    `CEC_BUF_W-1:0] rdy_buf
);

  localparam LAST_SLOT = `CEC_NUM_PORTS - 1;

  // Own slot count and symbol bookkeeping
  reg [`CEC_PORT_W-1:0] slot;
  reg strobe_seen;
  reg [`CEC_PORT_W-1:0] strobe_slot;
  reg strobe_ran;
  reg [3:0] taken[0:`CEC_NUM_PORTS-1];
  reg [`CEC_BUF_W-1:0] next_buf[0:`CEC_NUM_PORTS-1];
  reg [`CEC_NUM_PORTS-1:0] run_before;
  reg [`CEC_NUM_PORTS-1:0] run_two_before;
  reg expect_rdy;
  reg [`CEC_PORT_W-1:0] expect_port;
  reg after_reset;

  wire [   `CEC_PORT_W-1:0] slot_now = s_tdm_frame ? {`CEC_PORT_W{1'b0}} :
      slot == LAST_SLOT[`CEC_PORT_W-1:0] ? {`CEC_PORT_W{1'b0}} : slot + 1'b1;
  wire stopped = stop_valid && stop_port == strobe_slot;
  wire take = strobe_seen && strobe_ran && !stopped;

  integer port;
  always @(posedge clk) begin
    if (rst) begin
      slot           <= LAST_SLOT[`CEC_PORT_W-1:0];
      strobe_seen    <= 1'b0;
      expect_rdy     <= 1'b0;
      run_before     <= {`CEC_NUM_PORTS{1'b0}};
      run_two_before <= {`CEC_NUM_PORTS{1'b0}};
      after_reset    <= 1'b1;
      for (port = 0; port < `CEC_NUM_PORTS; port = port + 1) begin
        taken[port]    <= 4'd0;
        next_buf[port] <= {`CEC_BUF_W{1'b0}};
      end
    end else begin
      after_reset    <= 1'b0;
      slot           <= slot_now;
      strobe_seen    <= s_tdm_strobe;
      strobe_slot    <= slot_now;
      strobe_ran     <= port_run[slot_now];
      run_before     <= port_run;
      run_two_before <= run_before;
      expect_rdy     <= take && taken[strobe_slot] == 4'd7;
      expect_port    <= strobe_slot;
      if (rdy_valid) begin
        next_buf[rdy_port] <= next_buf[rdy_port] == 2'd2 ? 2'd0 : next_buf[rdy_port] + 2'd1;
      end
      for (port = 0; port < `CEC_NUM_PORTS; port = port + 1) begin
        if (!run_before[port] || (stop_valid && stop_port == port[`CEC_PORT_W-1:0])) begin
          taken[port]    <= 4'd0;
          next_buf[port] <= {`CEC_BUF_W{1'b0}};
        end
      end
      if (take) begin
        taken[strobe_slot] <= taken[strobe_slot] == 4'd7 ? 4'd0 : taken[strobe_slot] + 4'd1;
      end
    end
  end

  // One ready event per eight taken symbols, only for running ports
  a_rdy_count :
  assert property (@(posedge clk) disable iff (rst || after_reset) rdy_valid == expect_rdy);
  a_rdy_port :
  assert property (@(posedge clk) disable iff (rst || after_reset)
      rdy_valid |-> rdy_port == expect_port);
  a_rdy_running :
  assert property (@(posedge clk) disable iff (rst || after_reset)
      rdy_valid |-> run_two_before[rdy_port]);

  // Buffer index runs 0, 1, 2 from the enable
  a_rdy_buf :
  assert property (@(posedge clk) disable iff (rst || after_reset)
      rdy_valid |-> rdy_buf == next_buf[rdy_port]);
  a_rdy_buf_range :
  assert property (@(posedge clk) disable iff (rst) rdy_valid |-> rdy_buf < 2'd3);

  // No AFE commands while the loops are not built
  a_no_cmd :
  assert property (@(posedge clk) !m_cmd_valid);

endmodule

bind cec_afe_if cec_afe_if_chk u_afe_if_chk (
    .clk         (clk),
    .rst         (rst),
    .s_tdm_frame (s_tdm_frame),
    .s_tdm_strobe(s_tdm_strobe),
    .port_run    (port_run),
    .stop_valid  (stop_valid),
    .stop_port   (stop_port),
    .m_cmd_valid (m_cmd_valid),
    .rdy_valid   (rdy_valid),
    .rdy_port    (rdy_port),
    .rdy_buf     (rdy_buf)
);
