// Unit testbench of the GC engine with models of its neighbours

`timescale 1ns / 1ps

module tb_gc;
  import aqf_pkg::*;

  localparam int unsigned PlacedCountWidth = 32;
  localparam int unsigned BalanceWidth = 2 * ValidCountWidth + 2;
  localparam int unsigned TargetSuperblock = Superblocks - 4;
  localparam int unsigned MapResults = 16;
  localparam int unsigned BlockEntries = SummaryEntries;
  // Slots a victim may hold, the rest are kept for scrubs
  localparam int unsigned ModelScrubSlots = 4;
  localparam int unsigned ModelVictimSlots = RelocationSlots - ModelScrubSlots;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.5 clk = ~clk;

  // DUT ports
  cfg_t                                     cfg;
  superblock_count_t                        free_count;
  logic                                     victim_req_valid;
  logic                                     victim_req_ready;
  logic                                     victim_valid;
  logic                                     victim_ready;
  victim_t                                  victim;
  logic                                     erase_req_valid;
  logic                                     erase_req_ready;
  superblock_t                              erase_req;
  logic                                     erase_done_valid;
  logic                                     erase_done_ready;
  erase_done_t                              erase_done;
  logic                                     die_req_valid;
  logic                                     die_req_ready;
  die_req_t                                 die_req;
  logic                                     die_cpl_valid;
  logic                                     die_cpl_ready;
  die_cpl_t                                 die_cpl;
  logic                                     map_req_valid;
  logic                                     map_req_ready;
  map_req_t                                 map_req;
  logic                                     map_rsp_valid;
  logic                                     map_rsp_ready;
  map_rsp_t                                 map_rsp;
  logic                                     place_rsp_valid;
  logic                                     place_rsp_ready;
  map_rsp_t                                 place_rsp;
  logic                                     gc_unit_valid;
  logic                                     gc_unit_ready;
  gc_unit_t                                 gc_unit;
  logic                                     host_pace_ok;
  logic                                     host_want;
  logic                                     host_taken;
  logic                                     gc_placed;
  logic              [PlacedCountWidth-1:0] gc_durable;
  logic              [PlacedCountWidth-1:0] gc_placed_total;
  logic                                     fence_flip;
  logic                                     fence_drained;
  logic                                     buf_cmd_valid;
  logic                                     buf_cmd_ready;
  buf_cmd_t                                 buf_cmd;
  logic                                     buf_rsp_valid;
  logic                                     buf_rsp_ready;
  buf_rsp_t                                 buf_rsp;
  logic                                     own_valid;
  logic                                     own_ready;
  handle_t                                  own_handle;
  logic                                     gc_active;
  valid_count_t                             victim_valid_count;
  valid_count_t                             victim_units;
  logic signed       [    BalanceWidth-1:0] balance;
  logic                                     lost_valid;
  pua_t                                     lost_pua;
  host_lpn_t                                lost_lpn;
  logic                                     enable;
  logic                                     stop;
  logic                                     format;
  logic                                     gc_drop;
  logic                                     victim_avail;
  logic                                     data_release;
  logic                                     scrub_valid;
  logic                                     scrub_ready;
  superblock_t                              scrub_sb;
  die_t                                     scrub_die;
  plane_mask_t                              scrub_planes;
  handle_t                                  scrub_handles        [Planes][SummaryHandles];
  page_t                                    scrub_pages          [Planes];
  logic                                     scrub_done;
  logic                                     scrub_hold;

  aqf_gc u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .cfg_i               (cfg),
      .free_count_i        (free_count),
      .enable_i            (enable),
      .hold_i              (1'b0),
      .scrub_hold_i        (scrub_hold),
      .stop_i              (stop),
      .format_i            (format),
      .host_offered_i      (host_want),
      .quiet_o             (),
      .victim_req_valid_o  (victim_req_valid),
      .victim_req_ready_i  (victim_req_ready),
      .victim_valid_i      (victim_valid),
      .victim_ready_o      (victim_ready),
      .victim_i            (victim),
      .victim_avail_i      (victim_avail),
      // The map victim context has its own bench (tb_gc_map)
      .map_closed_count_i    ('0),
      .map_victim_req_valid_o(),
      .map_victim_req_ready_i(1'b0),
      .map_victim_valid_i    (1'b0),
      .map_victim_ready_o    (),
      .map_victim_i          ('0),
      .map_victim_zero_i     (1'b0),
      .dir_req_valid_o       (),
      .dir_req_ready_i       (1'b0),
      .dir_req_page_o        (),
      .dir_rsp_valid_i       (1'b0),
      .dir_rsp_i             ('0),
      .load_dirty_valid_o    (),
      .load_dirty_ready_i    (1'b0),
      .load_dirty_page_o     (),
      .map_placed_i          (1'b0),
      .map_flush_o           (),
      .erase_req_valid_o   (erase_req_valid),
      .erase_req_ready_i   (erase_req_ready),
      .erase_req_o         (erase_req),
      .erase_done_valid_i  (erase_done_valid),
      .erase_done_ready_o  (erase_done_ready),
      .erase_done_i        (erase_done),
      .die_req_valid_o     (die_req_valid),
      .die_req_ready_i     (die_req_ready),
      .die_req_o           (die_req),
      .die_cpl_valid_i     (die_cpl_valid),
      .die_cpl_ready_o     (die_cpl_ready),
      .die_cpl_i           (die_cpl),
      .map_req_valid_o     (map_req_valid),
      .map_req_ready_i     (map_req_ready),
      .map_req_o           (map_req),
      .map_rsp_valid_i     (map_rsp_valid),
      .map_rsp_ready_o     (map_rsp_ready),
      .map_rsp_i           (map_rsp),
      .place_rsp_valid_i   (place_rsp_valid),
      .place_rsp_ready_o   (place_rsp_ready),
      .place_rsp_i         (place_rsp),
      .gc_unit_valid_o     (gc_unit_valid),
      .gc_unit_ready_i     (gc_unit_ready),
      .gc_unit_o           (gc_unit),
      .gc_drop_i           (gc_drop),
      .host_pace_ok_o      (host_pace_ok),
      .host_taken_i        (host_taken),
      .gc_placed_i         (gc_placed),
      .gc_durable_i        (gc_durable),
      .gc_placed_total_i   (gc_placed_total),
      .read_fence_flip_o   (fence_flip),
      .read_fence_drained_i(fence_drained),
      .buf_cmd_valid_o     (buf_cmd_valid),
      .buf_cmd_ready_i     (buf_cmd_ready),
      .buf_cmd_o           (buf_cmd),
      .buf_rsp_valid_i     (buf_rsp_valid),
      .buf_rsp_ready_o     (buf_rsp_ready),
      .buf_rsp_i           (buf_rsp),
      .own_valid_i         (own_valid),
      .own_ready_o         (own_ready),
      .own_handle_i        (own_handle),
      .gc_data_release_i   (data_release),
      .scrub_valid_i       (scrub_valid),
      .scrub_ready_o       (scrub_ready),
      .scrub_superblock_i  (scrub_sb),
      .scrub_die_i         (scrub_die),
      .scrub_planes_i      (scrub_planes),
      .scrub_handles_i     (scrub_handles),
      .scrub_pages_i       (scrub_pages),
      .scrub_done_o        (scrub_done),
      .gc_active_o         (gc_active),
      .victim_valid_count_o(victim_valid_count),
      .victim_units_o      (victim_units),
      .credit_balance_o    (balance),
      .lost_valid_o        (lost_valid),
      .lost_pua_o          (lost_pua),
      .lost_lpn_o          (lost_lpn)
  );

  // Test controls
  string  test_name;
  int     seed;
  longint cycle;
  int     errors;
  int     ready_pct;
  int     read_min;
  int     read_max;
  int     host_pct;
  int     overwrite_pct;
  int     host_per_sb;
  int     paced_starts;

  function automatic void error(string msg);
    errors++;
    if (errors < 40) $display("[%0d] ERROR %s", cycle, msg);
  endfunction

  function automatic bit chance(int pct);
    return int'($urandom % 100) < pct;
  endfunction

  function automatic int between(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  // Victims offered by the block manager model
  typedef struct {
    int          sb;
    bit          wear;
    block_mask_t retired;
    block_mask_t bad_summary;
    int          live_pct;
    // Live share and retired blocks of the greedy root when offered as a
    // wear-leveling victim
    int          pair_pct;
    int          pair_retired;
    int          pad_pct;
    int          ucor_pct;
    bit          double_fault;
    bit          built;
  } victim_plan_t;

  victim_plan_t plans        [$];
  victim_plan_t taken        [$];  // handed to the DUT, not yet erased
  int           victims_done;

  // Flash and map models, keyed by PUA or LPN
  map_entry_t   map_m        [int];
  host_lpn_t    summary_lpn  [int];
  host_lpn_t    spare_lpn    [int];
  seq_t         spare_seq    [int];
  bit           read_ucor    [int];
  int           next_lpn;
  int           next_target;
  int           host_final   [int];

  function automatic int make_pua(int sb, int page, int die, int plane, int unit);
    pua_t pua;
    pua.superblock = superblock_t'(sb);
    pua.page = page_t'(page);
    pua.die = die_t'(die);
    pua.plane = plane_t'(plane);
    pua.unit = unit_t'(unit);
    return int'(pua);
  endfunction

  function automatic int pua_sb(int pua);
    pua_t value = pua_t'(pua);
    return int'(value.superblock);
  endfunction

  function automatic int block_of(int pua);
    pua_t value = pua_t'(pua);
    return int'(value.die) * Planes + int'(value.plane);
  endfunction

  // Relocation targets and host writes land in superblocks never collected
  function automatic int new_target();
    int per_sb = BlocksPerSuperblock * BlockEntries;
    int sb = TargetSuperblock + (next_target / per_sb) % 4;
    int rest = next_target % per_sb;
    int block = rest / BlockEntries;
    int e = rest % BlockEntries;
    next_target++;
    return make_pua(sb, e / 4, block / Planes, block % Planes, e % 4);
  endfunction

  function automatic map_entry_t map_get(int lpn);
    return map_m.exists(lpn) ? map_m[lpn] : MapUnmapped;
  endfunction

  // Lay out a victim's summaries, spares and map entries, return V
  int duplicate_pct;
  // Host units placed while a victim with every unit valid is collected
  int full_victim_host_units;
  int full_victim_cycles;

  function automatic int build_victim(victim_plan_t plan);
    int live = 0;
    int live_lpns[$];
    for (int block = 0; block < BlocksPerSuperblock; block++) begin
      if (plan.retired[block]) continue;
      for (int e = 0; e < BlockEntries; e++) begin
        int pua = make_pua(plan.sb, e / 4, block / Planes, block % Planes, e % 4);
        int lpn;
        // an unreadable unit under an unreadable summary only when asked for
        read_ucor[pua] = (!plan.bad_summary[block] || plan.double_fault) && chance(plan.ucor_pct);
        if (chance(plan.pad_pct)) begin
          summary_lpn[pua] = PadLpn;
          spare_lpn[pua]   = PadLpn;
          spare_seq[pua]   = '0;
          continue;
        end
        if ((live_lpns.size() > 0) && chance(duplicate_pct)) begin
          // an older copy of an LPN that is live elsewhere in the victim
          lpn = live_lpns[$urandom%live_lpns.size()];
        end else begin
          lpn = next_lpn;
          next_lpn = (next_lpn + 1) % int'(LogicalUnits);
          host_final.delete(lpn);
          if (chance(plan.live_pct)) begin
            map_m[lpn] = map_entry_t'(pua);
            live_lpns.push_back(lpn);
            live++;
          end else begin
            map_m[lpn] = chance(50) ? map_entry_t'(new_target()) : MapUnmapped;
          end
        end
        summary_lpn[pua] = host_lpn_t'(lpn);
        lpn_owner[lpn] = plan.sb;
        lpn_positions[lpn] = lpn_positions.exists(lpn) ? lpn_positions[lpn] + 1 : 1;
        spare_lpn[pua] = host_lpn_t'(lpn);
        spare_seq[pua] = {$urandom, $urandom} | 48'h1;
      end
    end
    return live;
  endfunction

  function automatic int count_into(int sb);
    int count = 0;
    foreach (map_m[lpn]) begin
      if (entry_is_pua(map_m[lpn]) && (pua_sb(int'(map_m[lpn][PuaWidth-1:0])) == sb)) count++;
    end
    return count;
  endfunction

  int lpn_positions[int];

  // Handles: 0 held by GC, 1 in a read, 2 holds data, 3 given to the
  // allocator, 4 released, 5 dropped by a reset
  int handle_state[int];
  bit dropped_handle[int];  // handle of a unit handed back unplaced
  int dropped_count;
  int handle_pua[int];  // unit in the handle, or -1 - block for a summary
  int handle_sb[int];  // superblock of a summary handle
  bit handle_scrub[int];  // summary handle lent by the allocator for a scrub
  int next_handle;
  int scrub_handle_next;
  int scrub_limit[Planes];  // entries of each scrubbed plane the allocator wrote
  int scrub_fail_pages[Planes] = '{default: SummaryPage};

  // Owned-handle shares of the interface specification, counted from the
  // handle states: summaries in the walker, GC data from its relocation or
  // spare read until the slots or the allocator release it, and the stock
  localparam int unsigned ModelWalkerShare = (Dies > 4) ? Dies : 4;
  localparam int unsigned ModelDataShare = RelocationSlots + (2 * Dies + 1) * (3 * Planes * 4);
  int           m_stock;
  int           m_sum;
  int           m_data;
  int           m_data_max;
  int           m_sum_max;

  // Die model
  typedef struct {
    longint   due;
    die_cpl_t cpl;
    int       handle;
    int       slot;
  } pending_cpl_t;
  pending_cpl_t die_pending  [$];
  int           live_seen    [int];
  int           reads_of     [int];
  int           spare_reads  [int];

  // Slot occupancy seen from outside, per slot
  int           slot_use     [int];
  int           slot_owner   [int];
  int           slots_in_use;
  int           slots_max;
  int           lpn_owner    [int];

  // Scrub model, one job at a time
  victim_plan_t scrub_plan;
  bit           scrub_on;
  bit           scrub_want;
  longint       scrub_started;
  longint       scrub_finished;
  bit           scrub_started_in_victim;
  bit           scrub_done_in_victim;
  int           scrubs_done;
  // The GC stream takes no unit while this is set
  bit           stream_hold;
  bit           victim_slots_flagged;
  // Scrub lost records during a map sweep, and slot and sweep records met
  int           scrub_lost_in_sweep;
  int           lost_records_met;

  // Map sweep model
  bit           victim_unknown;
  int           sweep_seen   [int];
  int           sweep_swapped[int];
  int           sweep_lookups;
  int           sweeps_done;

  function automatic bit in_gc(int sb);
    return ((taken.size() > 0) && (sb == taken[$].sb)) || (scrub_on && (sb == scrub_plan.sb));
  endfunction

  function automatic victim_plan_t plan_of(int sb);
    if (scrub_on && (sb == scrub_plan.sb)) return scrub_plan;
    return taken[$];
  endfunction

  function automatic int slots_of(int sb);
    int count = 0;
    foreach (slot_use[k]) if ((slot_use[k] inside {1, 2, 4}) && (slot_owner[k] == sb)) count++;
    return count;
  endfunction

  function automatic void slot_take(int slot, string what, int owner);
    slot_owner[slot] = owner;
    // a slot left ambiguous by a duplicate LPN was freed as dead
    if (slot_use.exists(slot) && slot_use[slot] == 3) slot_drop(slot);
    if (slot_use.exists(slot) && slot_use[slot] != 0) begin
      error($sformatf("slot %0d reused by a %s while busy", slot, what));
    end
    slot_use[slot] = 1;
    slots_in_use++;
    if (slots_in_use > RelocationSlots) error("more than 64 relocations in flight");
    if (slots_in_use > slots_max) slots_max = slots_in_use;
  endfunction

  // A superblock collected again starts with no history
  function automatic void forget_sb(int sb);
    int keys[$];
    foreach (live_seen[k]) if (pua_sb(k) == sb) keys.push_back(k);
    foreach (reads_of[k]) if (pua_sb(k) == sb) keys.push_back(k);
    foreach (spare_reads[k]) if (pua_sb(k) == sb) keys.push_back(k);
    foreach (relocated[k]) if (pua_sb(k) == sb) keys.push_back(k);
    foreach (keys[i]) begin
      live_seen.delete(keys[i]);
      reads_of.delete(keys[i]);
      spare_reads.delete(keys[i]);
      relocated.delete(keys[i]);
    end
  endfunction

  function automatic void slot_drop(int slot);
    if (!slot_use.exists(slot) || slot_use[slot] == 0)
      error($sformatf("slot %0d freed twice", slot));
    slot_use[slot] = 0;
    slots_in_use--;
  endfunction

  // Map model
  typedef struct {
    longint   due;
    map_rsp_t rsp;
  } pending_map_t;
  pending_map_t map_pending[$];
  int           cas_failed;
  int           overwrites;

  // Allocator model
  typedef struct {
    longint   due;
    gc_unit_t unit;
  } pending_place_t;
  pending_place_t place_pending[$];
  typedef struct {
    longint   due;
    map_rsp_t rsp;
    int       sb;
  } pending_rsp_t;
  pending_rsp_t place_rsps    [$];
  longint       pass_due      [$];
  int           unit_sb       [$];
  int           unit_handle   [$];
  int           release_q     [$];
  int           pass_min;
  int           pass_max;
  int           placed_count;
  int           durable_count;
  int           relocated     [int];
  longint       last_swap     [int];

  // Buffer model, responses in command order
  typedef struct {
    longint   due;
    buf_rsp_t rsp;
  } pending_buf_t;
  pending_buf_t buf_pending         [$];
  longint       buf_last_due;

  // Fence model
  longint       flip_time;
  longint       drained_time;
  longint       drain_due;
  bit           fence_low;
  int           fences;

  // Unreadable units: 1 relocation read failed, 2 its lost swap issued,
  // 3 spare read failed (LPN unknown)
  int           unreadable          [int];
  // Lost records due from swaps that took effect in the map model: 1 swap
  // applied, 2 result presented, 3 logged
  int           lost_due            [int];
  int           lost_due_lpn        [int];
  int           lost_seen;
  int           lost_swap_failed;
  int           sweep_swap_failed;
  int           sweep_overwrite_pct;

  // Lost records
  function automatic void lost_record_due(int key, int lpn);
    if (lost_due.exists(key) && (lost_due[key] != 3))
      error($sformatf("unit %0h swapped to lost again before its record", key));
    lost_due[key] = 1;
    lost_due_lpn[key] = lpn;
  endfunction

  function automatic void lost_result(int key);
    if (!lost_due.exists(key) || (lost_due[key] != 1))
      error($sformatf("swap result of %0h, which the map model did not swap to lost", key));
    lost_due[key] = 2;
  endfunction

  // Pacing and watermark model, registers as the specification states them
  logic         m_running;
  logic         m_below;
  logic         m_paced;
  logic         m_host_q;
  logic         m_gc_q;
  longint       m_gain;
  longint       m_cost;
  longint       m_balance;
  logic         s_active;
  logic         s_latch;
  logic         s_host;
  logic         s_gc;
  logic         s_req;
  logic         m_awaiting;
  logic         s_novictim;
  logic         s_enable;
  int           s_free;
  // The free count and the enable as GC registers them, a cycle late
  int           s_free_late;
  logic         s_enable_late;
  logic         s_stop;
  logic         s_format;
  logic         s_erase_done;
  // Collected victims whose erase has not yet added to the free count
  int           m_pending;
  // Relocation pacing: the clamp after a latch, the paced relocations in
  // flight by slot, the idle count of the host and the gate of each cycle
  logic         m_clamp;
  bit           m_paced_slot [RelocationSlots];
  // Pacing counts: the pending pair of a wear-leveling victim, and the
  // counts and steps of the victim latched, registered two cycles later
  logic         s_take;
  logic         s_step;
  bit           m_pair_pending;
  longint       m_pair_valid;
  longint       m_pair_units;
  // Pairs latched, paced again by the next data victim and dropped by a format
  int           pairs_latched;
  int           pairs_reused;
  int           pairs_dropped;
  longint       m_next_valid;
  longint       m_next_units;
  int           floor_clamps;
  int           ceiling_clamps;
  // Block manager model: never two wear-leveling victims in a row
  bit           offer_last_wear;
  int           m_inflight;
  int           m_idle_count;
  logic         s_want;
  logic         s_read_valid;
  logic         s_read_fire;
  logic         s_gate_open;
  logic         s_gate_open_last;
  logic         s_gate_idle;
  int           lead_full_cycles;
  int           above_held_cycles;
  int           idle_starts;
  int           carried_latches;
  int           clamped_latches;
  victim_t      s_victim;
  // Every victim's steps as the credit unit registered them
  typedef struct {
    int     sb;
    bit     wear;
    longint valid;
    longint pair_valid;
    longint pair_units;
    longint units;
    longint reported;
    longint reported_units;
    longint gain;
    longint cost;
    longint ceiling;
  } pace_log_t;
  pace_log_t    pace_log     [$];
  int           pace_low_cycles;
  // Live percentages of the wear-leveling phase, the second victim wearing
  // with a greedy root at 75
  int           wear_plan    [5] = '{75, 100, 75, 40, 10};
  int           pace_between_cycles;
  int           host_units;
  bit           victim_pending;
  longint       victim_due;

  function automatic void model_reset();
    die_pending.delete();
    map_pending.delete();
    place_pending.delete();
    place_rsps.delete();
    buf_pending.delete();
    live_seen.delete();
    reads_of.delete();
    spare_reads.delete();
    relocated.delete();
    slot_use.delete();
    slots_in_use = 0;
    unreadable.delete();
    lost_due.delete();
    lost_due_lpn.delete();
    pass_due.delete();
    unit_sb.delete();
    unit_handle.delete();
    release_q.delete();
    placed_count = 0;
    durable_count = 0;
    m_stock = 0;
    m_sum = 0;
    m_data = 0;
    scrub_on = 1'b0;
    scrub_want = 1'b0;
    victim_unknown = 1'b0;
    sweep_seen.delete();
    sweep_swapped.delete();
    victim_pending = 1'b0;
    fence_low = 1'b0;
    flip_time = 0;
    drained_time = 0;
    // victims in flight are offered again and collected from the start
    while (taken.size() > 0) plans.push_front(taken.pop_back());
    foreach (handle_state[h]) if (handle_state[h] inside {0, 1, 2, 3}) handle_state[h] = 5;
    {m_running, m_below, m_paced, m_host_q, m_gc_q, m_awaiting, s_novictim} = '0;
    m_balance = 0;
    m_pending = 0;
    m_clamp = 1'b0;
    m_paced_slot = '{default: 1'b0};
    {s_take, s_step, m_pair_pending, offer_last_wear} = '0;
    m_pair_valid = 0;
    m_pair_units = 0;
    m_inflight = 0;
    m_idle_count = 0;
    {s_want, s_read_valid, s_read_fire} = '0;
    s_gate_open = 1'b1;
    s_gate_open_last = 1'b1;
    s_gate_idle = 1'b0;
    {s_active, s_latch, s_host, s_gc, s_req, s_erase_done} = '0;
    s_free = int'(free_count);
    s_free_late = s_free;
    {s_enable_late, s_stop, s_format} = '0;
  endfunction

  // The allocator takes a host unit only while pacing lets it
  assign host_taken = host_want && host_pace_ok;

  // Everything the DUT showed before this edge
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) step();
  end

  task automatic step();
    logic   latch;
    logic   done;
    logic   applies;
    logic   novictim;
    logic   gate_open;
    logic   gate_forced;
    logic   gate_lead;
    logic   fresh;
    longint next_balance;
    longint ceiling;
    int     free_sum;

    if (die_cpl_valid && !die_cpl_ready) error("die completion held");
    if (map_rsp_valid && !map_rsp_ready) error("map result held");
    if (place_rsp_valid && !place_rsp_ready) error("swap result held");
    if (buf_rsp_valid && !buf_rsp_ready) error("buffer read data held");

    // Owned handles
    if (own_valid && own_ready) begin
      if (handle_state.exists(int'(own_handle))) error("handle offered twice");
      handle_state[int'(own_handle)] = 0;
      m_stock++;
    end

    // Victims
    latch = victim_valid && victim_ready;
    if (victim_req_valid && !s_req && !m_running) error("victim asked for while GC is stopped");
    if (victim_req_valid && victim_req_ready) begin
      victim_pending = 1'b1;
      victim_due = cycle + between(1, 6);
    end
    if (latch) begin
      if (m_inflight != 0) error($sformatf("victim latched with %0d relocations in flight", m_inflight));
      taken.push_back(plans.pop_front());
      forget_sb(int'(victim.superblock));
      victim_slots_flagged = 1'b0;
      victim_unknown = 1'b0;
      sweep_seen.delete();
      last_swap[int'(victim.superblock)] = cycle;
    end

    // Relocation reads as the slots pick them. A read picked in a cycle
    // shows in the slots' output register in the next, and is paced when it
    // reads a live unit of the victim by its summary entry.
    fresh = u_dut.read_req_valid && (!s_read_valid || s_read_fire);
    if (fresh && (taken.size() > 0) && (int'(u_dut.read_req.block) == taken[$].sb) &&
        (int'(u_dut.read_req.ctx[RelocationSlotWidth+:2]) == 1)) begin
      int slot = int'(relocation_slot_t'(u_dut.read_req.ctx));
      // The block registers its gate, so a start may follow the gate of the
      // cycle before after a change of mode
      if (!s_gate_open && !s_gate_open_last) begin
        error($sformatf("relocation of slot %0d started with pacing closed (balance %0d, in flight %0d, gain %0d, below %0b)",
                        slot, m_balance, m_inflight, m_gain, m_below));
      end
      if (m_paced_slot[slot]) error($sformatf("paced relocation of slot %0d started twice", slot));
      m_paced_slot[slot] = 1'b1;
      m_inflight++;
      paced_starts++;
      if (s_gate_idle) idle_starts++;
    end
    s_read_fire  = u_dut.read_req_valid && u_dut.read_req_ready;
    s_read_valid = u_dut.read_req_valid;

    // Die requests
    if (die_req_valid && die_req_ready) begin
      die_req_t req = die_req;
      pending_cpl_t p;
      int h = int'(req.handle);
      int kind = int'(req.ctx[RelocationSlotWidth+:2]);
      int plane = 0;
      int key;
      for (int k = 0; k < Planes; k++) if (req.planes[k]) plane = k;
      key = make_pua(int'(req.block), int'(req.page), int'(req.die), plane, int'(req.unit));
      if ((req.cls != ClassGcRead) || (req.count != 1) || req.to_host) error("bad die request");
      if ($countones(req.planes) != 1) error("read plane mask not one-hot");
      if (!handle_state.exists(h) || (handle_state[h] != 0))
        error($sformatf("read into handle %0d, not a free GC handle", h));
      if (!in_gc(int'(req.block))) error("read outside the victim and the scrub");
      if (scrub_on && (int'(req.block) == scrub_plan.sb) && (kind == 0))
        error("summary read for a scrub");
      handle_state[h] = 1;
      m_stock--;
      if (kind == 0) m_sum++;
      else m_data++;
      if (m_data > m_data_max) m_data_max = m_data;
      if (m_sum > m_sum_max) m_sum_max = m_sum;
      p.due = cycle + between(read_min, read_max);
      p.handle = h;
      p.slot = -1;
      p.cpl = '0;
      p.cpl.cls = ClassGcRead;
      p.cpl.die = req.die;
      p.cpl.ctx = req.ctx;
      if (kind == 0) begin
        int block = int'(req.die) * Planes + plane;
        if (int'(req.page) != SummaryPage) error("summary read of a data page");
        handle_pua[h] = -1 - block;
        handle_sb[h] = int'(req.block);
        p.cpl.status = taken[$].bad_summary[block] ? FlashUncorrectable : FlashPass;
        p.cpl.lpn = PadLpn;
      end else begin
        handle_pua[h] = key;
        if (!summary_lpn.exists(
                key
            ) || (block_of(
                key
            ) >= BlocksPerSuperblock) || plan_of(int'(req.block)).retired[block_of(
                key
            )]) begin
          error("read of a position the victim does not hold");
        end
        if (kind == 1) begin
          reads_of[key] = reads_of.exists(key) ? reads_of[key] + 1 : 1;
          if (!live_seen.exists(key) || (reads_of[key] > live_seen[key])) begin
            error($sformatf("relocation read of %0h without a live check", key));
          end
        end else begin
          if (!plan_of(int'(req.block)).bad_summary[block_of(key)])
            error("spare read of a block with a good summary");
          spare_reads[key] = spare_reads.exists(key) ? spare_reads[key] + 1 : 1;
          if (spare_reads[key] > 1) error("spare position read twice");
          slot_take(int'(req.ctx[RelocationSlotWidth-1:0]), "spare read", int'(req.block));
        end
        p.slot = int'(req.ctx[RelocationSlotWidth-1:0]);
        p.cpl.status = read_ucor[key] ? FlashUncorrectable : FlashPass;
        p.cpl.lpn = spare_lpn[key];
        p.cpl.seq = spare_seq[key];
        if (read_ucor[key]) unreadable[key] = (kind == 2) ? 3 : 1;
        if (read_ucor[key] && (kind == 2)) victim_unknown = 1'b1;
      end
      die_pending.push_back(p);
    end

    // Map checks and lost swaps, applied in acceptance order
    if (map_req_valid && map_req_ready) begin
      pending_map_t p;
      int lpn = int'(map_req.lpn);
      int slot = int'(map_req.ctx[RelocationSlotWidth-1:0]);
      int kind = int'(map_req.ctx[RelocationSlotWidth+:2]);
      map_entry_t old = map_get(lpn);
      p.due = cycle + between(5, 40);
      p.rsp = '{ctx: map_req.ctx, lpn: map_req.lpn, old_entry: old, applied: 1'b0, failed: 1'b0};
      if (map_req.op == MapLookup) begin
        if (kind == 2) begin
          // map sweep lookup
          if (!victim_unknown) error("map sweep without a unit of unknown LPN");
          if (lpn >= int'(LogicalUnits)) error("map sweep past the last LPN");
          sweep_seen[lpn] = sweep_seen.exists(lpn) ? sweep_seen[lpn] + 1 : 1;
          if (sweep_seen[lpn] > 1) error($sformatf("map sweep looked up LPN %0d twice", lpn));
          sweep_lookups++;
          if (entry_is_pua(old) && (pua_sb(int'(old)) == taken[$].sb) &&
              chance(sweep_overwrite_pct)) begin
            // a host write lands between the sweep's lookup and its swap
            int host = new_target();
            map_m[lpn] = map_entry_t'(host);
            host_final[lpn] = host;
            overwrites++;
          end
        end else if (kind != 0) begin
          error("lookup with a lost context");
        end else if (lpn >= int'(LogicalUnits)) begin
          error($sformatf("check of LPN %0d, past the logical space", lpn));
        end else if (!(slot_use.exists(slot) && slot_use[slot] == 2)) begin
          slot_take(slot, "check", lpn_owner.exists(lpn) ? lpn_owner[lpn] : -1);
        end
        if (kind == 0) slot_use[slot] = 1;
        if ((kind == 0) && entry_is_pua(old) && in_gc(pua_sb(int'(old)))) begin
          live_seen[int'(old)] = live_seen.exists(int'(old)) ? live_seen[int'(old)] + 1 : 1;
          if (chance(overwrite_pct)) begin
            // a host write lands between the check and the swap
            int host = new_target();
            map_m[lpn] = map_entry_t'(host);
            host_final[lpn] = host;
            overwrites++;
          end
        end
      end else if ((map_req.op == MapCas) && (kind == 3)) begin
        // map sweep swap, only of a unit whose summary and spare were both
        // unreadable
        int key = int'(map_req.expected);
        if (map_req.new_entry != MapLost) error("map sweep swap to something other than lost");
        if (!(unreadable.exists(key) && (unreadable[key] == 3) &&
              taken[$].bad_summary[block_of(key)]) || (pua_sb(key) != taken[$].sb)) begin
          error($sformatf("map sweep swap of %0h, whose LPN is known", key));
        end
        if (old == map_req.expected) begin
          map_m[lpn] = MapLost;
          p.rsp.applied = 1'b1;
          sweep_swapped[key] = lpn;
          lost_record_due(key, lpn);
        end else begin
          sweep_swap_failed++;
        end
      end else if (map_req.op == MapCas) begin
        int key = int'(map_req.expected);
        if ((kind != 1) || (map_req.new_entry != MapLost))
          error("bad compare-and-swap on the check port");
        if (!unreadable.exists(key)) begin
          error("lost swap of a unit that read fine");
        end else if (unreadable[key] != 1) begin
          error($sformatf("lost swap of %0h, which has no known LPN or was swapped already", key));
        end else begin
          unreadable[key] = 2;
          if (map_req.lpn != lpn_t'(summary_lpn[key]))
            error($sformatf("lost swap of %0h names LPN %0d", key, lpn));
        end
        if (!(slot_use.exists(slot) && (slot_use[slot] inside {3, 4})))
          slot_take(slot, "lost swap", pua_sb(key));
        slot_use[slot] = 1;
        if (old == map_req.expected) begin
          map_m[lpn] = MapLost;
          p.rsp.applied = 1'b1;
          lost_record_due(key, lpn);
        end else begin
          // the host wrote or trimmed the LPN first, so nothing is logged
          lost_swap_failed++;
        end
      end else begin
        error("map update on the check port");
      end
      map_pending.push_back(p);
    end

    // Lost log, one record per swap to lost that took effect in the model
    if (lost_valid) begin
      int key = int'(lost_pua);
      lost_seen++;
      if (!lost_due.exists(key)) begin
        error($sformatf("lost log of %0h, with no swap to lost that took effect", key));
      end else if (lost_due[key] == 1) begin
        error($sformatf("lost log of %0h before its swap result", key));
      end else if (lost_due[key] == 3) begin
        error($sformatf("unit %0h logged lost twice", key));
      end else begin
        if (lost_lpn != host_lpn_t'(lost_due_lpn[key]))
          error($sformatf("lost log of %0h with LPN %0d, expected %0d", key, lost_lpn,
                          lost_due_lpn[key]));
        lost_due[key] = 3;
      end
    end

    // GC units to the allocator, or handed back unplaced
    if (gc_unit_valid && gc_unit_ready && gc_drop) begin
      int h = int'(gc_unit.handle);
      if (!handle_state.exists(h) || (handle_state[h] != 2) ||
          (handle_pua[h] != int'(gc_unit.victim))) begin
        error($sformatf("dropped GC unit handle %0d does not hold unit %0h", h, gc_unit.victim));
      end
      // The slot may take a new entry once the release is queued
      slot_drop(int'(gc_unit.slot));
      dropped_handle[h] = 1'b1;
      dropped_count++;
    end else if (gc_unit_valid && gc_unit_ready) begin
      pending_place_t p;
      int key = int'(gc_unit.victim);
      int h = int'(gc_unit.handle);
      if (!handle_state.exists(h) || (handle_state[h] != 2) || (handle_pua[h] != key)) begin
        error($sformatf("GC unit handle %0d does not hold unit %0h", h, key));
      end
      handle_state[h] = 3;
      if (relocated.exists(key)) error($sformatf("unit %0h relocated twice", key));
      relocated[key] = 1;
      if ((host_lpn_t'(gc_unit.lpn) != spare_lpn[key]) || (gc_unit.seq != spare_seq[key])) begin
        error("GC unit spare contents wrong");
      end
      if (!(slot_use.exists(
              int'(gc_unit.slot)
          ) && (slot_use[int'(gc_unit.slot)] inside {1, 3, 4}))) begin
        error($sformatf("GC unit on a slot that is not busy (slot %0d state %0d unit %0h victim %0d scrub %0d)",
                        gc_unit.slot, slot_use[int'(gc_unit.slot)], key, taken[$].sb, scrub_on));
      end
      p.due  = cycle + 2;
      p.unit = gc_unit;
      place_pending.push_back(p);
    end

    // Buffer commands
    if (buf_cmd_valid && buf_cmd_ready) begin
      int h = int'(buf_cmd.handle);
      if (buf_cmd.op == BufRead) begin
        pending_buf_t p;
        int block = handle_pua.exists(h) ? -1 - handle_pua[h] : 0;
        int sb = handle_sb.exists(h) ? handle_sb[h] : 0;
        if (!handle_state.exists(h) || (handle_state[h] != 2) || (handle_pua[h] >= 0)) begin
          error("word read of a handle without a summary");
        end
        if (handle_scrub.exists(h) && (int'(buf_cmd.word) * 8 >= scrub_limit[block % Planes])) begin
          error($sformatf("scrub read of summary word %0d of plane %0d, past its %0d written entries",
                          buf_cmd.word, block % Planes, scrub_limit[block % Planes]));
        end
        if (buf_cmd.ctx[BufCtxWidth-1-:2] != BufOwnerGc) error("buffer read context not GC");
        p.rsp = '0;
        p.rsp.op = BufRead;
        p.rsp.ctx = buf_cmd.ctx;
        for (int lane = 0; lane < 8; lane++) begin
          int e = int'(buf_cmd.word) * 8 + lane;
          host_lpn_t value = $urandom;
          if (e < BlockEntries) begin
            value = summary_lpn[make_pua(sb, e/4, block/Planes, block%Planes, e%4)];
          end
          p.rsp.data[lane*32+:32] = value;
        end
        buf_last_due = (buf_last_due >= cycle) ? buf_last_due + 1 : cycle + between(2, 12);
        p.due = buf_last_due;
        buf_pending.push_back(p);
      end else if (buf_cmd.op == BufRelease) begin
        if (!handle_state.exists(h) || !(handle_state[h] inside {0, 2})) begin
          error($sformatf("release of handle %0d not held by GC", h));
        end else begin
          if (handle_state[h] == 2 && dropped_handle.exists(h)) begin
            // The unit stays at its old PUA
            dropped_handle.delete(h);
            m_data--;
          end else if (handle_state[h] == 2 && handle_pua[h] >= 0) begin
            int key = handle_pua[h];
            if (!unreadable.exists(key) && !plan_of(pua_sb(key)).bad_summary[block_of(key)]) begin
              error("release of a relocated unit's data");
            end
            m_data--;
          end else if (handle_state[h] == 2 && !handle_scrub.exists(h)) begin
            m_sum--;
          end else if (handle_state[h] == 0) begin
            error("release of a stock handle");
          end
          handle_state[h] = 4;
        end
      end else begin
        error("unexpected buffer command");
      end
    end

    // Erases
    if (erase_req_valid && erase_req_ready) begin
      int sb = int'(erase_req);
      int into = count_into(sb);
      if ((taken.size() == 0) || (taken[0].sb != sb))
        error($sformatf("erase of %0d, not the oldest collected victim", sb));
      if (into != 0)
        error($sformatf("erase of %0d refused, %0d entries still point into it", sb, into));
      if (!((flip_time > last_swap[sb]) && (drained_time > flip_time)))
        error($sformatf(
              "erase of %0d before the read fence drained (swap %0d flip %0d drained %0d)",
              sb,
              last_swap[sb],
              flip_time,
              drained_time
              ));
      for (int u = durable_count; u < unit_sb.size(); u++) begin
        if (unit_sb[u] == sb) begin
          error("erase before every relocated unit passed");
          break;
        end
      end
      if ((taken.size() > 0) && (taken[0].sb == sb)) begin
        void'(taken.pop_front());
        victims_done++;
      end
    end

    // A victim ends only with every slot free
    done = s_active && !gc_active && !s_latch;
    if (done) begin
      foreach (slot_use[k]) if (slot_use[k] == 3) slot_drop(k);
      if (slots_of(taken[$].sb) != 0)
        error($sformatf("victim finished with %0d slots busy", slots_of(taken[$].sb)));
      if (victim_unknown) begin
        if (sweep_seen.size() != int'(LogicalUnits))
          error($sformatf("map sweep looked up %0d of %0d LPNs", sweep_seen.size(), LogicalUnits));
        sweeps_done++;
      end
    end

    // Scrubs
    if (scrub_valid && scrub_ready) begin
      scrub_on = 1'b1;
      scrub_want = 1'b0;
      scrub_started = cycle;
      scrub_started_in_victim = gc_active;
      forget_sb(scrub_plan.sb);
    end
    if (scrub_done) begin
      int into = 0;
      if (!scrub_on) error("scrub done without a scrub");
      foreach (slot_use[k]) if ((slot_use[k] == 3) && (slot_owner[k] == scrub_plan.sb)) slot_drop(k);
      if (slots_of(scrub_plan.sb) != 0) error("scrub done with slots busy");
      foreach (map_m[lpn]) begin
        if (entry_is_pua(map_m[lpn]) && (pua_sb(int'(map_m[lpn])) == scrub_plan.sb) &&
            !scrub_plan.retired[block_of(int'(map_m[lpn]))]) into++;
      end
      // Units handed back after a fatal map error stay where they are
      if ((into != 0) && !gc_drop)
        error($sformatf("scrub done with %0d entries in the scrubbed blocks", into));
      scrub_on = 1'b0;
      scrub_finished = cycle;
      scrub_done_in_victim = gc_active;
      scrubs_done++;
    end

    // A victim never holds a slot kept for scrubs
    if ((taken.size() > 0) && (slots_of(taken[$].sb) > int'(ModelVictimSlots)) &&
        !victim_slots_flagged) begin
      error($sformatf("victim %0d holds %0d slots, at most %0d", taken[$].sb,
                      slots_of(taken[$].sb), ModelVictimSlots));
      victim_slots_flagged = 1'b1;
    end
    if (lost_valid && scrub_on && (pua_sb(int'(lost_pua)) == scrub_plan.sb) && u_dut.sweep_busy)
      scrub_lost_in_sweep++;
    if (u_dut.u_check.slot_lost_valid_i && u_dut.u_check.sweep_lost_valid) lost_records_met++;

    // Owned-handle shares
    if (m_data > int'(ModelDataShare))
      error($sformatf("GC holds %0d data handles, share %0d", m_data, ModelDataShare));
    if (m_sum > int'(ModelWalkerShare))
      error($sformatf("GC holds %0d summary handles, share %0d", m_sum, ModelWalkerShare));
    if (m_stock + m_sum + m_data > int'(ModelDataShare + ModelWalkerShare))
      error("GC holds more owned handles than its shares");

    // Fence
    if (fence_flip) begin
      flip_time = cycle;
      fence_low = 1'b1;
      drain_due = cycle + between(1, 30);
      fences++;
    end

    // Pacing model, stepped for the previous edge
    applies = m_paced && m_running && !s_novictim;
    m_host_q = s_host && m_below;
    if (!applies) begin
      next_balance = 0;
    end else begin
      if (m_host_q && m_balance < 0)
        error($sformatf("host unit charged to a balance of %0d", m_balance));
      next_balance = m_balance + (m_gc_q ? m_gain : 0) - (m_host_q ? m_cost : 0);
      // The balance never rises above 64 G, and in the edge after a latch
      // it is brought into the new victim's bounds
      if (next_balance > 64 * m_gain) begin
        next_balance = 64 * m_gain;
        if (m_clamp) ceiling_clamps++;
      end else if (m_clamp && next_balance < -m_cost) begin
        next_balance = -m_cost;
        floor_clamps++;
      end
      if (m_clamp && (next_balance != m_balance + (m_gc_q ? m_gain : 0) - (m_host_q ? m_cost : 0)))
        clamped_latches++;
    end
    if (s_step && applies && (m_balance != 0)) carried_latches++;
    m_clamp  = s_step;
    m_gc_q   = s_gc;
    if (s_step) begin
      m_paced = 1'b1;
      // A GC unit earns U - V, but never less than U / 64 + 1
      m_cost  = m_next_valid;
      m_gain  = m_next_units - m_cost;
      if (m_gain < m_next_units / 64 + 1) m_gain = m_next_units / 64 + 1;
      if ((longint'(u_dut.u_credit.gain_q) != m_gain) ||
          (longint'(u_dut.u_credit.cost_q) != -m_cost) ||
          (longint'(u_dut.u_credit.ceiling_q) != 64 * m_gain)) begin
        error($sformatf("victim steps G %0d, -V %0d, 64 G %0d, model G %0d, V %0d",
                        u_dut.u_credit.gain_q, u_dut.u_credit.cost_q, u_dut.u_credit.ceiling_q,
                        m_gain, m_cost));
      end
      if (longint'(victim_valid_count) != m_cost)
        error($sformatf("victim_valid_count_o %0d, model V %0d", victim_valid_count, m_cost));
      if (longint'(victim_units) != m_next_units)
        error($sformatf("victim_units_o %0d, model U %0d", victim_units, m_next_units));
      pace_log[$].reported = longint'(victim_valid_count);
      pace_log[$].reported_units = longint'(victim_units);
      pace_log[$].gain    = longint'(u_dut.u_credit.gain_q);
      pace_log[$].cost    = -longint'(u_dut.u_credit.cost_q);
      pace_log[$].ceiling = longint'(u_dut.u_credit.ceiling_q);
    end else if (!m_running) begin
      m_paced = 1'b0;
    end
    // A wear-leveling victim is paced with the pair, the mean rounded up of
    // its own valid count and the greedy root's and the mean rounded down of
    // their good data units, and so is the next data victim. A reset or a
    // format drops a pending pair, and a format counts as earlier than a
    // victim latched in its cycle.
    if (s_format && m_pair_pending) pairs_dropped++;
    if (s_format) m_pair_pending = 1'b0;
    if (s_latch) begin
      pace_log_t entry;
      if (s_victim.wear) begin
        m_next_valid   = (longint'(s_victim.valid) + longint'(s_victim.pair_valid) + 1) / 2;
        m_next_units   = (longint'(s_victim.units) + longint'(s_victim.pair_units)) / 2;
        m_pair_valid   = m_next_valid;
        m_pair_units   = m_next_units;
        m_pair_pending = 1'b1;
        pairs_latched++;
      end else if (m_pair_pending) begin
        m_next_valid   = m_pair_valid;
        m_next_units   = m_pair_units;
        m_pair_pending = 1'b0;
        pairs_reused++;
      end else begin
        m_next_valid = longint'(s_victim.valid);
        m_next_units = longint'(s_victim.units);
      end
      entry = '{sb: int'(s_victim.superblock), wear: s_victim.wear, valid: longint'(s_victim.valid),
                pair_valid: longint'(s_victim.pair_valid),
                pair_units: longint'(s_victim.pair_units), units: longint'(s_victim.units),
                reported: -1, reported_units: -1, gain: -1, cost: -1, ceiling: -1};
      pace_log.push_back(entry);
    end
    m_balance = next_balance;
    ceiling = 64 * m_gain;
    if (!s_step && (m_balance < -m_cost || m_balance > ceiling))
      error($sformatf("credit balance %0d outside [%0d, %0d]", m_balance, -m_cost, ceiling));
    // The watermarks count a collected victim as free from its collection
    free_sum = s_free_late + m_pending + int'(done);
    if (!s_enable_late || s_stop) m_running = 1'b0;
    else if (free_sum < int'(cfg.gc_start)) m_running = 1'b1;
    else if (free_sum > int'(cfg.gc_stop)) m_running = 1'b0;
    m_below = s_enable_late && (free_sum < int'(cfg.gc_start));
    m_pending = m_pending + int'(done) - int'(s_erase_done);
    if (s_want) m_idle_count = 0;
    else if (m_idle_count < 255) m_idle_count++;
    // No victim in hand or promised and none at the block manager, or the
    // victim in hand in its map sweep. The sweep's window is taken from the
    // checker's busy flag, whose lookups the map port model checks.
    novictim = (!gc_active && !m_awaiting && !victim_avail) || u_dut.sweep_busy;
    if (longint'(balance) != m_balance) begin
      error($sformatf("credit balance %0d, model %0d", balance, m_balance));
      m_balance = longint'(balance);
    end
    if (host_pace_ok != !(m_paced && m_running && !novictim && m_below && (m_balance < 0))) begin
      error("host_pace_ok differs from the model");
    end
    // A paced relocation may start in this cycle only below the start
    // watermark and with the balance and the gain in flight below 64 G
    // GC also runs free one superblock above the reserve
    gate_forced = !(m_paced && m_running && !novictim) ||
                  (int'(free_count) <= int'(cfg.reserve) + 1);
    gate_lead = m_below && (m_balance + longint'(m_inflight) * m_gain < ceiling);
    gate_open = gate_forced || gate_lead || (m_idle_count == 255);
    if (!gate_open && m_below) lead_full_cycles++;
    if (!gate_open && !m_below) above_held_cycles++;
    s_gate_open_last = s_gate_open;
    s_gate_open = gate_open;
    s_gate_idle = !gate_forced && !gate_lead && (m_idle_count == 255);

    // Ends of paced relocations, which count from the next cycle
    if (place_rsp_valid && m_paced_slot[int'(relocation_slot_t'(place_rsp.ctx))]) begin
      m_paced_slot[int'(relocation_slot_t'(place_rsp.ctx))] = 1'b0;
      m_inflight--;
    end
    if (die_cpl_valid && (die_cpl.status != FlashPass) &&
        (int'(die_cpl.ctx[RelocationSlotWidth+:2]) == 1) &&
        m_paced_slot[int'(relocation_slot_t'(die_cpl.ctx))]) begin
      m_paced_slot[int'(relocation_slot_t'(die_cpl.ctx))] = 1'b0;
      m_inflight--;
    end
    if (gc_unit_valid && gc_unit_ready && gc_drop && m_paced_slot[int'(gc_unit.slot)]) begin
      m_paced_slot[int'(gc_unit.slot)] = 1'b0;
      m_inflight--;
    end
    s_want = host_want;

    if (!host_pace_ok) begin
      pace_low_cycles++;
      if (!gc_active) pace_between_cycles++;
      if (!m_paced) error("host paced before any victim");
      if (!m_below) error("host paced at or above the start watermark");
    end

    s_active = gc_active;
    s_step = s_take;
    s_take = s_latch;
    s_latch = latch;
    s_victim = victim;
    s_host = host_taken;
    s_gc = gc_placed;
    s_req = victim_req_valid;
    s_free_late = s_free;
    s_enable_late = s_enable;
    s_free = int'(free_count);
    s_erase_done = erase_done_valid;
    // A fatal map error stops GC as a low enable would
    s_enable = enable;
    s_stop = stop;
    s_format = format;
    s_novictim = novictim;
    if (victim_req_valid && victim_req_ready) m_awaiting = 1'b1;
    if (latch) m_awaiting = 1'b0;
    if (!host_pace_ok && novictim) error("host paced while GC has no victim to collect for");
    if (victim_req_valid && !enable) error("victim asked for before the format");

    drive();
  endtask

  // Inputs for the next cycle
  task automatic drive();
    // Victims
    if (victim_valid && victim_ready) victim_valid <= 1'b0;
    victim_req_ready <= (plans.size() > 0) && chance(ready_pct);
    if (victim_pending && (cycle >= victim_due)) begin
      victim_plan_t plan = plans[0];
      victim_t v;
      v.superblock = superblock_t'(plan.sb);
      v.wear = plan.wear && !offer_last_wear;
      offer_last_wear = v.wear;
      v.retired = plan.retired;
      v.units = valid_count_t'((BlocksPerSuperblock - $countones(plan.retired)) * BlockEntries);
      v.pair_units = v.wear ?
          valid_count_t'((BlocksPerSuperblock - plan.pair_retired) * BlockEntries) : '0;
      v.pair_valid = valid_count_t'(int'(v.pair_units) * plan.pair_pct / 100);
      // a victim offered again after a reset keeps its layout
      if (!plan.built) void'(build_victim(plan));
      plans[0].built = 1'b1;
      v.valid = valid_count_t'(count_into(plan.sb));
      victim_pending = 1'b0;
      victim_valid <= 1'b1;
      victim <= v;
    end

    // Die completions in any order
    die_cpl_valid <= 1'b0;
    for (int i = 0; i < die_pending.size(); i++) begin
      if (die_pending[i].due <= cycle) begin
        pending_cpl_t p = die_pending[i];
        die_cpl_valid <= 1'b1;
        die_cpl <= p.cpl;
        handle_state[p.handle] = 2;
        if (p.slot >= 0 && int'(p.cpl.ctx[RelocationSlotWidth+:2]) == 2) begin
          // a spare read goes on to a check, a pad or unreadable unit is done
          if ((p.cpl.status != FlashPass) || (p.cpl.lpn == PadLpn)) slot_drop(p.slot);
          else slot_use[p.slot] = 2;
        end
        die_pending.delete(i);
        break;
      end
    end
    die_req_ready <= chance(ready_pct);

    // Map results in any order, with result space
    map_rsp_valid <= 1'b0;
    if (map_pending.size() > 0) begin
      int i = int'($urandom % map_pending.size());
      if (map_pending[i].due <= cycle) begin
        map_rsp_t r = map_pending[i].rsp;
        int slot = int'(r.ctx[RelocationSlotWidth-1:0]);
        map_rsp_valid <= 1'b1;
        map_rsp <= r;
        if ((int'(r.ctx[RelocationSlotWidth+:2]) inside {1, 3}) && r.applied) begin
          lost_result(int'(r.old_entry));
        end
        if (int'(r.ctx[RelocationSlotWidth+:2]) >= 2) begin
          // map sweep, no slot
        end else if (int'(r.ctx[RelocationSlotWidth+:2]) == 1) begin
          slot_drop(slot);
        end else if (!(entry_is_pua(r.old_entry) && in_gc(pua_sb(int'(r.old_entry))))) begin
          slot_drop(slot);
        end else begin
          // live, unless the LPN has another position in the victim
          slot_use[slot] = (lpn_positions[int'(r.lpn)] > 1) ? 3 : 4;
        end
        map_pending.delete(i);
      end
    end
    map_req_ready <= chance(ready_pct) && (map_pending.size() < MapResults - 1);

    // Allocator: placement, swap, durability
    gc_unit_ready <= chance(ready_pct) && !stream_hold;
    gc_placed <= 1'b0;
    if ((place_pending.size() > 0) && (place_pending[0].due <= cycle)) begin
      pending_place_t p = place_pending.pop_front();
      pending_rsp_t r;
      int lpn = int'(p.unit.lpn);
      int key = int'(p.unit.victim);
      int target = new_target();
      gc_placed <= 1'b1;
      placed_count++;
      gc_placed_total <= PlacedCountWidth'(placed_count);
      pass_due.push_back(cycle + between(pass_min, pass_max));
      unit_sb.push_back(pua_sb(key));
      unit_handle.push_back(int'(p.unit.handle));
      r.due = cycle + between(2, 20);
      r.sb  = pua_sb(key);
      r.rsp = '{
          ctx: map_ctx_t'(p.unit.slot),
          lpn: lpn_t'(lpn),
          old_entry: map_get(lpn),
          applied: (map_get(lpn) == map_entry_t'(key)),
          failed: 1'b0
      };
      if (r.rsp.applied) map_m[lpn] = map_entry_t'(target);
      else cas_failed++;
      place_rsps.push_back(r);
    end
    place_rsp_valid <= 1'b0;
    for (int i = 0; i < place_rsps.size(); i++) begin
      if (place_rsps[i].due <= cycle) begin
        place_rsp_valid <= 1'b1;
        place_rsp <= place_rsps[i].rsp;
        slot_drop(int'(place_rsps[i].rsp.ctx[RelocationSlotWidth-1:0]));
        last_swap[place_rsps[i].sb] = cycle + 1;
        place_rsps.delete(i);
        break;
      end
    end
    while ((durable_count < pass_due.size()) && (pass_due[durable_count] <= cycle)) begin
      release_q.push_back(unit_handle[durable_count]);
      durable_count++;
    end
    gc_durable  <= PlacedCountWidth'(durable_count);

    // The allocator releases a GC data handle once its program passed, one
    // a cycle
    data_release <= 1'b0;
    if (release_q.size() > 0) begin
      int h = release_q.pop_front();
      if (!handle_state.exists(h) || (handle_state[h] != 3)) begin
        error($sformatf("allocator release of handle %0d it does not hold", h));
      end
      handle_state[h] = 4;
      m_data--;
      data_release <= 1'b1;
    end
    victim_avail <= plans.size() > 0;

    // Host placements, only while the host is not held
    host_want <= chance(host_pct);
    if (gc_active && m_paced && (s_victim.valid == s_victim.units)) begin
      full_victim_cycles++;
      if (host_taken) full_victim_host_units++;
    end
    if (host_taken) begin
      host_units++;
      if ((host_units % host_per_sb) == 0 && free_count > 0) free_count <= free_count - 1'b1;
    end

    // Read fence
    if (fence_low && (cycle >= drain_due)) begin
      fence_low = 1'b0;
      drained_time = cycle + 1;
    end
    fence_drained <= !fence_low && !(fence_flip);

    // Buffer
    buf_cmd_ready <= chance(ready_pct);
    buf_rsp_valid <= 1'b0;
    if ((buf_pending.size() > 0) && (buf_pending[0].due <= cycle)) begin
      buf_rsp_valid <= 1'b1;
      buf_rsp <= buf_pending.pop_front().rsp;
    end
    if (own_valid && own_ready) begin
      next_handle++;
      own_handle <= handle_t'(next_handle);
      own_valid  <= chance(80);
    end else if (!own_valid) begin
      own_valid  <= chance(80);
      own_handle <= handle_t'(next_handle);
    end

    // Scrub offer
    if (scrub_valid && scrub_ready) scrub_valid <= 1'b0;
    else if (scrub_want) scrub_valid <= 1'b1;

    // Erases
    erase_req_ready <= chance(ready_pct);
    // The block manager adds the superblock to its free count in the cycle
    // its answer comes out
    erase_done_valid <= erase_req_valid && erase_req_ready;
    erase_done <= '{superblock: erase_req, passed: 1'b1};
    if (erase_req_valid && erase_req_ready) free_count <= free_count + 1'b1;
  endtask

  task automatic drive_idle();
    victim_req_ready <= 1'b0;
    victim_valid     <= 1'b0;
    victim           <= '0;
    erase_req_ready  <= 1'b0;
    erase_done_valid <= 1'b0;
    erase_done       <= '0;
    die_req_ready    <= 1'b0;
    die_cpl_valid    <= 1'b0;
    die_cpl          <= '0;
    map_req_ready    <= 1'b0;
    map_rsp_valid    <= 1'b0;
    map_rsp          <= '0;
    place_rsp_valid  <= 1'b0;
    place_rsp        <= '0;
    gc_unit_ready    <= 1'b0;
    host_want        <= 1'b0;
    gc_placed        <= 1'b0;
    gc_durable       <= '0;
    gc_placed_total  <= '0;
    fence_drained    <= 1'b1;
    buf_cmd_ready    <= 1'b0;
    buf_rsp_valid    <= 1'b0;
    buf_rsp          <= '0;
    own_valid        <= 1'b0;
    own_handle       <= handle_t'(next_handle);
    victim_avail     <= 1'b0;
    data_release     <= 1'b0;
    scrub_valid      <= 1'b0;
    scrub_hold       <= 1'b0;
    scrub_sb         <= '0;
    scrub_die        <= '0;
    scrub_planes     <= '0;
    scrub_handles    <= '{default: '0};
    scrub_pages      <= '{default: '0};
  endtask

  function automatic victim_plan_t plan(int sb, int live_pct);
    victim_plan_t p;
    p.sb = sb;
    p.wear = 1'b0;
    p.retired = '0;
    p.bad_summary = '0;
    p.live_pct = live_pct;
    p.pair_pct = 0;
    p.pair_retired = 0;
    p.pad_pct = 8;
    p.ucor_pct = 0;
    p.double_fault = 1'b0;
    p.built = 1'b0;
    return p;
  endfunction

  // Lay out one die of a superblock and offer it as a scrub with its
  // summaries in lent handles. Each plane failed at the word line that
  // starts at its page in scrub_fail_pages, SummaryPage for a failed summary
  // program. Entries from there on were never written by the allocator, so
  // they hold stale LPNs past the logical space, and their units are no
  // longer live because the error handler wrote them again elsewhere.
  task automatic start_scrub(int sb, int die, int live_pct, int ucor_pct = 0);
    victim_plan_t p = plan(sb, live_pct);
    p.ucor_pct = ucor_pct;
    p.retired = '1;
    for (int plane = 0; plane < Planes; plane++) p.retired[die*Planes+plane] = 1'b0;
    void'(build_victim(p));
    p.built = 1'b1;
    scrub_plan = p;
    for (int plane = 0; plane < Planes; plane++) begin
      scrub_limit[plane] = scrub_fail_pages[plane] * 4;
      scrub_pages[plane] <= page_t'(scrub_fail_pages[plane]);
      for (int e = scrub_limit[plane]; e < BlockEntries; e++) begin
        int pua = make_pua(sb, e / 4, die, plane, e % 4);
        host_lpn_t lpn = summary_lpn[pua];
        if ((lpn != PadLpn) && (map_get(int'(lpn)) == map_entry_t'(pua))) begin
          int target = new_target();
          map_m[int'(lpn)] = map_entry_t'(target);
          host_final[int'(lpn)] = target;
        end
        summary_lpn[pua] = host_lpn_t'(LogicalUnits + longint'($urandom_range(0, 1 << 20)));
        read_ucor[pua] = 1'b0;
      end
    end
    for (int plane = 0; plane < Planes; plane++) begin
      for (int index = 0; index < SummaryHandles; index++) begin
        int h = scrub_handle_next++;
        handle_state[h] = 2;
        handle_pua[h] = -1 - (die * Planes + plane);
        handle_sb[h] = sb;
        handle_scrub[h] = 1'b1;
        scrub_handles[plane][index] <= handle_t'(h);
      end
    end
    scrub_sb <= superblock_t'(sb);
    scrub_die <= die_t'(die);
    scrub_planes <= '1;
    scrub_want = 1'b1;
  endtask

  // Wait for every planned victim to be erased, or the watchdog
  task automatic run_until_done(longint limit);
    longint start = cycle;
    while ((plans.size() > 0 || taken.size() > 0) && (cycle - start < limit)) @(posedge clk);
    if (plans.size() > 0 || taken.size() > 0) begin
      error($sformatf(
            "watchdog: %0d victims left after %0d cycles", plans.size() + taken.size(), limit));
    end
    repeat (400) @(posedge clk);
  endtask

  // Wait for a count of scrubs to have ended, or flag the limit
  task automatic wait_scrubs(int count, longint limit, string what);
    longint start = cycle;
    while ((scrubs_done < count) && (cycle - start < limit)) @(posedge clk);
    if (scrubs_done < count) error($sformatf("%s: scrub not done after %0d cycles", what, limit));
  endtask

  task automatic reset_pulse(int cycles);
    rst_n <= 1'b0;
    @(posedge clk);
    drive_idle();
    model_reset();
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic final_checks();
    int held = 0;
    foreach (host_final[lpn]) begin
      if (map_get(lpn) != map_entry_t'(host_final[lpn]))
        error($sformatf("host write to LPN %0d lost to a relocation", lpn));
    end
    foreach (unreadable[k])
      if (unreadable[k] == 1) error($sformatf("unreadable unit %0h never swapped to lost", k));
    foreach (lost_due[k])
      if (lost_due[k] != 3) error($sformatf("unit %0h swapped to lost and never logged", k));
    foreach (handle_state[h]) if (handle_state[h] inside {1, 2}) held++;
    if (held != 0) error($sformatf("%0d handles left with data after the last victim", held));
    foreach (slot_use[k]) if (slot_use[k] == 3) slot_drop(k);
    if (slots_in_use != 0) error("slots still busy at the end");
  endtask

  initial begin
    int victims;
    if (!$value$plusargs("test=%s", test_name)) test_name = "directed";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    errors = 0;
    next_handle = 1;
    next_lpn = 0;
    next_target = 0;
    ready_pct = 70;
    read_min = 5;
    read_max = 60;
    host_pct = 30;
    duplicate_pct = 5;
    full_victim_host_units = 0;
    full_victim_cycles = 0;
    overwrite_pct = 5;
    sweep_overwrite_pct = 5;
    lost_swap_failed = 0;
    sweep_swap_failed = 0;
    host_per_sb = 400;
    paced_starts = 0;
    lead_full_cycles = 0;
    above_held_cycles = 0;
    idle_starts = 0;
    carried_latches = 0;
    clamped_latches = 0;
    floor_clamps = 0;
    ceiling_clamps = 0;
    pairs_latched = 0;
    pairs_reused = 0;
    pairs_dropped = 0;
    pass_min = 10;
    pass_max = 300;
    enable = 1'b1;
    stop = 1'b0;
    format = 1'b0;
    gc_drop = 1'b0;
    dropped_count = 0;
    cfg = '0;
    cfg.gc_start = superblock_count_t'(DefaultGcStart);
    cfg.gc_stop = superblock_count_t'(DefaultGcStop);
    free_count = superblock_count_t'(DefaultGcStart - 2);
    scrub_handle_next = 40000;
    stream_hold = 1'b0;
    scrub_lost_in_sweep = 0;
    lost_records_met = 0;
    m_data_max = 0;
    m_sum_max = 0;
    drive_idle();
    model_reset();
    if (test_name == "directed") begin
      // before the format the free count reads 0
      enable = 1'b0;
      free_count = '0;
    end
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    if (test_name == "directed") begin
      victim_plan_t p;
      int host_before;
      // No GC before the format, though the free count is below the start
      // watermark and victims are there
      $display("phase: before the format");
      plans.push_back(plan(1, 60));
      plans.push_back(plan(2, 30));
      repeat (3000) @(posedge clk);
      if (taken.size() != 0) error("victim taken before the format");
      enable <= 1'b1;
      free_count <= superblock_count_t'(DefaultGcStart - 2);

      // Ordinary victims, with duplicates, pads and host overwrites
      $display("phase: ordinary victims");
      run_until_done(200000);

      // GC runs and no superblock is closed, so the host is not paced
      $display("phase: no victim to collect");
      free_count <= superblock_count_t'(DefaultGcStart - 2);
      host_pct = 60;
      host_before = host_units;
      repeat (5000) @(posedge clk);
      if (host_units - host_before < 1000)
        error($sformatf("host placed %0d units while GC had no victim", host_units - host_before));
      host_pct = 30;
      free_count <= superblock_count_t'(DefaultGcStart - 2);

      // GC programs pass slowly, so GC data fills its share and waits for
      // the allocator's releases
      $display("phase: owned-handle shares");
      pass_min = 3000;
      pass_max = 5000;
      m_data_max = 0;
      p = plan(9, 100);
      p.pad_pct = 0;
      plans.push_back(p);
      run_until_done(400000);
      if (m_data_max != int'(ModelDataShare))
        error($sformatf("GC data peaked at %0d handles, share %0d", m_data_max, ModelDataShare));
      if (m_sum_max != int'(ModelWalkerShare))
        error($sformatf("summary reads peaked at %0d handles, share %0d", m_sum_max,
                        ModelWalkerShare));
      pass_min = 10;
      pass_max = 300;

      // A scrub arrives while a slow victim is collected and ends before it
      $display("phase: scrub beside a victim");
      read_min = 300;
      read_max = 500;
      p = plan(10, 100);
      p.pad_pct = 0;
      plans.push_back(p);
      wait (gc_active);
      start_scrub(11, 1, 80);
      run_until_done(400000);
      if (scrubs_done != 1) error("scrub did not finish");
      if (!scrub_started_in_victim || !scrub_done_in_victim)
        error("scrub did not run while the victim was collected");
      read_min = 5;
      read_max = 60;

      // Unreadable units under unreadable summaries leave LPNs unknown, and
      // the map sweep swaps what still points into the victim to lost. Host
      // writes between a sweep lookup and its swap make some swaps fail.
      $display("phase: unknown LPNs and the map sweep");
      sweep_overwrite_pct = 50;
      p = plan(12, 70);
      p.bad_summary = block_mask_t'(5);
      p.double_fault = 1'b1;
      p.ucor_pct = 15;
      plans.push_back(p);
      run_until_done(400000);
      if (sweeps_done != 1) error($sformatf("%0d map sweeps, expected 1", sweeps_done));
      if (sweep_swapped.size() == 0) error("map sweep swapped nothing");
      if (sweep_swap_failed == 0) error("no map sweep swap lost to a host write");
      sweep_overwrite_pct = 5;

      // Every entry live and slow reads, so all slots fill
      $display("phase: slot limit with slow reads");
      read_min = 300;
      read_max = 500;
      slots_max = 0;
      p = plan(3, 100);
      p.pad_pct = 0;
      plans.push_back(p);
      run_until_done(200000);
      if (slots_max != ModelVictimSlots)
        error($sformatf("victim slot limit never reached (%0d of %0d)", slots_max,
                        ModelVictimSlots));
      read_min = 5;
      read_max = 60;

      // The GC stream takes nothing while every victim slot holds a live
      // unit. A scrub of dead entries must still end in the slots kept for
      // scrubs, and a scrub of live units then fills them.
      $display("phase: scrubs while every victim slot waits for the GC stream");
      stream_hold = 1'b1;
      slots_max = 0;
      duplicate_pct = 0;
      overwrite_pct = 0;
      begin
        longint start;
        int scrubs_before;
        scrubs_before = scrubs_done;
        p = plan(14, 100);
        p.pad_pct = 0;
        plans.push_back(p);
        wait (gc_active);
        start = cycle;
        while ((slots_of(14) < int'(ModelVictimSlots)) && (cycle - start < 50000)) @(posedge clk);
        if (slots_of(14) != int'(ModelVictimSlots))
          error($sformatf("victim holds %0d slots with the GC stream stalled", slots_of(14)));
        repeat (2000) @(posedge clk);
        start_scrub(15, 0, 0);
        wait_scrubs(scrubs_before + 1, 20000, "dead scrub with the GC stream stalled");
        start_scrub(16, 3, 100);
        start = cycle;
        while ((slots_in_use < int'(RelocationSlots)) && (cycle - start < 20000)) @(posedge clk);
        if (slots_max != RelocationSlots)
          error($sformatf("victim and scrub held %0d slots with the GC stream stalled", slots_max));
        if (scrubs_done != scrubs_before + 1) error("live scrub ended with the GC stream stalled");
        if (taken.size() == 0 || taken[$].sb != 14) error("victim ended with the GC stream stalled");
        stream_hold = 1'b0;
        wait_scrubs(scrubs_before + 2, 100000, "live scrub after the GC stream went on");
        run_until_done(200000);
      end
      duplicate_pct = 5;
      overwrite_pct = 5;

      // A scrub with unreadable units runs while the victim's map sweep
      // runs, so lost records of the scrub's slots meet those of the sweep
      $display("phase: scrub during a map sweep");
      sweep_overwrite_pct = 20;
      begin
        longint start;
        int scrubs_before;
        int sweeps_before;
        scrubs_before = scrubs_done;
        sweeps_before = sweeps_done;
        p = plan(17, 70);
        p.bad_summary = block_mask_t'(3);
        p.double_fault = 1'b1;
        p.ucor_pct = 15;
        plans.push_back(p);
        start = cycle;
        while (!u_dut.sweep_busy && (cycle - start < 200000)) @(posedge clk);
        if (!u_dut.sweep_busy) error("no map sweep started");
        start_scrub(18, 1, 80, 20);
        wait_scrubs(scrubs_before + 1, 100000, "scrub during a map sweep");
        if (!u_dut.sweep_busy) error("map sweep ended before the scrub");
        run_until_done(400000);
        if (sweeps_done != sweeps_before + 1) error("map sweep did not end");
        if (scrub_lost_in_sweep == 0) error("no lost record of the scrub during the map sweep");
      end
      sweep_overwrite_pct = 5;

      // A scrub offered while the block is quiesced waits for the hold to end
      $display("phase: scrub held while quiesced");
      begin
        int scrubs_before;
        scrubs_before = scrubs_done;
        scrub_hold <= 1'b1;
        start_scrub(19, 2, 60);
        repeat (5000) @(posedge clk);
        if (scrub_on || scrubs_done != scrubs_before) error("scrub started under the hold");
        if (!scrub_valid) error("scrub offer withdrawn under the hold");
        scrub_hold <= 1'b0;
        wait_scrubs(scrubs_before + 1, 100000, "scrub after the hold");
      end

      // Blocks that failed on inner word lines, and one on word line 0 whose
      // scrub has nothing to walk and only releases its summary handles
      $display("phase: scrub below the failed word lines");
      begin
        int scrubs_before;
        scrubs_before = scrubs_done;
        scrub_fail_pages[0] = PagesPerWordline;
        scrub_fail_pages[Planes-1] = 3 * PagesPerWordline;
        start_scrub(19, 2, 80);
        wait_scrubs(scrubs_before + 1, 100000, "scrub below word lines 1 and 3");
        scrub_fail_pages[0] = 0;
        scrub_fail_pages[Planes-1] = 2 * PagesPerWordline;
        start_scrub(20, 0, 90);
        wait_scrubs(scrubs_before + 2, 100000, "scrub below word lines 0 and 2");
        scrub_fail_pages = '{default: SummaryPage};
      end

      // Every unit valid, so a GC unit earns only the floor of U / 64 + 1 and
      // the host still places units while the victim is collected
      $display("phase: all-valid victim");
      duplicate_pct = 0;
      overwrite_pct = 0;
      p = plan(13, 100);
      p.pad_pct = 0;
      plans.push_back(p);
      run_until_done(200000);
      if (full_victim_cycles == 0) error("no victim with every unit valid was paced");
      // Each of the V GC units earns U / 64 + 1 and a host unit costs V, so
      // the victim pays for U / 64 + 1 host units after the first one
      if (full_victim_host_units < int'(s_victim.units) / 64)
        error($sformatf("host placed %0d units in %0d cycles of an all-valid victim of %0d",
                        full_victim_host_units, full_victim_cycles, s_victim.units));
      duplicate_pct = 5;
      overwrite_pct = 5;

      // Relocations follow the host. Below the start watermark GC runs at
      // most 64 G ahead of the balance, at or above it a writing host holds
      // every relocation, and an idle host lets GC finish on its own.
      $display("phase: paced relocations");
      begin
        int held_before;
        int starts_before;
        int idle_before;
        int victims_before;
        duplicate_pct = 0;
        overwrite_pct = 0;
        host_pct = 10;
        free_count <= superblock_count_t'(DefaultGcStart - 2);
        // Half the victim is valid, so it takes more than 64 GC units and a
        // host unit costs about one
        p = plan(21, 50);
        p.pad_pct = 0;
        plans.push_back(p);
        held_before = lead_full_cycles;
        run_until_done(400000);
        if (lead_full_cycles == held_before)
          error("relocations never waited for the host below the start watermark");

        // At the start watermark, with host units that never change it
        host_per_sb = 1 << 30;
        free_count <= superblock_count_t'(DefaultGcStart - 2);
        p = plan(22, 80);
        p.pad_pct = 0;
        plans.push_back(p);
        wait (gc_active);
        repeat (200) @(posedge clk);
        free_count <= superblock_count_t'(DefaultGcStart);
        repeat (10) @(posedge clk);
        if (!m_running || m_below) error("GC not running at the start watermark");
        starts_before = paced_starts;
        held_before = above_held_cycles;
        repeat (20000) @(posedge clk);
        if (paced_starts != starts_before)
          error($sformatf("%0d relocations started at the start watermark while the host wrote",
                          paced_starts - starts_before));
        if (above_held_cycles == held_before) error("no relocation held at the start watermark");
        if (!gc_active) error("victim collected while its relocations were held");

        // The host stops writing and GC finishes the victim
        host_pct = 0;
        idle_before = idle_starts;
        victims_before = victims_done;
        run_until_done(400000);
        if (victims_done == victims_before) error("victim not finished with the host idle");
        if (idle_starts == idle_before) error("no relocation started for an idle host");
        host_per_sb = 400;
        host_pct = 30;
        duplicate_pct = 5;
        overwrite_pct = 5;
        free_count <= superblock_count_t'(DefaultGcStart - 2);
      end

      // Host overwrites between check and swap, some of them ahead of the
      // lost swap of an unreadable unit, which then logs nothing
      $display("phase: host overwrites");
      overwrite_pct = 60;
      p = plan(4, 90);
      p.ucor_pct = 10;
      plans.push_back(p);
      run_until_done(200000);
      if (cas_failed == 0) error("no swap lost to a host overwrite");
      if (lost_swap_failed == 0) error("no lost swap lost to a host overwrite");
      overwrite_pct = 5;

      // Unreadable summaries and units, retired blocks
      $display("phase: unreadable summaries and units");
      p = plan(5, 70);
      p.bad_summary = block_mask_t'(6);
      p.ucor_pct = 6;
      p.retired = block_mask_t'(1) << (BlocksPerSuperblock - 1);
      plans.push_back(p);
      run_until_done(200000);
      if (lost_seen == 0) error("no lost unit logged");

      // An empty victim and a wear-leveling victim whose greedy root has two
      // retired blocks
      $display("phase: empty and wear-leveling victims");
      plans.push_back(plan(6, 0));
      p = plan(7, 95);
      p.wear = 1'b1;
      p.pair_pct = 50;
      p.pair_retired = 2;
      plans.push_back(p);
      run_until_done(200000);

      // A greedy victim that takes the pair left by the wear-leveling one
      // above, a wear-leveling victim with a retired block of its own, a
      // greedy one with its pair, then two greedy ones on their own counts.
      // The host is idle during the first, so the balance reaches its 64 G
      // and the smaller 64 G of the wear-leveling victim lowers it. The host
      // then writes all the time, and the last two victims have smaller V
      // than the one before them, so their -V raises a balance left below it.
      $display("phase: wear-leveling pacing");
      begin
        int first;
        int floor_before;
        int ceiling_before;
        int low_before;
        longint start;
        duplicate_pct = 0;
        overwrite_pct = 0;
        host_pct = 0;
        floor_before = floor_clamps;
        ceiling_before = ceiling_clamps;
        first = pace_log.size();
        free_count <= superblock_count_t'(DefaultGcStart - 2);
        foreach (wear_plan[i]) begin
          p = plan(23 + i, wear_plan[i]);
          p.pad_pct = 0;
          p.wear = (i == 1);
          p.pair_pct = 75;
          if (i == 1) p.retired = block_mask_t'(1) << 2;
          plans.push_back(p);
        end
        start = cycle;
        while (!((taken.size() > 0) && (taken[$].sb == 24)) && (cycle - start < 200000))
          @(posedge clk);
        host_pct = 100;
        low_before = pace_low_cycles;
        while (!((taken.size() > 0) && (taken[$].sb == 25)) && (cycle - start < 400000))
          @(posedge clk);
        if (pace_low_cycles == low_before) error("host never paced during the wear-leveling victim");
        run_until_done(400000);

        if (pace_log.size() != first + 5) begin
          error($sformatf("%0d victims latched in the wear-leveling phase, want 5",
                          pace_log.size() - first));
        end else begin
          pace_log_t earlier;
          longint    pair_count;
          longint    pair_units;
          longint    full;
          full = longint'(BlocksPerSuperblock * BlockEntries);
          earlier = pace_log[first-1];
          if ((earlier.sb != 7) || !earlier.wear) error("victim 7 not latched as wear leveling");
          if ((earlier.pair_units != full - 2 * BlockEntries) || (earlier.units != full))
            error($sformatf("victim 7 carries U %0d and greedy U %0d", earlier.units,
                            earlier.pair_units));
          pair_count = (earlier.valid + earlier.pair_valid + 1) / 2;
          pair_units = (earlier.units + earlier.pair_units) / 2;
          for (int i = 0; i < 5; i++) begin
            pace_log_t entry;
            longint valid;
            longint units;
            longint gain;
            entry = pace_log[first+i];
            if (i == 1) begin
              if ((entry.pair_units != full) || (entry.units != full - BlockEntries) ||
                  (entry.pair_valid != entry.pair_units * 75 / 100))
                error($sformatf("victim %0d carries U %0d, greedy V %0d and U %0d", entry.sb,
                                entry.units, entry.pair_valid, entry.pair_units));
              pair_count = (entry.valid + entry.pair_valid + 1) / 2;
              pair_units = (entry.units + entry.pair_units) / 2;
            end
            valid = (i < 3) ? pair_count : entry.valid;
            units = (i < 3) ? pair_units : entry.units;
            gain = units - valid;
            if (gain < units / 64 + 1) gain = units / 64 + 1;
            $display("victim %0d%s: own V %0d U %0d, greedy V %0d U %0d, paced with V %0d U %0d (registers %0d %0d), G %0d, bounds [%0d, %0d]",
                     entry.sb, entry.wear ? " (wear leveling)" : "", entry.valid, entry.units,
                     entry.pair_valid, entry.pair_units, entry.cost, units, entry.reported,
                     entry.reported_units, entry.gain, -entry.cost, entry.ceiling);
            if (entry.sb != 23 + i) error($sformatf("victim %0d latched in place of %0d", entry.sb, 23 + i));
            if (entry.wear != (i == 1)) error($sformatf("victim %0d has wear flag %0b", entry.sb, entry.wear));
            if ((entry.cost != valid) || (entry.gain != gain) || (entry.ceiling != 64 * gain) ||
                (entry.reported != valid) || (entry.reported_units != units)) begin
              error($sformatf("victim %0d paced with V %0d U %0d (registers %0d %0d), G %0d, 64 G %0d, want %0d, %0d, %0d, %0d",
                              entry.sb, entry.cost, units, entry.reported, entry.reported_units,
                              entry.gain, entry.ceiling, valid, units, gain, 64 * gain));
            end
          end
          if (pace_log[first].reported_units == pace_log[first].units)
            error("victim after a wear-leveling one paced with its own U");
          if (pace_log[first+1].reported_units == pace_log[first+1].units)
            error("wear-leveling victim paced with its own U");
          if (pace_log[first].cost == pace_log[first].valid)
            error("victim after a wear-leveling one paced with its own V");
          if (pace_log[first+2].cost == pace_log[first+2].valid)
            error("victim after a wear-leveling one paced with its own V");
          if (pace_log[first+1].cost >= pace_log[first+1].valid)
            error("wear-leveling victim paced with its own V");
        end
        if (ceiling_clamps == ceiling_before) error("no balance lowered to a new victim's 64 G");
        if (floor_clamps == floor_before) error("no balance raised to a new victim's -V");
        host_pct = 30;
        duplicate_pct = 5;
        overwrite_pct = 5;
      end

      // A format between a wear-leveling victim and the next data victim
      // drops the pending pair, so the next one is paced on its own counts
      $display("phase: format drops a pending pair");
      begin
        int first;
        first = pace_log.size();
        p = plan(9, 100);
        p.wear = 1'b1;
        p.pair_pct = 40;
        p.pair_retired = 1;
        plans.push_back(p);
        run_until_done(200000);
        @(posedge clk);
        format <= 1'b1;
        @(posedge clk);
        format <= 1'b0;
        p = plan(10, 50);
        p.retired = block_mask_t'(3);
        plans.push_back(p);
        run_until_done(200000);
        if (pace_log.size() != first + 2) begin
          error($sformatf("%0d victims latched around the format, want 2", pace_log.size() - first));
        end else begin
          pace_log_t wear_entry;
          pace_log_t after;
          wear_entry = pace_log[first];
          after = pace_log[first+1];
          $display("victim %0d (wear leveling) paced with V %0d U %0d, victim %0d after the format with V %0d U %0d",
                   wear_entry.sb, wear_entry.reported, wear_entry.reported_units, after.sb,
                   after.reported, after.reported_units);
          if (!wear_entry.wear || (wear_entry.reported == wear_entry.valid))
            error("victim 9 not paced as a wear-leveling pair");
          if ((after.reported != after.valid) || (after.reported_units != after.units))
            error("victim after a format paced with the pair left before it");
        end
      end

      // GC stops above the stop watermark and starts again
      $display("phase: start and stop");
      free_count <= superblock_count_t'(DefaultGcStop + 2);
      plans.push_back(plan(8, 60));
      repeat (3000) @(posedge clk);
      if (taken.size() != 0) error("victim taken while GC was stopped");
      free_count <= superblock_count_t'(DefaultGcStart - 1);
      run_until_done(200000);
      if (pace_low_cycles == 0) error("host was never paced");
      if (pace_between_cycles == 0) error("host was never paced between victims");
      if (carried_latches == 0) error("no victim latched on a balance carried over");

      // A fatal map error with a victim in collection and another waiting:
      // pacing ends, the victim is never erased and no other is taken
      $display("phase: stop at a fatal map error");
      begin
        int stopped_sb;
        int erased_before;
        int paced_before;
        int dropped_before;
        int scrubs_before;
        plans.push_back(plan(9, 80));
        plans.push_back(plan(10, 50));
        while (taken.size() == 0) @(posedge clk);
        stopped_sb = taken[$].sb;
        repeat (300) @(posedge clk);
        // The stop reaches the watermark register one edge later. The GC
        // stream finds no superblock from then on, so every unit offered is
        // handed back unplaced.
        stop <= 1'b1;
        gc_drop <= 1'b1;
        repeat (2) @(posedge clk);
        erased_before = victims_done;
        paced_before  = pace_low_cycles;
        repeat (30000) begin
          @(posedge clk);
          if (erase_req_valid && (int'(erase_req) == stopped_sb))
            error($sformatf("erase of %0d asked for after the stop", stopped_sb));
          if (victim_req_valid) error("victim asked for after the stop");
        end
        if (victims_done != erased_before) error("victim erased after the stop");
        if (pace_low_cycles != paced_before)
          error($sformatf("host paced %0d cycles after the stop", pace_low_cycles - paced_before));
        if (taken.size() != 1) error($sformatf("%0d victims taken, want 1", taken.size()));
        if (dropped_count == 0) error("no unit handed back after the stop");
        if (dropped_handle.size() != 0)
          error($sformatf("%0d handed-back units never released", dropped_handle.size()));
        foreach (slot_use[k]) if (slot_use[k] == 3) slot_drop(k);
        if (slots_in_use != 0)
          error($sformatf("%0d slots still busy 30000 cycles after the stop", slots_in_use));
        $display("[%0d] stopped with victim %0d in collection, %0d units handed back", cycle,
                 stopped_sb, dropped_count);

        // Blocks that fail after the stop are still scrubbed with the victim
        // held, and the units the scrub finds are handed back unplaced
        dropped_before = dropped_count;
        scrubs_before  = scrubs_done;
        scrub_fail_pages = '{default: SummaryPage};
        start_scrub(21, 1, 80);
        wait_scrubs(scrubs_before + 1, 100000, "first scrub after the stop");
        start_scrub(22, 2, 60);
        wait_scrubs(scrubs_before + 2, 100000, "second scrub after the stop");
        repeat (400) @(posedge clk);
        if (!gc_active) error("victim no longer held after the scrubs");
        if (dropped_count == dropped_before) error("no scrubbed unit handed back after the stop");
        if (dropped_handle.size() != 0)
          error($sformatf("%0d handed-back scrub units never released", dropped_handle.size()));
        $display("[%0d] %0d scrubs after the stop, %0d scrubbed units handed back", cycle,
                 scrubs_done - scrubs_before, dropped_count - dropped_before);
        taken.delete();
        plans.delete();
      end
    end else begin
      // Random victims, backpressure and resets in mid-traffic
      victims = 14;
      for (int v = 0; v < victims; v++) begin
        victim_plan_t p;
        p = plan(1 + v % (TargetSuperblock - 1), between(0, 100));
        p.pad_pct = between(0, 30);
        p.wear = chance(15);
        p.pair_pct = between(0, 100);
        p.pair_retired = chance(30) ? between(1, 2) : 0;
        p.ucor_pct = chance(30) ? between(1, 8) : 0;
        p.bad_summary = chance(25) ? block_mask_t'($urandom) & block_mask_t'($urandom) : '0;
        p.double_fault = (p.bad_summary != '0) && chance(50);
        if (p.double_fault && (p.ucor_pct == 0)) p.ucor_pct = 5;
        p.retired = chance(25) ? block_mask_t'(1) << ($urandom % BlocksPerSuperblock) : '0;
        plans.push_back(p);
      end
      overwrite_pct = 15;
      sweep_overwrite_pct = 15;
      fork
        begin
          repeat (2) begin
            repeat (between(3000, 9000)) @(posedge clk);
            $display("[%0d] reset in mid-traffic", cycle);
            reset_pulse(between(1, 4));
          end
        end
        begin
          repeat (6) begin
            repeat (between(2000, 12000)) @(posedge clk);
            format <= 1'b1;
            @(posedge clk);
            format <= 1'b0;
          end
        end
        begin
          repeat (40) begin
            repeat (between(500, 2000)) @(posedge clk);
            ready_pct = between(20, 100);
            read_max  = between(10, 400);
            host_pct  = between(0, 90);
          end
        end
      join_none
      run_until_done(2000000);
      disable fork;
    end

    final_checks();
    $display(
        "victims erased %0d, lost %0d (failed lost swaps %0d), failed swaps %0d, overwrites %0d, fences %0d, slots max %0d, paced cycles %0d (%0d between victims), data handles max %0d, sweeps %0d (%0d lookups, %0d swaps, %0d failed), scrubs %0d (%0d lost records during a sweep, %0d met a sweep record), all-valid victim %0d cycles with %0d host units",
        victims_done, lost_seen, lost_swap_failed, cas_failed, overwrites, fences, slots_max,
        pace_low_cycles, pace_between_cycles, m_data_max, sweeps_done, sweep_lookups,
        sweep_swapped.size(), sweep_swap_failed, scrubs_done, scrub_lost_in_sweep,
        lost_records_met, full_victim_cycles,
        full_victim_host_units);
    $display(
        "paced relocations %0d (%0d while the host was idle), lead full %0d cycles, held at or above the start watermark %0d cycles, latches on a carried balance %0d (%0d clamped, %0d to -V, %0d to 64 G)",
        paced_starts, idle_starts, lead_full_cycles, above_held_cycles, carried_latches,
        clamped_latches, floor_clamps, ceiling_clamps);
    $display("wear-leveling pairs latched %0d, paced again by the next data victim %0d, dropped by a format %0d",
             pairs_latched, pairs_reused, pairs_dropped);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
