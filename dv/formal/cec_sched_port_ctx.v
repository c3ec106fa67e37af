// One scheduler port as cec_sched drives and reads it, for the M05 proof
//
// The scheduler pops only a port that has a block, never pulls in the cycle of
// a push, and reads the due flag only together with has_block, so these rules
// are applied here. The port is
// held in reset for the first cycle, and the outputs are masked in that
// cycle, so the proof starts from the reset state as the engine does.
`include "cec_defs.vh"

module cec_sched_port_ctx (
    input  wire                  clk,
    input  wire                  rst,
    input  wire [ `CEC_TS_W-1:0] now_plus2,
    input  wire                  push,
    input  wire [ `CEC_TS_W-1:0] push_deadline,
    input  wire [`CEC_BUF_W-1:0] push_buf,
    input  wire                  push_gen,
    input  wire                  push_clip,
    input  wire [ `CEC_TS_W-1:0] push_cap,
    input  wire                  push_cap_hit,
    input  wire                  pull_request,
    input  wire [ `CEC_TS_W-1:0] pull_deadline,
    input  wire                  pull_hit0,
    input  wire                  pull_hit1,
    input  wire                  pop_request,
    input  wire                  discard,
    input  wire                  done,
    output wire                  has_block,
    output wire                  cooling,
    output wire [ `CEC_TS_W-1:0] head_deadline,
    output wire [ `CEC_TS_W-1:0] tail_deadline,
    output wire                  head_due,
    output wire [`CEC_BUF_W-1:0] head_buf,
    output wire                  head_gen,
    output wire                  head_clip
);

  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  wire                  port_has_block;
  wire                  port_cooling;
  wire [ `CEC_TS_W-1:0] port_head_deadline;
  wire [ `CEC_TS_W-1:0] port_tail_deadline;
  wire                  port_head_due;
  wire [`CEC_BUF_W-1:0] port_head_buf;
  wire                  port_head_gen;
  wire                  port_head_clip;

  cec_sched_port u_port (
      .clk          (clk),
      .rst          (rst || !started),
      .now_plus2    (now_plus2),
      .push         (push),
      .push_deadline(push_deadline),
      .push_buf     (push_buf),
      .push_gen     (push_gen),
      .push_clip    (push_clip),
      .push_cap     (push_cap),
      .push_cap_hit (push_cap_hit),
      .pull         (pull_request && !push),
      .pull_deadline(pull_deadline),
      .pull_hit0    (pull_hit0),
      .pull_hit1    (pull_hit1),
      .pop          (pop_request && port_has_block),
      .discard      (discard),
      .done         (done),
      .has_block    (port_has_block),
      .cooling      (port_cooling),
      .head_deadline(port_head_deadline),
      .tail_deadline(port_tail_deadline),
      .head_due     (port_head_due),
      .head_buf     (port_head_buf),
      .head_gen     (port_head_gen),
      .head_clip    (port_head_clip)
  );

  assign has_block     = started && port_has_block;
  assign cooling       = started && port_cooling;
  assign head_deadline = started ? port_head_deadline : {`CEC_TS_W{1'b0}};
  assign tail_deadline = started ? port_tail_deadline : {`CEC_TS_W{1'b0}};
  assign head_due      = port_head_due && port_has_block && started;
  assign head_buf      = started ? port_head_buf : {`CEC_BUF_W{1'b0}};
  assign head_gen      = started && port_head_gen;
  assign head_clip     = started && port_head_clip;

endmodule
