// Exit line of the adaptation unit. The write-back fields of each lane pass
// run beside the gradient sums and word updates, and a row whose last pass
// came early waits in one or two line registers, so every write-back leaves
// exactly WB_DELAY cycles after its read.

`include "cec_defs.vh"

module cec_adapt_exit (
    input  wire                                  clk,
    input  wire                                  rst,
    input  wire                                  pass_last,
    input  wire [                           1:0] pass_extra,
    input  wire [          `CEC_POOL_ADDR_W-1:0] pass_addr,
    input  wire [            `CEC_ROW_WORDS-1:0] pass_write,
    input  wire [               `CEC_PORT_W-1:0] pass_port,
    input  wire [`CEC_ROW_WORDS*`CEC_COEF_W-1:0] new_words,
    input  wire [            `CEC_ROW_WORDS-1:0] new_clamped,
    output wire                                  wb_valid,
    output wire [          `CEC_POOL_ADDR_W-1:0] wb_addr,
    output wire [`CEC_ROW_WORDS*`CEC_COEF_W-1:0] wb_words,
    output wire [            `CEC_ROW_WORDS-1:0] wb_mask,
    output wire                                  sat_valid,
    output wire [               `CEC_PORT_W-1:0] sat_port
);

  localparam WORDS = `CEC_ROW_WORDS;
  localparam COEF_W = `CEC_COEF_W;
  localparam ADDR_W = `CEC_POOL_ADDR_W;
  localparam PORT_W = `CEC_PORT_W;

  // Pipeline registers from the lane inputs (stage 1) to the last update stage
  localparam LAST_STAGE = 7;

  // Exit line delays, in cycles, by how late the row's last lane pass was.
  // They must match those of cec_adapt_source.
  localparam [1:0] EXTRA_SINGLE = 2'd2;
  localparam [1:0] EXTRA_PAIR_FIRST = 2'd1;
  localparam [1:0] EXTRA_PAIR_SECOND = 2'd0;

  // Write-back fields
  reg [LAST_STAGE:1] done_pipe_reg;
  reg [1:0] extra_pipe_reg[1:LAST_STAGE];
  reg [ADDR_W-1:0] addr_pipe_reg[1:LAST_STAGE];
  reg [WORDS-1:0] write_pipe_reg[1:LAST_STAGE];
  reg [PORT_W-1:0] port_pipe_reg[1:LAST_STAGE];

  integer n;

  always @(posedge clk) begin
    if (rst) begin
      done_pipe_reg <= {LAST_STAGE{1'b0}};
    end else begin
      done_pipe_reg <= {done_pipe_reg[LAST_STAGE-1:1], pass_last};
    end
  end

  always @(posedge clk) begin
    extra_pipe_reg[1] <= pass_extra;
    addr_pipe_reg[1]  <= pass_addr;
    write_pipe_reg[1] <= pass_write;
    port_pipe_reg[1]  <= pass_port;
    for (n = 2; n <= LAST_STAGE; n = n + 1) begin
      extra_pipe_reg[n] <= extra_pipe_reg[n-1];
      addr_pipe_reg[n]  <= addr_pipe_reg[n-1];
      write_pipe_reg[n] <= write_pipe_reg[n-1];
      port_pipe_reg[n]  <= port_pipe_reg[n-1];
    end
  end

  // Exit line
  wire exit_load = done_pipe_reg[LAST_STAGE];
  wire [1:0] exit_extra = extra_pipe_reg[LAST_STAGE];
  wire [WORDS-1:0] exit_write = write_pipe_reg[LAST_STAGE];
  wire exit_sat = |(new_clamped & exit_write);
  wire load_wb = exit_load && (exit_extra == EXTRA_PAIR_SECOND);
  wire load_line1 = exit_load && (exit_extra == EXTRA_PAIR_FIRST);
  wire load_line2 = exit_load && (exit_extra == EXTRA_SINGLE);

  reg line2_valid_reg;
  reg [ADDR_W-1:0] line2_addr_reg;
  reg [WORDS*COEF_W-1:0] line2_words_reg;
  reg [WORDS-1:0] line2_mask_reg;
  reg line2_sat_reg;
  reg [PORT_W-1:0] line2_port_reg;

  reg line1_valid_reg;
  reg [ADDR_W-1:0] line1_addr_reg;
  reg [WORDS*COEF_W-1:0] line1_words_reg;
  reg [WORDS-1:0] line1_mask_reg;
  reg line1_sat_reg;
  reg [PORT_W-1:0] line1_port_reg;

  reg wb_valid_reg;
  reg [ADDR_W-1:0] wb_addr_reg;
  reg [WORDS*COEF_W-1:0] wb_words_reg;
  reg [WORDS-1:0] wb_mask_reg;
  reg wb_sat_reg;
  reg [PORT_W-1:0] wb_port_reg;

  always @(posedge clk) begin
    if (rst) begin
      line2_valid_reg <= 1'b0;
      line1_valid_reg <= 1'b0;
      wb_valid_reg <= 1'b0;
    end else begin
      line2_valid_reg <= load_line2;
      line1_valid_reg <= load_line1 || line2_valid_reg;
      wb_valid_reg <= load_wb || line1_valid_reg;
    end
  end

  always @(posedge clk) begin
    line2_addr_reg  <= addr_pipe_reg[LAST_STAGE];
    line2_words_reg <= new_words;
    line2_mask_reg  <= exit_write;
    line2_sat_reg   <= exit_sat;
    line2_port_reg  <= port_pipe_reg[LAST_STAGE];

    if (load_line1) begin
      line1_addr_reg  <= addr_pipe_reg[LAST_STAGE];
      line1_words_reg <= new_words;
      line1_mask_reg  <= exit_write;
      line1_sat_reg   <= exit_sat;
      line1_port_reg  <= port_pipe_reg[LAST_STAGE];
    end else begin
      line1_addr_reg  <= line2_addr_reg;
      line1_words_reg <= line2_words_reg;
      line1_mask_reg  <= line2_mask_reg;
      line1_sat_reg   <= line2_sat_reg;
      line1_port_reg  <= line2_port_reg;
    end

    if (load_wb) begin
      wb_addr_reg  <= addr_pipe_reg[LAST_STAGE];
      wb_words_reg <= new_words;
      wb_mask_reg  <= exit_write;
      wb_sat_reg   <= exit_sat;
      wb_port_reg  <= port_pipe_reg[LAST_STAGE];
    end else begin
      wb_addr_reg  <= line1_addr_reg;
      wb_words_reg <= line1_words_reg;
      wb_mask_reg  <= line1_mask_reg;
      wb_sat_reg   <= line1_sat_reg;
      wb_port_reg  <= line1_port_reg;
    end
  end

  assign wb_valid  = wb_valid_reg;
  assign wb_addr   = wb_addr_reg;
  assign wb_words  = wb_words_reg;
  assign wb_mask   = wb_valid_reg ? wb_mask_reg : {WORDS{1'b0}};
  assign sat_valid = wb_valid_reg && wb_sat_reg;
  assign sat_port  = wb_port_reg;

endmodule
