/* Register header values handed to the register map check */
#include "cec_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

unsigned cec_regs_addr(int index, int port) {
  switch (index) {
    case 0: return CEC_ID;
    case 1: return CEC_STATUS;
    case 2: return CEC_LOAD;
    case 3: return CEC_BLOCKING;
    case 4: return CEC_COMMIT;
    case 5: return CEC_COMMIT_STATUS;
    case 6: return CEC_IRQ_STATUS;
    case 7: return CEC_IRQ_ENABLE;
    case 8: return CEC_IRQ_PORTS_LO;
    case 9: return CEC_IRQ_PORTS_HI;
    case 10: return CEC_PERF_CYCLES;
    case 11: return CEC_PERF_BUSY;
    case 12: return CEC_PERF_LANES;
    case 13: return CEC_PERF_CLEAR;
    case 14: return CEC_PERIOD(port);
    case 15: return CEC_TAPS(port);
    case 16: return CEC_POOL_BASE(port);
    case 17: return CEC_MODE(port);
    case 18: return CEC_STEP(port);
    case 19: return CEC_GEAR(port);
    case 20: return CEC_GAIN(port);
    case 21: return CEC_PORT_STATUS(port);
    case 22: return CEC_OVERRUNS(port);
    case 23: return CEC_POOL_WORD(port * 128);
    case 24: return CEC_ID_VALUE;
    case 25: return CEC_LOOP(port);
    case 26: return CEC_MON(port);
    case 27: return CEC_STAT_LIVE_GAIN(port);
    case 28: return CEC_STAT_AFE_GAIN(port);
    case 29: return CEC_STAT_PHASE_POS(port);
    case 30: return CEC_STAT_LOOP_INTEG(port);
    case 31: return CEC_STAT_LOOP_ACC(port);
    case 32: return CEC_STAT_MSE(port);
    case 33: return CEC_STAT_RES_POWER(port);
    case 34: return CEC_STAT_EST_POWER(port);
    case 35: return CEC_STAT_CONV(port);
    case 36: return CEC_STAT_BASE(port);
    case 37: return CEC_LOCK(port);
    case 38: return CEC_STAT_LOCK_STATUS(port);
    case 39: return CEC_STAT_AFE_STATE(port);
    case 40: return CEC_STAT_RX_LEVEL(port);
    default: return 0xffffffffu;
  }
}

unsigned cec_regs_field(int index) {
  switch (index) {
    case 0: return CEC_TAPS_VALUE(256, 48, 16);
    case 1: return CEC_MODE_VALUE(CEC_MODE_DATA, 3, 2, CEC_FREEZE_EC | CEC_FREEZE_FB);
    case 2: return CEC_STEP_VALUE(1, 2, 3, 4, 5, 6);
    case 3: return CEC_GEAR_VALUE(0xabcd, 17);
    case 4: return CEC_PSTAT_PENDING | CEC_PSTAT_STOPPING | CEC_PSTAT_CLIP;
    case 5: return (CEC_RESULT_REFUSED << 8) | (CEC_REASON_CLEARING << 12) | 47u;
    case 6: return CEC_IRQ_COMMIT | CEC_IRQ_OVERRUN;
    case 7: return CEC_LOOP_VALUE(3, 5, 7, 20, 2, 12, CEC_LOOP_PLL_ON | CEC_LOOP_AFE_GAIN_ON);
    case 8: return CEC_LOOP_VALUE(31, 0, 31, 0, 15, 0, CEC_LOOP_AGC_ON);
    case 9: return CEC_MON_VALUE(4, 6, 3, 1000, 17);
    case 10: return CEC_MON_VALUE(15, 0, 15, 0xfff, 0);
    case 11: return CEC_PSTAT_CONV | CEC_PSTAT_FAREND | CEC_PSTAT_OVERRUN;
    case 12: return CEC_IRQ_CONV | CEC_IRQ_COMMIT | CEC_IRQ_FAREND;
    case 13: return CEC_MODE_VALUE(CEC_MODE_TRAIN, 0, 0, 0) | CEC_MODE_REF(47, 1);
    case 14: return CEC_MODE_REF(63, 0);
    case 15: return CEC_LOCK_VALUE(5, -3);
    case 16: return CEC_LOCK_VALUE(63, 32767);
    case 17: return CEC_PSTAT_LOCK | CEC_PSTAT_SAT;
    case 18: return CEC_IRQ_LOCK | CEC_IRQ_COMMIT;
    case 19: return CEC_STAT_LOCK_EDGE;
    case 20: return CEC_STAT_LOCK_CLAMP;
    default: return 0xffffffffu;
  }
}

/* Fields that the header takes out of a status word */
int cec_regs_decode(int index, unsigned word) {
  switch (index) {
    case 0: return CEC_AFE_N(word);
    case 1: return (int)CEC_AFE_PENDING(word, 0);
    case 2: return (int)CEC_AFE_PENDING(word, 1);
    case 3: return (int)CEC_AFE_CMD_PHASE(CEC_AFE_COMMAND(word, 0));
    case 4: return (int)CEC_AFE_CMD_GAIN(CEC_AFE_COMMAND(word, 0));
    case 5: return (int)CEC_AFE_CMD_BLOCK(CEC_AFE_COMMAND(word, 0));
    case 6: return (int)CEC_AFE_CMD_PHASE(CEC_AFE_COMMAND(word, 1));
    case 7: return (int)CEC_AFE_CMD_GAIN(CEC_AFE_COMMAND(word, 1));
    case 8: return (int)CEC_AFE_CMD_BLOCK(CEC_AFE_COMMAND(word, 1));
    case 9: return (int)CEC_RX_PEAK(word);
    case 10: return (int)CEC_RX_MEAN(word);
    case 11: return (int)CEC_RX_COUNT(word);
    case 12: return (word & CEC_RX_VALID) != 0u;
    case 13: return (int)CEC_CMD_NONE;
    case 14: return (int)CEC_CMD_UP;
    case 15: return (int)CEC_CMD_DOWN;
    case 16: return (int)CEC_RX_LEVEL_BLOCKS;
    default: return -1000;
  }
}

#ifdef __cplusplus
}
#endif
