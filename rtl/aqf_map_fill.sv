// Fill path of the map cache. Misses leave as AXI reads of one beat with
// the slot number as ID, and fills from the write-back buffer are read from
// there. A fill is held in one register, where its first waiter is answered
// from the fill data in the cycle after the data arrives and its write is
// merged into the line. The fill is then offered to the arbiter to install
// the line. A read answered with an error is logged and sent again until its
// error count passes the retry limit. The response past the limit is fatal:
// the slot's fill is marked failed, so its waiters are answered as failed,
// and its line is recorded so that a later miss on it fails without a read.

`include "aqf_assert.svh"

module aqf_map_fill
  import aqf_pkg::*;
  import aqf_map_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic [AxiAddrWidth-1:0] map_base_i,
    input  logic [             7:0] retry_limit_i,
    output logic                    fatal_o,

    // Slot table
    input logic  [MissSlots-1:0] active_i,
    input logic  [MissSlots-1:0] no_way_i,
    input line_t                 line_i  [MissSlots],

    // Stage 2, where the line comes from
    input logic      read_i,
    input slot_t     read_slot_i,
    input line_t     read_line_i,
    input logic      local_i,
    input slot_t     local_slot_i,
    input wb_index_t local_index_i,

    // Fill register loads, and the first waiter of the slot held there
    output logic    load_o,
    input  waiter_t waiter_i,

    // Fill offered to the arbiter
    output logic       fill_valid_o,
    output slot_t      fill_slot_o,
    output line_data_t fill_data_o,
    output logic       fill_dirty_o,
    output logic       fill_failed_o,
    input  logic       fill_take_i,

    // Slots whose read has failed, for their replays
    output logic [MissSlots-1:0] slot_failed_o,

    // First waiter of a fill, answered before the fill issues
    output logic        early_valid_o,
    output port_t       early_port_o,
    output logic        early_writes_o,
    output map_rsp_t    early_rsp_o,
    output logic        early_applied_o,
    output map_change_t early_change_o,
    input  logic        early_take_i,

    // Read error records
    output logic        error_valid_o,
    input  logic        error_ready_i,
    output err_record_t error_o,

    // Write-back buffer read for fills from it, data two cycles later
    input  logic       [WritebackLines-1:0] wb_data_ready_i,
    output logic                            wb_read_o,
    output wb_index_t                       wb_read_index_o,
    input  line_data_t                      wb_read_data_i,

    // AXI read channels
    output logic                    m_axi_arvalid_o,
    input  logic                    m_axi_arready_i,
    output logic [  AxiIdWidth-1:0] m_axi_arid_o,
    output logic [AxiAddrWidth-1:0] m_axi_araddr_o,
    output logic [             7:0] m_axi_arlen_o,
    output logic [             2:0] m_axi_arsize_o,
    output logic [             1:0] m_axi_arburst_o,
    input  logic                    m_axi_rvalid_i,
    output logic                    m_axi_rready_o,
    input  logic [  AxiIdWidth-1:0] m_axi_rid_i,
    input  logic [AxiDataWidth-1:0] m_axi_rdata_i,
    input  logic [             1:0] m_axi_rresp_i,
    input  logic                    m_axi_rlast_i
);

  typedef struct packed {
    slot_t      slot;
    logic       error;
    line_data_t data;
  } read_fill_t;

  typedef struct packed {
    slot_t     slot;
    wb_index_t index;
  } local_fill_t;

  localparam int unsigned FailedLines = MissSlots;
  localparam int unsigned FailedLineWidth = $clog2(FailedLines);

  // Every queue holds at most one entry per slot
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [ SlotCountWidth-1:0] ar_count;
  logic        [                1:0] r_count;
  logic        [ SlotCountWidth-1:0] local_count;
  logic        [ SlotCountWidth-1:0] fail_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Fill sources
  logic                              ar_in_ready;
  logic                              ar_valid;
  slot_t                             ar_slot;
  logic                              ar_pop;
  logic                              ar_direct;
  slot_t                             ar_load_slot;
  line_t                             ar_load_line;
  logic                              r_in_ready;
  logic                              r_valid;
  read_fill_t                        r_head;
  logic                              r_pop;
  logic                              local_in_ready;
  logic                              local_valid;
  local_fill_t                       local_head;
  logic                              local_pop;
  logic                              local_read_q;
  logic                              local_data_q;
  slot_t                             local_slot_q;
  slot_t                             local_data_slot_q;
  logic                              fill_valid_q;
  logic                              fill_first_q;
  logic                              fill_dirty_q;
  slot_t                             fill_slot_q;
  line_data_t                        fill_data_q;
  logic                              fill_load_free;
  logic                              fill_load;
  slot_t                             fill_load_slot;
  logic                              early_wait;
  logic                              r_direct;
  logic                              r_pop_fill;
  logic                              r_pop_error;
  logic                              r_error_in;
  logic                              retry_read;
  logic                              read_new;

  // Error counts and failed lines
  logic        [                7:0] error_count_q     [  MissSlots];
  logic        [      MissSlots-1:0] failed_q;
  logic                              fill_failed_q;
  logic                              fatal;
  logic        [    FailedLines-1:0] record_valid_q;
  line_t                             record_line_q     [FailedLines];
  logic        [FailedLineWidth-1:0] record_next_q;
  logic                              checking;
  logic                              check_valid_q;
  slot_t                             check_slot_q;
  line_t                             check_line_q;
  logic                              check_hit;
  logic                              check_pass;
  logic                              check_fail;
  logic                              fail_push;
  slot_t                             fail_push_slot;
  logic                              fail_in_ready;
  logic                              fail_valid;
  slot_t                             fail_slot;
  logic                              fail_pop;

  // Early answer of the first waiter
  waiter_t                           early_waiter;
  map_entry_t                        early_old;
  logic                              early_applied;

  // Read error record
  logic                              error_valid_q;
  logic                              error_fatal_q;
  logic                              fatal_record_q;
  line_t                             error_line_q;

  // AXI read address
  aqf_fifo #(
      .T    (slot_t),
      .Depth(MissSlots)
  ) u_ar (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i ((read_new && !ar_direct) || check_pass || retry_read),
      .in_ready_o (ar_in_ready),
      .in_data_i  (retry_read ? r_head.slot : check_pass ? check_slot_q : read_slot_i),
      .out_valid_o(ar_valid),
      .out_ready_i(ar_pop),
      .out_data_o (ar_slot),
      .count_o    (ar_count)
  );

  // A read goes straight to the address register when nothing waits. The
  // slot's line is written in the same cycle, so its address comes from the
  // pipeline.
  assign ar_pop       = ar_valid && (!m_axi_arvalid_o || m_axi_arready_i);
  assign ar_direct    = read_new && !ar_valid && (!m_axi_arvalid_o || m_axi_arready_i);
  assign ar_load_slot = ar_valid ? ar_slot : read_slot_i;

  // Once a line has failed, every new read is first checked against the
  // failed lines, one cycle later. Until then reads leave at once.
  assign checking     = |record_valid_q;
  assign read_new     = read_i && !checking;

  always_comb begin
    check_hit = 1'b0;
    for (int i = 0; i < FailedLines; i++) begin
      if (record_valid_q[i] && (record_line_q[i] == check_line_q)) begin
        check_hit = 1'b1;
      end
    end
  end

  assign check_pass = check_valid_q && !check_hit;
  assign check_fail = check_valid_q && check_hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q <= 1'b0;
    end else begin
      check_valid_q <= read_i && checking;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_i) begin
      check_slot_q <= read_slot_i;
      check_line_q <= read_line_i;
    end
  end
  assign ar_load_line = ar_valid ? line_i[ar_slot] : read_line_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_axi_arvalid_o <= 1'b0;
      m_axi_arid_o    <= '0;
      m_axi_araddr_o  <= '0;
    end else if (ar_pop || ar_direct) begin
      m_axi_arvalid_o <= 1'b1;
      m_axi_arid_o    <= AxiIdWidth'(ar_load_slot);
      m_axi_araddr_o  <= map_base_i + (AxiAddrWidth'(ar_load_line) << LineBytesShift);
    end else if (m_axi_arready_i) begin
      m_axi_arvalid_o <= 1'b0;
    end
  end

  assign m_axi_arlen_o   = 8'd0;
  assign m_axi_arsize_o  = 3'd5;
  assign m_axi_arburst_o = 2'b01;

  // AXI read data
  aqf_fifo #(
      .T    (read_fill_t),
      .Depth(2)
  ) u_r (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (m_axi_rvalid_i && !r_direct),
      .in_ready_o (r_in_ready),
      .in_data_i  ({slot_t'(m_axi_rid_i), r_error_in, m_axi_rdata_i}),
      .out_valid_o(r_valid),
      .out_ready_i(r_pop),
      .out_data_o (r_head),
      .count_o    (r_count)
  );

  assign m_axi_rready_o = r_in_ready;

  // Fills from the write-back buffer
  aqf_fifo #(
      .T    (local_fill_t),
      .Depth(MissSlots)
  ) u_local (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (local_i),
      .in_ready_o (local_in_ready),
      .in_data_i  ({local_slot_i, local_index_i}),
      .out_valid_o(local_valid),
      .out_ready_i(local_pop),
      .out_data_o (local_head),
      .count_o    (local_count)
  );

  // Slots that failed, waiting for the fill register
  aqf_fifo #(
      .T    (slot_t),
      .Depth(MissSlots)
  ) u_fail (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (fail_push),
      .in_ready_o (fail_in_ready),
      .in_data_i  (fail_push_slot),
      .out_valid_o(fail_valid),
      .out_ready_i(fail_pop),
      .out_data_o (fail_slot),
      .count_o    (fail_count)
  );

  // Fill register loads, from the write-back buffer first. A victim
  // evicted one cycle ahead of the miss writes its data in the cycle this
  // read could happen, so the read waits for the entry's data. The register
  // is kept free for the two cycles of that read. Good read data skips its
  // queue when nothing is ahead of it, and failed slots come last.
  assign r_error_in = m_axi_rresp_i != AxiRespOkay;
  assign fill_load_free = (!fill_valid_q || fill_take_i) && !local_read_q && !local_data_q;
  assign local_pop = fill_load_free && local_valid && wb_data_ready_i[local_head.index];
  assign r_pop_fill = fill_load_free && !local_pop && r_valid && !r_head.error;
  assign r_direct = fill_load_free && !local_pop && !r_valid && m_axi_rvalid_i && !r_error_in;
  assign fail_pop = fill_load_free && !local_pop && !r_pop_fill && !r_direct && fail_valid;
  assign fill_load = local_data_q || r_pop_fill || r_direct || fail_pop;
  assign fill_load_slot  = local_data_q ? local_data_slot_q : r_pop_fill ? r_head.slot :
      fail_pop ? fail_slot : slot_t'(m_axi_rid_i);

  // A failed read leaves a record and goes back to the address queue, where
  // it waits while stage 2 or the check pushes a new read. The response that
  // takes its count past the limit fails the slot instead.
  assign r_pop_error     = r_valid && r_head.error && !error_valid_q && !fatal_record_q &&
      !read_i && !check_valid_q;
  assign fatal = r_pop_error && (error_count_q[r_head.slot] >= retry_limit_i);
  assign retry_read = r_pop_error && !fatal;
  assign r_pop = r_pop_fill || r_pop_error;
  assign fail_push = fatal || check_fail;
  assign fail_push_slot = check_fail ? check_slot_q : r_head.slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      failed_q       <= '0;
      record_valid_q <= '0;
      record_next_q  <= '0;
      for (int i = 0; i < MissSlots; i++) begin
        error_count_q[i] <= '0;
      end
    end else begin
      if (retry_read) begin
        error_count_q[r_head.slot] <= error_count_q[r_head.slot] + 1'b1;
      end
      if (read_i) begin
        error_count_q[read_slot_i] <= '0;
        failed_q[read_slot_i]      <= 1'b0;
      end
      if (local_i) begin
        failed_q[local_slot_i] <= 1'b0;
      end
      if (fail_pop) begin
        failed_q[fail_slot] <= 1'b1;
      end
      if (fatal) begin
        record_valid_q[record_next_q] <= 1'b1;
        record_next_q                 <= record_next_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fatal) begin
      record_line_q[record_next_q] <= line_i[r_head.slot];
    end
  end

  assign fatal_o         = fatal;
  assign slot_failed_o   = failed_q;

  assign wb_read_o       = local_pop;
  assign wb_read_index_o = local_head.index;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      local_read_q      <= 1'b0;
      local_data_q      <= 1'b0;
      local_slot_q      <= '0;
      local_data_slot_q <= '0;
      fill_valid_q      <= 1'b0;
      fill_first_q      <= 1'b0;
      fill_dirty_q      <= 1'b0;
      fill_failed_q     <= 1'b0;
      fill_slot_q       <= '0;
    end else begin
      local_read_q      <= local_pop;
      local_data_q      <= local_read_q;
      local_data_slot_q <= local_slot_q;
      if (local_pop) begin
        local_slot_q <= local_head.slot;
      end
      if (fill_load) begin
        fill_valid_q  <= 1'b1;
        fill_first_q  <= 1'b1;
        fill_dirty_q  <= 1'b0;
        fill_failed_q <= fail_pop;
        fill_slot_q   <= fill_load_slot;
      end else if (fill_take_i) begin
        fill_valid_q <= 1'b0;
      end else if (early_take_i) begin
        fill_first_q <= 1'b0;
        fill_dirty_q <= early_applied;
      end
    end
  end

  // The early answer's write goes into the line before it is installed
  always_ff @(posedge clk_i) begin
    if (local_data_q) begin
      fill_data_q <= wb_read_data_i;
    end else if (r_pop_fill) begin
      fill_data_q <= r_head.data;
    end else if (r_direct) begin
      fill_data_q <= m_axi_rdata_i;
    end else if (early_take_i && early_applied) begin
      fill_data_q[early_waiter.index*MapEntryWidth+:MapEntryWidth] <= early_waiter.new_entry;
    end
  end

  // First waiter, kept in its miss slot
  assign early_wait   = fill_valid_q && fill_first_q;
  assign early_waiter = waiter_i;
  assign early_old    = fill_data_q[early_waiter.index*MapEntryWidth+:MapEntryWidth];

  always_comb begin
    unique case (early_waiter.op)
      MapUpdate: early_applied = !fill_failed_q;
      MapCas:    early_applied = !fill_failed_q && (early_old == early_waiter.expected);
      default:   early_applied = 1'b0;
    endcase
  end

  assign early_valid_o            = early_wait;
  assign early_port_o             = early_waiter.port;
  assign early_writes_o           = op_writes(early_waiter.op) && !fill_failed_q;
  assign early_rsp_o.ctx          = early_waiter.ctx;
  assign early_rsp_o.lpn          = {line_i[fill_slot_q], early_waiter.index};
  assign early_rsp_o.old_entry    = fill_failed_q ? MapLost : early_old;
  assign early_rsp_o.applied      = early_applied;
  assign early_rsp_o.failed       = fill_failed_q;
  assign early_applied_o          = early_applied;
  assign early_change_o.old_entry = early_old;
  assign early_change_o.new_entry = early_waiter.new_entry;

  // The fill is offered once its first waiter has been answered
  assign fill_valid_o             = fill_valid_q && !fill_first_q;
  assign fill_slot_o              = fill_slot_q;
  assign fill_data_o              = fill_data_q;
  assign fill_dirty_o             = fill_dirty_q;
  assign fill_failed_o            = fill_failed_q;

  // Read error records, the fatal one after the response's own
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_valid_q  <= 1'b0;
      error_fatal_q  <= 1'b0;
      fatal_record_q <= 1'b0;
      error_line_q   <= '0;
    end else if (r_pop_error) begin
      error_valid_q  <= 1'b1;
      error_fatal_q  <= 1'b0;
      fatal_record_q <= fatal;
      error_line_q   <= line_i[r_head.slot];
    end else if (error_ready_i && fatal_record_q) begin
      error_fatal_q  <= 1'b1;
      fatal_record_q <= 1'b0;
    end else if (error_ready_i) begin
      error_valid_q <= 1'b0;
    end
  end

  always_comb begin
    error_o      = '0;
    error_o.kind = error_fatal_q ? ErrMapFatal : ErrMapRead;
    error_o.lpn  = host_lpn_t'({error_line_q, entry_index_t'(0)});
  end

  assign error_valid_o = error_valid_q;

  assign load_o = fill_load;

  `AQF_ASSERT_HANDSHAKE(fill_ar, m_axi_arvalid_o, m_axi_arready_i, {m_axi_arid_o, m_axi_araddr_o},
                        clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(fill_arvalid_known, m_axi_arvalid_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(fill_rready_known, m_axi_rready_o, clk_i, rst_ni)
  `AQF_ASSERT_NEVER_FULL_PUSH(fill_ar_push, (read_i && !ar_direct) || retry_read, !ar_in_ready,
                              clk_i, rst_ni)
  `AQF_ASSERT_NEVER_FULL_PUSH(fill_local_push, local_i, !local_in_ready, clk_i, rst_ni)
  `AQF_ASSERT(
      fill_rid_reading,
      !m_axi_rvalid_i || (active_i[slot_t'(m_axi_rid_i)] && !no_way_i[slot_t'(m_axi_rid_i)]),
      clk_i, rst_ni)
  `AQF_ASSERT(fill_rlast, !m_axi_rvalid_i || m_axi_rlast_i, clk_i, rst_ni)
  `AQF_ASSERT(fill_early_waiting, !early_take_i || early_wait, clk_i, rst_ni)
  `AQF_ASSERT(fill_answered, !fill_take_i || (fill_valid_q && !fill_first_q), clk_i, rst_ni)
  `AQF_ASSERT(fill_retry_alone, !retry_read || !((read_new && !ar_direct) || check_pass), clk_i,
              rst_ni)
  `AQF_ASSERT_NEVER_FULL_PUSH(fill_fail_push, fail_push, !fail_in_ready, clk_i, rst_ni)
  `AQF_ASSERT(fill_fail_alone, !(fatal && check_fail), clk_i, rst_ni)
  `AQF_ASSERT(fill_fatal_record_valid, !fatal_record_q || error_valid_q, clk_i, rst_ni)
  `AQF_ASSERT(fill_load_free_register, !fill_load || !fill_valid_q || fill_take_i, clk_i, rst_ni)
  `AQF_ASSERT_HANDSHAKE(fill_error, error_valid_o, error_ready_i, error_o, clk_i, rst_ni)

endmodule
