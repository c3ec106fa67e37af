`include "cec_defs.vh"

// Bound checker for the history store
module cec_hist_store_chk (
    input wire                      clk,
    input wire                      rst,
    input wire                      slot_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Only the job fields and tap lengths are checked.
    input wire [   `CEC_DESC_W-1:0] slot_desc,
    // verilator lint_on UNUSEDSIGNAL
    input wire                      seq_valid,
    input wire [    `CEC_ROW_W-1:0] seq_row,
    input wire                      slot_rd_valid,
    input wire                      job_rd_valid,
    input wire                      bb_rd_en,
    input wire [   `CEC_PORT_W-1:0] bb_rd_port,
    input wire [    `CEC_BUF_W-1:0] bb_rd_buf,
    input wire [     `CEC_BB_W-1:0] bb_rd_data,
    input wire                      tx_rd_en,
    input wire                      tx_wr_en,
    input wire                      rx_rd_en,
    input wire                      rx_wr_en,
    input wire [`CEC_TX_ADDR_W-1:0] tx_addr,
    input wire [`CEC_RX_ADDR_W-1:0] rx_addr,
    input wire                      win_valid_reg,
    input wire [    `CEC_ROW_W-1:0] win_row_reg
);

  localparam ROW_LAT = `CEC_ROW_LAT;

  // Job tracking
  reg job_open;
  reg job_hist;
  reg [`CEC_PORT_W-1:0] job_port;
  reg [`CEC_NEC_W-1:0] job_nec;
  reg [`CEC_NFF_W-1:0] job_nff;
  reg [1:0] tx_appends;
  reg [1:0] rx_appends;
  reg [5:0] tx_reads;
  reg [5:0] rx_reads;
  reg [1:0] warm;

  wire [`CEC_PORT_W-1:0] port_now = slot_valid ? slot_desc[`CEC_DESC_PORT] : job_port;
  wire [`CEC_TX_ADDR_W-1:0] tx_first = port_now * `CEC_TX_LINE_WORDS;
  wire [`CEC_RX_ADDR_W-1:0] rx_first = port_now * `CEC_RX_LINE_WORDS;
  // verilator lint_off UNUSEDSIGNAL
  // The low bits fall away in the divisions by eight.
  wire [`CEC_NEC_W-1:0] nec_round = job_nec + 9'd14;
  wire [`CEC_NFF_W:0] nff_round = {1'b0, job_nff} + 7'd14;
  // verilator lint_on UNUSEDSIGNAL
  wire [5:0] tx_limit = nec_round[8:3];
  wire [5:0] rx_limit = {2'b00, nff_round[6:3]};

  always @(posedge clk) begin
    if (rst) begin
      job_open   <= 1'b0;
      tx_appends <= 2'd0;
      rx_appends <= 2'd0;
      tx_reads   <= 6'd0;
      rx_reads   <= 6'd0;
      warm       <= 2'd0;
    end else begin
      if (warm != 2'd3) begin
        warm <= warm + 2'd1;
      end
      if (slot_valid) begin
        job_open   <= 1'b1;
        job_hist   <= slot_desc[`CEC_DESC_HIST_ONLY];
        job_port   <= slot_desc[`CEC_DESC_PORT];
        job_nec    <= slot_desc[`CEC_CFG_NEC];
        job_nff    <= slot_desc[`CEC_CFG_NFF];
        tx_appends <= 2'd0;
        rx_appends <= 2'd0;
        tx_reads   <= {5'd0, tx_rd_en};
        rx_reads   <= {5'd0, rx_rd_en};
      end else begin
        tx_appends <= tx_appends + {1'b0, tx_wr_en};
        rx_appends <= rx_appends + {1'b0, rx_wr_en};
        tx_reads   <= tx_reads + {5'd0, tx_rd_en};
        rx_reads   <= rx_reads + {5'd0, rx_rd_en};
      end
    end
  end

  // One access per line RAM and cycle
  a_tx_one_access :
  assert property (@(posedge clk) disable iff (rst) !(tx_rd_en && tx_wr_en));
  a_rx_one_access :
  assert property (@(posedge clk) disable iff (rst) !(rx_rd_en && rx_wr_en));

  // Exactly one append to each line per slot or job
  a_tx_append_once :
  assert property (@(posedge clk) disable iff (rst) slot_valid && job_open |-> tx_appends == 2'd1);
  a_rx_append_once :
  assert property (@(posedge clk) disable iff (rst) slot_valid && job_open |-> rx_appends == 2'd1);
  a_tx_no_second_append :
  assert property (@(posedge clk) disable iff (rst) tx_wr_en |-> tx_appends == 2'd0 && !slot_valid);
  a_rx_no_second_append :
  assert property (@(posedge clk) disable iff (rst) rx_wr_en |-> rx_appends == 2'd0 && !slot_valid);

  // A history-only job appends in its second cycle and reads no line
  a_job_append :
  assert property (@(posedge clk) disable iff (rst)
      slot_valid && slot_desc[`CEC_DESC_HIST_ONLY] |=> tx_wr_en && rx_wr_en);
  a_job_no_read :
  assert property (@(posedge clk) disable iff (rst)
      job_open && job_hist && !slot_valid |-> !tx_rd_en && !rx_rd_en);

  // Reads stay within the slot's budget and come before the append
  a_tx_read_budget :
  assert property (@(posedge clk) disable iff (rst)
      tx_rd_en && !slot_valid |-> tx_reads < tx_limit && tx_appends == 2'd0);
  a_rx_read_budget :
  assert property (@(posedge clk) disable iff (rst)
      rx_rd_en && !slot_valid |-> rx_reads < rx_limit && rx_appends == 2'd0);

  // Every access stays in the port's own lines
  a_tx_in_line :
  assert property (@(posedge clk) disable iff (rst)
      tx_rd_en || tx_wr_en |-> tx_addr >= tx_first
      && tx_addr < tx_first + `CEC_TX_LINE_WORDS);
  a_rx_in_line :
  assert property (@(posedge clk) disable iff (rst)
      rx_rd_en || rx_wr_en |-> rx_addr >= rx_first
      && rx_addr < rx_first + `CEC_RX_LINE_WORDS);

  // Block buffer read requested in the cycle before every slot and two
  // cycles before every history-only job, since the AFE interface reads a
  // cycle after the request
  wire slot_start = slot_valid && !slot_desc[`CEC_DESC_HIST_ONLY];
  wire job_start = slot_valid && slot_desc[`CEC_DESC_HIST_ONLY];

  a_bb_read :
  assert property (@(posedge clk) disable iff (rst) bb_rd_en == (slot_rd_valid || job_rd_valid));
  a_bb_fields :
  assert property (@(posedge clk) disable iff (rst)
      slot_start |-> warm != 2'd0 && $past(bb_rd_en) && !$past(job_rd_valid)
      && $past(bb_rd_port) == slot_desc[`CEC_DESC_PORT]
      && $past(bb_rd_buf) == slot_desc[`CEC_DESC_BUF]);
  a_bb_job_read :
  assert property (@(posedge clk) disable iff (rst) job_start |-> warm >= 2'd2 && $past(job_rd_valid, 2)
      && slot_desc[`CEC_DESC_PORT] == $past(bb_rd_port, 2)
      && slot_desc[`CEC_DESC_BUF] == $past(bb_rd_buf, 2));
  a_bb_job_only :
  assert property (@(posedge clk) disable iff (rst) job_rd_valid |=> !slot_start);
  a_bb_read_apart :
  assert property (@(posedge clk) disable iff (rst) !(slot_rd_valid && job_rd_valid));

  // The slot's own block is taken from the buffer output two cycles after
  // the request, so that output must hold between reads
  a_bb_hold :
  assert property (@(posedge clk) disable iff (rst)
      warm >= 2'd2 && !$past(bb_rd_en, 2) |-> $stable(bb_rd_data));

  // Windows follow their row by exactly ROW_LAT cycles
  a_win_aligned :
  assert property (@(posedge clk) disable iff (rst || warm != 2'd3) win_valid_reg == $past(
      seq_valid, ROW_LAT
  ));
  a_win_row :
  assert property (@(posedge clk) disable iff (rst || warm != 2'd3)
      win_valid_reg |-> win_row_reg == $past(
      seq_row, ROW_LAT
  ));

endmodule

bind cec_hist_store cec_hist_store_chk u_hist_store_chk (
    .clk          (clk),
    .rst          (rst),
    .slot_valid   (slot_valid),
    .slot_desc    (slot_desc),
    .seq_valid    (seq_valid),
    .seq_row      (seq_row),
    .slot_rd_valid(slot_rd_valid),
    .job_rd_valid (job_rd_valid),
    .bb_rd_en     (bb_rd_en),
    .bb_rd_port   (bb_rd_port),
    .bb_rd_buf    (bb_rd_buf),
    .bb_rd_data   (bb_rd_data),
    .tx_rd_en     (tx_rd_en),
    .tx_wr_en     (tx_wr_en),
    .rx_rd_en     (rx_rd_en),
    .rx_wr_en     (rx_wr_en),
    .tx_addr      (tx_addr),
    .rx_addr      (rx_addr),
    .win_valid_reg(win_valid_reg),
    .win_row_reg  (win_row_reg)
);
