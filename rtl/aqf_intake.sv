// Intake and hazard table. Host commands are checked, given their sequence
// numbers and entered into the hazard table, which holds each one until no
// older conflicting command remains. Eligible commands go to one queue per
// type and are split into units there. Unit completions are counted per tag,
// and a command leaves the table when its last unit is done, which queues its
// host completion.

`include "aqf_assert.svh"

module aqf_intake
  import aqf_pkg::*;
(
    input logic clk_i,
    // Assertions sample the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Only the cold length is read from the configuration
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic host_open_i,

    // Host commands and completions
    input  logic      host_cmd_valid_i,
    output logic      host_cmd_ready_o,
    input  host_cmd_t host_cmd_i,
    output logic      host_cpl_valid_o,
    input  logic      host_cpl_ready_i,
    output host_cpl_t host_cpl_o,

    // Write handles
    input  logic    whandle_valid_i,
    output logic    whandle_ready_o,
    input  handle_t whandle_i,

    // Read lookups
    output logic     rd_map_valid_o,
    input  logic     rd_map_ready_i,
    output map_req_t rd_map_o,

    // Trim updates and their results
    output logic     trim_map_valid_o,
    input  logic     trim_map_ready_i,
    output map_req_t trim_map_o,
    input  logic     trim_rsp_valid_i,
    output logic     trim_rsp_ready_o,
    // A result counts the unit done, only its context is read
    /* verilator lint_off UNUSEDSIGNAL */
    input  map_rsp_t trim_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Write units and their map results
    output logic       wr_unit_valid_o,
    input  logic       wr_unit_ready_i,
    output host_unit_t wr_unit_o,
    input  logic       wr_rsp_valid_i,
    output logic       wr_rsp_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  map_rsp_t   wr_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Flush fence
    output logic fence_valid_o,
    input  logic fence_ready_i,
    output tag_t fence_tag_o,
    input  logic fence_done_valid_i,
    output logic fence_done_ready_o,
    input  tag_t fence_done_tag_i,

    // Read units delivered
    input  logic       unit_done_valid_i,
    output logic       unit_done_ready_o,
    input  unit_done_t unit_done_i,

    // Sequence counter
    input  logic seq_load_valid_i,
    input  seq_t seq_load_i,
    output seq_t seq_next_o,

    output logic idle_o
);

  localparam int unsigned QueueDepth = 2;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountWidth = $clog2(OutDepth + 1);
  localparam int unsigned HandleAddrWidth = TagWidth + UnitIndexWidth;
  localparam int unsigned WideLpnWidth = HostLpnWidth + 1;
  localparam int unsigned Types = 4;

  typedef logic [WideLpnWidth-1:0] wide_lpn_t;

  typedef struct packed {
    tag_t    tag;
    lpn_t    first;
    length_t length;
  } queued_t;

  typedef struct packed {
    tag_t    tag;
    length_t length;
  } pairing_t;

  typedef struct packed {
    logic valid;
    tag_t tag;
  } unit_event_t;

  logic                             alive_q;

  // Intake stage
  logic                             cmd_accept;
  logic                             in_valid_q;
  host_cmd_t                        in_cmd_q;
  wide_lpn_t                        in_last_q;
  logic                             in_abort;

  // Insertion stage
  logic                             ins_valid_q;
  logic                             ins_abort_q;
  host_cmd_t                        ins_cmd_q;
  logic                             ins_write;

  // Per-tag state
  logic         [         Tags-1:0] busy_q;
  logic         [         Tags-1:0] cpl_pending_q;
  host_lpn_t                        lpn_q              [ Tags];
  length_t                          length_q           [ Tags];
  length_t                          remaining_q        [ Tags];
  cpl_status_e                      status_q           [ Tags];
  unit_index_t                      worst_q            [ Tags];

  // Hazard table
  logic         [         Tags-1:0] eligible;
  logic         [         Tags-1:0] table_valid;
  host_op_e                         table_op           [ Tags];
  logic         [         Tags-1:0] dispatch;
  logic         [         Tags-1:0] retire;

  // Sequence numbers
  seq_t                             seq_q;

  // Handle pairing
  logic                             pair_valid;
  logic                             pair_ready;
  logic                             pair_pop;
  pairing_t                         pair_head;
  logic                             pair_take;
  logic                             head_valid_q;
  pairing_t                         head_q;
  unit_index_t                      pair_index_q;
  logic                             pair_last;
  logic                             handle_accept;

  // Dispatch queues
  logic         [         Tags-1:0] type_request       [Types];
  logic         [         Tags-1:0] type_grant         [Types];
  tag_t                             type_index         [Types];
  logic         [        Types-1:0] type_pick;
  logic         [        Types-1:0] queue_in_ready;
  logic         [        Types-1:0] queue_out_valid;
  logic         [        Types-1:0] queue_pop;
  queued_t                          queue_in           [Types];
  queued_t                          queue_head         [Types];

  // Write units
  logic                             write_issue;
  unit_index_t                      write_index_q;
  logic                             write_first_q;
  length_t                          write_left_q;
  lpn_t                             write_lpn_q;
  lpn_t                             write_lpn;
  lpn_t                             write_lpn_next;
  logic                             write_last;
  logic                             write_read_valid_q;
  host_unit_t                       write_read_q;
  handle_t                          handle_read;
  seq_t                             seq_read;
  host_unit_t                       write_unit;
  logic         [OutCountWidth-1:0] write_out_count;
  logic                             write_out_ready;

  // Unit completions
  unit_event_t                      read_done_q;
  unit_index_t                      read_index_q;
  unit_status_e                     read_status_q;
  unit_event_t                      write_done_q;
  unit_event_t                      trim_done_q;
  logic                             fence_done_q;
  tag_t                             fence_done_tag_q;
  logic         [         Tags-1:0] unit_hit;

  // Host completions
  logic                             cpl_any;
  logic                             cpl_pick;
  logic         [         Tags-1:0] cpl_grant;
  tag_t                             cpl_index;
  logic                             cpl_build_q;
  tag_t                             cpl_tag_q;
  host_cpl_t                        cpl_built;
  logic                             cpl_in_ready;
  logic         [OutCountWidth-1:0] cpl_count;

  // Ports open one cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  assign host_cmd_ready_o   = alive_q && host_open_i;
  assign cmd_accept         = host_cmd_valid_i && host_cmd_ready_o;
  assign trim_rsp_ready_o   = alive_q;
  assign wr_rsp_ready_o     = alive_q;
  assign fence_done_ready_o = alive_q;
  assign unit_done_ready_o  = alive_q;

  // Intake stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_cmd_q   <= '0;
      in_last_q  <= '0;
    end else begin
      in_valid_q <= cmd_accept;
      if (cmd_accept) begin
        in_cmd_q  <= host_cmd_i;
        in_last_q <= WideLpnWidth'(host_cmd_i.lpn) + WideLpnWidth'(host_cmd_i.length) - 1'b1;
      end
    end
  end

  assign in_abort = (in_cmd_q.length == '0) ||
      (in_cmd_q.length > length_t'(MaxCommandUnits)) ||
      (in_last_q >= WideLpnWidth'(LogicalUnits));

  // Hazard table
  aqf_hazard u_hazard (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cmd_valid_i    (in_valid_q),
      .cmd_abort_i    (in_abort),
      .cmd_op_i       (in_cmd_q.op),
      .cmd_tag_i      (in_cmd_q.tag),
      .cmd_first_i    (lpn_t'(in_cmd_q.lpn)),
      .cmd_last_i     (lpn_t'(in_last_q)),
      .handles_valid_i(handle_accept && pair_last),
      .handles_tag_i  (head_q.tag),
      .dispatch_i     (dispatch),
      .retire_i       (retire),
      .eligible_o     (eligible),
      .valid_o        (table_valid),
      .op_o           (table_op)
  );

  // Insertion stage, in step with the table's second compare stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ins_valid_q <= 1'b0;
      ins_abort_q <= 1'b0;
      ins_cmd_q   <= '0;
    end else begin
      ins_valid_q <= in_valid_q;
      if (in_valid_q) begin
        ins_abort_q <= in_abort;
        ins_cmd_q   <= in_cmd_q;
      end
    end
  end

  assign ins_write = ins_valid_q && !ins_abort_q && (ins_cmd_q.op == HostWrite);

  // Sequence numbers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q <= SeqWidth'(1);
    end else if (seq_load_valid_i) begin
      seq_q <= seq_load_i;
    end else if (ins_write) begin
      seq_q <= seq_q + SeqWidth'(ins_cmd_q.length);
    end
  end

  assign seq_next_o = seq_q;

  aqf_ram_2p #(
      .Depth(Tags),
      .Width(SeqWidth)
  ) u_seq_ram (
      .clk_i    (clk_i),
      .wr_en_i  (ins_write),
      .wr_addr_i(ins_cmd_q.tag),
      .wr_data_i(seq_q),
      .rd_en_i  (write_issue),
      .rd_addr_i(queue_head[HostWrite].tag),
      .rd_data_o(seq_read)
  );

  // Handle pairing, in acceptance order
  // The pairing queue holds at most one entry per tag, so its count is unused.
  /* verilator lint_off PINCONNECTEMPTY */
  aqf_fifo #(
      .T    (pairing_t),
      .Depth(Tags)
  ) u_pairing (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ins_write),
      .in_ready_o (pair_ready),
      .in_data_i  ('{tag: ins_cmd_q.tag, length: ins_cmd_q.length}),
      .out_valid_o(pair_valid),
      .out_ready_i(pair_take),
      .out_data_o (pair_head),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // The head of the pairing queue is held in a register, so the decision to
  // pop does not wait for the 256-entry read mux of the queue.
  assign pair_take = pair_valid && (!head_valid_q || pair_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
      head_q       <= '0;
    end else if (pair_take) begin
      head_valid_q <= 1'b1;
      head_q       <= pair_head;
    end else if (pair_pop) begin
      head_valid_q <= 1'b0;
    end
  end

  assign whandle_ready_o = alive_q && head_valid_q;
  assign handle_accept   = whandle_valid_i && whandle_ready_o;
  assign pair_last       = (length_t'(pair_index_q) == head_q.length - 1'b1);
  assign pair_pop        = handle_accept && pair_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_index_q <= '0;
    end else if (handle_accept) begin
      pair_index_q <= pair_last ? '0 : pair_index_q + 1'b1;
    end
  end

  aqf_ram_2p #(
      .Depth(Tags * MaxCommandUnits),
      .Width(HandleWidth)
  ) u_handle_ram (
      .clk_i    (clk_i),
      .wr_en_i  (handle_accept),
      .wr_addr_i({head_q.tag, pair_index_q}),
      .wr_data_i(whandle_i),
      .rd_en_i  (write_issue),
      .rd_addr_i(HandleAddrWidth'({queue_head[HostWrite].tag, write_index_q})),
      .rd_data_o(handle_read)
  );

  // Dispatch, one pick per type and cycle
  for (genvar type_id = 0; type_id < Types; type_id++) begin : g_type
    always_comb begin
      for (int unsigned i = 0; i < Tags; i++) begin
        type_request[type_id][i] = eligible[i] && (table_op[i] == host_op_e'(type_id));
      end
    end

    aqf_intake_pick #(
        .Width(Tags)
    ) u_pick (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .request_i(type_request[type_id]),
        .advance_i(queue_in_ready[type_id]),
        .valid_o  (type_pick[type_id]),
        .grant_o  (type_grant[type_id]),
        .index_o  (type_index[type_id])
    );

    assign queue_in[type_id] = '{
            tag: type_index[type_id],
            first: lpn_t'(lpn_q[type_index[type_id]]),
            length: length_q[type_index[type_id]]
        };

    // The queue is sized by its ready alone, so its count is unused.
    /* verilator lint_off PINCONNECTEMPTY */
    aqf_fifo #(
        .T    (queued_t),
        .Depth(QueueDepth)
    ) u_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (type_pick[type_id]),
        .in_ready_o (queue_in_ready[type_id]),
        .in_data_i  (queue_in[type_id]),
        .out_valid_o(queue_out_valid[type_id]),
        .out_ready_i(queue_pop[type_id]),
        .out_data_o (queue_head[type_id]),
        .count_o    ()
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  always_comb begin
    dispatch = '0;
    for (int unsigned type_id = 0; type_id < Types; type_id++) begin
      if (queue_in_ready[type_id]) begin
        dispatch = dispatch | type_grant[type_id];
      end
    end
  end

  // Read lookups
  aqf_intake_split #(
      .Op      (MapLookup),
      .NewEntry('0)
  ) u_read_split (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cmd_valid_i (queue_out_valid[HostRead]),
      .cmd_pop_o   (queue_pop[HostRead]),
      .cmd_tag_i   (queue_head[HostRead].tag),
      .cmd_first_i (queue_head[HostRead].first),
      .cmd_length_i(queue_head[HostRead].length),
      .map_valid_o (rd_map_valid_o),
      .map_ready_i (rd_map_ready_i),
      .map_o       (rd_map_o)
  );

  // Trim updates
  aqf_intake_split #(
      .Op      (MapUpdate),
      .NewEntry(MapUnmapped)
  ) u_trim_split (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cmd_valid_i (queue_out_valid[HostTrim]),
      .cmd_pop_o   (queue_pop[HostTrim]),
      .cmd_tag_i   (queue_head[HostTrim].tag),
      .cmd_first_i (queue_head[HostTrim].first),
      .cmd_length_i(queue_head[HostTrim].length),
      .map_valid_o (trim_map_valid_o),
      .map_ready_i (trim_map_ready_i),
      .map_o       (trim_map_o)
  );

  // Flush fences
  assign fence_valid_o = queue_out_valid[HostFlush];
  assign fence_tag_o = queue_head[HostFlush].tag;
  assign queue_pop[HostFlush] = fence_valid_o && fence_ready_i;

  // Write units
  // Handle and sequence base are read one cycle ahead of the output queue,
  // so a unit is issued only while the queue has room for every unit in
  // flight.
  // The first unit of a command and the units left are kept in registers,
  // and both next LPNs are formed before the select, to keep the queue head
  // and the unit index off the LPN and pop paths.
  assign write_lpn = write_first_q ? queue_head[HostWrite].first : write_lpn_q;
  assign write_lpn_next = write_first_q ? (queue_head[HostWrite].first + 1'b1) :
      (write_lpn_q + 1'b1);
  assign write_last = write_first_q ? (queue_head[HostWrite].length == length_t'(1)) :
      (write_left_q == length_t'(1));
  assign write_issue = queue_out_valid[HostWrite] &&
      ((write_out_count + OutCountWidth'(write_read_valid_q)) < OutCountWidth'(OutDepth));
  assign queue_pop[HostWrite] = write_issue && write_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_index_q      <= '0;
      write_first_q      <= 1'b1;
      write_left_q       <= '0;
      write_lpn_q        <= '0;
      write_read_valid_q <= 1'b0;
      write_read_q       <= '0;
    end else begin
      write_read_valid_q <= write_issue;
      if (write_issue) begin
        write_index_q <= write_last ? '0 : write_index_q + 1'b1;
        write_first_q <= write_last;
        write_left_q <= (write_first_q ? queue_head[HostWrite].length : write_left_q) - 1'b1;
        write_lpn_q <= write_lpn_next;
        write_read_q <= '{
            lpn: write_lpn,
            seq: '0,
            handle: '0,
            tag: queue_head[HostWrite].tag,
            index: write_index_q,
            cold: (queue_head[HostWrite].length >= cfg_i.cold_length)
        };
      end
    end
  end

  always_comb begin
    write_unit        = write_read_q;
    write_unit.seq    = seq_read + SeqWidth'(write_read_q.index);
    write_unit.handle = handle_read;
  end

  aqf_fifo #(
      .T    (host_unit_t),
      .Depth(OutDepth)
  ) u_write_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (write_read_valid_q),
      .in_ready_o (write_out_ready),
      .in_data_i  (write_unit),
      .out_valid_o(wr_unit_valid_o),
      .out_ready_i(wr_unit_ready_i),
      .out_data_o (wr_unit_o),
      .count_o    (write_out_count)
  );

  // Unit completions
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_done_q      <= '0;
      read_index_q     <= '0;
      read_status_q    <= UnitOk;
      write_done_q     <= '0;
      trim_done_q      <= '0;
      fence_done_q     <= 1'b0;
      fence_done_tag_q <= '0;
    end else begin
      read_done_q <= '{valid: unit_done_valid_i && unit_done_ready_o, tag: unit_done_i.dest.tag};
      read_index_q <= unit_done_i.dest.index;
      read_status_q <= unit_done_i.status;
      write_done_q <= '{
          valid: wr_rsp_valid_i && wr_rsp_ready_o,
          tag: wr_rsp_i.ctx[UnitIndexWidth+:TagWidth]
      };
      trim_done_q <= '{
          valid: trim_rsp_valid_i && trim_rsp_ready_o,
          tag: trim_rsp_i.ctx[UnitIndexWidth+:TagWidth]
      };
      fence_done_q <= fence_done_valid_i && fence_done_ready_o;
      fence_done_tag_q <= fence_done_tag_i;
    end
  end

  // Each tag has one type, so it sees at most one unit completion a cycle.
  always_comb begin
    for (int unsigned i = 0; i < Tags; i++) begin
      unit_hit[i] = (read_done_q.valid && (read_done_q.tag == tag_t'(i))) ||
          (write_done_q.valid && (write_done_q.tag == tag_t'(i))) ||
          (trim_done_q.valid && (trim_done_q.tag == tag_t'(i)));
      retire[i] = (unit_hit[i] && (remaining_q[i] == length_t'(1))) ||
          (fence_done_q && (fence_done_tag_q == tag_t'(i)));
    end
  end

  // Per-tag command state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < Tags; i++) begin
        remaining_q[i] <= '0;
        status_q[i]    <= CplOk;
        worst_q[i]     <= '0;
      end
    end else begin
      for (int unsigned i = 0; i < Tags; i++) begin
        if (unit_hit[i]) begin
          remaining_q[i] <= remaining_q[i] - 1'b1;
        end
      end

      // Worst read status, lowest unit first
      if (read_done_q.valid) begin
        if ((read_status_q == UnitUncorrectable) &&
            ((status_q[read_done_q.tag] != CplUncorrectable) ||
             (read_index_q < worst_q[read_done_q.tag]))) begin
          status_q[read_done_q.tag] <= CplUncorrectable;
          worst_q[read_done_q.tag]  <= read_index_q;
        end else if ((read_status_q == UnitUnmapped) &&
                     ((status_q[read_done_q.tag] == CplOk) ||
                      ((status_q[read_done_q.tag] == CplUnmapped) &&
                       (read_index_q < worst_q[read_done_q.tag])))) begin
          status_q[read_done_q.tag] <= CplUnmapped;
          worst_q[read_done_q.tag]  <= read_index_q;
        end
      end

      if (ins_valid_q) begin
        remaining_q[ins_cmd_q.tag] <= ins_abort_q ? '0 : ins_cmd_q.length;
        status_q[ins_cmd_q.tag]    <= ins_abort_q ? CplAborted : CplOk;
        worst_q[ins_cmd_q.tag]     <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ins_valid_q) begin
      lpn_q[ins_cmd_q.tag]    <= ins_cmd_q.lpn;
      length_q[ins_cmd_q.tag] <= ins_cmd_q.length;
    end
  end

  // Tags in flight and pending completions
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q        <= '0;
      cpl_pending_q <= '0;
    end else begin
      cpl_pending_q <= (cpl_pending_q & ~(cpl_pick ? cpl_grant : '0)) | retire;
      if (ins_valid_q && ins_abort_q) begin
        cpl_pending_q[ins_cmd_q.tag] <= 1'b1;
      end

      if (host_cpl_valid_o && host_cpl_ready_i) begin
        busy_q[host_cpl_o.tag] <= 1'b0;
      end
      if (cmd_accept) begin
        busy_q[host_cmd_i.tag] <= 1'b1;
      end
    end
  end

  assign idle_o = (busy_q == '0);

  // Host completions
  // A pending tag is picked when the output queue has room, and its LPN is
  // formed in the next cycle from the tag's state, which stays unchanged
  // until the host takes the completion.
  assign cpl_pick = cpl_any &&
      ((cpl_count + OutCountWidth'(cpl_build_q)) < OutCountWidth'(OutDepth));

  aqf_intake_pick #(
      .Width(Tags)
  ) u_cpl_pick (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(cpl_pending_q),
      .advance_i(cpl_pick),
      .valid_o  (cpl_any),
      .grant_o  (cpl_grant),
      .index_o  (cpl_index)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_build_q <= 1'b0;
      cpl_tag_q   <= '0;
    end else begin
      cpl_build_q <= cpl_pick;
      if (cpl_pick) begin
        cpl_tag_q <= cpl_index;
      end
    end
  end

  assign cpl_built = '{
          tag: cpl_tag_q,
          status: status_q[cpl_tag_q],
          lpn: lpn_q[cpl_tag_q] + HostLpnWidth'(worst_q[cpl_tag_q])
      };

  aqf_fifo #(
      .T    (host_cpl_t),
      .Depth(OutDepth)
  ) u_cpl_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (cpl_build_q),
      .in_ready_o (cpl_in_ready),
      .in_data_i  (cpl_built),
      .out_valid_o(host_cpl_valid_o),
      .out_ready_i(host_cpl_ready_i),
      .out_data_o (host_cpl_o),
      .count_o    (cpl_count)
  );

  // Output streams
  `AQF_ASSERT_HANDSHAKE(intake_host_cpl, host_cpl_valid_o, host_cpl_ready_i, host_cpl_o, clk_i,
                        rst_ni)
  `AQF_ASSERT_HANDSHAKE(intake_rd_map, rd_map_valid_o, rd_map_ready_i, rd_map_o, clk_i, rst_ni)
  `AQF_ASSERT_HANDSHAKE(intake_trim_map, trim_map_valid_o, trim_map_ready_i, trim_map_o, clk_i,
                        rst_ni)
  `AQF_ASSERT_HANDSHAKE(intake_wr_unit, wr_unit_valid_o, wr_unit_ready_i, wr_unit_o, clk_i, rst_ni)
  `AQF_ASSERT_HANDSHAKE(intake_fence, fence_valid_o, fence_ready_i, fence_tag_o, clk_i, rst_ni)

  // Control outputs
  `AQF_ASSERT_KNOWN(intake_cmd_ready_known, host_cmd_ready_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(intake_whandle_ready_known, whandle_ready_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(intake_cpl_valid_known, host_cpl_valid_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(intake_rd_map_valid_known, rd_map_valid_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(intake_trim_map_valid_known, trim_map_valid_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(intake_wr_unit_valid_known, wr_unit_valid_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(intake_fence_valid_known, fence_valid_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(intake_idle_known, idle_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(intake_seq_next_known, seq_next_o, clk_i, rst_ni)

  // Host protocol: a tag is reused only after its completion was taken
  `AQF_ASSERT(intake_tag_free, !cmd_accept || !busy_q[host_cmd_i.tag], clk_i, rst_ni)
  `AQF_ASSERT(intake_cmd_known, !cmd_accept || !$isunknown(host_cmd_i), clk_i, rst_ni)

  // Unit completions match commands in the table
  `AQF_ASSERT(
      intake_read_done_match,
      !read_done_q.valid || (table_valid[read_done_q.tag] && (table_op[read_done_q.tag] == HostRead) && (remaining_q[read_done_q.tag] != '0)),
      clk_i, rst_ni)
  `AQF_ASSERT(
      intake_write_done_match,
      !write_done_q.valid || (table_valid[write_done_q.tag] && (table_op[write_done_q.tag] == HostWrite) && (remaining_q[write_done_q.tag] != '0)),
      clk_i, rst_ni)
  `AQF_ASSERT(
      intake_trim_done_match,
      !trim_done_q.valid || (table_valid[trim_done_q.tag] && (table_op[trim_done_q.tag] == HostTrim) && (remaining_q[trim_done_q.tag] != '0)),
      clk_i, rst_ni)
  `AQF_ASSERT(
      intake_fence_done_match,
      !fence_done_q || (table_valid[fence_done_tag_q] && (table_op[fence_done_tag_q] == HostFlush)),
      clk_i, rst_ni)

  // Queues and credits
  `AQF_ASSERT_NEVER_FULL_PUSH(intake_write_out_full, write_read_valid_q, !write_out_ready, clk_i,
                              rst_ni)
  `AQF_ASSERT_NEVER_FULL_PUSH(intake_pairing_full, ins_write, !pair_ready, clk_i, rst_ni)
  `AQF_ASSERT_NEVER_FULL_PUSH(intake_cpl_out_full, cpl_build_q, !cpl_in_ready, clk_i, rst_ni)
  `AQF_ASSERT(intake_pending_busy, (cpl_pending_q & ~busy_q) == '0, clk_i, rst_ni)
  `AQF_ASSERT(intake_table_busy, (table_valid & ~busy_q) == '0, clk_i, rst_ni)
  `AQF_ASSERT(intake_retire_once, (retire & cpl_pending_q) == '0, clk_i, rst_ni)
  `AQF_ASSERT(intake_seq_load_quiet, !seq_load_valid_i || !ins_write, clk_i, rst_ni)

endmodule
