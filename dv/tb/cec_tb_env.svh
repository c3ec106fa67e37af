// Testbench environment: APB driver, commits with the admission rules, scoreboard and end checks
`include "cec_tb_loops.svh"

class cec_tb_env;

  virtual cec_tb_if vif;

  // Run state and check bookkeeping
  string test_name;
  int unsigned seed = 1;
  int unsigned rng = 1;
  longint watchdog_limit = 2_000_000;
  int errors = 0;
  int checks = 0;
  cec_tb_loops loops;
  int check_count[string];
  int error_count[string];

  function void check(bit ok, string group, string what);
    checks++;
    if (check_count.exists(group)) check_count[group]++;
    else check_count[group] = 1;
    if (!ok) begin
      errors++;
      if (error_count.exists(group)) error_count[group]++;
      else error_count[group] = 1;
      if (errors <= 40) $display("[%0d] ERROR %s: %s", vif.cycle, group, what);
    end
  endfunction

  function int unsigned random32();
    rng = xorshift(rng);
    return rng;
  endfunction

  function int random_range(int low, int high);
    return low + int'(random32() % (high - low + 1));
  endfunction

  // APB4 driver
  longint apb_start_cycle;
  longint apb_done_cycle;
  longint apb_wait_max = 0;

  task apb_access(input bit write, input bit [15:0] addr, input bit [31:0] wdata,
                  output bit [31:0] rdata, output bit error, input bit lead = 1);
    longint start;
    if (lead) @(posedge vif.clk);
    vif.s_apb_psel <= 1'b1;
    vif.s_apb_penable <= 1'b0;
    vif.s_apb_pwrite <= write;
    vif.s_apb_paddr <= addr;
    vif.s_apb_pwdata <= wdata;
    @(posedge vif.clk);
    vif.s_apb_penable <= 1'b1;
    start = vif.cycle;
    apb_start_cycle = start;
    do @(posedge vif.clk); while (!vif.s_apb_pready);
    rdata = vif.s_apb_prdata;
    error = vif.s_apb_pslverr;
    apb_done_cycle = vif.cycle;
    if (vif.cycle - start > apb_wait_max) apb_wait_max = vif.cycle - start;
    vif.s_apb_psel <= 1'b0;
    vif.s_apb_penable <= 1'b0;
  endtask

  task apb_write(input bit [15:0] addr, input bit [31:0] data);
    bit [31:0] unused;
    bit error;
    apb_access(1'b1, addr, data, unused, error);
    check(!error, "apb", $sformatf("PSLVERR on write of 0x%04x", addr));
  endtask

  task apb_read(input bit [15:0] addr, output bit [31:0] data);
    bit error;
    apb_access(1'b0, addr, 32'h0, data, error);
    check(!error, "apb", $sformatf("PSLVERR on read of 0x%04x", addr));
  endtask

  task pool_write(input int addr, input int data);
    apb_write(POOL_WINDOW + 16'(4 * addr), 32'(data & 32'hff_ffff));
    cec_model_pool_write(addr, data & 32'hff_ffff);
  endtask

  // Word kinds of a region, scanning free words for the feedback taps
  function void region_kinds(cec_cfg_t cfg, output int kind[8 * 43]);
    int rows;
    int fb_placed;
    rows = cfg_rows(cfg);
    fb_placed = 0;
    for (int i = 0; i < 8 * 43; i++) kind[i] = 0;
    for (int c = 0; c < rows; c++) begin
      for (int w = 0; w < 8; w++) begin
        bit used;
        used = (w < 6) ? (6 * c + w < cfg.nec) : (2 * c + w - 6 < cfg.nff);
        if (used) kind[8*c+w] = (w < 6) ? 1 : ((2 * c + w - 6 == 0) ? 4 : 2);
        else if (fb_placed < cfg.nfb) begin
          kind[8*c+w] = 3;
          fb_placed++;
        end
      end
    end
  endfunction

  // Coefficient sets: echo taps small, equalizer near a unit cursor, padding random
  task load_coefficients(input cec_cfg_t cfg, input int echo_scale, input int fb_scale);
    int kind  [8 * 43];
    int rows;
    int value;
    region_kinds(cfg, kind);
    rows = cfg_rows(cfg);
    for (int i = 0; i < 8 * rows; i++) begin
      case (kind[i])
        1: value = random_range(-echo_scale, echo_scale);
        2: value = random_range(-(1 << 15), 1 << 15);
        3: value = random_range(-fb_scale, fb_scale);
        4: value = (1 << 22) + random_range(-(1 << 15), 1 << 15);
        default: value = int'(random32() & 32'hff_ffff);
      endcase
      pool_write(cfg.base + i, value);
    end
  endtask

  // Admission prediction from the rules of Commit and admission
  int tb_state[NUM_PORTS];  // 0 off, 1 running, 2 stopping
  bit tb_pending[NUM_PORTS];
  bit tb_enabling[NUM_PORTS];
  int tb_enable_start[NUM_PORTS];
  cec_cfg_t tb_active[NUM_PORTS];
  cec_cfg_t tb_next[NUM_PORTS];
  bit tb_clear_done = 0;
  int tb_last_blocking = 0;

  function void charge(int port, output int load, output int len, output int period);
    load = cfg_load(tb_active[port]);
    len = cfg_len(tb_active[port]);
    period = tb_active[port].period;
    if (tb_pending[port] && tb_state[port] == 1) begin
      len = max2(len, cfg_len(tb_next[port]));
      period = min2(period, tb_next[port].period);
      load = slot_load(len, period);
    end
  endfunction

  // Pending enables
  typedef enum int {
    ENABLE_LANDED,
    ENABLE_PENDING,
    ENABLE_UNDECIDED
  } enable_state_t;

  // The drop at the deadline may reach PENDING a few cycles late, so we allow 64
  localparam int ENABLE_DROP_MARGIN = 64;
  int enable_waits = 0;

  // Block 0 cannot issue within a commit's evaluation while three or more of its symbols are still to
  // come, and it is issued or dropped by its deadline. Between the two only its output tells.
  function enable_state_t enable_state(int port);
    int start;
    longint deadline;
    bit delivered;
    bit late;
    if (!tb_pending[port] || !tb_enabling[port]) return ENABLE_LANDED;
    start = tb_enable_start[port];
    delivered = sb_on[port] && sb_start[port] == start && sb_next[port] > 0;
    late = 0;
    if (plant.sent[port] >= start + 8) begin
      deadline = block_ready_cycle(port, start, 0) + tb_active[port].period / 2;
      late = vif.cycle > deadline + ENABLE_DROP_MARGIN;
    end
    if (delivered || late) begin
      tb_pending[port]  = 0;
      tb_enabling[port] = 0;
      return ENABLE_LANDED;
    end
    if (plant.sent[port] < start + 8 && (!plant.running[port] || plant.sent[port] < start + 6))
      return ENABLE_PENDING;
    return ENABLE_UNDECIDED;
  endfunction

  function bit reserved_by(int port, int base, int size);
    bit hit;
    hit = 0;
    if (tb_state[port] != 0) begin
      hit = regions_overlap(base, size, tb_active[port].base, cfg_reserve(tb_active[port]));
      if (tb_pending[port] && tb_state[port] == 1)
        hit |= regions_overlap(base, size, tb_next[port].base, cfg_reserve(tb_next[port]));
    end
    return hit;
  endfunction

  function int predict_reason(int port, cec_cfg_t cfg);
    int total;
    int len_max;
    int period_min;
    int load;
    int len;
    int period;
    int size;
    void'(enable_state(port));
    if (!tb_clear_done) return REASON_CLEARING;
    if (tb_state[port] == 2) return REASON_BUSY;
    if (cfg.mode == 0) return REASON_NONE;
    if (tb_pending[port]) return REASON_BUSY;
    if (!cfg_in_range(cfg)) return REASON_RANGE;
    if (cfg.base % 16 != 0) return REASON_ALIGN;
    size = cfg_reserve(cfg);
    if (cfg.base + size > POOL_WORDS) return REASON_POOL;
    if (tb_state[port] == 1 && !cfg_same_taps(
            cfg, tb_active[port]
        ) && regions_overlap(
            cfg.base, size, tb_active[port].base, cfg_reserve(tb_active[port])
        ))
      return REASON_INPLACE;
    for (int q = 0; q < NUM_PORTS; q++) begin
      if (q != port && reserved_by(q, cfg.base, size)) return REASON_OVERLAP;
    end

    // Charged loads with the candidate in place
    total = 0;
    len_max = 0;
    period_min = 1 << 30;
    for (int q = 0; q < NUM_PORTS; q++) begin
      if (q == port || tb_state[q] == 0) continue;
      charge(q, load, len, period);
      total += load;
      len_max = max2(len_max, len);
      period_min = min2(period_min, period);
    end
    load = cfg_load(cfg);
    len = cfg_len(cfg);
    period = cfg.period;
    if (tb_state[port] == 1) begin
      len = max2(len, cfg_len(tb_active[port]));
      period = min2(period, tb_active[port].period);
      load = slot_load(len, period);
    end
    total += load;
    len_max = max2(len_max, len);
    period_min = min2(period_min, period);
    tb_last_blocking = blocking_term(len_max, period_min);
    if (total > LOAD_LIMIT) return REASON_LOAD;
    if (total + tb_last_blocking + GAP_RESERVE > LOAD_ONE) return REASON_BLOCKING;
    return REASON_NONE;
  endfunction

  function int utilization();
    int total;
    int load;
    int len;
    int period;
    total = 0;
    for (int q = 0; q < NUM_PORTS; q++) begin
      if (tb_state[q] == 0) continue;
      charge(q, load, len, period);
      total += load;
    end
    return total;
  endfunction

  // Scoreboard
  typedef enum int {
    EV_CFG,
    EV_OFF,
    EV_ENABLE
  } event_kind_t;

  typedef struct {
    event_kind_t kind;
    int block;
    int start_sym;
    cec_cfg_t cfg;
  } sb_event_t;

  sb_event_t sb_events[NUM_PORTS][$];
  bit sb_on[NUM_PORTS];
  bit sb_off_seen[NUM_PORTS];
  int sb_start[NUM_PORTS];
  int sb_next[NUM_PORTS];
  int sb_count[NUM_PORTS];
  longint sb_first_cycle[NUM_PORTS];
  bit [31:0] sb_data[NUM_PORTS][8];
  bit [7:0] sb_user[NUM_PORTS][8];
  bit sb_last[NUM_PORTS][8];
  int sb_blocks[NUM_PORTS];
  int sb_drops[NUM_PORTS];
  int sb_late = 0;
  int sb_clipped_blocks = 0;
  int sb_train_blocks = 0;
  int sb_sat_beats = 0;
  int sb_total_blocks = 0;
  int sb_total_drops = 0;
  int sb_mismatch_prints = 0;

  function void model_configure(int port, cec_cfg_t cfg);
    cec_model_configure(port, cfg.period, cfg.nec, cfg.nff, cfg.nfb, cfg.base, cfg.mode, cfg.pam,
                        cfg.decim, cfg.freeze, cfg.ec_start, cfg.ec_final, cfg.ff_start,
                        cfg.ff_final, cfg.fb_start, cfg.fb_final, cfg.gear, cfg.leak, cfg.gain);
    cec_model_loop_config(port, cfg.loop);
    cec_model_lock_config(port, cfg.lock);
    cec_model_ref_config(port, cfg.ref_tap, cfg.hold);
    cec_model_mon_configure(port, cfg.mon);
  endfunction

  function void sb_reset();
    for (int p = 0; p < NUM_PORTS; p++) begin
      sb_events[p].delete();
      sb_on[p] = 0;
      sb_off_seen[p] = 0;
      sb_start[p] = 0;
      sb_next[p] = 0;
      sb_count[p] = 0;
      sb_blocks[p] = 0;
      sb_drops[p] = 0;
      tb_state[p] = 0;
      tb_pending[p] = 0;
      tb_enabling[p] = 0;
      tb_active[p] = cfg_default();
      tb_next[p] = cfg_default();
      loop_shadow[p] = 0;
      shadow_mon[p] = 0;
      shadow_lock[p] = 0;
    end
    tb_clear_done = 0;
    cec_model_init();
    loops.reset();
    status_reset();
  endfunction

  function longint block_ready_cycle(int port, int start_sym, int block);
    int index;
    index = start_sym + 8 * block + 7;
    if (index < plant.cycle_log[port].size()) return plant.cycle_log[port][index];
    return 64'h7fff_ffff_ffff_ffff;
  endfunction

  function void block_symbols(int port, int block, output int rx[8], output int tx[8],
                              output bit ok);
    int index;
    index = sb_start[port] + 8 * block;
    ok = (index + 7 < plant.rx_log[port].size());
    for (int s = 0; s < 8; s++) begin
      rx[s] = ok ? plant.rx_log[port][index+s] : 0;
      tx[s] = ok ? plant.tx_log[port][index+s] : 0;
    end
  endfunction

  // Epoch changes: the newest enable whose block 0 was ready before the block seen becomes current, and
  // enables without traffic before it are passed over
  function void sb_epochs(int port, longint when);
    int found;
    found = -1;
    foreach (sb_events[port][i]) begin
      if (sb_events[port][i].kind == EV_ENABLE && block_ready_cycle(
              port, sb_events[port][i].start_sym, 0
          ) <= when)
        found = i;
    end
    if (found < 0) return;
    for (int i = 0; i <= found; i++) begin
      sb_event_t item;
      item = sb_events[port].pop_front();
      if (item.kind == EV_OFF && sb_on[port]) begin
        cec_cfg_t off;
        off = cfg_default();
        model_configure(port, off);
        sb_on[port] = 0;
      end else if (item.kind == EV_ENABLE) begin
        model_configure(port, item.cfg);
        sb_on[port] = 1;
        sb_off_seen[port] = 0;
        sb_start[port] = item.start_sym;
        sb_next[port] = 0;
      end
    end
  endfunction

  function void sb_configs(int port, int block);
    while (sb_events[port].size() > 0 && sb_events[port][0].kind == EV_CFG && sb_events[port][0].block <= block) begin
      model_configure(port, sb_events[port][0].cfg);
      void'(sb_events[port].pop_front());
    end
  endfunction

  function void sb_drop(int port);
    int rx  [8];
    int tx  [8];
    int none[8];
    bit ok;
    for (int s = 0; s < 8; s++) none[s] = 0;
    sb_configs(port, sb_next[port]);
    block_symbols(port, sb_next[port], rx, tx, ok);
    check(ok, "scoreboard", $sformatf(
          "port %0d block %0d dropped before its symbols were sent", port, sb_next[port]));
    cec_model_drop(port, rx, tx);
    loops.block(port, sb_next[port], sb_start[port], 1, none, none, none, sb_data[port],
                sb_user[port], vif.cycle);
    block_done(port, sb_next[port], 1);
    sb_drops[port]++;
    sb_total_drops++;
    sb_next[port]++;
  endfunction

  function void sb_block(int port, longint last_cycle);
    int rx[8];
    int tx[8];
    int dec[8];
    int soft_value[8];
    int user[8];
    int gap;
    bit ok;
    bit same;
    longint next_ready;

    sb_epochs(port, sb_first_cycle[port]);
    check(sb_on[port], "scoreboard", $sformatf("port %0d delivered a block while off", port));
    gap = (int'(sb_user[port][0][3:0]) - sb_next[port]) & 15;
    for (int j = 0; j < gap; j++) sb_drop(port);
    sb_configs(port, sb_next[port]);

    block_symbols(port, sb_next[port], rx, tx, ok);
    check(ok, "scoreboard", $sformatf(
          "port %0d block %0d delivered before its symbols", port, sb_next[port]));
    check(block_ready_cycle(port, sb_start[port], sb_next[port]) < sb_first_cycle[port], "order",
          $sformatf("port %0d block %0d first beat before the block was ready", port, sb_next[port]
          ));
    cec_model_block(port, rx, tx, dec, soft_value, user);

    same = 1;
    for (int s = 0; s < 8; s++) begin
      bit [31:0] want;
      want = {10'd0, 6'(dec[s]), 16'(soft_value[s])};
      same &= (sb_data[port][s] == want) && (sb_user[port][s] == 8'(user[s])) && (sb_last[port][s] == (s == 7));
    end
    check(same, "bit-exact", $sformatf(
          "port %0d block %0d differs from the model", port, sb_next[port]));
    if (!same && sb_mismatch_prints < 4) begin
      sb_mismatch_prints++;
      for (int s = 0; s < 8; s++)
      $display(
          "    sym %0d rx %6d tx %3d: seen data %08x user %02x last %0d, model dec %0d soft %0d user %02x",
          s,
          rx[s],
          tx[s],
          sb_data[port][s],
          sb_user[port][s],
          sb_last[port][s],
          dec[s],
          soft_value[s],
          user[s]
      );
    end

    // Completion before the port's next block is ready
    next_ready = block_ready_cycle(port, sb_start[port], sb_next[port] + 1);
    if (next_ready <= last_cycle) sb_late++;

    loops.block(port, sb_next[port], sb_start[port], 0, dec, soft_value, user, sb_data[port],
                sb_user[port], last_cycle);
    status_block(port, sb_next[port]);
    for (int s = 0; s < 8; s++) if (user[s][5]) sb_sat_beats++;
    if (user[0][4]) sb_clipped_blocks++;
    if (user[0][6]) sb_train_blocks++;
    block_done(port, sb_next[port], 0);
    sb_blocks[port]++;
    sb_total_blocks++;
    sb_next[port]++;
  endfunction

  // Called after the model has run or dropped each block, for tests that follow the model's state
  virtual function void block_done(int port, int block, bit dropped);
  endfunction

  int beats_total = 0;

  function void sb_stream_beat(int port, bit [31:0] data, bit [7:0] user, bit last, longint when);
    int index;
    beats_total++;
    index = sb_count[port];
    if (index == 0) sb_first_cycle[port] = when;
    if (index < 8) begin
      sb_data[port][index] = data;
      sb_user[port][index] = user;
      sb_last[port][index] = last;
    end
    sb_count[port]++;
    if (last || sb_count[port] == 8) begin
      check(last && sb_count[port] == 8, "framing", $sformatf(
            "port %0d block of %0d beats", port, sb_count[port]));
      if (sb_count[port] == 8) sb_block(port, when);
      sb_count[port] = 0;
    end
  endfunction

  function bit sb_turned_off(int port);
    foreach (sb_events[port][i]) if (sb_events[port][i].kind == EV_OFF) return 1;
    return 0;
  endfunction

  // Blocks never delivered at the end count as drops, unless the port was switched off
  function void sb_tail();
    for (int p = 0; p < NUM_PORTS; p++) begin
      int total;
      sb_epochs(p, 64'h7fff_ffff_ffff_fffe);
      check(sb_count[p] == 0, "framing", $sformatf("port %0d ends inside a block", p));
      if (!sb_on[p] || sb_turned_off(p)) continue;
      total = (plant.sent[p] - sb_start[p]) / 8;
      while (sb_next[p] < total) sb_drop(p);
    end
  endfunction

  // Configuration commits; LOOP, MON and LOCK are written only when they change
  longint commit_write_cycle;
  int loop_shadow[NUM_PORTS];
  int shadow_lock[NUM_PORTS];
  longint commit_done_cycle;

  // Called right after the COMMIT write, for tests that access the bus inside the evaluation
  virtual task during_evaluation(input int port);
  endtask

  task write_shadow(input int port, input cec_cfg_t cfg);
    apb_write(port_reg(port, PREG_PERIOD), 32'(cfg.period));
    apb_write(port_reg(port, PREG_TAPS), taps_word(cfg));
    apb_write(port_reg(port, PREG_POOL_BASE), 32'(cfg.base));
    apb_write(port_reg(port, PREG_MODE), mode_word(cfg));
    apb_write(port_reg(port, PREG_STEP), step_word(cfg));
    apb_write(port_reg(port, PREG_GEAR), gear_word(cfg));
    apb_write(port_reg(port, PREG_GAIN), 32'(cfg.gain));
    if (cfg.loop != loop_shadow[port]) begin
      apb_write(port_reg(port, PREG_LOOP), 32'(cfg.loop));
      loop_shadow[port] = cfg.loop;
    end
    if (cfg.mon != shadow_mon[port]) begin
      apb_write(port_reg(port, PREG_MON), 32'(cfg.mon));
      shadow_mon[port] = cfg.mon;
    end
    if (cfg.lock != shadow_lock[port]) begin
      apb_write(port_reg(port, PREG_LOCK), 32'(cfg.lock));
      shadow_lock[port] = cfg.lock;
    end
  endtask

  task wait_block_start(input int port);
    int sent_before;
    sent_before = plant.sent[port];
    forever begin
      @(posedge vif.clk);
      if (plant.sent[port] != sent_before && (plant.sent[port] - 1 - sb_epoch_start(port)) % 8 == 0)
        break;
    end
  endtask

  // Symbol index of block 0 of the port's newest epoch
  function int sb_epoch_start(int port);
    int start;
    start = sb_start[port];
    foreach (sb_events[port][i])
    if (sb_events[port][i].kind == EV_ENABLE) start = sb_events[port][i].start_sym;
    return start;
  endfunction

  // Commit and wait for the result; returns the reason, 0 when accepted
  task commit(input int port, input cec_cfg_t cfg, output int reason, input int expect_reason = -1,
              input bit sync = 1, input bit fast = 0);
    int predicted;
    bit [31:0] status;
    bit [31:0] word;
    bit error;
    int result;
    int start;
    bit running;
    int next_block;

    if (!fast) write_shadow(port, cfg);
    running = (tb_state[port] == 1) && plant.running[port];
    if (sync && running) wait_block_start(port);

    // A commit that could meet the issue of block 0 of a pending enable has no single answer
    if (cfg.mode != 0 && enable_state(port) == ENABLE_UNDECIDED) begin
      $display("[%0d] commit of port %0d waits for block 0 of its enable", vif.cycle, port);
      enable_waits++;
      while (enable_state(port) == ENABLE_UNDECIDED) @(posedge vif.clk);
      if (sync && running) wait_block_start(port);
    end
    predicted = predict_reason(port, cfg);
    if (expect_reason >= 0)
      check(predicted == expect_reason, "admission-model", $sformatf(
            "case expects reason %0d but the rules give %0d", expect_reason, predicted));

    apb_access(1'b1, REG_COMMIT, 32'(port), word, error);
    check(!error, "commit", $sformatf("PSLVERR on COMMIT of port %0d", port));
    commit_write_cycle = apb_done_cycle;
    during_evaluation(port);
    do
      apb_read(REG_COMMIT_STATUS, status);
    while (status[9:8] != 2'(RESULT_ACCEPT) && status[9:8] != 2'(RESULT_REFUSE) &&
           vif.cycle - commit_write_cycle < 200);
    commit_done_cycle = apb_done_cycle;
    result = int'(status[9:8]);
    reason = (result == RESULT_ACCEPT) ? REASON_NONE : int'(status[15:12]);
    check(commit_done_cycle - commit_write_cycle <= 64 + 4, "commit", $sformatf(
          "port %0d result after %0d cycles", port, commit_done_cycle - commit_write_cycle));
    check(int'(status[5:0]) == port, "commit", $sformatf(
          "COMMIT_STATUS port %0d, want %0d", status[5:0], port));
    check(result == RESULT_ACCEPT || result == RESULT_REFUSE, "commit", $sformatf(
          "no result for port %0d", port));
    check(result == RESULT_REFUSE || status[15:12] == 0, "commit",
          "reason set on an accepted commit");
    check(reason == predicted, "admission", $sformatf(
          "port %0d %s: reason %0d, rules give %0d", port, cfg_text(cfg), reason, predicted));

    // Interrupt status, left for later on the fast path
    if (!fast) begin
      apb_read(REG_IRQ_STATUS, word);
      check(word[4], "commit", "IRQ_STATUS.COMMIT not set after a result");
      apb_write(REG_IRQ_STATUS, 32'h10);
    end

    if (result != RESULT_ACCEPT) return;

    // No block of the port may start between the COMMIT write and the poll that saw the result
    start = sb_epoch_start(port);
    next_block = -1;
    if (tb_state[port] == 1) begin
      for (int n = start; n < plant.sent[port]; n += 8) begin
        longint when;
        when = plant.cycle_log[port][n];
        check(!(when >= commit_write_cycle && when <= commit_done_cycle), "commit-window",
              $sformatf("port %0d block start at %0d inside the commit window", port, when));
        if (next_block < 0 && when > commit_done_cycle) next_block = (n - start) / 8;
      end
      if (next_block < 0) next_block = (plant.sent[port] - start + 7) / 8;
    end

    if (cfg.mode == 0) begin
      if (tb_state[port] == 1) begin
        sb_event_t item;
        item.kind = EV_OFF;
        item.block = 0;
        item.start_sym = 0;
        item.cfg = cfg;
        sb_events[port].push_back(item);
        sb_off_seen[port] = 1;
        tb_state[port] = 2;
      end
      tb_pending[port]  = 0;
      tb_enabling[port] = 0;
      plant.port_stop(port);
    end else if (tb_state[port] == 0) begin
      sb_event_t item;
      check(!plant.running[port], "testbench", "enable with the AFE running");
      item.kind = EV_ENABLE;
      item.block = 0;
      item.start_sym = plant.sent[port];
      item.cfg = cfg;
      sb_events[port].push_back(item);
      tb_state[port] = 1;
      tb_active[port] = cfg;
      tb_next[port] = cfg;
      tb_pending[port] = 1;
      tb_enabling[port] = 1;
      tb_enable_start[port] = item.start_sym;
      status_enable(port, item.start_sym);
    end else begin
      sb_event_t item;
      item.kind = EV_CFG;
      item.block = next_block;
      item.start_sym = 0;
      item.cfg = cfg;
      sb_events[port].push_back(item);
      tb_next[port] = cfg;
      tb_pending[port] = 1;
      if (plant.running[port] && cfg.period != tb_active[port].period)
        plant.port_period(port, cfg.period, start + 8 * next_block);
    end
  endtask

  // Waits until the port is neither pending nor stopping
  task settle(input int port, input longint limit = 100_000);
    bit [31:0] status;
    longint start;
    start = vif.cycle;
    do
      apb_read(port_reg(port, PREG_STATUS), status);
    while ((status[8] || status[9]) && vif.cycle - start < limit);
    check(!status[8] && !status[9], "settle", $sformatf("port %0d still pending or stopping", port
          ));
    if (tb_state[port] == 2) tb_state[port] = 0;
    if (tb_pending[port]) begin
      tb_active[port]   = tb_next[port];
      tb_pending[port]  = 0;
      tb_enabling[port] = 0;
    end
  endtask

  task enable_port(input int port, input cec_cfg_t cfg, input bit start_afe = 1);
    int reason;
    commit(port, cfg, reason);
    check(reason == 0, "enable", $sformatf("port %0d refused with reason %0d", port, reason));
    if (reason == 0 && start_afe) plant.port_start(port, cfg.period, cfg.pam, vif.cycle);
  endtask

  task disable_port(input int port);
    cec_cfg_t cfg;
    int reason;
    cfg = tb_active[port];
    cfg.mode = 0;
    commit(port, cfg, reason, -1, 0);
    check(reason == 0, "disable", $sformatf(
          "mode off of port %0d refused with reason %0d", port, reason));
  endtask

  // Reset and clear
  task apply_reset(input int length = 8);
    @(posedge vif.clk);
    vif.rst <= 1'b1;
    repeat (length) @(posedge vif.clk);
    sb_reset();
    vif.rst <= 1'b0;
  endtask

  task wait_ready();
    bit [31:0] status;
    longint start;
    start = vif.cycle;
    do apb_read(REG_STATUS, status); while (!status[0] && vif.cycle - start < 2000);
    check(status[0], "reset", "STATUS.READY not set 2000 cycles after reset");
    tb_clear_done = status[0];
  endtask

  // Stop traffic, drain the output and run the end checks
  task finish_traffic(input bit read_pool = 1);
    int drain;
    bit [31:0] word;
    plant.stop_all();
    sink_stall = 0;
    sink_ready_percent = 100;
    drain = 2000;
    for (int p = 0; p < NUM_PORTS; p++)
      if (tb_state[p] != 0) drain = max2(drain, tb_active[p].period / 2 + 2000);
    repeat (drain) @(posedge vif.clk);
    sb_tail();

    // Overrun counts and sticky flags against the model
    for (int p = 0; p < NUM_PORTS; p++) begin
      apb_read(port_reg(p, PREG_OVERRUNS), word);
      check(int'(word[15:0]) == min2(sb_drops[p], 65535), "overruns", $sformatf(
            "port %0d OVERRUNS %0d, drops seen %0d", p, word[15:0], sb_drops[p]));
      flags_compare(p, "at the end");
      if (mon_check) mon_compare(p, "at the end");
    end
    irq_compare("at the end");
    if (read_pool) pool_compare();
    loops.finish();
  endtask

  task pool_compare();
    bit [31:0] word;
    int bad;
    bad = 0;
    for (int a = 0; a < POOL_WORDS; a++) begin
      apb_read(POOL_WINDOW + 16'(4 * a), word);
      if (word != 32'(cec_model_pool_read(a))) begin
        if (bad < 5)
          $display("    pool word %0d: read %06x, model %06x", a, word, cec_model_pool_read(a));
        bad++;
      end
    end
    check(bad == 0, "pool", $sformatf("%0d pool words differ from the model", bad));
  endtask

  `include "cec_tb_mon.svh"
  `include "cec_tb_status.svh"

  // Report
  task report();
    status_finish();
    $display("checks by group:");
    foreach (check_count[group])
      $display(
          "  %-16s %8d checks, %0d failed",
          group,
          check_count[group],
          error_count.exists(
              group
          ) ? error_count[group] : 0
      );
    $display(
        "blocks %0d, drops %0d, beats %0d, saturated beats %0d, clipped blocks %0d, training blocks %0d",
        sb_total_blocks, sb_total_drops, beats_total, sb_sat_beats, sb_clipped_blocks,
        sb_train_blocks);
    if (errors == 0 && checks > 0) begin
      $display("PASS %s seed %0d: %0d checks, cycle %0d", test_name, seed, checks, vif.cycle);
      $finish;
    end else begin
      $display("FAIL %s seed %0d: %0d of %0d checks failed", test_name, seed, errors, checks);
      $fatal(1, "test failed");
    end
  endtask


  function new(virtual cec_tb_if bus, int unsigned seed_value);
    vif   = bus;
    seed  = seed_value;
    rng   = seed_mix(seed, 1);
    loops = new(this);
  endfunction

endclass
