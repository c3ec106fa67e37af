// Control unit: APB registers, commit and admission, port run state
//
// The register file takes APB accesses, forwards pool-window accesses to the
// coefficient store and status-block reads to the loops and monitor units. A
// write to COMMIT hands the port to the admission block, which evaluates the
// shadow configuration and, when it is accepted, writes it into the port's
// active copy and drives the port's run and generation bits.
`include "cec_defs.vh"

module cec_ctrl (
    input  wire                                  clk,
    input  wire                                  rst,
    input  wire                                  s_apb_psel,
    input  wire                                  s_apb_penable,
    input  wire                                  s_apb_pwrite,
    input  wire [           `CEC_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [           `CEC_APB_DATA_W-1:0] s_apb_pwdata,
    input  wire [                           3:0] s_apb_pstrb,
    input  wire [                           2:0] s_apb_pprot,
    output wire                                  s_apb_pready,
    output wire [           `CEC_APB_DATA_W-1:0] s_apb_prdata,
    output wire                                  s_apb_pslverr,
    output wire                                  irq,
    output wire [            `CEC_NUM_PORTS-1:0] port_run,
    output wire [            `CEC_NUM_PORTS-1:0] port_gen,
    output wire                                  stop_valid,
    output wire [               `CEC_PORT_W-1:0] stop_port,
    input  wire [               `CEC_PORT_W-1:0] cfg_rd_port,
    input  wire                                  cfg_rd_gen,
    output wire [                `CEC_CFG_W-1:0] cfg_rd_data,
    input  wire [               `CEC_PORT_W-1:0] per_rd_port,
    input  wire                                  per_rd_gen,
    output wire [             `CEC_PERIOD_W-1:0] per_rd_data,
    output wire                                  chg_valid,
    output wire [               `CEC_PORT_W-1:0] chg_port,
    output wire [             `CEC_PERIOD_W-1:0] chg_period,
    input  wire                                  issue_valid,
    input  wire [               `CEC_PORT_W-1:0] issue_port,
    input  wire                                  issue_gen,
    input  wire [            `CEC_NUM_PORTS-1:0] port_active,
    output wire                                  pool_req_valid,
    output wire                                  pool_req_write,
    output wire [          `CEC_POOL_ADDR_W-1:0] pool_req_addr,
    output wire [               `CEC_COEF_W-1:0] pool_req_wdata,
    input  wire                                  pool_resp_valid,
    input  wire [               `CEC_COEF_W-1:0] pool_resp_rdata,
    output wire                                  stat_rd_valid,
    output wire [               `CEC_PORT_W-1:0] stat_rd_port,
    output wire [          `CEC_STAT_WORD_W-1:0] stat_rd_word,
    input  wire                                  stat_loops_ack,
    input  wire [           `CEC_APB_DATA_W-1:0] stat_loops_data,
    input  wire                                  stat_mon_ack,
    input  wire [           `CEC_APB_DATA_W-1:0] stat_mon_data,
    input  wire                                  stat_afe_ack,
    input  wire [           `CEC_APB_DATA_W-1:0] stat_afe_data,
    input  wire                                  clear_done,
    input  wire                                  slot_busy,
    input  wire [                           6:0] lane_count,
    input  wire [`CEC_NUM_PORTS*`CEC_FLAG_W-1:0] port_flags,
    input  wire [                          15:0] mon_overruns,
    output wire                                  flag_clr_valid,
    output wire [               `CEC_PORT_W-1:0] flag_clr_port,
    output wire [               `CEC_FLAG_W-1:0] flag_clr_mask,
    output wire                                  ovr_clr_valid,
    output wire [               `CEC_PORT_W-1:0] ovr_clr_port,
    output wire [               `CEC_PORT_W-1:0] mon_port
);

  localparam SHADOW_W = `CEC_CFG_W - `CEC_ROW_W - `CEC_LEN_W;

  wire commit_start;
  wire [`CEC_PORT_W-1:0] commit_port;
  wire evaluating;
  wire commit_done;
  wire [`CEC_PORT_W-1:0] status_port;
  wire [1:0] status_result;
  wire [`CEC_REASON_W-1:0] status_reason;
  wire [`CEC_LOAD_W-1:0] load_value;
  wire [`CEC_LOAD_W-1:0] blocking_value;
  wire [`CEC_NUM_PORTS-1:0] port_pending;
  wire [`CEC_NUM_PORTS-1:0] port_stopping;
  wire [`CEC_NUM_PORTS*`CEC_MODE_W-1:0] port_mode;
  wire shadow_rd_en;
  wire [`CEC_PORT_W-1:0] shadow_rd_port;
  wire [SHADOW_W-1:0] shadow_word;

  // Status answers, one unit per word
  wire stat_rd_ack = stat_loops_ack || stat_mon_ack || stat_afe_ack;
  wire [`CEC_APB_DATA_W-1:0] stat_rd_data = ({`CEC_APB_DATA_W{stat_loops_ack}} & stat_loops_data) |
                                            ({`CEC_APB_DATA_W{stat_mon_ack}} & stat_mon_data) |
                                            ({`CEC_APB_DATA_W{stat_afe_ack}} & stat_afe_data);

  cec_ctrl_apb u_apb (
      .clk            (clk),
      .rst            (rst),
      .s_apb_psel     (s_apb_psel),
      .s_apb_penable  (s_apb_penable),
      .s_apb_pwrite   (s_apb_pwrite),
      .s_apb_paddr    (s_apb_paddr),
      .s_apb_pwdata   (s_apb_pwdata),
      .s_apb_pready   (s_apb_pready),
      .s_apb_prdata   (s_apb_prdata),
      .s_apb_pslverr  (s_apb_pslverr),
      .irq            (irq),
      .clear_done     (clear_done),
      .slot_busy      (slot_busy),
      .lane_count     (lane_count),
      .port_flags     (port_flags),
      .mon_overruns   (mon_overruns),
      .mon_port       (mon_port),
      .flag_clr_valid (flag_clr_valid),
      .flag_clr_port  (flag_clr_port),
      .flag_clr_mask  (flag_clr_mask),
      .ovr_clr_valid  (ovr_clr_valid),
      .ovr_clr_port   (ovr_clr_port),
      .pool_req_valid (pool_req_valid),
      .pool_req_write (pool_req_write),
      .pool_req_addr  (pool_req_addr),
      .pool_req_wdata (pool_req_wdata),
      .pool_resp_valid(pool_resp_valid),
      .pool_resp_rdata(pool_resp_rdata),
      .stat_rd_valid  (stat_rd_valid),
      .stat_rd_port   (stat_rd_port),
      .stat_rd_word   (stat_rd_word),
      .stat_rd_ack    (stat_rd_ack),
      .stat_rd_data   (stat_rd_data),
      .commit_start   (commit_start),
      .commit_port    (commit_port),
      .evaluating     (evaluating),
      .commit_done    (commit_done),
      .status_port    (status_port),
      .status_result  (status_result),
      .status_reason  (status_reason),
      .load_value     (load_value),
      .blocking_value (blocking_value),
      .port_pending   (port_pending),
      .port_stopping  (port_stopping),
      .port_mode      (port_mode),
      .shadow_rd_en   (shadow_rd_en),
      .shadow_rd_port (shadow_rd_port),
      .shadow_word    (shadow_word)
  );

  cec_ctrl_admit u_admit (
      .clk           (clk),
      .rst           (rst),
      .commit_start  (commit_start),
      .commit_port   (commit_port),
      .shadow_rd_en  (shadow_rd_en),
      .shadow_rd_port(shadow_rd_port),
      .shadow_word   (shadow_word),
      .clear_done    (clear_done),
      .issue_valid   (issue_valid),
      .issue_port    (issue_port),
      .issue_gen     (issue_gen),
      .port_active   (port_active),
      .cfg_rd_port   (cfg_rd_port),
      .cfg_rd_gen    (cfg_rd_gen),
      .cfg_rd_data   (cfg_rd_data),
      .per_rd_port   (per_rd_port),
      .per_rd_gen    (per_rd_gen),
      .per_rd_data   (per_rd_data),
      .chg_valid     (chg_valid),
      .chg_port      (chg_port),
      .chg_period    (chg_period),
      .evaluating    (evaluating),
      .commit_done   (commit_done),
      .status_port   (status_port),
      .status_result (status_result),
      .status_reason (status_reason),
      .load_value    (load_value),
      .blocking_value(blocking_value),
      .port_run      (port_run),
      .port_gen      (port_gen),
      .port_pending  (port_pending),
      .port_stopping (port_stopping),
      .port_mode     (port_mode),
      .stop_valid    (stop_valid),
      .stop_port     (stop_port)
  );

  // Strobes and protection are ignored, every write is a full word
  wire unused_apb = &{1'b0, s_apb_pstrb, s_apb_pprot};

endmodule
