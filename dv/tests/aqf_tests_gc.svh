// GC, pacing, wear leveling and suspend tests

`include "aqf_ref_greedy.sv"

typedef aqf_ref_pkg::aqf_ref_model gc_ref_model_t;

localparam real WaTolerance = 0.02;
localparam int LatencyGcTarget = 16;
localparam logic [11:0] GcRegGcStatus = 12'h0A0;
localparam logic [11:0] GcRegVictimValid = 12'h0A4;
localparam logic [11:0] GcRegVictimUnits = 12'h0A8;

// Erase monitor
int gc_erases_seen = 0;
int gc_erases_checked = 0;
int gc_erase_sample = 1;
int gc_log_scanned = 0;

// An erased block may hold the model's latest copy of an LPN only if a
// programmed copy with the same LPN and sequence number sits outside it.
function automatic void check_erase(aqf_tb_pkg::aqf_flash_op op);
  logic [47:0] live[longint unsigned];
  bit copy_found[longint unsigned];

  for (int plane = 0; plane < aqf_pkg::Planes; plane++) begin
    if (!op.planes[plane]) continue;
    for (int page = 0; page < aqf_pkg::SummaryPage; page++)
      for (int unit = 0; unit < aqf_pkg::UnitsPerPage; unit++) begin
        bit programmed;
        longint token;
        logic [31:0] lpn;
        logic [47:0] seq;
        gc_ref_model_t::lpn_state_t state;
        void'(aqf_tb_pkg::flash.get_unit(op.die, plane, op.block, page, unit, programmed, token,
                                         lpn, seq));
        if (!programmed || longint'(lpn) >= longint'(aqf_pkg::LogicalUnits)) continue;
        state = ref_model.lpn_state(longint'(lpn));
        if (state.kind != gc_ref_model_t::UnitData || state.seq != seq) continue;
        live[longint'(lpn)] = seq;
      end
  end
  gc_erases_checked++;
  if (live.size() == 0) return;

  foreach (aqf_tb_pkg::flash.units[key]) begin
    aqf_pkg::pua_t pua = aqf_pkg::pua_t'(key);
    longint unsigned lpn = longint'(aqf_tb_pkg::flash.units[key].lpn);
    if (!aqf_tb_pkg::flash.units[key].programmed || !live.exists(lpn)) continue;
    if (int'(pua.superblock) == op.block && int'(pua.die) == op.die) continue;
    if (aqf_tb_pkg::flash.units[key].seq == live[lpn]) copy_found[lpn] = 1;
  end
  foreach (live[lpn])
    if (!copy_found.exists(lpn))
      error($sformatf("erase of block %0d on die %0d destroys the only copy of LPN 0x%0h seq %0d",
                      op.block, op.die, lpn, live[lpn]));
endfunction

task automatic start_erase_monitor();
  fork
    forever begin
      @(posedge clk);
      while (gc_log_scanned < aqf_tb_pkg::flash.log.size()) begin
        aqf_tb_pkg::aqf_flash_op op = aqf_tb_pkg::flash.log[gc_log_scanned];
        gc_log_scanned++;
        if (op.op != aqf_pkg::FlashErase) continue;
        gc_erases_seen++;
        if (gc_erases_seen % gc_erase_sample == 0) check_erase(op);
      end
    end
  join_none
endtask

task automatic gc_start_test(string geometry);
  ref_start(geometry);
  start_erase_monitor();
  ref_bring_up(1'b0);
endtask

task automatic gc_finish(longint unsigned lpn_count);
  check_invariants(lpn_count);
  $display("erase monitor: %0d erases issued, %0d checked for live data", gc_erases_seen,
           gc_erases_checked);
  ref_finish();
endtask

task automatic reg_read(logic [11:0] addr, output int unsigned value);
  logic [31:0] data;
  apb_read_value(addr, data);
  value = data;
endtask

task automatic reg_read64(logic [11:0] addr, output longint unsigned value);
  logic [31:0] low;
  logic [31:0] high;
  logic [31:0] again;
  do begin
    apb_read_value(addr + 12'h4, high);
    apb_read_value(addr, low);
    apb_read_value(addr + 12'h4, again);
  end while (again != high);
  value = {high, low};
endtask

function automatic int flash_erases();
  int count = 0;
  foreach (aqf_tb_pkg::flash.log[i]) if (aqf_tb_pkg::flash.log[i].op == aqf_pkg::FlashErase) count++;
  return count;
endfunction

// Single-unit writes at random over LPNs base to base+span-1
task automatic random_writes(int count, int span, int base = 0);
  for (int i = 0; i < count; i++)
    send_op(aqf_pkg::HostWrite, base + $urandom_range(0, span - 1), 1);
endtask

task automatic fill_range(int span, int length);
  for (int lpn = 0; lpn < span; lpn += length)
    send_op(aqf_pkg::HostWrite, lpn, (span - lpn < length) ? span - lpn : length);
endtask

// Writes at random over LPNs base to base+span-1 until GC has started
task automatic writes_until_gc(int span, int limit, int base = 0);
  int unsigned free_count;
  int sent = 0;
  do begin
    random_writes(64, span, base);
    sent += 64;
    reg_read(aqf_tb_pkg::RegFreeCount, free_count);
  end while (free_count >= aqf_pkg::DefaultGcStart && sent < limit);
  if (free_count >= aqf_pkg::DefaultGcStart)
    error($sformatf("free count still %0d after %0d writes", free_count, sent));
endtask

// A unit of the model's latest data on a die, searched from a random superblock
function automatic bit live_lpn_on_die(int die, int avoid_block, output longint unsigned lpn);
  int first = $urandom_range(0, aqf_pkg::Superblocks - 1);
  for (int n = 0; n < aqf_pkg::Superblocks; n++) begin
    int sb = (first + n) % aqf_pkg::Superblocks;
    if (sb == avoid_block) continue;
    for (int page = 0; page < aqf_pkg::SummaryPage; page++)
      for (int plane = 0; plane < aqf_pkg::Planes; plane++)
        for (int unit = 0; unit < aqf_pkg::UnitsPerPage; unit++) begin
          bit programmed;
          longint token;
          logic [31:0] spare_lpn;
          logic [47:0] seq;
          gc_ref_model_t::lpn_state_t state;
          void'(aqf_tb_pkg::flash.get_unit(die, plane, sb, page, unit, programmed, token,
                                           spare_lpn, seq));
          if (!programmed || longint'(spare_lpn) >= longint'(aqf_pkg::LogicalUnits)) continue;
          state = ref_model.lpn_state(longint'(spare_lpn));
          if (state.kind == gc_ref_model_t::UnitData && state.seq == seq) begin
            lpn = longint'(spare_lpn);
            return 1'b1;
          end
        end
  end
  return 1'b0;
endfunction

// Small build: 2x2 dies, 2 planes, 16 pages, 32 superblocks. The LPN space
// does not fit beside the reserve there, so GC tests use part of it.
localparam int GcSpan = 6000;

// A host write or trim of an LPN whose relocation read is on NAND
task automatic test_gc_overwrite_relocating();
  int scanned;
  int overwrites = 0;
  int trims = 0;
  longint unsigned raced[$];

  gc_start_test("small");
  fill_range(GcSpan, 8);
  writes_until_gc(GcSpan, 40000);
  scanned = aqf_tb_pkg::flash.log.size();

  // Relocation reads are reads into handles of data pages
  while (overwrites + trims < 40 && cycle < max_cycles - 400000) begin
    @(posedge clk);
    while (scanned < aqf_tb_pkg::flash.log.size()) begin
      aqf_tb_pkg::aqf_flash_op op = aqf_tb_pkg::flash.log[scanned];
      bit programmed;
      longint token;
      logic [31:0] lpn;
      logic [47:0] seq;
      scanned++;
      if (op.op != aqf_pkg::FlashRead || op.to_host || op.page >= aqf_pkg::SummaryPage) continue;
      void'(aqf_tb_pkg::flash.get_unit(op.die, $clog2(op.planes), op.block, op.page, op.unit,
                                       programmed, token, lpn, seq));
      if (!programmed || longint'(lpn) >= GcSpan) continue;
      if ((overwrites + trims) % 2 == 0) begin
        send_op(aqf_pkg::HostWrite, longint'(lpn), 1);
        overwrites++;
      end else begin
        send_op(aqf_pkg::HostTrim, longint'(lpn), 1);
        trims++;
      end
      raced.push_back(longint'(lpn));
    end
    if ($urandom_range(0, 15) == 0) random_writes(1, GcSpan);
  end
  $display("gc_overwrite_relocating: %0d overwrites and %0d trims raced a relocation read",
           overwrites, trims);
  if (overwrites + trims < 40) error("fewer than 40 relocation races were made");

  // Read every raced LPN back, after the relocations have ended
  host.wait_done();
  wait_cycles(20000);
  foreach (raced[i]) send_op(aqf_pkg::HostRead, raced[i], 1);
  gc_finish(GcSpan);
endtask

// GC start and stop episodes under sustained writes
task automatic test_gc_episodes();
  int unsigned free_count;
  int unsigned gc_status;
  int episodes = 0;

  gc_start_test("small");
  fill_range(GcSpan, 8);
  for (int episode = 0; episode < 4; episode++) begin
    int erases_before = flash_erases();
    longint stop_cycle;
    int tag;

    writes_until_gc(GcSpan, 40000);
    random_writes(2000, GcSpan);
    host.wait_done();

    // No more writes: GC runs up to the stop watermark and stops
    do begin
      wait_cycles(500);
      reg_read(aqf_tb_pkg::RegFreeCount, free_count);
      reg_read(GcRegGcStatus, gc_status);
    end while ((free_count <= aqf_pkg::DefaultGcStop || gc_status[0]) && cycle < max_cycles);
    stop_cycle = cycle;
    if (flash_erases() == erases_before) error($sformatf("episode %0d erased nothing", episode));
    $display("episode %0d: GC stopped at cycle %0d with %0d free, %0d erases", episode,
             stop_cycle, free_count, flash_erases() - erases_before);

    // Host writes complete after the stop
    for (int i = 0; i < 32; i++) random_writes(1, GcSpan);
    send_cmd(aqf_pkg::HostWrite, $urandom_range(0, GcSpan - 1), 1, tag);
    wait_tag(tag);
    host.wait_done();
    $display("episode %0d: writes after the stop done in %0d cycles", episode,
             cycle - stop_cycle);
    episodes++;
  end
  gc_finish(GcSpan);
endtask

// Every closed superblock nearly all valid, free count at the reserve floor
task automatic test_gc_reserve_floor();
  int span = 10400;
  int erase_age_limit = 30000;
  longint last_complete;
  longint longest_gap = 0;
  int unsigned min_free = aqf_pkg::Superblocks;
  int completions = 0;
  int writes = 6000;
  longint erase_bound;
  longint longest_erase_wait = 0;
  longint last_read[int];
  bit done = 0;

  gc_start_test("small");
  apb.apb_write(aqf_tb_pkg::RegGcStart, 5);
  apb.apb_write(aqf_tb_pkg::RegGcStop, 6);
  apb.apb_write(aqf_tb_pkg::RegEraseAgeLimit, erase_age_limit);
  fill_range(span, 8);
  host.wait_done();

  // Watch the gaps between completions and the free count
  last_complete = cycle;
  fork
    begin
      for (int i = 0; i < writes; i++) begin
        int tag;
        send_cmd(aqf_pkg::HostWrite, $urandom_range(0, span - 1), 1, tag);
      end
      host.wait_done();
      done = 1;
    end
    while (!done) begin
      int unsigned free_count;
      wait_cycles(100);
      reg_read(aqf_tb_pkg::RegFreeCount, free_count);
      if (free_count < min_free) min_free = free_count;
      if (free_count == 0) error("free count reached 0");
      foreach (ref_obs.complete_cycle_of[tag])
        if (ref_obs.complete_cycle_of[tag] > last_complete)
          last_complete = ref_obs.complete_cycle_of[tag];
      if (cycle - last_complete > longest_gap && host.outstanding() != 0)
        longest_gap = cycle - last_complete;
      completions++;
    end
  join

  // An erase is issued within the age limit once the victim's relocations
  // are programmed: we take its last data read on NAND as the start, and
  // allow the pad timeout, one program and one erase on top.
  erase_bound = erase_age_limit + aqf_pkg::DefaultPadTimeout + aqf_tb_pkg::flash.t_program +
                aqf_tb_pkg::flash.t_erase;
  foreach (aqf_tb_pkg::flash.log[i]) begin
    aqf_tb_pkg::aqf_flash_op op = aqf_tb_pkg::flash.log[i];
    if (op.op == aqf_pkg::FlashRead && !op.to_host && op.page < aqf_pkg::SummaryPage)
      last_read[op.block] = op.complete_cycle;
    if (op.op != aqf_pkg::FlashErase) continue;
    if (last_read.exists(op.block) && op.issue_cycle - last_read[op.block] > longest_erase_wait)
      longest_erase_wait = op.issue_cycle - last_read[op.block];
    if (op.die == aqf_pkg::Dies - 1) last_read.delete(op.block);
  end
  $display("gc_reserve_floor: lowest free count %0d, longest gap between completions %0d cycles",
           min_free, longest_gap);
  $display("gc_reserve_floor: longest wait from a victim's last read to its erase %0d cycles (bound %0d)",
           longest_erase_wait, erase_bound);
  if (longest_erase_wait > erase_bound) error("an erase waited past the age limit");
  if (longest_gap > 200000) error("host writes stopped for more than 200000 cycles");
  if (min_free > aqf_pkg::DefaultReserve + 1) error("the free count never reached the floor");
  gc_finish(span);
endtask

// All 64 relocation slots busy under slow reads, with host reads and writes
task automatic test_gc_slow_reads();
  int span = 9000;
  int owned_base = 0;
  int owned_peak = 0;
  int unsigned victim_valid;
  int unsigned victim_units;
  bit done = 0;

  gc_start_test("small");
  fill_range(span, 8);
  host.wait_done();
  wait_cycles(6000);
  foreach (aqf_tb_pkg::buffers.state[h])
    if (aqf_tb_pkg::buffers.state[h] == aqf_tb_pkg::HandleOwned) owned_base++;
  aqf_tb_pkg::flash.set_timing(3000, aqf_tb_pkg::flash.t_program, aqf_tb_pkg::flash.t_erase,
                               aqf_tb_pkg::flash.t_suspend, aqf_tb_pkg::flash.t_transfer);

  fork
    begin
      for (int i = 0; i < 5000; i++) begin
        if ($urandom_range(0, 3) == 0) send_op(aqf_pkg::HostRead, $urandom_range(0, span - 1), 1);
        else send_op(aqf_pkg::HostWrite, $urandom_range(0, span - 1), 1);
      end
      host.wait_done();
      done = 1;
    end
    while (!done) begin
      int owned = 0;
      wait_cycles(50);
      foreach (aqf_tb_pkg::buffers.state[h])
        if (aqf_tb_pkg::buffers.state[h] == aqf_tb_pkg::HandleOwned) owned++;
      if (owned > owned_peak) owned_peak = owned;
    end
  join
  reg_read(GcRegVictimValid, victim_valid);
  reg_read(GcRegVictimUnits, victim_units);
  $display("gc_slow_reads: owned handles %0d before GC, peak %0d, last victim V %0d of U %0d",
           owned_base, owned_peak, victim_valid, victim_units);
  if (owned_peak - owned_base < aqf_pkg::RelocationSlots)
    error($sformatf("GC held at most %0d owned handles over the base, fewer than the %0d slots",
                    owned_peak - owned_base, aqf_pkg::RelocationSlots));
  gc_finish(span);
endtask

// Static wear leveling once WEAR_THRESHOLD is lowered
task automatic test_wear_level();
  int cold_span = 2400;
  int hot_span = 3000;
  int cold_blocks[int];
  int erases_before[int];
  int wear_erases = 0;
  int unsigned spread;

  gc_start_test("small");

  // Cold data first, then hot traffic on the LPNs above it only. A write to
  // a cold LPN would lower a cold superblock's valid count, and greedy GC
  // may then take it as the least valid one.
  fill_range(cold_span, 8);
  send_op(aqf_pkg::HostFlush, 0, 1);
  host.wait_done();
  for (int sb = 0; sb < aqf_pkg::Superblocks; sb++)
    for (int die = 0; die < aqf_pkg::Dies; die++) begin
      bit programmed;
      longint token;
      logic [31:0] lpn;
      logic [47:0] seq;
      void'(aqf_tb_pkg::flash.get_unit(die, 0, sb, 0, 0, programmed, token, lpn, seq));
      if (programmed && longint'(lpn) < cold_span) cold_blocks[sb] = 1;
    end
  for (int round = 0; round < 3; round++) begin
    writes_until_gc(hot_span, 40000, cold_span);
    for (int i = 0; i < 3000; i++)
      send_op(aqf_pkg::HostWrite, cold_span + $urandom_range(0, hot_span - 1), 1);
  end
  host.wait_done();
  foreach (cold_blocks[sb]) begin
    erases_before[sb] = aqf_tb_pkg::flash.erase_count_seen(sb);
    if (erases_before[sb] != 0)
      error($sformatf("cold superblock %0d erased %0d times before the threshold was lowered", sb,
                      erases_before[sb]));
  end
  reg_read(aqf_tb_pkg::RegEraseSpread, spread);
  $display("wear_level: %0d cold superblocks, erase spread %0d to %0d", cold_blocks.size(),
           spread[15:0], spread[31:16]);

  apb.apb_write(aqf_tb_pkg::RegWearThreshold, 1);
  for (int round = 0; round < 3; round++) begin
    writes_until_gc(hot_span, 40000, cold_span);
    for (int i = 0; i < 3000; i++)
      send_op(aqf_pkg::HostWrite, cold_span + $urandom_range(0, hot_span - 1), 1);
  end
  host.wait_done();
  foreach (cold_blocks[sb])
    if (aqf_tb_pkg::flash.erase_count_seen(sb) > erases_before[sb]) wear_erases++;
  reg_read(aqf_tb_pkg::RegEraseSpread, spread);
  $display("wear_level: %0d of %0d cold superblocks erased after WEAR_THRESHOLD 1, spread %0d to %0d",
           wear_erases, cold_blocks.size(), spread[15:0], spread[31:16]);
  if (wear_erases == 0) error("no cold superblock was collected by wear leveling");
  gc_finish(cold_span + hot_span);
endtask

// Host reads on one die during a long erase: four suspend windows, then a
// fifth read that must wait for the erase to end
task automatic test_read_meets_fourth_suspend();
  aqf_tb_pkg::aqf_flash_op erase;
  int scanned;
  int tags[5];
  aqf_tb_pkg::aqf_flash_op reads[5];

  gc_start_test("small");
  aqf_tb_pkg::flash.set_timing(aqf_tb_pkg::flash.t_read, aqf_tb_pkg::flash.t_program, 60000,
                               aqf_tb_pkg::flash.t_suspend, aqf_tb_pkg::flash.t_transfer);
  fill_range(GcSpan, 8);
  scanned = aqf_tb_pkg::flash.log.size();

  // Writes until an erase starts, then no more traffic
  while (erase == null && cycle < max_cycles - 200000) begin
    random_writes(16, GcSpan);
    wait_cycles(20);
    while (scanned < aqf_tb_pkg::flash.log.size()) begin
      if (aqf_tb_pkg::flash.log[scanned].op == aqf_pkg::FlashErase && erase == null)
        erase = aqf_tb_pkg::flash.log[scanned];
      scanned++;
    end
  end
  if (erase == null) begin
    error("no erase was issued");
    return;
  end
  $display("erase of block %0d on die %0d issued at %0d", erase.block, erase.die,
           erase.issue_cycle);

  for (int i = 0; i < 5; i++) begin
    for (int attempt = 0; attempt < 8 && reads[i] == null; attempt++) begin
      longint unsigned lpn;
      if (!live_lpn_on_die(erase.die, erase.block, lpn)) begin
        error($sformatf("no live LPN on die %0d", erase.die));
        return;
      end
      send_cmd(aqf_pkg::HostRead, lpn, 1, tags[i]);
      wait_tag(tags[i]);
      foreach (aqf_tb_pkg::flash.log[j])
        if (aqf_tb_pkg::flash.log[j].op == aqf_pkg::FlashRead &&
            aqf_tb_pkg::flash.log[j].to_host &&
            int'(aqf_tb_pkg::flash.log[j].dest.tag) == tags[i] &&
            aqf_tb_pkg::flash.log[j].issue_cycle >= ref_obs.accept_cycle_of[tags[i]])
          reads[i] = aqf_tb_pkg::flash.log[j];
    end
    if (reads[i] == null) begin
      error($sformatf("read %0d never came from NAND", i));
      return;
    end
    $display("read %0d: accepted %0d, issued %0d, die suspended %0d, erase suspends %0d", i,
             ref_obs.accept_cycle_of[tags[i]], reads[i].issue_cycle, reads[i].die_suspended,
             erase.suspends);
    wait_cycles(aqf_pkg::DefaultSuspendHoldLast + 400);
  end

  if (erase.suspends != 4) error($sformatf("the erase was suspended %0d times", erase.suspends));
  for (int i = 0; i < 4; i++)
    if (!reads[i].die_suspended || reads[i].issue_cycle > erase.end_cycle)
      error($sformatf("read %0d was not served in a suspend window", i));
  if (erase.end_cycle == 0 || reads[4].issue_cycle < erase.end_cycle)
    error($sformatf("the fifth read was issued at %0d, before the erase ended at %0d",
                    reads[4].issue_cycle, erase.end_cycle));
  gc_finish(GcSpan);
endtask

// Host read wait at its die under steady random writes and random reads.
// tR 200, tPROG 3,000, tBERS 10,000, suspend 50 cycles (1 : 15 : 50).
task automatic test_read_wait();
  int commands = 12000;
  int read_percent = 30;
  int ops_base;
  longint waits[$];
  longint fourth_waits[$];
  longint last_issue[int];
  longint enqueues[int][$];
  longint bound;
  longint sorted[$];
  longint p9999;
  int index;
  int probe_base;

  void'($value$plusargs("read_wait_commands=%d", commands));
  gc_start_test("small");
  aqf_tb_pkg::flash.set_timing(200, 3000, 10000, 50, aqf_tb_pkg::flash.t_transfer);
  bound = aqf_tb_pkg::flash.t_suspend + aqf_tb_pkg::flash.t_read;
  fill_range(GcSpan, 8);
  writes_until_gc(GcSpan, 40000);
  host.wait_done();
  ops_base = aqf_tb_pkg::flash.log.size();
  probes.latency.delete();

  for (int i = 0; i < commands; i++) begin
    if ($urandom_range(0, 99) < read_percent)
      send_op(aqf_pkg::HostRead, $urandom_range(0, GcSpan - 1), 1);
    else send_op(aqf_pkg::HostWrite, $urandom_range(0, GcSpan - 1), 1);
  end
  host.wait_done();
  foreach (probes.latency[p])
    enqueues[int'(probes.latency[p].tag) * 32 + int'(probes.latency[p].index)].push_back(
        probes.latency[p].enqueue_cycle);

  // Host read issues in order, each matched with its latest enqueue
  for (int i = ops_base; i < aqf_tb_pkg::flash.log.size(); i++) begin
    aqf_tb_pkg::aqf_flash_op op = aqf_tb_pkg::flash.log[i];
    longint enqueue = -1;
    longint oldest;
    longint wait_time;
    if (op.op != aqf_pkg::FlashRead || !op.to_host) continue;
    begin
      int key = int'(op.dest.tag) * 32 + int'(op.dest.index);
      if (enqueues.exists(key))
        while (enqueues[key].size() != 0 && enqueues[key][0] <= op.issue_cycle)
          enqueue = enqueues[key].pop_front();
    end
    if (enqueue < 0) begin
      error($sformatf("host read to tag %0d unit %0d has no enqueue record", op.dest.tag,
                      op.dest.index));
      continue;
    end
    oldest = enqueue;
    if (last_issue.exists(op.die) && last_issue[op.die] > oldest) oldest = last_issue[op.die];
    last_issue[op.die] = op.issue_cycle;
    wait_time = op.issue_cycle - oldest;
    waits.push_back(wait_time);

    // Did it meet a program or erase already suspended 4 times?
    for (int j = i - 1; j >= ops_base && j >= i - 400; j--) begin
      aqf_tb_pkg::aqf_flash_op other = aqf_tb_pkg::flash.log[j];
      if (other.die != op.die || other.op == aqf_pkg::FlashRead) continue;
      if (other.suspends >= 4 && other.issue_cycle <= oldest && other.end_cycle >= oldest &&
          op.issue_cycle >= other.end_cycle)
        fourth_waits.push_back(wait_time);
      break;
    end
  end

  sorted = waits;
  sorted.sort();
  index = (sorted.size() * 9999 + 9999) / 10000 - 1;
  p9999 = sorted.size() > 0 ? sorted[index] : 0;
  $display("read_wait: tR %0d, tPROG %0d, tBERS %0d, suspend %0d cycles", aqf_tb_pkg::flash.t_read,
           aqf_tb_pkg::flash.t_program, aqf_tb_pkg::flash.t_erase, aqf_tb_pkg::flash.t_suspend);
  $display("read_wait: %0d host reads, max %0d, 99.99th percentile %0d cycles (bound %0d)",
           waits.size(), max_of(waits), p9999, bound);
  $display("read_wait: %0d reads met an operation suspended 4 times, longest wait %0d cycles",
           fourth_waits.size(), max_of(fourth_waits));
  if (waits.size() < commands * read_percent / 200) error("too few host reads reached NAND");
  if (max_of(waits) > bound)
    error($sformatf("host read wait of %0d cycles exceeds suspend latency plus tR (%0d)",
                    max_of(waits), bound));
  gc_finish(GcSpan);
endtask

// Intake to enqueue on a map hit while GC collects (perf build)
task automatic test_latency_gc();
  int span = 20000;
  longint latencies[$];
  int misses = 0;
  int unsigned gc_status;
  longint axi_lines[$];
  int tag;
  bit stop_writes = 0;

  ref_start("perf");
  ref_bring_up(1'b0);
  apb.apb_write(aqf_tb_pkg::RegGcStart, aqf_pkg::Superblocks - 1);
  apb.apb_write(aqf_tb_pkg::RegGcStop, aqf_pkg::Superblocks);
  fill_range(span, 32);
  send_op(aqf_pkg::HostFlush, 0, 1);
  host.wait_done();

  // AXI read lines, for the hit test
  fork
    forever begin
      @(negedge clk);
      if (dut.m_axi_arvalid_o && dut.m_axi_arready_i) axi_lines.push_back(longint'(dut.m_axi_araddr_o) >> 5);
    end
  join_none

  // Overwrite until GC collects, keeping it busy with more overwrites
  fork
    for (int i = 0; i < 40000 && !stop_writes; i++)
      send_op(aqf_pkg::HostWrite, $urandom_range(0, span - 1), 32);
  join_none
  do begin
    wait_cycles(200);
    reg_read(GcRegGcStatus, gc_status);
  end while (!gc_status[0] && cycle < max_cycles - 100000);
  if (!gc_status[0]) error("GC never started");

  for (int i = 0; i < 200 && gc_status[0]; i++) begin
    longint lpn = $urandom_range(0, span - 1);
    int axi_before;
    send_cmd(aqf_pkg::HostRead, lpn, 1, tag);
    wait_tag(tag);
    axi_before = axi_lines.size();
    probes.latency.delete();
    send_cmd(aqf_pkg::HostRead, lpn, 1, tag);
    wait_tag(tag);
    begin
      bit miss = 0;
      longint found = -1;
      for (int a = axi_before; a < axi_lines.size(); a++) if (axi_lines[a] == (lpn * 4) >> 5) miss = 1;
      foreach (probes.latency[p]) if (int'(probes.latency[p].tag) == tag && probes.latency[p].index == 0)
        found = probes.latency[p].enqueue_cycle - ref_obs.accept_cycle_of[tag];
      if (miss) misses++;
      else if (found >= 0) latencies.push_back(found);
    end
    reg_read(GcRegGcStatus, gc_status);
  end
  $display("latency_gc: intake to die-queue enqueue on a map hit with GC active: %s cycles (target at most %0d), %0d reads missed",
           stats_text(latencies), LatencyGcTarget, misses);
  if (latencies.size() < 20) error("fewer than 20 hit samples taken while GC was active");
  if (max_of(latencies) > LatencyGcTarget)
    error($sformatf("hit latency %0d cycles with GC active misses the target of %0d",
                    max_of(latencies), LatencyGcTarget));
  stop_writes = 1;
  host.wait_done();
  gc_finish(span);
endtask

// Steady-state write amplification against the greedy reference
// (WA build: 2x2 dies, 2 planes, 64 pages, 256 superblocks)
task automatic test_wa_steady();
  longint logical = aqf_pkg::LogicalUnits;
  longint warm_units = logical / 2;
  longint window_units = logical / 8;
  int lpns[$];
  int lengths[$];
  longint unsigned host_from;
  longint unsigned nand_from;
  longint unsigned host_mid;
  longint unsigned nand_mid;
  longint unsigned host_to;
  longint unsigned nand_to;
  real dut_wa;
  real dut_first;
  real dut_second;
  real ratios[3] = '{1.0, 0.25, 4.0};
  real ref_wa[3];
  longint start_cycle;

  void'($value$plusargs("wa_warm=%d", warm_units));
  void'($value$plusargs("wa_window=%d", window_units));
  gc_erase_sample = 64;
  gc_start_test("wa");
  start_cycle = cycle;

  for (int lpn = 0; lpn < logical; lpn += 32) begin
    send_op(aqf_pkg::HostWrite, lpn, 32);
    lpns.push_back(lpn);
    lengths.push_back(32);
  end
  for (longint i = 0; i < warm_units; i++) begin
    int lpn = $urandom_range(0, int'(logical) - 1);
    send_op(aqf_pkg::HostWrite, lpn, 1);
    lpns.push_back(lpn);
    lengths.push_back(1);
  end
  host.wait_done();
  reg_read64(aqf_tb_pkg::RegHostUnitsLo, host_from);
  reg_read64(aqf_tb_pkg::RegNandUnitsLo, nand_from);
  $display("wa_steady: warm-up done at cycle %0d, host %0d nand %0d", cycle, host_from, nand_from);

  for (int half = 0; half < 2; half++) begin
    for (longint i = 0; i < window_units / 2; i++) begin
      int lpn = $urandom_range(0, int'(logical) - 1);
      send_op(aqf_pkg::HostWrite, lpn, 1);
      lpns.push_back(lpn);
      lengths.push_back(1);
    end
    host.wait_done();
    if (half == 0) begin
      reg_read64(aqf_tb_pkg::RegHostUnitsLo, host_mid);
      reg_read64(aqf_tb_pkg::RegNandUnitsLo, nand_mid);
    end
  end
  reg_read64(aqf_tb_pkg::RegHostUnitsLo, host_to);
  reg_read64(aqf_tb_pkg::RegNandUnitsLo, nand_to);
  dut_wa = real'(nand_to - nand_from) / real'(host_to - host_from);
  dut_first = real'(nand_mid - nand_from) / real'(host_mid - host_from);
  dut_second = real'(nand_to - nand_mid) / real'(host_to - host_mid);

  // Reference, fed the same LPNs, window at the same host unit counts
  foreach (ratios[r]) begin
    aqf_ref_greedy greedy = new(aqf_pkg::LogicalUnits);
    longint ref_host_from = -1;
    longint ref_nand_from = 0;
    greedy.unpaced_gc_per_host = ratios[r];
    foreach (lpns[i]) begin
      if (ref_host_from < 0 && greedy.host_units == longint'(host_from)) begin
        ref_host_from = greedy.host_units;
        ref_nand_from = greedy.nand_units;
      end
      greedy.write(lpns[i], lengths[i]);
    end
    ref_wa[r] = greedy.write_amplification(ref_host_from, ref_nand_from);
    $display("wa_steady: reference (unpaced GC %0.2f per host unit): WA %0.4f, %0d victims",
             ratios[r], ref_wa[r], greedy.victims);
  end

  $display("wa_steady: geometry %0dx%0d dies, %0d planes, %0d pages, %0d superblocks, %0d LPNs",
           aqf_pkg::Channels, aqf_pkg::DiesPerChannel, aqf_pkg::Planes, aqf_pkg::PagesPerBlock,
           aqf_pkg::Superblocks, logical);
  $display("wa_steady: window of %0d host units, block WA %0.4f (halves %0.4f, %0.4f), reference WA %0.4f",
           host_to - host_from, dut_wa, dut_first, dut_second, ref_wa[0]);
  $display("wa_steady: %0d cycles", cycle - start_cycle);
  if (dut_wa > ref_wa[0] * (1.0 + WaTolerance) || dut_wa < ref_wa[0] * (1.0 - WaTolerance))
    error($sformatf("write amplification %0.4f is not within 2%% of the reference %0.4f", dut_wa,
                    ref_wa[0]));
  gc_finish(logical);
endtask
