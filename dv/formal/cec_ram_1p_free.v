// Single-port RAM without storage, for proofs that never look at read data
module cec_ram_1p #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 512,
    parameter ADDR_W = 9
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    input  wire [ WIDTH-1:0] wmask,
    output reg  [ WIDTH-1:0] rdata
);

  // Read data is left free, with the wrapper's latency of one cycle
  wire [WIDTH-1:0] free_data;

  always @(posedge clk) begin
    if (en && !we) begin
      rdata <= free_data;
    end
  end

endmodule
