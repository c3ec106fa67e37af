// Stream handshake, FIFO room, credits and beat order of the output unit
`include "cec_defs.vh"

module cec_out_mon_chk (
    input logic                        clk,
    input logic                        rst,
    input logic                        beat_valid,
    input logic [     `CEC_BEAT_W-1:0] beat_data,
    input logic                        credit_take,
    input logic                        credit_ok,
    input logic                        m_axis_tvalid,
    input logic                        m_axis_tready,
    input logic [`CEC_AXIS_DATA_W-1:0] m_axis_tdata,
    input logic [     `CEC_PORT_W-1:0] m_axis_tdest,
    input logic                        m_axis_tlast,
    input logic [`CEC_AXIS_USER_W-1:0] m_axis_tuser
);

  localparam int DEPTH = `CEC_OUT_FIFO_DEPTH;
  localparam int SOFT_DEC_W = `CEC_SOFT_W + `CEC_DEC_W;

  logic [`CEC_BEAT_W-1:0] written         [$];
  int                     held_reg;
  int                     outstanding_reg;
  logic                   beat_match;
  logic [`CEC_BEAT_W-1:0] expect_beat;

  // Beats in the FIFO and beats reserved by slots
  always_ff @(posedge clk) begin
    if (rst) begin
      written.delete();
      held_reg        <= 0;
      outstanding_reg <= 0;
    end else begin
      if (m_axis_tvalid && m_axis_tready && written.size() != 0) begin
        void'(written.pop_front());
      end
      if (beat_valid) begin
        written.push_back(beat_data);
      end
      held_reg <= held_reg + int'(beat_valid) - int'(m_axis_tvalid && m_axis_tready);
      outstanding_reg <= outstanding_reg + (credit_take ? `CEC_SYMS : 0) - int'(beat_valid);
    end
  end

  always_comb begin
    expect_beat = (written.size() != 0) ? written[0] : '0;
    beat_match = (written.size() != 0) &&
        m_axis_tdata == {{(`CEC_AXIS_DATA_W - SOFT_DEC_W) {1'b0}}, expect_beat[SOFT_DEC_W-1:0]} &&
        m_axis_tdest == expect_beat[SOFT_DEC_W+:`CEC_PORT_W] &&
        m_axis_tlast == expect_beat[SOFT_DEC_W+`CEC_PORT_W] &&
        m_axis_tuser == expect_beat[SOFT_DEC_W+`CEC_PORT_W+1+:`CEC_AXIS_USER_W];
  end

  // AXI4-Stream
  a_reset_quiet :
  assert property (@(posedge clk) rst |=> !m_axis_tvalid)
  else $error("TVALID in reset");

  a_stable :
  assert property (@(posedge clk) disable iff (rst)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid &&
      $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tdest
  ) && $stable(
      m_axis_tlast
  ) && $stable(
      m_axis_tuser
  ))
  else $error("TVALID or data changed before TREADY");

  a_beat_order :
  assert property (@(posedge clk) disable iff (rst) m_axis_tvalid |-> beat_match)
  else $error("output beat is not the oldest written beat");

  // FIFO room and credits
  a_no_overflow :
  assert property (@(posedge clk) disable iff (rst) beat_valid |-> held_reg < DEPTH)
  else $error("beat written into a full FIFO");

  a_credit_positive :
  assert property (@(posedge clk) disable iff (rst) beat_valid |-> outstanding_reg > 0)
  else $error("beat written without a reservation");

  a_credit_room :
  assert property (@(posedge clk) disable iff (rst) held_reg + outstanding_reg <= DEPTH)
  else $error("reservations exceed the FIFO");

  a_take_ok :
  assert property (@(posedge clk) disable iff (rst) credit_take |-> $past(credit_ok))
  else $error("credit taken while credit_ok was low");

endmodule

bind cec_out_mon cec_out_mon_chk u_chk (
    .clk          (clk),
    .rst          (rst),
    .beat_valid   (beat_valid),
    .beat_data    (beat_data),
    .credit_take  (credit_take),
    .credit_ok    (credit_ok),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tdest (m_axis_tdest),
    .m_axis_tlast (m_axis_tlast),
    .m_axis_tuser (m_axis_tuser)
);
