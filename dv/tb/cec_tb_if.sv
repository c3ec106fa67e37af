// Engine pins and the internal slot nets seen by the testbench classes
`include "cec_defs.vh"

interface cec_tb_if (
    input logic clk
);

  logic rst;
  longint cycle;

  logic s_tdm_frame;
  logic s_tdm_strobe;
  logic [15:0] s_tdm_rx;
  logic [5:0] s_tdm_tx;
  logic m_cmd_valid;
  logic [1:0] m_cmd_phase;
  logic [1:0] m_cmd_gain;
  logic s_apb_psel;
  logic s_apb_penable;
  logic s_apb_pwrite;
  logic [15:0] s_apb_paddr;
  logic [31:0] s_apb_pwdata;
  logic [3:0] s_apb_pstrb;
  logic [2:0] s_apb_pprot;
  logic s_apb_pready;
  logic [31:0] s_apb_prdata;
  logic s_apb_pslverr;
  logic m_axis_tvalid;
  logic m_axis_tready;
  logic [31:0] m_axis_tdata;
  logic [5:0] m_axis_tdest;
  logic m_axis_tlast;
  logic [7:0] m_axis_tuser;
  logic irq;

  logic slot_valid;
  logic [`CEC_DESC_W-1:0] slot_desc;
  logic chg_valid;
  logic [`CEC_PORT_W-1:0] chg_port;
  logic [`CEC_PORT_W-1:0] cfg_rd_port;
  logic cfg_rd_gen;

endinterface
