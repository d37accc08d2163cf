// AXI latency and reset tests, small build

// Random traffic over more LPNs than the map cache holds, with AXI
// latency of 60 to 300 cycles and request backpressure (+axi_stall)
`ifndef AQF_VARIANT_C
task automatic test_axi_latency();
  int commands = 800;
  longint rtt_min = -1, rtt_max = 0;
  void'($value$plusargs("commands=%d", commands));
  ref_start("small");
  ref_bring_up(1'b1);
  rand_read_percent = 50;
  rand_write_percent = 35;
  rand_trim_percent = 13;
  random_traffic(commands, 0, 4096);
  ref_drain();
  send_op(aqf_pkg::HostFlush, 0, 1);
  check_invariants(4096);
  foreach (dram.read_rtt[i]) begin
    if (rtt_min < 0 || dram.read_rtt[i] < rtt_min) rtt_min = dram.read_rtt[i];
    if (dram.read_rtt[i] > rtt_max) rtt_max = dram.read_rtt[i];
  end
  $display("axi_latency: %0d AXI reads (round trip %0d to %0d cycles), %0d AXI writes",
           dram.reads, rtt_min, rtt_max, dram.writes);
  if (dram.reads < 100 || dram.writes < 20)
    error($sformatf("too few map misses (%0d reads, %0d writes) for the test to mean anything",
                    dram.reads, dram.writes));
  ref_finish();
endtask
`endif

// Host port monitor after a reset: records the first cycle the command
// port is ready and whether a command was waiting on it
longint port_open_cycle;
bit port_open_with_command;
bit halt_fell;
bit idle_seen_under_halt;
longint halt_fall_cycle;

task automatic watch_restart();
  port_open_cycle = -1;
  port_open_with_command = 0;
  halt_fell = 0;
  idle_seen_under_halt = 0;
  halt_fall_cycle = -1;
  fork
    begin
      while (port_open_cycle < 0) begin
        @(negedge clk);
        if (rst_n && dut.host_cmd_ready_o) begin
          port_open_cycle = cycle;
          port_open_with_command = dut.host_cmd_valid_i;
        end
      end
    end
    begin
      while (!halt_fell) begin
        @(negedge clk);
        if (rst_n && dut.flash_halt_o && &dut.fch_idle_i) idle_seen_under_halt = 1;
        if (rst_n && !dut.flash_halt_o) begin
          halt_fell = 1;
          halt_fall_cycle = cycle;
        end
        if (dut.flash_halt_o && |dut.fcmd_valid_o)
          error("flash command valid while flash_halt_o is high");
      end
    end
  join_none
endtask

// APB access as the synchronizer releases: ID, and a write read back
task automatic first_apb_access();
  logic [31:0] value;
  logic slverr;
  wait_cycles(2);
  apb.apb_read(RefRegId, value, slverr);
  if (value != RefIdValue || slverr)
    error($sformatf("first APB read after reset: ID 0x%08h slverr %0d", value, slverr));
  apb.apb_write(RefRegPadTimeout, 32'd777);
  apb.apb_read(RefRegPadTimeout, value, slverr);
  if (value != 32'd777 || slverr)
    error($sformatf("PAD_TIMEOUT read back 0x%0h after a write in the first cycles", value));
  apb.apb_write(RefRegPadTimeout, aqf_pkg::DefaultPadTimeout);
endtask

// After a reset: STATUS.READY stays 0 while flash_halt_o is high, the halt
// drops only after every channel was seen idle, and the first command waiting
// at the port is taken in the first cycle the port opens.
task automatic restart_after_reset(string what);
  int tag;
  logic [31:0] status;
  bit up = 0;
  int waited = 0;

  watch_restart();
  first_apb_access();
  apb_read_value(RefRegStatus, status);
  if (dut.flash_halt_o && status[0]) error("STATUS.READY is 1 while flash_halt_o is high");
  while (!halt_fell && waited < 400000) begin
    wait_cycles(100);
    waited += 100;
  end
  if (!halt_fell) error($sformatf("%s: flash_halt_o still high %0d cycles after reset", what,
                                  waited));
  else if (!idle_seen_under_halt)
    error($sformatf("%s: flash_halt_o fell without every channel seen idle", what));

  $display("%s: halt fell at cycle %0d", what, halt_fall_cycle);
  ref_model.format();
  fork
    begin
      bring_up(1'b1);
      up = 1;
    end
  join_none
  send_cmd(aqf_pkg::HostWrite, 7, 3, tag);
  waited = 0;
  while (!up && waited < 400000) begin
    wait_cycles(10);
    waited += 10;
  end
  if (!up) begin
    apb_read_value(RefRegStatus, status);
    error($sformatf("%s: bring-up not done %0d cycles after the halt fell, STATUS 0x%0h", what,
                    waited, status));
  end
  wait_tag(tag);
  if (port_open_cycle < 0 || !port_open_with_command)
    error($sformatf("%s: the waiting command was not taken in the first open cycle (%0d)", what,
                    port_open_cycle));
  $display("%s: port opened at cycle %0d", what, port_open_cycle);
endtask

task automatic test_reset_mid_traffic();
  int waited = 0;
  bit reached = 0;
  // In /C the span covers twice the segment cache, so that misses read NAND
  int span = aqf_pkg::VariantC ? 8192 : 4096;
  ref_start("small");
  ref_bring_up(1'b1);

  for (int round = 0; round < 2; round++) begin
    // Traffic with programs and map misses outstanding at the reset
    random_traffic(200, 0, span);
    while (waited < 100000) begin
      wait_cycles(1);
      waited++;
      if (count_programs_open(cycle) > 0 && map_read_outstanding() &&
          host.outstanding() > 0) begin
        reached = 1;
        break;
      end
    end
    if (!reached) error("never saw a program and a map miss outstanding together");
    $display("reset_mid_traffic: reset at cycle %0d with %0d commands outstanding", cycle,
             host.outstanding());
    reset_dut(8);
    restart_after_reset($sformatf("reset %0d", round));

    random_traffic(300, 0, span);
    ref_drain();
    send_op(aqf_pkg::HostFlush, 0, 1);
    ref_drain();
    waited = 0;
    reached = 0;
  end
  check_invariants(span);
  ref_finish();
endtask

// Reset while a program is suspended, then while a command is half sent
task automatic test_reset_sequencer();
  int waited;
  bit seen;
  int beats;
  int channel;
  ref_start("small");
  ref_bring_up(1'b1);

  // Data on flash to read while later programs run
  send_op(aqf_pkg::HostWrite, 0, 32);
  send_op(aqf_pkg::HostWrite, 32, 32);
  ref_drain();
  send_op(aqf_pkg::HostFlush, 0, 1);
  ref_drain();

  // Long programs and host reads at their dies force suspends
  aqf_tb_pkg::flash.set_timing(200, 40000, 4000, 50, 2);
  for (int i = 0; i < aqf_pkg::Dies * aqf_pkg::UnitsPerProgram / 8; i++)
    send_op(aqf_pkg::HostWrite, 1000 + 8 * i, 8);
  wait_cycles(3000);
  for (int i = 0; i < 64; i++) send_op(aqf_pkg::HostRead, i, 1);
  seen = 0;
  waited = 0;
  while (!seen && waited < 60000) begin
    @(negedge clk);
    waited++;
    for (int c = 0; c < aqf_pkg::Channels; c++)
      if (dut.fcmd_valid_o[c] && dut.fcmd_ready_i[c] && dut.fcmd_o[c].header &&
          dut.fcmd_o[c].hdr.op == aqf_pkg::FlashSuspend)
        seen = 1;
  end
  if (!seen) error("no suspend was issued");
  wait_cycles(5);
  $display("reset_sequencer: reset at cycle %0d, 5 cycles after a suspend", cycle);
  reset_dut(8);
  aqf_tb_pkg::flash.set_timing(200, 1500, 4000, 50, 2);
  restart_after_reset("reset under suspend");
  send_op(aqf_pkg::HostWrite, 0, 16);
  send_op(aqf_pkg::HostRead, 0, 16);
  ref_drain();

  // Reset between the header and the last unit beat of a program
  aqf_tb_pkg::flash.stall_percent = 60;
  for (int i = 0; i < aqf_pkg::Dies * aqf_pkg::UnitsPerProgram / 8; i++)
    send_op(aqf_pkg::HostWrite, 2000 + 8 * i, 8);
  channel = -1;
  beats = 0;
  waited = 0;
  while (beats < 3 && waited < 60000) begin
    @(negedge clk);
    waited++;
    for (int c = 0; c < aqf_pkg::Channels; c++)
      if (dut.fcmd_valid_o[c] && dut.fcmd_ready_i[c]) begin
        if (channel < 0 && dut.fcmd_o[c].header && dut.fcmd_o[c].hdr.op == aqf_pkg::FlashProgram)
          channel = c;
        else if (c == channel && !dut.fcmd_o[c].header) beats++;
      end
  end
  if (beats < 3) error("never saw a program command half sent");
  $display("reset_sequencer: reset at cycle %0d, 3 unit beats into a program", cycle);
  reset_dut(8);
  aqf_tb_pkg::flash.stall_percent = 0;
  restart_after_reset("reset in a program command");
  random_traffic(200, 0, 1024);
  ref_drain();
  send_op(aqf_pkg::HostFlush, 0, 1);
  check_invariants(4096);
  ref_finish();
endtask
