// Assertions for the adaptation unit

`include "cec_defs.vh"

module cec_adapt_chk (
    input wire                                  clk,
    input wire                                  rst,
    input wire                                  slot_valid,
    // Only the phase, history-only, freeze and held-tap fields are checked here.
    // verilator lint_off UNUSEDSIGNAL
    input wire [               `CEC_DESC_W-1:0] slot_desc,
    // verilator lint_on UNUSEDSIGNAL
    input wire                                  row_valid,
    input wire                                  row_phase,
    input wire [                `CEC_ROW_W-1:0] row_index,
    input wire [          `CEC_POOL_ADDR_W-1:0] row_addr,
    input wire [`CEC_ROW_WORDS*`CEC_KIND_W-1:0] row_kind,
    input wire                                  fbs_valid,
    input wire                                  fbs_phase,
    input wire                                  wb_valid,
    input wire [          `CEC_POOL_ADDR_W-1:0] wb_addr,
    input wire [            `CEC_ROW_WORDS-1:0] wb_mask,
    input wire                                  sat_valid,
    input wire                                  job_bus,
    input wire                                  job_hold1,
    input wire                                  job_hold2,
    input wire [                           3:0] held,
    input wire                                  first_last_stage,
    input wire [            `CEC_ROW_WORDS-1:0] first_word
);

  localparam int WORDS = `CEC_ROW_WORDS;
  localparam int KIND_W = `CEC_KIND_W;
  localparam int ADDR_W = `CEC_POOL_ADDR_W;
  localparam int FLIGHT = `CEC_WB_DELAY - `CEC_ROW_LAT;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // Cycles since reset, so that no property looks back across it
  logic [1:0] since_reset;

  always_ff @(posedge clk) begin
    if (rst) since_reset <= 2'd0;
    else if (since_reset != 2'd3) since_reset <= since_reset + 2'd1;
  end

  // Freeze bits of each phase's slot
  wire normal_slot = slot_valid && !slot_desc[`CEC_DESC_HIST_ONLY];
  logic [`CEC_FREEZE_W-1:0] freeze_q[2];
  logic hold_q[2];
  logic pll_q[2];
  logic [`CEC_NFF_W-1:0] ref_q[2];

  always_ff @(posedge clk) begin
    if (normal_slot) begin
      freeze_q[slot_desc[`CEC_DESC_PHASE]] <= slot_desc[`CEC_CFG_FREEZE];
      hold_q[slot_desc[`CEC_DESC_PHASE]] <= slot_desc[`CEC_CFG_HOLD] &&
          slot_desc[`CEC_CFG_MODE] == `CEC_MODE_DATA;
      pll_q[slot_desc[`CEC_DESC_PHASE]] <= slot_desc[`CEC_CFG_PLL_ON];
      ref_q[slot_desc[`CEC_DESC_PHASE]] <= slot_desc[`CEC_CFG_REF];
    end
  end

  // Words of the bus row that must not be written
  logic [WORDS-1:0] keep_out;
  logic [WORDS-1:0] kind_misplaced;

  always_comb begin
    for (int w = 0; w < WORDS; w++) begin
      logic [KIND_W-1:0] kind;
      logic [`CEC_FREEZE_W-1:0] freeze;
      int tap;
      logic held_tap;
      kind = row_kind[w*KIND_W+:KIND_W];
      freeze = freeze_q[row_phase];
      tap = 2 * int'(row_index) + w - `CEC_EC_PER_ROW;
      held_tap = hold_q[row_phase] && (tap == int'(ref_q[row_phase]) ||
          (pll_q[row_phase] && tap < int'(ref_q[row_phase])));
      keep_out[w] = (kind == `CEC_KIND_PAD) ||
          (kind == `CEC_KIND_FF && held_tap) ||
          (kind == `CEC_KIND_EC && freeze[`CEC_FREEZE_EC]) ||
          (kind == `CEC_KIND_FF && freeze[`CEC_FREEZE_FF]) ||
          (kind == `CEC_KIND_FB && freeze[`CEC_FREEZE_FB]);
      kind_misplaced[w] = (w < `CEC_EC_PER_ROW) ? (kind == `CEC_KIND_FF) : (kind == `CEC_KIND_EC);
    end
  end

  // Rows between the bus and their write-back
  logic [FLIGHT-1:0] flight_valid;
  logic [ADDR_W-1:0] flight_addr[FLIGHT];
  logic [WORDS-1:0] flight_keep_out[FLIGHT];

  always_ff @(posedge clk) begin
    if (rst) flight_valid <= '0;
    else flight_valid <= {flight_valid[FLIGHT-2:0], row_valid};
    flight_addr[0] <= row_addr;
    flight_keep_out[0] <= keep_out;
    for (int i = 1; i < FLIGHT; i++) begin
      flight_addr[i] <= flight_addr[i-1];
      flight_keep_out[i] <= flight_keep_out[i-1];
    end
  end

  // Write-back port
  wb_exactly_after_read :
  assert property (wb_valid == flight_valid[FLIGHT-1]);
  wb_addr_of_row :
  assert property (wb_valid |-> wb_addr == flight_addr[FLIGHT-1]);
  wb_mask_skips_pad_and_frozen :
  assert property (wb_valid |-> (wb_mask & flight_keep_out[FLIGHT-1]) == '0);
  wb_mask_covers_live_words :
  assert property (wb_valid |-> (wb_mask | flight_keep_out[FLIGHT-1]) == '1);
  sat_with_write_back :
  assert property (sat_valid |-> wb_valid);

  // One lane pass per cycle
  lane_pass_unique :
  assert property ($onehot0({job_bus, job_hold1, job_hold2}));
  held_flag_matches :
  assert property (held == {4{job_hold1 || job_hold2}});

  // Per-word copies of the accumulate select
  first_word_copies :
  assert property (since_reset != 2'd0 |-> first_word == {WORDS{$past(first_last_stage)}});

  // Inputs: feedback state two cycles after a normal slot, legal word kinds
  fbs_after_slot :
  assert property (since_reset >= 2'd2 && $past(
      normal_slot, 2
  ) |-> fbs_valid && fbs_phase == $past(
      slot_desc[`CEC_DESC_PHASE], 2
  ));
  fbs_only_after_slot :
  assert property (fbs_valid |-> since_reset >= 2'd2 && $past(normal_slot, 2));
  row_kinds_in_place :
  assert property (row_valid |-> kind_misplaced == '0);

endmodule

bind cec_adapt cec_adapt_chk u_adapt_chk (
    .clk             (clk),
    .rst             (rst),
    .slot_valid      (slot_valid),
    .slot_desc       (slot_desc),
    .row_valid       (row_valid),
    .row_phase       (row_phase),
    .row_index       (row_index),
    .row_addr        (row_addr),
    .row_kind        (row_kind),
    .fbs_valid       (fbs_valid),
    .fbs_phase       (fbs_phase),
    .wb_valid        (wb_valid),
    .wb_addr         (wb_addr),
    .wb_mask         (wb_mask),
    .sat_valid       (sat_valid),
    .job_bus         (u_source.job_bus),
    .job_hold1       (u_source.job_hold1),
    .job_hold2       (u_source.job_hold2),
    .held            (u_source.held_reg),
    .first_last_stage(u_source.first_pipe_reg[2]),
    .first_word      (u_source.first_word_reg)
);
