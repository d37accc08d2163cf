// GC relocation slots. Every summary entry takes one of 64 slots before its
// map check goes out, so a check result always finds its slot and never
// waits. A slot then moves through read, send and place, or is freed early
// when its entry is dead. Each outgoing stream picks the lowest pending slot
// into an output register, so valid and data hold until the transfer. An
// uncorrectable read swaps its entry to lost, and the unit is logged from
// that swap's result, only when the entry still held the victim PUA. The
// top ScrubSlots slots never take a victim entry, so a scrub always finds a
// slot even while every victim slot waits for the GC stream. The read of a
// live victim unit, which starts its relocation, waits for the pacing.

`include "aqf_assert.svh"

module aqf_gc_slots
  import aqf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Walked entries. Map entries never reach the slots.
    input  logic               entry_valid_i,
    output logic               entry_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  aqf_gc_pkg::entry_t entry_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Map checks and lost swaps
    output logic     map_req_valid_o,
    input  logic     map_req_ready_i,
    output map_req_t map_req_o,
    input  logic     map_rsp_valid_i,
    // The applied flag of a result is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  map_rsp_t map_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Relocation reads, the handle is added by the caller
    output logic     read_req_valid_o,
    input  logic     read_req_ready_i,
    output die_req_t read_req_o,
    input  handle_t  read_handle_i,
    input  logic     read_cpl_valid_i,
    // Completions only add status, spare and context
    /* verilator lint_off UNUSEDSIGNAL */
    input  die_cpl_t read_cpl_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Paced relocations, started by their read and ended by their swap
    // result, a failed read or a drop
    input  logic       reloc_ok_i,
    output logic       reloc_start_o,
    output logic [1:0] reloc_ends_o,

    // Units to the allocator and their swap results
    output logic     unit_valid_o,
    input  logic     unit_ready_i,
    output gc_unit_t unit_o,
    input  logic     unit_drop_i,
    input  logic     place_rsp_valid_i,
    // A swap result frees its slot whether it was applied or not
    /* verilator lint_off UNUSEDSIGNAL */
    input  map_rsp_t place_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Handle releases
    output logic    release_valid_o,
    input  logic    release_ready_i,
    output handle_t release_handle_o,

    // Lost units, one pulse per lost swap that took effect
    output logic      lost_valid_o,
    output pua_t      lost_pua_o,
    output host_lpn_t lost_lpn_o,

    // A victim unit whose summary and spare are both unreadable
    output logic unknown_o,

    output logic victim_empty_o,
    output logic scrub_empty_o
);

  import aqf_gc_pkg::*;

  localparam int unsigned Slots = RelocationSlots;
  localparam int unsigned VictimSlots = Slots - ScrubSlots;
  localparam logic [Slots-1:0] VictimMask = {{ScrubSlots{1'b0}}, {VictimSlots{1'b1}}};

  typedef enum logic [3:0] {
    SlotFree,
    SlotCheckQueued,
    SlotCheckWait,
    SlotReadQueued,
    SlotReadWait,
    SlotSendQueued,
    SlotPlaceWait,
    SlotLostQueued,
    SlotLostCas,
    SlotLostWait,
    SlotReleaseQueued
  } slot_state_e;

  typedef struct packed {
    logic             found;
    relocation_slot_t slot;
  } pick_t;

  function automatic pick_t pick_first(logic [Slots-1:0] pending);
    pick_t pick;
    pick = '0;
    for (int slot = Slots - 1; slot >= 0; slot--) begin
      if (pending[slot]) begin
        pick.found = 1'b1;
        pick.slot  = relocation_slot_t'(slot);
      end
    end
    return pick;
  endfunction

  // Slot table
  slot_state_e             state_q     [Slots];
  slot_state_e             state_d     [Slots];
  offset_t                 offset_q    [Slots];
  lpn_t                    lpn_q       [Slots];
  seq_t                    seq_q       [Slots];
  handle_t                 handle_q    [Slots];
  logic                    spare_q     [Slots];
  superblock_t             sb_q        [Slots];
  logic        [Slots-1:0] scrub_vec;

  logic        [Slots-1:0] free_vec;
  logic        [Slots-1:0] check_vec;
  logic        [Slots-1:0] cas_vec;
  logic        [Slots-1:0] read_vec;
  logic        [Slots-1:0] send_vec;
  logic        [Slots-1:0] release_vec;

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      free_vec[slot] = (state_q[slot] == SlotFree);
      check_vec[slot] = (state_q[slot] == SlotCheckQueued);
      cas_vec[slot] = (state_q[slot] == SlotLostCas);
      read_vec[slot] = (state_q[slot] == SlotReadQueued);
      send_vec[slot] = (state_q[slot] == SlotSendQueued);
      release_vec[slot] = (state_q[slot] == SlotLostQueued) || (state_q[slot] == SlotReleaseQueued);
    end
  end

  function automatic pua_t victim_pua(superblock_t superblock, offset_t offset);
    return pua_t'({superblock, offset});
  endfunction

  function automatic pua_t slot_pua(relocation_slot_t slot);
    return victim_pua(sb_q[slot], offset_q[slot]);
  endfunction

  // Entry intake. A victim entry takes the lowest free slot below the scrub
  // reserve. A scrub entry takes a reserve slot first, by picking over the
  // free flags rotated so that the reserve comes lowest, and then any slot.
  pick_t             entry_pick;
  pick_t             victim_pick;
  pick_t             scrub_rotated_pick;
  pick_t             scrub_pick;
  logic  [Slots-1:0] scrub_rotated_free;
  logic              entry_take;

  assign victim_pick = pick_first(free_vec & VictimMask);
  assign scrub_rotated_free = {free_vec[VictimSlots-1:0], free_vec[Slots-1:VictimSlots]};
  assign scrub_rotated_pick = pick_first(scrub_rotated_free);

  always_comb begin
    scrub_pick      = scrub_rotated_pick;
    scrub_pick.slot = scrub_rotated_pick.slot + relocation_slot_t'(VictimSlots);
  end

  assign entry_pick    = entry_i.scrub ? scrub_pick : victim_pick;
  assign entry_ready_o = entry_pick.found;
  assign entry_take    = entry_valid_i && entry_ready_o;

  // Map requests, lost swaps first
  logic             map_valid_q;
  map_req_t         map_req_q;
  logic             map_load;
  pick_t            cas_pick;
  pick_t            check_pick;
  logic             map_from_cas;
  relocation_slot_t map_slot;

  assign map_load     = !map_valid_q || map_req_ready_i;
  assign cas_pick     = pick_first(cas_vec);
  assign check_pick   = pick_first(check_vec);
  assign map_from_cas = cas_pick.found;
  assign map_slot     = map_from_cas ? cas_pick.slot : check_pick.slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_valid_q <= 1'b0;
      map_req_q   <= '0;
    end else if (map_load) begin
      map_valid_q <= cas_pick.found || check_pick.found;
      if (map_from_cas) begin
        map_req_q <= '{
            op: MapCas,
            lpn: lpn_q[map_slot],
            new_entry: MapLost,
            expected: pua_to_entry(slot_pua(map_slot)),
            ctx: map_ctx_t'({MapKindLost, map_slot})
        };
      end else if (check_pick.found) begin
        map_req_q <= '{
            op: MapLookup,
            lpn: lpn_q[map_slot],
            new_entry: '0,
            expected: '0,
            ctx: map_ctx_t'({MapKindCheck, map_slot})
        };
      end
    end
  end

  assign map_req_valid_o = map_valid_q;
  assign map_req_o       = map_req_q;

  // Map results
  map_ctx_kind_e    rsp_kind;
  relocation_slot_t rsp_slot;
  logic             rsp_live;

  assign rsp_kind = map_ctx_kind_e'(map_rsp_i.ctx[RelocationSlotWidth+:MapCtxKindWidth]);
  assign rsp_slot = relocation_slot_t'(map_rsp_i.ctx);
  assign rsp_live = (map_rsp_i.old_entry == pua_to_entry(slot_pua(rsp_slot)));

  // Relocation reads
  logic             read_valid_q;
  relocation_slot_t read_slot_q;
  die_req_t         read_req_q;
  logic             read_load;
  pick_t            read_pick;
  pua_t             read_pua;

  // A victim unit read from its summary waits for the pacing. Spare reads,
  // which come before the map check, and scrubs never wait.
  logic [Slots-1:0] spare_vec;
  logic [Slots-1:0] unpaced_vec;
  logic [Slots-1:0] paced_q;

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      spare_vec[slot] = spare_q[slot];
    end
  end

  assign unpaced_vec = scrub_vec | spare_vec;

  assign read_load = !read_valid_q || read_req_ready_i;
  assign read_pick = pick_first(read_vec & (reloc_ok_i ? '1 : unpaced_vec));
  assign read_pua  = slot_pua(read_pick.slot);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_slot_q  <= '0;
      read_req_q   <= '0;
    end else if (read_load) begin
      read_valid_q <= read_pick.found;
      read_slot_q <= read_pick.slot;
      read_req_q <= '{
          cls: ClassGcRead,
          die: read_pua.die,
          planes: plane_mask_t'(1) << read_pua.plane,
          block: read_pua.superblock,
          page: read_pua.page,
          unit: read_pua.unit,
          count: count_t'(1),
          to_host: 1'b0,
          handle: '0,
          ctx:
          die_ctx_t
          '(
          {spare_q[read_pick.slot] ? DieKindSpare : DieKindRelocation, read_pick.slot}
          )
      };
    end
  end

  assign read_req_valid_o = read_valid_q;
  assign read_req_o       = read_req_q;

  // Read completions
  relocation_slot_t cpl_slot;
  logic             cpl_pass;
  logic             cpl_pad;

  assign cpl_slot = relocation_slot_t'(read_cpl_i.ctx);
  assign cpl_pass = (read_cpl_i.status == FlashPass);
  assign cpl_pad  = (read_cpl_i.lpn == PadLpn);

  // Units to the allocator
  logic     unit_valid_q;
  gc_unit_t unit_q;
  logic     unit_load;
  pick_t    send_pick;

  assign unit_load = !unit_valid_q || unit_ready_i;
  assign send_pick = pick_first(send_vec);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unit_valid_q <= 1'b0;
      unit_q       <= '0;
    end else if (unit_load) begin
      unit_valid_q <= send_pick.found;
      if (send_pick.found) begin
        unit_q <= '{
            lpn: lpn_q[send_pick.slot],
            seq: seq_q[send_pick.slot],
            handle: handle_q[send_pick.slot],
            victim: slot_pua(send_pick.slot),
            slot: send_pick.slot
        };
      end
    end
  end

  assign unit_valid_o = unit_valid_q;
  assign unit_o       = unit_q;

  relocation_slot_t place_slot;
  assign place_slot = relocation_slot_t'(place_rsp_i.ctx);

  // Handle releases
  logic    release_valid_q;
  logic    release_scrub_q;
  handle_t release_handle_q;
  logic    release_load;
  pick_t   release_pick;
  logic    release_lost;

  assign release_load = !release_valid_q || release_ready_i;
  assign release_pick = pick_first(release_vec);
  assign release_lost = (state_q[release_pick.slot] == SlotLostQueued);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_valid_q  <= 1'b0;
      release_scrub_q  <= 1'b0;
      release_handle_q <= '0;
    end else if (release_load) begin
      release_valid_q  <= release_pick.found;
      release_scrub_q  <= scrub_vec[release_pick.slot];
      release_handle_q <= handle_q[release_pick.slot];
    end
  end

  assign release_valid_o  = release_valid_q;
  assign release_handle_o = release_handle_q;

  // Lost log. A lost swap whose result holds anything but the victim PUA
  // was beaten by a host write or trim, so no data was lost and nothing is
  // logged. A unit of unknown LPN is never swapped here, the map sweep logs
  // it instead.
  logic lost_taken;

  assign lost_taken = map_rsp_valid_i && (rsp_kind == MapKindLost) && rsp_live;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_valid_o <= 1'b0;
      lost_pua_o   <= '0;
      lost_lpn_o   <= '0;
    end else begin
      lost_valid_o <= lost_taken;
      lost_pua_o   <= slot_pua(rsp_slot);
      lost_lpn_o   <= host_lpn_t'(map_rsp_i.lpn);
    end
  end

  // Paced relocations in flight
  logic reloc_start;
  logic place_end;
  logic fail_end;
  logic drop_end;

  assign reloc_start = read_load && read_pick.found && !unpaced_vec[read_pick.slot];
  assign place_end   = place_rsp_valid_i && paced_q[place_slot];
  assign fail_end    = read_cpl_valid_i && !cpl_pass && paced_q[cpl_slot];
  assign drop_end    = unit_valid_q && unit_ready_i && unit_drop_i && paced_q[unit_q.slot];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      paced_q <= '0;
    end else begin
      if (place_end) begin
        paced_q[place_slot] <= 1'b0;
      end
      if (fail_end) begin
        paced_q[cpl_slot] <= 1'b0;
      end
      if (drop_end) begin
        paced_q[unit_q.slot] <= 1'b0;
      end
      if (reloc_start) begin
        paced_q[read_pick.slot] <= 1'b1;
      end
    end
  end

  assign reloc_start_o = reloc_start;
  assign reloc_ends_o  = 2'(place_end) + 2'(fail_end) + 2'(drop_end);

  // Slot state. Every event moves a different slot, because each state has
  // exactly one event that leaves it.
  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      state_d[slot] = state_q[slot];
    end

    if (entry_take) begin
      state_d[entry_pick.slot] = entry_i.spare ? SlotReadQueued : SlotCheckQueued;
    end

    if (map_load && (cas_pick.found || check_pick.found)) begin
      state_d[map_slot] = map_from_cas ? SlotLostWait : SlotCheckWait;
    end

    if (map_rsp_valid_i) begin
      if (rsp_kind == MapKindLost) begin
        state_d[rsp_slot] = SlotFree;
      end else if (spare_q[rsp_slot]) begin
        state_d[rsp_slot] = rsp_live ? SlotSendQueued : SlotReleaseQueued;
      end else begin
        state_d[rsp_slot] = rsp_live ? SlotReadQueued : SlotFree;
      end
    end

    if (read_load && read_pick.found) begin
      state_d[read_pick.slot] = SlotReadWait;
    end

    if (read_cpl_valid_i) begin
      if (!cpl_pass) begin
        state_d[cpl_slot] = SlotLostQueued;
      end else if (!spare_q[cpl_slot]) begin
        state_d[cpl_slot] = SlotSendQueued;
      end else begin
        state_d[cpl_slot] = cpl_pad ? SlotReleaseQueued : SlotCheckQueued;
      end
    end

    if (unit_load && send_pick.found) begin
      state_d[send_pick.slot] = SlotPlaceWait;
    end

    if (place_rsp_valid_i) begin
      state_d[place_slot] = SlotFree;
    end

    // A unit that the allocator could not place stays at its old PUA
    if (unit_valid_q && unit_ready_i && unit_drop_i) begin
      state_d[unit_q.slot] = SlotReleaseQueued;
    end

    if (release_load && release_pick.found) begin
      state_d[release_pick.slot] = (release_lost && !spare_q[release_pick.slot]) ?
          SlotLostCas : SlotFree;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int slot = 0; slot < Slots; slot++) begin
        state_q[slot] <= SlotFree;
      end
    end else begin
      for (int slot = 0; slot < Slots; slot++) begin
        state_q[slot] <= state_d[slot];
      end
    end
  end

  // Slot data
  always_ff @(posedge clk_i) begin
    if (entry_take) begin
      offset_q[entry_pick.slot] <= entry_i.offset;
      spare_q[entry_pick.slot]  <= entry_i.spare;
      lpn_q[entry_pick.slot]    <= entry_i.lpn;
      sb_q[entry_pick.slot]     <= entry_i.superblock;
    end
    if (read_cpl_valid_i && cpl_pass) begin
      lpn_q[cpl_slot] <= lpn_t'(read_cpl_i.lpn);
      seq_q[cpl_slot] <= read_cpl_i.seq;
    end
    if (read_req_valid_o && read_req_ready_i) begin
      handle_q[read_slot_q] <= read_handle_i;
    end
  end

  // Owner of each slot, kept in flops with reset because the empty flags
  // read every slot's owner
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_vec <= '0;
    end else if (entry_take) begin
      scrub_vec[entry_pick.slot] <= entry_i.scrub;
    end
  end

  assign victim_empty_o = ((free_vec | scrub_vec) == '1) && !(release_valid_q && !release_scrub_q);
  assign scrub_empty_o = ((free_vec | ~scrub_vec) == '1) && !(release_valid_q && release_scrub_q);

  // An unreadable spare leaves a victim unit whose LPN nobody knows
  assign unknown_o = read_cpl_valid_i && !cpl_pass && spare_q[cpl_slot] && !scrub_vec[cpl_slot];

  // A paced relocation holds its slot from the read to its end
  `AQF_ASSERT(gc_slots_paced_busy, (paced_q & free_vec) == '0, clk_i, rst_ni)
  `AQF_ASSERT(gc_slots_paced_victim, (paced_q & scrub_vec) == '0, clk_i, rst_ni)

  // A reserve slot is free or holds a scrub entry
  `AQF_ASSERT(gc_slots_scrub_reserve, (free_vec | scrub_vec | VictimMask) == '1, clk_i, rst_ni)
  `AQF_ASSERT(
      gc_slots_scrub_taken,
      (entry_valid_i && entry_i.scrub && ((free_vec & ~VictimMask) != '0)) |-> entry_ready_o,
      clk_i, rst_ni)

  // Every result and completion must find its slot waiting for it
  `AQF_ASSERT(
      gc_slots_map_rsp_state,
      map_rsp_valid_i |-> (state_q[rsp_slot] == ((rsp_kind == MapKindLost) ? SlotLostWait : SlotCheckWait)),
      clk_i, rst_ni)
  `AQF_ASSERT(gc_slots_map_rsp_kind,
              map_rsp_valid_i |-> (rsp_kind inside {MapKindCheck, MapKindLost}), clk_i, rst_ni)
  `AQF_ASSERT(gc_slots_cpl_state, read_cpl_valid_i |-> (state_q[cpl_slot] == SlotReadWait), clk_i,
              rst_ni)
  `AQF_ASSERT(gc_slots_cpl_status,
              read_cpl_valid_i |-> (read_cpl_i.status inside {FlashPass, FlashUncorrectable}),
              clk_i, rst_ni)
  `AQF_ASSERT(gc_slots_lost_from_swap, lost_valid_o |-> $past(lost_taken), clk_i, rst_ni)
  `AQF_ASSERT(gc_slots_lost_lpn, lost_taken |-> (map_rsp_i.lpn == lpn_q[rsp_slot]), clk_i, rst_ni)
  `AQF_ASSERT(gc_slots_place_state, place_rsp_valid_i |-> (state_q[place_slot] == SlotPlaceWait),
              clk_i, rst_ni)
  `AQF_ASSERT(gc_slots_drop_state,
              (unit_valid_q && unit_ready_i && unit_drop_i) |-> (state_q[unit_q.slot] == SlotPlaceWait),
              clk_i, rst_ni)
  `AQF_ASSERT_HANDSHAKE(gc_slots_map, map_req_valid_o, map_req_ready_i, map_req_o, clk_i, rst_ni)
  `AQF_ASSERT_HANDSHAKE(gc_slots_read, read_req_valid_o, read_req_ready_i, read_req_o, clk_i,
                        rst_ni)
  `AQF_ASSERT_HANDSHAKE(gc_slots_unit, unit_valid_o, unit_ready_i, unit_o, clk_i, rst_ni)
  `AQF_ASSERT_HANDSHAKE(gc_slots_release, release_valid_o, release_ready_i, release_handle_o,
                        clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(gc_slots_valids_known, {
                    map_req_valid_o, read_req_valid_o, unit_valid_o, release_valid_o, lost_valid_o,
                    entry_ready_o, victim_empty_o, scrub_empty_o, unknown_o}, clk_i, rst_ni)

endmodule
