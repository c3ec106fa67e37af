// Top-level testbench of cec_top, tests selected with +test=NAME and seeded with +seed=N
module cec_tb_top;

  import cec_tb_pkg::*;

  logic   clk = 1'b0;
  longint cycle = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  cec_tb_if bus (.clk(clk));

  assign bus.cycle = cycle;

  cec_top dut (
      .clk(clk),
      .rst(bus.rst),
      .s_tdm_frame(bus.s_tdm_frame),
      .s_tdm_strobe(bus.s_tdm_strobe),
      .s_tdm_rx(bus.s_tdm_rx),
      .s_tdm_tx(bus.s_tdm_tx),
      .m_cmd_valid(bus.m_cmd_valid),
      .m_cmd_phase(bus.m_cmd_phase),
      .m_cmd_gain(bus.m_cmd_gain),
      .s_apb_psel(bus.s_apb_psel),
      .s_apb_penable(bus.s_apb_penable),
      .s_apb_pwrite(bus.s_apb_pwrite),
      .s_apb_paddr(bus.s_apb_paddr),
      .s_apb_pwdata(bus.s_apb_pwdata),
      .s_apb_pstrb(bus.s_apb_pstrb),
      .s_apb_pprot(bus.s_apb_pprot),
      .s_apb_pready(bus.s_apb_pready),
      .s_apb_prdata(bus.s_apb_prdata),
      .s_apb_pslverr(bus.s_apb_pslverr),
      .m_axis_tvalid(bus.m_axis_tvalid),
      .m_axis_tready(bus.m_axis_tready),
      .m_axis_tdata(bus.m_axis_tdata),
      .m_axis_tdest(bus.m_axis_tdest),
      .m_axis_tlast(bus.m_axis_tlast),
      .m_axis_tuser(bus.m_axis_tuser),
      .irq(bus.irq)
  );

  cec_tb_afe afe (
      .clk(clk),
      .rst(bus.rst),
      .cycle(cycle),
      .s_tdm_frame(bus.s_tdm_frame),
      .s_tdm_strobe(bus.s_tdm_strobe),
      .s_tdm_rx(bus.s_tdm_rx),
      .s_tdm_tx(bus.s_tdm_tx),
      .m_cmd_valid(bus.m_cmd_valid),
      .m_cmd_phase(bus.m_cmd_phase),
      .m_cmd_gain(bus.m_cmd_gain)
  );

  cec_tb_axis_sink sink (
      .clk(clk),
      .m_axis_tready(bus.m_axis_tready)
  );

  // Internal slot nets for the slot-length measurement and for timing a mode-off
  assign bus.slot_valid = dut.slot_valid;
  assign bus.slot_desc  = dut.slot_desc;

  // Accepted changes and the configuration read, for the test that makes the two meet
  assign bus.chg_valid   = dut.chg_valid;
  assign bus.chg_port    = dut.chg_port;
  assign bus.cfg_rd_port = dut.cfg_rd_port;
  assign bus.cfg_rd_gen  = dut.cfg_rd_gen;

  cec_tb_tests env;
  string test_name;
  int unsigned seed;

  // Scoreboard feed, slot monitor and cycle watchdog
  always @(posedge clk) begin
    if (env != null) begin
      if (!bus.rst && bus.m_axis_tvalid && bus.m_axis_tready)
        env.sb_stream_beat(int'(bus.m_axis_tdest), bus.m_axis_tdata, bus.m_axis_tuser,
                           bus.m_axis_tlast, cycle);
      if (bus.rst) env.slot_reset();
      else if (bus.slot_valid) env.slot_seen(bus.slot_desc);
      if (cycle >= env.watchdog_limit) begin
        $display("FAIL %s seed %0d: watchdog at cycle %0d", test_name, seed, cycle);
        $fatal(1, "watchdog");
      end
    end
  end

  initial begin
    string cases;
    string loops [5];
    bus.rst = 1'b1;
    bus.s_apb_psel = 1'b0;
    bus.s_apb_penable = 1'b0;
    bus.s_apb_pwrite = 1'b0;
    bus.s_apb_paddr = 16'h0;
    bus.s_apb_pwdata = 32'h0;
    bus.s_apb_pstrb = 4'hf;
    bus.s_apb_pprot = 3'h0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cases=%s", cases)) cases = "dv/tests/cases";
    sink_seed = seed;
    plant = new(seed);
    loops = '{
        "loop_g04_short.txt",
        "loop_g04_long.txt",
        "loop_g05_medium.txt",
        "loop_g05_long.txt",
        "loop_g06_long.txt"
    };
    foreach (loops[i]) begin
      if (!plant.load_loop({cases, "/", loops[i]})) begin
        $display("FAIL %s seed %0d: cannot read loop file %s/%s", test_name, seed, cases, loops[i]);
        $fatal(1, "missing loop file");
      end
    end
    env = new(bus, seed);
    env.test_name = test_name;
    $display("test %s seed %0d", test_name, seed);
    env.sb_reset();

    // powerup takes its reset from the random power-up state in exactly one edge
    repeat (test_name == "powerup" ? 1 : 10) @(posedge clk);
    bus.rst <= 1'b0;
    env.run_test(test_name);
    env.report();
  end

endmodule
