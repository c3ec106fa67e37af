// Gate-level reset check of the synthesized cec_top, started from X
`timescale 1ns / 1ps

module cec_netlist_xcheck_tb;

  localparam RUN_CYCLES = 700;
  localparam APB_TIMEOUT = 600;
  localparam MAX_REPORTS = 40;
  localparam [31:0] ID_VALUE = 32'h0cec0100;

  // Register addresses
  localparam [15:0] ADDR_ID = 16'h0000;
  localparam [15:0] ADDR_STATUS = 16'h0004;
  localparam [15:0] ADDR_IRQ_ENABLE = 16'h0024;
  localparam [15:0] ADDR_MISALIGNED = 16'h0006;
  localparam [15:0] ADDR_POOL_WORD = 16'h8000;

  reg clk;
  reg rst;
  reg s_tdm_frame;
  reg s_tdm_strobe;
  reg [15:0] s_tdm_rx;
  reg [5:0] s_tdm_tx;
  reg s_apb_psel;
  reg s_apb_penable;
  reg s_apb_pwrite;
  reg [15:0] s_apb_paddr;
  reg [31:0] s_apb_pwdata;
  reg [3:0] s_apb_pstrb;
  reg [2:0] s_apb_pprot;
  reg m_axis_tready;

  wire m_cmd_valid;
  wire [1:0] m_cmd_phase;
  wire [1:0] m_cmd_gain;
  wire s_apb_pready;
  wire [31:0] s_apb_prdata;
  wire s_apb_pslverr;
  wire m_axis_tvalid;
  wire [31:0] m_axis_tdata;
  wire [5:0] m_axis_tdest;
  wire m_axis_tlast;
  wire [7:0] m_axis_tuser;
  wire irq;

  cec_top dut (
      .clk          (clk),
      .rst          (rst),
      .s_tdm_frame  (s_tdm_frame),
      .s_tdm_strobe (s_tdm_strobe),
      .s_tdm_rx     (s_tdm_rx),
      .s_tdm_tx     (s_tdm_tx),
      .m_cmd_valid  (m_cmd_valid),
      .m_cmd_phase  (m_cmd_phase),
      .m_cmd_gain   (m_cmd_gain),
      .s_apb_psel   (s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite (s_apb_pwrite),
      .s_apb_paddr  (s_apb_paddr),
      .s_apb_pwdata (s_apb_pwdata),
      .s_apb_pstrb  (s_apb_pstrb),
      .s_apb_pprot  (s_apb_pprot),
      .s_apb_pready (s_apb_pready),
      .s_apb_prdata (s_apb_prdata),
      .s_apb_pslverr(s_apb_pslverr),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tdest (m_axis_tdest),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser),
      .irq          (irq)
  );

  integer cycle;
  integer reset_cycles;
  integer checks;
  integer unknowns;
  integer apb_failures;
  reg checking;
  reg [31:0] read_data;
  reg read_error;

  always #5 clk = ~clk;

  // Cycle count from the first cycle after reset
  always @(posedge clk) begin
    if (rst) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
    end
  end

  task report_unknown;
    input [8*16-1:0] name;
    input value;
    begin
      unknowns = unknowns + 1;
      if (unknowns <= MAX_REPORTS) begin
        $display("XCHECK: %0s is %b in cycle %0d after reset", name, value, cycle);
      end
    end
  endtask

  // Control outputs, sampled mid-cycle
  always @(negedge clk) begin
    if (checking) begin
      checks = checks + 1;
      if (m_axis_tvalid !== 1'b0 && m_axis_tvalid !== 1'b1) report_unknown("m_axis_tvalid", m_axis_tvalid);
      if (s_apb_pready !== 1'b0 && s_apb_pready !== 1'b1) report_unknown("s_apb_pready", s_apb_pready);
      if (s_apb_pslverr !== 1'b0 && s_apb_pslverr !== 1'b1) report_unknown("s_apb_pslverr", s_apb_pslverr);
      if (m_cmd_valid !== 1'b0 && m_cmd_valid !== 1'b1) report_unknown("m_cmd_valid", m_cmd_valid);
      if (irq !== 1'b0 && irq !== 1'b1) report_unknown("irq", irq);
    end
  end

  // TDM frame marker every 48 cycles, no strobes
  always @(posedge clk) begin
    s_tdm_frame <= !rst && (cycle % 48 == 47);
  end

  // Sink ready three cycles in four
  always @(posedge clk) begin
    m_axis_tready <= (cycle % 4 != 3);
  end

  task apb_access;
    input write;
    input [15:0] address;
    input [31:0] data;
    output [31:0] rdata;
    output error;
    integer wait_cycles;
    begin
      @(posedge clk);
      s_apb_psel    <= 1'b1;
      s_apb_penable <= 1'b0;
      s_apb_pwrite  <= write;
      s_apb_paddr   <= address;
      s_apb_pwdata  <= data;
      @(posedge clk);
      s_apb_penable <= 1'b1;
      wait_cycles = 0;
      @(posedge clk);
      while (s_apb_pready !== 1'b1 && wait_cycles < APB_TIMEOUT) begin
        wait_cycles = wait_cycles + 1;
        @(posedge clk);
      end
      rdata = s_apb_prdata;
      error = s_apb_pslverr;
      s_apb_psel    <= 1'b0;
      s_apb_penable <= 1'b0;
      if (wait_cycles >= APB_TIMEOUT) begin
        apb_failures = apb_failures + 1;
        $display("XCHECK: access to 0x%04h got no s_apb_pready within %0d cycles", address,
                 APB_TIMEOUT);
      end
    end
  endtask

  task expect_read;
    input [8*16-1:0] name;
    input [31:0] value;
    input [31:0] expected;
    input [31:0] mask;
    begin
      if ((value & mask) !== (expected & mask)) begin
        apb_failures = apb_failures + 1;
        $display("XCHECK: %0s read 0x%08h, expected 0x%08h under mask 0x%08h", name, value,
                 expected, mask);
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 1;
    clk = 1'b0;
    rst = 1'b1;
    s_tdm_frame = 1'b0;
    s_tdm_strobe = 1'b0;
    s_tdm_rx = 16'h0000;
    s_tdm_tx = 6'h00;
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_pwrite = 1'b0;
    s_apb_paddr = 16'h0000;
    s_apb_pwdata = 32'h0;
    s_apb_pstrb = 4'hf;
    s_apb_pprot = 3'h0;
    m_axis_tready = 1'b1;
    checking = 1'b0;
    checks = 0;
    unknowns = 0;
    apb_failures = 0;

    // Reset for the given number of rising edges, then check from the first cycle after it
    repeat (reset_cycles) @(posedge clk);
    rst <= 1'b0;
    checking = 1'b1;

    // Accesses across the pool clear
    apb_access(1'b0, ADDR_ID, 32'h0, read_data, read_error);
    expect_read("ID", read_data, ID_VALUE, 32'hffffffff);
    apb_access(1'b0, ADDR_STATUS, 32'h0, read_data, read_error);
    $display("STATUS 0x%08h at cycle %0d", read_data, cycle);
    apb_access(1'b1, ADDR_IRQ_ENABLE, 32'h3f, read_data, read_error);
    apb_access(1'b0, ADDR_MISALIGNED, 32'h0, read_data, read_error);
    if (read_error !== 1'b1) begin
      apb_failures = apb_failures + 1;
      $display("XCHECK: misaligned read returned s_apb_pslverr %b", read_error);
    end
    apb_access(1'b0, ADDR_POOL_WORD, 32'h0, read_data, read_error);
    $display("pool word 0 read at cycle %0d", cycle);
    expect_read("pool word 0", read_data, 32'h0, 32'hffffffff);
    apb_access(1'b0, ADDR_STATUS, 32'h0, read_data, read_error);
    expect_read("STATUS.READY", read_data, 32'h1, 32'h1);

    while (cycle < RUN_CYCLES) @(posedge clk);
    @(negedge clk);
    checking = 1'b0;

    if (unknowns == 0 && apb_failures == 0 && checks >= RUN_CYCLES) begin
      $display("PASS netlist xcheck: %0d cycles after a reset of %0d, every control output known",
               checks, reset_cycles);
      $finish;
    end
    $display("FAIL netlist xcheck: %0d unknown control values, %0d failed accesses in %0d cycles",
             unknowns, apb_failures, checks);
    $fatal(1, "netlist xcheck");
  end

endmodule
