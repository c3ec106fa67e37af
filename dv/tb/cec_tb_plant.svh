// Per-port plant of the behavioral AFE and the record of every symbol sent
class cec_tb_plant;

  localparam int HIST = 128;
  localparam int MAX_LOOPS = 8;
  localparam int ECHO_TAPS = 80;
  localparam int FAREND_TAPS = 16;
  localparam int PHASES = 64;
  localparam int ECHO_FINE = PHASES * (ECHO_TAPS + 2) + 1;
  localparam int FAREND_FINE = PHASES * (FAREND_TAPS + 2) + 1;
  localparam int GAIN_MIN = -8;
  localparam int GAIN_MAX = 7;

  // Loop responses, at the symbol rate and at PHASES phases per symbol from one symbol before tap 0
  int loop_count = 0;
  real echo_path[MAX_LOOPS][ECHO_TAPS];
  real farend_path[MAX_LOOPS][FAREND_TAPS];
  real echo_fine[MAX_LOOPS][ECHO_FINE];
  real farend_fine[MAX_LOOPS][FAREND_FINE];

  // Per-port plant
  bit running[NUM_PORTS];
  int period[NUM_PORTS];
  int pam[NUM_PORTS];
  longint base16[NUM_PORTS];
  int base_sym[NUM_PORTS];
  int sent[NUM_PORTS];
  int period_next[NUM_PORTS];
  int period_at[NUM_PORTS];
  int loop_of[NUM_PORTS];
  bit farend_on[NUM_PORTS];
  real noise_lsb[NUM_PORTS];
  real gain[NUM_PORTS];
  int clip_left[NUM_PORTS];
  int tx_hist[NUM_PORTS][HIST];
  int farend_hist[NUM_PORTS][FAREND_TAPS];
  int unsigned rng[NUM_PORTS];
  int unsigned seed;

  // AFE sampling phase in 1/PHASES symbol and AFE gain position in 2^(1/4) steps
  int phase[NUM_PORTS];
  int afe_gain[NUM_PORTS];
  int range_errors = 0;

  // Record by port and symbol index, cycle is the edge that samples the strobe
  int rx_log[NUM_PORTS][$];
  int tx_log[NUM_PORTS][$];
  longint cycle_log[NUM_PORTS][$];

  // Echo part and the rest (far end and noise) of each receive sample in LSBs, before rounding
  real echo_now[NUM_PORTS];
  real other_now[NUM_PORTS];
  real echo_log[NUM_PORTS][$];
  real other_log[NUM_PORTS][$];
  int afe_gain_log[NUM_PORTS][$];
  int phase_log[NUM_PORTS][$];

  // Own transmitter, far-end level, and the far-end symbol sent with each receive sample
  bit tx_silent[NUM_PORTS];
  real farend_level[NUM_PORTS];
  int farend_now[NUM_PORTS];
  int farend_log[NUM_PORTS][$];

  // One step of the sampling phase and the far-end level, taken with symbol step_at
  int step_at[NUM_PORTS];
  int step_phase[NUM_PORTS];
  real step_level[NUM_PORTS];

  // Own transmitter and far end switched with symbol switch_at
  int switch_at[NUM_PORTS];
  bit switch_tx_silent[NUM_PORTS];
  bit switch_farend[NUM_PORTS];

  // Command lines in every cycle they are not idle, and the commands the AFE took
  typedef struct {
    longint cycle;
    bit valid;
    int code;
    int symbol;
  } cmd_event_t;
  cmd_event_t cmd_driven[NUM_PORTS][$];
  cmd_event_t cmd_taken [NUM_PORTS][$];

  // With follow_model set (+afe_from_model) the AFE ignores the command lines and takes the model's
  // commands with their symbols instead. It runs a loop test's stimulus against the model alone.
  bit follow_model = 0;
  int model_code[NUM_PORTS][int];

  function new(int unsigned seed_value);
    seed = seed_value;
    for (int p = 0; p < NUM_PORTS; p++) begin
      running[p] = 0;
      period[p] = 1536;
      pam[p] = 2;
      sent[p] = 0;
      period_at[p] = -1;
      loop_of[p] = 0;
      farend_on[p] = 0;
      noise_lsb[p] = 0.0;
      gain[p] = 1.0;
      clip_left[p] = 0;
      phase[p] = 0;
      afe_gain[p] = 0;
      tx_silent[p] = 0;
      farend_level[p] = 1.0;
      farend_now[p] = 0;
      step_at[p] = -1;
      switch_at[p] = -1;
      rng[p] = seed_mix(seed, 100 + p);
      for (int i = 0; i < HIST; i++) tx_hist[p][i] = 0;
      for (int i = 0; i < FAREND_TAPS; i++) farend_hist[p][i] = 0;
    end
  endfunction

  function int unsigned next_random(int port);
    rng[port] = xorshift(rng[port]);
    return rng[port];
  endfunction

  // Loop files: comment lines, then sections "echo", "farend", "echo_fine" and "farend_fine", each a
  // name and a count followed by that many values, one a line
  function bit load_loop(string path);
    int fd;
    int count;
    int code;
    string line;
    string key;
    real value;
    int index;
    int found;
    if (loop_count == MAX_LOOPS) return 0;
    fd = $fopen(path, "r");
    if (fd == 0) return 0;
    index = loop_count;
    found = 0;
    while (!$feof(
        fd
    )) begin
      code = $fgets(line, fd);
      if (code <= 0) break;
      if (line.len() == 0 || line[0] == "#") continue;
      code = $sscanf(line, "%s %d", key, count);
      if (code != 2) continue;
      if (key == "phases" && count != PHASES) break;
      if ((key == "echo" && count != ECHO_TAPS) || (key == "farend" && count != FAREND_TAPS) ||
          (key == "echo_fine" && count != ECHO_FINE) || (key == "farend_fine" && count != FAREND_FINE))
        break;
      if (key != "echo" && key != "farend" && key != "echo_fine" && key != "farend_fine") continue;
      for (int i = 0; i < count; i++) begin
        code = $fgets(line, fd);
        code = $sscanf(line, "%f", value);
        if (code != 1) begin
          $fclose(fd);
          return 0;
        end
        case (key)
          "echo": echo_path[index][i] = value;
          "farend": farend_path[index][i] = value;
          "echo_fine": echo_fine[index][i] = value;
          default: farend_fine[index][i] = value;
        endcase
      end
      found++;
    end
    $fclose(fd);
    if (found != 4) return 0;

    // Phase 0 of the fine tables is the symbol-rate response
    for (int i = 0; i < ECHO_TAPS; i++)
    if (echo_fine[index][PHASES*(i+1)] != echo_path[index][i]) return 0;
    for (int i = 0; i < FAREND_TAPS; i++)
    if (farend_fine[index][PHASES*(i+1)] != farend_path[index][i]) return 0;
    loop_count++;
    return 1;
  endfunction

  // Responses at a sampling phase, in 1/PHASES symbol, later for a positive phase
  function real echo_at(int loop_id, int tap, int at_phase);
    return echo_fine[loop_id][PHASES*(tap+1)+at_phase];
  endfunction

  function real farend_at(int loop_id, int tap, int at_phase);
    return farend_fine[loop_id][PHASES*(tap+1)+at_phase];
  endfunction

  // Port control
  function void port_setup(int port, int loop_id, bit farend, real noise, real gain_value);
    loop_of[port] = loop_id;
    farend_on[port] = farend;
    noise_lsb[port] = noise;
    gain[port] = gain_value;
  endfunction

  // Start offset of the sampling phase; the AFE gain returns to its reset position
  function void port_phase(int port, int start_phase);
    phase[port] = start_phase;
    afe_gain[port] = 0;
  endfunction

  // Restarts a port's random streams and line, so that a later run repeats its input
  function void port_reseed(int port, int unsigned stream);
    rng[port] = seed_mix(seed, stream);
    for (int i = 0; i < HIST; i++) tx_hist[port][i] = 0;
    for (int i = 0; i < FAREND_TAPS; i++) farend_hist[port][i] = 0;
  endfunction

  function void port_start(int port, int period_value, int pam_code, longint now);
    running[port] = 1;
    period[port] = period_value;
    pam[port] = pam_code;
    base16[port] = (now + 2) * 16;
    base_sym[port] = sent[port];
    period_at[port] = -1;
  endfunction

  function void port_stop(int port);
    running[port] = 0;
  endfunction

  // The new period applies from symbol at_symbol on. A change from the next symbol, made between two
  // symbols, takes effect at once, one new period after the due time of the last symbol sent.
  function void port_period(int port, int period_value, int at_symbol);
    if (at_symbol == sent[port]) begin
      base16[port] = due16(port) - longint'(period[port]) + longint'(period_value);
      base_sym[port] = sent[port];
      period[port] = period_value;
      period_at[port] = -1;
      return;
    end
    period_next[port] = period_value;
    period_at[port]   = at_symbol;
  endfunction

  // Steps the sampling phase by phase_steps and scales the far-end signal by level from symbol at_symbol on
  function void port_step(int port, int at_symbol, int phase_steps, real level);
    step_at[port] = at_symbol;
    step_phase[port] = phase_steps;
    step_level[port] = level;
  endfunction

  // From symbol at_symbol on, the own transmitter is silent or not and the far end is on or off
  function void port_switch(int port, int at_symbol, bit silent, bit farend);
    switch_at[port] = at_symbol;
    switch_tx_silent[port] = silent;
    switch_farend[port] = farend;
  endfunction

  // Far-end signal rms in receive LSBs at the AFE's reset gain and phase 0
  function real farend_rms(int port);
    real sum;
    int levels;
    levels = 4 << pam[port];
    sum = 0.0;
    for (int i = 0; i < FAREND_TAPS; i++)
      sum += farend_path[loop_of[port]][i] * farend_path[loop_of[port]][i];
    return gain[port] * farend_level[port] * $sqrt(sum * real'(levels * levels - 1) / 3.0) /
        real'(levels - 1) * 32768.0;
  endfunction

  function void port_clip(int port, int count);
    clip_left[port] = count;
  endfunction

  function void stop_all();
    for (int p = 0; p < NUM_PORTS; p++) running[p] = 0;
  endfunction

  function longint due16(int port);
    return base16[port] + (longint'(sent[port]) - longint'(base_sym[port])) * longint'(period[port]);
  endfunction

  function real noise_sample(int port);
    real sum;
    sum = 0.0;
    for (int i = 0; i < 4; i++) sum += (real'(next_random(port) % 65536) / 32768.0) - 1.0;
    return sum * noise_lsb[port] / 1.1547 / 32768.0;
  endfunction

  // Transmit levels are scaled to a unit peak, so a loop's echo stays below full scale for every PAM order.
  // The AFE gain scales the line signal and its noise.
  function void make_symbol(int port, output int rx, output int tx);
    int  levels;
    int  n;
    int  loop_id;
    int  at_phase;
    real afe;
    real acc;
    real value;
    levels = 4 << pam[port];
    n = sent[port];
    loop_id = loop_of[port];
    if (n == step_at[port]) begin
      phase[port] += step_phase[port];
      farend_level[port] *= step_level[port];
      step_at[port] = -1;
    end
    if (n == switch_at[port]) begin
      tx_silent[port] = switch_tx_silent[port];
      farend_on[port] = switch_farend[port];
      switch_at[port] = -1;
    end
    tx = 2 * int'(next_random(port) % levels) - (levels - 1);
    if (tx_silent[port]) tx = 0;
    tx_hist[port][n%HIST] = tx;
    at_phase = phase[port];
    afe = $pow(2.0, real'(afe_gain[port]) / 4.0);

    acc = 0.0;
    for (int i = 0; i < ECHO_TAPS; i++) begin
      if (n - i >= 0) acc += echo_at(loop_id, i, at_phase) * real'(tx_hist[port][(n-i)%HIST]);
    end
    echo_now[port] = afe * gain[port] * acc / real'(levels - 1) * 32768.0;
    if (farend_on[port]) begin
      for (int i = FAREND_TAPS - 1; i > 0; i--) farend_hist[port][i] = farend_hist[port][i-1];
      farend_hist[port][0] = 2 * int'(next_random(port) % levels) - (levels - 1);
      for (int i = 0; i < FAREND_TAPS; i++)
      acc += farend_level[port] * farend_at(loop_id, i, at_phase) * real'(farend_hist[port][i]);
    end
    farend_now[port] = farend_on[port] ? farend_hist[port][0] : 0;
    acc   = acc / real'(levels - 1);
    value = afe * (gain[port] * acc + noise_sample(port)) * 32768.0;
    other_now[port] = value - echo_now[port];

    if (value > 32767.0) rx = 32767;
    else if (value < -32768.0) rx = -32768;
    else rx = int'(value);
    if (clip_left[port] > 0) begin
      rx = (n % 2 == 0) ? 32767 : -32768;
      clip_left[port]--;
    end
  endfunction

  // Command lines seen in the slot sampled at edge now. The AFE takes a command only with a strobe and
  // applies it from the port's next symbol.
  function void command(longint now, bit valid, int phase_code, int gain_code);
    cmd_event_t item;
    int port;
    port = int'(now % longint'(NUM_PORTS));
    item.cycle = now;
    item.valid = valid;
    item.code = phase_code | (gain_code << 2);
    item.symbol = -1;
    cmd_driven[port].push_back(item);
    if (follow_model || !valid || cycle_log[port].size() == 0 ||
        cycle_log[port][cycle_log[port].size()-1] != now)
      return;
    item.symbol = sent[port] - 1;
    take(port, item);
  endfunction

  function void take(int port, cmd_event_t item);
    cmd_taken[port].push_back(item);
    if (item.code[1:0] == 1) phase[port]++;
    if (item.code[1:0] == 3) phase[port]--;
    if (item.code[3:2] == 1) afe_gain[port]++;
    if (item.code[3:2] == 3) afe_gain[port]--;
    if (phase[port] < -PHASES || phase[port] > PHASES || afe_gain[port] < GAIN_MIN || afe_gain[port] > GAIN_MAX)
    begin
      range_errors++;
      phase[port] = (phase[port] < -PHASES) ? -PHASES : (phase[port] > PHASES) ? PHASES : phase[port];
      afe_gain[port] = (afe_gain[port] < GAIN_MIN) ? GAIN_MIN :
          (afe_gain[port] > GAIN_MAX) ? GAIN_MAX : afe_gain[port];
    end
  endfunction

  function void clear_commands();
    for (int p = 0; p < NUM_PORTS; p++) begin
      cmd_driven[p].delete();
      cmd_taken[p].delete();
      model_code[p].delete();
    end
  endfunction

  // One bus cycle: the slot sampled at edge now + 1 belongs to port (now + 1) mod 48
  function void step(longint now, output bit frame, output bit strobe, output int rx,
                     output int tx);
    int port;
    port = int'((now + 1) % longint'(NUM_PORTS));
    frame = (port == 0);
    strobe = 0;
    rx = 0;
    tx = 0;
    if (running[port] && (now + 1) * 16 >= due16(port)) begin
      make_symbol(port, rx, tx);
      strobe = 1;
      rx_log[port].push_back(rx);
      tx_log[port].push_back(tx);
      cycle_log[port].push_back(now + 1);
      echo_log[port].push_back(echo_now[port]);
      other_log[port].push_back(other_now[port]);
      afe_gain_log[port].push_back(afe_gain[port]);
      phase_log[port].push_back(phase[port]);
      farend_log[port].push_back(farend_now[port]);
      if (period_at[port] == sent[port] + 1) begin
        base16[port] = due16(port) + longint'(period_next[port]);
        base_sym[port] = sent[port] + 1;
        period[port] = period_next[port];
        period_at[port] = -1;
      end
      sent[port]++;
      if (follow_model && model_code[port].exists(sent[port] - 1)) begin
        cmd_event_t item;
        item.cycle = now + 1;
        item.valid = 1;
        item.code = model_code[port][sent[port]-1];
        item.symbol = sent[port] - 1;
        take(port, item);
      end
    end
  endfunction

endclass
