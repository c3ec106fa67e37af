// Slot timing, cool-down, block order and accounting of the scheduler
`include "cec_defs.vh"

module cec_sched_chk #(
    parameter int WAIT_MAX = 26048
) (
    input logic                      clk,
    input logic                      rst,
    input logic                      rdy_valid,
    input logic [   `CEC_PORT_W-1:0] rdy_port,
    input logic [    `CEC_BUF_W-1:0] rdy_buf,
    input logic                      rdy_gen,
    input logic [`CEC_NUM_PORTS-1:0] port_run,
    input logic                      stop_valid,
    input logic [   `CEC_PORT_W-1:0] stop_port,
    input logic                      fbs_done_valid,
    input logic [   `CEC_PORT_W-1:0] fbs_done_port,
    input logic                      credit_ok,
    input logic                      gap_req,
    input logic                      slot_valid,
    input logic [   `CEC_DESC_W-1:0] slot_desc,
    input logic                      slot_busy,
    input logic [     `CEC_TS_W-1:0] now,
    input logic                      issue_valid,
    input logic [   `CEC_PORT_W-1:0] issue_port,
    input logic                      issue_gen,
    input logic                      overrun_valid,
    input logic [   `CEC_PORT_W-1:0] overrun_port,
    input logic [`CEC_NUM_PORTS-1:0] port_active,
    input logic                      credit_take,
    input logic                      gap_ack,
    input logic [`CEC_NUM_PORTS-1:0] has_block,
    input logic [ `CEC_PERIOD_W-1:0] per_rd_data,
    input logic                      chg_valid,
    input logic [   `CEC_PORT_W-1:0] chg_port,
    input logic [ `CEC_PERIOD_W-1:0] chg_period,
    input logic                      slot_rd_valid,
    input logic [   `CEC_PORT_W-1:0] slot_rd_port,
    input logic [    `CEC_BUF_W-1:0] slot_rd_buf,
    input logic                      job_rd_valid,
    input logic [   `CEC_PORT_W-1:0] job_rd_port,
    input logic [    `CEC_BUF_W-1:0] job_rd_buf
);

  // Properties of the formal proofs (dv/formal/cec_sched_formal.sv)
  localparam int FORMAL_PORTS = `CEC_NUM_PORTS;
  localparam int FORMAL_RDY_LAT = `CEC_AFE_RDY_LAT;
  localparam int FORMAL_PICK_LEAD = `CEC_PICK_LEAD;
  // Drop slack at full size: the longest slot, a forced gap, the history-only
  // jobs of every other port and the pick pipeline, rounded up
  localparam int FORMAL_DROP_SLACK = 256;

  longint                               formal_cycle;
  logic                                 formal_rdy1_valid;
  logic        [       `CEC_PORT_W-1:0] formal_rdy1_port;
  logic        [        `CEC_BUF_W-1:0] formal_rdy1_buf;
  logic                                 formal_rdy1_gen;
  logic        [        `CEC_BUF_W-1:0] formal_buf          [FORMAL_PORTS] [3];
  logic                                 formal_gen          [FORMAL_PORTS] [3];
  longint                               formal_deadline     [FORMAL_PORTS] [3];
  int unsigned                          formal_count        [FORMAL_PORTS];
  logic        [      FORMAL_PORTS-1:0] formal_cool;
  logic        [      FORMAL_PORTS-1:0] formal_push;
  logic        [      FORMAL_PORTS-1:0] formal_issue;
  logic        [      FORMAL_PORTS-1:0] formal_done;
  logic        [      FORMAL_PORTS-1:0] formal_eligible;
  logic        [      FORMAL_PORTS-1:0] formal_earliest;
  int                                   formal_first;
  logic        [      FORMAL_PORTS-1:0] formal_earliest_pipe[FORMAL_PICK_LEAD];
  logic                                 formal_head_ok;
  logic                                 formal_room_ok;
  logic                                 formal_wait_ok;
  logic                                 formal_deadline_ok;
  logic                                 formal_cool_ok;
  logic                                 formal_edf_ok;
  logic                                 formal_pull_armed;
  int                                   formal_pull_port;
  longint                               formal_pull_deadline;
  logic                                 formal_pull_fire;

  // An accepted change pulls the port's waiting blocks in to the acceptance
  // cycle plus half the new PERIOD, in the first cycle in which no ready event
  // of the port is in either scheduler stage (Datapath, Ready events and stops)
  assign formal_pull_fire = formal_pull_armed &&
      !(rdy_valid && int'(rdy_port) == formal_pull_port) &&
      !(formal_rdy1_valid && int'(formal_rdy1_port) == formal_pull_port);

  always_comb begin
    for (int p = 0; p < FORMAL_PORTS; p++) begin
      formal_push[p] = formal_rdy1_valid && formal_rdy1_port == p && port_run[p] &&
          !(stop_valid && stop_port == p);
      formal_issue[p] = slot_valid && slot_desc[`CEC_DESC_PORT] == p;
      formal_done[p] = fbs_done_valid && fbs_done_port == p;
      formal_eligible[p] = formal_count[p] != 0 && !formal_cool[p] && !formal_issue[p] &&
          formal_deadline[p][0] >= formal_cycle + 2;
    end
    // The proof compares every pair of ports. Their order by deadline, then port number,
    // is total, so one scan keeping the earliest deadline (lowest port on a tie) agrees.
    formal_earliest = '0;
    formal_first = -1;
    for (int p = 0; p < FORMAL_PORTS; p++) begin
      if (formal_eligible[p] && (formal_first < 0 ||
          formal_deadline[p][0] < formal_deadline[formal_first][0])) begin
        formal_first = p;
      end
    end
    if (formal_first >= 0) formal_earliest[formal_first] = 1'b1;
    formal_head_ok = 1'b1;
    formal_deadline_ok = 1'b1;
    formal_cool_ok = 1'b1;
    formal_edf_ok = 1'b1;
    if (slot_valid) begin
      automatic int p = int'(slot_desc[`CEC_DESC_PORT]);
      formal_head_ok = formal_count[p] != 0 && slot_desc[`CEC_DESC_BUF] == formal_buf[p][0] &&
          slot_desc[`CEC_DESC_GEN] == formal_gen[p][0];
      formal_deadline_ok = slot_desc[`CEC_DESC_HIST_ONLY] ?
          formal_cycle >= formal_deadline[p][0] : formal_cycle < formal_deadline[p][0];
      formal_cool_ok = !formal_cool[p] || formal_done[p];
      formal_edf_ok = slot_desc[`CEC_DESC_HIST_ONLY] ||
          formal_earliest_pipe[FORMAL_PICK_LEAD-1][p];
    end
    formal_room_ok = 1'b1;
    formal_wait_ok = 1'b1;
    for (int p = 0; p < FORMAL_PORTS; p++) begin
      if (formal_count[p] - (formal_issue[p] ? 1 : 0) + (formal_push[p] ? 1 : 0) > 2) begin
        formal_room_ok = 1'b0;
      end
      for (int e = 0; e < 3; e++) begin
        if (e < formal_count[p] && formal_cycle > formal_deadline[p][e] + FORMAL_DROP_SLACK) begin
          formal_wait_ok = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    formal_rdy1_valid <= !rst && rdy_valid && port_run[rdy_port] &&
        !(stop_valid && stop_port == rdy_port);
    formal_rdy1_port <= rdy_port;
    formal_rdy1_buf <= rdy_buf;
    formal_rdy1_gen <= rdy_gen;
    formal_earliest_pipe[0] <= formal_earliest;
    for (int i = 1; i < FORMAL_PICK_LEAD; i++) begin
      formal_earliest_pipe[i] <= formal_earliest_pipe[i-1];
    end
    if (rst) begin
      formal_pull_armed <= 1'b0;
    end else if (chg_valid) begin
      formal_pull_armed <= 1'b1;
    end else if (formal_pull_fire) begin
      formal_pull_armed <= 1'b0;
    end
    if (chg_valid) begin
      formal_pull_port     <= int'(chg_port);
      formal_pull_deadline <= formal_cycle + chg_period[`CEC_PERIOD_W-1:1];
    end
    if (rst) begin
      formal_cycle <= 0;
      formal_cool  <= '0;
      for (int p = 0; p < FORMAL_PORTS; p++) formal_count[p] <= 0;
    end else begin
      formal_cycle <= formal_cycle + 1;
      for (int p = 0; p < FORMAL_PORTS; p++) begin
        automatic int unsigned count = formal_count[p];
        if (formal_issue[p] && count != 0) begin
          for (int e = 0; e < 2; e++) begin
            formal_buf[p][e]      <= formal_buf[p][e+1];
            formal_gen[p][e]      <= formal_gen[p][e+1];
            formal_deadline[p][e] <= formal_deadline[p][e+1];
          end
          count = count - 1;
        end
        if (formal_pull_fire && formal_pull_port == p) begin
          for (int e = 0; e < 2; e++) begin
            automatic longint d = (formal_issue[p] && formal_count[p] != 0) ?
                formal_deadline[p][e+1] : formal_deadline[p][e];
            if (formal_pull_deadline < d) formal_deadline[p][e] <= formal_pull_deadline;
          end
        end
        if (formal_push[p] && count < 3) begin
          automatic longint base = formal_cycle - 1 - FORMAL_RDY_LAT;
          automatic longint cap = base + per_rd_data[`CEC_PERIOD_W-1:3];
          formal_buf[p][count]      <= formal_rdy1_buf;
          formal_gen[p][count]      <= formal_rdy1_gen;
          formal_deadline[p][count] <= base + per_rd_data[`CEC_PERIOD_W-1:1];
          // A waiting block is dropped at the latest a quarter of its
          // successor's block period after the successor becomes ready
          if (count == 1 && !formal_issue[p] && cap < formal_deadline[p][0]) begin
            formal_deadline[p][0] <= cap;
          end
          count = count + 1;
        end
        if (stop_valid && stop_port == p) count = 0;
        formal_count[p] <= count;
        if (formal_issue[p]) formal_cool[p] <= 1'b1;
        else if (formal_done[p]) formal_cool[p] <= 1'b0;
      end
    end
  end

  a_formal_head :
  assert property (@(posedge clk) disable iff (rst) formal_head_ok)
  else $error("port %0d issued a block other than its oldest waiting block", issue_port);
  a_formal_room :
  assert property (@(posedge clk) disable iff (rst) formal_room_ok)
  else $error("three blocks of one port wait at once");
  a_formal_wait :
  assert property (@(posedge clk) disable iff (rst) formal_wait_ok)
  else $error("a block waited past its deadline plus %0d cycles", FORMAL_DROP_SLACK);
  a_formal_deadline :
  assert property (@(posedge clk) disable iff (rst) formal_deadline_ok)
  else $error("port %0d issued after its deadline or dropped before it", issue_port);
  a_formal_cool :
  assert property (@(posedge clk) disable iff (rst) formal_cool_ok)
  else $error("port %0d issued while cooling down", issue_port);
  a_formal_pull_apart :
  assert property (@(posedge clk) disable iff (rst) chg_valid |-> !formal_pull_armed)
  else $error("a change was accepted while the pull of the one before still waited");
  a_formal_edf :
  assert property (@(posedge clk) disable iff (rst) formal_edf_ok)
  else $error("port %0d issued without the earliest deadline at its pick", issue_port);

  localparam int NPORTS = `CEC_NUM_PORTS;
  localparam int QUEUE_MAX = 2;
  localparam int GAP_TIMEOUT = `CEC_GAP_TIMEOUT;
  localparam int RDY_LAT = `CEC_SCHED_RDY_LAT;

  logic                   desc_hist;
  logic [`CEC_PORT_W-1:0] desc_port;
  logic [ `CEC_BUF_W-1:0] desc_buf;
  logic [ `CEC_LEN_W-1:0] desc_len;

  assign desc_hist = slot_desc[`CEC_DESC_HIST_ONLY];
  assign desc_port = slot_desc[`CEC_DESC_PORT];
  assign desc_buf  = slot_desc[`CEC_DESC_BUF];
  assign desc_len  = slot_desc[`CEC_CFG_LEN];

  // Cycles since reset, so that no property looks back across it
  logic [1:0] since_reset;

  always_ff @(posedge clk) begin
    if (rst) since_reset <= 2'd0;
    else if (since_reset != 2'd3) since_reset <= since_reset + 2'd1;
  end

  // Cycle parity from reset
  logic parity_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      parity_reg <= 1'b0;
    end else begin
      parity_reg <= !parity_reg;
    end
  end

  // Job occupancy
  int unsigned job_left_reg;
  int unsigned gap_timer_reg;
  logic        gap_ack_last_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      job_left_reg     <= 0;
      gap_timer_reg    <= GAP_TIMEOUT;
      gap_ack_last_reg <= 1'b0;
    end else begin
      if (slot_valid) begin
        job_left_reg <= (desc_hist ? `CEC_HIST_JOB_LEN : int'(desc_len)) - 1;
      end else if (job_left_reg != 0) begin
        job_left_reg <= job_left_reg - 1;
      end
      if (gap_ack) begin
        gap_timer_reg <= 1;
      end else if (gap_timer_reg < GAP_TIMEOUT) begin
        gap_timer_reg <= gap_timer_reg + 1;
      end
      gap_ack_last_reg <= gap_ack;
    end
  end

  // Mirror of the ready blocks and cool-down per port
  logic        [`CEC_BUF_W-1:0] queue_buf    [NPORTS] [QUEUE_MAX+1];
  logic                         queue_gen    [NPORTS] [QUEUE_MAX+1];
  int unsigned                  queue_count  [NPORTS];
  int unsigned                  head_age     [NPORTS];
  logic        [    NPORTS-1:0] cool_reg;
  logic                         head_match;
  logic                         queue_room;
  logic                         wait_ok;
  logic                         cool_free;
  logic                         done_cooling;
  logic                         active_ok;

  always_comb begin
    head_match = 1'b1;
    if (issue_valid) begin
      head_match = (queue_count[issue_port] != 0) && (queue_buf[issue_port][0] == desc_buf) &&
          (queue_gen[issue_port][0] == issue_gen);
    end
    queue_room = 1'b1;
    wait_ok = 1'b1;
    active_ok = 1'b1;
    for (int p = 0; p < NPORTS; p++) begin
      if (queue_count[p] > QUEUE_MAX) begin
        queue_room = 1'b0;
      end
      if (queue_count[p] != 0 && head_age[p] > WAIT_MAX) begin
        wait_ok = 1'b0;
      end
      if ((queue_count[p] != 0 || cool_reg[p]) && !port_active[p]) begin
        active_ok = 1'b0;
      end
    end
    cool_free    = !issue_valid || !cool_reg[issue_port];
    done_cooling = !fbs_done_valid || cool_reg[fbs_done_port];
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int p = 0; p < NPORTS; p++) begin
        queue_count[p] <= 0;
        head_age[p]    <= 0;
      end
      cool_reg <= '0;
    end else begin
      for (int p = 0; p < NPORTS; p++) begin
        automatic int unsigned count = queue_count[p];
        automatic logic        popped = 1'b0;
        if (stop_valid && stop_port == p) begin
          count = 0;
        end else begin
          if (issue_valid && issue_port == p && count != 0) begin
            for (int e = 0; e < QUEUE_MAX; e++) begin
              queue_buf[p][e] <= queue_buf[p][e+1];
              queue_gen[p][e] <= queue_gen[p][e+1];
            end
            count  = count - 1;
            popped = 1'b1;
          end
          if (rdy_valid && rdy_port == p && port_run[p] && count <= QUEUE_MAX) begin
            queue_buf[p][count] <= rdy_buf;
            queue_gen[p][count] <= rdy_gen;
            count = count + 1;
          end
        end
        queue_count[p] <= count;
        if (count == 0 || popped || (queue_count[p] == 0)) begin
          head_age[p] <= 0;
        end else begin
          head_age[p] <= head_age[p] + 1;
        end
      end
      if (issue_valid) begin
        cool_reg[issue_port] <= 1'b1;
      end
      if (fbs_done_valid) begin
        cool_reg[fbs_done_port] <= 1'b0;
      end
    end
  end

  // Ready path latency
  // The admission blocking term counts RDY_LAT cycles from a ready event to
  // its block in the pick, so the block of a running port must be in its
  // queue by then unless a stop discarded it.
  logic                   rdy_pipe_valid[RDY_LAT];
  logic [`CEC_PORT_W-1:0] rdy_pipe_port [RDY_LAT];

  always_ff @(posedge clk) begin
    for (int i = 0; i < RDY_LAT; i++) begin
      automatic logic valid = (i == 0) ? rdy_valid : rdy_pipe_valid[i-1];
      automatic logic [`CEC_PORT_W-1:0] port = (i == 0) ? rdy_port : rdy_pipe_port[i-1];
      rdy_pipe_valid[i] <= !rst && valid && port_run[port] && !(stop_valid && stop_port == port);
      rdy_pipe_port[i]  <= port;
    end
  end

  a_ready_latency :
  assert property (@(posedge clk) disable iff (rst)
      rdy_pipe_valid[RDY_LAT-1] |-> has_block[rdy_pipe_port[RDY_LAT-1]])
  else
    $error(
        "ready block of port %0d not in the pick %0d cycles after its event",
        rdy_pipe_port[RDY_LAT-1],
        RDY_LAT
    );

  // Slots start on even cycles and never overlap
  a_even_start :
  assert property (@(posedge clk) disable iff (rst) slot_valid |-> !parity_reg && !now[0])
  else $error("slot starts on an odd cycle");

  a_no_overlap :
  assert property (@(posedge clk) disable iff (rst) slot_valid |-> job_left_reg == 0)
  else $error("slot starts while the previous job runs");

  a_busy :
  assert property (@(posedge clk) disable iff (rst) slot_busy == (slot_valid || job_left_reg != 0))
  else $error("slot_busy %0d does not match the job occupancy", slot_busy);

  a_slot_len :
  assert property (@(posedge clk) disable iff (rst)
      slot_valid && !desc_hist |-> desc_len >= `CEC_SLOT_LEN_MIN && !desc_len[0])
  else $error("slot length %0d is odd or short", desc_len);

  // Issue outputs agree with the descriptor
  a_issue_fields :
  assert property (@(posedge clk) disable iff (rst)
      issue_valid == slot_valid && (!slot_valid ||
      (issue_port == desc_port && issue_gen == slot_desc[`CEC_DESC_GEN])))
  else $error("issue outputs disagree with the descriptor");

  a_overrun_hist :
  assert property (@(posedge clk) disable iff (rst)
      overrun_valid == (slot_valid && desc_hist) && (!overrun_valid || overrun_port == desc_port))
  else $error("overrun and history-only job disagree");

  a_credit_take :
  assert property (@(posedge clk) disable iff (rst) credit_take == (slot_valid && !desc_hist))
  else $error("credit_take without a normal slot");

  a_credit_ok :
  assert property (@(posedge clk) disable iff (rst) credit_take |-> since_reset != 2'd0 && $past(credit_ok))
  else $error("slot issued without credit");

  // Never issued while cooling down
  a_no_cooling :
  assert property (@(posedge clk) disable iff (rst) cool_free)
  else $error("port %0d issued while cooling down", issue_port);

  // The block counters of a port are written back in the cycle after its
  // issue and read a cycle ahead of the next, so two issues of one port are
  // never two cycles apart.
  a_counter_write :
  assert property (@(posedge clk) disable iff (rst)
      since_reset >= 2'd2 && slot_valid && $past(slot_valid, 2) |-> desc_port != $past(desc_port, 2))
  else $error("port %0d issued again before its counters were written", desc_port);

  a_done_cooling :
  assert property (@(posedge clk) disable iff (rst) done_cooling)
  else $error("feedback done for port %0d that is not cooling down", fbs_done_port);

  // Blocks issue in order, each exactly once
  a_order :
  assert property (@(posedge clk) disable iff (rst) head_match)
  else $error("port %0d issued a block that is not its oldest ready block", issue_port);

  a_queue_room :
  assert property (@(posedge clk) disable iff (rst) queue_room)
  else $error("a port has more than two ready blocks");

  a_wait :
  assert property (@(posedge clk) disable iff (rst) wait_ok)
  else $error("a ready block was neither issued nor dropped");

  a_active :
  assert property (@(posedge clk) disable iff (rst) active_ok)
  else $error("port_active low while a block waits or the port cools down");

  // Forced gaps
  a_gap_rate :
  assert property (@(posedge clk) disable iff (rst) gap_ack |-> gap_timer_reg >= GAP_TIMEOUT)
  else $error("two gaps within %0d cycles", GAP_TIMEOUT);

  a_gap_req :
  assert property (@(posedge clk) disable iff (rst) gap_ack |-> since_reset != 2'd0 && $past(gap_req))
  else $error("gap without a request");

  a_gap_free :
  assert property (@(posedge clk) disable iff (rst)
      (gap_ack || gap_ack_last_reg) |-> !slot_valid && !slot_busy)
  else $error("slot inside a gap");

  // Every normal slot has its state and block buffer reads requested in the
  // cycle before, and every history-only job its block buffer read two cycles
  // before, for the descriptor's port and buffer
  a_slot_read_ahead :
  assert property (@(posedge clk) disable iff (rst)
      slot_valid && !desc_hist |-> since_reset != 2'd0 && $past(slot_rd_valid) &&
      $past(slot_rd_port) == desc_port &&
      $past(slot_rd_buf) == desc_buf)
  else $error("slot without a state read request");

  a_job_read_ahead :
  assert property (@(posedge clk) disable iff (rst)
      slot_valid && desc_hist |-> since_reset >= 2'd2 && $past(job_rd_valid, 2) &&
      $past(job_rd_port, 2) == desc_port &&
      $past(job_rd_buf, 2) == desc_buf)
  else $error("history-only job without a block buffer read request");

  a_read_requests_apart :
  assert property (@(posedge clk) disable iff (rst) !(slot_rd_valid && job_rd_valid))
  else $error("slot and job read requests in one cycle");

  // Cover points of the test plan
  c_overrun_hist_job :
  cover property (@(posedge clk) disable iff (rst) overrun_valid && slot_valid && desc_hist);
  c_forced_gap :
  cover property (@(posedge clk) disable iff (rst) gap_ack);
  c_credit_wait :
  cover property (@(posedge clk) disable iff (rst) !credit_ok && |has_block && !slot_busy);
  c_stop_in_flight :
  cover property (@(posedge clk) disable iff (rst) stop_valid && cool_reg[stop_port]);
  c_pull_moves_deadline :
  cover property (@(posedge clk) disable iff (rst)
      formal_pull_fire && ((formal_count[formal_pull_port] > int'(formal_issue[formal_pull_port]) &&
      formal_pull_deadline < formal_deadline[formal_pull_port][int'(formal_issue[formal_pull_port])]) ||
      (formal_count[formal_pull_port] > int'(formal_issue[formal_pull_port]) + 1 &&
      formal_pull_deadline < formal_deadline[formal_pull_port][int'(formal_issue[formal_pull_port]) + 1])));

endmodule

bind cec_sched cec_sched_chk u_chk (
    .clk           (clk),
    .rst           (rst),
    .rdy_valid     (rdy_valid),
    .rdy_port      (rdy_port),
    .rdy_buf       (rdy_buf),
    .rdy_gen       (rdy_gen),
    .port_run      (port_run),
    .stop_valid    (stop_valid),
    .stop_port     (stop_port),
    .fbs_done_valid(fbs_done_valid),
    .fbs_done_port (fbs_done_port),
    .credit_ok     (credit_ok),
    .gap_req       (gap_req),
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
    .gap_ack       (gap_ack),
    .has_block     (has_block),
    .per_rd_data   (per_rd_data),
    .chg_valid     (chg_valid),
    .chg_port      (chg_port),
    .chg_period    (chg_period),
    .slot_rd_valid (slot_rd_valid),
    .slot_rd_port  (slot_rd_port),
    .slot_rd_buf   (slot_rd_buf),
    .job_rd_valid  (job_rd_valid),
    .job_rd_port   (job_rd_port),
    .job_rd_buf    (job_rd_buf)
);
