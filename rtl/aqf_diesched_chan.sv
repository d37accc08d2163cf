// One flash channel of the die scheduler. It keeps the class queues of its
// dies, and its dies take turns at issuing, one command at a time: a pop is
// read from the descriptor pool through the shared read port, then sent as a
// header and its unit beats, which for a program come from the allocator's
// pending-program table two cycles after each read. Completions are matched
// to the die's running operation or window read and leave for the enqueuing
// port.

`include "aqf_assert.svh"

module aqf_diesched_chan
  import aqf_pkg::*;
  import aqf_diesched_pkg::*;
#(
    parameter int unsigned Channel = 0
) (
    input logic   clk_i,
    input logic   rst_ni,
    input hold_t  hold_i,
    input hold_t  hold_last_i,
    input logic   halt_i,
    input cycle_t now_i,
    input cycle_t erase_age_limit_i,
    input logic   free_low_i,

    // Append to a queue of the channel
    input logic            append_valid_i,
    input die_in_channel_t append_die_i,
    input op_class_e       append_cls_i,
    input cmd_id_t         append_id_i,

    // Descriptor and next-pointer read
    output logic      rd_req_valid_o,
    input  logic      rd_req_grant_i,
    output cmd_id_t   rd_req_id_o,
    output op_class_e rd_req_cls_o,
    input  logic      rd_data_valid_i,
    input  desc_t     rd_data_i,
    input  link_t     link_rd_data_i,

    // Next-pointer write
    output logic    link_wr_valid_o,
    output cmd_id_t link_wr_addr_o,
    output link_t   link_wr_data_o,

    // Flash command and pending-program table
    output logic          fcmd_valid_o,
    input  logic          fcmd_ready_i,
    output flash_beat_t   fcmd_o,
    output logic          pend_rd_en_o,
    output pending_addr_t pend_rd_addr_o,
    input  pending_unit_t pend_rd_data_i,

    // Flash completion
    input  logic       fcpl_valid_i,
    output logic       fcpl_ready_o,
    input  flash_cpl_t fcpl_i,

    // Routed completion and descriptor release
    output logic        cpl_valid_o,
    input  logic        cpl_take_i,
    output port_index_t cpl_port_o,
    output die_cpl_t    cpl_o,
    output logic        free_valid_o,
    input  logic        free_ready_i,
    output release_t    free_o
);

  localparam int unsigned BeatDepth = 4;
  localparam int unsigned BeatCountWidth = $clog2(BeatDepth + 1);
  localparam int unsigned CplDepth = 2;
  localparam int unsigned FreeDepth = 2;
  localparam int unsigned DieIndexWidth = DieInChannelWidth;

  function automatic die_t full_die(die_in_channel_t die);
    return die_t'({die, ChannelWidth'(Channel)});
  endfunction

  function automatic flash_op_e class_op(op_class_e cls);
    unique case (cls)
      ClassHostRead, ClassGcRead: return FlashRead;
      ClassHostProg, ClassGcProg: return FlashProgram;
      default:                    return FlashErase;
    endcase
  endfunction

  // Issue state
  logic                                req_valid_q;
  cmd_id_t                             req_id_q;
  die_in_channel_t                     req_die_q;
  op_class_e                           req_cls_q;
  logic                                rd_wait_q;
  logic                                cmd_valid_q;
  flash_header_t                       cmd_hdr_q;
  flash_unit_t                         cmd_unit_q;
  pending_ref_t                        cmd_ref_q;
  logic            [DieIndexWidth-1:0] last_q;
  logic                                select_open;
  logic                                select_found;
  logic            [DieIndexWidth-1:0] select_pick;
  want_t                               select_want;

  // Class queues
  class_mask_t                         nonempty     [DiesPerChannel];
  cmd_id_t                             head         [DiesPerChannel] [Classes];
  logic                                erase_aged   [DiesPerChannel];

  aqf_diesched_lists u_lists (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .now_i            (now_i),
      .erase_age_limit_i(erase_age_limit_i),
      .append_valid_i   (append_valid_i),
      .append_die_i     (append_die_i),
      .append_cls_i     (append_cls_i),
      .append_id_i      (append_id_i),
      .pop_valid_i      (rd_req_grant_i),
      .pop_die_i        (req_die_q),
      .pop_cls_i        (req_cls_q),
      .pop_id_i         (req_id_q),
      .link_valid_i     (rd_data_valid_i),
      .link_i           (link_rd_data_i),
      .link_wr_valid_o  (link_wr_valid_o),
      .link_wr_addr_o   (link_wr_addr_o),
      .link_wr_data_o   (link_wr_data_o),
      .nonempty_o       (nonempty),
      .head_o           (head),
      .erase_aged_o     (erase_aged)
  );

  // Dies
  want_t       want      [DiesPerChannel];
  die_status_t die_status[DiesPerChannel];
  logic        die_grant [DiesPerChannel];
  logic        die_fill  [DiesPerChannel];
  die_event_e  die_event [DiesPerChannel];

  for (genvar k = 0; k < DiesPerChannel; k++) begin : g_die
    aqf_diesched_die u_die (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .hold_i        (hold_i),
        .hold_last_i   (hold_last_i),
        .halt_i        (halt_i),
        .nonempty_i    (nonempty[k]),
        .head_i        (head[k]),
        .erase_urgent_i(erase_aged[k] || free_low_i),
        .want_o        (want[k]),
        .grant_i       (die_grant[k]),
        .fill_valid_i  (die_fill[k]),
        .fill_port_i   (rd_data_i.port),
        .fill_ctx_i    (rd_data_i.ctx),
        .fill_block_i  (rd_data_i.block),
        .fill_page_i   (rd_data_i.page),
        .event_i       (die_event[k]),
        .status_o      (die_status[k])
    );
  end

  // Completion input
  logic       cpl_head_valid;
  logic       cpl_head_pop;
  flash_cpl_t cpl_head;
  logic       cpl_fifo_ready;

  aqf_fifo #(
      .T    (flash_cpl_t),
      .Depth(CplDepth)
  ) u_cpl_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (fcpl_valid_i && !halt_i),
      .in_ready_o (cpl_fifo_ready),
      .in_data_i  (fcpl_i),
      .out_valid_o(cpl_head_valid),
      .out_ready_i(cpl_head_pop),
      .out_data_o (cpl_head),
      /* verilator lint_off PINCONNECTEMPTY */
      // Occupancy is not needed, the ready says enough.
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Completions that arrive while halted are dropped
  assign fcpl_ready_o = halt_i || cpl_fifo_ready;

  // Read chains and request urgency per die. A die is in a read chain while
  // a host read waits in its queue, unless that read must wait for a program
  // or erase that has already been suspended four times.
  logic                      read_chain;
  logic [DiesPerChannel-1:0] want_urgent;
  logic [DiesPerChannel-1:0] want_eligible;

  always_comb begin
    read_chain = 1'b0;
    for (int unsigned k = 0; k < DiesPerChannel; k++) begin
      if (nonempty[k][ClassHostRead] &&
          !(die_status[k].suspends_spent &&
            (die_status[k].state inside {DieRun, DieResuming}) &&
            (die_status[k].op.cls inside {ClassHostProg, ClassGcProg, ClassErase}))) begin
        read_chain = 1'b1;
      end
    end
  end

  // A program's data transfer holds the channel bus for a time we cannot
  // see, and any read whose data-out falls in it finishes late, together
  // with the host read queued behind it. So no program starts while a host
  // read waits on the channel, whatever its transfer time, and host reads
  // and suspends go ahead of every other request.
  always_comb begin
    for (int unsigned k = 0; k < DiesPerChannel; k++) begin
      want_urgent[k] = (want[k].kind == WantSuspend) ||
          ((want[k].kind == WantPop) && (want[k].cls == ClassHostRead));
      want_eligible[k] = (want[k].kind != WantNone) &&
          !(cpl_head_valid && (cpl_head.die == die_in_channel_t'(k))) &&
          !(read_chain && (want[k].kind == WantPop) &&
            (want[k].cls inside {ClassHostProg, ClassGcProg}));
    end
  end

  // Channel selection, round-robin over dies that want something, urgent
  // requests first
  assign select_open = !halt_i && !req_valid_q && !rd_wait_q && !cmd_valid_q;

  always_comb begin
    logic urgent_any;
    urgent_any   = |(want_urgent & want_eligible);
    select_found = 1'b0;
    select_pick  = '0;
    for (int unsigned offset = 1; offset <= DiesPerChannel; offset++) begin
      int unsigned candidate;
      candidate = int'(last_q) + offset;
      if (candidate >= DiesPerChannel) begin
        candidate = candidate - DiesPerChannel;
      end
      if (!select_found && want_eligible[candidate] && (want_urgent[candidate] || !urgent_any)) begin
        select_found = 1'b1;
        select_pick  = DieIndexWidth'(candidate);
      end
    end
  end

  assign select_want = want[select_pick];

  always_comb begin
    for (int unsigned k = 0; k < DiesPerChannel; k++) begin
      die_grant[k] = select_open && select_found && (select_pick == DieIndexWidth'(k));
      die_fill[k]  = rd_data_valid_i && (req_die_q == die_in_channel_t'(k));
    end
  end

  // Beat engine
  logic                                 beat_push;
  flash_beat_t                          beat;
  logic                                 beat_ready;
  logic            [BeatCountWidth-1:0] beat_count;
  logic                                 eng_busy_q;
  logic                                 eng_program_q;
  count_t                               eng_count_q;
  count_t                               eng_issued_q;
  die_in_channel_t                      eng_die_q;
  pending_ref_t                         eng_ref_q;
  flash_unit_t                          eng_unit_q;
  logic                                 pend_sent_q;
  logic                                 pend_due_q;
  logic                                 eng_start;
  logic                                 pend_issue;
  logic                                 eng_read_beat;

  assign eng_start = !eng_busy_q && cmd_valid_q && (beat_count < BeatCountWidth'(BeatDepth));
  assign eng_read_beat = eng_busy_q && !eng_program_q && (beat_count < BeatCountWidth'(BeatDepth));

  // A pending-table read is issued only with room for its data, which
  // arrives two cycles later and cannot wait. The allocator registers the
  // store address behind its name map, so the beats of a program still
  // stream one a cycle with four beat entries.
  assign pend_issue = eng_busy_q && eng_program_q && (eng_issued_q != eng_count_q) &&
      ((BeatCountWidth + 1)'(beat_count) + (BeatCountWidth + 1)'(pend_sent_q) +
       (BeatCountWidth + 1)'(pend_due_q) <
       (BeatCountWidth + 1)'(BeatDepth));

  assign pend_rd_en_o = pend_issue;
  assign pend_rd_addr_o = '{
          stream: eng_ref_q.stream,
          die: eng_die_q,
          slot: eng_ref_q.slot,
          unit: program_unit_t'(eng_issued_q)
      };

  always_comb begin
    beat_push = 1'b0;
    beat      = '0;
    if (eng_start) begin
      beat_push  = 1'b1;
      beat.header = 1'b1;
      beat.hdr    = cmd_hdr_q;
    end else if (eng_read_beat) begin
      beat_push = 1'b1;
      beat.unit = eng_unit_q;
    end else if (pend_due_q) begin
      beat_push = 1'b1;
      beat.unit = '{
          to_host: 1'b0,
          handle: pend_rd_data_i.handle,
          lpn: pend_rd_data_i.lpn,
          seq: pend_rd_data_i.seq
      };
    end
  end

  aqf_fifo #(
      .T    (flash_beat_t),
      .Depth(BeatDepth)
  ) u_beat_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (beat_push),
      .in_ready_o (beat_ready),
      .in_data_i  (beat),
      .out_valid_o(fcmd_valid_o),
      .out_ready_i(fcmd_ready_i),
      .out_data_o (fcmd_o),
      .count_o    (beat_count)
  );

  // Issue registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q        <= DieIndexWidth'(DiesPerChannel - 1);
      req_valid_q   <= 1'b0;
      req_id_q      <= '0;
      req_die_q     <= '0;
      req_cls_q     <= ClassHostRead;
      rd_wait_q     <= 1'b0;
      cmd_valid_q   <= 1'b0;
      cmd_hdr_q     <= '0;
      cmd_unit_q    <= '0;
      cmd_ref_q     <= '0;
      eng_busy_q    <= 1'b0;
      eng_program_q <= 1'b0;
      eng_count_q   <= '0;
      eng_issued_q  <= '0;
      eng_die_q     <= '0;
      eng_ref_q     <= '0;
      eng_unit_q    <= '0;
      pend_sent_q   <= 1'b0;
      pend_due_q    <= 1'b0;
    end else begin
      // Selection
      if (select_open && select_found) begin
        last_q <= select_pick;
        if (select_want.kind == WantPop) begin
          req_valid_q <= 1'b1;
          req_id_q    <= select_want.id;
          req_die_q   <= die_in_channel_t'(select_pick);
          req_cls_q   <= select_want.cls;
        end else begin
          cmd_valid_q      <= 1'b1;
          cmd_hdr_q        <= '0;
          cmd_hdr_q.op     <= (select_want.kind == WantSuspend) ? FlashSuspend : FlashResume;
          cmd_hdr_q.die    <= die_in_channel_t'(select_pick);
          cmd_hdr_q.cmd_id <= select_want.id;
          cmd_unit_q       <= '0;
          cmd_ref_q        <= '0;
        end
      end

      // Descriptor read
      if (rd_req_grant_i) begin
        req_valid_q <= 1'b0;
        rd_wait_q   <= 1'b1;
      end
      if (rd_data_valid_i) begin
        rd_wait_q <= 1'b0;
        cmd_valid_q <= 1'b1;
        cmd_hdr_q <= '{
            op: class_op(req_cls_q),
            die: req_die_q,
            planes: rd_data_i.planes,
            block: rd_data_i.block,
            page: rd_data_i.page,
            unit: rd_data_i.unit,
            count: '0,
            cmd_id: req_id_q
        };
        unique case (class_op(
            req_cls_q
        ))
          FlashRead:    cmd_hdr_q.count <= count_t'(1);
          FlashProgram: cmd_hdr_q.count <= rd_data_i.count;
          default:      cmd_hdr_q.count <= '0;
        endcase
        cmd_unit_q <= '{to_host: rd_data_i.to_host, handle: rd_data_i.handle, lpn: '0, seq: '0};
        cmd_ref_q  <= pending_ref_t'(rd_data_i.handle[$bits(pending_ref_t)-1:0]);
      end

      // Engine
      if (eng_start) begin
        cmd_valid_q   <= 1'b0;
        eng_busy_q    <= (cmd_hdr_q.count != '0);
        eng_program_q <= (cmd_hdr_q.op == FlashProgram);
        eng_count_q   <= cmd_hdr_q.count;
        eng_issued_q  <= '0;
        eng_die_q     <= cmd_hdr_q.die;
        eng_ref_q     <= cmd_ref_q;
        eng_unit_q    <= cmd_unit_q;
      end
      if (eng_read_beat) begin
        eng_busy_q <= 1'b0;
      end
      if (pend_issue) begin
        eng_issued_q <= eng_issued_q + 1'b1;
      end
      pend_sent_q <= pend_issue;
      pend_due_q  <= pend_sent_q;
      if (eng_busy_q && eng_program_q && pend_due_q && !pend_sent_q && !pend_issue &&
          (eng_issued_q == eng_count_q)) begin
        eng_busy_q <= 1'b0;
      end
    end
  end

  assign rd_req_valid_o = req_valid_q;
  assign rd_req_id_o    = req_id_q;
  assign rd_req_cls_o   = req_cls_q;

  // Completion matching
  /* verilator lint_off UNUSEDSIGNAL */
  // The read age steers program starts only, and the id of the matched slot
  // was already compared.
  die_status_t head_status;
  slot_t       head_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  die_event_e  head_event;
  logic        head_routed;
  logic        free_fifo_ready;

  assign head_status = die_status[cpl_head.die];

  always_comb begin
    head_event = EventStray;
    head_slot  = head_status.op;
    unique case (cpl_head.status)
      FlashSuspended: begin
        if ((head_status.state == DieSuspending) && (cpl_head.cmd_id == head_status.op.id)) begin
          head_event = EventSuspended;
        end
      end
      FlashResumed: begin
        if ((head_status.state == DieResuming) && (cpl_head.cmd_id == head_status.op.id)) begin
          head_event = EventResumed;
        end
      end
      default: begin
        if (head_status.read_busy && (cpl_head.cmd_id == head_status.read.id)) begin
          head_event = EventReadDone;
          head_slot  = head_status.read;
        end else if ((head_status.state inside {DieRun, DieSuspending}) &&
                     (cpl_head.cmd_id == head_status.op.id)) begin
          head_event = EventOpDone;
        end
      end
    endcase
  end

  assign head_routed = head_event inside {EventOpDone, EventReadDone};
  assign cpl_valid_o = cpl_head_valid && head_routed && free_fifo_ready;
  assign cpl_port_o = head_slot.port;
  assign cpl_o = '{
          cls: head_slot.cls,
          die: full_die(cpl_head.die),
          ctx: head_slot.ctx,
          status: cpl_head.status,
          fail_planes: cpl_head.fail_planes,
          lpn: cpl_head.lpn,
          seq: cpl_head.seq,
          block: head_slot.block,
          page: head_slot.page
      };
  assign cpl_head_pop = cpl_head_valid && (head_routed ? cpl_take_i : 1'b1);

  always_comb begin
    for (int unsigned k = 0; k < DiesPerChannel; k++) begin
      die_event[k] = (cpl_head_pop && (cpl_head.die == die_in_channel_t'(k))) ?
          head_event : EventNone;
    end
  end

  // Descriptor release, with the class for the held count
  release_t released;

  assign released = '{id: cpl_head.cmd_id, host: head_slot.cls == ClassHostRead};

  aqf_fifo #(
      .T    (release_t),
      .Depth(FreeDepth)
  ) u_free_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (cpl_head_pop && head_routed),
      .in_ready_o (free_fifo_ready),
      .in_data_i  (released),
      .out_valid_o(free_valid_o),
      .out_ready_i(free_ready_i),
      .out_data_o (free_o),
      /* verilator lint_off PINCONNECTEMPTY */
      // Occupancy is not needed, the ready says enough.
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  `AQF_ASSERT_HANDSHAKE(chan_fcmd, fcmd_valid_o, fcmd_ready_i, fcmd_o, clk_i, rst_ni)
  `AQF_ASSERT_HANDSHAKE(chan_rd_req, rd_req_valid_o, rd_req_grant_i, {rd_req_id_o, rd_req_cls_o},
                        clk_i, rst_ni)
  `AQF_ASSERT_HANDSHAKE(chan_cpl, cpl_valid_o, cpl_take_i, {cpl_port_o, cpl_o}, clk_i, rst_ni)
  `AQF_ASSERT_NEVER_FULL_PUSH(chan_beat_push, beat_push, !beat_ready, clk_i, rst_ni)
  `AQF_ASSERT(chan_grant_when_requested, !rd_req_grant_i || req_valid_q, clk_i, rst_ni)
  `AQF_ASSERT(chan_data_when_waiting, !rd_data_valid_i || rd_wait_q, clk_i, rst_ni)
  `AQF_ASSERT(chan_take_when_valid, !cpl_take_i || cpl_valid_o, clk_i, rst_ni)
  `AQF_ASSERT(chan_no_stray_completion, !cpl_head_valid || (head_event != EventStray), clk_i,
              rst_ni)
  `AQF_ASSERT(chan_no_issue_while_halted,
              !(halt_i && (fcmd_valid_o || req_valid_q || cmd_valid_q)), clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(chan_pend_rd_en_known, pend_rd_en_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(chan_fcpl_ready_known, fcpl_ready_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(chan_cpl_valid_known, cpl_valid_o, clk_i, rst_ni)

endmodule
