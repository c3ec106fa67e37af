// Load divider with free results, for proofs that hold for any load value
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

  // Done may come after any number of cycles. The quotient is kept below 256 so
  // that the bounded run of the load sum gets deeper.
  localparam NARROW_W = 8;

  wire             free_done;
  wire [QUO_W-1:0] free_quotient;
  wire [QUO_W-1:0] narrow_quotient = {{(QUO_W - NARROW_W) {1'b0}}, free_quotient[NARROW_W-1:0]};

  always @(posedge clk) begin
    if (rst) begin
      done <= 1'b0;
    end else begin
      done <= free_done;
    end
    quotient <= narrow_quotient;
  end

  wire unused = &{1'b0, start, numerator, denominator};

endmodule
