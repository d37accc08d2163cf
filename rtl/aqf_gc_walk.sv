// GC summary walker. It reads the summary units of every good block of the
// victim into owned handles, up to four ahead of the walk, then reads each
// unit back 32 bytes at a time and hands out its entries in order, skipping
// pads. When a summary read is uncorrectable we hand out every unit position
// of its range as a spare entry instead, whose LPN comes from the unit's own
// spare after the relocation read.

`include "aqf_assert.svh"

module aqf_gc_walk
  import aqf_pkg::*;
  import aqf_gc_pkg::*;
#(
    parameter logic ReadTag = WalkTagVictim
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic        start_i,
    input  logic        scrub_i,
    input  handle_t     scrub_handles_i[Planes][SummaryHandles],
    input  superblock_t victim_sb_i,
    input  block_mask_t retired_i,
    output logic        done_o,

    // Summary reads, the handle is added by the caller
    output logic     sum_req_valid_o,
    input  logic     sum_req_ready_i,
    output die_req_t sum_req_o,
    input  handle_t  sum_handle_i,
    input  logic     sum_cpl_valid_i,
    // Only the context and status of a summary read are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  die_cpl_t sum_cpl_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Summary word reads and handle releases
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

  localparam int unsigned HandleIndexWidth = index_width(SummaryHandles);
  localparam int unsigned LanesPerWord = BufDataWidth / MapEntryWidth;
  localparam int unsigned LaneWidth = $clog2(LanesPerWord);
  localparam int unsigned WordDepth = 4;
  localparam int unsigned WordCountWidth = $clog2(WordDepth + 1);
  localparam int unsigned RingCountWidth = $clog2(SummaryRing + 1);
  localparam int unsigned EntryCountWidth = EntryIndexWidth + 1;

  typedef logic [HandleIndexWidth-1:0] handle_index_t;
  typedef logic [SummaryRingWidth-1:0] ring_index_t;
  typedef logic [EntryCountWidth-1:0] entry_count_t;
  typedef logic [BufDataWidth-1:0] word_t;

  typedef enum logic [1:0] {
    RingEmpty,
    RingReading,
    RingReady,
    RingBad
  } ring_state_e;

  // Entry range of one summary unit
  function automatic entry_count_t range_start(handle_index_t index);
    return entry_count_t'(longint'(index) * EntriesPerHandle);
  endfunction

  function automatic entry_count_t range_end(handle_index_t index);
    longint unsigned last;
    last = (longint'(index) + 1) * EntriesPerHandle;
    return entry_count_t'((last > longint'(SummaryEntries)) ? longint'(SummaryEntries) : last);
  endfunction

  // Fetch walk over blocks and summary units
  logic                               fetch_active_q;
  block_index_t                       block_q;
  handle_index_t                      unit_q;
  block_mask_t                        retired_q;
  logic                               block_good;
  logic                               block_last;
  logic                               unit_last;
  logic                               fetch_issue;
  logic                               fetch_skip;
  logic                               fetch_buffered;
  logic                               scrub_q;
  superblock_t                        victim_sb_q;
  handle_t                            scrub_handles_q[     Planes] [SummaryHandles];

  // Ring of summary units
  ring_state_e                        ring_state_q   [SummaryRing];
  handle_t                            ring_handle_q  [SummaryRing];
  block_index_t                       ring_block_q   [SummaryRing];
  handle_index_t                      ring_unit_q    [SummaryRing];
  ring_index_t                        head_q;
  ring_index_t                        tail_q;
  logic          [RingCountWidth-1:0] ring_count_q;
  logic                               ring_full;
  logic                               ring_pop;
  ring_index_t                        cpl_index;

  assign block_good = !retired_q[block_q];
  assign block_last = (block_q == block_index_t'(BlocksPerSuperblock - 1));
  assign unit_last = (unit_q == handle_index_t'(SummaryHandles - 1));
  assign ring_full = (ring_count_q == RingCountWidth'(SummaryRing));
  // A scrub's summary is still in the allocator's handles, so its units enter
  // the ring ready without a read
  assign fetch_buffered = fetch_active_q && block_good && !ring_full && scrub_q;
  assign fetch_issue = (sum_req_valid_o && sum_req_ready_i) || fetch_buffered;
  assign fetch_skip = fetch_active_q && !block_good;
  assign cpl_index = ring_index_t'(sum_cpl_i.ctx);

  assign sum_req_valid_o = fetch_active_q && block_good && !ring_full && !scrub_q;
  assign sum_req_o = '{
          cls: ClassGcRead,
          die: die_t'(block_q >> PlaneWidth),
          planes: plane_mask_t'(1) << plane_t'(block_q),
          block: victim_sb_q,
          page: page_t'(SummaryPage),
          unit: unit_t'(unit_q),
          count: count_t'(1),
          to_host: 1'b0,
          handle: '0,
          ctx: die_ctx_t'({DieKindSummary, RelocationSlotWidth'(tail_q)})
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_active_q <= 1'b0;
      block_q        <= '0;
      unit_q         <= '0;
      retired_q      <= '0;
      scrub_q        <= 1'b0;
      victim_sb_q    <= '0;
      for (int unsigned plane = 0; plane < Planes; plane++) begin
        for (int unsigned index = 0; index < SummaryHandles; index++) begin
          scrub_handles_q[plane][index] <= '0;
        end
      end
    end else if (start_i) begin
      fetch_active_q  <= 1'b1;
      block_q         <= '0;
      unit_q          <= '0;
      retired_q       <= retired_i;
      scrub_q         <= scrub_i;
      victim_sb_q     <= victim_sb_i;
      scrub_handles_q <= scrub_handles_i;
    end else if (fetch_skip || (fetch_issue && unit_last)) begin
      unit_q  <= '0;
      block_q <= block_q + 1'b1;
      if (block_last) begin
        fetch_active_q <= 1'b0;
      end
    end else if (fetch_issue) begin
      unit_q <= unit_q + 1'b1;
    end
  end

  // Head of the ring
  ring_state_e                      head_state;
  handle_index_t                    head_unit;
  block_index_t                     head_block;
  entry_count_t                     head_end;
  logic                             head_started_q;
  logic                             head_released_q;
  entry_count_t                     issue_q;
  entry_count_t                     walk_q;
  logic          [BufWordWidth-1:0] word_q;
  logic                             head_ready;
  logic                             head_bad;
  logic                             head_done;

  assign head_state = ring_state_q[head_q];
  assign head_unit  = ring_unit_q[head_q];
  assign head_block = ring_block_q[head_q];
  assign head_end   = range_end(head_unit);
  assign head_ready = head_started_q && (head_state == RingReady);
  assign head_bad   = head_started_q && (head_state == RingBad);
  assign head_done  = (head_ready || head_bad) && head_released_q && (walk_q == head_end);
  assign ring_pop   = head_done;

  // Word reads, with room for their data reserved at issue because the
  // buffer response path cannot be held
  logic                       read_issue;
  logic                       release_issue;
  logic                       release_wanted;
  logic  [WordCountWidth-1:0] words_out_q;
  logic  [WordCountWidth-1:0] words_held;
  logic                       word_space;
  logic                       word_valid;
  logic                       word_pop;
  word_t                      word;
  logic                       word_push_ready;

  assign word_space = (words_out_q + words_held) < WordCountWidth'(WordDepth);
  assign release_wanted = (head_ready && (issue_q == head_end) && !head_released_q) ||
                          (head_bad && !head_released_q);
  assign buf_cmd_valid_o = (head_ready && (issue_q != head_end) && word_space) || release_wanted;
  assign read_issue = buf_cmd_valid_o && buf_cmd_ready_i && !release_wanted;
  assign release_issue = buf_cmd_valid_o && buf_cmd_ready_i && release_wanted;

  always_comb begin
    buf_cmd_o        = '0;
    buf_cmd_o.op     = release_wanted ? BufRelease : BufRead;
    buf_cmd_o.handle = ring_handle_q[head_q];
    buf_cmd_o.word   = word_q;
    buf_cmd_o.ctx    = BufCtxWidth'({BufOwnerGc, (BufCtxWidth - 2)'(ReadTag)});
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      words_out_q <= '0;
    end else begin
      words_out_q <= words_out_q + WordCountWidth'(read_issue) - WordCountWidth'(buf_rsp_valid_i);
    end
  end

  aqf_fifo #(
      .T    (word_t),
      .Depth(WordDepth)
  ) u_words (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (buf_rsp_valid_i),
      .in_ready_o (word_push_ready),
      .in_data_i  (buf_rsp_data_i),
      .out_valid_o(word_valid),
      .out_ready_i(word_pop),
      .out_data_o (word),
      .count_o    (words_held)
  );

  // Entry walk, one lane a cycle
  logic       [LaneWidth-1:0] lane;
  map_entry_t                 lane_entry;
  logic                       lane_pad;
  logic                       walk_open;
  logic                       walk_step;

  assign lane       = walk_q[LaneWidth-1:0];
  assign lane_entry = word[lane*MapEntryWidth+:MapEntryWidth];
  assign lane_pad   = (lane_entry == map_entry_t'(PadLpn));
  assign walk_open  = walk_q != head_end;

  always_comb begin
    entry_valid_o = 1'b0;
    walk_step     = 1'b0;
    word_pop      = 1'b0;
    if (head_ready && walk_open && word_valid) begin
      entry_valid_o = !lane_pad;
      walk_step = lane_pad || entry_ready_i;
      word_pop      = walk_step &&
                      ((lane == LaneWidth'(LanesPerWord - 1)) || (walk_q + 1'b1 == head_end));
    end else if (head_bad && walk_open) begin
      entry_valid_o = 1'b1;
      walk_step     = entry_ready_i;
    end
  end

  assign entry_o = '{
          scrub: scrub_q,
          superblock: victim_sb_q,
          spare: head_bad,
          offset:
          offset_t
          '(
          {walk_q[EntryIndexWidth-1:UnitWidth], head_block, walk_q[UnitWidth-1:0]}
          ),
          lpn: head_bad ? lpn_t'(0) : lpn_t'(lane_entry)
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_started_q  <= 1'b0;
      head_released_q <= 1'b0;
      issue_q         <= '0;
      walk_q          <= '0;
      word_q          <= '0;
    end else if (start_i || ring_pop) begin
      head_started_q  <= 1'b0;
      head_released_q <= 1'b0;
    end else if (!head_started_q) begin
      if ((head_state == RingReady) || (head_state == RingBad)) begin
        head_started_q <= 1'b1;
        issue_q        <= range_start(head_unit);
        walk_q         <= range_start(head_unit);
        word_q         <= '0;
      end
    end else begin
      if (read_issue) begin
        issue_q <= ((issue_q + entry_count_t'(LanesPerWord)) > head_end) ?
            head_end : issue_q + entry_count_t'(LanesPerWord);
        word_q <= word_q + 1'b1;
      end
      if (release_issue) begin
        head_released_q <= 1'b1;
      end
      if (walk_step) begin
        walk_q <= walk_q + 1'b1;
      end
    end
  end

  // Ring state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q       <= '0;
      tail_q       <= '0;
      ring_count_q <= '0;
      for (int index = 0; index < SummaryRing; index++) begin
        ring_state_q[index] <= RingEmpty;
      end
    end else begin
      if (fetch_issue) begin
        ring_state_q[tail_q] <= fetch_buffered ? RingReady : RingReading;
        tail_q <= tail_q + 1'b1;
      end
      if (sum_cpl_valid_i) begin
        ring_state_q[cpl_index] <= (sum_cpl_i.status == FlashPass) ? RingReady : RingBad;
      end
      if (ring_pop) begin
        ring_state_q[head_q] <= RingEmpty;
        head_q <= head_q + 1'b1;
      end
      ring_count_q <= ring_count_q + RingCountWidth'(fetch_issue) - RingCountWidth'(ring_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch_issue) begin
      ring_handle_q[tail_q] <= fetch_buffered ?
          scrub_handles_q[plane_t'(block_q)][unit_q] : sum_handle_i;
      ring_block_q[tail_q] <= block_q;
      ring_unit_q[tail_q] <= unit_q;
    end
  end

  assign done_o = !fetch_active_q && (ring_count_q == '0);

  `AQF_ASSERT(gc_walk_word_room, buf_rsp_valid_i |-> word_push_ready, clk_i, rst_ni)
  `AQF_ASSERT(gc_walk_word_expected, buf_rsp_valid_i |-> (words_out_q != '0), clk_i, rst_ni)
  `AQF_ASSERT(gc_walk_cpl_expected, sum_cpl_valid_i |-> (ring_state_q[cpl_index] == RingReading),
              clk_i, rst_ni)
  `AQF_ASSERT(gc_walk_start_idle, start_i |-> done_o, clk_i, rst_ni)
  `AQF_ASSERT(gc_walk_word_owner, word_valid |-> head_ready, clk_i, rst_ni)
  `AQF_ASSERT_HANDSHAKE(gc_walk_sum_req, sum_req_valid_o, sum_req_ready_i, sum_req_o, clk_i, rst_ni)
  `AQF_ASSERT_HANDSHAKE(gc_walk_buf_cmd, buf_cmd_valid_o, buf_cmd_ready_i, buf_cmd_o, clk_i, rst_ni)
  `AQF_ASSERT_HANDSHAKE(gc_walk_entry, entry_valid_o, entry_ready_i, entry_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(gc_walk_valids_known, {sum_req_valid_o, buf_cmd_valid_o, entry_valid_o, done_o
                    }, clk_i, rst_ni)
  `AQF_ASSERT_INIT(gc_walk_ring_width, SummaryRing == (1 << SummaryRingWidth))

endmodule
