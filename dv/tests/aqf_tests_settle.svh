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
            if (settle_map_fails >= most || $urandom_range(0, odds - 1) != 0) continue;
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

`endif
