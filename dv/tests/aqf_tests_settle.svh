// Failed blocks scrubbed before retirement, commands completed after a fatal
// error, and a quiesced state that holds until the next host command

localparam int unsigned SettleLongPad = 32'd10_000_000;
localparam int SettleQueueMargin = 5000;
localparam int SettleRetirePolls = 400;
localparam longint SettleQuietCycles = 20_000;
localparam int SettleStatusQuiesced = 2;
localparam int SettleStatusFatal = 4;

// Flash reads and programs issued after a cycle. Erases are left out, since
// a collected victim may still be erased while the block is quiesced.
function automatic int settle_reads_programs_after(longint after, output int reads,
                                                   output int programs);
  reads = 0;
  programs = 0;
  foreach (aqf_tb_pkg::flash.log[i]) begin
    err_op_t op = aqf_tb_pkg::flash.log[i];
    if (op.issue_cycle <= after) continue;
    if (op.op == aqf_pkg::FlashRead) reads++;
    else if (op.op == aqf_pkg::FlashProgram) programs++;
  end
  return reads + programs;
endfunction

function automatic void settle_show_ops_after(longint after, int limit);
  int shown = 0;
  foreach (aqf_tb_pkg::flash.log[i]) begin
    err_op_t op = aqf_tb_pkg::flash.log[i];
    if (op.issue_cycle <= after || op.op == aqf_pkg::FlashErase || shown >= limit) continue;
    $display("  %s die %0d superblock %0d page %0d unit %0d planes %b issued at cycle %0d",
             op.op.name(), op.die, op.block, op.page, op.unit, op.planes, op.issue_cycle);
    shown++;
  end
endfunction

// Cold writes of 8 units, each waited for, so that the stream lays the
// superblock out in LPN order
task automatic settle_write_serial(ref longint next, input longint last);
  while (next <= last) begin
    err_send(aqf_pkg::HostWrite, next, 8);
    err_wait_mine();
    next += 8;
  end
endtask

// Holds at its end the first program of one die and page that carries an
// LPN of first to last - 1, with a fail armed on the given planes
task automatic settle_arm_held_fail(int die, int page, aqf_pkg::plane_mask_t planes,
                                    longint first, longint last, output err_op_t hit);
  int scanned = aqf_tb_pkg::flash.log.size();
  hit = null;
  while (hit == null) begin
    @(posedge clk);
    while (scanned < aqf_tb_pkg::flash.log.size() && hit == null) begin
      err_op_t op = aqf_tb_pkg::flash.log[scanned];
      bit ours = 1'b0;
      scanned++;
      if (op.op != aqf_pkg::FlashProgram || op.die != die || op.page != page || op.finished ||
          (op.planes & planes) == '0)
        continue;
      foreach (op.beats[b])
        if (longint'(op.beats[b].lpn) >= first && longint'(op.beats[b].lpn) < last) ours = 1'b1;
      if (!ours) continue;
      op.hold_end = 1'b1;
      aqf_tb_pkg::flash.inject_program_fail(die, op.block, page, planes & op.planes);
      hit = op;
    end
  end
  $display("held program fail armed on die %0d superblock %0d page %0d planes %b at cycle %0d",
           die, hit.block, page, planes & hit.planes, cycle);
endtask

// Live LPNs of the list whose map entry, read through MAP_*, still points
// into one block
task automatic settle_count_on_block(int die, int plane, int superblock,
                                     longint unsigned lpns[$], output int left);
  left = 0;
  foreach (lpns[i]) begin
    aqf_pkg::map_entry_t entry;
    aqf_pkg::pua_t pua;
    if (ref_model.lpn_state(lpns[i]).kind != err_model_t::UnitData) continue;
    err_map_read(lpns[i], entry);
    if (!aqf_pkg::entry_is_pua(entry)) continue;
    pua = aqf_pkg::entry_to_pua(entry);
    if (int'(pua.superblock) == superblock && int'(pua.die) == die && int'(pua.plane) == plane) begin
      left++;
      if (left <= 10)
        error($sformatf("LPN 0x%0h maps into the retired block: %s", lpns[i],
                        aqf_ref_pkg::aqf_invariants::pua_text(pua)));
    end
  end
endtask

// The die's summary program queued behind a failing last word line
//
// Cold writes of 8 units, one at a time, fill one superblock in LPN order,
// so the program of word line w on die d holds LPNs (w * Dies + d) * 24 on.
// The program of the last data word line of die +fail_die fails on its last
// plane and is held at its end until the die's summary program has been
// placed behind it. Meanwhile single-unit writes to other map lines (other
// segments in /C) push the superblock's map entries out of the cache, so
// the compare-and-swaps of the re-issue miss. At the release the program
// time is cut to +summary_tprog cycles and background traffic starts, so
// the summary program passes soon after the fail completion while the
// re-issue is still busy. The failed block's live units on the earlier word
// lines must all have moved when its retired bit is seen, and GC must then
// empty and erase the superblock.
localparam longint SettleTrafficBase = 600;
localparam int SettleTrafficSpan = 300;

task automatic settle_evict_map(longint avoid_last);
  longint stride = aqf_pkg::VariantC ? aqf_pkg::EntriesPerHandle : aqf_pkg::MapLineEntries;
  longint count = aqf_pkg::VariantC ? 4 * aqf_pkg::TranslationPages
                                    : 2 * aqf_pkg::MapSets * aqf_pkg::MapWays;
  longint base = aqf_pkg::VariantC ? aqf_pkg::EntriesPerHandle + 512 : 1024;
  int sent = 0;
  for (longint i = 0; i < count; i++) begin
    longint lpn = base + i * stride;
    if (lpn >= longint'(aqf_pkg::LogicalUnits)) break;
    if (lpn <= avoid_last) continue;
    err_send(aqf_pkg::HostWrite, lpn, 1);
    sent++;
  end
`ifdef AQF_VARIANT_C
  // Write-backs of these segments may need a map program on the held die,
  // so the writes are not waited for here
  wait_cycles(SettleQueueMargin);
`else
  err_wait_mine();
`endif
  $display("summary_behind_fail: %0d writes to other map %0s sent by cycle %0d", sent,
           aqf_pkg::VariantC ? "segments" : "lines", cycle);
endtask
task automatic test_err_summary_behind_fail();
  err_op_t hit;
  err_op_t summary = null;
  err_op_t erases[$];
  longint unsigned on_block[$];
  longint unsigned keep[$];
  longint next_write = 0;
  longint fail_first;
  longint write_last;
  longint start;
  longint retired_at = -1;
  aqf_pkg::block_mask_t fail_bits;
  aqf_pkg::block_mask_t retired;
  aqf_pkg::plane_mask_t fail_planes;
  int fail_die = aqf_pkg::Dies - 1;
  int fail_plane = aqf_pkg::Planes - 1;
  int wordline = aqf_pkg::Wordlines - 1;
  int summary_tprog = 40;
  int normal_tprog = aqf_tb_pkg::flash.t_program;
  int superblock;
  int left;
  int unsigned lowest_valid = '1;
  int unsigned refused;
  bit sample_stop;

  void'($value$plusargs("fail_die=%d", fail_die));
  void'($value$plusargs("summary_tprog=%d", summary_tprog));
  fail_planes = aqf_pkg::plane_mask_t'(1) << fail_plane;
  fail_bits = aqf_pkg::block_mask_t'(fail_planes) << (fail_die * aqf_pkg::Planes);
  fail_first = longint'((wordline * aqf_pkg::Dies + fail_die) * aqf_pkg::UnitsPerProgram);
  write_last = longint'(aqf_pkg::Wordlines * aqf_pkg::Dies * aqf_pkg::UnitsPerProgram - 1);

  err_start();
  apb.apb_write(aqf_tb_pkg::RegPadTimeout, SettleLongPad);

  // The whole superblock, the failing program among its last ones
  fork
    settle_arm_held_fail(fail_die, wordline * aqf_pkg::PagesPerWordline, fail_planes, fail_first,
                         fail_first + aqf_pkg::UnitsPerProgram, hit);
    settle_write_serial(next_write, write_last);
  join
  superblock = hit.block;
  wait_cycles(SettleQueueMargin);
  apb.apb_write(aqf_tb_pkg::RegPadTimeout, aqf_pkg::DefaultPadTimeout);
  err_live_on_block(fail_die, fail_plane, superblock, on_block);
  $display("summary_behind_fail: word line %0d of die %0d plane %0d held in superblock %0d, LPNs 0 to %0d written, %0d live units on the block's earlier word lines",
           wordline, fail_die, fail_plane, superblock, next_write - 1, on_block.size());
  if (on_block.size() == 0) error("case not reached: no live unit on the failed block");
  settle_evict_map(write_last);
  foreach (aqf_tb_pkg::flash.log[i]) begin
    err_op_t op = aqf_tb_pkg::flash.log[i];
    if (op.op == aqf_pkg::FlashProgram && op.die == fail_die && op.block == superblock &&
        op.page == aqf_pkg::SummaryPage)
      error($sformatf("summary program of die %0d issued at cycle %0d, while the die was busy",
                      fail_die, op.issue_cycle));
  end

  // Release with a short program time, then find the summary program
  aqf_tb_pkg::flash.set_timing(aqf_tb_pkg::flash.t_read, summary_tprog,
                               aqf_tb_pkg::flash.t_erase, aqf_tb_pkg::flash.t_suspend,
                               aqf_tb_pkg::flash.t_transfer);
`ifndef AQF_VARIANT_C
  dram.stall_percent = 50;
`endif
  err_traffic_start(SettleTrafficBase, SettleTrafficSpan, 20);
  hit.hold_end = 1'b0;
  err_wait_complete(hit);
  start = cycle;
  while (summary == null && cycle - start < 50_000) begin
    wait_cycles(10);
    foreach (aqf_tb_pkg::flash.log[i]) begin
      err_op_t op = aqf_tb_pkg::flash.log[i];
      if (op.op == aqf_pkg::FlashProgram && op.die == fail_die && op.block == superblock &&
          op.page == aqf_pkg::SummaryPage && summary == null)
        summary = op;
    end
  end
  if (summary != null) err_wait_complete(summary);
  aqf_tb_pkg::flash.set_timing(aqf_tb_pkg::flash.t_read, normal_tprog,
                               aqf_tb_pkg::flash.t_erase, aqf_tb_pkg::flash.t_suspend,
                               aqf_tb_pkg::flash.t_transfer);
`ifndef AQF_VARIANT_C
  dram.stall_percent = 0;
`endif
  if (hit.status != aqf_pkg::FlashProgramFail)
    error($sformatf("armed program ended %s", hit.status.name()));
  if (summary == null) begin
    error("case not reached: the die's summary program never issued");
    finish_test();
  end
  $display("summary_behind_fail: fail completion at cycle %0d, summary program planes %b issued at %0d (%0d cycles later), ended %s at %0d",
           hit.complete_cycle, summary.planes, summary.issue_cycle,
           summary.issue_cycle - hit.complete_cycle, summary.status.name(),
           summary.complete_cycle);
  if (summary.issue_cycle < hit.complete_cycle || summary.status != aqf_pkg::FlashPass ||
      !summary.planes[fail_plane])
    error("case not reached: the summary program did not pass on the failed plane after the fail");

  // Retired only once every live unit has moved
  for (int n = 0; n < SettleRetirePolls && retired_at < 0; n++) begin
    err_retired(superblock, retired);
    if ((retired & fail_bits) == fail_bits) retired_at = cycle;
    else wait_cycles(500);
  end
  if (retired_at < 0) begin
    error($sformatf("the failed block of die %0d plane %0d superblock %0d was never retired",
                    fail_die, fail_plane, superblock));
    finish_test();
  end
  settle_count_on_block(fail_die, fail_plane, superblock, on_block, left);
  $display("summary_behind_fail: block retired by cycle %0d, %0d of %0d live LPNs still map into it",
           retired_at, left, on_block.size());
  if (left != 0) begin
    error($sformatf("%0d live LPNs map into the failed block after its retirement, so GC cannot empty superblock %0d",
                    left, superblock));
    finish_test();
  end
  err_traffic_end();

  // GC empties the superblock and erases its good blocks. The valid count
  // is sampled meanwhile, because the erased superblock can be opened again
  // by a stream at once.
  foreach (on_block[i]) keep.push_back(on_block[i]);
  sample_stop = 1'b0;
  fork
    while (!sample_stop) begin
      int unsigned count;
      read_valid_count(superblock, count);
      if (count < lowest_valid) lowest_valid = count;
      wait_cycles(1000);
    end
  join_none
  err_collect(superblock, keep, 50, hit.complete_cycle, erases);
  sample_stop = 1'b1;
  foreach (erases[i])
    if ((erases[i].planes & fail_bits[erases[i].die * aqf_pkg::Planes +: aqf_pkg::Planes]) != '0)
      error($sformatf("erase of superblock %0d on die %0d includes retired planes %b", superblock,
                      erases[i].die, erases[i].planes));
  err_reg_read(aqf_tb_pkg::RegEraseRefused, refused);
  $display("summary_behind_fail: superblock %0d erased on %0d dies, lowest valid count seen %0d, ERASE_REFUSED %0d",
           superblock, erases.size(), lowest_valid, refused);
  if (lowest_valid != 0)
    error($sformatf("superblock %0d valid count never read 0, lowest %0d", superblock, lowest_valid));
  if (refused != 0) error($sformatf("ERASE_REFUSED is %0d after the collection", refused));

  err_send(aqf_pkg::HostFlush, 0, 1);
  err_wait_mine();
  for (longint lpn = 0; lpn <= write_last; lpn += 32) err_send(aqf_pkg::HostRead, lpn, 32);
  err_wait_mine();
  err_read_log();
  $display("summary_behind_fail: %0d program fail records", err_count_kind(aqf_pkg::ErrProgramFail));
  if (err_count_kind(aqf_pkg::ErrProgramFail) == 0) error("no program fail record in the error log");
  err_finish(aqf_pkg::LogicalUnits);
endtask

// The die's summary program failing itself behind a failed data word line
//
// As in err_summary_behind_fail, the last data word line of die +fail_die
// is held at its end with a fail armed on plane 1, and the die's summary
// program of that superblock is placed behind it. That summary program is
// made to fail on plane 0 only, so it fails itself while the data fail on
// plane 1 still waits for its takeover. Both blocks must then be scrubbed
// and retired, each logged once as a program fail and neither as a block
// without its summary handles, and no live LPN may map into them.
localparam int SettleSummaryPolls = 5000;

function automatic int settle_find_record(int kind, int die, int planes, int superblock,
                                          int page);
  foreach (err_records[i])
    if (err_records[i].kind == kind && err_records[i].die == die &&
        err_records[i].planes == planes && err_records[i].block == superblock &&
        err_records[i].page == page)
      return i;
  return -1;
endfunction

function automatic void settle_no_summary_lost(int first);
  for (int i = first; i < err_records.size(); i++)
    if (err_records[i].kind == aqf_pkg::ErrSummaryLost)
      error($sformatf("summary lost record for die %0d planes %b superblock %0d page %0d",
                      err_records[i].die, aqf_pkg::plane_mask_t'(err_records[i].planes),
                      err_records[i].block, err_records[i].page));
endfunction

task automatic test_err_summary_fails_itself();
  err_op_t hit;
  err_op_t summary = null;
  longint unsigned on_data[$];
  longint unsigned on_summary[$];
  longint next_write = 0;
  longint fail_first;
  longint write_last;
  longint retired_at = -1;
  aqf_pkg::block_mask_t data_bit;
  aqf_pkg::block_mask_t summary_bit;
  aqf_pkg::block_mask_t retired;
  aqf_pkg::plane_mask_t data_planes = aqf_pkg::plane_mask_t'(2'b10);
  aqf_pkg::plane_mask_t summary_planes = aqf_pkg::plane_mask_t'(2'b01);
  int fail_die = aqf_pkg::Dies - 1;
  int wordline = aqf_pkg::Wordlines - 1;
  int data_page = wordline * aqf_pkg::PagesPerWordline;
  int summary_tprog = 40;
  int normal_tprog = aqf_tb_pkg::flash.t_program;
  int superblock;
  int left_data;
  int left_summary;
  int polls = 0;
  int checked;
  bit reached = 1'b1;

  void'($value$plusargs("fail_die=%d", fail_die));
  void'($value$plusargs("summary_tprog=%d", summary_tprog));
  data_bit = aqf_pkg::block_mask_t'(data_planes) << (fail_die * aqf_pkg::Planes);
  summary_bit = aqf_pkg::block_mask_t'(summary_planes) << (fail_die * aqf_pkg::Planes);
  fail_first = longint'((wordline * aqf_pkg::Dies + fail_die) * aqf_pkg::UnitsPerProgram);
  write_last = longint'(aqf_pkg::Wordlines * aqf_pkg::Dies * aqf_pkg::UnitsPerProgram - 1);

  err_start();
  apb.apb_write(aqf_tb_pkg::RegPadTimeout, SettleLongPad);

  // Last data word line held with its plane 1 fail, summary fail armed
  fork
    settle_arm_held_fail(fail_die, data_page, data_planes, fail_first,
                         fail_first + aqf_pkg::UnitsPerProgram, hit);
    settle_write_serial(next_write, write_last);
  join
  superblock = hit.block;
  aqf_tb_pkg::flash.inject_program_fail(fail_die, superblock, aqf_pkg::SummaryPage,
                                        summary_planes);
  wait_cycles(SettleQueueMargin);
  apb.apb_write(aqf_tb_pkg::RegPadTimeout, aqf_pkg::DefaultPadTimeout);
  err_live_on_block(fail_die, 1, superblock, on_data);
  err_live_on_block(fail_die, 0, superblock, on_summary);
  $display("summary_fails_itself: page %0d of die %0d held in superblock %0d, LPNs 0 to %0d written, %0d live units on plane 1 and %0d on plane 0",
           data_page, fail_die, superblock, next_write - 1, on_data.size(), on_summary.size());
  if (on_data.size() == 0) error("case not reached: no live unit on the block of the data fail");
  settle_evict_map(write_last);
  foreach (aqf_tb_pkg::flash.log[i]) begin
    err_op_t op = aqf_tb_pkg::flash.log[i];
    if (op.op == aqf_pkg::FlashProgram && op.die == fail_die && op.block == superblock &&
        op.page == aqf_pkg::SummaryPage)
      error($sformatf("summary program of die %0d issued at cycle %0d, while the die was busy",
                      fail_die, op.issue_cycle));
  end

  // Release with a short program time and traffic, then the summary program
  aqf_tb_pkg::flash.set_timing(aqf_tb_pkg::flash.t_read, summary_tprog,
                               aqf_tb_pkg::flash.t_erase, aqf_tb_pkg::flash.t_suspend,
                               aqf_tb_pkg::flash.t_transfer);
`ifndef AQF_VARIANT_C
  dram.stall_percent = 50;
`endif
  err_traffic_start(SettleTrafficBase, SettleTrafficSpan, 20);
  hit.hold_end = 1'b0;
  err_wait_complete(hit);
  while (summary == null && polls < SettleSummaryPolls) begin
    wait_cycles(10);
    polls++;
    foreach (aqf_tb_pkg::flash.log[i]) begin
      err_op_t op = aqf_tb_pkg::flash.log[i];
      if (op.op == aqf_pkg::FlashProgram && op.die == fail_die && op.block == superblock &&
          op.page == aqf_pkg::SummaryPage && summary == null)
        summary = op;
    end
  end
  if (summary != null) begin
    err_wait_complete(summary);
    err_retired(superblock, retired);
  end
  aqf_tb_pkg::flash.set_timing(aqf_tb_pkg::flash.t_read, normal_tprog,
                               aqf_tb_pkg::flash.t_erase, aqf_tb_pkg::flash.t_suspend,
                               aqf_tb_pkg::flash.t_transfer);
`ifndef AQF_VARIANT_C
  dram.stall_percent = 0;
`endif

  // Both fails where they were aimed, the summary one ahead of the retirement
  $display("summary_fails_itself: data program planes %b ended %s on planes %b at cycle %0d",
           hit.planes, hit.status.name(), hit.fail_planes, hit.complete_cycle);
  if (hit.status != aqf_pkg::FlashProgramFail || hit.fail_planes != data_planes) begin
    error($sformatf("case not reached: the data program of page %0d ended %s on planes %b",
                    data_page, hit.status.name(), hit.fail_planes));
    reached = 1'b0;
  end
  if (summary == null) begin
    error("case not reached: the die's summary program never issued");
    finish_test();
  end
  $display("summary_fails_itself: summary program planes %b issued at %0d, ended %s on planes %b at %0d, retired bitmap %b read at %0d",
           summary.planes, summary.issue_cycle, summary.status.name(), summary.fail_planes,
           summary.complete_cycle, retired, cycle);
  if (summary.status != aqf_pkg::FlashProgramFail || summary.fail_planes != summary_planes ||
      summary.planes != (data_planes | summary_planes)) begin
    error("case not reached: the summary program did not fail on plane 0 alone with plane 1 placed");
    reached = 1'b0;
  end
  if ((retired & data_bit) != '0) begin
    error("case not reached: the block of the data fail read retired before the summary fail was seen completed");
    reached = 1'b0;
  end
  if (!reached) finish_test();

  // Both blocks retired with no live unit left in them
  for (int n = 0; n < SettleRetirePolls && retired_at < 0; n++) begin
    err_retired(superblock, retired);
    if ((retired & (data_bit | summary_bit)) == (data_bit | summary_bit)) retired_at = cycle;
    else wait_cycles(500);
  end
  if (retired_at < 0)
    error($sformatf("superblock %0d retired bitmap %b, blocks of die %0d planes 0 and 1 expected",
                    superblock, retired, fail_die));
  settle_count_on_block(fail_die, 1, superblock, on_data, left_data);
  settle_count_on_block(fail_die, 0, superblock, on_summary, left_summary);
  $display("summary_fails_itself: retired bitmap %b by cycle %0d, live LPNs still mapped into plane 1 %0d of %0d, plane 0 %0d of %0d",
           retired, retired_at, left_data, on_data.size(), left_summary, on_summary.size());
  err_traffic_end();

  // Log records of both fails and none for a missing summary
  err_read_log();
  if (settle_find_record(aqf_pkg::ErrProgramFail, fail_die, int'(data_planes), superblock,
                         data_page) < 0)
    error($sformatf("no program fail record for die %0d planes %b superblock %0d page %0d",
                    fail_die, data_planes, superblock, data_page));
  if (settle_find_record(aqf_pkg::ErrProgramFail, fail_die, int'(summary_planes), superblock,
                         aqf_pkg::SummaryPage) < 0)
    error($sformatf("no program fail record for die %0d planes %b superblock %0d page %0d",
                    fail_die, summary_planes, superblock, aqf_pkg::SummaryPage));
  settle_no_summary_lost(0);
  checked = err_records.size();

  // Every written LPN reads back, then the invariants
  err_send(aqf_pkg::HostFlush, 0, 1);
  err_wait_mine();
  for (longint lpn = 0; lpn <= write_last; lpn += 32) err_send(aqf_pkg::HostRead, lpn, 32);
  err_wait_mine();
  err_finish(aqf_pkg::LogicalUnits);
  settle_no_summary_lost(checked);
endtask

`ifndef AQF_VARIANT_C

// Completions by tag, without the reference model, because writes may end
// in internal error once free space runs out after a fatal error
class settle_cpl_watch extends aqf_tb_pkg::aqf_observer;
  bit     in_flight[int];
  int     accepted;
  int     completed;
  int     status_count[8];
  int     status_of[int];
  longint complete_at[int];
  longint last_complete;

  virtual function void on_accept(aqf_pkg::host_cmd_t cmd, longint cycle);
    if (in_flight.exists(int'(cmd.tag)))
      aqf_tb_pkg::tb_error($sformatf("tag %0d accepted while in flight", cmd.tag));
    in_flight[int'(cmd.tag)] = 1'b1;
    status_of.delete(int'(cmd.tag));
    complete_at.delete(int'(cmd.tag));
    accepted++;
  endfunction

  virtual function void on_complete(aqf_pkg::host_cpl_t cpl, longint cycle);
    if (!in_flight.exists(int'(cpl.tag))) begin
      aqf_tb_pkg::tb_error($sformatf("cycle %0d: completion of tag %0d, which is not in flight",
                                     cycle, cpl.tag));
      return;
    end
    in_flight.delete(int'(cpl.tag));
    status_of[int'(cpl.tag)] = int'(cpl.status);
    complete_at[int'(cpl.tag)] = cycle;
    status_count[int'(cpl.status)]++;
    completed++;
    last_complete = cycle;
  endfunction
endclass

settle_cpl_watch settle_cpls;

task automatic settle_send(aqf_pkg::host_op_e op, longint lpn, int length, output int tag);
  aqf_pkg::host_cmd_t cmd;
  aqf_pkg::tag_t free_tag;
  host.alloc_tag(free_tag);
  tag = int'(free_tag);
  cmd = '0;
  cmd.op = op;
  cmd.tag = free_tag;
  cmd.lpn = aqf_pkg::host_lpn_t'(lpn);
  cmd.length = aqf_pkg::length_t'(length);
  host.send(cmd);
endtask

// Write handles held by the buffer model that belong to no command still
// waiting at the port
function automatic int settle_write_handles_held();
  bit queued[int];
  int held = 0;
  foreach (host.handle_lists[c]) foreach (host.handle_lists[c][h]) queued[host.handle_lists[c][h]] = 1'b1;
  for (int h = 0; h < aqf_tb_pkg::buffers.size; h++)
    if (aqf_tb_pkg::buffers.state[h] == aqf_tb_pkg::HandleWrite && !queued.exists(h)) held++;
  return held;
endfunction

// Three quarters of the logical space written, then single-unit overwrites
// until GC collects, with AXI_RETRY_LIMIT 0 at the end
task automatic settle_fatal_fill(string name, longint span, int overwrites);
  logic [31:0] gc_status;
  logic [31:0] free_count;
  int tag;
  for (longint lpn = 0; lpn < span; lpn += 32) settle_send(aqf_pkg::HostWrite, lpn, 32, tag);
  host.wait_done();
  for (int i = 0; i < overwrites; i++)
    settle_send(aqf_pkg::HostWrite, $urandom_range(0, int'(span) - 1), 1, tag);
  host.wait_done();
  apb_read_value(AxiRegGcStatus, gc_status);
  apb_read_value(aqf_tb_pkg::RegFreeCount, free_count);
  $display("%s: fill done at cycle %0d, free count %0d, GC_STATUS %0d", name, cycle, free_count,
           gc_status);
  axi_set_limit(0);
endtask

// A fatal AXI error with the drive near full and writes queued
//
// Three quarters of the logical space is written, then single-unit
// overwrites run until GC collects. With AXI_RETRY_LIMIT 0, 100 writes of
// 32 units are accepted, then a read of the last map line of the logical
// space, which no command has touched, is answered SLVERR, and 150 more
// writes are queued behind it. GC stops for good at the fatal error, so free
// space runs out under the accepted writes. Each accepted command must
// still get exactly one completion, pass or internal error, within
// SettleFatalBound cycles, and every write handle of an accepted command
// must come back.
localparam longint SettleFatalBound = 400_000;
localparam int SettleFatalFirst = 100;
localparam int SettleFatalLater = 150;

task automatic test_edge_axi_fatal_full();
  longint span = (longint'(aqf_pkg::LogicalUnits) * 3 / 4) / 32 * 32;
  longint missing_lpn = longint'(aqf_pkg::LogicalUnits) - aqf_pkg::MapLineEntries;
  longint start;
  longint fatal_seen = -1;
  longint last_collecting = -1;
  longint settled_at = -1;
  logic [31:0] status;
  logic [31:0] gc_status;
  logic [31:0] free_count;
  int read_tag;
  int tag;
  int overwrites = 3000;
  int held;
  int ready_high = 0;
  int unaccepted;
  bit watch_ready = 1'b0;

  void'($value$plusargs("overwrites=%d", overwrites));
  settle_cpls = new();
  add_observer(settle_cpls);
  dram.keep_log = 1'b1;
  bring_up(1'b0);
  apb.apb_write(aqf_tb_pkg::RegIrqMask, 32'h1F);
  $display("axi_fatal_full: %0d logical units, LPNs 0 to %0d written, missing line at LPN %0d",
           aqf_pkg::LogicalUnits, span - 1, missing_lpn);

  settle_fatal_fill("axi_fatal_full", span, overwrites);

  // Writes accepted and queued, then the read of the failing line
  for (int i = 0; i < SettleFatalFirst; i++)
    settle_send(aqf_pkg::HostWrite, $urandom_range(0, int'(span / 32) - 1) * 32, 32, tag);
  start = cycle;
  while (host.queued != 0 && cycle - start < 400_000) begin
    wait_cycles(500);
    apb_read_value(AxiRegGcStatus, gc_status);
    if (gc_status[0]) last_collecting = cycle;
  end
  if (host.queued != 0) error($sformatf("%0d of the first writes not accepted by cycle %0d",
                                        host.queued, cycle));
  // The driver offers a command on one cycle in twenty from here on, so
  // that most of the later writes still wait at the port when the read's
  // answer makes the error fatal
  dram.error_resp = EdgeSlverr;
  dram.fail_line(1'b0, axi_line_addr(missing_lpn), -1);
  settle_send(aqf_pkg::HostRead, missing_lpn, 1, read_tag);
  host.idle_percent = 95;
  for (int i = 0; i < SettleFatalLater; i++)
    settle_send(aqf_pkg::HostWrite, $urandom_range(0, int'(span / 32) - 1) * 32, 32, tag);

  // The fatal error
  start = cycle;
  while (fatal_seen < 0 && cycle - start < 200_000) begin
    apb_read_value(aqf_tb_pkg::RegStatus, status);
    apb_read_value(AxiRegGcStatus, gc_status);
    if (gc_status[0]) last_collecting = cycle;
    if (status[SettleStatusFatal]) fatal_seen = cycle;
    else wait_cycles(100);
  end
  if (fatal_seen < 0) begin
    error("STATUS.FATAL never set after the SLVERR with AXI_RETRY_LIMIT 0");
    finish_test();
  end
  fork
    forever begin
      @(negedge clk);
      if (dut.host_cmd_ready_o) ready_high++;
    end
  join_none
  apb_read_value(aqf_tb_pkg::RegFreeCount, free_count);
  $display("axi_fatal_full: STATUS 0x%0h at cycle %0d, GC last seen collecting at %0d, free count %0d, %0d accepted and %0d in flight, %0d queued",
           status, fatal_seen, last_collecting, free_count, settle_cpls.accepted,
           settle_cpls.in_flight.num(), host.queued);
  if (last_collecting < 0 || last_collecting < fatal_seen - 20_000)
    error("case not reached: GC was not collecting in the 20,000 cycles before the fatal error");
  if (host.queued == 0) error("case not reached: no write was queued at the port at the fatal error");
  if (status[aqf_tb_pkg::StatusHostOpen]) error("STATUS.HOST_OPEN reads 1 after the fatal error");

  // Every accepted command completes, and its write handles come back
  start = cycle;
  while (settled_at < 0 && cycle - start < SettleFatalBound) begin
    wait_cycles(1000);
    if (settle_cpls.in_flight.num() == 0 && settle_write_handles_held() == 0) settled_at = cycle;
  end
  held = settle_write_handles_held();
  unaccepted = host.queued;
  apb_read_value(aqf_tb_pkg::RegStatus, status);
  apb_read_value(AxiRegGcStatus, gc_status);
  apb_read_value(aqf_tb_pkg::RegFreeCount, free_count);
  $display("axi_fatal_full: at cycle %0d, %0d accepted, %0d completed (%0d pass, %0d internal error, %0d other), %0d still in flight, %0d write handles held, %0d left unaccepted",
           cycle, settle_cpls.accepted, settle_cpls.completed, settle_cpls.status_count[0],
           settle_cpls.status_count[4], settle_cpls.completed - settle_cpls.status_count[0] -
           settle_cpls.status_count[4], settle_cpls.in_flight.num(), held, unaccepted);
  $display("axi_fatal_full: STATUS 0x%0h, GC_STATUS %0d, free count %0d, last completion at cycle %0d",
           status, gc_status, free_count, settle_cpls.last_complete);
  if (settle_cpls.in_flight.num() != 0)
    error($sformatf("%0d accepted commands without a completion %0d cycles after the fatal error",
                    settle_cpls.in_flight.num(), cycle - fatal_seen));
  if (held != 0)
    error($sformatf("%0d write handles of accepted commands not released %0d cycles after the fatal error",
                    held, cycle - fatal_seen));
  for (int s = 0; s < 8; s++)
    if (s != int'(aqf_pkg::CplOk) && s != int'(aqf_pkg::CplInternalError) &&
        settle_cpls.status_count[s] != 0)
      error($sformatf("%0d commands completed with status %0d", settle_cpls.status_count[s], s));
  if (!settle_cpls.status_of.exists(read_tag) ||
      settle_cpls.status_of[read_tag] != int'(aqf_pkg::CplInternalError))
    error("the read of the failing line did not complete with internal error");
  if (!status[SettleStatusFatal]) error("STATUS.FATAL reads 0 at the end");
  if (status[aqf_tb_pkg::StatusHostOpen]) error("STATUS.HOST_OPEN reads 1 at the end");
  if (ready_high != 0)
    error($sformatf("host_cmd_ready_o high on %0d cycles after the fatal error", ready_high));
endtask

// The quiesced state against MAP_* accesses
//
// Writes with 10% reads over LPNs 0 to 2999 run until GC collects. With
// GC_START and GC_STOP at their largest, only the quiesce holds GC back.
// After the quiesce, a MAP_* read of a line that is not cached and one of
// the same line, now cached, are made, each followed by SettleQuietCycles
// idle cycles, and the invariants are checked through the back door and
// TBL_*. STATUS.QUIESCED must read 1 and no flash read or program may be
// issued until the next host command.
localparam int SettleQuiesceSpan = 3000;

task automatic settle_expect_quiesced(string what, longint since);
  logic [31:0] status;
  int reads;
  int programs;
  apb_read_value(aqf_tb_pkg::RegStatus, status);
  void'(settle_reads_programs_after(since, reads, programs));
  $display("quiesce_map_window: %s at cycle %0d, STATUS 0x%0h, %0d reads and %0d programs since the quiesce",
           what, cycle, status, reads, programs);
  if (!status[SettleStatusQuiesced]) error($sformatf("STATUS.QUIESCED reads 0 %s", what));
  if (reads + programs != 0) begin
    error($sformatf("%0d flash reads and %0d programs issued in the quiesced state, by %s", reads,
                    programs, what));
    settle_show_ops_after(since, 5);
  end
endtask

// Writes CMD.QUIESCE and polls CMD until the bit clears
task automatic settle_quiesce(output longint done_at);
  logic [31:0] value;
  longint start = cycle;
  apb.apb_write(aqf_tb_pkg::RegCmd, 32'd1 << aqf_tb_pkg::CmdQuiesce);
  do begin
    apb_read_value(aqf_tb_pkg::RegCmd, value);
    if (value[aqf_tb_pkg::CmdQuiesce]) wait_cycles(100);
  end while (value[aqf_tb_pkg::CmdQuiesce] && cycle - start < 1_000_000);
  if (value[aqf_tb_pkg::CmdQuiesce]) begin
    error("CMD.QUIESCE still set 1,000,000 cycles after it was written");
    finish_test();
  end
  done_at = cycle;
endtask

task automatic test_quiesce_map_window();
  longint miss_lpn = longint'(aqf_pkg::LogicalUnits) - aqf_pkg::MapLineEntries;
  longint start;
  longint quiesced_at;
  longint host_at;
  longint gc_read_at = -1;
  logic [31:0] value;
  aqf_pkg::map_entry_t entry;
  int batches = 0;

  ref_start("small");
  ref_bring_up(1'b0);
  rand_read_percent = 10;
  rand_write_percent = 90;
  rand_trim_percent = 0;
  do begin
    random_traffic(100, 0, SettleQuiesceSpan);
    batches++;
    apb_read_value(AxiRegGcStatus, value);
  end while (!value[0] && batches < 200);
  $display("quiesce_map_window: GC_STATUS %0d after %0d batches of 100 commands, cycle %0d",
           value[0], batches, cycle);
  if (!value[0]) error("case not reached: GC never collected");

  apb.apb_write(aqf_tb_pkg::RegGcStart, 32'hFFFF);
  apb.apb_write(aqf_tb_pkg::RegGcStop, 32'hFFFF);
  host.wait_done();
  send_op(aqf_pkg::HostFlush, 0, 1);
  host.wait_done();

  // A MAP_* read that misses
  settle_quiesce(quiesced_at);
  settle_expect_quiesced("after CMD.QUIESCE cleared", quiesced_at);
  wait_cycles(5000);
  settle_expect_quiesced("after 5,000 idle cycles", quiesced_at);
  err_map_read(miss_lpn, entry);
  $display("quiesce_map_window: MAP_DATA 0x%08h for LPN %0d, not cached", entry, miss_lpn);
  if (entry != aqf_pkg::MapUnmapped)
    error($sformatf("MAP_DATA 0x%08h for LPN %0d, never written", entry, miss_lpn));
  settle_expect_quiesced("after a MAP_* read of a line not cached", quiesced_at);
  wait_cycles(SettleQuietCycles);
  settle_expect_quiesced("20,000 cycles after the MAP_* read that missed", quiesced_at);

  // A MAP_* read of the same line, now cached, from a fresh quiesce
  settle_quiesce(quiesced_at);
  err_map_read(miss_lpn + 1, entry);
  settle_expect_quiesced("after a MAP_* read of a cached line", quiesced_at);
  wait_cycles(SettleQuietCycles);
  settle_expect_quiesced("20,000 cycles after the MAP_* read that hit", quiesced_at);

  // Map and valid counts agree while quiesced
  settle_quiesce(quiesced_at);
  check_invariants(SettleQuiesceSpan);
  settle_expect_quiesced("after the invariant checks", quiesced_at);

  // The next host command ends the state and GC goes on
  send_op(aqf_pkg::HostRead, 0, 1);
  host_at = cycle;
  host.wait_done();
  apb_read_value(aqf_tb_pkg::RegStatus, value);
  if (value[SettleStatusQuiesced])
    error($sformatf("STATUS 0x%0h after a host command ended the quiesced state", value));
  start = cycle;
  while (gc_read_at < 0 && cycle - start < 200_000) begin
    wait_cycles(500);
    foreach (aqf_tb_pkg::flash.log[i])
      if (aqf_tb_pkg::flash.log[i].op == aqf_pkg::FlashRead && !aqf_tb_pkg::flash.log[i].to_host &&
          aqf_tb_pkg::flash.log[i].issue_cycle > host_at && gc_read_at < 0)
        gc_read_at = aqf_tb_pkg::flash.log[i].issue_cycle;
  end
  $display("quiesce_map_window: host command at cycle %0d, STATUS 0x%0h, first GC read at cycle %0d",
           host_at, value, gc_read_at);
  if (gc_read_at < 0) error("GC issued no read in 200,000 cycles after the host command");
  apb.apb_write(aqf_tb_pkg::RegGcStart, aqf_pkg::DefaultGcStart);
  apb.apb_write(aqf_tb_pkg::RegGcStop, aqf_pkg::DefaultGcStop);
  ref_finish();
endtask

`else

// The quiesced state after map-program fails (/C)
//
// Rounds of 100 commands (two thirds writes, one third reads, 1 to 5 units)
// over the whole logical space make the segment cache write translation
// pages back, and each map-stream program fails on one plane at a chance of
// one in +map_fail_odds, up to +map_fail_max such fails. The small build's
// map superblock has only eight blocks, so more random fails would soon
// take most of it. After each round the traffic drains, a flush is sent
// and the block is quiesced. The first map program issued during the
// quiesce onto a block that holds the current copy of a translation page on
// an earlier word line fails on that plane, so the block needs a scrub
// before it can be retired. Rounds go on until such a fail has happened in
// a quiesce. Then every failed block must be retired, and STATUS.QUIESCED
// must hold with no flash read or program for SettleQuietCycles cycles.
localparam int SettleMapRoundsMax = 12;

bit settle_map_fail_stop;
bit settle_late_armed;
bit settle_map_fail_next;
int settle_map_fails;
err_op_t settle_map_directed;

function automatic bit settle_is_map_program(err_op_t op);
  if (op.op != aqf_pkg::FlashProgram) return 1'b0;
  foreach (op.beats[b])
    if (op.beats[b].lpn[31] && op.beats[b].lpn != aqf_pkg::PadLpn) return 1'b1;
  return 1'b0;
endfunction

// A plane of the program whose block holds the current copy of a
// translation page on an earlier word line, from the map monitor
function automatic aqf_pkg::plane_mask_t settle_live_map_planes(err_op_t op);
  aqf_pkg::plane_mask_t planes = '0;
  if (op.page < aqf_pkg::PagesPerWordline) return planes;
  foreach (mapc_location[page]) begin
    aqf_pkg::pua_t pua = aqf_pkg::entry_to_pua(mapc_location[page]);
    if (int'(pua.superblock) == op.block && int'(pua.die) == op.die && int'(pua.page) < op.page &&
        op.planes[pua.plane] && planes == '0)
      planes[pua.plane] = 1'b1;
  end
  return planes;
endfunction

task automatic settle_map_fail_start(int odds, int most);
  settle_map_fail_stop = 1'b0;
  settle_map_fail_next = 1'b0;
  settle_map_fails = 0;
  settle_map_directed = null;
  fork
    begin
      int scanned = aqf_tb_pkg::flash.log.size();
      while (!settle_map_fail_stop) begin
        @(posedge clk);
        while (scanned < aqf_tb_pkg::flash.log.size()) begin
          err_op_t op = aqf_tb_pkg::flash.log[scanned];
          aqf_pkg::plane_mask_t planes = '0;
          bit directed = 1'b0;
          scanned++;
          if (op.finished || !settle_is_map_program(op)) continue;
          if (settle_map_fail_next) begin
            planes = settle_live_map_planes(op);
            directed = planes != '0;
          end
          if (!directed) begin
            if (settle_late_armed || settle_map_fails >= most ||
                $urandom_range(0, odds - 1) != 0)
              continue;
            foreach (op.beats[b]) begin
              int page_offset;
              int plane;
              int unit;
              aqf_tb_pkg::program_unit_place(op.planes, b, page_offset, plane, unit);
              if (op.beats[b].lpn[31] && op.beats[b].lpn != aqf_pkg::PadLpn && planes == '0)
                planes[plane] = 1'b1;
            end
            settle_map_fails++;
          end else begin
            settle_map_fail_next = 1'b0;
            settle_map_directed = op;
          end
          aqf_tb_pkg::flash.inject_program_fail(op.die, op.block, op.page, planes);
          $display("%s map program fail armed on die %0d superblock %0d page %0d planes %b at cycle %0d",
                   directed ? "directed" : "random", op.die, op.block, op.page, planes, cycle);
        end
      end
    end
  join_none
endtask

task automatic test_mapc_quiesce_fail();
  longint start;
  longint quiesce_at;
  longint quiesced_at;
  logic [31:0] value;
  aqf_pkg::block_mask_t retired;
  int odds = 6;
  int most = 2;
  int rounds = 0;
  int reads;
  int programs;
  int failed_programs = 0;
  int unretired = 0;

  void'($value$plusargs("map_fail_odds=%d", odds));
  void'($value$plusargs("map_fail_max=%d", most));
  ref_start("small");
  ref_bring_up(1'b0);
  apb.apb_write(aqf_tb_pkg::RegPadTimeout, 32'd1500);
  settle_map_fail_start(odds, most);

  // Rounds of traffic, each drained, flushed and quiesced
  do begin
    for (int i = 0; i < 100; i++) begin
      int length = $urandom_range(1, 5);
      longint lpn = $urandom_range(0, int'(aqf_pkg::LogicalUnits) - length);
      send_op(($urandom_range(0, 2) == 0) ? aqf_pkg::HostRead : aqf_pkg::HostWrite, lpn, length);
    end
    host.wait_done();
    send_op(aqf_pkg::HostFlush, 0, 1);
    host.wait_done();
    rounds++;
    settle_map_fail_next = 1'b1;
    quiesce_at = cycle;
    apb.apb_write(aqf_tb_pkg::RegCmd, 32'd1 << aqf_tb_pkg::CmdQuiesce);
    start = cycle;
    do begin
      apb_read_value(aqf_tb_pkg::RegCmd, value);
      if (value[aqf_tb_pkg::CmdQuiesce]) wait_cycles(100);
    end while (value[aqf_tb_pkg::CmdQuiesce] && cycle - start < 2_000_000);
    quiesced_at = cycle;
    settle_map_fail_next = 1'b0;
    if (value[aqf_tb_pkg::CmdQuiesce]) begin
      error($sformatf("CMD.QUIESCE still set 2,000,000 cycles after it was written in round %0d",
                      rounds));
      finish_test();
    end
    $display("mapc_quiesce_fail: round %0d, quiesce written at cycle %0d, CMD.QUIESCE clear at %0d, %0d random fails, directed fail %0s",
             rounds, quiesce_at, quiesced_at, settle_map_fails,
             settle_map_directed == null ? "not yet" : "armed");
  end while (settle_map_directed == null && rounds < SettleMapRoundsMax);
  settle_map_fail_stop = 1'b1;
  if (settle_map_directed == null) begin
    error($sformatf("case not reached: no map program onto a block with a live translation page was issued during %0d quiesces",
                    rounds));
    finish_test();
  end
  apb_read_value(aqf_tb_pkg::RegStatus, value);
  $display("mapc_quiesce_fail: directed fail on die %0d superblock %0d page %0d completed %s at cycle %0d, STATUS 0x%0h after the quiesce",
           settle_map_directed.die, settle_map_directed.block, settle_map_directed.page,
           settle_map_directed.status.name(), settle_map_directed.complete_cycle, value);
  if (!value[SettleStatusQuiesced]) error("STATUS.QUIESCED reads 0 after CMD.QUIESCE cleared");

  // Every failed block is retired
  foreach (aqf_tb_pkg::flash.log[i]) begin
    err_op_t op = aqf_tb_pkg::flash.log[i];
    aqf_pkg::block_mask_t bits;
    if (op.op != aqf_pkg::FlashProgram || op.status != aqf_pkg::FlashProgramFail) continue;
    failed_programs++;
    bits = aqf_pkg::block_mask_t'(op.fail_planes) << (op.die * aqf_pkg::Planes);
    err_retired(op.block, retired);
    if ((retired & bits) != bits) begin
      unretired++;
      error($sformatf("failed block of die %0d planes %b superblock %0d (fail at cycle %0d) not retired at the quiesce",
                      op.die, op.fail_planes, op.block, op.complete_cycle));
    end
  end
  $display("mapc_quiesce_fail: %0d program fails, %0d of their blocks not retired", failed_programs,
           unretired);

  // The state holds with no host command
  for (int n = 0; n < int'(SettleQuietCycles / 1000); n++) begin
    wait_cycles(1000);
    apb_read_value(aqf_tb_pkg::RegStatus, value);
    if (!value[SettleStatusQuiesced]) begin
      error($sformatf("STATUS 0x%0h at cycle %0d, %0d cycles after the quiesce, with no host command",
                      value, cycle, cycle - quiesced_at));
      break;
    end
  end
  void'(settle_reads_programs_after(quiesced_at, reads, programs));
  $display("mapc_quiesce_fail: STATUS 0x%0h at cycle %0d, %0d reads and %0d programs since the quiesce",
           value, cycle, reads, programs);
  if (reads + programs != 0) begin
    error($sformatf("%0d flash reads and %0d programs issued in the quiesced state", reads,
                    programs));
    settle_show_ops_after(quiesced_at, 5);
  end
  check_invariants(aqf_pkg::LogicalUnits);
  ref_finish();
endtask

// A quiesce reached while a failed map block is still in hand (/C)
//
// Rounds of 100 commands (two thirds writes, one third reads, 1 to 5 units)
// over the whole logical space make the segment cache write translation
// pages back, with random map-program fails as in mapc_quiesce_fail. Each
// round is drained, flushed and quiesced. A quiesce pads every write-back
// into a program of its own, so the program holds one translation page and
// its other plane holds only pads. The first such program whose pad-only
// plane holds, lower in the same block, the current copy of a translation
// page fails on that plane. After a round that leaves a copy on plane 1,
// up to SettleLateSteps one-unit writes to the other pages, each flushed
// and quiesced, walk the map stream's programs round the dies to that
// copy's block. Nothing is written again, so the failed block
// is all that is left to do, and its scrub has a live page to move. The
// program is held at its end until every other flash operation has been
// done for SettleLateSettle cycles, so its fail completion is the last
// event before the quiesce can be reached.
localparam int SettleLateRounds = 30;
localparam int SettleLateSteps = 8;
localparam int SettleLateSettle = 3000;
localparam int SettleLateWindowSteps = 20;

err_op_t settle_late;
aqf_pkg::plane_mask_t settle_late_planes;
int settle_quiesce_after = -1;

// Planes of a map program that hold only pads and also hold, lower in the
// same block, the current copy of a translation page that no program in
// flight writes again
function automatic aqf_pkg::plane_mask_t settle_pad_live_planes(err_op_t op);
  aqf_pkg::plane_mask_t carries = '0;
  aqf_pkg::plane_mask_t planes = '0;
  if (op.page == aqf_pkg::SummaryPage) return planes;
  foreach (op.beats[b]) begin
    int page_offset;
    int plane;
    int unit;
    aqf_tb_pkg::program_unit_place(op.planes, b, page_offset, plane, unit);
    if (mapc_page_of_spare(op.beats[b].lpn) >= 0) carries[plane] = 1'b1;
  end
  foreach (mapc_location[page]) begin
    aqf_pkg::pua_t pua = aqf_pkg::entry_to_pua(mapc_location[page]);
    bit moving = 1'b0;
    foreach (mapc_inflight[i]) if (mapc_holds_page(mapc_inflight[i], page)) moving = 1'b1;
    if (int'(pua.superblock) == op.block && int'(pua.die) == op.die && int'(pua.page) < op.page &&
        op.planes[pua.plane] && !carries[pua.plane] && !moving && planes == '0)
      planes[pua.plane] = 1'b1;
  end
  return planes;
endfunction

// A translation page whose current copy lies on a plane other than plane 0
// of the superblock the map stream last programmed, the given one first,
// or -1
function automatic int settle_later_plane_page(int prefer);
  int open_block = -1;
  int found = -1;
  for (int i = aqf_tb_pkg::flash.log.size() - 1; i >= 0 && open_block < 0; i--)
    if (settle_is_map_program(aqf_tb_pkg::flash.log[i]))
      open_block = aqf_tb_pkg::flash.log[i].block;
  foreach (mapc_location[page]) begin
    aqf_pkg::pua_t pua = aqf_pkg::entry_to_pua(mapc_location[page]);
    if (pua.plane == 0 || int'(pua.superblock) != open_block) continue;
    if (found < 0 || page == prefer) found = page;
  end
  return found;
endfunction

task automatic settle_late_watch();
  settle_late_armed = 1'b0;
  settle_late = null;
  fork
    begin
      int scanned = aqf_tb_pkg::flash.log.size();
      forever begin
        @(posedge clk);
        while (scanned < aqf_tb_pkg::flash.log.size()) begin
          err_op_t op = aqf_tb_pkg::flash.log[scanned];
          aqf_pkg::plane_mask_t planes;
          scanned++;
          if (!settle_late_armed || settle_late != null || op.finished ||
              !settle_is_map_program(op))
            continue;
          planes = settle_pad_live_planes(op);
          if (planes == '0) continue;
          op.hold_end = 1'b1;
          aqf_tb_pkg::flash.inject_program_fail(op.die, op.block, op.page, planes);
          settle_late = op;
          settle_late_planes = planes;
          $display("mapc_quiesce_failed_block: map program on die %0d superblock %0d page %0d held, fail armed on pad-only planes %b at cycle %0d",
                   op.die, op.block, op.page, planes, cycle);
        end
      end
    end
  join_none
endtask

// True while a flash operation other than the held one is unfinished
function automatic bit settle_others_busy(ref int first_open, input err_op_t held);
  while (first_open < aqf_tb_pkg::flash.log.size() && aqf_tb_pkg::flash.log[first_open].finished)
    first_open++;
  for (int i = first_open; i < aqf_tb_pkg::flash.log.size(); i++)
    if (!aqf_tb_pkg::flash.log[i].finished && aqf_tb_pkg::flash.log[i] != held) return 1'b1;
  return 1'b0;
endfunction

// Writes CMD.QUIESCE and polls STATUS until QUIESCED reads 1. The held
// program is let go once the rest of the flash has been idle for a while.
task automatic settle_late_quiesce(output longint quiesce_at, output longint quiesced_at,
                                   output aqf_pkg::block_mask_t retired_at_release);
  logic [31:0] status;
  int first_open = 0;
  longint idle_since = -1;
  longint start;
  longint read_at;

  retired_at_release = '0;
  settle_late_armed = settle_quiesce_after < 0;
  quiesce_at = cycle;
  apb.apb_write(aqf_tb_pkg::RegCmd, 32'd1 << aqf_tb_pkg::CmdQuiesce);
  if (settle_late != null && settle_late.complete_cycle != 0) begin
    err_retired(settle_late.block, retired_at_release);
    $display("mapc_quiesce_failed_block: CMD.QUIESCE written %0d cycles after the fail completion, retired bitmap %b",
             quiesce_at - settle_late.complete_cycle, retired_at_release);
  end
  start = cycle;
  do begin
    if (settle_late != null && settle_late.hold_end && settle_late.holding) begin
      if (settle_others_busy(first_open, settle_late)) idle_since = -1;
      else if (idle_since < 0) idle_since = cycle;
      if (idle_since >= 0 && cycle - idle_since >= SettleLateSettle) begin
        err_retired(settle_late.block, retired_at_release);
        $display("mapc_quiesce_failed_block: held program released at cycle %0d, retired bitmap %b",
                 cycle, retired_at_release);
        settle_late.hold_end = 1'b0;
      end
    end
    read_at = cycle;
    apb_read_value(aqf_tb_pkg::RegStatus, status);
    if (!status[SettleStatusQuiesced]) wait_cycles(20);
  end while (!status[SettleStatusQuiesced] && cycle - start < 2_000_000);
  quiesced_at = read_at;
  settle_late_armed = 1'b0;
  if (!status[SettleStatusQuiesced]) begin
    error("STATUS.QUIESCED still 0 2,000,000 cycles after CMD.QUIESCE was written");
    if (settle_late != null) begin
      aqf_pkg::block_mask_t retired;
      err_retired(settle_late.block, retired);
      $display("mapc_quiesce_failed_block: failed program on die %0d superblock %0d page %0d ended %s at cycle %0d, retired bitmap %b",
               settle_late.die, settle_late.block, settle_late.page, settle_late.status.name(),
               settle_late.complete_cycle, retired);
    end
    finish_test();
  end
endtask

// MAP_* reads made in the quiesced state, from GO written to GO clear
longint settle_window_from[$];
longint settle_window_to[$];

task automatic settle_window_map_read(longint unsigned lpn, output aqf_pkg::map_entry_t entry);
  settle_window_from.push_back(cycle);
  err_map_read(lpn, entry);
  settle_window_to.push_back(cycle);
endtask

// A read of the current copy of a translation page made during a MAP_*
// read, which loads the segment on a miss
function automatic bit settle_is_window_load(err_op_t op);
  bit programmed;
  longint token;
  logic [31:0] lpn;
  logic [47:0] seq;
  int page;
  aqf_pkg::pua_t pua;
  bit during = 1'b0;
  if (op.op != aqf_pkg::FlashRead || op.to_host) return 1'b0;
  foreach (settle_window_from[i])
    if (op.issue_cycle >= settle_window_from[i] && op.issue_cycle <= settle_window_to[i])
      during = 1'b1;
  if (!during) return 1'b0;
  void'(aqf_tb_pkg::flash.get_unit(op.die, $clog2(op.planes), op.block, op.page, op.unit,
                                   programmed, token, lpn, seq));
  page = mapc_page_of_spare(lpn);
  if (page < 0 || !mapc_location.exists(page)) return 1'b0;
  pua = aqf_pkg::entry_to_pua(mapc_location[page]);
  return int'(pua.die) == op.die && int'(pua.superblock) == op.block &&
         int'(pua.page) == op.page && op.planes[pua.plane];
endfunction

// Flash operations issued after a cycle. Segment loads of MAP_* reads are
// left out, and so are erases of superblocks whose valid count reads 0,
// because a collected victim may be erased late.
task automatic settle_count_ops_after(longint after, output int count);
  count = 0;
  foreach (aqf_tb_pkg::flash.log[i]) begin
    err_op_t op = aqf_tb_pkg::flash.log[i];
    if (op.issue_cycle <= after || settle_is_window_load(op)) continue;
    if (op.op == aqf_pkg::FlashErase) begin
      int unsigned valid;
      read_valid_count(op.block, valid);
      if (valid == 0) continue;
    end
    count++;
    if (count <= 5)
      $display("  %s die %0d superblock %0d page %0d unit %0d planes %b issued at cycle %0d",
               op.op.name(), op.die, op.block, op.page, op.unit, op.planes, op.issue_cycle);
  end
endtask

task automatic settle_expect_still_quiesced(string what, longint quiesced_at);
  logic [31:0] status;
  int count;
  apb_read_value(aqf_tb_pkg::RegStatus, status);
  if (!status[SettleStatusQuiesced])
    error($sformatf("STATUS 0x%0h %s, %0d cycles after QUIESCED first read 1, with no host command",
                    status, what, cycle - quiesced_at));
  settle_count_ops_after(quiesced_at, count);
  if (count != 0)
    error($sformatf("%0d flash operations issued in the quiesced state, by %s", count, what));
endtask

// With +quiesce_after, the write-back comes from an eviction instead. The
// other segments are read so that the written one leaves the cache, and
// its program, padded by the pad timer, is held. It is let go once the rest
// of the flash is idle, and CMD.QUIESCE is written that many cycles after
// its fail completion. Without such a program the step quiesces as usual.
task automatic settle_evict_then_quiesce(longint written, output longint quiesce_at,
                                         output longint quiesced_at,
                                         output aqf_pkg::block_mask_t retired);
  int first_open = 0;
  longint idle_since = -1;
  longint start;
  int written_segment = int'(written / aqf_pkg::EntriesPerHandle);

  for (int segment = 0; segment < mapc_segments(); segment++)
    if (segment != written_segment)
      send_op(aqf_pkg::HostRead, mapc_segment_lpn(segment, $urandom_range(0, 1023)), 1);
  host.wait_done();
  send_op(aqf_pkg::HostFlush, 0, 1);
  host.wait_done();
  settle_late_armed = 1'b1;
  start = cycle;
  while (cycle - start < 4 * SettleLateSettle && settle_late == null) wait_cycles(20);
  settle_late_armed = 1'b0;
  if (settle_late != null) begin
    start = cycle;
    while (cycle - start < 200_000 && (idle_since < 0 || cycle - idle_since < SettleLateSettle)) begin
      wait_cycles(20);
      if (!settle_late.holding || settle_others_busy(first_open, settle_late)) idle_since = -1;
      else if (idle_since < 0) idle_since = cycle;
    end
    $display("mapc_quiesce_failed_block: held program released at cycle %0d", cycle);
    settle_late.hold_end = 1'b0;
    err_wait_complete(settle_late);
    wait_cycles(settle_quiesce_after);
  end
  settle_late_quiesce(quiesce_at, quiesced_at, retired);
endtask

task automatic test_mapc_quiesce_failed_block();
  logic [31:0] value;
  longint quiesce_at;
  longint quiesced_at;
  longint host_at;
  aqf_pkg::block_mask_t retired;
  aqf_pkg::block_mask_t retired_at_release;
  aqf_pkg::block_mask_t late_bits;
  int odds = 6;
  int most = 1;
  int rounds = 0;
  int rounds_max = SettleLateRounds;
  int kept;
  int failed_programs = 0;
  int count;

  void'($value$plusargs("map_fail_odds=%d", odds));
  void'($value$plusargs("map_fail_max=%d", most));
  void'($value$plusargs("rounds=%d", rounds_max));
  void'($value$plusargs("quiesce_after=%d", settle_quiesce_after));
  ref_start("small");
  ref_bring_up(1'b0);
  apb.apb_write(aqf_tb_pkg::RegPadTimeout, 32'd1500);
  settle_map_fail_start(odds, most);

  // Rounds of traffic, each drained, flushed and quiesced, until a
  // quiesce write-back program can fail on a pad-only plane
  settle_late_watch();
  while (settle_late == null && rounds < rounds_max) begin
    for (int i = 0; i < 100; i++) begin
      int length = $urandom_range(1, 5);
      longint lpn = $urandom_range(0, int'(aqf_pkg::LogicalUnits) - length);
      send_op(($urandom_range(0, 2) == 0) ? aqf_pkg::HostRead : aqf_pkg::HostWrite, lpn, length);
    end
    host.wait_done();
    send_op(aqf_pkg::HostFlush, 0, 1);
    host.wait_done();
    rounds++;
    settle_late_quiesce(quiesce_at, quiesced_at, retired_at_release);
    $display("mapc_quiesce_failed_block: round %0d, quiesce written at cycle %0d, STATUS.QUIESCED read 1 at %0d, %0d random map program fails",
             rounds, quiesce_at, quiesced_at, settle_map_fails);

    // Steer the next write-backs past a copy that sits on a later plane
    kept = -1;
    for (int step = 0; step < SettleLateSteps && settle_late == null; step++) begin
      int page;
      longint first;
      longint last;
      longint written;
      kept = settle_later_plane_page(kept);
      if (kept < 0) break;
      page = (kept + 1 + step % (aqf_pkg::TranslationPages - 1)) % aqf_pkg::TranslationPages;
      first = longint'(page) * aqf_pkg::EntriesPerTranslationPage;
      last = first + aqf_pkg::EntriesPerTranslationPage - 1;
      if (last >= longint'(aqf_pkg::LogicalUnits)) last = longint'(aqf_pkg::LogicalUnits) - 1;
      written = $urandom_range(int'(first), int'(last));
      send_op(aqf_pkg::HostWrite, written, 1);
      host.wait_done();
      if (settle_quiesce_after >= 0) begin
        settle_evict_then_quiesce(written, quiesce_at, quiesced_at, retired_at_release);
      end else begin
        send_op(aqf_pkg::HostFlush, 0, 1);
        host.wait_done();
        settle_late_quiesce(quiesce_at, quiesced_at, retired_at_release);
      end
      $display("mapc_quiesce_failed_block: step %0d keeps translation page %0d, writes page %0d, STATUS.QUIESCED read 1 at %0d",
               step, kept, page, quiesced_at);
    end
  end
  settle_map_fail_stop = 1'b1;
  if (settle_late == null) begin
    error($sformatf("case not reached: no quiesce write-back program with a pad-only plane over a live translation page in %0d rounds",
                    rounds));
    finish_test();
    return;
  end
  late_bits = aqf_pkg::block_mask_t'(settle_late_planes) << (settle_late.die * aqf_pkg::Planes);
  $display("mapc_quiesce_failed_block: fail on die %0d superblock %0d page %0d ended %s planes %b at cycle %0d",
           settle_late.die, settle_late.block, settle_late.page, settle_late.status.name(),
           settle_late.fail_planes, settle_late.complete_cycle);
  if (settle_late.status != aqf_pkg::FlashProgramFail ||
      settle_late.fail_planes != settle_late_planes ||
      settle_late.complete_cycle > quiesced_at ||
      (settle_quiesce_after < 0 && settle_late.complete_cycle <= quiesce_at) ||
      (retired_at_release & late_bits) != '0) begin
    error("case not reached: no map program fail completed before the quiesce with its block not retired at the request");
    finish_test();
    return;
  end

  // Failed blocks retired and logged when QUIESCED first reads 1
  err_read_log();
  foreach (aqf_tb_pkg::flash.log[i]) begin
    err_op_t op = aqf_tb_pkg::flash.log[i];
    aqf_pkg::block_mask_t bits;
    bit logged = 1'b0;
    if (op.op != aqf_pkg::FlashProgram || op.status != aqf_pkg::FlashProgramFail) continue;
    failed_programs++;
    bits = aqf_pkg::block_mask_t'(op.fail_planes) << (op.die * aqf_pkg::Planes);
    err_retired(op.block, retired);
    if ((retired & bits) != bits)
      error($sformatf("failed block of die %0d planes %b superblock %0d (fail at cycle %0d) not retired when QUIESCED read 1",
                      op.die, op.fail_planes, op.block, op.complete_cycle));
    foreach (err_records[r])
      if (err_records[r].kind == int'(aqf_pkg::ErrProgramFail) && err_records[r].die == op.die &&
          err_records[r].block == op.block && err_records[r].page == op.page &&
          aqf_pkg::plane_mask_t'(err_records[r].planes) == op.fail_planes)
        logged = 1'b1;
    if (!logged)
      error($sformatf("no kind 1 record for the fail of die %0d planes %b superblock %0d page %0d",
                      op.die, op.fail_planes, op.block, op.page));
  end
  $display("mapc_quiesce_failed_block: %0d program fails, %0d kind 1 records", failed_programs,
           err_count_kind(int'(aqf_pkg::ErrProgramFail)));
  settle_expect_still_quiesced("after the retired bitmap and error log reads", quiesced_at);

  // Register, TBL_* and DIR_* reads while quiesced
  for (int step = 0; step < SettleLateWindowSteps; step++) begin
    int unsigned valid;
    wait_cycles(1000);
    read_valid_count($urandom_range(0, aqf_pkg::Superblocks - 1), valid);
    apb_read_value(aqf_tb_pkg::RegFreeCount, value);
    apb_read_value(aqf_tb_pkg::RegIrqStatus, value);
    if (step % 5 == 0) mapc_check_directory($sformatf("quiesced, step %0d", step));
    settle_expect_still_quiesced($sformatf("at register step %0d", step), quiesced_at);
  end

  // MAP_* reads, each against the translation page on NAND
  read_directory();
  for (int step = 0; step < SettleLateWindowSteps; step++) begin
    longint lpn = $urandom_range(0, int'(aqf_pkg::LogicalUnits) - 1);
    aqf_pkg::map_entry_t entry;
    wait_cycles(1000);
    settle_window_map_read(lpn, entry);
    if (entry != tb_map_entry(lpn))
      error($sformatf("MAP_DATA 0x%08h for LPN 0x%0h, translation page on NAND holds 0x%08h",
                      entry, lpn, tb_map_entry(lpn)));
    settle_expect_still_quiesced($sformatf("at MAP_* step %0d", step), quiesced_at);
  end
  check_invariants(aqf_pkg::LogicalUnits);
  mapc_check_directory("after the invariant checks");
  settle_expect_still_quiesced("after the invariant checks", quiesced_at);
  apb_read_value(aqf_tb_pkg::RegStatus, value);
  settle_count_ops_after(quiesced_at, count);
  $display("mapc_quiesce_failed_block: STATUS 0x%0h at cycle %0d, %0d flash operations since QUIESCED first read 1",
           value, cycle, count);

  // A host command ends the state and traffic goes on
  send_op(aqf_pkg::HostRead, 0, 1);
  host_at = cycle;
  host.wait_done();
  apb_read_value(aqf_tb_pkg::RegStatus, value);
  if (value[SettleStatusQuiesced])
    error($sformatf("STATUS 0x%0h after a host command ended the quiesced state", value));
  for (int i = 0; i < 200; i++) begin
    int length = $urandom_range(1, 5);
    longint lpn = $urandom_range(0, int'(aqf_pkg::LogicalUnits) - length);
    send_op(($urandom_range(0, 2) == 0) ? aqf_pkg::HostRead : aqf_pkg::HostWrite, lpn, length);
  end
  host.wait_done();
  send_op(aqf_pkg::HostFlush, 0, 1);
  host.wait_done();
  count = 0;
  foreach (aqf_tb_pkg::flash.log[i])
    if (aqf_tb_pkg::flash.log[i].op == aqf_pkg::FlashProgram &&
        aqf_tb_pkg::flash.log[i].issue_cycle > host_at)
      count++;
  $display("mapc_quiesce_failed_block: %0d programs issued after the host command at cycle %0d",
           count, host_at);
  if (count == 0) error("no program issued after the host command");
  check_invariants(aqf_pkg::LogicalUnits);
  ref_finish();
endtask

`endif
