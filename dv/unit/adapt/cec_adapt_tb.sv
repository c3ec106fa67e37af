// Unit testbench for the adaptation unit

`include "cec_defs.vh"

module cec_adapt_tb;
  import cec_model_pkg::*;

  localparam int WORDS = `CEC_ROW_WORDS;
  localparam int SYMS = `CEC_SYMS;
  localparam int COEF_W = `CEC_COEF_W;
  localparam int ERR_W = `CEC_GERR_W;
  localparam int DEC_W = `CEC_DEC_W;
  localparam int TX_W = `CEC_TX_W;
  localparam int RX_W = `CEC_RX_W;
  localparam int KIND_W = `CEC_KIND_W;
  localparam int GROUP_W = `CEC_FBS_DEC_GROUP_W;
  localparam int ROWS_MAX = `CEC_ROWS_MAX;
  localparam int WB_AFTER_BUS = `CEC_WB_DELAY - `CEC_ROW_LAT;
  localparam int HORIZON = 60000;
  localparam int WATCHDOG = HORIZON + 1000;

  // DUT
  logic clk = 1'b0;
  logic rst;
  logic slot_valid;
  logic [`CEC_DESC_W-1:0] slot_desc;
  logic row_valid;
  logic row_first;
  logic row_last;
  logic row_phase;
  logic [`CEC_ROW_W-1:0] row_index;
  logic [`CEC_POOL_ADDR_W-1:0] row_addr;
  logic [WORDS*KIND_W-1:0] row_kind;
  logic [WORDS*4-1:0] row_fb_idx;
  logic [WORDS*COEF_W-1:0] row_words;
  logic [`CEC_TX_WIN*TX_W-1:0] win_tx_grad;
  logic [`CEC_RX_WIN*RX_W-1:0] win_rx_grad;
  logic fbs_valid;
  logic fbs_phase;
  logic [`CEC_FBS_W-1:0] fbs_data;
  wire wb_valid;
  wire [`CEC_POOL_ADDR_W-1:0] wb_addr;
  wire [WORDS*COEF_W-1:0] wb_words;
  wire [WORDS-1:0] wb_mask;
  wire sat_valid;
  wire [`CEC_PORT_W-1:0] sat_port;

  cec_adapt dut (
      .clk        (clk),
      .rst        (rst),
      .slot_valid (slot_valid),
      .slot_desc  (slot_desc),
      .row_valid  (row_valid),
      .row_first  (row_first),
      .row_last   (row_last),
      .row_phase  (row_phase),
      .row_index  (row_index),
      .row_addr   (row_addr),
      .row_kind   (row_kind),
      .row_fb_idx (row_fb_idx),
      .row_words  (row_words),
      .win_tx_grad(win_tx_grad),
      .win_rx_grad(win_rx_grad),
      .fbs_valid  (fbs_valid),
      .fbs_phase  (fbs_phase),
      .fbs_data   (fbs_data),
      .wb_valid   (wb_valid),
      .wb_addr    (wb_addr),
      .wb_words   (wb_words),
      .wb_mask    (wb_mask),
      .sat_valid  (sat_valid),
      .sat_port   (sat_port)
  );

  always #5 clk = ~clk;

  // Plan of every cycle's inputs and expected write-back
  typedef struct {
    bit rst;
    bit slot_valid;
    bit [`CEC_DESC_W-1:0] desc;
    bit fbs_valid;
    bit fbs_phase;
    bit [`CEC_FBS_W-1:0] fbs_data;
    bit row_valid;
    bit row_first;
    bit row_last;
    bit row_phase;
    bit [`CEC_ROW_W-1:0] row_index;
    bit [`CEC_POOL_ADDR_W-1:0] row_addr;
    bit [WORDS*KIND_W-1:0] row_kind;
    bit [WORDS*4-1:0] row_fb_idx;
    bit [WORDS*COEF_W-1:0] row_words;
    bit [`CEC_TX_WIN*TX_W-1:0] win_tx;
    bit [`CEC_RX_WIN*RX_W-1:0] win_rx;
  } drive_t;

  typedef struct {
    bit valid;
    bit [`CEC_POOL_ADDR_W-1:0] addr;
    bit [WORDS*COEF_W-1:0] words;
    bit [WORDS-1:0] mask;
    bit sat;
    bit [`CEC_PORT_W-1:0] port;
    int row_bus;
    int decim;
    bit leaky;
  } expect_t;

  drive_t plan[HORIZON];
  expect_t expected[HORIZON];

  // Coverage of the generated traffic
  int rows_by_decim[4];
  int slots_by_decim[4];
  int hist_jobs;
  int no_grad_fill;
  int no_grad_first;
  int no_grad_marks;
  int frozen_words;
  int held_words;
  int held_pre_words;
  int pad_words;
  int sat_rows;
  int leak_rows;
  int tight_after_paired;
  int tight_into_paired;
  int tight_after_lone;
  int flushed_rows;
  int resets;
  int fb_words_history;

  // Per-slot symbol sequences, indexed by symbol number
  int tx_seq[longint];
  int rx_seq[longint];
  int dec_seq[longint];

  function automatic int rand_signed(int width);
    int value;
    value = int'($urandom() & ((1 << width) - 1));
    if (value >= (1 << (width - 1))) value -= (1 << width);
    return value;
  endfunction

  // Random values with extra weight on the ends of the range
  function automatic int rand_edgy(int width);
    int pick;
    pick = $urandom_range(0, 9);
    if (pick == 0) return (1 << (width - 1)) - 1 - $urandom_range(0, 3);
    if (pick == 1) return -(1 << (width - 1)) + $urandom_range(0, 3);
    return rand_signed(width);
  endfunction


  // Equalizer words that HOLD keeps in a data-mode block (Datapath, Equalizer reference tap)
  function automatic bit held_tap(input logic [`CEC_DESC_W-1:0] desc, input int index);
    int ref_tap;
    if (!desc[`CEC_CFG_HOLD] || desc[`CEC_CFG_MODE] != `CEC_MODE_DATA) return 1'b0;
    ref_tap = int'(desc[`CEC_CFG_REF]);
    return index == ref_tap || (desc[`CEC_CFG_PLL_ON] && index < ref_tap);
  endfunction

  function automatic int rand_step();
    if ($urandom_range(0, 3) == 0) return $urandom_range(0, 4);
    return $urandom_range(0, 31);
  endfunction

  function automatic int min_int(int a, int b);
    return (a < b) ? a : b;
  endfunction

  // Row read cycle relative to the slot start
  function automatic int read_cycle(int row, int decim);
    if (decim == 0) return 4 * (row / 2) + (row % 2);
    return row;
  endfunction

  function automatic int slot_length(int rows, int decim);
    int len;
    len = (decim == 0) ? 2 * rows : rows;
    if (len < `CEC_SLOT_LEN_MIN) len = `CEC_SLOT_LEN_MIN;
    if (len % 2) len++;
    return len;
  endfunction

  // One normal slot: drive its descriptor, feedback state and rows, and
  // compute every write-back from the model
  task automatic plan_slot(int t0, int phase, int decim, int rows, output int length);
    bit [`CEC_DESC_W-1:0] desc;
    bit [`CEC_FBS_W-1:0] fbs;
    longint k;
    longint n_prev;
    int fill;
    int cfg_first;
    int marks;
    int no_grad;
    int freeze;
    int leak;
    int gear;
    int port;
    int base;
    int step_start[3];
    int step_final[3];
    int step_used[3];
    int err[SYMS];
    int decim_span;

    length = slot_length(rows, decim);
    decim_span = 1 << decim;
    desc = {$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()};

    // Block number, fill and the no-gradient causes
    case ($urandom_range(
        0, 7
    ))
      0: k = 0;
      1, 2: k = $urandom_range(1, 4);
      default: k = $urandom_range(5, 200000);
    endcase
    fill = (k > `CEC_FILL_MAX) ? `CEC_FILL_MAX : int'(k);
    cfg_first = ($urandom_range(0, 9) == 0);
    marks = ($urandom_range(0, 7) == 0) ? $urandom_range(1, 7) : 0;
    no_grad = (fill == 0) || cfg_first || (marks != 0);
    if (fill == 0) no_grad_fill++;
    if (cfg_first) no_grad_first++;
    if (marks != 0) no_grad_marks++;

    freeze = ($urandom_range(0, 1) == 0) ? 0 : $urandom_range(1, 7);
    leak   = ($urandom_range(0, 1) == 0) ? 0 : $urandom_range(1, 31);
    gear   = $urandom_range(0, 31);
    port   = $urandom_range(0, `CEC_NUM_PORTS - 1);
    base   = 16 * $urandom_range(0, (`CEC_POOL_WORDS - 16 * ((rows + 1) / 2)) / 16);
    for (int f = 0; f < 3; f++) begin
      step_start[f] = rand_step();
      step_final[f] = rand_step();
      if (step_start[f] > step_final[f] && $urandom_range(0, 3) != 0) begin
        int swap;
        swap = step_start[f];
        step_start[f] = step_final[f];
        step_final[f] = swap;
      end
      step_used[f] = min_int(step_final[f], step_start[f] + gear);
    end
    step_used[0] = step_used[0] + int'(desc[`CEC_CFG_PAM]) + 1;

    desc[`CEC_CFG_DECIM] = decim[1:0];
    desc[`CEC_CFG_FREEZE] = freeze[2:0];
    desc[`CEC_CFG_LEAK] = leak[4:0];
    desc[`CEC_CFG_EC_START] = step_start[0][4:0];
    desc[`CEC_CFG_EC_FINAL] = step_final[0][4:0];
    desc[`CEC_CFG_FF_START] = step_start[1][4:0];
    desc[`CEC_CFG_FF_FINAL] = step_final[1][4:0];
    desc[`CEC_CFG_FB_START] = step_start[2][4:0];
    desc[`CEC_CFG_FB_FINAL] = step_final[2][4:0];
    desc[`CEC_CFG_ROWS] = rows[5:0];
    desc[`CEC_CFG_LEN] = length[6:0];
    desc[`CEC_CFG_BASE] = base[12:0];
    desc[`CEC_DESC_PORT] = port[5:0];
    desc[`CEC_DESC_PHASE] = phase[0];
    desc[`CEC_DESC_HIST_ONLY] = 1'b0;
    desc[`CEC_DESC_CFG_FIRST] = cfg_first[0];
    desc[`CEC_DESC_FILL] = fill[5:0];
    desc[`CEC_DESC_SEQ] = k[3:0];
    desc[`CEC_DESC_MOD3] = 2'(k % 3);
    desc[`CEC_DESC_GEAR_OFS] = gear[4:0];

    // Reference tap, often inside the region so that held words come up
    if ($urandom_range(0, 1) == 0) desc[`CEC_CFG_REF] = 6'($urandom_range(0, 2 * rows - 1));
    if ($urandom_range(0, 1) == 0) desc[`CEC_CFG_MODE] = `CEC_MODE_DATA;
    desc[`CEC_CFG_HOLD] = $urandom_range(0, 1);

    // Symbol sequences: levels and samples from before the enable are zero
    n_prev = 8 * (k - 1);
    tx_seq.delete();
    rx_seq.delete();
    dec_seq.delete();
    for (longint n = n_prev - 6 * ROWS_MAX - 8; n < n_prev + SYMS; n++) begin
      tx_seq[n] = (n < 0) ? 0 : rand_signed(TX_W);
      rx_seq[n] = (n < 0) ? 0 : rand_edgy(RX_W);
    end
    for (longint n = n_prev - 2 * SYMS; n < n_prev + SYMS; n++) begin
      dec_seq[n] = (n < 0) ? 0 : rand_signed(DEC_W);
    end

    // Feedback-state word: groups of blocks before the enable hold stale values
    fbs = '0;
    for (int back = 1; back <= 3; back++) begin
      longint block;
      int group;
      block = k - back;
      group = int'(((block % 3) + 3) % 3);
      for (int s = 0; s < SYMS; s++) begin
        int value;
        value = (block >= 0) ? dec_seq[8*block+s] : rand_signed(DEC_W);
        fbs[group*GROUP_W+s*DEC_W+:DEC_W] = value[DEC_W-1:0];
      end
    end
    for (int s = 0; s < SYMS; s++) begin
      err[s] = rand_edgy(ERR_W);
      fbs[`CEC_FBS_DEC_GROUP_W*3+s*ERR_W+:ERR_W] = err[s][ERR_W-1:0];
    end
    fbs[`CEC_FBS_DROPPED] = marks[0];
    fbs[`CEC_FBS_CLIPPED] = marks[1];
    fbs[`CEC_FBS_FAREND] = marks[2];

    plan[t0].slot_valid = 1'b1;
    plan[t0].desc = desc;
    plan[t0+2].fbs_valid = 1'b1;
    plan[t0+2].fbs_phase = phase[0];
    plan[t0+2].fbs_data = fbs;
    slots_by_decim[decim]++;

    // Rows
    for (int c = 0; c < rows; c++) begin
      int bus;
      int wb;
      bit [WORDS*KIND_W-1:0] kinds;
      bit [WORDS*4-1:0] fb_idx;
      bit [WORDS*COEF_W-1:0] words;
      bit [`CEC_TX_WIN*TX_W-1:0] win_tx;
      bit [`CEC_RX_WIN*RX_W-1:0] win_rx;
      expect_t exp;

      bus = t0 + read_cycle(c, decim) + `CEC_ROW_LAT;
      wb  = bus + WB_AFTER_BUS;
      if (plan[bus].row_valid) $fatal(1, "plan: two rows on the bus in cycle %0d", bus);

      for (int m = 0; m < `CEC_TX_WIN; m++) begin
        int x;
        x = tx_seq[n_prev-6*c-5+m];
        win_tx[m*TX_W+:TX_W] = x[TX_W-1:0];
      end
      for (int m = 0; m < `CEC_RX_WIN; m++) begin
        int r;
        r = rx_seq[n_prev-2*c-1+m];
        win_rx[m*RX_W+:RX_W] = r[RX_W-1:0];
      end

      fb_idx = $urandom();
      exp.valid = 1'b1;
      exp.addr = 13'(base + 8 * c);
      exp.mask = '0;
      exp.sat = 1'b0;
      exp.port = port[5:0];
      exp.row_bus = bus;
      exp.decim = decim;
      exp.leaky = (leak != 0);
      exp.words = '0;

      for (int w = 0; w < WORDS; w++) begin
        int kind;
        int word;
        int pick;
        int filter;
        int idx;
        longint grad;
        int sat;
        int next_word;

        pick = $urandom_range(0, 9);
        if (w < `CEC_EC_PER_ROW)
          kind = (pick < 6) ? `CEC_KIND_EC : (pick < 8) ? `CEC_KIND_FB : `CEC_KIND_PAD;
        else kind = (pick < 6) ? `CEC_KIND_FF : (pick < 8) ? `CEC_KIND_FB : `CEC_KIND_PAD;
        kinds[w*KIND_W+:KIND_W] = kind[KIND_W-1:0];
        word = rand_edgy(COEF_W);
        words[w*COEF_W+:COEF_W] = word[COEF_W-1:0];
        idx = int'(fb_idx[w*4+:4]);

        // Gradient sum from the datapath formula over the kept symbols
        grad = 0;
        for (int s = 0; s < SYMS; s += decim_span) begin
          longint v;
          case (kind)
            `CEC_KIND_EC: v = tx_seq[n_prev+s-(6*c+w)];
            `CEC_KIND_FF: v = rx_seq[n_prev+s-(2*c+w-`CEC_EC_PER_ROW)];
            `CEC_KIND_FB: v = dec_seq[n_prev+s-(idx+1)];
            default: v = 0;
          endcase
          grad += longint'(err[s]) * v;
        end

        case (kind)
          `CEC_KIND_EC: filter = 0;
          `CEC_KIND_FF: filter = 1;
          `CEC_KIND_FB: filter = 2;
          default: filter = -1;
        endcase

        if (filter < 0) begin
          pad_words++;
        end else if (freeze[filter]) begin
          frozen_words++;
        end else if (filter == 1 && held_tap(desc, 2 * c + w - `CEC_EC_PER_ROW)) begin
          held_words++;
          if (2 * c + w - `CEC_EC_PER_ROW < int'(desc[`CEC_CFG_REF])) held_pre_words++;
        end else begin
          next_word = cec_model_lms_word(word, grad, step_used[filter], leak,
                                         (filter == 1) ? -1 : 1, no_grad, sat);
          exp.mask[w] = 1'b1;
          exp.words[w*COEF_W+:COEF_W] = next_word[COEF_W-1:0];
          if (sat != 0) exp.sat = 1'b1;
          if (filter == 2 && fill < 3 && !no_grad) fb_words_history++;
        end
      end

      plan[bus].row_valid = 1'b1;
      plan[bus].row_first = (c == 0);
      plan[bus].row_last = (c == rows - 1);
      plan[bus].row_phase = phase[0];
      plan[bus].row_index = c[5:0];
      plan[bus].row_addr = exp.addr;
      plan[bus].row_kind = kinds;
      plan[bus].row_fb_idx = fb_idx;
      plan[bus].row_words = words;
      plan[bus].win_tx = win_tx;
      plan[bus].win_rx = win_rx;

      expected[wb] = exp;
    end
  endtask

  // Random slot stream: back-to-back slots of alternating phases, history-only
  // jobs, forced gaps and one reset in mid-traffic
  task automatic build_plan();
    int t;
    int phase;
    int last_decim;
    int last_rows;
    int last_length;
    int reset_at;

    foreach (plan[i]) begin
      plan[i] = '{default: '0};
      expected[i] = '{default: '0};
    end
    t = 8;
    phase = $urandom_range(0, 1);
    last_decim = -1;
    last_rows = 0;
    last_length = 0;
    reset_at = $urandom_range(HORIZON / 3, 2 * HORIZON / 3);

    while (t < HORIZON - 200) begin
      int pick;
      int decim;
      int rows;
      int length;

      // Reset while the previous slot's rows are in flight. Rows still to
      // come after the reset are withdrawn, and a row whose pipeline sees the
      // reset is flushed without a write-back.
      if (reset_at >= 0 && t >= reset_at && last_length > 0) begin
        int start;
        start = t - last_length + 3 + $urandom_range(0, last_length + 8);
        for (int i = start; i < start + 3; i++) plan[i].rst = 1'b1;
        for (int i = start + 3; i < start + 3 + 2 * ROWS_MAX; i++) plan[i].row_valid = 1'b0;
        for (int i = start; i < start + 3 + 2 * ROWS_MAX + WB_AFTER_BUS; i++) begin
          if (expected[i].valid && i > start && expected[i].row_bus < start + 3) begin
            expected[i].valid = 1'b0;
            flushed_rows++;
          end
          if (expected[i].valid && expected[i].row_bus >= start + 3) expected[i].valid = 1'b0;
        end
        resets++;
        t = start + 4 - (start % 2) + 2 * $urandom_range(0, 2);
        reset_at = -1;
        last_length = 0;
        continue;
      end

      pick = $urandom_range(0, 99);
      if (pick < 6) begin
        bit [`CEC_DESC_W-1:0] desc;
        desc = {$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()};
        desc[`CEC_DESC_HIST_ONLY] = 1'b1;
        plan[t].slot_valid = 1'b1;
        plan[t].desc = desc;
        hist_jobs++;
        t += `CEC_HIST_JOB_LEN;
        continue;
      end
      if (pick < 10) begin
        t += `CEC_GAP_LEN;
        continue;
      end

      decim = $urandom_range(0, 3);
      case ($urandom_range(
          0, 9
      ))
        0: rows = $urandom_range(17, ROWS_MAX);
        1, 2: rows = 8 + 2 * $urandom_range(0, 4);
        default: rows = $urandom_range(1, 16);
      endcase

      // Slots whose length is exactly their read span, back to back
      if (last_decim == 0 && last_length == 2 * last_rows) tight_after_paired++;
      if (decim == 0 && last_decim > 0 && last_length == last_rows) tight_into_paired++;
      if (last_decim == 0 && last_rows % 2 == 1 && last_length == 2 * last_rows) tight_after_lone++;

      plan_slot(t, phase, decim, rows, length);
      phase ^= 1;
      t += length;
      last_decim  = decim;
      last_rows   = rows;
      last_length = length;
    end
  endtask

  // Drive, check and count
  int passed;
  int failed;
  int cycle_count;

  task automatic fail(string what, int cycle);
    failed++;
    if (failed <= 20) $display("FAIL cycle %0d: %s", cycle, what);
  endtask

  task automatic check_cycle(int n);
    expect_t exp;
    exp = expected[n];
    if (plan[n].rst) return;
    if (!exp.valid) begin
      if (wb_valid) fail("write-back without a row due", n);
      if (sat_valid) fail("saturation event without a row due", n);
      return;
    end
    if (!wb_valid) begin
      fail($sformatf("no write-back for the row on the bus at %0d", exp.row_bus), n);
      return;
    end
    passed++;
    rows_by_decim[exp.decim]++;
    if (exp.sat) sat_rows++;
    if (exp.leaky) leak_rows++;
    if (wb_addr !== exp.addr) fail($sformatf("address %0d, expected %0d", wb_addr, exp.addr), n);
    else passed++;
    if (wb_mask !== exp.mask) fail($sformatf("mask %b, expected %b", wb_mask, exp.mask), n);
    else passed++;
    if (sat_valid !== exp.sat || (exp.sat && sat_port !== exp.port))
      fail($sformatf(
           "saturation %0d port %0d, expected %0d port %0d", sat_valid, sat_port, exp.sat, exp.port
           ), n);
    else passed++;
    for (int w = 0; w < WORDS; w++) begin
      if (!exp.mask[w]) continue;
      if (wb_words[w*COEF_W+:COEF_W] !== exp.words[w*COEF_W+:COEF_W])
        fail($sformatf(
             "word %0d of row at %0d: %06x, expected %06x",
             w,
             exp.row_bus,
             wb_words[w*COEF_W+:COEF_W],
             exp.words[w*COEF_W+:COEF_W]
             ), n);
      else passed++;
    end
  endtask

  // Idle bus fields carry noise, which the unit must ignore
  function automatic bit [319:0] noise();
    bit [319:0] value;
    for (int i = 0; i < 10; i++) value[i*32+:32] = $urandom();
    return value;
  endfunction

  task automatic apply_cycle(int n);
    drive_t d;
    d = plan[n];
    if (!d.fbs_valid) d.fbs_data = noise();
    if (!d.row_valid) begin
      d.row_phase = $urandom_range(0, 1);
      d.row_index = $urandom();
      d.row_addr = $urandom();
      d.row_kind = $urandom();
      d.row_fb_idx = $urandom();
      d.row_words = noise();
      d.win_tx = noise();
      d.win_rx = noise();
    end

    rst <= d.rst;
    slot_valid <= d.slot_valid;
    if (d.slot_valid) slot_desc <= d.desc;
    fbs_valid <= d.fbs_valid;
    fbs_phase <= d.fbs_phase;
    fbs_data <= d.fbs_data;
    row_valid <= d.row_valid;
    row_first <= d.row_first;
    row_last <= d.row_last;
    row_phase <= d.row_phase;
    row_index <= d.row_index;
    row_addr <= d.row_addr;
    row_kind <= d.row_kind;
    row_fb_idx <= d.row_fb_idx;
    row_words <= d.row_words;
    win_tx_grad <= d.win_tx;
    win_rx_grad <= d.win_rx;
  endtask

  // Cycle watchdog
  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > WATCHDOG) $fatal(1, "watchdog: run passed %0d cycles", WATCHDOG);
  end

  task automatic require_cover(string what, int hits);
    if (hits == 0) begin
      failed++;
      $display("FAIL coverage: no %s", what);
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle_count = 0;
    passed = 0;
    failed = 0;
    $display("cec_adapt_tb: seed %0d", seed);

    build_plan();

    rst <= 1'b1;
    slot_valid <= 1'b0;
    slot_desc <= '0;
    row_valid <= 1'b0;
    fbs_valid <= 1'b0;
    repeat (4) @(negedge clk);

    for (int n = 0; n < HORIZON; n++) begin
      @(negedge clk);
      check_cycle(n);
      apply_cycle(n);
    end

    $display("rows by decimation code: %0d %0d %0d %0d (slots %0d %0d %0d %0d)", rows_by_decim[0],
             rows_by_decim[1], rows_by_decim[2], rows_by_decim[3], slots_by_decim[0],
             slots_by_decim[1], slots_by_decim[2], slots_by_decim[3]);
    $display("history-only jobs %0d, no gradient by fill %0d, first %0d, marks %0d", hist_jobs,
             no_grad_fill, no_grad_first, no_grad_marks);
    $display("frozen words %0d, padding words %0d, saturated rows %0d, leaky rows %0d",
             frozen_words, pad_words, sat_rows, leak_rows);
    $display("held equalizer words %0d, of them before the reference %0d", held_words,
             held_pre_words);
    $display("tight slot joins: after paired %0d, after a lone row %0d, into paired %0d",
             tight_after_paired, tight_after_lone, tight_into_paired);
    $display("feedback words with fewer than three blocks of history %0d", fb_words_history);
    $display("resets %0d, rows flushed by reset %0d", resets, flushed_rows);

    require_cover("decimation code 0 rows", rows_by_decim[0]);
    require_cover("decimation code 1 rows", rows_by_decim[1]);
    require_cover("decimation code 2 rows", rows_by_decim[2]);
    require_cover("decimation code 3 rows", rows_by_decim[3]);
    require_cover("history-only job", hist_jobs);
    require_cover("block 0 slot", no_grad_fill);
    require_cover("first slot under a configuration", no_grad_first);
    require_cover("marked previous block", no_grad_marks);
    require_cover("frozen word", frozen_words);
    require_cover("held reference word", held_words - held_pre_words);
    require_cover("held word before the reference", held_pre_words);
    require_cover("padding word", pad_words);
    require_cover("saturated row", sat_rows);
    require_cover("leaky row", leak_rows);
    require_cover("tight join after a paired slot", tight_after_paired);
    require_cover("tight join into a paired slot", tight_into_paired);
    require_cover("tight join after a lone paired-mode row", tight_after_lone);
    require_cover("feedback word with fewer than three blocks of history", fb_words_history);
    require_cover("reset in mid-traffic", resets);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "cec_adapt_tb: %0d checks failed", failed);
    $finish;
  end

endmodule
