// Slot scheduler
//
// Ready blocks wait in a two-entry queue per port, and a pipelined tree picks
// the earliest deadline among ports that are not cooling down, four cycles
// ahead of the slot boundary. The issue stage decides in the last cycle of the
// current job and re-checks the picked port there, and a block found at its
// deadline is dropped and gets a two-cycle history-only job ahead of any slot.
// Slots start on even cycles, back to back, with forced pool gaps between them.
`include "cec_defs.vh"

module cec_sched (
    input  wire                      clk,
    input  wire                      rst,
    input  wire                      rdy_valid,
    input  wire [   `CEC_PORT_W-1:0] rdy_port,
    input  wire [    `CEC_BUF_W-1:0] rdy_buf,
    input  wire                      rdy_gen,
    input  wire                      rdy_clip,
    input  wire [`CEC_NUM_PORTS-1:0] port_run,
    input  wire                      stop_valid,
    input  wire [   `CEC_PORT_W-1:0] stop_port,
    input  wire [    `CEC_CFG_W-1:0] cfg_rd_data,
    input  wire [ `CEC_PERIOD_W-1:0] per_rd_data,
    input  wire                      chg_valid,
    input  wire [   `CEC_PORT_W-1:0] chg_port,
    input  wire [ `CEC_PERIOD_W-1:0] chg_period,
    input  wire                      fbs_done_valid,
    input  wire [   `CEC_PORT_W-1:0] fbs_done_port,
    input  wire                      credit_ok,
    input  wire                      gap_req,
    output wire [   `CEC_PORT_W-1:0] cfg_rd_port,
    output wire                      cfg_rd_gen,
    output wire [   `CEC_PORT_W-1:0] per_rd_port,
    output wire                      per_rd_gen,
    output wire                      slot_valid,
    output wire [   `CEC_DESC_W-1:0] slot_desc,
    output wire                      slot_busy,
    output wire [     `CEC_TS_W-1:0] now,
    output wire                      issue_valid,
    output wire [   `CEC_PORT_W-1:0] issue_port,
    output wire                      issue_gen,
    output wire                      overrun_valid,
    output wire [   `CEC_PORT_W-1:0] overrun_port,
    output wire [`CEC_NUM_PORTS-1:0] port_active,
    output wire                      credit_take,
    output wire                      gap_ack,
    output wire                      job_rd_valid,
    output wire [   `CEC_PORT_W-1:0] job_rd_port,
    output wire [    `CEC_BUF_W-1:0] job_rd_buf,
    output wire                      slot_rd_valid,
    output wire [   `CEC_PORT_W-1:0] slot_rd_port,
    output wire [    `CEC_BUF_W-1:0] slot_rd_buf
);

  localparam NPORTS = `CEC_NUM_PORTS;
  localparam TS_W = `CEC_TS_W;
  localparam [TS_W-1:0] RDY_LAT = `CEC_AFE_RDY_LAT;
  localparam [`CEC_LEN_W-1:0] HIST_LEN = `CEC_HIST_JOB_LEN;
  localparam [`CEC_LEN_W-1:0] GAP_LEN = `CEC_GAP_LEN;
  localparam HIST_GROUPS = 6;
  localparam GAP_TIMER_W = 10;
  localparam [GAP_TIMER_W-1:0] GAP_SPACING = `CEC_GAP_TIMEOUT - 1;

  // Lowest set bit of eight
  function [2:0] first_of8;
    input [7:0] bits;
    begin
      casez (bits)
        8'b???????1: first_of8 = 3'd0;
        8'b??????10: first_of8 = 3'd1;
        8'b?????100: first_of8 = 3'd2;
        8'b????1000: first_of8 = 3'd3;
        8'b???10000: first_of8 = 3'd4;
        8'b??100000: first_of8 = 3'd5;
        8'b?1000000: first_of8 = 3'd6;
        default:     first_of8 = 3'd7;
      endcase
    end
  endfunction

  // Timestamp
  reg [TS_W-1:0] now_reg;
  reg [TS_W-1:0] now_plus2_reg;

  always @(posedge clk) begin
    if (rst) begin
      now_reg       <= {TS_W{1'b0}};
      now_plus2_reg <= {{(TS_W - 2) {1'b0}}, 2'd2};
    end else begin
      now_reg       <= now_reg + 1'b1;
      now_plus2_reg <= now_plus2_reg + 1'b1;
    end
  end

  // Ready events
  // The period read goes out with the event, so its data and the deadline are
  // ready one cycle later. A stop in either cycle cancels the event.
  wire                   rdy_stopped = stop_valid && (stop_port == rdy_port);
  wire                   rdy_accept = rdy_valid && port_run[rdy_port] && !rdy_stopped;

  reg                    rdy1_valid_reg;
  reg  [`CEC_PORT_W-1:0] rdy1_port_reg;
  reg  [ `CEC_BUF_W-1:0] rdy1_buf_reg;
  reg                    rdy1_gen_reg;
  reg                    rdy1_clip_reg;
  reg  [       TS_W-1:0] rdy1_base_reg;

  always @(posedge clk) begin
    if (rst) begin
      rdy1_valid_reg <= 1'b0;
    end else begin
      rdy1_valid_reg <= rdy_accept;
    end
    rdy1_port_reg <= rdy_port;
    rdy1_buf_reg  <= rdy_buf;
    rdy1_gen_reg  <= rdy_gen;
    rdy1_clip_reg <= rdy_clip;
    rdy1_base_reg <= now_reg - RDY_LAT;
  end

  // PERIOD / 2 cycles per block, so the periods' lowest bits are not used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire period_lsb_unused = per_rd_data[0] | chg_period[0];
  /* verilator lint_on UNUSEDSIGNAL */

  wire rdy1_stopped = stop_valid && (stop_port == rdy1_port_reg);
  wire rdy1_push = rdy1_valid_reg && port_run[rdy1_port_reg] && !rdy1_stopped;
  wire [TS_W-1:0] rdy1_deadline = rdy1_base_reg + {1'b0, per_rd_data[`CEC_PERIOD_W-1:1]};

  assign per_rd_port = rdy_port;
  assign per_rd_gen  = rdy_gen;

  // Issue and pick registers
  reg                    slot_valid_reg;
  reg                    issue_hist_reg;
  reg  [`CEC_PORT_W-1:0] issue_port_reg;
  reg                    issue_gen_reg;
  reg                    credit_take_reg;
  reg                    gap_ack_reg;
  reg  [ `CEC_LEN_W-1:0] job_left_reg;
  reg  [ `CEC_LEN_W-1:0] gap_left_reg;
  reg  [GAP_TIMER_W-1:0] gap_timer_reg;
  reg                    phase_reg;
  reg  [ `CEC_CFG_W-1:0] desc_cfg_reg;
  reg                    pick1_valid_reg;
  reg                    pick1_hist_reg;
  reg                    pick1_stale_reg;
  reg  [`CEC_PORT_W-1:0] pick1_port_reg;
  reg                    pick1_gen_reg;
  reg                    pick2_valid_reg;
  reg                    pick2_hist_reg;
  reg                    pick2_stale_reg;
  reg  [`CEC_PORT_W-1:0] pick2_port_reg;
  reg                    pick2_gen_reg;

  // Per-port state
  wire [     NPORTS-1:0] has_block;
  wire [     NPORTS-1:0] cooling;
  wire [     NPORTS-1:0] head_due;
  wire [     NPORTS-1:0] head_gen;
  wire [     NPORTS-1:0] head_clip;
  wire [NPORTS*TS_W-1:0] head_deadline;
  wire [NPORTS*TS_W-1:0] tail_deadline;
  wire [ `CEC_BUF_W-1:0] head_buf           [0:NPORTS-1];
  wire [     NPORTS-1:0] pop;

  // Deadline cap
  // A block still waiting when the next block of its port becomes ready is
  // dropped at the latest a quarter of the new block period later. After a
  // rate increase the block after that would otherwise become ready, and then
  // refill the old block's buffer, while the old block still waits. The head
  // is compared as it was in the event cycle, where its lead over the block's
  // timestamp is taken, so only one subtraction follows the period read. The
  // cap is not applied when the port popped in the event cycle.
  reg  [       TS_W-1:0] rdy1_head_lead_reg;
  reg                    rdy1_popped_reg;

  always @(posedge clk) begin
    rdy1_head_lead_reg <= head_deadline[rdy_port*TS_W+:TS_W] - (now_reg - RDY_LAT);
    rdy1_popped_reg    <= pop[rdy_port];
  end

  wire [TS_W-1:0] cap_offset = {3'b000, per_rd_data[`CEC_PERIOD_W-1:3]};
  wire [TS_W-1:0] rdy1_cap = rdy1_base_reg + cap_offset;
  wire [TS_W-1:0] cap_lead = rdy1_head_lead_reg - cap_offset;
  wire rdy1_cap_hit = !rdy1_popped_reg && !cap_lead[TS_W-1] && (cap_lead != {TS_W{1'b0}});

  // Change pull
  // When control accepts a change of a port, every block that the port's
  // queue holds gets the deadline of the acceptance cycle plus half the new
  // PERIOD where that is earlier, as if the engine saw it then under the new
  // configuration. A block whose period read came before the acceptance is
  // still on its way to the queue for two cycles, so the pull waits for a
  // cycle in which the port has no ready event in either stage; it then takes
  // the port's queue as it stands, with a pop of the same cycle. Control
  // accepts at most one commit in four cycles, so one pull waits at a time.
  reg pull_armed_reg;
  reg [`CEC_PORT_W-1:0] pull_port_reg;
  reg [TS_W-1:0] pull_deadline_reg;

  wire pull_blocked = (rdy_valid && (rdy_port == pull_port_reg)) ||
      (rdy1_valid_reg && (rdy1_port_reg == pull_port_reg));
  wire pull_fire = pull_armed_reg && !pull_blocked;
  wire [TS_W-1:0] pull_lead0 = head_deadline[pull_port_reg*TS_W+:TS_W] - pull_deadline_reg;
  wire [TS_W-1:0] pull_lead1 = tail_deadline[pull_port_reg*TS_W+:TS_W] - pull_deadline_reg;
  wire pull_hit0 = !pull_lead0[TS_W-1] && (pull_lead0 != {TS_W{1'b0}});
  wire pull_hit1 = !pull_lead1[TS_W-1] && (pull_lead1 != {TS_W{1'b0}});

  always @(posedge clk) begin
    if (rst) begin
      pull_armed_reg <= 1'b0;
    end else if (chg_valid) begin
      pull_armed_reg <= 1'b1;
    end else if (pull_fire) begin
      pull_armed_reg <= 1'b0;
    end
    if (chg_valid) begin
      pull_port_reg     <= chg_port;
      pull_deadline_reg <= now_reg + {1'b0, chg_period[`CEC_PERIOD_W-1:1]};
    end
  end

  genvar p;
  generate
    for (p = 0; p < NPORTS; p = p + 1) begin : g_port
      cec_sched_port u_port (
          .clk          (clk),
          .rst          (rst),
          .now_plus2    (now_plus2_reg),
          .push         (rdy1_push && (rdy1_port_reg == p)),
          .push_deadline(rdy1_deadline),
          .push_buf     (rdy1_buf_reg),
          .push_gen     (rdy1_gen_reg),
          .push_clip    (rdy1_clip_reg),
          .push_cap     (rdy1_cap),
          .push_cap_hit (rdy1_cap_hit),
          .pull         (pull_fire && (pull_port_reg == p)),
          .pull_deadline(pull_deadline_reg),
          .pull_hit0    (pull_hit0),
          .pull_hit1    (pull_hit1),
          .pop          (pop[p]),
          .discard      (stop_valid && (stop_port == p)),
          .done         (fbs_done_valid && (fbs_done_port == p)),
          .has_block    (has_block[p]),
          .cooling      (cooling[p]),
          .head_deadline(head_deadline[p*TS_W+:TS_W]),
          .tail_deadline(tail_deadline[p*TS_W+:TS_W]),
          .head_due     (head_due[p]),
          .head_buf     (head_buf[p]),
          .head_gen     (head_gen[p]),
          .head_clip    (head_clip[p])
      );
    end
  endgenerate

  // Candidates
  wire [     NPORTS-1:0] edf_cand = has_block & ~cooling & ~head_due;
  wire [     NPORTS-1:0] hist_cand = has_block & ~cooling & head_due;

  // Earliest deadline, three register stages
  wire                   edf_valid;
  wire [`CEC_PORT_W-1:0] edf_port;
  wire                   edf_gen;

  cec_sched_edf u_edf (
      .clk          (clk),
      .rst          (rst),
      .cand_valid   (edf_cand),
      .cand_deadline(head_deadline),
      .cand_gen     (head_gen),
      .win_valid    (edf_valid),
      .win_port     (edf_port),
      .win_gen      (edf_gen)
  );

  // Job timing ahead of the register
  wire dec_en;
  wire take_gap;
  wire [`CEC_LEN_W-1:0] job_len = issue_hist_reg ? HIST_LEN : desc_cfg_reg[`CEC_CFG_LEN];
  wire [`CEC_LEN_W-1:0] job_left_next = slot_valid_reg ? job_len - 1'b1 :
      (job_left_reg != 0) ? job_left_reg - 1'b1 : {`CEC_LEN_W{1'b0}};
  wire [`CEC_LEN_W-1:0] gap_left_next = take_gap ? GAP_LEN :
      (gap_left_reg != 0) ? gap_left_reg - 1'b1 : {`CEC_LEN_W{1'b0}};

  // Dropped blocks, lowest port first
  // A pick is decided two cycles after it is made, so the pop of a history-only
  // job decided next cycle is not yet visible here. Its port is left out when
  // that decision is certain (dec_next is exact), and if the job is not issued
  // after all, the pick made without it is marked stale and skipped.
  // dec_en of the next cycle, tested on this cycle's registers to keep the
  // decrements out of the path
  wire job_ends_next = slot_valid_reg ? (job_len <= 2) : (job_left_reg <= 2);
  wire gap_ends_next = !take_gap && (gap_left_reg <= 2);
  wire dec_next = !now_reg[0] && job_ends_next && gap_ends_next;
  wire hist_skip = dec_next && pick1_valid_reg && pick1_hist_reg && !pick1_stale_reg;
  wire [8*HIST_GROUPS-1:0] hist_open;
  wire [HIST_GROUPS-1:0] hist_group_any;
  wire [2:0] hist_group_first[0:HIST_GROUPS-1];

  // Fewer ports (formal builds only) leave the upper groups empty.
  generate
    for (p = 0; p < 8 * HIST_GROUPS; p = p + 1) begin : g_hist_open
      if (p < NPORTS) begin : g_port
        assign hist_open[p] = hist_cand[p] && !(hist_skip && (pick1_port_reg == p));
      end else begin : g_empty
        assign hist_open[p] = 1'b0;
      end
    end
  endgenerate

  genvar g;
  generate
    for (g = 0; g < HIST_GROUPS; g = g + 1) begin : g_hist_group
      assign hist_group_any[g]   = |hist_open[8*g+:8];
      assign hist_group_first[g] = first_of8(hist_open[8*g+:8]);
    end
  endgenerate

  reg [2:0] hist_group;

  always @(*) begin
    casez (hist_group_any)
      6'b?????1: hist_group = 3'd0;
      6'b????10: hist_group = 3'd1;
      6'b???100: hist_group = 3'd2;
      6'b??1000: hist_group = 3'd3;
      6'b?10000: hist_group = 3'd4;
      default:   hist_group = 3'd5;
    endcase
  end

  wire [            5:0] hist_group_port = {hist_group, hist_group_first[hist_group]};
  wire [`CEC_PORT_W-1:0] hist_next_port = hist_group_port[`CEC_PORT_W-1:0];

  reg                    hist_valid_reg;
  reg                    hist_skip_reg;
  reg  [`CEC_PORT_W-1:0] hist_port_reg;
  reg                    hist_gen_reg;

  always @(posedge clk) begin
    if (rst) begin
      hist_valid_reg <= 1'b0;
      hist_skip_reg  <= 1'b0;
    end else begin
      hist_valid_reg <= |hist_group_any;
      hist_skip_reg  <= hist_skip;
    end
    hist_port_reg <= hist_next_port;
    hist_gen_reg  <= head_gen[hist_next_port];
  end

  // Pick and configuration read
  // Control answers the read two cycles later from a register, so the issue
  // stage decides on the pick made two cycles before and re-checks it there.
  wire pick_valid = hist_valid_reg || edf_valid;
  wire [`CEC_PORT_W-1:0] pick_port = hist_valid_reg ? hist_port_reg : edf_port;
  wire pick_gen = hist_valid_reg ? hist_gen_reg : edf_gen;

  assign cfg_rd_port = pick_port;
  assign cfg_rd_gen = pick_gen;

  // Issue decision
  // Decisions are taken on odd cycles in the last cycle of the running job, so
  // the next job starts on the following even cycle. A pending history-only
  // job owns the boundary, and a failed re-check leaves it empty.
  assign dec_en = now_reg[0] && !slot_valid_reg && (job_left_reg <= 1) && (gap_left_reg <= 1);
  assign take_gap = dec_en && gap_req && (gap_timer_reg >= GAP_SPACING);

  wire [`CEC_PORT_W-1:0] sel_port = pick2_port_reg;
  wire sel_stopped = stop_valid && (stop_port == sel_port);
  wire sel_free = pick2_valid_reg && !pick2_stale_reg && has_block[sel_port] &&
      !cooling[sel_port] && !sel_stopped && (head_gen[sel_port] == pick2_gen_reg);

  wire issue_hist = dec_en && !take_gap && pick2_hist_reg && sel_free && head_due[sel_port];
  wire issue_norm = dec_en && !take_gap && !pick2_hist_reg && sel_free &&
      !head_due[sel_port] && credit_ok;
  wire issue_any = issue_hist || issue_norm;
  wire pick_stale = hist_skip_reg && !issue_hist;

  always @(posedge clk) begin
    if (rst) begin
      pick1_valid_reg <= 1'b0;
      pick1_hist_reg  <= 1'b0;
      pick1_stale_reg <= 1'b0;
      pick2_valid_reg <= 1'b0;
      pick2_hist_reg  <= 1'b0;
      pick2_stale_reg <= 1'b0;
    end else begin
      pick1_valid_reg <= pick_valid;
      pick1_hist_reg  <= hist_valid_reg;
      pick1_stale_reg <= pick_stale;
      pick2_valid_reg <= pick1_valid_reg;
      pick2_hist_reg  <= pick1_hist_reg;
      pick2_stale_reg <= pick1_stale_reg;
    end
    pick1_port_reg <= pick_port;
    pick1_gen_reg  <= pick_gen;
    pick2_port_reg <= pick1_port_reg;
    pick2_gen_reg  <= pick1_gen_reg;
  end

  generate
    for (p = 0; p < NPORTS; p = p + 1) begin : g_pop
      assign pop[p] = issue_any && (sel_port == p);
    end
  endgenerate

  // Block counters
  // Each port's fill, sequence, mod-3 and gear counters sit in one table word.
  // The word of the pick that the issue stage will decide on is read a cycle
  // ahead, and the issued port's word is written back in the cycle after the
  // issue, when that block's gear interval is in the descriptor. The port
  // cools down from its issue until the block is done, so it cannot be issued
  // again before the write lands. A stop or reset clears the port's valid bit,
  // and a word without it reads as zero.
  localparam FILL_W = 6;
  localparam SEQ_W = 4;
  localparam MOD3_W = 2;
  localparam GEAR_OFS_W = 5;
  localparam GEAR_W = `CEC_GEAR_W;
  localparam BLOCK_W = GEAR_W + GEAR_OFS_W + 1 + MOD3_W + SEQ_W + FILL_W;
  localparam LAST_GEN_BIT = FILL_W + SEQ_W + MOD3_W;
  localparam [FILL_W-1:0] FILL_MAX = `CEC_FILL_MAX;
  localparam [GEAR_OFS_W-1:0] GEAR_OFS_MAX = 5'd31;

  reg  [    NPORTS-1:0] block_valid_reg;
  wire [   BLOCK_W-1:0] block_rd_data;
  wire [   BLOCK_W-1:0] block_word = block_valid_reg[sel_port] ? block_rd_data : {BLOCK_W{1'b0}};
  wire [    FILL_W-1:0] cur_fill = block_word[0+:FILL_W];
  wire [     SEQ_W-1:0] cur_seq = block_word[FILL_W+:SEQ_W];
  wire [    MOD3_W-1:0] cur_mod3 = block_word[FILL_W+SEQ_W+:MOD3_W];
  wire                  cur_last_gen = block_word[LAST_GEN_BIT];
  wire [GEAR_OFS_W-1:0] cur_gear_offset = block_word[LAST_GEN_BIT+1+:GEAR_OFS_W];
  wire [    GEAR_W-1:0] cur_gear_count = block_word[BLOCK_W-1-:GEAR_W];

  // Descriptor fields
  reg  [`CEC_BUF_W-1:0] desc_buf_reg;
  reg                   desc_phase_reg;
  reg                   desc_cfg_first_reg;
  reg  [    FILL_W-1:0] desc_fill_reg;
  reg  [     SEQ_W-1:0] desc_seq_reg;
  reg  [    MOD3_W-1:0] desc_mod3_reg;
  reg  [GEAR_OFS_W-1:0] desc_gear_reg;
  reg                   desc_clip_reg;
  reg  [    GEAR_W-1:0] gear_count_reg;

  always @(posedge clk) begin
    if (issue_any) begin
      desc_buf_reg       <= head_buf[sel_port];
      desc_phase_reg     <= phase_reg;
      desc_cfg_first_reg <= (cur_fill != 6'd0) && (head_gen[sel_port] != cur_last_gen);
      desc_fill_reg      <= cur_fill;
      desc_seq_reg       <= cur_seq;
      desc_mod3_reg      <= cur_mod3;
      desc_gear_reg      <= cur_gear_offset;
      desc_clip_reg      <= head_clip[sel_port];
      desc_cfg_reg       <= cfg_rd_data;
      gear_count_reg     <= cur_gear_count;
    end
  end

  // Counter update, in the cycle after the issue. A gear interval of zero
  // holds the offset and count where they are.
  wire [GEAR_W-1:0] gear_interval = desc_cfg_reg[`CEC_CFG_GEAR];
  reg [GEAR_W-1:0] gear_count_next;
  reg [GEAR_OFS_W-1:0] gear_offset_next;

  always @(*) begin
    gear_count_next  = gear_count_reg;
    gear_offset_next = desc_gear_reg;
    if (gear_interval != {GEAR_W{1'b0}}) begin
      if (gear_count_reg + 1'b1 >= gear_interval) begin
        gear_count_next = {GEAR_W{1'b0}};
        if (desc_gear_reg != GEAR_OFS_MAX) begin
          gear_offset_next = desc_gear_reg + 5'd1;
        end
      end else begin
        gear_count_next = gear_count_reg + 1'b1;
      end
    end
  end

  wire [FILL_W-1:0] fill_next = (desc_fill_reg == FILL_MAX) ? desc_fill_reg : desc_fill_reg + 6'd1;
  wire [SEQ_W-1:0] seq_next = desc_seq_reg + 4'd1;
  wire [MOD3_W-1:0] mod3_next = (desc_mod3_reg == 2'd2) ? 2'd0 : desc_mod3_reg + 2'd1;
  wire [BLOCK_W-1:0] block_wr_data = {
    gear_count_next, gear_offset_next, issue_gen_reg, mod3_next, seq_next, fill_next
  };

  cec_ram_2p #(
      .WIDTH (BLOCK_W),
      .DEPTH (NPORTS),
      .ADDR_W(`CEC_PORT_W)
  ) u_block_ram (
      .clk    (clk),
      .wr_en  (slot_valid_reg),
      .wr_addr(issue_port_reg),
      .wr_data(block_wr_data),
      .wr_mask({BLOCK_W{1'b1}}),
      .rd_en  (1'b1),
      .rd_addr(pick1_port_reg),
      .rd_data(block_rd_data)
  );

  generate
    for (p = 0; p < NPORTS; p = p + 1) begin : g_block_valid
      always @(posedge clk) begin
        if (rst || (stop_valid && (stop_port == p))) begin
          block_valid_reg[p] <= 1'b0;
        end else if (slot_valid_reg && (issue_port_reg == p)) begin
          block_valid_reg[p] <= 1'b1;
        end
      end
    end
  endgenerate

  // Issue and job timing
  always @(posedge clk) begin
    if (rst) begin
      slot_valid_reg  <= 1'b0;
      issue_hist_reg  <= 1'b0;
      issue_gen_reg   <= 1'b0;
      credit_take_reg <= 1'b0;
      gap_ack_reg     <= 1'b0;
      job_left_reg    <= {`CEC_LEN_W{1'b0}};
      gap_left_reg    <= {`CEC_LEN_W{1'b0}};
      gap_timer_reg   <= GAP_SPACING;
      phase_reg       <= 1'b0;
    end else begin
      slot_valid_reg  <= issue_any;
      credit_take_reg <= issue_norm;
      gap_ack_reg     <= take_gap;
      job_left_reg    <= job_left_next;
      gap_left_reg    <= gap_left_next;
      if (issue_any) begin
        issue_hist_reg <= issue_hist;
        issue_port_reg <= sel_port;
        issue_gen_reg  <= head_gen[sel_port];
      end
      if (issue_norm) begin
        phase_reg <= !phase_reg;
      end

      if (take_gap) begin
        gap_timer_reg <= {GAP_TIMER_W{1'b0}};
      end else if (gap_timer_reg != GAP_SPACING) begin
        gap_timer_reg <= gap_timer_reg + 1'b1;
      end
    end
  end

  // Descriptor
  assign slot_desc[`CEC_DESC_CFG]       = desc_cfg_reg;
  assign slot_desc[`CEC_DESC_PORT]      = issue_port_reg;
  assign slot_desc[`CEC_DESC_BUF]       = desc_buf_reg;
  assign slot_desc[`CEC_DESC_GEN]       = issue_gen_reg;
  assign slot_desc[`CEC_DESC_PHASE]     = desc_phase_reg;
  assign slot_desc[`CEC_DESC_HIST_ONLY] = issue_hist_reg;
  assign slot_desc[`CEC_DESC_CFG_FIRST] = desc_cfg_first_reg;
  assign slot_desc[`CEC_DESC_FILL]      = desc_fill_reg;
  assign slot_desc[`CEC_DESC_SEQ]       = desc_seq_reg;
  assign slot_desc[`CEC_DESC_MOD3]      = desc_mod3_reg;
  assign slot_desc[`CEC_DESC_GEAR_OFS]  = desc_gear_reg;
  assign slot_desc[`CEC_DESC_CLIP]      = desc_clip_reg;

  // Outputs
  wire [NPORTS-1:0] rdy1_onehot;

  generate
    for (p = 0; p < NPORTS; p = p + 1) begin : g_rdy1
      assign rdy1_onehot[p] = rdy1_valid_reg && (rdy1_port_reg == p);
    end
  endgenerate

  assign slot_valid    = slot_valid_reg;
  assign slot_busy     = slot_valid_reg || (job_left_reg != 0);
  assign now           = now_reg;
  assign issue_valid   = slot_valid_reg;
  assign issue_port    = issue_port_reg;
  assign issue_gen     = issue_gen_reg;
  assign overrun_valid = slot_valid_reg && issue_hist_reg;
  assign overrun_port  = issue_port_reg;
  assign port_active   = has_block | cooling | rdy1_onehot;
  assign credit_take   = credit_take_reg;
  assign gap_ack       = gap_ack_reg;

  // Block buffer read for a history-only job, in the cycle before its issue
  // decision, so that the AFE interface can register the address. It is
  // taken from the pick that the decision will see (dec_next is exact). Pops
  // come only in decision cycles, so the port's head stays in place until the
  // decision, and a stop in between fails the re-check. A read whose job is
  // not issued is harmless, because that boundary then starts nothing and the
  // next job makes its own read.
  assign job_rd_valid  = hist_skip;
  assign job_rd_port   = pick1_port_reg;
  assign job_rd_buf    = head_buf[pick1_port_reg];

  // State and block buffer reads of a normal slot, requested in the decision
  // cycle from the registered pick, so that the units behind them take their
  // read addresses from a flop.
  assign slot_rd_valid = dec_en && pick2_valid_reg && !pick2_hist_reg && !pick2_stale_reg;
  assign slot_rd_port  = sel_port;
  assign slot_rd_buf   = head_buf[sel_port];

endmodule
