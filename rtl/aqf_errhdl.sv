// Error handler. Each program fail from the allocator is taken at once and
// queued, and its plane-mask clear goes out ahead of everything slower, so the
// failed planes leave the stream's mask whatever fail is still in work. Behind
// the clears, one fail at a time has its units re-issued and every other
// program placed on its blocks taken over. The blocks wait in a small table
// until nothing is left on them, then GC scrubs their buffered summary and
// they are retired, one block at a time. Every error event also leaves one
// record on the log.

`include "aqf_assert.svh"

module aqf_errhdl
  import aqf_pkg::*;
#(
    parameter int unsigned LogDepth   = 8,
    parameter int unsigned BlockSlots = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Program fails from the allocator
    input  logic          fail_valid_i,
    output logic          fail_ready_o,
    input  stream_t       fail_stream_i,
    input  die_t          fail_die_i,
    input  pending_slot_t fail_slot_i,
    input  superblock_t   fail_superblock_i,
    input  page_t         fail_page_i,
    input  logic          fail_summary_i,
    input  plane_mask_t   fail_planes_i,
    // With the handshake: the allocator keeps the fail and offers it again
    output logic          fail_defer_o,

    // Plane-mask clear in the allocator
    output logic        clear_valid_o,
    input  logic        clear_ready_i,
    output stream_t     clear_stream_o,
    output superblock_t clear_superblock_o,
    output die_t        clear_die_o,
    output plane_mask_t clear_planes_o,
    input  logic        clear_table_ok_i,
    input  handle_t     clear_handles_i   [Planes][SummaryHandles],
    input  page_t       clear_extent_i,

    // Re-issue of the failed slot
    output logic          reissue_valid_o,
    input  logic          reissue_ready_i,
    output stream_t       reissue_stream_o,
    output die_t          reissue_die_o,
    output pending_slot_t reissue_slot_o,
    input  logic          reissue_done_valid_i,
    output logic          reissue_done_ready_o,
    input  handle_t       reissue_handles_i   [Planes][SummaryHandles],

    // Takeover of the other programs placed on the failed blocks
    output logic        take_valid_o,
    input  logic        take_ready_i,
    output stream_t     take_stream_o,
    output die_t        take_die_o,
    output superblock_t take_superblock_o,
    output plane_mask_t take_planes_o,
    input  logic        take_done_valid_i,
    output logic        take_done_ready_o,
    input  logic        take_summary_i,
    input  handle_t     take_handles_i   [Planes][SummaryHandles],

    // Slots still held on a block
    output stream_t     query_stream_o,
    output die_t        query_die_o,
    output superblock_t query_superblock_o,
    output plane_mask_t query_planes_o,
    input  logic        query_busy_i,

    // Re-issue swaps, passed through to the map engine and counted
    input  logic     alloc_map_valid_i,
    output logic     alloc_map_ready_o,
    input  map_req_t alloc_map_i,
    output logic     map_req_valid_o,
    input  logic     map_req_ready_i,
    output map_req_t map_req_o,
    input  logic     map_rsp_valid_i,
    output logic     map_rsp_ready_o,
    // Only the arrival of a swap result matters here
    /* verilator lint_off UNUSEDSIGNAL */
    input  map_rsp_t map_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Scrub by GC
    output logic        scrub_valid_o,
    input  logic        scrub_ready_i,
    output superblock_t scrub_superblock_o,
    output die_t        scrub_die_o,
    output plane_mask_t scrub_planes_o,
    output handle_t     scrub_handles_o   [Planes][SummaryHandles],
    output page_t       scrub_pages_o     [Planes],
    input  logic        scrub_done_i,

    // Retire to the block manager
    output logic    retire_valid_o,
    input  logic    retire_ready_i,
    output retire_t retire_o,

    // Superblock close, held while a failed block of it is handled
    input  logic        closed_valid_i,
    output logic        closed_ready_o,
    input  superblock_t closed_i,
    output logic        closed_valid_o,
    input  logic        closed_ready_i,
    output superblock_t closed_o,

    // Other error events, one-cycle pulses
    input logic        erase_fail_valid_i,
    input retire_t     erase_fail_i,
    input logic        lost_valid_i,
    input pua_t        lost_pua_i,
    input host_lpn_t   lost_lpn_i,
    input logic        host_error_valid_i,
    input host_lpn_t   host_error_lpn_i,
    input read_place_t host_error_place_i,

    // Map DRAM error records
    input  logic        map_err_valid_i,
    output logic        map_err_ready_o,
    input  err_record_t map_err_i,

    // Error log
    output logic               log_valid_o,
    input  logic               log_ready_i,
    output err_record_t        log_o,
    output logic        [31:0] log_overflow_o,

    // No failed block in hand, which a quiesce waits for
    output logic idle_o
);

  localparam int unsigned SwapCountWidth = 8;
  localparam int unsigned EntryWidth = index_width(BlockSlots);
  // A queued fail holds a pending-slot name of its block's stream and die
  // until its re-issue starts, and the table names at most BlockSlots such
  // pairs, so the queue is never full when a fail is offered
  localparam int unsigned FailSlots = BlockSlots * PendingSlots;
  localparam int unsigned FailIndexWidth = index_width(FailSlots);
  localparam int unsigned FailCountWidth = $clog2(FailSlots + 1);
  localparam int unsigned PendingWidth = $clog2(FailSlots + 2);

  typedef logic [EntryWidth-1:0] entry_t;
  typedef logic [FailIndexWidth-1:0] fail_index_t;
  typedef logic [FailCountWidth-1:0] fail_count_t;
  typedef logic [PendingWidth-1:0] pending_count_t;

  typedef struct packed {
    entry_t        entry;
    pending_slot_t slot;
    logic          summary;
    plane_mask_t   planes;
  } fail_item_t;

  typedef enum logic [2:0] {
    FailIdle,
    FailReissue,
    FailReissueWait,
    FailTake,
    FailTakeWait
  } fail_state_e;

  typedef enum logic [2:0] {
    BlockIdle,
    BlockQuiet,
    BlockScrub,
    BlockScrubWait,
    BlockRetire
  } block_state_e;

  // Re-issue swaps in flight
  logic [SwapCountWidth-1:0] swaps_q;
  logic                      swap_issue;
  logic                      swaps_answered;

  assign map_req_valid_o   = alloc_map_valid_i;
  assign alloc_map_ready_o = map_req_ready_i;
  assign map_req_o         = alloc_map_i;
  assign map_rsp_ready_o   = 1'b1;
  assign swap_issue        = alloc_map_valid_i && map_req_ready_i;

  // Swaps still queued in the allocator count as unanswered
  assign swaps_answered    = (swaps_q == '0) && !alloc_map_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      swaps_q <= '0;
    end else begin
      swaps_q <= swaps_q + SwapCountWidth'(swap_issue) - SwapCountWidth'(map_rsp_valid_i);
    end
  end

  // A fail above the first word line leaves passed units below it, which
  // only the scrub can move, so the block must not be retired without it
  logic fail_above_first;

  assign fail_above_first = (fail_page_i >= page_t'(PagesPerWordline));

  // Block table
  logic           [BlockSlots-1:0] valid_q;
  logic           [BlockSlots-1:0] send_q;
  logic           [BlockSlots-1:0] held_q;
  stream_t                         stream_q       [BlockSlots];
  die_t                            die_q          [BlockSlots];
  superblock_t                     superblock_q   [BlockSlots];
  plane_mask_t                     planes_q       [BlockSlots];
  plane_mask_t                     have_q         [BlockSlots];
  // Failed planes with passed programs below the failed word line
  plane_mask_t                     passed_q       [BlockSlots];
  handle_t                         handles_q      [BlockSlots] [Planes] [SummaryHandles];
  // First page past the word lines placed on each plane's block, where its
  // scrub ends. Summary entries past them were never written.
  page_t                           scrub_end_q    [BlockSlots] [Planes];

  // Fail queue. A taken fail waits here for its clear, then for the fail stage.
  fail_item_t                      queue_q        [ FailSlots];
  fail_index_t                     queue_wr_q;
  fail_index_t                     queue_clear_q;
  fail_index_t                     queue_rd_q;
  fail_count_t                     queued_q;
  fail_count_t                     uncleared_q;
  // Fails of each entry taken and not yet through the fail stage
  pending_count_t                  pending_q      [BlockSlots];

  // Fail stage: re-issue and takeover
  fail_state_e                     fail_state_q;
  fail_item_t                      fail_q;

  // Block stage
  block_state_e                    block_state_q;
  entry_t                          block_entry_q;

  // Entry of an incoming fail: the block's own entry, or a free one
  logic           [BlockSlots-1:0] fail_match;
  logic                            match_found;
  entry_t                          match_entry;
  logic                            free_found;
  entry_t                          free_entry;
  logic                            block_retiring;
  logic                            take_fail;
  entry_t                          take_entry;
  logic                            queue_room;
  logic                            log_fail_room;

  assign block_retiring = block_state_q inside {BlockScrub, BlockScrubWait, BlockRetire};

  always_comb begin
    match_found = 1'b0;
    match_entry = '0;
    free_found  = 1'b0;
    free_entry  = '0;
    for (int unsigned e = 0; e < BlockSlots; e++) begin
      fail_match[e] = valid_q[e] && !send_q[e] && (stream_q[e] == fail_stream_i) &&
                      (die_q[e] == fail_die_i) && (superblock_q[e] == fail_superblock_i) &&
                      !(block_retiring && (block_entry_q == entry_t'(e)));
      if (fail_match[e] && !match_found) begin
        match_found = 1'b1;
        match_entry = entry_t'(e);
      end
      if (!valid_q[e] && !free_found) begin
        free_found = 1'b1;
        free_entry = entry_t'(e);
      end
    end
  end

  // A fail joins its block's entry at any time before the scrub starts. A
  // fail of a block already past that opens an entry of its own at once. It
  // must not wait for the retire, because the scrub of a map block loads
  // pages dirty in the map engine, whose write-backs can be held by the
  // very map program that failed until its re-issue names them.
  assign queue_room = (queued_q != fail_count_t'(FailSlots));
  assign take_entry = match_found ? match_entry : free_entry;
  assign take_fail  = fail_valid_i && log_fail_room && queue_room && (match_found || free_found);

  // A fail of a new block while every entry is in use goes back to the
  // allocator, which offers it again later. Waiting for it here would hold
  // up the fails queued behind it, and one of them can be the fail that a
  // block in the table needs before it can go quiet.
  logic defer_fail;

  assign defer_fail   = fail_valid_i && !match_found && !free_found;
  assign fail_ready_o = take_fail || defer_fail;
  assign fail_defer_o = defer_fail;

  // Block stage pick and quiet condition
  logic   pick_found;
  entry_t pick_entry;
  logic   block_in_fail;
  logic   quiet;
  logic   lost_summary;
  logic   lost_summary_room;
  entry_t block;

  assign block = block_entry_q;

  always_comb begin
    pick_found = 1'b0;
    pick_entry = '0;
    for (int unsigned e = 0; e < BlockSlots; e++) begin
      if (valid_q[e] && !send_q[e] && (pending_q[e] == '0) && !pick_found) begin
        pick_found = 1'b1;
        pick_entry = entry_t'(e);
      end
    end
  end

  assign block_in_fail = (pending_q[block] != '0) ||
                         (take_fail && match_found && (match_entry == block));
  assign quiet = (block_state_q == BlockQuiet) && !query_busy_i && swaps_answered && !block_in_fail;

  // Blocks whose summary handles were not held are logged before the retire
  assign lost_summary = quiet && ((planes_q[block] & ~have_q[block]) != '0);

  // Close gate. A close of a superblock with a block in the table is taken
  // at once and sent on after the last of its blocks retires, so only then
  // can it become a victim. Holding it in the allocator instead would stop
  // every other close, and with them the streams and GC that a scrub needs.
  logic   [BlockSlots-1:0] close_match;
  logic                    close_hold;
  logic                    send_found;
  entry_t                  send_entry;
  logic                    send_pick;
  entry_t                  send_pick_entry;
  logic                    closed_wait_q;
  logic                    closed_wait_send_q;
  entry_t                  closed_wait_entry_q;
  logic                    retire_fire;
  logic                    retire_held;
  logic                    retire_last;

  always_comb begin
    send_found = 1'b0;
    send_entry = '0;
    for (int unsigned e = 0; e < BlockSlots; e++) begin
      close_match[e] = valid_q[e] && !send_q[e] && (superblock_q[e] == closed_i);
      if (send_q[e] && !send_found) begin
        send_found = 1'b1;
        send_entry = entry_t'(e);
      end
    end
  end

  // A close offered and not yet taken stays the one offered, so a retire
  // that frees a held close waits behind a close passing through, and a
  // lower entry's held close waits behind the one being sent
  assign send_pick       = closed_wait_q ? closed_wait_send_q : send_found;
  assign send_pick_entry = closed_wait_q ? closed_wait_entry_q : send_entry;

  assign close_hold      = closed_valid_i && (close_match != '0);
  assign closed_valid_o  = send_pick || (closed_valid_i && (close_match == '0));
  assign closed_o        = send_pick ? superblock_q[send_pick_entry] : closed_i;
  assign closed_ready_o  = (close_match != '0) || (!send_pick && closed_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closed_wait_q       <= 1'b0;
      closed_wait_send_q  <= 1'b0;
      closed_wait_entry_q <= '0;
    end else begin
      closed_wait_q       <= closed_valid_o && !closed_ready_i;
      closed_wait_send_q  <= send_pick;
      closed_wait_entry_q <= send_pick_entry;
    end
  end

  assign retire_fire = retire_valid_o && retire_ready_i;
  assign retire_held = held_q[block] || (closed_valid_i && close_match[block]);

  always_comb begin
    retire_last = 1'b1;
    for (int unsigned e = 0; e < BlockSlots; e++) begin
      if ((entry_t'(e) != block) && valid_q[e] && !send_q[e] &&
          (superblock_q[e] == superblock_q[block])) begin
        retire_last = 1'b0;
      end
    end
  end

  // Fail queue
  logic       fail_start;
  logic       clear_fire;
  // The slot of a fail is read only by the fail stage
  /* verilator lint_off UNUSEDSIGNAL */
  fail_item_t clear_item;
  /* verilator lint_on UNUSEDSIGNAL */

  assign clear_item = queue_q[queue_clear_q];
  assign clear_fire = clear_valid_o && clear_ready_i;
  assign fail_start = (fail_state_q == FailIdle) && (queued_q != uncleared_q);

  function automatic fail_index_t next_index(fail_index_t index);
    return (index == fail_index_t'(FailSlots - 1)) ? '0 : index + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_wr_q    <= '0;
      queue_clear_q <= '0;
      queue_rd_q    <= '0;
      queued_q      <= '0;
      uncleared_q   <= '0;
      for (int unsigned k = 0; k < FailSlots; k++) begin
        queue_q[k] <= '0;
      end
    end else begin
      if (take_fail) begin
        queue_q[queue_wr_q] <= '{
            entry: take_entry,
            slot: fail_slot_i,
            summary: fail_summary_i,
            planes: fail_planes_i
        };
        queue_wr_q <= next_index(queue_wr_q);
      end
      if (clear_fire) begin
        queue_clear_q <= next_index(queue_clear_q);
      end
      if (fail_start) begin
        queue_rd_q <= next_index(queue_rd_q);
      end
      queued_q    <= queued_q + fail_count_t'(take_fail) - fail_count_t'(fail_start);
      uncleared_q <= uncleared_q + fail_count_t'(take_fail) - fail_count_t'(clear_fire);
    end
  end

  // Clear stage. Clears go out in the order the fails were taken, each as
  // soon as the one before it was applied.
  assign clear_valid_o      = (uncleared_q != '0);
  assign clear_stream_o     = stream_q[clear_item.entry];
  assign clear_superblock_o = superblock_q[clear_item.entry];
  assign clear_die_o        = die_q[clear_item.entry];
  assign clear_planes_o     = clear_item.planes;

  // Fail stage. A fail starts only after its own clear, so that neither its
  // re-issued units nor a later program of its stream land on its blocks.
  logic reissue_done_fire;
  logic take_done_fire;

  assign reissue_done_fire = reissue_done_valid_i && reissue_done_ready_o;
  assign take_done_fire    = take_done_valid_i && take_done_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_state_q <= FailIdle;
      fail_q       <= '0;
    end else begin
      unique case (fail_state_q)
        FailIdle: begin
          if (fail_start) begin
            fail_q       <= queue_q[queue_rd_q];
            fail_state_q <= FailReissue;
          end
        end
        FailReissue: begin
          if (reissue_ready_i) begin
            fail_state_q <= FailReissueWait;
          end
        end
        FailReissueWait: begin
          if (reissue_done_valid_i && swaps_answered) begin
            fail_state_q <= FailTake;
          end
        end
        FailTake: begin
          if (take_ready_i) begin
            fail_state_q <= FailTakeWait;
          end
        end
        default: begin
          if (take_done_valid_i && swaps_answered) begin
            fail_state_q <= FailIdle;
          end
        end
      endcase
    end
  end

  assign reissue_valid_o      = (fail_state_q == FailReissue);
  assign reissue_stream_o     = stream_q[fail_q.entry];
  assign reissue_die_o        = die_q[fail_q.entry];
  assign reissue_slot_o       = fail_q.slot;
  assign reissue_done_ready_o = (fail_state_q == FailReissueWait) && swaps_answered;

  assign take_valid_o         = (fail_state_q == FailTake);
  assign take_stream_o        = stream_q[fail_q.entry];
  assign take_die_o           = die_q[fail_q.entry];
  assign take_superblock_o    = superblock_q[fail_q.entry];
  assign take_planes_o        = fail_q.planes;
  assign take_done_ready_o    = (fail_state_q == FailTakeWait) && swaps_answered;

  // Fails in hand per entry
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned e = 0; e < BlockSlots; e++) begin
        pending_q[e] <= '0;
      end
    end else begin
      for (int unsigned e = 0; e < BlockSlots; e++) begin
        pending_q[e] <= pending_q[e] +
                        pending_count_t'(take_fail && (take_entry == entry_t'(e))) -
                        pending_count_t'(take_done_fire && (fail_q.entry == entry_t'(e)));
      end
    end
  end

  // Summary handles of the failed planes, from whichever source holds them:
  // the allocator's table while the die's summary program is not placed, the
  // failed summary program, or the summary program that was taken over. The
  // clear and the fail stage can load in the same cycle, into different
  // entries.
  plane_mask_t clear_load;
  plane_mask_t stage_load;
  handle_t     stage_handles[Planes][SummaryHandles];

  // A summary program's handles come after every data word line of the die
  assign clear_load = (clear_fire && !clear_item.summary && clear_table_ok_i) ?
                      clear_item.planes : '0;

  always_comb begin
    stage_load    = '0;
    stage_handles = reissue_handles_i;
    if (reissue_done_fire && fail_q.summary) begin
      stage_load = fail_q.planes;
    end
    if (take_done_fire && take_summary_i) begin
      stage_load    = fail_q.planes & ~have_q[fail_q.entry];
      stage_handles = take_handles_i;
    end
  end

  // Block stage: quiet, scrub, retire
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_state_q <= BlockIdle;
      block_entry_q <= '0;
    end else begin
      unique case (block_state_q)
        BlockIdle: begin
          if (pick_found) begin
            block_entry_q <= pick_entry;
            block_state_q <= BlockQuiet;
          end
        end
        BlockQuiet: begin
          if (quiet && (!lost_summary || lost_summary_room)) begin
            block_state_q <= (have_q[block] != '0) ? BlockScrub : BlockRetire;
          end
        end
        BlockScrub: begin
          if (scrub_ready_i) begin
            block_state_q <= BlockScrubWait;
          end
        end
        BlockScrubWait: begin
          if (scrub_done_i) begin
            block_state_q <= BlockRetire;
          end
        end
        default: begin
          if (retire_ready_i) begin
            block_state_q <= BlockIdle;
          end
        end
      endcase
    end
  end

  assign query_stream_o = stream_q[block];
  assign query_die_o = die_q[block];
  assign query_superblock_o = superblock_q[block];
  assign query_planes_o = planes_q[block];

  assign scrub_valid_o = (block_state_q == BlockScrub);
  assign scrub_superblock_o = superblock_q[block];
  assign scrub_die_o = die_q[block];
  assign scrub_planes_o = have_q[block];
  assign scrub_handles_o = handles_q[block];
  assign scrub_pages_o = scrub_end_q[block];

  assign retire_valid_o = (block_state_q == BlockRetire);
  assign retire_o = '{
          superblock: superblock_q[block],
          die: die_q[block],
          planes: planes_q[block]
      };

  // Table updates
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      send_q  <= '0;
      held_q  <= '0;
      for (int unsigned e = 0; e < BlockSlots; e++) begin
        stream_q[e]     <= '0;
        die_q[e]        <= '0;
        superblock_q[e] <= '0;
        planes_q[e]     <= '0;
        have_q[e]       <= '0;
        passed_q[e]     <= '0;
        for (int unsigned plane = 0; plane < Planes; plane++) begin
          scrub_end_q[e][plane] <= '0;
          for (int unsigned index = 0; index < SummaryHandles; index++) begin
            handles_q[e][plane][index] <= '0;
          end
        end
      end
    end else begin
      // New fail
      if (take_fail) begin
        if (match_found) begin
          planes_q[match_entry] <= planes_q[match_entry] | fail_planes_i;
          if (fail_above_first) begin
            passed_q[match_entry] <= passed_q[match_entry] | fail_planes_i;
          end
        end else begin
          passed_q[free_entry]     <= fail_above_first ? fail_planes_i : '0;
          valid_q[free_entry]      <= 1'b1;
          send_q[free_entry]       <= 1'b0;
          held_q[free_entry]       <= 1'b0;
          stream_q[free_entry]     <= fail_stream_i;
          die_q[free_entry]        <= fail_die_i;
          superblock_q[free_entry] <= fail_superblock_i;
          planes_q[free_entry]     <= fail_planes_i;
          have_q[free_entry]       <= '0;
        end
      end

      // Summary handles
      for (int unsigned e = 0; e < BlockSlots; e++) begin
        plane_mask_t stage_here;
        plane_mask_t clear_here;
        stage_here = (fail_q.entry == entry_t'(e)) ? stage_load : '0;
        clear_here = (clear_item.entry == entry_t'(e)) ? clear_load : '0;
        for (int unsigned plane = 0; plane < Planes; plane++) begin
          if (stage_here[plane]) begin
            handles_q[e][plane]   <= stage_handles[plane];
            scrub_end_q[e][plane] <= page_t'(SummaryPage);
          end
          if (clear_here[plane]) begin
            handles_q[e][plane]   <= clear_handles_i[plane];
            scrub_end_q[e][plane] <= clear_extent_i;
          end
        end
        if ((stage_here | clear_here) != '0) begin
          have_q[e] <= have_q[e] | stage_here | clear_here;
        end
      end

      // Closes held
      if (close_hold) begin
        held_q <= held_q | close_match;
      end

      // Retire, then the held close if this was the superblock's last block
      if (retire_fire) begin
        if (retire_held && retire_last) begin
          send_q[block] <= 1'b1;
        end else begin
          valid_q[block] <= 1'b0;
        end
      end
      if (send_pick && closed_ready_i) begin
        valid_q[send_pick_entry] <= 1'b0;
        send_q[send_pick_entry]  <= 1'b0;
      end
    end
  end

  // A fail offered and not yet taken counts as in hand, as does a retired
  // block whose held close is still to be sent
  assign idle_o = (valid_q == '0) && !fail_valid_i;

  // Log
  aqf_errhdl_log #(
      .LogDepth(LogDepth)
  ) u_log (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .fail_push_i(take_fail),
      .fail_room_o(log_fail_room),
      .fail_record_i(
      '{
          kind: ErrProgramFail,
          die: fail_die_i,
          planes: fail_planes_i,
          block: fail_superblock_i,
          page: fail_page_i,
          lpn: UnknownLpn
      }
      ),
      .lost_summary_push_i(lost_summary && lost_summary_room),
      .lost_summary_room_o(lost_summary_room),
      .lost_summary_record_i(
      '{
          kind: ErrSummaryLost,
          die: die_q[block],
          planes: planes_q[block] & ~have_q[block],
          block: superblock_q[block],
          page: page_t'(SummaryPage),
          lpn: UnknownLpn
      }
      ),
      .erase_fail_valid_i(erase_fail_valid_i),
      .erase_fail_i(erase_fail_i),
      .lost_valid_i(lost_valid_i),
      .lost_pua_i(lost_pua_i),
      .lost_lpn_i(lost_lpn_i),
      .host_error_valid_i(host_error_valid_i),
      .host_error_lpn_i(host_error_lpn_i),
      .host_error_place_i(host_error_place_i),
      .map_err_valid_i(map_err_valid_i),
      .map_err_ready_o(map_err_ready_o),
      .map_err_i(map_err_i),
      .log_valid_o(log_valid_o),
      .log_ready_i(log_ready_i),
      .log_o(log_o),
      .log_overflow_o(log_overflow_o)
  );

  `AQF_ASSERT_HANDSHAKE(errhdl_clear, clear_valid_o, clear_ready_i, {
                        clear_stream_o, clear_superblock_o, clear_die_o, clear_planes_o}, clk_i,
                        rst_ni)
  `AQF_ASSERT_HANDSHAKE(errhdl_reissue, reissue_valid_o, reissue_ready_i, {
                        reissue_stream_o, reissue_die_o, reissue_slot_o}, clk_i, rst_ni)
  `AQF_ASSERT_HANDSHAKE(errhdl_take, take_valid_o, take_ready_i, {
                        take_stream_o, take_die_o, take_superblock_o, take_planes_o}, clk_i, rst_ni)
  `AQF_ASSERT_HANDSHAKE(errhdl_scrub, scrub_valid_o, scrub_ready_i, {
                        scrub_superblock_o, scrub_die_o, scrub_planes_o}, clk_i, rst_ni)
  `AQF_ASSERT_HANDSHAKE(errhdl_retire, retire_valid_o, retire_ready_i, retire_o, clk_i, rst_ni)
  `AQF_ASSERT_HANDSHAKE(errhdl_closed, closed_valid_o, closed_ready_i, closed_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(errhdl_valids_known, {clear_valid_o, reissue_valid_o, take_valid_o,
                                          scrub_valid_o, retire_valid_o, closed_valid_o,
                                          fail_ready_o}, clk_i, rst_ni)
  `AQF_ASSERT(errhdl_swap_underflow, map_rsp_valid_i |-> (swaps_q != '0), clk_i, rst_ni)
  `AQF_ASSERT(errhdl_swap_overflow, swap_issue |-> (swaps_q != '1), clk_i, rst_ni)
  `AQF_ASSERT(errhdl_fail_has_planes, (fail_valid_i && fail_ready_o) |-> (fail_planes_i != '0),
              clk_i, rst_ni)
  `AQF_ASSERT(errhdl_fail_entry_valid, (fail_state_q != FailIdle) |-> valid_q[fail_q.entry], clk_i,
              rst_ni)
  `AQF_ASSERT(errhdl_clear_entry_valid, clear_valid_o |-> valid_q[clear_item.entry], clk_i, rst_ni)
  `AQF_ASSERT(errhdl_fail_queue_room, fail_valid_i |-> queue_room, clk_i, rst_ni)
  `AQF_ASSERT(errhdl_load_one_source,
              !((clear_item.entry == fail_q.entry) && ((clear_load & stage_load) != '0)), clk_i,
              rst_ni)
  `AQF_ASSERT(errhdl_idle_no_scrub, idle_o |-> !scrub_valid_o && (block_state_q == BlockIdle) &&
              (fail_state_q == FailIdle) && (queued_q == '0), clk_i, rst_ni)
  `AQF_ASSERT(errhdl_block_entry_valid, (block_state_q != BlockIdle) |-> valid_q[block], clk_i,
              rst_ni)
  `AQF_ASSERT(errhdl_retire_scrubbed, retire_fire |-> ((passed_q[block] & ~have_q[block]) == '0),
              clk_i, rst_ni)
  `AQF_ASSERT(errhdl_retire_no_fail, retire_fire |-> (pending_q[block] == '0), clk_i, rst_ni)
  `AQF_ASSERT(errhdl_queue_order, uncleared_q <= queued_q, clk_i, rst_ni)
  for (genvar e = 0; e < BlockSlots; e++) begin : g_entry_checks
    `AQF_ASSERT(errhdl_have_in_planes, (have_q[e] & ~planes_q[e]) == '0, clk_i, rst_ni)
  end

endmodule
