// Block power of eight values: one square a cycle, summed, shifted and clamped
//
// A load presents symbol 0 directly and the other seven from a shift register,
// so the eight squares enter the sum in cycles load + 2 to load + 9 and the
// clamped block value is registered for cycle load + 11. A tag given with the
// load comes back with the value.
`include "cec_defs.vh"

module cec_mon_power #(
    parameter WIDTH = 24,
    parameter TAG_W = 2
) (
    input  wire                        clk,
    input  wire                        rst,
    input  wire                        load,
    input  wire [ `CEC_SYMS*WIDTH-1:0] values,
    input  wire [           TAG_W-1:0] load_tag,
    output wire                        busy,
    output reg                         power_valid,
    output reg  [`CEC_MON_POWER_W-1:0] power,
    output wire [           TAG_W-1:0] power_tag
);

  localparam SYMS = `CEC_SYMS;
  localparam SQUARE_W = 2 * WIDTH - 1;
  localparam SUM_W = SQUARE_W + `CEC_SYM_W;
  localparam POWER_W = `CEC_MON_POWER_W;
  localparam SHIFT = `CEC_MON_POWER_SHIFT;
  localparam [`CEC_SYM_W-1:0] LEFT_AFTER_LOAD = {`CEC_SYM_W{1'b1}};

  // Symbol serializer
  reg [(SYMS-1)*WIDTH-1:0] pending_reg;
  reg [`CEC_SYM_W-1:0] left_reg;
  reg [TAG_W-1:0] load_tag_reg;
  reg [TAG_W-1:0] last_tag_reg;

  wire active = (left_reg != {`CEC_SYM_W{1'b0}});
  wire issue_last = (left_reg == 3'd1);
  wire [WIDTH-1:0] operand = load ? values[WIDTH-1:0] : pending_reg[WIDTH-1:0];

  always @(posedge clk) begin
    if (rst) begin
      left_reg <= {`CEC_SYM_W{1'b0}};
    end else if (load) begin
      left_reg <= LEFT_AFTER_LOAD;
    end else if (active) begin
      left_reg <= left_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      pending_reg  <= values[SYMS*WIDTH-1:WIDTH];
      load_tag_reg <= load_tag;
    end else if (active) begin
      pending_reg <= {{WIDTH{1'b0}}, pending_reg[(SYMS-1)*WIDTH-1:WIDTH]};
    end
    if (active && issue_last) begin
      last_tag_reg <= load_tag_reg;
    end
  end

  // Squares
  wire [SQUARE_W-1:0] square;

  cec_mon_square #(
      .WIDTH(WIDTH)
  ) u_square (
      .clk   (clk),
      .value (operand),
      .square(square)
  );

  reg [1:0] square_valid_reg;
  reg [1:0] square_first_reg;
  reg [1:0] square_last_reg;

  always @(posedge clk) begin
    if (rst) begin
      square_valid_reg <= 2'b00;
    end else begin
      square_valid_reg <= {square_valid_reg[0], load | active};
    end
    square_first_reg <= {square_first_reg[0], load};
    square_last_reg  <= {square_last_reg[0], active & issue_last};
  end

  // Sum of the block
  reg [SUM_W-1:0] sum_reg;
  reg sum_done_reg;

  always @(posedge clk) begin
    if (square_valid_reg[1]) begin
      sum_reg <= (square_first_reg[1] ? {SUM_W{1'b0}} : sum_reg) + {{`CEC_SYM_W{1'b0}}, square};
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      sum_done_reg <= 1'b0;
    end else begin
      sum_done_reg <= square_valid_reg[1] & square_last_reg[1];
    end
  end

  // Shift and clamp
  wire overflow = |sum_reg[SUM_W-1:SHIFT+POWER_W];

  always @(posedge clk) begin
    if (rst) begin
      power_valid <= 1'b0;
    end else begin
      power_valid <= sum_done_reg;
    end
  end

  always @(posedge clk) begin
    if (sum_done_reg) begin
      power <= overflow ? {POWER_W{1'b1}} : sum_reg[SHIFT+POWER_W-1:SHIFT];
    end
  end

  assign busy = active;
  assign power_tag = last_tag_reg;

endmodule
