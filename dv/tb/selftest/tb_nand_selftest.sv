// Directed checks of the NAND channel and buffer manager models

module tb_nand_selftest;
  import aqf_pkg::*;
  import aqf_tb_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic halt = 1'b0;

  always #1.5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  logic fcmd_valid = 1'b0;
  logic fcmd_ready;
  flash_beat_t fcmd = '0;
  logic fcpl_valid;
  logic fcpl_ready = 1'b0;
  flash_cpl_t fcpl;
  logic idle;

  logic alloc_valid;
  logic alloc_ready = 1'b0;
  handle_t alloc_handle;
  logic buf_cmd_valid = 1'b0;
  logic buf_cmd_ready;
  buf_cmd_t buf_cmd = '0;
  logic buf_rsp_valid;
  logic buf_rsp_ready = 1'b1;
  buf_rsp_t buf_rsp;

  aqf_nand_channel #(
      .Channel(1)
  ) sequencer (
      .clk_i       (clk),
      .halt_i      (halt),
      .fcmd_valid_i(fcmd_valid),
      .fcmd_ready_o(fcmd_ready),
      .fcmd_i      (fcmd),
      .fcpl_valid_o(fcpl_valid),
      .fcpl_ready_i(fcpl_ready),
      .fcpl_o      (fcpl),
      .idle_o      (idle)
  );

  aqf_buffer_model buffer (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .alloc_valid_o (alloc_valid),
      .alloc_ready_i (alloc_ready),
      .alloc_handle_o(alloc_handle),
      .cmd_valid_i   (buf_cmd_valid),
      .cmd_ready_o   (buf_cmd_ready),
      .cmd_i         (buf_cmd),
      .rsp_valid_o   (buf_rsp_valid),
      .rsp_ready_i   (buf_rsp_ready),
      .rsp_o         (buf_rsp)
  );

  // Read data seen by the observer
  class recorder extends aqf_observer;
    host_dest_t dests[$];
    longint tokens[$];
    bit zero[$];
    bit flash[$];
    logic [31:0] lpns[$];
    int released[$];

    virtual function void on_read_data(host_dest_t dest, longint token, bit is_zero,
                                       bit from_flash, logic [47:0] spare_seq,
                                       logic [31:0] spare_lpn, longint cycle);
      dests.push_back(dest);
      tokens.push_back(token);
      zero.push_back(is_zero);
      flash.push_back(from_flash);
      lpns.push_back(spare_lpn);
    endfunction

    virtual function void on_handle_release(int handle);
      released.push_back(handle);
    endfunction
  endclass

  recorder seen;
  int failures;
  flash_cpl_t cpls[$];
  longint cpl_cycles[$];

  function automatic void check(bit ok, string what);
    if (!ok) begin
      failures++;
      $display("SELFTEST FAIL: [%0d] %s", cycle, what);
    end
  endfunction

  // Expected model errors are taken back out of the count
  task automatic expect_errors(int baseline, int count, string what);
    check(aqf_tb_pkg::errors - baseline == count,
          $sformatf("%s: %0d model errors, expected %0d", what, aqf_tb_pkg::errors - baseline,
                    count));
    aqf_tb_pkg::errors = baseline;
  endtask

  // Completions, with random backpressure
  always @(posedge clk) begin
    if (fcpl_valid && fcpl_ready) begin
      cpls.push_back(fcpl);
      cpl_cycles.push_back(cycle);
    end
    fcpl_ready <= $urandom_range(3) != 0;
  end

  task automatic beat(flash_beat_t value);
    @(negedge clk);
    fcmd_valid = 1'b1;
    fcmd = value;
    do @(posedge clk); while (!fcmd_ready);
    @(negedge clk);
    fcmd_valid = 1'b0;
  endtask

  task automatic header(flash_op_e op, int die, plane_mask_t planes, int block, int page,
                        int unit, int count, int cmd_id);
    flash_beat_t value = '0;
    value.header = 1'b1;
    value.hdr.op = op;
    value.hdr.die = die_in_channel_t'(die);
    value.hdr.planes = planes;
    value.hdr.block = superblock_t'(block);
    value.hdr.page = page_t'(page);
    value.hdr.unit = unit_t'(unit);
    value.hdr.count = count_t'(count);
    value.hdr.cmd_id = cmd_id_t'(cmd_id);
    beat(value);
  endtask

  task automatic unit_beat(bit to_host, int handle, logic [31:0] lpn, logic [47:0] seq);
    flash_beat_t value = '0;
    value.unit.to_host = to_host;
    value.unit.handle = handle_t'(handle);
    value.unit.lpn = lpn;
    value.unit.seq = seq;
    beat(value);
  endtask

  // Program of a word line or summary page from fresh write handles
  task automatic program_page(int die, plane_mask_t planes, int block, int page, int cmd_id,
                         ref int handles[$]);
    int count = (page == SummaryPage ? 1 : PagesPerWordline) * UnitsPerPage *
        $countones(planes);
    handles.delete();
    header(FlashProgram, die, planes, block, page, 0, count, cmd_id);
    for (int i = 0; i < count; i++) begin
      int h = buffers.allocate(HandleWrite);
      handles.push_back(h);
      unit_beat(0, h, 32'(1000 + i), 48'(5000 + i));
    end
  endtask

  task automatic wait_cpl(int cmd_id, output flash_cpl_t cpl, output longint at);
    forever begin
      for (int i = 0; i < cpls.size(); i++) begin
        if (cpls[i].cmd_id == cmd_id_t'(cmd_id)) begin
          cpl = cpls[i];
          at = cpl_cycles[i];
          cpls.delete(i);
          cpl_cycles.delete(i);
          return;
        end
      end
      @(posedge clk);
    end
  endtask

  function automatic aqf_flash_op last_op();
    return flash.log[flash.log.size()-1];
  endfunction

  initial begin
    flash_cpl_t cpl;
    longint at;
    longint start;
    int handles[$];
    int baseline;
    bit programmed;
    longint token;
    logic [31:0] lpn;
    logic [47:0] seq;
    aqf_flash_op op;
    int die = 1;
    int chip = aqf_flash_array::global_die(1, die);

    process::self().srandom(7);
    seen = new();
    observers.push_back(seen);
    buffers.configure(1024);
    buffer.offer_owned = 0;
    flash.set_timing(200, 1500, 4000, 50, 2);
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);

    // Erase timing
    header(FlashErase, die, 2'b11, 3, 0, 0, 0, 1);
    wait_cpl(1, cpl, at);
    op = last_op();
    check(cpl.status == FlashPass && cpl.die == die_in_channel_t'(die), "erase passes");
    check(op.end_cycle - op.start_cycle == 4000, $sformatf("erase took %0d cycles",
                                                          op.end_cycle - op.start_cycle));
    check(flash.erase_count(chip, 0, 3) == 1 && flash.erase_count_seen(3) == 1,
          "erase counted");

    // Program timing and the one-shot layout
    program_page(die, 2'b11, 3, 0, 2, handles);
    wait_cpl(2, cpl, at);
    op = last_op();
    check(cpl.status == FlashPass, "program passes");
    check(op.end_cycle - op.start_cycle == 24 * 2 + 1500,
          $sformatf("program took %0d cycles", op.end_cycle - op.start_cycle));
    for (int i = 0; i < 24; i++) begin
      automatic int page = i / 8;
      automatic int plane = (i % 8) / 4;
      automatic int unit = i % 4;
      void'(flash.get_unit(chip, plane, 3, page, unit, programmed, token, lpn, seq));
      check(programmed && token == buffers.token_of(handles[i]) && lpn == 1000 + i &&
            seq == 5000 + i, $sformatf("unit %0d at page %0d plane %0d unit %0d", i, page,
                                       plane, unit));
    end
    check(flash.next_page(chip, 0, 3) == 3, "next page after word line 0");

    // Host read of page 1 plane 1 unit 2, beat 14
    header(FlashRead, die, 2'b10, 3, 1, 2, 1, 3);
    unit_beat(1, 13'h0A5, 0, 0);
    wait_cpl(3, cpl, at);
    op = last_op();
    check(cpl.status == FlashPass && cpl.lpn == 1014 && cpl.seq == 5014, "read spare");
    check(op.end_cycle - op.start_cycle == 200 + 2, $sformatf("read took %0d cycles",
                                                             op.end_cycle - op.start_cycle));
    check(seen.tokens.size() == 1 && seen.tokens[0] == buffers.token_of(handles[14]) &&
          seen.flash[0] && seen.dests[0] == host_dest_t'(13'h0A5), "read data to host");

    // Read of an unprogrammed unit
    baseline = aqf_tb_pkg::errors;
    header(FlashRead, die, 2'b01, 3, 4, 0, 1, 4);
    unit_beat(1, 1, 0, 0);
    wait_cpl(4, cpl, at);
    check(cpl.status == FlashUncorrectable && seen.tokens.size() == 1,
          "unprogrammed unit reads uncorrectable");
    expect_errors(baseline, 0, "unprogrammed read");

    // Suspend, read on the suspended die, resume
    program_page(die, 2'b11, 3, 3, 5, handles);
    repeat (300) @(posedge clk);
    header(FlashSuspend, die, 2'b11, 3, 3, 0, 0, 5);
    start = cycle;
    wait_cpl(5, cpl, at);
    check(cpl.status == FlashSuspended, "suspend acknowledged");
    check(at - start >= 50 && at - start <= 70, $sformatf("suspend took %0d", at - start));
    check(flash.get_unit(chip, 0, 3, 3, 0, programmed, token, lpn, seq) == 0,
          "suspended program not yet stored");
    header(FlashRead, die, 2'b01, 3, 0, 1, 1, 6);
    unit_beat(1, 2, 0, 0);
    wait_cpl(6, cpl, at);
    check(cpl.status == FlashPass && cpl.lpn == 1001, "read on a suspended die");
    repeat (500) @(posedge clk);
    header(FlashResume, die, 2'b11, 3, 3, 0, 0, 5);
    wait_cpl(5, cpl, at);
    check(cpl.status == FlashResumed, "resume acknowledged");
    wait_cpl(5, cpl, at);
    op = flash.log[flash.log.size()-2];
    check(cpl.status == FlashPass && op.suspends == 1 && op.resumes == 1,
          "suspended program finishes");
    check(op.end_cycle - op.start_cycle > 24 * 2 + 1500 + 500,
          $sformatf("suspended program took %0d cycles", op.end_cycle - op.start_cycle));

    // Protocol errors
    baseline = aqf_tb_pkg::errors;
    program_page(die, 2'b11, 3, 3, 7, handles);
    expect_errors(baseline, 2, "program of a programmed page, one error a plane");
    wait_cpl(7, cpl, at);

    baseline = aqf_tb_pkg::errors;
    header(FlashProgram, die, 2'b11, 3, 7, 0, 24, 8);
    for (int i = 0; i < 24; i++) unit_beat(0, buffers.allocate(HandleWrite), 0, 0);
    expect_errors(baseline, 1, "program off a word line");

    baseline = aqf_tb_pkg::errors;
    unit_beat(0, 0, 0, 0);
    expect_errors(baseline, 1, "unit beat without a header");

    baseline = aqf_tb_pkg::errors;
    header(FlashProgram, die, 2'b11, 3, 9, 0, 24, 9);
    unit_beat(0, buffers.allocate(HandleWrite), 0, 0);
    header(FlashSuspend, 0, 2'b11, 3, 0, 0, 0, 9);
    expect_errors(baseline, 2, "header inside a command, suspend of an idle die");

    baseline = aqf_tb_pkg::errors;
    program_page(die, 2'b11, 3, 9, 10, handles);
    for (int i = 0; i < 5; i++) begin
      repeat (20) @(posedge clk);
      header(FlashSuspend, die, 2'b11, 3, 9, 0, 0, 10);
      wait_cpl(10, cpl, at);
      header(FlashRead, die, 2'b01, 3, 0, 0, 1, 11);
      unit_beat(1, 3, 0, 0);
      header(FlashProgram, die, 2'b11, 3, 12, 0, 0, 12);
      wait_cpl(11, cpl, at);
      header(FlashResume, die, 2'b11, 3, 9, 0, 0, 10);
      wait_cpl(10, cpl, at);
    end
    wait_cpl(10, cpl, at);
    check(cpl.status == FlashPass, "program suspended five times finishes");
    expect_errors(baseline, 6, "five suspends, five programs to a suspended die");

    // Injected faults
    program_page(die, 2'b11, 3, 12, 13, handles);
    wait_cpl(13, cpl, at);
    flash.inject_program_fail(chip, 4, 0, 2'b10);
    header(FlashErase, die, 2'b11, 4, 0, 0, 0, 14);
    wait_cpl(14, cpl, at);
    program_page(die, 2'b11, 4, 0, 15, handles);
    wait_cpl(15, cpl, at);
    check(cpl.status == FlashProgramFail && cpl.fail_planes == 2'b10, "injected program fail");
    void'(flash.get_unit(chip, 1, 4, 0, 0, programmed, token, lpn, seq));
    check(!programmed, "failed plane left unprogrammed");
    void'(flash.get_unit(chip, 0, 4, 0, 0, programmed, token, lpn, seq));
    check(programmed, "good plane programmed");

    flash.inject_erase_fail(chip, 4, 2'b01);
    header(FlashErase, die, 2'b11, 4, 0, 0, 0, 16);
    wait_cpl(16, cpl, at);
    check(cpl.status == FlashEraseFail && cpl.fail_planes == 2'b01, "injected erase fail");
    check(flash.erase_count(chip, 0, 4) == 1 && flash.erase_count(chip, 1, 4) == 2,
          "failed plane not erased");

    flash.inject_uncorrectable(chip, 0, 3, 0, 3);
    header(FlashRead, die, 2'b01, 3, 0, 3, 1, 17);
    unit_beat(1, 4, 0, 0);
    wait_cpl(17, cpl, at);
    check(cpl.status == FlashUncorrectable, "injected uncorrectable read");

    // Flash read into an owned handle, then the buffer commands
    begin
      automatic int owned = buffers.allocate(HandleOwned);
      header(FlashRead, die, 2'b10, 3, 2, 1, 1, 18);
      unit_beat(0, owned, 0, 0);
      wait_cpl(18, cpl, at);
      check(cpl.status == FlashPass && cpl.lpn == 1021, "read into a handle");
      void'(flash.get_unit(chip, 1, 3, 2, 1, programmed, token, lpn, seq));
      check(buffers.token_of(owned) == token, "handle holds the unit token");
    end

    // Halt resumes a suspended program and drops a partial command
    program_page(die, 2'b11, 3, 15, 19, handles);
    repeat (100) @(posedge clk);
    header(FlashSuspend, die, 2'b11, 3, 15, 0, 0, 19);
    wait_cpl(19, cpl, at);
    header(FlashProgram, 0, 2'b11, 5, 0, 0, 24, 20);
    unit_beat(0, buffers.allocate(HandleWrite), 0, 0);
    check(!idle, "channel busy with a suspended program");
    @(negedge clk);
    halt = 1'b1;
    wait_cpl(19, cpl, at);
    check(cpl.status == FlashPass, "halt finishes the suspended program");
    repeat (20) @(posedge clk);
    check(idle, "channel idle after the halt drain");
    @(negedge clk);
    halt = 1'b0;
    check(flash.next_page(chip, 0, 3) == PagesPerBlock, "summary page closes the block");

    $display("selftest: %0d failures, %0d model errors", failures, aqf_tb_pkg::errors);
    if (failures == 0 && aqf_tb_pkg::errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    #20ms;
    $display("TEST FAILED: timeout");
    $finish;
  end

endmodule
