// Per-port feedback state: decision groups, errors and marks of the last blocks
//
// One two-port RAM holds each port's last three decision groups, the errors of
// its last block and the block's marks. A slot reads its port's word, which
// leaves at t0 + 2 to the feedback unit and the adaptation, and block exits and
// history-only jobs write it back. Every RAM pin is driven from a flop of this
// unit, so the read address comes from the scheduler's request a cycle ahead of
// the slot, and writes pass through a register in the cycle of fbs_done_valid.

`include "cec_defs.vh"

module cec_fb_state (
    input  wire                             clk,
    input  wire                             rst,
    input  wire                             slot_valid,
    // Only the port and the per-block fields of the descriptor are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [          `CEC_DESC_W-1:0] slot_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                             slot_rd_valid,
    input  wire [          `CEC_PORT_W-1:0] slot_rd_port,
    input  wire                             fbw_valid,
    input  wire [          `CEC_PORT_W-1:0] fbw_port,
    input  wire [                      1:0] fbw_mod3,
    input  wire [ `CEC_SYMS*`CEC_DEC_W-1:0] fbw_dec,
    input  wire [`CEC_SYMS*`CEC_GERR_W-1:0] fbw_err,
    input  wire [                      2:0] fbw_marks,
    output reg                              fbs_valid,
    output reg                              fbs_phase,
    output reg  [           `CEC_FBS_W-1:0] fbs_data,
    output wire                             fbs_done_valid,
    output wire [          `CEC_PORT_W-1:0] fbs_done_port
);

  localparam GROUP_W = `CEC_FBS_DEC_GROUP_W;
  localparam ERR_W = `CEC_SYMS * `CEC_GERR_W;

  wire                   hist_only = slot_desc[`CEC_DESC_HIST_ONLY];

  reg                    read_request_reg;
  reg  [`CEC_PORT_W-1:0] read_port_reg;
  reg                    read_valid_reg;
  reg                    read_phase_reg;
  wire [ `CEC_FBS_W-1:0] ram_rdata;

  // Job write waiting for a free write port
  reg                    job_valid_reg;
  reg  [`CEC_PORT_W-1:0] job_port_reg;
  reg  [            1:0] job_mod3_reg;
  reg                    job_clip_reg;

  reg                    write_enable;
  reg  [`CEC_PORT_W-1:0] write_port;
  reg  [            1:0] write_mod3;
  reg  [    GROUP_W-1:0] write_dec;
  reg  [      ERR_W-1:0] write_err;
  reg  [            2:0] write_marks;

  reg                    write_valid_reg;
  reg  [`CEC_PORT_W-1:0] write_port_reg;
  reg  [            1:0] write_mod3_reg;
  reg  [    GROUP_W-1:0] write_dec_reg;
  reg  [      ERR_W-1:0] write_err_reg;
  reg  [            2:0] write_marks_reg;
  reg  [ `CEC_FBS_W-1:0] write_data;
  reg  [ `CEC_FBS_W-1:0] write_mask;

  // Read request
  // The scheduler asks in its decision cycle, before the re-check, so a read
  // may come without a slot. It changes nothing but the RAM output, which is
  // taken only for a slot.
  always @(posedge clk) begin
    if (rst) begin
      read_request_reg <= 1'b0;
    end else begin
      read_request_reg <= slot_rd_valid;
    end
  end

  always @(posedge clk) begin
    if (slot_rd_valid) begin
      read_port_reg <= slot_rd_port;
    end
  end

  // Read data
  always @(posedge clk) begin
    if (rst) begin
      read_valid_reg <= 1'b0;
      fbs_valid <= 1'b0;
    end else begin
      read_valid_reg <= slot_valid & ~hist_only;
      fbs_valid <= read_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (slot_valid) begin
      read_phase_reg <= slot_desc[`CEC_DESC_PHASE];
    end
    if (read_valid_reg) begin
      fbs_phase <= read_phase_reg;
      fbs_data  <= ram_rdata;
    end
  end

  // Job writes go to the write register when the write port is free. One that
  // meets a block exit, or the previous job, waits in the holding register.
  wire job_new = slot_valid & hist_only;
  wire job_hold_write = job_valid_reg & ~fbw_valid;
  wire job_direct = job_new & ~fbw_valid & ~job_valid_reg;

  always @(posedge clk) begin
    if (rst) begin
      job_valid_reg <= 1'b0;
    end else if (job_new && !job_direct) begin
      job_valid_reg <= 1'b1;
    end else if (job_hold_write) begin
      job_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (job_new && !job_direct) begin
      job_port_reg <= slot_desc[`CEC_DESC_PORT];
      job_mod3_reg <= slot_desc[`CEC_DESC_MOD3];
      job_clip_reg <= slot_desc[`CEC_DESC_CLIP];
    end
  end

  // Write select, block exits first
  always @(*) begin
    write_enable = fbw_valid | job_valid_reg | job_new;
    if (fbw_valid) begin
      write_port  = fbw_port;
      write_mod3  = fbw_mod3;
      write_dec   = fbw_dec;
      write_err   = fbw_err;
      write_marks = fbw_marks;
    end else if (job_valid_reg) begin
      write_port  = job_port_reg;
      write_mod3  = job_mod3_reg;
      write_dec   = {GROUP_W{1'b0}};
      write_err   = {ERR_W{1'b0}};
      write_marks = {1'b0, job_clip_reg, 1'b1};
    end else begin
      write_port  = slot_desc[`CEC_DESC_PORT];
      write_mod3  = slot_desc[`CEC_DESC_MOD3];
      write_dec   = {GROUP_W{1'b0}};
      write_err   = {ERR_W{1'b0}};
      write_marks = {1'b0, slot_desc[`CEC_DESC_CLIP], 1'b1};
    end
  end

  // Write register
  // The RAM is written one cycle after the select, in the cycle of
  // fbs_done_valid. A port's next slot reads no earlier than its cool-down end,
  // CEC_POST_LAT cycles later.
  always @(posedge clk) begin
    if (rst) begin
      write_valid_reg <= 1'b0;
    end else begin
      write_valid_reg <= write_enable;
    end
  end

  always @(posedge clk) begin
    if (write_enable) begin
      write_port_reg  <= write_port;
      write_mod3_reg  <= write_mod3;
      write_dec_reg   <= write_dec;
      write_err_reg   <= write_err;
      write_marks_reg <= write_marks;
    end
  end

  // The new decision group goes to every group position and the mask picks one.
  always @(*) begin
    write_mask = {`CEC_FBS_W{1'b0}};
    case (write_mod3_reg)
      2'd0: write_mask[0*GROUP_W+:GROUP_W] = {GROUP_W{1'b1}};
      2'd1: write_mask[1*GROUP_W+:GROUP_W] = {GROUP_W{1'b1}};
      default: write_mask[2*GROUP_W+:GROUP_W] = {GROUP_W{1'b1}};
    endcase
    write_mask[`CEC_FBS_ERR] = {ERR_W{1'b1}};
    write_mask[`CEC_FBS_FAREND:`CEC_FBS_DROPPED] = 3'b111;

    write_data[`CEC_FBS_DEC] = {3{write_dec_reg}};
    write_data[`CEC_FBS_ERR] = write_err_reg;
    write_data[`CEC_FBS_FAREND:`CEC_FBS_DROPPED] = write_marks_reg;
  end

  cec_ram_2p #(
      .WIDTH (`CEC_FBS_W),
      .DEPTH (`CEC_NUM_PORTS),
      .ADDR_W(`CEC_PORT_W)
  ) u_state_ram (
      .clk    (clk),
      .wr_en  (write_valid_reg),
      .wr_addr(write_port_reg),
      .wr_data(write_data),
      .wr_mask(write_mask),
      .rd_en  (read_request_reg),
      .rd_addr(read_port_reg),
      .rd_data(ram_rdata)
  );

  // Write made
  assign fbs_done_valid = write_valid_reg;
  assign fbs_done_port  = write_port_reg;

endmodule
