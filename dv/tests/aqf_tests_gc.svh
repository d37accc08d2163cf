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

// Long runs drop each log record once it has been scanned, to bound memory
bit gc_log_trim = 0;

// Units of the programs issued, by kind
longint gc_data_units = 0;
longint gc_pad_units = 0;
longint gc_summary_units = 0;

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
        if (gc_log_trim) void'(aqf_tb_pkg::flash.log.pop_front());
        else gc_log_scanned++;
        if (op.op == aqf_pkg::FlashProgram) begin
          if (op.page == aqf_pkg::SummaryPage) gc_summary_units += op.beats.size();
          else
            foreach (op.beats[b])
              if (op.beats[b].lpn == aqf_pkg::PadLpn) gc_pad_units++;
              else gc_data_units++;
        end
        if (op.op != aqf_pkg::FlashErase) continue;
        gc_erases_seen++;
        if (gc_erases_seen % gc_erase_sample == 0) check_erase(op);
      end
    end
  join_none
endtask

// Long runs print their counters every +progress=N cycles. The flush keeps
// the log current when stdout is a file.
task automatic start_progress();
  longint period = 0;
  if (!$value$plusargs("progress=%d", period) || period <= 0) return;
  fork
    forever begin
      wait_cycles(int'(period));
      $display("progress: cycle %0d, host commands accepted %0d completed %0d, erases %0d, program units data %0d pad %0d summary %0d",
               cycle, host.accepted, host.completed, gc_erases_seen, gc_data_units,
               gc_pad_units, gc_summary_units);
      $fflush();
    end
  join_none
endtask

task automatic gc_start_test(string geometry);
  ref_start(geometry);
  start_erase_monitor();
  start_progress();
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
      if (ref_obs.last_complete_cycle > last_complete) last_complete = ref_obs.last_complete_cycle;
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

// Host write units accepted and completed, for the drift of live counts
class wear_host_units extends aqf_tb_pkg::aqf_observer;
  int length_of[int];
  longint accepted = 0;
  longint completed = 0;

  virtual function void on_accept(aqf_pkg::host_cmd_t cmd, longint cycle);
    if (cmd.op != aqf_pkg::HostWrite) return;
    length_of[int'(cmd.tag)] = int'(cmd.length);
    accepted += longint'(cmd.length);
  endfunction

  virtual function void on_complete(aqf_pkg::host_cpl_t cpl, longint cycle);
    if (!length_of.exists(int'(cpl.tag))) return;
    completed += longint'(length_of[int'(cpl.tag)]);
    length_of.delete(int'(cpl.tag));
  endfunction
endclass

// Superblock states and erase counts rebuilt from the flash log alone. A
// superblock is closed once the summary programs of every die have passed,
// and it is taken as a victim at the first GC read of its summary page.
class wear_tracker;
  typedef enum {
    VictimNone,
    VictimGreedy,
    VictimWear,
    VictimUnknown
  } victim_class_e;

  localparam int WearBand = 3;

  int summary_passes[int];
  longint closed_at[int];
  bit collecting[int];
  aqf_tb_pkg::aqf_flash_op pending[$];
  int scanned;
  aqf_ref_pkg::aqf_ref_model model;
  wear_host_units host_units;

  // Completed host write units over the last stretch of cycles
  longint completed_cycle[$];
  longint completed_units[$];

  // FREE_COUNT samples from the test
  longint free_cycle[$];
  int free_value[$];

  // Victim events, with the spread of the closed superblocks at the summary
  // read (late) and without the superblocks that closed in the selection
  // window before it (early)
  longint window;
  int victim_block[$];
  longint victim_cycle[$];
  int victim_erases[$];
  int victim_min_early[$];
  int victim_max_early[$];
  int victim_min_late[$];
  int victim_max_late[$];
  bit victim_closed[$];

  // Live units by the model at the summary read: the victim's own, the
  // least of the other superblocks closed before the window and of those
  // closed by the read, and the drift that bounds the block's counts
  int victim_model[$];
  int victim_other_early[$];
  int victim_other_late[$];
  int victim_other_block[$];
  longint victim_drift[$];

  // Results of judge()
  int wear_checked;
  int greedy_checked;
  int undecided;
  int wear_taken;
  int band_shut;
  int band_unknown;

  function new(longint window, aqf_ref_pkg::aqf_ref_model model);
    this.window = window;
    this.model = model;
    host_units = new();
  endfunction

  function void note_free(longint at, int value);
    free_cycle.push_back(at);
    free_value.push_back(value);
  endfunction

  // Lowest and highest FREE_COUNT sample over a span of cycles, taking in
  // the samples on either side of it. A change that comes and goes between
  // two samples is missed, so the sampling period must stay well under the
  // time between two superblock openings.
  function bit free_range(longint from, longint to, output int low, output int high);
    int first = -1;
    int last = -1;
    low = 1 << 30;
    high = -1;
    foreach (free_cycle[i]) begin
      if (free_cycle[i] <= from) first = i;
      if (free_cycle[i] >= to && last < 0) last = i;
    end
    if (first < 0 || last < 0) return 1'b0;
    for (int i = first; i <= last; i++) begin
      if (free_value[i] < low) low = free_value[i];
      if (free_value[i] > high) high = free_value[i];
    end
    return 1'b1;
  endfunction

  function void close_passed(longint cutoff);
    aqf_tb_pkg::aqf_flash_op waiting[$];
    foreach (pending[i]) begin
      aqf_tb_pkg::aqf_flash_op op = pending[i];
      if (op.complete_cycle == 0 || op.complete_cycle > cutoff) begin
        waiting.push_back(op);
        continue;
      end
      if (op.status != aqf_pkg::FlashPass) continue;
      if (!summary_passes.exists(op.block)) summary_passes[op.block] = 0;
      summary_passes[op.block]++;
      if (summary_passes[op.block] == aqf_pkg::Dies) closed_at[op.block] = op.complete_cycle;
    end
    pending = waiting;
  endfunction

  // Summary programs are applied in the order of their completions against
  // the issue cycles of later operations, so a late scan sees the same
  // closed set as a scan every cycle would
  function void scan(longint now);
    if (completed_units.size() == 0 || completed_units[$] != host_units.completed) begin
      completed_cycle.push_back(now);
      completed_units.push_back(host_units.completed);
    end
    while (completed_cycle.size() > 1 && completed_cycle[1] < now - 4 * window - 1000) begin
      void'(completed_cycle.pop_front());
      void'(completed_units.pop_front());
    end
    close_passed(now);
    while (scanned < aqf_tb_pkg::flash.log.size()) begin
      aqf_tb_pkg::aqf_flash_op op = aqf_tb_pkg::flash.log[scanned];
      scanned++;
      close_passed(op.issue_cycle);
      case (op.op)
        aqf_pkg::FlashProgram: if (op.page == aqf_pkg::SummaryPage) pending.push_back(op);
        aqf_pkg::FlashErase: begin
          closed_at.delete(op.block);
          collecting.delete(op.block);
          summary_passes.delete(op.block);
        end
        default:
          if (!op.to_host && op.page == aqf_pkg::SummaryPage && !collecting.exists(op.block))
            take_victim(op.block, op.issue_cycle, now);
      endcase
    end
  endfunction

  // A /C map superblock holds translation pages, whose spare LPN has bit 31
  // set. The wear rule covers data superblocks only, and map victims follow
  // their own rule, so neither counts here.
  function bit map_block(int block);
    bit programmed;
    longint token;
    logic [31:0] lpn;
    logic [47:0] seq;
    void'(aqf_tb_pkg::flash.get_unit(0, 0, block, 0, 0, programmed, token, lpn, seq));
    return programmed && lpn[31];
  endfunction

  // Units of a superblock that hold the model's latest data of their LPN
  function int valid_units(int block);
    int count = 0;
    for (int die = 0; die < aqf_pkg::Dies; die++)
      for (int plane = 0; plane < aqf_pkg::Planes; plane++)
        for (int page = 0; page < aqf_pkg::SummaryPage; page++)
          for (int unit = 0; unit < aqf_pkg::UnitsPerPage; unit++) begin
            bit programmed;
            longint token;
            logic [31:0] lpn;
            logic [47:0] seq;
            gc_ref_model_t::lpn_state_t state;
            void'(aqf_tb_pkg::flash.get_unit(die, plane, block, page, unit, programmed, token,
                                             lpn, seq));
            if (!programmed || longint'(lpn) >= longint'(aqf_pkg::LogicalUnits)) continue;
            state = model.lpn_state(longint'(lpn));
            if (state.kind == gc_ref_model_t::UnitData && state.seq == seq) count++;
          end
    return count;
  endfunction

  // Completed host write units at a cycle (the earliest kept if older)
  function longint completed_by(longint at);
    longint units = completed_units.size() != 0 ? completed_units[0] : 0;
    foreach (completed_cycle[i]) if (completed_cycle[i] <= at) units = completed_units[i];
    return units;
  endfunction

  // Least and largest erase count of the closed data superblocks that
  // closed before a cycle, low -1 when there is none
  function void spread(longint cutoff, output int low, output int high);
    low = -1;
    high = 0;
    foreach (closed_at[sb]) begin
      int count;
      if (closed_at[sb] >= cutoff || map_block(sb)) continue;
      count = aqf_tb_pkg::flash.erase_count_seen(sb);
      if (low < 0 || count < low) low = count;
      if (count > high) high = count;
    end
  endfunction

  function void take_victim(int block, longint at, longint now);
    int low;
    int high;
    int other_early = -1;
    int other_late = -1;
    int other_block = -1;
    if (map_block(block)) begin
      collecting[block] = 1;
      closed_at.delete(block);
      return;
    end

    // The block sees a summary completion a few cycles after the NAND model
    // records it, hence the margin of the early view
    victim_closed.push_back(closed_at.exists(block));
    spread(at - window - 100, low, high);
    victim_min_early.push_back(low);
    victim_max_early.push_back(high);
    spread(at + 1, low, high);
    victim_min_late.push_back(low);
    victim_max_late.push_back(high);

    // The model takes a write at its acceptance and the block drops the old
    // unit by its completion, and a closed superblock's live units only fall.
    // At the decision the victim thus has at least its model count now, and
    // another superblock at most its model count now plus the write units
    // accepted by now and not completed at the start of the window.
    victim_model.push_back(valid_units(block));
    foreach (closed_at[sb]) begin
      int count;
      if (sb == block || closed_at[sb] > at || map_block(sb)) continue;
      count = valid_units(sb);
      if (other_late < 0 || count < other_late) other_late = count;
      if (closed_at[sb] < at - window - 100 && (other_early < 0 || count < other_early)) begin
        other_early = count;
        other_block = sb;
      end
    end
    victim_other_early.push_back(other_early);
    victim_other_late.push_back(other_late);
    victim_other_block.push_back(other_block);
    victim_drift.push_back(host_units.accepted - completed_by(at - window - 100));

    victim_block.push_back(block);
    victim_cycle.push_back(at);
    victim_erases.push_back(aqf_tb_pkg::flash.erase_count_seen(block));
    collecting[block] = 1;
    closed_at.delete(block);
  endfunction

  // The victim had more live units than another closed superblock when it
  // was chosen, so it was not the greedy choice
  function bit not_greedy(int v);
    return victim_other_early[v] >= 0 &&
        longint'(victim_model[v]) > longint'(victim_other_early[v]) + victim_drift[v];
  endfunction

  // FREE_COUNT over the selection window of a victim: 1 at or above the
  // band everywhere, 0 below it everywhere, -1 either way
  function int band_open(int v);
    int low;
    int high;
    int floor = int'(aqf_pkg::DefaultReserve) + WearBand;
    if (!free_range(victim_cycle[v] - window - 100, victim_cycle[v], low, high)) return -1;
    if (low >= floor) return 1;
    if (high < floor) return 0;
    return -1;
  endfunction

  // Victims from a cycle to another whose window did not read FREE_COUNT at
  // or above the band throughout
  function int band_held(longint from, longint to);
    int count = 0;
    foreach (victim_block[v])
      if (victim_cycle[v] >= from && victim_cycle[v] <= to && band_open(v) != 1) count++;
    return count;
  endfunction

  // Every data victim since reset against the wear rule. While the spread
  // exceeds the threshold, the data victim before was not a wear-leveling
  // one and FREE_COUNT is at or above RESERVE plus the band, the victim must
  // have the least erase count of the closed data superblocks (it is then
  // either W or the greedy choice that has it). Every other victim must be
  // the greedy choice, which is checked where the model shows it had more
  // live units than another closed superblock. A least-erased victim is W
  // only where the model shows the same, and of unknown class otherwise. A
  // decision falls somewhere in the selection window before its summary
  // read, so its trigger, least count and band are known only when both
  // ends of the window agree, and threshold_cycle marks the threshold write.
  function void judge(int threshold, int old_threshold, longint threshold_cycle,
                      bit cold_blocks[int], int first);
    victim_class_e previous = VictimNone;
    wear_checked = 0;
    greedy_checked = 0;
    undecided = 0;
    wear_taken = 0;
    band_shut = 0;
    band_unknown = 0;
    foreach (victim_block[v]) begin
      int block = victim_block[v];
      longint at = victim_cycle[v];
      int band = band_open(v);
      bit trigger_known;
      bit trigger;
      bit min_known;
      bit is_min;
      bit rule_wear;
      bit rule_greedy;
      victim_class_e current = VictimUnknown;
      if (!victim_closed[v]) begin
        if (v >= first) tb_error($sformatf("victim %0d at cycle %0d was not a closed superblock",
                                           block, at));
        previous = VictimUnknown;
        continue;
      end
      begin
        int limit_early = at - window < threshold_cycle ? old_threshold : threshold;
        int limit_late = at < threshold_cycle ? old_threshold : threshold;
        bit trigger_early = victim_min_early[v] >= 0 &&
            victim_max_early[v] - victim_min_early[v] > limit_early;
        bit trigger_late = victim_max_late[v] - victim_min_late[v] > limit_late;
        bit min_early = victim_min_early[v] < 0 || victim_erases[v] <= victim_min_early[v];
        bit min_late = victim_erases[v] == victim_min_late[v];
        trigger_known = trigger_early == trigger_late;
        trigger = trigger_late;
        min_known = min_early == min_late;
        is_min = min_late;
      end
      rule_wear = previous != VictimWear && previous != VictimUnknown && trigger_known &&
          trigger && band == 1;
      rule_greedy = previous == VictimWear || (trigger_known && !trigger) || band == 0 ||
          (min_known && !is_min);

      if (rule_wear && min_known) begin
        if (v >= first) begin
          wear_checked++;
          if (!is_min)
            tb_error($sformatf("victim %0d at cycle %0d has erase count %0d, the least of the closed superblocks is %0d (spread %0d to %0d)",
                               block, at, victim_erases[v], victim_min_late[v],
                               victim_min_late[v], victim_max_late[v]));
        end
        if (is_min && not_greedy(v)) current = VictimWear;
      end else if (rule_greedy) begin
        if (v >= first) begin
          greedy_checked++;
          if (not_greedy(v))
            tb_error($sformatf("%ssuperblock %0d (erase count %0d) taken at cycle %0d as a greedy victim with %0d live units, superblock %0d had at most %0d (erase spread %0d to %0d, FREE_COUNT band %0d, victim before %s)",
                               cold_blocks.exists(block) ? "cold " : "", block, victim_erases[v],
                               at, victim_model[v], victim_other_block[v],
                               longint'(victim_other_early[v]) + victim_drift[v],
                               victim_min_late[v], victim_max_late[v], band,
                               previous.name()));
        end
        if (!not_greedy(v)) current = VictimGreedy;
      end else begin
        if (v >= first) undecided++;
        if (min_known && is_min && not_greedy(v)) current = VictimWear;
      end
      if (v >= first) begin
        if (current == VictimWear) wear_taken++;
        if (band == 0) band_shut++;
        if (band < 0) band_unknown++;
      end
      previous = current;
    end
  endfunction
endclass

// Valid units of a superblock by the reference model: units whose spare
// holds the LPN's latest sequence number
function automatic int model_valid_units(int block);
  int count = 0;
  for (int die = 0; die < aqf_pkg::Dies; die++)
    for (int plane = 0; plane < aqf_pkg::Planes; plane++)
      for (int page = 0; page < aqf_pkg::SummaryPage; page++)
        for (int unit = 0; unit < aqf_pkg::UnitsPerPage; unit++) begin
          bit programmed;
          longint token;
          logic [31:0] lpn;
          logic [47:0] seq;
          gc_ref_model_t::lpn_state_t state;
          void'(aqf_tb_pkg::flash.get_unit(die, plane, block, page, unit, programmed, token, lpn,
                                           seq));
          if (!programmed || longint'(lpn) >= longint'(aqf_pkg::LogicalUnits)) continue;
          state = ref_model.lpn_state(longint'(lpn));
          if (state.kind == gc_ref_model_t::UnitData && state.seq == seq) count++;
        end
  return count;
endfunction

// Static wear leveling under unbroken host writes. Cold data sits in
// superblocks that greedy GC never takes, hot writes wear the others, and
// once the erase spread of the closed superblocks passes WEAR_THRESHOLD
// every other data victim must be the least-erased closed superblock. The
// watermarks keep their reset values, where the pacing holds the free count
// at the lower edge of the band that takes no wear-leveling victim.
localparam int WearFreePeriod = 20;

bit wear_free_sampling = 1'b0;

// FREE_COUNT samples for the band of the wear rule
task automatic start_wear_free_sampler(wear_tracker tracker, int period);
  wear_free_sampling = 1'b1;
  fork
    while (wear_free_sampling) begin
      int unsigned value;
      reg_read(aqf_tb_pkg::RegFreeCount, value);
      tracker.note_free(cycle, int'(value));
      wait_cycles(period);
    end
  join_none
endtask

task automatic test_wear_level();
  int cold_span = 2400;
  int hot_span = 3000;
  int write_budget = 60000;
  int threshold = 1;
  int wanted_wear_victims = 3;
  longint threshold_cycle;
  bit cold_blocks[int];
  int writes = 0;
  int wear_victims = 0;
  int first_victim;
  int unsigned spread;
  int max_erases;
  wear_tracker tracker;

  gc_start_test("small");

  // A victim is chosen before its first summary read reaches the die, which
  // can wait behind one program and one erase there
  tracker = new(aqf_tb_pkg::flash.t_program + aqf_tb_pkg::flash.t_erase + 500, ref_model);
  add_observer(tracker.host_units);
  start_wear_free_sampler(tracker, WearFreePeriod);

  // Cold data first, then hot writes on the LPNs above it only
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
  fork
    forever begin
      @(posedge clk);
      tracker.scan(cycle);
    end
  join_none

  // Hot writes until some superblock has been erased twice
  do begin
    random_writes(64, hot_span, cold_span);
    writes += 64;
    max_erases = 0;
    for (int sb = 0; sb < aqf_pkg::Superblocks; sb++)
      if (aqf_tb_pkg::flash.erase_count_seen(sb) > max_erases)
        max_erases = aqf_tb_pkg::flash.erase_count_seen(sb);
  end while (max_erases < threshold + 1 && writes < write_budget);
  host.wait_done();
  wait_cycles(200);
  foreach (cold_blocks[sb])
    if (aqf_tb_pkg::flash.erase_count_seen(sb) != 0)
      error($sformatf("cold superblock %0d erased %0d times by greedy GC", sb,
                      aqf_tb_pkg::flash.erase_count_seen(sb)));
  reg_read(aqf_tb_pkg::RegEraseSpread, spread);
  $display("wear_level: %0d hot writes, %0d cold superblocks, largest erase count %0d, ERASE_SPREAD %0d to %0d",
           writes, cold_blocks.size(), max_erases, spread[15:0], spread[31:16]);
  if (max_erases < threshold + 1) begin
    error($sformatf("no superblock was erased %0d times within %0d writes", threshold + 1,
                    write_budget));
    gc_finish(cold_span + hot_span);
    return;
  end

  // Lower the threshold and keep writing, with no pause, until cold
  // superblocks are taken
  apb.apb_write(aqf_tb_pkg::RegWearThreshold, threshold);
  threshold_cycle = cycle;
  first_victim = tracker.victim_block.size();
  writes = 0;
  do begin
    random_writes(64, hot_span, cold_span);
    writes += 64;
    wear_victims = 0;
    foreach (cold_blocks[sb]) if (aqf_tb_pkg::flash.erase_count_seen(sb) != 0) wear_victims++;
  end while (wear_victims < wanted_wear_victims && writes < write_budget);
  host.wait_done();
  wait_cycles(200);

  tracker.judge(threshold, aqf_pkg::DefaultWearThreshold, threshold_cycle, cold_blocks,
                first_victim);
  reg_read(aqf_tb_pkg::RegEraseSpread, spread);
  $display("wear_level: %0d writes after WEAR_THRESHOLD %0d, %0d of %0d cold superblocks collected, ERASE_SPREAD %0d to %0d",
           writes, threshold, wear_victims, cold_blocks.size(), spread[15:0], spread[31:16]);
  $display("wear_level: %0d victims, %0d checked under the wear rule, %0d checked as greedy, %0d undecided, %0d shown to be wear-leveling",
           tracker.victim_block.size() - first_victim, tracker.wear_checked,
           tracker.greedy_checked, tracker.undecided, tracker.wear_taken);
  $display("wear_level: %0d victims with FREE_COUNT below RESERVE + %0d in their window, %0d with it on both sides",
           tracker.band_shut, wear_tracker::WearBand, tracker.band_unknown);
  wear_free_sampling = 1'b0;
  if (wear_victims == 0) error("no cold superblock was collected by wear leveling");
  if (tracker.wear_checked == 0) error("no victim was decided under the wear rule");
  if (tracker.wear_taken == 0) error("no victim was shown to be a wear-leveling victim");
  gc_finish(cold_span + hot_span);
endtask

// Relocated units per victim, and every program issued, both from the
// flash command ports. An erase of a block must come after the program of
// every unit relocated out of it has passed, unless that unit's LPN has
// newer data since.
class erase_order_watch;
  typedef struct {
    logic [31:0] lpn;
    logic [47:0] seq;
    longint read_done;
  } relocation_t;

  relocation_t relocated[int][$];
  aqf_tb_pkg::aqf_flash_op reads[$];
  aqf_tb_pkg::aqf_flash_op programs[string][$];
  aqf_tb_pkg::aqf_flash_op erases[$];
  int scanned;

  int erases_checked;
  int units_checked;
  int units_superseded;
  int failures;
  longint longest_hold;
  int held_erases;
  longint hold_floor;

  function new(longint hold_floor);
    this.hold_floor = hold_floor;
  endfunction

  static function string key(logic [31:0] lpn, logic [47:0] seq);
    return $sformatf("%0h:%0h", lpn, seq);
  endfunction

  function void scan(longint now, aqf_ref_pkg::aqf_ref_model model);
    aqf_tb_pkg::aqf_flash_op waiting[$];

    while (scanned < aqf_tb_pkg::flash.log.size()) begin
      aqf_tb_pkg::aqf_flash_op op = aqf_tb_pkg::flash.log[scanned];
      scanned++;
      case (op.op)
        aqf_pkg::FlashProgram: begin
          if (op.page == 0) relocated.delete(op.block);
          if (op.page != aqf_pkg::SummaryPage)
            foreach (op.beats[b])
              if (op.beats[b].lpn != aqf_pkg::PadLpn)
                programs[key(op.beats[b].lpn, op.beats[b].seq)].push_back(op);
        end
        aqf_pkg::FlashErase: erases.push_back(op);
        default: if (!op.to_host && op.page < aqf_pkg::SummaryPage) reads.push_back(op);
      endcase
    end

    // Relocation reads, once they have passed
    foreach (reads[i]) begin
      aqf_tb_pkg::aqf_flash_op op = reads[i];
      relocation_t unit;
      bit programmed;
      longint token;
      int plane = $clog2(op.planes);
      if (op.complete_cycle == 0) begin
        waiting.push_back(op);
        continue;
      end
      if (op.status != aqf_pkg::FlashPass) continue;
      void'(aqf_tb_pkg::flash.get_unit(op.die, plane, op.block, op.page, op.unit, programmed,
                                       token, unit.lpn, unit.seq));
      unit.read_done = op.complete_cycle;
      if (programmed) relocated[op.block].push_back(unit);
    end
    reads = waiting;

    // Erases a few cycles after their header, so that every completion
    // taken before it has its cycle recorded
    while (erases.size() != 0 && erases[0].issue_cycle + 4 < now) begin
      aqf_tb_pkg::aqf_flash_op erase = erases.pop_front();
      check(erase, model);
    end
  endfunction

  function void check(aqf_tb_pkg::aqf_flash_op erase, aqf_ref_pkg::aqf_ref_model model);
    longint last_pass = 0;
    longint last_read = 0;
    relocation_t units[$];
    erases_checked++;
    if (!relocated.exists(erase.block)) return;
    units = relocated[erase.block];
    foreach (units[i]) begin
      relocation_t unit = units[i];
      string unit_key = key(unit.lpn, unit.seq);
      gc_ref_model_t::lpn_state_t state = model.lpn_state(longint'(unit.lpn));
      aqf_tb_pkg::aqf_flash_op copies[$];
      longint passed = 0;
      if (state.kind != gc_ref_model_t::UnitData || state.seq != unit.seq) begin
        units_superseded++;
        continue;
      end
      units_checked++;
      if (programs.exists(unit_key)) copies = programs[unit_key];
      foreach (copies[p]) begin
        aqf_tb_pkg::aqf_flash_op copy_op = copies[p];
        if (copy_op.block == erase.block || copy_op.issue_cycle < unit.read_done) continue;
        if (copy_op.complete_cycle != 0 && copy_op.complete_cycle < erase.issue_cycle &&
            copy_op.status == aqf_pkg::FlashPass)
          if (passed == 0 || copy_op.complete_cycle < passed) passed = copy_op.complete_cycle;
      end
      if (passed == 0) begin
        failures++;
        if (failures <= 10)
          tb_error($sformatf("erase of block %0d on die %0d issued at %0d before the program of relocated LPN 0x%0h seq %0d passed",
                             erase.block, erase.die, erase.issue_cycle, unit.lpn, unit.seq));
        continue;
      end
      if (passed > last_pass) last_pass = passed;
      if (unit.read_done > last_read) last_read = unit.read_done;
    end
    if (last_pass != 0 && last_pass - last_read >= hold_floor) held_erases++;
    if (last_pass != 0 && erase.issue_cycle - last_read > longest_hold)
      longest_hold = erase.issue_cycle - last_read;
  endfunction
endclass

// A victim's relocated units sit in GC programs that are padded late and
// programmed slowly, so its erase must wait for them
task automatic test_gc_erase_after_program();
  int span = 4800;
  int trimmed_span = 2400;
  int keep_every = 96;
  int slow_program = 30000;
  int pad_timeout = 20000;
  int normal_program = aqf_tb_pkg::flash.t_program;
  int kept[$];
  int unsigned free_count;
  int unsigned gc_status;
  longint gc_cycle;
  erase_order_watch watch;

  gc_start_test("small");
  watch = new(slow_program / 2);
  fork
    forever begin
      @(posedge clk);
      watch.scan(cycle, ref_model);
    end
  join_none

  // Ten superblocks of sequential data. The first five keep one LPN in
  // every 96, so they become the least valid victims.
  fill_range(span, 8);
  host.wait_done();
  for (int base = 0; base < trimmed_span; base += keep_every) begin
    int keep = base + keep_every / 2;
    kept.push_back(keep);
    for (int lpn = base; lpn < base + keep_every; lpn += 32) begin
      int last = (lpn + 32 < base + keep_every) ? lpn + 32 : base + keep_every;
      if (keep >= lpn && keep < last) begin
        if (keep > lpn) send_op(aqf_pkg::HostTrim, lpn, keep - lpn);
        if (last > keep + 1) send_op(aqf_pkg::HostTrim, keep + 1, last - keep - 1);
      end else begin
        send_op(aqf_pkg::HostTrim, lpn, last - lpn);
      end
    end
  end
  send_op(aqf_pkg::HostFlush, 0, 32);
  host.wait_done();
  wait_cycles(4 * aqf_tb_pkg::flash.t_program);

  // Slow programs and a long pad timeout, then GC for a few superblocks
  aqf_tb_pkg::flash.set_timing(aqf_tb_pkg::flash.t_read, slow_program, aqf_tb_pkg::flash.t_erase,
                               aqf_tb_pkg::flash.t_suspend, aqf_tb_pkg::flash.t_transfer);
  apb.apb_write(aqf_tb_pkg::RegPadTimeout, pad_timeout);
  reg_read(aqf_tb_pkg::RegFreeCount, free_count);
  apb.apb_write(aqf_tb_pkg::RegGcStop, free_count + 2);
  apb.apb_write(aqf_tb_pkg::RegGcStart, free_count + 2);
  gc_cycle = cycle;
  $display("gc_erase_after_program: GC started at cycle %0d with %0d free", gc_cycle, free_count);

  do begin
    wait_cycles(500);
    reg_read(GcRegGcStatus, gc_status);
    reg_read(aqf_tb_pkg::RegFreeCount, free_count);
  end while ((gc_status[0] || watch.held_erases == 0) && cycle < max_cycles - 300000);
  wait_cycles(slow_program + pad_timeout);

  // Normal timing again, then the kept LPNs read back
  aqf_tb_pkg::flash.set_timing(aqf_tb_pkg::flash.t_read, normal_program,
                               aqf_tb_pkg::flash.t_erase, aqf_tb_pkg::flash.t_suspend,
                               aqf_tb_pkg::flash.t_transfer);
  apb.apb_write(aqf_tb_pkg::RegPadTimeout, aqf_pkg::DefaultPadTimeout);
  apb.apb_write(aqf_tb_pkg::RegGcStart, aqf_pkg::DefaultGcStart);
  apb.apb_write(aqf_tb_pkg::RegGcStop, aqf_pkg::DefaultGcStop);
  foreach (kept[i]) send_op(aqf_pkg::HostRead, kept[i], 1);
  host.wait_done();

  $display("gc_erase_after_program: %0d erases checked, %0d relocated units checked, %0d superseded",
           watch.erases_checked, watch.units_checked, watch.units_superseded);
  $display("gc_erase_after_program: %0d erases held at least %0d cycles for their programs, longest from last relocation read to erase %0d cycles",
           watch.held_erases, watch.hold_floor, watch.longest_hold);
  if (watch.units_checked == 0) error("no relocated unit was checked against an erase");
  if (watch.held_erases == 0) error("no erase had to wait for a slow GC program");
  if (watch.failures != 0)
    error($sformatf("%0d relocated units were erased before their program passed",
                    watch.failures));
  gc_finish(span);
endtask

// Largest sequence number in the spare of any programmed unit on NAND
function automatic longint unsigned nand_seq_max(output int units);
  longint unsigned largest = 0;
  units = 0;
  foreach (aqf_tb_pkg::flash.units[key]) begin
    aqf_pkg::pua_t pua = aqf_pkg::pua_t'(key);
    if (!aqf_tb_pkg::flash.units[key].programmed ||
        aqf_tb_pkg::flash.units[key].lpn == aqf_pkg::PadLpn || pua.page == aqf_pkg::SummaryPage)
      continue;
    units++;
    if (longint'(aqf_tb_pkg::flash.units[key].seq) > largest)
      largest = longint'(aqf_tb_pkg::flash.units[key].seq);
  end
  return largest;
endfunction

task automatic read_seq_next(output longint unsigned value);
  logic [31:0] low;
  logic [31:0] high;
  apb_read_value(aqf_tb_pkg::RegSeqNextHi, high);
  apb_read_value(aqf_tb_pkg::RegSeqNextLo, low);
  value = {high[15:0], low};
endtask

// Reset in mid-traffic, then the power-loss rebuild of SEQ_NEXT from the
// spares on NAND, and new writes numbered above every old unit
task automatic test_seq_next_rebuild();
  int span = 3000;
  int waited = 0;
  int units_scanned;
  int pad;
  longint unsigned model_next;
  longint unsigned largest;
  longint unsigned seq_next;
  longint unsigned new_smallest;
  int new_units = 0;

  gc_start_test("small");
  fill_range(span, 8);
  host.wait_done();

  // Writes in flight and a program running at the reset
  for (int i = 0; i < 600; i++) send_op(aqf_pkg::HostWrite, $urandom_range(0, span - 1), 1);
  while (!(count_programs_open(cycle) > 0 && host.outstanding() > 0) && waited < 100000) begin
    wait_cycles(1);
    waited++;
  end
  if (host.outstanding() == 0) error("no write was outstanding at the reset");
  model_next = ref_model.seq_next;
  $display("seq_next_rebuild: reset at cycle %0d with %0d commands outstanding, next number %0d",
           cycle, host.outstanding(), model_next);
  reset_dut(8);
  reg_poll(aqf_tb_pkg::RegStatus, aqf_tb_pkg::StatusReady, 1'b1);

  // The counter restarts at its reset value, and the spares left on NAND
  // were all numbered before the reset
  read_seq_next(seq_next);
  if (seq_next != 1) error($sformatf("SEQ_NEXT reads %0d after reset, expected 1", seq_next));
  largest = nand_seq_max(units_scanned);
  $display("seq_next_rebuild: %0d units on NAND, largest sequence number %0d", units_scanned,
           largest);
  if (units_scanned == 0) error("no programmed unit on NAND to rebuild from");
  if (largest >= model_next)
    error($sformatf("a spare holds sequence number %0d, not yet given out at the reset (%0d)",
                    largest, model_next));

  // Firmware rebuild: format with erase, then SEQ_NEXT above every spare
  ref_model.format();
`ifndef AQF_VARIANT_C
  dram.fill(0, longint'(aqf_pkg::LogicalUnits), 32'hFFFF_FFFF);
`endif
  pad = buffer.reserve_pad();
  apb.apb_write(aqf_tb_pkg::RegPadHandle, 32'(pad));
  apb.apb_write(aqf_tb_pkg::RegCmd,
                (32'd1 << aqf_tb_pkg::CmdFormat) | (32'd1 << aqf_tb_pkg::CmdErase));
  reg_poll(aqf_tb_pkg::RegStatus, aqf_tb_pkg::StatusFormatBusy, 1'b0);
  apb.apb_write(aqf_tb_pkg::RegSeqNextHi, 32'((largest + 1) >> 32));
  apb.apb_write(aqf_tb_pkg::RegSeqNextLo, 32'(largest + 1));
  read_seq_next(seq_next);
  $display("seq_next_rebuild: SEQ_NEXT loaded with %0d, reads %0d", largest + 1, seq_next);
  if (seq_next != largest + 1 || seq_next <= largest)
    error($sformatf("SEQ_NEXT reads %0d after loading %0d", seq_next, largest + 1));
  ref_model.set_seq_next(largest + 1);
  apb.apb_write(aqf_tb_pkg::RegCtrl, 32'd1 << aqf_tb_pkg::CtrlEnable);

  // New writes, read back from NAND after a flush
  fill_range(span / 2, 8);
  for (int i = 0; i < 400; i++) send_op(aqf_pkg::HostWrite, $urandom_range(0, span / 2 - 1), 1);
  send_op(aqf_pkg::HostFlush, 0, 32);
  host.wait_done();
  for (int lpn = 0; lpn < span / 2; lpn += 32) send_op(aqf_pkg::HostRead, lpn, 32);
  host.wait_done();
  new_smallest = '1;
  foreach (aqf_tb_pkg::flash.units[key]) begin
    aqf_pkg::pua_t pua = aqf_pkg::pua_t'(key);
    if (!aqf_tb_pkg::flash.units[key].programmed ||
        aqf_tb_pkg::flash.units[key].lpn == aqf_pkg::PadLpn || pua.page == aqf_pkg::SummaryPage)
      continue;
    new_units++;
    if (longint'(aqf_tb_pkg::flash.units[key].seq) < new_smallest)
      new_smallest = longint'(aqf_tb_pkg::flash.units[key].seq);
  end
  $display("seq_next_rebuild: %0d units written after the rebuild, smallest sequence number %0d",
           new_units, new_smallest);
  if (new_units == 0) error("no unit was programmed after the rebuild");
  else if (new_smallest <= largest)
    error($sformatf("a unit written after the rebuild has sequence number %0d, not above %0d",
                    new_smallest, largest));
  gc_finish(span);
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

  // Writes until an erase starts, then no more traffic. New writes wait
  // while 64 commands are outstanding, because paced writes that hold every
  // tag would keep the reads below from being sent until the erase is over.
  while (erase == null && cycle < max_cycles - 200000) begin
    if (host.outstanding() < 64) random_writes(16, GcSpan);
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
  longint worst_wait = -1;
  int worst_die;
  longint worst_oldest;
  longint worst_issue;
  longint mix_start;
  longint mix_cycles;
  longint mix_writes = 0;

  void'($value$plusargs("read_wait_commands=%d", commands));
  gc_start_test("small");
  aqf_tb_pkg::flash.set_timing(200, 3000, 10000, 50, aqf_tb_pkg::flash.t_transfer);
  bound = aqf_tb_pkg::flash.t_suspend + aqf_tb_pkg::flash.t_read;
  fill_range(GcSpan, 8);
  writes_until_gc(GcSpan, 40000);
  host.wait_done();
  ops_base = aqf_tb_pkg::flash.log.size();
  probes.latency.delete();

  mix_start = cycle;
  for (int i = 0; i < commands; i++) begin
    if ($urandom_range(0, 99) < read_percent)
      send_op(aqf_pkg::HostRead, $urandom_range(0, GcSpan - 1), 1);
    else begin
      send_op(aqf_pkg::HostWrite, $urandom_range(0, GcSpan - 1), 1);
      mix_writes++;
    end
  end
  host.wait_done();
  mix_cycles = cycle - mix_start;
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
    if (wait_time > worst_wait) begin
      worst_wait = wait_time;
      worst_die = op.die;
      worst_oldest = oldest;
      worst_issue = op.issue_cycle;
    end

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
  $display("read_wait: %0d host write units in %0d cycles, %0d units per million cycles",
           mix_writes, mix_cycles, mix_cycles > 0 ? mix_writes * 1000000 / mix_cycles : 0);
  if (worst_wait >= 0)
    $display("read_wait: longest wait on die %0d, oldest from cycle %0d, issued at cycle %0d",
             worst_die, worst_oldest, worst_issue);
  if (waits.size() < commands * read_percent / 200) error("too few host reads reached NAND");
  if (max_of(waits) > bound)
    error($sformatf("host read wait of %0d cycles exceeds suspend latency plus tR (%0d)",
                    max_of(waits), bound));
  gc_finish(GcSpan);
endtask

// Intake to enqueue on a map hit while GC collects (perf build)
`ifndef AQF_VARIANT_C
task automatic test_latency_gc();
  int span = 20000;
  // Paced writes hold their tags, so the writes in flight are kept to 16
  // commands and the reads always find a tag
  int write_backlog = 16;
  longint latencies[$];
  longint miss_latencies[$];
  int misses = 0;
  int unsigned gc_units_start;
  int unsigned gc_units_end;
  int erases_start;
  longint gc_cycle_start;
  longint fill_done_cycle;
  int pairs = 0;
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
  fill_done_cycle = cycle;

  // AXI read lines, for the hit test
  fork
    forever begin
      @(negedge clk);
      if (dut.m_axi_arvalid_o && dut.m_axi_arready_i) axi_lines.push_back(longint'(dut.m_axi_araddr_o) >> 5);
    end
  join_none

  // Overwrite until GC collects, keeping it busy with more overwrites
  fork
    for (int i = 0; i < 40000 && !stop_writes; i++) begin
      while (host.outstanding() >= write_backlog) @(posedge clk);
      if (stop_writes) break;
      send_op(aqf_pkg::HostWrite, $urandom_range(0, span - 1), 32);
    end
  join_none
  do begin
    wait_cycles(200);
    reg_read(GcRegGcStatus, gc_status);
  end while (!gc_status[0] && cycle < max_cycles - 100000);
  if (!gc_status[0]) error("GC never started");
  reg_read(aqf_tb_pkg::RegStreamUnits + 12'h8, gc_units_start);
  erases_start = flash_erases();
  gc_cycle_start = cycle;

  // A pair counts only when GC is collecting before and after it. GC is
  // between victims for a short time, so the loop goes on past such a gap.
  while (latencies.size() < 200 && pairs < 1000 && cycle < max_cycles - 600000) begin
    longint lpn = $urandom_range(0, span - 1);
    int axi_before;
    bit active_before = gc_status[0];
    longint first_found = -1;
    bit first_miss = 0;
    pairs++;
    axi_before = axi_lines.size();
    probes.latency.delete();
    send_cmd(aqf_pkg::HostRead, lpn, 1, tag);
    wait_tag(tag);
    // The first read of a pair misses when its line was fetched meanwhile
    for (int a = axi_before; a < axi_lines.size(); a++) if (axi_lines[a] == (lpn * 4) >> 5) first_miss = 1;
    foreach (probes.latency[p]) if (int'(probes.latency[p].tag) == tag && probes.latency[p].index == 0)
      first_found = probes.latency[p].enqueue_cycle - ref_obs.accept_cycle_of[tag];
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
      reg_read(GcRegGcStatus, gc_status);
      if (active_before && gc_status[0]) begin
        if (first_miss && first_found >= 0) miss_latencies.push_back(first_found);
        if (miss) begin
          misses++;
          if (found >= 0) miss_latencies.push_back(found);
        end else if (found >= 0) latencies.push_back(found);
      end
    end
  end
  $display("latency_gc: intake to die-queue enqueue on a map hit with GC active: %s cycles (target at most %0d), %0d reads missed",
           stats_text(latencies), LatencyGcTarget, misses);
  $display("latency_gc: intake to die-queue enqueue on a map miss with GC active: %s cycles",
           stats_text(miss_latencies));
  reg_read(aqf_tb_pkg::RegStreamUnits + 12'h8, gc_units_end);
  $display("latency_gc: fill done at cycle %0d, GC collecting at %0d, %0d read pairs",
           fill_done_cycle, gc_cycle_start, pairs);
  $display("latency_gc: %0d GC units and %0d erases in the %0d cycles of the reads",
           gc_units_end - gc_units_start, flash_erases() - erases_start, cycle - gc_cycle_start);
  if (latencies.size() < 20) error("fewer than 20 hit samples taken while GC was active");
  if (max_of(latencies) > LatencyGcTarget)
    error($sformatf("hit latency %0d cycles with GC active misses the target of %0d",
                    max_of(latencies), LatencyGcTarget));
  stop_writes = 1;
  host.wait_done();
  // A write of 32 units can start at span - 1, so the walk goes 31 LPNs on
  gc_finish(span + 31);
endtask
`endif

// Host write rate under pacing. Single-unit writes at random over GcSpan
// LPNs (or +pace_span) are kept queued while GC collects with the reset
// watermarks, and HOST_UNITS and the GC stream's units are read every
// PaceRateSample cycles.
localparam int PaceRateWindow = 10000;
localparam int PaceRateSample = 100;
localparam int PaceRateQueued = 64;
localparam int PaceRateWrites = 20000;
localparam int PaceRateMinWindows = 10;
localparam logic [11:0] GcRegGcUnits = 12'h098;
localparam logic [11:0] GcRegCreditLo = 12'h0AC;
localparam logic [11:0] GcRegCreditHi = 12'h0B4;

function automatic longint min_of(longint values[$]);
  longint low = 0;
  foreach (values[i]) if (i == 0 || values[i] < low) low = values[i];
  return low;
endfunction

// The sender's state sits here, because a forked block may hold its own
// copy of a task's local that it only reads
bit pace_sending;
int pace_sent;

task automatic test_pace_write_rate();
  int writes = PaceRateWrites;
  int span = GcSpan;
  int sent_at_start;
  longint in_progress;
  longint bound;
  int unsigned free_count;
  int unsigned gc_status;
  int unsigned host_units;
  int unsigned gc_units;
  int unsigned victim_valid;
  int unsigned victim_units;
  int unsigned credit_low;
  int unsigned credit_high;
  int unsigned window_host_start;
  int unsigned window_gc_start;
  int unsigned run_host_start;
  longint run_start;
  longint window_start;
  longint last_change;
  int unsigned last_host_units;
  longint longest_stop = 0;
  longint longest_stop_end = 0;
  int window_free_low;
  int window_free_high;
  int window_paced;
  int paced_windows = 0;
  int reserve_samples = 0;
  int long_stops = 0;
  longint last_any_change;
  longint longest_any_stop = 0;
  int lowest_free;
  longint rates[$];
  longint paced_rates[$];

  void'($value$plusargs("pace_writes=%d", writes));
  void'($value$plusargs("pace_span=%d", span));
  gc_start_test("small");

  // A paced host unit waits for at most 64 GC units, the floor of the gain.
  // We let GC read all 64 from one die, one after another, behind one
  // program or erase that a GC read cannot suspend, and add one more such
  // wait and read for the summary page of the next victim.
  in_progress = aqf_tb_pkg::flash.t_program > aqf_tb_pkg::flash.t_erase ?
      aqf_tb_pkg::flash.t_program : aqf_tb_pkg::flash.t_erase;
  bound = 64 * longint'(aqf_tb_pkg::flash.t_read + aqf_tb_pkg::flash.t_transfer) +
          2 * (longint'(aqf_tb_pkg::flash.t_read) + in_progress);

  fill_range(span, 8);
  pace_sending = 1'b1;
  pace_sent = 0;
  fork
    while (pace_sending) begin
      if (host.outstanding() < PaceRateQueued) begin
        send_op(aqf_pkg::HostWrite, $urandom_range(0, span - 1), 1);
        pace_sent++;
      end else @(posedge clk);
    end
  join_none

  // Measurement starts once GC collects below GC_START
  do begin
    wait_cycles(PaceRateSample);
    reg_read(aqf_tb_pkg::RegFreeCount, free_count);
    reg_read(GcRegGcStatus, gc_status);
  end while (!(gc_status[0] && free_count < aqf_pkg::DefaultGcStart) &&
             cycle < max_cycles - 200000);
  if (!gc_status[0] || free_count >= aqf_pkg::DefaultGcStart) begin
    error("case not reached: GC never collected below GC_START");
    pace_sending = 1'b0;
  end
  $display("pace_write_rate: GC collecting with FREE_COUNT %0d at cycle %0d, %0d writes sent",
           free_count, cycle, pace_sent);

  reg_read(aqf_tb_pkg::RegHostUnitsLo, host_units);
  reg_read(GcRegGcUnits, gc_units);
  run_start = cycle;
  sent_at_start = pace_sent;
  run_host_start = host_units;
  window_start = cycle;
  window_host_start = host_units;
  window_gc_start = gc_units;
  last_change = cycle;
  last_any_change = cycle;
  last_host_units = host_units;
  lowest_free = int'(free_count);
  window_free_low = int'(free_count);
  window_free_high = int'(free_count);
  window_paced = 0;

  // The writes still queued after the last one is sent drain under the same
  // stop check. A stop of four bounds ends the run.
  while ((pace_sending || host.outstanding() != 0) && cycle - last_change <= 4 * bound &&
         cycle < max_cycles - 200000) begin
    if (pace_sent - sent_at_start >= writes) pace_sending = 1'b0;
    wait_cycles(PaceRateSample);
    reg_read(aqf_tb_pkg::RegFreeCount, free_count);
    reg_read(GcRegGcStatus, gc_status);
    reg_read(aqf_tb_pkg::RegHostUnitsLo, host_units);
    if (int'(free_count) < lowest_free) lowest_free = int'(free_count);
    if (int'(free_count) < window_free_low) window_free_low = int'(free_count);
    if (int'(free_count) > window_free_high) window_free_high = int'(free_count);
    if (gc_status[0] && free_count < aqf_pkg::DefaultGcStart) window_paced++;

    // A stop counts only while a sent unit waits for placement and the free
    // count stays above RESERVE. A sample at or below it starts the next
    // stop afresh.
    if (free_count <= aqf_pkg::DefaultReserve) reserve_samples++;

    // Stops at the reserve floor are printed apart, without a bound
    if (longint'(host_units) >= longint'(span + pace_sent) || host_units != last_host_units)
      last_any_change = cycle;
    else if (cycle - last_any_change > longest_any_stop)
      longest_any_stop = cycle - last_any_change;

    if (free_count <= aqf_pkg::DefaultReserve ||
        longint'(host_units) >= longint'(span + pace_sent)) begin
      last_change = cycle;
    end else if (host_units != last_host_units) begin
      if (cycle - last_change > bound / 2 && long_stops < 10) begin
        longint credit;
        reg_read(GcRegCreditLo, credit_low);
        reg_read(GcRegCreditHi, credit_high);
        credit = longint'(signed'({credit_high, credit_low}));
        $display("pace_write_rate: no host unit placed from cycle %0d to %0d, then FREE_COUNT %0d, GC_STATUS 0x%0h, GC_CREDIT %0d",
                 last_change, cycle, free_count, gc_status, credit);
      end
      if (cycle - last_change > bound / 2) long_stops++;
      last_change = cycle;
    end else if (cycle - last_change > longest_stop) begin
      longest_stop = cycle - last_change;
      longest_stop_end = cycle;
    end
    last_host_units = host_units;

    if (cycle - window_start >= PaceRateWindow) begin
      longint rate;
      reg_read(GcRegGcUnits, gc_units);
      rate = longint'(host_units - window_host_start) * PaceRateWindow / (cycle - window_start);
      rates.push_back(rate);
      if (window_paced * PaceRateSample * 2 >= cycle - window_start) begin
        paced_windows++;
        paced_rates.push_back(rate);
      end
      $display("pace_write_rate: cycles %0d to %0d, host units %0d, GC units %0d, %0d host units per %0d cycles, FREE_COUNT %0d to %0d, %0d samples paced",
               window_start, cycle, host_units - window_host_start, gc_units - window_gc_start,
               rate, PaceRateWindow, window_free_low, window_free_high, window_paced);
      window_start = cycle;
      window_host_start = host_units;
      window_gc_start = gc_units;
      window_free_low = int'(free_count);
      window_free_high = int'(free_count);
      window_paced = 0;
    end
  end
  pace_sending = 1'b0;
  reg_read(GcRegVictimValid, victim_valid);
  reg_read(GcRegVictimUnits, victim_units);
  reg_read(GcRegCreditLo, credit_low);
  reg_read(GcRegCreditHi, credit_high);
  reg_read(GcRegGcUnits, gc_units);
  $display("pace_write_rate: at cycle %0d, %0d commands outstanding, FREE_COUNT %0d, GC_STATUS 0x%0h, V %0d of U %0d, GC_CREDIT %0d, HOST_UNITS %0d, GC units %0d",
           cycle, host.outstanding(), free_count, gc_status, victim_valid, victim_units,
           longint'(signed'({credit_high, credit_low})), host_units, gc_units);

  $display("pace_write_rate: tR %0d, tPROG %0d, tBERS %0d, transfer %0d cycles, %0d writes over %0d LPNs from the GC start",
           aqf_tb_pkg::flash.t_read, aqf_tb_pkg::flash.t_program, aqf_tb_pkg::flash.t_erase,
           aqf_tb_pkg::flash.t_transfer, pace_sent - sent_at_start, span);
  if (pace_sent - sent_at_start < writes)
    error($sformatf("only %0d of %0d writes sent before the cycle budget",
                    pace_sent - sent_at_start, writes));
  $display("pace_write_rate: %0d host units in %0d cycles from the GC start, host units per %0d cycles %s, least %0d",
           host_units - run_host_start, cycle - run_start, PaceRateWindow, stats_text(rates),
           min_of(rates));
  $display("pace_write_rate: windows mostly paced, host units per %0d cycles %s, least %0d",
           PaceRateWindow, stats_text(paced_rates), min_of(paced_rates));
  $display("pace_write_rate: longest stop of host placement with FREE_COUNT above RESERVE %0d cycles, ending at cycle %0d (bound %0d)",
           longest_stop, longest_stop_end, bound);
  $display("pace_write_rate: lowest FREE_COUNT %0d, %0d samples at or below RESERVE, %0d stops longer than half the bound",
           lowest_free, reserve_samples, long_stops);
  $display("pace_write_rate: longest stop of host placement at any free count %0d cycles",
           longest_any_stop);
  if (paced_windows < PaceRateMinWindows)
    error($sformatf("case not reached: %0d windows mostly paced, %0d wanted", paced_windows,
                    PaceRateMinWindows));
  if (longest_stop > bound)
    error($sformatf("host writes stopped for %0d cycles with FREE_COUNT above RESERVE, bound %0d",
                    longest_stop, bound));
  if (host.outstanding() != 0) begin
    error($sformatf("%0d writes never completed", host.outstanding()));
    return;
  end
  gc_finish(span);
endtask

// Steady-state write amplification against the greedy reference
// (WA build: 2x2 dies, 2 planes, 64 pages, 256 superblocks)
aqf_ref_greedy wa_model;
longint wa_units_sent = 0;

// Single-unit writes at random over the whole logical space, each one fed
// to the reference model in the order it is sent
task automatic wa_random_writes(longint count);
  longint logical = aqf_pkg::LogicalUnits;
  for (longint i = 0; i < count; i++) begin
    int lpn = $urandom_range(0, int'(logical) - 1);
    send_op(aqf_pkg::HostWrite, lpn, 1);
    wa_model.write(lpn, 1);
    wa_units_sent++;
  end
endtask

task automatic wa_counters(output longint unsigned host_units, output longint unsigned nand_units);
  reg_read64(aqf_tb_pkg::RegHostUnitsLo, host_units);
  reg_read64(aqf_tb_pkg::RegNandUnitsLo, nand_units);
endtask

task automatic test_wa_steady();
  longint logical = aqf_pkg::LogicalUnits;
  longint chunk_units = logical / 16;
  int min_chunks = 4;
  int max_chunks = 40;
  real settle_tolerance = 0.01;
  longint window_units = logical / 8;
  real chunk_wa[$];
  bit settled = 0;
  longint unsigned host_from;
  longint unsigned nand_from;
  longint unsigned host_mid;
  longint unsigned nand_mid;
  longint unsigned host_to;
  longint unsigned nand_to;
  longint ref_host_from;
  longint ref_nand_from;
  longint ref_host_mid;
  longint ref_nand_mid;
  longint sent_from;
  longint pads_from;
  longint data_from;
  longint summary_from;
  real dut_wa;
  real dut_first;
  real dut_second;
  real ref_wa;
  real ref_first;
  real ref_second;
  longint start_cycle;
  longint window_cycle;

  void'($value$plusargs("wa_chunk=%d", chunk_units));
  void'($value$plusargs("wa_min_chunks=%d", min_chunks));
  void'($value$plusargs("wa_max_chunks=%d", max_chunks));
  void'($value$plusargs("wa_window=%d", window_units));
  wa_model = new(aqf_pkg::LogicalUnits);
  gc_erase_sample = 64;
  gc_log_trim = 1;
  gc_start_test("wa");
  start_cycle = cycle;

  // Sequential fill in 32-unit writes
  for (int lpn = 0; lpn < logical; lpn += 32) begin
    send_op(aqf_pkg::HostWrite, lpn, 32);
    wa_model.write(lpn, 32);
    wa_units_sent += 32;
  end
  $display("wa_steady: fill of %0d units sent at cycle %0d", logical, cycle);

  // Warm-up in chunks until the reference's write amplification over one
  // chunk is within the settle tolerance of the chunk before it. The model
  // sees the same writes, so its state tracks the block's.
  for (int chunk = 0; chunk < max_chunks && !settled; chunk++) begin
    longint host_before = wa_model.host_units;
    longint nand_before = wa_model.nand_units;
    wa_random_writes(chunk_units);
    chunk_wa.push_back(wa_model.write_amplification(host_before, nand_before));
    $display("wa_steady: warm-up chunk %0d done sending at cycle %0d, reference WA %0.4f",
             chunk, cycle, chunk_wa[chunk]);
    if (chunk >= 1 && chunk + 1 >= min_chunks &&
        chunk_wa[chunk] <= chunk_wa[chunk-1] * (1.0 + settle_tolerance) &&
        chunk_wa[chunk] >= chunk_wa[chunk-1] * (1.0 - settle_tolerance))
      settled = 1;
  end
  if (!settled) error($sformatf("the reference did not settle within %0d chunks", max_chunks));
  host.wait_done();

  // Window, in two halves
  wa_counters(host_from, nand_from);
  sent_from = wa_units_sent;
  ref_host_from = wa_model.host_units;
  ref_nand_from = wa_model.nand_units;
  pads_from = gc_pad_units;
  data_from = gc_data_units;
  summary_from = gc_summary_units;
  window_cycle = cycle;
  $display("wa_steady: warm-up done at cycle %0d, %0d host units sent, block host %0d nand %0d",
           cycle, sent_from, host_from, nand_from);
  if (host_from != longint'(sent_from))
    error($sformatf("HOST_UNITS reads %0d after %0d units were sent", host_from, sent_from));

  wa_random_writes(window_units / 2);
  host.wait_done();
  wa_counters(host_mid, nand_mid);
  ref_host_mid = wa_model.host_units;
  ref_nand_mid = wa_model.nand_units;
  wa_random_writes(window_units - window_units / 2);
  host.wait_done();
  wa_counters(host_to, nand_to);
  if (host_to - host_from != longint'(wa_units_sent - sent_from))
    error($sformatf("HOST_UNITS moved by %0d over a window of %0d units sent",
                    host_to - host_from, wa_units_sent - sent_from));

  dut_wa = real'(nand_to - nand_from) / real'(host_to - host_from);
  dut_first = real'(nand_mid - nand_from) / real'(host_mid - host_from);
  dut_second = real'(nand_to - nand_mid) / real'(host_to - host_mid);
  ref_wa = wa_model.write_amplification(ref_host_from, ref_nand_from);
  ref_first = real'(ref_nand_mid - ref_nand_from) / real'(ref_host_mid - ref_host_from);
  ref_second = real'(wa_model.nand_units - ref_nand_mid) /
               real'(wa_model.host_units - ref_host_mid);

  $display("wa_steady: geometry %0dx%0d dies, %0d planes, %0d pages, %0d superblocks, %0d LPNs",
           aqf_pkg::Channels, aqf_pkg::DiesPerChannel, aqf_pkg::Planes, aqf_pkg::PagesPerBlock,
           aqf_pkg::Superblocks, logical);
  $display("wa_steady: warm-up of %0d chunks of %0d units after the fill, window of %0d host units",
           chunk_wa.size(), chunk_units, host_to - host_from);
  $display("wa_steady: reference %0d victims, %0d GC units (%0d unpaced), %0d pad units in all",
           wa_model.victims, wa_model.gc_units, wa_model.unpaced_units, wa_model.pad_units);
  $display("wa_steady: issued in the window: %0d data, %0d pad, %0d summary units",
           gc_data_units - data_from, gc_pad_units - pads_from, gc_summary_units - summary_from);
  $display("wa_steady: halves, block %0.4f and %0.4f, reference %0.4f and %0.4f", dut_first,
           dut_second, ref_first, ref_second);
  $display("wa_steady: block WA %0.4f, reference WA %0.4f, ratio %0.4f (target within %0.0f%%)",
           dut_wa, ref_wa, dut_wa / ref_wa, WaTolerance * 100.0);
  $display("wa_steady: window took %0d cycles, run %0d cycles", cycle - window_cycle,
           cycle - start_cycle);
  if (wa_model.errors > 0) error("the reference model could not place every unit");
  if (wa_model.erase_spread() > int'(aqf_pkg::DefaultWearThreshold))
    error("the reference has no wear leveling, and its erase spread passed WEAR_THRESHOLD");
  if (ref_wa <= 1.0) error("the reference predicts no garbage collection in the window");
  if (dut_wa > ref_wa * (1.0 + WaTolerance) || dut_wa < ref_wa * (1.0 - WaTolerance))
    error($sformatf("write amplification %0.4f is not within 2%% of the reference %0.4f", dut_wa,
                    ref_wa));
  gc_finish(logical);
endtask

// Write amplification at the small build against the greedy reference.
// Single-unit writes fill GcSpan LPNs in order and then overwrite them at
// random, and the figure is taken over the last writes only.
localparam int WaSmallUnits = 21000;
localparam int WaSmallWindow = 9000;
localparam int WaSmallQueued = 4;
localparam int WaSmallPadTimeout = 100000;

task automatic wa_small_write(aqf_ref_greedy model, int lpn);
  while (host.queued >= WaSmallQueued) @(posedge clk);
  send_op(aqf_pkg::HostWrite, lpn, 1);
  model.write(lpn, 1);
endtask

task automatic test_wa_small();
  aqf_ref_greedy model = new(aqf_pkg::LogicalUnits);
  int warm_up = WaSmallUnits - WaSmallWindow;
  int lpns[WaSmallUnits];
  int unsigned watermark;
  longint unsigned host_from;
  longint unsigned nand_from;
  longint unsigned host_to;
  longint unsigned nand_to;
  longint model_host_from;
  longint model_nand_from;
  longint pads_from;
  longint data_from;
  longint summary_from;
  longint erases_from;
  longint model_gc_from;
  longint model_victims_from;
  longint model_valid_from;
  longint model_free_sum = 0;
  longint model_above_start = 0;
  longint block_free_sum = 0;
  longint block_free_weight = 0;
  longint block_above_start = 0;
  longint block_valid_sum = 0;
  int block_victims_seen = 0;
  bit window_done = 0;
  longint window_cycle;
  real block_wa;
  real model_wa;
  real ratio;

  // Watermarks at their reset values, and a pad timeout no idle stream
  // reaches, so the model needs no pads
  ref_start("small");
  start_erase_monitor();
  start_progress();
  reg_poll(aqf_tb_pkg::RegStatus, aqf_tb_pkg::StatusReady, 1'b1);
  apb.apb_write(aqf_tb_pkg::RegGcStart, aqf_pkg::DefaultGcStart);
  apb.apb_write(aqf_tb_pkg::RegGcStop, aqf_pkg::DefaultGcStop);
  apb.apb_write(aqf_tb_pkg::RegReserve, aqf_pkg::DefaultReserve);
  apb.apb_write(aqf_tb_pkg::RegPadTimeout, WaSmallPadTimeout);
  reg_read(aqf_tb_pkg::RegGcStart, watermark);
  if (watermark != aqf_pkg::DefaultGcStart) error($sformatf("GC_START reads %0d", watermark));
  model.gc_start = aqf_pkg::DefaultGcStart;
  model.gc_stop = aqf_pkg::DefaultGcStop;
  model.reserve = aqf_pkg::DefaultReserve;
  model.pad_gc_on_stop = 0;
  ref_bring_up(1'b0);

  // Fill in order, then random overwrites. The LPNs are drawn here, so the
  // sampling thread of the window does not change them.
  foreach (lpns[i]) lpns[i] = i < GcSpan ? i : $urandom_range(0, GcSpan - 1);
  for (int i = 0; i < warm_up; i++) wa_small_write(model, lpns[i]);
  host.wait_done();
  wa_counters(host_from, nand_from);
  model_host_from = model.host_units;
  model_nand_from = model.nand_units;
  pads_from = gc_pad_units;
  data_from = gc_data_units;
  summary_from = gc_summary_units;
  erases_from = gc_erases_seen;
  model_gc_from = model.gc_units;
  model_victims_from = model.victims;
  model_valid_from = model.victim_valid_sum;
  window_cycle = cycle;
  $display("wa_small: %0d units sent by cycle %0d, block host %0d nand %0d, model host %0d nand %0d",
           warm_up, cycle, host_from, nand_from, model_host_from, model_nand_from);
  if (host_from != longint'(warm_up))
    error($sformatf("HOST_UNITS reads %0d after %0d units were sent", host_from, warm_up));

  // Window, with the free count of the block sampled and weighted by the
  // host units placed since the sample before. A change of GC_VICTIM_VALID
  // is taken as a new victim, so victims of equal V in a row count once.
  fork
    begin
      longint unsigned host_last = host_from;
      int unsigned victim_valid_last;
      reg_read(aqf_tb_pkg::RegGcVictimValid, victim_valid_last);
      while (!window_done) begin
        int unsigned free_count;
        int unsigned victim_valid;
        longint unsigned host_now;
        wait_cycles(500);
        if (window_done) break;
        reg_read(aqf_tb_pkg::RegFreeCount, free_count);
        reg_read(aqf_tb_pkg::RegGcVictimValid, victim_valid);
        reg_read64(aqf_tb_pkg::RegHostUnitsLo, host_now);
        block_free_sum += longint'(free_count) * longint'(host_now - host_last);
        block_free_weight += longint'(host_now - host_last);
        if (free_count >= aqf_pkg::DefaultGcStart)
          block_above_start += longint'(host_now - host_last);
        if (victim_valid != victim_valid_last) begin
          block_valid_sum += victim_valid;
          block_victims_seen++;
          victim_valid_last = victim_valid;
        end
        host_last = host_now;
      end
    end
    begin
      for (int i = warm_up; i < WaSmallUnits; i++) begin
        wa_small_write(model, lpns[i]);
        model_free_sum += model.free_count();
        if (model.free_count() >= model.gc_start) model_above_start++;
      end
      host.wait_done();
      window_done = 1;
    end
  join
  wa_counters(host_to, nand_to);
  if (host_to - host_from != longint'(WaSmallWindow))
    error($sformatf("HOST_UNITS moved by %0d over a window of %0d units sent",
                    host_to - host_from, WaSmallWindow));

  block_wa = real'(nand_to - nand_from) / real'(host_to - host_from);
  model_wa = model.write_amplification(model_host_from, model_nand_from);
  ratio = model_wa > 0.0 ? block_wa / model_wa : 0.0;
  $display("wa_small: window of %0d host units took %0d cycles, block nand %0d, model nand %0d",
           host_to - host_from, cycle - window_cycle, nand_to - nand_from,
           model.nand_units - model_nand_from);
  $display("wa_small: issued in the window: %0d data, %0d pad, %0d summary units",
           gc_data_units - data_from, gc_pad_units - pads_from, gc_summary_units - summary_from);
  $display("wa_small: in the window the block issued %0d erases and about %0d relocated units, the model collected %0d victims and relocated %0d units",
           gc_erases_seen - erases_from, gc_data_units - data_from - (host_to - host_from),
           model.victims - model_victims_from, model.gc_units - model_gc_from);
  $display("wa_small: mean free count per host unit in the window, block %0.2f (sampled every 500 cycles), model %0.2f",
           block_free_weight > 0 ? real'(block_free_sum) / real'(block_free_weight) : 0.0,
           real'(model_free_sum) / real'(WaSmallWindow));
  $display("wa_small: host units of the window at a free count at or above GC_START, block %0.1f%% (sampled), model %0.1f%%",
           block_free_weight > 0 ? 100.0 * real'(block_above_start) / real'(block_free_weight) : 0.0,
           100.0 * real'(model_above_start) / real'(WaSmallWindow));
  $display("wa_small: mean V of the victims of the window, block %0.1f over %0d seen in GC_VICTIM_VALID, model %0.1f over %0d",
           block_victims_seen > 0 ? real'(block_valid_sum) / real'(block_victims_seen) : 0.0,
           block_victims_seen,
           model.victims > model_victims_from ?
               real'(model.victim_valid_sum - model_valid_from) /
               real'(model.victims - model_victims_from) : 0.0,
           model.victims - model_victims_from);
  $display("wa_small: model %0d victims, %0d GC units (%0d unpaced), %0d pad units, %0d host units held in all",
           model.victims, model.gc_units, model.unpaced_units, model.pad_units, model.stalls);
  $display("wa_small: block WA %0.4f, model WA %0.4f, ratio %0.4f (target within %0.0f%%)",
           block_wa, model_wa, ratio, WaTolerance * 100.0);
  if (model.errors > 0) error("the model could not place every unit");
  if (model.erase_spread() > int'(aqf_pkg::DefaultWearThreshold))
    error("the model has no wear leveling, and its erase spread passed WEAR_THRESHOLD");
  if (model_wa <= 1.0) error("the model predicts no garbage collection in the window");
  if (ratio > 1.0 + WaTolerance || ratio < 1.0 - WaTolerance)
    error($sformatf("write amplification %0.4f is not within 2%% of the model's %0.4f (ratio %0.4f)",
                    block_wa, model_wa, ratio));
  gc_finish(GcSpan);
endtask
