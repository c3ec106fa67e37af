// Latencies, ordering and status answers of the monitors
`include "cec_defs.vh"

module cec_mon_chk (
    input logic                       clk,
    input logic                       rst,
    input logic                       slot_read,
    input logic [    `CEC_PORT_W-1:0] slot_port,
    input logic                       slot_rd_valid,
    input logic [    `CEC_PORT_W-1:0] slot_rd_port,
    input logic                       ram_rd_en,
    input logic [    `CEC_PORT_W-1:0] ram_rd_addr,
    input logic                       z_valid,
    input logic                       z_phase,
    input logic                       fbw_valid,
    input logic [    `CEC_PORT_W-1:0] fbw_port,
    input logic                       fe_valid,
    input logic                       fe_phase,
    input logic                       wr_valid,
    input logic [    `CEC_PORT_W-1:0] wr_port,
    input logic                       wr_valid_0,
    input logic                       wr_valid_1,
    input logic [                1:0] exit_match,
    input logic                       stat_request,
    input logic                       stat_rd_valid,
    input logic                       stat_wait,
    input logic                       stat_rd_ack,
    input logic [`CEC_APB_DATA_W-1:0] stat_rd_data
);

  localparam int FE_LAT = `CEC_FE_LAT;
  localparam int WR_LAT = `CEC_MON_WR_LAT;
  localparam int STAT_LAT = 3;

  // Cycles since reset, so that no property looks back across it
  int unsigned since_reset;

  always_ff @(posedge clk) begin
    if (rst) since_reset <= 0;
    else if (since_reset < WR_LAT) since_reset <= since_reset + 1;
  end

  // A status read behind the scheduler's request is answered a cycle later,
  // and control waits no longer than CEC_STAT_ANSWER_MAX
  initial begin
    if (STAT_LAT + 1 > `CEC_STAT_ANSWER_MAX) begin
      $fatal(1, "monitor status answer later than CEC_STAT_ANSWER_MAX %0d", `CEC_STAT_ANSWER_MAX);
    end
  end

  // The end of cool-down must come after the block-end write, which is made
  // WR_LAT - 1 cycles after fbs_done_valid, because a slot read in the same
  // cycle as the write does not get the written word.
`ifdef CEC_POST_LAT
  initial begin
    if (`CEC_POST_LAT < WR_LAT) begin
      $fatal(1, "CEC_POST_LAT %0d ends cool-down before the monitors' write", `CEC_POST_LAT);
    end
  end
`endif

  // Blocks between their state read and their block-end write
  logic [`CEC_NUM_PORTS-1:0] in_flight_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      in_flight_reg <= '0;
    end else begin
      if (wr_valid) begin
        in_flight_reg[wr_port] <= 1'b0;
      end
      if (slot_read) begin
        in_flight_reg[slot_port] <= 1'b1;
      end
    end
  end

  a_read_after_write :
  assert property (@(posedge clk) disable iff (rst) slot_read |-> !in_flight_reg[slot_port])
  else $error("port %0d read its monitor state before its last block-end write", slot_port);

  // The scheduler requests every slot's state read in the cycle before it,
  // never in two cycles running, and the RAM reads the slot's port at issue
  a_slot_requested :
  assert property (@(posedge clk) disable iff (rst) slot_read |-> since_reset != 0 && $past(
      slot_rd_valid
  ) && $past(
      slot_rd_port
  ) == slot_port)
  else $error("slot of port %0d without a state read request", slot_port);

  a_request_spacing :
  assert property (@(posedge clk) disable iff (rst)
      slot_rd_valid && since_reset != 0 |-> !$past(slot_rd_valid))
  else $error("state read requests in two cycles running");

  a_slot_ram_read :
  assert property (@(posedge clk) disable iff (rst) slot_read |-> ram_rd_en && ram_rd_addr == slot_port)
  else $error("state RAM not read for the slot of port %0d", slot_port);

  // The macro returns no defined word for a read of the word being written
  a_no_read_on_write :
  assert property (@(posedge clk) disable iff (rst)
      ram_rd_en && wr_valid |-> ram_rd_addr != wr_port)
  else $error("state RAM word %0d read in the cycle it is written", wr_port);

  a_write_in_flight :
  assert property (@(posedge clk) disable iff (rst) wr_valid |-> in_flight_reg[wr_port])
  else $error("block-end write of port %0d without a block in flight", wr_port);

  // Far-end mark latency
  a_fe_latency :
  assert property (@(posedge clk) disable iff (rst)
      z_valid |-> ##FE_LAT fe_valid && fe_phase == $past(
      z_phase, FE_LAT
  ))
  else $error("far-end mark not exactly CEC_FE_LAT after z_valid");

  a_fe_source :
  assert property (@(posedge clk) disable iff (rst)
      fe_valid |-> since_reset >= FE_LAT && $past(z_valid, FE_LAT))
  else $error("far-end mark without a z bundle");

  // Block-end write latency and exit matching
  a_wr_latency :
  assert property (@(posedge clk) disable iff (rst)
      fbw_valid |-> ##WR_LAT wr_valid && wr_port == $past(
      fbw_port, WR_LAT
  ))
  else $error("block-end write not exactly CEC_MON_WR_LAT after the block exit");

  a_wr_source :
  assert property (@(posedge clk) disable iff (rst)
      wr_valid |-> since_reset >= WR_LAT && $past(fbw_valid, WR_LAT))
  else $error("block-end write without a block exit");

  a_exit_one_phase :
  assert property (@(posedge clk) disable iff (rst) fbw_valid |-> $onehot(exit_match))
  else $error("block exit of port %0d matches %b phase contexts", fbw_port, exit_match);

  a_single_write :
  assert property (@(posedge clk) disable iff (rst) !(wr_valid_0 && wr_valid_1))
  else $error("both phases write the state in one cycle");

  // Status reads
  a_stat_one_at_a_time :
  assert property (@(posedge clk) disable iff (rst) stat_wait |-> !stat_rd_valid && !slot_rd_valid)
  else $error("status read or state read request while a status read waits");

  a_stat_ack_direct :
  assert property (@(posedge clk) disable iff (rst)
      stat_request && !slot_rd_valid |-> ##STAT_LAT stat_rd_ack)
  else $error("status read not answered three cycles after the request");

  a_stat_ack_delayed :
  assert property (@(posedge clk) disable iff (rst)
      stat_request && slot_rd_valid |-> ##(STAT_LAT + 1) stat_rd_ack)
  else $error("status read behind a state read request not answered after four cycles");

  a_stat_ack_source :
  assert property (@(posedge clk) disable iff (rst) stat_rd_ack |-> (since_reset >= STAT_LAT && $past(
      stat_request, STAT_LAT
  ) && !$past(
      slot_rd_valid, STAT_LAT
  )) || (since_reset >= STAT_LAT + 1 && $past(
      stat_request, STAT_LAT + 1
  ) && $past(
      slot_rd_valid, STAT_LAT + 1
  )))
  else $error("status answer without a request");

  a_stat_quiet :
  assert property (@(posedge clk) disable iff (rst) !stat_rd_ack |-> stat_rd_data == '0)
  else $error("status data not zero outside an answer");

endmodule

// Context queue and block powers of one feedback phase
module cec_mon_phase_chk (
    input logic                     clk,
    input logic                     rst,
    input logic                     push_valid,
    input logic                     z_here,
    input logic                     exit_match,
    input logic                     wr_valid,
    input logic [`CEC_MON_CTX_AW:0] push_ptr,
    input logic [`CEC_MON_CTX_AW:0] z_ptr,
    input logic [`CEC_MON_CTX_AW:0] exit_ptr,
    input logic                     residual_busy,
    input logic                     error_busy
);

  localparam int DEPTH = `CEC_MON_CTX_DEPTH;

  logic [`CEC_MON_CTX_AW:0] held;
  logic [`CEC_MON_CTX_AW:0] waiting_z;
  logic exit_pending;

  // A block exit is pending from its match until its state write
  always_ff @(posedge clk) begin
    if (rst) exit_pending <= 1'b0;
    else if (exit_match) exit_pending <= 1'b1;
    else if (wr_valid) exit_pending <= 1'b0;
  end

  assign held = push_ptr - exit_ptr;
  assign waiting_z = push_ptr - z_ptr;

  a_queue_room :
  assert property (@(posedge clk) disable iff (rst) push_valid |-> held < DEPTH)
  else $error("monitor context queue overflow");

  a_z_has_context :
  assert property (@(posedge clk) disable iff (rst) z_here |-> waiting_z != 0)
  else $error("z bundle without a monitor context");

  a_z_spacing :
  assert property (@(posedge clk) disable iff (rst) z_here |-> !residual_busy)
  else $error("z bundle while the phase still squares the previous one");

  a_exit_spacing :
  assert property (@(posedge clk) disable iff (rst) exit_match |-> !exit_pending && !error_busy)
  else $error("block exit while the phase still works on the previous exit");

  a_exit_written :
  assert property (@(posedge clk) disable iff (rst) exit_pending && wr_valid |=> !exit_pending)
  else $error("exit context held after its write");

endmodule

bind cec_mon cec_mon_chk u_chk (
    .clk          (clk),
    .rst          (rst),
    .slot_read    (u_state.slot_read),
    .slot_port    (u_state.slot_port),
    .slot_rd_valid(slot_rd_valid),
    .slot_rd_port (slot_rd_port),
    .ram_rd_en    (u_state.read_en),
    .ram_rd_addr  (u_state.read_port_reg),
    .z_valid      (z_valid),
    .z_phase      (z_phase),
    .fbw_valid    (fbw_valid),
    .fbw_port     (fbw_port),
    .fe_valid     (fe_valid),
    .fe_phase     (fe_phase),
    .wr_valid     (u_state.wr_valid),
    .wr_port      (wr_port),
    .wr_valid_0   (phase_wr_valid[0]),
    .wr_valid_1   (phase_wr_valid[1]),
    .exit_match   (phase_exit_match),
    .stat_request (u_state.stat_request),
    .stat_rd_valid(stat_rd_valid),
    .stat_wait    (u_state.stat_wait_reg),
    .stat_rd_ack  (stat_rd_ack),
    .stat_rd_data (stat_rd_data)
);

bind cec_mon_phase cec_mon_phase_chk u_chk (
    .clk          (clk),
    .rst          (rst),
    .push_valid   (push_valid),
    .z_here       (z_here),
    .exit_match   (exit_match),
    .wr_valid     (wr_valid),
    .push_ptr     (push_ptr_reg),
    .z_ptr        (z_ptr_reg),
    .exit_ptr     (exit_ptr_reg),
    .residual_busy(residual_busy),
    .error_busy   (error_busy)
);
