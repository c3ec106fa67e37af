`include "cec_defs.vh"

// Block-end arithmetic of the timing and gain loops. It takes a block's
// detector sums and loop state, and four stages later presents the new loop
// state and the block's AFE command. The stages are the rounding shifts and
// the gain-step hold-off, the integrator, the AGC and the distance from the
// window centre, the phase accumulator and the window edges, and the
// threshold with the gain-step choice. A phase command keeps half the
// threshold in the accumulator, which gives the phase loop its hysteresis.
module cec_loops_update (
    input  wire                          clk,
    input  wire                          rst,
    input  wire                          in_valid,
    input  wire [     `CEC_LOOP_M_W-1:0] in_m,
    input  wire [   `CEC_LOOP_AGC_W-1:0] in_a,
    input  wire [    `CEC_LOOPREG_W-1:0] in_loop,
    input  wire                          in_data,
    input  wire                          in_clip,
    input  wire                          in_farend,
    input  wire [       `CEC_GAIN_W-1:0] in_g,
    input  wire [   `CEC_LOOP_ACC_W-1:0] in_integ,
    input  wire [   `CEC_LOOP_ACC_W-1:0] in_acc,
    input  wire [     `CEC_LOOP_N_W-1:0] in_n,
    input  wire [ `CEC_LOOP_COUNT_W-1:0] in_pos,
    input  wire [ `CEC_LOOP_COUNT_W-1:0] in_phase_steps,
    input  wire [ `CEC_LOOP_COUNT_W-1:0] in_gain_steps,
    input  wire [    `CEC_BB_PEAK_W-1:0] in_peak,
    input  wire [                   3:0] in_seq,
    input  wire [                   3:0] in_gain_seq,
    input  wire                          in_gain_valid,
    input  wire [`CEC_LOOP_WINDOW_W-1:0] in_window,
    input  wire [ `CEC_LOOP_COUNT_W-1:0] in_center,
    input  wire                          in_edge,
    input  wire                          in_clamp,
    output reg                           out_valid,
    output reg  [       `CEC_GAIN_W-1:0] out_g,
    output reg  [   `CEC_LOOP_ACC_W-1:0] out_integ,
    output reg  [   `CEC_LOOP_ACC_W-1:0] out_acc,
    output reg  [     `CEC_LOOP_N_W-1:0] out_n,
    output reg  [ `CEC_LOOP_COUNT_W-1:0] out_pos,
    output reg  [ `CEC_LOOP_COUNT_W-1:0] out_phase_steps,
    output reg  [ `CEC_LOOP_COUNT_W-1:0] out_gain_steps,
    output reg  [                   3:0] out_gain_seq,
    output reg                           out_gain_valid,
    output reg  [   `CEC_LOOP_CMD_W-1:0] out_phase_cmd,
    output reg  [   `CEC_LOOP_CMD_W-1:0] out_gain_cmd,
    output reg                           out_edge,
    output reg                           out_clamp,
    output reg                           out_refused,
    output reg                           out_clamped
);

  localparam M_W = `CEC_LOOP_M_W;
  localparam AGC_W = `CEC_LOOP_AGC_W;
  localparam ACC_W = `CEC_LOOP_ACC_W;
  localparam G_W = `CEC_GAIN_W;
  localparam N_W = `CEC_LOOP_N_W;
  localparam COUNT_W = `CEC_LOOP_COUNT_W;
  localparam SHIFT_W = `CEC_LOOP_SHIFT_W;
  localparam PEAK_W = `CEC_BB_PEAK_W;
  localparam CMD_W = `CEC_LOOP_CMD_W;
  localparam WINDOW_W = `CEC_LOOP_WINDOW_W;
  localparam SEQ_W = 4;
  localparam [SEQ_W-1:0] HOLD_BLOCKS = `CEC_LOOP_HOLD_BLOCKS;
  localparam [ACC_W-1:0] ACC_MAX = {1'b0, {(ACC_W - 1) {1'b1}}};
  localparam [ACC_W-1:0] ACC_MIN = {1'b1, {(ACC_W - 1) {1'b0}}};
  localparam [N_W-1:0] N_MAX = {1'b0, {(N_W - 1) {1'b1}}};
  localparam [N_W-1:0] N_MIN = {1'b1, {(N_W - 1) {1'b0}}};

  // rnd(v, n) = (v + 2^(n-1)) >> n, taken as (v >> (n-1)) >> 1 plus the
  // last bit shifted out
  function automatic [M_W-1:0] round_m;
    input [M_W-1:0] value;
    input [SHIFT_W-1:0] shift;
    reg [M_W-1:0] partial;
    begin
      if (shift == {SHIFT_W{1'b0}}) begin
        round_m = value;
      end else begin
        partial = $signed(value) >>> (shift - 1'b1);
        round_m = ($signed(partial) >>> 1) + $signed({{(M_W - 1) {1'b0}}, partial[0]});
      end
    end
  endfunction

  function automatic [AGC_W-1:0] round_a;
    input [AGC_W-1:0] value;
    input [SHIFT_W-1:0] shift;
    reg [AGC_W-1:0] partial;
    begin
      if (shift == {SHIFT_W{1'b0}}) begin
        round_a = value;
      end else begin
        partial = $signed(value) >>> (shift - 1'b1);
        round_a = ($signed(partial) >>> 1) + $signed({{(AGC_W - 1) {1'b0}}, partial[0]});
      end
    end
  endfunction

  function automatic [ACC_W-1:0] saturate_acc;
    input [ACC_W+1:0] value;
    begin
      if (!value[ACC_W+1] && |value[ACC_W:ACC_W-1]) begin
        saturate_acc = ACC_MAX;
      end else if (value[ACC_W+1] && !(&value[ACC_W:ACC_W-1])) begin
        saturate_acc = ACC_MIN;
      end else begin
        saturate_acc = value[ACC_W-1:0];
      end
    end
  endfunction

  // Loop register fields
  wire [SHIFT_W-1:0] kp = in_loop[`CEC_LOOPREG_KP];
  wire [SHIFT_W-1:0] ki = in_loop[`CEC_LOOPREG_KI];
  wire [SHIFT_W-1:0] agc_step = in_loop[`CEC_LOOPREG_AGC_STEP];
  wire update_block = in_data && !in_clip && !in_farend;

  // The two blocks after a gain command were sampled at the old AFE gain
  wire [SEQ_W-1:0] gain_distance = in_seq - in_gain_seq;
  wire gain_hold = in_gain_valid && gain_distance != {SEQ_W{1'b0}} && gain_distance <= HOLD_BLOCKS;

  // Stage 1: rounding shifts and loop enables
  reg s1_valid_reg;
  reg [M_W-1:0] s1_m_i_reg;
  reg [M_W-1:0] s1_m_p_reg;
  reg [AGC_W-1:0] s1_a_reg;
  reg s1_pll_reg;
  reg s1_agc_reg;
  reg s1_afe_reg;
  reg s1_clip_reg;
  reg [SHIFT_W-1:0] s1_thresh_reg;
  reg [PEAK_W-1:0] s1_low_reg;
  reg [PEAK_W-1:0] s1_high_reg;
  reg [G_W-1:0] s1_g_reg;
  reg [ACC_W-1:0] s1_integ_reg;
  reg [ACC_W-1:0] s1_acc_reg;
  reg [N_W-1:0] s1_n_reg;
  reg [COUNT_W-1:0] s1_pos_reg;
  reg [COUNT_W-1:0] s1_phase_steps_reg;
  reg [COUNT_W-1:0] s1_gain_steps_reg;
  reg [PEAK_W-1:0] s1_peak_reg;
  reg s1_hold_reg;
  reg [SEQ_W-1:0] s1_seq_reg;
  reg [SEQ_W-1:0] s1_gain_seq_reg;
  reg [WINDOW_W-1:0] s1_window_reg;
  reg [COUNT_W-1:0] s1_center_reg;
  reg s1_edge_reg;
  reg s1_clamp_reg;

  always @(posedge clk) begin
    if (rst) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= in_valid;
    end
  end

  always @(posedge clk) begin
    s1_m_i_reg         <= round_m(in_m, ki);
    s1_m_p_reg         <= round_m(in_m, kp);
    s1_a_reg           <= round_a(in_a, agc_step);
    s1_pll_reg         <= update_block && in_loop[`CEC_LOOPREG_PLL_ON];
    s1_agc_reg         <= update_block && in_loop[`CEC_LOOPREG_AGC_ON];
    s1_afe_reg         <= in_data && !in_farend && !gain_hold && in_loop[`CEC_LOOPREG_AFE_GAIN_ON];
    s1_clip_reg        <= in_clip;
    s1_thresh_reg      <= in_loop[`CEC_LOOPREG_THRESH];
    s1_low_reg         <= in_loop[`CEC_LOOPREG_RAW_LOW];
    s1_high_reg        <= in_loop[`CEC_LOOPREG_RAW_HIGH];
    s1_g_reg           <= in_g;
    s1_integ_reg       <= in_integ;
    s1_acc_reg         <= in_acc;
    s1_n_reg           <= in_n;
    s1_pos_reg         <= in_pos;
    s1_phase_steps_reg <= in_phase_steps;
    s1_gain_steps_reg  <= in_gain_steps;
    s1_peak_reg        <= in_peak;
    s1_hold_reg        <= gain_hold;
    s1_seq_reg         <= in_seq;
    s1_gain_seq_reg    <= in_gain_seq;
    s1_window_reg      <= in_window;
    s1_center_reg      <= in_center;
    s1_edge_reg        <= in_edge;
    s1_clamp_reg       <= in_clamp;
  end

  // Window distance and AGC clamp, kept from stage 2 on
  reg [WINDOW_W-1:0] s2_window_reg;
  reg [COUNT_W-1:0] s2_distance_reg;
  reg s2_edge_reg;
  reg s2_clamp_reg;
  reg s2_clamped_reg;

  wire [COUNT_W-1:0] center_distance = s1_pos_reg - s1_center_reg;

  // Stage 2: integrator and AGC
  wire [ACC_W+1:0] integ_sum = {{2{s1_integ_reg[ACC_W-1]}}, s1_integ_reg} +
      {{(ACC_W + 2 - M_W) {s1_m_i_reg[M_W-1]}}, s1_m_i_reg};
  wire [G_W+2:0] gain_sum = {3'b000, s1_g_reg} + {{(G_W + 3 - AGC_W) {s1_a_reg[AGC_W-1]}}, s1_a_reg};
  reg [G_W-1:0] gain_clamped;
  reg gain_clamps;

  always @(*) begin
    gain_clamps = 1'b1;
    if (gain_sum[G_W+2]) begin
      gain_clamped = {{(G_W - 1) {1'b0}}, 1'b1};
    end else if (|gain_sum[G_W+1:G_W]) begin
      gain_clamped = {G_W{1'b1}};
    end else if (gain_sum[G_W-1:0] == {G_W{1'b0}}) begin
      gain_clamped = {{(G_W - 1) {1'b0}}, 1'b1};
    end else begin
      gain_clamped = gain_sum[G_W-1:0];
      gain_clamps  = 1'b0;
    end
  end

  reg               s2_valid_reg;
  reg [    M_W-1:0] s2_m_p_reg;
  reg               s2_pll_reg;
  reg               s2_afe_reg;
  reg               s2_clip_reg;
  reg [SHIFT_W-1:0] s2_thresh_reg;
  reg [ PEAK_W-1:0] s2_low_reg;
  reg [ PEAK_W-1:0] s2_high_reg;
  reg [    G_W-1:0] s2_g_reg;
  reg [  ACC_W-1:0] s2_integ_reg;
  reg [  ACC_W-1:0] s2_acc_reg;
  reg [    N_W-1:0] s2_n_reg;
  reg [COUNT_W-1:0] s2_pos_reg;
  reg [COUNT_W-1:0] s2_phase_steps_reg;
  reg [COUNT_W-1:0] s2_gain_steps_reg;
  reg [ PEAK_W-1:0] s2_peak_reg;
  reg               s2_hold_reg;
  reg [  SEQ_W-1:0] s2_seq_reg;
  reg [  SEQ_W-1:0] s2_gain_seq_reg;

  always @(posedge clk) begin
    if (rst) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    s2_m_p_reg         <= s1_m_p_reg;
    s2_pll_reg         <= s1_pll_reg;
    s2_afe_reg         <= s1_afe_reg;
    s2_clip_reg        <= s1_clip_reg;
    s2_thresh_reg      <= s1_thresh_reg;
    s2_low_reg         <= s1_low_reg;
    s2_high_reg        <= s1_high_reg;
    s2_g_reg           <= s1_agc_reg ? gain_clamped : s1_g_reg;
    s2_integ_reg       <= s1_pll_reg ? saturate_acc(integ_sum) : s1_integ_reg;
    s2_acc_reg         <= s1_acc_reg;
    s2_n_reg           <= s1_n_reg;
    s2_pos_reg         <= s1_pos_reg;
    s2_phase_steps_reg <= s1_phase_steps_reg;
    s2_gain_steps_reg  <= s1_gain_steps_reg;
    s2_peak_reg        <= s1_peak_reg;
    s2_hold_reg        <= s1_hold_reg;
    s2_seq_reg         <= s1_seq_reg;
    s2_gain_seq_reg    <= s1_gain_seq_reg;
    s2_window_reg      <= s1_window_reg;
    s2_distance_reg    <= center_distance;
    s2_edge_reg        <= s1_edge_reg;
    s2_clamp_reg       <= s1_agc_reg ? gain_clamps : s1_clamp_reg;
    s2_clamped_reg     <= s1_agc_reg && gain_clamps;
  end

  // Stage 3: phase accumulator
  wire [ACC_W+1:0] acc_sum = {{2{s2_acc_reg[ACC_W-1]}}, s2_acc_reg} +
      {{(ACC_W + 2 - M_W) {s2_m_p_reg[M_W-1]}}, s2_m_p_reg} +
      {{2{s2_integ_reg[ACC_W-1]}}, s2_integ_reg};

  // Window edges. WINDOW = 0 refuses nothing. The sign of I1 for the
  // integrator clear is taken here, which keeps it off the threshold compare.
  wire [COUNT_W-1:0] window_wide = {{(COUNT_W - WINDOW_W) {1'b0}}, s2_window_reg};
  wire window_on = s2_window_reg != {WINDOW_W{1'b0}};
  wire at_late_edge = window_on && $signed(s2_distance_reg) >= $signed(window_wide);
  wire at_early_edge = window_on && $signed(s2_distance_reg) <= -$signed(window_wide);

  reg s3_valid_reg;
  reg s3_pll_reg;
  reg s3_afe_reg;
  reg s3_clip_reg;
  reg [SHIFT_W-1:0] s3_thresh_reg;
  reg [PEAK_W-1:0] s3_low_reg;
  reg [PEAK_W-1:0] s3_high_reg;
  reg [G_W-1:0] s3_g_reg;
  reg [ACC_W-1:0] s3_integ_reg;
  reg [ACC_W-1:0] s3_acc_reg;
  reg [N_W-1:0] s3_n_reg;
  reg [COUNT_W-1:0] s3_pos_reg;
  reg [COUNT_W-1:0] s3_phase_steps_reg;
  reg [COUNT_W-1:0] s3_gain_steps_reg;
  reg [PEAK_W-1:0] s3_peak_reg;
  reg s3_hold_reg;
  reg [SEQ_W-1:0] s3_seq_reg;
  reg [SEQ_W-1:0] s3_gain_seq_reg;
  reg s3_late_edge_reg;
  reg s3_early_edge_reg;
  reg s3_late_clear_reg;
  reg s3_early_clear_reg;
  reg s3_edge_reg;
  reg s3_clamp_reg;
  reg s3_clamped_reg;

  always @(posedge clk) begin
    if (rst) begin
      s3_valid_reg <= 1'b0;
    end else begin
      s3_valid_reg <= s2_valid_reg;
    end
  end

  always @(posedge clk) begin
    s3_pll_reg         <= s2_pll_reg;
    s3_afe_reg         <= s2_afe_reg;
    s3_clip_reg        <= s2_clip_reg;
    s3_thresh_reg      <= s2_thresh_reg;
    s3_low_reg         <= s2_low_reg;
    s3_high_reg        <= s2_high_reg;
    s3_g_reg           <= s2_g_reg;
    s3_integ_reg       <= s2_integ_reg;
    s3_acc_reg         <= s2_pll_reg ? saturate_acc(acc_sum) : s2_acc_reg;
    s3_n_reg           <= s2_n_reg;
    s3_pos_reg         <= s2_pos_reg;
    s3_phase_steps_reg <= s2_phase_steps_reg;
    s3_gain_steps_reg  <= s2_gain_steps_reg;
    s3_peak_reg        <= s2_peak_reg;
    s3_hold_reg        <= s2_hold_reg;
    s3_seq_reg         <= s2_seq_reg;
    s3_gain_seq_reg    <= s2_gain_seq_reg;
    s3_late_edge_reg   <= at_late_edge;
    s3_early_edge_reg  <= at_early_edge;
    s3_late_clear_reg  <= at_late_edge && !s2_integ_reg[ACC_W-1];
    s3_early_clear_reg <= at_early_edge && s2_integ_reg[ACC_W-1];
    s3_edge_reg        <= s2_edge_reg;
    s3_clamp_reg       <= s2_clamp_reg;
    s3_clamped_reg     <= s2_clamped_reg;
  end

  // Stage 4: threshold and gain step. The threshold 2^THRESH needs one bit
  // above the accumulator, because THRESH can be 31.
  wire [ACC_W:0] threshold = {{ACC_W{1'b0}}, 1'b1} << s3_thresh_reg;
  wire [ACC_W:0] acc_wide = {s3_acc_reg[ACC_W-1], s3_acc_reg};
  wire step_later = s3_pll_reg && $signed(acc_wide) >= $signed(threshold);
  wire step_earlier = s3_pll_reg && $signed(acc_wide) <= -$signed(threshold);

  // A command takes only half the threshold out of A. The next step the same
  // way then needs half the threshold and a step back one and a half, which
  // slows the stepping back and forth between the two phases either side of
  // the lock. THRESH = 0 takes out 1.
  wire [ACC_W-1:0] command_share = threshold[ACC_W-1:0] - threshold[ACC_W:1];
  wire [ACC_W-1:0] acc_lowered = s3_acc_reg - command_share;
  wire [ACC_W-1:0] acc_raised = s3_acc_reg + command_share;

  wire step_down = s3_afe_reg && s3_peak_reg >= s3_high_reg && s3_n_reg != N_MIN;
  wire step_up = s3_afe_reg && !step_down && !s3_clip_reg && s3_peak_reg < s3_low_reg &&
      s3_n_reg != N_MAX;

  reg [ACC_W-1:0] acc_next;
  reg [ACC_W-1:0] integ_next;
  reg [COUNT_W-1:0] pos_next;
  reg [N_W-1:0] n_next;
  reg [CMD_W-1:0] phase_cmd;
  reg [CMD_W-1:0] gain_cmd;
  reg refused;

  // A command that the window refuses still takes its share out of A, so A
  // does not wind up against the window edge. It also drops an I1 that pushes
  // past that edge, because with KI below 31 the integrator would otherwise
  // grow while the loop is held and keep it there once the lock returns.
  always @(*) begin
    acc_next   = s3_acc_reg;
    integ_next = s3_integ_reg;
    pos_next   = s3_pos_reg;
    phase_cmd  = `CEC_LOOP_CMD_NONE;
    refused    = 1'b0;
    if (step_later) begin
      acc_next = acc_lowered[ACC_W-1:0];
      if (s3_late_edge_reg) begin
        refused = 1'b1;
        if (s3_late_clear_reg) integ_next = {ACC_W{1'b0}};
      end else begin
        pos_next  = s3_pos_reg + 1'b1;
        phase_cmd = `CEC_LOOP_CMD_UP;
      end
    end else if (step_earlier) begin
      acc_next = acc_raised[ACC_W-1:0];
      if (s3_early_edge_reg) begin
        refused = 1'b1;
        if (s3_early_clear_reg) integ_next = {ACC_W{1'b0}};
      end else begin
        pos_next  = s3_pos_reg - 1'b1;
        phase_cmd = `CEC_LOOP_CMD_DOWN;
      end
    end

    n_next   = s3_n_reg;
    gain_cmd = `CEC_LOOP_CMD_NONE;
    if (step_down) begin
      n_next   = s3_n_reg - 1'b1;
      gain_cmd = `CEC_LOOP_CMD_DOWN;
    end else if (step_up) begin
      n_next   = s3_n_reg + 1'b1;
      gain_cmd = `CEC_LOOP_CMD_UP;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= s3_valid_reg;
    end
  end

  always @(posedge clk) begin
    out_g <= s3_g_reg;
    out_integ <= integ_next;
    out_acc <= acc_next;
    out_n <= n_next;
    out_pos <= pos_next;
    out_phase_steps <= s3_phase_steps_reg + {{(COUNT_W - 1) {1'b0}}, phase_cmd != `CEC_LOOP_CMD_NONE};
    out_gain_steps <= s3_gain_steps_reg + {{(COUNT_W - 1) {1'b0}}, gain_cmd != `CEC_LOOP_CMD_NONE};
    out_phase_cmd <= phase_cmd;
    out_gain_cmd <= gain_cmd;
    out_gain_seq <= gain_cmd != `CEC_LOOP_CMD_NONE ? s3_seq_reg : s3_gain_seq_reg;
    out_gain_valid <= gain_cmd != `CEC_LOOP_CMD_NONE || s3_hold_reg;
    out_edge <= refused || (s3_edge_reg && phase_cmd == `CEC_LOOP_CMD_NONE);
    out_clamp <= s3_clamp_reg;
    out_refused <= refused;
    out_clamped <= s3_clamped_reg;
  end

endmodule
