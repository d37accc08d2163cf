// Unit testbench of the map engine /D

module tb_map;

  import aqf_pkg::*;

  localparam int unsigned LineSpace = 256;
  localparam int unsigned LpnSpace = LineSpace * MapLineEntries;
  localparam int unsigned Watchdog = 400000;
  localparam logic [AxiAddrWidth-1:0] MapBase = 40'h00_8000_0000;
  localparam longint Never = 64'h7FFF_FFFF_FFFF_FFFF;

  typedef struct {
    lpn_t       lpn;
    map_entry_t old_entry;
    logic       applied;
    logic       failed;
    longint     accepted;
  } expect_t;

  typedef struct {
    logic [AxiIdWidth-1:0] id;
    longint unsigned       line;
    longint                due;
  } read_t;

  typedef struct {
    logic [AxiIdWidth-1:0]   id;
    longint unsigned         line;
    logic [AxiDataWidth-1:0] data;
    longint                  due;
    logic                    done;
    logic                    held;
    logic                    failed;
  } write_t;

  // Clock, reset and DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  cfg_t cfg;
  always #1 clk = !clk;

  logic                             init_done;
  logic                             invalidate;
  logic                             invalidate_busy;
  logic                             quiesce;
  logic                             quiesce_done;
  logic        [              31:0] set_full_waits;
  logic        [      MapPorts-1:0] req_valid;
  logic        [      MapPorts-1:0] req_ready;
  map_req_t                         req            [MapPorts];
  logic        [      MapPorts-1:0] rsp_valid;
  logic        [      MapPorts-1:0] rsp_ready;
  map_rsp_t                         rsp            [MapPorts];
  logic                             change_valid;
  logic                             change_ready;
  map_change_t                      change;
  logic                             awvalid;
  logic                             awready;
  logic        [    AxiIdWidth-1:0] awid;
  logic        [  AxiAddrWidth-1:0] awaddr;
  logic        [               7:0] awlen;
  logic        [               2:0] awsize;
  logic        [               1:0] awburst;
  logic                             wvalid;
  logic                             wready;
  logic        [  AxiDataWidth-1:0] wdata;
  logic        [AxiDataWidth/8-1:0] wstrb;
  logic                             wlast;
  logic                             bvalid;
  logic                             bready;
  logic        [    AxiIdWidth-1:0] bid;
  logic        [               1:0] bresp;
  logic                             arvalid;
  logic                             arready;
  logic        [    AxiIdWidth-1:0] arid;
  logic        [  AxiAddrWidth-1:0] araddr;
  logic        [               7:0] arlen;
  logic        [               2:0] arsize;
  logic        [               1:0] arburst;
  logic                             rvalid;
  logic                             rready;
  logic        [    AxiIdWidth-1:0] rid;
  logic        [  AxiDataWidth-1:0] rdata;
  logic        [               1:0] rresp;
  logic                             err_valid;
  logic                             err_ready;
  err_record_t                      err;
  logic                             fatal;

  aqf_map_dram dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .init_done_o     (init_done),
      .invalidate_i    (invalidate),
      .invalidate_busy_o(invalidate_busy),
      .quiesce_i       (quiesce),
      .quiesce_done_o  (quiesce_done),
      .set_full_waits_o(set_full_waits),
      .req_valid_i     (req_valid),
      .req_ready_o     (req_ready),
      .req_i           (req),
      .rsp_valid_o     (rsp_valid),
      .rsp_ready_i     (rsp_ready),
      .rsp_o           (rsp),
      .change_valid_o  (change_valid),
      .change_ready_i  (change_ready),
      .change_o        (change),
      .fatal_o         (fatal),
      .err_valid_o     (err_valid),
      .err_ready_i     (err_ready),
      .err_o           (err),
      .m_axi_awvalid_o (awvalid),
      .m_axi_awready_i (awready),
      .m_axi_awid_o    (awid),
      .m_axi_awaddr_o  (awaddr),
      .m_axi_awlen_o   (awlen),
      .m_axi_awsize_o  (awsize),
      .m_axi_awburst_o (awburst),
      .m_axi_wvalid_o  (wvalid),
      .m_axi_wready_i  (wready),
      .m_axi_wdata_o   (wdata),
      .m_axi_wstrb_o   (wstrb),
      .m_axi_wlast_o   (wlast),
      .m_axi_bvalid_i  (bvalid),
      .m_axi_bready_o  (bready),
      .m_axi_bid_i     (bid),
      .m_axi_bresp_i   (bresp),
      .m_axi_arvalid_o (arvalid),
      .m_axi_arready_i (arready),
      .m_axi_arid_o    (arid),
      .m_axi_araddr_o  (araddr),
      .m_axi_arlen_o   (arlen),
      .m_axi_arsize_o  (arsize),
      .m_axi_arburst_o (arburst),
      .m_axi_rvalid_i  (rvalid),
      .m_axi_rready_o  (rready),
      .m_axi_rid_i     (rid),
      .m_axi_rdata_i   (rdata),
      .m_axi_rresp_i   (rresp),
      .m_axi_rlast_i   (1'b1)
  );

  // Test state
  string                              test_name;
  int unsigned                        seed;
  longint                             cycle;
  int                                 errors;
  int                                 checked_results;
  int                                 checked_changes;
  int                                 checked_lines;

  // Reference map, results still owed and changes still owed
  map_entry_t                         ref_map              [   lpn_t];
  expect_t                            owed                 [MapPorts]                  [map_ctx_t];
  int                                 owed_changes         [logic              [63:0]];
  int                                 owed_change_count;
  map_ctx_t                           next_ctx             [MapPorts];

  // Request sources
  bit                                 random_traffic;
  int unsigned                        issue_percent;
  int unsigned                        rsp_ready_percent;
  int unsigned                        change_ready_percent;
  int unsigned                        axi_ready_percent;
  int unsigned                        hot_base;
  map_req_t                           directed_q           [MapPorts]                  [        $];
  int                                 max_latency;
  int                                 latency_sum;
  int                                 latency_count;

  // DRAM slave
  logic            [AxiDataWidth-1:0] dram                 [longint unsigned];
  read_t                              reads                [       $];
  logic            [  AxiIdWidth-1:0] aw_ids               [       $];
  longint unsigned                    aw_lines             [       $];
  logic            [AxiDataWidth-1:0] w_datas              [       $];
  write_t                             writes               [       $];
  int unsigned                        read_latency_min;
  int unsigned                        read_latency_max;
  int unsigned                        slow_write_line;
  int unsigned                        slow_write_cycles;
  int                                 slow_write_armed;
  int                                 write_count;
  int                                 read_count;

  // Injected error responses and the records they owe
  int unsigned                        read_error_percent;
  int unsigned                        write_error_percent;
  int unsigned                        err_ready_percent;
  int                                 fail_reads_of        [longint unsigned];
  int                                 fail_writes_of       [longint unsigned];
  int                                 failed_write_open    [longint unsigned];
  int                                 owed_errors          [logic              [63:0]];
  int                                 owed_error_count;
  int                                 read_errors;
  int                                 write_errors;
  int                                 checked_errors;

  // Lines whose read fails for good, so every operation on them fails
  bit                                 doomed               [longint unsigned];
  int                                 fatal_count;
  int                                 failed_results;

  // Per-line AXI traffic and writes to hold until released
  int                                 hold_count           [longint unsigned];
  int                                 ar_per_line          [longint unsigned];
  int                                 aw_per_line          [longint unsigned];
  longint                             last_aw_cycle        [longint unsigned];
  longint                             last_b_cycle         [longint unsigned];
  longint                             fill_cycle           [longint unsigned];
  longint                             accept_cycle         [MapPorts];
  longint                             present_cycle        [MapPorts];
  longint                             release_cycle        [longint unsigned];
  longint                             ar_cycle             [longint unsigned];
  longint                             r_cycle              [longint unsigned];
  longint unsigned                    r_line;
  int                                 min_results;
  int                                 directed_sent;

  function automatic map_entry_t initial_entry(lpn_t lpn);
    logic [31:0] mixed;
    mixed = (32'(lpn) * 32'h9E37_79B1) ^ 32'h5BD1_E995;
    if (mixed[3:0] < 4) return MapUnmapped;
    return {1'b0, mixed[30:0]};
  endfunction

  function automatic logic [AxiDataWidth-1:0] dram_line(longint unsigned line);
    logic [AxiDataWidth-1:0] data;
    if (dram.exists(line)) return dram[line];
    for (int e = 0; e < MapLineEntries; e++) begin
      data[e*32+:32] = initial_entry(lpn_t'(line * MapLineEntries + e));
    end
    return data;
  endfunction

  function automatic map_entry_t ref_get(lpn_t lpn);
    if (ref_map.exists(lpn)) return ref_map[lpn];
    return initial_entry(lpn);
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("[%0d] ERROR %s", cycle, message);
  endtask

  // Reference taken from DRAM, after a reset or a drop of every line
  task automatic ref_from_dram();
    ref_map.delete();
    for (int unsigned line = 0; line < LineSpace; line++) begin
      logic [AxiDataWidth-1:0] data;
      data = dram_line(line);
      for (int e = 0; e < MapLineEntries; e++) begin
        ref_map[lpn_t'(line*MapLineEntries+e)] = data[e*32+:32];
      end
    end
  endtask

  function automatic map_req_t random_request(int p);
    map_req_t r;
    int unsigned pick;
    lpn_t lpn;
    if (chance(60)) lpn = lpn_t'(((hot_base + ($urandom % 24)) % LineSpace) * 8 + ($urandom % 8));
    else lpn = lpn_t'($urandom % LpnSpace);
    pick = $urandom % 100;
    r.lpn = lpn;
    r.ctx = '0;
    r.new_entry = chance(10) ? MapUnmapped : {1'b0, 31'($urandom)};
    r.expected = chance(65) ? ref_get(lpn) : (chance(50) ? MapUnmapped : {1'b0, 31'($urandom)});
    case (p)
      MapPortHostRead, MapPortGcCheck:
      r.op = (pick < 80) ? MapLookup : (pick < 90 ? MapUpdate : MapCas);
      MapPortTrim: begin
        r.op = (pick < 70) ? MapUpdate : (pick < 85 ? MapLookup : MapCas);
        r.new_entry = MapUnmapped;
      end
      MapPortHostWrite: r.op = (pick < 70) ? MapUpdate : (pick < 85 ? MapLookup : MapCas);
      default: r.op = (pick < 50) ? MapCas : (pick < 75 ? MapLookup : MapUpdate);
    endcase
    return r;
  endfunction

  // Forget everything in flight, as a reset does
  task automatic drop_in_flight();
    for (int p = 0; p < MapPorts; p++) begin
      owed[p].delete();
      directed_q[p].delete();
    end
    owed_changes.delete();
    owed_change_count = 0;
    reads.delete();
    aw_ids.delete();
    aw_lines.delete();
    w_datas.delete();
    writes.delete();
    owed_errors.delete();
    owed_error_count = 0;
    failed_write_open.delete();
  endtask

  function automatic logic [63:0] error_key(err_kind_e kind, longint unsigned line);
    return {29'd0, kind, 32'(line * MapLineEntries)};
  endfunction

  function automatic void owe_error(err_kind_e kind, longint unsigned line);
    logic [63:0] key;
    key = error_key(kind, line);
    owed_errors[key] = owed_errors.exists(key) ? owed_errors[key] + 1 : 1;
    owed_error_count++;
  endfunction

  // Whether the next response to this line fails
  function automatic bit fail_next(ref int per_line[longint unsigned], longint unsigned line,
                                   int unsigned percent);
    if (per_line.exists(line) && per_line[line] > 0) begin
      per_line[line]--;
      return 1'b1;
    end
    return chance(percent);
  endfunction

  function automatic int owed_results();
    int n;
    n = 0;
    for (int p = 0; p < MapPorts; p++) n += owed[p].num();
    return n;
  endfunction

  // Every handshake, the reference and the DRAM slave, on the clock edge
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $display("[%0d] ERROR watchdog expired", cycle);
      $display("TEST FAILED");
      $finish;
    end

    if (!rst_n) begin
      req_valid <= '0;
      rsp_ready <= '0;
      change_ready <= 1'b0;
      awready <= 1'b0;
      wready <= 1'b0;
      arready <= 1'b0;
      rvalid <= 1'b0;
      bvalid <= 1'b0;
      err_ready <= 1'b0;
    end else begin
      // Requests accepted, in acceptance order
      int accepted;
      accepted = 0;
      for (int p = 0; p < MapPorts; p++) begin
        if (req_valid[p] && req_ready[p]) begin
          expect_t e;
          map_entry_t old;
          accepted++;
          old = ref_get(req[p].lpn);
          e.lpn = req[p].lpn;
          e.old_entry = old;
          e.accepted = cycle;
          e.failed = 1'b0;
          unique case (req[p].op)
            MapLookup: e.applied = 1'b0;
            MapUpdate: e.applied = 1'b1;
            default:   e.applied = (old == req[p].expected);
          endcase
          if (doomed.exists(longint'(req[p].lpn) / MapLineEntries)) begin
            e.old_entry = MapLost;
            e.applied   = 1'b0;
            e.failed    = 1'b1;
          end
          if (e.applied) begin
            ref_map[req[p].lpn] = req[p].new_entry;
            owed_changes[{old, req[p].new_entry}] = owed_changes.exists({old, req[p].new_entry}) ?
                owed_changes[{old, req[p].new_entry}] + 1 : 1;
            owed_change_count++;
          end
          if (owed[p].exists(req[p].ctx)) fail($sformatf("port %0d ctx %0d reused", p, req[p].ctx));
          owed[p][req[p].ctx] = e;
          accept_cycle[p] = cycle;
        end
      end
      if (accepted > 1) fail("more than one request accepted in a cycle");

      // Results
      for (int p = 0; p < MapPorts; p++) begin
        if (rsp_valid[p] && rsp_ready[p]) begin
          if (!owed[p].exists(rsp[p].ctx)) begin
            fail($sformatf("port %0d result with unknown ctx %0d", p, rsp[p].ctx));
          end else begin
            expect_t e;
            int latency;
            e = owed[p][rsp[p].ctx];
            owed[p].delete(rsp[p].ctx);
            checked_results++;
            if (rsp[p].lpn != e.lpn || rsp[p].old_entry != e.old_entry ||
                rsp[p].applied != e.applied || rsp[p].failed != e.failed) begin
              fail($sformatf(
                   "port %0d ctx %0d lpn %0h: got old %h applied %0d failed %0d, want lpn %0h old %h applied %0d failed %0d",
                   p,
                   rsp[p].ctx,
                   rsp[p].lpn,
                   rsp[p].old_entry,
                   rsp[p].applied,
                   rsp[p].failed,
                   e.lpn,
                   e.old_entry,
                   e.applied,
                   e.failed
                   ));
            end
            if (rsp[p].failed) failed_results++;
            latency = int'(cycle - e.accepted);
            latency_sum += latency;
            latency_count++;
          end
        end
      end

      // Changes
      if (change_valid && change_ready) begin
        logic [63:0] key;
        key = {change.old_entry, change.new_entry};
        if (!owed_changes.exists(key) || owed_changes[key] == 0) begin
          fail($sformatf("unexpected change %h -> %h", change.old_entry, change.new_entry));
        end else begin
          owed_changes[key]--;
          owed_change_count--;
          checked_changes++;
        end
      end

      // Error records, each owed by an injected error response
      if (err_valid && err_ready) begin
        logic [63:0] key;
        key = {29'd0, err.kind, err.lpn};
        if (err.die != '0 || err.planes != '0 || err.block != '0 || err.page != '0)
          fail("error record with nonzero die, planes, block or page");
        if (!owed_errors.exists(key) || owed_errors[key] == 0) begin
          fail($sformatf("unexpected error record kind %0d lpn %0h", err.kind, err.lpn));
        end else begin
          owed_errors[key]--;
          owed_error_count--;
          checked_errors++;
        end
      end

      // AXI read address
      if (arvalid && arready) begin
        read_t r;
        longint unsigned line;
        line = (araddr - MapBase) >> 5;
        if (arlen != 0 || arsize != 3'd5 || arburst != 2'b01 || araddr[4:0] != 0) fail("bad AR");
        foreach (writes[i]) begin
          if (writes[i].line == line)
            fail($sformatf("AR of line %0h with its write-back unacknowledged", line));
        end
        if (failed_write_open.exists(line) && failed_write_open[line] > 0)
          fail($sformatf("AR of line %0h while its failed write-back waits for a retry", line));
        foreach (reads[i]) begin
          if (reads[i].id == arid) fail($sformatf("AR ID %0d reused while outstanding", arid));
        end
        ar_per_line[line] = ar_per_line.exists(line) ? ar_per_line[line] + 1 : 1;
        ar_cycle[line] = cycle;
        r.id = arid;
        r.line = line;
        r.due = cycle + read_latency_min + ($urandom % (read_latency_max - read_latency_min + 1));
        reads.push_back(r);
        read_count++;
      end

      // AXI write address and data, paired in order
      if (awvalid && awready) begin
        longint unsigned line;
        line = (awaddr - MapBase) >> 5;
        if (awlen != 0 || awsize != 3'd5 || awburst != 2'b01 || awaddr[4:0] != 0) fail("bad AW");
        foreach (writes[i]) begin
          if (writes[i].line == line)
            fail($sformatf("AW of line %0h before the B of its previous write", line));
        end
        foreach (aw_lines[i]) begin
          if (aw_lines[i] == line)
            fail($sformatf("AW of line %0h while its previous AW waits for W", line));
        end
        // The next write of a line after a failed one is its retry. It may
        // come from a newer copy of the line, with that copy's ID.
        if (failed_write_open.exists(line) && failed_write_open[line] > 0) begin
          failed_write_open[line]--;
        end
        aw_per_line[line]   = aw_per_line.exists(line) ? aw_per_line[line] + 1 : 1;
        last_aw_cycle[line] = cycle;
        aw_ids.push_back(awid);
        aw_lines.push_back(line);
      end
      if (wvalid && wready) begin
        if (wstrb != '1 || !wlast) fail("bad W");
        w_datas.push_back(wdata);
      end
      while (aw_ids.size() > 0 && w_datas.size() > 0) begin
        write_t w;
        w.id   = aw_ids.pop_front();
        w.line = aw_lines.pop_front();
        w.data = w_datas.pop_front();
        w.done = 1'b0;
        w.held = 1'b0;
        w.failed = 1'b0;
        w.due  = cycle + read_latency_min + ($urandom % (read_latency_max - read_latency_min + 1));
        if (slow_write_armed > 0 && w.line == slow_write_line) begin
          w.due = cycle + slow_write_cycles;
          slow_write_armed--;
        end
        if (hold_count.exists(w.line) && hold_count[w.line] > 0) begin
          w.due  = Never;
          w.held = 1'b1;
          hold_count[w.line]--;
        end
        foreach (writes[i]) begin
          if (writes[i].line == w.line)
            fail($sformatf("second write of line %0h before the first B", w.line));
          if (writes[i].id == w.id) fail($sformatf("AW ID %0d reused while outstanding", w.id));
        end
        writes.push_back(w);
        write_count++;
      end

      // Writes land in DRAM at their own time, in any order across IDs. A
      // failed write leaves DRAM as it was and is answered with an error.
      foreach (writes[i]) begin
        if (!writes[i].done && writes[i].due <= cycle) begin
          writes[i].failed = fail_next(fail_writes_of, writes[i].line, write_error_percent);
          if (!writes[i].failed) dram[writes[i].line] = writes[i].data;
          writes[i].done = 1'b1;
        end
      end

      // Read data, any ready ID first
      if (rvalid && rready) begin
        r_cycle[r_line] = cycle;
        rvalid <= 1'b0;
      end
      if (!rvalid || rready) begin
        int ready_reads[$];
        ready_reads.delete();
        foreach (reads[i]) if (reads[i].due <= cycle) ready_reads.push_back(i);
        if (ready_reads.size() > 0 && chance(axi_ready_percent)) begin
          int pick;
          pick = ready_reads[$urandom%ready_reads.size()];
          rvalid <= 1'b1;
          rid <= reads[pick].id;
          r_line <= reads[pick].line;
          if (fail_next(fail_reads_of, reads[pick].line, read_error_percent)) begin
            rresp <= chance(50) ? 2'b10 : 2'b11;
            rdata <= {8{32'($urandom)}};
            owe_error(ErrMapRead, reads[pick].line);
            read_errors++;
          end else begin
            rresp <= 2'b00;
            rdata <= dram_line(reads[pick].line);
          end
          reads.delete(pick);
        end
      end

      // Write responses, any finished write first
      if (bvalid && bready) begin
        int index;
        index = -1;
        foreach (writes[i]) if (writes[i].id == bid && writes[i].done) index = i;
        if (index < 0) begin
          fail("B without its write");
        end else begin
          if (writes[index].failed) begin
            owe_error(ErrMapWrite, writes[index].line);
            write_errors++;
            failed_write_open[writes[index].line] =
                failed_write_open.exists(writes[index].line) ?
                failed_write_open[writes[index].line] + 1 : 1;
          end else begin
            last_b_cycle[writes[index].line] = cycle;
          end
          writes.delete(index);
        end
        bvalid <= 1'b0;
      end
      if (!bvalid || bready) begin
        int done_writes[$];
        done_writes.delete();
        foreach (writes[i])
        if (writes[i].done && !(bvalid && bready && writes[i].id == bid)) done_writes.push_back(i);
        if (done_writes.size() > 0 && chance(axi_ready_percent)) begin
          int pick;
          pick = done_writes[$urandom%done_writes.size()];
          bvalid <= 1'b1;
          bid <= writes[pick].id;
          bresp <= writes[pick].failed ? (chance(50) ? 2'b10 : 2'b11) : 2'b00;
        end
      end

      awready <= chance(axi_ready_percent);
      wready  <= chance(axi_ready_percent);
      arready <= chance(axi_ready_percent);

      // Next requests
      for (int p = 0; p < MapPorts; p++) begin
        if (!req_valid[p] || req_ready[p]) begin
          req_valid[p] <= 1'b0;
          if (directed_q[p].size() > 0) begin
            map_req_t r;
            r = directed_q[p].pop_front();
            r.ctx = next_ctx[p];
            next_ctx[p] = next_ctx[p] + 1;
            req[p] <= r;
            req_valid[p] <= 1'b1;
            present_cycle[p] = cycle + 1;
          end else if (random_traffic && chance(issue_percent)) begin
            map_req_t r;
            r = random_request(p);
            r.ctx = next_ctx[p];
            next_ctx[p] = next_ctx[p] + 1;
            req[p] <= r;
            req_valid[p] <= 1'b1;
          end
        end
        rsp_ready[p] <= chance(rsp_ready_percent);
      end
      change_ready <= chance(change_ready_percent);
      err_ready <= chance(err_ready_percent);
    end
  end

  always @(posedge clk) begin
    if (rst_n && fatal) fatal_count++;
  end

  // Events the directed cases must reach
  int local_fills;
  int held_writes;
  int dropped_writes;
  always @(posedge clk) begin
    if (rst_n && dut.local_fill) local_fills++;
    if (rst_n && dut.wb_link && dut.u_wb.link_found) held_writes++;
    if (rst_n && dut.issue && dut.fill_take) fill_cycle[longint'(dut.issue_op.line)] = cycle;
    if (rst_n && dut.release_slot)
      release_cycle[longint'(dut.slot_line[dut.released_slot])] = cycle;
  end

  // Set state rows that stage 2 took from the rows being written, one and
  // two cycles after the read
  int forwarded_last;
  int forwarded_older;
  always @(posedge clk) begin
    if (rst_n && dut.u_pipe.u_state.s2_read_q && dut.u_pipe.u_state.last_match_q)
      forwarded_last++;
    if (rst_n && dut.u_pipe.u_state.s2_read_q && !dut.u_pipe.u_state.last_match_q &&
        dut.u_pipe.u_state.older_match_q)
      forwarded_older++;
  end

  // A fill that finds a buffered write to its own bank address
  for (genvar b = 0; b < MapLineEntries; b++) begin : g_drop_probe
    always @(posedge clk) begin
      if (rst_n && dut.u_pipe.g_banks[b].u_bank.ram_fill_q &&
          (|dut.u_pipe.g_banks[b].u_bank.fill_match))
        dropped_writes++;
    end
  end

  // Decision trace, with +trace
  bit trace;
  always @(posedge clk) begin
    if (trace && rst_n && (rvalid && rready)) $display("[%0d] R id %0d", cycle, rid);
    if (trace && rst_n && (arvalid && arready))
      $display("[%0d] AR id %0d addr %h", cycle, arid, araddr);
    if (trace && rst_n && dut.issue) begin
      $display("[%0d] issue kind %0d line %h slot %0d way %0d fill %b/%b r %b local %b/%b", cycle,
               dut.issue_op.kind, dut.issue_op.line, dut.issue_op.slot, dut.issue_op.way,
               dut.u_fill.fill_valid_q, dut.fill_take, dut.u_fill.r_valid, dut.u_fill.local_valid,
               dut.u_fill.local_read_q);
    end
    if (trace && rst_n && dut.u_pipe.s2_valid_q) begin
      $display(
          "[%0d] decide kind %0d port %0d op %0d line %h.%0d way %0d slot %0d valid %b busy %b dirty %b take %b victim %0d slot hit %b",
          cycle, dut.u_pipe.s2_q.kind, dut.u_pipe.s2_q.port, dut.u_pipe.s2_q.op,
          dut.u_pipe.s2_q.line, dut.u_pipe.s2_q.index, dut.u_pipe.s2_q.way, dut.u_pipe.s2_q.slot,
          dut.u_pipe.s2_valid_bits, dut.u_pipe.s2_busy_bits, dut.u_pipe.s2_dirty_bits,
          dut.u_pipe.take_way, dut.u_pipe.victim, dut.u_pipe.slot_hit);
    end
  end

  // Helpers for the tests
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic apply_reset(int low_cycles);
    rst_n = 1'b0;
    drop_in_flight();
    wait_cycles(low_cycles);
    @(negedge clk);
    rst_n = 1'b1;
    ref_from_dram();
  endtask

  task automatic drain();
    int guard;
    guard = 0;
    while ((owed_results() != 0 || owed_change_count != 0 || owed_error_count != 0 ||
            (|req_valid) || directed_pending()) && guard < 100000) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= 100000)
      fail($sformatf(
           "drain stuck, %0d results, %0d changes and %0d error records owed",
           owed_results(), owed_change_count, owed_error_count));
  endtask

  function automatic bit directed_pending();
    for (int p = 0; p < MapPorts; p++) if (directed_q[p].size() > 0) return 1'b1;
    return 1'b0;
  endfunction

  // Write back every dirty line, then DRAM must equal the reference
  task automatic quiesce_and_compare(string where);
    int guard;
    int mismatches;
    drain();
    quiesce = 1'b1;
    wait_cycles(4);
    guard = 0;
    while (!quiesce_done && guard < 100000) begin
      @(posedge clk);
      guard++;
    end
    if (!quiesce_done) fail({where, ": quiesce did not finish"});
    if (writes.size() != 0 || reads.size() != 0) fail({where, ": AXI busy at quiesce done"});
    quiesce = 1'b0;
    mismatches = 0;
    for (int unsigned line = 0; line < LineSpace; line++) begin
      logic [AxiDataWidth-1:0] data;
      data = dram_line(line);
      for (int e = 0; e < MapLineEntries; e++) begin
        lpn_t lpn;
        lpn = lpn_t'(line * MapLineEntries + e);
        checked_lines++;
        if (data[e*32+:32] != ref_get(lpn)) begin
          mismatches++;
          if (mismatches <= 5)
            fail($sformatf(
                 "%s: DRAM lpn %0h holds %h, reference %h", where, lpn, data[e*32+:32], ref_get(lpn)
                 ));
        end
      end
    end
    if (mismatches > 0) fail($sformatf("%s: %0d DRAM entries differ", where, mismatches));
    $display("[%0d] %s: quiesce done, DRAM matches the reference (%0d mismatches)", cycle, where,
             mismatches);
  endtask

  task automatic send(int p, map_op_e op, int unsigned lpn, map_entry_t new_entry = '0,
                      map_entry_t expected = '0);
    map_req_t r;
    r.op = op;
    r.lpn = lpn_t'(lpn);
    r.new_entry = new_entry;
    r.expected = expected;
    r.ctx = '0;
    directed_q[p].push_back(r);
    directed_sent++;
  endtask

  // Hit latency of a single operation on an idle engine
  task automatic measure_hit_latency(int p, map_op_e op, int unsigned lpn, output int latency);
    longint start;
    send(p, op, lpn, {1'b0, 31'($urandom)}, '0);
    while (!(req_valid[p] && req_ready[p])) @(posedge clk);
    start = cycle;
    @(posedge clk);
    while (!rsp_valid[p]) @(posedge clk);
    latency = int'(cycle - start);
    drain();
  endtask

  // Latency of one lookup that misses on an idle engine, and the AXI round
  // trip inside it, from AR handshake to R handshake
  task automatic measure_miss_latency(int unsigned lpn, map_op_e op, output int latency,
                                     output int rtt);
    longint start;
    longint unsigned line;
    line = longint'(lpn) / MapLineEntries;
    send(MapPortHostRead, op, lpn, {1'b0, 31'($urandom)}, ref_get(lpn));
    while (!(req_valid[MapPortHostRead] && req_ready[MapPortHostRead])) @(posedge clk);
    start = cycle;
    @(posedge clk);
    while (!rsp_valid[MapPortHostRead]) @(posedge clk);
    latency = int'(cycle - start);
    if (!ar_cycle.exists(line) || !r_cycle.exists(line)) begin
      fail($sformatf("miss of lpn %0h made no AXI read", lpn));
      rtt = 0;
    end else begin
      rtt = int'(r_cycle[line] - ar_cycle[line]);
    end
    drain();
  endtask

  task automatic test_directed();
    int latency;
    int unsigned line_l;
    longint start;
    int accepted;
    int full_before;

    rsp_ready_percent = 100;
    change_ready_percent = 100;
    axi_ready_percent = 100;

    // An access presented in the first cycle after reset
    send(MapPortHostRead, MapLookup, 5);
    drain();
    $display("[%0d] first access after reset completed", cycle);

    // Hit latency, lookup and update
    send(MapPortHostRead, MapLookup, 8 * 3);
    drain();
    measure_hit_latency(MapPortHostRead, MapLookup, 8 * 3 + 1, latency);
    $display("[%0d] hit latency lookup: %0d cycles from request handshake to result valid", cycle,
             latency);
    if (latency > 5) fail($sformatf("lookup hit latency %0d over 5", latency));
    max_latency = latency;
    measure_hit_latency(MapPortHostWrite, MapUpdate, 8 * 3 + 2, latency);
    $display("[%0d] hit latency update: %0d cycles", cycle, latency);
    if (latency > 5) fail($sformatf("update hit latency %0d over 5", latency));
    if (latency > max_latency) max_latency = latency;

    // A miss costs its AXI round trip, from AR to R handshake, on top of
    // the hit latency and nothing else
    begin
      int miss_latency;
      int rtt;
      measure_miss_latency(8 * 200 + 3, MapLookup, miss_latency, rtt);
      $display(
          "[%0d] miss latency lookup: %0d cycles, AXI round trip %0d, %0d beyond the round trip (hit %0d)",
          cycle, miss_latency, rtt, miss_latency - rtt, max_latency);
      if (miss_latency - rtt > max_latency)
        fail($sformatf("lookup miss costs %0d cycles beyond its round trip, the hit costs %0d",
                       miss_latency - rtt, max_latency));
      measure_miss_latency(8 * 201 + 5, MapCas, miss_latency, rtt);
      $display(
          "[%0d] miss latency compare-and-swap: %0d cycles, AXI round trip %0d, %0d beyond the round trip",
          cycle, miss_latency, rtt, miss_latency - rtt);
      if (miss_latency - rtt > max_latency)
        fail($sformatf("CAS miss costs %0d cycles beyond its round trip, the hit costs %0d",
                       miss_latency - rtt, max_latency));
    end

    // Warm 32 lines, two per set, then stream on hits
    for (int unsigned line = 0; line < 32; line++) send(MapPortGcCheck, MapLookup, line * 8);
    drain();
    wait_cycles(20);
    for (int i = 0; i < 256; i++) begin
      int unsigned line;
      line = $urandom % 32;
      if (i % 2 == 0) send(MapPortHostWrite, MapUpdate, line * 8 + (i % 8), {1'b0, 31'($urandom)});
      else send(MapPortHostWrite, MapLookup, line * 8 + (i % 8));
    end
    while (!(req_valid[MapPortHostWrite] && req_ready[MapPortHostWrite])) @(posedge clk);
    start = cycle;
    accepted = 0;
    while (accepted < 256) begin
      if (req_valid[MapPortHostWrite] && req_ready[MapPortHostWrite]) accepted++;
      @(posedge clk);
    end
    $display(
        "[%0d] throughput, updates and lookups on hits, rotating banks: 256 operations in %0d cycles",
        cycle, cycle - start);
    if (cycle - start > 256 + 4) fail("hit stream slower than one operation a cycle");
    drain();

    for (int i = 0; i < 256; i++) begin
      send(MapPortHostWrite, MapUpdate, (i % 32) * 8, {1'b0, 31'($urandom)});
    end
    while (!(req_valid[MapPortHostWrite] && req_ready[MapPortHostWrite])) @(posedge clk);
    start = cycle;
    accepted = 0;
    while (accepted < 256) begin
      if (req_valid[MapPortHostWrite] && req_ready[MapPortHostWrite]) accepted++;
      @(posedge clk);
    end
    $display("[%0d] throughput, updates all in one bank: 256 operations in %0d cycles", cycle,
             cycle - start);
    drain();

    // Two write-backs of one line, the first acknowledged last
    quiesce_and_compare("before write-back case");
    line_l = 5;
    slow_write_line = line_l;
    slow_write_cycles = 3000;
    slow_write_armed = 1;
    send(MapPortHostWrite, MapUpdate, line_l * 8 + 1, 32'h0000_1111);
    drain();
    for (int k = 1; k <= 4; k++) send(MapPortGcCheck, MapLookup, (line_l + 16 * k) * 8);
    drain();
    wait_cycles(400);
    if (writes.size() == 0) fail("write-back 1 of line L not seen");
    send(MapPortHostWrite, MapUpdate, line_l * 8 + 2, 32'h0000_2222);
    send(MapPortHostRead, MapLookup, line_l * 8 + 1);
    drain();
    for (int k = 5; k <= 8; k++) send(MapPortGcCheck, MapLookup, (line_l + 16 * k) * 8);
    drain();
    send(MapPortHostRead, MapLookup, line_l * 8 + 2);
    drain();
    for (int k = 9; k <= 12; k++) send(MapPortGcCheck, MapLookup, (line_l + 16 * k) * 8);
    drain();
    $display("[%0d] write-back case: %0d writes outstanding, write 1 still held by the slave: %0d",
             cycle, writes.size(), slow_write_armed == 0 && writes.size() > 0);
    $display("[%0d] write-back case: %0d fills from the write-back buffer, %0d copies held", cycle,
             local_fills, held_writes);
    if (local_fills < 2 || held_writes < 1) fail("write-back case did not reach its events");
    quiesce_and_compare("after write-back case");

    // Five misses into one set with slow DRAM
    read_latency_min = 300;
    read_latency_max = 300;
    full_before = set_full_waits;
    for (int k = 0; k < 5; k++) send(k < 3 ? k : 4, MapLookup, (7 + 16 * (20 + k)) * 8 + k);
    send(MapPortHostWrite, MapUpdate, (7 + 16 * 24) * 8 + 3, 32'h0000_3333);
    drain();
    $display("[%0d] misses that waited for a way in a full set: %0d", cycle,
             set_full_waits - full_before);
    if (set_full_waits == full_before) fail("full-set wait not exercised");
    read_latency_min = 60;
    read_latency_max = 300;

    // Same line from every port at once
    for (int p = 0; p < MapPorts; p++) begin
      for (int i = 0; i < 6; i++) begin
        map_op_e op;
        op = map_op_e'((p + i) % 3);
        send(p, op, 99 * 8 + ((p + i) % 2), {1'b0, 31'($urandom)}, ref_get(99 * 8));
      end
    end
    drain();
    quiesce_and_compare("after same-line burst");

    // Invalidate drops dirty lines, later reads come from DRAM
    for (int i = 0; i < 16; i++) send(MapPortHostWrite, MapUpdate, i * 8, {1'b0, 31'($urandom)});
    drain();
    wait_cycles(10);
    invalidate = 1'b1;
    @(negedge clk);
    invalidate = 1'b0;
    wait_cycles(2);
    if (req_ready != '0) fail("ready during invalidate");
    if (!invalidate_busy) fail("invalidate not busy");
    while (invalidate_busy) @(posedge clk);
    if (dut.u_pipe.busy_o || dut.invalidating_q || dut.sweep)
      fail("invalidate busy fell before the cache was cleared");
    ref_from_dram();
    for (int i = 0; i < 16; i++) send(MapPortHostRead, MapLookup, i * 8);
    drain();
    quiesce_and_compare("after invalidate");
  endtask

  // Per-line AXI traffic
  function automatic int ar_count(longint unsigned line);
    return ar_per_line.exists(line) ? ar_per_line[line] : 0;
  endfunction

  function automatic int aw_count(longint unsigned line);
    return aw_per_line.exists(line) ? aw_per_line[line] : 0;
  endfunction

  function automatic int writes_of(longint unsigned line);
    int n;
    n = 0;
    foreach (writes[i]) if (writes[i].line == line) n++;
    foreach (aw_lines[i]) if (aw_lines[i] == line) n++;
    return n;
  endfunction

  // The next writes of a line stay out of DRAM and get no B until released
  task automatic hold_writes(longint unsigned line, int count);
    hold_count[line] = count;
  endtask

  task automatic release_writes(longint unsigned line);
    foreach (writes[i]) begin
      if (writes[i].held && writes[i].line == line) begin
        writes[i].held = 1'b0;
        writes[i].due  = cycle;
      end
    end
  endtask

  task automatic wait_for_aw(longint unsigned line, int count, string what);
    int guard;
    guard = 0;
    while (guard < 20000) begin
      if (aw_count(line) >= count && aw_lines.size() == 0) break;
      @(posedge clk);
      guard++;
    end
    if (guard >= 20000) fail($sformatf("%s of line %0h never reached AW", what, line));
  endtask

  task automatic wait_for_b(longint unsigned line, string what);
    int guard;
    guard = 0;
    while (guard < 20000) begin
      if (writes_of(line) == 0) break;
      @(posedge clk);
      guard++;
    end
    if (guard >= 20000) fail($sformatf("%s of line %0h never acknowledged", what, line));
  endtask

  // Four misses into the set of a line push it out
  task automatic evict(int unsigned line, int unsigned first);
    for (int unsigned k = first; k < first + MapWays; k++) begin
      send(MapPortGcCheck, MapLookup, (line + MapSets * k) * MapLineEntries);
    end
    drain();
  endtask

  // L written back twice, the first copy held by DRAM and the second held
  // in the write-back buffer behind it
  task automatic two_copies(int unsigned line_l, map_entry_t first, map_entry_t second);
    send(MapPortHostWrite, MapUpdate, line_l * 8 + 1, first);
    drain();
    hold_writes(line_l, 1);
    evict(line_l, 1);
    wait_for_aw(line_l, 1, "first write-back");

    send(MapPortHostWrite, MapUpdate, line_l * 8 + 2, second);
    drain();
    if (local_fills == 0) fail("update of L was not filled from the write-back buffer");

    evict(line_l, 5);
    wait_cycles(500);
    if (aw_count(line_l) != 1)
      fail($sformatf("%0d AWs of line L with the first one unacknowledged", aw_count(line_l)));
    if (held_writes == 0 || !(|dut.u_wb.held_q)) fail("second copy of L not held in the buffer");
    if (ar_count(line_l) != 1) fail("AXI read of L while a copy sat in the write-back buffer");
    $display("[%0d] line %0h: first write-back held by DRAM, second held in the buffer", cycle,
             line_l);
  endtask

  task automatic use_ideal_ports();
    rsp_ready_percent = 100;
    change_ready_percent = 100;
    axi_ready_percent = 100;
  endtask

  task automatic test_two_writebacks();
    int unsigned line_l;
    longint first_b;
    logic [AxiDataWidth-1:0] data;

    use_ideal_ports();
    min_results = 10;
    line_l = 5;
    two_copies(line_l, 32'h0000_1111, 32'h0000_2222);

    release_writes(line_l);
    for (int guard = 0; guard < 20000 && !last_b_cycle.exists(line_l); guard++) @(posedge clk);
    if (!last_b_cycle.exists(line_l)) fail("first write-back of L never acknowledged");
    first_b = last_b_cycle.exists(line_l) ? last_b_cycle[line_l] : cycle;
    wait_for_aw(line_l, 2, "second write-back");
    wait_for_b(line_l, "second write-back");
    if (last_aw_cycle[line_l] <= first_b)
      fail($sformatf("second AW of L at %0d, first B at %0d", last_aw_cycle[line_l], first_b));
    $display("[%0d] first B of L at %0d, second AW at %0d", cycle, first_b, last_aw_cycle[line_l]);

    // Both copies landed, DRAM and a fresh read must show the second one
    data = dram_line(line_l);
    for (int e = 0; e < MapLineEntries; e++) begin
      if (data[e*32+:32] != ref_get(line_l * 8 + e))
        fail($sformatf(
             "DRAM entry %0d of L holds %h, want %h", e, data[e*32+:32], ref_get(line_l * 8 + e)));
    end
    send(MapPortHostRead, MapLookup, line_l * 8 + 1);
    send(MapPortHostRead, MapLookup, line_l * 8 + 2);
    drain();
    if (ar_count(line_l) != 2) fail("L not read again from DRAM after both write-backs");
    quiesce_and_compare("after two write-backs");
  endtask

  task automatic test_newest_copy();
    int unsigned line_l;
    int fills_before;

    use_ideal_ports();
    min_results = 10;
    line_l = 6;
    two_copies(line_l, 32'h0000_1111, 32'h0000_2222);

    // Only the second copy holds 2222 in entry 2
    fills_before = local_fills;
    send(MapPortHostWrite, MapUpdate, line_l * 8 + 2, 32'h0000_3333);
    send(MapPortHostRead, MapLookup, line_l * 8 + 1);
    drain();
    if (local_fills != fills_before + 1) fail("miss of L not filled from the write-back buffer");
    if (ar_count(line_l) != 1) fail("AXI read of L while its copies sat in the buffer");
    if (aw_count(line_l) != 1) fail("second copy of L sent before the first B");

    release_writes(line_l);
    quiesce_and_compare("after newest copy");
    send(MapPortHostRead, MapLookup, line_l * 8 + 2);
    drain();
  endtask

  task automatic test_fill_over_write();
    int unsigned set_lines[4];
    int unsigned line_m;
    int unsigned bank;
    int dropped_before;

    use_ideal_ports();
    min_results = 10;
    read_latency_min = 2;
    read_latency_max = 2;
    bank = 4;
    for (int w = 0; w < MapWays; w++) set_lines[w] = 3 + MapSets * w;
    line_m = 3 + MapSets * MapWays;

    // L in way 0 and three lines after it, loaded in order
    for (int w = 0; w < MapWays; w++) begin
      send(MapPortGcCheck, MapLookup, set_lines[w] * 8);
      drain();
    end

    // Update L behind two other updates of the bank, touch the other ways so
    // L is the victim, then miss on M while every cycle reads the same bank.
    // The two updates ahead of L's keep it buffered through the idle bank
    // cycle that the miss's early answer can leave.
    dropped_before = dropped_writes;
    send(MapPortHostWrite, MapUpdate, set_lines[1] * 8 + bank, 32'h0000_6666);
    send(MapPortHostWrite, MapUpdate, set_lines[2] * 8 + bank, 32'h0000_7777);
    send(MapPortHostWrite, MapUpdate, set_lines[0] * 8 + bank, 32'h0000_4444);
    for (int w = 1; w < MapWays; w++) send(MapPortHostWrite, MapLookup, set_lines[w] * 8 + bank);
    send(MapPortHostWrite, MapLookup, line_m * 8 + bank);
    for (int i = 0; i < 60; i++) begin
      send(MapPortHostWrite, MapLookup, set_lines[1+i%3] * 8 + bank);
    end
    drain();
    if (dropped_writes == dropped_before) fail("fill of M found no buffered write of L");
    $display("[%0d] fills that dropped a buffered write: %0d", cycle,
             dropped_writes - dropped_before);

    // M keeps its own entry, L keeps its update
    send(MapPortHostRead, MapLookup, line_m * 8 + bank);
    drain();
    wait_cycles(20);
    send(MapPortHostRead, MapLookup, line_m * 8 + bank);
    send(MapPortHostWrite, MapUpdate, line_m * 8 + bank + 1, 32'h0000_5555);
    drain();
    send(MapPortHostRead, MapLookup, set_lines[0] * 8 + bank);
    drain();
    if (aw_count(set_lines[0]) == 0 && writes_of(set_lines[0]) == 0)
      fail("L was not written back when M took its way");
    read_latency_min = 60;
    read_latency_max = 300;
    quiesce_and_compare("after fill over a buffered write");
  endtask

  // Third update of an LPN presented at every cycle around the fill of its
  // line, one line per run
  task automatic test_replay_order();
    int runs;
    int guard;
    longint unsigned line;
    int unsigned lpn;
    int before_fill;
    int during_replay;
    int after_release;
    bit at_fill;

    use_ideal_ports();
    min_results = 10;
    read_latency_min = 80;
    read_latency_max = 80;
    runs = 24;
    before_fill = 0;
    during_replay = 0;
    after_release = 0;
    at_fill = 1'b0;
    for (int k = 0; k < runs; k++) begin
      longint present;
      longint accepted;
      line = 40 + k;
      lpn  = int'(line) * 8 + k % 8;
      send(MapPortHostWrite, MapUpdate, lpn, {1'b0, 31'($urandom)});
      send(MapPortHostWrite, MapUpdate, lpn, {1'b0, 31'($urandom)});

      guard = 0;
      do begin
        @(negedge clk);
        guard++;
      end while (!(rvalid && rready && r_line == line) && guard < 20000);
      if (guard >= 20000) fail($sformatf("no read data for line %0h", line));
      repeat (k) @(negedge clk);
      send(MapPortGcPlace, MapUpdate, lpn, {1'b0, 31'($urandom)});
      drain();
      wait_cycles(4);

      present  = present_cycle[MapPortGcPlace];
      accepted = accept_cycle[MapPortGcPlace];
      if (present == fill_cycle[line]) at_fill = 1'b1;
      if (accepted < fill_cycle[line]) before_fill++;
      else if (accepted < release_cycle[line]) during_replay++;
      else after_release++;
      $display(
          "[%0d] run %0d line %0h, cycles from the fill: presented %0d, accepted %0d, slot released %0d",
          cycle, k, line, present - fill_cycle[line], accepted - fill_cycle[line],
          release_cycle[line] - fill_cycle[line]);
      if (ar_count(line) != 1)
        fail($sformatf("run %0d: %0d AXI reads of line %0h", k, ar_count(line), line));
    end
    $display(
        "[%0d] third update accepted before the fill in %0d runs, during replay in %0d, after release in %0d",
        cycle, before_fill, during_replay, after_release);
    if (!at_fill || during_replay == 0 || after_release == 0)
      fail("runs do not span the fill, the replays and the release");
    read_latency_min = 60;
    read_latency_max = 300;
    quiesce_and_compare("after replay order");
  endtask

  // True while a miss slot holds the line
  function automatic bit line_busy(longint unsigned line);
    for (int i = 0; i < MissSlots; i++)
      if (dut.u_miss.active_q[i] && longint'(dut.u_miss.line_q[i]) == line) return 1'b1;
    return 1'b0;
  endfunction

  // One line kept busy by the two host ports while bursts on other lines
  // miss. Filled slots take replay turns, one waiter each, and a turn takes
  // at most ReplayTurnCycles while no other fill is in progress. A burst's
  // last result is therefore due at most this many cycles after its fill is
  // issued: 2 for the fill to reach stage 2, 1 to choose the slot, one turn
  // for a replay of the busy line already staged, a turn of each of the two
  // lines per replayed waiter, and the hit latency.
  localparam int unsigned ReplayTurnCycles = 4;
  bit busy_streaming;
  localparam int unsigned BurstOps = 4;
  localparam int unsigned BusyBursts = 24;
  localparam int unsigned HitCycles = 5;
  localparam int unsigned BurstBound = 2 + 1 + ReplayTurnCycles +
      (BurstOps - 1) * 2 * ReplayTurnCycles + HitCycles;

  task automatic test_busy_line();
    int unsigned busy_line;
    int unsigned worst;
    map_port_e burst_ports[4];

    use_ideal_ports();
    read_latency_min = 80;
    read_latency_max = 80;
    busy_line = 60;
    burst_ports = '{MapPortRegs, MapPortError, MapPortGcCheck, MapPortGcPlace};
    busy_streaming = 1'b1;
    fork
      while (busy_streaming) begin
        @(negedge clk);
        if (directed_q[MapPortHostRead].size() == 0)
          send(MapPortHostRead, MapLookup, busy_line * 8 + $urandom % 8);
        if (directed_q[MapPortHostWrite].size() == 0)
          send(MapPortHostWrite, MapUpdate, busy_line * 8 + $urandom % 8, {1'b0, 31'($urandom)});
      end
    join_none
    wait_cycles(300);

    worst = 0;
    for (int k = 0; k < BusyBursts; k++) begin
      longint unsigned line;
      map_port_e p;
      int guard;
      int unsigned spent;
      bit left_slot;
      line = 100 + k;
      left_slot = 1'b0;
      p = burst_ports[k % 4];
      fill_cycle.delete(line);
      for (int i = 0; i < BurstOps; i++) begin
        int unsigned lpn;
        lpn = int'(line) * 8 + $urandom % 8;
        unique case (i % 3)
          0: send(p, MapLookup, lpn);
          1: send(p, MapUpdate, lpn, {1'b0, 31'($urandom)});
          default: send(p, MapCas, lpn, {1'b0, 31'($urandom)}, ref_get(lpn));
        endcase
      end

      guard = 0;
      while ((directed_q[p].size() != 0 || owed[p].num() != 0) && guard < 5000) begin
        @(negedge clk);
        guard++;
        if (fill_cycle.exists(line) && !line_busy(busy_line)) left_slot = 1'b1;
      end
      if (left_slot) fail($sformatf("burst %0d: busy line %0h left its miss slot", k, busy_line));
      if (guard >= 5000 || !fill_cycle.exists(line)) begin
        fail($sformatf("burst %0d on line %0h not answered in 5000 cycles", k, line));
        break;
      end
      spent = int'(cycle - fill_cycle[line]);
      if (spent > worst) worst = spent;
      if (spent > BurstBound)
        fail($sformatf("burst %0d on line %0h answered %0d cycles after its fill, bound %0d", k,
                       line, spent, BurstBound));
      if (ar_count(line) != 1)
        fail($sformatf("burst %0d: %0d AXI reads of line %0h", k, ar_count(line), line));
      wait_cycles($urandom % 40);
    end
    $display("[%0d] %0d bursts beside a busy line, last result at most %0d cycles after the fill (bound %0d)",
             cycle, BusyBursts, worst, BurstBound);
    busy_streaming = 1'b0;
    drain();
    read_latency_min = 60;
    read_latency_max = 300;
    quiesce_and_compare("after the busy line");
  endtask

  // A line whose reads or writes keep failing holds only its own
  // operations, and they finish once DRAM answers OKAY
  task automatic stuck_line(int unsigned line, bit on_write, int failures);
    int errors_before;
    int guard;
    longint unsigned other;
    errors_before = on_write ? write_errors : read_errors;
    if (on_write) begin
      send(MapPortHostWrite, MapUpdate, line * 8 + 3, {1'b0, 31'($urandom)});
      drain();
      fail_writes_of[line] = failures;
      evict(line, 1);
      guard = 0;
      while ((write_errors - errors_before) < failures && guard < 50000) begin
        @(posedge clk);
        guard++;
      end
      // The line is served from the write-back buffer while its write fails
      send(MapPortHostRead, MapLookup, line * 8 + 3);
      drain();
    end else begin
      evict(line, 9);
      fail_reads_of[line] = failures;
      send(MapPortHostRead, MapLookup, line * 8 + 1);
      send(MapPortHostWrite, MapUpdate, line * 8 + 2, {1'b0, 31'($urandom)});
      send(MapPortGcPlace, MapCas, line * 8 + 1, {1'b0, 31'($urandom)}, ref_get(line * 8 + 1));
      // Other lines go on meanwhile
      for (int k = 0; k < 8; k++) begin
        other = (line + 1 + k) % LineSpace;
        send(MapPortGcCheck, MapLookup, int'(other) * 8 + k);
      end
      drain();
    end
    if ((on_write ? write_errors : read_errors) - errors_before != failures)
      fail($sformatf("line %0h: %0d failed %s responses, want %0d", line,
                     (on_write ? write_errors : read_errors) - errors_before, on_write ? "write" : "read",
                     failures));
    $display("[%0d] line %0h: %0d failed %s responses, then OKAY, %0d records checked", cycle, line,
             failures, on_write ? "write" : "read", checked_errors);
  endtask

  task automatic test_errors();
    rsp_ready_percent = 80;
    change_ready_percent = 80;
    axi_ready_percent = 80;
    err_ready_percent = 50;
    read_error_percent = 8;
    write_error_percent = 8;
    issue_percent = 40;
    random_traffic = 1'b1;
    for (int phase = 0; phase < 2; phase++) begin
      for (int step = 0; step < 30; step++) begin
        hot_base = $urandom % LineSpace;
        wait_cycles(400);
      end
      random_traffic = 1'b0;
      wait_cycles(1);
      quiesce_and_compare($sformatf("error phase %0d", phase));
      random_traffic = 1'b1;
    end
    random_traffic = 1'b0;
    drain();

    // Repeated failures on one line, with the record output slow
    read_error_percent = 0;
    write_error_percent = 0;
    err_ready_percent = 10;
    cfg.axi_retry_limit = 8'd12;
    stuck_line(77, 1'b0, 12);
    stuck_line(78, 1'b1, 9);
    quiesce_and_compare("after repeated failures");
    if (fatal_count != 0) fail($sformatf("%0d fatal errors within the retry limit", fatal_count));
    $display("[%0d] injected %0d read errors and %0d write errors, %0d records checked", cycle,
             read_errors, write_errors, checked_errors);
    if (read_errors < 20 || write_errors < 20) fail("too few injected errors");
  endtask

  // Exactly the limit of error responses on a read and on a write-back,
  // then OKAY: every result is normal and only the records show it
  task automatic test_axi_transient();
    int unsigned line_r;
    int unsigned line_w;
    int reads_before;
    int writes_before;

    use_ideal_ports();
    err_ready_percent = 50;
    min_results = 10;
    cfg.axi_retry_limit = 8'd3;
    line_r = 21;
    line_w = 22;

    reads_before = read_errors;
    fail_reads_of[line_r] = 3;
    send(MapPortHostRead, MapLookup, line_r * 8 + 1);
    send(MapPortHostWrite, MapUpdate, line_r * 8 + 2, 32'h0000_4444);
    send(MapPortGcPlace, MapCas, line_r * 8 + 3, 32'h0000_5555, ref_get(line_r * 8 + 3));
    send(MapPortGcCheck, MapLookup, (line_r + 1) * 8);
    drain();
    if (read_errors - reads_before != 3) fail("read of the line not failed three times");
    if (ar_count(line_r) != 4)
      fail($sformatf("%0d reads of the line, want 4 (three failed)", ar_count(line_r)));

    writes_before = write_errors;
    send(MapPortHostWrite, MapUpdate, line_w * 8 + 5, 32'h0000_6666);
    drain();
    fail_writes_of[line_w] = 3;
    evict(line_w, 1);
    for (int guard = 0; guard < 20000 && (write_errors - writes_before) < 3; guard++)
      @(posedge clk);
    wait_for_aw(line_w, 4, "write-back after three failures");
    wait_for_b(line_w, "write-back after three failures");
    if (write_errors - writes_before != 3) fail("write of the line not failed three times");
    if (aw_count(line_w) != 4)
      fail($sformatf("%0d writes of the line, want 4 (three failed)", aw_count(line_w)));

    send(MapPortHostRead, MapLookup, line_w * 8 + 5);
    drain();
    if (failed_results != 0) fail($sformatf("%0d failed results within the limit", failed_results));
    if (fatal_count != 0) fail($sformatf("%0d fatal errors within the limit", fatal_count));
    quiesce_and_compare("after transient errors");
  endtask

  // One line's read and another line's write-back fail for good. The read's
  // waiters fail, later misses on that line fail without a read, the
  // failed copy stays in the buffer and serves the line, and other lines
  // go on.
  task automatic test_axi_fatal();
    int unsigned line_r;
    int unsigned line_w;
    int unsigned line_n;
    int reads_before;
    int writes_before;
    int ar_before;
    int aw_before;
    logic [AxiDataWidth-1:0] data;

    use_ideal_ports();
    err_ready_percent = 50;
    min_results = 20;
    cfg.axi_retry_limit = 8'd2;
    line_r = 40;
    line_w = 60;
    line_n = 41;

    // Read failure, with operations from several ports waiting on it
    reads_before = read_errors;
    fail_reads_of[line_r] = 1000;
    doomed[line_r] = 1'b1;
    owe_error(ErrMapFatal, line_r);
    send(MapPortHostRead, MapLookup, line_r * 8 + 1);
    send(MapPortHostWrite, MapUpdate, line_r * 8 + 2, 32'h0000_7777);
    send(MapPortGcPlace, MapCas, line_r * 8 + 3, 32'h0000_8888, ref_get(line_r * 8 + 3));
    send(MapPortTrim, MapUpdate, line_r * 8 + 4, MapUnmapped);
    send(MapPortHostRead, MapLookup, line_r * 8 + 1);
    for (int k = 0; k < 6; k++) send(MapPortGcCheck, MapLookup, (line_r + 2 + k) * 8 + k);
    drain();
    if (read_errors - reads_before != 3)
      fail($sformatf("%0d failed reads of the line, want 3", read_errors - reads_before));
    if (ar_count(line_r) != 3)
      fail($sformatf("%0d reads of the failed line, want 3", ar_count(line_r)));
    if (fatal_count != 1) fail($sformatf("%0d fatal errors after the read, want 1", fatal_count));
    if (failed_results != 5) fail($sformatf("%0d failed results, want 5", failed_results));

    // A later miss on the failed line fails without a read, a new line is read
    ar_before = ar_count(line_r);
    send(MapPortHostRead, MapLookup, line_r * 8 + 6);
    send(MapPortHostWrite, MapUpdate, line_r * 8 + 7, 32'h0000_9999);
    send(MapPortHostRead, MapLookup, line_n * 8 + 6);
    send(MapPortHostWrite, MapUpdate, line_n * 8 + 7, 32'h0000_aaaa);
    drain();
    if (ar_count(line_r) != ar_before) fail("the failed line was read again");
    if (ar_count(line_n) != 1) fail("a new line after the fatal error was not read once");
    if (failed_results != 7) fail($sformatf("%0d failed results, want 7", failed_results));

    // Write-back failure of another line
    writes_before = write_errors;
    send(MapPortHostWrite, MapUpdate, line_w * 8 + 3, 32'h0000_bbbb);
    drain();
    fail_writes_of[line_w] = 1000;
    owe_error(ErrMapFatal, line_w);
    evict(line_w, 1);
    for (int guard = 0; guard < 20000 && fatal_count < 2; guard++) @(posedge clk);
    wait_cycles(1000);
    if (write_errors - writes_before != 3)
      fail($sformatf("%0d failed writes of the line, want 3", write_errors - writes_before));
    if (aw_count(line_w) != 3) fail($sformatf("%0d writes of the line, want 3", aw_count(line_w)));
    if (fatal_count != 2) fail($sformatf("%0d fatal errors, want 2", fatal_count));

    // The failed copy serves the line, and a newer copy takes its place
    // without being sent
    ar_before = ar_count(line_w);
    aw_before = aw_count(line_w);
    send(MapPortHostRead, MapLookup, line_w * 8 + 3);
    send(MapPortHostWrite, MapUpdate, line_w * 8 + 4, 32'h0000_cccc);
    drain();
    evict(line_w, 5);
    wait_cycles(1000);
    send(MapPortHostRead, MapLookup, line_w * 8 + 4);
    send(MapPortHostRead, MapLookup, line_w * 8 + 3);
    drain();
    if (ar_count(line_w) != ar_before) fail("line with a failed write-back read from DRAM");
    if (aw_count(line_w) != aw_before) fail("failed line written again");
    if ($countones(dut.u_wb.failed_q) != 1)
      fail($sformatf("%0d failed copies in the buffer, want 1", $countones(dut.u_wb.failed_q)));

    // DRAM never saw a failed update of either line
    data = dram_line(line_r);
    for (int e = 0; e < MapLineEntries; e++) begin
      checked_lines++;
      if (data[e*32+:32] != ref_get(line_r * 8 + e))
        fail($sformatf("DRAM entry %0d of the failed read line changed", e));
    end
    data = dram_line(line_w);
    for (int e = 0; e < MapLineEntries; e++) begin
      checked_lines++;
      if (data[e*32+:32] != initial_entry(lpn_t'(line_w * 8 + e)))
        fail($sformatf("DRAM entry %0d of the failed write line changed", e));
    end

    // A quiesce cannot finish while the copy is pinned
    quiesce = 1'b1;
    wait_cycles(2000);
    if (quiesce_done) fail("quiesce finished with a failed write-back pinned");
    quiesce = 1'b0;
    $display("[%0d] fatal read and write-back: %0d failed results, %0d records checked", cycle,
             failed_results, checked_errors);
  endtask

  // A write-back answered SLVERR while the line is updated and evicted
  // again: the retry carries the newer copy, and a miss then reads it
  task automatic test_axi_rewrite();
    int unsigned line_l;
    logic [AxiDataWidth-1:0] data;

    use_ideal_ports();
    err_ready_percent = 50;
    min_results = 10;
    line_l = 7;
    two_copies(line_l, 32'h0000_1111, 32'h0000_2222);

    fail_writes_of[line_l] = 1;
    release_writes(line_l);
    for (int guard = 0; guard < 20000 && write_errors == 0; guard++) @(posedge clk);
    wait_for_aw(line_l, 2, "retry");
    wait_for_b(line_l, "retry");
    wait_cycles(1000);
    if (write_errors != 1) fail($sformatf("%0d failed writes, want 1", write_errors));
    if (aw_count(line_l) != 2)
      fail($sformatf("%0d writes of L, want 2 (the failed one and its retry)", aw_count(line_l)));

    // The retry alone brought DRAM up to date
    data = dram_line(line_l);
    for (int e = 0; e < MapLineEntries; e++) begin
      checked_lines++;
      if (data[e*32+:32] != ref_get(line_l * 8 + e))
        fail($sformatf(
             "DRAM entry %0d of L holds %h after the retry, want %h", e, data[e*32+:32],
             ref_get(line_l * 8 + e)));
    end

    send(MapPortHostRead, MapLookup, line_l * 8 + 1);
    send(MapPortHostRead, MapLookup, line_l * 8 + 2);
    drain();
    if (ar_count(line_l) != 2) fail("L not read again from DRAM after the retry");
    if (fatal_count != 0) fail("fatal error on a single failure");
    quiesce_and_compare("after the rewrite");
  endtask

  // Grant wait of a lone host read while the six other ports stream. The
  // intake-to-enqueue target of 16 cycles leaves 5 cycles of grant wait
  // beside the 11 cycles of the idle path, from presenting the request to
  // its handshake.
  localparam int unsigned HostReads = 200;
  localparam int unsigned HostWaitBound = 5;
  localparam int unsigned HotLines = 16;

  bit other_streaming;

  task automatic test_host_wait();
    map_port_e others[6];
    int unsigned worst;
    int unsigned total;

    use_ideal_ports();
    read_latency_min = 80;
    read_latency_max = 120;
    others = '{MapPortTrim, MapPortHostWrite, MapPortGcPlace, MapPortGcCheck, MapPortError,
               MapPortRegs};
    for (int unsigned line = 0; line < HotLines; line++) send(MapPortHostRead, MapLookup, line * 8);
    drain();

    // One line in eight misses, so fills and replays compete as well
    other_streaming = 1'b1;
    fork
      while (other_streaming) begin
        @(negedge clk);
        foreach (others[i]) begin
          if (directed_q[others[i]].size() == 0) begin
            int unsigned lpn;
            map_port_e p;
            p = others[i];
            lpn = chance(12) ? (HotLines + $urandom % (LineSpace - HotLines)) * 8 + $urandom % 8 :
                ($urandom % HotLines) * 8 + $urandom % 8;
            unique case (p)
              MapPortGcCheck, MapPortRegs: send(p, MapLookup, lpn);
              MapPortGcPlace: send(p, MapCas, lpn, {1'b0, 31'($urandom)}, ref_get(lpn));
              MapPortTrim: send(p, MapUpdate, lpn, MapUnmapped);
              default: send(p, MapUpdate, lpn, {1'b0, 31'($urandom)});
            endcase
          end
        end
      end
    join_none
    wait_cycles(200);

    worst = 0;
    total = 0;
    for (int k = 0; k < HostReads; k++) begin
      longint shown;
      int unsigned waited;
      @(negedge clk);
      send(MapPortHostRead, MapLookup, ($urandom % HotLines) * 8 + $urandom % 8);
      @(posedge clk);
      while (!req_valid[MapPortHostRead]) @(posedge clk);
      shown = cycle;
      while (!(req_valid[MapPortHostRead] && req_ready[MapPortHostRead])) @(posedge clk);
      waited = int'(cycle - shown);
      total += waited;
      if (waited > worst) worst = waited;
      if (waited > HostWaitBound)
        fail($sformatf("host read %0d waited %0d cycles for its grant, bound %0d", k, waited,
                       HostWaitBound));
      wait_cycles($urandom % 8);
    end
    $display("[%0d] %0d host reads beside six streaming ports: grant wait mean %0d.%02d, worst %0d cycles (bound %0d)",
             cycle, HostReads, total / HostReads, (total % HostReads) * 100 / HostReads, worst,
             HostWaitBound);
    other_streaming = 1'b0;
    drain();
    quiesce_and_compare("after the host reads");
  endtask

  // A host read that misses must cost its own AXI round trip and the hit
  // latency and nothing else, with its AR out in cycle 3 after acceptance.
  // Without a result after MissGuard cycles the read is left to finish once
  // the caller frees what holds it.
  localparam int unsigned MissArCycles = 3;
  localparam int unsigned MissGuard = 3000;
  localparam int unsigned HostWritebackShare = WritebackLines / 4;

  task automatic host_read_miss(int unsigned lpn, string what);
    longint start;
    longint unsigned line;
    int guard;
    int latency;
    int rtt;
    line = longint'(lpn) / MapLineEntries;
    send(MapPortHostRead, MapLookup, lpn);
    while (!(req_valid[MapPortHostRead] && req_ready[MapPortHostRead])) @(posedge clk);
    start = cycle;
    @(posedge clk);
    guard = 0;
    while (!rsp_valid[MapPortHostRead] && guard < MissGuard) begin
      @(posedge clk);
      guard++;
    end
    if (!rsp_valid[MapPortHostRead]) begin
      fail($sformatf("%s: host read of line %0h has no result %0d cycles after acceptance", what,
                     line, MissGuard));
      return;
    end
    latency = int'(cycle - start);
    if (!ar_cycle.exists(line) || !r_cycle.exists(line) || ar_cycle[line] < start) begin
      fail($sformatf("%s: host read of line %0h made no AXI read", what, line));
      return;
    end
    rtt = int'(r_cycle[line] - ar_cycle[line]);
    $display("[%0d] %s: host read miss %0d cycles, AR %0d cycles after acceptance, round trip %0d",
             cycle, what, latency, ar_cycle[line] - start, rtt);
    if (ar_cycle[line] - start > MissArCycles)
      fail($sformatf("%s: AR of the host read %0d cycles after acceptance, expected %0d", what,
                     ar_cycle[line] - start, MissArCycles));
    if (latency - rtt > HitCycles)
      fail($sformatf("%s: host read miss costs %0d cycles beyond its round trip, expected %0d",
                     what, latency - rtt, HitCycles));
  endtask

  // Four GC checks miss in one set and their reads stay out for long. A
  // host read that misses in the same set must still get a way.
  task automatic test_host_way();
    int unsigned set_index;
    int sent_reads;

    use_ideal_ports();
    min_results = 5;
    set_index = 9;
    read_latency_min = 1500;
    read_latency_max = 1500;
    for (int unsigned k = 1; k <= MapWays; k++) begin
      send(MapPortGcCheck, MapLookup, (set_index + MapSets * k) * MapLineEntries + k);
    end
    wait_cycles(40);
    sent_reads = 0;
    for (int unsigned k = 1; k <= MapWays; k++) sent_reads += ar_count(set_index + MapSets * k);
    $display("[%0d] %0d GC check misses in set %0d, %0d of them read DRAM", cycle, MapWays,
             set_index, sent_reads);
    if (sent_reads < MapWays - 1) fail("the GC checks did not take the ways of the set");

    read_latency_min = 200;
    read_latency_max = 200;
    host_read_miss((set_index + MapSets * (MapWays + 1)) * MapLineEntries + 2, "busy set");
    drain();
    for (int unsigned k = 1; k <= MapWays + 1; k++) begin
      if (ar_count(set_index + MapSets * k) != 1)
        fail($sformatf("line %0h read %0d times", set_index + MapSets * k,
                       ar_count(set_index + MapSets * k)));
    end
    read_latency_min = 60;
    read_latency_max = 300;
    quiesce_and_compare("after the busy set");
  endtask

  // Every way of every set dirty, written by GC place updates from an empty
  // cache, one line per set at a time so that the lines go to the four ways
  task automatic dirty_every_way(int unsigned first_line);
    for (int unsigned k = 0; k < MapWays; k++) begin
      for (int unsigned s = 0; s < MapSets; s++) begin
        int unsigned line;
        line = first_line + k * MapSets + s;
        send(MapPortGcPlace, MapUpdate, line * MapLineEntries + (line % MapLineEntries),
             {1'b0, 31'($urandom)});
      end
      drain();
    end
  endtask

  // GC checks of two fresh lines per set push out dirty lines whose writes
  // DRAM holds, until the write-back buffer has no entry left for them
  task automatic evict_held(int unsigned dirty_line, int unsigned first_line);
    for (int unsigned i = 0; i < MapSets * MapWays; i++) hold_writes(dirty_line + i, 1);
    for (int unsigned j = 0; j < WritebackLines; j++) begin
      send(MapPortGcCheck, MapLookup, (first_line + j) * MapLineEntries);
    end
    drain();
    wait_cycles(50);
    $display("[%0d] %0d write-backs held by DRAM", cycle, writes.size());
    if (writes.size() < WritebackLines - HostWritebackShare)
      fail($sformatf("only %0d write-backs held, want at least %0d", writes.size(),
                     WritebackLines - HostWritebackShare));
  endtask

  task automatic release_held(int unsigned dirty_line);
    for (int unsigned i = 0; i < MapSets * MapWays; i++) begin
      hold_count[dirty_line+i] = 0;
      release_writes(dirty_line + i);
    end
  endtask

  // The write-back buffer is full of dirty lines waiting for their B. A
  // host read miss whose victim is dirty takes one of the entries kept for
  // the host ports, and once those are taken too, a host read miss takes a
  // clean way of its set. Either way it costs one round trip.

  task automatic test_host_writeback();
    int held;

    use_ideal_ports();
    min_results = 100;
    read_latency_min = 40;
    read_latency_max = 40;

    // Host read into a set of dirty and clean lines
    dirty_every_way(0);
    evict_held(0, MapSets * MapWays);
    held = writes.size();
    host_read_miss((MapSets * MapWays + WritebackLines + 2) * MapLineEntries + 1, "host share");
    wait_cycles(20);
    if (writes.size() != held + 1) fail("the host read did not write back a dirty victim");
    release_held(0);
    drain();
    quiesce_and_compare("after the host share");

    invalidate = 1'b1;
    @(negedge clk);
    invalidate = 1'b0;
    wait_cycles(2);
    while (invalidate_busy) @(posedge clk);
    ref_from_dram();

    // Host misses take what the buffer has left, then a host read into a
    // set with a clean line
    dirty_every_way(128);
    evict_held(128, 128 + MapSets * MapWays);
    for (int unsigned i = 0; i < MapSets && dut.u_wb.free_valid_o; i++) begin
      int unsigned line;
      line = 128 + MapSets * MapWays + WritebackLines + (i / 8) * MapSets + i % 8;
      send(MapPortHostRead, MapLookup, line * MapLineEntries);
      drain();
      wait_cycles(10);
    end
    $display("[%0d] write-back buffer full: %0d, %0d write-backs held", cycle,
             !dut.u_wb.free_valid_o, writes.size());
    if (dut.u_wb.free_valid_o) fail("the host misses did not fill the write-back buffer");
    host_read_miss((128 + MapSets * MapWays + WritebackLines + 12) * MapLineEntries + 3,
                   "clean way");
    release_held(128);
    drain();
    read_latency_min = 60;
    read_latency_max = 300;
    quiesce_and_compare("after the clean way");
  endtask

  task automatic test_random();
    rsp_ready_percent = 75;
    change_ready_percent = 70;
    axi_ready_percent = 70;
    issue_percent = 35;
    if ($test$plusargs("heavy")) begin
      issue_percent = 90;
      rsp_ready_percent = 95;
      change_ready_percent = 95;
    end
    random_traffic = 1'b1;
    for (int phase = 0; phase < 3; phase++) begin
      for (int step = 0; step < 40; step++) begin
        hot_base = $urandom % LineSpace;
        wait_cycles(400);
      end
      random_traffic = 1'b0;
      wait_cycles(1);
      quiesce_and_compare($sformatf("random phase %0d", phase));
      random_traffic = 1'b1;
    end

    // Reset in mid-traffic, then traffic again from the first cycle
    wait_cycles(3000);
    $display("[%0d] reset in mid-traffic, %0d results owed", cycle, owed_results());
    apply_reset(5);
    for (int step = 0; step < 20; step++) begin
      hot_base = $urandom % LineSpace;
      wait_cycles(400);
    end
    random_traffic = 1'b0;
    wait_cycles(1);
    quiesce_and_compare("after reset");

    // Invalidate after quiesce keeps the map
    invalidate = 1'b1;
    @(negedge clk);
    invalidate = 1'b0;
    random_traffic = 1'b1;
    issue_percent = 60;
    for (int step = 0; step < 20; step++) begin
      hot_base = $urandom % LineSpace;
      wait_cycles(400);
    end
    random_traffic = 1'b0;
    wait_cycles(1);
    quiesce_and_compare("after invalidate");
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    cfg = '0;
    cfg.map_base = MapBase;
    cfg.axi_retry_limit = 8'(DefaultAxiRetryLimit);
    fatal_count = 0;
    failed_results = 0;
    invalidate = 1'b0;
    quiesce = 1'b0;
    cycle = 0;
    errors = 0;
    random_traffic = 1'b0;
    issue_percent = 30;
    rsp_ready_percent = 80;
    change_ready_percent = 80;
    axi_ready_percent = 70;
    read_latency_min = 60;
    read_latency_max = 300;
    slow_write_armed = 0;
    read_error_percent = 0;
    write_error_percent = 0;
    err_ready_percent = 80;
    owed_error_count = 0;
    read_errors = 0;
    write_errors = 0;
    checked_errors = 0;
    rresp = 2'b00;
    bresp = 2'b00;
    hot_base = 0;
    min_results = 100;
    directed_sent = 0;
    for (int p = 0; p < MapPorts; p++) next_ctx[p] = '0;
    ref_from_dram();

    apply_reset(10);
    case (test_name)
      "directed": test_directed();
      "random": test_random();
      "two_writebacks": test_two_writebacks();
      "newest_copy": test_newest_copy();
      "fill_over_write": test_fill_over_write();
      "replay_order": test_replay_order();
      "busy_line": test_busy_line();
      "host_wait": test_host_wait();
      "host_way": test_host_way();
      "host_writeback": test_host_writeback();
      "errors": test_errors();
      "axi_transient": test_axi_transient();
      "axi_fatal": test_axi_fatal();
      "axi_rewrite": test_axi_rewrite();
      default: fail({"unknown test ", test_name});
    endcase

    drain();
    $display(
        "checked %0d results, %0d changes, %0d DRAM entries, %0d error records; %0d AXI reads, %0d AXI writes",
        checked_results, checked_changes, checked_lines, checked_errors, read_count, write_count);
    if (latency_count > 0)
      $display("mean result latency over all operations: %0d cycles", latency_sum / latency_count);
    $display("misses that waited for a way in a full set: %0d", set_full_waits);
    $display("set state rows forwarded from the last write: %0d, from the one before: %0d",
             forwarded_last, forwarded_older);
    if (test_name == "random" && (forwarded_last == 0 || forwarded_older == 0))
      fail("set state forwarding not exercised");
    if (checked_results < min_results || checked_results < directed_sent || checked_lines == 0)
      fail("too few checks ran");
    if (owed_change_count != 0) fail("changes missing");
    if (owed_error_count != 0) fail($sformatf("%0d error records missing", owed_error_count));
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
