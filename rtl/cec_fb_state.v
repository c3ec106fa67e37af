// Per-port feedback state: decision groups, errors and marks of the last blocks

`include "cec_defs.vh"

module cec_fb_state (
    input  wire                             clk,
    input  wire                             rst,
    input  wire                             slot_valid,
    // Only the port and the per-block fields of the descriptor are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [          `CEC_DESC_W-1:0] slot_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                             fbw_valid,
    input  wire [          `CEC_PORT_W-1:0] fbw_port,
    input  wire [                      1:0] fbw_mod3,
    input  wire [ `CEC_SYMS*`CEC_DEC_W-1:0] fbw_dec,
    input  wire [`CEC_SYMS*`CEC_GERR_W-1:0] fbw_err,
    input  wire [                      2:0] fbw_marks,
    output reg                              fbs_valid,
    output reg                              fbs_phase,
    output reg  [           `CEC_FBS_W-1:0] fbs_data,
    output reg                              fbs_done_valid,
    output reg  [          `CEC_PORT_W-1:0] fbs_done_port
);

  localparam GROUP_W = `CEC_FBS_DEC_GROUP_W;

  wire                             hist_only = slot_desc[`CEC_DESC_HIST_ONLY];

  reg                              read_valid_reg;
  reg                              read_phase_reg;
  wire [           `CEC_FBS_W-1:0] ram_rdata;

  // Job write waiting for a free write port
  reg                              job_valid_reg;
  reg  [          `CEC_PORT_W-1:0] job_port_reg;
  reg  [                      1:0] job_mod3_reg;
  reg                              job_clip_reg;

  reg                              write_enable;
  reg  [          `CEC_PORT_W-1:0] write_port;
  reg  [                      1:0] write_mod3;
  reg  [              GROUP_W-1:0] write_dec;
  reg  [`CEC_SYMS*`CEC_GERR_W-1:0] write_err;
  reg  [                      2:0] write_marks;
  reg  [           `CEC_FBS_W-1:0] write_data;
  reg  [           `CEC_FBS_W-1:0] write_mask;

  // Read path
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

  // Job writes go straight to the RAM when the write port is free. One that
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
      write_err   = {`CEC_SYMS * `CEC_GERR_W{1'b0}};
      write_marks = {1'b0, job_clip_reg, 1'b1};
    end else begin
      write_port  = slot_desc[`CEC_DESC_PORT];
      write_mod3  = slot_desc[`CEC_DESC_MOD3];
      write_dec   = {GROUP_W{1'b0}};
      write_err   = {`CEC_SYMS * `CEC_GERR_W{1'b0}};
      write_marks = {1'b0, slot_desc[`CEC_DESC_CLIP], 1'b1};
    end
  end

  always @(*) begin
    write_data = {`CEC_FBS_W{1'b0}};
    write_mask = {`CEC_FBS_W{1'b0}};
    case (write_mod3)
      2'd0: begin
        write_data[0*GROUP_W+:GROUP_W] = write_dec;
        write_mask[0*GROUP_W+:GROUP_W] = {GROUP_W{1'b1}};
      end
      2'd1: begin
        write_data[1*GROUP_W+:GROUP_W] = write_dec;
        write_mask[1*GROUP_W+:GROUP_W] = {GROUP_W{1'b1}};
      end
      default: begin
        write_data[2*GROUP_W+:GROUP_W] = write_dec;
        write_mask[2*GROUP_W+:GROUP_W] = {GROUP_W{1'b1}};
      end
    endcase
    write_data[`CEC_FBS_ERR] = write_err;
    write_mask[`CEC_FBS_ERR] = {`CEC_SYMS * `CEC_GERR_W{1'b1}};
    write_data[`CEC_FBS_FAREND:`CEC_FBS_DROPPED] = write_marks;
    write_mask[`CEC_FBS_FAREND:`CEC_FBS_DROPPED] = 3'b111;
  end

  cec_ram_2p #(
      .WIDTH (`CEC_FBS_W),
      .DEPTH (`CEC_NUM_PORTS),
      .ADDR_W(`CEC_PORT_W)
  ) u_state_ram (
      .clk    (clk),
      .wr_en  (write_enable),
      .wr_addr(write_port),
      .wr_data(write_data),
      .wr_mask(write_mask),
      .rd_en  (slot_valid & ~hist_only),
      .rd_addr(slot_desc[`CEC_DESC_PORT]),
      .rd_data(ram_rdata)
  );

  // Write landed
  always @(posedge clk) begin
    if (rst) begin
      fbs_done_valid <= 1'b0;
    end else begin
      fbs_done_valid <= write_enable;
    end
  end

  always @(posedge clk) begin
    if (write_enable) begin
      fbs_done_port <= write_port;
    end
  end

endmodule
