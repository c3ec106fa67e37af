`include "cec_defs.vh"

// AFE interface alone in Icarus, against the testbench's own port model
module cec_afe_if_tb;

  localparam PORTS = `CEC_NUM_PORTS;
  localparam SYMS = `CEC_SYMS;
  localparam HOLD = `CEC_CLIP_HOLD;
  localparam LAT = `CEC_AFE_RDY_LAT;
  localparam RING = 8;
  localparam FRAMES = 640;
  localparam WATCHDOG = 40000;
  localparam NONE = -1000;

  // Directed cases, one port each
  localparam PORT_SINGLE = 0;
  localparam PORT_STOP = 13;
  localparam PORT_TWICE = 29;
  localparam PORT_CLAMP = 47;
  localparam RANDOM_COUNT = 8;

  // Clip marks of the directed ports, one bit per ready event, first event on
  // the left
  localparam [10:0] TRACE_SINGLE = 11'b00111111100;
  localparam [12:0] TRACE_TWICE = 13'b0111111111100;
  localparam [20:0] TRACE_CLAMP = 21'b000011111110111111100;
  localparam [14:0] TRACE_STOP = 15'b011_00000000_1_000;

  reg clk = 1'b0;
  reg rst = 1'b1;
  reg s_tdm_frame = 1'b0;
  reg s_tdm_strobe = 1'b0;
  reg [`CEC_RX_W-1:0] s_tdm_rx = 0;
  reg [`CEC_TX_W-1:0] s_tdm_tx = 0;
  reg [PORTS-1:0] port_run = 0;
  reg [PORTS-1:0] port_gen = 0;
  reg stop_valid = 1'b0;
  reg [`CEC_PORT_W-1:0] stop_port = 0;
  reg bb_rd_en = 1'b0;
  reg [`CEC_PORT_W-1:0] bb_rd_port = 0;
  reg [`CEC_BUF_W-1:0] bb_rd_buf = 0;
  reg cmd_req_valid = 1'b0;
  reg [`CEC_PORT_W-1:0] cmd_req_port = 0;
  reg [3:0] cmd_req_seq = 0;
  reg [`CEC_LOOP_CMD_W-1:0] cmd_req_phase = 0;
  reg [`CEC_LOOP_CMD_W-1:0] cmd_req_gain = 0;
  reg stat_rd_valid = 1'b0;
  reg [`CEC_PORT_W-1:0] stat_rd_port = 0;
  reg [`CEC_STAT_WORD_W-1:0] stat_rd_word = 0;

  wire stat_rd_ack;
  wire [`CEC_APB_DATA_W-1:0] stat_rd_data;
  wire m_cmd_valid;
  wire [`CEC_LOOP_CMD_W-1:0] m_cmd_phase;
  wire [`CEC_LOOP_CMD_W-1:0] m_cmd_gain;
  wire rdy_valid;
  wire [`CEC_PORT_W-1:0] rdy_port;
  wire [`CEC_BUF_W-1:0] rdy_buf;
  wire rdy_gen;
  wire rdy_clip;
  wire afe_sat_valid;
  wire [`CEC_PORT_W-1:0] afe_sat_port;
  wire [`CEC_BB_W-1:0] bb_rd_data;

  always #5 clk = ~clk;

  cec_afe_if dut (
      .clk          (clk),
      .rst          (rst),
      .s_tdm_frame  (s_tdm_frame),
      .s_tdm_strobe (s_tdm_strobe),
      .s_tdm_rx     (s_tdm_rx),
      .s_tdm_tx     (s_tdm_tx),
      .port_run     (port_run),
      .port_gen     (port_gen),
      .stop_valid   (stop_valid),
      .stop_port    (stop_port),
      .bb_rd_en     (bb_rd_en),
      .bb_rd_port   (bb_rd_port),
      .bb_rd_buf    (bb_rd_buf),
      .cmd_req_valid(cmd_req_valid),
      .cmd_req_port (cmd_req_port),
      .cmd_req_seq  (cmd_req_seq),
      .cmd_req_phase(cmd_req_phase),
      .cmd_req_gain (cmd_req_gain),
      .stat_rd_valid(stat_rd_valid),
      .stat_rd_port (stat_rd_port),
      .stat_rd_word (stat_rd_word),
      .stat_rd_ack  (stat_rd_ack),
      .stat_rd_data (stat_rd_data),
      .m_cmd_valid  (m_cmd_valid),
      .m_cmd_phase  (m_cmd_phase),
      .m_cmd_gain   (m_cmd_gain),
      .rdy_valid    (rdy_valid),
      .rdy_port     (rdy_port),
      .rdy_buf      (rdy_buf),
      .rdy_gen      (rdy_gen),
      .rdy_clip     (rdy_clip),
      .afe_sat_valid(afe_sat_valid),
      .afe_sat_port (afe_sat_port),
      .bb_rd_data   (bb_rd_data)
  );

  integer seed = 7;
  integer errors = 0;
  integer cycle = 0;
  reg finished = 1'b0;

  // Port model: run state, strobe pattern and the block being assembled
  reg [PORTS-1:0] run_now = 0;
  reg [PORTS-1:0] run_prev = 0;
  reg [PORTS-1:0] gen_now = 0;
  reg [PORTS-1:0] strobing = 0;
  reg [PORTS-1:0] random_port = 0;
  integer period[0:PORTS-1];
  integer phase[0:PORTS-1];
  integer run_count[0:PORTS-1];
  integer enable_at[0:PORTS-1];
  integer stop_at[0:PORTS-1];
  integer sym[0:PORTS-1];
  integer block[0:PORTS-1];
  integer position[0:PORTS-1];
  integer last_clip[0:PORTS-1];
  integer magnitude[0:PORTS-1];
  integer clip_sym[0:PORTS-1];
  integer clamp_sym[0:PORTS-1];
  reg own_clip[0:PORTS-1];
  reg own_full[0:PORTS-1];
  reg block_gen[0:PORTS-1];
  reg [`CEC_BB_W-1:0] word[0:PORTS-1];

  // Pending commands by block number modulo 4
  reg cmd_valid[0:4*PORTS-1];
  reg [`CEC_LOOP_CMD_W-1:0] cmd_phase[0:4*PORTS-1];
  reg [`CEC_LOOP_CMD_W-1:0] cmd_gain[0:4*PORTS-1];
  integer request_position[0:PORTS-1];
  integer last_gain_request[0:PORTS-1];

  // AFE_STATE model. The live view follows the interface's registers: a
  // symbol counts the cycle after its strobe, a request and a stop in their
  // own cycle. A stop leaves the held view, which a later request joins.
  integer st_pos[0:PORTS-1];
  reg st_pend[0:2*PORTS-1];
  reg [3:0] st_seq[0:2*PORTS-1];
  reg [`CEC_LOOP_CMD_W-1:0] st_phase[0:2*PORTS-1];
  reg [`CEC_LOOP_CMD_W-1:0] st_gain[0:2*PORTS-1];
  integer held_pos[0:PORTS-1];
  reg held_pend[0:2*PORTS-1];
  integer stop_block[0:PORTS-1];
  integer late_at[0:PORTS-1];

  // Eighth symbols taken in this cycle and the one before, and the request of
  // this cycle
  reg take_now = 1'b0;
  integer take_now_port = 0;
  integer take_now_parity = 0;
  integer take_now_step = 0;
  reg take_prev = 1'b0;
  integer take_prev_port = 0;
  integer take_prev_parity = 0;
  integer take_prev_step = 0;
  reg req_now = 1'b0;
  integer req_now_port = 0;
  integer req_now_seq = 0;
  reg [`CEC_LOOP_CMD_W-1:0] req_now_phase = 0;
  reg [`CEC_LOOP_CMD_W-1:0] req_now_gain = 0;

  // Status reads in flight, answered two cycles after the request
  reg stat_expect[0:2];
  reg [`CEC_APB_DATA_W-1:0] stat_expect_data[0:2];
  integer stat_checked = 0;
  integer cover_stat_reset = 0;
  integer cover_stat_retire_seen = 0;
  integer cover_stat_retire_next = 0;
  integer cover_stat_request = 0;
  integer cover_stat_gain = 0;
  integer cover_stat_two = 0;
  integer cover_stat_held = 0;
  integer cover_stat_held_pos = 0;
  integer cover_stat_late = 0;
  integer cover_stat_late_stop = 0;
  integer cover_stat_enable = 0;
  integer cover_stat_other = 0;

  // Expected ready and saturation events, by cycle modulo RING
  reg ring_rdy[0:RING-1];
  reg [`CEC_PORT_W-1:0] ring_rdy_port[0:RING-1];
  reg [`CEC_BUF_W-1:0] ring_rdy_buf[0:RING-1];
  reg ring_rdy_gen[0:RING-1];
  reg ring_rdy_clip[0:RING-1];
  reg [`CEC_BB_W-1:0] ring_rdy_word[0:RING-1];
  reg ring_sat[0:RING-1];
  reg [`CEC_PORT_W-1:0] ring_sat_port[0:RING-1];

  // Expected block buffer writes, one for every taken symbol, in the cycle of
  // the block's ready event
  reg ring_wr[0:RING-1];
  reg [`CEC_PORT_W-1:0] ring_wr_port[0:RING-1];
  reg [`CEC_BB_ADDR_W-1:0] ring_wr_addr[0:RING-1];

  // Expected command lines of this cycle
  reg expect_cmd = 1'b0;
  reg [`CEC_LOOP_CMD_W-1:0] expect_cmd_phase = 0;
  reg [`CEC_LOOP_CMD_W-1:0] expect_cmd_gain = 0;
  reg stop_prev = 1'b0;
  integer stop_prev_port = 0;

  // Clip marks seen per port, newest in bit 0
  reg [255:0] trace[0:PORTS-1];
  integer trace_len[0:PORTS-1];

  // Coverage counts
  integer ready_count = 0;
  integer checked = 0;
  integer sat_count = 0;
  integer cmd_count = 0;
  integer cover_held = 0;
  integer cover_hold_end = 0;
  integer cover_restart = 0;
  integer cover_clamp_only = 0;
  integer cover_last_clamp = 0;
  integer cover_stop_in_hold = 0;
  integer cover_cancel = 0;
  integer cover_write_stop = 0;
  integer cover_gain = 0;
  integer cover_full_no_clamp = 0;
  integer cover_ignored_full = 0;

  function integer rand_below(input integer limit);
    rand_below = ($random(seed) & 32'h7fffffff) % limit;
  endfunction

  // Compensation coefficient C[n] of the datapath document
  function integer comp_coef(input integer n);
    case (n)
      -8: comp_coef = 65536;
      -7: comp_coef = 55109;
      -6: comp_coef = 46341;
      -5: comp_coef = 38968;
      -4: comp_coef = 32768;
      -3: comp_coef = 27554;
      -2: comp_coef = 23170;
      -1: comp_coef = 19484;
      0: comp_coef = 16384;
      1: comp_coef = 13777;
      2: comp_coef = 11585;
      3: comp_coef = 9742;
      4: comp_coef = 8192;
      5: comp_coef = 6889;
      6: comp_coef = 5793;
      default: comp_coef = 4871;
    endcase
  endfunction

  // rnd(r_raw * C[n], 14) before the clamp
  function integer scaled(input integer raw, input integer n);
    reg signed [63:0] product;
    begin
      product = raw;
      product = product * comp_coef(n) + 8192;
      scaled  = product >>> 14;
    end
  endfunction

  // Peak field: min(max |r|, 32767) >> 11
  function [`CEC_BB_PEAK_W-1:0] peak_of(input integer value);
    peak_of = ((value > 32767) ? 32767 : value) >> 11;
  endfunction

  function integer gain_step(input [`CEC_LOOP_CMD_W-1:0] gain);
    gain_step = gain == `CEC_LOOP_CMD_UP ? 1 : gain == `CEC_LOOP_CMD_DOWN ? -1 : 0;
  endfunction

  function [`CEC_LOOP_CMD_W-1:0] random_part(input integer pick);
    random_part = pick == 1 ? `CEC_LOOP_CMD_UP : pick == 2 ? `CEC_LOOP_CMD_DOWN :
        `CEC_LOOP_CMD_NONE;
  endfunction

  function held_now(input integer port);
    held_now = last_clip[port] != NONE && block[port] - last_clip[port] <= HOLD;
  endfunction

  task clear_port(input integer port);
    integer k;
    begin
      sym[port] = 0;
      block[port] = 0;
      position[port] = 0;
      last_clip[port] = NONE;
      request_position[port] = 0;
      last_gain_request[port] = NONE;
      for (k = 0; k < 4; k = k + 1) cmd_valid[4*port+k] = 1'b0;
    end
  endtask

  // Receive sample of a directed port; blocks and symbols count from the
  // port's enable, runs from 0
  function integer directed_sample(input integer port, input integer sample);
    integer run;
    begin
      run = run_count[port] - 1;
      directed_sample = sample;
      if (!run_now[port]) begin
        directed_sample = -32768;
      end else if (port == PORT_SINGLE) begin
        if (block[port] == 2 && sym[port] == 5) directed_sample = -32768;
      end else if (port == PORT_TWICE) begin
        if (block[port] == 1 && sym[port] == 0) directed_sample = 32767;
        if (block[port] == 4 && sym[port] == 7) directed_sample = -32768;
      end else if (port == PORT_CLAMP) begin
        // n = -1 from block 3: 27554 lands on 32767 without a clamp
        if (block[port] == 3 && sym[port] == 2) directed_sample = 27554;
        if (block[port] == 4 && sym[port] == 7) directed_sample = 30000;
        if (block[port] == 12 && sym[port] == 2) directed_sample = -31000;
      end else if (port == PORT_STOP) begin
        if (run == 0 && block[port] == 1 && sym[port] == 3) directed_sample = 32767;
        if (run == 2 && block[port] == 0 && sym[port] == 6) directed_sample = -32768;
      end
    end
  endfunction

  // Random port: a full-scale sample or a clamp at the drawn symbol, small
  // samples otherwise, so that no other sample clamps at n = -8
  function integer random_sample(input integer port);
    integer sample;
    begin
      sample = rand_below(16000) - 8000;
      if (!run_now[port] && rand_below(4) == 0) sample = -32768;
      if (run_now[port] && sym[port] == clip_sym[port]) begin
        sample = rand_below(2) ? 32767 : -32768;
      end
      if (run_now[port] && sym[port] == clamp_sym[port]) begin
        sample = rand_below(2) ? 30000 + rand_below(2767) : -30000 - rand_below(2767);
      end
      random_sample = sample;
    end
  endfunction

  // A random port draws its clip symbols at the first symbol of each block.
  // It asks for a command for the block before, within the gain clamp and
  // with no gain part in the two blocks after one.
  task random_block_start(input integer port);
    integer k;
    integer pick;
    reg [`CEC_LOOP_CMD_W-1:0] part_phase;
    reg [`CEC_LOOP_CMD_W-1:0] part_gain;
    begin
      clip_sym[port]  = rand_below(6) == 0 ? rand_below(SYMS) : NONE;
      clamp_sym[port] = (position[port] < 0 && rand_below(3) == 0) ? rand_below(SYMS) : NONE;
      if (block[port] > 0 && rand_below(2) == 0) begin
        k = block[port] - 1;
        part_phase = random_part(rand_below(3));
        part_gain = `CEC_LOOP_CMD_NONE;
        if (k - last_gain_request[port] >= 3) begin
          pick = rand_below(3);
          if (pick == 1 && request_position[port] < 7) part_gain = `CEC_LOOP_CMD_UP;
          if (pick == 2 && request_position[port] > -8) part_gain = `CEC_LOOP_CMD_DOWN;
        end
        if (part_phase != `CEC_LOOP_CMD_NONE || part_gain != `CEC_LOOP_CMD_NONE) begin
          request(port, k, part_phase, part_gain);
        end
      end
    end
  endtask

  task request(input integer port, input integer k, input [`CEC_LOOP_CMD_W-1:0] part_phase,
               input [`CEC_LOOP_CMD_W-1:0] part_gain);
    begin
      cmd_valid[4*port+k%4] = 1'b1;
      cmd_phase[4*port+k%4] = part_phase;
      cmd_gain[4*port+k%4]  = part_gain;
      if (part_gain != `CEC_LOOP_CMD_NONE) begin
        last_gain_request[port] = k;
        request_position[port]  = request_position[port] + gain_step(part_gain);
      end
      drive_request(port, k, part_phase, part_gain);
    end
  endtask

  task drive_request(input integer port, input integer k, input [`CEC_LOOP_CMD_W-1:0] part_phase,
                     input [`CEC_LOOP_CMD_W-1:0] part_gain);
    begin
      cmd_req_valid <= 1'b1;
      cmd_req_port  <= port;
      cmd_req_seq   <= k;
      cmd_req_phase <= part_phase;
      cmd_req_gain  <= part_gain;
      req_now = 1'b1;
      req_now_port = port;
      req_now_seq = k % 16;
      req_now_phase = part_phase;
      req_now_gain = part_gain;
    end
  endtask

  // The request of the slot that was issued before a stop, made in the cycle
  // of the stop or while the port is off. It is for the block before the one the stop cut short, and
  // only when that block has asked for nothing yet.
  task late_request(input integer port);
    reg [`CEC_LOOP_CMD_W-1:0] part_phase;
    reg [`CEC_LOOP_CMD_W-1:0] part_gain;
    begin
      part_phase = random_part(1 + rand_below(2));
      part_gain  = rand_below(2) ? `CEC_LOOP_CMD_DOWN : `CEC_LOOP_CMD_NONE;
      drive_request(port, stop_block[port] - 1, part_phase, part_gain);
      cover_stat_late = cover_stat_late + 1;
      if (stop_prev && stop_prev_port == port) cover_stat_late_stop = cover_stat_late_stop + 1;
    end
  endtask

  // Interface registers at the end of this cycle
  task status_update;
    integer port;
    integer parity;
    reg request_here;
    reg stop_here;
    begin
      if (req_now) begin
        parity = req_now_seq % 2;
        st_seq[2*req_now_port+parity] = req_now_seq;
        st_phase[2*req_now_port+parity] = req_now_phase;
        st_gain[2*req_now_port+parity] = req_now_gain;
      end
      for (port = 0; port < PORTS; port = port + 1) begin
        request_here = req_now && req_now_port == port;
        stop_here = stop_prev && stop_prev_port == port;
        parity = req_now_seq % 2;
        if (!run_prev[port] || stop_here) begin
          if (run_prev[port]) begin
            held_pos[port] = st_pos[port];
            held_pend[2*port] = st_pend[2*port];
            held_pend[2*port+1] = st_pend[2*port+1];
          end
          if (request_here) held_pend[2*port+parity] = 1'b1;
          st_pos[port] = 0;
          st_pend[2*port] = 1'b0;
          st_pend[2*port+1] = 1'b0;
        end else begin
          if (take_prev && take_prev_port == port) begin
            st_pend[2*port+take_prev_parity] = 1'b0;
            st_pos[port] = st_pos[port] + take_prev_step;
          end
          if (request_here && !(take_prev && take_prev_port == port &&
                                take_prev_parity == parity)) begin
            st_pend[2*port+parity] = 1'b1;
          end
        end
      end
    end
  endtask

  function [`CEC_AFE_CMD_W-1:0] status_command(input integer index, input pending);
    begin
      status_command = 0;
      if (pending) begin
        status_command[`CEC_AFE_CMD_PHASE] = st_phase[index];
        status_command[`CEC_AFE_CMD_GAIN]  = st_gain[index];
        status_command[`CEC_AFE_CMD_BLOCK] = st_seq[index];
      end
    end
  endfunction

  // Expected AFE_STATE of a port in the next cycle, from the run bit that the
  // interface registers in this one
  function [`CEC_APB_DATA_W-1:0] status_word(input integer port);
    integer pos;
    reg even;
    reg odd;
    begin
      pos = run_now[port] ? st_pos[port] : held_pos[port];
      even = run_now[port] ? st_pend[2*port] : held_pend[2*port];
      odd = run_now[port] ? st_pend[2*port+1] : held_pend[2*port+1];
      status_word = 0;
      status_word[`CEC_AFE_STATE_N] = pos;
      status_word[`CEC_AFE_STATE_PEND_EVEN] = even;
      status_word[`CEC_AFE_STATE_PEND_ODD] = odd;
      status_word[`CEC_AFE_STATE_EVEN] = status_command(2 * port, even);
      status_word[`CEC_AFE_STATE_ODD] = status_command(2 * port + 1, odd);
    end
  endfunction

  // One status read a cycle: the port of this slot or of the one before,
  // which meets its symbols and requests, or any port. Now and then another
  // word, which the interface leaves unanswered.
  task status_read;
    integer port;
    integer pick;
    reg [`CEC_APB_DATA_W-1:0] expected;
    begin
      pick = rand_below(4);
      port = pick == 0 ? cycle % PORTS :
          pick == 1 ? (cycle + PORTS - 1) % PORTS : rand_below(PORTS);
      for (pick = 0; pick < PORTS; pick = pick + 1) begin
        if (run_now[pick] != run_prev[pick] && rand_below(2) == 0) port = pick;
      end
      stat_rd_valid <= 1'b1;
      stat_rd_port  <= port;
      stat_expect[0] = 1'b0;
      stat_expect_data[0] = 0;
      if (rand_below(10) == 0) begin
        stat_rd_word <= rand_below(2) ? `CEC_STAT_AFE_GAIN : `CEC_STAT_RX_LEVEL;
        cover_stat_other = cover_stat_other + 1;
      end else begin
        stat_rd_word <= `CEC_STAT_AFE_STATE;
        expected = status_word(port);
        stat_expect[0] = 1'b1;
        stat_expect_data[0] = expected;
        if (cycle == 0) cover_stat_reset = cover_stat_reset + 1;
        if (take_prev && take_prev_port == port && !(stop_prev && stop_prev_port == port)) begin
          cover_stat_retire_seen = cover_stat_retire_seen + 1;
        end
        if (take_now && take_now_port == port) cover_stat_retire_next = cover_stat_retire_next + 1;
        if (req_now && req_now_port == port && run_now[port]) begin
          cover_stat_request = cover_stat_request + 1;
        end
        if (expected[`CEC_AFE_STATE_EVEN] & 8'h0c || expected[`CEC_AFE_STATE_ODD] & 8'h0c) begin
          cover_stat_gain = cover_stat_gain + 1;
        end
        if (expected[`CEC_AFE_STATE_PEND_EVEN] && expected[`CEC_AFE_STATE_PEND_ODD]) begin
          cover_stat_two = cover_stat_two + 1;
        end
        if (!run_now[port] && expected[`CEC_AFE_STATE_PEND_ODD:`CEC_AFE_STATE_PEND_EVEN] != 0) begin
          cover_stat_held = cover_stat_held + 1;
        end
        if (!run_now[port] && expected[`CEC_AFE_STATE_N] != 0) begin
          cover_stat_held_pos = cover_stat_held_pos + 1;
        end
        if (run_now[port] && !run_prev[port] && run_count[port] > 1 &&
            (held_pos[port] != 0 || held_pend[2*port] || held_pend[2*port+1])) begin
          cover_stat_enable = cover_stat_enable + 1;
        end
      end
    end
  endtask

  // Expected ready and saturation events, by cycle modulo RING
  // A symbol the interface takes: compensate, mark and assemble
  task take_symbol(input integer port, input integer sample, input [`CEC_TX_W-1:0] level);
    integer value;
    integer comp;
    integer k;
    integer index;
    reg clamp;
    reg full;
    reg held;
    begin
      index = (cycle + LAT) % RING;
      ring_wr[index] = 1'b1;
      ring_wr_port[index] = port;
      ring_wr_addr[index] = port * `CEC_BUF_BLOCKS + block[port] % `CEC_BUF_BLOCKS;

      value = scaled(sample, position[port]);
      clamp = value > 32767 || value < -32768;
      comp = value > 32767 ? 32767 : value < -32768 ? -32768 : value;
      full = sample == 32767 || sample == -32768;
      if (sym[port] == 0) begin
        word[port] = {`CEC_BB_W{1'b0}};
        own_clip[port] = 1'b0;
        own_full[port] = 1'b0;
        magnitude[port] = 0;
        block_gen[port] = gen_now[port];
      end
      own_clip[port] = own_clip[port] || full || clamp;
      own_full[port] = own_full[port] || full;
      if (!full && !clamp && (comp == 32767 || comp == -32768)) begin
        cover_full_no_clamp = cover_full_no_clamp + 1;
      end
      if (clamp) begin
        ring_sat[(cycle+LAT)%RING] = 1'b1;
        ring_sat_port[(cycle+LAT)%RING] = port;
        if (sym[port] == SYMS - 1) cover_last_clamp = cover_last_clamp + 1;
      end
      if ((sample < 0 ? -sample : sample) > magnitude[port]) begin
        magnitude[port] = sample < 0 ? -sample : sample;
      end
      word[port][`CEC_BB_SYM_W*sym[port]+:`CEC_BB_SYM_W] = {level, comp[`CEC_RX_W-1:0]};
      word[port][`CEC_BB_PEAK] = peak_of(magnitude[port]);

      if (sym[port] == SYMS - 1) begin
        held = held_now(port);
        index = (cycle + LAT) % RING;
        ring_rdy[index] = 1'b1;
        ring_rdy_port[index] = port;
        ring_rdy_buf[index] = block[port] % `CEC_BUF_BLOCKS;
        ring_rdy_gen[index] = block_gen[port];
        ring_rdy_clip[index] = own_clip[port] || held;
        ring_rdy_word[index] = word[port];
        if (!own_clip[port] && held) cover_held = cover_held + 1;
        if (own_clip[port] && held) cover_restart = cover_restart + 1;
        if (own_clip[port] && !own_full[port]) cover_clamp_only = cover_clamp_only + 1;
        if (!own_clip[port] && last_clip[port] != NONE && block[port] - last_clip[port] == HOLD + 1)
          cover_hold_end = cover_hold_end + 1;
        if (own_clip[port]) last_clip[port] = block[port];

        // The command of block k rides with the last symbol of block k + 2
        k = block[port] - 2;
        take_now = 1'b1;
        take_now_port = port;
        take_now_parity = block[port] % 2;
        take_now_step = 0;
        if (k >= 0 && cmd_valid[4*port+k%4]) begin
          take_now_step  = gain_step(cmd_gain[4*port+k%4]);
          position[port] = position[port] + gain_step(cmd_gain[4*port+k%4]);
          if (cmd_gain[4*port+k%4] != `CEC_LOOP_CMD_NONE) cover_gain = cover_gain + 1;
          cmd_valid[4*port+k%4] = 1'b0;
        end
        block[port] = block[port] + 1;
        sym[port]   = 0;
      end else begin
        sym[port] = sym[port] + 1;
      end
    end
  endtask

  // A stop drops the symbol of the cycle before and the writes, ready and
  // saturation events of symbols still in the pipeline. A write due in the
  // next cycle has reached the interface's last stop check.
  task stop_run(input integer port);
    integer offset;
    integer index;
    begin
      stop_valid <= 1'b1;
      stop_port  <= port;
      run_now[port] = 1'b0;
      if (held_now(port)) cover_stop_in_hold = cover_stop_in_hold + 1;
      for (offset = 1; offset < LAT; offset = offset + 1) begin
        index = (cycle + offset) % RING;
        if (ring_rdy[index] && ring_rdy_port[index] == port) begin
          ring_rdy[index] = 1'b0;
          cover_cancel = cover_cancel + 1;
        end
        if (ring_sat[index] && ring_sat_port[index] == port) ring_sat[index] = 1'b0;
        if (ring_wr[index] && ring_wr_port[index] == port) begin
          ring_wr[index] = 1'b0;
          if (offset == 1) cover_write_stop = cover_write_stop + 1;
        end
      end
      stop_block[port] = block[port];
      if (random_port[port] && block[port] > 0 && !cmd_valid[4*port+(block[port]-1)%4] &&
          rand_below(
              2
          ) == 0) begin
        late_at[port] = cycle + rand_below(4);
      end
      clear_port(port);
      if (random_port[port]) begin
        enable_at[port] = cycle + 5 + rand_below(200);
      end else if (port == PORT_STOP && run_count[port] < 4) begin
        enable_at[port] = cycle + 100;
      end
    end
  endtask

  // Script of a directed port after it took a symbol
  task directed_step(input integer port);
    integer run;
    begin
      run = run_count[port] - 1;
      if (port == PORT_SINGLE && block[port] == 11) strobing[port] = 1'b0;
      if (port == PORT_TWICE && block[port] == 13) strobing[port] = 1'b0;
      if (port == PORT_CLAMP) begin
        if (block[port] == 1 && sym[port] == 1) begin
          request(port, 0, `CEC_LOOP_CMD_NONE, `CEC_LOOP_CMD_DOWN);
        end
        if (block[port] == 21) strobing[port] = 1'b0;
      end
      if (port == PORT_STOP) begin
        if (run == 0 && block[port] == 3 && sym[port] == 5) stop_at[port] = cycle + 10;
        if (run == 1 && block[port] == 8) stop_at[port] = cycle + 20;
        if (run == 2 && block[port] == 2) stop_at[port] = cycle + 2;
        if (run == 3 && block[port] == 3) strobing[port] = 1'b0;
      end
    end
  endtask

  task drive_cycle;
    integer slot;
    integer port;
    integer chosen;
    integer sample;
    integer k;
    reg [`CEC_TX_W-1:0] level;
    reg strobe;
    begin
      slot = cycle % PORTS;
      stop_valid <= 1'b0;
      cmd_req_valid <= 1'b0;
      stat_rd_valid <= 1'b0;
      take_prev = take_now;
      take_prev_port = take_now_port;
      take_prev_parity = take_now_parity;
      take_prev_step = take_now_step;
      take_now = 1'b0;
      req_now = 1'b0;

      // Command lines of this slot, from the state of the cycle before
      k = block[slot] - 2;
      expect_cmd = run_prev[slot] && !(stop_prev && stop_prev_port == slot) &&
          sym[slot] == SYMS - 1 && k >= 0 && cmd_valid[4*slot+k%4];
      expect_cmd_phase = expect_cmd ? cmd_phase[4*slot+k%4] : `CEC_LOOP_CMD_NONE;
      expect_cmd_gain = expect_cmd ? cmd_gain[4*slot+k%4] : `CEC_LOOP_CMD_NONE;

      // Enables, and at most one stop a cycle
      for (port = 0; port < PORTS; port = port + 1) begin
        if (enable_at[port] == cycle) begin
          run_now[port]   = 1'b1;
          run_count[port] = run_count[port] + 1;
        end
      end
      chosen = stop_at[PORT_STOP] == cycle ? PORT_STOP : NONE;
      for (port = 0; port < PORTS; port = port + 1) begin
        if (stop_at[port] == cycle && port != chosen) begin
          if (chosen == NONE) chosen = port;
          else stop_at[port] = cycle + 1;
        end
      end
      stop_prev = chosen != NONE;
      stop_prev_port = chosen;
      if (chosen != NONE) stop_run(chosen);

      for (port = 0; port < PORTS; port = port + 1) begin
        if (rand_below(3000) == 0) gen_now[port] = !gen_now[port];
      end

      // A late request waits for a cycle in which no running port can ask
      for (port = 0; port < PORTS; port = port + 1) begin
        if (late_at[port] != NONE && late_at[port] <= cycle && !req_now) begin
          if (run_now[port]) begin
            late_at[port] = NONE;
          end else if (!random_port[slot] && slot != PORT_CLAMP) begin
            late_request(port);
            late_at[port] = NONE;
          end
        end
      end

      // Symbol of this slot
      strobe = strobing[slot] && ((cycle / PORTS) + phase[slot]) % period[slot] == 0;
      sample = rand_below(65536) - 32768;
      level  = $random(seed);
      if (strobe) begin
        if (random_port[slot]) begin
          if (run_now[slot] && sym[slot] == 0) random_block_start(slot);
          sample = random_sample(slot);
        end else begin
          sample = directed_sample(slot, rand_below(40000) - 20000);
        end
        if (run_now[slot]) begin
          take_symbol(slot, sample, level);
          if (!random_port[slot]) directed_step(slot);
          if (random_port[slot]) begin
            if (sym[slot] == 0 && rand_below(25) == 0) begin
              stop_at[slot] = cycle + 1 + rand_below(LAT);
            end else if (rand_below(300) == 0) begin
              stop_at[slot] = cycle + 1 + rand_below(60);
            end
          end
        end else if (sample == 32767 || sample == -32768) begin
          cover_ignored_full = cover_ignored_full + 1;
        end
      end

      s_tdm_frame <= slot == 0;
      s_tdm_strobe <= strobe;
      s_tdm_rx <= sample[`CEC_RX_W-1:0];
      s_tdm_tx <= level;
      port_run <= run_now;
      port_gen <= gen_now;
      status_update;
      if (!finished) status_read;
      run_prev = run_now;
    end
  endtask

  integer port;
  integer pick;
  integer index;
  initial begin
    if ($value$plusargs("seed=%d", seed)) $display("seed %0d", seed);
    for (index = 0; index < 3; index = index + 1) begin
      stat_expect[index] = 1'b0;
      stat_expect_data[index] = 0;
    end
    for (index = 0; index < RING; index = index + 1) begin
      ring_rdy[index] = 1'b0;
      ring_sat[index] = 1'b0;
      ring_wr[index]  = 1'b0;
    end
    for (port = 0; port < PORTS; port = port + 1) begin
      period[port] = 1;
      phase[port] = 0;
      run_count[port] = 0;
      enable_at[port] = NONE;
      stop_at[port] = NONE;
      clip_sym[port] = NONE;
      clamp_sym[port] = NONE;
      trace[port] = 0;
      trace_len[port] = 0;
      st_pos[port] = 0;
      held_pos[port] = 0;
      stop_block[port] = 0;
      late_at[port] = NONE;
      for (pick = 0; pick < 2; pick = pick + 1) begin
        st_pend[2*port+pick] = 1'b0;
        held_pend[2*port+pick] = 1'b0;
        st_seq[2*port+pick] = 0;
        st_phase[2*port+pick] = 0;
        st_gain[2*port+pick] = 0;
      end
      clear_port(port);
    end

    // Directed ports run every frame from the start
    strobing[PORT_SINGLE] = 1'b1;
    strobing[PORT_TWICE] = 1'b1;
    strobing[PORT_CLAMP] = 1'b1;
    strobing[PORT_STOP] = 1'b1;
    enable_at[PORT_SINGLE] = 1;
    enable_at[PORT_TWICE] = 1;
    enable_at[PORT_CLAMP] = 1;
    enable_at[PORT_STOP] = 1;

    // Random ports, two of them in adjacent slots: a symbol every one to
    // three frames, enabled at random
    for (pick = 0; pick < RANDOM_COUNT; pick = pick + 1) begin
      case (pick)
        0: port = 3;
        1: port = 4;
        2: port = 17;
        3: port = 30;
        4: port = 31;
        5: port = 40;
        6: port = 45;
        default: port = 46;
      endcase
      random_port[port] = 1'b1;
      strobing[port] = 1'b1;
      period[port] = 1 + rand_below(3);
      phase[port] = rand_below(3);
      enable_at[port] = 1 + rand_below(500);
    end

    repeat (4) @(posedge clk);
    rst <= 1'b0;
    cycle = 0;
    while (cycle < FRAMES * PORTS) begin
      drive_cycle;
      @(posedge clk);
      cycle = cycle + 1;
    end
    strobing = 0;
    while (cycle < (FRAMES + 4) * PORTS) begin
      drive_cycle;
      @(posedge clk);
      cycle = cycle + 1;
    end
    finished = 1'b1;
    @(negedge clk);

    // Directed clip marks
    check_trace("single clip", PORT_SINGLE, TRACE_SINGLE, 11);
    check_trace("two clips", PORT_TWICE, TRACE_TWICE, 13);
    check_trace("compensation clamp", PORT_CLAMP, TRACE_CLAMP, 21);
    check_trace("stop in a hold", PORT_STOP, TRACE_STOP, 15);

    if (checked != ready_count) begin
      $display("FAIL: %0d block words checked for %0d ready events", checked, ready_count);
      errors = errors + 1;
    end
    check_cover("blocks marked by the hold alone", cover_held);
    check_cover("first blocks after a hold", cover_hold_end);
    check_cover("clipped samples inside a hold", cover_restart);
    check_cover("blocks clipped by a clamp alone", cover_clamp_only);
    check_cover("clamps of an eighth symbol", cover_last_clamp);
    check_cover("stops inside a hold", cover_stop_in_hold);
    check_cover("ready events cancelled by a stop", cover_cancel);
    check_cover("writes dropped by a stop in the last stage", cover_write_stop);
    check_cover("gain steps", cover_gain);
    check_cover("full scale after compensation without a clamp", cover_full_no_clamp);
    check_cover("full-scale strobes of stopped ports", cover_ignored_full);
    check_cover("saturation events", sat_count);
    check_cover("commands", cmd_count);
    check_cover("AFE_STATE reads in the first cycle after reset", cover_stat_reset);
    check_cover("AFE_STATE reads that see an eighth symbol taken", cover_stat_retire_seen);
    check_cover("AFE_STATE reads one cycle before it", cover_stat_retire_next);
    check_cover("AFE_STATE reads that meet a request", cover_stat_request);
    check_cover("AFE_STATE reads with a gain part pending", cover_stat_gain);
    check_cover("AFE_STATE reads with two commands pending", cover_stat_two);
    check_cover("AFE_STATE reads of commands left by a stop", cover_stat_held);
    check_cover("AFE_STATE reads of a position left by a stop", cover_stat_held_pos);
    check_cover("requests after a stop", cover_stat_late);
    check_cover("requests in the cycle of a stop", cover_stat_late_stop);
    check_cover("AFE_STATE reads at an enable after a stop", cover_stat_enable);
    check_cover("reads of words of other units", cover_stat_other);
    $display("%0d ready events, %0d block words, %0d saturation events, %0d commands", ready_count,
             checked, sat_count, cmd_count);
    $display(
        "AFE_STATE: %0d reads, %0d see a take, %0d before one, %0d meet a request, %0d held, %0d late requests",
        stat_checked, cover_stat_retire_seen, cover_stat_retire_next, cover_stat_request,
        cover_stat_held, cover_stat_late);
    $display("hold: %0d held, %0d ends, %0d restarts, %0d clamp only, %0d stops inside",
             cover_held, cover_hold_end, cover_restart, cover_clamp_only, cover_stop_in_hold);
    if (errors == 0) begin
      $display("PASS: %0d block words matched", checked);
    end else begin
      $display("FAIL: %0d errors", errors);
    end
    $finish;
  end

  task check_trace(input [8*24-1:0] name, input integer port, input [255:0] expected,
                   input integer length);
    integer bit_index;
    begin
      if (trace_len[port] != length || trace[port] != expected) begin
        $write("FAIL: %0s, port %0d clip marks ", name, port);
        for (bit_index = trace_len[port] - 1; bit_index >= 0; bit_index = bit_index - 1)
        $write("%b", trace[port][bit_index]);
        $write(", expected ");
        for (bit_index = length - 1; bit_index >= 0; bit_index = bit_index - 1)
        $write("%b", expected[bit_index]);
        $display("");
        errors = errors + 1;
      end
    end
  endtask

  task check_cover(input [8*48-1:0] name, input integer count);
    begin
      if (count == 0) begin
        $display("FAIL: no %0s", name);
        errors = errors + 1;
      end
    end
  endtask

  // Outputs against the model, sampled in the middle of each cycle. A block
  // is read with a request in its ready cycle, so the interface reads it in
  // the next cycle and the word is checked in the one after.
  reg read_pending = 1'b0;
  reg [`CEC_BB_W-1:0] read_word;
  reg [`CEC_PORT_W-1:0] read_port;
  reg read_check = 1'b0;
  reg [`CEC_BB_W-1:0] check_word;
  reg [`CEC_PORT_W-1:0] check_port;
  integer slot_index;
  always @(negedge clk) begin
    if (!rst && !finished) begin
      if (read_check) begin
        checked = checked + 1;
        if (bb_rd_data !== check_word) begin
          $display("FAIL: port %0d word %h, expected %h at cycle %0d", check_port, bb_rd_data,
                   check_word, cycle);
          errors = errors + 1;
        end
      end
      read_check   = read_pending;
      check_word   = read_word;
      check_port   = read_port;
      read_pending = 1'b0;
      bb_rd_en     = 1'b0;

      slot_index   = cycle % RING;

      // Block buffer pins: every taken symbol written unless a stop came
      // before the last stage, and never a read of the word being written
      if (dut.u_block_buf.wr_en !== ring_wr[slot_index] ||
          (ring_wr[slot_index] && dut.u_block_buf.wr_addr !== ring_wr_addr[slot_index])) begin
        $display("FAIL: block buffer write %b at %0d, expected %b at %0d (port %0d) at cycle %0d",
                 dut.u_block_buf.wr_en, dut.u_block_buf.wr_addr, ring_wr[slot_index],
                 ring_wr_addr[slot_index], ring_wr_port[slot_index], cycle);
        errors = errors + 1;
      end
      if (dut.u_block_buf.wr_en === 1'b1 && dut.u_block_buf.rd_en === 1'b1 &&
          dut.u_block_buf.wr_addr === dut.u_block_buf.rd_addr) begin
        $display("FAIL: block buffer word %0d read and written at cycle %0d",
                 dut.u_block_buf.wr_addr, cycle);
        errors = errors + 1;
      end
      ring_wr[slot_index] = 1'b0;
      if ((^{m_cmd_valid, rdy_valid, afe_sat_valid}) === 1'bx) begin
        $display("FAIL: control output unknown at cycle %0d", cycle);
        errors = errors + 1;
      end else if (rdy_valid !== ring_rdy[slot_index]) begin
        $display("FAIL: ready event %b, expected %b at cycle %0d", rdy_valid, ring_rdy[slot_index],
                 cycle);
        errors = errors + 1;
      end else if (rdy_valid) begin
        ready_count = ready_count + 1;
        if (rdy_port !== ring_rdy_port[slot_index] || rdy_buf !== ring_rdy_buf[slot_index] ||
            rdy_gen !== ring_rdy_gen[slot_index] || rdy_clip !== ring_rdy_clip[slot_index]) begin
          $display(
              "FAIL: ready port %0d buffer %0d gen %b clip %b, expected %0d %0d %b %b at cycle %0d",
              rdy_port, rdy_buf, rdy_gen, rdy_clip, ring_rdy_port[slot_index],
              ring_rdy_buf[slot_index], ring_rdy_gen[slot_index], ring_rdy_clip[slot_index], cycle);
          errors = errors + 1;
        end
        trace[rdy_port] = {trace[rdy_port][254:0], rdy_clip};
        trace_len[rdy_port] = trace_len[rdy_port] + 1;
        bb_rd_en = 1'b1;
        bb_rd_port = rdy_port;
        bb_rd_buf = rdy_buf;
        read_pending = 1'b1;
        read_word = ring_rdy_word[slot_index];
        read_port = rdy_port;
      end
      ring_rdy[slot_index] = 1'b0;

      if (afe_sat_valid !== ring_sat[slot_index] ||
          (afe_sat_valid && afe_sat_port !== ring_sat_port[slot_index])) begin
        $display("FAIL: saturation event %b port %0d, expected %b port %0d at cycle %0d",
                 afe_sat_valid, afe_sat_port, ring_sat[slot_index], ring_sat_port[slot_index],
                 cycle);
        errors = errors + 1;
      end
      if (afe_sat_valid) sat_count = sat_count + 1;
      ring_sat[slot_index] = 1'b0;

      if (m_cmd_valid !== expect_cmd || m_cmd_phase !== expect_cmd_phase ||
          m_cmd_gain !== expect_cmd_gain) begin
        $display("FAIL: command %b %b %b, expected %b %b %b at cycle %0d", m_cmd_valid,
                 m_cmd_phase, m_cmd_gain, expect_cmd, expect_cmd_phase, expect_cmd_gain, cycle);
        errors = errors + 1;
      end
      if (m_cmd_valid && s_tdm_strobe) cmd_count = cmd_count + 1;

      // Status answer of the read two cycles back
      if (stat_rd_ack !== stat_expect[2] || stat_rd_data !== stat_expect_data[2]) begin
        $display("FAIL: AFE_STATE ack %b data %08h, expected %b %08h at cycle %0d", stat_rd_ack,
                 stat_rd_data, stat_expect[2], stat_expect_data[2], cycle);
        errors = errors + 1;
      end
      if (stat_expect[2]) stat_checked = stat_checked + 1;
      stat_expect[2] = stat_expect[1];
      stat_expect_data[2] = stat_expect_data[1];
      stat_expect[1] = stat_expect[0];
      stat_expect_data[1] = stat_expect_data[0];
      stat_expect[0] = 1'b0;
      stat_expect_data[0] = 0;
    end
  end

  // Cycle watchdog
  always @(posedge clk) begin
    if (cycle > FRAMES * PORTS + WATCHDOG) begin
      $display("FAIL: watchdog after %0d cycles", cycle);
      $finish;
    end
  end

endmodule
