// Ready queue and cool-down of one scheduler port
`include "cec_defs.vh"

module cec_sched_port (
    input  wire                  clk,
    input  wire                  rst,
    input  wire [ `CEC_TS_W-1:0] now_plus2,
    input  wire                  push,
    input  wire [ `CEC_TS_W-1:0] push_deadline,
    input  wire [`CEC_BUF_W-1:0] push_buf,
    input  wire                  push_gen,
    input  wire                  push_clip,
    input  wire [ `CEC_TS_W-1:0] push_cap,
    input  wire                  push_cap_hit,
    input  wire                  pull,
    input  wire [ `CEC_TS_W-1:0] pull_deadline,
    input  wire                  pull_hit0,
    input  wire                  pull_hit1,
    input  wire                  pop,
    input  wire                  discard,
    input  wire                  done,
    output wire                  has_block,
    output wire                  cooling,
    output wire [ `CEC_TS_W-1:0] head_deadline,
    output wire [ `CEC_TS_W-1:0] tail_deadline,
    output wire                  head_due,
    output wire [`CEC_BUF_W-1:0] head_buf,
    output wire                  head_gen,
    output wire                  head_clip
);

  localparam ENTRY_W = `CEC_TS_W + `CEC_BUF_W + 2;

  reg  [        1:0] count_reg;
  reg  [ENTRY_W-1:0] entry0_reg;
  reg  [ENTRY_W-1:0] entry1_reg;
  reg                due0_reg;
  reg                due1_reg;
  reg                cooling_reg;

  wire [ENTRY_W-1:0] push_entry = {push_deadline, push_buf, push_gen, push_clip};

  // Due flags
  // A flag means the entry's deadline is reached by the next cycle. It is set
  // on an exact match of the deadline with now + 2 and then held, so it needs
  // no magnitude compare per entry.
  wire               due0_now = due0_reg || (entry0_reg[ENTRY_W-1-:`CEC_TS_W] == now_plus2);
  wire               due1_now = due1_reg || (entry1_reg[ENTRY_W-1-:`CEC_TS_W] == now_plus2);

  // Queue
  // A new entry is at least half a block period from its deadline, so it
  // starts with its due flag clear. A second entry may pull the first one's
  // deadline in to its cap, at least a quarter block period ahead, so the
  // first entry's due flag needs no update for it. A third block never becomes
  // ready while the first still waits, so a push always finds room.
  wire [ENTRY_W-1:0] capped_entry0 = {push_cap, entry0_reg[ENTRY_W-`CEC_TS_W-1:0]};

  // Pull
  // An accepted change of the port moves each waiting entry's deadline in to
  // pull_deadline where that is earlier; the parent compares. A pull never
  // meets a push, and with a pop the second entry moves up with its pull. The
  // pulled deadline lies at least a quarter block period ahead, so no due flag
  // changes.
  wire [ENTRY_W-1:0] pulled_entry0 = {pull_deadline, entry0_reg[ENTRY_W-`CEC_TS_W-1:0]};
  wire [ENTRY_W-1:0] pulled_entry1 = {pull_deadline, entry1_reg[ENTRY_W-`CEC_TS_W-1:0]};

  always @(posedge clk) begin
    if (rst || discard) begin
      count_reg <= 2'd0;
      due0_reg  <= 1'b0;
      due1_reg  <= 1'b0;
    end else begin
      case ({
        push, pop
      })
        2'b10: begin
          if (count_reg == 2'd0) begin
            due0_reg  <= 1'b0;
            count_reg <= 2'd1;
          end else begin
            due0_reg  <= due0_now;
            due1_reg  <= 1'b0;
            count_reg <= 2'd2;
          end
        end
        2'b01: begin
          due0_reg  <= due1_now;
          due1_reg  <= 1'b0;
          count_reg <= count_reg - 2'd1;
        end
        2'b11: begin
          due0_reg <= 1'b0;
        end
        default: begin
          due0_reg <= due0_now;
          due1_reg <= due1_now;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    case ({
      push, pop
    })
      2'b10: begin
        if (count_reg == 2'd0) begin
          entry0_reg <= push_entry;
        end else begin
          entry1_reg <= push_entry;
          if (push_cap_hit) begin
            entry0_reg <= capped_entry0;
          end
        end
      end
      2'b01: begin
        entry0_reg <= (pull && pull_hit1) ? pulled_entry1 : entry1_reg;
      end
      2'b11: begin
        entry0_reg <= push_entry;
      end
      default: begin
        if (pull && pull_hit0) begin
          entry0_reg <= pulled_entry0;
        end
        if (pull && pull_hit1) begin
          entry1_reg <= pulled_entry1;
        end
      end
    endcase
  end

  // Cool-down
  always @(posedge clk) begin
    if (rst) begin
      cooling_reg <= 1'b0;
    end else if (pop && !discard) begin
      cooling_reg <= 1'b1;
    end else if (done) begin
      cooling_reg <= 1'b0;
    end
  end

  assign has_block     = (count_reg != 2'd0);
  assign cooling       = cooling_reg;
  assign head_deadline = entry0_reg[ENTRY_W-1-:`CEC_TS_W];
  assign tail_deadline = entry1_reg[ENTRY_W-1-:`CEC_TS_W];
  assign head_due      = due0_reg;
  assign head_buf      = entry0_reg[3:2];
  assign head_gen      = entry0_reg[1];
  assign head_clip     = entry0_reg[0];

endmodule
