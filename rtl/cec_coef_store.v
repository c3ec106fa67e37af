// Coefficient store
//
// The pool sits in 16 single-port banks, word A in bank A mod 16 at address A >> 4,
// so a row fills one half of the banks. Row reads, write-backs and pool requests are
// registered on the way in, so no bank pin is driven from a port, and the odd
// write-back delay keeps reads and write-backs in opposite halves. A pool access from
// APB takes its bank in the first cycle after its arrival that the bank is idle,
// answers through a register two cycles later, and asks the scheduler for a gap when
// it has waited too long. After reset every bank is cleared in parallel before
// anything else is served.
`include "cec_defs.vh"

module cec_coef_store (
    input  wire                                  clk,
    input  wire                                  rst,
    input  wire                                  seq_valid,
    input  wire                                  seq_first,
    input  wire                                  seq_last,
    input  wire                                  seq_phase,
    input  wire [                `CEC_ROW_W-1:0] seq_row,
    input  wire [          `CEC_POOL_ADDR_W-1:0] seq_addr,
    input  wire [`CEC_ROW_WORDS*`CEC_KIND_W-1:0] seq_kind,
    input  wire [          `CEC_ROW_WORDS*4-1:0] seq_fb_idx,
    input  wire                                  wb_valid,
    input  wire [          `CEC_POOL_ADDR_W-1:0] wb_addr,
    input  wire [`CEC_ROW_WORDS*`CEC_COEF_W-1:0] wb_words,
    input  wire [            `CEC_ROW_WORDS-1:0] wb_mask,
    input  wire                                  pool_req_valid,
    input  wire                                  pool_req_write,
    input  wire [          `CEC_POOL_ADDR_W-1:0] pool_req_addr,
    input  wire [               `CEC_COEF_W-1:0] pool_req_wdata,
    input  wire                                  gap_ack,
    output wire                                  row_valid,
    output wire                                  row_first,
    output wire                                  row_last,
    output wire                                  row_phase,
    output wire [                `CEC_ROW_W-1:0] row_index,
    output wire [          `CEC_POOL_ADDR_W-1:0] row_addr,
    output wire [`CEC_ROW_WORDS*`CEC_KIND_W-1:0] row_kind,
    output wire [          `CEC_ROW_WORDS*4-1:0] row_fb_idx,
    output reg  [`CEC_ROW_WORDS*`CEC_COEF_W-1:0] row_words,
    output wire                                  pool_resp_valid,
    output wire [               `CEC_COEF_W-1:0] pool_resp_rdata,
    output reg                                   gap_req,
    output reg                                   clear_done
);

  localparam BANKS = `CEC_NUM_BANKS;
  localparam HALF_BANKS = `CEC_NUM_BANKS / 2;
  localparam WORD_W = `CEC_COEF_W;
  localparam BANK_AW = `CEC_BANK_ADDR_W;
  localparam SEL_W = `CEC_BANK_SEL_W;
  localparam HALF_BIT = `CEC_BANK_SEL_W - 1;
  localparam ROW_BUS_W = `CEC_ROW_WORDS * `CEC_COEF_W;
  localparam KIND_BUS_W = `CEC_ROW_WORDS * `CEC_KIND_W;
  localparam FB_IDX_BUS_W = `CEC_ROW_WORDS * 4;
  localparam [BANK_AW-1:0] CLEAR_LAST = `CEC_BANK_DEPTH - 1;
  localparam WAIT_W = 10;
  localparam [WAIT_W-1:0] WAIT_LIMIT = `CEC_GAP_TIMEOUT;

  // Row fields travel together down the read pipeline
  localparam META_W = 3 + `CEC_ROW_W + `CEC_POOL_ADDR_W + KIND_BUS_W + FB_IDX_BUS_W;
  localparam META_ADDR_LSB = KIND_BUS_W + FB_IDX_BUS_W;

  // Reset clear
  reg [BANK_AW-1:0] clear_addr_reg;
  reg               clear_busy_reg;

  always @(posedge clk) begin
    if (rst) begin
      clear_addr_reg <= {BANK_AW{1'b0}};
      clear_busy_reg <= 1'b1;
      clear_done     <= 1'b0;
    end else if (clear_busy_reg) begin
      clear_addr_reg <= clear_addr_reg + 1'b1;
      if (clear_addr_reg == CLEAR_LAST) begin
        clear_busy_reg <= 1'b0;
        clear_done     <= 1'b1;
      end
    end
  end

  // Read pipeline
  wire [META_W-1:0] seq_meta = {
    seq_first, seq_last, seq_phase, seq_row, seq_addr, seq_kind, seq_fb_idx
  };
  reg [2:0] valid_pipe_reg;
  reg [META_W-1:0] meta1_reg;
  reg [META_W-1:0] meta2_reg;
  reg [META_W-1:0] meta3_reg;

  always @(posedge clk) begin
    if (rst) begin
      valid_pipe_reg <= 3'b000;
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[1:0], seq_valid};
    end
  end

  always @(posedge clk) begin
    meta1_reg <= seq_meta;
    meta2_reg <= meta1_reg;
    meta3_reg <= meta2_reg;
  end

  wire [`CEC_POOL_ADDR_W-1:0] read_addr = meta1_reg[META_ADDR_LSB+:`CEC_POOL_ADDR_W];
  wire [`CEC_POOL_ADDR_W-1:0] held_addr = meta2_reg[META_ADDR_LSB+:`CEC_POOL_ADDR_W];

  // Write-back stage
  reg                         wb_valid_reg;
  reg  [`CEC_POOL_ADDR_W-1:0] wb_addr_reg;
  reg  [       ROW_BUS_W-1:0] wb_words_reg;
  reg  [  `CEC_ROW_WORDS-1:0] wb_mask_reg;

  always @(posedge clk) begin
    if (rst) begin
      wb_valid_reg <= 1'b0;
    end else begin
      wb_valid_reg <= wb_valid;
    end
  end

  always @(posedge clk) begin
    wb_addr_reg  <= wb_addr;
    wb_words_reg <= wb_words;
    wb_mask_reg  <= wb_mask;
  end

  // Bank use this cycle
  // A word whose write-back mask bit is clear leaves its bank idle, so the pool can use it.
  wire [BANKS-1:0] bank_read;
  wire [BANKS-1:0] bank_write;
  wire [BANKS-1:0] bank_clear;
  wire [BANKS-1:0] bank_pool;
  wire [BANKS-1:0] bank_busy;

  assign bank_read = !valid_pipe_reg[0] ? {BANKS{1'b0}} :
      read_addr[HALF_BIT] ? {{HALF_BANKS{1'b1}}, {HALF_BANKS{1'b0}}} :
      {{HALF_BANKS{1'b0}}, {HALF_BANKS{1'b1}}};
  assign bank_write = !wb_valid_reg ? {BANKS{1'b0}} :
      wb_addr_reg[HALF_BIT] ? {wb_mask_reg, {HALF_BANKS{1'b0}}} : {{HALF_BANKS{1'b0}}, wb_mask_reg};
  assign bank_clear = {BANKS{clear_busy_reg}};
  assign bank_busy = bank_read | bank_write | bank_clear;

  // Pool access
  reg                        pool_served_reg;
  reg                        pool_resp_valid_reg;
  reg [           SEL_W-1:0] pool_bank_reg;
  reg [          WORD_W-1:0] pool_rdata_reg;
  reg [          WAIT_W-1:0] wait_count_reg;

  // Pool request register
  // Control holds the request through its response cycle, so the copy taken in that
  // cycle is dropped. With the two served stages this keeps a request from being served
  // twice.
  reg                        pool_valid_reg;
  reg                        pool_write_reg;
  reg [`CEC_POOL_ADDR_W-1:0] pool_addr_reg;
  reg [          WORD_W-1:0] pool_wdata_reg;

  always @(posedge clk) begin
    if (rst) begin
      pool_valid_reg <= 1'b0;
      pool_write_reg <= 1'b0;
      pool_addr_reg  <= {`CEC_POOL_ADDR_W{1'b0}};
    end else begin
      pool_valid_reg <= pool_req_valid && !pool_resp_valid_reg;
      if (pool_req_valid) begin
        pool_write_reg <= pool_req_write;
        pool_addr_reg  <= pool_req_addr;
      end
    end
  end

  always @(posedge clk) begin
    if (pool_req_valid) begin
      pool_wdata_reg <= pool_req_wdata;
    end
  end

  // Serve decision
  // The arrival cycle, before the copy is valid, already counts as waiting, so the gap
  // request and the bound of the access are those of an unregistered request.
  wire [SEL_W-1:0] pool_bank = pool_addr_reg[SEL_W-1:0];
  wire             pool_pending = pool_valid_reg && !pool_served_reg && !pool_resp_valid_reg;
  wire             pool_arriving = pool_req_valid && !pool_valid_reg;
  wire             pool_serve = pool_pending && clear_done && !bank_busy[pool_bank];
  wire             pool_waiting = clear_done && ((pool_pending && !pool_serve) || pool_arriving);

  assign bank_pool = pool_serve ? ({{BANKS - 1{1'b0}}, 1'b1} << pool_bank) : {BANKS{1'b0}};

  always @(posedge clk) begin
    if (rst) begin
      pool_served_reg     <= 1'b0;
      pool_resp_valid_reg <= 1'b0;
      pool_bank_reg       <= {SEL_W{1'b0}};
    end else begin
      pool_served_reg     <= pool_serve;
      pool_resp_valid_reg <= pool_served_reg;
      if (pool_serve) begin
        pool_bank_reg <= pool_bank;
      end
    end
  end

  // Gap request
  // Once raised, the request stays up until the acknowledge even if the access is served
  // meanwhile, because the scheduler may already have planned the gap. A new request that
  // times out in the acknowledge cycle wins over the acknowledge, or it would never get a gap.
  always @(posedge clk) begin
    if (rst) begin
      wait_count_reg <= {WAIT_W{1'b0}};
      gap_req        <= 1'b0;
    end else begin
      if (!pool_waiting) begin
        wait_count_reg <= {WAIT_W{1'b0}};
      end else if (wait_count_reg != WAIT_LIMIT) begin
        wait_count_reg <= wait_count_reg + 1'b1;
      end

      if (pool_waiting && wait_count_reg == WAIT_LIMIT - 1'b1) begin
        gap_req <= 1'b1;
      end else if (gap_ack) begin
        gap_req <= 1'b0;
      end
    end
  end

  // Banks
  wire [BANKS*WORD_W-1:0] bank_rdata;

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire [WORD_W-1:0] engine_word = wb_words_reg[(bank%HALF_BANKS)*WORD_W+:WORD_W];
      wire bank_en = bank_clear[bank] || bank_read[bank] || bank_write[bank] || bank_pool[bank];
      wire bank_we = bank_clear[bank] || bank_write[bank] || (bank_pool[bank] && pool_write_reg);
      reg [BANK_AW-1:0] bank_addr;
      reg [WORD_W-1:0] bank_wdata;

      always @(*) begin
        if (bank_clear[bank]) begin
          bank_addr  = clear_addr_reg;
          bank_wdata = {WORD_W{1'b0}};
        end else if (bank_write[bank]) begin
          bank_addr  = wb_addr_reg[`CEC_POOL_ADDR_W-1:SEL_W];
          bank_wdata = engine_word;
        end else if (bank_read[bank]) begin
          bank_addr  = read_addr[`CEC_POOL_ADDR_W-1:SEL_W];
          bank_wdata = engine_word;
        end else begin
          bank_addr  = pool_addr_reg[`CEC_POOL_ADDR_W-1:SEL_W];
          bank_wdata = pool_wdata_reg;
        end
      end

      cec_ram_1p #(
          .WIDTH (WORD_W),
          .DEPTH (`CEC_BANK_DEPTH),
          .ADDR_W(BANK_AW)
      ) u_ram (
          .clk  (clk),
          .en   (bank_en),
          .we   (bank_we),
          .addr (bank_addr),
          .wdata(bank_wdata),
          .wmask({WORD_W{1'b1}}),
          .rdata(bank_rdata[bank*WORD_W+:WORD_W])
      );
    end
  endgenerate

  // Row bus
  always @(posedge clk) begin
    if (valid_pipe_reg[1]) begin
      row_words <= held_addr[HALF_BIT] ? bank_rdata[BANKS*WORD_W-1:ROW_BUS_W] : bank_rdata[ROW_BUS_W-1:0];
    end
  end

  assign row_valid = valid_pipe_reg[2];
  assign {row_first, row_last, row_phase, row_index, row_addr, row_kind, row_fb_idx} = meta3_reg;

  // Pool response register
  always @(posedge clk) begin
    if (pool_served_reg) begin
      pool_rdata_reg <= bank_rdata[pool_bank_reg*WORD_W+:WORD_W];
    end
  end

  assign pool_resp_valid = pool_resp_valid_reg;
  assign pool_resp_rdata = pool_rdata_reg;

endmodule
