/* Crocus-EC bit-exact fixed-point model */
#include "cec_model.h"

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define SYMS CEC_MODEL_SYMS
#define NEC_MAX 256
#define NFF_MAX 48
#define NFB_MAX 16
#define GEAR_MAX 31
#define CLIP_HOLD 6

/* Symbol history ring, long enough for every window of a slot and its gradient */
#define HIST_LEN 512
#define HIST_MASK (HIST_LEN - 1)

/* Formats */
#define RX_W 16
#define TX_W 6
#define COEF_W 24
#define EC_DROP 4
#define FF_DROP 6
#define FB_DROP 6
#define ACC_W 40
#define Z_W 24
#define FF_ROUND 11
#define GZ_ROUND 12
#define Y_W 24
#define Y_FRAC 16
#define ERR_W 24
#define GERR_W 20
#define SOFT_W 16
#define SOFT_ROUND 8

#define MODE_OFF 0
#define MODE_TRAIN 1
#define MODE_DATA 2

#define FREEZE_EC 1
#define FREEZE_FF 2
#define FREEZE_FB 4

struct port_state {
  int enabled;

  /* active configuration */
  int period;
  int nec;
  int nff;
  int nfb;
  int base;
  int mode;
  int pam_code;
  int decim_code;
  int freeze;
  int ec_start;
  int ec_final;
  int ff_start;
  int ff_final;
  int fb_start;
  int fb_final;
  int gear_interval;
  int leak;
  int gain;
  int rows;
  int ec_addr[NEC_MAX];
  int ff_addr[NFF_MAX];
  int fb_addr[NFB_MAX];

  /* block counters */
  long long block;
  int cfg_first;
  int gear;
  int gear_count;

  /* history, indexed by symbol number since enable */
  int tx_hist[HIST_LEN];
  int rx_hist[HIST_LEN];
  int dec_hist[HIST_LEN];

  /* feedback state of the last block */
  int err[SYMS];
  int mark_dropped;
  int mark_clipped;
  int mark_farend;

  /* blocks still held clipped after the last block with a clipped sample */
  int hold_left;

  int flags;
  int last_z[SYMS];
  int last_est[SYMS];
};

static int32_t pool[CEC_MODEL_POOL_WORDS];
static struct port_state ports[CEC_MODEL_PORTS];

static void fail(const char *message, long long value) {
  fprintf(stderr, "cec_model: %s (%lld)\n", message, value);
  abort();
}

static struct port_state *port_get(int port) {
  if (port < 0 || port >= CEC_MODEL_PORTS) fail("port out of range", port);
  return &ports[port];
}

/* Arithmetic primitives */

static long long sign_extend(long long value, int width) {
  long long mask = (1LL << width) - 1;
  long long sign = 1LL << (width - 1);
  value &= mask;
  return (value & sign) ? value - (1LL << width) : value;
}

/* Floor shift, written out so that it does not rely on the compiler's signed shift. */
static long long asr(long long value, int shift) {
  if (shift == 0) return value;
  return value >= 0 ? value >> shift : ~((~value) >> shift);
}

long long cec_model_rnd(long long value, int shift) {
  if (shift == 0) return value;
  return asr(value + (1LL << (shift - 1)), shift);
}

/* Round half to even, for the coefficient update only. A tie rounding up would
   push every tap upward whenever its gradient sits at half a step. */
long long cec_model_rnd_even(long long value, int shift) {
  if (shift == 0) return value;
  return asr(value + (1LL << (shift - 1)) - 1 + (asr(value, shift) & 1), shift);
}

long long cec_model_sat(long long value, int width, int *clamped) {
  long long max = (1LL << (width - 1)) - 1;
  long long min = -(1LL << (width - 1));
  if (value > max) {
    *clamped = 1;
    return max;
  }
  if (value < min) {
    *clamped = 1;
    return min;
  }
  return value;
}

static void check_acc(long long value, const char *what) {
  if (value >= (1LL << (ACC_W - 1)) || value < -(1LL << (ACC_W - 1))) fail(what, value);
}

int cec_model_slice(long long y, int pam_code) {
  int top = (4 << pam_code) - 1;
  long long q = 2 * asr(y, Y_FRAC + 1) + 1;
  if (q > top) q = top;
  if (q < -top) q = -top;
  return (int)q;
}

int cec_model_lms_word(int word, long long grad, int step, int leak, int sign, int no_grad, int *sat) {
  long long coef = sign_extend(word, COEF_W);
  long long delta = no_grad ? 0 : cec_model_rnd_even(grad, step);
  long long leak_term = leak == 0 ? 0 : asr(coef, leak);
  int clamped = 0;
  long long next;

  check_acc(grad, "gradient sum exceeds 40 bits");
  next = cec_model_sat(coef - leak_term + sign * delta, COEF_W, &clamped);
  *sat = clamped;
  return (int)next;
}

/* Row format */

static int ceil_div(int a, int b) { return (a + b - 1) / b; }

int cec_model_rows(int nec, int nff, int nfb) {
  int rows = ceil_div(nec, 6);
  if (ceil_div(nff, 2) > rows) rows = ceil_div(nff, 2);
  if (ceil_div(nec + nff + nfb, 8) > rows) rows = ceil_div(nec + nff + nfb, 8);
  return rows;
}

int cec_model_word_tap(int nec, int nff, int nfb, int offset, int *index) {
  int row = offset / 8;
  int word = offset % 8;
  int free_before = 0;
  int c, w;

  if (word < 6 && 6 * row + word < nec) {
    *index = 6 * row + word;
    return CEC_MODEL_KIND_EC;
  }
  if (word >= 6 && 2 * row + word - 6 < nff) {
    *index = 2 * row + word - 6;
    return CEC_MODEL_KIND_FF;
  }

  /* free words in scan order ahead of this one */
  for (c = 0; c <= row; c++) {
    for (w = 0; w < 8; w++) {
      int is_free = w < 6 ? 6 * c + w >= nec : 2 * c + w - 6 >= nff;
      if (c == row && w == word) break;
      if (is_free) free_before++;
    }
  }
  if (free_before < nfb) {
    *index = free_before + 1;
    return CEC_MODEL_KIND_FB;
  }
  *index = -1;
  return CEC_MODEL_KIND_PAD;
}

static void build_layout(struct port_state *p) {
  int offset, index;

  p->rows = cec_model_rows(p->nec, p->nff, p->nfb);
  if (p->base < 0 || p->base + 8 * p->rows > CEC_MODEL_POOL_WORDS) fail("region outside the pool", p->base);
  for (offset = 0; offset < 8 * p->rows; offset++) {
    switch (cec_model_word_tap(p->nec, p->nff, p->nfb, offset, &index)) {
      case CEC_MODEL_KIND_EC: p->ec_addr[index] = p->base + offset; break;
      case CEC_MODEL_KIND_FF: p->ff_addr[index] = p->base + offset; break;
      case CEC_MODEL_KIND_FB: p->fb_addr[index - 1] = p->base + offset; break;
      default: break;
    }
  }
}

/* Pool */

void cec_model_init(void) {
  memset(pool, 0, sizeof(pool));
  memset(ports, 0, sizeof(ports));
  cec_loops_init();
  cec_model_mon_init();
}

void cec_model_pool_write(int addr, int data) {
  if (addr < 0 || addr >= CEC_MODEL_POOL_WORDS) fail("pool write address out of range", addr);
  pool[addr] = data & 0xffffff;
}

int cec_model_pool_read(int addr) {
  if (addr < 0 || addr >= CEC_MODEL_POOL_WORDS) fail("pool read address out of range", addr);
  return pool[addr];
}

static long long coef_at(int addr) { return sign_extend(pool[addr], COEF_W); }

/* History, zero before enable */

static int hist_at(const int *line, long long n) { return n < 0 ? 0 : line[n & HIST_MASK]; }

static int append_block(struct port_state *p, const int rx[8], const int tx[8]) {
  long long n0 = 8 * p->block;
  int clip = 0;
  int s;

  for (s = 0; s < SYMS; s++) {
    int sample = (int)sign_extend(rx[s], RX_W);
    p->rx_hist[(n0 + s) & HIST_MASK] = sample;
    p->tx_hist[(n0 + s) & HIST_MASK] = (int)sign_extend(tx[s], TX_W);
    p->dec_hist[(n0 + s) & HIST_MASK] = 0;
    if (sample == 32767 || sample == -32768) clip = 1;
  }
  return clip;
}

/* A block with a clipped sample of its own starts the hold, and a held block counts down without starting one. */
static int hold_clip(struct port_state *p, int own_clip) {
  int held = p->hold_left > 0;
  if (own_clip) p->hold_left = CLIP_HOLD;
  else if (held) p->hold_left--;
  return own_clip || held;
}

/* Block counters, dropped blocks included */
static void end_block(struct port_state *p) {
  p->block++;
  p->cfg_first = 0;
  if (p->gear_interval != 0) {
    p->gear_count++;
    if (p->gear_count >= p->gear_interval) {
      p->gear_count = 0;
      if (p->gear < GEAR_MAX) p->gear++;
    }
  }
}

/* Configuration */

void cec_model_configure(int port, int period, int nec, int nff, int nfb, int base, int mode, int pam_code,
                         int decim_code, int freeze, int ec_start, int ec_final, int ff_start, int ff_final,
                         int fb_start, int fb_final, int gear_interval, int leak, int gain) {
  struct port_state *p = port_get(port);
  int flags = p->flags;

  if (mode == MODE_OFF) {
    p->enabled = 0;
    p->mode = MODE_OFF;
    return;
  }
  if (nec < 1 || nec > NEC_MAX || nff < 1 || nff > NFF_MAX || nfb < 0 || nfb > NFB_MAX)
    fail("tap lengths out of range", port);
  if (mode != MODE_TRAIN && mode != MODE_DATA) fail("mode out of range", mode);

  /* Enabling starts from a clean history and gear, and the sticky flags survive. */
  if (!p->enabled) {
    memset(p, 0, sizeof(*p));
    p->enabled = 1;
    p->flags = flags;
    cec_loops_enable(port);
  } else {
    p->cfg_first = 1;
  }

  p->period = period;
  p->nec = nec;
  p->nff = nff;
  p->nfb = nfb;
  p->base = base;
  p->mode = mode;
  p->pam_code = pam_code & 3;
  p->decim_code = decim_code & 3;
  p->freeze = freeze & 7;
  p->ec_start = ec_start & 31;
  p->ec_final = ec_final & 31;
  p->ff_start = ff_start & 31;
  p->ff_final = ff_final & 31;
  p->fb_start = fb_start & 31;
  p->fb_final = fb_final & 31;
  p->gear_interval = gear_interval & 0xffff;
  p->leak = leak & 31;
  p->gain = gain & 0x3ffff;
  build_layout(p);
}

/* Slot: filter, decide, adapt */

static int step_of(int start, int final, int gear) { return start + gear < final ? start + gear : final; }

static void adapt(struct port_state *p, int no_grad) {
  long long n_prev = 8 * (p->block - 1);
  int decim = 1 << p->decim_code;
  /* Echo taps adapt on levels scaled to +-1, which adds P + 1 to their shift. */
  int ec_step = step_of(p->ec_start, p->ec_final, p->gear) + p->pam_code + 1;
  int ff_step = step_of(p->ff_start, p->ff_final, p->gear);
  int fb_step = step_of(p->fb_start, p->fb_final, p->gear);
  int i, s, sat;

  if (!(p->freeze & FREEZE_EC)) {
    for (i = 0; i < p->nec; i++) {
      long long grad = 0;
      for (s = 0; s < SYMS; s += decim) grad += (long long)p->err[s] * hist_at(p->tx_hist, n_prev + s - i);
      pool[p->ec_addr[i]] =
          cec_model_lms_word(pool[p->ec_addr[i]], grad, ec_step, p->leak, 1, no_grad, &sat) & 0xffffff;
      if (sat) p->flags |= CEC_MODEL_FLAG_SAT;
    }
  }

  if (!(p->freeze & FREEZE_FF)) {
    for (i = 0; i < p->nff; i++) {
      long long grad = 0;
      if (cec_loops_held_tap((int)(p - ports), p->mode, i)) continue;
      for (s = 0; s < SYMS; s += decim) grad += (long long)p->err[s] * hist_at(p->rx_hist, n_prev + s - i);
      pool[p->ff_addr[i]] =
          cec_model_lms_word(pool[p->ff_addr[i]], grad, ff_step, p->leak, -1, no_grad, &sat) & 0xffffff;
      if (sat) p->flags |= CEC_MODEL_FLAG_SAT;
    }
  }

  if (!(p->freeze & FREEZE_FB)) {
    for (i = 0; i < p->nfb; i++) {
      long long grad = 0;
      for (s = 0; s < SYMS; s += decim) grad += (long long)p->err[s] * hist_at(p->dec_hist, n_prev + s - (i + 1));
      pool[p->fb_addr[i]] =
          cec_model_lms_word(pool[p->fb_addr[i]], grad, fb_step, p->leak, 1, no_grad, &sat) & 0xffffff;
      if (sat) p->flags |= CEC_MODEL_FLAG_SAT;
    }
  }
}

void cec_model_block(int port, const int rx[8], const int tx[8], int dec[8], int soft[8], int user[8]) {
  struct port_state *p = port_get(port);
  long long n0;
  int no_grad, clip, comp_sat, restart, farend, s, i, j;
  int eg[SYMS];
  int rx_comp[SYMS];
  int gain = cec_loops_gain(port, p->mode, p->gain);

  if (!p->enabled) fail("block for a port that is off", port);
  n0 = 8 * p->block;
  no_grad = p->block == 0 || p->cfg_first || p->mark_dropped || p->mark_clipped || p->mark_farend;
  clip = hold_clip(p, cec_loops_receive(port, p->block, rx, rx_comp, &comp_sat));
  (void)append_block(p, rx_comp, tx);
  if (comp_sat) p->flags |= CEC_MODEL_FLAG_SAT;
  restart = p->block == 0 || p->cfg_first;

  for (s = 0; s < SYMS; s++) {
    long long n = n0 + s;
    long long ec_acc = 0, ff_acc = 0, fb_acc = 0;
    long long est, z, gz, y, e, q, d;
    int sat = 0, est_sat = 0;

    /* feed-forward filters with the words as read */
    for (i = 0; i < p->nec; i++) ec_acc += hist_at(p->tx_hist, n - i) * asr(coef_at(p->ec_addr[i]), EC_DROP);
    for (i = 0; i < p->nff; i++) ff_acc += hist_at(p->rx_hist, n - i) * asr(coef_at(p->ff_addr[i]), FF_DROP);
    check_acc(ec_acc, "echo accumulator exceeds 40 bits");
    check_acc(ff_acc, "equalizer accumulator exceeds 40 bits");
    est = cec_model_sat(cec_model_rnd(ec_acc, p->pam_code), Z_W, &est_sat);
    z = cec_model_sat(cec_model_rnd(ff_acc, FF_ROUND) - cec_model_rnd(ec_acc, p->pam_code), Z_W, &sat);

    /* gain, feedback and slicer */
    gz = cec_model_sat(cec_model_rnd((long long)gain * z, GZ_ROUND), Y_W, &sat);
    for (j = 1; j <= p->nfb; j++) fb_acc += asr(coef_at(p->fb_addr[j - 1]), FB_DROP) * hist_at(p->dec_hist, n - j);
    check_acc(fb_acc, "feedback accumulator exceeds 40 bits");
    y = cec_model_sat(gz - fb_acc, Y_W, &sat);
    q = cec_model_slice(y, p->pam_code);
    d = p->mode == MODE_DATA ? q : 0;
    e = cec_model_sat(y - d * (1LL << Y_FRAC), ERR_W, &sat);
    eg[s] = (int)cec_model_sat(e, GERR_W, &sat);
    soft[s] = (int)cec_model_sat(cec_model_rnd(y, SOFT_ROUND), SOFT_W, &sat);
    dec[s] = (int)q;
    p->dec_hist[n & HIST_MASK] = (int)d;

    p->last_z[s] = (int)z;
    p->last_est[s] = (int)est;
    sat |= est_sat;
    if (sat) p->flags |= CEC_MODEL_FLAG_SAT;
    user[s] = (int)(p->block & 15) | (clip << 4) | (sat << 5) | ((p->mode == MODE_TRAIN) << 6);
  }

  p->flags |= cec_model_mon_block(port, restart, p->mode, clip, p->last_z, p->last_est, eg, &farend);

  /* Update only after all eight symbols are filtered, so block k sees the words as slot k-1 left them. */
  adapt(p, no_grad);

  /* feedback state of this block */
  memcpy(p->err, eg, sizeof(eg));
  p->mark_dropped = 0;
  p->mark_clipped = clip;
  p->mark_farend = farend;
  if (clip) p->flags |= CEC_MODEL_FLAG_CLIP;
  p->flags |= cec_loops_block(port, p->block, p->mode, p->pam_code, p->mark_clipped, p->mark_farend, gain, p->gain,
                              soft, dec);
  end_block(p);
}

void cec_model_drop(int port, const int rx[8], const int tx[8]) {
  struct port_state *p = port_get(port);

  int rx_comp[SYMS];
  int comp_sat, clip;

  if (!p->enabled) fail("drop for a port that is off", port);
  cec_model_mon_drop(port, p->block == 0 || p->cfg_first);
  clip = hold_clip(p, cec_loops_receive(port, p->block, rx, rx_comp, &comp_sat));
  if (clip) p->flags |= CEC_MODEL_FLAG_CLIP;
  (void)append_block(p, rx_comp, tx);
  if (comp_sat) p->flags |= CEC_MODEL_FLAG_SAT;
  cec_loops_drop(port);
  memset(p->err, 0, sizeof(p->err));
  p->mark_dropped = 1;
  p->mark_clipped = clip;
  p->mark_farend = 0;
  p->flags |= CEC_MODEL_FLAG_OVERRUN;
  end_block(p);
}

/* Flags and measurements */

int cec_model_flags(int port) { return port_get(port)->flags; }

void cec_model_clear_flags(int port, int mask) { port_get(port)->flags &= ~mask; }

void cec_model_last_z(int port, int z[8], int est[8]) {
  struct port_state *p = port_get(port);
  memcpy(z, p->last_z, sizeof(p->last_z));
  memcpy(est, p->last_est, sizeof(p->last_est));
}

int cec_model_gear(int port) { return port_get(port)->gear; }

int cec_model_clip_hold(void) { return CLIP_HOLD; }
