// Bank, write-back, pool and clear rules of the coefficient store
`include "cec_defs.vh"

module cec_coef_store_chk (
    input logic                                  clk,
    input logic                                  rst,
    input logic                                  pool_waiting,
    input logic                                  seq_valid,
    input logic                                  seq_first,
    input logic                                  seq_last,
    input logic                                  seq_phase,
    input logic [                `CEC_ROW_W-1:0] seq_row,
    input logic [          `CEC_POOL_ADDR_W-1:0] seq_addr,
    input logic [`CEC_ROW_WORDS*`CEC_KIND_W-1:0] seq_kind,
    input logic [          `CEC_ROW_WORDS*4-1:0] seq_fb_idx,
    input logic                                  wb_valid,
    input logic [          `CEC_POOL_ADDR_W-1:0] wb_addr,
    input logic [            `CEC_ROW_WORDS-1:0] wb_mask,
    input logic                                  pool_req_valid,
    input logic                                  pool_req_write,
    input logic [          `CEC_POOL_ADDR_W-1:0] pool_req_addr,
    input logic [               `CEC_COEF_W-1:0] pool_req_wdata,
    input logic                                  gap_ack,
    input logic                                  row_valid,
    input logic                                  row_first,
    input logic                                  row_last,
    input logic                                  row_phase,
    input logic [                `CEC_ROW_W-1:0] row_index,
    input logic [          `CEC_POOL_ADDR_W-1:0] row_addr,
    input logic [`CEC_ROW_WORDS*`CEC_KIND_W-1:0] row_kind,
    input logic [          `CEC_ROW_WORDS*4-1:0] row_fb_idx,
    input logic                                  pool_resp_valid,
    input logic                                  gap_req,
    input logic                                  clear_done,
    input logic [            `CEC_NUM_BANKS-1:0] bank_read,
    input logic [            `CEC_NUM_BANKS-1:0] bank_write,
    input logic [            `CEC_NUM_BANKS-1:0] bank_pool,
    input logic [            `CEC_NUM_BANKS-1:0] bank_clear
);

  // Properties of the formal proof, run in simulation. That padding and frozen words
  // get no mask bit is asserted by the adaptation checker, and here that the banks
  // write exactly the masked words.
  localparam int F_HALF = `CEC_NUM_BANKS / 2;
  localparam int F_HALF_BIT = `CEC_BANK_SEL_W - 1;
  localparam int F_POOL_BOUND = `CEC_GAP_TIMEOUT + `CEC_SLOT_LEN_MAX + 4;

  int unsigned f_pool_wait;

  always_ff @(posedge clk) begin
    if (rst || !pool_req_valid || pool_resp_valid || !clear_done) f_pool_wait <= 0;
    else f_pool_wait <= f_pool_wait + 1;
  end

  function automatic logic [`CEC_NUM_BANKS-1:0] f_place(input logic [`CEC_POOL_ADDR_W-1:0] addr,
                                                        input logic [`CEC_ROW_WORDS-1:0] words);
    f_place = addr[F_HALF_BIT] ? {words, {F_HALF{1'b0}}} : {{F_HALF{1'b0}}, words};
  endfunction

  f_meet :
  assert property (@(posedge clk) disable iff (rst) (bank_read & bank_write) == '0)
  else $error("row read and write-back on one bank");

  f_read_served :
  assert property (@(posedge clk) disable iff (rst)
      seq_valid |=> bank_read == f_place($past(seq_addr), '1))
  else $error("row read did not reach its bank half");

  f_write_served :
  assert property (@(posedge clk) disable iff (rst)
      wb_valid |=> bank_write == f_place($past(wb_addr), $past(wb_mask)))
  else $error("write-back did not reach exactly its masked banks");

  f_pool_bound :
  assert property (@(posedge clk) disable iff (rst) pool_req_valid |-> f_pool_wait <= F_POOL_BOUND)
  else $error("pool access waited %0d cycles", f_pool_wait);

  localparam int CLEAR_CYCLES = `CEC_BANK_DEPTH;
  localparam int WAIT_MAX = 1023;
  localparam int WB_DELAY = `CEC_WB_DELAY;
  localparam int ROW_LAT = `CEC_ROW_LAT;
  localparam int GAP_TIMEOUT = `CEC_GAP_TIMEOUT;
  localparam int FIELDS_W = 3 + `CEC_ROW_W + `CEC_POOL_ADDR_W + `CEC_ROW_WORDS * (`CEC_KIND_W + 4);
  localparam int POOL_FIELDS_W = 1 + `CEC_POOL_ADDR_W + `CEC_COEF_W;

  // Cycle parity and clear time
  // Cycle 0 is the first cycle after reset, and slots start on even cycles from there.
  logic        parity_reg;
  int unsigned since_reset_reg;
  int unsigned pool_wait_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      parity_reg      <= 1'b0;
      since_reset_reg <= 0;
    end else begin
      parity_reg <= !parity_reg;
      if (since_reset_reg <= CLEAR_CYCLES) begin
        since_reset_reg <= since_reset_reg + 1;
      end
    end
  end

  // Cycles the current pool request has waited since the clear
  always_ff @(posedge clk) begin
    if (rst || !pool_req_valid || pool_resp_valid || !clear_done) begin
      pool_wait_reg <= 0;
    end else if (pool_wait_reg < WAIT_MAX) begin
      pool_wait_reg <= pool_wait_reg + 1;
    end
  end

  // One access per bank and cycle
  a_read_write :
  assert property (@(posedge clk) disable iff (rst) (bank_read & bank_write) == '0)
  else $error("bank read and written in one cycle: read %h write %h", bank_read, bank_write);

  a_read_pool :
  assert property (@(posedge clk) disable iff (rst) (bank_read & bank_pool) == '0)
  else $error("bank read by the row and the pool in one cycle");

  a_write_pool :
  assert property (@(posedge clk) disable iff (rst) (bank_write & bank_pool) == '0)
  else $error("bank written back and accessed by the pool in one cycle");

  a_clear_alone :
  assert property (@(posedge clk) disable iff (rst)
      (bank_clear != '0) |-> (bank_read | bank_write | bank_pool) == '0)
  else $error("bank access during the clear");

  a_pool_one_bank :
  assert property (@(posedge clk) disable iff (rst) $onehot0(bank_pool))
  else $error("pool access to more than one bank");

  // Row read order
  a_row_parity :
  assert property (@(posedge clk) disable iff (rst) seq_valid |-> seq_row[0] == parity_reg)
  else $error("row %0d read on a cycle of the wrong parity", seq_row);

  a_row_aligned :
  assert property (@(posedge clk) disable iff (rst)
      seq_valid |-> seq_addr[`CEC_BANK_SEL_W-1:0] == {seq_row[0], 3'b000})
  else $error("row %0d at address %0d is not in its own bank half", seq_row, seq_addr);

  // Read history
  logic [WB_DELAY-1:0] read_hist_reg;
  logic [`CEC_POOL_ADDR_W-1:0] read_addr_hist_reg[WB_DELAY];
  logic [FIELDS_W-1:0] fields_hist_reg[ROW_LAT];

  wire [FIELDS_W-1:0] seq_fields = {
    seq_first, seq_last, seq_phase, seq_row, seq_addr, seq_kind, seq_fb_idx
  };
  wire [FIELDS_W-1:0] row_fields = {
    row_first, row_last, row_phase, row_index, row_addr, row_kind, row_fb_idx
  };

  always_ff @(posedge clk) begin
    if (rst) begin
      read_hist_reg <= '0;
    end else begin
      read_hist_reg <= {read_hist_reg[WB_DELAY-2:0], seq_valid};
    end
    read_addr_hist_reg[0] <= seq_addr;
    for (int i = 1; i < WB_DELAY; i++) begin
      read_addr_hist_reg[i] <= read_addr_hist_reg[i-1];
    end
    fields_hist_reg[0] <= seq_fields;
    for (int i = 1; i < ROW_LAT; i++) begin
      fields_hist_reg[i] <= fields_hist_reg[i-1];
    end
  end

  wire                        read_then = read_hist_reg[WB_DELAY-1];
  wire [`CEC_POOL_ADDR_W-1:0] read_addr_then = read_addr_hist_reg[WB_DELAY-1];
  wire                        row_due = read_hist_reg[ROW_LAT-1];
  wire [        FIELDS_W-1:0] row_fields_due = fields_hist_reg[ROW_LAT-1];

  // Write-back timing
  a_wb_delay :
  assert property (@(posedge clk) disable iff (rst)
      wb_valid |-> read_then && wb_addr == read_addr_then)
  else $error("write-back of %0d is not the row read %0d cycles earlier", wb_addr, WB_DELAY);

  // Row bus latency
  a_row_valid :
  assert property (@(posedge clk) disable iff (rst) row_valid == row_due)
  else $error("row bus valid out of step with the read");

  a_row_fields :
  assert property (@(posedge clk) disable iff (rst) row_valid |-> row_fields == row_fields_due)
  else $error("row bus fields differ from the read");

  // Pool handshake
  logic                     pool_open_reg;
  logic [POOL_FIELDS_W-1:0] pool_fields_reg;

  wire  [POOL_FIELDS_W-1:0] pool_fields = {pool_req_write, pool_req_addr, pool_req_wdata};

  always_ff @(posedge clk) begin
    if (rst) begin
      pool_open_reg <= 1'b0;
    end else begin
      pool_open_reg <= pool_req_valid && !pool_resp_valid;
    end
    pool_fields_reg <= pool_fields;
  end

  a_pool_hold :
  assert property (@(posedge clk) disable iff (rst)
      pool_open_reg |-> pool_req_valid && pool_fields == pool_fields_reg)
  else $error("pool request dropped or changed before its response");

  a_pool_resp_req :
  assert property (@(posedge clk) disable iff (rst) pool_resp_valid |-> pool_req_valid)
  else $error("pool response without a request");

  // Pool service from the registered request
  // A request is served once, never in its arrival cycle, and on the bank of its address.
  logic pool_done_reg;

  always_ff @(posedge clk) begin
    if (rst || pool_resp_valid) begin
      pool_done_reg <= 1'b0;
    end else if (bank_pool != '0) begin
      pool_done_reg <= 1'b1;
    end
  end

  a_pool_once :
  assert property (@(posedge clk) disable iff (rst)
      (bank_pool != '0) |-> pool_req_valid && !pool_done_reg && !pool_resp_valid)
  else $error("pool request served twice or without a request");

  a_pool_registered :
  assert property (@(posedge clk) disable iff (rst)
      (bank_pool != '0) |-> since_reset_reg != 0 && $past(pool_req_valid))
  else $error("pool request served in its arrival cycle");

  a_pool_bank :
  assert property (@(posedge clk) disable iff (rst)
      (bank_pool != '0) |-> bank_pool == (`CEC_NUM_BANKS'(1) << pool_req_addr[`CEC_BANK_SEL_W-1:0]))
  else $error("pool request served on bank %h for address %0d", bank_pool, pool_req_addr);

  a_pool_resp_pulse :
  assert property (@(posedge clk) disable iff (rst) pool_resp_valid |=> !pool_resp_valid)
  else $error("pool response longer than one cycle");

  // Clear after reset
  a_clear_busy :
  assert property (@(posedge clk) disable iff (rst)
      since_reset_reg < CLEAR_CYCLES |-> !clear_done && bank_clear == '1)
  else $error("clear ended early at cycle %0d", since_reset_reg);

  a_clear_end :
  assert property (@(posedge clk) disable iff (rst)
      since_reset_reg >= CLEAR_CYCLES |-> clear_done && bank_clear == '0)
  else $error("clear not done at cycle %0d", since_reset_reg);

  a_nothing_early :
  assert property (@(posedge clk) disable iff (rst)
      !clear_done |-> !seq_valid && !wb_valid && !pool_resp_valid &&
                      (bank_read | bank_write | bank_pool) == '0)
  else $error("engine or pool access served before the clear finished");

  // Gap request, which a reset clears
  a_gap_wait :
  assert property (@(posedge clk) disable iff (rst)
      gap_req && (since_reset_reg == 0 || !$past(gap_req)) |-> pool_wait_reg >= GAP_TIMEOUT)
  else $error("gap requested after %0d cycles of waiting", pool_wait_reg);

  a_gap_level :
  assert property (@(posedge clk) disable iff (rst) gap_req && !gap_ack |=> gap_req)
  else $error("gap request dropped without an acknowledge");

  a_gap_ack_req :
  assert property (@(posedge clk) disable iff (rst) gap_ack |-> gap_req)
  else $error("gap acknowledge without a request");

  a_gap_drop :
  assert property (@(posedge clk) disable iff (rst)
      gap_ack |=> !gap_req || pool_wait_reg >= GAP_TIMEOUT)
  else $error("gap request held after its acknowledge");

  a_gap_free :
  assert property (@(posedge clk) disable iff (rst) gap_ack |-> !seq_valid ##1 !seq_valid)
  else $error("row read inside a gap");

  a_gap_served :
  assert property (@(posedge clk) disable iff (rst)
      gap_ack && pool_req_valid && !pool_resp_valid |-> ##[1:4] pool_resp_valid)
  else $error("pool request not served in the gap");

  // Cover points of the test plan
  c_pool_wait_clear :
  cover property (@(posedge clk) disable iff (rst) pool_req_valid && !clear_done);
  c_pool_wait_bank :
  cover property (@(posedge clk) disable iff (rst) pool_waiting && pool_wait_reg > 16);
  c_pool_wait_gap :
  cover property (@(posedge clk) disable iff (rst) gap_ack && pool_req_valid && !pool_resp_valid);

endmodule

bind cec_coef_store cec_coef_store_chk u_chk (
    .clk            (clk),
    .rst            (rst),
    .pool_waiting   (pool_waiting),
    .seq_valid      (seq_valid),
    .seq_first      (seq_first),
    .seq_last       (seq_last),
    .seq_phase      (seq_phase),
    .seq_row        (seq_row),
    .seq_addr       (seq_addr),
    .seq_kind       (seq_kind),
    .seq_fb_idx     (seq_fb_idx),
    .wb_valid       (wb_valid),
    .wb_addr        (wb_addr),
    .wb_mask        (wb_mask),
    .pool_req_valid (pool_req_valid),
    .pool_req_write (pool_req_write),
    .pool_req_addr  (pool_req_addr),
    .pool_req_wdata (pool_req_wdata),
    .gap_ack        (gap_ack),
    .row_valid      (row_valid),
    .row_first      (row_first),
    .row_last       (row_last),
    .row_phase      (row_phase),
    .row_index      (row_index),
    .row_addr       (row_addr),
    .row_kind       (row_kind),
    .row_fb_idx     (row_fb_idx),
    .pool_resp_valid(pool_resp_valid),
    .gap_req        (gap_req),
    .clear_done     (clear_done),
    .bank_read      (bank_read),
    .bank_write     (bank_write),
    .bank_pool      (bank_pool),
    .bank_clear     (bank_clear)
);
