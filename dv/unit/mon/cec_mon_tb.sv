// Unit testbench of the monitors against a reference written from the
// Monitors section of the datapath document
`include "cec_defs.vh"

module cec_mon_tb;

  localparam int NP = `CEC_NUM_PORTS;
  localparam int SYMS = `CEC_SYMS;
  localparam int Z_W = `CEC_Z_W;
  localparam int EG_W = `CEC_GERR_W;
  localparam int ST_W = `CEC_MON_ST_W;
  localparam int FE_LAT = `CEC_FE_LAT;
  localparam int WR_LAT = `CEC_MON_WR_LAT;
  localparam int ROUNDS = 6000;
  localparam int ROUND_LEN = 16;
  localparam int FIRST_ROUND = 100;
  localparam int TEST_PORTS = 10;
  localparam int HORIZON = FIRST_ROUND + ROUNDS * ROUND_LEN + 200;

  // Event offsets within a round: two slots, their z bundles and exits, and
  // a state read request that the scheduler refuses
  localparam int Z_DELAY = 17;
  localparam int EXIT_DELAY = 43;
  localparam int SECOND_SLOT = 8;
  localparam int SECOND_EXIT = 52;
  localparam int HIST_SLOT = 4;
  localparam int REFUSED_REQUEST = 11;

  logic                       clk = 1'b0;
  logic                       rst;
  logic                       slot_valid;
  logic [    `CEC_DESC_W-1:0] slot_desc;
  logic                       slot_rd_valid;
  logic [    `CEC_PORT_W-1:0] slot_rd_port;
  logic                       z_valid;
  logic                       z_phase;
  logic [       SYMS*Z_W-1:0] z_values;
  logic [       SYMS*Z_W-1:0] z_est;
  logic                       fbw_valid;
  logic [    `CEC_PORT_W-1:0] fbw_port;
  logic [      SYMS*EG_W-1:0] fbw_err;
  logic                       stat_rd_valid;
  logic [    `CEC_PORT_W-1:0] stat_rd_port;
  logic [                3:0] stat_rd_word;
  logic                       fe_valid;
  logic                       fe_phase;
  logic                       fe_mark;
  logic                       farend_valid;
  logic [    `CEC_PORT_W-1:0] farend_port;
  logic                       conv_valid;
  logic [    `CEC_PORT_W-1:0] conv_port;
  logic                       stat_rd_ack;
  logic [`CEC_APB_DATA_W-1:0] stat_rd_data;

  always #5 clk = !clk;

  cec_mon u_dut (
      .clk          (clk),
      .rst          (rst),
      .slot_valid   (slot_valid),
      .slot_desc    (slot_desc),
      .slot_rd_valid(slot_rd_valid),
      .slot_rd_port (slot_rd_port),
      .z_valid      (z_valid),
      .z_phase      (z_phase),
      .z_values     (z_values),
      .z_est        (z_est),
      .fbw_valid    (fbw_valid),
      .fbw_port     (fbw_port),
      .fbw_err      (fbw_err),
      .stat_rd_valid(stat_rd_valid),
      .stat_rd_port (stat_rd_port),
      .stat_rd_word (stat_rd_word),
      .fe_valid     (fe_valid),
      .fe_phase     (fe_phase),
      .fe_mark      (fe_mark),
      .farend_valid (farend_valid),
      .farend_port  (farend_port),
      .conv_valid   (conv_valid),
      .conv_port    (conv_port),
      .stat_rd_ack  (stat_rd_ack),
      .stat_rd_data (stat_rd_data)
  );

  // Reference state of one port, as the specification defines it
  typedef struct {
    longint unsigned mse;
    longint unsigned res;
    longint unsigned est;
    int count;
    bit seeded;
    bit below;
    int conv;
  } state_t;

  typedef struct {
    int port;
    bit phase;
    bit train;
    bit data;
    bit clip;
    int mse_avg;
    int res_avg;
    int fe_ratio;
    int conv_blocks;
    int conv_exp;
    state_t state;
    bit mark;
  } block_t;

  state_t ref_state[NP];
  bit ref_valid[NP];
  int busy_until[NP];
  bit farend_on[NP];
  bit port_train[NP];
  int port_mon_mse[NP];
  int port_mon_res[NP];
  int port_mon_ratio[NP];
  int port_mon_blocks[NP];
  int port_mon_exp[NP];
  int port_error_scale[NP];

  // Pending work, keyed by cycle
  block_t z_due[int];
  block_t exit_due[int];
  block_t write_due[int];
  bit fe_due[int];
  bit fe_mark_due[int];
  int fe_port_due[int];
  logic [31:0] answer_due[int];
  int reads_due[int];
  bit [3:0] read_word_due[int];
  bit read_late_due[int];

  int checks;
  int errors;
  int marks_seen;
  int conv_seen;
  int restarts;
  int answers;
  int cycle;
  int stat_busy_until;
  int refused;
  int met_writes;
  int met_late;

  task automatic fail(input string text);
    errors++;
    if (errors < 20) $display("ERROR cycle %0d: %s", cycle, text);
  endtask

  function automatic longint unsigned block_power(input longint unsigned sum);
    longint unsigned value = sum >> `CEC_MON_POWER_SHIFT;
    return (value > 64'hffff_ffff) ? 64'hffff_ffff : value;
  endfunction

  function automatic longint unsigned average(input bit seed, input longint unsigned value,
                                              input longint unsigned avg, input int shift);
    longint diff;
    if (seed) return value << 16;
    diff = longint'(value << 16) - longint'(avg);
    return longint'(avg) + (diff >>> shift);
  endfunction

  function automatic logic [ST_W-1:0] pack(input state_t s);
    logic [ST_W-1:0] word = '0;
    word[`CEC_MON_ST_MSE] = s.mse[47:0];
    word[`CEC_MON_ST_RES] = s.res[47:0];
    word[`CEC_MON_ST_EST] = s.est[47:0];
    word[`CEC_MON_ST_COUNT] = s.count[4:0];
    word[`CEC_MON_ST_SEEDED] = s.seeded;
    word[`CEC_MON_ST_BELOW] = s.below;
    word[`CEC_MON_ST_CONV] = s.conv[11:0];
    return word;
  endfunction

  function automatic logic [31:0] status_word(input int port, input bit [3:0] word);
    state_t s;
    if (!ref_valid[port]) return 32'd0;
    s = ref_state[port];
    case (word)
      `CEC_MON_WORD_MSE: return s.mse[47:16];
      `CEC_MON_WORD_RES: return s.res[47:16];
      `CEC_MON_WORD_EST: return s.est[47:16];
      `CEC_MON_WORD_CONV: return {4'd0, s.conv[11:0], 15'd0, s.below};
      default: return 32'd0;
    endcase
  endfunction

  // A signed value of about 2^scale
  function automatic longint random_value(input int scale, input int width);
    longint limit = longint'(1) << (width - 1);
    longint value;
    if (scale >= width - 1) begin
      case ($urandom_range(
          3
      ))
        0: return -limit;
        1: return limit - 1;
        default: scale = width - 2;
      endcase
    end
    value = longint'($urandom_range((1 << scale) - 1));
    if ($urandom_range(1)) value = -value;
    return value;
  endfunction

  function automatic longint isqrt(input longint value);
    longint root = longint'($floor($sqrt(real'(value))));
    while (root * root > value) root--;
    while ((root + 1) * (root + 1) <= value) root++;
    return root;
  endfunction

  function automatic int free_port(input int now);
    int candidates[$];
    for (int p = 0; p < TEST_PORTS; p++) if (busy_until[p] < now) candidates.push_back(p);
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  task automatic new_config(input int port);
    port_train[port] = $urandom_range(3) != 0;
    port_mon_mse[port] = $urandom_range(6);
    port_mon_res[port] = $urandom_range(6);
    port_mon_ratio[port] = $urandom_range(4);
    port_mon_blocks[port] = ($urandom_range(3) == 0) ? 0 : $urandom_range(1, 12);
    port_mon_exp[port] = $urandom_range(15, 19);
    port_error_scale[port] = $urandom_range(11, 13);
  endtask

  // Restart at a job's issue, as FILL = 0 or CFG_FIRST does. It takes effect
  // after the status reads of the cycle, which still see the old state.
  int restart_due[$];

  task automatic restart(input int port);
    restart_due.push_back(port);
    restarts++;
  endtask

  task automatic issue(input int port, input bit phase, input bit hist_only, input bit restart_job);
    block_t b;
    logic [`CEC_MONREG_W-1:0] mon = '0;
    slot_valid = 1'b1;
    slot_desc = '0;
    slot_desc[`CEC_DESC_PORT] = port[5:0];
    slot_desc[`CEC_DESC_PHASE] = phase;
    slot_desc[`CEC_DESC_HIST_ONLY] = hist_only;
    if (restart_job) begin
      if ($urandom_range(1)) slot_desc[`CEC_DESC_FILL] = 6'd0;
      else begin
        slot_desc[`CEC_DESC_FILL] = 6'd20;
        slot_desc[`CEC_DESC_CFG_FIRST] = 1'b1;
      end
    end else begin
      slot_desc[`CEC_DESC_FILL] = 6'd33;
    end
    slot_desc[`CEC_CFG_MODE] = port_train[port] ? `CEC_MODE_TRAIN : `CEC_MODE_DATA;
    b.clip = ($urandom_range(29) == 0);
    slot_desc[`CEC_DESC_CLIP] = b.clip;
    mon[`CEC_MONREG_MSE_AVG] = port_mon_mse[port][3:0];
    mon[`CEC_MONREG_RES_AVG] = port_mon_res[port][3:0];
    mon[`CEC_MONREG_FE_RATIO] = port_mon_ratio[port][3:0];
    mon[`CEC_MONREG_CONV_BLOCKS] = port_mon_blocks[port][11:0];
    mon[`CEC_MONREG_CONV_EXP] = port_mon_exp[port][4:0];
    slot_desc[`CEC_CFG_MON] = mon;
    if (restart_job) restart(port);
    if (hist_only) return;
    b.port = port;
    b.phase = phase;
    b.train = port_train[port];
    b.data = !port_train[port];
    b.mse_avg = port_mon_mse[port];
    b.res_avg = port_mon_res[port];
    b.fe_ratio = port_mon_ratio[port];
    b.conv_blocks = port_mon_blocks[port];
    b.conv_exp = port_mon_exp[port];
    b.state = (ref_valid[port] && !restart_job) ? ref_state[port] : '{default: 0};
    b.mark = 1'b0;
    z_due[cycle+Z_DELAY] = b;
  endtask

  // Training part of a block at its z bundle
  task automatic z_bundle(input block_t b, input int exit_cycle);
    longint unsigned res_sum = 0;
    longint unsigned est_sum = 0;
    longint unsigned r;
    longint unsigned e;
    int scale = farend_on[b.port] ? 20 : $urandom_range(10, 12);
    bit armed = b.train && !b.clip && b.fe_ratio != 0 && b.state.count == 16;
    longint threshold = longint'(b.state.res >> 16) << b.fe_ratio;
    bit boundary = armed && ($urandom_range(3) == 0) && (threshold < 64'hffff_fffe);
    longint left = (threshold + longint'($urandom_range(1))) * 512 + 256;
    z_valid = 1'b1;
    z_phase = b.phase;
    for (int s = 0; s < SYMS; s++) begin
      longint zv = random_value($urandom_range(3) == 0 ? $urandom_range(23) : scale, Z_W);
      longint ev = random_value($urandom_range(3) == 0 ? $urandom_range(23) : 18, Z_W);
      // Boundary blocks put R at the threshold or one above it
      if (boundary) begin
        zv = isqrt(left);
        left -= zv * zv;
        if ($urandom_range(1)) zv = -zv;
      end
      z_values[s*Z_W+:Z_W] = zv[Z_W-1:0];
      z_est[s*Z_W+:Z_W] = ev[Z_W-1:0];
      res_sum += longint'(zv * zv);
      est_sum += longint'(ev * ev);
    end
    r = block_power(res_sum);
    e = block_power(est_sum);
    b.mark = armed && (r > ((b.state.res >> 16) << b.fe_ratio));
    if (b.train && !b.clip && !b.mark) begin
      b.state.res = average(b.state.count == 0, r, b.state.res, b.res_avg);
      b.state.est = average(b.state.count == 0, e, b.state.est, b.res_avg);
      if (b.state.count < 16) b.state.count++;
    end
    fe_due[cycle+FE_LAT] = 1'b1;
    fe_mark_due[cycle+FE_LAT] = b.mark;
    fe_port_due[cycle+FE_LAT] = b.port;
    exit_due[exit_cycle] = b;
  endtask

  // Error part of a block at its exit
  task automatic block_exit(input block_t b);
    longint unsigned sum = 0;
    longint unsigned m;
    bit below;
    fbw_valid = 1'b1;
    fbw_port  = b.port[5:0];
    for (int s = 0; s < SYMS; s++) begin
      longint ev = random_value(
          $urandom_range(7) == 0 ? $urandom_range(19) : port_error_scale[b.port], EG_W
      );
      fbw_err[s*EG_W+:EG_W] = ev[EG_W-1:0];
      sum += longint'(ev * ev);
    end
    m = block_power(sum);
    b.mark = 1'b0;
    if (b.data && !b.clip) begin
      b.state.mse = average(!b.state.seeded, m, b.state.mse, b.mse_avg);
      b.state.seeded = 1'b1;
      below = (b.state.mse >> 16) < (longint'(1) << b.conv_exp);
      if (below && b.state.conv + 1 == b.conv_blocks) b.mark = 1'b1;
      b.state.below = below;
      b.state.conv  = !below ? 0 : (b.state.conv == 4095) ? 4095 : b.state.conv + 1;
    end
    write_due[cycle+WR_LAT] = b;
  endtask

  // Outputs of the current cycle against the reference
  task automatic check_outputs();
    bit fe_expect = fe_due.exists(cycle);
    bit conv_expect = write_due.exists(cycle) && write_due[cycle].mark;
    checks++;
    if (fe_valid !== fe_expect) fail($sformatf("fe_valid %b, want %b", fe_valid, fe_expect));
    if (fe_expect) begin
      if (fe_mark !== fe_mark_due[cycle])
        fail($sformatf("fe_mark %b, want %b", fe_mark, fe_mark_due[cycle]));
      if (farend_valid !== fe_mark_due[cycle]) fail("farend_valid differs from the mark");
      if (fe_mark_due[cycle] && farend_port !== fe_port_due[cycle][5:0]) fail("farend_port");
      if (fe_mark_due[cycle]) marks_seen++;
    end else if (farend_valid !== 1'b0) begin
      fail("farend_valid without a mark");
    end
    if (conv_valid !== conv_expect)
      fail($sformatf("conv_valid %b, want %b", conv_valid, conv_expect));
    if (conv_expect) begin
      conv_seen++;
      if (conv_port !== write_due[cycle].port[5:0]) fail("conv_port");
    end
    if (write_due.exists(cycle)) begin
      if (u_dut.u_state.wr_valid !== 1'b1 || u_dut.wr_port !== write_due[cycle].port[5:0]) begin
        fail("block-end write missing");
      end else if (u_dut.u_state.wr_state !== pack(write_due[cycle].state)) begin
        fail($sformatf(
             "port %0d state %h, want %h",
             write_due[cycle].port,
             u_dut.u_state.wr_state,
             pack(
                 write_due[cycle].state
             )
             ));
      end
    end
    if (stat_rd_ack !== answer_due.exists(cycle)) fail("stat_rd_ack");
    if (answer_due.exists(cycle)) begin
      answers++;
      if (stat_rd_data !== answer_due[cycle]) begin
        fail($sformatf("status %h, want %h", stat_rd_data, answer_due[cycle]));
      end
      answer_due.delete(cycle);
    end
  endtask

  initial begin
    int round;
    int seed;
    int offset;
    int port;
    bit again;
    int read_cycle;
    int next_round;
    int next_offset;
    int picked;
    bit picked_again;
    block_t b;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int p = 0; p < NP; p++) begin
      new_config(p);
      ref_valid[p]  = 1'b0;
      ref_state[p]  = '{default: 0};
      busy_until[p] = -1;
      farend_on[p]  = 1'b0;
    end
    rst = 1'b1;
    slot_valid = 1'b0;
    slot_desc = '0;
    slot_rd_valid = 1'b0;
    slot_rd_port = '0;
    picked = -1;
    picked_again = 1'b0;
    refused = 0;
    z_valid = 1'b0;
    z_phase = 1'b0;
    z_values = '0;
    z_est = '0;
    fbw_valid = 1'b0;
    fbw_port = '0;
    fbw_err = '0;
    stat_rd_valid = 1'b0;
    stat_rd_port = '0;
    stat_rd_word = '0;
    stat_busy_until = 0;
    repeat (4) @(posedge clk);
    #1 rst = 1'b0;

    for (cycle = 0; cycle < HORIZON; cycle++) begin
      @(posedge clk);
      #1;
      check_outputs();
      fe_due.delete(cycle);

      slot_valid = 1'b0;
      slot_rd_valid = 1'b0;
      z_valid = 1'b0;
      fbw_valid = 1'b0;
      stat_rd_valid = 1'b0;

      // Slots of this round, each picked a cycle ahead with its state read
      // request, as the scheduler does
      round = (cycle - FIRST_ROUND) / ROUND_LEN;
      if (cycle >= FIRST_ROUND && round < ROUNDS) begin
        offset = (cycle - FIRST_ROUND) % ROUND_LEN;
        if (offset == 0 || offset == SECOND_SLOT) begin
          if (picked >= 0) begin
            port = picked;
            if (picked_again) new_config(port);
            if ($urandom_range(40) == 0) farend_on[port] = !farend_on[port];
            issue(port, offset == SECOND_SLOT, 1'b0, picked_again);
            busy_until[port] = cycle + (offset == 0 ? EXIT_DELAY : SECOND_EXIT - SECOND_SLOT) + WR_LAT;
          end
        end else if (offset == HIST_SLOT && $urandom_range(20) == 0) begin
          port = free_port(cycle);
          if (port >= 0) begin
            again = $urandom_range(1);
            if (again) new_config(port);
            issue(port, 1'b0, 1'b1, again);
          end
        end else if (offset == REFUSED_REQUEST && $urandom_range(7) == 0) begin
          slot_rd_valid = 1'b1;
          slot_rd_port  = $urandom_range(NP - 1);
          refused++;
        end
      end
      picked = -1;
      next_round = (cycle + 1 - FIRST_ROUND) / ROUND_LEN;
      next_offset = (cycle + 1 - FIRST_ROUND) % ROUND_LEN;
      if (cycle + 1 >= FIRST_ROUND && next_round < ROUNDS &&
          (next_offset == 0 || next_offset == SECOND_SLOT)) begin
        picked = free_port(cycle + 1);
        picked_again = ($urandom_range(150) == 0);
        if (picked >= 0) begin
          slot_rd_valid = 1'b1;
          slot_rd_port  = picked[5:0];
        end
      end

      // z bundles and exits
      if (z_due.exists(cycle)) begin
        b = z_due[cycle];
        z_bundle(b, cycle + (b.phase ? SECOND_EXIT - SECOND_SLOT - Z_DELAY : EXIT_DELAY - Z_DELAY));
        z_due.delete(cycle);
      end
      if (exit_due.exists(cycle)) begin
        block_exit(exit_due[cycle]);
        exit_due.delete(cycle);
      end

      // Status reads: the RAM is read next cycle, or a cycle later behind the
      // scheduler's request, and answered two cycles after the read. A quarter
      // of the reads that can are aimed at the port whose block-end write
      // comes in their read cycle.
      read_cycle = slot_rd_valid ? cycle + 2 : cycle + 1;
      if (cycle > stat_busy_until && write_due.exists(read_cycle) && $urandom_range(3) == 0) begin
        stat_rd_valid = 1'b1;
        stat_rd_port  = write_due[read_cycle].port[5:0];
        stat_rd_word  = 4'($urandom_range(`CEC_MON_WORD_MSE, `CEC_MON_WORD_CONV));
      end else if (cycle > stat_busy_until && $urandom_range(5) == 0) begin
        stat_rd_valid = 1'b1;
        stat_rd_port  = $urandom_range(TEST_PORTS);
        stat_rd_word  = $urandom_range(15);
      end
      if (stat_rd_valid && stat_rd_word inside {`CEC_MON_WORD_MSE, `CEC_MON_WORD_RES,
                                                `CEC_MON_WORD_EST, `CEC_MON_WORD_CONV}) begin
        reads_due[read_cycle] = stat_rd_port;
        read_word_due[read_cycle] = stat_rd_word;
        read_late_due[read_cycle] = slot_rd_valid;
        stat_busy_until = read_cycle + 2;
      end

      // A read that meets the port's block-end write returns the state after
      // the block, or zero when the port restarts in the same cycle
      if (reads_due.exists(cycle)) begin
        if (write_due.exists(cycle) && write_due[cycle].port == reads_due[cycle]) begin
          met_writes++;
          if (read_late_due[cycle]) met_late++;
          ref_state[reads_due[cycle]] = write_due[cycle].state;
          ref_valid[reads_due[cycle]] = !(reads_due[cycle] inside {restart_due});
        end
        answer_due[cycle+2] = status_word(reads_due[cycle], read_word_due[cycle]);
        reads_due.delete(cycle);
        read_late_due.delete(cycle);
      end

      // Block-end writes land at the end of this cycle, and a restart in
      // the same cycle wins
      if (write_due.exists(cycle)) begin
        ref_state[write_due[cycle].port] = write_due[cycle].state;
        ref_valid[write_due[cycle].port] = 1'b1;
        write_due.delete(cycle);
      end
      while (restart_due.size() != 0) begin
        port = restart_due.pop_front();
        ref_valid[port] = 1'b0;
        ref_state[port] = '{default: 0};
      end
    end

    $display("checks %0d, answers %0d, far-end marks %0d, convergence events %0d, restarts %0d",
             checks, answers, marks_seen, conv_seen, restarts);
    $display("refused state read requests %0d", refused);
    $display("status reads that met the block-end write %0d, %0d of them behind a request",
             met_writes, met_late);
    if (errors != 0 || marks_seen == 0 || conv_seen == 0 || answers == 0 || refused == 0 ||
        met_writes == 0 || met_late == 0) begin
      $fatal(1, "FAIL mon seed %0d: %0d errors", seed, errors);
    end
    $display("PASS mon seed %0d", seed);
    $finish;
  end

endmodule
