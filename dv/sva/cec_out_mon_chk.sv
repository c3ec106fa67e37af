// Stream handshake, FIFO room, credits, beat order and monitor flags of the output unit
`include "cec_defs.vh"

module cec_out_mon_chk (
    input logic                                  clk,
    input logic                                  rst,
    input logic                                  beat_valid,
    input logic [               `CEC_BEAT_W-1:0] beat_data,
    input logic                                  credit_take,
    input logic                                  credit_ok,
    input logic                                  m_axis_tvalid,
    input logic                                  m_axis_tready,
    input logic [          `CEC_AXIS_DATA_W-1:0] m_axis_tdata,
    input logic [               `CEC_PORT_W-1:0] m_axis_tdest,
    input logic                                  m_axis_tlast,
    input logic [          `CEC_AXIS_USER_W-1:0] m_axis_tuser,
    input logic                                  farend_valid,
    input logic [               `CEC_PORT_W-1:0] farend_port,
    input logic                                  conv_valid,
    input logic [               `CEC_PORT_W-1:0] conv_port,
    input logic                                  loop_flag_valid,
    input logic [               `CEC_PORT_W-1:0] loop_flag_port,
    input logic                                  loop_flag_lock,
    input logic                                  loop_flag_sat,
    input logic                                  flag_clr_valid,
    input logic [               `CEC_PORT_W-1:0] flag_clr_port,
    input logic [               `CEC_FLAG_W-1:0] flag_clr_mask,
    input logic [`CEC_NUM_PORTS*`CEC_FLAG_W-1:0] port_flags,
    input logic [                           7:0] used,
    input logic                                  ram_full
);

  // Properties of the formal proof, run in simulation. The tracked beat is every
  // beat after a random number of skipped ones.
  localparam int F_SOFT_DEC_W = `CEC_SOFT_W + `CEC_DEC_W;

  int f_held;
  int f_reserved;
  int f_track_ahead;
  int f_skip;
  logic f_track_live;
  logic [`CEC_BEAT_W-1:0] f_track_beat;

  // The cycle after a reset, in which no property looks back
  logic rst_before;
  always_ff @(posedge clk) rst_before <= rst;

  wire f_pop = m_axis_tvalid && m_axis_tready;
  wire [`CEC_BEAT_W-1:0] f_out_beat = {
    m_axis_tuser, m_axis_tlast, m_axis_tdest, m_axis_tdata[F_SOFT_DEC_W-1:0]
  };
  wire f_track_start = beat_valid && !f_track_live && f_skip == 0;
  wire f_track_leaves = f_track_live && f_pop && f_track_ahead == 0;

  always_ff @(posedge clk) begin
    if (rst) begin
      f_held       <= 0;
      f_reserved   <= 0;
      f_track_live <= 1'b0;
      f_skip       <= 0;
    end else begin
      f_held     <= f_held + int'(beat_valid) - int'(f_pop);
      f_reserved <= f_reserved + (credit_take ? `CEC_SYMS : 0) - int'(beat_valid);
      if (beat_valid && !f_track_live && f_skip != 0) f_skip <= f_skip - 1;
      if (f_track_start) begin
        f_track_live  <= 1'b1;
        f_track_beat  <= beat_data;
        f_track_ahead <= f_held - int'(f_pop);
      end else if (f_track_leaves) begin
        f_track_live <= 1'b0;
        f_skip       <= int'($urandom_range(0, 24));
      end else if (f_track_live && f_pop) begin
        f_track_ahead <= f_track_ahead - 1;
      end
    end
  end

  f_track_data :
  assert property (@(posedge clk) disable iff (rst) f_track_leaves |-> f_out_beat == f_track_beat)
  else $error("tracked beat left out of place or changed");

  f_track_held :
  assert property (@(posedge clk) disable iff (rst) f_track_live |-> f_track_ahead < f_held)
  else $error("tracked beat lost from the FIFO");

  f_no_drop :
  assert property (@(posedge clk) disable iff (rst) beat_valid |-> !ram_full)
  else $error("beat refused by a full FIFO");

  f_credit_count :
  assert property (@(posedge clk) disable iff (rst) int'(used) == f_held + f_reserved)
  else $error("credit count %0d differs from %0d held and %0d reserved", used, f_held, f_reserved);

  f_credit_room :
  assert property (@(posedge clk) disable iff (rst)
      f_reserved >= 0 && f_held + f_reserved <= `CEC_OUT_FIFO_DEPTH)
  else $error("credits negative or beyond the FIFO");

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
  assert property (@(posedge clk) disable iff (rst) credit_take |-> !rst_before && $past(credit_ok))
  else $error("credit taken while credit_ok was low");

  // Monitor flags: set by their event even against a clear, cleared only by
  // a write of one. A reset clears them too, so no fall is checked in the
  // cycle after it.
  a_farend_set :
  assert property (@(posedge clk) disable iff (rst) farend_valid |=> port_flags[$past(
      farend_port
  )*`CEC_FLAG_W+`CEC_FLAG_FAREND])
  else $error("far-end mark did not set FAREND");

  a_conv_set :
  assert property (@(posedge clk) disable iff (rst) conv_valid |=> port_flags[$past(
      conv_port
  )*`CEC_FLAG_W+`CEC_FLAG_CONV])
  else $error("convergence did not set CONV");

  a_conv_clear :
  assert property (@(posedge clk) disable iff (rst) !rst_before && $fell(
      port_flags[0*`CEC_FLAG_W+`CEC_FLAG_CONV]
  ) |-> $past(
      flag_clr_valid && flag_clr_port == 0 && flag_clr_mask[`CEC_FLAG_CONV]
  ))
  else $error("CONV of port 0 fell without a clear");

  a_farend_clear :
  assert property (@(posedge clk) disable iff (rst) !rst_before && $fell(
      port_flags[0*`CEC_FLAG_W+`CEC_FLAG_FAREND]
  ) |-> $past(
      flag_clr_valid && flag_clr_port == 0 && flag_clr_mask[`CEC_FLAG_FAREND]
  ))
  else $error("FAREND of port 0 fell without a clear");

  // LOCK comes only from the loops, and SAT also from their AGC clamp
  a_loop_flag_cause :
  assert property (@(posedge clk) disable iff (rst)
      loop_flag_valid |-> loop_flag_lock || loop_flag_sat)
  else $error("loop flag event without LOCK or SAT");

  a_lock_set :
  assert property (@(posedge clk) disable iff (rst) loop_flag_valid && loop_flag_lock |=> port_flags[$past(
      loop_flag_port
  )*`CEC_FLAG_W+`CEC_FLAG_LOCK])
  else $error("window refusal did not set LOCK");

  a_loop_sat_set :
  assert property (@(posedge clk) disable iff (rst) loop_flag_valid && loop_flag_sat |=> port_flags[$past(
      loop_flag_port
  )*`CEC_FLAG_W+`CEC_FLAG_SAT])
  else $error("AGC clamp did not set SAT");

  // Every port's LOCK against the events of the cycle before
  for (genvar p = 0; p < `CEC_NUM_PORTS; p++) begin : g_lock
    wire  lock_flag = port_flags[p*`CEC_FLAG_W+`CEC_FLAG_LOCK];
    logic lock_before;
    logic set_before;
    logic clear_before;

    always_ff @(posedge clk) begin
      lock_before  <= lock_flag;
      set_before   <= loop_flag_valid && loop_flag_lock && loop_flag_port == p;
      clear_before <= flag_clr_valid && flag_clr_port == p && flag_clr_mask[`CEC_FLAG_LOCK];
    end

    a_lock_rise :
    assert property (@(posedge clk) disable iff (rst)
        !rst_before && !lock_before && lock_flag |-> set_before)
    else $error("LOCK of port %0d rose without a window refusal", p);

    a_lock_fall :
    assert property (@(posedge clk) disable iff (rst)
        !rst_before && lock_before && !lock_flag |-> clear_before && !set_before)
    else $error("LOCK of port %0d fell without a clear, or against a refusal", p);
  end

  // Cover points of the test plan
  c_credit_zero :
  cover property (@(posedge clk) disable iff (rst) !credit_ok);
  c_farend_mark :
  cover property (@(posedge clk) disable iff (rst) farend_valid);
  c_conv :
  cover property (@(posedge clk) disable iff (rst) conv_valid);
  c_loop_lock :
  cover property (@(posedge clk) disable iff (rst) loop_flag_valid && loop_flag_lock);
  c_loop_sat :
  cover property (@(posedge clk) disable iff (rst) loop_flag_valid && loop_flag_sat);
  c_lock_set_clear :
  cover property (@(posedge clk) disable iff (rst)
      loop_flag_valid && loop_flag_lock && flag_clr_valid && flag_clr_port == loop_flag_port &&
      flag_clr_mask[`CEC_FLAG_LOCK]);

endmodule

bind cec_out_mon cec_out_mon_chk u_chk (
    .clk            (clk),
    .rst            (rst),
    .beat_valid     (beat_valid),
    .beat_data      (beat_data),
    .credit_take    (credit_take),
    .credit_ok      (credit_ok),
    .m_axis_tvalid  (m_axis_tvalid),
    .m_axis_tready  (m_axis_tready),
    .m_axis_tdata   (m_axis_tdata),
    .m_axis_tdest   (m_axis_tdest),
    .m_axis_tlast   (m_axis_tlast),
    .m_axis_tuser   (m_axis_tuser),
    .farend_valid   (farend_valid),
    .farend_port    (farend_port),
    .conv_valid     (conv_valid),
    .conv_port      (conv_port),
    .loop_flag_valid(loop_flag_valid),
    .loop_flag_port (loop_flag_port),
    .loop_flag_lock (loop_flag_lock),
    .loop_flag_sat  (loop_flag_sat),
    .flag_clr_valid (flag_clr_valid),
    .flag_clr_port  (flag_clr_port),
    .flag_clr_mask  (flag_clr_mask),
    .port_flags     (port_flags),
    .used           (used_reg),
    .ram_full       (ram_full)
);
