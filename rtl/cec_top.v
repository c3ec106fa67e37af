// Crocus-EC engine top level
//
// The AFE interface assembles each port's blocks, the scheduler issues one slot
// per ready block, and the slot streams the port's coefficient rows through the
// array and the adaptation unit. Decided symbols leave on AXI4-Stream, and the
// loops unit turns them into AFE commands. The top level only connects the
// units.
`include "cec_defs.vh"

module cec_top (
    input  wire                        clk,
    input  wire                        rst,
    input  wire                        s_tdm_frame,
    input  wire                        s_tdm_strobe,
    input  wire [       `CEC_RX_W-1:0] s_tdm_rx,
    input  wire [       `CEC_TX_W-1:0] s_tdm_tx,
    output wire                        m_cmd_valid,
    output wire [                 1:0] m_cmd_phase,
    output wire [                 1:0] m_cmd_gain,
    input  wire                        s_apb_psel,
    input  wire                        s_apb_penable,
    input  wire                        s_apb_pwrite,
    input  wire [ `CEC_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [ `CEC_APB_DATA_W-1:0] s_apb_pwdata,
    input  wire [                 3:0] s_apb_pstrb,
    input  wire [                 2:0] s_apb_pprot,
    output wire                        s_apb_pready,
    output wire [ `CEC_APB_DATA_W-1:0] s_apb_prdata,
    output wire                        s_apb_pslverr,
    output wire                        m_axis_tvalid,
    input  wire                        m_axis_tready,
    output wire [`CEC_AXIS_DATA_W-1:0] m_axis_tdata,
    output wire [     `CEC_PORT_W-1:0] m_axis_tdest,
    output wire                        m_axis_tlast,
    output wire [`CEC_AXIS_USER_W-1:0] m_axis_tuser,
    output wire                        irq
);

  localparam PORTS = `CEC_NUM_PORTS;
  localparam PORT_W = `CEC_PORT_W;
  localparam ROW_BITS = `CEC_ROW_WORDS * `CEC_COEF_W;
  localparam KIND_BITS = `CEC_ROW_WORDS * `CEC_KIND_W;
  localparam FB_IDX_BITS = `CEC_ROW_WORDS * 4;
  localparam TX_WIN_BITS = `CEC_TX_WIN * `CEC_TX_W;
  localparam RX_WIN_BITS = `CEC_RX_WIN * `CEC_RX_W;
  localparam Z_BITS = `CEC_SYMS * `CEC_Z_W;

  // Control to AFE interface and scheduler
  wire [PORTS-1:0] port_run;
  wire [PORTS-1:0] port_gen;
  wire stop_valid;
  wire [PORT_W-1:0] stop_port;

  // Block ready and block buffer
  wire rdy_valid;
  wire [PORT_W-1:0] rdy_port;
  wire [`CEC_BUF_W-1:0] rdy_buf;
  wire rdy_gen;
  wire rdy_clip;
  wire bb_rd_en;
  wire [PORT_W-1:0] bb_rd_port;
  wire [`CEC_BUF_W-1:0] bb_rd_buf;
  wire job_rd_valid;
  wire [PORT_W-1:0] job_rd_port;
  wire [`CEC_BUF_W-1:0] job_rd_buf;
  // The bits above the block's raw peak are zero.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`CEC_BB_W-1:0] bb_rd_data;
  /* verilator lint_on UNUSEDSIGNAL */

  // Scheduler
  wire [PORT_W-1:0] cfg_rd_port;
  wire cfg_rd_gen;
  wire [`CEC_CFG_W-1:0] cfg_rd_data;
  wire [PORT_W-1:0] per_rd_port;
  wire per_rd_gen;
  wire [`CEC_PERIOD_W-1:0] per_rd_data;
  wire chg_valid;
  wire [PORT_W-1:0] chg_port;
  wire [`CEC_PERIOD_W-1:0] chg_period;
  wire slot_valid;
  wire [`CEC_DESC_W-1:0] slot_desc;
  wire slot_busy;
  // Timestamp seen only by the bound checkers
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`CEC_TS_W-1:0] now;
  /* verilator lint_on UNUSEDSIGNAL */
  wire issue_valid;
  wire [PORT_W-1:0] issue_port;
  wire issue_gen;
  wire overrun_valid;
  wire [PORT_W-1:0] overrun_port;
  wire [PORTS-1:0] port_active;
  wire credit_take;
  wire credit_ok;
  wire gap_req;
  wire gap_ack;

  // Row sequencer
  wire seq_valid;
  wire seq_first;
  wire seq_last;
  wire seq_phase;
  wire [`CEC_ROW_W-1:0] seq_row;
  wire [`CEC_POOL_ADDR_W-1:0] seq_addr;
  wire [KIND_BITS-1:0] seq_kind;
  wire [FB_IDX_BITS-1:0] seq_fb_idx;

  // Row bus
  wire row_valid;
  wire row_first;
  wire row_last;
  wire row_phase;
  wire [`CEC_ROW_W-1:0] row_index;
  wire [`CEC_POOL_ADDR_W-1:0] row_addr;
  wire [KIND_BITS-1:0] row_kind;
  wire [FB_IDX_BITS-1:0] row_fb_idx;
  wire [ROW_BITS-1:0] row_words;

  // History windows
  wire [TX_WIN_BITS-1:0] win_tx;
  wire [RX_WIN_BITS-1:0] win_rx;
  wire [TX_WIN_BITS-1:0] win_tx_grad;
  wire [RX_WIN_BITS-1:0] win_rx_grad;

  // Write-back
  wire wb_valid;
  wire [`CEC_POOL_ADDR_W-1:0] wb_addr;
  wire [ROW_BITS-1:0] wb_words;
  wire [`CEC_ROW_WORDS-1:0] wb_mask;

  // Pool window
  wire pool_req_valid;
  wire pool_req_write;
  wire [`CEC_POOL_ADDR_W-1:0] pool_req_addr;
  wire [`CEC_COEF_W-1:0] pool_req_wdata;
  wire pool_resp_valid;
  wire [`CEC_COEF_W-1:0] pool_resp_rdata;
  wire clear_done;

  // Array to feedback
  wire z_valid;
  wire z_phase;
  wire [Z_BITS-1:0] z_values;
  wire [Z_BITS-1:0] z_est;
  wire [`CEC_SYMS-1:0] z_sat;
  wire [6:0] lane_count;

  // Read requests of a normal slot, to the state and block buffer readers
  wire slot_rd_valid;
  wire [PORT_W-1:0] slot_rd_port;
  wire [`CEC_BUF_W-1:0] slot_rd_buf;

  // Feedback state
  wire fbs_valid;
  wire fbs_phase;
  wire [`CEC_FBS_W-1:0] fbs_data;
  wire fbs_done_valid;
  wire [PORT_W-1:0] fbs_done_port;
  wire post_done_valid;
  wire [PORT_W-1:0] post_done_port;
  wire fbw_valid;
  wire [PORT_W-1:0] fbw_port;
  wire [1:0] fbw_mod3;
  wire [`CEC_FBS_DEC_GROUP_W-1:0] fbw_dec;
  wire [`CEC_SYMS*`CEC_GERR_W-1:0] fbw_err;
  wire [2:0] fbw_marks;

  // Output beats and monitors
  wire beat_valid;
  wire [`CEC_BEAT_W-1:0] beat_data;
  wire fb_sat_valid;
  wire [PORT_W-1:0] fb_sat_port;
  wire adapt_sat_valid;
  wire [PORT_W-1:0] adapt_sat_port;
  wire [PORTS*`CEC_FLAG_W-1:0] port_flags;
  wire flag_clr_valid;
  wire [PORT_W-1:0] flag_clr_port;
  wire [`CEC_FLAG_W-1:0] flag_clr_mask;
  wire ovr_clr_valid;
  wire [PORT_W-1:0] ovr_clr_port;
  wire [PORT_W-1:0] mon_port;
  wire [15:0] mon_overruns;

  // Timing and gain loops
  wire loop_gain_valid;
  wire loop_gain_phase;
  wire [`CEC_GAIN_W-1:0] loop_gain;
  wire cmd_req_valid;
  wire [PORT_W-1:0] cmd_req_port;
  wire [3:0] cmd_req_seq;
  wire [`CEC_LOOP_CMD_W-1:0] cmd_req_phase;
  wire [`CEC_LOOP_CMD_W-1:0] cmd_req_gain;
  wire afe_sat_valid;
  wire [PORT_W-1:0] afe_sat_port;
  wire loop_flag_valid;
  wire [PORT_W-1:0] loop_flag_port;
  wire loop_flag_lock;
  wire loop_flag_sat;

  // Monitors
  wire fe_valid;
  wire fe_phase;
  wire fe_mark;
  wire farend_valid;
  wire [PORT_W-1:0] farend_port;
  wire conv_valid;
  wire [PORT_W-1:0] conv_port;

  // Status-block reads and the answers of the AFE interface, loops and monitors
  wire stat_rd_valid;
  wire [PORT_W-1:0] stat_rd_port;
  wire [`CEC_STAT_WORD_W-1:0] stat_rd_word;
  wire loop_stat_rd_ack;
  wire [`CEC_APB_DATA_W-1:0] loop_stat_rd_data;
  wire mon_stat_rd_ack;
  wire [`CEC_APB_DATA_W-1:0] mon_stat_rd_data;
  wire afe_stat_rd_ack;
  wire [`CEC_APB_DATA_W-1:0] afe_stat_rd_data;

  cec_ctrl u_ctrl (
      .clk            (clk),
      .rst            (rst),
      .s_apb_psel     (s_apb_psel),
      .s_apb_penable  (s_apb_penable),
      .s_apb_pwrite   (s_apb_pwrite),
      .s_apb_paddr    (s_apb_paddr),
      .s_apb_pwdata   (s_apb_pwdata),
      .s_apb_pstrb    (s_apb_pstrb),
      .s_apb_pprot    (s_apb_pprot),
      .s_apb_pready   (s_apb_pready),
      .s_apb_prdata   (s_apb_prdata),
      .s_apb_pslverr  (s_apb_pslverr),
      .irq            (irq),
      .port_run       (port_run),
      .port_gen       (port_gen),
      .stop_valid     (stop_valid),
      .stop_port      (stop_port),
      .cfg_rd_port    (cfg_rd_port),
      .cfg_rd_gen     (cfg_rd_gen),
      .cfg_rd_data    (cfg_rd_data),
      .per_rd_port    (per_rd_port),
      .per_rd_gen     (per_rd_gen),
      .per_rd_data    (per_rd_data),
      .chg_valid      (chg_valid),
      .chg_port       (chg_port),
      .chg_period     (chg_period),
      .issue_valid    (issue_valid),
      .issue_port     (issue_port),
      .issue_gen      (issue_gen),
      .port_active    (port_active),
      .pool_req_valid (pool_req_valid),
      .pool_req_write (pool_req_write),
      .pool_req_addr  (pool_req_addr),
      .pool_req_wdata (pool_req_wdata),
      .pool_resp_valid(pool_resp_valid),
      .pool_resp_rdata(pool_resp_rdata),
      .stat_rd_valid  (stat_rd_valid),
      .stat_rd_port   (stat_rd_port),
      .stat_rd_word   (stat_rd_word),
      .stat_loops_ack (loop_stat_rd_ack),
      .stat_loops_data(loop_stat_rd_data),
      .stat_mon_ack   (mon_stat_rd_ack),
      .stat_mon_data  (mon_stat_rd_data),
      .stat_afe_ack   (afe_stat_rd_ack),
      .stat_afe_data  (afe_stat_rd_data),
      .clear_done     (clear_done),
      .slot_busy      (slot_busy),
      .lane_count     (lane_count),
      .port_flags     (port_flags),
      .flag_clr_valid (flag_clr_valid),
      .flag_clr_port  (flag_clr_port),
      .flag_clr_mask  (flag_clr_mask),
      .ovr_clr_valid  (ovr_clr_valid),
      .ovr_clr_port   (ovr_clr_port),
      .mon_port       (mon_port),
      .mon_overruns   (mon_overruns)
  );

  cec_afe_if u_afe_if (
      .clk          (clk),
      .rst          (rst),
      .s_tdm_frame  (s_tdm_frame),
      .s_tdm_strobe (s_tdm_strobe),
      .s_tdm_rx     (s_tdm_rx),
      .s_tdm_tx     (s_tdm_tx),
      .m_cmd_valid  (m_cmd_valid),
      .m_cmd_phase  (m_cmd_phase),
      .m_cmd_gain   (m_cmd_gain),
      .port_run     (port_run),
      .port_gen     (port_gen),
      .stop_valid   (stop_valid),
      .stop_port    (stop_port),
      .rdy_valid    (rdy_valid),
      .rdy_port     (rdy_port),
      .rdy_buf      (rdy_buf),
      .rdy_gen      (rdy_gen),
      .rdy_clip     (rdy_clip),
      .bb_rd_en     (bb_rd_en),
      .bb_rd_port   (bb_rd_port),
      .bb_rd_buf    (bb_rd_buf),
      .cmd_req_valid(cmd_req_valid),
      .cmd_req_port (cmd_req_port),
      .cmd_req_seq  (cmd_req_seq),
      .cmd_req_phase(cmd_req_phase),
      .cmd_req_gain (cmd_req_gain),
      .stat_rd_valid(stat_rd_valid),
      .stat_rd_port (stat_rd_port),
      .stat_rd_word (stat_rd_word),
      .stat_rd_ack  (afe_stat_rd_ack),
      .stat_rd_data (afe_stat_rd_data),
      .afe_sat_valid(afe_sat_valid),
      .afe_sat_port (afe_sat_port),
      .bb_rd_data   (bb_rd_data)
  );

  cec_sched u_sched (
      .clk           (clk),
      .rst           (rst),
      .rdy_valid     (rdy_valid),
      .rdy_port      (rdy_port),
      .rdy_buf       (rdy_buf),
      .rdy_gen       (rdy_gen),
      .rdy_clip      (rdy_clip),
      .port_run      (port_run),
      .stop_valid    (stop_valid),
      .stop_port     (stop_port),
      .cfg_rd_port   (cfg_rd_port),
      .cfg_rd_gen    (cfg_rd_gen),
      .cfg_rd_data   (cfg_rd_data),
      .per_rd_port   (per_rd_port),
      .per_rd_gen    (per_rd_gen),
      .per_rd_data   (per_rd_data),
      .chg_valid     (chg_valid),
      .chg_port      (chg_port),
      .chg_period    (chg_period),
      .fbs_done_valid(post_done_valid),
      .fbs_done_port (post_done_port),
      .credit_ok     (credit_ok),
      .gap_req       (gap_req),
      .slot_valid    (slot_valid),
      .slot_desc     (slot_desc),
      .slot_busy     (slot_busy),
      .now           (now),
      .issue_valid   (issue_valid),
      .issue_port    (issue_port),
      .issue_gen     (issue_gen),
      .overrun_valid (overrun_valid),
      .overrun_port  (overrun_port),
      .port_active   (port_active),
      .credit_take   (credit_take),
      .gap_ack       (gap_ack),
      .job_rd_valid  (job_rd_valid),
      .job_rd_port   (job_rd_port),
      .job_rd_buf    (job_rd_buf),
      .slot_rd_valid (slot_rd_valid),
      .slot_rd_port  (slot_rd_port),
      .slot_rd_buf   (slot_rd_buf)
  );

  cec_row_seq u_row_seq (
      .clk       (clk),
      .rst       (rst),
      .slot_valid(slot_valid),
      .slot_desc (slot_desc),
      .seq_valid (seq_valid),
      .seq_first (seq_first),
      .seq_last  (seq_last),
      .seq_phase (seq_phase),
      .seq_row   (seq_row),
      .seq_addr  (seq_addr),
      .seq_kind  (seq_kind),
      .seq_fb_idx(seq_fb_idx)
  );

  cec_coef_store u_coef_store (
      .clk            (clk),
      .rst            (rst),
      .seq_valid      (seq_valid),
      .seq_first      (seq_first),
      .seq_last       (seq_last),
      .seq_phase      (seq_phase),
      .seq_row        (seq_row),
      .seq_addr       (seq_addr),
      .seq_kind       (seq_kind),
      .seq_fb_idx     (seq_fb_idx),
      .wb_valid       (wb_valid),
      .wb_addr        (wb_addr),
      .wb_words       (wb_words),
      .wb_mask        (wb_mask),
      .pool_req_valid (pool_req_valid),
      .pool_req_write (pool_req_write),
      .pool_req_addr  (pool_req_addr),
      .pool_req_wdata (pool_req_wdata),
      .gap_ack        (gap_ack),
      .row_valid      (row_valid),
      .row_first      (row_first),
      .row_last       (row_last),
      .row_phase      (row_phase),
      .row_index      (row_index),
      .row_addr       (row_addr),
      .row_kind       (row_kind),
      .row_fb_idx     (row_fb_idx),
      .row_words      (row_words),
      .pool_resp_valid(pool_resp_valid),
      .pool_resp_rdata(pool_resp_rdata),
      .gap_req        (gap_req),
      .clear_done     (clear_done)
  );

  cec_hist_store u_hist_store (
      .clk          (clk),
      .rst          (rst),
      .slot_valid   (slot_valid),
      .slot_desc    (slot_desc),
      .seq_valid    (seq_valid),
      .seq_first    (seq_first),
      .seq_last     (seq_last),
      .seq_row      (seq_row),
      .slot_rd_valid(slot_rd_valid),
      .slot_rd_port (slot_rd_port),
      .slot_rd_buf  (slot_rd_buf),
      .job_rd_valid (job_rd_valid),
      .job_rd_port  (job_rd_port),
      .job_rd_buf   (job_rd_buf),
      .bb_rd_data   (bb_rd_data[`CEC_BB_SYMS_W-1:0]),
      .bb_rd_en     (bb_rd_en),
      .bb_rd_port   (bb_rd_port),
      .bb_rd_buf    (bb_rd_buf),
      .win_tx       (win_tx),
      .win_rx       (win_rx),
      .win_tx_grad  (win_tx_grad),
      .win_rx_grad  (win_rx_grad)
  );

  cec_ff_array u_ff_array (
      .clk       (clk),
      .rst       (rst),
      .slot_valid(slot_valid),
      .slot_desc (slot_desc),
      .row_valid (row_valid),
      .row_first (row_first),
      .row_last  (row_last),
      .row_phase (row_phase),
      .row_kind  (row_kind),
      .row_words (row_words),
      .win_tx    (win_tx),
      .win_rx    (win_rx),
      .z_valid   (z_valid),
      .z_phase   (z_phase),
      .z_values  (z_values),
      .z_est     (z_est),
      .z_sat     (z_sat),
      .lane_count(lane_count)
  );

  cec_fb_state u_fb_state (
      .clk           (clk),
      .rst           (rst),
      .slot_valid    (slot_valid),
      .slot_desc     (slot_desc),
      .slot_rd_valid (slot_rd_valid),
      .slot_rd_port  (slot_rd_port),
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
      .slot_rd_valid  (slot_rd_valid),
      .slot_rd_port   (slot_rd_port),
      .bb_rd_peak     (bb_rd_data[`CEC_BB_PEAK]),
      .beat_valid     (beat_valid),
      .beat_data      (beat_data),
      .fbw_valid      (fbw_valid),
      .fbw_port       (fbw_port),
      .fbw_marks      (fbw_marks),
      .fbs_done_valid (fbs_done_valid),
      .fbs_done_port  (fbs_done_port),
      .stat_rd_valid  (stat_rd_valid),
      .stat_rd_port   (stat_rd_port),
      .stat_rd_word   (stat_rd_word),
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
      .stat_rd_ack    (loop_stat_rd_ack),
      .stat_rd_data   (loop_stat_rd_data)
  );

  cec_adapt u_adapt (
      .clk        (clk),
      .rst        (rst),
      .slot_valid (slot_valid),
      .slot_desc  (slot_desc),
      .row_valid  (row_valid),
      .row_first  (row_first),
      .row_last   (row_last),
      .row_phase  (row_phase),
      .row_index  (row_index),
      .row_addr   (row_addr),
      .row_kind   (row_kind),
      .row_fb_idx (row_fb_idx),
      .row_words  (row_words),
      .win_tx_grad(win_tx_grad),
      .win_rx_grad(win_rx_grad),
      .fbs_valid  (fbs_valid),
      .fbs_phase  (fbs_phase),
      .fbs_data   (fbs_data),
      .wb_valid   (wb_valid),
      .wb_addr    (wb_addr),
      .wb_words   (wb_words),
      .wb_mask    (wb_mask),
      .sat_valid  (adapt_sat_valid),
      .sat_port   (adapt_sat_port)
  );

  cec_out_mon u_out_mon (
      .clk            (clk),
      .rst            (rst),
      .beat_valid     (beat_valid),
      .beat_data      (beat_data),
      .credit_take    (credit_take),
      .m_axis_tready  (m_axis_tready),
      .overrun_valid  (overrun_valid),
      .overrun_port   (overrun_port),
      .fb_sat_valid   (fb_sat_valid),
      .fb_sat_port    (fb_sat_port),
      .adapt_sat_valid(adapt_sat_valid),
      .adapt_sat_port (adapt_sat_port),
      .afe_sat_valid  (afe_sat_valid),
      .afe_sat_port   (afe_sat_port),
      .farend_valid   (farend_valid),
      .farend_port    (farend_port),
      .conv_valid     (conv_valid),
      .conv_port      (conv_port),
      .loop_flag_valid(loop_flag_valid),
      .loop_flag_port (loop_flag_port),
      .loop_flag_lock (loop_flag_lock),
      .loop_flag_sat  (loop_flag_sat),
      .slot_valid     (slot_valid),
      .slot_desc      (slot_desc),
      .flag_clr_valid (flag_clr_valid),
      .flag_clr_port  (flag_clr_port),
      .flag_clr_mask  (flag_clr_mask),
      .ovr_clr_valid  (ovr_clr_valid),
      .ovr_clr_port   (ovr_clr_port),
      .mon_port       (mon_port),
      .credit_ok      (credit_ok),
      .m_axis_tvalid  (m_axis_tvalid),
      .m_axis_tdata   (m_axis_tdata),
      .m_axis_tdest   (m_axis_tdest),
      .m_axis_tlast   (m_axis_tlast),
      .m_axis_tuser   (m_axis_tuser),
      .port_flags     (port_flags),
      .mon_overruns   (mon_overruns)
  );

  cec_mon u_mon (
      .clk          (clk),
      .rst          (rst),
      .slot_valid   (slot_valid),
      .slot_desc    (slot_desc),
      .slot_rd_valid(slot_rd_valid),
      .slot_rd_port (slot_rd_port),
      .z_valid      (z_valid),
      .z_phase      (z_phase),
      .z_values     (z_values),
      .z_est        (z_est),
      .fbw_valid    (fbw_valid),
      .fbw_port     (fbw_port),
      .fbw_err      (fbw_err),
      .stat_rd_valid(stat_rd_valid),
      .stat_rd_port (stat_rd_port),
      .stat_rd_word (stat_rd_word),
      .fe_valid     (fe_valid),
      .fe_phase     (fe_phase),
      .fe_mark      (fe_mark),
      .farend_valid (farend_valid),
      .farend_port  (farend_port),
      .conv_valid   (conv_valid),
      .conv_port    (conv_port),
      .stat_rd_ack  (mon_stat_rd_ack),
      .stat_rd_data (mon_stat_rd_data)
  );

endmodule
