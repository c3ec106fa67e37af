`include "cec_defs.vh"

// AFE interface: takes the TDM bus, assembles every running port's symbols
// into its three-block buffer and announces each full block to the scheduler.
// The bus is registered first, so a symbol is written one cycle after its
// strobe and its block is announced one cycle after that. Each port keeps its
// own symbol count, buffer index, clip mark and generation bit, all cleared
// while the port is off or when it is stopped.
module cec_afe_if (
    input  wire                      clk,
    input  wire                      rst,
    input  wire                      s_tdm_frame,
    input  wire                      s_tdm_strobe,
    input  wire [     `CEC_RX_W-1:0] s_tdm_rx,
    input  wire [     `CEC_TX_W-1:0] s_tdm_tx,
    input  wire [`CEC_NUM_PORTS-1:0] port_run,
    input  wire [`CEC_NUM_PORTS-1:0] port_gen,
    input  wire                      stop_valid,
    input  wire [   `CEC_PORT_W-1:0] stop_port,
    input  wire                      bb_rd_en,
    input  wire [   `CEC_PORT_W-1:0] bb_rd_port,
    input  wire [    `CEC_BUF_W-1:0] bb_rd_buf,
    output wire                      m_cmd_valid,
    output wire [               1:0] m_cmd_phase,
    output wire [               1:0] m_cmd_gain,
    output reg                       rdy_valid,
    output reg  [   `CEC_PORT_W-1:0] rdy_port,
    output reg  [    `CEC_BUF_W-1:0] rdy_buf,
    output reg                       rdy_gen,
    output reg                       rdy_clip,
    output wire [     `CEC_BB_W-1:0] bb_rd_data
);

  localparam LAST_SLOT = `CEC_NUM_PORTS - 1;
  localparam LAST_SYM = `CEC_SYMS - 1;
  localparam LAST_BUF = `CEC_BUF_BLOCKS - 1;
  localparam LAST_SLOT_BASE = LAST_SLOT * `CEC_BUF_BLOCKS;

  // The timing and gain loops are not built, so no AFE command is ever sent
  assign m_cmd_valid = 1'b0;
  assign m_cmd_phase = 2'b00;
  assign m_cmd_gain  = 2'b00;

  // Registered TDM bus. The run and generation bits are sampled with the
  // strobe, so every symbol sees the port state of its own cycle.
  reg                      tdm_strobe_reg;
  reg [     `CEC_RX_W-1:0] tdm_rx_reg;
  reg [     `CEC_TX_W-1:0] tdm_tx_reg;
  reg [`CEC_NUM_PORTS-1:0] run_reg;
  reg [`CEC_NUM_PORTS-1:0] gen_reg;
  reg [   `CEC_PORT_W-1:0] slot_reg;
  reg [`CEC_BB_ADDR_W-1:0] slot_base_reg;

  always @(posedge clk) begin
    tdm_rx_reg <= s_tdm_rx;
    tdm_tx_reg <= s_tdm_tx;
    gen_reg    <= port_gen;
    if (rst) begin
      tdm_strobe_reg <= 1'b0;
      run_reg        <= {`CEC_NUM_PORTS{1'b0}};
      slot_reg       <= LAST_SLOT[`CEC_PORT_W-1:0];
      slot_base_reg  <= LAST_SLOT_BASE[`CEC_BB_ADDR_W-1:0];
    end else begin
      tdm_strobe_reg <= s_tdm_strobe;
      run_reg        <= port_run;
      if (s_tdm_frame || slot_reg == LAST_SLOT[`CEC_PORT_W-1:0]) begin
        slot_reg      <= {`CEC_PORT_W{1'b0}};
        slot_base_reg <= {`CEC_BB_ADDR_W{1'b0}};
      end else begin
        slot_reg      <= slot_reg + 1'b1;
        slot_base_reg <= slot_base_reg + `CEC_BUF_BLOCKS;
      end
    end
  end

  // Per-port assembly state
  reg [`CEC_SYM_W-1:0] sym_count_reg[0:`CEC_NUM_PORTS-1];
  reg [`CEC_BUF_W-1:0] buf_index_reg[0:`CEC_NUM_PORTS-1];
  reg clip_reg[0:`CEC_NUM_PORTS-1];
  reg block_gen_reg[0:`CEC_NUM_PORTS-1];

  wire [`CEC_SYM_W-1:0] sym = sym_count_reg[slot_reg];
  wire [`CEC_BUF_W-1:0] buf_index = buf_index_reg[slot_reg];
  // A stop in the cycle after a strobe drops that symbol too, so a block
  // that would complete against a stop never raises a ready event.
  wire stop_here = stop_valid && stop_port == slot_reg;
  wire accept = tdm_strobe_reg && run_reg[slot_reg] && !stop_here;
  wire first_sym = sym == {`CEC_SYM_W{1'b0}};
  wire last_sym = sym == LAST_SYM[`CEC_SYM_W-1:0];
  wire sample_clip = tdm_rx_reg == `CEC_RX_FULL_POS || tdm_rx_reg == `CEC_RX_FULL_NEG;
  wire block_clip = sample_clip || (!first_sym && clip_reg[slot_reg]);
  wire block_gen = first_sym ? gen_reg[slot_reg] : block_gen_reg[slot_reg];

  genvar port;
  generate
    for (port = 0; port < `CEC_NUM_PORTS; port = port + 1) begin : g_port
      localparam [`CEC_PORT_W-1:0] PORT_ID = port;
      wire clear = !run_reg[port] || (stop_valid && stop_port == PORT_ID);
      wire take = accept && slot_reg == PORT_ID;

      always @(posedge clk) begin
        if (rst || clear) begin
          sym_count_reg[port] <= {`CEC_SYM_W{1'b0}};
          buf_index_reg[port] <= {`CEC_BUF_W{1'b0}};
          clip_reg[port]      <= 1'b0;
          block_gen_reg[port] <= 1'b0;
        end else if (take) begin
          sym_count_reg[port] <= sym + 1'b1;
          clip_reg[port]      <= block_clip;
          block_gen_reg[port] <= block_gen;
          if (last_sym) begin
            buf_index_reg[port] <= buf_index == LAST_BUF[`CEC_BUF_W-1:0] ?
                {`CEC_BUF_W{1'b0}} : buf_index + 1'b1;
          end
        end
      end
    end
  endgenerate

  // Block buffer, one symbol lane written per strobe
  wire [`CEC_BB_ADDR_W-1:0] wr_addr = slot_base_reg + {{(`CEC_BB_ADDR_W - `CEC_BUF_W) {1'b0}}, buf_index};
  wire [`CEC_BB_W-1:0] wr_data = {`CEC_SYMS{tdm_tx_reg, tdm_rx_reg}};
  wire [`CEC_BB_W-1:0] wr_mask;
  wire [`CEC_BB_ADDR_W-1:0] rd_port_ext = {{(`CEC_BB_ADDR_W - `CEC_PORT_W) {1'b0}}, bb_rd_port};
  wire [`CEC_BB_ADDR_W-1:0] rd_addr = (rd_port_ext << 1) + rd_port_ext
      + {{(`CEC_BB_ADDR_W - `CEC_BUF_W) {1'b0}}, bb_rd_buf};

  genvar lane;
  generate
    for (lane = 0; lane < `CEC_SYMS; lane = lane + 1) begin : g_lane
      localparam [`CEC_SYM_W-1:0] LANE_ID = lane;
      assign wr_mask[`CEC_BB_SYM_W*lane+:`CEC_BB_SYM_W] = {`CEC_BB_SYM_W{sym == LANE_ID}};
    end
  endgenerate

  cec_ram_2p #(
      .WIDTH (`CEC_BB_W),
      .DEPTH (`CEC_BB_DEPTH),
      .ADDR_W(`CEC_BB_ADDR_W)
  ) u_block_buf (
      .clk    (clk),
      .wr_en  (accept),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .wr_mask(wr_mask),
      .rd_en  (bb_rd_en),
      .rd_addr(rd_addr),
      .rd_data(bb_rd_data)
  );

  // Ready event, one cycle after the write
  always @(posedge clk) begin
    rdy_port <= slot_reg;
    rdy_buf  <= buf_index;
    rdy_gen  <= block_gen;
    rdy_clip <= block_clip;
    if (rst) begin
      rdy_valid <= 1'b0;
    end else begin
      rdy_valid <= accept && last_sym;
    end
  end

endmodule
