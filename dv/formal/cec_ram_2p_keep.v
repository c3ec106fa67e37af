// Two-port RAM that keeps one word, at an address chosen freely and then held, for
// proofs that follow a single entry. Reads of any other address return free data.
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

  reg  [ADDR_W-1:0] keep_addr;
  reg  [ WIDTH-1:0] keep_word;
  wire [ WIDTH-1:0] free_data;

  always @(posedge clk) begin
    keep_addr <= keep_addr;
    if (wr_en && wr_addr == keep_addr) begin
      keep_word <= (keep_word & ~wr_mask) | (wr_data & wr_mask);
    end
  end

  always @(posedge clk) begin
    if (rd_en) begin
      rd_data <= (rd_addr == keep_addr) ? keep_word : free_data;
    end
  end

endmodule
