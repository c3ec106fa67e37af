// Coverage closure tests, included in the body of cec_tb_tests

  // freezeall: 8 ports in data mode with adaptation on, port p frozen with the freeze bits
  // p, so every combination runs. Beats and the pool must match the model, words of frozen
  // filters and padding must keep their loaded values, and the echo taps of every port
  // whose canceller adapts must move.
  task test_freezeall();
    cec_cfg_t cfg[8];
    int kind[8 * 43];
    int loaded[8][8 * 43];
    int moved;
    bit frozen;
    bit [31:0] word;
    watchdog_limit = 600_000;
    wait_ready();
    sink_ready_percent = 80;

    for (int p = 0; p < 8; p++) begin
      cfg[p] = make_cfg(1024, 80, 24, 8, p * 112, 2, p % 4, 1, p);
      random_steps(cfg[p]);
      cfg[p].ec_start = 6;
      cfg[p].ec_final = 6;
      load_coefficients(cfg[p], 1 << 17, 1 << 16);
      for (int i = 0; i < 8 * cfg_rows(cfg[p]); i++)
        loaded[p][i] = cec_model_pool_read(cfg[p].base + i);
      plant.port_setup(p, p % plant.loop_count, 1, 4.0, 1.0);
      enable_port(p, cfg[p]);
    end
    settle_all();
    run_cycles(40_000);
    finish_traffic();

    for (int p = 0; p < 8; p++) begin
      region_kinds(cfg[p], kind);
      moved = 0;
      for (int i = 0; i < 8 * cfg_rows(cfg[p]); i++) begin
        case (kind[i])
          1: frozen = cfg[p].freeze[`CEC_FREEZE_EC];
          2, 4: frozen = cfg[p].freeze[`CEC_FREEZE_FF];
          3: frozen = cfg[p].freeze[`CEC_FREEZE_FB];
          default: frozen = 1;
        endcase
        apb_read(POOL_WINDOW + 16'(4 * (cfg[p].base + i)), word);
        if (frozen)
          check(int'(word[23:0]) == loaded[p][i], "freeze", $sformatf(
                "port %0d freeze %0d word %0d kind %0d changed from %06x to %06x", p,
                cfg[p].freeze, i, kind[i], loaded[p][i], word[23:0]));
        else if (kind[i] == 1 && int'(word[23:0]) != loaded[p][i]) moved++;
      end
      if (!cfg[p].freeze[`CEC_FREEZE_EC])
        check(moved > 0, "adaptation", $sformatf("echo taps of port %0d never moved", p));
      check(sb_blocks[p] > 60, "progress", $sformatf(
            "port %0d delivered only %0d blocks", p, sb_blocks[p]));
    end
  endtask
