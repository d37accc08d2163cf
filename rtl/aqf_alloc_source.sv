// Drain of the re-issue sources for the release hold. When a re-issue or a
// takeover leaves the lookups, the copies its channel has queued up to that
// cycle must pass the merge before the slots that took its units can be
// released. Each channel slice counts its own copy tickets, and this block
// keeps the target of each source.

`include "aqf_assert.svh"

module aqf_alloc_source
  import aqf_pkg::*;
  import aqf_alloc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Sources leaving the lookups, with their channel
    input  logic     re_leave_i,
    input  channel_t re_channel_i,
    input  logic     take_leave_i,
    input  channel_t take_channel_i,
    // A new source of a kind waits until the last one has drained
    output logic     re_open_o,
    output logic     take_open_o,

    // Copy tickets of the slices
    input  ticket_t       pushed_i [Channels],
    input  ticket_t       sent_i   [Channels],
    output logic    [1:0] drained_o,

    output logic busy_o
);

  localparam int unsigned SourceRe = 0;
  localparam int unsigned SourceTake = 1;
  localparam int unsigned Sources = 2;

  logic     [Sources-1:0] draining_q;
  channel_t               drain_channel_q[Sources];
  ticket_t                target_q       [Sources];
  logic     [Sources-1:0] leave;
  channel_t               leave_channel  [Sources];

  assign leave[SourceRe] = re_leave_i;
  assign leave[SourceTake] = take_leave_i;
  assign leave_channel[SourceRe] = re_channel_i;
  assign leave_channel[SourceTake] = take_channel_i;

  assign re_open_o = !draining_q[SourceRe];
  assign take_open_o = !draining_q[SourceTake];
  assign busy_o = (draining_q != '0);

  // A source has drained once every copy queued at its channel up to the
  // cycle it left has passed the merge
  for (genvar s = 0; s < Sources; s++) begin : g_drained
    assign drained_o[s] = draining_q[s] && (sent_i[drain_channel_q[s]] == target_q[s]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      draining_q <= '0;
      for (int unsigned s = 0; s < Sources; s++) begin
        drain_channel_q[s] <= '0;
        target_q[s]        <= '0;
      end
    end else begin
      for (int unsigned s = 0; s < Sources; s++) begin
        if (leave[s]) begin
          draining_q[s]      <= 1'b1;
          drain_channel_q[s] <= leave_channel[s];
          target_q[s]        <= pushed_i[leave_channel[s]];
        end else if (drained_o[s]) begin
          draining_q[s] <= 1'b0;
        end
      end
    end
  end

  // A source takes no units while it drains
  `AQF_ASSERT(hold_re_leave_open, re_leave_i |-> !draining_q[SourceRe], clk_i, rst_ni)
  `AQF_ASSERT(hold_take_leave_open, take_leave_i |-> !draining_q[SourceTake], clk_i, rst_ni)

endmodule
