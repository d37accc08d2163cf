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
task automatic pace_wait_paced(output bit paced);
  int unsigned free_count;
  int unsigned gc_status;
  longint start = cycle;
  do begin
    wait_cycles(200);
    reg_read(aqf_tb_pkg::RegFreeCount, free_count);
    reg_read(RulesRegGcStatus, gc_status);
    paced = gc_status[0] && free_count < aqf_pkg::DefaultGcStart;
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
`endif
