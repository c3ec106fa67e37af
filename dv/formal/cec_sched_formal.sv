// Formal harness of the slot scheduler at small sizes
`include "cec_defs.vh"

module cec_sched_formal (
    input logic                      clk,
    input logic                      rdy_valid,
    input logic [   `CEC_PORT_W-1:0] rdy_port,
    input logic                      rdy_gen,
    input logic                      rdy_clip,
    input logic                      stop_request,
    input logic [   `CEC_PORT_W-1:0] stop_request_port,
    input logic [`CEC_NUM_PORTS-1:0] enable_request,
    input logic [    `CEC_CFG_W-1:0] cfg_rd_data,
    input logic                      fbs_done_valid,
    input logic [   `CEC_PORT_W-1:0] fbs_done_port,
    input logic                      credit_ok,
    input logic                      gap_req,
    input logic [`CEC_NUM_PORTS-1:0][6:0] block_period_in,
    input logic [                 6:0] rdy_block_period,
    input logic                      chg_valid,
    input logic [   `CEC_PORT_W-1:0] chg_port,
    input logic [ `CEC_PERIOD_W-1:0] chg_period
);

  localparam int NPORTS = `CEC_NUM_PORTS;
  localparam int PORT_W = `CEC_PORT_W;
  localparam int TS_W = `CEC_TS_W;
  localparam int AGE_W = 7;
  localparam int AGE_MAX = (1 << AGE_W) - 1;
  localparam int RDY_LAT = `CEC_AFE_RDY_LAT;
  localparam int PICK_LEAD = `CEC_PICK_LEAD;

  // Block period in cycles (PERIOD / 2), slot length and cool-down at the
  // small size. The queue task lets the period change at every block. Its
  // shortest period puts the deadline cap 8 cycles after the strobe, the
  // earliest that the port's due flag still sees, and its longest is twice
  // that, so two short blocks can become ready before a long one's deadline.
`ifdef CEC_FORMAL_EDF
  localparam bit PERIOD_FIXED = 1'b1;
  localparam int BLOCK_MIN = 24;
  localparam int BLOCK_MAX = 32;
`else
  localparam bit PERIOD_FIXED = 1'b0;
  localparam int BLOCK_MIN = 32;
  localparam int BLOCK_MAX = 64;
`endif
  localparam int LEN_MIN = `CEC_SLOT_LEN_MIN;
  localparam int LEN_MAX = 10;
  localparam int DONE_MAX = 12;
  localparam int HIST_DONE_MAX = 8;
  localparam int READY_JITTER = `CEC_NUM_PORTS;

  // Latest cycle after its deadline at which a block leaves its queue
  localparam int DROP_SLACK = 24;

  // Reset in the first cycle only, properties from the cycle after
  logic rst = 1'b1;
  logic started = 1'b0;

  always @(posedge clk) begin
    rst     <= 1'b0;
    started <= !rst;
  end

  // Per-port block period of the earliest-deadline task, fixed for the run
  logic [NPORTS-1:0][AGE_W-1:0] block_period;

  always @(posedge clk) if (rst) block_period <= block_period_in;

  // Port run state as control drives it
  logic [NPORTS-1:0] run_reg;
  logic [NPORTS-1:0][2:0] settle_reg;
  logic stop_valid;
  logic [PORT_W-1:0] stop_port;
  logic [NPORTS-1:0] port_active;

  always @(posedge clk) begin
    stop_valid <= !rst && stop_request && run_reg[stop_request_port];
    stop_port  <= stop_request_port;
    for (int p = 0; p < NPORTS; p++) begin
      if (rst) begin
        run_reg[p]    <= 1'b0;
        settle_reg[p] <= '0;
      end else if (stop_request && stop_request_port == p && run_reg[p]) begin
        run_reg[p]    <= 1'b0;
        settle_reg[p] <= `CEC_STOP_SETTLE;
      end else if (!run_reg[p] && enable_request[p] && settle_reg[p] == 0 && !port_active[p]) begin
        run_reg[p] <= 1'b1;
      end else if (settle_reg[p] != 0) begin
        settle_reg[p] <= settle_reg[p] - 1'b1;
      end
    end
  end

  // Ready events: block buffers in turn, each block's event at least its own
  // block period after the port's last one. The period read answers with the
  // period of the block, which may differ from the last block's.
  logic [NPORTS-1:0][`CEC_BUF_W-1:0] next_buf;
  logic [NPORTS-1:0][AGE_W-1:0] since_ready;
  logic [`CEC_BUF_W-1:0] rdy_buf;
  logic [PORT_W-1:0] rdy1_port;
  logic [AGE_W-1:0] rdy1_period;
  logic [`CEC_PERIOD_W-1:0] per_rd_data;

  assign rdy_buf = next_buf[rdy_port];
  assign per_rd_data = {{(`CEC_PERIOD_W - AGE_W - 1) {1'b0}}, rdy1_period, 1'b0};

  always @(posedge clk) begin
    rdy1_port   <= rdy_port;
    rdy1_period <= rdy_block_period;
    for (int p = 0; p < NPORTS; p++) begin
      if (rst || (stop_valid && stop_port == p)) begin
        next_buf[p]    <= '0;
        since_ready[p] <= AGE_W'(AGE_MAX);
      end else if (rdy_valid && rdy_port == p) begin
        next_buf[p]    <= (next_buf[p] == 2'd2) ? 2'd0 : next_buf[p] + 2'd1;
        since_ready[p] <= 1;
      end else if (since_ready[p] != AGE_W'(AGE_MAX)) begin
        since_ready[p] <= since_ready[p] + 1'b1;
      end
    end
  end

  // Scheduler
  logic [`CEC_PORT_W-1:0] cfg_rd_port;
  logic                   cfg_rd_gen;
  logic [`CEC_PORT_W-1:0] per_rd_port;
  logic                   per_rd_gen;
  logic                   slot_valid;
  logic [`CEC_DESC_W-1:0] slot_desc;
  logic                   slot_busy;
  logic [  `CEC_TS_W-1:0] now;
  logic                   issue_valid;
  logic [`CEC_PORT_W-1:0] issue_port;
  logic                   issue_gen;
  logic                   overrun_valid;
  logic [`CEC_PORT_W-1:0] overrun_port;
  logic                   credit_take;
  logic                   gap_ack;

  cec_sched u_sched (
      .clk           (clk),
      .rst           (rst),
      .rdy_valid     (rdy_valid),
      .rdy_port      (rdy_port),
      .rdy_buf       (rdy_buf),
      .rdy_gen       (rdy_gen),
      .rdy_clip      (rdy_clip),
      .port_run      (run_reg),
      .stop_valid    (stop_valid),
      .stop_port     (stop_port),
      .cfg_rd_data   (cfg_rd_data),
      .per_rd_data   (per_rd_data),
      .chg_valid     (chg_valid),
      .chg_port      (chg_port),
      .chg_period    (chg_period),
      .fbs_done_valid(fbs_done_valid),
      .fbs_done_port (fbs_done_port),
      .credit_ok     (credit_ok),
      .gap_req       (gap_req),
      .cfg_rd_port   (cfg_rd_port),
      .cfg_rd_gen    (cfg_rd_gen),
      .per_rd_port   (per_rd_port),
      .per_rd_gen    (per_rd_gen),
      .slot_valid    (slot_valid),
      .slot_desc     (slot_desc),
      .slot_busy     (slot_busy),
      .now           (now),
      .issue_valid   (issue_valid),
      .issue_port    (issue_port),
      .issue_gen     (issue_gen),
      .overrun_valid (overrun_valid),
      .overrun_port  (overrun_port),
      .port_active   (port_active),
      .credit_take   (credit_take),
      .gap_ack       (gap_ack)
  );

  wire                  desc_hist = slot_desc[`CEC_DESC_HIST_ONLY];
  wire [PORT_W-1:0]     desc_port = slot_desc[`CEC_DESC_PORT];
  wire [`CEC_BUF_W-1:0] desc_buf = slot_desc[`CEC_DESC_BUF];
  wire [`CEC_LEN_W-1:0] cfg_len = cfg_rd_data[`CEC_CFG_LEN];

  // Timestamp, as the scheduler's own
  logic [TS_W-1:0] stamp;

  always @(posedge clk) stamp <= rst ? '0 : stamp + 1'b1;

  function automatic logic signed [TS_W-1:0] time_left(input logic [TS_W-1:0] deadline);
    time_left = deadline - stamp;
  endfunction

  // Reference queues: every accepted ready block with its deadline. A block
  // still waiting when the next one is pushed, and not issued in that cycle,
  // takes the earlier of its deadline and the cap, a quarter of the new block
  // period after the new block's strobe.
  logic [NPORTS-1:0][2:0][`CEC_BUF_W-1:0] ref_buf;
  logic [NPORTS-1:0][2:0]                 ref_gen;
  logic [NPORTS-1:0][2:0][      TS_W-1:0] ref_deadline;
  logic [NPORTS-1:0][           1:0]      ref_count;

  // Ready events of the last cycle, accepted unless a stop comes in either cycle
  logic                  rdy1_valid;
  logic [`CEC_BUF_W-1:0] rdy1_buf;
  logic                  rdy1_gen;

  always @(posedge clk) begin
    rdy1_valid <= !rst && rdy_valid && run_reg[rdy_port] && !(stop_valid && stop_port == rdy_port);
    rdy1_buf   <= rdy_buf;
    rdy1_gen   <= rdy_gen;
  end

  // Reference pull
  // An accepted change gives every block of its port the deadline of the
  // acceptance cycle plus half the new PERIOD, where that is earlier. It waits
  // for the first cycle in which neither scheduler stage holds a ready event
  // of the port, and then takes the queue as it stands after that cycle's pop.
  logic              pull_wait;
  logic [PORT_W-1:0] pull_port;
  logic [  TS_W-1:0] pull_deadline;
  logic              pull_now;

  assign pull_now = pull_wait && !(rdy_valid && rdy_port == pull_port) &&
      !(rdy1_valid && rdy1_port == pull_port);

  always @(posedge clk) begin
    if (rst) begin
      pull_wait <= 1'b0;
    end else if (chg_valid) begin
      pull_wait     <= 1'b1;
      pull_port     <= chg_port;
      pull_deadline <= stamp + chg_period[`CEC_PERIOD_W-1:1];
    end else if (pull_now) begin
      pull_wait <= 1'b0;
    end
  end

  logic [NPORTS-1:0] push;
  logic [NPORTS-1:0] issue_here;
  logic [NPORTS-1:0] discard;
  logic [NPORTS-1:0] done_here;

  always_comb begin
    for (int p = 0; p < NPORTS; p++) begin
      push[p] = rdy1_valid && rdy1_port == p && run_reg[p] && !(stop_valid && stop_port == p);
      issue_here[p] = slot_valid && desc_port == p;
      discard[p] = stop_valid && stop_port == p;
      done_here[p] = fbs_done_valid && fbs_done_port == p;
    end
  end

  always @(posedge clk) begin
    for (int p = 0; p < NPORTS; p++) begin
      automatic logic [2:0][`CEC_BUF_W-1:0] bufs = ref_buf[p];
      automatic logic [2:0] gens = ref_gen[p];
      automatic logic [2:0][TS_W-1:0] deadlines = ref_deadline[p];
      automatic logic [1:0] count = ref_count[p];

      // Issue
      if (issue_here[p] && count != 0) begin
        bufs = {bufs[2], bufs[2:1]};
        gens = {gens[2], gens[2:1]};
        deadlines = {deadlines[2], deadlines[2:1]};
        count = count - 1'b1;
      end

      // Pull
      if (pull_now && pull_port == p) begin
        for (int e = 0; e < 2; e++) begin
          if (e < count && $signed(time_left(pull_deadline)) < $signed(time_left(deadlines[e]))) begin
            deadlines[e] = pull_deadline;
          end
        end
      end

      // Push and cap
      if (push[p] && count != 2'd3) begin
        automatic logic [TS_W-1:0] base = stamp - 1'b1 - RDY_LAT;
        automatic logic [TS_W-1:0] cap = base + (rdy1_period >> 2);
        automatic logic [TS_W-1:0] cap_lead = cap - deadlines[0];
        bufs[count] = rdy1_buf;
        gens[count] = rdy1_gen;
        deadlines[count] = base + rdy1_period;
        if (count == 2'd1 && !issue_here[p] && cap_lead[TS_W-1]) begin
          deadlines[0] = cap;
        end
        count = count + 1'b1;
      end

      if (rst || discard[p]) begin
        count = 2'd0;
      end
      ref_buf[p] <= bufs;
      ref_gen[p] <= gens;
      ref_deadline[p] <= deadlines;
      ref_count[p] <= count;
    end
  end

  // Reference cool-down, from the issue time_left the done names the port
  logic [NPORTS-1:0] ref_cool;
  logic [NPORTS-1:0] cool_hist;
  logic [NPORTS-1:0][AGE_W-1:0] cool_age;

  always @(posedge clk) begin
    for (int p = 0; p < NPORTS; p++) begin
      if (rst) begin
        ref_cool[p] <= 1'b0;
        cool_age[p] <= '0;
      end else if (issue_here[p]) begin
        ref_cool[p]  <= 1'b1;
        cool_hist[p] <= desc_hist;
        cool_age[p]  <= 1;
      end else if (done_here[p]) begin
        ref_cool[p] <= 1'b0;
      end else if (ref_cool[p] && cool_age[p] != AGE_W'(AGE_MAX)) begin
        cool_age[p] <= cool_age[p] + 1'b1;
      end
    end
  end

  // Earliest deadline among eligible ports, as the pick sees them
  // A port is eligible while its oldest block waits, it is not cooling down
  // and its deadline is at least two cycles away, because the due flag rises
  // one cycle before the deadline.
  logic [NPORTS-1:0] eligible;
  logic signed [NPORTS-1:0][TS_W-1:0] remaining;
  logic [NPORTS-1:0] earliest;

  always_comb begin
    for (int p = 0; p < NPORTS; p++) begin
      remaining[p] = time_left(ref_deadline[p][0]);
      eligible[p] = ref_count[p] != 0 && !ref_cool[p] && !issue_here[p] && $signed(remaining[p]) >= 2;
    end
    for (int p = 0; p < NPORTS; p++) begin
      earliest[p] = eligible[p];
      for (int q = 0; q < NPORTS; q++) begin
        if (q != p && eligible[q] && ($signed(remaining[q]) < $signed(remaining[p]) ||
            (remaining[q] == remaining[p] && q < p))) begin
          earliest[p] = 1'b0;
        end
      end
    end
  end

  logic [PICK_LEAD-1:0][NPORTS-1:0] earliest_pipe;

  always @(posedge clk) begin
    earliest_pipe[0] <= earliest;
    for (int i = 1; i < PICK_LEAD; i++) earliest_pipe[i] <= earliest_pipe[i-1];
  end

  // Accepted changes at least four cycles apart, as control's evaluation
  // spaces them
  logic [1:0] chg_quiet;

  always @(posedge clk) begin
    if (rst) chg_quiet <= '0;
    else if (chg_valid) chg_quiet <= 2'd3;
    else if (chg_quiet != 0) chg_quiet <= chg_quiet - 1'b1;
  end

  // Environment
  always_comb begin
    for (int p = 0; p < NPORTS; p++) begin
      assume (block_period[p] >= BLOCK_MIN && block_period[p] <= BLOCK_MAX);
    end
    assume (rdy_block_period >= BLOCK_MIN && rdy_block_period <= BLOCK_MAX);
    assume (!PERIOD_FIXED || rdy_block_period == block_period[rdy_port]);
    assume (!rdy_valid || (run_reg[rdy_port] && since_ready[rdy_port] + READY_JITTER >= rdy_block_period));
    assume (cfg_len >= LEN_MIN && cfg_len <= LEN_MAX && !cfg_len[0]);
    assume (!fbs_done_valid || ref_cool[fbs_done_port]);
    assume (!chg_valid || (!rst && chg_quiet == 0));
    assume (chg_period[`CEC_PERIOD_W-1:1] >= BLOCK_MIN && chg_period[`CEC_PERIOD_W-1:1] <= BLOCK_MAX);
    for (int p = 0; p < NPORTS; p++) begin
      assume (!ref_cool[p] || cool_age[p] < (cool_hist[p] ? HIST_DONE_MAX : DONE_MAX) ||
          done_here[p]);
`ifdef CEC_FORMAL_ASSUME_ROOM
      assume (ref_count[p] - (issue_here[p] ? 1 : 0) + (push[p] ? 1 : 0) <= 2);
`endif
    end
  end

  // Properties, all of them or one group per proof
`ifdef CEC_FORMAL_EDF
  localparam bit CHECK_QUEUE = 1'b0;
  localparam bit CHECK_EDF = 1'b1;
`elsif CEC_FORMAL_QUEUE
  localparam bit CHECK_QUEUE = 1'b1;
  localparam bit CHECK_EDF = 1'b0;
`else
  localparam bit CHECK_QUEUE = 1'b1;
  localparam bit CHECK_EDF = 1'b1;
`endif

  always @(posedge clk) begin
    if (started && CHECK_QUEUE) begin
      for (int p = 0; p < NPORTS; p++) begin
        // Issued or dropped at most once and in order: a slot or job takes the
        // oldest waiting block of its port
        if (issue_here[p]) begin
          assert (ref_count[p] != 0);
          assert (desc_buf == ref_buf[p][0] && slot_desc[`CEC_DESC_GEN] == ref_gen[p][0]);
        end

        // Never more than two blocks wait, so no ready block is lost
`ifndef CEC_FORMAL_ASSUME_ROOM
        assert (ref_count[p] - (issue_here[p] ? 1 : 0) + (push[p] ? 1 : 0) <= 2);

        // Issued or dropped at least once, no later than the drop slack after
        // the deadline
        for (int e = 0; e < 3; e++) begin
          if (e < ref_count[p]) assert ($signed(time_left(ref_deadline[p][e])) >= -DROP_SLACK);
        end
`endif

        // A normal slot issues before the deadline, a drop at or after it
        if (issue_here[p] && !desc_hist) assert ($signed(time_left(ref_deadline[p][0])) > 0);
        if (issue_here[p] && desc_hist) assert ($signed(time_left(ref_deadline[p][0])) <= 0);

        // Never issued while cooling down
        if (issue_here[p]) assert (!ref_cool[p] || done_here[p]);
      end
    end

    // The issued block had the earliest deadline when the pick sampled
    if (started && CHECK_EDF) begin
      for (int p = 0; p < NPORTS; p++) begin
        if (issue_here[p] && !desc_hist) assert (earliest_pipe[PICK_LEAD-1][p]);
      end
    end
  end

endmodule
