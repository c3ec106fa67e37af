// AXI4-Stream sink with seeded random backpressure
module cec_tb_axis_sink (
    input  logic clk,
    output logic m_axis_tready
);

  import cec_tb_pkg::*;

  int unsigned rng = 1;

  initial m_axis_tready = 1'b0;

  always @(posedge clk) begin
    rng = xorshift((rng == 1) ? seed_mix(sink_seed, 7) : rng);
    m_axis_tready <= !sink_stall && (int'(rng % 100) < sink_ready_percent);
  end

endmodule
