// Edge tests: AXI error responses, APB across reset, long flash transfers
// and flash silence before the format

localparam logic [11:0] EdgeRegGcStatus = 12'h0A0;
localparam logic [11:0] EdgeRegLogCount = 12'h100;
localparam logic [11:0] EdgeRegLogOverflow = 12'h104;
localparam logic [11:0] EdgeRegLogKind = 12'h108;
localparam logic [11:0] EdgeRegLogBlock = 12'h10C;
localparam logic [11:0] EdgeRegLogLpn = 12'h110;
localparam logic [11:0] EdgeRegLogPop = 12'h114;
localparam logic [11:0] EdgeRegWearThreshold = 12'h040;
localparam int EdgeKindMapRead = 6;
localparam int EdgeKindMapWrite = 7;
localparam int EdgeIrqLogged = 3;
localparam int EdgeIrqFormatDone = 0;
localparam int EdgeTableErase = 1;
localparam logic [1:0] EdgeSlverr = 2'b10;
localparam logic [1:0] EdgeDecerr = 2'b11;

// Error log records read so far
typedef struct {
  logic [31:0] kind;
  logic [31:0] block;
  logic [31:0] lpn;
} edge_record_t;

edge_record_t edge_records[$];

task automatic edge_read(logic [11:0] addr, output logic [31:0] value);
  apb_read_value(addr, value);
endtask

task automatic edge_read_log();
  logic [31:0] count;
  edge_read(EdgeRegLogCount, count);
  if (count > 16) error($sformatf("ERRLOG_COUNT reads %0d, above 16", count));
  repeat (count) begin
    edge_record_t record;
    edge_read(EdgeRegLogKind, record.kind);
    edge_read(EdgeRegLogBlock, record.block);
    edge_read(EdgeRegLogLpn, record.lpn);
    apb.apb_write(EdgeRegLogPop, 32'd1);
    edge_records.push_back(record);
  end
endtask

// Every injected response must be logged once as kind 6 or 7 with the
// first LPN of its line and every other field 0, and nothing else is logged
task automatic edge_match_log(string what);
  int matched[$];
  logic [31:0] overflow;
  edge_read(EdgeRegLogOverflow, overflow);
  if (overflow != 0) error($sformatf("%s: ERRLOG_OVERFLOW reads %0d", what, overflow));
  foreach (edge_records[r]) matched.push_back(0);
  foreach (dram.injected[i]) begin
    int kind = dram.injected[i].write ? EdgeKindMapWrite : EdgeKindMapRead;
    logic [31:0] lpn = 32'(dram.injected[i].addr / 4);
    bit found = 0;
    foreach (edge_records[r]) begin
      if (!matched[r] && edge_records[r].kind == 32'(kind) && edge_records[r].lpn == lpn &&
          edge_records[r].block == 0) begin
        matched[r] = 1;
        found = 1;
        break;
      end
    end
    if (!found)
      error($sformatf("%s: no error-log record of kind %0d for LPN 0x%0h (response %0d at cycle %0d)",
                      what, kind, lpn, dram.injected[i].resp, dram.injected[i].cycle));
  end
  foreach (edge_records[r])
    if (!matched[r])
      error($sformatf("%s: unexpected error-log record kind 0x%08h block 0x%08h lpn 0x%08h",
                      what, edge_records[r].kind, edge_records[r].block, edge_records[r].lpn));
  $display("%s: %0d error responses injected (%0d read, %0d write), %0d records logged", what,
           dram.injected.size(), dram.injected_count(1'b0), dram.injected_count(1'b1),
           edge_records.size());
endtask

task automatic edge_expect_irq_logged(bit expected, string what);
  logic [31:0] status;
  edge_read(aqf_tb_pkg::RegIrqStatus, status);
  if (status[EdgeIrqLogged] != expected)
    error($sformatf("%s: IRQ_STATUS.ERROR_LOGGED reads %0d", what, status[EdgeIrqLogged]));
endtask

// Waits until the model has injected that many responses, with traffic
task automatic edge_traffic_until(int injected, int limit, int span);
  int sent = 0;
  while (dram.injected.size() < injected && sent < limit) begin
    random_traffic(50, 0, span);
    sent += 50;
  end
  if (dram.injected.size() < injected)
    error($sformatf("only %0d of %0d error responses injected after %0d commands",
                    dram.injected.size(), injected, sent));
endtask

// Map DRAM errors under traffic. The span is wide against the map cache, so
// misses and write-backs are frequent.
task automatic edge_axi_error_run(int repeat_count, string what);
  int span = 8192;
  ref_start("small");
  ref_bring_up(1'b0);
  edge_records.delete();
  dram.error_repeat = repeat_count;

  // A ninth error response in a row is fatal at the reset retry limit, so
  // random picks never take one request's run past 8
  dram.error_run_cap = 8;
  rand_read_percent = 40;
  rand_write_percent = 45;
  rand_trim_percent = 10;
  edge_expect_irq_logged(1'b0, {what, " before any error"});

  // One read error, then one write error
  dram.error_resp = EdgeSlverr;
  dram.read_errors_forced = 1;
  edge_traffic_until(repeat_count, 3000, span);
  ref_drain();
  wait_cycles(200);
  edge_read_log();
  edge_expect_irq_logged(1'b1, {what, " after a read error"});
  apb.apb_write(aqf_tb_pkg::RegIrqStatus, 32'd1 << EdgeIrqLogged);
  edge_expect_irq_logged(1'b0, {what, " after the clear"});

  dram.error_resp = EdgeDecerr;
  dram.write_errors_forced = 1;
  edge_traffic_until(2 * repeat_count, 3000, span);
  ref_drain();
  wait_cycles(200);
  edge_read_log();
  edge_expect_irq_logged(1'b1, {what, " after a write error"});

  // Random errors of both kinds and both codes
  dram.error_resp = 2'b00;
  dram.read_error_percent = 4;
  dram.write_error_percent = 8;
  dram.error_budget = 12 / repeat_count;
  random_traffic(1500, 0, span);
  ref_drain();
  wait_cycles(200);
  edge_read_log();

  // Quiesce writes every dirty line back, maybe through more errors
  send_op(aqf_pkg::HostFlush, 0, 1);
  check_invariants(span);
  wait_cycles(200);
  edge_read_log();
  edge_match_log(what);
  ref_finish();
endtask

task automatic test_edge_axi_error_single();
  edge_axi_error_run(1, "edge_axi_error_single");
endtask

task automatic test_edge_axi_error_repeat();
  edge_axi_error_run(4, "edge_axi_error_repeat");
endtask

// APB across reset. No transfer may complete while the block is in reset,
// that is while rst_ni is low and up to the second edge after it rises.
// Edge 1 is the first rising edge with rst_ni high.
longint edge_release_cycle;
bit edge_reset_seen;

task automatic edge_watch_apb();
  fork
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        edge_reset_seen = 1;
      end else if (edge_reset_seen) begin
        edge_reset_seen = 0;
        edge_release_cycle = cycle;
      end
      if (psel && penable && pready && (!rst_n || edge_reset_seen || cycle - edge_release_cycle < 2))
        error($sformatf("APB transfer to 0x%03h completed %s", paddr,
                        !rst_n ? "in reset" : $sformatf("at edge %0d after reset",
                                                        cycle - edge_release_cycle + 1)));
    end
  join_none
endtask

// One transfer whose setup phase is sampled at the given edge after rst_ni
// rises. A setup edge of -n puts it n edges before the rise, in reset.
task automatic edge_apb_across_reset(int setup_edge, bit write, logic [11:0] addr,
                                     logic [31:0] wdata, logic [31:0] expected, string what);
  localparam int ResetEdges = 6;
  logic [31:0] rdata;
  bit slverr;
  int setup_global;
  longint done_edge;

  // Edges from the fall of rst_ni: 1 to ResetEdges in reset, then edge 1
  setup_global = (setup_edge < 0) ? ResetEdges + setup_edge + 1 : ResetEdges + setup_edge;
  @(negedge clk);
  rst_n = 1'b0;
  notify_reset();
  fork
    begin
      repeat (setup_global - 2) @(posedge clk);
      apb.transfer(write, addr, wdata, rdata, slverr);
    end
    begin
      repeat (ResetEdges) @(posedge clk);
      @(negedge clk);
      rst_n = 1'b1;
    end
  join
  done_edge = apb.last_done_cycle - edge_release_cycle + 1;
  $display("%s: setup at edge %0d, %0d wait states, pready at edge %0d", what, setup_edge,
           apb.last_wait_states, done_edge);
  if (slverr) error($sformatf("%s: pslverr", what));
  if (!write && rdata !== expected)
    error($sformatf("%s: read 0x%08h, expected 0x%08h", what, rdata, expected));
  if (done_edge < 3) error($sformatf("%s: completed at edge %0d, in reset", what, done_edge));
  if (setup_edge >= 3 && apb.last_wait_states != 0)
    error($sformatf("%s: %0d wait states out of reset", what, apb.last_wait_states));
  if (setup_edge < 3 && done_edge > 8)
    error($sformatf("%s: held transfer served only at edge %0d", what, done_edge));
endtask

task automatic test_edge_apb_reset();
  edge_watch_apb();
  ref_start("small");
  ref_bring_up(1'b0);
  random_traffic(100, 0, 1024);

  // Reads with the setup phase in reset, in the synchronizer and just after
  edge_apb_across_reset(-3, 1'b0, RegId, 0, RefIdValue, "ID read, setup in reset");
  edge_apb_across_reset(1, 1'b0, RegId, 0, RefIdValue, "ID read, setup at edge 1");
  edge_apb_across_reset(2, 1'b0, aqf_tb_pkg::RegGcStart, 0, 8, "GC_START read, setup at edge 2");
  edge_apb_across_reset(3, 1'b0, RegId, 0, RefIdValue, "ID read in the first cycle out");

  // Writes that must take effect
  edge_apb_across_reset(-2, 1'b1, aqf_tb_pkg::RegGcStart, 9, 0, "GC_START write, setup in reset");
  regs_expect(aqf_tb_pkg::RegGcStart, 9, "GC_START written in reset");
  edge_apb_across_reset(2, 1'b1, aqf_tb_pkg::RegGcStop, 13, 0, "GC_STOP write, setup at edge 2");
  regs_expect(aqf_tb_pkg::RegGcStop, 13, "GC_STOP written at edge 2");
  regs_expect(aqf_tb_pkg::RegGcStart, 8, "GC_START back at reset");
  edge_apb_across_reset(3, 1'b1, aqf_tb_pkg::RegReserve, 5, 0,
                        "RESERVE write in the first cycle out");
  regs_expect(aqf_tb_pkg::RegReserve, 5, "RESERVE written in the first cycle out");
  regs_expect(aqf_tb_pkg::RegGcStop, 12, "GC_STOP back at reset");

  // Reset in mid-traffic with a transfer in reset, then bring-up and traffic
  ref_model.format();
  bring_up(1'b0);
  random_traffic(150, 0, 1024);
  edge_apb_across_reset(-1, 1'b1, aqf_tb_pkg::RegPadTimeout, 1000, 0,
                        "PAD_TIMEOUT write, setup in reset under traffic");
  regs_expect(aqf_tb_pkg::RegPadTimeout, 1000, "PAD_TIMEOUT written in reset");
  regs_expect(aqf_tb_pkg::RegReserve, 4, "RESERVE back at reset");
  ref_model.format();
  bring_up(1'b1);
  random_traffic(300, 0, 1024);
  send_op(aqf_pkg::HostFlush, 0, 1);
  check_invariants(1024);
  ref_finish();
endtask

// Program data transfers longer than tR, with host reads and programs on
// every channel. Reads must complete with the right data. The read wait at
// the die is measured from the enqueue, or the previous host read issue at
// that die, to the issue, and reported.
task automatic test_edge_txfer_reads();
  int span = 3000;
  int commands = 3000;
  int ops_base;
  int program_bus;
  longint waits[$];
  longint nand_times[$];
  longint last_issue[int];
  longint enqueues[int][$];
  longint sorted[$];
  int index;

  ref_start("small");
  ref_bring_up(1'b0);
  program_bus = aqf_pkg::UnitsPerProgram * aqf_tb_pkg::flash.t_transfer;
  $display("edge_txfer_reads: tR %0d, transfer %0d a unit, %0d cycles for a program's data",
           aqf_tb_pkg::flash.t_read, aqf_tb_pkg::flash.t_transfer, program_bus);
  if (program_bus <= aqf_tb_pkg::flash.t_read)
    error("the program data transfer is not longer than tR; set +txfer");
  fill_range(span, 8);
  host.wait_done();
  ops_base = aqf_tb_pkg::flash.log.size();
  probes.latency.delete();

  for (int i = 0; i < commands; i++) begin
    int pick = $urandom_range(0, 99);
    int lpn = $urandom_range(0, span - 4);
    if (pick < 45) send_op(aqf_pkg::HostRead, lpn, $urandom_range(1, 4));
    else send_op(aqf_pkg::HostWrite, lpn, $urandom_range(1, 4));
  end
  ref_drain();
  foreach (probes.latency[p])
    enqueues[int'(probes.latency[p].tag) * 32 + int'(probes.latency[p].index)].push_back(
        probes.latency[p].enqueue_cycle);

  for (int i = ops_base; i < aqf_tb_pkg::flash.log.size(); i++) begin
    aqf_tb_pkg::aqf_flash_op op = aqf_tb_pkg::flash.log[i];
    int key;
    longint enqueue = -1;
    longint oldest;
    if (op.op != aqf_pkg::FlashRead || !op.to_host) continue;
    key = int'(op.dest.tag) * 32 + int'(op.dest.index);
    if (enqueues.exists(key))
      while (enqueues[key].size() != 0 && enqueues[key][0] <= op.issue_cycle)
        enqueue = enqueues[key].pop_front();
    if (enqueue < 0) begin
      error($sformatf("host read to tag %0d unit %0d has no enqueue record", op.dest.tag,
                      op.dest.index));
      continue;
    end
    oldest = enqueue;
    if (last_issue.exists(op.die) && last_issue[op.die] > oldest) oldest = last_issue[op.die];
    last_issue[op.die] = op.issue_cycle;
    waits.push_back(op.issue_cycle - oldest);
    if (op.complete_cycle > 0) nand_times.push_back(op.complete_cycle - op.issue_cycle);
  end

  sorted = waits;
  sorted.sort();
  index = (sorted.size() * 9999 + 9999) / 10000 - 1;
  $display("edge_txfer_reads: %0d host reads at NAND, wait at the die %s, 99.99th percentile %0d",
           waits.size(), stats_text(waits), sorted.size() > 0 ? sorted[index] : 0);
  $display("edge_txfer_reads: host read issue to completion %s", stats_text(nand_times));
  $display("edge_txfer_reads: reference bound suspend latency plus tR is %0d cycles (not checked)",
           aqf_tb_pkg::flash.t_suspend + aqf_tb_pkg::flash.t_read);
  if (waits.size() < commands / 10) error("too few host reads reached NAND");
  send_op(aqf_pkg::HostFlush, 0, 1);
  check_invariants(span);
  ref_finish();
endtask

// Flash headers seen, with the firmware steps around them
longint edge_format_write_cycle;
longint edge_format_done_cycle;
longint edge_enable_cycle;
bit edge_erase_format;
int edge_headers_before_format;
int edge_erases_in_format;

task automatic edge_watch_flash();
  fork
    forever begin
      @(posedge clk);
      if (!rst_n) continue;
      for (int c = 0; c < aqf_pkg::Channels; c++) begin
        if (fcmd_valid[c] && fcmd_ready[c] && fcmd[c].header) begin
          aqf_pkg::flash_op_e op = fcmd[c].hdr.op;
          if (edge_format_write_cycle < 0) begin
            edge_headers_before_format++;
            error($sformatf("flash %s to channel %0d die %0d block %0d before CMD.FORMAT",
                            op.name(), c, fcmd[c].hdr.die, fcmd[c].hdr.block));
          end else if (edge_format_done_cycle < 0 || edge_enable_cycle < 0) begin
            if (op == aqf_pkg::FlashErase && edge_erase_format && edge_format_done_cycle < 0)
              edge_erases_in_format++;
            else
              error($sformatf("flash %s to channel %0d die %0d block %0d %s", op.name(), c,
                              fcmd[c].hdr.die, fcmd[c].hdr.block,
                              edge_format_done_cycle < 0 ? "during the format" :
                                                           "before the host port opened"));
          end
        end
      end
    end
  join_none
endtask

// Waits with the block out of reset and not formatted, checking GC_STATUS
task automatic edge_unformatted_wait(int cycles, string what);
  logic [31:0] value;
  for (int waited = 0; waited < cycles; waited += 500) begin
    edge_read(EdgeRegGcStatus, value);
    if (value[0]) error($sformatf("%s: GC_STATUS.COLLECTING set before the format", what));
    wait_cycles(500);
  end
endtask

task automatic edge_format(bit erase);
  logic [31:0] value;
  int pad;
  edge_erase_format = erase;
  dram.fill(0, longint'(aqf_pkg::LogicalUnits), 32'hFFFF_FFFF);
  apb.apb_write(aqf_tb_pkg::RegMapBaseLo, 32'h0);
  apb.apb_write(aqf_tb_pkg::RegMapBaseHi, 32'h0);
  pad = buffer.reserve_pad();
  if (pad < 0) error("no handle left for the pad handle");
  apb.apb_write(aqf_tb_pkg::RegPadHandle, 32'(pad));
  edge_format_write_cycle = cycle;
  apb.apb_write(aqf_tb_pkg::RegCmd, (32'd1 << aqf_tb_pkg::CmdFormat) |
                                   (32'(erase) << aqf_tb_pkg::CmdErase));
  do begin
    wait_cycles(16);
    edge_read(aqf_tb_pkg::RegStatus, value);
  end while (value[aqf_tb_pkg::StatusFormatBusy]);
  edge_format_done_cycle = cycle;
  edge_enable_cycle = cycle;
  apb.apb_write(aqf_tb_pkg::RegCtrl, 32'd1 << aqf_tb_pkg::CtrlEnable);
endtask

task automatic edge_arm_format_watch();
  edge_format_write_cycle = -1;
  edge_format_done_cycle = -1;
  edge_enable_cycle = -1;
endtask

// Erase counts loaded with a spread far above the wear threshold, and the
// free count at 0 below GC_START: neither may start GC before the format
task automatic edge_load_erase_counts();
  logic [31:0] data;
  for (int sb = 0; sb < aqf_pkg::Superblocks; sb++) begin
    regs_table_access(EdgeTableErase, sb, 0, 1'b1, (sb % 4 == 1) ? 32'd5000 : 32'd3, data);
  end
endtask

task automatic test_edge_no_gc_before_format();
  logic [31:0] value;
  edge_arm_format_watch();
  edge_watch_flash();
  ref_start("small");
  regs_wait_ready();

  // First power-up
  apb.apb_write(EdgeRegWearThreshold, 32'd16);
  edge_load_erase_counts();
  edge_unformatted_wait(30000, "after power-up");
  ref_model.format();
  edge_format(1'b1);
  $display("edge_no_gc_before_format: %0d erases during the first format", edge_erases_in_format);
  apb.apb_write(EdgeRegWearThreshold, 32'hFFFF);
  random_traffic(600, 0, 6000);
  ref_drain();

  // Reset with closed superblocks on flash, then a long wait unformatted
  random_traffic(100, 0, 6000);
  reset_dut(8);
  edge_arm_format_watch();
  regs_wait_ready();
  edge_read(aqf_tb_pkg::RegFreeCount, value);
  $display("edge_no_gc_before_format: free count %0d after reset", value);
  edge_unformatted_wait(30000, "after a reset in traffic");
  ref_model.format();
  edge_format(1'b1);
  $display("edge_no_gc_before_format: %0d erases during both formats", edge_erases_in_format);
  random_traffic(300, 0, 2048);
  send_op(aqf_pkg::HostFlush, 0, 1);
  check_invariants(2048);
  $display("edge_no_gc_before_format: %0d flash commands before a format", edge_headers_before_format);
  ref_finish();
endtask

// Transfers offered on every stream in reset and in the first cycles after

int edge_offers[string];
int edge_taken_in_reset[string];
int edge_taken_in_drain[string];
int edge_rise_edges = 2;
bit edge_watch_on;

// One stream half a nanosecond after a falling edge, where the next rising
// edge's handshake shows. The delay lets the block settle when rst_ni falls
// at that edge, because its ready drops with the asynchronous reset. For a block output the offer is the testbench's ready. A stream
// marked held must keep ready low until the flash channels have drained.
function automatic void edge_sample(string port, logic offer, logic answer, bit in_reset,
                                    bit draining, bit held);
  if (in_reset && offer) edge_offers[port] = edge_offers.exists(port) ? edge_offers[port] + 1 : 1;
  if (!(offer && answer)) return;
  if (in_reset) begin
    edge_taken_in_reset[port] = edge_taken_in_reset.exists(port) ? edge_taken_in_reset[port] + 1 : 1;
    if (edge_taken_in_reset[port] == 1) error($sformatf("%s: transfer taken in reset", port));
  end else if (draining && held) begin
    edge_taken_in_drain[port] = edge_taken_in_drain.exists(port) ? edge_taken_in_drain[port] + 1 : 1;
    if (edge_taken_in_drain[port] == 1)
      error($sformatf("%s: transfer taken %0d edges after reset, before the flash channels drained",
                      port, edge_rise_edges + 1));
  end
endfunction

// In reset means rst_ni low or one of the two edges after it rises, before
// the synchronizer releases the block
task automatic edge_watch_ports();
  edge_offers.delete();
  edge_taken_in_reset.delete();
  edge_taken_in_drain.delete();
  edge_rise_edges = 2;
  edge_watch_on = 1;
  fork
    while (edge_watch_on) begin
      @(posedge clk);
      if (!rst_n) edge_rise_edges = 0;
      else if (edge_rise_edges < 1000) edge_rise_edges++;
    end
    while (edge_watch_on) begin
      bit in_reset;
      bit draining;
      @(negedge clk);
      #0.5;
      in_reset = !rst_n || edge_rise_edges < 2;
      draining = !in_reset && flash_halt;
      edge_sample("host command", host_cmd_valid, host_cmd_ready, in_reset, draining, 1'b1);
      edge_sample("write handle", whandle_valid, whandle_ready, in_reset, draining, 1'b1);
      edge_sample("owned handle", alloc_valid, alloc_ready, in_reset, draining, 1'b1);
      edge_sample("buffer response", buf_rsp_valid, buf_rsp_ready, in_reset, draining, 1'b1);
      edge_sample("host completion", host_cpl_ready, host_cpl_valid, in_reset, draining, 1'b0);
      edge_sample("buffer command", buf_cmd_ready, buf_cmd_valid, in_reset, draining, 1'b0);
      for (int c = 0; c < aqf_pkg::Channels; c++) begin
        edge_sample($sformatf("flash command %0d", c), fcmd_ready[c], fcmd_valid[c], in_reset,
                    draining, 1'b0);
        edge_sample($sformatf("flash completion %0d", c), fcpl_valid[c], fcpl_ready[c],
                    in_reset, draining, 1'b0);
      end
      edge_sample("AXI AW", awready, awvalid, in_reset, draining, 1'b0);
      edge_sample("AXI W", wready, wvalid, in_reset, draining, 1'b0);
      edge_sample("AXI AR", arready, arvalid, in_reset, draining, 1'b0);
      edge_sample("AXI B", bvalid, bready, in_reset, draining, 1'b0);
      edge_sample("AXI R", rvalid, rready, in_reset, draining, 1'b0);
    end
  join_none
endtask

// A reset of the given length (2 or more edges) with every stream offered,
// and a write queued in reset that the host driver offers from the first
// edge after it. The offers end one edge before rst_ni rises, so the
// streams are quiet again when the port checks start.
task automatic edge_reset_with_offers(int cycles, string what);
  int tag;
  int waited = 0;
  int pad;
  longint accepted_before;
  longint enable_done;
  string offered_ports[$];

  offered_ports = {"host command", "write handle", "owned handle", "buffer response",
                  "host completion", "buffer command", "AXI AW", "AXI W", "AXI AR"};
  for (int c = 0; c < aqf_pkg::Channels; c++)
    offered_ports.push_back($sformatf("flash command %0d", c));
  edge_watch_ports();
  @(negedge clk);
  rst_n = 1'b0;
  notify_reset();
  aqf_tb_pkg::offer_in_reset = 1'b1;

  // The models drop their state at the first edge in reset
  @(posedge clk);
  @(negedge clk);
  send_cmd(aqf_pkg::HostWrite, 7, 3, tag);
  accepted_before = ref_model.accepted;
  repeat (cycles - 2) @(negedge clk);
  aqf_tb_pkg::offer_in_reset = 1'b0;
  @(negedge clk);
  rst_n = 1'b1;

  // Nothing is taken on the held streams until the channels drain
  while (flash_halt && waited < 400000) begin
    wait_cycles(10);
    waited += 10;
  end
  if (flash_halt) error($sformatf("%s: flash_halt_o still high %0d cycles after reset", what, waited));
  edge_watch_on = 0;
  foreach (offered_ports[i])
    if (!edge_offers.exists(offered_ports[i]))
      error($sformatf("%s: no offer reached %s in reset", what, offered_ports[i]));
  foreach (edge_offers[port])
    $display("%s: %s offered on %0d edges in reset, taken %0d, taken before the drain %0d", what,
             port, edge_offers[port],
             edge_taken_in_reset.exists(port) ? edge_taken_in_reset[port] : 0,
             edge_taken_in_drain.exists(port) ? edge_taken_in_drain[port] : 0);

  // The write waits through the format and is taken once the port opens
  reg_poll(aqf_tb_pkg::RegStatus, aqf_tb_pkg::StatusReady, 1'b1);
  ref_model.format();
  dram.fill(0, longint'(aqf_pkg::LogicalUnits), 32'hFFFF_FFFF);
  pad = buffer.reserve_pad();
  apb.apb_write(aqf_tb_pkg::RegPadHandle, 32'(pad));
  apb.apb_write(aqf_tb_pkg::RegCmd,
                (32'd1 << aqf_tb_pkg::CmdFormat) | (32'd1 << aqf_tb_pkg::CmdErase));
  reg_poll(aqf_tb_pkg::RegStatus, aqf_tb_pkg::StatusFormatBusy, 1'b0);
  if (ref_model.accepted != accepted_before)
    error($sformatf("%s: the write offered since reset was taken before CTRL.ENABLE", what));
  apb.apb_write(aqf_tb_pkg::RegCtrl, 32'd1 << aqf_tb_pkg::CtrlEnable);
  enable_done = apb.last_done_cycle;
  wait_tag(tag);
  if (ref_obs.accept_cycle_of[tag] < enable_done)
    error($sformatf("%s: the write offered since reset was taken at cycle %0d, CTRL.ENABLE written at %0d",
                    what, ref_obs.accept_cycle_of[tag], enable_done));
  $display("%s: write offered since reset taken %0d cycles after the CTRL.ENABLE write", what,
           ref_obs.accept_cycle_of[tag] - enable_done);
endtask

// Resets of 3,000 and 2 cycles in traffic, each with programs running and a
// map read outstanding. The long one lets the programs end in reset, so
// their completions are offered to the block while it is held.
task automatic test_edge_reset_offers();
  int cycles[2] = '{3000, 2};
  ref_start("small");
  ref_bring_up(1'b1);

  foreach (cycles[round]) begin
    int waited = 0;
    bit completion_offered = 0;
    string what = $sformatf("reset of %0d cycles", cycles[round]);
    random_traffic(200, 0, 2048);
    while (waited < 100000 && !(count_programs_open(cycle) > 0 &&
                                axi_read_requests > axi_read_responses && host.outstanding() > 0)) begin
      wait_cycles(1);
      waited++;
    end
    if (waited >= 100000) error($sformatf("%s: no program and map read outstanding together", what));
    $display("%s at cycle %0d, %0d commands and %0d programs outstanding", what, cycle,
             host.outstanding(), count_programs_open(cycle));
    edge_reset_with_offers(cycles[round], what);
    for (int c = 0; c < aqf_pkg::Channels; c++)
      if (edge_offers.exists($sformatf("flash completion %0d", c))) completion_offered = 1;
    if (round == 0 && !completion_offered)
      error($sformatf("%s: no flash completion was offered in reset", what));

    random_traffic(200, 0, 2048);
    ref_drain();
    send_op(aqf_pkg::HostFlush, 0, 1);
    ref_drain();
  end
  check_invariants(2048);
  ref_finish();
endtask
