// Unit testbench of the row sequencer and the coefficient store
`include "cec_defs.vh"

module cec_coef_store_tb;

  localparam int POOL = `CEC_POOL_WORDS;
  localparam int ROW_WORDS = `CEC_ROW_WORDS;
  localparam int WORD_W = `CEC_COEF_W;
  localparam int ROWS_MAX = `CEC_ROWS_MAX;
  localparam int NEC_MAX = int'(`CEC_NEC_MAX);
  localparam int NFF_MAX = int'(`CEC_NFF_MAX);
  localparam int WB_DELAY = `CEC_WB_DELAY;
  localparam int ROW_LAT = `CEC_ROW_LAT;
  localparam int CLEAR_CYCLES = `CEC_BANK_DEPTH;
  localparam int POOL_WAIT_MAX = 600;  // Interface, APB4: pool access under full load
  localparam int POOL_WAIT_MIN = 3;  // bank access a cycle after the request, answer two later
  localparam int GAP_WAIT = 512;  // Datapath, Coefficient banks: wait before a gap request
  localparam int RING = 128;
  localparam int WATCHDOG = 400_000;
  localparam int NORMAL_SLOTS = 4000;
  localparam int LOADED_GAPS = 4;
  localparam int RESET_SLOTS = 300;

  // Clock and reset
  logic clk = 1'b0;
  logic rst = 1'b1;

  always #5 clk = !clk;

  // Unit signals
  logic                        slot_valid;
  logic [     `CEC_DESC_W-1:0] slot_desc;
  logic                        seq_valid;
  logic                        seq_first;
  logic                        seq_last;
  logic                        seq_phase;
  logic [      `CEC_ROW_W-1:0] seq_row;
  logic [`CEC_POOL_ADDR_W-1:0] seq_addr;
  logic [     ROW_WORDS*2-1:0] seq_kind;
  logic [     ROW_WORDS*4-1:0] seq_fb_idx;
  logic                        wb_valid;
  logic [`CEC_POOL_ADDR_W-1:0] wb_addr;
  logic [ROW_WORDS*WORD_W-1:0] wb_words;
  logic [       ROW_WORDS-1:0] wb_mask;
  logic                        pool_req_valid;
  logic                        pool_req_write;
  logic [`CEC_POOL_ADDR_W-1:0] pool_req_addr;
  logic [          WORD_W-1:0] pool_req_wdata;
  logic                        gap_ack;
  logic                        row_valid;
  logic                        row_first;
  logic                        row_last;
  logic                        row_phase;
  logic [      `CEC_ROW_W-1:0] row_index;
  logic [`CEC_POOL_ADDR_W-1:0] row_addr;
  logic [     ROW_WORDS*2-1:0] row_kind;
  logic [     ROW_WORDS*4-1:0] row_fb_idx;
  logic [ROW_WORDS*WORD_W-1:0] row_words;
  logic                        pool_resp_valid;
  logic [          WORD_W-1:0] pool_resp_rdata;
  logic                        gap_req;
  logic                        clear_done;

  cec_row_seq u_seq (
      .clk       (clk),
      .rst       (rst),
      .slot_valid(slot_valid),
      .slot_desc (slot_desc),
      .seq_valid (seq_valid),
      .seq_first (seq_first),
      .seq_last  (seq_last),
      .seq_phase (seq_phase),
      .seq_row   (seq_row),
      .seq_addr  (seq_addr),
      .seq_kind  (seq_kind),
      .seq_fb_idx(seq_fb_idx)
  );

  cec_coef_store u_store (
      .clk            (clk),
      .rst            (rst),
      .seq_valid      (seq_valid),
      .seq_first      (seq_first),
      .seq_last       (seq_last),
      .seq_phase      (seq_phase),
      .seq_row        (seq_row),
      .seq_addr       (seq_addr),
      .seq_kind       (seq_kind),
      .seq_fb_idx     (seq_fb_idx),
      .wb_valid       (wb_valid),
      .wb_addr        (wb_addr),
      .wb_words       (wb_words),
      .wb_mask        (wb_mask),
      .pool_req_valid (pool_req_valid),
      .pool_req_write (pool_req_write),
      .pool_req_addr  (pool_req_addr),
      .pool_req_wdata (pool_req_wdata),
      .gap_ack        (gap_ack),
      .row_valid      (row_valid),
      .row_first      (row_first),
      .row_last       (row_last),
      .row_phase      (row_phase),
      .row_index      (row_index),
      .row_addr       (row_addr),
      .row_kind       (row_kind),
      .row_fb_idx     (row_fb_idx),
      .row_words      (row_words),
      .pool_resp_valid(pool_resp_valid),
      .pool_resp_rdata(pool_resp_rdata),
      .gap_req        (gap_req),
      .clear_done     (clear_done)
  );

  // Random numbers
  // A local xorshift keeps every run identical for a given seed on any simulator.
  int unsigned rng_state = 32'h1234_5678;

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic int rnd_range(int low, int high);
    return low + int'(rnd() % unsigned'(high - low + 1));
  endfunction

  // Pool model
  logic [WORD_W-1:0] model[POOL];
  int engine_until[POOL];

  // Results
  int passed = 0;
  int failed = 0;
  int rows_checked = 0;
  int pool_reads = 0;
  int pool_writes = 0;
  int slots_issued = 0;
  int hist_jobs = 0;
  int decim_slots[4] = '{0, 0, 0, 0};
  int gap_acks = 0;
  int gaps_served = 0;
  int gap_pending_acks = 0;
  int gap_rises = 0;
  int blocked_waits = 0;
  int pool_wait_worst = 0;
  int pool_wait_least = 1 << 30;
  int back_to_back = 0;
  int last_resp_cycle = -100;
  int clear_cycle_seen = -1;
  int resets = 0;

  int cycle = 0;
  int total_cycles = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("FAIL at cycle %0d: %s", cycle, what);
    end
  endfunction

  // Expected row reads by cycle
  int                          exp_cycle               [RING];
  logic [      `CEC_ROW_W-1:0] exp_row                 [RING];
  logic [`CEC_POOL_ADDR_W-1:0] exp_addr                [RING];
  logic                        exp_first               [RING];
  logic                        exp_last                [RING];
  logic                        exp_phase               [RING];
  logic [     ROW_WORDS*2-1:0] exp_kind                [RING];
  logic [     ROW_WORDS*4-1:0] exp_fb_idx              [RING];

  // Rows read, waiting for the row bus and the write-back
  int                          read_cycle              [RING];
  int                          read_addr               [RING];
  logic [ROW_WORDS*WORD_W-1:0] read_words              [RING];

  // Traffic control
  bit                          slots_on = 1'b0;
  bit                          loaded = 1'b0;
  bit                          pool_on = 1'b0;
  bit                          sweep_on = 1'b0;
  bit                          first_access = 1'b0;
  int                          next_slot = 0;
  int                          examples_left = 16;
  int                          example_nec             [   4] = '{80, 16, 256, 48};
  int                          example_nff             [   4] = '{24, 48, 8, 48};
  int                          example_nfb             [   4] = '{8, 0, 0, 16};
  int                          sweep_addr = 0;

  // Pool request in progress
  bit                          pool_active = 1'b0;
  bit                          pool_write = 1'b0;
  int                          pool_addr = 0;
  logic [          WORD_W-1:0] pool_wdata = '0;
  int                          pool_start = 0;
  int                          gap_ack_cycle = -100;
  bit                          gap_with_request = 1'b0;
  bit                          pool_blocked = 1'b0;
  bit                          gap_req_before = 1'b0;

  task automatic forget_traffic();
    for (int i = 0; i < RING; i++) begin
      exp_cycle[i]  = -1;
      read_cycle[i] = -1;
    end
    for (int a = 0; a < POOL; a++) begin
      engine_until[a] = -1;
    end
    pool_active = 1'b0;
  endtask

  // Row layout straight from the row format rules, one tap at a time
  logic [`CEC_KIND_W-1:0] layout_kind [ROWS_MAX][ROW_WORDS];
  int                     layout_index[ROWS_MAX][ROW_WORDS];

  function automatic int region_rows(int nec, int nff, int nfb);
    int rows;
    rows = (nec + 5) / 6;
    if ((nff + 1) / 2 > rows) rows = (nff + 1) / 2;
    if ((nec + nff + nfb + 7) / 8 > rows) rows = (nec + nff + nfb + 7) / 8;
    return rows;
  endfunction

  task automatic lay_out(int rows, int nec, int nff, int nfb);
    int fb_next;
    fb_next = 0;
    for (int c = 0; c < rows; c++) begin
      for (int j = 0; j < ROW_WORDS; j++) begin
        layout_index[c][j] = 0;
        if (j < 6 && 6 * c + j < nec) begin
          layout_kind[c][j] = `CEC_KIND_EC;
        end else if (j >= 6 && 2 * c + j - 6 < nff) begin
          layout_kind[c][j] = `CEC_KIND_FF;
        end else if (fb_next < nfb) begin
          layout_kind[c][j]  = `CEC_KIND_FB;
          layout_index[c][j] = fb_next;
          fb_next++;
        end else begin
          layout_kind[c][j] = `CEC_KIND_PAD;
        end
      end
    end
  endtask

  function automatic bit layout_is(int row, int first_word, int last_word,
                                   logic [`CEC_KIND_W-1:0] kind, int first_index);
    bit same;
    same = 1'b1;
    for (int j = first_word; j <= last_word; j++) begin
      if (layout_kind[row][j] != kind) same = 1'b0;
      if (kind == `CEC_KIND_FB && layout_index[row][j] != first_index + j - first_word) same = 1'b0;
    end
    return same;
  endfunction

  // Examples of Datapath and unit interfaces, Row format
  task automatic check_layout_examples();
    bit ok;
    lay_out(region_rows(80, 24, 8), 80, 24, 8);
    ok = region_rows(80, 24, 8) == 14 && layout_is(11, 0, 5, `CEC_KIND_EC, 0) &&
        layout_is(12, 6, 7, `CEC_KIND_FB, 0) && layout_is(13, 0, 1, `CEC_KIND_EC, 0) &&
        layout_is(13, 2, 7, `CEC_KIND_FB, 2);
    check(ok, "layout of (80, 24, 8)");

    lay_out(region_rows(16, 48, 0), 16, 48, 0);
    ok = region_rows(16, 48, 0) == 24 && layout_is(2, 0, 3, `CEC_KIND_EC, 0) &&
        layout_is(2, 4, 5, `CEC_KIND_PAD, 0);
    for (int c = 3; c < 24; c++) begin
      ok = ok && layout_is(c, 0, 5, `CEC_KIND_PAD, 0) && layout_is(c, 6, 7, `CEC_KIND_FF, 0);
    end
    check(ok, "layout of (16, 48, 0)");

    lay_out(region_rows(256, 8, 0), 256, 8, 0);
    ok = region_rows(256, 8, 0) == 43 && layout_is(42, 0, 3, `CEC_KIND_EC, 0) &&
        layout_is(42, 4, 5, `CEC_KIND_PAD, 0);
    for (int c = 4; c < 42; c++) begin
      ok = ok && layout_is(c, 0, 5, `CEC_KIND_EC, 0) && layout_is(c, 6, 7, `CEC_KIND_PAD, 0);
    end
    check(ok, "layout of (256, 8, 0)");

    lay_out(region_rows(48, 48, 16), 48, 48, 16);
    ok = region_rows(48, 48, 16) == 24 && layout_is(8, 0, 5, `CEC_KIND_FB, 0) &&
        layout_is(9, 0, 5, `CEC_KIND_FB, 6) && layout_is(10, 0, 3, `CEC_KIND_FB, 12) &&
        layout_is(10, 4, 5, `CEC_KIND_PAD, 0);
    check(ok, "layout of (48, 48, 16)");
  endtask

  task automatic plan_slot(int t0, int base, int rows, int nec, int nff, int nfb, int code,
                           bit phase, output int last_read);
    int at;
    lay_out(rows, nec, nff, nfb);
    last_read = t0;
    for (int c = 0; c < rows; c++) begin
      at = (code == 0) ? t0 + 4 * (c / 2) + (c % 2) : t0 + c;
      exp_cycle[at%RING] = at;
      exp_row[at%RING] = c[`CEC_ROW_W-1:0];
      exp_addr[at%RING] = `CEC_POOL_ADDR_W'(base + 8 * c);
      exp_first[at%RING] = (c == 0);
      exp_last[at%RING] = (c == rows - 1);
      exp_phase[at%RING] = phase;
      for (int j = 0; j < ROW_WORDS; j++) begin
        exp_kind[at%RING][2*j+:2]   = layout_kind[c][j];
        exp_fb_idx[at%RING][4*j+:4] = 4'(layout_index[c][j]);
      end
      last_read = at;
    end
  endtask

  // Slot generator
  task automatic issue_slot();
    int rows;
    int nec;
    int nff;
    int nfb;
    int code;
    int length;
    int base;
    int region;
    int last_read;
    bit phase;
    bit hist_only;
    bit clash;

    hist_only = !loaded && (rnd() % 20 == 0);
    code = loaded ? rnd_range(1, 3) : rnd_range(0, 3);
    if (loaded) begin
      rows = 2 * rnd_range(4, ROWS_MAX / 2);
      nec  = rnd_range(0, (6 * rows < NEC_MAX) ? 6 * rows : NEC_MAX);
      nff  = rnd_range(0, (2 * rows < NFF_MAX) ? 2 * rows : NFF_MAX);
      nfb  = rnd_range(0, (8 * rows - nec - nff < 16) ? 8 * rows - nec - nff : 16);
    end else if (examples_left > 0) begin
      // The document's examples first, once for every decimation code
      examples_left--;
      code = examples_left / 4;
      hist_only = 1'b0;
      nec = example_nec[examples_left%4];
      nff = example_nff[examples_left%4];
      nfb = example_nfb[examples_left%4];
      rows = region_rows(nec, nff, nfb);
    end else if (rnd() % 5 < 3) begin
      // Lengths inside the specified ranges, rows by the region formula
      nec  = rnd_range(int'(`CEC_NEC_MIN), int'(`CEC_NEC_MAX));
      nff  = rnd_range(int'(`CEC_NFF_MIN), int'(`CEC_NFF_MAX));
      nfb  = rnd_range(0, int'(`CEC_NFB_MAX));
      rows = region_rows(nec, nff, nfb);
    end else begin
      // Any row count, with lengths that fit it, and zero rows reads nothing
      rows = rnd_range(0, ROWS_MAX);
      nec  = rnd_range(0, (6 * rows < NEC_MAX) ? 6 * rows : NEC_MAX);
      nff  = rnd_range(0, (2 * rows < NFF_MAX) ? 2 * rows : NFF_MAX);
      nfb  = rnd_range(0, (8 * rows - nec - nff < 16) ? 8 * rows - nec - nff : 16);
    end
    phase  = rnd() % 2 == 1;
    region = 16 * ((rows + 1) / 2);

    // Keep clear of the word a pool request is waiting for
    for (int attempt = 0; attempt < 1000; attempt++) begin
      base  = 16 * rnd_range(0, (POOL - region) / 16);
      clash = pool_active && pool_addr >= base && pool_addr < base + 8 * rows;
      if (!clash) break;
    end

    slot_desc = `CEC_DESC_W'({rnd(), rnd(), rnd(), rnd(), rnd(), rnd()});
    slot_desc[`CEC_CFG_NEC] = nec[`CEC_NEC_W-1:0];
    slot_desc[`CEC_CFG_NFF] = nff[`CEC_NFF_W-1:0];
    slot_desc[`CEC_CFG_NFB] = nfb[`CEC_NFB_W-1:0];
    slot_desc[`CEC_CFG_BASE] = base[`CEC_POOL_ADDR_W-1:0];
    slot_desc[`CEC_CFG_DECIM] = code[`CEC_DECIM_W-1:0];
    slot_desc[`CEC_CFG_ROWS] = rows[`CEC_ROW_W-1:0];
    slot_desc[`CEC_DESC_PHASE] = phase;
    slot_desc[`CEC_DESC_HIST_ONLY] = hist_only;
    slot_valid = 1'b1;

    if (hist_only) begin
      length = `CEC_HIST_JOB_LEN;
      hist_jobs++;
    end else begin
      length = (code == 0) ? 2 * rows : rows;
      if (length < `CEC_SLOT_LEN_MIN) length = `CEC_SLOT_LEN_MIN;
      length = length + length % 2;
      plan_slot(cycle, base, rows, nec, nff, nfb, code, phase, last_read);
      for (int a = base; a < base + 8 * rows; a++) begin
        if (engine_until[a] < last_read + WB_DELAY) engine_until[a] = last_read + WB_DELAY;
      end
      slots_issued++;
      decim_slots[code]++;
    end

    next_slot = cycle + length;
    if (!loaded && rnd() % 5 >= 3) next_slot += 2 * rnd_range(1, 12);
  endtask

  // Pool request to a word the engine does not touch while it waits
  task automatic start_pool_request();
    int addr;
    bit found;
    found = 1'b0;
    for (int attempt = 0; attempt < 16 && !found; attempt++) begin
      addr  = rnd_range(0, POOL - 1);
      found = engine_until[addr] < cycle;
    end
    if (found) begin
      pool_active = 1'b1;
      pool_write  = rnd() % 2 == 1;
      pool_addr   = addr;
      pool_wdata  = WORD_W'(rnd());
      pool_start  = cycle;
    end
  endtask

  // Bank of the waiting access used by this cycle's row read or write-back
  function automatic bit pool_bank_busy();
    int bank;
    int offset;
    bit busy;
    bank = pool_addr % `CEC_NUM_BANKS;
    busy = 1'b0;
    if (exp_cycle[cycle%RING] == cycle) begin
      offset = bank - int'(exp_addr[cycle%RING]) % `CEC_NUM_BANKS;
      busy   = offset >= 0 && offset < ROW_WORDS;
    end
    if (wb_valid) begin
      offset = bank - int'(wb_addr) % `CEC_NUM_BANKS;
      if (offset >= 0 && offset < ROW_WORDS && wb_mask[offset]) busy = 1'b1;
    end
    return busy;
  endfunction

  // Drive inputs in the second half of each cycle
  always @(negedge clk) begin
    int slot;
    slot_valid = 1'b0;
    gap_ack    = 1'b0;
    wb_valid   = 1'b0;
    wb_addr    = '0;
    wb_mask    = '0;
    wb_words   = '0;

    if (!rst) begin
      // Slots and gaps
      if (slots_on && cycle >= next_slot && cycle % 2 == 0) begin
        if (gap_req) begin
          gap_ack          = 1'b1;
          gap_ack_cycle    = cycle;
          gap_with_request = pool_active;
          gap_acks++;
          if (pool_active) gap_pending_acks++;
          next_slot = cycle + `CEC_GAP_LEN;
        end else begin
          issue_slot();
        end
      end

      // Write-backs
      slot = (cycle + RING - WB_DELAY) % RING;
      if (cycle >= WB_DELAY && read_cycle[slot] == cycle - WB_DELAY) begin
        if (loaded || rnd() % 10 != 0) begin
          wb_valid = 1'b1;
          wb_addr  = read_addr[slot][`CEC_POOL_ADDR_W-1:0];
          wb_mask  = loaded ? '1 : ROW_WORDS'(rnd());
          for (int k = 0; k < ROW_WORDS; k++) begin
            wb_words[WORD_W*k+:WORD_W] = read_words[slot][WORD_W*k+:WORD_W] + WORD_W'(rnd());
          end
        end
      end

      // Pool accesses
      if (!pool_active) begin
        if (first_access) begin
          first_access = 1'b0;
          pool_active  = 1'b1;
          pool_write   = 1'b0;
          pool_addr    = rnd_range(0, POOL - 1);
          pool_start   = cycle;
        end else if (sweep_on && sweep_addr < POOL) begin
          pool_active = 1'b1;
          pool_write  = 1'b0;
          pool_addr   = sweep_addr;
          pool_start  = cycle;
          sweep_addr++;
        end else if (pool_on && rnd() % 4 == 0) begin
          start_pool_request();
        end
      end
    end else begin
      slot_desc = '0;
    end

    // Requests raised in the cycle right after a response
    if (!rst && pool_active && pool_start == cycle && last_resp_cycle == cycle - 1) begin
      back_to_back++;
    end

    pool_req_valid = pool_active;
    pool_req_write = pool_write;
    pool_req_addr  = pool_addr[`CEC_POOL_ADDR_W-1:0];
    pool_req_wdata = pool_wdata;
  end

  // Check outputs at the end of each cycle
  always @(posedge clk) begin
    int slot;
    int waited;
    int wait_start;
    bit expected;
    total_cycles++;
    if (total_cycles > WATCHDOG) begin
      $display("coef_store: watchdog expired after %0d cycles", WATCHDOG);
      $display("coef_store: %0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "coef_store testbench hung");
    end

    if (!rst) begin
      // Clear
      if (clear_done && clear_cycle_seen < 0) begin
        clear_cycle_seen = cycle;
        check(cycle == CLEAR_CYCLES, $sformatf("clear done at cycle %0d", cycle));
      end

      // Row read
      slot = cycle % RING;
      expected = exp_cycle[slot] == cycle;
      if (seq_valid || expected) begin
        check(
            seq_valid && expected && seq_row == exp_row[slot] && seq_addr == exp_addr[slot] &&
                  seq_first == exp_first[slot] && seq_last == exp_last[slot] &&
                  seq_phase == exp_phase[slot] && seq_kind == exp_kind[slot] &&
                  seq_fb_idx == exp_fb_idx[slot],
            $sformatf(
            "read valid %0d/%0d row %0d/%0d addr %0d/%0d kind %h/%h fb %h/%h first %0d last %0d",
            seq_valid,
            expected,
            seq_row,
            exp_row[slot],
            seq_addr,
            exp_addr[slot],
            seq_kind,
            exp_kind[slot],
            seq_fb_idx,
            exp_fb_idx[slot],
            seq_first,
            seq_last
            ));
      end
      if (expected) begin
        read_cycle[slot] = cycle;
        read_addr[slot]  = int'(exp_addr[slot]);
        for (int k = 0; k < ROW_WORDS; k++) begin
          read_words[slot][WORD_W*k+:WORD_W] = model[int'(exp_addr[slot])+k];
        end
      end

      // Row bus
      slot = (cycle + RING - ROW_LAT) % RING;
      expected = cycle >= ROW_LAT && read_cycle[slot] == cycle - ROW_LAT;
      if (row_valid || expected) begin
        check(
            row_valid && expected && row_index == exp_row[slot] && row_addr == exp_addr[slot] &&
                  row_first == exp_first[slot] && row_last == exp_last[slot] &&
                  row_phase == exp_phase[slot] && row_kind == exp_kind[slot] &&
                  row_fb_idx == exp_fb_idx[slot],
            $sformatf(
            "row bus valid %0d/%0d row %0d addr %0d", row_valid, expected, row_index, row_addr));
        if (row_valid && expected) begin
          rows_checked++;
          for (int k = 0; k < ROW_WORDS; k++) begin
            check(row_words[WORD_W*k+:WORD_W] == read_words[slot][WORD_W*k+:WORD_W], $sformatf(
                  "row %0d at %0d word %0d is %h, expected %h",
                  row_index,
                  row_addr,
                  k,
                  row_words[WORD_W*k+:WORD_W],
                  read_words[slot][WORD_W*k+:WORD_W]
                  ));
          end
        end
      end

      // Write-back lands in the model
      if (wb_valid) begin
        for (int k = 0; k < ROW_WORDS; k++) begin
          if (wb_mask[k]) model[int'(wb_addr)+k] = wb_words[WORD_W*k+:WORD_W];
        end
      end

      // Gap request timing
      // An access made during the clear starts its wait when the clear ends. One whose
      // bank is read or written back in every cycle of its wait has not been served after
      // GAP_WAIT cycles, so the request must rise in exactly the next cycle. Any other rise
      // of the request is an error, because only one access waits at a time.
      wait_start = (pool_start > CLEAR_CYCLES) ? pool_start : CLEAR_CYCLES;
      if (pool_active && cycle >= wait_start && cycle < wait_start + GAP_WAIT) begin
        pool_blocked = (cycle == wait_start || pool_blocked) && pool_bank_busy();
      end
      if (pool_active && cycle == wait_start + GAP_WAIT && pool_blocked) begin
        blocked_waits++;
        check(gap_req && !gap_req_before, $sformatf(
              "gap request %0d (before %0d) after access to %0d waited %0d cycles on a busy bank",
              gap_req,
              gap_req_before,
              pool_addr,
              GAP_WAIT
              ));
      end
      if (gap_req && !gap_req_before) begin
        gap_rises++;
        check(pool_active && cycle == wait_start + GAP_WAIT, $sformatf(
              "gap request rose with access %0d waiting %0d cycles", pool_active, cycle - wait_start
              ));
      end

      // Pool response
      if (pool_resp_valid) begin
        check(pool_active, "pool response without a request");
        if (pool_write) begin
          model[pool_addr] = pool_wdata;
          pool_writes++;
        end else begin
          check(pool_resp_rdata == model[pool_addr], $sformatf(
                "pool read of %0d is %h, expected %h", pool_addr, pool_resp_rdata, model[pool_addr]
                ));
          pool_reads++;
        end
        waited = cycle - ((pool_start > CLEAR_CYCLES) ? pool_start : CLEAR_CYCLES);
        if (waited > pool_wait_worst) pool_wait_worst = waited;
        if (cycle - pool_start < pool_wait_least) pool_wait_least = cycle - pool_start;
        check(waited <= POOL_WAIT_MAX, $sformatf(
              "pool access to %0d waited %0d cycles", pool_addr, waited));
        check(cycle - pool_start >= POOL_WAIT_MIN, $sformatf(
              "pool access to %0d answered %0d cycles after its request", pool_addr, cycle - pool_start));
        last_resp_cycle = cycle;
        if (gap_with_request && cycle - gap_ack_cycle <= 4) begin
          gaps_served++;
          gap_with_request = 1'b0;
        end
        pool_active = 1'b0;
      end
    end

    gap_req_before = !rst && gap_req;
    cycle = rst ? 0 : cycle + 1;
  end

  // Banks start from random contents so that the clear is seen to work
  for (genvar bank = 0; bank < `CEC_NUM_BANKS; bank++) begin : g_fill
    initial begin
      for (int a = 0; a < `CEC_BANK_DEPTH; a++) begin
`ifdef CEC_SYN_RAMS
        // One 512 x 32 macro model per bank, the word in its low bits
        u_store.g_bank[bank].u_ram.g_macros.g_row[0].g_col[0].g_512x32.u_macro.u_core.mem[a] =
            32'(24'(32'h9e37_79b9 * (bank * 512 + a + 1)));
`else
        u_store.g_bank[bank].u_ram.mem[a] = 24'(32'h9e37_79b9 * (bank * 512 + a + 1));
`endif
      end
    end
  end

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
    #1;
  endtask

  task automatic wait_quiet();
    slots_on = 1'b0;
    pool_on  = 1'b0;
    wait_cycles(100);
    while (pool_active) wait_cycles(1);
  endtask

  task automatic apply_reset(int length);
    rst = 1'b1;
    slots_on = 1'b0;
    pool_on = 1'b0;
    sweep_on = 1'b0;
    loaded = 1'b0;
    wait_cycles(length);
    forget_traffic();
    for (int a = 0; a < POOL; a++) model[a] = '0;
    clear_cycle_seen = -1;
    last_resp_cycle = -100;
    first_access = 1'b1;
    resets++;
    rst = 1'b0;
  endtask

  task automatic sweep_pool();
    sweep_addr = 0;
    sweep_on   = 1'b1;
    while (sweep_addr < POOL || pool_active) wait_cycles(1);
    sweep_on = 1'b0;
  endtask

  task automatic run_slots(int count);
    int target;
    target = slots_issued + hist_jobs + count;
    if (!slots_on) next_slot = cycle + 2;
    slots_on = 1'b1;
    pool_on  = 1'b1;
    while (slots_issued + hist_jobs < target) wait_cycles(1);
  endtask

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) rng_state = seed;
    if (rng_state == 0) rng_state = 1;
    slot_valid     = 1'b0;
    slot_desc      = '0;
    wb_valid       = 1'b0;
    pool_req_valid = 1'b0;
    gap_ack        = 1'b0;

    // Clear over random contents, with a pool access from the first cycle
    wait_cycles(4);
    apply_reset(8);
    wait_cycles(CLEAR_CYCLES + 20);
    check(clear_cycle_seen == CLEAR_CYCLES, "clear done seen");
    check_layout_examples();
    sweep_pool();

    // Random slots with pool traffic
    run_slots(NORMAL_SLOTS);

    // Every bank busy, so pool accesses need gaps
    loaded = 1'b1;
    begin
      int start_acks;
      int limit;
      start_acks = gap_pending_acks;
      limit = cycle + 20_000;
      pool_on = 1'b1;
      while (gap_pending_acks - start_acks < LOADED_GAPS && cycle < limit) wait_cycles(1);
      check(gap_pending_acks - start_acks >= LOADED_GAPS, $sformatf(
            "%0d gaps under full load", gap_pending_acks - start_acks));
    end
    wait_quiet();
    loaded = 1'b0;
    sweep_pool();

    // Reset in the middle of traffic
    run_slots(200);
    while (!(seq_valid && pool_active)) wait_cycles(1);
    apply_reset(3);
    wait_cycles(CLEAR_CYCLES + 20);
    check(clear_cycle_seen == CLEAR_CYCLES, "clear done seen after the second reset");
    run_slots(RESET_SLOTS);
    wait_quiet();
    sweep_pool();

    check(gaps_served == gap_pending_acks, $sformatf(
          "%0d of %0d gaps served the waiting request", gaps_served, gap_pending_acks));
    check(pool_wait_least == POOL_WAIT_MIN, $sformatf(
          "fastest pool access took %0d cycles", pool_wait_least));
    check(back_to_back > 0, "pool request raised in the cycle after a response");
    check(blocked_waits > 0, $sformatf(
          "%0d accesses waited %0d cycles on a busy bank", blocked_waits, GAP_WAIT));

    $display(
        "coef_store: %0d slots (decimation codes %0d/%0d/%0d/%0d), %0d history-only jobs, %0d rows",
        slots_issued, decim_slots[0], decim_slots[1], decim_slots[2], decim_slots[3], hist_jobs,
        rows_checked);
    $display(
        "coef_store: %0d pool reads, %0d pool writes, worst wait %0d cycles, fastest %0d, %0d back to back, %0d gaps (%0d served)",
        pool_reads, pool_writes, pool_wait_worst, pool_wait_least, back_to_back, gap_acks, gaps_served);
    $display("coef_store: %0d gap requests raised, %0d after a wait on a busy bank", gap_rises,
             blocked_waits);
    $display("coef_store: %0d resets, %0d cycles", resets, total_cycles);
    $display("coef_store: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "coef_store unit test failed");
    $finish;
  end

endmodule
