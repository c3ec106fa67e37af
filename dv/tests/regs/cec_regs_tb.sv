// Register header offsets and fields against the RTL register map
`include "cec_defs.vh"

module cec_regs_tb;

  import "DPI-C" function int unsigned cec_regs_addr(
    input int index,
    input int port
  );
  import "DPI-C" function int unsigned cec_regs_field(input int index);
  import "DPI-C" function int cec_regs_decode(
    input int index,
    input int unsigned word
  );

  int passed = 0;
  int failed = 0;

  function automatic logic [31:0] port_reg(input int port, input logic [5:0] offset);
    return 32'(`CEC_PORT_REG_BASE) + 32'(`CEC_PORT_REG_STRIDE) * port + 32'(offset);
  endfunction

  function automatic logic [31:0] stat_reg(input int port, input logic [3:0] word);
    return 32'(`CEC_STAT_BASE) + 32'(`CEC_PORT_REG_STRIDE) * port + 4 * 32'(word);
  endfunction

  function automatic logic [31:0] loop_word(
      input int kp, input int ki, input int agc_step, input int thresh, input int raw_low,
      input int raw_high, input bit pll_on, input bit agc_on, input bit afe_gain_on);
    logic [31:0] word = '0;
    word[`CEC_LOOPREG_KP] = 5'(kp);
    word[`CEC_LOOPREG_KI] = 5'(ki);
    word[`CEC_LOOPREG_AGC_STEP] = 5'(agc_step);
    word[`CEC_LOOPREG_THRESH] = 5'(thresh);
    word[`CEC_LOOPREG_RAW_LOW] = 4'(raw_low);
    word[`CEC_LOOPREG_RAW_HIGH] = 4'(raw_high);
    word[`CEC_LOOPREG_PLL_ON] = pll_on;
    word[`CEC_LOOPREG_AGC_ON] = agc_on;
    word[`CEC_LOOPREG_AFE_GAIN_ON] = afe_gain_on;
    return word;
  endfunction

  function automatic logic [31:0] mon_word(input int mse_avg, input int res_avg, input int fe_ratio,
                                           input int conv_blocks, input int conv_exp);
    logic [31:0] word = '0;
    word[`CEC_MONREG_MSE_AVG] = 4'(mse_avg);
    word[`CEC_MONREG_RES_AVG] = 4'(res_avg);
    word[`CEC_MONREG_FE_RATIO] = 4'(fe_ratio);
    word[`CEC_MONREG_CONV_BLOCKS] = 12'(conv_blocks);
    word[`CEC_MONREG_CONV_EXP] = 5'(conv_exp);
    return word;
  endfunction

  function automatic logic [31:0] lock_word(input int window, input int center);
    logic [31:0] word = '0;
    word[`CEC_LOCKREG_WINDOW] = `CEC_LOOP_WINDOW_W'(window);
    word[`CEC_LOCKREG_CENTER] = 16'(center);
    return word;
  endfunction

  task automatic check(input string name, input logic [31:0] header, input logic [31:0] rtl);
    if (header === rtl) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s: header 0x%08x, register map 0x%08x", name, header, rtl);
    end
  endtask

  initial begin
    logic [31:0] taps;
    logic [31:0] mode;
    logic [31:0] step;
    logic [31:0] gear;
    logic [31:0] pstat;
    logic [31:0] cstat;
    logic [31:0] irq;
    logic [31:0] lock_status;
    logic [31:0] afe_state;
    logic [`CEC_AFE_CMD_W-1:0] command;
    logic [31:0] rx_level;

    check("ID", cec_regs_addr(0, 0), 32'(`CEC_REG_ID));
    check("STATUS", cec_regs_addr(1, 0), 32'(`CEC_REG_STATUS));
    check("LOAD", cec_regs_addr(2, 0), 32'(`CEC_REG_LOAD));
    check("BLOCKING", cec_regs_addr(3, 0), 32'(`CEC_REG_BLOCKING));
    check("COMMIT", cec_regs_addr(4, 0), 32'(`CEC_REG_COMMIT));
    check("COMMIT_STATUS", cec_regs_addr(5, 0), 32'(`CEC_REG_COMMIT_STATUS));
    check("IRQ_STATUS", cec_regs_addr(6, 0), 32'(`CEC_REG_IRQ_STATUS));
    check("IRQ_ENABLE", cec_regs_addr(7, 0), 32'(`CEC_REG_IRQ_ENABLE));
    check("IRQ_PORTS_LO", cec_regs_addr(8, 0), 32'(`CEC_REG_IRQ_PORTS_LO));
    check("IRQ_PORTS_HI", cec_regs_addr(9, 0), 32'(`CEC_REG_IRQ_PORTS_HI));
    check("PERF_CYCLES", cec_regs_addr(10, 0), 32'(`CEC_REG_PERF_CYCLES));
    check("PERF_BUSY", cec_regs_addr(11, 0), 32'(`CEC_REG_PERF_BUSY));
    check("PERF_LANES", cec_regs_addr(12, 0), 32'(`CEC_REG_PERF_LANES));
    check("PERF_CLEAR", cec_regs_addr(13, 0), 32'(`CEC_REG_PERF_CLEAR));
    check("ID value", cec_regs_addr(24, 0), `CEC_ID_VALUE);

    for (int port = 0; port < `CEC_NUM_PORTS; port++) begin
      check("PERIOD", cec_regs_addr(14, port), port_reg(port, `CEC_PREG_PERIOD));
      check("TAPS", cec_regs_addr(15, port), port_reg(port, `CEC_PREG_TAPS));
      check("POOL_BASE", cec_regs_addr(16, port), port_reg(port, `CEC_PREG_POOL_BASE));
      check("MODE", cec_regs_addr(17, port), port_reg(port, `CEC_PREG_MODE));
      check("STEP", cec_regs_addr(18, port), port_reg(port, `CEC_PREG_STEP));
      check("GEAR", cec_regs_addr(19, port), port_reg(port, `CEC_PREG_GEAR));
      check("GAIN", cec_regs_addr(20, port), port_reg(port, `CEC_PREG_GAIN));
      check("PORT_STATUS", cec_regs_addr(21, port), port_reg(port, `CEC_PREG_STATUS));
      check("OVERRUNS", cec_regs_addr(22, port), port_reg(port, `CEC_PREG_OVERRUNS));
      check("pool word", cec_regs_addr(23, port), 32'(`CEC_POOL_WIN_BASE) + 32'(4 * 128 * port));
      check("LOOP", cec_regs_addr(25, port), port_reg(port, `CEC_PREG_LOOP));
      check("MON", cec_regs_addr(26, port), port_reg(port, `CEC_PREG_MON));
      check("LIVE_GAIN", cec_regs_addr(27, port), stat_reg(port, `CEC_STAT_LIVE_GAIN));
      check("AFE_GAIN", cec_regs_addr(28, port), stat_reg(port, `CEC_STAT_AFE_GAIN));
      check("PHASE_POS", cec_regs_addr(29, port), stat_reg(port, `CEC_STAT_PHASE_POS));
      check("LOOP_INTEG", cec_regs_addr(30, port), stat_reg(port, `CEC_STAT_LOOP_INTEG));
      check("LOOP_ACC", cec_regs_addr(31, port), stat_reg(port, `CEC_STAT_LOOP_ACC));
      check("MSE", cec_regs_addr(32, port), stat_reg(port, `CEC_STAT_MSE));
      check("RES_POWER", cec_regs_addr(33, port), stat_reg(port, `CEC_STAT_RES_POWER));
      check("EST_POWER", cec_regs_addr(34, port), stat_reg(port, `CEC_STAT_EST_POWER));
      check("CONV", cec_regs_addr(35, port), stat_reg(port, `CEC_STAT_CONV));
      check("status block", cec_regs_addr(36, port), stat_reg(port, 4'd0));
      check("LOCK", cec_regs_addr(37, port), port_reg(port, `CEC_PREG_LOCK));
      check("LOCK_STATUS", cec_regs_addr(38, port), stat_reg(port, `CEC_STAT_LOCK));
      check("AFE_STATE", cec_regs_addr(39, port), stat_reg(port, `CEC_STAT_AFE_STATE));
      check("RX_LEVEL", cec_regs_addr(40, port), stat_reg(port, `CEC_STAT_RX_LEVEL));
    end

    taps = '0;
    taps[`CEC_TAPS_NEC] = 9'd256;
    taps[`CEC_TAPS_NFF] = 6'd48;
    taps[`CEC_TAPS_NFB] = 5'd16;
    check("TAPS fields", cec_regs_field(0), taps);

    mode = '0;
    mode[`CEC_MODEREG_MODE] = `CEC_MODE_DATA;
    mode[`CEC_MODEREG_PAM] = `CEC_PAM_32;
    mode[`CEC_MODEREG_DECIM] = 2'd2;
    mode[`CEC_MODEREG_FREEZE] = 3'b101;
    check("MODE fields", cec_regs_field(1), mode);

    mode = '0;
    mode[`CEC_MODEREG_MODE] = `CEC_MODE_TRAIN;
    mode[`CEC_MODEREG_REF] = 6'd47;
    mode[`CEC_MODEREG_HOLD] = 1'b1;
    check("MODE reference tap", cec_regs_field(13), mode);
    mode = '0;
    mode[`CEC_MODEREG_REF] = 6'd63;
    check("MODE reference tap, edge", cec_regs_field(14), mode);

    step = '0;
    step[`CEC_STEP_EC_START] = 5'd1;
    step[`CEC_STEP_EC_FINAL] = 5'd2;
    step[`CEC_STEP_FF_START] = 5'd3;
    step[`CEC_STEP_FF_FINAL] = 5'd4;
    step[`CEC_STEP_FB_START] = 5'd5;
    step[`CEC_STEP_FB_FINAL] = 5'd6;
    check("STEP fields", cec_regs_field(2), step);

    gear = '0;
    gear[`CEC_GEARREG_INTERVAL] = 16'habcd;
    gear[`CEC_GEARREG_LEAK] = 5'd17;
    check("GEAR fields", cec_regs_field(3), gear);

    pstat = '0;
    pstat[`CEC_PSTAT_PENDING] = 1'b1;
    pstat[`CEC_PSTAT_STOPPING] = 1'b1;
    pstat[`CEC_FLAG_CLIP] = 1'b1;
    check("PORT_STATUS fields", cec_regs_field(4), pstat);

    cstat = '0;
    cstat[`CEC_COMMIT_STATUS_RESULT] = `CEC_COMMIT_REFUSE;
    cstat[`CEC_COMMIT_STATUS_REASON] = `CEC_REASON_CLEARING;
    cstat[`CEC_COMMIT_STATUS_PORT] = 6'd47;
    check("COMMIT_STATUS fields", cec_regs_field(5), cstat);

    irq = '0;
    irq[`CEC_IRQ_COMMIT] = 1'b1;
    irq[`CEC_IRQ_OVERRUN] = 1'b1;
    check("IRQ fields", cec_regs_field(6), irq);

    check("LOOP fields", cec_regs_field(7), loop_word(3, 5, 7, 20, 2, 12, 1'b1, 1'b0, 1'b1));
    check("LOOP fields, edges", cec_regs_field(8), loop_word(31, 0, 31, 0, 15, 0, 1'b0, 1'b1, 1'b0
          ));
    check("MON fields", cec_regs_field(9), mon_word(4, 6, 3, 1000, 17));
    check("MON fields, edges", cec_regs_field(10), mon_word(15, 0, 15, 4095, 0));

    pstat = '0;
    pstat[`CEC_FLAG_CONV] = 1'b1;
    pstat[`CEC_FLAG_FAREND] = 1'b1;
    pstat[`CEC_FLAG_OVERRUN] = 1'b1;
    check("PORT_STATUS flags", cec_regs_field(11), pstat);

    irq = '0;
    irq[`CEC_IRQ_CONV] = 1'b1;
    irq[`CEC_IRQ_COMMIT] = 1'b1;
    irq[`CEC_IRQ_FAREND] = 1'b1;
    check("IRQ fields, convergence", cec_regs_field(12), irq);

    check("LOCK fields", cec_regs_field(15), lock_word(5, -3));
    check("LOCK fields, edges", cec_regs_field(16), lock_word(63, 32767));

    pstat = '0;
    pstat[`CEC_FLAG_LOCK] = 1'b1;
    pstat[`CEC_FLAG_SAT] = 1'b1;
    check("PORT_STATUS lock flag", cec_regs_field(17), pstat);

    irq = '0;
    irq[`CEC_IRQ_LOCK] = 1'b1;
    irq[`CEC_IRQ_COMMIT] = 1'b1;
    check("IRQ fields, lock", cec_regs_field(18), irq);

    lock_status = '0;
    lock_status[`CEC_LOOP_LOCK_EDGE] = 1'b1;
    check("LOCK_STATUS EDGE", cec_regs_field(19), lock_status);
    lock_status = '0;
    lock_status[`CEC_LOOP_LOCK_CLAMP] = 1'b1;
    check("LOCK_STATUS CLAMP", cec_regs_field(20), lock_status);

    // AFE_STATE: n = -3, the even block 9 asks for a later phase and lower gain,
    // the odd block 14 for an earlier phase only
    afe_state = '0;
    afe_state[`CEC_AFE_STATE_N] = -4'sd3;
    afe_state[`CEC_AFE_STATE_PEND_EVEN] = 1'b1;
    afe_state[`CEC_AFE_STATE_PEND_ODD] = 1'b1;
    command = '0;
    command[`CEC_AFE_CMD_PHASE] = `CEC_LOOP_CMD_UP;
    command[`CEC_AFE_CMD_GAIN] = `CEC_LOOP_CMD_DOWN;
    command[`CEC_AFE_CMD_BLOCK] = 4'd9;
    afe_state[`CEC_AFE_STATE_EVEN] = command;
    command = '0;
    command[`CEC_AFE_CMD_PHASE] = `CEC_LOOP_CMD_DOWN;
    command[`CEC_AFE_CMD_BLOCK] = 4'd14;
    afe_state[`CEC_AFE_STATE_ODD] = command;
    check("AFE_STATE N", 32'(cec_regs_decode(0, afe_state)), -32'sd3);
    check("AFE_STATE even pending", 32'(cec_regs_decode(1, afe_state)), 32'd1);
    check("AFE_STATE odd pending", 32'(cec_regs_decode(2, afe_state)), 32'd1);
    check("AFE_STATE even phase", 32'(cec_regs_decode(3, afe_state)), 32'(`CEC_LOOP_CMD_UP));
    check("AFE_STATE even gain", 32'(cec_regs_decode(4, afe_state)), 32'(`CEC_LOOP_CMD_DOWN));
    check("AFE_STATE even block", 32'(cec_regs_decode(5, afe_state)), 32'd9);
    check("AFE_STATE odd phase", 32'(cec_regs_decode(6, afe_state)), 32'(`CEC_LOOP_CMD_DOWN));
    check("AFE_STATE odd gain", 32'(cec_regs_decode(7, afe_state)), 32'(`CEC_LOOP_CMD_NONE));
    check("AFE_STATE odd block", 32'(cec_regs_decode(8, afe_state)), 32'd14);
    afe_state = '0;
    afe_state[`CEC_AFE_STATE_N] = 4'd7;
    afe_state[`CEC_AFE_STATE_PEND_ODD] = 1'b1;
    check("AFE_STATE N, top", 32'(cec_regs_decode(0, afe_state)), 32'd7);
    check("AFE_STATE even pending, clear", 32'(cec_regs_decode(1, afe_state)), 32'd0);
    check("AFE_STATE odd pending, alone", 32'(cec_regs_decode(2, afe_state)), 32'd1);
    check("command code none", 32'(cec_regs_decode(13, 0)), 32'(`CEC_LOOP_CMD_NONE));
    check("command code up", 32'(cec_regs_decode(14, 0)), 32'(`CEC_LOOP_CMD_UP));
    check("command code down", 32'(cec_regs_decode(15, 0)), 32'(`CEC_LOOP_CMD_DOWN));

    // RX_LEVEL: PEAK 9, MEAN 72, five blocks into the next group
    rx_level = '0;
    rx_level[`CEC_RX_LEVEL_PEAK] = 4'd9;
    rx_level[`CEC_RX_LEVEL_MEAN] = 8'd72;
    rx_level[`CEC_RX_LEVEL_COUNT] = 4'd5;
    rx_level[`CEC_RX_LEVEL_VALID] = 1'b1;
    check("RX_LEVEL PEAK", 32'(cec_regs_decode(9, rx_level)), 32'd9);
    check("RX_LEVEL MEAN", 32'(cec_regs_decode(10, rx_level)), 32'd72);
    check("RX_LEVEL COUNT", 32'(cec_regs_decode(11, rx_level)), 32'd5);
    check("RX_LEVEL VALID", 32'(cec_regs_decode(12, rx_level)), 32'd1);
    rx_level = '0;
    rx_level[`CEC_RX_LEVEL_MEAN] = 8'd240;
    rx_level[`CEC_RX_LEVEL_COUNT] = 4'd15;
    check("RX_LEVEL MEAN, top", 32'(cec_regs_decode(10, rx_level)), 32'd240);
    check("RX_LEVEL COUNT, top", 32'(cec_regs_decode(11, rx_level)), 32'd15);
    check("RX_LEVEL VALID, clear", 32'(cec_regs_decode(12, rx_level)), 32'd0);
    check("RX_LEVEL group", 32'(cec_regs_decode(16, 0)), 32'(`CEC_RX_LEVEL_BLOCKS));

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "register header does not match the register map");
    $finish;
  end

endmodule
