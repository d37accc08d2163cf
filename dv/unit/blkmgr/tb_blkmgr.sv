// Block manager unit testbench

module tb_blkmgr;
  import aqf_pkg::*;
  import aqf_blkmgr_pkg::*;

  localparam int unsigned Lpns = 160;
  localparam int unsigned MaxCycles = 400000;
  localparam int unsigned FinishWindow = 24;
  localparam int unsigned Blocks = BlocksPerSuperblock;
  // Free superblocks above the reserve that a wear victim needs
  localparam int WearBand = VariantC ? 4 : 3;

  // Inputs and outputs of the block manager
  logic              clk;
  logic              rst_n;
  cfg_t              cfg;
  logic              fatal;
  logic              init_done;
  logic              format_start;
  logic              format_erase;
  logic              format_busy;
  logic              formatted;
  logic              closed_any;
  bit                ref_formatted;
  logic              change_valid;
  logic              change_ready;
  map_change_t       change;
  logic              sb_req_valid;
  logic              sb_req_ready;
  stream_t           sb_req_stream;
  logic              sb_grant_valid;
  logic              sb_grant_ready;
  sb_grant_t         sb_grant;
  logic              sb_closed_valid;
  logic              sb_closed_ready;
  superblock_t       sb_closed;
  superblock_count_t free_count;
  erase_count_t      erase_min;
  erase_count_t      erase_max;
  logic              victim_req_valid;
  logic              victim_req_ready;
  logic              victim_valid;
  logic              victim_ready;
  victim_t           victim;
  logic              erase_req_valid;
  logic              erase_req_ready;
  superblock_t       erase_req;
  logic              erase_done_valid;
  logic              erase_done_ready;
  erase_done_t       erase_done;
  logic              erase_refused;
  logic              die_req_valid;
  logic              die_req_ready;
  die_req_t          die_req;
  logic              die_cpl_valid;
  logic              die_cpl_ready;
  die_cpl_t          die_cpl;
  logic              retire_valid;
  logic              retire_ready;
  retire_t           retire;
  logic              tbl_req_valid;
  logic              tbl_req_ready;
  tbl_req_t          tbl_req;
  logic              tbl_rsp_valid;
  tbl_rsp_t          tbl_rsp;

  aqf_blkmgr dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .cfg_i             (cfg),
      .fatal_i           (fatal),
      .init_done_o       (init_done),
      .format_start_i    (format_start),
      .format_erase_i    (format_erase),
      .format_busy_o     (format_busy),
      .formatted_o       (formatted),
      .change_valid_i    (change_valid),
      .change_ready_o    (change_ready),
      .change_i          (change),
      .sb_req_valid_i    (sb_req_valid),
      .sb_req_ready_o    (sb_req_ready),
      .sb_req_stream_i   (sb_req_stream),
      .sb_grant_valid_o  (sb_grant_valid),
      .sb_grant_ready_i  (sb_grant_ready),
      .sb_grant_o        (sb_grant),
      .sb_closed_valid_i (sb_closed_valid),
      .sb_closed_ready_o (sb_closed_ready),
      .sb_closed_i       (sb_closed),
      .free_count_o      (free_count),
      .erase_min_o       (erase_min),
      .erase_max_o       (erase_max),
      .closed_any_o      (closed_any),
      .victim_req_valid_i(victim_req_valid),
      .victim_req_ready_o(victim_req_ready),
      .victim_valid_o    (victim_valid),
      .victim_ready_i    (victim_ready),
      .victim_o          (victim),
      // The map victim context has its own bench (tb_blkmgr_map)
      .map_victim_req_valid_i(1'b0),
      .map_victim_req_ready_o(),
      .map_victim_valid_o(),
      .map_victim_ready_i(1'b1),
      .map_victim_o(),
      .map_victim_zero_o(),
      .map_closed_count_o(),
      .erase_req_valid_i (erase_req_valid),
      .erase_req_ready_o (erase_req_ready),
      .erase_req_i       (erase_req),
      .erase_done_valid_o(erase_done_valid),
      .erase_done_ready_i(erase_done_ready),
      .erase_done_o      (erase_done),
      .erase_refused_o   (erase_refused),
      .die_req_valid_o   (die_req_valid),
      .die_req_ready_i   (die_req_ready),
      .die_req_o         (die_req),
      .die_cpl_valid_i   (die_cpl_valid),
      .die_cpl_ready_o   (die_cpl_ready),
      .die_cpl_i         (die_cpl),
      .retire_valid_i    (retire_valid),
      .retire_ready_o    (retire_ready),
      .retire_i          (retire),
      .tbl_req_valid_i   (tbl_req_valid),
      .tbl_req_ready_o   (tbl_req_ready),
      .tbl_req_i         (tbl_req),
      .tbl_rsp_valid_o   (tbl_rsp_valid),
      .tbl_rsp_o         (tbl_rsp)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Reference tables
  int          ref_valid   [Superblocks];
  int          ref_erase   [Superblocks];
  block_mask_t ref_retired [Superblocks];
  sb_state_e   ref_state   [Superblocks];
  int          finish_cycle[Superblocks];
  int          ref_free    [          $];
  int          lpn_sb      [       Lpns];

  // Erases in start order, each with the dies still to complete
  typedef struct {
    int          superblock;
    logic        gc;
    logic [63:0] dies_left;
    logic [63:0] dies_sent;
  } erase_entry_t;
  erase_entry_t erases[$];

  // Die model
  typedef struct {
    int       due;
    int       superblock;
    die_cpl_t cpl;
  } pending_cpl_t;
  int                  cpl_superblock;
  pending_cpl_t        die_pending          [$];
  int                  fail_percent;

  // Expected responses
  erase_done_t         expected_done        [$];
  logic         [31:0] expected_rsp         [$];
  logic                expected_rsp_check   [$];
  string               expected_what        [$];
  int                  expected_refusals;
  int                  refusals;

  // Agent queues
  stream_t             alloc_queue          [$];
  int                  close_queue          [$];
  int                  change_lpn_queue     [$];
  int                  change_target_queue  [$];
  int                  erase_queue          [$];
  tbl_req_t            table_queue          [$];
  retire_t             retire_queue         [$];
  int                  victim_requests;
  int                  open_sbs             [$];
  stream_t             open_streams         [$];

  // Victims received since the last reset, and whether the last one taken was
  // a wear victim
  victim_t             victim_log           [$];
  logic                ref_wear_last;

  // Victim received and not yet erased
  logic                gc_busy;
  int                  gc_victim;
  logic                gc_have_victim;
  logic                gc_erase_sent;

  // Bookkeeping
  int                  cycle;
  int                  errors;
  int                  seed;
  string               test_name;
  logic                random_mode;
  int                  ready_percent;
  int                  grants;
  int                  victims;
  int                  wear_victims;
  int                  changes;
  int                  erases_done;
  int                  table_checks;
  int                  table_skips;
  int                  changes_held;
  int                  change_lpn;
  stream_t             granted_stream;
  int                  change_target;
  logic                format_request;
  logic                request_may_wait;
  logic                die_cpl_taken;
  logic                retire_taken;
  logic                sb_closed_taken;
  logic                sb_req_taken;
  logic                victim_req_taken;
  logic                erase_req_taken;
  logic                change_taken;
  logic                tbl_req_taken;
  logic                format_request_erase;
  int                  longest_change_wait;

  // Pipeline hazards met, counted from the stage B writes of the last two
  // cycles: the same superblock one and two cycles later, a neighbour one
  // cycle later, and a bitmap read one cycle after its write
  int                  hazard_near;
  int                  hazard_far;
  int                  hazard_neighbour;
  int                  hazard_retired;
  logic                write_valid_q   [2];
  int                  write_sb_q      [2];
  logic                retired_write_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_valid_q   <= '{1'b0, 1'b0};
      retired_write_q <= 1'b0;
    end else begin
      if (dut.b_valid && dut.b_op.op != OpSweep) begin
        if (write_valid_q[0] && write_sb_q[0] == int'(dut.b_op.superblock)) hazard_near++;
        if (write_valid_q[1] && write_sb_q[1] == int'(dut.b_op.superblock)) hazard_far++;
        if (write_valid_q[0] && (write_sb_q[0] ^ 1) == int'(dut.b_op.superblock)) begin
          hazard_neighbour++;
        end
        if (retired_write_q && write_sb_q[0] == int'(dut.b_op.superblock) &&
            dut.b_op.op inside {OpGrant, OpTake, OpTableRead, OpTableWrite, OpRetire,
                                OpEraseCheck, OpEraseCompletion, OpFormat}) begin
          hazard_retired++;
        end
      end
      write_valid_q[1] <= write_valid_q[0];
      write_sb_q[1]    <= write_sb_q[0];
      write_valid_q[0] <= dut.record_we;
      write_sb_q[0]    <= int'(dut.b_op.superblock);
      retired_write_q  <= dut.retired_we;
    end
  end

  task automatic fail(string message);
    errors++;
    if (errors < 20) $display("[%0d] ERROR %s", cycle, message);
  endtask

  function automatic int good_blocks(block_mask_t retired);
    int count;
    count = 0;
    for (int block = 0; block < Blocks; block++) begin
      if (!retired[block]) count++;
    end
    return count;
  endfunction

  function automatic plane_mask_t good_planes(block_mask_t retired, int die);
    plane_mask_t planes;
    for (int plane = 0; plane < Planes; plane++) begin
      planes[plane] = !retired[die*Planes+plane];
    end
    return planes;
  endfunction

  function automatic logic [63:0] dies_with_good(block_mask_t retired);
    logic [63:0] dies;
    dies = '0;
    for (int die = 0; die < Dies; die++) begin
      dies[die] = (good_planes(retired, die) != '0);
    end
    return dies;
  endfunction

  function automatic map_entry_t entry_for(int superblock);
    pua_t pua;
    if (superblock < 0) return MapUnmapped;
    if (superblock == Superblocks) return MapLost;
    pua            = pua_t'($urandom);
    pua.superblock = superblock_t'(superblock);
    return pua_to_entry(pua);
  endfunction

  task automatic clear_reference();
    ref_formatted = 1'b0;
    for (int sb = 0; sb < Superblocks; sb++) begin
      ref_valid[sb]    = 0;
      ref_erase[sb]    = 0;
      ref_retired[sb]  = '0;
      ref_state[sb]    = SbRetired;
      finish_cycle[sb] = -1000;
    end
    for (int lpn = 0; lpn < Lpns; lpn++) lpn_sb[lpn] = -1;
    ref_free.delete();
    erases.delete();
    die_pending.delete();
    expected_done.delete();
    expected_rsp.delete();
    expected_rsp_check.delete();
    expected_what.delete();
    alloc_queue.delete();
    close_queue.delete();
    change_lpn_queue.delete();
    change_target_queue.delete();
    erase_queue.delete();
    table_queue.delete();
    retire_queue.delete();
    open_sbs.delete();
    open_streams.delete();
    victim_requests   = 0;
    expected_refusals = 0;
    refusals          = 0;
    gc_busy           = 1'b0;
    gc_have_victim    = 1'b0;
    gc_erase_sent     = 1'b0;
    ref_wear_last     = 1'b0;
    victim_log.delete();
  endtask

  // Erases finish in the order they started
  task automatic retire_erases();
    while (erases.size() != 0 && erases[0].dies_left == '0) begin
      int   sb;
      logic enough;
      sb = erases[0].superblock;
      if (ref_erase[sb] != 16'hFFFF) ref_erase[sb]++;
      enough = (good_blocks(ref_retired[sb]) >= int'(cfg.min_good_blocks));
      ref_state[sb] = enough ? SbFree : SbRetired;
      if (enough) ref_free.push_back(sb);
      if (erases[0].gc) expected_done.push_back('{superblock: superblock_t'(sb), passed: enough});
      finish_cycle[sb] = cycle;
      erases_done++;
      void'(erases.pop_front());
    end
  endtask

  task automatic start_erase(int sb, logic gc);
    erase_entry_t entry;
    entry.superblock = sb;
    entry.gc         = gc;
    entry.dies_left  = dies_with_good(ref_retired[sb]);
    entry.dies_sent  = '0;
    ref_state[sb]    = SbErasing;
    erases.push_back(entry);
  endtask

  function automatic int find_erase(int sb);
    foreach (erases[index]) begin
      if (erases[index].superblock == sb) return index;
    end
    return -1;
  endfunction

  // Expected victim from the reference at the cycle it is taken
  function automatic victim_t expected_victim();
    victim_t expected;
    int      best;
    int      coldest;
    int      hottest;
    logic    wear;
    best    = -1;
    coldest = -1;
    hottest = -1;
    for (int sb = 0; sb < Superblocks; sb++) begin
      if (ref_state[sb] == SbClosed) begin
        if (best < 0 || ref_valid[sb] < ref_valid[best] ||
            (ref_valid[sb] == ref_valid[best] && ref_erase[sb] < ref_erase[best])) begin
          best = sb;
        end
        if (coldest < 0 || ref_erase[sb] < ref_erase[coldest]) coldest = sb;
        if (hottest < 0 || ref_erase[sb] > ref_erase[hottest]) hottest = sb;
      end
    end
    // The reference finishes erases a few cycles early, so the band is
    // judged on the block manager's own free count
    wear = (best >= 0) && (ref_erase[hottest] - ref_erase[coldest] > int'(cfg.wear_threshold)) &&
           !ref_wear_last && (int'(free_count) >= int'(cfg.reserve) + WearBand) && (coldest != best);
    expected = '0;
    if (best < 0) return expected;
    if (wear) begin
      expected.pair_valid = valid_count_t'(ref_valid[best]);
      expected.pair_units = valid_count_t'(good_blocks(ref_retired[best]) * SummaryEntries);
      best                = coldest;
    end
    expected.superblock = superblock_t'(best);
    expected.valid      = valid_count_t'(ref_valid[best]);
    expected.units      = valid_count_t'(good_blocks(ref_retired[best]) * SummaryEntries);
    expected.wear       = wear;
    expected.retired    = ref_retired[best];
    return expected;
  endfunction

  task automatic expect_table(tbl_req_t request);
    int          sb;
    logic [31:0] value;
    logic        check;
    sb    = int'(request.index);
    check = 1'b1;
    value = '0;
    case (request.table_id)
      TableValid:   value = 32'(ref_valid[sb]);
      TableErase: begin
        value = 32'(ref_erase[sb]);
        check = (cycle - finish_cycle[sb] > FinishWindow) && find_erase(sb) < 0;
      end
      TableRetired: value = 32'(ref_retired[sb] >> (32 * int'(request.word)));
      default: begin
        value = 32'(ref_state[sb]);
        check = (cycle - finish_cycle[sb] > FinishWindow) && find_erase(sb) < 0;
      end
    endcase
    expected_rsp.push_back(value);
    expected_what.push_back($sformatf(
                            "table %0d index %0d word %0d write %0d",
                            request.table_id,
                            request.index,
                            request.word,
                            request.write
                            ));
    expected_rsp_check.push_back(check);
    if (request.write) begin
      case (request.table_id)
        TableValid: ref_valid[sb] = int'(valid_count_t'(request.wdata));
        TableErase: ref_erase[sb] = int'(erase_count_t'(request.wdata));
        TableRetired: begin
          logic [255:0] wide;
          wide = 256'(ref_retired[sb]);
          wide[32*int'(request.word)+:32] = request.wdata;
          ref_retired[sb] = block_mask_t'(wide);
        end
        default: begin
        end
      endcase
    end
  endtask

  // Random traffic generators, one draw a cycle
  task automatic generate_random();
    int lpn;
    int target;
    if (alloc_queue.size() == 0 && open_sbs.size() < 3 && $urandom_range(99) < 5) begin
      alloc_queue.push_back(stream_t'($urandom_range(Streams - 1)));
    end
    if (open_sbs.size() != 0 && close_queue.size() == 0 && $urandom_range(999) < 15) begin
      int index;
      index = $urandom_range(open_sbs.size() - 1);
      close_queue.push_back(open_sbs[index]);
      open_sbs.delete(index);
      open_streams.delete(index);
    end
    if (change_lpn_queue.size() < 2 && $urandom_range(99) < 60) begin
      lpn = $urandom_range(Lpns - 1);
      target = -1;
      if (open_sbs.size() != 0 && $urandom_range(99) < 85) begin
        target = open_sbs[$urandom_range(open_sbs.size()-1)];
      end else if ($urandom_range(9) == 0) begin
        target = Superblocks;
      end
      if (!(gc_have_victim && lpn_sb[lpn] == gc_victim && target < 0)) begin
        change_lpn_queue.push_back(lpn);
        change_target_queue.push_back(target);
      end
    end
    if (table_queue.size() == 0 && $urandom_range(99) < 3) begin
      tbl_req_t request;
      request          = '0;
      request.table_id = table_e'($urandom_range(3));
      request.index    = superblock_t'($urandom_range(Superblocks - 1));
      request.word     = 3'($urandom_range(RetiredWords() - 1));
      if ($urandom_range(3) == 0 && request.table_id == TableErase) begin
        request.write = 1'b1;
        request.wdata = 32'($urandom_range(6));
      end
      if ($urandom_range(7) == 0 && request.table_id == TableState) begin
        request.write = 1'b1;
        request.wdata = 32'($urandom_range(5));
      end
      table_queue.push_back(request);
    end
    if (retire_queue.size() == 0 && open_sbs.size() != 0 && $urandom_range(999) < 3) begin
      retire_t request;
      request.superblock = superblock_t'(open_sbs[$urandom_range(open_sbs.size()-1)]);
      request.die        = die_t'($urandom_range(Dies - 1));
      request.planes     = plane_mask_t'(1 << $urandom_range(Planes - 1));
      retire_queue.push_back(request);
    end

    // GC: take a victim, move its units out, erase it
    if (!gc_busy && $urandom_range(999) < 20) begin
      victim_requests++;
      gc_busy = 1'b1;
    end
    if (gc_have_victim && !gc_erase_sent) begin
      if (ref_valid[gc_victim] == 0 && change_lpn_queue.size() == 0 && !change_valid) begin
        erase_queue.push_back(gc_victim);
        gc_erase_sent = 1'b1;
      end else if (change_lpn_queue.size() < 2) begin
        for (lpn = 0; lpn < Lpns; lpn++) begin
          if (lpn_sb[lpn] == gc_victim) begin
            change_lpn_queue.push_back(lpn);
            change_target_queue.push_back((open_sbs.size() != 0) ? open_sbs[$urandom_range(
                                          open_sbs.size()-1)] : -1);
            break;
          end
        end
      end
    end
  endtask

  function automatic int RetiredWords();
    return (Blocks + 31) / 32;
  endfunction

  // One cycle: outputs are read and inputs driven at the falling edge, and
  // the transfers of the cycle are known once the inputs have settled.
  // Test sequences wait on step() and run after the cycle's agent work
  task automatic step();
    @(negedge clk);
    #2;
  endtask

  always begin
    @(negedge clk);
    cycle_body();
  end

  task automatic cycle_body();
    cycle++;
    if (cycle > MaxCycles) begin
      $display("watchdog: %0d cycles", cycle);
      $display("TEST FAILED");
      $finish;
    end
    if (random_mode && rst_n && init_done && !format_busy) generate_random();

    // Inputs taken at the last edge are dropped
    if (die_cpl_taken) begin
      die_cpl_valid = 1'b0;
      die_cpl_taken = 1'b0;
    end
    if (retire_taken) begin
      retire_valid = 1'b0;
      retire_taken = 1'b0;
    end
    if (sb_closed_taken) begin
      sb_closed_valid = 1'b0;
      sb_closed_taken = 1'b0;
    end
    if (sb_req_taken) begin
      sb_req_valid = 1'b0;
      sb_req_taken = 1'b0;
    end
    if (victim_req_taken) begin
      victim_req_valid = 1'b0;
      victim_req_taken = 1'b0;
    end
    if (erase_req_taken) begin
      erase_req_valid = 1'b0;
      erase_req_taken = 1'b0;
    end
    if (change_taken) begin
      change_valid = 1'b0;
      change_taken = 1'b0;
    end
    if (tbl_req_taken) begin
      tbl_req_valid = 1'b0;
      tbl_req_taken = 1'b0;
    end

    // Inputs of the cycle
    format_start = 1'b0;
    if (format_request && init_done && !format_busy && rst_n) begin
      format_request = 1'b0;
      format_start   = 1'b1;
      format_erase   = format_request_erase;
      ref_format(format_request_erase);
      ref_formatted = 1'b0;
    end
    sb_grant_ready = ($urandom_range(99) < ready_percent);
    victim_ready = ($urandom_range(99) < ready_percent);
    erase_done_ready = ($urandom_range(99) < ready_percent);
    die_req_ready = ($urandom_range(99) < ready_percent);

    if (!sb_req_valid && alloc_queue.size() != 0) begin
      sb_req_valid  = 1'b1;
      sb_req_stream = alloc_queue.pop_front();
    end
    if (!sb_closed_valid && close_queue.size() != 0) begin
      sb_closed_valid = 1'b1;
      sb_closed       = superblock_t'(close_queue.pop_front());
    end
    if (!change_valid && change_lpn_queue.size() != 0) begin
      change_lpn       = change_lpn_queue.pop_front();
      change_target    = change_target_queue.pop_front();
      change_valid     = 1'b1;
      change.old_entry = entry_for(lpn_sb[change_lpn]);
      change.new_entry = entry_for(change_target);
      changes_held     = 0;
    end
    if (!erase_req_valid && erase_queue.size() != 0) begin
      erase_req_valid = 1'b1;
      erase_req       = superblock_t'(erase_queue.pop_front());
    end
    if (!tbl_req_valid && table_queue.size() != 0) begin
      tbl_req_valid = 1'b1;
      tbl_req       = table_queue.pop_front();
    end
    if (!retire_valid && retire_queue.size() != 0) begin
      retire_valid = 1'b1;
      retire       = retire_queue.pop_front();
    end
    if (!victim_req_valid && victim_requests != 0) begin
      victim_req_valid = 1'b1;
      victim_requests--;
    end
    if (!die_cpl_valid && die_pending.size() != 0 && die_pending[0].due <= cycle) begin
      die_cpl_valid  = 1'b1;
      die_cpl        = die_pending[0].cpl;
      cpl_superblock = die_pending[0].superblock;
      void'(die_pending.pop_front());
    end
    #1;

    if (!rst_n) return;

    // Ports stay closed until the sweep ends
    if (!init_done && (change_ready || sb_req_ready || sb_closed_ready || victim_req_ready ||
                       erase_req_ready || die_cpl_ready || retire_ready || tbl_req_ready)) begin
      fail("a port is ready previous init_done");
    end

    // Outputs
    if (tbl_rsp_valid) begin
      if (expected_rsp.size() == 0) begin
        fail("unexpected table response");
      end else begin
        logic  [31:0] value;
        logic         check;
        string        what;
        value = expected_rsp.pop_front();
        check = expected_rsp_check.pop_front();
        what  = expected_what.pop_front();
        if (check) begin
          table_checks++;
          if (tbl_rsp.rdata !== value) begin
            fail($sformatf("table response %0h, expected %0h (%s)", tbl_rsp.rdata, value, what));
          end
        end else begin
          table_skips++;
        end
      end
    end
    if (erase_refused) refusals++;
    if (sb_grant_valid && sb_grant_ready) begin
      int sb;
      sb = int'(sb_grant.superblock);
      grants++;
      if (ref_free.size() == 0) begin
        fail($sformatf("grant of %0d with no free superblock", sb));
      end else begin
        int expected;
        expected = ref_free.pop_front();
        if (sb != expected) fail($sformatf("grant of %0d, expected %0d", sb, expected));
      end
      if (sb_grant.retired !== ref_retired[sb]) fail($sformatf("grant mask of %0d", sb));
      if (sb_grant.stream !== granted_stream) fail($sformatf("grant stream of %0d", sb));
      ref_state[sb] = SbOpen;
      open_sbs.push_back(sb);
      open_streams.push_back(granted_stream);
    end
    if (victim_valid && victim_ready) begin
      victims++;
      if (victim.wear) wear_victims++;
      victim_log.push_back(victim);
      gc_victim      = int'(victim.superblock);
      gc_have_victim = 1'b1;
      gc_erase_sent  = 1'b0;
    end
    if (erase_done_valid && erase_done_ready) begin
      if (expected_done.size() == 0) begin
        fail("unexpected erase_done");
      end else begin
        erase_done_t expected;
        expected = expected_done.pop_front();
        if (erase_done !== expected) begin
          fail($sformatf(
               "erase_done %0d/%0d, expected %0d/%0d",
               erase_done.superblock,
               erase_done.passed,
               expected.superblock,
               expected.passed
               ));
        end
      end
      if (gc_have_victim && gc_erase_sent && int'(erase_done.superblock) == gc_victim) begin
        gc_have_victim = 1'b0;
        gc_busy        = 1'b0;
      end
    end
    if (die_req_valid && die_req_ready) begin
      int index;
      int die;
      die   = int'(die_req.die);
      index = find_erase(int'(die_req.block));
      if (index < 0) begin
        fail($sformatf("erase request for %0d, which is not erasing", die_req.block));
      end else begin
        if (die_req.cls != ClassErase || die_req.page != '0 || die_req.unit != '0 ||
            die_req.count != '0 || die_req.to_host) begin
          fail("erase request fields");
        end
        if (die_req.planes !== good_planes(ref_retired[die_req.block], die)) begin
          fail($sformatf("erase planes %b of die %0d", die_req.planes, die));
        end
        if (!erases[index].dies_left[die] || erases[index].dies_sent[die]) begin
          fail($sformatf("erase request for die %0d not expected", die));
        end
        erases[index].dies_sent[die] = 1'b1;
        begin
          pending_cpl_t entry;
          entry.due        = cycle + 5 + $urandom_range(60);
          entry.superblock = int'(die_req.block);
          entry.cpl        = '0;
          entry.cpl.cls    = ClassErase;
          entry.cpl.die    = die_req.die;
          entry.cpl.ctx    = die_req.ctx;
          entry.cpl.status = FlashPass;
          if ($urandom_range(99) < fail_percent) begin
            entry.cpl.status = FlashEraseFail;
            entry.cpl.fail_planes = die_req.planes &
                plane_mask_t'($urandom_range(1, (1 << Planes) - 1));
            if (entry.cpl.fail_planes == '0) entry.cpl.fail_planes = die_req.planes;
          end
          // Completions come back in random order
          die_pending.push_back(entry);
          die_pending.sort(x) with (x.due);
        end
      end
    end

    // Inputs taken this cycle, in the order the reference applies them
    if (die_cpl_valid && die_cpl_ready) begin
      int index;
      int die;
      int sb;
      die_cpl_taken = 1'b1;
      die = int'(die_cpl.die);
      index = find_erase(cpl_superblock);
      if (index < 0 || !erases[index].dies_left[die]) begin
        fail($sformatf("completion of die %0d of %0d not expected", die, cpl_superblock));
      end else begin
        sb = erases[index].superblock;
        if (die_cpl.status == FlashEraseFail) begin
          for (int plane = 0; plane < Planes; plane++) begin
            if (die_cpl.fail_planes[plane]) ref_retired[sb][die*Planes+plane] = 1'b1;
          end
        end
        erases[index].dies_left[die] = 1'b0;
        retire_erases();
      end
    end
    if (retire_valid && retire_ready) begin
      retire_taken = 1'b1;
      for (int plane = 0; plane < Planes; plane++) begin
        if (retire.planes[plane])
          ref_retired[retire.superblock][int'(retire.die)*Planes+plane] = 1'b1;
      end
    end
    if (sb_closed_valid && sb_closed_ready) begin
      sb_closed_taken = 1'b1;
      ref_state[sb_closed] = SbClosed;
    end
    if (sb_req_valid && sb_req_ready) begin
      sb_req_taken   = 1'b1;
      granted_stream = sb_req_stream;
      if ((sb_req_stream == StreamHot || sb_req_stream == StreamCold) && !fatal &&
          !(ref_free.size() > int'(cfg.reserve) && free_count > cfg.reserve)) begin
        fail($sformatf("host stream granted at free count %0d", ref_free.size()));
      end
    end
    if (victim_req_valid && victim_req_ready) begin
      victim_t expected;
      victim_req_taken = 1'b1;
      expected = expected_victim();
      ref_wear_last = expected.wear;
      // The reply comes later but must match the tables of this cycle
      fork
        begin
          victim_t want;
          want = expected;
          wait (victim_valid);
          if (victim !== want) begin
            fail($sformatf(
                 "victim %0d v=%0d u=%0d w=%0d p=%0d/%0d, expected %0d v=%0d u=%0d w=%0d p=%0d/%0d",
                 victim.superblock,
                 victim.valid,
                 victim.units,
                 victim.wear,
                 victim.pair_valid,
                 victim.pair_units,
                 want.superblock,
                 want.valid,
                 want.units,
                 want.wear,
                 want.pair_valid,
                 want.pair_units
                 ));
          end
        end
      join_none
      ref_state[expected.superblock] = SbVictim;
    end
    if (erase_req_valid && erase_req_ready) begin
      int sb;
      erase_req_taken = 1'b1;
      sb = int'(erase_req);
      if (ref_valid[sb] != 0 || !(ref_state[sb] inside {SbVictim, SbClosed})) begin
        expected_refusals++;
        expected_done.push_back('{superblock: erase_req, passed: 1'b0});
      end else begin
        start_erase(sb, 1'b1);
      end
    end
    // A table request taken in the same cycle as a change goes ahead of it
    if (tbl_req_valid && tbl_req_ready) begin
      tbl_req_taken = 1'b1;
      expect_table(tbl_req);
    end
    if (change_valid) begin
      changes_held++;
      if (changes_held > longest_change_wait) longest_change_wait = changes_held;
    end
    if (change_valid && change_ready) begin
      change_taken = 1'b1;
      changes++;
      if (entry_is_pua(change.old_entry)) begin
        ref_valid[int'(entry_to_pua(change.old_entry).superblock)]--;
      end
      lpn_sb[change_lpn] = (change_target < Superblocks) ? change_target : -1;
      if (entry_is_pua(change.new_entry)) begin
        ref_valid[int'(entry_to_pua(change.new_entry).superblock)]++;
      end
    end

    // The free count may trail the reference by finishes still in flight
    if (!format_start && int'(free_count) > ref_free.size()) begin
      fail($sformatf("free count %0d above the reference %0d", free_count, ref_free.size()));
    end
  endtask

  // Format: valid counts go to zero, the map is empty, and every superblock
  // with enough good blocks is erased or freed in ascending order
  task automatic ref_format(logic erase);
    ref_free.delete();
    open_sbs.delete();
    open_streams.delete();
    for (int lpn = 0; lpn < Lpns; lpn++) lpn_sb[lpn] = -1;
    for (int sb = 0; sb < Superblocks; sb++) begin
      ref_valid[sb] = 0;
      if (good_blocks(ref_retired[sb]) < int'(cfg.min_good_blocks)) begin
        ref_state[sb] = SbRetired;
      end else if (erase) begin
        start_erase(sb, 1'b0);
      end else begin
        ref_state[sb] = SbFree;
        ref_free.push_back(sb);
      end
    end
  endtask

  task automatic run_format(logic erase);
    format_request       = 1'b1;
    format_request_erase = erase;
    while (format_request) step();
    step();
    if (!format_busy) fail("format_busy not asserted");
    while (format_busy) begin
      if (formatted) fail("formatted_o high during a format");
      step();
    end
    ref_formatted = 1'b1;
    settle();
  endtask

  // A victim request waits while no superblock is closed
  function automatic logic any_closed();
    for (int sb = 0; sb < Superblocks; sb++) begin
      if (ref_state[sb] == SbClosed) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A host request at or below the reserve waits by design
  function automatic logic host_at_reserve();
    return (sb_req_stream == StreamHot || sb_req_stream == StreamCold) && !fatal &&
           ref_free.size() <= int'(cfg.reserve);
  endfunction

  function automatic logic traffic_pending();
    return (alloc_queue.size() != 0 && !host_at_reserve()) || close_queue.size() != 0 || change_lpn_queue.size() != 0 ||
           erase_queue.size() != 0 || table_queue.size() != 0 || retire_queue.size() != 0 ||
           victim_requests != 0 || (sb_req_valid && !request_may_wait && !host_at_reserve()) ||
           sb_closed_valid || change_valid ||
           erase_req_valid || tbl_req_valid || retire_valid || (victim_req_valid && any_closed()) ||
           die_cpl_valid || die_pending.size() != 0 || erases.size() != 0 ||
           expected_done.size() != 0 || expected_rsp.size() != 0 || sb_grant_valid ||
           victim_valid || format_busy;
  endfunction

  // Wait for every queue to empty, then compare the counters
  task automatic settle();
    int guard;
    guard = 0;
    while (traffic_pending() && guard < 20000) begin
      step();
      guard++;
    end
    repeat (30) step();
    if (traffic_pending()) begin
      fail("traffic did not drain");
      $display("  request stream %0d, free %0d, reference free %0d, open %0d", sb_req_stream,
               free_count, ref_free.size(), open_sbs.size());
      $display(
          "  queues %0d %0d %0d %0d %0d %0d victims %0d, valids %b, die %0d erases %0d done %0d rsp %0d",
          alloc_queue.size(), close_queue.size(), change_lpn_queue.size(), erase_queue.size(),
          table_queue.size(), retire_queue.size(), victim_requests, {
          sb_req_valid, sb_closed_valid, change_valid, erase_req_valid, tbl_req_valid,
          retire_valid, victim_req_valid, die_cpl_valid, sb_grant_valid, victim_valid, format_busy
          }, die_pending.size(), erases.size(), expected_done.size(), expected_rsp.size());
    end
    if (int'(free_count) != ref_free.size()) begin
      fail($sformatf("free count %0d, expected %0d", free_count, ref_free.size()));
    end
    if (formatted != ref_formatted) begin
      fail($sformatf("formatted_o %0d, expected %0d", formatted, ref_formatted));
    end
    if (closed_any != any_closed()) begin
      fail($sformatf("closed_any_o %0d, expected %0d", closed_any, any_closed()));
    end
    check_erase_range();
  endtask

  task automatic check_erase_range();
    int low;
    int high;
    low  = -1;
    high = -1;
    for (int sb = 0; sb < Superblocks; sb++) begin
      if (ref_state[sb] == SbClosed) begin
        if (low < 0 || ref_erase[sb] < low) low = ref_erase[sb];
        if (high < 0 || ref_erase[sb] > high) high = ref_erase[sb];
      end
    end
    if (low < 0) begin
      low  = 0;
      high = 0;
    end
    if (int'(erase_min) != low || int'(erase_max) != high) begin
      fail($sformatf("erase min/max %0d/%0d, expected %0d/%0d", erase_min, erase_max, low, high));
    end
  endtask

  task automatic table_access(table_e table_id, int index, logic write, int wdata, int word = 0);
    tbl_req_t request;
    request          = '0;
    request.table_id = table_id;
    request.index    = superblock_t'(index);
    request.write    = write;
    request.wdata    = 32'(wdata);
    request.word     = 3'(word);
    table_queue.push_back(request);
  endtask

  task automatic read_all_tables();
    for (int sb = 0; sb < Superblocks; sb++) begin
      table_access(TableValid, sb, 1'b0, 0);
      table_access(TableErase, sb, 1'b0, 0);
      table_access(TableState, sb, 1'b0, 0);
      for (int word = 0; word < RetiredWords(); word++)
      table_access(TableRetired, sb, 1'b0, 0, word);
    end
    settle();
  endtask

  task automatic apply_reset(int cycles);
    rst_n = 1'b0;
    clear_reference();
    sb_req_valid     = 1'b0;
    sb_closed_valid  = 1'b0;
    change_valid     = 1'b0;
    erase_req_valid  = 1'b0;
    tbl_req_valid    = 1'b0;
    retire_valid     = 1'b0;
    victim_req_valid = 1'b0;
    die_cpl_valid    = 1'b0;
    format_request   = 1'b0;
    die_cpl_taken    = 1'b0;
    retire_taken     = 1'b0;
    sb_closed_taken  = 1'b0;
    sb_req_taken     = 1'b0;
    victim_req_taken = 1'b0;
    erase_req_taken  = 1'b0;
    change_taken     = 1'b0;
    tbl_req_taken    = 1'b0;

    repeat (cycles) step();
    rst_n = 1'b1;
  endtask

  // An access is waiting when the sweep ends, so it is taken in the first
  // cycle the ports open
  task automatic wait_init_with_access();
    table_access(TableErase, 1, 1'b0, 0);
    while (!init_done) step();
    step();
    if (expected_rsp.size() == 0 && !tbl_rsp_valid) fail("first access after init was not taken");
    settle();
  endtask

  task automatic grant_one(stream_t stream);
    int previous;
    previous = grants;
    alloc_queue.push_back(stream);
    while (grants == previous) step();
  endtask

  task automatic move_units(int lpn_first, int count, int target);
    for (int lpn = lpn_first; lpn < lpn_first + count; lpn++) begin
      change_lpn_queue.push_back(lpn);
      change_target_queue.push_back(target);
    end
    settle();
  endtask

  task automatic take_victim(output int sb);
    int previous;
    previous = victims;
    victim_requests++;
    while (victims == previous) step();
    sb = gc_victim;
    gc_have_victim = 1'b0;
    settle();
  endtask

  // Empty a victim through changes to unmapped, then erase it
  task automatic collect(int sb);
    for (int lpn = 0; lpn < Lpns; lpn++) begin
      if (lpn_sb[lpn] == sb) begin
        change_lpn_queue.push_back(lpn);
        change_target_queue.push_back(-1);
      end
    end
    settle();
    erase_queue.push_back(sb);
    gc_erase_sent = 1'b1;
    settle();
    gc_have_victim = 1'b0;
  endtask

  task automatic directed_test();
    int sb;
    int first;
    int host_grants;
    int previous;

    // Table loads ahead of format
    for (sb = 0; sb < Superblocks; sb++) table_access(TableErase, sb, 1'b1, sb % 5);
    table_access(TableRetired, 3, 1'b1, 'h0F);
    table_access(TableRetired, 7, 1'b1, 'h03);
    table_access(TableRetired, 9, 1'b1, 'h80);
    table_access(TableState, 4, 1'b1, 1);
    table_access(TableValid, 5, 1'b1, 17);
    table_access(TableValid, 5, 1'b0, 0);
    table_access(TableValid, 5, 1'b1, 0);
    settle();
    read_all_tables();

    // Format without erase
    run_format(1'b0);
    read_all_tables();

    // Six superblocks with different counts, closed
    for (int index = 0; index < 6; index++) grant_one(StreamGc);
    for (int index = 0; index < 6; index++) move_units(index * 20, 6 + index * 2, open_sbs[index]);
    move_units(0, 3, open_sbs[5]);
    first = open_sbs[0];
    while (open_sbs.size() != 0) begin
      close_queue.push_back(open_sbs[0]);
      void'(open_sbs.pop_front());
      void'(open_streams.pop_front());
    end
    settle();

    // Greedy, then wear leveling once the spread passes the threshold
    cfg.wear_threshold = 16'd1000;
    take_victim(sb);
    table_access(TableErase, 12, 1'b1, 40);
    settle();
    cfg.wear_threshold = 16'd2;
    take_victim(sb);
    if (!victim.wear) fail("wear-leveling victim expected");
    cfg.wear_threshold = 16'd1000;

    // Erase at a non-zero count is refused, then accepted once empty
    erase_queue.push_back(sb);
    settle();
    if (refusals != 1 || expected_refusals != 1) fail("erase refusal not seen");
    fail_percent = 50;
    collect(sb);
    fail_percent = 10;

    // Back-to-back changes to one superblock
    grant_one(StreamHot);
    move_units(100, 40, open_sbs[0]);
    move_units(100, 40, -1);
    table_access(TableValid, open_sbs[0], 1'b0, 0);
    settle();

    // Reserve: host grants stop at the reserve, GC still gets one
    while (ref_free.size() > int'(cfg.reserve)) grant_one(StreamCold);
    grant_one(StreamGc);
    previous = grants;
    alloc_queue.push_back(StreamHot);
    request_may_wait = 1'b1;
    repeat (200) step();
    if (grants != previous) fail("host stream granted at the reserve");
    while (ref_free.size() <= int'(cfg.reserve)) begin
      while (open_sbs.size() != 0) begin
        close_queue.push_back(open_sbs[0]);
        void'(open_sbs.pop_front());
        void'(open_streams.pop_front());
      end
      settle();
      take_victim(sb);
      collect(sb);
      if (grants != previous) break;
    end
    settle();
    request_may_wait = 1'b0;
    host_grants = grants - previous;
    if (host_grants != 1) fail("waiting host request not granted above the reserve");

    // After a fatal AXI error the host streams take the reserve as well
    while (ref_free.size() > int'(cfg.reserve)) grant_one(StreamCold);
    fatal = 1'b1;
    previous = grants;
    while (ref_free.size() != 0) grant_one(StreamHot);
    settle();
    if (grants - previous != int'(cfg.reserve)) begin
      fail($sformatf("%0d host grants from a reserve of %0d after the fatal error",
                     grants - previous, cfg.reserve));
    end
    if (free_count != '0) fail($sformatf("free count %0d with the reserve used", free_count));
    fatal = 1'b0;

    // Format with erase and failures, then every free superblock in order
    fail_percent = 25;
    run_format(1'b1);
    read_all_tables();
    while (ref_free.size() != 0) grant_one(StreamGc);
    settle();
    fail_percent = 10;

    // Reset in mid-traffic
    run_format(1'b0);
    random_mode = 1'b1;
    repeat (600) step();
    random_mode = 1'b0;
    apply_reset(3);
    wait_init_with_access();
    run_format(1'b1);
    read_all_tables();

    wear_rule();
  endtask

  // Wear rule. Six superblocks are closed with erase counts spread by more
  // than the threshold and the free count at the edge of the band. Blocks are
  // retired in the first greedy root, in the first wear victim and in the
  // second greedy root it is paired with, so that every U differs from a full
  // superblock. The victims check a wear victim first after reset with the
  // greedy root's valid count and units, alternation, the band, and a
  // coldest superblock that is also the greedy root.
  task automatic wear_rule();
    int   closed_sbs  [6];
    int   valid_counts[6] = '{6, 10, 30, 20, 14, 24};
    int   erase_counts[6] = '{10, 10, 2, 12, 11, 3};
    int   retired     [6] = '{'h1, 0, 'h8, 'h6, 0, 0};
    int   order       [6] = '{2, 0, 1, 4, 5, 3};
    logic wear_order  [6] = '{1'b1, 1'b0, 1'b0, 1'b0, 1'b1, 1'b0};
    int   pair_order  [6] = '{6, 0, 0, 0, 20, 0};
    int   units_order [6];
    int   lpn;
    int   sb;
    int   previous;

    units_order = '{(Blocks - 1) * SummaryEntries, 0, 0, 0, (Blocks - 2) * SummaryEntries, 0};
    apply_reset(3);
    wait_init_with_access();
    run_format(1'b0);
    cfg.wear_threshold = 16'd5;

    while (ref_free.size() > int'(cfg.reserve) + WearBand) grant_one(StreamGc);
    lpn = 0;
    for (int index = 0; index < 6; index++) begin
      closed_sbs[index] = open_sbs[0];
      table_access(TableErase, closed_sbs[index], 1'b1, erase_counts[index]);
      if (retired[index] != 0) table_access(TableRetired, closed_sbs[index], 1'b1, retired[index]);
      move_units(lpn, valid_counts[index], closed_sbs[index]);
      lpn += valid_counts[index];
      close_queue.push_back(open_sbs[0]);
      void'(open_sbs.pop_front());
      void'(open_streams.pop_front());
    end
    settle();
    expect_free(int'(cfg.reserve) + WearBand);

    // A wear victim first, then a second request at once that must be greedy
    previous = victims;
    victim_requests += 2;
    while (victims < previous + 2) step();
    settle();

    // Greedy one below the band
    grant_one(StreamGc);
    settle();
    expect_free(int'(cfg.reserve) + WearBand - 1);
    take_victim(sb);

    // Back at the band, with the coldest superblock also the greedy root.
    // The erase must not fail, because the collected superblock already has
    // a retired block.
    fail_percent = 0;
    collect(closed_sbs[0]);
    fail_percent = 10;
    expect_free(int'(cfg.reserve) + WearBand);
    table_access(TableErase, closed_sbs[4], 1'b1, 1);
    settle();
    take_victim(sb);

    // A wear victim again after that greedy one, then the last is greedy
    take_victim(sb);
    take_victim(sb);

    if (victim_log.size() != 6) begin
      fail($sformatf("%0d victims after the reset, expected 6", victim_log.size()));
    end else begin
      for (int index = 0; index < 6; index++) begin
        if (int'(victim_log[index].superblock) != closed_sbs[order[index]] ||
            victim_log[index].wear != wear_order[index] ||
            int'(victim_log[index].pair_valid) != pair_order[index] ||
            int'(victim_log[index].pair_units) != units_order[index]) begin
          fail($sformatf(
               "victim %0d is %0d wear %0d pair %0d/%0d, expected %0d wear %0d pair %0d/%0d",
               index,
               victim_log[index].superblock,
               victim_log[index].wear,
               victim_log[index].pair_valid,
               victim_log[index].pair_units,
               closed_sbs[order[index]],
               wear_order[index],
               pair_order[index],
               units_order[index]
               ));
        end
      end
      if (int'(victim_log[0].units) != (Blocks - 1) * SummaryEntries) begin
        fail($sformatf("wear victim with a retired block has %0d units", victim_log[0].units));
      end
    end
    cfg.wear_threshold = 16'd1000;
    read_all_tables();
  endtask

  task automatic expect_free(int count);
    if (int'(free_count) != count) fail($sformatf("free count %0d, expected %0d", free_count, count));
  endtask

  // Close a superblock, move its units out and ask for its erase in the
  // cycle after the last change is taken, so the erase check reads the count
  // the last decrement is still writing
  task automatic collect_now(int sb);
    close_queue.push_back(sb);
    open_sbs.delete(0);
    open_streams.delete(0);
    settle();
    for (int lpn = 0; lpn < Lpns; lpn++) begin
      if (lpn_sb[lpn] == sb) begin
        change_lpn_queue.push_back(lpn);
        change_target_queue.push_back(-1);
      end
    end
    while (change_lpn_queue.size() != 0 || change_valid) step();
    erase_queue.push_back(sb);
    settle();
  endtask

  // Operations on one superblock and on neighbours in one RAM row, one a cycle
  task automatic back_to_back_test();
    int first;
    int second;
    int victim_sb;

    run_format(1'b0);
    grant_one(StreamGc);
    grant_one(StreamGc);
    first  = open_sbs[0];
    second = open_sbs[1];
    if ((first ^ 1) != second) fail($sformatf("grants %0d and %0d are not neighbours", first, second));

    // Increments of one superblock, then moves between the neighbours, then
    // moves within one superblock, each followed at once by a count read
    for (int lpn = 0; lpn < 40; lpn++) begin
      change_lpn_queue.push_back(lpn);
      change_target_queue.push_back(first);
    end
    table_access(TableValid, first, 1'b0, 0);
    settle();
    for (int round = 0; round < 3; round++) begin
      for (int lpn = 0; lpn < 30; lpn++) begin
        change_lpn_queue.push_back(lpn);
        change_target_queue.push_back((round % 2 == 0) ? second : first);
      end
      table_access(TableValid, first, 1'b0, 0);
      table_access(TableValid, second, 1'b0, 0);
      settle();
    end
    for (int lpn = 0; lpn < 30; lpn++) begin
      change_lpn_queue.push_back(lpn);
      change_target_queue.push_back(second);
    end
    table_access(TableValid, second, 1'b0, 0);
    settle();

    // Table writes and reads, one a cycle, alternating between the neighbours
    for (int round = 0; round < 6; round++) begin
      int sb;
      sb = (round % 2 == 0) ? first : second;
      table_access(TableErase, sb, 1'b1, 3 + round);
      table_access(TableErase, sb, 1'b0, 0);
      table_access(TableErase, sb ^ 1, 1'b0, 0);
      table_access(TableState, sb, 1'b0, 0);
      table_access(TableRetired, sb, 1'b1, 0, 0);
      table_access(TableRetired, sb, 1'b0, 0, 0);
      table_access(TableRetired, sb ^ 1, 1'b0, 0, 0);
      table_access(TableValid, sb, 1'b0, 0);
    end
    settle();

    // A retire and a close, each followed at once by a read of what it wrote
    for (int die = 0; die < Dies; die++) begin
      retire_t request;
      request.superblock = superblock_t'(first);
      request.die        = die_t'(die);
      request.planes     = plane_mask_t'(1);
      retire_queue.push_back(request);
      table_access(TableRetired, first, 1'b0, 0, 0);
      table_access(TableRetired, second, 1'b0, 0, 0);
    end
    settle();
    close_queue.push_back(second);
    open_sbs.delete(1);
    open_streams.delete(1);
    table_access(TableState, second, 1'b0, 0);
    table_access(TableValid, second, 1'b0, 0);
    settle();

    // The retired blocks leave too few good ones, so the erase check must see
    // the last decrement and the finish must retire the superblock
    collect_now(first);
    read_all_tables();
    if (erases_done == 0) fail("the emptied superblock was not erased");
    if (ref_state[first] != SbRetired) fail("the erase with retired blocks did not retire");

    // A greedy victim and its erase with the same timing
    take_victim(victim_sb);
    gc_victim      = victim_sb;
    gc_have_victim = 1'b1;
    for (int lpn = 0; lpn < Lpns; lpn++) begin
      if (lpn_sb[lpn] == victim_sb) begin
        change_lpn_queue.push_back(lpn);
        change_target_queue.push_back(-1);
      end
    end
    while (change_lpn_queue.size() != 0 || change_valid) step();
    erase_queue.push_back(victim_sb);
    gc_erase_sent = 1'b1;
    settle();
    gc_have_victim = 1'b0;
    read_all_tables();
  endtask

  task automatic random_test();
    fail_percent = 10;
    run_format(1'b1);
    for (int phase = 0; phase < 12; phase++) begin
      ready_percent = 30 + $urandom_range(70);
      cfg.wear_threshold = erase_count_t'($urandom_range(1, 4));
      random_mode = 1'b1;
      repeat (3000) step();
      random_mode = 1'b0;
      if (phase == 5) begin
        apply_reset(1 + $urandom_range(4));
        wait_init_with_access();
        run_format(1'b1);
      end else begin
        if (gc_have_victim && !gc_erase_sent) collect(gc_victim);
        settle();
        gc_busy = 1'b0;
        read_all_tables();
      end
    end
    ready_percent = 100;
    settle();
    read_all_tables();
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "directed";
    void'($urandom(seed));
    cfg                 = '0;
    fatal               = 1'b0;
    cfg.reserve         = superblock_count_t'(4);
    cfg.gc_start        = superblock_count_t'(8);
    cfg.gc_stop         = superblock_count_t'(12);
    cfg.min_good_blocks = 16'(Blocks - 2);
    cfg.wear_threshold  = 16'd1000;
    errors              = 0;
    cycle               = 0;
    grants              = 0;
    victims             = 0;
    wear_victims        = 0;
    changes             = 0;
    erases_done         = 0;
    table_checks        = 0;
    table_skips         = 0;
    changes_held        = 0;
    longest_change_wait = 0;
    fail_percent        = 10;
    ready_percent       = 70;
    random_mode         = 1'b0;
    format_request      = 1'b0;
    request_may_wait    = 1'b0;
    format_erase        = 1'b0;
    format_start        = 1'b0;
    sb_req_stream       = StreamHot;
    change              = '0;
    sb_closed           = '0;
    erase_req           = '0;
    tbl_req             = '0;
    retire              = '0;
    die_cpl             = '0;
    sb_grant_ready      = 1'b0;
    victim_ready        = 1'b0;
    erase_done_ready    = 1'b0;
    die_req_ready       = 1'b0;
    apply_reset(3);
    wait_init_with_access();

    hazard_near      = 0;
    hazard_far       = 0;
    hazard_neighbour = 0;
    hazard_retired   = 0;
    if (test_name == "random") random_test();
    else if (test_name == "back_to_back") back_to_back_test();
    else directed_test();

    $display("blkmgr %s: %0d grants, %0d victims (%0d wear), %0d changes, %0d erases, %0d refusals",
             test_name, grants, victims, wear_victims, changes, erases_done, refusals);
    $display(
        "blkmgr %s: %0d table checks, %0d skipped near an erase finish, longest change wait %0d",
        test_name, table_checks, table_skips, longest_change_wait);
    $display("blkmgr %s: hazards %0d near, %0d far, %0d neighbour, %0d bitmap", test_name,
             hazard_near, hazard_far, hazard_neighbour, hazard_retired);
    if (refusals != expected_refusals) fail("erase_refused_o count");
    if (test_name == "back_to_back") begin
      if (hazard_near < 20 || hazard_far < 20 || hazard_neighbour < 20 || hazard_retired < 2) begin
        fail("too few back-to-back hazards");
      end
      if (victims < 1 || erases_done < 2 || table_checks < 100) fail("too little traffic");
    end else if (grants <= 10 || victims <= 1 || erases_done <= 10 || table_checks <= 100) begin
      fail("too little traffic");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("errors: %0d", errors);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
