// GC pacing credit. While GC runs after a data victim, every GC unit placed
// adds the gain G, U-V but at least U/64+1, and every host unit taken below
// the start watermark subtracts V. V and U are the victim's own valid count
// and good data units, except that a wear-leveling victim takes the pair, the
// means of its own and the greedy root's (V rounded up, U rounded down), and
// the next data victim takes the same pair. Host placement is held while the
// balance is negative, below the start watermark a relocation starts only
// while the balance, with G added for every paced relocation in flight, is
// below 64 G, and at or above it no paced relocation starts. The balance
// carries over from one victim to the next and is clamped to the new
// victim's bounds three cycles after its latch.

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
    input valid_count_t pair_valid_i,
    input valid_count_t pair_units_i,
    // A format drops a pending pair
    input logic         format_i,

    input logic running_i,
    input logic idle_i,
    input logic below_start_i,

    input logic host_taken_i,
    input logic gc_placed_i,

    // Relocation pacing and the cases that lift it
    input  logic       hold_i,
    input  logic       floor_i,
    input  logic       host_offered_i,
    input  logic       reloc_start_i,
    input  logic [1:0] reloc_ends_i,
    output logic       reloc_ok_o,

    output valid_count_t                    pace_valid_o,
    output valid_count_t                    pace_units_o,
    output logic                            pace_ok_o,
    output logic signed  [BalanceWidth-1:0] balance_o
);

  // The least gain of a GC unit is U/64+1, so that a victim near all valid
  // still lets the host place one unit per at most 64 GC units. The same
  // shift gives the ceiling of 64 G.
  localparam int unsigned LeadShift = 6;

  // Cycles without a host unit offered before GC stops pacing
  localparam int unsigned IdleWidth = 8;

  typedef logic signed [BalanceWidth-1:0] balance_t;

  logic         paced_q;
  balance_t     gain_q;
  balance_t     cost_q;
  balance_t     both_q;
  balance_t     ceiling_q;
  logic         clamp_q;
  logic         gc_q;
  balance_t     balance_q;
  balance_t     balance_d;
  balance_t     gc_step;
  balance_t     host_step;
  balance_t     sum;
  balance_t     host_sum;
  balance_t     next;
  logic         host_charged;
  logic         applies;

  // Victim registers
  logic         take_q;
  logic         wear_q;
  valid_count_t valid_q;
  valid_count_t units_q;
  valid_count_t pair_valid_q;
  valid_count_t pair_units_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_q       <= 1'b0;
      wear_q       <= 1'b0;
      valid_q      <= '0;
      units_q      <= '0;
      pair_valid_q <= '0;
      pair_units_q <= '0;
    end else begin
      take_q <= latch_i;
      if (latch_i) begin
        wear_q       <= wear_i;
        valid_q      <= valid_i;
        units_q      <= units_i;
        pair_valid_q <= pair_valid_i;
        pair_units_q <= pair_units_i;
      end
    end
  end

  // Pacing counts. A wear victim's pair stays in pace_valid_q and
  // pace_units_q as the pending pair until the next data victim has taken
  // it. The means are registered before the gain compare to keep their adds
  // and the compare apart.
  localparam int unsigned MeanWidth = ValidCountWidth + 1;

  logic         [MeanWidth-1:0] valid_sum;
  logic         [MeanWidth-1:0] units_sum;
  logic                         pending_q;
  valid_count_t                 pace_valid_q;
  valid_count_t                 pace_units_q;
  logic                         step_q;

  assign valid_sum = MeanWidth'(valid_q) + MeanWidth'(pair_valid_q) + MeanWidth'(1);
  assign units_sum = MeanWidth'(units_q) + MeanWidth'(pair_units_q);

  // A format clears the pair of a victim latched before its cycle, even when
  // that victim's take is in the format's cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q    <= 1'b0;
      pace_valid_q <= '0;
      pace_units_q <= '0;
      step_q       <= 1'b0;
    end else begin
      step_q <= take_q;
      if (take_q) begin
        pending_q <= wear_q && !format_i;
        if (wear_q) begin
          pace_valid_q <= valid_count_t'(valid_sum >> 1);
          pace_units_q <= valid_count_t'(units_sum >> 1);
        end else if (!pending_q) begin
          pace_valid_q <= valid_q;
          pace_units_q <= units_q;
        end
      end else if (format_i) begin
        pending_q <= 1'b0;
      end
    end
  end

  assign pace_valid_o = pace_valid_q;
  assign pace_units_o = pace_units_q;

  // Gain, with the floor chosen by one compare of U-V against it
  balance_t exact_gain;
  balance_t floor_gain;
  balance_t gain;
  logic     floored;

  assign exact_gain = balance_t'(pace_units_q) - balance_t'(pace_valid_q);
  assign floor_gain = (balance_t'(pace_units_q) >>> LeadShift) + balance_t'(1);
  assign floored    = exact_gain < floor_gain;
  assign gain       = floored ? floor_gain : exact_gain;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      paced_q   <= 1'b0;
      gain_q    <= '0;
      cost_q    <= '0;
      both_q    <= '0;
      ceiling_q <= '0;
    end else if (step_q) begin
      paced_q   <= 1'b1;
      gain_q    <= gain;
      cost_q    <= -balance_t'(pace_valid_q);
      both_q    <= gain - balance_t'(pace_valid_q);
      ceiling_q <= gain <<< LeadShift;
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

  // Clamp to the bounds of a victim just taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clamp_q <= 1'b0;
    end else begin
      clamp_q <= step_q;
    end
  end

  // Both sums are formed from registers, and the take selects one late
  assign applies      = paced_q && running_i && !idle_i;
  assign host_charged = host_taken_i && below_start_i;
  assign gc_step      = gc_q ? gain_q : '0;
  assign host_step    = gc_q ? both_q : cost_q;
  assign sum          = balance_q + gc_step;
  assign host_sum     = balance_q + host_step;
  assign next         = host_charged ? host_sum : sum;

  // The balance saturates at 64 G at all times, and only the clamp to a new
  // victim's bounds can raise it, because a host unit is taken on a balance
  // that is not negative
  always_comb begin
    balance_d = next;
    if (next > ceiling_q) begin
      balance_d = ceiling_q;
    end else if (clamp_q && (next < cost_q)) begin
      balance_d = cost_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      balance_q <= '0;
    end else if (!applies) begin
      balance_q <= '0;
    end else begin
      balance_q <= balance_d;
    end
  end

  assign pace_ok_o = !(applies && below_start_i && balance_q[BalanceWidth-1]);
  assign balance_o = balance_q;

  // Gain of the paced relocations started and not yet placed or given up.
  // Nothing is in flight when a victim's gain is registered, so one gain
  // serves them all. A start is counted a cycle late, to keep the slots'
  // pick out of the adder.
  balance_t ahead_q;
  balance_t start_step;
  balance_t ahead_started;
  balance_t ahead_next    [4];
  logic     reloc_start_q;
  logic     lead_room;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reloc_start_q <= 1'b0;
    end else begin
      reloc_start_q <= reloc_start_i;
    end
  end

  assign start_step = reloc_start_q ? gain_q : '0;

  // The ends come late in the cycle from the die completions, so we form
  // the count less zero to three gains from registers and let them select.
  assign ahead_started = ahead_q + start_step;
  assign ahead_next[0] = ahead_started;
  assign ahead_next[1] = ahead_started - gain_q;
  assign ahead_next[2] = ahead_started - (gain_q <<< 1);
  assign ahead_next[3] = ahead_started - gain_q - (gain_q <<< 1);

  // The gate is registered, so it cannot see the starts of this cycle and
  // the last two, nor a GC gain added meanwhile. It keeps room for four
  // units, so that every start still finds the balance and the gain in
  // flight below 64 G.
  assign lead_room = (balance_q + ahead_q + (gain_q <<< 2)) <= ceiling_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_q <= '0;
    end else begin
      ahead_q <= ahead_next[reloc_ends_i];
    end
  end

  // Host units offered to the allocator. A unit held by the pacing is still
  // offered, so only a host that has stopped writing lets GC run free.
  logic [IdleWidth-1:0] idle_count_q;
  logic                 host_idle;

  assign host_idle = (idle_count_q == '1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_count_q <= '0;
    end else if (host_offered_i) begin
      idle_count_q <= '0;
    end else if (!host_idle) begin
      idle_count_q <= idle_count_q + 1'b1;
    end
  end

  // Unpaced relocations, and the gate a cycle late
  logic unpaced;
  logic reloc_ok_q;

  assign unpaced = !applies || hold_i || floor_i || host_idle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reloc_ok_q <= 1'b0;
    end else begin
      reloc_ok_q <= unpaced || (below_start_i && lead_room);
    end
  end

  assign reloc_ok_o = reloc_ok_q;

  // The balance stays within the bounds of the victim taken, apart from
  // the cycle that clamps it
  `AQF_ASSERT(gc_credit_ceiling, (applies && !clamp_q) |-> (balance_q <= ceiling_q), clk_i, rst_ni)
  `AQF_ASSERT(gc_credit_floor, (applies && !clamp_q) |-> (balance_q >= cost_q), clk_i, rst_ni)
  `AQF_ASSERT(gc_credit_no_raise, (applies && !clamp_q) |-> (next >= cost_q), clk_i, rst_ni)

  // A host unit is taken below the start watermark only on a balance that is
  // not negative, so one unit's cost is the deepest the balance goes
  `AQF_ASSERT(gc_credit_host_paced, (applies && host_charged) |-> !balance_q[BalanceWidth-1],
              clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(gc_credit_pace_known, {pace_ok_o, reloc_ok_o}, clk_i, rst_ni)

  // Every relocation placed or given up was started, and none is in flight
  // or being counted while the gain changes
  `AQF_ASSERT(gc_credit_ahead, !ahead_q[BalanceWidth-1], clk_i, rst_ni)
  `AQF_ASSERT(gc_credit_ahead_at_latch, latch_i |-> (ahead_q == '0), clk_i, rst_ni)
  `AQF_ASSERT(gc_credit_ahead_at_step, step_q |-> ((ahead_q == '0) && !reloc_start_q), clk_i,
              rst_ni)

  // A relocation starts only through the gate
  `AQF_ASSERT(gc_credit_lead, reloc_start_i |-> reloc_ok_q, clk_i, rst_ni)

endmodule
