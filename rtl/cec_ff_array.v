// The feed-forward array filters one block per slot, one coefficient row per
// cycle. Each row word drives eight lanes, one per symbol. Six echo groups and
// two equalizer groups, all of cec_ff_lane_group, take the three multiply
// stages, and the summing stages add each symbol's products into one echo and
// one equalizer accumulator.
// After the slot's last row the block's eight z values leave as one bundle.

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
    output wire [        `CEC_SYMS*`CEC_Z_W-1:0] z_values,
    output wire [        `CEC_SYMS*`CEC_Z_W-1:0] z_est,
    output wire [                 `CEC_SYMS-1:0] z_sat,
    output reg  [                           6:0] lane_count
);

  localparam SYMS = `CEC_SYMS;
  localparam EC_WORDS = `CEC_EC_PER_ROW;
  localparam FF_WORDS = `CEC_FF_PER_ROW;
  localparam EC_GROUP_W = SYMS * `CEC_EC_PROD_W;
  localparam FF_GROUP_W = SYMS * `CEC_FF_PROD_W;

  // Control pipeline: valid, first, last, phase per stage
  localparam STAGES = 5;
  reg  [           STAGES-1:0] valid_pipe_reg;
  reg  [           STAGES-3:0] first_pipe_reg;
  reg  [           STAGES-1:0] last_pipe_reg;
  reg  [           STAGES-1:0] phase_pipe_reg;
  reg  [`CEC_PAM_W*STAGES-1:0] pam_pipe_reg;
  reg  [     `CEC_PAM_W*2-1:0] pam_by_phase_reg;
  reg                          final_valid_reg;
  reg                          final_phase_reg;
  reg  [                  6:0] lane_count_next;
  wire [       `CEC_PAM_W-1:0] row_pam = pam_by_phase_reg[row_phase*`CEC_PAM_W+:`CEC_PAM_W];

  // Load enables and the accumulator select, one copy per group of eight
  // lanes: per row word up to the products, per symbol from the row sums on.
  localparam GROUPS = `CEC_ROW_WORDS;
  reg [GROUPS-1:0] operand_valid_reg;
  reg [GROUPS-1:0] part_valid_reg;
  reg [GROUPS-1:0] product_valid_reg;
  reg [GROUPS-1:0] sum_valid_reg;
  reg [GROUPS-1:0] sum_first_reg;
  reg [GROUPS-1:0] final_take_reg;
  reg [GROUPS-1:0] z_take_reg;

  // Lane groups
  wire [EC_WORDS*EC_GROUP_W-1:0] ec_products;
  wire [FF_WORDS*FF_GROUP_W-1:0] ff_products;

  genvar word;
  generate
    for (word = 0; word < EC_WORDS; word = word + 1) begin : g_echo
      cec_ff_lane_group #(
          .SAMPLE_W(`CEC_TX_W),
          .MULT_W  (`CEC_EC_MULT_W),
          .PROD_W  (`CEC_EC_PROD_W),
          .DROP    (`CEC_EC_DROP),
          .LO_W    (10),
          .KIND    (`CEC_KIND_EC)
      ) u_group (
          .clk          (clk),
          .operand_valid(operand_valid_reg[word]),
          .part_valid   (part_valid_reg[word]),
          .word_kind    (row_kind[word*`CEC_KIND_W+:`CEC_KIND_W]),
          .word         (row_words[word*`CEC_COEF_W+:`CEC_COEF_W]),
          .samples      (win_tx[(5-word)*`CEC_TX_W+:SYMS*`CEC_TX_W]),
          .products     (ec_products[word*EC_GROUP_W+:EC_GROUP_W])
      );
    end

    for (word = 0; word < FF_WORDS; word = word + 1) begin : g_equalizer
      cec_ff_lane_group #(
          .SAMPLE_W(`CEC_RX_W),
          .MULT_W  (`CEC_FF_MULT_W),
          .PROD_W  (`CEC_FF_PROD_W),
          .DROP    (`CEC_FF_DROP),
          .LO_W    (9),
          .KIND    (`CEC_KIND_FF)
      ) u_group (
          .clk          (clk),
          .operand_valid(operand_valid_reg[EC_WORDS+word]),
          .part_valid   (part_valid_reg[EC_WORDS+word]),
          .word_kind    (row_kind[(EC_WORDS+word)*`CEC_KIND_W+:`CEC_KIND_W]),
          .word         (row_words[(EC_WORDS+word)*`CEC_COEF_W+:`CEC_COEF_W]),
          .samples      (win_rx[(1-word)*`CEC_RX_W+:SYMS*`CEC_RX_W]),
          .products     (ff_products[word*FF_GROUP_W+:FF_GROUP_W])
      );
    end
  endgenerate

  // Row sums, accumulators and the z bundle, one summing module per symbol
  genvar symbol;
  generate
    for (symbol = 0; symbol < SYMS; symbol = symbol + 1) begin : g_sum
      wire [EC_WORDS*`CEC_EC_PROD_W-1:0] ec_column;
      wire [FF_WORDS*`CEC_FF_PROD_W-1:0] ff_column;

      for (word = 0; word < EC_WORDS; word = word + 1) begin : g_ec_word
        assign ec_column[word*`CEC_EC_PROD_W+:`CEC_EC_PROD_W] =
            ec_products[word*EC_GROUP_W+symbol*`CEC_EC_PROD_W+:`CEC_EC_PROD_W];
      end
      for (word = 0; word < FF_WORDS; word = word + 1) begin : g_ff_word
        assign ff_column[word*`CEC_FF_PROD_W+:`CEC_FF_PROD_W] =
            ff_products[word*FF_GROUP_W+symbol*`CEC_FF_PROD_W+:`CEC_FF_PROD_W];
      end

      cec_ff_sum u_sum (
          .clk          (clk),
          .ec_products  (ec_column),
          .ff_products  (ff_column),
          .product_valid(product_valid_reg[symbol]),
          .sum_valid    (sum_valid_reg[symbol]),
          .sum_first    (sum_first_reg[symbol]),
          .final_take   (final_take_reg[symbol]),
          .z_take       (z_take_reg[symbol]),
          .slot_pam     (pam_pipe_reg[4*`CEC_PAM_W+:`CEC_PAM_W]),
          .z_value      (z_values[symbol*`CEC_Z_W+:`CEC_Z_W]),
          .z_est        (z_est[symbol*`CEC_Z_W+:`CEC_Z_W]),
          .z_sat        (z_sat[symbol])
      );
    end
  endgenerate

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

  always @(posedge clk) begin
    if (valid_pipe_reg[4] && last_pipe_reg[4]) begin
      final_phase_reg <= phase_pipe_reg[4];
    end
    if (final_valid_reg) begin
      z_phase <= final_phase_reg;
    end
  end

  // Group copies. Each copy sits in its own always block with a keep
  // attribute, because synthesis would otherwise merge the identical flops
  // back into one enable that spans the whole array.
  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_copy
      (* keep *)
      always @(posedge clk) begin
        if (rst) begin
          operand_valid_reg[group] <= 1'b0;
          part_valid_reg[group] <= 1'b0;
          product_valid_reg[group] <= 1'b0;
          sum_valid_reg[group] <= 1'b0;
          final_take_reg[group] <= 1'b0;
          z_take_reg[group] <= 1'b0;
        end else begin
          operand_valid_reg[group] <= row_valid;
          part_valid_reg[group] <= operand_valid_reg[group];
          product_valid_reg[group] <= part_valid_reg[group];
          sum_valid_reg[group] <= product_valid_reg[group];
          final_take_reg[group] <= sum_valid_reg[group] & last_pipe_reg[3];
          z_take_reg[group] <= final_take_reg[group];
        end
      end

      (* keep *)
      always @(posedge clk) begin
        sum_first_reg[group] <= first_pipe_reg[2];
      end
    end
  endgenerate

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
