// Two-port RAM held in named registers, so that a proof can state its contents
module cec_ram_2p #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 512,
    parameter ADDR_W = 9
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire [ WIDTH-1:0] wr_mask,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output reg  [ WIDTH-1:0] rd_data
);

  localparam SLOTS = 1 << ADDR_W;

  wire [SLOTS*WIDTH-1:0] words;

  genvar i;
  generate
    for (i = 0; i < DEPTH; i = i + 1) begin : g_word
      reg [WIDTH-1:0] value;
      always @(posedge clk) begin
        if (wr_en && wr_addr == i) begin
          value <= (value & ~wr_mask) | (wr_data & wr_mask);
        end
      end
      assign words[i*WIDTH+:WIDTH] = value;
    end
    for (i = DEPTH; i < SLOTS; i = i + 1) begin : g_none
      assign words[i*WIDTH+:WIDTH] = {WIDTH{1'b0}};
    end
  endgenerate

  always @(posedge clk) begin
    if (rd_en) begin
      rd_data <= words[rd_addr*WIDTH+:WIDTH];
    end
  end

endmodule
