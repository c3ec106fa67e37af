// Commit evaluation steps, range and pool checks, and the commit result
//
// A commit reads the port's shadow word and table word, screens the candidate,
// then derives its rows, slot length and region and checks them against the
// parameter range, the alignment and the pool. The overlap, load and blocking
// answers of the neighbouring blocks join these flags in the decision, and an
// accepted configuration or stop leaves as a one-cycle strobe.
`include "cec_defs.vh"

module cec_ctrl_admit_eval #(
    parameter BASE_W      = `CEC_POOL_ADDR_W - $clog2(`CEC_REGION_ALIGN),
    parameter END_W       = BASE_W + 1,
    parameter TAPS_W      = `CEC_NEC_W + `CEC_NFF_W + `CEC_NFB_W,
    parameter PORT_WORD_W = END_W + BASE_W + `CEC_LOAD_W + TAPS_W,
    parameter SLOT_W      = `CEC_LEN_W + 1
) (
    input  wire                                        clk,
    input  wire                                        rst,
    input  wire                                        commit_start,
    input  wire [                     `CEC_PORT_W-1:0] commit_port,
    output wire                                        shadow_rd_en,
    output wire [                     `CEC_PORT_W-1:0] shadow_rd_port,
    input  wire [`CEC_CFG_W-`CEC_ROW_W-`CEC_LEN_W-1:0] shadow_word,
    input  wire                                        clear_done,
    input  wire [                  `CEC_NUM_PORTS-1:0] run,
    input  wire [                  `CEC_NUM_PORTS-1:0] stopping,
    input  wire [                  `CEC_NUM_PORTS-1:0] pending,
    input  wire [                  `CEC_NUM_PORTS-1:0] gen,
    input  wire [                     PORT_WORD_W-1:0] port_word,
    input  wire                                        u_done,
    input  wire                                        block_done,
    input  wire                                        load_bad,
    input  wire                                        block_bad,
    input  wire                                        overlap_any,
    output wire                                        evaluating,
    output reg                                         commit_done,
    output reg  [                     `CEC_PORT_W-1:0] status_port,
    output reg  [                                 1:0] status_result,
    output reg  [                   `CEC_REASON_W-1:0] status_reason,
    output reg                                         stop_valid,
    output reg  [                     `CEC_PORT_W-1:0] stop_port,
    output reg  [                     `CEC_PORT_W-1:0] eval_port,
    output wire [                       `CEC_PORT_W:0] new_entry,
    output reg  [`CEC_CFG_W-`CEC_ROW_W-`CEC_LEN_W-1:0] cand_reg,
    output wire [                          TAPS_W-1:0] cand_taps,
    output reg                                         snap_run,
    output reg                                         snap_gen,
    output reg  [                     `CEC_LOAD_W-1:0] snap_u,
    output wire [                      `CEC_ROW_W-1:0] rows,
    output reg  [                          SLOT_W-1:0] slot_len_reg,
    output reg  [                          BASE_W-1:0] new_base_reg,
    output reg  [                           END_W-1:0] new_end_reg,
    output wire                                        eval_place,
    output wire                                        eval_divide,
    output wire                                        eval_load,
    output wire                                        eval_decide,
    output wire                                        layout_bad,
    output wire                                        finish_config,
    output wire                                        finish_stop
);

  localparam LOAD_W = `CEC_LOAD_W;
  localparam PERIOD_W = `CEC_PERIOD_W;

  // Rows and slot length are formed one bit wider than stored, so that an
  // out-of-range candidate cannot wrap before RANGE refuses it
  localparam ROWS_W = `CEC_ROW_W + 1;

  // Regions are kept in units of the 16-word alignment
  localparam UNIT_SHIFT = $clog2(`CEC_REGION_ALIGN);
  localparam integer POOL_UNIT_COUNT = `CEC_POOL_WORDS / `CEC_REGION_ALIGN;
  localparam [END_W-1:0] POOL_UNITS = POOL_UNIT_COUNT[END_W-1:0];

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

  reg [3:0] eval_state;
  reg [ROWS_W-1:0] rows_reg;
  reg clearing_reg;
  reg snap_stopping;
  reg snap_pending;
  reg [TAPS_W-1:0] snap_taps;
  reg [BASE_W-1:0] snap_base;
  reg [END_W-1:0] snap_end;
  reg [ROWS_W-1:0] ec_rows_reg;
  reg [ROWS_W-1:0] ff_rows_reg;
  reg [ROWS_W-1:0] all_rows_reg;
  reg range_bad_reg;
  reg align_bad_reg;
  reg pool_bad_reg;
  reg taps_change_reg;
  reg inplace_bad_reg;
  reg fin_accept;
  reg [`CEC_REASON_W-1:0] fin_reason;
  reg [1:0] fin_kind;

  // Candidate fields
  wire [PERIOD_W-1:0] cand_period = cand_reg[`CEC_CFG_PERIOD];
  wire [`CEC_NEC_W-1:0] cand_nec = cand_reg[`CEC_CFG_NEC];
  wire [`CEC_NFF_W-1:0] cand_nff = cand_reg[`CEC_CFG_NFF];
  wire [`CEC_NFB_W-1:0] cand_nfb = cand_reg[`CEC_CFG_NFB];
  wire [`CEC_POOL_ADDR_W-1:0] cand_base = cand_reg[`CEC_CFG_BASE];
  wire [`CEC_MODE_W-1:0] cand_mode = cand_reg[`CEC_CFG_MODE];
  wire [`CEC_DECIM_W-1:0] cand_decim = cand_reg[`CEC_CFG_DECIM];

  assign cand_taps = {cand_nfb, cand_nff, cand_nec};
  assign new_entry = {eval_port, ~snap_gen};
  assign rows = rows_reg[`CEC_ROW_W-1:0];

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

  // Decision
  assign layout_bad = range_bad_reg || align_bad_reg || pool_bad_reg || inplace_bad_reg || overlap_any;

  reg [`CEC_REASON_W-1:0] decide_reason;
  always @(*) begin
    if (range_bad_reg) decide_reason = `CEC_REASON_RANGE;
    else if (align_bad_reg) decide_reason = `CEC_REASON_ALIGN;
    else if (pool_bad_reg) decide_reason = `CEC_REASON_POOL;
    else if (inplace_bad_reg) decide_reason = `CEC_REASON_INPLACE;
    else if (overlap_any) decide_reason = `CEC_REASON_OVERLAP;
    else if (load_bad) decide_reason = `CEC_REASON_LOAD;
    else if (block_bad) decide_reason = `CEC_REASON_BLOCKING;
    else decide_reason = `CEC_REASON_NONE;
  end

  wire finish = eval_state == EVAL_FINISH;
  wire finish_accept = finish && fin_accept;
  assign finish_config = finish_accept && (fin_kind != KIND_OFF);
  assign finish_stop   = finish_accept && (fin_kind == KIND_OFF) && snap_run;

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
      snap_u        <= port_word[TAPS_W+:LOAD_W];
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

    if (eval_state == EVAL_PLACE) begin
      inplace_bad_reg <= snap_run && taps_change_reg &&
                         ({1'b0, new_base_reg} < snap_end) && ({1'b0, snap_base} < new_end_reg);
    end
  end

  assign evaluating = eval_state != EVAL_IDLE;
  assign shadow_rd_en = commit_start && (eval_state == EVAL_IDLE);
  assign shadow_rd_port = commit_port;
  assign eval_place = eval_state == EVAL_PLACE;
  assign eval_divide = eval_state == EVAL_DIVIDE;
  assign eval_load = eval_state == EVAL_LOAD;
  assign eval_decide = eval_state == EVAL_DECIDE;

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

endmodule
