// GC pacing credit. While GC runs after a space victim, every GC unit placed
// adds U-V, but at least U/64+1, and every host unit placed below the start
// watermark subtracts V, with V and U latched per victim. Host placement is
// held while the balance is negative, also between victims as long as a next
// victim can come. The four possible steps are formed at the latch, so a
// cycle costs one add.

`include "aqf_assert.svh"

module aqf_gc_credit
  import aqf_pkg::*;
#(
    localparam int unsigned BalanceWidth = 2 * ValidCountWidth + 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic         latch_i,
    input valid_count_t valid_i,
    input valid_count_t units_i,
    input logic         wear_i,
    input logic         done_i,

    input logic running_i,
    input logic idle_i,
    input logic below_start_i,

    input logic host_placed_i,
    input logic gc_placed_i,

    output logic                           pace_ok_o,
    output logic signed [BalanceWidth-1:0] balance_o
);

  // The least gain of a GC unit is U/64+1, so that a victim near all valid
  // still lets the host place one unit per at most 64 GC units
  localparam int unsigned FloorShift = 6;

  typedef logic signed [BalanceWidth-1:0] balance_t;

  logic     paced_q;
  balance_t gain_q;
  balance_t cost_q;
  balance_t both_q;
  logic     host_q;
  logic     gc_q;
  balance_t balance_q;
  balance_t step;
  balance_t sum;
  logic     applies;

  // Per-victim steps, with the floor chosen by one compare of U-V against it
  balance_t exact_gain;
  balance_t floor_gain;
  logic     floored;

  assign exact_gain = balance_t'(units_i) - balance_t'(valid_i);
  assign floor_gain = (balance_t'(units_i) >>> FloorShift) + balance_t'(1);
  assign floored    = exact_gain < floor_gain;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      paced_q <= 1'b0;
      gain_q  <= '0;
      cost_q  <= '0;
      both_q  <= '0;
    end else if (latch_i) begin
      paced_q <= !wear_i;
      gain_q  <= floored ? floor_gain : exact_gain;
      cost_q  <= -balance_t'(valid_i);
      both_q  <= floored ? floor_gain - balance_t'(valid_i) : exact_gain - balance_t'(valid_i);
    end else if (!running_i) begin
      paced_q <= 1'b0;
    end
  end

  // Placement pulses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_q <= 1'b0;
      gc_q   <= 1'b0;
    end else begin
      host_q <= host_placed_i && below_start_i;
      gc_q   <= gc_placed_i;
    end
  end

  assign applies = paced_q && running_i && !idle_i;
  assign sum     = balance_q + step;

  always_comb begin
    unique case ({
      gc_q, host_q
    })
      2'b10:   step = gain_q;
      2'b01:   step = cost_q;
      2'b11:   step = both_q;
      default: step = '0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      balance_q <= '0;
    end else if (!applies || done_i) begin
      balance_q <= '0;
    end else begin
      balance_q <= sum;
    end
  end

  assign pace_ok_o = !(applies && below_start_i && balance_q[BalanceWidth-1]);
  assign balance_o = balance_q;

  // The balance stays within one victim's worth of GC credit
  `AQF_ASSERT(
      gc_credit_no_overflow,
      (applies && (step[BalanceWidth-1] == balance_q[BalanceWidth-1])) |-> (sum[BalanceWidth-1] == balance_q[BalanceWidth-1]),
      clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(gc_credit_pace_known, pace_ok_o, clk_i, rst_ni)

endmodule
