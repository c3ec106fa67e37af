// Commit evaluation, admission and port run state
//
// A commit reads the port's shadow word, screens it, derives its rows, slot
// length and region, and then runs two bit-serial dividers for its load and for
// the blocking term, so every evaluation ends well inside the commit latency.
// Overlap is found by comparators against every reserved region at once, and
// the longest slot and shortest period come from two pipelined trees. An
// accepted configuration is written into one of two active copies per port,
// selected by the port's generation bit.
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

  // Rows and slot length are formed one bit wider than stored, so that an
  // out-of-range candidate cannot wrap before RANGE refuses it
  localparam ROWS_W = `CEC_ROW_W + 1;
  localparam SLOT_W = `CEC_LEN_W + 1;
  localparam LOAD_SHIFT = 17;
  localparam NUM_W = SLOT_W + LOAD_SHIFT;
  localparam SETTLE_W = 3;

  localparam [3:0] EVAL_IDLE = 4'd0;
  localparam [3:0] EVAL_FETCH = 4'd1;
  localparam [3:0] EVAL_SCREEN = 4'd2;
  localparam [3:0] EVAL_ROWS = 4'd3;
  localparam [3:0] EVAL_REGION = 4'd4;
  localparam [3:0] EVAL_PLACE = 4'd5;
  localparam [3:0] EVAL_DIVIDE = 4'd6;
  localparam [3:0] EVAL_LOAD = 4'd7;
  localparam [3:0] EVAL_DECIDE = 4'd8;
  localparam [3:0] EVAL_FINISH = 4'd9;

  localparam [1:0] KIND_OFF = 2'd0;
  localparam [1:0] KIND_ENABLE = 2'd1;
  localparam [1:0] KIND_CHANGE = 2'd2;

  localparam [1:0] RELEASE_IDLE = 2'd0;
  localparam [1:0] RELEASE_FETCH = 2'd1;
  localparam [1:0] RELEASE_SUM = 2'd2;
  localparam [1:0] RELEASE_APPLY = 2'd3;

  // Port state
  reg [PORTS-1:0] run_reg;
  reg [PORTS-1:0] stopping_reg;
  reg [PORTS-1:0] pending_reg;
  reg [PORTS-1:0] gen_reg;
  reg [PORTS*`CEC_MODE_W-1:0] mode_reg;
  reg [PORTS*SETTLE_W-1:0] settle_reg;
  reg [PORTS*TAPS_W-1:0] taps_reg;
  reg [PORTS*LOAD_W-1:0] cur_u_reg;
  // A port is charged cur_u plus excess_u, the excess being held while a
  // change from a larger load is pending
  reg [PORTS*LOAD_W-1:0] excess_u_reg;
  reg [LOAD_W-1:0] load_reg;
  reg [LOAD_W-1:0] blocking_reg;

  // Reserved entries, two per port, indexed {port, generation}
  reg [ENTRIES-1:0] live_reg;
  reg [ENTRIES*BASE_W-1:0] base_reg;
  reg [ENTRIES*END_W-1:0] end_reg;
  reg [ENTRIES*`CEC_LEN_W-1:0] len_reg;
  reg [ENTRIES*PERIOD_W-1:0] period_reg;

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
  reg [ENTRIES-1:0] overlap_hit_reg;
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

  wire [ENTRY_W-1:0] eval_entry = {eval_port, gen_reg[eval_port]};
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
      .values(len_reg),
      .valid (live_reg),
      .result(tree_len)
  );

  cec_ctrl_tree #(
      .WIDTH   (PERIOD_W),
      .COUNT   (ENTRIES),
      .TAKE_MIN(1)
  ) u_period_tree (
      .clk   (clk),
      .rst   (rst),
      .values(period_reg),
      .valid (live_reg),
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

  // Overlap against every reserved entry of the other ports
  genvar e;
  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_overlap
      wire [BASE_W-1:0] other_base = base_reg[e*BASE_W+:BASE_W];
      wire [ END_W-1:0] other_end = end_reg[e*END_W+:END_W];
      localparam integer OWNER_INDEX = e / 2;
      localparam [`CEC_PORT_W-1:0] OWNER = OWNER_INDEX[`CEC_PORT_W-1:0];
      wire other_port = OWNER != eval_port;
      wire meets = ({1'b0, new_base_reg} < other_end) && ({1'b0, other_base} < new_end_reg);
      always @(posedge clk) begin
        if (rst) begin
          overlap_hit_reg[e] <= 1'b0;
        end else if (eval_state == EVAL_PLACE) begin
          overlap_hit_reg[e] <= live_reg[e] && other_port && meets;
        end
      end
    end
  endgenerate

  // Decision
  wire [LOAD_W+1:0] load_total = {1'b0, load_new_reg} + {2'b00, block_term_reg} +
                                 {2'b00, `CEC_GAP_RESERVE};
  wire load_bad = load_new_reg > {1'b0, `CEC_LOAD_LIMIT};
  wire block_bad = load_total > {2'b00, `CEC_LOAD_ONE};
  wire layout_bad = range_bad_reg || align_bad_reg || pool_bad_reg || inplace_bad_reg ||
                    (|overlap_hit_reg);

  reg [`CEC_REASON_W-1:0] decide_reason;
  always @(*) begin
    if (range_bad_reg) decide_reason = `CEC_REASON_RANGE;
    else if (align_bad_reg) decide_reason = `CEC_REASON_ALIGN;
    else if (pool_bad_reg) decide_reason = `CEC_REASON_POOL;
    else if (inplace_bad_reg) decide_reason = `CEC_REASON_INPLACE;
    else if (|overlap_hit_reg) decide_reason = `CEC_REASON_OVERLAP;
    else if (load_bad) decide_reason = `CEC_REASON_LOAD;
    else if (block_bad) decide_reason = `CEC_REASON_BLOCKING;
    else decide_reason = `CEC_REASON_NONE;
  end

  always @(posedge clk) begin
    if (rst) begin
      eval_state      <= EVAL_IDLE;
      eval_port       <= {`CEC_PORT_W{1'b0}};
      clearing_reg    <= 1'b0;
      snap_run        <= 1'b0;
      snap_stopping   <= 1'b0;
      snap_pending    <= 1'b0;
      snap_gen        <= 1'b0;
      snap_taps       <= {TAPS_W{1'b0}};
      snap_u          <= {LOAD_W{1'b0}};
      snap_base       <= {BASE_W{1'b0}};
      snap_end        <= {END_W{1'b0}};
      ff_rows_reg     <= {ROWS_W{1'b0}};
      all_rows_reg    <= {ROWS_W{1'b0}};
      rows_reg        <= {ROWS_W{1'b0}};
      slot_len_reg    <= {SLOT_W{1'b0}};
      new_base_reg    <= {BASE_W{1'b0}};
      new_end_reg     <= {END_W{1'b0}};
      range_bad_reg   <= 1'b0;
      align_bad_reg   <= 1'b0;
      pool_bad_reg    <= 1'b0;
      taps_change_reg <= 1'b0;
      inplace_bad_reg <= 1'b0;
      u_new_reg       <= {LOAD_W{1'b0}};
      excess_reg      <= {LOAD_W{1'b0}};
      block_term_reg  <= {LOAD_W{1'b0}};
      load_new_reg    <= {(LOAD_W + 1) {1'b0}};
      blocking_reg    <= {LOAD_W{1'b0}};
      fin_accept      <= 1'b0;
      fin_reason      <= `CEC_REASON_NONE;
      fin_kind        <= KIND_OFF;
    end else begin
      case (eval_state)
        EVAL_IDLE: begin
          if (commit_start) begin
            eval_state <= EVAL_FETCH;
            eval_port  <= commit_port;
          end
        end

        EVAL_FETCH: begin
          cand_reg      <= shadow_word;
          clearing_reg  <= !clear_done;
          snap_run      <= run_reg[eval_port];
          snap_stopping <= stopping_reg[eval_port];
          snap_pending  <= pending_reg[eval_port];
          snap_gen      <= gen_reg[eval_port];
          snap_taps     <= taps_reg[eval_port*TAPS_W+:TAPS_W];
          snap_u        <= cur_u_reg[eval_port*LOAD_W+:LOAD_W];
          snap_base     <= base_reg[eval_entry*BASE_W+:BASE_W];
          snap_end      <= end_reg[eval_entry*END_W+:END_W];
          eval_state    <= EVAL_SCREEN;
        end

        // Clearing, busy and mode off end the evaluation here
        EVAL_SCREEN: begin
          ec_rows_reg     <= nec_scaled[12+:ROWS_W];
          ff_rows_reg     <= {1'b0, nff_up[`CEC_NFF_W:1]};
          all_rows_reg    <= tap_sum[3+:ROWS_W];
          range_bad_reg   <= range_bad;
          align_bad_reg   <= cand_base[UNIT_SHIFT-1:0] != {UNIT_SHIFT{1'b0}};
          taps_change_reg <= cand_taps != snap_taps;
          fin_kind        <= snap_run ? KIND_CHANGE : KIND_ENABLE;
          eval_state      <= EVAL_FINISH;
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
          rows_reg   <= rows_max;
          eval_state <= EVAL_REGION;
        end

        EVAL_REGION: begin
          slot_len_reg <= slot_len;
          new_base_reg <= region_base;
          new_end_reg  <= region_end;
          pool_bad_reg <= region_end > POOL_UNITS;
          eval_state   <= EVAL_PLACE;
        end

        // The trees trail the entries by four cycles, and PLACE comes at least
        // six cycles after the previous accept, so their results are settled
        EVAL_PLACE: begin
          inplace_bad_reg <= snap_run && taps_change_reg &&
                             ({1'b0, new_base_reg} < snap_end) && ({1'b0, snap_base} < new_end_reg);
          eval_state <= EVAL_DIVIDE;
        end

        EVAL_DIVIDE: begin
          if (u_done && block_done) begin
            u_new_reg      <= u_quotient;
            block_term_reg <= block_quotient;
            if (!snap_run) begin
              excess_reg <= u_quotient;
            end else if (u_quotient > snap_u) begin
              excess_reg <= u_quotient - snap_u;
            end else begin
              excess_reg <= {LOAD_W{1'b0}};
            end
            eval_state <= EVAL_LOAD;
          end
        end

        EVAL_LOAD: begin
          load_new_reg <= {1'b0, load_reg} + {1'b0, excess_reg};
          surplus_reg  <= (snap_run && (snap_u > u_new_reg)) ? snap_u - u_new_reg : {LOAD_W{1'b0}};
          eval_state   <= EVAL_DECIDE;
        end

        EVAL_DECIDE: begin
          fin_accept <= decide_reason == `CEC_REASON_NONE;
          fin_reason <= decide_reason;
          if (!layout_bad) begin
            blocking_reg <= block_term_reg;
          end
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
  wire pend_hit = issue_valid_reg && pending_reg[issue_port_reg] && !pend_repeat &&
                  (gen_reg[issue_port_reg] == issue_gen_reg);
  wire pend_apply = pend_valid_reg;

  always @(posedge clk) begin
    if (rst) begin
      issue_valid_reg <= 1'b0;
      issue_gen_reg   <= 1'b0;
      pend_valid_reg  <= 1'b0;
      pend_port_reg   <= {`CEC_PORT_W{1'b0}};
      pend_delta_reg  <= {LOAD_W{1'b0}};
    end else begin
      issue_valid_reg <= issue_valid;
      issue_port_reg  <= issue_port;
      issue_gen_reg   <= issue_gen;
      pend_valid_reg  <= pend_hit;
      pend_port_reg   <= issue_port_reg;
      pend_delta_reg  <= excess_u_reg[issue_port_reg*LOAD_W+:LOAD_W];
    end
  end

  // Release of stopped ports, one at a time
  reg [1:0] release_state;
  reg [`CEC_PORT_W-1:0] release_port;
  reg [LOAD_W-1:0] release_cur;
  reg [LOAD_W-1:0] release_excess;
  reg [LOAD_W-1:0] release_charge;
  reg [PORTS-1:0] release_ready;
  wire [`CEC_PORT_W-1:0] release_pick;
  integer p;

  always @(*) begin
    for (p = 0; p < PORTS; p = p + 1) begin
      release_ready[p] = stopping_reg[p] && !port_active[p] &&
                         (settle_reg[p*SETTLE_W+:SETTLE_W] == {SETTLE_W{1'b0}});
    end
  end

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

  wire release_apply = release_state == RELEASE_APPLY;

  always @(posedge clk) begin
    if (rst) begin
      release_state  <= RELEASE_IDLE;
      release_port   <= {`CEC_PORT_W{1'b0}};
      release_excess <= {LOAD_W{1'b0}};
      release_charge <= {LOAD_W{1'b0}};
    end else begin
      case (release_state)
        RELEASE_IDLE: begin
          if (pick_found[0]) begin
            release_port  <= release_pick;
            release_state <= RELEASE_FETCH;
          end
        end
        RELEASE_FETCH: begin
          release_cur    <= cur_u_reg[release_port*LOAD_W+:LOAD_W];
          release_excess <= excess_u_reg[release_port*LOAD_W+:LOAD_W];
          release_state  <= RELEASE_SUM;
        end
        RELEASE_SUM: begin
          release_charge <= release_cur + release_excess;
          release_state  <= RELEASE_APPLY;
        end
        default: begin
          release_state <= RELEASE_IDLE;
        end
      endcase
    end
  end

  // Port state updates
  wire finish = eval_state == EVAL_FINISH;
  wire finish_accept = finish && fin_accept;
  wire finish_config = finish_accept && (fin_kind != KIND_OFF);
  wire finish_stop = finish_accept && (fin_kind == KIND_OFF) && snap_run;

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

  always @(posedge clk) begin
    if (rst) begin
      run_reg       <= {PORTS{1'b0}};
      stopping_reg  <= {PORTS{1'b0}};
      pending_reg   <= {PORTS{1'b0}};
      gen_reg       <= {PORTS{1'b0}};
      mode_reg      <= {(PORTS * `CEC_MODE_W) {1'b0}};
      settle_reg    <= {(PORTS * SETTLE_W) {1'b0}};
      taps_reg      <= {(PORTS * TAPS_W) {1'b0}};
      cur_u_reg     <= {(PORTS * LOAD_W) {1'b0}};
      excess_u_reg  <= {(PORTS * LOAD_W) {1'b0}};
      live_reg      <= {ENTRIES{1'b0}};
      base_reg      <= {(ENTRIES * BASE_W) {1'b0}};
      end_reg       <= {(ENTRIES * END_W) {1'b0}};
      len_reg       <= {(ENTRIES * `CEC_LEN_W) {1'b0}};
      period_reg    <= {(ENTRIES * PERIOD_W) {1'b0}};
      stop_valid    <= 1'b0;
      commit_done   <= 1'b0;
      status_port   <= {`CEC_PORT_W{1'b0}};
      status_result <= `CEC_COMMIT_IDLE;
      status_reason <= `CEC_REASON_NONE;
    end else begin
      stop_valid  <= 1'b0;
      commit_done <= 1'b0;

      for (p = 0; p < PORTS; p = p + 1) begin
        if (settle_reg[p*SETTLE_W+:SETTLE_W] != {SETTLE_W{1'b0}}) begin
          settle_reg[p*SETTLE_W+:SETTLE_W] <= settle_reg[p*SETTLE_W+:SETTLE_W] - 1'b1;
        end
      end

      if (pend_apply) begin
        pending_reg[pend_port_reg] <= 1'b0;
        live_reg[{pend_port_reg, ~gen_reg[pend_port_reg]}] <= 1'b0;
        excess_u_reg[pend_port_reg*LOAD_W+:LOAD_W] <= {LOAD_W{1'b0}};
      end

      if (release_apply) begin
        stopping_reg[release_port] <= 1'b0;
        live_reg[{release_port, 1'b0}] <= 1'b0;
        live_reg[{release_port, 1'b1}] <= 1'b0;
      end

      if (commit_start && (eval_state == EVAL_IDLE)) begin
        status_port   <= commit_port;
        status_result <= `CEC_COMMIT_EVAL;
        status_reason <= `CEC_REASON_NONE;
      end

      if (finish) begin
        status_result <= fin_accept ? `CEC_COMMIT_ACCEPT : `CEC_COMMIT_REFUSE;
        status_reason <= fin_reason;
        commit_done   <= 1'b1;
      end

      // Mode off drops the run state at once and cancels a pending change
      if (finish_stop) begin
        run_reg[eval_port] <= 1'b0;
        stopping_reg[eval_port] <= 1'b1;
        pending_reg[eval_port] <= 1'b0;
        mode_reg[eval_port*`CEC_MODE_W+:`CEC_MODE_W] <= `CEC_MODE_OFF;
        settle_reg[eval_port*SETTLE_W+:SETTLE_W] <= `CEC_STOP_SETTLE;
        stop_valid <= 1'b1;
        stop_port <= eval_port;
      end

      if (finish_config) begin
        run_reg[eval_port] <= 1'b1;
        pending_reg[eval_port] <= 1'b1;
        gen_reg[eval_port] <= ~snap_gen;
        mode_reg[eval_port*`CEC_MODE_W+:`CEC_MODE_W] <= cand_mode;
        taps_reg[eval_port*TAPS_W+:TAPS_W] <= cand_taps;
        cur_u_reg[eval_port*LOAD_W+:LOAD_W] <= u_new_reg;
        excess_u_reg[eval_port*LOAD_W+:LOAD_W] <= surplus_reg;
        live_reg[new_entry] <= 1'b1;
        base_reg[new_entry*BASE_W+:BASE_W] <= new_base_reg;
        end_reg[new_entry*END_W+:END_W] <= new_end_reg;
        len_reg[new_entry*`CEC_LEN_W+:`CEC_LEN_W] <= slot_len_reg[`CEC_LEN_W-1:0];
        period_reg[new_entry*PERIOD_W+:PERIOD_W] <= cand_period;
      end

    end
  end

  // Active configuration copies
  wire [`CEC_CFG_W-1:0] active_word = {
    slot_len_reg[`CEC_LEN_W-1:0], rows_reg[`CEC_ROW_W-1:0], cand_reg
  };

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
      .rd_data(cfg_rd_data)
  );

  cec_ram_2p #(
      .WIDTH (PERIOD_W),
      .DEPTH (ENTRIES),
      .ADDR_W(ENTRY_W)
  ) u_period_ram (
      .clk    (clk),
      .wr_en  (finish_config),
      .wr_addr(new_entry),
      .wr_data(cand_period),
      .wr_mask({PERIOD_W{1'b1}}),
      .rd_en  (1'b1),
      .rd_addr({per_rd_port, per_rd_gen}),
      .rd_data(per_rd_data)
  );

  assign load_value = load_reg;
  assign blocking_value = blocking_reg;
  assign port_run = run_reg;
  assign port_gen = gen_reg;
  assign port_pending = pending_reg;
  assign port_stopping = stopping_reg;
  assign port_mode = mode_reg;

endmodule
