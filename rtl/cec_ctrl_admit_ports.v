// Port run state, pending stage and release of stopped ports
//
// Every port keeps its run, stopping, pending and generation bits. A port is
// charged its load plus an excess, which is held while a change from a larger
// load is pending and after a stop that cancelled that change. The pending
// stage ends a change at the first issued or dropped block of the new
// generation, and the release stage returns the whole charge of a stopped port
// once it has settled and left the engine, one port at a time.
`include "cec_defs.vh"

module cec_ctrl_admit_ports (
    input  wire                                  clk,
    input  wire                                  rst,
    input  wire                                  shadow_rd_en,
    input  wire                                  issue_valid,
    input  wire [               `CEC_PORT_W-1:0] issue_port,
    input  wire                                  issue_gen,
    input  wire [            `CEC_NUM_PORTS-1:0] port_active,
    input  wire                                  finish_config,
    input  wire                                  finish_stop,
    input  wire [               `CEC_PORT_W-1:0] eval_port,
    input  wire                                  snap_gen,
    input  wire [               `CEC_MODE_W-1:0] cand_mode,
    input  wire [               `CEC_LOAD_W-1:0] port_word_u,
    input  wire [               `CEC_LOAD_W-1:0] excess_word,
    output wire [            `CEC_NUM_PORTS-1:0] run,
    output wire [            `CEC_NUM_PORTS-1:0] stopping,
    output wire [            `CEC_NUM_PORTS-1:0] pending,
    output wire [            `CEC_NUM_PORTS-1:0] gen,
    output wire [`CEC_NUM_PORTS*`CEC_MODE_W-1:0] port_mode,
    output wire                                  pend_apply,
    output reg  [               `CEC_PORT_W-1:0] pend_port_reg,
    output reg  [               `CEC_LOAD_W-1:0] pend_delta_reg,
    output wire                                  release_read,
    output reg  [               `CEC_PORT_W-1:0] release_port,
    output wire                                  release_apply,
    output reg  [               `CEC_LOAD_W-1:0] release_charge
);

  localparam PORTS = `CEC_NUM_PORTS;
  localparam LOAD_W = `CEC_LOAD_W;
  localparam SETTLE_W = 3;

  localparam [2:0] RELEASE_IDLE = 3'd0;
  localparam [2:0] RELEASE_READ = 3'd1;
  localparam [2:0] RELEASE_CAPTURE = 3'd2;
  localparam [2:0] RELEASE_SUM = 3'd3;
  localparam [2:0] RELEASE_APPLY = 3'd4;

  wire [PORTS-1:0] settled;
  wire [PORTS-1:0] excess_live;

  // Pending ends with the first issued or dropped block of the new generation
  reg issue_valid_reg;
  reg [`CEC_PORT_W-1:0] issue_port_reg;
  reg issue_gen_reg;
  reg pend_valid_reg;

  // A second event of the port right behind the first is dropped here, since
  // the first has not cleared the pending bit yet. A stop accepted between the
  // two stages does not cancel the release of the old entry, because every
  // slot of the old generation has finished once the new one issues.
  wire pend_repeat = pend_valid_reg && (pend_port_reg == issue_port_reg);
  wire pend_hit = issue_valid_reg && pending[issue_port_reg] && !pend_repeat &&
                  (gen[issue_port_reg] == issue_gen_reg);
  assign pend_apply = pend_valid_reg;

  always @(posedge clk) begin
    if (rst) begin
      issue_valid_reg <= 1'b0;
      pend_valid_reg  <= 1'b0;
    end else begin
      issue_valid_reg <= issue_valid;
      pend_valid_reg  <= pend_hit;
    end
    issue_port_reg <= issue_port;
    issue_gen_reg  <= issue_gen;
    pend_port_reg  <= issue_port_reg;
    pend_delta_reg <= excess_word;
  end

  // Release of stopped ports, one at a time
  // The release reads both tables in a cycle that neither the commit nor the
  // pending stage uses, which is never more than a cycle away.
  reg [2:0] release_state;
  reg [LOAD_W-1:0] release_cur;
  reg [LOAD_W-1:0] release_excess;
  reg release_excess_live;
  wire [PORTS-1:0] release_ready = stopping & ~port_active & settled;
  wire [`CEC_PORT_W-1:0] release_pick;

  // Lowest ready port, found by a tree of (found, index) pairs to keep the
  // pick logarithmic in depth
  localparam PICK_SIZE = 1 << `CEC_PORT_W;
  wire [2*PICK_SIZE-2:0] pick_found;
  wire [(2*PICK_SIZE-1)*`CEC_PORT_W-1:0] pick_index;

  genvar n;
  generate
    for (n = 0; n < PICK_SIZE; n = n + 1) begin : g_pick_leaf
      localparam [`CEC_PORT_W-1:0] LEAF_PORT = n;
      if (n < PORTS) begin : g_port
        assign pick_found[PICK_SIZE-1+n] = release_ready[n];
      end else begin : g_pad
        assign pick_found[PICK_SIZE-1+n] = 1'b0;
      end
      assign pick_index[(PICK_SIZE-1+n)*`CEC_PORT_W+:`CEC_PORT_W] = LEAF_PORT;
    end

    for (n = 0; n < PICK_SIZE - 1; n = n + 1) begin : g_pick_node
      wire low_found = pick_found[2*n+1];
      assign pick_found[n] = low_found || pick_found[2*n+2];
      assign pick_index[n*`CEC_PORT_W+:`CEC_PORT_W] =
          low_found ? pick_index[(2*n+1)*`CEC_PORT_W+:`CEC_PORT_W] :
                      pick_index[(2*n+2)*`CEC_PORT_W+:`CEC_PORT_W];
    end
  endgenerate

  assign release_pick  = pick_index[`CEC_PORT_W-1:0];
  assign release_read  = (release_state == RELEASE_READ) && !shadow_rd_en && !issue_valid;
  assign release_apply = release_state == RELEASE_APPLY;

  always @(posedge clk) begin
    if (rst) begin
      release_state <= RELEASE_IDLE;
      release_port  <= {`CEC_PORT_W{1'b0}};
    end else begin
      case (release_state)
        RELEASE_IDLE: begin
          if (pick_found[0]) begin
            release_port  <= release_pick;
            release_state <= RELEASE_READ;
          end
        end
        RELEASE_READ: begin
          if (release_read) begin
            release_state <= RELEASE_CAPTURE;
          end
        end
        RELEASE_CAPTURE: begin
          release_state <= RELEASE_SUM;
        end
        RELEASE_SUM: begin
          release_state <= RELEASE_APPLY;
        end
        default: begin
          release_state <= RELEASE_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (release_state == RELEASE_CAPTURE) begin
      release_cur         <= port_word_u;
      release_excess      <= excess_word;
      release_excess_live <= excess_live[release_port];
    end
    if (release_state == RELEASE_SUM) begin
      release_charge <= release_cur + (release_excess_live ? release_excess : {LOAD_W{1'b0}});
    end
  end

  // Per-port run state
  // Mode off drops the run state at once and cancels a pending change.
  genvar p;
  generate
    for (p = 0; p < PORTS; p = p + 1) begin : g_port
      wire stop_here = finish_stop && (eval_port == p);
      wire config_here = finish_config && (eval_port == p);
      wire pend_here = pend_apply && (pend_port_reg == p);
      wire release_here = release_apply && (release_port == p);
      reg run_reg;
      reg stopping_reg;
      reg pending_reg;
      reg gen_reg;
      reg data_mode_reg;
      reg excess_live_reg;
      reg [SETTLE_W-1:0] settle_reg;

      always @(posedge clk) begin
        if (rst) begin
          run_reg         <= 1'b0;
          stopping_reg    <= 1'b0;
          pending_reg     <= 1'b0;
          gen_reg         <= 1'b0;
          data_mode_reg   <= 1'b0;
          excess_live_reg <= 1'b0;
        end else begin
          if (pend_here) begin
            pending_reg     <= 1'b0;
            excess_live_reg <= 1'b0;
          end
          if (release_here) begin
            stopping_reg <= 1'b0;
          end
          if (stop_here) begin
            run_reg      <= 1'b0;
            stopping_reg <= 1'b1;
            pending_reg  <= 1'b0;
          end
          if (config_here) begin
            run_reg         <= 1'b1;
            pending_reg     <= 1'b1;
            gen_reg         <= ~snap_gen;
            data_mode_reg   <= cand_mode == `CEC_MODE_DATA;
            excess_live_reg <= 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          settle_reg <= {SETTLE_W{1'b0}};
        end else if (stop_here) begin
          settle_reg <= `CEC_STOP_SETTLE;
        end else if (settle_reg != {SETTLE_W{1'b0}}) begin
          settle_reg <= settle_reg - 1'b1;
        end
      end

      assign run[p] = run_reg;
      assign stopping[p] = stopping_reg;
      assign pending[p] = pending_reg;
      assign gen[p] = gen_reg;
      assign excess_live[p] = excess_live_reg;
      assign settled[p] = settle_reg == {SETTLE_W{1'b0}};
      assign port_mode[p*`CEC_MODE_W+:`CEC_MODE_W] =
          !run_reg ? `CEC_MODE_OFF : data_mode_reg ? `CEC_MODE_DATA : `CEC_MODE_TRAIN;
    end
  endgenerate

endmodule
