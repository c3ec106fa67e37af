// Crocus-EC shared widths, sizes, field positions and encodings
`ifndef CEC_DEFS_VH
`define CEC_DEFS_VH

// Ports and blocks. The port count, port index width and timestamp width can
// be set from the command line for the formal proofs at small sizes.
`ifndef CEC_NUM_PORTS
`define CEC_NUM_PORTS 48
`endif
`ifndef CEC_PORT_W
`define CEC_PORT_W 6
`endif
`define CEC_SYMS 8
`define CEC_SYM_W 3
`define CEC_BUF_BLOCKS 3
`define CEC_BUF_W 2
`ifndef CEC_TS_W
`define CEC_TS_W 16
`endif

// Symbol period, UQ12.4 core cycles
`define CEC_PERIOD_W 16
`define CEC_PERIOD_MIN 16'd1024
`define CEC_PERIOD_MAX 16'd48000

// Tap lengths
`define CEC_NEC_W 9
`define CEC_NFF_W 6
`define CEC_NFB_W 5
`define CEC_NEC_MIN 9'd16
`define CEC_NEC_MAX 9'd256
`define CEC_NFF_MIN 6'd8
`define CEC_NFF_MAX 6'd48
`define CEC_NFB_MAX 5'd16
`define CEC_EC_PER_ROW 6
`define CEC_FF_PER_ROW 2

// Coefficient pool and banks. The pool and bank sizes can be set from the
// command line for the formal proofs.
`define CEC_COEF_W 24
`define CEC_ROW_WORDS 8
`ifndef CEC_POOL_WORDS
`define CEC_POOL_WORDS 6144
`endif
`ifndef CEC_POOL_ADDR_W
`define CEC_POOL_ADDR_W 13
`endif
`define CEC_NUM_BANKS 16
`define CEC_BANK_SEL_W 4
`ifndef CEC_BANK_DEPTH
`define CEC_BANK_DEPTH 384
`endif
`ifndef CEC_BANK_ADDR_W
`define CEC_BANK_ADDR_W 9
`endif
`define CEC_REGION_ALIGN 16
`define CEC_ROWS_MAX 43
`define CEC_ROW_W 6
`define CEC_SLOT_LEN_MAX 86
`define CEC_SLOT_LEN_MIN 8
`define CEC_LEN_W 7

// Slot pipeline timing, in cycles from the slot's first cycle
`define CEC_ROW_LAT 3
`define CEC_WB_DELAY 13
`define CEC_PICK_LEAD 6
`define CEC_CFG_RD_LAT 2
`define CEC_SCHED_RDY_LAT 2
// Strobe of a block's last symbol to the earliest slot that can take it
`define CEC_BLOCK_LEAD (`CEC_AFE_RDY_LAT + `CEC_SCHED_RDY_LAT + `CEC_PICK_LEAD)
`define CEC_HIST_JOB_LEN 2
`ifndef CEC_GAP_TIMEOUT
`define CEC_GAP_TIMEOUT 512
`endif
`define CEC_GAP_LEN 2
`define CEC_AFE_RDY_LAT 4
`define CEC_STOP_SETTLE 4

// Sample and level formats
`define CEC_RX_W 16
`define CEC_TX_W 6
`define CEC_RX_FULL_POS 16'sh7fff
`define CEC_RX_FULL_NEG 16'sh8000
// Blocks after a block with a clipped sample that are marked clipped too
`define CEC_CLIP_HOLD 3'd6
`define CEC_CLIP_HOLD_W 3

// Multiplier operands: top bits of the stored word
`define CEC_EC_MULT_W 20
`define CEC_FF_MULT_W 18
`define CEC_FB_MULT_W 18
`define CEC_EC_DROP 4
`define CEC_FF_DROP 6
`define CEC_FB_DROP 6
`define CEC_EC_PROD_W 26
`define CEC_FF_PROD_W 34
`define CEC_ACC_W 40

// Summing point: z is Q3.20 of receive full scale, echo rounded by the PAM code
`define CEC_Z_W 24
`define CEC_Z_FRAC 20
`define CEC_FF_ROUND 11

// Gain UQ10.8, y and error Q7.16 in slicer levels
`define CEC_GAIN_W 18
`define CEC_GAIN_FRAC 8
`define CEC_GAIN_ONE 18'd256
`define CEC_Y_W 24
`define CEC_Y_FRAC 16
`define CEC_GZ_ROUND 12
`define CEC_ERR_W 24
`define CEC_GERR_W 20
`define CEC_SOFT_W 16
`define CEC_SOFT_ROUND 8
`define CEC_DEC_W 6

// Adaptation
`define CEC_STEP_W 5
`define CEC_SHIFT_W 6
`define CEC_LEAK_W 5
`define CEC_GEAR_W 16
`define CEC_GRAD_LANES 32
`define CEC_GRAD_W 40

// Modes
`define CEC_MODE_W 2
`define CEC_MODE_OFF 2'd0
`define CEC_MODE_TRAIN 2'd1
`define CEC_MODE_DATA 2'd2

// PAM order code: levels 4 << code
`define CEC_PAM_W 2
`define CEC_PAM_4 2'd0
`define CEC_PAM_8 2'd1
`define CEC_PAM_16 2'd2
`define CEC_PAM_32 2'd3

// Gradient decimation code: every (1 << code)-th symbol
`define CEC_DECIM_W 2

// Freeze bits
`define CEC_FREEZE_W 3
`define CEC_FREEZE_EC 0
`define CEC_FREEZE_FF 1
`define CEC_FREEZE_FB 2

// Word kinds in a row
`define CEC_KIND_W 2
`define CEC_KIND_PAD 2'd0
`define CEC_KIND_EC 2'd1
`define CEC_KIND_FF 2'd2
`define CEC_KIND_FB 2'd3

// Admission, Q0.16 of one engine
`define CEC_LOAD_W 17
`define CEC_LOAD_ONE 17'd65536
`define CEC_LOAD_LIMIT 17'd58982
`define CEC_GAP_RESERVE 17'd256
`define CEC_COMMIT_LAT_MAX 64

// Commit results and refusal reasons
`define CEC_COMMIT_IDLE 2'd0
`define CEC_COMMIT_EVAL 2'd1
`define CEC_COMMIT_ACCEPT 2'd2
`define CEC_COMMIT_REFUSE 2'd3
`define CEC_REASON_W 4
`define CEC_REASON_NONE 4'd0
`define CEC_REASON_RANGE 4'd1
`define CEC_REASON_ALIGN 4'd2
`define CEC_REASON_POOL 4'd3
`define CEC_REASON_OVERLAP 4'd4
`define CEC_REASON_INPLACE 4'd5
`define CEC_REASON_LOAD 4'd6
`define CEC_REASON_BLOCKING 4'd7
`define CEC_REASON_BUSY 4'd8
`define CEC_REASON_CLEARING 4'd9

// Active configuration word (cfg bus), derived fields included
`define CEC_CFG_PERIOD 15:0
`define CEC_CFG_NEC 24:16
`define CEC_CFG_NFF 30:25
`define CEC_CFG_NFB 35:31
`define CEC_CFG_BASE 48:36
`define CEC_CFG_MODE 50:49
`define CEC_CFG_PAM 52:51
`define CEC_CFG_DECIM 54:53
`define CEC_CFG_FREEZE 57:55
`define CEC_CFG_EC_START 62:58
`define CEC_CFG_EC_FINAL 67:63
`define CEC_CFG_FF_START 72:68
`define CEC_CFG_FF_FINAL 77:73
`define CEC_CFG_FB_START 82:78
`define CEC_CFG_FB_FINAL 87:83
`define CEC_CFG_GEAR 103:88
`define CEC_CFG_LEAK 108:104
`define CEC_CFG_GAIN 126:109
`define CEC_CFG_LOOP 157:127
`define CEC_CFG_PLL_ON 155
`define CEC_CFG_MON 186:158
`define CEC_CFG_REF 192:187
`define CEC_CFG_HOLD 193
`define CEC_CFG_WINDOW 199:194
`define CEC_CFG_CENTER 215:200
`define CEC_CFG_ROWS 221:216
`define CEC_CFG_LEN 228:222
`define CEC_CFG_W 229

// Slot descriptor: configuration plus per-block fields
`define CEC_DESC_CFG 228:0
`define CEC_DESC_PORT 234:229
`define CEC_DESC_BUF 236:235
`define CEC_DESC_GEN 237
`define CEC_DESC_PHASE 238
`define CEC_DESC_HIST_ONLY 239
`define CEC_DESC_CFG_FIRST 240
`define CEC_DESC_FILL 246:241
`define CEC_DESC_SEQ 250:247
`define CEC_DESC_MOD3 252:251
`define CEC_DESC_GEAR_OFS 257:253
`define CEC_DESC_CLIP 258
`define CEC_DESC_W 259

// History lines
`define CEC_FILL_MAX 33
`define CEC_TX_LINE_WORDS 33
`define CEC_TX_WORD_W 48
`define CEC_TX_ADDR_W 11
`define CEC_RX_LINE_WORDS 7
`define CEC_RX_WORD_W 128
`define CEC_RX_ADDR_W 9
`define CEC_TX_WIN 13
`define CEC_RX_WIN 9

// Block buffer word: eight symbols of {tx, rx}, then the block's raw peak
`define CEC_BB_SYM_W 22
`define CEC_BB_SYMS_W 176
`define CEC_BB_PEAK 179:176
`define CEC_BB_PEAK_W 4
`define CEC_BB_W 192
`define CEC_BB_DEPTH 144
`define CEC_BB_ADDR_W 8

// Feedback state word per port
`define CEC_FBS_DEC 143:0
`define CEC_FBS_ERR 303:144
`define CEC_FBS_DROPPED 304
`define CEC_FBS_CLIPPED 305
`define CEC_FBS_FAREND 306
`define CEC_FBS_W 307
`define CEC_FBS_DEC_GROUP_W 48

// Output stream
`define CEC_AXIS_DATA_W 32
`define CEC_AXIS_USER_W 8
`define CEC_TDATA_SOFT 15:0
`define CEC_TDATA_DEC 21:16
`define CEC_TUSER_SEQ 3:0
`define CEC_TUSER_CLIP 4
`define CEC_TUSER_SAT 5
`define CEC_TUSER_TRAIN 6
`ifndef CEC_OUT_FIFO_DEPTH
`define CEC_OUT_FIFO_DEPTH 64
`endif
`ifndef CEC_OUT_FIFO_AW
`define CEC_OUT_FIFO_AW 6
`endif
`define CEC_BEAT_W 37

// Timing and gain loops
`define CEC_POST_LAT 14
`define CEC_LOOP_CMD_NONE 2'b00
`define CEC_LOOP_CMD_UP 2'b01
`define CEC_LOOP_CMD_DOWN 2'b11
`define CEC_LOOP_CMD_W 2
`define CEC_LOOP_SHIFT_W 5
`define CEC_LOOP_N_W 4
`define CEC_LOOP_COMP_W 17
`define CEC_LOOP_COMP_FRAC 14
`define CEC_LOOP_M_W 25
`define CEC_LOOP_AGC_W 20
`define CEC_LOOP_ACC_W 32
`define CEC_LOOP_COUNT_W 16
`define CEC_LOOP_HOLD_BLOCKS 2
// Loop state word
`define CEC_LOOP_ST_G 17:0
`define CEC_LOOP_ST_I 49:18
`define CEC_LOOP_ST_A 81:50
`define CEC_LOOP_ST_N 85:82
`define CEC_LOOP_ST_POS 101:86
`define CEC_LOOP_ST_PHASE_STEPS 117:102
`define CEC_LOOP_ST_GAIN_STEPS 133:118
`define CEC_LOOP_ST_SOFT 149:134
`define CEC_LOOP_ST_DEC 155:150
`define CEC_LOOP_ST_GAIN_SEQ 159:156
`define CEC_LOOP_ST_GAIN_VALID 160
`define CEC_LOOP_ST_EDGE 161
`define CEC_LOOP_ST_CLAMP 162
`define CEC_LOOP_ST_LEVEL 191:163
`define CEC_LOOP_ST_W 192
// Receive level within the loop state: the running group and the last
// complete one
`define CEC_LEVEL_SUM 7:0
`define CEC_LEVEL_TOP 11:8
`define CEC_LEVEL_COUNT 15:12
`define CEC_LEVEL_MEAN 23:16
`define CEC_LEVEL_PEAK 27:24
`define CEC_LEVEL_VALID 28
`define CEC_LEVEL_W 29
`define CEC_LEVEL_SUM_W 8
// Status words served by the loops
`define CEC_LOOP_STAT_LIVE_GAIN 4'd0
`define CEC_LOOP_STAT_AFE_GAIN 4'd1
`define CEC_LOOP_STAT_PHASE_POS 4'd2
`define CEC_LOOP_STAT_INTEG 4'd3
`define CEC_LOOP_STAT_ACC 4'd4
`define CEC_LOOP_STAT_LOCK 4'd9
`define CEC_LOOP_STAT_RX_LEVEL 4'd11
`define CEC_LOOP_LOCK_EDGE 0
`define CEC_LOOP_LOCK_CLAMP 1
`define CEC_LOOP_WINDOW_W 6

// Per-port sticky flags
`define CEC_FLAG_W 6
`define CEC_FLAG_OVERRUN 0
`define CEC_FLAG_SAT 1
`define CEC_FLAG_CLIP 2
`define CEC_FLAG_FAREND 3
`define CEC_FLAG_CONV 4
`define CEC_FLAG_LOCK 5

// Monitors: far-end mark after z_valid, block-end write after fbw_valid
`define CEC_FE_LAT 12
`define CEC_MON_WR_LAT 14
`define CEC_MON_CTX_DEPTH 4
`define CEC_MON_CTX_AW 2
`define CEC_MON_POWER_W 32
`define CEC_MON_POWER_SHIFT 9
`define CEC_MON_AVG_W 48
`define CEC_MON_AVG_FRAC 16
`define CEC_MON_COUNT_W 5
`define CEC_MON_FE_MIN 5'd16
`define CEC_MON_CONV_W 12
`define CEC_MON_THRESH_W 47

// Monitor state word per port
`define CEC_MON_ST_MSE 47:0
`define CEC_MON_ST_RES 95:48
`define CEC_MON_ST_EST 143:96
`define CEC_MON_ST_COUNT 148:144
`define CEC_MON_ST_SEEDED 149
`define CEC_MON_ST_BELOW 150
`define CEC_MON_ST_CONV 162:151
`define CEC_MON_ST_W 163
`define CEC_MON_ST_MSE_INT 47:16
`define CEC_MON_ST_RES_INT 95:64
`define CEC_MON_ST_EST_INT 143:112

// Monitor words of the per-port status block, by word index
`define CEC_MON_WORD_MSE 4'd5
`define CEC_MON_WORD_RES 4'd6
`define CEC_MON_WORD_EST 4'd7
`define CEC_MON_WORD_CONV 4'd8
`define CEC_MON_CONV_COUNT_LSB 16

// APB
`define CEC_APB_ADDR_W 16
`define CEC_APB_DATA_W 32
`define CEC_ID_VALUE 32'h0cec_0100
`define CEC_REG_ID 16'h0000
`define CEC_REG_STATUS 16'h0004
`define CEC_REG_LOAD 16'h0008
`define CEC_REG_BLOCKING 16'h000c
`define CEC_REG_COMMIT 16'h0010
`define CEC_REG_COMMIT_STATUS 16'h0014
`define CEC_REG_IRQ_STATUS 16'h0020
`define CEC_REG_IRQ_ENABLE 16'h0024
`define CEC_REG_IRQ_PORTS_LO 16'h0028
`define CEC_REG_IRQ_PORTS_HI 16'h002c
`define CEC_REG_PERF_CYCLES 16'h0040
`define CEC_REG_PERF_BUSY 16'h0044
`define CEC_REG_PERF_LANES 16'h0048
`define CEC_REG_PERF_CLEAR 16'h004c
`define CEC_PORT_REG_BASE 16'h1000
`define CEC_PORT_REG_STRIDE 16'h0040
`define CEC_PREG_PERIOD 6'h00
`define CEC_PREG_TAPS 6'h04
`define CEC_PREG_POOL_BASE 6'h08
`define CEC_PREG_MODE 6'h0c
`define CEC_PREG_STEP 6'h10
`define CEC_PREG_GEAR 6'h14
`define CEC_PREG_GAIN 6'h18
`define CEC_PREG_LOOP 6'h1c
`define CEC_PREG_STATUS 6'h20
`define CEC_PREG_OVERRUNS 6'h24
`define CEC_PREG_MON 6'h28
`define CEC_PREG_LOCK 6'h2c
`define CEC_STAT_BASE 16'h2000
`define CEC_STAT_PAGE 4'h2
`define CEC_POOL_WIN_BASE 16'h8000
`define CEC_POOL_WIN_END 16'he000

// Register fields
`define CEC_TAPS_NEC 8:0
`define CEC_TAPS_NFF 21:16
`define CEC_TAPS_NFB 28:24
`define CEC_MODEREG_MODE 1:0
`define CEC_MODEREG_PAM 5:4
`define CEC_MODEREG_DECIM 9:8
`define CEC_MODEREG_FREEZE 14:12
`define CEC_MODEREG_REF 21:16
`define CEC_MODEREG_HOLD 22
`define CEC_STEP_EC_START 4:0
`define CEC_STEP_EC_FINAL 9:5
`define CEC_STEP_FF_START 14:10
`define CEC_STEP_FF_FINAL 19:15
`define CEC_STEP_FB_START 24:20
`define CEC_STEP_FB_FINAL 29:25
`define CEC_GEARREG_INTERVAL 15:0
`define CEC_GEARREG_LEAK 20:16
`define CEC_LOOPREG_KP 4:0
`define CEC_LOOPREG_KI 9:5
`define CEC_LOOPREG_AGC_STEP 14:10
`define CEC_LOOPREG_THRESH 19:15
`define CEC_LOOPREG_RAW_LOW 23:20
`define CEC_LOOPREG_RAW_HIGH 27:24
`define CEC_LOOPREG_PLL_ON 28
`define CEC_LOOPREG_AGC_ON 29
`define CEC_LOOPREG_AFE_GAIN_ON 30
`define CEC_LOOPREG_W 31
`define CEC_MONREG_MSE_AVG 3:0
`define CEC_MONREG_RES_AVG 7:4
`define CEC_MONREG_FE_RATIO 11:8
`define CEC_MONREG_CONV_BLOCKS 23:12
`define CEC_MONREG_CONV_EXP 28:24
`define CEC_MONREG_W 29
`define CEC_LOCKREG_WINDOW 5:0
`define CEC_LOCKREG_CENTER 31:16
`define CEC_PSTAT_PENDING 8
`define CEC_PSTAT_STOPPING 9
`define CEC_PSTAT_MODE 11:10

// Status block: word index within a port, answers at most ANSWER_MAX cycles
// after the forwarded read
`define CEC_STAT_WORD_W 4
`define CEC_STAT_WORDS 12
`define CEC_STAT_ANSWER_MAX 4
`define CEC_STAT_LIVE_GAIN 4'd0
`define CEC_STAT_AFE_GAIN 4'd1
`define CEC_STAT_PHASE_POS 4'd2
`define CEC_STAT_LOOP_INTEG 4'd3
`define CEC_STAT_LOOP_ACC 4'd4
`define CEC_STAT_MSE 4'd5
`define CEC_STAT_RES_POWER 4'd6
`define CEC_STAT_EST_POWER 4'd7
`define CEC_STAT_CONV 4'd8
`define CEC_STAT_LOCK 4'd9
`define CEC_STAT_AFE_STATE 4'd10
`define CEC_STAT_RX_LEVEL 4'd11

// AFE_STATE fields, and the command byte of each block parity
`define CEC_AFE_STATE_N 3:0
`define CEC_AFE_STATE_PEND_EVEN 4
`define CEC_AFE_STATE_PEND_ODD 5
`define CEC_AFE_STATE_EVEN 23:16
`define CEC_AFE_STATE_ODD 31:24
`define CEC_AFE_CMD_PHASE 1:0
`define CEC_AFE_CMD_GAIN 3:2
`define CEC_AFE_CMD_BLOCK 7:4
`define CEC_AFE_CMD_W 8

// RX_LEVEL fields and group length
`define CEC_RX_LEVEL_PEAK 3:0
`define CEC_RX_LEVEL_MEAN 15:8
`define CEC_RX_LEVEL_COUNT 19:16
`define CEC_RX_LEVEL_VALID 24
`define CEC_RX_LEVEL_BLOCKS 16

// Commit status and interrupt bits
`define CEC_COMMIT_STATUS_PORT 5:0
`define CEC_COMMIT_STATUS_RESULT 9:8
`define CEC_COMMIT_STATUS_REASON 15:12
`define CEC_IRQ_OVERRUN 0
`define CEC_IRQ_SAT 1
`define CEC_IRQ_CLIP 2
`define CEC_IRQ_FAREND 3
`define CEC_IRQ_COMMIT 4
`define CEC_IRQ_CONV 5
`define CEC_IRQ_LOCK 6
`define CEC_IRQ_W 7

// Shadow register reset values
`define CEC_RST_PERIOD 16'd1536
`define CEC_RST_NEC 9'd80
`define CEC_RST_NFF 6'd24
`define CEC_RST_NFB 5'd8
`define CEC_RST_PAM `CEC_PAM_16
`define CEC_RST_DECIM 2'd1
`define CEC_RST_EC_START 5'd2
`define CEC_RST_EC_FINAL 5'd7
`define CEC_RST_FF_START 5'd14
`define CEC_RST_FF_FINAL 5'd18
`define CEC_RST_FB_START 5'd10
`define CEC_RST_FB_FINAL 5'd14
`define CEC_RST_GEAR 16'd1024
`define CEC_RST_LEAK 5'd0

`endif
