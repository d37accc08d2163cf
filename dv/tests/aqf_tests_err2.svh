// Program fails at the error handler's limits

localparam longint Err2WaitLimit = 400_000;
localparam int Err2PoolSlots = 32;

// Held fails, one per entry: the first program on the die that carries an
// LPN of first to last - 1 and has every plane of the mask
typedef struct {
  int                   die;
  aqf_pkg::plane_mask_t planes;
  longint               first;
  longint               last;
} err2_arm_t;

// Arms every entry of the list as its program shows up, from word line
// first_wordline on and never on the last word line, whose fail can come
// after the die's summary program
task automatic err2_arm_held(err2_arm_t arms[$], int first_wordline, ref err_op_t held[$]);
  int scanned = aqf_tb_pkg::flash.log.size();
  int armed = 0;
  longint start = cycle;
  held.delete();
  foreach (arms[i]) held.push_back(null);
  while (armed < arms.size() && cycle - start < Err2WaitLimit) begin
    @(posedge clk);
    while (scanned < aqf_tb_pkg::flash.log.size()) begin
      err_op_t op = aqf_tb_pkg::flash.log[scanned];
      scanned++;
      if (op.op != aqf_pkg::FlashProgram || op.finished || op.page == aqf_pkg::SummaryPage ||
          op.page >= (aqf_pkg::Wordlines - 1) * aqf_pkg::PagesPerWordline ||
          op.page < first_wordline * aqf_pkg::PagesPerWordline)
        continue;
      foreach (arms[i]) begin
        bit ours = 1'b0;
        if (held[i] != null || op.die != arms[i].die || (op.planes & arms[i].planes) != arms[i].planes)
          continue;
        foreach (op.beats[b])
          if (longint'(op.beats[b].lpn) >= arms[i].first && longint'(op.beats[b].lpn) < arms[i].last)
            ours = 1'b1;
        if (!ours) continue;
        op.hold_end = 1'b1;
        aqf_tb_pkg::flash.inject_program_fail(op.die, op.block, op.page, arms[i].planes);
        held[i] = op;
        armed++;
        $display("held program fail armed on die %0d superblock %0d page %0d planes %b at cycle %0d",
                 op.die, op.block, op.page, arms[i].planes, cycle);
        break;
      end
    end
  end
  if (armed < arms.size()) begin
    error($sformatf("%0d of %0d fails armed after %0d cycles", armed, arms.size(), Err2WaitLimit));
    finish_test();
  end
endtask

// First read of a good block's summary page of the superblock after a cycle
function automatic longint err2_walk_start(int superblock, int fail_die,
                                           aqf_pkg::plane_mask_t fail_planes, longint after);
  foreach (aqf_tb_pkg::flash.log[i]) begin
    err_op_t op = aqf_tb_pkg::flash.log[i];
    if (op.op == aqf_pkg::FlashRead && !op.to_host && op.block == superblock &&
        op.page == aqf_pkg::SummaryPage && op.issue_cycle > after &&
        !(op.die == fail_die && (op.planes & fail_planes) != '0))
      return op.issue_cycle;
  end
  return -1;
endfunction

// Retired-bitmap bits of the planes of one die
function automatic aqf_pkg::block_mask_t err2_block_bits(int die, aqf_pkg::plane_mask_t planes);
  return aqf_pkg::block_mask_t'(planes) << (die * aqf_pkg::Planes);
endfunction

// A program fail on a superblock that GC collects while the fail is handled
//
// Cold writes of 8 units, one at a time, lay the superblock out in LPN
// order, program k holding LPNs 24k to 24k+23 on die k mod Dies. The program
// of word line +fail_wordline on die 0 fails on plane 1 and is held at its
// end. Behind it the stream places on die 0 either the die's summary (last
// word line) or its next word line, full and queued. Nothing fills behind
// that, because a stream keeps at most two programs of a die at the die
// scheduler and the held one is still there.
// While the fail is held, every LPN on the other dies is trimmed and the
// watermarks are raised, so that GC has no other victim and takes the
// superblock as soon as it closes, while the units on the failed block's
// earlier word lines are still being moved. Reads take Err2SlowRead cycles
// from the release on, so that the moves last.
//
// With +busy_victim=1 a hot superblock is written full first, so that GC
// is collecting it when the fail completes and the failed block's units
// wait for its slots, past the pass of the die's next programs.
localparam int Err2SlowRead = 2000;
localparam longint Err2CollectLimit = 1_000_000;
localparam longint Err2HotBase = 3000;

task automatic test_err_fail_collected();
  err_op_t hit;
  err_op_t erases[$];
  longint unsigned keep[$];
  longint unsigned on_block[$];
  longint next_lpn = 2000;
  longint next_write = 0;
  longint fail_first;
  longint write_last;
  longint low;
  longint high;
  longint start;
  longint last_fill;
  longint victim_at = -1;
  longint retired_at = -1;
  aqf_pkg::plane_mask_t fail_planes = 2'b10;
  aqf_pkg::block_mask_t fail_bits;
  aqf_pkg::block_mask_t retired;
  aqf_pkg::sb_state_e state;
  int fail_die = 0;
  int wordline = aqf_pkg::Wordlines - 1;
  int superblock;
  int trims = 0;
  int busy = 0;
  int hot_superblock = -1;
  int normal_read = aqf_tb_pkg::flash.t_read;
  int unsigned refused;
  bit no_stop = 1'b0;
  bit overlap = 1'b0;
  aqf_pkg::sb_state_e hot_state;

  void'($value$plusargs("fail_wordline=%d", wordline));
  void'($value$plusargs("busy_victim=%d", busy));
  fail_bits = err2_block_bits(fail_die, fail_planes);
  fail_first = longint'((wordline * aqf_pkg::Dies + fail_die) * aqf_pkg::UnitsPerProgram);
  if (wordline + 1 < aqf_pkg::Wordlines)
    write_last = fail_first + aqf_pkg::Dies * aqf_pkg::UnitsPerProgram +
                 aqf_pkg::UnitsPerProgram - 1;
  else write_last = longint'(aqf_pkg::Wordlines * aqf_pkg::Dies * aqf_pkg::UnitsPerProgram - 1);

  err_start();
  rec_writes = new();
  add_observer(rec_writes);

  // A closed hot superblock for GC to collect first
  if (busy != 0) begin
    longint hot_next = Err2HotBase;
    aqf_pkg::map_entry_t entry;
    do begin
      err_write_range(hot_next, 96, 4);
      hot_next += 96;
      err_wait_mine();
      if (hot_superblock < 0) begin
        err_map_read(Err2HotBase, entry);
        hot_superblock = int'(aqf_pkg::entry_to_pua(entry).superblock);
      end
      err_state(hot_superblock, hot_state);
    end while (hot_state == aqf_pkg::SbOpen && hot_next + 96 <= 4600);
    $display("fail_collected: hot superblock %0d %s with LPNs %0d to %0d written", hot_superblock,
             hot_state.name(), Err2HotBase, hot_next - 1);
    if (hot_state != aqf_pkg::SbClosed) error("the hot superblock did not close");
  end
  apb.apb_write(aqf_tb_pkg::RegPadTimeout, RecLongPad);

  // Up to the failing program, then what the stream places behind it
  fork
    rec_arm_held_fail(fail_die, wordline * aqf_pkg::PagesPerWordline, fail_planes, fail_first,
                      fail_first + aqf_pkg::UnitsPerProgram, hit);
    rec_write_serial(next_write, fail_first + aqf_pkg::UnitsPerProgram - 1, no_stop);
  join
  superblock = hit.block;
  rec_lpn_bounds(hit, low, high);
  if (low != fail_first || high != fail_first + aqf_pkg::UnitsPerProgram - 1)
    error($sformatf("the failing program holds LPNs %0d to %0d, expected %0d to %0d", low, high,
                    fail_first, fail_first + aqf_pkg::UnitsPerProgram - 1));
  rec_write_serial(next_write, write_last, no_stop);
  wait_cycles(RecQueueMargin);
  err_live_on_block(fail_die, 1, superblock, on_block);
  $display("fail_collected: word line %0d of die %0d fails in superblock %0d, LPNs 0 to %0d written, %0d live units on the failed block's earlier word lines",
           wordline, fail_die, superblock, next_write - 1, on_block.size());

  // Only die 0 keeps live data, and GC waits for a victim
  for (longint lpn = 0; lpn < next_write; lpn += aqf_pkg::UnitsPerProgram) begin
    if ((lpn / aqf_pkg::UnitsPerProgram) % aqf_pkg::Dies == fail_die) continue;
    err_send(aqf_pkg::HostTrim, lpn, aqf_pkg::UnitsPerProgram);
    trims++;
  end
  err_wait_mine();
  apb.apb_write(aqf_tb_pkg::RegGcStop, aqf_pkg::Superblocks - 1);
  apb.apb_write(aqf_tb_pkg::RegGcStart, aqf_pkg::Superblocks - 1);

  // The re-issued units must not wait for the long pad timeout, because
  // the victim's erase waits for them
  aqf_tb_pkg::flash.set_timing(Err2SlowRead, aqf_tb_pkg::flash.t_program,
                               aqf_tb_pkg::flash.t_erase, aqf_tb_pkg::flash.t_suspend,
                               aqf_tb_pkg::flash.t_transfer);
  hit.hold_end = 1'b0;
  err_wait_complete(hit);
  apb.apb_write(aqf_tb_pkg::RegPadTimeout, aqf_pkg::DefaultPadTimeout);
  if (hit.status != aqf_pkg::FlashProgramFail)
    error($sformatf("armed program ended %s", hit.status.name()));
  if (busy != 0) begin
    err_state(hot_superblock, hot_state);
    $display("fail_collected: hot superblock %0d %s at cycle %0d, after the fail", hot_superblock,
             hot_state.name(), cycle);
    if (hot_state != aqf_pkg::SbVictim)
      error("GC was not collecting the hot superblock when the fail completed");
  end
  rec_write_serial(next_write, longint'(aqf_pkg::Wordlines * aqf_pkg::Dies *
                                        aqf_pkg::UnitsPerProgram - 1), no_stop);

  // GC's walk of the victim starts with reads of its good blocks' summary
  // pages, found in the NAND log. A read of the retired bitmap started
  // after that and still showing the failed block good means GC took the
  // superblock while its units were being moved. A TBL_* read can take
  // tens of thousands of cycles here, so the superblock state is not used.
  start = cycle;
  last_fill = cycle;
  while ((victim_at < 0 || retired_at < 0) && cycle - start < Err2CollectLimit) begin
    longint read_start = cycle;
    err_retired(superblock, retired);
    if (victim_at < 0)
      victim_at = err2_walk_start(superblock, fail_die, fail_planes, hit.complete_cycle);
    if ((retired & fail_bits) == fail_bits) begin
      if (retired_at < 0) retired_at = cycle;
    end else if (victim_at >= 0 && victim_at < read_start) begin
      overlap = 1'b1;
    end
    if (victim_at < 0 && cycle - last_fill > 20_000 && next_lpn + 64 <= 4600) begin
      err_write_range(next_lpn, 64, 8);
      next_lpn += 64;
      last_fill = cycle;
    end
    wait_cycles(100);
  end
  aqf_tb_pkg::flash.set_timing(normal_read, aqf_tb_pkg::flash.t_program,
                               aqf_tb_pkg::flash.t_erase, aqf_tb_pkg::flash.t_suspend,
                               aqf_tb_pkg::flash.t_transfer);
  err_state(superblock, state);
  $display("fail_collected: fail at cycle %0d, GC's walk of the superblock from cycle %0d, failed block seen retired by %0d, bitmap read after the walk began without it %0d, state %s at cycle %0d",
           hit.complete_cycle, victim_at, retired_at, overlap, state.name(), cycle);
  if (victim_at < 0) error($sformatf("GC never took superblock %0d", superblock));
  if (retired_at < 0) error("the failed block was never retired");
  if (busy == 0 && !overlap)
    error("GC did not take the superblock before its failed block was retired, so the case was not reached");

  err_collect(superblock, keep, 0, hit.complete_cycle, erases);
  foreach (erases[i])
    if (erases[i].die == fail_die && (erases[i].planes & fail_planes) != '0)
      error($sformatf("erase of superblock %0d on die %0d includes retired planes %b", superblock,
                      fail_die, erases[i].planes));
  err_reg_read(aqf_tb_pkg::RegEraseRefused, refused);
  if (refused != 0) error($sformatf("ERASE_REFUSED is %0d after the collection", refused));
  err_wait_mine();
  err_send(aqf_pkg::HostFlush, 0, 1);
  err_wait_mine();
  rec_read_range(0, int'(next_write));
  err_read_log();
  $display("fail_collected: %0d program fail and %0d summary lost records",
           err_count_kind(aqf_pkg::ErrProgramFail), err_count_kind(aqf_pkg::ErrSummaryLost));
  err_finish(4600);
  rec_check_pools();
endtask

// Six blocks failing at once
//
// Hot writes of 4 units and cold writes of 8 run on their own ranges. One
// program of each die is held at its end with a fail armed: both planes of
// die 0 and one plane of die 3 in the hot stream, one plane of die 1 and
// both planes of die 2 in the cold stream. All four are released in the
// same cycle, so six blocks fail within a few cycles, more than the four
// failed blocks that the error handler keeps. With +fail_wordline=N the
// fails are armed from word line N on, so the blocks have units on passed
// word lines to move before they retire.
localparam int Err2HotSpan = 2400;
localparam longint Err2ColdBase = 3000;
localparam int Err2ColdSpan = 2400;

task automatic test_err_six_blocks();
  err2_arm_t arms[$];
  err_op_t held[$];
  longint first_done = 0;
  longint last_done = 0;
  longint start;
  int blocks = 0;
  int matched = 0;
  int first_wordline = 0;
  bit writes_sent = 1'b0;
  bit all_held;

  void'($value$plusargs("fail_wordline=%d", first_wordline));
  arms.push_back('{die: 0, planes: 2'b11, first: 0, last: Err2HotSpan});
  arms.push_back('{die: 1, planes: 2'b01, first: Err2ColdBase, last: Err2ColdBase + Err2ColdSpan});
  arms.push_back('{die: 2, planes: 2'b11, first: Err2ColdBase, last: Err2ColdBase + Err2ColdSpan});
  arms.push_back('{die: 3, planes: 2'b10, first: 0, last: Err2HotSpan});
  foreach (arms[i]) blocks += $countones(arms[i].planes);

  // One process sends both streams' writes in turn, because a process that
  // never waits would take every tag before the other sends at all
  err_start();
  fork
    begin
      for (int k = 0; k < Err2HotSpan / 4; k++) begin
        err_send(aqf_pkg::HostWrite, 4 * k, 4);
        if (k % 2 == 0) err_send(aqf_pkg::HostWrite, Err2ColdBase + 4 * k, 8);
      end
      writes_sent = 1'b1;
    end
  join_none
  err2_arm_held(arms, first_wordline, held);

  // Release together once every program has reached its end
  start = cycle;
  do begin
    @(posedge clk);
    all_held = 1'b1;
    foreach (held[i]) if (!held[i].holding || held[i].suspended) all_held = 1'b0;
  end while (!all_held && cycle - start < Err2WaitLimit);
  if (!all_held) error("the armed programs never all reached their end");
  foreach (held[i]) held[i].hold_end = 1'b0;
  $display("six_blocks: %0d programs holding %0d failing blocks released at cycle %0d",
           held.size(), blocks, cycle);
  foreach (held[i]) err_wait_complete(held[i]);
  foreach (held[i]) begin
    if (held[i].status != aqf_pkg::FlashProgramFail || held[i].fail_planes != arms[i].planes)
      error($sformatf("held program on die %0d ended %s on planes %b, planes %b armed",
                      held[i].die, held[i].status.name(), held[i].fail_planes, arms[i].planes));
    if (first_done == 0 || held[i].complete_cycle < first_done) first_done = held[i].complete_cycle;
    if (held[i].complete_cycle > last_done) last_done = held[i].complete_cycle;
  end
  $display("six_blocks: fails completed from cycle %0d to %0d (%0d cycles, tPROG %0d)",
           first_done, last_done, last_done - first_done, aqf_tb_pkg::flash.t_program);
  if (last_done - first_done > aqf_tb_pkg::flash.t_program)
    error("the six blocks did not fail within one tPROG");

  // Every write completes and every block ends retired
  start = cycle;
  while (!writes_sent && cycle - start < Err2WaitLimit) wait_cycles(100);
  if (!writes_sent) error("the writes were still being sent long after the fails");
  err_wait_mine();
  foreach (held[i])
    err_wait_retired(held[i].block, err2_block_bits(held[i].die, arms[i].planes), 400);
  err_read_log();
  foreach (held[i])
    foreach (err_records[r])
      if (err_records[r].kind == aqf_pkg::ErrProgramFail && err_records[r].die == held[i].die &&
          err_records[r].block == held[i].block && err_records[r].page == held[i].page &&
          err_records[r].planes == int'(arms[i].planes)) begin
        matched++;
        break;
      end
  $display("six_blocks: %0d program fail records, %0d of them for the %0d held programs",
           err_count_kind(aqf_pkg::ErrProgramFail), matched, held.size());
  if (matched != held.size() || err_count_kind(aqf_pkg::ErrProgramFail) != held.size())
    error("the program fail records do not match the held fails");

  err_send(aqf_pkg::HostFlush, 0, 1);
  err_wait_mine();
  rec_read_range(0, Err2HotSpan);
  rec_read_range(Err2ColdBase, Err2ColdSpan);
  err_finish(Err2ColdBase + Err2ColdSpan);
  rec_check_pools();
endtask

// Failed programs of one channel waiting for re-issue
//
// Upper bound, from the NAND log, on the failed programs of a channel whose
// units had not yet been placed again: a failed program counts from its
// fail completion until every data unit of it has shown up in a later
// program's header. A unit is placed before its new program is issued, so
// the pool can only have been full of failed programs where this reaches
// its 32 slots.
function automatic int err2_waiting_peak(int channel, output longint peak_at, output int failed,
                                         output int unseen);
  longint issues[string][$];
  longint events[$];
  int level = 0;
  int peak = 0;
  peak_at = -1;
  failed = 0;
  unseen = 0;

  foreach (aqf_tb_pkg::flash.log[i]) begin
    err_op_t op = aqf_tb_pkg::flash.log[i];
    if (op.op != aqf_pkg::FlashProgram || op.page == aqf_pkg::SummaryPage) continue;
    foreach (op.beats[b])
      if (op.beats[b].lpn != aqf_pkg::PadLpn)
        issues[$sformatf("%0h:%0h", op.beats[b].lpn, op.beats[b].seq)].push_back(op.issue_cycle);
  end

  // Start and end of each failed program's wait, as signed cycle events. A
  // unit of a failed plane that never shows up again is counted apart and
  // does not extend the wait.
  foreach (aqf_tb_pkg::flash.log[i]) begin
    err_op_t op = aqf_tb_pkg::flash.log[i];
    longint wait_end = op.complete_cycle;
    if (op.op != aqf_pkg::FlashProgram || op.status != aqf_pkg::FlashProgramFail ||
        op.die % aqf_pkg::Channels != channel || op.page == aqf_pkg::SummaryPage)
      continue;
    failed++;
    foreach (op.beats[b]) begin
      string key = $sformatf("%0h:%0h", op.beats[b].lpn, op.beats[b].seq);
      longint next_issue = -1;
      int page_offset;
      int plane;
      int unit;
      aqf_tb_pkg::program_unit_place(op.planes, b, page_offset, plane, unit);
      if (op.beats[b].lpn == aqf_pkg::PadLpn || !op.fail_planes[plane]) continue;
      foreach (issues[key][k])
        if (issues[key][k] > op.issue_cycle && next_issue < 0) next_issue = issues[key][k];
      if (next_issue < 0) unseen++;
      else if (next_issue > wait_end) wait_end = next_issue;
    end
    events.push_back(2 * op.complete_cycle + 1);
    events.push_back(-(2 * wait_end));
  end
  events.sort() with (item < 0 ? -item : item);
  foreach (events[i]) begin
    level += (events[i] > 0) ? 1 : -1;
    if (level > peak) begin
      peak = level;
      peak_at = events[i] / 2;
    end
  end
  return peak;
endfunction

// Progress of the storm test every Err2ProgressPeriod cycles, so that a
// run stopped by the watchdog shows where it stood
localparam int Err2ProgressPeriod = 100_000;
bit err2_progress_stop;

task automatic err2_progress_start();
  err2_progress_stop = 1'b0;
  fork
    while (!err2_progress_stop) begin
      longint last_program[int];
      int failed = 0;
      int unsigned free_count;
      wait_cycles(Err2ProgressPeriod);
      foreach (aqf_tb_pkg::flash.log[i]) begin
        err_op_t op = aqf_tb_pkg::flash.log[i];
        if (op.op != aqf_pkg::FlashProgram) continue;
        last_program[op.die] = op.issue_cycle;
        if (op.status == aqf_pkg::FlashProgramFail && op.die % aqf_pkg::Channels == 0) failed++;
      end
      err_reg_read(aqf_tb_pkg::RegFreeCount, free_count);
      $display("pool_full progress: cycle %0d, host commands accepted %0d completed %0d outstanding %0d, %0d programs of channel 0 failed, free count %0d, last program issued on each die at %p",
               cycle, host.accepted, host.completed, host.outstanding(), failed, free_count,
               last_program);
      $fflush();
    end
  join_none
endtask

// A channel's pool full of failed programs
//
// Every data program issued on channel 0 fails on its lowest plane until
// Err2StormFails programs have been failed, under writes of both host
// streams, reads and trims on a small range. Each fail reaches a block
// that has not failed before or one being handled, so that the fails can
// spread over more blocks than the error handler keeps.
localparam int Err2StormFails = 64;
localparam longint Err2StormCycles = 600_000;
localparam int Err2StormSpan = 3000;

task automatic test_err_pool_full();
  int storm_fails = 0;
  int failed;
  int unseen;
  int peak;
  longint peak_at;
  longint storm_end;
  int scanned;

  err_start();
  err_write_range(0, Err2StormSpan, 8);
  err_wait_mine();
  rand_read_percent = 20;
  rand_write_percent = 70;
  rand_trim_percent = 9;
  err_traffic_start(0, Err2StormSpan, 8);
  err2_progress_start();

  scanned = aqf_tb_pkg::flash.log.size();
  storm_end = cycle + Err2StormCycles;
  while (storm_fails < Err2StormFails && cycle < storm_end) begin
    @(posedge clk);
    while (scanned < aqf_tb_pkg::flash.log.size() && storm_fails < Err2StormFails) begin
      err_op_t op = aqf_tb_pkg::flash.log[scanned];
      aqf_pkg::plane_mask_t plane = op.planes & ~(op.planes - 1'b1);
      scanned++;
      if (op.op != aqf_pkg::FlashProgram || op.finished || op.page == aqf_pkg::SummaryPage ||
          op.die % aqf_pkg::Channels != 0)
        continue;
      aqf_tb_pkg::flash.inject_program_fail(op.die, op.block, op.page, plane);
      storm_fails++;
    end
  end
  $display("pool_full: %0d programs of channel 0 set to fail by cycle %0d", storm_fails, cycle);

  // Traffic goes on for a while after the storm, then everything reads back
  wait_cycles(100_000);
  err_traffic_end();
  err_send(aqf_pkg::HostFlush, 0, 1);
  err_wait_mine();
  rec_read_range(0, Err2StormSpan);
  err2_progress_stop = 1'b1;
  peak = err2_waiting_peak(0, peak_at, failed, unseen);
  $display("pool_full: %0d programs of channel 0 failed, at most %0d of them waiting for re-issue at once (cycle %0d), pool of %0d slots, %0d units of failed planes never programmed again",
           failed, peak, peak_at, Err2PoolSlots, unseen);
  if (peak < Err2PoolSlots)
    error($sformatf("at most %0d failed programs of channel 0 waited for re-issue at once, so its pool of %0d slots was never full of them",
                    peak, Err2PoolSlots));
  err_finish(Err2StormSpan);
  rec_check_pools();
endtask

// A failed GC program ahead of its victim's erase
//
// Three superblocks of cold data, then every unit of the first but one in
// six trimmed, so that it is the greedy victim. The GC program that carries
// the last of the victim's live units, which GC issues once the victim's
// count has reached zero, fails on every plane and is held at its end for
// RecQueueMargin cycles. The victim's erase must wait for the
// re-issued copies to pass. A flush after the erase must leave every LPN's
// latest data programmed on NAND, and it all reads back.
// Programs other than the victim's own that carry its kept units
function automatic void err2_show_programs(int victim);
  foreach (aqf_tb_pkg::flash.log[i]) begin
    err_op_t op = aqf_tb_pkg::flash.log[i];
    int kept = 0;
    int pads = 0;
    if (op.op != aqf_pkg::FlashProgram || op.block == victim || op.page == aqf_pkg::SummaryPage)
      continue;
    foreach (op.beats[b])
      if (op.beats[b].lpn == aqf_pkg::PadLpn) pads++;
      else if (err2_kept.exists(longint'(op.beats[b].lpn))) kept++;
    if (kept != 0)
      $display("gc_program_fail: program of die %0d superblock %0d page %0d issued at %0d, ended %s at %0d: %0d of %0d units kept, %0d pads",
               op.die, op.block, op.page, op.issue_cycle, op.status.name(), op.complete_cycle,
               kept, op.beats.size(), pads);
  end
endfunction

localparam int Err2GcSpan = 1440;
localparam int Err2GcKeep = 6;

// Kept LPNs of the victim, outside the task because the arming process
// forked from it reads them
bit err2_kept[longint unsigned];

task automatic test_err_gc_program_fail();
  erase_order_watch watch;
  err_op_t hit = null;
  err_op_t erases[$];
  aqf_pkg::flash_unit_t failed[$];
  longint unsigned live[$];
  longint unsigned keep[$];
  rec_copy_t best[longint unsigned];
  longint unsigned largest;
  bit used[int];
  aqf_pkg::map_entry_t entry;
  longint first_erase = 0;
  longint reissue_passed = 0;
  int victim;
  int missing = 0;
  int stale = 0;
  int reissued = 0;
  bit arm_stop = 1'b0;

  err_start();
  watch = new(0);
  fork
    forever begin
      @(posedge clk);
      watch.scan(cycle, ref_model);
    end
  join_none
  start_erase_monitor();

  err_write_range(0, Err2GcSpan, 8);
  err_wait_mine();
  for (longint lpn = 0; lpn < Err2GcSpan; lpn += 32) err_send(aqf_pkg::HostFlush, lpn, 32);
  err_wait_mine();
  err_map_read(0, entry);
  victim = int'(aqf_pkg::entry_to_pua(entry).superblock);
  err_live_in(victim, live);
  foreach (live[i])
    if (i % Err2GcKeep == 0) err2_kept[live[i]] = 1'b1;
    else err_send(aqf_pkg::HostTrim, live[i], 1);
  err_wait_mine();
  $display("gc_program_fail: victim superblock %0d with %0d live units, %0d kept", victim,
           live.size(), err2_kept.num());

  // The GC program with the last of the victim's units fails and is held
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
        $display("gc_program_fail: GC program on die %0d superblock %0d page %0d armed to fail at cycle %0d",
                 hit.die, hit.block, hit.page, cycle);
        wait_cycles(RecQueueMargin);
        while (!hit.holding) @(posedge clk);
        hit.hold_end = 1'b0;
      end
    end
  join_none
  err_collect(victim, keep, 0, 0, erases);
  arm_stop = 1'b1;
  err2_show_programs(victim);
  if (hit == null) error("no GC program carried the last of the victim's units");
  else err_wait_complete(hit);
  if (erases.size() == 0) error("the victim was never erased");

  // Every re-issued copy of the failed program passed before the erase
  foreach (erases[i])
    if (first_erase == 0 || erases[i].issue_cycle < first_erase) first_erase = erases[i].issue_cycle;
  if (hit != null) begin
    if (hit.status != aqf_pkg::FlashProgramFail)
      error($sformatf("the armed GC program ended %s", hit.status.name()));
    err_units_on_planes(hit, hit.planes, failed);
    foreach (failed[k]) begin
      longint passed = 0;
      foreach (aqf_tb_pkg::flash.log[i]) begin
        err_op_t op = aqf_tb_pkg::flash.log[i];
        if (op.op != aqf_pkg::FlashProgram || op == hit || op.issue_cycle < hit.issue_cycle ||
            op.status != aqf_pkg::FlashPass || op.complete_cycle == 0)
          continue;
        foreach (op.beats[b])
          if (op.beats[b].lpn == failed[k].lpn && op.beats[b].seq == failed[k].seq &&
              (passed == 0 || op.complete_cycle < passed))
            passed = op.complete_cycle;
      end
      if (passed != 0) reissued++;
      if (passed > reissue_passed) reissue_passed = passed;
      if (ref_model.lpn_state(longint'(failed[k].lpn)).seq == failed[k].seq &&
          erases.size() != 0 && (passed == 0 || passed > first_erase))
        error($sformatf("LPN 0x%0h of the failed GC program has no passed copy before the victim's erase at cycle %0d",
                        failed[k].lpn, first_erase));
    end
    $display("gc_program_fail: fail at cycle %0d, %0d data units, %0d re-programmed by cycle %0d, victim erase issued at %0d",
             hit.complete_cycle, failed.size(), reissued, reissue_passed, first_erase);
    if (failed.size() == 0) error("the failed GC program held no data unit");
  end
  $display("gc_program_fail: %0d erases checked, %0d relocated units checked, %0d superseded",
           watch.erases_checked, watch.units_checked, watch.units_superseded);
  if (watch.units_checked == 0) error("no relocated unit was checked against an erase");

  // A flush after the erase, then the newest copy of every LPN on NAND
  for (longint lpn = 0; lpn < Err2GcSpan; lpn += 32) err_send(aqf_pkg::HostFlush, lpn, 32);
  err_wait_mine();
  rec_rebuild_scan(best, largest, used);
  for (longint unsigned lpn = 0; lpn < Err2GcSpan; lpn++) begin
    err_model_t::lpn_state_t state = ref_model.lpn_state(lpn);
    if (state.kind != err_model_t::UnitData) continue;
    if (!best.exists(lpn)) begin
      missing++;
      if (missing <= 10) error($sformatf("flushed LPN 0x%0h seq %0d has no copy on NAND", lpn,
                                         state.seq));
    end else if (best[lpn].seq != state.seq || best[lpn].token != state.token) begin
      stale++;
      if (stale <= 10)
        error($sformatf("flushed LPN 0x%0h has seq %0d on NAND, expected seq %0d", lpn,
                        best[lpn].seq, state.seq));
    end
  end
  $display("gc_program_fail: after the flush, %0d LPNs without a copy on NAND and %0d stale",
           missing, stale);
  rec_read_range(0, Err2GcSpan);
  err_finish(Err2GcSpan);
  rec_check_pools();
endtask

// A second program fail while the first fail's takeover waits
//
// Cold writes of 8 units, one at a time, lay the cold superblock out in LPN
// order, program k on die k mod Dies. The cold program of a random word line
// on die A fails on one plane and is held at its end. Hot writes then fill
// word line 0 of every die: the hot program of die C fails on one plane and
// is held too, and the hot program of die A queues behind the first fail.
// Cold writes go on up to die A's next word line, which queues behind that
// hot program. After the first fail is released, the hot program takes die
// A and is held there, so the cold program that the first takeover has to
// wait for cannot reach the die. Then the second fail is released, and more
// hot writes bring the hot stream back to die C.
//
// The rule checked: a write unit whose handle was taken on buf_whandle after
// a program fail's completion was placed after it, so it must never be
// programmed on a plane that failed there, in that die and superblock. Units
// placed after the fail from handles taken before it cannot be told apart
// at the ports and are not checked.
localparam longint Err2TakeHotBase = 3000;
localparam int Err2TakeHotSpan = 192;
localparam longint Err2TakeHoldLimit = 100_000;
localparam int Err2TakeSettle = 2000;
localparam int Err2TakeGap = 100;

// Cycle of each write handle's handshake on buf_whandle, by its token. The
// ports are sampled at the falling edge, and the cycle is the one in which
// the NAND model would log a handshake at the next rising edge.
longint err2_handle_taken[longint];
bit err2_late_seen[int];

task automatic err2_watch_handles();
  err2_handle_taken.delete();
  fork
    forever begin
      @(negedge clk);
      if (whandle_valid && whandle_ready)
        err2_handle_taken[aqf_tb_pkg::buffers.token_of(int'(whandle))] = cycle;
    end
  join_none
endtask

// Hot writes of 1 to 4 units on their own range
task automatic err2_hot_writes(int units, ref longint written);
  while (units > 0) begin
    int length = $urandom_range(1, 4);
    if (length > units) length = units;
    err_send(aqf_pkg::HostWrite,
             Err2TakeHotBase + longint'($urandom_range(0, Err2TakeHotSpan - length)), length);
    units -= length;
    written += length;
  end
endtask

// Write units programmed on a failed plane of a die and superblock although
// their handles were taken after that program fail's completion. Each
// program is looked at once, so the check can run again later.
function automatic int err2_late_units();
  int late = 0;
  foreach (aqf_tb_pkg::flash.log[f]) begin
    err_op_t fail = aqf_tb_pkg::flash.log[f];
    if (fail.op != aqf_pkg::FlashProgram || fail.status != aqf_pkg::FlashProgramFail ||
        fail.complete_cycle == 0)
      continue;
    for (int i = f + 1; i < aqf_tb_pkg::flash.log.size(); i++) begin
      err_op_t op = aqf_tb_pkg::flash.log[i];
      if (op.op != aqf_pkg::FlashProgram || op.die != fail.die || op.block != fail.block ||
          op.issue_cycle < fail.complete_cycle || err2_late_seen.exists(i))
        continue;
      foreach (op.beats[b]) begin
        int page_offset;
        int plane;
        int unit;
        longint taken;
        aqf_tb_pkg::program_unit_place(op.planes, b, page_offset, plane, unit);
        if (!fail.fail_planes[plane] || !err2_handle_taken.exists(op.tokens[b])) continue;
        taken = err2_handle_taken[op.tokens[b]];
        if (taken <= fail.complete_cycle) continue;
        late++;
        if (late <= 10)
          error($sformatf("unit placed after the fail completion at cycle %0d lands on the failed block: LPN 0x%0h, handle taken at cycle %0d, programmed at cycle %0d on die %0d superblock %0d plane %0d page %0d",
                          fail.complete_cycle, op.beats[b].lpn, taken, op.issue_cycle, op.die,
                          op.block, plane, op.page + page_offset));
      end
    end
  end
  for (int i = 0; i < aqf_tb_pkg::flash.log.size(); i++) err2_late_seen[i] = 1'b1;
  if (late > 10)
    error($sformatf("unit placed after the fail completion lands on the failed block: %0d units in all",
                    late));
  return late;
endfunction

// First program on a die and superblock issued after a cycle that carries a
// unit whose handle was taken after that cycle
function automatic err_op_t err2_program_taken_after(int die, int block, longint after);
  foreach (aqf_tb_pkg::flash.log[i]) begin
    err_op_t op = aqf_tb_pkg::flash.log[i];
    if (op.op != aqf_pkg::FlashProgram || op.die != die || op.block != block ||
        op.issue_cycle <= after)
      continue;
    foreach (op.tokens[b])
      if (err2_handle_taken.exists(op.tokens[b]) && err2_handle_taken[op.tokens[b]] > after)
        return op;
  end
  return null;
endfunction

task automatic test_err_fail_during_takeover();
  err_op_t first;
  err_op_t second;
  err_op_t blocker = null;
  err_op_t next_first;
  err_op_t back;
  aqf_pkg::plane_mask_t first_planes;
  aqf_pkg::plane_mask_t second_planes;
  longint next_write = 0;
  longint written = 0;
  longint first_lpn;
  longint cold_last;
  longint low;
  longint high;
  longint start;
  int first_die = $urandom_range(0, aqf_pkg::Dies - 1);
  int second_die = (first_die + $urandom_range(1, aqf_pkg::Dies - 1)) % aqf_pkg::Dies;
  int wordline = $urandom_range(0, aqf_pkg::Wordlines - 2);
  int program_index = wordline * aqf_pkg::Dies + first_die;
  int scanned;
  int late;
  bit next_placed;
  bit pending_at_second;
  bit no_stop = 1'b0;

  first_planes = aqf_pkg::plane_mask_t'(1) << $urandom_range(0, aqf_pkg::Planes - 1);
  second_planes = aqf_pkg::plane_mask_t'(1) << $urandom_range(0, aqf_pkg::Planes - 1);
  first_lpn = longint'(program_index * aqf_pkg::UnitsPerProgram);
  cold_last = longint'((program_index + aqf_pkg::Dies + 1) * aqf_pkg::UnitsPerProgram - 1);
  $display("fail_during_takeover: first fail on die %0d word line %0d planes %b (cold), second on die %0d planes %b (hot)",
           first_die, wordline, first_planes, second_die, second_planes);

  err_start();
  rec_writes = new();
  add_observer(rec_writes);
  err2_watch_handles();

  // The first fail, held
  fork
    rec_arm_held_fail(first_die, wordline * aqf_pkg::PagesPerWordline, first_planes, first_lpn,
                      first_lpn + aqf_pkg::UnitsPerProgram, first);
    rec_write_serial(next_write, first_lpn + aqf_pkg::UnitsPerProgram - 1, no_stop);
  join
  written = next_write;
  rec_lpn_bounds(first, low, high);
  if (low != first_lpn || high != first_lpn + aqf_pkg::UnitsPerProgram - 1)
    error($sformatf("the first failing program holds LPNs %0d to %0d, expected %0d to %0d", low,
                    high, first_lpn, first_lpn + aqf_pkg::UnitsPerProgram - 1));

  // Word line 0 of the hot stream on every die, the second fail held
  fork
    rec_arm_held_fail(second_die, -1, second_planes, Err2TakeHotBase,
                      Err2TakeHotBase + Err2TakeHotSpan, second);
    begin
      err2_hot_writes(aqf_pkg::Dies * aqf_pkg::UnitsPerProgram, written);
      err_wait_mine();
    end
  join

  // Die A's next cold word line, queued behind the hot program there
  rec_write_serial(next_write, cold_last, no_stop);
  written += next_write - first_lpn - aqf_pkg::UnitsPerProgram;
  wait_cycles(RecQueueMargin);
  next_placed = rec_writes.of(cold_last) >= 0;

  // The first fail, and whatever takes die A next is held at its end
  scanned = aqf_tb_pkg::flash.log.size();
  first.hold_end = 1'b0;
  start = cycle;
  while (blocker == null && cycle - start < Err2TakeHoldLimit) begin
    @(posedge clk);
    while (scanned < aqf_tb_pkg::flash.log.size() && blocker == null) begin
      err_op_t op = aqf_tb_pkg::flash.log[scanned];
      scanned++;
      if (op.die == first_die && op != first && !op.finished) begin
        op.hold_end = 1'b1;
        blocker = op;
      end
    end
  end
  err_wait_complete(first);
  if (blocker == null) error(
      $sformatf("case not reached: no operation reached die %0d within %0d cycles of the first fail",
                first_die, Err2TakeHoldLimit));
  else
    $display("fail_during_takeover: first fail completed at cycle %0d, die %0d then held by the %s of superblock %0d page %0d issued at %0d",
             first.complete_cycle, first_die, blocker.op.name(), blocker.block, blocker.page,
             blocker.issue_cycle);

  // The second fail while the first block's next program waits
  wait_cycles(Err2TakeSettle);
  second.hold_end = 1'b0;
  err_wait_complete(second);
  next_first = rec_program_after(first_die, first.block, first.page + aqf_pkg::PagesPerWordline,
                                 first.issue_cycle);
  pending_at_second = next_first == null || next_first.issue_cycle > second.complete_cycle;
  $display("fail_during_takeover: second fail on die %0d superblock %0d page %0d completed at cycle %0d, first block's next word line placed before the first fail %0d and not yet issued %0d",
           second.die, second.block, second.page, second.complete_cycle, next_placed,
           pending_at_second);
  if (first.status != aqf_pkg::FlashProgramFail || second.status != aqf_pkg::FlashProgramFail)
    error($sformatf("held programs ended %s and %s", first.status.name(), second.status.name()));

  // Hot writes until the hot stream has come back to die C. They start
  // Err2TakeGap cycles after the fail, so that the check does not depend on
  // the few cycles the block takes to act on a fail completion.
  wait_cycles(Err2TakeGap);
  err2_hot_writes(aqf_pkg::Dies * aqf_pkg::UnitsPerProgram, written);
  start = cycle;
  back = null;
  while (back == null && cycle - start < Err2TakeHoldLimit) begin
    wait_cycles(100);
    back = err2_program_taken_after(second_die, second.block, second.complete_cycle);
  end
  if (back != null) wait_cycles(Err2TakeSettle);
  next_first = rec_program_after(first_die, first.block, first.page + aqf_pkg::PagesPerWordline,
                                 first.issue_cycle);
  $display("fail_during_takeover: die %0d held until cycle %0d, the first block's next word line issued %0d",
           first_die, cycle, next_first != null);
  late = err2_late_units();
  if (blocker != null) blocker.hold_end = 1'b0;

  // The case needs the first takeover still waiting at the second fail
  if (!next_placed)
    error($sformatf("case not reached: the next cold word line of die %0d was not placed before the first fail",
                    first_die));
  if (!pending_at_second)
    error($sformatf("case not reached: the next word line of the first failed block reached die %0d before the second fail",
                    first_die));

  // Everything completes, both blocks retire, the data reads back
  err_wait_mine();
  err_send(aqf_pkg::HostFlush, 0, 1);
  err_wait_mine();
  err_wait_retired(first.block, err2_block_bits(first_die, first_planes), 400);
  err_wait_retired(second.block, err2_block_bits(second_die, second_planes), 400);
  rec_read_range(0, int'(cold_last) + 1);
  rec_read_range(Err2TakeHotBase, Err2TakeHotSpan);
  late += err2_late_units();

  // A block may hold the hot stream until the first takeover ends, but the
  // check is empty unless the stream came back to die C at some point
  if (back == null) back = err2_program_taken_after(second_die, second.block, second.complete_cycle);
  next_first = rec_program_after(first_die, first.block, first.page + aqf_pkg::PagesPerWordline,
                                 first.issue_cycle);
  if (back == null)
    error($sformatf("case not reached: the hot stream never placed units on die %0d again after the second fail",
                    second_die));
  else if (next_first == null || back.issue_cycle < next_first.issue_cycle)
    $display("fail_during_takeover: hot stream back on die %0d at cycle %0d, before the first block's next word line was issued",
             second_die, back.issue_cycle);
  else
    $display("fail_during_takeover: hot stream back on die %0d at cycle %0d, after the first block's next word line was issued",
             second_die, back.issue_cycle);
  $display("fail_during_takeover: %0d write handles taken for %0d write units, %0d units programmed on a failed block after its fail",
           err2_handle_taken.num(), written, late);
  if (err2_handle_taken.num() != written)
    error($sformatf("%0d write handle takes seen for %0d write units", err2_handle_taken.num(),
                    written));
  err_read_log();
  if (err_count_kind(aqf_pkg::ErrProgramFail) != 2)
    error($sformatf("%0d program fail records for 2 fails", err_count_kind(aqf_pkg::ErrProgramFail)));
  err_finish(Err2TakeHotBase + Err2TakeHotSpan);
  rec_check_pools();
endtask
