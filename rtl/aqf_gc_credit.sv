// GC pacing credit. While GC runs after a space victim, every GC unit placed
// adds U-V, but at least U/64+1, and every host unit taken below the start
// watermark subtracts V, with V and U latched per victim. Host placement is
// held while the balance is negative, also between victims as long as a next
// victim can come. The four possible steps are formed at the latch. We charge
// a host unit in the cycle the allocator takes it, so the balance never falls
// below -V, while the GC pulses may arrive a few cycles late. A host unit
// taken between two victims costs the old V, so a new victim with a smaller
// V raises the balance to its own -V.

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

    input logic host_taken_i,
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
  logic     gc_q;
  balance_t balance_q;
  balance_t gc_step;
  balance_t host_step;
  balance_t sum;
  balance_t host_sum;
  balance_t latch_floor;
  logic     raise;
  logic     host_raise;
  logic     host_charged;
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

  // GC placement pulse
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gc_q <= 1'b0;
    end else begin
      gc_q <= gc_placed_i;
    end
  end

  // Both sums are formed from registers, and the take selects one late
  assign applies      = paced_q && running_i && !idle_i;
  assign host_charged = host_taken_i && below_start_i;
  assign gc_step      = gc_q ? gain_q : '0;
  assign host_step    = gc_q ? both_q : cost_q;
  assign sum          = balance_q + gc_step;
  assign host_sum     = balance_q + host_step;

  // Floor of the next victim
  assign latch_floor = -balance_t'(valid_i);
  assign raise       = latch_i && (sum < latch_floor);
  assign host_raise  = latch_i && (host_sum < latch_floor);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      balance_q <= '0;
    end else if (!applies || done_i) begin
      balance_q <= '0;
    end else if (host_charged) begin
      balance_q <= host_raise ? latch_floor : host_sum;
    end else begin
      balance_q <= raise ? latch_floor : sum;
    end
  end

  assign pace_ok_o = !(applies && below_start_i && balance_q[BalanceWidth-1]);
  assign balance_o = balance_q;

  // The balance stays within one victim's worth of GC credit
  `AQF_ASSERT(gc_credit_no_overflow,
              (applies && !balance_q[BalanceWidth-1]) |-> !sum[BalanceWidth-1], clk_i, rst_ni)
  `AQF_ASSERT(gc_credit_host_no_overflow,
              (applies && balance_q[BalanceWidth-1] && !gc_q) |-> host_sum[BalanceWidth-1],
              clk_i, rst_ni)

  // A host unit is taken below the start watermark only on a balance that is
  // not negative, so one unit's cost is the deepest the balance goes
  `AQF_ASSERT(gc_credit_host_paced,
              (applies && host_charged) |-> !balance_q[BalanceWidth-1], clk_i, rst_ni)
  `AQF_ASSERT(gc_credit_floor, balance_q >= cost_q, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(gc_credit_pace_known, pace_ok_o, clk_i, rst_ni)

endmodule
