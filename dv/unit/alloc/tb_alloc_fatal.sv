// Directed testbench of the write allocator after a fatal AXI error

`timescale 1ns / 1ps

module tb_alloc_fatal;
  import aqf_pkg::*;

  localparam handle_t PadHandle = 16'h7FFF;
  localparam handle_t OwnBase = 16'h4000;
  localparam int unsigned Watchdog = 100000;
  localparam int unsigned WriteUnits = 4;
  localparam int unsigned HeldPage = (Wordlines - 1) * PagesPerWordline;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  string test_name;
  int unsigned errors = 0;
  longint unsigned cycle = 0;

  // DUT ports
  cfg_t cfg;
  logic init_done, idle;
  logic host_unit_valid, host_unit_ready;
  host_unit_t host_unit;
  logic gc_unit_valid, gc_unit_ready;
  gc_unit_t gc_unit;
  superblock_count_t free_count;
  logic fatal;
  logic [Streams-1:0] host_drop;
  logic gc_drop;
  logic host_map_valid;
  map_req_t host_map;
  logic gc_map_valid;
  logic [31:0] gc_durable;
  logic [31:0] gc_placed_total;
  map_req_t gc_map;
  logic err_map_valid;
  map_req_t err_map;
  logic fail_valid;
  stream_t fail_stream;
  die_t fail_die;
  pending_slot_t fail_slot;
  plane_mask_t fail_planes;
  logic reissue_valid, reissue_ready;
  stream_t reissue_stream;
  die_t reissue_die;
  pending_slot_t reissue_slot;
  logic reissue_done_valid;
  logic fence_valid, fence_ready;
  tag_t fence_tag;
  logic fence_done_valid;
  tag_t fence_done_tag;
  logic fence_done_lost;
  logic sb_req_valid, sb_req_ready;
  stream_t sb_req_stream;
  logic sb_grant_valid, sb_grant_ready;
  sb_grant_t sb_grant;
  logic sb_closed_valid;
  superblock_t sb_closed;
  logic prog_req_valid;
  die_req_t prog_req;
  logic prog_cpl_valid, prog_cpl_ready;
  die_cpl_t prog_cpl;
  pending_unit_t pend_rd_data[Channels];
  pending_addr_t pend_rd_addr[Channels];
  logic buf_cmd_valid;
  buf_cmd_t buf_cmd;
  logic own_valid, own_ready;
  handle_t own_handle;
  logic drain_flip, drain_done;

  aqf_alloc u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .cfg_i               (cfg),
      .init_done_o         (init_done),
      .idle_o              (idle),
      .host_unit_valid_i   (host_unit_valid),
      .host_unit_ready_o   (host_unit_ready),
      .host_unit_i         (host_unit),
      .gc_unit_valid_i     (gc_unit_valid),
      .gc_unit_ready_o     (gc_unit_ready),
      .gc_unit_i           (gc_unit),
      .host_pace_ok_i      (1'b1),
      .free_count_i        (free_count),
      .fatal_i             (fatal),
      .host_drop_o         (host_drop),
      .gc_drop_o           (gc_drop),
      /* verilator lint_off PINCONNECTEMPTY */
      .host_placed_o       (),
      .gc_placed_o         (),
      .stream_placed_o     (),
      .nand_programmed_o   (),
      .gc_durable_o        (gc_durable),
      .gc_placed_total_o   (gc_placed_total),
      .fail_superblock_o   (),
      .fail_page_o         (),
      .fail_summary_o      (),
      .clear_ready_o       (),
      .clear_table_ok_o    (),
      .clear_handles_o     (),
      .clear_extent_o      (),
      .reissue_handles_o   (),
      .take_ready_o        (),
      .take_done_valid_o   (),
      .take_summary_o      (),
      .take_handles_o      (),
      .query_busy_o        (),
      .pend_lookup_ready_o (),
      .pend_result_valid_o (),
      .pend_result_o       (),
      .gc_data_release_o   (),
      .map_unit_ready_o    (),
      .map_placed_valid_o  (),
      .map_placed_o        (),
      .map_passed_valid_o  (),
      .map_passed_o        (),
      .map_failed_valid_o  (),
      .map_failed_o        (),
      .map_data_release_o  (),
      /* verilator lint_on PINCONNECTEMPTY */
      .host_map_valid_o    (host_map_valid),
      .host_map_ready_i    (1'b1),
      .host_map_o          (host_map),
      .gc_map_valid_o      (gc_map_valid),
      .gc_map_ready_i      (1'b1),
      .gc_map_o            (gc_map),
      .err_map_valid_o     (err_map_valid),
      .err_map_ready_i     (1'b1),
      .err_map_o           (err_map),
      .fail_valid_o        (fail_valid),
      .fail_ready_i        (1'b1),
      .fail_stream_o       (fail_stream),
      .fail_die_o          (fail_die),
      .fail_slot_o         (fail_slot),
      .fail_planes_o       (fail_planes),
      .fail_defer_i        (1'b0),
      .clear_valid_i       (1'b0),
      .clear_stream_i      ('0),
      .clear_superblock_i  ('0),
      .clear_die_i         ('0),
      .clear_planes_i      ('0),
      .reissue_valid_i     (reissue_valid),
      .reissue_ready_o     (reissue_ready),
      .reissue_stream_i    (reissue_stream),
      .reissue_die_i       (reissue_die),
      .reissue_slot_i      (reissue_slot),
      .reissue_done_valid_o(reissue_done_valid),
      .reissue_done_ready_i(1'b1),
      .take_valid_i        (1'b0),
      .take_stream_i       ('0),
      .take_die_i          ('0),
      .take_superblock_i   ('0),
      .take_planes_i       ('0),
      .take_done_ready_i   (1'b1),
      .query_stream_i      ('0),
      .query_die_i         ('0),
      .query_superblock_i  ('0),
      .query_planes_i      ('0),
      .fence_valid_i       (fence_valid),
      .fence_ready_o       (fence_ready),
      .fence_tag_i         (fence_tag),
      .fence_done_valid_o  (fence_done_valid),
      .fence_done_ready_i  (1'b1),
      .fence_done_tag_o    (fence_done_tag),
      .fence_done_lost_o   (fence_done_lost),
      .sb_req_valid_o      (sb_req_valid),
      .sb_req_ready_i      (sb_req_ready),
      .sb_req_stream_o     (sb_req_stream),
      .sb_grant_valid_i    (sb_grant_valid),
      .sb_grant_ready_o    (sb_grant_ready),
      .sb_grant_i          (sb_grant),
      .sb_closed_valid_o   (sb_closed_valid),
      .sb_closed_ready_i   (1'b1),
      .sb_closed_o         (sb_closed),
      .prog_req_valid_o    (prog_req_valid),
      .prog_req_ready_i    (1'b1),
      .prog_req_o          (prog_req),
      .prog_cpl_valid_i    (prog_cpl_valid),
      .prog_cpl_ready_o    (prog_cpl_ready),
      .prog_cpl_i          (prog_cpl),
      .pend_rd_en_i        ('0),
      .pend_rd_addr_i      (pend_rd_addr),
      .pend_rd_data_o      (pend_rd_data),
      .pend_lookup_valid_i (1'b0),
      .pend_lookup_i       ('0),
      .pend_result_ready_i (1'b1),
      .drain_flip_o        (drain_flip),
      .drain_done_i        (drain_done),
      .buf_cmd_valid_o     (buf_cmd_valid),
      .buf_cmd_ready_i     (1'b1),
      .buf_cmd_o           (buf_cmd),
      .own_valid_i         (own_valid),
      .own_ready_o         (own_ready),
      .own_handle_i        (own_handle),
      .map_unit_valid_i    (1'b0),
      .map_unit_i          ('0),
      .map_pad_i           (1'b0)
  );

  task automatic fail(string msg);
    $display("ERROR: [%0d] %s", cycle, msg);
    errors++;
  endtask

  // Block manager model: a request is taken only while a superblock is free,
  // and granted in the next cycle
  int unsigned sb_next;
  int unsigned grant_stream;
  bit grant_due;

  assign sb_req_ready = sb_req_valid && (free_count != '0) && !grant_due && !sb_grant_valid;

  // Records seen at the ports
  pua_t host_pua[host_lpn_t];
  pua_t lost_from[host_lpn_t];
  pua_t gc_pua[host_lpn_t];
  bit gc_traffic;
  bit auto_pass;
  die_req_t pass_queue[$];
  die_req_t held;
  bit held_valid;
  die_req_t progs[$];
  int unsigned fences_done;
  bit fence_lost[$];
  int unsigned gc_taken_back;
  bit reissue_pending;
  bit drain_seen;

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      sb_grant_valid <= 0;
      own_valid <= 0;
      drain_done <= 0;
      grant_due = 0;
    end else begin
      // Superblocks
      if (sb_grant_valid && sb_grant_ready) sb_grant_valid <= 0;
      if (grant_due) begin
        sb_grant_valid <= 1;
        sb_grant <= '{
            stream: stream_t'(grant_stream),
            superblock: superblock_t'(sb_next),
            retired: '0
        };
        sb_next++;
        grant_due = 0;
      end
      if (sb_req_valid && sb_req_ready) begin
        grant_stream = sb_req_stream;
        grant_due = 1;
        free_count <= free_count - 1'b1;
      end

      // Owned handles for the summary tables
      if (own_valid && own_ready) begin
        own_valid  <= 0;
        own_handle <= own_handle + 1'b1;
      end else begin
        own_valid <= 1;
      end

      // Map updates
      if (host_map_valid) begin
        host_pua[host_lpn_t'(host_map.lpn)] = entry_to_pua(host_map.new_entry);
      end
      if (gc_map_valid) begin
        if (!gc_traffic) fail($sformatf("GC swap of LPN %h, with no GC unit sent", gc_map.lpn));
        else gc_pua[host_lpn_t'(gc_map.lpn)] = entry_to_pua(gc_map.new_entry);
      end
      if (err_map_valid) begin
        if (!fatal) fail("re-issue swap before the fatal error");
        else if (err_map.op != MapCas || err_map.new_entry != MapLost)
          fail($sformatf(
               "re-issue swap of LPN %h to %h, not to lost", err_map.lpn, err_map.new_entry));
        else if (lost_from.exists(host_lpn_t'(err_map.lpn)))
          fail($sformatf("LPN %h swapped to lost twice", err_map.lpn));
        else lost_from[host_lpn_t'(err_map.lpn)] = entry_to_pua(err_map.expected);
      end

      // Programs and their completions
      if (prog_req_valid) begin
        progs.push_back(prog_req);
        if (auto_pass && !held_valid && (prog_req.cls == ClassGcProg) &&
            (prog_req.page == page_t'(HeldPage))) begin
          held_valid = 1;
          held = prog_req;
        end else if (auto_pass) begin
          pass_queue.push_back(prog_req);
        end
      end

      // Die model in the durable-count test: every program passes as it
      // comes, but the first GC data program of the last word line
      if (auto_pass) begin
        if (prog_cpl_valid && prog_cpl_ready) prog_cpl_valid <= 0;
        if ((!prog_cpl_valid || prog_cpl_ready) && (pass_queue.size() != 0)) begin
          automatic die_req_t req = pass_queue.pop_front();
          automatic pending_ref_t ref_bits = pending_ref_t'(req.handle);
          prog_cpl_valid <= 1;
          prog_cpl <= '{
              cls: (ref_bits.stream == StreamGc) ? ClassGcProg : ClassHostProg,
              die: req.die,
              ctx: req.ctx,
              status: FlashPass,
              fail_planes: '0,
              lpn: '0,
              seq: '0,
              block: '0,
              page: '0
          };
        end
      end

      // Error handler model: every fail is re-issued at once
      if (reissue_valid && reissue_ready) begin
        reissue_valid <= 0;
      end
      if (fail_valid) begin
        if (reissue_pending) fail("second program fail");
        reissue_pending = 1;
        reissue_valid  <= 1;
        reissue_stream <= fail_stream;
        reissue_die    <= fail_die;
        reissue_slot   <= fail_slot;
      end
      if (reissue_done_valid) reissue_pending = 0;

      // Read router model of the drain, with no host read in flight
      if (drain_flip) drain_seen = 1;
      drain_done <= drain_seen && !drain_flip;

      // GC units and fences
      if (gc_unit_valid && gc_unit_ready) begin
        if (gc_drop) gc_taken_back++;
        else if (!gc_traffic) fail("GC unit placed with no superblock granted to the GC stream");
        if (!gc_traffic || gc_drop) gc_unit_valid <= 0;
      end
      if (fence_done_valid) begin
        fences_done++;
        fence_lost.push_back(fence_done_lost);
      end
    end
  end

  // Stimulus steps. A ready is sampled at the falling edge, and the transfer
  // is the rising edge after it.
  `define TB_HANDSHAKE(ready) \
    @(negedge clk); \
    while (!(ready)) @(negedge clk); \
    @(posedge clk);

  task automatic write_units(int unsigned first);
    $display("[%0d] write LPNs %0d to %0d", cycle, first, first + WriteUnits - 1);
    for (int unsigned i = 0; i < WriteUnits; i++) begin
      host_unit_valid <= 1;
      host_unit <= '{
          lpn: lpn_t'(first + i),
          seq: seq_t'(first + i + 1),
          handle: handle_t'(first + i + 1),
          tag: tag_t'(first / WriteUnits),
          index: unit_index_t'(i),
          cold: 1'b0
      };
      `TB_HANDSHAKE(host_unit_ready)
    end
    host_unit_valid <= 0;
    repeat (20) @(posedge clk);
    for (int unsigned i = 0; i < WriteUnits; i++) begin
      if (!host_pua.exists(host_lpn_t'(first + i)))
        fail($sformatf("no map update for LPN %h", first + i));
    end
  endtask

  task automatic send_fence(tag_t tag);
    $display("[%0d] flush %0d", cycle, tag);
    fence_valid <= 1;
    fence_tag   <= tag;
    `TB_HANDSHAKE(fence_ready)
    fence_valid <= 0;
  endtask

  task automatic wait_program(int unsigned count);
    for (int unsigned i = 0; i < 2000 && progs.size() < count; i++) @(posedge clk);
    if (progs.size() < count) fail($sformatf("program %0d was not issued", count));
  endtask

  task automatic complete_program(die_req_t req, plane_mask_t bad);
    pending_ref_t ref_bits = pending_ref_t'(req.handle);
    prog_cpl_valid <= 1;
    prog_cpl <= '{
        cls: (ref_bits.stream == StreamGc) ? ClassGcProg : ClassHostProg,
        die: req.die,
        ctx: req.ctx,
        status: (bad != '0) ? FlashProgramFail : FlashPass,
        fail_planes: bad,
        lpn: '0,
        seq: '0,
        block: '0,
        page: '0
    };
    `TB_HANDSHAKE(prog_cpl_ready)
    prog_cpl_valid <= 0;
  endtask

  task automatic wait_fences(int unsigned count, int unsigned limit);
    for (int unsigned i = 0; i < limit && fences_done < count; i++) @(posedge clk);
    if (fences_done < count)
      fail($sformatf(
           "flush %0d not done %0d cycles on, %0d units swapped to lost",
           count,
           limit,
           lost_from.size()
           ));
  endtask

  // The units of the failed plane of a program, from the map updates seen
  task automatic check_dropped(die_req_t req, plane_t plane, int unsigned first);
    int unsigned expected = 0;
    foreach (host_pua[lpn]) begin
      automatic pua_t pua = host_pua[lpn];
      if (pua.superblock == req.block && pua.die == req.die && pua.plane == plane &&
          pua.page >= req.page && pua.page < req.page + page_t'(PagesPerWordline)) begin
        expected++;
        if (!lost_from.exists(lpn)) fail($sformatf("LPN %h of the failed plane not dropped", lpn));
        else if (lost_from[lpn] != pua)
          fail($sformatf("LPN %h swapped to lost from %h, placed at %h", lpn, lost_from[lpn], pua));
      end
    end
    if (expected != WriteUnits)
      fail($sformatf(
           "%0d units of the written LPNs on the failed plane, expected %0d", expected, WriteUnits
           ));
    if (lost_from.size() != expected)
      fail($sformatf(
           "%0d units swapped to lost, %0d on the failed plane", lost_from.size(), expected));
    foreach (lost_from[lpn]) begin
      if (lpn < first || lpn >= first + WriteUnits)
        fail($sformatf("LPN %h swapped to lost but not in the failed program", lpn));
    end
  endtask

  // A flush over a dropped unit completes with the lost mark, and so does
  // every flush after it
  task automatic test_flush();
    free_count <= 2;
    write_units(0);
    send_fence(0);
    wait_program(1);
    complete_program(progs[0], '0);
    wait_fences(1, 1000);
    if (fence_lost[0]) fail("flush over passed programs completed with a lost unit");

    write_units(WriteUnits);
    send_fence(1);
    wait_program(2);
    free_count <= 0;
    @(posedge clk);
    fatal <= 1;
    repeat (10) @(posedge clk);
    if (!gc_drop) fail("GC stream not dropping with no superblock after the fatal error");
    complete_program(progs[1], 2'b01);
    wait_fences(2, 3000);
    check_dropped(progs[1], '0, WriteUnits);
    if (fences_done >= 2 && !fence_lost[1])
      fail("flush over a unit dropped after the fatal error completed ok");

    send_fence(2);
    wait_fences(3, 1000);
    if (fences_done >= 3 && !fence_lost[2]) fail("flush after a dropped unit completed ok");
  endtask

  // A GC-stream request made at an empty free list is withdrawn at the fatal
  // error, so the re-issued units behind it are dropped
  task automatic test_gc_request();
    free_count <= 1;
    write_units(0);
    gc_unit_valid <= 1;
    gc_unit <= '{
        lpn: lpn_t'(32'h100),
        seq: seq_t'(77),
        handle: OwnBase - 1'b1,
        victim: '0,
        slot: '0
    };
    repeat (10) @(posedge clk);
    if (!(sb_req_valid && sb_req_stream == StreamGc))
      fail("no GC-stream superblock request at the empty free list");
    send_fence(0);
    wait_program(1);
    @(posedge clk);
    fatal <= 1;
    repeat (10) @(posedge clk);
    if (sb_req_valid) fail("GC-stream superblock request still waiting after the fatal error");
    if (!gc_drop) fail("GC stream not dropping after the fatal error");
    if (gc_taken_back != 1) fail("GC unit not taken back after the fatal error");
    complete_program(progs[0], 2'b01);
    wait_fences(1, 3000);
    check_dropped(progs[0], '0, 0);
    if (fences_done >= 1 && !fence_lost[0])
      fail("flush over a unit dropped after the fatal error completed ok");
    if (reissue_pending) fail("re-issue not finished");
  endtask

  // A GC unit dropped after the fatal error never passes, so the GC durable
  // count must never take the units of its program
  task automatic test_gc_durable();
    int unsigned sent = 0;
    int unsigned on_plane = 0;
    free_count <= 1;
    gc_traffic = 1;
    auto_pass  = 1;

    // GC units until the stream has placed its whole superblock and asks
    // for the next one, which the empty free list holds back
    forever begin
      gc_unit_valid <= 1;
      gc_unit <= '{
          lpn: lpn_t'(32'h200 + sent),
          seq: seq_t'(sent + 1),
          handle: handle_t'(16'h1000 + sent),
          victim: pua_t'(32'h40000 + sent),
          slot: '0
      };
      @(negedge clk);
      while (!gc_unit_ready && !(sb_req_valid && (sb_req_stream == StreamGc) && (sb_next == 1)) &&
             (cycle < 20000))
      @(negedge clk);
      if (!gc_unit_ready) break;
      @(posedge clk);
      sent++;
    end
    if (!sb_req_valid) fail("the GC stream never asked for a second superblock");
    $display("[%0d] %0d GC units placed, the GC stream waits for a superblock", cycle, sent);
    repeat (200) @(posedge clk);
    if (!held_valid) fail("no GC program on the last word line");
    if (pass_queue.size() != 0 || prog_cpl_valid) fail("programs still queued at the die model");
    if (gc_durable + 32'(held.count) > gc_placed_total)
      fail($sformatf(
           "GC durable count %0d of %0d placed with a program of %0d units held",
           gc_durable,
           gc_placed_total,
           held.count
           ));

    auto_pass = 0;
    fatal <= 1;
    repeat (10) @(posedge clk);
    if (sb_req_valid) fail("GC-stream superblock request still waiting after the fatal error");
    if (!gc_drop) fail("GC stream not dropping after the fatal error");
    foreach (gc_pua[lpn]) begin
      if (gc_pua[lpn].superblock == held.block && gc_pua[lpn].die == held.die &&
          gc_pua[lpn].plane == 0 && gc_pua[lpn].page >= held.page &&
          gc_pua[lpn].page < held.page + page_t'(PagesPerWordline))
        on_plane++;
    end
    complete_program(held, 2'b01);
    repeat (500) @(posedge clk);
    if (on_plane == 0) fail("no GC unit on the failed plane");
    if (lost_from.size() != on_plane)
      fail($sformatf(
           "%0d units swapped to lost, %0d GC units on the failed plane", lost_from.size(), on_plane
           ));
    if (gc_durable + 32'(held.count) > gc_placed_total)
      fail($sformatf(
           "GC durable count %0d of %0d placed takes the dropped units", gc_durable, gc_placed_total
           ));
    $display("[%0d] GC placed %0d, durable %0d, %0d units swapped to lost", cycle, gc_placed_total,
             gc_durable, lost_from.size());
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "flush";
    $display("test %s", test_name);
    cfg = '0;
    cfg.pad_handle = PadHandle;
    cfg.pad_timeout = 100000;
    cfg.reserve = '0;
    free_count = '0;
    fatal = 0;
    host_unit_valid = 0;
    gc_unit_valid = 0;
    fence_valid = 0;
    prog_cpl_valid = 0;
    reissue_valid = 0;
    own_handle = OwnBase;
    foreach (pend_rd_addr[c]) pend_rd_addr[c] = '0;
    sb_next = 0;
    fences_done = 0;
    gc_taken_back = 0;
    reissue_pending = 0;
    drain_seen = 0;
    gc_traffic = 0;
    auto_pass = 0;
    held_valid = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    wait (init_done);
    @(posedge clk);
    if (test_name == "flush") test_flush();
    else if (test_name == "gc_request") test_gc_request();
    else if (test_name == "gc_durable") test_gc_durable();
    else fail($sformatf("unknown test %s", test_name));
    repeat (50) @(posedge clk);
    if (reissue_pending) fail("re-issue still open at the end");
    $display("fences %0d lost %p swapped to lost %0d GC units taken back %0d cycles %0d",
             fences_done, fence_lost, lost_from.size(), gc_taken_back, cycle);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    #1;
    while (cycle < Watchdog) @(posedge clk);
    $display("ERROR: watchdog at cycle %0d: %0d fences done, %0d units swapped to lost", cycle,
             fences_done, lost_from.size());
    $display("TEST FAILED");
    $finish;
  end

endmodule
