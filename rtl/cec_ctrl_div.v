// Bit-serial divider returning the quotient rounded up
module cec_ctrl_div #(
    parameter NUM_W = 24,
    parameter DEN_W = 16,
    parameter QUO_W = 17
) (
    input  wire             clk,
    input  wire             rst,
    input  wire             start,
    input  wire [NUM_W-1:0] numerator,
    input  wire [DEN_W-1:0] denominator,
    output reg              done,
    output reg  [QUO_W-1:0] quotient
);

  localparam COUNT_W = $clog2(NUM_W + 1);

  reg  [  NUM_W-1:0] num_reg;
  reg  [  DEN_W-1:0] den_reg;
  reg  [  DEN_W-1:0] rem_reg;
  reg  [  NUM_W-1:0] quo_reg;
  reg  [COUNT_W-1:0] count_reg;
  reg                finish_reg;

  wire [    DEN_W:0] trial = {rem_reg, num_reg[NUM_W-1]};
  wire               fits = trial >= {1'b0, den_reg};
  wire [  DEN_W-1:0] trial_left = trial[DEN_W-1:0] - den_reg;

  // Round up, then saturate a quotient too wide for the result
  wire [    NUM_W:0] rounded = {1'b0, quo_reg} + {{NUM_W{1'b0}}, (rem_reg != {DEN_W{1'b0}})};
  wire               too_wide = rounded[NUM_W:QUO_W] != {(NUM_W - QUO_W + 1) {1'b0}};

  always @(posedge clk) begin
    if (rst) begin
      num_reg    <= {NUM_W{1'b0}};
      den_reg    <= {DEN_W{1'b0}};
      rem_reg    <= {DEN_W{1'b0}};
      quo_reg    <= {NUM_W{1'b0}};
      count_reg  <= {COUNT_W{1'b0}};
      finish_reg <= 1'b0;
      done       <= 1'b0;
      quotient   <= {QUO_W{1'b0}};
    end else begin
      finish_reg <= 1'b0;
      done       <= finish_reg;

      if (start) begin
        num_reg   <= numerator;
        den_reg   <= denominator;
        rem_reg   <= {DEN_W{1'b0}};
        quo_reg   <= {NUM_W{1'b0}};
        count_reg <= NUM_W[COUNT_W-1:0];
      end else if (count_reg != {COUNT_W{1'b0}}) begin
        num_reg   <= {num_reg[NUM_W-2:0], 1'b0};
        rem_reg   <= fits ? trial_left : trial[DEN_W-1:0];
        quo_reg   <= {quo_reg[NUM_W-2:0], fits};
        count_reg <= count_reg - 1'b1;
        if (count_reg == {{(COUNT_W - 1) {1'b0}}, 1'b1}) begin
          finish_reg <= 1'b1;
        end
      end

      if (finish_reg) begin
        quotient <= too_wide ? {QUO_W{1'b1}} : rounded[QUO_W-1:0];
      end
    end
  end

endmodule
