// Wear-leveling tests under unbroken host traffic

localparam int WearColdBase = 10000;
localparam int WearColdWrites = 30;
localparam int WearColdLength = 16;
localparam int WearSpan = 2500;
localparam int WearHotSpan = 24;
localparam int WearQueued = 4;
localparam int WearSampleCommands = 200;
localparam int WearStopSample = 100;
localparam longint WearColdLimit = 1_500_000;
localparam longint WearStretch = 300_000;
localparam int WearThreshold = 1;
localparam int WearGcStart = 12;
localparam int WearGcStop = 16;

// The sender's state sits here, because a forked block may hold its own
// copy of a task's local that it only reads
bit wear_sending;
longint wear_commands;
longint wear_write_units;

// Stop of host placement, sampled apart from the command-driven samples
bit wear_stop_on;
longint wear_longest_stop;
longint wear_longest_stop_end;
int wear_least_free;

task automatic wear_traffic();
  int pick = $urandom_range(0, 999);
  int length = $urandom_range(0, 3) != 0 ? $urandom_range(1, 4) : $urandom_range(1, 32);
  longint lpn = $urandom_range(0, 9) < 3 ? $urandom_range(0, WearHotSpan - 1) :
                                           $urandom_range(0, WearSpan - 1);
  if (lpn + length > WearSpan) lpn = WearSpan - length;
  if (pick < 10) send_op(aqf_pkg::HostFlush, lpn, length);
  else if (pick < 60) send_op(aqf_pkg::HostRead, lpn, length);
  else begin
    send_op(aqf_pkg::HostWrite, lpn, length);
    wear_write_units += length;
  end
  wear_commands++;
endtask

// A stop counts only while a sent write unit waits for placement and the
// free count stays above RESERVE. A sample at or below it starts the next
// stop afresh. The free-count samples also serve the band of the wear rule.
task automatic start_wear_stop_watch(wear_tracker tracker);
  wear_stop_on = 1'b1;
  wear_longest_stop = 0;
  wear_least_free = aqf_pkg::Superblocks;
  fork
    begin
      longint last_change = cycle;
      int unsigned last_units = 0;
      while (wear_stop_on) begin
        int unsigned free_count;
        int unsigned host_units;
        wait_cycles(WearStopSample);
        reg_read(aqf_tb_pkg::RegFreeCount, free_count);
        tracker.note_free(cycle, int'(free_count));
        reg_read(aqf_tb_pkg::RegHostUnitsLo, host_units);
        if (int'(free_count) < wear_least_free) wear_least_free = int'(free_count);
        if (free_count <= aqf_pkg::DefaultReserve || longint'(host_units) >= wear_write_units ||
            host_units != last_units)
          last_change = cycle;
        else if (cycle - last_change > wear_longest_stop) begin
          wear_longest_stop = cycle - last_change;
          wear_longest_stop_end = cycle;
        end
        last_units = host_units;
      end
    end
  join_none
endtask

// First erase of a superblock in the flash log after a cycle, 0 if none
function automatic longint first_erase(int block, longint after, output longint done);
  done = 0;
  foreach (aqf_tb_pkg::flash.log[i])
    if (aqf_tb_pkg::flash.log[i].op == aqf_pkg::FlashErase &&
        int'(aqf_tb_pkg::flash.log[i].block) == block &&
        aqf_tb_pkg::flash.log[i].issue_cycle > after) begin
      done = aqf_tb_pkg::flash.log[i].complete_cycle;
      return aqf_tb_pkg::flash.log[i].issue_cycle;
    end
  return 0;
endfunction

// One superblock of cold data, then unbroken random traffic over LPNs 0 to
// 2,499 with four commands queued. The cold superblock must be taken and
// erased by wear leveling, after which the spread stays bounded and the
// host keeps placing writes.
task automatic test_wear_unbroken();
  wear_tracker tracker;
  bit cold_blocks[int];
  int cold_units[int];
  int cold_block = -1;
  longint traffic_start;
  longint cold_erased_cycle = 0;
  longint stretch_end;
  longint mark;
  longint stop_bound;
  longint in_progress;
  longint cold_taken = 0;
  longint erase_issue;
  longint erase_done;
  int spread_bound;
  int pad_timeout;
  int samples = 0;
  int printed = 0;
  int last_low = -1;
  int last_high = -1;
  int stretch_high = 0;
  int stretch_log_high = 0;
  int spread_errors = 0;
  int band_victims = 0;
  longint spread_cycle[$];
  int spread_seen[$];
  int spread_log[$];
  int unsigned spread;
  int unsigned free_count;

  // NAND times and pad timeout of this run
  aqf_tb_pkg::flash.t_read = $urandom_range(25, 90);
  aqf_tb_pkg::flash.t_program = $urandom_range(100, 450);
  aqf_tb_pkg::flash.t_erase = $urandom_range(300, 1500);
  pad_timeout = $urandom_range(1500, 4000);

  gc_start_test("small");
  apb.apb_write(aqf_tb_pkg::RegWearThreshold, WearThreshold);
  apb.apb_write(aqf_tb_pkg::RegGcStop, WearGcStop);
  apb.apb_write(aqf_tb_pkg::RegGcStart, WearGcStart);
  apb.apb_write(aqf_tb_pkg::RegPadTimeout, pad_timeout);
  $display("wear_unbroken: tR %0d, tPROG %0d, tBERS %0d, transfer %0d, PAD_TIMEOUT %0d",
           aqf_tb_pkg::flash.t_read, aqf_tb_pkg::flash.t_program, aqf_tb_pkg::flash.t_erase,
           aqf_tb_pkg::flash.t_transfer, pad_timeout);

  // A victim is chosen before its first summary read reaches the die, which
  // can wait behind one program and one erase there
  tracker = new(aqf_tb_pkg::flash.t_program + aqf_tb_pkg::flash.t_erase + 500, ref_model);
  add_observer(tracker.host_units);
  fork
    forever begin
      @(posedge clk);
      tracker.scan(cycle);
    end
  join_none

  // A paced host unit waits for at most 64 GC units, read one after another
  // from one die behind an operation a GC read cannot suspend, plus one more
  // such wait and read for the next victim's summary page (as in
  // pace_write_rate). Host reads go ahead of GC reads at a die, and three
  // read commands of 32 units can sit beside the write that waits. A read
  // sent during the stop needs one of those to complete first, so it is not
  // counted.
  in_progress = aqf_tb_pkg::flash.t_program > aqf_tb_pkg::flash.t_erase ?
      aqf_tb_pkg::flash.t_program : aqf_tb_pkg::flash.t_erase;
  stop_bound = (64 + 3 * 32) * longint'(aqf_tb_pkg::flash.t_read + aqf_tb_pkg::flash.t_transfer) +
               2 * (longint'(aqf_tb_pkg::flash.t_read) + in_progress);

  // While the spread exceeds T at most one greedy victim comes between two
  // wear-leveling victims, and each of those takes a closed superblock at
  // the least count. Greedy victims are the emptiest superblocks, here the
  // hot ones in about the order they closed, so a hot superblock is erased
  // again only after the dozen or so others. The few superblocks at the
  // least count are all taken in that time. The spread therefore passes
  // T + 1, where the rule triggers, by one greedy erase before the next
  // wear-leveling victim and one more for a hot superblock erased while the
  // least count is being cleared. No wear-leveling victim is taken while
  // FREE_COUNT is below RESERVE + 3, so every victim from the cold erase on
  // whose window did not read FREE_COUNT at or above that throughout can be
  // one more greedy erase in a row, and the bound grows by one for each.
  spread_bound = WearThreshold + 3;

  // Cold superblock
  wear_write_units = 0;
  for (int i = 0; i < WearColdWrites; i++) begin
    send_op(aqf_pkg::HostWrite, WearColdBase + i * WearColdLength, WearColdLength);
    wear_write_units += WearColdLength;
  end
  host.wait_done();
  send_op(aqf_pkg::HostFlush, 0, 1);
  host.wait_done();
  for (int sb = 0; sb < aqf_pkg::Superblocks; sb++)
    for (int die = 0; die < aqf_pkg::Dies; die++)
      for (int plane = 0; plane < aqf_pkg::Planes; plane++)
        for (int page = 0; page < aqf_pkg::SummaryPage; page++)
          for (int unit = 0; unit < aqf_pkg::UnitsPerPage; unit++) begin
            bit programmed;
            longint token;
            logic [31:0] lpn;
            logic [47:0] seq;
            void'(aqf_tb_pkg::flash.get_unit(die, plane, sb, page, unit, programmed, token, lpn,
                                             seq));
            if (!programmed || longint'(lpn) < WearColdBase ||
                longint'(lpn) >= WearColdBase + WearColdWrites * WearColdLength)
              continue;
            cold_blocks[sb] = 1;
            cold_units[sb] = cold_units.exists(sb) ? cold_units[sb] + 1 : 1;
          end
  foreach (cold_units[sb])
    if (cold_block < 0 || cold_units[sb] > cold_units[cold_block]) cold_block = sb;
  if (cold_blocks.size() != 1) begin
    error($sformatf("case not reached: the cold LPNs sit in %0d superblocks", cold_blocks.size()));
    gc_finish(WearColdBase + WearColdWrites * WearColdLength);
    return;
  end
  $display("wear_unbroken: cold superblock %0d holds %0d units at cycle %0d", cold_block,
           cold_units[cold_block], cycle);

  // Unbroken traffic
  wear_sending = 1'b1;
  wear_commands = 0;
  traffic_start = cycle;
  start_wear_stop_watch(tracker);
  fork
    while (wear_sending) begin
      if (host.outstanding() < WearQueued) wear_traffic();
      else @(posedge clk);
    end
  join_none

  // Samples every 200 commands until the cold superblock has been erased
  // and the stretch after it has run
  mark = WearSampleCommands;
  stretch_end = 0;
  forever begin
    int log_low;
    int log_high;
    while (wear_commands < mark && cycle - traffic_start < WearColdLimit &&
           (stretch_end == 0 || cycle < stretch_end))
      @(posedge clk);
    mark = wear_commands + WearSampleCommands;
    reg_read(aqf_tb_pkg::RegEraseSpread, spread);
    reg_read(aqf_tb_pkg::RegFreeCount, free_count);
    tracker.spread(cycle + 1, log_low, log_high);
    samples++;
    if ((int'(spread[15:0]) != last_low || int'(spread[31:16]) != last_high) && printed < 100) begin
      $display("wear_unbroken: cycle %0d, %0d commands, ERASE_SPREAD %0d to %0d, log %0d to %0d, FREE_COUNT %0d",
               cycle, wear_commands, spread[15:0], spread[31:16], log_low, log_high, free_count);
      printed++;
    end
    last_low = int'(spread[15:0]);
    last_high = int'(spread[31:16]);

    if (stretch_end != 0) begin
      int high = int'(spread[31:16]) - int'(spread[15:0]);
      if (high > stretch_high) stretch_high = high;
      if (log_low >= 0 && log_high - log_low > stretch_log_high)
        stretch_log_high = log_high - log_low;
      spread_cycle.push_back(cycle);
      spread_seen.push_back(high);
      spread_log.push_back(log_low >= 0 ? log_high - log_low : 0);
      if (cycle >= stretch_end) break;
    end else if (aqf_tb_pkg::flash.erase_count_seen(cold_block) != 0) begin
      cold_erased_cycle = cycle;
      stretch_end = cycle + WearStretch;
    end else if (cycle - traffic_start >= WearColdLimit) begin
      break;
    end
  end
  wear_sending = 1'b0;
  host.wait_done();
  wear_stop_on = 1'b0;

  // Figures
  foreach (tracker.victim_block[v])
    if (tracker.victim_block[v] == cold_block && cold_taken == 0)
      cold_taken = tracker.victim_cycle[v];
  erase_issue = first_erase(cold_block, traffic_start, erase_done);
  tracker.judge(WearThreshold, WearThreshold, 0, cold_blocks, 0);
  foreach (spread_cycle[i]) begin
    int bound = spread_bound + tracker.band_held(cold_erased_cycle, spread_cycle[i]);
    if (spread_seen[i] > bound || spread_log[i] > bound) begin
      spread_errors++;
      if (spread_errors <= 10)
        error($sformatf("erase spread %0d (log %0d) at cycle %0d exceeds %0d", spread_seen[i],
                        spread_log[i], spread_cycle[i], bound));
    end
  end
  if (cold_erased_cycle != 0) band_victims = tracker.band_held(cold_erased_cycle, cycle);
  $display("wear_unbroken: %0d commands, %0d write units, %0d samples, traffic from cycle %0d to %0d",
           wear_commands, wear_write_units, samples, traffic_start, cycle);
  $display("wear_unbroken: cold superblock %0d taken at cycle %0d, erase issued at %0d and done at %0d, seen at sample cycle %0d",
           cold_block, cold_taken, erase_issue, erase_done, cold_erased_cycle);
  $display("wear_unbroken: %0d victims, %0d shown to be wear-leveling, %0d checked under the wear rule, %0d checked as greedy, %0d undecided, %0d block erases",
           tracker.victim_block.size(), tracker.wear_taken, tracker.wear_checked,
           tracker.greedy_checked, tracker.undecided, gc_erases_seen);
  $display("wear_unbroken: %0d victims with FREE_COUNT below RESERVE + %0d in their window, %0d with it on both sides",
           tracker.band_shut, wear_tracker::WearBand, tracker.band_unknown);
  $display("wear_unbroken: largest spread after the cold erase %0d, log %0d (bound %0d plus %0d victims in or near the band)",
           stretch_high, stretch_log_high, spread_bound, band_victims);
  $display("wear_unbroken: last ERASE_SPREAD %0d to %0d", last_low, last_high);
  $display("wear_unbroken: longest stop of host placement with FREE_COUNT above RESERVE %0d cycles, ending at cycle %0d (bound %0d), least FREE_COUNT %0d",
           wear_longest_stop, wear_longest_stop_end, stop_bound, wear_least_free);

  if (cold_erased_cycle == 0)
    error($sformatf("cold superblock %0d not erased within %0d cycles of unbroken traffic",
                    cold_block, WearColdLimit));
  if (wear_longest_stop > stop_bound)
    error($sformatf("host writes stopped for %0d cycles with FREE_COUNT above RESERVE, bound %0d",
                    wear_longest_stop, stop_bound));
  gc_finish(WearColdBase + WearColdWrites * WearColdLength);
endtask
