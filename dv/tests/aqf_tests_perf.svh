// Latency and read-rate measurements, perf build

localparam int LatencyHitTarget = 16;
localparam real ReadIntervalTarget = 48.0;
localparam real ReadHitRatio = 0.70;

// Intake to die-queue enqueue of a read sent alone. The one host-read
// enqueue the probe saw while it was in flight is taken as its own, and the
// accept cycle comes from the host port.
int probe_tag_mismatches = 0;

function automatic bit probe_latency(int tag, output longint latency);
  if (probes.latency.size() != 1) return 1'b0;
  if (int'(probes.latency[0].tag) != tag) probe_tag_mismatches++;
  latency = probes.latency[0].enqueue_cycle - ref_obs.accept_cycle_of[tag];
  return 1'b1;
endfunction

function automatic void report_probe_tags();
  if (probe_tag_mismatches != 0)
    $display("note: %0d probe records named another tag than the lone read in flight",
             probe_tag_mismatches);
endfunction

// Die of every programmed unit, by token
function automatic void index_tokens(ref int die_of[longint]);
  die_of.delete();
  foreach (aqf_tb_pkg::flash.units[key])
    if (aqf_tb_pkg::flash.units[key].programmed) begin
      aqf_pkg::pua_t pua = aqf_pkg::pua_t'(key);
      die_of[aqf_tb_pkg::flash.units[key].token] = int'(pua.die);
    end
endfunction

// Reads whose map line is cached: written and read just before
task automatic test_latency_hit();
  longint latencies[$];
  longint reads_before;
  int tags[$];
  int tag;
  ref_start("perf");
  ref_bring_up(1'b1);
  send_op(aqf_pkg::HostWrite, 0, 32);
  send_op(aqf_pkg::HostWrite, 32, 32);
  ref_drain();
  send_op(aqf_pkg::HostFlush, 0, 1);
  send_op(aqf_pkg::HostRead, 0, 32);
  send_op(aqf_pkg::HostRead, 32, 32);
  ref_drain();

  // One read at a time, spaced so none queues behind another
  reads_before = dram.reads;
  probes.latency.delete();
  for (int i = 0; i < 200; i++) begin
    send_cmd(aqf_pkg::HostRead, $urandom_range(0, 63), 1, tag);
    wait_tag(tag);
    begin
      longint latency;
      if (probe_latency(tag, latency)) latencies.push_back(latency);
      else error($sformatf("read tag %0d: %0d host-read enqueues seen, expected 1", tag,
                           probes.latency.size()));
    end
    probes.latency.delete();
    wait_cycles(20);
  end
  if (dram.reads != reads_before)
    error($sformatf("%0d map misses during the hit measurement", dram.reads - reads_before));
  $display("latency_hit: intake to die-queue enqueue on a map hit: %s cycles (target at most %0d)",
           stats_text(latencies), LatencyHitTarget);
  report_probe_tags();
  if (latencies.size() == 0 || max_of(latencies) > LatencyHitTarget)
    error($sformatf("hit latency %0d cycles misses the target of %0d", max_of(latencies),
                    LatencyHitTarget));
  ref_finish();
endtask

// Reads whose map line was evicted, each alone, then the same LPN again
// as a hit. A miss may add its AXI round trip and nothing else.
task automatic test_latency_miss();
  int cache_lines = aqf_pkg::MapSets * aqf_pkg::MapWays;
  int lines = 64;
  longint extra[$];
  longint hits[$];
  longint rtts[$];
  int not_missed = 0;
  int tag;
  ref_start("perf");
  ref_bring_up(1'b1);

  // One LPN per line, then twice the cache in other lines to evict them
  for (int i = 0; i < lines + 2 * cache_lines; i++) send_op(aqf_pkg::HostWrite, 8 * i, 1);
  ref_drain();
  send_op(aqf_pkg::HostFlush, 0, 1);
  ref_drain();
  wait_cycles(2000);

  for (int i = 0; i < lines; i++) begin
    longint reads_before = dram.reads;
    longint latency;
    probes.latency.delete();
    send_cmd(aqf_pkg::HostRead, 8 * i, 1, tag);
    wait_tag(tag);
    if (!probe_latency(tag, latency)) begin
      error($sformatf("read tag %0d: %0d host-read enqueues seen, expected 1", tag,
                      probes.latency.size()));
      continue;
    end
    if (dram.reads - reads_before != 1) begin
      not_missed++;
      continue;
    end
    rtts.push_back(dram.read_rtt[$]);
    extra.push_back(latency - dram.read_rtt[$]);

    reads_before = dram.reads;
    probes.latency.delete();
    send_cmd(aqf_pkg::HostRead, 8 * i, 1, tag);
    wait_tag(tag);
    if (probe_latency(tag, latency) && dram.reads == reads_before) hits.push_back(latency);
    wait_cycles(20);
  end
  report_probe_tags();
  $display("latency_miss: AXI round trip %s cycles", stats_text(rtts));
  $display("latency_miss: miss latency minus its round trip %s cycles", stats_text(extra));
  $display("latency_miss: hit latency in the same run %s cycles (target: miss extra at most the hit latency, at most %0d)",
           stats_text(hits), LatencyHitTarget);
  if (not_missed > lines / 10)
    error($sformatf("%0d of %0d reads did not take exactly one AXI read", not_missed, lines));
  if (extra.size() == 0 || hits.size() == 0) error("no miss or hit was measured");
  else if (max_of(extra) > max_of(hits) || max_of(extra) > LatencyHitTarget)
    error($sformatf("a miss adds %0d cycles beyond its round trip, hit latency %0d",
                    max_of(extra), max_of(hits)));
  ref_finish();
endtask

// One new 4 KiB read every 48 cycles at a 70% hit ratio, tR 1,500 cycles.
// Hot lines fit in a quarter of the cache and are read at random. Cold
// reads go once each to lines of a region written before the hot lines and
// followed by twice the cache in other lines. Cold lines are picked evenly
// over the dies, because consecutive writes share a die and would queue
// behind one another's tR.
task automatic test_read_rate();
  int reads = 2000;
  int cache_lines = aqf_pkg::MapSets * aqf_pkg::MapWays;
  int hot_lines = cache_lines / 4;
  int cold_wanted;
  int old_lines;
  int cold_lines;
  longint cold_base;
  longint unsigned cold_token[$];
  int die_of[longint];
  longint by_die[int][$];
  longint cold_pick[$];
  int next_cold = 0;
  longint start, reads_before, misses;
  int first_accept;
  real interval, hit_ratio;

  void'($value$plusargs("reads=%d", reads));
  cold_wanted = reads * 3 / 10 + 100;
  old_lines = aqf_pkg::Dies * aqf_pkg::UnitsPerProgram;
  if (old_lines < 2 * cold_wanted) old_lines = 2 * cold_wanted;
  cold_lines = old_lines + 2 * cache_lines;
  cold_base = 8 * hot_lines;
  ref_start("perf");
  aqf_tb_pkg::flash.set_timing(1500, 1500, 4000, 50, 2);
  ref_bring_up(1'b1);

  for (int j = 0; j < cold_lines; j++) begin
    send_op(aqf_pkg::HostWrite, cold_base + 8 * j, 1);
    cold_token.push_back(longint'(host.last_tokens[0]));
  end
  for (int j = 0; j < hot_lines; j++) send_op(aqf_pkg::HostWrite, 8 * j, 8);
  ref_drain();
  send_op(aqf_pkg::HostFlush, 0, 1);
  ref_drain();
  for (int j = 0; j < hot_lines; j++) send_op(aqf_pkg::HostRead, 8 * j, 8);
  ref_drain();

  // Cold lines from the old region, taken round robin over the dies
  index_tokens(die_of);
  for (int j = 0; j < old_lines; j++)
    if (die_of.exists(cold_token[j])) by_die[die_of[cold_token[j]]].push_back(cold_base + 8 * j);
  while (cold_pick.size() < cold_wanted && by_die.num() != 0) begin
    int empty[$];
    foreach (by_die[d]) begin
      if (cold_pick.size() < cold_wanted) cold_pick.push_back(by_die[d].pop_front());
      if (by_die[d].size() == 0) empty.push_back(d);
    end
    foreach (empty[i]) by_die.delete(empty[i]);
  end
  if (cold_pick.size() < cold_wanted)
    error($sformatf("only %0d of %0d cold lines found on NAND", cold_pick.size(), cold_wanted));

  reads_before = dram.reads;
  ref_model.max_in_flight = 0;
  first_accept = ref_obs.accept_log.size();
  start = cycle;
  for (int i = 0; i < reads; i++) begin
    longint lpn;
    if ($urandom_range(0, 999) < 300 && next_cold < cold_pick.size()) lpn = cold_pick[next_cold++];
    else lpn = $urandom_range(0, 8 * hot_lines - 1);
    send_op(aqf_pkg::HostRead, lpn, 1);
    while (cycle < start + 48 * (i + 1)) @(posedge clk);
  end
  ref_drain();

  misses = dram.reads - reads_before;
  hit_ratio = 1.0 - real'(misses) / reads;
  interval = real'(ref_obs.accept_log[first_accept + reads - 1] - ref_obs.accept_log[first_accept]) /
      (reads - 1);
  $display("read_rate: %0d reads, achieved interval %0.2f cycles (target at most %0.0f), hit ratio %0.3f (%0d misses, wanted %0.2f), most in flight %0d",
           reads, interval, ReadIntervalTarget, hit_ratio, misses, ReadHitRatio,
           ref_model.max_in_flight);
  if (hit_ratio < ReadHitRatio - 0.05 || hit_ratio > ReadHitRatio + 0.05)
    error($sformatf("hit ratio %0.3f is outside 0.65 to 0.75, so the run does not measure the target",
                    hit_ratio));
  if (interval > ReadIntervalTarget)
    error($sformatf("read interval %0.2f cycles misses the target of %0.0f", interval,
                    ReadIntervalTarget));
  ref_finish();
endtask
