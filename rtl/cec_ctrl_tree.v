// Pipelined maximum or minimum over the valid entries
module cec_ctrl_tree #(
    parameter WIDTH    = 16,
    parameter COUNT    = 96,
    parameter TAKE_MIN = 0
) (
    input  wire                   clk,
    input  wire                   rst,
    input  wire [COUNT*WIDTH-1:0] values,
    input  wire [      COUNT-1:0] valid,
    output wire [      WIDTH-1:0] result
);

  localparam LEVELS = $clog2(COUNT);
  localparam SIZE = 1 << LEVELS;
  localparam [WIDTH-1:0] NEUTRAL = TAKE_MIN ? {WIDTH{1'b1}} : {WIDTH{1'b0}};

  // Heap order, node n has children 2n+1 and 2n+2 and the leaves start at
  // SIZE-1. Invalid and padding leaves take the neutral value, and a register
  // follows every second level, so the result trails by (LEVELS + 1) / 2 cycles.
  wire [(2*SIZE-1)*WIDTH-1:0] node;

  function integer node_depth;
    input integer index;
    integer depth;
    integer walk;
    begin
      depth = 0;
      walk  = index + 1;
      while (walk > 1) begin
        walk  = walk / 2;
        depth = depth + 1;
      end
      node_depth = depth;
    end
  endfunction

  genvar n;
  generate
    for (n = 0; n < SIZE; n = n + 1) begin : g_leaf
      if (n < COUNT) begin : g_used
        assign node[(SIZE-1+n)*WIDTH+:WIDTH] = valid[n] ? values[n*WIDTH+:WIDTH] : NEUTRAL;
      end else begin : g_pad
        assign node[(SIZE-1+n)*WIDTH+:WIDTH] = NEUTRAL;
      end
    end

    for (n = 0; n < SIZE - 1; n = n + 1) begin : g_node
      wire [WIDTH-1:0] left = node[(2*n+1)*WIDTH+:WIDTH];
      wire [WIDTH-1:0] right = node[(2*n+2)*WIDTH+:WIDTH];
      wire left_wins = TAKE_MIN ? (left <= right) : (left >= right);
      wire [WIDTH-1:0] pick = left_wins ? left : right;

      if ((LEVELS - node_depth(n)) % 2 == 0 || n == 0) begin : g_stage
        reg [WIDTH-1:0] pick_reg;
        always @(posedge clk) begin
          if (rst) begin
            pick_reg <= NEUTRAL;
          end else begin
            pick_reg <= pick;
          end
        end
        assign node[n*WIDTH+:WIDTH] = pick_reg;
      end else begin : g_comb
        assign node[n*WIDTH+:WIDTH] = pick;
      end
    end
  endgenerate

  assign result = node[WIDTH-1:0];

endmodule
