// Min-tree unit testbench

module tb_mintree;
  import aqf_pkg::*;
  import aqf_blkmgr_pkg::good_t;

  localparam int unsigned Levels = SuperblockWidth;
  // The entry stage, one stage a level and the root register
  localparam int unsigned Latency = Levels + 2;
  localparam int unsigned HistoryDepth = 64;
  localparam int unsigned MaxCycles = 200000;

  typedef struct packed {
    logic         any;
    superblock_t  superblock;
    valid_count_t valid;
    erase_count_t erase;
    superblock_t  min_superblock;
    erase_count_t min_erase;
    erase_count_t max_erase;
    good_t        good;
  } root_t;

  logic         clk;
  logic         rst_n;
  logic         init_done;
  logic         upd_valid;
  logic         upd_ready;
  superblock_t  upd_superblock;
  logic         upd_closed;
  valid_count_t upd_valid_count;
  erase_count_t upd_erase;
  good_t        upd_good;
  logic         idle;
  root_t        root;
  logic         map_init_done;
  logic         map_ready;
  logic         map_idle;
  root_t        map_root;

  aqf_mintree dut (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .init_done_o           (init_done),
      .upd_valid_i           (upd_valid),
      .upd_ready_o           (upd_ready),
      .upd_superblock_i      (upd_superblock),
      .upd_closed_i          (upd_closed),
      .upd_valid_count_i     (upd_valid_count),
      .upd_erase_i           (upd_erase),
      .upd_good_i            (upd_good),
      .idle_o                (idle),
      .root_any_o            (root.any),
      .root_superblock_o     (root.superblock),
      .root_valid_o          (root.valid),
      .root_erase_o          (root.erase),
      .root_good_o           (root.good),
      .erase_min_superblock_o(root.min_superblock),
      .erase_min_o           (root.min_erase),
      .erase_max_o           (root.max_erase)
  );

  // Map tree build, which drops the good count from its RAMs and must give 0
  aqf_mintree #(
      .CarryGood(1'b0)
  ) dut_map (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .init_done_o           (map_init_done),
      .upd_valid_i           (upd_valid),
      .upd_ready_o           (map_ready),
      .upd_superblock_i      (upd_superblock),
      .upd_closed_i          (upd_closed),
      .upd_valid_count_i     (upd_valid_count),
      .upd_erase_i           (upd_erase),
      .upd_good_i            (upd_good),
      .idle_o                (map_idle),
      .root_any_o            (map_root.any),
      .root_superblock_o     (map_root.superblock),
      .root_valid_o          (map_root.valid),
      .root_erase_o          (map_root.erase),
      .root_good_o           (map_root.good),
      .erase_min_superblock_o(map_root.min_superblock),
      .erase_min_o           (map_root.min_erase),
      .erase_max_o           (map_root.max_erase)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Reference leaves
  logic         ref_closed [ Superblocks];
  valid_count_t ref_valid  [ Superblocks];
  erase_count_t ref_erase  [ Superblocks];
  good_t        ref_good   [ Superblocks];

  // Expected root after each cycle's update, and the cycle of the last update
  root_t        history    [HistoryDepth];
  int           last_update[HistoryDepth];
  int           cycle;
  int           errors;
  int           checks;
  int           accepted;
  int           seed;
  string        test_name;

  // Minimum greedy key and minimum erase go to the lowest superblock number
  // on ties. A tree with no closed superblock reports nothing but any = 0.
  function automatic root_t reference_root();
    root_t expected;
    expected = '0;
    for (int index = 0; index < Superblocks; index++) begin
      if (ref_closed[index]) begin
        if (!expected.any || ({ref_valid[index], ref_erase[index]} <
                              {expected.valid, expected.erase})) begin
          expected.superblock = superblock_t'(index);
          expected.valid      = ref_valid[index];
          expected.erase      = ref_erase[index];
          expected.good       = ref_good[index];
        end
        if (!expected.any || (ref_erase[index] < expected.min_erase)) begin
          expected.min_superblock = superblock_t'(index);
          expected.min_erase      = ref_erase[index];
        end
        if (!expected.any || (ref_erase[index] > expected.max_erase)) begin
          expected.max_erase = ref_erase[index];
        end
        expected.any = 1'b1;
      end
    end
    return expected;
  endfunction

  function automatic logic roots_match(root_t actual, root_t expected);
    if (actual.any != expected.any) return 1'b0;
    if (!expected.any) return 1'b1;
    return actual == expected;
  endfunction

  task automatic clear_reference();
    for (int index = 0; index < Superblocks; index++) begin
      ref_closed[index] = 1'b0;
      ref_valid[index]  = '0;
      ref_erase[index]  = '0;
      ref_good[index]   = '0;
    end
    for (int slot = 0; slot < HistoryDepth; slot++) begin
      history[slot]     = '0;
      last_update[slot] = -1000;
    end
  endtask

  // Stimulus for the current cycle, set at the falling edge
  logic         next_valid;
  superblock_t  next_superblock;
  logic         next_closed;
  valid_count_t next_valid_count;
  erase_count_t next_erase;
  good_t        next_good;

  task automatic check_root(string name, root_t actual, root_t expected);
    if (!roots_match(actual, expected)) begin
      errors++;
      if (errors < 10) begin
        $display("[%0d] %s mismatch: got any=%0d sb=%0d key=%0d/%0d good=%0d min=%0d@%0d max=%0d",
                 cycle, name, actual.any, actual.superblock, actual.valid, actual.erase,
                 actual.good, actual.min_erase, actual.min_superblock, actual.max_erase);
        $display("[%0d] %s expected any=%0d sb=%0d key=%0d/%0d good=%0d min=%0d@%0d max=%0d",
                 cycle, name, expected.any, expected.superblock, expected.valid, expected.erase,
                 expected.good, expected.min_erase, expected.min_superblock, expected.max_erase);
      end
    end
  endtask

  // Check the root and apply this cycle's update, at the falling edge
  task automatic step();
    root_t expected;
    root_t expected_map;
    int    slot;
    int    previous;
    @(negedge clk);
    cycle++;
    if (cycle > MaxCycles) begin
      $display("watchdog: %0d cycles", cycle);
      $display("TEST FAILED");
      $finish;
    end

    // Root of the updates taken Latency cycles ago or earlier
    if (rst_n) begin
      slot     = (cycle - Latency) % HistoryDepth;
      expected = history[slot];
      checks++;
      expected_map      = expected;
      expected_map.good = '0;
      check_root("root", root, expected);
      check_root("map root", map_root, expected_map);
      if (idle != (cycle - last_update[(cycle-1)%HistoryDepth] > Latency - 1)) begin
        errors++;
        if (errors < 10) $display("[%0d] idle_o is %0d", cycle, idle);
      end
      if ((map_idle != idle) || (map_ready != upd_ready) || (map_init_done != init_done)) begin
        errors++;
        if (errors < 10) $display("[%0d] map tree handshake differs", cycle);
      end
    end

    // Drive this cycle's update
    upd_valid       = next_valid;
    upd_superblock  = next_superblock;
    upd_closed      = next_closed;
    upd_valid_count = next_valid_count;
    upd_erase       = next_erase;
    upd_good        = next_good;
    previous        = last_update[(cycle-1+HistoryDepth)%HistoryDepth];
    if (next_valid && upd_ready && rst_n) begin
      ref_closed[next_superblock] = next_closed;
      ref_valid[next_superblock]  = next_valid_count;
      ref_erase[next_superblock]  = next_erase;
      ref_good[next_superblock]   = next_good;
      accepted++;
      previous = cycle;
    end
    history[cycle%HistoryDepth]     = reference_root();
    last_update[cycle%HistoryDepth] = previous;
  endtask

  task automatic idle_cycle();
    next_valid = 1'b0;
    step();
  endtask

  // Every update carries a random good count, so that the root's count shows
  // which leaf won
  task automatic update(int index, logic closed, int valid_count, int erase);
    next_valid       = 1'b1;
    next_superblock  = superblock_t'(index);
    next_closed      = closed;
    next_valid_count = valid_count_t'(valid_count);
    next_erase       = erase_count_t'(erase);
    next_good        = good_t'($urandom_range(BlocksPerSuperblock));
    step();
  endtask

  task automatic wait_init();
    while (!init_done) idle_cycle();
  endtask

  // Small ranges so that keys and erase counts tie often
  task automatic random_update(int pool, int base);
    int index;
    index = (base + $urandom_range(pool - 1)) % Superblocks;
    update(index, ($urandom_range(3) != 0), $urandom_range(6), $urandom_range(5));
  endtask

  task automatic apply_reset();
    int hold;
    hold  = 1 + $urandom_range(3);
    rst_n = 1'b0;
    clear_reference();
    for (int count = 0; count < hold; count++) idle_cycle();
    rst_n = 1'b1;
  endtask

  // Back-to-back updates on one leaf, on siblings and on leaves that share
  // only the upper levels of their paths
  task automatic directed_paths();
    for (int count = 0; count < 12; count++) update(5, 1'b1, 12 - count, count);
    for (int count = 0; count < 12; count++) update(4 + (count % 2), 1'b1, count % 3, count);
    for (int level = 0; level < Levels; level++) update(1 << level, 1'b1, 1, level);
    for (int level = 0; level < Levels; level++) update(0, 1'b1, 1, level);
    for (int level = 0; level < Levels; level++) update(1 << level, 1'b0, 0, 0);
    for (int index = 0; index < Superblocks; index++) update(index, 1'b1, 3, index % 4);
    for (int index = Superblocks - 1; index >= 0; index--) update(index, 1'b1, 2, 7 - index % 4);
    for (int count = 0; count < Latency + 2; count++) idle_cycle();
    for (int index = 0; index < Superblocks; index++) update(index, 1'b0, 0, 0);
    for (int count = 0; count < Latency + 2; count++) idle_cycle();
  endtask

  task automatic random_phase(int cycles);
    int pool;
    int base;
    int density;
    for (int count = 0; count < cycles; count++) begin
      if (count % 200 == 0) begin
        pool    = 1 << $urandom_range(Levels);
        base    = $urandom_range(Superblocks - 1);
        density = $urandom_range(100);
      end
      if ($urandom_range(99) < density) begin
        random_update(pool, base);
      end else begin
        idle_cycle();
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    void'($urandom(seed));
    errors     = 0;
    checks     = 0;
    accepted   = 0;
    cycle      = 0;
    next_valid = 1'b0;
    upd_valid  = 1'b0;
    upd_good   = '0;
    rst_n      = 1'b0;
    clear_reference();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    wait_init();
    directed_paths();
    random_phase(20000);

    // Reset in mid-traffic, then an update in the first ready cycle
    apply_reset();
    wait_init();
    random_update(Superblocks, 0);
    random_phase(10000);
    for (int count = 0; count < Latency + 2; count++) idle_cycle();

    $display("mintree: %0d updates, %0d root checks, %0d errors", accepted, checks, errors);
    if (errors == 0 && accepted > 1000) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
