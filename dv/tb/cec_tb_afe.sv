// Behavioral AFE on the TDM bus, driven from the plant of cec_tb_pkg
module cec_tb_afe (
    input  logic          clk,
    input  logic          rst,
    input  longint        cycle,
    output logic          s_tdm_frame,
    output logic          s_tdm_strobe,
    output logic   [15:0] s_tdm_rx,
    output logic   [ 5:0] s_tdm_tx,
    input  logic          m_cmd_valid,
    input  logic   [ 1:0] m_cmd_phase,
    input  logic   [ 1:0] m_cmd_gain
);

  import cec_tb_pkg::*;

  initial begin
    s_tdm_frame = 1'b0;
    s_tdm_strobe = 1'b0;
    s_tdm_rx = 16'h0;
    s_tdm_tx = 6'h0;
  end

  always @(posedge clk) begin
    bit frame;
    bit strobe;
    int rx;
    int tx;
    if (plant != null) begin
      plant.step(cycle, frame, strobe, rx, tx);
      s_tdm_frame <= frame;
      s_tdm_strobe <= strobe;
      s_tdm_rx <= 16'(rx);
      s_tdm_tx <= 6'(tx);

      // Command lines of the slot sampled at this edge, logged whenever they are not idle
      if (!rst && (m_cmd_valid || m_cmd_phase != 2'b00 || m_cmd_gain != 2'b00))
        plant.command(cycle, m_cmd_valid, int'(m_cmd_phase), int'(m_cmd_gain));
    end
  end

endmodule
