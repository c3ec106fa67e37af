/* Crocus-EC double-precision model */
#include "cec_model_double.h"

#include <math.h>
#include <stdlib.h>
#include <string.h>

#define SYMS 8
#define HIST_MASK (CEC_DOUBLE_HIST_LEN - 1)
#define GEAR_MAX 31
#define RX_FULL 32768.0

#define MODE_OFF 0
#define MODE_TRAIN 1
#define MODE_DATA 2

#define FREEZE_EC 1
#define FREEZE_FF 2
#define FREEZE_FB 4

/* The bit-exact update adds rnd(G, step) to a stored word. In real units
   that is 2^-step times the gradient, scaled by the word, error and regressor
   formats: echo 2^(16-23), equalizer 2^(16+15-22), feedback 2^(16-22). */
#define EC_SCALE_LOG2 (-7)
#define FF_SCALE_LOG2 9
#define FB_SCALE_LOG2 (-6)

void cec_double_reset(struct cec_double_port *port) {
  memset(port, 0, sizeof(*port));
  port->clip_hold = CEC_DOUBLE_CLIP_HOLD;
}

void cec_double_configure(struct cec_double_port *port, const struct cec_double_config *cfg) {
  if (cfg->mode == MODE_OFF) {
    port->enabled = 0;
    port->cfg.mode = MODE_OFF;
    return;
  }

  if (!port->enabled) {
    port->enabled = 1;
    port->gain = cfg->gain;
    port->integ = 0.0;
    port->acc = 0.0;
    port->n = 0;
    port->rx_n = 0;
    memset(port->rx_delta, 0, sizeof(port->rx_delta));
    port->phase_pos = 0;
    port->have_last = 0;
    port->drops = 0;
    port->gain_valid = 0;
    port->command = 0;
    port->edge = 0;
    port->clamp = 0;
    port->refused = 0;
    port->last_phase = 0;
    port->block = 0;
    port->cfg_first = 0;
    port->gear = 0;
    port->gear_count = 0;
    memset(port->tx_hist, 0, sizeof(port->tx_hist));
    memset(port->rx_hist, 0, sizeof(port->rx_hist));
    memset(port->dec_hist, 0, sizeof(port->dec_hist));
    memset(port->err, 0, sizeof(port->err));
    port->mark_dropped = 0;
    port->mark_clipped = 0;
    port->hold_left = 0;
  } else {
    port->cfg_first = 1;
  }
  port->cfg = *cfg;
}

static int step_of(int start, int final, int gear) { return start + gear < final ? start + gear : final; }

static int slice(double y, int pam_code) {
  int top = (4 << pam_code) - 1;
  int q = 2 * (int)floor(y / 2.0) + 1;
  if (q > top) q = top;
  if (q < -top) q = -top;
  return q;
}

static int tx_at(const struct cec_double_port *p, long long n) { return n < 0 ? 0 : p->tx_hist[n & HIST_MASK]; }
static double rx_at(const struct cec_double_port *p, long long n) { return n < 0 ? 0.0 : p->rx_hist[n & HIST_MASK]; }
static int dec_at(const struct cec_double_port *p, long long n) { return n < 0 ? 0 : p->dec_hist[n & HIST_MASK]; }

static int append_block(struct cec_double_port *p, const int rx[8], const int tx[8]) {
  long long n0 = 8 * p->block;
  int clip = 0;
  int peak = 0;
  int s;

  /* gain steps reach the receive path three blocks after the block that caused them */
  p->rx_n += p->rx_delta[p->block & 3];
  p->rx_delta[p->block & 3] = 0;

  /* A compensated sample past full scale clips the block as a full-scale bus sample does. It is not
     clamped here. */
  for (s = 0; s < SYMS; s++) {
    int sample = ((rx[s] & 0xffff) ^ 0x8000) - 0x8000;
    int level = ((tx[s] & 63) ^ 32) - 32;
    double scaled = sample * pow(2.0, -p->rx_n / 4.0);
    if (abs(sample) > peak) peak = abs(sample);
    p->rx_hist[(n0 + s) & HIST_MASK] = scaled / RX_FULL;
    p->tx_hist[(n0 + s) & HIST_MASK] = level;
    p->dec_hist[(n0 + s) & HIST_MASK] = 0;
    if (sample == 32767 || sample == -32768 || scaled >= 32767.5 || scaled < -32768.5) clip = 1;
  }
  p->peak = (peak > 32767 ? 32767 : peak) >> 11;
  return clip;
}

/* Same rules as the bit-exact loops: precursor error and PI filter with the phase window, AGC against the mean
   level, AFE step from the raw peak with the hold-off of two blocks */
static void loops(struct cec_double_port *p, int clip, double gain, const int dec[8], const double soft[8]) {
  unsigned w = (unsigned)p->cfg.loop;
  int seq = (int)(p->block & 15);
  double prev_soft = p->have_last && p->drops == 0 ? p->last_soft : 0.0;
  int prev_dec = p->have_last && p->drops == 0 ? p->last_dec : 0;
  int held_off = p->gain_valid && p->drops < 2 && ((seq - p->gain_seq) & 15) >= 1 && ((seq - p->gain_seq) & 15) <= 2;
  int gain_cmd = 0;
  int s;

  p->command = 0;
  p->refused = 0;
  if (p->cfg.mode == MODE_DATA) {
    p->gain = gain;
    if (!clip && ((w >> 28) & 1)) {
      double mm = 0.0;
      double threshold = ldexp(1.0, (w >> 15) & 31);
      double share = threshold - floor(threshold / 2.0);
      for (s = 0; s < SYMS; s++) {
        double error_before = s == 0 ? prev_soft - prev_dec : soft[s - 1] - dec[s - 1];
        mm -= 256.0 * error_before * dec[s];
      }
      p->integ += ldexp(mm, -((w >> 5) & 31));
      p->acc += ldexp(mm, -(w & 31)) + p->integ;
      if (p->acc >= threshold || p->acc <= -threshold) {
        int later = p->acc >= threshold;
        int window = p->cfg.lock & 63;
        int offset = (((p->phase_pos - (int)(((unsigned)p->cfg.lock >> 16) & 0xffff)) & 0xffff) ^ 0x8000) - 0x8000;
        p->refused = window > 0 && (later ? offset >= window : offset <= -window);
        p->acc += later ? -share : share;
        if (!p->refused) {
          p->command |= later ? 1 : 3;
          p->phase_pos += later ? 1 : -1;
        } else {
          p->integ = later ? fmin(p->integ, 0.0) : fmax(p->integ, 0.0);
        }
        p->edge = p->refused;
      }
    }
    if (!clip && ((w >> 29) & 1)) {
      double level = 0.0;
      double next;
      for (s = 0; s < SYMS; s++) level += 256.0 * (ldexp(1.0, p->cfg.pam_code + 1) - fabs(soft[s]));
      next = gain + ldexp(level, -((w >> 10) & 31)) * (p->cfg.agc_gain_ref > 0.0 ? gain / p->cfg.agc_gain_ref : 1.0);
      p->clamp = next < 1.0 || next > 262143.0;
      p->gain = fmin(fmax(next, 1.0), 262143.0);
    }
    if (!held_off && ((w >> 30) & 1)) {
      if (p->peak >= (int)((w >> 24) & 15) && p->n > -8) {
        gain_cmd = 3;
        p->n--;
        p->rx_delta[(p->block + 3) & 3]--;
      } else if (!clip && p->peak < (int)((w >> 20) & 15) && p->n < 7) {
        gain_cmd = 1;
        p->n++;
        p->rx_delta[(p->block + 3) & 3]++;
      }
    }
  }
  p->command |= gain_cmd << 2;
  p->last_phase = (p->command & 3) == 1 ? 1 : (p->command & 3) == 3 ? -1 : 0;
  if (gain_cmd) {
    p->gain_seq = seq;
    p->gain_valid = 1;
  } else if (!held_off) {
    p->gain_valid = 0;
  }
  p->have_last = 1;
  p->drops = 0;
  p->last_soft = soft[SYMS - 1];
  p->last_dec = dec[SYMS - 1];
}

/* A block with a clipped sample of its own starts the hold, and a held block counts down without starting one */
static int hold_clip(struct cec_double_port *p, int own_clip) {
  int held = p->hold_left > 0;
  if (own_clip) p->hold_left = p->clip_hold;
  else if (held) p->hold_left--;
  return own_clip || held;
}

static void end_block(struct cec_double_port *p) {
  p->block++;
  p->cfg_first = 0;
  if (p->cfg.gear_interval != 0) {
    p->gear_count++;
    if (p->gear_count >= p->cfg.gear_interval) {
      p->gear_count = 0;
      if (p->gear < GEAR_MAX) p->gear++;
    }
  }
}

/* The reference tap REF keeps its word in data mode with HOLD, and with PLL_ON so do the taps before it */
static int held_tap(const struct cec_double_config *c, int i) {
  if (!c->hold || c->mode != MODE_DATA) return 0;
  return i == c->ref || (i < c->ref && (((unsigned)c->loop >> 28) & 1));
}

static double leaked(double coef, int leak) { return leak == 0 ? coef : coef - ldexp(coef, -leak); }

static double ec_at(const double *ec, int nec, int i) { return i < 0 || i >= nec ? 0.0 : ec[i]; }

static void adapt(struct cec_double_port *p, int no_grad, int follow) {
  const struct cec_double_config *c = &p->cfg;
  long long n_prev = 8 * (p->block - 1);
  int decim = 1 << c->decim_code;
  double ec_mu = ldexp(1.0, EC_SCALE_LOG2 - step_of(c->ec_start, c->ec_final, p->gear) - 2 * (c->pam_code + 1));
  double ff_mu = ldexp(1.0, FF_SCALE_LOG2 - step_of(c->ff_start, c->ff_final, p->gear));
  double fb_mu = ldexp(1.0, FB_SCALE_LOG2 - step_of(c->fb_start, c->fb_final, p->gear));
  int i, s;

  if (no_grad) ec_mu = ff_mu = fb_mu = 0.0;
  if (c->ff_gain_ref > 0.0) ff_mu *= p->err_gain / c->ff_gain_ref;

  if (!(c->freeze & FREEZE_EC)) {
    double old[CEC_DOUBLE_NEC_MAX];
    memcpy(old, p->ec, sizeof(old));
    for (i = 0; i < c->nec; i++) {
      double grad = 0.0;
      for (s = 0; s < SYMS; s += decim) grad += p->err[s] * tx_at(p, n_prev + s - i);
      p->ec[i] = leaked(old[i], c->leak) + ec_mu * grad;
      if (follow != 0) p->ec[i] += follow * (ec_at(old, c->nec, i + 1) - ec_at(old, c->nec, i - 1)) / 128.0;
    }
  }

  if (!(c->freeze & FREEZE_FF)) {
    for (i = 0; i < c->nff; i++) {
      double grad = 0.0;
      if (held_tap(c, i)) continue;
      for (s = 0; s < SYMS; s += decim) grad += p->err[s] * rx_at(p, n_prev + s - i);
      p->ff[i] = leaked(p->ff[i], c->leak) - ff_mu * grad;
    }
  }

  if (!(c->freeze & FREEZE_FB)) {
    for (i = 0; i < c->nfb; i++) {
      double grad = 0.0;
      for (s = 0; s < SYMS; s += decim) grad += p->err[s] * dec_at(p, n_prev + s - (i + 1));
      p->fb[i] = leaked(p->fb[i], c->leak) + fb_mu * grad;
    }
  }
}

void cec_double_block(struct cec_double_port *p, const int rx[8], const int tx[8], int dec[8], double soft[8]) {
  const struct cec_double_config *c = &p->cfg;
  long long n0 = 8 * p->block;
  int no_grad = p->block == 0 || p->cfg_first || p->mark_dropped || p->mark_clipped;
  int follow = c->echo_follow ? p->last_phase : 0;
  double gain = c->mode == MODE_DATA && (((unsigned)c->loop >> 29) & 1) ? p->gain : c->gain;
  int clip = hold_clip(p, append_block(p, rx, tx));
  double err[SYMS];
  int s, i, j;

  for (s = 0; s < SYMS; s++) {
    long long n = n0 + s;
    double est = 0.0, ff = 0.0, fb = 0.0, y;
    int q, d;

    for (i = 0; i < c->nec; i++) est += tx_at(p, n - i) * p->ec[i];
    for (i = 0; i < c->nff; i++) ff += rx_at(p, n - i) * p->ff[i];
    for (j = 1; j <= c->nfb; j++) fb += p->fb[j - 1] * dec_at(p, n - j);

    p->last_est[s] = est;
    p->last_z[s] = ff - est;
    y = gain / 256.0 * p->last_z[s] - fb;
    q = slice(y, c->pam_code);
    d = c->mode == MODE_DATA ? q : 0;
    err[s] = y - d;
    soft[s] = y;
    dec[s] = q;
    p->dec_hist[n & HIST_MASK] = d;
  }

  adapt(p, no_grad, follow);

  memcpy(p->err, err, sizeof(err));
  p->err_gain = gain;
  p->mark_dropped = 0;
  p->mark_clipped = clip;
  loops(p, clip, gain, dec, soft);
  end_block(p);
}

void cec_double_drop(struct cec_double_port *p, const int rx[8], const int tx[8]) {
  int clip = hold_clip(p, append_block(p, rx, tx));
  if (p->drops < 3) p->drops++;
  memset(p->err, 0, sizeof(p->err));
  p->mark_dropped = 1;
  p->mark_clipped = clip;
  end_block(p);
}
