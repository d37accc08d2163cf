// Victim output register, shared by the data and map victim contexts

`include "aqf_assert.svh"

module aqf_blkmgr_victim_out
  import aqf_pkg::*;
  import aqf_blkmgr_pkg::*;
(
    /* verilator lint_off SYNCASYNCNET */
    // The assertion macros sample the reset synchronously for disable iff.
    input logic clk_i,
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic         load_i,
    input superblock_t  superblock_i,
    // The state and erase count are not part of a victim
    /* verilator lint_off UNUSEDSIGNAL */
    input record_t      record_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input block_mask_t  retired_i,
    input logic         wear_i,
    input valid_count_t pair_valid_i,
    input good_t        pair_good_i,

    output logic    valid_o,
    input  logic    ready_i,
    output victim_t victim_o
);

  logic    valid_q;
  victim_t victim_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else if (load_i) begin
      valid_q <= 1'b1;
    end else if (ready_i) begin
      valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_q <= '0;
    end else if (load_i) begin
      victim_q.superblock <= superblock_i;
      victim_q.valid      <= record_i.valid;
      victim_q.units      <= valid_count_t'(record_i.good * SummaryEntries);
      victim_q.wear       <= wear_i;
      victim_q.pair_valid <= pair_valid_i;
      victim_q.pair_units <= valid_count_t'(pair_good_i * SummaryEntries);
      victim_q.retired    <= retired_i;
    end
  end

  assign valid_o  = valid_q;
  assign victim_o = victim_q;

  `AQF_ASSERT_HANDSHAKE(blkmgr_victim_out, valid_o, ready_i, victim_o, clk_i, rst_ni)
  `AQF_ASSERT(blkmgr_victim_out_load_idle, !(load_i && valid_q && !ready_i), clk_i, rst_ni)

endmodule
