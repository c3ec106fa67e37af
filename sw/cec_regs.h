/* Crocus-EC register map for software */
#ifndef CEC_REGS_H
#define CEC_REGS_H

#include <stdint.h>

#define CEC_NUM_PORTS 48u
#define CEC_POOL_WORDS 6144u

/* Global registers */
#define CEC_ID 0x0000u
#define CEC_STATUS 0x0004u
#define CEC_LOAD 0x0008u
#define CEC_BLOCKING 0x000cu
#define CEC_COMMIT 0x0010u
#define CEC_COMMIT_STATUS 0x0014u
#define CEC_IRQ_STATUS 0x0020u
#define CEC_IRQ_ENABLE 0x0024u
#define CEC_IRQ_PORTS_LO 0x0028u
#define CEC_IRQ_PORTS_HI 0x002cu
#define CEC_PERF_CYCLES 0x0040u
#define CEC_PERF_BUSY 0x0044u
#define CEC_PERF_LANES 0x0048u
#define CEC_PERF_CLEAR 0x004cu

#define CEC_ID_VALUE 0x0cec0100u

#define CEC_STATUS_READY (1u << 0)
#define CEC_STATUS_EVALUATING (1u << 1)

/* Per-port registers */
#define CEC_PORT_BASE(p) (0x1000u + 0x40u * (uint32_t)(p))
#define CEC_PERIOD(p) (CEC_PORT_BASE(p) + 0x00u)
#define CEC_TAPS(p) (CEC_PORT_BASE(p) + 0x04u)
#define CEC_POOL_BASE(p) (CEC_PORT_BASE(p) + 0x08u)
#define CEC_MODE(p) (CEC_PORT_BASE(p) + 0x0cu)
#define CEC_STEP(p) (CEC_PORT_BASE(p) + 0x10u)
#define CEC_GEAR(p) (CEC_PORT_BASE(p) + 0x14u)
#define CEC_GAIN(p) (CEC_PORT_BASE(p) + 0x18u)
#define CEC_LOOP(p) (CEC_PORT_BASE(p) + 0x1cu)
#define CEC_PORT_STATUS(p) (CEC_PORT_BASE(p) + 0x20u)
#define CEC_OVERRUNS(p) (CEC_PORT_BASE(p) + 0x24u)
#define CEC_MON(p) (CEC_PORT_BASE(p) + 0x28u)
#define CEC_LOCK(p) (CEC_PORT_BASE(p) + 0x2cu)

/* Per-port status block, read-only */
#define CEC_STAT_BASE(p) (0x2000u + 0x40u * (uint32_t)(p))
#define CEC_STAT_LIVE_GAIN(p) (CEC_STAT_BASE(p) + 0x00u)
#define CEC_STAT_AFE_GAIN(p) (CEC_STAT_BASE(p) + 0x04u)
#define CEC_STAT_PHASE_POS(p) (CEC_STAT_BASE(p) + 0x08u)
#define CEC_STAT_LOOP_INTEG(p) (CEC_STAT_BASE(p) + 0x0cu)
#define CEC_STAT_LOOP_ACC(p) (CEC_STAT_BASE(p) + 0x10u)
#define CEC_STAT_MSE(p) (CEC_STAT_BASE(p) + 0x14u)
#define CEC_STAT_RES_POWER(p) (CEC_STAT_BASE(p) + 0x18u)
#define CEC_STAT_EST_POWER(p) (CEC_STAT_BASE(p) + 0x1cu)
#define CEC_STAT_CONV(p) (CEC_STAT_BASE(p) + 0x20u)
#define CEC_STAT_LOCK_STATUS(p) (CEC_STAT_BASE(p) + 0x24u)
#define CEC_STAT_AFE_STATE(p) (CEC_STAT_BASE(p) + 0x28u)
#define CEC_STAT_RX_LEVEL(p) (CEC_STAT_BASE(p) + 0x2cu)

/* Pool window */
#define CEC_POOL_WORD(a) (0x8000u + 4u * (uint32_t)(a))

/* Field helpers */
#define CEC_TAPS_VALUE(nec, nff, nfb) \
  (((uint32_t)(nec) & 0x1ffu) | (((uint32_t)(nff) & 0x3fu) << 16) | (((uint32_t)(nfb) & 0x1fu) << 24))

#define CEC_MODE_OFF 0u
#define CEC_MODE_TRAIN 1u
#define CEC_MODE_DATA 2u
#define CEC_FREEZE_EC 1u
#define CEC_FREEZE_FF 2u
#define CEC_FREEZE_FB 4u
#define CEC_MODE_VALUE(mode, pam_code, decim_code, freeze)                             \
  (((uint32_t)(mode) & 3u) | (((uint32_t)(pam_code) & 3u) << 4) |                      \
   (((uint32_t)(decim_code) & 3u) << 8) | (((uint32_t)(freeze) & 7u) << 12))

/* Equalizer reference tap: f(ref) is the cursor, held in data mode with hold set */
#define CEC_MODE_REF(ref, hold) ((((uint32_t)(ref) & 63u) << 16) | (((uint32_t)(hold) & 1u) << 22))

#define CEC_STEP_VALUE(ec_start, ec_final, ff_start, ff_final, fb_start, fb_final)     \
  (((uint32_t)(ec_start) & 31u) | (((uint32_t)(ec_final) & 31u) << 5) |                \
   (((uint32_t)(ff_start) & 31u) << 10) | (((uint32_t)(ff_final) & 31u) << 15) |       \
   (((uint32_t)(fb_start) & 31u) << 20) | (((uint32_t)(fb_final) & 31u) << 25))

#define CEC_GEAR_VALUE(interval, leak) (((uint32_t)(interval) & 0xffffu) | (((uint32_t)(leak) & 31u) << 16))

/* Timing and gain loops */
#define CEC_LOOP_PLL_ON (1u << 28)
#define CEC_LOOP_AGC_ON (1u << 29)
#define CEC_LOOP_AFE_GAIN_ON (1u << 30)
#define CEC_LOOP_VALUE(kp, ki, agc_step, thresh, raw_low, raw_high, enables)          \
  (((uint32_t)(kp) & 31u) | (((uint32_t)(ki) & 31u) << 5) |                           \
   (((uint32_t)(agc_step) & 31u) << 10) | (((uint32_t)(thresh) & 31u) << 15) |        \
   (((uint32_t)(raw_low) & 15u) << 20) | (((uint32_t)(raw_high) & 15u) << 24) |       \
   ((uint32_t)(enables) & (CEC_LOOP_PLL_ON | CEC_LOOP_AGC_ON | CEC_LOOP_AFE_GAIN_ON)))

/* Monitors */
#define CEC_MON_VALUE(mse_avg, res_avg, fe_ratio, conv_blocks, conv_exp)             \
  (((uint32_t)(mse_avg) & 15u) | (((uint32_t)(res_avg) & 15u) << 4) |                 \
   (((uint32_t)(fe_ratio) & 15u) << 8) | (((uint32_t)(conv_blocks) & 0xfffu) << 12) |  \
   (((uint32_t)(conv_exp) & 31u) << 24))

/* Phase window: CENTER is a signed phase position, WINDOW 0 turns the window off */
#define CEC_LOCK_VALUE(window, center) (((uint32_t)(window) & 63u) | (((uint32_t)(center) & 0xffffu) << 16))

/* Port status */
#define CEC_PSTAT_OVERRUN (1u << 0)
#define CEC_PSTAT_SAT (1u << 1)
#define CEC_PSTAT_CLIP (1u << 2)
#define CEC_PSTAT_FAREND (1u << 3)
#define CEC_PSTAT_CONV (1u << 4)
#define CEC_PSTAT_LOCK (1u << 5)
#define CEC_PSTAT_PENDING (1u << 8)
#define CEC_PSTAT_STOPPING (1u << 9)
#define CEC_PSTAT_MODE(v) (((v) >> 10) & 3u)

/* Status block fields */
#define CEC_STAT_GAIN_G(v) ((v) & 0x3ffffu)
#define CEC_STAT_AFE_GAIN_N(v) ((int32_t)((v) & 7u) - (int32_t)((v) & 8u))
#define CEC_STAT_PHASE_NET(v) ((int32_t)((v) & 0x7fffu) - (int32_t)((v) & 0x8000u))
#define CEC_STAT_STEPS_SENT(v) (((v) >> 16) & 0xffffu)
#define CEC_STAT_CONV_BELOW (1u << 0)
#define CEC_STAT_CONV_COUNT(v) (((v) >> 16) & 0xfffu)
#define CEC_STAT_LOCK_EDGE (1u << 0)
#define CEC_STAT_LOCK_CLAMP (1u << 1)

/* AFE_STATE: interface gain position and the commands pending by block parity (0 even, 1 odd) */
#define CEC_AFE_N(v) ((int32_t)((v) & 7u) - (int32_t)((v) & 8u))
#define CEC_AFE_PENDING(v, parity) (((v) >> (4u + (uint32_t)(parity))) & 1u)
#define CEC_AFE_COMMAND(v, parity) (((v) >> (16u + 8u * (uint32_t)(parity))) & 0xffu)
#define CEC_AFE_CMD_PHASE(c) ((c) & 3u)
#define CEC_AFE_CMD_GAIN(c) (((c) >> 2) & 3u)
#define CEC_AFE_CMD_BLOCK(c) (((c) >> 4) & 15u)
#define CEC_CMD_NONE 0u
#define CEC_CMD_UP 1u
#define CEC_CMD_DOWN 3u

/* RX_LEVEL: raw peaks P of the blocks, in groups of CEC_RX_LEVEL_BLOCKS */
#define CEC_RX_LEVEL_BLOCKS 16u
#define CEC_RX_PEAK(v) ((v) & 15u)
#define CEC_RX_MEAN(v) (((v) >> 8) & 0xffu)
#define CEC_RX_COUNT(v) (((v) >> 16) & 15u)
#define CEC_RX_VALID (1u << 24)

/* Commit status */
#define CEC_COMMIT_PORT(v) ((v) & 0x3fu)
#define CEC_COMMIT_RESULT(v) (((v) >> 8) & 3u)
#define CEC_COMMIT_REASON(v) (((v) >> 12) & 15u)
#define CEC_RESULT_IDLE 0u
#define CEC_RESULT_EVALUATING 1u
#define CEC_RESULT_ACCEPTED 2u
#define CEC_RESULT_REFUSED 3u

#define CEC_REASON_NONE 0u
#define CEC_REASON_RANGE 1u
#define CEC_REASON_ALIGN 2u
#define CEC_REASON_POOL 3u
#define CEC_REASON_OVERLAP 4u
#define CEC_REASON_INPLACE 5u
#define CEC_REASON_LOAD 6u
#define CEC_REASON_BLOCKING 7u
#define CEC_REASON_BUSY 8u
#define CEC_REASON_CLEARING 9u

/* Reset values of the global and per-port registers */
#define CEC_ID_RESET CEC_ID_VALUE
#define CEC_STATUS_RESET 0u
#define CEC_LOAD_RESET 0u
#define CEC_BLOCKING_RESET 0u
#define CEC_COMMIT_STATUS_RESET 0u
#define CEC_IRQ_STATUS_RESET 0u
#define CEC_IRQ_ENABLE_RESET 0u
#define CEC_IRQ_PORTS_LO_RESET 0u
#define CEC_IRQ_PORTS_HI_RESET 0u
#define CEC_PERF_CYCLES_RESET 0u
#define CEC_PERF_BUSY_RESET 0u
#define CEC_PERF_LANES_RESET 0u

#define CEC_PERIOD_RESET 1536u
#define CEC_TAPS_RESET CEC_TAPS_VALUE(80u, 24u, 8u)
#define CEC_POOL_BASE_RESET 0u
#define CEC_MODE_RESET (CEC_MODE_VALUE(CEC_MODE_OFF, 2u, 1u, 0u) | CEC_MODE_REF(0u, 0u))
#define CEC_STEP_RESET CEC_STEP_VALUE(2u, 7u, 14u, 18u, 10u, 14u)
#define CEC_GEAR_RESET CEC_GEAR_VALUE(1024u, 0u)
#define CEC_GAIN_RESET 256u
#define CEC_LOOP_RESET 0u
#define CEC_PORT_STATUS_RESET 0u
#define CEC_OVERRUNS_RESET 0u
#define CEC_MON_RESET 0u
#define CEC_LOCK_RESET 0u

/* Interrupt status bits */
#define CEC_IRQ_OVERRUN (1u << 0)
#define CEC_IRQ_SAT (1u << 1)
#define CEC_IRQ_CLIP (1u << 2)
#define CEC_IRQ_FAREND (1u << 3)
#define CEC_IRQ_COMMIT (1u << 4)
#define CEC_IRQ_CONV (1u << 5)
#define CEC_IRQ_LOCK (1u << 6)

#endif
