// Monitor work of one feedback phase. Every slot of the phase leaves a context
// (its descriptor fields and the port's monitor state) in a small queue. The
// block's z bundle updates the training averages of its context and decides
// the far-end mark, and the block's exit squares its errors, updates the MSE
// and the convergence count and hands the whole state back for the port's one
// block-end write. Within a phase, slots, z bundles and exits keep their order.
`include "cec_defs.vh"

module cec_mon_phase #(
    parameter PHASE = 0
) (
    input  wire                             clk,
    input  wire                             rst,
    input  wire                             push_valid,
    input  wire [          `CEC_PORT_W-1:0] push_port,
    input  wire                             push_train,
    input  wire                             push_data,
    input  wire                             push_clip,
    input  wire [        `CEC_MONREG_W-1:0] push_mon,
    input  wire [        `CEC_MON_ST_W-1:0] push_state,
    input  wire [    `CEC_MON_THRESH_W-1:0] push_thresh,
    input  wire                             z_valid,
    input  wire                             z_phase,
    input  wire [   `CEC_SYMS*`CEC_Z_W-1:0] z_values,
    input  wire [   `CEC_SYMS*`CEC_Z_W-1:0] z_est,
    input  wire                             fbw_valid,
    input  wire [          `CEC_PORT_W-1:0] fbw_port,
    input  wire [`CEC_SYMS*`CEC_GERR_W-1:0] fbw_err,
    output reg                              fe_valid,
    output reg                              fe_mark,
    output reg  [          `CEC_PORT_W-1:0] fe_port,
    output wire                             exit_match,
    output reg                              wr_valid,
    output reg  [          `CEC_PORT_W-1:0] wr_port,
    output reg  [        `CEC_MON_ST_W-1:0] wr_state,
    output reg                              conv_valid
);

  localparam PORT_W = `CEC_PORT_W;
  localparam DEPTH = `CEC_MON_CTX_DEPTH;
  localparam AW = `CEC_MON_CTX_AW;
  localparam MON_W = `CEC_MONREG_W;
  localparam ST_W = `CEC_MON_ST_W;
  localparam THRESH_W = `CEC_MON_THRESH_W;
  localparam POWER_W = `CEC_MON_POWER_W;
  localparam AVG_W = `CEC_MON_AVG_W;
  localparam FRAC = `CEC_MON_AVG_FRAC;
  localparam DIFF_W = AVG_W + 1;
  localparam COUNT_W = `CEC_MON_COUNT_W;
  localparam CONV_W = `CEC_MON_CONV_W;
  localparam [CONV_W-1:0] CONV_MAX = {CONV_W{1'b1}};

  // Context queue
  reg [PORT_W-1:0] ctx_port[0:DEPTH-1];
  reg [DEPTH-1:0] ctx_train;
  reg [DEPTH-1:0] ctx_data;
  reg [DEPTH-1:0] ctx_clip;
  reg [MON_W-1:0] ctx_mon[0:DEPTH-1];
  reg [ST_W-1:0] ctx_state[0:DEPTH-1];
  reg [THRESH_W-1:0] ctx_thresh[0:DEPTH-1];
  reg [DEPTH-1:0] ctx_ready_reg;

  reg [AW:0] push_ptr_reg;
  reg [AW:0] z_ptr_reg;
  reg [AW:0] exit_ptr_reg;

  wire [AW-1:0] push_index = push_ptr_reg[AW-1:0];
  wire [AW-1:0] z_index = z_ptr_reg[AW-1:0];
  wire [AW-1:0] head = exit_ptr_reg[AW-1:0];
  wire queue_empty = (push_ptr_reg == exit_ptr_reg);

  wire z_here = z_valid & (z_phase == PHASE);
  assign exit_match = fbw_valid & ~queue_empty & ctx_ready_reg[head] & (ctx_port[head] == fbw_port);

  always @(posedge clk) begin
    if (rst) begin
      push_ptr_reg <= {(AW + 1) {1'b0}};
      z_ptr_reg    <= {(AW + 1) {1'b0}};
      exit_ptr_reg <= {(AW + 1) {1'b0}};
    end else begin
      if (push_valid) begin
        push_ptr_reg <= push_ptr_reg + 1'b1;
      end
      if (z_here) begin
        z_ptr_reg <= z_ptr_reg + 1'b1;
      end
      if (exit_match) begin
        exit_ptr_reg <= exit_ptr_reg + 1'b1;
      end
    end
  end

  // Block powers
  wire residual_valid;
  wire [POWER_W-1:0] residual_power;
  wire [AW-1:0] residual_tag;
  wire estimate_valid;
  wire [POWER_W-1:0] estimate_power;
  wire [AW-1:0] estimate_tag;
  wire residual_busy;
  wire estimate_busy;

  cec_mon_power #(
      .WIDTH(`CEC_Z_W),
      .TAG_W(AW)
  ) u_residual (
      .clk        (clk),
      .rst        (rst),
      .load       (z_here),
      .values     (z_values),
      .load_tag   (z_index),
      .busy       (residual_busy),
      .power_valid(residual_valid),
      .power      (residual_power),
      .power_tag  (residual_tag)
  );

  cec_mon_power #(
      .WIDTH(`CEC_Z_W),
      .TAG_W(AW)
  ) u_estimate (
      .clk        (clk),
      .rst        (rst),
      .load       (z_here),
      .values     (z_est),
      .load_tag   (z_index),
      .busy       (estimate_busy),
      .power_valid(estimate_valid),
      .power      (estimate_power),
      .power_tag  (estimate_tag)
  );

  // Far-end decision and training differences
  wire [AW-1:0] decide_tag = residual_tag;
  wire [AVG_W-1:0] decide_residual = ctx_state[decide_tag][`CEC_MON_ST_RES];
  wire [AVG_W-1:0] decide_estimate = ctx_state[decide_tag][`CEC_MON_ST_EST];
  wire [COUNT_W-1:0] decide_count = ctx_state[decide_tag][`CEC_MON_ST_COUNT];
  wire [3:0] decide_ratio = ctx_mon[decide_tag][`CEC_MONREG_FE_RATIO];
  wire decide_trainable = ctx_train[decide_tag] & ~ctx_clip[decide_tag];
  wire armed = decide_trainable && (decide_ratio != 4'd0) && (decide_count == `CEC_MON_FE_MIN);
  wire above = {{(THRESH_W - POWER_W) {1'b0}}, residual_power} > ctx_thresh[decide_tag];
  wire mark = armed & above;

  reg train_valid_reg;
  reg train_apply_reg;
  reg train_seed_reg;
  reg [AW-1:0] train_tag_reg;
  reg [3:0] train_shift_reg;
  reg [POWER_W-1:0] train_residual_reg;
  reg [POWER_W-1:0] train_estimate_reg;
  reg [DIFF_W-1:0] residual_diff_reg;
  reg [DIFF_W-1:0] estimate_diff_reg;

  always @(posedge clk) begin
    if (rst) begin
      fe_valid <= 1'b0;
      train_valid_reg <= 1'b0;
    end else begin
      fe_valid <= residual_valid;
      train_valid_reg <= residual_valid;
    end
  end

  always @(posedge clk) begin
    if (residual_valid) begin
      fe_mark <= mark;
      fe_port <= ctx_port[decide_tag];
      train_apply_reg <= decide_trainable & ~mark;
      train_seed_reg <= (decide_count == {COUNT_W{1'b0}});
      train_tag_reg <= decide_tag;
      train_shift_reg <= ctx_mon[decide_tag][`CEC_MONREG_RES_AVG];
      train_residual_reg <= residual_power;
      train_estimate_reg <= estimate_power;
      residual_diff_reg <= average_diff(residual_power, decide_residual);
      estimate_diff_reg <= average_diff(estimate_power, decide_estimate);
    end
  end

  // Training averages, written back into the context
  wire [AVG_W-1:0] train_residual = ctx_state[train_tag_reg][`CEC_MON_ST_RES];
  wire [AVG_W-1:0] train_estimate = ctx_state[train_tag_reg][`CEC_MON_ST_EST];
  wire [COUNT_W-1:0] train_count = ctx_state[train_tag_reg][`CEC_MON_ST_COUNT];

  wire [AVG_W-1:0] residual_next = average_next(
      train_seed_reg, train_residual_reg, train_residual, residual_diff_reg, train_shift_reg
  );
  wire [AVG_W-1:0] estimate_next = average_next(
      train_seed_reg, train_estimate_reg, train_estimate, estimate_diff_reg, train_shift_reg
  );
  wire [COUNT_W-1:0] count_next = (train_count == `CEC_MON_FE_MIN) ? train_count : train_count + 1'b1;

  always @(posedge clk) begin
    if (push_valid) begin
      ctx_port[push_index]   <= push_port;
      ctx_train[push_index]  <= push_train;
      ctx_data[push_index]   <= push_data;
      ctx_clip[push_index]   <= push_clip;
      ctx_mon[push_index]    <= push_mon;
      ctx_state[push_index]  <= push_state;
      ctx_thresh[push_index] <= push_thresh;
    end
    if (train_valid_reg && train_apply_reg) begin
      ctx_state[train_tag_reg][`CEC_MON_ST_RES]   <= residual_next;
      ctx_state[train_tag_reg][`CEC_MON_ST_EST]   <= estimate_next;
      ctx_state[train_tag_reg][`CEC_MON_ST_COUNT] <= count_next;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      ctx_ready_reg <= {DEPTH{1'b0}};
    end else begin
      if (push_valid) begin
        ctx_ready_reg[push_index] <= 1'b0;
      end
      if (train_valid_reg) begin
        ctx_ready_reg[train_tag_reg] <= 1'b1;
      end
    end
  end

  // Exit context
  reg [PORT_W-1:0] exit_port_reg;
  reg exit_apply_reg;
  reg [3:0] exit_shift_reg;
  reg [4:0] exit_conv_exp_reg;
  reg [CONV_W-1:0] exit_conv_blocks_reg;
  reg [ST_W-1:0] exit_state_reg;

  always @(posedge clk) begin
    if (exit_match) begin
      exit_port_reg <= ctx_port[head];
      exit_apply_reg <= ctx_data[head] & ~ctx_clip[head];
      exit_shift_reg <= ctx_mon[head][`CEC_MONREG_MSE_AVG];
      exit_conv_exp_reg <= ctx_mon[head][`CEC_MONREG_CONV_EXP];
      exit_conv_blocks_reg <= ctx_mon[head][`CEC_MONREG_CONV_BLOCKS];
      exit_state_reg <= ctx_state[head];
    end
  end

  // Error power
  wire error_valid;
  wire [POWER_W-1:0] error_power;
  wire error_busy;
  // The exit context is unique, so the error power needs no tag.
  /* verilator lint_off UNUSEDSIGNAL */
  wire error_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  cec_mon_power #(
      .WIDTH(`CEC_GERR_W),
      .TAG_W(1)
  ) u_error (
      .clk        (clk),
      .rst        (rst),
      .load       (exit_match),
      .values     (fbw_err),
      .load_tag   (1'b0),
      .busy       (error_busy),
      .power_valid(error_valid),
      .power      (error_power),
      .power_tag  (error_tag)
  );

  // MSE average
  reg mse_diff_valid_reg;
  reg [POWER_W-1:0] mse_power_reg;
  reg [DIFF_W-1:0] mse_diff_reg;
  reg mse_valid_reg;
  reg [AVG_W-1:0] mse_next_reg;

  always @(posedge clk) begin
    if (rst) begin
      mse_diff_valid_reg <= 1'b0;
      mse_valid_reg <= 1'b0;
    end else begin
      mse_diff_valid_reg <= error_valid;
      mse_valid_reg <= mse_diff_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (error_valid) begin
      mse_power_reg <= error_power;
      mse_diff_reg  <= average_diff(error_power, exit_state_reg[`CEC_MON_ST_MSE]);
    end
    if (mse_diff_valid_reg) begin
      mse_next_reg <= average_next(
          ~exit_state_reg[`CEC_MON_ST_SEEDED],
          mse_power_reg,
          exit_state_reg[`CEC_MON_ST_MSE],
          mse_diff_reg,
          exit_shift_reg
      );
    end
  end

  // Convergence count and the block-end state
  wire [POWER_W-1:0] mse_integer = mse_next_reg[AVG_W-1:FRAC];
  wire [POWER_W-1:0] conv_threshold = {{(POWER_W - 1) {1'b0}}, 1'b1} << exit_conv_exp_reg;
  wire below = (mse_integer < conv_threshold);
  wire [CONV_W-1:0] conv_count = exit_state_reg[`CEC_MON_ST_CONV];
  wire [CONV_W-1:0] conv_count_next = !below ? {CONV_W{1'b0}} :
      (conv_count == CONV_MAX) ? conv_count : conv_count + 1'b1;
  wire conv_reached = below && ({1'b0, conv_count} + 1'b1 == {1'b0, exit_conv_blocks_reg});

  reg [ST_W-1:0] exit_state_next;

  always @(*) begin
    exit_state_next = exit_state_reg;
    if (exit_apply_reg) begin
      exit_state_next[`CEC_MON_ST_MSE]    = mse_next_reg;
      exit_state_next[`CEC_MON_ST_SEEDED] = 1'b1;
      exit_state_next[`CEC_MON_ST_BELOW]  = below;
      exit_state_next[`CEC_MON_ST_CONV]   = conv_count_next;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      wr_valid   <= 1'b0;
      conv_valid <= 1'b0;
    end else begin
      wr_valid   <= mse_valid_reg;
      conv_valid <= mse_valid_reg & exit_apply_reg & conv_reached;
    end
  end

  always @(posedge clk) begin
    if (mse_valid_reg) begin
      wr_port  <= exit_port_reg;
      wr_state <= exit_state_next;
    end
  end

  // (B << 16) - A in 49 signed bits
  function automatic [DIFF_W-1:0] average_diff;
    input [POWER_W-1:0] value;
    input [AVG_W-1:0] average;
    begin
      average_diff = {1'b0, value, {FRAC{1'b0}}} - {1'b0, average};
    end
  endfunction

  // A + ((B << 16) - A) >>> k, or B << 16 on the first block. The result
  // lies between A and B << 16, so the sum is taken without the sign bit.
  function automatic [AVG_W-1:0] average_next;
    input seed;
    input [POWER_W-1:0] value;
    input [AVG_W-1:0] average;
    input [DIFF_W-1:0] diff;
    input [3:0] shift;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [DIFF_W-1:0] step;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      step = $signed(diff) >>> shift;
      average_next = seed ? {value, {FRAC{1'b0}}} : average + step[AVG_W-1:0];
    end
  endfunction

  // The estimate runs in step with the residual, and only the bound checker
  // reads the busy flags.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [AW+3:0] power_status_unused = {
    estimate_tag, estimate_valid, residual_busy, estimate_busy, error_busy
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
