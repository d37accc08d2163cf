// Ordering testbench of the intake's hazard table

module tb_hazard_order;
  import aqf_pkg::*;

  localparam int unsigned WatchdogCycles = 4_000_000;
  localparam int unsigned DrainCycles = 20_000;
  localparam int unsigned ReleaseBound = 200;
  localparam int unsigned Streams = 4;
  localparam int unsigned StreamRead = 0;
  localparam int unsigned StreamTrim = 1;
  localparam int unsigned StreamWrite = 2;
  localparam int unsigned StreamFence = 3;

  // Command record of the ordering model
  class Command;
    int       id;
    host_op_e op;
    int       tag;
    longint   lpn;
    int       length;
    bit       abort;
    longint   seq;
    bit       live;
    bit       hold;
    int       hold_until;
    int       accept_cycle;
    int       first_unit_cycle;
    int       retire_cycle;
    int       complete_cycle;
    int       issued;
    int       responded;
    int       completions;
    int       handles;
    int       handle           [32];
    bit       unit_issued      [32];
    int       unit_status      [32];
  endclass

  class Response;
    Command command;
    int     index;
    int     due;
    int     status;
  endclass

  // Host command slot, a bubble when not valid
  typedef struct {
    bit        valid;
    host_cmd_t cmd;
  } slot_t;

  logic       clk;
  logic       rst_n;

  cfg_t       cfg;
  logic       host_open;
  logic       host_cmd_valid;
  logic       host_cmd_ready;
  host_cmd_t  host_cmd;
  logic       whandle_valid;
  logic       whandle_ready;
  handle_t    whandle;
  logic       host_cpl_valid;
  logic       host_cpl_ready;
  host_cpl_t  host_cpl;
  logic       rd_map_valid;
  logic       rd_map_ready;
  map_req_t   rd_map;
  logic       trim_map_valid;
  logic       trim_map_ready;
  map_req_t   trim_map;
  logic       trim_rsp_valid;
  logic       trim_rsp_ready;
  map_rsp_t   trim_rsp;
  logic       wr_unit_valid;
  logic       wr_unit_ready;
  host_unit_t wr_unit;
  logic       wr_rsp_valid;
  logic       wr_rsp_ready;
  map_rsp_t   wr_rsp;
  logic       fence_valid;
  logic       fence_ready;
  tag_t       fence_tag;
  logic       fence_done_valid;
  logic       fence_done_ready;
  tag_t       fence_done_tag;
  logic       unit_done_valid;
  logic       unit_done_ready;
  unit_done_t unit_done;
  logic       seq_load_valid;
  seq_t       seq_load;
  seq_t       seq_next;
  logic       idle;

  aqf_intake dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .cfg_i             (cfg),
      .host_open_i       (host_open),
      .host_cmd_valid_i  (host_cmd_valid),
      .host_cmd_ready_o  (host_cmd_ready),
      .host_cmd_i        (host_cmd),
      .whandle_valid_i   (whandle_valid),
      .whandle_ready_o   (whandle_ready),
      .whandle_i         (whandle),
      .host_cpl_valid_o  (host_cpl_valid),
      .host_cpl_ready_i  (host_cpl_ready),
      .host_cpl_o        (host_cpl),
      .rd_map_valid_o    (rd_map_valid),
      .rd_map_ready_i    (rd_map_ready),
      .rd_map_o          (rd_map),
      .trim_map_valid_o  (trim_map_valid),
      .trim_map_ready_i  (trim_map_ready),
      .trim_map_o        (trim_map),
      .trim_rsp_valid_i  (trim_rsp_valid),
      .trim_rsp_ready_o  (trim_rsp_ready),
      .trim_rsp_i        (trim_rsp),
      .wr_unit_valid_o   (wr_unit_valid),
      .wr_unit_ready_i   (wr_unit_ready),
      .wr_unit_o         (wr_unit),
      .wr_rsp_valid_i    (wr_rsp_valid),
      .wr_rsp_ready_o    (wr_rsp_ready),
      .wr_rsp_i          (wr_rsp),
      .fence_valid_o     (fence_valid),
      .fence_ready_i     (fence_ready),
      .fence_tag_o       (fence_tag),
      .fence_done_valid_i(fence_done_valid),
      .fence_done_ready_o(fence_done_ready),
      .fence_done_tag_i  (fence_done_tag),
      .fence_done_lost_i (1'b0),
      .unit_done_valid_i (unit_done_valid),
      .unit_done_ready_o (unit_done_ready),
      .unit_done_i       (unit_done),
      .seq_load_valid_i  (seq_load_valid),
      .seq_load_i        (seq_load),
      .seq_next_o        (seq_next),
      .idle_o            (idle)
  );

  // Model state
  int        cycle;
  int        errors;
  int        next_id;
  longint    model_seq;
  Command    owner            [256];
  bit        reserved         [256];
  Command    accepted_list    [  $];
  Command    handle_queue     [  $];
  int        handle_counter;
  slot_t     send_queue       [  $];
  Response   pending          [Streams] [$];
  Response   shown            [Streams];
  int        accepted;
  int        completions;
  int        dispatch_checks;
  int        conflicts_seen;
  int        race_offsets     [64];

  // Tag reuse on completion: the queued slots go out right behind it
  int        reuse_tag;
  slot_t     reuse_slots      [  $];
  int        reuse_send_cycle;
  int        reuse_cases;
  int        reuse_tight;
  int        reuse_most_retires;
  int        retire_cycles    [$];

  // Knobs
  int        response_delay;
  int        output_ready_pct;
  int        bad_unit_pct;
  bit        hold_handles;
  bit        hold_all;
  bit        random_pick;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  function automatic void fail(string message);
    errors++;
    $display("ERROR [cycle %0d] %s", cycle, message);
  endfunction

  function automatic bit chance(int pct);
    return ($urandom_range(99, 0) < pct);
  endfunction

  function automatic string describe(Command c);
    return $sformatf("tag %0d (%s %0d+%0d, #%0d)", c.tag, c.op.name(), c.lpn, c.length, c.id);
  endfunction

  // Ordering rule of the host interface
  function automatic bit conflicts(Command a, Command b);
    bit overlap;
    if (a.abort || b.abort) return 1'b0;
    overlap = (a.lpn <= b.lpn + b.length - 1) && (b.lpn <= a.lpn + a.length - 1);
    return overlap && ((a.op != HostRead) || (b.op != HostRead));
  endfunction

  function automatic int units_of(Command c);
    return (c.op == HostFlush) ? 1 : c.length;
  endfunction

  function automatic void model_reset();
    for (int i = 0; i < 256; i++) begin
      owner[i] = null;
      reserved[i] = 1'b0;
    end
    accepted_list.delete();
    handle_queue.delete();
    send_queue.delete();
    for (int s = 0; s < Streams; s++) begin
      pending[s].delete();
      shown[s] = null;
    end
    reuse_tag = -1;
    reuse_slots.delete();
    model_seq = 1;
  endfunction

  // Host command accepted
  function automatic void on_accept(host_cmd_t cmd);
    Command c;
    c = new();
    c.id = next_id++;
    c.op = cmd.op;
    c.tag = int'(cmd.tag);
    c.lpn = longint'(cmd.lpn);
    c.length = int'(cmd.length);
    c.abort = (cmd.length == 0) || (cmd.length > MaxCommandUnits) ||
        (longint'(cmd.lpn) + longint'(cmd.length) > longint'(LogicalUnits));
    c.accept_cycle = cycle;
    c.first_unit_cycle = -1;
    c.retire_cycle = -1;
    c.complete_cycle = -1;
    if (owner[c.tag] != null) fail($sformatf("tag %0d accepted while in flight", c.tag));
    owner[c.tag] = c;
    reserved[c.tag] = 1'b1;
    accepted++;
    accepted_list.push_back(c);
    if (!c.abort) begin
      c.live = 1'b1;
      foreach (accepted_list[i]) begin
        if (accepted_list[i].live && (accepted_list[i] != c) && conflicts(accepted_list[i], c)) begin
          conflicts_seen++;
          break;
        end
      end
      if (c.op == HostWrite) begin
        c.seq = model_seq;
        model_seq += c.length;
        handle_queue.push_back(c);
      end
    end
  endfunction

  // A command shows a unit: no older conflicting command may be live
  function automatic void on_unit_shown(Command c);
    if (c.first_unit_cycle >= 0) return;
    c.first_unit_cycle = cycle;
    dispatch_checks++;
    foreach (accepted_list[i]) begin
      Command older;
      older = accepted_list[i];
      if (older.id >= c.id) break;
      if (older.live && conflicts(older, c)) begin
        fail($sformatf("%s dispatched %0d cycles after acceptance while older %s is live",
                       describe(c), cycle - c.accept_cycle, describe(older)));
      end
    end
    if ((c.op == HostWrite) && (c.handles != c.length)) begin
      fail($sformatf("%s dispatched with %0d of its handles", describe(c), c.handles));
    end
  endfunction

  function automatic Command unit_owner(int tag, int index, host_op_e op, string stream);
    Command c;
    c = owner[tag];
    if ((c == null) || c.abort || (c.op != op) || (index >= c.length) || !c.live) begin
      fail($sformatf("%s unit %0d for tag %0d that has no such live command", stream, index, tag));
      return null;
    end
    return c;
  endfunction

  function automatic void on_unit(int stream, Command c, int index, int status);
    Response r;
    if (c.unit_issued[index]) begin
      fail($sformatf("unit %0d of %s issued twice", index, describe(c)));
      return;
    end
    c.unit_issued[index] = 1'b1;
    c.issued++;
    r = new();
    r.command = c;
    r.index = index;
    r.status = status;
    r.due = cycle + int'($urandom_range(response_delay, 1));
    pending[stream].push_back(r);
  endfunction

  // The last unit response retires a command
  function automatic void on_response(Response r);
    Command c;
    c = r.command;
    c.unit_status[r.index] = r.status;
    c.responded++;
    if (c.responded == units_of(c)) begin
      c.live = 1'b0;
      c.retire_cycle = cycle;
      retire_cycles.push_back(cycle);
    end
  endfunction

  function automatic void expected_completion(Command c, output cpl_status_e status,
                                              output host_lpn_t lpn);
    status = CplOk;
    lpn = host_lpn_t'(c.lpn);
    if (c.abort) begin
      status = CplAborted;
      return;
    end
    if (c.op != HostRead) return;
    for (int i = 0; i < c.length; i++) begin
      if (c.unit_status[i] == int'(UnitUncorrectable)) begin
        status = CplUncorrectable;
        lpn = host_lpn_t'(c.lpn + i);
        return;
      end
    end
    for (int i = 0; i < c.length; i++) begin
      if (c.unit_status[i] == int'(UnitUnmapped)) begin
        status = CplUnmapped;
        lpn = host_lpn_t'(c.lpn + i);
        return;
      end
    end
  endfunction

  function automatic void on_completion(host_cpl_t cpl);
    Command      c;
    cpl_status_e status;
    host_lpn_t   lpn;
    c = owner[int'(cpl.tag)];
    if (c == null) begin
      fail($sformatf("completion for tag %0d with no command in flight", cpl.tag));
      return;
    end
    if (c.live) fail($sformatf("%s completed before its last unit response", describe(c)));
    expected_completion(c, status, lpn);
    if ((cpl.status != status) || (cpl.lpn != lpn)) begin
      fail($sformatf("%s completed with status %0d lpn %0d, expected status %0d lpn %0d",
                     describe(c), cpl.status, cpl.lpn, status, lpn));
    end
    c.completions++;
    c.complete_cycle = cycle;
    owner[int'(cpl.tag)] = null;
    reserved[int'(cpl.tag)] = 1'b0;
    completions++;
    foreach (accepted_list[i]) begin
      if (accepted_list[i] == c) begin
        accepted_list.delete(i);
        break;
      end
    end
  endfunction

  // First due response of a stream that the test does not hold
  function automatic Response pick_due(int stream);
    int candidates[$];
    int choice;
    Response r;
    if (hold_all) return null;
    foreach (pending[stream][i]) begin
      if ((pending[stream][i].due <= cycle) && !pending[stream][i].command.hold &&
          (pending[stream][i].command.hold_until <= cycle)) begin
        candidates.push_back(i);
        if (!random_pick) break;
      end
    end
    if (candidates.size() == 0) return null;
    choice = random_pick ? candidates[$urandom_range(candidates.size()-1, 0)] : candidates[0];
    r = pending[stream][choice];
    pending[stream].delete(choice);
    return r;
  endfunction

  function automatic int draw_status();
    if (!chance(bad_unit_pct)) return int'(UnitOk);
    return chance(50) ? int'(UnitUnmapped) : int'(UnitUncorrectable);
  endfunction

  function automatic map_ctx_t ctx_of(Response r);
    return MapCtxWidth'({tag_t'(r.command.tag), unit_index_t'(r.index)});
  endfunction

  // Monitor, checker and drivers of the outside units
  always @(posedge clk) begin
    cycle++;
    if (cycle > WatchdogCycles) begin
      $display("ERROR watchdog expired at cycle %0d", cycle);
      $display("TEST FAILED");
      $finish;
    end

    if (!rst_n) begin
      host_cmd_valid   <= 1'b0;
      whandle_valid    <= 1'b0;
      host_cpl_ready   <= 1'b0;
      rd_map_ready     <= 1'b0;
      trim_map_ready   <= 1'b0;
      wr_unit_ready    <= 1'b0;
      fence_ready      <= 1'b0;
      trim_rsp_valid   <= 1'b0;
      wr_rsp_valid     <= 1'b0;
      fence_done_valid <= 1'b0;
      unit_done_valid  <= 1'b0;
    end else begin
      if (host_cmd_valid && host_cmd_ready) on_accept(host_cmd);

      // Dispatch is the first unit shown on any stream
      if (rd_map_valid && (owner[int'(rd_map.ctx[12:5])] != null))
        on_unit_shown(owner[int'(rd_map.ctx[12:5])]);
      if (trim_map_valid && (owner[int'(trim_map.ctx[12:5])] != null))
        on_unit_shown(owner[int'(trim_map.ctx[12:5])]);
      if (wr_unit_valid && (owner[int'(wr_unit.tag)] != null))
        on_unit_shown(owner[int'(wr_unit.tag)]);
      if (fence_valid && (owner[int'(fence_tag)] != null)) on_unit_shown(owner[int'(fence_tag)]);

      // Units taken
      if (rd_map_valid && rd_map_ready) begin
        Command c;
        int     index;
        index = int'(rd_map.ctx[4:0]);
        c = unit_owner(int'(rd_map.ctx[12:5]), index, HostRead, "read");
        if (c != null) begin
          if ((rd_map.op != MapLookup) || (longint'(rd_map.lpn) != c.lpn + index))
            fail($sformatf("read unit %0d of %s: op %0d lpn %0d", index, describe(c), rd_map.op,
                           rd_map.lpn));
          on_unit(StreamRead, c, index, draw_status());
        end
      end
      if (trim_map_valid && trim_map_ready) begin
        Command c;
        int     index;
        index = int'(trim_map.ctx[4:0]);
        c = unit_owner(int'(trim_map.ctx[12:5]), index, HostTrim, "trim");
        if (c != null) begin
          if ((trim_map.op != MapUpdate) || (longint'(trim_map.lpn) != c.lpn + index) ||
              (trim_map.new_entry != MapUnmapped))
            fail($sformatf("trim unit %0d of %s: op %0d lpn %0d entry %h", index, describe(c),
                           trim_map.op, trim_map.lpn, trim_map.new_entry));
          on_unit(StreamTrim, c, index, 0);
        end
      end
      if (wr_unit_valid && wr_unit_ready) begin
        Command c;
        int     index;
        index = int'(wr_unit.index);
        c = unit_owner(int'(wr_unit.tag), index, HostWrite, "write");
        if (c != null) begin
          if ((longint'(wr_unit.lpn) != c.lpn + index) || (wr_unit.seq != seq_t'(c.seq + index)) ||
              (int'(wr_unit.handle) != c.handle[index]))
            fail($sformatf("write unit %0d of %s: lpn %0d seq %0d handle %0d, expected %0d %0d %0d",
                           index, describe(c), wr_unit.lpn, wr_unit.seq, wr_unit.handle,
                           c.lpn + index, c.seq + index, c.handle[index]));
          on_unit(StreamWrite, c, index, 0);
        end
      end
      if (fence_valid && fence_ready) begin
        Command c;
        c = unit_owner(int'(fence_tag), 0, HostFlush, "fence");
        if (c != null) on_unit(StreamFence, c, 0, 0);
      end

      // Handles in acceptance order
      if (whandle_valid && whandle_ready) begin
        Command c;
        c = handle_queue[0];
        c.handle[c.handles] = int'(whandle);
        c.handles++;
        if (c.handles == c.length) void'(handle_queue.pop_front());
      end

      // Responses taken
      if (unit_done_valid && unit_done_ready) begin
        on_response(shown[StreamRead]);
        shown[StreamRead] = null;
      end
      if (trim_rsp_valid && trim_rsp_ready) begin
        on_response(shown[StreamTrim]);
        shown[StreamTrim] = null;
      end
      if (wr_rsp_valid && wr_rsp_ready) begin
        on_response(shown[StreamWrite]);
        shown[StreamWrite] = null;
      end
      if (fence_done_valid && fence_done_ready) begin
        on_response(shown[StreamFence]);
        shown[StreamFence] = null;
      end

      // Completions, and a tag reused by the host in the next cycle
      if (host_cpl_valid && host_cpl_ready) begin
        on_completion(host_cpl);
        if (int'(host_cpl.tag) == reuse_tag) begin
          for (int i = reuse_slots.size() - 1; i >= 0; i--) send_queue.push_front(reuse_slots[i]);
          reuse_slots.delete();
          reuse_tag = -1;
          reuse_send_cycle = cycle + 1;
        end
      end

      // Drive the next cycle
      rd_map_ready   <= chance(output_ready_pct);
      trim_map_ready <= chance(output_ready_pct);
      wr_unit_ready  <= chance(output_ready_pct);
      fence_ready    <= chance(output_ready_pct);
      host_cpl_ready <= 1'b1;

      for (int s = 0; s < Streams; s++) if (shown[s] == null) shown[s] = pick_due(s);
      unit_done_valid <= (shown[StreamRead] != null);
      if (shown[StreamRead] != null) begin
        unit_done <= '{
            dest: '{
                tag: tag_t'(shown[StreamRead].command.tag),
                index: unit_index_t'(shown[StreamRead].index)
            },
            status: unit_status_e'(shown[StreamRead].status),
            place: '0
        };
      end
      trim_rsp_valid <= (shown[StreamTrim] != null);
      if (shown[StreamTrim] != null) begin
        trim_rsp <= '{
            ctx: ctx_of(shown[StreamTrim]),
            lpn: lpn_t'(shown[StreamTrim].command.lpn + shown[StreamTrim].index),
            old_entry: MapUnmapped,
            applied: 1'b1,
            failed: 1'b0
        };
      end
      wr_rsp_valid <= (shown[StreamWrite] != null);
      if (shown[StreamWrite] != null) begin
        wr_rsp <= '{
            ctx: ctx_of(shown[StreamWrite]),
            lpn: lpn_t'(shown[StreamWrite].command.lpn + shown[StreamWrite].index),
            old_entry: MapUnmapped,
            applied: 1'b1,
            failed: 1'b0
        };
      end
      fence_done_valid <= (shown[StreamFence] != null);
      if (shown[StreamFence] != null) fence_done_tag <= tag_t'(shown[StreamFence].command.tag);

      if (!(whandle_valid && !whandle_ready)) begin
        if ((handle_queue.size() != 0) && !hold_handles) begin
          whandle_valid <= 1'b1;
          whandle <= handle_t'(handle_counter);
          handle_counter++;
        end else begin
          whandle_valid <= 1'b0;
        end
      end

      // One slot a cycle, a bubble leaves the port idle
      if (!host_cmd_valid || host_cmd_ready) begin
        if (send_queue.size() != 0) begin
          slot_t slot;
          slot = send_queue.pop_front();
          host_cmd_valid <= slot.valid;
          host_cmd <= slot.cmd;
        end else begin
          host_cmd_valid <= 1'b0;
        end
      end
    end
  end

  // Stimulus helpers
  task automatic step(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  function automatic host_cmd_t make_cmd(host_op_e op, int tag, longint lpn, int length);
    host_cmd_t cmd;
    cmd.op = op;
    cmd.tag = tag_t'(tag);
    cmd.lpn = host_lpn_t'(lpn);
    cmd.length = length_t'(length);
    return cmd;
  endfunction

  function automatic int free_tag();
    int free_tags[$];
    for (int i = 0; i < 256; i++) if (!reserved[i]) free_tags.push_back(i);
    if (free_tags.size() == 0) return -1;
    return free_tags[$urandom_range(free_tags.size()-1, 0)];
  endfunction

  // Queues a command behind the given number of idle cycles
  function automatic void queue_cmd(host_op_e op, int tag, longint lpn, int length, int gap = 0);
    slot_t slot;
    reserved[tag] = 1'b1;
    slot.valid = 1'b0;
    slot.cmd = '0;
    repeat (gap) send_queue.push_back(slot);
    slot.valid = 1'b1;
    slot.cmd = make_cmd(op, tag, lpn, length);
    send_queue.push_back(slot);
  endfunction

  task automatic wait_tag_free();
    while (free_tag() < 0) @(posedge clk);
  endtask

  task automatic send_free(host_op_e op, longint lpn, int length, output int tag);
    wait_tag_free();
    tag = free_tag();
    @(negedge clk);
    queue_cmd(op, tag, lpn, length);
  endtask

  function automatic int in_flight();
    int count;
    count = 0;
    for (int i = 0; i < 256; i++) if (reserved[i]) count++;
    return count;
  endfunction

  // Wait until every command has completed once
  task automatic drain(string phase);
    int start;
    start = cycle;
    while ((send_queue.size() != 0) || host_cmd_valid || (in_flight() != 0)) begin
      if (cycle - start > DrainCycles) begin
        fail($sformatf("%s: commands still in flight after %0d cycles", phase, DrainCycles));
        for (int i = 0; i < 256; i++) begin
          if (owner[i] != null) begin
            $display("  %s issued %0d responded %0d handles %0d dispatched at %0d hold %0b",
                     describe(owner[i]), owner[i].issued, owner[i].responded, owner[i].handles,
                     owner[i].first_unit_cycle, owner[i].hold);
          end
        end
        for (int i = 0; i < 256; i++) begin
          owner[i] = null;
          reserved[i] = 1'b0;
        end
        return;
      end
      @(posedge clk);
    end
    step(3);
    if (!idle) fail($sformatf("%s: idle_o low after every command completed", phase));
  endtask

  function automatic Command command_of(int tag);
    return owner[tag];
  endfunction

  // Finding 14: back-to-back conflicting commands of every type pair.
  // The first command's responses are held for a while, so a second command
  // that passes the compare pipeline unseen dispatches before the first
  // retires.
  task automatic pair_case(host_op_e first, host_op_e second, int gap, int shift, longint base);
    Command a;
    Command b;
    int     tag_a;
    int     tag_b;
    int     length_a;
    int     length_b;
    longint lpn_b;
    bit     expect_conflict;

    length_a = (first == HostFlush) ? 8 : 4;
    length_b = 3;
    case (shift)
      0: lpn_b = base + 1;
      1: lpn_b = base + length_a - 1;
      default: lpn_b = base - length_b + 1;
    endcase
    tag_a = free_tag();
    reserved[tag_a] = 1'b1;
    tag_b = free_tag();
    reserved[tag_b] = 1'b1;
    @(negedge clk);
    queue_cmd(first, tag_a, base, length_a);
    queue_cmd(second, tag_b, lpn_b, length_b, gap);
    while (command_of(tag_a) == null) @(posedge clk);
    a = command_of(tag_a);
    a.hold = 1'b1;
    while (command_of(tag_b) == null) @(posedge clk);
    b = command_of(tag_b);
    expect_conflict = conflicts(a, b);
    step(40);
    if (expect_conflict && (b.first_unit_cycle >= 0))
      fail($sformatf("%s dispatched with %s held", describe(b), describe(a)));
    if (!expect_conflict && (b.first_unit_cycle < 0))
      fail($sformatf("%s held back by %s, which it does not conflict with", describe(b),
                     describe(a)));
    a.hold = 1'b0;
    drain($sformatf("pair %s then %s, gap %0d", first.name(), second.name(), gap));
    if (expect_conflict && (b.first_unit_cycle >= 0) && (a.retire_cycle >= 0) &&
        (b.first_unit_cycle - a.retire_cycle > int'(ReleaseBound)))
      fail($sformatf("%s dispatched %0d cycles after %s retired", describe(b),
                     b.first_unit_cycle - a.retire_cycle, describe(a)));
  endtask

  // Three commands on one range one a cycle, the middle one held
  task automatic chain_case(host_op_e first, host_op_e second, host_op_e third, longint base);
    int tags[3];
    host_op_e ops[3];
    Command c[3];
    ops = '{first, second, third};
    for (int i = 0; i < 3; i++) begin
      tags[i] = free_tag();
      reserved[tags[i]] = 1'b1;
    end
    @(negedge clk);
    for (int i = 0; i < 3; i++) queue_cmd(ops[i], tags[i], base + i, 4);
    for (int i = 0; i < 3; i++) begin
      while (command_of(tags[i]) == null) @(posedge clk);
      c[i] = command_of(tags[i]);
      c[i].hold = 1'b1;
    end
    step(30);
    c[0].hold = 1'b0;
    step(30);
    c[1].hold = 1'b0;
    step(30);
    c[2].hold = 1'b0;
    drain($sformatf("chain %s %s %s", first.name(), second.name(), third.name()));
  endtask

  // An older conflicting command retires while the newer one is in the
  // compare pipeline, at every offset around its acceptance
  task automatic race_case(host_op_e first, host_op_e second, int offset, longint base);
    int     tag_a;
    int     tag_b;
    Command a;
    Command b;
    tag_a = free_tag();
    reserved[tag_a] = 1'b1;
    @(negedge clk);
    queue_cmd(first, tag_a, base, 2);
    while (command_of(tag_a) == null) @(posedge clk);
    a = command_of(tag_a);
    a.hold = 1'b1;
    while (a.issued != units_of(a)) @(posedge clk);
    step(4);
    tag_b = free_tag();
    reserved[tag_b] = 1'b1;
    @(negedge clk);
    if (offset < 0) begin
      a.hold = 1'b0;
      step(-offset);
      @(negedge clk);
      queue_cmd(second, tag_b, base + 1, 2);
    end else begin
      queue_cmd(second, tag_b, base + 1, 2);
      step(offset);
      @(negedge clk);
      a.hold = 1'b0;
    end
    while (command_of(tag_b) == null) @(posedge clk);
    b = command_of(tag_b);
    drain($sformatf("race %s then %s, offset %0d", first.name(), second.name(), offset));
    if ((a.retire_cycle >= 0) && (b.first_unit_cycle - a.retire_cycle > int'(ReleaseBound)))
      fail($sformatf("%s dispatched %0d cycles after %s retired", describe(b),
                     b.first_unit_cycle - a.retire_cycle, describe(a)));
    begin
      int index;
      index = a.retire_cycle - b.accept_cycle + 32;
      if ((index >= 0) && (index < 64)) race_offsets[index]++;
    end
  endtask

  task automatic test_pairs();
    longint base;
    base = 100;
    response_delay = 2;
    output_ready_pct = 100;
    for (int gap = 0; gap < 4; gap++) begin
      for (int first = 0; first < 4; first++) begin
        for (int second = 0; second < 4; second++) begin
          for (int shift = 0; shift < 3; shift++) begin
            pair_case(host_op_e'(first), host_op_e'(second), gap, shift, base);
            base += 64;
            if (base > 8000) base = 100;
          end
        end
      end
    end
    for (int first = 0; first < 4; first++)
      for (int second = 0; second < 4; second++)
        for (int offset = -4; offset < 8; offset++) begin
          race_case(host_op_e'(first), host_op_e'(second), offset, base);
          base += 64;
          if (base > 8000) base = 100;
        end
    for (int i = 0; i < 64; i++) begin
      if (race_offsets[i] != 0)
        $display("race: %0d cases with the older command retiring %0d cycles after the newer one's acceptance",
                 race_offsets[i], i - 32);
    end
    for (int first = 0; first < 4; first++)
      for (int second = 0; second < 4; second++)
        for (int third = 0; third < 4; third++) begin
          chain_case(host_op_e'(first), host_op_e'(second), host_op_e'(third), base);
          base += 64;
          if (base > 8000) base = 100;
        end
  endtask

  // Finding 15: one entry live across many insertions, then a conflicting
  // command behind it
  task automatic long_hold_case(host_op_e held_op, int insertions);
    localparam longint HeldLpn = 9000;
    int     held_tag;
    int     tag;
    int     behind      [4];
    int     beside      [4];
    Command held;
    Command waiter;
    int     release_cycle;

    held_tag = free_tag();
    reserved[held_tag] = 1'b1;
    @(negedge clk);
    queue_cmd(held_op, held_tag, HeldLpn, 4);
    while (command_of(held_tag) == null) @(posedge clk);
    held = command_of(held_tag);
    held.hold = 1'b1;

    // Non-conflicting traffic of every type below the held range
    for (int i = 0; i < insertions; i++) begin
      int pick;
      host_op_e op;
      pick = $urandom_range(9, 0);
      op = (pick < 4) ? HostRead : (pick < 7) ? HostWrite : (pick < 9) ? HostTrim : HostFlush;
      send_free(op, $urandom_range(4000, 0), $urandom_range(4, 1), tag);
    end
    while (send_queue.size() != 0) @(posedge clk);
    if (!held.live) fail($sformatf("held %s retired while its responses were held", describe(held)));
    $display("long hold of %s: %0d insertions behind it", held_op.name(), accepted - held.id - 1);

    // Conflicting commands of every type behind it, then free ones
    for (int i = 0; i < 4; i++) begin
      send_free(host_op_e'(i), HeldLpn + i, 2, behind[i]);
      send_free(host_op_e'(i), 500 + 40 * i, 2, beside[i]);
    end
    while (send_queue.size() != 0) @(posedge clk);
    step(150);
    for (int i = 0; i < 4; i++) begin
      Command c;
      c = command_of(behind[i]);
      if (c == null) continue;
      if (conflicts(held, c) && (c.first_unit_cycle >= 0))
        fail($sformatf("%s dispatched while %s is held", describe(c), describe(held)));
      if (!conflicts(held, c) && (c.first_unit_cycle < 0) && (c.op == HostRead))
        fail($sformatf("%s held back by the held read it does not conflict with", describe(c)));
      if (command_of(beside[i]) != null)
        fail($sformatf("%s not complete while an unrelated command is held",
                       describe(command_of(beside[i]))));
    end

    // The waiters must go once the held entry retires
    held.hold = 1'b0;
    release_cycle = cycle;
    while (held.live && (cycle - release_cycle < int'(ReleaseBound))) @(posedge clk);
    if (held.live) fail($sformatf("held %s did not retire after its release", describe(held)));
    for (int i = 0; i < 4; i++) begin
      waiter = command_of(behind[i]);
      if (waiter == null) continue;
      while ((waiter.first_unit_cycle < 0) && (cycle - release_cycle < int'(ReleaseBound)))
        @(posedge clk);
      if (waiter.first_unit_cycle < 0)
        fail($sformatf("%s still not dispatched %0d cycles after %s retired", describe(waiter),
                       cycle - held.retire_cycle, describe(held)));
    end
    drain($sformatf("long hold of %s", held_op.name()));
  endtask

  task automatic test_long_hold();
    response_delay = 3;
    output_ready_pct = 100;
    random_pick = 1'b1;
    for (int op = 0; op < 4; op++) begin
      long_hold_case(host_op_e'(op), 300);
      long_hold_case(host_op_e'(op), 600);
      long_hold_case(host_op_e'(op), 1100);
    end
  endtask

  // Finding 16: tag T retires in a burst of retires, the host reuses T for a
  // conflicting command in the next cycle and sends a conflicting read
  // behind it. The new command is held, so the read must wait for it.
  task automatic reuse_case(int backlog, host_op_e reuse_op, int read_gap, int position);
    localparam longint ReuseLpn = 7000;
    int       reuse;
    int       read_tag;
    int       tags       [$];
    Command   old_command;
    Command   new_command;
    Command   reader;
    host_op_e op;

    // Burst material: backlog single-unit commands per stream, all held
    hold_all = 1'b1;
    reuse = free_tag();
    reserved[reuse] = 1'b1;
    @(negedge clk);
    for (int i = 0; i < backlog; i++) begin
      for (int s = 0; s < 4; s++) begin
        int tag;
        tag = free_tag();
        reserved[tag] = 1'b1;
        tags.push_back(tag);
        op = host_op_e'(s);
        queue_cmd(op, tag, 200 + 64 * s + i, 1);
      end
      if (i == position) queue_cmd(HostWrite, reuse, ReuseLpn, 1);
    end
    if (position >= backlog) queue_cmd(HostWrite, reuse, ReuseLpn, 1);
    while (send_queue.size() != 0) @(posedge clk);
    step(12 + backlog);
    old_command = command_of(reuse);
    if ((old_command == null) || (old_command.issued != 1)) begin
      fail($sformatf("tag reuse: write of tag %0d not dispatched before the burst", reuse));
      hold_all = 1'b0;
      drain("tag reuse setup");
      return;
    end

    // The reuse and the read go out as soon as the completion is taken
    read_tag = free_tag();
    reserved[read_tag] = 1'b1;
    reuse_slots.delete();
    reuse_slots.push_back('{valid: 1'b1, cmd: make_cmd(reuse_op, reuse, ReuseLpn, 1)});
    for (int i = 0; i < read_gap; i++) reuse_slots.push_back('{valid: 1'b0, cmd: '0});
    reuse_slots.push_back('{valid: 1'b1, cmd: make_cmd(HostRead, read_tag, ReuseLpn, 1)});
    reuse_tag = reuse;
    hold_handles = 1'b1;

    // Release every response at once
    @(negedge clk);
    hold_all = 1'b0;
    while (reuse_tag >= 0) @(posedge clk);
    while ((command_of(reuse) == null) || (command_of(reuse) == old_command)) @(posedge clk);
    new_command = command_of(reuse);
    new_command.hold = 1'b1;
    while (command_of(read_tag) == null) @(posedge clk);
    reader = command_of(read_tag);
    step(60);
    if (reader.first_unit_cycle >= 0)
      fail($sformatf("read %s dispatched while the reused %s is live", describe(reader),
                     describe(new_command)));
    hold_handles = 1'b0;
    new_command.hold = 1'b0;
    drain($sformatf("tag reuse backlog %0d %s gap %0d", backlog, reuse_op.name(), read_gap));
    reuse_cases++;
    if (new_command.accept_cycle == old_command.complete_cycle + 1) reuse_tight++;
    begin
      int retires;
      retires = 0;
      foreach (retire_cycles[i]) begin
        if ((retire_cycles[i] <= old_command.retire_cycle) &&
            (retire_cycles[i] > old_command.retire_cycle - 8))
          retires++;
      end
      if (retires > reuse_most_retires) reuse_most_retires = retires;
    end
    if (old_command.completions != 1)
      fail($sformatf("old command of tag %0d completed %0d times", reuse, old_command.completions));
  endtask

  task automatic test_tag_reuse();
    response_delay = 1;
    output_ready_pct = 100;
    random_pick = 1'b0;
    for (int b = 0; b < 5; b++) begin
      int backlog;
      backlog = (b == 0) ? 0 : (b == 1) ? 2 : (b == 2) ? 8 : (b == 3) ? 16 : 40;
      for (int gap = 0; gap < 3; gap++) begin
        reuse_case(backlog, HostWrite, gap, backlog / 2);
        reuse_case(backlog, HostTrim, gap, backlog / 2);
        reuse_case(backlog, HostWrite, gap, backlog);
      end
    end
    $display("tag reuse: %0d cases, %0d with the reuse accepted the cycle after the completion",
             reuse_cases, reuse_tight);
    $display("tag reuse: up to %0d retires in the 8 cycles up to the reused tag's retire",
             reuse_most_retires);
    if (reuse_tight == 0) fail("no tag was reused in the cycle after its completion");
  endtask

  // Random mixes with immediate tag reuse and long response delays
  task automatic test_random(int commands, int span);
    int tag;
    response_delay = 40;
    output_ready_pct = 70;
    random_pick = 1'b1;
    bad_unit_pct = 10;
    for (int i = 0; i < commands; i++) begin
      int pick;
      host_op_e op;
      int length;
      pick = $urandom_range(9, 0);
      op = (pick < 4) ? HostRead : (pick < 7) ? HostWrite : (pick < 9) ? HostTrim : HostFlush;
      length = chance(15) ? $urandom_range(32, 1) : $urandom_range(4, 1);
      send_free(op, $urandom_range(span - length, 0), length, tag);
      if (chance(3)) begin
        Command c;
        while ((command_of(tag) == null) && (send_queue.size() != 0)) @(posedge clk);
        c = command_of(tag);
        if (c != null) c.hold_until = cycle + $urandom_range(600, 50);
      end
    end
    drain("random");
  endtask

  initial begin
    string test;
    int    seed;
    if (!$value$plusargs("test=%s", test)) test = "pairs";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("test %s seed %0d", test, seed);

    cfg = '0;
    cfg.cold_length = length_t'(DefaultColdLength);
    host_open = 1'b1;
    seq_load_valid = 1'b0;
    seq_load = '0;
    host_cmd = '0;
    whandle = '0;
    unit_done = '0;
    trim_rsp = '0;
    wr_rsp = '0;
    fence_done_tag = '0;
    hold_handles = 1'b0;
    hold_all = 1'b0;
    random_pick = 1'b0;
    response_delay = 2;
    output_ready_pct = 100;
    bad_unit_pct = 0;
    model_reset();
    rst_n = 1'b0;
    step(3);
    @(negedge clk);
    rst_n = 1'b1;
    step(3);

    case (test)
      "pairs": test_pairs();
      "long_hold": test_long_hold();
      "tag_reuse": test_tag_reuse();
      "random": begin
        test_random(6000, 48);
        test_random(6000, 400);
      end
      default: fail($sformatf("unknown test %s", test));
    endcase

    foreach (accepted_list[i]) fail($sformatf("%s never completed", describe(accepted_list[i])));
    $display("commands %0d, completions %0d, dispatch checks %0d, accepted behind a conflict %0d",
             accepted, completions, dispatch_checks, conflicts_seen);
    if (dispatch_checks == 0) fail("no command was dispatched");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
