// GC pacing on slow NAND: the hold at the start watermark under host writes,
// and GC's catch-up once they stop

localparam int PaceSpan = 5000;
localparam int PaceQueued = 4;
localparam int PaceGapMin = 120;
localparam int PaceGapMax = 200;
localparam int PacePeriod = 300;
localparam int PaceIdlePeriod = 200;
localparam longint PaceStartLimit = 1_500_000;
localparam longint PaceHoldWindow = 450_000;
localparam longint PaceIdleLead = 150_000;
localparam int PaceIdleCycles = 255;
localparam int PaceMinVictims = 4;

// Watermark margin of the hold. Only a collection raises the watermark free
// count, and the first one that takes it to GC_START leaves at most the 64
// relocations already started. Those can finish one more victim, but not
// two while every victim has more live units than there are slots, which
// the test checks. FREE_COUNT never exceeds the watermark free count.
localparam int PaceHoldMargin = 1;

typedef struct {
  longint cycle;
  int unsigned valid_before;
  int unsigned units_before;
  int unsigned valid_after;
  int unsigned units_after;
  int unsigned free_count;
  int unsigned gc_status;
  int unsigned gc_before;
  int unsigned gc_after;
  int unsigned host_units;
  longint balance;
} pace_sample_t;

function automatic longint pace_top(int unsigned valid, int unsigned units);
  return 64 * rules_gain(longint'(valid), longint'(units));
endfunction

function automatic bit pace_one_victim(pace_sample_t s);
  return s.valid_before == s.valid_after && s.units_before == s.units_after;
endfunction

task automatic pace_sample(output pace_sample_t s);
  reg_read(RulesRegVictimValid, s.valid_before);
  reg_read(RulesRegVictimUnits, s.units_before);
  reg_read(aqf_tb_pkg::RegFreeCount, s.free_count);
  reg_read(RulesRegGcStatus, s.gc_status);
  reg_read(RulesRegGcUnits, s.gc_before);
  reg_read(aqf_tb_pkg::RegHostUnitsLo, s.host_units);
  s.cycle = cycle;
  rules_read_credit(s.balance);
  reg_read(RulesRegGcUnits, s.gc_after);
  reg_read(RulesRegVictimValid, s.valid_after);
  reg_read(RulesRegVictimUnits, s.units_after);
endtask

// The balance lies in [-V, 64 G] of the victim read before or after it
int pace_outside = 0;

function automatic void pace_check_bounds(string name, pace_sample_t s);
  longint low = -longint'(s.valid_before > s.valid_after ? s.valid_before : s.valid_after);
  longint high = pace_top(s.valid_before, s.units_before);
  if (pace_top(s.valid_after, s.units_after) > high) high = pace_top(s.valid_after, s.units_after);
  if (s.balance >= low && s.balance <= high) return;
  pace_outside++;
  if (pace_outside <= 10)
    error($sformatf("%s: GC_CREDIT %0d outside [%0d, %0d] at cycle %0d (V %0d/%0d, U %0d/%0d, FREE_COUNT %0d)",
                    name, s.balance, low, high, s.cycle, s.valid_before, s.valid_after,
                    s.units_before, s.units_after, s.free_count));
endfunction

// Host stream: single-unit writes at random over PaceSpan LPNs, at most
// PaceQueued commands in flight. The sends are at most 200 cycles apart,
// which leaves room for the intake's own delay below 255 cycles, so a host
// unit waits for placement in every span of that length. The mean rate
// stays below what the NAND can program beside GC, so GC could run ahead.
bit pace_stream_stop;
int pace_stream_sent;

task automatic pace_stream_start();
  pace_stream_stop = 1'b0;
  pace_stream_sent = 0;
  fork
    while (!pace_stream_stop) begin
      if (host.outstanding() < PaceQueued) begin
        send_op(aqf_pkg::HostWrite, $urandom_range(0, PaceSpan - 1), 1);
        pace_stream_sent++;
        wait_cycles($urandom_range(PaceGapMin, PaceGapMax));
      end else @(posedge clk);
    end
  join_none
endtask

task automatic pace_stream_end();
  pace_stream_stop = 1'b1;
  wait_cycles(1);
  host.wait_done();
endtask

function automatic int pace_write_handles();
  int held = 0;
  for (int h = 0; h < aqf_tb_pkg::buffers.size; h++)
    if (aqf_tb_pkg::buffers.state[h] == aqf_tb_pkg::HandleWrite) held++;
  return held;
endfunction

// Fill down to GC_START + 1 free superblocks at full speed, let the NAND
// catch up with the writes, then stream until GC collects below GC_START
task automatic pace_setup(string name);
  int unsigned free_count;
  int unsigned gc_status;
  longint start;

  gc_start_test("small");
  fill_range(PaceSpan, 8);
  do begin
    random_writes(64, PaceSpan);
    reg_read(aqf_tb_pkg::RegFreeCount, free_count);
  end while (free_count > aqf_pkg::DefaultGcStart + 1 && cycle < PaceStartLimit);
  host.wait_done();
  start = cycle;
  while (pace_write_handles() != 0 && cycle - start < PaceStartLimit) wait_cycles(1000);
  $display("%s: filled to FREE_COUNT %0d, write handles back at cycle %0d", name, free_count,
           cycle);

  pace_stream_start();
  start = cycle;
  do begin
    wait_cycles(PacePeriod);
    reg_read(aqf_tb_pkg::RegFreeCount, free_count);
    reg_read(RulesRegGcStatus, gc_status);
  end while (!(gc_status[0] && free_count < aqf_pkg::DefaultGcStart) &&
             cycle - start < PaceStartLimit);
  $display("%s: GC collecting with FREE_COUNT %0d at cycle %0d", name, free_count, cycle);
  if (!gc_status[0] || free_count >= aqf_pkg::DefaultGcStart)
    error("case not reached: GC never collected below GC_START");
endtask

// NAND read 200, program 3,000, erase 10,000 cycles and the reset
// watermarks. Under the host stream GC relocates only below GC_START, so
// FREE_COUNT stays at or below GC_START + PaceHoldMargin, and the balance
// stays in [-V, 64 G].
task automatic test_pace_hold_above_start();
  pace_sample_t s;
  int samples = 0;
  int over = 0;
  int at_reserve = 0;
  int unsigned highest = 0;
  int unsigned lowest_valid = aqf_pkg::DataUnitsPerSuperblock;
  int bound = aqf_pkg::DefaultGcStart + PaceHoldMargin;
  int erases_before;
  longint start;

  pace_setup("pace_hold_above_start");
  erases_before = flash_erases();
  pace_outside = 0;
  start = cycle;
  while (cycle - start < PaceHoldWindow) begin
    wait_cycles(PacePeriod);
    pace_sample(s);
    samples++;
    pace_check_bounds("pace_hold_above_start", s);
    if (s.free_count > highest) highest = s.free_count;
    if (s.free_count <= aqf_pkg::DefaultReserve) at_reserve++;
    if (s.free_count > bound) begin
      over++;
      if (over <= 10)
        error($sformatf("FREE_COUNT %0d above GC_START + %0d = %0d under host writes at cycle %0d (V %0d, GC_STATUS %0d)",
                        s.free_count, PaceHoldMargin, bound, s.cycle, s.valid_before,
                        s.gc_status));
    end
    if (s.gc_status[0] && pace_one_victim(s) && s.valid_before < lowest_valid)
      lowest_valid = s.valid_before;
  end

  $display("pace_hold_above_start: %0d samples over %0d cycles, %0d host writes, %0d erases",
           samples, cycle - start, pace_stream_sent, flash_erases() - erases_before);
  $display("pace_hold_above_start: highest FREE_COUNT %0d (bound %0d), %0d samples above it, %0d at the reserve, %0d balances outside [-V, 64 G], lowest V %0d",
           highest, bound, over, at_reserve, pace_outside, lowest_valid);
  if ((flash_erases() - erases_before) / aqf_pkg::Dies < PaceMinVictims)
    error($sformatf("case not reached: %0d erases in the window, fewer than %0d victims",
                    flash_erases() - erases_before, PaceMinVictims));
  if (lowest_valid <= aqf_pkg::RelocationSlots)
    error($sformatf("case not reached: a victim of V %0d fits the relocation slots, so the bound of GC_START + %0d does not hold",
                    lowest_valid, PaceHoldMargin));
  if (at_reserve != 0)
    error($sformatf("case not reached: FREE_COUNT at the reserve in %0d samples, where GC is unpaced",
                    at_reserve));
  pace_stream_end();
  gc_finish(PaceSpan);
endtask

// Once the host stream stops, GC relocates unpaced 255 cycles after the
// last host unit waited, and collects until the free count rises above
// GC_STOP. Each of the victims needed (at most GC_STOP + 1 less FREE_COUNT
// when the writes stop) has at most U live units, spread over the dies. A
// die reads each of them and programs it as one of UnitsPerProgram, and
// erases the victim after its last program, so the bound adds tR plus
// tPROG / UnitsPerProgram per unit of a die and one tBERS per victim, with
// the wait, a pad timeout and one program on top.
//
// While GC is unpaced the balance counts its units up to 64 G. From the
// balance read at the first sample of a victim, once the GC units since
// then would take it two units past 64 G, it must read exactly 64 G. The
// two units allow for the unit counter running a cycle or two ahead of
// the balance. GC_STATUS can still read 1 just after the collection that
// stops GC, when the balance has already been cleared, so such a sample is
// judged only once the next one shows the same victim with GC collecting. At the next
// victim the balance carries over, lowered to the new 64 G if need be.
task automatic test_pace_idle_catch_up();
  pace_sample_t previous;
  pace_sample_t s;
  int unsigned free_count;
  int unsigned host_stopped;
  int victims;
  longint stopped;
  longint bound;
  longint per_victim;
  longint reached = -1;
  int saturated = 0;
  int unsaturated = 0;
  int carried = 0;
  int miscarried = 0;
  int stopped_samples = 0;
  int uncleared = 0;
  int unsigned victim_base = 0;
  longint victim_balance = 0;
  bit victim_unpaced = 1'b0;
  bit held_due = 1'b0;
  bit have_previous = 1'b0;

  pace_setup("pace_idle_catch_up");
  wait_cycles(int'(PaceIdleLead));
  pace_stream_end();
  stopped = ref_obs.last_complete_cycle;
  reg_read(aqf_tb_pkg::RegFreeCount, free_count);
  reg_read(aqf_tb_pkg::RegHostUnitsLo, host_stopped);
  victims = int'(aqf_pkg::DefaultGcStop) + 1 - int'(free_count);
  per_victim = longint'(aqf_pkg::DataUnitsPerSuperblock) / aqf_pkg::Dies *
               (aqf_tb_pkg::flash.t_read +
                aqf_tb_pkg::flash.t_program / aqf_pkg::UnitsPerProgram) +
               aqf_tb_pkg::flash.t_erase;
  bound = PaceIdleCycles + aqf_pkg::DefaultPadTimeout + aqf_tb_pkg::flash.t_program +
          victims * per_victim;
  $display("pace_idle_catch_up: writes stopped at cycle %0d with FREE_COUNT %0d, %0d victims needed, bound %0d cycles",
           stopped, free_count, victims, bound);
  if (victims <= 1) error("case not reached: the free count was already near GC_STOP");
  pace_outside = 0;

  while (cycle - stopped <= bound + 4 * PaceIdlePeriod) begin
    wait_cycles(PaceIdlePeriod);
    pace_sample(s);
    pace_check_bounds("pace_idle_catch_up", s);
    if (s.host_units != host_stopped)
      error($sformatf("HOST_UNITS moved from %0d to %0d with no host writes", host_stopped,
                      s.host_units));
    if (reached < 0 && s.free_count > aqf_pkg::DefaultGcStop) reached = s.cycle;

    // The GC units of a victim are counted from the first sample that
    // shows it, since the victim may have been latched just before
    if (!have_previous || !pace_one_victim(s) || s.valid_before != previous.valid_after ||
        s.units_before != previous.units_after) begin
      victim_base = s.gc_after;
      victim_balance = s.balance;
      victim_unpaced = pace_one_victim(s) && s.cycle - stopped > PaceIdleCycles;
    end

    // Held at 64 G once the units since the first sample would pass it
    if (held_due && s.gc_status[0] && pace_one_victim(s) &&
        s.valid_before == previous.valid_after && s.units_before == previous.units_after) begin
      if (previous.balance == pace_top(previous.valid_before, previous.units_before)) saturated++;
      else begin
        unsaturated++;
        if (unsaturated <= 10)
          error($sformatf("GC_CREDIT %0d, not 64 G = %0d, %0d GC units of V %0d U %0d and no host unit after %0d, at cycle %0d",
                          previous.balance, pace_top(previous.valid_before, previous.units_before),
                          previous.gc_before - victim_base, previous.valid_before,
                          previous.units_before, victim_balance, previous.cycle));
      end
    end
    held_due = victim_unpaced && s.gc_status[0] && pace_one_victim(s) &&
               s.gc_before >= victim_base &&
               victim_balance + longint'(s.gc_before - victim_base) *
               rules_gain(s.valid_before, s.units_before) >=
               pace_top(s.valid_before, s.units_before) +
               2 * rules_gain(s.valid_before, s.units_before);

    // Carried over to the next victim
    if (have_previous && s.gc_status[0] && pace_one_victim(previous) && pace_one_victim(s) &&
        (s.valid_before != previous.valid_after || s.units_before != previous.units_after) &&
        previous.balance == pace_top(previous.valid_after, previous.units_after)) begin
      longint old_top = pace_top(previous.valid_after, previous.units_after);
      longint new_top = pace_top(s.valid_before, s.units_before);
      longint floor_value = old_top < new_top ? old_top : new_top;
      if (s.balance >= floor_value && s.balance <= new_top) carried++;
      else begin
        miscarried++;
        if (miscarried <= 10)
          error($sformatf("GC_CREDIT %0d at cycle %0d after a victim change from 64 G = %0d to 64 G = %0d, %0d GC units since, expected in [%0d, %0d]",
                          s.balance, s.cycle, old_top, new_top, s.gc_before - previous.gc_after,
                          floor_value, new_top));
      end
    end

    // Cleared once GC has stopped
    if (!s.gc_status[0] && s.free_count > aqf_pkg::DefaultGcStop) begin
      stopped_samples++;
      if (s.balance != 0) begin
        uncleared++;
        if (uncleared <= 5)
          error($sformatf("GC_CREDIT %0d with GC stopped at cycle %0d", s.balance, s.cycle));
      end
      if (stopped_samples >= 5) break;
    end
    previous = s;
    have_previous = 1'b1;
  end

  $display("pace_idle_catch_up: FREE_COUNT above GC_STOP %0d cycles after the writes stopped (bound %0d)",
           reached < 0 ? -1 : reached - stopped, bound);
  $display("pace_idle_catch_up: %0d samples at 64 G, %0d not, %0d victim changes carried, %0d not, %0d samples stopped, %0d not cleared",
           saturated, unsaturated, carried, miscarried, stopped_samples, uncleared);
  if (reached < 0 || reached - stopped > bound)
    error($sformatf("FREE_COUNT not above GC_STOP within %0d cycles of the last host write",
                    bound));
  if (saturated + unsaturated < 3)
    error("case not reached: fewer than 3 samples where the GC units of one victim pass 64 G");
  if (carried + miscarried == 0) error("case not reached: no victim change after a sample at 64 G");
  gc_finish(PaceSpan);
endtask
