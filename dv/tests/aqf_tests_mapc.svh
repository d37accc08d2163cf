// /C map engine tests: write-back races, map-block GC at the reserve floor,
// the directory window and the segment-hit latency

localparam int MapcLatencyTarget = 16;

// Translation page of a unit's spare LPN, or -1 for data, pad and summary
function automatic int mapc_page_of_spare(logic [31:0] lpn);
  if (lpn == aqf_pkg::PadLpn || !lpn[31]) return -1;
  return int'(lpn[30:0]);
endfunction

// Map program monitor. It follows every program that holds translation
// pages, keeps the location each page had at its last passed program (what
// the directory must hold once the block is quiesced), and checks the rules
// that are visible at the flash ports:
// - one program of a translation page in flight at a time,
// - a page on a plane whose program failed keeps its last passed location,
// - no erase of the block that holds a page's current copy,
// - no read into a handle of an unprogrammed unit of a block that held
//   map units, and no read of a map unit that completes uncorrectable.
// Every /C test runs it, from ref_start. A format clears what it knows.
// It can also hold the array time of the next program of one page.
int mapc_scanned = 0;
aqf_tb_pkg::aqf_flash_op mapc_inflight[$];
aqf_tb_pkg::aqf_flash_op mapc_map_reads[$];
int unsigned mapc_location[int];
longint mapc_pass_cycle[int];
int mapc_programs_of[int];
bit mapc_map_block[longint];
bit mapc_was_map_block[longint];
bit mapc_trace = 0;
bit mapc_monitor_on = 0;

longint mapc_map_programs = 0;
longint mapc_map_units = 0;
longint mapc_unit_reads = 0;
longint mapc_map_block_erases = 0;

// Hold of one page's next program, set by a test
int mapc_hold_page = -1;
aqf_tb_pkg::aqf_flash_op mapc_held;
longint mapc_reads_while_held = 0;

// Free count seen by the sampler, and map programs issued at the floor
int unsigned mapc_free_seen = 0;
bit mapc_free_valid = 0;
longint mapc_programs_at_floor = 0;
int unsigned mapc_floor = aqf_pkg::DefaultReserve + 1;

// PUA of the unit a program beat lands on
function automatic aqf_pkg::pua_t mapc_beat_pua(aqf_tb_pkg::aqf_flash_op op, int beat);
  int page_offset;
  int plane;
  int unit;
  aqf_pkg::pua_t pua;
  aqf_tb_pkg::program_unit_place(op.planes, beat, page_offset, plane, unit);
  pua.superblock = aqf_pkg::superblock_t'(op.block);
  pua.page = aqf_pkg::page_t'(op.page + page_offset);
  pua.die = aqf_pkg::die_t'(op.die);
  pua.plane = aqf_pkg::plane_t'(plane);
  pua.unit = aqf_pkg::unit_t'(unit);
  return pua;
endfunction

function automatic bit mapc_holds_page(aqf_tb_pkg::aqf_flash_op op, int page);
  foreach (op.beats[b]) if (mapc_page_of_spare(op.beats[b].lpn) == page) return 1'b1;
  return 1'b0;
endfunction

function automatic void mapc_issue(aqf_tb_pkg::aqf_flash_op op);
  bit pages[int];
  if (op.op == aqf_pkg::FlashProgram) begin
    foreach (op.beats[b]) begin
      int page = mapc_page_of_spare(op.beats[b].lpn);
      if (page < 0) continue;
      pages[page] = 1;
      mapc_map_units++;
    end
    if (pages.size() == 0) return;
    mapc_map_programs++;
    mapc_map_block[longint'(op.block) * aqf_pkg::Dies + op.die] = 1;
    mapc_was_map_block[longint'(op.block) * aqf_pkg::Dies + op.die] = 1;
    if (mapc_trace) begin
      string text = "";
      foreach (op.beats[b])
        if (mapc_page_of_spare(op.beats[b].lpn) >= 0 && mapc_beat_pua(op, b).unit == 0)
          text = {text, $sformatf(" page %0d at 0x%08h", mapc_page_of_spare(op.beats[b].lpn),
                                  aqf_pkg::pua_to_entry(mapc_beat_pua(op, b)))};
      $display("map trace: [%0d] program id %0d die %0d block %0d page %0d, %0d beats:%s", cycle,
               op.cmd_id, op.die, op.block, op.page, op.beats.size(), text);
    end
    if (mapc_free_valid && mapc_free_seen <= mapc_floor) mapc_programs_at_floor++;
    foreach (pages[page]) begin
      foreach (mapc_inflight[i])
        if (mapc_holds_page(mapc_inflight[i], page))
          error($sformatf("translation page %0d: program on die %0d block %0d page %0d issued while the one on die %0d block %0d page %0d is in flight",
                          page, op.die, op.block, op.page, mapc_inflight[i].die,
                          mapc_inflight[i].block, mapc_inflight[i].page));
      if (mapc_programs_of.exists(page)) mapc_programs_of[page]++;
      else mapc_programs_of[page] = 1;
    end
    mapc_inflight.push_back(op);
    if (mapc_hold_page >= 0 && mapc_held == null && pages.exists(mapc_hold_page)) begin
      op.hold_end = 1'b1;
      mapc_held = op;
    end
  end else if (op.op == aqf_pkg::FlashRead && !op.to_host) begin
    bit programmed;
    longint token;
    logic [31:0] lpn;
    logic [47:0] seq;
    void'(aqf_tb_pkg::flash.get_unit(op.die, $clog2(op.planes), op.block, op.page, op.unit,
                                     programmed, token, lpn, seq));
    if (!programmed && mapc_was_map_block.exists(longint'(op.block) * aqf_pkg::Dies + op.die))
      error($sformatf("read into a handle of unit die %0d block %0d page %0d unit %0d of a map block, which is not programmed",
                      op.die, op.block, op.page, op.unit));
    if (mapc_page_of_spare(lpn) >= 0) begin
      if (mapc_trace)
        $display("map trace: [%0d] read of page %0d unit %0d at die %0d block %0d page %0d", cycle,
                 mapc_page_of_spare(lpn), op.unit, op.die, op.block, op.page);
      mapc_map_reads.push_back(op);
      mapc_unit_reads++;
      if (mapc_held != null && mapc_held.complete_cycle == 0 &&
          mapc_holds_page(mapc_held, mapc_page_of_spare(lpn)))
        mapc_reads_while_held++;
    end
  end else if (op.op == aqf_pkg::FlashErase) begin
    if (mapc_map_block.exists(longint'(op.block) * aqf_pkg::Dies + op.die)) begin
      mapc_map_block_erases++;
      mapc_map_block.delete(longint'(op.block) * aqf_pkg::Dies + op.die);
    end
    foreach (mapc_location[page]) begin
      aqf_pkg::pua_t pua = aqf_pkg::entry_to_pua(mapc_location[page]);
      if (int'(pua.superblock) == op.block && int'(pua.die) == op.die && op.planes[pua.plane])
        error($sformatf("erase of die %0d block %0d destroys the current copy of translation page %0d",
                        op.die, op.block, page));
    end
  end
endfunction

function automatic void mapc_complete(aqf_tb_pkg::aqf_flash_op op);
  if (mapc_trace)
    $display("map trace: [%0d] program id %0d die %0d block %0d page %0d ends %s", cycle, op.cmd_id,
             op.die, op.block, op.page, op.status.name());
  if (op.status != aqf_pkg::FlashPass && op.status != aqf_pkg::FlashProgramFail) begin
    error($sformatf("map program on die %0d block %0d page %0d ended with status %s", op.die,
                    op.block, op.page, op.status.name()));
    return;
  end
  // Pages on a failed plane are written again elsewhere, and the directory
  // keeps their old copy until then
  foreach (op.beats[b]) begin
    int page = mapc_page_of_spare(op.beats[b].lpn);
    aqf_pkg::pua_t pua = mapc_beat_pua(op, b);
    if (page < 0 || pua.unit != 0) continue;
    if (op.status == aqf_pkg::FlashProgramFail && op.fail_planes[pua.plane]) continue;
    mapc_location[page] = aqf_pkg::pua_to_entry(pua);
    mapc_pass_cycle[page] = op.complete_cycle;
  end
endfunction

// A format sets every directory entry unmapped, so the monitor forgets the
// locations and the programs issued before it
longint mapc_format_cycle = -1;

function automatic void mapc_format();
  mapc_format_cycle = cycle;
  mapc_location.delete();
  mapc_pass_cycle.delete();
  mapc_map_block.delete();
  mapc_inflight.delete();
  if (mapc_trace) $display("map trace: [%0d] format", cycle);
endfunction

task automatic mapc_start_monitor();
  if (mapc_monitor_on) return;
  mapc_monitor_on = 1;
  mapc_trace = $test$plusargs("map_trace");
  fork
    forever begin
      @(posedge clk);
      if (psel && penable && pwrite && pready && paddr == aqf_tb_pkg::RegCmd &&
          pwdata[aqf_tb_pkg::CmdFormat])
        mapc_format();
    end
    forever begin
      @(posedge clk);
      while (mapc_scanned < aqf_tb_pkg::flash.log.size()) begin
        if (aqf_tb_pkg::flash.log[mapc_scanned].issue_cycle > mapc_format_cycle)
          mapc_issue(aqf_tb_pkg::flash.log[mapc_scanned]);
        mapc_scanned++;
      end
      for (int i = mapc_inflight.size() - 1; i >= 0; i--)
        if (mapc_inflight[i].complete_cycle != 0) begin
          mapc_complete(mapc_inflight[i]);
          mapc_inflight.delete(i);
        end
      for (int i = mapc_map_reads.size() - 1; i >= 0; i--)
        if (mapc_map_reads[i].complete_cycle != 0) begin
          if (mapc_map_reads[i].status == aqf_pkg::FlashUncorrectable)
            error($sformatf("read of a map unit at die %0d block %0d page %0d unit %0d completed uncorrectable",
                            mapc_map_reads[i].die, mapc_map_reads[i].block, mapc_map_reads[i].page,
                            mapc_map_reads[i].unit));
          mapc_map_reads.delete(i);
        end
    end
  join_none
endtask

// Free count sampler, every 100 cycles
bit mapc_sampling = 0;
int unsigned mapc_min_free = aqf_pkg::Superblocks;

task automatic mapc_start_sampler();
  mapc_sampling = 1;
  fork
    while (mapc_sampling) begin
      int unsigned free_count;
      wait_cycles(100);
      reg_read(aqf_tb_pkg::RegFreeCount, free_count);
      mapc_free_seen = free_count;
      mapc_free_valid = 1;
      if (free_count < mapc_min_free) mapc_min_free = free_count;
      if (free_count == 0) error("free count reached 0");
    end
  join_none
endtask

task automatic mapc_start(int pad_timeout = 1500);
  ref_start("small /C");
  start_erase_monitor();
  mapc_start_monitor();
  ref_bring_up(1'b1);
  apb.apb_write(aqf_tb_pkg::RegPadTimeout, pad_timeout);
endtask

function automatic void mapc_report();
  string pages = "";
  foreach (mapc_programs_of[page]) pages = {pages, $sformatf(" %0d:%0d", page, mapc_programs_of[page])};
  $display("map monitor: %0d map programs, %0d map units, %0d map unit reads, %0d map block erases",
           mapc_map_programs, mapc_map_units, mapc_unit_reads, mapc_map_block_erases);
  $display("map monitor: programs per translation page%s", pages);
endfunction

// First LPN of a segment, and a random LPN within it
function automatic longint mapc_segment_lpn(int segment, int offset);
  return longint'(segment) * aqf_pkg::EntriesPerHandle + offset;
endfunction

function automatic int mapc_segments();
  return int'((aqf_pkg::LogicalUnits + aqf_pkg::EntriesPerHandle - 1) / aqf_pkg::EntriesPerHandle);
endfunction

// Short writes, one to every segment
task automatic mapc_touch_all(aqf_pkg::host_op_e op);
  for (int s = 0; s < mapc_segments(); s++)
    send_op(op, mapc_segment_lpn(s, $urandom_range(0, aqf_pkg::EntriesPerHandle - 4)),
            $urandom_range(1, 4));
endtask

// Directory entry through DIR_*, checked against the monitor after a quiesce
task automatic mapc_check_directory(string what);
  logic [31:0] value;
  for (int page = 0; page < aqf_pkg::TranslationPages; page++) begin
    logic [31:0] expected = mapc_location.exists(page) ? mapc_location[page] : aqf_pkg::MapUnmapped;
    dir_access(1'b0, page, '0, value);
    if (value != expected)
      error($sformatf("%s: DIR translation page %0d reads 0x%08h, last passed program 0x%08h",
                      what, page, value, expected));
  end
endtask

// A miss, an update and a second write-back, each while a write-back of
// the same translation page has its program held on NAND
task automatic test_mapc_writeback_races();
  int rounds = 6;
  int held_rounds = 0;
  longint updates_while_held = 0;
  longint second_writebacks = 0;
  longint reads_before;
  void'($value$plusargs("rounds=%d", rounds));
  mapc_start();

  // Every translation page on NAND once, so a miss can read an old copy
  mapc_touch_all(aqf_pkg::HostWrite);
  mapc_touch_all(aqf_pkg::HostWrite);
  send_op(aqf_pkg::HostFlush, 0, 1);
  quiesce();
  mapc_check_directory("after the first quiesce");

  for (int round = 0; round < rounds; round++) begin
    int page = round % aqf_pkg::TranslationPages;
    int first_segment = page * 4;
    int last_segment = first_segment + 3;
    int waited = 0;
    int programs_before;
    logic [31:0] dir_before;
    logic [31:0] value;
    aqf_tb_pkg::aqf_flash_op held;
    if (last_segment >= mapc_segments()) last_segment = mapc_segments() - 1;

    // Dirty the page's segments, then push them out with the other pages
    mapc_hold_page = page;
    mapc_held = null;
    programs_before = mapc_programs_of.exists(page) ? mapc_programs_of[page] : 0;
    for (int s = first_segment; s <= last_segment; s++)
      send_op(aqf_pkg::HostWrite, mapc_segment_lpn(s, $urandom_range(0, 1000)), 2);
    // A quiesce request after 20,000 cycles pads a map program that has
    // not filled
    while (mapc_held == null && waited < 200000) begin
      if (waited < 20000) begin
        for (int s = 0; s < mapc_segments(); s++)
          if (s < first_segment || s > last_segment)
            send_op(aqf_pkg::HostRead, mapc_segment_lpn(s, $urandom_range(0, 1000)), 1);
      end else if (waited == 20000) begin
        apb.apb_write(aqf_tb_pkg::RegCmd, 32'd1 << aqf_tb_pkg::CmdQuiesce);
      end
      wait_cycles(500);
      waited += 500;
    end
    if (mapc_held == null) begin
      error($sformatf("round %0d: no write-back program of translation page %0d within %0d cycles",
                      round, page, waited));
      mapc_hold_page = -1;
      continue;
    end
    held = mapc_held;
    held_rounds++;

    // The directory keeps the old page while the program runs
    dir_access(1'b0, page, '0, dir_before);
    if (dir_before != (mapc_location.exists(page) ? mapc_location[page] : aqf_pkg::MapUnmapped))
      error($sformatf("round %0d: DIR translation page %0d reads 0x%08h before its program passed",
                      round, page, dir_before));

    // Updates, misses and eviction pressure while it is held
    reads_before = mapc_reads_while_held;
    for (int step = 0; step < 6; step++) begin
      for (int s = first_segment; s <= last_segment; s++) begin
        send_op(aqf_pkg::HostWrite, mapc_segment_lpn(s, $urandom_range(0, 1000)), 1);
        updates_while_held++;
        send_op(aqf_pkg::HostRead, mapc_segment_lpn(s, $urandom_range(0, 1000)), 4);
      end
      for (int s = 0; s < mapc_segments(); s++)
        if (s < first_segment || s > last_segment)
          send_op(aqf_pkg::HostRead, mapc_segment_lpn(s, $urandom_range(0, 1000)), 1);
      wait_cycles(1500);
    end
    dir_access(1'b0, page, '0, value);
    if (value != dir_before)
      error($sformatf("round %0d: DIR translation page %0d changed to 0x%08h while its program was held",
                      round, page, value));
    $display("round %0d: page %0d held on die %0d block %0d page %0d, %0d reads of its units meanwhile",
             round, page, held.die, held.block, held.page, mapc_reads_while_held - reads_before);

    // Release, then the dirty segments go out in a second write-back
    held.hold_end = 1'b0;
    mapc_hold_page = -1;
    host.wait_done();
    while (held.complete_cycle == 0) wait_cycles(10);
    send_op(aqf_pkg::HostFlush, 0, 1);
    quiesce();
    if (mapc_programs_of[page] >= programs_before + 2) second_writebacks++;
    mapc_check_directory($sformatf("round %0d", round));
  end

  // Every written LPN read back, then the map against the model
  mapc_touch_all(aqf_pkg::HostRead);
  for (longint lpn = 0; lpn < aqf_pkg::LogicalUnits; lpn += 32) send_op(aqf_pkg::HostRead, lpn, 32);
  ref_drain();
  mapc_report();
  $display("writeback_races: %0d rounds held, %0d map unit reads of a held page, %0d updates while held, %0d rounds with a second write-back",
           held_rounds, mapc_reads_while_held, updates_while_held, second_writebacks);
  if (held_rounds < rounds) error("a round found no write-back to hold");
  if (mapc_reads_while_held == 0) error("no unit of a translation page was read while its write-back was held");
  if (second_writebacks < held_rounds) error("a round ended without a second write-back of its page");
  check_invariants();
  mapc_check_directory("at the end");
  ref_finish();
endtask

// Random writes over most of the space with GC at the reserve floor and
// map-block GC running, so segment write-backs draw on the reserve
task automatic test_mapc_reserve_floor();
  int span = int'(aqf_pkg::LogicalUnits);
  int writes = 3000;
  int footprint = 1;
  longint last_complete;
  longint longest_gap = 0;
  bit done = 0;
  void'($value$plusargs("writes=%d", writes));
  void'($value$plusargs("footprint=%d", footprint));
  mapc_start(aqf_pkg::DefaultPadTimeout);
  apb.apb_write(aqf_tb_pkg::RegGcStart, 5);
  apb.apb_write(aqf_tb_pkg::RegGcStop, 6);
  apb.apb_write(aqf_tb_pkg::RegMapFootprint, footprint);
  mapc_floor = aqf_pkg::DefaultReserve + 1;
  fill_range(span, 8);
  host.wait_done();
  mapc_start_sampler();

  last_complete = cycle;
  fork
    begin
      for (int i = 0; i < writes; i++) send_op(aqf_pkg::HostWrite, $urandom_range(0, span - 1), 1);
      host.wait_done();
      done = 1;
    end
    while (!done) begin
      wait_cycles(100);
      if (ref_obs.last_complete_cycle > last_complete) last_complete = ref_obs.last_complete_cycle;
      if (cycle - last_complete > longest_gap && host.outstanding() != 0)
        longest_gap = cycle - last_complete;
    end
  join
  mapc_sampling = 0;
  wait_cycles(200);

  mapc_report();
  $display("mapc_reserve_floor: lowest free count %0d, %0d map programs issued at a free count of %0d or less, longest gap between completions %0d cycles",
           mapc_min_free, mapc_programs_at_floor, mapc_floor, longest_gap);
  if (longest_gap > 200000) error("host writes stopped for more than 200000 cycles");
  if (mapc_min_free > mapc_floor) error("the free count never reached the floor");
  if (mapc_programs_at_floor == 0) error("no map program was issued at the reserve floor");
  if (mapc_map_block_erases == 0) error("map-block GC erased no map block");
  gc_finish(span);
  mapc_check_directory("at the end");
endtask

task automatic mapc_dir_wait(string what);
  logic [31:0] value;
  int polls = 0;
  do begin
    apb_read_value(aqf_tb_pkg::RegDirCtrl, value);
    polls++;
  end while (value[31] && polls < 1000);
  if (value[31]) error($sformatf("%s: DIR_CTRL.GO still 1 after %0d polls", what, polls));
endtask

// DIR_* read and write rules, and the directory against the passed map
// programs and the model
task automatic test_mapc_dir_window();
  int unsigned depth = 1 << (aqf_pkg::LpnWidth - 12);
  logic [31:0] value;
  logic [31:0] saved;
  bit slverr;
  mapc_start();

  // Unmapped after the format
  mapc_check_directory("after the format");

  // GO past the directory is refused and changes nothing
  apb.apb_write(aqf_tb_pkg::RegDirIndex, depth);
  apb.apb_write(aqf_tb_pkg::RegDirCtrl, 32'h8000_0000);
  if (!apb.last_slverr) error($sformatf("DIR_CTRL.GO at index %0d was not refused", depth));
  apb_read_value(aqf_tb_pkg::RegDirCtrl, value);
  if (value != 0) error($sformatf("DIR_CTRL reads 0x%08h after a refused GO", value));
  apb_read_value(aqf_tb_pkg::RegDirIndex, value);
  if (value != depth) error($sformatf("DIR_INDEX reads %0d after a refused GO, wrote %0d", value, depth));
  apb.apb_write(aqf_tb_pkg::RegDirIndex, depth - 1);
  apb.apb_write(aqf_tb_pkg::RegDirCtrl, 32'h8000_0000);
  if (apb.last_slverr) error($sformatf("DIR_CTRL.GO at index %0d was refused", depth - 1));
  mapc_dir_wait("GO at the last index");
  apb_read_value(aqf_tb_pkg::RegDirData, value);
  if (value != aqf_pkg::MapUnmapped)
    error($sformatf("DIR translation page %0d reads 0x%08h after the format", depth - 1, value));

  // Traffic over every page, then the directory after a quiesce
  $display("dir_window: refusal checks done at cycle %0d", cycle);
  mapc_touch_all(aqf_pkg::HostWrite);
  random_traffic(400, 0, int'(aqf_pkg::LogicalUnits));
  send_op(aqf_pkg::HostFlush, 0, 1);
  check_invariants();
  mapc_check_directory("after traffic");
  $display("dir_window: directory checked after traffic at cycle %0d", cycle);

  // MAP_* lookups against the translation pages on NAND
  for (int i = 0; i < 64; i++) begin
    longint lpn = $urandom_range(0, int'(aqf_pkg::LogicalUnits) - 1);
    int polls = 0;
    apb.apb_write(aqf_tb_pkg::RegMapLpn, 32'(lpn));
    apb.apb_write(aqf_tb_pkg::RegMapCtrl, 32'h8000_0000);
    do begin
      apb_read_value(aqf_tb_pkg::RegMapCtrl, value);
      polls++;
    end while (value[31] && polls < 2000);
    apb_read_value(aqf_tb_pkg::RegMapData, value);
    if (value != tb_map_entry(lpn))
      error($sformatf("MAP window LPN 0x%0h reads 0x%08h, translation page holds 0x%08h", lpn,
                      value, tb_map_entry(lpn)));
  end

  // A write replaces the entry and leaves the written value, and the old
  // entry is put back before any host command
  dir_access(1'b0, 0, '0, saved);
  dir_access(1'b1, 0, 32'h0000_0123, value);
  if (value != 32'h0000_0123) error($sformatf("DIR_DATA reads 0x%08h after a write of 0x123", value));
  dir_access(1'b0, 0, '0, value);
  if (value != 32'h0000_0123) error($sformatf("DIR translation page 0 reads 0x%08h after a write of 0x123", value));
  dir_access(1'b1, 0, saved, value);
  dir_access(1'b0, 0, '0, value);
  if (value != saved) error($sformatf("DIR translation page 0 reads 0x%08h after restoring 0x%08h", value, saved));

  // A write to DIR_INDEX right behind GO is refused exactly while GO reads 1
  apb.apb_write(aqf_tb_pkg::RegDirIndex, 1);
  apb.apb_write(aqf_tb_pkg::RegDirCtrl, 32'h8000_0000);
  apb.apb_write(aqf_tb_pkg::RegDirIndex, 2);
  slverr = apb.last_slverr;
  mapc_dir_wait("GO with a DIR_INDEX write behind it");
  apb_read_value(aqf_tb_pkg::RegDirIndex, value);
  if (slverr && value != 1) error($sformatf("refused DIR_INDEX write changed it to %0d", value));
  if (!slverr && value != 2) error($sformatf("accepted DIR_INDEX write reads back %0d", value));
  $display("dir_window: DIR_INDEX write behind GO %s", slverr ? "refused (busy)" : "accepted (done)");

  // Reads of everything still agree with the model
  for (longint lpn = 0; lpn < aqf_pkg::LogicalUnits; lpn += 32) send_op(aqf_pkg::HostRead, lpn, 32);
  ref_drain();
  mapc_report();
  ref_finish();
endtask

// Intake to die-queue enqueue on a segment hit, each read alone
task automatic test_mapc_latency_hit();
  longint latencies[$];
  longint reads_before;
  int tag;
  mapc_start();
  send_op(aqf_pkg::HostWrite, 0, 32);
  send_op(aqf_pkg::HostWrite, 32, 32);
  ref_drain();
  send_op(aqf_pkg::HostFlush, 0, 1);
  send_op(aqf_pkg::HostRead, 0, 32);
  send_op(aqf_pkg::HostRead, 32, 32);
  ref_drain();
  wait_cycles(2000);

  reads_before = mapc_unit_reads;
  probes.latency.delete();
  for (int i = 0; i < 200; i++) begin
    send_cmd(aqf_pkg::HostRead, $urandom_range(0, 63), 1, tag);
    wait_tag(tag);
    if (probes.latency.size() != 1)
      error($sformatf("read tag %0d: %0d host-read enqueues seen, expected 1", tag,
                      probes.latency.size()));
    else latencies.push_back(probes.latency[0].enqueue_cycle - ref_obs.accept_cycle_of[tag]);
    probes.latency.delete();
    wait_cycles(20);
  end
  if (mapc_unit_reads != reads_before)
    error($sformatf("%0d map unit reads during the hit measurement", mapc_unit_reads - reads_before));
  $display("mapc_latency_hit: intake to die-queue enqueue on a segment hit: %s cycles (target at most %0d)",
           stats_text(latencies), MapcLatencyTarget);
  if (latencies.size() == 0 || max_of(latencies) > MapcLatencyTarget)
    error($sformatf("segment-hit latency %0d cycles misses the target of %0d", max_of(latencies),
                    MapcLatencyTarget));
  ref_finish();
endtask

// Steady pacing with map write-backs
localparam logic [11:0] MapcRegGcStatus = 12'h0A0;
localparam logic [11:0] MapcRegVictimValid = 12'h0A4;
localparam logic [11:0] MapcRegVictimUnits = 12'h0A8;
localparam logic [11:0] MapcRegCreditLo = 12'h0AC;
localparam logic [11:0] MapcRegCreditHi = 12'h0B4;
localparam logic [11:0] MapcRegGcUnits = 12'h098;
localparam logic [11:0] MapcRegMapUnits = 12'h09C;
localparam int MapcPaceQueued = 64;
localparam int MapcPacePeriod = 100;
localparam int MapcPaceMinPaced = 200;
localparam int MapcPaceLead = 64;
localparam longint MapcPaceHang = 1_000_000;

function automatic longint mapc_pace_gain(longint valid, longint units);
  longint floor_gain = units / 64 + 1;
  return units - valid > floor_gain ? units - valid : floor_gain;
endfunction

typedef struct {
  longint cycle;
  int unsigned valid_before;
  int unsigned units_before;
  int unsigned valid_after;
  int unsigned units_after;
  longint balance;
  int unsigned free_count;
  int unsigned gc_status;
  int unsigned host_units;
  int unsigned gc_units;
  int unsigned map_units;
  int gc_block;
  bit one_block;
} mapc_pace_sample_t;

// Superblock of the last data relocation read, and whether every such read
// since the last call came from the superblock read before it. Reads of map
// units and summaries are left out, because map misses and map victims read
// them beside the data victim.
int mapc_pace_scanned = 0;
int mapc_pace_block = -1;

function automatic void mapc_pace_reads(output int block, output bit one_block);
  int previous_block = mapc_pace_block;
  one_block = 1'b1;
  while (mapc_pace_scanned < aqf_tb_pkg::flash.log.size()) begin
    aqf_tb_pkg::aqf_flash_op op = aqf_tb_pkg::flash.log[mapc_pace_scanned];
    bit programmed;
    longint token;
    logic [31:0] lpn;
    logic [47:0] seq;
    mapc_pace_scanned++;
    if (op.op != aqf_pkg::FlashRead || op.to_host || op.page >= aqf_pkg::SummaryPage) continue;
    void'(aqf_tb_pkg::flash.get_unit(op.die, $clog2(op.planes), op.block, op.page, op.unit,
                                     programmed, token, lpn, seq));
    if (!programmed || lpn[31]) continue;
    if (op.block != previous_block) one_block = 1'b0;
    mapc_pace_block = op.block;
  end
  block = mapc_pace_block;
endfunction

// Pacing in force with one victim on both sides of the balance read. At or below
// RESERVE + 1 GC relocates unpaced, but its units still add G.
function automatic bit mapc_pace_in_force(mapc_pace_sample_t s, int unsigned gc_start);
  return s.gc_status[0] && s.free_count < gc_start && s.valid_before == s.valid_after &&
         s.units_before == s.units_after;
endfunction

// Uniform random single-unit writes over the logical space at the reset
// watermarks, kept queued for a long window, so that GC runs paced below
// GC_START while the segment cache writes translation pages back. Every
// sample reads the victim's V and U on both sides of the balance, so a
// victim taken in between widens the bounds to those of both victims.
//
// Host placement may stop only while the balance is negative. The balance
// is at least -V, and G is above U / 64, so at most 64 GC units bring it
// back to zero, and GC may already have them started. We allow
// each of the 64 relocations to run alone, with a segment miss whose
// eviction waits for a padded write-back program, the translation-page
// read and the unit read, plus one erase and one program on its die.
task automatic test_mapc_pace_steady();
  int span = int'(aqf_pkg::LogicalUnits);
  int writes = 3000;
  bit hung = 0;
  int sent = 0;
  bit done = 0;
  int unsigned gc_start;
  int unsigned gc_stop;
  int unsigned reserve;
  int unsigned pad_timeout;
  longint stop_bound;
  longint accepted_base;
  int unsigned host_base;
  longint last_placed;
  longint longest_stop = 0;
  longint longest_stop_at = 0;
  longint last_complete;
  longint longest_gap = 0;
  int unsigned lowest_free = aqf_pkg::Superblocks;
  int below_reserve = 0;
  int at_reserve = 0;
  int paced = 0;
  int outside = 0;
  int predicted = 0;
  int mispredicted = 0;
  longint worst_error = 0;
  longint lowest_balance = 0;
  longint highest_balance = 0;
  longint paced_map_units = 0;
  longint paced_gc_units = 0;
  longint paced_host_units = 0;
  mapc_pace_sample_t previous;
  mapc_pace_sample_t run_start;
  bit have_previous = 0;
  int unsigned value;
  longint progress = 0;

  void'($value$plusargs("writes=%d", writes));
  void'($value$plusargs("span=%d", span));
  void'($value$plusargs("progress=%d", progress));
  mapc_start();
  reg_read(aqf_tb_pkg::RegGcStart, gc_start);
  reg_read(aqf_tb_pkg::RegGcStop, gc_stop);
  reg_read(aqf_tb_pkg::RegReserve, reserve);
  reg_read(aqf_tb_pkg::RegPadTimeout, pad_timeout);
  mapc_floor = reserve + 1;
  stop_bound = longint'(MapcPaceLead) *
               (longint'(pad_timeout) + aqf_tb_pkg::flash.t_program + 2 * aqf_tb_pkg::flash.t_read) +
               aqf_tb_pkg::flash.t_erase + aqf_tb_pkg::flash.t_program;
  $display("mapc_pace_steady: GC_START %0d, GC_STOP %0d, RESERVE %0d, %0d writes over %0d LPNs, placement stop bound %0d cycles",
           gc_start, gc_stop, reserve, writes, span, stop_bound);

  fill_range(span, 8);
  host.wait_done();
  accepted_base = host.accepted;
  reg_read(aqf_tb_pkg::RegHostUnitsLo, host_base);
  last_placed = cycle;
  last_complete = cycle;
  mapc_pace_scanned = aqf_tb_pkg::flash.log.size();

  fork
    begin
      while (sent < writes && !hung) begin
        if (host.outstanding() < MapcPaceQueued) begin
          send_op(aqf_pkg::HostWrite, $urandom_range(0, span - 1), 1);
          sent++;
        end else @(posedge clk);
      end
      done = 1;
    end
    while (!done || host.outstanding() != 0) begin
      mapc_pace_sample_t s;
      longint low_bound;
      longint high_bound;
      longint pending;
      wait_cycles(MapcPacePeriod);
      reg_read(MapcRegVictimValid, s.valid_before);
      reg_read(MapcRegVictimUnits, s.units_before);
      reg_read(aqf_tb_pkg::RegHostUnitsLo, s.host_units);
      reg_read(MapcRegGcUnits, s.gc_units);
      reg_read(MapcRegMapUnits, s.map_units);
      s.cycle = cycle;
      begin
        logic [31:0] low;
        logic [31:0] high;
        apb_read_value(MapcRegCreditLo, low);
        apb_read_value(MapcRegCreditHi, high);
        s.balance = longint'({high, low});
      end
      reg_read(MapcRegVictimValid, s.valid_after);
      reg_read(MapcRegVictimUnits, s.units_after);
      reg_read(aqf_tb_pkg::RegFreeCount, s.free_count);
      reg_read(MapcRegGcStatus, s.gc_status);
      mapc_pace_reads(s.gc_block, s.one_block);
      mapc_free_seen = s.free_count;
      mapc_free_valid = 1;

      // Reserve
      if (s.free_count < lowest_free) lowest_free = s.free_count;
      if (s.free_count == reserve) at_reserve++;
      if (s.free_count < reserve) begin
        below_reserve++;
        if (below_reserve <= 10)
          error($sformatf("FREE_COUNT %0d below RESERVE %0d at cycle %0d (GC_STATUS %0d, balance %0d)",
                          s.free_count, reserve, s.cycle, s.gc_status, s.balance));
      end

      // Balance within -V and 64 G of the victim on either side of its read
      low_bound = -longint'(s.valid_before > s.valid_after ? s.valid_before : s.valid_after);
      high_bound = MapcPaceLead * mapc_pace_gain(s.valid_before, s.units_before);
      if (MapcPaceLead * mapc_pace_gain(s.valid_after, s.units_after) > high_bound)
        high_bound = MapcPaceLead * mapc_pace_gain(s.valid_after, s.units_after);
      if (s.balance < lowest_balance) lowest_balance = s.balance;
      if (s.balance > highest_balance) highest_balance = s.balance;
      if (s.balance < low_bound || s.balance > high_bound) begin
        outside++;
        if (outside <= 10)
          error($sformatf("GC_CREDIT %0d outside [%0d, %0d] at cycle %0d (V %0d/%0d, U %0d/%0d, FREE_COUNT %0d, GC_STATUS %0d)",
                          s.balance, low_bound, high_bound, s.cycle, s.valid_before, s.valid_after,
                          s.units_before, s.units_after, s.free_count, s.gc_status));
      end

      // Host placement stops, counted only while above the reserve
      pending = (host.accepted - accepted_base) - longint'(s.host_units - host_base);
      if (s.free_count <= reserve || pending <= 0 || (have_previous && s.host_units != previous.host_units))
        last_placed = s.cycle;
      if (s.cycle - last_placed > longest_stop) begin
        longest_stop = s.cycle - last_placed;
        longest_stop_at = s.cycle;
      end
      if (ref_obs.last_complete_cycle > last_complete) last_complete = ref_obs.last_complete_cycle;
      if (host.outstanding() != 0 && cycle - last_complete > longest_gap)
        longest_gap = cycle - last_complete;
      if (host.outstanding() != 0 && cycle - last_complete > MapcPaceHang) begin
        error($sformatf("no host command completed for %0d cycles, %0d outstanding, %0d of %0d writes sent, FREE_COUNT %0d, balance %0d",
                        cycle - last_complete, host.outstanding(), sent, writes, s.free_count,
                        s.balance));
        hung = 1;
        done = 1;
        break;
      end

      // Over a run of samples of one victim the balance moves by the
      // GC units times G less the host units times V, and map units add
      // nothing. Each sample is predicted from the first of its run, so the
      // map units of the whole run add up against a slack that allows one
      // host and one GC unit a cycle from the counter reads to the balance
      // read, plus the counters' delay, at each end. A sample whose GC units
      // since the last one could have taken the balance to 64 G starts a new
      // run, because the balance saturates there.
      if (mapc_pace_in_force(s, gc_start) && s.free_count > reserve + 1) paced++;
      if (have_previous && mapc_pace_in_force(previous, gc_start) &&
          mapc_pace_in_force(s, gc_start) && previous.valid_before == s.valid_before &&
          previous.units_before == s.units_before && s.one_block &&
          previous.gc_block == s.gc_block &&
          previous.balance + longint'(s.gc_units - previous.gc_units) *
          mapc_pace_gain(s.valid_before, s.units_before) <
          MapcPaceLead * mapc_pace_gain(s.valid_before, s.units_before)) begin
        longint gain = mapc_pace_gain(s.valid_before, s.units_before);
        longint units_gc = longint'(s.gc_units - run_start.gc_units);
        longint units_map = longint'(s.map_units - run_start.map_units);
        longint units_host = longint'(s.host_units - run_start.host_units);
        longint expected = units_gc * gain - units_host * longint'(s.valid_before);
        longint seen = s.balance - run_start.balance;
        longint slack = 2 * 12 * (longint'(s.valid_before) + gain);
        longint difference = seen > expected ? seen - expected : expected - seen;
        predicted++;
        paced_map_units += longint'(s.map_units - previous.map_units);
        paced_gc_units += longint'(s.gc_units - previous.gc_units);
        paced_host_units += longint'(s.host_units - previous.host_units);
        if (difference > worst_error) worst_error = difference;
        if (difference > slack) begin
          mispredicted++;
          if (mispredicted <= 10)
            error($sformatf("GC_CREDIT moved by %0d between cycles %0d and %0d, %0d GC, %0d map and %0d host units at V %0d U %0d give %0d (slack %0d)",
                            seen, run_start.cycle, s.cycle, units_gc, units_map, units_host,
                            s.valid_before, s.units_before, expected, slack));
          run_start = s;
        end
      end else begin
        run_start = s;
      end
      if (progress > 0 && s.cycle / progress != previous.cycle / progress)
        $display("progress: cycle %0d, writes sent %0d accepted %0d completed %0d, FREE_COUNT %0d, GC_STATUS %0d, V %0d U %0d, balance %0d, units host %0d GC %0d map %0d",
                 s.cycle, sent, host.accepted, host.completed, s.free_count, s.gc_status,
                 s.valid_after, s.units_after, s.balance, s.host_units, s.gc_units, s.map_units);
      previous = s;
      have_previous = 1;
    end
  join

  reg_read(MapcRegMapUnits, value);
  mapc_report();
  $display("mapc_pace_steady: lowest FREE_COUNT %0d, %0d samples at RESERVE and %0d below, %0d map programs issued at a free count of %0d or less",
           lowest_free, at_reserve, below_reserve, mapc_programs_at_floor, mapc_floor);
  $display("mapc_pace_steady: longest host placement stop above the reserve %0d cycles (ending near cycle %0d, bound %0d), longest gap between completions %0d cycles",
           longest_stop, longest_stop_at, stop_bound, longest_gap);
  $display("mapc_pace_steady: balance from %0d to %0d, %0d samples outside [-V, 64 G]",
           lowest_balance, highest_balance, outside);
  $display("mapc_pace_steady: %0d paced samples, %0d intervals of one victim predicted, %0d off by more than the slack, largest difference %0d",
           paced, predicted, mispredicted, worst_error);
  $display("mapc_pace_steady: in those intervals %0d GC, %0d map and %0d host units, STREAM_UNITS[3] %0d at the end",
           paced_gc_units, paced_map_units, paced_host_units, value);
  $display("mapc_pace_steady: write amplification is not compared, because the greedy model has no map stream");
  if (longest_stop > stop_bound)
    error($sformatf("host placement stopped for %0d cycles above the reserve, bound %0d", longest_stop,
                    stop_bound));
  if (paced < MapcPaceMinPaced)
    error($sformatf("case not reached: %0d samples under pacing, %0d wanted", paced, MapcPaceMinPaced));
  if (paced_map_units == 0 || paced_gc_units == 0)
    error("case not reached: no interval of one paced victim placed both map and GC units");

  // A stopped block cannot be quiesced, so the end checks are left out
  if (hung) return;
  gc_finish(span);
  mapc_check_directory("at the end");
endtask
