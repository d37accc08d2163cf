// Slot table of the pending programs. It holds the name map from each
// program's die-scheduler name to its pool slot, the slot headers and the
// takeover marks, and picks a free pool slot per channel one cycle ahead.
// The checks for starting a program and the held-slot query of a block are
// answered here from the same flops.

`include "aqf_assert.svh"

module aqf_alloc_slots
  import aqf_pkg::*;
  import aqf_alloc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Slot check for the die under each stream cursor
    input  die_t                         cursor_die_i[Streams],
    input  logic          [Channels-1:0] store_room_i,
    input  logic                         ring_room_i,
    output logic                         start_ok_o  [Streams],
    output pending_slot_t                start_slot_o[Streams],
    output logic                         room_o      [Streams],

    // Slot allocation at the first unit of a program
    input  logic          alloc_valid_i,
    input  stream_t       alloc_stream_i,
    input  die_t          alloc_die_i,
    input  pending_slot_t alloc_slot_i,
    input  superblock_t   alloc_superblock_i,
    input  page_t         alloc_page_i,
    input  logic          alloc_summary_i,
    input  plane_mask_t   alloc_planes_i,
    input  logic          alloc_gen_i,
    input  logic          alloc_epoch_i,
    input  ring_index_t   ring_tail_i,
    output count_t        alloc_count_o,

    // Carry counts of the units written
    input logic          unit_wr_valid_i,
    input die_t          unit_wr_die_i,
    // Only the stream selects the slot, and a carry's source is not counted
    /* verilator lint_off UNUSEDSIGNAL */
    input pending_addr_t unit_wr_addr_i,
    input carry_t        unit_wr_carry_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic    issue_valid_i,
    input stream_t issue_stream_i,
    input die_t    issue_die_i,

    // Completions and slot finish
    input logic          cpl_fire_i,
    input logic          cpl_ok_i,
    input stream_t       cpl_stream_i,
    input die_t          cpl_die_i,
    input pending_slot_t cpl_slot_i,
    input pool_slot_t    cpl_pool_i,
    input plane_mask_t   cpl_fail_i,
    input logic          fin_valid_i,
    input channel_t      fin_channel_i,
    input pool_slot_t    fin_pool_i,

    // Takeover marks
    input channel_t                       take_channel_i,
    input logic                           mark_i,
    input logic        [PendingSlots-1:0] mark_slots_i,
    input plane_mask_t                    mark_planes_i [PendingSlots],
    input pool_slot_t                     mark_pool_i   [PendingSlots],
    input logic                           take_done_i,
    input logic                           take_hide_i,
    input logic                           unmark_i,
    input pool_slot_t                     unmark_pool_i,

    // Releases out of the channel stores
    input logic       [Channels-1:0] release_done_i,
    input pool_slot_t                release_done_slot_i[Channels],

    // Slots still held on a block
    input  stream_t     query_stream_i,
    input  die_t        query_die_i,
    input  superblock_t query_superblock_i,
    input  plane_mask_t query_planes_i,
    output logic        query_busy_o,

    // Table state
    output logic        name_busy_o  [ Streams][     Dies][PendingSlots],
    output logic        name_out_o   [ Streams][     Dies][PendingSlots],
    output pool_slot_t  name_pool_o  [ Streams][     Dies][PendingSlots],
    output pool_slot_t  cur_pool_o   [ Streams],
    output logic        live_o       [Channels][PoolSlots],
    output slot_hdr_t   hdr_o        [Channels][PoolSlots],
    output plane_mask_t fail_planes_o[Channels][PoolSlots],
    output logic        full_o       [Channels][PoolSlots],
    output plane_mask_t taken_o      [Channels][PoolSlots],
    output plane_mask_t hidden_o     [Channels][PoolSlots],
    output logic        take_wait_o  [Channels][PoolSlots],
    output logic        busy_o
);

  function automatic die_t full_die(die_in_channel_t die, channel_t channel);
    return die_t'({die, channel});
  endfunction

  // Names, as the die scheduler and the error handler see programs
  logic          name_busy_q  [ Streams] [     Dies] [PendingSlots];
  logic          name_out_q   [ Streams] [     Dies] [PendingSlots];
  pool_slot_t    name_pool_q  [ Streams] [     Dies] [PendingSlots];
  pending_slot_t next_q       [ Streams] [     Dies];
  pool_slot_t    cur_pool_q   [ Streams];

  // Pool slots
  logic          busy_q       [Channels] [PoolSlots];
  logic          live_q       [Channels] [PoolSlots];
  slot_hdr_t     hdr_q        [Channels] [PoolSlots];
  plane_mask_t   fail_planes_q[Channels] [PoolSlots];
  // Takeover state: program full, planes taken over, planes whose takeover
  // has ended (out of the block query) and drained (out of the lookups), and
  // completion held back while the takeover runs
  logic          full_q       [Channels] [PoolSlots];
  plane_mask_t   taken_q      [Channels] [PoolSlots];
  plane_mask_t   took_q       [Channels] [PoolSlots];
  plane_mask_t   hidden_q     [Channels] [PoolSlots];
  logic          take_wait_q  [Channels] [PoolSlots];
  logic          busy_d       [Channels] [PoolSlots];
  pool_slot_t    pick_q       [Channels];
  logic          any_q        [Channels];
  logic          spare_q      [Channels];
  channel_t      cpl_channel;
  /* verilator lint_off UNUSEDSIGNAL */
  slot_hdr_t     cpl_hdr;
  /* verilator lint_on UNUSEDSIGNAL */

  assign name_busy_o   = name_busy_q;
  assign name_out_o    = name_out_q;
  assign name_pool_o   = name_pool_q;
  assign cur_pool_o    = cur_pool_q;
  assign live_o        = live_q;
  assign hdr_o         = hdr_q;
  assign fail_planes_o = fail_planes_q;
  assign full_o        = full_q;
  assign taken_o       = taken_q;
  assign hidden_o      = hidden_q;
  assign take_wait_o   = take_wait_q;

  // Cursor checks: a free name, fewer than two programs outstanding on the
  // die, a free pool slot and room in the store's write queue. A program is
  // outstanding from its first unit to its completion. Host streams leave
  // the last pool slots of a channel to the GC stream.
  for (genvar s = 0; s < Streams; s++) begin : g_start
    always_comb begin
      logic          [2:0] queued;
      logic                found;
      pending_slot_t       pick;
      die_t                die;
      channel_t            channel;
      die     = cursor_die_i[s];
      channel = die_channel(die);
      queued  = '0;
      found   = 1'b0;
      pick    = next_q[s][die];
      for (int unsigned offset = 0; offset < PendingSlots; offset++) begin
        pending_slot_t candidate;
        candidate = next_q[s][die] + PendingSlotWidth'(offset);
        if (!found && !name_busy_q[s][die][candidate]) begin
          found = 1'b1;
          pick  = candidate;
        end
      end
      for (int unsigned slot = 0; slot < PendingSlots; slot++) begin
        queued = queued + 3'(name_out_q[s][die][slot]);
      end
      start_ok_o[s] = found && (queued < 3'd2) && any_q[channel] &&
                      ((s == int'(StreamGc)) || spare_q[channel]) &&
                      ((s != int'(StreamGc)) || ring_room_i);
      start_slot_o[s] = pick;
      room_o[s] = store_room_i[channel];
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

  channel_t   alloc_channel;
  pool_slot_t alloc_pool;
  assign alloc_channel = die_channel(alloc_die_i);
  assign alloc_pool    = pick_q[alloc_channel];
  assign alloc_count_o = alloc_count;

  assign cpl_channel = die_channel(cpl_die_i);
  assign cpl_hdr = hdr_q[cpl_channel][cpl_pool_i];

  // Pool next state and the registered free-slot pick per channel
  always_comb begin
    for (int unsigned c = 0; c < Channels; c++) begin
      for (int unsigned k = 0; k < PoolSlots; k++) begin
        busy_d[c][k] = busy_q[c][k];
      end
      if (release_done_i[c]) begin
        busy_d[c][release_done_slot_i[c]] = 1'b0;
      end
    end
    if (alloc_valid_i) begin
      busy_d[alloc_channel][alloc_pool] = 1'b1;
    end
  end

  for (genvar c = 0; c < Channels; c++) begin : g_pick
    logic                     found;
    logic       [PoolWidth:0] free;
    pool_slot_t               first;

    always_comb begin
      found = 1'b0;
      first = '0;
      free  = '0;
      for (int k = PoolSlots - 1; k >= 0; k--) begin
        if (!busy_d[c][k]) begin
          found = 1'b1;
          first = pool_slot_t'(k);
        end
      end
      for (int unsigned k = 0; k < PoolSlots; k++) begin
        free = free + (PoolWidth + 1)'(!busy_d[c][k]);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pick_q[c]  <= '0;
        any_q[c]   <= 1'b1;
        spare_q[c] <= (PoolSlots > PoolReserve);
      end else begin
        pick_q[c]  <= first;
        any_q[c]   <= found;
        spare_q[c] <= (free > (PoolWidth + 1)'(PoolReserve));
      end
    end
  end

  // Slot state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < Streams; s++) begin
        cur_pool_q[s] <= '0;
        for (int unsigned d = 0; d < Dies; d++) begin
          next_q[s][d] <= '0;
          for (int unsigned k = 0; k < PendingSlots; k++) begin
            name_busy_q[s][d][k] <= 1'b0;
            name_out_q[s][d][k]  <= 1'b0;
            name_pool_q[s][d][k] <= '0;
          end
        end
      end
      for (int unsigned c = 0; c < Channels; c++) begin
        for (int unsigned k = 0; k < PoolSlots; k++) begin
          busy_q[c][k]        <= 1'b0;
          live_q[c][k]        <= 1'b0;
          hdr_q[c][k]         <= '0;
          fail_planes_q[c][k] <= '0;
          full_q[c][k]        <= 1'b0;
          taken_q[c][k]       <= '0;
          took_q[c][k]        <= '0;
          hidden_q[c][k]      <= '0;
          take_wait_q[c][k]   <= 1'b0;
        end
      end
    end else begin
      busy_q <= busy_d;
      if (alloc_valid_i) begin
        name_busy_q[alloc_stream_i][alloc_die_i][alloc_slot_i] <= 1'b1;
        name_out_q[alloc_stream_i][alloc_die_i][alloc_slot_i] <= 1'b1;
        name_pool_q[alloc_stream_i][alloc_die_i][alloc_slot_i] <= alloc_pool;
        next_q[alloc_stream_i][alloc_die_i] <= alloc_slot_i + 1'b1;
        cur_pool_q[alloc_stream_i] <= alloc_pool;
        live_q[alloc_channel][alloc_pool] <= 1'b1;
        full_q[alloc_channel][alloc_pool] <= 1'b0;
        taken_q[alloc_channel][alloc_pool] <= '0;
        took_q[alloc_channel][alloc_pool] <= '0;
        hidden_q[alloc_channel][alloc_pool] <= '0;
        hdr_q[alloc_channel][alloc_pool] <= '{
            superblock: alloc_superblock_i,
            die: die_in_channel(alloc_die_i),
            page: alloc_page_i,
            summary: alloc_summary_i,
            planes: alloc_planes_i,
            count: alloc_count,
            stream: alloc_stream_i,
            name: alloc_slot_i,
            gen: alloc_gen_i,
            epoch: alloc_epoch_i,
            ring: ring_tail_i,
            carry_host: '0,
            carry_gc: '0
        };
      end
      if (unit_wr_valid_i && unit_wr_carry_i.host) begin
        hdr_q[die_channel(unit_wr_die_i)][cur_pool_q[unit_wr_addr_i.stream]].carry_host[
            unit_wr_carry_i.epoch] <= hdr_q[die_channel(unit_wr_die_i)][
            cur_pool_q[unit_wr_addr_i.stream]].carry_host[unit_wr_carry_i.epoch] + 1'b1;
      end
      if (unit_wr_valid_i && unit_wr_carry_i.gc) begin
        hdr_q[die_channel(unit_wr_die_i)][cur_pool_q[unit_wr_addr_i.stream]].carry_gc <=
            hdr_q[die_channel(unit_wr_die_i)][cur_pool_q[unit_wr_addr_i.stream]].carry_gc + 1'b1;
      end
      if (issue_valid_i) begin
        full_q[die_channel(issue_die_i)][cur_pool_q[issue_stream_i]] <= 1'b1;
      end
      if (cpl_fire_i) begin
        name_out_q[cpl_stream_i][cpl_die_i][cpl_slot_i] <= 1'b0;
        if (!cpl_ok_i) begin
          fail_planes_q[cpl_channel][cpl_pool_i] <= cpl_fail_i;
        end
      end
      if (fin_valid_i) begin
        live_q[fin_channel_i][fin_pool_i] <= 1'b0;
        fail_planes_q[fin_channel_i][fin_pool_i] <= '0;
      end
      if (mark_i) begin
        for (int unsigned k = 0; k < PendingSlots; k++) begin
          if (mark_slots_i[k]) begin
            taken_q[take_channel_i][mark_pool_i[k]] <= taken_q[take_channel_i][mark_pool_i[k]] |
                                                    mark_planes_i[k];
            take_wait_q[take_channel_i][mark_pool_i[k]] <= 1'b1;
          end
        end
      end
      if (take_done_i || take_hide_i) begin
        for (int unsigned k = 0; k < PoolSlots; k++) begin
          if (take_wait_q[take_channel_i][k]) begin
            if (take_done_i) begin
              took_q[take_channel_i][k] <= taken_q[take_channel_i][k];
            end
            if (take_hide_i) begin
              hidden_q[take_channel_i][k] <= taken_q[take_channel_i][k];
            end
          end
        end
      end
      if (unmark_i) begin
        take_wait_q[take_channel_i][unmark_pool_i] <= 1'b0;
      end
      for (int unsigned c = 0; c < Channels; c++) begin
        if (release_done_i[c]) begin
          name_busy_q[hdr_q[c][release_done_slot_i[c]].stream][
              full_die(hdr_q[c][release_done_slot_i[c]].die, channel_t'(c))][
              hdr_q[c][release_done_slot_i[c]].name] <= 1'b0;
        end
      end
    end
  end

  // Held slots of a block
  always_comb begin
    query_busy_o = 1'b0;
    for (int unsigned k = 0; k < PendingSlots; k++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      slot_hdr_t hdr;
      /* verilator lint_on UNUSEDSIGNAL */
      hdr = hdr_q[die_channel(query_die_i)][name_pool_q[query_stream_i][query_die_i][k]];
      if (name_busy_q[query_stream_i][query_die_i][k] &&
          (hdr.superblock == query_superblock_i) &&
          ((hdr.planes & query_planes_i & ~took_q[die_channel(
              query_die_i
          )][name_pool_q[query_stream_i][query_die_i][k]]) != '0)) begin
        query_busy_o = 1'b1;
      end
    end
  end

  // Any slot held
  always_comb begin
    busy_o = 1'b0;
    for (int unsigned c = 0; c < Channels; c++) begin
      for (int unsigned k = 0; k < PoolSlots; k++) begin
        busy_o = busy_o | busy_q[c][k];
      end
    end
  end

  `AQF_ASSERT_KNOWN(slots_update_known, {alloc_valid_i, cpl_fire_i, fin_valid_i, mark_i, unmark_i},
                    clk_i, rst_ni)
  `AQF_ASSERT(pend_alloc_free_name,
              alloc_valid_i |-> !name_busy_q[alloc_stream_i][alloc_die_i][alloc_slot_i], clk_i,
              rst_ni)
  `AQF_ASSERT(pend_alloc_free_slot,
              alloc_valid_i |-> (any_q[alloc_channel] && !busy_q[alloc_channel][alloc_pool]),
              clk_i, rst_ni)
  `AQF_ASSERT(pend_unit_wr_slot, unit_wr_valid_i |-> busy_q[die_channel(unit_wr_die_i
                                 )][cur_pool_q[unit_wr_addr_i.stream]], clk_i, rst_ni)

  `AQF_ASSERT(pend_cpl_issued, cpl_fire_i |-> name_out_q[cpl_stream_i][cpl_die_i][cpl_slot_i],
              clk_i, rst_ni)
  logic cpl_slot_match;
  assign cpl_slot_match = busy_q[cpl_channel][cpl_pool_i] && (cpl_hdr.stream == cpl_stream_i) &&
                          (cpl_hdr.name == cpl_slot_i) && (cpl_hdr.die == die_in_channel(
      cpl_die_i
  ));
  `AQF_ASSERT(pend_cpl_slot, cpl_fire_i |-> cpl_slot_match, clk_i, rst_ni)
  for (genvar c = 0; c < Channels; c++) begin : g_release_check
    `AQF_ASSERT(pend_release_held,
                release_done_i[c] |-> (busy_q[c][release_done_slot_i[c]] && !live_q[c][release_done_slot_i[c]]),
                clk_i, rst_ni)
    `AQF_ASSERT(pend_release_untaken, release_done_i[c] |-> !take_wait_q[c][release_done_slot_i[c]],
                clk_i, rst_ni)
  end

endmodule
