// Bound checks of the control unit
`include "cec_defs.vh"

module cec_ctrl_chk #(
    parameter PORTS  = `CEC_NUM_PORTS,
    parameter BASE_W = 9,
    parameter END_W  = 10
) (
    input wire                                        clk,
    input wire                                        rst,
    input wire                                        commit_done,
    input wire [                   `CEC_REASON_W-1:0] status_reason,
    input wire                                        s_apb_psel,
    input wire                                        s_apb_penable,
    input wire                                        s_apb_pwrite,
    input wire [                 `CEC_APB_ADDR_W-1:0] s_apb_paddr,
    input wire [                 `CEC_APB_DATA_W-1:0] s_apb_pwdata,
    input wire                                        s_apb_pready,
    input wire [                 `CEC_APB_DATA_W-1:0] s_apb_prdata,
    input wire                                        s_apb_pslverr,
    input wire                                        irq,
    input wire [               PORTS*`CEC_FLAG_W-1:0] port_flags,
    input wire                                        commit_start,
    input wire [                     `CEC_PORT_W-1:0] commit_port,
    input wire                                        evaluating,
    input wire [                                 1:0] status_result,
    input wire [                     `CEC_LOAD_W-1:0] load_value,
    input wire [                     `CEC_LOAD_W-1:0] load_up,
    input wire [                     `CEC_LOAD_W-1:0] load_pend,
    input wire [                     `CEC_LOAD_W-1:0] load_release,
    input wire [                           PORTS-1:0] run,
    input wire [                           PORTS-1:0] stopping,
    input wire [                           PORTS-1:0] excess_live,
    input wire                                        finish_config,
    input wire [                     `CEC_PORT_W-1:0] eval_port,
    input wire [                     `CEC_LOAD_W-1:0] u_new,
    input wire [                     `CEC_LOAD_W-1:0] surplus,
    input wire                                        stat_rd_valid,
    input wire                                        stat_rd_ack,
    input wire                                        release_read,
    input wire                                        shadow_rd_en,
    input wire                                        issue_valid,
    input wire [                         2*PORTS-1:0] live,
    input wire [                  2*PORTS*BASE_W-1:0] base,
    input wire [                   2*PORTS*END_W-1:0] region_end,
    input wire [`CEC_CFG_W-`CEC_ROW_W-`CEC_LEN_W-1:0] candidate,
    input wire [                       `CEC_PORT_W:0] new_entry,
    input wire                                        snap_run,
    input wire [                     `CEC_PORT_W-1:0] cfg_rd_port,
    input wire                                        cfg_rd_gen,
    input wire [                      `CEC_CFG_W-1:0] cfg_rd_data,
    input wire [                     `CEC_PORT_W-1:0] per_rd_port,
    input wire                                        per_rd_gen,
    input wire [                   `CEC_PERIOD_W-1:0] per_rd_data,
    input wire                                        chg_valid,
    input wire [                     `CEC_PORT_W-1:0] chg_port
);

  // The cycle after a reset, in which no property looks back
  logic rst_reg;
  always @(posedge clk) rst_reg <= rst;

  // Properties of the formal proof, run in simulation. Regions are recomputed here
  // from the tap lengths and base of every accepted configuration.
  logic [2*PORTS-1:0][BASE_W-1:0] f_unit;
  logic [2*PORTS-1:0][END_W-1:0] f_end;
  logic [`CEC_LOAD_W-1:0] f_term_new[PORTS];
  logic [`CEC_LOAD_W-1:0] f_term_pend[PORTS];
  int f_port_len[PORTS];
  int f_port_period[PORTS];
  logic [BASE_W-1:0] f_cand_unit;
  logic [END_W-1:0] f_cand_end;
  int f_cand_len;
  logic [31:0] f_charge_sum;

  always_comb begin
    int nec;
    int nff;
    int nfb;
    int rows;
    nec  = int'(candidate[`CEC_CFG_NEC]);
    nff  = int'(candidate[`CEC_CFG_NFF]);
    nfb  = int'(candidate[`CEC_CFG_NFB]);
    rows = (nec + 5) / 6;
    if ((nff + 1) / 2 > rows) rows = (nff + 1) / 2;
    if ((nec + nff + nfb + 7) / 8 > rows) rows = (nec + nff + nfb + 7) / 8;
    f_cand_unit = candidate[`CEC_CFG_BASE] >> 4;
    f_cand_end  = END_W'(f_cand_unit) + END_W'((rows + 1) / 2);
    f_cand_len  = (candidate[`CEC_CFG_DECIM] == 0) ? 2 * rows : rows + rows % 2;
    if (f_cand_len < `CEC_SLOT_LEN_MIN) f_cand_len = `CEC_SLOT_LEN_MIN;
  end

  // A pending change is charged its longer slot at its shorter period
  function automatic logic [`CEC_LOAD_W-1:0] f_load(int len, int period);
    return `CEC_LOAD_W'((longint'(len) * 131072 + longint'(period) - 1) / longint'(period));
  endfunction

  always_ff @(posedge clk) begin
    if (finish_config) begin
      automatic int period = int'(candidate[`CEC_CFG_PERIOD]);
      f_unit[new_entry]      <= f_cand_unit;
      f_end[new_entry]       <= f_cand_end;
      f_term_new[eval_port]  <= u_new;
      f_term_pend[eval_port] <= snap_run ? f_load(
          (f_cand_len > f_port_len[eval_port]) ? f_cand_len : f_port_len[eval_port],
          (period < f_port_period[eval_port]) ? period : f_port_period[eval_port]) : u_new;
      f_port_len[eval_port]    <= f_cand_len;
      f_port_period[eval_port] <= period;
    end
  end

  always_comb begin
    f_charge_sum = '0;
    for (int p = 0; p < PORTS; p++) begin
      if (run[p] || stopping[p]) begin
        if (excess_live[p]) f_charge_sum += 32'(f_term_pend[p]);
        else f_charge_sum += 32'(f_term_new[p]);
      end
    end
  end

  // These loops compare every pair of the 96 regions. They run at time zero and
  // on a change of their inputs, as always_comb would, and not in every cycle.
  logic f_region_wrong;
  logic f_regions_meet;
  always begin
    f_region_wrong = 1'b0;
    f_regions_meet = 1'b0;
    for (int i = 0; i < 2 * PORTS; i++) begin
      if (live[i] && (base[i*BASE_W+:BASE_W] != f_unit[i] || region_end[i*END_W+:END_W] != f_end[i] ||
                      f_end[i] > END_W'(`CEC_POOL_WORDS / `CEC_REGION_ALIGN))) begin
        f_region_wrong = 1'b1;
      end
      for (int j = i + 1; j < 2 * PORTS; j++) begin
        if (live[i] && live[j] && (i / 2 != j / 2) && ({1'b0, f_unit[i]} < f_end[j]) &&
            ({1'b0, f_unit[j]} < f_end[i])) begin
          f_regions_meet = 1'b1;
        end
      end
    end
    @(live or base or region_end or f_unit or f_end);
  end

  f_region_kept :
  assert property (@(posedge clk) disable iff (rst) !f_region_wrong)
  else $error("reserved region differs from its configuration or leaves the pool");

  f_apart :
  assert property (@(posedge clk) disable iff (rst) !f_regions_meet)
  else $error("regions of two ports overlap");

  f_sum_now :
  assert property (@(posedge clk) disable iff (rst)
      32'(`CEC_LOAD_W'(load_up - load_pend - load_release)) == f_charge_sum)
  else $error("running load sum differs from the charged terms %0d", f_charge_sum);

  f_load_reg :
  assert property (@(posedge clk) disable iff (rst) ##2 32'(load_value) == $past(f_charge_sum, 2))
  else $error("LOAD differs from the charged terms");

  // Period read: the read entry's PERIOD, or the port's other entry's where that
  // entry is live and its PERIOD smaller
  logic [2*PORTS-1:0][`CEC_PERIOD_W-1:0] f_period;
  logic [2*PORTS-1:0] f_filled;
  logic f_per_known;
  logic [`CEC_PERIOD_W-1:0] f_per_expect;
  wire [`CEC_PORT_W:0] f_read_entry = {per_rd_port, per_rd_gen};
  wire [`CEC_PORT_W:0] f_read_other = {per_rd_port, !per_rd_gen};
  wire f_other_smaller = live[f_read_other] && f_period[f_read_other] < f_period[f_read_entry];

  always_ff @(posedge clk) begin
    if (finish_config) f_period[new_entry] <= candidate[`CEC_CFG_PERIOD];
    if (rst) f_filled <= '0;
    else if (finish_config) f_filled[new_entry] <= 1'b1;
    f_per_known  <= !rst && int'(per_rd_port) < PORTS && f_filled[f_read_entry];
    f_per_expect <= f_other_smaller ? f_period[f_read_other] : f_period[f_read_entry];
  end

  f_period_read :
  assert property (@(posedge clk) disable iff (rst) f_per_known |-> per_rd_data == f_per_expect)
  else $error("period read of port %0d gave %0d, expected %0d", $past(per_rd_port), per_rd_data,
              f_per_expect);

  // Accepted changes name the committed port, at most one in four cycles
  logic [`CEC_PORT_W-1:0] f_shadow_port;
  always_ff @(posedge clk) if (shadow_rd_en) f_shadow_port <= commit_port;

  f_chg_port :
  assert property (@(posedge clk) disable iff (rst) chg_valid |-> chg_port == f_shadow_port)
  else $error("accepted change names port %0d, committed port %0d", chg_port, f_shadow_port);

  f_chg_apart :
  assert property (@(posedge clk) disable iff (rst)
      chg_valid |-> !$past(chg_valid, 1) && !$past(chg_valid, 2) && !$past(chg_valid, 3))
  else $error("two accepted changes within four cycles");

  // APB slave side
  ap_ready_in_access :
  assert property (@(posedge clk) s_apb_pready |-> (s_apb_psel && s_apb_penable));
  ap_error_with_ready :
  assert property (@(posedge clk) s_apb_pslverr |-> s_apb_pready);
  ap_data_with_ready :
  assert property (@(posedge clk) disable iff (rst) (s_apb_prdata != '0) |-> s_apb_pready);
  ap_quiet_in_reset :
  assert property (@(posedge clk) rst |-> (!s_apb_pready && !s_apb_pslverr && !irq));

  // The commit read of the shadow RAM shares its port with setup-phase reads
  ap_shadow_read_alone :
  assert property (@(posedge clk) disable iff (rst) shadow_rd_en |-> !(s_apb_psel && !s_apb_penable));

  // Commit latency, counted from the cycle after the COMMIT write
  int unsigned commit_age;
  always @(posedge clk) begin
    if (rst || (!commit_start && !evaluating)) commit_age <= 0;
    else commit_age <= commit_age + 1;
  end

  ap_commit_latency :
  assert property (@(posedge clk) disable iff (rst) commit_age < `CEC_COMMIT_LAT_MAX - 1);
  ap_commit_result :
  assert property (@(posedge clk) disable iff (rst) !rst_reg && $fell(
      evaluating
  ) |-> ((status_result == `CEC_COMMIT_ACCEPT) || (status_result == `CEC_COMMIT_REFUSE)));

  // Status-block reads: one outstanding, answered once within ANSWER_MAX cycles
  int unsigned stat_age;
  bit          stat_open;
  always @(posedge clk) begin
    if (rst) begin
      stat_open <= 1'b0;
      stat_age  <= 0;
    end else if (stat_rd_valid) begin
      stat_open <= !stat_rd_ack;
      stat_age  <= 1;
    end else if (stat_open) begin
      stat_open <= !stat_rd_ack && (stat_age < `CEC_STAT_ANSWER_MAX);
      stat_age  <= stat_age + 1;
    end
  end

  ap_stat_one_outstanding :
  assert property (@(posedge clk) disable iff (rst) stat_rd_valid |-> !stat_open);
  ap_stat_answer_in_window :
  assert property (@(posedge clk) disable iff (rst) stat_rd_ack |-> (stat_open || stat_rd_valid));

  // The release reads its two tables only in cycles the commit and pending stage leave free
  ap_release_read_alone :
  assert property (@(posedge clk) disable iff (rst) release_read |-> !shadow_rd_en && !issue_valid);

  // Charged loads of every port, kept here from the accepted commits
  logic [`CEC_LOAD_W-1:0] cur_u   [PORTS];
  logic [`CEC_LOAD_W-1:0] excess_u[PORTS];
  always @(posedge clk) begin
    if (finish_config) begin
      cur_u[eval_port]    <= u_new;
      excess_u[eval_port] <= surplus;
    end
  end

  // Utilization is the sum of the charged loads
  logic [31:0] charge_sum;
  always_comb begin
    charge_sum = '0;
    for (int p = 0; p < PORTS; p++) begin
      if (run[p] || stopping[p]) begin
        charge_sum += 32'(cur_u[p]);
        if (excess_live[p]) charge_sum += 32'(excess_u[p]);
      end
    end
  end

  // The running sums give U at once, and LOAD shows it two cycles later
  wire [`CEC_LOAD_W-1:0] load_now = load_up - load_pend - load_release;

  ap_load_is_sum :
  assert property (@(posedge clk) disable iff (rst) 32'(load_now) == charge_sum);
  ap_load_trails :
  assert property (@(posedge clk) disable iff (rst) ##2 load_value == $past(load_now, 2));

  // Reserved regions of different ports never overlap, checked on a change as above
  logic regions_meet;
  always begin
    regions_meet = 1'b0;
    for (int i = 0; i < 2 * PORTS; i++) begin
      for (int j = i + 1; j < 2 * PORTS; j++) begin
        if (live[i] && live[j] && ((i / 2) != (j / 2)) &&
            (END_W'(base[i*BASE_W+:BASE_W]) < region_end[j*END_W+:END_W]) &&
            (END_W'(base[j*BASE_W+:BASE_W]) < region_end[i*END_W+:END_W])) begin
          regions_meet = 1'b1;
        end
      end
    end
    @(live or base or region_end);
  end

  ap_regions_apart :
  assert property (@(posedge clk) disable iff (rst) !regions_meet);

  // Completed APB transfers, as seen on the bus
  wire apb_done = s_apb_psel && s_apb_penable && s_apb_pready && !s_apb_pslverr;
  wire apb_read_done = apb_done && !s_apb_pwrite;
  wire apb_write_done = apb_done && s_apb_pwrite;
  wire [`CEC_PORT_W-1:0] apb_port = s_apb_paddr[11:6];
  wire apb_port_page = s_apb_paddr[15:12] == 4'h1;
  wire apb_lock_reg = apb_port_page && (s_apb_paddr[5:0] == `CEC_PREG_LOCK);
  wire apb_status_reg = apb_port_page && (s_apb_paddr[5:0] == `CEC_PREG_STATUS);

  // Flags of every port as IRQ_STATUS and IRQ_PORTS show them
  logic [`CEC_FLAG_W-1:0] flag_or;
  logic [PORTS-1:0] flag_ports;
  logic [`CEC_FLAG_W-1:0] flag_enable;
  logic [`CEC_IRQ_W-1:0] irq_enable_seen;
  int unsigned enable_age;

  always_comb begin
    flag_enable = '0;
    flag_enable[`CEC_FLAG_OVERRUN] = irq_enable_seen[`CEC_IRQ_OVERRUN];
    flag_enable[`CEC_FLAG_SAT] = irq_enable_seen[`CEC_IRQ_SAT];
    flag_enable[`CEC_FLAG_CLIP] = irq_enable_seen[`CEC_IRQ_CLIP];
    flag_enable[`CEC_FLAG_FAREND] = irq_enable_seen[`CEC_IRQ_FAREND];
    flag_enable[`CEC_FLAG_CONV] = irq_enable_seen[`CEC_IRQ_CONV];
    flag_enable[`CEC_FLAG_LOCK] = irq_enable_seen[`CEC_IRQ_LOCK];
    flag_or = '0;
    for (int p = 0; p < PORTS; p++) begin
      flag_or |= port_flags[p*`CEC_FLAG_W+:`CEC_FLAG_W];
      flag_ports[p] = |(port_flags[p*`CEC_FLAG_W+:`CEC_FLAG_W] & flag_enable);
    end
  end

  // IRQ_ENABLE as written on the bus. The unit takes a write one cycle before
  // the bus sees PREADY, so the irq pin is checked only once the copy is two
  // cycles old.
  always @(posedge clk) begin
    if (rst) begin
      irq_enable_seen <= '0;
      enable_age <= 0;
    end else if (apb_write_done && s_apb_paddr == `CEC_REG_IRQ_ENABLE) begin
      irq_enable_seen <= s_apb_pwdata[`CEC_IRQ_W-1:0];
      enable_age <= 0;
    end else if (enable_age < 2) begin
      enable_age <= enable_age + 1;
    end
  end

  // Read data is registered from the cycle before PREADY, so the reads are
  // checked against the flags of that cycle
  logic [`CEC_FLAG_W-1:0] flag_or_reg;
  logic [PORTS-1:0] flag_ports_reg;
  logic [`CEC_FLAG_W-1:0] flags_here_reg;
  logic [`CEC_APB_DATA_W-1:0] irq_status_want;

  always @(posedge clk) begin
    flag_or_reg    <= flag_or;
    flag_ports_reg <= flag_ports;
    flags_here_reg <= port_flags[apb_port*`CEC_FLAG_W+:`CEC_FLAG_W];
  end

  always_comb begin
    irq_status_want = '0;
    irq_status_want[`CEC_IRQ_OVERRUN] = flag_or_reg[`CEC_FLAG_OVERRUN];
    irq_status_want[`CEC_IRQ_SAT] = flag_or_reg[`CEC_FLAG_SAT];
    irq_status_want[`CEC_IRQ_CLIP] = flag_or_reg[`CEC_FLAG_CLIP];
    irq_status_want[`CEC_IRQ_FAREND] = flag_or_reg[`CEC_FLAG_FAREND];
    irq_status_want[`CEC_IRQ_COMMIT] = s_apb_prdata[`CEC_IRQ_COMMIT];
    irq_status_want[`CEC_IRQ_CONV] = flag_or_reg[`CEC_FLAG_CONV];
    irq_status_want[`CEC_IRQ_LOCK] = flag_or_reg[`CEC_FLAG_LOCK];
  end

  ap_irq_status_flags :
  assert property (@(posedge clk) disable iff (rst)
      !rst_reg && apb_read_done && s_apb_paddr == `CEC_REG_IRQ_STATUS |-> s_apb_prdata == irq_status_want)
  else $error("IRQ_STATUS %02x, the port flags give %02x", s_apb_prdata, irq_status_want);

  ap_irq_enable_read :
  assert property (@(posedge clk) disable iff (rst)
      apb_read_done && s_apb_paddr == `CEC_REG_IRQ_ENABLE |->
      s_apb_prdata == `CEC_APB_DATA_W'(irq_enable_seen))
  else $error("IRQ_ENABLE reads %02x, written %02x", s_apb_prdata, irq_enable_seen);

  ap_irq_ports_lo :
  assert property (@(posedge clk) disable iff (rst)
      !rst_reg && apb_read_done && s_apb_paddr == `CEC_REG_IRQ_PORTS_LO |->
      s_apb_prdata == flag_ports_reg[31:0])
  else $error("IRQ_PORTS_LO differs from the enabled port flags");

  ap_irq_ports_hi :
  assert property (@(posedge clk) disable iff (rst)
      !rst_reg && apb_read_done && s_apb_paddr == `CEC_REG_IRQ_PORTS_HI |->
      s_apb_prdata == `CEC_APB_DATA_W'(flag_ports_reg[PORTS-1:32]))
  else $error("IRQ_PORTS_HI differs from the enabled port flags");

  ap_irq_from_flags :
  assert property (@(posedge clk) disable iff (rst)
      enable_age >= 2 && !rst_reg && (|flag_ports_reg) |-> irq)
  else $error("irq low with an enabled port flag set");

  ap_port_status_flags :
  assert property (@(posedge clk) disable iff (rst)
      !rst_reg && apb_read_done && apb_status_reg && apb_port < PORTS |->
      s_apb_prdata[`CEC_FLAG_W-1:0] == flags_here_reg && s_apb_prdata[7:`CEC_FLAG_W] == '0)
  else $error("PORT_STATUS flags of port %0d differ from the unit's flags", apb_port);

  // LOCK shadow register of every port, kept from the bus, at commit and in the
  // active copy the scheduler reads
  localparam int LOCK_W = `CEC_APB_DATA_W;
  logic [LOCK_W-1:0] lock_written[PORTS];
  logic [LOCK_W-1:0] lock_snap;
  logic [LOCK_W-1:0] lock_active[2*PORTS];
  logic [2*PORTS-1:0] active_known;
  logic [LOCK_W-1:0] lock_mask;
  logic [LOCK_W-1:0] cand_lock;
  logic [LOCK_W-1:0] cfg_lock;
  logic [`CEC_PORT_W:0] cfg_entry;
  logic [`CEC_PORT_W:0] cfg_entry_d1;
  logic [`CEC_PORT_W:0] cfg_entry_d2;
  logic [LOCK_W-1:0] cfg_want_d1;
  logic [LOCK_W-1:0] cfg_want_d2;
  logic cfg_known_d1;
  logic cfg_known_d2;

  always_comb begin
    lock_mask = '0;
    lock_mask[`CEC_LOCKREG_WINDOW] = '1;
    lock_mask[`CEC_LOCKREG_CENTER] = '1;
    cand_lock = '0;
    cand_lock[`CEC_LOCKREG_WINDOW] = candidate[`CEC_CFG_WINDOW];
    cand_lock[`CEC_LOCKREG_CENTER] = candidate[`CEC_CFG_CENTER];
    cfg_lock = '0;
    cfg_lock[`CEC_LOCKREG_WINDOW] = cfg_rd_data[`CEC_CFG_WINDOW];
    cfg_lock[`CEC_LOCKREG_CENTER] = cfg_rd_data[`CEC_CFG_CENTER];
  end

  // The active copy answers two cycles after the address, so the expected word
  // is taken from the copy here in the cycle of the read. A read of the entry
  // that finish_config writes in the same cycle is left unchecked, because the
  // two-port macro leaves that word undefined.
  assign cfg_entry = {cfg_rd_port, cfg_rd_gen};
  wire cfg_meets_write = finish_config && cfg_entry == new_entry;

  always @(posedge clk) begin
    if (rst) begin
      for (int p = 0; p < PORTS; p++) lock_written[p] <= '0;
      active_known <= '0;
      cfg_known_d1 <= 1'b0;
      cfg_known_d2 <= 1'b0;
    end else begin
      if (apb_write_done && apb_lock_reg && apb_port < PORTS) begin
        lock_written[apb_port] <= s_apb_pwdata & lock_mask;
      end
      if (finish_config) begin
        lock_active[new_entry]  <= lock_snap;
        active_known[new_entry] <= 1'b1;
      end
      cfg_known_d1 <= cfg_entry < 2 * PORTS && active_known[cfg_entry] && !cfg_meets_write;
      cfg_known_d2 <= cfg_known_d1;
    end
    if (shadow_rd_en) lock_snap <= lock_written[commit_port];
    cfg_want_d1  <= lock_active[cfg_entry];
    cfg_want_d2  <= cfg_want_d1;
    cfg_entry_d1 <= cfg_entry;
    cfg_entry_d2 <= cfg_entry_d1;
  end

  ap_lock_read :
  assert property (@(posedge clk) disable iff (rst)
      apb_read_done && apb_lock_reg && apb_port < PORTS |-> s_apb_prdata == lock_written[apb_port])
  else
    $error(
        "LOCK of port %0d reads %08x, written %08x", apb_port, s_apb_prdata, lock_written[apb_port]
    );

  ap_lock_commit :
  assert property (@(posedge clk) disable iff (rst) finish_config |-> cand_lock == lock_snap)
  else
    $error("commit of port %0d carries LOCK %08x, written %08x", eval_port, cand_lock, lock_snap);

  ap_lock_active :
  assert property (@(posedge clk) disable iff (rst) cfg_known_d2 |-> cfg_lock == cfg_want_d2)
  else
    $error(
        "active entry %0d carries LOCK %08x, committed %08x", cfg_entry_d2, cfg_lock, cfg_want_d2
    );

  // Cover points of the test plan
  wire refused = commit_done && status_result == `CEC_COMMIT_REFUSE;

  c_accepted :
  cover property (@(posedge clk) disable iff (rst) commit_done && status_result == `CEC_COMMIT_ACCEPT);
  c_refused_range :
  cover property (@(posedge clk) disable iff (rst) refused && status_reason == `CEC_REASON_RANGE);
  c_refused_align :
  cover property (@(posedge clk) disable iff (rst) refused && status_reason == `CEC_REASON_ALIGN);
  c_refused_pool :
  cover property (@(posedge clk) disable iff (rst) refused && status_reason == `CEC_REASON_POOL);
  c_refused_overlap :
  cover property (@(posedge clk) disable iff (rst) refused && status_reason == `CEC_REASON_OVERLAP);
  c_refused_inplace :
  cover property (@(posedge clk) disable iff (rst) refused && status_reason == `CEC_REASON_INPLACE);
  c_refused_load :
  cover property (@(posedge clk) disable iff (rst) refused && status_reason == `CEC_REASON_LOAD);
  c_refused_blocking :
  cover property (@(posedge clk) disable iff (rst) refused && status_reason == `CEC_REASON_BLOCKING);
  c_refused_busy :
  cover property (@(posedge clk) disable iff (rst) refused && status_reason == `CEC_REASON_BUSY);
  c_refused_clearing :
  cover property (@(posedge clk) disable iff (rst) refused && status_reason == `CEC_REASON_CLEARING);
  c_lock_window :
  cover property (@(posedge clk) disable iff (rst) finish_config && candidate[`CEC_CFG_WINDOW] != '0);

endmodule

bind cec_ctrl cec_ctrl_chk u_ctrl_chk (
    .clk          (clk),
    .rst          (rst),
    .commit_done  (commit_done),
    .status_reason(status_reason),
    .s_apb_psel   (s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite (s_apb_pwrite),
    .s_apb_paddr  (s_apb_paddr),
    .s_apb_pwdata (s_apb_pwdata),
    .s_apb_pready (s_apb_pready),
    .s_apb_prdata (s_apb_prdata),
    .s_apb_pslverr(s_apb_pslverr),
    .irq          (irq),
    .port_flags   (port_flags),
    .commit_start (commit_start),
    .commit_port  (commit_port),
    .shadow_rd_en (shadow_rd_en),
    .evaluating   (evaluating),
    .status_result(status_result),
    .load_value   (load_value),
    .load_up      (u_admit.u_load.load_up_reg),
    .load_pend    (u_admit.u_load.load_pend_reg),
    .load_release (u_admit.u_load.load_release_reg),
    .run          (port_run),
    .stopping     (port_stopping),
    .excess_live  (u_admit.u_ports.excess_live),
    .finish_config(u_admit.finish_config),
    .eval_port    (u_admit.eval_port),
    .u_new        (u_admit.u_new),
    .surplus      (u_admit.surplus),
    .stat_rd_valid(stat_rd_valid),
    .stat_rd_ack  (stat_rd_ack),
    .release_read (u_admit.release_read),
    .issue_valid  (issue_valid),
    .live         (u_admit.live),
    .base         (u_admit.u_entries.base_flat),
    .region_end   (u_admit.u_entries.end_flat),
    .candidate    (u_admit.candidate),
    .new_entry    (u_admit.new_entry),
    .snap_run     (u_admit.snap_run),
    .cfg_rd_port  (cfg_rd_port),
    .cfg_rd_gen   (cfg_rd_gen),
    .cfg_rd_data  (cfg_rd_data),
    .per_rd_port  (per_rd_port),
    .per_rd_gen   (per_rd_gen),
    .per_rd_data  (per_rd_data),
    .chg_valid    (chg_valid),
    .chg_port     (chg_port)
);
