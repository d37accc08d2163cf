// Host-read enqueue and die wait while GC holds the die scheduler busy

`ifndef AQF_VARIANT_C
localparam int EnqueueWriteBacklog = 24;
localparam int EnqueuePrefillWrites = 9000;
localparam int EnqueueLookback = 4000;

// The writer's state sits here, because a forked block may hold its own
// copy of a task's local that it only reads
bit enqueue_writes_stop;
int enqueue_reads_busy;

// First cycle each tag's host read was offered at the enqueue handshake,
// so that a late enqueue shows whether the die scheduler held it back
longint enqueue_offer_cycle[int];

typedef struct {
  int     tag;
  longint lpn;
  longint accept;
  longint map_request;
  longint map_data;
  longint from;
  longint offer;
  longint enqueue;
  longint issue;
} enqueue_read_t;

function automatic longint percentile_9999(longint values[$]);
  longint sorted[$] = values;
  int index;
  if (sorted.size() == 0) return 0;
  sorted.sort();
  index = (sorted.size() * 9999 + 9999) / 10000 - 1;
  return sorted[index];
endfunction

// Did the read reach its die while a program or erase there was running
// with all 4 suspends spent, and wait for it to end?
function automatic bit met_fourth_suspend(int read_index, longint arrival);
  aqf_tb_pkg::aqf_flash_op read = aqf_tb_pkg::flash.log[read_index];
  for (int j = read_index - 1; j >= 0 && j >= read_index - EnqueueLookback; j--) begin
    aqf_tb_pkg::aqf_flash_op other = aqf_tb_pkg::flash.log[j];
    if (other.die != read.die || other.op == aqf_pkg::FlashRead) continue;
    return other.suspends >= 4 && other.issue_cycle <= arrival && other.end_cycle >= arrival &&
        read.issue_cycle >= other.end_cycle;
  end
  return 1'b0;
endfunction

// Where the read missed the map, its reference cycle moves to the last
// answer to a read of its map line before the enqueue. A read that joined a
// line fetch already in flight at its acceptance is given that fetch's
// whole round trip from its acceptance, because it can be answered only
// after the fetch's own operation.
function automatic void enqueue_map_reference(ref enqueue_read_t read);
  longint last = read.enqueue >= 0 ? read.enqueue : cycle;
  longint line = read.lpn * 4 / 32;
  foreach (dram.read_log[r])
    if (dram.read_log[r].addr / 32 == line && dram.read_log[r].done >= read.accept &&
        dram.read_log[r].done <= last) begin
      read.map_request = dram.read_log[r].start;
      read.map_data = dram.read_log[r].done;
      read.from = dram.read_log[r].start < read.accept ?
          read.accept + dram.read_log[r].done - dram.read_log[r].start : dram.read_log[r].done;
    end
  dram.read_log.delete();
  dram.write_sent.delete();
  dram.write_log.delete();
endfunction

task automatic enqueue_start_offer_monitor();
  fork
    forever begin
      @(posedge clk);
      if (rst_n && tb_top.dut.u_core.die_req_valid[0] &&
          tb_top.dut.u_core.die_req[0].cls == aqf_pkg::ClassHostRead &&
          tb_top.dut.u_core.die_req[0].to_host) begin
        aqf_pkg::host_dest_t dest;
        dest = aqf_pkg::host_dest_t'(
            tb_top.dut.u_core.die_req[0].ctx[$bits(aqf_pkg::host_dest_t)-1:0]);
        if (dest.index == 0 && !enqueue_offer_cycle.exists(int'(dest.tag)))
          enqueue_offer_cycle[int'(dest.tag)] = cycle;
      end
    end
  join_none
endtask

// Single-unit writes kept up to the backlog, beside the one host read
task automatic enqueue_start_writes();
  enqueue_writes_stop = 0;
  fork
    while (!enqueue_writes_stop) begin
      if (host.outstanding() - enqueue_reads_busy < EnqueueWriteBacklog)
        send_op(aqf_pkg::HostWrite, $urandom_range(0, GcSpan - 1), 1);
      else @(posedge clk);
    end
  join_none
endtask

// Host reads one at a time among steady random writes, with GC collecting.
// tR 200, tPROG 3,000, tBERS 10,000, suspend 50 cycles. The enqueue wait
// runs from a read's reference cycle to its host-read enqueue, and the die
// wait from the same cycle to the issue of its NAND read.
task automatic test_read_enqueue_gc();
  longint run_cycles = 2500000;
  longint phase_start;
  longint enqueue_bound = LatencyGcTarget;
  longint die_bound;
  longint enqueue_waits[$];
  longint die_waits[$];
  longint fourth_waits[$];
  longint miss_extras[$];
  enqueue_read_t reads[$];
  int enqueue_over = 0;
  int die_over = 0;
  int misses = 0;
  int without_nand = 0;

  void'($value$plusargs("run_cycles=%d", run_cycles));
  gc_start_test("small");

  // Prefill at a short tPROG
  aqf_tb_pkg::flash.set_timing(200, 300, 10000, 50, aqf_tb_pkg::flash.t_transfer);
  random_writes(EnqueuePrefillWrites, GcSpan);
  host.wait_done();
  $display("read_enqueue_gc: prefill of %0d writes done at cycle %0d", EnqueuePrefillWrites,
           cycle);

  aqf_tb_pkg::flash.set_timing(200, 3000, 10000, 50, aqf_tb_pkg::flash.t_transfer);
  die_bound = aqf_tb_pkg::flash.t_suspend + aqf_tb_pkg::flash.t_read + LatencyGcTarget;
  dram.keep_log = 1;
  dram.read_log.delete();
  dram.write_sent.delete();
  dram.write_log.delete();
  probes.latency.delete();
  enqueue_reads_busy = 0;
  enqueue_start_offer_monitor();
  enqueue_start_writes();

  phase_start = cycle;
  while (cycle < phase_start + run_cycles) begin
    enqueue_read_t read;
    longint sent_at;
    longint gap = $urandom_range(50, 400);
    int log_start = aqf_tb_pkg::flash.log.size();
    int read_index = -1;

    // One read, sent after the gap and its predecessor's completion
    read.lpn = $urandom_range(0, GcSpan - 1);
    read.map_request = -1;
    read.map_data = -1;
    read.enqueue = -1;
    read.issue = -1;
    enqueue_reads_busy = 1;
    enqueue_offer_cycle.delete();
    sent_at = cycle;
    send_cmd(aqf_pkg::HostRead, read.lpn, 1, read.tag);
    wait_tag(read.tag);
    enqueue_reads_busy = 0;
    read.accept = ref_obs.accept_cycle_of[read.tag];
    read.from = read.accept;
    read.offer = enqueue_offer_cycle.exists(read.tag) ? enqueue_offer_cycle[read.tag] : -1;

    // Enqueue of its unit, then its issue at the die
    foreach (probes.latency[p])
      if (int'(probes.latency[p].tag) == read.tag && probes.latency[p].index == 0 &&
          probes.latency[p].enqueue_cycle >= read.accept) begin
        read.enqueue = probes.latency[p].enqueue_cycle;
        break;
      end
    probes.latency.delete();
    for (int i = log_start; i < aqf_tb_pkg::flash.log.size(); i++)
      if (aqf_tb_pkg::flash.log[i].op == aqf_pkg::FlashRead && aqf_tb_pkg::flash.log[i].to_host &&
          int'(aqf_tb_pkg::flash.log[i].dest.tag) == read.tag &&
          aqf_tb_pkg::flash.log[i].dest.index == 0 &&
          aqf_tb_pkg::flash.log[i].issue_cycle >= read.accept) begin
        read_index = i;
        read.issue = aqf_tb_pkg::flash.log[i].issue_cycle;
        break;
      end

    enqueue_map_reference(read);
    if (read.enqueue < 0 && read.issue < 0) without_nand++;
    else if (read.enqueue < 0) error($sformatf("read of LPN %0d (tag %0d) issued at %0d without an enqueue",
                                               read.lpn, read.tag, read.issue));
    else if (read.issue < 0) error($sformatf("read of LPN %0d (tag %0d) enqueued at %0d never reached NAND",
                                             read.lpn, read.tag, read.enqueue));
    else begin
      // A read that joined a line fetch can be enqueued before the end of
      // the round trip it is given, so such a wait counts as 0
      longint enqueue_wait = read.enqueue > read.from ? read.enqueue - read.from : 0;
      longint die_wait = read.issue > read.from ? read.issue - read.from : 0;
      if (read.map_data >= 0) misses++;
      if (read.map_data >= 0 && read.map_request >= read.accept)
        miss_extras.push_back(read.enqueue - read.accept - (read.map_data - read.map_request));
      enqueue_waits.push_back(enqueue_wait);
      if (enqueue_wait > enqueue_bound) begin
        enqueue_over++;
        error($sformatf("read of LPN %0d (tag %0d) accepted at %0d, map data requested at %0d and returned at %0d, offered at %0d, enqueued at %0d: %0d cycles over the enqueue bound of %0d",
                        read.lpn, read.tag, read.accept, read.map_request, read.map_data,
                        read.offer, read.enqueue, enqueue_wait, enqueue_bound));
      end
      if (die_wait > die_bound && met_fourth_suspend(read_index, read.enqueue)) begin
        fourth_waits.push_back(die_wait);
      end else begin
        die_waits.push_back(die_wait);
        if (die_wait > die_bound) begin
          die_over++;
          error($sformatf("read of LPN %0d (tag %0d) accepted at %0d, map data requested at %0d and returned at %0d, issued on die %0d at %0d: %0d cycles over the die bound of %0d",
                          read.lpn, read.tag, read.accept, read.map_request, read.map_data,
                          aqf_tb_pkg::flash.log[read_index].die, read.issue, die_wait, die_bound));
        end
      end
    end
    reads.push_back(read);

    while (cycle < sent_at + gap) @(posedge clk);
  end

  enqueue_writes_stop = 1;
  host.wait_done();
  dram.keep_log = 0;
  $display("read_enqueue_gc: %0d host reads in %0d cycles from cycle %0d, %0d map misses, %0d served without NAND",
           reads.size(), cycle - phase_start, phase_start, misses, without_nand);
  $display("read_enqueue_gc: enqueue wait max %0d, 99.99th percentile %0d cycles (bound %0d), %0d reads over",
           max_of(enqueue_waits), percentile_9999(enqueue_waits), enqueue_bound, enqueue_over);
  $display("read_enqueue_gc: die wait max %0d, 99.99th percentile %0d cycles (bound %0d), %0d reads over",
           max_of(die_waits), percentile_9999(die_waits), die_bound, die_over);
  $display("read_enqueue_gc: %0d reads met an operation suspended 4 times, longest wait %0d cycles",
           fourth_waits.size(), max_of(fourth_waits));
  $display("read_enqueue_gc: %0d misses that fetched their own map data, intake to enqueue less the round trip: max %0d, 99.99th percentile %0d cycles",
           miss_extras.size(), max_of(miss_extras), percentile_9999(miss_extras));
  if (enqueue_waits.size() < reads.size() / 2)
    error($sformatf("only %0d of %0d host reads reached NAND", enqueue_waits.size(),
                    reads.size()));
  gc_finish(GcSpan);
endtask
`endif
