  // Timing and gain loop tests, included in the body of cec_tb_tests

  localparam int LOOP_SHORT = 0;  // loop_g04_short.txt

  function int loop_word(int kp, int ki, int agc_step, int thresh, int raw_low, int raw_high, bit pll_on,
                         bit agc_on, bit afe_gain_on);
    return kp | (ki << 5) | (agc_step << 10) | (thresh << 15) | (raw_low << 20) | (raw_high << 24) |
        (int'(pll_on) << 28) | (int'(agc_on) << 29) | (int'(afe_gain_on) << 30);
  endfunction

  function real magnitude(real value);
    return (value < 0.0) ? -value : value;
  endfunction

  // Main cursor of a loop's far-end response at phase 0
  function int farend_cursor(int loop_id);
    int cursor;
    cursor = 0;
    for (int i = 1; i < cec_tb_plant::FAREND_TAPS; i++)
    if (magnitude(plant.farend_path[loop_id][i]) > magnitude(plant.farend_path[loop_id][cursor])) cursor = i;
    return cursor;
  endfunction

  // The loop tests run the equalizer frozen with its cursor on f(1) and f(0) set so that the far-end pulse
  // has no first precursor at phase 0 (Datapath, Timing loop acquisition).
  function real precursor_tap(int loop_id);
    int cursor;
    cursor = farend_cursor(loop_id);
    return -plant.farend_at(loop_id, cursor - 1, 0) / plant.farend_at(loop_id, cursor, 0);
  endfunction

  // First precursor and cursor of the far-end pulse through that equalizer, in full scale
  function real precursor_error(int loop_id, int at_phase);
    int cursor;
    cursor = farend_cursor(loop_id);
    return precursor_tap(loop_id) * plant.farend_at(loop_id, cursor, at_phase) +
        plant.farend_at(loop_id, cursor - 1, at_phase);
  endfunction

  function real cursor_value(int loop_id, int at_phase);
    int cursor;
    cursor = farend_cursor(loop_id);
    return plant.farend_at(loop_id, cursor, at_phase) +
        precursor_tap(loop_id) * plant.farend_at(loop_id, cursor + 1, at_phase);
  endfunction

  // Phase step nearest to the zero of the detector
  function int mm_lock(int loop_id);
    int best;
    best = 0;
    for (int at_phase = -32; at_phase <= 32; at_phase++)
    if (magnitude(precursor_error(loop_id, at_phase)) < magnitude(precursor_error(loop_id, best)))
      best = at_phase;
    return best;
  endfunction

  // Detector gain per block for one step of late sampling (Datapath, Timing loop acquisition), from the
  // slope over the steps either side of the lock
  function real detector_gain(int loop_id, int lock, int pam_code);
    int levels;
    real mean_square;
    levels = 4 << pam_code;
    mean_square = real'(levels * levels - 1) / 3.0;
    return 8.0 * 256.0 * mean_square *
        (precursor_error(loop_id, lock + 1) - precursor_error(loop_id, lock - 1)) / 2.0 /
        cursor_value(loop_id, lock);
  endfunction

  // g that puts the slicer levels on the far-end levels, for a transmit peak scaled by level
  function int ideal_gain(int loop_id, int at_phase, int pam_code, real level);
    return int'(256.0 * real'((4 << pam_code) - 1) / (level * cursor_value(loop_id, at_phase)));
  endfunction

  // Echo taps of the plant at the start phase as the equalizer passes them, the equalizer's two taps,
  // feedback taps and padding zero
  task load_plant_echo(input int port, input cec_cfg_t cfg, input int loop_id, input int at_phase,
                       input real level);
    int kind[8 * 43];
    int levels;
    real f0;
    region_kinds(cfg, kind);
    levels = 4 << cfg.pam;
    f0 = precursor_tap(loop_id);
    for (int i = 0; i < 8 * cfg_rows(cfg); i++) begin
      int value;
      int c;
      int w;
      c = i / 8;
      w = i % 8;
      value = 0;
      if (kind[i] == 1) begin
        int echo_index;
        real through;
        echo_index = 6 * c + w;
        through = 0.0;
        if (echo_index < cec_tb_plant::ECHO_TAPS) through = f0 * plant.echo_at(loop_id, echo_index, at_phase);
        if (echo_index >= 1 && echo_index - 1 < cec_tb_plant::ECHO_TAPS)
          through += plant.echo_at(loop_id, echo_index - 1, at_phase);
        value = int'(through * level * $pow(2.0, real'(24 + cfg.pam)) / real'(levels - 1));
      end else if (kind[i] == 4) value = int'(f0 * real'(1 << 22));
      else if (kind[i] == 2 && 2 * c + w - 6 == 1) value = 1 << 22;
      pool_write(cfg.base + i, value);
    end
    loops.set_equalizer(port, int'(f0 * real'(1 << 22)), 1 << 22);
  endtask

  task start_loop_port(input int port, input cec_cfg_t cfg, input int loop_id, input int at_phase,
                       input real level, input bit farend, input real noise);
    load_plant_echo(port, cfg, loop_id, at_phase, level);
    plant.port_setup(port, loop_id, farend, noise, level);
    plant.port_phase(port, at_phase);
    enable_port(port, cfg);
  endtask

  task run_blocks(input int port, input int count, input longint limit = 2_000_000);
    int target;
    target = sb_blocks[port] + count;
    while (sb_blocks[port] < target && vif.cycle < limit) run_cycles(256);
    check(sb_blocks[port] >= target, "progress", $sformatf(
          "port %0d delivered %0d of %0d blocks", port, sb_blocks[port], target));
  endtask

  function int loop_blocks_arg(int fallback);
    int count;
    if (!$value$plusargs("loop_blocks=%d", count)) count = fallback;
    return count;
  endfunction

  // First block from which the phase position stays within one step of want, or -1
  function int settle_block(int port, int want);
    int last_out;
    last_out = -1;
    foreach (loops.trace[port][b])
    if (loops.phase_position(port, b) < want - 1 || loops.phase_position(port, b) > want + 1) last_out = b;
    return (last_out + 1 < loops.trace[port].size()) ? last_out + 1 : -1;
  endfunction

  // loopphase: acquisition from a static phase offset (Datapath, Timing loop acquisition), port 0
  // sampling eight steps late and port 1 eight steps early
  task test_loopphase();
    cec_cfg_t cfg;
    int blocks;
    int lock;
    real kd;
    int want[2];
    blocks = loop_blocks_arg(256);
    watchdog_limit = longint'(blocks) * 600 + 400_000;
    wait_ready();
    sink_ready_percent = 90;

    lock = mm_lock(LOOP_SHORT);
    kd = detector_gain(LOOP_SHORT, lock, 0);
    $display("loopphase: detector zero at phase %0d, Kd %.1f", lock, kd);
    check(kd >= 60.0 && kd <= 320.0, "loop-phase", $sformatf("plant pulse gives Kd %.1f", kd));

    want = '{-8, 8};
    for (int p = 0; p < 2; p++) begin
      cfg = make_cfg(1024, 80, 8, 0, p * 112, 2, 0, 1, (1 << `CEC_FREEZE_FF) | (1 << `CEC_FREEZE_FB));
      cfg.gain = ideal_gain(LOOP_SHORT, lock, 0, 1.0);
      cfg.loop = loop_word(3, 31, 0, 8, 0, 15, 1, 0, 0);
      start_loop_port(p, cfg, LOOP_SHORT, lock - want[p], 1.0, 1, 2.0);
    end
    run_blocks(0, blocks);
    run_blocks(1, blocks - sb_blocks[1]);
    finish_traffic();

    for (int p = 0; p < 2; p++) begin
      int settled;
      int in_flight;
      real first_db;
      real last_db;
      settled = settle_block(p, want[p]);

      // A command of block k travels with the last symbol of block k+2, so the commands of the last
      // blocks may not have reached the AFE when the traffic stops
      in_flight = 0;
      foreach (loops.trace[p][b]) begin
        if (sb_start[p] + 8 * (b + 2) + 7 < plant.sent[p]) continue;
        if (loops.trace[p][b].code[1:0] == 1) in_flight++;
        if (loops.trace[p][b].code[1:0] == 3) in_flight--;
      end
      first_db = loops.error_db(p, 0, 7);
      last_db = loops.error_db(p, blocks - 128, blocks - 1);
      $display("loopphase: port %0d PHASE_POS %0d at the end, within %0d +- 1 from block %0d, error %.2f dB then %.2f dB",
               p, loops.phase_position(p, loops.trace[p].size() - 1), want[p], settled, first_db, last_db);
      check(settled >= 0 && settled <= 64, "loop-phase", $sformatf(
            "port %0d: phase position within %0d +- 1 from block %0d, want block 64 or earlier", p, want[p],
            settled));
      check(plant.phase[p] - (lock - want[p]) == loops.phase_position(p, loops.trace[p].size() - 1) - in_flight,
            "loop-phase", $sformatf("port %0d: AFE moved %0d steps, PHASE_POS %0d with %0d still on the way", p,
            plant.phase[p] - (lock - want[p]), loops.phase_position(p, loops.trace[p].size() - 1), in_flight));
      check(last_db <= first_db - 1.0, "loop-phase", $sformatf(
            "port %0d: slicer error %.2f dB in blocks 0-7, %.2f dB in the last 128", p, first_db, last_db));
      check(sb_drops[p] == 0, "loop-phase", $sformatf("port %0d dropped %0d blocks", p, sb_drops[p]));
    end

    // Status words of both ports against the model
    for (int p = 0; p < 2; p++) begin
      int status[5];
      bit [31:0] word;
      cec_model_loop_status(p, status);
      for (int w = 0; w < 5; w++) begin
        apb_read(STAT_BASE + 16'(p) * `CEC_PORT_REG_STRIDE + 16'(4 * w), word);
        check(word == 32'(status[w]), "loop-status", $sformatf(
              "port %0d status word %0d reads %08x, model %08x", p, w, word, status[w]));
      end
    end
  endtask

  // looplock: acquisition as in loopphase, with the phase window set. Port 0 starts eight steps late under
  // WINDOW 3 around CENTER 0 and port 1 eight steps early under WINDOW 5 around CENTER -2, so both stop
  // three steps out and refuse the commands after that. Port 2 runs the AGC with a gain far too high and
  // AGC_STEP 0, so the AGC overshoots and clamps g.
  task test_looplock();
    cec_cfg_t cfg;
    int blocks;
    int lock;
    int want[2];
    int window[2];
    int center[2];
    blocks = loop_blocks_arg(256);
    watchdog_limit = longint'(blocks) * 600 + 400_000;
    wait_ready();
    sink_ready_percent = 90;
    lock = mm_lock(LOOP_SHORT);

    want = '{-8, 8};
    window = '{3, 5};
    center = '{0, -2};
    for (int p = 0; p < 2; p++) begin
      cfg = make_cfg(1024, 80, 8, 0, p * 112, 2, 0, 1, (1 << `CEC_FREEZE_FF) | (1 << `CEC_FREEZE_FB));
      cfg.gain = ideal_gain(LOOP_SHORT, lock, 0, 1.0);
      cfg.loop = loop_word(3, 31, 0, 8, 0, 15, 1, 0, 0);
      cfg.lock = lock_word(window[p], center[p]);
      start_loop_port(p, cfg, LOOP_SHORT, lock - want[p], 1.0, 1, 2.0);
    end
    cfg = make_cfg(1024, 80, 8, 0, 224, 2, 0, 1, (1 << `CEC_FREEZE_FF) | (1 << `CEC_FREEZE_FB));
    cfg.gain = 200_000;
    cfg.loop = loop_word(3, 31, 0, 8, 0, 15, 0, 1, 0);
    start_loop_port(2, cfg, LOOP_SHORT, lock, 1.0, 1, 2.0);
    run_blocks(0, blocks);
    run_blocks(1, blocks - sb_blocks[1]);
    finish_traffic();

    for (int p = 0; p < 3; p++) begin
      int edge_blocks;
      int clamp_blocks;
      int last;
      int moved;
      int low;
      int high;
      bit [31:0] flags;
      flags = 32'(cec_model_flags(p));
      edge_blocks  = 0;
      clamp_blocks = 0;
      foreach (loops.trace[p][b]) begin
        if (loops.trace[p][b].lock_status[`CEC_LOOP_LOCK_EDGE]) edge_blocks++;
        if (loops.trace[p][b].lock_status[`CEC_LOOP_LOCK_CLAMP]) clamp_blocks++;
      end
      last = loops.trace[p].size() - 1;
      $display("looplock: port %0d PHASE_POS %0d at the end, EDGE in %0d and CLAMP in %0d of %0d blocks, flags %06b",
               p, loops.phase_position(p, last), edge_blocks, clamp_blocks, last + 1, flags[FLAG_BITS-1:0]);
      loop_status_compare(p);
      if (p < 2) begin
        check(edge_blocks > 0 && flags[`CEC_FLAG_LOCK], "stimulus", $sformatf(
              "port %0d: the model refused no phase command", p));
        check(loops.phase_position(p, last) == center[p] + (want[p] < 0 ? -window[p] : window[p]), "loop-lock",
              $sformatf("port %0d: PHASE_POS %0d at the end, want the window edge %0d", p,
              loops.phase_position(p, last), center[p] + (want[p] < 0 ? -window[p] : window[p])));

        // The phase commands that the AFE took never leave the window
        moved = 0;
        low = 0;
        high = 0;
        foreach (plant.cmd_taken[p][i]) begin
          if (plant.cmd_taken[p][i].code[1:0] == 2'b01) moved++;
          if (plant.cmd_taken[p][i].code[1:0] == 2'b11) moved--;
          low  = min2(low, moved);
          high = max2(high, moved);
        end
        check(low >= center[p] - window[p] && high <= center[p] + window[p], "loop-lock", $sformatf(
              "port %0d: AFE moved from %0d to %0d steps, window %0d around %0d", p, low, high, window[p],
              center[p]));
      end else begin
        check(clamp_blocks > 0 && flags[`CEC_FLAG_SAT], "stimulus", $sformatf(
              "port %0d: the model's AGC clamped g in %0d blocks", p, clamp_blocks));
      end
    end

    // LOCK raises irq through IRQ_ENABLE bit 6 alone, and clearing it on both ports drops irq
    apb_write(REG_IRQ_ENABLE, 32'(1 << `CEC_IRQ_LOCK));
    irq_compare("with LOCK enabled");
    check(vif.irq, "irq", "irq low with LOCK set and enabled");
    flags_clear(0, 1 << `CEC_FLAG_LOCK);
    flags_clear(1, 1 << `CEC_FLAG_LOCK);
    flags_compare(0, "after LOCK was cleared");
    flags_compare(1, "after LOCK was cleared");
    irq_compare("after LOCK was cleared");
    check(!vif.irq, "irq", "irq high after LOCK was cleared");
    apb_write(REG_IRQ_ENABLE, 32'h0);
  endtask

  // Phase positions that the phase commands taken by the AFE went through. A step that ends more than WINDOW
  // from CENTER must have moved towards it, and each one that did not is counted. Only steps taken with run
  // symbols from first to before last count, while the position follows every step of the run.
  function int window_breaks(int port, int window, int center, output int low, output int high, input int first = 0,
                             input int last = 32'h7fff_ffff);
    int position;
    int count;
    position = 0;
    low = 0;
    high = 0;
    count = 0;
    foreach (plant.cmd_taken[port][i]) begin
      int next;
      int code;
      int symbol;
      if (plant.cmd_taken[port][i].symbol < sb_start[port]) continue;
      symbol = plant.cmd_taken[port][i].symbol - sb_start[port];
      code = plant.cmd_taken[port][i].code & 3;
      next = position + ((code == 1) ? 1 : (code == 3) ? -1 : 0);
      if (next != position && window > 0 && (next - center > window || center - next > window) &&
          (next - center) * (next - center) >= (position - center) * (position - center) && symbol >= first &&
          symbol < last)
        count++;
      position = next;
      low = min2(low, position);
      high = max2(high, position);
    end
    return count;
  endfunction

  // Commands the AFE took from a port, as symbol within the run and code
  function void taken_list(int port, output int taken[$]);
    taken.delete();
    foreach (plant.cmd_taken[port][i])
    if (plant.cmd_taken[port][i].symbol >= sb_start[port]) begin
      taken.push_back(plant.cmd_taken[port][i].symbol - sb_start[port]);
      taken.push_back(plant.cmd_taken[port][i].code);
    end
  endfunction

  task read_lock_status(input int port, output bit [31:0] word);
    apb_read(stat_reg(port, STAT_LOCK), word);
  endtask

  // Loop words, LOCK_STATUS and flags of a paused port against the model
  task paused_compare(input int port, input string when);
    loop_status_compare(port);
    flags_compare(port, when);
  endtask

  // lockwin: the phase window seen at the ports. Ports 0 and 1 start eight steps late and early under WINDOW 3
  // around CENTER 0, port 2 starts late and outside WINDOW 2 around CENTER -4 and later widens its window at
  // the edge, and port 3 has WINDOW 0 with a CENTER set and must run exactly as its twin, port 4, with LOCK at
  // its reset value.
  task test_lockwin();
    localparam int PORTS = 5;
    localparam int TWIN_STREAM = 950;
    localparam int WIDE_WINDOW = 6;
    localparam int LATE_LOCK = -8;
    cec_cfg_t cfg;
    int reason;
    int widened;
    int breaks;
    int lock;
    int start[PORTS];
    int window[PORTS];
    int center[PORTS];
    int pinned[PORTS];
    int position;
    int low;
    int high;
    int differ;
    int common;
    int taken_window_off[$];
    int taken_reset[$];
    bit [31:0] word;
    bit [31:0] saved[3];
    watchdog_limit = 900_000;
    wait_ready();
    mon_check = 1;
    sink_ready_percent = 90;
    lock = mm_lock(LOOP_SHORT);

    // LOCK register: reset value, read-write fields, other bits zero, no effect on its neighbours
    for (int p = 0; p < NUM_PORTS; p += 47) begin
      apb_read(port_reg(p, PREG_LOCK), word);
      check(word == 0, "lock-register", $sformatf("port %0d LOCK reads %08x after reset", p, word));
    end
    apb_read(port_reg(20, PREG_LOOP), saved[0]);
    apb_read(port_reg(20, PREG_MON), saved[1]);
    apb_read(port_reg(20, PREG_GAIN), saved[2]);
    apb_write(port_reg(20, PREG_LOCK), 32'hffff_ffff);
    apb_read(port_reg(20, PREG_LOCK), word);
    check(word == 32'hffff_003f, "lock-register", $sformatf("LOCK reads %08x after writing ones", word));
    apb_write(port_reg(20, PREG_LOCK), 32'h8001_ffd5);
    apb_read(port_reg(20, PREG_LOCK), word);
    check(word == 32'h8001_0015, "lock-register", $sformatf("LOCK reads %08x after writing 8001ffd5", word));
    apb_read(port_reg(21, PREG_LOCK), word);
    check(word == 0, "lock-register", $sformatf("LOCK of port 21 reads %08x", word));
    apb_read(port_reg(20, PREG_LOOP), word);
    check(word == saved[0], "lock-register", "LOOP changed by a LOCK write");
    apb_read(port_reg(20, PREG_MON), word);
    check(word == saved[1], "lock-register", "MON changed by a LOCK write");
    apb_read(port_reg(20, PREG_GAIN), word);
    check(word == saved[2], "lock-register", "GAIN changed by a LOCK write");
    apb_write(port_reg(20, PREG_LOCK), 32'h0);
    apb_read(port_reg(20, PREG_LOCK), word);
    check(word == 0, "lock-register", $sformatf("LOCK reads %08x after writing zero", word));
    read_lock_status(20, word);
    check(word == 0, "lock-register", $sformatf("LOCK_STATUS of a port never enabled reads %08x", word));

    // Ports 3 and 4 get the same symbols and noise
    start = '{lock + 8, lock - 8, lock + 8, lock + 8, lock + 8};
    window = '{3, 3, 2, 0, 0};
    center = '{0, 0, -4, -5, 0};
    for (int p = 0; p < PORTS; p++) begin
      cfg = make_cfg(1024, 80, 8, 0, p * 112, 2, 0, 1, (1 << `CEC_FREEZE_FF) | (1 << `CEC_FREEZE_FB));
      cfg.gain = ideal_gain(LOOP_SHORT, lock, 0, 1.0);
      cfg.loop = loop_word(3, 31, 0, 8, 0, 15, 1, 0, 0);
      cfg.lock = (p == 4) ? 0 : lock_word(window[p], center[p]);
      if (p >= 3) plant.port_reseed(p, TWIN_STREAM);
      start_loop_port(p, cfg, LOOP_SHORT, start[p], 1.0, 1, 2.0);
    end
    pinned = '{-3, 3, -6, 0, 0};
    run_blocks(0, 96);
    for (int p = 0; p < PORTS; p++) pause_port(p);

    // Stopped at the edge: PHASE_POS there, EDGE and LOCK set, nothing on the ports without a window
    for (int p = 0; p < PORTS; p++) begin
      apb_phase(p, position);
      read_lock_status(p, word);
      paused_compare(p, "at the first pause");
      $display("lockwin: port %0d WINDOW %0d CENTER %0d, PHASE_POS %0d and LOCK_STATUS %0x after %0d blocks", p,
               window[p], center[p], position, word, sb_next[p]);
      if (p < 3) begin
        check(position == pinned[p], "lock-window", $sformatf("port %0d: PHASE_POS %0d, want the edge %0d", p,
              position, pinned[p]));
        check(word == 32'(1 << `CEC_LOOP_LOCK_EDGE), "lock-window", $sformatf(
              "port %0d: LOCK_STATUS %08x at the edge, want EDGE", p, word));
      end else begin
        check(position >= -9 && position <= -7, "lock-window", $sformatf(
              "port %0d without a window: PHASE_POS %0d, want -8 +- 1", p, position));
        check(word == 0, "lock-window", $sformatf("port %0d without a window: LOCK_STATUS %08x", p, word));
      end
      apb_read(port_reg(p, PREG_STATUS), word);
      check(word[`CEC_FLAG_LOCK] == (p < 3), "lock-flag", $sformatf("port %0d: PORT_STATUS %03x", p, word[11:0]));
      check(word[`CEC_FLAG_LOCK-1:0] == 0, "stimulus", $sformatf("port %0d: other flags %05b", p,
            word[`CEC_FLAG_LOCK-1:0]));
    end
    check(settle_block(3, -8) >= 0 && settle_block(3, -8) <= 64, "lock-window", $sformatf(
          "port 3 without a window within -8 +- 1 from block %0d, want 64 or earlier", settle_block(3, -8)));

    // The interrupt follows IRQ_ENABLE bit 6
    apb_write(REG_IRQ_ENABLE, 32'h0);
    irq_compare("with LOCK set and no cause enabled");
    apb_read(REG_IRQ_STATUS, word);
    check(word[`CEC_IRQ_LOCK] && !vif.irq, "lock-irq", $sformatf("IRQ_STATUS %02x and irq %0d with nothing enabled",
          word[`CEC_IRQ_W-1:0], vif.irq));
    apb_write(REG_IRQ_ENABLE, 32'(1 << `CEC_IRQ_LOCK));
    apb_read(REG_IRQ_ENABLE, word);
    check(word == 32'(1 << `CEC_IRQ_LOCK), "lock-irq", $sformatf("IRQ_ENABLE reads %08x", word));
    irq_compare("with LOCK enabled");
    apb_read(REG_IRQ_PORTS_LO, word);
    check(vif.irq && word == 32'h7, "lock-irq", $sformatf("irq %0d and IRQ_PORTS_LO %08x with LOCK enabled, want ports 0 to 2",
          vif.irq, word));
    apb_write(REG_IRQ_ENABLE, 32'(((1 << `CEC_IRQ_W) - 1) & ~(1 << `CEC_IRQ_LOCK) & ~(1 << `CEC_IRQ_COMMIT)));
    irq_compare("with every cause but LOCK enabled");
    check(!vif.irq, "lock-irq", "irq high with every cause but LOCK enabled");
    apb_write(REG_IRQ_ENABLE, 32'(1 << `CEC_IRQ_LOCK));

    // Ones to the other flags leave LOCK set, a one to bit 5 clears it. Port 2 stays at its edge.
    flags_clear(2, ((1 << FLAG_BITS) - 1) & ~(1 << `CEC_FLAG_LOCK));
    apb_read(port_reg(2, PREG_STATUS), word);
    check(word[`CEC_FLAG_LOCK], "lock-flag", "LOCK cleared by writing one to the other flags");
    flags_clear(2, 1 << `CEC_FLAG_LOCK);
    apb_read(port_reg(2, PREG_STATUS), word);
    check(!word[`CEC_FLAG_LOCK], "lock-flag", "LOCK still set after writing one to bit 5");
    apb_read(REG_IRQ_PORTS_LO, word);
    check(word == 32'h3, "lock-irq", $sformatf("IRQ_PORTS_LO %08x after clearing port 2, want ports 0 and 1", word));
    irq_compare("after clearing LOCK of port 2");

    // The line moves eight steps towards CENTER on ports 0 and 1, which puts their lock three steps inside
    // the window, so their loops send commands back
    plant.port_step(0, plant.sent[0], -8, 1.0);
    plant.port_step(1, plant.sent[1], 8, 1.0);
    for (int p = 0; p < PORTS; p++) resume_port(p);
    run_blocks(0, 64);
    for (int p = 0; p < PORTS; p++) pause_port(p);

    for (int p = 0; p < PORTS; p++) begin
      apb_phase(p, position);
      read_lock_status(p, word);
      paused_compare(p, "at the second pause");
      $display("lockwin: port %0d PHASE_POS %0d and LOCK_STATUS %0x after %0d blocks", p, position, word, sb_next[p]);
      if (p < 2) begin
        check(word == 0, "lock-window", $sformatf("port %0d: LOCK_STATUS %08x after the command back", p, word));
        check((p == 0) ? position > pinned[p] && position <= center[p] + window[p] :
              position < pinned[p] && position >= center[p] - window[p], "lock-window", $sformatf(
              "port %0d: PHASE_POS %0d after the line moved back, want inside the edge %0d", p, position, pinned[p]));
      end else if (p == 2) begin
        check(position == pinned[p] && word == 32'(1 << `CEC_LOOP_LOCK_EDGE), "lock-window", $sformatf(
              "port 2: PHASE_POS %0d and LOCK_STATUS %08x, want the edge and EDGE", position, word));
        apb_read(port_reg(p, PREG_STATUS), word);
        check(word[`CEC_FLAG_LOCK], "lock-flag", "port 2: LOCK not set again by refusals after the clear");
      end
    end

    // LOCK stays set until cleared, also on the ports back inside the window
    for (int p = 0; p < 3; p++) flags_clear(p, 1 << `CEC_FLAG_LOCK);
    irq_compare("after clearing LOCK of ports 0 to 2");
    check(!vif.irq, "lock-irq", "irq high after every LOCK flag was cleared");
    apb_write(REG_IRQ_ENABLE, 32'h0);
    for (int p = 0; p < PORTS; p++) resume_port(p);
    run_blocks(0, 16);
    for (int p = 0; p < PORTS; p++) pause_port(p);

    // Port 2, still pinned at its edge, commits WINDOW 6 around the same CENTER, which takes in its lock. The
    // next phase command is then sent and clears EDGE, and the loop settles at the lock with no refusal.
    apb_phase(2, position);
    read_lock_status(2, word);
    paused_compare(2, "before the wider window");
    check(position == pinned[2] && word == 32'(1 << `CEC_LOOP_LOCK_EDGE), "stimulus", $sformatf(
          "port 2: PHASE_POS %0d and LOCK_STATUS %08x before the wider window, want the edge and EDGE", position, word));
    flags_clear(2, 1 << `CEC_FLAG_LOCK);
    cfg = tb_active[2];
    cfg.lock = lock_word(WIDE_WINDOW, center[2]);
    commit(2, cfg, reason);
    check(reason == REASON_NONE, "commit", $sformatf("port 2 wider window refused with %0d", reason));
    widened = plant.sent[2] - sb_epoch_start(2);
    resume_port(2);
    settle(2);
    run_blocks(2, 48);
    finish_traffic();
    apb_phase(2, position);
    read_lock_status(2, word);
    $display("lockwin: port 2 PHASE_POS %0d and LOCK_STATUS %0x after the wider window from symbol %0d, %0d blocks",
             position, word, widened, sb_next[2]);
    check(position >= LATE_LOCK - 1 && position <= LATE_LOCK + 1 && word == 0, "lock-window-wide", $sformatf(
          "port 2 under WINDOW %0d: PHASE_POS %0d and LOCK_STATUS %08x, want %0d +- 1 and none", WIDE_WINDOW, position,
          word, LATE_LOCK));
    apb_read(port_reg(2, PREG_STATUS), word);
    check(!word[`CEC_FLAG_LOCK], "lock-window-wide", "port 2: LOCK set by a refusal under the wider window");
    breaks = window_breaks(2, WIDE_WINDOW, center[2], low, high, widened);
    check(breaks == 0 && low < pinned[2], "lock-window-wide", $sformatf(
          "port 2: %0d phase commands moved away from CENTER %0d past WINDOW %0d, lowest position %0d", breaks,
          center[2], WIDE_WINDOW, low));

    // The phase commands that the AFE took never left a window
    for (int p = 0; p < 3; p++) begin
      breaks = window_breaks(p, window[p], center[p], low, high, 0, (p == 2) ? widened : 32'h7fff_ffff);
      $display("lockwin: port %0d phase commands taken moved the AFE between %0d and %0d", p, low, high);
      check(breaks == 0, "lock-window", $sformatf("port %0d: %0d phase commands moved away from CENTER %0d past WINDOW %0d",
            p, breaks, center[p], window[p]));
    end

    // WINDOW 0 with a CENTER set changes nothing
    differ = 0;
    for (int b = 0; b < loops.trace[3].size() && b < loops.trace[4].size(); b++)
      if (loops.trace[3][b].seen_data != loops.trace[4][b].seen_data || loops.trace[3][b].seen_user != loops.trace[4][b].seen_user)
        differ++;
    taken_list(3, taken_window_off);
    taken_list(4, taken_reset);

    // The twins stop a few blocks apart, so only the blocks both ran are compared
    common = 8 * ((loops.trace[3].size() < loops.trace[4].size()) ? loops.trace[3].size() : loops.trace[4].size());
    while (taken_window_off.size() > 0 && taken_window_off[taken_window_off.size() - 2] >= common) begin
      void'(taken_window_off.pop_back());
      void'(taken_window_off.pop_back());
    end
    while (taken_reset.size() > 0 && taken_reset[taken_reset.size() - 2] >= common) begin
      void'(taken_reset.pop_back());
      void'(taken_reset.pop_back());
    end
    $display("lockwin: ports 3 and 4 ran %0d and %0d blocks, %0d differ, %0d and %0d commands taken",
             loops.trace[3].size(), loops.trace[4].size(), differ, taken_window_off.size() / 2, taken_reset.size() / 2);
    check(loops.trace[3].size() > 100 && loops.trace[4].size() > 100 && differ == 0, "lock-window-off", $sformatf(
          "%0d blocks of WINDOW 0 with CENTER -5 differ from those of LOCK at reset", differ));
    check(taken_window_off.size() > 0 && taken_window_off == taken_reset, "lock-window-off",
          "the AFE took other commands with WINDOW 0 and CENTER -5 than with LOCK at reset");
  endtask

  // gainclamp: the AGC driven into both ends of g. Port 0 starts near 2^18 - 1 on a silent line, so every
  // update raises g until it clamps, and then a far end that is too loud pulls it down. Port 1 starts at
  // about three times the gain its level needs with AGC_STEP 0, so an update falls below 1 and the next
  // one, at g = 1, climbs out again.
  task test_gainclamp();
    localparam int GAIN_TOP = (1 << 18) - 1;
    // With AGC_STEP 0 the AGC overshoots and oscillates with a growing swing at this level, and the error of
    // a block at g = 4097 still stays below the 8 levels at which eg saturates
    localparam real LOW_LEVEL = 3.1;
    cec_cfg_t cfg[2];
    int lock;
    int ideal;
    int status[5];
    int sat_beats;
    int seen_clamp;
    int seen_free;
    bit [31:0] word;
    bit [31:0] flags;
    watchdog_limit = 600_000;
    wait_ready();
    mon_check = 1;
    sink_ready_percent = 90;
    lock = mm_lock(LOOP_SHORT);
    ideal = ideal_gain(LOOP_SHORT, lock, 0, 1.0);

    // High end: AGC_STEP 4 raises g by about 250 a block on a silent line
    cfg[0] = make_cfg(1024, 80, 8, 0, 0, 2, 0, 1, 7);
    cfg[0].gain = GAIN_TOP - 12 * 256;
    cfg[0].loop = loop_word(0, 31, 4, 20, 0, 15, 0, 1, 0);
    plant.tx_silent[0] = 1;
    start_loop_port(0, cfg[0], LOOP_SHORT, lock, real'(ideal) * 2.5 / real'(GAIN_TOP), 0, 1.0);
    stop_at_block(0);
    run_cycles(cfg[0].period / 2 + 1500);
    paused_compare(0, "after block 0");
    read_lock_status(0, word);
    read_loop_status(0, status);
    flags = 32'(cec_model_flags(0));
    $display("gainclamp: port 0 g %0d and LOCK_STATUS %0x after %0d blocks", status[0], word, sb_next[0]);
    check(word == 0 && status[0] > cfg[0].gain && status[0] < GAIN_TOP && !flags[`CEC_FLAG_SAT], "stimulus",
          $sformatf("port 0: g %0d, LOCK_STATUS %08x and flags %06b before the clamp", status[0], word,
          flags[FLAG_BITS-1:0]));

    resume_port(0);
    wait_blocks(0, 24);
    pause_port(0);
    paused_compare(0, "at the top clamp");
    read_lock_status(0, word);
    read_loop_status(0, status);
    apb_read(port_reg(0, PREG_STATUS), flags);
    $display("gainclamp: port 0 g %0d and LOCK_STATUS %0x after %0d blocks", status[0], word, sb_next[0]);
    check(status[0] == GAIN_TOP && word == 32'(1 << `CEC_LOOP_LOCK_CLAMP) && flags[`CEC_FLAG_SAT], "gain-clamp",
          $sformatf("port 0: g %0d, LOCK_STATUS %08x and SAT %0d at the top, want 2^18 - 1, CLAMP and SAT", status[0],
          word, flags[`CEC_FLAG_SAT]));
    flags_clear(0, 1 << `CEC_FLAG_SAT);

    // A far end 2.5 times too loud for g pulls it down without a clamp, which clears CLAMP and leaves SAT clear
    plant.farend_on[0] = 1;
    resume_port(0);
    wait_blocks(0, 8);
    pause_port(0);
    paused_compare(0, "after the far end started");
    read_lock_status(0, word);
    read_loop_status(0, status);
    apb_read(port_reg(0, PREG_STATUS), flags);
    $display("gainclamp: port 0 g %0d and LOCK_STATUS %0x after %0d blocks with the far end on", status[0], word,
             sb_next[0]);
    check(status[0] < GAIN_TOP && word == 0 && !flags[`CEC_FLAG_SAT], "gain-clamp", $sformatf(
          "port 0: g %0d, LOCK_STATUS %08x and SAT %0d after updates that do not clamp", status[0], word,
          flags[`CEC_FLAG_SAT]));

    // Low end, one block at a time until both a clamped and a free update have been read
    cfg[1] = make_cfg(1024, 80, 8, 0, 112, 2, 0, 1, 7);
    cfg[1].gain = 4000;
    cfg[1].loop = loop_word(0, 31, 0, 20, 0, 15, 0, 1, 0);
    plant.tx_silent[1] = 1;
    start_loop_port(1, cfg[1], LOOP_SHORT, lock, real'(ideal) * LOW_LEVEL / real'(cfg[1].gain), 1, 1.0);
    seen_clamp = 0;
    seen_free = 0;
    for (int i = 0; i < 16 && (seen_clamp == 0 || seen_free == 0); i++) begin
      if (i > 0) begin
        resume_port(1);
        wait_symbols(1, 1);
      end
      stop_at_block(1);
      run_cycles(cfg[1].period / 2 + 1500);
      paused_compare(1, $sformatf("after block %0d", sb_next[1] - 1));
      read_lock_status(1, word);
      read_loop_status(1, status);
      apb_read(port_reg(1, PREG_STATUS), flags);
      $display("gainclamp: port 1 g %0d and LOCK_STATUS %0x after %0d blocks", status[0], word, sb_next[1]);
      if (word[`CEC_LOOP_LOCK_CLAMP]) begin
        seen_clamp++;
        check(status[0] == 1 && flags[`CEC_FLAG_SAT], "gain-clamp", $sformatf(
              "port 1: g %0d and SAT %0d with CLAMP set at the bottom, want 1 and SAT", status[0], flags[`CEC_FLAG_SAT]));
      end else if (seen_clamp > 0) seen_free++;
    end
    check(seen_clamp > 0 && seen_free > 0, "gain-clamp", $sformatf(
          "port 1: CLAMP read set %0d times and clear after a clamp %0d times", seen_clamp, seen_free));
    resume_port(0);
    resume_port(1);
    run_blocks(1, 8);
    finish_traffic();

    // SAT came from the clamp alone
    sat_beats = 0;
    for (int p = 0; p < 2; p++)
      foreach (loops.trace[p][b]) for (int s = 0; s < 8; s++) if (loops.trace[p][b].seen_user[s][5]) sat_beats++;
    check(sat_beats == 0, "stimulus", $sformatf("%0d beats carry TUSER bit 5", sat_beats));
  endtask

  // loopagc: echo training, then data mode with the slicer gain 6 dB high on port 0 and 6 dB low on port 1.
  // Port 0's raw level makes the AFE step its gain down and port 1's makes it step up. The AGC must correct
  // g, and the residual echo must stay where training left it.
  task test_loopagc();
    localparam int WINDOW = 96;
    cec_cfg_t cfg[2];
    real level[2];
    int ideal[2];
    int data_start[2];
    int blocks;
    int lock;
    blocks = loop_blocks_arg(2 * WINDOW);
    watchdog_limit = longint'(blocks + 2 * WINDOW) * 600 + 400_000;
    wait_ready();
    sink_ready_percent = 90;
    lock = mm_lock(LOOP_SHORT);
    level = '{1.0, 0.25};

    // Training from the plant's echo taps with noise 60 dB below the echo, far end silent
    for (int p = 0; p < 2; p++) begin
      ideal[p] = ideal_gain(LOOP_SHORT, lock, 0, level[p]);
      cfg[p] = make_cfg(1024, 80, 8, 0, p * 112, 1, 0, 1, (1 << `CEC_FREEZE_FF) | (1 << `CEC_FREEZE_FB));
      cfg[p].ec_start = 7;
      cfg[p].ec_final = 7;
      cfg[p].gain = (p == 0) ? 2 * ideal[p] : ideal[p] / 2;
      cfg[p].loop = (p == 0) ? loop_word(0, 31, 5, 20, 0, 12, 0, 1, 1) : loop_word(0, 31, 5, 20, 4, 15, 0, 1, 1);
      start_loop_port(p, cfg[p], LOOP_SHORT, lock, level[p], 0, echo_rms(LOOP_SHORT, 0) * level[p] * 3.0e-3);
    end
    run_blocks(0, 64);

    // Echo taps frozen and the far end on, still in training
    for (int p = 0; p < 2; p++) begin
      cfg[p].freeze = 7;
      commit_loops(p, cfg[p]);
      plant.farend_on[p] = 1;
    end
    run_blocks(0, WINDOW + 2);

    // Data mode: AGC and AFE gain loop run
    for (int p = 0; p < 2; p++) begin
      cfg[p].mode = 2;
      commit_loops(p, cfg[p]);
      data_start[p] = sb_events_block(p);
    end
    run_blocks(0, blocks + data_start[0] - sb_blocks[0]);
    run_blocks(1, blocks + data_start[1] - sb_blocks[1]);
    finish_traffic();

    for (int p = 0; p < 2; p++) begin
      int last;
      int steps;
      int moved;
      real before_db;
      real after_db;
      real echo_before_db;
      real echo_after_db;
      real reduction_db;
      real gain_error_db;
      last = loops.trace[p].size() - 1;
      before_db = loops.residual_db(p, data_start[p] - WINDOW, data_start[p] - 1, 1);
      after_db = loops.residual_db(p, last - WINDOW + 1, last, 1);
      echo_before_db = loops.residual_db(p, data_start[p] - WINDOW, data_start[p] - 1);
      echo_after_db = loops.residual_db(p, last - WINDOW + 1, last);
      reduction_db = loops.echo_reduction_db(p, data_start[p] - WINDOW, data_start[p] - 1);
      gain_error_db = 20.0 * $log10(real'(loops.live_gain(p, last)) / real'(ideal[p]));
      steps = loops.commands_taken(p, 12);
      moved = plant.afe_gain_log[p][sb_start[p]+8*(last-WINDOW+1)];
      $display("loopagc: port %0d echo reduction %.2f dB in training, residual echo %.2f dB then %.2f dB with the sample rounding, %.2f dB then %.2f dB without (LSB^2)",
               p, reduction_db, before_db, after_db, echo_before_db, echo_after_db);
      $display("loopagc: port %0d g %0d at the end, ideal %0d (%.2f dB), AFE gain position %0d at the window and %0d at the end, %0d gain steps",
               p, loops.live_gain(p, last), ideal[p], gain_error_db, moved, plant.afe_gain[p], steps);
      check(reduction_db >= 60.0, "stimulus", $sformatf("port %0d training reached only %.2f dB", p,
            reduction_db));
      check((p == 0) ? moved < 0 : moved > 0, "stimulus", $sformatf(
            "port %0d: AFE gain position %0d before the measurement window", p, moved));
      check(after_db <= before_db + 1.0 && after_db >= before_db - 1.0, "loop-agc", $sformatf(
            "port %0d: residual echo %.2f dB before the AFE gain steps, %.2f dB after", p, before_db,
            after_db));
      check(magnitude(gain_error_db) <= 1.0, "loop-agc", $sformatf(
            "port %0d: g %0d ends %.2f dB from the ideal %0d", p, loops.live_gain(p, last), gain_error_db,
            ideal[p]));
      check(sb_drops[p] == 0, "loop-agc", $sformatf("port %0d dropped %0d blocks", p, sb_drops[p]));
    end
  endtask

  // Commit of a running port, applied from its next block, and settled
  task commit_loops(input int port, input cec_cfg_t cfg);
    int reason;
    commit(port, cfg, reason);
    check(reason == REASON_NONE, "commit", $sformatf("port %0d refused with %0d", port, reason));
    settle(port);
  endtask

  // Block from which the newest configuration event of the port applies
  function int sb_events_block(int port);
    int block;
    block = -1;
    foreach (sb_events[port][i]) if (sb_events[port][i].kind == EV_CFG) block = sb_events[port][i].block;
    if (block < 0) block = sb_next[port];
    return block;
  endfunction

  // Loop status words of every traced block within [first, last] must equal those at first
  function bit status_held(int port, int first, int last);
    for (int b = first + 1; b <= last && b < loops.trace[port].size(); b++)
    for (int w = 0; w < 5; w++) if (loops.trace[port][b].status[w] != loops.trace[port][first].status[w]) return 0;
    return 1;
  endfunction

  // Soft value of a block without feedback taps, from the gain and z (Datapath, Arithmetic)
  function int soft_of(int g, int z);
    longint y;
    longint value;
    y = (longint'(g) * longint'(z) + 2048) >>> 12;
    y = (y > 64'sd8388607) ? 64'sd8388607 : (y < -64'sd8388608) ? -64'sd8388608 : y;
    value = (y + 128) >>> 8;
    return (value > 32767) ? 32767 : (value < -32768) ? -32768 : int'(value);
  endfunction

  // Blocks [first, last] of a port against the soft values that gain g gives, or the count that differ
  function int soft_mismatches(int port, int first, int last, int g);
    int count;
    count = 0;
    for (int b = first; b <= last && b < loops.trace[port].size(); b++) begin
      if (loops.trace[port][b].dropped) continue;
      for (int s = 0; s < 8; s++)
      if (int'($signed(loops.trace[port][b].seen_data[s][15:0])) != soft_of(g, loops.trace[port][b].z[s])) begin
        if (count < 4)
          $display("    block %0d symbol %0d: soft %0d, z %0d gives %0d with g %0d", b, s,
                   int'($signed(loops.trace[port][b].seen_data[s][15:0])), loops.trace[port][b].z[s],
                   soft_of(g, loops.trace[port][b].z[s]), g);
        count++;
      end
    end
    return count;
  endfunction

  // Commit as soon as the scoreboard has traced a data-mode block whose loops made a command, without
  // waiting for a block start. The commit then takes effect from the block after next, so the command is
  // still pending when training starts. A block traced too late for that is passed over.
  task commit_after_command(input int port, input cec_cfg_t cfg, input int limit_blocks);
    int traced;
    int last;
    int reason;
    int symbol;
    longint next_start;
    traced = loops.trace[port].size();
    last = traced + limit_blocks;
    while (traced < last) begin
      @(posedge vif.clk);
      if (loops.trace[port].size() == traced) continue;
      traced = loops.trace[port].size();
      if (loops.trace[port][traced-1].training || loops.trace[port][traced-1].code == 0) continue;

      // Room for the shadow writes, COMMIT and the result poll before the block after next starts
      symbol = sb_start[port] + 8 * traced - 1;
      next_start = plant.cycle_log[port][symbol] + 9 * cfg.period / 16;
      if (next_start - vif.cycle > 200) break;
    end
    commit(port, cfg, reason, -1, 0);
    check(reason == REASON_NONE, "commit", $sformatf("port %0d refused with %0d", port, reason));
    settle(port);
  endtask

  // Commands of the last two data-mode blocks before block first, the first training block. Each must be
  // taken with symbol 8(k+2)+7 of a training block and move the plant's phase or gain from block k+3.
  // Returns how many landed that way and counts the commands that did not.
  function int landed_in_training(int port, int first, output int faults);
    int start;
    int landed;
    start = sb_start[port];
    landed = 0;
    faults = 0;
    for (int k = first - 2; k < first; k++) begin
      int symbol;
      int code;
      int taken;
      int driven;
      int phase_moved;
      int gain_moved;
      if (k < 0 || loops.trace[port][k].training || loops.trace[port][k].code == 0) continue;
      code = loops.trace[port][k].code;
      symbol = start + 8 * (k + 2) + 7;

      // Taken once, with the model's code, in a training block
      taken = 0;
      foreach (plant.cmd_taken[port][i])
      if (plant.cmd_taken[port][i].symbol == symbol && plant.cmd_taken[port][i].code == code) taken++;
      driven = 0;
      foreach (plant.cmd_driven[port][i])
      if (plant.cmd_driven[port][i].valid && plant.cmd_driven[port][i].code == code &&
          plant.cmd_driven[port][i].cycle > plant.cycle_log[port][start+8*first] &&
          plant.cmd_driven[port][i].cycle <= plant.cycle_log[port][symbol])
        driven++;

      // Plant position across the first symbol of block k+3
      phase_moved = plant.phase_log[port][symbol+1] - plant.phase_log[port][symbol];
      gain_moved = plant.afe_gain_log[port][symbol+1] - plant.afe_gain_log[port][symbol];
      $display("loopmode: block %0d (data) made %04b, taken %0d times with symbol %0d in block %0d, driven in %0d cycles, phase moved %0d and gain %0d from block %0d",
               k, 4'(code), taken, symbol, k + 2, driven, phase_moved, gain_moved, k + 3);
      if (taken == 1 && driven > 0 && loops.trace[port][k+2].training && loops.trace[port][k+3].training &&
          phase_moved == step_of(code[1:0]) && gain_moved == step_of(code[3:2]))
        landed++;
      else faults++;
    end
    return landed;
  endfunction

  function int step_of(bit [1:0] part);
    return (part == 2'b01) ? 1 : (part == 2'b11) ? -1 : 0;
  endfunction

  // loopmode: all three loops on across training, data, training and data. Training runs at GAIN, and
  // the AGC's g waits in the loop state for the next data-mode block. The change back to training is
  // committed just after a data block that made a command, which the AFE then takes in training.
  task test_loopmode();
    cec_cfg_t cfg;
    int lock;
    int change[3];
    int phase_count;
    int gain_count;
    bit [31:0] kept;
    int differ;
    int due;
    int landed;
    int faults;
    watchdog_limit = 800_000;
    wait_ready();
    sink_ready_percent = 85;
    lock = mm_lock(LOOP_SHORT);
    cfg = make_cfg(1024, 80, 8, 0, 0, 1, 0, 1, 7);
    cfg.gain = ideal_gain(LOOP_SHORT, lock, 0, 0.7) * 5 / 4;
    cfg.loop = loop_word(3, 31, 6, 8, 8, 15, 1, 1, 1);
    start_loop_port(0, cfg, LOOP_SHORT, lock + 6, 0.7, 1, 2.0);
    run_blocks(0, 24);
    cfg.mode = 2;
    commit_loops(0, cfg);
    change[0] = sb_events_block(0);
    run_blocks(0, 48);

    // The loops have often settled by now. A line four steps later gives them commands to send near the
    // change to training.
    plant.port_step(0, plant.sent[0], 4, 1.0);
    cfg.mode = 1;
    commit_after_command(0, cfg, 24);
    change[1] = sb_events_block(0);
    run_blocks(0, 4);
    apb_read(STAT_BASE, kept);
    run_blocks(0, 28);
    cfg.mode = 2;
    commit_loops(0, cfg);
    change[2] = sb_events_block(0);
    run_blocks(0, 24);
    finish_traffic();

    // Training holds g, I, A, n and the counts; the first data block starts from them
    check(status_held(0, 0, change[0] - 1), "loop-mode", "loop state changed in the first training stretch");
    check(status_held(0, change[1] - 1, change[2] - 1), "loop-mode", $sformatf(
          "loop state changed between blocks %0d and %0d in training", change[1] - 1, change[2] - 1));
    phase_count = 0;
    gain_count = 0;
    for (int b = change[0]; b < change[1]; b++) begin
      if (loops.trace[0][b].code[1:0] != 0) phase_count++;
      if (loops.trace[0][b].code[3:2] != 0) gain_count++;
    end
    $display("loopmode: training to block %0d, data to %0d, training to %0d, then data; %0d phase and %0d gain commands in the first data stretch",
             change[0], change[1], change[2], phase_count, gain_count);
    $display("loopmode: GAIN %0d, LIVE_GAIN %0d read in the second training stretch", cfg.gain, kept[17:0]);
    check(phase_count > 0 && gain_count > 0, "stimulus", "no phase or no gain command in data mode");
    check(int'(kept[17:0]) != cfg.gain, "stimulus", "the AGC left g at GAIN in the first data stretch");
    // Commands made in the last two blocks have no slot left to go out in
    due = 0;
    foreach (loops.expect_code[0][symbol]) if (symbol < plant.sent[0]) due++;
    check(loops.commands_taken(0, 15) == due, "loop-mode", $sformatf(
          "the AFE took %0d commands, the model made %0d that were due", loops.commands_taken(0, 15), due));

    // A data-mode command still pending at the change to training reaches the AFE in a training block
    landed = landed_in_training(0, change[1], faults);
    check(loops.trace[0][change[1]].training && !loops.trace[0][change[1]-1].training, "loop-mode", $sformatf(
          "block %0d is not the first training block", change[1]));
    check(faults == 0, "loop-mode", $sformatf(
          "%0d commands of the last two data blocks did not move the AFE from their block + 3", faults));
    check(landed > 0, "stimulus", "no command of the last two data blocks landed in a training block");

    // Soft values of the training blocks from GAIN, and of the first data block after them from the kept g
    differ = soft_mismatches(0, 0, change[0] - 1, cfg.gain) + soft_mismatches(0, change[1], change[2] - 1, cfg.gain);
    check(differ == 0, "loop-train-gain", $sformatf(
          "%0d soft values of training blocks differ from those of GAIN %0d", differ, cfg.gain));
    differ = soft_mismatches(0, change[2], change[2], int'(kept[17:0]));
    check(differ == 0, "loop-train-gain", $sformatf(
          "%0d soft values of block %0d differ from those of the kept g %0d", differ, change[2], kept[17:0]));
  endtask

  // looptrain: the raw level asks for a gain step in every block, which echo training must never send. Data
  // mode then steps up to the clamp at +7, and a clipping burst there steps down once, after which the AFE
  // must not step up again before the hold has ended.
  task test_looptrain();
    cec_cfg_t cfg;
    int change;
    int hold;
    int burst;
    int last;
    int steps;
    int up_block;
    int ups;
    int held_seen;
    int faults;
    watchdog_limit = 600_000;
    wait_ready();
    sink_ready_percent = 90;
    hold = cec_model_clip_hold();
    cfg = make_cfg(1024, 80, 8, 0, 0, 1, 0, 1, 6);
    cfg.loop = loop_word(0, 31, 0, 20, 15, 15, 0, 0, 1);
    start_loop_port(0, cfg, LOOP_SHORT, 0, 0.2, 1, 2.0);
    run_blocks(0, 24);
    plant.port_clip(0, 10);
    run_blocks(0, 24);
    check(loops.commands_expected == 0 && loops.commands_taken(0, 15) == 0, "loop-train", $sformatf(
          "%0d commands made and %0d taken in echo training", loops.commands_expected,
          loops.commands_taken(0, 15)));

    // Data mode steps up in every block until the clamp at +7
    cfg.mode = 2;
    commit_loops(0, cfg);
    change = sb_events_block(0);
    run_blocks(0, 30);
    $display("looptrain: %0d clipped blocks in training, %0d gain steps in data mode, AFE gain position %0d",
             sb_clipped_blocks, loops.commands_taken(0, 12), plant.afe_gain[0]);
    check(sb_clipped_blocks > 0, "stimulus", "no clipped block in training");
    check(loops.commands_taken(0, 12) == 7 && plant.afe_gain[0] == 7, "loop-train", $sformatf(
          "%0d gain steps taken in data mode, AFE gain position %0d, want 7 and 7",
          loops.commands_taken(0, 12), plant.afe_gain[0]));
    check(cec_model_rx_gain(0) == 7, "loop-train", $sformatf(
          "compensation at position %0d after the clamp", cec_model_rx_gain(0)));

    // Burst at the clamp
    steps = loops.commands_taken(0, 12);
    burst = plant.sent[0];
    plant.port_clip(0, 10);
    last = (burst + 9 - sb_start[0]) / 8;
    run_blocks(0, hold + 16);
    finish_traffic();
    up_block = -1;
    ups = 0;
    foreach (plant.cmd_taken[0][i]) begin
      int block;
      block = (plant.cmd_taken[0][i].symbol - sb_start[0] - 7) / 8 - 2;
      if (plant.cmd_taken[0][i].code[3:2] == 2'b01) ups++;
      if (block > last && plant.cmd_taken[0][i].code[3:2] == 2'b01 && up_block < 0) up_block = block;
    end
    faults = loops.clip_command_faults(0, held_seen);
    $display("looptrain: burst in data blocks %0d to %0d, %0d gain steps after it, first step up from block %0d, AFE gain position %0d",
             (burst - sb_start[0]) / 8, last, loops.commands_taken(0, 12) - steps, up_block, plant.afe_gain[0]);
    check(loops.commands_taken(0, 12) - steps == 2 && ups - steps == 1 && plant.afe_gain[0] == 7, "loop-train",
          $sformatf("%0d gain steps after the burst (%0d up), AFE gain position %0d, want one down, one up and 7",
          loops.commands_taken(0, 12) - steps, ups - steps, plant.afe_gain[0]));
    check(up_block == last + hold + 1, "clip-hold", $sformatf(
          "first step up after the burst from block %0d, want %0d, the first after the hold that ends block %0d",
          up_block, last + hold + 1, last));
    check(faults == 0 && held_seen == hold, "clip-hold", $sformatf(
          "%0d phase or upward gain commands from clipped data blocks, %0d held data blocks with their command sent, want 0 and %0d",
          faults, held_seen, hold));
    loops.hold_check(0, "looptrain", 2 * hold, 2);
  endtask

  // Loop status words of a port over APB
  task read_loop_status(input int port, output int words[5]);
    bit [31:0] word;
    for (int w = 0; w < 5; w++) begin
      apb_read(STAT_BASE + 16'(port) * `CEC_PORT_REG_STRIDE + 16'(4 * w), word);
      words[w] = int'(word);
    end
  endtask

  task lock_status_compare(input int port, input string when);
    bit [31:0] word;
    apb_read(stat_reg(port, STAT_LOCK), word);
    check(word == 32'(cec_model_lock_status(port)), "loop-status", $sformatf(
          "port %0d LOCK_STATUS reads %08x %s, model %08x", port, word, when, cec_model_lock_status(port)));
  endtask

  // loopdrop: port 0 runs all loops and steps its AFE gain down, is stopped, and is enabled again while
  // the sink stalls, so that block 0 of the new run is dropped. The next block must start afresh: the
  // new run steps the gain up from n = 0 to the clamp at +7 and nothing of the old loop state survives.
  task test_loopdrop();
    cec_cfg_t cfg;
    cec_cfg_t filler;
    int lock;
    int start_sym;
    int old_status[5];
    int new_status[5];
    int afe_at_enable;
    longint release_cycle;
    watchdog_limit = 600_000;
    wait_ready();
    sink_ready_percent = 100;
    lock = mm_lock(LOOP_SHORT);

    // Port 1 keeps the output busy, so that a stalled sink fills the output FIFO
    filler = make_cfg(1024, 80, 8, 0, 112, 2, 0, 1, 7);
    filler.gain = ideal_gain(LOOP_SHORT, lock, 0, 0.5);
    start_loop_port(1, filler, LOOP_SHORT, lock, 0.5, 1, 2.0);

    // First run: every loop moves its state away from the initial one
    cfg = make_cfg(1024, 80, 8, 0, 0, 2, 0, 1, 7);
    cfg.gain = ideal_gain(LOOP_SHORT, lock, 0, 1.0) * 6 / 5;
    cfg.loop = loop_word(3, 10, 6, 8, 0, 8, 1, 1, 1);
    start_loop_port(0, cfg, LOOP_SHORT, lock + 4, 1.0, 1, 2.0);
    run_blocks(0, 40);
    plant.port_stop(0);
    disable_port(0);
    settle(0);
    read_loop_status(0, old_status);
    $display("loopdrop: first run ends with LIVE_GAIN %0d, AFE_GAIN %08x, PHASE_POS %08x, LOOP_INTEG %0d",
             old_status[0], old_status[1], old_status[2], old_status[3]);
    check(old_status[1][3:0] != 0 && old_status[2] != 0 && old_status[3] != 0, "stimulus",
          "the first run left n, the phase position or the integrator at zero");

    // Second run: only the AFE gain loop, with a raw level far below RAW_LOW. The AFE keeps the gain and
    // phase that the first run gave it.
    sink_stall = 1;
    run_cycles(6000);
    cfg.loop = loop_word(0, 31, 0, 20, 15, 15, 0, 0, 1);
    plant.port_setup(0, LOOP_SHORT, 1, 2.0, 0.1);
    start_sym = plant.sent[0];
    afe_at_enable = plant.afe_gain[0];
    enable_port(0, cfg);
    while (plant.sent[0] < start_sym + 8) run_cycles(64);
    release_cycle = plant.cycle_log[0][start_sym+7] + 512 + 100;
    while (vif.cycle < release_cycle) run_cycles(16);
    sink_stall = 0;
    run_blocks(0, 40);
    finish_traffic();
    read_loop_status(0, new_status);

    $display("loopdrop: %0d blocks of the second run dropped at its start, %0d gain steps taken, AFE from %0d to %0d",
             sb_drops[0], loops.commands_taken(0, 12, start_sym), afe_at_enable, plant.afe_gain[0]);
    check(loops.trace[0].size() > 1 && loops.trace[0][0].dropped, "stimulus",
          "block 0 of the second run was not dropped");
    check(loops.commands_taken(0, 12, start_sym) == 7 && plant.afe_gain[0] - afe_at_enable == 7, "loop-restart",
          $sformatf("second run: %0d gain steps taken, AFE moved %0d, want 7 and 7",
          loops.commands_taken(0, 12, start_sym), plant.afe_gain[0] - afe_at_enable));
    check(new_status[0] == cfg.gain, "loop-restart", $sformatf("LIVE_GAIN %0d, GAIN %0d", new_status[0],
          cfg.gain));
    check(new_status[1] == (7 | (7 << 16)), "loop-restart", $sformatf("AFE_GAIN %08x, want 00070007",
          new_status[1]));
    check(new_status[2] == 0 && new_status[3] == 0 && new_status[4] == 0, "loop-restart", $sformatf(
          "PHASE_POS %08x, LOOP_INTEG %08x, LOOP_ACC %08x with the timing loop off, want zero", new_status[2],
          new_status[3], new_status[4]));
    lock_status_compare(0, "after the restart");
  endtask

  // loopclamp: a signal at 1.5 of full scale clips the bus, the AFE gain loop steps down until the bus is
  // clean, and the compensation then clamps. Clamped blocks must be marked clipped like bus clips. The line
  // then goes quiet, so that the last clamp's hold ends and the AGC takes up its updates again.
  task test_loopclamp();
    cec_cfg_t cfg;
    int lock;
    int clamp_only;
    int held_seen;
    int faults;
    bit [31:0] word;
    watchdog_limit = 500_000;
    wait_ready();
    sink_ready_percent = 90;
    lock = mm_lock(LOOP_SHORT);
    cfg = make_cfg(1024, 80, 8, 0, 0, 2, 0, 1, (1 << `CEC_FREEZE_FF) | (1 << `CEC_FREEZE_FB));
    cfg.ec_start = 12;
    cfg.ec_final = 12;
    cfg.gain = ideal_gain(LOOP_SHORT, lock, 0, 1.5);
    cfg.loop = loop_word(0, 31, 6, 20, 0, 12, 0, 1, 1);
    start_loop_port(0, cfg, LOOP_SHORT, lock, 1.5, 1, 2.0);
    run_blocks(0, 64);
    plant.port_switch(0, plant.sent[0], 1, 0);
    run_blocks(0, 24);
    finish_traffic();
    apb_read(port_reg(0, PREG_STATUS), word);

    clamp_only = 0;
    foreach (loops.trace[0][b]) if (loops.trace[0][b].clamped && !loops.trace[0][b].bus_clip) clamp_only++;
    $display("loopclamp: %0d clipped blocks, %0d clamped with a clean bus, AFE gain position %0d",
             sb_clipped_blocks, clamp_only, plant.afe_gain[0]);
    check(plant.afe_gain[0] < 0 && clamp_only > 0, "stimulus", $sformatf(
          "AFE gain position %0d and %0d blocks clamped with a clean bus", plant.afe_gain[0], clamp_only));
    check(word[1] && word[2], "loop-clamp", $sformatf("PORT_STATUS flags %03b, want SAT and CLIP", word[2:0]));
    faults = loops.clip_command_faults(0, held_seen);
    check(faults == 0, "clip-hold", $sformatf("%0d phase or upward gain commands from clipped blocks", faults));
    loop_status_compare(0);
    loops.hold_check(0, "loopclamp", cec_model_clip_hold(), 1);
  endtask

  // Loop settings for the reference-load and contention runs, drawn from the seed
  function int random_loop_word();
    return loop_word(random_range(2, 5), 31, random_range(5, 8), random_range(7, 10), random_range(2, 5),
                     random_range(12, 15), 1, 1, 1);
  endfunction

  task start_random_loop_port(input int port, input cec_cfg_t cfg, input int lock);
    real level;
    int offset;
    level = 0.4 + 0.1 * real'(random_range(0, 5));
    offset = random_range(4, 10) * ((random_range(0, 1) == 0) ? -1 : 1);
    cfg.gain = ideal_gain(LOOP_SHORT, lock, cfg.pam, level) * random_range(80, 125) / 100;
    cfg.loop = random_loop_word();
    start_loop_port(port, cfg, LOOP_SHORT, lock + offset, level, 1, 2.0);
  endtask

  // loopload: every port of the reference load runs all three loops
  task test_loopload();
    cec_cfg_t cfg;
    int cycles;
    int lock;
    if (!$value$plusargs("loop_cycles=%d", cycles)) cycles = 60_000;
    watchdog_limit = longint'(cycles) + 600_000;
    wait_ready();
    sink_ready_percent = 100;
    lock = mm_lock(LOOP_SHORT);
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg = reference_cfg(p);
      cfg.freeze = (1 << `CEC_FREEZE_FF) | (1 << `CEC_FREEZE_FB);
      cfg.pam = 0;
      start_random_loop_port(p, cfg, lock);
    end
    settle_all();
    run_cycles(cycles);
    finish_traffic();
    $display("loopload: %0d blocks, %0d commands taken", sb_total_blocks, loops.commands_matched);
    check(sb_total_drops == 0, "loop-load", $sformatf("%0d overruns", sb_total_drops));
    check(sb_late == 0, "loop-load", $sformatf("%0d blocks finished late", sb_late));
    check(loops.phase_commands >= NUM_PORTS && loops.gain_commands > 0, "stimulus", $sformatf(
          "%0d phase and %0d gain commands", loops.phase_commands, loops.gain_commands));
  endtask

  // loopcool: one 1.5 Mbaud port with all loops, first alone and then among 31 more ports at the same rate
  // with sink stalls that hold its block until just before the deadline, so that its next block is ready
  // while the held block is still in the engine. Its beats, commands and loop state must not change.
  localparam int COOL_PORTS = 32;
  localparam int COOL_GAP = 96;
  localparam int COOL_HOLD = 440;
  bit cool_on = 0;
  longint cool_issue[$];

  // Called by slot_seen for every slot
  function void loop_slot(bit [`CEC_DESC_W-1:0] desc);
    if (cool_on && !desc[`CEC_DESC_HIST_ONLY] && int'(desc[`CEC_DESC_PORT]) == 0) cool_issue.push_back(vif.cycle);
  endfunction

  // Cycle by which block k of port 0 is ready, from the plant's symbol timing
  function longint ready_estimate(int block);
    return (plant.base16[0] + longint'(8 * block + 7) * 1024) / 16 + 48 +
        `CEC_AFE_RDY_LAT;
  endfunction

  task cool_run(input bit contention, input int blocks, output cec_tb_loops::block_trace_t result[$],
                output int taken[$], output int close_blocks);
    cec_cfg_t port_cfg[COOL_PORTS];
    int lock;
    int ports;
    int unsigned draw;
    longint start;
    int min_gap;
    int max_wait;
    apply_reset();
    wait_ready();
    cool_issue.delete();
    cool_on = 1;
    lock = mm_lock(LOOP_SHORT);
    ports = contention ? COOL_PORTS : 1;

    // Port 0 draws its level, offset and loop settings from its own stream, the same in both runs
    draw = rng;
    rng = seed_mix(seed, 901);
    for (int p = 0; p < ports; p++) begin
      real level;
      int offset;
      port_cfg[p] = make_cfg(1024, 80, 24, 8, p * 112, 2, 0, 1,
                             (1 << `CEC_FREEZE_FF) | (1 << `CEC_FREEZE_FB));
      level = 0.4 + 0.1 * real'(random_range(0, 5));
      offset = random_range(-8, 8);
      port_cfg[p].gain = ideal_gain(LOOP_SHORT, lock, 0, level) * random_range(80, 125) / 100;
      port_cfg[p].loop = random_loop_word();
      load_plant_echo(p, port_cfg[p], LOOP_SHORT, lock + offset, level);
      plant.port_setup(p, LOOP_SHORT, 1, 2.0, level);
      plant.port_phase(p, lock + offset);
      if (p == 0) rng = draw;
    end
    for (int p = 0; p < ports; p++) enable_port(p, port_cfg[p], 0);

    // Port 0 starts a frame ahead of the others, so its blocks have the earliest deadlines
    plant.port_reseed(0, 900);
    start = (vif.cycle / 48 + 2) * 48;
    plant.port_start(0, 1024, 0, start);
    for (int p = 1; p < ports; p++) plant.port_start(p, 1024, 0, start + 48);

    // Stalls that end COOL_HOLD cycles after a block of port 0 was ready
    if (contention) begin
      for (int b = 16; b + 8 < blocks; b += 12) begin
        while (vif.cycle < ready_estimate(b) - 300) run_cycles(1);
        sink_stall = 1;
        while (vif.cycle < ready_estimate(b) + COOL_HOLD) run_cycles(1);
        sink_stall = 0;
        $display("[%0d] loopcool: sink stalled until %0d cycles after block %0d of port 0 is ready",
                 vif.cycle, COOL_HOLD, b);
      end
    end
    run_blocks(0, blocks - sb_blocks[0], vif.cycle + longint'(blocks) * 2000);
    drain_ports();
    cool_on = 0;
    check(sb_drops[0] == 0 && loops.trace[0].size() >= blocks, "loop-cool", $sformatf(
          "port 0 traced %0d blocks and dropped %0d", loops.trace[0].size(), sb_drops[0]));
    result.delete();
    for (int b = 0; b < blocks && b < loops.trace[0].size(); b++) result.push_back(loops.trace[0][b]);

    // Commands the AFE took from port 0, as symbol within the run and code
    taken.delete();
    foreach (plant.cmd_taken[0][i])
    if (plant.cmd_taken[0][i].symbol >= sb_start[0]) begin
      taken.push_back(plant.cmd_taken[0][i].symbol - sb_start[0]);
      taken.push_back(plant.cmd_taken[0][i].code);
    end

    // Waits of port 0, and blocks whose successor was ready soon after their slot issued
    min_gap = 1 << 30;
    max_wait = 0;
    close_blocks = 0;
    for (int b = 0; b + 1 < cool_issue.size() && b + 1 < blocks; b++) begin
      longint ready;
      longint next_ready;
      ready = plant.cycle_log[0][sb_start[0]+8*b+7] + `CEC_AFE_RDY_LAT;
      next_ready = plant.cycle_log[0][sb_start[0]+8*b+15] + `CEC_AFE_RDY_LAT;
      max_wait = max2(max_wait, int'(cool_issue[b] - ready));
      min_gap = min2(min_gap, int'(next_ready - cool_issue[b]));
      if (next_ready - cool_issue[b] < COOL_GAP) close_blocks++;
    end
    $display("loopcool: %s, port 0 waited up to %0d cycles, next block ready %0d cycles after a slot at least, %0d blocks closer than %0d, %0d drops of other ports",
             contention ? "contention" : "quiet", max_wait, min_gap, close_blocks, COOL_GAP,
             sb_total_drops - sb_drops[0]);
  endtask

  task test_loopcool();
    cec_tb_loops::block_trace_t quiet[$];
    cec_tb_loops::block_trace_t busy[$];
    int quiet_taken[$];
    int busy_taken[$];
    int blocks;
    int close_quiet;
    int close_busy;
    int differ;
    blocks = loop_blocks_arg(96);
    watchdog_limit = longint'(blocks) * 2000 + 1_200_000;
    sink_ready_percent = 100;
    cool_run(0, blocks, quiet, quiet_taken, close_quiet);
    cool_run(1, blocks, busy, busy_taken, close_busy);
    finish_traffic();

    // The engine's own beats and commands of the two runs, compared with each other
    differ = 0;
    for (int b = 0; b < blocks && b < quiet.size() && b < busy.size(); b++) begin
      if (quiet[b].seen_data == busy[b].seen_data && quiet[b].seen_user == busy[b].seen_user) continue;
      if (differ < 4)
        for (int s = 0; s < 8; s++)
        $display("    block %0d symbol %0d: quiet %08x %02x, contention %08x %02x", b, s,
                 quiet[b].seen_data[s], quiet[b].seen_user[s], busy[b].seen_data[s], busy[b].seen_user[s]);
      differ++;
    end
    check(quiet.size() == blocks && busy.size() == blocks && differ == 0, "loop-cool", $sformatf(
          "%0d of %0d blocks differ between the quiet and the busy engine", differ, blocks));
    check(quiet_taken == busy_taken, "loop-cool", $sformatf(
          "the AFE took %0d commands in the quiet run and %0d under contention, or they differ",
          quiet_taken.size() / 2, busy_taken.size() / 2));
    check(close_busy > 0, "stimulus", $sformatf(
          "no block of port 0 had its successor ready within %0d cycles of its slot", COOL_GAP));
  endtask

  // loopstat: loop status words over APB against the model
  task test_loopstat();
    cec_cfg_t cfg;
    int lock;
    bit [31:0] word;
    int status[5];
    string names[5];
    names = '{"LIVE_GAIN", "AFE_GAIN", "PHASE_POS", "LOOP_INTEG", "LOOP_ACC"};
    watchdog_limit = 500_000;
    wait_ready();
    sink_ready_percent = 90;
    lock = mm_lock(LOOP_SHORT);
    for (int p = 0; p < 2; p++) begin
      cfg = make_cfg(1024, 80, 8, 0, p * 112, 2, 0, 1, 6);
      cfg.gain = ideal_gain(LOOP_SHORT, lock, 0, 0.5) * 3 / 2;
      cfg.loop = loop_word(2, 12, 6, 8, 4, 15, 1, 1, 1);
      start_loop_port(p, cfg, LOOP_SHORT, lock + 6 - 12 * p, 0.5, 1, 2.0);
    end
    run_blocks(0, 48);
    finish_traffic();

    // Port 2 was never enabled and reads zero
    for (int p = 0; p < 3; p++) begin
      cec_model_loop_status(p, status);
      for (int w = 0; w < 5; w++) begin
        apb_read(STAT_BASE + 16'(p) * `CEC_PORT_REG_STRIDE + 16'(4 * w), word);
        check(word == 32'(status[w]), "loop-status", $sformatf(
              "port %0d %s reads %08x, model %08x", p, names[w], word, status[w]));
      end
      lock_status_compare(p, "at the end");
      for (int w = STAT_WORDS; w < 16; w++) begin
        apb_read(STAT_BASE + 16'(p) * `CEC_PORT_REG_STRIDE + 16'(4 * w), word);
        check(word == 0, "loop-status", $sformatf("port %0d status word %0d reads %08x", p, w, word));
      end
    end
  endtask
