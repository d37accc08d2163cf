// AXI error tests: the retry limit, a retried write-back under updates, and
// the fatal error

localparam logic [11:0] AxiRegRetryLimit = 12'h14C;
localparam logic [11:0] AxiRegGcStatus = 12'h0A0;
localparam logic [11:0] AxiRegCreditLo = 12'h0AC;
localparam logic [11:0] AxiRegCreditHi = 12'h0B4;
localparam int AxiRetryLimitReset = 8;
localparam int AxiKindFatal = 8;
localparam int AxiIrqFatal = 4;
localparam int AxiStatusHostOpen = 3;
localparam int AxiStatusFatal = 4;
localparam int AxiLineBytes = 32;
localparam int AxiSpan = 8192;

// Byte address of the map line of an LPN, with MAP_BASE 0
function automatic longint axi_line_addr(longint lpn);
  return (lpn * 4) / AxiLineBytes * AxiLineBytes;
endfunction

// Entry of an LPN in a 256-bit line image
function automatic logic [31:0] axi_entry_of(logic [255:0] data, longint lpn);
  return data[32*(lpn%aqf_pkg::MapLineEntries)+:32];
endfunction

// One single-unit read on each of lines lines, from base on, so the map
// cache (64 lines at the small build) turns over
task automatic axi_sweep(longint base, int lines);
  for (int i = 0; i < lines; i++) send_op(aqf_pkg::HostRead, base + i * aqf_pkg::MapLineEntries, 1);
  host.wait_done();
endtask

// Runs of error responses of one kind, each ended by OKAY, by line. Returns
// the longest run that ended in OKAY and the longest run seen at all.
function automatic void axi_runs(bit write, longint from_cycle, output int longest_ok,
                                 output int longest);
  int run[longint];
  longest_ok = 0;
  longest = 0;
  if (write) begin
    foreach (dram.write_log[i]) begin
      longint line = dram.write_log[i].addr / AxiLineBytes;
      if (dram.write_log[i].done < from_cycle) continue;
      if (!run.exists(line)) run[line] = 0;
      if (dram.write_log[i].resp != 2'b00) begin
        run[line]++;
        if (run[line] > longest) longest = run[line];
      end else begin
        if (run[line] > longest_ok) longest_ok = run[line];
        run[line] = 0;
      end
    end
  end else begin
    foreach (dram.read_log[i]) begin
      longint line = dram.read_log[i].addr / AxiLineBytes;
      if (dram.read_log[i].done < from_cycle) continue;
      if (!run.exists(line)) run[line] = 0;
      if (dram.read_log[i].resp != 2'b00) begin
        run[line]++;
        if (run[line] > longest) longest = run[line];
      end else begin
        if (run[line] > longest_ok) longest_ok = run[line];
        run[line] = 0;
      end
    end
  end
endfunction

task automatic axi_expect_status_bits(bit fatal, string what);
  logic [31:0] status;
  logic [31:0] irq;
  apb_read_value(aqf_tb_pkg::RegStatus, status);
  apb_read_value(aqf_tb_pkg::RegIrqStatus, irq);
  if (status[AxiStatusFatal] != fatal)
    error($sformatf("%s: STATUS.FATAL reads %0d", what, status[AxiStatusFatal]));
  if (irq[AxiIrqFatal] != fatal)
    error($sformatf("%s: IRQ_STATUS fatal bit reads %0d", what, irq[AxiIrqFatal]));
endtask

task automatic axi_set_limit(int limit);
  logic [31:0] value;
  apb.apb_write(AxiRegRetryLimit, 32'(limit));
  if (apb.last_slverr) error("AXI_RETRY_LIMIT write refused");
  apb_read_value(AxiRegRetryLimit, value);
  if (value != 32'(limit)) error($sformatf("AXI_RETRY_LIMIT reads %0d after a write of %0d", value,
                                           limit));
endtask

// Directed error runs: a read of a line not in the cache fails count times,
// then a write-back of another line fails count times, pushed out by a
// quiesce. Each must end in OKAY with normal completions.
task automatic axi_directed_runs(int count, longint read_lpn, longint write_lpn,
                                 logic [1:0] read_code, logic [1:0] write_code);
  int reads_before = dram.read_log.size();
  int writes_before = dram.write_log.size();
  int errors_seen;
  bit ok_seen;

  dram.error_resp = read_code;
  dram.fail_line(1'b0, axi_line_addr(read_lpn), count);
  send_op(aqf_pkg::HostRead, read_lpn, 1);
  host.wait_done();
  errors_seen = 0;
  ok_seen = 1'b0;
  for (int i = reads_before; i < dram.read_log.size(); i++)
    if (dram.read_log[i].addr == axi_line_addr(read_lpn)) begin
      if (dram.read_log[i].resp != 2'b00) errors_seen++;
      else ok_seen = 1'b1;
    end
  $display("axi: read of line 0x%0h answered %0d error responses, then %0s",
           axi_line_addr(read_lpn), errors_seen, ok_seen ? "OKAY" : "nothing");
  if (errors_seen != count || !ok_seen)
    error($sformatf("read of LPN 0x%0h: %0d error responses and %0s OKAY, %0d errors injected",
                    read_lpn, errors_seen, ok_seen ? "an" : "no", count));
  edge_read_log();

  dram.error_resp = write_code;
  send_op(aqf_pkg::HostWrite, write_lpn, 1);
  host.wait_done();
  dram.fail_line(1'b1, axi_line_addr(write_lpn), count);
  quiesce();
  errors_seen = 0;
  ok_seen = 1'b0;
  for (int i = writes_before; i < dram.write_log.size(); i++)
    if (dram.write_log[i].addr == axi_line_addr(write_lpn)) begin
      if (dram.write_log[i].resp != 2'b00) errors_seen++;
      else ok_seen = 1'b1;
    end
  $display("axi: write-back of line 0x%0h answered %0d error responses, then %0s",
           axi_line_addr(write_lpn), errors_seen, ok_seen ? "OKAY" : "nothing");
  if (errors_seen != count || !ok_seen)
    error($sformatf("write-back of LPN 0x%0h: %0d error responses and %0s OKAY, %0d errors injected",
                    write_lpn, errors_seen, ok_seen ? "an" : "no", count));
  edge_read_log();
  dram.error_resp = 2'b00;
endtask

// Random transient errors of at most four responses a request, the log read
// after every ten commands so that it never overflows
task automatic axi_random_runs(int limit, int commands, int budget);
  dram.error_resp = 2'b00;
  dram.read_error_percent = 2;
  dram.write_error_percent = 4;
  dram.error_budget = budget;
  dram.error_repeat_max = (limit < 4) ? limit : 4;
  dram.error_run_cap = limit;
  for (int sent = 0; sent < commands; sent += 10) begin
    random_traffic(10, 0, AxiSpan);
    host.wait_done();
    edge_read_log();
  end
  dram.error_budget = 0;
endtask

// Transient errors up to the limit, at the reset value 8 and at 3. Every
// command completes as it would without them, and only the log shows them.
task automatic test_edge_axi_transient();
  logic [31:0] value;
  int longest_ok;
  int longest;
  longint phase_start;
  int slverr = 0;
  int decerr = 0;

  ref_start("small");
  ref_bring_up(1'b0);
  edge_records.delete();
  dram.keep_log = 1'b1;
  rand_read_percent = 40;
  rand_write_percent = 45;
  rand_trim_percent = 10;
  apb.apb_write(aqf_tb_pkg::RegIrqMask, 32'h1F);
  apb_read_value(AxiRegRetryLimit, value);
  if (value != AxiRetryLimitReset)
    error($sformatf("AXI_RETRY_LIMIT reads %0d after reset, expected %0d", value,
                    AxiRetryLimitReset));
  fill_range(2048, 8);
  host.wait_done();

  // Limit 8: runs of exactly 8, the same line twice, then random runs
  phase_start = cycle;
  axi_directed_runs(AxiRetryLimitReset, 3000, 3200, EdgeSlverr, EdgeDecerr);
  axi_sweep(10240, 256);
  axi_directed_runs(AxiRetryLimitReset, 3001, 3201, EdgeDecerr, EdgeSlverr);
  axi_random_runs(AxiRetryLimitReset, 600, 30);
  axi_runs(1'b0, phase_start, longest_ok, longest);
  $display("axi: limit 8, reads: longest run ended by OKAY %0d, longest run %0d", longest_ok,
           longest);
  if (longest_ok != AxiRetryLimitReset || longest > AxiRetryLimitReset)
    error($sformatf("limit 8: read runs up to %0d ended by OKAY, longest %0d", longest_ok,
                    longest));
  axi_runs(1'b1, phase_start, longest_ok, longest);
  $display("axi: limit 8, writes: longest run ended by OKAY %0d, longest run %0d", longest_ok,
           longest);
  if (longest_ok != AxiRetryLimitReset || longest > AxiRetryLimitReset)
    error($sformatf("limit 8: write runs up to %0d ended by OKAY, longest %0d", longest_ok,
                    longest));

  // Limit 3
  axi_set_limit(3);
  axi_sweep(10240, 256);
  phase_start = cycle;
  axi_directed_runs(3, 5000, 5200, EdgeDecerr, EdgeSlverr);
  axi_random_runs(3, 400, 30);
  axi_runs(1'b0, phase_start, longest_ok, longest);
  if (longest_ok != 3 || longest > 3)
    error($sformatf("limit 3: read runs up to %0d ended by OKAY, longest %0d", longest_ok,
                    longest));
  axi_runs(1'b1, phase_start, longest_ok, longest);
  if (longest_ok != 3 || longest > 3)
    error($sformatf("limit 3: write runs up to %0d ended by OKAY, longest %0d", longest_ok,
                    longest));

  send_op(aqf_pkg::HostFlush, 0, 1);
  check_invariants(AxiSpan);
  wait_cycles(200);
  edge_read_log();
  edge_match_log("edge_axi_transient");
  axi_expect_status_bits(1'b0, "edge_axi_transient");
  foreach (dram.injected[i])
    if (dram.injected[i].resp == EdgeSlverr) slverr++;
    else decerr++;
  $display("edge_axi_transient: %0d SLVERR and %0d DECERR responses", slverr, decerr);
  if (slverr == 0 || decerr == 0) error("the run did not inject both error codes");
  ref_finish();
endtask

// A write-back answered with errors while its line is updated and evicted
// again, then a miss on the line. The retry must carry the newest data or be
// followed by it, and no older line may land after a newer one. Returns the
// entry of lpn read through MAP_DATA at the end of the round.
task automatic axi_rewrite_round(longint lpn, longint other, logic [1:0] code, int fails,
                                 output logic [31:0] window_entry, output logic [31:0] first_entry);
  longint addr = axi_line_addr(lpn);
  int sent_before = dram.write_sent.size();
  int first = -1;
  int answer = -1;
  int retry = -1;
  int last_okay = -1;
  int answered_errors = 0;
  longint update_done = -1;
  longint wait_start;
  bit miss_after = 1'b0;

  // The line dirty, its write-back held and set to fail
  send_op(aqf_pkg::HostWrite, lpn, 2);
  host.wait_done();
  dram.error_resp = code;
  dram.hold_writes(addr, 1'b1);
  dram.fail_line(1'b1, addr, fails);
  for (int round = 0; round < 4 && first < 0; round++) begin
    axi_sweep(2048 + round * 2048, 256);
    for (int i = sent_before; i < dram.write_sent.size(); i++)
      if (dram.write_sent[i].addr == addr && first < 0) first = i;
  end
  first_entry = '0;
  window_entry = '0;
  if (first < 0) begin
    error($sformatf("the dirty line 0x%0h was never written back", addr));
    dram.hold_writes(addr, 1'b0);
    return;
  end
  first_entry = axi_entry_of(dram.write_sent[first].data, lpn);

  // Updates of the line while that write is unanswered, then evictions
  send_op(aqf_pkg::HostWrite, lpn, 1);
  send_op(aqf_pkg::HostWrite, other, 1);
  wait_start = cycle;
  while (host.outstanding() != 0 && cycle - wait_start < 30000) @(posedge clk);
  if (host.outstanding() == 0) update_done = cycle;
  else error("updates of a line whose write-back is unanswered did not complete in 30,000 cycles");
  axi_sweep(6144, 256);
  wait_cycles(2000);

  // The answers, then the OKAY
  dram.hold_writes(addr, 1'b0);
  wait_start = cycle;
  while (cycle - wait_start < 50000) begin
    last_okay = -1;
    answered_errors = 0;
    foreach (dram.write_log[i])
      if (dram.write_log[i].addr == addr) begin
        if (answer < 0 && dram.write_log[i].start == dram.write_sent[first].start) answer = i;
        if (answer >= 0 && dram.write_log[i].resp != 2'b00 && last_okay < 0) answered_errors++;
        if (answer >= 0 && dram.write_log[i].resp == 2'b00 && last_okay < 0) last_okay = i;
      end
    if (last_okay >= 0) break;
    wait_cycles(100);
  end
  if (answer < 0 || dram.write_log[answer].resp != code)
    error($sformatf("line 0x%0h: the first write-back was not answered with code %0d", addr, code));
  if (last_okay < 0) error($sformatf("line 0x%0h: the failed write-back was never answered OKAY",
                                     addr));
  if (answered_errors != fails)
    error($sformatf("line 0x%0h: %0d error answers before the OKAY, %0d injected", addr,
                    answered_errors, fails));
  if (answer >= 0 && update_done >= 0 && update_done > dram.write_log[answer].done)
    error($sformatf("case not reached: the updates completed at cycle %0d, after the answer at %0d",
                    update_done, dram.write_log[answer].done));
  for (int i = first + 1; i < dram.write_sent.size() && retry < 0; i++)
    if (dram.write_sent[i].addr == addr) retry = i;
  $display("edge_axi_error_rewrite: line 0x%0h sent at cycle %0d with LPN 0x%0h entry 0x%08h, updated by %0d, first answer at %0d",
           addr, dram.write_sent[first].start, lpn, first_entry, update_done,
           answer >= 0 ? dram.write_log[answer].done : -1);
  if (retry >= 0)
    $display("edge_axi_error_rewrite: retry sent at cycle %0d with LPN 0x%0h entry 0x%08h and LPN 0x%0h entry 0x%08h",
             dram.write_sent[retry].start, lpn, axi_entry_of(dram.write_sent[retry].data, lpn),
             other, axi_entry_of(dram.write_sent[retry].data, other));

  // A miss on the line after its OKAY
  axi_sweep(2048, 256);
  for (longint l = lpn - lpn % 8; l < lpn - lpn % 8 + 8; l++) send_op(aqf_pkg::HostRead, l, 1);
  host.wait_done();
  if (last_okay >= 0)
    foreach (dram.read_log[i])
      if (dram.read_log[i].addr == addr && dram.read_log[i].start > dram.write_log[last_okay].done)
        miss_after = 1'b1;
  if (!miss_after)
    error($sformatf("case not reached: no read of line 0x%0h after its write was answered OKAY",
                    addr));
  err_map_read(lpn, window_entry);
  dram.error_resp = 2'b00;
endtask

// No write of the line lands an older entry of lpn after the newest one
function automatic void axi_check_landing_order(longint lpn, logic [31:0] newest_entry);
  longint addr = axi_line_addr(lpn);
  bit newest_landed = 1'b0;
  foreach (dram.write_log[i])
    if (dram.write_log[i].addr == addr && dram.write_log[i].resp == 2'b00) begin
      logic [31:0] landed = axi_entry_of(dram.write_log[i].data, lpn);
      if (landed == newest_entry) newest_landed = 1'b1;
      else if (newest_landed)
        error($sformatf("write of line 0x%0h landed entry 0x%08h at cycle %0d after the newest 0x%08h",
                        addr, landed, dram.write_log[i].done, newest_entry));
    end
endfunction

// Four rounds on four lines: one SLVERR, one DECERR, and two answers in a
// row of each code
task automatic test_edge_axi_error_rewrite();
  longint lpns[4] = '{1000, 1200, 1400, 1600};
  logic [1:0] codes[4] = '{EdgeSlverr, EdgeDecerr, EdgeSlverr, EdgeDecerr};
  int fails[4] = '{1, 1, 2, 2};
  logic [31:0] window[4];
  logic [31:0] first[4];

  ref_start("small");
  ref_bring_up(1'b0);
  edge_records.delete();
  dram.keep_log = 1'b1;
  foreach (lpns[r]) axi_rewrite_round(lpns[r], lpns[r] + 5, codes[r], fails[r], window[r], first[r]);

  // DRAM after the quiesce holds the newest entries
  send_op(aqf_pkg::HostFlush, 0, 1);
  check_invariants(AxiSpan);
  foreach (lpns[r]) begin
    logic [31:0] newest = dram.read_word(4 * lpns[r]);
    if (window[r] != newest)
      error($sformatf("MAP_DATA gave entry 0x%08h for LPN 0x%0h, DRAM holds 0x%08h after the quiesce",
                      window[r], lpns[r], newest));
    if (newest == first[r])
      error($sformatf("DRAM holds the entry of the first write-back for LPN 0x%0h", lpns[r]));
    axi_check_landing_order(lpns[r], newest);
  end
  edge_read_log();
  edge_match_log("edge_axi_error_rewrite");
  axi_expect_status_bits(1'b0, "edge_axi_error_rewrite");
  ref_finish();
endtask

// Persistent DECERR on the reads of one line while GC collects with pacing
// in force. The commands that need the line end with internal error, the
// block stops its host port and GC, and every other command completes.
localparam longint AxiFatalLpn = 10000;
localparam int AxiFatalSpan = 2400;

bit axi_side_stop;
int axi_side_sent;

task automatic axi_side_traffic();
  axi_side_stop = 1'b0;
  axi_side_sent = 0;
  fork
    while (!axi_side_stop) begin
      int length = $urandom_range(1, 8);
      longint lpn = $urandom_range(0, AxiFatalSpan - length);
      if ($urandom_range(0, 99) < 30) send_op(aqf_pkg::HostRead, lpn, length);
      else send_op(aqf_pkg::HostWrite, lpn, length);
      axi_side_sent++;
      wait_cycles($urandom_range(0, 20));
    end
  join_none
endtask

task automatic axi_read_credit(output longint balance);
  logic [31:0] low;
  logic [31:0] high;
  // LO captures the high half that HI then returns
  apb_read_value(AxiRegCreditLo, low);
  apb_read_value(AxiRegCreditHi, high);
  balance = longint'({high, low});
endtask

task automatic test_edge_axi_fatal();
  longint addr = axi_line_addr(AxiFatalLpn);
  longint start;
  longint fatal_seen = -1;
  longint fatal_response = -1;
  longint last_collecting = -1;
  longint balance;
  longint unsigned failed_tokens[$];
  logic [31:0] status;
  logic [31:0] gc_status;
  int writes_at_fatal = 0;
  int negative_samples = 0;
  int line_reads = 0;
  int line_errors = 0;
  int kind6 = 0;
  int kind8 = 0;
  int gc_reads_after = 0;
  bit collecting[int];
  bit ready_watch_on = 1'b0;
  int ready_high = 0;

  ref_start("small");
  ref_bring_up(1'b0);
  edge_records.delete();
  dram.keep_log = 1'b1;
  apb.apb_write(aqf_tb_pkg::RegIrqMask, 32'h1F);

  // GC always wanted, so closed superblocks are collected while paced
  // writes run
  fill_range(AxiFatalSpan, 8);
  host.wait_done();
  apb.apb_write(aqf_tb_pkg::RegGcStop, aqf_pkg::Superblocks - 1);
  apb.apb_write(aqf_tb_pkg::RegGcStart, aqf_pkg::Superblocks - 2);
  axi_side_traffic();
  start = cycle;
  while (negative_samples < 3 && cycle - start < 600000) begin
    wait_cycles(500);
    apb_read_value(AxiRegGcStatus, gc_status);
    axi_read_credit(balance);
    if (gc_status[0] && balance < 0) negative_samples++;
  end
  $display("edge_axi_fatal: %0d samples with GC collecting and a negative balance by cycle %0d",
           negative_samples, cycle);
  if (negative_samples == 0) error("case not reached: pacing never held host writes");

  // The line fails for good. Every command that needs it is predicted to
  // end in internal error.
  ref_model.set_failed_line(AxiFatalLpn);
  dram.error_resp = EdgeDecerr;
  dram.fail_line(1'b0, addr, -1);
  send_op(aqf_pkg::HostRead, AxiFatalLpn, 1);
  send_op(aqf_pkg::HostRead, AxiFatalLpn - 2, 4);
  send_op(aqf_pkg::HostWrite, AxiFatalLpn + 3, 2);
  foreach (host.last_tokens[i]) failed_tokens.push_back(longint'(host.last_tokens[i]));

  // Watch for the fatal error while the side traffic goes on
  start = cycle;
  while (fatal_seen < 0 && cycle - start < 300000) begin
    wait_cycles(100);
    apb_read_value(aqf_tb_pkg::RegStatus, status);
    apb_read_value(AxiRegGcStatus, gc_status);
    if (gc_status[0]) last_collecting = cycle;
    if (status[AxiStatusFatal]) fatal_seen = cycle;
  end
  axi_side_stop = 1'b1;
  if (fatal_seen < 0) begin
    error("STATUS.FATAL never set after a line failed every read");
    finish_test();
  end

  // Superblocks in victim state at the fatal error may still be read
  for (int sb = 0; sb < aqf_pkg::Superblocks; sb++) begin
    aqf_pkg::sb_state_e state;
    err_state(sb, state);
    if (state == aqf_pkg::SbVictim) collecting[sb] = 1'b1;
  end
  foreach (dram.read_log[i])
    if (dram.read_log[i].addr == addr) begin
      line_reads++;
      if (dram.read_log[i].resp != 2'b00) line_errors++;
      if (line_reads == AxiRetryLimitReset + 1 && fatal_response < 0)
        fatal_response = dram.read_log[i].done;
    end
  foreach (ref_model.in_flight[tag]) begin
    err_model_t::command_t entry = ref_model.commands[ref_model.in_flight[tag]];
    if (entry.cmd.op == aqf_pkg::HostWrite) writes_at_fatal++;
  end
  $display("edge_axi_fatal: fatal response at cycle %0d, STATUS.FATAL seen at %0d, GC last seen collecting at %0d, %0d writes in flight",
           fatal_response, fatal_seen, last_collecting, writes_at_fatal);
  if (writes_at_fatal == 0) error("case not reached: no write was in flight at the fatal error");
  if (last_collecting < 0 || (fatal_response > 0 && last_collecting < fatal_response - 2000))
    error("case not reached: GC was not collecting at the fatal error");

  // The host port stays closed from here on, whatever CTRL.ENABLE says
  fork
    forever begin
      @(negedge clk);
      if (dut.host_cmd_ready_o) ready_high++;
    end
  join_none
  apb_read_value(aqf_tb_pkg::RegStatus, status);
  if (status[AxiStatusHostOpen]) error("STATUS.HOST_OPEN reads 1 after the fatal error");
  axi_expect_status_bits(1'b1, "after the fatal error");
  apb.apb_write(aqf_tb_pkg::RegCtrl, 32'd1 << aqf_tb_pkg::CtrlEnable);
  apb_read_value(aqf_tb_pkg::RegStatus, status);
  if (status[AxiStatusHostOpen]) error("STATUS.HOST_OPEN reads 1 after CTRL.ENABLE written again");

  // Every accepted command completes
  start = cycle;
  while (host.in_flight != 0 && cycle - start < 1000000) @(posedge clk);
  if (host.in_flight != 0) begin
    error($sformatf("%0d accepted commands never completed after the fatal error",
                    host.in_flight));
    finish_test();
  end
  $display("edge_axi_fatal: every accepted command completed by cycle %0d, %0d commands left unaccepted",
           cycle, host.queued);
  foreach (host.cmd_queue[i]) ref_model.pending_tokens.delete(int'(host.cmd_queue[i].tag));
  ref_model.final_check();
  ref_forward_errors();
  if (ref_model.status_count[4] < 3)
    error($sformatf("%0d commands completed with internal error, 3 needed the failed line",
                    ref_model.status_count[4]));

  // GC takes no new victim: after the fatal error it reads only the
  // superblocks that were victims then or that it read in the 20,000 cycles
  // before, and the pacing is cleared
  axi_read_credit(balance);
  if (balance != 0) error($sformatf("credit balance %0d after the fatal error", balance));
  wait_cycles(50000);
  foreach (aqf_tb_pkg::flash.log[i]) begin
    aqf_tb_pkg::aqf_flash_op op = aqf_tb_pkg::flash.log[i];
    if (op.op != aqf_pkg::FlashRead || op.to_host) continue;
    if (op.issue_cycle <= fatal_seen && op.issue_cycle > fatal_seen - 20000)
      collecting[op.block] = 1'b1;
    else if (op.issue_cycle > fatal_seen && !collecting.exists(op.block)) begin
      gc_reads_after++;
      if (gc_reads_after <= 5)
        $display("edge_axi_fatal: read of superblock %0d page %0d die %0d issued at cycle %0d, after the fatal error",
                 op.block, op.page, op.die, op.issue_cycle);
    end
  end
  $display("edge_axi_fatal: %0d superblocks were victims at the fatal error or read by GC in the 20,000 cycles before, %0d reads of others after it",
           collecting.num(), gc_reads_after);
  if (gc_reads_after != 0)
    error($sformatf("GC took a new victim after the fatal error: %0d reads of other superblocks",
                    gc_reads_after));

  // The victim in collection is finished, as under a quiesce, because
  // nothing of it needs the failed line
  start = cycle;
  do begin
    apb_read_value(AxiRegGcStatus, gc_status);
    if (gc_status[0]) wait_cycles(1000);
  end while (gc_status[0] && cycle - start < 300000);
  if (gc_status[0])
    error("GC still collecting 350,000 cycles after the fatal error, with no read of the failed line");

  // The log: one kind 6 record per error response of the line, one kind 8
  edge_read_log();
  foreach (edge_records[r]) begin
    if (edge_records[r].lpn != 32'(AxiFatalLpn))
      error($sformatf("unexpected record kind 0x%08h lpn 0x%08h", edge_records[r].kind,
                      edge_records[r].lpn));
    else if (edge_records[r].kind == EdgeKindMapRead) kind6++;
    else if (edge_records[r].kind == AxiKindFatal) kind8++;
    else error($sformatf("unexpected record kind 0x%08h for the failed line", edge_records[r].kind));
  end
  $display("edge_axi_fatal: %0d reads of the line, %0d error responses, %0d kind 6 and %0d kind 8 records",
           line_reads, line_errors, kind6, kind8);
  // Each read request of the line ends fatal at its ninth error response,
  // and no read of it is sent after the first fatal response
  foreach (dram.read_log[i])
    if (dram.read_log[i].addr == addr && fatal_response > 0 &&
        dram.read_log[i].start > fatal_response)
      error($sformatf("read of the failed line sent at cycle %0d, after the fatal response at %0d",
                      dram.read_log[i].start, fatal_response));
  if (line_errors != line_reads || line_reads == 0 ||
      line_reads % (AxiRetryLimitReset + 1) != 0)
    error($sformatf("the failed line was read %0d times with %0d error responses, expected %0d a request",
                    line_reads, line_errors, AxiRetryLimitReset + 1));
  if (kind6 != line_errors || kind8 != line_reads / (AxiRetryLimitReset + 1))
    error($sformatf("%0d kind 6 and %0d kind 8 records for %0d error responses", kind6, kind8,
                    line_errors));

  // Quiesce, then the map and the valid counts agree with the model
  apb.apb_write(aqf_tb_pkg::RegCmd, 32'd1 << aqf_tb_pkg::CmdQuiesce);
  start = cycle;
  do begin
    apb_read_value(aqf_tb_pkg::RegStatus, status);
    if (!status[aqf_tb_pkg::StatusQuiesced]) wait_cycles(500);
  end while (!status[aqf_tb_pkg::StatusQuiesced] && cycle - start < 300000);
  if (!status[aqf_tb_pkg::StatusQuiesced]) error("no quiesce 300,000 cycles after the fatal error");
  else axi_fatal_invariants(failed_tokens);
  if (ready_high != 0)
    error($sformatf("host_cmd_ready_o high on %0d cycles after the fatal error", ready_high));
  axi_expect_status_bits(1'b1, "at the end");
  $display("%s", ref_model.summary());
endtask

// check_invariants without its drain and quiesce. Write handles may stay
// with the commands the closed port never took and with the writes that
// ended in internal error.
task automatic axi_fatal_invariants(longint unsigned failed_tokens[$]);
  aqf_ref_pkg::aqf_invariants invariants;
  ref_backdoor backdoor;
  int unsigned valid[];
  bit allowed[int];
  int held = 0;
  int excused = 0;
  logic [31:0] value;

  backdoor = new();
  backdoor.map = new[aqf_pkg::LogicalUnits];
  foreach (backdoor.map[lpn]) backdoor.map[lpn] = tb_map_entry(lpn);
  valid = new[aqf_pkg::Superblocks];
  foreach (valid[sb]) read_valid_count(sb, valid[sb]);
  invariants = new(ref_model);
  invariants.check_map(backdoor, aqf_pkg::LogicalUnits);
  invariants.check_valid_counts(valid);
  foreach (invariants.failures[i]) error({"invariant: ", invariants.failures[i]});
  $display("invariants: %0d LPNs walked, %0d mapped, %0d errors", aqf_pkg::LogicalUnits,
           invariants.mapped, invariants.errors);
  apb_read_value(RefRegEraseRefused, value);
  if (value != 0) error($sformatf("ERASE_REFUSED is %0d", value));

  foreach (host.handle_lists[c]) foreach (host.handle_lists[c][h]) allowed[host.handle_lists[c][h]] = 1'b1;
  for (int h = 0; h < aqf_tb_pkg::buffers.size; h++) begin
    bit failed_write = 1'b0;
    if (aqf_tb_pkg::buffers.state[h] != aqf_tb_pkg::HandleWrite) continue;
    foreach (failed_tokens[t]) if (longint'(buffer.token_of(h)) == failed_tokens[t]) failed_write = 1'b1;
    if (allowed.exists(h) || failed_write) excused++;
    else begin
      held++;
      if (held <= 20) error($sformatf("write handle %0d never released", h));
    end
  end
  $display("handles: %0d write handles held, %0d of unaccepted commands or failed writes", held,
           excused);
endtask
