// Formal harness of the coefficient store and row sequencer
`include "cec_defs.vh"

module cec_coef_store_formal (
    input logic                                  clk,
    input logic                                  rst,
    input logic                                  slot_try,
    input logic                                  hist_try,
    input logic [                `CEC_NEC_W-1:0] try_nec,
    input logic [                `CEC_NFF_W-1:0] try_nff,
    input logic [                `CEC_NFB_W-1:0] try_nfb,
    input logic [                           1:0] try_base_unit,
    input logic [              `CEC_DECIM_W-1:0] try_decim,
    input logic [             `CEC_FREEZE_W-1:0] try_freeze,
    input logic                                  wb_keep,
    input logic [            `CEC_ROW_WORDS-1:0] wb_mask_try,
    input logic [`CEC_ROW_WORDS*`CEC_COEF_W-1:0] wb_words,
    input logic                                  pool_try,
    input logic                                  pool_try_write,
    input logic [          `CEC_POOL_ADDR_W-1:0] pool_try_addr,
    input logic [               `CEC_COEF_W-1:0] pool_try_wdata,
    input logic [          `CEC_POOL_ADDR_W-1:0] track_init,
    input logic                                  read_try,
    input logic [          `CEC_POOL_ADDR_W-1:0] read_try_addr
);

  localparam int BANKS = `CEC_NUM_BANKS;
  localparam int HALF = `CEC_NUM_BANKS / 2;
  localparam int WORDS = `CEC_ROW_WORDS;
  localparam int SEL_W = `CEC_BANK_SEL_W;
  localparam int AW = `CEC_POOL_ADDR_W;
  localparam int BANK_AW = `CEC_BANK_ADDR_W;
  localparam int KIND_W = `CEC_KIND_W;
  localparam int WB_DELAY = `CEC_WB_DELAY;
  localparam int CLEAR_CYCLES = `CEC_BANK_DEPTH;
  localparam int POOL_UNITS = `CEC_POOL_WORDS / `CEC_REGION_ALIGN;
  localparam int NEC_MAX = 30;
  localparam int NFF_MAX = 12;
  localparam int SLOT_MAX = 16;
  localparam int POOL_BOUND = `CEC_GAP_TIMEOUT + SLOT_MAX + 4;

  // Start and reset
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (rst);
  wire check = started && !rst;

  // Cycle parity and clear time, counted from the first cycle after reset
  logic parity_reg;
  logic [7:0] age_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      parity_reg <= 1'b0;
      age_reg    <= 8'd0;
    end else begin
      parity_reg <= !parity_reg;
      if (age_reg != 8'hff) age_reg <= age_reg + 8'd1;
    end
  end

  wire clearing = age_reg < CLEAR_CYCLES;

  // Slot descriptor from the scheduler
  // Rows and slot length follow the row format, and the region lies in the pool.
  logic [`CEC_ROW_W-1:0] try_rows;
  logic [`CEC_LEN_W-1:0] try_len;
  logic [3:0] ec_rows;
  logic [3:0] ff_rows;
  logic [3:0] all_rows;
  logic [`CEC_NEC_W:0] tap_sum;

  always_comb begin
    ec_rows  = 4'((try_nec + 5) / 6);
    ff_rows  = 4'((try_nff + 1) / 2);
    tap_sum  = {1'b0, try_nec} + (`CEC_NEC_W + 1)'(try_nff) + (`CEC_NEC_W + 1)'(try_nfb);
    all_rows = 4'((tap_sum + 7) / 8);
    try_rows = `CEC_ROW_W'(ec_rows);
    if (ff_rows > try_rows) try_rows = `CEC_ROW_W'(ff_rows);
    if (all_rows > try_rows) try_rows = `CEC_ROW_W'(all_rows);
    try_len = (try_decim == 2'd0) ? `CEC_LEN_W'(2 * try_rows) : `CEC_LEN_W'(try_rows + try_rows[0]);
    if (try_len < `CEC_SLOT_LEN_MIN) try_len = `CEC_SLOT_LEN_MIN;
  end

  always_comb begin
    assume (try_nec >= `CEC_NEC_MIN && try_nec <= NEC_MAX);
    assume (try_nff >= `CEC_NFF_MIN && try_nff <= NFF_MAX);
    assume (try_nfb <= `CEC_NFB_MAX);
    assume (32'(try_base_unit) + (32'(try_rows) + 1) / 2 <= POOL_UNITS);
  end

  // Scheduler: jobs start on even cycles once the previous job or gap has ended,
  // and a raised gap request takes the next boundary.
  logic [`CEC_LEN_W-1:0] job_left_reg;
  logic gap_req_seen_reg;
  logic gap_ack;
  logic slot_valid;
  logic [`CEC_DESC_W-1:0] slot_desc;
  logic [`CEC_FREEZE_W-1:0] freeze_reg;
  logic phase_reg;
  logic gap_req;

  wire boundary = !rst && !clearing && !parity_reg && job_left_reg == 0;
  wire pool_free;

  always_comb begin
    gap_ack    = boundary && gap_req_seen_reg;
    slot_valid = boundary && !gap_ack && (slot_try || hist_try);
    slot_desc = '0;
    slot_desc[`CEC_CFG_NEC] = try_nec;
    slot_desc[`CEC_CFG_NFF] = try_nff;
    slot_desc[`CEC_CFG_NFB] = try_nfb;
    slot_desc[`CEC_CFG_BASE] = 13'(try_base_unit) << 4;
    slot_desc[`CEC_CFG_DECIM] = try_decim;
    slot_desc[`CEC_CFG_FREEZE] = try_freeze;
    slot_desc[`CEC_CFG_ROWS] = try_rows;
    slot_desc[`CEC_CFG_LEN] = try_len;
    slot_desc[`CEC_DESC_PHASE] = phase_reg;
    slot_desc[`CEC_DESC_HIST_ONLY] = !slot_try;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      job_left_reg     <= '0;
      gap_req_seen_reg <= 1'b0;
      phase_reg        <= 1'b0;
      freeze_reg       <= '0;
    end else begin
      gap_req_seen_reg <= gap_req && !gap_ack;
      if (gap_ack) begin
        job_left_reg <= `CEC_LEN_W'(`CEC_GAP_LEN - 1);
      end else if (slot_valid) begin
        job_left_reg <= (slot_try ? try_len : `CEC_LEN_W'(`CEC_HIST_JOB_LEN)) - 1'b1;
      end else if (job_left_reg != 0) begin
        job_left_reg <= job_left_reg - 1'b1;
      end
      if (slot_valid && slot_try) begin
        phase_reg  <= !phase_reg;
        freeze_reg <= try_freeze;
      end
    end
  end

  // Row sequencer
  logic seq_valid;
  logic seq_first;
  logic seq_last;
  logic seq_phase;
  logic [`CEC_ROW_W-1:0] seq_row;
  logic [AW-1:0] seq_addr;
  logic [WORDS*KIND_W-1:0] seq_kind;
  logic [WORDS*4-1:0] seq_fb_idx;

`ifndef CHECK_POOL
  cec_row_seq u_seq (
      .clk       (clk),
      .rst       (rst),
      .slot_valid(slot_valid),
      .slot_desc (slot_desc),
      .seq_valid (seq_valid),
      .seq_first (seq_first),
      .seq_last  (seq_last),
      .seq_phase (seq_phase),
      .seq_row   (seq_row),
      .seq_addr  (seq_addr),
      .seq_kind  (seq_kind),
      .seq_fb_idx(seq_fb_idx)
  );
`else
  // For the pool bound the sequencer is replaced by the rule it was proved to keep:
  // rows are read only inside a slot, each on the cycle parity of its bank half.
  logic slot_job_reg;
  always_ff @(posedge clk) begin
    if (rst) slot_job_reg <= 1'b0;
    else if (gap_ack || slot_valid) slot_job_reg <= slot_valid && slot_try;
  end

  wire in_slot = (slot_valid && slot_try) || (slot_job_reg && job_left_reg != 0);
  assign seq_valid = read_try && in_slot;
  assign seq_addr = {read_try_addr[AW-1:SEL_W], parity_reg, 3'b000};
  assign seq_first = 1'b0;
  assign seq_last = 1'b0;
  assign seq_phase = 1'b0;
  assign seq_row = '0;
  assign seq_kind = {WORDS{`CEC_KIND_EC}};
  assign seq_fb_idx = '0;
`endif

  // Freeze bits of each read
  wire [`CEC_FREEZE_W-1:0] read_freeze = slot_valid ? try_freeze : freeze_reg;

  // Adaptation: every write-back comes exactly WB_DELAY cycles after its read, to the
  // same row, and writes only words of a filter that is not frozen.
  logic [WB_DELAY-1:0] line_valid;
  logic [AW-1:0] line_addr[WB_DELAY];
  logic [WORDS*KIND_W-1:0] line_kind[WB_DELAY];
  logic [`CEC_FREEZE_W-1:0] line_freeze[WB_DELAY];

  always_ff @(posedge clk) begin
    if (rst) begin
      line_valid <= '0;
    end else begin
      line_valid <= {line_valid[WB_DELAY-2:0], seq_valid};
    end
    line_addr[0]   <= seq_addr;
    line_kind[0]   <= seq_kind;
    line_freeze[0] <= read_freeze;
    for (int i = 1; i < WB_DELAY; i++) begin
      line_addr[i]   <= line_addr[i-1];
      line_kind[i]   <= line_kind[i-1];
      line_freeze[i] <= line_freeze[i-1];
    end
  end

  logic [WORDS-1:0] wb_allowed;
  always_comb begin
    for (int w = 0; w < WORDS; w++) begin
      case (line_kind[WB_DELAY-1][w*KIND_W+:KIND_W])
        `CEC_KIND_EC: wb_allowed[w] = !line_freeze[WB_DELAY-1][`CEC_FREEZE_EC];
        `CEC_KIND_FF: wb_allowed[w] = !line_freeze[WB_DELAY-1][`CEC_FREEZE_FF];
        `CEC_KIND_FB: wb_allowed[w] = !line_freeze[WB_DELAY-1][`CEC_FREEZE_FB];
        default: wb_allowed[w] = 1'b0;
      endcase
    end
  end

  wire wb_valid = line_valid[WB_DELAY-1] && wb_keep;
  wire [AW-1:0] wb_addr = line_addr[WB_DELAY-1];
  wire [WORDS-1:0] wb_mask = wb_valid ? (wb_mask_try & wb_allowed) : '0;

  // Control: a pool request is raised after the clear, held until its response and
  // dropped in the cycle after it
  logic pool_req_valid;
  logic pool_req_write;
  logic [AW-1:0] pool_req_addr;
  logic [`CEC_COEF_W-1:0] pool_req_wdata;
  logic pool_resp_valid;
  logic [`CEC_COEF_W-1:0] pool_resp_rdata;
  logic clear_done;

  always_ff @(posedge clk) begin
    if (rst) begin
      pool_req_valid <= 1'b0;
    end else if (pool_req_valid && pool_resp_valid) begin
      pool_req_valid <= 1'b0;
    end else if (!pool_req_valid && pool_try && clear_done) begin
      pool_req_valid <= 1'b1;
      pool_req_write <= pool_try_write;
      pool_req_addr  <= pool_try_addr;
      pool_req_wdata <= pool_try_wdata;
    end
  end

  // Store
  logic row_valid;
  logic row_first;
  logic row_last;
  logic row_phase;
  logic [`CEC_ROW_W-1:0] row_index;
  logic [AW-1:0] row_addr;
  logic [WORDS*KIND_W-1:0] row_kind;
  logic [WORDS*4-1:0] row_fb_idx;
  logic [WORDS*`CEC_COEF_W-1:0] row_words;

  cec_coef_store u_store (
      .clk            (clk),
      .rst            (rst),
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
      .wb_words       (wb_words),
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
      .row_words      (row_words),
      .pool_resp_valid(pool_resp_valid),
      .pool_resp_rdata(pool_resp_rdata),
      .gap_req        (gap_req),
      .clear_done     (clear_done)
  );

  // Bank pins
  logic [BANKS-1:0] ram_en;
  logic [BANKS-1:0] ram_we;
  logic [BANK_AW-1:0] ram_addr[BANKS];
  logic [`CEC_COEF_W-1:0] ram_wdata[BANKS];

  for (genvar b = 0; b < BANKS; b++) begin : g_pins
    assign ram_en[b] = u_store.g_bank[b].bank_en;
    assign ram_we[b] = u_store.g_bank[b].bank_we;
    assign ram_addr[b] = u_store.g_bank[b].bank_addr;
    assign ram_wdata[b] = u_store.g_bank[b].bank_wdata;
  end

  // Accesses due at the banks, one cycle after the store takes them
  logic read_due_reg;
  logic [AW-1:0] read_due_addr;
  logic write_due_reg;
  logic [AW-1:0] write_due_addr;
  logic [WORDS-1:0] write_due_mask;
  logic [WORDS*`CEC_COEF_W-1:0] write_due_words;

  always_ff @(posedge clk) begin
    if (rst) begin
      read_due_reg  <= 1'b0;
      write_due_reg <= 1'b0;
    end else begin
      read_due_reg  <= seq_valid;
      write_due_reg <= wb_valid;
    end
    read_due_addr   <= seq_addr;
    write_due_addr  <= wb_addr;
    write_due_mask  <= wb_mask;
    write_due_words <= wb_words;
  end

  // Row reads and write-backs never meet on a bank, and both reach their banks
  for (genvar b = 0; b < BANKS; b++) begin : g_bank_check
    localparam int COL = b % HALF;
    localparam logic HALF_SEL = (b >= HALF);
    wire read_here = read_due_reg && (read_due_addr[SEL_W-1] == HALF_SEL);
    wire write_here = write_due_reg && (write_due_addr[SEL_W-1] == HALF_SEL) && write_due_mask[COL];

`ifdef CHECK_MEET
    always @(posedge clk) begin
      if (check) begin
        a_meet : assert (!(read_here && write_here));
        a_read_served :
        assert (!read_here || (ram_en[b] && !ram_we[b] && ram_addr[b] == read_due_addr[AW-1:SEL_W]));
        a_write_served :
        assert (!write_here || (ram_en[b] && ram_we[b] &&
            ram_addr[b] == write_due_addr[AW-1:SEL_W] &&
            ram_wdata[b] == write_due_words[COL*`CEC_COEF_W+:`CEC_COEF_W]));
      end
    end
`endif
  end

  // Pool access bound
  logic [7:0] pool_wait_reg;

  always_ff @(posedge clk) begin
    if (rst || !pool_req_valid || pool_resp_valid) begin
      pool_wait_reg <= 8'd0;
    end else if (pool_wait_reg != 8'hff) begin
      pool_wait_reg <= pool_wait_reg + 8'd1;
    end
  end

`ifdef CHECK_POOL
  always @(posedge clk) begin
    if (check) begin
      a_pool_bound : assert (pool_wait_reg <= POOL_BOUND);
      a_pool_resp_held : assert (!pool_resp_valid || pool_req_valid);
    end
  end

  // Invariants that make the bound inductive
  localparam int LIMIT = `CEC_GAP_TIMEOUT;
  wire pool_open = pool_req_valid && !u_store.pool_served_reg && !pool_resp_valid;
  logic gap_job_reg;
  always_ff @(posedge clk) begin
    if (rst) gap_job_reg <= 1'b0;
    else if (gap_ack || slot_valid) gap_job_reg <= gap_ack;
  end

  always @(posedge clk) begin
    if (check) begin
      a_wait_count : assert (!pool_open ||
          32'(u_store.wait_count_reg) == ((pool_wait_reg < LIMIT) ? 32'(pool_wait_reg) : LIMIT));
      a_gap_coming : assert (!(pool_open && pool_wait_reg >= LIMIT) || gap_req ||
          (gap_job_reg && (job_left_reg != 0 || !parity_reg)));
      a_served_wait : assert (!(pool_req_valid && !pool_open) || u_store.pool_served_reg || pool_resp_valid);
      a_job_short : assert (job_left_reg < SLOT_MAX);
      a_gap_boundary : assert (!(gap_req && pool_open && pool_wait_reg >= LIMIT) ||
          pool_wait_reg + 32'(job_left_reg) <= LIMIT + SLOT_MAX);
      a_due_parity : assert (!read_due_reg || read_due_addr[SEL_W-1] == !parity_reg);
      a_wdue_parity : assert (!write_due_reg || write_due_addr[SEL_W-1] == parity_reg);
      a_even_jobs : assert (job_left_reg == 0 || job_left_reg[0] == parity_reg);
    end
  end

  for (genvar i = 0; i < WB_DELAY; i++) begin : g_line
    localparam logic ODD = i % 2;
    always @(posedge clk) begin
      if (check) begin
        a_line_parity : assert (!line_valid[i] || line_addr[i][SEL_W-1] == (parity_reg ^ !ODD));
      end
    end
  end
`endif

  // Tracked word: any pool word. Its kind comes with each row read of it, and the
  // freeze bits with the slot that reads it.
  logic [AW-1:0] track_addr;
  always_ff @(posedge clk) if (!started) track_addr <= track_init; else track_addr <= track_addr;

  wire [SEL_W-1:0] track_bank = track_addr[SEL_W-1:0];
  wire [2:0] track_col = track_addr[2:0];
  wire track_in_row = seq_valid && (seq_addr[AW-1:3] == track_addr[AW-1:3]);
  wire [KIND_W-1:0] track_kind_seq = seq_kind[track_col*KIND_W+:KIND_W];
  logic seq_writable;

  always_comb begin
    case (track_kind_seq)
      `CEC_KIND_EC: seq_writable = !read_freeze[`CEC_FREEZE_EC];
      `CEC_KIND_FF: seq_writable = !read_freeze[`CEC_FREEZE_FF];
      `CEC_KIND_FB: seq_writable = !read_freeze[`CEC_FREEZE_FB];
      default: seq_writable = 1'b0;
    endcase
  end

  // Whether the read WB_DELAY cycles ago covered the tracked word as writable
  logic [WB_DELAY-1:0] track_line;
  always_ff @(posedge clk) begin
    if (rst) begin
      track_line <= '0;
    end else begin
      track_line <= {track_line[WB_DELAY-2:0], track_in_row && seq_writable};
    end
  end

  // The engine may write the tracked word only one cycle after a write-back whose
  // row read saw it writable, and a pool write to it is the only other writer.
  logic engine_may_reg;
  always_ff @(posedge clk) begin
    if (rst) engine_may_reg <= 1'b0;
    else engine_may_reg <= track_line[WB_DELAY-1] && wb_valid;
  end

  wire pool_may = pool_req_valid && pool_req_write && pool_req_addr == track_addr;
  wire track_written = ram_en[track_bank] && ram_we[track_bank] &&
      ram_addr[track_bank] == track_addr[AW-1:SEL_W];

`ifdef CHECK_KEEP
  always @(posedge clk) begin
    if (check) begin
      a_frozen_pad_kept : assert (!track_written || clearing || engine_may_reg || pool_may);
    end
  end

  // Invariants that make the property inductive: the store's write-back stage and
  // the write-back line agree with the row reads
  always @(posedge clk) begin
    if (check) begin
      a_clear_state : assert (u_store.clear_busy_reg == clearing && clear_done == !clearing);
      a_wb_stage : assert (u_store.wb_valid_reg == write_due_reg &&
          (!write_due_reg || (u_store.wb_addr_reg == write_due_addr && u_store.wb_mask_reg == write_due_mask)));
      a_mask_allowed : assert (!write_due_reg || engine_may_reg ||
          write_due_addr[AW-1:3] != track_addr[AW-1:3] || !write_due_mask[track_col]);
    end
  end

  for (genvar i = 0; i < WB_DELAY; i++) begin : g_keep_line
    wire [KIND_W-1:0] kind = line_kind[i][track_col*KIND_W+:KIND_W];
    wire [`CEC_FREEZE_W-1:0] freeze = line_freeze[i];
    wire writable = (kind == `CEC_KIND_EC && !freeze[`CEC_FREEZE_EC]) ||
        (kind == `CEC_KIND_FF && !freeze[`CEC_FREEZE_FF]) || (kind == `CEC_KIND_FB && !freeze[`CEC_FREEZE_FB]);
    always @(posedge clk) begin
      if (check) begin
        a_line_agrees : assert (track_line[i] ==
            (line_valid[i] && line_addr[i][AW-1:3] == track_addr[AW-1:3] && writable));
      end
    end
  end
`endif

  // Row parity seen at the store
`ifdef CHECK_MEET
  always @(posedge clk) begin
    if (check) begin
      a_row_parity : assert (!seq_valid || seq_addr[SEL_W-1] == parity_reg);
      a_clear_end : assert (clear_done == !clearing);
    end
  end
`endif

  // Reachability
`ifdef CHECK_COVER
  always @(posedge clk) begin
    if (check) begin
      c_gap : cover (gap_ack && pool_req_valid);
      c_pool_gap : cover (pool_resp_valid && pool_wait_reg > `CEC_GAP_TIMEOUT);
      c_track_write : cover (track_written && engine_may_reg);
    end
  end
`endif

endmodule
