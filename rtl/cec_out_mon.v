// Output FIFO, credits, sticky flags and overrun counters
//
// Beats are written to a two-port RAM and read ahead into a two-entry output
// stage, so the stream runs at one beat per cycle with registered outputs.
// A slot reserves eight beats with credit_take, and credit_ok tells the
// scheduler that the FIFO still has room for eight more beats beyond every
// beat held or reserved. Per-port flags and overrun counters sit beside it.
`include "cec_defs.vh"

module cec_out_mon (
    input  wire                                  clk,
    input  wire                                  rst,
    input  wire                                  beat_valid,
    input  wire [               `CEC_BEAT_W-1:0] beat_data,
    input  wire                                  credit_take,
    input  wire                                  m_axis_tready,
    input  wire                                  overrun_valid,
    input  wire [               `CEC_PORT_W-1:0] overrun_port,
    input  wire                                  fb_sat_valid,
    input  wire [               `CEC_PORT_W-1:0] fb_sat_port,
    input  wire                                  adapt_sat_valid,
    input  wire [               `CEC_PORT_W-1:0] adapt_sat_port,
    input  wire                                  afe_sat_valid,
    input  wire [               `CEC_PORT_W-1:0] afe_sat_port,
    input  wire                                  farend_valid,
    input  wire [               `CEC_PORT_W-1:0] farend_port,
    input  wire                                  conv_valid,
    input  wire [               `CEC_PORT_W-1:0] conv_port,
    input  wire                                  loop_flag_valid,
    input  wire [               `CEC_PORT_W-1:0] loop_flag_port,
    input  wire                                  loop_flag_lock,
    input  wire                                  loop_flag_sat,
    input  wire                                  slot_valid,
    input  wire [               `CEC_DESC_W-1:0] slot_desc,
    input  wire                                  flag_clr_valid,
    input  wire [               `CEC_PORT_W-1:0] flag_clr_port,
    input  wire [               `CEC_FLAG_W-1:0] flag_clr_mask,
    input  wire                                  ovr_clr_valid,
    input  wire [               `CEC_PORT_W-1:0] ovr_clr_port,
    input  wire [               `CEC_PORT_W-1:0] mon_port,
    output wire                                  credit_ok,
    output wire                                  m_axis_tvalid,
    output wire [          `CEC_AXIS_DATA_W-1:0] m_axis_tdata,
    output wire [               `CEC_PORT_W-1:0] m_axis_tdest,
    output wire                                  m_axis_tlast,
    output wire [          `CEC_AXIS_USER_W-1:0] m_axis_tuser,
    output wire [`CEC_NUM_PORTS*`CEC_FLAG_W-1:0] port_flags,
    output wire [                          15:0] mon_overruns
);

  localparam NPORTS = `CEC_NUM_PORTS;
  localparam BEAT_W = `CEC_BEAT_W;
  localparam AW = `CEC_OUT_FIFO_AW;
  localparam DEPTH = `CEC_OUT_FIFO_DEPTH;
  localparam COUNT_W = 8;
  localparam [COUNT_W-1:0] ROOM_LIMIT = DEPTH - `CEC_SYMS;
  localparam [COUNT_W-1:0] BLOCK_BEATS = `CEC_SYMS;

  // Beat fields
  localparam SOFT_DEC_W = `CEC_SOFT_W + `CEC_DEC_W;
  localparam PORT_LSB = SOFT_DEC_W;
  localparam LAST_BIT = PORT_LSB + `CEC_PORT_W;
  localparam USER_LSB = LAST_BIT + 1;

  // RAM pointers
  reg [AW:0] wr_ptr_reg;
  reg [AW:0] rd_ptr_reg;
  wire ram_empty = (wr_ptr_reg == rd_ptr_reg);
  wire ram_full = (wr_ptr_reg[AW] != rd_ptr_reg[AW]) && (wr_ptr_reg[AW-1:0] == rd_ptr_reg[AW-1:0]);
  wire ram_write = beat_valid && !ram_full;

  // Output stage
  reg out0_valid_reg;
  reg out1_valid_reg;
  reg [BEAT_W-1:0] out0_reg;
  reg [BEAT_W-1:0] out1_reg;
  reg rd_pending_reg;
  wire [BEAT_W-1:0] ram_rd_data;

  wire pop = out0_valid_reg && m_axis_tready;
  wire stage0_valid = pop ? out1_valid_reg : out0_valid_reg;
  wire stage1_valid = out1_valid_reg && !pop;
  wire [1:0] stage_count = {1'b0, stage0_valid} + {1'b0, stage1_valid} + {1'b0, rd_pending_reg};

  // A read is started only when its data finds a free entry next cycle.
  wire ram_read = !ram_empty && (stage_count <= 2'd1);

  cec_ram_2p #(
      .WIDTH (BEAT_W),
      .DEPTH (DEPTH),
      .ADDR_W(AW)
  ) u_fifo (
      .clk    (clk),
      .wr_en  (ram_write),
      .wr_addr(wr_ptr_reg[AW-1:0]),
      .wr_data(beat_data),
      .wr_mask({BEAT_W{1'b1}}),
      .rd_en  (ram_read),
      .rd_addr(rd_ptr_reg[AW-1:0]),
      .rd_data(ram_rd_data)
  );

  always @(posedge clk) begin
    if (rst) begin
      wr_ptr_reg     <= {(AW + 1) {1'b0}};
      rd_ptr_reg     <= {(AW + 1) {1'b0}};
      rd_pending_reg <= 1'b0;
      out0_valid_reg <= 1'b0;
      out1_valid_reg <= 1'b0;
    end else begin
      if (ram_write) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      if (ram_read) begin
        rd_ptr_reg <= rd_ptr_reg + 1'b1;
      end
      rd_pending_reg <= ram_read;
      out0_valid_reg <= stage0_valid || rd_pending_reg;
      out1_valid_reg <= stage1_valid || (stage0_valid && rd_pending_reg);
    end
  end

  always @(posedge clk) begin
    if (pop) begin
      out0_reg <= out1_reg;
    end
    if (rd_pending_reg) begin
      if (!stage0_valid) begin
        out0_reg <= ram_rd_data;
      end else begin
        out1_reg <= ram_rd_data;
      end
    end
  end

  // Credits
  // A written beat moves from reserved to held, so held plus reserved beats
  // change only with credit_take and with a beat leaving on the stream, and
  // one counter of their sum is enough.
  reg [COUNT_W-1:0] used_reg;
  reg credit_ok_reg;

  wire [COUNT_W-1:0] used_next = used_reg + (credit_take ? BLOCK_BEATS : {COUNT_W{1'b0}}) -
      {{(COUNT_W - 1) {1'b0}}, pop};

  always @(posedge clk) begin
    if (rst) begin
      used_reg      <= {COUNT_W{1'b0}};
      credit_ok_reg <= 1'b0;
    end else begin
      used_reg      <= used_next;
      credit_ok_reg <= (used_next <= ROOM_LIMIT);
    end
  end

  // Sticky flags
  // A set and a clear of the same flag in one cycle leave it set, so no event
  // is lost.
  localparam FLAG_W = `CEC_FLAG_W;

  reg [NPORTS*FLAG_W-1:0] flag_reg;

  genvar p;
  generate
    for (p = 0; p < NPORTS; p = p + 1) begin : g_flags
      wire clr_hit = flag_clr_valid && (flag_clr_port == p);
      wire loop_hit = loop_flag_valid && (loop_flag_port == p);
      reg [FLAG_W-1:0] set_bits;

      always @(*) begin
        set_bits = {FLAG_W{1'b0}};
        set_bits[`CEC_FLAG_OVERRUN] = overrun_valid && (overrun_port == p);
        set_bits[`CEC_FLAG_SAT] = (fb_sat_valid && (fb_sat_port == p)) ||
            (adapt_sat_valid && (adapt_sat_port == p)) || (afe_sat_valid && (afe_sat_port == p)) ||
            (loop_hit && loop_flag_sat);
        set_bits[`CEC_FLAG_CLIP] = slot_valid && slot_desc[`CEC_DESC_CLIP] &&
            (slot_desc[`CEC_DESC_PORT] == p);
        set_bits[`CEC_FLAG_FAREND] = farend_valid && (farend_port == p);
        set_bits[`CEC_FLAG_CONV] = conv_valid && (conv_port == p);
        set_bits[`CEC_FLAG_LOCK] = loop_hit && loop_flag_lock;
      end

      always @(posedge clk) begin
        if (rst) begin
          flag_reg[FLAG_W*p+:FLAG_W] <= {FLAG_W{1'b0}};
        end else begin
          flag_reg[FLAG_W*p+:FLAG_W] <= (flag_reg[FLAG_W*p+:FLAG_W] &
              ~(clr_hit ? flag_clr_mask : {FLAG_W{1'b0}})) | set_bits;
        end
      end
    end
  endgenerate

  assign port_flags = flag_reg;

  // Only PORT and CLIP of the descriptor are used here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`CEC_DESC_W-1:0] desc_unused = slot_desc;
  /* verilator lint_on UNUSEDSIGNAL */

  // Overrun counters
  // A clear and an overrun in the same cycle leave a count of one.
  reg [15:0] overruns_reg[0:NPORTS-1];
  reg [15:0] mon_overruns_reg;

  generate
    for (p = 0; p < NPORTS; p = p + 1) begin : g_overruns
      wire count_hit = overrun_valid && (overrun_port == p);
      wire clr_hit = ovr_clr_valid && (ovr_clr_port == p);

      always @(posedge clk) begin
        if (rst) begin
          overruns_reg[p] <= 16'd0;
        end else if (clr_hit) begin
          overruns_reg[p] <= {15'd0, count_hit};
        end else if (count_hit && (overruns_reg[p] != 16'hffff)) begin
          overruns_reg[p] <= overruns_reg[p] + 16'd1;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      mon_overruns_reg <= 16'd0;
    end else if (mon_port < NPORTS) begin
      mon_overruns_reg <= overruns_reg[mon_port];
    end else begin
      mon_overruns_reg <= 16'd0;
    end
  end

  // Outputs
  assign credit_ok     = credit_ok_reg;
  assign m_axis_tvalid = out0_valid_reg;
  assign m_axis_tdata  = {{(`CEC_AXIS_DATA_W - SOFT_DEC_W) {1'b0}}, out0_reg[SOFT_DEC_W-1:0]};
  assign m_axis_tdest  = out0_reg[PORT_LSB+:`CEC_PORT_W];
  assign m_axis_tlast  = out0_reg[LAST_BIT];
  assign m_axis_tuser  = out0_reg[USER_LSB+:`CEC_AXIS_USER_W];
  assign mon_overruns  = mon_overruns_reg;

endmodule
