// Map engine of variant /D. The full page map lives in DRAM behind an AXI4
// master, and a 4-way cache of 32-byte lines serves lookups, updates and
// compare-and-swaps from seven requesters, one operation a cycle on hits.
// Misses wait in 32 miss slots with their later operations on the same line
// queued behind them, while operations on other lines go on. Dirty victims
// leave through a write-back buffer, so neither a fill nor an eviction waits
// for a write response. AXI error responses are logged and retried up to a
// limit, and the response past it fails the line for good.

`include "aqf_assert.svh"

module aqf_map_dram
  import aqf_pkg::*;
  import aqf_map_pkg::*;
(
    input logic clk_i,
    // The assertions' disable iff reads the reset as a synchronous signal
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Only the map base and the retry limit are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic init_done_o,
    input  logic invalidate_i,
    output logic invalidate_busy_o,
    input  logic quiesce_i,
    output logic quiesce_done_o,

    // Misses that found every way of their set busy
    output logic [31:0] set_full_waits_o,

    // Requests and results, one stream each per port
    input  logic     [MapPorts-1:0] req_valid_i,
    output logic     [MapPorts-1:0] req_ready_o,
    input  map_req_t                req_i      [MapPorts],
    output logic     [MapPorts-1:0] rsp_valid_o,
    input  logic     [MapPorts-1:0] rsp_ready_i,
    output map_rsp_t                rsp_o      [MapPorts],

    // Map changes to the block manager
    output logic        change_valid_o,
    input  logic        change_ready_i,
    output map_change_t change_o,

    // A request failed for good
    output logic fatal_o,

    // AXI error records to the error log
    output logic        err_valid_o,
    input  logic        err_ready_i,
    output err_record_t err_o,

    // AXI4 master
    output logic                      m_axi_awvalid_o,
    input  logic                      m_axi_awready_i,
    output logic [    AxiIdWidth-1:0] m_axi_awid_o,
    output logic [  AxiAddrWidth-1:0] m_axi_awaddr_o,
    output logic [               7:0] m_axi_awlen_o,
    output logic [               2:0] m_axi_awsize_o,
    output logic [               1:0] m_axi_awburst_o,
    output logic                      m_axi_wvalid_o,
    input  logic                      m_axi_wready_i,
    output logic [  AxiDataWidth-1:0] m_axi_wdata_o,
    output logic [AxiDataWidth/8-1:0] m_axi_wstrb_o,
    output logic                      m_axi_wlast_o,
    input  logic                      m_axi_bvalid_i,
    output logic                      m_axi_bready_o,
    input  logic [    AxiIdWidth-1:0] m_axi_bid_i,
    input  logic [               1:0] m_axi_bresp_i,
    output logic                      m_axi_arvalid_o,
    input  logic                      m_axi_arready_i,
    output logic [    AxiIdWidth-1:0] m_axi_arid_o,
    output logic [  AxiAddrWidth-1:0] m_axi_araddr_o,
    output logic [               7:0] m_axi_arlen_o,
    output logic [               2:0] m_axi_arsize_o,
    output logic [               1:0] m_axi_arburst_o,
    input  logic                      m_axi_rvalid_i,
    output logic                      m_axi_rready_o,
    input  logic [    AxiIdWidth-1:0] m_axi_rid_i,
    input  logic [  AxiDataWidth-1:0] m_axi_rdata_i,
    input  logic [               1:0] m_axi_rresp_i,
    input  logic                      m_axi_rlast_i
);

  localparam int unsigned ChangeCountWidth = $clog2(ChangeDepth + 1);

  // Pipeline status
  logic                               init_done;
  logic                               sweep;
  logic                               tag_high;
  logic                               bank_high;
  logic        [                 2:0] changes_pending;
  logic        [                 1:0] undecided_host;
  logic        [                 1:0] undecided_read;
  logic        [                 1:0] undecided_other;
  logic                               pipe_busy;
  logic                               any_dirty;
  logic        [                31:0] set_full_waits;
  logic                               clear_q;

  // Miss slots
  logic        [       MissSlots-1:0] slot_active;
  logic        [       MissSlots-1:0] slot_no_way;
  logic        [       MissSlots-1:0] slot_read;
  ticket_t                            slot_ticket       [MissSlots];
  line_t                              slot_line         [MissSlots];
  way_t                               slot_way          [MissSlots];
  logic                               slot_free_valid;
  slot_t                              slot_free;
  logic        [  SlotCountWidth-1:0] slots_used;
  logic        [  SlotCountWidth-1:0] slots_used_read;
  logic        [  SlotCountWidth-1:0] slots_used_other;
  logic        [WaiterCountWidth-1:0] pool_free;
  logic                               alloc;
  line_t                              alloc_line;
  logic                               alloc_host;
  logic                               alloc_read;
  ticket_t                            alloc_ticket;
  logic                               alloc_has_way;
  way_t                               alloc_way;
  logic                               assign_way;
  slot_t                              assign_slot;
  way_t                               assign_way_index;
  logic                               append;
  slot_t                              append_slot;
  waiter_t                            append_waiter;
  logic                               filled;
  slot_t                              filled_slot;
  logic                               replay_done;
  slot_t                              replay_done_slot;
  logic                               release_slot;
  slot_t                              released_slot;
  logic                               read_line;
  slot_t                              read_slot;
  line_t                              read_line_number;
  logic                               local_fill;
  slot_t                              local_slot;
  wb_index_t                          local_index;

  // Internal operations
  logic                               replay_valid;
  slot_t                              replay_slot;
  waiter_t                            replay_waiter;
  logic                               replay_take;
  logic                               retry_valid;
  slot_t                              retry_slot;
  logic                               retry_take;
  logic                               fill_valid;
  logic                               fill_load;
  waiter_t                            first_waiter;
  slot_t                              fill_slot;
  line_data_t                         fill_data;
  logic                               fill_dirty;
  logic                               fill_failed;
  logic        [       MissSlots-1:0] slot_failed;
  logic                               read_fatal;
  logic                               write_fatal;
  logic                               fatal_q;
  logic                               fill_take;
  logic                               early_valid;
  port_t                              early_port;
  logic                               early_op_writes;
  map_rsp_t                           early_rsp;
  logic                               early_applied;
  map_change_t                        early_change;
  logic                               early_take;
  logic                               clean_valid;
  logic                               clean_take;

  // Write-back buffer
  logic                               wb_free_valid;
  wb_index_t                          wb_free_index;
  logic                               wb_spare;
  logic                               wb_alloc;
  line_t                              wb_alloc_line;
  logic                               wb_link;
  wb_index_t                          wb_link_index;
  line_t                              wb_link_line;
  logic                               wb_lookup;
  line_t                              wb_lookup_line;
  logic                               wb_lookup_hit;
  wb_index_t                          wb_lookup_index;
  logic                               wb_write;
  wb_index_t                          wb_write_index;
  line_data_t                         wb_write_data;
  logic                               wb_fill_read;
  wb_index_t                          wb_fill_index;
  line_data_t                         wb_fill_data;
  logic                               wb_freed;
  logic        [  WritebackLines-1:0] wb_data_ready;
  logic                               wb_empty;

  // Error records
  logic                               read_error_valid;
  logic                               read_error_ready;
  err_record_t                        read_error;
  logic                               write_error_valid;
  logic                               write_error_ready;
  err_record_t                        write_error;

  // Arbitration
  logic                               issue;
  pipe_op_t                           issue_op;
  line_data_t                         issue_data;
  logic        [   InflightWidth-1:0] inflight_q        [ MapPorts];
  logic                               early_change_take;

  // Results and changes
  logic                               rsp_push;
  logic                               rsp_push_next;
  port_t                              rsp_port;
  map_rsp_t                           rsp;
  logic                               change_push;
  map_change_t                        change;
  logic        [ChangeCountWidth-1:0] change_count;

  // Invalidate, quiesce and the walker
  logic                               invalidating_q;
  logic                               quiesce_done_q;
  set_t                               walk_set_q;
  way_t                               walk_way_q;
  logic                               walking;
  logic                               walk_step;

  aqf_map_pipe u_pipe (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .init_done_o       (init_done),
      .sweep_o           (sweep),
      .clear_i           (clear_q),
      .issue_i           (issue),
      .issue_op_i        (issue_op),
      .issue_data_i      (issue_data),
      .tag_high_o        (tag_high),
      .bank_high_o       (bank_high),
      .changes_pending_o (changes_pending),
      .undecided_host_o  (undecided_host),
      .undecided_read_o  (undecided_read),
      .undecided_other_o (undecided_other),
      .busy_o            (pipe_busy),
      .any_dirty_o       (any_dirty),
      .set_full_waits_o  (set_full_waits),
      .slot_active_i     (slot_active),
      .slot_no_way_i     (slot_no_way),
      .slot_read_i       (slot_read),
      .slot_ticket_i     (slot_ticket),
      .slot_line_i       (slot_line),
      .slot_free_valid_i (slot_free_valid),
      .slot_free_i       (slot_free),
      .alloc_o           (alloc),
      .alloc_line_o      (alloc_line),
      .alloc_host_o      (alloc_host),
      .alloc_read_o      (alloc_read),
      .alloc_ticket_o    (alloc_ticket),
      .alloc_has_way_o   (alloc_has_way),
      .alloc_way_o       (alloc_way),
      .assign_o          (assign_way),
      .assign_slot_o     (assign_slot),
      .assign_way_o      (assign_way_index),
      .append_o          (append),
      .append_slot_o     (append_slot),
      .append_waiter_o   (append_waiter),
      .filled_o          (filled),
      .filled_slot_o     (filled_slot),
      .replay_done_o     (replay_done),
      .replay_done_slot_o(replay_done_slot),
      .release_i         (release_slot),
      .read_o            (read_line),
      .read_slot_o       (read_slot),
      .read_line_o       (read_line_number),
      .local_o           (local_fill),
      .local_slot_o      (local_slot),
      .local_index_o     (local_index),
      .wb_free_valid_i   (wb_free_valid),
      .wb_free_index_i   (wb_free_index),
      .wb_spare_i        (wb_spare),
      .wb_alloc_o        (wb_alloc),
      .wb_alloc_line_o   (wb_alloc_line),
      .wb_link_o         (wb_link),
      .wb_link_index_o   (wb_link_index),
      .wb_link_line_o    (wb_link_line),
      .wb_lookup_o       (wb_lookup),
      .wb_lookup_line_o  (wb_lookup_line),
      .wb_lookup_hit_i   (wb_lookup_hit),
      .wb_lookup_index_i (wb_lookup_index),
      .wb_write_o        (wb_write),
      .wb_write_index_o  (wb_write_index),
      .wb_write_data_o   (wb_write_data),
      .rsp_next_o        (rsp_push_next),
      .rsp_valid_o       (rsp_push),
      .rsp_port_o        (rsp_port),
      .rsp_o             (rsp),
      .change_valid_o    (change_push),
      .change_o          (change)
  );

  aqf_map_miss u_miss (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .active_o          (slot_active),
      .no_way_o          (slot_no_way),
      .read_o            (slot_read),
      .ticket_o          (slot_ticket),
      .line_o            (slot_line),
      .way_o             (slot_way),
      .free_valid_o      (slot_free_valid),
      .free_slot_o       (slot_free),
      .used_o            (slots_used),
      .used_read_o       (slots_used_read),
      .used_other_o      (slots_used_other),
      .pool_free_o       (pool_free),
      .alloc_i           (alloc),
      .alloc_line_i      (alloc_line),
      .alloc_host_i      (alloc_host),
      .alloc_read_i      (alloc_read),
      .alloc_ticket_i    (alloc_ticket),
      .alloc_has_way_i   (alloc_has_way),
      .alloc_way_i       (alloc_way),
      .assign_i          (assign_way),
      .assign_slot_i     (assign_slot),
      .assign_way_i      (assign_way_index),
      .append_i          (append),
      .append_slot_i     (append_slot),
      .append_waiter_i   (append_waiter),
      .filled_i          (filled),
      .filled_slot_i     (filled_slot),
      .replay_done_i     (replay_done),
      .replay_done_slot_i(replay_done_slot),
      .release_o         (release_slot),
      .release_slot_o    (released_slot),
      .wb_freed_i        (wb_freed),
      .replay_valid_o    (replay_valid),
      .replay_slot_o     (replay_slot),
      .replay_waiter_o   (replay_waiter),
      .replay_take_i     (replay_take),
      .retry_valid_o     (retry_valid),
      .retry_slot_o      (retry_slot),
      .retry_take_i      (retry_take),
      .fill_slot_i       (fill_slot),
      .waiter_o          (first_waiter),
      .early_take_i      (early_take)
  );

  aqf_map_fill u_fill (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .map_base_i     (cfg_i.map_base),
      .retry_limit_i  (cfg_i.axi_retry_limit),
      .fatal_o        (read_fatal),
      .active_i       (slot_active),
      .no_way_i       (slot_no_way),
      .line_i         (slot_line),
      .read_i         (read_line),
      .read_slot_i    (read_slot),
      .read_line_i    (read_line_number),
      .local_i        (local_fill),
      .local_slot_i   (local_slot),
      .local_index_i  (local_index),
      .load_o         (fill_load),
      .waiter_i       (first_waiter),
      .fill_valid_o   (fill_valid),
      .fill_slot_o    (fill_slot),
      .fill_data_o    (fill_data),
      .fill_dirty_o   (fill_dirty),
      .fill_failed_o  (fill_failed),
      .fill_take_i    (fill_take),
      .slot_failed_o  (slot_failed),
      .early_valid_o  (early_valid),
      .early_port_o   (early_port),
      .early_writes_o (early_op_writes),
      .early_rsp_o    (early_rsp),
      .early_applied_o(early_applied),
      .early_change_o (early_change),
      .early_take_i   (early_take),
      .error_valid_o  (read_error_valid),
      .error_ready_i  (read_error_ready),
      .error_o        (read_error),
      .wb_data_ready_i(wb_data_ready),
      .wb_read_o      (wb_fill_read),
      .wb_read_index_o(wb_fill_index),
      .wb_read_data_i (wb_fill_data),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_arid_o   (m_axi_arid_o),
      .m_axi_araddr_o (m_axi_araddr_o),
      .m_axi_arlen_o  (m_axi_arlen_o),
      .m_axi_arsize_o (m_axi_arsize_o),
      .m_axi_arburst_o(m_axi_arburst_o),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_o (m_axi_rready_o),
      .m_axi_rid_i    (m_axi_rid_i),
      .m_axi_rdata_i  (m_axi_rdata_i),
      .m_axi_rresp_i  (m_axi_rresp_i),
      .m_axi_rlast_i  (m_axi_rlast_i)
  );

  aqf_map_wb u_wb (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .map_base_i     (cfg_i.map_base),
      .retry_limit_i  (cfg_i.axi_retry_limit),
      .fatal_o        (write_fatal),
      .free_valid_o   (wb_free_valid),
      .free_index_o   (wb_free_index),
      .spare_o        (wb_spare),
      .alloc_i        (wb_alloc),
      .alloc_line_i   (wb_alloc_line),
      .link_i         (wb_link),
      .link_index_i   (wb_link_index),
      .link_line_i    (wb_link_line),
      .lookup_i       (wb_lookup),
      .lookup_line_i  (wb_lookup_line),
      .lookup_hit_o   (wb_lookup_hit),
      .lookup_index_o (wb_lookup_index),
      .write_i        (wb_write),
      .write_index_i  (wb_write_index),
      .write_data_i   (wb_write_data),
      .fill_read_i    (wb_fill_read),
      .fill_index_i   (wb_fill_index),
      .fill_data_o    (wb_fill_data),
      .data_ready_o   (wb_data_ready),
      .freed_o        (wb_freed),
      .empty_o        (wb_empty),
      .error_valid_o  (write_error_valid),
      .error_ready_i  (write_error_ready),
      .error_o        (write_error),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_awid_o   (m_axi_awid_o),
      .m_axi_awaddr_o (m_axi_awaddr_o),
      .m_axi_awlen_o  (m_axi_awlen_o),
      .m_axi_awsize_o (m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_wvalid_o (m_axi_wvalid_o),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_wdata_o  (m_axi_wdata_o),
      .m_axi_wstrb_o  (m_axi_wstrb_o),
      .m_axi_wlast_o  (m_axi_wlast_o),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (m_axi_bready_o),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i)
  );

  assign init_done_o       = init_done;
  assign invalidate_busy_o = invalidating_q || clear_q || sweep;

  // The write side decodes its fatal response straight from the B channel,
  // so the pulse leaves through a flop, one cycle after the response.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fatal_q <= 1'b0;
    end else begin
      fatal_q <= read_fatal || write_fatal;
    end
  end

  assign fatal_o     = fatal_q;

  // Issue
  assign walking     = quiesce_i && any_dirty && init_done && !invalidating_q;
  assign clean_valid = walking && wb_spare;

  aqf_map_arb u_arb (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .req_valid_i         (req_valid_i),
      .req_ready_o         (req_ready_o),
      .req_i               (req_i),
      .init_done_i         (init_done),
      .sweep_i             (sweep),
      .tag_high_i          (tag_high),
      .bank_high_i         (bank_high),
      .closed_i            (invalidating_q || clear_q),
      .close_next_i        (invalidate_i),
      .changes_pending_i   (changes_pending),
      .undecided_host_i    (undecided_host),
      .undecided_read_i    (undecided_read),
      .undecided_other_i   (undecided_other),
      .slots_used_i        (slots_used),
      .slots_used_read_i   (slots_used_read),
      .slots_used_other_i  (slots_used_other),
      .pool_free_i         (pool_free),
      .change_count_i      (change_count),
      .inflight_i          (inflight_q),
      .rsp_push_i          (rsp_push),
      .rsp_push_next_i     (rsp_push_next),
      .fill_valid_i        (fill_valid),
      .fill_slot_i         (fill_slot),
      .fill_dirty_i        (fill_dirty),
      .fill_failed_i       (fill_failed),
      .fill_data_i         (fill_data),
      .fill_take_o         (fill_take),
      .replay_valid_i      (replay_valid),
      .replay_slot_i       (replay_slot),
      .replay_waiter_i     (replay_waiter),
      .replay_take_o       (replay_take),
      .slot_failed_i       (slot_failed),
      .retry_valid_i       (retry_valid),
      .retry_slot_i        (retry_slot),
      .retry_take_o        (retry_take),
      .clean_valid_i       (clean_valid),
      .clean_set_i         (walk_set_q),
      .clean_way_i         (walk_way_q),
      .clean_take_o        (clean_take),
      .slot_line_i         (slot_line),
      .slot_way_i          (slot_way),
      .early_load_i        (fill_load),
      .early_valid_i       (early_valid),
      .early_writes_i      (early_op_writes),
      .early_take_o        (early_take),
      .early_applied_take_o(early_change_take),
      .early_applied_i     (early_applied),
      .issue_o             (issue),
      .issue_op_o          (issue_op),
      .issue_data_o        (issue_data)
  );

  aqf_map_results u_results (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .accept_i           (req_valid_i & req_ready_o),
      .inflight_o         (inflight_q),
      .rsp_push_i         (rsp_push),
      .rsp_port_i         (rsp_port),
      .rsp_i              (rsp),
      .early_push_i       (early_take),
      .early_port_i       (early_port),
      .early_rsp_i        (early_rsp),
      .change_push_i      (change_push),
      .change_i           (change),
      .early_change_push_i(early_change_take),
      .early_change_i     (early_change),
      .change_count_o     (change_count),
      .rsp_valid_o        (rsp_valid_o),
      .rsp_ready_i        (rsp_ready_i),
      .rsp_o              (rsp_o),
      .change_valid_o     (change_valid_o),
      .change_ready_i     (change_ready_i),
      .change_o           (change_o),
      .read_error_valid_i (read_error_valid),
      .read_error_ready_o (read_error_ready),
      .read_error_i       (read_error),
      .write_error_valid_i(write_error_valid),
      .write_error_ready_o(write_error_ready),
      .write_error_i      (write_error),
      .err_valid_o        (err_valid_o),
      .err_ready_i        (err_ready_i),
      .err_o              (err_o)
  );

  // Quiesce walker. Every line position is offered to the pipeline as a
  // clean, which writes the line back only if it is dirty and idle there.
  assign walk_step = clean_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_set_q <= '0;
      walk_way_q <= '0;
    end else if (walk_step) begin
      walk_way_q <= walk_way_q + 1'b1;
      if (walk_way_q == way_t'(MapWays - 1)) begin
        walk_set_q <= walk_set_q + 1'b1;
      end
    end
  end

  // Invalidate once every operation and write-back has finished
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      invalidating_q <= 1'b0;
      clear_q        <= 1'b0;
    end else begin
      clear_q <= 1'b0;
      if (invalidate_i) begin
        invalidating_q <= 1'b1;
      end else if (invalidating_q && !issue && !pipe_busy && (slots_used == '0) && wb_empty &&
                   !clear_q) begin
        invalidating_q <= 1'b0;
        clear_q        <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiesce_done_q <= 1'b0;
    end else begin
      quiesce_done_q <= init_done && !invalidating_q && !clear_q && !any_dirty && !pipe_busy &&
          !issue && (slots_used == '0) && wb_empty;
    end
  end

  assign quiesce_done_o   = quiesce_done_q;
  assign set_full_waits_o = set_full_waits;

  `AQF_ASSERT_HANDSHAKE(change_out, change_valid_o, change_ready_i, change_o, clk_i, rst_ni)
  `AQF_ASSERT(early_alone, !(early_take && (rsp_push || change_push)), clk_i, rst_ni)
  `AQF_ASSERT_HANDSHAKE(err_out, err_valid_o, err_ready_i, err_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(err_valid_known, err_valid_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(req_ready_known, req_ready_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(rsp_valid_known, rsp_valid_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(change_valid_known, change_valid_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(init_done_known, init_done_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(quiesce_done_known, quiesce_done_o, clk_i, rst_ni)
  `AQF_ASSERT(ready_after_init, !(|req_ready_o) || init_done_o, clk_i, rst_ni)
  `AQF_ASSERT(release_active, !release_slot || slot_active[released_slot], clk_i, rst_ni)

endmodule
