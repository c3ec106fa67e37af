`include "cec_defs.vh"

// Block assembly of the AFE interface in a four-state simulator: blocks of two
// ports, one of them clipped, read back from the block buffer word by word
module cec_afe_if_tb;

  localparam PORTS = `CEC_NUM_PORTS;
  localparam SYMS = `CEC_SYMS;
  localparam BLOCKS = 6;
  localparam PORT_A = 0;
  localparam PORT_B = 29;
  localparam CLIP_BLOCK = 3;
  localparam WATCHDOG = 200000;

  reg clk = 1'b0;
  reg rst = 1'b1;
  reg s_tdm_frame = 1'b0;
  reg s_tdm_strobe = 1'b0;
  reg [`CEC_RX_W-1:0] s_tdm_rx = 0;
  reg [`CEC_TX_W-1:0] s_tdm_tx = 0;
  reg [PORTS-1:0] port_run = 0;
  reg bb_rd_en = 1'b0;
  reg [`CEC_PORT_W-1:0] bb_rd_port = 0;
  reg [`CEC_BUF_W-1:0] bb_rd_buf = 0;

  wire m_cmd_valid;
  wire [`CEC_LOOP_CMD_W-1:0] m_cmd_phase;
  wire [`CEC_LOOP_CMD_W-1:0] m_cmd_gain;
  wire rdy_valid;
  wire [`CEC_PORT_W-1:0] rdy_port;
  wire [`CEC_BUF_W-1:0] rdy_buf;
  wire rdy_gen;
  wire rdy_clip;
  wire afe_sat_valid;
  wire [`CEC_PORT_W-1:0] afe_sat_port;
  wire [`CEC_BB_W-1:0] bb_rd_data;

  always #5 clk = ~clk;

  cec_afe_if dut (
      .clk          (clk),
      .rst          (rst),
      .s_tdm_frame  (s_tdm_frame),
      .s_tdm_strobe (s_tdm_strobe),
      .s_tdm_rx     (s_tdm_rx),
      .s_tdm_tx     (s_tdm_tx),
      .port_run     (port_run),
      .port_gen     ({PORTS{1'b0}}),
      .stop_valid   (1'b0),
      .stop_port    ({`CEC_PORT_W{1'b0}}),
      .bb_rd_en     (bb_rd_en),
      .bb_rd_port   (bb_rd_port),
      .bb_rd_buf    (bb_rd_buf),
      .cmd_req_valid(1'b0),
      .cmd_req_port ({`CEC_PORT_W{1'b0}}),
      .cmd_req_seq  (4'd0),
      .cmd_req_phase({`CEC_LOOP_CMD_W{1'b0}}),
      .cmd_req_gain ({`CEC_LOOP_CMD_W{1'b0}}),
      .m_cmd_valid  (m_cmd_valid),
      .m_cmd_phase  (m_cmd_phase),
      .m_cmd_gain   (m_cmd_gain),
      .rdy_valid    (rdy_valid),
      .rdy_port     (rdy_port),
      .rdy_buf      (rdy_buf),
      .rdy_gen      (rdy_gen),
      .rdy_clip     (rdy_clip),
      .afe_sat_valid(afe_sat_valid),
      .afe_sat_port (afe_sat_port),
      .bb_rd_data   (bb_rd_data)
  );

  // Expected block words, written by the stimulus
  reg [`CEC_BB_W-1:0] expect_word[0:2*BLOCKS-1];
  reg expect_clip[0:2*BLOCKS-1];
  integer ready_count[0:1];
  integer errors = 0;
  integer checked = 0;
  integer seed = 7;

  function integer side_of(input integer port);
    side_of = (port == PORT_B) ? 1 : 0;
  endfunction

  // Peak field: min(max |r|, 32767) >> 11
  function [`CEC_BB_PEAK_W-1:0] peak_of(input integer magnitude);
    peak_of = ((magnitude > 32767) ? 32767 : magnitude) >> 11;
  endfunction

  // Stimulus: one frame per 48 cycles, both ports with a symbol in every frame
  integer frame;
  integer slot;
  integer side;
  integer symbol[0:1];
  integer magnitude[0:1];
  integer sample;
  integer index;
  reg [`CEC_TX_W-1:0] level;

  initial begin
    symbol[0] = 0;
    symbol[1] = 0;
    magnitude[0] = 0;
    magnitude[1] = 0;
    ready_count[0] = 0;
    ready_count[1] = 0;
    repeat (4) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);
    port_run[PORT_A] <= 1'b1;
    port_run[PORT_B] <= 1'b1;
    @(posedge clk);

    for (frame = 0; frame < BLOCKS * SYMS; frame = frame + 1) begin
      for (slot = 0; slot < PORTS; slot = slot + 1) begin
        s_tdm_frame  <= (slot == 0);
        s_tdm_strobe <= 1'b0;
        if (slot == PORT_A || slot == PORT_B) begin
          side = side_of(slot);
          index = 2 * (symbol[side] / SYMS) + side;
          sample = ($random(seed) % 20000);
          if (side == 0 && symbol[side] / SYMS == CLIP_BLOCK && symbol[side] % SYMS == 5) begin
            sample = -32768;
          end
          level = $random(seed);
          if (symbol[side] % SYMS == 0) begin
            expect_word[index] = {`CEC_BB_W{1'b0}};
            expect_clip[index] = 1'b0;
            magnitude[side] = 0;
          end
          if (sample == -32768 || sample == 32767) begin
            expect_clip[index] = 1'b1;
          end
          if ((sample < 0 ? -sample : sample) > magnitude[side]) begin
            magnitude[side] = (sample < 0) ? -sample : sample;
          end
          expect_word[index][`CEC_BB_SYM_W*(symbol[side]%SYMS)+:`CEC_BB_SYM_W] = {
            level, sample[`CEC_RX_W-1:0]
          };
          expect_word[index][`CEC_BB_PEAK] = peak_of(magnitude[side]);
          s_tdm_strobe <= 1'b1;
          s_tdm_rx <= sample[`CEC_RX_W-1:0];
          s_tdm_tx <= level;
          symbol[side] = symbol[side] + 1;
        end
        @(posedge clk);
      end
    end
    s_tdm_strobe <= 1'b0;
    s_tdm_frame  <= 1'b0;
    repeat (100) @(posedge clk);

    if (ready_count[0] != BLOCKS || ready_count[1] != BLOCKS) begin
      $display("FAIL: %0d and %0d blocks ready, %0d each expected", ready_count[0], ready_count[1],
               BLOCKS);
      errors = errors + 1;
    end
    if (checked != 2 * BLOCKS) begin
      $display("FAIL: %0d block words checked, %0d expected", checked, 2 * BLOCKS);
      errors = errors + 1;
    end
    if (errors == 0) begin
      $display("PASS: %0d block words matched", checked);
    end else begin
      $display("FAIL: %0d errors", errors);
    end
    $finish;
  end

  // Read each ready block back and compare the whole word
  integer ready_side;
  integer ready_index;
  always @(posedge clk) begin
    bb_rd_en <= 1'b0;
    if (!rst && rdy_valid) begin
      ready_side = side_of(rdy_port);
      ready_index = 2 * ready_count[ready_side] + ready_side;
      if (rdy_port != PORT_A && rdy_port != PORT_B) begin
        $display("FAIL: block ready on port %0d", rdy_port);
        errors = errors + 1;
      end else begin
        if (rdy_clip !== expect_clip[ready_index]) begin
          $display("FAIL: port %0d block %0d clip %b, expected %b", rdy_port,
                   ready_count[ready_side], rdy_clip, expect_clip[ready_index]);
          errors = errors + 1;
        end
        bb_rd_en <= 1'b1;
        bb_rd_port <= rdy_port;
        bb_rd_buf <= rdy_buf;
        fork
          check_word(ready_index, rdy_port, ready_count[ready_side]);
        join_none
        ready_count[ready_side] = ready_count[ready_side] + 1;
      end
    end
  end

  task check_word(input integer word_index, input integer port, input integer block);
    begin
      @(posedge clk);
      @(negedge clk);
      checked = checked + 1;
      if (bb_rd_data !== expect_word[word_index]) begin
        $display("FAIL: port %0d block %0d word %h, expected %h", port, block, bb_rd_data,
                 expect_word[word_index]);
        errors = errors + 1;
      end
    end
  endtask

  // Control outputs stay known, and nothing is commanded
  always @(posedge clk) begin
    if (!rst && ((^{m_cmd_valid, rdy_valid, afe_sat_valid}) === 1'bx || m_cmd_valid)) begin
      $display("FAIL: control output unknown or command driven at %0t", $time);
      errors = errors + 1;
    end
  end

  initial begin
    #(WATCHDOG * 10);
    $display("FAIL: watchdog after %0d cycles", WATCHDOG);
    $finish;
  end

endmodule
