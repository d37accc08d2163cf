// Map engine /D harness: abstract AXI slave and shadow of one tracked LPN

module aqf_formal_map
  import aqf_pkg::*;
  import aqf_map_pkg::*;
#(
    parameter int unsigned ReadLatency = 2,
    parameter int unsigned WriteLatency = 2,
    parameter int unsigned DrainBound = 200,
    // Low bits of an entry that the requesters and the initial value may
    // set, and whether other entries of a line read as free values
    parameter int unsigned EntryBits = 32,
    parameter bit FreeOtherEntries = 1'b1,
    // Requests name the tracked LPN, three others of its line or four
    // lines of its set, chosen by the low 3 bits of the offered LPN
    parameter bit NarrowLpns = 1'b0,
    parameter logic [6:0] DrivenPorts = 7'b000_1101
) (
    input logic clk_i,
    input logic rst_ni,

    // Constants, sampled while in reset
    input lpn_t       tracked_lpn_i,
    input map_entry_t tracked_init_i,

    // Requests, one new request per port when the port is idle
    input logic     [MapPorts-1:0] offer_i,
    input map_req_t                offer_req_i[MapPorts],
    input logic                    stop_i,
    input logic                    watch_i,
    input logic                    quiesce_i,

    // AXI slave choices
    input logic                    r_start_i,
    input logic [  AxiIdWidth-1:0] r_pick_i,
    input logic [AxiDataWidth-1:0] r_data_i,
    input logic                    b_start_i,
    input logic [  AxiIdWidth-1:0] b_pick_i,
    input logic                    land_i,

    // Observation for the concurrent checks of the testbench
    output logic accept_tracked_o,
    output logic watched_o,
    output logic watched_result_o,
    output logic watched_old_ok_o,
    output logic watched_applied_ok_o,
    output logic watched_change_ok_o,
    output logic watched_again_o,
    output logic result_unknown_o,
    output logic stopped_o,
    output logic all_answered_o,
    output logic tracked_ar_o,
    output logic tracked_write_open_o,
    output logic tracked_second_write_o,
    output logic two_accepts_o
);

  // The unit uses its miss slot as AR ID and its write-back line as AW ID,
  // so the slave tracks only that many IDs. map_id_range checks this.
  localparam int unsigned Ids = (MissSlots > WritebackLines) ? MissSlots : WritebackLines;
  localparam int unsigned IdxWidth = (Ids > 1) ? $clog2(Ids) : 1;
  localparam int unsigned SeqWidth = 8;
  // The unit takes no more operations than its waiter pool holds only if
  // the requesters keep at most MapWaiters operations unanswered, so each
  // driven port keeps at most its share of them.
  localparam int unsigned DrivenCount = 32'($countones(DrivenPorts));
  localparam int unsigned MaxOutstanding = (MapWaiters / DrivenCount < ResultDepth) ?
      MapWaiters / DrivenCount : ResultDepth;
  localparam map_entry_t EntryMask = (EntryBits >= 32) ? '1 : map_entry_t'((64'd1 << EntryBits) - 1);
  localparam int unsigned AgeWidth = 4;

  // Design under test
  cfg_t                           cfg;
  logic                           init_done;
  logic                           quiesce_done;
  logic        [    MapPorts-1:0] req_valid;
  logic        [    MapPorts-1:0] req_ready;
  map_req_t                       req          [MapPorts];
  logic        [    MapPorts-1:0] rsp_valid;
  map_rsp_t                       rsp          [MapPorts];
  logic                           change_valid;
  map_change_t                    change;

  logic                           aw_open_q;
  logic                           awvalid;
  logic        [  AxiIdWidth-1:0] awid;
  logic        [AxiAddrWidth-1:0] awaddr;
  logic                           wvalid;
  logic                           wready;
  logic        [AxiDataWidth-1:0] wdata;
  logic                           bvalid_q;
  logic                           bready;
  logic        [  AxiIdWidth-1:0] bid_q;
  logic                           arvalid;
  logic        [  AxiIdWidth-1:0] arid;
  logic        [AxiAddrWidth-1:0] araddr;
  logic                           rvalid_q;
  logic                           rready;
  logic        [  AxiIdWidth-1:0] rid_q;
  logic        [AxiDataWidth-1:0] rdata;

  assign cfg = '0;

  /* verilator lint_off PINCONNECTEMPTY */
  aqf_map_dram u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg),
      .init_done_o    (init_done),
      .invalidate_i   (1'b0),
      .invalidate_busy_o(),
      .quiesce_i      (quiesce_i),
      .quiesce_done_o (quiesce_done),
      .req_valid_i    (req_valid),
      .req_ready_o    (req_ready),
      .req_i          (req),
      .rsp_valid_o    (rsp_valid),
      .rsp_ready_i    ('1),
      .rsp_o          (rsp),
      .change_valid_o (change_valid),
      .change_ready_i (1'b1),
      .change_o       (change),
      .err_valid_o    (),
      .err_ready_i    (1'b1),
      .err_o          (),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(!aw_open_q),
      .m_axi_awid_o   (awid),
      .m_axi_awaddr_o (awaddr),
      .m_axi_awlen_o  (),
      .m_axi_awsize_o (),
      .m_axi_awburst_o(),
      .m_axi_wvalid_o (wvalid),
      .m_axi_wready_i (wready),
      .m_axi_wdata_o  (wdata),
      .m_axi_wstrb_o  (),
      .m_axi_wlast_o  (),
      .m_axi_bvalid_i (bvalid_q),
      .m_axi_bready_o (bready),
      .m_axi_bid_i    (bid_q),
      .m_axi_bresp_i  (2'b00),
      .m_axi_arvalid_o(arvalid),
      .m_axi_arready_i(1'b1),
      .m_axi_arid_o   (arid),
      .m_axi_araddr_o (araddr),
      .m_axi_arlen_o  (),
      .m_axi_arsize_o (),
      .m_axi_arburst_o(),
      .m_axi_rvalid_i (rvalid_q),
      .m_axi_rready_o (rready),
      .m_axi_rid_i    (rid_q),
      .m_axi_rdata_i  (rdata),
      .m_axi_rresp_i  (2'b00),
      .m_axi_rlast_i  (1'b1)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Tracked LPN and its line
  lpn_t                            tracked_lpn_q;
  map_entry_t                      tracked_init_q;
  logic         [AxiAddrWidth-1:0] tracked_addr;
  entry_index_t                    tracked_index;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tracked_lpn_q  <= tracked_lpn_i;
      tracked_init_q <= tracked_init_i & EntryMask;
    end
  end

  assign tracked_addr  = AxiAddrWidth'(tracked_lpn_q[LpnWidth-1:EntryIndexWidth]) << LineBytesShift;
  assign tracked_index = tracked_lpn_q[EntryIndexWidth-1:0];

  // Requesters. A request holds until it is taken. Its ctx is the port and
  // a per-port count, so every request in a run has its own ctx.
  logic [SeqWidth-1:0] sent_q    [MapPorts];
  logic [SeqWidth-1:0] answered_q[MapPorts];
  logic                stopped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stopped_q <= 1'b0;
    end else if (stop_i) begin
      stopped_q <= 1'b1;
    end
  end

  function automatic lpn_t narrow_lpn(logic [2:0] pick);
    if (pick[2]) begin
      return tracked_lpn_q + lpn_t'((32'(pick[1:0]) + 1) * MapSets * MapLineEntries);
    end
    return tracked_lpn_q ^ lpn_t'(pick[1:0]);
  endfunction

  for (genvar p = 0; p < MapPorts; p++) begin : g_port
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        req_valid[p]  <= 1'b0;
        req[p]        <= '0;
        sent_q[p]     <= '0;
        answered_q[p] <= '0;
      end else begin
        if (req_valid[p] && req_ready[p]) begin
          req_valid[p] <= 1'b0;
          sent_q[p]    <= sent_q[p] + 1'b1;
        end else if (!req_valid[p] && offer_i[p] && DrivenPorts[p] && !stopped_q && !stop_i &&
                     (sent_q[p] != '1) &&
                     (32'(SeqWidth'(sent_q[p] - answered_q[p])) < MaxOutstanding)) begin
          req_valid[p] <= 1'b1;
          req[p]       <= offer_req_i[p];
          req[p].op    <= (offer_req_i[p].op == 2'd3) ? MapLookup : offer_req_i[p].op;
          if (NarrowLpns) begin
            req[p].lpn <= narrow_lpn(offer_req_i[p].lpn[2:0]);
          end
          req[p].new_entry <= offer_req_i[p].new_entry & EntryMask;
          req[p].expected  <= offer_req_i[p].expected & EntryMask;
          req[p].ctx   <= map_ctx_t'({3'(p), sent_q[p]});
        end
        if (rsp_valid[p]) begin
          answered_q[p] <= answered_q[p] + 1'b1;
        end
      end
    end
  end

  // Shadow of the tracked entry in acceptance order
  logic       accept_any;
  port_t      accept_port;
  map_req_t   accept_req;
  logic       accept_tracked;
  logic       accept_applied;
  map_entry_t shadow_q;

  always_comb begin
    accept_any  = 1'b0;
    accept_port = '0;
    for (int p = MapPorts - 1; p >= 0; p--) begin
      if (req_valid[p] && req_ready[p]) begin
        accept_any  = 1'b1;
        accept_port = port_t'(p);
      end
    end
  end

  assign accept_req = req[accept_port];
  assign accept_tracked = accept_any && (accept_req.lpn == tracked_lpn_q);
  assign accept_applied = (accept_req.op == MapUpdate) ||
      ((accept_req.op == MapCas) && (accept_req.expected == shadow_q));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      shadow_q <= tracked_init_i & EntryMask;
    end else if (accept_tracked && accept_applied) begin
      shadow_q <= accept_req.new_entry;
    end
  end

  // Watched operation, any one accepted on the tracked LPN
  logic       watched_q;
  logic       watched_done_q;
  port_t      watched_port_q;
  map_ctx_t   watched_ctx_q;
  map_entry_t watched_old_q;
  map_entry_t watched_new_q;
  logic       watched_applied_q;
  logic       watched_cas_q;
  logic [1:0] tracked_results_q;
  logic [2:0] tracked_result_count;
  map_rsp_t   watched_rsp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watched_q         <= 1'b0;
      watched_done_q    <= 1'b0;
      watched_port_q    <= '0;
      watched_ctx_q     <= '0;
      watched_old_q     <= '0;
      watched_new_q     <= '0;
      watched_applied_q <= 1'b0;
      watched_cas_q     <= 1'b0;
    end else begin
      if (accept_tracked && watch_i && !watched_q) begin
        watched_q         <= 1'b1;
        watched_port_q    <= accept_port;
        watched_ctx_q     <= accept_req.ctx;
        watched_old_q     <= shadow_q;
        watched_new_q     <= accept_req.new_entry;
        watched_applied_q <= accept_applied;
        watched_cas_q     <= accept_req.op == MapCas;
      end
      if (watched_result_o) begin
        watched_done_q <= 1'b1;
      end
    end
  end

  // Results on the tracked LPN, counted up to 3
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracked_results_q <= '0;
    end else if ((tracked_results_q != 2'd3) && (tracked_result_count != '0)) begin
      tracked_results_q <= (32'(tracked_results_q) + 32'(tracked_result_count) > 3) ? 2'd3 :
          tracked_results_q + 2'(tracked_result_count);
    end
  end

  always_comb begin
    tracked_result_count = '0;
    for (int p = 0; p < MapPorts; p++) begin
      if (rsp_valid[p] && (rsp[p].lpn == tracked_lpn_q)) begin
        tracked_result_count = tracked_result_count + 1'b1;
      end
    end
  end

  assign watched_rsp = rsp[watched_port_q];
  assign watched_result_o = watched_q && rsp_valid[watched_port_q] &&
      (watched_rsp.ctx == watched_ctx_q);
  assign watched_old_ok_o = (watched_rsp.old_entry == watched_old_q) &&
      (watched_rsp.lpn == tracked_lpn_q);
  assign watched_applied_ok_o = watched_rsp.applied == watched_applied_q;
  assign watched_change_ok_o = (change_valid == watched_applied_q) &&
      (!watched_applied_q || (change == map_change_t
'{old_entry: watched_old_q, new_entry: watched_new_q}
      ));
  assign watched_again_o = watched_result_o && watched_done_q;

  // A result must answer a request already taken on its own port
  always_comb begin
    result_unknown_o = 1'b0;
    for (int p = 0; p < MapPorts; p++) begin
      if (rsp_valid[p] && ((rsp[p].ctx[SeqWidth+:3] != 3'(p)) ||
                           (rsp[p].ctx[SeqWidth-1:0] >= sent_q[p]) ||
                           (answered_q[p] >= sent_q[p]))) begin
        result_unknown_o = 1'b1;
      end
    end
  end

  always_comb begin
    all_answered_o = 1'b1;
    for (int p = 0; p < MapPorts; p++) begin
      if (req_valid[p] || (answered_q[p] != sent_q[p])) begin
        all_answered_o = 1'b0;
      end
    end
  end

  assign accept_tracked_o = accept_tracked;
  assign watched_o        = watched_q;
  assign stopped_o        = stopped_q;
  assign two_accepts_o    = ((req_valid & req_ready) & ((req_valid & req_ready) - 1'b1)) != '0;

  // Abstract DRAM. Only the tracked entry is stored, every other entry reads
  // as a free value. That allows more than a real DRAM, which is sound for
  // checks that only look at the tracked LPN.
  map_entry_t                  dram_q;

  // Writes. AW is taken, then its W, and the write lands in DRAM at a free
  // time before its B response.
  logic       [  IdxWidth-1:0] aw_id_q;
  logic                        aw_tracked_q;
  logic       [       Ids-1:0] write_busy_q;
  logic       [  AgeWidth-1:0] write_age_q          [Ids];
  logic                        tracked_write_q;
  logic                        tracked_landed_q;
  logic       [  IdxWidth-1:0] tracked_write_id_q;
  map_entry_t                  tracked_write_data_q;
  logic                        w_take;
  logic                        b_take;
  logic                        b_forced;
  logic       [  IdxWidth-1:0] b_forced_id;
  logic       [  IdxWidth-1:0] b_id;

  assign wready = aw_open_q;
  assign w_take = wvalid && aw_open_q;

  always_comb begin
    b_forced    = 1'b0;
    b_forced_id = '0;
    for (int i = Ids - 1; i >= 0; i--) begin
      if (write_busy_q[i] && (write_age_q[i] >= AgeWidth'(WriteLatency))) begin
        b_forced    = 1'b1;
        b_forced_id = IdxWidth'(i);
      end
    end
  end

  assign b_id   = b_forced ? b_forced_id : IdxWidth'(b_pick_i);
  assign b_take = (!bvalid_q || bready) && write_busy_q[b_id] && (b_start_i || b_forced);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_open_q    <= 1'b0;
      aw_id_q      <= '0;
      aw_tracked_q <= 1'b0;
      write_busy_q <= '0;
      for (int i = 0; i < Ids; i++) begin
        write_age_q[i] <= '0;
      end
      tracked_write_q      <= 1'b0;
      tracked_landed_q     <= 1'b0;
      tracked_write_id_q   <= '0;
      tracked_write_data_q <= '0;
      bvalid_q             <= 1'b0;
      bid_q                <= '0;
    end else begin
      for (int i = 0; i < Ids; i++) begin
        if (write_busy_q[i] && (write_age_q[i] != '1)) begin
          write_age_q[i] <= write_age_q[i] + 1'b1;
        end
      end
      if (awvalid && !aw_open_q) begin
        aw_open_q    <= 1'b1;
        aw_id_q      <= IdxWidth'(awid);
        aw_tracked_q <= (awaddr == tracked_addr);
      end
      if (w_take) begin
        aw_open_q             <= 1'b0;
        write_busy_q[aw_id_q] <= 1'b1;
        write_age_q[aw_id_q]  <= '0;
        if (aw_tracked_q) begin
          tracked_write_q      <= 1'b1;
          tracked_landed_q     <= 1'b0;
          tracked_write_id_q   <= aw_id_q;
          tracked_write_data_q <= wdata[32*tracked_index+:32];
        end
      end
      if (tracked_write_q && !tracked_landed_q && (land_i || (b_take && (b_id == tracked_write_id_q)))) begin
        tracked_landed_q <= 1'b1;
      end
      if (b_take) begin
        bvalid_q           <= 1'b1;
        bid_q              <= AxiIdWidth'(b_id);
        write_busy_q[b_id] <= 1'b0;
        if (tracked_write_q && (b_id == tracked_write_id_q)) begin
          tracked_write_q <= 1'b0;
        end
      end else if (bvalid_q && bready) begin
        bvalid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      dram_q <= tracked_init_i & EntryMask;
    end else if (tracked_write_q && !tracked_landed_q && (land_i || (b_take && (b_id == tracked_write_id_q)))) begin
      dram_q <= tracked_write_data_q;
    end
  end

  assign tracked_write_open_o   = tracked_write_q;
  assign tracked_second_write_o = w_take && aw_tracked_q && tracked_write_q;

  // Reads, answered in any order within ReadLatency cycles
  logic [       Ids-1:0] read_busy_q;
  logic [       Ids-1:0] read_tracked_q;
  logic [  AgeWidth-1:0] read_age_q     [Ids];
  logic                  r_forced;
  logic [  IdxWidth-1:0] r_forced_id;
  logic [  IdxWidth-1:0] r_id;
  logic                  r_take;
  logic                  r_tracked_q;

  always_comb begin
    r_forced    = 1'b0;
    r_forced_id = '0;
    for (int i = Ids - 1; i >= 0; i--) begin
      if (read_busy_q[i] && (read_age_q[i] >= AgeWidth'(ReadLatency))) begin
        r_forced    = 1'b1;
        r_forced_id = IdxWidth'(i);
      end
    end
  end

  assign r_id   = r_forced ? r_forced_id : IdxWidth'(r_pick_i);
  assign r_take = (!rvalid_q || rready) && read_busy_q[r_id] && (r_start_i || r_forced);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_busy_q    <= '0;
      read_tracked_q <= '0;
      for (int i = 0; i < Ids; i++) begin
        read_age_q[i] <= '0;
      end
      rvalid_q    <= 1'b0;
      rid_q       <= '0;
      r_tracked_q <= 1'b0;
    end else begin
      for (int i = 0; i < Ids; i++) begin
        if (read_busy_q[i] && (read_age_q[i] != '1)) begin
          read_age_q[i] <= read_age_q[i] + 1'b1;
        end
      end
      if (rvalid_q && rready) begin
        rvalid_q <= 1'b0;
      end
      if (arvalid) begin
        read_busy_q[IdxWidth'(arid)]    <= 1'b1;
        read_tracked_q[IdxWidth'(arid)] <= (araddr == tracked_addr);
        read_age_q[IdxWidth'(arid)]     <= '0;
      end
      if (r_take) begin
        rvalid_q          <= 1'b1;
        rid_q             <= AxiIdWidth'(r_id);
        r_tracked_q       <= read_tracked_q[r_id];
        read_busy_q[r_id] <= 1'b0;
      end
    end
  end

  // The tracked entry is read at the handshake. Other bits are free.
  always_comb begin
    rdata = FreeOtherEntries ? r_data_i : '0;
    if (r_tracked_q) begin
      rdata[32*tracked_index+:32] = dram_q;
    end
  end

  assign tracked_ar_o = arvalid && (araddr == tracked_addr);

  // The slave tracks only IDs below Ids
  logic id_out_of_range;

  assign id_out_of_range = (arvalid && (32'(arid) >= Ids)) || (awvalid && (32'(awid) >= Ids));

  // Drain after the requesters stop
  logic [7:0] drain_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q <= '0;
    end else if (stopped_q && (drain_q != '1)) begin
      drain_q <= drain_q + 1'b1;
    end
  end

`ifdef FORMAL
  logic formal_first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    formal_first_q <= 1'b0;
  end

  always_comb begin
    if (formal_first_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  // CAS and order on the tracked LPN
  map_old_entry :
  assert property (@(posedge clk_i) !(rst_ni && watched_result_o) || watched_old_ok_o);
  map_cas_applied :
  assert property (@(posedge clk_i) !(rst_ni && watched_result_o) || watched_applied_ok_o);
  map_cas_change :
  assert property (@(posedge clk_i) !(rst_ni && watched_result_o) || watched_change_ok_o);

  // Nothing lost or duplicated
  map_one_result :
  assert property (@(posedge clk_i) !rst_ni || !watched_again_o);
  map_known_result :
  assert property (@(posedge clk_i) !rst_ni || !result_unknown_o);
  map_drained :
  assert property (@(posedge clk_i) !rst_ni || (drain_q < 8'(DrainBound)) || all_answered_o);

  // What the slave relies on
  map_one_accept :
  assert property (@(posedge clk_i) !rst_ni || !two_accepts_o);
  map_no_read_of_open_write :
  assert property (@(posedge clk_i) !rst_ni || !(tracked_ar_o && tracked_write_open_o));
  map_one_open_write :
  assert property (@(posedge clk_i) !rst_ni || !tracked_second_write_o);

  // The slave tracks only IDs below Ids
  map_id_range :
  assert property (@(posedge clk_i) !rst_ni || !id_out_of_range);

  // Results of both kinds
  // Each cover has a task of its own, chosen by a define
`ifdef AQF_COVER_APPLIED
  map_cover_cas_applied :
  cover property (@(posedge clk_i) rst_ni && watched_result_o && watched_cas_q && watched_applied_q);
`endif
`ifdef AQF_COVER_REFUSED
  map_cover_cas_refused :
  cover property (@(posedge clk_i) rst_ni && watched_result_o && watched_cas_q && !watched_applied_q);
`endif
`ifdef AQF_COVER_REPLAY
  // A waiter of the tracked LPN replayed after its fill. This cover reads
  // the pipeline's stage 4 inside the RTL, because a replayed result looks
  // like any other at the ports.
  map_cover_replay_result :
  cover property (@(posedge clk_i) rst_ni && u_dut.rsp_push && (u_dut.rsp.lpn == tracked_lpn_q) &&
                  (u_dut.u_pipe.s4_q.kind == PipeReplay));
`endif
`ifdef AQF_COVER_RESULTS
  map_cover_three_results :
  cover property (@(posedge clk_i) rst_ni && (tracked_results_q == 2'd3));
`endif
`endif

endmodule
