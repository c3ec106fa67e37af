// Per-port plant of the behavioral AFE and the record of every symbol sent
class cec_tb_plant;

  localparam int HIST = 128;
  localparam int MAX_LOOPS = 8;
  localparam int ECHO_TAPS = 80;
  localparam int FAREND_TAPS = 16;

  // Loop responses
  int loop_count = 0;
  real echo_path[MAX_LOOPS][ECHO_TAPS];
  real farend_path[MAX_LOOPS][FAREND_TAPS];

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

  // Record by port and symbol index, cycle is the edge that samples the strobe
  int rx_log[NUM_PORTS][$];
  int tx_log[NUM_PORTS][$];
  longint cycle_log[NUM_PORTS][$];

  // Echo part of each receive sample in LSBs, before noise and rounding
  real echo_now[NUM_PORTS];
  real echo_log[NUM_PORTS][$];

  int commands_seen = 0;

  function new(int unsigned seed);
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
      rng[p] = seed_mix(seed, 100 + p);
      for (int i = 0; i < HIST; i++) tx_hist[p][i] = 0;
      for (int i = 0; i < FAREND_TAPS; i++) farend_hist[p][i] = 0;
    end
  endfunction

  function int unsigned next_random(int port);
    rng[port] = xorshift(rng[port]);
    return rng[port];
  endfunction

  // Loop files: comment lines, then "echo N" and "farend N" each followed by N values
  function bit load_loop(string path);
    int fd;
    int count;
    int code;
    string line;
    string key;
    real value;
    int index;
    if (loop_count == MAX_LOOPS) return 0;
    fd = $fopen(path, "r");
    if (fd == 0) return 0;
    index = loop_count;
    for (int i = 0; i < ECHO_TAPS; i++) echo_path[index][i] = 0.0;
    for (int i = 0; i < FAREND_TAPS; i++) farend_path[index][i] = 0.0;
    while (!$feof(
        fd
    )) begin
      code = $fgets(line, fd);
      if (code <= 0) break;
      if (line.len() == 0 || line[0] == "#") continue;
      code = $sscanf(line, "%s %d", key, count);
      if (code != 2) continue;
      if (key == "echo" || key == "farend") begin
        for (int i = 0; i < count; i++) begin
          code = $fgets(line, fd);
          code = $sscanf(line, "%f", value);
          if (code != 1) begin
            $fclose(fd);
            return 0;
          end
          if (key == "echo" && i < ECHO_TAPS) echo_path[index][i] = value;
          if (key == "farend" && i < FAREND_TAPS) farend_path[index][i] = value;
        end
      end
    end
    $fclose(fd);
    loop_count++;
    return 1;
  endfunction

  // Port control
  function void port_setup(int port, int loop_id, bit farend, real noise, real gain_value);
    loop_of[port] = loop_id;
    farend_on[port] = farend;
    noise_lsb[port] = noise;
    gain[port] = gain_value;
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

  // The new period applies from symbol at_symbol on
  function void port_period(int port, int period_value, int at_symbol);
    period_next[port] = period_value;
    period_at[port]   = at_symbol;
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

  // Transmit levels are scaled to a unit peak, so a loop's echo stays below full scale for every PAM order
  function void make_symbol(int port, output int rx, output int tx);
    int  levels;
    int  n;
    int  loop_id;
    real acc;
    real value;
    levels = 4 << pam[port];
    n = sent[port];
    loop_id = loop_of[port];
    tx = 2 * int'(next_random(port) % levels) - (levels - 1);
    tx_hist[port][n%HIST] = tx;

    acc = 0.0;
    for (int i = 0; i < ECHO_TAPS; i++) begin
      if (n - i >= 0) acc += echo_path[loop_id][i] * real'(tx_hist[port][(n-i)%HIST]);
    end
    echo_now[port] = gain[port] * acc / real'(levels - 1) * 32768.0;
    if (farend_on[port]) begin
      for (int i = FAREND_TAPS - 1; i > 0; i--) farend_hist[port][i] = farend_hist[port][i-1];
      farend_hist[port][0] = 2 * int'(next_random(port) % levels) - (levels - 1);
      for (int i = 0; i < FAREND_TAPS; i++)
      acc += farend_path[loop_id][i] * real'(farend_hist[port][i]);
    end
    acc   = acc / real'(levels - 1);
    value = (gain[port] * acc + noise_sample(port)) * 32768.0;

    if (value > 32767.0) rx = 32767;
    else if (value < -32768.0) rx = -32768;
    else rx = int'(value);
    if (clip_left[port] > 0) begin
      rx = (n % 2 == 0) ? 32767 : -32768;
      clip_left[port]--;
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
      if (period_at[port] == sent[port] + 1) begin
        base16[port] = due16(port) + longint'(period_next[port]);
        base_sym[port] = sent[port] + 1;
        period[port] = period_next[port];
        period_at[port] = -1;
      end
      sent[port]++;
    end
  endfunction

endclass
