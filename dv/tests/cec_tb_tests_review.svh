// Tests of design review cases, included in the body of cec_tb_tests

  // relock: stop and enable again with the LOCK of the last run (design review L-26). Ports 0 to 2 acquire
  // from six steps early with no window, and ports 0 and 1 then commit WINDOW 2 around the PHASE_POS they
  // reached. After a stop the AFE of ports 0 and 2 samples three steps late and that of port 1 three steps
  // early, and the ports are enabled again, 0 and 1 with that LOCK still committed and 2 with LOCK zero.
  task test_relock();
    localparam int PORTS = 3;
    localparam int WINDOW = 2;
    cec_cfg_t cfg[PORTS];
    int lock;
    int center[PORTS];
    int move[PORTS];
    int run_start[PORTS];
    int run_blocks_before[PORTS];
    int want[PORTS];
    int blocks;
    blocks = loop_blocks_arg(160);
    watchdog_limit = longint'(blocks) * 600 + 600_000;
    wait_ready();
    sink_ready_percent = 90;
    lock = mm_lock(LOOP_SHORT);
    move = '{3, -3, 3};

    // First run
    for (int p = 0; p < PORTS; p++) begin
      cfg[p] = make_cfg(1024, 80, 8, 0, p * 112, 2, 0, 1, (1 << `CEC_FREEZE_FF) | (1 << `CEC_FREEZE_FB));
      cfg[p].gain = ideal_gain(LOOP_SHORT, lock, 0, 1.0);
      cfg[p].loop = loop_word(3, 31, 0, 8, 0, 15, 1, 0, 0);
      start_loop_port(p, cfg[p], LOOP_SHORT, lock - 6, 1.0, 1, 2.0);
    end
    run_blocks(0, 128);

    // Software sets the window from PHASE_POS once the phase is acquired
    for (int p = 0; p < 2; p++) begin
      int reason;
      apb_phase(p, center[p]);
      cfg[p].lock = lock_word(WINDOW, center[p]);
      commit(p, cfg[p], reason);
      check(reason == REASON_NONE, "relock", $sformatf("LOCK commit of port %0d refused with %0d", p, reason));
      settle(p);
    end
    center[2] = 0;
    run_blocks(0, 32);
    $display("relock: first run ends with CENTER %0d and %0d, PHASE_POS %0d, %0d and %0d", center[0], center[1],
             loops.phase_position(0, loops.trace[0].size() - 1), loops.phase_position(1, loops.trace[1].size() - 1),
             loops.phase_position(2, loops.trace[2].size() - 1));
    check(center[0] >= 4 && center[1] >= 4, "stimulus", "the first run did not acquire six steps later");

    // Stop, move the line and enable again with the same shadow registers
    for (int p = 0; p < PORTS; p++) begin
      disable_port(p);
      settle(p);
      flags_clear(p, 1 << `CEC_FLAG_LOCK);
      plant.port_phase(p, plant.phase[p] + move[p]);
    end
    for (int p = 0; p < PORTS; p++) begin
      run_start[p] = plant.sent[p];
      run_blocks_before[p] = sb_blocks[p];
      want[p] = lock - plant.phase[p];
      enable_port(p, cfg[p]);
    end
    for (int p = 0; p < PORTS; p++) run_blocks(p, max2(0, run_blocks_before[p] + blocks - sb_blocks[p]));
    finish_traffic();

    for (int p = 0; p < PORTS; p++) begin
      int later;
      int earlier;
      int edge_blocks;
      int low;
      int high;
      int last;
      bit [31:0] flags;
      later = 0;
      earlier = 0;
      foreach (plant.cmd_taken[p][i]) begin
        if (plant.cmd_taken[p][i].symbol < run_start[p]) continue;
        if (plant.cmd_taken[p][i].code[1:0] == 2'b01) later++;
        if (plant.cmd_taken[p][i].code[1:0] == 2'b11) earlier++;
      end
      edge_blocks = 0;
      foreach (loops.trace[p][b]) if (loops.trace[p][b].lock_status[`CEC_LOOP_LOCK_EDGE]) edge_blocks++;
      last = loops.trace[p].size() - 1;
      flags = 32'(cec_model_flags(p));
      $display("relock: port %0d second run, lock at PHASE_POS %0d, PHASE_POS %0d in block 0 and %0d at the end, %0d later and %0d earlier commands taken, EDGE in %0d of %0d blocks",
               p, want[p], loops.phase_position(p, 0), loops.phase_position(p, last), later, earlier, edge_blocks,
               last + 1);
      loop_status_compare(p);

      // The phase position of the new run starts from zero, whatever the old run reached
      check(loops.phase_position(p, 0) >= -1 && loops.phase_position(p, 0) <= 1, "relock", $sformatf(
            "port %0d: PHASE_POS %0d after block 0 of the second run", p, loops.phase_position(p, 0)));
      check(window_breaks(p, (p < 2) ? WINDOW : 0, center[p], low, high) == 0, "relock", $sformatf(
            "port %0d: a command taken away from CENTER %0d outside the window", p, center[p]));
      case (p)
        // d = -CENTER, so every earlier command is refused and the AFE stays late
        0: begin
          check(want[p] <= -2, "stimulus", $sformatf("port 0: lock at PHASE_POS %0d", want[p]));
          check(edge_blocks > 0 && flags[`CEC_FLAG_LOCK], "relock", "port 0: no earlier command was refused");
          check(earlier == 0 && low >= 0, "relock", $sformatf(
                "port 0: %0d earlier commands taken, lowest position %0d", earlier, low));
        end
        // Later commands move towards CENTER and are sent
        1: begin
          check(want[p] >= 2, "stimulus", $sformatf("port 1: lock at PHASE_POS %0d", want[p]));
          check(later >= want[p] - 1 && high >= want[p] - 1, "relock", $sformatf(
                "port 1: %0d later commands taken, highest position %0d", later, high));
        end
        // With LOCK zero the loop comes back to the lock
        default: begin
          check(settle_block(p, want[p]) >= 0 && settle_block(p, want[p]) <= 64, "relock", $sformatf(
                "port 2: within %0d +- 1 from block %0d", want[p], settle_block(p, want[p])));
          check(edge_blocks == 0 && !flags[`CEC_FLAG_LOCK], "relock", "port 2 refused a command with no window");
        end
      endcase
    end
  endtask

  // levelgap: the restart of the level step (design review L-32). Among 46 reference ports (U = 54,970)
  // port 0 runs its level step and port 1 waits, both at PERIOD 1024 with L = 20 (u = 2,560). Three times an
  // enable or a change of another port is committed between the mode-off of port 0 and its enable for step 1,
  // and takes the load or region that port 0 has just given up. Last the restart runs as the interface orders
  // it, with nothing committed in between.
  task test_levelgap();
    localparam int A = 0;
    localparam int B = 1;
    localparam int BASE_A = 5376;
    localparam int BASE_B = 5536;
    cec_cfg_t level;
    cec_cfg_t equalizer;
    cec_cfg_t other;
    cec_cfg_t change;
    int lock;
    watchdog_limit = 900_000;
    wait_ready();
    sink_ready_percent = 100;
    lock = mm_lock(LOOP_SHORT);

    // Port 2 carries traffic, because a silent port's enable stays pending and a change of it is BUSY
    start_port(2, reference_cfg(2), 1);
    for (int p = 3; p < NUM_PORTS; p++) enable_port(p, reference_cfg(p), 0);
    load_check("with 46 reference ports");
    check(utilization() == 54_970, "levelgap", $sformatf("U %0d with 46 reference ports", utilization()));

    equalizer = make_cfg(1024, 120, 24, 8, BASE_A, 2, 0, 1, 1 << `CEC_FREEZE_EC);
    level = level_cfg(equalizer);
    other = make_cfg(1024, 120, 24, 8, BASE_B, 2, 0, 1, 7);
    check(cfg_len(level) == 20 && cfg_load(level) == 2560, "levelgap", $sformatf(
          "L %0d and u %0d of the level step", cfg_len(level), cfg_load(level)));
    load_reference_cursor(level, UNIT_CURSOR);
    load_reference_cursor(other, UNIT_CURSOR);
    plant.port_setup(A, LOOP_SHORT, 1, 2.0, 1.0);
    plant.port_phase(A, lock);
    plant.port_setup(B, LOOP_SHORT, 1, 2.0, 0.5);

    // Port 1 waits while the level step runs
    enable_port(A, level);
    run_blocks(A, 48);
    expect_commit(B, other, REASON_LOAD);
    $display("levelgap: level step at AFE gain %0d after 48 blocks", plant.afe_gain[A]);

    // Port 1's enable in the gap, so step 1 is refused as LOAD
    level_restart();
    enable_port(B, other);
    expect_commit(A, equalizer, REASON_LOAD);
    port_status_check(A, 0, 0, 0, "after the refused step 1");
    load_check("after the refused step 1");
    run_blocks(B, 32);
    disable_port(B);
    settle(B);

    // Port 1 takes port 0's region in the gap, and OVERLAP comes before LOAD
    enable_port(A, level);
    run_blocks(A, 32);
    level_restart();
    other.base = BASE_A;
    enable_port(B, other);
    expect_commit(A, equalizer, REASON_OVERLAP);
    port_status_check(A, 0, 0, 0, "after the refused step 1");
    run_blocks(B, 32);
    disable_port(B);
    settle(B);

    // A change of a running port in the gap charges the larger of its two loads
    enable_port(A, level);
    run_blocks(A, 32);
    level_restart();
    change = reference_cfg(2);
    change.decim = 0;
    change.period = 1024;
    expect_commit(2, change, REASON_NONE);
    load_check("with the change of port 2 pending");
    expect_commit(A, equalizer, REASON_LOAD);
    port_status_check(A, 0, 0, 0, "after the refused step 1");
    settle(2);
    run_blocks(2, 8);
    disable_port(2);
    settle(2);

    // Nothing committed in between
    enable_port(A, level);
    run_blocks(A, 32);
    level_restart();
    enable_port(A, equalizer);
    load_check("with step 1 running");
    run_blocks(A, 32);
    finish_traffic();
    check(sb_drops[A] == 0 && sb_drops[B] == 0, "levelgap", $sformatf(
          "drops %0d and %0d", sb_drops[A], sb_drops[B]));
  endtask

  // enablebusy: a second commit to a port whose enable is pending. Port 5 commits again after block 0
  // was issued, port 4 during block 0, port 6 never sends a symbol and port 7 has block 0 dropped.
  task test_enablebusy();
    localparam int EARLY = 4;
    localparam int LATE = 5;
    localparam int SILENT = 6;
    localparam int DROPPED = 7;
    cec_cfg_t first;
    cec_cfg_t second;
    cec_cfg_t bad;
    cec_cfg_t off;
    int reason;
    int start;
    longint ready;
    watchdog_limit = 400_000;
    wait_ready();
    sink_ready_percent = 100;

    // Second commit after block 0 is accepted. The sink holds block 0's beats, so the commit waits for
    // the deadline before its prediction.
    first = reference_cfg(LATE);
    second = first;
    second.mode = 1;
    second.gain = 192;
    start = plant.sent[LATE];
    start_port(LATE, first, 2);
    sink_stall = 1;
    while (plant.sent[LATE] < start + 7) run_cycles(16);
    expect_commit(LATE, second, REASON_NONE);
    sink_stall = 0;
    check(enable_waits == 1, "stimulus", $sformatf("%0d commits waited for block 0", enable_waits));
    settle(LATE);
    port_status_check(LATE, 0, 0, 1, "after the change");

    // Second commit inside block 0 is BUSY, ahead of RANGE. Symbol 0 is out before the shadow writes
    // end, so these commits do not wait for a block start.
    first = reference_cfg(EARLY);
    first.gain = 320;
    second = first;
    second.mode = 1;
    second.gain = 480;
    second.ec_start = 8;
    start = plant.sent[EARLY];
    start_port(EARLY, first, 1);
    port_status_check(EARLY, 1, 0, 2, "right after the enable");
    commit(EARLY, second, reason, REASON_BUSY, 0);
    check(reason == REASON_BUSY, "reason", $sformatf("second commit during block 0 gave %0d, want BUSY",
                                                     reason));
    bad = second;
    bad.nec = 300;
    commit(EARLY, bad, reason, REASON_BUSY, 0);
    check(reason == REASON_BUSY, "reason", $sformatf(
          "out-of-range commit during block 0 gave %0d, want BUSY", reason));
    port_status_check(EARLY, 1, 0, 2, "during block 0");
    check(plant.sent[EARLY] < start + 6, "stimulus", $sformatf(
          "%0d symbols of block 0 sent by the last check", plant.sent[EARLY] - start));
    load_check("with the enable pending");

    // The first configuration lands with block 0
    while (plant.sent[EARLY] < start + 8) run_cycles(16);
    ready = plant.cycle_log[EARLY][start+7];
    while (vif.cycle <= ready + first.period / 2 + ENABLE_DROP_MARGIN) run_cycles(16);
    port_status_check(EARLY, 0, 0, 2, "after the deadline of block 0");
    run_blocks(EARLY, 16);
    run_blocks(LATE, 16);

    // A silent port stays pending, and mode off cancels its enable
    first = reference_cfg(SILENT);
    second = first;
    second.ec_start = 8;
    load_coefficients(first, 1 << 17, 1 << 16);
    enable_port(SILENT, first, 0);
    run_cycles(20_000);
    port_status_check(SILENT, 1, 0, 2, "without symbols");
    expect_commit(SILENT, second, REASON_BUSY);
    load_check("with the silent enable pending");
    off = first;
    off.mode = 0;
    commit(SILENT, off, reason, REASON_NONE, 0);
    check(reason == REASON_NONE, "reason", $sformatf("mode off of the silent port refused with %0d",
                                                     reason));
    settle(SILENT);
    port_status_check(SILENT, 0, 0, 0, "after mode off");
    load_check("after the silent enable was cancelled");

    // Block 0 dropped under a stalled sink ends the pending enable as well
    check(sb_drops[EARLY] == 0, "enablebusy", $sformatf("port 4 dropped %0d blocks", sb_drops[EARLY]));
    sink_stall = 1;
    run_cycles(6000);
    first = make_cfg(1024, 80, 24, 8, DROPPED * 112, 2, 2, 1, 0);
    second = first;
    second.mode = 1;
    second.gain = 384;
    start = plant.sent[DROPPED];
    start_port(DROPPED, first, 3);
    while (plant.sent[DROPPED] < start + 8) run_cycles(16);
    ready = plant.cycle_log[DROPPED][start+7];
    while (vif.cycle <= ready + first.period / 2 + ENABLE_DROP_MARGIN) run_cycles(16);
    port_status_check(DROPPED, 0, 0, 2, "after block 0 was dropped");
    expect_commit(DROPPED, second, REASON_NONE);
    sink_stall = 0;
    settle(DROPPED);
    port_status_check(DROPPED, 0, 0, 1, "after the change");
    run_blocks(DROPPED, 16);
    finish_traffic();
    check(loops.trace[DROPPED].size() > 1 && loops.trace[DROPPED][0].dropped, "stimulus",
          "block 0 of port 7 was not dropped");
  endtask

  // Mode off just after a block start, then the wait for STOPPING, as the bring-up ends step 0
  task level_restart();
    wait_block_start(0);
    disable_port(0);
    settle(0);
    port_status_check(0, 0, 0, 0, "after the level step");
    load_check("after the level step");
  endtask
