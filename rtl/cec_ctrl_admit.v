// Commit evaluation, admission and port run state
//
// A commit is evaluated in steps by the evaluation block, which asks the
// reserved entries for overlap and the load block for its load and blocking
// terms. The longest slot and shortest period over the entries come from two
// pipelined trees, and an accepted configuration is written into the port
// table, the reserved entries and the active copy of its new generation. The
// parent only connects these blocks, so each of them can be laid out alone.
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
    output wire                                        chg_valid,
    output wire [                     `CEC_PORT_W-1:0] chg_port,
    output wire [                   `CEC_PERIOD_W-1:0] chg_period,
    output wire                                        evaluating,
    output wire                                        commit_done,
    output wire [                     `CEC_PORT_W-1:0] status_port,
    output wire [                                 1:0] status_result,
    output wire [                   `CEC_REASON_W-1:0] status_reason,
    output wire [                     `CEC_LOAD_W-1:0] load_value,
    output wire [                     `CEC_LOAD_W-1:0] blocking_value,
    output wire [                  `CEC_NUM_PORTS-1:0] port_run,
    output wire [                  `CEC_NUM_PORTS-1:0] port_gen,
    output wire [                  `CEC_NUM_PORTS-1:0] port_pending,
    output wire [                  `CEC_NUM_PORTS-1:0] port_stopping,
    output wire [      `CEC_NUM_PORTS*`CEC_MODE_W-1:0] port_mode,
    output wire                                        stop_valid,
    output wire [                     `CEC_PORT_W-1:0] stop_port
);

  localparam SHADOW_W = `CEC_CFG_W - `CEC_ROW_W - `CEC_LEN_W;
  localparam PORTS = `CEC_NUM_PORTS;
  localparam ENTRIES = 2 * `CEC_NUM_PORTS;
  localparam TAPS_W = `CEC_NEC_W + `CEC_NFF_W + `CEC_NFB_W;
  localparam LOAD_W = `CEC_LOAD_W;
  localparam PERIOD_W = `CEC_PERIOD_W;
  localparam BASE_W = `CEC_POOL_ADDR_W - $clog2(`CEC_REGION_ALIGN);
  localparam END_W = BASE_W + 1;
  localparam PORT_WORD_W = END_W + BASE_W + LOAD_W + TAPS_W;
  localparam SLOT_W = `CEC_LEN_W + 1;

  // Port state
  wire [PORTS-1:0] run;
  wire [PORTS-1:0] stopping;
  wire [PORTS-1:0] pending;
  wire [PORTS-1:0] gen;
  wire pend_apply;
  wire [`CEC_PORT_W-1:0] pend_port;
  wire [LOAD_W-1:0] pend_delta;
  wire release_read;
  wire [`CEC_PORT_W-1:0] release_port;
  wire release_apply;
  wire [LOAD_W-1:0] release_charge;

  // Tables
  wire [PORT_WORD_W-1:0] port_word;
  wire [LOAD_W-1:0] excess_word;

  // Evaluation
  wire [`CEC_PORT_W-1:0] eval_port;
  wire [`CEC_PORT_W:0] new_entry;
  wire [SHADOW_W-1:0] candidate;
  wire [TAPS_W-1:0] cand_taps;
  wire snap_run;
  wire snap_gen;
  wire [LOAD_W-1:0] snap_u;
  wire [`CEC_ROW_W-1:0] rows;
  wire [SLOT_W-1:0] slot_len;
  wire [BASE_W-1:0] new_base;
  wire [END_W-1:0] new_end;
  wire eval_place;
  wire eval_divide;
  wire eval_load;
  wire eval_decide;
  wire layout_bad;
  wire finish_config;
  wire finish_stop;

  // Load terms
  wire u_done;
  wire block_done;
  wire [LOAD_W-1:0] u_new;
  wire [`CEC_LEN_W-1:0] old_len;
  wire [PERIOD_W-1:0] old_period;
  wire [LOAD_W-1:0] surplus;
  wire load_bad;
  wire block_bad;

  // Reserved entries
  wire [ENTRIES-1:0] live;
  wire [ENTRIES*`CEC_LEN_W-1:0] len_flat;
  wire [ENTRIES*PERIOD_W-1:0] period_flat;
  wire overlap_any;
  wire [`CEC_LEN_W-1:0] tree_len;
  wire [PERIOD_W-1:0] tree_period;

  cec_ctrl_admit_eval u_eval (
      .clk           (clk),
      .rst           (rst),
      .commit_start  (commit_start),
      .commit_port   (commit_port),
      .shadow_rd_en  (shadow_rd_en),
      .shadow_rd_port(shadow_rd_port),
      .shadow_word   (shadow_word),
      .clear_done    (clear_done),
      .run           (run),
      .stopping      (stopping),
      .pending       (pending),
      .gen           (gen),
      .port_word     (port_word),
      .u_done        (u_done),
      .block_done    (block_done),
      .load_bad      (load_bad),
      .block_bad     (block_bad),
      .overlap_any   (overlap_any),
      .evaluating    (evaluating),
      .commit_done   (commit_done),
      .status_port   (status_port),
      .status_result (status_result),
      .status_reason (status_reason),
      .stop_valid    (stop_valid),
      .stop_port     (stop_port),
      .eval_port     (eval_port),
      .new_entry     (new_entry),
      .cand_reg      (candidate),
      .cand_taps     (cand_taps),
      .snap_run      (snap_run),
      .snap_gen      (snap_gen),
      .snap_u        (snap_u),
      .rows          (rows),
      .slot_len_reg  (slot_len),
      .new_base_reg  (new_base),
      .new_end_reg   (new_end),
      .eval_place    (eval_place),
      .eval_divide   (eval_divide),
      .eval_load     (eval_load),
      .eval_decide   (eval_decide),
      .layout_bad    (layout_bad),
      .finish_config (finish_config),
      .finish_stop   (finish_stop)
  );

  cec_ctrl_admit_load u_load (
      .clk           (clk),
      .rst           (rst),
      .eval_place    (eval_place),
      .eval_divide   (eval_divide),
      .eval_load     (eval_load),
      .eval_decide   (eval_decide),
      .layout_bad    (layout_bad),
      .slot_len_reg  (slot_len),
      .cand_period   (candidate[`CEC_CFG_PERIOD]),
      .tree_len      (tree_len),
      .tree_period   (tree_period),
      .snap_run      (snap_run),
      .snap_u        (snap_u),
      .old_len       (old_len),
      .old_period    (old_period),
      .finish_config (finish_config),
      .pend_apply    (pend_apply),
      .pend_delta    (pend_delta),
      .release_apply (release_apply),
      .release_charge(release_charge),
      .u_done        (u_done),
      .block_done    (block_done),
      .u_new_reg     (u_new),
      .surplus_reg   (surplus),
      .load_bad      (load_bad),
      .block_bad     (block_bad),
      .load_value    (load_value),
      .blocking_value(blocking_value)
  );

  cec_ctrl_admit_tables u_tables (
      .clk          (clk),
      .shadow_rd_en (shadow_rd_en),
      .commit_port  (commit_port),
      .issue_valid  (issue_valid),
      .issue_port   (issue_port),
      .release_read (release_read),
      .release_port (release_port),
      .finish_config(finish_config),
      .eval_port    (eval_port),
      .new_end      (new_end),
      .new_base     (new_base),
      .u_new        (u_new),
      .cand_taps    (cand_taps),
      .surplus      (surplus),
      .port_word    (port_word),
      .excess_word  (excess_word)
  );

  cec_ctrl_admit_ports u_ports (
      .clk           (clk),
      .rst           (rst),
      .shadow_rd_en  (shadow_rd_en),
      .issue_valid   (issue_valid),
      .issue_port    (issue_port),
      .issue_gen     (issue_gen),
      .port_active   (port_active),
      .finish_config (finish_config),
      .finish_stop   (finish_stop),
      .eval_port     (eval_port),
      .snap_gen      (snap_gen),
      .cand_mode     (candidate[`CEC_CFG_MODE]),
      .port_word_u   (port_word[TAPS_W+:LOAD_W]),
      .excess_word   (excess_word),
      .run           (run),
      .stopping      (stopping),
      .pending       (pending),
      .gen           (gen),
      .port_mode     (port_mode),
      .pend_apply    (pend_apply),
      .pend_port_reg (pend_port),
      .pend_delta_reg(pend_delta),
      .release_read  (release_read),
      .release_port  (release_port),
      .release_apply (release_apply),
      .release_charge(release_charge)
  );

  cec_ctrl_admit_entries u_entries (
      .clk            (clk),
      .rst            (rst),
      .finish_config  (finish_config),
      .new_entry      (new_entry),
      .eval_port      (eval_port),
      .eval_place     (eval_place),
      .new_base_reg   (new_base),
      .new_end_reg    (new_end),
      .slot_len       (slot_len[`CEC_LEN_W-1:0]),
      .cand_period    (candidate[`CEC_CFG_PERIOD]),
      .gen            (gen),
      .pend_apply     (pend_apply),
      .pend_port_reg  (pend_port),
      .release_apply  (release_apply),
      .release_port   (release_port),
      .per_rd_port    (per_rd_port),
      .per_rd_gen     (per_rd_gen),
      .live           (live),
      .len_flat       (len_flat),
      .period_flat    (period_flat),
      .overlap_any    (overlap_any),
      .eval_old_len   (old_len),
      .eval_old_period(old_period),
      .per_rd_data    (per_rd_data)
  );

  // Longest slot and shortest period over the reserved entries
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

  cec_ctrl_admit_active u_active (
      .clk          (clk),
      .finish_config(finish_config),
      .new_entry    (new_entry),
      .cand_reg     (candidate),
      .rows         (rows),
      .slot_len     (slot_len[`CEC_LEN_W-1:0]),
      .cfg_rd_port  (cfg_rd_port),
      .cfg_rd_gen   (cfg_rd_gen),
      .cfg_rd_data  (cfg_rd_data)
  );

  // Accepted configurations, for the scheduler's pull of waiting blocks
  assign chg_valid = finish_config;
  assign chg_port = eval_port;
  assign chg_period = candidate[`CEC_CFG_PERIOD];

  assign port_run = run;
  assign port_gen = gen;
  assign port_pending = pending;
  assign port_stopping = stopping;

endmodule
