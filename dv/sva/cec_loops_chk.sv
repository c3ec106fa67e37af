`include "cec_defs.vh"

// Bound checkers of the timing and gain loops: block contexts, command
// requests, the phase window and the block flags, state writes against
// cool-down, and the links to the feedback unit and the scheduler

module cec_loops_chk (
    input logic                          clk,
    input logic                          rst,
    input logic                          slot_read,
    input logic                          hist_job,
    input logic [       `CEC_PORT_W-1:0] slot_port,
    input logic                          slot_rd_valid,
    input logic [       `CEC_PORT_W-1:0] slot_rd_port,
    input logic                          ram_rd_en,
    input logic [       `CEC_PORT_W-1:0] ram_rd_addr,
    input logic                          slot_train,
    input logic [       `CEC_GAIN_W-1:0] slot_gain,
    input logic                          loop_gain_valid,
    input logic [       `CEC_GAIN_W-1:0] loop_gain,
    input logic                          issue_valid,
    input logic                          issue_phase,
    input logic                          issue_prev_ok,
    input logic                          issue_gain_valid,
    input logic                          issue_afresh,
    input logic [       `CEC_PORT_W-1:0] issue_port,
    input logic [    `CEC_BB_PEAK_W-1:0] issue_peak,
    input logic [                   2:0] tail_ptr_0,
    input logic [                   2:0] tail_ptr_1,
    input logic [                   2:0] beat_ptr_0,
    input logic [                   2:0] beat_ptr_1,
    input logic [                   2:0] free_ptr_0,
    input logic [                   2:0] free_ptr_1,
    input logic [       `CEC_PORT_W-1:0] beat_port_0,
    input logic [       `CEC_PORT_W-1:0] beat_port_1,
    input logic [                   3:0] beat_seq_0,
    input logic [                   3:0] beat_seq_1,
    input logic                          b1_valid,
    input logic [       `CEC_BEAT_W-1:0] b1_data,
    input logic [        `CEC_SYM_W-1:0] b1_sym_count,
    input logic                          b1_phase,
    input logic [                   1:0] marks_here,
    input logic                          end_valid,
    input logic                          end_phase,
    input logic                          state_wr_en,
    input logic [       `CEC_PORT_W-1:0] state_wr_port,
    input logic [    `CEC_LOOP_ST_W-1:0] state_wr_data,
    input logic [`CEC_LOOP_WINDOW_W-1:0] end_window,
    input logic [ `CEC_LOOP_COUNT_W-1:0] end_center,
    input logic [ `CEC_LOOP_COUNT_W-1:0] end_pos,
    input logic                          cmd_req_valid,
    input logic [       `CEC_PORT_W-1:0] cmd_req_port,
    input logic [   `CEC_LOOP_CMD_W-1:0] cmd_req_phase,
    input logic                          loop_flag_valid,
    input logic [       `CEC_PORT_W-1:0] loop_flag_port,
    input logic                          loop_flag_lock,
    input logic                          loop_flag_sat,
    input logic                          post_done_valid,
    input logic [       `CEC_PORT_W-1:0] post_done_port,
    input logic                          stat_rd_valid,
    input logic [  `CEC_STAT_WORD_W-1:0] stat_rd_word,
    input logic                          stat_rd_ack,
    input logic [   `CEC_APB_DATA_W-1:0] stat_rd_data,
    input logic [     8*`CEC_PORT_W-1:0] queue_ports
);

  // Property of the formal proof (dv/formal/cec_fb_formal.sv): the live
  // entries of both phase queues belong to different ports
  logic [7:0] formal_live;
  logic       formal_distinct_ok;

  always_comb begin
    for (int e = 0; e < 8; e++) begin
      automatic logic [2:0] tail = (e < 4) ? tail_ptr_0 : tail_ptr_1;
      automatic logic [2:0] free = (e < 4) ? free_ptr_0 : free_ptr_1;
      automatic logic [2:0] held = tail - free;
      automatic logic [2:0] offset = 3'(e % 4) - free;
      formal_live[e] = offset[1:0] < held;
    end
    formal_distinct_ok = 1'b1;
    for (int e = 0; e < 8; e++) begin
      for (int f = e + 1; f < 8; f++) begin
        if (formal_live[e] && formal_live[f] &&
            queue_ports[e*`CEC_PORT_W+:`CEC_PORT_W] == queue_ports[f*`CEC_PORT_W+:`CEC_PORT_W]) begin
          formal_distinct_ok = 1'b0;
        end
      end
    end
  end

  a_formal_one_block :
  assert property (@(posedge clk) disable iff (rst) formal_distinct_ok)
  else $error("two blocks of one port in the loops queue");

  localparam DEPTH = 4;
  localparam NPORTS = `CEC_NUM_PORTS;
  localparam STAT_BACK = 4;

  // Cycles since reset, so that no property looks back across it
  int unsigned since_reset;

  always_ff @(posedge clk) begin
    if (rst) since_reset <= 0;
    else if (since_reset < STAT_BACK) since_reset <= since_reset + 1;
  end

  wire [`CEC_PORT_W-1:0] beat_port = b1_data[22+:`CEC_PORT_W];
  wire [3:0] beat_seq = b1_data[29+:4];
  wire beat_last = b1_data[28];
  wire beating_0 = beat_ptr_0 != tail_ptr_0;
  wire beating_1 = beat_ptr_1 != tail_ptr_1;
  wire match_0 = beating_0 && beat_port_0 == beat_port;
  wire match_1 = beating_1 && beat_port_1 == beat_port;
  wire [2:0] held_0 = tail_ptr_0 - free_ptr_0;
  wire [2:0] held_1 = tail_ptr_1 - free_ptr_1;

  logic [NPORTS-1:0] in_flight;
  logic [NPORTS-1:0] requested;
  logic [1:0] marks_seen;
  logic stat_open;
  logic [1:0] train_slot;
  logic [`CEC_GAIN_W-1:0] train_gain[0:1];
  logic [1:0] drops_seen[NPORTS];
  logic [1:0] issue_drops;
  wire loop_word = stat_rd_word <= `CEC_LOOP_STAT_ACC || stat_rd_word == `CEC_LOOP_STAT_LOCK ||
      stat_rd_word == `CEC_LOOP_STAT_RX_LEVEL;

  always_ff @(posedge clk) begin
    train_gain[0] <= slot_gain;
    train_gain[1] <= train_gain[0];
    if (rst) begin
      for (int port = 0; port < NPORTS; port++) drops_seen[port] <= 2'd0;
      in_flight  <= '0;
      requested  <= '0;
      marks_seen <= 2'b00;
      stat_open  <= 1'b0;
      train_slot <= 2'b00;
    end else begin
      if (slot_read) begin
        in_flight[slot_port] <= 1'b1;
        requested[slot_port] <= 1'b0;
        drops_seen[slot_port] <= 2'd0;
        issue_drops <= drops_seen[slot_port];
      end
      if (hist_job && drops_seen[slot_port] != 2'd3)
        drops_seen[slot_port] <= drops_seen[slot_port] + 2'd1;
      if (state_wr_en) in_flight[state_wr_port] <= 1'b0;
      if (cmd_req_valid) requested[cmd_req_port] <= 1'b1;
      for (int phase = 0; phase < 2; phase++) begin
        if (marks_here[phase]) marks_seen[phase] <= 1'b1;
        if (end_valid && end_phase == phase[0]) marks_seen[phase] <= 1'b0;
      end
      train_slot <= {train_slot[0], slot_read && slot_train};
      if (stat_rd_valid && loop_word) stat_open <= 1'b1;
      if (stat_rd_ack) stat_open <= 1'b0;
    end
  end

  // One context per queued block, never more than the queue holds
  a_queue_room_0 :
  assert property (@(posedge clk) disable iff (rst) held_0 <= DEPTH);
  a_queue_room_1 :
  assert property (@(posedge clk) disable iff (rst) held_1 <= DEPTH);
  a_queue_push_room :
  assert property (@(posedge clk) disable iff (rst)
      issue_valid |-> (issue_phase ? held_1 : held_0) < DEPTH);

  // Every beat belongs to the block at the head of exactly one phase, in
  // symbol order
  a_beat_matched :
  assert property (@(posedge clk) disable iff (rst) b1_valid |-> match_0 != match_1);
  a_beat_seq :
  assert property (@(posedge clk) disable iff (rst)
      b1_valid |-> beat_seq == (b1_phase ? beat_seq_1 : beat_seq_0));
  a_beat_symbol :
  assert property (@(posedge clk) disable iff (rst)
      b1_valid |-> beat_last == (b1_sym_count == 3'd7));

  // The block's marks arrive before its update starts
  a_marks_first :
  assert property (@(posedge clk) disable iff (rst) end_valid |-> marks_seen[end_phase]);

  // One state write per normal block, and it lands before cool-down ends
  a_write_once :
  assert property (@(posedge clk) disable iff (rst) state_wr_en |-> in_flight[state_wr_port]);
  a_write_before_post :
  assert property (@(posedge clk) disable iff (rst) post_done_valid |-> !in_flight[post_done_port]);
  a_write_before_read :
  assert property (@(posedge clk) disable iff (rst) slot_read |-> !in_flight[slot_port]);

  // After a dropped block the next block takes no symbol -1, and after two or
  // more no gain hold-off either, however long the run of drops
  a_drop_no_symbol :
  assert property (@(posedge clk) disable iff (rst)
      issue_valid && issue_drops != 2'd0 |-> !issue_prev_ok);
  a_drops_no_holdoff :
  assert property (@(posedge clk) disable iff (rst)
      issue_valid && issue_drops >= 2'd2 |-> !issue_gain_valid);

  // Echo training runs at the GAIN of its configuration
  a_train_gain :
  assert property (@(posedge clk) disable iff (rst)
      train_slot[1] |-> loop_gain_valid && loop_gain == train_gain[1]);

  // At most one command per block
  a_one_command :
  assert property (@(posedge clk) disable iff (rst) cmd_req_valid |-> !requested[cmd_req_port]);

  // The scheduler requests every normal slot's state read in the cycle
  // before the slot, for the same port, and never in two cycles running
  a_slot_requested :
  assert property (@(posedge clk) disable iff (rst) slot_read |-> since_reset != 0 && $past(
      slot_rd_valid
  ) && $past(
      slot_rd_port
  ) == slot_port);
  a_request_spacing :
  assert property (@(posedge clk) disable iff (rst)
      slot_rd_valid && since_reset != 0 |-> !$past(slot_rd_valid));

  // Status answers are pulses three cycles after the request, or four when
  // the request meets a slot request, with zero data otherwise. Only the
  // words of the loops open a request here.
  // The macro returns no defined word for a read of the word being written,
  // and an issued slot must still get its read
  a_no_read_on_write :
  assert property (@(posedge clk) disable iff (rst)
      ram_rd_en && state_wr_en |-> ram_rd_addr != state_wr_port)
  else $error("loop state RAM word %0d read in the cycle it is written", state_wr_port);
  a_slot_ram_read :
  assert property (@(posedge clk) disable iff (rst) slot_read |-> ram_rd_en && ram_rd_addr == slot_port)
  else $error("loop state RAM not read for the slot of port %0d", slot_port);

  a_stat_quiet :
  assert property (@(posedge clk) disable iff (rst) !stat_rd_ack |-> stat_rd_data == '0);
  a_stat_one_open :
  assert property (@(posedge clk) disable iff (rst) stat_rd_valid && loop_word |-> !stat_open);
  a_stat_answer_open :
  assert property (@(posedge clk) disable iff (rst) stat_rd_ack |-> stat_open);
  a_stat_answer :
  assert property (@(posedge clk) disable iff (rst)
      stat_rd_valid && loop_word && !slot_rd_valid |-> ##3 stat_rd_ack);
  a_stat_answer_late :
  assert property (@(posedge clk) disable iff (rst)
      stat_rd_valid && loop_word && slot_rd_valid |-> ##4 stat_rd_ack);
  a_stat_bound :
  assert property (@(posedge clk) disable iff (rst) stat_rd_ack |-> (since_reset >= 3 && $past(
      stat_rd_valid, 3
  )) || (since_reset >= STAT_BACK && $past(
      stat_rd_valid, 4
  )));

  // Receive level of each port as last written, and the level that its block
  // in flight must write: the block's raw peak added to the running group of
  // 16, or to an empty one when the block starts afresh
  logic [`CEC_LEVEL_W-1:0] level_written[NPORTS];
  logic [`CEC_LEVEL_W-1:0] level_due[NPORTS];
  wire [`CEC_LEVEL_W-1:0] write_level = state_wr_data[`CEC_LOOP_ST_LEVEL];

  function automatic logic [`CEC_LEVEL_W-1:0] level_after(input logic [`CEC_LEVEL_W-1:0] level,
                                                          input int peak);
    int sum = int'(level[`CEC_LEVEL_SUM]) + peak;
    int top = peak > int'(level[`CEC_LEVEL_TOP]) ? peak : int'(level[`CEC_LEVEL_TOP]);
    int count = int'(level[`CEC_LEVEL_COUNT]) + 1;
    logic [`CEC_LEVEL_W-1:0] next_level = level;
    if (count == `CEC_RX_LEVEL_BLOCKS) begin
      next_level[`CEC_LEVEL_MEAN] = 8'(sum);
      next_level[`CEC_LEVEL_PEAK] = 4'(top);
      next_level[`CEC_LEVEL_VALID] = 1'b1;
      sum = 0;
      top = 0;
      count = 0;
    end
    next_level[`CEC_LEVEL_SUM]   = 8'(sum);
    next_level[`CEC_LEVEL_TOP]   = 4'(top);
    next_level[`CEC_LEVEL_COUNT] = 4'(count);
    return next_level;
  endfunction

  always_ff @(posedge clk) begin
    if (issue_valid) begin
      level_due[issue_port] <=
          level_after(issue_afresh ? '0 : level_written[issue_port], int'(issue_peak));
    end
    if (state_wr_en) level_written[state_wr_port] <= state_wr_data[`CEC_LOOP_ST_LEVEL];
  end

  a_level_write :
  assert property (@(posedge clk) disable iff (rst)
      state_wr_en |-> write_level == level_due[state_wr_port])
  else
    $error(
        "port %0d receive level %h written, expected %h",
        state_wr_port,
        write_level,
        level_due[state_wr_port]
    );

  // Window and centre of each block, carried beside the four update stages
  // to its state write
  localparam int UPDATE_LAT = 4;
  localparam int COUNT_W = `CEC_LOOP_COUNT_W;

  logic [UPDATE_LAT-1:0] window_valid;
  logic [`CEC_LOOP_WINDOW_W-1:0] window_pipe[UPDATE_LAT];
  logic [COUNT_W-1:0] distance_pipe[UPDATE_LAT];
  logic [COUNT_W-1:0] pos_pipe[UPDATE_LAT];

  always_ff @(posedge clk) begin
    if (rst) window_valid <= '0;
    else window_valid <= {window_valid[UPDATE_LAT-2:0], end_valid};
    window_pipe[0]   <= end_window;
    distance_pipe[0] <= end_pos - end_center;
    pos_pipe[0]      <= end_pos;
    for (int stage = 1; stage < UPDATE_LAT; stage++) begin
      window_pipe[stage]   <= window_pipe[stage-1];
      distance_pipe[stage] <= distance_pipe[stage-1];
      pos_pipe[stage]      <= pos_pipe[stage-1];
    end
  end

  wire [`CEC_LOOP_WINDOW_W-1:0] write_window = window_pipe[UPDATE_LAT-1];
  wire signed [COUNT_W-1:0] write_distance = distance_pipe[UPDATE_LAT-1];
  wire signed [COUNT_W-1:0] write_limit = COUNT_W'(write_window);
  wire [COUNT_W-1:0] write_old_pos = pos_pipe[UPDATE_LAT-1];
  wire [COUNT_W-1:0] write_new_pos = state_wr_data[`CEC_LOOP_ST_POS];
  wire [`CEC_GAIN_W-1:0] write_gain = state_wr_data[`CEC_LOOP_ST_G];
  wire phase_sent = cmd_req_valid && cmd_req_phase != `CEC_LOOP_CMD_NONE;

  a_window_pipe :
  assert property (@(posedge clk) disable iff (rst) state_wr_en == window_valid[UPDATE_LAT-1]);

  // No phase command takes the position away from CENTER past the window
  a_window_later :
  assert property (@(posedge clk) disable iff (rst)
      phase_sent && cmd_req_phase == `CEC_LOOP_CMD_UP && write_window != '0 |->
      write_distance < write_limit);
  a_window_earlier :
  assert property (@(posedge clk) disable iff (rst)
      phase_sent && cmd_req_phase == `CEC_LOOP_CMD_DOWN && write_window != '0 |->
      write_distance > -write_limit);

  // A refusal happens only at a window edge, sends nothing, leaves the
  // position and sets EDGE, and a command that is sent clears EDGE
  a_lock_at_edge :
  assert property (@(posedge clk) disable iff (rst)
      loop_flag_lock |-> write_window != '0 &&
      (write_distance >= write_limit || write_distance <= -write_limit));
  a_lock_not_sent :
  assert property (@(posedge clk) disable iff (rst)
      loop_flag_lock |-> !phase_sent && write_new_pos == write_old_pos);
  a_lock_edge_set :
  assert property (@(posedge clk) disable iff (rst)
      loop_flag_lock |-> state_wr_data[`CEC_LOOP_ST_EDGE]);
  a_sent_edge_clear :
  assert property (@(posedge clk) disable iff (rst)
      phase_sent |-> !state_wr_data[`CEC_LOOP_ST_EDGE]);

  // A clamped AGC update leaves g at one of its limits and sets CLAMP
  a_sat_clamped :
  assert property (@(posedge clk) disable iff (rst)
      loop_flag_sat |-> state_wr_data[`CEC_LOOP_ST_CLAMP] &&
      (write_gain == `CEC_GAIN_W'(1) || write_gain == '1));

  // The flags come only with a state write, for its port, and only when one
  // of them is set
  a_flag_with_write :
  assert property (@(posedge clk) disable iff (rst)
      loop_flag_valid |-> state_wr_en && loop_flag_port == state_wr_port);
  a_flag_cause :
  assert property (@(posedge clk) disable iff (rst)
      loop_flag_valid == (loop_flag_lock || loop_flag_sat));

endmodule

bind cec_loops cec_loops_chk u_loops_chk (
    .clk(clk),
    .rst(rst),
    .slot_read(slot_read),
    .hist_job(hist_job),
    .slot_port(slot_desc[`CEC_DESC_PORT]),
    .slot_rd_valid(slot_rd_valid),
    .slot_rd_port(slot_rd_port),
    .ram_rd_en(read_en_reg),
    .ram_rd_addr(read_port_reg),
    .slot_train(slot_desc[`CEC_CFG_MODE] == `CEC_MODE_TRAIN),
    .slot_gain(slot_desc[`CEC_CFG_GAIN]),
    .loop_gain_valid(loop_gain_valid),
    .loop_gain(loop_gain),
    .issue_valid(issue_valid_reg),
    .issue_phase(issue_phase),
    .issue_prev_ok(issue_prev_ok),
    .issue_gain_valid(issue_gain_valid),
    .issue_afresh(issue_afresh),
    .issue_port(slot_desc[`CEC_DESC_PORT]),
    .issue_peak(bb_rd_peak),
    .tail_ptr_0(tail_ptr_reg[0]),
    .tail_ptr_1(tail_ptr_reg[1]),
    .beat_ptr_0(beat_ptr_reg[0]),
    .beat_ptr_1(beat_ptr_reg[1]),
    .free_ptr_0(free_ptr_reg[0]),
    .free_ptr_1(free_ptr_reg[1]),
    .beat_port_0(beat_ctx_0[`CEC_PORT_W-1:0]),
    .beat_port_1(beat_ctx_1[`CEC_PORT_W-1:0]),
    .beat_seq_0(beat_ctx_0[`CEC_PORT_W+:4]),
    .beat_seq_1(beat_ctx_1[`CEC_PORT_W+:4]),
    .b1_valid(b1_valid_reg),
    .b1_data(b1_data_reg),
    .b1_sym_count(sym_count_reg[b1_phase]),
    .b1_phase(b1_phase),
    .marks_here(marks_here),
    .end_valid(end_valid_reg),
    .end_phase(end_phase_reg),
    .state_wr_en(state_wr_en),
    .state_wr_port(state_wr_port),
    .state_wr_data(state_wr_data),
    .end_window(end_ctx[CTX_WINDOW+:`CEC_LOOP_WINDOW_W]),
    .end_center(end_ctx[CTX_CENTER+:`CEC_LOOP_COUNT_W]),
    .end_pos(end_ctx[CTX_POS+:`CEC_LOOP_COUNT_W]),
    .cmd_req_valid(cmd_req_valid),
    .cmd_req_port(cmd_req_port),
    .cmd_req_phase(cmd_req_phase),
    .loop_flag_valid(loop_flag_valid),
    .loop_flag_port(loop_flag_port),
    .loop_flag_lock(loop_flag_lock),
    .loop_flag_sat(loop_flag_sat),
    .post_done_valid(post_done_valid),
    .post_done_port(post_done_port),
    .stat_rd_valid(stat_rd_valid),
    .stat_rd_word(stat_rd_word),
    .stat_rd_ack(stat_rd_ack),
    .stat_rd_data(stat_rd_data),
    .queue_ports({
      ctx_reg[7][`CEC_PORT_W-1:0],
      ctx_reg[6][`CEC_PORT_W-1:0],
      ctx_reg[5][`CEC_PORT_W-1:0],
      ctx_reg[4][`CEC_PORT_W-1:0],
      ctx_reg[3][`CEC_PORT_W-1:0],
      ctx_reg[2][`CEC_PORT_W-1:0],
      ctx_reg[1][`CEC_PORT_W-1:0],
      ctx_reg[0][`CEC_PORT_W-1:0]
    })
);

// Integrator of the update stages against the PI filter, recomputed from the
// stage inputs
module cec_loops_update_chk (
    input logic                          clk,
    input logic                          rst,
    input logic                          in_valid,
    input logic [     `CEC_LOOP_M_W-1:0] in_m,
    input logic [    `CEC_LOOPREG_W-1:0] in_loop,
    input logic                          in_data,
    input logic                          in_clip,
    input logic                          in_farend,
    input logic [   `CEC_LOOP_ACC_W-1:0] in_integ,
    input logic [ `CEC_LOOP_COUNT_W-1:0] in_pos,
    input logic [`CEC_LOOP_WINDOW_W-1:0] in_window,
    input logic [ `CEC_LOOP_COUNT_W-1:0] in_center,
    input logic                          out_valid,
    input logic [   `CEC_LOOP_ACC_W-1:0] out_integ,
    input logic                          out_refused
);

  localparam int UPDATE_LAT = 4;
  localparam longint ACC_MAX = 64'sd2147483647;
  localparam longint ACC_MIN = -64'sd2147483648;

  function automatic longint rnd(input longint value, input int shift);
    if (shift == 0) return value;
    return (value + (64'sd1 <<< (shift - 1))) >>> shift;
  endfunction

  // I1 of the block, and the edge it stands at
  wire pll = in_data && !in_clip && !in_farend && in_loop[`CEC_LOOPREG_PLL_ON];
  wire signed [`CEC_LOOP_COUNT_W-1:0] distance = in_pos - in_center;
  wire signed [`CEC_LOOP_COUNT_W-1:0] limit = `CEC_LOOP_COUNT_W'(in_window);
  wire late_edge = in_window != '0 && distance >= limit;
  wire early_edge = in_window != '0 && distance <= -limit;
  longint integ_sum;
  longint integ1;

  always_comb begin
    integ_sum = longint'($signed(in_integ)) +
        rnd(longint'($signed(in_m)), int'(in_loop[`CEC_LOOPREG_KI]));
    if (!pll) integ1 = longint'($signed(in_integ));
    else if (integ_sum > ACC_MAX) integ1 = ACC_MAX;
    else if (integ_sum < ACC_MIN) integ1 = ACC_MIN;
    else integ1 = integ_sum;
  end

  logic   [UPDATE_LAT-1:0] valid_pipe;
  logic   [UPDATE_LAT-1:0] late_pipe;
  logic   [UPDATE_LAT-1:0] early_pipe;
  longint                  integ1_pipe[UPDATE_LAT];

  always_ff @(posedge clk) begin
    if (rst) valid_pipe <= '0;
    else valid_pipe <= {valid_pipe[UPDATE_LAT-2:0], in_valid};
    late_pipe      <= {late_pipe[UPDATE_LAT-2:0], late_edge};
    early_pipe     <= {early_pipe[UPDATE_LAT-2:0], early_edge};
    integ1_pipe[0] <= integ1;
    for (int stage = 1; stage < UPDATE_LAT; stage++) integ1_pipe[stage] <= integ1_pipe[stage-1];
  end

  wire signed [`CEC_LOOP_ACC_W-1:0] written = out_integ;
  wire signed [63:0] integ1_out = integ1_pipe[UPDATE_LAT-1];
  wire at_late = late_pipe[UPDATE_LAT-1];
  wire at_early = early_pipe[UPDATE_LAT-1];

  a_update_pipe :
  assert property (@(posedge clk) disable iff (rst) out_valid == valid_pipe[UPDATE_LAT-1]);

  // A sent command, or none, stores I1. A refusal keeps only the part of I1
  // that pulls back from its edge.
  a_integ_kept :
  assert property (@(posedge clk) disable iff (rst)
      out_valid && !out_refused |-> longint'(written) == integ1_out)
  else $error("I' %0d, expected I1 = %0d", written, integ1_out);
  a_integ_refused_later :
  assert property (@(posedge clk) disable iff (rst)
      out_valid && out_refused && at_late |->
      longint'(written) == (integ1_out < 0 ? integ1_out : 0))
  else $error("I' %0d after a refused later command, expected min(%0d, 0)", written, integ1_out);
  a_integ_refused_earlier :
  assert property (@(posedge clk) disable iff (rst)
      out_valid && out_refused && at_early |->
      longint'(written) == (integ1_out > 0 ? integ1_out : 0))
  else $error("I' %0d after a refused earlier command, expected max(%0d, 0)", written, integ1_out);
  a_refused_at_edge :
  assert property (@(posedge clk) disable iff (rst) out_valid && out_refused |-> at_late || at_early);

endmodule

bind cec_loops_update cec_loops_update_chk u_update_chk (
    .clk        (clk),
    .rst        (rst),
    .in_valid   (in_valid),
    .in_m       (in_m),
    .in_loop    (in_loop),
    .in_data    (in_data),
    .in_clip    (in_clip),
    .in_farend  (in_farend),
    .in_integ   (in_integ),
    .in_pos     (in_pos),
    .in_window  (in_window),
    .in_center  (in_center),
    .out_valid  (out_valid),
    .out_integ  (out_integ),
    .out_refused(out_refused)
);

// Links of the loops unit at the top level
module cec_loops_link_chk (
    input logic                   clk,
    input logic                   rst,
    input logic                   loop_gain_valid,
    input logic                   loop_gain_phase,
    input logic                   fbs_valid,
    input logic                   fbs_phase,
    input logic                   fbs_done_valid,
    input logic [`CEC_PORT_W-1:0] fbs_done_port,
    input logic                   post_done_valid,
    input logic [`CEC_PORT_W-1:0] post_done_port
);

  localparam int POST_LAT = `CEC_POST_LAT;

  // Cycles since reset, so that no property looks back across it
  int unsigned since_reset;

  always_ff @(posedge clk) begin
    if (rst) since_reset <= 0;
    else if (since_reset < POST_LAT) since_reset <= since_reset + 1;
  end

  // The gain reaches the feedback unit with the state word
  a_gain_with_fbs :
  assert property (@(posedge clk) disable iff (rst) loop_gain_valid == fbs_valid);
  a_gain_phase :
  assert property (@(posedge clk) disable iff (rst)
      loop_gain_valid |-> loop_gain_phase == fbs_phase);

  // Cool-down ends a fixed time after every feedback-state write
  a_post_delay :
  assert property (@(posedge clk) disable iff (rst) post_done_valid |-> since_reset >= POST_LAT && $past(
      fbs_done_valid, POST_LAT
  ) && post_done_port == $past(
      fbs_done_port, POST_LAT
  ));
  a_post_every :
  assert property (@(posedge clk) disable iff (rst) fbs_done_valid |-> ##POST_LAT post_done_valid);

endmodule

bind cec_top cec_loops_link_chk u_loops_link_chk (
    .clk            (clk),
    .rst            (rst),
    .loop_gain_valid(loop_gain_valid),
    .loop_gain_phase(loop_gain_phase),
    .fbs_valid      (fbs_valid),
    .fbs_phase      (fbs_phase),
    .fbs_done_valid (fbs_done_valid),
    .fbs_done_port  (fbs_done_port),
    .post_done_valid(post_done_valid),
    .post_done_port (post_done_port)
);

// Far-end marks of one feedback phase stay in step with its blocks
module cec_fb_marks_chk (
    input logic       clk,
    input logic       rst,
    input logic [1:0] mark_push,
    input logic [1:0] mark_exit,
    input logic       z_here,
    input logic       fe_here,
    input logic       block_exit
);

  logic [2:0] held;

  always_ff @(posedge clk) begin
    if (rst) held <= '0;
    else held <= held + 3'(z_here) - 3'(block_exit);
  end

  a_marks_room :
  assert property (@(posedge clk) disable iff (rst) held <= 3'd4);
  a_marks_exit :
  assert property (@(posedge clk) disable iff (rst) block_exit |-> held != 3'd0);
  a_marks_block :
  assert property (@(posedge clk) disable iff (rst) fe_here |-> held != 3'd0);
  a_marks_in_step :
  assert property (@(posedge clk) disable iff (rst) held[1:0] == mark_push - mark_exit);

endmodule

bind cec_fb_capture cec_fb_marks_chk u_fb_marks_chk (
    .clk       (clk),
    .rst       (rst),
    .mark_push (mark_push_reg),
    .mark_exit (mark_exit_reg),
    .z_here    (z_here),
    .fe_here   (fe_here),
    .block_exit(block_exit)
);
