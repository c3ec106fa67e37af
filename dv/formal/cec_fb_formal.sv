// Formal harness of the feedback unit, feedback state and loops queue at small sizes
`include "cec_defs.vh"

module cec_fb_formal (
    input logic                               clk,
    input logic                               slot_request,
    input logic [                        1:0] slot_request_port,
    input logic                               slot_request_hist,
    input logic [             `CEC_LEN_W-1:0] slot_request_len,
    input logic [            `CEC_DESC_W-1:0] slot_request_desc,
    input logic [`CEC_BB_PEAK_W-1:0]          bb_rd_peak,
    input logic [     `CEC_SYMS*`CEC_Z_W-1:0] z_values,
    input logic [              `CEC_SYMS-1:0] z_sat,
    input logic                               fe_mark
);

  localparam int NPORTS = `CEC_NUM_PORTS;
  localparam int PORT_W = `CEC_PORT_W;
  localparam int LEN_MIN = `CEC_SLOT_LEN_MIN;
  localparam int LEN_MAX = 16;
  localparam int Z_EXTRA = 9;
  localparam int FE_LAT = `CEC_FE_LAT;
  localparam int QUEUE_ENTRIES = 8;

  // Reset in the first cycle only, properties from the cycle after
  logic rst = 1'b1;
  logic started = 1'b0;

  always @(posedge clk) begin
    rst     <= 1'b0;
    started <= !rst;
  end

  // Slot source with the scheduler's rules: even first cycles, no overlap,
  // alternating phases over normal slots, and no port issued while it cools
  // down
  logic parity_reg;
  logic [`CEC_LEN_W-1:0] job_left_reg;
  logic phase_reg;
  logic [NPORTS-1:0] cool_reg;
  logic slot_valid;
  logic [`CEC_DESC_W-1:0] slot_desc;
  logic post_done_valid;
  logic [PORT_W-1:0] post_done_port;

  wire job_free = !parity_reg && job_left_reg <= 1;
  wire port_free = !cool_reg[slot_request_port] ||
      (post_done_valid && post_done_port == slot_request_port);
  wire issue = !rst && slot_request && job_free && port_free;

  always @(posedge clk) begin
    if (rst) begin
      parity_reg   <= 1'b0;
      job_left_reg <= '0;
      phase_reg    <= 1'b0;
      slot_valid   <= 1'b0;
    end else begin
      parity_reg <= !parity_reg;
      slot_valid <= issue;
      if (issue) begin
        job_left_reg <= slot_request_hist ? `CEC_LEN_W'(`CEC_HIST_JOB_LEN) : slot_request_len;
        if (!slot_request_hist) phase_reg <= !phase_reg;
      end else if (job_left_reg != 0) begin
        job_left_reg <= job_left_reg - 1'b1;
      end
    end
    if (issue) begin
      slot_desc <= slot_request_desc;
      slot_desc[`CEC_DESC_PORT] <= {{(PORT_W - 2) {1'b0}}, slot_request_port};
      slot_desc[`CEC_DESC_HIST_ONLY] <= slot_request_hist;
      slot_desc[`CEC_DESC_PHASE] <= phase_reg;
      slot_desc[`CEC_CFG_LEN] <= slot_request_len;
    end
  end

  always @(posedge clk) begin
    for (int p = 0; p < NPORTS; p++) begin
      if (rst) begin
        cool_reg[p] <= 1'b0;
      end else if (issue && slot_request_port == p) begin
        cool_reg[p] <= 1'b1;
      end else if (post_done_valid && post_done_port == p) begin
        cool_reg[p] <= 1'b0;
      end
    end
  end

  // z bundle L + 9 cycles after the first cycle, the latest the array gives,
  // and the far-end mark CEC_FE_LAT cycles after that
  localparam int Z_MAX = LEN_MAX + Z_EXTRA;

  logic [Z_MAX-1:0] z_at;
  logic [Z_MAX-1:0] z_phase_at;
  logic [FE_LAT-1:0] fe_pipe;
  logic [FE_LAT-1:0] fe_phase_pipe;

  wire normal_slot = slot_valid && !slot_desc[`CEC_DESC_HIST_ONLY];
  wire [`CEC_LEN_W-1:0] z_delay = slot_desc[`CEC_CFG_LEN] + Z_EXTRA;
  wire z_valid = z_at[0];
  wire z_phase = z_phase_at[0];

  always @(posedge clk) begin
    for (int k = 0; k < Z_MAX; k++) begin
      if (rst) begin
        z_at[k] <= 1'b0;
      end else if (normal_slot && k == z_delay - 1) begin
        z_at[k]       <= 1'b1;
        z_phase_at[k] <= slot_desc[`CEC_DESC_PHASE];
      end else begin
        z_at[k]       <= (k + 1 < Z_MAX) ? z_at[k+1] : 1'b0;
        z_phase_at[k] <= (k + 1 < Z_MAX) ? z_phase_at[k+1] : 1'b0;
      end
    end
    fe_pipe       <= rst ? '0 : {fe_pipe[FE_LAT-2:0], z_valid};
    fe_phase_pipe <= {fe_phase_pipe[FE_LAT-2:0], z_phase};
  end

  // Units under proof
  logic                                  beat_valid;
  logic [               `CEC_BEAT_W-1:0] beat_data;
  logic                                  fbw_valid;
  logic [               `CEC_PORT_W-1:0] fbw_port;
  logic [                           1:0] fbw_mod3;
  logic [      `CEC_SYMS*`CEC_DEC_W-1:0] fbw_dec;
  logic [     `CEC_SYMS*`CEC_GERR_W-1:0] fbw_err;
  logic [                           2:0] fbw_marks;
  logic                                  fb_sat_valid;
  logic [               `CEC_PORT_W-1:0] fb_sat_port;
  logic                                  fbs_valid;
  logic                                  fbs_phase;
  logic [                `CEC_FBS_W-1:0] fbs_data;
  logic                                  fbs_done_valid;
  logic [               `CEC_PORT_W-1:0] fbs_done_port;
  logic                                  loop_gain_valid;
  logic                                  loop_gain_phase;
  logic [               `CEC_GAIN_W-1:0] loop_gain;
  logic                                  cmd_req_valid;
  logic [               `CEC_PORT_W-1:0] cmd_req_port;
  logic [                           3:0] cmd_req_seq;
  logic [           `CEC_LOOP_CMD_W-1:0] cmd_req_phase;
  logic [           `CEC_LOOP_CMD_W-1:0] cmd_req_gain;
  logic                                  loop_flag_valid;
  logic [               `CEC_PORT_W-1:0] loop_flag_port;
  logic                                  loop_flag_lock;
  logic                                  loop_flag_sat;
  logic                                  stat_rd_ack;
  logic [           `CEC_APB_DATA_W-1:0] stat_rd_data;

  cec_fb_state u_fb_state (
      .clk           (clk),
      .rst           (rst),
      .slot_valid    (slot_valid),
      .slot_desc     (slot_desc),
      .slot_rd_valid  (issue && !slot_request_hist),
      .slot_rd_port   ({{(PORT_W - 2) {1'b0}}, slot_request_port}),
      .fbw_valid     (fbw_valid),
      .fbw_port      (fbw_port),
      .fbw_mod3      (fbw_mod3),
      .fbw_dec       (fbw_dec),
      .fbw_err       (fbw_err),
      .fbw_marks     (fbw_marks),
      .fbs_valid     (fbs_valid),
      .fbs_phase     (fbs_phase),
      .fbs_data      (fbs_data),
      .fbs_done_valid(fbs_done_valid),
      .fbs_done_port (fbs_done_port)
  );

  cec_fb_slicer u_fb_slicer (
      .clk            (clk),
      .rst            (rst),
      .slot_valid     (slot_valid),
      .slot_desc      (slot_desc),
      .row_valid      (1'b0),
      .row_phase      (1'b0),
      .row_kind       ('0),
      .row_fb_idx     ('0),
      .row_words      ('0),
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
      .fe_valid       (fe_pipe[FE_LAT-1]),
      .fe_phase       (fe_phase_pipe[FE_LAT-1]),
      .fe_mark        (fe_mark),
      .beat_valid     (beat_valid),
      .beat_data      (beat_data),
      .fbw_valid      (fbw_valid),
      .fbw_port       (fbw_port),
      .fbw_mod3       (fbw_mod3),
      .fbw_dec        (fbw_dec),
      .fbw_err        (fbw_err),
      .fbw_marks      (fbw_marks),
      .sat_valid      (fb_sat_valid),
      .sat_port       (fb_sat_port)
  );

  cec_loops u_loops (
      .clk            (clk),
      .rst            (rst),
      .slot_valid     (slot_valid),
      .slot_desc      (slot_desc),
      .slot_rd_valid  (issue && !slot_request_hist),
      .slot_rd_port   ({{(PORT_W - 2) {1'b0}}, slot_request_port}),
      .bb_rd_peak     (bb_rd_peak),
      .beat_valid     (beat_valid),
      .beat_data      (beat_data),
      .fbw_valid      (fbw_valid),
      .fbw_port       (fbw_port),
      .fbw_marks      (fbw_marks),
      .fbs_done_valid (fbs_done_valid),
      .fbs_done_port  (fbs_done_port),
      .stat_rd_valid  (1'b0),
      .stat_rd_port   ('0),
      .stat_rd_word   ('0),
      .loop_gain_valid(loop_gain_valid),
      .loop_gain_phase(loop_gain_phase),
      .loop_gain      (loop_gain),
      .cmd_req_valid  (cmd_req_valid),
      .cmd_req_port   (cmd_req_port),
      .cmd_req_seq    (cmd_req_seq),
      .cmd_req_phase  (cmd_req_phase),
      .cmd_req_gain   (cmd_req_gain),
      .post_done_valid(post_done_valid),
      .post_done_port (post_done_port),
      .loop_flag_valid(loop_flag_valid),
      .loop_flag_port (loop_flag_port),
      .loop_flag_lock (loop_flag_lock),
      .loop_flag_sat  (loop_flag_sat),
      .stat_rd_ack    (stat_rd_ack),
      .stat_rd_data   (stat_rd_data)
  );

  // Environment
  always_comb begin
    assume (slot_request_port < NPORTS);
    assume (slot_request_len >= LEN_MIN && slot_request_len <= LEN_MAX && !slot_request_len[0]);
  end

  // Blocks of each port in the feedback unit, from the slot to the block exit
  logic [NPORTS-1:0][1:0] in_unit;

  always @(posedge clk) begin
    for (int p = 0; p < NPORTS; p++) begin
      if (rst) begin
        in_unit[p] <= '0;
      end else begin
        in_unit[p] <= in_unit[p] + (normal_slot && slot_desc[`CEC_DESC_PORT] == p ? 1 : 0) -
            (fbw_valid && fbw_port == p ? 1 : 0);
      end
    end
  end

  // Live entries of the loops queue and their ports
  logic [QUEUE_ENTRIES-1:0] queue_live;
  logic [QUEUE_ENTRIES-1:0][PORT_W-1:0] queue_port;

  always_comb begin
    for (int e = 0; e < QUEUE_ENTRIES; e++) begin
      automatic logic phase = e / 4;
      automatic logic [2:0] held = u_loops.tail_ptr_reg[phase] - u_loops.free_ptr_reg[phase];
      automatic logic [2:0] offset = 3'(e % 4) - u_loops.free_ptr_reg[phase];
      queue_live[e] = offset[1:0] < held;
      queue_port[e] = u_loops.ctx_reg[e][PORT_W-1:0];
    end
  end

  // Properties
  always @(posedge clk) begin
    if (started) begin
      for (int p = 0; p < NPORTS; p++) begin
        assert (in_unit[p] <= 1);
        if (fbw_valid && fbw_port == p) assert (in_unit[p] == 1);
      end
      for (int e = 0; e < QUEUE_ENTRIES; e++) begin
        for (int f = e + 1; f < QUEUE_ENTRIES; f++) begin
          assert (!(queue_live[e] && queue_live[f] && queue_port[e] == queue_port[f]));
        end
      end
    end
  end

endmodule
