// Per-port monitor state of cec_mon: the state RAM, its valid bits, the slot
// contexts that read it and the status reads. The RAM is read when a port's
// slot issues and written once when either feedback phase hands back the
// block's new state. Status reads share the read port behind the scheduler's
// request, and a status read that meets the block-end write takes the word.
`include "cec_defs.vh"

module cec_mon_state (
    input  wire                         clk,
    input  wire                         rst,
    input  wire                         slot_valid,
    // Only the port, per-block fields, mode and MON of the descriptor are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [      `CEC_DESC_W-1:0] slot_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                         slot_rd_valid,
    input  wire [      `CEC_PORT_W-1:0] slot_rd_port,
    input  wire [                  1:0] phase_wr_valid,
    input  wire [    2*`CEC_PORT_W-1:0] phase_wr_port,
    input  wire [  2*`CEC_MON_ST_W-1:0] phase_wr_state,
    input  wire                         stat_rd_valid,
    input  wire [      `CEC_PORT_W-1:0] stat_rd_port,
    input  wire [                  3:0] stat_rd_word,
    output wire                         issue_valid,
    output wire                         issue_phase,
    output wire [      `CEC_PORT_W-1:0] issue_port,
    output wire                         issue_train,
    output wire                         issue_data,
    output wire                         issue_clip,
    output wire [    `CEC_MONREG_W-1:0] issue_mon,
    output wire [    `CEC_MON_ST_W-1:0] issue_state,
    output wire [`CEC_MON_THRESH_W-1:0] issue_thresh,
    output wire [      `CEC_PORT_W-1:0] wr_port,
    output reg                          stat_rd_ack,
    output reg  [  `CEC_APB_DATA_W-1:0] stat_rd_data
);

  localparam PORTS = `CEC_NUM_PORTS;
  localparam PORT_W = `CEC_PORT_W;
  localparam MON_W = `CEC_MONREG_W;
  localparam ST_W = `CEC_MON_ST_W;
  localparam THRESH_W = `CEC_MON_THRESH_W;
  localparam POWER_W = `CEC_MON_POWER_W;
  localparam DATA_W = `CEC_APB_DATA_W;
  localparam CONV_W = `CEC_MON_CONV_W;

  // Slot fields
  wire [PORT_W-1:0] slot_port = slot_desc[`CEC_DESC_PORT];
  wire slot_read = slot_valid & ~slot_desc[`CEC_DESC_HIST_ONLY];
  wire slot_restart = slot_valid &
      ((slot_desc[`CEC_DESC_FILL] == 6'd0) | slot_desc[`CEC_DESC_CFG_FIRST]);

  // Block-end write, from one phase at a time
  wire wr_valid = phase_wr_valid[0] | phase_wr_valid[1];
  wire wr_select = phase_wr_valid[1];
  wire [ST_W-1:0] wr_state = wr_select ? phase_wr_state[ST_W+:ST_W] : phase_wr_state[0+:ST_W];

  assign wr_port = wr_select ? phase_wr_port[PORT_W+:PORT_W] : phase_wr_port[0+:PORT_W];

  // A port's RAM word is valid from its first block-end write until the next
  // restart. Invalid words read as zero, so the RAM needs no clearing.
  reg [PORTS-1:0] state_valid_reg;

  genvar p;
  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_valid
      always @(posedge clk) begin
        if (rst) begin
          state_valid_reg[p] <= 1'b0;
        end else if (slot_restart && (slot_port == p)) begin
          state_valid_reg[p] <= 1'b0;
        end else if (wr_valid && (wr_port == p)) begin
          state_valid_reg[p] <= 1'b1;
        end
      end
    end
  endgenerate

  // Status read requests
  wire stat_served = (stat_rd_word == `CEC_MON_WORD_MSE) || (stat_rd_word == `CEC_MON_WORD_RES) ||
      (stat_rd_word == `CEC_MON_WORD_EST) || (stat_rd_word == `CEC_MON_WORD_CONV);
  wire stat_request = stat_rd_valid & stat_served;

  reg stat_wait_reg;
  reg [PORT_W-1:0] stat_port_reg;
  reg [3:0] stat_word_reg;

  // A request that meets the scheduler's request waits one cycle, which is
  // always free because the scheduler never requests in two cycles running.
  wire stat_load = (stat_request | stat_wait_reg) & ~slot_rd_valid;
  wire [PORT_W-1:0] stat_load_port = stat_wait_reg ? stat_port_reg : stat_rd_port;

  always @(posedge clk) begin
    if (rst) begin
      stat_wait_reg <= 1'b0;
    end else begin
      stat_wait_reg <= (stat_request | stat_wait_reg) & slot_rd_valid;
    end
  end

  // Control keeps one status read open at a time, so the word is held here
  // until the answer.
  always @(posedge clk) begin
    if (stat_request) begin
      stat_port_reg <= stat_rd_port;
      stat_word_reg <= stat_rd_word;
    end
  end

  // State RAM, with the read address registered from the scheduler's request
  // or a status read. A refused slot leaves a read that nothing takes.
  reg read_en_reg;
  reg [PORT_W-1:0] read_port_reg;
  wire [ST_W-1:0] ram_rd_data;

  always @(posedge clk) begin
    if (rst) begin
      read_en_reg <= 1'b0;
    end else begin
      read_en_reg <= slot_rd_valid | stat_load;
    end
    if (slot_rd_valid) begin
      read_port_reg <= slot_rd_port;
    end else if (stat_load) begin
      read_port_reg <= stat_load_port;
    end
  end

  // The macro gives no defined word for a read of the address being written,
  // so a read that meets the write is dropped. The cool-down keeps every
  // issued slot clear of it, and a status read then takes the written word.
  wire read_meets_write = read_en_reg & wr_valid & (wr_port == read_port_reg);
  wire read_en = read_en_reg & ~read_meets_write;

  cec_ram_2p #(
      .WIDTH (ST_W),
      .DEPTH (PORTS),
      .ADDR_W(PORT_W)
  ) u_state_ram (
      .clk    (clk),
      .wr_en  (wr_valid),
      .wr_addr(wr_port),
      .wr_data(wr_state),
      .wr_mask({ST_W{1'b1}}),
      .rd_en  (read_en),
      .rd_addr(read_port_reg),
      .rd_data(ram_rd_data)
  );

  // Slot contexts
  reg issue_valid_reg;
  reg issue_phase_reg;
  reg issue_zero_reg;
  reg [PORT_W-1:0] issue_port_reg;
  reg issue_train_reg;
  reg issue_data_reg;
  reg issue_clip_reg;
  reg [MON_W-1:0] issue_mon_reg;

  always @(posedge clk) begin
    if (rst) begin
      issue_valid_reg <= 1'b0;
    end else begin
      issue_valid_reg <= slot_read;
    end
  end

  always @(posedge clk) begin
    if (slot_read) begin
      issue_phase_reg <= slot_desc[`CEC_DESC_PHASE];
      issue_zero_reg  <= slot_restart | ~state_valid_reg[slot_port];
      issue_port_reg  <= slot_port;
      issue_train_reg <= slot_desc[`CEC_CFG_MODE] == `CEC_MODE_TRAIN;
      issue_data_reg  <= slot_desc[`CEC_CFG_MODE] == `CEC_MODE_DATA;
      issue_clip_reg  <= slot_desc[`CEC_DESC_CLIP];
      issue_mon_reg   <= slot_desc[`CEC_CFG_MON];
    end
  end

  wire [POWER_W-1:0] issue_residual = issue_state[`CEC_MON_ST_RES_INT];

  assign issue_valid = issue_valid_reg;
  assign issue_phase = issue_phase_reg;
  assign issue_port = issue_port_reg;
  assign issue_train = issue_train_reg;
  assign issue_data = issue_data_reg;
  assign issue_clip = issue_clip_reg;
  assign issue_mon = issue_mon_reg;
  assign issue_state = issue_zero_reg ? {ST_W{1'b0}} : ram_rd_data;
  assign issue_thresh = {{(THRESH_W - POWER_W) {1'b0}}, issue_residual} <<
      issue_mon_reg[`CEC_MONREG_FE_RATIO];

  // Status answers: the RAM is read in the cycle after the load, and the
  // answer leaves two cycles later
  reg stat_read_reg;
  reg stat_answer_reg;
  reg stat_answer_valid_reg;

  always @(posedge clk) begin
    if (rst) begin
      stat_read_reg   <= 1'b0;
      stat_answer_reg <= 1'b0;
    end else begin
      stat_read_reg   <= stat_load;
      stat_answer_reg <= stat_read_reg;
    end
  end

  // The valid bit is taken with the read. A read that meets the write sees
  // the word as the write leaves it, valid unless the port restarts in the
  // same cycle.
  wire stat_bypass = stat_read_reg & read_meets_write;
  reg stat_bypass_reg;
  reg [DATA_W-1:0] stat_bypass_value_reg;

  always @(posedge clk) begin
    if (rst) begin
      stat_bypass_reg <= 1'b0;
    end else begin
      stat_bypass_reg <= stat_bypass;
    end
    if (stat_bypass) begin
      stat_bypass_value_reg <= status_value(stat_word_reg, wr_state);
    end
    if (stat_read_reg) begin
      stat_answer_valid_reg <= stat_bypass ? ~(slot_restart && (slot_port == wr_port)) :
          state_valid_reg[read_port_reg];
    end
  end

  wire [DATA_W-1:0] stat_value = stat_bypass_reg ? stat_bypass_value_reg : status_value(
      stat_word_reg, ram_rd_data
  );

  always @(posedge clk) begin
    if (rst) begin
      stat_rd_ack  <= 1'b0;
      stat_rd_data <= {DATA_W{1'b0}};
    end else begin
      stat_rd_ack  <= stat_answer_reg;
      stat_rd_data <= (stat_answer_reg && stat_answer_valid_reg) ? stat_value : {DATA_W{1'b0}};
    end
  end

  function automatic [DATA_W-1:0] status_value;
    input [3:0] word;
    // Only the fields of the status words are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input [ST_W-1:0] state;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      status_value = {DATA_W{1'b0}};
      case (word)
        `CEC_MON_WORD_MSE: status_value = state[`CEC_MON_ST_MSE_INT];
        `CEC_MON_WORD_RES: status_value = state[`CEC_MON_ST_RES_INT];
        `CEC_MON_WORD_EST: status_value = state[`CEC_MON_ST_EST_INT];
        default: begin
          status_value[0] = state[`CEC_MON_ST_BELOW];
          status_value[`CEC_MON_CONV_COUNT_LSB+:CONV_W] = state[`CEC_MON_ST_CONV];
        end
      endcase
    end
  endfunction

endmodule
