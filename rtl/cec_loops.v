`include "cec_defs.vh"

// Timing and gain loops. Each normal slot reads its port's loop state, or
// starts afresh at the first block of a run, hands the block's gain to the
// feedback unit two cycles later and queues the state under the slot's
// feedback phase. The block's output beats, which carry the
// port, are matched to the oldest block of either phase and run through the
// precursor detector and the AGC sum at one symbol per cycle. After the
// last beat the update stages produce the new state, which is written back
// together with the AFE command request and the block's LOCK and SAT flags.
// The state also keeps the receive level, the raw peaks of the port's blocks
// in groups of CEC_RX_LEVEL_BLOCKS, for the RX_LEVEL status word.
// A status read that would meet the write of its word takes the written word.
module cec_loops (
    input  wire                        clk,
    input  wire                        rst,
    input  wire                        slot_valid,
    // Only the per-block fields, mode, gain, loop and lock registers are used
    // here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [     `CEC_DESC_W-1:0] slot_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                        slot_rd_valid,
    input  wire [     `CEC_PORT_W-1:0] slot_rd_port,
    input  wire [  `CEC_BB_PEAK_W-1:0] bb_rd_peak,
    input  wire                        beat_valid,
    input  wire [     `CEC_BEAT_W-1:0] beat_data,
    input  wire                        fbw_valid,
    input  wire [     `CEC_PORT_W-1:0] fbw_port,
    // The dropped mark is never set at a block exit.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                 2:0] fbw_marks,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                        fbs_done_valid,
    input  wire [     `CEC_PORT_W-1:0] fbs_done_port,
    input  wire                        stat_rd_valid,
    input  wire [     `CEC_PORT_W-1:0] stat_rd_port,
    input  wire [`CEC_STAT_WORD_W-1:0] stat_rd_word,
    output reg                         loop_gain_valid,
    output reg                         loop_gain_phase,
    output reg  [     `CEC_GAIN_W-1:0] loop_gain,
    output wire                        cmd_req_valid,
    output wire [     `CEC_PORT_W-1:0] cmd_req_port,
    output wire [                 3:0] cmd_req_seq,
    output wire [ `CEC_LOOP_CMD_W-1:0] cmd_req_phase,
    output wire [ `CEC_LOOP_CMD_W-1:0] cmd_req_gain,
    output wire                        post_done_valid,
    output wire [     `CEC_PORT_W-1:0] post_done_port,
    output wire                        loop_flag_valid,
    output wire [     `CEC_PORT_W-1:0] loop_flag_port,
    output wire                        loop_flag_lock,
    output wire                        loop_flag_sat,
    output reg                         stat_rd_ack,
    output reg  [ `CEC_APB_DATA_W-1:0] stat_rd_data
);

  localparam PORTS = `CEC_NUM_PORTS;
  localparam PORT_W = `CEC_PORT_W;
  localparam SEQ_W = 4;
  localparam G_W = `CEC_GAIN_W;
  localparam LOOP_W = `CEC_LOOPREG_W;
  localparam ACC_W = `CEC_LOOP_ACC_W;
  localparam N_W = `CEC_LOOP_N_W;
  localparam COUNT_W = `CEC_LOOP_COUNT_W;
  localparam SOFT_W = `CEC_SOFT_W;
  localparam DEC_W = `CEC_DEC_W;
  localparam PEAK_W = `CEC_BB_PEAK_W;
  localparam M_W = `CEC_LOOP_M_W;
  localparam AGC_W = `CEC_LOOP_AGC_W;
  localparam STATE_W = `CEC_LOOP_ST_W;
  localparam WORD_W = `CEC_STAT_WORD_W;
  localparam DATA_W = `CEC_APB_DATA_W;
  localparam SYMBOL_W = SOFT_W + DEC_W;
  localparam ERROR_W = SOFT_W + 1;
  localparam TERM_W = ERROR_W + DEC_W;
  localparam AGC_TERM_W = SOFT_W + 2;
  localparam PAM_W = `CEC_PAM_W;
  localparam WINDOW_W = `CEC_LOOP_WINDOW_W;
  localparam POST_LAT = `CEC_POST_LAT;
  localparam LEVEL_W = `CEC_LEVEL_W;
  localparam SUM_W = `CEC_LEVEL_SUM_W;
  localparam LEVEL_COUNT_W = 4;
  localparam LEVEL_LAST = `CEC_RX_LEVEL_BLOCKS - 1;

  // Queued blocks per feedback phase. A phase holds at most three blocks
  // between slot issue and its last beat, because its z bundles arrive at
  // least 16 cycles apart and it decides a block in 16 cycles.
  localparam QUEUE_DEPTH = 4;
  localparam QUEUE_AW = 2;
  localparam PTR_W = QUEUE_AW + 1;

  // Queue entry: descriptor fields, loop state and the block's raw peak
  localparam CTX_PORT = 0;
  localparam CTX_SEQ = CTX_PORT + PORT_W;
  localparam CTX_DATA = CTX_SEQ + SEQ_W;
  localparam CTX_LOOP = CTX_DATA + 1;
  localparam CTX_G = CTX_LOOP + LOOP_W;
  localparam CTX_I = CTX_G + G_W;
  localparam CTX_A = CTX_I + ACC_W;
  localparam CTX_N = CTX_A + ACC_W;
  localparam CTX_POS = CTX_N + N_W;
  localparam CTX_PHASE_STEPS = CTX_POS + COUNT_W;
  localparam CTX_GAIN_STEPS = CTX_PHASE_STEPS + COUNT_W;
  localparam CTX_PREV_OK = CTX_GAIN_STEPS + COUNT_W;
  localparam CTX_PREV = CTX_PREV_OK + 1;
  localparam CTX_PEAK = CTX_PREV + SYMBOL_W;
  localparam CTX_PAM = CTX_PEAK + PEAK_W;
  localparam CTX_GAIN_SEQ = CTX_PAM + PAM_W;
  localparam CTX_GAIN_VALID = CTX_GAIN_SEQ + SEQ_W;
  localparam CTX_WINDOW = CTX_GAIN_VALID + 1;
  localparam CTX_CENTER = CTX_WINDOW + WINDOW_W;
  localparam CTX_EDGE = CTX_CENTER + COUNT_W;
  localparam CTX_CLAMP = CTX_EDGE + 1;
  localparam CTX_LEVEL = CTX_CLAMP + 1;
  localparam CTX_W = CTX_LEVEL + LEVEL_W;

  // Mean |level| of PAM-4 in Q7.8, doubled per PAM code
  localparam [AGC_TERM_W-1:0] MEAN_LEVEL_PAM4 = 2 << `CEC_SOFT_ROUND;

  // Beat fields
  localparam BEAT_SOFT = 0;
  localparam BEAT_DEC = 16;
  localparam BEAT_PORT = 22;
  localparam BEAT_LAST = 28;

  // Loop state RAM. The read address is registered a cycle ahead of the read
  // and the write comes from the output registers of the update stages, to
  // keep every RAM pin driven straight from a flop.
  wire               slot_read = slot_valid && !slot_desc[`CEC_DESC_HIST_ONLY];
  wire               stat_load;
  wire [ PORT_W-1:0] stat_load_port;
  reg                read_en_reg;
  reg  [ PORT_W-1:0] read_port_reg;
  reg                state_wr_en;
  reg  [ PORT_W-1:0] state_wr_port;
  reg  [STATE_W-1:0] state_wr_data;
  wire [STATE_W-1:0] state_rd_data;

  cec_ram_2p #(
      .WIDTH (STATE_W),
      .DEPTH (PORTS),
      .ADDR_W(PORT_W)
  ) u_state_ram (
      .clk    (clk),
      .wr_en  (state_wr_en),
      .wr_addr(state_wr_port),
      .wr_data(state_wr_data),
      .wr_mask({STATE_W{1'b1}}),
      .rd_en  (read_en_reg),
      .rd_addr(read_port_reg),
      .rd_data(state_rd_data)
  );

  // Read address
  // The scheduler requests a normal slot's read in its decision cycle, before
  // the re-check, so a request may come without a slot. It changes nothing but
  // the RAM output, which the slot takes at t0 + 1. A status read takes the
  // register in any cycle without a request.
  // The macro gives no defined word for a read of the address being written,
  // so a read that would meet the next cycle's write is dropped. The cool-down
  // keeps every issued slot clear of it.
  wire write_next;
  wire [PORT_W-1:0] write_next_port;
  wire [PORT_W-1:0] read_next_port = slot_rd_valid ? slot_rd_port : stat_load_port;
  wire read_meets_write = (slot_rd_valid || stat_load) && write_next &&
      write_next_port == read_next_port;

  always @(posedge clk) begin
    if (rst) begin
      read_en_reg <= 1'b0;
    end else begin
      read_en_reg <= (slot_rd_valid || stat_load) && !read_meets_write;
    end
    if (slot_rd_valid) begin
      read_port_reg <= slot_rd_port;
    end else if (stat_load) begin
      read_port_reg <= stat_load_port;
    end
  end

  // Restart bits and drop counts. A dropped block 0 leaves the loop state of
  // the previous run in the RAM, so the port's next normal slot must not read
  // it. Every history-only job raises its port's drop count, which saturates
  // at 3, and the next normal slot takes the count and clears it.
  localparam DROP_W = 2;

  wire hist_job = slot_valid && slot_desc[`CEC_DESC_HIST_ONLY];
  wire restart_set = hist_job && slot_desc[`CEC_DESC_FILL] == {6{1'b0}};
  wire [PORT_W-1:0] job_port = slot_desc[`CEC_DESC_PORT];
  reg [PORTS-1:0] restart_reg;
  reg [DROP_W-1:0] drops_reg[0:PORTS-1];
  reg issue_restart_reg;
  reg [DROP_W-1:0] issue_drops_reg;

  always @(posedge clk) begin
    if (rst) begin
      restart_reg <= {PORTS{1'b0}};
    end else if (restart_set) begin
      restart_reg[job_port] <= 1'b1;
    end else if (slot_read) begin
      restart_reg[job_port] <= 1'b0;
    end
    if (slot_read) begin
      issue_restart_reg <= restart_reg[job_port];
      issue_drops_reg   <= drops_reg[job_port];
    end
  end

  always @(posedge clk) begin : drop_counts
    integer port;
    for (port = 0; port < PORTS; port = port + 1) begin
      if (rst) begin
        drops_reg[port] <= {DROP_W{1'b0}};
      end else if (job_port == port[PORT_W-1:0]) begin
        if (hist_job && drops_reg[port] != {DROP_W{1'b1}}) begin
          drops_reg[port] <= drops_reg[port] + 1'b1;
        end else if (slot_read) begin
          drops_reg[port] <= {DROP_W{1'b0}};
        end
      end
    end
  end

  // Slot issue, one cycle after the read. The descriptor is held until the
  // next slot, which comes two cycles after this one at the earliest.
  reg issue_valid_reg;

  always @(posedge clk) begin
    if (rst) begin
      issue_valid_reg <= 1'b0;
    end else begin
      issue_valid_reg <= slot_read;
    end
  end

  wire issue_phase = slot_desc[`CEC_DESC_PHASE];
  wire [SEQ_W-1:0] issue_seq = slot_desc[`CEC_DESC_SEQ];
  wire issue_afresh = slot_desc[`CEC_DESC_FILL] == {6{1'b0}} || issue_restart_reg;
  wire [LOOP_W-1:0] issue_loop = slot_desc[`CEC_CFG_LOOP];
  wire issue_data = slot_desc[`CEC_CFG_MODE] == `CEC_MODE_DATA;
  wire [G_W-1:0] config_gain = slot_desc[`CEC_CFG_GAIN];
  wire [G_W-1:0] state_gain = issue_afresh ? config_gain : state_rd_data[`CEC_LOOP_ST_G];
  wire [G_W-1:0] issue_gain = (issue_data && issue_loop[`CEC_LOOPREG_AGC_ON]) ?
      state_gain : config_gain;
  wire issue_prev_ok = !issue_afresh && issue_drops_reg == {DROP_W{1'b0}};

  // After two or more drops the last gain command is already at the AFE, and
  // SEQ alone could match a stale gain SEQ.
  wire issue_gain_valid = state_rd_data[`CEC_LOOP_ST_GAIN_VALID] && !issue_drops_reg[1];

  // A fresh start takes the initial state. The queued g is the one the block
  // writes back unless the AGC moves it, so a training block carries the
  // loop state's g rather than the GAIN it runs at.
  reg [CTX_W-1:0] issue_ctx;

  always @(*) begin
    issue_ctx = {CTX_W{1'b0}};
    issue_ctx[CTX_PORT+:PORT_W] = slot_desc[`CEC_DESC_PORT];
    issue_ctx[CTX_SEQ+:SEQ_W] = issue_seq;
    issue_ctx[CTX_DATA] = issue_data;
    issue_ctx[CTX_LOOP+:LOOP_W] = issue_loop;
    issue_ctx[CTX_G+:G_W] = issue_data ? issue_gain : state_gain;
    if (!issue_afresh) begin
      issue_ctx[CTX_I+:ACC_W] = state_rd_data[`CEC_LOOP_ST_I];
      issue_ctx[CTX_A+:ACC_W] = state_rd_data[`CEC_LOOP_ST_A];
      issue_ctx[CTX_N+:N_W] = state_rd_data[`CEC_LOOP_ST_N];
      issue_ctx[CTX_POS+:COUNT_W] = state_rd_data[`CEC_LOOP_ST_POS];
      issue_ctx[CTX_PHASE_STEPS+:COUNT_W] = state_rd_data[`CEC_LOOP_ST_PHASE_STEPS];
      issue_ctx[CTX_GAIN_STEPS+:COUNT_W] = state_rd_data[`CEC_LOOP_ST_GAIN_STEPS];
      issue_ctx[CTX_GAIN_SEQ+:SEQ_W] = state_rd_data[`CEC_LOOP_ST_GAIN_SEQ];
      issue_ctx[CTX_GAIN_VALID] = issue_gain_valid;
      issue_ctx[CTX_EDGE] = state_rd_data[`CEC_LOOP_ST_EDGE];
      issue_ctx[CTX_CLAMP] = state_rd_data[`CEC_LOOP_ST_CLAMP];
      issue_ctx[CTX_LEVEL+:LEVEL_W] = state_rd_data[`CEC_LOOP_ST_LEVEL];
    end
    issue_ctx[CTX_PREV_OK] = issue_prev_ok;
    issue_ctx[CTX_PREV+:SYMBOL_W] = {
      state_rd_data[`CEC_LOOP_ST_SOFT], state_rd_data[`CEC_LOOP_ST_DEC]
    };
    issue_ctx[CTX_PEAK+:PEAK_W] = bb_rd_peak;
    issue_ctx[CTX_PAM+:PAM_W] = slot_desc[`CEC_CFG_PAM];
    issue_ctx[CTX_WINDOW+:WINDOW_W] = slot_desc[`CEC_CFG_WINDOW];
    issue_ctx[CTX_CENTER+:COUNT_W] = slot_desc[`CEC_CFG_CENTER];
  end

  // Gain to the feedback unit
  always @(posedge clk) begin
    if (rst) begin
      loop_gain_valid <= 1'b0;
    end else begin
      loop_gain_valid <= issue_valid_reg;
    end
    loop_gain_phase <= issue_phase;
    loop_gain       <= issue_gain;
  end

  // Block queues
  reg [CTX_W-1:0] ctx_reg[0:2*QUEUE_DEPTH-1];
  reg [PTR_W-1:0] tail_ptr_reg[0:1];
  reg [PTR_W-1:0] beat_ptr_reg[0:1];
  reg [PTR_W-1:0] free_ptr_reg[0:1];

  wire [CTX_W-1:0] beat_ctx_0 = ctx_reg[{1'b0, beat_ptr_reg[0][QUEUE_AW-1:0]}];
  wire [CTX_W-1:0] beat_ctx_1 = ctx_reg[{1'b1, beat_ptr_reg[1][QUEUE_AW-1:0]}];
  wire [CTX_W-1:0] oldest_ctx_0 = ctx_reg[{1'b0, free_ptr_reg[0][QUEUE_AW-1:0]}];
  wire [CTX_W-1:0] oldest_ctx_1 = ctx_reg[{1'b1, free_ptr_reg[1][QUEUE_AW-1:0]}];
  wire beating_1 = beat_ptr_reg[1] != tail_ptr_reg[1];

  always @(posedge clk) begin
    if (issue_valid_reg) begin
      ctx_reg[{issue_phase, tail_ptr_reg[issue_phase][QUEUE_AW-1:0]}] <= issue_ctx;
    end
  end

  // Beat stage 1: match the beat to a phase and pick symbol -1
  reg                   b1_valid_reg;
  reg [`CEC_BEAT_W-1:0] b1_data_reg;

  always @(posedge clk) begin
    if (rst) begin
      b1_valid_reg <= 1'b0;
    end else begin
      b1_valid_reg <= beat_valid;
    end
    b1_data_reg <= beat_data;
  end

  wire [SOFT_W-1:0] b1_soft = b1_data_reg[BEAT_SOFT+:SOFT_W];
  wire [DEC_W-1:0] b1_dec = b1_data_reg[BEAT_DEC+:DEC_W];
  wire [PORT_W-1:0] b1_port = b1_data_reg[BEAT_PORT+:PORT_W];
  wire b1_last = b1_data_reg[BEAT_LAST];
  wire b1_match_1 = beating_1 && beat_ctx_1[CTX_PORT+:PORT_W] == b1_port;
  wire b1_phase = b1_match_1;
  wire [CTX_W-1:0] b1_ctx = b1_phase ? beat_ctx_1 : beat_ctx_0;

  reg [`CEC_SYM_W-1:0] sym_count_reg[0:1];
  reg [SYMBOL_W-1:0] prev_symbol_reg[0:1];
  reg [SYMBOL_W-1:0] last_symbol_reg[0:1];

  wire b1_first = sym_count_reg[b1_phase] == {`CEC_SYM_W{1'b0}};
  wire [   SYMBOL_W-1:0] b1_prev = !b1_first ? prev_symbol_reg[b1_phase] :
      b1_ctx[CTX_PREV_OK] ? b1_ctx[CTX_PREV+:SYMBOL_W] : {SYMBOL_W{1'b0}};

  always @(posedge clk) begin
    if (rst) begin
      sym_count_reg[0] <= {`CEC_SYM_W{1'b0}};
      sym_count_reg[1] <= {`CEC_SYM_W{1'b0}};
    end else if (b1_valid_reg) begin
      sym_count_reg[b1_phase] <= b1_last ? {`CEC_SYM_W{1'b0}} : sym_count_reg[b1_phase] + 1'b1;
    end
  end

  // Minus the slicer error of symbol s-1, 2^8 q(s-1) - soft(s-1)
  wire [ERROR_W-1:0] prev_level = {
    {(ERROR_W - DEC_W - `CEC_SOFT_ROUND) {b1_prev[DEC_W-1]}},
    b1_prev[0+:DEC_W],
    {`CEC_SOFT_ROUND{1'b0}}
  };

  always @(posedge clk) begin
    if (b1_valid_reg) begin
      prev_symbol_reg[b1_phase] <= {b1_soft, b1_dec};
      if (b1_last) begin
        last_symbol_reg[b1_phase] <= {b1_soft, b1_dec};
      end
    end
  end

  reg               b2_valid_reg;
  reg               b2_phase_reg;
  reg [  PAM_W-1:0] b2_pam_reg;
  reg               b2_first_reg;
  reg               b2_last_reg;
  reg [ SOFT_W-1:0] b2_soft_reg;
  reg [  DEC_W-1:0] b2_dec_reg;
  reg [ERROR_W-1:0] b2_prev_error_reg;

  always @(posedge clk) begin
    if (rst) begin
      b2_valid_reg <= 1'b0;
    end else begin
      b2_valid_reg <= b1_valid_reg;
    end
    b2_phase_reg      <= b1_phase;
    b2_pam_reg        <= b1_ctx[CTX_PAM+:PAM_W];
    b2_first_reg      <= b1_first;
    b2_last_reg       <= b1_last;
    b2_soft_reg       <= b1_soft;
    b2_dec_reg        <= b1_dec;
    b2_prev_error_reg <= prev_level - {b1_prev[DEC_W+SOFT_W-1], b1_prev[DEC_W+:SOFT_W]};
  end

  // Beat stage 2: detector product and the AGC term
  wire [AGC_TERM_W-1:0] mean_level = MEAN_LEVEL_PAM4 << b2_pam_reg;
  wire [  SOFT_W:0] soft_magnitude = b2_soft_reg[SOFT_W-1] ?
      -{b2_soft_reg[SOFT_W-1], b2_soft_reg} : {1'b0, b2_soft_reg};

  reg b3_valid_reg;
  reg b3_phase_reg;
  reg b3_first_reg;
  reg b3_last_reg;
  reg [TERM_W-1:0] b3_term_reg;
  reg [AGC_TERM_W-1:0] b3_agc_reg;

  always @(posedge clk) begin
    if (rst) begin
      b3_valid_reg <= 1'b0;
    end else begin
      b3_valid_reg <= b2_valid_reg;
    end
    b3_phase_reg <= b2_phase_reg;
    b3_first_reg <= b2_first_reg;
    b3_last_reg  <= b2_last_reg;
    b3_term_reg  <= $signed(b2_prev_error_reg) * $signed(b2_dec_reg);
    b3_agc_reg   <= mean_level - {{(AGC_TERM_W - SOFT_W - 1) {1'b0}}, soft_magnitude};
  end

  // Beat stage 3: block sums per phase
  reg [M_W-1:0] m_sum_reg[0:1];
  reg [AGC_W-1:0] a_sum_reg[0:1];

  wire [M_W-1:0] m_base = b3_first_reg ? {M_W{1'b0}} : m_sum_reg[b3_phase_reg];
  wire [AGC_W-1:0] a_base = b3_first_reg ? {AGC_W{1'b0}} : a_sum_reg[b3_phase_reg];

  always @(posedge clk) begin
    if (b3_valid_reg) begin
      m_sum_reg[b3_phase_reg] <= m_base + {{(M_W - TERM_W) {b3_term_reg[TERM_W-1]}}, b3_term_reg};
      a_sum_reg[b3_phase_reg] <= a_base + {{(AGC_W - AGC_TERM_W) {b3_agc_reg[AGC_TERM_W-1]}}, b3_agc_reg};
    end
  end

  reg end_valid_reg;
  reg end_phase_reg;

  always @(posedge clk) begin
    if (rst) begin
      end_valid_reg <= 1'b0;
    end else begin
      end_valid_reg <= b3_valid_reg && b3_last_reg;
    end
    end_phase_reg <= b3_phase_reg;
  end

  // Block marks from the feedback unit's block exit, matched to the oldest
  // block of each phase
  reg              fbw_valid_reg;
  reg [PORT_W-1:0] fbw_port_reg;
  reg              fbw_clip_reg;
  reg              fbw_farend_reg;
  reg [       1:0] clip_mark_reg;
  reg [       1:0] farend_mark_reg;

  always @(posedge clk) begin
    if (rst) begin
      fbw_valid_reg <= 1'b0;
    end else begin
      fbw_valid_reg <= fbw_valid;
    end
    fbw_port_reg   <= fbw_port;
    fbw_clip_reg   <= fbw_marks[`CEC_FBS_CLIPPED-`CEC_FBS_DROPPED];
    fbw_farend_reg <= fbw_marks[`CEC_FBS_FAREND-`CEC_FBS_DROPPED];
  end

  wire [1:0] marks_here = {
    fbw_valid_reg && oldest_ctx_1[CTX_PORT+:PORT_W] == fbw_port_reg && free_ptr_reg[1] != tail_ptr_reg[1],
    fbw_valid_reg && oldest_ctx_0[CTX_PORT+:PORT_W] == fbw_port_reg && free_ptr_reg[0] != tail_ptr_reg[0]
  };

  always @(posedge clk) begin : marks_capture
    integer phase;
    for (phase = 0; phase < 2; phase = phase + 1) begin
      if (marks_here[phase]) begin
        clip_mark_reg[phase]   <= fbw_clip_reg;
        farend_mark_reg[phase] <= fbw_farend_reg;
      end
    end
  end

  // Queue pointers
  always @(posedge clk) begin : queue_pointers
    integer phase;
    for (phase = 0; phase < 2; phase = phase + 1) begin
      if (rst) begin
        tail_ptr_reg[phase] <= {PTR_W{1'b0}};
        beat_ptr_reg[phase] <= {PTR_W{1'b0}};
        free_ptr_reg[phase] <= {PTR_W{1'b0}};
      end else begin
        if (issue_valid_reg && issue_phase == phase[0]) begin
          tail_ptr_reg[phase] <= tail_ptr_reg[phase] + 1'b1;
        end
        if (b1_valid_reg && b1_last && b1_phase == phase[0]) begin
          beat_ptr_reg[phase] <= beat_ptr_reg[phase] + 1'b1;
        end
        if (end_valid_reg && end_phase_reg == phase[0]) begin
          free_ptr_reg[phase] <= free_ptr_reg[phase] + 1'b1;
        end
      end
    end
  end

  // Block end. The update stages keep every field they need, so the entry
  // leaves the queue as the block enters them.
  wire [          CTX_W-1:0] end_ctx = end_phase_reg ? oldest_ctx_1 : oldest_ctx_0;

  wire                       update_valid;
  wire [            G_W-1:0] update_g;
  wire [          ACC_W-1:0] update_integ;
  wire [          ACC_W-1:0] update_acc;
  wire [            N_W-1:0] update_n;
  wire [        COUNT_W-1:0] update_pos;
  wire [        COUNT_W-1:0] update_phase_steps;
  wire [        COUNT_W-1:0] update_gain_steps;
  wire [          SEQ_W-1:0] update_gain_seq;
  wire                       update_gain_valid;
  wire [`CEC_LOOP_CMD_W-1:0] update_phase_cmd;
  wire [`CEC_LOOP_CMD_W-1:0] update_gain_cmd;
  wire                       update_edge;
  wire                       update_clamp;
  wire                       update_refused;
  wire                       update_clamped;

  cec_loops_update u_update (
      .clk            (clk),
      .rst            (rst),
      .in_valid       (end_valid_reg),
      .in_m           (m_sum_reg[end_phase_reg]),
      .in_a           (a_sum_reg[end_phase_reg]),
      .in_loop        (end_ctx[CTX_LOOP+:LOOP_W]),
      .in_data        (end_ctx[CTX_DATA]),
      .in_clip        (clip_mark_reg[end_phase_reg]),
      .in_farend      (farend_mark_reg[end_phase_reg]),
      .in_g           (end_ctx[CTX_G+:G_W]),
      .in_integ       (end_ctx[CTX_I+:ACC_W]),
      .in_acc         (end_ctx[CTX_A+:ACC_W]),
      .in_n           (end_ctx[CTX_N+:N_W]),
      .in_pos         (end_ctx[CTX_POS+:COUNT_W]),
      .in_phase_steps (end_ctx[CTX_PHASE_STEPS+:COUNT_W]),
      .in_gain_steps  (end_ctx[CTX_GAIN_STEPS+:COUNT_W]),
      .in_peak        (end_ctx[CTX_PEAK+:PEAK_W]),
      .in_seq         (end_ctx[CTX_SEQ+:SEQ_W]),
      .in_gain_seq    (end_ctx[CTX_GAIN_SEQ+:SEQ_W]),
      .in_gain_valid  (end_ctx[CTX_GAIN_VALID]),
      .in_window      (end_ctx[CTX_WINDOW+:WINDOW_W]),
      .in_center      (end_ctx[CTX_CENTER+:COUNT_W]),
      .in_edge        (end_ctx[CTX_EDGE]),
      .in_clamp       (end_ctx[CTX_CLAMP]),
      .out_valid      (update_valid),
      .out_g          (update_g),
      .out_integ      (update_integ),
      .out_acc        (update_acc),
      .out_n          (update_n),
      .out_pos        (update_pos),
      .out_phase_steps(update_phase_steps),
      .out_gain_steps (update_gain_steps),
      .out_gain_seq   (update_gain_seq),
      .out_gain_valid (update_gain_valid),
      .out_phase_cmd  (update_phase_cmd),
      .out_gain_cmd   (update_gain_cmd),
      .out_edge       (update_edge),
      .out_clamp      (update_clamp),
      .out_refused    (update_refused),
      .out_clamped    (update_clamped)
  );

  // Receive level: the block's raw peak joins the running group, and the
  // group's last block moves the sum and the largest peak to MEAN and PEAK
  function automatic [LEVEL_W-1:0] level_step;
    input [LEVEL_W-1:0] level;
    input [PEAK_W-1:0] peak;
    reg [ SUM_W-1:0] sum;
    reg [PEAK_W-1:0] top;
    begin
      sum = level[`CEC_LEVEL_SUM] + {{(SUM_W - PEAK_W) {1'b0}}, peak};
      top = peak > level[`CEC_LEVEL_TOP] ? peak : level[`CEC_LEVEL_TOP];
      level_step = level;
      if (level[`CEC_LEVEL_COUNT] == LEVEL_LAST[LEVEL_COUNT_W-1:0]) begin
        level_step[`CEC_LEVEL_SUM]   = {SUM_W{1'b0}};
        level_step[`CEC_LEVEL_TOP]   = {PEAK_W{1'b0}};
        level_step[`CEC_LEVEL_COUNT] = {LEVEL_COUNT_W{1'b0}};
        level_step[`CEC_LEVEL_MEAN]  = sum;
        level_step[`CEC_LEVEL_PEAK]  = top;
        level_step[`CEC_LEVEL_VALID] = 1'b1;
      end else begin
        level_step[`CEC_LEVEL_SUM]   = sum;
        level_step[`CEC_LEVEL_TOP]   = top;
        level_step[`CEC_LEVEL_COUNT] = level[`CEC_LEVEL_COUNT] + 1'b1;
      end
    end
  endfunction

  // Port, block number, last symbol and receive level beside the update stages
  localparam UPDATE_LAT = 4;
  localparam TAG_W = PORT_W + SEQ_W + SYMBOL_W + LEVEL_W;
  localparam TAG_LEVEL = 0;
  localparam TAG_SYMBOL = TAG_LEVEL + LEVEL_W;
  localparam TAG_SEQ = TAG_SYMBOL + SYMBOL_W;
  localparam TAG_PORT = TAG_SEQ + SEQ_W;

  reg [TAG_W-1:0] tag_pipe_reg[0:UPDATE_LAT-1];

  always @(posedge clk) begin : tag_pipe
    integer stage;
    tag_pipe_reg[0] <= {
      end_ctx[CTX_PORT+:PORT_W],
      end_ctx[CTX_SEQ+:SEQ_W],
      last_symbol_reg[end_phase_reg],
      level_step(end_ctx[CTX_LEVEL+:LEVEL_W], end_ctx[CTX_PEAK+:PEAK_W])
    };
    for (stage = 1; stage < UPDATE_LAT; stage = stage + 1) begin
      tag_pipe_reg[stage] <= tag_pipe_reg[stage-1];
    end
  end

  wire [  PORT_W-1:0] update_port = tag_pipe_reg[UPDATE_LAT-1][TAG_PORT+:PORT_W];
  wire [   SEQ_W-1:0] update_seq = tag_pipe_reg[UPDATE_LAT-1][TAG_SEQ+:SEQ_W];
  wire [SYMBOL_W-1:0] update_symbol = tag_pipe_reg[UPDATE_LAT-1][TAG_SYMBOL+:SYMBOL_W];
  wire [ LEVEL_W-1:0] update_level = tag_pipe_reg[UPDATE_LAT-1][TAG_LEVEL+:LEVEL_W];

  // Write of the next cycle
  reg [UPDATE_LAT-2:0] update_busy_reg;

  always @(posedge clk) begin
    if (rst) begin
      update_busy_reg <= {(UPDATE_LAT - 1) {1'b0}};
    end else begin
      update_busy_reg <= {update_busy_reg[UPDATE_LAT-3:0], end_valid_reg};
    end
  end

  assign write_next = update_busy_reg[UPDATE_LAT-2];
  assign write_next_port = tag_pipe_reg[UPDATE_LAT-2][TAG_PORT+:PORT_W];

  // State write
  always @(*) begin
    state_wr_en = update_valid;
    state_wr_port = update_port;
    state_wr_data[`CEC_LOOP_ST_G] = update_g;
    state_wr_data[`CEC_LOOP_ST_I] = update_integ;
    state_wr_data[`CEC_LOOP_ST_A] = update_acc;
    state_wr_data[`CEC_LOOP_ST_N] = update_n;
    state_wr_data[`CEC_LOOP_ST_POS] = update_pos;
    state_wr_data[`CEC_LOOP_ST_PHASE_STEPS] = update_phase_steps;
    state_wr_data[`CEC_LOOP_ST_GAIN_STEPS] = update_gain_steps;
    state_wr_data[`CEC_LOOP_ST_SOFT] = update_symbol[DEC_W+:SOFT_W];
    state_wr_data[`CEC_LOOP_ST_DEC] = update_symbol[0+:DEC_W];
    state_wr_data[`CEC_LOOP_ST_GAIN_SEQ] = update_gain_seq;
    state_wr_data[`CEC_LOOP_ST_GAIN_VALID] = update_gain_valid;
    state_wr_data[`CEC_LOOP_ST_EDGE] = update_edge;
    state_wr_data[`CEC_LOOP_ST_CLAMP] = update_clamp;
    state_wr_data[`CEC_LOOP_ST_LEVEL] = update_level;
  end

  // Command request
  assign cmd_req_valid = update_valid &&
      (update_phase_cmd != `CEC_LOOP_CMD_NONE || update_gain_cmd != `CEC_LOOP_CMD_NONE);
  assign cmd_req_port = update_port;
  assign cmd_req_seq = update_seq;
  assign cmd_req_phase = update_phase_cmd;
  assign cmd_req_gain = update_gain_cmd;

  // Flags of the block, with the state write
  assign loop_flag_valid = update_valid && (update_refused || update_clamped);
  assign loop_flag_port = update_port;
  assign loop_flag_lock = update_valid && update_refused;
  assign loop_flag_sat = update_valid && update_clamped;

  // Cool-down end, a fixed delay of every feedback-state write
  reg [POST_LAT-1:0] post_valid_reg;
  reg [  PORT_W-1:0] post_port_reg  [0:POST_LAT-1];

  always @(posedge clk) begin : post_delay
    integer stage;
    if (rst) begin
      post_valid_reg <= {POST_LAT{1'b0}};
    end else begin
      post_valid_reg <= {post_valid_reg[POST_LAT-2:0], fbs_done_valid};
    end
    post_port_reg[0] <= fbs_done_port;
    for (stage = 1; stage < POST_LAT; stage = stage + 1) begin
      post_port_reg[stage] <= post_port_reg[stage-1];
    end
  end

  assign post_done_valid = post_valid_reg[POST_LAT-1];
  assign post_done_port  = post_port_reg[POST_LAT-1];

  // Status reads. A request that meets the scheduler's slot request waits one
  // cycle, which is always free because the scheduler never requests in two
  // cycles running. The answer comes three cycles after the request, or four
  // after the wait. A read that meets the write of its word answers from the
  // written word, in the same time.
  wire stat_lock_word = stat_rd_word == `CEC_LOOP_STAT_LOCK;
  wire stat_level_word = stat_rd_word == `CEC_LOOP_STAT_RX_LEVEL;
  wire stat_mine = stat_rd_valid &&
      (stat_rd_word <= `CEC_LOOP_STAT_ACC || stat_lock_word || stat_level_word);

  reg stat_wait_reg;
  reg [PORT_W-1:0] stat_port_reg;
  reg [WORD_W-1:0] stat_word_reg;
  reg stat_addr_reg;
  reg stat_read_reg;
  reg stat_read_seen_reg;
  reg stat_bypass_reg;
  reg stat_bypass_read_reg;
  reg [DATA_W-1:0] stat_bypass_value_reg;
  reg [PORTS-1:0] port_seen_reg;

  assign stat_load = (stat_mine || stat_wait_reg) && !slot_rd_valid;
  assign stat_load_port = stat_wait_reg ? stat_port_reg : stat_rd_port;

  always @(posedge clk) begin
    if (rst) begin
      stat_wait_reg <= 1'b0;
      stat_addr_reg <= 1'b0;
      stat_read_reg <= 1'b0;
      stat_rd_ack <= 1'b0;
      stat_bypass_reg <= 1'b0;
      stat_bypass_read_reg <= 1'b0;
      port_seen_reg <= {PORTS{1'b0}};
    end else begin
      stat_wait_reg <= (stat_mine || stat_wait_reg) && slot_rd_valid;
      stat_addr_reg <= stat_load;
      stat_read_reg <= stat_addr_reg;
      stat_bypass_reg <= stat_load && read_meets_write;
      stat_bypass_read_reg <= stat_bypass_reg;
      stat_rd_ack <= stat_read_reg;
      if (state_wr_en) begin
        port_seen_reg[state_wr_port] <= 1'b1;
      end
    end
    // Control keeps one status read open at a time, so the word is held
    // here until the answer.
    if (stat_mine) begin
      stat_port_reg <= stat_rd_port;
      stat_word_reg <= stat_rd_word;
    end
    // The bypassed word is written in the cycle the RAM would have read it,
    // so the port has been seen.
    if (stat_addr_reg) begin
      stat_read_seen_reg <= port_seen_reg[read_port_reg] || stat_bypass_reg;
    end
    if (stat_bypass_reg) begin
      stat_bypass_value_reg <= status_value(stat_word_reg, state_wr_data);
    end
  end

  wire [DATA_W-1:0] stat_value = stat_bypass_read_reg ? stat_bypass_value_reg : status_value(
      stat_word_reg, state_rd_data
  );

  // The answers of all units are ORed, so the data is zero without the ack.
  always @(posedge clk) begin
    if (rst || !stat_read_reg || !stat_read_seen_reg) begin
      stat_rd_data <= {DATA_W{1'b0}};
    end else begin
      stat_rd_data <= stat_value;
    end
  end

  function automatic [DATA_W-1:0] status_value;
    input [WORD_W-1:0] word;
    // Only the fields of the status words are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input [STATE_W-1:0] state;
    /* verilator lint_on UNUSEDSIGNAL */
    // The running group is not shown.
    /* verilator lint_off UNUSEDSIGNAL */
    reg [LEVEL_W-1:0] level;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      status_value = {DATA_W{1'b0}};
      level = state[`CEC_LOOP_ST_LEVEL];
      case (word)
        `CEC_LOOP_STAT_LIVE_GAIN: status_value[G_W-1:0] = state[`CEC_LOOP_ST_G];
        `CEC_LOOP_STAT_AFE_GAIN: begin
          status_value[N_W-1:0] = state[`CEC_LOOP_ST_N];
          status_value[DATA_W-1-:COUNT_W] = state[`CEC_LOOP_ST_GAIN_STEPS];
        end
        `CEC_LOOP_STAT_PHASE_POS: begin
          status_value[COUNT_W-1:0] = state[`CEC_LOOP_ST_POS];
          status_value[DATA_W-1-:COUNT_W] = state[`CEC_LOOP_ST_PHASE_STEPS];
        end
        `CEC_LOOP_STAT_INTEG: status_value = state[`CEC_LOOP_ST_I];
        `CEC_LOOP_STAT_ACC: status_value = state[`CEC_LOOP_ST_A];
        `CEC_LOOP_STAT_RX_LEVEL: begin
          status_value[`CEC_RX_LEVEL_PEAK]  = level[`CEC_LEVEL_PEAK];
          status_value[`CEC_RX_LEVEL_MEAN]  = level[`CEC_LEVEL_MEAN];
          status_value[`CEC_RX_LEVEL_COUNT] = level[`CEC_LEVEL_COUNT];
          status_value[`CEC_RX_LEVEL_VALID] = level[`CEC_LEVEL_VALID];
        end
        // LOCK_STATUS, the only other word that is read here
        default: begin
          status_value[`CEC_LOOP_LOCK_EDGE]  = state[`CEC_LOOP_ST_EDGE];
          status_value[`CEC_LOOP_LOCK_CLAMP] = state[`CEC_LOOP_ST_CLAMP];
        end
      endcase
    end
  endfunction

endmodule
