`include "cec_defs.vh"

// History store: keeps each port's recent transmit levels and receive samples
// in circular lines, one word per block, and turns them into the filter and
// gradient windows of every row of a slot. Line words are read newest first,
// paced a few blocks ahead of the row sequencer, into small rings indexed by
// block distance, and each row's windows are cut from four (transmit) or three
// (receive) consecutive ring words. The slot's own block comes from the block
// buffer through an output register and is appended to both lines once the
// slot has read what it needs. A history-only job reads its block a cycle
// early, so its append also comes from a register.
module cec_hist_store (
    input  wire                             clk,
    input  wire                             rst,
    input  wire                             slot_valid,
    input  wire [          `CEC_DESC_W-1:0] slot_desc,
    input  wire                             seq_valid,
    // verilator lint_off UNUSED
    // The row index alone paces the reads, so first and last are not needed.
    input  wire                             seq_first,
    input  wire                             seq_last,
    // verilator lint_on UNUSED
    input  wire [           `CEC_ROW_W-1:0] seq_row,
    input  wire                             slot_rd_valid,
    input  wire [          `CEC_PORT_W-1:0] slot_rd_port,
    input  wire [           `CEC_BUF_W-1:0] slot_rd_buf,
    input  wire                             job_rd_valid,
    input  wire [          `CEC_PORT_W-1:0] job_rd_port,
    input  wire [           `CEC_BUF_W-1:0] job_rd_buf,
    input  wire [       `CEC_BB_SYMS_W-1:0] bb_rd_data,
    output wire                             bb_rd_en,
    output wire [          `CEC_PORT_W-1:0] bb_rd_port,
    output wire [           `CEC_BUF_W-1:0] bb_rd_buf,
    output reg  [`CEC_TX_WIN*`CEC_TX_W-1:0] win_tx,
    output reg  [`CEC_RX_WIN*`CEC_RX_W-1:0] win_rx,
    output reg  [`CEC_TX_WIN*`CEC_TX_W-1:0] win_tx_grad,
    output reg  [`CEC_RX_WIN*`CEC_RX_W-1:0] win_rx_grad
);

  // Block distance d counts back from the slot's block k (d = 0 is block k)
  localparam DIST_W = 6;
  localparam TX_LEAD = 4;
  localparam RX_LEAD = 1;
  localparam TX_RING = 8;
  localparam TX_RING_W = 3;
  localparam RX_RING = 4;
  localparam RX_RING_W = 2;
  localparam TX_SPAN = 4;
  localparam RX_SPAN = 3;
  localparam TX_COMB = `CEC_TX_WIN + `CEC_SYMS;
  localparam RX_COMB = `CEC_RX_WIN + `CEC_SYMS;
  localparam TX_TOP = `CEC_TX_LINE_WORDS - 1;
  localparam RX_TOP = `CEC_RX_LINE_WORDS - 1;
  localparam TX_WIN_W = `CEC_TX_WIN * `CEC_TX_W;
  localparam RX_WIN_W = `CEC_RX_WIN * `CEC_RX_W;
  localparam BLOCK_W = `CEC_SYMS * `CEC_BB_SYM_W;

  // Read pacing and the append
  //
  // A slot reads NT = ceil((Nec + 7) / 8) transmit words and NR =
  // ceil((Nff + 7) / 8) receive words, newest first. Block k-1 is read in
  // cycle 0 and the others follow one per cycle, except that a read waits
  // while it would be more than TX_LEAD (RX_LEAD) blocks ahead of the row read
  // in the previous cycle. Row c needs blocks up to ceil((6c + 13) / 8) and
  // ceil((2c + 9) / 8), so the reads stay ahead of the rows, and the rings of
  // eight and four words never lose a word that a row still needs. Each line
  // is appended in the cycle after its own last read.
  //
  // When no read waits, the append lands in cycle NT (or NR). Because
  // 6R >= Nec, NT is at most ceil((6R + 7) / 8), and NR is at most 7, so both
  // are below L >= max(8, R). A read waits only when it is four blocks (about
  // five rows) or one block (four rows) ahead, so the last read then comes
  // well before the last row, and for every legal length the append still
  // lands at least three cycles before the slot's last cycle. The tightest
  // case is therefore a short slot.
  // Nec = 48 with R = L = 8 reads blocks 1 to 7 in cycles 0 to 6 and appends
  // in cycle 7, the slot's last cycle.

  // Descriptor fields
  wire [`CEC_PORT_W-1:0] desc_port = slot_desc[`CEC_DESC_PORT];
  wire desc_hist_only = slot_desc[`CEC_DESC_HIST_ONLY];
  wire [DIST_W-1:0] desc_fill = slot_desc[`CEC_DESC_FILL];
  wire [`CEC_NEC_W-1:0] desc_nec = slot_desc[`CEC_CFG_NEC];
  wire [`CEC_NFF_W-1:0] desc_nff = slot_desc[`CEC_CFG_NFF];
  wire slot_start = slot_valid && !desc_hist_only;
  wire job_start = slot_valid && desc_hist_only;

  // verilator lint_off UNUSED
  // Only the port, kind, fill and tap lengths matter here.
  wire [`CEC_DESC_W-1:0] desc_unused = slot_desc;
  // verilator lint_on UNUSED

  // Block buffer read request, a cycle ahead of the read, because the AFE
  // interface registers the address. A slot reads in its first cycle and a
  // history-only job in the cycle before it issues, so the scheduler asks
  // one and two cycles ahead of slot_valid, never both in one cycle.
  assign bb_rd_en   = slot_rd_valid || job_rd_valid;
  assign bb_rd_port = job_rd_valid ? job_rd_port : slot_rd_port;
  assign bb_rd_buf  = job_rd_valid ? job_rd_buf : slot_rd_buf;

  // Line bases and limits
  wire [`CEC_TX_ADDR_W-1:0] port_tx = {{(`CEC_TX_ADDR_W - `CEC_PORT_W) {1'b0}}, desc_port};
  wire [`CEC_RX_ADDR_W-1:0] port_rx = {{(`CEC_RX_ADDR_W - `CEC_PORT_W) {1'b0}}, desc_port};
  wire [`CEC_TX_ADDR_W-1:0] tx_base = (port_tx << 5) + port_tx;
  wire [`CEC_RX_ADDR_W-1:0] rx_base = (port_rx << 3) - port_rx;
  wire [`CEC_TX_ADDR_W-1:0] tx_top = tx_base + TX_TOP[`CEC_TX_ADDR_W-1:0];
  wire [`CEC_RX_ADDR_W-1:0] rx_top = rx_base + RX_TOP[`CEC_RX_ADDR_W-1:0];
  // verilator lint_off UNUSEDSIGNAL
  // The low bits fall away in the divisions by eight.
  wire [`CEC_NEC_W-1:0] nec_round = desc_nec + 9'd14;
  wire [`CEC_NFF_W:0] nff_round = {1'b0, desc_nff} + 7'd14;
  // verilator lint_on UNUSEDSIGNAL
  wire [DIST_W-1:0] tx_limit = nec_round[`CEC_NEC_W-1:3];
  wire [DIST_W-1:0] rx_limit = {2'b00, nff_round[`CEC_NFF_W:3]};

  // Per-port address of the newest appended word. We keep whole addresses,
  // not positions in the line, to keep an adder out of the cycle-0 read. The
  // pointer simply runs on across a disable and enable, because the fill mask
  // hides every word written before the enable.
  reg [`CEC_TX_ADDR_W-1:0] tx_newest_reg[0:`CEC_NUM_PORTS-1];
  reg [`CEC_RX_ADDR_W-1:0] rx_newest_reg[0:`CEC_NUM_PORTS-1];
  wire [`CEC_TX_ADDR_W-1:0] tx_newest = tx_newest_reg[desc_port];
  wire [`CEC_RX_ADDR_W-1:0] rx_newest = rx_newest_reg[desc_port];

  // Slot registers
  reg [`CEC_PORT_W-1:0] port_reg;
  reg [DIST_W-1:0] fill_reg;
  reg [`CEC_TX_ADDR_W-1:0] tx_base_reg;
  reg [`CEC_RX_ADDR_W-1:0] rx_base_reg;
  reg [`CEC_TX_ADDR_W-1:0] tx_top_reg;
  reg [`CEC_RX_ADDR_W-1:0] rx_top_reg;
  reg [`CEC_TX_ADDR_W-1:0] tx_newest_sel_reg;
  reg [`CEC_RX_ADDR_W-1:0] rx_newest_sel_reg;
  reg [`CEC_TX_ADDR_W-1:0] tx_read_addr_reg;
  reg [`CEC_RX_ADDR_W-1:0] rx_read_addr_reg;
  reg [DIST_W-1:0] tx_limit_reg;
  reg [DIST_W-1:0] rx_limit_reg;
  reg [DIST_W-1:0] tx_next_reg;
  reg [DIST_W-1:0] rx_next_reg;
  reg [DIST_W-1:0] tx_target_reg;
  reg [DIST_W-1:0] rx_target_reg;
  reg tx_append_pending_reg;
  reg rx_append_pending_reg;
  reg job_append_reg;
  reg block_load_reg;
  reg block_ready_reg;
  reg slot_tag_reg;
  reg [BLOCK_W-1:0] block_reg;
  reg [BLOCK_W-1:0] job_block_reg;

  // Read targets from the row just read
  wire [8:0] row_ext = {3'b000, seq_row};
  // verilator lint_off UNUSEDSIGNAL
  // The low bits fall away in the divisions, the top bits are always zero.
  wire [8:0] tx_reach = (row_ext << 2) + (row_ext << 1) + 9'd20;
  wire [8:0] rx_reach = row_ext + 9'd8;
  // verilator lint_on UNUSEDSIGNAL
  wire [DIST_W-1:0] tx_need = tx_reach[8:3];
  wire [DIST_W-1:0] rx_need = rx_reach[7:2];

  // Line accesses
  wire tx_more = tx_next_reg <= tx_limit_reg && tx_next_reg <= tx_target_reg;
  wire rx_more = rx_next_reg <= rx_limit_reg && rx_next_reg <= rx_target_reg;
  wire tx_step = !slot_valid && tx_append_pending_reg && tx_more;
  wire rx_step = !slot_valid && rx_append_pending_reg && rx_more;
  wire tx_rd_en = slot_start || tx_step;
  wire rx_rd_en = slot_start || rx_step;
  wire tx_slot_append = !slot_valid && tx_append_pending_reg && block_ready_reg
      && tx_next_reg > tx_limit_reg;
  wire rx_slot_append = !slot_valid && rx_append_pending_reg && block_ready_reg
      && rx_next_reg > rx_limit_reg;
  wire tx_wr_en = tx_slot_append || job_append_reg;
  wire rx_wr_en = rx_slot_append || job_append_reg;

  wire [DIST_W-1:0] tx_rd_dist = slot_valid ? {{(DIST_W - 1) {1'b0}}, 1'b1} : tx_next_reg;
  wire [DIST_W-1:0] rx_rd_dist = slot_valid ? {{(DIST_W - 1) {1'b0}}, 1'b1} : rx_next_reg;
  wire [DIST_W-1:0] fill_now = slot_valid ? desc_fill : fill_reg;
  wire tx_rd_zero = tx_rd_dist > fill_now;
  wire rx_rd_zero = rx_rd_dist > fill_now;

  wire [`CEC_TX_ADDR_W-1:0] tx_rd_addr = slot_valid ? tx_newest : tx_read_addr_reg;
  wire [`CEC_RX_ADDR_W-1:0] rx_rd_addr = slot_valid ? rx_newest : rx_read_addr_reg;
  wire [`CEC_TX_ADDR_W-1:0] tx_rd_base = slot_valid ? tx_base : tx_base_reg;
  wire [`CEC_RX_ADDR_W-1:0] rx_rd_base = slot_valid ? rx_base : rx_base_reg;
  wire [`CEC_TX_ADDR_W-1:0] tx_rd_top = slot_valid ? tx_top : tx_top_reg;
  wire [`CEC_RX_ADDR_W-1:0] rx_rd_top = slot_valid ? rx_top : rx_top_reg;
  wire [`CEC_TX_ADDR_W-1:0] tx_append_addr = tx_newest_sel_reg == tx_top_reg ?
      tx_base_reg : tx_newest_sel_reg + 1'b1;
  wire [`CEC_RX_ADDR_W-1:0] rx_append_addr = rx_newest_sel_reg == rx_top_reg ?
      rx_base_reg : rx_newest_sel_reg + 1'b1;
  wire [`CEC_TX_ADDR_W-1:0] tx_addr = tx_wr_en ? tx_append_addr : tx_rd_addr;
  wire [`CEC_RX_ADDR_W-1:0] rx_addr = rx_wr_en ? rx_append_addr : rx_rd_addr;

  // Append data
  // A slot appends its block from the block register, which holds it from
  // cycle 2 until the next slot's cycle 1, and a history-only job appends in
  // its cycle 1 from its own register. The job register is kept apart because
  // the previous slot's last windows still read the block register then.
  wire [`CEC_TX_WORD_W-1:0] tx_wdata;
  wire [`CEC_RX_WORD_W-1:0] rx_wdata;
  wire [`CEC_TX_WORD_W-1:0] block_tx;
  wire [`CEC_RX_WORD_W-1:0] block_rx;
  wire [`CEC_TX_WORD_W-1:0] job_tx;
  wire [`CEC_RX_WORD_W-1:0] job_rx;

  genvar sym;
  generate
    for (sym = 0; sym < `CEC_SYMS; sym = sym + 1) begin : g_split
      localparam BB_LSB = sym * `CEC_BB_SYM_W;
      assign block_tx[sym*`CEC_TX_W+:`CEC_TX_W] = block_reg[BB_LSB+`CEC_RX_W+:`CEC_TX_W];
      assign block_rx[sym*`CEC_RX_W+:`CEC_RX_W] = block_reg[BB_LSB+:`CEC_RX_W];
      assign job_tx[sym*`CEC_TX_W+:`CEC_TX_W]   = job_block_reg[BB_LSB+`CEC_RX_W+:`CEC_TX_W];
      assign job_rx[sym*`CEC_RX_W+:`CEC_RX_W]   = job_block_reg[BB_LSB+:`CEC_RX_W];
    end
  endgenerate

  assign tx_wdata = job_append_reg ? job_tx : block_tx;
  assign rx_wdata = job_append_reg ? job_rx : block_rx;

  wire [`CEC_TX_WORD_W-1:0] tx_rdata;
  wire [`CEC_RX_WORD_W-1:0] rx_rdata;

  cec_ram_1p #(
      .WIDTH (`CEC_TX_WORD_W),
      .DEPTH (`CEC_NUM_PORTS * `CEC_TX_LINE_WORDS),
      .ADDR_W(`CEC_TX_ADDR_W)
  ) u_tx_line (
      .clk  (clk),
      .en   (tx_rd_en || tx_wr_en),
      .we   (tx_wr_en),
      .addr (tx_addr),
      .wdata(tx_wdata),
      .wmask({`CEC_TX_WORD_W{1'b1}}),
      .rdata(tx_rdata)
  );

  cec_ram_1p #(
      .WIDTH (`CEC_RX_WORD_W),
      .DEPTH (`CEC_NUM_PORTS * `CEC_RX_LINE_WORDS),
      .ADDR_W(`CEC_RX_ADDR_W)
  ) u_rx_line (
      .clk  (clk),
      .en   (rx_rd_en || rx_wr_en),
      .we   (rx_wr_en),
      .addr (rx_addr),
      .wdata(rx_wdata),
      .wmask({`CEC_RX_WORD_W{1'b1}}),
      .rdata(rx_rdata)
  );

  // Slot control
  always @(posedge clk) begin
    if (slot_valid) begin
      port_reg <= desc_port;
      fill_reg <= desc_fill;
      tx_base_reg <= tx_base;
      rx_base_reg <= rx_base;
      tx_limit_reg <= tx_limit;
      rx_limit_reg <= rx_limit;
      tx_top_reg <= tx_top;
      rx_top_reg <= rx_top;
      tx_newest_sel_reg <= tx_newest;
      rx_newest_sel_reg <= rx_newest;
    end

    // Block buffer output register, for the slot's own block in the windows
    if (block_load_reg) begin
      block_reg <= bb_rd_data[BLOCK_W-1:0];
    end
    if (job_start) begin
      job_block_reg <= bb_rd_data[BLOCK_W-1:0];
    end

    if (rst) begin
      tx_append_pending_reg <= 1'b0;
      rx_append_pending_reg <= 1'b0;
      job_append_reg        <= 1'b0;
      block_load_reg        <= 1'b0;
      block_ready_reg       <= 1'b0;
      slot_tag_reg          <= 1'b0;
      tx_next_reg           <= {DIST_W{1'b0}};
      rx_next_reg           <= {DIST_W{1'b0}};
      tx_target_reg         <= {DIST_W{1'b0}};
      rx_target_reg         <= {DIST_W{1'b0}};
    end else begin
      job_append_reg <= job_start;
      block_load_reg <= slot_start;

      if (slot_valid) begin
        slot_tag_reg          <= !slot_tag_reg;
        tx_append_pending_reg <= !desc_hist_only;
        rx_append_pending_reg <= !desc_hist_only;
        block_ready_reg       <= 1'b0;
      end else begin
        if (block_load_reg) begin
          block_ready_reg <= 1'b1;
        end
        if (tx_slot_append) begin
          tx_append_pending_reg <= 1'b0;
        end
        if (rx_slot_append) begin
          rx_append_pending_reg <= 1'b0;
        end
      end

      if (seq_valid) begin
        tx_target_reg <= tx_need + TX_LEAD[DIST_W-1:0];
        rx_target_reg <= rx_need + RX_LEAD[DIST_W-1:0];
      end else if (slot_valid) begin
        tx_target_reg <= {DIST_W{1'b0}};
        rx_target_reg <= {DIST_W{1'b0}};
      end

      if (tx_rd_en) begin
        tx_next_reg <= tx_rd_dist + 1'b1;
        tx_read_addr_reg <= tx_rd_addr == tx_rd_base ? tx_rd_top : tx_rd_addr - 1'b1;
      end
      if (rx_rd_en) begin
        rx_next_reg <= rx_rd_dist + 1'b1;
        rx_read_addr_reg <= rx_rd_addr == rx_rd_base ? rx_rd_top : rx_rd_addr - 1'b1;
      end
    end
  end

  // Line pointers, reset to the first word of each line
  wire [`CEC_TX_ADDR_W-1:0] tx_first[0:`CEC_NUM_PORTS-1];
  wire [`CEC_RX_ADDR_W-1:0] rx_first[0:`CEC_NUM_PORTS-1];

  genvar line;
  generate
    for (line = 0; line < `CEC_NUM_PORTS; line = line + 1) begin : g_first
      localparam [`CEC_TX_ADDR_W-1:0] TX_FIRST = line * `CEC_TX_LINE_WORDS;
      localparam [`CEC_RX_ADDR_W-1:0] RX_FIRST = line * `CEC_RX_LINE_WORDS;
      assign tx_first[line] = TX_FIRST;
      assign rx_first[line] = RX_FIRST;
    end
  endgenerate

  integer port;
  always @(posedge clk) begin
    if (rst) begin
      for (port = 0; port < `CEC_NUM_PORTS; port = port + 1) begin
        tx_newest_reg[port] <= tx_first[port];
        rx_newest_reg[port] <= rx_first[port];
      end
    end else begin
      if (tx_wr_en) begin
        tx_newest_reg[port_reg] <= tx_append_addr;
      end
      if (rx_wr_en) begin
        rx_newest_reg[port_reg] <= rx_append_addr;
      end
    end
  end

  // Returning words, zero when older than the port's enable
  reg tx_return_reg;
  reg rx_return_reg;
  reg tx_return_zero_reg;
  reg rx_return_zero_reg;
  reg tx_return_tag_reg;
  reg rx_return_tag_reg;
  reg [DIST_W-1:0] tx_return_dist_reg;
  reg [DIST_W-1:0] rx_return_dist_reg;

  always @(posedge clk) begin
    tx_return_zero_reg <= tx_rd_zero;
    rx_return_zero_reg <= rx_rd_zero;
    tx_return_dist_reg <= tx_rd_dist;
    rx_return_dist_reg <= rx_rd_dist;
    tx_return_tag_reg  <= slot_valid ? !slot_tag_reg : slot_tag_reg;
    rx_return_tag_reg  <= slot_valid ? !slot_tag_reg : slot_tag_reg;
    if (rst) begin
      tx_return_reg <= 1'b0;
      rx_return_reg <= 1'b0;
    end else begin
      tx_return_reg <= tx_rd_en;
      rx_return_reg <= rx_rd_en;
    end
  end

  wire [`CEC_TX_WORD_W-1:0] tx_return = tx_return_zero_reg ? {`CEC_TX_WORD_W{1'b0}} : tx_rdata;
  wire [`CEC_RX_WORD_W-1:0] rx_return = rx_return_zero_reg ? {`CEC_RX_WORD_W{1'b0}} : rx_rdata;

  // Word rings, slot d mod size
  reg [`CEC_TX_WORD_W-1:0] tx_ring_reg[0:TX_RING-1];
  reg [`CEC_RX_WORD_W-1:0] rx_ring_reg[0:RX_RING-1];

  always @(posedge clk) begin
    if (tx_return_reg) begin
      tx_ring_reg[tx_return_dist_reg[TX_RING_W-1:0]] <= tx_return;
    end
    if (rx_return_reg) begin
      rx_ring_reg[rx_return_dist_reg[RX_RING_W-1:0]] <= rx_return;
    end
  end

  // Row pipeline, the windows leave ROW_LAT cycles after the row read
  reg row_b_valid_reg;
  reg row_c_valid_reg;
  reg [`CEC_ROW_W-1:0] row_b_reg;
  reg [`CEC_ROW_W-1:0] row_c_reg;
  reg row_b_tag_reg;
  reg row_c_tag_reg;
  reg [DIST_W-1:0] tx_oldest_reg;
  reg [DIST_W-1:0] rx_oldest_reg;

  wire [8:0] row_b_ext = {3'b000, row_b_reg};
  // verilator lint_off UNUSEDSIGNAL
  // The top bits are always zero.
  wire [8:0] tx_oldest = ((row_b_ext << 2) + (row_b_ext << 1) + 9'd20) >> 3;
  wire [8:0] rx_oldest = (row_b_ext + 9'd8) >> 2;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    row_b_reg     <= seq_row;
    row_b_tag_reg <= slot_valid ? !slot_tag_reg : slot_tag_reg;
    row_c_reg     <= row_b_reg;
    row_c_tag_reg <= row_b_tag_reg;
    tx_oldest_reg <= tx_oldest[DIST_W-1:0];
    rx_oldest_reg <= rx_oldest[DIST_W-1:0];
    if (rst) begin
      row_b_valid_reg <= 1'b0;
      row_c_valid_reg <= 1'b0;
    end else begin
      row_b_valid_reg <= seq_valid;
      row_c_valid_reg <= row_b_valid_reg;
    end
  end

  // Span words, oldest block first
  //
  // Block k itself comes from the block register, loaded in cycle 1 and held
  // for the whole slot. Row 0 needs block k-2, which cannot be read before
  // cycle 1, so a word is taken straight from the RAM output in the cycle it
  // returns and only lands in its ring slot a cycle later. The slot tag stops
  // a word read by the next slot from standing in for the last rows of the
  // slot before.
  //
  // The RAM output has most of the cycle gone when it arrives, so the window
  // is cut twice: once from the registered words, with a bypassed word left
  // zero, and once from the RAM output alone, repeated in every word. A mask
  // cut the same way marks the bits that come from the bypassed word, and the
  // RAM output then passes one multiplexer, a gate and an OR to the window
  // register. Every select comes from a register.
  // verilator lint_off UNUSEDSIGNAL
  // A window never starts on the first symbol of a block, so the cut leaves
  // the span's ends unused.
  wire [TX_SPAN*`CEC_TX_WORD_W-1:0] tx_span;
  wire [RX_SPAN*`CEC_RX_WORD_W-1:0] rx_span;
  wire [TX_SPAN*`CEC_TX_WORD_W-1:0] tx_span_mask;
  wire [RX_SPAN*`CEC_RX_WORD_W-1:0] rx_span_mask;
  wire [TX_SPAN*`CEC_TX_WORD_W-1:0] tx_span_ram = {TX_SPAN{tx_rdata}};
  wire [RX_SPAN*`CEC_RX_WORD_W-1:0] rx_span_ram = {RX_SPAN{rx_rdata}};
  // verilator lint_on UNUSEDSIGNAL

  genvar word;
  generate
    for (word = 0; word < TX_SPAN; word = word + 1) begin : g_tx_span
      localparam [DIST_W-1:0] AGE = word;
      wire [DIST_W-1:0] block_dist = tx_oldest_reg - AGE;
      wire own = block_dist == {DIST_W{1'b0}};
      wire bypass = tx_return_reg && tx_return_tag_reg == row_c_tag_reg
          && tx_return_dist_reg == block_dist;
      wire from_ram = !own && bypass && !tx_return_zero_reg;
      assign tx_span[word*`CEC_TX_WORD_W+:`CEC_TX_WORD_W] = own ? block_tx :
          bypass ? {`CEC_TX_WORD_W{1'b0}} : tx_ring_reg[block_dist[TX_RING_W-1:0]];
      assign tx_span_mask[word*`CEC_TX_WORD_W+:`CEC_TX_WORD_W] = {`CEC_TX_WORD_W{from_ram}};
    end
    for (word = 0; word < RX_SPAN; word = word + 1) begin : g_rx_span
      localparam [DIST_W-1:0] AGE = word;
      wire [DIST_W-1:0] block_dist = rx_oldest_reg - AGE;
      wire own = block_dist == {DIST_W{1'b0}};
      wire bypass = rx_return_reg && rx_return_tag_reg == row_c_tag_reg
          && rx_return_dist_reg == block_dist;
      wire from_ram = !own && bypass && !rx_return_zero_reg;
      assign rx_span[word*`CEC_RX_WORD_W+:`CEC_RX_WORD_W] = own ? block_rx :
          bypass ? {`CEC_RX_WORD_W{1'b0}} : rx_ring_reg[block_dist[RX_RING_W-1:0]];
      assign rx_span_mask[word*`CEC_RX_WORD_W+:`CEC_RX_WORD_W] = {`CEC_RX_WORD_W{from_ram}};
    end
  endgenerate

  // Window cut, the first symbol sits at (3 + 2c) mod 8 and (7 - 2c) mod 8
  // verilator lint_off UNUSEDSIGNAL
  // The cut leaves the span's ends unused, as above.
  function [TX_COMB*`CEC_TX_W-1:0] tx_cut;
    input [1:0] row;
    input [TX_SPAN*`CEC_TX_WORD_W-1:0] span;
    begin
      case (row)
        2'd0: tx_cut = span[3*`CEC_TX_W+:TX_COMB*`CEC_TX_W];
        2'd1: tx_cut = span[5*`CEC_TX_W+:TX_COMB*`CEC_TX_W];
        2'd2: tx_cut = span[7*`CEC_TX_W+:TX_COMB*`CEC_TX_W];
        default: tx_cut = span[1*`CEC_TX_W+:TX_COMB*`CEC_TX_W];
      endcase
    end
  endfunction

  function [RX_COMB*`CEC_RX_W-1:0] rx_cut;
    input [1:0] row;
    input [RX_SPAN*`CEC_RX_WORD_W-1:0] span;
    begin
      case (row)
        2'd0: rx_cut = span[7*`CEC_RX_W+:RX_COMB*`CEC_RX_W];
        2'd1: rx_cut = span[5*`CEC_RX_W+:RX_COMB*`CEC_RX_W];
        2'd2: rx_cut = span[3*`CEC_RX_W+:RX_COMB*`CEC_RX_W];
        default: rx_cut = span[1*`CEC_RX_W+:RX_COMB*`CEC_RX_W];
      endcase
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  wire [TX_COMB*`CEC_TX_W-1:0] tx_cut_words = tx_cut(row_c_reg[1:0], tx_span);
  wire [TX_COMB*`CEC_TX_W-1:0] tx_cut_mask = tx_cut(row_c_reg[1:0], tx_span_mask);
  wire [TX_COMB*`CEC_TX_W-1:0] tx_cut_ram = tx_cut(row_c_reg[1:0], tx_span_ram);
  wire [RX_COMB*`CEC_RX_W-1:0] rx_cut_words = rx_cut(row_c_reg[1:0], rx_span);
  wire [RX_COMB*`CEC_RX_W-1:0] rx_cut_mask = rx_cut(row_c_reg[1:0], rx_span_mask);
  wire [RX_COMB*`CEC_RX_W-1:0] rx_cut_ram = rx_cut(row_c_reg[1:0], rx_span_ram);
  wire [TX_COMB*`CEC_TX_W-1:0] tx_comb = tx_cut_words | (tx_cut_mask & tx_cut_ram);
  wire [RX_COMB*`CEC_RX_W-1:0] rx_comb = rx_cut_words | (rx_cut_mask & rx_cut_ram);

  always @(posedge clk) begin
    if (row_c_valid_reg) begin
      win_tx_grad <= tx_comb[0+:TX_WIN_W];
      win_tx      <= tx_comb[`CEC_SYMS*`CEC_TX_W+:TX_WIN_W];
      win_rx_grad <= rx_comb[0+:RX_WIN_W];
      win_rx      <= rx_comb[`CEC_SYMS*`CEC_RX_W+:RX_WIN_W];
    end
  end

  // Window timing
  // verilator lint_off UNUSEDSIGNAL
  // Only the bound checker reads these.
  reg win_valid_reg;
  reg [`CEC_ROW_W-1:0] win_row_reg;
  // verilator lint_on UNUSEDSIGNAL

  always @(posedge clk) begin
    win_row_reg <= row_c_reg;
    if (rst) begin
      win_valid_reg <= 1'b0;
    end else begin
      win_valid_reg <= row_c_valid_reg;
    end
  end

endmodule
