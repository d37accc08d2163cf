// Program fails against power loss, busy GC slots, the map sweep and the
// retirement of a block whose summary page cannot be read

localparam longint FailHotBase = 3000;
localparam longint FailHotLast = 4600;
localparam int FailSlowRead = 3000;
localparam longint FailWaitLimit = 1_500_000;

// Output of an arming task run in the background; tests use rec_armed
err_op_t fail_held;

// Owned handles held by the block, from the buffer manager's view
function automatic int fail_owned_held();
  int owned = 0;
  foreach (aqf_tb_pkg::buffers.state[h])
    if (aqf_tb_pkg::buffers.state[h] == aqf_tb_pkg::HandleOwned) owned++;
  return owned;
endfunction

function automatic void fail_set_read_time(int t_read);
  aqf_tb_pkg::flash.set_timing(t_read, aqf_tb_pkg::flash.t_program, aqf_tb_pkg::flash.t_erase,
                               aqf_tb_pkg::flash.t_suspend, aqf_tb_pkg::flash.t_transfer);
endfunction

// Hot writes of 4 units from FailHotBase until their superblock closes.
// Returns that superblock and the next free LPN.
task automatic fail_close_hot(output int superblock, output longint next);
  aqf_pkg::map_entry_t entry;
  aqf_pkg::sb_state_e state;
  superblock = -1;
  next = FailHotBase;
  do begin
    err_write_range(next, 96, 4);
    next += 96;
    err_wait_mine();
    if (superblock < 0) begin
      err_map_read(FailHotBase, entry);
      superblock = int'(aqf_pkg::entry_to_pua(entry).superblock);
    end
    err_state(superblock, state);
  end while (state == aqf_pkg::SbOpen && next + 96 <= FailHotLast);
  $display("hot superblock %0d %s with LPNs %0d to %0d written", superblock, state.name(),
           FailHotBase, next - 1);
  if (state != aqf_pkg::SbClosed) error("the hot superblock did not close");
endtask

// First erase of a superblock issued after a cycle, or -1
function automatic longint fail_first_erase(int superblock, longint after);
  foreach (aqf_tb_pkg::flash.log[i])
    if (aqf_tb_pkg::flash.log[i].op == aqf_pkg::FlashErase &&
        aqf_tb_pkg::flash.log[i].block == superblock && aqf_tb_pkg::flash.log[i].issue_cycle > after)
      return aqf_tb_pkg::flash.log[i].issue_cycle;
  return -1;
endfunction

// First read into a handle of one block below a page, issued after a cycle,
// that is the first scrub read of a failed block, or -1
function automatic longint fail_first_scrub_read(int die, int plane, int superblock, int below,
                                                 longint after);
  foreach (aqf_tb_pkg::flash.log[i]) begin
    err_op_t op = aqf_tb_pkg::flash.log[i];
    if (op.op == aqf_pkg::FlashRead && !op.to_host && op.die == die && op.planes[plane] &&
        op.block == superblock && op.page < below && op.issue_cycle > after)
      return op.issue_cycle;
  end
  return -1;
endfunction

// Waits for the failed block to be retired and its live units moved, then
// flushes, reads every written LPN back and runs the final checks
task automatic fail_settle(int die, int plane, int superblock, longint written);
  longint unsigned on_block[$];
  int left;
  err_wait_retired(superblock, err2_block_bits(die, 2'b01 << plane), 400);
  err_live_on_block(die, plane, superblock, on_block);
  rec_wait_moved(die, plane, superblock, on_block, FailWaitLimit, left);
  if (left != 0)
    error($sformatf("%0d live LPNs still map into the failed block of die %0d plane %0d superblock %0d",
                    left, die, plane, superblock));
  err_send(aqf_pkg::HostFlush, 0, 1);
  err_wait_mine();
  rec_read_range(0, int'(written));
endtask

// A GC program fails and, before the programs of its re-issued units pass,
// power is lost. Those programs are failed as the power goes, so their
// copies are gone, and the rebuild from the spares must still find every
// flushed LPN's data on the victim, whose erase has to wait for them.
task automatic test_rec_gc_fail_power_loss();
  err_op_t hit = null;
  err_op_t reissues[$];
  aqf_pkg::flash_unit_t failed[$];
  longint unsigned live[$];
  rec_copy_t best[longint unsigned];
  longint unsigned largest;
  bit used[int];
  bit trimmed[longint unsigned];
  err_model_t::lpn_state_t flushed[];
  aqf_pkg::map_entry_t entry;
  longint start;
  longint erase_at;
  longint reset_at;
  int victim;
  int covered = 0;
  int missing = 0;
  int stale = 0;
  bit arm_stop = 1'b0;
  bit watch_stop = 1'b0;

  err_start();
  err_write_range(0, Err2GcSpan, 8);
  err_wait_mine();
  for (longint lpn = 0; lpn < Err2GcSpan; lpn += 32) err_send(aqf_pkg::HostFlush, lpn, 32);
  err_wait_mine();
  err_map_read(0, entry);
  victim = int'(aqf_pkg::entry_to_pua(entry).superblock);
  err2_kept.delete();
  err_live_in(victim, live);
  foreach (live[i])
    if (i % Err2GcKeep == 0) err2_kept[live[i]] = 1'b1;
    else begin
      err_send(aqf_pkg::HostTrim, live[i], 1);
      trimmed[live[i]] = 1'b1;
    end
  err_wait_mine();
  flushed = new[Err2GcSpan];
  foreach (flushed[lpn]) flushed[lpn] = ref_model.lpn_state(longint'(lpn));
  $display("gc_fail_power_loss: victim superblock %0d with %0d live units, %0d kept", victim,
           live.size(), err2_kept.num());

  // The GC program with the last of the victim's units fails, held for a
  // while, and every program that carries one of its units again is held
  // at its end
  fork
    begin
      int scanned = aqf_tb_pkg::flash.log.size();
      bit seen[longint unsigned];
      while (hit == null && !arm_stop) begin
        @(posedge clk);
        while (scanned < aqf_tb_pkg::flash.log.size() && hit == null) begin
          err_op_t op = aqf_tb_pkg::flash.log[scanned];
          scanned++;
          if (op.op != aqf_pkg::FlashProgram || op.finished || op.block == victim ||
              op.page == aqf_pkg::SummaryPage)
            continue;
          foreach (op.beats[b])
            if (err2_kept.exists(longint'(op.beats[b].lpn))) seen[longint'(op.beats[b].lpn)] = 1'b1;
          if (seen.num() < err2_kept.num()) continue;
          op.hold_end = 1'b1;
          aqf_tb_pkg::flash.inject_program_fail(op.die, op.block, op.page, op.planes);
          hit = op;
        end
      end
      if (hit != null) begin
        int watched = aqf_tb_pkg::flash.log.size();
        wait_cycles(RecQueueMargin);
        while (!hit.holding) @(posedge clk);
        err_units_on_planes(hit, hit.planes, failed);
        hit.hold_end = 1'b0;
        while (!watch_stop) begin
          @(posedge clk);
          while (watched < aqf_tb_pkg::flash.log.size()) begin
            err_op_t op = aqf_tb_pkg::flash.log[watched];
            bit carries = 1'b0;
            watched++;
            if (op.op != aqf_pkg::FlashProgram || op.finished || op == hit) continue;
            foreach (op.beats[b])
              foreach (failed[k])
                if (op.beats[b].lpn == failed[k].lpn && op.beats[b].seq == failed[k].seq)
                  carries = 1'b1;
            if (!carries) continue;
            op.hold_end = 1'b1;
            reissues.push_back(op);
            $display("gc_fail_power_loss: re-issue program on die %0d superblock %0d page %0d held at cycle %0d",
                     op.die, op.block, op.page, cycle);
          end
        end
      end
    end
  join_none

  // GC of the victim, up to the point where every failed unit is in a
  // held program or 200,000 cycles after the fail
  apb.apb_write(aqf_tb_pkg::RegGcStop, aqf_pkg::Superblocks - 1);
  apb.apb_write(aqf_tb_pkg::RegGcStart, aqf_pkg::Superblocks - 1);
  start = cycle;
  while ((hit == null || hit.complete_cycle == 0) && cycle - start < FailWaitLimit) wait_cycles(100);
  arm_stop = 1'b1;
  if (hit == null || hit.complete_cycle == 0) begin
    error("no GC program carried the last of the victim's units, or it never ended");
    finish_test();
  end
  if (hit.status != aqf_pkg::FlashProgramFail)
    error($sformatf("the armed GC program ended %s", hit.status.name()));
  start = cycle;
  while (cycle - start < 200000) begin
    covered = 0;
    foreach (failed[k]) begin
      bit found = 1'b0;
      foreach (reissues[r])
        foreach (reissues[r].beats[b])
          if (reissues[r].beats[b].lpn == failed[k].lpn && reissues[r].beats[b].seq == failed[k].seq)
            found = 1'b1;
      if (found) covered++;
    end
    if (covered == failed.size()) break;
    wait_cycles(100);
  end
  watch_stop = 1'b1;
  $display("gc_fail_power_loss: fail at cycle %0d, %0d of %0d failed units in %0d held programs at cycle %0d",
           hit.complete_cycle, covered, failed.size(), reissues.size(), cycle);
  if (failed.size() == 0) error("the failed GC program held no data unit");
  if (covered == 0) error("case not reached: no re-issued unit was programmed before the power loss");
  foreach (reissues[r])
    if (reissues[r].complete_cycle != 0)
      error($sformatf("held re-issue program on die %0d page %0d ended at cycle %0d",
                      reissues[r].die, reissues[r].page, reissues[r].complete_cycle));

  // Power loss: the held programs fail as the power goes, then finish
  reset_at = cycle;
  fork
    reset_dut(8);
    begin
      @(negedge clk);
      foreach (reissues[r]) begin
        aqf_tb_pkg::flash.inject_program_fail(reissues[r].die, reissues[r].block,
                                              reissues[r].page, reissues[r].planes);
        reissues[r].hold_end = 1'b0;
      end
    end
  join
  reg_poll(aqf_tb_pkg::RegStatus, aqf_tb_pkg::StatusReady, 1'b1);

  // The victim was not erased before the re-issues could pass
  erase_at = fail_first_erase(victim, hit.issue_cycle);
  if (erase_at >= 0 && erase_at < reset_at)
    error($sformatf("victim superblock %0d erased at cycle %0d, before its re-issued units passed",
                    victim, erase_at));

  // Rebuild: every flushed LPN not trimmed since keeps its flushed data
  rec_rebuild_scan(best, largest, used);
  foreach (flushed[lpn]) begin
    if (flushed[lpn].kind != err_model_t::UnitData) continue;
    if (!best.exists(lpn)) begin
      missing++;
      if (missing <= 10) error($sformatf("flushed LPN 0x%0h seq %0d has no copy on NAND", lpn,
                                         flushed[lpn].seq));
    end else if (best[lpn].seq != flushed[lpn].seq || best[lpn].token != flushed[lpn].token) begin
      stale++;
      if (stale <= 10)
        error($sformatf("flushed LPN 0x%0h rebuilds to seq %0d, expected seq %0d", lpn,
                        best[lpn].seq, flushed[lpn].seq));
    end
  end
  $display("gc_fail_power_loss: rebuild of %0d LPNs, %0d missing, %0d stale", Err2GcSpan,
           missing, stale);

  // The rebuilt drive reads every LPN back
  rec_load_rebuilt(best, largest, used);
  rec_read_range(0, Err2GcSpan);
  send_op(aqf_pkg::HostFlush, 0, 1);
  check_invariants(Err2GcSpan);
  ref_finish();
endtask

// A program fail whose scrub runs while a mostly valid victim, read slowly,
// holds every relocation slot
task automatic test_rec_scrub_slots_busy();
  err_op_t hit;
  longint next_write = 0;
  longint hot_next;
  longint fail_first;
  longint start;
  longint scrub_at;
  longint erase_at;
  int victim;
  int owned_base;
  int owned_at_fail = 0;
  int owned_peak = 0;
  int fail_die = 0;
  int fail_plane = 1;
  int wordline = 2;
  int normal_read = aqf_tb_pkg::flash.t_read;
  bit no_stop = 1'b0;
  aqf_pkg::sb_state_e state;

  void'($value$plusargs("fail_wordline=%d", wordline));
  fail_first = longint'((wordline * aqf_pkg::Dies + fail_die) * aqf_pkg::UnitsPerProgram);
  err_start();
  rec_writes = new();
  add_observer(rec_writes);
  fail_close_hot(victim, hot_next);
  apb.apb_write(aqf_tb_pkg::RegPadTimeout, RecLongPad);

  // Cold writes up to the failing program of die 0, held at its end
  fork
    rec_arm_held_fail(fail_die, wordline * aqf_pkg::PagesPerWordline, 2'b01 << fail_plane,
                      fail_first, fail_first + aqf_pkg::UnitsPerProgram, hit);
    rec_write_serial(next_write, fail_first + aqf_pkg::UnitsPerProgram - 1, no_stop);
  join
  wait_cycles(RecQueueMargin);

  // GC takes the hot superblock with slow reads until its slots are full
  owned_base = fail_owned_held();
  fail_set_read_time(FailSlowRead);
  apb.apb_write(aqf_tb_pkg::RegGcStop, aqf_pkg::Superblocks - 1);
  apb.apb_write(aqf_tb_pkg::RegGcStart, aqf_pkg::Superblocks - 1);
  start = cycle;
  owned_peak = owned_base;
  while (owned_peak - owned_base < int'(aqf_pkg::RelocationSlots) && cycle - start < 400000) begin
    int owned;
    wait_cycles(50);
    owned = fail_owned_held();
    if (owned > owned_peak) owned_peak = owned;
  end
  err_state(victim, state);
  $display("scrub_slots_busy: victim %0d %s, owned handles %0d before GC, %0d at cycle %0d",
           victim, state.name(), owned_base, owned_peak, cycle);
  hit.hold_end = 1'b0;
  err_wait_complete(hit);
  owned_at_fail = fail_owned_held();
  apb.apb_write(aqf_tb_pkg::RegPadTimeout, aqf_pkg::DefaultPadTimeout);
  if (hit.status != aqf_pkg::FlashProgramFail)
    error($sformatf("armed program ended %s", hit.status.name()));
  if (owned_at_fail - owned_base < int'(aqf_pkg::RelocationSlots))
    error($sformatf("case not reached: %0d owned handles over the base at the fail, fewer than the %0d slots",
                    owned_at_fail - owned_base, aqf_pkg::RelocationSlots));

  // The scrub must start before the victim's erase
  start = cycle;
  do begin
    wait_cycles(500);
    scrub_at = fail_first_scrub_read(fail_die, fail_plane, hit.block, int'(hit.page),
                                     hit.complete_cycle);
    erase_at = fail_first_erase(victim, hit.complete_cycle);
  end while (scrub_at < 0 && erase_at < 0 && cycle - start < FailWaitLimit);
  $display("scrub_slots_busy: fail at cycle %0d with %0d owned handles over the base, first scrub read at %0d, victim erase at %0d",
           hit.complete_cycle, owned_at_fail - owned_base, scrub_at, erase_at);
  if (scrub_at < 0 && erase_at < 0) error("neither the scrub nor the victim's erase started");
  else if (scrub_at < 0 || (erase_at >= 0 && erase_at < scrub_at))
    error("case not reached: the scrub started only after the victim's erase");

  fail_set_read_time(normal_read);
  apb.apb_write(aqf_tb_pkg::RegGcStart, aqf_pkg::DefaultGcStart);
  apb.apb_write(aqf_tb_pkg::RegGcStop, aqf_pkg::DefaultGcStop);
  fail_settle(fail_die, fail_plane, hit.block, next_write);
  rec_read_range(FailHotBase, int'(hot_next - FailHotBase));
  err_finish(FailHotLast);
  rec_check_pools();
endtask

// A program fail whose scrub runs while GC sweeps the map for a unit whose
// summary entry and spare are both unreadable. The sweep is seen as the DRAM
// reads of map lines that no test traffic touches (LPN FailSweepProbe and
// up). From its first one on, cold writes go on one at a time and the next
// program of word line 1 or above on another die fails on plane 1.
localparam longint FailSweepProbe = 8192;

err_op_t fail_sweep_hit;

// First and last DRAM read of a map line at or above the probe LPN
function automatic void fail_sweep_span(longint after, output longint first, output longint last);
  first = -1;
  last = -1;
  foreach (dram.read_log[i])
    if (dram.read_log[i].addr >= 4 * FailSweepProbe && dram.read_log[i].start > after) begin
      if (first < 0) first = dram.read_log[i].start;
      last = dram.read_log[i].start;
    end
endfunction

task automatic test_rec_scrub_map_sweep();
  err_op_t erases[$];
  longint unsigned on_block[$];
  longint unsigned keep[$];
  longint unsigned bad[$];
  longint unsigned done[$];
  aqf_pkg::map_entry_t entry;
  aqf_pkg::pua_t pua;
  aqf_pkg::pua_t bad_pua;
  longint next_lpn = 2000;
  longint cold_next = 6000;
  longint armed;
  longint unit_failed = -1;
  longint sweep_at = -1;
  longint sweep_first;
  longint sweep_last;
  longint scrub_at = -1;
  longint erase_at;
  int superblock;
  int die;
  int plane;
  int fail_die;
  int fail_plane = 1;
  int writes = 0;
  bit sweep_stop = 1'b0;

  err_start();
  dram.keep_log = 1'b1;

  // A closed superblock with an unreadable summary over an unreadable unit
  err_write_range(0, 1200, 8);
  err_send(aqf_pkg::HostFlush, 0, 32);
  err_wait_mine();
  err_map_read(0, entry);
  pua = aqf_pkg::entry_to_pua(entry);
  superblock = int'(pua.superblock);
  die = int'(pua.die);
  plane = int'(pua.plane);
  fail_die = (die + 1) % aqf_pkg::Dies;
  err_close(superblock, next_lpn);
  err_send(aqf_pkg::HostFlush, 0, 1);
  err_wait_mine();
  for (int unit = 0; unit < aqf_pkg::SummaryHandles; unit++)
    aqf_tb_pkg::flash.inject_uncorrectable(die, plane, superblock, aqf_pkg::SummaryPage, unit);
  err_live_on_block(die, plane, superblock, on_block);
  if (on_block.size() < 2) error($sformatf("%0d live units on the block", on_block.size()));
  bad.push_back(on_block[on_block.size() / 2]);
  err_make_unreadable(bad, done);
  if (done.size() != 1) begin
    error("no live unit of the block could be made unreadable");
    err_finish(8000);
    return;
  end
  err_map_read(done[0], entry);
  bad_pua = aqf_pkg::entry_to_pua(entry);
  $display("scrub_map_sweep: superblock %0d die %0d plane %0d summary unreadable, LPN 0x%0h unreadable at %s",
           superblock, die, plane, done[0], aqf_ref_pkg::aqf_invariants::pua_text(bad_pua));

  // From the sweep's first read on: cold writes, and a fail armed on the
  // next program of die fail_die at word line 1 or above
  fail_sweep_hit = null;
  armed = cycle;
  fork
    begin
      int scanned = aqf_tb_pkg::flash.log.size();
      int read_seen = dram.read_log.size();
      err_op_t watching[$];
      while (sweep_at < 0 && !sweep_stop) begin
        @(posedge clk);
        while (scanned < aqf_tb_pkg::flash.log.size()) begin
          err_op_t op = aqf_tb_pkg::flash.log[scanned];
          scanned++;
          if (op.op == aqf_pkg::FlashRead && !op.to_host && op.die == int'(bad_pua.die) &&
              op.planes[bad_pua.plane] && op.block == int'(bad_pua.superblock) &&
              op.page == int'(bad_pua.page) && op.unit == int'(bad_pua.unit))
            watching.push_back(op);
        end
        foreach (watching[i])
          if (watching[i].finished && watching[i].status == aqf_pkg::FlashUncorrectable &&
              unit_failed < 0)
            unit_failed = cycle;
        while (read_seen < dram.read_log.size()) begin
          if (dram.read_log[read_seen].addr >= 4 * FailSweepProbe) sweep_at = cycle;
          read_seen++;
        end
      end
      scanned = aqf_tb_pkg::flash.log.size();
      while (fail_sweep_hit == null && !sweep_stop) begin
        @(posedge clk);
        while (scanned < aqf_tb_pkg::flash.log.size() && fail_sweep_hit == null) begin
          err_op_t op = aqf_tb_pkg::flash.log[scanned];
          scanned++;
          if (op.op == aqf_pkg::FlashProgram && op.die == fail_die && !op.finished &&
              op.block != superblock && op.planes[fail_plane] &&
              op.page >= aqf_pkg::PagesPerWordline &&
              op.page < (aqf_pkg::Wordlines - 1) * aqf_pkg::PagesPerWordline) begin
            aqf_tb_pkg::flash.inject_program_fail(op.die, op.block, op.page, 2'b01 << fail_plane);
            fail_sweep_hit = op;
          end
        end
      end
    end
    begin
      int tag;
      while (sweep_at < 0 && !sweep_stop) @(posedge clk);
      while (fail_sweep_hit == null && !sweep_stop && writes < 200) begin
        send_wait(aqf_pkg::HostWrite, cold_next, 8, tag);
        cold_next += 8;
        writes++;
      end
    end
  join_none
  foreach (on_block[i]) keep.push_back(on_block[i]);
  err_collect(superblock, keep, 80, armed, erases);
  sweep_stop = 1'b1;
  if (fail_sweep_hit == null) begin
    error("case not reached: no program failed during the sweep");
  end else begin
    err_wait_complete(fail_sweep_hit);
    if (fail_sweep_hit.status != aqf_pkg::FlashProgramFail)
      error($sformatf("armed program ended %s", fail_sweep_hit.status.name()));
    erase_at = fail_first_erase(superblock, armed);
    scrub_at = fail_first_scrub_read(fail_die, fail_plane, fail_sweep_hit.block,
                                     int'(fail_sweep_hit.page), fail_sweep_hit.complete_cycle);
    fail_sweep_span(armed, sweep_first, sweep_last);
    $display("scrub_map_sweep: read of the unit failed at cycle %0d, sweep reads from %0d to %0d, program fail on die %0d superblock %0d page %0d at %0d, first scrub read at %0d, erase of superblock %0d at %0d",
             unit_failed, sweep_first, sweep_last, fail_die, fail_sweep_hit.block,
             fail_sweep_hit.page, fail_sweep_hit.complete_cycle, scrub_at, superblock, erase_at);
    if (unit_failed < 0 || (sweep_first >= 0 && unit_failed > sweep_first))
      error("the sweep did not follow a failed read of the unreadable unit");
    if (scrub_at < 0 || sweep_first < 0 || scrub_at < sweep_first || scrub_at > sweep_last)
      error("case not reached: no scrub read while the sweep read the map");
    fail_settle(fail_die, fail_plane, fail_sweep_hit.block, cold_next);
  end
  if (sweep_at < 0) error("case not reached: no sweep of the map was seen");
  err_read_each(done);
  err_wait_mine();
  err_finish(8000);
  rec_check_pools();
endtask

// The state of the mixed error test's known failure, reached on purpose: a
// program fail on word line 4 of die 0, plane 1, with live units on the word
// lines below and the die's summary program placed behind it. Every LPN of
// the other dies is trimmed and the watermarks are raised, so GC takes the
// superblock as soon as it closes, and reads take FailSlowRead cycles
// (+slow_read) from the release of the fail on, so the scrub of the failed
// block is still running when GC walks the superblock. The failed block's summary units
// are made uncorrectable, so GC finds that summary unreadable.
task automatic test_err_fail_retire_state();
  err_op_t hit;
  err_op_t erases[$];
  longint unsigned keep[$];
  longint unsigned on_block[$];
  longint next_write = 0;
  longint fail_first;
  longint write_last;
  longint start;
  longint walk_at = -1;
  longint walked = -1;
  longint retired_at = -1;
  aqf_pkg::plane_mask_t fail_planes = 2'b10;
  aqf_pkg::block_mask_t retired;
  int fail_die = 0;
  int wordline = aqf_pkg::Wordlines - 1;
  int superblock;
  int summary_lost = 0;
  int normal_read = aqf_tb_pkg::flash.t_read;
  int slow_read = FailSlowRead;
  int unsigned refused;
  bit no_stop = 1'b0;

  void'($value$plusargs("fail_wordline=%d", wordline));
  void'($value$plusargs("slow_read=%d", slow_read));
  fail_first = longint'((wordline * aqf_pkg::Dies + fail_die) * aqf_pkg::UnitsPerProgram);
  write_last = longint'(aqf_pkg::Wordlines * aqf_pkg::Dies * aqf_pkg::UnitsPerProgram - 1);
  err_start();
  rec_writes = new();
  add_observer(rec_writes);
  apb.apb_write(aqf_tb_pkg::RegPadTimeout, RecLongPad);

  // Up to the failing program, then the rest of the superblock
  fork
    rec_arm_held_fail(fail_die, wordline * aqf_pkg::PagesPerWordline, fail_planes, fail_first,
                      fail_first + aqf_pkg::UnitsPerProgram, hit);
    rec_write_serial(next_write, fail_first + aqf_pkg::UnitsPerProgram - 1, no_stop);
  join
  superblock = hit.block;

  // Behind a held fail below the last word line the stream places only the
  // die's next word line, so the rest waits for the release
  if (wordline + 1 < aqf_pkg::Wordlines)
    rec_write_serial(next_write, fail_first + aqf_pkg::Dies * aqf_pkg::UnitsPerProgram +
                                 aqf_pkg::UnitsPerProgram - 1, no_stop);
  else rec_write_serial(next_write, write_last, no_stop);
  wait_cycles(RecQueueMargin);
  for (int unit = 0; unit < aqf_pkg::SummaryHandles; unit++)
    aqf_tb_pkg::flash.inject_uncorrectable(fail_die, 1, superblock, aqf_pkg::SummaryPage, unit);
  err_live_on_block(fail_die, 1, superblock, on_block);
  $display("fail_retire_state: word line %0d of die %0d fails in superblock %0d, %0d live units on the block",
           wordline, fail_die, superblock, on_block.size());
  if (on_block.size() <= aqf_pkg::UnitsPerProgram / aqf_pkg::Planes)
    error("no live unit below the failing word line");

  // Only die 0 keeps live data, and GC wants a victim
  for (longint lpn = 0; lpn < next_write; lpn += aqf_pkg::UnitsPerProgram)
    if ((lpn / aqf_pkg::UnitsPerProgram) % aqf_pkg::Dies != fail_die)
      err_send(aqf_pkg::HostTrim, lpn, aqf_pkg::UnitsPerProgram);
  err_wait_mine();
  apb.apb_write(aqf_tb_pkg::RegGcStop, aqf_pkg::Superblocks - 1);
  apb.apb_write(aqf_tb_pkg::RegGcStart, aqf_pkg::Superblocks - 1);
  fail_set_read_time(slow_read);
  hit.hold_end = 1'b0;
  err_wait_complete(hit);
  apb.apb_write(aqf_tb_pkg::RegPadTimeout, aqf_pkg::DefaultPadTimeout);
  if (hit.status != aqf_pkg::FlashProgramFail)
    error($sformatf("armed program ended %s", hit.status.name()));
  rec_write_serial(next_write, write_last, no_stop);

  // GC reads the failed block's summary page, or the log says it is lost,
  // before the block is retired
  start = cycle;
  while ((walked < 0 || retired_at < 0) && cycle - start < FailWaitLimit &&
         !(walk_at >= 0 && retired_at >= 0 && cycle - start > 100000 &&
           cycle > (walk_at > retired_at ? walk_at : retired_at) + 100000)) begin
    wait_cycles(1000);
    if (walk_at < 0) walk_at = err2_walk_start(superblock, fail_die, 2'b11, hit.complete_cycle);
    foreach (aqf_tb_pkg::flash.log[i]) begin
      err_op_t op = aqf_tb_pkg::flash.log[i];
      if (op.op == aqf_pkg::FlashRead && !op.to_host && op.die == fail_die && op.planes[1] &&
          op.block == superblock && op.page == aqf_pkg::SummaryPage &&
          op.issue_cycle > hit.complete_cycle && walked < 0)
        walked = op.issue_cycle;
    end
    err_read_log();
    summary_lost = 0;
    foreach (err_records[r])
      if (err_records[r].kind == aqf_pkg::ErrSummaryLost && err_records[r].block == superblock)
        summary_lost++;
    if (summary_lost != 0 && walked < 0) walked = cycle;
    err_retired(superblock, retired);
    if ((retired & err2_block_bits(fail_die, fail_planes)) != '0 && retired_at < 0)
      retired_at = cycle;
  end
  fail_set_read_time(normal_read);
  $display("fail_retire_state: fail at cycle %0d, GC's walk from %0d, failed block's summary read at %0d, %0d summary-lost records, block retired by %0d",
           hit.complete_cycle, walk_at, walked, summary_lost, retired_at);
  if (walked < 0 || (retired_at >= 0 && walked > retired_at))
    error("case not reached: GC did not find the failed block's summary unreadable before its retirement");

  err_collect(superblock, keep, 0, hit.complete_cycle, erases);
  err_reg_read(aqf_tb_pkg::RegEraseRefused, refused);
  if (refused != 0) error($sformatf("ERASE_REFUSED is %0d after the collection", refused));
  err_send(aqf_pkg::HostFlush, 0, 1);
  err_wait_mine();
  rec_read_range(0, int'(next_write));
  err_finish(FailHotLast);
  rec_check_pools();
endtask
