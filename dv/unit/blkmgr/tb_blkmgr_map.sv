// Block manager testbench for the map superblocks of variant /C

module tb_blkmgr_map;
  import aqf_pkg::*;

  localparam int unsigned MaxCycles = 200000;

  logic              clk;
  logic              rst_n;
  cfg_t              cfg;
  logic              init_done;
  logic              format_start;
  logic              format_busy;
  logic              formatted;
  logic              change_valid;
  logic              change_ready;
  map_change_t       change;
  logic              sb_req_valid;
  logic              sb_req_ready;
  stream_t           sb_req_stream;
  logic              sb_grant_valid;
  sb_grant_t         sb_grant;
  logic              sb_closed_valid;
  logic              sb_closed_ready;
  superblock_t       sb_closed;
  superblock_count_t free_count;
  logic              closed_any;
  logic              victim_req_valid;
  logic              victim_req_ready;
  logic              victim_valid;
  logic              victim_ready;
  victim_t           victim;
  logic              map_req_valid;
  logic              map_req_ready;
  logic              map_victim_valid;
  logic              map_victim_ready;
  victim_t           map_victim;
  logic              map_zero;
  superblock_count_t map_closed;
  logic              erase_req_valid;
  logic              erase_req_ready;
  superblock_t       erase_req;
  logic              erase_done_valid;
  erase_done_t       erase_done;
  logic              erase_refused;
  logic              die_req_valid;
  die_req_t          die_req;
  logic              die_cpl_valid;
  logic              die_cpl_ready;
  die_cpl_t          die_cpl;
  logic              tbl_req_valid;
  logic              tbl_req_ready;
  tbl_req_t          tbl_req;
  logic              tbl_rsp_valid;
  tbl_rsp_t          tbl_rsp;

  aqf_blkmgr dut (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .cfg_i                 (cfg),
      .fatal_i               (1'b0),
      .init_done_o           (init_done),
      .format_start_i        (format_start),
      .format_erase_i        (1'b0),
      .format_busy_o         (format_busy),
      .formatted_o           (formatted),
      .change_valid_i        (change_valid),
      .change_ready_o        (change_ready),
      .change_i              (change),
      .sb_req_valid_i        (sb_req_valid),
      .sb_req_ready_o        (sb_req_ready),
      .sb_req_stream_i       (sb_req_stream),
      .sb_grant_valid_o      (sb_grant_valid),
      .sb_grant_ready_i      (1'b1),
      .sb_grant_o            (sb_grant),
      .sb_closed_valid_i     (sb_closed_valid),
      .sb_closed_ready_o     (sb_closed_ready),
      .sb_closed_i           (sb_closed),
      .free_count_o          (free_count),
      .erase_min_o           (),
      .erase_max_o           (),
      .closed_any_o          (closed_any),
      .victim_req_valid_i    (victim_req_valid),
      .victim_req_ready_o    (victim_req_ready),
      .victim_valid_o        (victim_valid),
      .victim_ready_i        (victim_ready),
      .victim_o              (victim),
      .map_victim_req_valid_i(map_req_valid),
      .map_victim_req_ready_o(map_req_ready),
      .map_victim_valid_o    (map_victim_valid),
      .map_victim_ready_i    (map_victim_ready),
      .map_victim_o          (map_victim),
      .map_victim_zero_o     (map_zero),
      .map_closed_count_o    (map_closed),
      .erase_req_valid_i     (erase_req_valid),
      .erase_req_ready_o     (erase_req_ready),
      .erase_req_i           (erase_req),
      .erase_done_valid_o    (erase_done_valid),
      .erase_done_ready_i    (1'b1),
      .erase_done_o          (erase_done),
      .erase_refused_o       (erase_refused),
      .erase_fail_valid_o    (),
      .erase_fail_o          (),
      .die_req_valid_o       (die_req_valid),
      .die_req_ready_i       (1'b1),
      .die_req_o             (die_req),
      .die_cpl_valid_i       (die_cpl_valid),
      .die_cpl_ready_o       (die_cpl_ready),
      .die_cpl_i             (die_cpl),
      .retire_valid_i        (1'b0),
      .retire_ready_o        (),
      .retire_i              ('0),
      .tbl_req_valid_i       (tbl_req_valid),
      .tbl_req_ready_o       (tbl_req_ready),
      .tbl_req_i             (tbl_req),
      .tbl_rsp_valid_o       (tbl_rsp_valid),
      .tbl_rsp_o             (tbl_rsp)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int errors = 0;
  int cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) begin
      $display("TEST FAILED: cycle watchdog");
      $finish;
    end
  end

  task automatic fail(string message);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, message);
  endtask

  task automatic step();
    @(posedge clk);
    #1;
  endtask

  // Every erase request to a die completes with pass, one a cycle
  die_req_t erase_queue[$];

  initial begin
    die_cpl_valid = 1'b0;
    die_cpl       = '0;
  end

  always @(posedge clk) begin
    if (die_req_valid) begin
      if (die_req.cls != ClassErase) fail("die request is not an erase");
      erase_queue.push_back(die_req);
    end
    if (!die_cpl_valid || die_cpl_ready) begin
      if (erase_queue.size() != 0) begin
        die_req_t request;
        die_cpl_t completion;
        request           = erase_queue.pop_front();
        completion        = '0;
        completion.cls    = ClassErase;
        completion.die    = request.die;
        completion.ctx    = request.ctx;
        completion.status = FlashPass;
        die_cpl_valid <= 1'b1;
        die_cpl       <= completion;
      end else begin
        die_cpl_valid <= 1'b0;
      end
    end
  end

  // Map directory entries and data entries as PUAs
  function automatic map_entry_t entry_in(int superblock, int index);
    pua_t pua;
    pua            = '0;
    pua.superblock = superblock_t'(superblock);
    pua.page       = page_t'(index / (Dies * Planes));
    pua.die        = die_t'((index / Planes) % Dies);
    pua.plane      = plane_t'(index % Planes);
    return pua_to_entry(pua);
  endfunction

  task automatic send_change_sync(map_entry_t old_entry, map_entry_t new_entry);
    change_valid = 1'b1;
    change       = '{old_entry: old_entry, new_entry: new_entry};
    forever begin
      @(posedge clk);
      if (change_ready) break;
    end
    #1;
    change_valid = 1'b0;
  endtask

  task automatic grant(stream_t stream, int expected);
    sb_req_valid  = 1'b1;
    sb_req_stream = stream;
    forever begin
      @(posedge clk);
      if (sb_req_ready) break;
    end
    #1;
    sb_req_valid = 1'b0;
    while (!sb_grant_valid) step();
    if (int'(sb_grant.superblock) != expected) begin
      fail($sformatf("grant %0d, expected %0d", sb_grant.superblock, expected));
    end
    if (sb_grant.stream != stream) fail("grant stream");
    step();
  endtask

  task automatic close(int superblock);
    sb_closed_valid = 1'b1;
    sb_closed       = superblock_t'(superblock);
    forever begin
      @(posedge clk);
      if (sb_closed_ready) break;
    end
    #1;
    sb_closed_valid = 1'b0;
  endtask

  task automatic table_access(table_e id, int superblock, logic write, int wdata, output int rdata);
    tbl_req_valid = 1'b1;
    tbl_req = '{
        table_id: id,
        index: superblock_t'(superblock),
        word: '0,
        write: write,
        wdata: 32'(wdata)
    };
    forever begin
      @(posedge clk);
      if (tbl_req_ready) break;
    end
    #1;
    tbl_req_valid = 1'b0;
    while (!tbl_rsp_valid) step();
    rdata = int'(tbl_rsp.rdata);
    step();
  endtask

  task automatic expect_table(table_e id, int superblock, int expected, string what);
    int value;
    table_access(id, superblock, 1'b0, 0, value);
    if (value != expected) begin
      fail($sformatf(
           "%s of superblock %0d reads %0d, expected %0d", what, superblock, value, expected));
    end
  endtask

  task automatic settle(int cycles);
    repeat (cycles) step();
  endtask

  task automatic take_data_victim(int expected_sb, int expected_valid);
    victim_req_valid = 1'b1;
    forever begin
      @(posedge clk);
      if (victim_req_ready) break;
    end
    #1;
    victim_req_valid = 1'b0;
    while (!victim_valid) step();
    if (int'(victim.superblock) != expected_sb || int'(victim.valid) != expected_valid) begin
      fail($sformatf(
           "data victim %0d with %0d valid, expected %0d with %0d",
           victim.superblock,
           victim.valid,
           expected_sb,
           expected_valid
           ));
    end
    victim_ready = 1'b1;
    step();
    victim_ready = 1'b0;
  endtask

  task automatic take_map_victim(int expected_sb, int expected_valid);
    int waited = 0;
    map_req_valid = 1'b1;
    forever begin
      @(posedge clk);
      if (map_req_ready) break;
      if (victim_valid) fail("a data victim came for a map request");
      waited++;
      if (waited > 200) begin
        fail("no map victim");
        break;
      end
    end
    #1;
    map_req_valid = 1'b0;
    while (!map_victim_valid && waited <= 200) step();
    if (int'(map_victim.superblock) != expected_sb || int'(map_victim.valid) != expected_valid) begin
      fail($sformatf(
           "map victim %0d with %0d valid, expected %0d with %0d",
           map_victim.superblock,
           map_victim.valid,
           expected_sb,
           expected_valid
           ));
    end
    if (int'(map_victim.units) != BlocksPerSuperblock * SummaryEntries) fail("map victim units");
    if (map_victim.wear) fail("map victim with wear set");
    map_victim_ready = 1'b1;
    step();
    map_victim_ready = 1'b0;
  endtask

  task automatic erase(int superblock, logic expect_accept);
    int waited = 0;
    erase_req_valid = 1'b1;
    erase_req       = superblock_t'(superblock);
    forever begin
      @(posedge clk);
      if (erase_req_ready) break;
    end
    #1;
    erase_req_valid = 1'b0;
    while (!erase_done_valid && waited < 2000) begin
      if (erase_refused && expect_accept) fail("erase refused");
      step();
      waited++;
    end
    if (int'(erase_done.superblock) != superblock) fail("erase done superblock");
    if (erase_done.passed != expect_accept) begin
      fail($sformatf(
           "erase of %0d: passed %0d, expected %0d", superblock, erase_done.passed, expect_accept));
    end
    step();
  endtask

  // No request of either kind is served without a victim of its own kind
  task automatic expect_no_victim(logic map_kind, int cycles);
    if (map_kind) map_req_valid = 1'b1;
    else victim_req_valid = 1'b1;
    repeat (cycles) begin
      @(posedge clk);
      if (map_kind && (map_req_ready || map_victim_valid)) fail("map victim without a candidate");
      if (!map_kind && (victim_req_ready || victim_valid))
        fail("data victim from a map superblock");
    end
    #1;
    map_req_valid    = 1'b0;
    victim_req_valid = 1'b0;
    step();
  endtask

  initial begin
    int value;

    rst_n               = 1'b0;
    cfg                 = '0;
    cfg.reserve         = 2;
    cfg.gc_start        = 4;
    cfg.gc_stop         = 6;
    cfg.wear_threshold  = '1;
    cfg.min_good_blocks = 16'(BlocksPerSuperblock / 2);
    format_start        = 1'b0;
    change_valid        = 1'b0;
    change              = '0;
    sb_req_valid        = 1'b0;
    sb_req_stream       = '0;
    sb_closed_valid     = 1'b0;
    sb_closed           = '0;
    victim_req_valid    = 1'b0;
    victim_ready        = 1'b0;
    map_req_valid       = 1'b0;
    map_victim_ready    = 1'b0;
    erase_req_valid     = 1'b0;
    erase_req           = '0;
    tbl_req_valid       = 1'b0;
    tbl_req             = '0;
    repeat (3) step();
    rst_n = 1'b1;
    while (!init_done) step();

    // Format fills the free FIFO in ascending order
    format_start = 1'b1;
    step();
    format_start = 1'b0;
    while (!formatted) step();

    // Superblocks 0 to 2 and 5 go to the map stream, 3 and 4 to data
    grant(StreamMap, 0);
    grant(StreamMap, 1);
    grant(StreamMap, 2);
    grant(StreamHot, 3);
    grant(StreamGc, 4);
    expect_table(TableState, 0, int'(SbMapOpen), "state");
    expect_table(TableState, 2, int'(SbMapOpen), "state");
    expect_table(TableState, 3, int'(SbOpen), "state");

    // Map units: 3 in superblock 0, 1 each in 1 and 2. Data units: 2 in 3,
    // 4 in 4. Erase counts 5 and 2 make superblock 2 the map victim.
    for (int index = 0; index < 3; index++) send_change_sync('1, entry_in(0, index));
    send_change_sync('1, entry_in(1, 0));
    send_change_sync('1, entry_in(2, 0));
    for (int index = 0; index < 2; index++) send_change_sync('1, entry_in(3, index));
    for (int index = 0; index < 4; index++) send_change_sync('1, entry_in(4, index));
    table_access(TableErase, 1, 1'b1, 5, value);
    table_access(TableErase, 2, 1'b1, 2, value);
    settle(8);
    if (map_closed != 0) fail("map superblocks counted closed while open");

    // With only map superblocks closed, no data victim is served and
    // closed_any stays low
    for (int sb = 0; sb < 3; sb++) close(sb);
    settle(30);
    if (int'(map_closed) != 3) fail($sformatf("map closed count %0d, expected 3", map_closed));
    if (closed_any) fail("closed_any high with only map superblocks closed");
    expect_table(TableState, 1, int'(SbMapClosed), "state");
    expect_no_victim(1'b0, 100);

    // The data victim is the fewest-valid data superblock, never a map one
    close(3);
    close(4);
    settle(30);
    if (!closed_any) fail("closed_any low with data superblocks closed");
    if (int'(map_closed) != 3) fail("map closed count moved with data closes");
    take_data_victim(3, 2);

    // The map victim is the fewest-valid map superblock, erase count breaks
    // the tie between 1 and 2
    take_map_victim(2, 1);
    settle(20);
    if (int'(map_closed) != 2) fail($sformatf("map closed count %0d after take", map_closed));
    if (map_zero) fail("zero raised for a map victim with one live page");
    expect_table(TableState, 2, int'(SbVictim), "state");

    // An erase before the page moved is refused
    erase(2, 1'b0);

    // The page moves to a new map superblock when its write-back passes
    grant(StreamMap, 5);
    send_change_sync(entry_in(2, 0), entry_in(5, 0));
    settle(20);
    if (!map_zero) fail("zero not raised after the last page moved");
    expect_table(TableValid, 5, 1, "valid count");
    erase(2, 1'b1);
    expect_table(TableState, 2, int'(SbFree), "state");
    expect_table(TableErase, 2, 3, "erase count");

    // Next map victim: 1 (one unit) ahead of 0 (three units)
    take_map_victim(1, 1);

    // The last data superblock goes, then only map superblock 0 is closed
    take_data_victim(4, 4);
    settle(20);
    if (closed_any) fail("closed_any high with only a map superblock closed");
    if (int'(map_closed) != 1) fail("map closed count");
    expect_no_victim(1'b0, 100);
    take_map_victim(0, 3);
    settle(20);
    expect_no_victim(1'b1, 100);

    // A map superblock closed later with no valid unit goes first
    close(5);
    grant(StreamMap, 6);
    close(6);
    settle(30);
    take_map_victim(6, 0);
    if (!map_zero) fail("zero not raised for an empty map victim");
    erase(6, 1'b1);
    expect_table(TableState, 5, int'(SbMapClosed), "state");

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
