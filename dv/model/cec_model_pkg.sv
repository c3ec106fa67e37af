// DPI imports of the bit-exact C model
package cec_model_pkg;

  // Engine and ports
  import "DPI-C" function void cec_model_init();
  import "DPI-C" function void cec_model_pool_write(
    input int addr,
    input int data
  );
  import "DPI-C" function int cec_model_pool_read(input int addr);
  import "DPI-C" function void cec_model_configure(
    input int port,
    input int period,
    input int nec,
    input int nff,
    input int nfb,
    input int base,
    input int mode,
    input int pam_code,
    input int decim_code,
    input int freeze,
    input int ec_start,
    input int ec_final,
    input int ff_start,
    input int ff_final,
    input int fb_start,
    input int fb_final,
    input int gear_interval,
    input int leak,
    input int gain
  );

  // Blocks
  import "DPI-C" function void cec_model_block(
    input int port,
    input int rx[8],
    input int tx[8],
    output int dec[8],
    output int soft_value[8],
    output int user[8]
  );
  import "DPI-C" function void cec_model_drop(
    input int port,
    input int rx  [8],
    input int tx  [8]
  );

  // Flags and measurements
  import "DPI-C" function int cec_model_flags(input int port);
  import "DPI-C" function void cec_model_clear_flags(
    input int port,
    input int mask
  );
  import "DPI-C" function void cec_model_last_z(
    input int port,
    output int z[8],
    output int est[8]
  );
  import "DPI-C" function int cec_model_clip_hold();

  // Timing and gain loops
  import "DPI-C" function void cec_model_loop_config(
    input int port,
    input int loop_word
  );
  import "DPI-C" function void cec_model_lock_config(
    input int port,
    input int lock_word
  );
  import "DPI-C" function void cec_model_ref_config(
    input int port,
    input int ref_tap,
    input int hold
  );
  import "DPI-C" function int cec_model_loop_command(input int port);
  import "DPI-C" function int cec_model_rx_gain(input int port);
  import "DPI-C" function void cec_model_loop_status(
    input  int port,
    output int status[5]
  );
  import "DPI-C" function int cec_model_lock_status(input int port);
  import "DPI-C" function int cec_model_rx_level(input int port);

  // AFE interface status, events applied in the order of their cycles
  import "DPI-C" function void cec_model_afe_enable(input int port);
  import "DPI-C" function void cec_model_afe_stop(input int port);
  import "DPI-C" function void cec_model_afe_request(
    input int port,
    input longint block,
    input int code
  );
  import "DPI-C" function void cec_model_afe_symbol(
    input int port,
    input longint symbol
  );
  import "DPI-C" function int cec_model_afe_status(input int port);

  // Monitors: MON word of the configuration, status words by byte offset, far-end marks so far
  import "DPI-C" function void cec_model_mon_configure(
    input int port,
    input int mon_word
  );
  import "DPI-C" function int cec_model_mon_status(
    input int port,
    input int offset
  );
  import "DPI-C" function longint cec_model_mon_marks(input int port);

  // Lane arithmetic
  import "DPI-C" function int cec_model_lms_word(
    input int word,
    input longint grad,
    input int step,
    input int leak,
    input int sign,
    input int no_grad,
    output int sat
  );

endpackage
