// Load and blocking terms of a commit, and the running utilization sum
//
// Three bit-serial dividers give the candidate's load, its load while the change
// is pending and the blocking term. A pending change is charged the longer slot
// at the shorter period of its two configurations, because the scheduler gives
// every block of the port the deadline of the shorter period until the change
// lands. The load is charged as an excess over the port's current term, and U is kept
// as three running sums of charges, pending ends and releases, so that every
// update needs one adder. BLOCKING keeps the term of the last evaluation that
// passed the layout checks.
`include "cec_defs.vh"

module cec_ctrl_admit_load #(
    parameter SLOT_W = `CEC_LEN_W + 1
) (
    input  wire                     clk,
    input  wire                     rst,
    input  wire                     eval_place,
    input  wire                     eval_divide,
    input  wire                     eval_load,
    input  wire                     eval_decide,
    input  wire                     layout_bad,
    input  wire [       SLOT_W-1:0] slot_len_reg,
    input  wire [`CEC_PERIOD_W-1:0] cand_period,
    input  wire [   `CEC_LEN_W-1:0] tree_len,
    input  wire [`CEC_PERIOD_W-1:0] tree_period,
    input  wire                     snap_run,
    input  wire [  `CEC_LOAD_W-1:0] snap_u,
    input  wire [   `CEC_LEN_W-1:0] old_len,
    input  wire [`CEC_PERIOD_W-1:0] old_period,
    input  wire                     finish_config,
    input  wire                     pend_apply,
    input  wire [  `CEC_LOAD_W-1:0] pend_delta,
    input  wire                     release_apply,
    input  wire [  `CEC_LOAD_W-1:0] release_charge,
    output wire                     u_done,
    output wire                     block_done,
    output reg  [  `CEC_LOAD_W-1:0] u_new_reg,
    output reg  [  `CEC_LOAD_W-1:0] surplus_reg,
    output wire                     load_bad,
    output wire                     block_bad,
    output wire [  `CEC_LOAD_W-1:0] load_value,
    output wire [  `CEC_LOAD_W-1:0] blocking_value
);

  localparam LOAD_W = `CEC_LOAD_W;
  localparam PERIOD_W = `CEC_PERIOD_W;
  localparam LOAD_SHIFT = 17;
  localparam NUM_W = SLOT_W + LOAD_SHIFT;

  reg [LOAD_W-1:0] load_reg;
  reg [LOAD_W-1:0] blocking_reg;
  reg [LOAD_W-1:0] excess_reg;
  reg [LOAD_W-1:0] block_term_reg;
  reg [LOAD_W:0] load_new_reg;

  // A change is charged the larger of its old and new slot, and the tree
  // already holds the old one, so taking the new one in covers both cases
  wire [SLOT_W-1:0] slot_max = ({1'b0, tree_len} > slot_len_reg) ? {1'b0, tree_len} : slot_len_reg;
  wire [SLOT_W-1:0] slot_lead = slot_max + `CEC_BLOCK_LEAD;
  wire [PERIOD_W-1:0] period_min = (tree_period < cand_period) ? tree_period : cand_period;

  // Slot and period charged while the change is pending
  wire [SLOT_W-1:0] pend_len = (snap_run && ({1'b0, old_len} > slot_len_reg)) ? {1'b0, old_len} : slot_len_reg;
  wire [PERIOD_W-1:0] pend_period = (snap_run && (old_period < cand_period)) ? old_period : cand_period;

  // Load and blocking dividers
  // The trees trail the entries by four cycles, and PLACE comes at least seven
  // cycles after the previous accept, so their results are settled at the start.
  wire [LOAD_W-1:0] u_quotient;
  wire [LOAD_W-1:0] pend_quotient;
  wire [LOAD_W-1:0] block_quotient;
  wire u_div_done;
  wire pend_done;

  cec_ctrl_div #(
      .NUM_W(NUM_W),
      .DEN_W(PERIOD_W),
      .QUO_W(LOAD_W)
  ) u_load_div (
      .clk        (clk),
      .rst        (rst),
      .start      (eval_place),
      .numerator  ({slot_len_reg, {LOAD_SHIFT{1'b0}}}),
      .denominator(cand_period),
      .done       (u_div_done),
      .quotient   (u_quotient)
  );

  cec_ctrl_div #(
      .NUM_W(NUM_W),
      .DEN_W(PERIOD_W),
      .QUO_W(LOAD_W)
  ) u_pend_div (
      .clk        (clk),
      .rst        (rst),
      .start      (eval_place),
      .numerator  ({pend_len, {LOAD_SHIFT{1'b0}}}),
      .denominator(pend_period),
      .done       (pend_done),
      .quotient   (pend_quotient)
  );

  assign u_done = u_div_done && pend_done;

  cec_ctrl_div #(
      .NUM_W(NUM_W),
      .DEN_W(PERIOD_W),
      .QUO_W(LOAD_W)
  ) u_block_div (
      .clk        (clk),
      .rst        (rst),
      .start      (eval_place),
      .numerator  ({slot_lead, {LOAD_SHIFT{1'b0}}}),
      .denominator(period_min),
      .done       (block_done),
      .quotient   (block_quotient)
  );

  // Terms of the candidate
  reg [LOAD_W-1:0] u_pend_reg;

  always @(posedge clk) begin
    if (eval_divide && u_done && block_done) begin
      u_new_reg      <= u_quotient;
      u_pend_reg     <= pend_quotient;
      block_term_reg <= block_quotient;
      if (!snap_run) begin
        excess_reg <= pend_quotient;
      end else if (pend_quotient > snap_u) begin
        excess_reg <= pend_quotient - snap_u;
      end else begin
        excess_reg <= {LOAD_W{1'b0}};
      end
    end

    if (eval_load) begin
      load_new_reg <= {1'b0, load_reg} + {1'b0, excess_reg};
      surplus_reg  <= (u_pend_reg > u_new_reg) ? u_pend_reg - u_new_reg : {LOAD_W{1'b0}};
    end
  end

  // Load checks
  wire [LOAD_W+1:0] load_total = {1'b0, load_new_reg} + {2'b00, block_term_reg} +
                                 {2'b00, `CEC_GAP_RESERVE};
  assign load_bad  = load_new_reg > {1'b0, `CEC_LOAD_LIMIT};
  assign block_bad = load_total > {2'b00, `CEC_LOAD_ONE};

  // BLOCKING shows the term of the last evaluation that reached the load checks
  always @(posedge clk) begin
    if (rst) begin
      blocking_reg <= {LOAD_W{1'b0}};
    end else if (eval_decide && !layout_bad) begin
      blocking_reg <= block_term_reg;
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
        load_pend_reg <= load_pend_reg + pend_delta;
      end
      if (release_apply) begin
        load_release_reg <= load_release_reg + release_charge;
      end
      load_release_late <= load_release_reg;
      load_part_reg     <= load_up_reg - load_pend_reg;
      load_reg          <= load_part_reg - load_release_late;
    end
  end

  assign load_value = load_reg;
  assign blocking_value = blocking_reg;

endmodule
