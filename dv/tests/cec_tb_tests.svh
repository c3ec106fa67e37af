// Top-level tests, one task per +test name

// Gear offset of the model, which cec_model_pkg does not import
import "DPI-C" function int cec_model_gear(input int port);

class cec_tb_tests extends cec_tb_env;

  // Slot monitor for the slot-length and load measurements
  int slot_count = 0;
  int slot_len_min = 1 << 30;
  int slot_len_max = 0;
  int slot_gap_min = 1 << 30;
  longint slot_prev = -1;
  bit slot_prev_hist = 0;

  // Called by the top at every slot_valid
  function void slot_seen(bit [`CEC_DESC_W-1:0] desc);
    status_slot(desc);
    gear_slot(desc);
    loop_slot(desc);
    overrun_slot(desc);
    decim_slot(desc);
    rate_slot(desc);
    if (!desc[`CEC_DESC_HIST_ONLY]) begin
      int len;
      len = int'(desc[`CEC_CFG_LEN]);
      slot_count++;
      if (len < slot_len_min) slot_len_min = len;
      if (len > slot_len_max) slot_len_max = len;
    end
    if (slot_prev >= 0 && !slot_prev_hist && cycle_now() - slot_prev < longint'(slot_gap_min))
      slot_gap_min = int'(cycle_now() - slot_prev);
    slot_prev = cycle_now();
    slot_prev_hist = desc[`CEC_DESC_HIST_ONLY];
  endfunction

  function void slot_reset();
    slot_prev = -1;
  endfunction

  function longint cycle_now();
    return vif.cycle;
  endfunction

  task wait_slot(input int port, input longint limit = 100_000);
    longint start;
    start = vif.cycle;
    forever begin
      @(posedge vif.clk);
      if (vif.slot_valid && !vif.slot_desc[`CEC_DESC_HIST_ONLY] && int'(vif.slot_desc[`CEC_DESC_PORT]) == port)
        break;
      if (vif.cycle - start > limit) begin
        check(0, "testbench", $sformatf("no slot of port %0d", port));
        break;
      end
    end
  endtask

  // Configurations
  function cec_cfg_t make_cfg(int period, int nec, int nff, int nfb, int base, int mode, int pam,
                              int decim, int freeze);
    cec_cfg_t cfg;
    cfg = cfg_default();
    cfg.period = period;
    cfg.nec = nec;
    cfg.nff = nff;
    cfg.nfb = nfb;
    cfg.base = base;
    cfg.mode = mode;
    cfg.pam = pam;
    cfg.decim = decim;
    cfg.freeze = freeze;
    return cfg;
  endfunction

  function cec_cfg_t reference_cfg(int port);
    return make_cfg(1536, 80, 24, 8, port * 112, 2, 2, 1, 0);
  endfunction

  function void random_steps(ref cec_cfg_t cfg);
    cfg.ec_start = random_range(6, 14);
    cfg.ec_final = random_range(cfg.ec_start, 18);
    cfg.ff_start = random_range(12, 18);
    cfg.ff_final = random_range(cfg.ff_start, 22);
    cfg.fb_start = random_range(8, 14);
    cfg.fb_final = random_range(cfg.fb_start, 18);
    case (random_range(
        0, 3
    ))
      0: cfg.gear = 0;
      1: cfg.gear = random_range(1, 8);
      default: cfg.gear = 1024;
    endcase
    cfg.leak = (random_range(0, 3) == 0) ? random_range(12, 24) : 0;
    cfg.gain = random_range(160, 640);
  endfunction

  // Ports with coefficients and traffic
  task start_port(input int port, input cec_cfg_t cfg, input int loop_id = 0,
                  input real noise = 4.0, input bit farend = 0);
    load_coefficients(cfg, 1 << 17, 1 << 16);
    plant.port_setup(port, loop_id % plant.loop_count, farend, noise, 1.0);
    enable_port(port, cfg);
  endtask

  task run_cycles(input int count);
    repeat (count) @(posedge vif.clk);
  endtask

  task settle_all();
    for (int p = 0; p < NUM_PORTS; p++) if (tb_state[p] != 0 || tb_pending[p]) settle(p);
  endtask

  // Stops traffic, lets every block leave and accounts for blocks never delivered
  task drain_ports();
    int drain;
    plant.stop_all();
    drain = 2000;
    for (int p = 0; p < NUM_PORTS; p++)
      if (tb_state[p] != 0) drain = max2(drain, tb_active[p].period / 2 + 2000);
    repeat (drain) @(posedge vif.clk);
    sb_tail();
  endtask

  task disable_all();
    for (int p = 0; p < NUM_PORTS; p++) if (tb_state[p] == 1) disable_port(p);
    for (int p = 0; p < NUM_PORTS; p++) if (tb_state[p] == 2) settle(p);
  endtask

  function int blocks_of(int port);
    return sb_blocks[port];
  endfunction

  // smoke: two ports, frozen filters, random coefficients
  task test_smoke();
    cec_cfg_t cfg;
    int freeze;
    if (!$value$plusargs("freeze=%d", freeze)) freeze = 7;
    watchdog_limit = 400_000;
    wait_ready();
    sink_ready_percent = 80;
    for (int p = 0; p < 2; p++) begin
      cfg = make_cfg(1024, 80, 24, 8, p * 112, 2, 2, 1, freeze);
      load_coefficients(cfg, 1 << 20, 1 << 19);
      plant.port_setup(p, p, 0, 8.0, 1.0);
      enable_port(p, cfg);
    end
    while ((blocks_of(0) < 200 || blocks_of(1) < 200) && vif.cycle < 300_000) run_cycles(1000);
    finish_traffic();
    for (int p = 0; p < 2; p++) begin
      check(sb_blocks[p] >= 200, "progress", $sformatf(
            "port %0d delivered %0d blocks", p, sb_blocks[p]));
      check(sb_drops[p] == 0, "overruns", $sformatf("port %0d dropped %0d blocks", p, sb_drops[p]));
    end
  endtask

  // Slots of decimation code 0 that start inside the write-back of a slot of another code, or the reverse
  int decim_prev = -1;
  longint decim_prev_end = 0;
  int decim_meets = 0;

  function void decim_slot(bit [`CEC_DESC_W-1:0] desc);
    int code;
    if (desc[`CEC_DESC_HIST_ONLY]) return;
    code = int'(desc[`CEC_CFG_DECIM]);
    if (decim_prev >= 0 && (code == 0) != (decim_prev == 0) && cycle_now() < decim_prev_end + `CEC_WB_DELAY)
      decim_meets++;
    decim_prev = code;
    decim_prev_end = cycle_now() + longint'(desc[`CEC_CFG_LEN]);
  endfunction

  // random: corners and random configurations with adaptation on
  function cec_cfg_t corner_cfg(int round, int index, int base);
    cec_cfg_t cfg;
    int nec;
    int nff;
    int nfb;
    int period;
    cfg = cfg_default();
    random_steps(cfg);
    if (round == 0) begin
      nec = index[0] ? 256 : 16;
      nff = index[1] ? 48 : 8;
      nfb = index[2] ? 16 : 0;
      period = (index % 2 == 0) ? 1024 : 48000;
      // The longest slot, 86 cycles at decimation code 0
      if (index >= 8) begin
        nec = 256;
        nff = 48;
        nfb = 16;
        period = 1024;
      end
    end else begin
      case (random_range(
          0, 3
      ))
        0: nec = 16;
        1: nec = 256;
        default: nec = random_range(16, 256);
      endcase
      case (random_range(
          0, 3
      ))
        0: nff = 8;
        1: nff = 48;
        default: nff = random_range(8, 48);
      endcase
      case (random_range(
          0, 3
      ))
        0: nfb = 0;
        1: nfb = 16;
        default: nfb = random_range(0, 16);
      endcase
      case (random_range(
          0, 5
      ))
        0: period = 1024;
        1: period = 48000;
        2: period = random_range(1024, 1200);
        default: period = random_range(1024, 6144);
      endcase
    end
    cfg.period = period;
    cfg.nec = nec;
    cfg.nff = nff;
    cfg.nfb = nfb;
    cfg.base = base;
    cfg.mode = random_range(1, 2);
    cfg.pam = (round * 3 + index) % 4;
    cfg.decim = (round + index) % 4;
    cfg.freeze = 0;
    return cfg;
  endfunction

  task test_random();
    int rounds;
    int ports;
    int round_cycles;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 3;
    if (!$value$plusargs("round_cycles=%d", round_cycles)) round_cycles = 120_000;
    watchdog_limit = longint'(rounds) * (longint'(round_cycles) + 150_000) + 200_000;
    wait_ready();
    sink_ready_percent = 75;
    for (int round = 0; round < rounds; round++) begin
      int base;
      base  = 0;
      ports = (round == 0) ? 9 : random_range(3, 10);
      for (int i = 0; i < ports; i++) begin
        cec_cfg_t cfg;
        int port;
        int tries;
        port  = (round * 11 + i * 5) % NUM_PORTS;
        tries = 0;
        do begin
          cfg = corner_cfg(tries == 0 ? round : round + 1, i, base);
          tries++;
        end while (predict_reason(
            port, cfg
        ) != REASON_NONE && tries < 30);
        if (predict_reason(port, cfg) != REASON_NONE) continue;
        $display("[%0d] round %0d port %0d %s", vif.cycle, round, port, cfg_text(cfg));
        start_port(port, cfg, i, 2.0, cfg.mode == 2);
        base += cfg_reserve(cfg);
      end
      run_cycles(round_cycles / 2);

      // A running port changes rate, steps, freeze and mode between two of its blocks
      begin
        int port;
        int reason;
        cec_cfg_t cfg;
        port = (round * 11) % NUM_PORTS;
        if (tb_state[port] == 1 && tb_active[port].period <= 6144) begin
          cfg = tb_active[port];
          random_steps(cfg);
          cfg.period = random_range(1024, 1536);
          cfg.freeze = random_range(0, 7);
          cfg.mode   = 3 - cfg.mode;
          if (predict_reason(port, cfg) == REASON_NONE) begin
            $display("[%0d] round %0d port %0d changes to %s", vif.cycle, round, port, cfg_text(cfg
                     ));
            commit(port, cfg, reason);
            settle(port);
          end
        end
      end

      run_cycles(round_cycles / 2);
      drain_ports();
      disable_all();
    end
    finish_traffic();
    $display("random: %0d slots of decimation code 0 next to slots of other codes", decim_meets);
    check(decim_meets > 0, "stimulus", "no slot of decimation code 0 met the write-back of another code");
  endtask

  // refload: the reference load over 2 ms
  task test_refload();
    bit [31:0] perf_cycles;
    bit [31:0] perf_busy;
    bit [31:0] perf_lanes;
    bit [31:0] word;
    int blocks_before;
    int drops_before;
    int late_before;
    int slots_before;
    real busy;
    real lanes;
    real tolerance;
    watchdog_limit = 600_000;
    wait_ready();
    sink_ready_percent = 100;
    for (int p = 0; p < NUM_PORTS; p++) start_port(p, reference_cfg(p), p, 4.0);
    settle_all();
    apb_read(REG_LOAD, word);
    check(word[16:0] == 17'd57360, "admission", $sformatf(
          "LOAD %0d at the reference load, want 57360", word[16:0]));
    apb_read(REG_BLOCKING, word);
    check(int'(word[16:0]) == blocking_term(14, 1536), "admission", $sformatf(
          "BLOCKING %0d, rules give %0d", word[16:0], blocking_term(14, 1536)));
    run_cycles(5000);

    // Measured window
    blocks_before = sb_total_blocks;
    drops_before  = sb_total_drops;
    late_before   = sb_late;
    slot_len_min  = 1 << 30;
    slot_len_max  = 0;
    slot_gap_min  = 1 << 30;
    apb_write(REG_PERF_CLEAR, 32'h1);
    slots_before = slot_count;
    run_cycles(192_000);
    apb_read(REG_PERF_CYCLES, perf_cycles);
    apb_read(REG_PERF_BUSY, perf_busy);
    apb_read(REG_PERF_LANES, perf_lanes);
    busy = real'(perf_busy) / real'(perf_cycles);
    lanes = real'(perf_lanes) / (64.0 * real'(perf_cycles));
    tolerance = 672.0 / real'(perf_cycles);
    $display(
        "refload: %0d cycles, busy %0d (%.4f), lanes %0d (%.4f), slots %0d, slot length %0d to %0d, gap %0d",
        perf_cycles, perf_busy, busy, perf_lanes, lanes, slot_count - slots_before, slot_len_min,
        slot_len_max, slot_gap_min);
    $display("refload: blocks %0d, drops %0d, late blocks %0d", sb_total_blocks - blocks_before,
             sb_total_drops - drops_before, sb_late - late_before);
    check(perf_cycles >= 192_000 && perf_cycles < 192_100, "perf", $sformatf(
          "PERF_CYCLES %0d", perf_cycles));
    check(busy >= 0.875 - tolerance && busy <= 0.875 + tolerance, "refload", $sformatf(
          "busy fraction %.4f, want 0.875 within %.4f", busy, tolerance));
    check(lanes >= 0.78, "refload", $sformatf("productive lane fraction %.4f below 0.78", lanes));
    check(slot_len_min == 14 && slot_len_max == 14, "refload", $sformatf(
          "slot lengths %0d to %0d, want 14", slot_len_min, slot_len_max));
    check(slot_gap_min >= 14, "refload", $sformatf("slots %0d cycles apart", slot_gap_min));
    check(sb_total_drops == drops_before, "refload", "overruns at the reference load");
    check(sb_late == late_before, "refload",
          "a block finished after its port's next block was ready");
    check(sb_total_blocks - blocks_before >= 48 * 240, "refload", $sformatf(
          "only %0d blocks in 2 ms", sb_total_blocks - blocks_before));
    finish_traffic();
  endtask

  // Normal slots that follow a history-only job of their own port
  bit hist_was_last[NUM_PORTS];
  int slots_after_hist = 0;

  function void overrun_slot(bit [`CEC_DESC_W-1:0] desc);
    int port;
    port = int'(desc[`CEC_DESC_PORT]);
    if (port >= NUM_PORTS) return;
    if (!desc[`CEC_DESC_HIST_ONLY] && hist_was_last[port]) slots_after_hist++;
    hist_was_last[port] = desc[`CEC_DESC_HIST_ONLY];
  endfunction

  // backpressure: a sink stall into overruns, then recovery
  task test_backpressure();
    localparam int PORTS = 16;
    localparam int RECOVERY_CYCLES = 30_000;
    cec_cfg_t cfg;
    bit [31:0] word;
    int drops_before;
    int drops_stalled[PORTS];
    int blocks_stalled[PORTS];
    watchdog_limit = 400_000;
    wait_ready();
    apb_write(REG_IRQ_ENABLE, 32'h1);
    sink_ready_percent = 90;
    for (int p = 0; p < PORTS; p++) start_port(p, reference_cfg(p), p, 4.0);
    settle_all();
    run_cycles(20_000);
    check(!vif.irq, "irq", "interrupt before any overrun");
    drops_before = sb_total_drops;
    slots_after_hist = 0;

    sink_stall   = 1;
    run_cycles(3072);
    sink_stall = 0;
    run_cycles(2000);
    apb_read(REG_IRQ_STATUS, word);
    check(word[0], "irq", "IRQ_STATUS.OVERRUN not set after the stall");
    check(vif.irq, "irq", "irq low after overruns with the overrun cause enabled");
    apb_read(REG_IRQ_PORTS_LO, word);
    check(word[15:0] != 0, "irq", "IRQ_PORTS_LO shows no port after overruns");
    for (int p = 0; p < PORTS; p++) begin
      drops_stalled[p]  = sb_drops[p];
      blocks_stalled[p] = sb_blocks[p];
    end
    run_cycles(RECOVERY_CYCLES);
    check(sb_total_drops > drops_before, "stimulus", "the stall made no overrun");
    check(slots_after_hist > 0, "stimulus", "no port issued a block right after its own history-only job");

    // Every port delivers each block of a PERIOD / 2 cycle block period again, compared with the model
    for (int p = 0; p < PORTS; p++) begin
      cfg = reference_cfg(p);
      check(sb_drops[p] == drops_stalled[p], "recovery", $sformatf(
            "port %0d dropped %0d blocks after the stall had ended", p, sb_drops[p] - drops_stalled[p]));
      check(sb_blocks[p] - blocks_stalled[p] >= RECOVERY_CYCLES / (cfg.period / 2) - 1,
            "recovery", $sformatf("port %0d delivered %0d blocks in the %0d cycles after the stall", p,
            sb_blocks[p] - blocks_stalled[p], RECOVERY_CYCLES));
    end
    finish_traffic();
    $display("backpressure: %0d drops detected, %0d slots right after a history-only job of their port",
             sb_total_drops - drops_before, slots_after_hist);
  endtask

  // rateup: a commit that makes a port more than twice as fast while its last slow block waits behind a
  // stalled sink, so that blocks under the new PERIOD become ready before the slow block's own deadline
  typedef struct {
    int port;
    cec_cfg_t slow;
    cec_cfg_t fast;
    bit committed;
    int waiting;
    longint waiting_ready;
    longint commit_write;
    longint commit_done;
    bit counted;
    longint count_cycle;
    int count_read;
  } rateup_case_t;

  bit rateup_watch[NUM_PORTS];
  bit rateup_dropped[NUM_PORTS][int];

  function int blocks_ready(int port);
    return (plant.sent[port] - sb_epoch_start(port)) / 8;
  endfunction

  function longint ready_of(int port, int block);
    return block_ready_cycle(port, sb_epoch_start(port), block);
  endfunction

  // Deadline of a block by Interface, Overruns: half its block period after it is ready, for the waiting
  // block no later than half the new block period after the commit is accepted (taken at the end of the
  // commit, the latest cycle it can be), and no later than a quarter of the next block's period after that
  // one is ready
  function longint rateup_deadline(rateup_case_t item, int block);
    longint ready;
    longint next_ready;
    longint deadline;
    int period;
    int next_period;
    period = (block <= item.waiting) ? item.slow.period : item.fast.period;
    next_period = (block < item.waiting) ? item.slow.period : item.fast.period;
    ready = ready_of(item.port, block);
    next_ready = ready_of(item.port, block + 1);
    deadline = ready + period / 2;
    if (block == item.waiting && item.commit_done + item.fast.period / 2 < deadline)
      deadline = item.commit_done + item.fast.period / 2;
    if (next_ready < deadline && next_ready + next_period / 8 < deadline)
      deadline = next_ready + next_period / 8;
    return deadline;
  endfunction

  function bit rateup_drop_of(int port, int block);
    return rateup_dropped[port].exists(block) && rateup_dropped[port][block];
  endfunction

  task test_rateup();
    localparam int CASES = 2;
    localparam int RESUME_DELAY = 4000;
    localparam int FAST_BLOCKS = 32;
    localparam int COUNT_MARGIN = 100;
    rateup_case_t item[CASES];
    int reason;
    int fill;
    int ready_at_stall;
    int ready_now;
    int first_after[CASES];
    longint resume;
    longint limit;
    bit [31:0] word;
    watchdog_limit = 250_000;
    wait_ready();
    sink_ready_percent = 90;

    // Port 31 in data mode, port 9 in echo training with other lengths, PAM order and decimation
    item[0].port = 31;
    item[0].slow = make_cfg(10713, 16, 8, 0, 0, 2, 2, 1, 0);
    item[0].fast = item[0].slow;
    item[0].fast.period = 1500;
    item[1].port = 9;
    item[1].slow = make_cfg(6144, 48, 16, 4, 64, 1, 1, 0, 0);
    random_steps(item[1].slow);
    item[1].fast = item[1].slow;
    item[1].fast.period = 1024;
    foreach (item[i]) begin
      item[i].committed = 0;
      item[i].counted = 0;
      rateup_watch[item[i].port] = 1;
      start_port(item[i].port, item[i].slow, i + 1, 4.0);
    end
    settle_all();
    while ((blocks_of(item[0].port) < 1 || blocks_of(item[1].port) < 1) && vif.cycle < 40_000)
      run_cycles(100);
    check(blocks_of(item[0].port) >= 1 && blocks_of(item[1].port) >= 1, "progress",
          "a port delivered no block before the stall");

    // The stall fills the output FIFO, after which every block waits for its deadline. The shadow words
    // of the faster configuration are written now, so that each commit is only the COMMIT write.
    sink_stall = 1;
    ready_at_stall = 0;
    foreach (item[i]) ready_at_stall += blocks_ready(item[i].port);
    fill = `CEC_OUT_FIFO_DEPTH / 8 + 2;
    foreach (item[i]) write_shadow(item[i].port, item[i].fast);

    // Once the FIFO is full, commit between a block's ready event and the next symbol, then read
    // OVERRUNS between the capped and the uncapped deadline of the waiting block
    limit = vif.cycle + 60_000;
    while (!(item[0].counted && item[1].counted) && vif.cycle < limit) begin
      @(posedge vif.clk);
      ready_now = 0;
      foreach (item[i]) ready_now += blocks_ready(item[i].port);
      foreach (item[i]) begin
        int port;
        int newest;
        port = item[i].port;
        newest = blocks_ready(port) - 1;
        if (!item[i].committed && ready_now - ready_at_stall >= fill &&
            vif.cycle - ready_of(port, newest) >= 64 &&
            vif.cycle - ready_of(port, newest) < item[i].slow.period / 16 - 150) begin
          item[i].waiting = newest;
          item[i].waiting_ready = ready_of(port, newest);
          commit(port, item[i].fast, reason, REASON_NONE, 0, 1);
          check(reason == REASON_NONE, "commit", $sformatf("port %0d refused with %0d", port, reason));
          item[i].commit_write = commit_write_cycle;
          item[i].commit_done = commit_done_cycle;
          item[i].committed = 1;
          check(plant.sent[port] == sb_epoch_start(port) + 8 * (newest + 1), "stimulus", $sformatf(
                "port %0d sent a symbol of block %0d before its commit ended", port, newest + 1));
        end else if (item[i].committed && !item[i].counted && blocks_ready(port) > item[i].waiting + 1 &&
                     vif.cycle >= ready_of(port, item[i].waiting + 1) + item[i].fast.period / 8 + 150) begin
          apb_read(port_reg(port, PREG_OVERRUNS), word);
          item[i].count_cycle = apb_done_cycle;
          item[i].count_read = int'(word[15:0]);
          item[i].counted = 1;
        end
      end
    end
    check(item[0].counted && item[1].counted, "stimulus", "the commits and OVERRUNS reads did not happen");

    // The sink takes beats again a few thousand cycles after the later commit
    resume = item[0].commit_done > item[1].commit_done ? item[0].commit_done : item[1].commit_done;
    while (vif.cycle < resume + RESUME_DELAY) @(posedge vif.clk);
    sink_stall = 0;
    resume = vif.cycle;
    foreach (item[i]) first_after[i] = blocks_ready(item[i].port);
    foreach (item[i]) settle(item[i].port);
    limit = vif.cycle + 60_000;
    while ((sb_next[item[0].port] < first_after[0] + FAST_BLOCKS ||
            sb_next[item[1].port] < first_after[1] + FAST_BLOCKS) && vif.cycle < limit)
      run_cycles(500);
    finish_traffic();

    foreach (item[i]) begin
      int port;
      int early;
      int expected;
      int stalled_drops;
      int delivered;
      longint uncapped;
      port = item[i].port;
      uncapped = item[i].waiting_ready + item[i].slow.period / 2;

      // The case itself, from the strobes the AFE sent and the blocks missing from TUSER
      check(item[i].waiting_ready < item[i].commit_write &&
            item[i].commit_done < rateup_deadline(item[i], item[i].waiting), "stimulus", $sformatf(
            "port %0d: commit at %0d..%0d not inside the wait of block %0d (ready %0d)", port,
            item[i].commit_write, item[i].commit_done, item[i].waiting, item[i].waiting_ready));
      check(rateup_drop_of(port, item[i].waiting), "stimulus", $sformatf(
            "port %0d block %0d was not dropped, so it did not wait behind the stall", port, item[i].waiting));
      early = 0;
      while (ready_of(port, item[i].waiting + 1 + early) < uncapped) early++;
      check(early >= 3, "stimulus", $sformatf(
            "port %0d: %0d blocks under PERIOD %0d ready before block %0d's uncapped deadline", port, early,
            item[i].fast.period, item[i].waiting));

      // OVERRUNS during the stall counts exactly the drops whose deadline had passed
      expected = 0;
      for (int b = 0; b < sb_next[port]; b++) begin
        longint deadline;
        if (!rateup_drop_of(port, b)) continue;
        deadline = rateup_deadline(item[i], b);
        check(deadline < item[i].count_cycle - COUNT_MARGIN || deadline > item[i].count_cycle + COUNT_MARGIN,
              "stimulus", $sformatf("port %0d: OVERRUNS read at %0d too close to block %0d's deadline %0d",
              port, item[i].count_cycle, b, deadline));
        if (deadline < item[i].count_cycle) expected++;
      end
      check(item[i].count_read == expected, "overruns", $sformatf(
            "port %0d: OVERRUNS %0d at cycle %0d, deadlines passed by then %0d", port, item[i].count_read,
            item[i].count_cycle, expected));

      // Every block whose deadline came during the stall is dropped, every block ready after it delivered
      stalled_drops = 0;
      delivered = 0;
      for (int b = item[i].waiting; b < sb_next[port]; b++) begin
        if (rateup_deadline(item[i], b) < resume - COUNT_MARGIN) begin
          check(rateup_drop_of(port, b), "overruns", $sformatf(
                "port %0d block %0d had its deadline in the stall and was delivered", port, b));
          stalled_drops++;
        end
        if (ready_of(port, b) >= resume) begin
          check(!rateup_drop_of(port, b), "overruns", $sformatf(
                "port %0d block %0d ready after the stall was dropped", port, b));
          if (!rateup_drop_of(port, b)) delivered++;
        end
      end
      check(delivered >= FAST_BLOCKS, "progress", $sformatf(
            "port %0d delivered %0d blocks under PERIOD %0d after the stall", port, delivered,
            item[i].fast.period));
      apb_read(port_reg(port, PREG_STATUS), word);
      check(word[0], "overruns", $sformatf("port %0d OVERRUN flag clear after %0d drops", port, sb_drops[port]));
      $display(
          "rateup: port %0d block %0d ready %0d, commit %0d to %0d, deadline %0d capped to %0d, %0d blocks of PERIOD %0d ready before it, %0d drops in the stall, %0d in all, %0d blocks delivered after it",
          port, item[i].waiting, item[i].waiting_ready, item[i].commit_write, item[i].commit_done, uncapped,
          rateup_deadline(item[i], item[i].waiting), early, item[i].fast.period, stalled_drops, sb_drops[port],
          delivered);
    end
  endtask

  // commit: every refusal reason with the design review's cases
  task expect_commit(input int port, input cec_cfg_t cfg, input int want);
    int reason;
    commit(port, cfg, reason, want);
    check(reason == want, "reason", $sformatf(
          "port %0d %s: reason %0d, case wants %0d", port, cfg_text(cfg), reason, want));
  endtask

  task test_commit();
    cec_cfg_t cfg;
    cec_cfg_t bad;
    int reason;
    bit [31:0] word;
    int base;
    watchdog_limit = 1_500_000;

    // Clearing after reset
    apply_reset();
    cfg = make_cfg(1536, 80, 24, 8, 0, 2, 2, 1, 0);
    expect_commit(0, cfg, REASON_CLEARING);
    wait_ready();

    // Error responses and ignored writes
    begin
      bit [31:0] data;
      bit error;
      bit [15:0] unmapped[5];
      unmapped = '{16'h0030, 16'h0002, 16'h1c00, 16'he000, 16'h1032};
      foreach (unmapped[i]) begin
        apb_access(1'b0, unmapped[i], 32'h0, data, error);
        check(error, "apb-error", $sformatf("no PSLVERR on a read of 0x%04x", unmapped[i]));
      end
      apb_access(1'b1, REG_COMMIT, 32'd48, data, error);
      check(error, "apb-error", "no PSLVERR on COMMIT of port 48");
      apb_access(1'b1, REG_ID, 32'h1234_5678, data, error);
      check(!error, "apb-error", "PSLVERR on a write to ID");
      apb_read(REG_ID, data);
      check(data == ID_VALUE, "apb-error", $sformatf("ID reads %08x after a write", data));
    end

    // Loop and monitor words, status block and convergence bits
    begin
      bit [31:0] data;
      bit error;
      longint waited;
      apb_read(port_reg(5, PREG_LOOP), data);
      check(data == 0, "registers", $sformatf("LOOP reads %08x after reset", data));
      apb_read(port_reg(5, PREG_MON), data);
      check(data == 0, "registers", $sformatf("MON reads %08x after reset", data));
      apb_read(port_reg(5, PREG_LOCK), data);
      check(data == 0, "registers", $sformatf("LOCK reads %08x after reset", data));
      apb_write(port_reg(5, PREG_LOOP), 32'hffff_ffff);
      apb_write(port_reg(5, PREG_MON), 32'hffff_ffff);
      apb_write(port_reg(5, PREG_LOCK), 32'hffff_ffff);
      apb_read(port_reg(5, PREG_LOOP), data);
      check(data == 32'h7fff_ffff, "registers", $sformatf("LOOP reads %08x", data));
      apb_read(port_reg(5, PREG_MON), data);
      check(data == 32'h1fff_ffff, "registers", $sformatf("MON reads %08x", data));
      apb_read(port_reg(5, PREG_LOCK), data);
      check(data == 32'hffff_003f, "registers", $sformatf("LOCK reads %08x", data));
      apb_read(port_reg(5, PREG_GAIN), data);
      check(data == 256, "registers", $sformatf("GAIN reads %0d after LOOP, MON and LOCK writes", data));
      apb_read(port_reg(6, PREG_MON), data);
      check(data == 0, "registers", $sformatf("MON of port 6 reads %08x", data));
      apb_read(port_reg(6, PREG_LOCK), data);
      check(data == 0, "registers", $sformatf("LOCK of port 6 reads %08x", data));
      apb_write(port_reg(5, PREG_LOOP), 32'h0);
      apb_write(port_reg(5, PREG_MON), 32'h0);
      apb_write(port_reg(5, PREG_LOCK), 32'h0);

      // LOCK keeps WINDOW [5:0] and CENTER [31:16]
      apb_read(port_reg(5, PREG_LOCK), data);
      check(data == 0, "registers", $sformatf("LOCK reads %08x after reset", data));
      apb_write(port_reg(5, PREG_LOCK), 32'hffff_ffff);
      apb_read(port_reg(5, PREG_LOCK), data);
      check(data == 32'hffff_003f, "registers", $sformatf("LOCK reads %08x", data));
      apb_read(port_reg(5, PREG_MON), data);
      check(data == 0, "registers", $sformatf("MON reads %08x after a LOCK write", data));
      apb_read(port_reg(6, PREG_LOCK), data);
      check(data == 0, "registers", $sformatf("LOCK of port 6 reads %08x", data));
      apb_write(port_reg(5, PREG_LOCK), 32'h0);

      for (int w = 0; w < 16; w++) begin
        apb_access(1'b0, stat_reg(7, 4'(w)), 32'h0, data, error);
        waited = apb_done_cycle - apb_start_cycle;
        check(!error, "registers", $sformatf("PSLVERR on status word %0d", w));
        check(waited <= STAT_ANSWER_MAX + 3, "registers", $sformatf(
              "status word %0d answered after %0d cycles", w, waited));
        if (w >= STAT_WORDS) begin
          check(data == 0, "registers", $sformatf("status word %0d reads %08x", w, data));
        end
      end
      apb_access(1'b1, stat_reg(7, STAT_MSE), 32'h1234_5678, data, error);
      check(!error, "registers", "PSLVERR on a write to the status block");
      apb_access(1'b0, stat_reg(48, STAT_LIVE_GAIN), 32'h0, data, error);
      check(error, "registers", "no PSLVERR on the status block of port 48");

      apb_write(REG_IRQ_ENABLE, 32'hffff_ffff);
      apb_read(REG_IRQ_ENABLE, data);
      check(data == 32'((1 << `CEC_IRQ_W) - 1), "registers", $sformatf("IRQ_ENABLE reads %08x", data));
      apb_write(REG_IRQ_ENABLE, 32'h0);
      apb_write(port_reg(5, PREG_STATUS), 32'h10);
    end

    // LOOP, MON and LOCK travel with the committed configuration
    begin
      bit [31:0] loop_value;
      bit [31:0] mon_value;
      bit [31:0] lock_value;
      loop_value = 32'h5a5a_5a5a & 32'h7fff_ffff;
      mon_value = 32'h1c3a_5a5a & 32'h1fff_ffff;
      // The model runs this port with LOOP and LOCK at zero, so CENTER sits 22 steps below PHASE_POS,
      // well inside the window, to avoid a refusal in the few blocks that it runs
      lock_value = lock_word(45, -22);
      apb_write(port_reg(9, PREG_LOOP), loop_value);
      apb_write(port_reg(9, PREG_MON), mon_value);
      apb_write(port_reg(9, PREG_LOCK), lock_value);
      start_port(9, make_cfg(1536, 80, 24, 8, 1008, 2, 2, 1, 0), 9);
      wait_slot(9);
      check(vif.slot_desc[`CEC_CFG_LOOP] == loop_value[`CEC_LOOPREG_W-1:0], "registers",
            "LOOP not in the slot descriptor");
      check(vif.slot_desc[`CEC_CFG_MON] == mon_value[`CEC_MONREG_W-1:0], "registers",
            "MON not in the slot descriptor");
      check(vif.slot_desc[`CEC_CFG_WINDOW] == lock_value[`CEC_LOCKREG_WINDOW] &&
              vif.slot_desc[`CEC_CFG_CENTER] == lock_value[`CEC_LOCKREG_CENTER], "registers",
            "LOCK not in the slot descriptor");
      disable_port(9);
      settle(9);
      apb_write(port_reg(9, PREG_LOOP), 32'h0);
      apb_write(port_reg(9, PREG_MON), 32'h0);
      apb_write(port_reg(9, PREG_LOCK), 32'h0);
    end

    // Range, each limit and its accepted boundary
    for (int i = 0; i < 22; i++) begin
      bad = cfg;
      case (i)
        0: bad.period = 1023;
        1: bad.period = 1024;
        2: bad.period = 48001;
        3: bad.period = 48000;
        4: bad.nec = 15;
        5: bad.nec = 16;
        6: bad.nec = 257;
        7: bad.nec = 256;
        8: bad.nff = 7;
        9: bad.nff = 8;
        10: bad.nff = 49;
        11: bad.nff = 48;
        12: bad.nfb = 17;
        13: bad.nfb = 16;
        14: bad.mode = 3;
        15: bad.mode = 1;
        16: bad.ec_start = bad.ec_final + 1;
        17: bad.ff_start = bad.ff_final + 1;
        18: bad.fb_start = bad.fb_final + 1;
        19: bad.ec_start = bad.ec_final;
        20: bad.base = 8;
        default: bad.base = 16;
      endcase
      expect_commit(0, bad,
                    (i == 20) ? REASON_ALIGN : ((i < 16 && i % 2 == 0) || (i >= 16 && i <= 18)) ?
                    REASON_RANGE : REASON_NONE);
      if (tb_state[0] == 1) begin
        disable_port(0);
        settle(0);
      end
    end

    // Mode off is accepted whatever the other fields hold
    bad = cfg;
    bad.mode = 0;
    bad.period = 5;
    bad.nec = 300;
    bad.base = 7;
    expect_commit(3, bad, REASON_NONE);

    // Pool boundary (DR-9): 32 regions of 192 words fill the pool exactly
    for (int p = 0; p < 32; p++)
      expect_commit(p, make_cfg(4096, 48, 48, 16, p * 192, 2, 2, 1, 0), REASON_NONE);
    expect_commit(32, make_cfg(4096, 48, 48, 16, 6144, 2, 2, 1, 0), REASON_POOL);
    expect_commit(32, make_cfg(4096, 48, 48, 16, 6128, 2, 2, 1, 0), REASON_POOL);
    expect_commit(32, make_cfg(4096, 16, 8, 0, 6112, 2, 2, 1, 0), REASON_OVERLAP);
    disable_all();

    // Load with the reference set, then one long fast slot too many
    for (int p = 0; p < 47; p++) expect_commit(p, reference_cfg(p), REASON_NONE);
    expect_commit(47, make_cfg(1024, 256, 24, 8, 5264, 2, 2, 1, 0), REASON_LOAD);
    expect_commit(47, reference_cfg(47), REASON_NONE);
    apb_read(REG_LOAD, word);
    check(word[16:0] == 17'd57360, "admission", $sformatf("LOAD %0d, want 57360", word[16:0]));
    apb_read(REG_BLOCKING, word);
    check(int'(word[16:0]) == blocking_term(14, 1536), "admission", $sformatf(
          "BLOCKING %0d, rules give %0d", word[16:0], blocking_term(14, 1536)));
    disable_all();

    // Blocking (DR-8): a slow long port, two short fast ports and four long fast ports pass, the fifth fails
    base = 0;
    expect_commit(0, make_cfg(48000, 256, 48, 16, base, 2, 2, 0, 0), REASON_NONE);
    base += 352;
    for (int p = 1; p < 3; p++) begin
      expect_commit(p, make_cfg(1024, 16, 8, 0, base, 2, 2, 1, 0), REASON_NONE);
      base += 32;
    end
    for (int p = 3; p < 7; p++) begin
      expect_commit(p, make_cfg(1024, 256, 8, 0, base, 2, 2, 0, 0), REASON_NONE);
      base += 352;
    end
    expect_commit(7, make_cfg(1024, 256, 8, 0, base, 2, 2, 0, 0), REASON_BLOCKING);
    disable_all();

    // A 32 kbaud port with R = 43 among fast ports up to the load limit stays admitted
    base = 0;
    expect_commit(0, make_cfg(48000, 256, 24, 8, base, 2, 2, 1, 0), REASON_NONE);
    base += 352;
    for (int p = 1; p < 46; p++) begin
      expect_commit(p, make_cfg(1024, 60, 8, 0, base, 2, 2, 1, 0), REASON_NONE);
      base += 80;
    end
    expect_commit(46, make_cfg(1024, 60, 8, 0, base, 2, 2, 1, 0), REASON_LOAD);
    disable_all();

    // Overlap and in-place length change (DR-4) on a running port
    start_port(1, reference_cfg(1), 1);
    settle(1);
    expect_commit(2, make_cfg(1536, 80, 24, 8, 208, 2, 2, 1, 0), REASON_OVERLAP);
    expect_commit(1, make_cfg(1536, 80, 22, 8, 112, 2, 2, 1, 0), REASON_INPLACE);
    expect_commit(1, make_cfg(1536, 80, 22, 8, 176, 2, 2, 1, 0), REASON_INPLACE);
    cfg = reference_cfg(1);
    cfg.ec_start = 8;
    expect_commit(1, cfg, REASON_NONE);

    // Busy while the change is pending
    cfg.ec_start = 9;
    expect_commit(1, cfg, REASON_BUSY);
    settle(1);
    cfg = make_cfg(1536, 80, 22, 8, 1024, 2, 2, 1, 0);
    load_coefficients(cfg, 1 << 17, 1 << 16);
    expect_commit(1, cfg, REASON_NONE);
    settle(1);

    // Busy while stopping: mode off lands on an issued slot, then a quick re-enable
    apb_write(port_reg(1, PREG_MODE), mode_word(make_cfg(1536, 80, 22, 8, 1024, 0, 2, 1, 0)));
    wait_slot(1);
    bad = tb_active[1];
    bad.mode = 0;
    commit(1, bad, reason, REASON_NONE, 0, 1);
    check(reason == REASON_NONE, "reason", "mode off refused");
    apb_write(port_reg(1, PREG_MODE), mode_word(cfg));
    commit(1, cfg, reason, REASON_BUSY, 0, 1);
    check(reason == REASON_BUSY, "reason", $sformatf(
          "re-enable while stopping gave reason %0d, want BUSY", reason));
    settle(1);
    finish_traffic();
  endtask

  // odd: an odd number of active ports
  task test_odd();
    cec_cfg_t cfg;
    int base;
    watchdog_limit = 500_000;
    wait_ready();
    sink_ready_percent = 70;
    base = 0;
    for (int i = 0; i < 5; i++) begin
      cfg =
          make_cfg(1024 + 128 * i, 40 + 40 * i, 8 + 8 * i, 3 * i, base, 1 + i % 2, i % 4, i % 4, 0);
      random_steps(cfg);

      // A large gain on the last port saturates gz and y
      if (i == 4) cfg.gain = 200_000;
      start_port(3 + 7 * i, cfg, i, 4.0, i % 2 == 1);
      base += cfg_reserve(cfg);
    end
    run_cycles(150_000);
    finish_traffic();
    check(sb_total_blocks > 5 * 200, "progress", $sformatf("%0d blocks", sb_total_blocks));
    check(sb_sat_beats > 0, "stimulus", "no saturated beat");
  endtask

  // reset: reset in mid-traffic, then an access in the first vif.cycle after it
  task test_reset();
    cec_cfg_t cfg;
    bit [31:0] word;
    int reason;
    longint released;
    longint started;
    watchdog_limit = 400_000;
    wait_ready();
    sink_ready_percent = 85;
    for (int p = 0; p < 4; p++) start_port(p * 3, reference_cfg(p), p);
    run_cycles(30_000);

    // Reset with an APB access held open and traffic running
    @(posedge vif.clk);
    vif.rst <= 1'b1;
    vif.s_apb_psel <= 1'b1;
    vif.s_apb_penable <= 1'b0;
    vif.s_apb_pwrite <= 1'b0;
    vif.s_apb_paddr <= REG_ID;
    @(posedge vif.clk);
    vif.s_apb_penable <= 1'b1;
    repeat (12) begin
      @(posedge vif.clk);
      check(
          !vif.s_apb_pready && !vif.s_apb_pslverr && !vif.m_axis_tvalid && !vif.m_cmd_valid && !vif.irq,
          "reset", "an output is high during reset");
    end
    sb_reset();
    plant.stop_all();

    // First vif.cycle after reset: setup phase of an ID read
    vif.rst <= 1'b0;
    vif.s_apb_psel <= 1'b1;
    vif.s_apb_penable <= 1'b0;
    vif.s_apb_paddr <= REG_ID;
    released = vif.cycle + 1;
    @(posedge vif.clk);
    check(!vif.s_apb_pready, "reset", "PREADY high in the setup phase");
    vif.s_apb_penable <= 1'b1;
    @(posedge vif.clk);
    check(!vif.s_apb_pready, "reset", "PREADY high in the first access cycle");
    @(posedge vif.clk);
    check(vif.s_apb_pready && vif.s_apb_prdata == ID_VALUE && !vif.s_apb_pslverr, "reset",
          $sformatf(
          "ID access after reset: PREADY %0d PRDATA %08x PSLVERR %0d",
          vif.s_apb_pready,
          vif.s_apb_prdata,
          vif.s_apb_pslverr
          ));
    vif.s_apb_psel <= 1'b0;
    vif.s_apb_penable <= 1'b0;

    // Clear in progress: STATUS.READY low, commits refused, pool access waits
    apb_read(REG_STATUS, word);
    check(!word[0], "reset", "STATUS.READY set right after reset");
    cfg = reference_cfg(0);
    commit(0, cfg, reason, REASON_CLEARING);
    check(reason == REASON_CLEARING, "reset", $sformatf(
          "commit during the clear gave reason %0d", reason));
    started = vif.cycle;
    apb_read(POOL_WINDOW + 16'h40, word);
    check(apb_done_cycle - released >= 384, "reset", $sformatf(
          "pool read finished %0d cycles after reset", apb_done_cycle - released));
    check(word == 0, "reset", $sformatf("pool word 16 reads %06x after the clear", word));
    wait_ready();
    for (int p = 0; p < 4; p++) begin
      cfg = reference_cfg(p);
      cfg.decim = p;
      start_port(p * 5, cfg, p);
    end
    run_cycles(40_000);
    finish_traffic();
    check(sb_total_blocks > 4 * 40, "progress", $sformatf("%0d blocks after reset", sb_total_blocks
          ));
  endtask

  // resetregs: a reset of one clock edge under traffic, then every global register and the per-port and status
  // blocks of one port read from the first cycle after it, against the reset values of the interface document
  localparam int RESET_PORT = 37;

  task reset_read(input string name, input bit [15:0] addr, input bit [31:0] want, input bit want_error = 0,
                  input int waits = 1);
    bit [31:0] value;
    bit error;
    apb_access(1'b0, addr, 32'h0, value, error, 0);
    check(value == want && error == want_error, "reset-value", $sformatf(
          "%s (0x%04x) reads %08x with PSLVERR %0d, want %08x with PSLVERR %0d", name, addr, value, error, want,
          want_error));
    if (waits >= 0)
      check(apb_done_cycle - apb_start_cycle - 1 == waits, "reset-waits", $sformatf(
            "%s took %0d wait states, want %0d", name, apb_done_cycle - apb_start_cycle - 1, waits));
    check(!vif.irq && !vif.m_axis_tvalid && !vif.m_cmd_valid, "reset-value", $sformatf(
          "irq, TVALID or m_cmd_valid high at the read of %s", name));
  endtask

  task test_resetregs();
    localparam bit [15:0] SHADOW_OFFSET[10] = '{'h00, 'h04, 'h08, 'h0c, 'h10, 'h14, 'h18, 'h1c, 'h28, 'h2c};
    localparam bit [31:0] SHADOW_BITS[10] = '{
        32'h0000_ffff,
        32'h1f3f_01ff,
        32'h0000_1fff,
        32'h007f_7333,
        32'h3fff_ffff,
        32'h001f_ffff,
        32'h0003_ffff,
        32'h7fff_ffff,
        32'h1fff_ffff,
        32'hffff_003f
    };
    cec_cfg_t cfg;
    bit [31:0] word;
    bit error;
    int reason;
    longint reset_mark;
    bit [15:0] block;
    bit [15:0] status;
    watchdog_limit = 200_000;
    wait_ready();

    // Every global register away from its reset value
    apb_write(16'h0024, 32'h7f);
    for (int i = 0; i < 2; i++) begin
      int port;
      port = (i == 0) ? 3 : RESET_PORT;
      cfg = reference_cfg(port);
      cfg.gain = 200_000;
      start_port(port, cfg, i);
    end
    run_cycles(4_000);
    sink_stall = 1;
    run_cycles(8_000);
    cfg = reference_cfg(40);
    cfg.mode = 2;
    cfg.period = 100;
    write_shadow(40, cfg);
    commit(40, cfg, reason, REASON_RANGE, 1, 1);
    for (int w = 0; w < 10; w++) apb_write(port_reg(RESET_PORT, SHADOW_OFFSET[w]), 32'hffff_ffff);

    // State before the reset
    apb_read(16'h0014, word);
    check(word == (32'd40 | (32'd3 << 8) | (32'd1 << 12)), "stimulus", $sformatf("COMMIT_STATUS %08x", word));
    apb_read(16'h0020, word);
    check(word[0] && word[1] && word[4], "stimulus", $sformatf("IRQ_STATUS %08x before the reset", word));
    apb_read(16'h0024, word);
    check(word == 32'h7f, "stimulus", $sformatf("IRQ_ENABLE %08x before the reset", word));
    apb_read(16'h0028, word);
    check(word == 32'h8, "stimulus", $sformatf("IRQ_PORTS_LO %08x before the reset", word));
    apb_read(16'h002c, word);
    check(word == 32'h20, "stimulus", $sformatf("IRQ_PORTS_HI %08x before the reset", word));
    for (bit [15:0] addr = 16'h0008; addr <= 16'h000c; addr += 4) begin
      apb_read(addr, word);
      check(word != 0, "stimulus", $sformatf("0x%04x reads zero before the reset", addr));
    end
    for (bit [15:0] addr = 16'h0040; addr <= 16'h0048; addr += 4) begin
      apb_read(addr, word);
      check(word != 0, "stimulus", $sformatf("0x%04x reads zero before the reset", addr));
    end
    for (int w = 0; w < 10; w++) begin
      apb_read(port_reg(RESET_PORT, SHADOW_OFFSET[w]), word);
      check(word == SHADOW_BITS[w], "shadow-bits", $sformatf(
            "shadow word 0x%02x of port %0d reads %08x after a write of ones, want %08x", SHADOW_OFFSET[w],
            RESET_PORT, word, SHADOW_BITS[w]));
    end
    apb_read(port_reg(RESET_PORT, PREG_STATUS), word);
    check(word[0] && word[1] && word[11:10] == 2, "stimulus", $sformatf("PORT_STATUS %08x before the reset", word));
    apb_read(port_reg(RESET_PORT, PREG_OVERRUNS), word);
    check(word != 0, "stimulus", "no overrun before the reset");
    apb_read(stat_reg(RESET_PORT, STAT_LIVE_GAIN), word);
    check(word != 0, "stimulus", "LIVE_GAIN reads zero before the reset");
    @(posedge vif.clk);
    check(vif.irq && vif.m_axis_tvalid, "stimulus", "irq or TVALID low before the reset");

    // Reset for exactly one rising edge
    vif.rst <= 1'b1;
    @(posedge vif.clk);
    check(!vif.irq, "reset", "irq high while rst is high");
    reset_mark = vif.cycle;
    sb_reset();
    plant.stop_all();
    sink_stall = 0;
    vif.rst <= 1'b0;

    // Global registers from the first cycle after it
    reset_read("ID", 16'h0000, 32'h0cec_0100);
    reset_read("STATUS", 16'h0004, 32'h0);
    reset_read("LOAD", 16'h0008, 32'h0);
    reset_read("BLOCKING", 16'h000c, 32'h0);
    reset_read("COMMIT", 16'h0010, 32'h0);
    reset_read("COMMIT_STATUS", 16'h0014, 32'h0);
    reset_read("word 0x018", 16'h0018, 32'h0, 1);
    reset_read("word 0x01C", 16'h001c, 32'h0, 1);
    reset_read("IRQ_STATUS", 16'h0020, 32'h0);
    reset_read("IRQ_ENABLE", 16'h0024, 32'h0);
    reset_read("IRQ_PORTS_LO", 16'h0028, 32'h0);
    reset_read("IRQ_PORTS_HI", 16'h002c, 32'h0);
    for (bit [15:0] addr = 16'h0030; addr <= 16'h003c; addr += 4)
      reset_read($sformatf("word 0x%03x", addr), addr, 32'h0, 1);
    apb_access(1'b0, 16'h0040, 32'h0, word, error, 0);
    check(word == 32'(apb_start_cycle - reset_mark) && !error, "reset-value", $sformatf(
          "PERF_CYCLES reads %0d in the cycle %0d after reset", word, apb_start_cycle - reset_mark));
    reset_read("PERF_BUSY", 16'h0044, 32'h0);
    reset_read("PERF_LANES", 16'h0048, 32'h0);
    reset_read("PERF_CLEAR", 16'h004c, 32'h0);
    apb_access(1'b0, 16'h0040, 32'h0, word, error, 0);
    check(word == 32'(apb_start_cycle - reset_mark) && !error, "reset-value", $sformatf(
          "PERF_CYCLES reads %0d in the cycle %0d after reset, after a read of PERF_CLEAR", word,
          apb_start_cycle - reset_mark));
    reset_read("word 0x050", 16'h0050, 32'h0, 1);

    // Per-port block of the port, with the reset column of the per-port table
    block = 16'h1000 + 16'(RESET_PORT) * 16'h40;
    reset_read("PERIOD", block + 16'h00, 32'd1536, 0, 2);
    reset_read("TAPS", block + 16'h04, 32'd80 | (32'd24 << 16) | (32'd8 << 24), 0, 2);
    reset_read("POOL_BASE", block + 16'h08, 32'h0, 0, 2);
    reset_read("MODE", block + 16'h0c, (32'd2 << 4) | (32'd1 << 8), 0, 2);
    reset_read("STEP", block + 16'h10, 32'd2 | (32'd7 << 5) | (32'd14 << 10) | (32'd18 << 15) | (32'd10 << 20) |
               (32'd14 << 25), 0, 2);
    reset_read("GEAR", block + 16'h14, 32'd1024, 0, 2);
    reset_read("GAIN", block + 16'h18, 32'd256, 0, 2);
    reset_read("LOOP", block + 16'h1c, 32'h0, 0, 2);
    reset_read("PORT_STATUS", block + 16'h20, 32'h0);
    reset_read("OVERRUNS", block + 16'h24, 32'h0);
    reset_read("MON", block + 16'h28, 32'h0, 0, 2);
    reset_read("LOCK", block + 16'h2c, 32'h0, 0, 2);
    for (bit [15:0] offset = 16'h30; offset <= 16'h3c; offset += 4)
      reset_read($sformatf("per-port word 0x%02x", offset), block + offset, 32'h0, 1);

    // Status block of the port
    status = 16'h2000 + 16'(RESET_PORT) * 16'h40;
    for (bit [15:0] offset = 16'h00; offset <= 16'h2c; offset += 4)
      reset_read($sformatf("status word 0x%02x", offset), status + offset, 32'h0, 0, -1);
    for (bit [15:0] offset = 16'h30; offset <= 16'h3c; offset += 4)
      reset_read($sformatf("status word 0x%02x", offset), status + offset, 32'h0);

    // The engine runs after the short reset
    wait_ready();
    start_port(RESET_PORT, reference_cfg(RESET_PORT), 1);
    run_cycles(10_000);
    finish_traffic();
    check(sb_total_blocks > 8, "progress", $sformatf("%0d blocks after reset", sb_total_blocks));
  endtask

  // powerup: the top takes a reset of exactly one rising edge from the random power-up state for this test.
  // An ID read is set up in the first cycle after the edge, the clear must run, and a port enabled after
  // READY must match the model.
  task test_powerup();
    cec_cfg_t cfg;
    watchdog_limit = 100_000;

    // Registers from the first cycle after the edge
    reset_read("ID", REG_ID, ID_VALUE);
    reset_read("STATUS", REG_STATUS, 32'h0);
    reset_read("LOAD", REG_LOAD, 32'h0);
    reset_read("COMMIT_STATUS", REG_COMMIT_STATUS, 32'h0);
    reset_read("IRQ_STATUS", REG_IRQ_STATUS, 32'h0);
    reset_read("PORT_STATUS", port_reg(0, PREG_STATUS), 32'h0);
    reset_read("OVERRUNS", port_reg(0, PREG_OVERRUNS), 32'h0);

    // The engine runs after the clear
    wait_ready();
    cfg = reference_cfg(0);
    cfg.period = 1024;
    start_port(0, cfg);
    while (blocks_of(0) < 16 && vif.cycle < 60_000) run_cycles(500);
    finish_traffic();
    check(sb_blocks[0] >= 16, "progress", $sformatf("port 0 delivered %0d blocks", sb_blocks[0]));
    check(sb_drops[0] == 0, "overruns", $sformatf("port 0 dropped %0d blocks", sb_drops[0]));
  endtask

  // lastport: the first enable of port 47 after a reset, with the engine otherwise idle, in echo training and
  // then changed to data mode, its beats and the pool checked against the model. We run the port once before
  // the reset with another LOCK. Reset leaves generation 1 at the head of its block queue, so the idle
  // scheduler keeps reading the generation 1 copy of the active configuration, the copy that the enable
  // writes.
  localparam int LAST_PORT = NUM_PORTS - 1;

  task test_lastport();
    cec_cfg_t cfg;
    int reason;
    watchdog_limit = 200_000;
    wait_ready();
    sink_ready_percent = 90;

    // Run before the reset
    cfg = reference_cfg(LAST_PORT);
    cfg.period = 1024;
    cfg.lock = lock_word(3, -2);
    start_port(LAST_PORT, cfg);
    while (blocks_of(LAST_PORT) < 4 && vif.cycle < 20_000) run_cycles(200);
    disable_port(LAST_PORT);
    settle(LAST_PORT);
    run_cycles(2000);
    check(blocks_of(LAST_PORT) >= 4, "progress", $sformatf(
          "port %0d delivered %0d blocks before the reset", LAST_PORT, blocks_of(LAST_PORT)));
    apply_reset();
    wait_ready();

    // First enable after the reset, LOCK at its reset value
    cfg.mode = 1;
    cfg.lock = 0;
    start_port(LAST_PORT, cfg, 1);
    while (blocks_of(LAST_PORT) < 24 && vif.cycle < 80_000) run_cycles(500);

    // Data mode from a block boundary
    cfg.mode = 2;
    commit(LAST_PORT, cfg, reason);
    check(reason == REASON_NONE, "commit", $sformatf(
          "data mode of port %0d refused with reason %0d", LAST_PORT, reason));
    settle(LAST_PORT);
    while (blocks_of(LAST_PORT) < 48 && vif.cycle < 140_000) run_cycles(500);
    finish_traffic();
    check(sb_blocks[LAST_PORT] >= 48, "progress", $sformatf(
          "port %0d delivered %0d blocks", LAST_PORT, sb_blocks[LAST_PORT]));
    check(sb_drops[LAST_PORT] == 0, "overruns", $sformatf(
          "port %0d dropped %0d blocks", LAST_PORT, sb_drops[LAST_PORT]));
  endtask

  // commitread: port 47 alone, changed at twelve block starts. The idle scheduler reads one of port 47's
  // active entries, so every second change is accepted while its new entry is the configuration read.
  localparam int READ_CHANGES = 12;
  bit change_gen[NUM_PORTS];
  int change_seen[NUM_PORTS];
  int change_meets = 0;

  task watch_changes();
    forever begin
      @(posedge vif.clk);
      if (!vif.rst && vif.chg_valid) begin
        int port;
        bit new_gen;
        port = int'(vif.chg_port);
        new_gen = !change_gen[port];
        change_seen[port]++;
        if (tb_state[port] == 1 && int'(vif.cfg_rd_port) == port && vif.cfg_rd_gen == new_gen) begin
          change_meets++;
          $display("[%0d] change of port %0d accepted while the scheduler reads its entry of generation %0d",
                   vif.cycle, port, new_gen);
        end
      end
    end
  endtask

  task landed_generation(input int port);
    settle(port);
    wait_slot(port);
    check(vif.slot_desc[`CEC_DESC_GEN] == change_gen[port], "generation", $sformatf(
          "port %0d slot of generation %0d after the change, %0d accepted commits give %0d", port,
          vif.slot_desc[`CEC_DESC_GEN], change_seen[port], change_gen[port]));
  endtask

  task test_commitread();
    cec_cfg_t cfg;
    int reason;
    int accepted;
    int others;
    watchdog_limit = 200_000;
    wait_ready();
    sink_ready_percent = 100;
    fork
      watch_changes();
    join_none

    cfg = reference_cfg(LAST_PORT);
    cfg.period = 1024;
    start_port(LAST_PORT, cfg);
    accepted = 0;
    if (tb_state[LAST_PORT] == 1) begin
      change_gen[LAST_PORT] = !change_gen[LAST_PORT];
      accepted++;
    end
    landed_generation(LAST_PORT);

    for (int change = 1; change <= READ_CHANGES; change++) begin
      cfg.gain = 256 + 16 * change;
      cfg.lock = lock_word(1 + change % 6, 3 - change);
      commit(LAST_PORT, cfg, reason);
      check(reason == REASON_NONE, "commit", $sformatf(
            "change %0d of port %0d refused with reason %0d", change, LAST_PORT, reason));
      if (reason != REASON_NONE) continue;
      change_gen[LAST_PORT] = !change_gen[LAST_PORT];
      accepted++;
      landed_generation(LAST_PORT);
    end
    finish_traffic();

    others = 0;
    for (int p = 0; p < NUM_PORTS; p++) if (p != LAST_PORT) others += change_seen[p];
    check(change_seen[LAST_PORT] == accepted && others == 0, "change", $sformatf(
          "%0d accepted commits of port %0d, chg_valid %0d times for it and %0d for other ports", accepted,
          LAST_PORT, change_seen[LAST_PORT], others));
    $display("commitread: %0d of %0d changes accepted while the scheduler read their new entry", change_meets,
             READ_CHANGES);
    check(change_meets > 0, "meet", "no change was accepted while the scheduler read its new entry");
    check(sb_blocks[LAST_PORT] >= 2 * READ_CHANGES, "progress", $sformatf(
          "port %0d delivered %0d blocks", LAST_PORT, sb_blocks[LAST_PORT]));
    check(sb_drops[LAST_PORT] == 0, "overruns", $sformatf(
          "port %0d dropped %0d blocks", LAST_PORT, sb_drops[LAST_PORT]));
  endtask

  // disable: mode off mid-block, a quick re-enable and another port's overlapping commit (DR-7)
  task test_disable();
    cec_cfg_t cfg;
    cec_cfg_t other;
    cec_cfg_t off;
    int reason;
    bit [31:0] word;
    watchdog_limit = 400_000;
    wait_ready();
    sink_ready_percent = 100;
    for (int p = 0; p < 4; p++) start_port(p, reference_cfg(p), p);
    settle_all();
    run_cycles(20_000);

    cfg = reference_cfg(2);
    off = cfg;
    off.mode = 0;
    other = make_cfg(1536, 80, 24, 8, 2 * 112, 2, 2, 1, 0);
    write_shadow(5, other);
    apb_write(port_reg(2, PREG_MODE), mode_word(off));
    wait_slot(2);
    run_cycles(3);
    commit(2, off, reason, REASON_NONE, 0, 1);
    check(reason == REASON_NONE, "disable", "mode off refused");
    apb_write(port_reg(2, PREG_MODE), mode_word(cfg));
    commit(2, cfg, reason, REASON_BUSY, 0, 1);
    check(reason == REASON_BUSY, "disable", $sformatf(
          "re-enable while stopping gave %0d, want BUSY", reason));
    commit(5, other, reason, REASON_OVERLAP, 0, 1);
    check(reason == REASON_OVERLAP, "disable", $sformatf(
          "overlap with a stopping port gave %0d", reason));
    apb_read(port_reg(2, PREG_STATUS), word);
    $display("disable: port 2 status after the attempts %03x", word[11:0]);
    settle(2);
    apb_read(REG_IRQ_STATUS, word);
    apb_write(REG_IRQ_STATUS, 32'h10);

    // After release the region can move to port 5 and port 2 comes back elsewhere
    load_coefficients(other, 1 << 17, 1 << 16);
    plant.port_setup(5, 0, 0, 4.0, 1.0);
    enable_port(5, other);
    cfg.base = 4 * 112;
    load_coefficients(cfg, 1 << 17, 1 << 16);
    enable_port(2, cfg);
    run_cycles(30_000);
    finish_traffic();
    check(sb_blocks[5] > 30 && sb_blocks[2] > 30, "progress",
          "ports 2 and 5 did not run after the change");
  endtask

  // retap: tap lengths and pool base of one port change under full traffic (DR-4, DR-5)
  task test_retap();
    cec_cfg_t cfg;
    int reason;
    watchdog_limit = 600_000;
    wait_ready();
    sink_ready_percent = 100;
    for (int p = 0; p < NUM_PORTS; p++) start_port(p, reference_cfg(p), p, 4.0);
    settle_all();
    run_cycles(10_000);

    // New region filled while the port runs on the old one
    apb_wait_max = 0;
    cfg = make_cfg(1536, 80, 22, 8, 5376, 2, 2, 1, 0);
    load_coefficients(cfg, 1 << 17, 1 << 16);
    check(apb_wait_max <= 600, "pool-access", $sformatf(
          "pool access waited %0d cycles under load", apb_wait_max));
    commit(7, cfg, reason, REASON_NONE);
    check(reason == REASON_NONE, "retap", $sformatf(
          "length and base change refused with %0d", reason));
    settle(7);
    run_cycles(20_000);

    // Base move with the same lengths, then an in-place length change
    cfg = reference_cfg(9);
    cfg.base = 5488;
    load_coefficients(cfg, 1 << 17, 1 << 16);
    commit(9, cfg, reason, REASON_NONE);
    check(reason == REASON_NONE, "retap", $sformatf("base move refused with %0d", reason));
    settle(9);
    cfg = make_cfg(1536, 80, 24, 6, 11 * 112, 2, 2, 1, 0);
    commit(11, cfg, reason, REASON_INPLACE);
    run_cycles(20_000);
    check(apb_wait_max <= 600, "pool-access", $sformatf(
          "pool access waited %0d cycles under load", apb_wait_max));
    finish_traffic();
    check(sb_total_drops == 0, "retap", $sformatf("%0d overruns", sb_total_drops));
  endtask

  // clip: a clipping burst during echo training. Port 1 is paused halfway through the hold that follows its
  // clipped blocks, and the CLIP flag cleared there must be set again by the held blocks after the pause.
  task test_clip();
    cec_cfg_t cfg;
    bit [31:0] word;
    int hold;
    int burst;
    int last;
    watchdog_limit = 300_000;
    wait_ready();
    apb_write(REG_IRQ_ENABLE, 32'h4);
    sink_ready_percent = 90;
    hold = cec_model_clip_hold();
    for (int p = 0; p < 2; p++) begin
      cfg = make_cfg(1024, 80, 24, 8, p * 112, 1, 2, 1, 2);
      cfg.ec_start = 10;
      load_coefficients(cfg, 0, 0);
      plant.port_setup(p, p, 0, 2.0, 1.0);
      enable_port(p, cfg);
    end
    settle_all();
    run_cycles(15_000);
    check(!vif.irq, "irq", "interrupt before the burst");
    burst = plant.sent[1];
    plant.port_clip(1, 12);
    last = (burst + 11 - sb_epoch_start(1)) / 8;

    // Half of the hold delivered
    pause_after(1, last + hold / 2);
    check(sb_next[1] == last + hold / 2 + 1, "stimulus", $sformatf(
          "port 1 paused after block %0d, want %0d", sb_next[1] - 1, last + hold / 2));
    apb_read(port_reg(1, PREG_STATUS), word);
    check(word[2], "clip", "PORT_STATUS.CLIP not set after the burst");
    apb_read(port_reg(0, PREG_STATUS), word);
    check(!word[2], "clip", "CLIP set on the port without a burst");
    apb_read(REG_IRQ_STATUS, word);
    check(word[2], "irq", "IRQ_STATUS.CLIP not set");
    check(vif.irq, "irq", "irq low with the clip cause enabled");
    apb_read(REG_IRQ_PORTS_LO, word);
    check(word == 32'h2, "irq", $sformatf("IRQ_PORTS_LO %08x, want port 1", word));
    flags_compare(1, "inside the hold");
    mon_compare(1, "inside the hold");
    flags_clear(1, 1 << `CEC_FLAG_CLIP);
    flags_compare(1, "after clearing CLIP inside the hold");
    check(!vif.irq, "clip-hold", "irq high after CLIP was cleared inside the hold");

    // The rest of the hold and the first block after it
    resume_port(1);
    pause_after(1, last + hold + 1);
    check(sb_next[1] == last + hold + 2, "stimulus", $sformatf(
          "port 1 paused after block %0d, want %0d", sb_next[1] - 1, last + hold + 1));
    apb_read(port_reg(1, PREG_STATUS), word);
    check(word[2], "clip-hold", "PORT_STATUS.CLIP not set again by the held blocks after the clear");
    check(vif.irq, "clip-hold", "irq low after the held blocks with the clip cause enabled");
    flags_compare(1, "after the hold");
    mon_compare(1, "after the hold");
    irq_compare("after the hold");
    check(loops.trace[1][last+hold].seen_user[0][4] && !loops.trace[1][last+hold+1].seen_user[0][4], "clip-hold",
          $sformatf("TUSER bit 4 of blocks %0d and %0d is %0d and %0d, want the hold to end after %0d blocks",
          last + hold, last + hold + 1, loops.trace[1][last+hold].seen_user[0][4],
          loops.trace[1][last+hold+1].seen_user[0][4], hold));
    flags_clear(1, 1 << `CEC_FLAG_CLIP);

    // No mark after the hold
    resume_port(1);
    run_cycles(20_000);
    finish_traffic();
    apb_read(port_reg(1, PREG_STATUS), word);
    check(!word[2], "clip-hold", "PORT_STATUS.CLIP set again after the hold had ended");
    loops.hold_check(0, "clip", 0, 0);
    loops.hold_check(1, "clip", hold, 1);
    check(sb_clipped_blocks >= 2, "stimulus", $sformatf("%0d clipped blocks", sb_clipped_blocks));
    check(sb_train_blocks == sb_total_blocks, "clip", "a block ran outside echo training");
  endtask

  // slowfast: one 32 kbaud port with R = 43 among 1.5 Mbaud ports near the load limit (DR-8)
  task test_slowfast();
    cec_cfg_t cfg;
    bit [31:0] word;
    int base;
    watchdog_limit = 400_000;
    wait_ready();
    sink_ready_percent = 100;
    cfg = make_cfg(48000, 256, 24, 8, 0, 2, 2, 1, 0);
    start_port(0, cfg, 4, 4.0);
    base = cfg_reserve(cfg);
    for (int p = 1; p < 46; p++) begin
      cfg = make_cfg(1024, 60, 8, 0, base, 2, p % 4, 1, 0);
      start_port(p, cfg, p, 4.0);
      base += cfg_reserve(cfg);
    end
    settle_all();
    apb_read(REG_LOAD, word);
    check(int'(word[16:0]) == utilization(), "admission", $sformatf(
          "LOAD %0d, rules give %0d", word[16:0], utilization()));
    run_cycles(80_000);
    finish_traffic();
    check(sb_total_drops == 0, "slowfast", $sformatf("%0d overruns", sb_total_drops));
    check(sb_late == 0, "slowfast", $sformatf("%0d blocks finished late", sb_late));
    check(sb_blocks[0] >= 3, "progress", $sformatf("slow port delivered %0d blocks", sb_blocks[0]));
  endtask

  // Shadow register values after reset
  function cec_cfg_t cfg_reset_values();
    cec_cfg_t cfg;
    cfg = cfg_default();
    cfg.period = int'(`CEC_RST_PERIOD);
    cfg.nec = int'(`CEC_RST_NEC);
    cfg.nff = int'(`CEC_RST_NFF);
    cfg.nfb = int'(`CEC_RST_NFB);
    cfg.base = 0;
    cfg.mode = 0;
    cfg.pam = int'(`CEC_RST_PAM);
    cfg.decim = int'(`CEC_RST_DECIM);
    cfg.freeze = 0;
    cfg.ec_start = int'(`CEC_RST_EC_START);
    cfg.ec_final = int'(`CEC_RST_EC_FINAL);
    cfg.ff_start = int'(`CEC_RST_FF_START);
    cfg.ff_final = int'(`CEC_RST_FF_FINAL);
    cfg.fb_start = int'(`CEC_RST_FB_START);
    cfg.fb_final = int'(`CEC_RST_FB_FINAL);
    cfg.gear = int'(`CEC_RST_GEAR);
    cfg.leak = int'(`CEC_RST_LEAK);
    cfg.gain = 256;
    return cfg;
  endfunction

  // Zero echo and feedback taps, equalizer at a unit cursor on f(0), zero padding
  task load_unit_cursor(input cec_cfg_t cfg);
    int kind[8 * 43];
    region_kinds(cfg, kind);
    for (int i = 0; i < 8 * cfg_rows(cfg); i++)
      pool_write(cfg.base + i, (kind[i] == 4) ? (1 << 22) : 0);
  endtask

  task wait_symbols(input int port, input int count);
    int target;
    target = plant.sent[port] + count;
    while (plant.sent[port] < target) @(posedge vif.clk);
  endtask

  // Stops the port's symbols right after the last symbol of a block
  task stop_at_block(input int port);
    forever begin
      @(posedge vif.clk);
      if (plant.sent[port] > sb_epoch_start(port) && (plant.sent[port] - sb_epoch_start(port)) % 8 == 0)
        break;
    end
    plant.port_stop(port);
  endtask

  // Block hook: echo measurement and the gear rule
  virtual function void block_done(int port, int block, bit dropped);
    if (echo_on[port] && !dropped) echo_measure(port, block);
    if (port == gear_port) gear_follow(port, block);
    if (bring_measure[port]) bring_block(port, block, dropped);
    if (rateup_watch[port]) rateup_dropped[port][block] = dropped;
  endfunction

  // echo: echo training from zero echo taps on the plant's loops
  int echo_symbols = 10_000;
  bit echo_on[NUM_PORTS];
  real echo_power[NUM_PORTS];
  real residual_power[NUM_PORTS];
  int echo_window[NUM_PORTS];

  // The engine's z is not visible at the ports, so the model's z is measured. It stands for the engine's
  // only because every beat has matched the model.
  function void echo_measure(int port, int block);
    int z[8];
    int est[8];
    cec_model_last_z(port, z, est);
    for (int s = 0; s < 8; s++) begin
      int n;
      real echo;
      real residual;
      n = 8 * block + s;
      if (n >= echo_symbols - 2000 && n < echo_symbols) begin
        echo = plant.echo_log[port][sb_start[port]+n];
        residual = real'(z[s]) / 32.0;
        echo_power[port] += echo * echo;
        residual_power[port] += residual * residual;
        echo_window[port]++;
      end
    end
  endfunction

  // Echo rms in receive LSBs for uniform levels of the PAM order
  function real echo_rms(int loop_id, int pam_code);
    real sum;
    int levels;
    levels = 4 << pam_code;
    sum = 0.0;
    for (int i = 0; i < cec_tb_plant::ECHO_TAPS; i++)
      sum += plant.echo_path[loop_id][i] * plant.echo_path[loop_id][i];
    return $sqrt(sum * real'(levels * levels - 1) / 3.0) / real'(levels - 1) * 32768.0;
  endfunction

  task test_echo();
    localparam int ECHO_PORTS = 6;
    localparam int WINDOW = 2000;
    // One port per PAM order at the reset length, then the longest canceller on two loops
    localparam int ECHO_PAM[ECHO_PORTS] = '{0, 1, 2, 3, 0, 2};
    localparam int ECHO_NEC[ECHO_PORTS] = '{80, 80, 80, 80, 256, 256};
    localparam int ECHO_LOOP[ECHO_PORTS] = '{0, 1, 2, 3, 4, 1};
    int base;
    cec_cfg_t cfg;
    cec_cfg_t reset_cfg;
    bit [31:0] word;
    bit [31:0] residual_word;
    bit [31:0] estimate_word;
    bit stopped;
    if (!$value$plusargs("symbols=%d", echo_symbols)) echo_symbols = 10_000;
    if (echo_symbols < WINDOW || echo_symbols % 8 != 0) begin
      check(0, "testbench", $sformatf("+symbols=%0d is not a multiple of 8 of at least %0d",
                                      echo_symbols, WINDOW));
      return;
    end
    watchdog_limit = longint'(echo_symbols) * 64 + 500_000;
    wait_ready();
    mon_check = 1;
    sink_ready_percent = 90;

    // Steps and gear keep their reset values
    reset_cfg = cfg_reset_values();
    for (int p = 0; p < ECHO_PORTS; p++) begin
      apb_read(port_reg(p, PREG_STEP), word);
      check(word == step_word(reset_cfg), "reset-values", $sformatf(
            "port %0d STEP %08x after reset, want %08x", p, word, step_word(reset_cfg)));
      apb_read(port_reg(p, PREG_GEAR), word);
      check(word == gear_word(reset_cfg), "reset-values", $sformatf(
            "port %0d GEAR %08x after reset, want %08x", p, word, gear_word(reset_cfg)));
      apb_read(port_reg(p, PREG_GAIN), word);
      check(word == 32'd256, "reset-values", $sformatf("port %0d GAIN %0d after reset", p, word));
    end

    // Far end silent, noise 70 dB below the echo
    base = 0;
    for (int p = 0; p < ECHO_PORTS; p++) begin
      cfg = reset_cfg;
      cfg.period = 1024;
      cfg.nec = ECHO_NEC[p];
      cfg.base = base;
      cfg.mode = 1;
      cfg.pam = ECHO_PAM[p];
      cfg.decim = 1;
      cfg.freeze = (1 << `CEC_FREEZE_FF) | (1 << `CEC_FREEZE_FB);
      base += cfg_reserve(cfg);
      cfg.mon = mon_word(0, 4, 0, 1000, 23);
      load_unit_cursor(cfg);
      plant.port_setup(p, ECHO_LOOP[p], 0, echo_rms(ECHO_LOOP[p], ECHO_PAM[p]) * $pow(10.0, -3.5), 1.0);
      echo_on[p] = 1;
      echo_power[p] = 0.0;
      residual_power[p] = 0.0;
      echo_window[p] = 0;
      $display("[%0d] echo: port %0d loop %0d %s", vif.cycle, p, ECHO_LOOP[p], cfg_text(cfg));
      enable_port(p, cfg);
    end

    // Exactly the requested number of symbols per port
    do begin
      @(posedge vif.clk);
      stopped = 1;
      for (int p = 0; p < ECHO_PORTS; p++) begin
        if (plant.running[p] && plant.sent[p] - sb_epoch_start(p) >= echo_symbols) plant.port_stop(p);
        stopped &= !plant.running[p];
      end
    end while (!stopped);
    finish_traffic();

    $display("echo: residual is z of the bit-exact model (cec_model_last_z), echo is the plant's echo part");
    $display("echo: the engine's z is not visible at the ports, so the figure rests on every beat matching");
    for (int p = 0; p < ECHO_PORTS; p++) begin
      real reduction;
      check(sb_drops[p] == 0, "echo", $sformatf("port %0d dropped %0d blocks", p, sb_drops[p]));
      check(echo_window[p] == WINDOW, "echo", $sformatf(
            "port %0d has %0d symbols in the window, want %0d", p, echo_window[p], WINDOW));
      check(residual_power[p] > 0.0 && echo_power[p] > 0.0, "echo", $sformatf(
            "port %0d echo power %g residual power %g", p, echo_power[p], residual_power[p]));
      reduction = (residual_power[p] > 0.0 && echo_power[p] > 0.0) ?
          10.0 * $log10(echo_power[p] / residual_power[p]) : 0.0;
      $display("echo: port %0d PAM-%0d Nec %0d symbols %0d reduction %.2f dB", p, 4 << ECHO_PAM[p],
               ECHO_NEC[p], echo_symbols, reduction);
      apb_read(status_addr(p, 'h18), residual_word);
      apb_read(status_addr(p, 'h1c), estimate_word);
      apb_read(port_reg(p, PREG_STATUS), word);
      $display("echo: port %0d RES_POWER %0d EST_POWER %0d, %.2f dB read over APB, CONV flag %0d", p,
               residual_word, estimate_word, (residual_word > 0 && estimate_word > 0) ?
               10.0 * $log10(real'(estimate_word) / real'(residual_word)) : 0.0,
               word[`CEC_FLAG_CONV]);
      if (echo_symbols >= 60_000)
        check(reduction >= 60.0, "echo-target", $sformatf(
              "port %0d PAM-%0d Nec %0d reduction %.2f dB below 60 dB", p, 4 << ECHO_PAM[p],
              ECHO_NEC[p], reduction));
    end
    check(sb_train_blocks == sb_total_blocks && sb_total_blocks > 0, "echo",
          "a block ran outside echo training");
  endtask

  // gear: the gear offset across interval changes of a running port
  int gear_port = -1;
  int gear_change_block[$];
  int gear_change_interval[$];
  int gear_offset = 0;
  int gear_count = 0;
  int gear_expect[$];
  int gear_count_before[$];
  int gear_seen[$];

  // GEAR_OFS and SEQ of every slot and history-only job of the followed port
  function void gear_slot(bit [`CEC_DESC_W-1:0] desc);
    if (gear_port < 0 || int'(desc[`CEC_DESC_PORT]) != gear_port) return;
    check(int'(desc[`CEC_DESC_SEQ]) == gear_seen.size() % 16, "gear-desc", $sformatf(
          "slot %0d of port %0d has SEQ %0d", gear_seen.size(), gear_port, desc[`CEC_DESC_SEQ]));
    gear_seen.push_back(int'(desc[`CEC_DESC_GEAR_OFS]));
  endfunction

  function int gear_interval_of(int block);
    int interval;
    interval = 0;
    foreach (gear_change_block[i]) if (gear_change_block[i] <= block) interval = gear_change_interval[i];
    return interval;
  endfunction

  // The rule of Datapath, Arithmetic, applied to each block in order
  function void gear_follow(int port, int block);
    int interval;
    check(block == gear_expect.size(), "gear", $sformatf(
          "block %0d followed after %0d blocks", block, gear_expect.size()));
    interval = gear_interval_of(block);
    gear_expect.push_back(gear_offset);
    gear_count_before.push_back(gear_count);
    if (interval != 0) begin
      gear_count++;
      if (gear_count >= interval) begin
        gear_count  = 0;
        gear_offset = min2(gear_offset + 1, 31);
      end
    end
    check(cec_model_gear(port) == gear_offset, "gear-model", $sformatf(
          "after block %0d the model's offset is %0d, rule gives %0d", block, cec_model_gear(port),
          gear_offset));
    if (block < gear_seen.size())
      check(gear_seen[block] == gear_expect[block], "gear-desc", $sformatf(
            "block %0d ran with GEAR_OFS %0d, rule gives %0d", block, gear_seen[block],
            gear_expect[block]));
    else check(0, "gear-desc", $sformatf("block %0d delivered without a slot", block));
  endfunction

  task gear_commit(input cec_cfg_t cfg, output int block);
    int reason;
    commit(gear_port, cfg, reason, REASON_NONE);
    check(reason == REASON_NONE, "gear", $sformatf("interval %0d refused with %0d", cfg.gear, reason));
    block = -1;
    if (reason == REASON_NONE && sb_events[gear_port].size() > 0 &&
        sb_events[gear_port][sb_events[gear_port].size()-1].kind == EV_CFG)
      block = sb_events[gear_port][sb_events[gear_port].size()-1].block;
    check(block >= 0, "testbench", "no configuration event for the gear commit");
    gear_change_block.push_back(block);
    gear_change_interval.push_back(cfg.gear);
    $display("[%0d] gear: interval %0d from block %0d", vif.cycle, cfg.gear, block);
    settle(gear_port);
  endtask

  task test_gear();
    cec_cfg_t cfg;
    int hold_block;
    int one_block;
    int six_block;
    int two_block;
    bit same;
    watchdog_limit = 600_000;
    wait_ready();
    sink_ready_percent = 90;

    // Echo training with a wide echo step range, so every offset changes the step
    cfg = make_cfg(1024, 80, 24, 8, 0, 1, 2, 1, 6);
    cfg.ec_start = 2;
    cfg.ec_final = 31;
    cfg.gear = 2;
    load_unit_cursor(cfg);
    plant.port_setup(0, 0, 0, 2.0, 1.0);
    gear_port = 0;
    gear_change_block.push_back(0);
    gear_change_interval.push_back(2);
    enable_port(0, cfg);
    wait_symbols(0, 8 * 24);

    // Interval 0 holds the offset
    cfg.gear = 0;
    gear_commit(cfg, hold_block);
    wait_symbols(0, 8 * 30);

    // Interval 1 is shorter than the count left by interval 2
    cfg.gear = 1;
    gear_commit(cfg, one_block);
    wait_symbols(0, 8 * 10);

    // Interval 6, then interval 2 once the count has passed 2
    cfg.gear = 6;
    gear_commit(cfg, six_block);
    while (plant.sent[0] - sb_epoch_start(0) < 8 * (six_block + 7) + 1) @(posedge vif.clk);
    cfg.gear = 2;
    gear_commit(cfg, two_block);
    wait_symbols(0, 8 * 12);
    finish_traffic();

    // Stimulus reached the intended states
    check(gear_expect.size() > two_block + 2 && two_block > six_block && six_block > one_block &&
          one_block > hold_block && hold_block > 0, "stimulus", $sformatf(
          "blocks %0d, changes at %0d %0d %0d %0d", gear_expect.size(), hold_block, one_block,
          six_block, two_block));
    if (gear_expect.size() > two_block + 2 && hold_block > 0) begin
      check(gear_expect[hold_block] >= 10, "stimulus", $sformatf(
            "offset %0d at the hold, want 10 or more", gear_expect[hold_block]));
      same = 1;
      for (int b = hold_block; b < one_block; b++) same &= (gear_expect[b] == gear_expect[hold_block]);
      check(same && one_block - hold_block >= 20, "stimulus", "offset not held over 20 blocks");
      check(gear_expect[one_block+1] == gear_expect[one_block] + 1, "stimulus",
            "no step after the first block at interval 1");
      check(gear_count_before[two_block] >= 2 && gear_expect[two_block+1] == gear_expect[two_block] + 1,
            "stimulus", $sformatf("count %0d before interval 2, offsets %0d then %0d",
            gear_count_before[two_block], gear_expect[two_block], gear_expect[two_block+1]));
      $display("gear: offsets %0d at the hold, %0d and %0d around interval 1, %0d and %0d around interval 2",
               gear_expect[hold_block], gear_expect[one_block], gear_expect[one_block+1],
               gear_expect[two_block], gear_expect[two_block+1]);
    end
    check(gear_seen.size() == gear_expect.size(), "gear-desc", $sformatf(
          "%0d slots for %0d blocks", gear_seen.size(), gear_expect.size()));
  endtask

  // review: design review cases R-3 and R-6 at the top level
  task port_status_check(input int port, input bit pending, input bit stopping, input int mode,
                         input string when);
    bit [31:0] word;
    apb_read(port_reg(port, PREG_STATUS), word);
    check(word[8] == pending && word[9] == stopping && int'(word[11:10]) == mode, "port-status",
          $sformatf("port %0d %s: PENDING %0d STOPPING %0d mode %0d, want %0d %0d %0d", port, when,
          word[8], word[9], word[11:10], pending, stopping, mode));
  endtask

  task load_check(input string when);
    bit [31:0] word;
    apb_read(REG_LOAD, word);
    check(int'(word[16:0]) == utilization(), "admission", $sformatf(
          "LOAD %0d %s, rules give %0d", word[16:0], when, utilization()));
  endtask

  task test_review();
    cec_cfg_t cfg;
    cec_cfg_t change;
    cec_cfg_t off;
    cec_cfg_t other;
    bit [31:0] word;
    int reason;
    watchdog_limit = 800_000;
    wait_ready();
    sink_ready_percent = 100;

    // R-3: a pending change on a port whose symbols have stopped
    cfg = make_cfg(1536, 80, 24, 8, 4480, 2, 2, 1, 0);
    start_port(40, cfg, 1);
    settle(40);
    run_cycles(10_000);
    stop_at_block(40);
    run_cycles(3000);
    change = cfg;
    change.base = 4592;
    change.ec_start = 8;
    load_coefficients(change, 1 << 17, 1 << 16);
    expect_commit(40, change, REASON_NONE);
    run_cycles(4000);
    port_status_check(40, 1, 0, 2, "with the change pending");
    load_check("with the change pending");

    // Both regions stay reserved, and a second change is busy
    other = make_cfg(1536, 80, 24, 8, 4592, 2, 2, 1, 0);
    expect_commit(41, other, REASON_OVERLAP);
    other.base = 4480;
    expect_commit(41, other, REASON_OVERLAP);
    cfg.ec_start = 9;
    expect_commit(40, cfg, REASON_BUSY);

    // Mode off is accepted and cancels the change
    off = change;
    off.mode = 0;
    commit(40, off, reason, REASON_NONE, 0);
    check(reason == REASON_NONE, "r3", $sformatf("mode off with a change pending refused with %0d",
                                                 reason));
    apb_read(port_reg(40, PREG_STATUS), word);
    check(!word[8] && word[11:10] == 2'd0, "r3", $sformatf(
          "PORT_STATUS %03x right after mode off, want PENDING clear and mode off", word[11:0]));
    settle(40);
    port_status_check(40, 0, 0, 0, "after mode off");
    load_check("after mode off");

    // Both regions go to other ports, which run bit-exact
    other = make_cfg(1536, 80, 24, 8, 4480, 2, 2, 1, 0);
    start_port(41, other, 2);
    other.base = 4592;
    start_port(42, other, 3);
    settle_all();
    run_cycles(15_000);
    check(sb_blocks[40] > 10, "progress", $sformatf("port 40 delivered %0d blocks", sb_blocks[40]));
    disable_all();

    // R-6: a long slot (L = 86) among reference ports at the blocking limit
    cfg = make_cfg(1024, 256, 48, 16, 0, 2, 2, 0, 0);
    start_port(0, cfg, 2);
    settle(0);

    // Silent ports stay pending until their first block, which never comes
    for (int p = 1; p <= 34; p++) enable_port(p, reference_cfg(p - 1 + 4), 0);
    other = reference_cfg(39);
    expect_commit(36, other, REASON_BLOCKING);
    run_cycles(5000);

    // The change to L = 44 stays pending while the symbols are stopped
    stop_at_block(0);
    run_cycles(3000);
    change = cfg;
    change.decim = 1;
    expect_commit(0, change, REASON_NONE);
    run_cycles(4000);
    port_status_check(0, 1, 0, 2, "with the shorter slot pending");
    load_check("with the shorter slot pending");

    // Refused while pending, with the old slot still charged
    expect_commit(36, other, REASON_BLOCKING);
    apb_read(REG_BLOCKING, word);
    check(int'(word[16:0]) == tb_last_blocking, "admission", $sformatf(
          "BLOCKING %0d after the refusal, rules give %0d", word[16:0], tb_last_blocking));
    port_status_check(0, 1, 0, 2, "after the refused commit");

    // Symbols resume, the change lands and the same commit is accepted
    plant.port_start(0, change.period, change.pam, vif.cycle);
    settle(0);
    load_check("after the change landed");
    expect_commit(36, other, REASON_NONE);
    apb_read(REG_BLOCKING, word);
    check(int'(word[16:0]) == tb_last_blocking, "admission", $sformatf(
          "BLOCKING %0d after the acceptance, rules give %0d", word[16:0], tb_last_blocking));
    run_cycles(10_000);
    finish_traffic();
    check(sb_blocks[0] > 20 && sb_blocks[41] > 10 && sb_blocks[42] > 10, "progress", $sformatf(
          "blocks of ports 0, 41, 42: %0d %0d %0d", sb_blocks[0], sb_blocks[41], sb_blocks[42]));
  endtask

  `include "cec_tb_tests_loops.svh"
  `include "cec_tb_tests_sweep.svh"
  `include "cec_tb_tests_mon.svh"
  `include "cec_tb_tests_bringup.svh"
  `include "cec_tb_tests_cov.svh"
  `include "cec_tb_tests_review.svh"
  `include "cec_tb_tests_status.svh"
  `include "cec_tb_tests_rate.svh"

  task run_test(input string name);
    case (name)
      "smoke": test_smoke();
      "random": test_random();
      "refload": test_refload();
      "backpressure": test_backpressure();
      "rateup": test_rateup();
      "rateadmit": test_rateadmit();
      "ratewait": test_ratewait();
      "ratelen": test_ratelen();
      "commit": test_commit();
      "odd": test_odd();
      "reset": test_reset();
      "resetregs": test_resetregs();
      "powerup": test_powerup();
      "lastport": test_lastport();
      "commitread": test_commitread();
      "disable": test_disable();
      "retap": test_retap();
      "clip": test_clip();
      "slowfast": test_slowfast();
      "echo": test_echo();
      "gear": test_gear();
      "review": test_review();
      "loopphase": test_loopphase();
      "loopagc": test_loopagc();
      "loopmode": test_loopmode();
      "looptrain": test_looptrain();
      "loopload": test_loopload();
      "loopcool": test_loopcool();
      "loopstat": test_loopstat();
      "looplock": test_looplock();
      "lockwin": test_lockwin();
      "gainclamp": test_gainclamp();
      "loopdrop": test_loopdrop();
      "loopclamp": test_loopclamp();
      "sweep": test_sweep();
      "freeze": test_freeze();
      "evalcommit": test_evalcommit();
      "farend": test_farend();
      "irq": test_irq();
      "bringup": test_bringup();
      "bringuppam": test_bringuppam();
      "bringupgain": test_bringupgain();
      "longrun": test_longrun();
      "loopstep": test_loopstep();
      "clipdata": test_clipdata();
      "freezeall": test_freezeall();
      "relock": test_relock();
      "levelgap": test_levelgap();
      "enablebusy": test_enablebusy();
      "afestate": test_afestate();
      "rxlevel": test_rxlevel();
      default: begin
        $display("FAIL %s seed %0d: no such test", name, seed);
        $fatal(1, "unknown test");
      end
    endcase
  endtask

  function new(virtual cec_tb_if bus, int unsigned seed_value);
    super.new(bus, seed_value);
  endfunction

endclass
