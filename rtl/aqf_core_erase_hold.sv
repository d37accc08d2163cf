// Holds a GC erase until every map change queued ahead of it has reached the
// block manager, which stops taking changes while an erase is offered. We
// take each change source as full (Depth changes) when the erase arrives and
// count its changes as they pass. A source is clear once Depth have passed
// or once it is seen empty, as its older entries have then all left.

`include "aqf_assert.svh"

module aqf_core_erase_hold
  import aqf_pkg::*;
#(
    parameter  int unsigned Sources    = 2,
    parameter  int unsigned Depth      = 8,
    localparam int unsigned AheadWidth = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Map changes at the head of each source, and their transfers
    input logic [Sources-1:0] change_valid_i,
    input logic [Sources-1:0] change_taken_i,

    // Erase from GC and to the block manager
    input  logic        erase_valid_i,
    output logic        erase_ready_o,
    input  superblock_t erase_i,
    output logic        erase_valid_o,
    input  logic        erase_ready_i,
    output superblock_t erase_o
);

  logic                  held_q;
  logic [AheadWidth-1:0] ahead_q[Sources];
  logic [AheadWidth-1:0] ahead  [Sources];
  logic [   Sources-1:0] clear;
  logic                  pass;

  // Changes still ahead of the erase
  always_comb begin
    for (int unsigned source = 0; source < Sources; source++) begin
      ahead[source] = held_q ? ahead_q[source] : AheadWidth'(Depth);
      clear[source] = !change_valid_i[source] || (ahead[source] == '0);
    end
  end

  assign pass          = &clear;
  assign erase_valid_o = erase_valid_i && pass;
  assign erase_ready_o = erase_ready_i && pass;
  assign erase_o       = erase_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
      for (int unsigned source = 0; source < Sources; source++) begin
        ahead_q[source] <= '0;
      end
    end else if (erase_valid_i && !(erase_valid_o && erase_ready_i)) begin
      held_q <= 1'b1;
      for (int unsigned source = 0; source < Sources; source++) begin
        ahead_q[source] <= clear[source] ? '0 : ahead[source] - AheadWidth'(change_taken_i[source]);
      end
    end else begin
      held_q <= 1'b0;
    end
  end

  `AQF_ASSERT_HANDSHAKE(erase_hold_in, erase_valid_i, erase_ready_o, erase_i, clk_i, rst_ni)
  `AQF_ASSERT_HANDSHAKE(erase_hold_out, erase_valid_o, erase_ready_i, erase_o, clk_i, rst_ni)
  `AQF_ASSERT(erase_hold_taken_valid, (change_taken_i & ~change_valid_i) == '0, clk_i, rst_ni)

endmodule
