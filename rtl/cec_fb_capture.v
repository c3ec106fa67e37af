// Capture banks of one feedback phase. A slot fills one bank with its
// descriptor fields, gain, feedback taps and older decisions, and later its z
// bundle. The two banks alternate, so the next slot of the phase can fill one
// while the phase still works from the other. The far-end marks of the
// phase's blocks are kept in z order until each block exits.

`include "cec_defs.vh"

module cec_fb_capture #(
    parameter PHASE = 0
) (
    input  wire                                  clk,
    input  wire                                  rst,
    input  wire                                  slot_valid,
    // A phase reads only the per-block fields, PAM and mode.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [               `CEC_DESC_W-1:0] slot_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                                  row_valid,
    input  wire                                  row_phase,
    input  wire [`CEC_ROW_WORDS*`CEC_KIND_W-1:0] row_kind,
    input  wire [          `CEC_ROW_WORDS*4-1:0] row_fb_idx,
    input  wire [`CEC_ROW_WORDS*`CEC_COEF_W-1:0] row_words,
    input  wire                                  loop_gain_valid,
    input  wire                                  loop_gain_phase,
    input  wire [               `CEC_GAIN_W-1:0] loop_gain,
    input  wire                                  fbs_valid,
    input  wire                                  fbs_phase,
    // Errors and marks of the state word belong to the adaptation.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                `CEC_FBS_W-1:0] fbs_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                                  z_valid,
    input  wire                                  z_phase,
    input  wire [        `CEC_SYMS*`CEC_Z_W-1:0] z_values,
    input  wire [                 `CEC_SYMS-1:0] z_sat,
    input  wire                                  fe_valid,
    input  wire                                  fe_phase,
    input  wire                                  fe_mark,
    input  wire                                  release_bank,
    input  wire                                  block_exit,
    output wire                                  bank_ready_next,
    output wire [                          15:0] bank_info,
    output wire [               `CEC_GAIN_W-1:0] bank_gain,
    output wire [         16*`CEC_FB_MULT_W-1:0] bank_taps,
    output wire [    2*`CEC_SYMS*`CEC_DEC_W-1:0] bank_old,
    output wire [        `CEC_SYMS*`CEC_Z_W-1:0] bank_z,
    output wire [                 `CEC_SYMS-1:0] bank_zsat,
    output wire                                  exit_farend
);

  localparam SYMS = `CEC_SYMS;
  localparam TAPS = 16;
  localparam TAP_W = `CEC_FB_MULT_W;
  localparam DEC_W = `CEC_DEC_W;
  localparam Z_W = `CEC_Z_W;
  localparam G_W = `CEC_GAIN_W;
  localparam GROUP_W = `CEC_FBS_DEC_GROUP_W;
  localparam TAPS_W = TAPS * TAP_W;
  localparam OLD_W = 2 * SYMS * DEC_W;
  localparam ZB_W = SYMS * Z_W;

  // Block fields: {mod3, clip, seq, port, train, pam}
  localparam INFO_W = 16;
  localparam INFO_MOD3 = 14;

  wire                slot_here = slot_valid & ~slot_desc[`CEC_DESC_HIST_ONLY] &
                                  (slot_desc[`CEC_DESC_PHASE] == PHASE);
  wire row_here = row_valid & (row_phase == PHASE);
  wire gain_here = loop_gain_valid & (loop_gain_phase == PHASE);
  wire fe_here = fe_valid & (fe_phase == PHASE);
  wire fbs_here = fbs_valid & (fbs_phase == PHASE);
  wire z_here = z_valid & (z_phase == PHASE);

  reg capture_bank_reg;
  reg z_bank_reg;
  reg run_bank_reg;
  reg [1:0] bank_ready_reg;

  reg [2*INFO_W-1:0] bank_info_reg;
  reg [2*G_W-1:0] bank_gain_reg;
  reg [3:0] bank_fill_reg;
  reg [2*TAPS_W-1:0] bank_taps_reg;
  reg [2*OLD_W-1:0] bank_old_reg;
  reg [2*ZB_W-1:0] bank_z_reg;
  reg [2*SYMS-1:0] bank_zsat_reg;

  wire slot_bank = ~capture_bank_reg;

  wire [INFO_W-1:0] slot_info = {
    slot_desc[`CEC_DESC_MOD3],
    slot_desc[`CEC_DESC_CLIP],
    slot_desc[`CEC_DESC_SEQ],
    slot_desc[`CEC_DESC_PORT],
    slot_desc[`CEC_CFG_MODE] == `CEC_MODE_TRAIN,
    slot_desc[`CEC_CFG_PAM]
  };

  // Bank pointers
  reg [1:0] ready_next;
  reg run_bank_next;

  always @(*) begin
    ready_next = bank_ready_reg;
    run_bank_next = run_bank_reg;
    if (z_here) begin
      ready_next[z_bank_reg] = 1'b1;
    end
    if (release_bank) begin
      run_bank_next = ~run_bank_reg;
      ready_next[run_bank_reg] = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      capture_bank_reg <= 1'b1;
      z_bank_reg <= 1'b0;
      run_bank_reg <= 1'b0;
      bank_ready_reg <= 2'b00;
    end else begin
      if (slot_here) begin
        capture_bank_reg <= slot_bank;
      end
      if (z_here) begin
        z_bank_reg <= ~z_bank_reg;
      end
      run_bank_reg   <= run_bank_next;
      bank_ready_reg <= ready_next;
    end
  end

  // Run bank copies for the bank outputs, about 600 select loads in all. Each
  // copy has its own always block with a keep attribute, because synthesis
  // merges identical flops otherwise.
  localparam RUN_COPIES = 6;
  localparam RUN_GAIN = 0;
  localparam RUN_TAPS_LOW = 1;
  localparam RUN_TAPS_HIGH = 2;
  localparam RUN_OLD = 3;
  localparam RUN_Z_LOW = 4;
  localparam RUN_Z_HIGH = 5;
  reg [RUN_COPIES-1:0] run_copy_reg;

  genvar copy;
  generate
    for (copy = 0; copy < RUN_COPIES; copy = copy + 1) begin : g_run_copy
      (* keep *)
      always @(posedge clk) begin
        if (rst) begin
          run_copy_reg[copy] <= 1'b0;
        end else if (release_bank) begin
          run_copy_reg[copy] <= ~run_copy_reg[copy];
        end
      end
    end
  endgenerate

  // Descriptor fields
  always @(posedge clk) begin
    if (slot_here) begin
      bank_info_reg[slot_bank*INFO_W+:INFO_W] <= slot_info;
      bank_fill_reg[slot_bank*2] <= slot_desc[`CEC_DESC_FILL] != 6'd0;
      bank_fill_reg[slot_bank*2+1] <= slot_desc[`CEC_DESC_FILL] > 6'd1;
    end
  end

  // Gain from the loops, two cycles after the slot like the state word
  always @(posedge clk) begin
    if (gain_here) begin
      bank_gain_reg[capture_bank_reg*G_W+:G_W] <= loop_gain;
    end
  end

  // Far-end marks in z order. A mark arrives a fixed time after its block's
  // z bundle and before the next z bundle of the phase, so it always belongs
  // to the newest entry. The block's exit retires the oldest.
  localparam MARKS = 4;
  localparam MARK_AW = 2;

  reg [  MARKS-1:0] farend_reg;
  reg [MARK_AW-1:0] mark_push_reg;
  reg [MARK_AW-1:0] mark_exit_reg;

  always @(posedge clk) begin
    if (rst) begin
      mark_push_reg <= {MARK_AW{1'b0}};
      mark_exit_reg <= {MARK_AW{1'b0}};
    end else begin
      if (z_here) begin
        mark_push_reg <= mark_push_reg + 1'b1;
      end
      if (block_exit) begin
        mark_exit_reg <= mark_exit_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (z_here) begin
      farend_reg[mark_push_reg] <= 1'b0;
    end
    if (fe_here) begin
      farend_reg[mark_push_reg-1'b1] <= fe_mark;
    end
  end

  assign exit_farend = farend_reg[mark_exit_reg];

  // Feedback taps from the row bus. Taps past Nfb never arrive, so the bank
  // is cleared at the descriptor and they stay zero.
  reg [  TAPS-1:0] tap_hit;
  reg [TAPS_W-1:0] tap_value;

  always @(*) begin : tap_select
    integer j;
    integer w;
    tap_hit   = {TAPS{1'b0}};
    tap_value = {TAPS_W{1'b0}};
    for (j = 0; j < TAPS; j = j + 1) begin
      for (w = 0; w < `CEC_ROW_WORDS; w = w + 1) begin
        if (row_kind[w*`CEC_KIND_W+:`CEC_KIND_W] == `CEC_KIND_FB && row_fb_idx[w*4+:4] == j[3:0]) begin
          tap_hit[j] = 1'b1;
          tap_value[j*TAP_W+:TAP_W] = tap_value[j*TAP_W+:TAP_W] |
              row_words[w*`CEC_COEF_W+`CEC_FB_DROP+:TAP_W];
        end
      end
    end
  end

  always @(posedge clk) begin : tap_capture
    integer j;
    if (slot_here) begin
      bank_taps_reg[slot_bank*TAPS_W+:TAPS_W] <= {TAPS_W{1'b0}};
    end else if (row_here) begin
      for (j = 0; j < TAPS; j = j + 1) begin
        if (tap_hit[j]) begin
          bank_taps_reg[capture_bank_reg*TAPS_W+j*TAP_W+:TAP_W] <= tap_value[j*TAP_W+:TAP_W];
        end
      end
    end
  end

  // Older decisions: groups (MOD3 - 2) and (MOD3 - 1) give blocks k-2 and
  // k-1, and FILL masks the ones from before the enable
  reg [1:0] capture_mod3;
  reg [1:0] group_back1;
  reg [1:0] group_back2;
  reg [GROUP_W-1:0] decisions_back1;
  reg [GROUP_W-1:0] decisions_back2;

  always @(*) begin
    capture_mod3 = bank_info_reg[capture_bank_reg*INFO_W+INFO_MOD3+:2];
    case (capture_mod3)
      2'd0: begin
        group_back1 = 2'd2;
        group_back2 = 2'd1;
      end
      2'd1: begin
        group_back1 = 2'd0;
        group_back2 = 2'd2;
      end
      default: begin
        group_back1 = 2'd1;
        group_back2 = 2'd0;
      end
    endcase
    decisions_back1 = group_select(fbs_data[`CEC_FBS_DEC], group_back1) &
        {GROUP_W{bank_fill_reg[capture_bank_reg*2]}};
    decisions_back2 = group_select(fbs_data[`CEC_FBS_DEC], group_back2) &
        {GROUP_W{bank_fill_reg[capture_bank_reg*2+1]}};
  end

  function automatic [GROUP_W-1:0] group_select;
    input [3*GROUP_W-1:0] groups;
    input [1:0] group;
    begin
      case (group)
        2'd0: group_select = groups[0*GROUP_W+:GROUP_W];
        2'd1: group_select = groups[1*GROUP_W+:GROUP_W];
        default: group_select = groups[2*GROUP_W+:GROUP_W];
      endcase
    end
  endfunction

  always @(posedge clk) begin
    if (fbs_here) begin
      bank_old_reg[capture_bank_reg*OLD_W+:OLD_W] <= {decisions_back1, decisions_back2};
    end
  end

  // z bundle
  always @(posedge clk) begin
    if (z_here) begin
      bank_z_reg[z_bank_reg*ZB_W+:ZB_W] <= z_values;
      bank_zsat_reg[z_bank_reg*SYMS+:SYMS] <= z_sat;
    end
  end

  // Bank of the next block to run
  localparam HALF_TAPS_W = TAPS_W / 2;
  localparam HALF_ZB_W = ZB_W / 2;
  wire gain_bank = run_copy_reg[RUN_GAIN];
  wire taps_low_bank = run_copy_reg[RUN_TAPS_LOW];
  wire taps_high_bank = run_copy_reg[RUN_TAPS_HIGH];
  wire old_bank = run_copy_reg[RUN_OLD];
  wire z_low_bank = run_copy_reg[RUN_Z_LOW];
  wire z_high_bank = run_copy_reg[RUN_Z_HIGH];

  assign bank_ready_next = ready_next[run_bank_next];
  assign bank_info = bank_info_reg[gain_bank*INFO_W+:INFO_W];
  assign bank_gain = bank_gain_reg[gain_bank*G_W+:G_W];
  assign bank_taps[0+:HALF_TAPS_W] = bank_taps_reg[taps_low_bank*TAPS_W+:HALF_TAPS_W];
  assign bank_taps[HALF_TAPS_W+:HALF_TAPS_W] =
      bank_taps_reg[taps_high_bank*TAPS_W+HALF_TAPS_W+:HALF_TAPS_W];
  assign bank_old = bank_old_reg[old_bank*OLD_W+:OLD_W];
  assign bank_z[0+:HALF_ZB_W] = bank_z_reg[z_low_bank*ZB_W+:HALF_ZB_W];
  assign bank_z[HALF_ZB_W+:HALF_ZB_W] = bank_z_reg[z_high_bank*ZB_W+HALF_ZB_W+:HALF_ZB_W];
  assign bank_zsat = bank_zsat_reg[z_high_bank*SYMS+:SYMS];

endmodule
