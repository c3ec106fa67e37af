// Unit testbench of the slot scheduler
`include "cec_defs.vh"

module cec_sched_tb;

  localparam int NP = `CEC_NUM_PORTS;
  localparam int FRAME = 48;
  localparam int RDY_LAT = `CEC_AFE_RDY_LAT;
  localparam int DONE_EXTRA = 35;
  localparam int HIST_DONE_LAT = 6;
  localparam int PICK_LEAD = `CEC_PICK_LEAD;
  localparam int BLOCK_LEAD = `CEC_BLOCK_LEAD;
  localparam int GAP_TIMEOUT = `CEC_GAP_TIMEOUT;
  localparam longint WATCHDOG_CYCLES = 64'd6_000_000;
  localparam longint LOAD_LIMIT = 58982;
  localparam longint LOAD_ONE = 65536;
  localparam longint GAP_RESERVE = 256;

  // Latest cycle, relative to a block's ready event, at which an idle engine
  // must have started it: two cycles into the queue, the pick lead, and one
  // cycle of even alignment.
  localparam int START_BOUND = 2 + PICK_LEAD + 2;
  localparam int PUSH_POP_PORT = 6;

  // DUT
  logic                        clk = 1'b0;
  logic                        rst;
  logic                        rdy_valid;
  logic [     `CEC_PORT_W-1:0] rdy_port;
  logic [      `CEC_BUF_W-1:0] rdy_buf;
  logic                        rdy_gen;
  logic                        rdy_clip;
  logic [  `CEC_NUM_PORTS-1:0] port_run;
  logic                        stop_valid;
  logic [     `CEC_PORT_W-1:0] stop_port;
  logic [      `CEC_CFG_W-1:0] cfg_rd_data;
  logic [   `CEC_PERIOD_W-1:0] per_rd_data;
  logic                        fbs_done_valid;
  logic [     `CEC_PORT_W-1:0] fbs_done_port;
  logic                        credit_ok;
  logic                        gap_req;
  logic                        chg_valid;
  logic [     `CEC_PORT_W-1:0] chg_port;
  logic [   `CEC_PERIOD_W-1:0] chg_period;
  logic [     `CEC_PORT_W-1:0] cfg_rd_port;
  logic                        cfg_rd_gen;
  logic [     `CEC_PORT_W-1:0] per_rd_port;
  logic                        per_rd_gen;
  logic                        slot_valid;
  logic [     `CEC_DESC_W-1:0] slot_desc;
  logic                        slot_busy;
  logic [       `CEC_TS_W-1:0] now;
  logic                        issue_valid;
  logic [     `CEC_PORT_W-1:0] issue_port;
  logic                        issue_gen;
  logic                        overrun_valid;
  logic [     `CEC_PORT_W-1:0] overrun_port;
  logic [  `CEC_NUM_PORTS-1:0] port_active;
  logic                        credit_take;
  logic                        gap_ack;
  logic                        slot_rd_valid;
  logic [     `CEC_PORT_W-1:0] slot_rd_port;

  // Output unit
  logic                        beat_valid;
  logic [     `CEC_BEAT_W-1:0] beat_data;
  logic                        m_axis_tready;
  logic                        m_axis_tvalid;
  logic [`CEC_AXIS_DATA_W-1:0] m_axis_tdata;
  logic [     `CEC_PORT_W-1:0] m_axis_tdest;
  logic                        m_axis_tlast;
  logic [`CEC_AXIS_USER_W-1:0] m_axis_tuser;
  logic                        fb_sat_valid;
  logic [     `CEC_PORT_W-1:0] fb_sat_port;
  logic                        adapt_sat_valid;
  logic [     `CEC_PORT_W-1:0] adapt_sat_port;
  logic                        loop_flag_valid;
  logic [     `CEC_PORT_W-1:0] loop_flag_port;
  logic                        loop_flag_lock;
  logic                        loop_flag_sat;
  logic                        flag_clr_valid;
  logic [     `CEC_PORT_W-1:0] flag_clr_port;
  logic [     `CEC_FLAG_W-1:0] flag_clr_mask;
  logic                        ovr_clr_valid;
  logic [     `CEC_PORT_W-1:0] ovr_clr_port;
  logic [     `CEC_PORT_W-1:0] mon_port;
  logic                        out_credit_ok;
  logic [  NP*`CEC_FLAG_W-1:0] port_flags;
  logic [                15:0] mon_overruns;

  always #5 clk = !clk;

  cec_out_mon u_out (
      .clk            (clk),
      .rst            (rst),
      .beat_valid     (beat_valid),
      .beat_data      (beat_data),
      .credit_take    (credit_take),
      .m_axis_tready  (m_axis_tready),
      .overrun_valid  (overrun_valid),
      .overrun_port   (overrun_port),
      .fb_sat_valid   (fb_sat_valid),
      .fb_sat_port    (fb_sat_port),
      .adapt_sat_valid(adapt_sat_valid),
      .adapt_sat_port (adapt_sat_port),
      .afe_sat_valid  (1'b0),
      .afe_sat_port   ('0),
      .farend_valid   (1'b0),
      .farend_port    ('0),
      .conv_valid     (1'b0),
      .conv_port      ('0),
      .loop_flag_valid(loop_flag_valid),
      .loop_flag_port (loop_flag_port),
      .loop_flag_lock (loop_flag_lock),
      .loop_flag_sat  (loop_flag_sat),
      .slot_valid     (slot_valid),
      .slot_desc      (slot_desc),
      .flag_clr_valid (flag_clr_valid),
      .flag_clr_port  (flag_clr_port),
      .flag_clr_mask  (flag_clr_mask),
      .ovr_clr_valid  (ovr_clr_valid),
      .ovr_clr_port   (ovr_clr_port),
      .mon_port       (mon_port),
      .credit_ok      (out_credit_ok),
      .m_axis_tvalid  (m_axis_tvalid),
      .m_axis_tdata   (m_axis_tdata),
      .m_axis_tdest   (m_axis_tdest),
      .m_axis_tlast   (m_axis_tlast),
      .m_axis_tuser   (m_axis_tuser),
      .port_flags     (port_flags),
      .mon_overruns   (mon_overruns)
  );

  cec_sched u_dut (
      .clk           (clk),
      .rst           (rst),
      .rdy_valid     (rdy_valid),
      .rdy_port      (rdy_port),
      .rdy_buf       (rdy_buf),
      .rdy_gen       (rdy_gen),
      .rdy_clip      (rdy_clip),
      .port_run      (port_run),
      .stop_valid    (stop_valid),
      .stop_port     (stop_port),
      .cfg_rd_data   (cfg_rd_data),
      .per_rd_data   (per_rd_data),
      .chg_valid     (chg_valid),
      .chg_port      (chg_port),
      .chg_period    (chg_period),
      .fbs_done_valid(fbs_done_valid),
      .fbs_done_port (fbs_done_port),
      .credit_ok     (credit_ok),
      .gap_req       (gap_req),
      .cfg_rd_port   (cfg_rd_port),
      .cfg_rd_gen    (cfg_rd_gen),
      .per_rd_port   (per_rd_port),
      .per_rd_gen    (per_rd_gen),
      .slot_valid    (slot_valid),
      .slot_desc     (slot_desc),
      .slot_busy     (slot_busy),
      .now           (now),
      .issue_valid   (issue_valid),
      .issue_port    (issue_port),
      .issue_gen     (issue_gen),
      .overrun_valid (overrun_valid),
      .overrun_port  (overrun_port),
      .port_active   (port_active),
      .credit_take   (credit_take),
      .gap_ack       (gap_ack),
      .slot_rd_valid (slot_rd_valid),
      .slot_rd_port  (slot_rd_port)
  );

  // Model state
  typedef struct {
    int     number;
    int     buffer;
    bit     gen;
    bit     clip;
    longint ready;
    longint deadline;
    longint moved_at;
    longint prior_deadline;
    longint prior_moved_at;
    longint oldest_deadline;
  } block_t;

  block_t                   waiting            [NP]      [$];
  bit                       enabled            [NP];
  int                       period             [NP];
  int                       slot_len           [NP]      [2];
  int                       gear_interval      [NP];
  int                       gen_run            [NP];
  int                       change_block       [NP];
  int                       change_period      [NP];
  bit                       cap_pending        [NP];
  int                       cap_head           [NP];
  longint                   cap_deadline       [NP];
  logic   [ `CEC_CFG_W-1:0] cfg_word           [NP]      [2];
  longint                   next_symbol16      [NP];
  int                       symbols            [NP];
  int                       blocks             [NP];
  bit                       cool               [NP];
  longint                   free_since         [NP];
  int                       done_at            [longint];
  longint                   beat_at            [ $];
  logic   [`CEC_BEAT_W-1:0] beat_plan          [ $];
  logic   [`CEC_BEAT_W-1:0] beat_expect        [ $];
  logic   [`CEC_FLAG_W-1:0] flags_model        [NP];
  int                       overruns_model     [NP];
  logic   [           15:0] mon_expect;
  bit                       mon_expect_valid;
  bit                       credit_from_out;
  int                       ready_percent;
  longint                   sink_stall_from;
  longint                   sink_stall_to;
  longint                   stat_beats;
  int                       ready_at           [longint];
  block_t                   ready_block        [longint];

  // Accepted changes as control signals them, and the pulls they start
  int                       charge_old         [NP];
  int                       charge_new         [NP];
  longint                   charge_from        [NP];
  int                       charge_lag;
  int                       rate_next          [NP];
  int                       chg_request_port;
  int                       chg_request_period;
  bit                       pull_armed;
  int                       pull_port;
  longint                   pull_deadline;
  bit                       pull_fired;
  int                       pull_fired_port;
  longint                   pull_fired_deadline;
  longint                   pull_fired_at;
  bit                       rdy_last_taken;
  int                       rdy_last_port;
  logic   [`CEC_PERIOD_W-1:0] per_answer;

  // Slots of a directed case, for its own expectations
  typedef struct {
    int     port;
    int     number;
    bit     hist;
    longint at;
  } slot_t;

  slot_t                    slot_log           [ $];

  longint                   cycle;
  longint                   job_until;
  longint                   last_stop;
  longint                   must_drop;
  longint                   issued_after_stall;
  longint                   resume_from;
  longint                   last_gap;
  longint                   gap_wait_start;
  longint                   credit_high_since;
  bit                       expect_phase;
  int                       clip_percent;
  bit                       credit_mode;
  longint                   credit_low_from    [ $];
  longint                   credit_low_to      [ $];
  bit                       gap_mode;
  bit                       allow_miss;
  bit                       symbols_on;
  int                       stop_request;
  logic   [`CEC_PORT_W-1:0] cfg_port_last;
  logic                     cfg_gen_last;
  logic   [`CEC_PORT_W-1:0] cfg_port_older;
  logic                     cfg_gen_older;
  logic   [`CEC_PORT_W-1:0] per_port_last;
  logic                     per_gen_last;

  // Results
  int                       errors;
  int                       tests_passed;
  int                       tests_failed;
  longint                   stat_issued;
  longint                   stat_dropped;
  longint                   stat_discarded;
  longint                   stat_ready;
  longint                   stat_gaps;
  longint                   stat_ties;
  longint                   min_slack;
  longint                   total_cycles;
  longint                   trace_from;
  longint                   trace_to;
  longint                   push_pop_one;
  longint                   stat_capped;
  longint                   stat_pulls;
  longint                   stat_pulled;
  longint                   random_pulled;
  longint                   random_increases;

  task automatic fail(input string message);
    errors++;
    if (errors <= 30) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endtask

  // Admission rule of the interface specification, computed here on its own
  function automatic longint port_load(input int len, input int per);
    return (longint'(len) * 131072 + per - 1) / per;
  endfunction

  function automatic bit admitted(output longint load, output longint blocking);
    int len_max = 0;
    int per_min = 1 << 30;
    load = 0;
    for (int p = 0; p < NP; p++) begin
      if (enabled[p]) begin
        int len = (slot_len[p][0] > slot_len[p][1]) ? slot_len[p][0] : slot_len[p][1];
        int per = (charge_new[p] != 0 && charge_new[p] < period[p]) ? charge_new[p] : period[p];
        load += port_load(len, per);
        if (len > len_max) len_max = len;
        if (per < per_min) per_min = per;
      end
    end
    blocking = (len_max == 0) ? 0 : port_load(len_max + BLOCK_LEAD, per_min);
    return (load <= LOAD_LIMIT) && (load + blocking + GAP_RESERVE <= LOAD_ONE);
  endfunction

  // Credit held low over the whole span [from, to)
  function automatic bit in_credit_window(input longint from, input longint to);
    for (int i = 0; i < credit_low_from.size(); i++) begin
      if (from >= credit_low_from[i] && to <= credit_low_to[i]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit block_gen(input int p, input int number);
    if (change_block[p] >= 0) return number >= change_block[p];
    if (gen_run[p] == 0) return 1'b0;
    return ((number / gen_run[p]) % 2) == 1;
  endfunction

  function automatic int gear_expected(input int p, input int number);
    int offset;
    if (gear_interval[p] == 0) return 0;
    offset = number / gear_interval[p];
    return (offset > 31) ? 31 : offset;
  endfunction

  // PERIOD of a block, from the configuration word of its generation
  function automatic int block_period(input int p, input bit gen);
    return int'(cfg_word[p][gen][`CEC_CFG_PERIOD]);
  endfunction

  // PERIOD that control answers to a period read in a given cycle: that of the
  // block's generation, or the charged one of a pending change when smaller
  function automatic int read_period(input int p, input bit gen, input longint at);
    int own = block_period(p, gen);
    int charged = (at >= charge_from[p]) ? charge_new[p] : charge_old[p];
    return (charged != 0 && charged < own) ? charged : own;
  endfunction

  // Deadline of a block as the pick saw it in a given cycle. The last two
  // moves are kept, because a cap and a pull can come within a pick lead.
  function automatic longint deadline_seen(input block_t b, input longint at);
    if (at >= b.moved_at) return b.deadline;
    if (at >= b.prior_moved_at) return b.prior_deadline;
    return b.oldest_deadline;
  endfunction

  function automatic block_t moved(input block_t b, input longint deadline, input longint at);
    block_t m = b;
    m.oldest_deadline = b.prior_deadline;
    m.prior_deadline = b.deadline;
    m.prior_moved_at = b.moved_at;
    m.deadline = deadline;
    m.moved_at = at;
    return m;
  endfunction

  // Port setup
  task automatic clear_ports();
    for (int p = 0; p < NP; p++) begin
      enabled[p] = 1'b0;
      period[p] = 1536;
      slot_len[p][0] = 14;
      slot_len[p][1] = 14;
      gear_interval[p] = 0;
      gen_run[p] = 0;
      change_block[p] = -1;
      change_period[p] = 0;
      cap_pending[p] = 1'b0;
      charge_old[p] = 0;
      charge_new[p] = 0;
      charge_from[p] = 0;
      rate_next[p] = 0;
      waiting[p].delete();
      symbols[p] = 0;
      blocks[p] = 0;
      cool[p] = 1'b0;
      free_since[p] = 0;
      next_symbol16[p] = 0;
    end
  endtask

  task automatic make_cfg(input int p);
    for (int g = 0; g < 2; g++) begin
      logic [`CEC_CFG_W-1:0] word;
      int per = (g == 1 && change_block[p] >= 0) ? change_period[p] : period[p];
      for (int b = 0; b < `CEC_CFG_W; b += 32) begin
        word[b+:32] = $urandom;
      end
      word[`CEC_CFG_PERIOD] = per[15:0];
      word[`CEC_CFG_GEAR] = gear_interval[p][15:0];
      word[`CEC_CFG_LEN] = slot_len[p][g][6:0];
      cfg_word[p][g] = word;
    end
  endtask

  task automatic set_port(input int p, input int per, input int len0, input int len1,
                          input int gear, input int gens, input longint start16);
    enabled[p] = 1'b1;
    period[p] = per;
    slot_len[p][0] = len0;
    slot_len[p][1] = len1;
    gear_interval[p] = gear;
    gen_run[p] = gens;
    next_symbol16[p] = start16;
    symbols[p] = 0;
    blocks[p] = 0;
    make_cfg(p);
  endtask

  task automatic reset_dut();
    rst = 1'b1;
    rdy_valid = 1'b0;
    rdy_port = '0;
    rdy_buf = '0;
    rdy_gen = 1'b0;
    rdy_clip = 1'b0;
    port_run = '0;
    stop_valid = 1'b0;
    stop_port = '0;
    cfg_rd_data = '0;
    per_rd_data = '0;
    fbs_done_valid = 1'b0;
    fbs_done_port = '0;
    credit_ok = 1'b1;
    gap_req = 1'b0;
    chg_valid = 1'b0;
    chg_port = '0;
    chg_period = '0;
    beat_valid = 1'b0;
    beat_data = '0;
    m_axis_tready = 1'b0;
    fb_sat_valid = 1'b0;
    fb_sat_port = '0;
    adapt_sat_valid = 1'b0;
    adapt_sat_port = '0;
    loop_flag_valid = 1'b0;
    loop_flag_port = '0;
    loop_flag_lock = 1'b0;
    loop_flag_sat = 1'b0;
    flag_clr_valid = 1'b0;
    flag_clr_port = '0;
    flag_clr_mask = '0;
    ovr_clr_valid = 1'b0;
    ovr_clr_port = '0;
    mon_port = '0;
    beat_at.delete();
    beat_plan.delete();
    beat_expect.delete();
    for (int p = 0; p < NP; p++) begin
      flags_model[p] = '0;
      overruns_model[p] = 0;
    end
    mon_expect_valid = 1'b0;
    credit_from_out = 1'b0;
    ready_percent = 100;
    sink_stall_from = -1;
    sink_stall_to = -1;
    done_at.delete();
    ready_at.delete();
    ready_block.delete();
    slot_log.delete();
    pull_armed = 1'b0;
    pull_fired = 1'b0;
    pull_fired_at = -1;
    rdy_last_taken = 1'b0;
    per_answer = '0;
    charge_lag = 0;
    chg_request_port = -1;
    repeat (3) @(negedge clk);
    rst = 1'b0;
    // The next step() runs one cycle after the release
    cycle = 1;
    job_until = 0;
    last_stop = -100;
    last_gap = -GAP_TIMEOUT;
    credit_low_from.delete();
    credit_low_to.delete();
    resume_from = -1;
    gap_wait_start = -1;
    credit_high_since = 0;
    expect_phase = 1'b0;
    cfg_port_last = '0;
    cfg_gen_last = 1'b0;
    cfg_port_older = '0;
    cfg_gen_older = 1'b0;
    per_port_last = '0;
    per_gen_last = 1'b0;
    credit_mode = 1'b1;
    gap_mode = 1'b0;
    allow_miss = 1'b0;
    symbols_on = 1'b1;
    stop_request = -1;
    clip_percent = 0;
  endtask

  // One cycle: drive, check the outputs, then update the model
  task automatic step();
    bit     do_rdy;
    int     rdy_p;
    block_t blk;
    bit     do_done;
    int     done_p;
    int     slot;

    @(negedge clk);
    total_cycles++;

    // The period read answers one cycle later, the configuration read two cycles later
    cfg_rd_data = (cfg_port_older < NP) ? cfg_word[cfg_port_older][cfg_gen_older] : '0;
    per_rd_data = per_answer;

    // TDM symbols of the slot's own port
    slot = int'(cycle % FRAME);
    if (symbols_on && enabled[slot] && next_symbol16[slot] <= cycle * 16) begin
      symbols[slot]++;
      next_symbol16[slot] += period[slot];
      if (symbols[slot] % 8 == 0) begin
        block_t b;
        b.number = blocks[slot];
        b.buffer = blocks[slot] % 3;
        b.gen = block_gen(slot, blocks[slot]);
        b.clip = ($urandom_range(99) < clip_percent);
        b.ready = cycle + RDY_LAT;
        blocks[slot]++;
        if (blocks[slot] == change_block[slot]) period[slot] = change_period[slot];
        // The AFE takes an accepted rate at the next block boundary
        if (rate_next[slot] != 0) begin
          period[slot] = rate_next[slot];
          rate_next[slot] = 0;
        end
        ready_at[cycle+RDY_LAT] = slot;
        ready_block[cycle+RDY_LAT] = b;
      end
    end

    do_rdy = ready_at.exists(cycle);
    rdy_valid = do_rdy;
    if (do_rdy) begin
      rdy_p = ready_at[cycle];
      blk = ready_block[cycle];
      rdy_port = rdy_p[`CEC_PORT_W-1:0];
      rdy_buf = blk.buffer[`CEC_BUF_W-1:0];
      rdy_gen = blk.gen;
      rdy_clip = blk.clip;
      ready_at.delete(cycle);
      ready_block.delete(cycle);
    end

    do_done = done_at.exists(cycle);
    fbs_done_valid = do_done;
    if (do_done) begin
      done_p = done_at[cycle];
      fbs_done_port = done_p[`CEC_PORT_W-1:0];
      done_at.delete(cycle);
    end

    if (credit_from_out) credit_ok = out_credit_ok;
    else credit_ok = credit_mode && !in_credit_window(cycle, cycle + 1);
    if (!credit_ok) credit_high_since = cycle + 1;

    gap_req = gap_mode && (cycle > last_gap + 1);
    if (!gap_req) gap_wait_start = -1;
    else if (gap_wait_start < 0) gap_wait_start = cycle;

    // Beats a fixed time after their slot, one per cycle
    beat_valid = (beat_at.size() != 0) && (beat_at[0] <= cycle);
    if (beat_valid) begin
      beat_data = beat_plan.pop_front();
      void'(beat_at.pop_front());
      beat_expect.push_back(beat_data);
      stat_beats++;
    end

    // Sink, monitor events and clears
    m_axis_tready = !(cycle >= sink_stall_from && cycle < sink_stall_to) &&
        ($urandom_range(0, 99) < ready_percent);
    fb_sat_valid = ($urandom_range(0, 99) < 2);
    fb_sat_port = $urandom_range(0, NP - 1);
    adapt_sat_valid = ($urandom_range(0, 99) < 2);
    adapt_sat_port = $urandom_range(0, NP - 1);
    flag_clr_valid = ($urandom_range(0, 99) < 3);
    flag_clr_port = $urandom_range(0, NP - 1);
    flag_clr_mask = $urandom_range(0, (1 << `CEC_FLAG_W) - 1);

    // Loop flag events, often on the port being cleared so that sets meet clears
    loop_flag_valid = ($urandom_range(0, 99) < 2);
    loop_flag_port = ($urandom_range(0, 3) == 0) ? flag_clr_port : $urandom_range(0, NP - 1);
    {loop_flag_sat, loop_flag_lock} = loop_flag_valid ? 2'($urandom_range(1, 3)) : 2'b00;
    ovr_clr_valid = ($urandom_range(0, 999) < 3);
    ovr_clr_port = $urandom_range(0, NP - 1);
    mon_port = $urandom_range(0, NP - 1);

    stop_valid = (stop_request >= 0);
    if (stop_valid) begin
      stop_port = stop_request[`CEC_PORT_W-1:0];
      port_run[stop_request] = 1'b0;
    end

    // Accepted change, with changing port and PERIOD while idle
    chg_valid = (chg_request_port >= 0);
    chg_port = chg_valid ? chg_request_port[`CEC_PORT_W-1:0] : `CEC_PORT_W'(cycle * 7);
    chg_period = chg_valid ? chg_request_period[`CEC_PERIOD_W-1:0] : `CEC_PERIOD_W'(cycle * 40503);
    if (chg_valid) begin
      int p = chg_request_port;
      int charged = (cycle >= charge_from[p]) ? charge_new[p] : charge_old[p];
      charge_old[p] = charged;
      charge_new[p] = (charged != 0 && charged < chg_request_period) ? charged : chg_request_period;
      charge_from[p] = cycle + charge_lag;
    end

    #1;
    check_outputs();
    cfg_port_older = cfg_port_last;
    cfg_gen_older  = cfg_gen_last;
    cfg_port_last  = cfg_rd_port;
    cfg_gen_last   = cfg_rd_gen;
    per_port_last = per_rd_port;
    per_gen_last  = per_rd_gen;
    per_answer = (per_rd_port < NP) ? `CEC_PERIOD_W'(read_period(per_rd_port, per_rd_gen, cycle)) : '0;
    if (do_rdy && (per_rd_port != rdy_port || per_rd_gen != rdy_gen)) begin
      fail("period read does not follow the ready event");
    end

    // Pull fired last cycle
    // It takes the port's queue as it stood then, after a pop of that cycle,
    // which check_slot has just taken off. The pick sees it from this cycle.
    if (pull_fired) begin
      foreach (waiting[pull_fired_port][i]) begin
        if (pull_fired_deadline < waiting[pull_fired_port][i].deadline) begin
          waiting[pull_fired_port][i] = moved(waiting[pull_fired_port][i], pull_fired_deadline, cycle);
          stat_pulled++;
        end
      end
      pull_fired = 1'b0;
    end

    // Model updates from this cycle's inputs
    // A block still waiting a cycle after its port's next ready event, so not
    // popped in the event cycle, takes the capped deadline when it is earlier.
    // The pick sees the new deadline from the cycle after.
    for (int p = 0; p < NP; p++) begin
      if (cap_pending[p]) begin
        if (waiting[p].size() != 0 && waiting[p][0].number == cap_head[p] &&
            cap_deadline[p] < waiting[p][0].deadline) begin
          waiting[p][0] = moved(waiting[p][0], cap_deadline[p], cycle + 1);
          stat_capped++;
        end
        cap_pending[p] = 1'b0;
      end
    end

    // A waiting pull fires in the first cycle without a ready event of its
    // port in either scheduler stage: the event of this cycle, or the event
    // taken last cycle
    if (pull_armed && !(do_rdy && rdy_p == pull_port) &&
        !(rdy_last_taken && rdy_last_port == pull_port)) begin
      pull_armed = 1'b0;
      pull_fired = 1'b1;
      pull_fired_port = pull_port;
      pull_fired_deadline = pull_deadline;
      pull_fired_at = cycle;
      stat_pulls++;
    end
    if (chg_valid) begin
      if (pull_armed) fail("change accepted while the last pull still waits");
      pull_armed = 1'b1;
      pull_port = chg_request_port;
      pull_deadline = cycle + (chg_request_period >> 1);
      chg_request_port = -1;
    end

    // Ready event, with the deadline of the PERIOD that the read returns
    if (do_rdy) begin
      blk.deadline = blk.ready - RDY_LAT + (read_period(rdy_p, blk.gen, cycle) >> 1);
      blk.moved_at = 0;
      blk.prior_deadline = blk.deadline;
      blk.prior_moved_at = 0;
      blk.oldest_deadline = blk.deadline;
    end
    rdy_last_taken = do_rdy && port_run[rdy_p] && !(stop_valid && stop_request == rdy_p);
    rdy_last_port = rdy_p;
    if (do_rdy && port_run[rdy_p] && !(stop_valid && stop_request == rdy_p)) begin
      if (waiting[rdy_p].size() >= 2) begin
        fail($sformatf("third ready block of port %0d while two wait", rdy_p));
      end
      if (waiting[rdy_p].size() == 1) begin
        cap_pending[rdy_p] = 1'b1;
        cap_head[rdy_p] = waiting[rdy_p][0].number;
        cap_deadline[rdy_p] = blk.ready - RDY_LAT + (read_period(rdy_p, blk.gen, cycle) >> 3);
      end
      waiting[rdy_p].push_back(blk);
      stat_ready++;
      if (in_credit_window(blk.ready, blk.deadline)) must_drop++;
    end
    if (do_done) begin
      if (!cool[done_p]) fail($sformatf("done for port %0d without a job", done_p));
      cool[done_p] = 1'b0;
      free_since[done_p] = cycle + 1;
    end
    if (stop_valid) begin
      stat_discarded += waiting[stop_request].size();
      waiting[stop_request].delete();
      cap_pending[stop_request] = 1'b0;
      last_stop = cycle;
      stop_request = -1;
    end

    cycle++;
  endtask

  // Output checks of one cycle
  task automatic check_outputs();
    // Output unit, from the events of earlier cycles
    for (int p = 0; p < NP; p++) begin
      if (port_flags[`CEC_FLAG_W*p+:`CEC_FLAG_W] != flags_model[p]) begin
        fail($sformatf(
             "port %0d flags %b, expected %b",
             p,
             port_flags[`CEC_FLAG_W*p+:`CEC_FLAG_W],
             flags_model[p]
             ));
      end
    end
    if (mon_expect_valid && mon_overruns != mon_expect) begin
      fail($sformatf("overrun count %0d, expected %0d", mon_overruns, mon_expect));
    end
    mon_expect = 16'(overruns_model[mon_port]);
    mon_expect_valid = 1'b1;
    if (m_axis_tvalid && m_axis_tready) begin
      logic [`CEC_BEAT_W-1:0] b;
      if (beat_expect.size() == 0) begin
        fail("output beat that was never written");
      end else begin
        b = beat_expect.pop_front();
        if (m_axis_tdata != {10'd0, b[21:0]} || m_axis_tdest != b[27:22] || m_axis_tlast != b[28] ||
            m_axis_tuser != b[36:29]) begin
          fail("output beat differs from the beat written");
        end
      end
    end

    // Clears go first, so a set in the same cycle wins
    if (flag_clr_valid) flags_model[flag_clr_port] &= ~flag_clr_mask;
    if (ovr_clr_valid) overruns_model[ovr_clr_port] = 0;
    if (fb_sat_valid) flags_model[fb_sat_port][`CEC_FLAG_SAT] = 1'b1;
    if (adapt_sat_valid) flags_model[adapt_sat_port][`CEC_FLAG_SAT] = 1'b1;
    if (loop_flag_valid && loop_flag_sat) flags_model[loop_flag_port][`CEC_FLAG_SAT] = 1'b1;
    if (loop_flag_valid && loop_flag_lock) flags_model[loop_flag_port][`CEC_FLAG_LOCK] = 1'b1;

    if (now != cycle[15:0]) fail($sformatf("now %0d, expected %0d", now, cycle[15:0]));

    if (slot_valid) begin
      check_slot();
    end else if (issue_valid || overrun_valid || credit_take) begin
      fail("issue, overrun or credit_take without slot_valid");
    end

    // Gaps
    if (gap_ack) begin
      stat_gaps++;
      if (!gap_mode) fail("gap without a request");
      if (cycle < job_until || slot_valid) fail("gap inside a job");
      if (cycle - last_gap < GAP_TIMEOUT)
        fail($sformatf("gaps %0d cycles apart", cycle - last_gap));
      last_gap = cycle;
    end

    if (slot_busy != (slot_valid || cycle < job_until)) begin
      fail($sformatf("slot_busy %0d, job until %0d", slot_busy, job_until));
    end
    if (gap_wait_start >= 0 && cycle - last_gap > GAP_TIMEOUT &&
        cycle - ((gap_wait_start > last_gap + GAP_TIMEOUT) ? gap_wait_start : last_gap + GAP_TIMEOUT)
        > `CEC_SLOT_LEN_MAX + 4) begin
      fail("gap request not served within one slot");
      gap_wait_start = cycle;
    end

    // Port activity
    for (int p = 0; p < NP; p++) begin
      bit expect_active = (waiting[p].size() != 0) || cool[p];
      if (port_active[p] != expect_active) begin
        fail($sformatf("port_active[%0d] %0d, expected %0d", p, port_active[p], expect_active));
      end
    end

    check_idle();
  endtask

  task automatic check_slot();
    int                      p = int'(slot_desc[`CEC_DESC_PORT]);
    bit                      hist = slot_desc[`CEC_DESC_HIST_ONLY];
    block_t                  head;
    logic   [`CEC_CFG_W-1:0] expect_cfg;
    int                      len;

    if (cycle[0]) fail("slot on an odd cycle");
    if (cycle < job_until) fail($sformatf("slot overlaps the previous job until %0d", job_until));
    if (cycle < last_gap + 2) fail("slot inside a gap");
    if (p >= NP) begin
      fail($sformatf("slot for port %0d", p));
      return;
    end
    if (cool[p]) fail($sformatf("port %0d issued while cooling down", p));
    if (waiting[p].size() == 0) begin
      fail($sformatf("port %0d issued with no ready block", p));
      return;
    end
    head = waiting[p].pop_front();
    slot_log.push_back('{p, head.number, hist, cycle});

    if (issue_port != p || issue_gen != head.gen || !issue_valid) fail("issue outputs");
    if (slot_desc[`CEC_DESC_BUF] != head.buffer[1:0]) begin
      fail($sformatf(
           "port %0d buffer %0d, expected %0d (block order)",
           p,
           slot_desc[`CEC_DESC_BUF],
           head.buffer
           ));
    end
    if (slot_desc[`CEC_DESC_GEN] != head.gen) fail("GEN");
    if (slot_desc[`CEC_DESC_CLIP] != head.clip) fail("CLIP");
    if (slot_desc[`CEC_DESC_FILL] != ((head.number > 33) ? 33 : head.number)) begin
      fail($sformatf("FILL %0d for block %0d", slot_desc[`CEC_DESC_FILL], head.number));
    end
    if (slot_desc[`CEC_DESC_SEQ] != head.number % 16) fail("SEQ");
    if (slot_desc[`CEC_DESC_MOD3] != head.number % 3) fail("MOD3");
    if (slot_desc[`CEC_DESC_GEAR_OFS] != gear_expected(p, head.number)) begin
      fail($sformatf(
           "GEAR_OFS %0d for block %0d, expected %0d",
           slot_desc[`CEC_DESC_GEAR_OFS],
           head.number,
           gear_expected(
               p, head.number
           )
           ));
    end
    if (slot_desc[`CEC_DESC_CFG_FIRST] != (head.number != 0 && head.gen != block_gen(
            p, head.number - 1
        ))) begin
      fail($sformatf("CFG_FIRST for block %0d", head.number));
    end
    expect_cfg = cfg_word[p][head.gen];
    if (head.clip) flags_model[p][`CEC_FLAG_CLIP] = 1'b1;
    if (slot_desc[`CEC_DESC_CFG] != expect_cfg) fail("configuration word");

    if (cycle >= trace_from && cycle < trace_to) begin
      $display("     slot %0d port %0d hist %0d len %0d deadline %0d", cycle, p, hist,
               hist ? `CEC_HIST_JOB_LEN : slot_len[p][head.gen], head.deadline);
    end
    if (hist) begin
      stat_dropped++;
      if (cycle < head.deadline) begin
        fail($sformatf("port %0d dropped at %0d before its deadline %0d", p, cycle, head.deadline));
      end
      if (!allow_miss) fail($sformatf("deadline miss, port %0d deadline %0d", p, head.deadline));
      // With the engine idle and the port free, the drop takes the first even
      // cycle after the history-only pick that follows the deadline.
      if (job_until <= head.deadline - 1 && last_gap + 2 <= head.deadline - 1 &&
          free_since[p] <= head.deadline - 1 && head.ready <= head.deadline - 4 &&
          cycle > head.deadline + PICK_LEAD - 2) begin
        fail($sformatf("port %0d dropped at %0d, deadline %0d", p, cycle, head.deadline));
      end
      if (!overrun_valid || overrun_port != p) fail("history-only job without overrun");
      flags_model[p][`CEC_FLAG_OVERRUN] = 1'b1;
      if (overruns_model[p] < 65535) overruns_model[p]++;
      if (credit_take) fail("credit_take for a history-only job");
      len = `CEC_HIST_JOB_LEN;
      done_at[free_cycle(cycle+HIST_DONE_LAT)] = p;
    end else begin
      stat_issued++;
      if (cycle >= head.deadline) begin
        fail($sformatf("port %0d issued at %0d past its deadline %0d", p, cycle, head.deadline));
      end
      if (head.deadline - cycle < min_slack) min_slack = head.deadline - cycle;
      if (overrun_valid) fail("overrun with a normal slot");
      if (!credit_take) fail("normal slot without credit_take");
      if (resume_from >= 0 && cycle >= resume_from) issued_after_stall++;
      if (credit_high_since > cycle - 1) fail("slot issued while credit_ok was low");
      if (slot_desc[`CEC_DESC_PHASE] != expect_phase) fail("PHASE does not alternate");
      check_pick(p, head);
      expect_phase = !expect_phase;
      len = slot_len[p][head.gen];
      done_at[free_cycle(cycle+len+DONE_EXTRA)] = p;
      for (int sym = 0; sym < 8; sym++) begin
        logic [`CEC_BEAT_W-1:0] b;
        b[15:0] = 16'($urandom);
        b[21:16] = 6'($urandom);
        b[27:22] = p[5:0];
        b[28] = (sym == 7);
        b[32:29] = 4'(head.number % 16);
        b[33] = head.clip;
        b[34] = 1'($urandom);
        b[35] = 1'($urandom);
        b[36] = 1'b0;
        beat_at.push_back(cycle + len + 20 + sym);
        beat_plan.push_back(b);
      end
    end
    cool[p]   = 1'b1;
    job_until = cycle + len;
  endtask

  // EDF order of a normal slot at this cycle
  // The pick uses the state PICK_LEAD cycles before the slot, and the
  // history-only pick two cycles later: a block counts if it was in
  // the queue (two cycles after its ready event), its port was free and it was
  // not yet due. A block due by the decision cycle must get its history-only
  // job first.
  task automatic check_pick(input int p, input block_t head);
    longint sample = cycle - PICK_LEAD;
    longint hist_sample = sample + 2;
    longint head_deadline = deadline_seen(head, sample);
    for (int q = 0; q < NP; q++) begin
      block_t other;
      longint other_deadline;
      if (q == p || waiting[q].size() == 0 || cool[q]) continue;
      other = waiting[q][0];
      other_deadline = deadline_seen(other, sample);
      if (other.ready <= hist_sample - 2 && free_since[q] <= hist_sample &&
          deadline_seen(other, hist_sample) <= hist_sample + 1) begin
        fail($sformatf("normal slot of port %0d while port %0d waits to be dropped", p, q));
      end
      if (other.ready <= sample - 2 && free_since[q] <= sample && other_deadline >= sample + 2 &&
          (other_deadline < head_deadline || (other_deadline == head_deadline && q < p))) begin
        fail($sformatf(
             "port %0d (deadline %0d) picked over port %0d (deadline %0d)",
             p,
             head_deadline,
             q,
             other_deadline
             ));
      end
      if (other.ready <= sample - 2 && free_since[q] <= sample && other_deadline == head_deadline) begin
        stat_ties++;
      end
    end
  endtask

  function automatic longint free_cycle(input longint at);
    longint t = at;
    while (done_at.exists(t)) t++;
    return t;
  endfunction

  // No idle cycle while a block could have been started
  // Cycles right after a stop, or with a block close to its deadline, are
  // skipped, because the pick made PICK_LEAD cycles earlier may then be void.
  task automatic check_idle();
    bit     near_due = 1'b0;
    longint since;

    if (slot_valid || cycle < job_until || cycle < last_gap + 2 || cycle[0]) return;
    if (cycle - last_stop < START_BOUND) return;
    for (int p = 0; p < NP; p++) begin
      if (waiting[p].size() != 0 && waiting[p][0].deadline <= cycle + START_BOUND) near_due = 1'b1;
    end
    for (int p = 0; p < NP; p++) begin
      if (waiting[p].size() == 0 || cool[p]) continue;
      since = waiting[p][0].ready;
      if (free_since[p] > since) since = free_since[p];
      if (waiting[p][0].deadline <= cycle) begin
        if (waiting[p][0].deadline > since) since = waiting[p][0].deadline;
        if (cycle - since >= START_BOUND) begin
          fail($sformatf("late block of port %0d not dropped", p));
          return;
        end
      end else if (!near_due && cycle - since >= START_BOUND &&
                   credit_high_since <= cycle - START_BOUND) begin
        fail($sformatf("idle cycle while port %0d waits since %0d", p, since));
        return;
      end
    end
  endtask

  // Run and drain
  task automatic run(input longint cycles);
    repeat (cycles) step();
  endtask

  task automatic drain();
    longint start = cycle;
    bit     busy;
    symbols_on = 1'b0;
    ready_percent = 100;
    sink_stall_to = -1;
    do begin
      step();
      busy = (ready_at.num() != 0) || (done_at.num() != 0) || (cycle < job_until) ||
          (beat_at.size() != 0) || (beat_expect.size() != 0);
      for (int p = 0; p < NP; p++) begin
        if (waiting[p].size() != 0 || cool[p]) busy = 1'b1;
      end
      if (cycle - start > 60000) begin
        fail("drain did not finish");
        busy = 1'b0;
      end
    end while (busy);
    repeat (4) step();
  endtask

  task automatic enable_all();
    for (int p = 0; p < NP; p++) begin
      port_run[p] = enabled[p];
    end
  endtask

  task automatic begin_test(input string name);
    $display("---- %s", name);
    errors = 0;
    stat_issued = 0;
    stat_dropped = 0;
    stat_discarded = 0;
    stat_ready = 0;
    stat_gaps = 0;
    stat_ties = 0;
    must_drop = 0;
    stat_beats = 0;
    issued_after_stall = 0;
    min_slack = 1 << 30;
    push_pop_one = 0;
    stat_capped = 0;
    stat_pulls = 0;
    stat_pulled = 0;
    clear_ports();
    reset_dut();
  endtask

  task automatic end_test(input string name, input bit extra_ok);
    if (stat_ready != stat_issued + stat_dropped + stat_discarded) begin
      fail($sformatf(
           "accounting: %0d ready, %0d issued, %0d dropped, %0d discarded",
           stat_ready,
           stat_issued,
           stat_dropped,
           stat_discarded
           ));
    end
    if (stat_beats != 8 * stat_issued) fail("beats written do not match the slots");
    $display("     %0d ready, %0d issued, %0d dropped, %0d discarded, %0d gaps, %0d capped, %0d pulls moved %0d, min slack %0d",
             stat_ready, stat_issued, stat_dropped, stat_discarded, stat_gaps, stat_capped, stat_pulls,
             stat_pulled, min_slack);
    if (errors == 0 && extra_ok) begin
      tests_passed++;
      $display("PASS %s", name);
    end else begin
      tests_failed++;
      $display("FAIL %s (%0d errors)", name, errors);
    end
  endtask

  // Tests

  // Mixed ports: generations, gear, clip, descriptor fields
  task automatic test_basic();
    begin_test("basic descriptors and order");
    set_port(0, 1536, 14, 20, 3, 5, 16 * 5);
    set_port(3, 1024, 8, 8, 1, 0, 16 * 40);
    set_port(7, 2000, 22, 16, 0, 3, 16 * 77);
    set_port(12, 4096, 30, 30, 7, 0, 16 * 3);
    set_port(20, 1200, 10, 12, 2, 4, 16 * 100);
    set_port(47, 48000, 86, 86, 1, 0, 16 * 9);
    clip_percent = 20;
    enable_all();
    run(200000);
    drain();
    end_test("basic descriptors and order", stat_issued > 1000);
  endtask

  // Equal deadlines go to the lower port
  // Ports 10, 11 and 12 have block periods of 1000, 999 and 998 cycles, so
  // their deadlines meet whenever their eighth symbols land in one frame. The
  // drift between them ends that after a few dozen blocks, and every round
  // lines their symbols up again. The long slots of ports 0 to 3 keep them
  // waiting.
  task automatic test_ties();
    begin_test("equal deadlines");
    for (int p = 0; p < 4; p++) set_port(p, 1024, 86, 86, 0, 0, 16 * (30 + 130 * p));
    set_port(10, 2000, 20, 20, 0, 0, 16 * 2);
    set_port(11, 1998, 20, 20, 0, 0, 16 * 2);
    set_port(12, 1996, 20, 20, 0, 0, 16 * 2);
    enable_all();
    for (int round = 0; round < 5; round++) begin
      longint start16 = 16 * (cycle + 100 + $urandom_range(0, 47));
      for (int p = 10; p <= 12; p++) next_symbol16[p] = start16;
      run(30000);
    end
    drain();
    $display("     %0d picks with an equal deadline waiting", stat_ties);
    end_test("equal deadlines", stat_ties > 20);
  endtask

  // Reference load with forced gaps held on
  task automatic test_reference();
    longint load;
    longint blocking;
    bit     ok;
    begin_test("reference load");
    for (int p = 0; p < NP; p++) begin
      set_port(p, 1536, 14, 14, 1024, 0, 16 * longint'($urandom_range(0, 767)));
    end
    ok = admitted(load, blocking);
    $display("     U %0d, blocking %0d, sum %0d, admitted %0d", load, blocking,
             load + blocking + GAP_RESERVE, ok);
    if (!ok || load != 57360 || blocking != port_load(14 + BLOCK_LEAD, 1536)) begin
      fail("reference load admission");
    end
    gap_mode = 1'b1;
    enable_all();
    run(200000);
    drain();
    end_test("reference load", stat_gaps > 300);
  endtask

  // One slow port ahead of a burst of fast ones
  // Fast ports sit in TDM slots first_fast and up, so the burst of block
  // burst_block arrives in consecutive cycles, and the slow port's block is
  // ready one slot earlier and is picked alone.
  task automatic build_burst(input int fast_count, input int fast_len[], input int slow_len,
                             input int first_fast, input int burst_block);
    longint burst16;
    longint burst;
    longint start;
    longint slow_eighth;
    int     shift;
    burst16 = 64 * 16 * (8 * burst_block + 7);
    shift   = int'((first_fast - (burst16 / 16) % FRAME + 2 * FRAME) % FRAME);
    start   = 20 * FRAME + shift;
    burst   = start + burst16 / 16;
    for (int i = 0; i < fast_count; i++) begin
      set_port(first_fast + i, 1024, fast_len[i], fast_len[i], 1024, 0, 16 * start);
    end
    slow_eighth = burst - 1;
    set_port(first_fast - 1, 48000, slow_len, slow_len, 1024, 0, 16 * (slow_eighth - 7 * 3000));
    $display("     burst of block %0d at cycle %0d, slow block ready at %0d", burst_block, burst,
             slow_eighth + RDY_LAT);
  endtask

  // The refused set of the design review misses deadlines
  task automatic test_refused_set();
    int     lens     [];
    longint load;
    longint blocking;
    bit     ok;
    begin_test("refused long-slot set misses");
    lens = new[7];
    lens = '{86, 86, 86, 86, 86, 14, 14};
    build_burst(7, lens, 86, 41, 40);
    ok = admitted(load, blocking);
    $display("     U %0d, blocking %0d, sum %0d, admitted %0d", load, blocking,
             load + blocking + GAP_RESERVE, ok);
    if (ok || load > LOAD_LIMIT) fail("set must pass the load check and fail the blocking check");
    allow_miss = 1'b1;
    enable_all();
    run(30000);
    drain();
    end_test("refused long-slot set misses", stat_dropped > 0);
  endtask

  // A 32 kbaud port with L = 44 among 1.5 Mbaud ports at the load limit
  task automatic test_slow_port_at_limit();
    int     lens     [];
    longint load;
    longint blocking;
    bit     ok;
    begin_test("slow port at the load limit");
    lens = new[46];
    for (int i = 0; i < 46; i++) lens[i] = (i >= 42) ? 8 : 10;
    build_burst(46, lens, 44, 1, 40);
    ok = admitted(load, blocking);
    $display("     U %0d, blocking %0d, sum %0d, admitted %0d", load, blocking,
             load + blocking + GAP_RESERVE, ok);
    if (!ok) fail("set must be admitted");
    gap_mode = 1'b1;
    enable_all();
    run(60000);
    drain();
    end_test("slow port at the load limit", stat_issued > 4000);
  endtask

  // Admission boundary under the worst TDM phasing
  // The fast ports sit in consecutive TDM slots from first_fast and share one
  // start, so the last symbols of every third block land in consecutive
  // cycles. The slow port's last symbol lands one slot earlier, so an idle
  // engine picks its long slot alone, one cycle before the first fast block
  // can be seen, and the whole burst waits behind it. A slow block period
  // that is a multiple of three fast ones meets the burst with every block.
  task automatic test_boundary_burst(input string name, input int fast_len[], input int slow_len,
                                     input int slow_period, input int first_fast, input bit exact,
                                     input longint cycles);
    localparam longint FAST_PATTERN = 3 * 512;
    int     slow_port = first_fast - 1;
    int     hits = 0;
    int     expected_hits = 0;
    longint slow_block = slow_period / 2;
    longint burst16;
    longint start;
    longint slow_strobe;
    longint load;
    longint blocking;
    bit     ok;

    begin_test(name);
    burst16 = 64 * 16 * (8 * 40 + 7);
    start = 20 * FRAME + (first_fast - (burst16 / 16) % FRAME + 2 * FRAME) % FRAME;
    slow_strobe = start + burst16 / 16 - 1;
    for (int i = 0; i < fast_len.size(); i++) begin
      set_port(first_fast + i, 1024, fast_len[i], fast_len[i], 1024, 0, 16 * start);
    end
    set_port(slow_port, slow_period, slow_len, slow_len, 1024, 0,
             16 * slow_strobe - 7 * longint'(slow_period));

    ok = admitted(load, blocking);
    $display("     U %0d, blocking %0d, sum %0d, admitted %0d", load, blocking,
             load + blocking + GAP_RESERVE, ok);
    if (!ok) fail("set must be admitted");
    if (exact && load + blocking + GAP_RESERVE != LOAD_ONE)
      fail("set must sit exactly at the limit");

    // Two more cycles on the long slot must cross the limit
    slot_len[slow_port][0] += 2;
    slot_len[slow_port][1] += 2;
    if (admitted(load, blocking)) fail("two more cycles on the long slot must be refused");
    slot_len[slow_port][0] -= 2;
    slot_len[slow_port][1] -= 2;

    for (longint k = 0; slow_strobe + k * slow_block + BLOCK_LEAD <= cycles; k++) begin
      if ((k * slow_block) % FAST_PATTERN == 0) expected_hits++;
    end

    gap_mode = 1'b1;
    enable_all();
    repeat (cycles) begin
      step();
      if (slot_valid && !slot_desc[`CEC_DESC_HIST_ONLY] && slot_desc[`CEC_DESC_PORT] == slow_port) begin
        longint since = cycle - 1 - slow_strobe;
        if (since % slow_block == BLOCK_LEAD && (since - BLOCK_LEAD) % FAST_PATTERN == 0) hits++;
      end
    end
    drain();
    $display("     slow slot picked ahead of the burst %0d of %0d times, min slack %0d", hits,
             expected_hits, min_slack);
    if (hits != expected_hits) fail("the slow slot did not meet the burst as planned");
    end_test(name, expected_hits > 0);
  endtask

  // Sets at the limit: short fast slots, long fast slots, and a 32 kbaud port
  // whose period cannot reach the limit exactly and stops 21 short of it
  task automatic test_boundary();
    int lens[];
    lens = new[42];
    foreach (lens[i]) lens[i] = (i < 38) ? 10 : 8;
    test_boundary_burst("boundary, burst of short slots", lens, 84, 43008, 1, 1'b1, 110000);
    lens = new[12];
    foreach (lens[i]) lens[i] = (i < 4) ? 84 : (i < 10) ? 10 : 8;
    test_boundary_burst("boundary, long fast slots", lens, 84, 43008, 1, 1'b1, 110000);
    lens = new[42];
    foreach (lens[i]) lens[i] = (i < 37) ? 10 : 8;
    test_boundary_burst("boundary, 32 kbaud port", lens, 86, 48000, 1, 1'b0, 40000);
  endtask

  // Random admitted sets filled up to the admission boundary
  task automatic random_port(output int per, output int len);
    int kind = $urandom_range(0, 9);
    if (kind < 5) per = $urandom_range(1024, 2048);
    else if (kind < 8) per = $urandom_range(2048, 12000);
    else per = $urandom_range(12000, 48000);
    if ($urandom_range(0, 9) < 7) len = 2 * $urandom_range(4, 10);
    else len = 2 * $urandom_range(11, 43);
  endtask

  // Accepted change at a random time: a rate increase where admission still
  // holds, or else one that keeps the PERIOD. The AFE takes the new rate at the
  // next block boundary. Half the changes go to a port with a waiting block,
  // which is rarely hit by chance.
  task automatic random_change();
    int     p = $urandom_range(0, NP - 1);
    int     busy[$];
    int     charged;
    int     per;
    longint load;
    longint blocking;

    for (int q = 0; q < NP; q++) if (enabled[q] && waiting[q].size() != 0) busy.push_back(q);
    if (busy.size() != 0 && $urandom_range(0, 1) == 0) p = busy[$urandom_range(0, busy.size() - 1)];
    charge_lag = $urandom_range(0, 2);
    chg_request_port = p;
    if (!enabled[p]) begin
      chg_request_period = $urandom_range(1024, 48000);
      return;
    end
    charged = (charge_new[p] != 0 && charge_new[p] < period[p]) ? charge_new[p] : period[p];
    per = charged * $urandom_range(30, 95) / 100;
    if (per >= 1024) begin
      int saved = period[p];
      period[p] = per;
      if (!admitted(load, blocking)) per = charged;
      period[p] = saved;
    end else begin
      per = charged;
    end
    chg_request_period = per;
    if (per < charged) begin
      rate_next[p] = per;
      random_increases++;
    end
  endtask

  task automatic test_random_sets(input int sets, input longint cycles);
    random_pulled = 0;
    random_increases = 0;
    for (int s = 0; s < sets; s++) begin
      string  name;
      int     order                                             [$];
      int     count = 0;
      longint load;
      longint blocking;
      bit     aligned = (s % 2 == 1);
      longint common16 = 16 * longint'($urandom_range(0, 1000));
      // Half the sets leave room that rate increases fill later
      longint headroom = (s % 4 >= 2) ? 3000 : 0;
      name = $sformatf("random admitted set %0d", s);
      if (aligned) name = {name, ", aligned starts"};
      if (headroom != 0) name = {name, ", room for increases"};
      begin_test(name);
      for (int p = 0; p < NP; p++) order.push_back(p);
      order.shuffle();
      for (int i = 0; i < NP; i++) begin
        int p = order[i];
        bit placed = 1'b0;
        for (int tries = 0; tries < 12 && !placed; tries++) begin
          int per;
          int len;
          random_port(per, len);
          set_port(p, per, len, len, 0, 0, aligned ? common16 : 16 * longint'($urandom_range(
                   0, per / 16)) + $urandom_range(0, 15));
          if (admitted(load, blocking) && load + blocking + GAP_RESERVE + headroom <= LOAD_ONE) begin
            placed = 1'b1;
            count++;
          end else begin
            enabled[p] = 1'b0;
          end
        end
      end
      void'(admitted(load, blocking));
      $display("     %0d ports, U %0d, blocking %0d, sum %0d of %0d", count, load, blocking,
               load + blocking + GAP_RESERVE, LOAD_ONE);
      gap_mode = 1'b1;
      enable_all();

      // Changes at least four cycles apart, some in bursts
      begin
        longint next_change = cycle + $urandom_range(50, 3000);
        repeat (cycles) begin
          if (cycle >= next_change) begin
            random_change();
            next_change = cycle + (($urandom_range(0, 3) == 0) ? $urandom_range(4, 12) :
                $urandom_range(300, 6000));
          end
          step();
        end
      end
      drain();
      void'(admitted(load, blocking));
      $display("     after the changes U %0d, blocking %0d, sum %0d of %0d", load, blocking,
               load + blocking + GAP_RESERVE, LOAD_ONE);
      random_pulled += stat_pulled;
      end_test(name, stat_issued > 0 && stat_pulls > 0);
    end
    $display("---- random changes: %0d rate increases, %0d deadlines pulled", random_increases,
             random_pulled);
    if (random_increases == 0 || random_pulled == 0) begin
      tests_failed++;
      $display("FAIL random changes: no rate increase or no pulled deadline");
    end
  endtask

  // Sink stall: drops at deadlines, one history-only job each, then order resumes
  task automatic test_overrun();
    begin_test("overrun under credit stall");
    set_port(2, 1024, 10, 10, 2, 0, 16 * 10);
    set_port(5, 1536, 14, 14, 1, 0, 16 * 200);
    set_port(9, 2048, 40, 40, 3, 2, 16 * 60);
    set_port(30, 1100, 8, 8, 0, 0, 16 * 333);
    enable_all();
    allow_miss = 1'b1;
    // One long stall, then short ones that drop a few blocks between slots
    credit_low_from.push_back(20000);
    credit_low_to.push_back(26000);
    for (int i = 0; i < 6; i++) begin
      credit_low_from.push_back(28000 + 3000 * i);
      credit_low_to.push_back(28000 + 3000 * i + $urandom_range(1100, 1700));
    end
    resume_from = 26000;
    run(50000);
    drain();
    $display("     %0d blocks lived inside a stall, %0d slots after the first", must_drop,
             issued_after_stall);
    end_test("overrun under credit stall",
             must_drop >= 20 && stat_dropped >= must_drop && issued_after_stall > 20);
  endtask

  // Re-enable a stopped port from block 0, its first symbol at a random offset
  task automatic restart_port(input int p);
    port_run[p] = 1'b1;
    symbols[p] = 0;
    blocks[p] = 0;
    next_symbol16[p] = cycle * 16 + 16 * $urandom_range(0, 300);
  endtask

  // Stop with waiting blocks, ignored ready events, re-enable from block 0
  task automatic test_stop();
    begin_test("stop and re-enable");
    set_port(4, 1024, 12, 12, 2, 0, 16 * 4);
    set_port(6, 1024, 86, 86, 1, 0, 16 * 6);
    set_port(8, 1024, 86, 86, 1, 0, 16 * 8);
    set_port(10, 1024, 86, 86, 1, 0, 16 * 10);
    set_port(11, 1024, 86, 86, 1, 0, 16 * 11);
    set_port(13, 1024, 8, 8, 0, 0, 16 * 13);
    enable_all();
    port_run[13] = 1'b0;
    run(5000);
    for (int i = 0; i < 40; i++) begin
      while (waiting[4].size() == 0) step();
      stop_request = 4;
      step();
      repeat (20) step();
      restart_port(4);
      run($urandom_range(600, 3000));
    end
    drain();
    end_test("stop and re-enable", stat_discarded > 0);
  endtask

  // Stop on the block-counter write
  // A port's counter word is written in the cycle after its issue decision,
  // which is the decision cycle's slot_rd_valid plus one. The stop is placed
  // offset cycles after the decision, and at offset 1 it meets the write, so
  // the re-enabled port must still start from block 0. Every trial must see
  // the slot in the cycle after the read request, or the stop missed its aim.
  task automatic test_stop_on_counter_write(input int offset);
    localparam int TRIALS = 30;
    localparam int PORT = 4;
    string name = $sformatf("stop at issue decision plus %0d", offset);
    int    aimed = 0;

    begin_test(name);
    set_port(PORT, 1024, 12, 16, 2, 2, 16 * 4);
    set_port(6, 1024, 86, 86, 1, 0, 16 * 6);
    set_port(8, 1024, 86, 86, 1, 0, 16 * 8);
    enable_all();
    run(3000);
    for (int trial = 0; trial < TRIALS; trial++) begin
      do step(); while (!(slot_rd_valid && slot_rd_port == PORT));
      for (int k = 1; k <= offset; k++) begin
        if (k == offset) stop_request = PORT;
        step();
        if (k == 1 && slot_valid && issue_port == PORT && !slot_desc[`CEC_DESC_HIST_ONLY]) aimed++;
      end

      repeat (20) step();
      restart_port(PORT);
      run($urandom_range(600, 3000));
    end
    drain();
    $display("     %0d of %0d stops placed after an issue decision", aimed, TRIALS);
    end_test(name, aimed == TRIALS);
  endtask

  // Push and pop in one cycle on a queue holding one block
  // At PERIOD 2056 the eighth symbol of a block lands 20 cycles before the
  // waiting block's deadline on most blocks. The credit is held low until a
  // cycle swept around the push, so on some trials the waiting block issues
  // in the very cycle that the next one is pushed.
  task automatic test_push_pop_one();
    begin_test("push and pop on a one-block queue");
    set_port(PUSH_POP_PORT, 2056, 14, 14, 2, 0, 16 * 6);
    allow_miss  = 1'b1;
    credit_mode = 1'b0;
    enable_all();
    for (int trial = 0; trial < 26; trial++) begin
      longint push_cycle = -1;
      int     offset = trial % 13 - 6;

      while (push_cycle < 0) begin
        step();
        foreach (ready_at[c]) begin
          if (ready_at[c] == PUSH_POP_PORT && waiting[PUSH_POP_PORT].size() == 1)
            push_cycle = c + 1;
        end
      end

      if (waiting[PUSH_POP_PORT][0].deadline > push_cycle + 8) begin
        while (cycle < push_cycle + offset) step();
      end
      credit_mode = 1'b1;
      repeat (120) step();
      credit_mode = 1'b0;
    end
    credit_mode = 1'b1;
    drain();
    $display("     %0d cycles with a push and a pop on a one-block queue", push_pop_one);
    end_test("push and pop on a one-block queue", push_pop_one > 0);
  endtask

  // Rate increase while the last slow block waits
  // Port 31 runs at PERIOD 10,713 and takes PERIOD 1500 from block 14, with
  // the credit held low from block 13 on. Block 14 caps block 13's deadline
  // at 187 cycles after its own strobe, so block 13 is dropped there and not
  // 5,356 cycles after its own strobe, and blocks 14 to 18 drop at their
  // deadlines. The credit comes back after block 18's deadline, and from
  // block 19 on every block is issued.
  task automatic test_rate_increase();
    localparam int PORT = 31;
    int     dropped  [$];
    int     issued   [$];
    longint release_at = -1;
    bit     order_ok = 1'b1;

    begin_test("rate increase while a block waits");
    change_block[PORT]  = 14;
    change_period[PORT] = 1500;
    set_port(PORT, 10713, 14, 14, 0, 0, 16 * 31);
    set_port(5, 1536, 14, 14, 0, 0, 16 * 5);
    allow_miss = 1'b1;
    enable_all();
    while (blocks[PORT] < 13) step();
    run(300);
    credit_mode = 1'b0;

    while (release_at < 0 || cycle < release_at) begin
      step();
      foreach (waiting[PORT][i]) begin
        if (waiting[PORT][i].number == 18) release_at = waiting[PORT][i].deadline + 30;
      end
      if (slot_valid && slot_desc[`CEC_DESC_PORT] == PORT) begin
        if (slot_desc[`CEC_DESC_HIST_ONLY]) dropped.push_back(int'(slot_desc[`CEC_DESC_SEQ]));
        else issued.push_back(int'(slot_desc[`CEC_DESC_SEQ]));
      end
    end
    credit_mode = 1'b1;
    repeat (6000) begin
      step();
      if (slot_valid && slot_desc[`CEC_DESC_PORT] == PORT) begin
        if (slot_desc[`CEC_DESC_HIST_ONLY]) dropped.push_back(int'(slot_desc[`CEC_DESC_SEQ]));
        else issued.push_back(int'(slot_desc[`CEC_DESC_SEQ]));
      end
    end
    drain();

    // SEQ counts block numbers modulo 16
    if (dropped.size() != 6 || issued.size() < 7) order_ok = 1'b0;
    foreach (dropped[i]) if (dropped[i] != (13 + i) % 16) order_ok = 1'b0;
    foreach (issued[i]) if (issued[i] != (19 + i) % 16) order_ok = 1'b0;
    $display("     port %0d from the stall on: dropped SEQ %p, then %0d blocks issued", PORT, dropped,
             issued.size());
    if (!order_ok) fail("port 31 must drop blocks 13 to 18 and issue every other block");
    end_test("rate increase while a block waits", stat_capped == 1);
  endtask

  // Reference load with credits from the output unit and a slow sink
  task automatic test_reference_sink();
    begin_test("reference load through the output unit");
    for (int p = 0; p < NP; p++) begin
      set_port(p, 1536, 14, 14, 1024, 0, 16 * longint'($urandom_range(0, 767)));
    end
    credit_from_out = 1'b1;
    ready_percent = 70;
    gap_mode = 1'b1;
    enable_all();
    run(100000);
    drain();
    end_test("reference load through the output unit", stat_issued > 6000);
  endtask

  // Sink stall through the output unit: FIFO full, credits gone, overruns
  task automatic test_sink_stall();
    begin_test("sink stall through the output unit");
    set_port(2, 1024, 10, 10, 2, 0, 16 * 10);
    set_port(5, 1536, 14, 14, 1, 0, 16 * 200);
    set_port(9, 2048, 40, 40, 3, 2, 16 * 60);
    set_port(30, 1100, 8, 8, 0, 0, 16 * 333);
    set_port(31, 1024, 20, 20, 0, 0, 16 * 3);
    credit_from_out = 1'b1;
    ready_percent = 60;
    sink_stall_from = 15000;
    sink_stall_to = 25000;
    resume_from = sink_stall_to;
    allow_miss = 1'b1;
    enable_all();
    run(40000);
    drain();
    $display("     %0d beats, %0d slots after the stall", stat_beats, issued_after_stall);
    end_test("sink stall through the output unit", stat_dropped > 40 && issued_after_stall > 20);
  endtask

  // Pulls of waiting blocks on an accepted change
  // Ready events are placed directly, without TDM symbols, and the credit is
  // held low unless a case raises it, as with a stalled sink. A block is
  // ready RDY_LAT cycles after its strobe, so a block placed at 100 with
  // PERIOD 16384 has the deadline 96 + 8192 = 8288. The ports are chosen so
  // that drops come from several history-only groups.
  task automatic place_block(input int p, input longint at);
    block_t b;
    b.number = blocks[p];
    b.buffer = blocks[p] % 3;
    b.gen = block_gen(p, blocks[p]);
    b.clip = 1'b0;
    b.ready = at;
    blocks[p]++;
    if (ready_at.exists(at)) fail($sformatf("two ready events placed at %0d", at));
    ready_at[at] = p;
    ready_block[at] = b;
  endtask

  task automatic run_until(input longint at);
    while (cycle < at) step();
  endtask

  task automatic change_at(input int p, input int per, input longint at);
    run_until(at);
    chg_request_port = p;
    chg_request_period = per;
  endtask

  task automatic begin_pull_test(input string name);
    begin_test(name);
    symbols_on  = 1'b0;
    credit_mode = 1'b0;
    allow_miss  = 1'b1;
  endtask

  // A block's slot, normal or history-only, within [from, to]
  task automatic expect_slot(input int p, input int number, input bit hist, input longint from,
                             input longint to);
    bit found = 1'b0;
    foreach (slot_log[i]) begin
      if (slot_log[i].port == p && slot_log[i].number == number) begin
        found = 1'b1;
        if (slot_log[i].hist != hist || slot_log[i].at < from || slot_log[i].at > to) begin
          fail($sformatf(
               "port %0d block %0d %s at %0d, expected %s from %0d to %0d",
               p,
               number,
               slot_log[i].hist ? "dropped" : "issued",
               slot_log[i].at,
               hist ? "dropped" : "issued",
               from,
               to
               ));
        end
      end
    end
    if (!found) fail($sformatf("port %0d block %0d never left its queue", p, number));
  endtask

  task automatic expect_pull(input longint fired_at, input int pulled);
    if (pull_fired_at != fired_at || stat_pulled != pulled) begin
      fail($sformatf("model pull fired at %0d and moved %0d blocks, planned %0d and %0d",
                     pull_fired_at, stat_pulled, fired_at, pulled));
    end
  endtask

  // Empty queue: port 35's block 0 is issued and leaves stale entries, the
  // change at 400 finds nothing, and block 1 reads the charged PERIOD 2048
  task automatic test_pull_empty();
    string name = "pull of an empty queue";
    begin_pull_test(name);
    set_port(35, 16384, 14, 14, 0, 0, 0);
    enable_all();
    credit_mode = 1'b1;
    place_block(35, 100);
    place_block(35, 600);
    run_until(300);
    credit_mode = 1'b0;
    change_at(35, 2048, 400);
    drain();
    expect_pull(401, 0);
    expect_slot(35, 0, 1'b0, 100, 120);
    expect_slot(35, 1, 1'b1, 1620, 1624);
    end_test(name, 1'b1);
  endtask

  // One waiting block: PERIOD 2048 at 300 moves it from 8288 to 1324, and
  // PERIOD 16384 (8492) leaves it
  task automatic test_pull_one(input bit moves);
    string name = moves ? "pull of one block, moved" : "pull of one block, kept";
    begin_pull_test(name);
    set_port(16, 16384, 14, 14, 0, 0, 0);
    enable_all();
    place_block(16, 100);
    change_at(16, moves ? 2048 : 16384, 300);
    drain();
    expect_pull(301, moves ? 1 : 0);
    if (moves) expect_slot(16, 0, 1'b1, 1324, 1328);
    else expect_slot(16, 0, 1'b1, 8288, 8292);
    end_test(name, 1'b1);
  endtask

  // Two waiting blocks at PERIOD 2048, deadlines 1120 and 2120, no cap. At
  // 1104 PERIOD 1024 moves the second one to 1616, and PERIOD 4096 (3152)
  // moves neither.
  task automatic test_pull_two(input bit moves);
    string name = moves ? "pull of two blocks, second moved" : "pull of two blocks, both kept";
    begin_pull_test(name);
    set_port(20, 2048, 14, 14, 0, 0, 0);
    enable_all();
    place_block(20, 100);
    place_block(20, 1100);
    change_at(20, moves ? 1024 : 4096, 1104);
    drain();
    expect_pull(1105, moves ? 1 : 0);
    expect_slot(20, 0, 1'b1, 1120, 1124);
    if (moves) expect_slot(20, 1, 1'b1, 1616, 1620);
    else expect_slot(20, 1, 1'b1, 2120, 2124);
    end_test(name, stat_capped == 0);
  endtask

  // Two waiting blocks at PERIOD 16384. Block 1 caps block 0 at
  // 1096 + 2048 = 3144 and has its own deadline 9288. At 1200 PERIOD 2048
  // moves both to 2224. Block 1 is dropped once the port is free again.
  task automatic test_pull_both();
    string name = "pull of two blocks, both moved";
    begin_pull_test(name);
    set_port(16, 16384, 14, 14, 0, 0, 0);
    enable_all();
    place_block(16, 100);
    place_block(16, 1100);
    change_at(16, 2048, 1200);
    drain();
    expect_pull(1201, 2);
    expect_slot(16, 0, 1'b1, 2224, 2228);
    expect_slot(16, 1, 1'b1, 2224, 2260);
    end_test(name, stat_capped == 1);
  endtask

  // A ready event of port 9 in the pull's way
  // Port 40 waits with deadline 2144. Port 9's block is read at PERIOD 16384
  // (deadline 8489 or 8490) because control charges the new PERIOD only from
  // two cycles after the acceptance. The pull must wait for that block to
  // reach the queue and fire at 303, so the pick at 304 sees port 9 at 1324
  // or 1325 and the slot at 310 is port 9's. Firing earlier misses the block
  // and firing later leaves the pick to port 40. In the first case the event
  // comes in the cycle after the acceptance, in the second in the same cycle.
  task automatic test_pull_blocked(input bit second_stage);
    string  name = second_stage ? "pull behind a ready event in the second stage" :
        "pull behind a ready event in the first stage";
    longint accept = second_stage ? 301 : 300;
    begin_pull_test(name);
    set_port(9, 16384, 14, 14, 0, 0, 0);
    set_port(40, 4096, 14, 14, 0, 0, 0);
    enable_all();
    allow_miss = 1'b0;
    place_block(40, 100);
    place_block(9, 301);
    charge_lag = 2;
    change_at(9, 2048, accept);
    run_until(309);
    credit_mode = 1'b1;
    drain();
    expect_pull(303, 1);
    expect_slot(9, 0, 1'b0, 310, 310);
    expect_slot(40, 0, 1'b0, 311, 400);
    end_test(name, 1'b1);
  endtask

  // Ready events of other ports do not hold the pull
  // Port 9 waits with deadline 8288 and port 40 with 2192. Ports 41 and 42
  // have ready events at 300 and 301, around the acceptance at 300. The pull
  // fires at 301, the pick at 302 sees port 9 at 1324, and the slot at 308
  // is port 9's.
  task automatic test_pull_other_port();
    string name = "pull beside ready events of other ports";
    begin_pull_test(name);
    set_port(9, 16384, 14, 14, 0, 0, 0);
    set_port(40, 4096, 14, 14, 0, 0, 0);
    set_port(41, 16384, 14, 14, 0, 0, 0);
    set_port(42, 16384, 14, 14, 0, 0, 0);
    enable_all();
    allow_miss = 1'b0;
    place_block(9, 100);
    place_block(40, 148);
    place_block(41, 300);
    place_block(42, 301);
    change_at(9, 2048, 300);
    run_until(307);
    credit_mode = 1'b1;
    drain();
    expect_pull(301, 1);
    expect_slot(9, 0, 1'b0, 308, 308);
    expect_slot(40, 0, 1'b0, 309, 400);
    end_test(name, 1'b1);
  endtask

  // Pull in the cycle of a pop
  // Port 16 holds blocks 0 (capped to 3144) and 1 (9288). The change at 1200
  // fires its pull at 1201, which is also the issue decision of block 0,
  // because the credit rises in that cycle. Block 1 must move up with
  // the pulled deadline 2224 and be dropped there.
  task automatic test_pull_pop();
    string name = "pull in the cycle of a pop";
    begin_pull_test(name);
    set_port(16, 16384, 14, 14, 0, 0, 0);
    enable_all();
    place_block(16, 100);
    place_block(16, 1100);
    change_at(16, 2048, 1200);
    step();
    credit_mode = 1'b1;
    repeat (2) step();
    credit_mode = 1'b0;
    drain();
    expect_pull(1201, 1);
    expect_slot(16, 0, 1'b0, 1202, 1202);
    expect_slot(16, 1, 1'b1, 2224, 2228);
    end_test(name, stat_capped == 1);
  endtask

  // Pulled block issued ahead of others
  // Port 9 waits with deadline 8288 and twelve ports with slots of 86 cycles
  // wait with deadlines near 4292. The change at 300 pulls port 9 to 1324,
  // and when the credit returns at 400 port 9 must go first. Behind the
  // twelve long slots it would start past 1324.
  task automatic test_pull_issue();
    string name = "pulled block issued before its new deadline";
    begin_pull_test(name);
    set_port(9, 16384, 14, 14, 0, 0, 0);
    for (int q = 24; q < 36; q++) set_port(q, 8192, 86, 86, 0, 0, 0);
    enable_all();
    allow_miss = 1'b0;
    place_block(9, 100);
    for (int q = 24; q < 36; q++) place_block(q, 200 + 2 * (q - 24));
    change_at(9, 2048, 300);
    run_until(400);
    credit_mode = 1'b1;
    drain();
    expect_pull(301, 1);
    expect_slot(9, 0, 1'b0, 400, 420);
    for (int q = 24; q < 36; q++) expect_slot(q, 0, 1'b0, 400, 4292);
    end_test(name, 1'b1);
  endtask

  task automatic test_pulls();
    test_pull_empty();
    test_pull_one(1'b1);
    test_pull_one(1'b0);
    test_pull_two(1'b1);
    test_pull_two(1'b0);
    test_pull_both();
    test_pull_blocked(1'b0);
    test_pull_blocked(1'b1);
    test_pull_other_port();
    test_pull_pop();
    test_pull_issue();
  endtask

  // Queue case of the push and pop test, seen inside the port
  always @(posedge clk) begin
    if (!rst && u_dut.g_port[PUSH_POP_PORT].u_port.push && u_dut.g_port[PUSH_POP_PORT].u_port.pop &&
        u_dut.g_port[PUSH_POP_PORT].u_port.count_reg == 2'd1) begin
      push_pop_one++;
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (total_cycles > WATCHDOG_CYCLES) begin
      $display("FAIL watchdog after %0d cycles", total_cycles);
      $fatal(1, "cycle watchdog");
    end
  end

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("trace_from=%d", trace_from)) trace_from = 0;
    if (!$value$plusargs("trace_to=%d", trace_to)) trace_to = 0;
    tests_passed = 0;
    tests_failed = 0;
    total_cycles = 0;

    test_basic();
    test_ties();
    test_reference();
    test_refused_set();
    test_slow_port_at_limit();
    test_boundary();
    test_overrun();
    test_stop();
    test_push_pop_one();
    test_rate_increase();
    test_reference_sink();
    test_sink_stall();
    test_random_sets(16, 150000);
    for (int offset = 1; offset <= 4; offset++) test_stop_on_counter_write(offset);
    test_pulls();

    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0) $fatal(1, "scheduler unit test failed");
    $finish;
  end

endmodule
