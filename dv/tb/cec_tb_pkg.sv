// Testbench types, configuration arithmetic and a small random generator
`include "cec_defs.vh"

package cec_tb_pkg;

  import cec_model_pkg::*;

  typedef struct {
    int period;
    int nec;
    int nff;
    int nfb;
    int base;
    int mode;
    int pam;
    int decim;
    int freeze;
    int ec_start;
    int ec_final;
    int ff_start;
    int ff_final;
    int fb_start;
    int fb_final;
    int gear;
    int leak;
    int gain;
    int loop;
    int mon;
    int lock;
    int ref_tap;
    int hold;
  } cec_cfg_t;

  localparam int NUM_PORTS = `CEC_NUM_PORTS;
  localparam int POOL_WORDS = `CEC_POOL_WORDS;
  localparam int LOAD_LIMIT = int'(`CEC_LOAD_LIMIT);
  localparam int LOAD_ONE = int'(`CEC_LOAD_ONE);
  localparam int GAP_RESERVE = int'(`CEC_GAP_RESERVE);
  localparam int BLOCK_LEAD = `CEC_BLOCK_LEAD;

  // Register map
  localparam bit [15:0] REG_ID = `CEC_REG_ID;
  localparam bit [15:0] REG_STATUS = `CEC_REG_STATUS;
  localparam bit [15:0] REG_LOAD = `CEC_REG_LOAD;
  localparam bit [15:0] REG_BLOCKING = `CEC_REG_BLOCKING;
  localparam bit [15:0] REG_COMMIT = `CEC_REG_COMMIT;
  localparam bit [15:0] REG_COMMIT_STATUS = `CEC_REG_COMMIT_STATUS;
  localparam bit [15:0] REG_IRQ_STATUS = `CEC_REG_IRQ_STATUS;
  localparam bit [15:0] REG_IRQ_ENABLE = `CEC_REG_IRQ_ENABLE;
  localparam bit [15:0] REG_IRQ_PORTS_LO = `CEC_REG_IRQ_PORTS_LO;
  localparam bit [15:0] REG_IRQ_PORTS_HI = `CEC_REG_IRQ_PORTS_HI;
  localparam bit [15:0] REG_PERF_CYCLES = `CEC_REG_PERF_CYCLES;
  localparam bit [15:0] REG_PERF_BUSY = `CEC_REG_PERF_BUSY;
  localparam bit [15:0] REG_PERF_LANES = `CEC_REG_PERF_LANES;
  localparam bit [15:0] REG_PERF_CLEAR = `CEC_REG_PERF_CLEAR;
  localparam bit [15:0] PREG_PERIOD = 16'(`CEC_PREG_PERIOD);
  localparam bit [15:0] PREG_TAPS = 16'(`CEC_PREG_TAPS);
  localparam bit [15:0] PREG_POOL_BASE = 16'(`CEC_PREG_POOL_BASE);
  localparam bit [15:0] PREG_MODE = 16'(`CEC_PREG_MODE);
  localparam bit [15:0] PREG_STEP = 16'(`CEC_PREG_STEP);
  localparam bit [15:0] PREG_GEAR = 16'(`CEC_PREG_GEAR);
  localparam bit [15:0] PREG_GAIN = 16'(`CEC_PREG_GAIN);
  localparam bit [15:0] PREG_LOOP = 16'(`CEC_PREG_LOOP);
  localparam bit [15:0] PREG_STATUS = 16'(`CEC_PREG_STATUS);
  localparam bit [15:0] PREG_OVERRUNS = 16'(`CEC_PREG_OVERRUNS);
  localparam bit [15:0] PREG_MON = 16'(`CEC_PREG_MON);
  localparam bit [15:0] PREG_LOCK = 16'(`CEC_PREG_LOCK);
  localparam bit [15:0] STAT_BASE = `CEC_STAT_BASE;
  localparam int STAT_WORDS = `CEC_STAT_WORDS;
  localparam int STAT_ANSWER_MAX = `CEC_STAT_ANSWER_MAX;
  localparam bit [3:0] STAT_LIVE_GAIN = `CEC_STAT_LIVE_GAIN;
  localparam bit [3:0] STAT_AFE_GAIN = `CEC_STAT_AFE_GAIN;
  localparam bit [3:0] STAT_PHASE_POS = `CEC_STAT_PHASE_POS;
  localparam bit [3:0] STAT_LOOP_INTEG = `CEC_STAT_LOOP_INTEG;
  localparam bit [3:0] STAT_LOOP_ACC = `CEC_STAT_LOOP_ACC;
  localparam bit [3:0] STAT_MSE = `CEC_STAT_MSE;
  localparam bit [3:0] STAT_RES_POWER = `CEC_STAT_RES_POWER;
  localparam bit [3:0] STAT_EST_POWER = `CEC_STAT_EST_POWER;
  localparam bit [3:0] STAT_CONV = `CEC_STAT_CONV;
  localparam bit [3:0] STAT_LOCK = `CEC_STAT_LOCK;
  localparam bit [15:0] POOL_WINDOW = `CEC_POOL_WIN_BASE;
  localparam bit [31:0] ID_VALUE = `CEC_ID_VALUE;

  // Commit results and reasons
  localparam int RESULT_IDLE = int'(`CEC_COMMIT_IDLE);
  localparam int RESULT_EVAL = int'(`CEC_COMMIT_EVAL);
  localparam int RESULT_ACCEPT = int'(`CEC_COMMIT_ACCEPT);
  localparam int RESULT_REFUSE = int'(`CEC_COMMIT_REFUSE);
  localparam int REASON_NONE = int'(`CEC_REASON_NONE);
  localparam int REASON_RANGE = int'(`CEC_REASON_RANGE);
  localparam int REASON_ALIGN = int'(`CEC_REASON_ALIGN);
  localparam int REASON_POOL = int'(`CEC_REASON_POOL);
  localparam int REASON_OVERLAP = int'(`CEC_REASON_OVERLAP);
  localparam int REASON_INPLACE = int'(`CEC_REASON_INPLACE);
  localparam int REASON_LOAD = int'(`CEC_REASON_LOAD);
  localparam int REASON_BLOCKING = int'(`CEC_REASON_BLOCKING);
  localparam int REASON_BUSY = int'(`CEC_REASON_BUSY);
  localparam int REASON_CLEARING = int'(`CEC_REASON_CLEARING);

  function automatic bit [15:0] port_reg(int port, bit [15:0] offset);
    return `CEC_PORT_REG_BASE + 16'(port) * `CEC_PORT_REG_STRIDE + offset;
  endfunction

  function automatic bit [15:0] stat_reg(int port, bit [3:0] word);
    return STAT_BASE + 16'(port) * `CEC_PORT_REG_STRIDE + 16'(4 * word);
  endfunction

  function automatic int ceil_div(int num, int den);
    return (num + den - 1) / den;
  endfunction

  function automatic int ceil_div64(longint num, longint den);
    return int'((num + den - 1) / den);
  endfunction

  function automatic int max2(int a, int b);
    return (a > b) ? a : b;
  endfunction

  function automatic int min2(int a, int b);
    return (a < b) ? a : b;
  endfunction

  // Region and slot arithmetic
  function automatic int cfg_rows(cec_cfg_t cfg);
    return max2(max2(ceil_div(cfg.nec, 6), ceil_div(cfg.nff, 2)),
                ceil_div(cfg.nec + cfg.nff + cfg.nfb, 8));
  endfunction

  function automatic int cfg_len(cec_cfg_t cfg);
    int rows;
    int len;
    rows = cfg_rows(cfg);
    len  = (cfg.decim == 0) ? max2(8, 2 * rows) : max2(8, rows);
    return len + (len % 2);
  endfunction

  function automatic int cfg_reserve(cec_cfg_t cfg);
    return 16 * ceil_div(cfg_rows(cfg), 2);
  endfunction

  function automatic int slot_load(int len, int period);
    return ceil_div64(longint'(len) * 131072, longint'(period));
  endfunction

  function automatic int cfg_load(cec_cfg_t cfg);
    return slot_load(cfg_len(cfg), cfg.period);
  endfunction

  function automatic int blocking_term(int len_max, int period_min);
    return ceil_div64((longint'(len_max) + longint'(BLOCK_LEAD)) * 131072, longint'(period_min));
  endfunction

  function automatic bit regions_overlap(int base_a, int size_a, int base_b, int size_b);
    return (base_a < base_b + size_b) && (base_b < base_a + size_a);
  endfunction

  function automatic bit cfg_in_range(cec_cfg_t cfg);
    return cfg.period >= 1024 && cfg.period <= 48000 && cfg.nec >= 16 && cfg.nec <= 256 && cfg.nff >= 8 &&
        cfg.nff <= 48 && cfg.nfb <= 16 && cfg.mode != 3 && cfg.ec_start <= cfg.ec_final &&
        cfg.ff_start <= cfg.ff_final && cfg.fb_start <= cfg.fb_final;
  endfunction

  function automatic bit cfg_same_taps(cec_cfg_t a, cec_cfg_t b);
    return a.nec == b.nec && a.nff == b.nff && a.nfb == b.nfb;
  endfunction

  // Register images
  function automatic bit [31:0] taps_word(cec_cfg_t cfg);
    return {3'd0, 5'(cfg.nfb), 2'd0, 6'(cfg.nff), 7'd0, 9'(cfg.nec)};
  endfunction

  function automatic bit [31:0] mode_word(cec_cfg_t cfg);
    return {
      9'd0,
      1'(cfg.hold),
      6'(cfg.ref_tap),
      1'd0,
      3'(cfg.freeze),
      2'd0,
      2'(cfg.decim),
      2'd0,
      2'(cfg.pam),
      2'd0,
      2'(cfg.mode)
    };
  endfunction

  function automatic bit [31:0] step_word(cec_cfg_t cfg);
    return {
      2'd0,
      5'(cfg.fb_final),
      5'(cfg.fb_start),
      5'(cfg.ff_final),
      5'(cfg.ff_start),
      5'(cfg.ec_final),
      5'(cfg.ec_start)
    };
  endfunction

  function automatic bit [31:0] gear_word(cec_cfg_t cfg);
    return {11'd0, 5'(cfg.leak), 16'(cfg.gear)};
  endfunction

  function automatic bit [31:0] lock_word(int window, int center);
    return {16'(center), 10'd0, 6'(window)};
  endfunction

  // Starting configuration of the tests (the reference load, echo steps 7 to 12)
  function automatic cec_cfg_t cfg_default();
    cec_cfg_t cfg;
    cfg.period = 1536;
    cfg.nec = 80;
    cfg.nff = 24;
    cfg.nfb = 8;
    cfg.base = 0;
    cfg.mode = 0;
    cfg.pam = 2;
    cfg.decim = 1;
    cfg.freeze = 0;
    cfg.ec_start = 7;
    cfg.ec_final = 12;
    cfg.ff_start = 14;
    cfg.ff_final = 18;
    cfg.fb_start = 10;
    cfg.fb_final = 14;
    cfg.gear = 1024;
    cfg.leak = 0;
    cfg.gain = 256;
    cfg.loop = 0;
    cfg.mon = 0;
    cfg.lock = 0;
    cfg.ref_tap = 0;
    cfg.hold = 0;
    return cfg;
  endfunction

  function automatic string cfg_text(cec_cfg_t cfg);
    return $sformatf(
        "period %0d taps (%0d,%0d,%0d) base %0d mode %0d pam %0d decim %0d freeze %0d",
        cfg.period,
        cfg.nec,
        cfg.nff,
        cfg.nfb,
        cfg.base,
        cfg.mode,
        cfg.pam,
        cfg.decim,
        cfg.freeze
    );
  endfunction

  // Xorshift generator, so every stream depends on the seed alone
  function automatic int unsigned xorshift(int unsigned state);
    int unsigned value;
    value = (state == 0) ? 32'h9e37_79b9 : state;
    value ^= value << 13;
    value ^= value >> 17;
    value ^= value << 5;
    return value;
  endfunction

  function automatic int unsigned seed_mix(int unsigned seed, int unsigned stream);
    int unsigned value;
    value = seed * 32'h9e37_79b9 + stream * 32'h85eb_ca6b + 32'h2545_f491;
    value = xorshift(value);
    return xorshift(value);
  endfunction

  // Shared between the bus modules and the environment
  int sink_ready_percent = 100;
  bit sink_stall = 0;
  int unsigned sink_seed = 1;

  // Engine events for the status checks, recorded by cec_status_tap. A netlist build has no tap, and then
  // tap_bound stays low and every status word check fails.
  typedef struct {
    longint cycle;
    int port;
    int word;
    bit behind;
  } stat_request_t;

  bit tap_bound = 0;
  longint tap_done[NUM_PORTS][$];
  longint tap_stop[NUM_PORTS][$];
  stat_request_t tap_requests[$];

  `include "cec_tb_plant.svh"

cec_tb_plant plant;

  `include "cec_tb_env.svh"
  `include "cec_tb_tests.svh"

endpackage
