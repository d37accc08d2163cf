// Unit testbench of the intake and hazard table

module tb_intake;
  import aqf_pkg::*;

  localparam int unsigned WatchdogCycles = 2_000_000;
  localparam int unsigned DrainCycles = 20_000;
  localparam int unsigned LatencyBudget = 5;

  // Command record of the reference model
  class Command;
    int       id;
    host_op_e op;
    int       tag;
    longint   lpn;
    int       length;
    bit       abort;
    longint   seq;
    bit       in_table;
    bit       dispatched;
    bit       completed;
    int       accept_cycle;
    int       first_valid_cycle;
    int       issued;
    int       responded;
    bit       unit_issued       [32];
    int       handles;
    int       handle            [32];
    int       unit_status       [32];
  endclass

  // Response waiting to go back to the design
  class Response;
    Command command;
    int     index;
    int     due;
    int     status;
  endclass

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
  logic       fence_done_lost;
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
      .fence_done_lost_i (fence_done_lost),
      .unit_done_valid_i (unit_done_valid),
      .unit_done_ready_o (unit_done_ready),
      .unit_done_i       (unit_done),
      .seq_load_valid_i  (seq_load_valid),
      .seq_load_i        (seq_load),
      .seq_next_o        (seq_next),
      .idle_o            (idle)
  );

  // Model state
  int         cycle;
  int         errors;
  int         next_id;
  longint     model_seq;
  Command     owner             [256];
  bit         tag_reserved      [256];
  Command     in_table          [  $];
  Command     handle_queue      [  $];
  int         handle_counter;
  host_cmd_t  send_queue        [  $];
  Response    read_pending      [  $];
  Response    trim_pending      [  $];
  Response    write_pending     [  $];
  Response    fence_pending     [  $];
  Response    read_shown;
  Response    trim_shown;
  Response    write_shown;
  Response    fence_shown;
  int         accepted;
  int         completions;
  int         aborted_seen;
  int         dispatch_checks;
  int         status_seen       [  5];
  int         read_latency      [256];
  int         blocked_at_accept;
  int         most_in_flight;

  // Knobs
  int         cmd_pct;
  int         rd_ready_pct;
  int         trim_ready_pct;
  int         wr_ready_pct;
  int         fence_ready_pct;
  int         cpl_ready_pct;
  int         handle_pct;
  int         delay_max;
  int         lpn_space;
  int         long_pct;
  int         abort_pct;
  int         bad_unit_pct;
  int         op_weight         [  4];
  bit         generate_on;
  bit         hold_handles;
  bit         hold_rd_ready;
  bit         hold_wr_ready;
  bit         hold_trim_rsp;
  bit         hold_fence_done;
  bit         hold_cpl;
  bit         hold_responses;
  host_cmd_t  reuse_after       [int];
  host_cmd_t  follow_after      [int];
  int         most_waiting;
  int         most_in_count;
  int         handle_turns;
  int         pairing_ram_writes;
  int         forced_status     [ 64];

  // Previous output values for the stability check
  logic       rd_map_wait;
  map_req_t   rd_map_last;
  logic       trim_map_wait;
  map_req_t   trim_map_last;
  logic       wr_unit_wait;
  host_unit_t wr_unit_last;
  logic       fence_wait;
  tag_t       fence_last;
  logic       cpl_wait;
  host_cpl_t  cpl_last;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  function automatic void fail(string message);
    errors++;
    $display("ERROR [cycle %0d] %s", cycle, message);
  endfunction

  function automatic bit chance(int pct);
    return ($urandom_range(99, 0) < pct);
  endfunction

  function automatic bit conflicts(Command a, Command b);
    bit overlap;
    overlap = (a.lpn <= b.lpn + b.length - 1) && (b.lpn <= a.lpn + a.length - 1);
    return overlap && ((a.op != HostRead) || (b.op != HostRead));
  endfunction

  // Model reset, every command in flight is dropped
  function automatic void model_reset();
    for (int i = 0; i < 256; i++) begin
      owner[i] = null;
      tag_reserved[i] = 1'b0;
    end
    in_table.delete();
    handle_queue.delete();
    send_queue.delete();
    read_pending.delete();
    trim_pending.delete();
    write_pending.delete();
    fence_pending.delete();
    read_shown  = null;
    trim_shown  = null;
    write_shown = null;
    fence_shown = null;
    model_seq   = 1;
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
    c.first_valid_cycle = -1;
    if (owner[c.tag] != null) begin
      fail($sformatf("testbench reused tag %0d", c.tag));
    end
    owner[c.tag] = c;
    accepted++;
    foreach (in_table[i]) begin
      if (!c.abort && conflicts(in_table[i], c)) begin
        blocked_at_accept++;
        break;
      end
    end
    if (!c.abort) begin
      c.in_table = 1'b1;
      in_table.push_back(c);
      if (c.op == HostWrite) begin
        c.seq = model_seq;
        model_seq += c.length;
        handle_queue.push_back(c);
      end
    end
  endfunction

  function automatic Command unit_owner(int tag, int index, host_op_e op, string stream);
    Command c;
    c = owner[tag];
    if (c == null) begin
      fail($sformatf("%s unit for free tag %0d", stream, tag));
      return null;
    end
    if (c.abort) begin
      fail($sformatf("%s unit for aborted tag %0d", stream, tag));
      return null;
    end
    if (c.op != op) begin
      fail($sformatf("%s unit for tag %0d of op %0d", stream, tag, c.op));
      return null;
    end
    if (index >= c.length) begin
      fail($sformatf("%s unit index %0d past length %0d of tag %0d", stream, index, c.length, tag));
      return null;
    end
    return c;
  endfunction

  // A command shows its first unit: every older conflicting command must
  // have left the table
  function automatic void on_first_valid(Command c);
    if (c.first_valid_cycle >= 0) return;
    c.first_valid_cycle = cycle;
    dispatch_checks++;
    foreach (in_table[i]) begin
      if ((in_table[i].id < c.id) && conflicts(in_table[i], c)) begin
        fail($sformatf(
             "tag %0d (op %0d, lpn %0d+%0d) dispatched before older tag %0d (op %0d, lpn %0d+%0d) left the table",
             c.tag,
             c.op,
             c.lpn,
             c.length,
             in_table[i].tag,
             in_table[i].op,
             in_table[i].lpn,
             in_table[i].length
             ));
      end
    end
    if ((c.op == HostWrite) && (c.handles != c.length)) begin
      fail($sformatf("write tag %0d dispatched with %0d of %0d handles", c.tag, c.handles, c.length
           ));
    end
    if (c.op == HostRead) read_latency[c.tag] = cycle - c.accept_cycle;
  endfunction

  function automatic void schedule(ref Response queue[$], input Command c, input int index,
                                   input int status);
    Response r;
    r = new();
    r.command = c;
    r.index = index;
    r.status = status;
    r.due = cycle + int'($urandom_range(delay_max, 1));
    queue.push_back(r);
  endfunction

  function automatic void on_unit(Command c, int index);
    if (c.unit_issued[index]) begin
      fail($sformatf("unit %0d of tag %0d issued twice", index, c.tag));
      return;
    end
    c.unit_issued[index] = 1'b1;
    c.issued++;
    c.dispatched = 1'b1;
  endfunction

  // Last response of a command delivered, it leaves the model's table
  function automatic void on_responded(Command c);
    c.responded++;
    if (c.responded == ((c.op == HostFlush) ? 1 : c.length)) begin
      c.in_table = 1'b0;
      foreach (in_table[i]) begin
        if (in_table[i] == c) begin
          in_table.delete(i);
          break;
        end
      end
    end
  endfunction

  function automatic int draw_status(longint lpn);
    if ((lpn < 64) && (forced_status[lpn] >= 0)) return forced_status[lpn];
    if (!chance(bad_unit_pct)) return int'(UnitOk);
    if (chance(20)) return int'(UnitInternalError);
    return chance(50) ? int'(UnitUnmapped) : int'(UnitUncorrectable);
  endfunction

  // A write or trim unit whose map update failed, as after a fatal AXI error
  function automatic int draw_update_status(longint lpn);
    if ((lpn < 64) && (forced_status[lpn] >= 0)) return forced_status[lpn];
    return chance(bad_unit_pct / 5) ? int'(UnitInternalError) : int'(UnitOk);
  endfunction

  // Expected host completion
  function automatic void expected_completion(Command c, output cpl_status_e status,
                                              output host_lpn_t lpn);
    status = CplOk;
    lpn = host_lpn_t'(c.lpn);
    if (c.abort) begin
      status = CplAborted;
      return;
    end
    if (c.op == HostFlush) begin
      if (c.unit_status[0] == int'(UnitInternalError)) status = CplInternalError;
      return;
    end
    for (int i = 0; i < c.length; i++) begin
      if (c.unit_status[i] == int'(UnitInternalError)) begin
        status = CplInternalError;
        lpn = host_lpn_t'(c.lpn + i);
        return;
      end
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
      fail($sformatf("completion for free tag %0d", cpl.tag));
      return;
    end
    if (!c.abort && c.in_table) begin
      fail($sformatf("completion of tag %0d before its last unit was done", cpl.tag));
    end
    expected_completion(c, status, lpn);
    if ((cpl.status != status) || (cpl.lpn != lpn)) begin
      fail($sformatf(
           "tag %0d op %0d completed status %0d lpn %0d, expected status %0d lpn %0d",
           cpl.tag,
           c.op,
           cpl.status,
           cpl.lpn,
           status,
           lpn
           ));
    end
    status_seen[int'(cpl.status)]++;
    if (c.abort) aborted_seen++;
    c.completed = 1'b1;
    owner[int'(cpl.tag)] = null;
    tag_reserved[int'(cpl.tag)] = 1'b0;
    completions++;
    if (reuse_after.exists(int'(cpl.tag))) begin
      tag_reserved[int'(cpl.tag)] = 1'b1;
      send_queue.push_front(reuse_after[int'(cpl.tag)]);
      if (follow_after.exists(int'(cpl.tag))) begin
        tag_reserved[int'(follow_after[int'(cpl.tag)].tag)] = 1'b1;
        send_queue.insert(1, follow_after[int'(cpl.tag)]);
        follow_after.delete(int'(cpl.tag));
      end
      reuse_after.delete(int'(cpl.tag));
    end
  endfunction

  // Pick a due response to show, at random among the due ones
  function automatic Response pick_due(ref Response queue[$]);
    int candidates[$];
    int choice;
    Response r;
    foreach (queue[i]) begin
      if (queue[i].due <= cycle) candidates.push_back(i);
    end
    if (candidates.size() == 0) return null;
    choice = candidates[$urandom_range(candidates.size()-1, 0)];
    r = queue[choice];
    queue.delete(choice);
    return r;
  endfunction

  function automatic host_cmd_t random_command();
    host_cmd_t cmd;
    int        weight_sum;
    int        draw;
    int        tag;
    int        free_tags  [$];
    for (int i = 0; i < 256; i++) begin
      if (!tag_reserved[i]) free_tags.push_back(i);
    end
    tag = free_tags[$urandom_range(free_tags.size()-1, 0)];
    tag_reserved[tag] = 1'b1;
    weight_sum = op_weight[0] + op_weight[1] + op_weight[2] + op_weight[3];
    draw = int'($urandom_range(weight_sum - 1, 0));
    cmd.op = HostFlush;
    for (int i = 0; i < 4; i++) begin
      if (draw < op_weight[i]) begin
        cmd.op = host_op_e'(i);
        break;
      end
      draw -= op_weight[i];
    end
    cmd.tag = tag_t'(tag);
    cmd.length = chance(long_pct) ? length_t'($urandom_range(32, 1)) :
        length_t'($urandom_range(4, 1));
    if (int'(cmd.length) > lpn_space) cmd.length = length_t'(lpn_space);
    cmd.lpn = host_lpn_t'($urandom_range(lpn_space - int'(cmd.length), 0));
    if (chance(abort_pct)) begin
      case ($urandom_range(
          3, 0
      ))
        0: cmd.length = '0;
        1: cmd.length = length_t'($urandom_range(63, 33));
        2: cmd.lpn = host_lpn_t'(LogicalUnits - longint'($urandom_range(int'(cmd.length) - 1, 0)));
        default: cmd.lpn = host_lpn_t'($urandom);
      endcase
    end
    return cmd;
  endfunction

  function automatic int free_tag_count();
    int count;
    count = 0;
    for (int i = 0; i < 256; i++) begin
      if (!tag_reserved[i]) count++;
    end
    return count;
  endfunction

  // Cycle-based monitor, checker and drivers of the outside units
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
      fence_done_lost  <= 1'b0;
      unit_done_valid  <= 1'b0;
      rd_map_wait      <= 1'b0;
      trim_map_wait    <= 1'b0;
      wr_unit_wait     <= 1'b0;
      fence_wait       <= 1'b0;
      cpl_wait         <= 1'b0;
    end else begin
      bit issue;

      // Coverage only: retires queued for broadcast, the largest wait count
      // and the pairing entries that went through the RAM
      if ($countones(dut.u_hazard.waiting_q) > most_waiting) begin
        most_waiting = $countones(dut.u_hazard.waiting_q);
      end
      if (dut.u_write.handle_waited_q) handle_turns++;
      if (dut.u_write.u_pairing.ram_write) pairing_ram_writes++;
      if (dut.u_hazard.u_count.load_valid_o &&
          (int'(dut.u_hazard.u_count.load_count_o) > most_in_count)) begin
        most_in_count = int'(dut.u_hazard.u_count.load_count_o);
      end

      // Ready of the host port follows its open signal
      if (host_cmd_ready && !host_open) fail("command ready while the host port is closed");

      // Idle means no tag in flight
      begin
        int in_flight;
        in_flight = 0;
        for (int i = 0; i < 256; i++) begin
          if (owner[i] != null) in_flight++;
        end
        if (in_flight > most_in_flight) most_in_flight = in_flight;
        if (idle !== (in_flight == 0)) begin
          fail($sformatf("idle_o is %0b with %0d commands in flight", idle, in_flight));
        end
      end

      // Outputs hold while not taken
      if (rd_map_wait && (!rd_map_valid || (rd_map !== rd_map_last)))
        fail("rd_map changed before ready");
      if (trim_map_wait && (!trim_map_valid || (trim_map !== trim_map_last)))
        fail("trim_map changed before ready");
      if (wr_unit_wait && (!wr_unit_valid || (wr_unit !== wr_unit_last)))
        fail("wr_unit changed before ready");
      if (fence_wait && (!fence_valid || (fence_tag !== fence_last)))
        fail("fence changed before ready");
      if (cpl_wait && (!host_cpl_valid || (host_cpl !== cpl_last)))
        fail("host_cpl changed before ready");
      rd_map_wait   <= rd_map_valid && !rd_map_ready;
      rd_map_last   <= rd_map;
      trim_map_wait <= trim_map_valid && !trim_map_ready;
      trim_map_last <= trim_map;
      wr_unit_wait  <= wr_unit_valid && !wr_unit_ready;
      wr_unit_last  <= wr_unit;
      fence_wait    <= fence_valid && !fence_ready;
      fence_last    <= fence_tag;
      cpl_wait      <= host_cpl_valid && !host_cpl_ready;
      cpl_last      <= host_cpl;

      // Host command handshake
      if (host_cmd_valid && host_cmd_ready) on_accept(host_cmd);

      // First units shown
      if (rd_map_valid && (owner[int'(rd_map.ctx[12:5])] != null)) begin
        on_first_valid(owner[int'(rd_map.ctx[12:5])]);
      end
      if (trim_map_valid && (owner[int'(trim_map.ctx[12:5])] != null)) begin
        on_first_valid(owner[int'(trim_map.ctx[12:5])]);
      end
      if (wr_unit_valid && (owner[int'(wr_unit.tag)] != null)) begin
        on_first_valid(owner[int'(wr_unit.tag)]);
      end
      if (fence_valid && (owner[int'(fence_tag)] != null)) begin
        on_first_valid(owner[int'(fence_tag)]);
      end

      // Read lookups
      if (rd_map_valid && rd_map_ready) begin
        Command c;
        int     index;
        index = int'(rd_map.ctx[4:0]);
        c = unit_owner(int'(rd_map.ctx[12:5]), index, HostRead, "read");
        if (c != null) begin
          if ((rd_map.op != MapLookup) || (longint'(rd_map.lpn) != c.lpn + index) ||
              (rd_map.ctx[MapCtxWidth-1:13] != '0)) begin
            fail($sformatf(
                 "read unit %0d of tag %0d: op %0d lpn %0d", index, c.tag, rd_map.op, rd_map.lpn));
          end
          on_unit(c, index);
          schedule(read_pending, c, index, draw_status(c.lpn + index));
        end
      end

      // Trim updates
      if (trim_map_valid && trim_map_ready) begin
        Command c;
        int     index;
        index = int'(trim_map.ctx[4:0]);
        c = unit_owner(int'(trim_map.ctx[12:5]), index, HostTrim, "trim");
        if (c != null) begin
          if ((trim_map.op != MapUpdate) || (longint'(trim_map.lpn) != c.lpn + index) ||
              (trim_map.new_entry != MapUnmapped) || (trim_map.ctx[MapCtxWidth-1:13] != '0)) begin
            fail($sformatf(
                 "trim unit %0d of tag %0d: op %0d lpn %0d entry %h",
                 index,
                 c.tag,
                 trim_map.op,
                 trim_map.lpn,
                 trim_map.new_entry
                 ));
          end
          on_unit(c, index);
          schedule(trim_pending, c, index, draw_update_status(c.lpn + index));
        end
      end

      // Write units
      if (wr_unit_valid && wr_unit_ready) begin
        Command c;
        int     index;
        index = int'(wr_unit.index);
        c = unit_owner(int'(wr_unit.tag), index, HostWrite, "write");
        if (c != null) begin
          if ((longint'(wr_unit.lpn) != c.lpn + index) ||
              (wr_unit.seq != seq_t'(c.seq + index)) ||
              (int'(wr_unit.handle) != c.handle[index]) ||
              (wr_unit.cold != (c.length >= int'(cfg.cold_length)))) begin
            fail($sformatf(
                 "write unit %0d of tag %0d: lpn %0d seq %0d handle %0d cold %0b, expected lpn %0d seq %0d handle %0d",
                 index,
                 c.tag,
                 wr_unit.lpn,
                 wr_unit.seq,
                 wr_unit.handle,
                 wr_unit.cold,
                 c.lpn + index,
                 c.seq + index,
                 c.handle[index]
                 ));
          end
          on_unit(c, index);
          schedule(write_pending, c, index, draw_update_status(c.lpn + index));
        end
      end

      // Flush fences
      if (fence_valid && fence_ready) begin
        Command c;
        c = unit_owner(int'(fence_tag), 0, HostFlush, "fence");
        if (c != null) begin
          on_unit(c, 0);
          // A flush over a unit dropped after a fatal AXI error comes back
          // marked lost
          schedule(fence_pending, c, 0, draw_update_status(c.lpn));
        end
      end

      // Handles taken
      if (whandle_valid && whandle_ready) begin
        Command c;
        c = handle_queue[0];
        c.handle[c.handles] = int'(whandle);
        c.handles++;
        if (c.handles == c.length) void'(handle_queue.pop_front());
      end

      // Responses taken
      if (unit_done_valid && unit_done_ready) begin
        read_shown.command.unit_status[read_shown.index] = read_shown.status;
        on_responded(read_shown.command);
        read_shown = null;
      end
      if (trim_rsp_valid && trim_rsp_ready) begin
        trim_shown.command.unit_status[trim_shown.index] = trim_shown.status;
        on_responded(trim_shown.command);
        trim_shown = null;
      end
      if (wr_rsp_valid && wr_rsp_ready) begin
        write_shown.command.unit_status[write_shown.index] = write_shown.status;
        on_responded(write_shown.command);
        write_shown = null;
      end
      if (fence_done_valid && fence_done_ready) begin
        fence_shown.command.unit_status[0] = fence_shown.status;
        on_responded(fence_shown.command);
        fence_shown = null;
      end

      // Host completions
      if (host_cpl_valid && host_cpl_ready) on_completion(host_cpl);

      // Drive the next cycle
      rd_map_ready   <= !hold_rd_ready && chance(rd_ready_pct);
      trim_map_ready <= chance(trim_ready_pct);
      wr_unit_ready  <= !hold_wr_ready && chance(wr_ready_pct);
      fence_ready    <= chance(fence_ready_pct);
      host_cpl_ready <= !hold_cpl && chance(cpl_ready_pct);

      if ((read_shown == null) && !hold_responses) read_shown = pick_due(read_pending);
      unit_done_valid <= (read_shown != null);
      if (read_shown != null) begin
        unit_done <= '{
            dest: '{tag: tag_t'(read_shown.command.tag), index: unit_index_t'(read_shown.index)},
            status: unit_status_e'(read_shown.status),
            place: '0
        };
      end
      if ((trim_shown == null) && !hold_trim_rsp && !hold_responses) begin
        trim_shown = pick_due(trim_pending);
      end
      trim_rsp_valid <= (trim_shown != null);
      if (trim_shown != null) begin
        trim_rsp <= '{
            ctx: MapCtxWidth'({tag_t'(trim_shown.command.tag), unit_index_t'(trim_shown.index)}),
            lpn: lpn_t'(trim_shown.command.lpn + trim_shown.index),
            old_entry: (trim_shown.status != 0) ? MapLost : 32'h0000_0100,
            applied: (trim_shown.status == 0),
            failed: (trim_shown.status != 0)
        };
      end
      if ((write_shown == null) && !hold_responses) write_shown = pick_due(write_pending);
      wr_rsp_valid <= (write_shown != null);
      if (write_shown != null) begin
        wr_rsp <= '{
            ctx: MapCtxWidth'({tag_t'(write_shown.command.tag), unit_index_t'(write_shown.index)}),
            lpn: lpn_t'(write_shown.command.lpn + write_shown.index),
            old_entry: (write_shown.status != 0) ? MapLost : MapUnmapped,
            applied: (write_shown.status == 0),
            failed: (write_shown.status != 0)
        };
      end
      if ((fence_shown == null) && !hold_fence_done && !hold_responses) begin
        fence_shown = pick_due(fence_pending);
      end
      fence_done_valid <= (fence_shown != null);
      if (fence_shown != null) fence_done_tag <= tag_t'(fence_shown.command.tag);
      fence_done_lost <= (fence_shown != null) && (fence_shown.status != 0);

      // Handles in acceptance order
      if (!(whandle_valid && !whandle_ready)) begin
        if ((handle_queue.size() != 0) && !hold_handles && chance(handle_pct)) begin
          whandle_valid <= 1'b1;
          whandle <= handle_t'(handle_counter);
          handle_counter++;
        end else begin
          whandle_valid <= 1'b0;
        end
      end

      // Host commands
      if (generate_on && chance(
              cmd_pct
          ) && (free_tag_count() > 0) && (send_queue.size() == 0)) begin
        send_queue.push_back(random_command());
      end
      issue = !host_cmd_valid || host_cmd_ready;
      if (issue) begin
        if (send_queue.size() != 0) begin
          host_cmd_valid <= 1'b1;
          host_cmd <= send_queue.pop_front();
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

  task automatic set_traffic(int ready_pct, int rsp_delay);
    rd_ready_pct    = ready_pct;
    trim_ready_pct  = ready_pct;
    wr_ready_pct    = ready_pct;
    fence_ready_pct = ready_pct;
    cpl_ready_pct   = ready_pct;
    handle_pct      = ready_pct;
    delay_max       = rsp_delay;
  endtask

  task automatic send(host_op_e op, int tag, longint lpn, int length);
    host_cmd_t cmd;
    cmd.op = op;
    cmd.tag = tag_t'(tag);
    cmd.lpn = host_lpn_t'(lpn);
    cmd.length = length_t'(length);
    tag_reserved[tag] = 1'b1;
    @(negedge clk);
    send_queue.push_back(cmd);
  endtask

  function automatic Command command_of(int tag);
    return owner[tag];
  endfunction

  // Wait until every command has completed
  task automatic drain(string phase);
    int start;
    start = cycle;
    while ((send_queue.size() != 0) || host_cmd_valid || (free_tag_count() != 256)) begin
      if (cycle - start > DrainCycles) begin
        fail($sformatf("%s: commands still in flight after %0d cycles", phase, DrainCycles));
        for (int i = 0; i < 256; i++) begin
          if (owner[i] != null) begin
            $display("  tag %0d op %0d lpn %0d+%0d issued %0d responded %0d handles %0d", i,
                     owner[i].op, owner[i].lpn, owner[i].length, owner[i].issued,
                     owner[i].responded, owner[i].handles);
          end
        end
        return;
      end
      @(posedge clk);
    end
    step(3);
    if (!idle) fail($sformatf("%s: not idle after drain", phase));
    if (seq_next !== model_seq[SeqWidth-1:0]) begin
      fail($sformatf("%s: seq_next %0d, expected %0d", phase, seq_next, model_seq));
    end
  endtask

  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    model_reset();
    step(cycles);
    @(negedge clk);
  endtask

  // Release reset with a command waiting in the first open cycle
  task automatic release_reset_with(host_op_e op, int tag, longint lpn, int length);
    host_cmd_t cmd;
    int        release_cycle;
    cmd.op = op;
    cmd.tag = tag_t'(tag);
    cmd.lpn = host_lpn_t'(lpn);
    cmd.length = length_t'(length);
    tag_reserved[tag] = 1'b1;
    send_queue.push_back(cmd);
    rst_n = 1'b1;
    release_cycle = cycle;
    while ((owner[tag] == null) && (cycle <= release_cycle + 5)) @(posedge clk);
    if (owner[tag] == null) fail("command after reset not accepted");
    else if (owner[tag].accept_cycle != release_cycle + 2) begin
      fail($sformatf(
           "command after reset accepted %0d cycles after release",
           owner[tag].accept_cycle - release_cycle
           ));
    end
  endtask

  task automatic expect_dispatched(int tag, bit expected, string what);
    Command c;
    c = owner[tag];
    if (c == null) begin
      if (expected) return;
      fail($sformatf("%s: tag %0d already complete", what, tag));
      return;
    end
    if ((c.first_valid_cycle >= 0) != expected) begin
      fail($sformatf(
           "%s: tag %0d dispatched %0b, expected %0b", what, tag, c.first_valid_cycle >= 0, expected
           ));
    end
  endtask

  // Directed cases
  task automatic check_latency(int tag, string what);
    $display("%s: handshake to rd_map_valid_o %0d cycles", what, read_latency[tag]);
    if ((read_latency[tag] < 0) || (read_latency[tag] > LatencyBudget)) begin
      fail($sformatf(
           "%s: read latency %0d outside the budget of %0d", what, read_latency[tag], LatencyBudget
           ));
    end
  endtask

  task automatic directed_latency();
    set_traffic(100, 1);
    read_latency[1] = -1;
    send(HostRead, 1, 5, 1);
    drain("latency");
    check_latency(1, "unblocked read on an idle table");
  endtask

  task automatic directed_basic();
    set_traffic(100, 3);
    send(HostWrite, 2, 0, 4);
    send(HostRead, 3, 0, 4);
    send(HostTrim, 4, 2, 2);
    send(HostRead, 5, 0, 4);
    send(HostFlush, 6, 0, 8);
    send(HostWrite, 7, 1, 1);
    send(HostRead, 8, 63, 1);
    drain("basic");
  endtask

  // A blocked command holds back only what conflicts with it
  task automatic directed_not_held_back();
    set_traffic(100, 2);
    hold_handles = 1'b1;
    send(HostWrite, 10, 0, 4);
    send(HostRead, 11, 3, 3);
    read_latency[12] = -1;
    send(HostRead, 12, 40, 2);
    send(HostTrim, 13, 50, 2);
    send(HostFlush, 14, 30, 4);
    send(HostRead, 15, 3, 4);
    send(HostRead, 16, 5, 2);
    step(30);
    expect_dispatched(10, 0, "write without handles");
    expect_dispatched(11, 0, "read behind write");
    expect_dispatched(15, 0, "read behind write");
    expect_dispatched(12, 1, "independent read");
    expect_dispatched(13, 1, "independent trim");
    expect_dispatched(14, 1, "independent flush");
    expect_dispatched(16, 1, "read overlapping only a blocked read");
    check_latency(12, "read beside a blocked write");
    hold_handles = 1'b0;
    drain("not held back");
  endtask

  // Output backpressure on one type never blocks another
  task automatic directed_type_queues();
    set_traffic(100, 2);
    hold_wr_ready = 1'b1;
    send(HostWrite, 20, 0, 8);
    send(HostWrite, 21, 16, 8);
    send(HostWrite, 22, 32, 8);
    send(HostRead, 23, 60, 2);
    send(HostTrim, 24, 48, 2);
    step(40);
    expect_dispatched(23, 1, "read past stalled writes");
    expect_dispatched(24, 1, "trim past stalled writes");
    hold_wr_ready = 1'b0;
    drain("write stall");
    hold_rd_ready = 1'b1;
    send(HostRead, 25, 0, 8);
    send(HostRead, 26, 10, 8);
    send(HostRead, 27, 20, 8);
    send(HostWrite, 28, 40, 2);
    step(40);
    expect_dispatched(28, 1, "write past stalled reads");
    hold_rd_ready = 1'b0;
    drain("read stall");
  endtask

  // Trim and flush are barriers on their range only
  task automatic directed_barriers();
    set_traffic(100, 2);
    hold_trim_rsp = 1'b1;
    send(HostTrim, 30, 0, 8);
    send(HostRead, 31, 3, 1);
    send(HostRead, 32, 8, 1);
    send(HostWrite, 33, 7, 2);
    step(30);
    expect_dispatched(31, 0, "read behind trim");
    expect_dispatched(33, 0, "write behind trim");
    expect_dispatched(32, 1, "read beside trim");
    hold_trim_rsp = 1'b0;
    drain("trim barrier");
    hold_fence_done = 1'b1;
    send(HostFlush, 34, 0, 16);
    send(HostWrite, 35, 5, 1);
    send(HostRead, 36, 15, 2);
    send(HostRead, 37, 20, 2);
    step(30);
    expect_dispatched(35, 0, "write behind flush");
    expect_dispatched(36, 0, "read behind flush");
    expect_dispatched(37, 1, "read beside flush");
    hold_fence_done = 1'b0;
    drain("flush barrier");
  endtask

  // The entry leaves the table before the host takes the completion
  task automatic directed_entry_freed_early();
    set_traffic(100, 1);
    hold_cpl = 1'b1;
    send(HostWrite, 40, 0, 2);
    step(30);
    read_latency[41] = -1;
    send(HostRead, 41, 1, 1);
    step(20);
    expect_dispatched(41, 1, "read after a completed write");
    check_latency(41, "read after a write whose completion waits");
    hold_cpl = 1'b0;
    drain("early free");
  endtask

  // Read statuses and the lowest failing LPN
  task automatic directed_statuses();
    set_traffic(100, 12);
    forced_status[2]  = int'(UnitUnmapped);
    forced_status[5]  = int'(UnitUncorrectable);
    forced_status[3]  = int'(UnitUncorrectable);
    forced_status[12] = int'(UnitUnmapped);
    forced_status[14] = int'(UnitUnmapped);
    forced_status[41] = int'(UnitUncorrectable);
    forced_status[43] = int'(UnitInternalError);
    forced_status[46] = int'(UnitInternalError);
    forced_status[47] = int'(UnitInternalError);
    forced_status[52] = int'(UnitInternalError);
    send(HostRead, 50, 0, 8);
    send(HostRead, 51, 10, 8);
    send(HostRead, 52, 20, 8);
    send(HostRead, 53, 5, 1);
    send(HostRead, 54, 14, 1);
    send(HostRead, 55, 40, 4);
    send(HostWrite, 56, 45, 4);
    send(HostTrim, 57, 50, 4);
    forced_status[60] = int'(UnitInternalError);
    send(HostFlush, 58, 60, 2);
    drain("statuses");
    if (status_seen[int'(CplInternalError)] < 4)
      fail($sformatf("%0d internal-error completions, want at least 4",
                     status_seen[int'(CplInternalError)]));
    for (int i = 0; i < 64; i++) forced_status[i] = -1;
  endtask

  // Aborted commands take no handles and touch nothing
  task automatic directed_aborts();
    set_traffic(100, 2);
    send(HostRead, 59, 0, 32);
    send(HostWrite, 60, 0, 2);
    send(HostWrite, 61, 4, 0);
    send(HostWrite, 62, 8, 33);
    send(HostWrite, 63, 6, 3);
    send(HostRead, 64, LogicalUnits - 2, 4);
    send(HostTrim, 65, LogicalUnits, 1);
    send(HostFlush, 66, 32'hFFFF_FFFF, 32);
    send(HostRead, 67, LogicalUnits - 1, 1);
    send(HostWrite, 68, LogicalUnits - 3, 3);
    send(HostRead, 69, 0, 63);
    drain("aborts");
  endtask

  // Loaded sequence numbers apply to the next write
  task automatic directed_seq_load();
    set_traffic(100, 2);
    host_open = 1'b0;
    send(HostWrite, 70, 0, 3);
    step(5);
    if (command_of(70) != null) fail("command accepted while the host port is closed");
    @(negedge clk);
    seq_load_valid = 1'b1;
    seq_load = 48'h1234_5678_9AB0;
    @(negedge clk);
    seq_load_valid = 1'b0;
    model_seq = 48'h1234_5678_9AB0;
    step(2);
    if (seq_next !== 48'h1234_5678_9AB0) fail("seq_next does not show the loaded value");
    host_open = 1'b1;
    send(HostWrite, 71, 4, 2);
    drain("seq load");
  endtask

  // Reset with traffic in flight, then a command in the first open cycle
  task automatic directed_reset();
    set_traffic(70, 8);
    generate_on = 1'b1;
    cmd_pct = 60;
    step(300);
    generate_on = 1'b0;
    apply_reset(4);
    release_reset_with(HostWrite, 90, 2, 3);
    send(HostRead, 91, 2, 3);
    drain("after reset");
  endtask

  function automatic host_cmd_t make_command(host_op_e op, int tag, longint lpn, int length);
    host_cmd_t cmd;
    cmd.op = op;
    cmd.tag = tag_t'(tag);
    cmd.lpn = host_lpn_t'(lpn);
    cmd.length = length_t'(length);
    return cmd;
  endfunction

  // Wait for a tag to come back, then send on it
  task automatic send_when_free(host_op_e op, int tag, longint lpn, int length);
    while (tag_reserved[tag]) @(posedge clk);
    send(op, tag, lpn, length);
  endtask

  // Every type pair, conflicting, one command a cycle, so the second is
  // compared while the first is between compare and insertion
  task automatic directed_back_to_back();
    set_traffic(100, 4);
    for (int first = 0; first < 4; first++) begin
      for (int second = 0; second < 4; second++) begin
        for (int third = 0; third < 4; third += 3) begin
          @(negedge clk);
          send_queue.push_back(make_command(host_op_e'(first), 100, 8, 2));
          send_queue.push_back(make_command(host_op_e'(second), 101, 9, 2));
          send_queue.push_back(make_command(host_op_e'(third), 102, 8, 1));
          tag_reserved[100] = 1'b1;
          tag_reserved[101] = 1'b1;
          tag_reserved[102] = 1'b1;
          drain("back to back");
        end
      end
    end
  endtask

  // One entry waits on several older ones that retire out of order
  task automatic directed_counts();
    set_traffic(100, 6);
    hold_responses = 1'b1;
    send(HostRead, 110, 0, 4);
    send(HostRead, 111, 2, 4);
    send(HostRead, 112, 4, 4);
    send(HostRead, 113, 1, 1);
    send(HostTrim, 114, 0, 8);
    send(HostWrite, 115, 3, 2);
    send(HostRead, 116, 3, 1);
    send(HostFlush, 117, 0, 16);
    send(HostRead, 118, 7, 2);
    step(30);
    expect_dispatched(110, 1, "first read");
    expect_dispatched(113, 1, "read inside earlier reads");
    expect_dispatched(114, 0, "trim behind four reads");
    expect_dispatched(115, 0, "write behind the trim");
    expect_dispatched(117, 0, "flush behind everything");
    hold_responses = 1'b0;
    drain("counts");
  endtask

  // Many retires in the same cycles back up the broadcast queue. A tag is
  // reused for a conflicting write in the cycle its completion is taken, and
  // a read of that LPN follows in the next cycle. The read must wait for the
  // new write, which is held without handles.
  task automatic directed_broadcast_backlog();
    set_traffic(100, 1);
    hold_responses = 1'b1;
    for (int i = 0; i < 12; i++) begin
      send(HostRead, 140 + i, 200 + i, 1);
      send(HostWrite, 160 + i, 220 + i, 1);
      send(HostTrim, 180 + i, 240 + i, 1);
      send(HostFlush, 200 + i, 260 + i, 1);
    end
    step(40);
    reuse_after[191] = make_command(HostWrite, 191, 251, 1);
    follow_after[191] = make_command(HostRead, 230, 251, 1);
    reuse_after[171] = make_command(HostRead, 171, 231, 1);
    hold_handles = 1'b1;
    most_waiting = 0;
    hold_responses = 1'b0;
    step(60);
    if (most_waiting < 8) begin
      fail($sformatf("broadcast queue held at most %0d retires", most_waiting));
    end
    $display("broadcast backlog: %0d retires waiting at most", most_waiting);
    expect_dispatched(191, 0, "reused tag without handles");
    expect_dispatched(230, 0, "read behind the write on a reused tag");
    expect_dispatched(171, 1, "read on a reused tag");
    hold_handles = 1'b0;
    drain("broadcast backlog");
  endtask

  // A write held while more than 512 later commands pass, then a
  // conflicting read behind it
  task automatic directed_long_wait();
    set_traffic(100, 2);
    hold_handles = 1'b1;
    send(HostWrite, 120, 0, 1);
    for (int i = 0; i < 600; i++) begin
      send_when_free(HostRead, 130 + (i % 100), 100 + (i % 200), 1);
    end
    send(HostRead, 250, 0, 1);
    send(HostRead, 251, 40, 1);
    step(30);
    expect_dispatched(120, 0, "write without handles");
    expect_dispatched(250, 0, "read behind a write held over 600 commands");
    expect_dispatched(251, 1, "read beside the held write");
    hold_handles = 1'b0;
    drain("long wait");
  endtask

  // The read pick is round-robin by tag, so a read on a high tag is
  // dispatched within one turn of the tags even while reads on low tags keep
  // arriving faster than the read port takes them. Tag 250 sits in another
  // bank of tags than the flood and tag 63 in the same one, so both the pick
  // across banks and the pick inside a bank are checked.
  task automatic directed_fair_pick(int watched);
    int start;
    set_traffic(100, 1);
    hold_rd_ready = 1'b1;
    for (int tag = 0; tag < 32; tag++) send(HostRead, tag, 600 + tag, 1);
    step(20);
    send(HostRead, watched, 500, 1);
    step(20);
    if (owner[watched].first_valid_cycle >= 0)
      fail($sformatf("read on tag %0d shown before the low tags", watched));
    rd_ready_pct = 25;
    hold_rd_ready = 1'b0;
    start = cycle;
    while (cycle - start < 3000) begin
      if (owner[watched] == null || owner[watched].first_valid_cycle >= 0) break;
      for (int tag = 0; tag < 32; tag++) begin
        if (!tag_reserved[tag]) send(HostRead, tag, 600 + tag, 1);
      end
      @(posedge clk);
    end
    if (cycle - start > 1000)
      fail($sformatf("read on tag %0d waited %0d cycles behind reads on lower tags", watched,
                     cycle - start));
    else $display("fair pick: read on tag %0d dispatched after %0d cycles", watched, cycle - start);
    rd_ready_pct = 100;
    drain("fair pick");
  endtask

  task automatic random_phase(string name, int cycles, int ready_pct, int rsp_delay,
                              int command_pct);
    set_traffic(ready_pct, rsp_delay);
    cmd_pct = command_pct;
    generate_on = 1'b1;
    step(cycles);
    generate_on = 1'b0;
    drain(name);
    $display("%s: %0d commands accepted, %0d completed so far", name, accepted, completions);
  endtask

  initial begin
    string test;
    int    seed;
    if (!$value$plusargs("test=%s", test)) test = "directed";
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
    fence_done_lost = 1'b0;
    generate_on = 1'b0;
    hold_handles = 1'b0;
    hold_rd_ready = 1'b0;
    hold_wr_ready = 1'b0;
    hold_trim_rsp = 1'b0;
    hold_fence_done = 1'b0;
    hold_cpl = 1'b0;
    hold_responses = 1'b0;
    most_waiting = 0;
    most_in_count = 0;
    handle_turns = 0;
    pairing_ram_writes = 0;
    lpn_space = 64;
    long_pct = 10;
    abort_pct = 4;
    bad_unit_pct = 10;
    op_weight = '{4, 4, 1, 1};
    for (int i = 0; i < 64; i++) forced_status[i] = -1;
    set_traffic(100, 1);
    model_reset();
    rst_n = 1'b0;
    step(3);
    @(negedge clk);
    rst_n = 1'b1;
    step(2);

    if (test == "directed") begin
      directed_latency();
      directed_basic();
      directed_not_held_back();
      directed_type_queues();
      directed_barriers();
      directed_entry_freed_early();
      directed_statuses();
      directed_aborts();
      directed_seq_load();
      directed_back_to_back();
      directed_counts();
      directed_broadcast_backlog();
      directed_long_wait();
      directed_fair_pick(250);
      directed_fair_pick(63);
      directed_reset();
    end else if (test == "random") begin
      random_phase("light", 4000, 90, 6, 30);
      random_phase("backpressure", 6000, 40, 20, 50);
      op_weight = '{6, 2, 1, 0};
      long_pct  = 30;
      random_phase("long reads", 6000, 60, 40, 70);

      // Reset in the middle of traffic, then load the sequence counter
      set_traffic(50, 30);
      op_weight = '{4, 4, 1, 1};
      long_pct = 10;
      cmd_pct = 70;
      generate_on = 1'b1;
      step(2500);
      generate_on = 1'b0;
      apply_reset(3);
      host_open = 1'b0;
      rst_n = 1'b1;
      step(2);
      @(negedge clk);
      seq_load_valid = 1'b1;
      seq_load = 48'hFFFF_FFFF_FFF0;
      @(negedge clk);
      seq_load_valid = 1'b0;
      model_seq = 48'hFFFF_FFFF_FFF0;
      host_open = 1'b1;
      random_phase("after reset", 5000, 70, 10, 60);

      // Second reset, command in the first open cycle
      generate_on = 1'b1;
      step(1500);
      generate_on = 1'b0;
      apply_reset(5);
      release_reset_with(HostRead, 200, 0, 4);
      lpn_space = 16;
      random_phase("dense", 6000, 80, 15, 80);
      lpn_space = 1024;
      random_phase("wide", 6000, 80, 30, 80);
      lpn_space = 64;
      random_phase("fast tags", 6000, 100, 200, 100);
      // The pairing queue skips its RAM while the RAM is empty
      if (pairing_ram_writes == 0) fail("no write waited for handles in the pairing RAM");
    end else begin
      fail($sformatf("unknown test %s", test));
    end

    $display("commands %0d, completions %0d, aborted %0d, dispatch checks %0d", accepted,
             completions, aborted_seen, dispatch_checks);
    $display("commands blocked at acceptance %0d, most commands in flight %0d", blocked_at_accept,
             most_in_flight);
    $display(
        "completion statuses: ok %0d, unmapped %0d, uncorrectable %0d, aborted %0d, internal error %0d",
             status_seen[0], status_seen[1], status_seen[2], status_seen[3], status_seen[4]);
    $display("largest wait count loaded %0d, most retires waiting %0d, handles held off %0d",
             most_in_count, most_waiting, handle_turns);
    $display("pairing entries written to the RAM %0d", pairing_ram_writes);
    if (dispatch_checks == 0) fail("no command was dispatched");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
