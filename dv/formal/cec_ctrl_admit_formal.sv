// Formal harness of commit, admission and the running utilization sum
`include "cec_defs.vh"

module cec_ctrl_admit_formal (
    input logic                                        clk,
    input logic                                        rst,
    input logic                                        commit_try,
    input logic [                     `CEC_PORT_W-1:0] commit_port,
    input logic [`CEC_CFG_W-`CEC_ROW_W-`CEC_LEN_W-1:0] shadow_try,
    input logic                                        clear_try,
    input logic                                        issue_try,
    input logic [                     `CEC_PORT_W-1:0] issue_port,
    input logic                                        issue_gen,
    input logic [                  `CEC_NUM_PORTS-1:0] port_active,
    input logic [                     `CEC_PORT_W-1:0] cfg_rd_port,
    input logic                                        cfg_rd_gen,
    input logic [                     `CEC_PORT_W-1:0] per_rd_port,
    input logic                                        per_rd_gen
);

  localparam int PORTS = `CEC_NUM_PORTS;
  localparam int ENTRIES = 2 * PORTS;
  localparam int SHADOW_W = `CEC_CFG_W - `CEC_ROW_W - `CEC_LEN_W;
  localparam int LOAD_W = `CEC_LOAD_W;
  localparam int BASE_W = `CEC_POOL_ADDR_W - 4;
  localparam int END_W = BASE_W + 1;
  localparam int POOL_UNITS = `CEC_POOL_WORDS / `CEC_REGION_ALIGN;
  localparam int TAPS_W = `CEC_NEC_W + `CEC_NFF_W + `CEC_NFB_W;
  localparam int PERIOD_W = `CEC_PERIOD_W;

  // Start and reset
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (rst);
  wire check = started && !rst;

  // APB side: COMMIT names an existing port, and the shadow word of the commit stays
  // put until the evaluation has read it
  logic [SHADOW_W-1:0] shadow_word;
  logic shadow_rd_en;
  wire [`CEC_PORT_W-1:0] shadow_rd_port;

  always_comb assume (commit_port < PORTS);

  always_ff @(posedge clk) begin
    if (shadow_rd_en) shadow_word <= shadow_try;
  end

  // Pool clear: done rises once and stays
  logic clear_done;
  always_ff @(posedge clk) begin
    if (rst) clear_done <= 1'b0;
    else if (clear_try) clear_done <= 1'b1;
  end

  // Scheduler: an issue or a drop names an existing port, with no two in
  // consecutive cycles, because every job lasts at least two cycles
  logic issue_seen_reg;
  wire issue_valid = issue_try && !issue_seen_reg;

  always_comb assume (issue_port < PORTS);

  always_ff @(posedge clk) begin
    if (rst) issue_seen_reg <= 1'b0;
    else issue_seen_reg <= issue_valid;
  end

  // Unit
  logic commit_start;
  logic evaluating;
  logic commit_done;
  logic [`CEC_PORT_W-1:0] status_port;
  logic [1:0] status_result;
  logic [`CEC_REASON_W-1:0] status_reason;
  logic [LOAD_W-1:0] load_value;
  logic [LOAD_W-1:0] blocking_value;
  logic [PORTS-1:0] port_run;
  logic [PORTS-1:0] port_gen;
  logic [PORTS-1:0] port_pending;
  logic [PORTS-1:0] port_stopping;
  logic [PORTS*`CEC_MODE_W-1:0] port_mode;
  logic stop_valid;
  logic [`CEC_PORT_W-1:0] stop_port;
  logic [`CEC_CFG_W-1:0] cfg_rd_data;
  logic [`CEC_PERIOD_W-1:0] per_rd_data;
  logic chg_valid;
  logic [`CEC_PORT_W-1:0] chg_port;
  logic [`CEC_PERIOD_W-1:0] chg_period;

  assign commit_start = commit_try;

  cec_ctrl_admit u_admit (
      .clk           (clk),
      .rst           (rst),
      .commit_start  (commit_start),
      .commit_port   (commit_port),
      .shadow_rd_en  (shadow_rd_en),
      .shadow_rd_port(shadow_rd_port),
      .shadow_word   (shadow_word),
      .clear_done    (clear_done),
      .issue_valid   (issue_valid),
      .issue_port    (issue_port),
      .issue_gen     (issue_gen),
      .port_active   (port_active),
      .cfg_rd_port   (cfg_rd_port),
      .cfg_rd_gen    (cfg_rd_gen),
      .cfg_rd_data   (cfg_rd_data),
      .per_rd_port   (per_rd_port),
      .per_rd_gen    (per_rd_gen),
      .per_rd_data   (per_rd_data),
      .chg_valid     (chg_valid),
      .chg_port      (chg_port),
      .chg_period    (chg_period),
      .evaluating    (evaluating),
      .commit_done   (commit_done),
      .status_port   (status_port),
      .status_result (status_result),
      .status_reason (status_reason),
      .load_value    (load_value),
      .blocking_value(blocking_value),
      .port_run      (port_run),
      .port_gen      (port_gen),
      .port_pending  (port_pending),
      .port_stopping (port_stopping),
      .port_mode     (port_mode),
      .stop_valid    (stop_valid),
      .stop_port     (stop_port)
  );

`ifdef CHECK_LOAD
  // The dividers are free here. The pending term divides the longer slot by the
  // shorter period of the two configurations, so it is at least the new term and
  // the port's current one. The pending and load dividers start together, and
  // where they take the same operands (every enable, and every change to a slot
  // no shorter at a period no longer) the pending term equals the new one. We
  // tie that case down because the free pending term made the proof about six
  // times slower.
  logic pend_same_reg;

  always_ff @(posedge clk) begin
    if (u_admit.eval_place) begin
      pend_same_reg <= u_admit.u_load.pend_len == u_admit.u_load.slot_len_reg &&
          u_admit.u_load.pend_period == u_admit.u_load.cand_period;
    end
  end

  always_comb begin
    if (u_admit.u_eval.eval_state == 4'd7) begin
      assume (u_admit.u_load.pend_quotient >= u_admit.u_load.u_quotient);
      assume (!u_admit.snap_run || u_admit.u_load.pend_quotient >= u_admit.snap_u);
      assume (!pend_same_reg || u_admit.u_load.pend_quotient == u_admit.u_load.u_quotient);
    end
  end

  // For the load sum the scheduler also keeps to its generations: it issues a port
  // only while it runs (or in the cycle after a stop, which its issue stage cannot
  // yet see), and a block of the previous generation only while a change of the
  // port is pending. A block of a new generation starts after the commit, so it
  // never issues in the cycle the generation turns.
  logic [PORTS-1:0] run_prev_reg;
  logic [PORTS-1:0] change_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      run_prev_reg <= '0;
      change_reg   <= '0;
    end else begin
      run_prev_reg <= port_run;
      for (int p = 0; p < PORTS; p++) begin
        if (u_admit.finish_config && int'(u_admit.eval_port) == p) change_reg[p] <= u_admit.snap_run;
        else if (!port_pending[p]) change_reg[p] <= 1'b0;
      end
    end
  end

  always_comb begin
    if (issue_valid) begin
      assume (port_run[issue_port] || run_prev_reg[issue_port]);
      assume (issue_gen == port_gen[issue_port] || (port_pending[issue_port] && change_reg[issue_port]));
    end
  end
`endif

  // Region of the shadow word, worked out here from the row format
  wire [`CEC_NEC_W-1:0] cand_nec = shadow_word[`CEC_CFG_NEC];
  wire [`CEC_NFF_W-1:0] cand_nff = shadow_word[`CEC_CFG_NFF];
  wire [`CEC_NFB_W-1:0] cand_nfb = shadow_word[`CEC_CFG_NFB];
  wire [`CEC_POOL_ADDR_W-1:0] cand_base = shadow_word[`CEC_CFG_BASE];
  logic [7:0] cand_rows;
  logic [BASE_W-1:0] cand_unit;
  logic [END_W-1:0] cand_end;

  always_comb begin
    int ec_rows;
    int ff_rows;
    int all_rows;
    ec_rows = (int'(cand_nec) + 5) / 6;
    ff_rows = (int'(cand_nff) + 1) / 2;
    all_rows = (int'(cand_nec) + int'(cand_nff) + int'(cand_nfb) + 7) / 8;
    cand_rows = 8'(ec_rows);
    if (ff_rows > int'(cand_rows)) cand_rows = 8'(ff_rows);
    if (all_rows > int'(cand_rows)) cand_rows = 8'(all_rows);
    cand_unit = cand_base[`CEC_POOL_ADDR_W-1:4];
    cand_end = END_W'(cand_unit) + END_W'((cand_rows + 1) / 2);
  end

  // Reserved entries as the unit holds them
  wire [ENTRIES-1:0] live = u_admit.live;
  wire [ENTRIES*BASE_W-1:0] base_flat = u_admit.u_entries.base_flat;
  wire [ENTRIES*END_W-1:0] end_flat = u_admit.u_entries.end_flat;
  wire [ENTRIES*PERIOD_W-1:0] period_flat = u_admit.u_entries.period_flat;
  wire finish_config = u_admit.finish_config;
  wire [`CEC_PORT_W:0] new_entry = u_admit.new_entry;

  // Regions and periods recorded at every accepted configuration
  logic [BASE_W-1:0] entry_unit[ENTRIES];
  logic [END_W-1:0] entry_end[ENTRIES];
  logic [PERIOD_W-1:0] entry_period[ENTRIES];
  logic [ENTRIES-1:0] entry_filled;

  always_ff @(posedge clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (finish_config && int'(new_entry) == e) begin
        entry_unit[e]   <= cand_unit;
        entry_end[e]    <= cand_end;
        entry_period[e] <= shadow_word[`CEC_CFG_PERIOD];
      end
      if (rst) entry_filled[e] <= 1'b0;
      else if (finish_config && int'(new_entry) == e) entry_filled[e] <= 1'b1;
    end
  end

  // Period read: the PERIOD of the read entry, or that of the port's other
  // entry where it is live and smaller, one cycle after the read. Entries
  // never filled since reset hold no known PERIOD and are left out.
  wire [`CEC_PORT_W:0] read_entry = {per_rd_port, per_rd_gen};
  wire [`CEC_PORT_W:0] read_other = {per_rd_port, !per_rd_gen};
  wire other_smaller = live[read_other] && entry_period[read_other] < entry_period[read_entry];
  logic per_rd_known;
  logic per_rd_other;
  logic [PERIOD_W-1:0] per_rd_expect;

  always_ff @(posedge clk) begin
    per_rd_known  <= !rst && per_rd_port < PORTS && entry_filled[read_entry];
    per_rd_other  <= other_smaller;
    per_rd_expect <= other_smaller ? entry_period[read_other] : entry_period[read_entry];
  end

  // Whether the evaluation has passed its region and overlap stages. An evaluation
  // that ends at the screen skips both.
  logic placed_reg;
  logic regioned_reg;
  always_ff @(posedge clk) begin
    if (rst || u_admit.u_eval.eval_state == 4'd10) begin
      placed_reg   <= 1'b0;
      regioned_reg <= 1'b0;
    end else begin
      if (u_admit.u_eval.eval_state == 4'd5) regioned_reg <= 1'b1;
      if (u_admit.u_eval.eval_state == 4'd6) placed_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (check) begin
      a_state_legal : assert (u_admit.u_eval.eval_state <= 4'd10);
      a_regioned : assert (regioned_reg == (u_admit.u_eval.eval_state >= 4'd6 && (u_admit.u_eval.eval_state <= 4'd9 ||
          (u_admit.u_eval.eval_state == 4'd10 && placed_reg))));
      a_placed : assert (placed_reg == (u_admit.u_eval.eval_state >= 4'd7 && (u_admit.u_eval.eval_state <= 4'd9 ||
          (u_admit.u_eval.eval_state == 4'd10 && regioned_reg))));
    end
  end

  function automatic logic meet(input logic [BASE_W-1:0] base_a, input logic [END_W-1:0] end_a,
                                input logic [BASE_W-1:0] base_b, input logic [END_W-1:0] end_b);
    meet = ({1'b0, base_a} < end_b) && ({1'b0, base_b} < end_a);
  endfunction

`ifdef CHECK_REGION
  // Reserved regions of different ports never overlap, and each lies in the pool
  for (genvar i = 0; i < ENTRIES; i++) begin : g_region
    always @(posedge clk) begin
      if (check) begin
        a_region_kept : assert (!live[i] || (base_flat[i*BASE_W+:BASE_W] == entry_unit[i] &&
            end_flat[i*END_W+:END_W] == entry_end[i]));
        a_region_in_pool : assert (!live[i] || entry_end[i] <= END_W'(POOL_UNITS));
      end
    end
    for (genvar j = i + 1; j < ENTRIES; j++) begin : g_pair
      if (i / 2 != j / 2) begin : g_other
        always @(posedge clk) begin
          if (check) begin
            a_apart : assert (!(live[i] && live[j] &&
                meet(entry_unit[i], entry_end[i], entry_unit[j], entry_end[j])));
          end
        end
      end
    end
  end

  // Accepted changes: the committed port and PERIOD, at most one in any four
  // cycles as the scheduler expects
  logic [`CEC_PORT_W-1:0] shadow_port_reg;
  logic [1:0] chg_quiet;

  always_ff @(posedge clk) begin
    if (shadow_rd_en) shadow_port_reg <= shadow_rd_port;
    if (rst) chg_quiet <= '0;
    else if (chg_valid) chg_quiet <= 2'd3;
    else if (chg_quiet != 0) chg_quiet <= chg_quiet - 1'b1;
  end

  always @(posedge clk) begin
    if (check) begin
      if (per_rd_known) a_period_read : assert (per_rd_data == per_rd_expect);
      if (chg_valid) begin
        a_chg_word : assert (chg_port == shadow_port_reg && chg_period == shadow_word[`CEC_CFG_PERIOD]);
        a_chg_apart : assert (chg_quiet == 0);
      end
      a_eval_port_held : assert (!evaluating || u_admit.eval_port == shadow_port_reg);
    end
  end

  for (genvar i = 0; i < ENTRIES; i++) begin : g_period
    always @(posedge clk) begin
      if (check) begin
        a_period_kept : assert (!entry_filled[i] ||
            period_flat[i*PERIOD_W+:PERIOD_W] == entry_period[i]);
        a_live_filled : assert (!live[i] || entry_filled[i]);
      end
    end
  end

  // An evaluation past its overlap check has flagged every other port's live entry
  // that its new region meets
  wire past_place = placed_reg && u_admit.u_eval.eval_state >= 4'd7 && u_admit.u_eval.eval_state <= 4'd10;
  for (genvar i = 0; i < ENTRIES; i++) begin : g_hit
    always @(posedge clk) begin
      if (check) begin
        a_hit_seen : assert (!(past_place && live[i] && (i / 2) != int'(u_admit.eval_port) &&
            meet(u_admit.new_base, u_admit.new_end, entry_unit[i], entry_end[i]) &&
            !u_admit.u_entries.overlap_hit[i]));
      end
    end
  end

  // Evaluation state that makes the region properties inductive
  wire [3:0] eval_state = u_admit.u_eval.eval_state;
  wire past_fetch = eval_state >= 4'd3 && eval_state <= 4'd10;
  wire past_region = regioned_reg && eval_state >= 4'd6 && eval_state <= 4'd10;
  wire config_finish = eval_state == 4'd10 && u_admit.u_eval.fin_accept && u_admit.u_eval.fin_kind != 2'd0;

  always @(posedge clk) begin
    if (check) begin
      a_cand_held : assert (!past_fetch || u_admit.candidate == shadow_word);
      a_new_region : assert (!past_region ||
          (u_admit.new_base == cand_unit && u_admit.new_end == cand_end));
      a_pool_flag : assert (!past_region || u_admit.u_eval.pool_bad_reg == (cand_end > END_W'(POOL_UNITS)));
      a_finish_clean : assert (!config_finish || (placed_reg && u_admit.u_entries.overlap_hit == '0 &&
          !u_admit.u_eval.pool_bad_reg));
    end
  end
`endif

  // Load terms recorded at every accepted configuration, after the change lands
  // and while it is pending
  logic [LOAD_W-1:0] term_new[PORTS];
  logic [LOAD_W-1:0] term_pend[PORTS];
  logic [PORTS-1:0] term_had;

  always_ff @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      if (finish_config && int'(u_admit.eval_port) == p) begin
        term_new[p]  <= u_admit.u_new;
        term_pend[p] <= u_admit.u_load.u_pend_reg;
      end
    end
  end

  // Charge of each port: its term, or the pending term while a change is charged
  // twice, and nothing once it is off
  logic [31:0] charge_sum;
  always_comb begin
    charge_sum = '0;
    for (int p = 0; p < PORTS; p++) begin
      if (port_run[p] || port_stopping[p]) begin
        if (u_admit.u_ports.excess_live[p]) charge_sum += 32'(term_pend[p]);
        else charge_sum += 32'(term_new[p]);
      end
    end
  end

  logic [31:0] charge_sum_hist[2];
  always_ff @(posedge clk) begin
    charge_sum_hist[0] <= charge_sum;
    charge_sum_hist[1] <= charge_sum_hist[0];
  end

  logic [1:0] age_reg;
  always_ff @(posedge clk) begin
    if (rst) age_reg <= '0;
    else if (age_reg != 2'd3) age_reg <= age_reg + 1'b1;
  end

`ifdef CHECK_LOAD
  wire [LOAD_W-1:0] load_now = u_admit.u_load.load_up_reg - u_admit.u_load.load_pend_reg - u_admit.u_load.load_release_reg;

  always @(posedge clk) begin
    if (check) begin
      a_sum_now : assert (32'(load_now) == charge_sum);
      a_sum_bound : assert (charge_sum <= 32'(`CEC_LOAD_LIMIT));
      if (age_reg >= 2'd2) a_load_reg : assert (32'(load_value) == charge_sum_hist[1]);
    end
  end

  // The tables hold the terms of the current configuration and the surplus of a
  // change still charged twice
  for (genvar p = 0; p < PORTS; p++) begin : g_table
    wire [LOAD_W-1:0] table_u = u_admit.u_tables.u_port_ram.g_word[p].value[TAPS_W+:LOAD_W];
    wire [LOAD_W-1:0] table_surplus = u_admit.u_tables.u_excess_ram.g_word[p].value;
    always @(posedge clk) begin
      if (check) begin
        if (port_run[p] || port_stopping[p]) begin
          a_table_u : assert (table_u == term_new[p]);
          if (u_admit.u_ports.excess_live[p]) begin
            a_table_surplus :
            assert (table_surplus == surplus(p));
          end
        end
      end
    end
  end
`endif

`ifdef CHECK_LOAD
  // Pending and release stages, which make the sum inductive
  function automatic logic [LOAD_W-1:0] surplus(input int p);
    surplus = (term_pend[p] > term_new[p]) ? term_pend[p] - term_new[p] : '0;
  endfunction

  wire [`CEC_PORT_W-1:0] pend_port = u_admit.pend_port;
  wire [`CEC_PORT_W-1:0] issue_port_reg = u_admit.u_ports.issue_port_reg;
  wire [`CEC_PORT_W-1:0] release_port = u_admit.release_port;
  wire [2:0] release_state = u_admit.u_ports.release_state;

  always @(posedge clk) begin
    if (check) begin
      if (u_admit.u_ports.pend_valid_reg) begin
        a_pend_port : assert (u_admit.u_ports.excess_live[pend_port] && (port_run[pend_port] || port_stopping[pend_port]) &&
            u_admit.pend_delta == surplus(int'(pend_port)));
      end
      if (u_admit.u_ports.pend_hit) begin
        a_pend_read : assert (u_admit.excess_word == surplus(int'(issue_port_reg)));
      end
      a_release_state : assert (release_state <= 3'd4);
      a_eval_port : assert (u_admit.eval_port < PORTS &&
          (!u_admit.u_ports.pend_valid_reg || u_admit.pend_port < PORTS) &&
          (!u_admit.u_ports.issue_valid_reg || u_admit.u_ports.issue_port_reg < PORTS));
      if (u_admit.u_eval.eval_state >= 4'd2 && u_admit.u_eval.eval_state <= 4'd10) begin
        a_snap_run : assert (u_admit.snap_run == port_run[u_admit.eval_port] &&
            u_admit.snap_gen == port_gen[u_admit.eval_port]);
        a_snap_pending : assert (!port_pending[u_admit.eval_port] || u_admit.u_eval.snap_pending);
        a_snap_stopping : assert (!port_stopping[u_admit.eval_port] || u_admit.u_eval.snap_stopping);
        a_snap_u : assert (!u_admit.snap_run || u_admit.snap_u == term_new[u_admit.eval_port]);
      end
      if ((u_admit.u_eval.eval_state >= 4'd4 && u_admit.u_eval.eval_state <= 4'd9) ||
          (u_admit.u_eval.eval_state == 4'd10 && placed_reg)) begin
        a_screened : assert (!u_admit.u_eval.snap_stopping && !u_admit.u_eval.snap_pending && !u_admit.u_eval.clearing_reg &&
            u_admit.candidate[`CEC_CFG_MODE] != `CEC_MODE_OFF);
      end
      if (u_admit.u_eval.eval_state >= 4'd8 && u_admit.u_eval.eval_state <= 4'd10 && placed_reg) begin
        a_excess : assert (u_admit.u_load.excess_reg == (!u_admit.snap_run ? u_admit.u_load.u_pend_reg :
            (u_admit.u_load.u_pend_reg > u_admit.snap_u) ? u_admit.u_load.u_pend_reg - u_admit.snap_u : '0));
      end
      if (u_admit.u_eval.eval_state >= 4'd9 && u_admit.u_eval.eval_state <= 4'd10 && placed_reg) begin
        a_surplus : assert (u_admit.surplus == ((u_admit.u_load.u_pend_reg > u_admit.u_new) ?
            u_admit.u_load.u_pend_reg - u_admit.u_new : '0));
      end
      if (u_admit.u_eval.eval_state == 4'd9 || (u_admit.u_eval.eval_state == 4'd10 && placed_reg)) begin
        a_load_new : assert (32'(u_admit.u_load.load_new_reg) >= charge_sum + 32'(u_admit.u_load.excess_reg));
      end
      if (u_admit.finish_config) begin
        a_accept_fits : assert (u_admit.u_load.load_new_reg <= {1'b0, `CEC_LOAD_LIMIT});
        a_config_free : assert (!port_pending[u_admit.eval_port] && !port_stopping[u_admit.eval_port] &&
            placed_reg);
      end
      if (release_state != 3'd0) begin
        a_release_port : assert (port_stopping[release_port] && !port_run[release_port] &&
            !port_pending[release_port] && release_port < PORTS);
      end
      if (release_state == 3'd2) begin
        a_release_read : assert (u_admit.u_ports.port_word_u == term_new[release_port] &&
            (!u_admit.u_ports.excess_live[release_port] || u_admit.excess_word == surplus(int'(release_port))));
      end
      if (release_state == 3'd3) begin
        a_release_capture : assert (u_admit.u_ports.release_cur == term_new[release_port] &&
            (!u_admit.u_ports.release_excess_live || u_admit.u_ports.release_excess == surplus(int'(release_port))) &&
            u_admit.u_ports.release_excess_live == u_admit.u_ports.excess_live[release_port]);
      end
      if (release_state == 3'd4) begin
        a_release_sum : assert (u_admit.release_charge == term_new[release_port] +
            (u_admit.u_ports.excess_live[release_port] ? surplus(int'(release_port)) : '0));
      end
    end
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_port_state
    always @(posedge clk) begin
      if (check) begin
        a_pending_charged : assert (!port_pending[p] || (u_admit.u_ports.excess_live[p] && port_run[p]));
        a_running_charged : assert (!port_run[p] || u_admit.u_ports.excess_live[p] == port_pending[p]);
        a_run_or_stop : assert (!(port_run[p] && port_stopping[p]));
      end
    end
  end
`endif

`ifdef CHECK_COVER
  always @(posedge clk) begin
    if (check) begin
      c_two_live : cover (port_run[0] && port_run[1] && port_pending[0]);
      c_release : cover (u_admit.release_apply && load_value != 0);
      c_period_other : cover (per_rd_known && per_rd_other && per_rd_data == per_rd_expect);
    end
  end
`endif

endmodule
