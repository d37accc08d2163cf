// Unit testbench of the write allocator at the small geometry

`timescale 1ns / 1ps

module tb_alloc;
  import aqf_pkg::*;
  import aqf_alloc_pkg::PoolSlots;
  import aqf_alloc_pkg::PoolReserve;

  localparam handle_t PadHandle = 16'h7FFF;
  localparam handle_t OwnBase = 16'h4000;
  localparam int unsigned Watchdog = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  // Knobs
  string test_name;
  int unsigned seed;
  int unsigned host_units;
  int unsigned gc_every;
  int unsigned pressure;
  int unsigned retire_rate;
  int unsigned fence_rate;
  int unsigned fail_rate;
  int unsigned lookup_rate;
  int unsigned late_rate;
  int unsigned reset_at;
  int unsigned errors = 0;
  longint unsigned cycle = 0;

  // DUT ports
  cfg_t cfg;
  logic init_done, idle;
  logic host_unit_valid, host_unit_ready;
  host_unit_t host_unit;
  logic gc_unit_valid, gc_unit_ready;
  gc_unit_t gc_unit;
  logic host_placed, gc_placed;
  logic [Streams-1:0] stream_placed;
  count_t nand_programmed;
  logic [31:0] gc_durable;
  logic [31:0] gc_placed_total;
  // GC data units issued, for the durability counts
  longint gc_data_issued;
  logic host_map_valid, host_map_ready;
  map_req_t host_map;
  logic gc_map_valid, gc_map_ready;
  map_req_t gc_map;
  logic fence_valid, fence_ready;
  tag_t fence_tag;
  logic fence_done_valid, fence_done_ready;
  tag_t fence_done_tag;
  logic fence_done_lost;
  logic sb_req_valid, sb_req_ready;
  stream_t sb_req_stream;
  logic sb_grant_valid, sb_grant_ready;
  sb_grant_t sb_grant;
  logic sb_closed_valid, sb_closed_ready;
  superblock_t sb_closed;
  logic prog_req_valid, prog_req_ready;
  die_req_t prog_req;
  logic prog_cpl_valid, prog_cpl_ready;
  die_cpl_t prog_cpl;
  logic [Channels-1:0] pend_rd_en;
  pending_addr_t pend_rd_addr[Channels];
  pending_unit_t pend_rd_data[Channels];
  logic pend_lookup_valid, pend_lookup_ready;
  pending_lookup_t pend_lookup;
  logic pend_result_valid, pend_result_ready;
  pending_result_t pend_result;
  logic buf_cmd_valid, buf_cmd_ready;
  buf_cmd_t buf_cmd;
  logic own_valid, own_ready;
  handle_t own_handle;
  logic gc_data_release;
  logic err_map_valid;
  map_req_t err_map;
  logic fail_valid;
  logic fail_summary;
  logic fail_defer;
  stream_t fail_stream;
  die_t fail_die;
  pending_slot_t fail_slot;
  logic reissue_valid, reissue_ready;
  stream_t reissue_stream;
  die_t reissue_die;
  pending_slot_t reissue_slot;
  logic reissue_done_valid, reissue_done_ready;
  plane_mask_t fail_planes;
  superblock_t fail_superblock;
  logic take_valid, take_ready;
  stream_t take_stream;
  die_t take_die;
  superblock_t take_superblock;
  plane_mask_t take_planes;
  logic take_done_valid, take_done_ready;
  logic take_summary;
  handle_t take_handles[Planes][SummaryHandles];
  handle_t reissue_handles[Planes][SummaryHandles];
  logic drain_flip, drain_done;
  stream_t query_stream;
  die_t query_die;
  superblock_t query_superblock;
  plane_mask_t query_planes;
  logic query_busy;

  superblock_count_t model_free_count;
  logic [Streams-1:0] host_drop;

  aqf_alloc u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .cfg_i              (cfg),
      .init_done_o        (init_done),
      .idle_o             (idle),
      .host_unit_valid_i  (host_unit_valid),
      .host_unit_ready_o  (host_unit_ready),
      .host_unit_i        (host_unit),
      .gc_unit_valid_i    (gc_unit_valid),
      .gc_unit_ready_o    (gc_unit_ready),
      .gc_unit_i          (gc_unit),
      .host_pace_ok_i     (1'b1),
      .free_count_i       (model_free_count),
      .fatal_i            (1'b0),
      .host_drop_o        (host_drop),
      .gc_drop_o          (),
      .host_placed_o      (host_placed),
      .gc_placed_o        (gc_placed),
      .stream_placed_o    (stream_placed),
      .nand_programmed_o  (nand_programmed),
      .gc_durable_o       (gc_durable),
      .gc_placed_total_o  (gc_placed_total),
      .host_map_valid_o   (host_map_valid),
      .host_map_ready_i   (host_map_ready),
      .host_map_o         (host_map),
      .gc_map_valid_o     (gc_map_valid),
      .gc_map_ready_i     (gc_map_ready),
      .gc_map_o           (gc_map),
      .fence_valid_i      (fence_valid),
      .fence_ready_o      (fence_ready),
      .fence_tag_i        (fence_tag),
      .fence_done_valid_o (fence_done_valid),
      .fence_done_ready_i (fence_done_ready),
      .fence_done_tag_o   (fence_done_tag),
      .fence_done_lost_o  (fence_done_lost),
      .sb_req_valid_o     (sb_req_valid),
      .sb_req_ready_i     (sb_req_ready),
      .sb_req_stream_o    (sb_req_stream),
      .sb_grant_valid_i   (sb_grant_valid),
      .sb_grant_ready_o   (sb_grant_ready),
      .sb_grant_i         (sb_grant),
      .sb_closed_valid_o  (sb_closed_valid),
      .sb_closed_ready_i  (sb_closed_ready),
      .sb_closed_o        (sb_closed),
      .prog_req_valid_o   (prog_req_valid),
      .prog_req_ready_i   (prog_req_ready),
      .prog_req_o         (prog_req),
      .prog_cpl_valid_i   (prog_cpl_valid),
      .prog_cpl_ready_o   (prog_cpl_ready),
      .prog_cpl_i         (prog_cpl),
      .pend_rd_en_i       (pend_rd_en),
      .pend_rd_addr_i     (pend_rd_addr),
      .pend_rd_data_o     (pend_rd_data),
      .pend_lookup_valid_i(pend_lookup_valid),
      .pend_lookup_ready_o(pend_lookup_ready),
      .pend_lookup_i      (pend_lookup),
      .pend_result_valid_o(pend_result_valid),
      .pend_result_ready_i(pend_result_ready),
      .pend_result_o      (pend_result),
      .buf_cmd_valid_o    (buf_cmd_valid),
      .buf_cmd_ready_i    (buf_cmd_ready),
      .buf_cmd_o          (buf_cmd),
      .own_valid_i        (own_valid),
      .own_ready_o        (own_ready),
      .own_handle_i       (own_handle),
      .gc_data_release_o  (gc_data_release),
      // The map stream is a /C stream, not built at this geometry
      .map_unit_valid_i   (1'b0),
      .map_unit_ready_o   (),
      .map_unit_i         ('0),
      .map_pad_i          (1'b0),
      .map_placed_valid_o (),
      .map_placed_o       (),
      .map_passed_valid_o (),
      .map_passed_o       (),
      .map_data_release_o (),
      .err_map_valid_o    (err_map_valid),
      .err_map_ready_i    (1'b1),
      .err_map_o          (err_map),
      .fail_valid_o       (fail_valid),
      .fail_ready_i       (1'b1),
      .fail_stream_o      (fail_stream),
      .fail_die_o         (fail_die),
      .fail_slot_o        (fail_slot),
      /* verilator lint_off PINCONNECTEMPTY */
      .fail_superblock_o  (fail_superblock),
      .fail_page_o        (),
      .fail_summary_o     (fail_summary),
      .fail_planes_o      (fail_planes),
      .fail_defer_i       (fail_defer),
      .clear_ready_o      (),
      .clear_table_ok_o   (),
      .clear_handles_o    (),
      .clear_extent_o     (),
      .reissue_handles_o  (reissue_handles),
      .query_busy_o       (query_busy),
      /* verilator lint_on PINCONNECTEMPTY */
      .clear_valid_i      (1'b0),
      .clear_stream_i     ('0),
      .clear_superblock_i ('0),
      .clear_die_i        ('0),
      .clear_planes_i     ('0),
      .reissue_valid_i    (reissue_valid),
      .reissue_ready_o    (reissue_ready),
      .reissue_stream_i   (reissue_stream),
      .reissue_die_i      (reissue_die),
      .reissue_slot_i     (reissue_slot),
      .reissue_done_valid_o(reissue_done_valid),
      .reissue_done_ready_i(reissue_done_ready),
      .take_valid_i       (take_valid),
      .take_ready_o       (take_ready),
      .take_stream_i      (take_stream),
      .take_die_i         (take_die),
      .take_superblock_i  (take_superblock),
      .take_planes_i      (take_planes),
      .take_done_valid_o  (take_done_valid),
      .take_done_ready_i  (take_done_ready),
      .take_summary_o     (take_summary),
      .take_handles_o     (take_handles),
      .drain_flip_o       (drain_flip),
      .drain_done_i       (drain_done),
      .query_stream_i     (query_stream),
      .query_die_i        (query_die),
      .query_superblock_i (query_superblock),
      .query_planes_i     (query_planes)
  );

  task automatic fail(string msg);
    errors++;
    if (errors < 20) $display("[%0d] ERROR %s", cycle, msg);
  endtask

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // Reference of the one-shot layout
  function automatic int unsigned good_count(plane_mask_t mask);
    int unsigned total = 0;
    for (int p = 0; p < Planes; p++) total += mask[p];
    return total;
  endfunction

  function automatic pua_t layout(superblock_t sb, die_t die, int unsigned first_page,
                                  plane_mask_t mask, int unsigned index);
    int unsigned g = good_count(mask);
    int unsigned rank = (index / 4) % g;
    int unsigned plane = 0;
    int unsigned seen = 0;
    pua_t pua;
    for (int p = 0; p < Planes; p++) begin
      if (mask[p]) begin
        if (seen == rank) plane = p;
        seen++;
      end
    end
    pua.superblock = sb;
    pua.page = page_t'(first_page + index / (4 * g));
    pua.die = die;
    pua.plane = plane_t'(plane);
    pua.unit = unit_t'(index % 4);
    return pua;
  endfunction

  function automatic plane_mask_t die_mask(block_mask_t good, int unsigned die);
    return good[die*Planes+:Planes];
  endfunction

  // Model state
  typedef struct {
    host_lpn_t lpn;
    seq_t seq;
    int stream;
    bit has_map;
    pua_t map_pua;
    bit has_place;
    pua_t place_pua;
    bit passed;
    bit released;
    longint unsigned passed_at;
    int copies_due;
    bit owned;
    bit reissued;
    // Edge at which the unit was placed (host: its handshake, re-issued: two
    // edges before its swap), and whether a takeover moved it
    longint unsigned accepted_at;
    bit taken;
  } unit_rec_t;

  typedef struct {
    int stream;
    die_t die;
    superblock_t sb;
    int unsigned page;
    plane_mask_t planes;
    int unsigned count;
    bit summary;
    int unsigned ordinal;
    die_ctx_t ctx;
    pending_addr_t base;
    longint unsigned issued_at;
    longint unsigned ready_at;
    bit pad_started;
    handle_t handles[$];
    longint unsigned done_at;
    plane_mask_t taken;
    plane_mask_t early;
  } prog_rec_t;

  typedef struct {
    bit open;
    superblock_t sb;
    block_mask_t good;
    int unsigned die;
    int unsigned wl;
    bit summary;
    bit done;
  } cursor_t;

  unit_rec_t unit_db[handle_t];
  handle_t order_q[Streams][$];
  handle_t data_seen[Streams][int][$];
  bit data_ready[Streams][int];
  int unsigned next_check[Streams];
  int unsigned ordinal[Streams];
  cursor_t cursor[Streams];
  superblock_t grant_q[Streams][$];
  block_mask_t grant_good_q[Streams][$];
  longint unsigned last_write[handle_t];
  handle_t ctx_handle[int];
  handle_t gc_lpn_handle[int];
  handle_t mapped_q[$];
  longint unsigned host_placed_count, gc_placed_count, host_accepted_count, gc_accepted_count;
  bit fence_pending;
  tag_t fence_next_tag;
  bit cpl_pending;
  int cpl_prog;
  bit grant_pending;
  int unsigned grant_delay;
  bit closed_pending_check;
  prog_rec_t progs[int];
  int prog_ids_by_channel[Channels][$];
  int done_q[$];
  int queued[Streams][Dies];
  int sb_state[int];

  int sb_issued[int];
  int sb_passed[int];
  bit sb_done[int];
  host_lpn_t pua_lpn[pua_t];
  host_lpn_t summary_mem[handle_t][int];
  bit owned_given[handle_t];

  // Error handler model: failed programs in completion order, one re-issue
  // at a time
  typedef struct {
    int stream;
    die_t die;
    pending_slot_t slot;
    superblock_t sb;
    plane_mask_t planes;
    handle_t units[$];
    // A failed summary program hands its handles on the failed planes back
    // with the re-issue end
    bit summary;
    handle_t handles[Planes][SummaryHandles];
    longint unsigned at;
  } fail_rec_t;

  // Takeovers: the block, the edge of the mark, the units swapped and the
  // summary handles handed back
  typedef struct {
    int stream;
    die_t die;
    superblock_t sb;
    plane_mask_t planes;
    longint unsigned mark_at;
    bit done;
    bit summary;
    handle_t handles[Planes][SummaryHandles];
    handle_t swapped[$];
  } take_rec_t;
  take_rec_t takes[$];

  // Fails whose takeover has not marked yet. A summary program of the same
  // stream, die and superblock that passes meanwhile is held on their
  // planes and read by the takeover of the fail.
  typedef struct {
    int stream;
    die_t die;
    superblock_t sb;
    plane_mask_t planes;
    longint unsigned at;
  } early_rec_t;
  early_rec_t early_q[$];
  bit take_active;
  bit take_due;
  pua_t taken_old[handle_t];
  prog_rec_t done_progs[$];
  handle_t lpn_handle[host_lpn_t];
  // Unit last mapped to each PUA, from the map updates and swaps
  handle_t pua_handle[pua_t];
  // Lookups decided at a swap from the PUA the unit leaves, offered once the
  // drain after it has started, as a host read that read the map just
  // before the swap and reaches the pending lookup late
  bit late_armed;
  bit late_flip_seen;
  int unsigned late_wait;
  host_dest_t late_dest;
  pua_t late_pua;
  int unsigned late_sent;
  longint unsigned reunit_edge[pua_t];
  bit old_copy[pua_t];
  bit take_phase;
  // Lookups decided and not answered, and those alive at a drain flip
  pua_t lookup_pua[host_dest_t];
  bit drain_set[host_dest_t];
  bit drain_wait;
  int unsigned late_hits;
  // Some re-issue ends are taken only once the re-issued units' new programs
  // have passed, as when the swaps are answered slowly, so a late lookup can
  // copy from the old slot after the new one passed
  int unsigned slow_end_rate;
  bit slow_end;
  int unsigned slow_wait;
  int unsigned slow_ends;
  int unsigned late_after_pass;
  int unsigned takes_queued;
  int unsigned takes_early;
  int unsigned takes_filling;
  int unsigned takes_summary;
  longint unsigned pool_take_cycles;
  fail_rec_t fail_check_q[$];
  fail_rec_t reissue_q[$];
  fail_rec_t reissue_cur;
  bit reissue_busy;
  int unsigned swaps_due;
  int unsigned swaps_done;
  pua_t reissue_old[handle_t];
  int unsigned fails_seen;
  int unsigned reissued_units;
  // Cycles in which the scenarios of the pool test happened
  longint unsigned pool_full_cycles;
  longint unsigned pool_mixed_cycles;
  // Until the pool test has seen its scenario, a data program on the last
  // word line of a block fails this often (percent). The block's summary
  // program is then queued right behind the fail and is held for the
  // fail's takeover, which is what the scenario needs.
  localparam int unsigned PoolLastLineFailRate = 40;
  bit pool_test;
  longint unsigned port_contended_cycles;
  // Owned handles taken, against SummaryHandles per good block of every
  // superblock granted
  longint owned_taken;
  longint owned_expected;
  handle_t fence_units[$][$];
  tag_t fence_tags[$];
  handle_t host_accepted[$];
  handle_t lookup_handle[host_dest_t];
  longint unsigned lookup_sent[host_dest_t];
  handle_t copy_due[host_dest_t];
  handle_t copy_early[host_dest_t];
  int unsigned next_prog_id;
  longint unsigned units_passed;
  longint unsigned programmed_seen;
  int unsigned units_sent;
  int unsigned gc_sent;
  int unsigned lookups_done;
  int unsigned hits;
  int unsigned copies_seen;
  int unsigned releases_seen;
  bit gc_release_due;
  longint unsigned gc_data_pulses;
  longint unsigned gc_released_count;
  int unsigned fences_done;
  int unsigned closed_seen;
  int unsigned pads_seen;
  handle_t next_handle;
  handle_t next_own;
  seq_t next_seq;
  int unsigned next_dest;
  int unsigned sb_next;
  bit req_outstanding;
  stream_t req_stream;
  int unsigned channel_busy[Channels];
  int channel_prog[Channels];
  int unsigned channel_index[Channels];
  bit channel_read_q[Channels];
  int channel_read_prog[Channels];
  int unsigned channel_read_index[Channels];

  // Programs seen started and not yet completed, from the map updates and
  // program requests. Each holds a pool slot and counts as outstanding, so
  // these counts are lower bounds of the slots held.
  typedef struct {
    int stream;
    int channel;
    die_t die;
    superblock_t sb;
    longint unsigned start;
  } open_rec_t;
  open_rec_t open_progs[longint];
  superblock_t done_keys[longint];
  int open_count[Channels];
  int open_host[Channels];
  int open_stream_die[Streams][Dies];
  int open_peak[Channels];

  // Completions held back per channel, and what other channels did while a
  // held channel's pool was full
  logic [Channels-1:0] hold_mask;
  bit full_watch;
  int unsigned full_channel;
  longint unsigned full_cycles;
  longint unsigned full_starts;
  longint unsigned other_cpl;
  longint unsigned other_releases;
  longint unsigned other_issues;
  longint unsigned host_stalls;

  // Store port test: the loaded channel, and what its store's users want
  // as seen at the ports. A copy is wanted from two edges after its lookup
  // until it leaves on buf_cmd, a release while a unit of the channel has
  // passed and is not released, and a write from the edge after a unit's
  // handshake. Cycles with a beat read, a copy and a release wanted are
  // kept until the map updates tell which units went to the channel.
  localparam int unsigned PortChannel = 0;
  bit port_test;
  longint unsigned port_copy_from[host_dest_t];
  longint unsigned port_release_open;
  longint unsigned port_reads;
  bit port_write_at[longint unsigned];
  bit port_three_at[longint unsigned];
  longint unsigned port_lookups;

  // Summary fail test: a data program on the last word line of a block fails
  // on one plane, the block's summary program then fails on another plane
  // before the takeover of the first fail marks, and that takeover waits
  // until the summary program has completed
  bit sumfail_test;
  int unsigned sumfail_blocks;
  int unsigned sumfail_hits;
  bit take_pending;
  int unsigned take_hold;
  // With sumdefer, the data fail is handed back, as by a full block table of
  // the error handler, until the summary program's own re-issue has ended
  bit sumdefer_test;
  int unsigned sumdefer_hits;
  bit defer_free[longint];
  longint unsigned defer_start[longint];

  function automatic int unsigned data_fail_rate(int unsigned page);
    if (pool_test && pool_take_cycles == 0 && page == (Wordlines - 1) * PagesPerWordline)
      return PoolLastLineFailRate;
    return fail_rate;
  endfunction

  function automatic longint block_key(int stream, die_t die, superblock_t sb);
    return (longint'(stream) * Dies + die) * Superblocks + sb;
  endfunction

  always_comb begin
    fail_defer = sumdefer_test && fail_valid && !fail_summary &&
                 !defer_free.exists(block_key(fail_stream, fail_die, fail_superblock));
  end

  // Completion test: completions presented back to back across channels,
  // a re-issue started while a takeover of another channel runs, the GC
  // durable count and the held-slot query
  bit cpl_test;
  bit overlap_errors;
  bit cpl_burst;
  bit cpl_taken;
  int cpl_last_channel;
  longint unsigned cpl_last_at;
  longint unsigned cpl_switches;
  longint unsigned cpl_out_of_order;
  longint unsigned cpl_fails;
  bit reissue_ended;
  longint unsigned reissue_at;
  bit err_is_take;
  fail_rec_t take_cur;
  fail_rec_t take_wait_q[$];
  longint unsigned overlap_starts;
  typedef struct {
    handle_t handle;
    longint unsigned at;
  } staged_t;
  staged_t gc_staged[$];
  int gc_prog_ids[$];
  int unsigned gc_prog_count[int];
  bit gc_settled[int];
  longint unsigned durable_bound;
  longint unsigned durable_prev;
  longint unsigned durable_moves;
  longint unsigned carried_freezes;
  longint unsigned gc_carried[handle_t];
  int query_left;
  bit query_sweeping;
  longint unsigned query_sweep_checks;
  int query_expect;
  longint query_key;
  longint unsigned query_busy_checks;
  longint unsigned query_idle_checks;

  // Copy room test: the loaded channel, how long buf_cmd stays held with
  // its copy queue full, and the edges of each lookup's handshake and result
  localparam int unsigned RoomChannel = 0;
  localparam int unsigned RoomHold = 200;
  bit room_test;
  bit room_hold;
  longint unsigned room_taken[host_dest_t];
  longint unsigned room_done[host_dest_t];
  bit room_result_hit[host_dest_t];
  bit room_full_at_result[host_dest_t];

  function automatic longint prog_key(superblock_t sb, die_t die, int unsigned page);
    int unsigned group = (page == SummaryPage) ? Wordlines : page / 3;
    return (longint'(sb) * Dies + longint'(die)) * (Wordlines + 1) + group;
  endfunction

  task automatic open_note(superblock_t sb, die_t die, int unsigned page, int stream);
    longint key = prog_key(sb, die, page);
    int channel = die_channel(die);
    if (open_progs.exists(key) || done_keys.exists(key)) return;
    open_progs[key] = '{stream: stream, channel: channel, die: die, sb: sb, start: cycle};
    open_count[channel]++;
    if (stream != StreamGc) open_host[channel]++;
    open_stream_die[stream][die]++;
    if (full_watch && channel == full_channel) full_starts++;
    if (open_count[channel] > open_peak[channel]) open_peak[channel] = open_count[channel];
    if (open_count[channel] > PoolSlots)
      fail($sformatf("channel %0d holds %0d programs not completed, pool of %0d", channel,
                     open_count[channel], PoolSlots));
    if (stream != StreamGc && open_host[channel] > PoolSlots - PoolReserve)
      fail($sformatf("channel %0d holds %0d host programs not completed, reserve broken", channel,
                     open_host[channel]));
    if (open_stream_die[stream][die] > 2)
      fail($sformatf("stream %0d has %0d programs outstanding on die %0d", stream,
                     open_stream_die[stream][die], die));
  endtask

  task automatic open_close(superblock_t sb, die_t die, int unsigned page);
    longint key = prog_key(sb, die, page);
    if (!open_progs.exists(key)) begin
      fail($sformatf("completion of a program never seen started, die %0d sb %0d page %0d", die, sb,
                     page));
      return;
    end
    open_count[open_progs[key].channel]--;
    if (open_progs[key].stream != StreamGc) open_host[open_progs[key].channel]--;
    open_stream_die[open_progs[key].stream][die]--;
    open_progs.delete(key);
    done_keys[key] = sb;
  endtask

  task automatic clear_model();
    gc_staged.delete();
    port_copy_from.delete();
    port_release_open = 0;
    gc_prog_ids.delete();
    gc_prog_count.delete();
    gc_settled.delete();
    gc_carried.delete();
    take_wait_q.delete();
    durable_bound = 0;
    durable_prev = 0;
    reissue_ended = 0;
    query_left = 0;
    query_expect = -1;
    open_progs.delete();
    done_keys.delete();
    for (int c = 0; c < Channels; c++) begin
      open_count[c] = 0;
      open_host[c]  = 0;
    end
    foreach (open_stream_die[st, d]) open_stream_die[st][d] = 0;
    fail_check_q.delete();
    reissue_q.delete();
    reissue_old.delete();
    reissue_busy = 0;
    takes.delete();
    take_active = 0;
    take_due = 0;
    taken_old.delete();
    reunit_edge.delete();
    old_copy.delete();
    take_phase = 0;
    done_progs.delete();
    lpn_handle.delete();
    pua_handle.delete();
    late_armed = 0;
    late_flip_seen = 0;
    lookup_pua.delete();
    drain_set.delete();
    drain_wait = 0;
    unit_db.delete();
    foreach (order_q[s]) order_q[s].delete();
    foreach (data_seen[s]) data_seen[s].delete();
    foreach (data_ready[s]) data_ready[s].delete();
    foreach (grant_q[s]) grant_q[s].delete();
    foreach (grant_good_q[s]) grant_good_q[s].delete();
    last_write.delete();
    ctx_handle.delete();
    gc_lpn_handle.delete();
    mapped_q.delete();
    host_placed_count = 0;
    gc_placed_count = 0;
    host_accepted_count = 0;
    gc_accepted_count = 0;
    units_passed = 0;
    programmed_seen = 0;
    fence_pending = 0;
    cpl_pending = 0;
    grant_pending = 0;
    for (int s = 0; s < Streams; s++) begin
      next_check[s] = 0;
      ordinal[s] = 0;
      cursor[s] = '{default: 0};
      for (int d = 0; d < Dies; d++) queued[s][d] = 0;
    end
    progs.delete();
    foreach (prog_ids_by_channel[c]) prog_ids_by_channel[c].delete();
    done_q.delete();
    sb_state.delete();
    sb_issued.delete();
    sb_passed.delete();
    sb_done.delete();
    pua_lpn.delete();
    summary_mem.delete();
    owned_given.delete();
    fence_units.delete();
    fence_tags.delete();
    host_accepted.delete();
    lookup_handle.delete();
    lookup_sent.delete();
    copy_due.delete();
    copy_early.delete();
    req_outstanding = 0;
    for (int c = 0; c < Channels; c++) begin
      channel_busy[c]   = 0;
      channel_prog[c]   = -1;
      channel_index[c]  = 0;
      channel_read_q[c] = 0;
    end
    for (int b = 0; b < Superblocks; b++) sb_state[b] = 0;
    model_free_count = superblock_count_t'(Superblocks);
  endtask

  function automatic int next_good_die(block_mask_t good, int after);
    for (int d = after + 1; d < Dies; d++) begin
      if (die_mask(good, d) != '0) return d;
    end
    return -1;
  endfunction

  // Program issue: compare with the placement order of the stream
  task automatic check_program(int id);
    int s = progs[id].stream;
    cursor_t c = cursor[s];
    plane_mask_t mask;
    int unsigned g;
    int unsigned first_page;
    int nd;
    if (!c.open) begin
      if (grant_q[s].size() == 0) begin
        fail($sformatf("stream %0d issued a program without a superblock", s));
        return;
      end
      c.open = 1;
      c.sb = grant_q[s].pop_front();
      c.good = grant_good_q[s].pop_front();
      c.die = next_good_die(c.good, -1);
      c.wl = 0;
      c.summary = 0;
    end
    mask = die_mask(c.good, c.die);
    g = good_count(mask);
    first_page = c.summary ? SummaryPage : 3 * c.wl;
    if (progs[id].die != die_t'(c.die) || progs[id].sb != c.sb || progs[id].page != first_page ||
        progs[id].planes != mask || progs[id].count != (c.summary ? 4 * g : 12 * g)) begin
      fail($sformatf(
           "stream %0d program die %0d sb %0d page %0d planes %b count %0d, expected die %0d sb %0d page %0d planes %b count %0d",
           s,
           progs[id].die,
           progs[id].sb,
           progs[id].page,
           progs[id].planes,
           progs[id].count,
           c.die,
           c.sb,
           first_page,
           mask,
           c.summary ? 4 * g : 12 * g
           ));
    end
    progs[id].summary = c.summary;
    sb_issued[c.sb]++;
    if (c.summary) begin
      nd = next_good_die(c.good, c.die);
      c.summary = 0;
      if (nd < 0) begin
        c.open = 0;
        sb_done[c.sb] = 1;
      end else begin
        c.die = nd;
      end
    end else if (c.wl == Wordlines - 1) begin
      c.summary = 1;
    end else begin
      nd = next_good_die(c.good, c.die);
      if (nd < 0) begin
        c.wl++;
        c.die = next_good_die(c.good, -1);
      end else begin
        c.die = nd;
      end
    end
    cursor[s] = c;
  endtask

  // One unit read back from the pending table
  task automatic check_unit(int id, int unsigned index, pending_unit_t data);
    pua_t pua;
    int   s = progs[id].stream;
    pua = layout(progs[id].sb, progs[id].die, progs[id].page, progs[id].planes, index);
    progs[id].handles.push_back(data.handle);
    if (progs[id].summary) begin
      if (data.lpn != PadLpn || data.seq != PadSeq) fail("summary unit spare");
      if ((index % 4) < SummaryHandles) begin
        if (!owned_given.exists(data.handle)) begin
          fail($sformatf("summary unit %0d handle %h was never owned", index, data.handle));
        end else begin
          check_summary(id, pua.plane, data.handle);
        end
      end else if (data.handle != PadHandle) begin
        fail("summary pad beat handle");
      end
      return;
    end
    if (data.handle == PadHandle) begin
      if (data.lpn != PadLpn || data.seq != PadSeq) fail("pad unit spare");
      progs[id].pad_started = 1;
      pua_lpn[pua] = PadLpn;
      pads_seen++;
      return;
    end
    if (progs[id].pad_started) fail("data unit after a pad unit");
    if (!unit_db.exists(data.handle)) begin
      fail($sformatf("unknown handle %h in a program", data.handle));
      return;
    end
    // The die takes the data from the handle, so it must not be free yet
    if (unit_db[data.handle].released)
      fail($sformatf("handle %h read for a program after its release", data.handle));
    // A unit taken over before its old program was read back
    if (unit_db[data.handle].taken && old_copy.exists(pua)) begin
      if (unit_db[data.handle].lpn != data.lpn) fail("spare of a taken-over unit");
      pua_lpn[pua] = data.lpn;
      data_seen[s][progs[id].ordinal].push_back(data.handle);
      return;
    end
    if (unit_db[data.handle].lpn != data.lpn || unit_db[data.handle].seq != data.seq)
      fail($sformatf("spare of handle %h", data.handle));
    if (unit_db[data.handle].stream != s) fail("unit placed in another stream");
    if (unit_db[data.handle].has_place && !unit_db[data.handle].reissued)
      fail($sformatf("handle %h placed twice, at %h and %h", data.handle,
                     unit_db[data.handle].place_pua, pua));
    unit_db[data.handle].has_place = 1;
    unit_db[data.handle].place_pua = pua;
    if (unit_db[data.handle].has_map && unit_db[data.handle].map_pua != pua)
      fail($sformatf(
           "handle %h mapped to %h but placed at %h", data.handle, unit_db[data.handle].map_pua, pua
           ));
    pua_lpn[pua] = data.lpn;
    data_seen[s][progs[id].ordinal].push_back(data.handle);
  endtask

  // Summary page contents, all written before the summary program issued
  task automatic check_summary(int id, plane_t plane, handle_t handle);
    pua_t pua;
    int unsigned entry;
    if (last_write.exists(handle) && last_write[handle] >= progs[id].issued_at)
      fail($sformatf("summary handle %h written after its program issued", handle));
    for (int unsigned page = 0; page < SummaryPage; page++) begin
      for (int unsigned unit = 0; unit < 4; unit++) begin
        pua = '{
            superblock: progs[id].sb,
            page: page_t'(page),
            die: progs[id].die,
            plane: plane,
            unit: unit_t'(unit)
        };
        entry = page * 4 + unit;
        if (entry / 1024 != 0) continue;
        if (!pua_lpn.exists(pua)) begin
          fail($sformatf("summary check: no unit seen at %h", pua));
        end else if (!summary_mem.exists(handle) || !summary_mem[handle].exists(entry)) begin
          fail($sformatf("summary entry %0d of handle %h never written", entry, handle));
        end else if (summary_mem[handle][entry] != pua_lpn[pua]) begin
          fail($sformatf(
               "summary entry %0d of handle %h is %h, expected %h",
               entry,
               handle,
               summary_mem[handle][entry],
               pua_lpn[pua]
               ));
        end
      end
    end
  endtask

  // Data order of each stream
  task automatic check_order(int s);
    while (data_ready[s].exists(
        next_check[s]
    )) begin
      foreach (data_seen[s][next_check[s]][i]) begin
        if (order_q[s].size() == 0) begin
          fail("more data unit_db than sent");
        end else if (order_q[s].pop_front() != data_seen[s][next_check[s]][i]) begin
          fail($sformatf("stream %0d unit_db out of order", s));
        end
      end
      data_seen[s].delete(next_check[s]);
      data_ready[s].delete(next_check[s]);
      next_check[s]++;
    end
  endtask

  // Edge at which a program placed its first unit. A summary program has
  // no unit of its own to tell, so only its issue bounds it.
  function automatic bit prog_started(prog_rec_t p, longint unsigned mark);
    handle_t h;
    pua_t pua0;
    if (p.summary) return p.issued_at < mark;
    if (p.handles.size() == 0) return 0;
    h = p.handles[0];
    pua0 = layout(p.sb, p.die, p.page, p.planes, 0);
    if (reunit_edge.exists(pua0)) return reunit_edge[pua0] < mark;
    if (!unit_db.exists(h)) return 0;
    return unit_db[h].accepted_at < mark;
  endfunction

  // Planes of a program taken over, by the takeovers marked while it was
  // outstanding, each only adding planes not taken before
  function automatic plane_mask_t taken_planes(prog_rec_t p);
    plane_mask_t m = '0;
    foreach (takes[t]) begin
      if (takes[t].stream == p.stream && takes[t].die == p.die && takes[t].sb == p.sb &&
          takes[t].mark_at < cycle && prog_started(p, takes[t].mark_at))
        m |= takes[t].planes & p.planes;
    end
    return m;
  endfunction

  function automatic plane_mask_t early_planes(prog_rec_t p);
    plane_mask_t m = '0;
    if (!p.summary) return m;
    foreach (early_q[e]) begin
      if (early_q[e].stream == p.stream && early_q[e].die == p.die && early_q[e].sb == p.sb &&
          early_q[e].at < cycle)
        m |= early_q[e].planes & p.planes;
    end
    return m;
  endfunction

  // GC-stream units in placement order: a GC unit is placed at its
  // handshake, a re-issued or taken-over unit two edges before its swap
  task automatic gc_stage(handle_t h, longint unsigned at);
    int pos = gc_staged.size();
    while (pos > 0 && gc_staged[pos-1].at > at) pos--;
    gc_staged.insert(pos, '{handle: h, at: at});
  endtask

  task automatic gc_unstage(longint unsigned upto);
    while (gc_staged.size() > 0 && gc_staged[0].at <= upto) begin
      order_q[StreamGc].push_back(gc_staged[0].handle);
      void'(gc_staged.pop_front());
    end
  endtask

  function automatic bit block_taken(stream_t stream, die_t die, superblock_t sb);
    foreach (takes[t]) begin
      if (takes[t].stream == stream && takes[t].die == die && takes[t].sb == sb) return 1;
    end
    return 0;
  endfunction

  function automatic bit block_unused(superblock_t sb);
    foreach (open_progs[k]) if (open_progs[k].sb == sb) return 0;
    foreach (done_keys[k]) if (done_keys[k] == sb) return 0;
    return sb_state[sb] == 0;
  endfunction

  // At the end every slot is free, so no block that held one is busy
  task automatic query_sweep();
    bit seen[longint];
    query_sweeping = 1;
    foreach (done_progs[i]) begin
      automatic longint key = (longint'(done_progs[i].stream) * Dies + done_progs[i].die) *
          Superblocks + done_progs[i].sb;
      if (seen.exists(key) || seen.size() >= 64) continue;
      seen[key] = 1;
      query_stream <= stream_t'(done_progs[i].stream);
      query_die <= done_progs[i].die;
      query_superblock <= done_progs[i].sb;
      query_planes <= '1;
      repeat (8) @(posedge clk);
      query_sweep_checks++;
      if (query_busy)
        fail($sformatf("query of stream %0d die %0d sb %0d busy after every slot was freed",
                       done_progs[i].stream, done_progs[i].die, done_progs[i].sb));
    end
    query_sweeping = 0;
  endtask

  // A lookup of a unit of the loaded channel whose program has not passed
  task automatic port_lookup();
    handle_t h;
    host_dest_t dest;
    bit found = 0;
    if (mapped_q.size() == 0) return;
    for (int tries = 0; tries < 8 && !found; tries++) begin
      h = mapped_q[$urandom%mapped_q.size()];
      found = unit_db.exists(h) && !unit_db[h].passed && unit_db[h].has_map &&
          die_channel(unit_db[h].map_pua.die) == PortChannel;
    end
    if (!found) return;
    dest = host_dest_t'(next_dest++);
    if (lookup_handle.exists(dest)) return;
    lookup_handle[dest] = h;
    lookup_pua[dest] = unit_db[h].map_pua;
    port_lookups++;
    pend_lookup_valid <= 1;
    pend_lookup <= '{pua: unit_db[h].map_pua, dest: dest};
  endtask

  // Completions wait until every channel has one ready (or one has waited
  // 300 cycles), then leave one a cycle, the channels taken in turn and a
  // random ready program within each
  task automatic cpl_choose(output int pick);
    int ready_count[Channels];
    bit stale = 0;
    pick = -1;
    foreach (ready_count[c]) ready_count[c] = 0;
    foreach (done_q[i]) begin
      if (progs[done_q[i]].ready_at <= cycle) begin
        ready_count[die_channel(progs[done_q[i]].die)]++;
        if (progs[done_q[i]].ready_at + 300 < cycle) stale = 1;
      end
    end
    if (!cpl_burst) begin
      cpl_burst = 1;
      foreach (ready_count[c]) if (ready_count[c] == 0) cpl_burst = 0;
      if (stale) cpl_burst = 1;
    end
    if (!cpl_burst) return;
    for (int k = 0; k < Channels && pick < 0; k++) begin
      automatic int channel = (cpl_last_channel + 1 + k) % Channels;
      automatic int choice;
      if (ready_count[channel] == 0) continue;
      choice = $urandom % ready_count[channel];
      foreach (done_q[i]) begin
        if (pick < 0 && progs[done_q[i]].ready_at <= cycle &&
            die_channel(progs[done_q[i]].die) == channel) begin
          if (choice == 0) pick = i;
          choice--;
        end
      end
    end
    if (pick < 0) cpl_burst = 0;
  endtask

  task automatic late_arm(handle_t h, pua_t old);
    host_dest_t dest;
    if (late_armed || !chance(late_rate)) return;
    dest = host_dest_t'(next_dest++);
    if (lookup_handle.exists(dest)) return;
    lookup_handle[dest] = h;
    lookup_pua[dest] = old;
    late_dest = dest;
    late_pua = old;
    late_armed = 1;
    late_flip_seen = 0;
  endtask

  task automatic mark_passed(int id);
    mark_done(id, 1);
  endtask

  // A passed program, or a failed one whose failed planes were all taken
  // over. Units on taken-over planes wait for their new program.
  task automatic mark_done(int id, bit count_units);
    plane_mask_t tp = taken_planes(progs[id]);
    progs[id].taken = tp;
    progs[id].early = early_planes(progs[id]) & ~tp;
    foreach (progs[id].handles[i]) begin
      handle_t h = progs[id].handles[i];
      pua_t pua = layout(progs[id].sb, progs[id].die, progs[id].page, progs[id].planes, i);
      if (h == PadHandle) continue;
      if (tp != '0 && unit_db.exists(h)) unit_db[h].reissued = 1;
      if (tp[pua.plane]) continue;
      if (!unit_db.exists(h)) begin
        fail("passed handle unknown");
        continue;
      end
      unit_db[h].passed = 1;
      unit_db[h].passed_at = cycle;
      if (port_test && die_channel(progs[id].die) == PortChannel) port_release_open++;
    end
    if (count_units) units_passed += progs[id].count;
    sb_passed[progs[id].sb]++;
    queued[progs[id].stream][progs[id].die]--;
  endtask

  // A failed program: units on the failed planes wait for their re-issue,
  // the others have passed and are released when the slot is freed
  task automatic mark_failed(int id, plane_mask_t fail_mask);
    fail_rec_t rec;
    plane_mask_t tp = taken_planes(progs[id]);
    plane_mask_t planes = fail_mask & progs[id].planes & ~tp;
    if (planes == '0) begin
      mark_done(id, 0);
      return;
    end
    progs[id].taken = tp;
    // A summary program that fails while an earlier fail of its block waits
    // for its takeover still owes that takeover its other planes. Their
    // summary handles must stay unreleased for the scrub, as must those of
    // its own failed planes, which go back with its re-issue end.
    progs[id].early = progs[id].summary ? (early_planes(progs[id]) & ~tp & ~planes) : '0;
    if (progs[id].early != '0) sumfail_hits++;
    early_q.push_back('{stream: progs[id].stream, die: progs[id].die, sb: progs[id].sb,
                        planes: planes, at: cycle});
    rec.stream = progs[id].stream;
    rec.die = progs[id].die;
    rec.slot = progs[id].base.slot;
    rec.sb = progs[id].sb;
    rec.planes = planes;
    rec.summary = progs[id].summary;
    rec.at = cycle;
    foreach (progs[id].handles[i]) begin
      handle_t h = progs[id].handles[i];
      pua_t pua = layout(progs[id].sb, progs[id].die, progs[id].page, progs[id].planes, i);
      if (progs[id].summary) begin
        if ((i % 4) < SummaryHandles) rec.handles[pua.plane][i%4] = h;
        if (h == PadHandle || !unit_db.exists(h)) continue;
        if (!planes[pua.plane] && !progs[id].early[pua.plane]) begin
          unit_db[h].passed = 1;
          unit_db[h].passed_at = cycle;
        end
        continue;
      end
      if (h == PadHandle || !unit_db.exists(h)) continue;
      if (tp[pua.plane]) begin
        unit_db[h].reissued = 1;
        continue;
      end
      // The slot stays visible to lookups until the re-issue ends, so the
      // lookups of every unit of the program are checked for their copy only
      unit_db[h].reissued = 1;
      if (planes[pua.plane]) begin
        rec.units.push_back(h);
        unit_db[h].has_place = 0;
        reissue_old[h] = pua;
      end else begin
        unit_db[h].passed = 1;
        unit_db[h].passed_at = cycle;
      end
    end
    fails_seen++;
    queued[progs[id].stream][progs[id].die]--;
    fail_check_q.push_back(rec);
  endtask

  // Reset: drop every model record
  task automatic apply_reset(int unsigned cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    clear_model();
    owned_taken = 0;
    owned_expected = 0;
    gc_data_issued = 0;
    rst_n <= 1'b1;
  endtask

  // Drivers and monitors
  logic [Channels-1:0] rd_en_q;
  int rd_prog_q[Channels];
  int unsigned rd_index_q[Channels];
  logic [Channels-1:0] rd_en_m;
  int rd_prog_m[Channels];
  int unsigned rd_index_m[Channels];
  logic [Channels-1:0] rd_en_d;
  int rd_prog_d[Channels];
  int unsigned rd_index_d[Channels];

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      host_unit_valid <= 0;
      gc_unit_valid <= 0;
      fence_valid <= 0;
      sb_grant_valid <= 0;
      prog_cpl_valid <= 0;
      pend_lookup_valid <= 0;
      own_valid <= 0;
      pend_rd_en <= '0;
      reissue_valid <= 0;
      reissue_done_ready <= 0;
      take_valid <= 0;
      take_done_ready <= 0;
      drain_done <= 0;
      // A pulse due in the cycle of the reset is dropped with it
      if (gc_release_due) gc_released_count--;
      gc_release_due = 0;
      rd_en_q = '0;
      rd_en_m = '0;
      rd_en_d = '0;
    end else begin
      if (cpl_test) gc_unstage(cycle - 4);

      // GC durable count: in placement order, never ahead of the GC data
      // programs completed, and still while a GC unit is carried
      while (gc_prog_ids.size() > 0 && gc_settled.exists(gc_prog_ids[0])) begin
        durable_bound += gc_prog_count[gc_prog_ids[0]];
        void'(gc_prog_ids.pop_front());
      end
      if (longint'(gc_durable) > durable_bound)
        fail($sformatf("GC durable count %0d above the %0d units of completed GC programs",
                       gc_durable, durable_bound));
      if (gc_durable > gc_placed_total)
        fail($sformatf("GC durable count %0d above GC units placed %0d", gc_durable,
                       gc_placed_total));
      if (longint'(gc_durable) < durable_prev)
        fail($sformatf("GC durable count went back from %0d to %0d", durable_prev, gc_durable));
      begin
        automatic handle_t landed[$];
        foreach (gc_carried[h]) if (!unit_db.exists(h) || unit_db[h].passed) landed.push_back(h);
        foreach (landed[i]) gc_carried.delete(landed[i]);
      end
      if (longint'(gc_durable) > durable_prev) begin
        durable_moves++;
        foreach (gc_carried[h]) begin
          if (gc_carried[h] + 4 <= cycle)
            fail($sformatf("GC durable count moved while GC unit %h was carried since %0d", h,
                           gc_carried[h]));
        end
      end else if (gc_carried.size() > 0) begin
        carried_freezes++;
      end
      durable_prev = longint'(gc_durable);

      // Pending reads returned this cycle
      for (int c = 0; c < Channels; c++) begin
        if (rd_en_q[c]) begin
          automatic int id = rd_prog_q[c];
          check_unit(id, rd_index_q[c], pend_rd_data[c]);
          if (rd_index_q[c] + 1 == progs[id].count) begin
            if (!progs[id].summary) begin
              data_ready[progs[id].stream][progs[id].ordinal] = 1;
              check_order(progs[id].stream);
            end else begin
              data_ready[progs[id].stream][progs[id].ordinal] = 1;
              check_order(progs[id].stream);
            end
            progs[id].ready_at = cycle + 5 + $urandom % (port_test ? 20 : 150);
            done_q.push_back(id);
          end
        end
      end

      // Host unit_db
      if (host_unit_valid && host_unit_ready) begin
        automatic handle_t h = host_unit.handle;
        automatic int s = host_unit.cold ? StreamCold : StreamHot;
        unit_db[h] = '{
            lpn: host_lpn_t'(host_unit.lpn),
            seq: host_unit.seq,
            stream: s,
            accepted_at: cycle,
            default: 0
        };
        lpn_handle[host_lpn_t'(host_unit.lpn)] = h;
        order_q[s].push_back(h);
        host_accepted.push_back(h);
        ctx_handle[{host_unit.tag, host_unit.index}] = h;
        host_accepted_count++;
      end
      if (gc_unit_valid && gc_unit_ready) begin
        automatic handle_t h = gc_unit.handle;
        unit_db[h] = '{
            lpn: host_lpn_t'(gc_unit.lpn),
            seq: gc_unit.seq,
            stream: StreamGc,
            owned: 1,
            accepted_at: cycle,
            default: 0
        };
        lpn_handle[host_lpn_t'(gc_unit.lpn)] = h;
        if (cpl_test) gc_stage(h, cycle);
        else order_q[StreamGc].push_back(h);
        gc_lpn_handle[gc_unit.lpn] = h;
        gc_accepted_count++;
      end

      // Map updates
      if (host_map_valid && host_map_ready) begin
        if (!ctx_handle.exists(host_map.ctx)) begin
          fail("host map update with unknown context");
        end else begin
          automatic handle_t h = ctx_handle[host_map.ctx];
          automatic pua_t pua = entry_to_pua(host_map.new_entry);
          if (host_map.op != MapUpdate || host_map.lpn != lpn_t'(unit_db[h].lpn) ||
              host_map.new_entry[31])
            fail($sformatf(
                 "host map update fields op %0d lpn %h exp %h entry %h",
                 host_map.op,
                 host_map.lpn,
                 unit_db[h].lpn,
                 host_map.new_entry
                 ));
          unit_db[h].has_map = 1;
          unit_db[h].map_pua = pua;
          pua_handle[pua] = h;
          if (port_test && die_channel(pua.die) == PortChannel)
            port_write_at[unit_db[h].accepted_at+1] = 1;
          if (unit_db[h].has_place && unit_db[h].place_pua != pua) fail("host map PUA");
          mapped_q.push_back(h);
          if (mapped_q.size() > 64) void'(mapped_q.pop_front());
        end
      end
      if (gc_map_valid && gc_map_ready) begin
        if (!gc_lpn_handle.exists(gc_map.lpn)) begin
          fail("GC swap with unknown LPN");
        end else begin
          automatic handle_t h = gc_lpn_handle[gc_map.lpn];
          automatic pua_t pua = entry_to_pua(gc_map.new_entry);
          if (gc_map.op != MapCas || gc_map.expected != pua_to_entry(
                  pua_t'({1'b0, gc_map.lpn} ^ 32'h5A5A)
              ))
            fail("GC swap fields");
          unit_db[h].has_map = 1;
          unit_db[h].map_pua = pua;
          pua_handle[pua] = h;
          if (unit_db[h].has_place && unit_db[h].place_pua != pua) fail("GC map PUA");
        end
      end
      // Program starts seen at the ports
      if (host_map_valid && ctx_handle.exists(host_map.ctx)) begin
        automatic pua_t pua = entry_to_pua(host_map.new_entry);
        open_note(pua.superblock, pua.die, pua.page, unit_db[ctx_handle[host_map.ctx]].stream);
      end
      if (gc_map_valid) begin
        automatic pua_t pua = entry_to_pua(gc_map.new_entry);
        open_note(pua.superblock, pua.die, pua.page, StreamGc);
      end
      if (err_map_valid) begin
        automatic pua_t pua = entry_to_pua(err_map.new_entry);
        open_note(pua.superblock, pua.die, pua.page, StreamGc);
      end
      if (prog_req_valid) begin
        automatic pending_ref_t ref_bits = pending_ref_t'(prog_req.handle);
        open_note(prog_req.block, prog_req.die, prog_req.page, ref_bits.stream);
      end

      if (full_watch && open_count[full_channel] == PoolSlots) begin
        full_cycles++;
        if (host_unit_valid && !host_unit_ready) host_stalls++;
      end
      host_placed_count += host_placed;
      gc_placed_count += gc_placed;
      programmed_seen += nand_programmed;

      // Superblocks
      if (sb_req_valid && sb_req_ready) begin
        if (req_outstanding) fail("second superblock request before the grant");
        req_outstanding = 1;
        req_stream = sb_req_stream;
        grant_delay = 1 + $urandom % 20;
      end
      if (sb_grant_valid && sb_grant_ready) begin
        sb_grant_valid <= 0;
        foreach (done_keys[k]) if (done_keys[k] == sb_grant.superblock) done_keys.delete(k);
        grant_q[req_stream].push_back(sb_grant.superblock);
        grant_good_q[req_stream].push_back(~sb_grant.retired);
        owned_expected += longint'($countones(~sb_grant.retired)) * SummaryHandles;
        req_outstanding = 0;
        grant_pending   = 0;
      end else if (req_outstanding && !grant_pending) begin
        if (grant_delay > 0) begin
          grant_delay--;
        end else begin
          automatic int b = -1;
          automatic block_mask_t retired = '0;
          for (int i = 0; i < Superblocks; i++) begin
            automatic int k = (sb_next + i) % Superblocks;
            if (b < 0 && sb_state[k] == 0) b = k;
          end
          if (b < 0) begin
            fail("no free superblock left in the model");
          end else begin
            sb_next = b + 1;
            sb_state[b] = 1;
            foreach (old_copy[pua]) if (pua.superblock == superblock_t'(b)) old_copy.delete(pua);
            foreach (reunit_edge[pua]) if (pua.superblock == superblock_t'(b)) reunit_edge.delete(pua);
            model_free_count = model_free_count - 1'b1;
            sb_issued[b] = 0;
            sb_passed[b] = 0;
            sb_done[b] = 0;
            if (chance(retire_rate)) retired[$urandom%BlocksPerSuperblock] = 1'b1;
            if (chance(retire_rate / 3)) begin
              automatic int d = $urandom % (Dies - 1);
              retired[d*Planes+:Planes] = '1;
            end
            sb_grant_valid <= 1;
            sb_grant <= '{stream: stream_t'(req_stream), superblock: superblock_t'(b), retired: retired};
            grant_pending = 1;
          end
        end
      end
      if (sb_closed_valid && sb_closed_ready) begin
        automatic int b = sb_closed;
        closed_seen++;
        if (sb_state[b] != 1) fail($sformatf("superblock %0d closed but not open", b));
        else if (!sb_done[b] || sb_issued[b] != sb_passed[b])
          fail($sformatf("superblock %0d closed with programs outstanding", b));
        sb_state[b] = 0;
        model_free_count = model_free_count + 1'b1;
      end

      // Program issue and completion
      if (prog_req_valid && prog_req_ready) begin
        automatic pending_ref_t ref_bits = pending_ref_t'(prog_req.handle);
        automatic int id = next_prog_id++;
        automatic int s = ref_bits.stream;
        begin
          prog_rec_t rec;
          rec.stream = s;
          rec.die = prog_req.die;
          rec.sb = prog_req.block;
          rec.page = prog_req.page;
          rec.planes = prog_req.planes;
          rec.count = prog_req.count;
          rec.summary = 0;
          rec.ordinal = ordinal[s]++;
          rec.ctx = prog_req.ctx;
          rec.issued_at = cycle;
          rec.ready_at = 0;
          rec.pad_started = 0;
          progs[id] = rec;
        end
        progs[id].base = '{
            stream: ref_bits.stream,
            die: die_in_channel(prog_req.die),
            slot: ref_bits.slot,
            unit: '0
        };
        if (s == StreamGc && prog_req.page != page_t'(SummaryPage)) begin
          gc_data_issued += longint'(prog_req.count);
          gc_prog_ids.push_back(id);
          gc_prog_count[id] = prog_req.count;
        end
        if (prog_req.cls != ((s == StreamGc) ? ClassGcProg : ClassHostProg) ||
            prog_req.to_host || prog_req.unit != '0)
          fail("program request fields");
        check_program(id);
        if (full_watch && die_channel(prog_req.die) != full_channel) other_issues++;
        queued[s][prog_req.die]++;
        if (queued[s][prog_req.die] > 2) fail("more than two programs queued at a die");
        prog_ids_by_channel[die_channel(prog_req.die)].push_back(id);
      end
      cpl_taken = 0;
      if (prog_cpl_valid && prog_cpl_ready) begin
        foreach (takes[t]) begin
          if (takes[t].mark_at == cycle) fail("takeover marked in the cycle of a completion");
        end
        open_close(progs[cpl_prog].sb, progs[cpl_prog].die, progs[cpl_prog].page);
        if (gc_prog_count.exists(cpl_prog)) gc_settled[cpl_prog] = 1;
        if (cpl_test) begin
          automatic int channel = die_channel(progs[cpl_prog].die);
          automatic bit older = 0;
          if (cpl_last_at + 1 == cycle && channel != cpl_last_channel) cpl_switches++;
          foreach (progs[i]) begin
            if (i != cpl_prog && die_channel(progs[i].die) == channel &&
                progs[i].issued_at < progs[cpl_prog].issued_at)
              older = 1;
          end
          if (older) cpl_out_of_order++;
          if (prog_cpl.status == FlashProgramFail) cpl_fails++;
          cpl_last_channel = channel;
          cpl_last_at = cycle;
        end
        if (full_watch && die_channel(progs[cpl_prog].die) != full_channel) other_cpl++;
        if (prog_cpl.status == FlashProgramFail) mark_failed(cpl_prog, prog_cpl.fail_planes);
        else mark_passed(cpl_prog);
        progs[cpl_prog].done_at = cycle;
        done_progs.push_back(progs[cpl_prog]);
        progs.delete(cpl_prog);
        prog_cpl_valid <= 0;
        cpl_pending = 0;
        cpl_taken = 1;
      end
      if (!cpl_pending && done_q.size() > 0 && (cpl_test || (!cpl_taken && chance(60)))) begin
        automatic int pick;
        automatic int id;
        if (cpl_test) cpl_choose(pick);
        else pick = $urandom % done_q.size();
        id = (pick >= 0) ? done_q[pick] : -1;
        // In the summary fail test a summary program completes after every
        // data program of its block
        if (id >= 0 && sumfail_test && progs[id].summary) begin
          foreach (progs[i]) begin
            if (i != id && !progs[i].summary && progs[i].stream == progs[id].stream &&
                progs[i].die == progs[id].die && progs[i].sb == progs[id].sb)
              id = -1;
            if (id < 0) break;
          end
        end
        if (id >= 0 && progs[id].ready_at <= cycle && !hold_mask[die_channel(progs[id].die)]) begin
          done_q.delete(pick);
          cpl_pending = 1;
          cpl_prog = id;
          prog_cpl_valid <= 1;
          prog_cpl <= '{
              cls: progs[id].stream == StreamGc ? ClassGcProg : ClassHostProg,
              die: progs[id].die,
              ctx: progs[id].ctx,
              status: FlashPass,
              fail_planes: '0,
              lpn: '0,
              seq: '0,
              block: '0,
              page: '0
          };
          // Program fail on one good plane of a data program
          if (!progs[id].summary && chance(data_fail_rate(progs[id].page))) begin
            automatic int unsigned rank = $urandom % good_count(progs[id].planes);
            automatic plane_mask_t bad = '0;
            automatic int unsigned seen = 0;
            for (int p = 0; p < Planes; p++) begin
              if (progs[id].planes[p]) begin
                if (seen == rank) bad[p] = 1'b1;
                seen++;
              end
            end
            prog_cpl.status <= FlashProgramFail;
            prog_cpl.fail_planes <= bad;
          end
          // Summary fail test: the lowest good plane of a program on the last
          // word line fails, and then the highest good plane of the block's
          // summary program, which stays off the planes that wait
          if (sumfail_test && !progs[id].summary &&
              progs[id].page == (Wordlines - 1) * PagesPerWordline &&
              good_count(progs[id].planes) > 1 && sumfail_blocks < 8) begin
            if (chance(50)) begin
              automatic plane_mask_t bad = '0;
              for (int p = Planes - 1; p >= 0; p--) begin
                if (progs[id].planes[p]) bad = plane_mask_t'(1) << p;
              end
              sumfail_blocks++;
              prog_cpl.status <= FlashProgramFail;
              prog_cpl.fail_planes <= bad;
            end
          end
          if (sumfail_test && progs[id].summary && early_planes(progs[id]) != '0) begin
            automatic plane_mask_t wait_planes = early_planes(progs[id]);
            automatic plane_mask_t bad = '0;
            for (int p = 0; p < Planes; p++) begin
              if (progs[id].planes[p] && !wait_planes[p]) bad = plane_mask_t'(1) << p;
            end
            if (bad != '0) begin
              prog_cpl.status <= FlashProgramFail;
              prog_cpl.fail_planes <= bad;
            end
          end
        end
      end

      // Die model reads one unit per channel per cycle. The read leaves
      // with the next edge and its data is sampled two edges later.
      rd_en_q = rd_en_m;
      rd_prog_q = rd_prog_m;
      rd_index_q = rd_index_m;
      rd_en_m = rd_en_d;
      rd_prog_m = rd_prog_d;
      rd_index_m = rd_index_d;
      for (int c = 0; c < Channels; c++) begin
        rd_en_d[c] = 1'b0;
        // The loaded channel's programs are read once the stream has come
        // back to that channel, so reads meet its placement writes
        if (channel_prog[c] < 0 && prog_ids_by_channel[c].size() > 0 &&
            (!port_test || c != PortChannel ||
             progs[prog_ids_by_channel[c][0]].issued_at + 60 <= cycle)) begin
          channel_prog[c]  = prog_ids_by_channel[c].pop_front();
          channel_index[c] = 0;
        end
        if (channel_prog[c] >= 0 && chance((port_test && c == PortChannel) ? 100 : 80)) begin
          automatic pending_addr_t addr = progs[channel_prog[c]].base;
          addr.unit = program_unit_t'(channel_index[c]);
          pend_rd_addr[c] <= addr;
          rd_en_d[c] = 1'b1;
          rd_prog_d[c] = channel_prog[c];
          rd_index_d[c] = channel_index[c];
          channel_index[c]++;
          if (channel_index[c] == progs[channel_prog[c]].count) channel_prog[c] = -1;
        end
      end
      if (port_test && pend_rd_en[PortChannel]) begin
        automatic bit copy_wanted = 0;
        port_reads++;
        foreach (port_copy_from[d]) if (port_copy_from[d] + 2 <= cycle) copy_wanted = 1;
        if (copy_wanted && port_release_open != 0) port_three_at[cycle] = 1;
      end
      pend_rd_en <= rd_en_d;

      // Owned handles
      if (own_valid && own_ready) begin
        owned_taken++;
        owned_given[own_handle] = 1;
        unit_db[own_handle] = '{lpn: PadLpn, seq: '0, stream: -1, default: 0};
        next_own++;
        own_valid <= 0;
      end else if (!own_valid && chance(70)) begin
        own_valid  <= 1;
        own_handle <= next_own;
      end

      // GC data releases pulse one cycle after their buffer command
      if (gc_data_release !== gc_release_due)
        fail($sformatf("gc_data_release %b, expected %b", gc_data_release, gc_release_due));
      gc_data_pulses += longint'(gc_data_release);
      gc_release_due = 0;

      // Buffer commands
      if (buf_cmd_valid && buf_cmd_ready) begin
        automatic handle_t h = buf_cmd.handle;
        case (buf_cmd.op)
          BufWrite: begin
            automatic int lane = -1;
            for (int l = 0; l < 8; l++) begin
              if (buf_cmd.mask == (32'hF << (4 * l))) lane = l;
            end
            if (lane < 0) fail("summary write mask");
            else if (!owned_given.exists(h))
              fail($sformatf("summary write to handle %h not owned", h));
            else begin
              summary_mem[h][buf_cmd.word*8+lane] = buf_cmd.data[32*lane+:32];
              last_write[h] = cycle;
            end
          end
          BufRelease: begin
            releases_seen++;
            if (full_watch && unit_db.exists(h) && unit_db[h].has_place &&
                die_channel(unit_db[h].place_pua.die) != full_channel)
              other_releases++;
            if (port_test && unit_db.exists(h) && unit_db[h].has_place && unit_db[h].passed &&
                !unit_db[h].released && die_channel(unit_db[h].place_pua.die) == PortChannel &&
                port_release_open != 0)
              port_release_open--;
            if (h == PadHandle) fail("pad handle released");
            else if (!unit_db.exists(h)) fail($sformatf("release of unknown handle %h", h));
            else if (!unit_db[h].passed)
              fail($sformatf("handle %h released before its program passed", h));
            else if (unit_db[h].released) fail($sformatf("handle %h released twice", h));
            else if (unit_db[h].copies_due != 0)
              fail($sformatf("handle %h released under a copy", h));
            else begin
              unit_db[h].released = 1;
              if (unit_db[h].owned) begin
                gc_release_due = 1;
                gc_released_count++;
              end
            end
          end
          BufCopy: begin
            copies_seen++;
            port_copy_from.delete(buf_cmd.dest);
            // The copy may leave before the lookup result is taken
            if (!copy_due.exists(buf_cmd.dest)) begin
              if (!lookup_handle.exists(buf_cmd.dest)) fail("copy nobody asked for");
              else if (lookup_handle[buf_cmd.dest] != h) fail("early copy of the wrong handle");
              else if (unit_db.exists(h) && unit_db[h].released) fail("copy after release");
              else copy_early[buf_cmd.dest] = h;
            end else begin
              if (copy_due[buf_cmd.dest] != h) fail("copy of the wrong handle");
              if (unit_db.exists(h) && unit_db[h].released) fail("copy after release");
              if (unit_db.exists(h)) unit_db[h].copies_due--;
              copy_due.delete(buf_cmd.dest);
            end
          end
          default: fail("unexpected buffer command");
        endcase
      end

      // Error handler
      if (fail_valid && fail_defer) begin
        automatic longint key = block_key(fail_stream, fail_die, fail_superblock);
        if (!defer_start.exists(key)) defer_start[key] = cycle;
      end else if (fail_valid) begin
        automatic int found = sumdefer_test ? -1 : 0;
        if (sumdefer_test) begin
          automatic longint key = block_key(fail_stream, fail_die, fail_superblock);
          if (!fail_summary && defer_start.exists(key)) begin
            if (defer_free[key]) sumdefer_hits++;
            defer_start.delete(key);
          end
          if (!fail_summary) defer_free.delete(key);
          foreach (fail_check_q[i]) begin
            if (found < 0 && fail_check_q[i].stream == fail_stream &&
                fail_check_q[i].die == fail_die && fail_check_q[i].slot == fail_slot)
              found = i;
          end
        end
        if (fail_check_q.size() == 0 || found < 0) begin
          fail("program fail event with no failed program");
        end else begin
          automatic fail_rec_t rec = fail_check_q[found];
          fail_check_q.delete(found);
          if (fail_stream != stream_t'(rec.stream) || fail_die != rec.die ||
              fail_slot != rec.slot || fail_planes != rec.planes || fail_superblock != rec.sb)
            fail($sformatf("program fail event fields, planes %b expected %b", fail_planes,
                           rec.planes));
          reissue_q.push_back(rec);
        end
      end
      if (reissue_valid && reissue_ready) begin
        reissue_valid <= 0;
      end else if (!reissue_valid && !reissue_busy && reissue_q.size() > 0 &&
                   (!overlap_errors || (take_wait_q.size() == 0 && (!take_phase ||
                   die_channel(reissue_q[0].die) != die_channel(take_cur.die))))) begin
        reissue_cur = reissue_q.pop_front();
        reissue_busy = 1;
        reissue_ended = 0;
        reissue_at = cycle;
        if (overlap_errors && take_phase) overlap_starts++;
        reissue_valid <= 1;
        reissue_stream <= stream_t'(reissue_cur.stream);
        reissue_die <= reissue_cur.die;
        reissue_slot <= reissue_cur.slot;
        swaps_due = reissue_cur.units.size();
        swaps_done = 0;
        slow_end = 0;
        if (slow_end_rate != 0) slow_end = chance(slow_end_rate);
        slow_wait = 0;
        // Re-issued units go to the GC stream in beat order
        foreach (reissue_cur.units[i]) begin
          if (!cpl_test) order_q[StreamGc].push_back(reissue_cur.units[i]);
          unit_db[reissue_cur.units[i]].stream = StreamGc;
          reissued_units++;
        end
      end
      // With a re-issue beside the takeover, a swap of a unit of the
      // re-issued program belongs to the re-issue
      err_is_take = err_map_valid && take_active;
      if (err_is_take && overlap_errors && reissue_busy) begin
        foreach (reissue_cur.units[i]) begin
          automatic handle_t h = reissue_cur.units[i];
          if (lpn_t'(unit_db[h].lpn) == err_map.lpn &&
              err_map.expected == pua_to_entry(reissue_old[h]))
            err_is_take = 0;
        end
      end
      if (err_is_take) begin
        automatic take_rec_t t = takes[$];
        automatic pua_t old = entry_to_pua(err_map.expected);
        automatic pua_t pua = entry_to_pua(err_map.new_entry);
        if (!pua_handle.exists(old) ||
            unit_db[pua_handle[old]].lpn != host_lpn_t'(err_map.lpn)) begin
          fail($sformatf("takeover swap of LPN %h from %h, no such unit there", err_map.lpn,
                         err_map.expected));
        end else begin
          automatic handle_t h = pua_handle[old];
          if (err_map.op != MapCas || old.die != t.die || old.superblock != t.sb ||
              !t.planes[old.plane])
            fail($sformatf("takeover swap of LPN %h from %h outside the block", err_map.lpn,
                           err_map.expected));
          if (unit_db[h].has_place && unit_db[h].place_pua != old)
            fail($sformatf("takeover swap of handle %h from %h, placed at %h", h,
                           err_map.expected, unit_db[h].place_pua));
          if (unit_db[h].passed) fail($sformatf("takeover of handle %h that passed", h));
          foreach (t.swapped[i]) if (t.swapped[i] == h) fail("unit taken over twice");
          takes[$].swapped.push_back(h);
          taken_old[h] = old;
          old_copy[old] = 1;
          unit_db[h].taken = 1;
          unit_db[h].reissued = 1;
          unit_db[h].stream = StreamGc;
          unit_db[h].has_place = 0;
          unit_db[h].has_map = 1;
          unit_db[h].map_pua = pua;
          reunit_edge[pua] = cycle - 2;
          pua_handle[pua] = h;
          if (cpl_test) gc_stage(h, cycle - 2);
          else order_q[StreamGc].push_back(h);
          if (unit_db[h].owned) gc_carried[h] = cycle;
          reissued_units++;
          late_arm(h, old);
        end
      end else if (err_map_valid) begin
        automatic int found = -1;
        foreach (reissue_cur.units[i]) begin
          automatic handle_t h = reissue_cur.units[i];
          if (found < 0 && lpn_t'(unit_db[h].lpn) == err_map.lpn &&
              err_map.expected == pua_to_entry(reissue_old[h]))
            found = i;
        end
        if (!reissue_busy || found < 0 || err_map.op != MapCas) begin
          fail($sformatf("re-issue swap of LPN %h from %h not expected", err_map.lpn,
                         err_map.expected));
        end else begin
          automatic handle_t h = reissue_cur.units[found];
          automatic pua_t pua = entry_to_pua(err_map.new_entry);
          unit_db[h].has_map = 1;
          unit_db[h].map_pua = pua;
          if (unit_db[h].has_place && unit_db[h].place_pua != pua) fail("re-issue map PUA");
          reunit_edge[pua] = cycle - 2;
          pua_handle[pua] = h;
          if (cpl_test) gc_stage(h, cycle - 2);
          if (unit_db[h].owned) gc_carried[h] = cycle;
          swaps_done++;
          late_arm(h, reissue_old[h]);
        end
      end
      if (reissue_done_valid && reissue_done_ready) begin
        sb_passed[reissue_cur.sb]++;
        reissue_ended = 1;
        if (reissue_cur.summary && sumdefer_test)
          defer_free[block_key(reissue_cur.stream, reissue_cur.die, reissue_cur.sb)] = 1;
        if (reissue_cur.summary) begin
          for (int p = 0; p < Planes; p++) begin
            for (int k = 0; k < SummaryHandles; k++) begin
              if (reissue_cur.planes[p] && reissue_handles[p][k] != reissue_cur.handles[p][k])
                fail($sformatf("re-issue summary handle plane %0d index %0d is %h, expected %h",
                               p, k, reissue_handles[p][k], reissue_cur.handles[p][k]));
            end
          end
        end
        // Then every other program on the failed blocks is taken over
        if (overlap_errors) begin
          take_wait_q.push_back(reissue_cur);
          reissue_busy = 0;
        end else begin
          take_cur = reissue_cur;
          take_phase = 1;
          take_pending = 1;
          take_hold = 0;
        end
      end
      foreach (defer_start[key]) begin
        if (defer_start[key] + 20000 < cycle && !defer_free.exists(key)) defer_free[key] = 0;
      end
      // In the summary fail test the takeover waits for the block's summary
      // program to complete, so that it completes before the mark
      if (take_pending) begin
        automatic bit summary_done = !sumfail_test;
        foreach (done_progs[i]) begin
          if (done_progs[i].summary && done_progs[i].stream == take_cur.stream &&
              done_progs[i].die == take_cur.die && done_progs[i].sb == take_cur.sb &&
              done_progs[i].done_at >= take_cur.at)
            summary_done = 1;
        end
        take_hold++;
        if (summary_done || take_hold > 5000) begin
          take_pending = 0;
          take_valid <= 1;
          take_stream <= stream_t'(take_cur.stream);
          take_die <= take_cur.die;
          take_superblock <= take_cur.sb;
          take_planes <= take_cur.planes;
        end
      end
      if (overlap_errors && !take_phase && take_wait_q.size() > 0) begin
        take_cur = take_wait_q.pop_front();
        take_phase = 1;
        take_valid <= 1;
        take_stream <= stream_t'(take_cur.stream);
        take_die <= take_cur.die;
        take_superblock <= take_cur.sb;
        take_planes <= take_cur.planes;
      end
      if (slow_end && reissue_busy && !(overlap_errors ? reissue_ended : take_phase) &&
          (swaps_done == swaps_due)) begin
        automatic bit all_passed = 1;
        foreach (reissue_cur.units[i]) begin
          if (!unit_db[reissue_cur.units[i]].passed) all_passed = 0;
        end
        slow_wait++;
        // A new program may be held up behind the re-issue itself
        if (all_passed || slow_wait > 20000) begin
          if (all_passed) slow_ends++;
          slow_end = 0;
        end
      end
      reissue_done_ready <= reissue_busy && !(overlap_errors ? reissue_ended : take_phase) &&
                            (swaps_done == swaps_due) && !reissue_valid && !slow_end;
      if (take_valid && take_ready) begin
        automatic take_rec_t t;
        t.stream = take_cur.stream;
        t.die = take_cur.die;
        t.sb = take_cur.sb;
        t.planes = take_cur.planes;
        t.mark_at = cycle;
        t.done = 0;
        t.summary = 0;
        takes.push_back(t);
        for (int e = early_q.size() - 1; e >= 0; e--) begin
          if (early_q[e].stream == t.stream && early_q[e].die == t.die && early_q[e].sb == t.sb)
            begin
            early_q[e].planes &= ~t.planes;
            if (early_q[e].planes == '0) early_q.delete(e);
          end
        end
        take_active = 1;
        take_valid <= 0;
      end
      if (take_done_valid && take_done_ready) begin
        if (!take_active) fail("takeover end without a takeover");
        takes[$].done = 1;
        takes[$].summary = take_summary;
        takes[$].handles = take_handles;
        take_active = 0;
        take_phase = 0;
        if (!overlap_errors) reissue_busy = 0;
      end
      take_done_ready <= take_active && chance(50);

      // Lookups
      if (pend_lookup_valid && pend_lookup_ready) begin
        lookup_sent[pend_lookup.dest] = cycle;
        if (room_test) room_taken[pend_lookup.dest] = cycle;
        if (port_test) port_copy_from[pend_lookup.dest] = cycle;
        pend_lookup_valid <= 0;
        if (port_test) port_lookup();
      end else if (port_test && !pend_lookup_valid) begin
        port_lookup();
      end else if (late_armed && late_flip_seen && late_wait == 0 && !pend_lookup_valid) begin
        late_armed <= 0;
        late_sent++;
        pend_lookup_valid <= 1;
        pend_lookup <= '{pua: late_pua, dest: late_dest};
      end else if (!late_armed && !pend_lookup_valid && mapped_q.size() > 0 &&
                   chance(lookup_rate)) begin
        automatic handle_t h = mapped_q[$urandom%mapped_q.size()];
        automatic host_dest_t dest = host_dest_t'(next_dest++);
        if (unit_db.exists(h) && !lookup_handle.exists(dest)) begin
          lookup_handle[dest] = h;
          lookup_pua[dest] = unit_db[h].map_pua;
          pend_lookup_valid <= 1;
          pend_lookup <= '{pua: unit_db[h].map_pua, dest: dest};
        end
      end
      if (pend_result_valid && pend_result_ready) begin
        automatic host_dest_t dest = pend_result.dest;
        lookups_done++;
        if (room_test) begin
          room_done[dest] = cycle;
          room_result_hit[dest] = pend_result.hit;
          room_full_at_result[dest] = !u_dut.u_pend.copy_room[RoomChannel];
        end
        if (!pend_result.hit) port_copy_from.delete(dest);
        if (!lookup_handle.exists(dest)) begin
          fail("result for no lookup");
        end else begin
          automatic handle_t h = lookup_handle[dest];
          // A lookup that still names the PUA a unit was re-issued from hits
          // that slot, which leaves the lookups only after a drain
          if (unit_db.exists(h) && lookup_pua.exists(dest) &&
              ((reissue_old.exists(h) && reissue_old[h] == lookup_pua[dest] &&
                unit_db[h].has_map && unit_db[h].map_pua != lookup_pua[dest]) ||
               (unit_db[h].taken && taken_old.exists(h) && taken_old[h] == lookup_pua[dest])))
              begin
            if (!pend_result.hit)
              fail($sformatf("lookup of %h missed the slot of re-issued handle %h",
                             lookup_pua[dest], h));
            else if (drain_set.exists(dest)) late_hits++;
          end
          if (unit_db.exists(h) && unit_db[h].reissued) begin
            // The map of a re-issued unit moves under the lookup, so only the
            // copy it decides is checked
            if (pend_result.hit && unit_db[h].passed) late_after_pass++;
            if (pend_result.hit && !copy_early.exists(dest)) begin
              if (unit_db[h].released) fail("hit after release");
              copy_due[dest] = h;
              unit_db[h].copies_due++;
            end else if (pend_result.hit) begin
              copy_early.delete(dest);
            end
          end else if (unit_db.exists(h)) begin
            if (pend_result.pua != unit_db[h].map_pua) fail("lookup result PUA");
            if (unit_db[h].passed && unit_db[h].passed_at < lookup_sent[dest] && pend_result.hit)
              fail($sformatf("lookup hit on handle %h whose program had passed", h));
            if (!unit_db[h].passed && !pend_result.hit)
              fail($sformatf("lookup missed handle %h still pending", h));
            if (pend_result.hit) begin
              hits++;
              if (copy_early.exists(dest)) begin
                copy_early.delete(dest);
              end else begin
                if (unit_db[h].released) fail("hit after release");
                copy_due[dest] = h;
                unit_db[h].copies_due++;
              end
            end else if (copy_early.exists(dest)) begin
              fail("copy for a lookup that missed");
            end
          end
          lookup_handle.delete(dest);
          lookup_sent.delete(dest);
          lookup_pua.delete(dest);
          drain_set.delete(dest);
        end
      end

      // Read router model of the drain: a flip waits for every lookup
      // decided before it
      if (drain_flip) begin
        drain_set.delete();
        foreach (lookup_pua[d]) drain_set[d] = 1;
        drain_wait = 1;
      end
      if (late_armed && late_flip_seen && late_wait > 0) late_wait--;
      if (late_armed && drain_flip && !late_flip_seen) begin
        late_flip_seen = 1;
        late_wait = 3;
      end
      drain_done <= drain_wait && !drain_flip && (drain_set.size() == 0) && chance(70);

      // Fences
      if (fence_valid && fence_ready) begin
        automatic handle_t open_units[$];
        foreach (host_accepted[i]) begin
          if (unit_db.exists(host_accepted[i]) && !unit_db[host_accepted[i]].passed)
            open_units.push_back(host_accepted[i]);
        end
        host_accepted = open_units;
        fence_units.push_back(open_units);
        fence_tags.push_back(fence_tag);
        fence_valid <= 0;
      end
      if (fence_done_valid && fence_done_ready) begin
        fences_done++;
        if (fence_tags.size() == 0) begin
          fail("fence done without a fence");
        end else begin
          automatic handle_t list[$] = fence_units.pop_front();
          if (fence_tags.pop_front() != fence_done_tag) fail("fence done out of order");
          if (fence_done_lost) fail("fence done with a lost unit, with no fatal error");
          foreach (list[i]) begin
            if (unit_db.exists(list[i]) && !unit_db[list[i]].passed)
              fail($sformatf("fence done before handle %h passed", list[i]));
          end
        end
      end
      if (!fence_valid && chance(fence_rate) && (units_sent < host_units)) begin
        fence_valid <= 1;
        fence_tag   <= fence_next_tag++;
      end

      // Unit sources
      if (host_unit_valid && host_unit_ready) host_unit_valid <= 0;
      if ((!host_unit_valid || host_unit_ready) && units_sent < host_units && chance(90)) begin
        automatic handle_t h = next_handle++;
        host_unit_valid <= 1;
        host_unit <= '{
            lpn: lpn_t'($urandom),
            seq: next_seq++,
            handle: h,
            tag: tag_t'(h >> 5),
            index: unit_index_t'(h),
            cold: chance(30)
        };
        units_sent++;
      end
      if (gc_unit_valid && gc_unit_ready) gc_unit_valid <= 0;
      if ((!gc_unit_valid || gc_unit_ready) && gc_every != 0 && units_sent < host_units && chance(
              100 / gc_every
          )) begin
        automatic handle_t h = next_handle++;
        automatic lpn_t lpn = lpn_t'(32'h4000_0000 + gc_sent);
        gc_unit_valid <= 1;
        gc_unit <= '{
            lpn: lpn,
            seq: seq_t'($urandom),
            handle: h,
            victim: pua_t'({1'b0, lpn} ^ 32'h5A5A),
            slot: relocation_slot_t'(gc_sent)
        };
        gc_sent++;
      end

      // Held-slot query of a block: busy while a program of it has started
      // and not completed, idle for a superblock never used
      if (cpl_test && !query_sweeping) begin
        if (query_left > 0) begin
          query_left--;
        end else begin
          if (query_expect == 1 && open_progs.exists(query_key) &&
              !block_taken(query_stream, query_die, query_superblock)) begin
            query_busy_checks++;
            if (!query_busy)
              fail($sformatf("query of stream %0d die %0d sb %0d planes %b idle with a program held",
                             query_stream, query_die, query_superblock, query_planes));
          end else if (query_expect == 0 && block_unused(query_superblock)) begin
            query_idle_checks++;
            if (query_busy)
              fail($sformatf("query of stream %0d die %0d sb %0d busy, superblock never used",
                             query_stream, query_die, query_superblock));
          end
          query_expect = -1;
          if (chance(60) && open_progs.size() > 0) begin
            automatic int seen = 0;
            foreach (open_progs[k]) begin
              if (open_progs[k].start + 8 <= cycle) begin
                seen++;
                if ($urandom % seen == 0) query_key = k;
              end
            end
            if (seen > 0) begin
              query_expect = 1;
              query_stream <= stream_t'(open_progs[query_key].stream);
              query_die <= open_progs[query_key].die;
              query_superblock <= open_progs[query_key].sb;
              query_planes <= plane_mask_t'(1 + $urandom % ((1 << Planes) - 1));
            end
          end else begin
            automatic superblock_t b = superblock_t'($urandom % Superblocks);
            if (block_unused(b)) begin
              query_expect = 0;
              query_stream <= stream_t'($urandom % Streams);
              query_die <= die_t'($urandom % Dies);
              query_superblock <= b;
              query_planes <= plane_mask_t'(1 + $urandom % ((1 << Planes) - 1));
            end
          end
          query_left = 12;
        end
      end

      // Backpressure
      host_map_ready <= !chance(pressure);
      gc_map_ready <= !chance(pressure);
      sb_req_ready <= !chance(pressure);
      sb_closed_ready <= !chance(pressure);
      prog_req_ready <= !chance(pressure);
      pend_result_ready <= !chance(pressure);
      fence_done_ready <= !chance(pressure);
      buf_cmd_ready <= !chance(pressure) && !room_hold;
    end
  end

  // Scenario probes of the pool test: a channel's pool full while it holds a
  // failed program and a summary program with a fence open, and a store port
  // wanted by all four users in one cycle
  for (genvar c = 0; c < Channels; c++) begin : g_probe
    always @(posedge clk) begin
      if (rst_n) begin
        automatic bit full = 1;
        automatic bit failed = 0;
        automatic bit summary = 0;
        automatic bit taken = 0;
        for (int k = 0; k < PoolSlots; k++) begin
          if (!u_dut.u_pend.g_chan[c].u_chan.busy_q[k]) full = 0;
          else begin
            if (u_dut.u_pend.g_chan[c].u_chan.fail_planes_q[k] != '0) failed = 1;
            if (u_dut.u_pend.g_chan[c].u_chan.hdr_q[k].summary) summary = 1;
            if (u_dut.u_pend.g_chan[c].u_chan.taken_q[k] != '0) taken = 1;
          end
        end
        if (full) pool_full_cycles++;
        if (full && failed && summary && u_dut.fence_active_q) pool_mixed_cycles++;
        if (full && (failed || u_dut.u_pend.u_recover.u_take.busy_o) && taken && summary &&
            u_dut.fence_active_q)
          pool_take_cycles++;
        if (u_dut.u_pend.g_chan[c].u_chan.u_store.ds_en_i && u_dut.u_pend.g_chan[c].u_chan.u_store.want_write &&
            u_dut.u_pend.g_chan[c].u_chan.u_store.copy_valid &&
            u_dut.u_pend.g_chan[c].u_chan.u_store.release_valid)
          port_contended_cycles++;
      end
    end
  end

  // Wait until every channel of the mask holds PoolSlots programs whose
  // completions are held back
  task automatic wait_pool_full(logic [Channels-1:0] mask, string what);
    longint unsigned start = cycle;
    bit full = 0;
    while (!full && cycle - start < 60000) begin
      @(posedge clk);
      full = 1;
      for (int c = 0; c < Channels; c++) if (mask[c] && open_count[c] < PoolSlots) full = 0;
    end
    if (!full) fail($sformatf("%s: the pool never filled with held programs", what));
  endtask

  // Channel 0's completions held until its pool is full, then every
  // channel's, then all of them returned
  task automatic pool_full_phases();
    hold_mask = 1;
    wait_pool_full(1, "channel 0");
    full_channel = 0;
    full_watch = 1;
    repeat (3000) @(posedge clk);
    full_watch = 0;
    $display("[%0d] channel 0 full %0d cycles: starts %0d, other channels issued %0d completed %0d released %0d, host stalls %0d",
             cycle, full_cycles, full_starts, other_issues, other_cpl, other_releases, host_stalls);
    if (full_starts != 0) fail("a program started on channel 0 while its pool was full");
    if (other_cpl == 0 || other_releases == 0)
      fail("no other channel completed and released a program while channel 0 was full");
    if (host_stalls == 0) fail("host placement never stalled on the full pool");
    hold_mask = '0;
    repeat (1000) @(posedge clk);
    hold_mask = '1;
    wait_pool_full('1, "every channel");
    repeat (3000) @(posedge clk);
    $display("[%0d] every channel full, peak programs per channel %0d %0d", cycle, open_peak[0],
             open_peak[Channels-1]);
    hold_mask = '0;
  endtask

  // Copy room test. The channel's completions are held, so its units stay
  // pending, and buf_cmd is held low while hits of one of them fill its copy
  // queue. A lookup of a passed unit of the channel must then leave the
  // lookup stage two cycles after it was taken, and a lookup of the pending
  // unit must wait until buf_cmd moves again.
  task automatic room_offer(handle_t h, output host_dest_t dest, output longint unsigned at);
    dest = host_dest_t'(next_dest++);
    lookup_handle[dest] = h;
    lookup_pua[dest] = unit_db[h].map_pua;
    pend_lookup_valid <= 1;
    pend_lookup <= '{pua: unit_db[h].map_pua, dest: dest};
    at = cycle;
  endtask

  task automatic room_wait(host_dest_t dest, int unsigned limit);
    longint unsigned start = cycle;
    while (!room_done.exists(dest) && cycle - start < limit) begin
      @(posedge clk);
      #1;
    end
  endtask

  function automatic bit room_unit(handle_t h, bit passed);
    return unit_db.exists(h) && unit_db[h].stream >= 0 && unit_db[h].has_map &&
        unit_db[h].passed == passed && !unit_db[h].reissued &&
        die_channel(unit_db[h].map_pua.die) == RoomChannel &&
        pua_handle.exists(unit_db[h].map_pua) && pua_handle[unit_db[h].map_pua] == h;
  endfunction

  task automatic room_phases();
    handle_t miss_handle;
    handle_t hit_handle;
    host_dest_t dest;
    longint unsigned offered;
    longint unsigned start;
    longint unsigned released;
    int unsigned fills;
    bit found;

    // A passed unit of the channel, then its completions held
    start = cycle;
    found = 0;
    while (!found && cycle - start < 20000) begin
      @(posedge clk);
      #1;
      foreach (unit_db[h]) if (room_unit(h, 1)) found = 1;
    end
    if (!found) begin
      fail("copy room test: no unit of the channel passed");
      return;
    end
    hold_mask[RoomChannel] = 1'b1;
    while (cpl_pending && die_channel(progs[cpl_prog].die) == RoomChannel) begin
      @(posedge clk);
      #1;
    end

    // A pending unit of the channel
    start = cycle;
    found = 0;
    while (!found && cycle - start < 20000) begin
      @(posedge clk);
      #1;
      foreach (mapped_q[i]) begin
        if (!found && room_unit(mapped_q[i], 0)) begin
          hit_handle = mapped_q[i];
          found = 1;
        end
      end
    end
    if (!found) begin
      fail("copy room test: no unit of the channel mapped while its completions were held");
      hold_mask = '0;
      return;
    end

    // Hits with buf_cmd held until the copy queue stays full
    room_hold = 1;
    repeat (4) @(posedge clk);
    #1;
    fills = 0;
    while (u_dut.u_pend.copy_room[RoomChannel] && fills < 32) begin
      room_offer(hit_handle, dest, offered);
      room_wait(dest, 100);
      if (!room_done.exists(dest) || !room_result_hit[dest]) begin
        fail("copy room test: a hit with copy room gave no hit result");
        room_hold = 0;
        hold_mask = '0;
        return;
      end
      fills++;
      repeat (8) @(posedge clk);
      #1;
    end
    if (u_dut.u_pend.copy_room[RoomChannel]) begin
      fail("copy room test: the copy queue never filled");
      room_hold = 0;
      hold_mask = '0;
      return;
    end

    // A miss on the full channel
    found = 0;
    foreach (unit_db[h]) begin
      if (!found && room_unit(h, 1)) begin
        miss_handle = h;
        found = 1;
      end
    end
    room_offer(miss_handle, dest, offered);
    room_wait(dest, RoomHold);
    if (!room_taken.exists(dest) || room_taken[dest] != offered + 1)
      fail("copy room test: the miss was not taken at once by the free lookup stage");
    if (!room_done.exists(dest)) begin
      fail($sformatf(
           "copy room test: the miss of %h still waited in the lookup stage %0d cycles after it was taken, behind the full copy queue",
           unit_db[miss_handle].map_pua, RoomHold));
      room_hold = 0;
      room_wait(dest, 1000);
      hold_mask = '0;
      return;
    end
    $display("[%0d] copy room test: %0d hits filled the copy queue, miss answered %0d cycles after it was taken",
             cycle, fills, room_done[dest] - room_taken[dest]);
    if (room_done[dest] - room_taken[dest] != 2)
      fail($sformatf("copy room test: miss answered %0d cycles after it was taken, expected 2",
                     room_done[dest] - room_taken[dest]));
    if (room_result_hit[dest]) fail("copy room test: the lookup of a passed unit hit");
    if (!room_full_at_result[dest])
      fail("copy room test: the copy queue had room when the miss left, so the case was not made");

    // A hit on the full channel waits for copy room
    if (unit_db[hit_handle].passed) fail("copy room test: the pending unit passed while held");
    room_offer(hit_handle, dest, offered);
    repeat (RoomHold) @(posedge clk);
    #1;
    if (!room_taken.exists(dest) || room_taken[dest] != offered + 1)
      fail("copy room test: the hit was not taken at once by the free lookup stage");
    if (room_done.exists(dest))
      fail($sformatf("copy room test: a hit left the lookup stage %0d cycles after it was taken, with the copy queue full",
                     room_done[dest] - room_taken[dest]));
    if (u_dut.u_pend.copy_room[RoomChannel])
      fail("copy room test: the copy queue had room while buf_cmd was held");
    room_hold = 0;
    released = cycle;
    room_wait(dest, 1000);
    if (!room_done.exists(dest)) fail("copy room test: the hit never left once buf_cmd moved");
    else if (!room_result_hit[dest]) fail("copy room test: the held hit was answered as a miss");
    else if (room_done[dest] <= released)
      fail("copy room test: the hit left before buf_cmd moved");
    else
      $display("[%0d] copy room test: hit answered %0d cycles after buf_cmd moved", cycle,
               room_done[dest] - released);
    hold_mask = '0;
  endtask

  // Run
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    host_units = 3000;
    owned_taken = 0;
    owned_expected = 0;
    gc_data_issued = 0;
    gc_every = 0;
    pressure = 0;
    retire_rate = 0;
    fence_rate = 0;
    lookup_rate = 20;
    reset_at = 0;
    fail_rate = 0;
    pool_full_cycles = 0;
    pool_mixed_cycles = 0;
    pool_test = (test_name == "pool");
    port_contended_cycles = 0;
    fails_seen = 0;
    reissued_units = 0;
    reissue_valid = 0;
    reissue_done_ready = 0;
    take_valid = 0;
    take_done_ready = 0;
    drain_done = 0;
    late_hits = 0;
    late_sent = 0;
    late_rate = (test_name == "pool" || test_name == "take") ? 30 : 0;
    sumdefer_test = (test_name == "sumdefer");
    sumfail_test = (test_name == "sumfail") || sumdefer_test;
    sumdefer_hits = 0;
    sumfail_blocks = 0;
    sumfail_hits = 0;
    take_pending = 0;
    take_hold = 0;
    slow_end_rate = (test_name == "take") ? 50 : 0;
    slow_end = 0;
    slow_ends = 0;
    late_after_pass = 0;
    takes_queued = 0;
    takes_early = 0;
    takes_filling = 0;
    takes_summary = 0;
    pool_take_cycles = 0;
    hold_mask = '0;
    port_lookups = 0;
    port_reads = 0;
    cpl_burst = 0;
    cpl_taken = 0;
    cpl_last_channel = Channels - 1;
    cpl_last_at = 0;
    cpl_switches = 0;
    cpl_out_of_order = 0;
    cpl_fails = 0;
    overlap_starts = 0;
    durable_moves = 0;
    carried_freezes = 0;
    query_busy_checks = 0;
    query_idle_checks = 0;
    query_sweep_checks = 0;
    query_sweeping = 0;
    query_stream = '0;
    query_die = '0;
    query_superblock = '0;
    query_planes = '0;
    full_watch = 0;
    full_channel = 0;
    full_cycles = 0;
    full_starts = 0;
    other_cpl = 0;
    other_releases = 0;
    other_issues = 0;
    host_stalls = 0;
    foreach (open_peak[c]) open_peak[c] = 0;
    if (test_name == "pool") begin
      // Host streams only, so that the GC stream carries the re-issued units
      pressure = 30;
      fence_rate = 5;
      fail_rate = 8;
      lookup_rate = 60;
      host_units = 8000;
    end
    if (test_name == "take") begin
      // Host streams only, failing programs often near the summary pages
      pressure = 20;
      fence_rate = 2;
      fail_rate = 15;
      lookup_rate = 70;
      host_units = 6000;
    end
    if (sumfail_test) begin
      // Host streams only, with program fails only where the test puts them
      pressure = 10;
      lookup_rate = 30;
      host_units = 4000;
    end
    room_test = (test_name == "copy_room");
    room_hold = 0;
    if (room_test) begin
      // Host streams only, with lookups only where the test makes them
      lookup_rate = 0;
      host_units = 3000;
    end
    port_test = (test_name == "port");
    cpl_test = (test_name == "cpl");
    overlap_errors = cpl_test;
    if (port_test) begin
      // Host streams with every buffer command taken at once, so that
      // releases leave while the channel's store is busy with the rest
      host_units = 5000;
      fence_rate = 1;
    end
    if (cpl_test) begin
      // Host and GC streams with program fails on both
      gc_every = 4;
      pressure = 10;
      fail_rate = 12;
      lookup_rate = 40;
      late_rate = 20;
      fence_rate = 1;
      host_units = 5000;
    end
    if (test_name == "pool_full") begin
      // Host and GC streams, so that the GC stream takes the last slot
      gc_every = 4;
      pressure = 10;
      lookup_rate = 30;
      host_units = 6000;
    end
    if (test_name == "random") begin
      gc_every = 5;
      pressure = 30;
      retire_rate = 40;
      fence_rate = 1;
      lookup_rate = 40;
      reset_at = 20000 + ($urandom % 5000);
    end
    void'($value$plusargs("fail_rate=%d", fail_rate));
    void'($value$plusargs("late_rate=%d", late_rate));
    void'($value$plusargs("slow_end_rate=%d", slow_end_rate));
    $display("test %s seed %0d", test_name, seed);
    host_unit_valid = 0;
    gc_unit_valid = 0;
    fence_valid = 0;
    sb_grant_valid = 0;
    prog_cpl_valid = 0;
    pend_lookup_valid = 0;
    own_valid = 0;
    pend_rd_en = '0;
    host_map_ready = 1;
    gc_map_ready = 1;
    sb_req_ready = 1;
    sb_closed_ready = 1;
    prog_req_ready = 1;
    pend_result_ready = 1;
    fence_done_ready = 1;
    buf_cmd_ready = 1;
    cfg = '0;
    cfg.pad_handle = PadHandle;
    cfg.pad_timeout = 300;
    next_handle = 1;
    next_own = OwnBase;
    next_seq = 1;
    next_dest = 0;
    next_prog_id = 0;
    sb_next = 0;
    fence_next_tag = 0;
    clear_model();
    #1;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    wait (init_done);
    if (test_name == "pool_full") pool_full_phases();
    if (room_test) room_phases();
    if (reset_at != 0) begin
      repeat (reset_at) @(posedge clk);
      $display("[%0d] reset in traffic", cycle);
      apply_reset(4);
      @(posedge clk);
      if (host_unit_ready || fence_ready || pend_lookup_ready || prog_cpl_ready || own_ready)
        fail("ready during the sweep");
      wait (init_done);
    end
    wait (units_sent >= host_units);
    repeat (50) @(posedge clk);
    wait (idle && !fence_valid && fence_tags.size() == 0 && done_q.size() == 0);
    repeat (20) @(posedge clk);
    if (cpl_test) query_sweep();
    finish_checks();
  end

  initial begin
    #1;
    while (cycle < Watchdog) @(posedge clk);
    $display(
        "ERROR: watchdog at cycle %0d: %0d of %0d host units sent, %0d programs at the die, %0d copies, %0d releases",
        cycle, units_sent, host_units, progs.size(), copies_seen, releases_seen);
    if (reissue_busy)
      $display(
          "re-issue of stream %0d die %0d slot %0d open since %0d, %0d of %0d swaps, %0d fails queued",
          reissue_cur.stream, reissue_cur.die, reissue_cur.slot, reissue_at, swaps_done, swaps_due,
          reissue_q.size());
    if (take_phase)
      $display("takeover of stream %0d die %0d sb %0d open, %0d units moved, %0d fails queued",
               take_cur.stream, take_cur.die, take_cur.sb, takes.size() ? takes[$].swapped.size() : 0,
               reissue_q.size());
    if (cpl_pending && !prog_cpl_ready)
      $display("completion of die %0d waiting since before the watchdog", prog_cpl.die);
    report_new_modes();
    $display("TEST FAILED");
    $finish;
  end

  // Every takeover moved exactly the units on its planes of the programs
  // outstanding at its mark, and handed back the handles of a summary
  // program among them
  task automatic check_takes();
    foreach (takes[t]) begin
      automatic bit expect_summary = 0;
      automatic bit maybe_summary = 0;
      automatic int expected = 0;
      if (!takes[t].done) begin
        fail("takeover never ended");
        continue;
      end
      foreach (done_progs[i]) begin
        automatic prog_rec_t p = done_progs[i];
        automatic plane_mask_t earlier = '0;
        automatic plane_mask_t fresh;
        automatic plane_mask_t held = '0;
        automatic bit early_take;
        if (p.stream != takes[t].stream || p.die != takes[t].die || p.sb != takes[t].sb) continue;
        // A program that completed before the mark is read only for the
        // planes it was held on that no earlier takeover read
        early_take = (p.done_at <= takes[t].mark_at);
        for (int j = 0; j < t; j++) begin
          if (takes[j].stream == p.stream && takes[j].die == p.die && takes[j].sb == p.sb &&
              (early_take ? (takes[j].mark_at >= p.done_at) :
               (takes[j].mark_at < p.done_at && prog_started(p, takes[j].mark_at))))
            earlier |= takes[j].planes & p.planes;
          if (early_take && takes[j].stream == p.stream && takes[j].die == p.die &&
              takes[j].sb == p.sb &&
              ((takes[j].mark_at < p.done_at && prog_started(p, takes[j].mark_at)) ||
               (takes[j].mark_at >= p.done_at && (takes[j].planes & p.early) != '0)))
            held = p.planes;
        end
        // A summary program still held for an earlier takeover when a later
        // fail of its block came may be held again for that fail's takeover
        if (early_take && p.summary && (takes[t].planes & held & ~p.early & ~earlier) != '0)
          maybe_summary = 1;
        fresh = takes[t].planes & (early_take ? p.early : p.planes) & ~earlier;
        if (fresh == '0) continue;
        if (early_take) takes_early++;
        if (p.summary) begin
          if (p.issued_at < takes[t].mark_at) expect_summary = 1;
          else maybe_summary = 1;
          if (takes[t].summary) begin
            foreach (p.handles[k]) begin
              automatic pua_t pua = layout(p.sb, p.die, p.page, p.planes, k);
              if (fresh[pua.plane] && (k % 4) < SummaryHandles &&
                  takes[t].handles[pua.plane][k%4] != p.handles[k])
                fail($sformatf("takeover summary handle plane %0d index %0d is %h, expected %h",
                               pua.plane, k % 4, takes[t].handles[pua.plane][k%4],
                               p.handles[k]));
            end
            takes_summary++;
          end
          continue;
        end
        if (!early_take) begin
          if (!prog_started(p, takes[t].mark_at)) continue;
          if (p.issued_at < takes[t].mark_at) takes_queued++;
          else if (p.pad_started) takes_filling++;
        end
        foreach (p.handles[k]) begin
          automatic pua_t pua = layout(p.sb, p.die, p.page, p.planes, k);
          automatic bit found = 0;
          if (!fresh[pua.plane] || p.handles[k] == PadHandle) continue;
          expected++;
          foreach (takes[t].swapped[i]) if (takes[t].swapped[i] == p.handles[k]) found = 1;
          if (!found)
            fail($sformatf("handle %h at %h not taken over by takeover %0d", p.handles[k], pua,
                           t));
        end
      end
      if (expected != takes[t].swapped.size())
        fail($sformatf("takeover %0d moved %0d units, expected %0d", t, takes[t].swapped.size(),
                       expected));
      if (takes[t].summary && !expect_summary && !maybe_summary)
        fail("takeover reported a summary program that was not outstanding");
      if (!takes[t].summary && expect_summary)
        fail("takeover missed a queued summary program");
    end
  endtask

  // Cycles in which the loaded channel's store port had all four users at
  // the ports: a die scheduler read and a unit entering the write queue in
  // that cycle, a hit lookup's compare within a cycle of it and a release
  // of the channel on the buffer stream within the next eight cycles
  function automatic longint unsigned port_contended();
    longint unsigned total = 0;
    foreach (port_three_at[t]) begin
      if (port_write_at.exists(t) || port_write_at.exists(t - 1) || port_write_at.exists(t - 2))
        total++;
    end
    return total;
  endfunction

  task automatic report_new_modes();
    if (port_test)
      $display(
          "channel %0d: beat reads %0d, unit writes %0d, lookups %0d, reads beside a copy and a release %0d, all four %0d",
          PortChannel, port_reads, port_write_at.size(), port_lookups, port_three_at.size(),
          port_contended());
    if (cpl_test) begin
      $display("completions back to back across channels %0d, out of order %0d, fails %0d",
               cpl_switches, cpl_out_of_order, cpl_fails);
      $display("re-issues started beside a takeover of another channel %0d, takeovers %0d",
               overlap_starts, takes.size());
      $display("GC durable moves %0d, cycles held by a carried GC unit %0d", durable_moves,
               carried_freezes);
      $display("block queries checked busy %0d, idle %0d, at the end %0d", query_busy_checks,
               query_idle_checks, query_sweep_checks);
    end
  endtask

  task automatic finish_checks();
    if (cpl_test) gc_unstage(cycle + 100);
    // Every GC data program has passed, so every GC unit is durable
    if (longint'(gc_placed_total) != gc_data_issued || gc_durable != gc_placed_total)
      fail($sformatf("GC units placed %0d durable %0d, GC data units issued %0d",
                     gc_placed_total, gc_durable, gc_data_issued));
    if (owned_taken != owned_expected)
      fail($sformatf("%0d owned handles taken for summaries, expected %0d", owned_taken,
                     owned_expected));
    for (int s = 0; s < Streams; s++) begin
      check_order(s);
      if (order_q[s].size() != 0)
        fail($sformatf("stream %0d: %0d unit_db never programmed", s, order_q[s].size()));
    end
    foreach (unit_db[h]) begin
      if (unit_db[h].stream >= 0 && !unit_db[h].released)
        fail($sformatf("handle %h never released", h));
    end
    if (copy_due.size() != 0 || copy_early.size() != 0) fail("copies missing or unanswered");
    if (programmed_seen != units_passed)
      fail($sformatf("NAND unit_db %0d, expected %0d", programmed_seen, units_passed));
    if (host_placed_count != host_accepted_count) fail("host placed count");
    check_takes();
    if (test_name == "pool" || test_name == "take") begin
      if (fails_seen == 0 || takes.size() == 0) fail("no takeover ran");
      if (late_hits == 0) fail("no lookup was in flight across a drain flip");
      if (late_after_pass == 0)
        fail("no lookup hit an old slot after the re-issued unit's new program passed");
    end
    if (sumfail_test) begin
      if (sumfail_hits == 0)
        fail("no summary program failed while a fail of its block waited for its takeover");
      if (takes_early == 0) fail("no takeover read a summary program that completed before it");
    end
    if (sumdefer_test && sumdefer_hits == 0)
      fail("no data fail was taken after the re-issue of its block's failed summary program");
    if (test_name == "take") begin
      if (takes_queued == 0) fail("no program queued at the die was taken over");
      if (takes_filling == 0) fail("no program still filling was taken over");
      if (takes_summary == 0) fail("no summary program was taken over");
      if (takes_early == 0) fail("no summary program that passed before its takeover was held");
      if (slow_ends == 0) fail("no re-issue end waited for the new programs to pass");
    end
    if (test_name == "pool") begin
      if (pool_take_cycles == 0)
        fail("the pool was never full with a fail, a takeover, a summary and a fence");
      if (pool_full_cycles == 0) fail("the pool was never full");
      if (pool_mixed_cycles == 0)
        fail("the pool was never full with a failed program, a summary and a fence");
      if (port_contended_cycles == 0) fail("no store port was wanted by all four users at once");
      if (fails_seen == 0 || reissued_units == 0) fail("no program fail was re-issued");
    end
    report_new_modes();
    if (port_test && port_contended() < 20)
      fail("the loaded store port saw all four users together fewer than 20 times");
    if (cpl_test) begin
      if (cpl_switches == 0) fail("no completions of different channels on consecutive cycles");
      if (cpl_out_of_order == 0) fail("no completion out of issue order within a channel");
      if (cpl_fails == 0 || takes.size() == 0) fail("no program fail was taken over");
      if (overlap_starts == 0) fail("no re-issue started while a takeover of another channel ran");
      if (durable_moves == 0) fail("the GC durable count never moved");
      if (carried_freezes == 0) fail("no GC unit was carried");
      if (query_busy_checks == 0 || query_idle_checks == 0 || query_sweep_checks == 0)
        fail("the block query was not checked both ways");
    end
    if (gc_data_pulses != gc_released_count)
      fail($sformatf("%0d GC data release pulses, %0d GC handles released", gc_data_pulses,
                     gc_released_count));
    if (gc_placed_count != gc_accepted_count) fail("GC placed count");
    $display(
        "unit_db %0d gc %0d lookups %0d hits %0d copies %0d releases %0d pads %0d fences %0d closed %0d cycles %0d",
        units_sent, gc_sent, lookups_done, hits, copies_seen, releases_seen, pads_seen,
        fences_done, closed_seen, cycle);
    $display("fails %0d re-issued %0d pool full %0d mixed %0d port contended %0d", fails_seen,
             reissued_units, pool_full_cycles, pool_mixed_cycles, port_contended_cycles);
    $display("takeovers %0d queued %0d filling %0d early %0d summary %0d late lookups %0d hits %0d",
             takes.size(), takes_queued, takes_filling, takes_early, takes_summary, late_sent,
             late_hits);
    $display("pool full with a fail, a takeover, a summary and a fence %0d", pool_take_cycles);
    $display("slow re-issue ends %0d, old-slot hits after the new program passed %0d", slow_ends,
             late_after_pass);
    if (sumfail_test)
      $display("summary fail test: blocks failed %0d, summary programs failed behind them %0d, data fails handed back past them %0d",
               sumfail_blocks, sumfail_hits, sumdefer_hits);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  endtask

endmodule
