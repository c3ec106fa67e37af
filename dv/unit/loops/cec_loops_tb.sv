// Unit testbench for the timing and gain loops, against a reference of the
// loop arithmetic written from the datapath document

`include "cec_defs.vh"

module cec_loops_tb;

  localparam int PORTS = 6;
  localparam int BLOCKS = 3000;
  localparam int SATURATION_BLOCKS = 240;
  localparam int DIRECTED_PAIRS = 45;
  localparam int PINNED_BLOCKS = 4000;
  localparam int RELEASE_BLOCKS = 1000;
  localparam int WATCHDOG =
      (BLOCKS + 2 * (SATURATION_BLOCKS + DIRECTED_PAIRS + PINNED_BLOCKS + RELEASE_BLOCKS)) * 80 + 1000;

  // Status answer after the request, from the datapath document (Unit timing)
  localparam int STAT_LATENCY = 3;
  localparam int STAT_LATENCY_WAIT = 4;

  // DUT
  logic clk = 1'b0;
  logic rst;
  logic slot_valid;
  logic [`CEC_DESC_W-1:0] slot_desc;
  logic slot_rd_valid;
  logic [`CEC_PORT_W-1:0] slot_rd_port;
  logic [`CEC_BB_PEAK_W-1:0] bb_rd_peak;
  logic beat_valid;
  logic [`CEC_BEAT_W-1:0] beat_data;
  logic fbw_valid;
  logic [`CEC_PORT_W-1:0] fbw_port;
  logic [2:0] fbw_marks;
  logic fbs_done_valid;
  logic [`CEC_PORT_W-1:0] fbs_done_port;
  logic stat_rd_valid;
  logic [`CEC_PORT_W-1:0] stat_rd_port;
  logic [`CEC_STAT_WORD_W-1:0] stat_rd_word;
  wire loop_gain_valid;
  wire loop_gain_phase;
  wire [`CEC_GAIN_W-1:0] loop_gain;
  wire cmd_req_valid;
  wire [`CEC_PORT_W-1:0] cmd_req_port;
  wire [3:0] cmd_req_seq;
  wire [1:0] cmd_req_phase;
  wire [1:0] cmd_req_gain;
  wire post_done_valid;
  wire [`CEC_PORT_W-1:0] post_done_port;
  wire loop_flag_valid;
  wire [`CEC_PORT_W-1:0] loop_flag_port;
  wire loop_flag_lock;
  wire loop_flag_sat;
  wire stat_rd_ack;
  wire [31:0] stat_rd_data;

  cec_loops dut (
      .clk            (clk),
      .rst            (rst),
      .slot_valid     (slot_valid),
      .slot_desc      (slot_desc),
      .slot_rd_valid  (slot_rd_valid),
      .slot_rd_port   (slot_rd_port),
      .bb_rd_peak     (bb_rd_peak),
      .beat_valid     (beat_valid),
      .beat_data      (beat_data),
      .fbw_valid      (fbw_valid),
      .fbw_port       (fbw_port),
      .fbw_marks      (fbw_marks),
      .fbs_done_valid (fbs_done_valid),
      .fbs_done_port  (fbs_done_port),
      .stat_rd_valid  (stat_rd_valid),
      .stat_rd_port   (stat_rd_port),
      .stat_rd_word   (stat_rd_word),
      .loop_gain_valid(loop_gain_valid),
      .loop_gain_phase(loop_gain_phase),
      .loop_gain      (loop_gain),
      .cmd_req_valid  (cmd_req_valid),
      .cmd_req_port   (cmd_req_port),
      .cmd_req_seq    (cmd_req_seq),
      .cmd_req_phase  (cmd_req_phase),
      .cmd_req_gain   (cmd_req_gain),
      .post_done_valid(post_done_valid),
      .post_done_port (post_done_port),
      .loop_flag_valid(loop_flag_valid),
      .loop_flag_port (loop_flag_port),
      .loop_flag_lock (loop_flag_lock),
      .loop_flag_sat  (loop_flag_sat),
      .stat_rd_ack    (stat_rd_ack),
      .stat_rd_data   (stat_rd_data)
  );

  always #5 clk = ~clk;

  // Reference loop state per port
  typedef struct {
    longint g;
    longint integ;
    longint acc;
    int n;
    int pos;
    int phase_steps;
    int gain_steps;
    int last_soft;
    int last_dec;
    int gain_seq;
    bit gain_valid;
    bit at_edge;
    bit clamp;
    int level_sum;
    int level_top;
    int level_count;
    int level_mean;
    int level_peak;
    bit level_valid;
    bit seen;
  } state_t;

  // One block as driven
  typedef struct {
    int port;
    int phase;
    int seq;
    int fill;
    int dropped_fill;
    int dropped_count;
    int drops_before;
    int pam;
    bit data;
    bit [30:0] loop;
    int window;
    int center;
    int gain;
    int peak;
    bit clip;
    bit farend;
    int soft_values[8];
    int decisions[8];
  } block_t;

  state_t ref_state[PORTS];
  int next_seq[PORTS];
  int fill_count[PORTS];
  int checks = 0;
  int errors = 0;
  int commands_expected = 0;
  int commands_seen = 0;
  int steps_later = 0;
  int steps_earlier = 0;
  int steps_up = 0;
  int steps_down = 0;
  int agc_changes = 0;
  int holds = 0;
  int restarts = 0;
  int long_drop_runs = 0;
  int refusals_later = 0;
  int refusals_earlier = 0;
  int edge_clears = 0;
  int integ_cleared_later = 0;
  int integ_kept_later = 0;
  int integ_cleared_earlier = 0;
  int integ_kept_earlier = 0;
  int clamps_low = 0;
  int clamps_high = 0;
  int clamp_clears = 0;
  int flags_seen = 0;
  int level_groups = 0;
  int level_fresh_groups = 0;
  bit restart_pending[PORTS];
  // Status read aimed at the state write of block 0 or 1 of the next pair
  int meet_block = -1;
  bit meet_late = 1'b0;
  int meet_port;
  int meet_cycle = -1;
  int meets_seen = 0;
  int meets_late_seen = 0;
  int meets_changed = 0;
  int meet_force = -1;
  // I1 of each port's last block, and its phase step: +1 or -1 sent, +2 or
  // -2 refused, 0 none
  longint last_integ1[PORTS];
  int last_step[PORTS];
  int drop_count[PORTS];
  int expected_gain_queue[$];
  int expected_cmd_queue[$];
  int expected_flag_queue[$];

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) $display("ERROR %0t: %s", $time, what);
    end
  endtask

  function automatic longint rnd(input longint value, input int shift);
    if (shift == 0) return value;
    return (value + (64'sd1 <<< (shift - 1))) >>> shift;
  endfunction

  function automatic longint sat32(input longint value);
    if (value > 64'sd2147483647) return 64'sd2147483647;
    if (value < -64'sd2147483648) return -64'sd2147483648;
    return value;
  endfunction

  function automatic int abs_int(input int value);
    return value < 0 ? -value : value;
  endfunction

  // A run starts afresh at block 0, or at the first normal slot after a
  // dropped block 0
  function automatic bit afresh(input block_t b);
    return b.fill == 0 || restart_pending[b.port];
  endfunction

  // Gain used by the block
  function automatic int block_gain(input block_t b);
    if (b.data && b.loop[`CEC_LOOPREG_AGC_ON] && !afresh(b)) return int'(ref_state[b.port].g);
    return b.gain;
  endfunction

  // Block end, as the datapath document gives it; returns {SAT flag, LOCK
  // flag, phase command, gain command}
  function automatic int block_end(input block_t b, input int gain_used);
    state_t s;
    longint m = 0;
    longint a = 0;
    int prev_soft;
    int prev_dec;
    int phase_cmd = 0;
    int gain_cmd = 0;
    bit update;
    int kp = b.loop[`CEC_LOOPREG_KP];
    int ki = b.loop[`CEC_LOOPREG_KI];
    int agc_step = b.loop[`CEC_LOOPREG_AGC_STEP];
    int thresh = b.loop[`CEC_LOOPREG_THRESH];
    int raw_low = b.loop[`CEC_LOOPREG_RAW_LOW];
    int raw_high = b.loop[`CEC_LOOPREG_RAW_HIGH];
    longint threshold = 64'sd1 <<< thresh;
    longint acc1;
    longint integ1;
    longint gain_sum;
    int distance;
    bit refused = 1'b0;
    bit clamped = 1'b0;

    bit fresh = afresh(b);
    bit hold;

    s = ref_state[b.port];
    if (fresh) begin
      s.g = b.gain;
      s.integ = 0;
      s.acc = 0;
      s.n = 0;
      s.pos = 0;
      s.phase_steps = 0;
      s.gain_steps = 0;
      s.gain_valid = 0;
      s.at_edge = 0;
      s.clamp = 0;
      s.level_sum = 0;
      s.level_top = 0;
      s.level_count = 0;
      s.level_mean = 0;
      s.level_peak = 0;
      s.level_valid = 0;
    end
    restart_pending[b.port] = 1'b0;

    // Receive level, every block in groups of 16 raw peaks
    s.level_sum += b.peak;
    if (b.peak > s.level_top) s.level_top = b.peak;
    s.level_count++;
    if (s.level_count == `CEC_RX_LEVEL_BLOCKS) begin
      if (!s.level_valid) level_fresh_groups++;
      level_groups++;
      s.level_mean  = s.level_sum;
      s.level_peak  = s.level_top;
      s.level_valid = 1'b1;
      s.level_sum   = 0;
      s.level_top   = 0;
      s.level_count = 0;
    end
    if (!fresh && b.drops_before == 0) begin
      prev_soft = s.last_soft;
      prev_dec  = s.last_dec;
    end else begin
      prev_soft = 0;
      prev_dec  = 0;
    end
    for (int i = 0; i < 8; i++) begin
      m += longint'(b.decisions[i]) * (256 * prev_dec - prev_soft);
      a += (1 << (b.pam + 9)) - abs_int(b.soft_values[i]);
      prev_soft = b.soft_values[i];
      prev_dec  = b.decisions[i];
    end

    // A training block keeps the loop state's g
    if (b.data) s.g = gain_used;
    update = b.data && !b.clip && !b.farend;
    last_integ1[b.port] = s.integ;
    last_step[b.port] = 0;
    if (update && b.loop[`CEC_LOOPREG_PLL_ON]) begin
      integ1 = sat32(s.integ + rnd(m, ki));
      acc1 = sat32(s.acc + rnd(m, kp) + integ1);
      distance = shortint'(s.pos - b.center);
      s.integ = integ1;
      last_integ1[b.port] = integ1;
      if (acc1 >= threshold) begin
        acc1 -= threshold - (threshold >>> 1);
        if (b.window > 0 && distance >= b.window) begin
          refused = 1'b1;
          refusals_later++;
          last_step[b.port] = 2;
          if (integ1 > 0) begin
            s.integ = 0;
            integ_cleared_later++;
          end else if (integ1 < 0) begin
            integ_kept_later++;
          end
        end else begin
          phase_cmd = 1;
          s.pos++;
          steps_later++;
          last_step[b.port] = 1;
        end
      end else if (acc1 <= -threshold) begin
        acc1 += threshold - (threshold >>> 1);
        if (b.window > 0 && distance <= -b.window) begin
          refused = 1'b1;
          refusals_earlier++;
          last_step[b.port] = -2;
          if (integ1 < 0) begin
            s.integ = 0;
            integ_cleared_earlier++;
          end else if (integ1 > 0) begin
            integ_kept_earlier++;
          end
        end else begin
          phase_cmd = 3;
          s.pos--;
          steps_earlier++;
          last_step[b.port] = -1;
        end
      end
      s.acc = acc1;
    end
    if (refused) begin
      s.at_edge = 1'b1;
    end else if (phase_cmd != 0) begin
      if (s.at_edge) edge_clears++;
      s.at_edge = 1'b0;
    end
    if (update && b.loop[`CEC_LOOPREG_AGC_ON]) begin
      gain_sum = s.g + rnd(a, agc_step);
      s.g = gain_sum;
      if (gain_sum < 1) begin
        s.g = 1;
        clamped = 1'b1;
        clamps_low++;
      end
      if (gain_sum > 262143) begin
        s.g = 262143;
        clamped = 1'b1;
        clamps_high++;
      end
      if (s.clamp && !clamped) clamp_clears++;
      s.clamp = clamped;
      if (s.g != gain_used) agc_changes++;
    end
    hold = s.gain_valid && b.drops_before < 2 && ((b.seq - s.gain_seq + 16) % 16 inside {1, 2});
    if (b.data && !b.farend && b.loop[`CEC_LOOPREG_AFE_GAIN_ON]) begin
      if (b.peak >= raw_high && s.n > -8) begin
        gain_cmd = 3;
      end else if (!b.clip && b.peak < raw_low && s.n < 7) begin
        gain_cmd = 1;
      end
      if (hold && gain_cmd != 0) begin
        gain_cmd = 0;
        holds++;
      end
      if (gain_cmd == 3) begin
        s.n--;
        steps_down++;
      end else if (gain_cmd == 1) begin
        s.n++;
        steps_up++;
      end
    end
    if (gain_cmd != 0) begin
      s.gain_seq   = b.seq;
      s.gain_valid = 1'b1;
    end else if (!hold) begin
      s.gain_valid = 1'b0;
    end
    if (phase_cmd != 0) s.phase_steps = (s.phase_steps + 1) % 65536;
    if (gain_cmd != 0) s.gain_steps = (s.gain_steps + 1) % 65536;
    s.pos = s.pos & 16'hffff;
    s.last_soft = b.soft_values[7];
    s.last_dec = b.decisions[7];
    s.seen = 1'b1;
    ref_state[b.port] = s;
    return 32 * clamped + 16 * refused + phase_cmd * 4 + gain_cmd;
  endfunction

  // Random block contents
  function automatic int random_soft();
    case ($urandom_range(
        0, 9
    ))
      0: return -32768;
      1: return 32767;
      2: return $urandom_range(0, 65535) - 32768;
      default: return int'($urandom_range(0, 4000)) - 2000;
    endcase
  endfunction

  function automatic int random_dec();
    return 2 * int'($urandom_range(0, 31)) - 31;
  endfunction

  function automatic bit [30:0] random_loop();
    bit [30:0] loop = '0;
    loop[`CEC_LOOPREG_KP] = 5'($urandom_range(0, 8));
    loop[`CEC_LOOPREG_KI] = ($urandom_range(0, 3) == 0) ? 5'd31 : 5'($urandom_range(2, 14));
    loop[`CEC_LOOPREG_AGC_STEP] = 5'($urandom_range(0, 12));
    loop[`CEC_LOOPREG_THRESH] = ($urandom_range(0, 9) == 0) ? 5'd31 : 5'($urandom_range(0, 20));
    loop[`CEC_LOOPREG_RAW_LOW] = 4'($urandom_range(0, 15));
    loop[`CEC_LOOPREG_RAW_HIGH] = 4'($urandom_range(0, 15));
    loop[`CEC_LOOPREG_PLL_ON] = $urandom_range(0, 3) != 0;
    loop[`CEC_LOOPREG_AGC_ON] = $urandom_range(0, 3) != 0;
    loop[`CEC_LOOPREG_AFE_GAIN_ON] = $urandom_range(0, 3) != 0;
    return loop;
  endfunction

  int port_window[PORTS];
  int port_center[PORTS];

  // Phase window: often off, usually a few steps round a centre near the
  // start position, now and then a centre far away so that d wraps
  function automatic void random_lock(input int port);
    case ($urandom_range(
        0, 9
    ))
      0, 1, 2, 3: port_window[port] = 0;
      4: port_window[port] = 63;
      default: port_window[port] = $urandom_range(1, 6);
    endcase
    if ($urandom_range(0, 7) == 0) port_center[port] = int'($urandom_range(0, 65535)) - 32768;
    else port_center[port] = int'($urandom_range(0, 12)) - 6;
  endfunction

  bit [30:0] port_loop[PORTS];

  function automatic block_t next_block(input int port, input int phase);
    block_t b;
    b.port = port;
    b.phase = phase;
    // Now and then one block is dropped, or a run of 16 to 20 so that SEQ
    // comes round again, or the port is enabled again, and block 0 of a new
    // run can be dropped as well
    b.dropped_fill = -1;
    b.dropped_count = 0;
    if ($urandom_range(0, 19) == 0) begin
      b.dropped_fill  = fill_count[port];
      b.dropped_count = ($urandom_range(0, 3) == 0) ? $urandom_range(16, 20) : 1;
      if (b.dropped_count > 1) long_drop_runs++;
      for (int k = 0; k < b.dropped_count; k++) begin
        next_seq[port] = (next_seq[port] + 1) % 16;
        if (fill_count[port] < 33) fill_count[port]++;
      end
    end
    if ($urandom_range(0, 49) == 0) begin
      next_seq[port]   = 0;
      fill_count[port] = 0;
      b.dropped_fill   = -1;
      b.dropped_count  = 0;
      if ($urandom_range(0, 1) == 0) begin
        b.dropped_fill   = 0;
        b.dropped_count  = 1;
        next_seq[port]   = 1;
        fill_count[port] = 1;
      end
    end
    if ($urandom_range(0, 29) == 0) port_loop[port] = random_loop();
    if ($urandom_range(0, 29) == 0) random_lock(port);
    b.seq = next_seq[port];
    b.fill = fill_count[port];
    next_seq[port] = (next_seq[port] + 1) % 16;
    if (fill_count[port] < 33) fill_count[port]++;
    b.data   = $urandom_range(0, 5) != 0;
    b.loop   = port_loop[port];
    b.window = port_window[port];
    b.center = port_center[port];
    b.gain   = $urandom_range(1, 262143);
    b.pam    = $urandom_range(0, 3);
    b.peak   = $urandom_range(0, 15);
    b.clip   = $urandom_range(0, 9) == 0;
    b.farend = $urandom_range(0, 9) == 0;
    for (int i = 0; i < 8; i++) begin
      b.soft_values[i] = random_soft();
      b.decisions[i]   = random_dec();
    end
    return b;
  endfunction

  function automatic logic [`CEC_DESC_W-1:0] descriptor(input block_t b);
    logic [`CEC_DESC_W-1:0] d = '0;
    d[`CEC_DESC_PORT]  = 6'(b.port);
    d[`CEC_DESC_PHASE] = 1'(b.phase);
    d[`CEC_DESC_SEQ]   = 4'(b.seq);
    d[`CEC_DESC_FILL]  = 6'(b.fill);
    d[`CEC_CFG_MODE]   = b.data ? `CEC_MODE_DATA : `CEC_MODE_TRAIN;
    d[`CEC_CFG_GAIN]   = 18'(b.gain);
    d[`CEC_CFG_PAM]    = 2'(b.pam);
    d[`CEC_CFG_LOOP]   = b.loop;
    d[`CEC_CFG_WINDOW] = 6'(b.window);
    d[`CEC_CFG_CENTER] = 16'(b.center);
    return d;
  endfunction

  function automatic logic [`CEC_BEAT_W-1:0] beat(input block_t b, input int s);
    return {
      1'b0,
      !b.data,
      1'b0,
      b.clip,
      4'(b.seq),
      s == 7,
      6'(b.port),
      6'(b.decisions[s]),
      16'(b.soft_values[s])
    };
  endfunction

  // Gain and command monitors
  always @(posedge clk) begin
    if (!rst && loop_gain_valid) begin
      check(expected_gain_queue.size() > 0, "unexpected loop gain");
      if (expected_gain_queue.size() > 0) begin
        int expected;
        expected = expected_gain_queue.pop_front();
        check(int'(loop_gain) == expected, $sformatf(
              "loop gain %0d, expected %0d", loop_gain, expected));
      end
    end
    if (!rst && cmd_req_valid) begin
      commands_seen++;
      check(expected_cmd_queue.size() > 0, "unexpected command request");
      if (expected_cmd_queue.size() > 0) begin
        int expected;
        int got;
        expected = expected_cmd_queue.pop_front();
        got = {cmd_req_port, cmd_req_seq, cmd_req_phase, cmd_req_gain};
        check(got == expected, $sformatf("command %h, expected %h", got, expected));
      end
    end
    if (!rst && loop_flag_valid) begin
      flags_seen++;
      check(expected_flag_queue.size() > 0, "unexpected loop flag");
      if (expected_flag_queue.size() > 0) begin
        int expected;
        int got;
        expected = expected_flag_queue.pop_front();
        got = {loop_flag_port, loop_flag_lock, loop_flag_sat};
        check(got == expected, $sformatf("loop flags %h, expected %h", got, expected));
      end
    end
    if (!rst && !loop_flag_valid) begin
      check(!loop_flag_lock && !loop_flag_sat, "loop flag without loop_flag_valid");
    end
  end

  // Status words of the reference
  function automatic logic [31:0] status_word(input int port, input int word);
    state_t s = ref_state[port];
    if (!s.seen) return 32'h0;
    case (word)
      0: return 32'(s.g);
      1: return {16'(s.gain_steps), 12'h000, 4'(s.n)};
      2: return {16'(s.phase_steps), 16'(s.pos)};
      3: return 32'(s.integ);
      4: return 32'(s.acc);
      `CEC_LOOP_STAT_RX_LEVEL: begin
        logic [31:0] level = '0;
        level[`CEC_RX_LEVEL_PEAK]  = 4'(s.level_peak);
        level[`CEC_RX_LEVEL_MEAN]  = 8'(s.level_mean);
        level[`CEC_RX_LEVEL_COUNT] = 4'(s.level_count);
        level[`CEC_RX_LEVEL_VALID] = s.level_valid;
        return level;
      end
      default: return {30'h0, s.clamp, s.at_edge};
    endcase
  endfunction

  // One of the words that the loops answer
  function automatic int random_word();
    int word = $urandom_range(0, 6);
    return word == 5 ? `CEC_LOOP_STAT_LOCK : word == 6 ? `CEC_LOOP_STAT_RX_LEVEL : word;
  endfunction

  // Status answers due, each checked in exactly its cycle by the monitor
  // below
  typedef struct {
    int due;
    int port;
    int word;
    logic [31:0] data;
  } answer_t;

  answer_t answer_queue[$];
  int cycle = 0;

  // Raises a status request in the current cycle; the caller drops it
  task automatic status_request(input int port, input int word, input int latency);
    stat_rd_valid = 1'b1;
    stat_rd_port  = 6'(port);
    stat_rd_word  = 4'(word);
    answer_queue.push_back('{cycle + latency, port, word, status_word(port, word)});
  endtask

  task automatic wait_answers();
    while (answer_queue.size() > 0) @(negedge clk);
  endtask

  always @(negedge clk) begin : answer_monitor
    answer_t answer;
    if (!rst && stat_rd_ack) begin
      check(answer_queue.size() > 0 && answer_queue[0].due == cycle, $sformatf(
            "status answer at cycle %0d, due at %0d",
            cycle,
            answer_queue.size() > 0 ? answer_queue[0].due : -1
            ));
      if (answer_queue.size() > 0) begin
        answer = answer_queue.pop_front();
        check(stat_rd_data == answer.data, $sformatf(
              "port %0d word %0d read %h, expected %h",
              answer.port,
              answer.word,
              stat_rd_data,
              answer.data
              ));
      end
    end else if (!rst && answer_queue.size() > 0 && cycle >= answer_queue[0].due) begin
      answer = answer_queue.pop_front();
      check(1'b0, $sformatf(
            "port %0d word %0d not answered at cycle %0d", answer.port, answer.word, answer.due));
    end
  end

  // Status read of one word with no slot request near it
  task automatic read_status(input int port, input int word);
    @(negedge clk);
    status_request(port, word, STAT_LATENCY);
    @(negedge clk);
    stat_rd_valid = 1'b0;
    wait_answers();
  endtask

  // Status read next to a scheduler request that no slot follows, as after a
  // refused pick, one cycle before it (offset -1), in its cycle (0) or one
  // cycle after it (1). Only the request in the same cycle delays the answer.
  task automatic read_near_request(input int port, input int word, input int offset);
    int other = $urandom_range(0, PORTS - 1);
    @(negedge clk);
    if (offset < 0) begin
      slot_rd_valid = 1'b1;
      slot_rd_port  = 6'(other);
      @(negedge clk);
      slot_rd_valid = 1'b0;
    end
    status_request(port, word, offset == 0 ? STAT_LATENCY_WAIT : STAT_LATENCY);
    slot_rd_valid = offset == 0;
    slot_rd_port  = 6'(other);
    @(negedge clk);
    stat_rd_valid = 1'b0;
    slot_rd_valid = offset > 0;
    @(negedge clk);
    slot_rd_valid = 1'b0;
    wait_answers();
  endtask

  // A word of another unit, or of none
  function automatic int silent_word();
    int word = $urandom_range(5, 14);
    return word == 9 ? `CEC_STAT_AFE_STATE : word >= 11 ? word + 1 : word;
  endfunction

  // A status word that another unit keeps gets no answer here
  task automatic read_silent(input int port, input int word);
    @(negedge clk);
    stat_rd_valid = 1'b1;
    stat_rd_port  = 6'(port);
    stat_rd_word  = 4'(word);
    @(negedge clk);
    stat_rd_valid = 1'b0;
    repeat (`CEC_STAT_ANSWER_MAX + 1) begin
      check(!stat_rd_ack && stat_rd_data == '0, $sformatf("word %0d answered by the loops", word));
      @(negedge clk);
    end
  endtask

  // A pair of slots on both phases, their interleaved beats and block exits
  task automatic run_pair(input block_t first, input block_t second);
    block_t b[2];
    int gain_used[2];
    int meet_word;
    logic [31:0] meet_old;
    int stat_slot = $urandom_range(0, 3);
    b[0] = first;
    b[1] = second;
    for (int i = 0; i < 2; i++) begin
      // History-only jobs of the port's dropped blocks
      for (int k = 0; k < b[i].dropped_count; k++) begin
        int fill = b[i].dropped_fill + k < 33 ? b[i].dropped_fill + k : 33;
        @(negedge clk);
        slot_valid = 1'b1;
        slot_desc = '0;
        slot_desc[`CEC_DESC_HIST_ONLY] = 1'b1;
        slot_desc[`CEC_DESC_PORT] = 6'(b[i].port);
        slot_desc[`CEC_DESC_FILL] = 6'(fill);
        if (fill == 0) begin
          restart_pending[b[i].port] = 1'b1;
          restarts++;
        end
        if (drop_count[b[i].port] < 3) drop_count[b[i].port]++;
        @(negedge clk);
        slot_valid = 1'b0;
      end
      // State read request in the cycle before the slot, now and then met by
      // a status read
      if (i == 0 && b[i].dropped_count == 0) @(negedge clk);
      slot_rd_valid = 1'b1;
      slot_rd_port  = 6'(b[i].port);
      if (stat_slot == i) begin
        status_request($urandom_range(0, PORTS - 1), random_word(), STAT_LATENCY_WAIT);
      end
      @(negedge clk);
      slot_rd_valid = 1'b0;
      stat_rd_valid = 1'b0;
      slot_valid = 1'b1;
      slot_desc = descriptor(b[i]);
      b[i].drops_before = drop_count[b[i].port];
      drop_count[b[i].port] = 0;
      gain_used[i] = block_gain(b[i]);
      expected_gain_queue.push_back(gain_used[i]);
      @(negedge clk);
      slot_valid = 1'b0;
      bb_rd_peak = 4'(b[i].peak);
    end

    // A history-only job of another port in between
    @(negedge clk);
    slot_valid = 1'b1;
    slot_desc = '0;
    slot_desc[`CEC_DESC_HIST_ONLY] = 1'b1;
    slot_desc[`CEC_DESC_PORT] = 6'(PORTS + 1);
    @(negedge clk);
    slot_valid = 1'b0;
    fbs_done_valid = 1'b1;
    fbs_done_port = 6'(PORTS + 1);
    @(negedge clk);
    fbs_done_valid = 1'b0;

    // A request that no slot follows
    if ($urandom_range(0, 3) == 0) begin
      slot_rd_valid = 1'b1;
      slot_rd_port  = 6'($urandom_range(0, PORTS - 1));
      @(negedge clk);
      slot_rd_valid = 1'b0;
    end
    repeat ($urandom_range(2, 8)) @(negedge clk);

    for (int step = 0; step < 16; step++) begin
      int i = step % 2;
      int s = step / 2;
      beat_valid = 1'b1;
      beat_data = beat(b[i], s);
      fbw_valid = s == 7;
      fbw_port = 6'(b[i].port);
      fbw_marks = {b[i].farend, b[i].clip, 1'b0};
      fbs_done_valid = step == 15;
      fbs_done_port = 6'(b[0].port);
      @(negedge clk);
    end
    beat_valid = 1'b0;
    fbw_valid = 1'b0;
    fbs_done_valid = 1'b1;
    fbs_done_port = 6'(b[1].port);
    @(negedge clk);
    fbs_done_valid = 1'b0;

    if (meet_block >= 0) begin
      meet_word = meet_force >= 0 ? meet_force : random_word();
      meet_old  = status_word(b[meet_block].port, meet_word);
    end
    for (int i = 0; i < 2; i++) begin
      int result = block_end(b[i], gain_used[i]);
      if (result % 16 != 0) begin
        commands_expected++;
        expected_cmd_queue.push_back(
            {6'(b[i].port), 4'(b[i].seq), 2'(result / 4 % 4), 2'(result % 4)});
      end
      if (result >= 16) begin
        expected_flag_queue.push_back({6'(b[i].port), result / 16 % 2 == 1, result >= 32});
      end
    end

    // The state of block i is written at its last beat + 8, which is the
    // cycle after the one set at the seventh negedge from the beat's own
    // (c0 + 7 + i), and this is the third. A read aimed at that write is
    // raised a cycle earlier when it waits behind a request, which here is a
    // refused request for the other port. The expected answer is the state
    // after the block, as block_end left it.
    if (meet_block >= 0) begin
      int lead = (meet_late ? 3 : 4) + meet_block;
      repeat (lead) @(negedge clk);
      meet_port  = b[meet_block].port;
      meet_cycle = cycle + (meet_late ? 2 : 1);
      status_request(meet_port, meet_word, meet_late ? STAT_LATENCY_WAIT : STAT_LATENCY);
      if (status_word(meet_port, meet_word) != meet_old) meets_changed++;
      slot_rd_valid = meet_late;
      slot_rd_port  = 6'(b[1-meet_block].port);
      @(negedge clk);
      stat_rd_valid = 1'b0;
      slot_rd_valid = 1'b0;
      repeat (13 - lead) @(negedge clk);
    end else begin
      repeat (14) @(negedge clk);
    end
  endtask

  // Status reads that meet the state write of their word, directly and
  // behind a state read request, for both blocks of a pair
  task automatic run_meet();
    int port_a;
    int port_b;
    for (int k = 0; k < 32; k++) begin
      port_a = $urandom_range(0, PORTS - 1);
      port_b = (port_a + $urandom_range(1, PORTS - 1)) % PORTS;
      meet_block = k % 2;
      meet_late = k / 2 % 2;
      meet_force = k / 4 == 2 ? `CEC_LOOP_STAT_RX_LEVEL : -1;
      run_pair(next_block(port_a, 0), next_block(port_b, 1));
      wait_answers();
    end
    meet_block = -1;
    meet_force = -1;
    $display("loops: %0d status reads met the state write, %0d of them saw a changed word",
             meets_seen, meets_changed);
    check(meets_seen == 32 && meets_late_seen == 16, $sformatf(
          "%0d of 16 direct and %0d of 16 delayed status reads met the state write",
          meets_seen - meets_late_seen,
          meets_late_seen
          ));
    check(meets_changed > 0, "no status read that met the write saw a changed word");
  endtask

  // Block of a directed case. The decisions alternate between 31 and -31 and
  // each soft value has the sign of the next decision, so every symbol adds
  // 31 x (-256 x 31 - 32767) = -1261793 to m.
  function automatic block_t directed_block(input int port, input int phase, input int number,
                                            input bit [30:0] loop);
    block_t b;
    b.port = port;
    b.phase = phase;
    b.seq = number % 16;
    b.fill = number < 33 ? number : 33;
    b.dropped_fill = -1;
    b.dropped_count = 0;
    b.pam = 0;
    b.data = 1'b1;
    b.loop = loop;
    b.window = 0;
    b.center = 0;
    b.gain = 256;
    b.peak = 0;
    b.clip = 1'b0;
    b.farend = 1'b0;
    for (int i = 0; i < 8; i++) begin
      b.soft_values[i] = (i % 2 == 0) ? -32767 : 32767;
      b.decisions[i]   = (i % 2 == 0) ? 31 : -31;
    end
    return b;
  endfunction

  // THRESH = 31 makes no command until A has saturated at -2^31, and then an
  // earlier one
  task automatic run_saturation();
    bit [30:0] loop = '0;
    int earlier_before = steps_earlier;
    int later_before = steps_later;
    loop[`CEC_LOOPREG_KI] = 5'd31;
    loop[`CEC_LOOPREG_THRESH] = 5'd31;
    loop[`CEC_LOOPREG_PLL_ON] = 1'b1;
    for (int k = 0; k < SATURATION_BLOCKS; k++) begin
      run_pair(directed_block(0, 0, k, loop), directed_block(1, 1, k, '0));
    end
    for (int p = 0; p < 2; p++) begin
      next_seq[p]   = SATURATION_BLOCKS % 16;
      fill_count[p] = 33;
    end
    check(steps_later == later_before, "THRESH 31 gave a later command");
    check(steps_earlier > earlier_before, "no earlier command after saturation at THRESH 31");
  endtask

  // Block that steers the phase loop. With the soft values of the other sign
  // every symbol but the first adds -31 x (256 x 31 - 32767) = 769761 to m,
  // so at KP = 23 and THRESH = 0 each block asks for one step its own way,
  // except the first block after a change of direction.
  function automatic block_t steered_block(input int port, input int phase, input int number,
                                           input bit [30:0] loop, input bit later, input int window,
                                           input int center);
    block_t b = directed_block(port, phase, number, loop);
    b.window = window;
    b.center = center;
    if (later) begin
      for (int i = 0; i < 8; i++) b.soft_values[i] = -b.soft_values[i];
    end
    return b;
  endfunction

  function automatic int signed_position(input int port);
    return ref_state[port].pos >= 32768 ? ref_state[port].pos - 65536 : ref_state[port].pos;
  endfunction

  // Phase window. Port 2 has CENTER = -2 and WINDOW = 3, so its position must
  // stay within -5 to 1 and both edges refuse. Port 3 starts 32767 steps
  // below a centre of 32767 and then sits at d = -32767 of a centre of
  // -32768, where d wraps.
  task automatic run_window();
    string port2_steps = "+++-++++---------++++";
    string port3_steps = "--++--++--++--++--++-";
    bit [30:0] loop = '0;
    int later_before = refusals_later;
    int earlier_before = refusals_earlier;
    int clears_before = edge_clears;
    int lowest = 0;
    int highest = 0;
    bit edge_seen = 1'b0;
    loop[`CEC_LOOPREG_KP] = 5'd23;
    loop[`CEC_LOOPREG_KI] = 5'd31;
    loop[`CEC_LOOPREG_PLL_ON] = 1'b1;
    for (int k = 0; k < port2_steps.len(); k++) begin
      int center3 = k < 4 ? 32767 : -32768;
      block_t first = steered_block(2, 0, k, loop, port2_steps[k] == "+", 3, -2);
      block_t second = steered_block(3, 1, k, loop, port3_steps[k] == "+", 63, center3);
      run_pair(first, second);
      read_status(2, `CEC_LOOP_STAT_LOCK);
      read_status(2, `CEC_LOOP_STAT_PHASE_POS);
      read_status(3, `CEC_LOOP_STAT_LOCK);
      read_status(3, `CEC_LOOP_STAT_PHASE_POS);
      if (signed_position(2) < lowest) lowest = signed_position(2);
      if (signed_position(2) > highest) highest = signed_position(2);
      if (ref_state[2].at_edge) edge_seen = 1'b1;
    end
    for (int p = 2; p < 4; p++) begin
      next_seq[p]   = port2_steps.len() % 16;
      fill_count[p] = port2_steps.len() < 33 ? port2_steps.len() : 33;
    end
    check(lowest == -5 && highest == 1, $sformatf(
          "port 2 moved from %0d to %0d, not to both window edges", lowest, highest));
    check(edge_seen, "EDGE never set");
    check(refusals_later > later_before && refusals_earlier > earlier_before,
          "the window did not refuse at both edges");
    check(edge_clears > clears_before, "no command back towards the centre cleared EDGE");
  endtask

  // Integrator after a threshold crossing, one case per port and round. Four
  // blocks at KP = 31 and THRESH = 30 move I up or down with no command, and
  // a fifth at KP = 0 and THRESH = 11 crosses the threshold from position 0.
  // WINDOW is 1, so CENTER -1 puts the loop at the later edge, 1 at the
  // earlier edge and 0 inside the window.
  task automatic run_integ_clear();
    localparam int ROUNDS = 3;
    localparam int BUILD = 4;
    // Round by port: direction of the build and of the crossing, CENTER,
    // expected step and whether I1 is cleared
    bit build_later[ROUNDS][2] = '{'{1, 0}, '{0, 1}, '{1, 0}};
    bit crossing_later[ROUNDS][2] = '{'{1, 1}, '{0, 0}, '{1, 0}};
    int center[ROUNDS][2] = '{'{-1, -1}, '{1, 1}, '{0, 0}};
    int want_step[ROUNDS][2] = '{'{2, 2}, '{-2, -2}, '{1, -1}};
    bit want_clear[ROUNDS][2] = '{'{1, 0}, '{1, 0}, '{0, 0}};
    bit [30:0] build = '0;
    bit [30:0] crossing = '0;
    build[`CEC_LOOPREG_KP] = 5'd31;
    build[`CEC_LOOPREG_KI] = 5'd16;
    build[`CEC_LOOPREG_THRESH] = 5'd30;
    build[`CEC_LOOPREG_PLL_ON] = 1'b1;
    crossing[`CEC_LOOPREG_KP] = 5'd0;
    crossing[`CEC_LOOPREG_KI] = 5'd16;
    crossing[`CEC_LOOPREG_THRESH] = 5'd11;
    crossing[`CEC_LOOPREG_PLL_ON] = 1'b1;
    for (int round = 0; round < ROUNDS; round++) begin
      for (int k = 0; k <= BUILD; k++) begin
        block_t b[2];
        for (int p = 0; p < 2; p++) begin
          if (k < BUILD) b[p] = steered_block(p, p, k, build, build_later[round][p], 0, 0);
          else
            b[p] = steered_block(p, p, k, crossing, crossing_later[round][p], 1, center[round][p]);
        end
        run_pair(b[0], b[1]);
      end
      for (int p = 0; p < 2; p++) begin
        // I1 pushes the way of the crossing when the build went that way
        bit push = crossing_later[round][p] ? last_integ1[p] > 0 : last_integ1[p] < 0;
        longint want_integ = want_clear[round][p] ? 0 : last_integ1[p];
        read_status(p, `CEC_LOOP_STAT_INTEG);
        read_status(p, `CEC_LOOP_STAT_LOCK);
        check(last_step[p] == want_step[round][p], $sformatf(
              "round %0d port %0d: step %0d, want %0d", round, p, last_step[p], want_step[round][p]
              ));
        check(last_integ1[p] != 0 && push == (build_later[round][p] == crossing_later[round][p]),
              $sformatf("round %0d port %0d: I1 %0d has the wrong sign", round, p, last_integ1[p]));
        check(ref_state[p].integ == want_integ, $sformatf(
              "round %0d port %0d: I' %0d, want %0d", round, p, ref_state[p].integ, want_integ));
      end
    end
    for (int p = 0; p < 2; p++) begin
      next_seq[p]   = BUILD + 1;
      fill_count[p] = BUILD + 1;
    end
  endtask

  // Block with a given m. Every decision is 1 and the last soft value is 256,
  // so the first symbol adds nothing, and soft(s) = 256 - e(s) adds e(s) for
  // s = 0 to 6.
  function automatic block_t detector_block(input int port, input int phase, input int number,
                                            input bit [30:0] loop, input int window,
                                            input int center, input int m);
    block_t b = directed_block(port, phase, number, loop);
    b.window = window;
    b.center = center;
    for (int i = 0; i < 8; i++) begin
      b.decisions[i]   = 1;
      b.soft_values[i] = i < 7 ? 256 - (m / 7 + (i == 6 ? m % 7 : 0)) : 256;
    end
    return b;
  endfunction

  // The worked case of the design review (L-27) in closed loop: KP = 4,
  // KI = 11, THRESH = 11, WINDOW = 2 and CENTER = 0, with m = 95 (lock - p)
  // at the position p that the AFE took three blocks earlier. The lock of
  // port 0 is 20 steps late and that of port 1 20 steps early, so both loops
  // are pinned at an edge, and then both locks return to 0. Each loop must
  // come back to 0 with no refusal after the release.
  task automatic run_pinned();
    localparam int KD = 95;
    localparam int DELAY = 3;
    bit [30:0] loop = '0;
    int lock[2] = '{20, -20};
    int position[2][$];
    int refused_pinned[2] = '{0, 0};
    int refused_released[2] = '{0, 0};
    int returned[2] = '{-1, -1};
    longint integ_peak[2] = '{0, 0};
    bit at_edge[2] = '{0, 0};
    loop[`CEC_LOOPREG_KP] = 5'd4;
    loop[`CEC_LOOPREG_KI] = 5'd11;
    loop[`CEC_LOOPREG_THRESH] = 5'd11;
    loop[`CEC_LOOPREG_PLL_ON] = 1'b1;
    for (int k = 0; k < PINNED_BLOCKS + RELEASE_BLOCKS; k++) begin
      block_t b[2];
      if (k == PINNED_BLOCKS) lock = '{0, 0};
      for (int p = 0; p < 2; p++) begin
        int applied = k >= DELAY ? position[p][k-DELAY] : 0;
        b[p] = detector_block(p, p, k, loop, 2, 0, KD * (lock[p] - applied));
      end
      run_pair(b[0], b[1]);
      for (int p = 0; p < 2; p++) begin
        position[p].push_back(signed_position(p));
        if (abs_int(last_step[p]) == 2) begin
          if (k < PINNED_BLOCKS) refused_pinned[p]++;
          else refused_released[p]++;
        end
        if (k < PINNED_BLOCKS) begin
          if (signed_position(p) == (p == 0 ? 2 : -2)) at_edge[p] = 1'b1;
          if (ref_state[p].integ > integ_peak[p] || -ref_state[p].integ > integ_peak[p]) begin
            integ_peak[p] = ref_state[p].integ < 0 ? -ref_state[p].integ : ref_state[p].integ;
          end
        end else if (returned[p] < 0 && signed_position(p) == 0) begin
          returned[p] = k;
        end
      end
      if (k % 256 == 255 || k == PINNED_BLOCKS - 1) begin
        for (int p = 0; p < 2; p++) begin
          read_status(p, `CEC_LOOP_STAT_PHASE_POS);
          read_status(p, `CEC_LOOP_STAT_INTEG);
          read_status(p, `CEC_LOOP_STAT_ACC);
        end
      end
    end
    for (int p = 0; p < 2; p++) begin
      $display(
          "loops: pinned port %0d, %0d refusals in %0d blocks, largest |I| %0d, back at 0 in block %0d, %0d refusals after the release",
          p, refused_pinned[p], PINNED_BLOCKS, integ_peak[p], returned[p], refused_released[p]);
      check(at_edge[p] && refused_pinned[p] > 0, $sformatf("port %0d was not pinned at its edge", p
            ));
      check(returned[p] >= 0 && signed_position(p) == 0, $sformatf(
            "port %0d did not come back to 0 after the release, position %0d", p, signed_position(p)
            ));
      check(refused_released[p] == 0, $sformatf(
            "port %0d refused %0d commands after the release", p, refused_released[p]));
      next_seq[p]   = (PINNED_BLOCKS + RELEASE_BLOCKS) % 16;
      fill_count[p] = 33;
    end
  endtask

  // Loop part of the bit-exact C model, which the restart case also checks
  import "DPI-C" function void cec_loops_init();
  import "DPI-C" function void cec_loops_enable(input int port);
  import "DPI-C" function void cec_model_loop_config(
    input int port,
    input int loop_word
  );
  import "DPI-C" function void cec_model_lock_config(
    input int port,
    input int lock_word
  );
  import "DPI-C" function int cec_loops_gain(
    input int port,
    input int mode,
    input int config_gain
  );
  import "DPI-C" function int cec_loops_block(
    input int port,
    input longint block,
    input int mode,
    input int pam_code,
    input int clipped,
    input int farend,
    input int gain,
    input int config_gain,
    input int soft_values[8],
    input int decisions[8]
  );
  import "DPI-C" function int cec_model_loop_command(input int port);
  import "DPI-C" function void cec_model_loop_status(
    input  int port,
    output int status[5]
  );
  import "DPI-C" function int cec_model_lock_status(input int port);

  // The model's command, LOCK flag and status words after block b, against the reference
  task automatic model_compare(input block_t b, input int number);
    int status[5];
    int flags;
    int want_phase;
    flags = cec_loops_block(
        b.port,
        number,
        `CEC_MODE_DATA,
        b.pam,
        b.clip,
        b.farend,
        cec_loops_gain(
            b.port, `CEC_MODE_DATA, b.gain
        ),
        b.gain,
        b.soft_values,
        b.decisions
    );
    want_phase = last_step[b.port] == 1 ? 1 : last_step[b.port] == -1 ? 3 : 0;
    check(cec_model_loop_command(b.port) == want_phase, $sformatf(
          "port %0d block %0d: model command %0d, reference phase step %0d",
          b.port,
          number,
          cec_model_loop_command(
              b.port
          ),
          last_step[b.port]
          ));
    check(((flags & 32) != 0) == (last_step[b.port] == 2 || last_step[b.port] == -2), $sformatf(
          "port %0d block %0d: model flags %0d, reference phase step %0d",
          b.port,
          number,
          flags,
          last_step[b.port]
          ));
    cec_model_loop_status(b.port, status);
    for (int w = 0; w < 5; w++)
      check(32'(status[w]) == status_word(b.port, w), $sformatf(
            "port %0d block %0d: model status word %0d %h, reference %h",
            b.port,
            number,
            w,
            status[w],
            status_word(
                b.port, w
            )
            ));
    check(32'(cec_model_lock_status(b.port)) == status_word(b.port, `CEC_LOOP_STAT_LOCK), $sformatf(
          "port %0d block %0d: model LOCK_STATUS %0d", b.port, number, cec_model_lock_status(b.port)
          ));
  endtask

  // A run started with the LOCK of an earlier one (design review L-26). Port 2
  // has CENTER = 6 and WINDOW = 2, and its position restarts at 0 with block 0,
  // so d = -6. Earlier commands are refused up to position 4 and later ones
  // sent below position 8. Port 3 takes the same blocks with WINDOW = 0.
  task automatic run_restart_window();
    string steps = "----++++++++++-----";
    bit [30:0] loop = '0;
    int lowest[2] = '{0, 0};
    int highest[2] = '{0, 0};
    int refused_at_zero = 0;
    int refusals[2] = '{0, 0};
    int misplaced = 0;
    loop[`CEC_LOOPREG_KP] = 5'd23;
    loop[`CEC_LOOPREG_KI] = 5'd31;
    loop[`CEC_LOOPREG_PLL_ON] = 1'b1;
    cec_loops_init();
    for (int p = 2; p < 4; p++) begin
      cec_loops_enable(p);
      cec_model_loop_config(p, int'(loop));
      cec_model_lock_config(p, p == 2 ? (6 << 16) | 2 : 6 << 16);
    end
    for (int k = 0; k < steps.len(); k++) begin
      block_t b[2];
      int start_position[2];
      for (int i = 0; i < 2; i++) begin
        b[i] = steered_block(2 + i, i, k, loop, steps[k] == "+", i == 0 ? 2 : 0, 6);
        start_position[i] = k == 0 ? 0 : signed_position(2 + i);
      end
      run_pair(b[0], b[1]);
      for (int i = 0; i < 2; i++) begin
        int step = last_step[2+i];
        model_compare(b[i], k);
        read_status(2 + i, `CEC_LOOP_STAT_PHASE_POS);
        read_status(2 + i, `CEC_LOOP_STAT_LOCK);
        if (step == 2 || step == -2) refusals[i]++;
        if (i == 0 && step == -2 && start_position[i] == 0) refused_at_zero++;
        // Refused exactly where d = pos - CENTER reaches -WINDOW or WINDOW
        if (i == 0 && (step == -2 && start_position[i] > 4 || step == -1 && start_position[i] <= 4 ||
                       step == 2 && start_position[i] < 8 || step == 1 && start_position[i] >= 8))
          misplaced++;
        if (signed_position(2 + i) < lowest[i]) lowest[i] = signed_position(2 + i);
        if (signed_position(2 + i) > highest[i]) highest[i] = signed_position(2 + i);
      end
    end
    $display(
        "loops: restart at d = -6, port 2 from %0d to %0d with %0d refusals (%0d at position 0), port 3 from %0d to %0d with %0d",
        lowest[0], highest[0], refusals[0], refused_at_zero, lowest[1], highest[1], refusals[1]);
    check(refused_at_zero > 0 && lowest[0] == 0 && highest[0] == 8, $sformatf(
          "port 2 moved from %0d to %0d with %0d refusals at position 0, want 0 to 8 and some",
          lowest[0],
          highest[0],
          refused_at_zero
          ));
    check(misplaced == 0, $sformatf(
          "port 2: %0d commands refused or sent on the wrong side of the edge", misplaced));
    check(refusals[1] == 0 && lowest[1] < 0, $sformatf(
          "port 3 with WINDOW 0: %0d refusals, lowest position %0d", refusals[1], lowest[1]));
    for (int p = 2; p < 4; p++) begin
      next_seq[p]   = steps.len() % 16;
      fill_count[p] = steps.len();
    end
  endtask

  // Block whose AGC sum a is given, with the phase loop off. The soft values
  // share 8 x 2^(P+9) - a between them, the last one taking the remainder.
  function automatic block_t level_block(input int port, input int phase, input int number,
                                         input bit [30:0] loop, input int gain, input int pam,
                                         input int a);
    block_t b = directed_block(port, phase, number, loop);
    int total = 8 * (1 << (pam + 9)) - a;
    b.gain = gain;
    b.pam  = pam;
    for (int i = 0; i < 8; i++) begin
      int magnitude = total / 8 + (i == 7 ? total % 8 : 0);
      b.soft_values[i] = (i % 2 == 0) ? magnitude : -magnitude;
    end
    return b;
  endfunction

  // AGC clamp at both ends of g, at AGC_STEP = 0. Port 4 runs against the
  // floor of 1 at PAM-4 and port 5 against 2^18 - 1 at PAM-32, one case a
  // block: sums just outside and just inside the range, blocks without an
  // AGC update that keep CLAMP, and a fresh start that clears it.
  task automatic run_clamp();
    localparam int CASES = 9;
    // Port 4: number, a, clip, training
    int low_number[CASES] = '{0, 1, 2, 3, 4, 5, 6, 7, 0};
    int low_a[CASES] = '{-256, 0, 0, 0, -1, 255, -255, -300, 0};
    bit low_clip[CASES] = '{0, 1, 0, 0, 0, 0, 0, 0, 1};
    bit low_train[CASES] = '{0, 0, 1, 0, 0, 0, 0, 0, 0};
    // Port 5: number, a, AGC off
    int high_number[CASES] = '{0, 1, 2, 3, 4, 5, 6, 7, 8};
    int high_a[CASES] = '{1, 0, 4096, -5000, 5000, 1, 0, 4096, 0};
    bit high_off[CASES] = '{0, 0, 0, 0, 0, 0, 1, 0, 0};
    bit [30:0] loop = '0;
    bit [30:0] loop_off = '0;
    int low_before = clamps_low;
    int high_before = clamps_high;
    int clears_before = clamp_clears;
    loop[`CEC_LOOPREG_AGC_ON] = 1'b1;
    for (int k = 0; k < CASES; k++) begin
      block_t low = level_block(4, 0, low_number[k], loop, 256, 0, low_a[k]);
      block_t high = level_block(
          5, 1, high_number[k], high_off[k] ? loop_off : loop, 262143, 3, high_a[k]
      );
      low.clip = low_clip[k];
      low.data = !low_train[k];
      run_pair(low, high);
      read_status(4, `CEC_LOOP_STAT_LOCK);
      read_status(4, `CEC_LOOP_STAT_LIVE_GAIN);
      read_status(5, `CEC_LOOP_STAT_LOCK);
      read_status(5, `CEC_LOOP_STAT_LIVE_GAIN);
      case (k)
        0: check(ref_state[4].clamp && ref_state[5].clamp, "CLAMP not set at both ends");
        1, 2: check(ref_state[4].clamp, "CLAMP not kept by a block without an AGC update");
        3: check(!ref_state[4].clamp && !ref_state[5].clamp, "CLAMP not cleared");
        6: check(ref_state[5].clamp, "CLAMP not kept with AGC_ON clear");
        8: check(!ref_state[4].clamp, "CLAMP not cleared by a fresh start");
        default: ;
      endcase
    end
    next_seq[4]   = 1;
    fill_count[4] = 1;
    next_seq[5]   = CASES;
    fill_count[5] = CASES;
    check(clamps_low > low_before && clamps_high > high_before && clamp_clears > clears_before,
          "clamps at both ends and their clears");
  endtask

  // Post-done delay
  int done_times[$];
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst && fbs_done_valid) done_times.push_back(cycle);
    // The aimed read only counts when the write came in its read cycle
    if (!rst && cycle == meet_cycle) begin
      if (dut.state_wr_en && dut.state_wr_port == 6'(meet_port)) begin
        meets_seen++;
        if (meet_late) meets_late_seen++;
      end
    end
    if (!rst && post_done_valid) begin
      check(done_times.size() > 0 && cycle - done_times.pop_front() == `CEC_POST_LAT,
            "post_done not CEC_POST_LAT after fbs_done");
    end
    if (cycle > WATCHDOG) begin
      $display("FAIL loops: watchdog at cycle %0d", cycle);
      $fatal(1, "cycle watchdog");
    end
  end

  initial begin
    int seed;
    int port_a;
    int port_b;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst = 1'b1;
    slot_valid = 1'b0;
    slot_desc = '0;
    slot_rd_valid = 1'b0;
    slot_rd_port = '0;
    bb_rd_peak = '0;
    beat_valid = 1'b0;
    beat_data = '0;
    fbw_valid = 1'b0;
    fbw_port = '0;
    fbw_marks = '0;
    fbs_done_valid = 1'b0;
    fbs_done_port = '0;
    stat_rd_valid = 1'b0;
    stat_rd_port = '0;
    stat_rd_word = '0;
    for (int p = 0; p < PORTS; p++) begin
      next_seq[p]   = 0;
      fill_count[p] = 0;
      drop_count[p] = 0;
      port_loop[p]  = random_loop();
      ref_state[p]  = '{default: 0};
      random_lock(p);
    end
    repeat (4) @(negedge clk);
    rst = 1'b0;

    // A port never run reads zero
    read_status(0, 0);

    run_saturation();
    run_window();
    run_clamp();
    run_integ_clear();
    run_pinned();
    run_meet();

    for (int pair = 0; pair < BLOCKS / 2; pair++) begin
      port_a = $urandom_range(0, PORTS - 1);
      port_b = (port_a + $urandom_range(1, PORTS - 1)) % PORTS;
      run_pair(next_block(port_a, 0), next_block(port_b, 1));
      if (pair % 8 == 0) begin
        for (int w = 0; w < 5; w++) read_status(port_a, w);
        read_status(port_a, `CEC_LOOP_STAT_LOCK);
        read_status(port_a, `CEC_LOOP_STAT_RX_LEVEL);
        read_silent(port_b, silent_word());
      end
      if (pair % 8 == 4) begin
        for (int offset = -1; offset <= 1; offset++) begin
          read_near_request($urandom_range(0, PORTS - 1), random_word(), offset);
        end
      end
    end
    run_restart_window();
    repeat (20) @(negedge clk);

    check(expected_gain_queue.size() == 0, "gains not delivered");
    check(expected_cmd_queue.size() == 0, "commands not requested");
    check(expected_flag_queue.size() == 0, "loop flags not raised");
    check(answer_queue.size() == 0, "status reads not answered");
    $display(
        "loops: %0d checks, %0d commands (%0d later, %0d earlier, %0d up, %0d down), %0d AGC changes, %0d gain steps held off, %0d restarts, %0d runs of 16 or more drops",
        checks, commands_seen, steps_later, steps_earlier, steps_up, steps_down, agc_changes,
        holds, restarts, long_drop_runs);
    check(steps_later > 0 && steps_earlier > 0 && steps_up > 0 && steps_down > 0 && agc_changes > 0,
          "every kind of step happened");
    check(holds > 0 && restarts > 0,
          "gain steps held off and runs restarted after a dropped block 0");
    check(long_drop_runs > 0, "no run of 16 or more drops");
    $display("loops: %0d receive level groups completed, %0d of them the first of a run",
             level_groups, level_fresh_groups);
    check(level_groups > level_fresh_groups && level_fresh_groups > 0,
          "receive level groups did not complete both first and later in a run");
    $display(
        "loops: %0d flags, %0d refused later, %0d refused earlier, %0d EDGE clears, %0d clamps low, %0d clamps high, %0d CLAMP clears",
        flags_seen, refusals_later, refusals_earlier, edge_clears, clamps_low, clamps_high,
        clamp_clears);
    $display(
        "loops: I1 at a refusal cleared %0d and kept %0d times at the later edge, cleared %0d and kept %0d times at the earlier edge",
        integ_cleared_later, integ_kept_later, integ_cleared_earlier, integ_kept_earlier);
    if (errors == 0) $display("PASS loops seed %0d: %0d checks", seed, checks);
    else $fatal(1, "FAIL loops seed %0d: %0d of %0d checks failed", seed, errors, checks);
    $finish;
  end

endmodule
