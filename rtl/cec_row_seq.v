// Row sequencer
//
// We turn a slot descriptor into the stream of coefficient row reads. Row 0 goes
// out in the slot's first cycle straight from the descriptor, and the later rows
// come from registered counters, one row per cycle, or two rows in every four
// cycles at decimation code 0. The kind and feedback tap index of each word follow
// from running counts of the echo, equalizer and feedback taps already placed, so
// a row never needs a search.
`include "cec_defs.vh"

module cec_row_seq (
    input  wire                                  clk,
    input  wire                                  rst,
    input  wire                                  slot_valid,
    // Only the row layout fields of the descriptor are used here.
    // verilator lint_off UNUSEDSIGNAL
    input  wire [               `CEC_DESC_W-1:0] slot_desc,
    // verilator lint_on UNUSEDSIGNAL
    output wire                                  seq_valid,
    output wire                                  seq_first,
    output wire                                  seq_last,
    output wire                                  seq_phase,
    output wire [                `CEC_ROW_W-1:0] seq_row,
    output wire [          `CEC_POOL_ADDR_W-1:0] seq_addr,
    output reg  [`CEC_ROW_WORDS*`CEC_KIND_W-1:0] seq_kind,
    output reg  [          `CEC_ROW_WORDS*4-1:0] seq_fb_idx
);

  localparam FB_IDX_W = 4;
  localparam EC_WORDS = `CEC_EC_PER_ROW;
  localparam FF_WORDS = `CEC_FF_PER_ROW;
  localparam RANK_W = 4;

  // Descriptor fields
  wire desc_hist_only = slot_desc[`CEC_DESC_HIST_ONLY];
  wire [`CEC_ROW_W-1:0] desc_rows = slot_desc[`CEC_CFG_ROWS];
  wire [`CEC_NEC_W-1:0] desc_nec = slot_desc[`CEC_CFG_NEC];
  wire [`CEC_NFF_W-1:0] desc_nff = slot_desc[`CEC_CFG_NFF];
  wire [`CEC_NFB_W-1:0] desc_nfb = slot_desc[`CEC_CFG_NFB];
  wire [`CEC_POOL_ADDR_W-1:0] desc_base = slot_desc[`CEC_CFG_BASE];
  wire [`CEC_DECIM_W-1:0] desc_decim = slot_desc[`CEC_CFG_DECIM];
  wire desc_phase = slot_desc[`CEC_DESC_PHASE];

  // Registered slot state
  reg busy_reg;
  reg busy_next;
  reg paired_reg;
  reg [1:0] tick_reg;
  reg phase_reg;
  reg [`CEC_ROW_W-1:0] rows_reg;
  reg [`CEC_NFB_W-1:0] nfb_reg;
  reg [`CEC_ROW_W-1:0] row_reg;
  reg [`CEC_ROW_W-1:0] row_next;
  reg [`CEC_POOL_ADDR_W-1:0] addr_reg;
  reg [`CEC_POOL_ADDR_W-1:0] addr_next;
  reg [`CEC_NEC_W-1:0] ec_left_reg;
  reg [`CEC_NEC_W-1:0] ec_left_next;
  reg [`CEC_NFF_W-1:0] ff_left_reg;
  reg [`CEC_NFF_W-1:0] ff_left_next;
  reg [`CEC_NFB_W-1:0] fb_count_reg;
  reg [`CEC_NFB_W-1:0] fb_count_next;

  // Current row, from the descriptor at slot start
  // Every slot_valid ends the previous row stream, including a history-only job's, so a
  // scheduler that cuts a slot short can never leave two streams interleaved.
  wire start = slot_valid && !desc_hist_only && (desc_rows != 0);
  wire issue = start || (busy_reg && !slot_valid && !(paired_reg && tick_reg[1]));

  wire [`CEC_ROW_W-1:0] cur_row = slot_valid ? {`CEC_ROW_W{1'b0}} : row_reg;
  wire [`CEC_ROW_W-1:0] cur_rows = slot_valid ? desc_rows : rows_reg;
  wire [`CEC_POOL_ADDR_W-1:0] cur_addr = slot_valid ? desc_base : addr_reg;
  wire [`CEC_NEC_W-1:0] cur_ec_left = slot_valid ? desc_nec : ec_left_reg;
  wire [`CEC_NFF_W-1:0] cur_ff_left = slot_valid ? desc_nff : ff_left_reg;
  wire [`CEC_NFB_W-1:0] cur_fb_count = slot_valid ? {`CEC_NFB_W{1'b0}} : fb_count_reg;
  wire [`CEC_NFB_W-1:0] cur_nfb = slot_valid ? desc_nfb : nfb_reg;
  wire cur_last = (cur_row == cur_rows - 1'b1);

  // Taps of each filter in this row
  wire [RANK_W-1:0] ec_here = (cur_ec_left > EC_WORDS) ? EC_WORDS : cur_ec_left[RANK_W-1:0];
  wire [RANK_W-1:0] ff_here = (cur_ff_left > FF_WORDS) ? FF_WORDS : cur_ff_left[RANK_W-1:0];
  wire [RANK_W-1:0] ec_free = EC_WORDS - ec_here;
  wire [RANK_W-1:0] free_words = ec_free + (FF_WORDS - ff_here);
  wire [`CEC_NFB_W-1:0] fb_room = cur_nfb - cur_fb_count;
  wire [`CEC_NFB_W-1:0] fb_placed = ({1'b0, free_words} < fb_room) ? {1'b0, free_words} : fb_room;

  // Word kinds and feedback indices
  // A free word's rank counts the free words before it in this row, and the free words
  // of one row are always a tail of words 0-5 followed by a tail of words 6-7.
  reg [RANK_W-1:0] rank;
  reg [FB_IDX_W-1:0] fb_index;
  reg word_ec;
  reg word_ff;
  integer word;

  always @(*) begin
    seq_kind   = {`CEC_ROW_WORDS * `CEC_KIND_W{1'b0}};
    seq_fb_idx = {`CEC_ROW_WORDS * FB_IDX_W{1'b0}};
    for (word = 0; word < `CEC_ROW_WORDS; word = word + 1) begin
      if (word < EC_WORDS) begin
        word_ec = (word < ec_here);
        word_ff = 1'b0;
        rank    = word[RANK_W-1:0] - ec_here;
      end else begin
        word_ec = 1'b0;
        word_ff = ((word - EC_WORDS) < ff_here);
        rank    = ec_free + ((word == EC_WORDS + 1 && ff_here == 0) ? 1 : 0);
      end
      fb_index = cur_fb_count[FB_IDX_W-1:0] + rank;

      if (word_ec) begin
        seq_kind[word*`CEC_KIND_W+:`CEC_KIND_W] = `CEC_KIND_EC;
      end else if (word_ff) begin
        seq_kind[word*`CEC_KIND_W+:`CEC_KIND_W] = `CEC_KIND_FF;
      end else if ({1'b0, rank} < fb_room) begin
        seq_kind[word*`CEC_KIND_W+:`CEC_KIND_W] = `CEC_KIND_FB;
        seq_fb_idx[word*FB_IDX_W+:FB_IDX_W]     = fb_index;
      end
    end
  end

  // Next row
  always @(*) begin
    busy_next     = busy_reg;
    row_next      = row_reg;
    addr_next     = addr_reg;
    ec_left_next  = ec_left_reg;
    ff_left_next  = ff_left_reg;
    fb_count_next = fb_count_reg;
    if (slot_valid) begin
      busy_next = 1'b0;
    end
    if (issue) begin
      busy_next     = !cur_last;
      row_next      = cur_row + 1'b1;
      addr_next     = cur_addr + `CEC_ROW_WORDS;
      ec_left_next  = cur_ec_left - {{`CEC_NEC_W - RANK_W{1'b0}}, ec_here};
      ff_left_next  = cur_ff_left - {{`CEC_NFF_W - RANK_W{1'b0}}, ff_here};
      fb_count_next = cur_fb_count + fb_placed;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      busy_reg   <= 1'b0;
      paired_reg <= 1'b0;
      tick_reg   <= 2'd0;
    end else begin
      busy_reg <= busy_next;
      tick_reg <= tick_reg + 1'b1;
      if (slot_valid) begin
        paired_reg <= (desc_decim == 0);
        tick_reg   <= 2'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      phase_reg    <= 1'b0;
      rows_reg     <= {`CEC_ROW_W{1'b0}};
      nfb_reg      <= {`CEC_NFB_W{1'b0}};
      row_reg      <= {`CEC_ROW_W{1'b0}};
      addr_reg     <= {`CEC_POOL_ADDR_W{1'b0}};
      ec_left_reg  <= {`CEC_NEC_W{1'b0}};
      ff_left_reg  <= {`CEC_NFF_W{1'b0}};
      fb_count_reg <= {`CEC_NFB_W{1'b0}};
    end else begin
      row_reg      <= row_next;
      addr_reg     <= addr_next;
      ec_left_reg  <= ec_left_next;
      ff_left_reg  <= ff_left_next;
      fb_count_reg <= fb_count_next;
      if (slot_valid) begin
        phase_reg <= desc_phase;
        rows_reg  <= desc_rows;
        nfb_reg   <= desc_nfb;
      end
    end
  end

  assign seq_valid = issue;
  assign seq_first = start;
  assign seq_last  = issue && cur_last;
  assign seq_phase = slot_valid ? desc_phase : phase_reg;
  assign seq_row   = cur_row;
  assign seq_addr  = cur_addr;

endmodule
