// The row sequencer with the reset of the engine, for the M55 proof
//
// The sequencer is held in reset for the first cycle and its outputs are
// masked in that cycle, so the proof starts from the reset state as the
// engine does.
`include "cec_defs.vh"

module cec_row_seq_ctx (
    input  wire                                  clk,
    input  wire                                  rst,
    input  wire                                  slot_valid,
    input  wire [               `CEC_DESC_W-1:0] slot_desc,
    output wire                                  seq_valid,
    output wire                                  seq_first,
    output wire                                  seq_last,
    output wire                                  seq_phase,
    output wire [                `CEC_ROW_W-1:0] seq_row,
    output wire [          `CEC_POOL_ADDR_W-1:0] seq_addr,
    output wire [`CEC_ROW_WORDS*`CEC_KIND_W-1:0] seq_kind,
    output wire [          `CEC_ROW_WORDS*4-1:0] seq_fb_idx
);

  reg started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  wire                                  row_valid;
  wire                                  row_first;
  wire                                  row_last;
  wire                                  row_phase;
  wire [                `CEC_ROW_W-1:0] row_index;
  wire [          `CEC_POOL_ADDR_W-1:0] row_addr;
  wire [`CEC_ROW_WORDS*`CEC_KIND_W-1:0] row_kind;
  wire [          `CEC_ROW_WORDS*4-1:0] row_fb_idx;

  cec_row_seq u_seq (
      .clk       (clk),
      .rst       (rst || !started),
      .slot_valid(slot_valid),
      .slot_desc (slot_desc),
      .seq_valid (row_valid),
      .seq_first (row_first),
      .seq_last  (row_last),
      .seq_phase (row_phase),
      .seq_row   (row_index),
      .seq_addr  (row_addr),
      .seq_kind  (row_kind),
      .seq_fb_idx(row_fb_idx)
  );

  assign seq_valid  = started && row_valid;
  assign seq_first  = started && row_first;
  assign seq_last   = started && row_last;
  assign seq_phase  = started && row_phase;
  assign seq_row    = started ? row_index : {`CEC_ROW_W{1'b0}};
  assign seq_addr   = started ? row_addr : {`CEC_POOL_ADDR_W{1'b0}};
  assign seq_kind   = started ? row_kind : {`CEC_ROW_WORDS * `CEC_KIND_W{1'b0}};
  assign seq_fb_idx = started ? row_fb_idx : {`CEC_ROW_WORDS * 4{1'b0}};

endmodule
