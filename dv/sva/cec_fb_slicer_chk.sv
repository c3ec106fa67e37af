// Assertions for the feedback and slicer unit

`include "cec_defs.vh"

module cec_fb_slicer_chk (
    input wire                   clk,
    input wire                   rst,
    input wire [            1:0] running,
    input wire                   slot_valid,
    input wire [`CEC_DESC_W-1:0] slot_desc,
    input wire                   row_valid,
    input wire                   row_phase,
    input wire                   z_valid,
    input wire                   z_phase,
    input wire [            1:0] beat_valid,
    input wire [            1:0] beat_last,
    input wire [            1:0] fbw_valid,
    input wire [            1:0] sat_valid,
    input wire [            1:0] start,
    input wire [            1:0] release_bank,
    input wire [            1:0] capture_bank,
    input wire [            1:0] z_bank,
    input wire [            1:0] run_bank,
    input wire [            3:0] bank_ready,
    input wire [            5:0] release_copy,
    input wire [            5:0] symbol_dfe,
    input wire [            5:0] symbol_dfe_low,
    input wire [            5:0] symbol_dfe_high,
    input wire [`CEC_PORT_W-1:0] fbw_port,
    input wire                   turn,
    input wire [            7:0] step,
    input wire [            5:0] start_copy,
    input wire [           11:0] run_copy
);

  // Property of the formal proof (dv/formal/cec_fb_formal.sv): a port has at
  // most one block in the unit, from its slot to its block exit
  logic [1:0] formal_in_unit[`CEC_NUM_PORTS];
  logic       formal_one_ok;

  always_comb begin
    formal_one_ok = 1'b1;
    for (int p = 0; p < `CEC_NUM_PORTS; p++) begin
      if (formal_in_unit[p] > 1) formal_one_ok = 1'b0;
      if (|fbw_valid && fbw_port == p && formal_in_unit[p] != 1) formal_one_ok = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < `CEC_NUM_PORTS; p++) begin
      if (rst) begin
        formal_in_unit[p] <= 2'd0;
      end else begin
        formal_in_unit[p] <= formal_in_unit[p] +
            2'(slot_valid && !slot_desc[`CEC_DESC_HIST_ONLY] && slot_desc[`CEC_DESC_PORT] == p) -
            2'(|fbw_valid && fbw_port == p);
      end
    end
  end

  a_formal_one_block :
  assert property (@(posedge clk) disable iff (rst) formal_one_ok)
  else $error("two blocks of one port in the feedback unit");

  // Longest wait of a ready block for its phase, from the feedback budget
  localparam WAIT_MAX = 8;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // Phases share the outputs on opposite cycles
  one_beat_per_cycle :
  assert property (!(beat_valid[0] && beat_valid[1]));
  one_state_write_per_cycle :
  assert property (!(fbw_valid[0] && fbw_valid[1]));
  one_sat_event_per_cycle :
  assert property (!(sat_valid[0] && sat_valid[1]));

  genvar p;
  generate
    for (p = 0; p < 2; p = p + 1) begin : g_phase
      wire slot_here = slot_valid && !slot_desc[`CEC_DESC_HIST_ONLY] &&
          slot_desc[`CEC_DESC_PHASE] == p;
      wire new_bank = ~capture_bank[p];
      reg [1:0] bank_in_use;
      reg [2:0] beat_count;
      reg [3:0] wait_count;
      reg started;
      wire waiting = bank_ready[2*p+run_bank[p]] && !start[p] && !started;

      always @(posedge clk) begin
        if (rst) begin
          bank_in_use <= 2'b00;
          started <= 1'b0;
          beat_count <= 3'd0;
          wait_count <= 4'd0;
        end else begin
          if (release_bank[p]) begin
            bank_in_use[run_bank[p]] <= 1'b0;
            started <= 1'b0;
          end
          if (start[p]) begin
            started <= 1'b1;
          end
          if (slot_here) begin
            bank_in_use[new_bank] <= 1'b1;
          end
          if (beat_valid[p]) begin
            beat_count <= beat_count + 3'd1;
          end
          wait_count <= waiting ? wait_count + 4'd1 : 4'd0;
        end
      end

      // A z bundle may come while the phase still runs its previous block,
      // but it must find a free bank
      z_bank_free :
      assert property (z_valid && z_phase == p |-> !bank_ready[2*p+z_bank[p]]);

      // A slot never refills a bank before its block has loaded it
      capture_bank_free :
      assert property (slot_here |-> !bank_in_use[new_bank]);

      // The previous slot of the phase has left the row bus by the time the
      // next one starts, and every z bundle lands in a bank that a slot filled
      capture_after_rows :
      assert property (slot_here |-> !(row_valid && row_phase == p));
      z_into_filled_bank :
      assert property (z_valid && z_phase == p |-> bank_in_use[z_bank[p]]);

      wait_bounded :
      assert property (wait_count < WAIT_MAX);

      last_on_eighth_beat :
      assert property (beat_valid[p] |-> beat_last[p] == (beat_count == 3'd7));

      state_write_with_last_beat :
      assert property (fbw_valid[p] == (beat_valid[p] && beat_last[p]));

      sat_event_with_state_write :
      assert property (sat_valid[p] |-> fbw_valid[p]);

      // Register copies agree with the signal they stand for
      release_copies :
      assert property (release_copy[3*p+:3] == {3{release_bank[p]}});
      dfe_symbol_copies :
      assert property (symbol_dfe_low[3*p+:3] == symbol_dfe[3*p+:3] &&
                       symbol_dfe_high[3*p+:3] == symbol_dfe[3*p+:3]);
      start_copies :
      assert property (start_copy[3*p+:3] == {3{start[p]}});
      run_bank_copies :
      assert property (run_copy[6*p+:6] == {6{run_bank[p]}});

      // The start decided a cycle ahead is the start of the cycle itself
      start_decided_ahead :
      assert property (start[p] == (bank_ready[2*p+run_bank[p]] && turn == p &&
                                    (!running[p] || step[4*p+:4] == 4'd15)));
    end
  endgenerate

  // Cover points of the test plan
  // A phase runs a block for 16 cycles, so 16 cycles without its partner is a block alone.
  reg [4:0] alone_count[2];

  always @(posedge clk) begin
    for (int p = 0; p < 2; p++) begin
      if (rst || !running[p] || running[1-p]) alone_count[p] <= 5'd0;
      else if (alone_count[p] != 5'd16) alone_count[p] <= alone_count[p] + 5'd1;
    end
  end

  c_phase0_alone :
  cover property (alone_count[0] == 5'd16);
  c_phase1_alone :
  cover property (alone_count[1] == 5'd16);
  c_phases_paired :
  cover property (running[0] && running[1]);

endmodule

bind cec_fb_slicer cec_fb_slicer_chk u_cec_fb_slicer_chk (
    .clk(clk),
    .rst(rst),
    .running({g_phase[1].u_phase.running_reg, g_phase[0].u_phase.running_reg}),
    .slot_valid(slot_valid),
    .slot_desc(slot_desc),
    .row_valid(row_valid),
    .row_phase(row_phase),
    .z_valid(z_valid),
    .z_phase(z_phase),
    .beat_valid(phase_beat_valid),
    .beat_last({phase_beat_data[1][`CEC_BEAT_W-9], phase_beat_data[0][`CEC_BEAT_W-9]}),
    .fbw_valid(phase_fbw_valid),
    .sat_valid(phase_sat_valid),
    .start({g_phase[1].u_phase.start, g_phase[0].u_phase.start}),
    .release_bank({g_phase[1].u_phase.release_bank, g_phase[0].u_phase.release_bank}),
    .capture_bank({
      g_phase[1].u_capture.capture_bank_reg, g_phase[0].u_capture.capture_bank_reg
    }),
    .z_bank({g_phase[1].u_capture.z_bank_reg, g_phase[0].u_capture.z_bank_reg}),
    .run_bank({
      g_phase[1].u_capture.run_bank_reg, g_phase[0].u_capture.run_bank_reg
    }),
    .bank_ready({
      g_phase[1].u_capture.bank_ready_reg, g_phase[0].u_capture.bank_ready_reg
    }),
    .release_copy({g_phase[1].u_phase.release_copy_reg, g_phase[0].u_phase.release_copy_reg}),
    .symbol_dfe({g_phase[1].u_phase.s3_reg, g_phase[0].u_phase.s3_reg}),
    .symbol_dfe_low({g_phase[1].u_phase.s3_low_reg, g_phase[0].u_phase.s3_low_reg}),
    .symbol_dfe_high({g_phase[1].u_phase.s3_high_reg, g_phase[0].u_phase.s3_high_reg}),
    .fbw_port(fbw_port),
    .turn(turn_reg),
    .step({g_phase[1].u_phase.step_reg, g_phase[0].u_phase.step_reg}),
    .start_copy({g_phase[1].u_phase.start_copy_reg, g_phase[0].u_phase.start_copy_reg}),
    .run_copy({
      g_phase[1].u_capture.run_copy_reg, g_phase[0].u_capture.run_copy_reg
    })
);
