// Simulation model of the SG13G2 two-port SRAM macros
//
// Each port reads, writes and writes through like the single-port macro. The
// macro has no conflict handling, so a port that reads the word the other
// port writes in the same cycle gets X, and two writes to one word leave X.
// In Verilator, which has no X, the word is one random value per run.
// Both ports are modelled on port A's clock, and a B clock edge without an A
// clock edge is an error.
module cec_sram_2p_model #(
    parameter DATA_W = 32,
    parameter ADDR_W = 9
) (
    input  wire              a_clk,
    input  wire              a_men,
    input  wire              a_wen,
    input  wire              a_ren,
    input  wire [ADDR_W-1:0] a_addr,
    input  wire [DATA_W-1:0] a_din,
    input  wire [DATA_W-1:0] a_bm,
    input  wire              a_dly,
    input  wire              a_bist_en,
    output wire [DATA_W-1:0] a_dout,
    input  wire              b_clk,
    input  wire              b_men,
    input  wire              b_wen,
    input  wire              b_ren,
    input  wire [ADDR_W-1:0] b_addr,
    input  wire [DATA_W-1:0] b_din,
    input  wire [DATA_W-1:0] b_bm,
    input  wire              b_dly,
    input  wire              b_bist_en,
    output wire [DATA_W-1:0] b_dout
);

  localparam DEPTH = 1 << ADDR_W;

  reg [DATA_W-1:0] mem[0:DEPTH-1];
  reg [DATA_W-1:0] a_dout_reg;
  reg [DATA_W-1:0] b_dout_reg;

  assign a_dout = a_dout_reg;
  assign b_dout = b_dout_reg;

  // Collisions
  wire              a_write = a_men && a_wen;
  wire              b_write = b_men && b_wen;
  wire              a_read = a_men && a_ren;
  wire              b_read = b_men && b_ren;
  wire              same_word = a_addr == b_addr;
  wire              a_hit = b_write && (a_write || a_read) && same_word;
  wire              b_hit = a_write && (b_write || b_read) && same_word;

  wire [DATA_W-1:0] a_merged = (mem[a_addr] & ~a_bm) | (a_din & a_bm);
  wire [DATA_W-1:0] b_merged = (mem[b_addr] & ~b_bm) | (b_din & b_bm);
  wire [DATA_W-1:0] unknown = {DATA_W{1'bx}};

  always @(posedge a_clk) begin
    if (a_bist_en !== 1'b0 || a_dly !== 1'b1 || b_bist_en !== 1'b0 || b_dly !== 1'b1) begin
      $error("%m: BIST enables must be 0 and DLY 1");
    end

    // Port A
    if (a_write) begin
      mem[a_addr] <= a_hit ? unknown : a_merged;
    end
    if (a_read) begin
      a_dout_reg <= a_hit ? unknown : a_write ? a_merged : mem[a_addr];
    end

    // Port B
    if (b_write) begin
      mem[b_addr] <= b_hit ? unknown : b_merged;
    end
    if (b_read) begin
      b_dout_reg <= b_hit ? unknown : b_write ? b_merged : mem[b_addr];
    end
  end

  always @(posedge b_clk) begin
    if (a_clk !== 1'b1) begin
      $error("%m: port B clocked apart from port A");
    end
  end

  // Collision report under +ram_collisions. The count of A clock edges is the
  // testbench's cycle number.
  reg     report_collisions;
  integer cycle;

  initial begin
    report_collisions = $test$plusargs("ram_collisions");
    cycle = 0;
  end

  always @(posedge a_clk) begin
    cycle <= cycle + 1;
    if (report_collisions && a_read && a_hit) begin
      $display("[%0d] %m: port A reads word %0d as port B writes it", cycle, a_addr);
    end
    if (report_collisions && b_read && b_hit) begin
      $display("[%0d] %m: port B reads word %0d as port A writes it", cycle, b_addr);
    end
  end

endmodule
