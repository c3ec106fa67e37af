  // AFE_STATE and RX_LEVEL tests, included in the body of cec_tb_tests

  // Cycle of the strobe that will carry a symbol of the port, from the plant's timing
  function longint strobe_cycle(int port, int symbol);
    longint due;
    longint cycle;
    due = plant.base16[port] + longint'(symbol - plant.base_sym[port]) * longint'(plant.period[port]);
    cycle = (due + 15) / 16;
    return cycle + (longint'(port) - cycle % 48 + 48) % 48;
  endfunction

  // Next command of the model not yet carried, as the first access cycle of a read aimed at its strobe
  function longint strobe_aim(int port, int last_symbol, output int symbol);
    symbol = -1;
    if (tb_state[port] != 1 || !plant.running[port]) return -1;
    foreach (loops.trace[port][b]) begin
      int candidate;
      if (loops.trace[port][b].code == 0) continue;
      candidate = sb_start[port] + 8 * (b + 2) + 7;
      if (candidate <= last_symbol || candidate < plant.sent[port]) continue;
      symbol = candidate;
      return strobe_cycle(port, candidate);
    end
    return -1;
  endfunction

  // Reads a word of the ports in turn, and aims reads of the watched ports at the last cycle that sees an
  // event and the cycle before it: the loop state write of each block (A + 1 for AFE_STATE and A + 2 for
  // RX_LEVEL) and, for AFE_STATE, the strobe that carries a command. Stops after the port's blocks or the
  // cycles given.
  int watch_turn = 0;
  int watch_last_symbol[NUM_PORTS];
  longint watch_last_write[NUM_PORTS];
  int watch_toggle = 0;
  int watch_aims = 0;

  task status_watch(input int word, input int read_ports[$], input int aim_ports[$], input int port,
                    input int blocks, input longint cycles = 0);
    int target;
    longint stop_cycle;
    longint aim;
    int aim_port;
    int aim_symbol;
    bit [31:0] value;
    bit done;
    string what;
    int p;
    longint when;
    int symbol;
    target = sb_blocks[port] + blocks;
    stop_cycle = vif.cycle + cycles;
    foreach (aim_ports[i]) begin
      watch_last_symbol[aim_ports[i]] = plant.sent[aim_ports[i]];
      watch_last_write[aim_ports[i]] = status_last_write[aim_ports[i]];
    end
    @(posedge vif.clk);
    while ((cycles > 0) ? vif.cycle < stop_cycle : sb_blocks[port] < target) begin
      if (vif.cycle > watchdog_limit - 2000) begin
        check(0, "progress", $sformatf("port %0d delivered %0d of %0d blocks", port, sb_blocks[port], target));
        break;
      end
      status_sync();

      // Earliest event still ahead
      aim = -1;
      aim_port = -1;
      aim_symbol = -1;
      foreach (aim_ports[i]) begin
        p = aim_ports[i];
        if (status_last_write[p] > watch_last_write[p]) begin
          when = status_last_write[p] - ((word == WORD_AFE_STATE) ? 1 : 2) - longint'(watch_toggle % 2);
          if (when - 2 >= vif.cycle && (aim < 0 || when < aim)) begin
            aim = when;
            aim_port = p;
            aim_symbol = -1;
          end
        end
        if (word == WORD_AFE_STATE) begin
          when = strobe_aim(p, watch_last_symbol[p], symbol);
          if (when >= 0) begin
            when -= longint'(watch_toggle % 2);
            if (when - 2 >= vif.cycle && (aim < 0 || when < aim)) begin
              aim = when;
              aim_port = p;
              aim_symbol = symbol;
            end
          end
        end
      end

      if (aim >= 0 && aim - 2 - vif.cycle <= 12) begin
        // The label goes into a variable first, because a string expression built in the argument list of a
        // task that waits breaks the frame of this Verilator's coroutines
        what = (aim_symbol >= 0) ? $sformatf("aimed at the strobe of symbol %0d", aim_symbol) :
            "aimed at a loop state write";
        status_read_at(aim_port, word, aim, what, value, done);
        if (aim_symbol >= 0) watch_last_symbol[aim_port] = aim_symbol;
        else watch_last_write[aim_port] = status_last_write[aim_port];
        watch_toggle++;
        watch_aims += done;
      end else begin
        status_read(read_ports[watch_turn%read_ports.size()], word, "under traffic", value, 0);
        watch_turn++;
      end
    end
  endtask

  // A stop discards the port's pending commands, and the symbols of its next run reuse their numbers
  function void discard_commands(int port, int from_symbol);
    int symbols[$];
    foreach (loops.expect_code[port][symbol]) if (symbol >= from_symbol) symbols.push_back(symbol);
    foreach (symbols[i]) begin
      loops.expect_code[port].delete(symbols[i]);
      loops.expect_block[port].delete(symbols[i]);
      loops.expect_start[port].delete(symbols[i]);
    end
  endfunction

  function int part_steps(int code);
    return (code == 1) ? 1 : (code == 3) ? -1 : 0;
  endfunction

  function int signed4(bit [3:0] value);
    return int'(signed'(value));
  endfunction

  // A reset in mid-traffic, and a read of the word with its setup phase in the first cycle after the reset
  task status_reset_read(input int port, input int word, input string name);
    bit [31:0] earlier;
    bit [31:0] value;
    longint first;
    longint limit;
    status_read(port, word, "before the reset", earlier);
    check(earlier != 0, "stimulus", $sformatf("%s reads zero before the reset", name));

    // The reset discards the blocks in flight, so every read is checked before it while traffic goes on
    limit = vif.cycle + 3000;
    while (!status_evaluate() && vif.cycle < limit) run_cycles(16);
    void'(status_evaluate(1));
    @(posedge vif.clk);
    vif.rst <= 1'b1;
    repeat (8) @(posedge vif.clk);
    sb_reset();
    plant.stop_all();
    vif.rst <= 1'b0;
    vif.s_apb_psel <= 1'b1;
    vif.s_apb_penable <= 1'b0;
    vif.s_apb_pwrite <= 1'b0;
    vif.s_apb_paddr <= status_addr(port, word);
    first = vif.cycle + 2;
    @(posedge vif.clk);
    vif.s_apb_penable <= 1'b1;
    do @(posedge vif.clk); while (!vif.s_apb_pready);
    value = vif.s_apb_prdata;
    check(!vif.s_apb_pslverr, "reset", $sformatf("PSLVERR on %s after reset", name));
    vif.s_apb_psel <= 1'b0;
    vif.s_apb_penable <= 1'b0;
    check(value == 0, "reset", $sformatf("%s of port %0d reads %08x in the first cycle after reset", name, port,
          value));
    status_push(port, word, first, vif.cycle, value, "in the first cycle after reset");
  endtask

  // afestate: AFE_STATE of four ports under traffic against the model, with reads aimed at the strobes that
  // carry commands and at the loop state writes. Port 1 is then stopped with commands pending and enabled
  // again, port 2 is stopped and stays off, and a reset ends the traffic.
  task test_afestate();
    cec_cfg_t cfg[4];
    int ports[4];
    int aim[$];
    int lock;
    int block;
    int stop_at;
    int afe_at_enable;
    int phase_at_enable;
    int start_sym;
    int pending;
    int gain_sum;
    int phase_sum;
    bit [31:0] state;
    bit [31:0] afe_gain;
    bit [31:0] phase_pos;
    bit [31:0] value;
    cec_cfg_t off;
    int reason;
    bit error;
    bit [7:0] command;
    watchdog_limit = 900_000;
    wait_ready();
    sink_ready_percent = 100;
    lock = mm_lock(LOOP_SHORT);
    ports = '{0, 1, 2, 5};

    // Port 0 steps its gain down and its phase, port 1 moves its gain up and down around a raw peak of 6 and
    // dithers its phase, port 2 acquires its phase, port 5 runs the loop settings of the reference tests
    foreach (ports[i]) cfg[i] = make_cfg(1024, 80, 8, 0, i * 112, 2, 0, 1, 7);
    cfg[0].gain = ideal_gain(LOOP_SHORT, lock, 0, 1.0) * 6 / 5;
    cfg[0].loop = loop_word(3, 10, 6, 8, 0, 8, 1, 1, 1);
    start_loop_port(0, cfg[0], LOOP_SHORT, lock + 4, 1.0, 1, 2.0);
    cfg[1].gain = ideal_gain(LOOP_SHORT, lock, 0, 0.5);
    cfg[1].loop = loop_word(3, 10, 0, 6, 15, 6, 1, 0, 1);
    start_loop_port(1, cfg[1], LOOP_SHORT, lock - 5, 0.5, 1, 2.0);
    cfg[2].gain = ideal_gain(LOOP_SHORT, lock, 0, 0.5);
    cfg[2].loop = loop_word(3, 31, 0, 8, 0, 15, 1, 0, 0);
    start_loop_port(2, cfg[2], LOOP_SHORT, lock - 8, 0.5, 1, 2.0);
    start_random_loop_port(5, cfg[3], lock);
    foreach (ports[i]) aim.push_back(ports[i]);

    // Words 0x30 to 0x3C have no unit behind them
    for (int word = 12; word < 16; word++) begin
      apb_access(1'b0, stat_reg(0, 4'(word)), 32'h0, value, error);
      check(!error && value == 0 && apb_done_cycle == apb_start_cycle + 2, "registers", $sformatf(
            "status word 0x%02x reads %08x after %0d wait states", 4 * word, value,
            apb_done_cycle - apb_start_cycle - 1));
    end

    status_watch(WORD_AFE_STATE, aim, aim, 1, 160);

    // Port 1 stops after block k + 1, where block k made a gain command, so that its command never goes
    // out, and mode off lands on the slot of block k + 1
    block = -1;
    while (block < 0) begin
      status_read(1, WORD_AFE_STATE, "waiting for a gain command", value);
      foreach (loops.trace[1][b])
      if (loops.trace[1][b].code[3:2] != 0 && sb_start[1] + 8 * (b + 2) > plant.sent[1] + 1) block = b;
      check(vif.cycle < watchdog_limit - 100_000, "stimulus", "port 1 makes no gain command");
      if (vif.cycle >= watchdog_limit - 100_000) break;
    end
    off = tb_active[1];
    off.mode = 0;
    apb_write(port_reg(1, PREG_MODE), mode_word(off));
    stop_at = sb_start[1] + 8 * (block + 2);
    while (plant.sent[1] < stop_at) @(posedge vif.clk);
    plant.port_stop(1);
    afe_at_enable = plant.afe_gain_log[1][sb_start[1]];
    phase_at_enable = plant.phase_log[1][sb_start[1]];
    wait_slot(1);
    commit(1, off, reason, REASON_NONE, 0, 1);
    settle(1);
    status_read(1, WORD_AFE_STATE, "after the stop", state);
    apb_read(stat_reg(1, STAT_AFE_GAIN), afe_gain);
    apb_read(stat_reg(1, STAT_PHASE_POS), phase_pos);

    // What the stopped port shows, against the loops' counts and the AFE of the plant
    pending = 0;
    gain_sum = 0;
    phase_sum = 0;
    for (int parity = 0; parity < 2; parity++) begin
      if (!state[4+parity]) continue;
      pending++;
      command = state[16+8*parity+:8];
      phase_sum += part_steps(command[1:0]);
      gain_sum += part_steps(command[3:2]);
    end
    $display("afestate: port 1 stopped after block %0d with AFE_STATE %08x, AFE_GAIN %08x, PHASE_POS %08x", block + 1,
             state, afe_gain, phase_pos);
    if (tap_stop[1].size() > 0 && status_timeline[1].size() > 0)
      $display("afestate: the loop state write of block %0d came %0d cycles after the stop", block + 1,
               status_timeline[1][status_timeline[1].size()-1].write - tap_stop[1][tap_stop[1].size()-1]);
    check(pending > 0 && gain_sum != 0, "stimulus", $sformatf(
          "AFE_STATE %08x of the stopped port shows no pending gain step", state));
    check(signed4(state[3:0]) + gain_sum == signed4(afe_gain[3:0]), "afe-state", $sformatf(
          "after the stop N %0d and pending gain steps %0d, AFE_GAIN n %0d", signed4(state[3:0]), gain_sum,
          signed4(afe_gain[3:0])));
    check(signed4(state[3:0]) == plant.afe_gain[1] - afe_at_enable, "afe-state", $sformatf(
          "after the stop N %0d, the AFE moved %0d gain steps", signed4(state[3:0]),
          plant.afe_gain[1] - afe_at_enable));
    check(int'(signed'(phase_pos[15:0])) - phase_sum == plant.phase[1] - phase_at_enable, "afe-state", $sformatf(
          "after the stop PHASE_POS %0d less pending phase steps %0d, the AFE moved %0d phase steps",
          int'(signed'(phase_pos[15:0])), phase_sum, plant.phase[1] - phase_at_enable));

    // Port 2 stops plainly and stays off, and its word stays as it was
    plant.port_stop(2);
    run_cycles(1500);
    disable_port(2);
    settle(2);
    aim.delete();
    aim = '{0, 2, 5};
    status_watch(WORD_AFE_STATE, aim, aim, 0, 16);

    // Port 1 enabled again on the AFE as the last run left it: the word is clear at once
    discard_commands(1, stop_at);
    plant.port_setup(1, LOOP_SHORT, 1, 2.0, 0.5);
    start_sym = plant.sent[1];
    afe_at_enable = plant.afe_gain[1];
    enable_port(1, cfg[1]);
    status_read(1, WORD_AFE_STATE, "right after the enable", state);
    check(state == 0, "afe-state", $sformatf("AFE_STATE %08x right after the enable", state));
    aim.delete();
    aim = '{0, 1, 2, 5};
    status_watch(WORD_AFE_STATE, aim, aim, 1, 64);

    // With port 1's symbols stopped, N is where the AFE's gain has moved since the enable
    plant.port_stop(1);
    run_cycles(1500);
    status_read(1, WORD_AFE_STATE, "after the restart", state);
    check(signed4(state[3:0]) == plant.afe_gain[1] - afe_at_enable, "afe-state", $sformatf(
          "after the restart N %0d, the AFE moved %0d gain steps since the enable", signed4(state[3:0]),
          plant.afe_gain[1] - afe_at_enable));
    check(loops.commands_taken(1, 12, start_sym) > 0, "stimulus", "no gain step after the restart");

    // Reset under the traffic of ports 0 and 5
    status_reset_read(0, WORD_AFE_STATE, "AFE_STATE");
    wait_ready();
    cfg[0].base = 0;
    start_loop_port(0, cfg[0], LOOP_SHORT, lock + 4, 1.0, 1, 2.0);
    aim.delete();
    aim = '{0};
    status_watch(WORD_AFE_STATE, aim, aim, 0, 24);
    finish_traffic();
    foreach (ports[i]) mon_compare(ports[i], "at the end");

    $display("afestate: %0d aimed reads; before and at a strobe that carries a command %0d and %0d, before and at the loop state write of a block with a command %0d and %0d",
             watch_aims, meet_strobe[0], meet_strobe[1], meet_write[0], meet_write[1]);
    check(meet_strobe[0] > 0 && meet_strobe[1] > 0 && meet_write[0] > 0 && meet_write[1] > 0, "stimulus",
          "no AFE_STATE read met one of the events");
  endtask

  // rxlevel: RX_LEVEL of four ports at different levels, in data mode and echo training, against the model,
  // with reads aimed at the loop state writes, a sink stall that drops blocks, a restart of port 2 whose block
  // 0 is dropped, and a reset
  task test_rxlevel();
    cec_cfg_t cfg[4];
    int ports[4];
    int aim[$];
    int lock;
    int start_sym;
    longint release_cycle;
    bit [31:0] value;
    bit [31:0] level[4];
    int drops;
    watchdog_limit = 900_000;
    wait_ready();
    sink_ready_percent = 100;
    lock = mm_lock(LOOP_SHORT);
    ports = '{0, 1, 2, 9};

    foreach (ports[i]) cfg[i] = make_cfg(1024, 80, 8, 0, i * 112, 2, 0, 1, 7);
    cfg[0].gain = ideal_gain(LOOP_SHORT, lock, 0, 1.0);
    start_loop_port(0, cfg[0], LOOP_SHORT, lock, 1.0, 1, 2.0);
    cfg[1].gain = ideal_gain(LOOP_SHORT, lock, 0, 0.1);
    start_loop_port(1, cfg[1], LOOP_SHORT, lock, 0.1, 1, 2.0);
    cfg[2].mode = 1;
    cfg[2].freeze = 6;
    start_loop_port(2, cfg[2], LOOP_SHORT, lock, 0.5, 0, 2.0);
    cfg[3].gain = ideal_gain(LOOP_SHORT, lock, 0, 1.0);
    cfg[3].loop = loop_word(0, 31, 0, 0, 0, 11, 0, 0, 1);
    start_loop_port(9, cfg[3], LOOP_SHORT, lock, 1.0, 1, 2.0);
    foreach (ports[i]) aim.push_back(ports[i]);
    status_watch(WORD_RX_LEVEL, aim, aim, 0, 80);

    // A sink stall drops blocks of every port
    sink_stall = 1;
    status_watch(WORD_RX_LEVEL, aim, aim, 0, 0, 3000);
    sink_stall = 0;
    status_watch(WORD_RX_LEVEL, aim, aim, 0, 40);
    drops = 0;
    foreach (ports[i]) drops += sb_drops[ports[i]];
    check(drops > 0, "stimulus", "the sink stall dropped no block");

    // Port 2 restarts in data mode while the sink stalls, so that block 0 of the new run is dropped and the
    // word keeps the last run's values until block 1
    plant.port_stop(2);
    run_cycles(1500);
    disable_port(2);
    settle(2);
    status_read(2, WORD_RX_LEVEL, "while off", value);
    check(value[24], "stimulus", "port 2 ended its run with no complete group");
    sink_stall = 1;
    status_watch(WORD_RX_LEVEL, aim, aim, 0, 0, 2500);
    cfg[2].mode = 2;
    cfg[2].gain = ideal_gain(LOOP_SHORT, lock, 0, 0.5);
    plant.port_setup(2, LOOP_SHORT, 1, 2.0, 0.5);
    start_sym = plant.sent[2];
    enable_port(2, cfg[2]);
    while (plant.sent[2] < start_sym + 8) status_read(2, WORD_RX_LEVEL, "after the enable", value, 1);
    release_cycle = plant.cycle_log[2][start_sym+7] + 512 + 100;
    status_watch(WORD_RX_LEVEL, aim, aim, 0, 0, release_cycle - vif.cycle);
    sink_stall = 0;
    status_watch(WORD_RX_LEVEL, aim, aim, 2, 48);
    check(loops.trace[2].size() > 1 && loops.trace[2][0].dropped, "stimulus",
          "block 0 of the second run of port 2 was not dropped");

    // Levels of the last complete groups
    foreach (ports[i]) begin
      status_read(ports[i], WORD_RX_LEVEL, "at the end of traffic", level[i]);
      $display("rxlevel: port %0d RX_LEVEL %08x (PEAK %0d, MEAN %0d/16, COUNT %0d, VALID %0d)", ports[i], level[i],
               level[i][3:0], level[i][15:8], level[i][19:16], level[i][24]);
    end
    check(level[0][3:0] > level[1][3:0] && level[0][24] && level[1][24], "stimulus",
          "the loud port does not peak above the quiet one");

    // Reset under traffic
    status_reset_read(0, WORD_RX_LEVEL, "RX_LEVEL");
    wait_ready();
    start_loop_port(0, cfg[0], LOOP_SHORT, lock, 1.0, 1, 2.0);
    aim.delete();
    aim = '{0};
    status_watch(WORD_RX_LEVEL, aim, aim, 0, 24);
    finish_traffic();
    mon_compare(0, "at the end");

    $display("rxlevel: %0d aimed reads; RAM read in the cycle before and in the cycle of a loop state write %0d and %0d",
             watch_aims, meet_level[0], meet_level[1]);
    check(meet_level[0] > 0 && meet_level[1] > 0, "stimulus", "no RX_LEVEL read met a loop state write");
  endtask
