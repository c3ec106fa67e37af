`include "cec_defs.vh"

// AFE interface: takes the TDM bus, scales every receive sample back to the
// AFE gain the port was enabled with, assembles each running port's symbols
// into its three-block buffer and announces each full block to the scheduler.
// A block clips on a full-scale bus sample or on a clamp of the scaling,
// and the port's next CEC_CLIP_HOLD blocks are marked clipped as well.
// It also holds the loops' pending AFE commands, two per port by block
// parity, and drives each one in the slot that carries the last symbol of its
// target block. The gain position and the pending commands are kept from a
// stop to the next enable for the AFE_STATE status word. The bus is
// registered first, the compensation multiply takes two more cycles, and the
// symbol is written in the cycle its block is announced. Every pin of the
// block buffer comes from a register, so a read is requested a cycle ahead.
module cec_afe_if (
    input  wire                        clk,
    input  wire                        rst,
    input  wire                        s_tdm_frame,
    input  wire                        s_tdm_strobe,
    input  wire [       `CEC_RX_W-1:0] s_tdm_rx,
    input  wire [       `CEC_TX_W-1:0] s_tdm_tx,
    input  wire [  `CEC_NUM_PORTS-1:0] port_run,
    input  wire [  `CEC_NUM_PORTS-1:0] port_gen,
    input  wire                        stop_valid,
    input  wire [     `CEC_PORT_W-1:0] stop_port,
    input  wire                        bb_rd_en,
    input  wire [     `CEC_PORT_W-1:0] bb_rd_port,
    input  wire [      `CEC_BUF_W-1:0] bb_rd_buf,
    input  wire                        cmd_req_valid,
    input  wire [     `CEC_PORT_W-1:0] cmd_req_port,
    input  wire [                 3:0] cmd_req_seq,
    input  wire [ `CEC_LOOP_CMD_W-1:0] cmd_req_phase,
    input  wire [ `CEC_LOOP_CMD_W-1:0] cmd_req_gain,
    input  wire                        stat_rd_valid,
    input  wire [     `CEC_PORT_W-1:0] stat_rd_port,
    input  wire [`CEC_STAT_WORD_W-1:0] stat_rd_word,
    output reg                         stat_rd_ack,
    output reg  [ `CEC_APB_DATA_W-1:0] stat_rd_data,
    output reg                         m_cmd_valid,
    output reg  [ `CEC_LOOP_CMD_W-1:0] m_cmd_phase,
    output reg  [ `CEC_LOOP_CMD_W-1:0] m_cmd_gain,
    output reg                         rdy_valid,
    output reg  [     `CEC_PORT_W-1:0] rdy_port,
    output reg  [      `CEC_BUF_W-1:0] rdy_buf,
    output reg                         rdy_gen,
    output reg                         rdy_clip,
    output reg                         afe_sat_valid,
    output reg  [     `CEC_PORT_W-1:0] afe_sat_port,
    output wire [       `CEC_BB_W-1:0] bb_rd_data
);

  localparam PORTS = `CEC_NUM_PORTS;
  localparam PORT_W = `CEC_PORT_W;
  localparam RX_W = `CEC_RX_W;
  localparam CMD_W = `CEC_LOOP_CMD_W;
  localparam N_W = `CEC_LOOP_N_W;
  localparam COEF_W = `CEC_LOOP_COMP_W;
  localparam PEAK_W = `CEC_BB_PEAK_W;
  localparam HOLD_W = `CEC_CLIP_HOLD_W;
  localparam SEQ_W = 4;
  localparam LAST_SLOT = PORTS - 1;
  localparam LAST_SYM = `CEC_SYMS - 1;
  localparam LAST_BUF = `CEC_BUF_BLOCKS - 1;
  localparam LAST_SLOT_BASE = LAST_SLOT * `CEC_BUF_BLOCKS;

  // Compensation product, split in three partial products of six, six and
  // five coefficient bits
  localparam SLICE_W = 6;
  localparam PART_W = RX_W + SLICE_W + 1;
  localparam PROD_W = RX_W + COEF_W;
  localparam FRAC = `CEC_LOOP_COMP_FRAC;
  localparam SCALED_W = PROD_W - FRAC;

  // Pending command entry: {seq, phase, gain}
  localparam ENTRY_W = SEQ_W + 2 * CMD_W;

  // Registered TDM bus. The run and generation bits are sampled with the
  // strobe, so every symbol sees the port state of its own cycle.
  reg                      tdm_frame_reg;
  reg                      tdm_strobe_reg;
  reg [          RX_W-1:0] tdm_rx_reg;
  reg [     `CEC_TX_W-1:0] tdm_tx_reg;
  reg [         PORTS-1:0] run_reg;
  reg [         PORTS-1:0] gen_reg;
  reg [        PORT_W-1:0] slot_reg;
  reg [`CEC_BB_ADDR_W-1:0] slot_base_reg;

  always @(posedge clk) begin
    tdm_rx_reg <= s_tdm_rx;
    tdm_tx_reg <= s_tdm_tx;
    gen_reg    <= port_gen;
    if (rst) begin
      tdm_frame_reg  <= 1'b0;
      tdm_strobe_reg <= 1'b0;
      run_reg        <= {PORTS{1'b0}};
      slot_reg       <= LAST_SLOT[PORT_W-1:0];
      slot_base_reg  <= LAST_SLOT_BASE[`CEC_BB_ADDR_W-1:0];
    end else begin
      tdm_frame_reg  <= s_tdm_frame;
      tdm_strobe_reg <= s_tdm_strobe;
      run_reg        <= port_run;
      if (s_tdm_frame || slot_reg == LAST_SLOT[PORT_W-1:0]) begin
        slot_reg      <= {PORT_W{1'b0}};
        slot_base_reg <= {`CEC_BB_ADDR_W{1'b0}};
      end else begin
        slot_reg      <= slot_reg + 1'b1;
        slot_base_reg <= slot_base_reg + `CEC_BUF_BLOCKS;
      end
    end
  end

  // Slots expected in this cycle and the next, from the count alone
  wire [PORT_W-1:0] slot_now_guess = slot_reg == LAST_SLOT[PORT_W-1:0] ?
      {PORT_W{1'b0}} : slot_reg + 1'b1;
  wire [PORT_W-1:0] slot_next_guess = slot_now_guess == LAST_SLOT[PORT_W-1:0] ?
      {PORT_W{1'b0}} : slot_now_guess + 1'b1;

  // Write stage of the compensation, declared here for the clip of a clamp
  // and the clip hold
  reg wr_valid_reg;
  reg [PORT_W-1:0] wr_port_reg;
  reg wr_last_reg;
  reg wr_clip_reg;
  reg wr_sat_reg;

  // Per-port state
  reg [`CEC_SYM_W-1:0] sym_count_reg[0:PORTS-1];
  reg [`CEC_BUF_W-1:0] buf_index_reg[0:PORTS-1];
  reg clip_reg[0:PORTS-1];
  reg [HOLD_W-1:0] hold_reg[0:PORTS-1];
  reg block_gen_reg[0:PORTS-1];
  reg [SEQ_W-1:0] block_seq_reg[0:PORTS-1];
  reg [PEAK_W-1:0] peak_reg[0:PORTS-1];
  reg [N_W-1:0] gain_pos_reg[0:PORTS-1];
  reg [1:0] pend_valid_reg[0:PORTS-1];
  reg [2*ENTRY_W-1:0] pend_entry_reg[0:PORTS-1];
  reg [N_W-1:0] held_pos_reg[0:PORTS-1];
  reg [1:0] held_pend_reg[0:PORTS-1];

  // Symbol acceptance
  wire [`CEC_SYM_W-1:0] sym = sym_count_reg[slot_reg];
  wire [`CEC_BUF_W-1:0] buf_index = buf_index_reg[slot_reg];
  wire [SEQ_W-1:0] block_seq = block_seq_reg[slot_reg];
  // A stop in the cycle after a strobe drops that symbol too, so a block
  // that would complete against a stop never raises a ready event.
  wire stop_here = stop_valid && stop_port == slot_reg;
  wire accept = tdm_strobe_reg && run_reg[slot_reg] && !stop_here;
  wire first_sym = sym == {`CEC_SYM_W{1'b0}};
  wire last_sym = sym == LAST_SYM[`CEC_SYM_W-1:0];
  wire sample_clip = tdm_rx_reg == `CEC_RX_FULL_POS || tdm_rx_reg == `CEC_RX_FULL_NEG;
  wire block_clip = sample_clip || (!first_sym && clip_reg[slot_reg]);
  wire block_held = hold_reg[slot_reg] != {HOLD_W{1'b0}};
  wire block_gen = first_sym ? gen_reg[slot_reg] : block_gen_reg[slot_reg];

  // Raw peak, min(|r|, 32767) >> 11
  // Only bits 14 to 11 of the magnitude make the peak.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RX_W-1:0] rx_magnitude = tdm_rx_reg[RX_W-1] ? -tdm_rx_reg : tdm_rx_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [        PEAK_W-1:0] sample_peak = (tdm_rx_reg == `CEC_RX_FULL_NEG) ?
      {PEAK_W{1'b1}} : rx_magnitude[RX_W-2-:PEAK_W];
  wire [PEAK_W-1:0] old_peak = peak_reg[slot_reg];
  wire [PEAK_W-1:0] block_peak = (first_sym || sample_peak > old_peak) ? sample_peak : old_peak;

  // Command lines, one cycle ahead of their slot
  wire [PORT_W-1:0] cmd_port = slot_next_guess;
  wire [SEQ_W-1:0] cmd_block = block_seq_reg[cmd_port];
  wire cmd_parity = cmd_block[0];
  wire [2*ENTRY_W-1:0] cmd_entries = pend_entry_reg[cmd_port];
  wire [ENTRY_W-1:0] cmd_entry = cmd_entries[cmd_parity*ENTRY_W+:ENTRY_W];
  wire [SEQ_W-1:0] cmd_entry_seq = cmd_entry[2*CMD_W+:SEQ_W];
  wire                      cmd_due = pend_valid_reg[cmd_port][cmd_parity] &&
      cmd_entry_seq + 4'd2 == cmd_block && sym_count_reg[cmd_port] == LAST_SYM[`CEC_SYM_W-1:0] &&
      port_run[cmd_port] && !(stop_valid && stop_port == cmd_port);

  reg cmd_sent_reg;
  reg [PORT_W-1:0] cmd_sent_port_reg;
  reg [PORT_W-1:0] cmd_line_port_reg;

  always @(posedge clk) begin
    if (rst) begin
      m_cmd_valid  <= 1'b0;
      m_cmd_phase  <= `CEC_LOOP_CMD_NONE;
      m_cmd_gain   <= `CEC_LOOP_CMD_NONE;
      cmd_sent_reg <= 1'b0;
    end else begin
      m_cmd_valid  <= cmd_due;
      m_cmd_phase  <= cmd_due ? cmd_entry[CMD_W+:CMD_W] : `CEC_LOOP_CMD_NONE;
      m_cmd_gain   <= cmd_due ? cmd_entry[0+:CMD_W] : `CEC_LOOP_CMD_NONE;
      cmd_sent_reg <= m_cmd_valid;
    end
    cmd_line_port_reg <= cmd_port;
    cmd_sent_port_reg <= cmd_line_port_reg;
  end

  // A command counts as taken only when the symbol it rode with was accepted
  // in the slot the lines were driven for.
  wire             cmd_taken = cmd_sent_reg && cmd_sent_port_reg == slot_reg && accept && last_sym;
  reg  [CMD_W-1:0] cmd_taken_gain_reg;

  always @(posedge clk) begin
    cmd_taken_gain_reg <= m_cmd_gain;
  end

  // Gain position after a taken command, clamped to -8 and +7
  wire [N_W-1:0] gain_pos = gain_pos_reg[slot_reg];
  wire gain_up = cmd_taken && cmd_taken_gain_reg == `CEC_LOOP_CMD_UP && gain_pos != {1'b0, {(N_W - 1) {1'b1}}};
  wire gain_down = cmd_taken && cmd_taken_gain_reg == `CEC_LOOP_CMD_DOWN && gain_pos != {1'b1, {(N_W - 1) {1'b0}}};

  genvar port;
  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_port
      localparam [PORT_W-1:0] PORT_ID = port;
      wire stop_now = stop_valid && stop_port == PORT_ID;
      wire clear = !run_reg[port] || stop_now;
      wire take = accept && slot_reg == PORT_ID;
      wire request = cmd_req_valid && cmd_req_port == PORT_ID;
      wire clamped = wr_valid_reg && wr_sat_reg && wr_port_reg == PORT_ID;
      wire block_done = wr_valid_reg && wr_last_reg && wr_port_reg == PORT_ID;

      always @(posedge clk) begin
        if (rst || clear) begin
          sym_count_reg[port] <= {`CEC_SYM_W{1'b0}};
          buf_index_reg[port] <= {`CEC_BUF_W{1'b0}};
          clip_reg[port]      <= 1'b0;
          block_gen_reg[port] <= 1'b0;
          block_seq_reg[port] <= {SEQ_W{1'b0}};
          peak_reg[port]      <= {PEAK_W{1'b0}};
          gain_pos_reg[port]  <= {N_W{1'b0}};
        end else if (take) begin
          sym_count_reg[port] <= sym + 1'b1;
          clip_reg[port]      <= block_clip;
          block_gen_reg[port] <= block_gen;
          peak_reg[port]      <= block_peak;
          if (last_sym) begin
            buf_index_reg[port] <= buf_index == LAST_BUF[`CEC_BUF_W-1:0] ?
                {`CEC_BUF_W{1'b0}} : buf_index + 1'b1;
            block_seq_reg[port] <= block_seq + 1'b1;
          end
          if (gain_up) begin
            gain_pos_reg[port] <= gain_pos + 1'b1;
          end else if (gain_down) begin
            gain_pos_reg[port] <= gain_pos - 1'b1;
          end
        end else if (clamped) begin
          // A clamp is known two cycles after its symbol was taken and long
          // before the port's next symbol, so it joins the block's clip here.
          clip_reg[port] <= 1'b1;
        end
      end

      // Clip hold, loaded by a block with a clipped sample and counted down by
      // every other block. It changes two cycles after the block's eighth
      // symbol is taken, long before the next symbol of the port reads it.
      always @(posedge clk) begin
        if (rst || clear) begin
          hold_reg[port] <= {HOLD_W{1'b0}};
        end else if (block_done) begin
          if (wr_clip_reg || wr_sat_reg) begin
            hold_reg[port] <= `CEC_CLIP_HOLD;
          end else if (hold_reg[port] != {HOLD_W{1'b0}}) begin
            hold_reg[port] <= hold_reg[port] - 1'b1;
          end
        end
      end

      // A block's eighth symbol retires the entry of its parity, whether it
      // carried the command or the request came too late.
      always @(posedge clk) begin
        if (rst || clear) begin
          pend_valid_reg[port] <= 2'b00;
        end else if (take && last_sym) begin
          pend_valid_reg[port][block_seq[0]] <= 1'b0;
          if (request && cmd_req_seq[0] != block_seq[0]) begin
            pend_valid_reg[port][cmd_req_seq[0]] <= 1'b1;
          end
        end else if (request) begin
          pend_valid_reg[port][cmd_req_seq[0]] <= 1'b1;
        end
      end

      always @(posedge clk) begin
        if (request) begin
          pend_entry_reg[port][cmd_req_seq[0]*ENTRY_W+:ENTRY_W] <= {
            cmd_req_seq, cmd_req_phase, cmd_req_gain
          };
        end
      end

      // Position and commands left by a stop. A request after the stop comes
      // from the slot that was issued before it and is kept as well. The
      // entries need no copy, because only such a request writes them while
      // the port is off, and it has the parity that no held command has.
      wire [1:0] request_bits = {request && cmd_req_seq[0], request && !cmd_req_seq[0]};

      always @(posedge clk) begin
        if (rst) begin
          held_pos_reg[port]  <= {N_W{1'b0}};
          held_pend_reg[port] <= 2'b00;
        end else if (run_reg[port] && stop_now) begin
          held_pos_reg[port]  <= gain_pos_reg[port];
          held_pend_reg[port] <= pend_valid_reg[port] | request_bits;
        end else if (!run_reg[port]) begin
          held_pend_reg[port] <= held_pend_reg[port] | request_bits;
        end
      end
    end
  endgenerate

  // Compensation coefficients of both possible slots of this cycle. A frame
  // marker restarts the count at slot 0, so the coefficient of port 0 is
  // fetched alongside the guess and picked once the marker is registered.
  reg [COEF_W-1:0] coef_guess_reg;
  reg [COEF_W-1:0] coef_zero_reg;

  function automatic [COEF_W-1:0] comp_coef;
    input [N_W-1:0] position;
    begin
      case (position)
        4'h8: comp_coef = 17'd65536;
        4'h9: comp_coef = 17'd55109;
        4'ha: comp_coef = 17'd46341;
        4'hb: comp_coef = 17'd38968;
        4'hc: comp_coef = 17'd32768;
        4'hd: comp_coef = 17'd27554;
        4'he: comp_coef = 17'd23170;
        4'hf: comp_coef = 17'd19484;
        4'h0: comp_coef = 17'd16384;
        4'h1: comp_coef = 17'd13777;
        4'h2: comp_coef = 17'd11585;
        4'h3: comp_coef = 17'd9742;
        4'h4: comp_coef = 17'd8192;
        4'h5: comp_coef = 17'd6889;
        4'h6: comp_coef = 17'd5793;
        default: comp_coef = 17'd4871;
      endcase
    end
  endfunction

  always @(posedge clk) begin
    coef_guess_reg <= comp_coef(gain_pos_reg[slot_now_guess]);
    coef_zero_reg  <= comp_coef(gain_pos_reg[0]);
  end

  wire [COEF_W-1:0] coef = tdm_frame_reg ? coef_zero_reg : coef_guess_reg;

  // Block buffer address and lane
  wire [`CEC_BB_ADDR_W-1:0] wr_addr = slot_base_reg + {{(`CEC_BB_ADDR_W - `CEC_BUF_W) {1'b0}}, buf_index};

  // Stage 1: partial products
  reg mul_valid_reg;
  reg [PORT_W-1:0] mul_port_reg;
  reg [`CEC_BB_ADDR_W-1:0] mul_addr_reg;
  reg [`CEC_SYM_W-1:0] mul_sym_reg;
  reg mul_last_reg;
  reg [PEAK_W-1:0] mul_peak_reg;
  reg [`CEC_BUF_W-1:0] mul_buf_reg;
  reg mul_gen_reg;
  reg mul_clip_reg;
  reg mul_held_reg;
  reg [`CEC_TX_W-1:0] mul_tx_reg;
  reg [PART_W-1:0] part_low_reg;
  reg [PART_W-1:0] part_mid_reg;
  reg [PROD_W-2*SLICE_W-1:0] part_high_reg;

  always @(posedge clk) begin
    if (rst) begin
      mul_valid_reg <= 1'b0;
    end else begin
      mul_valid_reg <= accept;
    end
  end

  always @(posedge clk) begin
    mul_port_reg  <= slot_reg;
    mul_addr_reg  <= wr_addr;
    mul_sym_reg   <= sym;
    mul_last_reg  <= last_sym;
    mul_peak_reg  <= block_peak;
    mul_buf_reg   <= buf_index;
    mul_gen_reg   <= block_gen;
    mul_clip_reg  <= block_clip;
    mul_held_reg  <= block_held;
    mul_tx_reg    <= tdm_tx_reg;
    part_low_reg  <= $signed(tdm_rx_reg) * $signed({1'b0, coef[0+:SLICE_W]});
    part_mid_reg  <= $signed(tdm_rx_reg) * $signed({1'b0, coef[SLICE_W+:SLICE_W]});
    part_high_reg <= $signed(tdm_rx_reg) * $signed({1'b0, coef[2*SLICE_W+:COEF_W-2*SLICE_W]});
  end

  // Stage 2: sum, round and saturate
  wire stop_mul = stop_valid && stop_port == mul_port_reg;
  // Rounding drops the low bits of the product.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PROD_W-1:0] product = {{(PROD_W - PART_W) {part_low_reg[PART_W-1]}}, part_low_reg} +
      {{(PROD_W - PART_W - SLICE_W) {part_mid_reg[PART_W-1]}}, part_mid_reg, {SLICE_W{1'b0}}} +
      {part_high_reg, {(2 * SLICE_W) {1'b0}}} +
      {{(PROD_W - FRAC) {1'b0}}, 1'b1, {(FRAC - 1) {1'b0}}};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SCALED_W-1:0] scaled = product[PROD_W-1:FRAC];
  wire scaled_high = !scaled[SCALED_W-1] && |scaled[SCALED_W-2:RX_W-1];
  wire scaled_low = scaled[SCALED_W-1] && !(&scaled[SCALED_W-2:RX_W-1]);

  reg [`CEC_BB_ADDR_W-1:0] wr_addr_reg;
  reg [`CEC_SYM_W-1:0] wr_sym_reg;
  reg [PEAK_W-1:0] wr_peak_reg;
  reg [`CEC_BUF_W-1:0] wr_buf_reg;
  reg wr_gen_reg;
  reg wr_held_reg;
  reg [`CEC_TX_W-1:0] wr_tx_reg;
  reg [RX_W-1:0] wr_rx_reg;

  always @(posedge clk) begin
    if (rst) begin
      wr_valid_reg <= 1'b0;
    end else begin
      wr_valid_reg <= mul_valid_reg && !stop_mul;
    end
  end

  always @(posedge clk) begin
    wr_port_reg <= mul_port_reg;
    wr_addr_reg <= mul_addr_reg;
    wr_sym_reg  <= mul_sym_reg;
    wr_last_reg <= mul_last_reg;
    wr_peak_reg <= mul_peak_reg;
    wr_buf_reg  <= mul_buf_reg;
    wr_gen_reg  <= mul_gen_reg;
    wr_clip_reg <= mul_clip_reg;
    wr_held_reg <= mul_held_reg;
    wr_tx_reg   <= mul_tx_reg;
    wr_sat_reg  <= scaled_high || scaled_low;
    if (scaled_high) begin
      wr_rx_reg <= {1'b0, {(RX_W - 1) {1'b1}}};
    end else if (scaled_low) begin
      wr_rx_reg <= {1'b1, {(RX_W - 1) {1'b0}}};
    end else begin
      wr_rx_reg <= scaled[RX_W-1:0];
    end
  end

  // Stage 3: stop check of the write
  wire stop_wr = stop_valid && stop_port == wr_port_reg;
  wire wr_en = wr_valid_reg && !stop_wr;

  // Stage 4: block buffer write, one symbol lane per strobe and the peak with
  // the eighth. The enable is registered from the stop check of stage 3, so a
  // stop in this cycle is too late for the symbol. Its block then raises no
  // ready event, because the scheduler drops a ready event that meets a stop.
  localparam [`CEC_SYMS-1:0] LANE_FIRST = 1;

  reg bb_wr_en_reg;
  reg [`CEC_BB_ADDR_W-1:0] bb_wr_addr_reg;
  reg [`CEC_SYMS-1:0] bb_wr_lane_reg;
  reg bb_wr_last_reg;
  reg [PEAK_W-1:0] bb_wr_peak_reg;
  reg [`CEC_TX_W-1:0] bb_wr_tx_reg;
  reg [RX_W-1:0] bb_wr_rx_reg;

  always @(posedge clk) begin
    if (rst) begin
      bb_wr_en_reg <= 1'b0;
    end else begin
      bb_wr_en_reg <= wr_en;
    end
    bb_wr_addr_reg <= wr_addr_reg;
    bb_wr_lane_reg <= LANE_FIRST << wr_sym_reg;
    bb_wr_last_reg <= wr_last_reg;
    bb_wr_peak_reg <= wr_peak_reg;
    bb_wr_tx_reg   <= wr_tx_reg;
    bb_wr_rx_reg   <= wr_rx_reg;
  end

  wire [`CEC_BB_W-1:0] bb_wr_data = {
    {(`CEC_BB_W - `CEC_BB_SYMS_W - PEAK_W) {1'b0}},
    bb_wr_peak_reg,
    {`CEC_SYMS{bb_wr_tx_reg, bb_wr_rx_reg}}
  };
  wire [`CEC_BB_W-1:0] bb_wr_mask;

  assign bb_wr_mask[`CEC_BB_W-1:`CEC_BB_SYMS_W] = {(`CEC_BB_W - `CEC_BB_SYMS_W) {bb_wr_last_reg}};

  genvar lane;
  generate
    for (lane = 0; lane < `CEC_SYMS; lane = lane + 1) begin : g_lane
      assign bb_wr_mask[`CEC_BB_SYM_W*lane+:`CEC_BB_SYM_W] = {`CEC_BB_SYM_W{bb_wr_lane_reg[lane]}};
    end
  endgenerate

  // Block buffer read, from a register loaded by the request
  wire [`CEC_BB_ADDR_W-1:0] rd_port_ext = {{(`CEC_BB_ADDR_W - PORT_W) {1'b0}}, bb_rd_port};
  wire [`CEC_BB_ADDR_W-1:0] rd_addr = (rd_port_ext << 1) + rd_port_ext
      + {{(`CEC_BB_ADDR_W - `CEC_BUF_W) {1'b0}}, bb_rd_buf};
  reg bb_rd_en_reg;
  reg [`CEC_BB_ADDR_W-1:0] bb_rd_addr_reg;

  always @(posedge clk) begin
    if (rst) begin
      bb_rd_en_reg <= 1'b0;
    end else begin
      bb_rd_en_reg <= bb_rd_en;
    end
    if (bb_rd_en) begin
      bb_rd_addr_reg <= rd_addr;
    end
  end

  cec_ram_2p #(
      .WIDTH (`CEC_BB_W),
      .DEPTH (`CEC_BB_DEPTH),
      .ADDR_W(`CEC_BB_ADDR_W)
  ) u_block_buf (
      .clk    (clk),
      .wr_en  (bb_wr_en_reg),
      .wr_addr(bb_wr_addr_reg),
      .wr_data(bb_wr_data),
      .wr_mask(bb_wr_mask),
      .rd_en  (bb_rd_en_reg),
      .rd_addr(bb_rd_addr_reg),
      .rd_data(bb_rd_data)
  );

  // AFE_STATE read: the port is registered, then its registers are picked,
  // the live ones while it runs and the held ones once it has stopped
  wire stat_mine = stat_rd_valid && stat_rd_word == `CEC_STAT_AFE_STATE;
  reg stat_pick_reg;
  reg [PORT_W-1:0] stat_port_reg;

  always @(posedge clk) begin
    if (rst) begin
      stat_pick_reg <= 1'b0;
    end else begin
      stat_pick_reg <= stat_mine;
    end
    if (stat_mine) begin
      stat_port_reg <= stat_rd_port;
    end
  end

  wire stat_held = !run_reg[stat_port_reg];
  wire [N_W-1:0] stat_pos = stat_held ? held_pos_reg[stat_port_reg] : gain_pos_reg[stat_port_reg];
  wire [1:0] stat_pend = stat_held ? held_pend_reg[stat_port_reg] : pend_valid_reg[stat_port_reg];
  wire [2*ENTRY_W-1:0] stat_entries = pend_entry_reg[stat_port_reg];

  function automatic [`CEC_AFE_CMD_W-1:0] status_command;
    input pending;
    input [ENTRY_W-1:0] entry;
    begin
      status_command = {`CEC_AFE_CMD_W{1'b0}};
      if (pending) begin
        status_command[`CEC_AFE_CMD_PHASE] = entry[CMD_W+:CMD_W];
        status_command[`CEC_AFE_CMD_GAIN]  = entry[0+:CMD_W];
        status_command[`CEC_AFE_CMD_BLOCK] = entry[2*CMD_W+:SEQ_W];
      end
    end
  endfunction

  reg [`CEC_APB_DATA_W-1:0] stat_value;

  always @(*) begin
    stat_value = {`CEC_APB_DATA_W{1'b0}};
    stat_value[`CEC_AFE_STATE_N] = stat_pos;
    stat_value[`CEC_AFE_STATE_PEND_EVEN] = stat_pend[0];
    stat_value[`CEC_AFE_STATE_PEND_ODD] = stat_pend[1];
    stat_value[`CEC_AFE_STATE_EVEN] = status_command(stat_pend[0], stat_entries[0+:ENTRY_W]);
    stat_value[`CEC_AFE_STATE_ODD] = status_command(stat_pend[1], stat_entries[ENTRY_W+:ENTRY_W]);
  end

  // The answers of all units are ORed, so the data is zero without the ack.
  always @(posedge clk) begin
    if (rst) begin
      stat_rd_ack <= 1'b0;
    end else begin
      stat_rd_ack <= stat_pick_reg;
    end
    if (rst || !stat_pick_reg) begin
      stat_rd_data <= {`CEC_APB_DATA_W{1'b0}};
    end else begin
      stat_rd_data <= stat_value;
    end
  end

  // Ready event and saturation event, in the cycle of the write
  always @(posedge clk) begin
    rdy_port     <= wr_port_reg;
    rdy_buf      <= wr_buf_reg;
    rdy_gen      <= wr_gen_reg;
    rdy_clip     <= wr_clip_reg || wr_sat_reg || wr_held_reg;
    afe_sat_port <= wr_port_reg;
    if (rst) begin
      rdy_valid     <= 1'b0;
      afe_sat_valid <= 1'b0;
    end else begin
      rdy_valid     <= wr_en && wr_last_reg;
      afe_sat_valid <= wr_en && wr_sat_reg;
    end
  end

endmodule
