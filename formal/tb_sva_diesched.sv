// Random run of the die scheduler harness with concurrent assertions

module tb_sva_diesched;

  import aqf_pkg::*;
  import aqf_diesched_pkg::*;

  localparam int unsigned Epochs = 30;
  localparam int unsigned EpochCycles = 4000;
  localparam int unsigned ReadBound = 40;
  localparam int unsigned Watchdog = Epochs * (EpochCycles + 16);

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  logic              [         1:0] hold;
  logic              [         2:0] hold_last;
  logic              [         3:0] erase_age;
  logic              [         4:0] offer;
  die_req_t                         offer_req         [       5];
  superblock_count_t                free_count;
  logic                             watch;
  pending_unit_t                    pend_data         [Channels];
  logic              [Channels-1:0] cpl_start;
  die_in_channel_t                  cpl_die           [Channels];
  logic              [         1:0] cpl_kind          [Channels];
  flash_status_e                    cpl_status        [Channels];

  logic                             watch_start;
  logic                             watched;
  logic                             watched_issued;
  logic                             suspend_issue;
  logic              [         2:0] suspend_count;
  logic                             conflict;
  logic                             window_other_read;
  logic                             invariant_broken;

  aqf_formal_diesched #(
      .ReadBound(ReadBound)
  ) u_harness (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .hold_i             (hold),
      .hold_last_i        (hold_last),
      .erase_age_i        (erase_age),
      .offer_i            (offer),
      .offer_req_i        (offer_req),
      .free_count_i       (free_count),
      .watch_i            (watch),
      .pend_data_i        (pend_data),
      .cpl_start_i        (cpl_start),
      .cpl_die_i          (cpl_die),
      .cpl_kind_i         (cpl_kind),
      .cpl_status_i       (cpl_status),
      .watch_start_o      (watch_start),
      .watched_o          (watched),
      .watched_issued_o   (watched_issued),
      .suspend_issue_o    (suspend_issue),
      .suspend_count_o    (suspend_count),
      .conflict_o         (conflict),
      .window_other_read_o(window_other_read),
      .invariant_broken_o (invariant_broken)
  );

  int unsigned errors = 0;
  int unsigned cycles = 0;

  function automatic void fail(string what);
    errors++;
    if (errors <= 10) begin
      $display("[%0t] ERROR %s", $time, what);
    end
  endfunction

  // At most 4 suspends of one operation
  die_suspend_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
                   suspend_issue |-> (suspend_count < 3'(SuspendLimit)))
  else fail("fifth suspend of one operation");

  // Die state against the harness, as used by the inductive proof
  die_invariants :
  assert property (@(posedge clk) disable iff (!rst_n) !invariant_broken)
  else fail("die state disagrees with the sequencer");

  // A queued host read is issued within ReadBound cycles
  die_read_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   watch_start |-> ##[1:ReadBound] watched_issued)
  else fail("host read not issued within the bound");

  // One operation per die, except host reads in a suspend window
  die_one_operation :
  assert property (@(posedge clk) disable iff (!rst_n) !conflict)
  else fail("second operation issued to a busy die");
  die_window_host_only :
  assert property (@(posedge clk) disable iff (!rst_n) window_other_read |-> 1'b0)
  else fail("read other than a host read issued in a suspend window");

  // Coverage
  int unsigned watched_count = 0;
  int unsigned issued_count = 0;
  int unsigned fourth_suspends = 0;
  int unsigned suspends = 0;
  int unsigned longest_wait = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      cycles++;
      if (watch_start) watched_count++;
      if (watched_issued) begin
        issued_count++;
        if (u_harness.watched_age_q + 1 > longest_wait) longest_wait = u_harness.watched_age_q + 1;
      end
      if (suspend_issue) suspends++;
      if (suspend_issue && (suspend_count == 3'd3)) fourth_suspends++;
    end
  end

  // Stimulus. Few programs and erases complete, so they get suspended often.
  int unsigned seed;

  task automatic randomize_inputs();
    for (int p = 0; p < 5; p++) begin
      offer[p]            = $urandom_range(0, 99) < ((p == 0) ? 6 : 3);
      offer_req[p]        = '0;
      offer_req[p].cls    = op_class_e'($urandom_range(1, 4));
      offer_req[p].die    = die_t'($urandom);
      offer_req[p].planes = plane_mask_t'($urandom_range(1, 3));
      offer_req[p].block  = superblock_t'($urandom);
      offer_req[p].page   = page_t'($urandom);
      offer_req[p].unit   = unit_t'($urandom);
      offer_req[p].count  = count_t'($urandom_range(0, 3));
    end
    free_count = superblock_count_t'($urandom_range(0, 16));
    watch      = $urandom_range(0, 99) < 10;
    for (int c = 0; c < Channels; c++) begin
      pend_data[c]  = '{handle: handle_t'($urandom), lpn: $urandom, seq: {$urandom, $urandom}};
      cpl_start[c]  = $urandom_range(0, 99) < 40;
      cpl_die[c]    = die_in_channel_t'($urandom);
      cpl_kind[c]   = ($urandom_range(0, 99) < 8) ? 2'd2 : 2'($urandom_range(0, 1));
      cpl_status[c] = flash_status_e'($urandom_range(0, 3));
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int e = 0; e < Epochs; e++) begin
      rst_n     = 1'b0;
      hold      = 2'($urandom);
      hold_last = 3'($urandom);
      erase_age = 4'($urandom);
      randomize_inputs();
      repeat (4) @(negedge clk);
      rst_n = 1'b1;
      for (int c = 0; c < EpochCycles; c++) begin
        @(negedge clk);
        randomize_inputs();
      end
      if (watched && (u_harness.watched_age_q >= 8'(ReadBound))) begin
        fail("watched host read still waiting at the end of the epoch");
      end
    end

    $display("watched reads %0d, issued %0d, longest wait %0d cycles", watched_count, issued_count,
             longest_wait);
    $display("suspends %0d, fourth suspends %0d", suspends, fourth_suspends);
    if (watched_count < Epochs / 2) fail("too few watched host reads");
    if (fourth_suspends == 0) fail("no operation was suspended four times");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  initial begin
    #(longint'(Watchdog) * 10 + 1000);
    $display("watchdog expired after %0d cycles", cycles);
    $display("TEST FAILED");
    $finish;
  end

endmodule
