// Rate increases near the admission limit with the sink always ready, included in the body of cec_tb_tests

  // Normal slots by port, with the block number modulo 16
  bit rate_watch = 0;
  longint rate_issue_cycle[NUM_PORTS][$];
  int rate_issue_seq[NUM_PORTS][$];

  function void rate_slot(bit [`CEC_DESC_W-1:0] desc);
    int port;
    port = int'(desc[`CEC_DESC_PORT]);
    if (!rate_watch || port >= NUM_PORTS || desc[`CEC_DESC_HIST_ONLY]) return;
    rate_issue_cycle[port].push_back(cycle_now());
    rate_issue_seq[port].push_back(int'(desc[`CEC_DESC_SEQ]));
  endfunction

  // Normal slot of the block, or -1 for a block dropped or not yet issued. A slot with the same number after
  // block + 16 is ready belongs to that block.
  function longint issue_of(int port, int block);
    longint ready;
    longint later;
    ready = ready_of(port, block);
    later = ready_of(port, block + 16);
    foreach (rate_issue_cycle[port][i])
    if (rate_issue_seq[port][i] == block % 16 && rate_issue_cycle[port][i] > ready &&
        rate_issue_cycle[port][i] < later)
      return rate_issue_cycle[port][i];
    return -1;
  endfunction

  function string issue_text(longint issue, longint frame);
    return (issue < 0) ? "never" : $sformatf("at F + %0d", issue - frame);
  endfunction

  function string frame_text(longint at, longint frame);
    return (at < frame) ? $sformatf("F - %0d", frame - at) : $sformatf("F + %0d", at - frame);
  endfunction

  function cec_cfg_t long_slot_cfg(int port, int period, int pam);
    return make_cfg(period, 256, 48, 16, port * 352, 2, pam, 0, 0);
  endfunction

  // Enables without symbols, of ports first_port to ports - 1
  task enable_silent(input int ports, input cec_cfg_t cfg[], input int first_port = 0);
    for (int p = first_port; p < ports; p++) begin
      load_coefficients(cfg[p], 1 << 17, 1 << 16);
      plant.port_setup(p, p % plant.loop_count, 0, 4.0, 1.0);
      enable_port(p, cfg[p], 0);
    end
  endtask

  // Starts the AFE so that block ready_block of each port is ready at frame + port, the port's own slot of
  // one frame
  task start_aligned(input int ports, input cec_cfg_t cfg[], input int ready_block[], input longint frame,
                     input int first_port = 0);
    for (int p = first_port; p < ports; p++) begin
      longint first;
      first = frame + p - longint'(8 * ready_block[p] + 7) * longint'(cfg[p].period / 16);
      check(first > vif.cycle + 100, "stimulus", $sformatf(
            "port %0d: first symbol at %0d, but the enables ended at %0d", p, first, vif.cycle));
      plant.port_start(p, cfg[p].period, cfg[p].pam, first - 2);
    end
  endtask

  // LOAD and BLOCKING after the changes, against the rules and the figures of the case
  task rate_load_check(input string name, input int want_load, input int want_blocking);
    bit [31:0] word;
    int load;
    int blocking;
    apb_read(REG_LOAD, word);
    load = int'(word[16:0]);
    apb_read(REG_BLOCKING, word);
    blocking = int'(word[16:0]);
    check(load == utilization(), "admission", $sformatf("LOAD %0d, rules give %0d", load, utilization()));
    check(blocking == tb_last_blocking, "admission", $sformatf(
          "BLOCKING %0d, rules give %0d", blocking, tb_last_blocking));
    check(load == want_load && blocking == want_blocking, "stimulus", $sformatf(
          "LOAD %0d and BLOCKING %0d, the case has %0d and %0d", load, blocking, want_load, want_blocking));
    $display("%s: LOAD %0d, BLOCKING %0d, sum with the gap reserve %0d of %0d", name, load, blocking,
             load + blocking + GAP_RESERVE, LOAD_ONE);
  endtask

  // Every block of every port processed and compared, none dropped, OVERRUNS and OVERRUN clear over APB
  task rate_end_check(input int ports, input int first_port = 0);
    bit [31:0] word;
    for (int p = first_port; p < ports; p++) begin
      int total;
      total = (plant.sent[p] - sb_start[p]) / 8;
      check(sb_drops[p] == 0, "overruns", $sformatf("port %0d dropped %0d blocks", p, sb_drops[p]));
      check(sb_blocks[p] == total, "progress", $sformatf(
            "port %0d: %0d of its %0d blocks processed", p, sb_blocks[p], total));
      apb_read(port_reg(p, PREG_OVERRUNS), word);
      check(word[15:0] == 0, "overruns", $sformatf("port %0d OVERRUNS %0d", p, word[15:0]));
      apb_read(port_reg(p, PREG_STATUS), word);
      check(!word[`CEC_FLAG_OVERRUN], "overruns", $sformatf("port %0d OVERRUN flag set", p));
    end
  endtask

  // rateadmit: ports 11 and 12 at PERIOD 48000 among 11 ports at PERIOD 4096, all with the 86-cycle slot, are
  // committed to PERIOD 1024 while their block 1 is assembled, 17,920 cycles before F. Block 1 of both becomes
  // ready in the frame of F with block 20 of ports 0 to 10, while the changes are pending, and block 2 about
  // 528 cycles later at the new rate. LOAD is then 52288 and the blocking sum 65088 (design review C-4).
  task test_rateadmit();
    localparam int PORTS = 13;
    localparam int SLOW = 11;
    localparam longint COMMIT_LEAD = 17_920;
    localparam int FAST_BLOCKS = 32;
    cec_cfg_t cfg[] = new[PORTS];
    int ready_block[] = new[PORTS];
    cec_cfg_t fast[PORTS];
    longint commit_write[PORTS];
    longint commit_done[PORTS];
    longint frame;
    int reason;
    watchdog_limit = 200_000;
    rate_watch = 1;
    wait_ready();
    sink_ready_percent = 100;

    for (int p = 0; p < PORTS; p++) begin
      cfg[p] = long_slot_cfg(p, (p < SLOW) ? 4096 : 48000, 2);
      ready_block[p] = (p < SLOW) ? 20 : 1;
    end
    enable_silent(PORTS, cfg);

    // Block 1 of ports 11 and 12 is ready 15 symbols of 3000 cycles after their first
    frame = 48 * ((vif.cycle + 200 + 15 * 3000) / 48 + 1);
    $display("rateadmit: enables done at %0d, F = %0d", vif.cycle, frame);
    start_aligned(PORTS, cfg, ready_block, frame);

    // Both commits after symbol 9 of block 1, with the shadow words written ahead
    while (vif.cycle < frame - COMMIT_LEAD - 300) run_cycles(100);
    for (int p = SLOW; p < PORTS; p++) begin
      fast[p] = cfg[p];
      fast[p].period = 1024;
      write_shadow(p, fast[p]);
    end
    while (vif.cycle < frame - COMMIT_LEAD) @(posedge vif.clk);
    for (int p = SLOW; p < PORTS; p++) begin
      commit(p, fast[p], reason, REASON_NONE, 0, 1);
      check(reason == REASON_NONE, "commit", $sformatf("port %0d refused with reason %0d", p, reason));
      commit_write[p] = commit_write_cycle;
      commit_done[p]  = commit_done_cycle;
    end
    rate_load_check("rateadmit", 52288, 12544);

    while (vif.cycle < frame + 2048 * 8) run_cycles(500);
    for (int p = SLOW; p < PORTS; p++) settle(p);
    finish_traffic();
    rate_end_check(PORTS);

    // The case itself, from the strobes the AFE sent
    for (int p = 0; p < PORTS; p++)
    check(ready_of(p, ready_block[p]) == frame + p, "stimulus", $sformatf(
          "port %0d block %0d ready at %0d, not at F + %0d", p, ready_block[p], ready_of(p, ready_block[p]), p));
    for (int p = SLOW; p < PORTS; p++) begin
      int start;
      longint issue;
      start = sb_start[p];
      issue = issue_of(p, 1);
      check(commit_write[p] > plant.cycle_log[p][start+9] && commit_done[p] < plant.cycle_log[p][start+10],
            "stimulus", $sformatf("port %0d: commit at %0d..%0d not between symbols 9 and 10", p,
            commit_write[p], commit_done[p]));
      check(plant.cycle_log[p][start+16] >= frame + 64 && ready_of(p, 2) < frame + 600, "stimulus", $sformatf(
            "port %0d: block 2 from %0d to %0d, not at the new rate from F + 64", p,
            plant.cycle_log[p][start+16], ready_of(p, 2)));
      check(blocks_ready(p) >= 2 + FAST_BLOCKS, "stimulus", $sformatf(
            "port %0d: %0d blocks under PERIOD 1024", p, blocks_ready(p) - 2));
      check(issue >= 0 && issue < ready_of(p, 1) + 512, "deadline", $sformatf(
            "port %0d block 1 ready at F + %0d with its deadline at F + %0d, issued %s", p, ready_of(p, 1) - frame,
            ready_of(p, 1) + 512 - frame, issue_text(issue, frame)));
      $display("rateadmit: port %0d commit %0d..%0d, block 1 ready F + %0d and issued %s, block 2 ready F + %0d", p,
               commit_write[p], commit_done[p], ready_of(p, 1) - frame, issue_text(issue, frame),
               ready_of(p, 2) - frame);
    end
    for (int p = 0; p < SLOW; p++) begin
      longint issue;
      issue = issue_of(p, ready_block[p]);
      check(issue >= 0 && issue < frame + p + 2048, "deadline", $sformatf(
            "port %0d block %0d with its deadline at F + %0d issued %s", p, ready_block[p], p + 2048,
            issue_text(issue, frame)));
    end
  endtask

  // ratewait: a rate increase accepted while the port's block already waits. Ports 0 to 12 at PERIOD 8192 and
  // ports 13 to 15 at PERIOD 24000 all have the 86-cycle slot, and a block of every port is ready in the frame
  // of F, at F + port. The 13 blocks at PERIOD 8192 keep the engine busy from F + 12 to F + 1130. Ports 13 to
  // 15 commit PERIOD 1024 right after their block 1 is ready, and their AFE sends at 64 cycles a symbol from
  // one symbol after the last acceptance (about F + 150), so block 2 is ready near F + 686. Pulled in at the
  // acceptance, block 1 gets a deadline 512 cycles later. Had it kept F + port + 12000 until the caps near
  // F + 814, the three capped blocks could start only at the slot ends F + 700, 786 and 872, and the last
  // would be dropped. LOAD is 50912 and the blocking sum 63712.
  task test_ratewait();
    localparam int PORTS = 16;
    localparam int SLOW = 13;
    localparam int FAST_BLOCKS = 32;
    cec_cfg_t cfg[] = new[PORTS];
    int ready_block[] = new[PORTS];
    cec_cfg_t fast[PORTS];
    longint commit_write[PORTS];
    longint commit_done[PORTS];
    longint frame;
    longint last_done;
    int reason;
    int burst_block;
    watchdog_limit = 200_000;
    rate_watch = 1;
    wait_ready();
    sink_ready_percent = 100;

    for (int p = 0; p < PORTS; p++) cfg[p] = long_slot_cfg(p, (p < SLOW) ? 8192 : 24000, p % 4);
    enable_silent(PORTS, cfg);

    // Block 1 of the slow ports is ready 15 symbols of 1500 cycles after their first
    frame = 48 * ((vif.cycle + 200 + 15 * 1500) / 48 + 1);
    burst_block = int'((frame - vif.cycle - 200 - 7 * 512) / 4096);
    for (int p = 0; p < PORTS; p++) ready_block[p] = (p < SLOW) ? burst_block : 1;
    $display("ratewait: enables done at %0d, F = %0d, block %0d of ports 0 to %0d ready in its frame", vif.cycle,
             frame, burst_block, SLOW - 1);
    start_aligned(PORTS, cfg, ready_block, frame);

    // Shadow words ahead, then the three commits once the last block 1 is ready
    while (vif.cycle < frame - 1000) run_cycles(100);
    for (int p = SLOW; p < PORTS; p++) begin
      fast[p] = cfg[p];
      fast[p].period = 1024;
      write_shadow(p, fast[p]);
    end
    while (vif.cycle <= frame + PORTS - 1) @(posedge vif.clk);

    // The three commits take longer than one new symbol period, so the slow ports' AFE pauses over them and
    // resumes at the new rate one new symbol period after the last acceptance
    for (int p = SLOW; p < PORTS; p++) plant.port_stop(p);
    for (int p = SLOW; p < PORTS; p++) begin
      commit(p, fast[p], reason, REASON_NONE, 0, 1);
      check(reason == REASON_NONE, "commit", $sformatf("port %0d refused with reason %0d", p, reason));
      commit_write[p] = commit_write_cycle;
      commit_done[p]  = commit_done_cycle;
    end
    last_done = commit_done_cycle;
    for (int p = SLOW; p < PORTS; p++) plant.port_start(p, fast[p].period, fast[p].pam, last_done + 64 - 2);
    rate_load_check("ratewait", 50912, 12544);

    while (vif.cycle < frame + 4096 * 4) run_cycles(500);
    for (int p = SLOW; p < PORTS; p++) settle(p);
    finish_traffic();
    rate_end_check(PORTS);

    // The case itself: block 1 ready and waiting at the acceptance, block 2 the first at the new rate
    for (int p = 0; p < PORTS; p++)
    check(ready_of(p, ready_block[p]) == frame + p, "stimulus", $sformatf(
          "port %0d block %0d ready at %0d, not at F + %0d", p, ready_block[p], ready_of(p, ready_block[p]), p));
    for (int p = SLOW; p < PORTS; p++) begin
      int start;
      int ahead;
      longint issue;
      longint first_fast;
      longint deadline;
      start = sb_start[p];
      issue = issue_of(p, 1);
      first_fast = plant.cycle_log[p][start+16];
      deadline = commit_done[p] + 512;
      ahead = 0;
      for (int q = 0; q < SLOW; q++) begin
        longint other;
        other = issue_of(q, ready_block[q]);
        if (other >= 0 && (issue < 0 || other < issue)) ahead++;
      end
      check(ready_of(p, 1) < commit_write[p] && (issue < 0 || issue > commit_done[p]) && ahead > 0, "stimulus",
            $sformatf("port %0d: block 1 ready at F + %0d, issued %s behind %0d other blocks, commit F + %0d..%0d",
            p, ready_of(p, 1) - frame, issue_text(issue, frame), ahead, commit_write[p] - frame,
            commit_done[p] - frame));
      check(first_fast > last_done + 63 && first_fast < last_done + 64 + 48, "stimulus", $sformatf(
            "port %0d: symbol 16 at %0d, not one new period after the last commit at %0d", p, first_fast,
            last_done));
      check(blocks_ready(p) >= 2 + FAST_BLOCKS, "stimulus", $sformatf(
            "port %0d: %0d blocks under PERIOD 1024", p, blocks_ready(p) - 2));
      check(issue >= 0 && issue < deadline, "deadline", $sformatf(
            "port %0d block 1 with its deadline at F + %0d or earlier issued %s", p, deadline - frame,
            issue_text(issue, frame)));
      $display(
          "ratewait: port %0d block 1 ready F + %0d, commit F + %0d..%0d, issued %s behind %0d blocks, block 2 ready F + %0d, cap F + %0d",
          p, ready_of(p, 1) - frame, commit_write[p] - frame, commit_done[p] - frame, issue_text(issue, frame),
          ahead, ready_of(p, 2) - frame, ready_of(p, 2) + 128 - frame);
    end
  endtask

  // ratelen: the two cases of design review C-11, where a change lengthens the slot and lowers the rate or
  // the reverse. Ports 1 to 6 run at PERIOD 1024 and port 40 at PERIOD 48000 with L = 86. Port 0's block 2 is
  // ready at F, in one frame with block 48 of ports 1 to 6 at F + port, and 8 cycles after block 2 of port 40,
  // whose slot then runs from F + 4. The AFE sends port 0 at PERIOD 48000 through block 2, and an accepted
  // mirror change at PERIOD 1024 from block 3. Each case runs twice, at the review's load, where the commit must
  // be refused as LOAD, and at a lower one that admits it.
  localparam int RATELEN_PORTS = 7;
  localparam int RATELEN_SLOW = 40;
  localparam int RATELEN_BLOCKS = 16;

  // Taps of a slot of len cycles at decimation code 0
  function cec_cfg_t len_cfg(int period, int len, int base, int pam);
    if (len == 86) return make_cfg(period, 256, 48, 16, base, 2, pam, 0, 0);
    if (len == 8) return make_cfg(period, 24, 8, 0, base, 2, pam, 0, 0);
    return make_cfg(period, 3 * len, 24, 8, base, 2, pam, 0, 0);
  endfunction

  // The loads below are those of Commit and admission. Ports 1 to 6 are charged 128 L each, port 40 235, and
  // port 0 1024 at L = 8 and PERIOD 1024 or 235 at L = 86 and PERIOD 48000. While port 0's change is pending it
  // is charged ceil(86 x 2^17 / 1024) = 11008 in both directions. At the review's load (L = 80, 80, 80, 80, 74
  // and 8, a sum of 402) U would be 51456 + 235 + 11008 = 62699, above 58982, so the commit is refused as LOAD
  // and LOAD keeps 52715 (rate decrease) or 51926 (mirror). The lower load shortens ports 4 and 5 to L = 42
  // and 34, a sum of 324, the largest that admits the commit: U = 41472 + 235 + 11008 = 52715 and with the
  // blocking term of 12544 and the reserve of 256 the sum is 65515. A sum of 326 would give 65771 and be
  // refused as BLOCKING.
  task ratelen_case(input bit mirror, input bit lower);
    cec_cfg_t cfg[] = new[RATELEN_SLOW + 1];
    cec_cfg_t afe[] = new[RATELEN_SLOW + 1];
    int ready_block[] = new[RATELEN_SLOW + 1];
    int len[RATELEN_PORTS];
    cec_cfg_t next;
    string name;
    longint frame;
    longint commit_at;
    longint commit_write;
    longint commit_done;
    int symbol;
    int want_reason;
    int want_load;
    int landed_load;
    int reason;
    int period;
    int start;
    bit accepted;
    bit [31:0] word;

    name = $sformatf("ratelen %s, %s load", string'(mirror ? "mirror" : "decrease"),
                     string'(lower ? "lower" : "review"));
    len = '{8, 80, 80, 80, 80, 74, 8};
    if (lower) begin
      len[4] = 42;
      len[5] = 34;
    end
    for (int p = 1; p < RATELEN_PORTS; p++) begin
      cfg[p] = len_cfg(1024, len[p], p * 352, p % 4);
      ready_block[p] = 48;
    end
    cfg[RATELEN_SLOW] = len_cfg(48000, 86, 7 * 352, 3);
    ready_block[RATELEN_SLOW] = 2;
    ready_block[0] = 2;
    if (mirror) begin
      cfg[0] = len_cfg(48000, 86, 0, 0);
      next = len_cfg(1024, 8, 8 * 352, 0);
      want_load = lower ? 52715 : 51926;
      landed_load = lower ? 42731 : 51926;
    end else begin
      cfg[0] = len_cfg(1024, 8, 0, 0);
      next = len_cfg(48000, 86, 8 * 352, 0);
      want_load = 52715;
      landed_load = lower ? 41942 : 52715;
    end
    want_reason = lower ? REASON_NONE : REASON_LOAD;
    for (int p = 0; p <= RATELEN_SLOW; p++) afe[p] = cfg[p];
    afe[0].period = 48000;
    check(cfg_len(cfg[0]) == (mirror ? 86 : 8) && cfg_len(next) == (mirror ? 8 : 86) &&
          cfg_len(cfg[RATELEN_SLOW]) == 86, "stimulus", "slot lengths of ports 0 and 40");
    for (int p = 1; p < RATELEN_PORTS; p++)
    check(cfg_len(cfg[p]) == len[p], "stimulus", $sformatf(
          "port %0d: slot of %0d cycles, the case has %0d", p, cfg_len(cfg[p]), len[p]));

    enable_silent(RATELEN_PORTS, cfg);
    enable_silent(RATELEN_SLOW + 1, cfg, RATELEN_SLOW);

    // Block 2 of port 0 is ready 23 symbols of 3000 cycles after its first
    frame = 48 * ((vif.cycle + 300 + 23 * 3000) / 48 + 1);
    $display("%s: enables done at %0d, F = %0d", name, vif.cycle, frame);
    start_aligned(RATELEN_PORTS, afe, ready_block, frame);
    start_aligned(RATELEN_SLOW + 1, afe, ready_block, frame - 48, RATELEN_SLOW);

    // New region and shadow words ahead. The rate decrease commits between blocks 1 and 2, the mirror between
    // symbols 3 and 4 of block 2.
    load_coefficients(next, 1 << 17, 1 << 16);
    write_shadow(0, next);
    commit_at = mirror ? frame - 10_000 : frame - 22_500;
    symbol = mirror ? 20 : 16;
    while (vif.cycle < commit_at - 300) run_cycles(100);
    while (vif.cycle < commit_at) @(posedge vif.clk);
    commit(0, next, reason, want_reason, 0, 1);
    commit_write = commit_write_cycle;
    commit_done = commit_done_cycle;
    accepted = (reason == REASON_NONE);
    check(reason == want_reason, "commit", $sformatf(
          "%s: port 0 %s: reason %0d, the rules give %0d", name, cfg_text(next), reason, want_reason));

    // Result, interrupt and port status as read back after the commit
    apb_read(REG_COMMIT_STATUS, word);
    check(int'(word[5:0]) == 0 && int'(word[9:8]) == (lower ? RESULT_ACCEPT : RESULT_REFUSE) &&
          int'(word[15:12]) == want_reason, "commit", $sformatf(
          "%s: COMMIT_STATUS port %0d result %0d reason %0d", name, word[5:0], word[9:8], word[15:12]));
    apb_read(REG_IRQ_STATUS, word);
    check(word[`CEC_IRQ_COMMIT], "commit", $sformatf("%s: IRQ_STATUS.COMMIT not set", name));
    apb_write(REG_IRQ_STATUS, 32'h10);
    apb_read(port_reg(0, PREG_STATUS), word);
    check(word[8] == lower && !word[9] && word[11:10] == 2'd2, "status", $sformatf(
          "%s: PORT_STATUS %03x after the commit, PENDING should be %0d", name, word[11:0], lower));
    rate_load_check(name, want_load, 12544);

    // Block 2 of port 0 becomes ready with the change pending, or with no change
    while (vif.cycle < frame - 400) run_cycles(100);
    while (vif.cycle < frame - 100) @(posedge vif.clk);
    apb_read(port_reg(0, PREG_STATUS), word);
    check(word[8] == lower, "status", $sformatf(
          "%s: PENDING %0d at F - 100, should be %0d", name, word[8], lower));

    while (vif.cycle < frame + 512 * (RATELEN_BLOCKS + 2)) run_cycles(500);
    if (tb_pending[0]) settle(0);
    rate_load_check({name, " at the end"}, landed_load, 12544);
    finish_traffic();
    rate_end_check(RATELEN_PORTS);
    rate_end_check(RATELEN_SLOW + 1, RATELEN_SLOW);

    // The case itself, from the strobes the AFE sent
    start = sb_epoch_start(0);
    for (int p = 0; p < RATELEN_PORTS; p++)
    check(ready_of(p, ready_block[p]) == frame + p, "stimulus", $sformatf(
          "%s: port %0d block %0d ready at %0d, not at F + %0d", name, p, ready_block[p],
          ready_of(p, ready_block[p]), p));
    check(ready_of(RATELEN_SLOW, 2) == frame - 8, "stimulus", $sformatf(
          "%s: port 40 block 2 ready at %0d, not at F - 8", name, ready_of(RATELEN_SLOW, 2)));
    check(commit_write > plant.cycle_log[0][start+symbol-1] && commit_done < plant.cycle_log[0][start+symbol],
          "stimulus", $sformatf("%s: commit at F - %0d..%0d not between symbols %0d and %0d", name,
          frame - commit_write, frame - commit_done, symbol - 1, symbol));
    if (mirror && accepted) begin
      check(plant.cycle_log[0][start+24] >= frame + 64 && ready_of(0, 3) < frame + 600, "stimulus", $sformatf(
            "%s: block 3 from %0d to %0d, not at the new rate from F + 64", name, plant.cycle_log[0][start+24],
            ready_of(0, 3)));
      check(blocks_ready(0) >= 3 + RATELEN_BLOCKS, "stimulus", $sformatf(
            "%s: %0d blocks under PERIOD 1024", name, blocks_ready(0) - 3));
    end

    // Deadlines of Overruns: port 0's block takes the shorter PERIOD while the change is pending
    period = accepted ? min2(cfg[0].period, next.period) : cfg[0].period;
    for (int p = 0; p <= RATELEN_SLOW; p++) begin
      longint ready;
      longint deadline;
      longint issue;
      if (p >= RATELEN_PORTS && p != RATELEN_SLOW) continue;
      ready = ready_of(p, ready_block[p]);
      deadline = ready + ((p == 0) ? period : cfg[p].period) / 2;
      issue = issue_of(p, ready_block[p]);
      check(issue >= 0 && issue < deadline, "deadline", $sformatf(
            "%s: port %0d block %0d ready at %s with its deadline at %s issued %s", name, p, ready_block[p],
            frame_text(ready, frame), frame_text(deadline, frame), issue_text(issue, frame)));
      $display("%s: port %0d block %0d ready %s, deadline %s, issued %s", name, p, ready_block[p],
               frame_text(ready, frame), frame_text(deadline, frame), issue_text(issue, frame));
    end
  endtask

  task test_ratelen();
    watchdog_limit = 800_000;
    rate_watch = 1;
    for (int index = 0; index < 4; index++) begin
      if (index > 0) apply_reset();
      wait_ready();
      sink_ready_percent = 100;
      ratelen_case(index >= 2, index % 2);
    end
  endtask
