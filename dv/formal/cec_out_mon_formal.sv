// Formal harness of the output FIFO and its credits
`include "cec_defs.vh"

module cec_out_mon_formal (
    input logic                   clk,
    input logic                   rst,
    input logic                   take_try,
    input logic                   beat_try,
    input logic [`CEC_BEAT_W-1:0] beat_data,
    input logic                   m_axis_tready,
    input logic                   track_try
);

  localparam int DEPTH = `CEC_OUT_FIFO_DEPTH;
  localparam int AW = `CEC_OUT_FIFO_AW;
  localparam int SYMS = `CEC_SYMS;
  localparam int COUNT_W = 8;
  localparam int SOFT_DEC_W = `CEC_SOFT_W + `CEC_DEC_W;

  // Start and reset
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (rst);
  wire check = started && !rst;

  // Scheduler: a slot reserves its eight beats with credit_take, one cycle after
  // it saw credit_ok, and slots are at least CEC_SLOT_LEN_MIN cycles apart
  logic credit_ok;
  logic credit_ok_seen_reg;
  logic [3:0] since_take_reg;

  wire credit_take = take_try && credit_ok_seen_reg && since_take_reg >= `CEC_SLOT_LEN_MIN;

  always_ff @(posedge clk) begin
    if (rst) begin
      credit_ok_seen_reg <= 1'b0;
      since_take_reg     <= 4'd15;
    end else begin
      credit_ok_seen_reg <= credit_ok;
      if (credit_take) since_take_reg <= 4'd1;
      else if (since_take_reg != 4'd15) since_take_reg <= since_take_reg + 4'd1;
    end
  end

  // Feedback unit: beats only of reserved blocks, at most one a cycle
  logic [COUNT_W-1:0] reserved_reg;
  wire beat_valid = beat_try && reserved_reg != 0;

  always_ff @(posedge clk) begin
    if (rst) begin
      reserved_reg <= '0;
    end else begin
      reserved_reg <= reserved_reg + (credit_take ? COUNT_W'(SYMS) : '0) - COUNT_W'(beat_valid);
    end
  end

  // Unit
  logic                          m_axis_tvalid;
  logic [  `CEC_AXIS_DATA_W-1:0] m_axis_tdata;
  logic [       `CEC_PORT_W-1:0] m_axis_tdest;
  logic                          m_axis_tlast;
  logic [  `CEC_AXIS_USER_W-1:0] m_axis_tuser;
  logic [`CEC_NUM_PORTS*`CEC_FLAG_W-1:0] port_flags;
  logic [                  15:0] mon_overruns;

  cec_out_mon u_out (
      .clk            (clk),
      .rst            (rst),
      .beat_valid     (beat_valid),
      .beat_data      (beat_data),
      .credit_take    (credit_take),
      .m_axis_tready  (m_axis_tready),
      .overrun_valid  (1'b0),
      .overrun_port   ('0),
      .fb_sat_valid   (1'b0),
      .fb_sat_port    ('0),
      .adapt_sat_valid(1'b0),
      .adapt_sat_port ('0),
      .afe_sat_valid  (1'b0),
      .afe_sat_port   ('0),
      .farend_valid   (1'b0),
      .farend_port    ('0),
      .conv_valid     (1'b0),
      .conv_port      ('0),
      .loop_flag_valid(1'b0),
      .loop_flag_port ('0),
      .loop_flag_lock (1'b0),
      .loop_flag_sat  (1'b0),
      .slot_valid     (1'b0),
      .slot_desc      ('0),
      .flag_clr_valid (1'b0),
      .flag_clr_port  ('0),
      .flag_clr_mask  ('0),
      .ovr_clr_valid  (1'b0),
      .ovr_clr_port   ('0),
      .mon_port       ('0),
      .credit_ok      (credit_ok),
      .m_axis_tvalid  (m_axis_tvalid),
      .m_axis_tdata   (m_axis_tdata),
      .m_axis_tdest   (m_axis_tdest),
      .m_axis_tlast   (m_axis_tlast),
      .m_axis_tuser   (m_axis_tuser),
      .port_flags     (port_flags),
      .mon_overruns   (mon_overruns)
  );

  wire pop = m_axis_tvalid && m_axis_tready;
  wire [`CEC_BEAT_W-1:0] out_beat = {m_axis_tuser, m_axis_tlast, m_axis_tdest, m_axis_tdata[SOFT_DEC_W-1:0]};

  // Beats written and beats taken by the sink
  logic [COUNT_W-1:0] held_reg;

  always_ff @(posedge clk) begin
    if (rst) held_reg <= '0;
    else held_reg <= held_reg + COUNT_W'(beat_valid) - COUNT_W'(pop);
  end

  // Tracked beat: any one written beat, stored where the RAM model keeps its word.
  // Its position counts the beats still ahead of it.
  logic track_live_reg;
  logic track_done_reg;
  logic [`CEC_BEAT_W-1:0] track_beat_reg;
  logic [COUNT_W-1:0] track_ahead_reg;

  wire track_start = beat_valid && track_try && !track_live_reg && !track_done_reg;
  wire track_leaves = track_live_reg && pop && track_ahead_reg == 0;

  always_comb begin
    if (track_start) assume (u_out.wr_ptr_reg[AW-1:0] == u_out.u_fifo.keep_addr);
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      track_live_reg <= 1'b0;
      track_done_reg <= 1'b0;
    end else if (track_start) begin
      track_live_reg  <= 1'b1;
      track_beat_reg  <= beat_data;
      track_ahead_reg <= held_reg - COUNT_W'(pop);
    end else if (track_live_reg) begin
      if (track_leaves) begin
        track_live_reg <= 1'b0;
        track_done_reg <= 1'b1;
      end else if (pop) begin
        track_ahead_reg <= track_ahead_reg - 1'b1;
      end
    end
  end

  // Properties
  always @(posedge clk) begin
    if (check) begin
      // The tracked beat leaves exactly at its place in the write order and only once
      a_track_data : assert (!track_leaves || out_beat == track_beat_reg);
      a_track_held : assert (!track_live_reg || track_ahead_reg < held_reg);
      a_track_once : assert (!(track_done_reg && track_live_reg));

      // No beat is refused at the input
      a_no_drop : assert (!beat_valid || held_reg < COUNT_W'(DEPTH));
      a_ram_room : assert (!(beat_valid && u_out.ram_full));

      // Credits: held plus reserved beats are exactly what the unit counts, within the FIFO
      a_credit_count : assert (32'(u_out.used_reg) == 32'(held_reg) + 32'(reserved_reg));
      a_credit_room : assert (32'(held_reg) + 32'(reserved_reg) <= DEPTH);
    end
  end

  // Where the tracked beat sits: output stage, RAM read register or RAM word. These
  // make the properties inductive.
  wire [AW:0] ram_beats = u_out.wr_ptr_reg - u_out.rd_ptr_reg;
  wire [1:0] stage_beats = 2'(u_out.out0_valid_reg) + 2'(u_out.out1_valid_reg);
  wire [COUNT_W-1:0] past_stage = track_ahead_reg - COUNT_W'(stage_beats) - COUNT_W'(u_out.rd_pending_reg);
  wire [AW:0] track_slot = u_out.rd_ptr_reg + past_stage[AW:0];

  always @(posedge clk) begin
    if (check) begin
      a_held_split : assert (held_reg == COUNT_W'(ram_beats) + COUNT_W'(stage_beats) +
          COUNT_W'(u_out.rd_pending_reg));
      a_ram_beats : assert (ram_beats <= (AW + 1)'(DEPTH));
      a_stage_order : assert (!u_out.out1_valid_reg || u_out.out0_valid_reg);
      a_ok_room : assert (!credit_ok || u_out.used_reg <= COUNT_W'(DEPTH - SYMS));
      a_seen_room : assert (!(credit_ok_seen_reg && since_take_reg >= `CEC_SLOT_LEN_MIN) ||
          u_out.used_reg <= COUNT_W'(DEPTH - SYMS));
      if (track_live_reg) begin
        if (track_ahead_reg == 0 && u_out.out0_valid_reg) begin
          a_track_out0 : assert (u_out.out0_reg == track_beat_reg);
        end
        if (track_ahead_reg == 1 && u_out.out1_valid_reg) begin
          a_track_out1 : assert (u_out.out1_reg == track_beat_reg);
        end
        if (track_ahead_reg == COUNT_W'(stage_beats) && u_out.rd_pending_reg) begin
          a_track_read : assert (u_out.u_fifo.rd_data == track_beat_reg);
        end
        if (track_ahead_reg >= COUNT_W'(stage_beats) + COUNT_W'(u_out.rd_pending_reg)) begin
          a_track_ram : assert (track_slot[AW-1:0] == u_out.u_fifo.keep_addr &&
              u_out.u_fifo.keep_word == track_beat_reg);
        end
      end
    end
  end

`ifdef CHECK_COVER
  always @(posedge clk) begin
    if (check) begin
      c_track_late : cover (track_leaves && track_ahead_reg == 0 && held_reg == COUNT_W'(DEPTH));
      c_full : cover (held_reg == COUNT_W'(DEPTH));
    end
  end
`endif

endmodule
