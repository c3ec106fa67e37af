// Engine invariants seen from the top level, bound to cec_top

// The checker keeps its own model state and updates it in order within one clocked process.
/* verilator lint_off BLKSEQ */
`include "cec_defs.vh"

module cec_invariants_chk (
    input logic                        clk,
    input logic                        rst,
    input logic                        m_cmd_valid,
    input logic                        s_apb_pready,
    input logic                        s_apb_pslverr,
    input logic                        m_axis_tvalid,
    input logic                        m_axis_tready,
    input logic [`CEC_AXIS_DATA_W-1:0] m_axis_tdata,
    input logic [     `CEC_PORT_W-1:0] m_axis_tdest,
    input logic                        m_axis_tlast,
    input logic [`CEC_AXIS_USER_W-1:0] m_axis_tuser,
    input logic                        irq,
    input logic                        slot_valid,
    // Only the fields that the invariants need are read
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [     `CEC_DESC_W-1:0] slot_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                        seq_valid,
    input logic [`CEC_POOL_ADDR_W-1:0] seq_addr,
    input logic                        wb_valid,
    input logic [`CEC_POOL_ADDR_W-1:0] wb_addr,
    input logic                        issue_valid,
    input logic [     `CEC_PORT_W-1:0] issue_port,
    input logic                        overrun_valid,
    input logic [     `CEC_PORT_W-1:0] overrun_port,
    input logic                        beat_valid,
    input logic [     `CEC_BEAT_W-1:0] beat_data
);

  localparam int NUM_PORTS = `CEC_NUM_PORTS;

  // Beat layout {user, last, port, decision, soft}
  localparam int BEAT_PORT_LSB = `CEC_SOFT_W + `CEC_DEC_W;
  localparam int BEAT_LAST = BEAT_PORT_LSB + `CEC_PORT_W;
  localparam int BEAT_SEQ_LSB = BEAT_LAST + 1;

  int slots_checked;
  int rows_checked;
  int writes_checked;
  int beats_checked;
  int regions_checked;

  initial begin
    slots_checked = 0;
    rows_checked = 0;
    writes_checked = 0;
    beats_checked = 0;
    regions_checked = 0;
  end

  function automatic void fail(string what);
    $display("FAIL invariant: %s", what);
    $fatal(1, "invariant");
  endfunction

  function automatic int rows_of(int nec, int nff, int nfb);
    int rows;
    rows = (nec + 5) / 6;
    if ((nff + 1) / 2 > rows) rows = (nff + 1) / 2;
    if ((nec + nff + nfb + 7) / 8 > rows) rows = (nec + nff + nfb + 7) / 8;
    return rows;
  endfunction

  function automatic int len_of(int rows, int decim);
    int len;
    len = (decim == 0) ? 2 * rows : rows;
    if (len < 8) len = 8;
    return len + (len % 2);
  endfunction

  // Output handshake and reset behaviour
  property stream_stable;
    @(posedge clk) disable iff (rst) m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
        {m_axis_tdata, m_axis_tdest, m_axis_tlast, m_axis_tuser}
    );
  endproperty
  assert property (stream_stable)
  else fail("stream beat changed or vanished while stalled");

  assert property (@(posedge clk) disable iff (rst) m_axis_tvalid |-> m_axis_tdata[`CEC_AXIS_DATA_W-1:`CEC_SOFT_W+`CEC_DEC_W] == 0 && !m_axis_tuser[7])
  else fail("stream reserved bits set");

  assert property (@(posedge clk) disable iff (rst) s_apb_pslverr |-> s_apb_pready)
  else fail("PSLVERR without PREADY");

  // Outputs are checked from the second cycle of reset on. The flag starts at zero on purpose, because
  // $past would start from a random value when registers are randomized.
  logic reset_taken;
  initial reset_taken = 1'b0;
  always @(posedge clk) reset_taken <= rst;

  assert property (@(posedge clk) rst && reset_taken |->
                   !s_apb_pready && !s_apb_pslverr && !m_axis_tvalid && !m_cmd_valid && !irq)
  else fail("an output is high during reset");

  // Per-port block order through the slots, the beats and the output FIFO
  int last_seq[NUM_PORTS];
  int overrun_balance[NUM_PORTS];
  int issue_balance[NUM_PORTS];
  int issued_seq[NUM_PORTS][$];
  logic [`CEC_BEAT_W-1:0] fifo_beats[NUM_PORTS][$];
  int beat_index[NUM_PORTS];

  // Rows in read order, and each read's address WB_DELAY cycles back
  int expected_rows[$];
  logic [`CEC_WB_DELAY-1:0] read_valid_line;
  logic [`CEC_POOL_ADDR_W-1:0] read_addr_line[`CEC_WB_DELAY];

  // Regions seen by each port since its previous slot
  bit region_known[NUM_PORTS];
  int region_base[NUM_PORTS];
  int region_size[NUM_PORTS];
  bit region_hit[NUM_PORTS];
  int region_hit_by[NUM_PORTS];

  always @(posedge clk) begin
    if (rst) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        last_seq[p] = -1;
        overrun_balance[p] = 0;
        issue_balance[p] = 0;
        issued_seq[p].delete();
        fifo_beats[p].delete();
        beat_index[p]   = 0;
        region_known[p] = 0;
        region_hit[p]   = 0;
      end
      expected_rows.delete();
      read_valid_line = '0;
    end else begin
      // Slots and history-only jobs
      if (slot_valid) begin
        int port;
        int seq;
        int fill;
        int rows;
        int base;
        int size;
        int want_rows;
        int want_len;
        port = int'(slot_desc[`CEC_DESC_PORT]);
        seq  = int'(slot_desc[`CEC_DESC_SEQ]);
        fill = int'(slot_desc[`CEC_DESC_FILL]);
        slots_checked++;
        if (port >= NUM_PORTS) fail($sformatf("slot for port %0d", port));
        if (fill == 0) begin
          if (seq != 0) fail($sformatf("port %0d block 0 carries SEQ %0d", port, seq));
          overrun_balance[port] = 0;
          region_known[port] = 0;
        end else if (last_seq[port] >= 0 && seq != ((last_seq[port] + 1) % 16)) begin
          fail($sformatf("port %0d SEQ %0d follows %0d", port, seq, last_seq[port]));
        end
        last_seq[port] = seq;
        issue_balance[port]--;

        if (slot_desc[`CEC_DESC_HIST_ONLY]) begin
          overrun_balance[port]--;
        end else begin
          rows = int'(slot_desc[`CEC_CFG_ROWS]);
          base = int'(slot_desc[`CEC_CFG_BASE]);
          size = 16 * ((rows + 1) / 2);
          want_rows = rows_of(
            int'(slot_desc[`CEC_CFG_NEC]),
            int'(slot_desc[`CEC_CFG_NFF]),
            int'(slot_desc[`CEC_CFG_NFB])
          );
          want_len = len_of(want_rows, int'(slot_desc[`CEC_CFG_DECIM]));
          if (rows != want_rows)
            fail($sformatf("port %0d slot with %0d rows, lengths give %0d", port, rows, want_rows));
          if (int'(slot_desc[`CEC_CFG_LEN]) != want_len)
            fail($sformatf(
                 "port %0d slot length %0d, want %0d", port, slot_desc[`CEC_CFG_LEN], want_len));
          if (base % 16 != 0 || base + size > `CEC_POOL_WORDS)
            fail($sformatf("port %0d region %0d+%0d outside the pool", port, base, size));
          for (int c = 0; c < rows; c++) expected_rows.push_back(base + 8 * c);
          issued_seq[port].push_back(seq);

          // Another port's slot inside this port's region since its own last slot
          if (region_known[port] && region_hit[port])
            fail($sformatf(
                 "port %0d region %0d+%0d used by port %0d while reserved",
                 port,
                 region_base[port],
                 region_size[port],
                 region_hit_by[port]
                 ));
          if (region_known[port]) regions_checked++;
          for (int q = 0; q < NUM_PORTS; q++) begin
            if (q != port && region_known[q] && base < region_base[q] + region_size[q] &&
                region_base[q] < base + size) begin
              region_hit[q] = 1;
              region_hit_by[q] = port;
            end
          end
          region_known[port] = 1;
          region_base[port]  = base;
          region_size[port]  = size;
          region_hit[port]   = 0;
        end
      end

      // Each slot or job answers one issue-or-drop event and each job one overrun, give or take a pipeline
      if (overrun_valid) overrun_balance[int'(overrun_port)]++;
      if (issue_valid) issue_balance[int'(issue_port)]++;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (overrun_balance[p] > 2 || overrun_balance[p] < -2)
          fail($sformatf(
               "port %0d overruns and history-only jobs differ by %0d", p, overrun_balance[p]));
        if (issue_balance[p] > 2 || issue_balance[p] < -2)
          fail($sformatf("port %0d issue events and slots differ by %0d", p, issue_balance[p]));
      end

      // Row reads in order and inside the slot's region
      if (seq_valid) begin
        rows_checked++;
        if (expected_rows.size() == 0)
          fail($sformatf("row read at %0d outside any slot", seq_addr));
        else begin
          int want;
          want = expected_rows.pop_front();
          if (int'(seq_addr) != want) fail($sformatf("row read at %0d, want %0d", seq_addr, want));
        end
      end

      // Write-backs exactly WB_DELAY after the read of the same row, never in the half being read
      if (wb_valid) begin
        writes_checked++;
        if (!read_valid_line[`CEC_WB_DELAY-1] || read_addr_line[`CEC_WB_DELAY-1] != wb_addr)
          fail($sformatf(
               "write-back at %0d without a read of it %0d cycles before", wb_addr, `CEC_WB_DELAY));
        if (seq_valid && seq_addr[3] == wb_addr[3])
          fail($sformatf("read of %0d and write-back of %0d in one bank half", seq_addr, wb_addr));
      end
      read_valid_line = {read_valid_line[`CEC_WB_DELAY-2:0], seq_valid};
      for (int i = `CEC_WB_DELAY - 1; i > 0; i--) read_addr_line[i] = read_addr_line[i-1];
      read_addr_line[0] = seq_addr;

      // Beats leave the feedback unit in block order
      if (beat_valid) begin
        int port;
        port = int'(beat_data[BEAT_PORT_LSB+:`CEC_PORT_W]);
        if (beat_index[port] == 0) begin
          if (issued_seq[port].size() == 0)
            fail($sformatf("port %0d beat without an issued slot", port));
          else begin
            int want;
            want = issued_seq[port].pop_front();
            if (int'(beat_data[BEAT_SEQ_LSB+:4]) != want)
              fail(
                  $sformatf(
                  "port %0d beat of block %0d, slot was %0d", port, beat_data[BEAT_SEQ_LSB+:4], want
                  ));
          end
        end
        if (beat_data[BEAT_LAST] != (beat_index[port] == 7))
          fail($sformatf(
               "port %0d beat %0d with last %0d", port, beat_index[port], beat_data[BEAT_LAST]));
        beat_index[port] = (beat_index[port] + 1) % 8;
        fifo_beats[port].push_back(beat_data);
      end

      // Output FIFO loses, duplicates and reorders nothing
      if (m_axis_tvalid && m_axis_tready) begin
        int port;
        logic [`CEC_BEAT_W-1:0] seen;
        port = int'(m_axis_tdest);
        beats_checked++;
        seen = {m_axis_tuser, m_axis_tlast, m_axis_tdest, m_axis_tdata[BEAT_PORT_LSB-1:0]};
        if (fifo_beats[port].size() == 0)
          fail($sformatf("port %0d stream beat never produced", port));
        else begin
          logic [`CEC_BEAT_W-1:0] want;
          want = fifo_beats[port].pop_front();
          if (seen != want)
            fail($sformatf("port %0d stream beat %h, produced %h", port, seen, want));
        end
      end
    end
  end

  final
    $display(
        "invariants: %0d slots, %0d rows, %0d write-backs, %0d stream beats, %0d region intervals checked",
        slots_checked,
        rows_checked,
        writes_checked,
        beats_checked,
        regions_checked
    );

  // Cover points of the test plan
  logic        slot_normal;
  logic [ 2:0] slot_freeze;
  logic [ 8:0] slot_nec;
  logic [ 5:0] slot_nff;
  logic [ 4:0] slot_nfb;
  logic        traffic_reg;

  assign slot_normal = slot_valid && !slot_desc[`CEC_DESC_HIST_ONLY];
  assign slot_freeze = slot_desc[`CEC_CFG_FREEZE];
  assign slot_nec = slot_desc[`CEC_CFG_NEC];
  assign slot_nff = slot_desc[`CEC_CFG_NFF];
  assign slot_nfb = slot_desc[`CEC_CFG_NFB];

  // Traffic seen in the last 64 cycles, for a reset that cuts into it
  int unsigned traffic_age = 64;
  always_ff @(posedge clk) begin
    if (slot_valid || m_axis_tvalid) traffic_age <= 0;
    else if (traffic_age < 64) traffic_age <= traffic_age + 1;
  end
  assign traffic_reg = traffic_age < 64;

  c_hist_only :
  cover property (@(posedge clk) disable iff (rst) slot_valid && slot_desc[`CEC_DESC_HIST_ONLY]);
  c_cfg_first :
  cover property (@(posedge clk) disable iff (rst) slot_normal && slot_desc[`CEC_DESC_CFG_FIRST] &&
                  slot_desc[`CEC_DESC_FILL] != 0);
  c_clip :
  cover property (@(posedge clk) disable iff (rst) slot_normal && slot_desc[`CEC_DESC_CLIP]);
  c_clip_train :
  cover property (@(posedge clk) disable iff (rst) slot_normal && slot_desc[`CEC_DESC_CLIP] &&
                  slot_desc[`CEC_CFG_MODE] == `CEC_MODE_TRAIN);
  c_len_max :
  cover property (@(posedge clk) disable iff (rst) slot_normal && slot_desc[`CEC_CFG_LEN] == `CEC_SLOT_LEN_MAX);
  c_len_min :
  cover property (@(posedge clk) disable iff (rst) slot_normal && slot_desc[`CEC_CFG_LEN] == `CEC_SLOT_LEN_MIN);
  c_period_min :
  cover property (@(posedge clk) disable iff (rst) slot_normal && slot_desc[`CEC_CFG_PERIOD] == `CEC_PERIOD_MIN);
  c_period_max :
  cover property (@(posedge clk) disable iff (rst) slot_normal && slot_desc[`CEC_CFG_PERIOD] == `CEC_PERIOD_MAX);

  // Filter length corners
  c_nec_min :
  cover property (@(posedge clk) disable iff (rst) slot_normal && slot_nec == `CEC_NEC_MIN);
  c_nec_max :
  cover property (@(posedge clk) disable iff (rst) slot_normal && slot_nec == `CEC_NEC_MAX);
  c_nff_min :
  cover property (@(posedge clk) disable iff (rst) slot_normal && slot_nff == `CEC_NFF_MIN);
  c_nff_max :
  cover property (@(posedge clk) disable iff (rst) slot_normal && slot_nff == `CEC_NFF_MAX);
  c_nfb_none :
  cover property (@(posedge clk) disable iff (rst) slot_normal && slot_nfb == 0);
  c_nfb_max :
  cover property (@(posedge clk) disable iff (rst) slot_normal && slot_nfb == `CEC_NFB_MAX);

  // Decimation codes, keeping every first, second, fourth and eighth error
  c_decim_1 :
  cover property (@(posedge clk) disable iff (rst) slot_normal && slot_desc[`CEC_CFG_DECIM] == 0);
  c_decim_2 :
  cover property (@(posedge clk) disable iff (rst) slot_normal && slot_desc[`CEC_CFG_DECIM] == 1);
  c_decim_4 :
  cover property (@(posedge clk) disable iff (rst) slot_normal && slot_desc[`CEC_CFG_DECIM] == 2);
  c_decim_8 :
  cover property (@(posedge clk) disable iff (rst) slot_normal && slot_desc[`CEC_CFG_DECIM] == 3);

  // PAM orders
  c_pam_4 :
  cover property (@(posedge clk) disable iff (rst) slot_normal && slot_desc[`CEC_CFG_PAM] == `CEC_PAM_4);
  c_pam_8 :
  cover property (@(posedge clk) disable iff (rst) slot_normal && slot_desc[`CEC_CFG_PAM] == `CEC_PAM_8);
  c_pam_16 :
  cover property (@(posedge clk) disable iff (rst) slot_normal && slot_desc[`CEC_CFG_PAM] == `CEC_PAM_16);
  c_pam_32 :
  cover property (@(posedge clk) disable iff (rst) slot_normal && slot_desc[`CEC_CFG_PAM] == `CEC_PAM_32);

  // Freeze bits (ec, ff, fb), every combination
  c_freeze_0 :
  cover property (@(posedge clk) disable iff (rst) slot_normal && slot_freeze == 3'd0);
  c_freeze_1 :
  cover property (@(posedge clk) disable iff (rst) slot_normal && slot_freeze == 3'd1);
  c_freeze_2 :
  cover property (@(posedge clk) disable iff (rst) slot_normal && slot_freeze == 3'd2);
  c_freeze_3 :
  cover property (@(posedge clk) disable iff (rst) slot_normal && slot_freeze == 3'd3);
  c_freeze_4 :
  cover property (@(posedge clk) disable iff (rst) slot_normal && slot_freeze == 3'd4);
  c_freeze_5 :
  cover property (@(posedge clk) disable iff (rst) slot_normal && slot_freeze == 3'd5);
  c_freeze_6 :
  cover property (@(posedge clk) disable iff (rst) slot_normal && slot_freeze == 3'd6);
  c_freeze_7 :
  cover property (@(posedge clk) disable iff (rst) slot_normal && slot_freeze == 3'd7);

  c_train :
  cover property (@(posedge clk) disable iff (rst) slot_normal && slot_desc[`CEC_CFG_MODE] == `CEC_MODE_TRAIN);
  c_read_and_write_back :
  cover property (@(posedge clk) disable iff (rst) seq_valid && wb_valid);
  c_overrun :
  cover property (@(posedge clk) disable iff (rst) overrun_valid);
  c_stream_stall :
  cover property (@(posedge clk) disable iff (rst) m_axis_tvalid && !m_axis_tready);
  c_reset_in_traffic :
  cover property (@(posedge clk) rst && $past(!rst && traffic_reg));

endmodule

bind cec_top cec_invariants_chk u_invariants (
    .clk(clk),
    .rst(rst),
    .m_cmd_valid(m_cmd_valid),
    .s_apb_pready(s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata(m_axis_tdata),
    .m_axis_tdest(m_axis_tdest),
    .m_axis_tlast(m_axis_tlast),
    .m_axis_tuser(m_axis_tuser),
    .irq(irq),
    .slot_valid(slot_valid),
    .slot_desc(slot_desc),
    .seq_valid(seq_valid),
    .seq_addr(seq_addr),
    .wb_valid(wb_valid),
    .wb_addr(wb_addr),
    .issue_valid(issue_valid),
    .issue_port(issue_port),
    .overrun_valid(overrun_valid),
    .overrun_port(overrun_port),
    .beat_valid(beat_valid),
    .beat_data(beat_data)
);
