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
  logic                 fail_defer;
  logic                 clear_valid;
  logic                 clear_ready;
  stream_t              clear_stream;
  superblock_t          clear_superblock;
  die_t                 clear_die;
  plane_mask_t          clear_planes;
  logic                 clear_table_ok;
  handle_t              clear_handles      [Planes][SummaryHandles];
  page_t                clear_extent;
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
  logic                 take_valid;
  logic                 take_ready;
  stream_t              take_stream;
  die_t                 take_die;
  superblock_t          take_superblock;
  plane_mask_t          take_planes;
  logic                 take_done_valid;
  logic                 take_done_ready;
  logic                 take_summary;
  handle_t              take_handles       [Planes][SummaryHandles];
  logic                 map_err_valid;
  logic                 map_err_ready;
  err_record_t          map_err;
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
  page_t                scrub_pages        [Planes];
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
  read_place_t          host_error_place;
  logic                 log_valid;
  logic                 log_ready;
  err_record_t          log_record;
  logic          [31:0] log_overflow;
  logic                 idle;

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
      .fail_defer_o        (fail_defer),
      .clear_valid_o       (clear_valid),
      .clear_ready_i       (clear_ready),
      .clear_stream_o      (clear_stream),
      .clear_superblock_o  (clear_superblock),
      .clear_die_o         (clear_die),
      .clear_planes_o      (clear_planes),
      .clear_table_ok_i    (clear_table_ok),
      .clear_handles_i     (clear_handles),
      .clear_extent_i      (clear_extent),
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
      .take_valid_o        (take_valid),
      .take_ready_i        (take_ready),
      .take_stream_o       (take_stream),
      .take_die_o          (take_die),
      .take_superblock_o   (take_superblock),
      .take_planes_o       (take_planes),
      .take_done_valid_i   (take_done_valid),
      .take_done_ready_o   (take_done_ready),
      .take_summary_i      (take_summary),
      .take_handles_i      (take_handles),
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
      .scrub_pages_o       (scrub_pages),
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
      .host_error_place_i  (host_error_place),
      .map_err_valid_i     (map_err_valid),
      .map_err_ready_o     (map_err_ready),
      .map_err_i           (map_err),
      .log_valid_o         (log_valid),
      .log_ready_i         (log_ready),
      .log_o               (log_record),
      .log_overflow_o      (log_overflow),
      .idle_o              (idle)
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

  // Scenario model. Fails are offered in order, as by the allocator's fail
  // queue, and each must be taken at once, whatever the fails before it are
  // doing. Clears follow in the order of the fails, each right after the
  // one before it. Re-issues and takeovers run one fail at a time, in the
  // same order, and a fail's re-issue comes only after its own clear. The
  // failed slot of a fail keeps its block busy until its re-issue ends, so a
  // block can only go quiet once every fail of it was taken. A late fail is
  // offered only once a scrub runs and opens a block of its own. The scrub
  // then ends only after the late fail's re-issue, as the scrub of a map
  // block waits for the map engine. In some scenarios every takeover end
  // waits until the last fail has been cleared, as a takeover waits for the
  // programs still queued at a busy die.
  typedef struct {
    superblock_t   sb;
    die_t          die;
    stream_t       stream;
    pending_slot_t slot;
    plane_mask_t   planes;
    logic          summary;
    logic          ok;
    logic          take_summary;
    bit            late;
    int            block;
  } fail_t;

  typedef struct {
    superblock_t sb;
    die_t        die;
    plane_mask_t planes;
    plane_mask_t have;
    handle_t     handles  [Planes][SummaryHandles];
    page_t       pages    [Planes];
    int          busy_until;
    bit          scrubbed;
    bit          retired;
  } block_t;

  fail_t       fails         [$];
  bit          reissued      [$];
  block_t      blocks        [$];
  err_record_t expected_log  [$];
  superblock_t close_sbs     [$];
  int          presented;
  int          taken;
  int          cleared;
  int          offer_wait;
  bit          take_waits;
  int          take_wait_start;
  int          stage_fail;
  int          stage_step;
  int          swaps_to_issue;
  int          swaps_out;
  int          cycle;
  int          handle_base;
  bit          in_scrub;
  int          scrub_wait;
  bit          log_stall;
  int          closes_out;
  superblock_t other_sb;
  bit          other_seen;

  function automatic handle_t handle_of(int fail, int source, int plane, int index);
    return handle_t'(handle_base + fail * 64 + source * 16 + plane * 4 + index);
  endfunction

  // The oldest block of a die and superblock that is not retired yet
  function automatic int block_of(superblock_t sb, die_t die);
    foreach (blocks[b])
      if (blocks[b].sb == sb && blocks[b].die == die && !blocks[b].retired) return b;
    foreach (blocks[b]) if (blocks[b].sb == sb && blocks[b].die == die) return b;
    return -1;
  endfunction

  function automatic int last_block_of(superblock_t sb, die_t die);
    for (int b = blocks.size() - 1; b >= 0; b--)
      if (blocks[b].sb == sb && blocks[b].die == die) return b;
    return -1;
  endfunction

  function automatic bit late_fail_waiting();
    foreach (fails[f]) if (fails[f].late && !reissued[f]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit block_busy(int b);
    if (b < 0) return 1'b0;
    if (cycle < blocks[b].busy_until) return 1'b1;
    foreach (fails[f]) if (fails[f].block == b && !reissued[f]) return 1'b1;
    return 1'b0;
  endfunction

  // Expected results of a scenario, from the fails alone. A plane's summary
  // handles come from the table (ok, not a summary program), from the failed
  // summary program, or from a summary program taken over, in that order of
  // events, and a takeover never replaces handles already held.
  task automatic predict();
    blocks.delete();
    foreach (fails[f]) begin
      int b = fails[f].late ? -1 : last_block_of(fails[f].sb, fails[f].die);
      expected_log.push_back('{kind: ErrProgramFail, die: fails[f].die, planes: fails[f].planes,
                             block: fails[f].sb, page: page_t'(3 * f), lpn: UnknownLpn});
      if (b < 0) begin
        block_t fresh;
        fresh.sb = fails[f].sb;
        fresh.die = fails[f].die;
        fresh.planes = '0;
        fresh.have = '0;
        fresh.busy_until = cycle + $urandom_range(0, 60);
        fresh.scrubbed = 0;
        fresh.retired = 0;
        blocks.push_back(fresh);
        b = blocks.size() - 1;
      end
      fails[f].block = b;
      blocks[b].planes |= fails[f].planes;
      for (int p = 0; p < Planes; p++) begin
        if (!fails[f].planes[p]) continue;
        for (int i = 0; i < SummaryHandles; i++) begin
          if (!fails[f].summary && fails[f].ok) blocks[b].handles[p][i] = handle_of(f, 0, p, i);
          if (fails[f].summary) blocks[b].handles[p][i] = handle_of(f, 1, p, i);
          if (!(blocks[b].have[p] || (!fails[f].summary && fails[f].ok) || fails[f].summary) &&
              fails[f].take_summary)
            blocks[b].handles[p][i] = handle_of(f, 2, p, i);
        end
        // The scrub ends where the handles' source says the placed word
        // lines end: the clear's extent, or the whole block for a summary
        if (!fails[f].summary && fails[f].ok) blocks[b].pages[p] = extent_of(f);
        if (fails[f].summary) blocks[b].pages[p] = page_t'(SummaryPage);
        if (!(blocks[b].have[p] || (!fails[f].summary && fails[f].ok) || fails[f].summary) &&
            fails[f].take_summary)
          blocks[b].pages[p] = page_t'(SummaryPage);
      end
      if (fails[f].summary || fails[f].ok || fails[f].take_summary)
        blocks[b].have |= fails[f].planes;
    end
    foreach (blocks[b]) begin
      if ((blocks[b].planes & ~blocks[b].have) != '0)
        expected_log.push_back('{kind: ErrSummaryLost, die: blocks[b].die,
                               planes: blocks[b].planes & ~blocks[b].have, block: blocks[b].sb,
                               page: page_t'(SummaryPage), lpn: UnknownLpn});
    end
  endtask

  // A block is in hand from the take of its first fail until its retire
  function automatic bit in_hand();
    if (in_scrub) return 1'b1;
    for (int f = 0; f < presented && f < fails.size(); f++) begin
      int b = fails[f].block;
      if (b >= 0 && !blocks[b].retired) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Stage checks on every handshake
  always_ff @(posedge clk) begin
    if (rst_n) begin
      check(!(idle && in_hand()), "error handler idle with a failed block in hand");
      check(!(idle && fail_valid), "error handler idle with a fail offered");
      if (fail_valid && fail_ready) check(!fail_defer, "fail handed back while the table had room");
      check(offer_wait < 4, $sformatf("fail %0d offered for %0d cycles and not taken", presented,
                                      offer_wait));
      check(cleared >= taken || clear_valid, $sformatf(
            "clear of fail %0d held back", cleared));
      if (clear_valid && clear_ready) begin
        check(cleared < taken, "clear of a fail not taken");
        if (cleared < taken)
          check(clear_stream == fails[cleared].stream && clear_superblock == fails[cleared].sb &&
                clear_die == fails[cleared].die && clear_planes == fails[cleared].planes,
                $sformatf("clear fields of fail %0d", cleared));
      end
      if (reissue_valid && reissue_ready) begin
        check(stage_step == 5, "re-issue before the takeover end of the fail before");
        check(stage_fail + 1 < cleared, $sformatf("re-issue of fail %0d before its clear",
                                                  stage_fail + 1));
        if (stage_fail + 1 < fails.size())
          check(reissue_stream == fails[stage_fail+1].stream &&
                reissue_die == fails[stage_fail+1].die &&
                reissue_slot == fails[stage_fail+1].slot, "re-issue fields");
      end
      if (reissue_done_valid && reissue_done_ready) begin
        check(stage_step == 2, "re-issue end out of order");
        check(swaps_out == 0 && !alloc_map_valid,
              "re-issue end taken before its swaps were answered");
      end
      if (take_valid && take_ready) begin
        check(stage_step == 3, "takeover out of order");
        check(take_stream == fails[stage_fail].stream && take_superblock == fails[stage_fail].sb &&
              take_die == fails[stage_fail].die && take_planes == fails[stage_fail].planes,
              "takeover fields");
      end
      if (take_done_valid && take_done_ready) begin
        check(stage_step == 4, "takeover end out of order");
        check(swaps_out == 0 && !alloc_map_valid,
              "takeover end taken before its swaps were answered");
      end
      if (scrub_valid && scrub_ready) begin
        int b;
        b = block_of(scrub_superblock, scrub_die);
        check(b >= 0, "scrub of an unknown block");
        if (b >= 0) begin
          // Swaps out at the scrub belong to the fail in the re-issue or
          // takeover, which may be of another block
          check(!block_busy(b), "scrub started while the block is busy");
          check(swaps_out == 0 || (stage_fail >= 0 && fails[stage_fail].block != b),
                "scrub started before the block's swaps were answered");
          check(!blocks[b].scrubbed, "block scrubbed twice");
          check(scrub_planes == blocks[b].have, $sformatf("scrub planes %b, expected %b",
                                                          scrub_planes, blocks[b].have));
          for (int p = 0; p < Planes; p++) begin
            if (blocks[b].have[p])
              check(scrub_pages[p] == blocks[b].pages[p], $sformatf(
                    "scrub page of plane %0d: %0d, expected %0d", p, scrub_pages[p],
                    blocks[b].pages[p]));
            for (int i = 0; i < SummaryHandles; i++) begin
              if (blocks[b].have[p])
                check(scrub_handles[p][i] == blocks[b].handles[p][i], $sformatf(
                      "scrub handle %0d of plane %0d: %0d, expected %0d", i, p,
                      scrub_handles[p][i], blocks[b].handles[p][i]));
            end
          end
          blocks[b].scrubbed = 1;
        end
      end
      if (retire_valid && retire_ready) begin
        int b;
        b = block_of(retire.superblock, retire.die);
        check(b >= 0 && !blocks[b].retired, "unexpected retire");
        if (b >= 0) begin
          check(!block_busy(b), "retire of a busy block");
          check(retire.planes == blocks[b].planes, $sformatf("retire planes %b, expected %b",
                                                             retire.planes, blocks[b].planes));
          check(blocks[b].scrubbed == (blocks[b].have != '0), "scrub before retire");
          blocks[b].retired = 1;
        end
      end
      if (log_valid && log_ready) begin
        int found;
        found = -1;
        foreach (expected_log[k]) if (found < 0 && expected_log[k].kind == log_record.kind) found = k;
        check(found >= 0, $sformatf("unexpected log record %p", log_record));
        if (found >= 0) begin
          check(log_record == expected_log[found], $sformatf("log record %p, expected %p",
                                                             log_record, expected_log[found]));
          expected_log.delete(found);
        end
      end
      if (closed_valid && closed_ready) begin
        closes_out++;
        if (closed == other_sb) other_seen = 1;
        foreach (blocks[b]) begin
          if (blocks[b].sb == closed)
            check(blocks[b].retired, "close passed before the retire of its block");
        end
      end
    end
  end

  // Stage progress, kept apart from the checks so both see the same step
  always @(posedge clk) begin
    if (rst_n) begin
      offer_wait <= (fail_valid && !fail_ready) ? offer_wait + 1 : 0;
      if (fail_valid && fail_ready) taken <= taken + 1;
      if (clear_valid && clear_ready) cleared <= cleared + 1;
      if (reissue_valid && reissue_ready) begin
        stage_fail     <= stage_fail + 1;
        stage_step     <= 2;
        swaps_to_issue <= $urandom_range(0, 3);
      end
      if (reissue_done_valid && reissue_done_ready) begin
        stage_step <= 3;
        reissued[stage_fail] = 1;
      end
      if (take_valid && take_ready) begin
        stage_step      <= 4;
        swaps_to_issue  <= $urandom_range(0, 2);
        take_wait_start <= cycle;
      end
      if (take_done_valid && take_done_ready) stage_step <= 5;
    end
  end

  // Responders
  initial begin
    clear_ready = 0;
    reissue_ready = 0;
    reissue_done_valid = 0;
    take_ready = 0;
    take_done_valid = 0;
    scrub_ready = 0;
    scrub_done = 0;
    retire_ready = 0;
    map_req_ready = 0;
    map_rsp_valid = 0;
    alloc_map_valid = 0;
    log_ready = 0;
    closed_ready = 0;
  end

  always @(posedge clk) begin
    cycle++;
    clear_ready   <= clear_valid && !clear_ready && ($urandom_range(0, 3) == 0);
    reissue_ready <= reissue_valid && !reissue_ready && ($urandom_range(0, 2) == 0);
    take_ready    <= take_valid && !take_ready && ($urandom_range(0, 2) == 0);
    scrub_ready   <= scrub_valid && !scrub_ready && ($urandom_range(0, 2) == 0);
    retire_ready  <= $urandom_range(0, 1);
    log_ready     <= !log_stall && ($urandom_range(0, 3) != 0);
    closed_ready  <= $urandom_range(0, 1);
    map_req_ready <= $urandom_range(0, 1);

    // Ends are offered once every swap of the step has left
    if (reissue_done_valid && reissue_done_ready) reissue_done_valid <= 0;
    else if (stage_step == 2 && swaps_to_issue == 0 && !alloc_map_valid &&
             $urandom_range(0, 7) == 0)
      reissue_done_valid <= 1;
    if (take_done_valid && take_done_ready) take_done_valid <= 0;
    else if (stage_step == 4 && swaps_to_issue == 0 && !alloc_map_valid &&
             !(take_waits && cleared < fails.size() && cycle - take_wait_start < 1000) &&
             $urandom_range(0, 7) == 0)
      take_done_valid <= 1;

    if (alloc_map_valid && alloc_map_ready) begin
      alloc_map_valid <= 0;
      swaps_out++;
    end else if (!alloc_map_valid && swaps_to_issue != 0 && $urandom_range(0, 3) == 0) begin
      alloc_map_valid <= 1;
      swaps_to_issue  <= swaps_to_issue - 1;
    end
    map_rsp_valid <= 0;
    if (swaps_out != 0 && $urandom_range(0, 5) == 0) begin
      map_rsp_valid <= 1;
      swaps_out--;
    end

    scrub_done <= 0;
    if (scrub_valid && scrub_ready) begin
      in_scrub   <= 1;
      scrub_wait <= $urandom_range(5, 40);
    end else if (in_scrub) begin
      if (scrub_wait == 0 && !late_fail_waiting()) begin
        scrub_done <= 1;
        in_scrub   <= 0;
      end else if (scrub_wait != 0) scrub_wait <= scrub_wait - 1;
    end
  end

  // Combinational answers, set between clock edges from the current fail
  // Combinational answers, set between clock edges from the fail in the
  // clear and the fail in the re-issue or takeover
  always @(negedge clk) begin
    int c;
    int f;
    c = (cleared < fails.size()) ? cleared : 0;
    f = (stage_fail < 0) ? 0 : stage_fail;
    query_busy = block_busy(block_of(query_superblock, query_die));
    clear_table_ok = (fails.size() != 0) ? fails[c].ok : 1'b0;
    clear_extent = extent_of(c);
    take_summary = (fails.size() != 0) ? fails[f].take_summary : 1'b0;
    for (int p = 0; p < Planes; p++) begin
      for (int i = 0; i < SummaryHandles; i++) begin
        clear_handles[p][i]   = handle_of(c, 0, p, i);
        reissue_handles[p][i] = handle_of(f, 1, p, i);
        take_handles[p][i]    = handle_of(f, 2, p, i);
      end
    end
  end

  // One scenario: offer the fails in order, then the closes of their
  // superblocks and of one other, and wait until every block is retired
  task automatic run_scenario();
    int waited = 0;
    bit all_done;
    handle_base = $urandom_range(0, 1000) * 256;
    reissued.delete();
    foreach (fails[f]) begin
      reissued.push_back(0);
      fails[f].stream = stream_t'(int'(fails[f].sb) % Streams);
      fails[f].slot = pending_slot_t'($urandom_range(0, PendingSlots - 1));
    end
    predict();
    presented  = 0;
    taken      = 0;
    cleared    = 0;
    stage_fail = -1;
    stage_step = 5;
    closes_out = 0;
    other_seen = 0;
    close_sbs.delete();
    foreach (blocks[b]) begin
      bit seen = 0;
      foreach (close_sbs[c]) if (close_sbs[c] == blocks[b].sb) seen = 1;
      if (!seen) close_sbs.push_back(blocks[b].sb);
    end
    other_sb = superblock_t'(Superblocks - 1);
    while (presented < fails.size()) begin
      @(negedge clk);
      if (fails[presented].late) begin
        while (!in_scrub && waited < 20000) begin
          @(negedge clk);
          waited++;
        end
        check(in_scrub, "no scrub started before a late fail");
      end
      fail_valid      = 1;
      fail_stream     = fails[presented].stream;
      fail_die        = fails[presented].die;
      fail_slot       = fails[presented].slot;
      fail_superblock = fails[presented].sb;
      fail_page       = page_t'(3 * presented);
      fail_summary    = fails[presented].summary;
      fail_planes     = fails[presented].planes;
      do @(posedge clk); while (!fail_ready);
      @(negedge clk);
      fail_valid = 0;
      presented++;
      repeat ($urandom_range(0, 6)) @(negedge clk);
    end
    close_sbs.push_back(other_sb);
    close_sbs.shuffle();
    foreach (close_sbs[c]) begin
      @(negedge clk);
      closed_valid_in = 1;
      closed_in = close_sbs[c];
      do @(posedge clk); while (!closed_ready_out);
      @(negedge clk);
      closed_valid_in = 0;
    end
    do begin
      @(posedge clk);
      waited++;
      all_done = (closes_out == close_sbs.size()) && !in_scrub;
      foreach (blocks[b]) if (!blocks[b].retired) all_done = 0;
    end while (!all_done && waited < 20000);
    check(all_done, $sformatf("scenario did not finish: %0d of %0d closes out", closes_out,
                              close_sbs.size()));
    repeat (2) @(posedge clk);
    check(idle, "error handler not idle after every block was retired");
    check(other_seen, "close of another superblock passed");
    fails.delete();
    take_waits = 0;
  endtask

  // Placed extent that the allocator's clear gives with fail f's handles
  function automatic page_t extent_of(int f);
    int page = PagesPerWordline * ((f % 5) + 1);
    return page_t'((page > SummaryPage) ? SummaryPage : page);
  endfunction

  function automatic fail_t make_fail(int sb, int die, int planes, bit summary, bit ok,
                                      bit take_summary);
    fail_t f;
    f.sb = superblock_t'(sb);
    f.die = die_t'(die);
    f.planes = plane_mask_t'(planes);
    f.summary = summary;
    f.ok = ok && !summary;
    f.take_summary = take_summary && !summary && !ok;
    f.late = 0;
    f.block = -1;
    return f;
  endfunction

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "directed";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    fail_valid = 0;
    closed_valid_in = 0;
    closed_in = '0;
    lost_valid = 0;
    lost_pua = '0;
    lost_lpn = '0;
    host_error_valid = 0;
    host_error_lpn = '0;
    host_error_place = '0;
    map_err_valid = 0;
    map_err = '0;
    in_scrub = 0;
    scrub_wait = 0;
    swaps_out = 0;
    swaps_to_issue = 0;
    log_stall = 0;
    stage_fail = -1;
    stage_step = 5;
    taken = 0;
    cleared = 0;
    offer_wait = 0;
    take_waits = 0;
    take_wait_start = 0;
    rst_n = 0;
    repeat (5) @(posedge clk);
    rst_n = 1;
    $display("test %s seed %0d", test_name, seed);
    if (test_name == "directed") begin
      // Table handles, a failed summary program, a lost summary
      fails.push_back(make_fail(3, 1, 1, 0, 1, 0));
      run_scenario();
      fails.push_back(make_fail(5, 2, 2, 1, 0, 0));
      run_scenario();
      fails.push_back(make_fail(7, 0, 3, 0, 0, 0));
      run_scenario();
      // Fail after the summary program was placed, handles from the takeover
      fails.push_back(make_fail(9, 1, 1, 0, 0, 1));
      run_scenario();
      // Second fail of a block queued behind a fail of another block
      fails.push_back(make_fail(11, 0, 1, 0, 1, 0));
      fails.push_back(make_fail(12, 1, 1, 0, 1, 0));
      fails.push_back(make_fail(11, 0, 2, 0, 0, 1));
      run_scenario();
      // Two blocks of one superblock, and a repeated fail of one plane
      fails.push_back(make_fail(13, 0, 1, 0, 1, 0));
      fails.push_back(make_fail(13, 1, 2, 0, 0, 1));
      fails.push_back(make_fail(13, 0, 1, 0, 0, 1));
      run_scenario();
      // A fail of a block under scrub, whose re-issue the scrub waits for
      begin
        fail_t late = make_fail(15, 1, 2, 0, 1, 0);
        late.late = 1;
        fails.push_back(make_fail(15, 1, 1, 0, 1, 0));
        fails.push_back(late);
        run_scenario();
      end
      // Fails of other blocks and of the same block while a takeover waits
      take_waits = 1;
      fails.push_back(make_fail(17, 0, 1, 0, 1, 0));
      fails.push_back(make_fail(18, 1, 2, 0, 1, 0));
      fails.push_back(make_fail(17, 0, 2, 0, 1, 0));
      fails.push_back(make_fail(19, 1, 3, 0, 0, 1));
      run_scenario();
    end else begin
      for (int n = 0; n < 60; n++) begin
        // Locals of a block in an initial process are static, so they are
        // assigned here rather than initialized, which would happen once
        int count;
        count = $urandom_range(1, 4);
        take_waits = ($urandom_range(0, 2) == 0);
        repeat (count) begin
          fail_t f;
          // The allocator always holds the summary of a block that failed
          // above its first word line, in its table or in a program taken
          // over, so only a fail on page 0 can find no summary
          f = make_fail($urandom_range(0, 2), $urandom_range(0, 1),
                        $urandom_range(1, (1 << Planes) - 1), $urandom_range(0, 3) == 0,
                        $urandom_range(0, 1), $urandom_range(0, 1));
          // Once a block's summary program is placed, its table handles are
          // gone and it has no summary program left to fail
          foreach (fails[k]) begin
            if (fails[k].sb == f.sb && fails[k].die == f.die && !fails[k].ok) begin
              f.ok = 1'b0;
              f.summary = 1'b0;
            end
          end
          if (fails.size() != 0 && !f.summary && !f.ok) f.take_summary = 1'b1;
          fails.push_back(f);
        end
        run_scenario();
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

    // Uncorrectable host reads: logged with the LPN and where its unit was read
    for (int n = 0; n < 3; n++) begin
      @(negedge clk);
      host_error_valid = 1;
      host_error_lpn   = $urandom;
      host_error_place = read_place_t'($urandom);
      expected_log.push_back('{kind: ErrHostUncorrectable, die: host_error_place.die, planes: '0,
                             block: host_error_place.block, page: host_error_place.page,
                             lpn: host_error_lpn});
      @(negedge clk);
      host_error_valid = 0;
      repeat (10) @(posedge clk);
    end

    // Map errors against a stalled log: the stream waits and nothing is lost
    log_stall = 1;
    fork
      begin
        repeat (300) @(posedge clk);
        log_stall = 0;
      end
    join_none
    for (int n = 0; n < 14; n++) begin
      err_record_t record;
      record = '{kind: ($urandom_range(0, 1) != 0) ? ErrMapRead : ErrMapWrite, die: '0,
                 planes: '0, block: '0, page: '0, lpn: $urandom};
      @(negedge clk);
      map_err_valid = 1;
      map_err = record;
      expected_log.push_back(record);
      do @(posedge clk); while (!map_err_ready);
      @(negedge clk);
      map_err_valid = 0;
    end
    check(!log_stall, "map records taken beyond the log's room while it was stalled");

    // Map errors beside GC lost pulses
    for (int n = 0; n < 6; n++) begin
      @(negedge clk);
      map_err_valid = 1;
      map_err = '{kind: ErrMapRead, die: '0, planes: '0, block: '0, page: '0, lpn: $urandom};
      expected_log.push_back(map_err);
      lost_valid = 1;
      lost_pua   = pua_t'($urandom);
      lost_lpn   = $urandom;
      expected_log.push_back('{kind: ErrGcLost, die: lost_pua.die,
                             planes: plane_mask_t'(1) << lost_pua.plane,
                             block: lost_pua.superblock, page: lost_pua.page, lpn: lost_lpn});
      @(posedge clk);
      if (!map_err_ready) begin
        @(negedge clk);
        lost_valid = 0;
        do @(posedge clk); while (!map_err_ready);
      end
      @(negedge clk);
      lost_valid = 0;
      map_err_valid = 0;
      repeat (8) @(posedge clk);
    end

    repeat (300) @(posedge clk);
    check(expected_log.size() == 0, $sformatf("%0d log records missing", expected_log.size()));
    check(log_overflow == 0, "log overflow without pressure");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  // Watchdog
  initial begin
    repeat (2000000) @(posedge clk);
    $display("ERROR watchdog");
    $display("TEST FAILED");
    $finish;
  end

endmodule
