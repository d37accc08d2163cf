// Segment loads of the map engine /C. Each miss reads its translation page's
// directory entry and either takes an owned handle and reads the segment's
// unit from NAND into it, or, for a page never written, has the load engine
// fill the line with unmapped entries. Loads complete in any order.

`include "aqf_assert.svh"

module aqf_mapc_miss
  import aqf_pkg::*;
  import aqf_mapc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Misses from the tag stage
    input  logic  miss_valid_i,
    output logic  miss_ready_o,
    input  miss_t miss_i,

    // Directory
    output logic       dir_read_valid_o,
    input  logic       dir_read_ready_i,
    output tpage_t     dir_read_page_o,
    input  map_entry_t dir_read_data_i,

    // Owned handles
    input  logic    handle_valid_i,
    output logic    handle_want_o,
    output logic    handle_take_o,
    input  handle_t handle_i,

    // NAND read or unmapped fill
    output logic     die_req_valid_o,
    input  logic     die_req_ready_i,
    output die_req_t die_req_o,
    output logic     ones_valid_o,
    input  logic     ones_ready_i,
    output line_t    ones_line_o,
    output logic     idle_o
);

  logic       queue_valid;
  miss_t      queue_head;
  logic       queue_pop;
  logic       read_valid_q;
  miss_t      read_q;
  logic       issue_valid_q;
  miss_t      issue_q;
  map_entry_t issue_entry_q;
  logic       issue_ones;
  pua_t       pua;
  logic       fire;

  aqf_fifo #(
      .T    (miss_t),
      .Depth(MissDepth)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (miss_valid_i),
      .in_ready_o (miss_ready_o),
      .in_data_i  (miss_i),
      .out_valid_o(queue_valid),
      .out_ready_i(queue_pop),
      .out_data_o (queue_head),
      // The fill level is not needed
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Directory read, one miss at a time in the two stages below
  assign dir_read_valid_o = queue_valid && !read_valid_q && !issue_valid_q;
  assign dir_read_page_o  = queue_head.segment[SegmentWidth-1:2];
  assign queue_pop        = dir_read_valid_o && dir_read_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q  <= 1'b0;
      read_q        <= '0;
      issue_valid_q <= 1'b0;
      issue_q       <= '0;
      issue_entry_q <= '0;
    end else begin
      read_valid_q <= queue_pop;
      if (queue_pop) begin
        read_q <= queue_head;
      end
      if (read_valid_q) begin
        issue_valid_q <= 1'b1;
        issue_q       <= read_q;
        issue_entry_q <= dir_read_data_i;
      end else if (fire) begin
        issue_valid_q <= 1'b0;
      end
    end
  end

  // Issue with a handle
  assign issue_ones = !entry_is_pua(issue_entry_q);
  assign pua        = entry_to_pua(issue_entry_q);

  // The directory names unit 0 of the page, the segment picks the unit
  logic unused_unit;
  assign unused_unit = ^pua.unit;

  always_comb begin
    die_req_o                                = '0;
    die_req_o.cls                            = issue_q.host ? ClassHostRead : ClassGcRead;
    die_req_o.die                            = pua.die;
    die_req_o.planes                         = plane_mask_t'(1) << pua.plane;
    die_req_o.block                          = pua.superblock;
    die_req_o.page                           = pua.page;
    die_req_o.unit                           = issue_q.segment[1:0];
    die_req_o.count                          = count_t'(1);
    die_req_o.to_host                        = 1'b0;
    die_req_o.handle                         = handle_i;
    die_req_o.ctx                            = '0;
    die_req_o.ctx[DieCtxKind]                = DieCtxMiss;
    die_req_o.ctx[DieCtxHandle+:HandleWidth] = handle_i;
    die_req_o.ctx[LineWidth-1:0]             = issue_q.line;
  end

  assign die_req_valid_o = issue_valid_q && handle_valid_i && !issue_ones;
  assign ones_valid_o    = issue_valid_q && issue_ones;
  assign ones_line_o     = issue_q.line;
  assign fire            = (die_req_valid_o && die_req_ready_i) || (ones_valid_o && ones_ready_i);
  assign handle_want_o   = issue_valid_q && !issue_ones;
  assign handle_take_o   = die_req_valid_o && die_req_ready_i;
  assign idle_o          = !queue_valid && !read_valid_q && !issue_valid_q;

  `AQF_ASSERT_INIT(miss_ctx_fits, DieCtxHandle + HandleWidth <= DieCtxKind)
  `AQF_ASSERT_KNOWN(miss_die_valid_known, die_req_valid_o, clk_i, rst_ni)

endmodule
