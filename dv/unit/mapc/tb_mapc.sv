// Unit testbench of the map engine /C

module tb_mapc;

  import aqf_pkg::*;
  import aqf_mapc_pkg::*;

  localparam int unsigned Handles = 96;
  localparam int unsigned LpnSpace = TranslationPages * EntriesPerTranslationPage;
  localparam longint Watchdog = 600000;

  typedef bit [BufDataWidth-1:0] word_t;
  typedef word_t image_t[SegmentWords];

  typedef enum int {
    OwnFree  = 0,
    OwnPool  = 1,
    OwnMap   = 2,
    OwnAlloc = 3
  } owner_e;

  typedef struct {
    map_rsp_t rsp;
    longint   accepted;
  } expect_t;

  typedef struct {
    pua_t    pua;
    handle_t handle;
    die_ctx_t ctx;
    longint  due;
  } read_t;

  typedef struct {
    int      page;
    handle_t handles[4];
    pua_t    pua;
    longint  placed_due;
    longint  passed_due;
    bit      placed;
    image_t  images[4];
  } program_t;

  // Clock, reset and DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  cfg_t                       cfg;
  logic                       init_done;
  logic                       invalidate;
  logic                       invalidate_busy;
  logic                       quiesce;
  logic                       quiesce_done;
  logic        [MapPorts-1:0] req_valid;
  logic        [MapPorts-1:0] req_ready;
  map_req_t                   req              [MapPorts];
  logic        [MapPorts-1:0] rsp_valid;
  logic        [MapPorts-1:0] rsp_ready;
  map_rsp_t                   rsp              [MapPorts];
  logic                       change_valid;
  logic                       change_ready;
  map_change_t                change;
  logic                       dir_req_valid;
  logic                       dir_req_ready;
  dir_req_t                   dir_req;
  logic                       dir_rsp_valid;
  logic                       dir_rsp_ready;
  map_entry_t                 dir_rsp;
  logic                       load_dirty_valid;
  logic                       load_dirty_ready;
  tpage_t                     load_dirty_page;
  logic                       own_valid;
  logic                       own_ready;
  handle_t                    own_handle;
  logic                       buf_cmd_valid;
  logic                       buf_cmd_ready;
  buf_cmd_t                   buf_cmd;
  logic                       buf_rsp_valid;
  logic                       buf_rsp_ready;
  buf_rsp_t                   buf_rsp;
  logic                       die_req_valid;
  logic                       die_req_ready;
  die_req_t                   die_req;
  logic                       die_cpl_valid;
  logic                       die_cpl_ready;
  die_cpl_t                   die_cpl;
  logic                       map_unit_valid;
  logic                       map_unit_ready;
  map_unit_t                  map_unit;
  logic                       map_placed_valid;
  pua_t                       map_placed;
  logic                       map_passed_valid;
  pua_t                       map_passed;
  logic                       map_failed_valid;
  pua_t                       map_failed;

  aqf_map_nand dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .cfg_i             (cfg),
      .init_done_o       (init_done),
      .invalidate_i      (invalidate),
      .invalidate_busy_o (invalidate_busy),
      .quiesce_i         (quiesce),
      .quiesce_done_o    (quiesce_done),
      .req_valid_i       (req_valid),
      .req_ready_o       (req_ready),
      .req_i             (req),
      .rsp_valid_o       (rsp_valid),
      .rsp_ready_i       (rsp_ready),
      .rsp_o             (rsp),
      .change_valid_o    (change_valid),
      .change_ready_i    (change_ready),
      .change_o          (change),
      .dir_req_valid_i   (dir_req_valid),
      .dir_req_ready_o   (dir_req_ready),
      .dir_req_i         (dir_req),
      .dir_rsp_valid_o   (dir_rsp_valid),
      .dir_rsp_ready_i   (dir_rsp_ready),
      .dir_rsp_o         (dir_rsp),
      .load_dirty_valid_i(load_dirty_valid),
      .load_dirty_ready_o(load_dirty_ready),
      .load_dirty_page_i (load_dirty_page),
      .own_valid_i       (own_valid),
      .own_ready_o       (own_ready),
      .own_handle_i      (own_handle),
      // The shares are kept at the top
      .dir_change_valid_o(),
      .dir_change_ready_i(1'b1),
      .dir_change_o      (),
      .fence_flip_i      (1'b0),
      .fence_drained_o   (),
      .own_load_take_o   (),
      .own_wb_take_o     (),
      .own_wb_ok_i       (1'b1),
      .buf_cmd_valid_o   (buf_cmd_valid),
      .buf_cmd_ready_i   (buf_cmd_ready),
      .buf_cmd_o         (buf_cmd),
      .buf_rsp_valid_i   (buf_rsp_valid),
      .buf_rsp_ready_o   (buf_rsp_ready),
      .buf_rsp_i         (buf_rsp),
      .die_req_valid_o   (die_req_valid),
      .die_req_ready_i   (die_req_ready),
      .die_req_o         (die_req),
      .die_cpl_valid_i   (die_cpl_valid),
      .die_cpl_ready_o   (die_cpl_ready),
      .die_cpl_i         (die_cpl),
      .map_unit_valid_o  (map_unit_valid),
      .map_unit_ready_i  (map_unit_ready),
      .map_unit_o        (map_unit),
      .map_placed_valid_i(map_placed_valid),
      .map_placed_i      (map_placed),
      .map_passed_valid_i(map_passed_valid),
      .map_passed_i      (map_passed),
      .map_failed_valid_i(map_failed_valid),
      .map_failed_i      (map_failed)
  );

  // Test state
  longint cycle = 0;
  int errors = 0;
  int backpressure = 30;
  int pass_min = 100;
  int pass_span = 500;
  bit pass_hold = 0;
  // Percentage of map programs that fail instead of passing
  int fail_percent = 0;
  int fails = 0;
  int resent = 0;
  bit traffic = 0;
  int offer = 50;
  int ctx_next = 1;
  int hot_base = 0;

  // Reference map and expectations
  map_entry_t ref_map[LpnSpace];
  expect_t expected[MapPorts][int];
  int change_bag[longint];
  int change_owed = 0;
  map_req_t req_queue[MapPorts][$];
  longint latency_sum = 0;
  int results = 0;
  // Host read port: cycle of the last offer and of the last result
  longint host_offer_cycle = 0;
  longint host_result_cycle = 0;

  // Buffer, NAND and allocator models
  image_t images[Handles];
  owner_e owner[Handles];
  handle_t free_list[$];
  word_t flash[longint];
  bit flash_units[int];
  read_t reads[$];
  struct packed {
    word_t data;
    logic [BufCtxWidth-1:0] ctx;
  } buf_answers[$];
  longint buf_answer_due[$];
  program_t programs[$];
  handle_t unit_group[$];
  int unit_group_page = -1;
  int page_busy[int];
  int page_dir[int];
  int writebacks[int];
  int passes[int];
  // Handles and images of a failed page, which must come back unchanged
  bit failed_pages[int];
  handle_t failed_handles[int];
  word_t failed_words[longint];
  int next_page_slot = 0;
  int die_reads = 0;
  int stale_unit = -1;

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic void fail(string text);
    $display("[%0d] ERROR %s", cycle, text);
    errors++;
  endfunction

  // Model reset: the buffer manager, die scheduler and allocator share the reset
  task automatic models_reset();
    free_list.delete();
    for (int h = 0; h < Handles; h++) begin
      owner[h] = OwnFree;
      free_list.push_back(handle_t'(h));
    end
    reads.delete();
    buf_answers.delete();
    buf_answer_due.delete();
    programs.delete();
    unit_group.delete();
    page_busy.delete();
    page_dir.delete();
    failed_pages.delete();
    failed_handles.delete();
    failed_words.delete();
    for (int p = 0; p < MapPorts; p++) begin
      expected[p].delete();
      req_queue[p].delete();
    end
    change_bag.delete();
    change_owed = 0;
    for (int n = 0; n < LpnSpace; n++) ref_map[n] = MapUnmapped;
  endtask

  // Everything the models do, once per cycle
  always @(posedge clk) begin
    cycle++;
    if (cycle > Watchdog) begin
      $display("[%0d] ERROR watchdog expired", cycle);
      $display("TEST FAILED");
      $finish;
    end
    if (!rst_n) begin
      req_valid        <= '0;
      rsp_ready        <= '0;
      change_ready     <= 1'b0;
      own_valid        <= 1'b0;
      buf_cmd_ready    <= 1'b0;
      buf_rsp_valid    <= 1'b0;
      die_req_ready    <= 1'b0;
      die_cpl_valid    <= 1'b0;
      map_unit_ready   <= 1'b0;
      map_placed_valid <= 1'b0;
      map_passed_valid <= 1'b0;
      map_failed_valid <= 1'b0;
    end else begin
      // Accepted requests update the reference in acceptance order
      for (int p = 0; p < MapPorts; p++) begin
        if (req_valid[p] && req_ready[p]) begin
          expect_t e;
          map_entry_t old;
          old = ref_map[req[p].lpn];
          e.rsp.ctx = req[p].ctx;
          e.rsp.lpn = req[p].lpn;
          e.rsp.old_entry = old;
          e.rsp.applied = (req[p].op == MapUpdate) ||
                          ((req[p].op == MapCas) && (old == req[p].expected));
          e.accepted = cycle;
          if (e.rsp.applied) begin
            ref_map[req[p].lpn] = req[p].new_entry;
            change_bag[{old, req[p].new_entry}]++;
            change_owed++;
          end
          expected[p][int'(req[p].ctx)] = e;
        end
      end

      // Results and changes
      for (int p = 0; p < MapPorts; p++) begin
        if (rsp_valid[p] && rsp_ready[p]) begin
          if (!expected[p].exists(int'(rsp[p].ctx))) begin
            fail($sformatf("port %0d result with unknown ctx %0d", p, rsp[p].ctx));
          end else begin
            expect_t e;
            e = expected[p][int'(rsp[p].ctx)];
            if (rsp[p] != e.rsp) begin
              fail($sformatf(
                   "port %0d lpn %0d: got old %h applied %0d, expected lpn %0d old %h applied %0d",
                   p,
                   rsp[p].lpn,
                   rsp[p].old_entry,
                   rsp[p].applied,
                   e.rsp.lpn,
                   e.rsp.old_entry,
                   e.rsp.applied
                   ));
            end
            latency_sum += cycle - e.accepted;
            results++;
            if (p == MapPortHostRead) host_result_cycle = cycle;
            expected[p].delete(int'(rsp[p].ctx));
          end
        end
      end
      if (change_valid && change_ready) begin
        longint key;
        key = {change.old_entry, change.new_entry};
        if (!change_bag.exists(key) || change_bag[key] == 0) begin
          fail($sformatf("change %h -> %h not owed", change.old_entry, change.new_entry));
        end else begin
          change_bag[key]--;
          change_owed--;
        end
      end

      // Request drivers
      for (int p = 0; p < MapPorts; p++) begin
        if (!req_valid[p] || req_ready[p]) begin
          if (req_queue[p].size() > 0 && chance(offer)) begin
            req[p] <= req_queue[p].pop_front();
            req_valid[p] <= 1'b1;
            if (p == MapPortHostRead) host_offer_cycle = cycle;
          end else begin
            req_valid[p] <= 1'b0;
          end
        end
        rsp_ready[p] <= chance(100 - backpressure);
      end
      change_ready <= chance(100 - backpressure);

      // Owned handles
      if (own_valid && own_ready) begin
        if (owner[own_handle] != OwnPool) fail("offered handle taken twice");
        owner[own_handle] = OwnMap;
        void'(free_list.pop_front());
      end
      own_valid <= (free_list.size() > 0) && chance(80);
      if (free_list.size() > 0) begin
        own_handle <= free_list[0];
        owner[free_list[0]] = (owner[free_list[0]] == OwnFree) ? OwnPool : owner[free_list[0]];
      end

      // Buffer commands run in order at the handshake
      if (buf_cmd_valid && buf_cmd_ready) begin
        int h;
        h = int'(buf_cmd.handle);
        if (buf_cmd.ctx[BufCtxWidth-1:BufCtxWidth-2] != BufOwnerMap) fail("buffer ctx owner");
        if (h >= Handles || owner[h] != OwnMap) begin
          fail($sformatf("buffer op %0d on handle %0d not held by the map engine", buf_cmd.op, h));
        end else begin
          case (buf_cmd.op)
            BufRead: begin
              buf_answers.push_back({images[h][buf_cmd.word], buf_cmd.ctx});
              buf_answer_due.push_back(cycle + 2 + $urandom % 6);
            end
            BufWrite: begin
              for (int b = 0; b < BufMaskWidth; b++) begin
                if (buf_cmd.mask[b]) images[h][buf_cmd.word][b*8+:8] = buf_cmd.data[b*8+:8];
              end
            end
            BufRelease: begin
              owner[h] = OwnFree;
              free_list.push_back(handle_t'(h));
            end
            default: fail("unexpected buffer op");
          endcase
        end
      end
      buf_cmd_ready <= chance(100 - backpressure);
      if (!buf_rsp_valid || buf_rsp_ready) begin
        if (buf_answers.size() > 0 && buf_answer_due[0] <= cycle) begin
          buf_rsp_valid <= 1'b1;
          buf_rsp.op    <= BufRead;
          buf_rsp.dest  <= '0;
          buf_rsp.data  <= buf_answers[0].data;
          buf_rsp.ctx   <= buf_answers[0].ctx;
          void'(buf_answers.pop_front());
          void'(buf_answer_due.pop_front());
        end else begin
          buf_rsp_valid <= 1'b0;
        end
      end

      // Die scheduler with NAND pages
      if (die_req_valid && die_req_ready) begin
        read_t r;
        r.pua = '{
            superblock: die_req.block,
            page: die_req.page,
            die: die_req.die,
            plane: plane_t'($clog2(die_req.planes)),
            unit: die_req.unit
        };
        r.handle = die_req.handle;
        r.ctx = die_req.ctx;
        r.due = cycle + 20 + $urandom % 200;
        if (die_req.count != 1 || die_req.to_host) fail("die request shape");
        if (!$onehot(die_req.planes)) fail("die request planes");
        if (!flash_units.exists(int'(r.pua))) fail($sformatf("read of unwritten unit %h", r.pua));
        if (int'(r.pua) == stale_unit) fail($sformatf("read of superseded page %h", r.pua));
        if (owner[r.handle] != OwnMap) fail("die read into a handle not held");
        reads.push_back(r);
        die_reads++;
      end
      die_req_ready <= chance(100 - backpressure);
      if (die_cpl_valid && die_cpl_ready) begin
        die_cpl_valid <= 1'b0;
      end
      if (!die_cpl_valid || die_cpl_ready) begin
        int pick;
        pick = -1;
        foreach (reads[i]) if (pick < 0 && reads[i].due <= cycle && chance(50)) pick = i;
        if (pick >= 0) begin
          read_t r;
          r = reads[pick];
          reads.delete(pick);
          if (flash_units.exists(int'(r.pua))) begin
            for (int w = 0; w < SegmentWords; w++)
            images[r.handle][w] = flash[longint'(r.pua)*SegmentWords+w];
          end
          die_cpl_valid  <= 1'b1;
          die_cpl        <= '0;
          die_cpl.cls    <= ClassGcRead;
          die_cpl.ctx    <= r.ctx;
          die_cpl.status <= FlashPass;
        end
      end

      // Allocator map stream: groups of four, placed in order, passed later
      map_placed_valid <= 1'b0;
      map_passed_valid <= 1'b0;
      map_failed_valid <= 1'b0;
      if (map_unit_valid && map_unit_ready) begin
        int page;
        page = int'(map_unit.lpn[30:0]);
        if (!map_unit.lpn[31] || map_unit.seq != 0) fail("map unit marker or sequence");
        if (unit_group.size() == 0) unit_group_page = page;
        else if (page != unit_group_page) fail("map units of two pages mixed");
        if (owner[map_unit.handle] != OwnMap) fail("map unit handle not held");
        else owner[map_unit.handle] = OwnAlloc;
        unit_group.push_back(map_unit.handle);
        if (unit_group.size() == 4) begin
          program_t prog;
          if (page_busy.exists(page))
            fail($sformatf("second write-back of page %0d in flight", page));
          if (failed_pages.exists(page)) begin
            for (int k = 0; k < 4; k++) begin
              handle_t h;
              h = unit_group[k];
              if (h != failed_handles[page*4+k])
                fail($sformatf("failed page %0d sent again with other handles", page));
              for (int w = 0; w < SegmentWords; w++) begin
                longint key;
                key = longint'(page * 4 + k) * SegmentWords + w;
                if (images[h][w] != failed_words[key])
                  fail($sformatf("failed page %0d sent again with changed data", page));
              end
            end
            failed_pages.delete(page);
            resent++;
          end
          page_busy[page] = 1;
          writebacks[page]++;
          prog.page = page;
          for (int k = 0; k < 4; k++) begin
            prog.handles[k] = unit_group[k];
            for (int w = 0; w < SegmentWords; w++) prog.images[k][w] = images[unit_group[k]][w];
          end
          prog.pua = pua_t'(next_page_slot * 4);
          next_page_slot = (next_page_slot + 1) % (1 << (PuaWidth - 2));
          prog.placed_due = cycle + 3 + $urandom % 30;
          prog.passed_due = prog.placed_due + pass_min + $urandom % pass_span;
          prog.placed = 0;
          programs.push_back(prog);
          unit_group.delete();
        end
      end
      map_unit_ready <= chance(100 - backpressure);
      begin
        bit placed_one;
        placed_one = 0;
        foreach (programs[i]) begin
          if (!programs[i].placed && !placed_one) begin
            placed_one = 1;
            if (programs[i].placed_due <= cycle) begin
              programs[i].placed = 1;
              map_placed_valid <= 1'b1;
              map_placed <= programs[i].pua;
            end
          end
        end
      end
      if (!pass_hold) begin
        int pick;
        pick = -1;
        foreach (programs[i])
        if (pick < 0 && programs[i].placed && programs[i].passed_due <= cycle) pick = i;
        if (pick >= 0 && chance(fail_percent)) begin
          // A failed program leaves NAND and the directory as they were and
          // gives the handles back to the engine
          program_t prog;
          prog = programs[pick];
          programs.delete(pick);
          for (int k = 0; k < 4; k++) begin
            for (int w = 0; w < SegmentWords; w++)
            if (images[prog.handles[k]][w] != prog.images[k][w])
              fail("map handle changed after hand-off");
            owner[prog.handles[k]] = OwnMap;
            failed_handles[prog.page*4+k] = prog.handles[k];
            for (int w = 0; w < SegmentWords; w++)
            failed_words[longint'(prog.page * 4 + k) * SegmentWords + w] = prog.images[k][w];
          end
          failed_pages[prog.page] = 1;
          page_busy.delete(prog.page);
          fails++;
          map_failed_valid <= 1'b1;
          map_failed <= prog.pua;
        end else if (pick >= 0) begin
          program_t prog;
          prog = programs[pick];
          programs.delete(pick);
          for (int k = 0; k < 4; k++) begin
            for (int w = 0; w < SegmentWords; w++)
            flash[(longint'(prog.pua)+k)*SegmentWords+w] = prog.images[k][w];
            flash_units[int'(prog.pua)+k] = 1;
            for (int w = 0; w < SegmentWords; w++)
            if (images[prog.handles[k]][w] != prog.images[k][w])
              fail("map handle changed after hand-off");
            owner[prog.handles[k]] = OwnFree;
            free_list.push_back(prog.handles[k]);
          end
          page_busy.delete(prog.page);
          page_dir[prog.page] = int'(prog.pua);
          passes[prog.page]++;
          map_passed_valid <= 1'b1;
          map_passed <= prog.pua;
        end
      end
    end
  end

  // Request generation
  function automatic lpn_t random_lpn();
    int segment;
    int offset;
    // Most requests fall in a moving window of a few segments
    if (chance(85)) segment = (hot_base + $urandom % 5) % (TranslationPages * 4);
    else segment = $urandom % (TranslationPages * 4);
    offset = (($urandom % 32) * 37) % EntriesPerHandle;
    return lpn_t'(segment * EntriesPerHandle + offset);
  endfunction

  task automatic send(int port, map_op_e op, lpn_t lpn, map_entry_t new_entry,
                      map_entry_t expected_entry);
    map_req_t r;
    r.op        = op;
    r.lpn       = lpn;
    r.new_entry = new_entry;
    r.expected  = expected_entry;
    r.ctx       = map_ctx_t'(ctx_next);
    ctx_next++;
    req_queue[port].push_back(r);
  endtask

  task automatic send_random(int port);
    lpn_t lpn;
    int pick;
    map_entry_t fresh;
    lpn   = random_lpn();
    pick  = $urandom % 100;
    fresh = chance(10) ? MapUnmapped : {1'b0, 31'($urandom)};
    if (pick < 40) send(port, MapLookup, lpn, '0, '0);
    else if (pick < 75) send(port, MapUpdate, lpn, fresh, '0);
    else send(port, MapCas, lpn, fresh, chance(60) ? ref_map[lpn] : {1'b0, 31'($urandom)});
  endtask

  function automatic int outstanding();
    int count;
    count = 0;
    for (int p = 0; p < MapPorts; p++) count += expected[p].size() + req_queue[p].size();
    count += req_valid != '0;
    return count;
  endfunction

  task automatic wait_idle();
    while (outstanding() != 0) @(posedge clk);
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic do_reset(int cycles_low);
    rst_n <= 1'b0;
    wait_cycles(cycles_low);
    models_reset();
    rst_n <= 1'b1;
  endtask

  // Directory read through the register port
  task automatic dir_read(int page, output map_entry_t entry);
    dir_req_valid <= 1'b1;
    dir_req.write <= 1'b0;
    dir_req.index <= tpage_t'(page);
    dir_req.wdata <= '0;
    @(posedge clk);
    while (!dir_req_ready) @(posedge clk);
    dir_req_valid <= 1'b0;
    while (!dir_rsp_valid) @(posedge clk);
    entry = dir_rsp;
    @(posedge clk);
  endtask

  // Quiesce, then compare the directory and NAND pages with the reference
  task automatic quiesce_and_check(string label);
    int bad;
    wait_idle();
    quiesce <= 1'b1;
    wait_cycles(4);
    while (!quiesce_done) @(posedge clk);
    quiesce <= 1'b0;
    wait_cycles(2);
    bad = 0;
    for (int page = 0; page < int'(TranslationPages); page++) begin
      map_entry_t entry;
      dir_read(page, entry);
      for (int index = 0; index < int'(EntriesPerTranslationPage); index++) begin
        int lpn;
        map_entry_t stored;
        lpn = page * EntriesPerTranslationPage + index;
        if (entry == MapUnmapped) begin
          stored = MapUnmapped;
        end else if (!flash_units.exists(int'(entry) + index / EntriesPerHandle)) begin
          stored = 32'hBAD0_0000;
        end else begin
          int key;
          int slot;
          key    = int'(entry) + index / EntriesPerHandle;
          slot   = index % EntriesPerHandle;
          stored = flash[longint'(key) * SegmentWords + slot / WordEntries][(slot%WordEntries)*32+:32];
        end
        if (stored != ref_map[lpn]) begin
          if (bad < 8)
            fail($sformatf("%s: lpn %0d on NAND %h, reference %h", label, lpn, stored, ref_map[lpn]
                 ));
          bad++;
        end
      end
    end
    if (change_owed != 0) fail($sformatf("%s: %0d changes missing", label, change_owed));
    $display("[%0d] %s: directory and NAND pages checked, %0d mismatches", cycle, label, bad);
  endtask

  // Random traffic for a number of cycles
  task automatic run_random(int length);
    for (int i = 0; i < length; i++) begin
      if (i % 1500 == 0) hot_base = $urandom % (TranslationPages * 4);
      for (int p = 0; p < MapPorts; p++) begin
        if (req_queue[p].size() < 2 && chance(20)) send_random(p);
      end
      if (chance(1) && load_dirty_ready && !load_dirty_valid) begin
        load_dirty_valid <= 1'b1;
        load_dirty_page  <= tpage_t'($urandom % TranslationPages);
      end else if (load_dirty_valid && load_dirty_ready) begin
        load_dirty_valid <= 1'b0;
      end
      @(posedge clk);
    end
    while (load_dirty_valid && !load_dirty_ready) @(posedge clk);
    load_dirty_valid <= 1'b0;
  endtask

  task automatic check_handles(string label);
    int held;
    held = 0;
    for (int h = 0; h < Handles; h++) if (owner[h] == OwnMap || owner[h] == OwnAlloc) held++;
    // The engine may keep two spare handles from the owned-handle port
    if (held > 2) fail($sformatf("%s: %0d handles still held", label, held));
    $display("[%0d] %s: %0d handles held", cycle, label, held);
  endtask

  // The engine stays busy through the directory sweep, with its ports
  // closed, and the sweep is over when busy falls
  task automatic invalidate_all();
    int busy_cycles;
    invalidate <= 1'b1;
    @(posedge clk);
    invalidate <= 1'b0;
    @(posedge clk);
    busy_cycles = 0;
    while (invalidate_busy) begin
      if (req_ready != '0) fail("request port open while the invalidate is busy");
      busy_cycles++;
      @(posedge clk);
    end
    if (busy_cycles < DirDepth)
      fail($sformatf("invalidate busy for %0d cycles, fewer than the %0d directory entries",
                     busy_cycles, DirDepth));
    if (dut.sweep_busy) fail("directory sweep still running after the invalidate");
    $display("[%0d] invalidate busy for %0d cycles", cycle, busy_cycles);
    for (int n = 0; n < LpnSpace; n++) ref_map[n] = MapUnmapped;
  endtask

  task automatic test_random();
    int rounds;
    rounds = 3;
    for (int round = 0; round < rounds; round++) begin
      run_random(6000);
      if (round == 1) begin
        // Reset in mid-traffic
        $display("[%0d] reset in mid-traffic", cycle);
        do_reset(5);
        while (!init_done) @(posedge clk);
        send_random(0);
        run_random(3000);
      end
      quiesce_and_check($sformatf("round %0d", round));
    end
    invalidate_all();
    check_handles("after invalidate");
    send(MapPortHostRead, MapLookup, random_lpn(), '0, '0);
    wait_idle();
    begin
      int total;
      total = 0;
      foreach (writebacks[page]) total += writebacks[page];
      $display("[%0d] %0d results checked, %0d NAND reads, %0d page write-backs", cycle, results,
               die_reads, total);
      if (results < 1000 || total < 20) fail("too little traffic reached the checks");
      if (fail_percent > 0) begin
        $display("[%0d] %0d map programs failed, %0d pages sent again", cycle, fails, resent);
        if (fails < 5 || resent < 5) fail("too few map program fails reached the checks");
      end
    end
  endtask

  // Directed cases around write-back
  task automatic test_directed();
    lpn_t lpn_a;
    lpn_t lpn_b;
    lpn_t lpn_c;
    lpn_t lpn_d;
    map_entry_t first_page;
    int reads_before;
    longint start;
    int set_one_others[4] = '{1, 17, 21, 25};

    // Access in the first cycle after reset, queued while ready is low
    send(MapPortHostWrite, MapUpdate, lpn_t'(5), 32'h0000_1234, '0);
    while (!init_done) @(posedge clk);
    wait_idle();

    // Hit latency
    send(MapPortHostRead, MapLookup, lpn_t'(5), '0, '0);
    wait_idle();
    offer = 100;
    backpressure = 0;
    wait_cycles(50);
    latency_sum = 0;
    results = 0;
    send(MapPortHostRead, MapLookup, lpn_t'(6), '0, '0);
    wait_idle();
    $display("[%0d] hit lookup latency %0d cycles from acceptance to result", cycle, latency_sum);
    latency_sum = 0;
    results = 0;
    send(MapPortHostWrite, MapUpdate, lpn_t'(7), 32'h0000_0077, '0);
    wait_idle();
    $display("[%0d] hit update latency %0d cycles from acceptance to result", cycle, latency_sum);

    // A host read hit offered as 40 operations of the other ports start to
    // replay after their segment's load must not wait for the replays. The
    // bound is the 7-cycle hit latency plus the 3 cycles the intake budget
    // leaves spare at the top level.
    for (int p = 1; p < 6; p++) begin
      for (int k = 0; k < 8; k++) begin
        send(p, MapLookup, lpn_t'(2 * EntriesPerHandle + p * 8 + k), '0, '0);
      end
    end
    while (!dut.fill_valid) @(posedge clk);
    send(MapPortHostRead, MapLookup, lpn_t'(6), '0, '0);
    wait_idle();
    if (host_result_cycle - host_offer_cycle > 10) begin
      fail($sformatf("host read hit behind replays took %0d cycles from its offer",
                     host_result_cycle - host_offer_cycle));
    end else begin
      $display("[%0d] host read hit behind replays: %0d cycles from offer to result", cycle,
               host_result_cycle - host_offer_cycle);
    end

    // Two misses of one set in consecutive cycles must load into different
    // lines, because the victim choices are a cycle old. Segments 9 and 13
    // (set 1) get NAND copies and are evicted, then looked up together.
    lpn_a = lpn_t'(9 * EntriesPerHandle + 1);
    lpn_b = lpn_t'(13 * EntriesPerHandle + 1);
    send(MapPortHostWrite, MapUpdate, lpn_a, 32'h0000_0909, '0);
    send(MapPortHostWrite, MapUpdate, lpn_b, 32'h0000_1313, '0);
    quiesce_and_check("set 1 pages written");
    foreach (set_one_others[i]) begin
      send(MapPortHostRead, MapLookup, lpn_t'(set_one_others[i] * EntriesPerHandle), '0, '0);
      wait_idle();
    end
    reads_before = die_reads;
    send(0, MapLookup, lpn_a, '0, '0);
    send(1, MapLookup, lpn_b, '0, '0);
    wait_idle();
    if (die_reads != reads_before + 2) fail("two misses of one set did not read two segments");
    reads_before = die_reads;
    send(2, MapLookup, lpn_a, '0, '0);
    send(3, MapLookup, lpn_b, '0, '0);
    wait_idle();
    if (die_reads != reads_before) fail("a miss of one set evicted the segment loaded beside it");
    else $display("[%0d] back-to-back misses of one set loaded two lines", cycle);
    backpressure = 20;
    offer = 60;

    // Page 1 gets a NAND copy with content in segment 7
    lpn_a = lpn_t'(4 * EntriesPerHandle + 11);
    lpn_b = lpn_t'(5 * EntriesPerHandle + 300);
    lpn_c = lpn_t'(6 * EntriesPerHandle + 900);
    lpn_d = lpn_t'(7 * EntriesPerHandle + 2);
    send(MapPortHostWrite, MapUpdate, lpn_d, 32'h0000_0D0D, '0);
    quiesce_and_check("page 1 first copy");
    dir_read(1, first_page);

    // Evict segment 7 by loading the other segments of its set
    for (int s = 0; s < int'(TranslationPages) * 4; s++) begin
      if ((s % Sets) == (7 % Sets) && s != 7)
        send(MapPortHostRead, MapLookup, lpn_t'(s * EntriesPerHandle), '0, '0);
    end
    wait_idle();

    // Write-back of page 1 with segments 4 and 5 dirty, program held
    send(MapPortHostWrite, MapUpdate, lpn_a, 32'h0000_0A0A, '0);
    send(MapPortHostWrite, MapUpdate, lpn_b, 32'h0000_0B0B, '0);
    wait_idle();
    pass_hold = 1;
    quiesce <= 1'b1;
    start = cycle;
    while (writebacks[1] < 2) @(posedge clk);
    wait_cycles(40);
    quiesce <= 1'b0;

    // Misses during the write-back: pinned segments must hit
    reads_before = die_reads;
    for (int i = 0; i < 16; i++) begin
      send(i % MapPorts, MapLookup, (i % 2) ? lpn_a + lpn_t'(i) : lpn_b + lpn_t'(i), '0, '0);
    end
    wait_idle();
    if (die_reads != reads_before) fail("lookup of a pinned segment went to NAND");
    else $display("[%0d] lookups of pinned segments hit", cycle);

    // Update of a pinned segment after its copy: it must stay dirty and
    // go out again once the held program passes
    send(MapPortGcPlace, MapCas, lpn_a, 32'h0000_0A0B, 32'h0000_0A0A);
    wait_idle();
    quiesce <= 1'b1;
    stale_unit = int'(first_page) + 3;
    pass_hold  = 0;
    while (passes[1] < 2) @(posedge clk);
    start = cycle;
    while (writebacks[1] < 3 && cycle < start + 3000) @(posedge clk);
    if (writebacks[1] < 3) fail("update during a write-back was not written back again");
    else $display("[%0d] update during a write-back went out in the next one", cycle);
    quiesce_and_check("after the generation case");
    stale_unit = -1;

    // Two write-backs of one page: the second waits and merges from the
    // first one's new page
    send(MapPortHostWrite, MapUpdate, lpn_b, 32'h0000_0B0C, '0);
    wait_idle();
    pass_hold = 1;
    quiesce <= 1'b1;
    while (writebacks[1] < 4) @(posedge clk);
    send(MapPortHostWrite, MapUpdate, lpn_c, 32'h0000_0C0C, '0);
    wait_idle();
    wait_cycles(600);
    if (writebacks[1] != 4) fail("second write-back of page 1 started before the first passed");
    if (quiesce_done) fail("quiesce done with a write-back held");
    dir_read(1, first_page);
    stale_unit = int'(first_page) + 3;
    pass_hold  = 0;
    while (passes[1] < 4) @(posedge clk);
    while (writebacks[1] < 5) @(posedge clk);
    $display("[%0d] second write-back of page 1 emitted after the first passed", cycle);
    quiesce_and_check("after two write-backs");
    stale_unit = -1;

    // Load-dirty moves a page
    load_dirty_page  <= tpage_t'(2);
    load_dirty_valid <= 1'b1;
    @(posedge clk);
    while (!load_dirty_ready) @(posedge clk);
    load_dirty_valid <= 1'b0;
    wait_cycles(2);
    quiesce_and_check("after load-dirty");
    if (writebacks[2] < 1) fail("load-dirty page was not written back");

    // Invalidate returns every handle
    invalidate_all();
    check_handles("after invalidate");
  endtask

  initial begin
    int seed;
    string test;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("map_fail_pct=%d", fail_percent)) fail_percent = 0;
    void'($urandom(seed));
    cfg = '0;
    invalidate = 1'b0;
    quiesce = 1'b0;
    dir_req_valid = 1'b0;
    dir_req = '0;
    dir_rsp_ready = 1'b1;
    load_dirty_valid = 1'b0;
    load_dirty_page = '0;
    own_handle = '0;
    buf_rsp = '0;
    die_cpl = '0;
    map_placed = '0;
    map_passed = '0;
    map_failed = '0;
    for (int p = 0; p < MapPorts; p++) req[p] = '0;
    models_reset();
    $display("mapc test %s seed %0d: %0d translation pages, %0d x %0d segment lines", test, seed,
             TranslationPages, Sets, Ways);
    wait_cycles(3);
    rst_n <= 1'b1;
    if (test == "directed") test_directed();
    else test_random();
    wait_cycles(10);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
