// Bring-up, long data-mode and step tests on the plant's loops, included in the body of cec_tb_tests

  localparam int BRINGUP_MAX = 4;
  localparam int STAGE_ACQUIRE = 0;
  localparam int STAGE_TRAIN = 1;
  localparam int STAGE_DATA = 2;

  // Figures the tests hold the engine to
  localparam int ACQUIRE_SETTLE_BLOCKS = 64;
  localparam real ECHO_TARGET_DB = 60.0;
  localparam real NOISE_BELOW_ECHO_DB = 70.0;
  localparam real MSE_TARGET_DB = -20.0;
  localparam int PHASE_BOUND = 2;
  localparam real MSE_DRIFT_DB = 1.0;
  localparam int DRIFT_WINDOW = 1000;
  localparam int STEP_PULL_IN_BLOCKS = 400;
  localparam real STEP_RETURN_DB = 1.0;
  localparam int MSE_WINDOW = 64;

  // Ports under bring-up, numbered from 0
  int bring_ports = 0;
  int bring_loop[BRINGUP_MAX];
  int bring_lock[BRINGUP_MAX];
  int bring_offset[BRINGUP_MAX];
  int bring_delay[BRINGUP_MAX];
  cec_cfg_t bring_cfg[BRINGUP_MAX];
  int bring_stage_block[BRINGUP_MAX][3];
  int bring_reference_tap = 2;

  // Block counts of the stages, overridden by plusargs
  int acquire_blocks = 128;
  int train_blocks = 700;
  int data_blocks = 1000;
  int converge_blocks = 500;

  function void bring_counts();
    void'($value$plusargs("acquire_blocks=%d", acquire_blocks));
    void'($value$plusargs("train_blocks=%d", train_blocks));
    void'($value$plusargs("data_blocks=%d", data_blocks));
    void'($value$plusargs("converge_blocks=%d", converge_blocks));
  endfunction

  function real to_db(real value);
    return (value <= 0.0) ? -999.0 : 10.0 * $log10(value);
  endfunction

  // Register settings of each step
  function cec_cfg_t acquire_cfg(int port, int period, int pam, int nfb, int base, int gain);
    cec_cfg_t cfg;
    cfg = make_cfg(period, 80, 24, nfb, base, 2, pam, 1, 7);
    cfg.gain = gain;
    cfg.loop = loop_word(4, 31, 0, 8, 0, 15, 1, 0, 0);
    cfg.mon = mon_word(4, 4, 0, 0, 0);
    return cfg;
  endfunction

  function cec_cfg_t train_cfg(cec_cfg_t from);
    cec_cfg_t cfg;
    cfg = from;
    cfg.mode = 1;
    cfg.freeze = (1 << `CEC_FREEZE_FF) | (1 << `CEC_FREEZE_FB);
    cfg.ec_start = 0;
    cfg.ec_final = 0;
    cfg.gear = 0;
    cfg.gain = 256;
    return cfg;
  endfunction

  // The gear offset runs on from the enable, so data mode holds every step at one value
  function cec_cfg_t data_cfg(cec_cfg_t from, int gain);
    cec_cfg_t cfg;
    cfg = from;
    cfg.mode = 2;
    cfg.freeze = 0;
    cfg.ec_start = 9;
    cfg.ec_final = 9;
    cfg.ff_start = 16;
    cfg.ff_final = 16;
    cfg.fb_start = 12;
    cfg.fb_final = 12;
    cfg.gear = 0;
    cfg.gain = gain;
    cfg.loop = loop_word(4, 31, 8, 8, 0, 15, 1, 0, 0);
    cfg.mon = mon_word(4, 4, 0, 256, 19);
    return cfg;
  endfunction

  // Zero echo taps and the equalizer's unit cursor on its reference tap. With preset set, the tap before
  // the reference cancels the far-end precursor and the feedback taps hold the postcursors, both from the
  // plant's far-end response at the lock, because decision-directed adaptation needs an open eye to start.
  bit bring_preset = 0;

  task load_reference_cursor(input cec_cfg_t cfg, input int tap, input int loop_id, input int at_phase);
    int kind[8 * 43];
    int cursor;
    int feedback;
    real main;
    region_kinds(cfg, kind);
    cursor = farend_cursor(loop_id);
    main = plant.farend_at(loop_id, cursor, at_phase);
    feedback = 0;
    for (int i = 0; i < 8 * cfg_rows(cfg); i++) begin
      int value;
      int slot;
      value = 0;
      if (kind[i] == 2 || kind[i] == 4) begin
        slot = 2 * (i / 8) + (i % 8) - 6;
        if (slot == tap) value = 1 << 22;
        if (bring_preset && slot == tap - 1 && cursor > 0)
          value = int'(-plant.farend_at(loop_id, cursor - 1, at_phase) / main * 4194304.0);
      end else if (kind[i] == 3) begin
        feedback++;
        if (bring_preset && cursor + feedback < cec_tb_plant::FAREND_TAPS)
          value = int'(plant.farend_at(loop_id, cursor + feedback, at_phase) / main * 4194304.0);
      end
      pool_write(cfg.base + i, value);
    end
  endtask

  // Noise 70 dB below the echo, so that training can read 60 dB with margin; the far-end SNR follows
  function real bring_noise(int loop_id, int pam);
    return echo_rms(loop_id, pam) * $pow(10.0, -NOISE_BELOW_ECHO_DB / 20.0);
  endfunction

  function real farend_snr_db(int port);
    return 20.0 * $log10(plant.farend_rms(port) / plant.noise_lsb[port]);
  endfunction

  // Acquisition: data mode, own transmitter silent, far end on, the AFE off its lock by offset steps
  task bring_enable(input int index, input int loop_id, input int period, input int pam, input int nfb,
                    input int base, input int offset);
    cec_cfg_t cfg;
    int lock;
    lock = mm_lock(loop_id);
    bring_loop[index] = loop_id;
    bring_lock[index] = lock;
    bring_offset[index] = offset;
    bring_delay[index] = farend_cursor(loop_id) + bring_reference_tap;
    cfg = acquire_cfg(index, period, pam, nfb, base, ideal_gain(loop_id, lock, pam, 1.0));
    bring_cfg[index] = cfg;
    load_reference_cursor(cfg, bring_reference_tap, loop_id, lock);
    ff_locate(index, cfg);
    plant.port_setup(index, loop_id, 1, bring_noise(loop_id, pam), 1.0);
    plant.port_phase(index, lock + offset);
    plant.tx_silent[index] = 1;
    enable_port(index, cfg);
    bring_stage_block[index][STAGE_ACQUIRE] = 0;
    $display("[%0d] bringup: port %0d loop %0d PAM-%0d Nfb %0d, lock at phase %0d, AFE starts at %0d, far-end SNR %.1f dB, noise %.2f LSB",
             vif.cycle, index, loop_id, 4 << pam, nfb, lock, lock + offset, farend_snr_db(index),
             plant.noise_lsb[index]);
  endtask

  // Commits a step of the sequence and switches the plant with the first block it applies to
  task bring_stage(input int index, input int stage, input cec_cfg_t cfg, input bit silent, input bit farend);
    int reason;
    int block;
    commit(index, cfg, reason);
    check(reason == REASON_NONE, "bringup", $sformatf("port %0d step %0d refused with %0d", index, stage,
          reason));
    block = sb_events_block(index);
    plant.port_switch(index, sb_epoch_start(index) + 8 * block, silent, farend);
    bring_stage_block[index][stage] = block;
    bring_cfg[index] = cfg;
    settle(index);
  endtask

  // Every port below count delivers blocks more blocks
  task run_stage(input int count, input int blocks);
    int base[BRINGUP_MAX];
    for (int p = 0; p < count; p++) base[p] = sb_blocks[p];
    for (int p = 0; p < count; p++) run_blocks(p, blocks - (sb_blocks[p] - base[p]), watchdog_limit);
  endtask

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

  function real mse_db(int port, int first, int last);
    return loops.error_db(port, first, last);
  endfunction

  // Largest distance of the model's phase position from want over a block range
  function int phase_excursion(int port, int first, int last, int want);
    int worst;
    worst = 0;
    for (int b = first; b <= last && b < loops.trace[port].size(); b++) begin
      int distance;
      if (loops.trace[port][b].dropped) continue;
      distance = loops.phase_position(port, b) - want;
      if (distance < 0) distance = -distance;
      if (distance > worst) worst = distance;
    end
    return worst;
  endfunction

  task read_status_word(input int port, input int offset, output bit [31:0] word);
    apb_read(status_addr(port, offset), word);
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

  task apb_mse_db(input int port, output real value);
    bit [31:0] word;
    read_status_word(port, 'h14, word);
    value = (word == 0) ? -999.0 : 10.0 * $log10(real'(word) * $pow(2.0, -26.0));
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
  endtask

  // Acquisition checks: within one step of the lock by ACQUIRE_SETTLE_BLOCKS and there to the end
  function void acquire_check(int port);
    int last;
    int settled;
    int want;
    last = bring_stage_block[port][STAGE_TRAIN] - 1;
    want = -bring_offset[port];
    settled = -1;
    for (int b = last; b >= 0; b--) begin
      if (loops.phase_position(port, b) < want - 1 || loops.phase_position(port, b) > want + 1) break;
      settled = b;
    end
    $display("bringup: port %0d acquisition, PHASE_POS %0d at block %0d, within %0d +- 1 from block %0d",
             port, loops.phase_position(port, last), last, want, settled);
    check(settled >= 0 && settled <= ACQUIRE_SETTLE_BLOCKS, "acquire", $sformatf(
          "port %0d: phase within %0d +- 1 from block %0d, want block %0d or earlier", port, want, settled,
          ACQUIRE_SETTLE_BLOCKS));
  endfunction

  // Training checks, read before the commit to data mode restarts the monitors
  task train_check(input int port, output real tb_db, output real apb_db);
    int last;
    bit [31:0] residual;
    bit [31:0] estimate;
    last = loops.trace[port].size() - 1;
    tb_db = bring_echo_db(port, last - MSE_WINDOW + 1, last);
    apb_echo_db(port, apb_db, residual, estimate);
    $display("bringup: port %0d echo reduction %.2f dB (testbench, blocks %0d-%0d), %.2f dB over APB (EST_POWER %0d, RES_POWER %0d)",
             port, tb_db, last - MSE_WINDOW + 1, last, apb_db, estimate, residual);
    check(tb_db >= ECHO_TARGET_DB, "train", $sformatf("port %0d: echo reduction %.2f dB from the model's z",
          port, tb_db));
    check(apb_db >= ECHO_TARGET_DB, "train", $sformatf("port %0d: EST_POWER over RES_POWER %.2f dB", port,
          apb_db));
  endtask

  // Data-mode checks from the convergence point to the end
  function void data_check(int port, string name, output real final_db);
    int first;
    int last;
    int errors_seen;
    int symbols;
    int excursion;
    int want;
    real echo_db;
    first = bring_stage_block[port][STAGE_DATA] + converge_blocks;
    last = loops.trace[port].size() - 1;
    want = -bring_offset[port];
    decision_errors(port, first, last, errors_seen, symbols);
    final_db = mse_db(port, last - MSE_WINDOW + 1, last);
    excursion = phase_excursion(port, first, last, want);
    echo_db = bring_echo_db(port, bring_stage_block[port][STAGE_DATA], last);
    $display("%s: port %0d data mode from block %0d, MSE %.2f dB (level^2) over the last %0d blocks, %0d decision errors in %0d symbols from block %0d",
             name, port, bring_stage_block[port][STAGE_DATA], final_db, MSE_WINDOW, errors_seen, symbols,
             first);
    $display("%s: port %0d phase position %0d to %0d steps from the lock, residual echo %.2f dB below the echo in data mode (%.2f dB in the last %0d blocks)",
             name, port, -excursion, excursion, echo_db,
             bring_echo_db(port, last - MSE_WINDOW + 1, last), MSE_WINDOW);
    check(symbols > 0 && errors_seen == 0, "decisions", $sformatf(
          "port %0d: %0d decisions differ from the far-end symbols in %0d", port, errors_seen, symbols));
    check(final_db <= MSE_TARGET_DB, "mse", $sformatf("port %0d: MSE %.2f dB, target %.2f dB", port, final_db,
          MSE_TARGET_DB));
    check(excursion <= PHASE_BOUND, "phase", $sformatf(
          "port %0d: phase position %0d steps from the lock after convergence, bound %0d", port, excursion,
          PHASE_BOUND));
  endfunction

  // Reference traffic on the ports above the bring-up ports, the pool above their regions
  task start_reference(input int first, input int base);
    for (int p = first; p < NUM_PORTS; p++) begin
      cec_cfg_t cfg;
      cfg = reference_cfg(p);
      cfg.base = base + (p - first) * 112;
      start_port(p, cfg, p, 4.0);
    end
  endtask

  // Runs the bring-up sequence on ports 0 to count - 1, each with its own loop, PAM order and feedback taps
  task bring_up(input int count, input int period, input int loop_id[BRINGUP_MAX], input int pam[BRINGUP_MAX],
                input int nfb[BRINGUP_MAX], input int offset[BRINGUP_MAX], input int base);
    real tb_db[BRINGUP_MAX];
    real apb_db[BRINGUP_MAX];
    int region;
    bring_ports = count;
    region = base;
    for (int p = 0; p < count; p++) begin
      bring_enable(p, loop_id[p], period, pam[p], nfb[p], region, offset[p]);
      region += cfg_reserve(bring_cfg[p]);
    end
    run_stage(count, acquire_blocks);

    // Echo training with the far end silent
    for (int p = 0; p < count; p++) bring_stage(p, STAGE_TRAIN, train_cfg(bring_cfg[p]), 0, 0);
    for (int p = 0; p < count; p++) acquire_check(p);
    run_stage(count, train_blocks);
    for (int p = 0; p < count; p++) train_check(p, tb_db[p], apb_db[p]);

    // Data mode with every filter adapting and the loops on
    for (int p = 0; p < count; p++)
      bring_stage(p, STAGE_DATA, data_cfg(bring_cfg[p], ideal_gain(bring_loop[p], bring_lock[p], bring_cfg[p].pam,
                  1.0)), 0, 1);
  endtask

  // bringup: four ports brought up from reset under the reference load on 44 more ports
  task test_bringup();
    int loop_id[BRINGUP_MAX];
    int pam[BRINGUP_MAX];
    int nfb[BRINGUP_MAX];
    int offset[BRINGUP_MAX];
    real final_db;
    real apb_db;
    int position;
    bring_counts();
    watchdog_limit = longint'(acquire_blocks + train_blocks + data_blocks) * 800 + 1_000_000;
    wait_ready();
    mon_check = 1;
    sink_ready_percent = 90;
    bring_preset = 1;
    loop_id = '{0, 0, 0, 2};
    pam = '{0, 2, 2, 0};
    nfb = '{8, 16, 8, 16};
    offset = '{6, -6, 4, -4};
    start_reference(BRINGUP_MAX, 0);
    bring_up(BRINGUP_MAX, 1536, loop_id, pam, nfb, offset, 44 * 112);
    run_stage(BRINGUP_MAX, data_blocks);
    for (int p = 0; p < BRINGUP_MAX; p++) begin
      apb_phase(p, position);
      apb_mse_db(p, apb_db);
      $display("bringup: port %0d PHASE_POS %0d and MSE %.2f dB read over APB", p, position, apb_db);
      check(position >= -bring_offset[p] - PHASE_BOUND && position <= -bring_offset[p] + PHASE_BOUND, "phase",
            $sformatf("port %0d: PHASE_POS %0d, lock at %0d", p, position, -bring_offset[p]));
      check(apb_db <= MSE_TARGET_DB, "mse", $sformatf("port %0d: MSE word gives %.2f dB", p, apb_db));
    end
    finish_traffic();
    for (int p = 0; p < BRINGUP_MAX; p++) begin
      data_check(p, "bringup", final_db);
      loop_status_compare(p);
    end
    check(sb_total_drops == 0, "bringup", $sformatf("%0d overruns", sb_total_drops));
  endtask

  // longrun: one port through bring-up and then data_blocks blocks in data mode
  task test_longrun();
    int loop_id[BRINGUP_MAX];
    int pam[BRINGUP_MAX];
    int nfb[BRINGUP_MAX];
    int offset[BRINGUP_MAX];
    int first;
    int last;
    real reference_db;
    real worst_db;
    real final_db;
    int windows;
    bring_counts();
    if (!$test$plusargs("data_blocks=")) data_blocks = 2000;
    watchdog_limit = longint'(acquire_blocks + train_blocks + data_blocks) * 600 + 1_000_000;
    wait_ready();
    mon_check = 1;
    sink_ready_percent = 90;
    loop_id = '{2, 0, 0, 0};
    pam = '{2, 0, 0, 0};
    nfb = '{16, 0, 0, 0};
    offset = '{5, 0, 0, 0};
    bring_up(1, 1024, loop_id, pam, nfb, offset, 0);
    run_stage(1, data_blocks);
    finish_traffic();
    data_check(0, "longrun", final_db);
    loop_status_compare(0);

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
    check(windows >= 1, "longrun", "no MSE window after convergence");
    check(worst_db <= MSE_DRIFT_DB, "mse-drift", $sformatf("MSE moved %.2f dB between windows", worst_db));
    check(sb_drops[0] == 0, "longrun", $sformatf("%0d overruns", sb_drops[0]));
  endtask

  // loopstep: a step of the sampling phase and then of the far-end level in data mode on two ports
  task test_loopstep();
    int loop_id[BRINGUP_MAX];
    int pam[BRINGUP_MAX];
    int nfb[BRINGUP_MAX];
    int offset[BRINGUP_MAX];
    int phase_step[2];
    real level_step[2];
    int step_block[2][2];
    real before_db[2][2];
    real final_db;
    bring_counts();
    watchdog_limit = longint'(acquire_blocks + train_blocks + data_blocks + 2 * STEP_PULL_IN_BLOCKS + 200) * 600 +
        1_000_000;
    wait_ready();
    mon_check = 1;
    sink_ready_percent = 90;
    loop_id = '{0, 2, 0, 0};
    pam = '{0, 2, 0, 0};
    nfb = '{8, 16, 0, 0};
    offset = '{4, -4, 0, 0};
    phase_step = '{5, -5};
    level_step = '{$pow(10.0, -3.0 / 20.0), $pow(10.0, 3.0 / 20.0)};
    bring_up(2, 1024, loop_id, pam, nfb, offset, 0);
    run_stage(2, data_blocks);

    // Phase step, then the level step once the phase has been pulled in
    for (int kind = 0; kind < 2; kind++) begin
      for (int p = 0; p < 2; p++) begin
        int block;
        block = sb_next[p] + 4;
        before_db[p][kind] = mse_db(p, loops.trace[p].size() - MSE_WINDOW, loops.trace[p].size() - 1);
        plant.port_step(p, sb_epoch_start(p) + 8 * block + 3, (kind == 0) ? phase_step[p] : 0,
                        (kind == 1) ? level_step[p] : 1.0);
        step_block[p][kind] = block;
      end
      run_stage(2, STEP_PULL_IN_BLOCKS + 100);
    end
    finish_traffic();

    for (int p = 0; p < 2; p++) begin
      for (int kind = 0; kind < 2; kind++) begin
        int back;
        int end_block;
        end_block = (kind == 0) ? step_block[p][1] - 1 : loops.trace[p].size() - 1;
        back = -1;
        for (int b = step_block[p][kind]; b + MSE_WINDOW - 1 <= end_block; b++) begin
          if (mse_db(p, b, b + MSE_WINDOW - 1) <= before_db[p][kind] + STEP_RETURN_DB) begin
            back = b + MSE_WINDOW - 1 - step_block[p][kind];
            break;
          end
        end
        $display("loopstep: port %0d %s step at block %0d, MSE %.2f dB before, back within %.1f dB after %0d blocks, %.2f dB at the end of the stretch",
                 p, (kind == 0) ? "phase" : "level", step_block[p][kind], before_db[p][kind], STEP_RETURN_DB,
                 back, mse_db(p, end_block - MSE_WINDOW + 1, end_block));
        check(back >= 0 && back <= STEP_PULL_IN_BLOCKS, "step-return", $sformatf(
              "port %0d %s step: MSE back within %.1f dB after %0d blocks, want %0d or fewer", p,
              (kind == 0) ? "phase" : "level", STEP_RETURN_DB, back, STEP_PULL_IN_BLOCKS));
      end
      check(loops.phase_position(p, loops.trace[p].size() - 1) + bring_offset[p] + phase_step[p] >= -PHASE_BOUND &&
            loops.phase_position(p, loops.trace[p].size() - 1) + bring_offset[p] + phase_step[p] <= PHASE_BOUND,
            "step-phase", $sformatf("port %0d: PHASE_POS %0d after a step of %0d from lock %0d", p,
            loops.phase_position(p, loops.trace[p].size() - 1), phase_step[p], -bring_offset[p]));
      loop_status_compare(p);
    end
  endtask
