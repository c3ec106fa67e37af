// The feedback unit runs two phases side by side, each with its own capture
// banks. Consecutive slots take alternate phases, and each phase decides its
// block at one symbol every two cycles. A phase starts only on a cycle of its
// own parity, so the phases hand out beats, state writes and saturation
// events on opposite cycles and the outputs merge without arbitration.

`include "cec_defs.vh"

module cec_fb_slicer (
    input  wire                                  clk,
    input  wire                                  rst,
    input  wire                                  slot_valid,
    input  wire [               `CEC_DESC_W-1:0] slot_desc,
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
    input  wire [                `CEC_FBS_W-1:0] fbs_data,
    input  wire                                  z_valid,
    input  wire                                  z_phase,
    input  wire [        `CEC_SYMS*`CEC_Z_W-1:0] z_values,
    input  wire [                 `CEC_SYMS-1:0] z_sat,
    input  wire                                  fe_valid,
    input  wire                                  fe_phase,
    input  wire                                  fe_mark,
    output wire                                  beat_valid,
    output wire [               `CEC_BEAT_W-1:0] beat_data,
    output wire                                  fbw_valid,
    output wire [               `CEC_PORT_W-1:0] fbw_port,
    output wire [                           1:0] fbw_mod3,
    output wire [      `CEC_SYMS*`CEC_DEC_W-1:0] fbw_dec,
    output wire [     `CEC_SYMS*`CEC_GERR_W-1:0] fbw_err,
    output wire [                           2:0] fbw_marks,
    output wire                                  sat_valid,
    output wire [               `CEC_PORT_W-1:0] sat_port
);

  reg                              turn_reg;

  wire [                      1:0] phase_beat_valid;
  wire [          `CEC_BEAT_W-1:0] phase_beat_data  [0:1];
  wire [                      1:0] phase_fbw_valid;
  wire [          `CEC_PORT_W-1:0] phase_fbw_port   [0:1];
  wire [                      1:0] phase_fbw_mod3   [0:1];
  wire [ `CEC_SYMS*`CEC_DEC_W-1:0] phase_fbw_dec    [0:1];
  wire [`CEC_SYMS*`CEC_GERR_W-1:0] phase_fbw_err    [0:1];
  wire [                      2:0] phase_fbw_marks  [0:1];
  wire [                      1:0] phase_sat_valid;
  wire [          `CEC_PORT_W-1:0] phase_sat_port   [0:1];

  // Cycle parity
  always @(posedge clk) begin
    if (rst) begin
      turn_reg <= 1'b0;
    end else begin
      turn_reg <= ~turn_reg;
    end
  end

  genvar p;
  generate
    for (p = 0; p < 2; p = p + 1) begin : g_phase
      wire                              bank_ready_next;
      wire [                      15:0] bank_info;
      wire [           `CEC_GAIN_W-1:0] bank_gain;
      wire [     16*`CEC_FB_MULT_W-1:0] bank_taps;
      wire [2*`CEC_SYMS*`CEC_DEC_W-1:0] bank_old;
      wire [    `CEC_SYMS*`CEC_Z_W-1:0] bank_z;
      wire [             `CEC_SYMS-1:0] bank_zsat;
      wire                              exit_farend;
      wire                              release_bank;

      cec_fb_capture #(
          .PHASE(p)
      ) u_capture (
          .clk            (clk),
          .rst            (rst),
          .slot_valid     (slot_valid),
          .slot_desc      (slot_desc),
          .row_valid      (row_valid),
          .row_phase      (row_phase),
          .row_kind       (row_kind),
          .row_fb_idx     (row_fb_idx),
          .row_words      (row_words),
          .loop_gain_valid(loop_gain_valid),
          .loop_gain_phase(loop_gain_phase),
          .loop_gain      (loop_gain),
          .fbs_valid      (fbs_valid),
          .fbs_phase      (fbs_phase),
          .fbs_data       (fbs_data),
          .z_valid        (z_valid),
          .z_phase        (z_phase),
          .z_values       (z_values),
          .z_sat          (z_sat),
          .fe_valid       (fe_valid),
          .fe_phase       (fe_phase),
          .fe_mark        (fe_mark),
          .release_bank   (release_bank),
          .block_exit     (phase_fbw_valid[p]),
          .bank_ready_next(bank_ready_next),
          .bank_info      (bank_info),
          .bank_gain      (bank_gain),
          .bank_taps      (bank_taps),
          .bank_old       (bank_old),
          .bank_z         (bank_z),
          .bank_zsat      (bank_zsat),
          .exit_farend    (exit_farend)
      );

      cec_fb_phase #(
          .PHASE(p)
      ) u_phase (
          .clk            (clk),
          .rst            (rst),
          .turn           (turn_reg),
          .bank_ready_next(bank_ready_next),
          .bank_info      (bank_info),
          .bank_gain      (bank_gain),
          .bank_taps      (bank_taps),
          .bank_old       (bank_old),
          .bank_z         (bank_z),
          .bank_zsat      (bank_zsat),
          .exit_farend    (exit_farend),
          .release_bank   (release_bank),
          .beat_valid     (phase_beat_valid[p]),
          .beat_data      (phase_beat_data[p]),
          .fbw_valid      (phase_fbw_valid[p]),
          .fbw_port       (phase_fbw_port[p]),
          .fbw_mod3       (phase_fbw_mod3[p]),
          .fbw_dec        (phase_fbw_dec[p]),
          .fbw_err        (phase_fbw_err[p]),
          .fbw_marks      (phase_fbw_marks[p]),
          .sat_valid      (phase_sat_valid[p]),
          .sat_port       (phase_sat_port[p])
      );
    end
  endgenerate

  // Merge the phases
  wire beat_from_one = phase_beat_valid[1];
  wire fbw_from_one = phase_fbw_valid[1];
  wire sat_from_one = phase_sat_valid[1];

  assign beat_valid = |phase_beat_valid;
  assign beat_data = phase_beat_data[beat_from_one];
  assign fbw_valid = |phase_fbw_valid;
  assign fbw_port = phase_fbw_port[fbw_from_one];
  assign fbw_mod3 = phase_fbw_mod3[fbw_from_one];
  assign fbw_dec = phase_fbw_dec[fbw_from_one];
  assign fbw_err = phase_fbw_err[fbw_from_one];
  assign fbw_marks = phase_fbw_marks[fbw_from_one];
  assign sat_valid = |phase_sat_valid;
  assign sat_port = phase_sat_port[sat_from_one];

endmodule
