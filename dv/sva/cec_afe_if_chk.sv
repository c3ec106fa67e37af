`include "cec_defs.vh"

// Bound checker for the AFE interface: ready events, buffer order, block
// buffer pins, clip marks and the delivery of the loops' commands
module cec_afe_if_chk (
    input wire                        clk,
    input wire                        rst,
    input wire [   `CEC_LOOP_N_W-1:0] gain_pos,
    input wire                        cmd_taken,
    input wire [ `CEC_LOOP_CMD_W-1:0] cmd_taken_gain,
    input wire                        s_tdm_frame,
    input wire                        s_tdm_strobe,
    input wire [       `CEC_RX_W-1:0] s_tdm_rx,
    input wire [  `CEC_NUM_PORTS-1:0] port_run,
    input wire                        stop_valid,
    input wire [     `CEC_PORT_W-1:0] stop_port,
    input wire                        cmd_req_valid,
    input wire [     `CEC_PORT_W-1:0] cmd_req_port,
    input wire [                 3:0] cmd_req_seq,
    input wire [ `CEC_LOOP_CMD_W-1:0] cmd_req_phase,
    input wire [ `CEC_LOOP_CMD_W-1:0] cmd_req_gain,
    input wire                        m_cmd_valid,
    input wire [ `CEC_LOOP_CMD_W-1:0] m_cmd_phase,
    input wire [ `CEC_LOOP_CMD_W-1:0] m_cmd_gain,
    input wire                        rdy_valid,
    input wire [     `CEC_PORT_W-1:0] rdy_port,
    input wire [      `CEC_BUF_W-1:0] rdy_buf,
    input wire                        rdy_clip,
    input wire                        afe_sat_valid,
    input wire [     `CEC_PORT_W-1:0] afe_sat_port,
    input wire                        bb_rd_en,
    input wire [     `CEC_PORT_W-1:0] bb_rd_port,
    input wire [      `CEC_BUF_W-1:0] bb_rd_buf,
    input wire                        ram_wr_en,
    input wire [  `CEC_BB_ADDR_W-1:0] ram_wr_addr,
    input wire                        ram_rd_en,
    input wire [  `CEC_BB_ADDR_W-1:0] ram_rd_addr,
    input wire                        stat_rd_valid,
    input wire [     `CEC_PORT_W-1:0] stat_rd_port,
    input wire [`CEC_STAT_WORD_W-1:0] stat_rd_word,
    input wire                        stat_rd_ack,
    input wire [ `CEC_APB_DATA_W-1:0] stat_rd_data
);

  localparam LAST_SLOT = `CEC_NUM_PORTS - 1;
  localparam LAT = `CEC_AFE_RDY_LAT;
  localparam ENTRY_W = 4 + 2 * `CEC_LOOP_CMD_W;
  localparam integer HOLD = `CEC_CLIP_HOLD;

  // Own slot count and symbol bookkeeping
  reg [`CEC_PORT_W-1:0] slot;
  reg strobe_seen;
  reg [`CEC_PORT_W-1:0] strobe_slot;
  reg strobe_ran;
  reg [3:0] taken[0:`CEC_NUM_PORTS-1];
  reg [3:0] block[0:`CEC_NUM_PORTS-1];
  reg [`CEC_BUF_W-1:0] next_buf[0:`CEC_NUM_PORTS-1];
  reg [1:0] pend_valid[0:`CEC_NUM_PORTS-1];
  reg [ENTRY_W-1:0] pend_entry[0:`CEC_NUM_PORTS-1][0:1];
  integer position[0:`CEC_NUM_PORTS-1];
  reg [1:0] since_gain[0:`CEC_NUM_PORTS-1];
  reg [`CEC_NUM_PORTS-1:0] clamp_seen;
  reg [`CEC_RX_W-1:0] strobe_rx;
  reg [`CEC_NUM_PORTS-1:0] full_seen;
  reg [HOLD-1:0] clip_history[0:`CEC_NUM_PORTS-1];
  reg [`CEC_NUM_PORTS-1:0] run_before;
  reg [`CEC_NUM_PORTS-1:0] run_at_strobe[1:LAT];
  reg expect_rdy[2:LAT];
  reg [`CEC_PORT_W-1:0] expect_port[2:LAT];
  reg expect_wr[2:LAT];
  reg cmd_seen;
  reg [ENTRY_W-1:0] cmd_seen_entry;
  reg after_reset;

  // AFE_STATE reference: the position and commands left by a stop, and the
  // reads in flight
  integer held_position[0:`CEC_NUM_PORTS-1];
  reg [1:0] held_pend[0:`CEC_NUM_PORTS-1];
  reg stat_asked;
  reg [`CEC_PORT_W-1:0] stat_asked_port;
  reg stat_due;
  reg [`CEC_APB_DATA_W-1:0] stat_due_word;

  wire [`CEC_PORT_W-1:0] slot_now = s_tdm_frame ? {`CEC_PORT_W{1'b0}} :
      slot == LAST_SLOT[`CEC_PORT_W-1:0] ? {`CEC_PORT_W{1'b0}} : slot + 1'b1;
  wire stopped = stop_valid && stop_port == strobe_slot;
  wire take = strobe_seen && strobe_ran && !stopped;
  wire eighth = take && taken[strobe_slot] == 4'd7;
  wire [3:0] strobe_block = block[strobe_slot];
  wire due = eighth && pend_valid[strobe_slot][strobe_block[0]] &&
      pend_entry[strobe_slot][strobe_block[0]][2*`CEC_LOOP_CMD_W+:4] + 4'd2 == strobe_block;
  wire [ENTRY_W-1:0] due_entry = pend_entry[strobe_slot][strobe_block[0]];
  wire [3:0] request_lead = block[cmd_req_port] - cmd_req_seq;

  // Clip of the ready block by its own samples, and by the blocks before it
  wire strobe_full = strobe_rx == `CEC_RX_FULL_POS || strobe_rx == `CEC_RX_FULL_NEG;
  wire rdy_own_clip = full_seen[rdy_port] || clamp_seen[rdy_port] ||
      (afe_sat_valid && afe_sat_port == rdy_port);
  wire rdy_held = clip_history[rdy_port] != {HOLD{1'b0}};

  integer port;
  integer stage;
  always @(posedge clk) begin
    if (rst) begin
      slot        <= LAST_SLOT[`CEC_PORT_W-1:0];
      strobe_seen <= 1'b0;
      run_before  <= {`CEC_NUM_PORTS{1'b0}};
      cmd_seen    <= 1'b0;
      after_reset <= 1'b1;
      for (stage = 2; stage <= LAT; stage = stage + 1) begin
        expect_rdy[stage] <= 1'b0;
        expect_wr[stage]  <= 1'b0;
      end
      stat_asked <= 1'b0;
      stat_due   <= 1'b0;
      for (stage = 1; stage <= LAT; stage = stage + 1) run_at_strobe[stage] <= {`CEC_NUM_PORTS{1'b0}};
      for (port = 0; port < `CEC_NUM_PORTS; port = port + 1) begin
        taken[port]         <= 4'd0;
        block[port]         <= 4'd0;
        next_buf[port]      <= {`CEC_BUF_W{1'b0}};
        pend_valid[port]    <= 2'b00;
        position[port]      <= 0;
        since_gain[port]    <= 2'd3;
        clip_history[port]  <= {HOLD{1'b0}};
        held_position[port] <= 0;
        held_pend[port]     <= 2'b00;
      end
      clamp_seen <= {`CEC_NUM_PORTS{1'b0}};
      full_seen  <= {`CEC_NUM_PORTS{1'b0}};
    end else begin
      after_reset      <= 1'b0;
      slot             <= slot_now;
      strobe_seen      <= s_tdm_strobe;
      strobe_slot      <= slot_now;
      strobe_ran       <= port_run[slot_now];
      strobe_rx        <= s_tdm_rx;
      run_before       <= port_run;
      run_at_strobe[1] <= port_run;
      for (stage = 2; stage <= LAT; stage = stage + 1)
      run_at_strobe[stage] <= run_at_strobe[stage-1];
      cmd_seen       <= m_cmd_valid;
      cmd_seen_entry <= {4'd0, m_cmd_phase, m_cmd_gain};

      // Ready and write pipeline, cancelled by a stop of its port
      expect_rdy[2]  <= eighth;
      expect_wr[2]   <= take;
      expect_port[2] <= strobe_slot;
      for (stage = 3; stage <= LAT; stage = stage + 1) begin
        expect_rdy[stage] <= expect_rdy[stage-1] &&
            !(stop_valid && stop_port == expect_port[stage-1]);
        expect_wr[stage] <= expect_wr[stage-1] &&
            !(stop_valid && stop_port == expect_port[stage-1]);
        expect_port[stage] <= expect_port[stage-1];
      end

      if (rdy_valid) begin
        next_buf[rdy_port] <= next_buf[rdy_port] == 2'd2 ? 2'd0 : next_buf[rdy_port] + 2'd1;
      end
      if (cmd_req_valid) begin
        pend_valid[cmd_req_port][cmd_req_seq[0]] <= 1'b1;
        pend_entry[cmd_req_port][cmd_req_seq[0]] <= {cmd_req_seq, cmd_req_phase, cmd_req_gain};
      end
      if (take) begin
        taken[strobe_slot] <= taken[strobe_slot] == 4'd7 ? 4'd0 : taken[strobe_slot] + 4'd1;
      end
      if (eighth) begin
        block[strobe_slot] <= strobe_block + 4'd1;
        pend_valid[strobe_slot][strobe_block[0]] <= 1'b0;
      end
      if (eighth) begin
        since_gain[strobe_slot] <= due && due_entry[1:0] != `CEC_LOOP_CMD_NONE ? 2'd0 :
            since_gain[strobe_slot] == 2'd3 ? 2'd3 : since_gain[strobe_slot] + 2'd1;
      end
      if (afe_sat_valid) clamp_seen[afe_sat_port] <= 1'b1;
      if (rdy_valid) clamp_seen[rdy_port] <= 1'b0;
      if (rdy_valid) full_seen[rdy_port] <= 1'b0;
      if (take && strobe_full) full_seen[strobe_slot] <= 1'b1;
      if (rdy_valid) begin
        clip_history[rdy_port] <= {clip_history[rdy_port][HOLD-2:0], rdy_own_clip};
      end
      if (due && due_entry[1:0] == `CEC_LOOP_CMD_UP) begin
        position[strobe_slot] <= position[strobe_slot] + 1;
      end else if (due && due_entry[1:0] == `CEC_LOOP_CMD_DOWN) begin
        position[strobe_slot] <= position[strobe_slot] - 1;
      end
      // A stop of a running port leaves its position and pending commands,
      // and a request while it is off joins them
      stat_asked      <= stat_rd_valid && stat_rd_word == `CEC_STAT_AFE_STATE;
      stat_asked_port <= stat_rd_port;
      stat_due        <= stat_asked;
      stat_due_word   <= status_word(stat_asked_port);
      for (port = 0; port < `CEC_NUM_PORTS; port = port + 1) begin
        if (run_before[port] && stop_valid && stop_port == port[`CEC_PORT_W-1:0]) begin
          held_position[port] <= position[port];
          held_pend[port] <= pend_valid[port] | request_bits(port);
        end else if (!run_before[port]) begin
          held_pend[port] <= held_pend[port] | request_bits(port);
        end
      end
      for (port = 0; port < `CEC_NUM_PORTS; port = port + 1) begin
        if (!run_before[port] || (stop_valid && stop_port == port[`CEC_PORT_W-1:0])) begin
          taken[port]        <= 4'd0;
          block[port]        <= 4'd0;
          next_buf[port]     <= {`CEC_BUF_W{1'b0}};
          pend_valid[port]   <= 2'b00;
          position[port]     <= 0;
          since_gain[port]   <= 2'd3;
          clamp_seen[port]   <= 1'b0;
          full_seen[port]    <= 1'b0;
          clip_history[port] <= {HOLD{1'b0}};
        end
      end
    end
  end

  function automatic [1:0] request_bits(input integer port);
    request_bits = 2'b00;
    if (cmd_req_valid && cmd_req_port == port[`CEC_PORT_W-1:0]) begin
      request_bits[cmd_req_seq[0]] = 1'b1;
    end
  endfunction

  function automatic [`CEC_AFE_CMD_W-1:0] status_command(input pending, input [ENTRY_W-1:0] entry);
    status_command = '0;
    if (pending) begin
      status_command[`CEC_AFE_CMD_PHASE] = entry[`CEC_LOOP_CMD_W+:`CEC_LOOP_CMD_W];
      status_command[`CEC_AFE_CMD_GAIN]  = entry[0+:`CEC_LOOP_CMD_W];
      status_command[`CEC_AFE_CMD_BLOCK] = entry[2*`CEC_LOOP_CMD_W+:4];
    end
  endfunction

  function automatic [`CEC_APB_DATA_W-1:0] status_word(input [`CEC_PORT_W-1:0] port);
    reg [1:0] pending;
    integer at;
    begin
      pending = run_before[port] ? pend_valid[port] : held_pend[port];
      at = run_before[port] ? position[port] : held_position[port];
      status_word = '0;
      status_word[`CEC_AFE_STATE_N] = at[`CEC_LOOP_N_W-1:0];
      status_word[`CEC_AFE_STATE_PEND_EVEN] = pending[0];
      status_word[`CEC_AFE_STATE_PEND_ODD] = pending[1];
      status_word[`CEC_AFE_STATE_EVEN] = status_command(pending[0], pend_entry[port][0]);
      status_word[`CEC_AFE_STATE_ODD] = status_command(pending[1], pend_entry[port][1]);
    end
  endfunction

  // AFE_STATE answers two cycles after the request from the state of the
  // cycle between, and every other cycle the answer lines are quiet
  a_stat_ack :
  assert property (@(posedge clk) disable iff (rst || after_reset) stat_rd_ack == stat_due);
  a_stat_word :
  assert property (@(posedge clk) disable iff (rst || after_reset)
      stat_rd_ack |-> stat_rd_data == stat_due_word);
  a_stat_quiet :
  assert property (@(posedge clk) disable iff (rst) !stat_rd_ack |-> stat_rd_data == '0);

  // One ready event per eight taken symbols, only for running ports
  a_rdy_count :
  assert property (@(posedge clk) disable iff (rst || after_reset) rdy_valid == expect_rdy[LAT]);
  a_rdy_port :
  assert property (@(posedge clk) disable iff (rst || after_reset)
      rdy_valid |-> rdy_port == expect_port[LAT]);
  a_rdy_running :
  assert property (@(posedge clk) disable iff (rst || after_reset)
      rdy_valid |-> run_at_strobe[LAT][rdy_port]);

  // Every taken symbol is written in the cycle of its block's ready event,
  // into its own port's buffers, unless a stop of the port came first. A stop
  // in the write cycle is too late, as it is for the ready event.
  a_bb_write :
  assert property (@(posedge clk) disable iff (rst || after_reset) ram_wr_en == expect_wr[LAT]);
  a_bb_write_port :
  assert property (@(posedge clk) disable iff (rst || after_reset)
      ram_wr_en |-> ram_wr_addr / `CEC_BUF_BLOCKS == expect_port[LAT]);

  // The read is made a cycle after its request, at port x 3 + buffer, and no
  // word is read in the cycle it is written, which the macro answers with X
  a_bb_read :
  assert property (@(posedge clk) disable iff (rst || after_reset) ram_rd_en == $past(bb_rd_en));
  a_bb_read_addr :
  assert property (@(posedge clk) disable iff (rst || after_reset) ram_rd_en |-> ram_rd_addr == $past(
      bb_rd_port
  ) * `CEC_BUF_BLOCKS + $past(
      bb_rd_buf
  ));
  a_bb_read_range :
  assert property (@(posedge clk) disable iff (rst) bb_rd_en |-> bb_rd_buf < `CEC_BUF_BLOCKS);
  a_bb_no_collision :
  assert property (@(posedge clk) disable iff (rst)
      !(ram_rd_en && ram_wr_en && ram_rd_addr == ram_wr_addr));

  // Buffer index runs 0, 1, 2 from the enable
  a_rdy_buf :
  assert property (@(posedge clk) disable iff (rst || after_reset)
      rdy_valid |-> rdy_buf == next_buf[rdy_port]);
  a_rdy_buf_range :
  assert property (@(posedge clk) disable iff (rst) rdy_valid |-> rdy_buf < 2'd3);

  // Command lines carry a command or nothing
  a_cmd_idle :
  assert property (@(posedge clk) disable iff (rst)
      !m_cmd_valid |-> m_cmd_phase == `CEC_LOOP_CMD_NONE && m_cmd_gain == `CEC_LOOP_CMD_NONE);
  a_cmd_not_empty :
  assert property (@(posedge clk) disable iff (rst)
      m_cmd_valid |-> m_cmd_phase != `CEC_LOOP_CMD_NONE || m_cmd_gain != `CEC_LOOP_CMD_NONE);

  // A request reaches the interface before its slot, at most once per block
  a_cmd_req_in_time :
  assert property (@(posedge clk) disable iff (rst || after_reset)
      cmd_req_valid && port_run[cmd_req_port] |-> request_lead == 4'd1 || request_lead == 4'd2);
  a_cmd_req_once :
  assert property (@(posedge clk) disable iff (rst || after_reset)
      cmd_req_valid && port_run[cmd_req_port] |-> !pend_valid[cmd_req_port][cmd_req_seq[0]]);

  // The command of block k rides with the strobe of symbol 8(k+2)+7, and no
  // other strobe carries one
  a_cmd_delivered :
  assert property (@(posedge clk) disable iff (rst || after_reset)
      due |-> cmd_seen && cmd_seen_entry[2*`CEC_LOOP_CMD_W-1:0] == due_entry[2*`CEC_LOOP_CMD_W-1:0]);
  a_cmd_only_when_due :
  assert property (@(posedge clk) disable iff (rst || after_reset) take && cmd_seen |-> due);

  // The loops never ask past the gain clamp
  a_gain_clamp :
  assert property (@(posedge clk) disable iff (rst || after_reset)
      due |-> !(due_entry[1:0] == `CEC_LOOP_CMD_UP && position[strobe_slot] >= 7) &&
      !(due_entry[1:0] == `CEC_LOOP_CMD_DOWN && position[strobe_slot] <= -8));

  // Gain parts reach the AFE at least three blocks apart, because the two
  // blocks after a gain command make none
  a_gain_spacing :
  assert property (@(posedge clk) disable iff (rst || after_reset)
      due && due_entry[1:0] != `CEC_LOOP_CMD_NONE |-> since_gain[strobe_slot] >= 2'd2);

  // A clamp of the gain compensation marks its block clipped
  a_clamp_clips :
  assert property (@(posedge clk) disable iff (rst || after_reset)
      rdy_valid && (clamp_seen[rdy_port] || (afe_sat_valid && afe_sat_port == rdy_port)) |->
      rdy_clip);

  // So does a full-scale sample on the bus
  a_full_clips :
  assert property (@(posedge clk) disable iff (rst || after_reset)
      rdy_valid && full_seen[rdy_port] |-> rdy_clip);

  // A block without a clipped sample of its own carries CLIP exactly when one
  // of the port's previous CEC_CLIP_HOLD blocks since the enable had one
  a_clip_hold :
  assert property (@(posedge clk) disable iff (rst || after_reset)
      rdy_valid && !rdy_own_clip |-> rdy_clip == rdy_held);

  // Cover points of the test plan
  localparam [`CEC_LOOP_N_W-1:0] GAIN_TOP = {1'b0, {(`CEC_LOOP_N_W - 1) {1'b1}}};

  c_phase_later :
  cover property (@(posedge clk) disable iff (rst) m_cmd_valid && m_cmd_phase == `CEC_LOOP_CMD_UP);
  c_phase_earlier :
  cover property (@(posedge clk) disable iff (rst) m_cmd_valid && m_cmd_phase == `CEC_LOOP_CMD_DOWN);
  c_gain_up :
  cover property (@(posedge clk) disable iff (rst) m_cmd_valid && m_cmd_gain == `CEC_LOOP_CMD_UP);
  c_gain_down :
  cover property (@(posedge clk) disable iff (rst) m_cmd_valid && m_cmd_gain == `CEC_LOOP_CMD_DOWN);
  c_gain_to_clamp :
  cover property (@(posedge clk) disable iff (rst)
      cmd_taken && cmd_taken_gain == `CEC_LOOP_CMD_UP && gain_pos == GAIN_TOP - 1'b1);
  c_compensation_clamp :
  cover property (@(posedge clk) disable iff (rst) afe_sat_valid);

endmodule

bind cec_afe_if cec_afe_if_chk u_afe_if_chk (
    .clk           (clk),
    .rst           (rst),
    .gain_pos      (gain_pos),
    .cmd_taken     (cmd_taken),
    .cmd_taken_gain(cmd_taken_gain_reg),
    .s_tdm_frame   (s_tdm_frame),
    .s_tdm_strobe  (s_tdm_strobe),
    .s_tdm_rx      (s_tdm_rx),
    .port_run      (port_run),
    .stop_valid    (stop_valid),
    .stop_port     (stop_port),
    .cmd_req_valid (cmd_req_valid),
    .cmd_req_port  (cmd_req_port),
    .cmd_req_seq   (cmd_req_seq),
    .cmd_req_phase (cmd_req_phase),
    .cmd_req_gain  (cmd_req_gain),
    .m_cmd_valid   (m_cmd_valid),
    .m_cmd_phase   (m_cmd_phase),
    .m_cmd_gain    (m_cmd_gain),
    .rdy_valid     (rdy_valid),
    .rdy_port      (rdy_port),
    .rdy_buf       (rdy_buf),
    .rdy_clip      (rdy_clip),
    .afe_sat_valid (afe_sat_valid),
    .afe_sat_port  (afe_sat_port),
    .bb_rd_en      (bb_rd_en),
    .bb_rd_port    (bb_rd_port),
    .bb_rd_buf     (bb_rd_buf),
    .ram_wr_en     (bb_wr_en_reg),
    .ram_wr_addr   (bb_wr_addr_reg),
    .ram_rd_en     (bb_rd_en_reg),
    .ram_rd_addr   (bb_rd_addr_reg),
    .stat_rd_valid (stat_rd_valid),
    .stat_rd_port  (stat_rd_port),
    .stat_rd_word  (stat_rd_word),
    .stat_rd_ack   (stat_rd_ack),
    .stat_rd_data  (stat_rd_data)
);
