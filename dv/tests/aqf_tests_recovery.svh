// Program-fail recovery, durability, owned handles and pacing without a victim

localparam logic [11:0] RecRegGcStatus = 12'h0A0;
localparam logic [11:0] RecRegCreditLo = 12'h0AC;
localparam logic [11:0] RecRegCreditHi = 12'h0B4;
localparam int RecSpan = 6000;
localparam longint RecGapLimit = 200000;

// Signed credit balance
task automatic rec_read_credit(output longint balance);
  logic [31:0] low;
  logic [31:0] high;
  // LO captures the high half that HI then returns
  apb_read_value(RecRegCreditLo, low);
  apb_read_value(RecRegCreditHi, high);
  balance = longint'({high, low});
endtask

// Both handle pools balance, and no write handle is left after a quiesce
function automatic void rec_check_pools();
  int left = buffer.check_all_released();
  if (left != 0) error($sformatf("%0d write handles not released after the quiesce", left));
endfunction

// Polls the map until no LPN of the list points into the block
task automatic rec_wait_moved(int die, int plane, int superblock, longint unsigned lpns[$],
                              longint limit, output int left);
  longint start = cycle;
  do begin
    left = 0;
    foreach (lpns[i]) begin
      aqf_pkg::map_entry_t entry;
      aqf_pkg::pua_t pua;
      if (ref_model.lpn_state(lpns[i]).kind != err_model_t::UnitData) continue;
      err_map_read(lpns[i], entry);
      if (!aqf_pkg::entry_is_pua(entry)) continue;
      pua = aqf_pkg::entry_to_pua(entry);
      if (int'(pua.superblock) == superblock && int'(pua.die) == die && int'(pua.plane) == plane)
        left++;
    end
    if (left != 0) wait_cycles(2000);
  end while (left != 0 && cycle - start < limit);
endtask

// Reads every LPN of the range, so the model checks each unit's sequence number
task automatic rec_read_range(longint first, int count);
  for (longint lpn = first; lpn < first + count; lpn += 32)
    err_send(aqf_pkg::HostRead, lpn, (first + count - lpn < 32) ? first + count - lpn : 32);
  err_wait_mine();
endtask

// Write completions by LPN, the cycle of the last one
class rec_write_watch extends aqf_tb_pkg::aqf_observer;
  longint done_cycle[longint unsigned];
  aqf_pkg::host_cmd_t writes[int];

  virtual function void on_accept(aqf_pkg::host_cmd_t cmd, longint cycle);
    if (cmd.op == aqf_pkg::HostWrite) writes[int'(cmd.tag)] = cmd;
    else writes.delete(int'(cmd.tag));
  endfunction

  virtual function void on_complete(aqf_pkg::host_cpl_t cpl, longint cycle);
    aqf_pkg::host_cmd_t cmd;
    if (!writes.exists(int'(cpl.tag))) return;
    cmd = writes[int'(cpl.tag)];
    writes.delete(int'(cpl.tag));
    if (cpl.status != aqf_pkg::CplOk) return;
    for (int i = 0; i < int'(cmd.length); i++) done_cycle[longint'(cmd.lpn) + i] = cycle;
  endfunction

  function longint of(longint unsigned lpn);
    return done_cycle.exists(lpn) ? done_cycle[lpn] : -1;
  endfunction
endclass

rec_write_watch rec_writes;

// Reads, trims and short writes on their own range, never a flush, so the
// cold stream's programs are filled by the test's own writes only. With
// in_flight above zero, no command is sent while that many commands of any
// source are outstanding.
bit rec_side_stop;
bit rec_side_pause;
bit rec_side_writes;
int rec_side_done;

task automatic rec_side_start(longint base, int span, int gap, int write_percent,
                              int in_flight = 0);
  rec_side_stop = 1'b0;
  rec_side_pause = 1'b0;
  rec_side_writes = 1'b1;
  rec_side_done = 0;
  fork
    while (!rec_side_stop) begin
      int length = $urandom_range(1, 4);
      int pick = $urandom_range(0, 99);
      longint lpn = base + $urandom_range(0, span - length);
      aqf_pkg::host_op_e op = aqf_pkg::HostRead;
      if (pick < write_percent && rec_side_writes) op = aqf_pkg::HostWrite;
      else if (pick < write_percent + 15) op = aqf_pkg::HostTrim;
      if (rec_side_pause || (in_flight > 0 && host.outstanding() >= in_flight)) begin
        @(posedge clk);
        continue;
      end
      send_op(op, lpn, length);
      rec_side_done++;
      wait_cycles($urandom_range(1, gap));
    end
  join_none
endtask

task automatic rec_side_end();
  rec_side_stop = 1'b1;
  wait_cycles(1);
  $display("side traffic: %0d commands", rec_side_done);
endtask

// Arms a fail on the first program of that die and page that holds a data
// unit of LPNs first to last - 1, and keeps the program from ending until
// the test clears hold_end. A negative page takes any word line but the
// last, because a fail there can come after the die's summary program.
err_op_t rec_armed;

task automatic rec_arm_held_fail(int die, int page, aqf_pkg::plane_mask_t planes, longint first,
                                 longint last, output err_op_t hit);
  int scanned = aqf_tb_pkg::flash.log.size();
  rec_armed = null;
  while (rec_armed == null) begin
    @(posedge clk);
    while (scanned < aqf_tb_pkg::flash.log.size() && rec_armed == null) begin
      err_op_t op = aqf_tb_pkg::flash.log[scanned];
      bit ours = 1'b0;
      scanned++;
      if (op.op != aqf_pkg::FlashProgram || op.die != die || op.finished ||
          (op.planes & planes) == '0 || op.page == aqf_pkg::SummaryPage ||
          (page >= 0 && op.page != page) ||
          (page < 0 && op.page >= (aqf_pkg::Wordlines - 1) * aqf_pkg::PagesPerWordline))
        continue;
      foreach (op.beats[b])
        if (longint'(op.beats[b].lpn) >= first && longint'(op.beats[b].lpn) < last) ours = 1'b1;
      if (!ours) continue;
      op.hold_end = 1'b1;
      aqf_tb_pkg::flash.inject_program_fail(die, op.block, op.page, planes & op.planes);
      rec_armed = op;
    end
  end
  hit = rec_armed;
  $display("held program fail armed on die %0d superblock %0d page %0d planes %b at cycle %0d",
           die, hit.block, hit.page, planes & hit.planes, cycle);
endtask

// Lowest and highest data LPN of a program
function automatic void rec_lpn_bounds(err_op_t op, output longint low, output longint high);
  low = -1;
  high = -1;
  foreach (op.beats[b]) begin
    longint lpn = longint'(op.beats[b].lpn);
    if (op.beats[b].lpn == aqf_pkg::PadLpn) continue;
    if (low < 0 || lpn < low) low = lpn;
    if (lpn > high) high = lpn;
  end
endfunction

// The LPN's write with this sequence number has completed
function automatic bit rec_placed(longint unsigned lpn, longint unsigned seq);
  return ref_model.lpn_state(lpn).kind == err_model_t::UnitData &&
         ref_model.lpn_state(lpn).seq == seq && !err_predict.update_in_flight(lpn);
endfunction

// First program of that die, block and page issued after a cycle
function automatic err_op_t rec_program_after(int die, int block, int page, longint after);
  foreach (aqf_tb_pkg::flash.log[i]) begin
    err_op_t op = aqf_tb_pkg::flash.log[i];
    if (op.op == aqf_pkg::FlashProgram && op.die == die && op.block == block &&
        op.page == page && op.issue_cycle > after)
      return op;
  end
  return null;
endfunction

// Data beats of a program whose write completed before a cycle, and after
function automatic void rec_beats_placed(err_op_t op, longint cutoff, output int early,
                                         output int late, output int pads);
  early = 0;
  late = 0;
  pads = 0;
  foreach (op.beats[b]) begin
    longint done;
    if (op.beats[b].lpn == aqf_pkg::PadLpn) begin
      pads++;
      continue;
    end
    done = rec_writes.of(longint'(op.beats[b].lpn));
    if (done >= 0 && done < cutoff) early++;
    else late++;
  end
endfunction

// Programs on the failed planes of a die after a fail, other than one page
function automatic void rec_check_failed_block_idle(int die, int block, aqf_pkg::plane_mask_t planes,
                                           longint after, int allowed_page);
  foreach (aqf_tb_pkg::flash.log[i]) begin
    err_op_t op = aqf_tb_pkg::flash.log[i];
    if (op.op == aqf_pkg::FlashProgram && op.die == die && op.block == block &&
        op.issue_cycle > after && (op.planes & planes) != '0 && op.page != allowed_page)
      error($sformatf("program of page %0d planes %b on die %0d superblock %0d at cycle %0d, after the fail of planes %b at %0d",
                      op.page, op.planes, die, block, op.issue_cycle, planes, after));
  end
endfunction

// Newest programmed copy of an LPN on NAND
typedef struct {
  longint unsigned seq;
  longint unsigned token;
  aqf_pkg::pua_t   pua;
} rec_copy_t;

// Rebuild as firmware does it from the spares: the copy of each LPN with the
// largest sequence number, the largest number on NAND, and every superblock
// that holds a programmed unit
function automatic void rec_rebuild_scan(ref rec_copy_t best[longint unsigned],
                                         output longint unsigned largest,
                                         ref bit used[int]);
  best.delete();
  used.delete();
  largest = 0;
  foreach (aqf_tb_pkg::flash.units[key]) begin
    aqf_pkg::pua_t pua = aqf_pkg::pua_t'(key);
    longint unsigned lpn = longint'(aqf_tb_pkg::flash.units[key].lpn);
    longint unsigned seq = longint'(aqf_tb_pkg::flash.units[key].seq);
    if (!aqf_tb_pkg::flash.units[key].programmed) continue;
    used[int'(pua.superblock)] = 1'b1;
    if (pua.page == aqf_pkg::SummaryPage || lpn >= longint'(aqf_pkg::LogicalUnits)) continue;
    if (seq > largest) largest = seq;
    if (!best.exists(lpn) || seq > best[lpn].seq) begin
      best[lpn].seq = seq;
      best[lpn].token = longint'(aqf_tb_pkg::flash.units[key].token);
      best[lpn].pua = pua;
    end
  end
endfunction

// Host writes hold every write handle while pacing holds them back, with GC
// collecting. GC must still get owned handles and the run must finish.
task automatic test_rec_paced_owned();
  int unsigned free_count;
  int unsigned min_free = aqf_pkg::Superblocks;
  int starved_samples = 0;
  int starved_paced = 0;
  int samples = 0;
  bit done = 0;

  gc_start_test("small");
  fill_range(RecSpan, 8);
  host.wait_done();
  writes_until_gc(RecSpan, 40000);
  fork
    begin
      for (int i = 0; i < 3000; i++)
        send_op(aqf_pkg::HostWrite, $urandom_range(0, RecSpan - 8), $urandom_range(1, 8));
      host.wait_done();
      done = 1;
    end
    while (!done) begin
      int unsigned gc_status;
      longint balance;
      bit starved;
      wait_cycles(500);
      starved = aqf_tb_pkg::buffers.available() == 0;
      reg_read(aqf_tb_pkg::RegFreeCount, free_count);
      reg_read(RecRegGcStatus, gc_status);
      rec_read_credit(balance);
      samples++;
      if (free_count < min_free) min_free = free_count;
      if (free_count == 0) error("free count reached 0");
      if (starved && gc_status[0]) starved_samples++;
      if (starved && gc_status[0] && balance < 0) starved_paced++;
    end
  join
  $display("paced_owned: %0d samples, %0d with every write handle held and GC collecting, %0d of them paced, lowest free count %0d",
           samples, starved_samples, starved_paced, min_free);
  if (starved_paced == 0)
    error("write handles were never all held while GC collected with a negative balance");
  gc_finish(RecSpan);
  rec_check_pools();
endtask

// A second program fail on a block whose first fail is being handled. Every
// later page of both blocks of that die in the superblock fails, so whatever
// program of this stream reaches the die next fails too and must join the
// handling. Then GC collects the superblock through to its erase.
task automatic test_rec_second_fail();
  err_op_t hit;
  err_op_t erases[$];
  longint unsigned keep[$];
  longint next_lpn = 2000;
  int fail_die = 3;
  int superblock;
  int second;
  int unsigned refused;
  aqf_pkg::block_mask_t retired;
  aqf_pkg::block_mask_t die_bits;

  err_start();
  err_traffic_start(4000, 600, 60);
  fork
    begin
      err_arm_program_fail(fail_die, 3, 2'b01, hit);
      for (int page = 6; page < aqf_pkg::PagesPerBlock; page += 3)
        aqf_tb_pkg::flash.inject_program_fail(fail_die, hit.block, page, 2'b11);
      aqf_tb_pkg::flash.inject_program_fail(fail_die, hit.block, aqf_pkg::SummaryPage, 2'b11);
    end
    err_write_range(0, 1600, 8);
  join
  superblock = hit.block;
  err_wait_complete(hit);
  if (hit.status != aqf_pkg::FlashProgramFail)
    error($sformatf("armed program ended %s", hit.status.name()));

  // The second fail, and whether the first block had been retired by then
  second = 0;
  for (int n = 0; n < 200 && second == 0; n++) begin
    wait_cycles(1000);
    foreach (aqf_tb_pkg::flash.log[i]) begin
      err_op_t op = aqf_tb_pkg::flash.log[i];
      if (op.op == aqf_pkg::FlashProgram && op.die == fail_die && op.block == superblock &&
          op != hit && op.finished && op.status == aqf_pkg::FlashProgramFail && second == 0) begin
        second = 1;
        err_retired(superblock, retired);
        $display("second fail: page %0d planes %b at cycle %0d, first block retired %0d", op.page,
                 op.fail_planes, op.complete_cycle,
                 retired[fail_die * aqf_pkg::Planes]);
      end
    end
  end
  if (second == 0) error("no second program fail reached the die of the first fail");

  // The first block ends retired, and the data reads back
  die_bits = aqf_pkg::block_mask_t'(2'b01) << (fail_die * aqf_pkg::Planes);
  err_wait_retired(superblock, die_bits, 400);
  err_wait_mine();
  err_send(aqf_pkg::HostFlush, 0, 1);
  err_wait_mine();
  rec_read_range(0, 1600);

  err_close(superblock, next_lpn);
  err_collect(superblock, keep, 80, hit.complete_cycle, erases);
  foreach (erases[i])
    if (erases[i].die == fail_die && erases[i].planes[0])
      error($sformatf("erase of superblock %0d on die %0d includes a retired plane", superblock,
                      fail_die));
  err_reg_read(aqf_tb_pkg::RegEraseRefused, refused);
  if (refused != 0) error($sformatf("ERASE_REFUSED is %0d after the collection", refused));
  rec_read_range(0, 1600);
  err_traffic_end();
  err_finish(4600);
  rec_check_pools();
endtask

// A program fail on the last word line of a die, after that die's summary
// program was placed. The live units of the passed word lines of the failed
// block are scrubbed out of it, then GC collects the superblock to its erase.
task automatic test_rec_fail_after_summary();
  err_op_t hit;
  err_op_t erases[$];
  longint unsigned keep[$];
  longint unsigned on_block[$];
  longint next_lpn = 2000;
  int fail_die = 1;
  int fail_plane = 0;
  int last_page = (aqf_pkg::Wordlines - 1) * 3;
  int superblock;
  int left;
  int summary_planes = -1;
  int unsigned refused;

  err_start();
  err_traffic_start(4000, 600, 60);
  fork
    err_arm_program_fail(fail_die, last_page, 2'b01, hit);
    err_write_range(0, 1800, 8);
  join
  superblock = hit.block;
  err_wait_complete(hit);
  if (hit.status != aqf_pkg::FlashProgramFail)
    error($sformatf("armed program ended %s", hit.status.name()));
  err_live_on_block(fail_die, fail_plane, superblock, on_block);
  $display("fail_after_summary: %0d live units on the passed word lines of the failed block",
           on_block.size());
  if (on_block.size() == 0) error("no live unit to scrub on the failed block");

  err_wait_retired(superblock, aqf_pkg::block_mask_t'(1) << (fail_die * aqf_pkg::Planes +
                                                             fail_plane), 400);
  foreach (aqf_tb_pkg::flash.log[i]) begin
    err_op_t op = aqf_tb_pkg::flash.log[i];
    if (op.op == aqf_pkg::FlashProgram && op.die == fail_die && op.block == superblock &&
        op.page == aqf_pkg::SummaryPage)
      summary_planes = int'(op.planes);
  end
  $display("fail_after_summary: summary program of the die issued on planes %b",
           summary_planes);

  // Every live unit of the failed block is moved out before its erase
  rec_wait_moved(fail_die, fail_plane, superblock, on_block, 400_000, left);
  if (left != 0) error($sformatf("%0d live units still map into the failed block", left));
  err_wait_mine();
  err_send(aqf_pkg::HostFlush, 0, 1);
  err_wait_mine();
  err_read_each(on_block);
  err_wait_mine();

  err_close(superblock, next_lpn);
  err_collect(superblock, keep, 80, hit.complete_cycle, erases);
  err_reg_read(aqf_tb_pkg::RegEraseRefused, refused);
  if (refused != 0) error($sformatf("ERASE_REFUSED is %0d after the collection", refused));
  rec_read_range(0, 1800);
  err_traffic_end();
  err_finish(4600);
  rec_check_pools();
endtask

// A program fail at word line w while the same stream's program at w+1 is
// queued on that die. Writes of 8 units go to the cold stream, which fills
// its programs die by die. They are sent one at a time, each after the last
// has completed, because the units of writes in flight together are
// interleaved in the programs. The die's next program then holds the LPNs
// one program per die after the failing one's. The failing program is held
// at its end until the writes of those LPNs have completed and the full
// program has had time to reach the die scheduler, and only then fails.
localparam longint RecHoldLimit = 200000;
localparam int RecQueueMargin = 300;

// Cold writes of 8 units from next, one at a time, until stop is set or the
// write of last has completed
task automatic rec_write_serial(ref longint next, input longint last, ref bit stop);
  while (!stop && next <= last) begin
    err_send(aqf_pkg::HostWrite, next, 8);
    err_wait_mine();
    next += 8;
  end
endtask

task automatic test_rec_fail_queued();
  err_op_t hit;
  err_op_t next_program;
  err_op_t erases[$];
  longint unsigned keep[$];
  longint next_lpn = 2000;
  longint next_write = 0;
  longint next_first;
  longint next_last;
  longint hold_start;
  longint low;
  longint high;
  int fail_die = 2;
  int superblock;
  int into_failed = 0;
  int early;
  int late;
  int pads;
  bit next_placed;
  bit armed = 1'b0;
  bit no_stop = 1'b0;
  int unsigned refused;
  int span = 1800;

  err_start();
  rec_writes = new();
  add_observer(rec_writes);
  err_write_range(4000, 600, 4);
  err_wait_mine();
  wait_cycles(4000);
  rec_side_start(4000, 600, 60, 0);
  err_free_watch_start(2000);
  fork
    begin
      rec_arm_held_fail(fail_die, 3, 2'b01, 0, span, hit);
      armed = 1'b1;
    end
    rec_write_serial(next_write, span - 1, armed);
  join
  superblock = hit.block;
  rec_lpn_bounds(hit, low, high);
  next_first = high + 1 + (aqf_pkg::Dies - 1) * aqf_pkg::UnitsPerProgram;
  next_last = next_first + aqf_pkg::UnitsPerProgram - 1;
  $display("fail_queued: failing program holds LPNs %0d to %0d, LPNs up to %0d written when it was armed",
           low, high, next_write - 1);
  if (high - low != aqf_pkg::UnitsPerProgram - 1)
    error($sformatf("the failing program holds LPNs %0d to %0d, not one full program", low,
                    high));

  // Hold the fail until the next program of the die is full
  hold_start = cycle;
  rec_write_serial(next_write, next_last, no_stop);
  wait_cycles(RecQueueMargin);
  $display("fail_queued: failing program held for %0d cycles", cycle - hold_start);
  hit.hold_end = 1'b0;
  err_wait_complete(hit);
  next_placed = rec_writes.of(next_last) >= 0 && rec_writes.of(next_last) < hit.complete_cycle;
  if (hit.status != aqf_pkg::FlashProgramFail)
    error($sformatf("armed program ended %s", hit.status.name()));
  $display("fail_queued: next program on the die (LPNs %0d to %0d) full by the fail: %0d",
           next_first, next_last, next_placed);
  if (!next_placed) error("the next word line of the die was not placed while the failing program ran");
  err_write_range(next_write, span - int'(next_write), 8);

  // Programs on the failed block after the fail
  err_wait_retired(superblock, aqf_pkg::block_mask_t'(1) << (fail_die * aqf_pkg::Planes), 400);
  foreach (aqf_tb_pkg::flash.log[i]) begin
    err_op_t op = aqf_tb_pkg::flash.log[i];
    if (op.op == aqf_pkg::FlashProgram && op.die == fail_die && op.block == superblock &&
        op.planes[0] && op.issue_cycle > hit.complete_cycle)
      into_failed++;
  end
  $display("fail_queued: %0d programs issued to the failed block after the fail", into_failed);
  // The die's next program reached the die with the LPNs expected
  next_program = rec_program_after(fail_die, superblock, hit.page + 3, hit.issue_cycle);
  if (next_program == null) begin
    error($sformatf("no program of page %0d reached die %0d", hit.page + 3, fail_die));
  end else begin
    rec_beats_placed(next_program, hit.complete_cycle, early, late, pads);
    rec_lpn_bounds(next_program, low, high);
    $display("fail_queued: program of page %0d issued at cycle %0d with LPNs %0d to %0d, %0d units placed before the fail, %0d after and %0d pads",
             hit.page + 3, next_program.issue_cycle, low, high, early, late, pads);
    if (late != 0 || pads != 0 || low != next_first || high != next_last)
      error("the program of the die's next word line does not hold the LPNs placed before the fail");
  end

  err_wait_mine();
  err_send(aqf_pkg::HostFlush, 0, 1);
  err_wait_mine();
  rec_read_range(0, span);
  err_close(superblock, next_lpn);
  err_collect(superblock, keep, 80, hit.complete_cycle, erases);
  err_reg_read(aqf_tb_pkg::RegEraseRefused, refused);
  if (refused != 0) error($sformatf("ERASE_REFUSED is %0d after the collection", refused));
  rec_read_range(0, span);
  rec_side_end();
  err_free_watch_end();
  err_finish(4600);
  rec_check_pools();
endtask

// A flush accepted while a host program that holds completed writes is
// failing. The block is reset as soon as the flush completes, and a rebuild
// from the spares on NAND must find every flushed LPN with its latest
// sequence number. The writes fit in two programs per die, so all of them
// are placed and complete while the failing program runs.
task automatic test_rec_reissue_durable();
  err_op_t hit;
  aqf_pkg::flash_unit_t failed[$];
  rec_copy_t best[longint unsigned];
  longint unsigned largest;
  bit used[int];
  err_model_t::lpn_state_t expected[];
  int span = 180;
  int tag;
  int missing = 0;
  int stale = 0;
  int reissued_passed = 0;
  longint flush_done;

  err_start();
  fork
    err_arm_program_fail(0, 0, 2'b10, hit);
    err_write_range(0, span, 8);
  join
  host.wait_done();
  if (hit.finished) error("the failing program ended before the flush was sent");
  send_cmd(aqf_pkg::HostFlush, 0, 1, tag);
  expected = new[span];
  foreach (expected[lpn]) expected[lpn] = ref_model.lpn_state(longint'(lpn));
  wait_tag(tag);
  flush_done = cycle;

  // Re-issued copies of the failed units programmed by the flush completion
  err_units_on_planes(hit, 2'b10, failed);
  foreach (failed[k]) begin
    bit passed = 1'b0;
    foreach (aqf_tb_pkg::flash.log[i]) begin
      err_op_t op = aqf_tb_pkg::flash.log[i];
      if (op.op != aqf_pkg::FlashProgram || op == hit || op.issue_cycle < hit.issue_cycle ||
          !op.finished || op.status != aqf_pkg::FlashPass || op.complete_cycle > flush_done)
        continue;
      foreach (op.beats[b])
        if (op.beats[b].lpn == failed[k].lpn && op.beats[b].seq == failed[k].seq) passed = 1'b1;
    end
    if (passed) reissued_passed++;
  end
  $display("reissue_durable: fail %s at cycle %0d, flush done at %0d, %0d of %0d failed units re-programmed by then",
           hit.status.name(), hit.complete_cycle, flush_done, reissued_passed, failed.size());
  if (hit.status != aqf_pkg::FlashProgramFail) error("the armed program did not fail");
  if (failed.size() == 0) error("the failed program held no data unit on the failed plane");

  // Power loss: the NAND operations in flight finish, the block is reset
  reset_dut(8);
  reg_poll(aqf_tb_pkg::RegStatus, aqf_tb_pkg::StatusReady, 1'b1);

  // Rebuild: the newest programmed copy of every LPN
  rec_rebuild_scan(best, largest, used);
  foreach (expected[lpn]) begin
    if (expected[lpn].kind != err_model_t::UnitData) continue;
    if (!best.exists(lpn)) begin
      missing++;
      if (missing <= 10) error($sformatf("flushed LPN 0x%0h seq %0d has no copy on NAND", lpn,
                                         expected[lpn].seq));
    end else if (best[lpn].seq != expected[lpn].seq || best[lpn].token != expected[lpn].token) begin
      stale++;
      if (stale <= 10)
        error($sformatf("flushed LPN 0x%0h rebuilds to seq %0d, expected seq %0d", lpn,
                        best[lpn].seq, expected[lpn].seq));
    end
  end
  $display("reissue_durable: rebuild of %0d LPNs, %0d missing, %0d stale", span, missing, stale);
  ref_finish();
endtask

// GC runs without a victim: the watermarks keep GC on, and at times no
// superblock is closed. Host writes must keep completing, first right after
// the format and then after victims have been collected.
task automatic test_rec_no_victim();
  int unsigned gc_status;
  int unsigned free_count;
  int idle_samples = 0;
  int negative_idle = 0;
  int collecting_samples = 0;
  longint last_complete;
  longint longest_gap = 0;
  int span = 200;
  bit done = 0;

  gc_start_test("small");
  apb.apb_write(aqf_tb_pkg::RegGcStop, aqf_pkg::Superblocks);
  apb.apb_write(aqf_tb_pkg::RegGcStart, aqf_pkg::Superblocks);

  // Overwrites of a small range. Until the first superblock closes GC has
  // nothing to take, and later the closed superblocks are mostly invalid and
  // are collected at once, so most of the time GC has no victim.
  last_complete = cycle;
  fork
    begin
      for (int i = 0; i < 4000; i++) send_op(aqf_pkg::HostWrite, $urandom_range(0, span - 1), 1);
      host.wait_done();
      done = 1;
    end
    while (!done) begin
      longint balance;
      wait_cycles(500);
      reg_read(RecRegGcStatus, gc_status);
      reg_read(aqf_tb_pkg::RegFreeCount, free_count);
      rec_read_credit(balance);
      if (ref_obs.last_complete_cycle > last_complete) last_complete = ref_obs.last_complete_cycle;
      if (host.outstanding() != 0 && cycle - last_complete > longest_gap)
        longest_gap = cycle - last_complete;
      if (gc_status[0]) collecting_samples++;
      else begin
        idle_samples++;
        if (balance < 0 && host.outstanding() != 0) negative_idle++;
      end
      if (longest_gap > RecGapLimit) begin
        error($sformatf("no completion for %0d cycles with GC on and %s victim, balance %0d, free count %0d, %0d samples without a victim so far",
                        longest_gap, gc_status[0] ? "a" : "no", balance, free_count,
                        idle_samples));
        finish_test();
      end
    end
  join
  $display("no_victim: %0d samples without a victim (%0d of them with a negative balance and writes waiting), %0d collecting, longest gap %0d cycles",
           idle_samples, negative_idle, collecting_samples, longest_gap);
  if (idle_samples == 0) error("GC always had a victim");
  if (collecting_samples == 0) error("GC never collected a victim");
  apb.apb_write(aqf_tb_pkg::RegGcStart, aqf_pkg::DefaultGcStart);
  apb.apb_write(aqf_tb_pkg::RegGcStop, aqf_pkg::DefaultGcStop);
  gc_finish(span);
  rec_check_pools();
endtask

// Reads of a list of LPNs and where their data came from
class rec_read_watch extends aqf_tb_pkg::aqf_observer;
  bit lpns[longint unsigned];
  bit enabled;
  longint accepts[$];
  bit reading[int];
  int flash_reads;
  int copy_reads;

  virtual function void on_accept(aqf_pkg::host_cmd_t cmd, longint cycle);
    if (enabled && cmd.op == aqf_pkg::HostRead && cmd.length == 1 &&
        lpns.exists(longint'(cmd.lpn))) begin
      reading[int'(cmd.tag)] = 1'b1;
      accepts.push_back(cycle);
    end
  endfunction

  virtual function void on_read_data(aqf_pkg::host_dest_t dest, longint token, bit is_zero,
                                     bit from_flash, logic [47:0] spare_seq,
                                     logic [31:0] spare_lpn, longint cycle);
    if (!reading.exists(int'(dest.tag))) return;
    if (from_flash) flash_reads++;
    else if (!is_zero) copy_reads++;
  endfunction

  virtual function void on_complete(aqf_pkg::host_cpl_t cpl, longint cycle);
    reading.delete(int'(cpl.tag));
  endfunction
endclass

localparam int RecSweepSpan = 168;
localparam int RecSweepSideInFlight = 32;
localparam int RecSweepStride = 4;
localparam int RecSweepDense = 8;
localparam int RecSweepBefore = 60;
localparam int RecSweepAfter = 200;
localparam int RecSweepTail = 100;
localparam longint RecSweepLimit = 40000;
localparam int RecPortIdle = 0;
localparam int RecPortStalled = 1;
localparam int RecPortSweep = 2;
localparam int RecPortOther = 3;

// Host reads of the units of a failing program, accepted at every cycle
// offset from the fail's completion until after the re-issue has swapped the
// entry of every failed unit. Each of four fails is read at every fourth
// offset, shifted by one from the fail before, because reads sent every
// cycle pile up until no tag is free. The failing program is held at its end
// until the reads are flowing, so the sweep does not depend on the read
// latency. Each read's data and sequence number are checked by the model.
//
// The side traffic keeps at most RecSweepSideInFlight commands outstanding.
// Its reads of 1 to 4 units every 20 cycles on average ask for about five
// times the unit reads that four dies with tR 200 can give once its range
// is on NAND, and without the limit they took every tag from the third
// round on, so no read of the sweep could be sent in its window.
task automatic test_rec_fail_read_sweep();
  bit covered[longint];
  longint common_last = 0;
  int uncovered = 0;

  err_start();
  err_write_range(4000, 600, 4);
  err_wait_mine();
  rec_side_start(4000, 600, 40, 30, RecSweepSideInFlight);
  err_free_watch_start(2000);

  for (int round = 0; round < RecSweepStride; round++) begin
    int die = (round + 1) % aqf_pkg::Dies;
    aqf_pkg::plane_mask_t planes = aqf_pkg::plane_mask_t'(1) << ((round + 1) % aqf_pkg::Planes);
    longint first = round * 1000;
    longint pushes[$];
    longint lag = -1;
    bit aligned = 1'b0;
    err_op_t hit;
    rec_read_watch watch = new();
    longint unsigned lpns[$];
    aqf_pkg::pua_t puas[$];
    bit moved[$];
    int port[longint];
    bit stop = 1'b0;
    int left;
    int missed = 0;
    int stalled = 0;
    int reads = 0;
    longint start;
    longint sweep_start;
    longint released = 0;
    longint moved_at = 0;
    longint window_end = 0;
    longint last_offset;

    // A side write waiting for the held die could hold up the test's own
    // writes, so the side traffic writes nothing while a program is held
    rec_side_writes = 1'b0;
    fork
      rec_arm_held_fail(die, -1, planes, first, first + RecSweepSpan, hit);
      err_write_range(first, RecSweepSpan, 8);
    join

    // Data units on the failed plane, once their writes have completed
    start = cycle;
    foreach (hit.beats[b]) begin
      int page_offset;
      int plane;
      int unit;
      aqf_pkg::pua_t pua;
      aqf_tb_pkg::program_unit_place(hit.planes, b, page_offset, plane, unit);
      if (!planes[plane] || hit.beats[b].lpn == aqf_pkg::PadLpn) continue;
      while (!rec_placed(longint'(hit.beats[b].lpn), longint'(hit.beats[b].seq)) &&
             cycle - start < RecSweepLimit)
        @(posedge clk);
      if (!rec_placed(longint'(hit.beats[b].lpn), longint'(hit.beats[b].seq))) continue;
      pua.superblock = aqf_pkg::superblock_t'(hit.block);
      pua.page = aqf_pkg::page_t'(hit.page + page_offset);
      pua.die = aqf_pkg::die_t'(die);
      pua.plane = aqf_pkg::plane_t'(plane);
      pua.unit = aqf_pkg::unit_t'(unit);
      lpns.push_back(longint'(hit.beats[b].lpn));
      puas.push_back(pua);
      moved.push_back(1'b0);
      watch.lpns[longint'(hit.beats[b].lpn)] = 1'b1;
    end
    while (!hit.holding && cycle - start < RecSweepLimit) @(posedge clk);
    if (lpns.size() == 0 || !hit.holding) begin
      error($sformatf("round %0d: %0d data units of the held program on planes %b, holding %0d",
                      round, lpns.size(), planes, hit.holding));
      hit.hold_end = 1'b0;
      rec_side_writes = 1'b1;
      continue;
    end
    add_observer(watch);
    watch.enabled = 1'b1;

    // The host port takes one command a cycle, so the side traffic pauses
    // for the sweep
    rec_side_pause = 1'b1;
    while (host.queued != 0 && cycle - start < RecSweepLimit) @(posedge clk);
    sweep_start = cycle;
    $display("fail_read_sweep round %0d: %0d units of the held program, sweep from cycle %0d with %0d commands outstanding",
             round, lpns.size(), sweep_start, host.outstanding());

    fork
      // Reads of the failed units in turn until the release and then of the
      // last one, whose re-issue swap comes last and is followed by the
      // failed slot leaving the lookups. One every RecSweepStride cycles,
      // and one every cycle from the end of the fail's array time until
      // RecSweepDense cycles after its completion. The sends are then
      // shifted so that the reads are accepted at offsets from the
      // completion equal to the round number modulo the stride, using the
      // lag measured from send to acceptance.
      //
      // The dense reads start when the NAND model has decided the fail, not
      // at the release, because a held program that a host read has
      // suspended ends only after its resume. Reads sent every cycle over
      // that wait took every tag, and the window after the completion then
      // went without reads.
      begin
        int n = 0;
        longint next_send = cycle;
        while (!stop) begin
          if (lag < 0 && watch.accepts.size() != 0) lag = watch.accepts[0] - pushes[0];
          if (hit.finished && (hit.complete_cycle == 0 ||
                               cycle < hit.complete_cycle + RecSweepDense))
            next_send = cycle;
          else if (!aligned && hit.complete_cycle != 0 && lag >= 0) begin
            next_send = cycle;
            while ((next_send + lag - hit.complete_cycle) % RecSweepStride != round)
              next_send++;
            aligned = 1'b1;
          end
          if (cycle >= next_send && host.outstanding() < aqf_pkg::Tags - 8) begin
            int tag;
            pushes.push_back(cycle);
            send_cmd(aqf_pkg::HostRead, released == 0 ? lpns[n % lpns.size()] : lpns[$], 1, tag);
            n++;
            next_send = cycle + RecSweepStride;
          end
          @(posedge clk);
        end
      end

      // What the host command port did in each cycle
      while (!stop) begin
        @(negedge clk);
        if (!host_cmd_valid) port[cycle] = RecPortIdle;
        else if (!host_cmd_ready) port[cycle] = RecPortStalled;
        else if (host_cmd.op == aqf_pkg::HostRead && host_cmd.length == 1 &&
                 watch.lpns.exists(longint'(host_cmd.lpn)))
          port[cycle] = RecPortSweep;
        else port[cycle] = RecPortOther;
      end

      // Release the fail while the program is not suspended, then follow
      // the re-issue swaps through MAP_*
      begin
        wait_cycles(RecSweepBefore);
        while ((hit.suspended || hit.suspend_wait != 0 || hit.resume_wait != 0) &&
               cycle - start < RecSweepLimit)
          @(posedge clk);
        released = cycle;
        hit.hold_end = 1'b0;
        err_wait_complete(hit);
        left = lpns.size();
        while (left != 0 && cycle - released < RecSweepLimit) begin
          foreach (lpns[i]) begin
            aqf_pkg::map_entry_t entry;
            if (moved[i]) continue;
            err_map_read(lpns[i], entry);
            if (!aqf_pkg::entry_is_pua(entry) || aqf_pkg::entry_to_pua(entry) != puas[i]) begin
              moved[i] = 1'b1;
              left--;
            end
          end
        end
        moved_at = cycle;
        window_end = hit.complete_cycle + RecSweepAfter;
        if (moved_at + RecSweepTail > window_end) window_end = moved_at + RecSweepTail;
        while (cycle < window_end) @(posedge clk);
        stop = 1'b1;
      end
    join
    watch.enabled = 1'b0;
    rec_side_pause = 1'b0;
    rec_side_writes = 1'b1;


    // A sweep read was accepted in every cycle from the fail's completion to
    // past the last swap, except where the port held ready low
    last_offset = moved_at - hit.complete_cycle;
    if (last_offset < RecSweepAfter) last_offset = RecSweepAfter;
    foreach (port[c]) if (port[c] == RecPortSweep) reads++;
    for (longint offset = 0; offset <= last_offset; offset++) begin
      longint at = hit.complete_cycle + offset;
      if (offset >= RecSweepDense && offset % RecSweepStride != round) continue;
      if (!port.exists(at) || port[at] == RecPortIdle || port[at] == RecPortOther) missed++;
      else if (port[at] == RecPortStalled) stalled++;
      else covered[offset] = 1'b1;
    end
    if (round == 0 || last_offset < common_last) common_last = last_offset;
    $display("fail_read_sweep round %0d: die %0d superblock %0d page %0d planes %b ended %s at cycle %0d (released at %0d, array end at %0d, %0d suspends), %0d units, %0d reads from offset %0d, %0d from flash and %0d by copy, last swap seen by offset %0d, offsets of this round up to %0d: %0d with ready low, %0d missed",
             round, die, hit.block, hit.page, planes, hit.status.name(), hit.complete_cycle,
             released, hit.end_cycle, hit.suspends, lpns.size(), reads,
             sweep_start - hit.complete_cycle,
             watch.flash_reads, watch.copy_reads, moved_at - hit.complete_cycle, last_offset,
             stalled, missed);
    if (hit.status != aqf_pkg::FlashProgramFail)
      error($sformatf("round %0d: the held program ended %s", round, hit.status.name()));
    if (left != 0)
      error($sformatf("round %0d: %0d failed units still mapped to the failed block %0d cycles after the fail",
                      round, left, RecSweepLimit));
    if (missed != 0)
      error($sformatf("round %0d: no read accepted at %0d offsets of the window", round, missed));

    // Every read of the sweep completes
    start = cycle;
    while (watch.reading.num() != 0 && cycle - start < RecSweepLimit) @(posedge clk);
    if (watch.reading.num() != 0) begin
      int shown = 0;
      error($sformatf("round %0d: %0d reads of the failed units still in flight %0d cycles after the sweep, %0d commands outstanding",
                      round, watch.reading.num(), RecSweepLimit, host.outstanding()));
      foreach (ref_model.in_flight[tag])
        if (shown++ < 8)
          $display("  in flight: %s", ref_model.describe(ref_model.commands[ref_model.in_flight[tag]]));
      finish_test();
    end
    err_wait_mine();
  end

  // The rounds together read at every offset up to the earliest last swap
  for (longint offset = 0; offset <= common_last; offset++)
    if (!covered.exists(offset)) uncovered++;
  $display("fail_read_sweep: offsets 0 to %0d, %0d read in some round, %0d not", common_last,
           common_last + 1 - uncovered, uncovered);
  if (uncovered != 0)
    error($sformatf("%0d offsets from 0 to %0d had no read accepted in any round", uncovered,
                    common_last));

  err_send(aqf_pkg::HostFlush, 0, 1);
  err_wait_mine();
  for (int round = 0; round < RecSweepStride; round++) rec_read_range(round * 1000, RecSweepSpan);
  rec_side_end();
  err_free_watch_end();
  err_finish(4600);
  rec_check_pools();
endtask

localparam int RecFilled = 16;
localparam int unsigned RecLongPad = 32'd10_000_000;

// A program fail while the same stream's next program on that die is still
// filling. Cold writes, one at a time so that programs fill in LPN order, go
// up to 16 units into that program while the failing program is held at its
// end and the pad timer is out of reach. After the fail the takeover must
// pad that program as it stands and issue it, so no unit written after the
// fail lands on the failed block. Then GC collects the superblock to its
// erase.
task automatic test_rec_fail_filling();
  err_op_t hit;
  err_op_t next_program;
  err_op_t erases[$];
  longint unsigned keep[$];
  longint next_lpn = 2000;
  longint low;
  longint high;
  longint filling_first;
  longint filling_last;
  aqf_pkg::plane_mask_t fail_planes = 2'b01;
  int fail_die = 2;
  int superblock;
  int early;
  int late;
  int pads;
  int unsigned refused;
  int span = 1800;
  longint next_write = 0;
  bit no_stop = 1'b0;
  bit reached;
  longint hold_start;

  err_start();
  rec_writes = new();
  add_observer(rec_writes);
  err_write_range(4000, 600, 4);
  err_wait_mine();
  wait_cycles(4000);
  rec_side_start(4000, 600, 60, 30);
  err_free_watch_start(2000);
  apb.apb_write(aqf_tb_pkg::RegPadTimeout, RecLongPad);

  // Cold writes one at a time up to the end of the failing program, word
  // line 0 of die 2, which the stream fills after word line 0 of the dies
  // before it. A side write waiting for the held die could hold up the
  // test's own writes, so the side traffic writes nothing while the program
  // is held.
  rec_side_writes = 1'b0;
  fork
    rec_arm_held_fail(fail_die, 0, fail_planes, 0, span, hit);
    rec_write_serial(next_write, (fail_die + 1) * aqf_pkg::UnitsPerProgram - 1, no_stop);
  join
  superblock = hit.block;
  rec_lpn_bounds(hit, low, high);
  $display("fail_filling: failing program holds LPNs %0d to %0d, LPNs up to %0d written when it was armed",
           low, high, next_write - 1);
  if (high - low != aqf_pkg::UnitsPerProgram - 1)
    error($sformatf("the failing program holds LPNs %0d to %0d, not one full program", low,
                    high));

  // The programs of the other dies, then 16 units into the die's next one
  filling_first = high + 1 + (aqf_pkg::Dies - 1) * aqf_pkg::UnitsPerProgram;
  filling_last = filling_first + RecFilled - 1;
  if (next_write > filling_first)
    error($sformatf("LPN %0d of the die's next program was written before the fail was armed",
                    filling_first));
  rec_write_serial(next_write, filling_last, no_stop);
  hold_start = cycle;
  while (rec_writes.of(filling_last) < 0 && cycle - hold_start < RecHoldLimit) wait_cycles(10);
  wait_cycles(RecQueueMargin);
  reached = rec_writes.of(filling_last) >= 0 &&
            ref_model.lpn_state(filling_last + 1).kind == err_model_t::UnitUnmapped;
  $display("fail_filling: LPNs %0d to %0d placed in the die's next program before the fail: %0d",
           filling_first, filling_last, reached);
  hit.hold_end = 1'b0;
  err_wait_complete(hit);
  rec_side_writes = 1'b1;
  if (hit.status != aqf_pkg::FlashProgramFail)
    error($sformatf("armed program ended %s", hit.status.name()));

  // More cold writes, with the pad timer still out of reach until the
  // filling program has reached the die, so only the takeover can pad it
  wait_cycles(100);
  err_write_range(next_write, span - int'(next_write), 8);
  for (int n = 0; n < 200 && next_program == null; n++) begin
    wait_cycles(100);
    next_program = rec_program_after(fail_die, superblock, hit.page + 3, hit.issue_cycle);
  end
  apb.apb_write(aqf_tb_pkg::RegPadTimeout, aqf_pkg::DefaultPadTimeout);
  err_wait_mine();

  // The filling program reached the die as it stood, padded
  err_wait_retired(superblock, aqf_pkg::block_mask_t'(fail_planes) << (fail_die * aqf_pkg::Planes),
                   400);
  next_program = rec_program_after(fail_die, superblock, hit.page + 3, hit.issue_cycle);
  if (next_program == null) begin
    error($sformatf("the filling program of page %0d never reached die %0d", hit.page + 3,
                    fail_die));
  end else begin
    rec_beats_placed(next_program, hit.complete_cycle, early, late, pads);
    $display("fail_filling: program of page %0d issued at cycle %0d (fail at %0d) with %0d units placed before the fail, %0d after and %0d pads",
             hit.page + 3, next_program.issue_cycle, hit.complete_cycle, early, late, pads);
    rec_lpn_bounds(next_program, low, high);
    if (!reached || early != RecFilled || low != filling_first ||
        next_program.issue_cycle < hit.complete_cycle)
      error($sformatf("the die's next program was not filling at the fail: %0d units placed before it",
                      early));
    if (late != 0)
      error($sformatf("%0d units written after the fail were placed on the failed block", late));
  end
  rec_check_failed_block_idle(fail_die, superblock, fail_planes, hit.complete_cycle,
                              hit.page + 3);

  err_send(aqf_pkg::HostFlush, 0, 1);
  err_wait_mine();
  rec_read_range(0, span);
  err_close(superblock, next_lpn);
  err_collect(superblock, keep, 80, hit.complete_cycle, erases);
  foreach (erases[i])
    if (erases[i].die == fail_die && (erases[i].planes & fail_planes) != '0)
      error($sformatf("erase of superblock %0d on die %0d includes retired planes %b", superblock,
                      fail_die, erases[i].planes));
  err_reg_read(aqf_tb_pkg::RegEraseRefused, refused);
  if (refused != 0) error($sformatf("ERASE_REFUSED is %0d after the collection", refused));
  rec_read_range(0, span);
  rec_side_end();
  err_free_watch_end();
  err_finish(4600);
  rec_check_pools();
endtask

// Power cycles with overwrites between them (design review R3)

localparam int unsigned RecTableValid = 0;
localparam int unsigned RecTableErase = 1;

// Number and LPN of every write unit, by token, as the model numbered it.
// Added after the model's observer, so each write already has its numbers.
class rec_write_log extends aqf_tb_pkg::aqf_observer;
  err_model_t model;
  longint unsigned seq_of[longint unsigned];
  longint unsigned lpn_of[longint unsigned];

  function new(err_model_t model);
    this.model = model;
  endfunction

  virtual function void on_accept(aqf_pkg::host_cmd_t cmd, longint cycle);
    err_model_t::command_t entry;
    int tag = int'(cmd.tag);
    if (cmd.op != aqf_pkg::HostWrite || !model.in_flight.exists(tag)) return;
    entry = model.commands[model.in_flight[tag]];
    if (entry.aborted) return;
    foreach (entry.tokens[i]) begin
      seq_of[entry.tokens[i]] = longint'(entry.first_seq) + i;
      lpn_of[entry.tokens[i]] = longint'(cmd.lpn) + i;
    end
  endfunction
endclass

task automatic rec_table_write(int table_id, int index, logic [31:0] data);
  logic [31:0] value;
  int polls = 0;
  apb.apb_write(aqf_tb_pkg::RegTblIndex, 32'(index));
  apb.apb_write(aqf_tb_pkg::RegTblData, data);
  apb.apb_write(aqf_tb_pkg::RegTblCtrl, 32'h8000_0100 | 32'(table_id));
  if (apb.last_slverr)
    error($sformatf("TBL_CTRL write of table %0d index %0d refused", table_id, index));
  do begin
    apb_read_value(aqf_tb_pkg::RegTblCtrl, value);
    polls++;
  end while (value[31] && polls < 1000);
  if (value[31]) error($sformatf("TBL_CTRL.GO stuck for table %0d index %0d", table_id, index));
endtask

// Firmware start of a rebuilt drive. A format makes every good superblock
// free and a state cannot be loaded, so we keep the data of every superblock
// that holds a programmed unit by loading it as retired before the format.
// Its valid count is loaded after the format, with the rebuilt map.
task automatic rec_load_rebuilt(rec_copy_t best[longint unsigned], longint unsigned largest,
                                bit used[int]);
  int unsigned valid[int];
  int pad;
  longint unsigned seq_next;
  aqf_pkg::sb_state_e state;

  // Erase counts and retired blocks
  for (int sb = 0; sb < aqf_pkg::Superblocks; sb++)
    rec_table_write(RecTableErase, sb, 32'(aqf_tb_pkg::flash.erase_count_seen(sb)));
  foreach (used[sb]) rec_table_write(ErrTableRetired, sb, 32'(aqf_pkg::block_mask_t'('1)));

  // Format without erase, over an unmapped map region
  dram.fill(0, longint'(aqf_pkg::LogicalUnits), 32'hFFFF_FFFF);
  apb.apb_write(aqf_tb_pkg::RegMapBaseLo, 32'h0);
  apb.apb_write(aqf_tb_pkg::RegMapBaseHi, 32'h0);
  pad = buffer.reserve_pad();
  apb.apb_write(aqf_tb_pkg::RegPadHandle, 32'(pad));
  apb.apb_write(aqf_tb_pkg::RegCmd, 32'd1 << aqf_tb_pkg::CmdFormat);
  reg_poll(aqf_tb_pkg::RegStatus, aqf_tb_pkg::StatusFormatBusy, 1'b0);
  ref_model.format();
  foreach (used[sb]) begin
    err_state(sb, state);
    if (state != aqf_pkg::SbRetired)
      error($sformatf("superblock %0d holds data but is %s after the format", sb, state.name()));
  end

  // Rebuilt map and valid counts
  foreach (best[lpn]) begin
    int sb = int'(best[lpn].pua.superblock);
    dram.write_word(40'(4 * lpn), aqf_pkg::pua_to_entry(best[lpn].pua));
    ref_model.load_data(lpn, best[lpn].token, best[lpn].seq);
    valid[sb] = valid.exists(sb) ? valid[sb] + 1 : 1;
  end
  foreach (valid[sb]) rec_table_write(RecTableValid, sb, 32'(valid[sb]));

  // Numbers above every spare, then the host port
  apb.apb_write(aqf_tb_pkg::RegSeqNextHi, 32'((largest + 1) >> 32));
  apb.apb_write(aqf_tb_pkg::RegSeqNextLo, 32'(largest + 1));
  ref_model.set_seq_next(largest + 1);
  read_seq_next(seq_next);
  if (seq_next != ref_model.seq_next)
    error($sformatf("SEQ_NEXT reads %0d, expected %0d", seq_next, ref_model.seq_next));
  $display("rebuild: %0d LPNs, %0d superblocks kept as retired, SEQ_NEXT %0d", best.num(),
           used.num(), seq_next);
  apb.apb_write(aqf_tb_pkg::RegCtrl, 32'd1 << aqf_tb_pkg::CtrlEnable);
endtask

// Overwrites of 1 to 8 units with a read of 8 units after every eighth
task automatic rec_overwrites(int count, int span);
  for (int i = 0; i < count; i++) begin
    int length = $urandom_range(1, 8);
    send_op(aqf_pkg::HostWrite, $urandom_range(0, span - length), length);
    if (i % 8 == 7) send_op(aqf_pkg::HostRead, $urandom_range(0, span - 8), 8);
  end
endtask

// Two power cycles with overwrites of the same LPNs before and after each.
// The first reset cuts writes in flight, and the rebuild from the spares
// must give every LPN its flushed write or a later one. Firmware loads
// SEQ_NEXT above every number found, so after the overwrites and the second
// reset the rebuild must give every LPN its latest write, although older
// copies of it stay on NAND in the superblocks kept from the first rebuild.
task automatic test_rec_rebuild_seq_next();
  int span = 192;
  int tag;
  int waited = 0;
  rec_write_log writes;
  rec_copy_t best[longint unsigned];
  bit used[int];
  longint unsigned largest;
  longint unsigned next_at_reset;
  err_model_t::lpn_state_t durable[];
  err_model_t::lpn_state_t expected[];
  int missing = 0;
  int unknown = 0;
  int older = 0;
  int newer = 0;
  int stale = 0;

  ref_start("small");
  writes = new(ref_model);
  add_observer(writes);
  ref_bring_up(1'b1);

  // First power cycle: overwrites, a flush, then overwrites cut by the reset
  fill_range(span, 8);
  rec_overwrites(200, span);
  host.wait_done();
  send_cmd(aqf_pkg::HostFlush, 0, 1, tag);
  durable = new[span];
  foreach (durable[lpn]) durable[lpn] = ref_model.lpn_state(longint'(lpn));
  wait_tag(tag);
  rec_overwrites(300, span);
  while (!(count_programs_open(cycle) > 0 && host.outstanding() > 0) && waited < 100000) begin
    wait_cycles(1);
    waited++;
  end
  if (host.outstanding() == 0) error("no command was outstanding at the first reset");
  next_at_reset = ref_model.seq_next;
  $display("rebuild_seq_next: first reset at cycle %0d, %0d commands outstanding, next number %0d",
           cycle, host.outstanding(), next_at_reset);
  reset_dut(8);
  reg_poll(aqf_tb_pkg::RegStatus, aqf_tb_pkg::StatusReady, 1'b1);

  // Each LPN rebuilds to a write the host sent it, no older than the flushed one
  rec_rebuild_scan(best, largest, used);
  foreach (durable[lpn]) begin
    rec_copy_t copy;
    if (!best.exists(lpn)) begin
      missing++;
      if (missing <= 10) error($sformatf("LPN 0x%0h has no copy on NAND after the first reset", lpn));
      continue;
    end
    copy = best[lpn];
    if (!writes.seq_of.exists(copy.token) || writes.seq_of[copy.token] != copy.seq ||
        writes.lpn_of[copy.token] != lpn) begin
      unknown++;
      if (unknown <= 10)
        error($sformatf("LPN 0x%0h rebuilds to token 0x%0h seq %0d, which no write gave it",
                        lpn, copy.token, copy.seq));
    end else if (copy.seq < durable[lpn].seq) begin
      older++;
      if (older <= 10)
        error($sformatf("LPN 0x%0h rebuilds to seq %0d, older than its flushed write %0d", lpn,
                        copy.seq, durable[lpn].seq));
    end else if (copy.seq > durable[lpn].seq) newer++;
  end
  if (largest >= next_at_reset)
    error($sformatf("a spare holds seq %0d, not given out before the reset (%0d)", largest,
                    next_at_reset));
  $display("rebuild_seq_next: first rebuild, %0d LPNs past their flushed write, largest seq %0d",
           newer, largest);
  rec_load_rebuilt(best, largest, used);

  // Overwrites of the same LPNs, numbered above everything on NAND
  rec_overwrites(300, span);
  host.wait_done();
  send_op(aqf_pkg::HostFlush, 0, 1);
  check_invariants(span);
  expected = new[span];
  foreach (expected[lpn]) expected[lpn] = ref_model.lpn_state(longint'(lpn));

  // Second power cycle with reads in flight. Every LPN must rebuild to its
  // latest write.
  for (int lpn = 0; lpn < span; lpn += 16) send_op(aqf_pkg::HostRead, lpn, 16);
  wait_cycles(100);
  if (host.outstanding() == 0) error("no command was outstanding at the second reset");
  $display("rebuild_seq_next: second reset at cycle %0d, %0d commands outstanding", cycle,
           host.outstanding());
  reset_dut(8);
  reg_poll(aqf_tb_pkg::RegStatus, aqf_tb_pkg::StatusReady, 1'b1);
  rec_rebuild_scan(best, largest, used);
  missing = 0;
  foreach (expected[lpn]) begin
    aqf_pkg::pua_t latest;
    bit latest_on_nand;
    if (!best.exists(lpn)) begin
      missing++;
      if (missing <= 10) error($sformatf("LPN 0x%0h has no copy on NAND after the second reset", lpn));
    end else if (best[lpn].seq != expected[lpn].seq || best[lpn].token != expected[lpn].token) begin
      stale++;
      if (stale <= 10) begin
        latest_on_nand = find_token(expected[lpn].token, latest);
        error($sformatf("LPN 0x%0h rebuilds to seq %0d in superblock %0d, its latest write has seq %0d and is %s on NAND",
                        lpn, best[lpn].seq, best[lpn].pua.superblock, expected[lpn].seq,
                        latest_on_nand ? "programmed" : "not"));
      end
    end
  end
  $display("rebuild_seq_next: second rebuild of %0d LPNs, %0d missing, %0d stale", span, missing,
           stale);

  // The rebuilt drive reads back from NAND and takes writes again
  rec_load_rebuilt(best, largest, used);
  for (int lpn = 0; lpn < span; lpn += 32) send_op(aqf_pkg::HostRead, lpn, 32);
  rec_overwrites(40, span);
  host.wait_done();
  send_op(aqf_pkg::HostFlush, 0, 1);
  check_invariants(span);
  ref_finish();
endtask
