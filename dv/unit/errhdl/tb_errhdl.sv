// Error handler unit testbench

`timescale 1ns / 1ps

module tb_errhdl;
  import aqf_pkg::*;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1.5 clk = !clk;

  // DUT ports
  logic                 fail_valid;
  logic                 fail_ready;
  stream_t              fail_stream;
  die_t                 fail_die;
  pending_slot_t        fail_slot;
  superblock_t          fail_superblock;
  page_t                fail_page;
  logic                 fail_summary;
  plane_mask_t          fail_planes;
  logic                 clear_valid;
  logic                 clear_ready;
  stream_t              clear_stream;
  superblock_t          clear_superblock;
  die_t                 clear_die;
  plane_mask_t          clear_planes;
  logic                 clear_table_ok;
  handle_t              clear_handles      [Planes][SummaryHandles];
  logic                 reissue_valid;
  logic                 reissue_ready;
  stream_t              reissue_stream;
  die_t                 reissue_die;
  pending_slot_t        reissue_slot;
  logic                 reissue_done_valid;
  logic                 reissue_done_ready;
  handle_t              reissue_handles    [Planes][SummaryHandles];
  stream_t              query_stream;
  die_t                 query_die;
  superblock_t          query_superblock;
  plane_mask_t          query_planes;
  logic                 query_busy;
  logic                 alloc_map_valid;
  logic                 alloc_map_ready;
  map_req_t             alloc_map;
  logic                 map_req_valid;
  logic                 map_req_ready;
  map_req_t             map_req;
  logic                 map_rsp_valid;
  logic                 map_rsp_ready;
  map_rsp_t             map_rsp;
  logic                 scrub_valid;
  logic                 scrub_ready;
  superblock_t          scrub_superblock;
  die_t                 scrub_die;
  plane_mask_t          scrub_planes;
  handle_t              scrub_handles      [Planes][SummaryHandles];
  logic                 scrub_done;
  logic                 retire_valid;
  logic                 retire_ready;
  retire_t              retire;
  logic                 closed_valid_in;
  logic                 closed_ready_out;
  superblock_t          closed_in;
  logic                 closed_valid;
  logic                 closed_ready;
  superblock_t          closed;
  logic                 erase_fail_valid;
  retire_t              erase_fail;
  logic                 lost_valid;
  pua_t                 lost_pua;
  host_lpn_t            lost_lpn;
  logic                 host_error_valid;
  host_lpn_t            host_error_lpn;
  logic                 log_valid;
  logic                 log_ready;
  err_record_t          log_record;
  logic          [31:0] log_overflow;

  aqf_errhdl u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .fail_valid_i        (fail_valid),
      .fail_ready_o        (fail_ready),
      .fail_stream_i       (fail_stream),
      .fail_die_i          (fail_die),
      .fail_slot_i         (fail_slot),
      .fail_superblock_i   (fail_superblock),
      .fail_page_i         (fail_page),
      .fail_summary_i      (fail_summary),
      .fail_planes_i       (fail_planes),
      .clear_valid_o       (clear_valid),
      .clear_ready_i       (clear_ready),
      .clear_stream_o      (clear_stream),
      .clear_superblock_o  (clear_superblock),
      .clear_die_o         (clear_die),
      .clear_planes_o      (clear_planes),
      .clear_table_ok_i    (clear_table_ok),
      .clear_handles_i     (clear_handles),
      .reissue_valid_o     (reissue_valid),
      .reissue_ready_i     (reissue_ready),
      .reissue_stream_o    (reissue_stream),
      .reissue_die_o       (reissue_die),
      .reissue_slot_o      (reissue_slot),
      .reissue_done_valid_i(reissue_done_valid),
      .reissue_done_ready_o(reissue_done_ready),
      .reissue_handles_i   (reissue_handles),
      .query_stream_o      (query_stream),
      .query_die_o         (query_die),
      .query_superblock_o  (query_superblock),
      .query_planes_o      (query_planes),
      .query_busy_i        (query_busy),
      .alloc_map_valid_i   (alloc_map_valid),
      .alloc_map_ready_o   (alloc_map_ready),
      .alloc_map_i         (alloc_map),
      .map_req_valid_o     (map_req_valid),
      .map_req_ready_i     (map_req_ready),
      .map_req_o           (map_req),
      .map_rsp_valid_i     (map_rsp_valid),
      .map_rsp_ready_o     (map_rsp_ready),
      .map_rsp_i           (map_rsp),
      .scrub_valid_o       (scrub_valid),
      .scrub_ready_i       (scrub_ready),
      .scrub_superblock_o  (scrub_superblock),
      .scrub_die_o         (scrub_die),
      .scrub_planes_o      (scrub_planes),
      .scrub_handles_o     (scrub_handles),
      .scrub_done_i        (scrub_done),
      .retire_valid_o      (retire_valid),
      .retire_ready_i      (retire_ready),
      .retire_o            (retire),
      .closed_valid_i      (closed_valid_in),
      .closed_ready_o      (closed_ready_out),
      .closed_i            (closed_in),
      .closed_valid_o      (closed_valid),
      .closed_ready_i      (closed_ready),
      .closed_o            (closed),
      .erase_fail_valid_i  (erase_fail_valid),
      .erase_fail_i        (erase_fail),
      .lost_valid_i        (lost_valid),
      .lost_pua_i          (lost_pua),
      .lost_lpn_i          (lost_lpn),
      .host_error_valid_i  (host_error_valid),
      .host_error_lpn_i    (host_error_lpn),
      .log_valid_o         (log_valid),
      .log_ready_i         (log_ready),
      .log_o               (log_record),
      .log_overflow_o      (log_overflow)
  );

  int errors;
  int unsigned seed;
  string test_name;

  task automatic check(bit ok, string what);
    if (!ok) begin
      errors++;
      $display("ERROR %0t: %s", $time, what);
    end
  endtask

  // Model of the allocator, GC and block manager sides. Each answers after a
  // random delay; the model keeps the order of events it saw.
  typedef enum int {
    EvClear,
    EvReissue,
    EvDone,
    EvScrub,
    EvRetire
  } event_e;
  event_e      events         [$];
  int          busy_cycles;
  int          swaps_out;
  handle_t     table_handle;
  logic        table_ok;
  err_record_t expected_log   [$];
  retire_t     expected_retire[$];
  logic        in_scrub;
  int          held_closes;
  int          scrub_wait;

  assign alloc_map = '{op: MapCas, lpn: '0, new_entry: '0, expected: '0, ctx: '0};
  assign map_rsp = '0;
  assign erase_fail_valid = 1'b0;
  assign erase_fail = '0;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (clear_valid && clear_ready) events.push_back(EvClear);
      if (reissue_valid && reissue_ready) events.push_back(EvReissue);
      if (reissue_done_valid && reissue_done_ready) begin
        events.push_back(EvDone);
        check(swaps_out == 0 && !alloc_map_valid,
              "re-issue end taken before its swaps were answered");
      end
      if (scrub_valid && scrub_ready) begin
        events.push_back(EvScrub);
        check(!query_busy && swaps_out == 0, "scrub started while the block is busy");
        for (int p = 0; p < Planes; p++) begin
          if (scrub_planes[p]) begin
            check(scrub_handles[p][0] == table_handle + handle_t'(p), $sformatf(
                  "scrub handle of plane %0d", p));
          end
        end
      end
      if (retire_valid && retire_ready) begin
        events.push_back(EvRetire);
        check(expected_retire.size() != 0, "unexpected retire");
        if (expected_retire.size() != 0) begin
          check(retire == expected_retire[0], "retire fields");
          void'(expected_retire.pop_front());
        end
      end
      if (log_valid && log_ready) begin
        check(expected_log.size() != 0, "unexpected log record");
        if (expected_log.size() != 0) begin
          check(log_record == expected_log[0], $sformatf("log record %p", log_record));
          void'(expected_log.pop_front());
        end
      end
      if (closed_valid && closed_ready && closed == fail_superblock) held_closes++;
      if (closed_valid && closed_ready) begin
        check(events.size() == 0 || events[$] == EvRetire || closed != fail_superblock,
              "close passed before retire");
      end
    end
  end

  // Responders
  initial begin
    clear_ready = 0;
    reissue_ready = 0;
    reissue_done_valid = 0;
    scrub_ready = 0;
    scrub_done = 0;
    retire_ready = 0;
    map_req_ready = 0;
    map_rsp_valid = 0;
    alloc_map_valid = 0;
    query_busy = 0;
    log_ready = 0;
    closed_ready = 0;
  end

  always @(posedge clk) begin
    clear_ready   <= clear_valid && !clear_ready && ($urandom_range(0, 3) == 0);
    reissue_ready <= reissue_valid && !reissue_ready && ($urandom_range(0, 2) == 0);
    scrub_ready   <= scrub_valid && !scrub_ready && ($urandom_range(0, 2) == 0);
    retire_ready  <= $urandom_range(0, 1);
    log_ready     <= $urandom_range(0, 3) != 0;
    closed_ready  <= $urandom_range(0, 1);
    map_req_ready <= $urandom_range(0, 1);
    if (reissue_done_valid && reissue_done_ready) reissue_done_valid <= 0;
    else if (events.size() != 0 && events[$] == EvReissue && !alloc_map_valid && $urandom_range(
            0, 7
        ) == 0)
      reissue_done_valid <= 1;
    // Swaps of the re-issued units, all queued before the end is offered
    if (alloc_map_valid && alloc_map_ready) begin
      alloc_map_valid <= 0;
      swaps_out++;
    end else if (!alloc_map_valid && !reissue_done_valid && events.size() != 0 &&
                 events[$] == EvReissue && $urandom_range(
            0, 3
        ) == 0)
      alloc_map_valid <= 1;
    map_rsp_valid <= 0;
    if (swaps_out != 0 && $urandom_range(0, 5) == 0) begin
      map_rsp_valid <= 1;
      swaps_out--;
    end
    query_busy <= busy_cycles != 0;
    if (busy_cycles != 0) busy_cycles--;
    scrub_done <= 0;
    if (scrub_valid && scrub_ready) begin
      in_scrub   <= 1;
      scrub_wait <= $urandom_range(5, 40);
    end else if (in_scrub) begin
      if (scrub_wait == 0) begin
        scrub_done <= 1;
        in_scrub   <= 0;
      end else scrub_wait <= scrub_wait - 1;
    end
  end

  always_comb begin
    for (int p = 0; p < Planes; p++) begin
      for (int i = 0; i < SummaryHandles; i++) begin
        clear_handles[p][i]   = table_handle + handle_t'(p) + handle_t'(i * 16);
        reissue_handles[p][i] = table_handle + handle_t'(p) + handle_t'(i * 16);
      end
    end
    clear_table_ok = table_ok;
  end

  // A close of another superblock passes while one is held
  task automatic other_close(superblock_t sb);
    int waited = 0;
    closed_valid_in = 1;
    closed_in = sb;
    do begin
      @(posedge clk);
      waited++;
    end while (!(closed_valid_in && closed_ready_out) && waited < 1000);
    check(closed_valid && closed == sb, "other superblock's close passed");
    @(negedge clk);
    closed_valid_in = 0;
  endtask

  // One program fail, run through to its retire
  task automatic one_fail(superblock_t sb, die_t die, plane_mask_t planes, logic summary, logic ok);
    table_handle = handle_t'($urandom_range(0, 4000)) * 4;
    table_ok     = ok;
    busy_cycles  = $urandom_range(0, 60);
    events.delete();
    held_closes = 0;
    expected_log.push_back('{kind: ErrProgramFail, die: die, planes: planes, block: sb,
                           page: page_t'(3), lpn: '0});
    if (!ok && !summary) begin
      expected_log.push_back('{kind: ErrSummaryLost, die: die, planes: planes, block: sb,
                             page: page_t'(SummaryPage), lpn: '0});
    end
    expected_retire.push_back('{superblock: sb, die: die, planes: planes});
    @(negedge clk);
    fail_valid      = 1;
    fail_stream     = stream_t'(StreamHot);
    fail_die        = die;
    fail_slot       = pending_slot_t'($urandom_range(0, 3));
    fail_superblock = sb;
    fail_page       = page_t'(3);
    fail_summary    = summary;
    fail_planes     = planes;
    do @(posedge clk); while (!fail_ready);
    @(negedge clk);
    fail_valid = 0;
    // The superblock closes only after the fail is taken, because the failed
    // program counts as ended only once its units are re-issued
    repeat ($urandom_range(0, 20)) @(negedge clk);
    closed_valid_in = 1;
    closed_in       = sb;
    // The close is taken at once and held until the retire
    fork
      begin
        do @(posedge clk); while (!closed_ready_out);
        @(negedge clk);
        closed_valid_in = 0;
        other_close(superblock_t'(sb + 1));
      end
      begin
        while (!(events.size() != 0 && events[$] == EvRetire)) @(posedge clk);
      end
    join
    while (held_closes == 0) @(posedge clk);
    @(negedge clk);
    check(held_closes == 1, "held close sent once");
    // Sequence: clear, re-issue, done, then scrub unless the summary is lost
    check(events[0] == EvClear && events[1] == EvReissue && events[2] == EvDone, $sformatf(
          "clear, re-issue and done order: %p", events));
    if (ok || summary) check(events[3] == EvScrub && events[4] == EvRetire, "scrub then retire");
    else check(events[3] == EvRetire, "retire without scrub");
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "directed";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    fail_valid = 0;
    closed_valid_in = 0;
    closed_in = '0;
    lost_valid = 0;
    lost_pua = '0;
    lost_lpn = '0;
    host_error_valid = 0;
    host_error_lpn = '0;
    in_scrub = 0;
    scrub_wait = 0;
    swaps_out = 0;
    rst_n = 0;
    repeat (5) @(posedge clk);
    rst_n = 1;
    $display("test %s seed %0d", test_name, seed);
    if (test_name == "directed") begin
      one_fail(superblock_t'(3), die_t'(1), plane_mask_t'(1), 1'b0, 1'b1);
      one_fail(superblock_t'(5), die_t'(2), plane_mask_t'(2), 1'b1, 1'b0);
      one_fail(superblock_t'(7), die_t'(0), plane_mask_t'(3), 1'b0, 1'b0);
    end else begin
      for (int n = 0; n < 40; n++) begin
        one_fail(superblock_t'($urandom_range(0, Superblocks - 1)), die_t'($urandom_range(
                 0, Dies - 1)), plane_mask_t'($urandom_range(1, (1 << Planes) - 1)),
                 1'($urandom_range(0, 1)), 1'($urandom_range(0, 1)));
      end
    end
    // GC lost units: logged in order
    for (int n = 0; n < 3; n++) begin
      @(negedge clk);
      lost_valid = 1;
      lost_pua   = pua_t'($urandom);
      lost_lpn   = $urandom;
      expected_log.push_back('{kind: ErrGcLost, die: lost_pua.die,
                             planes: plane_mask_t'(1) << lost_pua.plane,
                             block: lost_pua.superblock, page: lost_pua.page, lpn: lost_lpn});
      @(negedge clk);
      lost_valid = 0;
      repeat (10) @(posedge clk);
    end
    // Uncorrectable host reads: logged with their LPN only
    for (int n = 0; n < 3; n++) begin
      @(negedge clk);
      host_error_valid = 1;
      host_error_lpn   = $urandom;
      expected_log.push_back('{kind: ErrHostUncorrectable, die: '0, planes: '0, block: '0,
                             page: '0, lpn: host_error_lpn});
      @(negedge clk);
      host_error_valid = 0;
      repeat (10) @(posedge clk);
    end
    repeat (200) @(posedge clk);
    check(expected_log.size() == 0, $sformatf("%0d log records missing", expected_log.size()));
    check(expected_retire.size() == 0, "retire missing");
    check(log_overflow == 0, "log overflow without pressure");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  // Watchdog
  initial begin
    repeat (400000) @(posedge clk);
    $display("ERROR watchdog");
    $display("TEST FAILED");
    $finish;
  end

endmodule
