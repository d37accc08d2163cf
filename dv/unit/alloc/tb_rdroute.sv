// Unit testbench of the read router

`timescale 1ns / 1ps

module tb_rdroute;
  import aqf_pkg::*;

  localparam int unsigned Reads = 4000;
  localparam int unsigned Watchdog = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  logic lookup_valid = 0, lookup_ready;
  map_req_t lookup;
  logic map_req_valid, map_req_ready = 0;
  map_req_t map_req;
  logic map_rsp_valid = 0, map_rsp_ready;
  map_rsp_t map_rsp;
  logic pend_lookup_valid, pend_lookup_ready = 0;
  pending_lookup_t pend_lookup;
  logic pend_result_valid = 0, pend_result_ready;
  pending_result_t pend_result;
  logic die_req_valid, die_req_ready = 0;
  die_req_t die_req;
  logic die_cpl_valid = 0, die_cpl_ready;
  die_cpl_t die_cpl;
  logic buf_cmd_valid, buf_cmd_ready = 0;
  buf_cmd_t buf_cmd;
  logic buf_done_valid = 0, buf_done_ready;
  buf_rsp_t buf_done;
  logic unit_done_valid, unit_done_ready = 0;
  unit_done_t unit_done;
  logic fence_flip = 0, fence_drained;
  logic drain_flip = 0, drain_done;

  aqf_rdroute u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .lookup_valid_i     (lookup_valid),
      .lookup_ready_o     (lookup_ready),
      .lookup_i           (lookup),
      .map_req_valid_o    (map_req_valid),
      .map_req_ready_i    (map_req_ready),
      .map_req_o          (map_req),
      .map_rsp_valid_i    (map_rsp_valid),
      .map_rsp_ready_o    (map_rsp_ready),
      .map_rsp_i          (map_rsp),
      .pend_lookup_valid_o(pend_lookup_valid),
      .pend_lookup_ready_i(pend_lookup_ready),
      .pend_lookup_o      (pend_lookup),
      .pend_result_valid_i(pend_result_valid),
      .pend_result_ready_o(pend_result_ready),
      .pend_result_i      (pend_result),
      .die_req_valid_o    (die_req_valid),
      .die_req_ready_i    (die_req_ready),
      .die_req_o          (die_req),
      .die_cpl_valid_i    (die_cpl_valid),
      .die_cpl_ready_o    (die_cpl_ready),
      .die_cpl_i          (die_cpl),
      .buf_cmd_valid_o    (buf_cmd_valid),
      .buf_cmd_ready_i    (buf_cmd_ready),
      .buf_cmd_o          (buf_cmd),
      .buf_done_valid_i   (buf_done_valid),
      .buf_done_ready_o   (buf_done_ready),
      .buf_done_i         (buf_done),
      .unit_done_valid_o  (unit_done_valid),
      .unit_done_ready_i  (unit_done_ready),
      .unit_done_o        (unit_done),
      .fence_flip_i       (fence_flip),
      .fence_drained_o    (fence_drained),
      .drain_flip_i       (drain_flip),
      .drain_done_o       (drain_done)
  );

  int unsigned errors = 0;
  longint unsigned cycle = 0;
  int unsigned seed;
  int unsigned sent = 0;
  int unsigned done_count = 0;
  int unsigned pressure;
  unit_status_e expected[host_dest_t];
  map_entry_t entry_of[host_dest_t];
  bit failed_of[host_dest_t];
  longint unsigned taken_at[host_dest_t];
  map_rsp_t map_queue[$];
  map_ctx_t held_ctx;
  bit held = 0;
  host_dest_t lookups[$];
  longint unsigned lookup_at[$];
  host_dest_t zero_q[$];
  host_dest_t copy_q[$];
  host_dest_t flash_q[$];
  read_place_t place_of[host_dest_t];  // flash reads only
  int in_flight = 0;
  longint unsigned flip_at = 0;
  bit flip_wait = 0;
  host_dest_t flip_reads[$];
  bit drain_wait = 0;
  host_dest_t drain_reads[$];
  int unsigned drains = 0;
  host_dest_t before_flip[host_dest_t];

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  task automatic fail(string msg);
    errors++;
    if (errors < 20) $display("[%0d] ERROR %s", cycle, msg);
  endtask

  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      // Lookups on their way to the map engine, stamped with the epoch
      if (map_req_valid != lookup_valid) fail("lookup valid not passed through");
      if (held && map_req_valid && map_req.ctx != held_ctx) fail("stamp changed while offered");
      held = map_req_valid && !map_req_ready;
      held_ctx = map_req.ctx;
      if (lookup_valid && lookup_ready) begin
        automatic host_dest_t dest = host_dest_t'(lookup.ctx);
        if (!map_req_ready) fail("lookup taken while the map engine was not ready");
        if (map_req.lpn != lookup.lpn || host_dest_t'(map_req.ctx) != dest)
          fail("lookup fields changed on the way");
        before_flip[dest] = dest;
        map_queue.push_back('{ctx: map_req.ctx, lpn: '0, old_entry: entry_of[dest], applied: 1'b0,
                            failed: failed_of[dest]});
        lookup_valid <= 0;
      end else if (!lookup_valid && sent < Reads && chance(60)) begin
        automatic host_dest_t dest = host_dest_t'(sent);
        automatic int kind = $urandom % 10;
        automatic map_entry_t entry;
        if (kind == 0) entry = MapUnmapped;
        else if (kind == 1) entry = MapLost;
        else if (kind == 2) entry = 32'h8000_0000 | $urandom;
        // A lookup that failed after a fatal AXI error
        else if (kind == 3) entry = MapLost;
        else entry = pua_to_entry(pua_t'($urandom));
        entry_of[dest] = entry;
        failed_of[dest] = (kind == 3);
        expected[dest] = (kind == 0) ? UnitUnmapped : (kind <= 2) ? UnitUncorrectable :
            (kind == 3) ? UnitInternalError : UnitOk;
        lookup_valid <= 1;
        lookup <= '{op: MapLookup, lpn: lpn_t'($urandom), new_entry: '0, expected: '0,
                    ctx: map_ctx_t'(dest)};
        sent++;
      end
      map_req_ready <= (map_queue.size() < 16) && !chance(pressure);

      // Map results
      if (map_rsp_valid && map_rsp_ready) begin
        automatic host_dest_t dest = host_dest_t'(map_rsp.ctx);
        taken_at[dest] = cycle;
        if (entry_is_pua(map_rsp.old_entry)) begin
          if (!pend_lookup_valid || !pend_lookup_ready) fail("PUA taken without its lookup");
        end else begin
          before_flip.delete(dest);
        end
        map_rsp_valid <= 0;
      end else if (!map_rsp_valid && map_queue.size() > 0 && chance(60)) begin
        map_rsp_valid <= 1;
        map_rsp <= map_queue.pop_front();
      end

      if (pend_result_valid && !pend_result.hit && !die_req_valid)
        fail("miss not offered on die_req in the cycle of its answer");

      // Allocator model: answer two cycles after the lookup, hit on even PUAs
      if (pend_lookup_valid && pend_lookup_ready) begin
        if (pend_lookup.pua != entry_to_pua(entry_of[pend_lookup.dest])) fail("lookup PUA");
        lookups.push_back(pend_lookup.dest);
        lookup_at.push_back(cycle);
      end
      if (pend_result_valid && pend_result_ready) begin
        pend_result_valid <= 0;
        if (pend_result.hit) copy_q.push_back(pend_result.dest);
        else begin
          automatic pua_t pua = pend_result.pua;
          if (!die_req_valid || !die_req_ready) fail("miss taken without its read");
          if (die_req.cls != ClassHostRead || die_req.die != pua.die ||
              die_req.planes != plane_mask_t'(1 << pua.plane) || die_req.block != pua.superblock ||
              die_req.page != pua.page || die_req.unit != pua.unit || die_req.count != 1 ||
              !die_req.to_host || die_req.handle != handle_t'(pend_result.dest))
            fail("read request fields");
          flash_q.push_back(pend_result.dest);
          place_of[pend_result.dest] = '{die: pua.die, block: pua.superblock, page: pua.page};
        end
        before_flip.delete(pend_result.dest);
      end else if (!pend_result_valid && lookups.size() > 0 && cycle >= lookup_at[0] + 2) begin
        automatic host_dest_t dest = lookups.pop_front();
        void'(lookup_at.pop_front());
        pend_result_valid <= 1;
        pend_result <= '{hit: !entry_of[dest][0], pua: entry_to_pua(entry_of[dest]), dest: dest};
      end
      pend_lookup_ready <= (lookups.size() < 2) && !chance(pressure);

      // Buffer and flash models
      if (buf_cmd_valid && buf_cmd_ready) begin
        if (buf_cmd.op != BufZero) fail("router buffer command");
        zero_q.push_back(buf_cmd.dest);
      end
      if (buf_done_valid && buf_done_ready) buf_done_valid <= 0;
      else if (!buf_done_valid && chance(50)) begin
        if (zero_q.size() > 0 && (copy_q.size() == 0 || chance(50))) begin
          buf_done_valid <= 1;
          buf_done <= '{op: BufZero, dest: zero_q.pop_front(), data: '0, ctx: '0};
        end else if (copy_q.size() > 0) begin
          buf_done_valid <= 1;
          buf_done <= '{op: BufCopy, dest: copy_q.pop_front(), data: '0, ctx: '0};
        end
      end
      if (die_cpl_valid && die_cpl_ready) die_cpl_valid <= 0;
      else if (!die_cpl_valid && flash_q.size() > 0 && chance(50)) begin
        automatic host_dest_t dest = flash_q.pop_front();
        automatic bit bad = chance(10);
        if (bad) expected[dest] = UnitUncorrectable;
        die_cpl_valid <= 1;
        die_cpl <= '{
            cls: ClassHostRead,
            die: place_of[dest].die,
            ctx: die_ctx_t'(dest),
            status: bad ? FlashUncorrectable : FlashPass,
            fail_planes: '0,
            lpn: '0,
            seq: '0,
            block: place_of[dest].block,
            page: place_of[dest].page
        };
      end

      // Completions
      if (unit_done_valid && unit_done_ready) begin
        done_count++;
        if (!expected.exists(unit_done.dest)) fail("completion of an unknown unit");
        else begin
          if (expected[unit_done.dest] != unit_done.status)
            fail($sformatf(
                 "unit %0d status %0d, expected %0d",
                 unit_done.dest,
                 unit_done.status,
                 expected[unit_done.dest]
                 ));
          if (unit_done.place != (place_of.exists(unit_done.dest) ? place_of[unit_done.dest] : '0))
            fail($sformatf("unit %0d read place %0h, expected %0h", unit_done.dest,
                           unit_done.place, place_of.exists(unit_done.dest) ?
                           place_of[unit_done.dest] : '0));
          expected.delete(unit_done.dest);
          place_of.delete(unit_done.dest);
        end
      end

      // Read fence: drained only once every read counted before the flip has left
      fence_flip <= 0;
      if (!flip_wait && chance(1)) begin
        fence_flip <= 1;
        flip_wait = 1;
        flip_reads.delete();
        foreach (before_flip[d]) flip_reads.push_back(d);
      end else if (flip_wait && !fence_flip && fence_drained) begin
        flip_wait = 0;
        foreach (flip_reads[i]) begin
          if (before_flip.exists(flip_reads[i]))
            fail($sformatf("fence drained with read %0d still before its die queue", flip_reads[i]
                 ));
        end
      end

      // Lookup drain, checked the same way and flipped on its own
      drain_flip <= 0;
      if (!drain_wait && chance(2)) begin
        drain_flip <= 1;
        drain_wait = 1;
        drain_reads.delete();
        foreach (before_flip[d]) drain_reads.push_back(d);
      end else if (drain_wait && !drain_flip && drain_done) begin
        drain_wait = 0;
        drains++;
        foreach (drain_reads[i]) begin
          if (before_flip.exists(drain_reads[i]))
            fail($sformatf("drain done with read %0d still before its lookup answer",
                           drain_reads[i]));
        end
      end

      die_req_ready   <= !chance(pressure);
      buf_cmd_ready   <= !chance(pressure);
      unit_done_ready <= !chance(pressure);
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    pressure = 30;
    repeat (3) @(posedge clk);
    rst_n <= 1;
    wait (sent >= Reads && expected.size() == 0);
    repeat (10) @(posedge clk);
    if (!fence_drained && !fence_flip) fail("fence not drained at the end");
    if (!drain_done && !drain_flip) fail("drain not done at the end");
    if (drains == 0) fail("no drain completed");
    $display("reads %0d completions %0d", sent, done_count);
    if (errors == 0 && done_count == Reads) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    while (cycle < Watchdog) @(posedge clk);
    $display("watchdog, %0d completions missing", expected.size());
    $display("TEST FAILED");
    $finish;
  end

endmodule
