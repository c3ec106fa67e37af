// Control register file, APB4 slave side
//
// Register accesses answer after one wait state from registered read data.
// The per-port shadow registers sit in a small two-port RAM whose output is
// registered, so a shadow read takes a second wait state, and a written bit
// per register stands in for the reset value until the first write. Pool
// accesses wait for the coefficient store, and status-block reads wait for the
// unit that serves the word, or for a short time-out.
`include "cec_defs.vh"

module cec_ctrl_apb (
    input  wire                                        clk,
    input  wire                                        rst,
    input  wire                                        s_apb_psel,
    input  wire                                        s_apb_penable,
    input  wire                                        s_apb_pwrite,
    input  wire [                 `CEC_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [                 `CEC_APB_DATA_W-1:0] s_apb_pwdata,
    output wire                                        s_apb_pready,
    output wire [                 `CEC_APB_DATA_W-1:0] s_apb_prdata,
    output wire                                        s_apb_pslverr,
    output wire                                        irq,
    input  wire                                        clear_done,
    input  wire                                        slot_busy,
    input  wire [                                 6:0] lane_count,
    input  wire [      `CEC_NUM_PORTS*`CEC_FLAG_W-1:0] port_flags,
    input  wire [                                15:0] mon_overruns,
    output wire [                     `CEC_PORT_W-1:0] mon_port,
    output reg                                         flag_clr_valid,
    output reg  [                     `CEC_PORT_W-1:0] flag_clr_port,
    output reg  [                     `CEC_FLAG_W-1:0] flag_clr_mask,
    output reg                                         ovr_clr_valid,
    output reg  [                     `CEC_PORT_W-1:0] ovr_clr_port,
    output reg                                         pool_req_valid,
    output reg                                         pool_req_write,
    output reg  [                `CEC_POOL_ADDR_W-1:0] pool_req_addr,
    output reg  [                     `CEC_COEF_W-1:0] pool_req_wdata,
    input  wire                                        pool_resp_valid,
    input  wire [                     `CEC_COEF_W-1:0] pool_resp_rdata,
    output reg                                         stat_rd_valid,
    output reg  [                     `CEC_PORT_W-1:0] stat_rd_port,
    output reg  [                `CEC_STAT_WORD_W-1:0] stat_rd_word,
    input  wire                                        stat_rd_ack,
    input  wire [                 `CEC_APB_DATA_W-1:0] stat_rd_data,
    output reg                                         commit_start,
    output reg  [                     `CEC_PORT_W-1:0] commit_port,
    input  wire                                        evaluating,
    input  wire                                        commit_done,
    input  wire [                     `CEC_PORT_W-1:0] status_port,
    input  wire [                                 1:0] status_result,
    input  wire [                   `CEC_REASON_W-1:0] status_reason,
    input  wire [                     `CEC_LOAD_W-1:0] load_value,
    input  wire [                     `CEC_LOAD_W-1:0] blocking_value,
    input  wire [                  `CEC_NUM_PORTS-1:0] port_pending,
    input  wire [                  `CEC_NUM_PORTS-1:0] port_stopping,
    input  wire [      `CEC_NUM_PORTS*`CEC_MODE_W-1:0] port_mode,
    input  wire                                        shadow_rd_en,
    input  wire [                     `CEC_PORT_W-1:0] shadow_rd_port,
    output wire [`CEC_CFG_W-`CEC_ROW_W-`CEC_LEN_W-1:0] shadow_word
);

  localparam SHADOW_W = `CEC_CFG_W - `CEC_ROW_W - `CEC_LEN_W;
  localparam PORTS = `CEC_NUM_PORTS;
  localparam [5:0] PORT_LIMIT = `CEC_NUM_PORTS;
  localparam INDEX_W = 4;
  localparam STAT_TIMER_W = 3;
  localparam [STAT_TIMER_W-1:0] STAT_TIMEOUT = `CEC_STAT_ANSWER_MAX;
  localparam [`CEC_STAT_WORD_W-1:0] STAT_WORDS = `CEC_STAT_WORDS;

  // Shadow registers by word index: 0 to 7 in their own slots, MON (word 10)
  // in slot 8 and LOCK (word 11) in slot 9
  localparam NUM_SHADOW = 10;
  localparam [5:0] OFFSET_LOOP = `CEC_PREG_LOOP;
  localparam [5:0] OFFSET_MON = `CEC_PREG_MON;
  localparam [5:0] OFFSET_LOCK = `CEC_PREG_LOCK;
  localparam [INDEX_W-1:0] INDEX_LOOP = OFFSET_LOOP[5:2];
  localparam [INDEX_W-1:0] INDEX_MON = OFFSET_MON[5:2];
  localparam [INDEX_W-1:0] INDEX_LOCK = OFFSET_LOCK[5:2];
  localparam [3:0] SLOT_MON = 4'd8;
  localparam [3:0] SLOT_LOCK = 4'd9;

  // Register-wide constants, sliced by the register field macros
  localparam [`CEC_APB_DATA_W-1:0] FIELD_ONES = {`CEC_APB_DATA_W{1'b1}};
  localparam [`CEC_APB_DATA_W-1:0] FIELD_ZERO = {`CEC_APB_DATA_W{1'b0}};

  // Bits of one shadow register inside the configuration word
  function [SHADOW_W-1:0] field_mask;
    input [3:0] slot;
    begin
      field_mask = {SHADOW_W{1'b0}};
      case (slot)
        4'd0: field_mask[`CEC_CFG_PERIOD] = {`CEC_PERIOD_W{1'b1}};
        4'd1: begin
          field_mask[`CEC_CFG_NEC] = {`CEC_NEC_W{1'b1}};
          field_mask[`CEC_CFG_NFF] = {`CEC_NFF_W{1'b1}};
          field_mask[`CEC_CFG_NFB] = {`CEC_NFB_W{1'b1}};
        end
        4'd2: field_mask[`CEC_CFG_BASE] = {`CEC_POOL_ADDR_W{1'b1}};
        4'd3: begin
          field_mask[`CEC_CFG_MODE] = {`CEC_MODE_W{1'b1}};
          field_mask[`CEC_CFG_PAM] = {`CEC_PAM_W{1'b1}};
          field_mask[`CEC_CFG_DECIM] = {`CEC_DECIM_W{1'b1}};
          field_mask[`CEC_CFG_FREEZE] = {`CEC_FREEZE_W{1'b1}};
          field_mask[`CEC_CFG_REF] = {`CEC_NFF_W{1'b1}};
          field_mask[`CEC_CFG_HOLD] = 1'b1;
        end
        4'd4: begin
          field_mask[`CEC_CFG_EC_START] = {`CEC_STEP_W{1'b1}};
          field_mask[`CEC_CFG_EC_FINAL] = {`CEC_STEP_W{1'b1}};
          field_mask[`CEC_CFG_FF_START] = {`CEC_STEP_W{1'b1}};
          field_mask[`CEC_CFG_FF_FINAL] = {`CEC_STEP_W{1'b1}};
          field_mask[`CEC_CFG_FB_START] = {`CEC_STEP_W{1'b1}};
          field_mask[`CEC_CFG_FB_FINAL] = {`CEC_STEP_W{1'b1}};
        end
        4'd5: begin
          field_mask[`CEC_CFG_GEAR] = {`CEC_GEAR_W{1'b1}};
          field_mask[`CEC_CFG_LEAK] = {`CEC_LEAK_W{1'b1}};
        end
        4'd6: field_mask[`CEC_CFG_GAIN] = {`CEC_GAIN_W{1'b1}};
        4'd7: field_mask[`CEC_CFG_LOOP] = {`CEC_LOOPREG_W{1'b1}};
        4'd8: field_mask[`CEC_CFG_MON] = {`CEC_MONREG_W{1'b1}};
        default: begin
          field_mask[`CEC_CFG_WINDOW] = FIELD_ONES[`CEC_LOCKREG_WINDOW];
          field_mask[`CEC_CFG_CENTER] = FIELD_ONES[`CEC_LOCKREG_CENTER];
        end
      endcase
    end
  endfunction

  // Access decode
  wire [`CEC_APB_ADDR_W-1:0] paddr = s_apb_paddr;
  wire [3:0] addr_page = paddr[15:12];
  wire [`CEC_PORT_W-1:0] addr_port = paddr[11:6];
  wire [5:0] addr_offset = paddr[5:0];
  wire [INDEX_W-1:0] addr_index = paddr[5:2];
  wire aligned = paddr[1:0] == 2'b00;
  wire port_exists = addr_port < PORT_LIMIT;
  wire in_global = addr_page == 4'h0;
  wire in_ports = (addr_page == 4'h1) && port_exists;
  wire in_stat = (addr_page == `CEC_STAT_PAGE) && port_exists;
  wire in_pool = (paddr >= `CEC_POOL_WIN_BASE) && (paddr < `CEC_POOL_WIN_END);
  wire in_shadow = in_ports && ((addr_index <= INDEX_LOOP) || (addr_index == INDEX_MON) ||
                                (addr_index == INDEX_LOCK));
  wire [3:0] shadow_slot = (addr_index == INDEX_MON) ? SLOT_MON :
                           (addr_index == INDEX_LOCK) ? SLOT_LOCK : addr_index;
  wire stat_served = addr_index < STAT_WORDS;

  reg global_known;
  always @(*) begin
    case (paddr)
      `CEC_REG_ID, `CEC_REG_STATUS, `CEC_REG_LOAD, `CEC_REG_BLOCKING, `CEC_REG_COMMIT,
      `CEC_REG_COMMIT_STATUS, `CEC_REG_IRQ_STATUS, `CEC_REG_IRQ_ENABLE,
      `CEC_REG_IRQ_PORTS_LO, `CEC_REG_IRQ_PORTS_HI, `CEC_REG_PERF_CYCLES,
      `CEC_REG_PERF_BUSY, `CEC_REG_PERF_LANES, `CEC_REG_PERF_CLEAR:
      global_known = 1'b1;
      default: global_known = 1'b0;
    endcase
  end

  wire port_known = in_shadow || (in_ports && ((addr_offset == `CEC_PREG_STATUS) ||
                                               (addr_offset == `CEC_PREG_OVERRUNS)));
  wire mapped = aligned && ((in_global && global_known) || port_known || in_stat);
  wire pool_access = in_pool && aligned;

  // Shadow reads and served status reads finish later than the other registers
  wire shadow_fetch = !s_apb_pwrite && in_shadow && aligned;
  wire stat_forward = !s_apb_pwrite && in_stat && aligned && stat_served;

  reg pready_reg;
  reg pslverr_reg;
  reg [`CEC_APB_DATA_W-1:0] prdata_reg;
  reg shadow_wait_reg;
  reg stat_wait_reg;
  reg [STAT_TIMER_W-1:0] stat_timer_reg;

  wire setup = s_apb_psel && !s_apb_penable;
  wire access = s_apb_psel && s_apb_penable;
  wire reg_start = access && !pready_reg && !pool_access && !shadow_wait_reg && !stat_wait_reg;
  wire reg_quick = reg_start && !shadow_fetch && !stat_forward;
  wire reg_write = reg_start && s_apb_pwrite && mapped;
  wire reg_read = reg_quick && !s_apb_pwrite && mapped;
  wire commit_write = reg_write && in_global && (paddr == `CEC_REG_COMMIT);
  wire commit_refused = evaluating || (s_apb_pwdata[`CEC_PORT_W-1:0] >= PORT_LIMIT);

  // Shadow RAM
  // The commit read comes in the second access cycle of the COMMIT write. That
  // is never a setup cycle, so it cannot meet an APB shadow read.
  wire shadow_setup_read = setup && in_shadow;
  wire shadow_read = shadow_rd_en || shadow_setup_read;
  wire [`CEC_PORT_W-1:0] shadow_read_port = shadow_rd_en ? shadow_rd_port : addr_port;
  wire shadow_write = reg_write && in_shadow;
  wire [SHADOW_W-1:0] write_mask = field_mask(shadow_slot);
  wire [SHADOW_W-1:0] shadow_ram_data;

  // Bus fields at their configuration bits
  reg [SHADOW_W-1:0] write_word;
  always @(*) begin
    write_word = {SHADOW_W{1'b0}};
    write_word[`CEC_CFG_PERIOD] = s_apb_pwdata[15:0];
    write_word[`CEC_CFG_NEC] = s_apb_pwdata[`CEC_TAPS_NEC];
    write_word[`CEC_CFG_NFF] = s_apb_pwdata[`CEC_TAPS_NFF];
    write_word[`CEC_CFG_NFB] = s_apb_pwdata[`CEC_TAPS_NFB];
    write_word[`CEC_CFG_BASE] = s_apb_pwdata[`CEC_POOL_ADDR_W-1:0];
    write_word[`CEC_CFG_MODE] = s_apb_pwdata[`CEC_MODEREG_MODE];
    write_word[`CEC_CFG_PAM] = s_apb_pwdata[`CEC_MODEREG_PAM];
    write_word[`CEC_CFG_DECIM] = s_apb_pwdata[`CEC_MODEREG_DECIM];
    write_word[`CEC_CFG_FREEZE] = s_apb_pwdata[`CEC_MODEREG_FREEZE];
    write_word[`CEC_CFG_EC_START] = s_apb_pwdata[`CEC_STEP_EC_START];
    write_word[`CEC_CFG_EC_FINAL] = s_apb_pwdata[`CEC_STEP_EC_FINAL];
    write_word[`CEC_CFG_FF_START] = s_apb_pwdata[`CEC_STEP_FF_START];
    write_word[`CEC_CFG_FF_FINAL] = s_apb_pwdata[`CEC_STEP_FF_FINAL];
    write_word[`CEC_CFG_FB_START] = s_apb_pwdata[`CEC_STEP_FB_START];
    write_word[`CEC_CFG_FB_FINAL] = s_apb_pwdata[`CEC_STEP_FB_FINAL];
    write_word[`CEC_CFG_GEAR] = s_apb_pwdata[`CEC_GEARREG_INTERVAL];
    write_word[`CEC_CFG_LEAK] = s_apb_pwdata[`CEC_GEARREG_LEAK];
    write_word[`CEC_CFG_GAIN] = s_apb_pwdata[`CEC_GAIN_W-1:0];
    write_word[`CEC_CFG_LOOP] = s_apb_pwdata[`CEC_LOOPREG_W-1:0];
    write_word[`CEC_CFG_MON] = s_apb_pwdata[`CEC_MONREG_W-1:0];
    write_word[`CEC_CFG_REF] = s_apb_pwdata[`CEC_MODEREG_REF];
    write_word[`CEC_CFG_HOLD] = s_apb_pwdata[`CEC_MODEREG_HOLD];
    write_word[`CEC_CFG_WINDOW] = s_apb_pwdata[`CEC_LOCKREG_WINDOW];
    write_word[`CEC_CFG_CENTER] = s_apb_pwdata[`CEC_LOCKREG_CENTER];
  end

  localparam [SHADOW_W-1:0] RESET_WORD = {
    FIELD_ZERO[`CEC_LOCKREG_CENTER],
    FIELD_ZERO[`CEC_LOCKREG_WINDOW],
    1'b0,
    {`CEC_NFF_W{1'b0}},
    {`CEC_MONREG_W{1'b0}},
    {`CEC_LOOPREG_W{1'b0}},
    `CEC_GAIN_ONE,
    `CEC_RST_LEAK,
    `CEC_RST_GEAR,
    `CEC_RST_FB_FINAL,
    `CEC_RST_FB_START,
    `CEC_RST_FF_FINAL,
    `CEC_RST_FF_START,
    `CEC_RST_EC_FINAL,
    `CEC_RST_EC_START,
    {`CEC_FREEZE_W{1'b0}},
    `CEC_RST_DECIM,
    `CEC_RST_PAM,
    `CEC_MODE_OFF,
    {`CEC_POOL_ADDR_W{1'b0}},
    `CEC_RST_NFB,
    `CEC_RST_NFF,
    `CEC_RST_NEC,
    `CEC_RST_PERIOD
  };

  cec_ram_2p #(
      .WIDTH (SHADOW_W),
      .DEPTH (PORTS),
      .ADDR_W(`CEC_PORT_W)
  ) u_shadow_ram (
      .clk    (clk),
      .wr_en  (shadow_write),
      .wr_addr(addr_port),
      .wr_data(write_word),
      .wr_mask(write_mask),
      .rd_en  (shadow_read),
      .rd_addr(shadow_read_port),
      .rd_data(shadow_ram_data)
  );

  // Written bits, reset with the engine because the RAM is not
  wire [PORTS*NUM_SHADOW-1:0] written_flat;
  reg [NUM_SHADOW-1:0] written_pick;
  reg [NUM_SHADOW-1:0] written_snap_reg;
  reg [NUM_SHADOW-1:0] written_data_reg;
  reg [SHADOW_W-1:0] shadow_data_reg;
  reg shadow_read_reg;

  genvar g;
  generate
    for (g = 0; g < PORTS; g = g + 1) begin : g_written
      reg [NUM_SHADOW-1:0] written_reg;
      always @(posedge clk) begin
        if (rst) begin
          written_reg <= {NUM_SHADOW{1'b0}};
        end else if (shadow_write && (addr_port == g)) begin
          written_reg[shadow_slot] <= 1'b1;
        end
      end
      assign written_flat[g*NUM_SHADOW+:NUM_SHADOW] = written_reg;
    end
  endgenerate

  integer w;
  always @(*) begin
    written_pick = {NUM_SHADOW{1'b0}};
    for (w = 0; w < PORTS; w = w + 1) begin
      written_pick = written_pick | ({NUM_SHADOW{shadow_read_port == w[`CEC_PORT_W-1:0]}} &
                                     written_flat[w*NUM_SHADOW+:NUM_SHADOW]);
    end
  end

  // Shadow word, merged from the registered RAM data
  always @(posedge clk) begin
    if (rst) begin
      shadow_read_reg <= 1'b0;
    end else begin
      shadow_read_reg <= shadow_read;
    end
    if (shadow_read) begin
      written_snap_reg <= written_pick;
    end
    if (shadow_read_reg) begin
      shadow_data_reg  <= shadow_ram_data;
      written_data_reg <= written_snap_reg;
    end
  end

  reg [SHADOW_W-1:0] written_mask;
  integer r;
  always @(*) begin
    written_mask = {SHADOW_W{1'b0}};
    for (r = 0; r < NUM_SHADOW; r = r + 1) begin
      if (written_data_reg[r]) begin
        written_mask = written_mask | field_mask(r[3:0]);
      end
    end
  end

  assign shadow_word = (shadow_data_reg & written_mask) | (RESET_WORD & ~written_mask);

  // Shadow read data
  reg [`CEC_APB_DATA_W-1:0] shadow_rdata;
  always @(*) begin
    shadow_rdata = {`CEC_APB_DATA_W{1'b0}};
    case (shadow_slot)
      4'd0: shadow_rdata[15:0] = shadow_word[`CEC_CFG_PERIOD];
      4'd1: begin
        shadow_rdata[`CEC_TAPS_NEC] = shadow_word[`CEC_CFG_NEC];
        shadow_rdata[`CEC_TAPS_NFF] = shadow_word[`CEC_CFG_NFF];
        shadow_rdata[`CEC_TAPS_NFB] = shadow_word[`CEC_CFG_NFB];
      end
      4'd2: shadow_rdata[`CEC_POOL_ADDR_W-1:0] = shadow_word[`CEC_CFG_BASE];
      4'd3: begin
        shadow_rdata[`CEC_MODEREG_MODE] = shadow_word[`CEC_CFG_MODE];
        shadow_rdata[`CEC_MODEREG_PAM] = shadow_word[`CEC_CFG_PAM];
        shadow_rdata[`CEC_MODEREG_DECIM] = shadow_word[`CEC_CFG_DECIM];
        shadow_rdata[`CEC_MODEREG_FREEZE] = shadow_word[`CEC_CFG_FREEZE];
        shadow_rdata[`CEC_MODEREG_REF] = shadow_word[`CEC_CFG_REF];
        shadow_rdata[`CEC_MODEREG_HOLD] = shadow_word[`CEC_CFG_HOLD];
      end
      4'd4: begin
        shadow_rdata[`CEC_STEP_EC_START] = shadow_word[`CEC_CFG_EC_START];
        shadow_rdata[`CEC_STEP_EC_FINAL] = shadow_word[`CEC_CFG_EC_FINAL];
        shadow_rdata[`CEC_STEP_FF_START] = shadow_word[`CEC_CFG_FF_START];
        shadow_rdata[`CEC_STEP_FF_FINAL] = shadow_word[`CEC_CFG_FF_FINAL];
        shadow_rdata[`CEC_STEP_FB_START] = shadow_word[`CEC_CFG_FB_START];
        shadow_rdata[`CEC_STEP_FB_FINAL] = shadow_word[`CEC_CFG_FB_FINAL];
      end
      4'd5: begin
        shadow_rdata[`CEC_GEARREG_INTERVAL] = shadow_word[`CEC_CFG_GEAR];
        shadow_rdata[`CEC_GEARREG_LEAK] = shadow_word[`CEC_CFG_LEAK];
      end
      4'd6: shadow_rdata[`CEC_GAIN_W-1:0] = shadow_word[`CEC_CFG_GAIN];
      4'd7: shadow_rdata[`CEC_LOOPREG_W-1:0] = shadow_word[`CEC_CFG_LOOP];
      4'd8: shadow_rdata[`CEC_MONREG_W-1:0] = shadow_word[`CEC_CFG_MON];
      default: begin
        shadow_rdata[`CEC_LOCKREG_WINDOW] = shadow_word[`CEC_CFG_WINDOW];
        shadow_rdata[`CEC_LOCKREG_CENTER] = shadow_word[`CEC_CFG_CENTER];
      end
    endcase
  end

  // Flags, interrupt sources and counters
  reg [`CEC_IRQ_W-1:0] irq_enable_reg;
  reg commit_flag_reg;
  reg irq_reg;
  reg [31:0] perf_cycles_reg;
  reg [31:0] perf_busy_reg;
  reg [31:0] perf_lanes_reg;

  // IRQ_STATUS keeps COMMIT at bit 4, so CONV and LOCK sit one bit above their flags
  reg [`CEC_FLAG_W-1:0] flag_enable;
  always @(*) begin
    flag_enable = {`CEC_FLAG_W{1'b0}};
    flag_enable[`CEC_FLAG_OVERRUN] = irq_enable_reg[`CEC_IRQ_OVERRUN];
    flag_enable[`CEC_FLAG_SAT] = irq_enable_reg[`CEC_IRQ_SAT];
    flag_enable[`CEC_FLAG_CLIP] = irq_enable_reg[`CEC_IRQ_CLIP];
    flag_enable[`CEC_FLAG_FAREND] = irq_enable_reg[`CEC_IRQ_FAREND];
    flag_enable[`CEC_FLAG_CONV] = irq_enable_reg[`CEC_IRQ_CONV];
    flag_enable[`CEC_FLAG_LOCK] = irq_enable_reg[`CEC_IRQ_LOCK];
  end

  reg [PORTS-1:0] irq_ports;
  reg [`CEC_FLAG_W-1:0] flag_any;
  reg [`CEC_FLAG_W-1:0] flags_here;
  reg [`CEC_MODE_W-1:0] mode_here;
  integer p;
  always @(*) begin
    flag_any   = {`CEC_FLAG_W{1'b0}};
    flags_here = {`CEC_FLAG_W{1'b0}};
    mode_here  = {`CEC_MODE_W{1'b0}};
    for (p = 0; p < PORTS; p = p + 1) begin
      irq_ports[p] = |(port_flags[p*`CEC_FLAG_W+:`CEC_FLAG_W] & flag_enable);
      flag_any = flag_any | port_flags[p*`CEC_FLAG_W+:`CEC_FLAG_W];
      flags_here = flags_here | ({`CEC_FLAG_W{addr_port == p[`CEC_PORT_W-1:0]}} &
                                 port_flags[p*`CEC_FLAG_W+:`CEC_FLAG_W]);
      mode_here = mode_here | ({`CEC_MODE_W{addr_port == p[`CEC_PORT_W-1:0]}} &
                               port_mode[p*`CEC_MODE_W+:`CEC_MODE_W]);
    end
  end

  // IRQ_STATUS bits
  reg [`CEC_IRQ_W-1:0] irq_status;
  always @(*) begin
    irq_status = {`CEC_IRQ_W{1'b0}};
    irq_status[`CEC_IRQ_OVERRUN] = flag_any[`CEC_FLAG_OVERRUN];
    irq_status[`CEC_IRQ_SAT] = flag_any[`CEC_FLAG_SAT];
    irq_status[`CEC_IRQ_CLIP] = flag_any[`CEC_FLAG_CLIP];
    irq_status[`CEC_IRQ_FAREND] = flag_any[`CEC_FLAG_FAREND];
    irq_status[`CEC_IRQ_COMMIT] = commit_flag_reg;
    irq_status[`CEC_IRQ_CONV] = flag_any[`CEC_FLAG_CONV];
    irq_status[`CEC_IRQ_LOCK] = flag_any[`CEC_FLAG_LOCK];
  end

  // Read data
  reg [`CEC_APB_DATA_W-1:0] read_value;
  always @(*) begin
    read_value = {`CEC_APB_DATA_W{1'b0}};
    if (in_global) begin
      case (paddr)
        `CEC_REG_ID: read_value = `CEC_ID_VALUE;
        `CEC_REG_STATUS: read_value[1:0] = {evaluating, clear_done};
        `CEC_REG_LOAD: read_value[`CEC_LOAD_W-1:0] = load_value;
        `CEC_REG_BLOCKING: read_value[`CEC_LOAD_W-1:0] = blocking_value;
        `CEC_REG_COMMIT_STATUS: begin
          read_value[`CEC_COMMIT_STATUS_PORT]   = status_port;
          read_value[`CEC_COMMIT_STATUS_RESULT] = status_result;
          read_value[`CEC_COMMIT_STATUS_REASON] = status_reason;
        end
        `CEC_REG_IRQ_STATUS: read_value[`CEC_IRQ_W-1:0] = irq_status;
        `CEC_REG_IRQ_ENABLE: read_value[`CEC_IRQ_W-1:0] = irq_enable_reg;
        `CEC_REG_IRQ_PORTS_LO: read_value = irq_ports[31:0];
        `CEC_REG_IRQ_PORTS_HI: read_value[PORTS-33:0] = irq_ports[PORTS-1:32];
        `CEC_REG_PERF_CYCLES: read_value = perf_cycles_reg;
        `CEC_REG_PERF_BUSY: read_value = perf_busy_reg;
        `CEC_REG_PERF_LANES: read_value = perf_lanes_reg;
        default: read_value = {`CEC_APB_DATA_W{1'b0}};
      endcase
    end else if (in_ports && (addr_offset == `CEC_PREG_STATUS)) begin
      read_value[`CEC_FLAG_W-1:0] = flags_here;
      read_value[`CEC_PSTAT_PENDING] = port_pending[addr_port];
      read_value[`CEC_PSTAT_STOPPING] = port_stopping[addr_port];
      read_value[`CEC_PSTAT_MODE] = mode_here;
    end else if (in_ports && (addr_offset == `CEC_PREG_OVERRUNS)) begin
      read_value[15:0] = mon_overruns;
    end
  end

  // Status block
  // A served word goes out as a one-cycle request. The answer, or zero once
  // no unit has answered for ANSWER_MAX cycles, completes the transfer.
  wire stat_start = reg_start && stat_forward;
  wire stat_answer = stat_wait_reg && (stat_rd_ack || (stat_timer_reg == STAT_TIMEOUT));

  always @(posedge clk) begin
    if (rst) begin
      stat_rd_valid  <= 1'b0;
      stat_wait_reg  <= 1'b0;
      stat_timer_reg <= {STAT_TIMER_W{1'b0}};
    end else begin
      stat_rd_valid <= stat_start;
      if (stat_start) begin
        stat_wait_reg  <= 1'b1;
        stat_timer_reg <= {STAT_TIMER_W{1'b0}};
      end else if (stat_answer) begin
        stat_wait_reg <= 1'b0;
      end else if (stat_wait_reg) begin
        stat_timer_reg <= stat_timer_reg + 1'b1;
      end
    end
    if (stat_start) begin
      stat_rd_port <= addr_port;
      stat_rd_word <= addr_index;
    end
  end

  // Transfer response
  wire pool_served = pool_req_valid && pool_resp_valid;
  wire pool_start = access && pool_access && !pready_reg && !pool_req_valid && clear_done;

  always @(posedge clk) begin
    if (rst) begin
      pready_reg      <= 1'b0;
      pslverr_reg     <= 1'b0;
      shadow_wait_reg <= 1'b0;
      prdata_reg      <= {`CEC_APB_DATA_W{1'b0}};
    end else begin
      pready_reg      <= reg_quick || shadow_wait_reg || stat_answer || pool_served;
      pslverr_reg     <= reg_quick && (!mapped || (commit_write && commit_refused));
      shadow_wait_reg <= reg_start && shadow_fetch;
      prdata_reg      <= {`CEC_APB_DATA_W{1'b0}};
      if (reg_read) begin
        prdata_reg <= read_value;
      end else if (shadow_wait_reg) begin
        prdata_reg <= shadow_rdata;
      end else if (stat_answer && stat_rd_ack) begin
        prdata_reg <= stat_rd_data;
      end else if (pool_served && !pool_req_write) begin
        prdata_reg[`CEC_COEF_W-1:0] <= pool_resp_rdata;
      end
    end
  end

  assign s_apb_pready  = pready_reg && !rst;
  assign s_apb_pslverr = pslverr_reg && !rst;
  assign s_apb_prdata  = prdata_reg;

  // Pool window
  always @(posedge clk) begin
    if (rst) begin
      pool_req_valid <= 1'b0;
      pool_req_write <= 1'b0;
      pool_req_addr  <= {`CEC_POOL_ADDR_W{1'b0}};
      pool_req_wdata <= {`CEC_COEF_W{1'b0}};
    end else begin
      if (pool_start) begin
        pool_req_valid <= 1'b1;
        pool_req_write <= s_apb_pwrite;
        pool_req_addr  <= paddr[`CEC_POOL_ADDR_W+1:2];
        pool_req_wdata <= s_apb_pwdata[`CEC_COEF_W-1:0];
      end else if (pool_served) begin
        pool_req_valid <= 1'b0;
      end
    end
  end

  // Side effects of writes
  wire port_status_write = reg_write && in_ports && (addr_offset == `CEC_PREG_STATUS);
  wire overruns_write = reg_write && in_ports && (addr_offset == `CEC_PREG_OVERRUNS);
  wire irq_status_write = reg_write && in_global && (paddr == `CEC_REG_IRQ_STATUS);
  wire irq_enable_write = reg_write && in_global && (paddr == `CEC_REG_IRQ_ENABLE);
  wire perf_clear = reg_write && in_global && (paddr == `CEC_REG_PERF_CLEAR);

  always @(posedge clk) begin
    if (rst) begin
      commit_start    <= 1'b0;
      commit_port     <= {`CEC_PORT_W{1'b0}};
      flag_clr_valid  <= 1'b0;
      flag_clr_port   <= {`CEC_PORT_W{1'b0}};
      flag_clr_mask   <= {`CEC_FLAG_W{1'b0}};
      ovr_clr_valid   <= 1'b0;
      ovr_clr_port    <= {`CEC_PORT_W{1'b0}};
      irq_enable_reg  <= {`CEC_IRQ_W{1'b0}};
      commit_flag_reg <= 1'b0;
      irq_reg         <= 1'b0;
    end else begin
      commit_start   <= commit_write && !commit_refused;
      flag_clr_valid <= port_status_write;
      ovr_clr_valid  <= overruns_write;

      if (commit_write && !commit_refused) begin
        commit_port <= s_apb_pwdata[`CEC_PORT_W-1:0];
      end
      if (port_status_write) begin
        flag_clr_port <= addr_port;
        flag_clr_mask <= s_apb_pwdata[`CEC_FLAG_W-1:0];
      end
      if (overruns_write) begin
        ovr_clr_port <= addr_port;
      end
      if (irq_enable_write) begin
        irq_enable_reg <= s_apb_pwdata[`CEC_IRQ_W-1:0];
      end

      // A commit finishing in the cycle of a clear keeps its flag
      if (commit_done) begin
        commit_flag_reg <= 1'b1;
      end else if (irq_status_write && s_apb_pwdata[`CEC_IRQ_COMMIT]) begin
        commit_flag_reg <= 1'b0;
      end

      irq_reg <= (|irq_ports) || (commit_flag_reg && irq_enable_reg[`CEC_IRQ_COMMIT]);
    end
  end

  assign irq = irq_reg && !rst;

  always @(posedge clk) begin
    if (rst || perf_clear) begin
      perf_cycles_reg <= 32'd0;
      perf_busy_reg   <= 32'd0;
      perf_lanes_reg  <= 32'd0;
    end else begin
      perf_cycles_reg <= perf_cycles_reg + 32'd1;
      perf_busy_reg   <= perf_busy_reg + {31'd0, slot_busy};
      perf_lanes_reg  <= perf_lanes_reg + {25'd0, lane_count};
    end
  end

  // The address is stable from the setup cycle, so the monitor has registered
  // the count by the first access cycle
  assign mon_port = addr_port;

endmodule
