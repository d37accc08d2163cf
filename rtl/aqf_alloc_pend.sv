// Pending-program table of the write allocator. Every open or unfinished
// program holds a slot in the ring of its stream and die, with its header in
// flops and its units in one RAM bank per channel that the die scheduler
// reads. The module also issues full programs, takes their completions and
// answers pending lookups of the read router.

`include "aqf_assert.svh"

module aqf_alloc_pend
  import aqf_pkg::*;
#(
    localparam int unsigned SlotAddrWidth   = StreamWidth + DieWidth + PendingSlotWidth,
    localparam int unsigned ShadowAddrWidth = SlotAddrWidth + ProgramUnitWidth
) (
    input logic clk_i,
    input logic rst_ni,

    output logic init_done_o,
    input  logic enable_i,

    // Slot check for the die under each stream cursor
    input  die_t          cursor_die_i[Streams],
    output logic          start_ok_o  [Streams],
    output pending_slot_t start_slot_o[Streams],

    // Slot allocation at the first unit of a program
    input logic          alloc_valid_i,
    input stream_t       alloc_stream_i,
    input die_t          alloc_die_i,
    input pending_slot_t alloc_slot_i,
    input superblock_t   alloc_superblock_i,
    input page_t         alloc_page_i,
    input logic          alloc_summary_i,
    input plane_mask_t   alloc_planes_i,
    input logic          alloc_gen_i,
    input logic          alloc_epoch_i,

    // Unit writes into the channel banks
    input logic          unit_wr_valid_i,
    input die_t          unit_wr_die_i,
    input pending_addr_t unit_wr_addr_i,
    input pending_unit_t unit_wr_data_i,

    // Full programs, a summary waits for its buffer writes
    input  logic                issue_valid_i,
    input  stream_t             issue_stream_i,
    input  die_t                issue_die_i,
    input  pending_slot_t       issue_slot_i,
    input  logic                issue_wait_i,
    input  logic          [7:0] issue_target_i,
    input  logic          [7:0] writes_done_i,
    output logic          [2:0] issue_count_o,

    // Die scheduler
    output logic     prog_req_valid_o,
    input  logic     prog_req_ready_i,
    output die_req_t prog_req_o,
    input  logic     prog_cpl_valid_i,
    output logic     prog_cpl_ready_o,
    // Only the context and status of a program completion are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  die_cpl_t prog_cpl_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic          [Channels-1:0] pend_rd_en_i,
    input  pending_addr_t                pend_rd_addr_i[Channels],
    output pending_unit_t                pend_rd_data_o[Channels],

    // Passed programs
    output logic [31:0] gc_durable_o,
    output logic [31:0] gc_placed_total_o,
    output logic    passed_valid_o,
    output stream_t passed_stream_o,
    output logic    passed_gen_o,
    output logic    passed_epoch_o,
    output count_t  nand_programmed_o,

    // Program fails to the error handler
    output logic          fail_valid_o,
    input  logic          fail_ready_i,
    output stream_t       fail_stream_o,
    output die_t          fail_die_o,
    output pending_slot_t fail_slot_o,
    output superblock_t   fail_superblock_o,
    output page_t         fail_page_o,
    output logic          fail_summary_o,
    output plane_mask_t   fail_planes_o,

    // Re-issue of a failed slot: units of its failed planes go back to
    // placement, and the slot is freed once they are all placed
    input  logic          reissue_valid_i,
    output logic          reissue_ready_o,
    input  stream_t       reissue_stream_i,
    input  die_t          reissue_die_i,
    input  pending_slot_t reissue_slot_i,
    output logic          reunit_valid_o,
    input  logic          reunit_ready_i,
    output gc_unit_t      reunit_o,
    output logic          reissue_done_valid_o,
    input  logic          reissue_done_ready_i,
    output handle_t       reissue_handles_o   [Planes][SummaryHandles],

    // Slots still held on a block, for the scrub start
    input  stream_t     query_stream_i,
    input  die_t        query_die_i,
    input  superblock_t query_superblock_i,
    input  plane_mask_t query_planes_i,
    output logic        query_busy_o,

    // Handle release jobs and their end
    output logic                            release_valid_o,
    input  logic                            release_ready_i,
    output logic        [SlotAddrWidth-1:0] release_slot_o,
    output count_t                          release_count_o,
    output plane_mask_t                     release_planes_o,
    output plane_mask_t                     release_skip_o,
    input  logic                            release_done_i,
    input  logic        [SlotAddrWidth-1:0] release_done_slot_i,

    // Pending lookup and the copies it decides
    input  logic                                  pend_lookup_valid_i,
    output logic                                  pend_lookup_ready_o,
    input  pending_lookup_t                       pend_lookup_i,
    output logic                                  pend_result_valid_o,
    input  logic                                  pend_result_ready_i,
    output pending_result_t                       pend_result_o,
    output logic                                  copy_valid_o,
    input  logic                                  copy_ready_i,
    output logic            [ShadowAddrWidth-1:0] copy_addr_o,
    output host_dest_t                            copy_dest_o,

    output logic slots_busy_o
);

  localparam int unsigned BankDepth = 1 << $bits(pending_addr_t);
  localparam int unsigned BankAddrWidth = $bits(pending_addr_t);
  localparam int unsigned IssueDepth = 4;
  // Every pending slot of the GC stream can hold a program not yet durable
  localparam int unsigned RingDepth = Dies * PendingSlots;
  localparam int unsigned RingIndexWidth = $clog2(RingDepth);

  typedef logic [RingIndexWidth-1:0] ring_index_t;

  typedef struct packed {
    superblock_t superblock;
    page_t       page;
    logic        summary;
    plane_mask_t planes;
    count_t      count;
    logic        gen;
    logic        epoch;
    ring_index_t ring;
  } slot_hdr_t;

  typedef struct packed {
    stream_t       stream;
    die_t          die;
    pending_slot_t slot;
    logic          wait_writes;
    logic [7:0]    target;
  } issue_t;

  typedef struct packed {
    logic [SlotAddrWidth-1:0] slot;
    count_t                   count;
    plane_mask_t              planes;
    plane_mask_t              skip;
  } release_t;

  typedef struct packed {
    stream_t       stream;
    die_t          die;
    pending_slot_t slot;
    superblock_t   superblock;
    page_t         page;
    logic          summary;
    plane_mask_t   planes;
  } fail_t;

  typedef struct packed {
    logic [ShadowAddrWidth-1:0] addr;
    host_dest_t                 dest;
  } copy_t;

  // Small helpers
  function automatic logic [2:0] plane_count(plane_mask_t mask);
    logic [2:0] total;
    total = '0;
    for (int unsigned plane = 0; plane < Planes; plane++) begin
      total = total + 3'(mask[plane]);
    end
    return total;
  endfunction

  function automatic logic [SlotAddrWidth-1:0] slot_addr(stream_t stream, die_t die,
                                                         pending_slot_t slot);
    return {stream, die, slot};
  endfunction

  // GC durability ring
  count_t                            ring_count_q       [RingDepth];
  logic                              ring_passed_q      [RingDepth];
  ring_index_t                       ring_head_q;
  ring_index_t                       ring_tail_q;
  logic          [ RingIndexWidth:0] ring_used_q;
  logic                              ring_push;
  logic                              ring_pop;
  logic                              ring_mark;
  logic          [             31:0] gc_durable_q;
  logic          [             31:0] gc_placed_total_q;

  // Slot state
  logic                              busy_q             [  Streams] [Dies] [PendingSlots];
  logic                              live_q             [  Streams] [Dies] [PendingSlots];
  logic                              issued_q           [  Streams] [Dies] [PendingSlots];
  slot_hdr_t                         hdr_q              [  Streams] [Dies] [PendingSlots];
  pending_slot_t                     next_q             [  Streams] [Dies];
  plane_mask_t                       fail_planes_q      [  Streams] [Dies] [PendingSlots];

  // Re-issue reader
  logic                              re_active_q;
  stream_t                           re_stream_q;
  die_t                              re_die_q;
  pending_slot_t                     re_slot_q;
  slot_hdr_t                         re_hdr_q;
  plane_mask_t                       re_fail_q;
  count_t                            re_beat_q;
  logic          [              2:0] re_rank_q;
  logic          [              1:0] re_page_q;
  logic                              finish;
  logic                              ring_mark_failed;
  logic                              fail_push_ready;

  // Completion decode
  logic                              cpl_fire;
  stream_t                           cpl_stream;
  die_t                              cpl_die;
  pending_slot_t                     cpl_slot;
  logic                              cpl_pass;
  // Each user of a header reads only some of its fields
  /* verilator lint_off UNUSEDSIGNAL */
  slot_hdr_t                         cpl_hdr;
  slot_hdr_t                         issue_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              release_push_ready;

  // Release bookkeeping
  stream_t                           done_stream;
  die_t                              done_die;
  pending_slot_t                     done_slot;

  // Issue path
  logic                              issue_out_valid;
  logic                              issue_out_ready;
  issue_t                            issue_in;
  issue_t                            issue_out;
  logic                              issue_go;
  logic                              req_valid_q;
  die_req_t                          req_q;
  logic          [              2:0] issue_fill;
  logic                              issue_push_ready;

  // Sweep
  logic          [BankAddrWidth-1:0] sweep_q;
  logic                              sweeping_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q    <= '0;
      sweeping_q <= 1'b1;
    end else if (sweeping_q) begin
      sweep_q <= sweep_q + 1'b1;
      if (sweep_q == BankAddrWidth'(BankDepth - 1)) begin
        sweeping_q <= 1'b0;
      end
    end
  end

  assign init_done_o = !sweeping_q;

  // Cursor checks: a free slot and fewer than two programs queued. A program
  // counts from its first unit to its completion, so a full program still
  // waiting in the issue queue counts too.
  for (genvar s = 0; s < Streams; s++) begin : g_start
    always_comb begin
      logic          [2:0] queued;
      logic                found;
      pending_slot_t       pick;
      queued = '0;
      found  = 1'b0;
      pick   = next_q[s][cursor_die_i[s]];
      for (int unsigned offset = 0; offset < PendingSlots; offset++) begin
        pending_slot_t candidate;
        candidate = next_q[s][cursor_die_i[s]] + PendingSlotWidth'(offset);
        if (!found && !busy_q[s][cursor_die_i[s]][candidate]) begin
          found = 1'b1;
          pick  = candidate;
        end
      end
      for (int unsigned slot = 0; slot < PendingSlots; slot++) begin
        queued = queued + 3'(issued_q[s][cursor_die_i[s]][slot]);
      end
      // A GC program waits for room in the durability ring
      start_ok_o[s]   = found && (queued < 3'd2) &&
                        ((s != int'(StreamGc)) || (ring_used_q < (RingIndexWidth + 1)'(RingDepth)));
      start_slot_o[s] = pick;
    end
  end

  // Units of a program being started
  count_t alloc_count;
  assign alloc_count = alloc_summary_i ? count_t'({plane_count(
      alloc_planes_i
  ), 2'b00}) : count_t'({plane_count(
      alloc_planes_i
  ), 3'b000}) + count_t'({plane_count(
      alloc_planes_i
  ), 2'b00});

  // Completion decode
  assign {cpl_stream, cpl_die, cpl_slot} = prog_cpl_i.ctx[SlotAddrWidth-1:0];
  assign cpl_pass = (prog_cpl_i.status == FlashPass);
  assign cpl_hdr = hdr_q[cpl_stream][cpl_die][cpl_slot];
  assign prog_cpl_ready_o = enable_i && release_push_ready && fail_push_ready;
  assign cpl_fire = prog_cpl_valid_i && prog_cpl_ready_o;
  assign {done_stream, done_die, done_slot} = release_done_slot_i;

  // Slot state updates
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < Streams; s++) begin
        for (int unsigned d = 0; d < Dies; d++) begin
          next_q[s][d] <= '0;
          for (int unsigned k = 0; k < PendingSlots; k++) begin
            busy_q[s][d][k]   <= 1'b0;
            live_q[s][d][k]   <= 1'b0;
            issued_q[s][d][k] <= 1'b0;
            hdr_q[s][d][k]    <= '0;
            fail_planes_q[s][d][k] <= '0;
          end
        end
      end
    end else begin
      if (alloc_valid_i) begin
        busy_q[alloc_stream_i][alloc_die_i][alloc_slot_i] <= 1'b1;
        live_q[alloc_stream_i][alloc_die_i][alloc_slot_i] <= 1'b1;
        issued_q[alloc_stream_i][alloc_die_i][alloc_slot_i] <= 1'b1;
        next_q[alloc_stream_i][alloc_die_i] <= alloc_slot_i + 1'b1;
        hdr_q[alloc_stream_i][alloc_die_i][alloc_slot_i] <= '{
            superblock: alloc_superblock_i,
            page: alloc_page_i,
            summary: alloc_summary_i,
            planes: alloc_planes_i,
            count: alloc_count,
            gen: alloc_gen_i,
            epoch: alloc_epoch_i,
            ring: ring_tail_q
        };
      end
      if (cpl_fire) begin
        issued_q[cpl_stream][cpl_die][cpl_slot] <= 1'b0;
        if (cpl_pass) begin
          live_q[cpl_stream][cpl_die][cpl_slot] <= 1'b0;
        end else begin
          fail_planes_q[cpl_stream][cpl_die][cpl_slot] <= prog_cpl_i.fail_planes & cpl_hdr.planes;
        end
      end
      if (finish) begin
        live_q[re_stream_q][re_die_q][re_slot_q] <= 1'b0;
        fail_planes_q[re_stream_q][re_die_q][re_slot_q] <= '0;
      end
      if (release_done_i) begin
        busy_q[done_stream][done_die][done_slot] <= 1'b0;
      end
    end
  end

  // Passed programs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_valid_o    <= 1'b0;
      passed_stream_o   <= '0;
      passed_gen_o      <= 1'b0;
      passed_epoch_o    <= 1'b0;
      nand_programmed_o <= '0;
    end else begin
      passed_valid_o    <= (cpl_fire && cpl_pass) || finish;
      passed_stream_o   <= finish ? re_stream_q : cpl_stream;
      passed_gen_o      <= finish ? re_hdr_q.gen : cpl_hdr.gen;
      passed_epoch_o    <= finish ? re_hdr_q.epoch : cpl_hdr.epoch;
      nand_programmed_o <= (cpl_fire && cpl_pass) ? cpl_hdr.count : '0;
    end
  end

  // GC durability. Data programs of the GC stream are started in placement
  // order and enter a ring; the durable count moves over a program only when
  // it and every program started before it have passed. The placed total
  // counts whole programs at their start, so a relocated unit is durable once
  // the durable count reaches the placed total seen after its placement.

  assign ring_push = alloc_valid_i && (alloc_stream_i == stream_t'(StreamGc)) && !alloc_summary_i;
  assign ring_mark = cpl_fire && cpl_pass && (cpl_stream == stream_t'(StreamGc)) &&
                     !cpl_hdr.summary;
  assign ring_mark_failed = finish && (re_stream_q == stream_t'(StreamGc)) && !re_hdr_q.summary;
  assign ring_pop = (ring_used_q != '0) && ring_passed_q[ring_head_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_head_q       <= '0;
      ring_tail_q       <= '0;
      ring_used_q       <= '0;
      gc_durable_q      <= '0;
      gc_placed_total_q <= '0;
      for (int unsigned index = 0; index < RingDepth; index++) begin
        ring_count_q[index]  <= '0;
        ring_passed_q[index] <= 1'b0;
      end
    end else begin
      if (ring_push) begin
        ring_count_q[ring_tail_q]  <= alloc_count;
        ring_passed_q[ring_tail_q] <= 1'b0;
        ring_tail_q                <= ring_tail_q + 1'b1;
        gc_placed_total_q          <= gc_placed_total_q + 32'(alloc_count);
      end
      if (ring_mark) begin
        ring_passed_q[cpl_hdr.ring] <= 1'b1;
      end
      if (ring_mark_failed) begin
        ring_passed_q[re_hdr_q.ring] <= 1'b1;
      end
      if (ring_pop) begin
        ring_passed_q[ring_head_q] <= 1'b0;
        ring_head_q                <= ring_head_q + 1'b1;
        gc_durable_q               <= gc_durable_q + 32'(ring_count_q[ring_head_q]);
      end
      ring_used_q <= ring_used_q + (RingIndexWidth + 1)'(ring_push) -
                     (RingIndexWidth + 1)'(ring_pop);
    end
  end

  assign gc_durable_o      = gc_durable_q;
  assign gc_placed_total_o = gc_placed_total_q;

  // Release jobs. A failed slot keeps the handles of its failed planes out of
  // its release, because they now belong to the re-issued units or the scrub.
  release_t release_in;
  logic     release_push;

  assign release_push = (cpl_fire && cpl_pass) || finish;
  assign release_in = finish ?
      '{
          slot: slot_addr(re_stream_q, re_die_q, re_slot_q),
          count: re_hdr_q.count,
          planes: re_hdr_q.planes,
          skip: re_fail_q
      } :
      '{
          slot: slot_addr(cpl_stream, cpl_die, cpl_slot),
          count: cpl_hdr.count,
          planes: cpl_hdr.planes,
          skip: '0
      };

  aqf_fifo #(
      .T    (release_t),
      .Depth(4)
  ) u_release_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (release_push),
      .in_ready_o (release_push_ready),
      .in_data_i  (release_in),
      .out_valid_o(release_valid_o),
      .out_ready_i(release_ready_i),
      .out_data_o ({release_slot_o, release_count_o, release_planes_o, release_skip_o}),
      /* verilator lint_off PINCONNECTEMPTY */
      // Fill level not needed
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Issue queue
  assign issue_in = '{
          stream: issue_stream_i,
          die: issue_die_i,
          slot: issue_slot_i,
          wait_writes: issue_wait_i,
          target: issue_target_i
      };

  aqf_fifo #(
      .T    (issue_t),
      .Depth(IssueDepth)
  ) u_issue_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (issue_valid_i),
      .in_ready_o (issue_push_ready),
      .in_data_i  (issue_in),
      .out_valid_o(issue_out_valid),
      .out_ready_i(issue_out_ready),
      .out_data_o (issue_out),
      .count_o    (issue_fill)
  );

  assign issue_count_o = 3'(issue_fill);

  // A summary leaves once every buffer write pushed before it was taken
  logic [7:0] writes_ahead;
  assign writes_ahead = issue_out.target - writes_done_i;
  assign issue_go        = issue_out_valid && (!req_valid_q || prog_req_ready_i) &&
                           (!issue_out.wait_writes || writes_ahead[7] || (writes_ahead == '0));
  assign issue_out_ready = issue_go;
  assign issue_hdr = hdr_q[issue_out.stream][issue_out.die][issue_out.slot];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q       <= '0;
    end else begin
      if (issue_go) begin
        req_valid_q <= 1'b1;
        req_q <= '{
            cls:
            (
            issue_out.stream == StreamHot || issue_out.stream == StreamCold
            ) ?
            ClassHostProg
            :
            ClassGcProg,
            die: issue_out.die,
            planes: issue_hdr.planes,
            block: issue_hdr.superblock,
            page: issue_hdr.page,
            unit: '0,
            count: issue_hdr.count,
            to_host: 1'b0,
            handle: handle_t'({issue_out.stream, issue_out.slot}),
            ctx: die_ctx_t'(slot_addr(issue_out.stream, issue_out.die, issue_out.slot))
        };
      end else if (prog_req_ready_i) begin
        req_valid_q <= 1'b0;
      end
    end
  end

  assign prog_req_valid_o = req_valid_q;
  assign prog_req_o       = req_q;

  // Program fails, in completion order
  fail_t fail_out;

  aqf_fifo #(
      .T    (fail_t),
      .Depth(4)
  ) u_fail_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(cpl_fire && !cpl_pass),
      .in_ready_o(fail_push_ready),
      .in_data_i(
      '{
          stream: cpl_stream,
          die: cpl_die,
          slot: cpl_slot,
          superblock: cpl_hdr.superblock,
          page: cpl_hdr.page,
          summary: cpl_hdr.summary,
          planes: prog_cpl_i.fail_planes & cpl_hdr.planes
      }
      ),
      .out_valid_o(fail_valid_o),
      .out_ready_i(fail_ready_i),
      .out_data_o(fail_out),
      /* verilator lint_off PINCONNECTEMPTY */
      // Fill level not needed
      .count_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign fail_stream_o     = fail_out.stream;
  assign fail_die_o        = fail_out.die;
  assign fail_slot_o       = fail_out.slot;
  assign fail_superblock_o = fail_out.superblock;
  assign fail_page_o       = fail_out.page;
  assign fail_summary_o    = fail_out.summary;
  assign fail_planes_o     = fail_out.planes;

  // Plane of the rank-th good plane in a mask
  function automatic plane_t plane_of_rank(plane_mask_t mask, logic [2:0] rank);
    logic   [2:0] seen;
    plane_t       found;
    seen  = '0;
    found = '0;
    for (int unsigned plane = 0; plane < Planes; plane++) begin
      if (mask[plane]) begin
        if (seen == rank) begin
          found = plane_t'(plane);
        end
        seen = seen + 1'b1;
      end
    end
    return found;
  endfunction

  // Re-issue reader. It walks the beats of the failed slot in order and reads
  // those on failed planes from the unit bank in cycles the die scheduler
  // leaves free. Data beats become units for the GC stream, and the handles
  // of a failed summary program are kept for the scrub.
  localparam int unsigned ReunitDepth = 4;
  localparam int unsigned ReunitCountWidth = $clog2(ReunitDepth + 1);

  typedef struct packed {
    pua_t pua;
    logic summary_handle;
  } re_read_t;

  logic                                 re_walking;
  logic                                 re_beat_fail;
  plane_t                               re_plane;
  pua_t                                 re_pua;
  logic                                 re_bank_free;
  logic                                 re_room;
  logic                                 re_read;
  logic                                 re_step;
  logic                                 re_rd_valid_q;
  re_read_t                             re_rd_q;
  pending_unit_t                        re_rd_data;
  logic                                 re_unit_push;
  logic                                 re_unit_push_ready;
  logic          [ReunitCountWidth-1:0] re_unit_count;
  logic          [                 2:0] re_good;
  logic                                 re_done_q;
  handle_t                              re_handles_q       [Planes][SummaryHandles];

  assign re_walking = re_active_q && (re_beat_q != re_hdr_q.count);
  assign re_plane = plane_of_rank(re_hdr_q.planes, re_rank_q);
  assign re_beat_fail = re_fail_q[re_plane];
  assign re_good = plane_count(re_hdr_q.planes);
  assign re_pua = '{
          superblock: re_hdr_q.superblock,
          page: re_hdr_q.page + page_t'(re_page_q),
          die: re_die_q,
          plane: re_plane,
          unit: unit_t'(re_beat_q[1:0])
      };
  assign re_bank_free = !pend_rd_en_i[die_channel(re_die_q)] && !sweeping_q;
  assign re_room = (32'(re_unit_count) + 32'(re_rd_valid_q)) < ReunitDepth;
  assign re_read = re_walking && re_beat_fail && re_bank_free && re_room;
  assign re_step = re_walking && (!re_beat_fail || re_read);

  assign re_rd_data = pend_rd_data_o[die_channel(re_die_q)];
  assign re_unit_push = re_rd_valid_q && !re_hdr_q.summary && (re_rd_data.lpn != PadLpn);

  aqf_fifo #(
      .T    (gc_unit_t),
      .Depth(ReunitDepth)
  ) u_reunit_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(re_unit_push),
      .in_ready_o(re_unit_push_ready),
      .in_data_i(
      '{
          lpn: lpn_t'(re_rd_data.lpn),
          seq: re_rd_data.seq,
          handle: re_rd_data.handle,
          victim: re_rd_q.pua,
          slot: '0
      }
      ),
      .out_valid_o(reunit_valid_o),
      .out_ready_i(reunit_ready_i),
      .out_data_o(reunit_o),
      .count_o(re_unit_count)
  );

  // Once every unit has left for placement and two cycles have passed for its
  // swap to reach the error map queue, the end is offered to the error
  // handler, which takes it when every swap is answered. Until then the slot
  // stays visible to lookups, because a read can still find the failed PUA in
  // the map. The slot is freed after the handshake, in a cycle where no
  // passed program takes the release queue.
  logic       re_placed;
  logic [1:0] re_settle_q;

  assign re_placed = re_active_q && !re_walking && !re_rd_valid_q && !reunit_valid_o && !re_done_q;
  assign finish = re_done_q && release_push_ready && !(cpl_fire && cpl_pass);
  assign reissue_ready_o = enable_i && !re_active_q;
  assign reissue_done_valid_o = re_placed && (re_settle_q == 2'd2);
  assign reissue_handles_o = re_handles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      re_active_q   <= 1'b0;
      re_stream_q   <= '0;
      re_die_q      <= '0;
      re_slot_q     <= '0;
      re_hdr_q      <= '0;
      re_fail_q     <= '0;
      re_beat_q     <= '0;
      re_rank_q     <= '0;
      re_page_q     <= '0;
      re_rd_valid_q <= 1'b0;
      re_rd_q       <= '0;
      re_done_q     <= 1'b0;
      re_settle_q   <= '0;
      for (int unsigned plane = 0; plane < Planes; plane++) begin
        for (int unsigned index = 0; index < SummaryHandles; index++) begin
          re_handles_q[plane][index] <= '0;
        end
      end
    end else begin
      if (reissue_valid_i && reissue_ready_o) begin
        re_active_q <= 1'b1;
        re_stream_q <= reissue_stream_i;
        re_die_q    <= reissue_die_i;
        re_slot_q   <= reissue_slot_i;
        re_hdr_q    <= hdr_q[reissue_stream_i][reissue_die_i][reissue_slot_i];
        re_fail_q   <= fail_planes_q[reissue_stream_i][reissue_die_i][reissue_slot_i];
        re_beat_q   <= '0;
        re_rank_q   <= '0;
        re_page_q   <= '0;
        for (int unsigned plane = 0; plane < Planes; plane++) begin
          for (int unsigned index = 0; index < SummaryHandles; index++) begin
            re_handles_q[plane][index] <= '0;
          end
        end
      end

      // Beat position: unit, then good plane, then page
      if (re_step) begin
        re_beat_q <= re_beat_q + 1'b1;
        if (re_beat_q[1:0] == 2'd3) begin
          if (re_rank_q + 1'b1 == re_good) begin
            re_rank_q <= '0;
            re_page_q <= re_page_q + 1'b1;
          end else begin
            re_rank_q <= re_rank_q + 1'b1;
          end
        end
      end

      re_rd_valid_q <= re_read;
      if (re_read) begin
        re_rd_q <= '{pua: re_pua, summary_handle: 32'(re_beat_q[1:0]) < SummaryHandles};
      end
      if (re_rd_valid_q && re_hdr_q.summary && re_rd_q.summary_handle) begin
        re_handles_q[re_rd_q.pua.plane][re_rd_q.pua.unit] <= re_rd_data.handle;
      end

      if (!re_placed) begin
        re_settle_q <= '0;
      end else if (re_settle_q != 2'd2) begin
        re_settle_q <= re_settle_q + 1'b1;
      end

      if (reissue_done_valid_o && reissue_done_ready_i) begin
        re_done_q <= 1'b1;
      end else if (finish) begin
        re_done_q   <= 1'b0;
        re_active_q <= 1'b0;
      end
    end
  end

  // Held slots of a block
  always_comb begin
    query_busy_o = 1'b0;
    for (int unsigned k = 0; k < PendingSlots; k++) begin
      if (busy_q[query_stream_i][query_die_i][k] &&
          (hdr_q[query_stream_i][query_die_i][k].superblock == query_superblock_i) &&
          ((hdr_q[query_stream_i][query_die_i][k].planes & query_planes_i) != '0)) begin
        query_busy_o = 1'b1;
      end
    end
  end

  // Unit banks, one per channel
  for (genvar c = 0; c < Channels; c++) begin : g_bank
    logic                              wr_en;
    logic          [BankAddrWidth-1:0] wr_addr;
    pending_unit_t                     wr_data;

    assign wr_en = sweeping_q || (unit_wr_valid_i && (die_channel(unit_wr_die_i) == channel_t'(c)));
    assign wr_addr = sweeping_q ? sweep_q : unit_wr_addr_i;
    assign wr_data = sweeping_q ? '0 : unit_wr_data_i;

    logic                              rd_en;
    logic          [BankAddrWidth-1:0] rd_addr;
    pending_addr_t                     re_addr;

    assign re_addr = '{
            stream: re_stream_q,
            die: die_in_channel(re_die_q),
            slot: re_slot_q,
            unit: program_unit_t'(re_beat_q)
        };
    assign rd_en = pend_rd_en_i[c] || (re_read && (die_channel(re_die_q) == channel_t'(c)));
    assign rd_addr = pend_rd_en_i[c] ? pend_rd_addr_i[c] : re_addr;

    aqf_ram_2p #(
        .Depth(BankDepth),
        .Width($bits(pending_unit_t))
    ) u_bank (
        .clk_i    (clk_i),
        .wr_en_i  (wr_en),
        .wr_addr_i(wr_addr),
        .wr_data_i(wr_data),
        .rd_en_i  (rd_en),
        .rd_addr_i(rd_addr),
        .rd_data_o(pend_rd_data_o[c])
    );
  end

  // Lookup: stage 1 holds the request, the compare fills the result register
  logic                                  look_valid_q;
  pending_lookup_t                       look_q;
  logic                                  result_valid_q;
  pending_result_t                       result_q;
  logic                                  look_advance;
  logic                                  copy_push;
  logic                                  copy_push_ready;
  logic            [                2:0] copy_fill;
  logic                                  match_any;
  logic            [ShadowAddrWidth-1:0] match_addr;

  assign look_advance        = look_valid_q && (!result_valid_q || pend_result_ready_i) &&
                               (copy_fill < 3'd2);
  assign pend_lookup_ready_o = enable_i && (!look_valid_q || look_advance);

  always_comb begin
    pua_t look_pua;
    look_pua   = look_q.pua;
    match_any  = 1'b0;
    match_addr = '0;
    for (int unsigned s = 0; s < Streams; s++) begin
      for (int unsigned k = 0; k < PendingSlots; k++) begin
        /* verilator lint_off UNUSEDSIGNAL */
        slot_hdr_t           hdr;
        /* verilator lint_on UNUSEDSIGNAL */
        page_t               offset;
        logic          [2:0] rank;
        logic          [2:0] good;
        logic          [3:0] group;
        program_unit_t       index;
        logic                hit;
        hdr    = hdr_q[s][look_pua.die][k];
        offset = look_pua.page - hdr.page;
        good   = plane_count(hdr.planes);
        rank   = '0;
        for (int unsigned plane = 0; plane < Planes; plane++) begin
          if (plane < int'(look_pua.plane)) begin
            rank = rank + 3'(hdr.planes[plane]);
          end
        end
        case (offset[1:0])
          2'd1:    group = 4'(good) + 4'(rank);
          2'd2:    group = {good, 1'b0} + 4'(rank);
          default: group = 4'(rank);
        endcase
        index = program_unit_t'({group, look_pua.unit});
        hit = live_q[s][look_pua.die][k] && (hdr.superblock == look_pua.superblock) &&
              hdr.planes[look_pua.plane] &&
              (hdr.summary ? (offset == '0) : (offset < page_t'(PagesPerWordline)));
        if (hit) begin
          match_any  = 1'b1;
          match_addr = match_addr | {stream_t'(s), look_pua.die, pending_slot_t'(k), index};
        end
      end
    end
  end

  assign copy_push = look_advance && match_any;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_valid_q   <= 1'b0;
      look_q         <= '0;
      result_valid_q <= 1'b0;
      result_q       <= '0;
    end else begin
      if (pend_lookup_valid_i && pend_lookup_ready_o) begin
        look_valid_q <= 1'b1;
        look_q       <= pend_lookup_i;
      end else if (look_advance) begin
        look_valid_q <= 1'b0;
      end
      if (look_advance) begin
        result_valid_q <= 1'b1;
        result_q       <= '{hit: match_any, pua: look_q.pua, dest: look_q.dest};
      end else if (pend_result_ready_i) begin
        result_valid_q <= 1'b0;
      end
    end
  end

  assign pend_result_valid_o = result_valid_q;
  assign pend_result_o       = result_q;

  // Copies decided by the lookup, in decision order
  aqf_fifo #(
      .T    (copy_t),
      .Depth(4)
  ) u_copy_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (copy_push),
      .in_ready_o (copy_push_ready),
      .in_data_i  ('{addr: match_addr, dest: look_q.dest}),
      .out_valid_o(copy_valid_o),
      .out_ready_i(copy_ready_i),
      .out_data_o ({copy_addr_o, copy_dest_o}),
      .count_o    (copy_fill)
  );

  // Anything held
  always_comb begin
    slots_busy_o = 1'b0;
    for (int unsigned s = 0; s < Streams; s++) begin
      for (int unsigned d = 0; d < Dies; d++) begin
        for (int unsigned k = 0; k < PendingSlots; k++) begin
          slots_busy_o = slots_busy_o | busy_q[s][d][k];
        end
      end
    end
  end

  `AQF_ASSERT_HANDSHAKE(pend_prog_req, prog_req_valid_o, prog_req_ready_i, prog_req_o, clk_i,
                        rst_ni)
  `AQF_ASSERT_HANDSHAKE(pend_result, pend_result_valid_o, pend_result_ready_i, pend_result_o,
                        clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(pend_prog_req_valid_known, prog_req_valid_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(pend_result_valid_known, pend_result_valid_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(pend_cpl_ready_known, prog_cpl_ready_o, clk_i, rst_ni)
  `AQF_ASSERT_NEVER_FULL_PUSH(pend_issue_full, issue_valid_i, !issue_push_ready, clk_i, rst_ni)
  `AQF_ASSERT_NEVER_FULL_PUSH(pend_copy_full, copy_push, !copy_push_ready, clk_i, rst_ni)
  `AQF_ASSERT(pend_alloc_free_slot,
              alloc_valid_i |-> !busy_q[alloc_stream_i][alloc_die_i][alloc_slot_i], clk_i, rst_ni)
  `AQF_ASSERT(pend_cpl_issued, cpl_fire |-> issued_q[cpl_stream][cpl_die][cpl_slot], clk_i, rst_ni)
  `AQF_ASSERT(pend_ring_room, !(ring_push && (ring_used_q == (RingIndexWidth + 1)'(RingDepth))),
              clk_i, rst_ni)
  `AQF_ASSERT_HANDSHAKE(pend_fail, fail_valid_o, fail_ready_i, fail_out, clk_i, rst_ni)
  `AQF_ASSERT_HANDSHAKE(pend_reunit, reunit_valid_o, reunit_ready_i, reunit_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(pend_fail_valid_known, {fail_valid_o, reunit_valid_o, reissue_done_valid_o},
                    clk_i, rst_ni)
  `AQF_ASSERT_NEVER_FULL_PUSH(pend_fail_full, cpl_fire && !cpl_pass, !fail_push_ready, clk_i,
                              rst_ni)
  `AQF_ASSERT_NEVER_FULL_PUSH(pend_reunit_full, re_unit_push, !re_unit_push_ready, clk_i, rst_ni)
  `AQF_ASSERT_NEVER_FULL_PUSH(pend_release_full, release_push, !release_push_ready, clk_i, rst_ni)
  `AQF_ASSERT(
      pend_reissue_failed_slot,
      (reissue_valid_i && reissue_ready_o) |-> (busy_q[reissue_stream_i][reissue_die_i][reissue_slot_i] && live_q[reissue_stream_i][reissue_die_i][reissue_slot_i] && !issued_q[reissue_stream_i][reissue_die_i][reissue_slot_i]),
      clk_i, rst_ni)
  `AQF_ASSERT(pend_cpl_status, cpl_fire |-> (cpl_pass || prog_cpl_i.status == FlashProgramFail),
              clk_i, rst_ni)
  `AQF_ASSERT(
      pend_release_held,
      release_done_i |-> busy_q[done_stream][done_die][done_slot] && !live_q[done_stream][done_die][done_slot],
      clk_i, rst_ni)

endmodule
