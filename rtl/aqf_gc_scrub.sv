// GC scrub jobs. A scrub walks the summary of a failed block, which the
// allocator still holds in its own handles, so its walker issues no summary
// read. A new job is taken once the last one's walk is over and none of its
// slots is busy, whether or not a victim is being collected, and never while
// the block is quiesced.

`include "aqf_assert.svh"

module aqf_gc_scrub
  import aqf_pkg::*;
  import aqf_gc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic        scrub_valid_i,
    output logic        scrub_ready_o,
    input  superblock_t scrub_superblock_i,
    input  die_t        scrub_die_i,
    input  plane_mask_t scrub_planes_i,
    input  handle_t     scrub_handles_i   [Planes][SummaryHandles],
    input  page_t       scrub_pages_i     [Planes],
    output logic        scrub_done_o,
    input  logic        hold_i,
    input  logic        slots_empty_i,
    output logic        scrubbing_o,

    // Summary word reads and releases
    output logic                        buf_cmd_valid_o,
    input  logic                        buf_cmd_ready_i,
    output buf_cmd_t                    buf_cmd_o,
    input  logic                        buf_rsp_valid_i,
    input  logic     [BufDataWidth-1:0] buf_rsp_data_i,

    // Entries to the slots
    output logic   entry_valid_o,
    input  logic   entry_ready_i,
    output entry_t entry_o
);

  logic        scrubbing_q;
  logic        start;
  logic        scrubbed;
  logic        walk_done;
  block_mask_t blocks;

  assign start         = scrub_valid_i && !hold_i && !scrubbing_q && walk_done && slots_empty_i;
  assign scrub_ready_o = start;
  assign scrubbed      = scrubbing_q && walk_done && slots_empty_i;
  assign scrub_done_o  = scrubbed;
  assign scrubbing_o   = scrubbing_q;

  always_comb begin
    blocks = '0;
    blocks[int'(scrub_die_i)*Planes+:Planes] = scrub_planes_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrubbing_q <= 1'b0;
    end else if (start) begin
      scrubbing_q <= 1'b1;
    end else if (scrubbed) begin
      scrubbing_q <= 1'b0;
    end
  end

  aqf_gc_walk #(
      .ReadTag(WalkTagScrub),
      .Ring   (ScrubRing)
  ) u_walk (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start),
      .scrub_i        (1'b1),
      .scrub_handles_i(scrub_handles_i),
      .scrub_pages_i  (scrub_pages_i),
      .victim_sb_i    (scrub_superblock_i),
      .retired_i      (~blocks),
      .done_o         (walk_done),
      /* verilator lint_off PINCONNECTEMPTY */
      // A scrub never reads a summary
      .sum_req_valid_o(),
      .sum_req_ready_i(1'b0),
      .sum_req_o      (),
      /* verilator lint_on PINCONNECTEMPTY */
      .sum_handle_i   ('0),
      .sum_cpl_valid_i(1'b0),
      .sum_cpl_i      ('0),
      .buf_cmd_valid_o(buf_cmd_valid_o),
      .buf_cmd_ready_i(buf_cmd_ready_i),
      .buf_cmd_o      (buf_cmd_o),
      .buf_rsp_valid_i(buf_rsp_valid_i),
      .buf_rsp_data_i (buf_rsp_data_i),
      .entry_valid_o  (entry_valid_o),
      .entry_ready_i  (entry_ready_i),
      .entry_o        (entry_o)
  );

  `AQF_ASSERT(gc_scrub_no_start_on_hold, hold_i |-> !scrub_ready_o, clk_i, rst_ni)
  `AQF_ASSERT(gc_scrub_entries_while_scrubbing, entry_valid_o |-> scrubbing_q, clk_i, rst_ni)

endmodule
