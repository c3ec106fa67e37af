// One feedback phase decides the eight symbols of a block, one symbol every
// two cycles. A block starts once the phase's capture bank holds the z bundle
// and the phase has issued the previous block's last symbol. Each symbol
// passes through the gain, the DFE sums, the two-cycle decision loop and the
// error stage, and the block's decisions and errors leave as one state write.

`include "cec_defs.vh"

module cec_fb_phase #(
    parameter PHASE = 0
) (
    input  wire                              clk,
    input  wire                              rst,
    input  wire                              turn,
    input  wire                              bank_ready_next,
    input  wire [                      15:0] bank_info,
    input  wire [           `CEC_GAIN_W-1:0] bank_gain,
    input  wire [     16*`CEC_FB_MULT_W-1:0] bank_taps,
    input  wire [2*`CEC_SYMS*`CEC_DEC_W-1:0] bank_old,
    input  wire [    `CEC_SYMS*`CEC_Z_W-1:0] bank_z,
    input  wire [             `CEC_SYMS-1:0] bank_zsat,
    input  wire                              exit_farend,
    output wire                              release_bank,
    output reg                               beat_valid,
    output reg  [           `CEC_BEAT_W-1:0] beat_data,
    output reg                               fbw_valid,
    output reg  [           `CEC_PORT_W-1:0] fbw_port,
    output reg  [                       1:0] fbw_mod3,
    output reg  [  `CEC_SYMS*`CEC_DEC_W-1:0] fbw_dec,
    output reg  [ `CEC_SYMS*`CEC_GERR_W-1:0] fbw_err,
    output reg  [                       2:0] fbw_marks,
    output reg                               sat_valid,
    output reg  [           `CEC_PORT_W-1:0] sat_port
);

  localparam SYMS = `CEC_SYMS;
  localparam TAPS = 16;
  localparam TAP_W = `CEC_FB_MULT_W;
  localparam DEC_W = `CEC_DEC_W;
  localparam Z_W = `CEC_Z_W;
  localparam G_W = `CEC_GAIN_W;
  localparam Y_W = `CEC_Y_W;
  localparam E_W = `CEC_ERR_W;
  localparam EG_W = `CEC_GERR_W;
  localparam SOFT_W = `CEC_SOFT_W;
  localparam TAPS_W = TAPS * TAP_W;
  localparam OLD_W = 2 * SYMS * DEC_W;
  localparam ZB_W = SYMS * Z_W;
  localparam GZ_PROD_W = G_W + 1 + Z_W;
  localparam TERM_W = TAP_W + DEC_W;
  localparam HALF_W = TERM_W + 3;
  localparam SUM_W = 30;
  localparam LEVEL_W = SUM_W - `CEC_Y_FRAC + 1;

  // Step at which the first symbol reaches the DFE sums
  localparam RELEASE_STEP = 4'd3;

  // Block fields carried with every symbol: {mod3, clip, seq, port, train, pam}
  localparam INFO_W = 16;
  localparam INFO_PAM = 0;
  localparam INFO_TRAIN = 2;
  localparam INFO_PORT = 3;
  localparam INFO_SEQ = 9;
  localparam INFO_CLIP = 13;
  localparam INFO_MOD3 = 14;

  wire start;

  // Block sequencing. A block starts on a cycle whose parity matches the
  // phase, so the two phases issue symbols, beats and state writes on
  // opposite cycles.
  reg running_reg;
  reg [3:0] step_reg;
  reg start_reg;

  // The start is decided a cycle ahead from the next state of the banks, the
  // sequence and the parity, so that it leaves a flop. The turn toggles every
  // cycle, so it matches the phase next cycle when it does not now.
  wire running_next = start | (running_reg & (step_reg != 4'd15));
  wire [3:0] step_next = start ? 4'd0 : (running_reg ? step_reg + 4'd1 : step_reg);
  wire start_next = bank_ready_next & (turn != PHASE) & (~running_next | (step_next == 4'd15));

  assign start = start_reg;
  assign release_bank = running_reg & (step_reg == RELEASE_STEP);

  always @(posedge clk) begin
    if (rst) begin
      running_reg <= 1'b0;
      step_reg <= 4'd0;
      start_reg <= 1'b0;
    end else begin
      running_reg <= running_next;
      step_reg <= step_next;
      start_reg <= start_next;
    end
  end

  // Start copies for the loads of the running block (z symbols 0 to 3, z
  // symbols 4 to 7 with their flags, the gain). Each copy has its own always
  // block with a keep attribute, because synthesis merges identical flops
  // otherwise.
  localparam START_COPIES = 3;
  localparam START_Z_LOW = 0;
  localparam START_Z_HIGH = 1;
  localparam START_GAIN = 2;
  reg [START_COPIES-1:0] start_copy_reg;

  genvar copy;
  generate
    for (copy = 0; copy < START_COPIES; copy = copy + 1) begin : g_start_copy
      (* keep *)
      always @(posedge clk) begin
        if (rst) begin
          start_copy_reg[copy] <= 1'b0;
        end else begin
          start_copy_reg[copy] <= start_next;
        end
      end
    end
  endgenerate

  wire            issue = running_reg & ~step_reg[0];
  wire [     2:0] issue_symbol = step_reg[3:1];

  // Gain and z of the running block
  reg  [ZB_W-1:0] run_z_reg;
  reg  [SYMS-1:0] run_zsat_reg;
  reg  [ G_W-1:0] run_gain_reg;

  localparam HALF_ZB_W = ZB_W / 2;

  always @(posedge clk) begin
    if (start_copy_reg[START_Z_LOW]) begin
      run_z_reg[0+:HALF_ZB_W] <= bank_z[0+:HALF_ZB_W];
    end
    if (start_copy_reg[START_Z_HIGH]) begin
      run_z_reg[HALF_ZB_W+:HALF_ZB_W] <= bank_z[HALF_ZB_W+:HALF_ZB_W];
      run_zsat_reg <= bank_zsat;
    end
    if (start_copy_reg[START_GAIN]) begin
      run_gain_reg <= bank_gain;
    end
  end

  // Taps, older decisions and fields. They load only as the first symbol
  // reaches the DFE sums, because the previous block's last symbols use the
  // old set until then.
  reg [TAPS_W-1:0] run_taps_reg;
  reg [ OLD_W-1:0] run_old_reg;
  reg [INFO_W-1:0] run_info_reg;

  // The load enable is registered once per group (taps b1 to b8, taps b9 to
  // b16, decisions and fields) and fires in the same cycle as release_bank.
  // The copies are kept apart in synthesis as the start copies are.
  localparam LOAD_GROUPS = 3;
  localparam HALF_TAPS_W = TAPS_W / 2;
  reg [LOAD_GROUPS-1:0] release_copy_reg;

  generate
    for (copy = 0; copy < LOAD_GROUPS; copy = copy + 1) begin : g_release_copy
      (* keep *)
      always @(posedge clk) begin
        if (rst) begin
          release_copy_reg[copy] <= 1'b0;
        end else begin
          release_copy_reg[copy] <= running_reg & (step_reg == RELEASE_STEP - 4'd1);
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (release_copy_reg[0]) begin
      run_taps_reg[0+:HALF_TAPS_W] <= bank_taps[0+:HALF_TAPS_W];
    end
    if (release_copy_reg[1]) begin
      run_taps_reg[HALF_TAPS_W+:HALF_TAPS_W] <= bank_taps[HALF_TAPS_W+:HALF_TAPS_W];
    end
    if (release_copy_reg[2]) begin
      run_old_reg  <= bank_old;
      run_info_reg <= bank_info;
    end
  end

  // Stored decisions of the running block, written by the slicer stage
  reg  [  SYMS*DEC_W-1:0] current_reg;

  // Decisions n-16 to n+7 of the block, oldest first
  wire [3*SYMS*DEC_W-1:0] decision_window = {current_reg, run_old_reg};

  // Symbol pipeline

  // Gain operands
  reg                     v1_reg;
  reg  [             2:0] s1_reg;
  reg  [         Z_W-1:0] z1_reg;
  reg  [         G_W-1:0] g1_reg;
  reg                     sat1_reg;

  always @(posedge clk) begin
    if (rst) begin
      v1_reg <= 1'b0;
    end else begin
      v1_reg <= issue;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      s1_reg   <= issue_symbol;
      z1_reg   <= run_z_reg[issue_symbol*Z_W+:Z_W];
      g1_reg   <= run_gain_reg;
      sat1_reg <= run_zsat_reg[issue_symbol];
    end
  end

  // Gain partial products: g times the unsigned low half and the signed high
  // half of z
  localparam Z_LO_W = 12;
  localparam Z_HI_W = Z_W - Z_LO_W;
  localparam GZ_LO_W = G_W + 1 + Z_LO_W + 1;
  localparam GZ_HI_W = G_W + 1 + Z_HI_W;

  reg                       v2_reg;
  reg         [        2:0] s2_reg;
  reg         [GZ_LO_W-1:0] gain_part_lo_reg;
  reg         [GZ_HI_W-1:0] gain_part_hi_reg;
  reg                       sat2_reg;

  wire signed [GZ_LO_W-1:0] gain_lo = {{(GZ_LO_W - G_W) {1'b0}}, g1_reg};
  wire signed [GZ_LO_W-1:0] z_lo = {{(GZ_LO_W - Z_LO_W) {1'b0}}, z1_reg[Z_LO_W-1:0]};
  wire signed [GZ_HI_W-1:0] gain_hi = {{(GZ_HI_W - G_W) {1'b0}}, g1_reg};
  wire signed [GZ_HI_W-1:0] z_hi = {{(GZ_HI_W - Z_HI_W) {z1_reg[Z_W-1]}}, z1_reg[Z_LO_W+:Z_HI_W]};

  always @(posedge clk) begin
    if (rst) begin
      v2_reg <= 1'b0;
    end else begin
      v2_reg <= v1_reg;
    end
  end

  always @(posedge clk) begin
    s2_reg <= s1_reg;
    gain_part_lo_reg <= gain_lo * z_lo;
    gain_part_hi_reg <= gain_hi * z_hi;
    sat2_reg <= sat1_reg;
  end

  // Gain product
  reg                 v2b_reg;
  reg [          2:0] s2b_reg;
  reg [GZ_PROD_W-1:0] gain_product_reg;
  reg                 sat2b_reg;

  always @(posedge clk) begin
    if (rst) begin
      v2b_reg <= 1'b0;
    end else begin
      v2b_reg <= v2_reg;
    end
  end

  always @(posedge clk) begin
    s2b_reg <= s2_reg;
    gain_product_reg <= {gain_part_hi_reg, {Z_LO_W{1'b0}}} +
        {{(GZ_PROD_W - GZ_LO_W) {gain_part_lo_reg[GZ_LO_W-1]}}, gain_part_lo_reg};
    sat2b_reg <= sat2_reg;
  end

  // Round and saturate gz
  reg                 v3_reg;
  reg [          2:0] s3_reg;
  reg [      Z_W-1:0] gz3_reg;
  reg                 sat3_reg;
  reg [GZ_PROD_W-1:0] gain_rounded;
  reg [      Z_W-1:0] gz_next;
  reg                 gz_clamped;

  always @(*) begin
    gain_rounded = $signed(gain_product_reg) +
        $signed({{(GZ_PROD_W - `CEC_GZ_ROUND) {1'b0}}, 1'b1, {(`CEC_GZ_ROUND - 1) {1'b0}}});
    gain_rounded = $signed(gain_rounded) >>> `CEC_GZ_ROUND;
    {gz_clamped, gz_next} = saturate_y(gain_rounded[SUM_W:0]);
  end

  function automatic [Y_W:0] saturate_y;
    input [SUM_W:0] value;
    begin
      if ($signed(value) > $signed({{(SUM_W - Y_W + 2) {1'b0}}, {(Y_W - 1) {1'b1}}})) begin
        saturate_y = {1'b1, 1'b0, {(Y_W - 1) {1'b1}}};
      end else if ($signed(value) < $signed({{(SUM_W - Y_W + 2) {1'b1}}, {(Y_W - 1) {1'b0}}})) begin
        saturate_y = {1'b1, 1'b1, {(Y_W - 1) {1'b0}}};
      end else begin
        saturate_y = {1'b0, value[Y_W-1:0]};
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      v3_reg <= 1'b0;
    end else begin
      v3_reg <= v2b_reg;
    end
  end

  // The DFE term selects take their own copies of the symbol, one per half
  // sum, kept apart in synthesis as the start copies are
  reg [2:0] s3_low_reg;
  reg [2:0] s3_high_reg;

  always @(posedge clk) begin
    s3_reg   <= s2b_reg;
    gz3_reg  <= gz_next;
    sat3_reg <= sat2b_reg | gz_clamped;
  end

  (* keep *)
  always @(posedge clk) begin
    s3_low_reg <= s2b_reg;
  end

  (* keep *)
  always @(posedge clk) begin
    s3_high_reg <= s2b_reg;
  end

  // DFE terms b3 to b16
  reg                       v4_reg;
  reg [                2:0] s4_reg;
  reg [            Z_W-1:0] gz4_reg;
  reg                       sat4_reg;
  reg [(TAPS-2)*TERM_W-1:0] terms4_reg;
  reg [          TAP_W-1:0] b1_4_reg;
  reg [          TAP_W-1:0] b2_4_reg;
  reg [         INFO_W-1:0] info4_reg;

  always @(posedge clk) begin
    if (rst) begin
      v4_reg <= 1'b0;
    end else begin
      v4_reg <= v3_reg;
    end
  end

  reg [(TAPS-2)*TERM_W-1:0] dfe_terms;
  reg [ (TAPS-2)*DEC_W-1:0] dfe_decisions;

  // Each term picks its decision through a constant-index mux on the symbol
  always @(*) begin : dfe_select
    integer j;
    integer k;
    dfe_decisions = {(TAPS - 2) * DEC_W{1'b0}};
    for (j = 3; j <= TAPS; j = j + 1) begin
      for (k = 0; k < SYMS; k = k + 1) begin
        if (((j < 10) ? s3_low_reg : s3_high_reg) == k[2:0]) begin
          dfe_decisions[(j-3)*DEC_W+:DEC_W] = decision_window[(k+2*SYMS-j)*DEC_W+:DEC_W];
        end
      end
      dfe_terms[(j-3)*TERM_W+:TERM_W] = $signed(run_taps_reg[(j-1)*TAP_W+:TAP_W]) *
          $signed(dfe_decisions[(j-3)*DEC_W+:DEC_W]);
    end
  end

  always @(posedge clk) begin
    s4_reg     <= s3_reg;
    gz4_reg    <= gz3_reg;
    sat4_reg   <= sat3_reg;
    terms4_reg <= dfe_terms;
    b1_4_reg   <= run_taps_reg[0*TAP_W+:TAP_W];
    b2_4_reg   <= run_taps_reg[1*TAP_W+:TAP_W];
    info4_reg  <= run_info_reg;
  end

  // Two half sums
  reg              v5_reg;
  reg [       2:0] s5_reg;
  reg [   Z_W-1:0] gz5_reg;
  reg              sat5_reg;
  reg [HALF_W-1:0] low_half5_reg;
  reg [HALF_W-1:0] high_half5_reg;
  reg [ TAP_W-1:0] b1_5_reg;
  reg [ TAP_W-1:0] b2_5_reg;
  reg [INFO_W-1:0] info5_reg;
  reg [HALF_W-1:0] low_half;
  reg [HALF_W-1:0] high_half;

  always @(*) begin : half_sums
    integer j;
    low_half  = {HALF_W{1'b0}};
    high_half = {HALF_W{1'b0}};
    for (j = 0; j < 7; j = j + 1) begin
      low_half  = low_half + extend_term(terms4_reg[j*TERM_W+:TERM_W]);
      high_half = high_half + extend_term(terms4_reg[(j+7)*TERM_W+:TERM_W]);
    end
  end

  function automatic [HALF_W-1:0] extend_term;
    input [TERM_W-1:0] term;
    begin
      extend_term = {{(HALF_W - TERM_W) {term[TERM_W-1]}}, term};
    end
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      v5_reg <= 1'b0;
    end else begin
      v5_reg <= v4_reg;
    end
  end

  always @(posedge clk) begin
    s5_reg <= s4_reg;
    gz5_reg <= gz4_reg;
    sat5_reg <= sat4_reg;
    low_half5_reg <= low_half;
    high_half5_reg <= high_half;
    b1_5_reg <= b1_4_reg;
    b2_5_reg <= b2_4_reg;
    info5_reg <= info4_reg;
  end

  // Q = gz minus the terms of b3 to b16, and the term of b2 beside it.
  // Decision n-2 has been in the store since the cycle before, so the term
  // is formed here and the next stage is only a subtraction.
  reg              v6_reg;
  reg [       2:0] s6_reg;
  reg [ SUM_W-1:0] partial6_reg;
  reg              sat6_reg;
  reg [ TAP_W-1:0] b1_6_reg;
  reg [TERM_W-1:0] term_b2_6_reg;
  reg [INFO_W-1:0] info6_reg;
  reg [ DEC_W-1:0] decision_back2;
  reg [TERM_W-1:0] term_b2;

  always @(*) begin : back2_select
    integer k;
    decision_back2 = {DEC_W{1'b0}};
    for (k = 0; k < SYMS; k = k + 1) begin
      if (s5_reg == k[2:0]) begin
        decision_back2 = decision_window[(k+2*SYMS-2)*DEC_W+:DEC_W];
      end
    end
    term_b2 = $signed(b2_5_reg) * $signed(decision_back2);
  end

  always @(posedge clk) begin
    if (rst) begin
      v6_reg <= 1'b0;
    end else begin
      v6_reg <= v5_reg;
    end
  end

  always @(posedge clk) begin
    s6_reg <= s5_reg;
    partial6_reg <= {{(SUM_W - Z_W) {gz5_reg[Z_W-1]}}, gz5_reg} -
        {{(SUM_W - HALF_W) {low_half5_reg[HALF_W-1]}}, low_half5_reg} -
        {{(SUM_W - HALF_W) {high_half5_reg[HALF_W-1]}}, high_half5_reg};
    sat6_reg <= sat5_reg;
    b1_6_reg <= b1_5_reg;
    term_b2_6_reg <= term_b2;
    info6_reg <= info5_reg;
  end

  // P = Q - b2 d(n-2)
  reg              v7_reg;
  reg [       2:0] s7_reg;
  reg [ SUM_W-1:0] partial7_reg;
  reg              sat7_reg;
  reg [ TAP_W-1:0] b1_7_reg;
  reg [INFO_W-1:0] info7_reg;

  always @(posedge clk) begin
    if (rst) begin
      v7_reg <= 1'b0;
    end else begin
      v7_reg <= v6_reg;
    end
  end

  always @(posedge clk) begin
    s7_reg <= s6_reg;
    partial7_reg <= partial6_reg - {{(SUM_W - TERM_W) {term_b2_6_reg[TERM_W-1]}}, term_b2_6_reg};
    sat7_reg <= sat6_reg;
    b1_7_reg <= b1_6_reg;
    info7_reg <= info6_reg;
  end

  // Decision loop, first cycle: y = P - b1 d(n-1). The previous symbol of
  // this phase left the slicer one cycle ago, so its decision comes straight
  // from the slicer register and not through the block's decision store.
  reg              v8_reg;
  reg [       2:0] s8_reg;
  reg [   SUM_W:0] y8_full_reg;
  reg              sat8_reg;
  reg [INFO_W-1:0] info8_reg;
  reg [ DEC_W-1:0] d9_reg;
  reg [ DEC_W-1:0] loop_decision;

  reg [   SUM_W:0] y_loop;

  always @(*) begin
    loop_decision = (s7_reg == 3'd0) ? run_old_reg[(2*SYMS-1)*DEC_W+:DEC_W] : d9_reg;
    y_loop = $signed({partial7_reg[SUM_W-1], partial7_reg}) -
        $signed(b1_7_reg) * $signed(loop_decision);
  end

  always @(posedge clk) begin
    if (rst) begin
      v8_reg <= 1'b0;
    end else begin
      v8_reg <= v7_reg;
    end
  end

  always @(posedge clk) begin
    s8_reg <= s7_reg;
    y8_full_reg <= y_loop;
    sat8_reg <= sat7_reg;
    info8_reg <= info7_reg;
  end

  // Decision loop, second cycle: slicer. Slicing the unsaturated sum gives
  // the same level, because the clamp to the constellation covers it, and
  // keeps the saturation out of the loop.
  reg               v9_reg;
  reg [        2:0] s9_reg;
  reg [    Y_W-1:0] y9_reg;
  reg [  DEC_W-1:0] q9_reg;
  reg               sat9_reg;
  reg [ INFO_W-1:0] info9_reg;
  reg [LEVEL_W-1:0] level_raw;
  reg [LEVEL_W-1:0] level_max;
  reg [  DEC_W-1:0] level;
  reg [  DEC_W-1:0] stored;
  reg [    Y_W-1:0] y_value;
  reg               y_clamped;

  always @(*) begin
    level_raw = {y8_full_reg[SUM_W:`CEC_Y_FRAC+1], 1'b1};
    level_max = ({{(LEVEL_W - 3) {1'b0}}, 3'd4} << info8_reg[INFO_PAM+:2]) -
        {{(LEVEL_W - 1) {1'b0}}, 1'b1};
    if ($signed(level_raw) > $signed(level_max)) begin
      level = level_max[DEC_W-1:0];
    end else if ($signed(level_raw) < -$signed(level_max)) begin
      level = -level_max[DEC_W-1:0];
    end else begin
      level = level_raw[DEC_W-1:0];
    end
    stored = info8_reg[INFO_TRAIN] ? {DEC_W{1'b0}} : level;
    {y_clamped, y_value} = saturate_y(y8_full_reg);
  end

  always @(posedge clk) begin
    if (rst) begin
      v9_reg <= 1'b0;
    end else begin
      v9_reg <= v8_reg;
    end
  end

  always @(posedge clk) begin
    s9_reg <= s8_reg;
    y9_reg <= y_value;
    q9_reg <= level;
    d9_reg <= stored;
    sat9_reg <= sat8_reg | y_clamped;
    info9_reg <= info8_reg;
    if (v8_reg) begin
      current_reg[s8_reg*DEC_W+:DEC_W] <= stored;
    end
  end

  // Error, gradient error and soft value
  reg [          Y_W+1:0] error_full;
  reg [            E_W:0] error_sat;
  reg [           EG_W:0] gradient_error;
  // Rounding drops the low bits, and the top ones only repeat the sign.
  /* verilator lint_off UNUSEDSIGNAL */
  reg [            Y_W:0] soft_full;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [         SOFT_W:0] soft_sat;
  reg                     symbol_sat;
  reg [(SYMS-1)*EG_W-1:0] errors_reg;
  reg                     block_sat_reg;
  reg [              7:0] user;

  always @(*) begin
    error_full = {{2{y9_reg[Y_W-1]}}, y9_reg} -
        {{(Y_W + 2 - DEC_W - `CEC_Y_FRAC) {d9_reg[DEC_W-1]}}, d9_reg, {`CEC_Y_FRAC{1'b0}}};
    error_sat = saturate_e(error_full);
    gradient_error = saturate_eg(error_sat[E_W-1:0]);
    soft_full = ($signed({y9_reg[Y_W-1], y9_reg}) + $signed(
                 {{(Y_W + 1 - `CEC_SOFT_ROUND) {1'b0}}, 1'b1, {(`CEC_SOFT_ROUND - 1) {1'b0}}})) >>>
        `CEC_SOFT_ROUND;
    soft_sat = saturate_soft(soft_full[Y_W-`CEC_SOFT_ROUND:0]);
    symbol_sat = sat9_reg | error_sat[E_W] | gradient_error[EG_W] | soft_sat[SOFT_W];
    user = {1'b0, info9_reg[INFO_TRAIN], symbol_sat, info9_reg[INFO_CLIP], info9_reg[INFO_SEQ+:4]};
  end

  function automatic [E_W:0] saturate_e;
    input [Y_W+1:0] value;
    begin
      if ($signed(value) > $signed({3'b000, {(E_W - 1) {1'b1}}})) begin
        saturate_e = {2'b10, {(E_W - 1) {1'b1}}};
      end else if ($signed(value) < $signed({3'b111, {(E_W - 1) {1'b0}}})) begin
        saturate_e = {2'b11, {(E_W - 1) {1'b0}}};
      end else begin
        saturate_e = {1'b0, value[E_W-1:0]};
      end
    end
  endfunction

  function automatic [EG_W:0] saturate_eg;
    input [E_W-1:0] value;
    begin
      if ($signed(value) > $signed({{(E_W - EG_W + 1) {1'b0}}, {(EG_W - 1) {1'b1}}})) begin
        saturate_eg = {2'b10, {(EG_W - 1) {1'b1}}};
      end else if ($signed(value) < $signed({{(E_W - EG_W + 1) {1'b1}}, {(EG_W - 1) {1'b0}}})) begin
        saturate_eg = {2'b11, {(EG_W - 1) {1'b0}}};
      end else begin
        saturate_eg = {1'b0, value[EG_W-1:0]};
      end
    end
  endfunction

  function automatic [SOFT_W:0] saturate_soft;
    input [Y_W-`CEC_SOFT_ROUND:0] value;
    begin
      if ($signed(value) > $signed({2'b00, {(SOFT_W - 1) {1'b1}}})) begin
        saturate_soft = {2'b10, {(SOFT_W - 1) {1'b1}}};
      end else if ($signed(value) < $signed({2'b11, {(SOFT_W - 1) {1'b0}}})) begin
        saturate_soft = {2'b11, {(SOFT_W - 1) {1'b0}}};
      end else begin
        saturate_soft = {1'b0, value[SOFT_W-1:0]};
      end
    end
  endfunction

  // Beats
  always @(posedge clk) begin
    if (rst) begin
      beat_valid <= 1'b0;
    end else begin
      beat_valid <= v9_reg;
    end
  end

  always @(posedge clk) begin
    if (v9_reg) begin
      beat_data <= {
        user, s9_reg == 3'd7, info9_reg[INFO_PORT+:`CEC_PORT_W], q9_reg, soft_sat[SOFT_W-1:0]
      };
      if (s9_reg != 3'd7) begin
        errors_reg[s9_reg*EG_W+:EG_W] <= gradient_error[EG_W-1:0];
      end
      block_sat_reg <= (block_sat_reg & (s9_reg != 3'd0)) | symbol_sat;
    end
  end

  // Block exit
  wire block_done = v9_reg & (s9_reg == 3'd7);

  always @(posedge clk) begin
    if (rst) begin
      fbw_valid <= 1'b0;
      sat_valid <= 1'b0;
    end else begin
      fbw_valid <= block_done;
      sat_valid <= block_done & (block_sat_reg | symbol_sat);
    end
  end

  always @(posedge clk) begin
    if (block_done) begin
      fbw_port  <= info9_reg[INFO_PORT+:`CEC_PORT_W];
      fbw_mod3  <= info9_reg[INFO_MOD3+:2];
      fbw_dec   <= current_reg;
      fbw_err   <= {gradient_error[EG_W-1:0], errors_reg};
      fbw_marks <= {exit_farend, info9_reg[INFO_CLIP], 1'b0};
      sat_port  <= info9_reg[INFO_PORT+:`CEC_PORT_W];
    end
  end

endmodule
