// One channel slice of the pending-program table. It keeps the channel's
// slot headers, slot state and the name map of its dies in flops, next to the
// channel's unit store and release hold. Work on a slot of this channel is
// done here, and the shared logic reaches a slot only through the registered
// request and view ports, so no header is read across channels.

`include "aqf_assert.svh"

module aqf_alloc_chan
  import aqf_pkg::*;
  import aqf_alloc_pkg::*;
(
    input logic    clk_i,
    input logic    rst_ni,
    input handle_t pad_handle_i,

    // Slot check for each stream cursor on this channel
    input  die_t          cursor_die_i[Streams],
    input  logic          ring_room_i,
    output logic          start_ok_o  [Streams],
    output pending_slot_t start_slot_o[Streams],
    output logic          room_o,
    output pool_slot_t    pick_o,

    // Slot allocation at the first unit of a program
    input logic            alloc_valid_i,
    input stream_t         alloc_stream_i,
    input die_in_channel_t alloc_die_i,
    input pending_slot_t   alloc_slot_i,
    input superblock_t     alloc_superblock_i,
    input page_t           alloc_page_i,
    input logic            alloc_summary_i,
    input plane_mask_t     alloc_planes_i,
    input count_t          alloc_count_i,
    input logic            alloc_gen_i,
    input logic            alloc_epoch_i,
    input ring_index_t     alloc_ring_i,

    // Unit writes and full programs
    input  logic          unit_wr_valid_i,
    input  pool_slot_t    unit_wr_pool_i,
    input  program_unit_t unit_wr_beat_i,
    input  pending_unit_t unit_wr_data_i,
    input  logic          unit_wr_owned_i,
    input  carry_t        unit_wr_carry_i,
    input  logic          issue_valid_i,
    input  pool_slot_t    issue_pool_i,
    input  pool_slot_t    head_pool_i,
    output logic          head_writing_o,

    // Completions: the header is read as the completion is taken in
    input  logic            cpl_load_i,
    input  pool_slot_t      cpl_load_pool_i,
    output slot_hdr_t       cpl_hdr_o,
    input  pool_slot_t      cpl_pool_i,
    output plane_mask_t     cpl_taken_o,
    output logic            cpl_wait_o,
    output logic            cpl_park_o,
    input  logic            cpl_fire_i,
    input  logic            cpl_ok_i,
    input  stream_t         cpl_stream_i,
    input  die_in_channel_t cpl_die_i,
    input  pending_slot_t   cpl_slot_i,
    input  plane_mask_t     cpl_fail_i,

    // Fails that wait in their slots for room in the fail queue, and fails
    // that the error handler handed back
    input  logic        cpl_park_i,
    input  logic        defer_i,
    input  pool_slot_t  defer_pool_i,
    input  logic        owed_take_i,
    output logic        owed_valid_o,
    output pool_slot_t  owed_pool_o,
    output slot_hdr_t   owed_hdr_o,
    output plane_mask_t owed_planes_o,

    // Slot finish, with its header a cycle later
    input  logic        fin_valid_i,
    input  pool_slot_t  fin_pool_i,
    input  plane_mask_t fin_skip_i,
    output slot_hdr_t   fin_hdr_o,

    // Names of the takeover's stream and die, its parked summary program,
    // and its marks
    input  stream_t                            view_stream_i,
    input  die_in_channel_t                    view_die_i,
    input  superblock_t                        view_superblock_i,
    input  plane_mask_t                        view_planes_i,
    output name_view_t                         view_o            [PendingSlots],
    output logic                               park_valid_o,
    output name_view_t                         park_view_o,
    output logic                               park_held_o,
    input  logic                               mark_i,
    input  logic            [PendingSlots-1:0] mark_slots_i,
    input  plane_mask_t                        mark_planes_i     [PendingSlots],
    input  pool_slot_t                         mark_pool_i       [PendingSlots],
    input  logic                               mark_park_i,
    input  plane_mask_t                        mark_park_planes_i,
    input  pool_slot_t                         mark_park_pool_i,
    input  logic                               take_done_i,
    input  logic                               take_hide_i,
    input  logic                               unmark_i,
    input  pool_slot_t                         unmark_pool_i,
    input  pool_slot_t                         finish_pool_i,
    output logic                               finish_park_o,
    input  logic                               park_i,

    // Slot of a re-issue or takeover read, registered
    input  stream_t         re_stream_i,
    input  die_in_channel_t re_die_i,
    input  pending_slot_t   re_slot_i,
    input  logic            re_take_i,
    input  pool_slot_t      re_pool_i,
    output pool_slot_t      re_pool_o,
    output logic            re_park_o,
    input  logic            re_park_i,
    output slot_hdr_t       re_hdr_o,
    output plane_mask_t     re_fail_o,
    input  logic            re_rd_valid_i,
    output logic            re_rd_ready_o,
    input  store_addr_t     re_rd_addr_i,
    output logic            re_data_valid_o,
    output store_entry_t    re_data_o,

    // Slots held on a block, registered
    input  stream_t         query_stream_i,
    input  die_in_channel_t query_die_i,
    input  superblock_t     query_superblock_i,
    input  plane_mask_t     query_planes_i,
    output logic            query_busy_o,

    // Name state for the re-issue check
    input  stream_t         check_stream_i,
    input  die_in_channel_t check_die_i,
    input  pending_slot_t   check_slot_i,
    output logic            check_failed_o,

    // Pending lookup compare and copy
    input  pua_t       look_pua_i,
    output logic       match_o,
    input  logic       copy_valid_i,
    input  host_dest_t copy_dest_i,
    output logic       copy_room_o,

    // Die scheduler beat reads
    input  logic          ds_en_i,
    input  pending_addr_t ds_addr_i,
    output pending_unit_t ds_data_o,

    // Release hold of re-issued units
    input  logic    [1:0] drained_i,
    output ticket_t       pushed_o,
    output ticket_t       sent_o,
    output logic          release_room_o,

    output logic          result_valid_o,
    input  logic          result_ready_i,
    output store_result_t result_o,

    output logic busy_o
);

  // Names of the channel's dies
  logic                          name_busy_q       [  Streams] [DiesPerChannel] [PendingSlots];
  logic                          name_out_q        [  Streams] [DiesPerChannel] [PendingSlots];
  pool_slot_t                    name_pool_q       [  Streams] [DiesPerChannel] [PendingSlots];
  pending_slot_t                 next_q            [  Streams] [DiesPerChannel];

  // Pool slots
  logic                          busy_q            [PoolSlots];
  logic                          busy_d            [PoolSlots];
  logic                          live_q            [PoolSlots];
  slot_hdr_t                     hdr_q             [PoolSlots];
  slot_hdr_t                     cpl_hdr_q;
  plane_mask_t                   fail_planes_q     [PoolSlots];
  // Takeover state: program full, planes taken over, planes whose takeover
  // has ended (out of the block query) and drained (out of the lookups), and
  // completion held back while the takeover runs
  logic                          full_q            [PoolSlots];
  plane_mask_t                   taken_q           [PoolSlots];
  plane_mask_t                   took_q            [PoolSlots];
  plane_mask_t                   hidden_q          [PoolSlots];
  logic                          take_wait_q       [PoolSlots];
  // Summary program held for a later takeover, with its name given back
  logic                          park_q            [PoolSlots];
  // Planes of a summary program's blocks whose fails waited for their
  // takeovers when it completed
  plane_mask_t                   owe_q             [PoolSlots];
  // Failed planes of each stream and die's latest failed superblock whose
  // takeover has not marked yet
  superblock_t                   fail_sb_q         [  Streams] [DiesPerChannel];
  plane_mask_t                   fail_wait_q       [  Streams] [DiesPerChannel];
  pool_slot_t                    pick_q;
  logic                          any_q;
  logic                          spare_q;

  logic          [PoolSlots-1:0] wr_slots;
  logic                          release_push;
  release_job_t                  release_job;
  logic                          release_done;
  pool_slot_t                    release_done_slot;
  logic                          store_busy;
  logic                          hold_busy;
  logic                          release_room;
  logic                          copy_sent;
  pool_slot_t                    match_slot;
  program_unit_t                 match_beat;
  release_job_t                  fin_job;

  assign pick_o = pick_q;
  assign head_writing_o = wr_slots[head_pool_i];
  assign release_room_o = release_room;

  // Cursor checks: a free name, fewer than two programs outstanding on the
  // die, a free pool slot and room in the store's write queue. A program is
  // outstanding from its first unit to its completion. Host streams leave
  // the last pool slots of a channel to the GC stream.
  for (genvar s = 0; s < Streams; s++) begin : g_start
    always_comb begin
      logic            [2:0] queued;
      logic                  found;
      pending_slot_t         pick;
      die_in_channel_t       die;
      die    = die_in_channel(cursor_die_i[s]);
      queued = '0;
      found  = 1'b0;
      pick   = next_q[s][die];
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
      start_ok_o[s] = found && (queued < 3'd2) && any_q && ((s == int'(StreamGc)) || spare_q) &&
                      ((s != int'(StreamGc)) || ring_room_i);
      start_slot_o[s] = pick;
    end
  end

  // Pool next state and the registered free-slot pick
  always_comb begin
    for (int unsigned k = 0; k < PoolSlots; k++) begin
      busy_d[k] = busy_q[k];
    end
    if (release_done) begin
      busy_d[release_done_slot] = 1'b0;
    end
    if (alloc_valid_i) begin
      busy_d[pick_q] = 1'b1;
    end
  end

  logic                     pick_found;
  logic       [PoolWidth:0] pick_free;
  pool_slot_t               pick_first;

  always_comb begin
    pick_found = 1'b0;
    pick_first = '0;
    pick_free  = '0;
    for (int k = PoolSlots - 1; k >= 0; k--) begin
      if (!busy_d[k]) begin
        pick_found = 1'b1;
        pick_first = pool_slot_t'(k);
      end
    end
    for (int unsigned k = 0; k < PoolSlots; k++) begin
      pick_free = pick_free + (PoolWidth + 1)'(!busy_d[k]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_q  <= '0;
      any_q   <= 1'b1;
      spare_q <= (PoolSlots > PoolReserve);
    end else begin
      pick_q  <= pick_first;
      any_q   <= pick_found;
      spare_q <= (pick_free > (PoolWidth + 1)'(PoolReserve));
    end
  end

  // Parking. A summary program holds the summary handles of its blocks. If
  // it completes while a fail of one of those blocks still waits for its
  // takeover, usually because it was queued right behind the failed program,
  // its release would leave the block without a summary to scrub. It is held
  // in its slot instead, and the takeover reads it as if it were still
  // outstanding. Its name goes back at once, because the re-issue that runs
  // ahead of that takeover may need every name of the die.
  //
  // A summary program that fails itself on other planes in that window keeps
  // its name for its own re-issue, and the takeover still sees it beside the
  // names. If its re-issue ends before that takeover has marked it, as when
  // the error handler handed the first fail back, the slot is parked at the
  // re-issue end instead of being freed.
  //
  // The planes owed are noted at the completion and kept in the slot. Every
  // other program of the block on that die was placed, and so completes,
  // before the summary program, so no fail of the block comes later. A fail
  // of the die's next superblock can replace the waiting planes in the
  // meantime, and that must not free the program early.

  // Only the summary flag, stream, die, superblock and planes of the header
  // are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic plane_mask_t park_owed(slot_hdr_t hdr, plane_mask_t taken);
    if (!hdr.summary || (fail_sb_q[hdr.stream][hdr.die] != hdr.superblock)) begin
      return '0;
    end
    return fail_wait_q[hdr.stream][hdr.die] & hdr.planes & ~taken;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  plane_mask_t cpl_owe;
  logic        park_cpl;
  logic        park_cpl_fire;
  logic        park_fin;
  logic        fail_park     [PoolSlots];

  assign cpl_owe = park_owed(cpl_hdr_q, taken_q[cpl_pool_i] | cpl_fail_i);
  assign park_cpl = (cpl_owe != '0) && !take_wait_q[cpl_pool_i];
  assign park_cpl_fire = cpl_fire_i && cpl_ok_i && park_cpl;
  assign finish_park_o = (owe_q[finish_pool_i] & ~taken_q[finish_pool_i]) != '0;
  assign park_fin = park_i && !park_q[finish_pool_i];
  assign re_park_o = (owe_q[re_pool_i] & ~taken_q[re_pool_i]) != '0;

  for (genvar k = 0; k < PoolSlots; k++) begin : g_fail_park
    assign fail_park[k] = (fail_planes_q[k] != '0) && (owe_q[k] != '0);
  end

  // Slot state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < Streams; s++) begin
        for (int unsigned d = 0; d < DiesPerChannel; d++) begin
          next_q[s][d]      <= '0;
          fail_sb_q[s][d]   <= '0;
          fail_wait_q[s][d] <= '0;
          for (int unsigned k = 0; k < PendingSlots; k++) begin
            name_busy_q[s][d][k] <= 1'b0;
            name_out_q[s][d][k]  <= 1'b0;
            name_pool_q[s][d][k] <= '0;
          end
        end
      end
      for (int unsigned k = 0; k < PoolSlots; k++) begin
        busy_q[k]        <= 1'b0;
        live_q[k]        <= 1'b0;
        hdr_q[k]         <= '0;
        fail_planes_q[k] <= '0;
        full_q[k]        <= 1'b0;
        taken_q[k]       <= '0;
        took_q[k]        <= '0;
        hidden_q[k]      <= '0;
        take_wait_q[k]   <= 1'b0;
        park_q[k]        <= 1'b0;
        owe_q[k]         <= '0;
      end
    end else begin
      busy_q <= busy_d;

      // Allocation
      if (alloc_valid_i) begin
        name_busy_q[alloc_stream_i][alloc_die_i][alloc_slot_i] <= 1'b1;
        name_out_q[alloc_stream_i][alloc_die_i][alloc_slot_i] <= 1'b1;
        name_pool_q[alloc_stream_i][alloc_die_i][alloc_slot_i] <= pick_q;
        next_q[alloc_stream_i][alloc_die_i] <= alloc_slot_i + 1'b1;
        live_q[pick_q] <= 1'b1;
        full_q[pick_q] <= 1'b0;
        taken_q[pick_q] <= '0;
        took_q[pick_q] <= '0;
        hidden_q[pick_q] <= '0;
        park_q[pick_q] <= 1'b0;
        owe_q[pick_q] <= '0;
        hdr_q[pick_q] <= '{
            superblock: alloc_superblock_i,
            die: alloc_die_i,
            page: alloc_page_i,
            summary: alloc_summary_i,
            planes: alloc_planes_i,
            count: alloc_count_i,
            stream: alloc_stream_i,
            name: alloc_slot_i,
            gen: alloc_gen_i,
            epoch: alloc_epoch_i,
            ring: alloc_ring_i,
            carry_host: '0,
            carry_gc: '0
        };
      end

      // Carry counts of re-issued units
      if (unit_wr_valid_i && unit_wr_carry_i.host) begin
        hdr_q[unit_wr_pool_i].carry_host[unit_wr_carry_i.epoch] <=
            hdr_q[unit_wr_pool_i].carry_host[unit_wr_carry_i.epoch] + 1'b1;
      end
      if (unit_wr_valid_i && unit_wr_carry_i.gc) begin
        hdr_q[unit_wr_pool_i].carry_gc <= hdr_q[unit_wr_pool_i].carry_gc + 1'b1;
      end
      if (issue_valid_i) begin
        full_q[issue_pool_i] <= 1'b1;
      end

      // Completion and finish
      if (cpl_fire_i) begin
        name_out_q[cpl_stream_i][cpl_die_i][cpl_slot_i] <= 1'b0;
        if (!cpl_ok_i) begin
          fail_planes_q[cpl_pool_i] <= cpl_fail_i;
        end
      end

      // Failed planes waiting for their takeover, and parked slots
      if (cpl_fire_i && !cpl_ok_i) begin
        fail_sb_q[cpl_stream_i][cpl_die_i] <= cpl_hdr_q.superblock;
        fail_wait_q[cpl_stream_i][cpl_die_i] <= cpl_fail_i |
            ((fail_sb_q[cpl_stream_i][cpl_die_i] == cpl_hdr_q.superblock) ?
             fail_wait_q[cpl_stream_i][cpl_die_i] : '0);
      end
      if (mark_i && (fail_sb_q[view_stream_i][view_die_i] == view_superblock_i)) begin
        fail_wait_q[view_stream_i][view_die_i] <=
            fail_wait_q[view_stream_i][view_die_i] & ~view_planes_i;
      end
      if (park_cpl_fire) begin
        park_q[cpl_pool_i] <= 1'b1;
        name_busy_q[cpl_stream_i][cpl_die_i][cpl_slot_i] <= 1'b0;
      end
      if (park_i) begin
        park_q[finish_pool_i] <= 1'b1;
      end
      if (park_fin) begin
        name_busy_q[hdr_q[finish_pool_i].stream][hdr_q[finish_pool_i].die][
            hdr_q[finish_pool_i].name] <= 1'b0;
      end
      if (cpl_fire_i) begin
        owe_q[cpl_pool_i] <= cpl_owe;
      end
      if (re_park_i) begin
        park_q[re_pool_i] <= 1'b1;
        name_busy_q[hdr_q[re_pool_i].stream][hdr_q[re_pool_i].die][hdr_q[re_pool_i].name] <= 1'b0;
      end
      if (fin_valid_i) begin
        live_q[fin_pool_i]        <= 1'b0;
        fail_planes_q[fin_pool_i] <= '0;
      end

      // Takeover marks
      if (mark_i) begin
        for (int unsigned k = 0; k < PendingSlots; k++) begin
          if (mark_slots_i[k]) begin
            taken_q[mark_pool_i[k]]     <= taken_q[mark_pool_i[k]] | mark_planes_i[k];
            take_wait_q[mark_pool_i[k]] <= 1'b1;
          end
        end
        if (mark_park_i) begin
          taken_q[mark_park_pool_i]     <= taken_q[mark_park_pool_i] | mark_park_planes_i;
          take_wait_q[mark_park_pool_i] <= 1'b1;
        end
      end
      if (take_done_i || take_hide_i) begin
        for (int unsigned k = 0; k < PoolSlots; k++) begin
          if (take_wait_q[k]) begin
            if (take_done_i) begin
              took_q[k] <= taken_q[k];
            end
            if (take_hide_i) begin
              hidden_q[k] <= taken_q[k];
            end
          end
        end
      end
      if (unmark_i) begin
        take_wait_q[unmark_pool_i] <= 1'b0;
      end

      // Release frees the name, unless a park gave it back already
      if (release_done && !park_q[release_done_slot]) begin
        name_busy_q[hdr_q[release_done_slot].stream][hdr_q[release_done_slot].die][
            hdr_q[release_done_slot].name] <= 1'b0;
      end
    end
  end

  // Fails waiting for the fail queue, and the registered pick of the next
  // one in slot order after the last taken. The pick leaves out a slot taken
  // in this cycle, so it is never offered twice. The order rotates because a
  // fail that the error handler hands back comes here again, and a fixed
  // order would offer that fail ahead of every other one for good.
  logic        owed_q        [PoolSlots];
  logic        owed_valid_q;
  pool_slot_t  owed_pool_q;
  pool_slot_t  owed_next_q;
  slot_hdr_t   owed_hdr_q;
  plane_mask_t owed_planes_q;
  logic        owed_found;
  pool_slot_t  owed_pick;

  always_comb begin
    owed_found = 1'b0;
    owed_pick  = '0;
    for (int unsigned offset = 0; offset < PoolSlots; offset++) begin
      int unsigned k;
      k = int'(owed_next_q) + offset;
      if (k >= PoolSlots) begin
        k = k - PoolSlots;
      end
      if (!owed_found && owed_q[k] && !(owed_take_i && (owed_pool_q == pool_slot_t'(k)))) begin
        owed_found = 1'b1;
        owed_pick  = pool_slot_t'(k);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned k = 0; k < PoolSlots; k++) begin
        owed_q[k] <= 1'b0;
      end
      owed_valid_q  <= 1'b0;
      owed_pool_q   <= '0;
      owed_next_q   <= '0;
      owed_hdr_q    <= '0;
      owed_planes_q <= '0;
    end else begin
      if (cpl_fire_i && !cpl_ok_i && cpl_park_i) begin
        owed_q[cpl_pool_i] <= 1'b1;
      end
      if (defer_i) begin
        owed_q[defer_pool_i] <= 1'b1;
      end
      if (owed_take_i) begin
        owed_q[owed_pool_q] <= 1'b0;
        owed_next_q         <= (int'(owed_pool_q) + 1 < PoolSlots) ? owed_pool_q + 1'b1 : '0;
      end
      owed_valid_q  <= owed_found;
      owed_pool_q   <= owed_pick;
      owed_hdr_q    <= hdr_q[owed_pick];
      owed_planes_q <= fail_planes_q[owed_pick];
    end
  end

  assign owed_valid_o  = owed_valid_q;
  assign owed_pool_o   = owed_pool_q;
  assign owed_hdr_o    = owed_hdr_q;
  assign owed_planes_o = owed_planes_q;

  // Registered views of one slot
  slot_hdr_t   fin_hdr_q;
  pool_slot_t  re_pool_q;
  slot_hdr_t   re_hdr_q;
  plane_mask_t re_fail_q;
  logic        query_busy_q;
  pool_slot_t  re_pool;
  logic        query_busy;

  assign re_pool = re_take_i ? re_pool_i : name_pool_q[re_stream_i][re_die_i][re_slot_i];

  always_comb begin
    query_busy = 1'b0;
    for (int unsigned k = 0; k < PendingSlots; k++) begin
      pool_slot_t pool;
      pool = name_pool_q[query_stream_i][query_die_i][k];
      if (name_busy_q[query_stream_i][query_die_i][k] &&
          (hdr_q[pool].superblock == query_superblock_i) &&
          ((hdr_q[pool].planes & query_planes_i & ~took_q[pool]) != '0)) begin
        query_busy = 1'b1;
      end
    end
    for (int unsigned k = 0; k < PoolSlots; k++) begin
      if (park_q[k] && live_q[k] && (hdr_q[k].stream == query_stream_i) &&
          (hdr_q[k].die == query_die_i) && (hdr_q[k].superblock == query_superblock_i) &&
          ((hdr_q[k].planes & query_planes_i & ~took_q[k]) != '0)) begin
        query_busy = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_hdr_q    <= '0;
      fin_hdr_q    <= '0;
      re_pool_q    <= '0;
      re_hdr_q     <= '0;
      re_fail_q    <= '0;
      query_busy_q <= 1'b0;
    end else begin
      if (cpl_load_i) begin
        cpl_hdr_q <= hdr_q[cpl_load_pool_i];
      end
      if (fin_valid_i) begin
        fin_hdr_q <= hdr_q[fin_pool_i];
      end
      re_pool_q    <= re_pool;
      re_hdr_q     <= hdr_q[re_pool];
      re_fail_q    <= fail_planes_q[re_pool];
      query_busy_q <= query_busy;
    end
  end

  assign cpl_hdr_o    = cpl_hdr_q;
  assign fin_hdr_o    = fin_hdr_q;
  assign re_pool_o    = re_pool_q;
  assign re_hdr_o     = re_hdr_q;
  assign re_fail_o    = re_fail_q;
  assign query_busy_o = query_busy_q;
  assign cpl_taken_o  = taken_q[cpl_pool_i];
  assign cpl_wait_o   = take_wait_q[cpl_pool_i] || park_cpl;
  assign cpl_park_o   = park_cpl;

  for (genvar k = 0; k < PendingSlots; k++) begin : g_view
    pool_slot_t pool;
    assign pool = name_pool_q[view_stream_i][view_die_i][k];
    assign view_o[k] = '{
            out: name_out_q[view_stream_i][view_die_i][k],
            full: full_q[pool],
            pool: pool,
            superblock: hdr_q[pool].superblock,
            page: hdr_q[pool].page,
            summary: hdr_q[pool].summary,
            planes: hdr_q[pool].planes,
            taken: taken_q[pool]
        };
  end

  // Parked or flagged slot of the takeover's stream, die and superblock. A
  // summary program is the only one of its superblock on a die, so at most
  // one matches. The failed planes of a flagged slot are its own re-issue's,
  // so they count as taken here.
  logic       park_found;
  pool_slot_t park_pick;

  always_comb begin
    park_found = 1'b0;
    park_pick  = '0;
    for (int k = PoolSlots - 1; k >= 0; k--) begin
      if ((park_q[k] || fail_park[k]) && live_q[k] && (hdr_q[k].stream == view_stream_i) &&
          (hdr_q[k].die == view_die_i) && (hdr_q[k].superblock == view_superblock_i)) begin
        park_found = 1'b1;
        park_pick  = pool_slot_t'(k);
      end
    end
  end

  assign park_valid_o = park_found;
  assign park_held_o = park_q[park_pick];
  assign park_view_o = '{
          out: 1'b0,
          full: 1'b1,
          pool: park_pick,
          superblock: hdr_q[park_pick].superblock,
          page: hdr_q[park_pick].page,
          summary: hdr_q[park_pick].summary,
          planes: hdr_q[park_pick].planes,
          taken: taken_q[park_pick] | fail_planes_q[park_pick]
      };

  assign check_failed_o = name_busy_q[check_stream_i][check_die_i][check_slot_i] &&
                          !name_out_q[check_stream_i][check_die_i][check_slot_i];

  // Pending lookup
  aqf_alloc_match u_match (
      .live_i  (live_q),
      .hidden_i(hidden_q),
      .hdr_i   (hdr_q),
      .pua_i   (look_pua_i),
      .hit_o   (match_o),
      .slot_o  (match_slot),
      .beat_o  (match_beat)
  );

  // Release job of a finished slot. It keeps the handles of its failed and
  // taken-over planes, because they now belong to the re-issued units or the
  // scrub. A slot parked at its re-issue end still holds its failed planes.
  assign fin_job = '{
          slot: fin_pool_i,
          count: hdr_q[fin_pool_i].count,
          planes: hdr_q[fin_pool_i].planes,
          skip: fin_skip_i | taken_q[fin_pool_i] | fail_planes_q[fin_pool_i],
          map: (hdr_q[fin_pool_i].stream == stream_t'(StreamMap)) && !hdr_q[fin_pool_i].summary
      };

  assign copy_sent = result_valid_o && result_ready_i && (result_o.op == BufCopy);

  aqf_alloc_hold u_hold (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .unit_wr_valid_i(unit_wr_valid_i),
      .unit_wr_pool_i (unit_wr_pool_i),
      .unit_wr_carry_i(unit_wr_carry_i),
      .drained_i      (drained_i),
      .copy_push_i    (copy_valid_i),
      .copy_sent_i    (copy_sent),
      .pushed_o       (pushed_o),
      .sent_o         (sent_o),
      .fin_valid_i    (fin_valid_i),
      .fin_job_i      (fin_job),
      .release_room_i (release_room),
      .hdr_i          (hdr_q),
      .release_push_o (release_push),
      .release_o      (release_job),
      .busy_o         (hold_busy)
  );

  // Unit store
  store_addr_t ds_addr;
  assign ds_addr = '{
          slot: name_pool_q[ds_addr_i.stream][ds_addr_i.die][ds_addr_i.slot],
          beat: ds_addr_i.unit
      };

  aqf_alloc_store u_store (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .pad_handle_i(pad_handle_i),
      .ds_en_i(ds_en_i),
      .ds_addr_i(ds_addr),
      .ds_data_o(ds_data_o),
      .wr_valid_i(unit_wr_valid_i),
      .wr_addr_i('{slot: unit_wr_pool_i, beat: unit_wr_beat_i}),
      .wr_data_i(
      '{
          owned: unit_wr_owned_i,
          carry_host: unit_wr_carry_i.host,
          carry_epoch: unit_wr_carry_i.epoch,
          carry_gc: unit_wr_carry_i.gc,
          unit: unit_wr_data_i
      }
      ),
      .wr_room_o(room_o),
      .wr_slots_o(wr_slots),
      .copy_valid_i(copy_valid_i),
      .copy_room_o(copy_room_o),
      .copy_i('{beat: match_beat, slot: match_slot, dest: copy_dest_i}),
      .release_valid_i(release_push),
      .release_room_o(release_room),
      .release_i(release_job),
      .release_done_o(release_done),
      .release_done_slot_o(release_done_slot),
      .re_valid_i(re_rd_valid_i),
      .re_ready_o(re_rd_ready_o),
      .re_addr_i(re_rd_addr_i),
      .re_data_valid_o(re_data_valid_o),
      .re_data_o(re_data_o),
      .out_valid_o(result_valid_o),
      .out_ready_i(result_ready_i),
      .out_o(result_o),
      .busy_o(store_busy)
  );

  // Anything held
  logic slot_busy;
  always_comb begin
    slot_busy = 1'b0;
    for (int unsigned k = 0; k < PoolSlots; k++) begin
      slot_busy = slot_busy | busy_q[k];
    end
  end
  assign busy_o = slot_busy || store_busy || hold_busy;

  `AQF_ASSERT_KNOWN(slots_update_known, {alloc_valid_i, cpl_fire_i, fin_valid_i, mark_i, unmark_i},
                    clk_i, rst_ni)
  `AQF_ASSERT(pend_alloc_free_name,
              alloc_valid_i |-> !name_busy_q[alloc_stream_i][alloc_die_i][alloc_slot_i], clk_i,
              rst_ni)
  `AQF_ASSERT(pend_alloc_free_slot, alloc_valid_i |-> (any_q && !busy_q[pick_q]), clk_i, rst_ni)
  `AQF_ASSERT(pend_unit_wr_slot, unit_wr_valid_i |-> busy_q[unit_wr_pool_i], clk_i, rst_ni)
  `AQF_ASSERT(pend_cpl_issued, cpl_fire_i |-> name_out_q[cpl_stream_i][cpl_die_i][cpl_slot_i],
              clk_i, rst_ni)
  `AQF_ASSERT(
      pend_cpl_slot,
      cpl_fire_i |-> (busy_q[cpl_pool_i] && (hdr_q[cpl_pool_i].stream == cpl_stream_i) && (hdr_q[cpl_pool_i].name == cpl_slot_i) && (hdr_q[cpl_pool_i].die == cpl_die_i)),
      clk_i, rst_ni)
  `AQF_ASSERT(pend_release_held,
              release_done |-> (busy_q[release_done_slot] && !live_q[release_done_slot]), clk_i,
              rst_ni)
  `AQF_ASSERT(pend_release_untaken, release_done |-> !take_wait_q[release_done_slot], clk_i, rst_ni)
  // The completion view was loaded from the slot it names
  `AQF_ASSERT(chan_cpl_view, cpl_fire_i |-> (cpl_hdr_q == hdr_q[cpl_pool_i]), clk_i, rst_ni)
  `AQF_ASSERT(chan_fin_live, fin_valid_i |-> live_q[fin_pool_i], clk_i, rst_ni)
  // A parked slot holds only a summary program, and leaves only through the
  // takeover that reads it
  `AQF_ASSERT(chan_park_summary,
              park_i |-> (hdr_q[finish_pool_i].summary && take_wait_q[finish_pool_i]), clk_i,
              rst_ni)
  `AQF_ASSERT(chan_park_fin, (fin_valid_i && park_q[fin_pool_i]) |-> take_wait_q[fin_pool_i],
              clk_i, rst_ni)
  `AQF_ASSERT(chan_park_reissue, re_park_i |-> (fail_park[re_pool_i] && live_q[re_pool_i]), clk_i,
              rst_ni)
  // A fail waits in its slot only while the slot is failed and held
  `AQF_ASSERT(chan_owed_take, owed_take_i |-> (owed_valid_q && owed_q[owed_pool_q]), clk_i, rst_ni)
  `AQF_ASSERT(chan_owed_failed,
              defer_i |-> (busy_q[defer_pool_i] && (fail_planes_q[defer_pool_i] != '0)), clk_i,
              rst_ni)
  `AQF_ASSERT(chan_owed_fin, fin_valid_i |-> !owed_q[fin_pool_i], clk_i, rst_ni)

endmodule
