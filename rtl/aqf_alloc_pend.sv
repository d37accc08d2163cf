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
    output logic    program_failed_o,

    // Handle release jobs and their end
    output logic                       release_valid_o,
    input  logic                       release_ready_i,
    output logic   [SlotAddrWidth-1:0] release_slot_o,
    output count_t                     release_count_o,
    input  logic                       release_done_i,
    input  logic   [SlotAddrWidth-1:0] release_done_slot_i,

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
  } release_t;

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
  logic                              failed_q;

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
      start_ok_o[s]   = found && (queued < 3'd2);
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
  assign prog_cpl_ready_o = enable_i && release_push_ready;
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
          end
        end
      end
      failed_q <= 1'b0;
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
          failed_q <= 1'b1;
        end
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
      passed_valid_o    <= cpl_fire && cpl_pass;
      passed_stream_o   <= cpl_stream;
      passed_gen_o      <= cpl_hdr.gen;
      passed_epoch_o    <= cpl_hdr.epoch;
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

  // Program fail is held for the error handler: the slot keeps its handles
  // and stays visible to lookups, so reads of it are served from the buffer.
  assign program_failed_o  = failed_q;

  // Release jobs
  aqf_fifo #(
      .T    (release_t),
      .Depth(4)
  ) u_release_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (cpl_fire && cpl_pass),
      .in_ready_o (release_push_ready),
      .in_data_i  ('{slot: slot_addr(cpl_stream, cpl_die, cpl_slot), count: cpl_hdr.count}),
      .out_valid_o(release_valid_o),
      .out_ready_i(release_ready_i),
      .out_data_o ({release_slot_o, release_count_o}),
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

  // Unit banks, one per channel
  for (genvar c = 0; c < Channels; c++) begin : g_bank
    logic                              wr_en;
    logic          [BankAddrWidth-1:0] wr_addr;
    pending_unit_t                     wr_data;

    assign wr_en = sweeping_q || (unit_wr_valid_i && (die_channel(unit_wr_die_i) == channel_t'(c)));
    assign wr_addr = sweeping_q ? sweep_q : unit_wr_addr_i;
    assign wr_data = sweeping_q ? '0 : unit_wr_data_i;

    aqf_ram_2p #(
        .Depth(BankDepth),
        .Width($bits(pending_unit_t))
    ) u_bank (
        .clk_i    (clk_i),
        .wr_en_i  (wr_en),
        .wr_addr_i(wr_addr),
        .wr_data_i(wr_data),
        .rd_en_i  (pend_rd_en_i[c]),
        .rd_addr_i(pend_rd_addr_i[c]),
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
  `AQF_ASSERT(pend_cpl_status, cpl_fire |-> (cpl_pass || prog_cpl_i.status == FlashProgramFail),
              clk_i, rst_ni)
  `AQF_ASSERT(
      pend_release_held,
      release_done_i |-> busy_q[done_stream][done_die][done_slot] && !live_q[done_stream][done_die][done_slot],
      clk_i, rst_ni)

endmodule
