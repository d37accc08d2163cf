// GC pacing against a quiesce, a workload that loses space, and the bounds
// of the credit balance

`ifndef AQF_VARIANT_C
localparam int PaceStateVictim = 3;
localparam int PaceFillWrites = 10000;
localparam longint PacePacedWait = 1_000_000;

// Single-unit writes kept queued by a background sender. A unit goes to the
// hot set (every PaceHotStride-th LPN of the span) with pace_hot_percent
// odds, and to any LPN of the span otherwise.
bit pace_streaming = 1'b0;
bit pace_sender_busy = 1'b0;
int pace_depth = 32;
int limit_span = 6000;
int pace_hot_percent = 0;
int pace_hot_count = 1;
int pace_hot_stride = 1;
longint limit_sent = 0;

function automatic longint pace_next_lpn();
  if ($urandom_range(0, 99) < pace_hot_percent)
    return longint'(pace_hot_stride) * $urandom_range(0, pace_hot_count - 1);
  return $urandom_range(0, limit_span - 1);
endfunction

task automatic pace_sender_start();
  fork
    forever begin
      if (pace_streaming && host.outstanding() < pace_depth) begin
        pace_sender_busy = 1'b1;
        send_op(aqf_pkg::HostWrite, pace_next_lpn(), 1);
        limit_sent++;
        pace_sender_busy = 1'b0;
      end else @(posedge clk);
    end
  join_none
endtask

task automatic pace_sender_stop();
  pace_streaming = 1'b0;
  while (pace_sender_busy) @(posedge clk);
endtask

// One access to a block manager table through TBL_*
task automatic pace_table_read(int superblock, int kind, output int unsigned value);
  logic [31:0] data;
  int polls = 0;
  apb.apb_write(RefRegTblIndex, superblock);
  apb.apb_write(RefRegTblCtrl, 32'h8000_0000 | 32'(kind));
  do begin
    apb_read_value(RefRegTblCtrl, data);
    polls++;
  end while (data[31] && polls < 1000);
  if (data[31]) error($sformatf("TBL_CTRL.GO stuck for superblock %0d", superblock));
  apb_read_value(RefRegTblData, data);
  value = data;
endtask

task automatic pace_find_victim(output int victim);
  int unsigned state;
  victim = -1;
  for (int sb = 0; sb < aqf_pkg::Superblocks; sb++) begin
    pace_table_read(sb, 3, state);
    if (state == PaceStateVictim) victim = sb;
  end
endtask

// Waits until GC collects with FREE_COUNT below GC_START
task automatic pace_wait_paced(output bit paced, input int gc_start = aqf_pkg::DefaultGcStart);
  int unsigned free_count;
  int unsigned gc_status;
  longint start = cycle;
  do begin
    wait_cycles(200);
    reg_read(aqf_tb_pkg::RegFreeCount, free_count);
    reg_read(RulesRegGcStatus, gc_status);
    paced = gc_status[0] && free_count < gc_start;
  end while (!paced && cycle - start < PacePacedWait);
endtask

// Fill of the span and streaming until GC collects below GC_START
task automatic pace_start(string name, int span, int depth);
  bit paced;
  gc_start_test("small");
  limit_span = span;
  pace_depth = depth;
  pace_sender_start();
  random_writes(PaceFillWrites, span);
  pace_streaming = 1'b1;
  pace_wait_paced(paced);
  $display("%s: GC collecting below GC_START at cycle %0d", name, cycle);
  if (!paced) error("case not reached: GC never collected below GC_START");
endtask

task automatic pace_end(string name, int span);
  pace_sender_stop();
  host.wait_done();
  $display("%s: %0d streamed writes", name, limit_sent);
  gc_finish(span);
endtask

// Quiesce under pacing
//
// Writes stream under pacing with slow programs, and a quiesce is requested
// in every round: after a random delay, once the victim's valid count is
// 12 or fewer, once it is 0, or just after the next victim has been
// latched. Firmware stops
// sending, sends a flush and writes CMD.QUIESCE while the writes still
// wait, so the balance can be negative with no victim left to raise it.
// The span of 10,000 LPNs gives victims of some 400 live units, whose small
// gain the waiting writes spend soon after the victim's last unit.
//
// The bound on the quiesce takes every unit still to move as placed one
// after another on one die: a whole victim's 480 units read in 120 page
// reads (24,000 cycles at tR = 200) and programmed with the 32 queued
// units in 22 programs (33,000 cycles at tPROG = 1,500), and PAD_TIMEOUT
// for the last partly filled program. That is about 61,000 cycles, doubled
// for the map write-back and the scheduler. A write sent after the quiesce
// meets a cleared balance, so it waits only for its own program and the
// pad timeout, well within the same bound.
localparam int PaceQuiesceSpan = 10000;
localparam int PaceQuiesceRounds = 16;
localparam int PaceQuiesceDepth = 32;
localparam longint PaceQuiesceBound = 125_000;
localparam longint PaceResumeBound = 125_000;
localparam longint PaceVictimWait = 300_000;

task automatic pace_quiesce_show(string what);
  int unsigned free_count;
  int unsigned gc_status;
  int unsigned valid;
  int unsigned units;
  logic [31:0] cmd;
  longint balance;
  reg_read(aqf_tb_pkg::RegFreeCount, free_count);
  reg_read(RulesRegGcStatus, gc_status);
  reg_read(RulesRegVictimValid, valid);
  reg_read(RulesRegVictimUnits, units);
  apb_read_value(aqf_tb_pkg::RegCmd, cmd);
  rules_read_credit(balance);
  $display("pace_quiesce_held: %s at cycle %0d: FREE_COUNT %0d, GC_STATUS %0d, V %0d, U %0d, GC_CREDIT %0d, CMD 0x%0h, %0d commands outstanding",
           what, cycle, free_count, gc_status, valid, units, balance, cmd, host.outstanding());
endtask

task automatic test_pace_quiesce_held();
  longint quiesce_cycles[$];
  longint resume_cycles[$];
  int negative_rounds = 0;
  int end_rounds = 0;
  int latch_rounds = 0;
  int held_rounds = 0;
  int ended_waiting = 0;
  int ended_negative = 0;

  pace_start("pace_quiesce_held", PaceQuiesceSpan, PaceQuiesceDepth);

  for (int round = 0; round < PaceQuiesceRounds; round++) begin
    int mode = round % 4;
    bit paced;
    int victim = -1;
    int unsigned valid = 0;
    int unsigned units = 0;
    int unsigned state = 0;
    int unsigned status;
    logic [31:0] value;
    longint balance;
    longint start;
    longint quiesced_at;
    longint completed_before;
    int waiting;
    int reads;
    int programs;
    int held_polls;
    string moment = "after a random delay";

    pace_streaming = 1'b1;
    pace_wait_paced(paced);
    if (!paced) begin
      error($sformatf("round %0d: GC not collecting below GC_START", round));
      continue;
    end

    // Pick the moment
    case (mode)
      0: wait_cycles($urandom_range(0, 20000));
      1, 2: begin
        int unsigned threshold = (mode == 1) ? $urandom_range(0, 12) : 0;
        pace_find_victim(victim);
        start = cycle;
        if (victim >= 0)
          do begin
            wait_cycles(50);
            pace_table_read(victim, 0, valid);
            pace_table_read(victim, 3, state);
          end while (state == PaceStateVictim && valid > threshold &&
                     cycle - start < PaceVictimWait);
        moment = $sformatf("with superblock %0d as victim, %0d valid units left, state %0d",
                           victim, valid, state);
        if (victim >= 0 && state == PaceStateVictim && valid <= threshold) end_rounds++;
      end
      default: begin
        int unsigned next_valid;
        int unsigned next_units;
        reg_read(RulesRegVictimValid, valid);
        reg_read(RulesRegVictimUnits, units);
        start = cycle;
        do begin
          wait_cycles(20);
          reg_read(RulesRegVictimValid, next_valid);
          reg_read(RulesRegVictimUnits, next_units);
        end while (next_valid == valid && next_units == units && cycle - start < PaceVictimWait);
        moment = $sformatf("after the victim registers changed from V %0d to V %0d", valid,
                           next_valid);
        if (next_valid != valid || next_units != units) latch_rounds++;
      end
    endcase

    // Stop, flush and quiesce with the writes still waiting
    rules_read_credit(balance);
    waiting = host.outstanding();
    if (balance < 0 && waiting > 0) negative_rounds++;
    pace_sender_stop();
    send_op(aqf_pkg::HostFlush, 0, 1);
    apb.apb_write(aqf_tb_pkg::RegCmd, 32'd1 << aqf_tb_pkg::CmdQuiesce);
    start = cycle;
    $display("pace_quiesce_held: round %0d, quiesce written at cycle %0d %s, GC_CREDIT %0d, %0d commands outstanding",
             round, start, moment, balance, waiting);
    held_polls = 0;
    pace_find_victim(victim);
    do begin
      wait_cycles(20);
      rules_read_credit(balance);
      if (balance < 0 && host.outstanding() > 1) held_polls++;

      // The victim in hand has no live unit left with writes still waiting
      if (victim >= 0) begin
        pace_table_read(victim, 0, valid);
        if (valid == 0) begin
          if (host.outstanding() > 1) begin
            ended_waiting++;
            if (balance < 0) ended_negative++;
          end
          $display("pace_quiesce_held: round %0d, victim %0d has no valid unit at cycle %0d, GC_CREDIT %0d, %0d commands outstanding",
                   round, victim, cycle, balance, host.outstanding());
          victim = -1;
        end
      end
      apb_read_value(aqf_tb_pkg::RegStatus, value);
    end while (!value[aqf_tb_pkg::StatusQuiesced] && cycle - start < PaceQuiesceBound);
    if (held_polls != 0) held_rounds++;
    if (!value[aqf_tb_pkg::StatusQuiesced]) begin
      pace_quiesce_show("stuck");
      error($sformatf("round %0d: quiesce not reached within %0d cycles, %0d commands outstanding",
                      round, PaceQuiesceBound, host.outstanding()));
      finish_test();
    end
    quiesced_at = cycle;
    quiesce_cycles.push_back(quiesced_at - start);

    // The quiesced state
    apb_read_value(aqf_tb_pkg::RegCmd, value);
    if (value[aqf_tb_pkg::CmdQuiesce])
      error($sformatf("round %0d: CMD.QUIESCE still reads 1 with STATUS.QUIESCED set", round));
    if (host.outstanding() != 0)
      error($sformatf("round %0d: quiesced with %0d commands outstanding", round,
                      host.outstanding()));
    wait_cycles($urandom_range(2000, 10000));
    apb_read_value(aqf_tb_pkg::RegStatus, value);
    if (!value[aqf_tb_pkg::StatusQuiesced])
      error($sformatf("round %0d: STATUS.QUIESCED fell with no host command", round));
    void'(settle_reads_programs_after(quiesced_at, reads, programs));
    if (reads + programs != 0) begin
      error($sformatf("round %0d: %0d flash reads and %0d programs issued in the quiesced state",
                      round, reads, programs));
      settle_show_ops_after(quiesced_at, 5);
    end

    // Host traffic resumes
    completed_before = host.completed;
    pace_streaming = 1'b1;
    start = cycle;
    while (host.completed == completed_before && cycle - start < PaceResumeBound)
      @(posedge clk);
    if (host.completed == completed_before) begin
      pace_quiesce_show("no completion after the quiesce");
      error($sformatf("round %0d: no command completed within %0d cycles after the quiesce",
                      round, PaceResumeBound));
      finish_test();
    end
    resume_cycles.push_back(cycle - start);
    reg_read(aqf_tb_pkg::RegStatus, status);
    if (status[aqf_tb_pkg::StatusQuiesced])
      error($sformatf("round %0d: STATUS.QUIESCED still 1 after a host command completed",
                      round));
  end

  $display("pace_quiesce_held: quiesce cycles %s", stats_text(quiesce_cycles));
  $display("pace_quiesce_held: first completion after the quiesce %s", stats_text(resume_cycles));
  $display("pace_quiesce_held: %0d rounds with a negative balance and writes waiting, %0d near a victim's end, %0d just after a latch",
           negative_rounds, end_rounds, latch_rounds);
  $display("pace_quiesce_held: %0d quiesces saw a negative balance with writes waiting while they ran",
           held_rounds);
  $display("pace_quiesce_held: %0d victims ended during a quiesce with writes waiting, %0d of them with a negative balance",
           ended_waiting, ended_negative);
  if (negative_rounds == 0)
    error("case not reached: no quiesce with a negative balance and writes waiting");
  if (end_rounds == 0) error("case not reached: no quiesce near a victim's end");
  if (ended_negative == 0)
    error("case not reached: no victim ended during a quiesce with a negative balance and writes waiting");
  pace_end("pace_quiesce_held", PaceQuiesceSpan);
endtask

// Reserve band under a workload that loses space
//
// Every LPN of the span is written once in cold 8-unit writes, and then
// single-unit writes go to every eighth LPN, so that each cold superblock
// keeps 420 of its 480 units live. The span fills all but about eight of
// the superblocks outside the reserve, so victims carry some 400 live units
// and free little each. GC moves them into GC programs, which pad at
// PAD_TIMEOUT while GC pauses at GC_START, and the free count is sampled
// throughout. FREE_COUNT must never fall below RESERVE, and no
// write may wait past PaceBandWaitBound while FREE_COUNT stays above
// RESERVE. That bound takes the 16 queued writes as each paid for by 64 GC
// units (the floor of G), 1,024 units in 43 programs and 256 page reads
// spread over four dies (29,000 cycles), with PAD_TIMEOUT and three
// victim changes of 3,400 cycles each, doubled.
localparam int PaceBandSpan = 10240;
localparam int PaceBandStride = 8;
localparam int PaceBandDepth = 16;
localparam int PaceBandPeriod = 200;
localparam int PaceBandWindow = 1000;
localparam int PaceBandVictims = 120;
localparam longint PaceBandCycles = 5_000_000;
localparam longint PaceBandWaitBound = 100_000;

class pace_band_observer extends aqf_tb_pkg::aqf_observer;
  longint accepted_at[int];
  longint waits[$];
  longint exempt = 0;
  longint checked = 0;
  longint over = 0;
  longint longest = 0;
  longint longest_exempt = 0;
  longint last_complete = 0;
  longint sample_cycle[$];
  int sample_free[$];

  virtual function void on_accept(aqf_pkg::host_cmd_t cmd, longint cycle);
    if (cmd.op == aqf_pkg::HostWrite) accepted_at[int'(cmd.tag)] = cycle;
  endfunction

  // Lowest FREE_COUNT sampled from a cycle on, with the sample before it
  function automatic int lowest_since(longint from);
    int lowest = 1 << 30;
    for (int i = sample_cycle.size() - 1; i >= 0; i--) begin
      if (sample_free[i] < lowest) lowest = sample_free[i];
      if (sample_cycle[i] < from) break;
    end
    return lowest;
  endfunction

  virtual function void on_complete(aqf_pkg::host_cpl_t cpl, longint cycle);
    longint waited;
    int tag = int'(cpl.tag);
    if (!accepted_at.exists(tag)) return;
    waited = cycle - accepted_at[tag];
    accepted_at.delete(tag);
    last_complete = cycle;
    if (waited > longest) longest = waited;
    if (lowest_since(cycle - waited) <= int'(aqf_pkg::DefaultReserve)) begin
      exempt++;
      if (waited > longest_exempt) longest_exempt = waited;
      return;
    end
    checked++;
    waits.push_back(waited);
    if (waited > PaceBandWaitBound) begin
      over++;
      if (over <= 10)
        aqf_tb_pkg::tb_error($sformatf("write with tag %0d waited %0d cycles with FREE_COUNT above RESERVE",
                                       tag, waited));
    end
  endfunction
endclass

task automatic test_pace_reserve_band();
  pace_band_observer band = new();
  int unsigned free_count;
  int unsigned gc_status;
  int below = 0;
  int lowest = 1 << 30;
  int at_reserve = 0;
  int histogram[int];
  longint start;
  longint stalled_at = -1;
  int victims;
  longint window_sum = 0;
  int window_low = 1 << 30;

  gc_start_test("small");
  add_observer(band);
  limit_span = PaceBandSpan;
  pace_depth = PaceBandDepth;
  pace_hot_percent = 100;
  pace_hot_stride = PaceBandStride;
  pace_hot_count = PaceBandSpan / PaceBandStride;
  pace_sender_start();

  // Cold fill, then the hot set
  fill_range(PaceBandSpan, aqf_pkg::DefaultColdLength);
  host.wait_done();
  $display("pace_reserve_band: %0d LPNs written cold by cycle %0d, %0d erases so far", PaceBandSpan,
           cycle, gc_erases_seen);
  pace_streaming = 1'b1;
  start = cycle;
  do begin
    wait_cycles(PaceBandPeriod);
    reg_read(aqf_tb_pkg::RegFreeCount, free_count);
    reg_read(RulesRegGcStatus, gc_status);
    band.sample_cycle.push_back(cycle);
    band.sample_free.push_back(int'(free_count));
    if (histogram.exists(int'(free_count))) histogram[int'(free_count)]++;
    else histogram[int'(free_count)] = 1;
    if (int'(free_count) < lowest) lowest = int'(free_count);
    if (free_count == aqf_pkg::DefaultReserve) at_reserve++;
    if (free_count < aqf_pkg::DefaultReserve) begin
      below++;
      if (below <= 10)
        error($sformatf("FREE_COUNT %0d below RESERVE %0d, GC_STATUS %0d", free_count,
                        aqf_pkg::DefaultReserve, gc_status));
    end

    // A stall with FREE_COUNT above RESERVE ends the run
    if (host.outstanding() != 0 && cycle - band.last_complete > PaceBandWaitBound &&
        band.lowest_since(cycle - PaceBandWaitBound) > int'(aqf_pkg::DefaultReserve)) begin
      stalled_at = cycle;
      error($sformatf("no write completed for %0d cycles with FREE_COUNT above RESERVE (%0d now)",
                      cycle - band.last_complete, free_count));
    end
    victims = gc_erases_seen / int'(aqf_pkg::Dies);

    // Trend of the free count
    window_sum += free_count;
    if (int'(free_count) < window_low) window_low = int'(free_count);
    if (band.sample_cycle.size() % PaceBandWindow == 0) begin
      $display("pace_reserve_band: cycle %0d, %0d superblocks erased, %0d pad units, FREE_COUNT lowest %0d mean %0.2f over the last %0d samples",
               cycle, victims, gc_pad_units, window_low, real'(window_sum) / PaceBandWindow,
               PaceBandWindow);
      window_sum = 0;
      window_low = 1 << 30;
    end
  end while (victims < PaceBandVictims && cycle - start < PaceBandCycles && stalled_at < 0);

  $display("pace_reserve_band: %0d hot writes sent, about %0d superblocks erased, %0d pad units, %0d data units programmed",
           limit_sent, victims, gc_pad_units, gc_data_units);
  $display("pace_reserve_band: %0d FREE_COUNT samples, lowest %0d, %0d at RESERVE, %0d below",
           band.sample_cycle.size(), lowest, at_reserve, below);
  foreach (histogram[count])
    $display("pace_reserve_band: FREE_COUNT %0d in %0d samples", count, histogram[count]);
  $display("pace_reserve_band: writes checked %0d, exempt at RESERVE %0d, over %0d cycles %0d, longest %0d, longest exempt %0d",
           band.checked, band.exempt, PaceBandWaitBound, band.over, band.longest,
           band.longest_exempt);
  $display("pace_reserve_band: waits with FREE_COUNT above RESERVE %s", stats_text(band.waits));
  if (stalled_at >= 0) begin
    pace_quiesce_show("stall");
    finish_test();
  end
  if (victims < PaceBandVictims)
    error($sformatf("case not reached: %0d superblocks erased in %0d cycles, %0d wanted", victims,
                    PaceBandCycles, PaceBandVictims));
  if (gc_pad_units == 0) error("case not reached: no program was padded");
  pace_end("pace_reserve_band", PaceBandSpan);
endtask

// Bounds of the balance
//
// Streaming in phases of different spans and hot sets gives victims of
// varied V, and pauses of over 255 cycles let GC run ahead to the
// saturation. Each sample reads GC_VICTIM_VALID and GC_VICTIM_UNITS, the
// balance (LO, then HI), and the victim registers again. Only samples whose
// victim registers read the same before and after are checked against -V
// and 64 G of that victim.
localparam int PaceBoundPhases = 4;
localparam int PaceBoundSamples = 600;
localparam int PaceBoundMinVictims = 3;

task automatic test_pace_credit_bounds();
  int checked = 0;
  int changed = 0;
  int outside = 0;
  int negative = 0;
  int near_top = 0;
  int near_floor = 0;
  int pauses = 0;
  longint highest = 0;
  longint lowest = 0;
  bit victims_seen[longint];

  pace_start("pace_credit_bounds", RulesPaceSpan, RulesPaceQueued);

  for (int phase = 0; phase < PaceBoundPhases; phase++) begin
    case (phase)
      0: begin
        limit_span = RulesPaceSpan;
        pace_hot_percent = 0;
      end
      1: begin
        limit_span = 9000;
        pace_hot_percent = 0;
      end
      2: begin
        limit_span = 9000;
        pace_hot_percent = 90;
        pace_hot_stride = 1;
        pace_hot_count = 600;
      end
      default: begin
        limit_span = 3000;
        pace_hot_percent = 0;
      end
    endcase

    for (int n = 0; n < PaceBoundSamples; n++) begin
      int unsigned valid_before;
      int unsigned units_before;
      int unsigned valid_after;
      int unsigned units_after;
      longint balance;
      longint gain;
      longint top;

      // Pauses let GC run without pacing
      if ($urandom_range(0, 99) < 3) begin
        pace_sender_stop();
        wait_cycles($urandom_range(300, 3000));
        pace_streaming = 1'b1;
        pauses++;
      end
      wait_cycles($urandom_range(20, 400));

      reg_read(RulesRegVictimValid, valid_before);
      reg_read(RulesRegVictimUnits, units_before);
      rules_read_credit(balance);
      reg_read(RulesRegVictimValid, valid_after);
      reg_read(RulesRegVictimUnits, units_after);
      if (valid_before != valid_after || units_before != units_after || units_before == 0) begin
        changed++;
        continue;
      end

      gain = rules_gain(valid_before, units_before);
      top = 64 * gain;
      checked++;
      victims_seen[{32'(valid_before), 32'(units_before)}] = 1'b1;
      if (balance < 0) negative++;
      if (balance > top - gain) near_top++;
      if (balance < gain - longint'(valid_before)) near_floor++;
      if (balance > highest) highest = balance;
      if (balance < lowest) lowest = balance;
      if (balance < -longint'(valid_before) || balance > top) begin
        outside++;
        if (outside <= 10)
          error($sformatf("GC_CREDIT %0d outside -V = %0d to 64 G = %0d (V %0d, U %0d, G %0d)",
                          balance, -longint'(valid_before), top, valid_before, units_before,
                          gain));
      end
    end
    $display("pace_credit_bounds: phase %0d done at cycle %0d, %0d samples checked so far",
             phase, cycle, checked);
  end

  $display("pace_credit_bounds: %0d samples checked, %0d dropped as the victim changed, %0d pauses",
           checked, changed, pauses);
  $display("pace_credit_bounds: %0d victims (V, U) seen, balance from %0d to %0d, %0d negative, %0d within G of 64 G, %0d within G of -V, %0d outside",
           victims_seen.size(), lowest, highest, negative, near_top, near_floor, outside);
  foreach (victims_seen[key])
    $display("pace_credit_bounds: victim V %0d U %0d", key[63:32], key[31:0]);
  if (victims_seen.size() < PaceBoundMinVictims)
    error($sformatf("case not reached: %0d victims of distinct V seen, %0d wanted",
                    victims_seen.size(), PaceBoundMinVictims));
  if (negative == 0) error("case not reached: the balance was never negative");
  if (near_top == 0) error("case not reached: the balance never came within G of 64 G");
  pace_end("pace_credit_bounds", 9000);
endtask

// Wear-leveling victim paced under unbroken writes
//
// Cold 8-unit writes fill LPNs 5,000 to 7,399, five whole superblocks that
// greedy GC never takes, and single-unit writes kept 32 deep at random over
// LPNs 0 to 4,999 wear the others until every other closed superblock has
// been erased and one of them twice. The cold superblocks are then the only
// closed ones never erased. GC_START is raised to 11 (GC_STOP 14), so the
// paced free count sits above RESERVE + 3, below which no wear-leveling
// victim is taken. With GC collecting below GC_START and the writes still
// queued, WEAR_THRESHOLD is lowered to 1, so the next victim decided with
// FREE_COUNT at or above that band must be a superblock never erased (W),
// and the one after it (N) is greedy. PAD_TIMEOUT is raised to 1,000,000
// cycles while the writes stream, because padded GC programs lose space
// that the exact pacing never wins back, and the free count would drift
// towards RESERVE + 1, where GC is not paced.
//
// The victims and their order come from the flash log (the first GC read
// of a summary page), and each one's V and U from the first sample of the
// victim registers after that read, because a victim is latched before its
// summary reads go out. A sample reads GC_VICTIM_VALID and
// GC_VICTIM_UNITS, GC_CREDIT (LO, then HI), the victim registers again,
// FREE_COUNT, HOST_UNITS_LO and GC_STATUS, some 70 cycles apart, and a
// victim lasts thousands of cycles. The registers give the pacing V and U
// of the victim in hand, so every sample whose registers read the same
// twice must have its balance between -V and 64 G of them. Every victim is
// also judged against the wear rule as in wear_level.
//
// W and N must read the pair counts V = ceil((Vw + Vg) / 2) and U =
// floor((Uw + Ug) / 2). Vw is W's own live units, exact in the model
// because the cold LPNs are never written again. Vg is the least live count
// of the other closed superblocks when W was chosen, which lies between the
// model's least count of those closed by W's summary read and its least
// count of those closed before the window plus the write units that can
// drift through it (see wear_tracker). Every block is good, so Uw and Ug
// are 480. N must also have no more live units than that bound of Vg.
//
// Host units from W's latch to the latch after N. W and N share P and G,
// so the balance carries from one to the other unchanged, and over the two
// the host places H = (R G + B_start - B_end) / P units, where R units are
// relocated and both balances lie within -P and 64 G. H is thus within
// 64 G / P + 1 of R G / P. N's latch shows in no register, so its summary
// read marks the split between W and N in the figures. R_W is Vw. R_N is
// N's own live units, which the registers no longer show: at most its
// model count plus the drift, and at least its model count less the units
// the host overwrote first, at most twice the expected H_N R_N / 5,000
// plus 4. Two units more are allowed for the sample spacing at the two
// latches and for the units placed just after W's latch, which still cost
// the V before it, and so are the host units placed while FREE_COUNT read
// GC_START or more, which are not charged.
//
// Longest stop of host placement with FREE_COUNT above RESERVE. A host unit
// leaves the balance at -P at worst, and P / G is at most 60 GC units (the
// floor of G), so the host waits for at most 60 relocations. Taking them
// all on one die at tR plus transfer and completion slack (212 cycles each,
// 12,720), behind one tPROG and one tBERS there, and one victim change of
// four summary reads (1,000) gives 19,220 cycles. Doubled for the scheduler
// and rounded up, the bound is 50,000 cycles.
localparam int WearPairHotSpan = 5000;
localparam int WearPairPadTimeout = 1_000_000;
localparam int WearPairPadReset = 4096;
localparam int WearPairColdSpan = 2400;
localparam int WearPairDepth = 32;
localparam int WearPairThreshold = 1;
localparam int WearPairGcStart = 11;
localparam int WearPairGcStop = 14;
localparam int WearPairPeriod = 40;
localparam int WearPairLead = 40;
localparam longint WearPairWearCycles = 8_000_000;
localparam longint WearPairWindow = 1_500_000;
localparam longint WearPairTail = 5_000;
localparam longint WearPairStopBound = 50_000;

typedef struct {
  longint cycle;
  int unsigned valid;
  int unsigned units;
  bit stable;
  longint balance;
  int unsigned free_count;
  int unsigned host_units;
  int unsigned gc_status;
} wear_pair_sample_t;

wear_pair_sample_t wear_pair_log[$];
wear_tracker wear_pair_tracker;

task automatic wear_pair_sample();
  wear_pair_sample_t s;
  int unsigned valid_after;
  int unsigned units_after;
  reg_read(RulesRegVictimValid, s.valid);
  reg_read(RulesRegVictimUnits, s.units);
  s.cycle = cycle;
  rules_read_credit(s.balance);
  reg_read(RulesRegVictimValid, valid_after);
  reg_read(RulesRegVictimUnits, units_after);
  s.stable = valid_after == s.valid && units_after == s.units;
  reg_read(aqf_tb_pkg::RegFreeCount, s.free_count);
  wear_pair_tracker.note_free(cycle, int'(s.free_count));
  reg_read(aqf_tb_pkg::RegHostUnitsLo, s.host_units);
  reg_read(RulesRegGcStatus, s.gc_status);
  wear_pair_log.push_back(s);
endtask

// First stable sample at or after a cycle
function automatic int wear_pair_sample_at(longint at);
  foreach (wear_pair_log[i]) if (wear_pair_log[i].cycle >= at && wear_pair_log[i].stable) return i;
  return -1;
endfunction

function automatic longint wear_pair_ceil_half(longint value);
  return (value + 1) / 2;
endfunction

task automatic wear_pair_end();
  pace_sender_stop();
  apb.apb_write(aqf_tb_pkg::RegPadTimeout, WearPairPadReset);
  pace_end("pace_wear_pair", WearPairHotSpan + WearPairColdSpan);
endtask

task automatic test_pace_wear_pair();
  wear_tracker tracker;
  bit cold_blocks[int];
  bit worn;
  bit paced;
  longint start;
  longint threshold_cycle;
  int first_sample;
  int first_victim;
  int wear_index = -1;

  // Per victim since the start of the tracker
  int victim_count;
  int victim_latch[$];
  longint victim_valid[$];
  longint victim_units[$];
  bit victim_wear[$];

  gc_start_test("small");
  apb.apb_write(aqf_tb_pkg::RegPadTimeout, WearPairPadTimeout);
  apb.apb_write(aqf_tb_pkg::RegGcStop, WearPairGcStop);
  apb.apb_write(aqf_tb_pkg::RegGcStart, WearPairGcStart);
  limit_span = WearPairHotSpan;
  pace_depth = WearPairDepth;
  pace_hot_percent = 0;
  pace_sender_start();

  // A victim is chosen before its first summary read reaches the die, which
  // can wait behind one program and one erase there
  tracker = new(aqf_tb_pkg::flash.t_program + aqf_tb_pkg::flash.t_erase + 500, ref_model);
  wear_pair_tracker = tracker;
  add_observer(tracker.host_units);
  fork
    forever begin
      @(posedge clk);
      tracker.scan(cycle);
    end
  join_none

  // Cold superblocks
  for (int lpn = WearPairHotSpan; lpn < WearPairHotSpan + WearPairColdSpan; lpn += 8)
    send_op(aqf_pkg::HostWrite, lpn, 8);
  send_op(aqf_pkg::HostFlush, 0, 1);
  host.wait_done();
  for (int sb = 0; sb < aqf_pkg::Superblocks; sb++)
    for (int die = 0; die < aqf_pkg::Dies; die++) begin
      bit programmed;
      longint token;
      logic [31:0] lpn;
      logic [47:0] seq;
      void'(aqf_tb_pkg::flash.get_unit(die, 0, sb, 0, 0, programmed, token, lpn, seq));
      if (programmed && longint'(lpn) >= WearPairHotSpan &&
          longint'(lpn) < WearPairHotSpan + WearPairColdSpan)
        cold_blocks[sb] = 1'b1;
    end
  $display("pace_wear_pair: %0d cold superblocks at cycle %0d", cold_blocks.size(), cycle);
  if (cold_blocks.size() != WearPairColdSpan / int'(aqf_pkg::DataUnitsPerSuperblock))
    error($sformatf("cold data spread over %0d superblocks, %0d expected", cold_blocks.size(),
                    WearPairColdSpan / int'(aqf_pkg::DataUnitsPerSuperblock)));

  // Hot writes until every other closed superblock has been erased and one
  // of them twice. Some superblocks can stay free all along and are never
  // erased, which is why only closed ones are counted.
  pace_streaming = 1'b1;
  start = cycle;
  do begin
    int max_closed = 0;
    wait_cycles(5000);
    worn = 1'b1;
    foreach (tracker.closed_at[sb]) begin
      if (!cold_blocks.exists(sb) && aqf_tb_pkg::flash.erase_count_seen(sb) == 0) worn = 1'b0;
      if (aqf_tb_pkg::flash.erase_count_seen(sb) > max_closed)
        max_closed = aqf_tb_pkg::flash.erase_count_seen(sb);
    end
    if (max_closed <= WearPairThreshold) worn = 1'b0;
  end while (!worn && cycle - start < WearPairWearCycles);
  $display("pace_wear_pair: %0d hot writes by cycle %0d, %0d erases", limit_sent, cycle,
           gc_erases_seen);
  for (int sb = 0; sb < aqf_pkg::Superblocks; sb++)
    if (!cold_blocks.exists(sb) && aqf_tb_pkg::flash.erase_count_seen(sb) == 0)
      $display("pace_wear_pair: superblock %0d never erased, %s", sb,
               tracker.closed_at.exists(sb) ? "closed" : "not closed");
  $fflush();
  foreach (cold_blocks[sb])
    if (aqf_tb_pkg::flash.erase_count_seen(sb) != 0)
      error($sformatf("cold superblock %0d erased by greedy GC", sb));
  if (!worn) begin
    error($sformatf("case not reached: superblocks not worn within %0d cycles",
                    WearPairWearCycles));
    wear_pair_end();
    return;
  end
  pace_wait_paced(paced, WearPairGcStart);
  if (!paced) begin
    error("case not reached: GC never collected below GC_START");
    wear_pair_end();
    return;
  end

  // Lower the threshold under the stream
  first_sample = wear_pair_log.size();
  for (int n = 0; n < WearPairLead; n++) begin
    wait_cycles(WearPairPeriod);
    wear_pair_sample();
  end
  apb.apb_write(aqf_tb_pkg::RegWearThreshold, WearPairThreshold);
  threshold_cycle = cycle;
  first_victim = tracker.victim_block.size();
  $display("pace_wear_pair: WEAR_THRESHOLD %0d written at cycle %0d, FREE_COUNT %0d",
           WearPairThreshold, threshold_cycle, wear_pair_log[$].free_count);
  $fflush();

  // Sample until the victim after the one after the wear-leveling victim
  begin
    longint tail_start = 0;
    do begin
      wait_cycles(WearPairPeriod);
      wear_pair_sample();
      if (wear_index < 0)
        for (int k = first_victim; k < tracker.victim_block.size(); k++)
          if (tracker.victim_erases[k] == 0) begin
            wear_index = k;
            break;
          end
      if (wear_index >= 0 && tail_start == 0 && tracker.victim_block.size() > wear_index + 2)
        tail_start = cycle;
    end while ((tail_start == 0 || cycle - tail_start < WearPairTail) &&
               cycle - threshold_cycle < WearPairWindow);
  end
  pace_sender_stop();

  // Each victim's registers
  victim_count = tracker.victim_block.size();
  for (int k = 0; k < victim_count; k++) begin
    int at = wear_pair_sample_at(tracker.victim_cycle[k]);
    int latch = at;
    victim_wear.push_back(k >= first_victim && tracker.victim_erases[k] == 0);
    if (at < 0 || (k + 1 < tracker.victim_block.size() &&
                   tracker.victim_cycle[k + 1] <= wear_pair_log[0].cycle)) begin
      victim_latch.push_back(-1);
      victim_valid.push_back(-1);
      victim_units.push_back(-1);
      continue;
    end
    // The victim after W reads the same pair counts as W, so its latch
    // shows in no register and its summary read stands for it
    if (k == 0 || victim_valid[k - 1] != longint'(wear_pair_log[at].valid) ||
        victim_units[k - 1] != longint'(wear_pair_log[at].units))
      while (latch > 0 && wear_pair_log[latch - 1].valid == wear_pair_log[at].valid &&
             wear_pair_log[latch - 1].units == wear_pair_log[at].units &&
             (k == 0 || wear_pair_log[latch - 1].cycle > tracker.victim_cycle[k - 1]))
        latch--;
    victim_latch.push_back(latch);
    victim_valid.push_back(longint'(wear_pair_log[at].valid));
    victim_units.push_back(longint'(wear_pair_log[at].units));
  end
  for (int k = 0; k < victim_count; k++)
    if (victim_valid[k] >= 0)
      $display("pace_wear_pair: victim %0d, superblock %0d %s%s, summary read at cycle %0d, latched by cycle %0d, %0d live units in the model, V %0d, U %0d, G %0d, FREE_COUNT %0d at the latch",
               k, tracker.victim_block[k], victim_wear[k] ? string'("wear-leveling") : "greedy",
               cold_blocks.exists(tracker.victim_block[k]) ? string'(" (cold)") : "",
               tracker.victim_cycle[k], wear_pair_log[victim_latch[k]].cycle,
               tracker.victim_model[k], victim_valid[k], victim_units[k],
               rules_gain(victim_valid[k], victim_units[k]),
               wear_pair_log[victim_latch[k]].free_count);

  // Balance against the registers of the victim in hand
  begin
    int checked = 0;
    int outside = 0;
    int negative_wear = 0;
    int checked_wear = 0;
    longint highest_wear = 0;
    longint lowest_wear = 0;
    longint wear_from = wear_index >= 0 && victim_latch[wear_index] >= 0 ?
        wear_pair_log[victim_latch[wear_index]].cycle : -1;
    longint wear_to = wear_index >= 0 && wear_index + 1 < victim_count &&
        victim_latch[wear_index + 1] >= 0 ? wear_pair_log[victim_latch[wear_index + 1]].cycle : -1;
    for (int i = first_sample; i < wear_pair_log.size(); i++) begin
      wear_pair_sample_t s = wear_pair_log[i];
      longint gain;
      if (!s.stable || s.units == 0) continue;
      checked++;
      gain = rules_gain(s.valid, s.units);
      if (s.balance < -longint'(s.valid) || s.balance > 64 * gain) begin
        outside++;
        if (outside <= 10)
          error($sformatf("GC_CREDIT %0d at cycle %0d outside -V = %0d to 64 G = %0d (V %0d, U %0d, G %0d)",
                          s.balance, s.cycle, -longint'(s.valid), 64 * gain, s.valid, s.units,
                          gain));
      end
      if (wear_from >= 0 && s.cycle >= wear_from && (wear_to < 0 || s.cycle < wear_to)) begin
        checked_wear++;
        if (s.balance < 0) negative_wear++;
        if (s.balance > highest_wear) highest_wear = s.balance;
        if (s.balance < lowest_wear) lowest_wear = s.balance;
      end
    end
    $display("pace_wear_pair: %0d samples, %0d checked against the victim registers, %0d outside their range",
             wear_pair_log.size() - first_sample, checked, outside);
    $display("pace_wear_pair: %0d samples during the wear-leveling victim, balance from %0d to %0d, %0d negative",
             checked_wear, lowest_wear, highest_wear, negative_wear);
  end

  // Stops of host placement
  begin
    int from = first_sample + WearPairLead - 1;
    longint last_change = wear_pair_log[from].cycle;
    bit reserve_seen = wear_pair_log[from].free_count <= aqf_pkg::DefaultReserve;
    longint longest = 0;
    longint longest_exempt = 0;
    int over = 0;
    for (int i = from + 1; i < wear_pair_log.size(); i++) begin
      bit changed = wear_pair_log[i].host_units != wear_pair_log[i - 1].host_units;
      longint stop = wear_pair_log[i].cycle - last_change;
      if (wear_pair_log[i].free_count <= aqf_pkg::DefaultReserve) reserve_seen = 1'b1;
      if (changed || i == wear_pair_log.size() - 1) begin
        if (reserve_seen) begin
          if (stop > longest_exempt) longest_exempt = stop;
        end else begin
          if (stop > longest) longest = stop;
          if (stop > WearPairStopBound) begin
            over++;
            if (over <= 10)
              error($sformatf("host placement stopped for %0d cycles up to cycle %0d with FREE_COUNT above RESERVE",
                              stop, wear_pair_log[i].cycle));
          end
        end
        last_change = wear_pair_log[i].cycle;
        reserve_seen = wear_pair_log[i].free_count <= aqf_pkg::DefaultReserve;
      end
    end
    $display("pace_wear_pair: longest stop of host placement %0d cycles with FREE_COUNT above RESERVE (bound %0d), %0d with a sample at RESERVE or below",
             longest, WearPairStopBound, longest_exempt);
    begin
      int histogram[int];
      for (int i = from; i < wear_pair_log.size(); i++)
        histogram[int'(wear_pair_log[i].free_count)]++;
      foreach (histogram[count])
        $display("pace_wear_pair: FREE_COUNT %0d in %0d samples after the threshold write", count,
                 histogram[count]);
    end
  end

  // Every victim after the threshold write against the wear rule
  tracker.judge(WearPairThreshold, aqf_pkg::DefaultWearThreshold, threshold_cycle, cold_blocks,
                first_victim);
  $display("pace_wear_pair: %0d victims after the threshold write, %0d checked under the wear rule, %0d checked as greedy, %0d undecided, %0d shown to be wear-leveling, %0d with FREE_COUNT below RESERVE + %0d",
           victim_count - first_victim, tracker.wear_checked, tracker.greedy_checked,
           tracker.undecided, tracker.wear_taken, tracker.band_shut, wear_tracker::WearBand);

  // The pair
  if (wear_index < 0) begin
    error($sformatf("case not reached: no cold superblock taken within %0d cycles of the WEAR_THRESHOLD write",
                    WearPairWindow));
    wear_pair_end();
    return;
  end
  if (wear_index < 1 || wear_index + 2 >= victim_count || victim_valid[wear_index - 1] < 0 ||
      victim_valid[wear_index + 2] < 0) begin
    error($sformatf("case not reached: the victims around the wear-leveling victim were not all seen (%0d victims, wear-leveling at %0d)",
                    victim_count, wear_index));
    wear_pair_end();
    return;
  end
  begin
    int w = wear_index;
    int n = wear_index + 1;
    int x = wear_index + 2;
    wear_pair_sample_t at_w = wear_pair_log[victim_latch[w]];
    wear_pair_sample_t at_n = wear_pair_log[victim_latch[n]];
    wear_pair_sample_t at_x = wear_pair_log[victim_latch[x]];
    wear_pair_sample_t at_p = wear_pair_log[victim_latch[w - 1]];
    longint host_w = longint'(at_n.host_units - at_w.host_units);
    longint host_n = longint'(at_x.host_units - at_n.host_units);
    longint host_p = longint'(at_w.host_units - at_p.host_units);
    longint placed = host_w + host_n;
    longint own_w = tracker.victim_model[w];
    longint own_n = tracker.victim_model[n];
    longint greedy_low = tracker.victim_other_late[w];
    longint greedy_high = longint'(tracker.victim_other_early[w]) + tracker.victim_drift[w];
    longint pair_low = wear_pair_ceil_half(own_w + greedy_low);
    longint pair_high = wear_pair_ceil_half(own_w + greedy_high);
    longint pair_units = aqf_pkg::DataUnitsPerSuperblock;
    longint pace = victim_valid[w];
    longint gain = rules_gain(victim_valid[w], victim_units[w]);
    real per_unit = real'(gain) / pace;
    real expect_w = own_w * per_unit;
    real expect_n = own_n * per_unit;
    real expected = expect_w + expect_n;
    real lead = 64.0 * per_unit + 1.0 + 2.0;
    real overwritten = 2.0 * expect_n * own_n / WearPairHotSpan + 4.0;
    real low_bound;
    real high_bound;
    longint uncharged = 0;
    int lowest_free = 1 << 30;

    for (int i = victim_latch[w] + 1; i <= victim_latch[x]; i++) begin
      if (wear_pair_log[i - 1].free_count >= WearPairGcStart ||
          wear_pair_log[i].free_count >= WearPairGcStart)
        uncharged += longint'(wear_pair_log[i].host_units - wear_pair_log[i - 1].host_units);
      if (int'(wear_pair_log[i].free_count) < lowest_free)
        lowest_free = int'(wear_pair_log[i].free_count);
    end
    low_bound = expected - overwritten * per_unit - lead;
    high_bound = expected + tracker.victim_drift[n] * per_unit + lead + uncharged;
    $display("pace_wear_pair: W has %0d live units, the greedy choice of its moment %0d to %0d, pair V %0d to %0d and U %0d expected",
             own_w, greedy_low, greedy_high, pair_low, pair_high, pair_units);
    $display("pace_wear_pair: before W %0d host units in %0d cycles, W %0d in %0d cycles, N %0d in %0d cycles",
             host_p, at_w.cycle - at_p.cycle, host_w, at_n.cycle - at_w.cycle, host_n,
             at_x.cycle - at_n.cycle);
    $display("pace_wear_pair: pair W and N placed %0d host units, expected %0.1f (W %0.1f, N %0.1f), from %0.1f to %0.1f allowed, %0d placed at GC_START or above, lowest FREE_COUNT %0d",
             placed, expected, expect_w, expect_n, low_bound, high_bound, uncharged, lowest_free);

    if (victim_valid[w] < pair_low || victim_valid[w] > pair_high ||
        victim_units[w] != pair_units)
      error($sformatf("wear-leveling victim %0d reads V %0d and U %0d, the pair counts are V %0d to %0d and U %0d",
                      tracker.victim_block[w], victim_valid[w], victim_units[w], pair_low,
                      pair_high, pair_units));
    if (victim_valid[n] != victim_valid[w] || victim_units[n] != victim_units[w])
      error($sformatf("victim %0d after the wear-leveling victim reads V %0d and U %0d, not the pair counts V %0d and U %0d",
                      tracker.victim_block[n], victim_valid[n], victim_units[n], victim_valid[w],
                      victim_units[w]));
    if (victim_wear[n])
      error($sformatf("victim %0d after the wear-leveling victim is a cold superblock as well",
                      tracker.victim_block[n]));
    if (own_n > greedy_high)
      error($sformatf("victim %0d after the wear-leveling victim has %0d live units, more than the %0d of the greedy choice when W was taken",
                      tracker.victim_block[n], own_n, greedy_high));
    if (at_w.gc_status[0] != 1'b1)
      error("GC_STATUS did not read collecting when the wear-leveling victim was latched");
    if (host_w == 0)
      error("no host unit was placed while the wear-leveling victim was collected");
    if (lowest_free <= int'(aqf_pkg::DefaultReserve))
      error($sformatf("FREE_COUNT fell to %0d during the pair, RESERVE is %0d", lowest_free,
                      aqf_pkg::DefaultReserve));
    if (real'(placed) > high_bound || real'(placed) < low_bound)
      error($sformatf("%0d host units placed during the wear-leveling victim and the next, %0.1f expected, %0.1f to %0.1f allowed",
                      placed, expected, low_bound, high_bound));
  end
  wear_pair_end();
endtask
`endif
