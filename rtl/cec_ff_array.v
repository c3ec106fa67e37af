// The feed-forward array filters one block per slot, one coefficient row per
// cycle. Each row drives 48 echo lanes and 16 equalizer lanes through a
// three-stage multiply, and per symbol an adder tree feeds one echo and one
// equalizer accumulator. After the slot's last row we round, subtract and
// saturate, and the block's eight z values leave as one bundle.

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
  reg [          EC_WORDS*`CEC_EC_MULT_W-1:0] ec_operand_reg;
  reg [          FF_WORDS*`CEC_FF_MULT_W-1:0] ff_operand_reg;
  reg [            `CEC_TX_WIN*`CEC_TX_W-1:0] tx_window_reg;
  reg [            `CEC_RX_WIN*`CEC_RX_W-1:0] rx_window_reg;

  // Products, two register stages
  reg [EC_WORDS*`CEC_SYMS*`CEC_EC_PROD_W-1:0] ec_product_reg;
  reg [FF_WORDS*`CEC_SYMS*`CEC_FF_PROD_W-1:0] ff_product_reg;
  reg [EC_WORDS*`CEC_SYMS*`CEC_EC_PROD_W-1:0] ec_product_hold_reg;
  reg [FF_WORDS*`CEC_SYMS*`CEC_FF_PROD_W-1:0] ff_product_hold_reg;

  // Row sums and accumulators
  reg [               `CEC_SYMS*EC_SUM_W-1:0] ec_row_sum;
  reg [               `CEC_SYMS*FF_SUM_W-1:0] ff_row_sum;
  reg [               `CEC_SYMS*EC_SUM_W-1:0] ec_sum_reg;
  reg [               `CEC_SYMS*FF_SUM_W-1:0] ff_sum_reg;
  reg [                  `CEC_SYMS*ACC_W-1:0] ec_acc_reg;
  reg [                  `CEC_SYMS*ACC_W-1:0] ff_acc_reg;
  reg [                  `CEC_SYMS*ACC_W-1:0] ec_acc_next;
  reg [                  `CEC_SYMS*ACC_W-1:0] ff_acc_next;

  // Final sums of the finished slot
  reg [                `CEC_SYMS*ROUND_W-1:0] ff_round_reg;
  reg [                  `CEC_SYMS*ACC_W-1:0] ec_final_reg;

  // Control pipeline: valid, first, last, phase per stage
  localparam STAGES = 5;
  reg        [           STAGES-1:0] valid_pipe_reg;
  reg        [           STAGES-2:0] first_pipe_reg;
  reg        [           STAGES-1:0] last_pipe_reg;
  reg        [           STAGES-1:0] phase_pipe_reg;
  reg        [`CEC_PAM_W*STAGES-1:0] pam_pipe_reg;
  reg        [     `CEC_PAM_W*2-1:0] pam_by_phase_reg;
  reg        [       `CEC_PAM_W-1:0] final_pam_reg;
  wire       [       `CEC_PAM_W-1:0] row_pam = pam_by_phase_reg[row_phase*`CEC_PAM_W+:`CEC_PAM_W];

  reg                                final_valid_reg;
  reg                                final_phase_reg;
  reg signed [           DIFF_W-1:0] difference;
  reg signed [           DIFF_W-1:0] estimate;
  reg        [                  6:0] lane_count_next;
  reg        [    `CEC_SYMS*Z_W-1:0] z_values_next;
  reg        [    `CEC_SYMS*Z_W-1:0] z_est_next;
  reg        [        `CEC_SYMS-1:0] z_sat_next;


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

  // Multiply
  always @(posedge clk) begin : lane_multiply
    integer j;
    integer s;
    if (valid_pipe_reg[0]) begin
      for (j = 0; j < EC_WORDS; j = j + 1) begin
        for (s = 0; s < `CEC_SYMS; s = s + 1) begin
          ec_product_reg[(j*`CEC_SYMS+s)*`CEC_EC_PROD_W+:`CEC_EC_PROD_W] <=
              $signed(tx_window_reg[(s-j+5)*`CEC_TX_W+:`CEC_TX_W]) *
              $signed(ec_operand_reg[j*`CEC_EC_MULT_W+:`CEC_EC_MULT_W]);
        end
      end
      for (j = 0; j < FF_WORDS; j = j + 1) begin
        for (s = 0; s < `CEC_SYMS; s = s + 1) begin
          ff_product_reg[(j*`CEC_SYMS+s)*`CEC_FF_PROD_W+:`CEC_FF_PROD_W] <=
              $signed(rx_window_reg[(s-j+1)*`CEC_RX_W+:`CEC_RX_W]) *
              $signed(ff_operand_reg[j*`CEC_FF_MULT_W+:`CEC_FF_MULT_W]);
        end
      end
    end
    if (valid_pipe_reg[1]) begin
      ec_product_hold_reg <= ec_product_reg;
      ff_product_hold_reg <= ff_product_reg;
    end
  end

  // Adder trees, one per symbol and filter
  always @(*) begin : adder_tree
    integer j;
    integer s;
    ec_row_sum = {`CEC_SYMS * EC_SUM_W{1'b0}};
    ff_row_sum = {`CEC_SYMS * FF_SUM_W{1'b0}};
    for (s = 0; s < `CEC_SYMS; s = s + 1) begin
      for (j = 0; j < EC_WORDS; j = j + 1) begin
        ec_row_sum[s*EC_SUM_W+:EC_SUM_W] = ec_row_sum[s*EC_SUM_W+:EC_SUM_W] +
            ec_extend(ec_product_hold_reg, j, s);
      end
      for (j = 0; j < FF_WORDS; j = j + 1) begin
        ff_row_sum[s*FF_SUM_W+:FF_SUM_W] = ff_row_sum[s*FF_SUM_W+:FF_SUM_W] +
            ff_extend(ff_product_hold_reg, j, s);
      end
    end
  end

  always @(posedge clk) begin
    if (valid_pipe_reg[2]) begin
      ec_sum_reg <= ec_row_sum;
      ff_sum_reg <= ff_row_sum;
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
      if (first_pipe_reg[3]) begin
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

  always @(posedge clk) begin
    if (valid_pipe_reg[3]) begin
      ec_acc_reg <= ec_acc_next;
      ff_acc_reg <= ff_acc_next;
    end
  end

  // Final-sum register, so that the next slot's first row can reload the
  // accumulators in the cycle right after this slot's last row
  always @(posedge clk) begin : final_sum
    integer s;
    if (valid_pipe_reg[4] && last_pipe_reg[4]) begin
      for (s = 0; s < `CEC_SYMS; s = s + 1) begin
        ff_round_reg[s*ROUND_W+:ROUND_W] <= round_sum(ff_acc_reg[s*ACC_W+:ACC_W]);
        ec_final_reg[s*ACC_W+:ACC_W] <= ec_acc_reg[s*ACC_W+:ACC_W];
      end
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

  always @(posedge clk) begin
    if (final_valid_reg) begin
      z_values <= z_values_next;
      z_est <= z_est_next;
      z_sat <= z_sat_next;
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
    first_pipe_reg <= {first_pipe_reg[STAGES-3:0], row_first};
    last_pipe_reg  <= {last_pipe_reg[STAGES-2:0], row_last};
    phase_pipe_reg <= {phase_pipe_reg[STAGES-2:0], row_phase};
    pam_pipe_reg   <= {pam_pipe_reg[`CEC_PAM_W*(STAGES-1)-1:0], row_pam};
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
