// Reserved entries of admission, two per port
//
// Each entry holds the region, slot length and period of one generation of a
// port's configuration, so the old one stays reserved while a change is
// pending. A commit checks its region against every live entry of the other
// ports at once, and the slot lengths and periods leave as vectors for the
// trees and for the scheduler's period read, which returns the smaller PERIOD
// of a port's two entries while both are live.
`include "cec_defs.vh"

module cec_ctrl_admit_entries #(
    parameter BASE_W = `CEC_POOL_ADDR_W - $clog2(`CEC_REGION_ALIGN),
    parameter END_W  = BASE_W + 1
) (
    input  wire                                      clk,
    input  wire                                      rst,
    input  wire                                      finish_config,
    input  wire [                     `CEC_PORT_W:0] new_entry,
    input  wire [                   `CEC_PORT_W-1:0] eval_port,
    input  wire                                      eval_place,
    input  wire [                        BASE_W-1:0] new_base_reg,
    input  wire [                         END_W-1:0] new_end_reg,
    input  wire [                    `CEC_LEN_W-1:0] slot_len,
    input  wire [                 `CEC_PERIOD_W-1:0] cand_period,
    input  wire [                `CEC_NUM_PORTS-1:0] gen,
    input  wire                                      pend_apply,
    input  wire [                   `CEC_PORT_W-1:0] pend_port_reg,
    input  wire                                      release_apply,
    input  wire [                   `CEC_PORT_W-1:0] release_port,
    input  wire [                   `CEC_PORT_W-1:0] per_rd_port,
    input  wire                                      per_rd_gen,
    output wire [              2*`CEC_NUM_PORTS-1:0] live,
    output wire [   2*`CEC_NUM_PORTS*`CEC_LEN_W-1:0] len_flat,
    output wire [2*`CEC_NUM_PORTS*`CEC_PERIOD_W-1:0] period_flat,
    output wire                                      overlap_any,
    output reg  [                    `CEC_LEN_W-1:0] eval_old_len,
    output reg  [                 `CEC_PERIOD_W-1:0] eval_old_period,
    output wire [                 `CEC_PERIOD_W-1:0] per_rd_data
);

  localparam ENTRIES = 2 * `CEC_NUM_PORTS;
  localparam ENTRY_W = `CEC_PORT_W + 1;
  localparam PERIOD_W = `CEC_PERIOD_W;

  wire [ENTRIES-1:0] overlap_hit;
  wire [ENTRIES-1:0] fill_flat;
  wire [ENTRIES-1:0] live_next_flat;
  wire [ENTRIES*PERIOD_W-1:0] period_next_flat;

  // Regions as vectors, seen only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ENTRIES*BASE_W-1:0] base_flat;
  wire [ENTRIES*END_W-1:0] end_flat;
  /* verilator lint_on UNUSEDSIGNAL */

  // Entries and their overlap with the candidate
  genvar e;
  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_entry
      localparam integer OWNER_INDEX = e / 2;
      localparam [`CEC_PORT_W-1:0] OWNER = OWNER_INDEX[`CEC_PORT_W-1:0];
      localparam integer GEN_INDEX = e % 2;
      localparam [0:0] ENTRY_GEN = GEN_INDEX[0:0];
      wire fill = finish_config && (new_entry == e);
      wire retire_old = pend_apply && (pend_port_reg == OWNER) && (gen[OWNER_INDEX] != ENTRY_GEN);
      wire retire_all = release_apply && (release_port == OWNER);
      wire other_port = OWNER != eval_port;
      reg live_reg;
      reg hit_reg;
      reg [BASE_W-1:0] base_reg;
      reg [END_W-1:0] end_reg;
      reg [`CEC_LEN_W-1:0] len_reg;
      reg [PERIOD_W-1:0] period_reg;

      reg live_next;
      wire [PERIOD_W-1:0] period_next = fill ? cand_period : period_reg;

      always @(*) begin
        if (rst) begin
          live_next = 1'b0;
        end else if (fill) begin
          live_next = 1'b1;
        end else if (retire_old || retire_all) begin
          live_next = 1'b0;
        end else begin
          live_next = live_reg;
        end
      end

      always @(posedge clk) begin
        live_reg   <= live_next;
        period_reg <= period_next;
      end

      always @(posedge clk) begin
        if (fill) begin
          base_reg <= new_base_reg;
          end_reg  <= new_end_reg;
          len_reg  <= slot_len;
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          hit_reg <= 1'b0;
        end else if (eval_place) begin
          hit_reg <= live_reg && other_port &&
                     ({1'b0, new_base_reg} < end_reg) && ({1'b0, base_reg} < new_end_reg);
        end
      end

      assign live[e] = live_reg;
      assign overlap_hit[e] = hit_reg;
      assign base_flat[e*BASE_W+:BASE_W] = base_reg;
      assign end_flat[e*END_W+:END_W] = end_reg;
      assign len_flat[e*`CEC_LEN_W+:`CEC_LEN_W] = len_reg;
      assign period_flat[e*PERIOD_W+:PERIOD_W] = period_reg;
      assign fill_flat[e] = fill;
      assign live_next_flat[e] = live_next;
      assign period_next_flat[e*PERIOD_W+:PERIOD_W] = period_next;
    end
  endgenerate

  assign overlap_any = |overlap_hit;

  // Current entry of the port under evaluation, for the charge of a change
  // Each port picks its current entry by its own generation bit beside the
  // entries, so eval_port, a late input, only drives the port select.
  wire [`CEC_NUM_PORTS*`CEC_LEN_W-1:0] current_len_flat;
  wire [  `CEC_NUM_PORTS*PERIOD_W-1:0] current_period_flat;
  genvar q;
  generate
    for (q = 0; q < `CEC_NUM_PORTS; q = q + 1) begin : g_current
      assign current_len_flat[q*`CEC_LEN_W+:`CEC_LEN_W] = gen[q] ?
          len_flat[(2*q+1)*`CEC_LEN_W+:`CEC_LEN_W] : len_flat[(2*q)*`CEC_LEN_W+:`CEC_LEN_W];
      assign current_period_flat[q*PERIOD_W+:PERIOD_W] = gen[q] ?
          period_flat[(2*q+1)*PERIOD_W+:PERIOD_W] : period_flat[(2*q)*PERIOD_W+:PERIOD_W];
    end
  endgenerate

  reg [`CEC_LEN_W-1:0] old_len_pick;
  reg [PERIOD_W-1:0] old_period_pick;
  integer m;

  always @(*) begin
    old_len_pick    = {`CEC_LEN_W{1'b0}};
    old_period_pick = {PERIOD_W{1'b0}};
    for (m = 0; m < `CEC_NUM_PORTS; m = m + 1) begin
      old_len_pick = old_len_pick |
          ({`CEC_LEN_W{eval_port == m[`CEC_PORT_W-1:0]}} & current_len_flat[m*`CEC_LEN_W+:`CEC_LEN_W]);
      old_period_pick = old_period_pick |
          ({PERIOD_W{eval_port == m[`CEC_PORT_W-1:0]}} & current_period_flat[m*PERIOD_W+:PERIOD_W]);
    end
  end

  always @(posedge clk) begin
    eval_old_len    <= old_len_pick;
    eval_old_period <= old_period_pick;
  end

  // Period read for the scheduler's ready events
  // The read returns the PERIOD that admission charges the port: that of the
  // block's generation, or the other generation's when that entry is live (a
  // change is pending) and its PERIOD is smaller. Each entry's answer is kept
  // in a register of its own, formed from the entries' next state so that it
  // never lags them. The registers feed only the read's select, which lets
  // placement gather them near it, away from the trees' outputs.
  reg [ENTRIES*PERIOD_W-1:0] charged_reg;
  genvar c;
  generate
    for (c = 0; c < `CEC_NUM_PORTS; c = c + 1) begin : g_charged
      wire [PERIOD_W-1:0] period0 = period_next_flat[(2*c)*PERIOD_W+:PERIOD_W];
      wire [PERIOD_W-1:0] period1 = period_next_flat[(2*c+1)*PERIOD_W+:PERIOD_W];
      wire [PERIOD_W-1:0] held0 = period_flat[(2*c)*PERIOD_W+:PERIOD_W];
      wire [PERIOD_W-1:0] held1 = period_flat[(2*c+1)*PERIOD_W+:PERIOD_W];

      // The compare is made for each possible fill beside the decode of
      // new_entry, a late input, which then only picks one of the three.
      wire held_smaller = held1 < held0;
      wire cand_above_one = held1 < cand_period;
      wire cand_below_zero = cand_period < held0;
      wire one_smaller = fill_flat[2*c] ? cand_above_one :
                         fill_flat[2*c+1] ? cand_below_zero : held_smaller;

      always @(posedge clk) begin
        charged_reg[(2*c)*PERIOD_W+:PERIOD_W] <=
            (live_next_flat[2*c+1] && one_smaller) ? period1 : period0;
        charged_reg[(2*c+1)*PERIOD_W+:PERIOD_W] <=
            (live_next_flat[2*c] && !one_smaller) ? period0 : period1;
      end
    end
  endgenerate

  reg [PERIOD_W-1:0] charged_pick;
  reg [PERIOD_W-1:0] per_rd_reg;
  integer k;

  always @(*) begin
    charged_pick = {PERIOD_W{1'b0}};
    for (k = 0; k < ENTRIES; k = k + 1) begin
      charged_pick = charged_pick |
          ({PERIOD_W{{per_rd_port, per_rd_gen} == k[ENTRY_W-1:0]}} & charged_reg[k*PERIOD_W+:PERIOD_W]);
    end
  end

  always @(posedge clk) begin
    per_rd_reg <= charged_pick;
  end

  assign per_rd_data = per_rd_reg;

endmodule
