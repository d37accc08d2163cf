// Random run of the map engine harness with concurrent assertions

module tb_sva_map;

  import aqf_pkg::*;
  import aqf_map_pkg::*;

  localparam int unsigned Epochs = 40;
  localparam int unsigned EpochCycles = 3000;
  localparam int unsigned DrainBound = 200;
  localparam int unsigned Watchdog = Epochs * (EpochCycles + DrainBound + 64);

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  lpn_t                          tracked_lpn;
  map_entry_t                    tracked_init;
  logic       [    MapPorts-1:0] offer;
  map_req_t                      offer_req            [MapPorts];
  logic                          stop;
  logic                          watch;
  logic                          quiesce;
  logic                          r_start;
  logic       [  AxiIdWidth-1:0] r_pick;
  logic       [AxiDataWidth-1:0] r_data;
  logic                          b_start;
  logic       [  AxiIdWidth-1:0] b_pick;
  logic                          land;

  logic                          accept_tracked;
  logic                          watched;
  logic                          watched_result;
  logic                          watched_old_ok;
  logic                          watched_applied_ok;
  logic                          watched_change_ok;
  logic                          watched_again;
  logic                          result_unknown;
  logic                          stopped;
  logic                          all_answered;
  logic                          tracked_ar;
  logic                          tracked_write_open;
  logic                          tracked_second_write;
  logic                          two_accepts;

  aqf_formal_map #(
      .ReadLatency (12),
      .WriteLatency(12),
      .DrainBound  (DrainBound)
  ) u_harness (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .tracked_lpn_i         (tracked_lpn),
      .tracked_init_i        (tracked_init),
      .offer_i               (offer),
      .offer_req_i           (offer_req),
      .stop_i                (stop),
      .watch_i               (watch),
      .quiesce_i             (quiesce),
      .r_start_i             (r_start),
      .r_pick_i              (r_pick),
      .r_data_i              (r_data),
      .b_start_i             (b_start),
      .b_pick_i              (b_pick),
      .land_i                (land),
      .accept_tracked_o      (accept_tracked),
      .watched_o             (watched),
      .watched_result_o      (watched_result),
      .watched_old_ok_o      (watched_old_ok),
      .watched_applied_ok_o  (watched_applied_ok),
      .watched_change_ok_o   (watched_change_ok),
      .watched_again_o       (watched_again),
      .result_unknown_o      (result_unknown),
      .stopped_o             (stopped),
      .all_answered_o        (all_answered),
      .tracked_ar_o          (tracked_ar),
      .tracked_write_open_o  (tracked_write_open),
      .tracked_second_write_o(tracked_second_write),
      .two_accepts_o         (two_accepts)
  );

  int unsigned errors = 0;
  int unsigned cycles = 0;

  function automatic void fail(string what);
    errors++;
    if (errors <= 10) begin
      $display("[%0t] ERROR %s", $time, what);
    end
  endfunction

  // CAS and order on the tracked LPN
  map_old_entry :
  assert property (@(posedge clk) disable iff (!rst_n) watched_result |-> watched_old_ok)
  else fail("old entry differs from the shadow");
  map_cas_applied :
  assert property (@(posedge clk) disable iff (!rst_n) watched_result |-> watched_applied_ok)
  else fail("applied differs from the shadow compare");
  map_cas_change :
  assert property (@(posedge clk) disable iff (!rst_n) watched_result |-> watched_change_ok)
  else fail("change stream differs from the watched write");

  // Nothing lost or duplicated
  map_one_result :
  assert property (@(posedge clk) disable iff (!rst_n) watched_result |-> !watched_again)
  else fail("watched operation answered twice");
  map_known_result :
  assert property (@(posedge clk) disable iff (!rst_n) !result_unknown)
  else fail("result with no request");
  map_drained :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(stopped) |-> ##DrainBound all_answered)
  else fail("requests unanswered after the drain bound");

  // What the slave relies on
  map_one_accept :
  assert property (@(posedge clk) disable iff (!rst_n) !two_accepts)
  else fail("two requests accepted in one cycle");
  map_no_read_of_open_write :
  assert property (@(posedge clk) disable iff (!rst_n) tracked_ar |-> !tracked_write_open)
  else fail("read of the tracked line before its write was answered");
  map_one_open_write :
  assert property (@(posedge clk) disable iff (!rst_n) tracked_write_open |-> !tracked_second_write)
  else fail("second write of the tracked line before the first was answered");

  // The abstract slave tracks only the IDs the unit may use
  map_id_range :
  assert property (@(posedge clk) disable iff (!rst_n) !u_harness.id_out_of_range)
  else fail("AXI ID beyond the miss slots and write-back lines");

  // Coverage of the watched results
  int unsigned watched_results = 0;
  int unsigned watched_applied = 0;
  int unsigned watched_unchanged = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      cycles++;
      if (two_accepts) fail("two requests accepted in one cycle");
      if (watched_result) begin
        watched_results++;
        if (u_harness.watched_rsp.applied) watched_applied++;
        else watched_unchanged++;
      end
    end
  end

  // Stimulus. LPNs come from the tracked line and lines of the same set, so
  // the tracked line is evicted and fetched again.
  lpn_t        pool [8];
  int unsigned seed;

  function automatic lpn_t pick_lpn();
    int unsigned r;
    r = $urandom_range(0, 99);
    if (r < 40) return tracked_lpn;
    if (r < 55) return {tracked_lpn[LpnWidth-1:EntryIndexWidth], 3'($urandom)};
    return pool[$urandom_range(0, 7)] + lpn_t'($urandom_range(0, 7));
  endfunction

  task automatic randomize_inputs(bit draining);
    for (int p = 0; p < MapPorts; p++) begin
      map_entry_t shadow;
      shadow = u_harness.shadow_q;
      offer[p] = !draining && ($urandom_range(0, 99) < 45);
      offer_req[p] = '0;
      offer_req[p].op = map_op_e'($urandom_range(0, 2));
      offer_req[p].lpn = pick_lpn();
      offer_req[p].new_entry = ($urandom_range(0, 3) == 0) ? shadow : map_entry_t'($urandom);
      offer_req[p].expected = ($urandom_range(0, 1) == 0) ?
          shadow : (($urandom_range(0, 1) == 0) ? map_entry_t'($urandom_range(0, 3)) :
                    map_entry_t'($urandom));
      offer_req[p].ctx = map_ctx_t'($urandom);
    end
    stop    = draining;
    watch   = $urandom_range(0, 99) < 1;
    r_start = $urandom_range(0, 99) < 30;
    r_pick  = AxiIdWidth'($urandom);
    for (int w = 0; w < AxiDataWidth / 32; w++) begin
      r_data[32*w+:32] = $urandom;
    end
    b_start = $urandom_range(0, 99) < 30;
    b_pick  = AxiIdWidth'($urandom);
    land    = $urandom_range(0, 99) < 20;
    if ($urandom_range(0, 199) == 0) quiesce = !quiesce;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    quiesce = 1'b0;
    for (int e = 0; e < Epochs; e++) begin
      rst_n        = 1'b0;
      tracked_lpn  = lpn_t'($urandom);
      tracked_init = ($urandom_range(0, 1) == 0) ? MapUnmapped : map_entry_t'($urandom);
      for (int i = 0; i < 8; i++) begin
        pool[i] = tracked_lpn + lpn_t'((i + 1) * 2 * MapLineEntries * $urandom_range(1, 2));
      end
      randomize_inputs(1'b0);
      repeat (4) @(negedge clk);
      rst_n = 1'b1;
      for (int c = 0; c < EpochCycles; c++) begin
        @(negedge clk);
        randomize_inputs(1'b0);
      end
      for (int c = 0; c < DrainBound + 8; c++) begin
        @(negedge clk);
        randomize_inputs(1'b1);
      end
      if (!all_answered) fail("epoch ended with requests unanswered");
    end

    $display("watched results %0d, applied %0d, not applied %0d", watched_results, watched_applied,
             watched_unchanged);
    if (watched_results < Epochs / 2) fail("too few watched operations answered");
    if ((watched_applied == 0) || (watched_unchanged == 0)) fail("watched results not varied");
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
