// Parameter sweep and the open control cases, included in cec_tb_tests

  // sweep: the 64 corners of the parameter range in admitted rounds, then random values between them
  localparam int SWEEP_CORNERS = 64;

  int sweep_refusals[int];
  int sweep_refused_commits = 0;
  int sweep_corner_port[SWEEP_CORNERS];
  int sweep_corner_round[SWEEP_CORNERS];
  int sweep_corner_blocks[SWEEP_CORNERS];

  // Corner bits: [0] PERIOD 48000, [1] 256 echo taps, [2] 48 equalizer taps, [3] 16 feedback taps,
  // [5:4] PAM code. Each tap set at each rate gets every decimation code once over the PAM orders.
  function cec_cfg_t sweep_corner_cfg(int corner, int base);
    cec_cfg_t cfg;
    int bits;
    cfg = cfg_default();
    random_steps(cfg);
    cfg.period = corner[0] ? 48000 : 1024;
    cfg.nec = corner[1] ? 256 : 16;
    cfg.nff = corner[2] ? 48 : 8;
    cfg.nfb = corner[3] ? 16 : 0;
    cfg.pam = (corner >> 4) & 3;
    bits = corner[0] + corner[1] + corner[2] + corner[3];
    cfg.decim = (bits + cfg.pam) % 4;
    cfg.mode = 1 + ((corner[1] + corner[3] + (cfg.pam >> 1)) % 2);
    cfg.base = base;
    cfg.freeze = 0;
    return cfg;
  endfunction

  // Strictly inside the range, with most rates fast enough for many blocks in a round
  function cec_cfg_t sweep_random_cfg(int base);
    cec_cfg_t cfg;
    int pick;
    cfg = cfg_default();
    random_steps(cfg);
    pick = random_range(0, 3);
    if (pick < 2) cfg.period = random_range(1025, 3072);
    else if (pick == 2) cfg.period = random_range(3073, 12000);
    else cfg.period = random_range(12001, 47999);
    cfg.nec = random_range(17, 255);
    cfg.nff = random_range(9, 47);
    cfg.nfb = random_range(1, 15);
    cfg.pam = random_range(0, 3);
    cfg.decim = random_range(0, 3);
    cfg.mode = random_range(1, 2);
    cfg.base = base;
    cfg.freeze = 0;
    return cfg;
  endfunction

  function string reason_name(int reason);
    case (reason)
      REASON_NONE: return "none";
      REASON_RANGE: return "RANGE";
      REASON_ALIGN: return "ALIGN";
      REASON_POOL: return "POOL";
      REASON_OVERLAP: return "OVERLAP";
      REASON_INPLACE: return "INPLACE";
      REASON_LOAD: return "LOAD";
      REASON_BLOCKING: return "BLOCKING";
      REASON_BUSY: return "BUSY";
      REASON_CLEARING: return "CLEARING";
      default: return "unknown";
    endcase
  endfunction

  // Heaviest corners first, so the long fast slots are spread over the rounds
  function void sweep_order(output int order[$]);
    int load_of[SWEEP_CORNERS];
    order.delete();
    for (int c = 0; c < SWEEP_CORNERS; c++) begin
      load_of[c] = cfg_load(sweep_corner_cfg(c, 0));
      order.push_back(c);
    end
    for (int i = 1; i < SWEEP_CORNERS; i++) begin
      for (int j = i; j > 0 && load_of[order[j]] > load_of[order[j-1]]; j--) begin
        int swap;
        swap = order[j];
        order[j] = order[j-1];
        order[j-1] = swap;
      end
    end
  endfunction

  // A refused candidate is committed once to check that the engine gives the same reason
  task sweep_refuse(input int port, input cec_cfg_t cfg, input int reason, input string what);
    int seen;
    $display("[%0d] sweep: %s refused %s: %s", vif.cycle, what, reason_name(reason), cfg_text(cfg));
    commit(port, cfg, seen, reason);
    sweep_refused_commits++;
  endtask

  // Pool words below base_end against the model, once every port of the round is off
  task sweep_region_compare(input int base_end, input int round);
    bit [31:0] word;
    int bad;
    bad = 0;
    for (int a = 0; a < base_end; a++) begin
      apb_read(POOL_WINDOW + 16'(4 * a), word);
      if (word != 32'(cec_model_pool_read(a))) begin
        if (bad < 5)
          $display("    pool word %0d: read %06x, model %06x", a, word, cec_model_pool_read(a));
        bad++;
      end
    end
    check(bad == 0, "sweep-pool", $sformatf(
          "round %0d: %0d of %0d pool words differ from the model", round, bad, base_end));
  endtask

  task sweep_round_end(input int base_end, input int round);
    drain_ports();
    disable_all();
    sweep_region_compare(base_end, round);
  endtask

  task test_sweep();
    int rounds;
    int round_cycles;
    int order[$];
    int round;
    int blocks_before[NUM_PORTS];
    watchdog_limit = 4_000_000;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 1;
    if (!$value$plusargs("round_cycles=%d", round_cycles)) round_cycles = 100_000;
    wait_ready();
    sink_ready_percent = 85;
    sweep_order(order);
    for (int c = 0; c < SWEEP_CORNERS; c++) sweep_corner_round[c] = -1;

    // Each corner is placed after the last region of the round and kept if admission accepts it
    round = 0;
    while (order.size() > 0 && round < 16) begin
      int base;
      int placed;
      int left[$];
      base   = 0;
      placed = 0;
      for (int p = 0; p < NUM_PORTS; p++) blocks_before[p] = sb_blocks[p];
      foreach (order[i]) begin
        cec_cfg_t cfg;
        int corner;
        int port;
        int reason;
        corner = order[i];
        cfg = sweep_corner_cfg(corner, base);
        port = (round * 13 + placed * 7) % NUM_PORTS;
        if (placed == NUM_PORTS || base + cfg_reserve(cfg) > POOL_WORDS) begin
          left.push_back(corner);
          continue;
        end
        reason = predict_reason(port, cfg);
        if (reason != REASON_NONE) begin
          if (sweep_refusals.exists(reason)) sweep_refusals[reason]++;
          else sweep_refusals[reason] = 1;
          sweep_refuse(port, cfg, reason, $sformatf("round %0d corner %0d", round, corner));
          left.push_back(corner);
          continue;
        end
        $display("[%0d] sweep: round %0d corner %0d port %0d %s", vif.cycle, round, corner, port,
                 cfg_text(cfg));
        start_port(port, cfg, corner, 2.0, cfg.mode == 2);
        sweep_corner_port[corner]  = port;
        sweep_corner_round[corner] = round;
        base += cfg_reserve(cfg);
        placed++;
      end
      check(placed > 0, "sweep", $sformatf("round %0d placed no corner", round));
      $display("[%0d] sweep: round %0d runs %0d corners, LOAD %0d, %0d pool words", vif.cycle,
               round, placed, utilization(), base);
      run_cycles(round_cycles);
      sweep_round_end(base, round);
      foreach (sweep_corner_round[c])
      if (sweep_corner_round[c] == round)
        sweep_corner_blocks[c] = sb_blocks[sweep_corner_port[c]] - blocks_before[sweep_corner_port[c]];
      order = left;
      round++;
      if (placed == 0) break;
    end

    // Every corner ran and delivered blocks
    for (int c = 0; c < SWEEP_CORNERS; c++) begin
      int want;
      want = c[0] ? 3 : 50;
      check(sweep_corner_round[c] >= 0, "sweep", $sformatf("corner %0d never admitted", c));
      if (sweep_corner_round[c] >= 0)
        check(sweep_corner_blocks[c] >= want, "sweep", $sformatf(
              "corner %0d delivered %0d blocks, want %0d", c, sweep_corner_blocks[c], want));
    end
    $display("sweep: 64 corners in %0d rounds, %0d refused commits checked", round,
             sweep_refused_commits);
    foreach (sweep_refusals[reason])
      $display("sweep: refused %0d times for %s", sweep_refusals[reason], reason_name(reason));

    // Random rounds between the corners, filled until admission or the pool says no
    for (int r = 0; r < rounds; r++) begin
      int base;
      int placed;
      int misses;
      base   = 0;
      placed = 0;
      misses = 0;
      while (placed < NUM_PORTS && misses < 8) begin
        cec_cfg_t cfg;
        int port;
        int reason;
        cfg  = sweep_random_cfg(base);
        port = (r * 17 + placed * 5) % NUM_PORTS;
        if (base + cfg_reserve(cfg) > POOL_WORDS) begin
          misses++;
          continue;
        end
        reason = predict_reason(port, cfg);
        if (reason != REASON_NONE) begin
          sweep_refuse(port, cfg, reason, $sformatf("random round %0d", r));
          misses++;
          continue;
        end
        $display("[%0d] sweep: random round %0d port %0d %s", vif.cycle, r, port, cfg_text(cfg));
        start_port(port, cfg, placed, 2.0, cfg.mode == 2);
        base += cfg_reserve(cfg);
        placed++;
      end
      check(placed > 0, "sweep", $sformatf("random round %0d placed no port", r));
      $display("[%0d] sweep: random round %0d runs %0d ports, LOAD %0d", vif.cycle, r, placed,
               utilization());
      run_cycles(round_cycles);
      sweep_round_end(base, round + r);
    end
    finish_traffic();
  endtask

  // freeze: freeze a running 32 kbaud port while its old slot still waits, then write its region
  int watch_port = -1;
  longint watch_cycle[$];
  int watch_seq[$];
  int watch_freeze[$];

  task watch_slots();
    forever begin
      @(posedge vif.clk);
      if (vif.slot_valid && int'(vif.slot_desc[`CEC_DESC_PORT]) == watch_port) begin
        watch_cycle.push_back(vif.cycle);
        watch_seq.push_back(int'(vif.slot_desc[`CEC_DESC_SEQ]));
        watch_freeze.push_back(int'(vif.slot_desc[`CEC_CFG_FREEZE]));
      end
    end
  endtask

  task test_freeze();
    localparam int SLOW = 0;
    localparam int FAST_PORTS = 24;
    cec_cfg_t slow;
    cec_cfg_t frozen;
    cec_cfg_t cfg;
    bit [31:0] word;
    int reason;
    int kind[8 * 43];
    int written[$];
    int start;
    int block;
    int first_new;
    int old_slot;
    int new_slot;
    longint clear_cycle;
    longint pending_after_old;
    longint next_due;
    bit pending;
    int bad;
    watchdog_limit = 900_000;
    wait_ready();
    sink_ready_percent = 100;
    watch_port = SLOW;
    fork
      watch_slots();
    join_none

    // One adapting 32 kbaud port among fast reference ports
    slow = make_cfg(48000, 80, 24, 8, 0, 2, 2, 1, 0);
    random_steps(slow);
    start_port(SLOW, slow, 4, 2.0, 1);
    for (int p = 1; p <= FAST_PORTS; p++) begin
      cfg = make_cfg(1024, 80, 24, 8, p * 112, 2, p % 4, 1, 0);
      start_port(p, cfg, p, 4.0);
    end
    settle_all();
    while (sb_blocks[SLOW] < 2 && vif.cycle < 200_000) run_cycles(1000);
    check(sb_blocks[SLOW] >= 2, "progress", $sformatf(
          "port %0d delivered %0d blocks", SLOW, sb_blocks[SLOW]));

    // Stall the stream shortly before a block of the slow port is ready
    start = sb_epoch_start(SLOW);
    do begin
      @(posedge vif.clk);
      next_due = plant.due16(SLOW) / 16;
    end while ((plant.sent[SLOW] - start) % 8 != 7 || next_due - vif.cycle > 600);
    sink_stall = 1;
    while ((plant.sent[SLOW] - start) % 8 != 0) @(posedge vif.clk);
    block = (plant.sent[SLOW] - start) / 8 - 1;
    run_cycles(200);

    // Freeze every filter; the change applies from the next block
    frozen = slow;
    frozen.freeze = 7;
    commit(SLOW, frozen, reason, REASON_NONE, 0);
    check(reason == REASON_NONE, "freeze", $sformatf("freeze refused with %0d", reason));
    first_new = sb_events[SLOW][sb_events[SLOW].size()-1].block;
    check(first_new == block + 1, "stimulus", $sformatf(
          "freeze applies from block %0d, want %0d", first_new, block + 1));
    old_slot = watch_slot_of(SLOW, block);
    check(old_slot < 0, "stimulus", $sformatf(
          "the slot of block %0d issued before the commit finished", block));
    run_cycles(1500);
    sink_stall = 0;

    // PENDING holds past the old slot and clears with the first frozen block
    pending_after_old = -1;
    clear_cycle = -1;
    do begin
      apb_read(port_reg(SLOW, PREG_STATUS), word);
      pending  = word[8];
      old_slot = watch_slot_of(SLOW, block);
      if (pending && old_slot >= 0 && apb_done_cycle > watch_cycle[old_slot] + 100)
        pending_after_old = apb_done_cycle;
      if (!pending) clear_cycle = apb_done_cycle;
    end while (pending && vif.cycle < 600_000);
    check(!pending, "freeze", "PENDING never cleared");
    tb_active[SLOW] = frozen;
    tb_pending[SLOW] = 0;
    old_slot = watch_slot_of(SLOW, block);
    new_slot = watch_slot_of(SLOW, first_new);
    check(old_slot >= 0 && watch_freeze[old_slot] == slow.freeze, "freeze", $sformatf(
          "block %0d ran no slot under the old configuration before PENDING cleared", block));
    check(new_slot >= 0 && watch_freeze[new_slot] == 7, "freeze", $sformatf(
          "PENDING cleared before block %0d issued under the frozen configuration", first_new));
    check(pending_after_old > 0, "freeze",
          "PENDING not seen set after the old slot had written back");

    // Write the region once the first frozen slot has read its rows
    if (new_slot >= 0)
      while (vif.cycle < watch_cycle[new_slot] + `CEC_SLOT_LEN_MAX + 40) @(posedge vif.clk);
    check(vif.cycle - clear_cycle < `CEC_SLOT_LEN_MAX + 200, "stimulus",
          "the region was written long after PENDING cleared");
    region_kinds(slow, kind);
    apb_wait_max = 0;
    for (int i = 0; i < 8 * cfg_rows(slow); i++) begin
      int value;
      case (kind[i])
        1: value = random_range(-(1 << 17), 1 << 17);
        3: value = random_range(-(1 << 16), 1 << 16);
        4: value = (1 << 22) + random_range(-(1 << 15), 1 << 15);
        default: value = random_range(-(1 << 15), 1 << 15);
      endcase
      written.push_back(value & 32'hff_ffff);
      apb_write(POOL_WINDOW + 16'(4 * (slow.base + i)), 32'(value & 32'hff_ffff));
    end
    check(apb_wait_max <= 600, "pool-access", $sformatf(
          "pool access waited %0d cycles", apb_wait_max));

    // Read back before the next block, then tell the model once it has run the first frozen block
    bad = 0;
    foreach (written[i]) begin
      apb_read(POOL_WINDOW + 16'(4 * (slow.base + i)), word);
      if (word != 32'(written[i])) bad++;
    end
    check(bad == 0, "freeze-pool", $sformatf("%0d written words read back different", bad));
    while (sb_next[SLOW] <= first_new && vif.cycle < 700_000) @(posedge vif.clk);
    check(sb_next[SLOW] == first_new + 1, "stimulus", $sformatf(
          "model at block %0d when the writes are applied, want %0d", sb_next[SLOW], first_new + 1
          ));
    foreach (written[i]) cec_model_pool_write(slow.base + i, written[i]);

    // Frozen blocks on the written words, then adaptation again
    while (sb_next[SLOW] < first_new + 3 && vif.cycle < 800_000) run_cycles(1000);
    bad = 0;
    foreach (written[i]) begin
      apb_read(POOL_WINDOW + 16'(4 * (slow.base + i)), word);
      if (word != 32'(written[i])) bad++;
    end
    check(bad == 0, "freeze-pool", $sformatf("%0d written words changed by frozen slots", bad));
    commit(SLOW, slow, reason, REASON_NONE);
    settle(SLOW);
    block = sb_next[SLOW];
    while (sb_next[SLOW] < block + 2 && vif.cycle < 880_000) run_cycles(1000);
    finish_traffic();
    check(sb_blocks[SLOW] >= first_new + 5, "progress", $sformatf(
          "port %0d delivered %0d blocks", SLOW, sb_blocks[SLOW]));
  endtask

  // Watched slot of a block, issued after the block was ready, -1 if none has issued
  function int watch_slot_of(int port, int block);
    longint ready;
    int found;
    ready = block_ready_cycle(port, sb_epoch_start(port), block);
    found = -1;
    foreach (watch_seq[i]) if (watch_seq[i] == block % 16 && watch_cycle[i] > ready) found = i;
    return found;
  endfunction

  // evalcommit: a COMMIT write while an evaluation is in progress
  int eval_probe_port = -1;
  bit eval_probe_error;
  bit [31:0] eval_probe_status;

  // Called by commit right after its COMMIT write: a second write back to back, then the status
  virtual task during_evaluation(input int port);
    bit [31:0] unused;
    bit error;
    if (eval_probe_port < 0) return;
    apb_access(1'b1, REG_COMMIT, 32'(eval_probe_port), unused, eval_probe_error, 0);
    apb_access(1'b0, REG_COMMIT_STATUS, 32'h0, eval_probe_status, error, 0);
    eval_probe_port = -1;
  endtask

  task eval_probe_check(input int first, input int second);
    check(eval_probe_status[5:0] == 6'(first) && int'(eval_probe_status[9:8]) == RESULT_EVAL,
          "stimulus", $sformatf(
          "COMMIT_STATUS %04x after the second write, want port %0d still evaluating",
          eval_probe_status[15:0],
          first
          ));
    check(eval_probe_error, "eval-commit", $sformatf(
          "COMMIT of port %0d during the evaluation of port %0d got no PSLVERR", second, first));
  endtask

  task test_evalcommit();
    cec_cfg_t cfg;
    cec_cfg_t other;
    bit [31:0] word;
    int reason;
    watchdog_limit = 400_000;
    wait_ready();
    sink_ready_percent = 90;
    for (int p = 0; p < 2; p++) start_port(p, reference_cfg(p), p);
    settle_all();
    run_cycles(5000);

    // An accepted enable, with a valid enable of another port written inside its evaluation
    other = reference_cfg(3);
    write_shadow(3, other);
    eval_probe_port = 3;
    start_port(2, reference_cfg(2), 2);
    eval_probe_check(2, 3);
    apb_read(REG_COMMIT_STATUS, word);
    check(word[5:0] == 6'd2 && int'(word[9:8]) == RESULT_ACCEPT, "eval-commit", $sformatf(
          "COMMIT_STATUS %04x at the end, want port 2 accepted", word[15:0]));
    port_status_check(3, 0, 0, 0, "after its COMMIT during an evaluation");
    settle(2);

    // A refused change of a running port, with a second COMMIT of the same port inside the evaluation
    cfg = reference_cfg(1);
    cfg.base = 0;
    eval_probe_port = 1;
    commit(1, cfg, reason, REASON_OVERLAP);
    eval_probe_check(1, 1);
    check(reason == REASON_OVERLAP, "eval-commit", $sformatf(
          "overlapping change refused with %0d, want OVERLAP", reason));
    port_status_check(1, 0, 0, 2, "after the refused change");

    // A COMMIT after the evaluation is a normal commit again
    start_port(3, other, 3);
    run_cycles(30_000);
    finish_traffic();
    for (int p = 0; p < 4; p++)
      check(sb_blocks[p] > 20, "progress", $sformatf(
            "port %0d delivered %0d blocks", p, sb_blocks[p]));
  endtask
