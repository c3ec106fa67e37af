// Monitor tests, included in cec_tb_tests

  function int mon_word(int mse_avg, int res_avg, int fe_ratio, int conv_blocks, int conv_exp);
    return (mse_avg & 'hf) | ((res_avg & 'hf) << 4) | ((fe_ratio & 'hf) << 8) |
        ((conv_blocks & 'hfff) << 12) | ((conv_exp & 'h1f) << 24);
  endfunction

  // Echo training from zero echo taps, equalizer frozen at a unit cursor, noise 70 dB below the echo
  function cec_cfg_t training_cfg(int base, int pam_code, int mon);
    cec_cfg_t cfg;
    cfg = cfg_reset_values();
    cfg.period = 1024;
    cfg.base = base;
    cfg.mode = 1;
    cfg.pam = pam_code;
    cfg.decim = 1;
    cfg.freeze = (1 << `CEC_FREEZE_FF) | (1 << `CEC_FREEZE_FB);
    cfg.mon = mon;
    return cfg;
  endfunction

  task start_training(input int port, input cec_cfg_t cfg, input int loop_id);
    load_unit_cursor(cfg);
    plant.port_setup(port, loop_id, 0, echo_rms(loop_id, cfg.pam) * $pow(10.0, -3.5), 1.0);
    enable_port(port, cfg);
  endtask

  // Waits for count more blocks of the port, which must come within about count block periods
  task wait_blocks(input int port, input int count);
    int target;
    longint limit;
    target = sb_next[port] + count;
    limit  = vif.cycle + longint'(count + 4) * tb_active[port].period / 2;
    while (sb_next[port] < target && vif.cycle < limit) run_cycles(200);
    check(sb_next[port] >= target, "progress", $sformatf(
          "port %0d at block %0d, want %0d", port, sb_next[port], target));
  endtask

  // Stops a port's symbols at a block boundary and lets its last block leave
  task pause_port(input int port);
    stop_at_block(port);
    run_cycles(tb_active[port].period / 2 + 1500);
  endtask

  // Pauses a port once the given block of its run has been sent, so that it is the last block delivered
  task pause_after(input int port, input int block);
    while (plant.sent[port] <= sb_epoch_start(port) + 8 * block) run_cycles(16);
    pause_port(port);
  endtask

  task resume_port(input int port);
    plant.port_start(port, tb_active[port].period, tb_active[port].pam, vif.cycle);
  endtask

  // Region words over the APB window, each checked against the model
  task region_read(input cec_cfg_t cfg, output int words[$], input string when);
    bit [31:0] word;
    int bad;
    words.delete();
    bad = 0;
    for (int i = 0; i < 8 * cfg_rows(cfg); i++) begin
      apb_read(POOL_WINDOW + 16'(4 * (cfg.base + i)), word);
      words.push_back(int'(word));
      if (word != 32'(cec_model_pool_read(cfg.base + i))) bad++;
    end
    check(bad == 0, "pool", $sformatf(
          "%0d words of the region at %0d differ from the model %s", bad, cfg.base, when));
  endtask

  // farend: far-end start-up in the middle of echo training
  task test_farend();
    localparam int TALKER = 0;
    localparam int QUIET = 1;
    cec_cfg_t cfg[2];
    int snapshot[$];
    int current[$];
    int changed;
    longint marks_before;
    longint marks;
    int blocks_before;
    int blocks;
    watchdog_limit = 700_000;
    wait_ready();
    mon_check = 1;
    sink_ready_percent = 90;
    apb_write(REG_IRQ_ENABLE, 32'(1 << `CEC_IRQ_FAREND));

    // Two training ports with the detector at 12 dB over the residual average
    for (int p = 0; p < 2; p++) begin
      cfg[p] = training_cfg(p * 112, 2, mon_word(2, 3, 4, 0, 0));
      start_training(p, cfg[p], p);
    end
    wait_blocks(TALKER, 150);
    check(cec_model_mon_marks(TALKER) == 0 && cec_model_mon_marks(QUIET) == 0, "stimulus",
          "blocks marked before the far end started");
    check(!vif.irq, "irq", "interrupt before the far end started");

    // The far end starts in the middle of a block of one port
    run_cycles(200);
    plant.farend_on[TALKER] = 1;
    for (int i = 0; i < 100 && cec_model_mon_marks(TALKER) < 4; i++) run_cycles(200);
    check(cec_model_mon_marks(TALKER) >= 4, "farend", $sformatf(
          "the far end marked %0d blocks", cec_model_mon_marks(TALKER)));
    pause_port(TALKER);
    region_read(cfg[TALKER], snapshot, "after the first far-end blocks");
    flags_compare(TALKER, "with the far end speaking");
    flags_compare(QUIET, "beside the far-end port");
    mon_compare(TALKER, "with the far end speaking");
    irq_compare("with the far end speaking");
    check(vif.irq, "irq", "irq low with FAREND set and enabled");

    // Later far-end blocks apply no gradient, so the region stays as it was
    marks_before  = cec_model_mon_marks(TALKER);
    blocks_before = sb_next[TALKER];
    resume_port(TALKER);
    wait_blocks(TALKER, 20);
    pause_port(TALKER);
    marks  = cec_model_mon_marks(TALKER) - marks_before;
    blocks = sb_next[TALKER] - blocks_before;
    check(marks == longint'(blocks), "stimulus", $sformatf(
          "%0d of %0d far-end blocks marked", marks, blocks));
    region_read(cfg[TALKER], current, "after 20 far-end blocks");
    changed = 0;
    foreach (snapshot[i]) if (current[i] != snapshot[i]) changed++;
    check(changed == 0, "farend", $sformatf("%0d words changed during marked blocks", changed));
    mon_compare(TALKER, "after 20 far-end blocks");

    // Write one to clear while the port is paused, and the interrupt drops
    flags_clear(TALKER, 1 << `CEC_FLAG_FAREND);
    flags_compare(TALKER, "after FAREND was cleared");
    irq_compare("after FAREND was cleared");
    check(!vif.irq, "irq", "irq high after FAREND was cleared");

    // The far end stops and training goes on
    plant.farend_on[TALKER] = 0;
    marks_before = cec_model_mon_marks(TALKER);
    resume_port(TALKER);
    wait_blocks(TALKER, 40);
    pause_port(TALKER);
    marks = cec_model_mon_marks(TALKER) - marks_before;
    check(marks <= 3, "stimulus", $sformatf("%0d blocks marked after the far end stopped", marks));
    region_read(cfg[TALKER], current, "after the far end stopped");
    changed = 0;
    foreach (snapshot[i]) if (current[i] != snapshot[i]) changed++;
    check(changed > 0, "stimulus", "training did not resume after the far end stopped");
    finish_traffic();
    check(cec_model_mon_marks(QUIET) == 0, "farend", $sformatf(
          "%0d blocks of the quiet port marked", cec_model_mon_marks(QUIET)));
  endtask

  // irq: every interrupt cause on its own port, masked, enabled and cleared by writing one
  task irq_case(input int port, input int flag, input int cause, input string name);
    bit [31:0] word;
    bit [47:0] ports;
    int flags;
    int others;
    others = 0;
    for (int p = 0; p < NUM_PORTS; p++) if (p != port && cec_model_flags(p) != 0) others++;
    flags = cec_model_flags(port);
    check(flags == (1 << flag) && others == 0, "stimulus", $sformatf(
          "%s: model flags %b on port %0d and %0d other ports with flags",
          name,
          flags[FLAG_BITS-1:0],
          port,
          others
          ));
    flags_compare(port, $sformatf("after the %s event", name));

    // Masked, then enabled alone, then every other cause enabled
    apb_write(REG_IRQ_ENABLE, 32'h0);
    irq_compare($sformatf("with %s and no cause enabled", name));
    check(!vif.irq, "irq", $sformatf("%s: irq high with no cause enabled", name));
    apb_write(REG_IRQ_ENABLE, 32'(1 << cause));
    apb_read(REG_IRQ_ENABLE, word);
    check(word[`CEC_IRQ_W-1:0] == `CEC_IRQ_W'(1 << cause), "irq", $sformatf(
          "IRQ_ENABLE reads %02x, want %02x", word[`CEC_IRQ_W-1:0], 1 << cause));
    irq_compare($sformatf("with %s enabled", name));
    check(vif.irq, "irq", $sformatf("%s: irq low with its cause enabled", name));
    apb_read(REG_IRQ_PORTS_LO, word);
    ports[31:0] = word;
    apb_read(REG_IRQ_PORTS_HI, word);
    ports[47:32] = word[15:0];
    check(ports == 48'(1) << port, "irq", $sformatf(
          "%s: IRQ_PORTS %012x, want port %0d", name, ports, port));
    apb_write(REG_IRQ_ENABLE,
              32'(((1 << `CEC_IRQ_W) - 1) & ~(1 << cause) & ~(1 << `CEC_IRQ_COMMIT)));
    irq_compare($sformatf("with every cause but %s enabled", name));
    check(!vif.irq, "irq", $sformatf("%s: irq high with only the other causes enabled", name));

    // Ones to the other flags and a zero to this one leave it set, a one clears it
    apb_write(REG_IRQ_ENABLE, 32'(1 << cause));
    flags_clear(port, ((1 << FLAG_BITS) - 1) & ~(1 << flag));
    flags_compare(port, $sformatf("after clearing the flags other than %s", name));
    check(vif.irq, "irq", $sformatf("%s: irq low after the other flags were cleared", name));
    flags_clear(port, 1 << flag);
    flags_compare(port, $sformatf("after clearing %s", name));
    irq_compare($sformatf("after clearing %s", name));
    check(!vif.irq, "irq", $sformatf("%s: irq high after the flag was cleared", name));
    apb_write(REG_IRQ_ENABLE, 32'h0);
  endtask

  task test_irq();
    cec_cfg_t cfg;
    bit [31:0] word;
    int reason;
    int base;
    int burst;
    int last;
    watchdog_limit = 800_000;
    wait_ready();
    mon_check = 1;
    sink_ready_percent = 100;
    apb_write(REG_IRQ_STATUS, 32'(1 << `CEC_IRQ_COMMIT));
    base = 0;

    // OVERRUN: a sink stall long enough to fill the output FIFO drops blocks of the only running port
    cfg  = make_cfg(1024, 80, 24, 8, base, 2, 0, 1, 7);
    base += cfg_reserve(cfg);
    load_unit_cursor(cfg);
    plant.port_setup(10, 0, 0, 4.0, 1.0);
    enable_port(10, cfg);
    wait_blocks(10, 10);
    sink_stall = 1;
    run_cycles(8000);
    sink_stall = 0;
    wait_blocks(10, 10);
    pause_port(10);
    irq_case(10, `CEC_FLAG_OVERRUN, `CEC_IRQ_OVERRUN, "OVERRUN");

    // SAT: a large gain saturates gz and y
    cfg = make_cfg(1024, 80, 24, 8, base, 2, 1, 1, 7);
    cfg.gain = 200_000;
    base += cfg_reserve(cfg);
    load_unit_cursor(cfg);
    plant.port_setup(35, 1, 0, 4.0, 1.0);
    enable_port(35, cfg);
    wait_blocks(35, 10);
    pause_port(35);
    irq_case(35, `CEC_FLAG_SAT, `CEC_IRQ_SAT, "SAT");

    // CLIP: a burst of full-scale samples in echo training. The port is paused inside the hold after it, and
    // the held blocks after the pause raise CLIP again.
    cfg = training_cfg(base, 2, 0);
    base += cfg_reserve(cfg);
    start_training(12, cfg, 2);
    wait_blocks(12, 10);
    burst = plant.sent[12];
    plant.port_clip(12, 12);
    last = (burst + 11 - sb_epoch_start(12)) / 8;
    pause_after(12, last + 2);
    mon_compare(12, "inside the hold");
    irq_case(12, `CEC_FLAG_CLIP, `CEC_IRQ_CLIP, "CLIP");
    resume_port(12);
    pause_after(12, last + cec_model_clip_hold());
    mon_compare(12, "at the end of the hold");
    irq_case(12, `CEC_FLAG_CLIP, `CEC_IRQ_CLIP, "CLIP of the held blocks");
    resume_port(12);
    wait_blocks(12, 4);
    pause_port(12);
    flags_compare(12, "after the hold");
    apb_read(port_reg(12, PREG_STATUS), word);
    check(!word[`CEC_FLAG_CLIP] && sb_next[12] > last + cec_model_clip_hold() + 1, "clip-hold", $sformatf(
          "port 12: CLIP %0d after %0d blocks, want clear once the hold has ended after block %0d",
          word[`CEC_FLAG_CLIP], sb_next[12], last + cec_model_clip_hold()));
    loops.hold_check(12, "irq", cec_model_clip_hold(), 1);

    // FAREND: the far end starts after 150 training blocks
    cfg = training_cfg(base, 1, mon_word(2, 3, 3, 0, 0));
    base += cfg_reserve(cfg);
    start_training(40, cfg, 0);
    wait_blocks(40, 150);
    plant.farend_on[40] = 1;
    for (int i = 0; i < 100 && cec_model_mon_marks(40) < 2; i++) run_cycles(200);
    pause_port(40);
    irq_case(40, `CEC_FLAG_FAREND, `CEC_IRQ_FAREND, "FAREND");

    // CONV: data mode with a threshold of 16 level squared over five blocks
    cfg = make_cfg(1024, 80, 24, 8, base, 2, 0, 1, 7);
    cfg.mon = mon_word(1, 0, 0, 5, 30);
    base += cfg_reserve(cfg);
    load_unit_cursor(cfg);
    plant.port_setup(47, 3, 0, 4.0, 1.0);
    enable_port(47, cfg);
    wait_blocks(47, 12);
    pause_port(47);
    mon_compare(47, "after the CONV event");
    irq_case(47, `CEC_FLAG_CONV, `CEC_IRQ_CONV, "CONV");

    // COMMIT: set by a result, cleared by writing one to IRQ_STATUS
    cfg = make_cfg(1024, 80, 24, 8, base, 0, 0, 1, 7);
    write_shadow(15, cfg);
    commit(15, cfg, reason, REASON_NONE, 1, 1);
    apb_read(REG_IRQ_STATUS, word);
    check(word[`CEC_IRQ_COMMIT], "irq", "IRQ_STATUS.COMMIT not set after a result");
    apb_write(REG_IRQ_ENABLE, 32'(((1 << `CEC_IRQ_W) - 1) & ~(1 << `CEC_IRQ_COMMIT)));
    irq_compare("with COMMIT set and masked");
    check(!vif.irq, "irq", "COMMIT: irq high with its cause masked");
    apb_write(REG_IRQ_ENABLE, 32'(1 << `CEC_IRQ_COMMIT));
    irq_compare("with COMMIT enabled");
    check(vif.irq, "irq", "COMMIT: irq low with its cause enabled");
    apb_write(REG_IRQ_STATUS, 32'(~(1 << `CEC_IRQ_COMMIT)));
    apb_read(REG_IRQ_STATUS, word);
    check(word[`CEC_IRQ_COMMIT] && vif.irq, "irq", "COMMIT cleared by a write of zero to its bit");
    apb_write(REG_IRQ_STATUS, 32'(1 << `CEC_IRQ_COMMIT));
    apb_read(REG_IRQ_STATUS, word);
    check(!word[`CEC_IRQ_COMMIT] && !vif.irq, "irq", "COMMIT not cleared by writing one");
    apb_write(REG_IRQ_ENABLE, 32'h0);
    finish_traffic();
  endtask
