// Die scheduler. Requests from the enqueue ports take a descriptor from a
// shared pool and join one of five class queues of their die, kept in the
// slice of the die's channel. Each die runs
// one operation at a time, picked in class order, and suspends a program or
// erase for queued host reads. Each channel sends its dies' commands as beats
// and routes completions back to the enqueuing port by command id. After
// reset nothing is issued until every channel has drained.

`include "aqf_assert.svh"

module aqf_diesched
  import aqf_pkg::*;
  import aqf_diesched_pkg::*;
#(
    parameter int unsigned Ports   = 5,
    parameter int unsigned MapPort = 4
) (
    input  logic              clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions use the reset as their disable condition.
    input  logic              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the suspend holds, the erase age limit and the GC start are used.
    input  cfg_t              cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  superblock_count_t free_count_i,
    output logic              init_done_o,
    output logic              drained_o,

    // Enqueue and completion per port
    input  logic     [Ports-1:0] req_valid_i,
    output logic     [Ports-1:0] req_ready_o,
    input  die_req_t             req_i      [Ports],
    output logic     [Ports-1:0] cpl_valid_o,
    input  logic     [Ports-1:0] cpl_ready_i,
    output die_cpl_t             cpl_o      [Ports],

    // Pending-program table
    output logic          [Channels-1:0] pend_rd_en_o,
    output pending_addr_t                pend_rd_addr_o[Channels],
    input  pending_unit_t                pend_rd_data_i[Channels],

    // Flash channels
    output logic        [Channels-1:0] fcmd_valid_o,
    input  logic        [Channels-1:0] fcmd_ready_i,
    output flash_beat_t                fcmd_o      [Channels],
    input  logic        [Channels-1:0] fcpl_valid_i,
    output logic        [Channels-1:0] fcpl_ready_o,
    input  flash_cpl_t                 fcpl_i      [Channels],
    input  logic        [Channels-1:0] fch_idle_i,
    output logic                       flash_halt_o
);

  localparam int unsigned OtherPorts = Ports - 1;
  localparam int unsigned OtherIndexWidth = (OtherPorts > 1) ? $clog2(OtherPorts) : 1;
  localparam int unsigned ChannelIndexWidth = (Channels > 1) ? $clog2(Channels) : 1;
  localparam int unsigned CplDepth = 2;

  // Cycle count for erase ages
  cycle_t now_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  // Channel drain after reset
  logic halt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halt_q <= 1'b1;
    end else if (&fch_idle_i) begin
      halt_q <= 1'b0;
    end
  end

  assign flash_halt_o = halt_q;
  assign drained_o    = !halt_q;

  // Descriptor pool
  logic     init_done;
  logic     alloc_valid;
  logic     alloc_take;
  cmd_id_t  alloc_id;
  logic     free_valid;
  release_t released;

  aqf_diesched_pool u_pool (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .init_done_o  (init_done),
      .alloc_valid_o(alloc_valid),
      .alloc_take_i (alloc_take),
      .alloc_id_o   (alloc_id),
      .free_valid_i (free_valid),
      .free_id_i    (released.id)
  );

  assign init_done_o = init_done;

  // Enqueue arbitration. The host-read port wins unless it won the last
  // cycle while another port waited, so it never waits more than a cycle and
  // never starves the others. A request of any class but host read is
  // offered only while the flag of its port allows another held descriptor.
  logic                              other_open_q;
  logic                              map_open_q;
  logic        [          Ports-1:0] host_class;
  logic        [          Ports-1:0] class_open;
  logic        [          Ports-1:0] offer_valid;
  logic                              enq_open;
  logic                              host_last_q;
  logic                              others_waiting;
  logic                              take_host;
  logic        [     OtherPorts-1:0] other_valid;
  logic        [     OtherPorts-1:0] other_ready;
  die_req_t                          other_req        [OtherPorts];
  logic                              other_pick_valid;
  die_req_t                          other_pick;
  logic        [OtherIndexWidth-1:0] other_index;
  logic                              enq_fire;
  die_req_t                          enq_req;
  port_index_t                       enq_port;

  always_comb begin
    for (int unsigned p = 0; p < Ports; p++) begin
      host_class[p] = req_i[p].cls == ClassHostRead;
      class_open[p] = host_class[p] || ((p == MapPort) ? map_open_q : other_open_q);
    end
  end

  assign offer_valid    = req_valid_i & class_open;
  assign enq_open       = init_done && !halt_q && alloc_valid;
  assign others_waiting = |offer_valid[Ports-1:1];
  assign take_host      = offer_valid[0] && !(host_last_q && others_waiting);

  always_comb begin
    for (int unsigned p = 0; p < OtherPorts; p++) begin
      other_valid[p] = offer_valid[p+1];
      other_req[p]   = req_i[p+1];
    end
  end

  // An offer that waits here stays open, because only its own take can
  // raise the held count.
  aqf_rr_arb #(
      .T     (die_req_t),
      .Inputs(OtherPorts)
  ) u_enq_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (other_valid),
      .in_ready_o (other_ready),
      .in_data_i  (other_req),
      .out_valid_o(other_pick_valid),
      .out_ready_i(enq_open && !take_host),
      .out_data_o (other_pick),
      .out_index_o(other_index)
  );

  assign req_ready_o = {other_ready, enq_open && take_host};
  assign enq_fire    = enq_open && (take_host || other_pick_valid);
  assign enq_req     = take_host ? req_i[0] : other_pick;
  assign enq_port    = take_host ? '0 : port_index_t'(other_index) + 1'b1;
  assign alloc_take  = enq_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_last_q <= 1'b0;
    end else if (enq_open) begin
      host_last_q <= take_host;
    end
  end

  // Descriptors held by the other classes. Both outcomes of each compare
  // are ready before the accept is known, so the accept only selects one.
  held_count_t other_held_q;
  held_count_t held_after_release;
  logic        other_accept;
  logic        other_release;

  assign other_accept       = enq_fire && (enq_req.cls != ClassHostRead);
  assign other_release      = free_valid && !released.host;
  assign held_after_release = other_held_q - held_count_t'(other_release);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      other_held_q <= '0;
      other_open_q <= 1'b1;
      map_open_q   <= 1'b1;
    end else begin
      other_held_q <= held_after_release + held_count_t'(other_accept);
      if (other_accept) begin
        other_open_q <= held_after_release < held_count_t'(OtherHeldLimit - 1);
        map_open_q   <= held_after_release < held_count_t'(MapHeldLimit - 1);
      end else begin
        other_open_q <= held_after_release < held_count_t'(OtherHeldLimit);
        map_open_q   <= held_after_release < held_count_t'(MapHeldLimit);
      end
    end
  end

  // Enqueue stage: descriptor write, and the list append steered to the
  // channel of its die
  logic                       enq_valid_q;
  logic        [Channels-1:0] append_valid_q;
  die_req_t                   enq_req_q;
  port_index_t                enq_port_q;
  cmd_id_t                    enq_id_q;
  desc_t                      enq_desc;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enq_valid_q    <= 1'b0;
      append_valid_q <= '0;
      enq_req_q      <= '0;
      enq_port_q     <= '0;
      enq_id_q       <= '0;
    end else begin
      enq_valid_q <= enq_fire;
      for (int unsigned c = 0; c < Channels; c++) begin
        append_valid_q[c] <= enq_fire && (die_channel(enq_req.die) == channel_t'(c));
      end
      if (enq_fire) begin
        enq_req_q  <= enq_req;
        enq_port_q <= enq_port;
        enq_id_q   <= alloc_id;
      end
    end
  end

  assign enq_desc = '{
          planes: enq_req_q.planes,
          block: enq_req_q.block,
          page: enq_req_q.page,
          unit: enq_req_q.unit,
          count: enq_req_q.count,
          to_host: enq_req_q.to_host,
          handle: enq_req_q.handle,
          ctx: enq_req_q.ctx,
          port: enq_port_q
      };

  // Shared descriptor read, host reads first
  logic      [         Channels-1:0] rd_req_valid;
  logic      [         Channels-1:0] rd_req_grant;
  cmd_id_t                           rd_req_id       [Channels];
  op_class_e                         rd_req_cls      [Channels];
  logic      [         Channels-1:0] rd_host_valid;
  logic      [         Channels-1:0] rd_other_valid;
  logic      [         Channels-1:0] rd_host_grant;
  logic      [         Channels-1:0] rd_other_grant;
  logic                              rd_host_found;
  logic                              rd_other_found;
  /* verilator lint_off UNUSEDSIGNAL */
  // The granted channel keeps its own pop, so the index is not needed.
  logic      [ChannelIndexWidth-1:0] rd_host_index;
  logic      [ChannelIndexWidth-1:0] rd_other_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              rd_fire;
  logic      [         Channels-1:0] rd_granted_q;
  logic      [         Channels-1:0] rd_data_valid_q;
  desc_t                             rd_desc;
  cmd_id_t                           rd_host_id;
  cmd_id_t                           rd_other_id;

  always_comb begin
    for (int unsigned c = 0; c < Channels; c++) begin
      rd_host_valid[c]  = rd_req_valid[c] && (rd_req_cls[c] == ClassHostRead);
      rd_other_valid[c] = rd_req_valid[c] && (rd_req_cls[c] != ClassHostRead);
    end
  end

  aqf_rr_arb #(
      .T     (cmd_id_t),
      .Inputs(Channels)
  ) u_rd_host_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rd_host_valid),
      .in_ready_o (rd_host_grant),
      .in_data_i  (rd_req_id),
      .out_valid_o(rd_host_found),
      .out_ready_i(1'b1),
      .out_data_o (rd_host_id),
      .out_index_o(rd_host_index)
  );

  aqf_rr_arb #(
      .T     (cmd_id_t),
      .Inputs(Channels)
  ) u_rd_other_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rd_other_valid),
      .in_ready_o (rd_other_grant),
      .in_data_i  (rd_req_id),
      .out_valid_o(rd_other_found),
      .out_ready_i(!rd_host_found),
      .out_data_o (rd_other_id),
      .out_index_o(rd_other_index)
  );

  assign rd_req_grant = rd_host_grant | rd_other_grant;
  assign rd_fire      = rd_host_found || rd_other_found;

  // The descriptor and the next pointer arrive two cycles after the grant
  cmd_id_t rd_id;

  assign rd_id = rd_host_found ? rd_host_id : rd_other_id;

  aqf_ram_2p_reg #(
      .Depth(Descriptors),
      .Width($bits(desc_t))
  ) u_desc (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (enq_valid_q),
      .wr_addr_i(enq_id_q),
      .wr_data_i(enq_desc),
      .rd_en_i  (rd_fire),
      .rd_addr_i(rd_id),
      .rd_data_o(rd_desc)
  );

  // Next pointers of every list. The channels register their link writes,
  // and the appends, one a cycle, leave at most one of them valid.
  logic    [Channels-1:0] link_wr_valid;
  cmd_id_t                link_wr_addr    [Channels];
  link_t                  link_wr_data    [Channels];
  logic                   link_write;
  cmd_id_t                link_write_addr;
  link_t                  link_write_data;
  link_t                  link_rd_data;

  always_comb begin
    link_write_addr = '0;
    link_write_data = '0;
    for (int unsigned c = 0; c < Channels; c++) begin
      if (link_wr_valid[c]) begin
        link_write_addr = link_write_addr | link_wr_addr[c];
        link_write_data = link_write_data | link_wr_data[c];
      end
    end
  end

  assign link_write = |link_wr_valid;

  aqf_ram_2p_reg #(
      .Depth(Descriptors),
      .Width($bits(link_t))
  ) u_links (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (link_write),
      .wr_addr_i(link_write_addr),
      .wr_data_i(link_write_data),
      .rd_en_i  (rd_fire),
      .rd_addr_i(rd_id),
      .rd_data_o(link_rd_data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_granted_q    <= '0;
      rd_data_valid_q <= '0;
    end else begin
      rd_granted_q    <= rd_req_grant;
      rd_data_valid_q <= rd_granted_q;
    end
  end

  // Free count at or below the GC start makes every erase urgent
  logic free_low_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_low_q <= 1'b0;
    end else begin
      free_low_q <= free_count_i <= cfg_i.gc_start;
    end
  end

  // Channels
  logic        [Channels-1:0] chan_cpl_valid;
  logic        [Channels-1:0] chan_cpl_take;
  port_index_t                chan_cpl_port   [Channels];
  die_cpl_t                   chan_cpl        [Channels];
  logic        [Channels-1:0] chan_free_valid;
  logic        [Channels-1:0] chan_free_ready;
  release_t                   chan_free       [Channels];

  for (genvar c = 0; c < Channels; c++) begin : g_chan
    aqf_diesched_chan #(
        .Channel(c)
    ) u_chan (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .hold_i           (cfg_i.suspend_hold),
        .hold_last_i      (cfg_i.suspend_hold_last),
        .halt_i           (halt_q),
        .now_i            (now_q),
        .erase_age_limit_i(cfg_i.erase_age_limit),
        .free_low_i       (free_low_q),
        .append_valid_i   (append_valid_q[c]),
        .append_die_i     (die_in_channel(enq_req_q.die)),
        .append_cls_i     (enq_req_q.cls),
        .append_id_i      (enq_id_q),
        .rd_req_valid_o   (rd_req_valid[c]),
        .rd_req_grant_i   (rd_req_grant[c]),
        .rd_req_id_o      (rd_req_id[c]),
        .rd_req_cls_o     (rd_req_cls[c]),
        .rd_data_valid_i  (rd_data_valid_q[c]),
        .rd_data_i        (rd_desc),
        .link_rd_data_i   (link_rd_data),
        .link_wr_valid_o  (link_wr_valid[c]),
        .link_wr_addr_o   (link_wr_addr[c]),
        .link_wr_data_o   (link_wr_data[c]),
        .fcmd_valid_o     (fcmd_valid_o[c]),
        .fcmd_ready_i     (fcmd_ready_i[c]),
        .fcmd_o           (fcmd_o[c]),
        .pend_rd_en_o     (pend_rd_en_o[c]),
        .pend_rd_addr_o   (pend_rd_addr_o[c]),
        .pend_rd_data_i   (pend_rd_data_i[c]),
        .fcpl_valid_i     (fcpl_valid_i[c]),
        .fcpl_ready_o     (fcpl_ready_o[c]),
        .fcpl_i           (fcpl_i[c]),
        .cpl_valid_o      (chan_cpl_valid[c]),
        .cpl_take_i       (chan_cpl_take[c]),
        .cpl_port_o       (chan_cpl_port[c]),
        .cpl_o            (chan_cpl[c]),
        .free_valid_o     (chan_free_valid[c]),
        .free_ready_i     (chan_free_ready[c]),
        .free_o           (chan_free[c])
    );
  end

  // Descriptor release, one a cycle
  /* verilator lint_off UNUSEDSIGNAL */
  // The id itself says which channel released it.
  logic [ChannelIndexWidth-1:0] free_index;
  /* verilator lint_on UNUSEDSIGNAL */

  aqf_rr_arb #(
      .T     (release_t),
      .Inputs(Channels)
  ) u_free_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (chan_free_valid),
      .in_ready_o (chan_free_ready),
      .in_data_i  (chan_free),
      .out_valid_o(free_valid),
      .out_ready_i(1'b1),
      .out_data_o (released),
      .out_index_o(free_index)
  );

  // Completions to their ports
  logic [Channels-1:0] port_cpl_take[Ports];

  for (genvar p = 0; p < Ports; p++) begin : g_port
    logic     [         Channels-1:0] offer;
    logic                             pick_valid;
    logic                             fifo_ready;
    die_cpl_t                         pick;
    die_cpl_t                         port_cpl;
    /* verilator lint_off UNUSEDSIGNAL */
    // The completion names its own die, the channel index adds nothing.
    logic     [ChannelIndexWidth-1:0] pick_index;
    /* verilator lint_on UNUSEDSIGNAL */

    always_comb begin
      for (int unsigned c = 0; c < Channels; c++) begin
        offer[c] = chan_cpl_valid[c] && (chan_cpl_port[c] == port_index_t'(p));
      end
    end

    aqf_rr_arb #(
        .T     (die_cpl_t),
        .Inputs(Channels)
    ) u_cpl_arb (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (offer),
        .in_ready_o (port_cpl_take[p]),
        .in_data_i  (chan_cpl),
        .out_valid_o(pick_valid),
        .out_ready_i(fifo_ready),
        .out_data_o (pick),
        .out_index_o(pick_index)
    );

    aqf_fifo #(
        .T    (die_cpl_t),
        .Depth(CplDepth)
    ) u_cpl_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (pick_valid && fifo_ready),
        .in_ready_o (fifo_ready),
        .in_data_i  (pick),
        .out_valid_o(cpl_valid_o[p]),
        .out_ready_i(cpl_ready_i[p]),
        .out_data_o (port_cpl),
        /* verilator lint_off PINCONNECTEMPTY */
        // Occupancy is not needed, the ready says enough.
        .count_o    ()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    assign cpl_o[p] = port_cpl;

    // The port FIFO asserts the handshake of its output.
    `AQF_ASSERT_KNOWN(diesched_cpl_valid_known, cpl_valid_o[p], clk_i, rst_ni)
  end

  always_comb begin
    chan_cpl_take = '0;
    for (int unsigned p = 0; p < Ports; p++) begin
      chan_cpl_take = chan_cpl_take | port_cpl_take[p];
    end
  end


  `AQF_ASSERT_INIT(diesched_ports_check, (Ports >= 2) && (Ports <= MaxPorts))
  `AQF_ASSERT_INIT(diesched_map_port_check, MapPort < MaxPorts)
  `AQF_ASSERT_INIT(diesched_reserve_check, Descriptors >= 4)
  `AQF_ASSERT(diesched_host_port_class, !req_valid_i[0] || (req_i[0].cls == ClassHostRead), clk_i,
              rst_ni)
  `AQF_ASSERT(diesched_other_port_limit,
              !(other_accept && (enq_port != port_index_t'(MapPort))) || other_open_q, clk_i,
              rst_ni)
  `AQF_ASSERT(diesched_map_port_limit,
              !(other_accept && (enq_port == port_index_t'(MapPort))) || map_open_q, clk_i, rst_ni)
  `AQF_ASSERT(diesched_held_bound, other_held_q <= held_count_t'(MapHeldLimit), clk_i, rst_ni)
  `AQF_ASSERT(diesched_held_no_underflow, !other_release || (other_held_q != '0), clk_i, rst_ni)
  `AQF_ASSERT(diesched_other_open_flag,
              other_open_q == (other_held_q < held_count_t'(OtherHeldLimit)), clk_i, rst_ni)
  `AQF_ASSERT(diesched_map_open_flag, map_open_q == (other_held_q < held_count_t'(MapHeldLimit)),
              clk_i, rst_ni)
  `AQF_ASSERT(diesched_no_enqueue_before_ready, !(|req_ready_o) || (init_done && !halt_q), clk_i,
              rst_ni)
  `AQF_ASSERT(diesched_one_enqueue, $onehot0(req_ready_o & req_valid_i), clk_i, rst_ni)
  `AQF_ASSERT(diesched_no_issue_while_halted, !(halt_q && (|fcmd_valid_o)), clk_i, rst_ni)
  `AQF_ASSERT(diesched_one_read, $onehot0(rd_req_grant), clk_i, rst_ni)
  `AQF_ASSERT(diesched_one_append, $onehot0(append_valid_q), clk_i, rst_ni)
  `AQF_ASSERT(diesched_append_with_enqueue, (|append_valid_q) == enq_valid_q, clk_i, rst_ni)
  `AQF_ASSERT(diesched_append_channel, !enq_valid_q || append_valid_q[die_channel(enq_req_q.die)],
              clk_i, rst_ni)
  `AQF_ASSERT(diesched_one_link_write, $onehot0(link_wr_valid), clk_i, rst_ni)
  `AQF_ASSERT(diesched_link_write_after_append, !link_write || $past(enq_valid_q), clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(diesched_req_ready_known, req_ready_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(diesched_fcmd_valid_known, fcmd_valid_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(diesched_fcpl_ready_known, fcpl_ready_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(diesched_halt_known, flash_halt_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(diesched_pend_en_known, pend_rd_en_o, clk_i, rst_ni)

endmodule
