/* Crocus-EC bit-exact model of the monitors: block powers, averages, far-end mark and convergence */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cec_model.h"

#define SYMS CEC_MODEL_SYMS

/* MON register fields */
#define MON_MSE_AVG(w) ((w) & 0xf)
#define MON_RES_AVG(w) (((w) >> 4) & 0xf)
#define MON_FE_RATIO(w) (((w) >> 8) & 0xf)
#define MON_CONV_BLOCKS(w) (((w) >> 12) & 0xfff)
#define MON_CONV_EXP(w) (((w) >> 24) & 0x1f)

#define POWER_SHIFT 9
#define POWER_MAX 0xffffffffLL
#define AVG_FRAC 16
#define AVG_MASK ((1LL << 48) - 1)
#define COUNT_FULL 16
#define CONV_MAX 4095

#define MODE_TRAIN 1
#define MODE_DATA 2

/* Status words, by byte offset in the port's status block */
#define STAT_MSE 0x14
#define STAT_RES_POWER 0x18
#define STAT_EST_POWER 0x1c
#define STAT_CONV 0x20
#define STAT_LOCK 0x24
#define STAT_AFE_STATE 0x28
#define STAT_RX_LEVEL 0x2c

struct mon_state {
  int config;
  int64_t mse_avg;
  int64_t res_avg;
  int64_t est_avg;
  int avg_count;
  int mse_seeded;
  int conv_below;
  int conv_count;
  long long marks;
};

static struct mon_state mon[CEC_MODEL_PORTS];

static struct mon_state *mon_get(int port) {
  if (port < 0 || port >= CEC_MODEL_PORTS) {
    fprintf(stderr, "cec_model_mon: port out of range (%d)\n", port);
    abort();
  }
  return &mon[port];
}

/* Sum of eight exact squares, shifted and clamped once */
static int64_t block_power(const int value[SYMS]) {
  int64_t sum = 0;
  int s;
  for (s = 0; s < SYMS; s++) sum += (int64_t)value[s] * value[s];
  sum >>= POWER_SHIFT;
  return sum > POWER_MAX ? POWER_MAX : sum;
}

/* The difference has 49 bits and shifts toward minus infinity */
static int64_t average(int64_t avg, int64_t value, int shift, int first) {
  int64_t diff;
  if (first) return value << AVG_FRAC;
  diff = (value << AVG_FRAC) - avg;
  diff = diff >= 0 ? diff >> shift : ~((~diff) >> shift);
  return (avg + diff) & AVG_MASK;
}

static void restart(struct mon_state *m) {
  int config = m->config;
  long long marks = m->marks;
  memset(m, 0, sizeof(*m));
  m->config = config;
  m->marks = marks;
}

void cec_model_mon_init(void) { memset(mon, 0, sizeof(mon)); }

void cec_model_mon_configure(int port, int mon_word) { mon_get(port)->config = mon_word & 0x1fffffff; }

int cec_model_mon_block(int port, int restart_state, int mode, int clip, const int z[SYMS], const int est[SYMS],
                        const int eg[SYMS], int *farend) {
  struct mon_state *m = mon_get(port);
  int flags = 0;
  int fe_ratio = MON_FE_RATIO(m->config);
  int conv_blocks = MON_CONV_BLOCKS(m->config);

  if (restart_state) restart(m);
  *farend = 0;

  if (mode == MODE_TRAIN) {
    int64_t residual = block_power(z);
    int64_t estimate = block_power(est);
    int64_t reference = (m->res_avg >> AVG_FRAC) << fe_ratio;

    if (fe_ratio != 0 && !clip && m->avg_count == COUNT_FULL && residual > reference) {
      *farend = 1;
      m->marks++;
      flags |= CEC_MODEL_FLAG_FAREND;
    } else if (!clip) {
      m->res_avg = average(m->res_avg, residual, MON_RES_AVG(m->config), m->avg_count == 0);
      m->est_avg = average(m->est_avg, estimate, MON_RES_AVG(m->config), m->avg_count == 0);
      if (m->avg_count < COUNT_FULL) m->avg_count++;
    }
  }

  if (mode == MODE_DATA && !clip) {
    m->mse_avg = average(m->mse_avg, block_power(eg), MON_MSE_AVG(m->config), !m->mse_seeded);
    m->mse_seeded = 1;
    m->conv_below = (m->mse_avg >> AVG_FRAC) < (1LL << MON_CONV_EXP(m->config));
    if (!m->conv_below) m->conv_count = 0;
    else if (m->conv_count < CONV_MAX) {
      m->conv_count++;
      if (conv_blocks != 0 && m->conv_count == conv_blocks) flags |= CEC_MODEL_FLAG_CONV;
    }
  }
  return flags;
}

/* A history-only job restarts the state when it is the first job, and updates nothing else */
void cec_model_mon_drop(int port, int restart_state) {
  if (restart_state) restart(mon_get(port));
}

int cec_model_mon_status(int port, int offset) {
  struct mon_state *m = mon_get(port);
  switch (offset) {
    case STAT_MSE: return (int)(uint32_t)(m->mse_avg >> AVG_FRAC);
    case STAT_RES_POWER: return (int)(uint32_t)(m->res_avg >> AVG_FRAC);
    case STAT_EST_POWER: return (int)(uint32_t)(m->est_avg >> AVG_FRAC);
    case STAT_CONV: return (m->conv_below & 1) | ((m->conv_count & 0xfff) << 16);
    case STAT_LOCK: return cec_model_lock_status(port);
    case STAT_AFE_STATE: return cec_model_afe_status(port);
    case STAT_RX_LEVEL: return cec_model_rx_level(port);
    default: return 0;
  }
}

long long cec_model_mon_marks(int port) { return mon_get(port)->marks; }
