// Bring-up, long data-mode and step tests on the plant's loops, included in the body of cec_tb_tests

  localparam int BRINGUP_MAX = 4;
  localparam int STAGE_LEVEL = 0;
  localparam int STAGE_EQUALIZER = 1;
  localparam int STAGE_TRAIN = 2;
  localparam int STAGE_DATA = 3;

  // Figures of Datapath, "Bring-up" and "Data-mode figures"
  localparam int REFERENCE_TAP = 3;
  localparam int ECHO_TAPS = 104;
  localparam real ECHO_TARGET_DB = 60.0;
  localparam real NOISE_BELOW_ECHO_DB = 70.0;
  localparam int TRAIN_SYMBOLS = 60_000;
  localparam int TRAIN_RES_AVG = 6;
  localparam int PHASE_MEAN_BLOCKS = 256;
  localparam int COMMAND_SPACING = 500;
  localparam int STEP_PHASE_BLOCKS = 1024;
  localparam int STEP_PHASE_MSE_BLOCKS = 2816;
  localparam int STEP_LEVEL_MSE_BLOCKS = 1536;
  localparam real STEP_RETURN_DB = 1.0;
  localparam real RESIDUAL_ECHO_MIN_DB = 40.0;
  localparam real EQUALIZER_RESIDUAL_G05 = 3.0e-4;

  // Steps and time-outs of Interface, "Bring-up"
  localparam int LEVEL_RAW_HIGH = 11;
  localparam int LEVEL_QUIET_BLOCKS = 256;
  localparam int LEVEL_TIMEOUT_BLOCKS = 1024;
  localparam int CONV_RUN_BLOCKS = 256;
  localparam int EQUALIZER_TIMEOUT_BLOCKS = 16384;
  localparam real TRAIN_MARGIN_DB = 3.0;
  localparam int TRAIN_READS = 16;
  localparam int TRAIN_TIMEOUT_BLOCKS = 15000;

  // Cursor rule of Interface, "Bring-up", and the clamp of g
  localparam int UNIT_CURSOR = 1 << 22;
  localparam int LARGE_CURSOR = (1 << 23) - 1;
  localparam real CURSOR_ESTIMATE_LIMIT = 65536.0;
  localparam int GAIN_CLAMP = (1 << `CEC_GAIN_W) - 1;

  // Our own figures, where the specification gives none
  localparam real MSE_MARGIN_DB = 3.0;
  localparam real MSE_DRIFT_DB = 1.0;
  localparam int DRIFT_WINDOW = 4096;
  localparam int MSE_WINDOW = 256;

  // Ports under bring-up, numbered from 0
  int bring_loop[BRINGUP_MAX];
  int bring_delay[BRINGUP_MAX];
  int bring_phase_end[BRINGUP_MAX];
  cec_cfg_t bring_cfg[BRINGUP_MAX];
  int bring_stage_block[BRINGUP_MAX][4];
  int bring_live_gain[BRINGUP_MAX];
  int bring_phase_start[BRINGUP_MAX];
  int bring_afe_steps[BRINGUP_MAX];
  int bring_cursor[BRINGUP_MAX];
  real bring_loss_db[BRINGUP_MAX];
  bit bring_level_sat[BRINGUP_MAX];
  bit bring_failed[BRINGUP_MAX];

  // Where each port is in the bring-up, as software tracks it
  int bring_step[BRINGUP_MAX];
  longint bring_step_cycle[BRINGUP_MAX];
  int bring_gain_count[BRINGUP_MAX];
  longint bring_quiet_cycle[BRINGUP_MAX];
  int bring_reads[BRINGUP_MAX];

  localparam int LOOP_MEDIUM = 2;
  localparam int LOOP_SIX_KM = 4;

  // Minimum lengths of steps 1 and 2, which only the full runs set, and data-mode block counts, shorter
  // than the specification's by default to keep the tests of make test short
  int equalizer_blocks = 0;
  int train_blocks = 0;
  int data_blocks = 1024;
  int converge_blocks = 256;
  int step_window = 512;
  bit full_length = 0;

  // Steps 1 and 2 end on their conditions, and only the twin ports of clipdata, which must change step in the
  // same block, run them for fixed lengths
  function void bring_counts(int short_equalizer = 0, int short_train = 0);
    full_length = $test$plusargs("full");
    equalizer_blocks = full_length ? 8192 : short_equalizer;
    train_blocks = full_length ? TRAIN_SYMBOLS / 8 : short_train;
    if (full_length) step_window = 4096;
    void'($value$plusargs("equalizer_blocks=%d", equalizer_blocks));
    void'($value$plusargs("train_blocks=%d", train_blocks));
    void'($value$plusargs("data_blocks=%d", data_blocks));
    void'($value$plusargs("converge_blocks=%d", converge_blocks));
    void'($value$plusargs("step_window=%d", step_window));
  endfunction

  // With +afe_from_model the engine's status words do not follow the model, so the steps take the model's
  function bit [31:0] model_status(int port, int offset);
    int status[5];
    if (offset >= 'h14) return 32'(cec_model_mon_status(port, offset));
    cec_model_loop_status(port, status);
    return 32'(status[offset/4]);
  endfunction

  function int round_log2(real value);
    return int'($floor($ln(value) / $ln(2.0) + 0.5));
  endfunction

  function int clamp_shift(int value);
    return (value < 0) ? 0 : (value > 31) ? 31 : value;
  endfunction

  // Register settings of the three steps
  // AGC step of Interface, "Bring-up": the smallest shift with GAIN 2^Sa at least 2^(P+18)
  function int agc_shift(int pam, int gain);
    int shift;
    shift = 0;
    while (shift < 31 && (longint'(gain) << shift) < (longint'(1) << (pam + 18))) shift++;
    return shift;
  endfunction

  // The far-end power at the AFE includes the gain steps of step 0
  function int equalizer_shift(int port, int gain, int nff);
    real rms;
    real power;
    rms = afe_level(port) * plant.farend_rms(port) / 32768.0;
    power = rms * rms;
    return clamp_shift(round_log2($pow(2.0, 9.0) * 16.0 * power * real'(gain) * real'(nff) / 256.0));
  endfunction

  function real afe_level(int port);
    return $pow(2.0, real'(plant.afe_gain[port]) / 4.0);
  endfunction

  function int feedback_shift(int pam);
    return 4 + 2 * pam;
  endfunction

  // Largest F of Datapath, "Data-mode figures" on each test loop (300 m, 2 km, 1,200 m, 3.5 km, 6 km), for a port
  // brought up through step 0
  function real loop_residual(int loop_id);
    case (loop_id)
      0: return 3.0e-4;
      1: return 3.5e-3;
      2: return 2.9e-4;
      3: return 9.4e-4;
      default: return 7.9e-4;
    endcase
  endfunction

  function real mse_formula(int port, int pam);
    int levels;
    levels = 4 << pam;
    return 67108864.0 * real'(levels * levels - 1) / 3.0 * (2.5 * $pow(10.0, -farend_snr_db(port) / 10.0) +
                                                          loop_residual(bring_loop[port]));
  endfunction

  // CONV threshold 1.5 to 4.5 dB above the formula
  function int conv_exponent(int port, int pam);
    return round_log2(mse_formula(port, pam)) + 1;
  endfunction

  // The plant's receive level of a port, lowered by bring_loss_db to give a quiet line
  function real receive_level(int port);
    return $pow(10.0, -bring_loss_db[port] / 20.0);
  endfunction

  // GAIN for the unit cursor, at the AFE gain that step 0 left
  function real gain_estimate(int port, int loop_id, int at_phase, int pam);
    return real'(ideal_gain(loop_id, at_phase, pam, receive_level(port))) / afe_level(port);
  endfunction

  function int reference_cursor(real estimate);
    return (estimate > CURSOR_ESTIMATE_LIMIT) ? LARGE_CURSOR : UNIT_CURSOR;
  endfunction

  function cec_cfg_t equalizer_cfg(int port, int period, int pam, int nfb, int base, real estimate);
    cec_cfg_t cfg;
    int ff_step;
    int gain;
    gain = int'(estimate * real'(UNIT_CURSOR) / real'(reference_cursor(estimate)));
    cfg = make_cfg(period, ECHO_TAPS, 24, nfb, base, 2, pam, 1, 1 << `CEC_FREEZE_EC);
    cfg.ref_tap = REFERENCE_TAP;
    cfg.hold = 1;
    ff_step = equalizer_shift(port, gain, cfg.nff);
    cfg.ff_start = ff_step;
    cfg.ff_final = ff_step;
    cfg.fb_start = feedback_shift(pam);
    cfg.fb_final = feedback_shift(pam);
    cfg.gear = 0;
    cfg.leak = 0;
    cfg.gain = gain;
    cfg.loop = loop_word(0, 31, agc_shift(pam, gain), 0, 0, 15, 0, 1, 0);
    cfg.mon = mon_word(4, 4, 0, CONV_RUN_BLOCKS, conv_exponent(port, pam));
    return cfg;
  endfunction

  // Step 0: data mode with every filter frozen and only the AFE gain loop on, which never steps up
  function cec_cfg_t level_cfg(cec_cfg_t from);
    cec_cfg_t cfg;
    cfg = from;
    cfg.freeze = (1 << `CEC_FREEZE_EC) | (1 << `CEC_FREEZE_FF) | (1 << `CEC_FREEZE_FB);
    cfg.loop = loop_word(0, 31, 0, 0, 0, LEVEL_RAW_HIGH, 0, 0, 1);
    cfg.mon = mon_word(4, 4, 0, 0, 0);
    return cfg;
  endfunction

  function cec_cfg_t train_cfg(cec_cfg_t from);
    cec_cfg_t cfg;
    cec_cfg_t reset_cfg;
    reset_cfg = cfg_reset_values();
    cfg = from;
    cfg.mode = 1;
    cfg.freeze = (1 << `CEC_FREEZE_FF) | (1 << `CEC_FREEZE_FB);
    cfg.ec_start = reset_cfg.ec_start;
    cfg.ec_final = reset_cfg.ec_final;
    cfg.gear = 1024;
    cfg.gain = 256;
    cfg.loop = loop_word(4 + 2 * from.pam, 31, agc_shift(from.pam, from.gain), 11, 0, 15, 1, 1, 0);
    cfg.mon = mon_word(4, TRAIN_RES_AVG, 0, 0, 0);
    return cfg;
  endfunction

  function cec_cfg_t data_cfg(cec_cfg_t from, int equalizer_step, int gain);
    cec_cfg_t cfg;
    int echo_step;
    cfg = from;
    echo_step = 7 + round_log2(real'(gain) / 256.0);
    cfg.mode = 2;
    cfg.freeze = 0;
    cfg.ec_start = echo_step;
    cfg.ec_final = echo_step;
    cfg.ff_start = equalizer_step + 4;
    cfg.ff_final = equalizer_step + 4;
    cfg.fb_start = feedback_shift(from.pam) + 4;
    cfg.fb_final = feedback_shift(from.pam) + 4;
    cfg.gear = 1024;
    cfg.gain = gain;
    cfg.mon = mon_word(4, 4, 0, 0, 0);
    return cfg;
  endfunction

  // Zero echo and feedback taps and the equalizer's cursor on the reference tap
  task load_reference_cursor(input cec_cfg_t cfg, input int cursor);
    int kind[8 * 43];
    region_kinds(cfg, kind);
    for (int i = 0; i < 8 * cfg_rows(cfg); i++) begin
      int value;
      value = 0;
      if ((kind[i] == 2 || kind[i] == 4) && 2 * (i / 8) + (i % 8) - 6 == cfg.ref_tap) value = cursor;
      pool_write(cfg.base + i, value);
    end
  endtask

  function real bring_noise(int loop_id, int pam);
    return echo_rms(loop_id, pam) * $pow(10.0, -NOISE_BELOW_ECHO_DB / 20.0);
  endfunction

  function real farend_snr_db(int port);
    return 20.0 * $log10(plant.farend_rms(port) / plant.noise_lsb[port]);
  endfunction

  // Echo as the canceller sees it through the equalizer, against the model's echo estimate. The taps are
  // read from the model after each block, which holds the words that filter the next one.
  bit bring_measure[NUM_PORTS];
  int ff_address[BRINGUP_MAX][48];
  real ff_taps[BRINGUP_MAX][48];
  real seen_echo[BRINGUP_MAX][$];
  real seen_residual[BRINGUP_MAX][$];

  function void ff_snapshot(int port);
    for (int i = 0; i < bring_cfg[port].nff; i++)
      ff_taps[port][i] = real'(int'($signed(24'(cec_model_pool_read(ff_address[port][i]))))) / 4194304.0;
  endfunction

  function void ff_locate(int port, cec_cfg_t cfg);
    int kind[8 * 43];
    region_kinds(cfg, kind);
    for (int i = 0; i < 8 * cfg_rows(cfg); i++)
      if (kind[i] == 2 || kind[i] == 4) ff_address[port][2*(i/8)+(i%8)-6] = cfg.base + i;
    seen_echo[port].delete();
    seen_residual[port].delete();
    ff_snapshot(port);
    bring_measure[port] = 1;
  endfunction

  function real echo_comp(int port, int symbol);
    int n;
    n = plant.afe_gain_log[port][symbol] - plant.afe_gain_log[port][sb_start[port]];
    return plant.echo_log[port][symbol] * real'(loops.comp_coef(n)) / 16384.0;
  endfunction

  function void bring_block(int port, int block, bit dropped);
    int z[8];
    int est[8];
    real echo;
    real residual;
    if (block == 0) begin
      seen_echo[port].delete();
      seen_residual[port].delete();
    end
    check(seen_echo[port].size() == block, "testbench", $sformatf("port %0d block %0d measured out of order",
          port, block));
    echo = 0.0;
    residual = 0.0;
    if (!dropped) begin
      cec_model_last_z(port, z, est);
      for (int s = 0; s < 8; s++) begin
        int  n;
        real seen;
        n = sb_start[port] + 8 * block + s;
        seen = 0.0;
        for (int i = 0; i < bring_cfg[port].nff; i++)
          if (n - i >= sb_start[port]) seen += ff_taps[port][i] * echo_comp(port, n - i);
        echo += seen * seen;
        residual += (seen - real'(est[s]) / 32.0) * (seen - real'(est[s]) / 32.0);
      end
    end
    seen_echo[port].push_back(echo);
    seen_residual[port].push_back(residual);
    ff_snapshot(port);
  endfunction

  function real bring_echo_db(int port, int first, int last);
    real echo;
    real residual;
    echo = 0.0;
    residual = 0.0;
    for (int b = first; b <= last && b < seen_echo[port].size(); b++) begin
      echo += seen_echo[port][b];
      residual += seen_residual[port][b];
    end
    return (echo <= 0.0 || residual <= 0.0) ? 0.0 : 10.0 * $log10(echo / residual);
  endfunction

  // Measurements over a block range of a port's trace

  function void decision_errors(int port, int first, int last, output int errors_seen, output int symbols);
    errors_seen = 0;
    symbols = 0;
    for (int b = first; b <= last && b < loops.trace[port].size(); b++) begin
      if (loops.trace[port][b].dropped) continue;
      for (int s = 0; s < 8; s++) begin
        int sym;
        sym = sb_start[port] + 8 * b + s - bring_delay[port];
        if (sym < 0) continue;
        symbols++;
        if (loops.trace[port][b].dec[s] != plant.farend_log[port][sym]) begin
          if (errors_seen < 3)
            $display("    port %0d block %0d symbol %0d: decision %0d, far-end symbol %0d", port, b, s,
                     loops.trace[port][b].dec[s], plant.farend_log[port][sym]);
          errors_seen++;
        end
      end
    end
  endfunction

  // MSE in units of 2^-26 level^2 from the soft values and decisions of the beats
  function real mse_value(int port, int first, int last);
    real sum;
    int  count;
    sum   = 0.0;
    count = 0;
    for (int b = first; b <= last && b < loops.trace[port].size(); b++) begin
      if (loops.trace[port][b].dropped) continue;
      sum += loops.trace[port][b].error_power;
      count += 8;
    end
    return (count == 0) ? 0.0 : sum / real'(count) / 65536.0 * 67108864.0;
  endfunction

  function real mse_db(int port, int first, int last);
    return to_db(mse_value(port, first, last) / 67108864.0);
  endfunction

  function real to_db(real value);
    return (value <= 0.0) ? -999.0 : 10.0 * $log10(value);
  endfunction

  task read_status_word(input int port, input int offset, output bit [31:0] word);
    apb_read(status_addr(port, offset), word);
    if (plant.follow_model) word = model_status(port, offset);
  endtask

  task apb_phase(input int port, output int position);
    bit [31:0] word;
    read_status_word(port, 'h08, word);
    position = int'($signed(word[15:0]));
  endtask

  task apb_echo_db(input int port, output real reduction, output bit [31:0] residual,
                   output bit [31:0] estimate);
    read_status_word(port, 'h18, residual);
    read_status_word(port, 'h1c, estimate);
    reduction = (residual == 0 || estimate == 0) ? 0.0 : 10.0 * $log10(real'(estimate) / real'(residual));
  endtask

  // Loop status words over APB against the model, once the port has stopped
  task loop_status_compare(input int port);
    int status[5];
    int words[5];
    cec_model_loop_status(port, status);
    read_loop_status(port, words);
    for (int w = 0; w < 5; w++)
      check(words[w] == status[w], "loop-status", $sformatf("port %0d status word %0d reads %08x, model %08x",
            port, w, words[w], status[w]));
    lock_status_compare(port, "at the end");
  endtask

  // g of the loop state after every traced block of a port stays off both ends of its clamp, with CLAMP clear.
  // The model's loop state stands for the engine's, which every output beat has matched.
  function void gain_range_blocks(int port, string when);
    int clamped;
    int first;
    int low;
    int high;
    clamped = 0;
    first = -1;
    low = GAIN_CLAMP;
    high = 0;
    foreach (loops.trace[port][b]) begin
      int g;
      g = loops.trace[port][b].status[0];
      if (g < low) low = g;
      if (g > high) high = g;
      if (g <= 1 || g >= GAIN_CLAMP || loops.trace[port][b].lock_status[`CEC_LOOP_LOCK_CLAMP]) begin
        if (first < 0) first = b;
        clamped++;
      end
    end
    $display("gain-range: port %0d %s: g %0d to %0d over %0d blocks, %.2f dB under the clamp", port, when, low,
             high, loops.trace[port].size(), 20.0 * $log10(real'(GAIN_CLAMP) / real'(max2(high, 1))));
    check(loops.trace[port].size() > 0 && clamped == 0, "gain-range", $sformatf(
          "port %0d %s: g at its clamp or CLAMP set in %0d of %0d blocks, first block %0d", port, when, clamped,
          loops.trace[port].size(), first));
  endfunction

  // The run's blocks, then LOCK_STATUS.CLAMP and PORT_STATUS.SAT over APB at the end. SAT is sticky and has
  // other causes, so a set SAT passes only with one of them in sight: step 0, a saturated beat or a sample
  // clamped by the compensation.
  task gain_range_check(input int port, input string name);
    bit [31:0] lock;
    bit [31:0] status;
    int saturated;
    int compensated;
    gain_range_blocks(port, name);
    saturated = 0;
    compensated = 0;
    foreach (loops.trace[port][b]) begin
      if (loops.trace[port][b].clamped) compensated++;
      for (int s = 0; s < 8; s++) if (loops.trace[port][b].seen_user[s][5]) saturated++;
    end
    apb_read(stat_reg(port, STAT_LOCK), lock);
    apb_read(port_reg(port, PREG_STATUS), status);
    $display("gain-range: port %0d %s: LOCK_STATUS %08x, SAT %0d at the end (set by step 0 %0d, %0d saturated beats, %0d blocks clamped by the compensation)",
             port, name, lock, status[`CEC_FLAG_SAT], bring_level_sat[port], saturated, compensated);
    check(!lock[`CEC_LOOP_LOCK_CLAMP], "gain-range", $sformatf("port %0d %s: LOCK_STATUS %08x at the end", port,
          name, lock));
    check(!status[`CEC_FLAG_SAT] || bring_level_sat[port] || saturated > 0 || compensated > 0, "gain-range",
          $sformatf("port %0d %s: SAT set with no cause but the AGC in sight", port, name));
  endtask

  // Commits a step of the sequence and switches the plant with the first block it applies to
  task bring_stage(input int index, input int stage, input cec_cfg_t cfg, input bit silent, input bit farend);
    int reason;
    int block;
    commit(index, cfg, reason);
    check(reason == REASON_NONE, "bringup", $sformatf("port %0d step %0d refused with %0d", index, stage, reason));
    block = sb_events_block(index);
    plant.port_switch(index, sb_epoch_start(index) + 8 * block, silent, farend);
    bring_stage_block[index][stage] = block;
    bring_cfg[index] = cfg;
    settle(index);
  endtask

  // Runs until every port below count has delivered blocks more blocks
  task run_stage(input int count, input int blocks);
    int base[BRINGUP_MAX];
    for (int p = 0; p < count; p++) base[p] = sb_blocks[p];
    for (int p = 0; p < count; p++)
      if (!bring_failed[p]) run_blocks(p, blocks - (sb_blocks[p] - base[p]), watchdog_limit);
  endtask

  // Step 0: data mode with both ends on, every filter frozen and the AFE gain loop stepping down
  task bring_level(input int index, input int loop_id, input int period, input int pam, input int nfb,
                   input int base, input int at_phase);
    cec_cfg_t cfg;
    real estimate;
    bring_loop[index] = loop_id;
    bring_delay[index] = farend_cursor(loop_id) + REFERENCE_TAP;
    bring_phase_start[index] = at_phase;
    bring_failed[index] = 0;
    plant.port_setup(index, loop_id, 1, bring_noise(loop_id, pam) * receive_level(index), receive_level(index));
    plant.port_phase(index, at_phase);
    plant.pam[index] = pam;
    plant.tx_silent[index] = 0;
    estimate = gain_estimate(index, loop_id, at_phase, pam);
    cfg = equalizer_cfg(index, period, pam, nfb, base, estimate);
    bring_cfg[index] = cfg;
    bring_cursor[index] = reference_cursor(estimate);
    load_reference_cursor(cfg, bring_cursor[index]);
    ff_locate(index, cfg);
    enable_port(index, level_cfg(cfg));
    bring_stage_block[index][STAGE_LEVEL] = 0;
  endtask

  // Step 1 straight from the enable, without the level step, for the twin ports of clipdata. Their 1,200 m
  // loop peaks below RAW_HIGH, so the level step would leave the AFE gain where it is.
  task bring_enable(input int index, input int loop_id, input int period, input int pam, input int nfb,
                    input int base, input int at_phase, input bit start_afe = 1);
    cec_cfg_t cfg;
    real estimate;
    bring_loop[index] = loop_id;
    bring_delay[index] = farend_cursor(loop_id) + REFERENCE_TAP;
    plant.port_setup(index, loop_id, 1, bring_noise(loop_id, pam) * receive_level(index), receive_level(index));
    plant.port_phase(index, at_phase);
    plant.pam[index] = pam;
    plant.tx_silent[index] = 1;
    estimate = gain_estimate(index, loop_id, at_phase, pam);
    cfg = equalizer_cfg(index, period, pam, nfb, base, estimate);
    bring_cfg[index] = cfg;
    bring_cursor[index] = reference_cursor(estimate);
    load_reference_cursor(cfg, bring_cursor[index]);
    ff_locate(index, cfg);
    enable_port(index, cfg, start_afe);
    bring_stage_block[index][STAGE_EQUALIZER] = 0;
    $display("[%0d] bringup: port %0d loop %0d PAM-%0d Nfb %0d at phase %0d, far-end SNR %.1f dB, GAIN %0d, ff step %0d, fb step %0d, AGC step %0d",
             vif.cycle, index, loop_id, 4 << pam, nfb, at_phase, farend_snr_db(index), cfg.gain, cfg.ff_start,
             cfg.fb_start, agc_shift(pam, cfg.gain));
  endtask

  function longint step_blocks(int port);
    return (vif.cycle - bring_step_cycle[port]) * 2 / longint'(bring_cfg[port].period);
  endfunction

  function void step_start(int port, int step);
    bring_step[port] = step;
    bring_step_cycle[port] = vif.cycle;
    bring_reads[port] = 0;
  endfunction

  // A step past its time-out marks the port failed and switches it off
  task step_timeout(input int port, input int limit, input string what);
    if (step_blocks(port) < limit) return;
    check(0, "bringup", $sformatf("port %0d step %0d ended by its time-out of %0d blocks: %s", port,
          bring_step[port], limit, what));
    bring_failed[port] = 1;
    disable_port(port);
    settle(port);
  endtask

  // Step 0 ends once AFE_GAIN's count of gain steps has stood still for LEVEL_QUIET_BLOCKS block periods
  task level_poll(input int port);
    bit [31:0] word;
    read_status_word(port, 'h04, word);
    if (int'(word[31:16]) != bring_gain_count[port]) begin
      bring_gain_count[port] = int'(word[31:16]);
      bring_quiet_cycle[port] = vif.cycle;
    end else if ((vif.cycle - bring_quiet_cycle[port]) * 2 >= longint'(LEVEL_QUIET_BLOCKS) * bring_cfg[port].period)
    begin
      bring_afe_steps[port] = int'($signed(word[3:0]));
      level_done(port);
    end else step_timeout(port, LEVEL_TIMEOUT_BLOCKS, $sformatf("%0d gain steps and still stepping",
                          bring_gain_count[port]));
  endtask

  // Stop, then step 1: data mode, own transmitter silent, far end on, the equalizer learning with the loops
  // off. The enable makes the AFE's new gain the compensation's reference.
  task level_done(input int index);
    cec_cfg_t cfg;
    real estimate;
    int cursor;
    int peak;
    int since;
    longint blocks;
    blocks = step_blocks(index);
    since = 0;
    foreach (loops.trace[index][b]) if (loops.trace[index][b].code[3:2] != 0) since = b + 1;
    peak = 0;
    for (int n = max2(sb_epoch_start(index), plant.rx_log[index].size() - 8 * LEVEL_QUIET_BLOCKS);
         n < plant.rx_log[index].size(); n++)
      peak = max2(peak, (plant.rx_log[index][n] < 0) ? -plant.rx_log[index][n] : plant.rx_log[index][n]);

    // Mode off just after a block start, so that no block starts while the commit is evaluated
    wait_block_start(index);
    disable_port(index);
    settle(index);
    check(bring_afe_steps[index] == plant.afe_gain[index], "bringup", $sformatf(
          "port %0d step 0: AFE_GAIN reads %0d steps, the AFE took %0d", index, bring_afe_steps[index],
          plant.afe_gain[index]));
    check(bring_afe_steps[index] > -8, "bringup", $sformatf(
          "port %0d step 0 ended at the AFE gain limit, so it may still clip", index));
    $display("[%0d] bringup: port %0d level set after %0d blocks, AFE gain %0d steps, last gain step before block %0d of %0d, peak %0d in the last %0d blocks",
             vif.cycle, index, blocks, bring_afe_steps[index], since, loops.trace[index].size(), peak,
             LEVEL_QUIET_BLOCKS);

    gain_range_blocks(index, "step 0");
    bring_level_sat[index] = cec_model_flags(index) >> `CEC_FLAG_SAT & 1;

    // A port whose AFE gain ended at n = -8 has failed and stays off
    if (bring_afe_steps[index] <= -8) begin
      bring_failed[index] = 1;
      return;
    end

    // Step 0 froze every tap, so the region still holds the cursor of the enable and is rewritten only when
    // the AFE steps of step 0 have moved the estimate across the cursor rule's limit
    plant.tx_silent[index] = 1;
    estimate = gain_estimate(index, bring_loop[index], bring_phase_start[index], bring_cfg[index].pam);
    cursor = reference_cursor(estimate);
    cfg = equalizer_cfg(index, bring_cfg[index].period, bring_cfg[index].pam, bring_cfg[index].nfb,
                        bring_cfg[index].base, estimate);
    if (cursor != bring_cursor[index]) load_reference_cursor(cfg, cursor);
    bring_cursor[index] = cursor;
    bring_cfg[index] = cfg;
    enable_port(index, cfg);
    bring_stage_block[index][STAGE_EQUALIZER] = 0;
    step_start(index, STAGE_EQUALIZER);
    $display("[%0d] bringup: port %0d loop %0d PAM-%0d Nfb %0d at phase %0d, far-end SNR %.1f dB, estimate %.0f, cursor %0d, GAIN %0d, ff step %0d, fb step %0d, AGC step %0d, CONV below 2^%0d (formula %.0f)",
             vif.cycle, index, bring_loop[index], 4 << cfg.pam, cfg.nfb, bring_phase_start[index],
             farend_snr_db(index), estimate, cursor, cfg.gain, cfg.ff_start, cfg.fb_start,
             agc_shift(cfg.pam, cfg.gain), conv_exponent(index, cfg.pam), mse_formula(index, cfg.pam));
  endtask

  // Step 1 ends once the count of the CONV word has reached CONV_BLOCKS, and in the full runs not before
  // equalizer_blocks blocks. The count rather than the sticky CONV flag is read, because the flag may have
  // been set long before a minimum length ends.
  task equalizer_poll(input int port);
    bit [31:0] word;
    read_status_word(port, 'h20, word);
    if (int'(word[27:16]) >= CONV_RUN_BLOCKS && step_blocks(port) >= equalizer_blocks) begin
      bring_phase_end[port] = loops.phase_position(port, loops.trace[port].size() - 1);
      $display("[%0d] bringup: port %0d equalizer learned after %0d blocks, MSE %.2f dB over the last %0d blocks, PHASE_POS %0d",
               vif.cycle, port, step_blocks(port), mse_db(port, loops.trace[port].size() - MSE_WINDOW,
               loops.trace[port].size() - 1), MSE_WINDOW, bring_phase_end[port]);

      // Echo training with the far end silent
      bring_stage(port, STAGE_TRAIN, train_cfg(bring_cfg[port]), 0, 0);
      step_start(port, STAGE_TRAIN);
    end else step_timeout(port, EQUALIZER_TIMEOUT_BLOCKS, $sformatf("CONV count %0d", word[27:16]));
  endtask

  // Step 2 ends once TRAIN_READS reads in a row, one a block period, show the echo reduction with its
  // margin, and in the full runs not before train_blocks blocks
  task train_poll(input int port);
    real reduction;
    bit [31:0] residual;
    bit [31:0] estimate;
    bit [31:0] word;
    apb_echo_db(port, reduction, residual, estimate);
    if (reduction >= ECHO_TARGET_DB + TRAIN_MARGIN_DB) bring_reads[port]++;
    else bring_reads[port] = 0;
    if (bring_reads[port] >= TRAIN_READS && step_blocks(port) >= train_blocks) begin
      train_check(port);

      // Data mode with every filter adapting and both loops on, from the gain that the AGC reached
      read_status_word(port, 'h00, word);
      bring_live_gain[port] = int'(word[17:0]);
      bring_stage(port, STAGE_DATA, data_cfg(bring_cfg[port], bring_cfg[port].ff_start, bring_live_gain[port]), 0,
                  1);
      step_start(port, STAGE_DATA);
      $display("[%0d] bringup: port %0d data mode from block %0d with g %0d", vif.cycle, port,
               bring_stage_block[port][STAGE_DATA], bring_live_gain[port]);
    end else step_timeout(port, TRAIN_TIMEOUT_BLOCKS, $sformatf("echo reduction %.2f dB over APB", reduction));
  endtask

  // Training checks, read before the commit to data mode restarts the monitors
  task train_check(input int port);
    int last;
    real tb_db;
    real apb_db;
    bit [31:0] residual;
    bit [31:0] estimate;
    last = loops.trace[port].size() - 1;
    tb_db = bring_echo_db(port, last - 63, last);
    apb_echo_db(port, apb_db, residual, estimate);
    $display("bringup: port %0d trained for %0d blocks, echo reduction %.2f dB (testbench, last 64 blocks), %.2f dB over APB (EST_POWER %0d, RES_POWER %0d)",
             port, last + 1 - bring_stage_block[port][STAGE_TRAIN], tb_db, apb_db, estimate, residual);
    check(tb_db >= ECHO_TARGET_DB, "train", $sformatf("port %0d: echo reduction %.2f dB from the model's z",
          port, tb_db));
    check(apb_db >= ECHO_TARGET_DB, "train", $sformatf("port %0d: EST_POWER over RES_POWER %.2f dB", port,
          apb_db));
  endtask

  // Runs ports 0 to count - 1 through steps 0 to 3. Every port moves on by itself, on what it shows over
  // APB, polled once a block period.
  task bring_up(input int count, input int period, input int loop_id[BRINGUP_MAX], input int pam[BRINGUP_MAX],
                input int nfb[BRINGUP_MAX], input int at_phase[BRINGUP_MAX], input int base);
    int region;
    int left;
    bit [31:0] word;
    region = base;
    for (int p = 0; p < count; p++) begin
      bring_level(p, loop_id[p], period, pam[p], nfb[p], region, at_phase[p]);
      region += cfg_reserve(bring_cfg[p]);
      read_status_word(p, 'h04, word);
      bring_gain_count[p] = int'(word[31:16]);
      bring_quiet_cycle[p] = vif.cycle;
      step_start(p, STAGE_LEVEL);
    end
    do begin
      run_cycles(period / 2);
      left = 0;
      for (int p = 0; p < count; p++) begin
        if (bring_failed[p] || bring_step[p] == STAGE_DATA) continue;
        case (bring_step[p])
          STAGE_LEVEL: level_poll(p);
          STAGE_EQUALIZER: equalizer_poll(p);
          default: train_poll(p);
        endcase
        if (!bring_failed[p] && bring_step[p] != STAGE_DATA) left++;
      end
    end while (left > 0);
  endtask

  // Cycles that the bring-up can take at the longest, every step up to its time-out, and tail_blocks after
  function longint bring_watchdog(int period, int tail_blocks);
    return longint'(LEVEL_TIMEOUT_BLOCKS + EQUALIZER_TIMEOUT_BLOCKS + TRAIN_TIMEOUT_BLOCKS + tail_blocks) * period /
        2 * 11 / 10 + 2_000_000;
  endfunction

  // PHASE_POS in 256-block means over a block range, as the figures count it
  function void phase_means(int port, int first, int last, output real low, output real high);
    low  = 1.0e9;
    high = -1.0e9;
    for (int b = first; b + PHASE_MEAN_BLOCKS - 1 <= last; b += PHASE_MEAN_BLOCKS) begin
      real sum;
      sum = 0.0;
      for (int i = b; i < b + PHASE_MEAN_BLOCKS; i++) sum += real'(loops.phase_position(port, i));
      sum = sum / real'(PHASE_MEAN_BLOCKS);
      if (sum < low) low = sum;
      if (sum > high) high = sum;
    end
  endfunction

  function int phase_commands(int port, int first, int last);
    int count;
    count = 0;
    for (int b = first; b <= last && b < loops.trace[port].size(); b++)
      if (loops.trace[port][b].code[1:0] != 0) count++;
    return count;
  endfunction

  // Data-mode checks of one port from its convergence point to the last block
  function void data_check(int port, string name, bit formula_applies);
    int start;
    int first;
    int last;
    int errors_seen;
    int symbols;
    int commands;
    real low;
    real high;
    real echo_db;
    real mse;
    real expected;
    real mean_square;
    int levels;
    start = bring_stage_block[port][STAGE_DATA];
    first = start + converge_blocks;
    last = loops.trace[port].size() - 1;
    decision_errors(port, first, last, errors_seen, symbols);
    mse = mse_value(port, last - MSE_WINDOW + 1, last);
    phase_means(port, start, last, low, high);
    commands = phase_commands(port, start, last);
    echo_db = bring_echo_db(port, first, last);
    levels = 4 << bring_cfg[port].pam;
    mean_square = real'(levels * levels - 1) / 3.0;
    expected = 67108864.0 * mean_square * (2.5 * $pow(10.0, -farend_snr_db(port) / 10.0) + EQUALIZER_RESIDUAL_G05);
    $display("%s: port %0d data mode from block %0d, MSE %.0f (%.2f dB level^2) over the last %0d blocks, %0d decision errors in %0d symbols from block %0d",
             name, port, start, mse, to_db(mse / 67108864.0), MSE_WINDOW, errors_seen, symbols, first);
    $display("%s: port %0d PHASE_POS means %.2f to %.2f in data mode (%0d at the end of step 1), %0d phase commands in %0d blocks, residual echo %.2f dB below the echo from block %0d",
             name, port, low, high, bring_phase_end[port], commands, last - start + 1, echo_db, first);
    check(symbols > 0 && errors_seen == 0, "decisions", $sformatf(
          "port %0d: %0d decisions differ from the far-end symbols in %0d", port, errors_seen, symbols));
    check(low >= real'(bring_phase_end[port] - 1) && high <= real'(bring_phase_end[port] + 1) && high - low <= 1.0,
          "phase", $sformatf("port %0d: PHASE_POS means %.2f to %.2f, %0d at the end of step 1", port, low, high,
          bring_phase_end[port]));
    check(commands <= (last - start + COMMAND_SPACING) / COMMAND_SPACING, "phase", $sformatf(
          "port %0d: %0d phase commands in %0d data blocks", port, commands, last - start + 1));
    check(echo_db >= RESIDUAL_ECHO_MIN_DB, "residual-echo", $sformatf(
          "port %0d: residual echo %.2f dB below the echo in data mode", port, echo_db));
    if (formula_applies) begin
      $display("%s: port %0d MSE %.0f against %.0f from the far-end SNR of %.1f dB and F = %g", name, port,
               mse, expected, farend_snr_db(port), EQUALIZER_RESIDUAL_G05);
      check(to_db(mse / expected) <= MSE_MARGIN_DB, "mse", $sformatf(
            "port %0d: MSE %.0f, %.2f dB above %.0f", port, mse, to_db(mse / expected), expected));
    end
  endfunction

  // Reference traffic on the ports above the bring-up ports
  task start_reference(input int first, input int base);
    for (int p = first; p < NUM_PORTS; p++) begin
      cec_cfg_t cfg;
      cfg = reference_cfg(p);
      cfg.base = base + (p - first) * 112;
      start_port(p, cfg, p, 4.0);
    end
  endtask

  // Ports brought up from reset among reference ports on the rest of the engine, all at PERIOD 1536
  task bring_up_among_reference(input string name, input int count, input int loop_id[BRINGUP_MAX],
                                input int pam[BRINGUP_MAX], input int nfb[BRINGUP_MAX],
                                input int at_phase[BRINGUP_MAX], input bit formula[BRINGUP_MAX]);
    int position;
    watchdog_limit = bring_watchdog(1536, data_blocks);
    wait_ready();
    mon_check = 1;
    sink_ready_percent = 90;
    start_reference(count, 0);
    bring_up(count, 1536, loop_id, pam, nfb, at_phase, (NUM_PORTS - count) * 112);
    run_stage(count, data_blocks);
    for (int p = 0; p < count; p++) begin
      if (bring_failed[p]) continue;
      apb_phase(p, position);
      $display("%s: port %0d PHASE_POS %0d read over APB", name, p, position);
      check(position >= bring_phase_end[p] - 1 && position <= bring_phase_end[p] + 1, "phase", $sformatf(
            "port %0d: PHASE_POS %0d over APB, %0d at the end of step 1", p, position, bring_phase_end[p]));
    end
    finish_traffic();
    for (int p = 0; p < count; p++) begin
      if (!bring_failed[p]) data_check(p, name, formula[p]);
      loop_status_compare(p);
      gain_range_check(p, name);
    end
    check(sb_total_drops == 0, name, $sformatf("%0d overruns", sb_total_drops));
  endtask

  // bringup: four ports among 44 reference ports. The full-length run takes PAM-16 on the 1,200 m loop for
  // the last port, whose equalizer is the slowest to learn.
  task test_bringup();
    int loop_id[BRINGUP_MAX];
    int pam[BRINGUP_MAX];
    int nfb[BRINGUP_MAX];
    int at_phase[BRINGUP_MAX];
    bit formula[BRINGUP_MAX];
    bring_counts();
    loop_id = '{LOOP_MEDIUM, LOOP_SHORT, LOOP_SIX_KM, full_length ? LOOP_MEDIUM : LOOP_SHORT};
    pam = '{0, 2, 0, full_length ? 2 : 0};
    nfb = '{8, 16, 16, 8};
    at_phase = '{0, 3, -2, 5};
    for (int p = 0; p < BRINGUP_MAX; p++) formula[p] = loop_id[p] == LOOP_MEDIUM && nfb[p] == 8;
    bring_up_among_reference("bringup", BRINGUP_MAX, loop_id, pam, nfb, at_phase, formula);
  endtask

  // bringuppam: PAM-8 and PAM-32 on the 300 m loop among 46 reference ports
  task test_bringuppam();
    int loop_id[BRINGUP_MAX];
    int pam[BRINGUP_MAX];
    int nfb[BRINGUP_MAX];
    int at_phase[BRINGUP_MAX];
    bit formula[BRINGUP_MAX];
    bring_counts();
    loop_id = '{LOOP_SHORT, LOOP_SHORT, 0, 0};
    pam = '{1, 3, 0, 0};
    nfb = '{16, 16, 0, 0};
    at_phase = '{2, -1, 0, 0};
    formula = '{0, 0, 0, 0};
    bring_up_among_reference("bringuppam", 2, loop_id, pam, nfb, at_phase, formula);
  endtask

  // bringupgain: PAM-16 on the 1,200 m loop with 16 feedback taps through a receive path 10 dB quiet, alone on
  // the engine. The estimate of GAIN passes 2^16, so step 1 writes the larger cursor and g needs half the range.
  task test_bringupgain();
    int loop_id[BRINGUP_MAX];
    int pam[BRINGUP_MAX];
    int nfb[BRINGUP_MAX];
    int at_phase[BRINGUP_MAX];
    int word;
    bring_counts();
    watchdog_limit = bring_watchdog(1024, data_blocks);
    wait_ready();
    mon_check = 1;
    sink_ready_percent = 90;
    loop_id = '{LOOP_MEDIUM, 0, 0, 0};
    pam = '{2, 0, 0, 0};
    nfb = '{16, 0, 0, 0};
    at_phase = '{2, 0, 0, 0};
    bring_loss_db[0] = 10.0;
    bring_up(1, 1024, loop_id, pam, nfb, at_phase, 0);
    run_stage(1, data_blocks);
    finish_traffic();
    if (!bring_failed[0]) data_check(0, "bringupgain", 1);
    loop_status_compare(0);
    gain_range_check(0, "bringupgain");
    word = int'($signed(24'(cec_model_pool_read(ff_address[0][REFERENCE_TAP]))));
    check(bring_cursor[0] == LARGE_CURSOR && word == LARGE_CURSOR, "stimulus", $sformatf(
          "cursor %0d chosen and f(REF) %0d at the end, want %0d", bring_cursor[0], word, LARGE_CURSOR));
    check(sb_drops[0] == 0, "bringupgain", $sformatf("%0d overruns", sb_drops[0]));
  endtask

  // longrun: one port through bring-up and then data_blocks blocks of data mode
  task test_longrun();
    int loop_id[BRINGUP_MAX];
    int pam[BRINGUP_MAX];
    int nfb[BRINGUP_MAX];
    int at_phase[BRINGUP_MAX];
    int first;
    int last;
    real reference_db;
    real worst_db;
    int windows;
    bring_counts();
    if (!$test$plusargs("data_blocks=")) data_blocks = full_length ? 20480 : 2048;
    watchdog_limit = bring_watchdog(1024, data_blocks);
    wait_ready();
    mon_check = 1;
    sink_ready_percent = 90;
    loop_id = '{LOOP_MEDIUM, 0, 0, 0};
    pam = '{0, 0, 0, 0};
    nfb = '{8, 0, 0, 0};
    at_phase = '{2, 0, 0, 0};
    bring_up(1, 1024, loop_id, pam, nfb, at_phase, 0);
    run_stage(1, data_blocks);
    finish_traffic();
    data_check(0, "longrun", 1);
    loop_status_compare(0);
    gain_range_check(0, "longrun");

    // MSE windows after convergence against the first one
    first = bring_stage_block[0][STAGE_DATA] + converge_blocks;
    last = loops.trace[0].size() - 1;
    reference_db = mse_db(0, first, first + DRIFT_WINDOW - 1);
    worst_db = 0.0;
    windows = 0;
    for (int b = first; b + DRIFT_WINDOW - 1 <= last; b += DRIFT_WINDOW) begin
      real window_db;
      window_db = mse_db(0, b, b + DRIFT_WINDOW - 1);
      if (window_db - reference_db > worst_db) worst_db = window_db - reference_db;
      if (reference_db - window_db > worst_db) worst_db = reference_db - window_db;
      windows++;
    end
    $display("longrun: %0d data blocks, MSE %.2f dB in the first window of %0d blocks after convergence, largest change %.2f dB over %0d windows",
             last - bring_stage_block[0][STAGE_DATA] + 1, reference_db, DRIFT_WINDOW, worst_db, windows);

    // The short run of make test has no two windows, so only the full run checks the drift
    if (full_length) begin
      check(windows >= 2, "longrun", $sformatf("%0d MSE windows after convergence", windows));
      check(worst_db <= MSE_DRIFT_DB, "mse-drift", $sformatf("MSE moved %.2f dB between windows", worst_db));
    end else $display("longrun: MSE drift not checked in the short run (make longrun-full checks it)");
    check(sb_drops[0] == 0, "longrun", $sformatf("%0d overruns", sb_drops[0]));
  endtask

  // loopstep: at PAM-4 in data mode, the plant's sampling phase moves by four steps on two ports (late, early)
  // and the far-end level by 3 dB on two more (down, up)
  task test_loopstep();
    int loop_id[BRINGUP_MAX];
    int pam[BRINGUP_MAX];
    int nfb[BRINGUP_MAX];
    int at_phase[BRINGUP_MAX];
    int phase_step[BRINGUP_MAX];
    real level_db[BRINGUP_MAX];
    int step_block[BRINGUP_MAX];
    int stretch;
    bring_counts();

    // The short run checks the phase over four means after block 1,024 and prints the MSE of the last window
    stretch = full_length ? STEP_PHASE_MSE_BLOCKS + step_window : STEP_PHASE_BLOCKS + 2 * step_window;
    if (!$test$plusargs("data_blocks=")) data_blocks = full_length ? 20480 : converge_blocks + step_window;
    watchdog_limit = bring_watchdog(1024, data_blocks + stretch);
    wait_ready();
    mon_check = 1;
    sink_ready_percent = 90;
    loop_id = '{LOOP_MEDIUM, LOOP_SHORT, LOOP_MEDIUM, LOOP_SHORT};
    pam = '{0, 0, 0, 0};
    nfb = '{8, 16, 16, 8};
    at_phase = '{1, -3, 0, 2};
    phase_step = '{4, -4, 0, 0};
    level_db = '{0.0, 0.0, -3.0, 3.0};
    bring_up(BRINGUP_MAX, 1024, loop_id, pam, nfb, at_phase, 0);
    run_stage(BRINGUP_MAX, data_blocks);
    for (int p = 0; p < BRINGUP_MAX; p++) begin
      step_block[p] = sb_next[p] + 4;
      plant.port_step(p, sb_epoch_start(p) + 8 * step_block[p] + 3, phase_step[p], $pow(10.0, level_db[p] / 20.0));
    end
    run_stage(BRINGUP_MAX, stretch + 8);
    finish_traffic();
    if (!full_length) $display("loopstep: MSE around the steps not checked in the short run (make loopstep-full checks it)");

    for (int p = 0; p < BRINGUP_MAX; p++) begin
      int at;
      int want;
      int after;
      int clipped;
      real before_db;
      real after_db;
      real low;
      real high;
      string what;
      what = (phase_step[p] != 0) ? $sformatf("phase step of %0d", phase_step[p]) : $sformatf("level step of %.0f dB",
                                                                                              level_db[p]);
      after = (phase_step[p] != 0) ? STEP_PHASE_MSE_BLOCKS : STEP_LEVEL_MSE_BLOCKS;
      if (!full_length) after = stretch - step_window;
      at = step_block[p];
      before_db = mse_db(p, at - step_window, at - 1);
      after_db = mse_db(p, at + after, at + after + step_window - 1);

      // PHASE_POS moves against the plant's step, so the sampling phase returns to the lock
      want = loops.phase_position(p, at - 1) - phase_step[p];
      phase_means(p, at + STEP_PHASE_BLOCKS, at + stretch - 1, low, high);
      $display("loopstep: port %0d %s at block %0d: MSE %.2f dB in the %0d blocks before, %.2f dB in the %0d from block %0d after, PHASE_POS means %.2f to %.2f from block %0d after (lock at %0d)",
               p, what, at, before_db, step_window, after_db, step_window, after, low, high, STEP_PHASE_BLOCKS,
               want);
      clipped = 0;
      for (int b = at; b < loops.trace[p].size(); b++) if (loops.trace[p][b].clipped) clipped++;
      $display("loopstep: port %0d %s: residual echo %.2f dB below the echo before, %.2f dB after, %0d of %0d blocks clipped from the step on",
               p, what, bring_echo_db(p, at - step_window, at - 1), bring_echo_db(p, at + after, at + after +
               step_window - 1), clipped, loops.trace[p].size() - at);

      // Step 0 leaves room for a far-end rise of 3 dB, and no sample may clip after it
      if (level_db[p] > 0.0)
        check(clipped == 0, "step-clip", $sformatf("port %0d %s: %0d of %0d blocks clipped from the step on", p,
              what, clipped, loops.trace[p].size() - at));

      // The short run steps after 768 data-mode blocks, before the MSE has settled, so only the full run
      // compares the MSE around the step
      if (full_length)
        check(after_db <= before_db + STEP_RETURN_DB && after_db >= before_db - STEP_RETURN_DB, "step-mse",
              $sformatf("port %0d %s: MSE %.2f dB before, %.2f dB after", p, what, before_db, after_db));
      check(low >= real'(want - 1) && high <= real'(want + 1), "step-phase", $sformatf(
            "port %0d %s: PHASE_POS means %.2f to %.2f from block %0d, lock at %0d", p, what, low, high,
            STEP_PHASE_BLOCKS, want));
      loop_status_compare(p);
      gain_range_check(p, "loopstep");
      loops.hold_check(p, "loopstep", 0, 0);
    end
  endtask

  // Clipping burst in data mode
  localparam int CLIP_BURST_BLOCKS = 8;
  localparam real CLIP_FAREND_LEVEL = 8.0;
  localparam int CLIP_LEAD_BLOCKS = 512;
  localparam int CLIP_WINDOW = 128;
  localparam int CLIP_RECOVERY_BLOCKS = 128;
  localparam real CLIP_RETURN_DB = 1.0;
  localparam int CLIP_STREAM = 700;

  // MSE status words of both ports, read over APB after each block, by the last block traced before the read
  bit [31:0] clip_mse_read[2][int];

  function real clip_read_db(int port, int first, int last, output int count);
    real sum;
    sum   = 0.0;
    count = 0;
    for (int b = first; b <= last; b++) begin
      if (!clip_mse_read[port].exists(b)) continue;
      sum += real'(clip_mse_read[port][b]);
      count++;
    end
    return (count == 0) ? -999.0 : to_db(sum / real'(count) / 67108864.0);
  endfunction

  // MSE of port 0 over the window from block first less that of its twin, from the beats or the status reads
  function real clip_excess_db(int first, bit from_reads);
    int count;
    if (from_reads)
      return clip_read_db(0, first, first + CLIP_WINDOW - 1, count) - clip_read_db(1, first, first + CLIP_WINDOW - 1, count);
    return mse_db(0, first, first + CLIP_WINDOW - 1) - mse_db(1, first, first + CLIP_WINDOW - 1);
  endfunction

  // First block whose window lies within the margin of the twin's, or -1
  function int clip_return_block(int first, int last, bit from_reads);
    for (int b = first; b + CLIP_WINDOW - 1 <= last; b++) if (clip_excess_db(b, from_reads) <= CLIP_RETURN_DB) return b;
    return -1;
  endfunction

  // Region words of the model and the largest change of each kind, in dB of the kind's largest word
  function void clip_region(cec_cfg_t cfg, output int words[8 * 43]);
    for (int i = 0; i < 8 * 43; i++)
      words[i] = (i < 8 * cfg_rows(cfg)) ? int'($signed(24'(cec_model_pool_read(cfg.base + i)))) : 0;
  endfunction

  function void clip_moved(cec_cfg_t cfg, int old_words[8 * 43], int new_words[8 * 43], output real moved[4]);
    int kind[8 * 43];
    real change[4];
    real largest[4];
    region_kinds(cfg, kind);
    for (int k = 0; k < 4; k++) begin
      change[k]  = 0.0;
      largest[k] = 0.0;
    end
    for (int i = 0; i < 8 * cfg_rows(cfg); i++) begin
      int k;
      k = (kind[i] == 4) ? 2 : kind[i];
      if (k < 1 || k > 3) continue;
      if (magnitude(real'(new_words[i] - old_words[i])) > change[k])
        change[k] = magnitude(real'(new_words[i] - old_words[i]));
      if (magnitude(real'(old_words[i])) > largest[k]) largest[k] = magnitude(real'(old_words[i]));
    end
    for (int k = 0; k < 4; k++)
      moved[k] = (change[k] <= 0.0 || largest[k] <= 0.0) ? -999.0 : 20.0 * $log10(change[k] / largest[k]);
  endfunction

  // Commits one step on both ports within the same block of each, so that they stay exact twins
  task clip_stage(input int stage, input cec_cfg_t cfg[2], input bit silent, input bit farend);
    int reason[2];
    int block[2];
    for (int p = 0; p < 2; p++) write_shadow(p, cfg[p]);
    commit(0, cfg[0], reason[0], -1, 1, 1);
    commit(1, cfg[1], reason[1], -1, 0, 1);
    for (int p = 0; p < 2; p++) begin
      check(reason[p] == REASON_NONE, "bringup", $sformatf("port %0d step %0d refused with %0d", p, stage + 1,
            reason[p]));
      block[p] = sb_events_block(p);
    end
    check(block[0] == block[1], "stimulus", $sformatf("step %0d starts with block %0d on port 0 and %0d on port 1",
          stage + 1, block[0], block[1]));
    for (int p = 0; p < 2; p++) begin
      plant.port_switch(p, sb_epoch_start(p) + 8 * block[p], silent, farend);
      bring_stage_block[p][stage] = block[p];
      bring_cfg[p] = cfg[p];
    end
    for (int p = 0; p < 2; p++) settle(p);
  endtask

  task train_fixed(input int count);
    for (int p = 0; p < count; p++)
      run_blocks(p, bring_stage_block[p][STAGE_TRAIN] + train_blocks - loops.trace[p].size(), watchdog_limit);
  endtask

  // The long run's bring-up on two ports with the same line, symbols and noise, started in the same frame
  task clip_bring_up();
    cec_cfg_t cfg[2];
    bit [31:0] word;
    longint start;
    for (int p = 0; p < 2; p++) begin
      bring_enable(p, LOOP_MEDIUM, 1024, 0, 8, p * cfg_reserve(make_cfg(1024, ECHO_TAPS, 24, 8, 0, 2, 0, 1, 0)), 2, 0);
      plant.port_reseed(p, CLIP_STREAM);
    end
    start = (vif.cycle / 48 + 2) * 48;
    for (int p = 0; p < 2; p++) plant.port_start(p, 1024, 0, start);
    run_stage(2, equalizer_blocks);

    for (int p = 0; p < 2; p++) begin
      bring_phase_end[p] = loops.phase_position(p, loops.trace[p].size() - 1);
      cfg[p] = train_cfg(bring_cfg[p]);
    end
    clip_stage(STAGE_TRAIN, cfg, 0, 0);
    train_fixed(2);
    for (int p = 0; p < 2; p++) train_check(p);

    for (int p = 0; p < 2; p++) begin
      read_status_word(p, 'h00, word);
      bring_live_gain[p] = int'(word[17:0]);
      cfg[p] = data_cfg(bring_cfg[p], bring_cfg[p].ff_start, bring_live_gain[p]);
    end
    clip_stage(STAGE_DATA, cfg, 0, 1);
  endtask

  // clipdata: two ports brought up as in the long run, with the same line and symbols. In steady data mode the
  // far end of port 0 is eight times too loud for eight blocks, which clips every one of them and holds the
  // mark on the six after them, and port 1 shows the level that port 0 would have held without the burst.
  task test_clipdata();
    int data_start;
    int burst;
    int burst_end;
    int lead;
    int tail;
    int last;
    int at;
    int words_before[8 * 43];
    int words_after[8 * 43];
    real moved[4];
    bit restore_due;
    bit flag_read[2];
    bit flag_seen[2];
    bit region_read[2];
    bit [31:0] word;
    int twin_differ;
    int marks_wrong;
    int clipped;
    int count_first;
    int count_second;
    int errors_before;
    int symbols_before;
    int errors_between;
    int symbols_between;
    int errors_after;
    int symbols_after;
    int back;
    int back_read;
    int from;
    real before_db;
    real after_db;
    real twin_db;
    real excess_db;
    real excess_read_db;
    real peak_db;
    bring_counts(1024, 1536);
    lead = CLIP_LEAD_BLOCKS;
    tail = CLIP_RECOVERY_BLOCKS + CLIP_WINDOW;
    void'($value$plusargs("clip_lead=%d", lead));
    void'($value$plusargs("clip_tail=%d", tail));
    if (lead < converge_blocks + CLIP_WINDOW) lead = converge_blocks + CLIP_WINDOW;
    if (tail < CLIP_RECOVERY_BLOCKS + CLIP_WINDOW) tail = CLIP_RECOVERY_BLOCKS + CLIP_WINDOW;
    watchdog_limit = longint'(equalizer_blocks + train_blocks + lead + CLIP_BURST_BLOCKS + tail) * 600 + 2_000_000;
    wait_ready();
    mon_check = 1;
    sink_ready_percent = 90;
    clip_bring_up();
    data_start = bring_stage_block[0][STAGE_DATA];
    burst = data_start + lead;
    burst_end = burst + CLIP_BURST_BLOCKS;
    last = burst_end + tail - 1;
    at = sb_start[0] + 8 * burst;
    check(plant.sent[0] < at - 8, "testbench", "the burst was scheduled too late");
    plant.port_step(0, at, 0, CLIP_FAREND_LEVEL);
    restore_due = 1;
    flag_read = '{0, 0};
    flag_seen = '{0, 0};
    region_read = '{0, 0};

    // The plant holds one pending step, so the level goes back once the burst has started
    while (loops.trace[0].size() <= last || loops.trace[1].size() <= last) begin
      int seen[2];
      seen = '{loops.trace[0].size(), loops.trace[1].size()};
      while (loops.trace[0].size() == seen[0] && loops.trace[1].size() == seen[1]) begin
        run_cycles(8);
        if (restore_due && plant.sent[0] > at) begin
          plant.port_step(0, at + 8 * CLIP_BURST_BLOCKS, 0, 1.0 / CLIP_FAREND_LEVEL);
          restore_due = 0;
        end
      end
      for (int p = 0; p < 2; p++) begin
        if (loops.trace[p].size() == seen[p]) continue;
        apb_read(status_addr(p, 'h14), word);
        clip_mse_read[p][loops.trace[p].size()-1] = word;
      end
      for (int i = 0; i < 2; i++) begin
        if (!region_read[i] && loops.trace[0].size() >= (i == 0 ? burst : burst_end + 4)) begin
          if (i == 0) clip_region(bring_cfg[0], words_before);
          else clip_region(bring_cfg[0], words_after);
          region_read[i] = 1;
        end
        if (!flag_read[i] && loops.trace[0].size() >= (i == 0 ? burst - 8 : burst_end + 8)) begin
          apb_read(port_reg(0, PREG_STATUS), word);
          flag_seen[i] = word[`CEC_FLAG_CLIP];
          flag_read[i] = 1;
        end
      end
    end
    finish_traffic();
    for (int p = 0; p < 2; p++) loop_status_compare(p);

    // The twins agree up to the burst. Only the burst blocks clip on the bus, and they and the held blocks after
    // them carry TUSER bit 4 on every beat.
    twin_differ = 0;
    for (int b = 0; b < burst; b++)
      if (loops.trace[0][b].seen_data != loops.trace[1][b].seen_data ||
          loops.trace[0][b].seen_user != loops.trace[1][b].seen_user)
        twin_differ++;
    check(twin_differ == 0, "stimulus", $sformatf("%0d blocks of the two ports differ before the burst", twin_differ));
    marks_wrong = 0;
    clipped = 0;
    for (int p = 0; p < 2; p++)
      for (int b = data_start; b <= last; b++) begin
        bit in_burst;
        bit marked;
        in_burst = (p == 0 && b >= burst && b < burst_end);
        marked = (p == 0 && b >= burst && b < burst_end + cec_model_clip_hold());
        if (loops.trace[p][b].bus_clip) clipped++;
        if (loops.trace[p][b].bus_clip != in_burst) marks_wrong++;
        for (int s = 0; s < 8; s++) if (loops.trace[p][b].seen_user[s][4] != marked) marks_wrong++;
      end
    check(clipped == CLIP_BURST_BLOCKS, "stimulus", $sformatf(
          "%0d blocks clipped on the bus in data mode, want the %0d of the burst", clipped, CLIP_BURST_BLOCKS));
    check(marks_wrong == 0, "clip-data", $sformatf(
          "%0d blocks or beats whose clip mark differs from the burst and its hold (blocks %0d to %0d of port 0)",
          marks_wrong, burst, burst_end + cec_model_clip_hold() - 1));
    check(flag_read[0] && flag_read[1] && !flag_seen[0] && flag_seen[1], "clip-data", $sformatf(
          "PORT_STATUS.CLIP %0d before the burst, %0d after", flag_seen[0], flag_seen[1]));
    check(sb_drops[0] == 0 && sb_drops[1] == 0, "clip-data", $sformatf("%0d and %0d overruns", sb_drops[0],
          sb_drops[1]));

    // MSE from block N after the burst against the twin, from the model's errors and from the status words
    before_db = mse_db(0, burst - CLIP_WINDOW, burst - 1);
    after_db = mse_db(0, burst_end + CLIP_RECOVERY_BLOCKS, burst_end + CLIP_RECOVERY_BLOCKS + CLIP_WINDOW - 1);
    twin_db = mse_db(1, burst_end + CLIP_RECOVERY_BLOCKS, burst_end + CLIP_RECOVERY_BLOCKS + CLIP_WINDOW - 1);
    excess_db = clip_excess_db(burst_end + CLIP_RECOVERY_BLOCKS, 0);
    excess_read_db = clip_excess_db(burst_end + CLIP_RECOVERY_BLOCKS, 1);
    void'(clip_read_db(0, burst_end + CLIP_RECOVERY_BLOCKS, burst_end + CLIP_RECOVERY_BLOCKS + CLIP_WINDOW - 1,
                       count_first));
    void'(clip_read_db(1, burst_end + CLIP_RECOVERY_BLOCKS, burst_end + CLIP_RECOVERY_BLOCKS + CLIP_WINDOW - 1,
                       count_second));
    back = clip_return_block(burst_end, last, 0);
    back_read = clip_return_block(burst_end, last, 1);
    peak_db = -999.0;
    for (int b = burst_end; b <= last; b++) if (mse_db(0, b, b) > peak_db) peak_db = mse_db(0, b, b);
    clip_moved(bring_cfg[0], words_before, words_after, moved);
    $display("clipdata: data mode from block %0d, burst in blocks %0d to %0d with the far end x%.0f, %0d and %0d phase commands from the burst on, g %0d and %0d at the end (%0d before)",
             data_start, burst, burst_end - 1, CLIP_FAREND_LEVEL, phase_commands(0, burst, last),
             phase_commands(1, burst, last), loops.live_gain(0, last), loops.live_gain(1, last),
             loops.live_gain(0, burst - 1));
    $display("clipdata: largest tap change of port 0 from the burst to block 4 after it, relative to the largest tap: echo %.2f dB, equalizer %.2f dB, feedback %.2f dB",
             moved[1], moved[2], moved[3]);
    for (int b = burst_end - CLIP_WINDOW * ((burst_end - data_start) / CLIP_WINDOW); b + CLIP_WINDOW - 1 <= last;
         b += CLIP_WINDOW)
      $display("clipdata: blocks %0d to %0d from the burst's end: MSE %.2f dB (twin %.2f dB), residual echo %.2f dB below the echo (twin %.2f dB), PHASE_POS %0d (twin %0d)",
               b - burst_end, b - burst_end + CLIP_WINDOW - 1, mse_db(0, b, b + CLIP_WINDOW - 1),
               mse_db(1, b, b + CLIP_WINDOW - 1), bring_echo_db(0, b, b + CLIP_WINDOW - 1),
               bring_echo_db(1, b, b + CLIP_WINDOW - 1), loops.phase_position(0, b + CLIP_WINDOW - 1),
               loops.phase_position(1, b + CLIP_WINDOW - 1));
    $display("clipdata: MSE %.2f dB before the burst, highest block after it %.2f dB, %.2f dB from block %0d after it against %.2f dB on the twin",
             before_db, peak_db, after_db, CLIP_RECOVERY_BLOCKS, twin_db);
    $display("clipdata: first %0d-block MSE mean within %.1f dB of the twin's from block %0d after the burst (status words from block %0d)",
             CLIP_WINDOW, CLIP_RETURN_DB, (back < 0) ? -1 : back - burst_end, (back_read < 0) ? -1 : back_read - burst_end);
    check(count_first >= CLIP_WINDOW / 2 && count_second >= CLIP_WINDOW / 2, "testbench", $sformatf(
          "%0d and %0d status reads in the window", count_first, count_second));
    check(excess_db <= CLIP_RETURN_DB, "clip-mse", $sformatf(
          "MSE %.2f dB above the twin from block %0d after the burst", excess_db, CLIP_RECOVERY_BLOCKS));
    check(excess_read_db <= CLIP_RETURN_DB, "clip-mse", $sformatf(
          "MSE status word %.2f dB above the twin's from block %0d after the burst", excess_read_db,
          CLIP_RECOVERY_BLOCKS));

    // Decisions against the far end before the burst, and after the held blocks
    decision_errors(0, data_start + converge_blocks, burst - 1, errors_before, symbols_before);
    from = burst_end + cec_model_clip_hold();
    decision_errors(0, burst_end, from - 1, errors_between, symbols_between);
    decision_errors(0, from, last, errors_after, symbols_after);
    $display("clipdata: %0d decision errors in %0d symbols before the burst, %0d in the %0d held blocks after it, %0d in %0d symbols from block %0d after it",
             errors_before, symbols_before, errors_between, from - burst_end, errors_after, symbols_after,
             from - burst_end);
    check(symbols_before > 0 && errors_before == 0, "stimulus", $sformatf(
          "%0d decision errors in %0d symbols before the burst", errors_before, symbols_before));
    check(symbols_after > 0 && errors_after == 0, "decisions", $sformatf(
          "%0d decision errors in %0d symbols from block %0d after the burst", errors_after, symbols_after,
          from - burst_end));
  endtask
