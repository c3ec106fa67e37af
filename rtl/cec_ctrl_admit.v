// Commit evaluation, admission and port run state
//
// A commit reads the port's shadow word and current entry, screens the
// candidate, derives its rows, slot length and region, and runs two bit-serial
// dividers for its load and blocking term. Overlap is checked against every
// reserved region at once and the longest slot and shortest period come from
// two pipelined trees, so those entry fields stay in flops, while fields read
// one port at a time sit in small RAMs. An accepted configuration goes into one
// of two active copies per port, selected by the port's generation bit.
`include "cec_defs.vh"

module cec_ctrl_admit (
    input  wire                                        clk,
    input  wire                                        rst,
    input  wire                                        commit_start,
    input  wire [                     `CEC_PORT_W-1:0] commit_port,
    output wire                                        shadow_rd_en,
    output wire [                     `CEC_PORT_W-1:0] shadow_rd_port,
    input  wire [`CEC_CFG_W-`CEC_ROW_W-`CEC_LEN_W-1:0] shadow_word,
    input  wire                                        clear_done,
    input  wire                                        issue_valid,
    input  wire [                     `CEC_PORT_W-1:0] issue_port,
    input  wire                                        issue_gen,
    input  wire [                  `CEC_NUM_PORTS-1:0] port_active,
    input  wire [                     `CEC_PORT_W-1:0] cfg_rd_port,
    input  wire                                        cfg_rd_gen,
    output wire [                      `CEC_CFG_W-1:0] cfg_rd_data,
    input  wire [                     `CEC_PORT_W-1:0] per_rd_port,
    input  wire                                        per_rd_gen,
    output wire [                   `CEC_PERIOD_W-1:0] per_rd_data,
    output wire                                        evaluating,
    output reg                                         commit_done,
    output reg  [                     `CEC_PORT_W-1:0] status_port,
    output reg  [                                 1:0] status_result,
    output reg  [                   `CEC_REASON_W-1:0] status_reason,
    output wire [                     `CEC_LOAD_W-1:0] load_value,
    output wire [                     `CEC_LOAD_W-1:0] blocking_value,
    output wire [                  `CEC_NUM_PORTS-1:0] port_run,
    output wire [                  `CEC_NUM_PORTS-1:0] port_gen,
    output wire [                  `CEC_NUM_PORTS-1:0] port_pending,
    output wire [                  `CEC_NUM_PORTS-1:0] port_stopping,
    output wire [      `CEC_NUM_PORTS*`CEC_MODE_W-1:0] port_mode,
    output reg                                         stop_valid,
    output reg  [                     `CEC_PORT_W-1:0] stop_port
);

  localparam SHADOW_W = `CEC_CFG_W - `CEC_ROW_W - `CEC_LEN_W;
  localparam PORTS = `CEC_NUM_PORTS;
  localparam ENTRIES = 2 * `CEC_NUM_PORTS;
  localparam ENTRY_W = `CEC_PORT_W + 1;
  localparam TAPS_W = `CEC_NEC_W + `CEC_NFF_W + `CEC_NFB_W;
  localparam LOAD_W = `CEC_LOAD_W;
  localparam PERIOD_W = `CEC_PERIOD_W;

  // Regions are kept in units of the 16-word alignment
  localparam UNIT_SHIFT = $clog2(`CEC_REGION_ALIGN);
  localparam BASE_W = `CEC_POOL_ADDR_W - UNIT_SHIFT;
  localparam END_W = BASE_W + 1;
  localparam integer POOL_UNIT_COUNT = `CEC_POOL_WORDS / `CEC_REGION_ALIGN;
  localparam [END_W-1:0] POOL_UNITS = POOL_UNIT_COUNT[END_W-1:0];

  // Port table word: {end, base, load, taps} of the port's current configuration
  localparam PORT_WORD_W = END_W + BASE_W + LOAD_W + TAPS_W;

  // Rows and slot length are formed one bit wider than stored, so that an
  // out-of-range candidate cannot wrap before RANGE refuses it
  localparam ROWS_W = `CEC_ROW_W + 1;
  localparam SLOT_W = `CEC_LEN_W + 1;
  localparam LOAD_SHIFT = 17;
  localparam NUM_W = SLOT_W + LOAD_SHIFT;
  localparam SETTLE_W = 3;

  localparam [3:0] EVAL_IDLE = 4'd0;
  localparam [3:0] EVAL_READ = 4'd1;
  localparam [3:0] EVAL_FETCH = 4'd2;
  localparam [3:0] EVAL_SCREEN = 4'd3;
  localparam [3:0] EVAL_ROWS = 4'd4;
  localparam [3:0] EVAL_REGION = 4'd5;
  localparam [3:0] EVAL_PLACE = 4'd6;
  localparam [3:0] EVAL_DIVIDE = 4'd7;
  localparam [3:0] EVAL_LOAD = 4'd8;
  localparam [3:0] EVAL_DECIDE = 4'd9;
  localparam [3:0] EVAL_FINISH = 4'd10;

  localparam [1:0] KIND_OFF = 2'd0;
  localparam [1:0] KIND_ENABLE = 2'd1;
  localparam [1:0] KIND_CHANGE = 2'd2;

  localparam [2:0] RELEASE_IDLE = 3'd0;
  localparam [2:0] RELEASE_READ = 3'd1;
  localparam [2:0] RELEASE_CAPTURE = 3'd2;
  localparam [2:0] RELEASE_SUM = 3'd3;
  localparam [2:0] RELEASE_APPLY = 3'd4;

  // Port state, all ports seen at once
  wire [PORTS-1:0] run;
  wire [PORTS-1:0] stopping;
  wire [PORTS-1:0] pending;
  wire [PORTS-1:0] gen;
  // A port is charged its load plus an excess, which is held while a change
  // from a larger load is pending, and after a stop that cancelled that change
  wire [PORTS-1:0] excess_live;
  wire [PORTS-1:0] settled;
  reg [LOAD_W-1:0] load_reg;
  reg [LOAD_W-1:0] blocking_reg;

  // Reserved entries, two per port, indexed {port, generation}
  wire [ENTRIES-1:0] live;
  // Regions as vectors, seen only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ENTRIES*BASE_W-1:0] base_flat;
  wire [ENTRIES*END_W-1:0] end_flat;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ENTRIES*`CEC_LEN_W-1:0] len_flat;
  wire [ENTRIES*PERIOD_W-1:0] period_flat;
  wire [ENTRIES-1:0] overlap_hit;

  // Evaluation
  reg [3:0] eval_state;
  reg [`CEC_PORT_W-1:0] eval_port;
  reg [SHADOW_W-1:0] cand_reg;
  reg clearing_reg;
  reg snap_run;
  reg snap_stopping;
  reg snap_pending;
  reg snap_gen;
  reg [TAPS_W-1:0] snap_taps;
  reg [LOAD_W-1:0] snap_u;
  reg [BASE_W-1:0] snap_base;
  reg [END_W-1:0] snap_end;
  reg [ROWS_W-1:0] ec_rows_reg;
  reg [ROWS_W-1:0] ff_rows_reg;
  reg [ROWS_W-1:0] all_rows_reg;
  reg [ROWS_W-1:0] rows_reg;
  reg [SLOT_W-1:0] slot_len_reg;
  reg [BASE_W-1:0] new_base_reg;
  reg [END_W-1:0] new_end_reg;
  reg range_bad_reg;
  reg align_bad_reg;
  reg pool_bad_reg;
  reg taps_change_reg;
  reg inplace_bad_reg;
  reg [LOAD_W-1:0] u_new_reg;
  reg [LOAD_W-1:0] excess_reg;
  reg [LOAD_W-1:0] surplus_reg;
  reg [LOAD_W-1:0] block_term_reg;
  reg [LOAD_W:0] load_new_reg;
  reg fin_accept;
  reg [`CEC_REASON_W-1:0] fin_reason;
  reg [1:0] fin_kind;

  // Candidate fields
  wire [PERIOD_W-1:0] cand_period = cand_reg[`CEC_CFG_PERIOD];
  wire [`CEC_NEC_W-1:0] cand_nec = cand_reg[`CEC_CFG_NEC];
  wire [`CEC_NFF_W-1:0] cand_nff = cand_reg[`CEC_CFG_NFF];
  wire [`CEC_NFB_W-1:0] cand_nfb = cand_reg[`CEC_CFG_NFB];
  wire [TAPS_W-1:0] cand_taps = {cand_nfb, cand_nff, cand_nec};
  wire [`CEC_POOL_ADDR_W-1:0] cand_base = cand_reg[`CEC_CFG_BASE];
  wire [`CEC_MODE_W-1:0] cand_mode = cand_reg[`CEC_CFG_MODE];
  wire [`CEC_DECIM_W-1:0] cand_decim = cand_reg[`CEC_CFG_DECIM];

  wire [ENTRY_W-1:0] new_entry = {eval_port, ~snap_gen};

  // Row terms and range checks
  // ceil(n / 6) is taken as (n + 5) * 683 >> 12, which is exact for every 9-bit n.
  // The low bits of the three terms are dropped by their shifts.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`CEC_NEC_W:0] nec_up = {1'b0, cand_nec} + 10'd5;
  wire [11+ROWS_W:0] nec_scaled = {{(ROWS_W + 2) {1'b0}}, nec_up} * 683;
  wire [`CEC_NEC_W:0] tap_sum = {1'b0, cand_nec} + {4'd0, cand_nff} + {5'd0, cand_nfb} + 10'd7;
  wire [`CEC_NFF_W:0] nff_up = {1'b0, cand_nff} + 7'd1;
  /* verilator lint_on UNUSEDSIGNAL */

  wire range_bad = (cand_period < `CEC_PERIOD_MIN) || (cand_period > `CEC_PERIOD_MAX) ||
                   (cand_nec < `CEC_NEC_MIN) || (cand_nec > `CEC_NEC_MAX) ||
                   (cand_nff < `CEC_NFF_MIN) || (cand_nff > `CEC_NFF_MAX) ||
                   (cand_nfb > `CEC_NFB_MAX) || (cand_mode == 2'd3) ||
                   (cand_reg[`CEC_CFG_EC_START] > cand_reg[`CEC_CFG_EC_FINAL]) ||
                   (cand_reg[`CEC_CFG_FF_START] > cand_reg[`CEC_CFG_FF_FINAL]) ||
                   (cand_reg[`CEC_CFG_FB_START] > cand_reg[`CEC_CFG_FB_FINAL]);

  // Rows and slot length
  wire [ROWS_W-1:0] rows_ecff = (ec_rows_reg > ff_rows_reg) ? ec_rows_reg : ff_rows_reg;
  wire [ROWS_W-1:0] rows_max = (rows_ecff > all_rows_reg) ? rows_ecff : all_rows_reg;
  wire [SLOT_W-1:0] rows_even = {1'b0, rows_reg} + {{(SLOT_W - 1) {1'b0}}, rows_reg[0]};
  wire [SLOT_W-1:0] slot_cycles = (cand_decim == 2'd0) ? {rows_reg, 1'b0} : rows_even;
  wire [SLOT_W-1:0] slot_len = (slot_cycles < `CEC_SLOT_LEN_MIN) ? `CEC_SLOT_LEN_MIN : slot_cycles;
  wire [ROWS_W-1:0] region_units = ({1'b0, rows_reg[ROWS_W-1:1]}) + {{(ROWS_W - 1) {1'b0}}, rows_reg[0]};
  wire [BASE_W-1:0] region_base = cand_base[`CEC_POOL_ADDR_W-1:UNIT_SHIFT];
  wire [END_W-1:0] region_end = {1'b0, region_base} + {{(END_W - ROWS_W) {1'b0}}, region_units};

  // Longest slot and shortest period over the reserved entries
  wire [`CEC_LEN_W-1:0] tree_len;
  wire [PERIOD_W-1:0] tree_period;

  cec_ctrl_tree #(
      .WIDTH   (`CEC_LEN_W),
      .COUNT   (ENTRIES),
      .TAKE_MIN(0)
  ) u_len_tree (
      .clk   (clk),
      .rst   (rst),
      .values(len_flat),
      .valid (live),
      .result(tree_len)
  );

  cec_ctrl_tree #(
      .WIDTH   (PERIOD_W),
      .COUNT   (ENTRIES),
      .TAKE_MIN(1)
  ) u_period_tree (
      .clk   (clk),
      .rst   (rst),
      .values(period_flat),
      .valid (live),
      .result(tree_period)
  );

  // A change is charged the larger of its old and new slot, and the tree
  // already holds the old one, so taking the new one in covers both cases
  wire [SLOT_W-1:0] slot_max = ({1'b0, tree_len} > slot_len_reg) ? {1'b0, tree_len} : slot_len_reg;
  wire [SLOT_W-1:0] slot_lead = slot_max + `CEC_BLOCK_LEAD;
  wire [PERIOD_W-1:0] period_min = (tree_period < cand_period) ? tree_period : cand_period;

  // Load and blocking dividers
  wire div_start = eval_state == EVAL_PLACE;
  wire u_done;
  wire block_done;
  wire [LOAD_W-1:0] u_quotient;
  wire [LOAD_W-1:0] block_quotient;

  cec_ctrl_div #(
      .NUM_W(NUM_W),
      .DEN_W(PERIOD_W),
      .QUO_W(LOAD_W)
  ) u_load_div (
      .clk        (clk),
      .rst        (rst),
      .start      (div_start),
      .numerator  ({slot_len_reg, {LOAD_SHIFT{1'b0}}}),
      .denominator(cand_period),
      .done       (u_done),
      .quotient   (u_quotient)
  );

  cec_ctrl_div #(
      .NUM_W(NUM_W),
      .DEN_W(PERIOD_W),
      .QUO_W(LOAD_W)
  ) u_block_div (
      .clk        (clk),
      .rst        (rst),
      .start      (div_start),
      .numerator  ({slot_lead, {LOAD_SHIFT{1'b0}}}),
      .denominator(period_min),
      .done       (block_done),
      .quotient   (block_quotient)
  );

  // Decision
  wire [LOAD_W+1:0] load_total = {1'b0, load_new_reg} + {2'b00, block_term_reg} +
                                 {2'b00, `CEC_GAP_RESERVE};
  wire load_bad = load_new_reg > {1'b0, `CEC_LOAD_LIMIT};
  wire block_bad = load_total > {2'b00, `CEC_LOAD_ONE};
  wire layout_bad = range_bad_reg || align_bad_reg || pool_bad_reg || inplace_bad_reg ||
                    (|overlap_hit);

  reg [`CEC_REASON_W-1:0] decide_reason;
  always @(*) begin
    if (range_bad_reg) decide_reason = `CEC_REASON_RANGE;
    else if (align_bad_reg) decide_reason = `CEC_REASON_ALIGN;
    else if (pool_bad_reg) decide_reason = `CEC_REASON_POOL;
    else if (inplace_bad_reg) decide_reason = `CEC_REASON_INPLACE;
    else if (|overlap_hit) decide_reason = `CEC_REASON_OVERLAP;
    else if (load_bad) decide_reason = `CEC_REASON_LOAD;
    else if (block_bad) decide_reason = `CEC_REASON_BLOCKING;
    else decide_reason = `CEC_REASON_NONE;
  end

  // Port table, read by a commit and by a release
  wire release_read;
  reg [`CEC_PORT_W-1:0] release_port;
  wire port_rd_en = shadow_rd_en || release_read;
  wire [`CEC_PORT_W-1:0] port_rd_addr = shadow_rd_en ? commit_port : release_port;
  wire [PORT_WORD_W-1:0] port_word;
  wire [LOAD_W-1:0] port_word_u = port_word[TAPS_W+:LOAD_W];
  wire finish = eval_state == EVAL_FINISH;
  wire finish_accept = finish && fin_accept;
  wire finish_config = finish_accept && (fin_kind != KIND_OFF);
  wire finish_stop = finish_accept && (fin_kind == KIND_OFF) && snap_run;

  cec_ram_2p #(
      .WIDTH (PORT_WORD_W),
      .DEPTH (PORTS),
      .ADDR_W(`CEC_PORT_W)
  ) u_port_ram (
      .clk    (clk),
      .wr_en  (finish_config),
      .wr_addr(eval_port),
      .wr_data({new_end_reg, new_base_reg, u_new_reg, cand_taps}),
      .wr_mask({PORT_WORD_W{1'b1}}),
      .rd_en  (port_rd_en),
      .rd_addr(port_rd_addr),
      .rd_data(port_word)
  );

  // Excess table, read by the pending stage and by a release
  wire excess_rd_en = issue_valid || release_read;
  wire [`CEC_PORT_W-1:0] excess_rd_addr = issue_valid ? issue_port : release_port;
  wire [LOAD_W-1:0] excess_word;

  cec_ram_2p #(
      .WIDTH (LOAD_W),
      .DEPTH (PORTS),
      .ADDR_W(`CEC_PORT_W)
  ) u_excess_ram (
      .clk    (clk),
      .wr_en  (finish_config),
      .wr_addr(eval_port),
      .wr_data(surplus_reg),
      .wr_mask({LOAD_W{1'b1}}),
      .rd_en  (excess_rd_en),
      .rd_addr(excess_rd_addr),
      .rd_data(excess_word)
  );

  // Evaluation steps
  // The port table answers in READ and the registered shadow word in FETCH.
  always @(posedge clk) begin
    if (rst) begin
      eval_state <= EVAL_IDLE;
      eval_port  <= {`CEC_PORT_W{1'b0}};
      fin_accept <= 1'b0;
      fin_reason <= `CEC_REASON_NONE;
      fin_kind   <= KIND_OFF;
    end else begin
      case (eval_state)
        EVAL_IDLE: begin
          if (commit_start) begin
            eval_state <= EVAL_READ;
            eval_port  <= commit_port;
          end
        end

        EVAL_READ: begin
          eval_state <= EVAL_FETCH;
        end

        EVAL_FETCH: begin
          eval_state <= EVAL_SCREEN;
        end

        // Clearing, busy and mode off end the evaluation here
        EVAL_SCREEN: begin
          fin_kind   <= snap_run ? KIND_CHANGE : KIND_ENABLE;
          eval_state <= EVAL_FINISH;
          if (clearing_reg) begin
            fin_accept <= 1'b0;
            fin_reason <= `CEC_REASON_CLEARING;
          end else if (snap_stopping || (snap_pending && (cand_mode != `CEC_MODE_OFF))) begin
            fin_accept <= 1'b0;
            fin_reason <= `CEC_REASON_BUSY;
          end else if (cand_mode == `CEC_MODE_OFF) begin
            fin_accept <= 1'b1;
            fin_reason <= `CEC_REASON_NONE;
            fin_kind   <= KIND_OFF;
          end else begin
            eval_state <= EVAL_ROWS;
          end
        end

        EVAL_ROWS: begin
          eval_state <= EVAL_REGION;
        end

        EVAL_REGION: begin
          eval_state <= EVAL_PLACE;
        end

        EVAL_PLACE: begin
          eval_state <= EVAL_DIVIDE;
        end

        EVAL_DIVIDE: begin
          if (u_done && block_done) begin
            eval_state <= EVAL_LOAD;
          end
        end

        EVAL_LOAD: begin
          eval_state <= EVAL_DECIDE;
        end

        EVAL_DECIDE: begin
          fin_accept <= decide_reason == `CEC_REASON_NONE;
          fin_reason <= decide_reason;
          eval_state <= EVAL_FINISH;
        end

        EVAL_FINISH: begin
          eval_state <= EVAL_IDLE;
        end

        default: begin
          eval_state <= EVAL_IDLE;
        end
      endcase
    end
  end

  // Evaluation data, loaded before use
  always @(posedge clk) begin
    if (eval_state == EVAL_READ) begin
      clearing_reg  <= !clear_done;
      snap_run      <= run[eval_port];
      snap_stopping <= stopping[eval_port];
      snap_pending  <= pending[eval_port];
      snap_gen      <= gen[eval_port];
      snap_taps     <= port_word[TAPS_W-1:0];
      snap_u        <= port_word_u;
      snap_base     <= port_word[TAPS_W+LOAD_W+:BASE_W];
      snap_end      <= port_word[PORT_WORD_W-1-:END_W];
    end

    if (eval_state == EVAL_FETCH) begin
      cand_reg <= shadow_word;
    end

    if (eval_state == EVAL_SCREEN) begin
      ec_rows_reg     <= nec_scaled[12+:ROWS_W];
      ff_rows_reg     <= {1'b0, nff_up[`CEC_NFF_W:1]};
      all_rows_reg    <= tap_sum[3+:ROWS_W];
      range_bad_reg   <= range_bad;
      align_bad_reg   <= cand_base[UNIT_SHIFT-1:0] != {UNIT_SHIFT{1'b0}};
      taps_change_reg <= cand_taps != snap_taps;
    end

    if (eval_state == EVAL_ROWS) begin
      rows_reg <= rows_max;
    end

    if (eval_state == EVAL_REGION) begin
      slot_len_reg <= slot_len;
      new_base_reg <= region_base;
      new_end_reg  <= region_end;
      pool_bad_reg <= region_end > POOL_UNITS;
    end

    // The trees trail the entries by four cycles, and PLACE comes at least
    // seven cycles after the previous accept, so their results are settled
    if (eval_state == EVAL_PLACE) begin
      inplace_bad_reg <= snap_run && taps_change_reg &&
                         ({1'b0, new_base_reg} < snap_end) && ({1'b0, snap_base} < new_end_reg);
    end

    if ((eval_state == EVAL_DIVIDE) && u_done && block_done) begin
      u_new_reg      <= u_quotient;
      block_term_reg <= block_quotient;
      if (!snap_run) begin
        excess_reg <= u_quotient;
      end else if (u_quotient > snap_u) begin
        excess_reg <= u_quotient - snap_u;
      end else begin
        excess_reg <= {LOAD_W{1'b0}};
      end
    end

    if (eval_state == EVAL_LOAD) begin
      load_new_reg <= {1'b0, load_reg} + {1'b0, excess_reg};
      surplus_reg  <= (snap_run && (snap_u > u_new_reg)) ? snap_u - u_new_reg : {LOAD_W{1'b0}};
    end
  end

  // BLOCKING shows the term of the last evaluation that reached the load checks
  always @(posedge clk) begin
    if (rst) begin
      blocking_reg <= {LOAD_W{1'b0}};
    end else if ((eval_state == EVAL_DECIDE) && !layout_bad) begin
      blocking_reg <= block_term_reg;
    end
  end

  assign evaluating = eval_state != EVAL_IDLE;
  assign shadow_rd_en = commit_start && (eval_state == EVAL_IDLE);
  assign shadow_rd_port = commit_port;

  // Pending ends with the first issued or dropped block of the new generation
  reg issue_valid_reg;
  reg [`CEC_PORT_W-1:0] issue_port_reg;
  reg issue_gen_reg;
  reg pend_valid_reg;
  reg [`CEC_PORT_W-1:0] pend_port_reg;
  reg [LOAD_W-1:0] pend_delta_reg;

  // A second event of the port right behind the first is dropped here, since
  // the first has not cleared the pending bit yet. A stop accepted between the
  // two stages does not cancel the release of the old entry, because every
  // slot of the old generation has finished once the new one issues.
  wire pend_repeat = pend_valid_reg && (pend_port_reg == issue_port_reg);
  wire pend_hit = issue_valid_reg && pending[issue_port_reg] && !pend_repeat &&
                  (gen[issue_port_reg] == issue_gen_reg);
  wire pend_apply = pend_valid_reg;

  always @(posedge clk) begin
    if (rst) begin
      issue_valid_reg <= 1'b0;
      pend_valid_reg  <= 1'b0;
    end else begin
      issue_valid_reg <= issue_valid;
      pend_valid_reg  <= pend_hit;
    end
    issue_port_reg <= issue_port;
    issue_gen_reg  <= issue_gen;
    pend_port_reg  <= issue_port_reg;
    pend_delta_reg <= excess_word;
  end

  // Release of stopped ports, one at a time
  // The release reads both tables in a cycle that neither the commit nor the
  // pending stage uses, which is never more than a cycle away.
  reg [2:0] release_state;
  reg [LOAD_W-1:0] release_cur;
  reg [LOAD_W-1:0] release_excess;
  reg release_excess_live;
  reg [LOAD_W-1:0] release_charge;
  wire [PORTS-1:0] release_ready = stopping & ~port_active & settled;
  wire [`CEC_PORT_W-1:0] release_pick;

  // Lowest ready port, found by a tree of (found, index) pairs to keep the
  // pick logarithmic in depth
  localparam PICK_SIZE = 1 << `CEC_PORT_W;
  wire [2*PICK_SIZE-2:0] pick_found;
  wire [(2*PICK_SIZE-1)*`CEC_PORT_W-1:0] pick_index;

  genvar n;
  generate
    for (n = 0; n < PICK_SIZE; n = n + 1) begin : g_pick_leaf
      localparam [`CEC_PORT_W-1:0] LEAF_PORT = n;
      if (n < PORTS) begin : g_port
        assign pick_found[PICK_SIZE-1+n] = release_ready[n];
      end else begin : g_pad
        assign pick_found[PICK_SIZE-1+n] = 1'b0;
      end
      assign pick_index[(PICK_SIZE-1+n)*`CEC_PORT_W+:`CEC_PORT_W] = LEAF_PORT;
    end

    for (n = 0; n < PICK_SIZE - 1; n = n + 1) begin : g_pick_node
      wire low_found = pick_found[2*n+1];
      assign pick_found[n] = low_found || pick_found[2*n+2];
      assign pick_index[n*`CEC_PORT_W+:`CEC_PORT_W] =
          low_found ? pick_index[(2*n+1)*`CEC_PORT_W+:`CEC_PORT_W] :
                      pick_index[(2*n+2)*`CEC_PORT_W+:`CEC_PORT_W];
    end
  endgenerate

  assign release_pick = pick_index[`CEC_PORT_W-1:0];
  assign release_read = (release_state == RELEASE_READ) && !shadow_rd_en && !issue_valid;

  wire release_apply = release_state == RELEASE_APPLY;

  always @(posedge clk) begin
    if (rst) begin
      release_state <= RELEASE_IDLE;
      release_port  <= {`CEC_PORT_W{1'b0}};
    end else begin
      case (release_state)
        RELEASE_IDLE: begin
          if (pick_found[0]) begin
            release_port  <= release_pick;
            release_state <= RELEASE_READ;
          end
        end
        RELEASE_READ: begin
          if (release_read) begin
            release_state <= RELEASE_CAPTURE;
          end
        end
        RELEASE_CAPTURE: begin
          release_state <= RELEASE_SUM;
        end
        RELEASE_SUM: begin
          release_state <= RELEASE_APPLY;
        end
        default: begin
          release_state <= RELEASE_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (release_state == RELEASE_CAPTURE) begin
      release_cur         <= port_word_u;
      release_excess      <= excess_word;
      release_excess_live <= excess_live[release_port];
    end
    if (release_state == RELEASE_SUM) begin
      release_charge <= release_cur + (release_excess_live ? release_excess : {LOAD_W{1'b0}});
    end
  end

  // Utilization as three running sums taken modulo 2^17, one per kind of
  // event, so that no update needs more than one adder. Their difference is
  // exact because U itself fits, and it is registered in two steps, so the
  // LOAD value trails the events by two cycles. Only decreases can fall into
  // that window during an evaluation.
  reg [LOAD_W-1:0] load_up_reg;
  reg [LOAD_W-1:0] load_pend_reg;
  reg [LOAD_W-1:0] load_release_reg;
  reg [LOAD_W-1:0] load_release_late;
  reg [LOAD_W-1:0] load_part_reg;

  always @(posedge clk) begin
    if (rst) begin
      load_up_reg       <= {LOAD_W{1'b0}};
      load_pend_reg     <= {LOAD_W{1'b0}};
      load_release_reg  <= {LOAD_W{1'b0}};
      load_release_late <= {LOAD_W{1'b0}};
      load_part_reg     <= {LOAD_W{1'b0}};
      load_reg          <= {LOAD_W{1'b0}};
    end else begin
      if (finish_config) begin
        load_up_reg <= load_up_reg + excess_reg;
      end
      if (pend_apply) begin
        load_pend_reg <= load_pend_reg + pend_delta_reg;
      end
      if (release_apply) begin
        load_release_reg <= load_release_reg + release_charge;
      end
      load_release_late <= load_release_reg;
      load_part_reg     <= load_up_reg - load_pend_reg;
      load_reg          <= load_part_reg - load_release_late;
    end
  end

  // Commit result and stop
  always @(posedge clk) begin
    if (rst) begin
      stop_valid    <= 1'b0;
      commit_done   <= 1'b0;
      status_port   <= {`CEC_PORT_W{1'b0}};
      status_result <= `CEC_COMMIT_IDLE;
      status_reason <= `CEC_REASON_NONE;
    end else begin
      stop_valid  <= finish_stop;
      commit_done <= finish;
      if (finish_stop) begin
        stop_port <= eval_port;
      end

      if (shadow_rd_en) begin
        status_port   <= commit_port;
        status_result <= `CEC_COMMIT_EVAL;
        status_reason <= `CEC_REASON_NONE;
      end

      if (finish) begin
        status_result <= fin_accept ? `CEC_COMMIT_ACCEPT : `CEC_COMMIT_REFUSE;
        status_reason <= fin_reason;
      end
    end
  end

  // Per-port run state
  // Mode off drops the run state at once and cancels a pending change.
  genvar p;
  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_port
      wire stop_here = finish_stop && (eval_port == p);
      wire config_here = finish_config && (eval_port == p);
      wire pend_here = pend_apply && (pend_port_reg == p);
      wire release_here = release_apply && (release_port == p);
      reg run_reg;
      reg stopping_reg;
      reg pending_reg;
      reg gen_reg;
      reg data_mode_reg;
      reg excess_live_reg;
      reg [SETTLE_W-1:0] settle_reg;

      always @(posedge clk) begin
        if (rst) begin
          run_reg         <= 1'b0;
          stopping_reg    <= 1'b0;
          pending_reg     <= 1'b0;
          gen_reg         <= 1'b0;
          data_mode_reg   <= 1'b0;
          excess_live_reg <= 1'b0;
        end else begin
          if (pend_here) begin
            pending_reg     <= 1'b0;
            excess_live_reg <= 1'b0;
          end
          if (release_here) begin
            stopping_reg <= 1'b0;
          end
          if (stop_here) begin
            run_reg      <= 1'b0;
            stopping_reg <= 1'b1;
            pending_reg  <= 1'b0;
          end
          if (config_here) begin
            run_reg         <= 1'b1;
            pending_reg     <= 1'b1;
            gen_reg         <= ~snap_gen;
            data_mode_reg   <= cand_mode == `CEC_MODE_DATA;
            excess_live_reg <= 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          settle_reg <= {SETTLE_W{1'b0}};
        end else if (stop_here) begin
          settle_reg <= `CEC_STOP_SETTLE;
        end else if (settle_reg != {SETTLE_W{1'b0}}) begin
          settle_reg <= settle_reg - 1'b1;
        end
      end

      assign run[p] = run_reg;
      assign stopping[p] = stopping_reg;
      assign pending[p] = pending_reg;
      assign gen[p] = gen_reg;
      assign excess_live[p] = excess_live_reg;
      assign settled[p] = settle_reg == {SETTLE_W{1'b0}};
      assign port_mode[p*`CEC_MODE_W+:`CEC_MODE_W] =
          !run_reg ? `CEC_MODE_OFF : data_mode_reg ? `CEC_MODE_DATA : `CEC_MODE_TRAIN;
    end
  endgenerate

  // Reserved entries and their overlap with the candidate
  genvar e;
  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_entry
      localparam integer OWNER_INDEX = e / 2;
      localparam [`CEC_PORT_W-1:0] OWNER = OWNER_INDEX[`CEC_PORT_W-1:0];
      localparam integer GEN_INDEX = e % 2;
      localparam [0:0] ENTRY_GEN = GEN_INDEX[0:0];
      wire fill = finish_config && (new_entry == e);
      wire retire_old = pend_apply && (pend_port_reg == OWNER) && (gen[OWNER_INDEX] != ENTRY_GEN);
      wire retire_all = release_apply && (release_port == OWNER);
      wire other_port = OWNER != eval_port;
      reg live_reg;
      reg hit_reg;
      reg [BASE_W-1:0] base_reg;
      reg [END_W-1:0] end_reg;
      reg [`CEC_LEN_W-1:0] len_reg;
      reg [PERIOD_W-1:0] period_reg;

      always @(posedge clk) begin
        if (rst) begin
          live_reg <= 1'b0;
        end else if (fill) begin
          live_reg <= 1'b1;
        end else if (retire_old || retire_all) begin
          live_reg <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (fill) begin
          base_reg   <= new_base_reg;
          end_reg    <= new_end_reg;
          len_reg    <= slot_len_reg[`CEC_LEN_W-1:0];
          period_reg <= cand_period;
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          hit_reg <= 1'b0;
        end else if (eval_state == EVAL_PLACE) begin
          hit_reg <= live_reg && other_port &&
                     ({1'b0, new_base_reg} < end_reg) && ({1'b0, base_reg} < new_end_reg);
        end
      end

      assign live[e] = live_reg;
      assign overlap_hit[e] = hit_reg;
      assign base_flat[e*BASE_W+:BASE_W] = base_reg;
      assign end_flat[e*END_W+:END_W] = end_reg;
      assign len_flat[e*`CEC_LEN_W+:`CEC_LEN_W] = len_reg;
      assign period_flat[e*PERIOD_W+:PERIOD_W] = period_reg;
    end
  endgenerate

  // Period read for the scheduler's ready events, from the entries' own copy
  reg [PERIOD_W-1:0] period_pick;
  reg [PERIOD_W-1:0] per_rd_reg;
  integer k;

  always @(*) begin
    period_pick = {PERIOD_W{1'b0}};
    for (k = 0; k < ENTRIES; k = k + 1) begin
      period_pick = period_pick |
          ({PERIOD_W{{per_rd_port, per_rd_gen} == k[ENTRY_W-1:0]}} & period_flat[k*PERIOD_W+:PERIOD_W]);
    end
  end

  always @(posedge clk) begin
    per_rd_reg <= period_pick;
  end

  // Active configuration copies
  // The RAM output is registered before it leaves for the scheduler, so the
  // data follows the address by two cycles.
  wire [`CEC_CFG_W-1:0] active_word = {
    slot_len_reg[`CEC_LEN_W-1:0], rows_reg[`CEC_ROW_W-1:0], cand_reg
  };
  wire [`CEC_CFG_W-1:0] active_rd_data;
  reg [`CEC_CFG_W-1:0] cfg_rd_reg;

  cec_ram_2p #(
      .WIDTH (`CEC_CFG_W),
      .DEPTH (ENTRIES),
      .ADDR_W(ENTRY_W)
  ) u_active_ram (
      .clk    (clk),
      .wr_en  (finish_config),
      .wr_addr(new_entry),
      .wr_data(active_word),
      .wr_mask({`CEC_CFG_W{1'b1}}),
      .rd_en  (1'b1),
      .rd_addr({cfg_rd_port, cfg_rd_gen}),
      .rd_data(active_rd_data)
  );

  always @(posedge clk) begin
    cfg_rd_reg <= active_rd_data;
  end

  assign cfg_rd_data = cfg_rd_reg;
  assign per_rd_data = per_rd_reg;
  assign load_value = load_reg;
  assign blocking_value = blocking_reg;
  assign port_run = run;
  assign port_gen = gen;
  assign port_pending = pending;
  assign port_stopping = stopping;

endmodule
