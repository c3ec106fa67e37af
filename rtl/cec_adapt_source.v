// Lane sources of the adaptation unit. It keeps each feedback phase's slot
// context, errors and decisions, holds the second row of each read pair at
// decimation code 0, and picks each lane pass's errors and per-word
// regressors for the gradient sums. The stored words, steps and leakage follow
// the pass to the word updates in a sideband pipeline.

`include "cec_defs.vh"

module cec_adapt_source (
    input  wire                                   clk,
    input  wire                                   rst,
    input  wire                                   slot_valid,
    // Only the step, leakage, freeze, decimation and block fields are used.
    // verilator lint_off UNUSEDSIGNAL
    input  wire [                `CEC_DESC_W-1:0] slot_desc,
    // verilator lint_on UNUSEDSIGNAL
    input  wire                                   row_valid,
    input  wire                                   row_phase,
    input  wire [                 `CEC_ROW_W-1:0] row_index,
    input  wire [           `CEC_POOL_ADDR_W-1:0] row_addr,
    input  wire [ `CEC_ROW_WORDS*`CEC_KIND_W-1:0] row_kind,
    input  wire [           `CEC_ROW_WORDS*4-1:0] row_fb_idx,
    input  wire [ `CEC_ROW_WORDS*`CEC_COEF_W-1:0] row_words,
    input  wire [      `CEC_TX_WIN*`CEC_TX_W-1:0] win_tx_grad,
    input  wire [      `CEC_RX_WIN*`CEC_RX_W-1:0] win_rx_grad,
    input  wire                                   fbs_valid,
    input  wire                                   fbs_phase,
    input  wire [                 `CEC_FBS_W-1:0] fbs_data,
    output wire [              4*`CEC_GERR_W-1:0] lane_err,
    output wire [`CEC_EC_PER_ROW*4*`CEC_TX_W-1:0] regr_narrow,
    output wire [`CEC_FF_PER_ROW*4*`CEC_RX_W-1:0] regr_wide,
    output wire [             `CEC_ROW_WORDS-1:0] accumulate,
    output wire [ `CEC_ROW_WORDS*`CEC_COEF_W-1:0] old_words,
    output wire [`CEC_ROW_WORDS*`CEC_SHIFT_W-1:0] update_step,
    output wire [                `CEC_LEAK_W-1:0] update_leak,
    output wire [             `CEC_ROW_WORDS-1:0] update_negate,
    output wire                                   pass_last,
    output wire [                            1:0] pass_extra,
    output wire [           `CEC_POOL_ADDR_W-1:0] pass_addr,
    output wire [             `CEC_ROW_WORDS-1:0] pass_write,
    output wire [                `CEC_PORT_W-1:0] pass_port
);


  localparam WORDS = `CEC_ROW_WORDS;
  localparam EC_WORDS = `CEC_EC_PER_ROW;
  localparam LANES = `CEC_GRAD_LANES / `CEC_ROW_WORDS;
  localparam FB_IDX_W = 4;
  localparam SYMS = `CEC_SYMS;
  localparam ERR_W = `CEC_GERR_W;
  localparam DEC_W = `CEC_DEC_W;
  localparam GROUP_W = `CEC_FBS_DEC_GROUP_W;
  localparam TX_W = `CEC_TX_W;
  localparam RX_W = `CEC_RX_W;
  localparam COEF_W = `CEC_COEF_W;
  localparam STEP_W = `CEC_STEP_W;
  localparam SHIFT_W = `CEC_SHIFT_W;
  localparam LEAK_W = `CEC_LEAK_W;
  localparam KIND_W = `CEC_KIND_W;
  localparam ADDR_W = `CEC_POOL_ADDR_W;
  localparam PORT_W = `CEC_PORT_W;
  localparam DECIM_W = `CEC_DECIM_W;
  localparam FREEZE_W = `CEC_FREEZE_W;
  localparam FILL_W = 6;
  localparam [FILL_W-1:0] BLOCKS_NONE = 0;
  localparam [FILL_W-1:0] BLOCKS_ONE = 1;
  localparam [FILL_W-1:0] BLOCKS_TWO = 2;

  // Pipeline registers from the lane inputs (stage 1) to the word updates
  localparam GRAD_STAGE = 4;

  // Exit line delays, in cycles, by how late the row's last lane pass was
  localparam [1:0] EXTRA_SINGLE = 2'd2;
  localparam [1:0] EXTRA_PAIR_FIRST = 2'd1;
  localparam [1:0] EXTRA_PAIR_SECOND = 2'd0;

  function [STEP_W-1:0] gear_step;
    input [STEP_W-1:0] start_step;
    input [STEP_W-1:0] final_step;
    input [STEP_W-1:0] gear;
    reg [STEP_W:0] geared;
    begin
      geared = {1'b0, start_step} + {1'b0, gear};
      gear_step = (geared > {1'b0, final_step}) ? final_step : geared[STEP_W-1:0];
    end
  endfunction

  function [GROUP_W-1:0] dec_group;
    input [3*GROUP_W-1:0] groups;
    input [1:0] select;
    begin
      case (select)
        2'd0: dec_group = groups[0+:GROUP_W];
        2'd1: dec_group = groups[GROUP_W+:GROUP_W];
        2'd2: dec_group = groups[2*GROUP_W+:GROUP_W];
        default: dec_group = {GROUP_W{1'b0}};
      endcase
    end
  endfunction

  // Slot context per feedback phase
  reg [PORT_W-1:0] port_reg[0:1];
  reg [DECIM_W-1:0] decim_reg[0:1];
  reg [FREEZE_W-1:0] freeze_reg[0:1];
  reg [`CEC_NFF_W-1:0] ref_reg[0:1];
  reg keep_ref_reg[0:1];
  reg keep_pre_reg[0:1];
  reg [LEAK_W-1:0] leak_reg[0:1];
  reg [SHIFT_W-1:0] step_ec_reg[0:1];
  reg [SHIFT_W-1:0] step_ff_reg[0:1];
  reg [SHIFT_W-1:0] step_fb_reg[0:1];
  reg [1:0] mod3_reg[0:1];
  reg [2:0] history_reg[0:1];
  reg no_grad_reg[0:1];
  reg [SYMS*ERR_W-1:0] err_reg[0:1];
  reg [3*GROUP_W-1:0] dec_reg[0:1];

  wire desc_take = slot_valid && !slot_desc[`CEC_DESC_HIST_ONLY];
  wire desc_phase = slot_desc[`CEC_DESC_PHASE];
  wire [FILL_W-1:0] desc_fill = slot_desc[`CEC_DESC_FILL];
  wire [STEP_W-1:0] desc_gear = slot_desc[`CEC_DESC_GEAR_OFS];
  wire desc_pll_on = slot_desc[`CEC_CFG_PLL_ON];
  wire desc_keep = slot_desc[`CEC_CFG_HOLD] && slot_desc[`CEC_CFG_MODE] == `CEC_MODE_DATA;

  always @(posedge clk) begin
    if (desc_take) begin
      port_reg[desc_phase] <= slot_desc[`CEC_DESC_PORT];
      decim_reg[desc_phase] <= slot_desc[`CEC_CFG_DECIM];
      freeze_reg[desc_phase] <= slot_desc[`CEC_CFG_FREEZE];
      ref_reg[desc_phase] <= slot_desc[`CEC_CFG_REF];
      keep_ref_reg[desc_phase] <= desc_keep;
      keep_pre_reg[desc_phase] <= desc_keep && desc_pll_on;
      leak_reg[desc_phase] <= slot_desc[`CEC_CFG_LEAK];
      // Echo taps adapt on levels scaled by 2^-(P+1), which adds P + 1 to their shift
      step_ec_reg[desc_phase] <= {1'b0, gear_step(
          slot_desc[`CEC_CFG_EC_START], slot_desc[`CEC_CFG_EC_FINAL], desc_gear
      )} + {{(SHIFT_W - `CEC_PAM_W) {1'b0}}, slot_desc[`CEC_CFG_PAM]} + 1'b1;
      step_ff_reg[desc_phase] <= {
        1'b0, gear_step(slot_desc[`CEC_CFG_FF_START], slot_desc[`CEC_CFG_FF_FINAL], desc_gear)
      };
      step_fb_reg[desc_phase] <= {
        1'b0, gear_step(slot_desc[`CEC_CFG_FB_START], slot_desc[`CEC_CFG_FB_FINAL], desc_gear)
      };
      mod3_reg[desc_phase] <= slot_desc[`CEC_DESC_MOD3];
      history_reg[desc_phase] <= {
        desc_fill > BLOCKS_TWO, desc_fill > BLOCKS_ONE, desc_fill > BLOCKS_NONE
      };
      no_grad_reg[desc_phase] <= (desc_fill == BLOCKS_NONE) || slot_desc[`CEC_DESC_CFG_FIRST];
    end
  end

  // Errors and decisions of the previous block
  //
  // We zero the errors when no gradient applies, so the rows see a zero sum
  // and the update reduces to leakage.
  wire [1:0] fbs_mod3 = mod3_reg[fbs_phase];
  wire [2:0] fbs_history = history_reg[fbs_phase];
  wire fbs_marked = fbs_data[`CEC_FBS_DROPPED] | fbs_data[`CEC_FBS_CLIPPED] |
      fbs_data[`CEC_FBS_FAREND];
  wire fbs_grad_on = !no_grad_reg[fbs_phase] && !fbs_marked;
  reg [1:0] group_back1;
  reg [1:0] group_back2;

  always @* begin
    case (fbs_mod3)
      2'd0: begin
        group_back1 = 2'd2;
        group_back2 = 2'd1;
      end
      2'd1: begin
        group_back1 = 2'd0;
        group_back2 = 2'd2;
      end
      default: begin
        group_back1 = 2'd1;
        group_back2 = 2'd0;
      end
    endcase
  end

  wire [GROUP_W-1:0] dec_back1 = dec_group(fbs_data[`CEC_FBS_DEC], group_back1);
  wire [GROUP_W-1:0] dec_back2 = dec_group(fbs_data[`CEC_FBS_DEC], group_back2);
  wire [GROUP_W-1:0] dec_back3 = dec_group(fbs_data[`CEC_FBS_DEC], fbs_mod3);

  always @(posedge clk) begin
    if (fbs_valid) begin
      err_reg[fbs_phase] <= fbs_grad_on ? fbs_data[`CEC_FBS_ERR] : {SYMS * ERR_W{1'b0}};
      dec_reg[fbs_phase] <= {
        fbs_history[0] ? dec_back1 : {GROUP_W{1'b0}},
        fbs_history[1] ? dec_back2 : {GROUP_W{1'b0}},
        fbs_history[2] ? dec_back3 : {GROUP_W{1'b0}}
      };
    end
  end

  // Held rows at decimation code 0
  //
  // Rows 2j and 2j+1 arrive back to back and each needs two lane passes. Row
  // 2j runs from the bus and then from the held copy, and row 2j+1 from the
  // held copy twice, so the lanes see one pass per cycle without a stall.
  wire bus_paired = (decim_reg[row_phase] == {DECIM_W{1'b0}});
  wire hold1_valid_next = row_valid && bus_paired;

  // The held-row select and the held-row load drive every lane source, so
  // both are kept once per group: words 0 to 3, words 4 to 7, the transmit
  // window with the row fields, and the receive window. Each group has its
  // own registered pairing flag per phase, so its load is its own gate, and
  // the copies sit in always blocks with a keep attribute because synthesis
  // merges identical flops otherwise.
  localparam HELD_COPIES = 4;
  localparam HALF_WORDS = WORDS / 2;
  localparam HELD_LOW = 0;
  localparam HELD_HIGH = 1;
  localparam HELD_TX = 2;
  localparam HELD_RX = 3;

  reg                    hold1_valid_reg;
  reg                    hold1_odd_reg;
  reg                    hold2_valid_reg;
  reg  [HELD_COPIES-1:0] held_reg;
  reg  [HELD_COPIES-1:0] paired_even_reg;
  reg  [HELD_COPIES-1:0] paired_odd_reg;
  wire [HELD_COPIES-1:0] hold_load;

  always @(posedge clk) begin
    if (rst) begin
      hold1_valid_reg <= 1'b0;
      hold2_valid_reg <= 1'b0;
    end else begin
      hold1_valid_reg <= hold1_valid_next;
      hold2_valid_reg <= hold1_valid_reg && hold1_odd_reg;
    end
  end

  genvar copy;
  generate
    for (copy = 0; copy < HELD_COPIES; copy = copy + 1) begin : g_held_copy
      assign hold_load[copy] = row_valid &&
          (row_phase ? paired_odd_reg[copy] : paired_even_reg[copy]);

      // The flags are plain vectors, because an array of them would become a
      // memory in synthesis and lose its keep attribute.
      (* keep *)
      always @(posedge clk) begin
        if (desc_take && !desc_phase) begin
          paired_even_reg[copy] <= slot_desc[`CEC_CFG_DECIM] == {DECIM_W{1'b0}};
        end
      end

      (* keep *)
      always @(posedge clk) begin
        if (desc_take && desc_phase) begin
          paired_odd_reg[copy] <= slot_desc[`CEC_CFG_DECIM] == {DECIM_W{1'b0}};
        end
      end

      (* keep *)
      always @(posedge clk) begin
        if (rst) begin
          held_reg[copy] <= 1'b0;
        end else begin
          held_reg[copy] <= hold_load[copy] || (hold1_valid_reg && hold1_odd_reg);
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    hold1_odd_reg <= row_index[0];
  end

  // Held equalizer taps. Words 6 and 7 of row c hold taps 2c and 2c+1, and
  // their write enables drop for the reference tap and, with PLL_ON, the taps
  // before it.
  wire [1:0] row_keep;

  genvar j;
  generate
    for (j = 0; j < 2; j = j + 1) begin : g_keep
      wire [`CEC_NFF_W:0] tap = {row_index, j[0]};
      wire [`CEC_NFF_W:0] ref_tap = {1'b0, ref_reg[row_phase]};
      assign row_keep[j] = (keep_ref_reg[row_phase] && tap == ref_tap) ||
          (keep_pre_reg[row_phase] && tap < ref_tap);
    end
  endgenerate

  reg held_phase_reg;
  reg [1:0] held_keep_reg;
  reg [ADDR_W-1:0] held_addr_reg;
  reg [WORDS*KIND_W-1:0] held_kind_reg;
  reg [WORDS*FB_IDX_W-1:0] held_fb_idx_reg;
  reg [WORDS*COEF_W-1:0] held_words_reg;
  reg [`CEC_TX_WIN*TX_W-1:0] held_tx_reg;
  reg [`CEC_RX_WIN*RX_W-1:0] held_rx_reg;

  always @(posedge clk) begin
    if (hold_load[HELD_LOW]) begin
      held_kind_reg[0+:HALF_WORDS*KIND_W] <= row_kind[0+:HALF_WORDS*KIND_W];
      held_fb_idx_reg[0+:HALF_WORDS*FB_IDX_W] <= row_fb_idx[0+:HALF_WORDS*FB_IDX_W];
      held_words_reg[0+:HALF_WORDS*COEF_W] <= row_words[0+:HALF_WORDS*COEF_W];
    end
    if (hold_load[HELD_HIGH]) begin
      held_kind_reg[HALF_WORDS*KIND_W+:HALF_WORDS*KIND_W] <=
          row_kind[HALF_WORDS*KIND_W+:HALF_WORDS*KIND_W];
      held_fb_idx_reg[HALF_WORDS*FB_IDX_W+:HALF_WORDS*FB_IDX_W] <=
          row_fb_idx[HALF_WORDS*FB_IDX_W+:HALF_WORDS*FB_IDX_W];
      held_words_reg[HALF_WORDS*COEF_W+:HALF_WORDS*COEF_W] <=
          row_words[HALF_WORDS*COEF_W+:HALF_WORDS*COEF_W];
    end
    if (hold_load[HELD_TX]) begin
      held_phase_reg <= row_phase;
      held_keep_reg <= row_keep;
      held_addr_reg <= row_addr;
      held_tx_reg <= win_tx_grad;
    end
    if (hold_load[HELD_RX]) begin
      held_rx_reg <= win_rx_grad;
    end
  end

  // Lane pass select
  wire job_bus = row_valid && (!bus_paired || !row_index[0]);
  wire job_hold1 = hold1_valid_reg;
  wire job_hold2 = hold2_valid_reg;
  wire job_valid = job_bus || job_hold1 || job_hold2;

  reg src_first;
  reg src_last;
  reg src_half;
  reg [1:0] src_extra;

  always @* begin
    if (job_hold2) begin
      src_first = 1'b0;
      src_last  = 1'b1;
      src_half  = 1'b1;
      src_extra = EXTRA_PAIR_SECOND;
    end else if (job_hold1) begin
      src_first = hold1_odd_reg;
      src_last  = !hold1_odd_reg;
      src_half  = !hold1_odd_reg;
      src_extra = EXTRA_PAIR_FIRST;
    end else begin
      src_first = 1'b1;
      src_last  = !bus_paired;
      src_half  = 1'b0;
      src_extra = EXTRA_SINGLE;
    end
  end

  wire src_phase = held_reg[HELD_TX] ? held_phase_reg : row_phase;
  wire [ADDR_W-1:0] src_addr = held_reg[HELD_TX] ? held_addr_reg : row_addr;
  wire [`CEC_TX_WIN*TX_W-1:0] src_tx = held_reg[HELD_TX] ? held_tx_reg : win_tx_grad;
  wire [`CEC_RX_WIN*RX_W-1:0] src_rx = held_reg[HELD_RX] ? held_rx_reg : win_rx_grad;
  wire [1:0] src_keep = held_reg[HELD_TX] ? held_keep_reg : row_keep;
  wire [WORDS*KIND_W-1:0] src_kind;
  wire [WORDS*FB_IDX_W-1:0] src_fb_idx;
  wire [WORDS*COEF_W-1:0] src_words;

  assign src_kind[0+:HALF_WORDS*KIND_W] = held_reg[HELD_LOW] ?
      held_kind_reg[0+:HALF_WORDS*KIND_W] : row_kind[0+:HALF_WORDS*KIND_W];
  assign src_kind[HALF_WORDS*KIND_W+:HALF_WORDS*KIND_W] = held_reg[HELD_HIGH] ?
      held_kind_reg[HALF_WORDS*KIND_W+:HALF_WORDS*KIND_W] :
      row_kind[HALF_WORDS*KIND_W+:HALF_WORDS*KIND_W];
  assign src_fb_idx[0+:HALF_WORDS*FB_IDX_W] = held_reg[HELD_LOW] ?
      held_fb_idx_reg[0+:HALF_WORDS*FB_IDX_W] : row_fb_idx[0+:HALF_WORDS*FB_IDX_W];
  assign src_fb_idx[HALF_WORDS*FB_IDX_W+:HALF_WORDS*FB_IDX_W] = held_reg[HELD_HIGH] ?
      held_fb_idx_reg[HALF_WORDS*FB_IDX_W+:HALF_WORDS*FB_IDX_W] :
      row_fb_idx[HALF_WORDS*FB_IDX_W+:HALF_WORDS*FB_IDX_W];
  assign src_words[0+:HALF_WORDS*COEF_W] = held_reg[HELD_LOW] ?
      held_words_reg[0+:HALF_WORDS*COEF_W] : row_words[0+:HALF_WORDS*COEF_W];
  assign src_words[HALF_WORDS*COEF_W+:HALF_WORDS*COEF_W] = held_reg[HELD_HIGH] ?
      held_words_reg[HALF_WORDS*COEF_W+:HALF_WORDS*COEF_W] :
      row_words[HALF_WORDS*COEF_W+:HALF_WORDS*COEF_W];

  // Held passes only occur at decimation code 0.
  wire [DECIM_W-1:0] src_decim = held_reg[HELD_TX] ? {DECIM_W{1'b0}} : decim_reg[row_phase];
  wire [SYMS*ERR_W-1:0] src_err = err_reg[src_phase];
  wire [3*GROUP_W-1:0] src_dec = dec_reg[src_phase];
  wire [FREEZE_W-1:0] src_freeze = freeze_reg[src_phase];

  // Symbol of each error lane
  //
  // Lane e takes symbol e*D, or 4*half + e when all eight errors are kept.
  wire [LANES*3-1:0] lane_sym;
  wire [LANES*ERR_W-1:0] lane_err_next;
  reg [LANES*ERR_W-1:0] lane_err_reg;

  genvar e;
  genvar w;
  genvar m;
  generate
    for (e = 0; e < LANES; e = e + 1) begin : g_err_lane
      localparam [1:0] LANE = e;
      reg [2:0] sym;
      reg on;

      always @* begin
        case (src_decim)
          2'd0: begin
            sym = {src_half, LANE};
            on  = 1'b1;
          end
          2'd1: begin
            sym = {LANE, 1'b0};
            on  = 1'b1;
          end
          2'd2: begin
            sym = {LANE[0], 2'b00};
            on  = !LANE[1];
          end
          default: begin
            sym = 3'd0;
            on  = (LANE == 2'd0);
          end
        endcase
      end

      assign lane_sym[e*3+:3] = sym;
      assign lane_err_next[e*ERR_W+:ERR_W] = on ? src_err[sym*ERR_W+:ERR_W] : {ERR_W{1'b0}};
    end
  endgenerate

  always @(posedge clk) begin
    lane_err_reg <= lane_err_next;
  end

  // Per-word regressors and controls
  wire [WORDS*SHIFT_W-1:0] word_step;
  wire [WORDS-1:0] word_negate;
  wire [WORDS-1:0] word_write;
  generate
    for (w = 0; w < WORDS; w = w + 1) begin : g_word
      wire [KIND_W-1:0] kind = src_kind[w*KIND_W+:KIND_W];
      wire [FB_IDX_W-1:0] fb_idx = src_fb_idx[w*FB_IDX_W+:FB_IDX_W];
      wire is_ec = (kind == `CEC_KIND_EC);
      wire is_ff = (kind == `CEC_KIND_FF);
      wire is_fb = (kind == `CEC_KIND_FB);

      assign word_step[w*SHIFT_W+:SHIFT_W] = is_ec ? step_ec_reg[src_phase] :
          is_ff ? step_ff_reg[src_phase] : is_fb ? step_fb_reg[src_phase] : {SHIFT_W{1'b0}};
      assign word_negate[w] = is_ff;

      // Feedback tap idx+1 of symbol s takes the decision idx+1 symbols back,
      // entry 15+s-idx of the decision history. We cut the eight entries for
      // this word first, so the lanes only pick by symbol.
      wire [SYMS*DEC_W-1:0] fb_window;
      for (m = 0; m < SYMS; m = m + 1) begin : g_fb_entry
        localparam [4:0] NEWEST = 15 + m;
        wire [4:0] dec_pos = NEWEST - {1'b0, fb_idx};
        assign fb_window[m*DEC_W+:DEC_W] = src_dec[dec_pos*DEC_W+:DEC_W];
      end
      wire kept = (w >= WORDS - 2) && src_keep[w%2];
      assign word_write[w] = (is_ec && !src_freeze[`CEC_FREEZE_EC]) ||
          (is_ff && !src_freeze[`CEC_FREEZE_FF] && !kept) || (is_fb && !src_freeze[`CEC_FREEZE_FB]);

      if (w < EC_WORDS) begin : g_narrow
        localparam [3:0] TX_BASE = 5 - w;
        wire [LANES*TX_W-1:0] regr_next;

        // Echo tap 6c+w takes x(8(k-1)+s-6c-w) from the window.
        for (e = 0; e < LANES; e = e + 1) begin : g_lane
          wire [2:0] sym = lane_sym[e*3+:3];
          wire [3:0] tx_pos = {1'b0, sym} + TX_BASE;
          assign regr_next[e*TX_W+:TX_W] = is_ec ? src_tx[tx_pos*TX_W+:TX_W] :
              is_fb ? fb_window[sym*DEC_W+:DEC_W] : {TX_W{1'b0}};
        end

        assign regr_narrow[w*LANES*TX_W+:LANES*TX_W] = regr_next;
      end else begin : g_wide
        localparam [3:0] RX_BASE = 1 - (w - EC_WORDS);
        wire [LANES*RX_W-1:0] regr_next;

        // Equalizer tap 2c+w-6 takes r(8(k-1)+s-2c-w+6) from the window.
        for (e = 0; e < LANES; e = e + 1) begin : g_lane
          wire [2:0] sym = lane_sym[e*3+:3];
          wire [3:0] rx_pos = {1'b0, sym} + RX_BASE;
          wire [DEC_W-1:0] dec = fb_window[sym*DEC_W+:DEC_W];
          assign regr_next[e*RX_W+:RX_W] = is_ff ? src_rx[rx_pos*RX_W+:RX_W] :
              is_fb ? {{(RX_W - DEC_W) {dec[DEC_W-1]}}, dec} : {RX_W{1'b0}};
        end

        assign regr_wide[(w-EC_WORDS)*LANES*RX_W+:LANES*RX_W] = regr_next;
      end
    end
  endgenerate

  // Sideband pipeline
  reg [WORDS*COEF_W-1:0] words_pipe_reg[1:GRAD_STAGE];
  reg [WORDS*SHIFT_W-1:0] step_pipe_reg[1:GRAD_STAGE];
  reg [WORDS-1:0] negate_pipe_reg[1:GRAD_STAGE];
  reg [LEAK_W-1:0] leak_pipe_reg[1:GRAD_STAGE];
  reg [GRAD_STAGE-2:1] first_pipe_reg;

  // The accumulate select of the gradient sums, one copy per word
  reg [WORDS-1:0] first_word_reg;

  integer n;

  always @(posedge clk) begin
    words_pipe_reg[1]  <= src_words;
    step_pipe_reg[1]   <= word_step;
    negate_pipe_reg[1] <= word_negate;
    leak_pipe_reg[1]   <= leak_reg[src_phase];
    first_pipe_reg[1]  <= src_first || !job_valid;
    for (n = 2; n <= GRAD_STAGE; n = n + 1) begin
      words_pipe_reg[n]  <= words_pipe_reg[n-1];
      step_pipe_reg[n]   <= step_pipe_reg[n-1];
      negate_pipe_reg[n] <= negate_pipe_reg[n-1];
      leak_pipe_reg[n]   <= leak_pipe_reg[n-1];
    end
    for (n = 2; n < GRAD_STAGE - 1; n = n + 1) begin
      first_pipe_reg[n] <= first_pipe_reg[n-1];
    end
  end

  // Accumulate select copies, one per word, kept apart in synthesis as the
  // held-row copies are
  generate
    for (w = 0; w < WORDS; w = w + 1) begin : g_first_copy
      (* keep *)
      always @(posedge clk) begin
        first_word_reg[w] <= first_pipe_reg[GRAD_STAGE-2];
      end
    end
  endgenerate

  assign accumulate = ~first_word_reg;
  assign lane_err = lane_err_reg;

  // Update operands
  assign old_words = words_pipe_reg[GRAD_STAGE];
  assign update_step = step_pipe_reg[GRAD_STAGE];
  assign update_leak = leak_pipe_reg[GRAD_STAGE];
  assign update_negate = negate_pipe_reg[GRAD_STAGE];

  // Write-back fields of the pass, timed to the update by the exit line
  assign pass_last = job_valid && src_last;
  assign pass_extra = src_extra;
  assign pass_addr = src_addr;
  assign pass_write = word_write;
  assign pass_port = port_reg[src_phase];

endmodule
