// Monitor status words, port flags and the interrupt against the model, included in cec_tb_env

  localparam int STAT_FIRST = 'h14;
  localparam int STAT_END = 'h40;
  localparam int FLAG_BITS = `CEC_FLAG_W;

  // Status words compared at the end of traffic, set by the tests that configure the monitors
  bit mon_check = 0;

  // MON value last written to each port, so tests that leave it at its reset value never touch it
  int shadow_mon[NUM_PORTS];

  function bit [15:0] status_addr(int port, int offset);
    return `CEC_STAT_BASE + 16'(port) * `CEC_PORT_REG_STRIDE + 16'(offset);
  endfunction

  // Words 0x14 to 0x2C against the model, and the words above them read as zero
  task mon_compare(input int port, input string when);
    bit [31:0] word;
    for (int offset = STAT_FIRST; offset < STAT_END; offset += 4) begin
      if (offset == WORD_AFE_STATE || offset == WORD_RX_LEVEL) begin
        status_read(port, offset, when, word);
        continue;
      end
      apb_read(status_addr(port, offset), word);
      check(word == 32'(cec_model_mon_status(port, offset)), "monitor", $sformatf(
            "port %0d status word 0x%02x %s: read %08x, model %08x",
            port,
            offset,
            when,
            word,
            cec_model_mon_status(
                port, offset
            )
            ));
    end
  endtask

  // Flags as the interrupt logic sees them: CONV and LOCK are enabled by IRQ_ENABLE bits 5 and 6, the
  // others by bits 0 to 3
  function bit [FLAG_BITS-1:0] flags_enabled(int flags, bit [31:0] enable);
    bit [FLAG_BITS-1:0] mask;
    mask = '0;
    mask[`CEC_FLAG_OVERRUN] = enable[`CEC_IRQ_OVERRUN];
    mask[`CEC_FLAG_SAT] = enable[`CEC_IRQ_SAT];
    mask[`CEC_FLAG_CLIP] = enable[`CEC_IRQ_CLIP];
    mask[`CEC_FLAG_FAREND] = enable[`CEC_IRQ_FAREND];
    mask[`CEC_FLAG_CONV] = enable[`CEC_IRQ_CONV];
    mask[`CEC_FLAG_LOCK] = enable[`CEC_IRQ_LOCK];
    return FLAG_BITS'(flags) & mask;
  endfunction

  // IRQ_STATUS with the port flags at their bits, COMMIT left out
  function bit [`CEC_IRQ_W-1:0] irq_status_of(bit [FLAG_BITS-1:0] flags);
    bit [`CEC_IRQ_W-1:0] status;
    status = '0;
    status[`CEC_IRQ_OVERRUN] = flags[`CEC_FLAG_OVERRUN];
    status[`CEC_IRQ_SAT] = flags[`CEC_FLAG_SAT];
    status[`CEC_IRQ_CLIP] = flags[`CEC_FLAG_CLIP];
    status[`CEC_IRQ_FAREND] = flags[`CEC_FLAG_FAREND];
    status[`CEC_IRQ_CONV] = flags[`CEC_FLAG_CONV];
    status[`CEC_IRQ_LOCK] = flags[`CEC_FLAG_LOCK];
    return status;
  endfunction

  // IRQ_STATUS, IRQ_PORTS_LO and _HI and the irq pin against the model's flags of every port
  task irq_compare(input string when);
    bit [31:0] enable;
    bit [31:0] status;
    bit [31:0] ports_lo;
    bit [31:0] ports_hi;
    bit [FLAG_BITS-1:0] any;
    bit [`CEC_IRQ_W-1:0] want_status;
    bit [47:0] ports;
    bit want_irq;
    apb_read(REG_IRQ_ENABLE, enable);
    apb_read(REG_IRQ_STATUS, status);
    apb_read(REG_IRQ_PORTS_LO, ports_lo);
    apb_read(REG_IRQ_PORTS_HI, ports_hi);
    any   = '0;
    ports = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      any |= FLAG_BITS'(cec_model_flags(p));
      ports[p] = |flags_enabled(cec_model_flags(p), enable);
    end
    want_irq = (|ports) || (status[`CEC_IRQ_COMMIT] && enable[`CEC_IRQ_COMMIT]);
    want_status = irq_status_of(any);
    want_status[`CEC_IRQ_COMMIT] = status[`CEC_IRQ_COMMIT];
    check(status == 32'(want_status), "irq", $sformatf(
          "IRQ_STATUS %02x %s, model flags give %02x", status, when, want_status));
    check(ports_lo == ports[31:0] && ports_hi == {16'd0, ports[47:32]}, "irq", $sformatf(
          "IRQ_PORTS %04x_%08x %s, model flags give %012x", ports_hi[15:0], ports_lo, when, ports));
    check(
        vif.irq == want_irq, "irq", $sformatf(
        "irq %0d %s with IRQ_ENABLE %02x, want %0d", vif.irq, when, enable[`CEC_IRQ_W-1:0], want_irq
        ));
  endtask

  // Sticky flags of one port against the model
  task flags_compare(input int port, input string when);
    bit [31:0] word;
    apb_read(port_reg(port, PREG_STATUS), word);
    check(word[FLAG_BITS-1:0] == FLAG_BITS'(cec_model_flags(port)), "flags", $sformatf(
          "port %0d flags %b %s, model %b",
          port,
          word[FLAG_BITS-1:0],
          when,
          FLAG_BITS'(cec_model_flags(
              port
          ))
          ));
  endtask

  // Write one to clear, in the engine and in the model. Only call it while no block of the port is in
  // flight, because the model runs a block when its beats arrive and would set the flag again after the clear.
  task flags_clear(input int port, input int mask);
    apb_write(port_reg(port, PREG_STATUS), 32'(mask));
    cec_model_clear_flags(port, mask);
  endtask
