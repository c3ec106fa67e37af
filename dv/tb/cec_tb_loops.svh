// Loop checks: AFE commands against the model, and a per-block trace of the loops and the echo residual
typedef class cec_tb_env;

class cec_tb_loops;

  typedef struct {
    int dec[8];
    int soft_value[8];
    int user[8];
    bit [31:0] seen_data[8];
    bit [7:0] seen_user[8];
    int z[8];
    int status[5];
    int lock_status;
    int code;
    bit training;
    bit dropped;
    bit clipped;
    bit bus_clip;
    bit clamped;
    bit held;
    real error_power;
    real echo_power;
    real residual_power;
    real sample_residual_power;
    longint cycle;
  } block_trace_t;

  cec_tb_env env;

  // Commands the model made, by port and symbol of the slot that must carry them
  int expect_code[NUM_PORTS][int];
  int expect_block[NUM_PORTS][int];
  int expect_start[NUM_PORTS][int];
  bit training_at[NUM_PORTS][int];

  // Trace of the current epoch of every port, indexed by block
  block_trace_t trace[NUM_PORTS][$];

  int commands_expected = 0;
  int commands_matched = 0;
  int phase_commands = 0;
  int gain_commands = 0;
  int clamped_blocks = 0;

  // Clip marks of every port since the engine reset, over all its runs
  int clip_own[NUM_PORTS];
  int clip_held[NUM_PORTS];
  int clip_held_data[NUM_PORTS];
  int clip_released[NUM_PORTS];
  int clip_hold_wrong[NUM_PORTS];

  // Equalizer operands of each port's first two taps, which carry the echo to z
  real eq_tap[NUM_PORTS][2];

  function new(cec_tb_env owner);
    env = owner;
    hold_reset();
    for (int p = 0; p < NUM_PORTS; p++) begin
      eq_tap[p][0] = 1.0;
      eq_tap[p][1] = 0.0;
    end
  endfunction

  function void set_equalizer(int port, int word0, int word1);
    eq_tap[port][0] = real'(word0 >>> 6) / 65536.0;
    eq_tap[port][1] = real'(word1 >>> 6) / 65536.0;
  endfunction

  // Echo part of a receive sample after the compensation, of the echo alone or with the rounding of the bus
  // and compensated samples; zero before the enable
  function real echo_part(int port, int start, int sym, bit with_rounding);
    int  n;
    real coef;
    if (sym < start) return 0.0;
    n = plant.afe_gain_log[port][sym] - plant.afe_gain_log[port][start];
    coef = real'(comp_coef(n)) / 16384.0;
    if (!with_rounding) return plant.echo_log[port][sym] * coef;
    return real'(comp_sample(plant.rx_log[port][sym], n)) - plant.other_log[port][sym] * coef;
  endfunction

  // C[n] of the gain compensation, from its definition
  function int comp_coef(int n);
    return int'(16384.0 * $pow(2.0, -real'(n) / 4.0));
  endfunction

  // Compensated sample before the clamp, rnd(r_raw * C[n], 14)
  function longint comp_unclamped(int raw, int n);
    return (longint'(raw) * longint'(comp_coef(n)) + 8192) >>> 14;
  endfunction

  function int comp_sample(int raw, int n);
    longint value;
    value = comp_unclamped(raw, n);
    return (value > 32767) ? 32767 : (value < -32768) ? -32768 : int'(value);
  endfunction

  // Called by the scoreboard after the model has run or dropped a block
  // The model's outputs and the beats the engine delivered
  function void block(int port, int index, int start, bit dropped, int dec[8], int soft_value[8],
                      int user[8], bit [31:0] seen_data[8], bit [7:0] seen_user[8], longint when);
    block_trace_t item;
    int z[8];
    int est[8];
    if (index == 0) trace[port].delete();
    env.check(index == trace[port].size(), "loops-trace", $sformatf(
              "port %0d block %0d traced after %0d blocks", port, index, trace[port].size()));
    cec_model_loop_status(port, item.status);
    item.lock_status = cec_model_lock_status(port);
    item.code = dropped ? 0 : cec_model_loop_command(port);
    item.training = !dropped && user[0][6];
    item.dropped = dropped;
    item.cycle = when;
    item.dec = dec;
    item.soft_value = soft_value;
    item.user = user;
    item.seen_data = seen_data;
    item.seen_user = seen_user;
    item.error_power = 0.0;
    item.echo_power = 0.0;
    item.residual_power = 0.0;
    item.clipped = 0;
    item.bus_clip = 0;
    item.clamped = 0;
    item.held = 0;
    item.sample_residual_power = 0.0;

    // Clip of the block from the bus samples and the compensation, with the AFE's gain position since the
    // enable standing for the interface's n. Dropped blocks count for the hold as processed ones do.
    for (int s = 0; s < 8; s++) begin
      int sym;
      int n;
      int raw;
      sym = start + 8 * index + s;
      n   = plant.afe_gain_log[port][sym] - plant.afe_gain_log[port][start];
      raw = plant.rx_log[port][sym];
      if (raw == 32767 || raw == -32768) item.bus_clip = 1;
      if (comp_unclamped(raw, n) > 32767 || comp_unclamped(raw, n) < -32768) item.clamped = 1;
    end
    for (int back = 1; back <= cec_model_clip_hold() && back <= index; back++)
      if (trace[port][index-back].bus_clip || trace[port][index-back].clamped) item.held = 1;
    item.clipped = item.bus_clip || item.clamped || item.held;
    hold_count(port, index, item);

    if (!dropped) begin
      cec_model_last_z(port, z, est);
      item.z = z;
      for (int s = 0; s < 8; s++) begin
        int  sym;
        real error;
        real echo;
        real residual;
        error = real'(soft_value[s]) - 256.0 * real'(dec[s]);
        item.error_power += error * error;

        // Echo as the filters see it after the engine's compensation and the equalizer's first two taps,
        // which is the model's because every beat matched, against the model's echo estimate
        sym  = start + 8 * index + s;
        echo = eq_tap[port][0] * echo_part(port, start, sym, 0) +
            eq_tap[port][1] * echo_part(port, start, sym - 1, 0);
        item.echo_power += echo * echo;
        item.residual_power += (echo - real'(est[s]) / 32.0) * (echo - real'(est[s]) / 32.0);
        residual = eq_tap[port][0] * echo_part(port, start, sym, 1) +
            eq_tap[port][1] * echo_part(port, start, sym - 1, 1) - real'(est[s]) / 32.0;
        item.sample_residual_power += residual * residual;
      end
      env.check(seen_user[0][4] == item.clipped, "clip-mark", $sformatf(
                "port %0d block %0d: TUSER clip %0d, bus samples, compensation and hold give %0d (held %0d)",
                port, index, seen_user[0][4], item.clipped, item.held));
      if (item.clamped) clamped_blocks++;
    end
    trace[port].push_back(item);

    plant.follow_model = $test$plusargs("afe_from_model");
    if (item.code != 0) begin
      int symbol;
      symbol = start + 8 * (index + 2) + 7;
      expect_code[port][symbol] = item.code;
      expect_block[port][symbol] = index;
      expect_start[port][symbol] = start;
      commands_expected++;
      if (plant.follow_model) plant.model_code[port][symbol] = item.code;
      if (item.code[1:0] != 0) phase_commands++;
      if (item.code[3:2] != 0) gain_commands++;
    end
    training_at[port][start+8*index] = item.training;
  endfunction

  // Held marks against the model on every beat, and the counts that tell a test which holds it saw
  function void hold_count(int port, int index, block_trace_t item);
    bit own;
    bit previous;
    own = item.bus_clip || item.clamped;
    previous = index > 0 && trace[port][index-1].clipped;
    if (own) clip_own[port]++;
    else if (item.held) clip_held[port]++;
    if (item.held && !own && !item.dropped && !item.training) clip_held_data[port]++;
    if (previous && !item.clipped) clip_released[port]++;
    if (item.dropped) return;
    for (int s = 0; s < 8; s++) begin
      if (item.seen_user[s][4] != item.user[s][4] || item.user[s][4] != item.clipped) clip_hold_wrong[port]++;
    end
  endfunction

  // The counts of a port, its beats checked, and at least the holds that the test's stimulus must give
  function void hold_check(int port, string name, int min_held, int min_released);
    $display("%s: port %0d: %0d blocks clipped by their own samples, %0d held after them (%0d in data mode), %0d holds ended",
             name, port, clip_own[port], clip_held[port], clip_held_data[port], clip_released[port]);
    env.check(clip_hold_wrong[port] == 0, "clip-hold", $sformatf(
              "port %0d: %0d beats whose TUSER bit 4 differs from the model's mark or the model's from its hold",
              port, clip_hold_wrong[port]));
    env.check(clip_held[port] >= min_held && clip_released[port] >= min_released, "stimulus", $sformatf(
              "port %0d: %0d held blocks and %0d ends of a hold, want at least %0d and %0d", port, clip_held[port],
              clip_released[port], min_held, min_released));
  endfunction

  // Commands that the AFE took for clipped data-mode blocks of the port's current run, which may only step
  // the gain down. Returns the faults and counts the held blocks whose command symbol was sent.
  function int clip_command_faults(int port, output int held_seen);
    int start;
    int faults;
    start = env.sb_start[port];
    faults = 0;
    held_seen = 0;
    foreach (trace[port][b]) begin
      int symbol;
      if (!trace[port][b].clipped || trace[port][b].dropped || trace[port][b].training) continue;
      symbol = start + 8 * (b + 2) + 7;
      if (symbol >= plant.sent[port]) continue;
      if (!trace[port][b].bus_clip && !trace[port][b].clamped) held_seen++;
      foreach (plant.cmd_taken[port][i]) begin
        if (plant.cmd_taken[port][i].symbol != symbol) continue;
        if (plant.cmd_taken[port][i].code[1:0] != 0 || plant.cmd_taken[port][i].code[3:2] == 2'b01) faults++;
      end
    end
    return faults;
  endfunction

  function void hold_reset();
    for (int p = 0; p < NUM_PORTS; p++) begin
      clip_own[p] = 0;
      clip_held[p] = 0;
      clip_held_data[p] = 0;
      clip_released[p] = 0;
      clip_hold_wrong[p] = 0;
    end
  endfunction

  // First symbol of the port sampled at or after the cycle, or the next symbol to come
  function int symbol_at(int port, longint cycle);
    int low;
    int high;
    low  = 0;
    high = plant.cycle_log[port].size();
    while (low < high) begin
      int middle;
      middle = (low + high) / 2;
      if (plant.cycle_log[port][middle] < cycle) low = middle + 1;
      else high = middle;
    end
    return low;
  endfunction

  // The block whose command would go with a symbol starts 23 symbols before it
  function string cause_text(int port, int symbol);
    if (!training_at[port].exists(symbol - 23))
      return "(no block of the port ends there two blocks later)";
    if (training_at[port][symbol-23]) return "(its block was in echo training)";
    return "(its block made no command)";
  endfunction

  // Every command the AFE took, and every cycle the lines were not idle, against the model
  function void reconcile();
    for (int p = 0; p < NUM_PORTS; p++) begin
      bit matched[int];
      foreach (plant.cmd_taken[p][i]) begin
        cec_tb_plant::cmd_event_t item;
        item = plant.cmd_taken[p][i];
        if (expect_code[p].exists(item.symbol)) begin
          env.check(item.code == expect_code[p][item.symbol], "commands", $sformatf(
                    "port %0d symbol %0d (block %0d + 2): command %04b, model %04b",
                    p,
                    item.symbol,
                    expect_block[p][item.symbol],
                    item.code[3:0],
                    4'(expect_code[p][item.symbol])
                    ));
          matched[item.symbol] = 1;
          commands_matched++;
        end else
          env.check(0, "commands", $sformatf(
                    "port %0d cycle %0d: command %04b taken with symbol %0d %s",
                    p,
                    item.cycle,
                    item.code[3:0],
                    item.symbol,
                    cause_text(
                        p, item.symbol
                    )
                    ));
      end
      foreach (expect_code[p][symbol]) begin
        if (symbol < plant.sent[p])
          env.check(matched.exists(symbol), "commands", $sformatf(
                    "port %0d block %0d: command %04b not taken with symbol %0d",
                    p,
                    expect_block[p][symbol],
                    4'(expect_code[p][symbol]),
                    symbol
                    ));
      end

      // Lines are driven from the slot after symbol 8(k+2)+6 up to the one that carries symbol 8(k+2)+7
      foreach (plant.cmd_driven[p][i]) begin
        cec_tb_plant::cmd_event_t item;
        int symbol;
        item   = plant.cmd_driven[p][i];
        symbol = symbol_at(p, item.cycle);
        if (!item.valid) begin
          env.check(
              0, "command-lines", $sformatf(
              "port %0d cycle %0d: parts %04b with m_cmd_valid low", p, item.cycle, item.code[3:0]
              ));
        end else if (!expect_code[p].exists(symbol)) begin
          env.check(0, "command-lines", $sformatf(
                    "port %0d cycle %0d: command %04b driven before symbol %0d %s",
                    p,
                    item.cycle,
                    item.code[3:0],
                    symbol,
                    cause_text(
                        p, symbol
                    )
                    ));
        end else begin
          env.check(
              item.code == expect_code[p][symbol] && (symbol == 0 ||
                    item.cycle > plant.cycle_log[p][symbol-1]),
              "command-lines", $sformatf(
              "port %0d cycle %0d: command %04b driven for symbol %0d, model %04b",
              p,
              item.cycle,
              item.code[3:0],
              symbol,
              4'(expect_code[p][symbol])
              ));
        end
      end
    end
    env.check(plant.range_errors == 0, "commands", $sformatf(
              "%0d commands took the AFE past its phase table or gain range", plant.range_errors));

    // The two blocks after a gain step send no gain step, so steps are at least three blocks apart
    for (int p = 0; p < NUM_PORTS; p++) begin
      int last;
      last = -1;
      foreach (plant.cmd_taken[p][i]) begin
        if (plant.cmd_taken[p][i].code[3:2] == 0) continue;
        if (last >= 0)
          env.check(plant.cmd_taken[p][i].symbol - last >= 24, "gain-hold-off", $sformatf(
                    "port %0d: gain steps with symbols %0d and %0d", p, last, plant.cmd_taken[p][i].symbol));
        last = plant.cmd_taken[p][i].symbol;
      end
    end
  endfunction

  // Engine reset: what was sent so far is settled, and later commands start afresh
  function void reset();
    reconcile();
    plant.clear_commands();
    hold_reset();
    for (int p = 0; p < NUM_PORTS; p++) begin
      expect_code[p].delete();
      expect_block[p].delete();
      expect_start[p].delete();
      training_at[p].delete();
      trace[p].delete();
    end
  endfunction

  function void finish();
    reconcile();
    env.check(!plant.follow_model, "stimulus", "the AFE took the model's commands, not the engine's");
    $display("loops: %0d commands made by the model (%0d phase, %0d gain), %0d taken and matched",
             commands_expected, phase_commands, gain_commands, commands_matched);
  endfunction

  // Helpers for the tests

  function int phase_position(int port, int index);
    return int'(16'(trace[port][index].status[2]));
  endfunction

  function int live_gain(int port, int index);
    return trace[port][index].status[0];
  endfunction

  function real error_db(int port, int first, int last);
    real sum;
    int  count;
    sum   = 0.0;
    count = 0;
    for (int b = first; b <= last && b < trace[port].size(); b++) begin
      if (trace[port][b].dropped) continue;
      sum += trace[port][b].error_power;
      count += 8;
    end
    return (count == 0 || sum <= 0.0) ? 0.0 : 10.0 * $log10(sum / real'(count) / 65536.0);
  endfunction

  // Echo over residual echo, both after compensation, over a range of blocks
  function real echo_reduction_db(int port, int first, int last);
    real echo;
    real residual;
    echo = 0.0;
    residual = 0.0;
    for (int b = first; b <= last && b < trace[port].size(); b++) begin
      echo += trace[port][b].echo_power;
      residual += trace[port][b].residual_power;
    end
    return (echo <= 0.0 || residual <= 0.0) ? 0.0 : 10.0 * $log10(echo / residual);
  endfunction

  // Residual echo power in LSB^2, of the echo alone or with the rounding of the bus and compensated samples
  function real residual_db(int port, int first, int last, bit with_rounding = 0);
    real residual;
    int  count;
    residual = 0.0;
    count = 0;
    for (int b = first; b <= last && b < trace[port].size(); b++) begin
      if (trace[port][b].dropped) continue;
      residual += with_rounding ? trace[port][b].sample_residual_power : trace[port][b].residual_power;
      count += 8;
    end
    return (count == 0 || residual <= 0.0) ? -999.0 : 10.0 * $log10(residual / real'(count));
  endfunction

  function int commands_taken(int port, int code_mask, int from_symbol = 0);
    int count;
    count = 0;
    foreach (plant.cmd_taken[port][i])
    if ((plant.cmd_taken[port][i].code & code_mask) != 0 && plant.cmd_taken[port][i].symbol >= from_symbol)
      count++;
    return count;
  endfunction

endclass
