// Write-back buffer of the map cache and the AXI write channels. A dirty
// victim or a cleaned line takes an entry, which is sent as one AXI write
// with the entry index as AWID and freed by its B response. A line that is
// still in the buffer is served from here on a miss, and a second copy of one
// line waits for the first one's B response because AXI does not order
// writes with different IDs. A write answered with an error is logged and
// sent again until its error count passes the retry limit, and then the
// entry is kept for good and never sent again. A retry goes out from the
// line's newest copy: a newer copy waiting behind the failed one takes over
// its count, and the older copy is dropped.

`include "aqf_assert.svh"

module aqf_map_wb
  import aqf_pkg::*;
  import aqf_map_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic [AxiAddrWidth-1:0] map_base_i,
    input  logic [             7:0] retry_limit_i,
    output logic                    fatal_o,

    // Allocation, pipeline stage 2. Spare is high while more entries are
    // free than the host read share.
    output logic      free_valid_o,
    output wb_index_t free_index_o,
    output logic      spare_o,
    input  logic      alloc_i,
    input  line_t     alloc_line_i,

    // Ordering behind older copies, stage 3
    input logic      link_i,
    input wb_index_t link_index_i,
    input line_t     link_line_i,

    // Lookup for a miss, stage 2
    input  logic      lookup_i,
    input  line_t     lookup_line_i,
    output logic      lookup_hit_o,
    output wb_index_t lookup_index_o,

    // Line data, stage 5
    input logic       write_i,
    input wb_index_t  write_index_i,
    input line_data_t write_data_i,

    // Fill read, data two cycles later
    input  logic       fill_read_i,
    input  wb_index_t  fill_index_i,
    output line_data_t fill_data_o,

    output logic [WritebackLines-1:0] data_ready_o,
    output logic freed_o,
    output logic empty_o,

    // Write error records
    output logic        error_valid_o,
    input  logic        error_ready_i,
    output err_record_t error_o,

    // AXI write channels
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
    input  logic [               1:0] m_axi_bresp_i
);

  logic       [WritebackLines-1:0] used_q;
  logic       [WritebackLines-1:0] pinned_q;
  logic                            spare_q;
  logic       [WritebackLines-1:0] ready_q;
  logic       [WritebackLines-1:0] sent_q;
  logic       [WritebackLines-1:0] held_q;
  logic       [WritebackLines-1:0] newest_q;
  wb_index_t                       held_by_q       [WritebackLines];
  line_t                           line_q          [WritebackLines];

  logic       [WritebackLines-1:0] lookup_match;
  logic       [WritebackLines-1:0] link_match;
  logic       [WritebackLines-1:0] send_candidates;
  logic                            link_found;
  logic                            link_forward;
  wb_index_t                       link_prev;
  wb_index_t                       send_index;
  logic                            send_pick;
  logic                            send_read_q;
  logic                            send_data_q;
  wb_index_t                       send_index_q;
  wb_index_t                       send_data_index_q;
  logic                            aw_pending_q;
  logic                            w_pending_q;
  logic                            bresp;
  logic                            bresp_ok;
  logic                            bresp_error;
  wb_index_t                       bid;
  logic                            error_valid_q;
  logic                            error_fatal_q;
  logic                            fatal_record_q;
  line_t                           error_line_q;

  // Error counts and takeovers by a newer copy
  logic       [               7:0] error_count_q   [WritebackLines];
  logic       [WritebackLines-1:0] failed_q;
  logic                            fatal;
  logic       [WritebackLines-1:0] successor_match;
  logic                            successor_found;
  wb_index_t                       successor;
  logic                            bresp_takeover;
  logic                            link_takeover;

  logic                            ram_read;
  wb_index_t                       ram_read_index;
  line_data_t                      ram_read_data;

  // B is taken only while the error record register is free
  assign bresp       = m_axi_bvalid_i && m_axi_bready_o;
  assign bresp_ok    = bresp && (m_axi_bresp_i == AxiRespOkay);
  assign bresp_error = bresp && (m_axi_bresp_i != AxiRespOkay);
  assign bid         = wb_index_t'(m_axi_bid_i);

  // Free entry
  always_comb begin
    free_valid_o = 1'b0;
    free_index_o = '0;
    for (int i = WritebackLines - 1; i >= 0; i--) begin
      if (!used_q[i] && !pinned_q[i]) begin
        free_valid_o = 1'b1;
        free_index_o = wb_index_t'(i);
      end
    end
  end

  // Entries beyond the host read share, counted from this cycle's state
  // less this cycle's allocation. A free entry shows a cycle late, which
  // only delays the misses of the other ports.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spare_q <= 1'b0;
    end else begin
      spare_q <= 32'($countones(~(used_q | pinned_q))) > (HostReadWritebackLines + 32'(alloc_i));
    end
  end

  assign spare_o = spare_q;

  // Newest copy of a line
  always_comb begin
    for (int i = 0; i < WritebackLines; i++) begin
      lookup_match[i] = used_q[i] && newest_q[i] && (line_q[i] == lookup_line_i);
      link_match[i] = used_q[i] && newest_q[i] && (line_q[i] == link_line_i) &&
          (wb_index_t'(i) != link_index_i);
    end
  end

  // A victim linked in this cycle is the newest copy of its line, and the
  // older copy it replaces still looks newest until the cycle ends
  assign link_forward = link_i && (link_line_i == lookup_line_i);

  always_comb begin
    lookup_hit_o   = link_forward || (|lookup_match);
    lookup_index_o = '0;
    link_found     = |link_match;
    link_prev      = '0;
    for (int i = WritebackLines - 1; i >= 0; i--) begin
      if (lookup_match[i]) begin
        lookup_index_o = wb_index_t'(i);
      end
      if (link_match[i]) begin
        link_prev = wb_index_t'(i);
      end
    end
    if (link_forward) begin
      lookup_index_o = link_index_i;
    end
  end

  // The copy held behind an entry
  always_comb begin
    successor = '0;
    for (int i = 0; i < WritebackLines; i++) begin
      successor_match[i] = used_q[i] && held_q[i] && (held_by_q[i] == bid);
    end
    successor_found = |successor_match;
    for (int i = WritebackLines - 1; i >= 0; i--) begin
      if (successor_match[i]) begin
        successor = wb_index_t'(i);
      end
    end
  end

  // A failed write is sent again from its newest copy. A newer copy that
  // exists already takes over at the response, one linked later takes over
  // at its link if the retry has not gone out yet.
  assign fatal = bresp_error && (error_count_q[bid] >= retry_limit_i);
  assign bresp_takeover = bresp_error && successor_found;
  assign link_takeover = link_i && link_found &&
      (failed_q[link_prev] || (!sent_q[link_prev] && (error_count_q[link_prev] != '0) &&
                               !(send_pick && (send_index == link_prev))));

  // Next write to send
  assign send_candidates = used_q & ready_q & ~sent_q & ~held_q & ~failed_q;

  always_comb begin
    send_index = '0;
    for (int i = WritebackLines - 1; i >= 0; i--) begin
      if (send_candidates[i]) begin
        send_index = wb_index_t'(i);
      end
    end
  end

  assign send_pick = (|send_candidates) && !fill_read_i && !send_read_q && !send_data_q &&
      !aw_pending_q && !w_pending_q;

  // Entry state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q   <= '0;
      pinned_q <= '0;
      ready_q  <= '0;
      sent_q   <= '0;
      held_q   <= '0;
      newest_q <= '0;
      failed_q <= '0;
      for (int i = 0; i < WritebackLines; i++) begin
        error_count_q[i] <= '0;
      end
    end else begin
      if (bresp_error) begin
        sent_q[bid] <= 1'b0;
        if (bresp_takeover) begin
          used_q[bid]              <= 1'b0;
          held_q[successor]        <= 1'b0;
          failed_q[successor]      <= fatal;
          error_count_q[successor] <= error_count_q[bid] + 1'b1;
        end else if (fatal) begin
          failed_q[bid] <= 1'b1;
        end else begin
          error_count_q[bid] <= error_count_q[bid] + 1'b1;
        end
      end
      if (bresp_ok) begin
        used_q[bid]   <= 1'b0;
        sent_q[bid]   <= 1'b0;
        newest_q[bid] <= 1'b0;
        for (int i = 0; i < WritebackLines; i++) begin
          if (held_q[i] && (held_by_q[i] == bid)) begin
            held_q[i] <= 1'b0;
          end
        end
      end
      if (alloc_i) begin
        used_q[free_index_o] <= 1'b1;
        ready_q[free_index_o] <= 1'b0;
        sent_q[free_index_o] <= 1'b0;
        held_q[free_index_o] <= 1'b0;
        newest_q[free_index_o] <= 1'b0;
        failed_q[free_index_o] <= 1'b0;
        error_count_q[free_index_o] <= '0;
      end
      if (link_i) begin
        newest_q[link_index_i] <= 1'b1;
        if (link_takeover) begin
          newest_q[link_prev]         <= 1'b0;
          used_q[link_prev]           <= 1'b0;
          failed_q[link_prev]         <= 1'b0;
          failed_q[link_index_i]      <= failed_q[link_prev];
          error_count_q[link_index_i] <= error_count_q[link_prev];
        end else if (link_found) begin
          newest_q[link_prev] <= 1'b0;
          if (!(bresp_ok && (bid == link_prev))) begin
            held_q[link_index_i] <= 1'b1;
          end
        end
      end
      if (lookup_i && lookup_hit_o) begin
        pinned_q[lookup_index_o] <= 1'b1;
      end
      if (fill_read_i) begin
        pinned_q[fill_index_i] <= 1'b0;
      end
      if (write_i) begin
        ready_q[write_index_i] <= 1'b1;
      end
      if (send_pick) begin
        sent_q[send_index] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      line_q[free_index_o] <= alloc_line_i;
    end
    if (link_i && link_found) begin
      held_by_q[link_index_i] <= link_prev;
    end
  end

  // Line data, with registered inputs so that every macro pin comes from a
  // flop. A read sees the data written a cycle or more before it.
  assign ram_read       = fill_read_i || send_pick;
  assign ram_read_index = fill_read_i ? fill_index_i : send_index;

  aqf_ram_2p_reg #(
      .Depth(WritebackLines),
      .Width(AxiDataWidth)
  ) u_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (write_i),
      .wr_addr_i(write_index_i),
      .wr_data_i(write_data_i),
      .rd_en_i  (ram_read),
      .rd_addr_i(ram_read_index),
      .rd_data_o(ram_read_data)
  );

  assign fill_data_o = ram_read_data;

  // AXI write address and data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_read_q       <= 1'b0;
      send_data_q       <= 1'b0;
      send_index_q      <= '0;
      send_data_index_q <= '0;
      aw_pending_q      <= 1'b0;
      w_pending_q       <= 1'b0;
      m_axi_awid_o      <= '0;
      m_axi_awaddr_o    <= '0;
    end else begin
      send_read_q       <= send_pick;
      send_data_q       <= send_read_q;
      send_data_index_q <= send_index_q;
      if (send_pick) begin
        send_index_q <= send_index;
      end
      if (send_data_q) begin
        aw_pending_q   <= 1'b1;
        w_pending_q    <= 1'b1;
        m_axi_awid_o   <= AxiIdWidth'(send_data_index_q);
        m_axi_awaddr_o <= map_base_i +
            (AxiAddrWidth'(line_q[send_data_index_q]) << LineBytesShift);
      end else begin
        if (m_axi_awready_i) begin
          aw_pending_q <= 1'b0;
        end
        if (m_axi_wready_i) begin
          w_pending_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_axi_wdata_o <= '0;
    end else if (send_data_q) begin
      m_axi_wdata_o <= ram_read_data;
    end
  end

  assign m_axi_awvalid_o = aw_pending_q;
  assign m_axi_awlen_o   = 8'd0;
  assign m_axi_awsize_o  = 3'd5;
  assign m_axi_awburst_o = 2'b01;
  assign m_axi_wvalid_o  = w_pending_q;
  assign m_axi_wstrb_o   = '1;
  assign m_axi_wlast_o   = 1'b1;
  assign m_axi_bready_o  = !error_valid_q;

  assign freed_o         = bresp_ok || bresp_takeover || link_takeover;
  assign fatal_o         = fatal;
  assign data_ready_o    = ready_q;
  assign empty_o         = !(|used_q) && !(|pinned_q);

  // Write error records, the fatal one after the response's own
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_valid_q  <= 1'b0;
      error_fatal_q  <= 1'b0;
      fatal_record_q <= 1'b0;
      error_line_q   <= '0;
    end else if (bresp_error) begin
      error_valid_q  <= 1'b1;
      error_fatal_q  <= 1'b0;
      fatal_record_q <= fatal;
      error_line_q   <= line_q[bid];
    end else if (error_ready_i && fatal_record_q) begin
      error_fatal_q  <= 1'b1;
      fatal_record_q <= 1'b0;
    end else if (error_ready_i) begin
      error_valid_q <= 1'b0;
    end
  end

  always_comb begin
    error_o      = '0;
    error_o.kind = error_fatal_q ? ErrMapFatal : ErrMapWrite;
    error_o.lpn  = host_lpn_t'({error_line_q, entry_index_t'(0)});
  end

  assign error_valid_o = error_valid_q;

  `AQF_ASSERT_HANDSHAKE(wb_error, error_valid_o, error_ready_i, error_o, clk_i, rst_ni)
  `AQF_ASSERT_HANDSHAKE(wb_aw, m_axi_awvalid_o, m_axi_awready_i, {m_axi_awid_o, m_axi_awaddr_o},
                        clk_i, rst_ni)
  `AQF_ASSERT_HANDSHAKE(wb_w, m_axi_wvalid_o, m_axi_wready_i, m_axi_wdata_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(wb_awvalid_known, m_axi_awvalid_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(wb_wvalid_known, m_axi_wvalid_o, clk_i, rst_ni)
  // The other ports and the cleans keep at least one entry
  `AQF_ASSERT_INIT(wb_share_below_size, HostReadWritebackLines < WritebackLines)

  `AQF_ASSERT(wb_alloc_free, !alloc_i || free_valid_o, clk_i, rst_ni)
  `AQF_ASSERT(wb_spare_free, !spare_o ||
              (32'($countones(~(used_q | pinned_q))) > HostReadWritebackLines), clk_i, rst_ni)
  `AQF_ASSERT(wb_bid_sent, !bresp || (used_q[bid] && sent_q[bid]), clk_i, rst_ni)
  `AQF_ASSERT(wb_write_allocated, !write_i || (used_q[write_index_i] && !ready_q[write_index_i]),
              clk_i, rst_ni)
  `AQF_ASSERT(wb_fill_pinned, !fill_read_i || (pinned_q[fill_index_i] && ready_q[fill_index_i]),
              clk_i, rst_ni)
  `AQF_ASSERT(wb_one_newest, $onehot0(lookup_match), clk_i, rst_ni)
  `AQF_ASSERT(wb_one_successor, $onehot0(successor_match) || !bresp_error, clk_i, rst_ni)
  `AQF_ASSERT(wb_failed_unsent, (failed_q & sent_q) == '0, clk_i, rst_ni)
  `AQF_ASSERT(wb_fatal_record_valid, !fatal_record_q || error_valid_q, clk_i, rst_ni)

endmodule
