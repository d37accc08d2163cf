// Pass reports of the map stream. Each map-stream data program that passes
// holds up to three pages on each of its good planes, and every such page
// (four units) is one translation page. We report the PUA of unit 0 of each
// page, one a cycle, page first and then plane. Pages that only hold pads are
// reported as well, and the map engine ignores a PUA it never placed.

`include "aqf_assert.svh"

module aqf_alloc_mappass
  import aqf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic        prog_valid_i,
    input superblock_t prog_superblock_i,
    input die_t        prog_die_i,
    input page_t       prog_page_i,
    input plane_mask_t prog_planes_i,

    output logic map_passed_valid_o,
    output pua_t map_passed_o,

    output logic busy_o
);

  // A program takes 12 x G unit placements and only 3 x G cycles here, so
  // the queue holds at most the map programs that complete together
  localparam int unsigned JobDepth = 2 * Dies;

  typedef struct packed {
    superblock_t superblock;
    die_t        die;
    page_t       page;
    plane_mask_t planes;
  } job_t;

  job_t                                 job_in;
  logic                                 job_valid;
  logic                                 job_pop;
  logic                                 job_push_ready;
  job_t                                 job;
  logic        [                   1:0] page_off_q;
  plane_t                               plane_q;
  logic        [            PlaneWidth:0] next_plane;
  plane_t                               cur_plane;
  logic                                 first_q;

  assign job_in = '{
          superblock: prog_superblock_i,
          die: prog_die_i,
          page: prog_page_i,
          planes: prog_planes_i
      };

  aqf_fifo #(
      .T    (job_t),
      .Depth(JobDepth)
  ) u_jobs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (prog_valid_i),
      .in_ready_o (job_push_ready),
      .in_data_i  (job_in),
      .out_valid_o(job_valid),
      .out_ready_i(job_pop),
      .out_data_o (job),
      // The fill level is not needed
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // First good plane at or above a plane, and whether there is one
  function automatic logic [PlaneWidth:0] plane_from(plane_mask_t mask, int unsigned start);
    for (int unsigned plane = 0; plane < Planes; plane++) begin
      if (plane >= start && mask[plane]) begin
        return {1'b1, plane_t'(plane)};
      end
    end
    return '0;
  endfunction

  // Walk: good planes of each page, three pages
  assign cur_plane  = first_q ? plane_t'(plane_from(job.planes, 0)) : plane_q;
  assign next_plane = plane_from(job.planes, int'(cur_plane) + 1);
  assign job_pop    = job_valid && !next_plane[PlaneWidth] &&
                      (page_off_q == 2'(PagesPerWordline - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      page_off_q <= '0;
      plane_q    <= '0;
      first_q    <= 1'b1;
    end else if (job_valid) begin
      if (next_plane[PlaneWidth]) begin
        plane_q <= plane_t'(next_plane);
        first_q <= 1'b0;
      end else begin
        plane_q    <= '0;
        first_q    <= 1'b1;
        page_off_q <= job_pop ? '0 : page_off_q + 1'b1;
      end
    end
  end

  assign map_passed_valid_o = job_valid;
  assign map_passed_o = '{
          superblock: job.superblock,
          page: job.page + page_t'(page_off_q),
          die: job.die,
          plane: cur_plane,
          unit: '0
      };

  assign busy_o = job_valid;

  `AQF_ASSERT_NEVER_FULL_PUSH(mappass_jobs_full, prog_valid_i, !job_push_ready, clk_i, rst_ni)
  `AQF_ASSERT(mappass_planes, job_valid |-> (job.planes != '0), clk_i, rst_ni)

endmodule
