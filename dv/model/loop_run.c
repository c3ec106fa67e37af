/* Closed timing and gain loops of the double model on an RLC loop response, through the bring-up order */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cec_model_double.h"

#define PHASES 64
#define ECHO_TAPS 80
#define FAREND_TAPS 16
#define ECHO_FINE (PHASES * (ECHO_TAPS + 2) + 1)
#define FAREND_FINE (PHASES * (FAREND_TAPS + 2) + 1)
#define HIST 256
#define ADC_FULL 32768.0
#define CMD_DELAY 3
#define MODE_TRAIN 1
#define MODE_DATA 2
#define FREEZE_EC 1
#define FREEZE_FF 2
#define FREEZE_FB 4
#define MSE_UNIT 67108864.0
#define WINDOW 256
#define MAX_WINDOWS 1024
#define LEVEL_BLOCKS_MAX 4096
#define GAIN_MAX 262143
#define CURSOR_LIMIT 65536.0
#define CONV_RUN 256
#define CONV_AVG 4
#define ACQUIRE_TIMEOUT 16384

/* Loop responses at PHASES phases per symbol, from one symbol before tap 0 */
static double echo_fine[ECHO_FINE];
static double farend_fine[FAREND_FINE];

struct plant {
  int pam_code;
  int phase;
  int echo_offset;
  int afe_gain;
  double level;
  double echo_level;
  double noise_rms;
  int farend_on;
  int tx_on;
  long long sent;
  int tx_hist[HIST];
  int farend_hist[FAREND_TAPS];
  double echo_hist[HIST];
  int farend_sym[HIST];
  int pending[CMD_DELAY + 1];
  int range_errors;
  int burst_blocks;
  double burst_amp;
  int peak;
};

struct options {
  const char *loop_path;
  int pam_code;
  int nec;
  int nff;
  int nfb;
  int ref;
  int hold;
  int open;
  double snr_db;
  double noise_db;
  double rx_db;
  int start_phase;
  int acquire_blocks;
  int train_blocks;
  int data_blocks;
  int step_phase;
  int line_step;
  double step_db;
  int step_given;
  int kp;
  int thresh;
  int agc_step;
  int agc_track;
  int agc_slower;
  int ff_step;
  int fb_step;
  int ff_track;
  int fb_track;
  int leak;
  int ec_extra;
  int echo_trace;
  int echo_follow;
  int phase_hold;
  int ff_gain;
  int agc_gain;
  int raw_low;
  int raw_high;
  int window;
  int level_high;
  int level_quiet;
  int level_far_end_off;
  int burst_blocks;
  double burst_db;
  int burst_off;
  int cursor_word;
  int clip_hold;
  int conv_exp;
  double residual;
  int trace;
  unsigned long long seed;
};

/* Per-window figures of a stage */
struct stage {
  int windows;
  double mse[MAX_WINDOWS];
  double phase[MAX_WINDOWS];
  int phase_min[MAX_WINDOWS];
  int phase_max[MAX_WINDOWS];
  double echo[MAX_WINDOWS];
  double residual[MAX_WINDOWS];
  double detector[MAX_WINDOWS];
  int commands[MAX_WINDOWS];
  int phase_commands;
  int clipped_blocks;
  int gain_commands;
  int window;
  int refused;
  int conv;
  long long decision_errors;
  long long decisions;
  double gain_sum;
  double late_gain_sum;
  double late_gain_square_sum;
  long long late_blocks;
  double soft_abs_sum;
  double gain_max;
  double z_max;
  double est_max;
  double gz_max;
  double y_max;
  double ec_max;
  double ff_max;
  double ff_other_max;
  double fb_max;
  double ec_sum_max;
  double ff_sum_max;
  float block_mse[MAX_WINDOWS * WINDOW];
  int block_errors[MAX_WINDOWS * WINDOW];
};

static unsigned long long rng_state;

static unsigned long long next_random(void) {
  unsigned long long z = (rng_state += 0x9e3779b97f4a7c15ULL);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ULL;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebULL;
  return z ^ (z >> 31);
}

static double gaussian(void) {
  double u = ((double)(next_random() >> 11) + 0.5) / 9007199254740992.0;
  double v = ((double)(next_random() >> 11) + 0.5) / 9007199254740992.0;
  return sqrt(-2.0 * log(u)) * cos(2.0 * 3.14159265358979323846 * v);
}

static int load_loop(const char *path) {
  FILE *file = fopen(path, "r");
  char line[256];
  int found = 0;
  if (!file) return 0;
  while (fgets(line, sizeof(line), file)) {
    char key[32];
    int count, i;
    double *target = NULL;
    if (line[0] == '#' || sscanf(line, "%31s %d", key, &count) != 2) continue;
    if (!strcmp(key, "echo_fine") && count == ECHO_FINE) target = echo_fine;
    if (!strcmp(key, "farend_fine") && count == FAREND_FINE) target = farend_fine;
    if (!target) continue;
    for (i = 0; i < count; i++) {
      if (!fgets(line, sizeof(line), file) || sscanf(line, "%lf", &target[i]) != 1) {
        fclose(file);
        return 0;
      }
    }
    found++;
  }
  fclose(file);
  return found == 2;
}

static double fine(const double *table, int tap, int phase) {
  int index = PHASES * (tap + 1) + phase;
  return index < 0 || index >= (table == echo_fine ? ECHO_FINE : FAREND_FINE) ? 0.0 : table[index];
}

/* One symbol as the testbench plant makes it. The echo part is kept in full scale at the AFE output. */
static int make_symbol(struct plant *pl, int *tx) {
  int levels = 4 << pl->pam_code;
  long long n = pl->sent;
  double afe = pow(2.0, pl->afe_gain / 4.0);
  double echo = 0.0, farend = 0.0, value;
  int i;

  *tx = pl->tx_on ? 2 * (int)(next_random() % levels) - (levels - 1) : 0;
  pl->tx_hist[n % HIST] = *tx;
  for (i = 0; i < ECHO_TAPS && i <= n; i++) echo += fine(echo_fine, i, pl->phase + pl->echo_offset) * pl->tx_hist[(n - i) % HIST];
  if (pl->farend_on) {
    for (i = FAREND_TAPS - 1; i > 0; i--) pl->farend_hist[i] = pl->farend_hist[i - 1];
    pl->farend_hist[0] = 2 * (int)(next_random() % levels) - (levels - 1);
    pl->farend_sym[n % HIST] = pl->farend_hist[0];
    for (i = 0; i < FAREND_TAPS; i++) farend += fine(farend_fine, i, pl->phase) * pl->farend_hist[i];
  }
  echo *= afe * pl->echo_level / (levels - 1);
  value = afe * (pl->level * farend / (levels - 1) + pl->noise_rms * gaussian()) + echo;
  pl->echo_hist[n % HIST] = echo;
  pl->sent++;
  if (pl->burst_blocks > 0) value += (next_random() & 1 ? pl->burst_amp : -pl->burst_amp);
  value *= ADC_FULL;
  if (fabs(value) > pl->peak) pl->peak = fabs(value) > 32768.0 ? 32768 : (int)fabs(value);
  if (value > 32767.0) return 32767;
  if (value < -32768.0) return -32768;
  return (int)lround(value);
}

static void take_command(struct plant *pl, int code) {
  if ((code & 3) == 1) pl->phase++;
  if ((code & 3) == 3) pl->phase--;
  if (((code >> 2) & 3) == 1) pl->afe_gain++;
  if (((code >> 2) & 3) == 3) pl->afe_gain--;
  if ((code >> 2) & 3) pl->peak = 0;
  if (pl->phase < -PHASES || pl->phase > PHASES) {
    pl->range_errors++;
    pl->phase = pl->phase < 0 ? -PHASES : PHASES;
  }
}

/* The smallest AGC step with GAIN 2^Sa at least 2^(P+18), so that the AGC never runs above the loop gain of the
   unrounded step */
static int agc_shift(int pam_code, int gain) {
  int shift = 0;
  while (shift < 31 && ((long long)gain << shift) < (1LL << (pam_code + 18))) shift++;
  return shift;
}

static int loop_word(const struct options *o, int pll, int agc_step) {
  return o->kp | (31 << 5) | (agc_step << 10) | (o->thresh << 15) | (pll << 28) | (1 << 29);
}

/* One block through the plant and the port, with the commands of earlier blocks taken by the AFE */
static void run_block(struct cec_double_port *port, struct plant *pl, int tx[8], int dec[8], double soft[8]) {
  int rx[8];
  int s;

  take_command(pl, pl->pending[port->block % (CMD_DELAY + 1)]);
  pl->pending[port->block % (CMD_DELAY + 1)] = 0;
  for (s = 0; s < 8; s++) rx[s] = make_symbol(pl, &tx[s]);
  cec_double_block(port, rx, tx, dec, soft);
  pl->pending[(port->block - 1 + CMD_DELAY) % (CMD_DELAY + 1)] = port->command;
  if (pl->burst_blocks > 0) pl->burst_blocks--;
}

/* Phase hold, a trial of bring-up software in data mode that uses only LOOP_ACC, the MSE word, the LOCK register
   and the refusals it makes. Once the accumulator has come half way to a step, software commits a window of one
   step whose edge is the present position on that side, so the loop dithers no more. A refusal less than gap
   blocks after the last one, or two refusals in a row with the MSE 10 dB over its reference, mean a real phase
   step: software commits the configured LOCK again and holds anew after 1,024 blocks, once no command has come
   for 128 and the MSE is within 3 dB of the reference. */
struct phase_hold {
  int gap;
  int state;
  int base_lock;
  int refusals;
  long long refused_at;
  long long released_at;
  long long last_command;
  int commits;
  int releases;
  double fast;
  double slow;
  int high;
};

enum { HOLD_OFF, HOLD_WATCH, HOLD_ON, HOLD_RELEASED };

static struct phase_hold hold;

static void commit_lock(struct cec_double_port *port, int lock) {
  struct cec_double_config c = port->cfg;
  c.lock = lock;
  cec_double_configure(port, &c);
  hold.commits++;
}

static void phase_hold_block(struct cec_double_port *port) {
  long long now = port->block;
  double half = ldexp(1.0, (((unsigned)port->cfg.loop >> 15) & 31) - 1), block_mse = 0.0;
  int quiet, s;

  /* MSE of 64 blocks against a reference of 1,024 that stands still while the MSE is 3 dB above it */
  for (s = 0; s < 8; s++) block_mse += port->err[s] * port->err[s] / 8.0;
  hold.fast = hold.fast == 0.0 ? block_mse : hold.fast + (block_mse - hold.fast) / 64.0;
  if (hold.slow == 0.0) hold.slow = block_mse;
  quiet = hold.fast < 2.0 * hold.slow;
  if (quiet && hold.state != HOLD_RELEASED) hold.slow += (block_mse - hold.slow) / 1024.0;
  if (port->command & 3) hold.last_command = now;

  switch (hold.state) {
    case HOLD_WATCH:
      if (quiet && fabs(port->acc) >= half) {
        int center = port->acc > 0 ? port->phase_pos - 1 : port->phase_pos + 1;
        commit_lock(port, 1 | ((center & 0xffff) << 16));
        hold.state = HOLD_ON;
        hold.refusals = 0;
        hold.high = 0;
      }
      break;

    /* A step inside the window means the accumulator leaned the wrong way, so watch it again without the window */
    case HOLD_ON:
      if (port->command & 3) {
        commit_lock(port, hold.base_lock);
        hold.state = HOLD_WATCH;
      } else if (port->refused) {
        int high = hold.fast > 10.0 * hold.slow;
        if ((hold.refusals > 0 && now - hold.refused_at < hold.gap) || (high && hold.high)) {
          commit_lock(port, hold.base_lock);
          hold.state = HOLD_RELEASED;
          hold.released_at = now;
          hold.releases++;
        }
        hold.refusals++;
        hold.refused_at = now;
        hold.high = high;
      }
      break;

    /* An MSE that has not come back within 8,192 blocks becomes the new reference */
    case HOLD_RELEASED:
      if (now - hold.released_at >= 8192) {
        hold.slow = hold.fast;
        hold.state = HOLD_WATCH;
      } else if (now - hold.released_at >= 1024 && now - hold.last_command >= 128 && quiet) {
        hold.state = HOLD_WATCH;
      }
      break;
  }
}

static double fmax_abs(double a, double b) { return fabs(b) > a ? fabs(b) : a; }

/* Largest magnitudes of the values and taps whose formats the cursor scales. The sums bound |est| (echo taps times
   the largest level) and the equalizer's part of |z| (equalizer taps times full scale). */
static void track_ranges(const struct cec_double_port *port, const struct options *o, double gain,
                         const double soft[8], struct stage *st) {
  double ec_sum = 0.0, ff_sum = 0.0;
  int i, s;
  for (s = 0; s < 8; s++) {
    st->z_max = fmax_abs(st->z_max, port->last_z[s]);
    st->est_max = fmax_abs(st->est_max, port->last_est[s]);
    st->gz_max = fmax_abs(st->gz_max, gain / 256.0 * port->last_z[s]);
    st->y_max = fmax_abs(st->y_max, soft[s]);
  }
  for (i = 0; i < port->cfg.nec; i++) {
    st->ec_max = fmax_abs(st->ec_max, ldexp(port->ec[i], o->pam_code + 1));
    ec_sum += fabs(port->ec[i]) * ((4 << o->pam_code) - 1);
  }
  for (i = 0; i < port->cfg.nff; i++) {
    st->ff_max = fmax_abs(st->ff_max, port->ff[i]);
    ff_sum += fabs(port->ff[i]);
    if (i != o->ref) st->ff_other_max = fmax_abs(st->ff_other_max, port->ff[i]);
  }
  for (i = 0; i < port->cfg.nfb; i++) st->fb_max = fmax_abs(st->fb_max, port->fb[i]);
  if (gain > st->gain_max) st->gain_max = gain;
  if (ec_sum > st->ec_sum_max) st->ec_sum_max = ec_sum;
  if (ff_sum > st->ff_sum_max) st->ff_sum_max = ff_sum;
}

/* Power of the change of the echo through the equalizer that one phase step makes, against that echo */
static double step_change_db(const struct cec_double_port *port, int phase, int step) {
  double before[ECHO_TAPS + CEC_DOUBLE_NFF_MAX] = {0.0}, after[ECHO_TAPS + CEC_DOUBLE_NFF_MAX] = {0.0};
  double echo = 0.0, change = 0.0;
  int i, j;
  for (i = 0; i < port->cfg.nff; i++)
    for (j = 0; j < ECHO_TAPS; j++) {
      before[i + j] += port->ff[i] * fine(echo_fine, j, phase);
      after[i + j] += port->ff[i] * fine(echo_fine, j, phase + step);
    }
  for (i = 0; i < ECHO_TAPS + CEC_DOUBLE_NFF_MAX; i++) {
    echo += before[i] * before[i];
    change += (after[i] - before[i]) * (after[i] - before[i]);
  }
  return 10.0 * log10(change / echo);
}

/* Runs blocks and keeps the figures of every window of WINDOW blocks. With conv_exp set the stage runs at least
   blocks and then until the CONV count, a 16-block MSE average below 2^conv_exp for CONV_RUN blocks in a row, as
   the monitors keep it, or until ACQUIRE_TIMEOUT. Returns the blocks run. */
static long long run_stage(struct cec_double_port *port, struct plant *pl, const struct options *o, int blocks,
                           int conv_exp, const char *name, struct stage *st) {
  double last_soft = 0.0, conv_avg = 0.0;
  int last_dec = 0, conv_count = 0;
  long long b;

  memset(st, 0, sizeof(*st));
  st->window = port->cfg.lock & 63;
  for (b = 0; b < (conv_exp > 0 ? ACQUIRE_TIMEOUT : blocks); b++) {
    int tx[8], dec[8];
    double soft[8], ff[CEC_DOUBLE_NFF_MAX];
    int w = (int)(b / WINDOW);
    int agc = port->cfg.mode == MODE_DATA && (((unsigned)port->cfg.loop >> 29) & 1);
    double gain = agc ? port->gain : port->cfg.gain;
    int s, i;

    memcpy(ff, port->ff, sizeof(ff));
    run_block(port, pl, tx, dec, soft);
    if (hold.state != HOLD_OFF) phase_hold_block(port);
    if (port->command & 3) st->phase_commands++;
    if ((port->command & 3) && w < MAX_WINDOWS) st->commands[w]++;
    if (port->command & 12) st->gain_commands++;
    if (port->mark_clipped) st->clipped_blocks++;
    if (port->refused) st->refused++;
    track_ranges(port, o, gain, soft, st);
    if (port->cfg.mode == MODE_DATA) {
      st->gain_sum += gain;
      if (2 * b >= blocks) {
        st->late_gain_sum += gain;
        st->late_gain_square_sum += gain * gain;
        st->late_blocks++;
      }
      for (s = 0; s < 8; s++) st->soft_abs_sum += fabs(soft[s]);
    }
    if (w >= MAX_WINDOWS) continue;

    /* Error, precursor detector and residual echo. Echo and residual are both taken through the equalizer
       taps that filtered the block, at the gain at enable, as the bring-up test measures them. */
    for (s = 0; s < 8; s++) {
      long long n = pl->sent - 8 + s;
      double through = 0.0;
      double comp = pow(2.0, -port->rx_n / 4.0);
      for (i = 0; i < port->cfg.nff && i <= n && i < HIST; i++) through += ff[i] * pl->echo_hist[(n - i) % HIST];
      st->echo[w] += pow(through * comp, 2);
      st->residual[w] += pow(through * comp - port->last_est[s], 2);
      if (port->cfg.mode == MODE_DATA) {
        st->mse[w] += pow(soft[s] - dec[s], 2) / (8.0 * WINDOW);
        st->block_mse[b] += pow(soft[s] - dec[s], 2) / 8.0;
      }
      /* The decision of symbol n is the far-end symbol of n - 2 - REF: the far-end cursor is tap 2 of the
         loop file and the equalizer's cursor is f(REF). */
      if (port->cfg.mode == MODE_DATA && pl->farend_on && n >= HIST && dec[s] != pl->farend_sym[(n - 2 - o->ref) % HIST])
        st->block_errors[b]++;
      if (port->cfg.mode == MODE_DATA && pl->farend_on && b >= 64 && n >= HIST) {
        st->decisions++;
        if (dec[s] != pl->farend_sym[(n - 2 - o->ref) % HIST]) st->decision_errors++;
      }
      st->detector[w] -= ((s == 0 ? last_soft : soft[s - 1]) - (s == 0 ? last_dec : dec[s - 1])) * dec[s] / WINDOW;
    }
    last_soft = soft[7];
    last_dec = dec[7];
    if (conv_exp > 0) {
      double block_mse = 0.0;
      for (s = 0; s < 8; s++) block_mse += pow(soft[s] - dec[s], 2) / 8.0 * MSE_UNIT;
      conv_avg = b == 0 ? block_mse : conv_avg + (block_mse - conv_avg) / (1 << CONV_AVG);
      conv_count = conv_avg < ldexp(1.0, conv_exp) ? conv_count + 1 : 0;
    }
    st->phase[w] += (double)pl->phase / WINDOW;
    if (b % WINDOW == 0 || pl->phase < st->phase_min[w]) st->phase_min[w] = pl->phase;
    if (b % WINDOW == 0 || pl->phase > st->phase_max[w]) st->phase_max[w] = pl->phase;
    st->windows = w + 1;
    if (conv_exp > 0 && conv_count >= CONV_RUN && b + 1 >= blocks) {
      st->conv = 1;
      return b + 1;
    }
    if (o->trace && b % o->trace == 0)
      printf("  %-7s block %6lld phase %+4d pos %+5d g %8.1f f[ref-1] %+.4f f[ref+1] %+.4f b1 %+.4f\n", name, b,
             pl->phase, port->phase_pos, port->gain, o->ref > 0 ? port->ff[o->ref - 1] : 0.0, port->ff[o->ref + 1],
             port->cfg.nfb > 0 ? port->fb[0] : 0.0);
  }
  return b;
}

/* Mean MSE of blocks first to last - 1 in units of 2^-26 level^2, and the decision errors among them */
static double block_mean(const struct stage *st, long long first, long long last) {
  double sum = 0.0;
  long long b;
  for (b = first; b < last; b++) sum += st->block_mse[b];
  return last > first ? sum / (last - first) * MSE_UNIT : 0.0;
}

static long long block_errors(const struct stage *st, long long first, long long last) {
  long long errors = 0, b;
  for (b = first; b < last; b++) errors += st->block_errors[b];
  return errors;
}

/* First of the last count windows, or the first window of a shorter stage */
static int tail_window(const struct stage *st, int count) { return st->windows > count ? st->windows - count : 0; }

/* Mean of windows first to last - 1 */
static double mean_of(const double *v, int first, int last) {
  double sum = 0.0;
  int w;
  for (w = first; w < last; w++) sum += v[w];
  return last > first ? sum / (last - first) : 0.0;
}

static void report(const char *name, const struct stage *st, int first) {
  int w, low = 1 << 20, high = -(1 << 20);
  double echo = 0.0, residual = 0.0;
  for (w = first; w < st->windows; w++) {
    if (st->phase_min[w] < low) low = st->phase_min[w];
    if (st->phase_max[w] > high) high = st->phase_max[w];
    echo += st->echo[w];
    residual += st->residual[w];
  }
  if (first == 0 && st->decisions > 0)
    printf("%-8s decision errors %lld of %lld after block 64\n", name, st->decision_errors, st->decisions);
  printf("%-8s blocks %6d to %6d: phase %+7.2f (%+d to %+d), MSE %.3e level^2 (%.0f units), detector %+8.3f, "
         "echo reduction %6.2f dB, %d phase commands, %d gain commands, %d clipped blocks\n",
         name, first * WINDOW, st->windows * WINDOW, mean_of(st->phase, first, st->windows), low, high,
         mean_of(st->mse, first, st->windows), mean_of(st->mse, first, st->windows) * MSE_UNIT,
         mean_of(st->detector, first, st->windows), residual > 0.0 ? 10.0 * log10(echo / residual) : 999.0,
         st->phase_commands, st->gain_commands, st->clipped_blocks);
  if (st->window > 0 && first == 0)
    printf("%-8s LOCK: %d phase commands refused at the window edge\n", name, st->refused);
}

/* Residual echo below the echo over windows first to last - 1 */
static double echo_db(const struct stage *st, int first, int last) {
  double echo = 0.0, residual = 0.0;
  int w;
  for (w = first; w < last && w < st->windows; w++) {
    echo += st->echo[w];
    residual += st->residual[w];
  }
  return residual > 0.0 ? 10.0 * log10(echo / residual) : 999.0;
}

/* The lowest residual echo of any three consecutive windows, the span that the bring-up test measures */
static double worst_echo_db(const struct stage *st) {
  double worst = 999.0;
  int w;
  for (w = 0; w + 3 <= st->windows; w++)
    if (echo_db(st, w, w + 3) < worst) worst = echo_db(st, w, w + 3);
  return worst;
}

static void echo_trace(const char *name, const struct stage *st) {
  int w;
  for (w = 0; w < st->windows; w++)
    printf("  %-7s window %3d: residual echo %6.2f dB, %d phase commands\n", name, w, echo_db(st, w, w + 1),
           st->commands[w]);
}

/* First block from which every window of 256 blocks has its phase within one step of the reference, and the
   first block from which the mean MSE over the next 4,096 blocks is within 1 dB of the reference */
static void settle_blocks(const struct stage *st, double phase_ref, double mse_ref, int *phase_block, int *mse_block) {
  int w;
  *phase_block = -1;
  *mse_block = -1;
  for (w = 0; w < st->windows; w++) {
    int phase_ok = fabs(st->phase[w] - phase_ref) <= 1.0;
    if (!phase_ok) *phase_block = -1;
    else if (*phase_block < 0) *phase_block = w * WINDOW;
  }
  for (w = 0; w + 16 <= st->windows; w++) {
    if (mean_of(st->mse, w, w + 16) <= mse_ref * 1.2589) {
      *mse_block = w * WINDOW;
      break;
    }
  }
}

/* First block from start on whose mean MSE over the next span blocks is within 1 dB of the reference */
static int mse_within(const struct stage *st, int start, int span, double mse_ref) {
  int blocks = st->windows * WINDOW;
  int b, k;
  for (b = start; b + span <= blocks; b++) {
    double mean = 0.0;
    for (k = 0; k < span; k++) mean += st->block_mse[b + k] / span;
    if (mean <= mse_ref * 1.2589) return b;
  }
  return -1;
}

/* Recovery after a clipping burst against the mean MSE of the 4,096 blocks before it, counted from the first
   block after the burst, and the decision errors that follow */
static void report_burst(const struct stage *st, const struct options *o, double mse_ref) {
  int blocks = st->windows * WINDOW;
  int end = o->burst_blocks;
  int short_block = mse_within(st, end, 16, mse_ref);
  int long_block = mse_within(st, end, 256, mse_ref);
  int last_error = -1, b;
  long long errors = 0, errors_held = 0, errors_short = 0, errors_long = 0;

  for (b = end; b < blocks; b++) {
    errors += st->block_errors[b];
    if (b >= end + o->clip_hold) errors_held += st->block_errors[b];
    if (short_block >= 0 && b >= short_block) errors_short += st->block_errors[b];
    if (long_block >= 0 && b >= long_block) errors_long += st->block_errors[b];
    if (st->block_errors[b]) last_error = b;
  }
  if (o->burst_off)
    printf("burst of %d blocks off: ", end);
  else
    printf("burst of %d blocks at %+.1f dB over full scale: ", end, o->burst_db);
  printf("%d clipped blocks; MSE of 16 blocks within 1 dB from block "
         "%d after the burst, of 256 blocks from block %d; %lld decision errors after the burst, %lld after the %d "
         "held blocks, %lld and %lld from those blocks, the last in block %d\n",
         st->clipped_blocks, short_block < 0 ? -1 : short_block - end,
         long_block < 0 ? -1 : long_block - end, errors, errors_held, o->clip_hold, errors_short, errors_long,
         last_error < 0 ? -1 : last_error - end);
  for (b = 0; b < end + 16 && b < blocks; b++)
    printf("  burst block %3d: MSE %.3e, %d decision errors\n", b - end, st->block_mse[b], st->block_errors[b]);
  for (b = 0; b < 8 && b < st->windows; b++)
    printf("  window %d: MSE %.3e, echo reduction %.2f dB\n", b, st->mse[b], 10.0 * log10(st->echo[b] / st->residual[b]));
}

/* Mean of g over the second half of a data-mode stage, and its rms deviation from that mean in percent */
static double late_mean(const struct stage *st) { return st->late_blocks > 0 ? st->late_gain_sum / st->late_blocks : 0.0; }

static double late_wander(const struct stage *st) {
  double mean = late_mean(st);
  if (st->late_blocks == 0 || mean <= 0.0) return 0.0;
  return 100.0 * sqrt(fmax(st->late_gain_square_sum / st->late_blocks / (mean * mean) - 1.0, 0.0));
}

static void print_ranges(const char *name, const struct stage *st) {
  printf("%-8s largest |z| %.3f |est| %.3f |gz| %.2f |y| %.2f (full scale, levels), echo word %.3f, "
         "equalizer %.3f (other taps %.3f), feedback %.3f, g %.1f, tap sums: echo %.3f equalizer %.3f\n",
         name, st->z_max, st->est_max, st->gz_max, st->y_max, st->ec_max, st->ff_max, st->ff_other_max, st->fb_max,
         st->gain_max, st->ec_sum_max, st->ff_sum_max);
}

/* 0. Level step: data mode with every filter frozen and only the AFE gain loop on, until the AFE has made no
   gain step for level_quiet blocks, then mode off. Returns the blocks run. */
static int level_step(struct cec_double_port *port, struct plant *pl, const struct options *o,
                      struct cec_double_config cfg) {
  struct cec_double_config off;
  int tx[8], dec[8];
  double soft[8];
  int blocks = 0, quiet = 0;

  cfg.mode = MODE_DATA;
  cfg.freeze = FREEZE_EC | FREEZE_FF | FREEZE_FB;
  cfg.gear_interval = 0;
  cfg.loop = (1 << 30) | ((o->level_high & 15) << 24);
  cec_double_configure(port, &cfg);
  pl->farend_on = !o->level_far_end_off;
  pl->tx_on = 1;
  pl->peak = 0;
  while (quiet < o->level_quiet && blocks < LEVEL_BLOCKS_MAX) {
    run_block(port, pl, tx, dec, soft);
    blocks++;
    quiet = port->command & 12 ? 0 : quiet + 1;
  }

  /* Commands still pending are discarded by the stop */
  memset(&off, 0, sizeof(off));
  cec_double_configure(port, &off);
  memset(pl->pending, 0, sizeof(pl->pending));
  return blocks;
}

int main(int argc, char **argv) {
  struct options o;
  struct cec_double_port *port = calloc(1, sizeof(*port));
  struct stage *st = calloc(1, sizeof(*st));
  struct cec_double_config cfg;
  struct plant pl;
  double cursor, farend_power = 0.0, phase_ref, mse_ref, mse_half, acquire_gain, formula = 0.0;
  double gain_before, wander_before;
  long long acquired;
  int first_gain;
  int i, levels, phase_block, mse_block;

  memset(&o, 0, sizeof(o));
  o.pam_code = 0;
  o.nec = 128;
  o.nff = 24;
  o.nfb = 8;
  o.ref = 3;
  o.hold = 1;
  o.snr_db = 40.0;
  o.acquire_blocks = 8192;
  o.train_blocks = 7680;
  o.data_blocks = 20480;
  o.kp = -1;
  o.thresh = 8;
  o.agc_step = -1;
  o.agc_track = -1;
  o.ff_step = -1;
  o.fb_step = -1;
  o.ff_track = -1;
  o.fb_track = -1;
  o.leak = 0;
  o.level_quiet = 64;
  o.burst_db = 6.0;
  o.cursor_word = 1 << 22;
  o.clip_hold = CEC_DOUBLE_CLIP_HOLD;
  o.seed = 1;
  for (i = 1; i < argc; i++) {
    const char *a = argv[i];
    if (!strncmp(a, "--pam=", 6)) o.pam_code = atoi(a + 6);
    else if (!strncmp(a, "--nec=", 6)) o.nec = atoi(a + 6);
    else if (!strncmp(a, "--nff=", 6)) o.nff = atoi(a + 6);
    else if (!strncmp(a, "--nfb=", 6)) o.nfb = atoi(a + 6);
    else if (!strncmp(a, "--ref=", 6)) o.ref = atoi(a + 6);
    else if (!strcmp(a, "--no-hold")) o.hold = 0;
    else if (!strcmp(a, "--open")) o.open = 1;
    else if (!strncmp(a, "--snr=", 6)) o.snr_db = atof(a + 6);
    else if (!strncmp(a, "--noise-db=", 11)) o.noise_db = atof(a + 11);
    else if (!strncmp(a, "--rx-db=", 8)) o.rx_db = atof(a + 8);
    else if (!strncmp(a, "--start-phase=", 14)) o.start_phase = atoi(a + 14);
    else if (!strncmp(a, "--acquire=", 10)) o.acquire_blocks = atoi(a + 10);
    else if (!strncmp(a, "--train=", 8)) o.train_blocks = atoi(a + 8);
    else if (!strncmp(a, "--data=", 7)) o.data_blocks = atoi(a + 7);
    else if (!strncmp(a, "--step-phase=", 13)) {
      o.step_phase = atoi(a + 13);
      o.step_given = 1;
    }
    else if (!strcmp(a, "--line-step")) o.line_step = 1;
    else if (!strncmp(a, "--step-db=", 10)) {
      o.step_db = atof(a + 10);
      o.step_given = 1;
    }
    else if (!strncmp(a, "--kp=", 5)) o.kp = atoi(a + 5);
    else if (!strncmp(a, "--thresh=", 9)) o.thresh = atoi(a + 9);
    else if (!strncmp(a, "--agc-step=", 11)) o.agc_step = atoi(a + 11);
    else if (!strncmp(a, "--agc-track=+", 13)) o.agc_slower = atoi(a + 13);
    else if (!strncmp(a, "--agc-track=", 12)) o.agc_track = atoi(a + 12);
    else if (!strncmp(a, "--ff-step=", 10)) o.ff_step = atoi(a + 10);
    else if (!strncmp(a, "--fb-step=", 10)) o.fb_step = atoi(a + 10);
    else if (!strncmp(a, "--ff-track=", 11)) o.ff_track = atoi(a + 11);
    else if (!strncmp(a, "--fb-track=", 11)) o.fb_track = atoi(a + 11);
    else if (!strncmp(a, "--leak=", 7)) o.leak = atoi(a + 7);
    else if (!strncmp(a, "--ec-extra=", 11)) o.ec_extra = atoi(a + 11);
    else if (!strncmp(a, "--echo-trace", 12)) o.echo_trace = 1;
    else if (!strcmp(a, "--echo-follow")) o.echo_follow = 1;
    else if (!strcmp(a, "--phase-hold")) o.phase_hold = 128;
    else if (!strncmp(a, "--phase-hold=", 13)) {
      o.phase_hold = atoi(a + 13);
      if (o.phase_hold < 1) {
        fprintf(stderr, "loop_run: --phase-hold takes the largest gap in blocks between refusals of a phase step\n");
        return 2;
      }
    }
    else if (!strcmp(a, "--ff-gain")) o.ff_gain = 1;
    else if (!strcmp(a, "--agc-gain")) o.agc_gain = 1;
    else if (!strcmp(a, "--agc-mult")) o.agc_gain = 2;
    else if (!strncmp(a, "--afe-gain=", 11)) {
      if (sscanf(a + 11, "%d,%d", &o.raw_low, &o.raw_high) != 2 || o.raw_high < 1 || o.raw_high > 15) {
        fprintf(stderr, "loop_run: --afe-gain takes RAW_LOW,RAW_HIGH with RAW_HIGH 1 to 15\n");
        return 2;
      }
    }
    else if (!strncmp(a, "--window=", 9)) o.window = atoi(a + 9) & 63;
    else if (!strncmp(a, "--level=", 8)) {
      if (sscanf(a + 8, "%d,%d", &o.level_high, &o.level_quiet) < 1 || o.level_high < 0 || o.level_high > 15 ||
          o.level_quiet < 1) {
        fprintf(stderr, "loop_run: --level takes RAW_HIGH 0 (off) to 15 and optionally the quiet blocks\n");
        return 2;
      }
    }
    else if (!strcmp(a, "--level-far-end-off")) o.level_far_end_off = 1;
    else if (!strncmp(a, "--burst=", 8)) {
      char level[16] = "";
      if (sscanf(a + 8, "%d,%15s", &o.burst_blocks, level) < 1 || o.burst_blocks < 1 ||
          (level[0] && strcmp(level, "off") && sscanf(level, "%lf", &o.burst_db) != 1)) {
        fprintf(stderr, "loop_run: --burst takes the blocks and optionally dB over full scale or off\n");
        return 2;
      }
      o.burst_off = !strcmp(level, "off");
    }
    else if (!strcmp(a, "--cursor=auto")) o.cursor_word = 0;
    else if (!strncmp(a, "--cursor=", 9)) {
      o.cursor_word = atoi(a + 9);
      if (o.cursor_word < 1 || o.cursor_word > (1 << 23) - 1) {
        fprintf(stderr, "loop_run: --cursor takes auto or a word of 1 to 2^23 - 1\n");
        return 2;
      }
    }
    else if (!strncmp(a, "--clip-hold=", 12)) {
      o.clip_hold = atoi(a + 12);
      if (o.clip_hold < 0) {
        fprintf(stderr, "loop_run: --clip-hold takes the held blocks, 0 for none\n");
        return 2;
      }
    }
    else if (!strcmp(a, "--conv=auto")) o.conv_exp = -1;
    else if (!strncmp(a, "--conv=", 7)) {
      o.conv_exp = atoi(a + 7);
      if (o.conv_exp < 1 || o.conv_exp > 31) {
        fprintf(stderr, "loop_run: --conv takes auto or CONV_EXP from 1 to 31\n");
        return 2;
      }
    }
    else if (!strncmp(a, "--residual=", 11)) o.residual = atof(a + 11);
    else if (!strncmp(a, "--trace=", 8)) o.trace = atoi(a + 8);
    else if (!strncmp(a, "--seed=", 7)) o.seed = strtoull(a + 7, NULL, 0);
    else if (a[0] != '-') o.loop_path = a;
    else {
      fprintf(stderr, "loop_run: unknown option %s\n", a);
      return 2;
    }
  }
  /* Every figure is kept per window of WINDOW blocks, so a stage is at least one window and at most MAX_WINDOWS */
  if (o.acquire_blocks < WINDOW || o.train_blocks < WINDOW || o.data_blocks < WINDOW ||
      o.acquire_blocks > ACQUIRE_TIMEOUT || o.train_blocks > MAX_WINDOWS * WINDOW ||
      o.data_blocks > MAX_WINDOWS * WINDOW) {
    fprintf(stderr, "loop_run: --acquire takes %d to %d blocks, --train and --data %d to %d\n", WINDOW,
            ACQUIRE_TIMEOUT, WINDOW, MAX_WINDOWS * WINDOW);
    return 2;
  }
  if (o.conv_exp < 0 && o.residual <= 0.0) {
    fprintf(stderr, "loop_run: --conv=auto takes CONV_EXP from the formula, which needs --residual\n");
    return 2;
  }
  if (!o.loop_path || !load_loop(o.loop_path)) {
    fprintf(stderr, "loop_run: cannot read a loop response\n");
    return 2;
  }
  rng_state = o.seed;
  levels = 4 << o.pam_code;

  /* Far end and echo at the loop's own level, noise from the SNR of the far-end signal at the AFE */
  memset(&pl, 0, sizeof(pl));
  pl.pam_code = o.pam_code;
  pl.phase = o.start_phase;
  pl.level = 1.0;
  pl.echo_level = 1.0;
  for (i = 0; i < FAREND_TAPS; i++) farend_power += pow(fine(farend_fine, i, 0), 2);
  farend_power *= (levels * levels - 1.0) / 3.0 / pow(levels - 1, 2);
  pl.noise_rms = sqrt(farend_power * pow(10.0, -o.snr_db / 10.0));
  if (o.noise_db > 0.0) {
    double echo_power = 0.0;
    for (i = 0; i < ECHO_TAPS; i++) echo_power += pow(fine(echo_fine, i, 0), 2);
    echo_power *= (levels * levels - 1.0) / 3.0 / pow(levels - 1, 2);
    pl.noise_rms = sqrt(echo_power * pow(10.0, -o.noise_db / 10.0));
    o.snr_db = 10.0 * log10(farend_power / (pl.noise_rms * pl.noise_rms));
  }
  cursor = fine(farend_fine, 2, 0);

  /* A quiet receive path scales far end, echo and noise alike, so the SNR stays and only g grows */
  if (o.rx_db != 0.0) {
    double scale = pow(10.0, o.rx_db / 20.0);
    pl.level = scale;
    pl.echo_level = scale;
    pl.noise_rms *= scale;
    cursor *= scale;
    farend_power *= scale * scale;
    printf("receive path %+.1f dB\n", o.rx_db);
  }
  printf("loop %s PAM-%d Nec %d Nff %d Nfb %d REF %d hold %d SNR %.1f dB start phase %+d clip hold %d\n", o.loop_path,
         levels, o.nec, o.nff, o.nfb, o.ref, o.hold, o.snr_db, o.start_phase, o.clip_hold);

  /* MSE of steady data mode by the datapath formula, and CONV_EXP 1.5 to 4.5 dB above it */
  if (o.residual > 0.0) {
    formula = MSE_UNIT * (levels * levels - 1.0) / 3.0 * (2.5 * pow(10.0, -o.snr_db / 10.0) + o.residual);
    if (o.conv_exp < 0) o.conv_exp = (int)lround(log2(formula)) + 1;
    printf("formula  MSE %.0f units with F = %g\n", formula, o.residual);
  }

  memset(&cfg, 0, sizeof(cfg));
  cfg.nec = o.nec;
  cfg.nff = o.nff;
  cfg.nfb = o.nfb;
  cfg.pam_code = o.pam_code;
  cfg.decim_code = 1;
  cfg.ref = o.ref;
  cfg.hold = o.hold;
  if (o.level_high > 0) {
    /* The later stages see the same symbols and noise as a run without step 0, so the two compare case by case */
    struct plant before = pl;
    unsigned long long rng_before = rng_state;
    int blocks, commands;
    cec_double_reset(port);
    port->clip_hold = o.clip_hold;
    cfg.gain = 256;
    blocks = level_step(port, &pl, &o, cfg);
    commands = -pl.afe_gain;
    before.afe_gain = pl.afe_gain;
    before.peak = pl.peak;
    pl = before;
    rng_state = rng_before;
    printf("level    RAW_HIGH %d, far end %s: %d blocks, %d gain steps down, AFE gain %+d, peak after the last step %.3f of full "
           "scale\n",
           o.level_high, o.level_far_end_off ? "off" : "on", blocks, commands, pl.afe_gain, pl.peak / ADC_FULL);
  }

  /* Settings that scale with the constellation, the loop's level, the AFE gain and the cursor. The automatic
     cursor is 2^23 - 1 where the estimate of GAIN with a unit cursor passes 2^16, and 2^22 elsewhere. */
  cursor *= pow(2.0, pl.afe_gain / 4.0);
  if (o.cursor_word == 0) o.cursor_word = 256.0 * (levels - 1) / cursor > CURSOR_LIMIT ? (1 << 23) - 1 : 1 << 22;
  cursor *= ldexp(o.cursor_word, -22);
  farend_power *= pow(2.0, pl.afe_gain / 2.0);
  cfg.gain = (int)lround(256.0 * (levels - 1) / cursor);
  if (cfg.gain > GAIN_MAX) cfg.gain = GAIN_MAX;
  if (o.kp < 0) o.kp = 4 + 2 * o.pam_code;
  if (o.agc_step < 0) o.agc_step = agc_shift(o.pam_code, cfg.gain);
  if (o.ff_step < 0) o.ff_step = (int)lround(9.0 + log2(16.0 * farend_power * 0.7 * cfg.gain / 256.0 * o.nff));
  if (o.fb_step < 0) o.fb_step = 4 + 2 * o.pam_code;
  if (o.ff_track < 0) o.ff_track = o.ff_step + 4;
  if (o.fb_track < 0) o.fb_track = o.fb_step + 4;
  if (o.agc_track < 0) o.agc_track = o.agc_step + o.agc_slower;

  /* 1. Equalizer acquisition: data mode, far end on, own transmitter silent, phase loop off */
  cfg.mode = MODE_DATA;
  cfg.freeze = FREEZE_EC;
  cfg.ec_start = 2;
  cfg.ec_final = 7;
  cfg.ff_start = o.ff_step;
  cfg.ff_final = o.ff_step;
  cfg.fb_start = o.fb_step;
  cfg.fb_final = o.fb_step;
  cfg.gear_interval = 0;
  cfg.loop = loop_word(&o, 0, o.agc_step);
  cec_double_reset(port);
  port->clip_hold = o.clip_hold;
  port->ff[o.ref] = ldexp(o.cursor_word, -22);
  cfg.gain = cfg.gain * 7 / 10;
  first_gain = cfg.gain;
  cec_double_configure(port, &cfg);
  pl.farend_on = 1;
  pl.tx_on = 0;
  if (o.cursor_word != 1 << 22) printf("cursor f(REF) %d\n", o.cursor_word);
  printf("GAIN %d KP %d THRESH %d AGC_STEP %d then %d, ff step %d then %d, fb step %d then %d, leakage %d\n",
         cfg.gain, o.kp, o.thresh, o.agc_step, o.agc_track, o.ff_step, o.ff_track, o.fb_step, o.fb_track, o.leak);
  acquired = run_stage(port, &pl, &o, o.acquire_blocks, o.conv_exp, "acquire", st);
  if (o.conv_exp > 0 && !st->conv) {
    printf("acquire  CONV count below 2^%d not reached by the time-out of %d blocks\n", o.conv_exp, ACQUIRE_TIMEOUT);
    free(port);
    free(st);
    return 1;
  }
  if (o.conv_exp > 0)
    printf("acquire  CONV below 2^%d after %lld blocks, MSE %.0f units over the last %d blocks\n", o.conv_exp, acquired,
           block_mean(st, acquired - WINDOW, acquired), WINDOW);
  report("acquire", st, st->windows / 2);
  print_ranges("acquire", st);
  acquire_gain = port->gain;

  /* Software writes CENTER from PHASE_POS once the equalizer has learned the phase */
  cfg.lock = o.window | ((port->phase_pos & 0xffff) << 16);
  if (o.window > 0) printf("LOCK WINDOW %d around CENTER %+d\n", o.window, port->phase_pos);

  /* 2. Echo training with the far end silent, equalizer and feedback filter frozen, loops held */
  cfg.mode = MODE_TRAIN;
  cfg.freeze = FREEZE_FF | FREEZE_FB;
  cfg.gain = 256;
  cfg.gear_interval = 1024;
  cfg.loop = loop_word(&o, !o.open, o.agc_step);
  cec_double_configure(port, &cfg);
  pl.farend_on = 0;
  pl.tx_on = 1;
  run_stage(port, &pl, &o, o.train_blocks, 0, "train", st);
  report("train", st, tail_window(st, 8));
  print_ranges("train", st);

  /* 3. Data mode: every filter adapts (the held taps aside) and both loops run */
  cfg.mode = MODE_DATA;
  cfg.freeze = 0;
  cfg.leak = o.leak;
  cfg.ff_start = o.ff_track;
  cfg.ff_final = o.ff_track;
  cfg.fb_start = o.fb_track;
  cfg.fb_final = o.fb_track;
  cfg.ec_start = cfg.ec_final = 7 + (int)lround(log2(port->gain / 256.0)) + o.ec_extra;
  cfg.loop = loop_word(&o, !o.open, o.agc_track);
  if (o.raw_high > 0) cfg.loop |= (1 << 30) | ((o.raw_low & 15) << 20) | ((o.raw_high & 15) << 24);
  cfg.echo_follow = o.echo_follow;
  cfg.ff_gain_ref = o.ff_gain ? port->gain : 0.0;
  /* Trials. --ff-gain scales the equalizer gradient and --agc-gain the AGC update by g over g at the start of data
     mode. --agc-mult scales the AGC update by g over 2^(P+18-AGC_STEP), which makes it a g 2^-(P+18) whatever
     AGC_STEP is. */
  cfg.agc_gain_ref = o.agc_gain == 1 ? port->gain : o.agc_gain == 2 ? ldexp(1.0, o.pam_code + 18 - o.agc_track) : 0.0;
  cec_double_configure(port, &cfg);
  pl.farend_on = 1;
  if (o.echo_follow) printf("data mode: echo taps follow the phase commands (trial, not in the engine)\n");
  if (o.phase_hold) {
    hold.gap = o.phase_hold;
    hold.state = HOLD_WATCH;
    hold.base_lock = cfg.lock;
    printf("data mode: software holds the phase with LOCK, released by two refusals within %d blocks or two in a row "
           "with the MSE 10 dB up (trial)\n",
           o.phase_hold);
  }
  if (o.ff_gain) printf("data mode: equalizer gradient scaled by g over %.1f (trial)\n", cfg.ff_gain_ref);
  if (o.agc_gain) printf("data mode: AGC update scaled by g over %.1f (trial)\n", cfg.agc_gain_ref);
  printf("data mode: GAIN %d, echo step %d, one phase step moves the echo through the equalizer by %.2f dB "
         "(later) and %.2f dB (earlier)\n",
         cfg.gain, cfg.ec_final, step_change_db(port, pl.phase, 1), step_change_db(port, pl.phase, -1));
  run_stage(port, &pl, &o, 8 * WINDOW, 0, "enter", st);
  report("enter", st, 0);
  if (o.echo_trace) echo_trace("enter", st);
  printf("enter    residual echo %.2f dB below the echo over blocks 256 to 1023\n", echo_db(st, 1, 4));

  /* The windows of the bring-up test's data-mode checks on the port that enters data mode last */
  {
    double late = block_mean(st, 3 * WINDOW, 4 * WINDOW), whole = block_mean(st, WINDOW, 4 * WINDOW);
    printf("enter    MSE %.0f units over blocks 768 to 1023 and %.0f over blocks 256 to 1023, %lld decision errors in "
           "%d symbols from block 256 to 1023\n",
           late, whole, block_errors(st, WINDOW, 4 * WINDOW), 8 * 3 * WINDOW);
    if (formula > 0.0)
      printf("enter    MSE %+.2f dB (blocks 768 to 1023) and %+.2f dB (blocks 256 to 1023) from the formula\n",
             10.0 * log10(late / formula), 10.0 * log10(whole / formula));
  }
  pl.peak = 0;
  run_stage(port, &pl, &o, o.data_blocks, 0, "data", st);
  report("data", st, 0);
  report("data", st, st->windows / 2);
  if (o.echo_trace) echo_trace("data", st);
  printf("data     residual echo %.2f dB below the echo, lowest over 768 blocks %.2f dB\n", echo_db(st, 0, st->windows),
         worst_echo_db(st));
  if (st->windows >= 16) {
    double low = 1e300, high = 0.0;
    int w;
    for (w = 0; w + 16 <= st->windows; w += 16) {
      double mean = mean_of(st->mse, w, w + 16);
      if (mean < low) low = mean;
      if (mean > high) high = mean;
    }
    printf("data MSE of 4096-block means from %.3e to %.3e level^2 (%.2f dB)\n", low, high, 10.0 * log10(high / low));
    if (formula > 0.0)
      printf("data MSE of 4096-block means %+.2f to %+.2f dB from the formula\n", 10.0 * log10(low * MSE_UNIT / formula),
             10.0 * log10(high * MSE_UNIT / formula));
  }
  print_ranges("data", st);
  printf("data     largest receive sample %.3f of full scale\n", pl.peak / ADC_FULL);

  /* The AGC holds the mean |y| at 2^(P+1) levels, so g scaled by their ratio is the gain that the port needs, also
     when g sits at its clamp */
  {
    double gain_mean = st->gain_sum / o.data_blocks;
    double soft_mean = st->soft_abs_sum / (8.0 * o.data_blocks);
    printf("gain     GAIN %d, g at the end of step 1 %.0f, in data mode mean %.0f and largest %.0f, mean |y| %.3f "
           "of %d levels, g needed %.0f (%.2f dB under the clamp)\n",
           first_gain, acquire_gain, gain_mean, st->gain_max, soft_mean, 2 << o.pam_code,
           gain_mean * (2 << o.pam_code) / soft_mean,
           20.0 * log10(GAIN_MAX / (gain_mean * (2 << o.pam_code) / soft_mean)));
  }
  gain_before = late_mean(st);
  wander_before = late_wander(st);
  phase_ref = mean_of(st->phase, tail_window(st, 8), st->windows);
  mse_ref = mean_of(st->mse, tail_window(st, 16), st->windows);
  mse_half = mean_of(st->mse, st->windows / 2, st->windows);

  if (o.burst_blocks > 0) {
    pl.burst_blocks = o.burst_blocks;
    /* A burst that is off adds nothing but draws its signs as one that is on, so the run sees the same symbols
       and noise and serves as the reference without clipping */
    pl.burst_amp = o.burst_off ? 0.0 : pow(10.0, o.burst_db / 20.0);
    run_stage(port, &pl, &o, o.data_blocks, 0, "burst", st);
    report("burst", st, 0);
    if (o.echo_trace) echo_trace("burst", st);
    report_burst(st, &o, mse_ref);
  } else if (o.step_given) {
    /* A step of the line moves the far-end signal only, a step of the AFE's sampling phase moves the echo too. A
       step of zero changes nothing, and its run is the reference for the same symbols and noise without a step. */
    pl.phase += o.step_phase;
    if (o.line_step) pl.echo_offset -= o.step_phase;
    pl.level *= pow(10.0, o.step_db / 20.0);
    pl.peak = 0;
    run_stage(port, &pl, &o, o.data_blocks, 0, "step", st);
    report("step", st, 0);
    report("step", st, st->windows / 2);
    if (o.echo_trace) echo_trace("step", st);
    print_ranges("step", st);
    printf("step     largest receive sample %.3f of full scale\n", pl.peak / ADC_FULL);
    printf("step     g over the last %lld blocks mean %.0f, rms wander %.2f%% of the mean, against %.0f and %.2f%% "
           "before the step\n",
           st->late_blocks, late_mean(st), late_wander(st), gain_before, wander_before);
    printf("step MSE over the last %d blocks %+.2f dB from the same blocks before the step\n",
           (st->windows - st->windows / 2) * WINDOW, 10.0 * log10(mean_of(st->mse, st->windows / 2, st->windows) / mse_half));
    if (st->windows >= 22)
      printf("step MSE over blocks 1536 to 5631 %+.2f dB from the 4096 blocks before the step\n",
             10.0 * log10(mean_of(st->mse, 6, 22) / mse_ref));
    settle_blocks(st, phase_ref, mse_ref, &phase_block, &mse_block);
    printf("step of %+d phase steps and %+.1f dB: phase within one step from block %d, MSE of the next 4096 blocks within 1 dB from block %d\n",
           o.step_phase, o.step_db, phase_block, mse_block);
    for (i = 0; i < 8 && i < st->windows; i++) printf("  window %d: phase %+6.2f MSE %.3e\n", i, st->phase[i], st->mse[i]);
  }
  if (o.phase_hold) printf("hold     %d LOCK commits, %d releases\n", hold.commits, hold.releases);
  printf("final phase %+d PHASE_POS %+d g %.1f AFE gain %+d range errors %d\n", pl.phase, port->phase_pos,
         port->gain, pl.afe_gain, pl.range_errors);
  free(port);
  free(st);
  return pl.range_errors != 0;
}
