// Directed checks of the reference model against hand-worked answers

module aqf_ref_selftest;
  import aqf_pkg::*;
  import aqf_ref_pkg::*;

`include "aqf_ref_greedy.sv"

  int failures = 0;
  aqf_ref_model model;
  longint cycle = 0;

  // Fake device state for the invariant checks
  class fake_backdoor extends aqf_ref_backdoor;
    map_entry_t      map[longint unsigned];
    bit              programmed[longint unsigned];
    longint unsigned token[longint unsigned];
    logic [31:0]     lpn[longint unsigned];
    logic [47:0]     seq[longint unsigned];

    virtual function map_entry_t map_entry(longint unsigned lpn);
      return map.exists(lpn) ? map[lpn] : MapUnmapped;
    endfunction

    virtual function bit nand_unit(pua_t pua, output longint unsigned token,
                                   output logic [31:0] lpn, output logic [47:0] seq);
      longint unsigned key = longint'(pua);
      if (!programmed.exists(key)) return 1'b0;
      token = this.token[key];
      lpn = this.lpn[key];
      seq = this.seq[key];
      return 1'b1;
    endfunction

    function void place(longint unsigned lpn, pua_t pua, longint unsigned token, longint seq);
      map[lpn] = pua_to_entry(pua);
      programmed[longint'(pua)] = 1'b1;
      this.token[longint'(pua)] = token;
      this.lpn[longint'(pua)] = lpn[31:0];
      this.seq[longint'(pua)] = seq[47:0];
    endfunction
  endclass

  function automatic host_cmd_t command(host_op_e op, int tag, longint lpn, int length);
    host_cmd_t cmd;
    cmd.op = op;
    cmd.tag = tag_t'(tag);
    cmd.lpn = host_lpn_t'(lpn);
    cmd.length = length_t'(length);
    return cmd;
  endfunction

  function automatic host_cpl_t completion(int tag, cpl_status_e status, longint lpn);
    host_cpl_t cpl;
    cpl.tag = tag_t'(tag);
    cpl.status = status;
    cpl.lpn = host_lpn_t'(lpn);
    return cpl;
  endfunction

  function automatic host_dest_t dest(int tag, int index);
    host_dest_t d;
    d.tag = tag_t'(tag);
    d.index = unit_index_t'(index);
    return d;
  endfunction

  function automatic void accept(host_op_e op, int tag, longint lpn, int length,
                                 longint unsigned tokens[$] = {});
    if (op == HostWrite && tokens.size() != 0) model.note_write_tokens(tag, tokens);
    model.on_accept(command(op, tag, lpn, length), cycle++);
  endfunction

  function automatic void complete(int tag, cpl_status_e status, longint lpn);
    model.on_complete(completion(tag, status, lpn), cycle++);
  endfunction

  function automatic void flash(int tag, int index, longint unsigned token, longint seq,
                                longint lpn);
    model.on_read_data(dest(tag, index), token, 1'b0, 1'b1, seq[47:0], lpn[31:0], cycle++);
  endfunction

  function automatic void copy(int tag, int index, longint unsigned token);
    model.on_read_data(dest(tag, index), token, 1'b0, 1'b0, '0, '0, cycle++);
  endfunction

  function automatic void zero(int tag, int index);
    model.on_read_data(dest(tag, index), 0, 1'b1, 1'b0, '0, '0, cycle++);
  endfunction

  function automatic void check_value(string step, logic [32:0] seen, logic [32:0] expected);
    if (seen !== expected) begin
      failures++;
      $display("SELFTEST FAIL %s: 0x%0h, expected 0x%0h", step, seen, expected);
    end else $display("selftest ok   %s", step);
  endfunction

  // Each step must raise exactly the expected number of model errors
  int last_errors = 0;
  function automatic void expect_errors(string step, int count);
    int seen = model.errors - last_errors;
    last_errors = model.errors;
    if (seen != count) begin
      failures++;
      $display("SELFTEST FAIL %s: %0d model errors, expected %0d", step, seen, count);
    end else $display("selftest ok   %s (%0d expected errors)", step, count);
  endfunction

  initial begin
    fake_backdoor backdoor;
    aqf_invariants invariants;
    int unsigned valid[];
    pua_t pua;
    longint hot_before;
    longint cold_before;
    longint hot_done_before;
    longint cold_done_before;
    longint done_before;

    model = new("ref", 1000);

    // Write 10..12 takes seq 1..3. A read of 9..13 accepted after it sees
    // the write and two unmapped ends, so it reports unmapped at LPN 9.
    accept(HostWrite, 1, 10, 3, '{64'hA, 64'hB, 64'hC});
    accept(HostRead, 2, 9, 5);
    complete(1, CplOk, 10);
    zero(2, 0);
    flash(2, 1, 64'hA, 1, 10);
    flash(2, 2, 64'hB, 2, 11);
    copy(2, 3, 64'hC);
    zero(2, 4);
    complete(2, CplUnmapped, 9);
    expect_errors("write then overlapping read", 0);

    // Wrong spare sequence number, wrong token, zeros for data
    accept(HostRead, 3, 10, 3);
    flash(3, 0, 64'hA, 2, 10);
    copy(3, 1, 64'hC);
    zero(3, 2);
    complete(3, CplOk, 10);
    expect_errors("read data mismatches", 3);

    // A read completing ahead of an older conflicting write
    accept(HostWrite, 4, 12, 2, '{64'hD, 64'hE});
    accept(HostRead, 5, 13, 1);
    copy(5, 0, 64'hE);
    complete(5, CplOk, 13);
    complete(4, CplOk, 12);
    expect_errors("completion order of conflicting commands", 1);

    // The write took seq 4 and 5
    accept(HostRead, 6, 12, 2);
    flash(6, 0, 64'hD, 4, 12);
    flash(6, 1, 64'hE, 5, 13);
    complete(6, CplOk, 12);
    expect_errors("overwrite sequence numbers", 0);

    // Trim of 11, then a read of 10..12 reports unmapped at 11
    accept(HostTrim, 7, 11, 1);
    accept(HostRead, 8, 10, 3);
    complete(7, CplOk, 11);
    flash(8, 0, 64'hA, 1, 10);
    zero(8, 1);
    flash(8, 2, 64'hD, 4, 12);
    complete(8, CplUnmapped, 11);
    expect_errors("trim", 0);

    // A read accepted before a write sees the old data even when the write
    // completes first in time for another LPN
    accept(HostRead, 9, 10, 1);
    accept(HostWrite, 10, 10, 1, '{64'hF});
    accept(HostWrite, 11, 30, 1, '{64'h30});
    complete(11, CplOk, 30);
    flash(9, 0, 64'hA, 1, 10);
    complete(9, CplOk, 10);
    complete(10, CplOk, 10);
    expect_errors("write after read", 0);

    // Reads of one LPN do not conflict with each other
    accept(HostRead, 12, 10, 2);
    accept(HostRead, 13, 11, 1);
    zero(13, 0);
    complete(13, CplUnmapped, 11);
    copy(12, 0, 64'hF);
    zero(12, 1);
    complete(12, CplUnmapped, 11);
    expect_errors("read and read", 0);

    // Aborted: length 0, length 33, range past the end. They take no
    // sequence numbers, so the next write starts at 8.
    accept(HostWrite, 14, 40, 0);
    accept(HostRead, 15, 40, 33);
    accept(HostWrite, 16, 999, 2);
    accept(HostTrim, 17, 999, 1);
    complete(14, CplAborted, 40);
    complete(15, CplAborted, 40);
    complete(16, CplAborted, 999);
    complete(17, CplOk, 999);
    accept(HostWrite, 18, 50, 1, '{64'h50});
    complete(18, CplOk, 50);
    accept(HostRead, 19, 50, 1);
    flash(19, 0, 64'h50, 8, 50);
    complete(19, CplOk, 50);
    expect_errors("aborted commands", 0);

    // An aborted command is still checked for its status
    accept(HostRead, 20, 998, 3);
    complete(20, CplUnmapped, 998);
    expect_errors("aborted status expected", 1);

    // Lost and unreadable outrank unmapped, at the lowest such LPN
    model.set_lost(22);
    model.set_unreadable(50);
    accept(HostRead, 21, 20, 4);
    zero(21, 0);
    zero(21, 1);
    zero(21, 3);
    complete(21, CplUncorrectable, 22);
    accept(HostRead, 22, 49, 2);
    zero(22, 0);
    complete(22, CplUncorrectable, 50);
    expect_errors("lost and uncorrectable", 0);

    // A write clears the unreadable mark
    accept(HostWrite, 23, 50, 1, '{64'h51});
    accept(HostRead, 24, 50, 1);
    complete(23, CplOk, 50);
    copy(24, 0, 64'h51);
    complete(24, CplOk, 50);
    expect_errors("rewrite of an unreadable LPN", 0);

    // Protocol faults: unknown tag, reused tag, unit out of range, a unit
    // missing at completion, a unit delivered twice
    complete(99, CplOk, 0);
    accept(HostRead, 25, 60, 2);
    accept(HostRead, 25, 60, 2);
    zero(25, 2);
    zero(25, 0);
    zero(25, 0);
    complete(25, CplUnmapped, 60);
    expect_errors("protocol faults", 5);

    // Write without tokens
    accept(HostWrite, 26, 70, 2);
    complete(26, CplOk, 70);
    expect_errors("write without tokens", 1);

    // Loading SEQ_NEXT
    model.set_seq_next(64'h1_0000_0000);
    accept(HostWrite, 27, 80, 2, '{64'h80, 64'h81});
    complete(27, CplOk, 80);
    accept(HostRead, 28, 81, 1);
    flash(28, 0, 64'h81, 64'h1_0000_0001, 81);
    complete(28, CplOk, 81);
    expect_errors("SEQ_NEXT", 0);

    // A command left in flight, then reset drops it and the counter
    accept(HostWrite, 29, 90, 1, '{64'h90});
    model.final_check();
    expect_errors("missing completion", 1);
    model.reset();
    model.final_check();
    complete(29, CplOk, 90);
    expect_errors("reset drops commands", 1);
    model.format();
    accept(HostWrite, 1, 90, 1, '{64'h91});
    complete(1, CplOk, 90);
    accept(HostRead, 2, 10, 1);
    zero(2, 0);
    complete(2, CplUnmapped, 10);
    accept(HostRead, 3, 90, 1);
    flash(3, 0, 64'h91, 1, 90);
    complete(3, CplOk, 90);
    expect_errors("format and sequence reset", 0);

    // Invariants: LPN 90 at sb 3, LPNs 91..92 at sb 5, all consistent
    accept(HostWrite, 4, 91, 2, '{64'h92, 64'h93});
    complete(4, CplOk, 91);
    backdoor = new();
    invariants = new(model);
    pua = '0;
    pua.superblock = 3;
    pua.page = 2;
    pua.die = 1;
    backdoor.place(90, pua, 64'h91, 1);
    pua.superblock = 5;
    pua.unit = 1;
    backdoor.place(91, pua, 64'h92, 2);
    pua.unit = 2;
    backdoor.place(92, pua, 64'h93, 3);
    valid = new[Superblocks];
    foreach (valid[i]) valid[i] = 0;
    valid[3] = 1;
    valid[5] = 2;
    invariants.check_map(backdoor, 1000);
    invariants.check_valid_counts(valid);
    if (invariants.errors != 0 || invariants.mapped != 3) begin
      failures++;
      $display("SELFTEST FAIL invariants on a consistent map: %0d errors, %0d mapped",
               invariants.errors, invariants.mapped);
    end else $display("selftest ok   invariants on a consistent map");

    // Two LPNs on one PUA, a stale sequence number, an unprogrammed unit,
    // a stray mapped LPN and a wrong valid count
    invariants.errors = 0;
    backdoor.map[92] = backdoor.map[91];
    backdoor.seq[longint'(backdoor.map[90])] = 7;
    pua.unit = 3;
    backdoor.map[400] = pua_to_entry(pua);
    valid[3] = 2;
    invariants.check_map(backdoor, 1000);
    invariants.check_valid_counts(valid);
    if (invariants.errors != 5) begin
      failures++;
      $display("SELFTEST FAIL invariants on a broken map: %0d errors, expected 5",
               invariants.errors);
    end else $display("selftest ok   invariants on a broken map (5 expected errors)");
    invariants.errors = 0;
    pua.superblock = 6;
    pua.unit = 0;
    backdoor.map[91] = pua_to_entry(pua);
    backdoor.map[92] = MapLost;
    backdoor.map.delete(400);
    valid[3] = 1;
    valid[5] = 0;
    valid[6] = 1;
    invariants.check_map(backdoor, 1000);
    if (invariants.errors != 3) begin
      failures++;
      $display("SELFTEST FAIL invariants, unprogrammed and lost: %0d errors, expected 3",
               invariants.errors);
    end else $display("selftest ok   invariants, unprogrammed and lost (3 expected errors)");

    // Register predictions against the specification's worked examples
    check_value("WRITE_AMP of N 3,000 and H 2,000", aqf_ref_model::write_amp(3000, 2000),
                {1'b0, 32'h0001_8000});
    check_value("WRITE_AMP with no host units", aqf_ref_model::write_amp(5, 0),
                {1'b1, 32'hFFFF_FFFF});
    check_value("WRITE_AMP just below 2^16", aqf_ref_model::write_amp(64'hFFFF_FFFF, 64'h1_0000),
                {1'b0, 32'hFFFF_FFFF});
    check_value("WRITE_AMP at 2^16", aqf_ref_model::write_amp(64'h1_0000, 1),
                {1'b1, 32'hFFFF_FFFF});
    check_value("WRITE_AMP of 1 over 3", aqf_ref_model::write_amp(1, 3), {1'b0, 32'h0000_5555});
    check_value("WRITE_AMP of N 2^40", aqf_ref_model::write_amp(64'h100_0000_0000, 64'h1000_0000),
                {1'b0, 32'h1000_0000});
    check_value("credit of three GC units at U 480, V 360",
                33'(aqf_ref_model::credit_balance(360, 480, 3, 0)), 33'd360);
    check_value("credit after one paced host unit",
                33'(aqf_ref_model::credit_balance(360, 480, 3, 1)), 33'd0);
    check_value("credit of 60 GC units of an all-valid victim, U 480",
                33'(aqf_ref_model::credit_balance(480, 480, 60, 1)), 33'd0);
    check_value("credit of one GC unit at U 15360, V 15200",
                33'(aqf_ref_model::credit_balance(15200, 15360, 1, 0)), 33'd241);
    begin
      int counts[int];
      bit closed[int];
      counts[4] = 7;
      counts[9] = 3;
      counts[12] = 0;
      closed[4] = 1;
      closed[9] = 1;
      closed[12] = 0;
      closed[15] = 0;
      check_value("greedy victim over closed superblocks",
                  33'(aqf_ref_model::greedy_victim_valid(counts, closed)), 33'd3);
      closed[15] = 1;
      check_value("greedy victim with an empty closed superblock",
                  33'(aqf_ref_model::greedy_victim_valid(counts, closed)), 33'd0);
    end

    // Stream counts at acceptance and at completion
    hot_before = model.stream_units[0];
    cold_before = model.stream_units[1];
    hot_done_before = model.completed_stream_units[0];
    cold_done_before = model.completed_stream_units[1];
    done_before = model.completed_write_units;
    model.set_cold_length(4);
    accept(HostWrite, 40, 500, 4, '{64'h41, 64'h42, 64'h43, 64'h44});
    accept(HostWrite, 41, 600, 3, '{64'h51, 64'h52, 64'h53});
    accept(HostWrite, 42, 700, 0);
    complete(41, CplOk, 600);
    complete(42, CplAborted, 700);
    check_value("hot units accepted", 33'(model.stream_units[0] - hot_before), 33'd3);
    check_value("cold units accepted", 33'(model.stream_units[1] - cold_before), 33'd4);
    check_value("hot units completed", 33'(model.completed_stream_units[0] - hot_done_before),
                33'd3);
    check_value("cold units completed", 33'(model.completed_stream_units[1] - cold_done_before),
                33'd0);
    complete(40, CplOk, 500);
    check_value("write units completed", 33'(model.completed_write_units - done_before), 33'd7);
    expect_errors("stream counts", 0);

    // Greedy model at the small build (480 data units and 32 summary units a
    // superblock), watermarks at reset. LPNs 0 to 11,039 fill superblocks 0
    // to 22. Superblock 23 then takes 120 of superblock 0's LPNs, 15 of each
    // of superblocks 1 to 22 and 30 new ones, so superblock 0 keeps 360
    // valid units (G = 120) and superblocks 1 to 22 keep 465 (G = 15).
    begin
      aqf_ref_greedy greedy = new(aqf_pkg::LogicalUnits);
      greedy.pad_gc_on_stop = 0;
      for (int lpn = 0; lpn < 11040; lpn++) greedy.write(lpn, 1);
      for (int lpn = 0; lpn < 120; lpn++) greedy.write(lpn, 1);
      for (int sb = 1; sb <= 22; sb++)
        for (int i = 0; i < 15; i++) greedy.write(sb * 480 + i, 1);
      for (int lpn = 11040; lpn < 11070; lpn++) greedy.write(lpn, 1);
      check_value("greedy: free count after 24 superblocks", 33'(greedy.free_count()), 33'd8);
      check_value("greedy: GC stopped at the start watermark", 33'(greedy.gc_running), 33'd0);
      check_value("greedy: NAND units of 24 closed superblocks", 33'(greedy.nand_units),
                  33'd12288);

      // The unit that takes superblock 24 starts GC uncharged. Every later
      // host unit costs 360 and three GC units pay for it.
      greedy.write(11070, 1);
      check_value("greedy: GC started", 33'(greedy.gc_running), 33'd1);
      check_value("greedy: victim V 360", 33'(greedy.victim_valid), 33'd360);
      check_value("greedy: balance at the first victim", 33'(greedy.balance), 33'd0);
      for (int lpn = 11071; lpn < 11191; lpn++) greedy.write(lpn, 1);
      check_value("greedy: GC units for 120 charged host units", 33'(greedy.gc_units), 33'd357);
      check_value("greedy: balance after a host unit", 33'(greedy.balance), -33'sd360);
      check_value("greedy: free count with the GC stream open", 33'(greedy.free_count()), 33'd6);

      // Superblock 0 is free with its last live unit placed, and superblock 1
      // is taken at once. Its V of 465 is then paid by 31 GC units of 15.
      greedy.write(11191, 1);
      check_value("greedy: victims", 33'(greedy.victims), 33'd2);
      check_value("greedy: next victim V 465", 33'(greedy.victim_valid), 33'd465);
      check_value("greedy: first victim erased once", 33'(greedy.erases[0]), 33'd1);
      check_value("greedy: free count after the first victim", 33'(greedy.free_count()), 33'd7);
      greedy.write(11192, 1);
      check_value("greedy: GC units after 31 more", 33'(greedy.gc_units), 33'd391);
      check_value("greedy: balance at the second victim", 33'(greedy.balance), -33'sd465);
      check_value("greedy: NAND units", 33'(greedy.nand_units), 33'd12802);
      check_value("greedy: host units held for GC", 33'(greedy.stalls), 33'd121);
      check_value("greedy: model errors", 33'(greedy.errors), 33'd0);
    end

    // LPNs 0 to 479 written 24 times leave superblocks 0 to 22 without a
    // valid unit. GC starts with the 25th pass and collects them at once,
    // one after another, until the free count of 13 stops it.
    begin
      aqf_ref_greedy greedy = new(aqf_pkg::LogicalUnits);
      greedy.pad_gc_on_stop = 0;
      for (int pass = 0; pass < 24; pass++)
        for (int lpn = 0; lpn < 480; lpn++) greedy.write(lpn, 1);
      greedy.write(0, 1);
      check_value("greedy: empty victims collected", 33'(greedy.victims), 33'd6);
      check_value("greedy: free count above the stop watermark", 33'(greedy.free_count()),
                  33'd13);
      check_value("greedy: GC stopped", 33'(greedy.gc_running), 33'd0);
      check_value("greedy: no GC unit for empty victims", 33'(greedy.gc_units), 33'd0);
      check_value("greedy: balance cleared", 33'(greedy.balance), 33'd0);
    end

    $display("%s", model.summary());
    if (failures == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d selftest steps", failures);
    $finish;
  end

endmodule
