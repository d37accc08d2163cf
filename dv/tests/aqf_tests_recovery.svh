// Program-fail recovery, durability, owned handles and pacing without a victim

localparam logic [11:0] RecRegGcStatus = 12'h0A0;
localparam logic [11:0] RecRegCreditLo = 12'h0AC;
localparam logic [11:0] RecRegCreditHi = 12'h0B4;
localparam int RecSpan = 6000;
localparam longint RecGapLimit = 200000;

// Signed credit balance, read until the high word is stable
task automatic rec_read_credit(output longint balance);
  logic [31:0] low;
  logic [31:0] high;
  logic [31:0] again;
  do begin
    apb_read_value(RecRegCreditHi, high);
    apb_read_value(RecRegCreditLo, low);
    apb_read_value(RecRegCreditHi, again);
  end while (again != high);
  balance = longint'({high, low});
endtask

// Both handle pools balance, and no write handle is left after a quiesce
function automatic void rec_check_pools();
  int left = buffer.check_all_released();
  if (left != 0) error($sformatf("%0d write handles not released after the quiesce", left));
endfunction

// LPNs whose latest copy sits on one block
function automatic void rec_live_on_block(int die, int plane, int superblock,
                                          ref longint unsigned lpns[$]);
  lpns.delete();
  for (int page = 0; page < aqf_pkg::SummaryPage; page++)
    for (int unit = 0; unit < aqf_pkg::UnitsPerPage; unit++) begin
      bit programmed;
      longint token;
      logic [31:0] lpn;
      logic [47:0] seq;
      err_model_t::lpn_state_t state;
      void'(aqf_tb_pkg::flash.get_unit(die, plane, superblock, page, unit, programmed, token,
                                       lpn, seq));
      if (!programmed || longint'(lpn) >= longint'(aqf_pkg::LogicalUnits)) continue;
      state = ref_model.lpn_state(longint'(lpn));
      if (state.kind == err_model_t::UnitData && state.seq == seq) lpns.push_back(longint'(lpn));
    end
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
  rec_live_on_block(fail_die, fail_plane, superblock, on_block);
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
// queued on that die. Writes of 8 units all go to the cold stream, which
// fills its programs die by die, so the die's next program holds the units
// numbered one program per die after the failing one's. Once the writes of
// those units have completed, that program is full and placed. This takes
// placement in sequence order, which writes that do not conflict need not
// keep, so the check is only a guide. The programs issued to the failed
// block after the fail are printed as well.
task automatic test_rec_fail_queued();
  err_op_t hit;
  err_op_t erases[$];
  longint unsigned keep[$];
  longint unsigned first_seq = '1;
  longint unsigned next_last_seq;
  longint unsigned lpn_of_next;
  longint next_lpn = 2000;
  int fail_die = 2;
  int superblock;
  int into_failed = 0;
  bit next_placed;
  int unsigned refused;
  int span = 1800;

  err_start();
  fork
    err_arm_program_fail(fail_die, 3, 2'b01, hit);
    err_write_range(0, span, 8);
  join
  superblock = hit.block;
  foreach (hit.beats[b])
    if (hit.beats[b].lpn != aqf_pkg::PadLpn && longint'(hit.beats[b].seq) < first_seq)
      first_seq = longint'(hit.beats[b].seq);
  next_last_seq = first_seq + (aqf_pkg::Dies + 1) * aqf_pkg::UnitsPerProgram - 1;
  lpn_of_next = next_last_seq - ref_model.lpn_state(0).seq;
  err_wait_complete(hit);
  next_placed = ref_model.lpn_state(lpn_of_next).kind == err_model_t::UnitData &&
                ref_model.lpn_state(lpn_of_next).seq == next_last_seq &&
                !err_predict.update_in_flight(lpn_of_next);
  if (hit.status != aqf_pkg::FlashProgramFail)
    error($sformatf("armed program ended %s", hit.status.name()));
  $display("fail_queued: failing program holds numbers from %0d, next program on the die full by the fail: %0d",
           first_seq, next_placed);
  if (!next_placed) error("the next word line of the die was not placed while the failing program ran");

  // Programs on the failed block after the fail
  err_wait_retired(superblock, aqf_pkg::block_mask_t'(1) << (fail_die * aqf_pkg::Planes), 400);
  foreach (aqf_tb_pkg::flash.log[i]) begin
    err_op_t op = aqf_tb_pkg::flash.log[i];
    if (op.op == aqf_pkg::FlashProgram && op.die == fail_die && op.block == superblock &&
        op.planes[0] && op.issue_cycle > hit.complete_cycle)
      into_failed++;
  end
  $display("fail_queued: %0d programs issued to the failed block after the fail", into_failed);

  err_wait_mine();
  err_send(aqf_pkg::HostFlush, 0, 1);
  err_wait_mine();
  rec_read_range(0, span);
  err_close(superblock, next_lpn);
  err_collect(superblock, keep, 80, hit.complete_cycle, erases);
  err_reg_read(aqf_tb_pkg::RegEraseRefused, refused);
  if (refused != 0) error($sformatf("ERASE_REFUSED is %0d after the collection", refused));
  rec_read_range(0, span);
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
