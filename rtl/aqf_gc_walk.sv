// GC summary walker. It holds the summary units of up to Ring blocks at once
// in owned handles, fetched with the die index fastest so that they lie on
// different dies, and hands out their entries round-robin, one entry per
// block in turn. Each entry costs one 32-byte word read, of which one lane is
// kept. When a summary read is uncorrectable we hand out every unit position
// of its range as a spare entry instead, whose LPN comes from the unit's own
// spare after the relocation read. A scrub walks only the entries below the
// lowest failed word line of each plane, because the allocator writes an
// entry only when it places the unit and the rest of the handle is stale.

`include "aqf_assert.svh"

module aqf_gc_walk
  import aqf_pkg::*;
  import aqf_gc_pkg::*;
#(
    parameter logic        ReadTag = WalkTagVictim,
    parameter int unsigned Ring    = SummaryRing
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic        start_i,
    input  logic        scrub_i,
    input  handle_t     scrub_handles_i[Planes][SummaryHandles],
    // First page of the lowest failed word line of each plane
    input  page_t       scrub_pages_i  [Planes],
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
  localparam int unsigned RingIndexWidth = index_width(Ring);
  localparam int unsigned EntryCountWidth = EntryIndexWidth + 1;
  localparam int unsigned ItemDepth = 16;

  typedef logic [HandleIndexWidth-1:0] handle_index_t;
  typedef logic [RingIndexWidth-1:0] ring_index_t;
  typedef logic [Ring-1:0] ring_mask_t;
  typedef logic [EntryCountWidth-1:0] entry_count_t;
  typedef logic [LaneWidth-1:0] lane_t;

  typedef enum logic [1:0] {
    RingEmpty,
    RingReading,
    RingReady,
    RingBad
  } ring_state_e;

  // One entry on its way out, with or without a word read
  typedef struct packed {
    logic         read;
    block_index_t block;
    entry_count_t position;
  } item_t;

  // Entry range of one summary unit
  function automatic entry_count_t range_start(handle_index_t index);
    return entry_count_t'(longint'(index) * EntriesPerHandle);
  endfunction

  function automatic entry_count_t range_end(handle_index_t index);
    longint unsigned last;
    last = (longint'(index) + 1) * EntriesPerHandle;
    return entry_count_t'((last > longint'(SummaryEntries)) ? longint'(SummaryEntries) : last);
  endfunction

  // Lowest set bit
  function automatic ring_index_t lowest(ring_mask_t mask);
    ring_index_t index;
    index = '0;
    for (int bit_index = Ring - 1; bit_index >= 0; bit_index--) begin
      if (mask[bit_index]) begin
        index = ring_index_t'(bit_index);
      end
    end
    return index;
  endfunction

  // Round-robin pick, the lowest set bit at or above from, else the lowest
  function automatic ring_index_t rotate_pick(ring_mask_t mask, ring_index_t from);
    ring_mask_t upper;
    for (int bit_index = 0; bit_index < Ring; bit_index++) begin
      upper[bit_index] = mask[bit_index] && (ring_index_t'(bit_index) >= from);
    end
    return (upper != '0) ? lowest(upper) : lowest(mask);
  endfunction

  // Fetch walk, die fastest, then plane, then summary unit
  logic          fetch_active_q;
  die_t          fetch_die_q;
  plane_t        fetch_plane_q;
  handle_index_t fetch_unit_q;
  block_index_t  fetch_block;
  block_mask_t   retired_order;
  block_mask_t   retired_q;
  logic          block_good;
  logic          die_last;
  logic          plane_last;
  logic          unit_last;
  logic          fetch_issue;
  logic          fetch_skip;
  logic          fetch_buffered;
  logic          scrub_q;
  superblock_t   victim_sb_q;
  handle_t       scrub_handles_q[Planes] [SummaryHandles];
  entry_count_t  entry_limit_q  [Planes];
  entry_count_t  fetch_end;

  // Summary units held
  ring_state_e   ring_state_q   [  Ring];
  handle_t       ring_handle_q  [  Ring];
  block_index_t  ring_block_q   [  Ring];
  entry_count_t  ring_position_q[  Ring];
  ring_mask_t    ring_open_q;
  ring_mask_t    ring_free;
  ring_mask_t    ring_walk;
  ring_mask_t    ring_spent;
  logic          ring_full;
  entry_count_t  ring_end_q     [  Ring];
  ring_index_t   fetch_index;
  logic          fetch_hold_q;
  ring_index_t   fetch_target_q;
  ring_index_t   cpl_index;

  always_comb begin
    for (int index = 0; index < Ring; index++) begin
      ring_free[index]  = ring_state_q[index] == RingEmpty;
      ring_walk[index]  = (ring_state_q[index] inside {RingReady, RingBad}) && ring_open_q[index];
      ring_spent[index] = (ring_state_q[index] inside {RingReady, RingBad}) && !ring_open_q[index];
    end
  end

  // Retired blocks are kept in walk order and turned by one at every step,
  // so the block being fetched is always bit 0. Indexing the mask by block
  // would put a mux over every block of the superblock on this path.
  for (genvar plane = 0; plane < Planes; plane++) begin : g_retired_plane
    for (genvar die = 0; die < Dies; die++) begin : g_retired_die
      assign retired_order[plane*Dies+die] = retired_i[{die_t'(die), plane_t'(plane)}];
    end
  end

  assign fetch_block = {fetch_die_q, fetch_plane_q};
  assign block_good = !retired_q[0];
  assign die_last = (fetch_die_q == die_t'(Dies - 1));
  assign plane_last = (fetch_plane_q == plane_t'(Planes - 1));
  assign unit_last = (fetch_unit_q == handle_index_t'(SummaryHandles - 1));
  assign ring_full = (ring_free == '0);
  // A summary read that waits keeps its target, because a release can free
  // a lower entry meanwhile
  assign fetch_index = fetch_hold_q ? fetch_target_q : lowest(ring_free);
  // A scrub's summary is still in the allocator's handles, so its units enter
  // the ring ready without a read
  assign fetch_buffered = fetch_active_q && block_good && !ring_full && scrub_q;
  assign fetch_issue = (sum_req_valid_o && sum_req_ready_i) || fetch_buffered;
  assign fetch_skip = fetch_active_q && !block_good;
  assign cpl_index = ring_index_t'(sum_cpl_i.ctx);

  // Walk end of the unit being fetched
  always_comb begin
    fetch_end = range_end(fetch_unit_q);
    if (entry_limit_q[fetch_plane_q] < fetch_end) begin
      fetch_end = entry_limit_q[fetch_plane_q];
    end
  end

  assign sum_req_valid_o = fetch_active_q && block_good && !ring_full && !scrub_q;
  assign sum_req_o = '{
          cls: ClassGcRead,
          die: fetch_die_q,
          planes: plane_mask_t'(1) << fetch_plane_q,
          block: victim_sb_q,
          page: page_t'(SummaryPage),
          unit: unit_t'(fetch_unit_q),
          count: count_t'(1),
          to_host: 1'b0,
          handle: '0,
          ctx: die_ctx_t'({DieKindSummary, RelocationSlotWidth'(fetch_index)})
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_hold_q   <= 1'b0;
      fetch_target_q <= '0;
    end else begin
      fetch_hold_q   <= sum_req_valid_o && !sum_req_ready_i;
      fetch_target_q <= fetch_index;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_active_q <= 1'b0;
      fetch_die_q    <= '0;
      fetch_plane_q  <= '0;
      fetch_unit_q   <= '0;
      retired_q      <= '0;
      scrub_q        <= 1'b0;
      victim_sb_q    <= '0;
      for (int unsigned plane = 0; plane < Planes; plane++) begin
        entry_limit_q[plane] <= '0;
        for (int unsigned index = 0; index < SummaryHandles; index++) begin
          scrub_handles_q[plane][index] <= '0;
        end
      end
    end else if (start_i) begin
      for (int unsigned plane = 0; plane < Planes; plane++) begin
        entry_limit_q[plane] <= scrub_i ?
            entry_count_t'({scrub_pages_i[plane], UnitWidth'(0)}) : entry_count_t'(SummaryEntries);
      end
      fetch_active_q  <= 1'b1;
      fetch_die_q     <= '0;
      fetch_plane_q   <= '0;
      fetch_unit_q    <= '0;
      retired_q       <= retired_order;
      scrub_q         <= scrub_i;
      victim_sb_q     <= victim_sb_i;
      scrub_handles_q <= scrub_handles_i;
    end else if (fetch_skip || fetch_issue) begin
      retired_q   <= {retired_q[0], retired_q[BlocksPerSuperblock-1:1]};
      fetch_die_q <= fetch_die_q + 1'b1;
      if (die_last) begin
        fetch_die_q   <= '0;
        fetch_plane_q <= fetch_plane_q + 1'b1;
        if (plane_last) begin
          fetch_plane_q <= '0;
          fetch_unit_q  <= fetch_unit_q + 1'b1;
          if (unit_last) begin
            fetch_active_q <= 1'b0;
          end
        end
      end
    end
  end

  // Pick stage: a spent unit's release first, otherwise the next entry in
  // turn. Every item takes its place in the item queue here, so the word
  // data always has room when it comes back.
  logic         cmd_valid_q;
  buf_cmd_t     cmd_q;
  logic         cmd_free;
  logic         item_ready;
  logic         release_pick;
  logic         walk_pick;
  ring_index_t  release_index;
  ring_index_t  walk_index;
  ring_index_t  cmd_index;
  ring_index_t  turn_q;
  entry_count_t walk_position;
  entry_count_t next_position;
  logic         walk_read;
  item_t        walk_item;

  assign cmd_free = !cmd_valid_q || buf_cmd_ready_i;
  assign release_index = lowest(ring_spent);
  assign walk_index = rotate_pick(ring_walk, turn_q);
  assign cmd_index = release_pick ? release_index : walk_index;
  assign release_pick = cmd_free && (ring_spent != '0);
  assign walk_pick = cmd_free && !release_pick && (ring_walk != '0) && item_ready;
  assign walk_position = ring_position_q[walk_index];
  assign next_position = walk_position + 1'b1;
  assign walk_read = ring_state_q[walk_index] == RingReady;
  assign walk_item = '{
          read: walk_read,
          block: ring_block_q[walk_index],
          position: walk_position
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q <= 1'b0;
      turn_q      <= '0;
    end else if (cmd_free) begin
      cmd_valid_q <= release_pick || (walk_pick && walk_read);
      if (walk_pick) begin
        turn_q <= ring_index_t'(walk_index + 1'b1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_free) begin
      cmd_q        <= '0;
      cmd_q.op     <= release_pick ? BufRelease : BufRead;
      cmd_q.handle <= ring_handle_q[cmd_index];
      cmd_q.word   <= BufWordWidth'(walk_position >> LaneWidth);
      cmd_q.ctx    <= BufCtxWidth'({BufOwnerGc, (BufCtxWidth - 2)'(ReadTag)});
    end
  end

  assign buf_cmd_valid_o = cmd_valid_q;
  assign buf_cmd_o       = cmd_q;

  // Summary unit state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_open_q <= '0;
      for (int index = 0; index < Ring; index++) begin
        ring_state_q[index]    <= RingEmpty;
        ring_position_q[index] <= '0;
      end
    end else begin
      if (fetch_issue) begin
        ring_state_q[fetch_index]    <= fetch_buffered ? RingReady : RingReading;
        ring_position_q[fetch_index] <= range_start(fetch_unit_q);
        // A scrub unit wholly past the limit is only released
        ring_open_q[fetch_index]     <= range_start(fetch_unit_q) < fetch_end;
      end
      if (sum_cpl_valid_i) begin
        ring_state_q[cpl_index] <= (sum_cpl_i.status == FlashPass) ? RingReady : RingBad;
      end
      if (release_pick) begin
        ring_state_q[release_index] <= RingEmpty;
      end
      if (walk_pick) begin
        ring_position_q[walk_index] <= next_position;
        ring_open_q[walk_index]     <= next_position != ring_end_q[walk_index];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch_issue) begin
      ring_handle_q[fetch_index] <= fetch_buffered ?
          scrub_handles_q[fetch_plane_q][fetch_unit_q] : sum_handle_i;
      ring_block_q[fetch_index] <= fetch_block;
      ring_end_q[fetch_index] <= fetch_end;
    end
  end

  // Items in pick order, the lane of every word read, and the entries read
  logic       item_valid;
  logic       item_pop;
  item_t      item;
  logic       lane_valid;
  lane_t      lane;
  logic       lane_push_ready;
  logic       data_valid;
  logic       data_pop;
  map_entry_t data;
  logic       data_push_ready;
  map_entry_t rsp_entry;

  assign rsp_entry = buf_rsp_data_i[lane*MapEntryWidth+:MapEntryWidth];

  aqf_fifo #(
      .T    (item_t),
      .Depth(ItemDepth)
  ) u_items (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (walk_pick),
      .in_ready_o (item_ready),
      .in_data_i  (walk_item),
      .out_valid_o(item_valid),
      .out_ready_i(item_pop),
      .out_data_o (item),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  aqf_fifo #(
      .T    (lane_t),
      .Depth(ItemDepth)
  ) u_lanes (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (walk_pick && walk_read),
      .in_ready_o (lane_push_ready),
      .in_data_i  (lane_t'(walk_position)),
      .out_valid_o(lane_valid),
      .out_ready_i(buf_rsp_valid_i),
      .out_data_o (lane),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  aqf_fifo #(
      .T    (map_entry_t),
      .Depth(ItemDepth)
  ) u_data (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (buf_rsp_valid_i),
      .in_ready_o (data_push_ready),
      .in_data_i  (rsp_entry),
      .out_valid_o(data_valid),
      .out_ready_i(data_pop),
      .out_data_o (data),
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Entries out, pads dropped
  logic item_pad;

  assign item_pad = item.read && (data == map_entry_t'(PadLpn));

  always_comb begin
    entry_valid_o = 1'b0;
    item_pop      = 1'b0;
    if (item_valid && (!item.read || data_valid)) begin
      entry_valid_o = !item_pad;
      item_pop      = item_pad || entry_ready_i;
    end
  end

  assign data_pop = item_pop && item.read;

  assign entry_o = '{
          map: item.read && data[HostLpnWidth-1],
          scrub: scrub_q,
          superblock: victim_sb_q,
          spare: !item.read,
          offset:
          offset_t
          '(
          {item.position[EntryIndexWidth-1:UnitWidth], item.block, item.position[UnitWidth-1:0]}
          ),
          lpn: item.read ? lpn_t'(data) : lpn_t'(0)
      };

  assign done_o = !fetch_active_q && (ring_free == '1) && !item_valid && !cmd_valid_q;

  `AQF_ASSERT(gc_walk_lane_room, (walk_pick && walk_read) |-> lane_push_ready, clk_i, rst_ni)
  `AQF_ASSERT(gc_walk_data_room, buf_rsp_valid_i |-> data_push_ready, clk_i, rst_ni)
  `AQF_ASSERT(gc_walk_data_expected, buf_rsp_valid_i |-> lane_valid, clk_i, rst_ni)
  `AQF_ASSERT(gc_walk_data_owner, data_valid |-> item_valid, clk_i, rst_ni)
  `AQF_ASSERT(gc_walk_cpl_expected, sum_cpl_valid_i |-> (ring_state_q[cpl_index] == RingReading),
              clk_i, rst_ni)
  `AQF_ASSERT(gc_walk_fetch_free, fetch_issue |-> ring_free[fetch_index], clk_i, rst_ni)
  `AQF_ASSERT(gc_walk_start_idle, start_i |-> done_o, clk_i, rst_ni)
  `AQF_ASSERT(gc_walk_within_end, walk_pick |-> (walk_position < ring_end_q[walk_index]), clk_i,
              rst_ni)
  `AQF_ASSERT_HANDSHAKE(gc_walk_sum_req, sum_req_valid_o, sum_req_ready_i, sum_req_o, clk_i, rst_ni)
  `AQF_ASSERT_HANDSHAKE(gc_walk_buf_cmd, buf_cmd_valid_o, buf_cmd_ready_i, buf_cmd_o, clk_i, rst_ni)
  `AQF_ASSERT_HANDSHAKE(gc_walk_entry, entry_valid_o, entry_ready_i, entry_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(gc_walk_valids_known, {sum_req_valid_o, buf_cmd_valid_o, entry_valid_o, done_o
                    }, clk_i, rst_ni)
  `AQF_ASSERT_INIT(gc_walk_ring_context, Ring <= (1 << RelocationSlotWidth))

endmodule
