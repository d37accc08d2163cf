// GC testbench for the map victim context of variant /C, with models of the
// block manager's map superblocks, the directory, the map engine's
// load-dirty and write-back, the die scheduler, the buffer and the fence

`timescale 1ns / 1ps

module tb_gc_map;
  import aqf_pkg::*;
  import aqf_gc_pkg::map_page_t;
  import aqf_gc_pkg::MapPages;

  localparam int unsigned BalanceWidth = 2 * ValidCountWidth + 2;
  localparam int unsigned MaxCycles = 200000;
  localparam int unsigned SlotsPerBlock = PagesPerBlock - 1;
  localparam int unsigned MoveSuperblock = Superblocks - 1;
  localparam int unsigned ElsewhereSuperblock = Superblocks - 2;
  localparam int unsigned DataVictim = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.5 clk = ~clk;

  // DUT ports
  cfg_t                           cfg;
  superblock_count_t              free_count;
  logic                           quiet;
  logic                           victim_req_valid;
  logic                           victim_req_ready;
  logic                           victim_valid;
  logic                           victim_ready;
  victim_t                        victim;
  logic                           victim_avail;
  superblock_count_t              map_closed;
  logic                           map_req_valid;
  logic                           map_req_ready;
  logic                           map_victim_valid;
  logic                           map_victim_ready;
  victim_t                        map_victim;
  logic                           map_zero;
  logic                           dir_req_valid;
  logic                           dir_req_ready;
  map_page_t                      dir_req_page;
  logic                           dir_rsp_valid;
  map_entry_t                     dir_rsp;
  logic                           load_dirty_valid;
  logic                           load_dirty_ready;
  map_page_t                      load_dirty_page;
  logic                           map_placed;
  logic                           map_flush;
  logic                           erase_req_valid;
  logic                           erase_req_ready;
  superblock_t                    erase_req;
  logic                           erase_done_valid;
  erase_done_t                    erase_done;
  logic                           die_req_valid;
  logic                           die_req_ready;
  die_req_t                       die_req;
  logic                           die_cpl_valid;
  die_cpl_t                       die_cpl;
  logic                           map_check_valid;
  map_req_t                       map_check;
  logic                           gc_unit_valid;
  gc_unit_t                       gc_unit;
  logic                           host_pace_ok;
  logic                           host_placed;
  logic                           gc_placed;
  logic                           fence_flip;
  logic                           fence_drained;
  logic                           buf_cmd_valid;
  logic                           buf_cmd_ready;
  buf_cmd_t                       buf_cmd;
  logic                           buf_rsp_valid;
  buf_rsp_t                       buf_rsp;
  logic                           own_valid;
  logic                           own_ready;
  handle_t                        own_handle;
  logic signed [BalanceWidth-1:0] balance;
  handle_t                        no_scrub_handles[Planes][SummaryHandles];

  assign no_scrub_handles = '{default: '0};

  aqf_gc u_dut (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .cfg_i                 (cfg),
      .free_count_i          (free_count),
      .enable_i              (1'b1),
      .hold_i                (1'b0),
      .scrub_hold_i          (1'b0),
      .stop_i                (1'b0),
      .format_i              (1'b0),
      .host_offered_i        (1'b0),
      .quiet_o               (quiet),
      .victim_req_valid_o    (victim_req_valid),
      .victim_req_ready_i    (victim_req_ready),
      .victim_valid_i        (victim_valid),
      .victim_ready_o        (victim_ready),
      .victim_i              (victim),
      .victim_avail_i        (victim_avail),
      .map_closed_count_i    (map_closed),
      .map_victim_req_valid_o(map_req_valid),
      .map_victim_req_ready_i(map_req_ready),
      .map_victim_valid_i    (map_victim_valid),
      .map_victim_ready_o    (map_victim_ready),
      .map_victim_i          (map_victim),
      .map_victim_zero_i     (map_zero),
      .dir_req_valid_o       (dir_req_valid),
      .dir_req_ready_i       (dir_req_ready),
      .dir_req_page_o        (dir_req_page),
      .dir_rsp_valid_i       (dir_rsp_valid),
      .dir_rsp_i             (dir_rsp),
      .load_dirty_valid_o    (load_dirty_valid),
      .load_dirty_ready_i    (load_dirty_ready),
      .load_dirty_page_o     (load_dirty_page),
      .map_placed_i          (map_placed),
      .map_flush_o           (map_flush),
      .erase_req_valid_o     (erase_req_valid),
      .erase_req_ready_i     (erase_req_ready),
      .erase_req_o           (erase_req),
      .erase_done_valid_i    (erase_done_valid),
      .erase_done_ready_o    (),
      .erase_done_i          (erase_done),
      .die_req_valid_o       (die_req_valid),
      .die_req_ready_i       (die_req_ready),
      .die_req_o             (die_req),
      .die_cpl_valid_i       (die_cpl_valid),
      .die_cpl_ready_o       (),
      .die_cpl_i             (die_cpl),
      .map_req_valid_o       (map_check_valid),
      .map_req_ready_i       (1'b1),
      .map_req_o             (map_check),
      .map_rsp_valid_i       (1'b0),
      .map_rsp_ready_o       (),
      .map_rsp_i             ('0),
      .place_rsp_valid_i     (1'b0),
      .place_rsp_ready_o     (),
      .place_rsp_i           ('0),
      .gc_unit_valid_o       (gc_unit_valid),
      .gc_unit_ready_i       (1'b1),
      .gc_drop_i             (1'b0),
      .gc_unit_o             (gc_unit),
      .host_pace_ok_o        (host_pace_ok),
      .host_taken_i          (host_placed),
      .gc_placed_i           (gc_placed),
      .gc_durable_i          ('0),
      .gc_placed_total_i     ('0),
      .scrub_valid_i         (1'b0),
      .scrub_ready_o         (),
      .scrub_superblock_i    ('0),
      .scrub_die_i           ('0),
      .scrub_planes_i        ('0),
      .scrub_handles_i       (no_scrub_handles),
      .scrub_done_o          (),
      .read_fence_flip_o     (fence_flip),
      .read_fence_drained_i  (fence_drained),
      .buf_cmd_valid_o       (buf_cmd_valid),
      .buf_cmd_ready_i       (buf_cmd_ready),
      .buf_cmd_o             (buf_cmd),
      .buf_rsp_valid_i       (buf_rsp_valid),
      .buf_rsp_ready_o       (),
      .buf_rsp_i             (buf_rsp),
      .own_valid_i           (own_valid),
      .own_ready_o           (own_ready),
      .own_handle_i          (own_handle),
      .gc_data_release_i     (1'b0),
      .gc_active_o           (),
      .victim_valid_count_o  (),
      .victim_units_o        (),
      .credit_balance_o      (balance),
      .lost_valid_o          (),
      .lost_pua_o            (),
      .lost_lpn_o            ()
  );

  int cycle = 0;
  int errors = 0;

  function automatic void error(string message);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, message);
  endfunction

  function automatic bit chance(int percent);
    return ($urandom_range(99) < percent);
  endfunction

  function automatic int between(int low, int high);
    return $urandom_range(high, low);
  endfunction

  function automatic map_entry_t slot_entry(int sb, int block, int slot);
    pua_t pua;
    pua            = '0;
    pua.superblock = superblock_t'(sb);
    pua.page       = page_t'(slot);
    pua.die        = die_t'(block / Planes);
    pua.plane      = plane_t'(block % Planes);
    return pua_to_entry(pua);
  endfunction

  function automatic bit in_superblock(map_entry_t entry, int sb);
    return entry_is_pua(entry) && (int'(entry_to_pua(entry).superblock) == sb);
  endfunction

  // Directory and summaries. summary[block][slot] is the translation page
  // written in that page slot of the current map victim, or -1 for pads.
  map_entry_t dir[MapPages];
  int summary[BlocksPerSuperblock][SlotsPerBlock];
  block_mask_t victim_retired;
  bit bad_block[BlocksPerSuperblock];
  int current_sb = -1;
  bit live_at_take[MapPages];
  int loads[MapPages];
  int live_count;
  bit victim_given;
  bit victim_latched;
  bit sweep_victim;
  int zero_cycle;
  int zero_delay[$];
  int next_move_slot = 0;
  int victims_done = 0;
  int loads_total = 0;
  int loads_expected = 0;

  function automatic int live_now(int sb);
    int count = 0;
    for (int page = 0; page < MapPages; page++) begin
      if (in_superblock(dir[page], sb)) count++;
    end
    return count;
  endfunction

  // A new map victim: random translation pages in random slots, some pages
  // twice, and the directory pointing at one slot of some of them
  task automatic plan_victim(int sb, bit unreadable);
    int slots_of[MapPages][$];
    current_sb     = sb;
    victim_retired = '0;
    sweep_victim   = unreadable;
    for (int block = 0; block < BlocksPerSuperblock; block++) begin
      bad_block[block] = 1'b0;
      if (chance(15)) victim_retired[block] = 1'b1;
      for (int slot = 0; slot < SlotsPerBlock; slot++) begin
        summary[block][slot] = -1;
        if (!victim_retired[block] && chance(12)) begin
          int page = between(0, MapPages - 1);
          summary[block][slot] = page;
          slots_of[page].push_back(block * SlotsPerBlock + slot);
        end
      end
    end
    // An unreadable summary hides one live page, found only by the sweep
    if (unreadable) begin
      for (int block = 0; block < BlocksPerSuperblock; block++) begin
        if (!victim_retired[block]) begin
          int page = between(0, MapPages - 1);
          bad_block[block] = 1'b1;
          summary[block][0] = page;
          slots_of[page].delete();
          slots_of[page].push_back(block * SlotsPerBlock);
          break;
        end
      end
    end
    for (int page = 0; page < MapPages; page++) begin
      loads[page] = 0;
      if (slots_of[page].size() == 1 && bad_block[slots_of[page][0] / SlotsPerBlock]) begin
        dir[page] = slot_entry(sb, slots_of[page][0] / SlotsPerBlock, 0);
      end else if (slots_of[page].size() != 0 && chance(65)) begin
        int pick = slots_of[page][between(0, slots_of[page].size() - 1)];
        dir[page] = slot_entry(sb, pick / SlotsPerBlock, pick % SlotsPerBlock);
      end else if (chance(80)) begin
        dir[page] = slot_entry(ElsewhereSuperblock, 0, page);
      end else begin
        dir[page] = '1;
      end
      live_at_take[page] = in_superblock(dir[page], sb);
    end
    live_count = live_now(sb);
    loads_expected += live_count;
    victim_given = 1'b0;
    victim_latched = 1'b0;
    zero_cycle = -1;
  endtask

  // Summary reads held back for the data victim of the pacing phase
  typedef struct {
    int       due;
    die_cpl_t cpl;
  } pending_cpl_t;

  typedef struct {
    int       due;
    buf_rsp_t rsp;
  } pending_rsp_t;

  typedef struct {
    int block;
    int unit;
    bit filled;
  } handle_use_t;

  // A moved page that the engine would write back on its own, or only on a
  // flush
  typedef struct {
    int        due;
    map_page_t page;
    bit        on_flush;
  } pending_move_t;

  pending_cpl_t  cpl_pending [$];
  pending_rsp_t  rsp_pending [$];
  pending_move_t move_pending[$];
  handle_use_t   handle_use  [int];
  bit            released    [int];
  int            next_handle = 1;
  int            dir_due = -1;
  map_entry_t    dir_value;
  bit            dir_waiting = 1'b0;
  int            fence_flip_cycle = -1;
  int            fence_low_until = -1;
  int            drained_cycle = -1;
  int            erase_due = -1;
  superblock_t   erase_sb;
  int            ready_pct = 70;
  bit            hold_data_reads = 1'b1;
  int            erases_seen = 0;
  int            last_req_cycle = -1;
  int            flush_cycles = 0;

  function automatic logic [BufDataWidth-1:0] summary_word(int block, int unit, int word);
    logic [BufDataWidth-1:0] data;
    for (int lane = 0; lane < BufDataWidth / 32; lane++) begin
      int entry = unit * EntriesPerHandle + word * (BufDataWidth / 32) + lane;
      host_lpn_t value = PadLpn;
      if (entry < SummaryEntries && summary[block][entry/UnitsPerPage] >= 0) begin
        value = 32'h8000_0000 | 32'(summary[block][entry/UnitsPerPage]);
      end
      data[lane*32+:32] = value;
    end
    return data;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) begin
      $display("TEST FAILED: cycle watchdog at %0d", cycle);
      $finish;
    end

    if (rst_n) begin
      // Map victim request only while the closed map superblocks exceed the
      // limit
      if (map_req_valid && (last_req_cycle != cycle - 1) && !(map_closed > cfg.map_footprint_limit)) begin
        error($sformatf("map victim asked for with %0d closed and limit %0d", map_closed,
                        cfg.map_footprint_limit));
      end
      if (map_req_valid) last_req_cycle = cycle;
      if (map_req_valid && map_req_ready) begin
        if (current_sb < 0) error("map victim request taken without a plan");
        victim_given = 1'b1;
      end
      if (map_victim_valid && map_victim_ready) begin
        victim_latched = 1'b1;
        map_closed <= map_closed - 1'b1;
      end

      // Directory port, one read at a time
      if (dir_rsp_valid) dir_waiting = 1'b0;
      if (dir_req_valid && dir_req_ready) begin
        if (dir_waiting) error("second directory read in flight");
        if (!victim_latched) error("directory read without a map victim");
        dir_waiting = 1'b1;
        dir_value   = dir[int'(dir_req_page)];
        dir_due     = cycle + between(1, 4);
      end
      dir_rsp_valid <= 1'b0;
      if (dir_waiting && dir_due == cycle) begin
        dir_rsp_valid <= 1'b1;
        dir_rsp       <= dir_value;
      end
      dir_req_ready <= chance(ready_pct);

      // Load-dirty: the page must have been live at the take and, outside a
      // directory sweep, be loaded once. Its write-back moves it later.
      if (load_dirty_valid && load_dirty_ready) begin
        int page;
        page = int'(load_dirty_page);
        loads_total++;
        if (!victim_latched) error("load-dirty without a map victim");
        if (!live_at_take[page]) error($sformatf("load-dirty of page %0d, not live in victim", page));
        if (!in_superblock(dir[page], current_sb) && !sweep_victim) begin
          error($sformatf("load-dirty of page %0d, which has moved", page));
        end
        if (loads[page] != 0 && !sweep_victim) error($sformatf("page %0d loaded twice", page));
        if (loads[page] == 0) begin
          pending_move_t move;
          move.due      = cycle + between(10, 150);
          move.page     = load_dirty_page;
          move.on_flush = chance(40);
          move_pending.push_back(move);
        end
        loads[page]++;
      end
      load_dirty_ready <= chance(ready_pct);
      for (int index = 0; index < move_pending.size(); index++) begin
        if (move_pending[index].due <= cycle && (!move_pending[index].on_flush || map_flush)) begin
          int page;
          page = int'(move_pending[index].page);
          if (in_superblock(dir[page], current_sb)) begin
            dir[page] = slot_entry(MoveSuperblock, 0, next_move_slot % SlotsPerBlock);
            next_move_slot++;
          end
          move_pending.delete(index);
          break;
        end
      end

      // A flush only once every live page has been loaded, and not after
      // the count has been seen at zero
      if (map_flush) begin
        flush_cycles++;
        if (!victim_latched) error("flush without a map victim");
        for (int page = 0; page < MapPages; page++) begin
          if (live_at_take[page] && loads[page] == 0) error("flush before every live page was loaded");
        end
        if (zero_cycle >= 0 && cycle > zero_cycle + 5) error("flush after the count reached zero");
      end

      // The block manager's count reaches zero a few cycles after the last
      // move
      if (victim_given && live_now(current_sb) == 0 && zero_cycle < 0) zero_cycle = cycle;
      map_zero <= victim_given && (zero_cycle >= 0) && (cycle >= zero_cycle + 3);

      // Die reads: summaries of the map victim complete out of order, those
      // of the data victim are held
      if (die_req_valid && die_req_ready) begin
        int block;
        int unit;
        block = int'(die_req.die) * Planes;
        unit  = int'(die_req.unit);
        for (int plane = 0; plane < Planes; plane++) begin
          if (die_req.planes[plane]) block = int'(die_req.die) * Planes + plane;
        end
        if (die_req.cls != ClassGcRead || int'(die_req.page) != PagesPerBlock - 1 ||
            die_req.count != 1) begin
          error("die read that is not a summary read");
        end
        if (handle_use.exists(int'(die_req.handle))) error("summary read into a used handle");
        handle_use[int'(die_req.handle)] = '{block: block, unit: unit, filled: 1'b0};
        if (int'(die_req.block) == current_sb && victim_latched) begin
          pending_cpl_t pending;
          if (victim_retired[block]) error("summary read of a retired block");
          pending.due        = cycle + between(3, 60);
          pending.cpl        = '0;
          pending.cpl.cls    = ClassGcRead;
          pending.cpl.die    = die_req.die;
          pending.cpl.ctx    = die_req.ctx;
          pending.cpl.status = bad_block[block] ? FlashUncorrectable : FlashPass;
          handle_use[int'(die_req.handle)].filled = !bad_block[block];
          cpl_pending.push_back(pending);
        end else if (int'(die_req.block) != DataVictim || !hold_data_reads) begin
          error($sformatf("summary read of superblock %0d", die_req.block));
        end
      end
      die_req_ready <= chance(ready_pct);
      die_cpl_valid <= 1'b0;
      for (int index = 0; index < cpl_pending.size(); index++) begin
        if (cpl_pending[index].due <= cycle) begin
          die_cpl_valid <= 1'b1;
          die_cpl       <= cpl_pending[index].cpl;
          cpl_pending.delete(index);
          break;
        end
      end

      // Buffer: word reads answered in order, every handle released once
      if (buf_cmd_valid && buf_cmd_ready) begin
        int handle;
        handle = int'(buf_cmd.handle);
        if (!handle_use.exists(handle) || released.exists(handle)) begin
          error($sformatf("buffer command on handle %0d not held", handle));
        end else if (buf_cmd.op == BufRelease) begin
          released[handle] = 1'b1;
        end else if (buf_cmd.op == BufRead) begin
          pending_rsp_t pending;
          if (!handle_use[handle].filled) error("word read of an unread summary");
          pending.rsp      = '0;
          pending.rsp.op   = BufRead;
          pending.rsp.ctx  = buf_cmd.ctx;
          pending.rsp.data = summary_word(handle_use[handle].block, handle_use[handle].unit,
                                          int'(buf_cmd.word));
          pending.due = (rsp_pending.size() != 0) ? rsp_pending[$].due + 1 : cycle + between(1, 4);
          rsp_pending.push_back(pending);
        end else begin
          error("unexpected buffer command");
        end
      end
      buf_cmd_ready <= chance(ready_pct);
      buf_rsp_valid <= 1'b0;
      if (rsp_pending.size() != 0 && rsp_pending[0].due <= cycle) begin
        buf_rsp_valid <= 1'b1;
        buf_rsp       <= rsp_pending.pop_front().rsp;
      end
      if (own_valid && own_ready) begin
        next_handle++;
        own_handle <= handle_t'(next_handle);
      end

      // Read fence
      if (fence_flip) begin
        fence_flip_cycle = cycle;
        fence_low_until  = cycle + between(2, 12);
      end
      fence_drained <= !fence_flip && (cycle >= fence_low_until);
      if (!fence_flip && cycle >= fence_low_until && fence_flip_cycle >= 0 && drained_cycle < fence_flip_cycle) begin
        drained_cycle = cycle;
      end

      // Erase: only the map victim, only at zero, after a fence that was
      // flipped once the count had reached zero
      if (erase_req_valid && erase_req_ready) begin
        erases_seen++;
        if (int'(erase_req) != current_sb) error($sformatf("erase of %0d", erase_req));
        if (live_now(current_sb) != 0) error("erase of a map victim with live pages");
        if (zero_cycle < 0 || fence_flip_cycle <= zero_cycle) error("erase without a fence after zero");
        if (drained_cycle < fence_flip_cycle) error("erase before the fence drained");
        for (int page = 0; page < MapPages; page++) begin
          if (live_at_take[page] && loads[page] == 0) error($sformatf("live page %0d never loaded", page));
        end
        erase_due = cycle + 10;
        erase_sb  = erase_req;
        victims_done++;
      end
      erase_req_ready <= chance(ready_pct);
      erase_done_valid <= 1'b0;
      if (erase_due == cycle) begin
        erase_done_valid <= 1'b1;
        erase_done       <= '{superblock: erase_sb, passed: 1'b1};
      end
    end
  end

  // Map victim offer from the block manager model
  always @(posedge clk) begin
    if (rst_n) begin
      map_req_ready <= map_req_valid && !map_req_ready && victim_given == 1'b0 && current_sb >= 0 &&
                       chance(30);
      if (map_req_valid && map_req_ready) begin
        map_victim_valid <= 1'b1;
        map_victim       <= '{superblock: superblock_t'(current_sb), valid: valid_count_t'(UnitsPerPage * live_count),
                             units: valid_count_t'(BlocksPerSuperblock * SlotsPerBlock), wear: 1'b0, pair_valid: '0, pair_units: '0,
                             retired: victim_retired};
      end else if (map_victim_ready) begin
        map_victim_valid <= 1'b0;
      end
    end
  end

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic run_victim(int sb, bit unreadable);
    int start = cycle;
    int done_before = victims_done;
    plan_victim(sb, unreadable);
    $display("map victim %0d: %0d live pages%s", sb, live_count, unreadable ? ", unreadable summary" : "");
    while (victims_done == done_before && cycle < start + 40000) @(posedge clk);
    if (victims_done == done_before) error($sformatf("map victim %0d not erased", sb));
    wait_cycles(20);
  endtask

  // Credit step checks: a pulse in cycle t is in the balance from t + 2
  typedef enum int {
    PulseHost,
    PulseGc,
    PulseMap
  } pulse_e;

  task automatic pulse(pulse_e kind, int expected, bit paced);
    @(posedge clk);
    host_placed <= (kind == PulseHost);
    gc_placed   <= (kind == PulseGc);
    map_placed  <= (kind == PulseMap);
    @(posedge clk);
    host_placed <= 1'b0;
    gc_placed   <= 1'b0;
    map_placed  <= 1'b0;
    wait_cycles(3);
    if (int'(balance) != expected) begin
      error($sformatf("balance %0d, expected %0d", balance, expected));
    end
    if (host_pace_ok == paced) begin
      error($sformatf("host_pace_ok %0d with balance %0d", host_pace_ok, balance));
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    cfg                     = '0;
    cfg.gc_start            = 4;
    cfg.gc_stop             = 6;
    cfg.map_footprint_limit = 2;
    free_count              = 20;
    victim_req_ready        = 1'b0;
    victim_valid            = 1'b0;
    victim                  = '0;
    victim_avail            = 1'b0;
    map_closed              = 2;
    map_req_ready           = 1'b0;
    map_victim_valid        = 1'b0;
    map_victim              = '0;
    map_zero                = 1'b0;
    dir_req_ready           = 1'b0;
    dir_rsp_valid           = 1'b0;
    dir_rsp                 = '0;
    load_dirty_ready        = 1'b0;
    map_placed              = 1'b0;
    host_placed             = 1'b0;
    gc_placed               = 1'b0;
    erase_req_ready         = 1'b0;
    erase_done_valid        = 1'b0;
    erase_done              = '0;
    die_req_ready           = 1'b0;
    die_cpl_valid           = 1'b0;
    die_cpl                 = '0;
    fence_drained           = 1'b1;
    buf_cmd_ready           = 1'b0;
    buf_rsp_valid           = 1'b0;
    buf_rsp                 = '0;
    own_valid               = 1'b1;
    own_handle              = handle_t'(1);
    for (int page = 0; page < MapPages; page++) dir[page] = '1;

    wait_cycles(4);
    rst_n = 1'b1;

    // At the limit nothing is asked for
    wait_cycles(200);
    if (victim_given) error("map victim taken at the limit");

    // Three map victims over the limit of 2, one of them with an unreadable
    // summary, then a limit of 0 with one more
    map_closed = 5;
    run_victim(10, 1'b0);
    run_victim(11, 1'b1);
    run_victim(12, 1'b0);
    wait_cycles(200);
    if (int'(map_closed) != 2) error($sformatf("%0d map closed left, expected 2", map_closed));
    cfg.map_footprint_limit = 0;
    ready_pct = 100;
    run_victim(13, 1'b0);
    ready_pct = 50;
    run_victim(14, 1'b0);
    if (map_closed != 0) error("map victims left over the limit of 0");
    if (!quiet) error("GC not quiet after the map victims");

    // Pacing: a data victim with V = 10 of U = 60 whose summary reads never
    // complete, so it stays in collection. GC units earn U - V, host units
    // below the start watermark cost V, and map units move nothing.
    current_sb = -1;
    free_count = 2;
    victim_avail = 1'b1;
    while (!victim_req_valid) @(posedge clk);
    @(posedge clk);
    victim_req_ready <= 1'b1;
    @(posedge clk);
    victim_req_ready <= 1'b0;
    victim_valid <= 1'b1;
    victim <= '{superblock: superblock_t'(DataVictim), valid: valid_count_t'(10),
                units: valid_count_t'(60), wear: 1'b0, pair_valid: '0, pair_units: '0, retired: '0};
    while (!(victim_valid && victim_ready)) @(posedge clk);
    victim_valid <= 1'b0;
    wait_cycles(10);
    if (balance != 0) error("balance not zero at the latch");
    pulse(PulseHost, -10, 1'b1);
    pulse(PulseMap, -10, 1'b1);
    pulse(PulseGc, 40, 1'b0);
    pulse(PulseMap, 40, 1'b0);
    for (int index = 0; index < 5; index++) begin
      pulse(PulseHost, 30 - 10 * index, (30 - 10 * index) < 0);
    end
    pulse(PulseMap, -10, 1'b1);
    pulse(PulseGc, 40, 1'b0);

    $display("%0d map victims erased, %0d load-dirty requests, %0d pages live at their takes, %0d flush cycles",
             victims_done, loads_total, loads_expected, flush_cycles);
    if (victims_done != 5) error("not every map victim was erased");
    if (flush_cycles == 0) error("no flush was seen");
    if (loads_expected == 0) error("no live page in any victim");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
