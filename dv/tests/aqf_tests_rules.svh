// Scrub map range, kind 5 record fields, /C format, logical space, pacing
// floor and whole GC_CREDIT reads

localparam logic [11:0] RulesRegGcStatus = 12'h0A0;
localparam logic [11:0] RulesRegVictimValid = 12'h0A4;
localparam logic [11:0] RulesRegVictimUnits = 12'h0A8;
localparam logic [11:0] RulesRegCreditLo = 12'h0AC;
localparam logic [11:0] RulesRegCreditHi = 12'h0B4;
localparam logic [11:0] RulesRegGcUnits = 12'h098;
localparam int RulesIrqFormatDone = 0;
localparam int RulesScrubSpan = 3000;
localparam longint RulesServeBound = 3000;
localparam longint RulesServeWait = 100_000;
localparam longint RulesFillBound = 500_000;
localparam int RulesFillInFlight = 4;
localparam int RulesPaceSpan = 6000;
localparam int RulesPaceWrites = 10000;
localparam int RulesPaceQueued = 64;
localparam int RulesPacePeriod = 300;
localparam int RulesPaceSamples = 400;
localparam int RulesPaceMinPaced = 50;
localparam int RulesWholeReads = 4;

// Map accesses at the AXI port

longint rules_axi_checked = 0;
longint rules_axi_outside = 0;

function automatic void rules_check_line(string kind, logic [aqf_pkg::AxiAddrWidth-1:0] addr);
  longint unsigned limit = 4 * longint'(aqf_pkg::LogicalUnits);
  rules_axi_checked++;
  if (longint'(addr) + 32 <= limit) return;
  rules_axi_outside++;
  if (rules_axi_outside <= 10)
    error($sformatf("AXI %s of the line at 0x%0h, outside the map region 0x0 to 0x%0h", kind,
                    addr, limit - 1));
endfunction

// MAP_BASE is 0 after bring_up, so the region ends at 4 * LogicalUnits
task automatic rules_watch_map_range();
  fork
    forever begin
      @(negedge clk);
      if (rst_n && arvalid && arready) rules_check_line("read", araddr);
      if (rst_n && awvalid && awready) rules_check_line("write", awaddr);
    end
  join_none
endtask

// Scrub of the blocks of die 0 that failed on word line 1, with owned
// handles offered holding stale data. Only the entries of word lines 0 and 1
// are real. Both planes fail, so more stale entries lie behind the real ones.
task automatic test_scrub_map_range();
  err_op_t hit;
  aqf_pkg::block_mask_t bits;

  if (!buffer.owned_stale) error("scrub_map_range needs +owned_stale");
  rules_watch_map_range();
  err_start();
  err_traffic_start(0, RulesScrubSpan, 10);
  err_arm_program_fail(0, 3, '1, hit);
  err_wait_complete(hit);
  $display("scrub_map_range: program of die 0 superblock %0d page 3 ended with %s at cycle %0d",
           hit.block, hit.status.name(), hit.complete_cycle);
  if (hit.status != aqf_pkg::FlashProgramFail) error("the armed program did not fail");

  bits = aqf_pkg::block_mask_t'({aqf_pkg::Planes{1'b1}});
  err_wait_retired(hit.block, bits, 800);
  err_traffic_end();
  $display("scrub_map_range: %0d AXI line accesses checked, %0d outside the map region",
           rules_axi_checked, rules_axi_outside);
  if (rules_axi_checked == 0) error("no AXI access was seen");
  err_finish(RulesScrubSpan);
endtask

// Uncorrectable host reads of units spread over dies, pages and two
// superblocks. Every kind 5 record must name the unit the NAND model
// answered with status 3.
task automatic test_errlog_read_location();
  longint unsigned chosen[$];
  longint unsigned done[$];
  err_op_t failed_reads[$];
  int scanned;
  int kind5 = 0;
  int matched = 0;
  int wrong = 0;
  bit die_seen = 1'b0;
  bit page_seen = 1'b0;
  bit block_seen = 1'b0;

  err_start();
  err_write_range(0, 512, 8);
  err_write_range(600, 192, 4);
  err_wait_mine();
  err_send(aqf_pkg::HostFlush, 0, 1);
  err_wait_mine();
  for (longint lpn = 5; lpn < 512; lpn += 61) chosen.push_back(lpn);
  for (longint lpn = 603; lpn < 792; lpn += 27) chosen.push_back(lpn);
  err_make_unreadable(chosen, done);
  err_read_log();
  err_records.delete();

  // Reads in groups of six, so the log of 16 records never overflows
  scanned = aqf_tb_pkg::flash.log.size();
  for (int first = 0; first < done.size(); first += 6) begin
    for (int i = first; i < first + 6 && i < done.size(); i++)
      err_send(aqf_pkg::HostRead, done[i], 1);
    err_wait_mine();
    wait_cycles(20);
    err_read_log();
  end

  while (scanned < aqf_tb_pkg::flash.log.size()) begin
    err_op_t op = aqf_tb_pkg::flash.log[scanned];
    scanned++;
    if (op.op == aqf_pkg::FlashRead && op.to_host && op.status == aqf_pkg::FlashUncorrectable)
      failed_reads.push_back(op);
  end
  foreach (err_records[i]) if (err_records[i].kind == aqf_pkg::ErrHostUncorrectable) kind5++;

  foreach (failed_reads[i]) begin
    err_op_t op = failed_reads[i];
    bit programmed;
    longint token;
    logic [31:0] lpn;
    logic [47:0] seq;
    int record = -1;
    void'(aqf_tb_pkg::flash.get_unit(op.die, $clog2(op.planes), op.block, op.page, op.unit,
                                     programmed, token, lpn, seq));
    if (op.die != 0) die_seen = 1'b1;
    if (op.page != 0) page_seen = 1'b1;
    if (op.block != 0) block_seen = 1'b1;
    foreach (err_records[r])
      if (err_records[r].kind == aqf_pkg::ErrHostUncorrectable && err_records[r].lpn == lpn)
        record = r;
    if (record < 0) begin
      error($sformatf("no kind 5 record for LPN 0x%0h read from die %0d superblock %0d page %0d",
                      lpn, op.die, op.block, op.page));
      continue;
    end
    if (err_records[record].die != op.die || err_records[record].block != op.block ||
        err_records[record].page != op.page) begin
      wrong++;
      if (wrong <= 10)
        error($sformatf("kind 5 record of LPN 0x%0h gives die %0d superblock %0d page %0d, the read was of die %0d superblock %0d page %0d",
                        lpn, err_records[record].die, err_records[record].block,
                        err_records[record].page, op.die, op.block, op.page));
    end else matched++;
  end

  $display("errlog_read_location: %0d LPNs made unreadable, %0d flash reads answered uncorrectable, %0d kind 5 records, %0d with the unit's die, superblock and page, %0d wrong",
           done.size(), failed_reads.size(), kind5, matched, wrong);
  if (failed_reads.size() != done.size())
    error($sformatf("%0d uncorrectable flash reads for %0d reads of unreadable LPNs",
                    failed_reads.size(), done.size()));
  if (kind5 != failed_reads.size())
    error($sformatf("%0d kind 5 records for %0d uncorrectable host reads", kind5,
                    failed_reads.size()));
  if (!die_seen || !page_seen || !block_seen)
    error("case not reached: no failed read off die 0, page 0 or superblock 0");
  err_finish(1000);
endtask

// /C format. Once CMD.FORMAT reads 0 the directory reads unmapped and a read
// and a write are served at once.

task automatic rules_prepare();
  int pad;
  reg_poll(aqf_tb_pkg::RegStatus, aqf_tb_pkg::StatusReady, 1'b1);
`ifndef AQF_VARIANT_C
  dram.fill(0, longint'(aqf_pkg::LogicalUnits), 32'hFFFF_FFFF);
  apb.apb_write(aqf_tb_pkg::RegMapBaseLo, 32'h0);
  apb.apb_write(aqf_tb_pkg::RegMapBaseHi, 32'h0);
`endif
  pad = buffer.reserve_pad();
  if (pad < 0) error("no handle left for the pad handle");
  apb.apb_write(aqf_tb_pkg::RegPadHandle, 32'(pad));
endtask

task automatic rules_format_then_serve(string phase, bit erase);
  logic [31:0] value;
  longint start;
  longint done_at;
  longint sent;
  longint read_lpn = $urandom_range(0, aqf_pkg::LogicalUnits - 1);
  longint write_lpn = $urandom_range(0, aqf_pkg::LogicalUnits - 1);
  int read_tag;
  int write_tag;
  int not_unmapped = 0;

  apb.apb_write(aqf_tb_pkg::RegIrqStatus, 32'h1F);
  ref_model.format();
  start = cycle;
  apb.apb_write(aqf_tb_pkg::RegCmd,
                (32'd1 << aqf_tb_pkg::CmdFormat) | (32'(erase) << aqf_tb_pkg::CmdErase));
  do apb_read_value(aqf_tb_pkg::RegCmd, value);
  while (value[aqf_tb_pkg::CmdFormat] && cycle - start < 2_000_000);
  done_at = cycle;
  if (value[aqf_tb_pkg::CmdFormat]) error($sformatf("%s: CMD.FORMAT still 1", phase));
  apb_read_value(aqf_tb_pkg::RegIrqStatus, value);
  if (!value[RulesIrqFormatDone])
    error($sformatf("%s: format-done interrupt not set once CMD.FORMAT reads 0", phase));
  apb_read_value(aqf_tb_pkg::RegStatus, value);
  if (value[aqf_tb_pkg::StatusFormatBusy])
    error($sformatf("%s: STATUS.FORMAT_BUSY reads 1 after CMD.FORMAT read 0", phase));

  // Commands before the directory reads
  apb.apb_write(aqf_tb_pkg::RegCtrl, 32'd1 << aqf_tb_pkg::CtrlEnable);
  sent = cycle;
  send_cmd(aqf_pkg::HostRead, read_lpn, 1, read_tag);
  send_cmd(aqf_pkg::HostWrite, write_lpn, 1, write_tag);
  while ((!ref_obs.complete_cycle_of.exists(read_tag) ||
          !ref_obs.complete_cycle_of.exists(write_tag)) && cycle - sent < RulesServeWait)
    @(posedge clk);
  $display("%s: format took %0d cycles, read done after %0d cycles, write after %0d (bound %0d, -1 not done)",
           phase, done_at - start,
           ref_obs.complete_cycle_of.exists(read_tag) ?
               ref_obs.complete_cycle_of[read_tag] - sent : -1,
           ref_obs.complete_cycle_of.exists(write_tag) ?
               ref_obs.complete_cycle_of[write_tag] - sent : -1, RulesServeBound);
  if (!ref_obs.complete_cycle_of.exists(read_tag) ||
      ref_obs.complete_cycle_of[read_tag] - sent > RulesServeBound)
    error($sformatf("%s: read of LPN 0x%0h not done within %0d cycles of the format", phase,
                    read_lpn, RulesServeBound));
  if (!ref_obs.complete_cycle_of.exists(write_tag) ||
      ref_obs.complete_cycle_of[write_tag] - sent > RulesServeBound)
    error($sformatf("%s: write of LPN 0x%0h not done within %0d cycles of the format", phase,
                    write_lpn, RulesServeBound));
  host.wait_done();

  // The written page may already have been written back, so its entry is
  // left out.
`ifdef AQF_VARIANT_C
  for (int page = 0; page < aqf_pkg::TranslationPages; page++) begin
    if (page == write_lpn / aqf_pkg::EntriesPerTranslationPage) continue;
    dir_access(1'b0, page, '0, value);
    if (value != aqf_pkg::MapUnmapped) begin
      not_unmapped++;
      if (not_unmapped <= 10)
        error($sformatf("%s: directory entry %0d reads 0x%08h after the format", phase, page,
                        value));
    end
  end
  if (not_unmapped > 10)
    error($sformatf("%s: %0d directory entries not unmapped after the format", phase,
                    not_unmapped));
`endif
endtask

// The second format follows traffic and a reset, as firmware would format
// a used drive, and erases the free superblocks because they hold data. A format of a used block without a reset is left out,
// because the interface does not say whether the block must take one.
task automatic test_format_then_serve();
  ref_start("small");
  rules_prepare();
  rules_format_then_serve("first format", 1'b0);

  for (int i = 0; i < 300; i++) begin
    int length = $urandom_range(1, 8);
    send_op(aqf_pkg::HostWrite, $urandom_range(0, aqf_pkg::LogicalUnits - length), length);
  end
  host.wait_done();
  send_op(aqf_pkg::HostFlush, 0, 1);
  quiesce();
  reset_dut(8);
  rules_prepare();
  rules_format_then_serve("second format", 1'b1);

  check_invariants();
  ref_finish();
endtask

// Every LPN of the logical space written once, 32 units a write, a few
// writes in flight. A write not done within RulesFillBound ends the test.

int rules_sent_at[int];
longint rules_lpn_of[int];

function automatic bit rules_overdue(longint bound, output int tag, output longint age);
  foreach (rules_sent_at[t])
    if (!ref_obs.complete_cycle_of.exists(t) && cycle - rules_sent_at[t] > bound) begin
      tag = t;
      age = cycle - rules_sent_at[t];
      return 1'b1;
    end
  return 1'b0;
endfunction

task automatic rules_fill_report(string why);
  int unsigned free_count;
  int unsigned gc_status;
  reg_read(aqf_tb_pkg::RegFreeCount, free_count);
  reg_read(RulesRegGcStatus, gc_status);
  $display("fill_logical_space: %s at cycle %0d, FREE_COUNT %0d, GC_STATUS %0d, %0d commands outstanding",
           why, cycle, free_count, gc_status, host.outstanding());
endtask

task automatic test_fill_logical_space();
  longint unsigned total = aqf_pkg::LogicalUnits;
  longint worst = 0;
  longint age;
  int tag;
  int writes = 0;
  bit overdue = 1'b0;

  ref_start("small");
  ref_bring_up(1'b0);
  $display("fill_logical_space: %0d LPNs in writes of 32 units, %0d in flight, bound %0d cycles",
           total, RulesFillInFlight, RulesFillBound);

  for (longint lpn = 0; lpn < total && !overdue; lpn += 32) begin
    int length = (total - lpn < 32) ? int'(total - lpn) : 32;
    while (host.outstanding() >= RulesFillInFlight && !overdue) begin
      @(posedge clk);
      overdue = rules_overdue(RulesFillBound, tag, age);
    end
    if (overdue) break;
    send_cmd(aqf_pkg::HostWrite, lpn, length, tag);
    rules_sent_at[tag] = cycle;
    rules_lpn_of[tag] = lpn;
    writes++;
    if (writes % 64 == 0) rules_fill_report($sformatf("%0d writes sent", writes));
  end
  while (host.outstanding() != 0 && !overdue) begin
    @(posedge clk);
    overdue = rules_overdue(RulesFillBound, tag, age);
  end

  if (overdue) begin
    rules_fill_report("stopped");
    error($sformatf("write with tag %0d of LPN 0x%0h not done after %0d cycles, %0d of %0d writes sent",
                    tag, rules_lpn_of[tag], age, writes,
                    (total + 31) / 32));
    return;
  end
  foreach (rules_sent_at[t])
    if (ref_obs.complete_cycle_of[t] - rules_sent_at[t] > worst)
      worst = ref_obs.complete_cycle_of[t] - rules_sent_at[t];
  rules_fill_report("all writes done");
  $display("fill_logical_space: %0d writes, longest over the last use of each tag %0d cycles",
           writes, worst);
  check_invariants();
  ref_finish();
endtask

// Pacing: single-unit writes fill RulesPaceSpan LPNs until GC collects with
// the free count below GC_START, and writes are kept queued from then on

bit rules_keep_stop;
int rules_keep_sent;

task automatic rules_pace_start(string name);
  int unsigned free_count;
  int unsigned gc_status;
  longint start;

  gc_start_test("small");
  random_writes(RulesPaceWrites, RulesPaceSpan);
  rules_keep_stop = 1'b0;
  rules_keep_sent = 0;
  fork
    while (!rules_keep_stop) begin
      if (host.outstanding() < RulesPaceQueued) begin
        send_op(aqf_pkg::HostWrite, $urandom_range(0, RulesPaceSpan - 1), 1);
        rules_keep_sent++;
      end else @(posedge clk);
    end
  join_none

  start = cycle;
  do begin
    wait_cycles(RulesPacePeriod);
    reg_read(aqf_tb_pkg::RegFreeCount, free_count);
    reg_read(RulesRegGcStatus, gc_status);
  end while (!(gc_status[0] && free_count < aqf_pkg::DefaultGcStart) && cycle - start < 2_000_000);
  $display("%s: GC collecting with FREE_COUNT %0d at cycle %0d", name, free_count, cycle);
  if (!gc_status[0] || free_count >= aqf_pkg::DefaultGcStart)
    error("case not reached: GC never collected below GC_START");
endtask

task automatic rules_pace_end();
  rules_keep_stop = 1'b1;
  wait_cycles(1);
  host.wait_done();
  $display("kept-queued writes: %0d", rules_keep_sent);
  gc_finish(RulesPaceSpan);
endtask

// GC_CREDIT by its read rule: LO captures the upper half, HI returns it
task automatic rules_read_credit(output longint balance);
  logic [31:0] low;
  logic [31:0] high;
  apb_read_value(RulesRegCreditLo, low);
  apb_read_value(RulesRegCreditHi, high);
  balance = longint'({high, low});
endtask

function automatic longint rules_gain(longint valid, longint units);
  longint spare = units - valid;
  longint floor_gain = units / 64 + 1;
  return spare > floor_gain ? spare : floor_gain;
endfunction

typedef struct {
  longint cycle;
  int unsigned valid_before;
  int unsigned valid_after;
  int unsigned units;
  int unsigned free_count;
  int unsigned gc_status;
  int unsigned host_units;
  int unsigned gc_units;
  longint balance;
  int gc_block;
  bit one_block;
  int erase_pending;
} rules_sample_t;

// Superblock of the reads into handles since the last call, and whether
// they all came from one superblock that was also the last one before
int rules_log_scanned = 0;
int rules_last_gc_block = -1;

function automatic void rules_gc_reads(output int block, output bit one_block);
  int previous_block = rules_last_gc_block;
  one_block = 1'b1;
  while (rules_log_scanned < aqf_tb_pkg::flash.log.size()) begin
    err_op_t op = aqf_tb_pkg::flash.log[rules_log_scanned];
    rules_log_scanned++;
    if (op.op != aqf_pkg::FlashRead || op.to_host) continue;
    if (op.block != previous_block) one_block = 1'b0;
    rules_last_gc_block = op.block;
  end
  block = rules_last_gc_block;
endfunction

// Superblocks that GC has read since their erase last finished on every
// die, but for the one it read last. The watermarks count a collected
// superblock as free before its erase has finished, and this bounds the
// number of such superblocks from above.
function automatic int rules_erase_pending(int current_block);
  bit gc_read[int];
  int erased[int];
  int pending = 0;
  foreach (aqf_tb_pkg::flash.log[i]) begin
    aqf_tb_pkg::aqf_flash_op op = aqf_tb_pkg::flash.log[i];
    if (op.op == aqf_pkg::FlashRead && !op.to_host) begin
      gc_read[op.block] = 1'b1;
      erased[op.block] = 0;
    end else if (op.op == aqf_pkg::FlashErase && op.complete_cycle != 0 && gc_read.exists(op.block))
      erased[op.block]++;
  end
  foreach (gc_read[block]) if (block != current_block && erased[block] < aqf_pkg::Dies) pending++;
  return pending;
endfunction

// Host units are charged while the watermark free count is below GC_START
function automatic bit rules_below_start(rules_sample_t s);
  return s.gc_status[0] && s.free_count + s.erase_pending < aqf_pkg::DefaultGcStart;
endfunction

function automatic bit rules_paced(rules_sample_t s);
  return rules_below_start(s) && s.valid_before == s.valid_after &&
         s.balance >= -longint'(64'h8000_0000) && s.balance <= longint'(64'h7FFF_FFFF);
endfunction

// Both samples under pacing with one victim, and every read into a handle
// between them from the superblock read last before the first
function automatic bit rules_one_victim(rules_sample_t a, rules_sample_t b);
  return rules_paced(a) && rules_paced(b) && a.valid_before == b.valid_before &&
         a.units == b.units && b.one_block && a.gc_block == b.gc_block;
endfunction

task automatic test_pacing_floor();
  rules_sample_t samples[$];
  int paced = 0;
  int below = 0;
  int torn = 0;
  int predicted = 0;
  int mispredicted = 0;
  longint lowest = 0;
  longint worst_error = 0;

  rules_pace_start("pacing_floor");
  rules_log_scanned = aqf_tb_pkg::flash.log.size();

  for (int n = 0; n < RulesPaceSamples; n++) begin
    rules_sample_t s;
    longint floor_value;
    wait_cycles(RulesPacePeriod);
    reg_read(RulesRegVictimValid, s.valid_before);
    reg_read(RulesRegVictimUnits, s.units);
    reg_read(aqf_tb_pkg::RegFreeCount, s.free_count);
    reg_read(RulesRegGcStatus, s.gc_status);
    s.cycle = cycle;
    reg_read(aqf_tb_pkg::RegHostUnitsLo, s.host_units);
    reg_read(RulesRegGcUnits, s.gc_units);
    rules_read_credit(s.balance);
    reg_read(RulesRegVictimValid, s.valid_after);
    rules_gc_reads(s.gc_block, s.one_block);
    s.erase_pending = rules_erase_pending(s.gc_block);
    samples.push_back(s);

    floor_value = -longint'(s.valid_before > s.valid_after ? s.valid_before : s.valid_after);
    if (rules_below_start(s)) paced++;
    if (s.balance < lowest) lowest = s.balance;
    if (s.balance < -longint'(64'h8000_0000) || s.balance > longint'(64'h7FFF_FFFF)) torn++;
    if (s.balance < floor_value) begin
      below++;
      if (below <= 10)
        error($sformatf("GC_CREDIT %0d below -V = %0d at cycle %0d (FREE_COUNT %0d, U %0d, GC_STATUS %0d, last GC read of superblock %0d)",
                        s.balance, floor_value, s.cycle, s.free_count, s.units, s.gc_status,
                        s.gc_block));
    end

    // Between two samples of one victim under pacing the balance moves by
    // the GC units times the gain less the host units times V. The slack
    // allows one host and one GC unit a cycle over the cycles between the
    // first counter read and the credit read, plus the counters' delay.
    if (samples.size() >= 2 && rules_one_victim(samples[samples.size()-2], s)) begin
      rules_sample_t a = samples[samples.size()-2];
      longint gain = rules_gain(s.valid_before, s.units);
      longint expected = longint'(s.gc_units - a.gc_units) * gain -
                         longint'(s.host_units - a.host_units) * longint'(s.valid_before);
      longint seen = s.balance - a.balance;
      longint slack = 2 * 12 * (longint'(s.valid_before) + gain);
      longint difference = seen > expected ? seen - expected : expected - seen;
      predicted++;
      if (difference > worst_error) worst_error = difference;
      if (difference > slack) begin
        mispredicted++;
        if (mispredicted <= 10)
          error($sformatf("GC_CREDIT moved by %0d between cycles %0d and %0d, %0d GC and %0d host units at V %0d U %0d give %0d (slack %0d)",
                          seen, a.cycle, s.cycle, s.gc_units - a.gc_units,
                          s.host_units - a.host_units, s.valid_before, s.units, expected, slack));
      end
    end
  end

  $display("pacing_floor: %0d samples, %0d under pacing, %0d below -V, %0d not a 32-bit balance, lowest %0d",
           samples.size(), paced, below, torn, lowest);
  $display("pacing_floor: %0d intervals predicted from HOST_UNITS and STREAM_UNITS[2], %0d off by more than the slack, largest difference %0d",
           predicted, mispredicted, worst_error);
  if (paced < RulesPaceMinPaced)
    error($sformatf("case not reached: %0d samples under pacing, %0d wanted", paced,
                    RulesPaceMinPaced));
  if (predicted == 0) error("case not reached: no interval of one victim to predict");
  rules_pace_end();
endtask

// Many LO-then-HI reads while the balance crosses zero. Each pair must be
// a balance the pacing rule allows, from -V up to 64 times the gain. A pair
// outside the 32-bit signed range is no balance of this geometry at all,
// and is counted apart from a balance merely outside the bounds.
task automatic test_credit_whole_read();
  int pairs = 0;
  int torn = 0;
  int outside = 0;
  int crossings = 0;
  longint previous = 0;
  longint lowest = 0;
  longint highest = 0;

  rules_pace_start("credit_whole_read");
  for (int n = 0; n < RulesPaceSamples; n++) begin
    int unsigned valid_before;
    int unsigned units_before;
    int unsigned valid_after;
    int unsigned units_after;
    longint values[RulesWholeReads];
    longint low_bound;
    longint high_bound;
    longint high_after;

    wait_cycles(RulesPacePeriod);
    reg_read(RulesRegVictimValid, valid_before);
    reg_read(RulesRegVictimUnits, units_before);
    foreach (values[i]) rules_read_credit(values[i]);
    reg_read(RulesRegVictimValid, valid_after);
    reg_read(RulesRegVictimUnits, units_after);

    low_bound = -longint'(valid_before > valid_after ? valid_before : valid_after);
    high_bound = 64 * rules_gain(valid_before, units_before);
    high_after = 64 * rules_gain(valid_after, units_after);
    if (high_after > high_bound) high_bound = high_after;
    foreach (values[i]) begin
      pairs++;
      if ((values[i] < 0) != (previous < 0)) crossings++;
      previous = values[i];
      if (values[i] < lowest) lowest = values[i];
      if (values[i] > highest) highest = values[i];
      if (values[i] < -longint'(64'h8000_0000) || values[i] > longint'(64'h7FFF_FFFF)) begin
        torn++;
        if (torn <= 10)
          error($sformatf("GC_CREDIT read as %0d (0x%016h) near cycle %0d, not a balance",
                          values[i], values[i], cycle));
      end else if (values[i] < low_bound || values[i] > high_bound) begin
        outside++;
        if (outside <= 5)
          error($sformatf("GC_CREDIT read as %0d near cycle %0d, outside %0d to %0d", values[i],
                          cycle, low_bound, high_bound));
      end
    end
  end

  $display("credit_whole_read: %0d LO-then-HI reads, %0d sign changes, lowest %0d, highest %0d",
           pairs, crossings, lowest, highest);
  $display("credit_whole_read: %0d reads not a 32-bit balance, %0d others outside the pacing bounds",
           torn, outside);
  if (crossings < 10)
    error($sformatf("case not reached: the balance changed sign %0d times", crossings));
  rules_pace_end();
endtask
