// Program fails after a fatal AXI error, with the free list empty or with
// several failed blocks to handle

`ifndef AQF_VARIANT_C

localparam longint FatalFillSpan = 10_000;
localparam longint FatalFailingLpn = 10_800;
localparam int FatalFillRounds = 2000;
localparam int FatalFillBatch = 16;
localparam int FatalFillRead = 40;
localparam int FatalFillProgram = 300;
localparam int FatalFillErase = 600;
localparam int FatalSlowProgram = 30_000;
localparam int FatalPadWait = 10_000;
localparam longint FatalSettleBound = 400_000;
localparam int FatalStreamGc = 2;

// Host read units against the newest write of their LPN
class fatal_data_watch extends aqf_tb_pkg::aqf_observer;
  longint token_of[longint];
  longint read_lpn[int];
  int     checked;

  virtual function void on_accept(aqf_pkg::host_cmd_t cmd, longint cycle);
    if (cmd.op == aqf_pkg::HostRead) read_lpn[int'(cmd.tag)] = longint'(cmd.lpn);
    else read_lpn.delete(int'(cmd.tag));
  endfunction

  virtual function void on_read_data(aqf_pkg::host_dest_t dest, longint token, bit is_zero,
                                     bit from_flash, logic [47:0] spare_seq,
                                     logic [31:0] spare_lpn, longint cycle);
    longint lpn;
    longint expected;
    if (!read_lpn.exists(int'(dest.tag))) begin
      aqf_tb_pkg::tb_error($sformatf("cycle %0d: read data for tag %0d, which is no read",
                                     cycle, dest.tag));
      return;
    end
    lpn = read_lpn[int'(dest.tag)] + longint'(dest.index);
    expected = token_of.exists(lpn) ? token_of[lpn] : 0;
    if (token != expected)
      aqf_tb_pkg::tb_error($sformatf("cycle %0d: LPN %0d read token 0x%0h, expected 0x%0h (%s)",
                                     cycle, lpn, token, expected,
                                     from_flash ? "flash" : (is_zero ? "zero fill" : "buffer")));
    checked++;
  endfunction
endclass

task automatic fatal_write(fatal_data_watch data, longint lpn, int length, output int tag,
                           output longint tokens[$]);
  settle_send(aqf_pkg::HostWrite, lpn, length, tag);
  tokens.delete();
  foreach (host.last_tokens[i]) begin
    tokens.push_back(host.last_tokens[i]);
    data.token_of[lpn + i] = host.last_tokens[i];
  end
endtask

task automatic fatal_expect_reg(logic [11:0] addr, logic [31:0] expected, string name);
  logic [31:0] value;
  apb_read_value(addr, value);
  if (value != expected) error($sformatf("%s reads %0d, expected %0d", name, value, expected));
endtask

// Format with GC off and no reserve
task automatic fatal_bring_up_empty();
  int pad;
  reg_poll(aqf_tb_pkg::RegStatus, aqf_tb_pkg::StatusReady, 1'b1);
  dram.fill(0, longint'(aqf_pkg::LogicalUnits), 32'hFFFF_FFFF);
  apb.apb_write(aqf_tb_pkg::RegMapBaseLo, 32'h0);
  apb.apb_write(aqf_tb_pkg::RegMapBaseHi, 32'h0);
  pad = buffer.reserve_pad();
  if (pad < 0) error("no handle left for the pad handle");
  apb.apb_write(aqf_tb_pkg::RegPadHandle, 32'(pad));
  apb.apb_write(aqf_tb_pkg::RegGcStart, 32'd0);
  apb.apb_write(aqf_tb_pkg::RegGcStop, 32'd0);
  apb.apb_write(aqf_tb_pkg::RegReserve, 32'd0);
  fatal_expect_reg(aqf_tb_pkg::RegGcStart, 32'd0, "GC_START");
  fatal_expect_reg(aqf_tb_pkg::RegGcStop, 32'd0, "GC_STOP");
  fatal_expect_reg(aqf_tb_pkg::RegReserve, 32'd0, "RESERVE");
  apb.apb_write(aqf_tb_pkg::RegCmd, 32'd1 << aqf_tb_pkg::CmdFormat);
  reg_poll(aqf_tb_pkg::RegStatus, aqf_tb_pkg::StatusFormatBusy, 1'b0);
  apb.apb_write(aqf_tb_pkg::RegCtrl, 32'd1 << aqf_tb_pkg::CtrlEnable);
  apb.apb_write(aqf_tb_pkg::RegIrqMask, 32'h1F);
endtask

// LPNs 0 to FatalFillSpan - 1 once, then single-unit overwrites until the
// last free superblock is taken. Every write must complete ok.
task automatic fatal_fill_empty(string name, fatal_data_watch data);
  logic [31:0] free_count;
  longint tokens[$];
  int rounds = 0;
  int tag;

  aqf_tb_pkg::flash.set_timing(FatalFillRead, FatalFillProgram, FatalFillErase,
                               aqf_tb_pkg::flash.t_suspend, aqf_tb_pkg::flash.t_transfer);
  for (longint lpn = 0; lpn < FatalFillSpan; lpn += aqf_pkg::MaxCommandUnits) begin
    int length = (FatalFillSpan - lpn < aqf_pkg::MaxCommandUnits) ? int'(FatalFillSpan - lpn) :
                                                                     aqf_pkg::MaxCommandUnits;
    fatal_write(data, lpn, length, tag, tokens);
  end
  host.wait_done();

  do begin
    repeat (FatalFillBatch)
      fatal_write(data, $urandom_range(0, int'(FatalFillSpan) - 1), 1, tag, tokens);
    host.wait_done();
    apb_read_value(aqf_tb_pkg::RegFreeCount, free_count);
    rounds++;
  end while (free_count != 0 && rounds < FatalFillRounds);
  $display("%s: fill done at cycle %0d after %0d rounds of overwrites, free count %0d", name,
           cycle, rounds, free_count);
  if (free_count != 0) begin
    error($sformatf("case not reached: FREE_COUNT reads %0d after %0d rounds of overwrites",
                    free_count, rounds));
    finish_test();
  end
  if (settle_cpls.status_count[int'(aqf_pkg::CplOk)] != settle_cpls.completed)
    error($sformatf("%0d of the %0d fill writes did not complete ok",
                    settle_cpls.completed - settle_cpls.status_count[int'(aqf_pkg::CplOk)],
                    settle_cpls.completed));
endtask

// Waits up to limit cycles for one command and returns its status, or -1
task automatic fatal_wait_tag(int tag, longint limit, output int status);
  longint start = cycle;
  while (!settle_cpls.status_of.exists(tag) && cycle - start < limit) @(posedge clk);
  status = settle_cpls.status_of.exists(tag) ? settle_cpls.status_of[tag] : -1;
endtask

// First program from log entry first on that holds one of the tokens
task automatic fatal_find_program(int first, longint tokens[$], longint limit, output err_op_t hit);
  bit wanted[longint];
  int scanned = first;
  longint start = cycle;
  foreach (tokens[i]) wanted[tokens[i]] = 1'b1;
  hit = null;
  while (hit == null && cycle - start < limit) begin
    @(posedge clk);
    while (scanned < aqf_tb_pkg::flash.log.size() && hit == null) begin
      err_op_t op = aqf_tb_pkg::flash.log[scanned];
      scanned++;
      if (op.op != aqf_pkg::FlashProgram) continue;
      foreach (op.tokens[b]) if (wanted.exists(op.tokens[b])) hit = op;
    end
  end
endtask

// Planes of a program that hold one of the tokens
function automatic aqf_pkg::plane_mask_t fatal_planes_of(err_op_t op, longint tokens[$]);
  bit wanted[longint];
  aqf_pkg::plane_mask_t planes = '0;
  foreach (tokens[i]) wanted[tokens[i]] = 1'b1;
  foreach (op.tokens[b]) begin
    int page_offset;
    int plane;
    int unit;
    if (!wanted.exists(op.tokens[b])) continue;
    aqf_tb_pkg::program_unit_place(op.planes, b, page_offset, plane, unit);
    planes[plane] = 1'b1;
  end
  return planes;
endfunction

// A read of a map line never read before, answered SLVERR with
// AXI_RETRY_LIMIT 0, and the cycle at which STATUS.FATAL reads 1
task automatic fatal_raise(longint lpn, output int read_tag, output longint fatal_seen);
  logic [31:0] status;
  longint start;
  axi_set_limit(0);
  dram.error_resp = EdgeSlverr;
  dram.fail_line(1'b0, axi_line_addr(lpn), -1);
  settle_send(aqf_pkg::HostRead, lpn, 1, read_tag);
  fatal_seen = -1;
  start = cycle;
  while (fatal_seen < 0 && cycle - start < 20_000) begin
    apb_read_value(aqf_tb_pkg::RegStatus, status);
    if (status[SettleStatusFatal]) fatal_seen = cycle;
    else wait_cycles(20);
  end
  if (fatal_seen < 0) begin
    error("STATUS.FATAL never set after the SLVERR with AXI_RETRY_LIMIT 0");
    finish_test();
  end
endtask

task automatic fatal_wait_settled(longint limit, output longint settled_at);
  longint start = cycle;
  settled_at = -1;
  while (settled_at < 0 && cycle - start < limit) begin
    wait_cycles(500);
    if (settle_cpls.in_flight.num() == 0) settled_at = cycle;
  end
endtask

function automatic void fatal_check_statuses(int read_tag);
  for (int s = 0; s < 8; s++)
    if (s != int'(aqf_pkg::CplOk) && s != int'(aqf_pkg::CplInternalError) &&
        settle_cpls.status_count[s] != 0)
      error($sformatf("%0d commands completed with status %0d", settle_cpls.status_count[s], s));
  if (!settle_cpls.status_of.exists(read_tag) ||
      settle_cpls.status_of[read_tag] != int'(aqf_pkg::CplInternalError))
    error("the read of the failing line did not complete with internal error");
endfunction

// A flush over units lost after the fatal error
//
// The drive is formatted with GC_START, GC_STOP and RESERVE at 0, LPNs 0 to
// 9,999 are written once and single-unit overwrites run until FREE_COUNT
// reads 0, so the GC stream has never opened a superblock. With programs of
// 30,000 cycles, 4 units are written and a flush of them pads their program
// and issues it. A read of LPN 10,800, a line never read, is answered
// SLVERR with AXI_RETRY_LIMIT 0, and plane 0 of the program fails after the
// fatal error. The failed units find no superblock, so their data is gone,
// and the flush must complete with internal error.
task automatic test_edge_axi_fatal_flush_lost();
  fatal_data_watch data;
  longint write_lpn = $urandom_range(0, int'(FatalFillSpan) - 9);
  longint tokens[$];
  longint fatal_seen;
  longint settled_at;
  aqf_pkg::plane_mask_t write_planes;
  aqf_pkg::plane_mask_t fail_planes = aqf_pkg::plane_mask_t'(1);
  err_op_t write_op;
  int first_op;
  int write_tag;
  int flush_tag;
  int read_tag;
  int status;

  settle_cpls = new();
  add_observer(settle_cpls);
  data = new();
  add_observer(data);
  fatal_bring_up_empty();
  fatal_fill_empty("axi_fatal_flush_lost", data);

  // The write and its flush under slow programs
  wait_cycles(FatalPadWait);
  aqf_tb_pkg::flash.set_timing(FatalFillRead, FatalSlowProgram, FatalFillErase,
                               aqf_tb_pkg::flash.t_suspend, aqf_tb_pkg::flash.t_transfer);
  first_op = aqf_tb_pkg::flash.log.size();
  fatal_write(data, write_lpn, 4, write_tag, tokens);
  fatal_wait_tag(write_tag, 20_000, status);
  if (status != int'(aqf_pkg::CplOk)) begin
    error($sformatf("the write of LPNs %0d to %0d completed with status %0d", write_lpn,
                    write_lpn + 3, status));
    finish_test();
  end
  settle_send(aqf_pkg::HostFlush, write_lpn, 4, flush_tag);
  fatal_find_program(first_op, tokens, 20_000, write_op);
  if (write_op == null) begin
    error("case not reached: the flush issued no program with the write's units");
    finish_test();
  end
  write_planes = fatal_planes_of(write_op, tokens);
  $display("axi_fatal_flush_lost: LPNs %0d to %0d in the program of die %0d superblock %0d page %0d, planes %b, issued at cycle %0d",
           write_lpn, write_lpn + 3, write_op.die, write_op.block, write_op.page, write_planes,
           write_op.issue_cycle);
  if ((write_planes & fail_planes) == '0)
    error("case not reached: no unit of the write is on plane 0");
  if (!settle_cpls.in_flight.exists(flush_tag)) begin
    error("case not reached: the flush was not outstanding once its program was issued");
    finish_test();
  end

  // The fatal error while the program runs
  fatal_raise(FatalFailingLpn, read_tag, fatal_seen);
  $display("axi_fatal_flush_lost: STATUS.FATAL at cycle %0d", fatal_seen);
  if (write_op.complete_cycle != 0 || write_op.holding || write_op.finished)
    error("case not reached: the program ended before STATUS.FATAL read 1");
  aqf_tb_pkg::flash.inject_program_fail(write_op.die, write_op.block, write_op.page,
                                        fail_planes & write_op.planes);

  // The fail, then every command completes
  while (write_op.complete_cycle == 0 && cycle - fatal_seen < 3 * FatalSlowProgram) @(posedge clk);
  if (write_op.complete_cycle == 0 || write_op.status != aqf_pkg::FlashProgramFail) begin
    error("case not reached: the program did not complete with a fail");
    finish_test();
  end
  fatal_wait_settled(FatalSettleBound, settled_at);
  $display("axi_fatal_flush_lost: program fail at cycle %0d, flush status %0d at cycle %0d, %0d accepted, %0d completed, %0d in flight",
           write_op.complete_cycle,
           settle_cpls.status_of.exists(flush_tag) ? settle_cpls.status_of[flush_tag] : -1,
           settle_cpls.complete_at.exists(flush_tag) ? settle_cpls.complete_at[flush_tag] : -1,
           settle_cpls.accepted, settle_cpls.completed, settle_cpls.in_flight.num());
  if (settle_cpls.in_flight.num() != 0)
    error($sformatf("%0d accepted commands without a completion %0d cycles after the program fail",
                    settle_cpls.in_flight.num(), cycle - write_op.complete_cycle));
  if (!settle_cpls.status_of.exists(flush_tag))
    error("the flush over the lost write never completed");
  else if (settle_cpls.status_of[flush_tag] != int'(aqf_pkg::CplInternalError))
    error($sformatf("the flush over the lost write completed with status %0d, %0d cycles after the program fail, not with internal error",
                    settle_cpls.status_of[flush_tag],
                    settle_cpls.complete_at[flush_tag] - write_op.complete_cycle));
  fatal_check_statuses(read_tag);
endtask

// A program fail after the fatal error, with no superblock for its re-issue
//
// The drive is filled as in edge_axi_fatal_flush_lost, so the free list is
// empty and the GC stream has never opened a superblock. With programs of
// 30,000 cycles, 12 writes of 4 units are made, read back from the buffer,
// and a flush of the first is accepted. A read of a line never read is then
// answered SLVERR with AXI_RETRY_LIMIT 0, and every program that completes
// fails one plane until the first fail is seen. The failed units find no
// superblock, so each whose LPN was not written since must map to lost.
// Every accepted command must complete within FatalSettleBound cycles of the
// fail. The flush covers every write that completed before it was accepted,
// so it must complete with internal error if any of their units was lost.
localparam int FatalFailWrites = 12;

task automatic test_edge_axi_fatal_fail();
  fatal_data_watch data;
  aqf_tb_pkg::aqf_flash_op failed[$];
  aqf_pkg::map_entry_t entry;
  longint write_lpns[$];
  longint tokens[$];
  longint fatal_seen;
  longint fail_seen = -1;
  longint settled_at;
  longint start;
  logic [31:0] gc_units;
  logic [31:0] free_count;
  bit used[longint];
  bit flush_lost = 1'b0;
  int first_op;
  int flush_tag;
  int read_tag;
  int tag;
  int status;
  int checked = 0;
  int lost = 0;

  settle_cpls = new();
  add_observer(settle_cpls);
  data = new();
  add_observer(data);
  fatal_bring_up_empty();
  fatal_fill_empty("axi_fatal_fail", data);

  // Writes under slow programs, read back, and a flush of the first
  wait_cycles(FatalPadWait);
  aqf_tb_pkg::flash.set_timing(FatalFillRead, FatalSlowProgram, FatalFillErase,
                               aqf_tb_pkg::flash.t_suspend, aqf_tb_pkg::flash.t_transfer);
  first_op = aqf_tb_pkg::flash.log.size();
  while (write_lpns.size() < FatalFailWrites) begin
    longint lpn = longint'($urandom_range(0, int'(FatalFillSpan / 4) - 1)) * 4;
    if (used.exists(lpn)) continue;
    used[lpn] = 1'b1;
    write_lpns.push_back(lpn);
    fatal_write(data, lpn, 4, tag, tokens);
  end
  host.wait_done();
  foreach (write_lpns[i]) settle_send(aqf_pkg::HostRead, write_lpns[i], 4, tag);
  host.wait_done();
  settle_send(aqf_pkg::HostFlush, write_lpns[0], 4, flush_tag);
  start = cycle;
  while (host.queued != 0 && cycle - start < 20_000) @(posedge clk);
  if (settle_cpls.status_count[int'(aqf_pkg::CplOk)] != settle_cpls.completed)
    error("a write or read before the fatal error did not complete ok");

  // The GC stream has placed nothing and no superblock is free
  apb_read_value(aqf_tb_pkg::RegStreamUnits + 4 * FatalStreamGc, gc_units);
  apb_read_value(aqf_tb_pkg::RegFreeCount, free_count);
  $display("axi_fatal_fail: %0d units read back, STREAM_UNITS[2] %0d, free count %0d at cycle %0d",
           data.checked, gc_units, free_count, cycle);
  if (gc_units != 0 || free_count != 0)
    error("case not reached: the GC stream placed units or a superblock is free");

  fatal_raise(FatalFailingLpn, read_tag, fatal_seen);
  $display("axi_fatal_fail: STATUS.FATAL at cycle %0d, flush %s", fatal_seen,
           settle_cpls.in_flight.exists(flush_tag) ? "outstanding" : "done");
  if (!settle_cpls.in_flight.exists(flush_tag))
    error("case not reached: the flush completed before the fatal error");

  // Program fails until the first one is seen
  aqf_tb_pkg::flash.program_fail_ppm = 1_000_000;
  start = cycle;
  while (fail_seen < 0 && cycle - start < 3 * FatalSlowProgram) begin
    @(posedge clk);
    for (int i = first_op; i < aqf_tb_pkg::flash.log.size(); i++)
      if (aqf_tb_pkg::flash.log[i].op == aqf_pkg::FlashProgram &&
          aqf_tb_pkg::flash.log[i].complete_cycle != 0 &&
          aqf_tb_pkg::flash.log[i].status == aqf_pkg::FlashProgramFail)
        fail_seen = cycle;
  end
  aqf_tb_pkg::flash.program_fail_ppm = 0;
  for (int i = first_op; i < aqf_tb_pkg::flash.log.size(); i++)
    if (aqf_tb_pkg::flash.log[i].op == aqf_pkg::FlashProgram &&
        aqf_tb_pkg::flash.log[i].status == aqf_pkg::FlashProgramFail)
      failed.push_back(aqf_tb_pkg::flash.log[i]);
  $display("axi_fatal_fail: %0d programs failed by cycle %0d, flush %s", failed.size(), fail_seen,
           settle_cpls.in_flight.exists(flush_tag) ? "outstanding" : "done");
  if (fail_seen < 0) begin
    error("case not reached: no program failed after the fatal error");
    finish_test();
  end

  // Every accepted command completes, the flush included
  fatal_wait_settled(FatalSettleBound, settled_at);
  $display("axi_fatal_fail: at cycle %0d, %0d accepted, %0d completed (%0d ok, %0d internal error), %0d in flight, flush status %0d",
           cycle, settle_cpls.accepted, settle_cpls.completed, settle_cpls.status_count[0],
           settle_cpls.status_count[4], settle_cpls.in_flight.num(),
           settle_cpls.status_of.exists(flush_tag) ? settle_cpls.status_of[flush_tag] : -1);
  if (settle_cpls.in_flight.num() != 0)
    error($sformatf("%0d accepted commands without a completion %0d cycles after the program fail",
                    settle_cpls.in_flight.num(), cycle - fail_seen));
  fatal_check_statuses(read_tag);

  // Failed units not written since map to lost. The host port is closed,
  // so the map is read through MAP_* rather than by host reads.
  foreach (failed[f]) begin
    foreach (failed[f].beats[beat]) begin
      int page_offset;
      int plane;
      int unit;
      longint lpn = longint'(failed[f].beats[beat].lpn);
      aqf_tb_pkg::program_unit_place(failed[f].planes, beat, page_offset, plane, unit);
      if (!failed[f].fail_planes[plane] || lpn >= longint'(aqf_pkg::LogicalUnits)) continue;
      if (!data.token_of.exists(lpn) || data.token_of[lpn] != failed[f].tokens[beat]) continue;
      checked++;
      err_map_read(lpn, entry);
      if (entry == aqf_pkg::MapLost) begin
        lost++;
        flush_lost = 1'b1;
      end else begin
        error($sformatf("LPN %0d of a failed unit (die %0d superblock %0d page %0d) maps to 0x%0h, not lost",
                        lpn, failed[f].die, failed[f].block, failed[f].page + page_offset, entry));
      end
    end
  end
  $display("axi_fatal_fail: %0d failed units not written since, %0d of them map to lost",
           checked, lost);
  if (checked == 0) error("case not reached: no failed unit held the newest data of its LPN");
  if (settle_cpls.status_of.exists(flush_tag)) begin
    int expected = flush_lost ? int'(aqf_pkg::CplInternalError) : int'(aqf_pkg::CplOk);
    if (settle_cpls.status_of[flush_tag] != expected)
      error($sformatf("the flush completed with status %0d, expected %0d with %0s of the writes before it lost",
                      settle_cpls.status_of[flush_tag], expected, flush_lost ? "units" : "no unit"));
  end else begin
    error("the flush never completed");
  end
endtask

// Failed blocks after a fatal AXI error with free superblocks left
//
// The drive is filled as in edge_axi_fatal_full, so GC is collecting. Six
// writes, of 4 units (hot stream) and 8 units (cold stream) in turn, are
// each followed by a flush of their LPNs, which pads their program. Each
// program is held at its end. A read of a line never read is answered
// SLVERR with AXI_RETRY_LIMIT 0, and the held programs are then let go one
// at a time, FatalFailGap cycles apart, each failing the plane of the
// write's first unit. The host port closes at the fatal error, so the
// flushes are sent before it. Every accepted command must complete, a flush
// with internal error only if a write it covers (its own or an earlier one)
// lost data, each failed block must get one record of kind 1 and every
// failed block must read retired in the end.
localparam int FatalManyPairs = 6;
localparam int FatalManyBlocks = 5;
localparam int FatalFailGap = 5000;
localparam int FatalPairGap = 3000;
localparam int FatalKindProgramFail = 1;

typedef struct {
  int die;
  int plane;
  int superblock;
  int page;
  int pair;
  int records;
  longint failed_at;
  longint retired_at;
} fatal_block_t;

int fatal_kind_one[$];  // die, planes and superblock of each kind 1 record

// Failed blocks seen retired so far, and the number still in hand
task automatic fatal_sample_retired(ref fatal_block_t blocks[$], output int in_hand);
  in_hand = 0;
  foreach (blocks[k]) begin
    aqf_pkg::block_mask_t mask;
    if (blocks[k].retired_at >= 0) continue;
    err_retired(blocks[k].superblock, mask);
    if (mask[blocks[k].die * aqf_pkg::Planes + blocks[k].plane]) blocks[k].retired_at = cycle;
    else in_hand++;
  end
endtask

// Programs held at their end for the pairs not yet let go
class fatal_holder;
  int      pair_of_token[longint];
  bit      released[int];
  err_op_t held[$];
  bit      watching = 1'b1;
endclass

task automatic fatal_pop_log();
  logic [31:0] count;
  apb_read_value(ErrRegLogCount, count);
  repeat (count) begin
    logic [31:0] kind;
    logic [31:0] block;
    apb_read_value(ErrRegLogKind, kind);
    apb_read_value(ErrRegLogBlock, block);
    apb.apb_write(ErrRegLogPop, 32'd1);
    $display("errlog at cycle %0d: kind %0d die %0d planes %b superblock %0d page %0d", cycle,
             kind[3:0], kind[15:8], kind[23:16], block[15:0], block[31:16]);
    if (int'(kind[3:0]) == FatalKindProgramFail)
      fatal_kind_one.push_back((int'(kind[15:8]) << 24) | (int'(kind[23:16]) << 16) |
                               int'(block[15:0]));
  end
endtask

task automatic test_edge_axi_fatal_many_fails();
  longint span = (longint'(aqf_pkg::LogicalUnits) * 3 / 4) / 32 * 32;
  longint missing_lpn = longint'(aqf_pkg::LogicalUnits) - aqf_pkg::MapLineEntries;
  longint pair_lpn[FatalManyPairs];
  int pair_length[FatalManyPairs];
  int write_tag[FatalManyPairs];
  int flush_tag[FatalManyPairs];
  longint pair_tokens[FatalManyPairs][$];
  fatal_holder holder = new();
  fatal_block_t blocks[$];
  longint fatal_seen;
  longint settled_at;
  longint last_release = -1;
  longint start;
  logic [31:0] free_count;
  logic [31:0] gc_status;
  logic [31:0] value;
  bit used[longint];
  int victim = -1;
  int unsigned victim_valid = 0;
  int read_tag;
  int overwrites = 3000;
  int released = 0;
  int distinct = 0;
  int status;

  void'($value$plusargs("overwrites=%d", overwrites));
  settle_cpls = new();
  add_observer(settle_cpls);
  fatal_kind_one.delete();
  bring_up(1'b0);
  apb.apb_write(aqf_tb_pkg::RegIrqMask, 32'h1F);
  settle_fatal_fill("axi_fatal_many_fails", span, overwrites);
  wait_cycles(FatalPadWait);
  fatal_pop_log();

  // Every program that carries a unit of a pair not yet let go is held
  fork
    begin
      int scanned = aqf_tb_pkg::flash.log.size();
      while (holder.watching) begin
        @(posedge clk);
        while (scanned < aqf_tb_pkg::flash.log.size()) begin
          err_op_t op = aqf_tb_pkg::flash.log[scanned];
          bit ours = 1'b0;
          scanned++;
          if (op.op != aqf_pkg::FlashProgram || op.finished) continue;
          foreach (op.tokens[b])
            if (holder.pair_of_token.exists(op.tokens[b]) &&
                !holder.released.exists(holder.pair_of_token[op.tokens[b]]))
              ours = 1'b1;
          if (!ours) continue;
          op.hold_end = 1'b1;
          holder.held.push_back(op);
        end
      end
    end
  join_none

  // Writes, each followed by a flush of its LPNs
  for (int i = 0; i < FatalManyPairs; i++) begin
    longint lpn;
    pair_length[i] = (i % 2 == 0) ? 4 : 8;
    do lpn = longint'($urandom_range(0, int'(span / 8) - 1)) * 8; while (used.exists(lpn));
    used[lpn] = 1'b1;
    pair_lpn[i] = lpn;
    settle_send(aqf_pkg::HostWrite, lpn, pair_length[i], write_tag[i]);
    foreach (host.last_tokens[t]) begin
      pair_tokens[i].push_back(host.last_tokens[t]);
      holder.pair_of_token[host.last_tokens[t]] = i;
    end
    settle_send(aqf_pkg::HostFlush, lpn, pair_length[i], flush_tag[i]);
    fatal_wait_tag(write_tag[i], 200_000, status);
    if (status != int'(aqf_pkg::CplOk))
      error($sformatf("write %0d (LPN %0d, %0d units) completed with status %0d", i, lpn,
                      pair_length[i], status));
    wait_cycles(FatalPairGap);
  end
  $display("axi_fatal_many_fails: %0d writes and flushes sent by cycle %0d, %0d programs held",
           FatalManyPairs, cycle, holder.held.size());

  // The fatal error with GC holding a victim and free superblocks left
  fatal_raise(missing_lpn, read_tag, fatal_seen);
  apb_read_value(aqf_tb_pkg::RegFreeCount, free_count);
  apb_read_value(AxiRegGcStatus, gc_status);
  for (int sb = 0; sb < aqf_pkg::Superblocks; sb++) begin
    err_table_read(ErrTableState, sb, value);
    if (value[2:0] == 3'd3) victim = sb;
  end
  if (victim >= 0) read_valid_count(victim, victim_valid);
  $display("axi_fatal_many_fails: STATUS.FATAL at cycle %0d, free count %0d, GC_STATUS %0d, victim %0d with %0d valid units, %0d programs held",
           fatal_seen, free_count, gc_status, victim, victim_valid, holder.held.size());
  if (free_count == 0) error("case not reached: no superblock free at the fatal error");
  if (victim < 0) error("case not reached: GC held no victim at the fatal error");

  // Held programs let go one at a time, each with one plane failing
  start = cycle;
  while (released < FatalManyPairs && cycle - start < 40 * FatalFailGap) begin
    err_op_t op = null;
    aqf_pkg::plane_mask_t planes;
    fatal_block_t block;
    int pair = -1;
    int in_hand;
    wait_cycles(FatalFailGap);
    fatal_pop_log();
    fatal_sample_retired(blocks, in_hand);
    if (victim >= 0) read_valid_count(victim, victim_valid);
    foreach (holder.held[h]) if (op == null && holder.held[h].hold_end) op = holder.held[h];
    if (op == null) continue;
    foreach (op.tokens[b])
      if (pair < 0 && holder.pair_of_token.exists(op.tokens[b]))
        pair = holder.pair_of_token[op.tokens[b]];
    planes = fatal_planes_of(op, pair_tokens[pair]);
    for (int p = aqf_pkg::Planes - 1; p >= 0; p--) if (planes[p]) block.plane = p;
    block.die = op.die;
    block.superblock = op.block;
    block.page = op.page;
    block.pair = pair;
    block.records = 0;
    block.failed_at = cycle;
    block.retired_at = -1;
    aqf_tb_pkg::flash.inject_program_fail(op.die, op.block, op.page,
                                          aqf_pkg::plane_mask_t'(1) << block.plane);
    holder.released[pair] = 1'b1;
    op.hold_end = 1'b0;
    released++;
    last_release = cycle;
    $display("axi_fatal_many_fails: program of pair %0d let go with plane %0d failing at cycle %0d (die %0d superblock %0d page %0d), %0d failed blocks in hand, %0d valid units in the victim",
             pair, block.plane, cycle, op.die, op.block, op.page, in_hand, victim_valid);
    foreach (blocks[k])
      if (blocks[k].die == block.die && blocks[k].plane == block.plane &&
          blocks[k].superblock == block.superblock)
        block.pair = -1;
    if (block.pair >= 0) blocks.push_back(block);
  end
  holder.watching = 1'b0;
  foreach (holder.held[h]) if (holder.held[h].hold_end) holder.held[h].hold_end = 1'b0;
  distinct = blocks.size();
  $display("axi_fatal_many_fails: %0d programs let go, %0d distinct failed blocks", released,
           distinct);
  if (distinct < FatalManyBlocks)
    error($sformatf("case not reached: %0d distinct blocks failed after the fatal error, not %0d",
                    distinct, FatalManyBlocks));

  // Every accepted command completes
  start = cycle;
  settled_at = -1;
  while (settled_at < 0 && cycle - start < FatalSettleBound) begin
    int in_hand;
    wait_cycles(5000);
    fatal_pop_log();
    fatal_sample_retired(blocks, in_hand);
    if (settle_cpls.in_flight.num() == 0) settled_at = cycle;
  end
  $display("axi_fatal_many_fails: at cycle %0d, %0d accepted, %0d completed (%0d ok, %0d internal error), %0d in flight",
           cycle, settle_cpls.accepted, settle_cpls.completed, settle_cpls.status_count[0],
           settle_cpls.status_count[4], settle_cpls.in_flight.num());
  if (settle_cpls.in_flight.num() != 0)
    error($sformatf("%0d accepted commands without a completion %0d cycles after the last fail",
                    settle_cpls.in_flight.num(), cycle - last_release));
  fatal_check_statuses(read_tag);

  // Flushes by the data they cover, then one record and retirement per
  // failed block
  for (int i = 0; i < FatalManyPairs; i++) begin
    bit lost = 1'b0;
    int expected;
    for (int j = 0; j <= i; j++) begin
      for (int u = 0; u < pair_length[j]; u++) begin
        aqf_pkg::map_entry_t entry;
        err_map_read(pair_lpn[j] + u, entry);
        if (entry == aqf_pkg::MapLost) lost = 1'b1;
      end
    end
    expected = lost ? int'(aqf_pkg::CplInternalError) : int'(aqf_pkg::CplOk);
    if (!settle_cpls.status_of.exists(flush_tag[i]))
      error($sformatf("the flush of pair %0d never completed", i));
    else if (settle_cpls.status_of[flush_tag[i]] != expected)
      error($sformatf("the flush of pair %0d completed with status %0d, expected %0d", i,
                      settle_cpls.status_of[flush_tag[i]], expected));
  end
  start = cycle;
  for (int n = 0; n < SettleRetirePolls; n++) begin
    int in_hand;
    fatal_sample_retired(blocks, in_hand);
    if (in_hand == 0) break;
    wait_cycles(1000);
  end
  fatal_pop_log();
  foreach (fatal_kind_one[r]) begin
    int die = fatal_kind_one[r] >> 24;
    int planes = (fatal_kind_one[r] >> 16) & 8'hFF;
    int superblock = fatal_kind_one[r] & 16'hFFFF;
    bit known = 1'b0;
    foreach (blocks[k])
      if (blocks[k].die == die && blocks[k].superblock == superblock && planes[blocks[k].plane]) begin
        blocks[k].records++;
        known = 1'b1;
      end
    if (!known)
      error($sformatf("kind 1 record of die %0d planes %b superblock %0d, where no program was failed",
                      die, planes, superblock));
  end
  foreach (blocks[k]) begin
    $display("axi_fatal_many_fails: block of die %0d plane %0d superblock %0d failed at cycle %0d, seen retired at %0d, %0d kind 1 records",
             blocks[k].die, blocks[k].plane, blocks[k].superblock, blocks[k].failed_at,
             blocks[k].retired_at, blocks[k].records);
    if (blocks[k].records != 1)
      error($sformatf("failed block of die %0d plane %0d superblock %0d has %0d kind 1 records",
                      blocks[k].die, blocks[k].plane, blocks[k].superblock, blocks[k].records));
    if (blocks[k].retired_at < 0)
      error($sformatf("failed block of die %0d plane %0d superblock %0d not retired %0d cycles after the last fail",
                      blocks[k].die, blocks[k].plane, blocks[k].superblock, cycle - last_release));
  end
  if (victim >= 0) begin
    int victim_reads = 0;
    foreach (aqf_tb_pkg::flash.log[i])
      if (aqf_tb_pkg::flash.log[i].op == aqf_pkg::FlashRead && !aqf_tb_pkg::flash.log[i].to_host &&
          aqf_tb_pkg::flash.log[i].block == victim && aqf_tb_pkg::flash.log[i].issue_cycle > fatal_seen)
        victim_reads++;
    read_valid_count(victim, victim_valid);
    $display("axi_fatal_many_fails: victim %0d has %0d valid units at the end, %0d reads of it after the fatal error",
             victim, victim_valid, victim_reads);
  end
  apb_read_value(ErrRegLogOverflow, value);
  if (value != 0) error($sformatf("ERRLOG_OVERFLOW reads %0d, so records were lost", value));
endtask

`endif
