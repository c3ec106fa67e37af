// Assertions for the feedback-state store

`include "cec_defs.vh"

module cec_fb_state_chk (
    input wire                   clk,
    input wire                   rst,
    input wire                   slot_valid,
    input wire [`CEC_DESC_W-1:0] slot_desc,
    input wire                   fbw_valid,
    input wire [            1:0] fbw_mod3,
    input wire                   fbs_valid,
    input wire                   fbs_phase,
    input wire                   fbs_done_valid,
    input wire                   job_valid,
    input wire                   write_enable,
    input wire                   read_request,
    input wire [`CEC_PORT_W-1:0] read_port
);

  wire hist_only = slot_desc[`CEC_DESC_HIST_ONLY];

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // Cycles since reset, so that no property looks back across it
  logic [1:0] since_reset;

  always_ff @(posedge clk) begin
    if (rst) since_reset <= 2'd0;
    else if (since_reset != 2'd3) since_reset <= since_reset + 2'd1;
  end

  // The holding register has one entry, so a new job must never find it full
  // while a block exit still holds the write port.
  job_hold_no_overflow :
  assert property (slot_valid && hist_only && job_valid |-> !fbw_valid);

  // A held job leaves at the first cycle without a block exit
  job_hold_drains :
  assert property (job_valid && !fbw_valid && !(slot_valid && hist_only) |=> !job_valid);

  // Read timing
  // The RAM reads at the end of t0 from the request registered at t0 - 1.
  read_of_slot_port :
  assert property (slot_valid && !hist_only |-> read_request && read_port == slot_desc[`CEC_DESC_PORT]);
  read_at_t0_plus_2 :
  assert property (slot_valid && !hist_only |-> ##2 fbs_valid && fbs_phase == $past(
      slot_desc[`CEC_DESC_PHASE], 2
  ));
  read_only_after_slot :
  assert property (fbs_valid |-> since_reset >= 2'd2 && $past(slot_valid && !hist_only, 2));

  // Writes
  block_group_in_range :
  assert property (fbw_valid |-> fbw_mod3 != 2'd3);
  job_group_in_range :
  assert property (slot_valid && hist_only |-> slot_desc[`CEC_DESC_MOD3] != 2'd3);
  done_follows_write :
  assert property (write_enable |=> fbs_done_valid);
  done_only_after_write :
  assert property (fbs_done_valid |-> since_reset != 2'd0 && $past(write_enable));

endmodule

bind cec_fb_state cec_fb_state_chk u_cec_fb_state_chk (
    .clk           (clk),
    .rst           (rst),
    .slot_valid    (slot_valid),
    .slot_desc     (slot_desc),
    .fbw_valid     (fbw_valid),
    .fbw_mod3      (fbw_mod3),
    .fbs_valid     (fbs_valid),
    .fbs_phase     (fbs_phase),
    .fbs_done_valid(fbs_done_valid),
    .job_valid     (job_valid_reg),
    .write_enable  (write_enable),
    .read_request  (read_request_reg),
    .read_port     (read_port_reg)
);
