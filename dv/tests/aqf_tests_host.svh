// Host command tests, small build

task automatic test_smoke();
  int tag;
  ref_start("small");
  ref_bring_up(1'b1);

  // Writes, then reads served from the handles or from flash
  send_op(aqf_pkg::HostWrite, 0, 4);
  send_op(aqf_pkg::HostWrite, 16, 1);
  send_op(aqf_pkg::HostWrite, 100, 12);
  send_op(aqf_pkg::HostRead, 0, 4);
  send_op(aqf_pkg::HostRead, 14, 4);
  ref_drain();

  // Trim and flush, then read everything back
  send_op(aqf_pkg::HostTrim, 2, 1);
  send_op(aqf_pkg::HostFlush, 0, 32);
  send_op(aqf_pkg::HostRead, 0, 20);
  send_op(aqf_pkg::HostRead, 98, 16);
  ref_drain();

  check_invariants(4096);
  ref_finish();
endtask

// Random reads, writes, trims and flushes on a small LPN space, so ranges
// overlap, with backpressure from the plusargs
task automatic test_rw_random();
  int commands = 1500;
  int span = 256;
  void'($value$plusargs("commands=%d", commands));
  void'($value$plusargs("span=%d", span));
  ref_start("small");
  ref_bring_up(1'b1);
  rand_read_percent = 45;
  rand_write_percent = 35;
  rand_trim_percent = 17;
  random_traffic(commands, 0, span);
  ref_drain();
  send_op(aqf_pkg::HostFlush, 0, 1);
  check_invariants(span);
  $display("rw_random: %0d commands, most in flight %0d", commands, ref_model.max_in_flight);
  ref_finish();
endtask

// Directed conflicts
task automatic test_overlap();
  int slow_read, blocked_write, free_read, free_write, buffered_read;
  longint slow_done;
  int free_tags[$];
  ref_start("small");
  ref_bring_up(1'b1);
  apb.apb_write(RefRegPadTimeout, 200000);

  // Read between two writes of one range, and a read of the whole range
  send_op(aqf_pkg::HostWrite, 100, 8);
  send_op(aqf_pkg::HostRead, 104, 8);
  send_op(aqf_pkg::HostWrite, 104, 2);
  send_op(aqf_pkg::HostRead, 100, 8);
  ref_drain();

  // A chain of writes to one LPN, then reads overlapping its ends
  for (int i = 0; i < 6; i++) send_op(aqf_pkg::HostWrite, 200 + (i % 3), 1 + i);
  send_op(aqf_pkg::HostRead, 198, 10);
  send_op(aqf_pkg::HostRead, 204, 1);
  ref_drain();

  // Trim between writes, with reads after each
  send_op(aqf_pkg::HostWrite, 300, 8);
  send_op(aqf_pkg::HostTrim, 302, 3);
  send_op(aqf_pkg::HostRead, 300, 8);
  send_op(aqf_pkg::HostWrite, 303, 1);
  send_op(aqf_pkg::HostRead, 300, 8);
  ref_drain();

  // Flush as a barrier on its range
  send_op(aqf_pkg::HostWrite, 400, 4);
  send_op(aqf_pkg::HostFlush, 400, 4);
  send_op(aqf_pkg::HostRead, 399, 6);
  send_op(aqf_pkg::HostWrite, 402, 1);
  send_op(aqf_pkg::HostRead, 400, 4);
  ref_drain();

  // Overlapping reads, then a write over both
  send_op(aqf_pkg::HostRead, 100, 8);
  send_op(aqf_pkg::HostRead, 102, 8);
  send_op(aqf_pkg::HostRead, 100, 8);
  send_op(aqf_pkg::HostWrite, 101, 2);
  send_op(aqf_pkg::HostRead, 100, 4);
  ref_drain();

  // A blocked write never holds back a later command that does not
  // conflict. LPN 500 goes to flash and is read with a long tR. A write to
  // it waits for that read, and a later read and write elsewhere must
  // complete before the slow read does.
  send_op(aqf_pkg::HostWrite, 500, 1);
  send_op(aqf_pkg::HostWrite, 520, 2);
  send_op(aqf_pkg::HostFlush, 500, 1);
  ref_drain();
  aqf_tb_pkg::flash.set_timing(40000, 1500, 4000, 50, 2);
  send_cmd(aqf_pkg::HostRead, 500, 1, slow_read);
  wait_cycles(20);
  send_cmd(aqf_pkg::HostWrite, 500, 1, blocked_write);
  send_cmd(aqf_pkg::HostRead, 600, 4, free_read);
  send_cmd(aqf_pkg::HostWrite, 610, 2, free_write);
  send_cmd(aqf_pkg::HostRead, 610, 2, buffered_read);
  free_tags = '{free_read, free_write, buffered_read};
  wait_tag(slow_read);
  slow_done = ref_obs.complete_cycle_of[slow_read];
  foreach (free_tags[i]) begin
    int tag = free_tags[i];
    if (!ref_obs.complete_cycle_of.exists(tag) || ref_obs.complete_cycle_of[tag] > slow_done)
      error($sformatf("tag %0d, which conflicts with nothing, did not complete before the slow read (cycle %0d)",
                      tag, slow_done));
  end
  wait_tag(blocked_write);
  if (ref_obs.complete_cycle_of[blocked_write] < slow_done)
    error("the write behind the slow read completed first");
  aqf_tb_pkg::flash.set_timing(200, 1500, 4000, 50, 2);
  send_op(aqf_pkg::HostRead, 500, 1);
  ref_drain();

  ref_drain();
  send_op(aqf_pkg::HostFlush, 0, 1);
  check_invariants(1024);
  ref_finish();
endtask

// Reads of units whose programs have not passed are served by a copy
task automatic test_buffer_hit();
  int tags[$];
  int tag;
  longint first_pass;
  int copies = 0;
  int flash_reads = 0;
  ref_start("small");
  ref_bring_up(1'b1);
  apb.apb_write(RefRegPadTimeout, 1000000);

  // Part of one program, never issued while the pad timer runs
  send_op(aqf_pkg::HostWrite, 1000, 5);
  ref_drain();
  for (int i = 0; i < 5; i++) begin
    send_wait(aqf_pkg::HostRead, 1000 + i, 1, tag);
    if (!ref_obs.delivered_by_copy[int'({8'(tag), 5'd0})])
      error($sformatf("LPN %0d, not yet programmed, was not served by a copy", 1000 + i));
    else copies++;
  end

  // Whole programs in flight with a long tPROG
  aqf_tb_pkg::flash.set_timing(200, 60000, 4000, 50, 2);
  for (int i = 0; i < 2 * aqf_pkg::Dies * aqf_pkg::UnitsPerProgram / 8; i++)
    send_op(aqf_pkg::HostWrite, 2000 + 8 * i, 8);
  ref_drain();
  if (count_programs_open(cycle) == 0) error("no program in flight after the writes");
  for (int i = 0; i < 2 * aqf_pkg::Dies * aqf_pkg::UnitsPerProgram / 8; i++) begin
    send_cmd(aqf_pkg::HostRead, 2000 + 8 * i, 8, tag);
    tags.push_back(tag);
  end
  ref_drain();
  first_pass = -1;
  foreach (aqf_tb_pkg::flash.log[i])
    if (aqf_tb_pkg::flash.log[i].op == aqf_pkg::FlashProgram &&
        aqf_tb_pkg::flash.log[i].complete_cycle > 0 &&
        (first_pass < 0 || aqf_tb_pkg::flash.log[i].complete_cycle < first_pass))
      first_pass = aqf_tb_pkg::flash.log[i].complete_cycle;
  foreach (tags[t])
    for (int unit = 0; unit < 8; unit++) begin
      int key = int'({8'(tags[t]), 5'(unit)});
      if (first_pass >= 0 && ref_obs.delivery_cycle[key] >= first_pass) continue;
      if (ref_obs.delivered_by_copy[key]) copies++;
      else error($sformatf("tag %0d unit %0d, program in flight, not served by a copy", tags[t],
                           unit));
    end
  $display("buffer_hit: %0d units served by copy before the first program passed (cycle %0d)",
           copies, first_pass);

  // After a flush the same data comes from flash
  aqf_tb_pkg::flash.set_timing(200, 1500, 4000, 50, 2);
  send_op(aqf_pkg::HostFlush, 0, 1);
  ref_drain();
  for (int i = 0; i < 5; i++) begin
    send_wait(aqf_pkg::HostRead, 1000 + i, 1, tag);
    if (ref_obs.delivered_from_flash[int'({8'(tag), 5'd0})]) flash_reads++;
    else error($sformatf("LPN %0d, flushed, was not read from flash", 1000 + i));
  end
  check_invariants(4096);
  ref_finish();
endtask

// A short write and then idle: the program is padded, passes and releases
// the handles
task automatic test_pad_timeout();
  int tag;
  int timeout = 2000;
  longint accepted;
  longint unsigned tokens[$];
  longint unsigned released_tokens[longint unsigned];
  aqf_pkg::pua_t pua;
  int pads = 0;
  int ours = 0;
  longint program_issue = -1;
  ref_start("small");
  ref_bring_up(1'b1);
  apb.apb_write(RefRegPadTimeout, timeout);
  wait_cycles(10);

  send_cmd(aqf_pkg::HostWrite, 50, 3, tag);
  foreach (host.last_tokens[i]) tokens.push_back(longint'(host.last_tokens[i]));
  wait_tag(tag);
  accepted = ref_obs.accept_cycle_of[tag];
  wait_cycles(4 * timeout + 8000);

  // The program went out after the timeout and passed
  foreach (aqf_tb_pkg::flash.log[i])
    if (aqf_tb_pkg::flash.log[i].op == aqf_pkg::FlashProgram && program_issue < 0)
      program_issue = aqf_tb_pkg::flash.log[i].issue_cycle;
  if (program_issue < 0) error("no program issued after the pad timeout");
  else if (program_issue < accepted + timeout || program_issue > accepted + timeout + 1000)
    error($sformatf("program issued at cycle %0d, write accepted at %0d, PAD_TIMEOUT %0d",
                    program_issue, accepted, timeout));
  if (!find_token(tokens[0], pua)) error("first unit of the write is not on NAND");
  else begin
    if (program_pass_cycle(pua) < 0) error("program of the padded word line did not pass");

    // Every other unit of the word line on that die is a pad
    for (int page = 0; page < 3; page++)
      for (int plane = 0; plane < aqf_pkg::Planes; plane++)
        for (int unit = 0; unit < aqf_pkg::UnitsPerPage; unit++) begin
          bit programmed;
          longint token;
          logic [31:0] lpn;
          logic [47:0] seq;
          void'(aqf_tb_pkg::flash.get_unit(int'(pua.die), plane, int'(pua.superblock),
                                           (int'(pua.page) / 3) * 3 + page, unit, programmed,
                                           token, lpn, seq));
          if (!programmed) error($sformatf("page %0d plane %0d unit %0d not programmed", page,
                                           plane, unit));
          else if (lpn == 32'hFFFF_FFFF && seq == 0 && token == 0) pads++;
          else if (lpn >= 50 && lpn < 53) ours++;
          else error($sformatf("unit page %0d plane %0d unit %0d holds LPN 0x%0h seq %0d", page,
                               plane, unit, lpn, seq));
        end
    if (ours != 3 || pads != aqf_pkg::UnitsPerProgram - 3)
      error($sformatf("padded word line holds %0d write units and %0d pads", ours, pads));
  end

  // The three write handles were released
  foreach (ref_obs.released[h]) released_tokens[longint'(buffer.token_of(h))] = 1;
  foreach (tokens[i])
    if (!released_tokens.exists(tokens[i]))
      error($sformatf("handle of write unit %0d was not released", i));
  $display("pad_timeout: program issued %0d cycles after the write, %0d pads",
           program_issue - accepted, pads);
  check_invariants(1024);
  ref_finish();
endtask

// A flush completes only after every program issued before it has passed,
// and the writes completed before it are on NAND
task automatic test_flush();
  int flush_tag;
  longint flush_accept, flush_done;
  longint unsigned tokens[$];
  int tag;
  int checked = 0;
  ref_start("small");
  ref_bring_up(1'b1);
  apb.apb_write(RefRegPadTimeout, 1000000);

  for (int round = 0; round < 4; round++) begin
    tokens.delete();
    aqf_tb_pkg::flash.set_timing(200, 1500 + 3000 * round, 4000, 50, 2);
    for (int i = 0; i < 6 + 5 * round; i++) begin
      int length = $urandom_range(1, 12);
      send_cmd(aqf_pkg::HostWrite, 32 * $urandom_range(0, 60), length, tag);
      foreach (host.last_tokens[u]) tokens.push_back(longint'(host.last_tokens[u]));
    end
    host.wait_done();

    // An overlapping write and read in flight with the flush
    send_op(aqf_pkg::HostWrite, 0, 3);
    send_cmd(aqf_pkg::HostFlush, 0, 32, flush_tag);
    send_op(aqf_pkg::HostRead, 0, 4);
    wait_tag(flush_tag);
    flush_accept = ref_obs.accept_cycle_of[flush_tag];
    flush_done = ref_obs.complete_cycle_of[flush_tag];

    foreach (aqf_tb_pkg::flash.log[i])
      if (aqf_tb_pkg::flash.log[i].op == aqf_pkg::FlashProgram &&
          aqf_tb_pkg::flash.log[i].page != aqf_pkg::SummaryPage &&
          aqf_tb_pkg::flash.log[i].issue_cycle < flush_accept &&
          (aqf_tb_pkg::flash.log[i].complete_cycle == 0 ||
           aqf_tb_pkg::flash.log[i].complete_cycle > flush_done))
        error($sformatf("program issued at cycle %0d, before the flush, passed at %0d, after the flush completed at %0d",
                        aqf_tb_pkg::flash.log[i].issue_cycle,
                        aqf_tb_pkg::flash.log[i].complete_cycle, flush_done));
    foreach (tokens[i]) begin
      aqf_pkg::pua_t pua;
      longint passed;
      if (!find_token(tokens[i], pua)) begin
        error($sformatf("round %0d: unit with token 0x%0h not on NAND at flush completion",
                        round, tokens[i]));
        continue;
      end
      passed = program_pass_cycle(pua);
      if (passed < 0 || passed > flush_done)
        error($sformatf("round %0d: unit at %s passed at cycle %0d, flush completed at %0d",
                        round, aqf_ref_pkg::aqf_invariants::pua_text(pua), passed, flush_done));
      checked++;
    end
    ref_drain();
  end
  $display("flush: %0d units checked durable at their flush", checked);
  aqf_tb_pkg::flash.set_timing(200, 1500, 4000, 50, 2);
  check_invariants(4096);
  ref_finish();
endtask

// Trims of mapped, unmapped and partly mapped ranges, and trims racing writes
task automatic test_trim();
  ref_start("small");
  ref_bring_up(1'b1);
  send_op(aqf_pkg::HostWrite, 0, 32);
  send_op(aqf_pkg::HostWrite, 64, 16);
  send_op(aqf_pkg::HostTrim, 8, 8);
  send_op(aqf_pkg::HostTrim, 40, 8);
  send_op(aqf_pkg::HostTrim, 60, 8);
  send_op(aqf_pkg::HostRead, 0, 32);
  send_op(aqf_pkg::HostRead, 56, 16);
  ref_drain();
  send_op(aqf_pkg::HostFlush, 0, 1);
  ref_drain();

  // Trims of flushed data drop the valid counts
  send_op(aqf_pkg::HostTrim, 0, 32);
  send_op(aqf_pkg::HostRead, 0, 4);
  send_op(aqf_pkg::HostWrite, 2, 1);
  send_op(aqf_pkg::HostRead, 0, 4);
  for (int i = 0; i < 200; i++) begin
    int pick = $urandom_range(0, 2);
    longint lpn = $urandom_range(100, 160);
    if (pick == 0) send_op(aqf_pkg::HostTrim, lpn, $urandom_range(1, 16));
    else if (pick == 1) send_op(aqf_pkg::HostWrite, lpn, $urandom_range(1, 8));
    else send_op(aqf_pkg::HostRead, lpn, $urandom_range(1, 16));
  end
  send_op(aqf_pkg::HostTrim, 64, 32);
  ref_drain();
  send_op(aqf_pkg::HostFlush, 0, 1);
  check_invariants(1024);
  ref_finish();
endtask

// Reads of never-written and trimmed LPNs report the lowest unmapped LPN
task automatic test_unmapped();
  longint last = longint'(aqf_pkg::LogicalUnits) - 1;
  ref_start("small");
  ref_bring_up(1'b1);
  send_op(aqf_pkg::HostRead, 0, 1);
  send_op(aqf_pkg::HostRead, 0, 32);
  send_op(aqf_pkg::HostRead, last, 1);
  send_op(aqf_pkg::HostRead, last - 31, 32);
  send_op(aqf_pkg::HostWrite, 10, 4);
  send_op(aqf_pkg::HostWrite, 20, 2);
  send_op(aqf_pkg::HostWrite, last - 1, 2);
  send_op(aqf_pkg::HostRead, 10, 4);
  send_op(aqf_pkg::HostRead, 8, 16);
  send_op(aqf_pkg::HostRead, 12, 10);
  send_op(aqf_pkg::HostRead, last - 3, 4);
  send_op(aqf_pkg::HostTrim, 11, 1);
  send_op(aqf_pkg::HostRead, 10, 4);
  ref_drain();
  send_op(aqf_pkg::HostFlush, 0, 1);
  send_op(aqf_pkg::HostRead, 9, 16);
  send_op(aqf_pkg::HostRead, last - 3, 4);
  check_invariants();
  ref_finish();
endtask

// Aborted commands complete aborted and take no handles and no sequence
// numbers
task automatic test_aborted();
  longint last = longint'(aqf_pkg::LogicalUnits) - 1;
  ref_start("small");
  ref_bring_up(1'b1);
  send_op(aqf_pkg::HostWrite, 10, 2);
  send_op(aqf_pkg::HostWrite, 20, 0);
  send_op(aqf_pkg::HostWrite, last, 2);
  send_op(aqf_pkg::HostWrite, 12, 2);
  send_op(aqf_pkg::HostWrite, 30, 33);
  send_op(aqf_pkg::HostRead, 10, 63);
  send_op(aqf_pkg::HostRead, 32'hFFFF_FFFF, 1);
  send_op(aqf_pkg::HostRead, last - 30, 32);
  send_op(aqf_pkg::HostTrim, 10, 0);
  send_op(aqf_pkg::HostTrim, last - 1, 3);
  send_op(aqf_pkg::HostFlush, 0, 0);
  send_op(aqf_pkg::HostFlush, last, 2);
  send_op(aqf_pkg::HostWrite, 14, 2);
  send_op(aqf_pkg::HostWrite, last - 31, 32);
  send_op(aqf_pkg::HostRead, 10, 6);
  ref_drain();
  send_op(aqf_pkg::HostFlush, 0, 1);
  ref_drain();

  // Spare sequence numbers from flash show that no number was skipped
  send_op(aqf_pkg::HostRead, 10, 6);
  send_op(aqf_pkg::HostRead, last - 31, 32);
  check_invariants();
  ref_finish();
endtask

// Uncorrectable units on flash and lost map entries complete uncorrectable
// at the lowest such LPN
task automatic test_uncorrectable();
  int tag;
  longint unsigned tokens[$];
  aqf_pkg::pua_t pua;
  logic [31:0] value;
  ref_start("small");
  ref_bring_up(1'b1);
  send_cmd(aqf_pkg::HostWrite, 40, 8, tag);
  foreach (host.last_tokens[i]) tokens.push_back(longint'(host.last_tokens[i]));
  ref_drain();
  send_op(aqf_pkg::HostFlush, 0, 1);
  ref_drain();

  // NAND copy of LPN 43 unreadable
  if (!find_token(tokens[3], pua)) error("LPN 43 not on NAND after the flush");
  else begin
    aqf_tb_pkg::flash.inject_uncorrectable(int'(pua.die), int'(pua.plane), int'(pua.superblock),
                                           int'(pua.page), int'(pua.unit));
    ref_model.set_unreadable(43);
  end
  send_op(aqf_pkg::HostRead, 40, 8);
  send_op(aqf_pkg::HostRead, 36, 8);
  ref_drain();

  // LPN 41 set lost through MAP_CTRL
  apb.apb_write(12'h0D4, 41);
  apb.apb_write(12'h0D8, aqf_pkg::MapLost);
  apb.apb_write(12'h0D0, 32'h8000_0001);
  do apb_read_value(12'h0D0, value); while (value[31]);
  ref_model.set_lost(41);
  send_op(aqf_pkg::HostRead, 40, 8);
  send_op(aqf_pkg::HostRead, 42, 2);
  ref_drain();

  // A rewrite makes both readable again
  send_op(aqf_pkg::HostWrite, 41, 3);
  send_op(aqf_pkg::HostRead, 40, 8);
  ref_finish();
endtask
