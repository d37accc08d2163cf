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
