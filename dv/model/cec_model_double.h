/* Crocus-EC double-precision model of one port, the accuracy reference */
#ifndef CEC_MODEL_DOUBLE_H
#define CEC_MODEL_DOUBLE_H

#ifdef __cplusplus
extern "C" {
#endif

#define CEC_DOUBLE_NEC_MAX 256
#define CEC_DOUBLE_NFF_MAX 48
#define CEC_DOUBLE_NFB_MAX 16
#define CEC_DOUBLE_HIST_LEN 512
#define CEC_DOUBLE_CLIP_HOLD 6

/* Register fields as in the bit-exact model, steps as shift counts */
struct cec_double_config {
  int nec;
  int nff;
  int nfb;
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
  int loop;
  int lock;
  int ref;
  int hold;

  /* Not a register field. A trial in this model only: the update after each phase command also moves every
     echo tap by c (h(i+1) - h(i-1)) / 128, c = +1 later and -1 earlier. */
  int echo_follow;

  /* Not a register field. A trial in this model only: when nonzero, the equalizer gradient of a block is scaled
     by the block's g over this value. The equalizer's effective step, g times the receive power, then stays where
     it was when g had this value. */
  double ff_gain_ref;

  /* Not a register field. A trial in this model only: when nonzero, the AGC update is scaled by g over this
     value, which makes the update proportional to g, so the AGC's loop gain no longer depends on the level. */
  double agc_gain_ref;
};

/* Coefficients in real units: echo taps in full scale per level, equalizer
   taps as plain gains (unit cursor 1.0), feedback taps in levels per level.
   z and est are in full scale, y and soft in slicer levels. */
struct cec_double_port {
  struct cec_double_config cfg;
  int enabled;
  double ec[CEC_DOUBLE_NEC_MAX];
  double ff[CEC_DOUBLE_NFF_MAX];
  double fb[CEC_DOUBLE_NFB_MAX];

  long long block;
  int cfg_first;
  int gear;
  int gear_count;
  int tx_hist[CEC_DOUBLE_HIST_LEN];
  double rx_hist[CEC_DOUBLE_HIST_LEN];
  int dec_hist[CEC_DOUBLE_HIST_LEN];
  double err[8];

  /* g of the block whose errors err holds */
  double err_gain;
  int mark_dropped;
  int mark_clipped;

  /* Blocks marked clipped after a block with a clipped sample (CEC_DOUBLE_CLIP_HOLD from the reset, 0 for none),
     and how many of them are still to come */
  int clip_hold;
  int hold_left;

  double last_z[8];
  double last_est[8];

  /* Timing and gain loops in real numbers, with the same shifts as the LOOP register. The receive
     path divides by the AFE gain exactly. */
  double gain;
  double integ;
  double acc;
  int n;
  int rx_n;
  int rx_delta[4];
  int phase_pos;
  int have_last;
  int drops;
  double last_soft;
  int last_dec;
  int peak;
  int gain_seq;
  int gain_valid;
  int command;
  int last_phase;

  /* LOCK_STATUS bits, and whether the window refused the last block's phase command */
  int edge;
  int clamp;
  int refused;
};

/* Clears everything, coefficients included, and sets the hold length to CEC_DOUBLE_CLIP_HOLD */
void cec_double_reset(struct cec_double_port *port);

/* Same rules as cec_model_configure: mode 0 turns the port off, enabling
   clears history and gear but keeps the coefficients, and a new
   configuration of a running port makes its next block CFG_FIRST. */
void cec_double_configure(struct cec_double_port *port, const struct cec_double_config *cfg);

/* rx is the 16-bit receive code and tx the level, as for the bit-exact model */
void cec_double_block(struct cec_double_port *port, const int rx[8], const int tx[8], int dec[8], double soft[8]);
void cec_double_drop(struct cec_double_port *port, const int rx[8], const int tx[8]);

#ifdef __cplusplus
}
#endif

#endif
