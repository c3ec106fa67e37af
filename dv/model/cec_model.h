/* Crocus-EC bit-exact fixed-point model, one port block per call */
#ifndef CEC_MODEL_H
#define CEC_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

#define CEC_MODEL_PORTS 48
#define CEC_MODEL_SYMS 8
#define CEC_MODEL_POOL_WORDS 6144

/* Flag bits of cec_model_flags */
#define CEC_MODEL_FLAG_OVERRUN 1
#define CEC_MODEL_FLAG_SAT 2
#define CEC_MODEL_FLAG_CLIP 4
#define CEC_MODEL_FLAG_FAREND 8
#define CEC_MODEL_FLAG_CONV 16
#define CEC_MODEL_FLAG_LOCK 32

/* Word kinds, as CEC_KIND_* */
#define CEC_MODEL_KIND_PAD 0
#define CEC_MODEL_KIND_EC 1
#define CEC_MODEL_KIND_FF 2
#define CEC_MODEL_KIND_FB 3

/* Engine and ports */
void cec_model_init(void);
void cec_model_pool_write(int addr, int data);
int cec_model_pool_read(int addr);
void cec_model_configure(int port, int period, int nec, int nff, int nfb, int base, int mode, int pam_code,
                         int decim_code, int freeze, int ec_start, int ec_final, int ff_start, int ff_final,
                         int fb_start, int fb_final, int gear_interval, int leak, int gain);
void cec_model_block(int port, const int rx[8], const int tx[8], int dec[8], int soft[8], int user[8]);
void cec_model_drop(int port, const int rx[8], const int tx[8]);
int cec_model_flags(int port);
void cec_model_clear_flags(int port, int mask);
void cec_model_last_z(int port, int z[8], int est[8]);
int cec_model_clip_hold(void);
int cec_model_lms_word(int word, long long grad, int step, int leak, int sign, int no_grad, int *sat);

/* Timing and gain loops: LOOP and LOCK register words, REF and HOLD of MODE, command of the last block ([1:0] phase,
   [3:2] gain), AFE gain position that compensated the last block, status words 0x00 to 0x10 and 0x24 */
void cec_model_loop_config(int port, int loop_word);
void cec_model_lock_config(int port, int lock_word);
void cec_model_ref_config(int port, int ref, int hold);
int cec_model_loop_command(int port);
int cec_model_rx_gain(int port);
void cec_model_loop_status(int port, int status[5]);
int cec_model_lock_status(int port);

/* Receive level, status word 0x2C */
int cec_model_rx_level(int port);

/* AFE interface status, word 0x28: enable, stop, the loops' state write of a block with its command and a strobe
   taken by the interface, applied in the order of their cycles */
void cec_model_afe_enable(int port);
void cec_model_afe_stop(int port);
void cec_model_afe_request(int port, long long block, int code);
void cec_model_afe_symbol(int port, long long symbol);
int cec_model_afe_status(int port);

/* Monitors (cec_model_mon.c): MON register word, status words by byte offset, far-end marks so far */
void cec_model_mon_init(void);
void cec_model_mon_configure(int port, int mon_word);
int cec_model_mon_block(int port, int restart_state, int mode, int clip, const int z[8], const int est[8],
                        const int eg[8], int *farend);
void cec_model_mon_drop(int port, int restart_state);
int cec_model_mon_status(int port, int offset);
long long cec_model_mon_marks(int port);

/* Helpers for unit tests and the echo run (not imported over DPI) */
long long cec_model_rnd(long long value, int shift);
long long cec_model_rnd_even(long long value, int shift);
long long cec_model_sat(long long value, int width, int *clamped);
int cec_model_slice(long long y, int pam_code);
int cec_model_rows(int nec, int nff, int nfb);
int cec_model_word_tap(int nec, int nff, int nfb, int offset, int *index);
int cec_model_gear(int port);

/* Loops hooks of the block model (cec_model_loops.c) */
void cec_loops_init(void);
void cec_loops_enable(int port);
int cec_loops_receive(int port, long long block, const int raw[8], int comp[8], int *sat);
int cec_loops_gain(int port, int mode, int config_gain);
int cec_loops_block(int port, long long block, int mode, int pam_code, int clipped, int farend, int gain,
                    int config_gain, const int soft[8], const int dec[8]);
void cec_loops_drop(int port);
int cec_loops_held_tap(int port, int mode, int index);
int cec_loops_comp_coef(int n);

#ifdef __cplusplus
}
#endif

#endif
