// The feed-forward array filters one block per slot, one coefficient row per
// cycle. Each row drives 48 echo lanes and 16 equalizer lanes through a
// three-stage multiply (operands, two partial products, their sum), and per
// symbol an adder tree feeds one echo and one equalizer accumulator. After the
// slot's last row we round, subtract and saturate, and the block's eight z
// values leave as one bundle.

`include "cec_defs.vh"

module cec_ff_array (
    input  wire                                  clk,
    input  wire                                  rst,
    input  wire                                  slot_valid,
    // Only the PAM code and phase of the descriptor are used here.
    // verilator lint_off UNUSEDSIGNAL
    input  wire [               `CEC_DESC_W-1:0] slot_desc,
    // verilator lint_on UNUSEDSIGNAL
    input  wire                                  row_valid,
    input  wire                                  row_first,
    input  wire                                  row_last,
    input  wire                                  row_phase,
    input  wire [`CEC_ROW_WORDS*`CEC_KIND_W-1:0] row_kind,
    input  wire [`CEC_ROW_WORDS*`CEC_COEF_W-1:0] row_words,
    input  wire [     `CEC_TX_WIN*`CEC_TX_W-1:0] win_tx,
    input  wire [     `CEC_RX_WIN*`CEC_RX_W-1:0] win_rx,
    output reg                                   z_valid,
    output reg                                   z_phase,
    output reg  [        `CEC_SYMS*`CEC_Z_W-1:0] z_values,
    output reg  [        `CEC_SYMS*`CEC_Z_W-1:0] z_est,
    output reg  [                 `CEC_SYMS-1:0] z_sat,
    output reg  [                           6:0] lane_count
);

  localparam EC_WORDS = `CEC_EC_PER_ROW;
  localparam FF_WORDS = `CEC_FF_PER_ROW;
  localparam EC_SUM_W = `CEC_EC_PROD_W + 3;
  localparam FF_SUM_W = `CEC_FF_PROD_W + 1;
  localparam ACC_W = `CEC_ACC_W;
  localparam ROUND_W = ACC_W - `CEC_FF_ROUND;
  localparam DIFF_W = ACC_W + 1;
  localparam Z_W = `CEC_Z_W;
  localparam signed [DIFF_W-1:0] Z_MAX = (1 <<< (Z_W - 1)) - 1;
  localparam signed [DIFF_W-1:0] Z_MIN = -(1 <<< (Z_W - 1));

  // Lane operands
  reg [EC_WORDS*`CEC_EC_MULT_W-1:0] ec_operand_reg;
  reg [FF_WORDS*`CEC_FF_MULT_W-1:0] ff_operand_reg;
  reg [  `CEC_TX_WIN*`CEC_TX_W-1:0] tx_window_reg;
  reg [  `CEC_RX_WIN*`CEC_RX_W-1:0] rx_window_reg;

  // Partial products: the coefficient operand is split into an unsigned low
  // part and a signed high part
  localparam EC_LO_W = 10;
  localparam EC_HI_W = `CEC_EC_MULT_W - EC_LO_W;
  localparam EC_PLO_W = `CEC_TX_W + EC_LO_W + 1;
  localparam EC_PHI_W = `CEC_TX_W + EC_HI_W;
  localparam FF_LO_W = 9;
  localparam FF_HI_W = `CEC_FF_MULT_W - FF_LO_W;
  localparam FF_PLO_W = `CEC_RX_W + FF_LO_W + 1;
  localparam FF_PHI_W = `CEC_RX_W + FF_HI_W;

  wire [      EC_WORDS*`CEC_SYMS*EC_PLO_W-1:0] ec_part_lo_next;
  wire [      EC_WORDS*`CEC_SYMS*EC_PHI_W-1:0] ec_part_hi_next;
  wire [      FF_WORDS*`CEC_SYMS*FF_PLO_W-1:0] ff_part_lo_next;
  wire [      FF_WORDS*`CEC_SYMS*FF_PHI_W-1:0] ff_part_hi_next;
  reg  [      EC_WORDS*`CEC_SYMS*EC_PLO_W-1:0] ec_part_lo_reg;
  reg  [      EC_WORDS*`CEC_SYMS*EC_PHI_W-1:0] ec_part_hi_reg;
  reg  [      FF_WORDS*`CEC_SYMS*FF_PLO_W-1:0] ff_part_lo_reg;
  reg  [      FF_WORDS*`CEC_SYMS*FF_PHI_W-1:0] ff_part_hi_reg;

  // Products
  wire [EC_WORDS*`CEC_SYMS*`CEC_EC_PROD_W-1:0] ec_product_next;
  wire [FF_WORDS*`CEC_SYMS*`CEC_FF_PROD_W-1:0] ff_product_next;
  reg  [EC_WORDS*`CEC_SYMS*`CEC_EC_PROD_W-1:0] ec_product_reg;
  reg  [FF_WORDS*`CEC_SYMS*`CEC_FF_PROD_W-1:0] ff_product_reg;

  // Row sums and accumulators
  reg  [               `CEC_SYMS*EC_SUM_W-1:0] ec_row_sum;
  reg  [               `CEC_SYMS*FF_SUM_W-1:0] ff_row_sum;
  reg  [               `CEC_SYMS*EC_SUM_W-1:0] ec_sum_reg;
  reg  [               `CEC_SYMS*FF_SUM_W-1:0] ff_sum_reg;
  reg  [                  `CEC_SYMS*ACC_W-1:0] ec_acc_reg;
  reg  [                  `CEC_SYMS*ACC_W-1:0] ff_acc_reg;
  reg  [                  `CEC_SYMS*ACC_W-1:0] ec_acc_next;
  reg  [                  `CEC_SYMS*ACC_W-1:0] ff_acc_next;

  // Final sums of the finished slot
  reg  [                `CEC_SYMS*ROUND_W-1:0] ff_round_reg;
  reg  [                  `CEC_SYMS*ACC_W-1:0] ec_final_reg;

  // Control pipeline: valid, first, last, phase per stage
  localparam STAGES = 5;
  reg  [           STAGES-1:0] valid_pipe_reg;
  reg  [           STAGES-3:0] first_pipe_reg;
  reg  [           STAGES-1:0] last_pipe_reg;
  reg  [           STAGES-1:0] phase_pipe_reg;
  reg  [`CEC_PAM_W*STAGES-1:0] pam_pipe_reg;
  reg  [     `CEC_PAM_W*2-1:0] pam_by_phase_reg;
  reg  [       `CEC_PAM_W-1:0] final_pam_reg;
  wire [       `CEC_PAM_W-1:0] row_pam = pam_by_phase_reg[row_phase*`CEC_PAM_W+:`CEC_PAM_W];

  // Load enables and the accumulator select, one copy per group of eight
  // lanes: per row word up to the products, per symbol from the row sums on.
  // Each copy follows the control pipeline above, so no enable net spans the
  // whole array.
  localparam GROUPS = `CEC_ROW_WORDS;
  reg        [       GROUPS-1:0] operand_valid_reg;
  reg        [       GROUPS-1:0] part_valid_reg;
  reg        [       GROUPS-1:0] product_valid_reg;
  reg        [       GROUPS-1:0] sum_valid_reg;
  reg        [       GROUPS-1:0] sum_first_reg;
  reg        [       GROUPS-1:0] final_take_reg;
  reg        [       GROUPS-1:0] z_take_reg;

  reg                            final_valid_reg;
  reg                            final_phase_reg;
  reg signed [       DIFF_W-1:0] difference;
  reg signed [       DIFF_W-1:0] estimate;
  reg        [              6:0] lane_count_next;
  reg        [`CEC_SYMS*Z_W-1:0] z_values_next;
  reg        [`CEC_SYMS*Z_W-1:0] z_est_next;
  reg        [    `CEC_SYMS-1:0] z_sat_next;


  // Operand capture
  always @(posedge clk) begin : operand_capture
    integer j;
    if (row_valid) begin
      for (j = 0; j < EC_WORDS; j = j + 1) begin
        if (row_kind[j*`CEC_KIND_W+:`CEC_KIND_W] == `CEC_KIND_EC) begin
          ec_operand_reg[j*`CEC_EC_MULT_W+:`CEC_EC_MULT_W] <=
              row_words[j*`CEC_COEF_W+`CEC_EC_DROP+:`CEC_EC_MULT_W];
        end else begin
          ec_operand_reg[j*`CEC_EC_MULT_W+:`CEC_EC_MULT_W] <= {`CEC_EC_MULT_W{1'b0}};
        end
      end
      for (j = 0; j < FF_WORDS; j = j + 1) begin
        if (row_kind[(EC_WORDS+j)*`CEC_KIND_W+:`CEC_KIND_W] == `CEC_KIND_FF) begin
          ff_operand_reg[j*`CEC_FF_MULT_W+:`CEC_FF_MULT_W] <=
              row_words[(EC_WORDS+j)*`CEC_COEF_W+`CEC_FF_DROP+:`CEC_FF_MULT_W];
        end else begin
          ff_operand_reg[j*`CEC_FF_MULT_W+:`CEC_FF_MULT_W] <= {`CEC_FF_MULT_W{1'b0}};
        end
      end
      tx_window_reg <= win_tx;
      rx_window_reg <= win_rx;
    end
  end

  // Partial products and products
  genvar lane_word;
  genvar lane_symbol;
  generate
    for (lane_word = 0; lane_word < EC_WORDS; lane_word = lane_word + 1) begin : g_ec_word
      for (lane_symbol = 0; lane_symbol < `CEC_SYMS; lane_symbol = lane_symbol + 1) begin : g_lane
        localparam LANE = lane_word * `CEC_SYMS + lane_symbol;
        wire signed [`CEC_TX_W-1:0] level = tx_window_reg[(lane_symbol-lane_word+5)*`CEC_TX_W+:`CEC_TX_W];
        wire [`CEC_EC_MULT_W-1:0] operand = ec_operand_reg[lane_word*`CEC_EC_MULT_W+:`CEC_EC_MULT_W];
        wire signed [EC_PLO_W-1:0] level_lo = {
          {(EC_PLO_W - `CEC_TX_W) {level[`CEC_TX_W-1]}}, level
        };
        wire signed [EC_PLO_W-1:0] operand_lo = {
          {(EC_PLO_W - EC_LO_W) {1'b0}}, operand[EC_LO_W-1:0]
        };
        wire signed [EC_PHI_W-1:0] level_hi = {
          {(EC_PHI_W - `CEC_TX_W) {level[`CEC_TX_W-1]}}, level
        };
        wire signed [EC_PHI_W-1:0] operand_hi = {
          {(EC_PHI_W - EC_HI_W) {operand[`CEC_EC_MULT_W-1]}}, operand[EC_LO_W+:EC_HI_W]
        };
        wire [EC_PLO_W-1:0] part_lo = ec_part_lo_reg[LANE*EC_PLO_W+:EC_PLO_W];
        wire [EC_PHI_W-1:0] part_hi = ec_part_hi_reg[LANE*EC_PHI_W+:EC_PHI_W];

        assign ec_part_lo_next[LANE*EC_PLO_W+:EC_PLO_W] = level_lo * operand_lo;
        assign ec_part_hi_next[LANE*EC_PHI_W+:EC_PHI_W] = level_hi * operand_hi;
        assign ec_product_next[LANE*`CEC_EC_PROD_W+:`CEC_EC_PROD_W] = {part_hi, {EC_LO_W{1'b0}}} +
            {{(`CEC_EC_PROD_W - EC_PLO_W) {part_lo[EC_PLO_W-1]}}, part_lo};
      end

      always @(posedge clk) begin
        if (operand_valid_reg[lane_word]) begin
          ec_part_lo_reg[lane_word*`CEC_SYMS*EC_PLO_W+:`CEC_SYMS*EC_PLO_W] <=
              ec_part_lo_next[lane_word*`CEC_SYMS*EC_PLO_W+:`CEC_SYMS*EC_PLO_W];
          ec_part_hi_reg[lane_word*`CEC_SYMS*EC_PHI_W+:`CEC_SYMS*EC_PHI_W] <=
              ec_part_hi_next[lane_word*`CEC_SYMS*EC_PHI_W+:`CEC_SYMS*EC_PHI_W];
        end
        if (part_valid_reg[lane_word]) begin
          ec_product_reg[lane_word*`CEC_SYMS*`CEC_EC_PROD_W+:`CEC_SYMS*`CEC_EC_PROD_W] <=
              ec_product_next[lane_word*`CEC_SYMS*`CEC_EC_PROD_W+:`CEC_SYMS*`CEC_EC_PROD_W];
        end
      end
    end

    for (lane_word = 0; lane_word < FF_WORDS; lane_word = lane_word + 1) begin : g_ff_word
      for (lane_symbol = 0; lane_symbol < `CEC_SYMS; lane_symbol = lane_symbol + 1) begin : g_lane
        localparam LANE = lane_word * `CEC_SYMS + lane_symbol;
        wire signed [`CEC_RX_W-1:0] sample = rx_window_reg[(lane_symbol-lane_word+1)*`CEC_RX_W+:`CEC_RX_W];
        wire [`CEC_FF_MULT_W-1:0] operand = ff_operand_reg[lane_word*`CEC_FF_MULT_W+:`CEC_FF_MULT_W];
        wire signed [FF_PLO_W-1:0] sample_lo = {
          {(FF_PLO_W - `CEC_RX_W) {sample[`CEC_RX_W-1]}}, sample
        };
        wire signed [FF_PLO_W-1:0] operand_lo = {
          {(FF_PLO_W - FF_LO_W) {1'b0}}, operand[FF_LO_W-1:0]
        };
        wire signed [FF_PHI_W-1:0] sample_hi = {
          {(FF_PHI_W - `CEC_RX_W) {sample[`CEC_RX_W-1]}}, sample
        };
        wire signed [FF_PHI_W-1:0] operand_hi = {
          {(FF_PHI_W - FF_HI_W) {operand[`CEC_FF_MULT_W-1]}}, operand[FF_LO_W+:FF_HI_W]
        };
        wire [FF_PLO_W-1:0] part_lo = ff_part_lo_reg[LANE*FF_PLO_W+:FF_PLO_W];
        wire [FF_PHI_W-1:0] part_hi = ff_part_hi_reg[LANE*FF_PHI_W+:FF_PHI_W];

        assign ff_part_lo_next[LANE*FF_PLO_W+:FF_PLO_W] = sample_lo * operand_lo;
        assign ff_part_hi_next[LANE*FF_PHI_W+:FF_PHI_W] = sample_hi * operand_hi;
        assign ff_product_next[LANE*`CEC_FF_PROD_W+:`CEC_FF_PROD_W] = {part_hi, {FF_LO_W{1'b0}}} +
            {{(`CEC_FF_PROD_W - FF_PLO_W) {part_lo[FF_PLO_W-1]}}, part_lo};
      end

      always @(posedge clk) begin
        if (operand_valid_reg[EC_WORDS+lane_word]) begin
          ff_part_lo_reg[lane_word*`CEC_SYMS*FF_PLO_W+:`CEC_SYMS*FF_PLO_W] <=
              ff_part_lo_next[lane_word*`CEC_SYMS*FF_PLO_W+:`CEC_SYMS*FF_PLO_W];
          ff_part_hi_reg[lane_word*`CEC_SYMS*FF_PHI_W+:`CEC_SYMS*FF_PHI_W] <=
              ff_part_hi_next[lane_word*`CEC_SYMS*FF_PHI_W+:`CEC_SYMS*FF_PHI_W];
        end
        if (part_valid_reg[EC_WORDS+lane_word]) begin
          ff_product_reg[lane_word*`CEC_SYMS*`CEC_FF_PROD_W+:`CEC_SYMS*`CEC_FF_PROD_W] <=
              ff_product_next[lane_word*`CEC_SYMS*`CEC_FF_PROD_W+:`CEC_SYMS*`CEC_FF_PROD_W];
        end
      end
    end
  endgenerate

  // Adder trees, one per symbol and filter
  always @(*) begin : adder_tree
    integer j;
    integer s;
    ec_row_sum = {`CEC_SYMS * EC_SUM_W{1'b0}};
    ff_row_sum = {`CEC_SYMS * FF_SUM_W{1'b0}};
    for (s = 0; s < `CEC_SYMS; s = s + 1) begin
      for (j = 0; j < EC_WORDS; j = j + 1) begin
        ec_row_sum[s*EC_SUM_W+:EC_SUM_W] = ec_row_sum[s*EC_SUM_W+:EC_SUM_W] +
            ec_extend(ec_product_reg, j, s);
      end
      for (j = 0; j < FF_WORDS; j = j + 1) begin
        ff_row_sum[s*FF_SUM_W+:FF_SUM_W] = ff_row_sum[s*FF_SUM_W+:FF_SUM_W] +
            ff_extend(ff_product_reg, j, s);
      end
    end
  end

  always @(posedge clk) begin : row_sum_load
    integer s;
    for (s = 0; s < `CEC_SYMS; s = s + 1) begin
      if (product_valid_reg[s]) begin
        ec_sum_reg[s*EC_SUM_W+:EC_SUM_W] <= ec_row_sum[s*EC_SUM_W+:EC_SUM_W];
        ff_sum_reg[s*FF_SUM_W+:FF_SUM_W] <= ff_row_sum[s*FF_SUM_W+:FF_SUM_W];
      end
    end
  end

  function automatic [EC_SUM_W-1:0] ec_extend;
    input [EC_WORDS*`CEC_SYMS*`CEC_EC_PROD_W-1:0] products;
    input integer word;
    input integer symbol;
    reg [`CEC_EC_PROD_W-1:0] product;
    begin
      product   = products[(word*`CEC_SYMS+symbol)*`CEC_EC_PROD_W+:`CEC_EC_PROD_W];
      ec_extend = {{(EC_SUM_W - `CEC_EC_PROD_W) {product[`CEC_EC_PROD_W-1]}}, product};
    end
  endfunction

  function automatic [FF_SUM_W-1:0] ff_extend;
    input [FF_WORDS*`CEC_SYMS*`CEC_FF_PROD_W-1:0] products;
    input integer word;
    input integer symbol;
    reg [`CEC_FF_PROD_W-1:0] product;
    begin
      product   = products[(word*`CEC_SYMS+symbol)*`CEC_FF_PROD_W+:`CEC_FF_PROD_W];
      ff_extend = {{(FF_SUM_W - `CEC_FF_PROD_W) {product[`CEC_FF_PROD_W-1]}}, product};
    end
  endfunction

  // Accumulate
  always @(*) begin : accumulate
    integer s;
    for (s = 0; s < `CEC_SYMS; s = s + 1) begin
      if (sum_first_reg[s]) begin
        ec_acc_next[s*ACC_W+:ACC_W] = {
          {(ACC_W - EC_SUM_W) {ec_sum_reg[s*EC_SUM_W+EC_SUM_W-1]}}, ec_sum_reg[s*EC_SUM_W+:EC_SUM_W]
        };
        ff_acc_next[s*ACC_W+:ACC_W] = {
          {(ACC_W - FF_SUM_W) {ff_sum_reg[s*FF_SUM_W+FF_SUM_W-1]}}, ff_sum_reg[s*FF_SUM_W+:FF_SUM_W]
        };
      end else begin
        ec_acc_next[s*ACC_W+:ACC_W] = ec_acc_reg[s*ACC_W+:ACC_W] +
            {{(ACC_W - EC_SUM_W) {ec_sum_reg[s*EC_SUM_W+EC_SUM_W-1]}},
             ec_sum_reg[s*EC_SUM_W+:EC_SUM_W]};
        ff_acc_next[s*ACC_W+:ACC_W] = ff_acc_reg[s*ACC_W+:ACC_W] +
            {{(ACC_W - FF_SUM_W) {ff_sum_reg[s*FF_SUM_W+FF_SUM_W-1]}},
             ff_sum_reg[s*FF_SUM_W+:FF_SUM_W]};
      end
    end
  end

  always @(posedge clk) begin : acc_load
    integer s;
    for (s = 0; s < `CEC_SYMS; s = s + 1) begin
      if (sum_valid_reg[s]) begin
        ec_acc_reg[s*ACC_W+:ACC_W] <= ec_acc_next[s*ACC_W+:ACC_W];
        ff_acc_reg[s*ACC_W+:ACC_W] <= ff_acc_next[s*ACC_W+:ACC_W];
      end
    end
  end

  // Final-sum register, so that the next slot's first row can reload the
  // accumulators in the cycle right after this slot's last row
  always @(posedge clk) begin : final_sum
    integer s;
    for (s = 0; s < `CEC_SYMS; s = s + 1) begin
      if (final_take_reg[s]) begin
        ff_round_reg[s*ROUND_W+:ROUND_W] <= round_sum(ff_acc_reg[s*ACC_W+:ACC_W]);
        ec_final_reg[s*ACC_W+:ACC_W] <= ec_acc_reg[s*ACC_W+:ACC_W];
      end
    end
    if (valid_pipe_reg[4] && last_pipe_reg[4]) begin
      final_phase_reg <= phase_pipe_reg[4];
      final_pam_reg   <= pam_pipe_reg[4*`CEC_PAM_W+:`CEC_PAM_W];
    end
  end

  function automatic [ROUND_W-1:0] round_sum;
    input [ACC_W-1:0] value;
    // The rounding drops the low bits, and the top bit is a plain sign copy.
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed [ACC_W:0] biased;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      biased = $signed({value[ACC_W-1], value}) + (1 <<< (`CEC_FF_ROUND - 1));
      round_sum = biased[`CEC_FF_ROUND+:ROUND_W];
    end
  endfunction

  // Echo taps are scaled by the PAM order, so the estimate drops P bits
  function automatic signed [DIFF_W-1:0] round_echo;
    input [ACC_W-1:0] value;
    input [`CEC_PAM_W-1:0] pam;
    reg signed [DIFF_W-1:0] wide;
    begin
      wide = $signed({{(DIFF_W - ACC_W) {value[ACC_W-1]}}, value});
      case (pam)
        2'd0: round_echo = wide;
        2'd1: round_echo = (wide + 1) >>> 1;
        2'd2: round_echo = (wide + 2) >>> 2;
        default: round_echo = (wide + 4) >>> 3;
      endcase
    end
  endfunction

  // Subtract and saturate
  always @(*) begin : saturate
    integer s;
    z_values_next = {`CEC_SYMS * Z_W{1'b0}};
    z_est_next = {`CEC_SYMS * Z_W{1'b0}};
    z_sat_next = {`CEC_SYMS{1'b0}};
    for (s = 0; s < `CEC_SYMS; s = s + 1) begin
      estimate = round_echo(ec_final_reg[s*ACC_W+:ACC_W], final_pam_reg);
      difference = {{(DIFF_W - ROUND_W) {ff_round_reg[s*ROUND_W+ROUND_W-1]}},
                    ff_round_reg[s*ROUND_W+:ROUND_W]} - estimate;
      if (difference > Z_MAX) begin
        z_values_next[s*Z_W+:Z_W] = Z_MAX[Z_W-1:0];
        z_sat_next[s] = 1'b1;
      end else if (difference < Z_MIN) begin
        z_values_next[s*Z_W+:Z_W] = Z_MIN[Z_W-1:0];
        z_sat_next[s] = 1'b1;
      end else begin
        z_values_next[s*Z_W+:Z_W] = difference[Z_W-1:0];
      end
      if (estimate > Z_MAX) begin
        z_est_next[s*Z_W+:Z_W] = Z_MAX[Z_W-1:0];
        z_sat_next[s] = 1'b1;
      end else if (estimate < Z_MIN) begin
        z_est_next[s*Z_W+:Z_W] = Z_MIN[Z_W-1:0];
        z_sat_next[s] = 1'b1;
      end else begin
        z_est_next[s*Z_W+:Z_W] = estimate[Z_W-1:0];
      end
    end
  end

  always @(posedge clk) begin : z_load
    integer s;
    for (s = 0; s < `CEC_SYMS; s = s + 1) begin
      if (z_take_reg[s]) begin
        z_values[s*Z_W+:Z_W] <= z_values_next[s*Z_W+:Z_W];
        z_est[s*Z_W+:Z_W] <= z_est_next[s*Z_W+:Z_W];
        z_sat[s] <= z_sat_next[s];
      end
    end
    if (final_valid_reg) begin
      z_phase <= final_phase_reg;
    end
  end

  // Control pipeline
  always @(posedge clk) begin
    if (rst) begin
      valid_pipe_reg <= {STAGES{1'b0}};
      final_valid_reg <= 1'b0;
      z_valid <= 1'b0;
    end else begin
      valid_pipe_reg <= {valid_pipe_reg[STAGES-2:0], row_valid};
      final_valid_reg <= valid_pipe_reg[4] & last_pipe_reg[4];
      z_valid <= final_valid_reg;
    end
  end

  always @(posedge clk) begin
    first_pipe_reg <= {first_pipe_reg[STAGES-4:0], row_first};
    last_pipe_reg  <= {last_pipe_reg[STAGES-2:0], row_last};
    phase_pipe_reg <= {phase_pipe_reg[STAGES-2:0], row_phase};
    pam_pipe_reg   <= {pam_pipe_reg[`CEC_PAM_W*(STAGES-1)-1:0], row_pam};
  end

  // Group copies
  always @(posedge clk) begin
    if (rst) begin
      operand_valid_reg <= {GROUPS{1'b0}};
      part_valid_reg <= {GROUPS{1'b0}};
      product_valid_reg <= {GROUPS{1'b0}};
      sum_valid_reg <= {GROUPS{1'b0}};
      final_take_reg <= {GROUPS{1'b0}};
      z_take_reg <= {GROUPS{1'b0}};
    end else begin
      operand_valid_reg <= {GROUPS{row_valid}};
      part_valid_reg <= operand_valid_reg;
      product_valid_reg <= part_valid_reg;
      sum_valid_reg <= product_valid_reg;
      final_take_reg <= sum_valid_reg & {GROUPS{last_pipe_reg[3]}};
      z_take_reg <= final_take_reg;
    end
  end

  always @(posedge clk) begin
    sum_first_reg <= {GROUPS{first_pipe_reg[2]}};
  end

  // PAM code of each phase's slot. The next slot of the same phase starts at
  // least 16 cycles later, after this slot's rows have left the row bus.

  always @(posedge clk) begin
    if (rst) begin
      pam_by_phase_reg <= {2 * `CEC_PAM_W{1'b0}};
    end else if (slot_valid && !slot_desc[`CEC_DESC_HIST_ONLY]) begin
      pam_by_phase_reg[slot_desc[`CEC_DESC_PHASE]*`CEC_PAM_W+:`CEC_PAM_W] <= slot_desc[`CEC_CFG_PAM];
    end
  end

  // Productive lanes
  always @(*) begin : lane_count_sum
    integer j;
    lane_count_next = 7'd0;
    for (j = 0; j < EC_WORDS; j = j + 1) begin
      if (row_kind[j*`CEC_KIND_W+:`CEC_KIND_W] == `CEC_KIND_EC) begin
        lane_count_next = lane_count_next + 7'd8;
      end
    end
    for (j = 0; j < FF_WORDS; j = j + 1) begin
      if (row_kind[(EC_WORDS+j)*`CEC_KIND_W+:`CEC_KIND_W] == `CEC_KIND_FF) begin
        lane_count_next = lane_count_next + 7'd8;
      end
    end
    lane_count = row_valid ? lane_count_next : 7'd0;
  end

endmodule
