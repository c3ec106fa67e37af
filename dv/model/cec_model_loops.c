/* Crocus-EC bit-exact model of the timing and gain loops and the receive gain compensation */
#include "cec_model.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define SYMS CEC_MODEL_SYMS
#define MODE_DATA 2

/* Formats */
#define RX_MAX 32767
#define RX_MIN (-32768)
#define COMP_FRAC 14
#define PEAK_SHIFT 11
#define GAIN_MAX ((1 << 18) - 1)
#define GAIN_MIN 1
#define LOOP_W 32
#define N_MIN (-8)
#define N_MAX 7
#define COUNT_MASK 0xffff
#define SEQ_MASK 15
#define MEAN_LEVEL_SHIFT 9
#define DROPS_MAX 3
#define SOFT_FRAC 8
#define LEVEL_BLOCKS 16

/* LOOP register fields */
#define LOOP_KP(w) ((w) & 31)
#define LOOP_KI(w) ((int)(((unsigned)(w) >> 5) & 31))
#define LOOP_AGC_STEP(w) ((int)(((unsigned)(w) >> 10) & 31))
#define LOOP_THRESH(w) ((int)(((unsigned)(w) >> 15) & 31))
#define LOOP_RAW_LOW(w) ((int)(((unsigned)(w) >> 20) & 15))
#define LOOP_RAW_HIGH(w) ((int)(((unsigned)(w) >> 24) & 15))
#define LOOP_PLL_ON(w) ((int)(((unsigned)(w) >> 28) & 1))
#define LOOP_AGC_ON(w) ((int)(((unsigned)(w) >> 29) & 1))
#define LOOP_AFE_GAIN_ON(w) ((int)(((unsigned)(w) >> 30) & 1))

/* LOCK register fields */
#define LOCK_WINDOW(w) ((w) & 63)
#define LOCK_CENTER(w) ((int)(((unsigned)(w) >> 16) & 0xffff))

/* Command codes at the pins */
#define STEP_UP 1
#define STEP_DOWN 3

/* Blocks between the block that causes a gain step and the first block received at the new gain */
#define GAIN_DELAY 3

/* C[n] = round(2^14 * 2^(-n/4)) for n = -8 to 7 */
static const int comp_table[16] = {65536, 55109, 46341, 38968, 32768, 27554, 23170, 19484,
                                   16384, 13777, 11585, 9742,  8192,  6889,  5793,  4871};

struct loop_state {
  int loop_word;
  int lock_word;

  /* loop state as stored per port, kept across an enable until the first block of the run */
  int restart;
  int gain;
  long long integ;
  long long acc;
  int n;
  int phase_pos;
  int phase_steps;
  int gain_steps;
  int have_last;
  int last_soft;
  int last_dec;
  int gain_seq;
  int gain_valid;
  int edge;
  int clamp;

  /* history-only jobs since the last block that reached the loops, saturating */
  int drops;

  /* equalizer reference tap REF and its HOLD bit, from MODE */
  int ref;
  int hold;

  /* receive path: gain position of the interface and steps still on their way, cleared at enable */
  int rx_n;
  int rx_delta[GAIN_DELAY + 1];
  long long rx_block;
  int peak;

  /* RX_LEVEL: the group being counted and the last complete one */
  int group_count;
  int group_peak;
  int group_sum;
  int level_peak;
  int level_mean;
  int level_valid;

  int command;
};

/* AFE_STATE as the interface holds it. The testbench applies the strobes and the loops' state writes in the
   order of their cycles, because the block model runs behind the engine. */
struct afe_state {
  int n;
  int pending[2];
  int code[2];
  long long block[2];
  int stopped;
};

static struct loop_state loops[CEC_MODEL_PORTS];
static struct afe_state afe[CEC_MODEL_PORTS];

static struct loop_state *loop_get(int port) {
  if (port < 0 || port >= CEC_MODEL_PORTS) {
    fprintf(stderr, "cec_model_loops: port out of range (%d)\n", port);
    abort();
  }
  return &loops[port];
}

static long long asr(long long value, int shift) { return value >= 0 ? value >> shift : ~((~value) >> shift); }

static long long rnd(long long value, int shift) { return shift == 0 ? value : asr(value + (1LL << (shift - 1)), shift); }

static long long sat_loop(long long value) {
  long long max = (1LL << (LOOP_W - 1)) - 1;
  long long min = -(1LL << (LOOP_W - 1));
  return value > max ? max : value < min ? min : value;
}

static int magnitude(int value) { return value < 0 ? -value : value; }

static int signed16(int value) { return ((value & 0xffff) ^ 0x8000) - 0x8000; }

void cec_loops_init(void) {
  memset(loops, 0, sizeof(loops));
  memset(afe, 0, sizeof(afe));
}

void cec_loops_enable(int port) {
  struct loop_state *l = loop_get(port);
  l->restart = 1;
  l->rx_n = 0;
  memset(l->rx_delta, 0, sizeof(l->rx_delta));
  l->rx_block = 0;
  l->command = 0;
}

void cec_model_loop_config(int port, int loop_word) { loop_get(port)->loop_word = loop_word & 0x7fffffff; }

void cec_model_lock_config(int port, int lock_word) { loop_get(port)->lock_word = lock_word & 0xffff003f; }

void cec_model_ref_config(int port, int ref, int hold) {
  struct loop_state *l = loop_get(port);
  l->ref = ref & 63;
  l->hold = hold & 1;
}

/* The reference tap keeps its word in data mode with HOLD, and with PLL_ON as well so do the taps before it */
int cec_loops_held_tap(int port, int mode, int index) {
  struct loop_state *l = loop_get(port);
  if (!l->hold || mode != MODE_DATA) return 0;
  return index == l->ref || (index < l->ref && LOOP_PLL_ON(l->loop_word));
}

void cec_loops_drop(int port) {
  struct loop_state *l = loop_get(port);
  if (l->drops < DROPS_MAX) l->drops++;
}

/* g(k): the loop state's g in data mode with AGC_ON, else the configuration's GAIN. The first block of a
   run starts afresh, so it takes GAIN as well. */
int cec_loops_gain(int port, int mode, int config_gain) {
  struct loop_state *l = loop_get(port);
  return mode == MODE_DATA && LOOP_AGC_ON(l->loop_word) && !l->restart ? l->gain : config_gain;
}

int cec_model_loop_command(int port) { return loop_get(port)->command; }

int cec_model_rx_gain(int port) { return loop_get(port)->rx_n; }

int cec_loops_comp_coef(int n) { return comp_table[n - N_MIN]; }

/* Scales the raw samples of a block back to the gain at enable. Steps sent for earlier blocks take
   effect here. The block clips on a full-scale bus sample or on a clamp of the scaling, and its raw peak
   is taken before the scaling. */
int cec_loops_receive(int port, long long block, const int raw[8], int comp[8], int *sat) {
  struct loop_state *l = loop_get(port);
  int clip = 0;
  int peak = 0;
  int s;

  while (l->rx_block < block) {
    l->rx_block++;
    l->rx_n += l->rx_delta[l->rx_block % (GAIN_DELAY + 1)];
    l->rx_delta[l->rx_block % (GAIN_DELAY + 1)] = 0;
  }
  if (l->rx_n < N_MIN || l->rx_n > N_MAX) {
    fprintf(stderr, "cec_model_loops: port %d gain position %d outside the clamp\n", port, l->rx_n);
    abort();
  }

  *sat = 0;
  for (s = 0; s < SYMS; s++) {
    int sample = ((raw[s] & 0xffff) ^ 0x8000) - 0x8000;
    long long scaled = asr((long long)sample * comp_table[l->rx_n - N_MIN] + (1 << (COMP_FRAC - 1)), COMP_FRAC);
    if (scaled > RX_MAX) {
      scaled = RX_MAX;
      *sat = 1;
      clip = 1;
    } else if (scaled < RX_MIN) {
      scaled = RX_MIN;
      *sat = 1;
      clip = 1;
    }
    comp[s] = (int)scaled;
    if (sample == RX_MAX || sample == RX_MIN) clip = 1;
    if (magnitude(sample) > peak) peak = magnitude(sample);
  }
  l->peak = (peak > RX_MAX ? RX_MAX : peak) >> PEAK_SHIFT;
  return clip;
}

/* Loops of one processed block, after its decisions and marks are known. Returns the flags it sets. */
int cec_loops_block(int port, long long block, int mode, int pam_code, int clipped, int farend, int gain,
                    int config_gain, const int soft[8], const int dec[8]) {
  struct loop_state *l = loop_get(port);
  int seq = (int)(block & SEQ_MASK);
  int prev_soft = 0;
  int prev_dec = 0;
  int phase_cmd = 0;
  int gain_cmd = 0;
  int update = mode == MODE_DATA && !clipped && !farend;
  int drops = l->drops;
  int held_off;
  int flags = 0;
  int w = l->loop_word;
  int window = LOCK_WINDOW(l->lock_word);
  int s;

  /* The first block of a run starts from the initial state, also when block 0 was dropped. */
  if (l->restart) {
    l->restart = 0;
    l->gain = config_gain;
    l->integ = 0;
    l->acc = 0;
    l->n = 0;
    l->phase_pos = 0;
    l->phase_steps = 0;
    l->gain_steps = 0;
    l->have_last = 0;
    l->gain_valid = 0;
    l->edge = 0;
    l->clamp = 0;
    l->group_count = 0;
    l->group_peak = 0;
    l->group_sum = 0;
    l->level_peak = 0;
    l->level_mean = 0;
    l->level_valid = 0;
  }

  /* Receive level of every block that reaches the loops */
  if (l->peak > l->group_peak) l->group_peak = l->peak;
  l->group_sum += l->peak;
  if (++l->group_count == LEVEL_BLOCKS) {
    l->level_peak = l->group_peak;
    l->level_mean = l->group_sum;
    l->level_valid = 1;
    l->group_count = 0;
    l->group_peak = 0;
    l->group_sum = 0;
  }

  /* Symbol -1 is used only when no block was dropped since the last one here. After one drop the hold-off
     still counts by SEQ, and after two or more the last gain command is already in effect. */
  l->command = 0;
  l->drops = 0;
  if (l->have_last && drops == 0) {
    prev_soft = l->last_soft;
    prev_dec = l->last_dec;
  }
  held_off = l->gain_valid && drops < 2 &&
             (((seq - l->gain_seq) & SEQ_MASK) == 1 || ((seq - l->gain_seq) & SEQ_MASK) == 2);

  /* Precursor timing error (the slicer error of symbol s-1 times the decision of symbol s) and PI filter */
  if (update && LOOP_PLL_ON(w)) {
    long long mm = 0;
    long long threshold = 1LL << LOOP_THRESH(w);
    for (s = 0; s < SYMS; s++) {
      int soft_before = s == 0 ? prev_soft : soft[s - 1];
      int dec_before = s == 0 ? prev_dec : dec[s - 1];
      mm += (long long)dec[s] * ((long long)dec_before * (1 << SOFT_FRAC) - soft_before);
    }
    l->integ = sat_loop(l->integ + rnd(mm, LOOP_KI(w)));
    l->acc = sat_loop(l->acc + rnd(mm, LOOP_KP(w)) + l->integ);
    /* A command takes half the threshold out of A (1 at THRESH = 0), so a step back needs 1.5 times it.
       A command refused at the window edge takes it out as well, and it also drops the part of I that
       pushes past the edge, or I would keep growing while the loop is held there. */
    if (l->acc >= threshold || l->acc <= -threshold) {
      int later = l->acc >= threshold;
      int offset = signed16(l->phase_pos - LOCK_CENTER(l->lock_word));
      int refused = window > 0 && (later ? offset >= window : offset <= -window);
      l->acc += later ? -(threshold - (threshold >> 1)) : threshold - (threshold >> 1);
      if (refused) {
        if (later ? l->integ > 0 : l->integ < 0) l->integ = 0;
        l->edge = 1;
        flags |= CEC_MODEL_FLAG_LOCK;
      } else {
        phase_cmd = later ? STEP_UP : STEP_DOWN;
        l->phase_pos += later ? 1 : -1;
        l->edge = 0;
      }
    }
  }

  /* AGC against the mean level of the constellation. A training block ran at GAIN, so the AGC's g stays
     in the state for the next data-mode block. */
  if (mode == MODE_DATA) l->gain = gain;
  if (update && LOOP_AGC_ON(w)) {
    long long level = 0;
    long long next;
    for (s = 0; s < SYMS; s++) level += (1LL << (pam_code + MEAN_LEVEL_SHIFT)) - magnitude(soft[s]);
    next = gain + rnd(level, LOOP_AGC_STEP(w));
    l->clamp = next < GAIN_MIN || next > GAIN_MAX;
    if (l->clamp) flags |= CEC_MODEL_FLAG_SAT;
    l->gain = (int)(next < GAIN_MIN ? GAIN_MIN : next > GAIN_MAX ? GAIN_MAX : next);
  }

  /* AFE gain step from the raw peak. A clipped block may only step down. */
  if (mode == MODE_DATA && !farend && !held_off && LOOP_AFE_GAIN_ON(w)) {
    if (l->peak >= LOOP_RAW_HIGH(w) && l->n > N_MIN) {
      gain_cmd = STEP_DOWN;
      l->n--;
    } else if (!clipped && l->peak < LOOP_RAW_LOW(w) && l->n < N_MAX) {
      gain_cmd = STEP_UP;
      l->n++;
    }
  }

  /* Hold-off of the next two blocks after a gain command */
  if (gain_cmd) {
    l->gain_seq = seq;
    l->gain_valid = 1;
  } else if (!held_off) {
    l->gain_valid = 0;
  }

  if (phase_cmd) l->phase_steps = (l->phase_steps + 1) & COUNT_MASK;
  if (gain_cmd) {
    l->gain_steps = (l->gain_steps + 1) & COUNT_MASK;
    l->rx_delta[(block + GAIN_DELAY) % (GAIN_DELAY + 1)] += gain_cmd == STEP_UP ? 1 : -1;
  }
  l->command = phase_cmd | (gain_cmd << 2);

  l->have_last = 1;
  l->last_soft = soft[SYMS - 1];
  l->last_dec = dec[SYMS - 1];
  return flags;
}

/* Status words 0x00 to 0x10 of the port's status block */
void cec_model_loop_status(int port, int status[5]) {
  struct loop_state *l = loop_get(port);
  status[0] = l->gain;
  status[1] = (l->n & 15) | (l->gain_steps << 16);
  status[2] = (l->phase_pos & 0xffff) | (l->phase_steps << 16);
  status[3] = (int)l->integ;
  status[4] = (int)l->acc;
}

/* Status word 0x24, LOCK_STATUS */
int cec_model_lock_status(int port) {
  struct loop_state *l = loop_get(port);
  return l->edge | (l->clamp << 1);
}

/* Status word 0x2C, RX_LEVEL */
int cec_model_rx_level(int port) {
  struct loop_state *l = loop_get(port);
  return l->level_peak | (l->level_mean << 8) | (l->group_count << 16) | (l->level_valid << 24);
}

/* AFE_STATE events */
static struct afe_state *afe_get(int port) {
  (void)loop_get(port);
  return &afe[port];
}

void cec_model_afe_enable(int port) { memset(afe_get(port), 0, sizeof(struct afe_state)); }

void cec_model_afe_stop(int port) { afe_get(port)->stopped = 1; }

/* The loops' state write of a block of the run, with the command it made */
void cec_model_afe_request(int port, long long block, int code) {
  struct afe_state *a = afe_get(port);
  int parity = (int)(block & 1);
  if (code == 0) return;
  a->pending[parity] = 1;
  a->code[parity] = code & 15;
  a->block[parity] = block;
}

/* A strobe that the interface takes, by symbol number in the run. The last symbol of block k + 2 carries
   the command of block k. */
void cec_model_afe_symbol(int port, long long symbol) {
  struct afe_state *a = afe_get(port);
  long long block = symbol / 8 - 2;
  int parity = (int)(block & 1);
  int gain;
  if (a->stopped || symbol % 8 != 7 || block < 0) return;
  if (!a->pending[parity] || a->block[parity] != block) return;
  gain = (a->code[parity] >> 2) & 3;
  if (gain == STEP_UP) a->n++;
  if (gain == STEP_DOWN) a->n--;
  a->pending[parity] = 0;
  a->code[parity] = 0;
}

/* Status word 0x28, AFE_STATE */
int cec_model_afe_status(int port) {
  struct afe_state *a = afe_get(port);
  unsigned word = (unsigned)a->n & 15;
  int parity;
  for (parity = 0; parity < 2; parity++) {
    if (!a->pending[parity]) continue;
    word |= 1u << (4 + parity);
    word |= ((unsigned)a->code[parity] | (((unsigned)a->block[parity] & SEQ_MASK) << 4)) << (16 + 8 * parity);
  }
  return (int)word;
}
