// The adaptation unit applies the delayed block LMS update to every coefficient
// row between the row bus and its write-back, using the errors, windows and
// decisions of the port's previous block. The 32 lanes form eight words times
// four error products per cycle, so at decimation code 0 a row takes two lane
// passes and the second row of each read pair is held. Rows that finish early
// wait in a short exit line, so every write-back lands exactly WB_DELAY cycles
// after its read. The lane sources, the gradient sums, the word updates and the
// exit line are submodules, and this module only connects them.

`include "cec_defs.vh"

module cec_adapt (
    input  wire                                  clk,
    input  wire                                  rst,
    input  wire                                  slot_valid,
    input  wire [               `CEC_DESC_W-1:0] slot_desc,
    input  wire                                  row_valid,
    // Framing is implied by the row timing, and only the row parity matters.
    // verilator lint_off UNUSEDSIGNAL
    input  wire                                  row_first,
    input  wire                                  row_last,
    // verilator lint_on UNUSEDSIGNAL
    input  wire                                  row_phase,
    input  wire [                `CEC_ROW_W-1:0] row_index,
    input  wire [          `CEC_POOL_ADDR_W-1:0] row_addr,
    input  wire [`CEC_ROW_WORDS*`CEC_KIND_W-1:0] row_kind,
    input  wire [          `CEC_ROW_WORDS*4-1:0] row_fb_idx,
    input  wire [`CEC_ROW_WORDS*`CEC_COEF_W-1:0] row_words,
    input  wire [     `CEC_TX_WIN*`CEC_TX_W-1:0] win_tx_grad,
    input  wire [     `CEC_RX_WIN*`CEC_RX_W-1:0] win_rx_grad,
    input  wire                                  fbs_valid,
    input  wire                                  fbs_phase,
    input  wire [                `CEC_FBS_W-1:0] fbs_data,
    output wire                                  wb_valid,
    output wire [          `CEC_POOL_ADDR_W-1:0] wb_addr,
    output wire [`CEC_ROW_WORDS*`CEC_COEF_W-1:0] wb_words,
    output wire [            `CEC_ROW_WORDS-1:0] wb_mask,
    output wire                                  sat_valid,
    output wire [               `CEC_PORT_W-1:0] sat_port
);

  localparam WORDS = `CEC_ROW_WORDS;
  localparam EC_WORDS = `CEC_EC_PER_ROW;
  localparam LANES = `CEC_GRAD_LANES / `CEC_ROW_WORDS;
  localparam TX_W = `CEC_TX_W;
  localparam RX_W = `CEC_RX_W;
  localparam COEF_W = `CEC_COEF_W;
  localparam SHIFT_W = `CEC_SHIFT_W;
  localparam GRAD_W = `CEC_GRAD_W;

  // Lane sources
  wire [LANES*`CEC_GERR_W-1:0] lane_err;
  wire [EC_WORDS*LANES*TX_W-1:0] regr_narrow;
  wire [(WORDS-EC_WORDS)*LANES*RX_W-1:0] regr_wide;
  wire [WORDS-1:0] accumulate;
  wire [WORDS*COEF_W-1:0] old_words;
  wire [WORDS*SHIFT_W-1:0] update_step;
  wire [`CEC_LEAK_W-1:0] update_leak;
  wire [WORDS-1:0] update_negate;
  wire pass_last;
  wire [1:0] pass_extra;
  wire [`CEC_POOL_ADDR_W-1:0] pass_addr;
  wire [WORDS-1:0] pass_write;
  wire [`CEC_PORT_W-1:0] pass_port;

  cec_adapt_source u_source (
      .clk          (clk),
      .rst          (rst),
      .slot_valid   (slot_valid),
      .slot_desc    (slot_desc),
      .row_valid    (row_valid),
      .row_phase    (row_phase),
      .row_index    (row_index),
      .row_addr     (row_addr),
      .row_kind     (row_kind),
      .row_fb_idx   (row_fb_idx),
      .row_words    (row_words),
      .win_tx_grad  (win_tx_grad),
      .win_rx_grad  (win_rx_grad),
      .fbs_valid    (fbs_valid),
      .fbs_phase    (fbs_phase),
      .fbs_data     (fbs_data),
      .lane_err     (lane_err),
      .regr_narrow  (regr_narrow),
      .regr_wide    (regr_wide),
      .accumulate   (accumulate),
      .old_words    (old_words),
      .update_step  (update_step),
      .update_leak  (update_leak),
      .update_negate(update_negate),
      .pass_last    (pass_last),
      .pass_extra   (pass_extra),
      .pass_addr    (pass_addr),
      .pass_write   (pass_write),
      .pass_port    (pass_port)
  );

  // Gradient sums and word updates
  wire [WORDS*GRAD_W-1:0] word_grad;
  wire [WORDS*COEF_W-1:0] new_words;
  wire [WORDS-1:0] new_clamped;

  genvar w;
  generate
    for (w = 0; w < WORDS; w = w + 1) begin : g_word
      if (w < EC_WORDS) begin : g_narrow
        cec_adapt_grad #(
            .REGR_W(TX_W)
        ) u_grad (
            .clk       (clk),
            .lane_err  (lane_err),
            .regr_next (regr_narrow[w*LANES*TX_W+:LANES*TX_W]),
            .accumulate(accumulate[w]),
            .grad_reg  (word_grad[w*GRAD_W+:GRAD_W])
        );
      end else begin : g_wide
        cec_adapt_grad #(
            .REGR_W(RX_W)
        ) u_grad (
            .clk       (clk),
            .lane_err  (lane_err),
            .regr_next (regr_wide[(w-EC_WORDS)*LANES*RX_W+:LANES*RX_W]),
            .accumulate(accumulate[w]),
            .grad_reg  (word_grad[w*GRAD_W+:GRAD_W])
        );
      end

      cec_adapt_lane u_lane (
          .clk      (clk),
          .grad     (word_grad[w*GRAD_W+:GRAD_W]),
          .step     (update_step[w*SHIFT_W+:SHIFT_W]),
          .leak     (update_leak),
          .negate   (update_negate[w]),
          .word     (old_words[w*COEF_W+:COEF_W]),
          .word_next(new_words[w*COEF_W+:COEF_W]),
          .clamped  (new_clamped[w])
      );
    end
  endgenerate

  // Exit line
  cec_adapt_exit u_exit (
      .clk        (clk),
      .rst        (rst),
      .pass_last  (pass_last),
      .pass_extra (pass_extra),
      .pass_addr  (pass_addr),
      .pass_write (pass_write),
      .pass_port  (pass_port),
      .new_words  (new_words),
      .new_clamped(new_clamped),
      .wb_valid   (wb_valid),
      .wb_addr    (wb_addr),
      .wb_words   (wb_words),
      .wb_mask    (wb_mask),
      .sat_valid  (sat_valid),
      .sat_port   (sat_port)
  );

endmodule
