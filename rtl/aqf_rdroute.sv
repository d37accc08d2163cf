// Read router. Map results of host reads are sent to completion (lost), to a
// zero fill (unmapped), or to the allocator's pending lookup, which either
// copies the unit from its write handle or lets the read go to the die
// scheduler. Unit completions from the three paths merge into one stream.
// Host-read lookups pass through here on their way to the map engine, so a
// read is counted in its fence epoch from the moment its lookup is accepted.

`include "aqf_assert.svh"

module aqf_rdroute
  import aqf_pkg::*;
(
    input logic clk_i,
    // The assertions also sample the reset in their disable condition
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Host-read lookups from the intake to the map engine
    input  logic     lookup_valid_i,
    output logic     lookup_ready_o,
    input  map_req_t lookup_i,
    output logic     map_req_valid_o,
    input  logic     map_req_ready_i,
    output map_req_t map_req_o,

    // Map results of host reads
    input  logic     map_rsp_valid_i,
    output logic     map_rsp_ready_o,
    // Of each result we need the entry and the destination only
    /* verilator lint_off UNUSEDSIGNAL */
    input  map_rsp_t map_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Pending lookup at the allocator
    output logic            pend_lookup_valid_o,
    input  logic            pend_lookup_ready_i,
    output pending_lookup_t pend_lookup_o,
    input  logic            pend_result_valid_i,
    output logic            pend_result_ready_o,
    input  pending_result_t pend_result_i,

    // Die scheduler
    output logic     die_req_valid_o,
    input  logic     die_req_ready_i,
    output die_req_t die_req_o,
    input  logic     die_cpl_valid_i,
    output logic     die_cpl_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  die_cpl_t die_cpl_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Buffer zero fills and copy or zero responses
    output logic     buf_cmd_valid_o,
    input  logic     buf_cmd_ready_i,
    output buf_cmd_t buf_cmd_o,
    input  logic     buf_done_valid_i,
    output logic     buf_done_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  buf_rsp_t buf_done_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Unit completions to the intake
    output logic       unit_done_valid_o,
    input  logic       unit_done_ready_i,
    output unit_done_t unit_done_o,

    // Read fence for GC erases
    input  logic fence_flip_i,
    output logic fence_drained_o,

    // Drain for the allocator: slots leave the pending lookup only after
    // every read that could still name them has passed it
    input  logic drain_flip_i,
    output logic drain_done_o
);

  localparam int unsigned LookupDepth = 4;
  // Reads of one epoch in flight: inside the map engine, in the result
  // queues and here, well below 256
  localparam int unsigned ReadCountWidth = 8;
  // The drain epoch travels above the read-fence epoch
  localparam int unsigned MapCtxDrainBit = MapCtxEpochBit + 1;

  typedef logic [ReadCountWidth-1:0] read_count_t;

  // Map result classes
  host_dest_t map_dest;
  logic       map_is_pua;
  logic       map_unmapped;
  logic       map_fire;
  logic       zero_push_ready;
  logic       lost_push_ready;
  logic       epoch_push_ready;
  logic       map_epoch;
  logic       map_drain;

  assign map_dest            = host_dest_t'(map_rsp_i.ctx[$bits(host_dest_t)-1:0]);
  assign map_epoch           = map_rsp_i.ctx[MapCtxEpochBit];
  assign map_drain           = map_rsp_i.ctx[MapCtxDrainBit];
  assign map_is_pua          = entry_is_pua(map_rsp_i.old_entry);
  assign map_unmapped        = (map_rsp_i.old_entry == MapUnmapped);

  assign pend_lookup_valid_o = map_rsp_valid_i && map_is_pua && epoch_push_ready;
  assign pend_lookup_o       = '{pua: entry_to_pua(map_rsp_i.old_entry), dest: map_dest};

  always_comb begin
    if (map_is_pua) begin
      map_rsp_ready_o = pend_lookup_ready_i && epoch_push_ready;
    end else if (map_unmapped) begin
      map_rsp_ready_o = zero_push_ready;
    end else begin
      map_rsp_ready_o = lost_push_ready;
    end
  end

  assign map_fire = map_rsp_valid_i && map_rsp_ready_o;

  // Zero fills of unmapped units
  logic       zero_valid;
  host_dest_t zero_dest;

  aqf_fifo #(
      .T    (host_dest_t),
      .Depth(2)
  ) u_zero_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (map_fire && !map_is_pua && map_unmapped),
      .in_ready_o (zero_push_ready),
      .in_data_i  (map_dest),
      .out_valid_o(zero_valid),
      .out_ready_i(buf_cmd_ready_i),
      .out_data_o (zero_dest),
      /* verilator lint_off PINCONNECTEMPTY */
      // Fill level not needed
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_comb begin
    buf_cmd_o      = '0;
    buf_cmd_o.op   = BufZero;
    buf_cmd_o.dest = zero_dest;
    buf_cmd_o.ctx  = {BufOwnerRead, 6'd0};
  end
  assign buf_cmd_valid_o = zero_valid;

  // Lost entries, reserved values and failed lookups complete at once
  typedef struct packed {
    host_dest_t dest;
    logic       failed;
  } lost_t;

  logic  lost_valid;
  logic  lost_ready;
  lost_t lost;

  aqf_fifo #(
      .T    (lost_t),
      .Depth(2)
  ) u_lost_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (map_fire && !map_is_pua && !map_unmapped),
      .in_ready_o (lost_push_ready),
      .in_data_i  ('{dest: map_dest, failed: map_rsp_i.failed}),
      .out_valid_o(lost_valid),
      .out_ready_i(lost_ready),
      .out_data_o (lost),
      /* verilator lint_off PINCONNECTEMPTY */
      // Fill level not needed
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Epoch stamp on the way to the map engine. A flip waits while a lookup is
  // offered and not yet taken, so the stamp of an offered lookup never
  // changes.
  logic epoch_q;
  logic flip_pending_q;
  logic lookup_fire;
  logic lookup_held;

  assign map_req_valid_o = lookup_valid_i;
  assign lookup_ready_o  = map_req_ready_i;
  assign lookup_fire     = lookup_valid_i && map_req_ready_i;
  assign lookup_held     = lookup_valid_i && !map_req_ready_i;

  logic drain_epoch_q;
  logic drain_pending_q;

  always_comb begin
    map_req_o = lookup_i;
    map_req_o.ctx[MapCtxEpochBit] = epoch_q;
    map_req_o.ctx[MapCtxDrainBit] = drain_epoch_q;
  end

  // Epochs of each read waiting for its pending lookup result
  logic result_epoch;
  logic result_drain;
  logic result_fire;
  logic result_epoch_valid;

  aqf_fifo #(
      .T    (logic [1:0]),
      .Depth(LookupDepth)
  ) u_epoch_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (map_fire && map_is_pua),
      .in_ready_o (epoch_push_ready),
      .in_data_i  ({map_drain, map_epoch}),
      .out_valid_o(result_epoch_valid),
      .out_ready_i(result_fire),
      .out_data_o ({result_drain, result_epoch}),
      /* verilator lint_off PINCONNECTEMPTY */
      // Fill level not needed
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Lookup results: a hit is finished here, a miss goes to the die
  pua_t result_pua;
  assign result_pua          = pend_result_i.pua;
  assign die_req_valid_o     = pend_result_valid_i && !pend_result_i.hit;
  assign pend_result_ready_o = pend_result_i.hit || die_req_ready_i;
  assign result_fire         = pend_result_valid_i && pend_result_ready_o;

  always_comb begin
    die_req_o                          = '0;
    die_req_o.cls                      = ClassHostRead;
    die_req_o.die                      = result_pua.die;
    die_req_o.planes                   = '0;
    die_req_o.planes[result_pua.plane] = 1'b1;
    die_req_o.block                    = result_pua.superblock;
    die_req_o.page                     = result_pua.page;
    die_req_o.unit                     = result_pua.unit;
    die_req_o.count                    = count_t'(1);
    die_req_o.to_host                  = 1'b1;
    die_req_o.handle                   = handle_t'(pend_result_i.dest);
    die_req_o.ctx                      = die_ctx_t'(pend_result_i.dest);
  end

  // Reads from lookup acceptance until they leave for a die queue, a copy,
  // a zero fill or a lost completion, per epoch
  read_count_t reads_q[2];
  logic        leave_at_map;

  assign leave_at_map = map_fire && !map_is_pua;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_q[0]     <= '0;
      reads_q[1]     <= '0;
      epoch_q        <= 1'b0;
      flip_pending_q <= 1'b0;
    end else begin
      for (int unsigned e = 0; e < 2; e++) begin
        reads_q[e] <= reads_q[e] + read_count_t'(lookup_fire && (epoch_q == e[0])) -
                      read_count_t'(leave_at_map && (map_epoch == e[0])) -
                      read_count_t'(result_fire && (result_epoch == e[0]));
      end
      if ((fence_flip_i || flip_pending_q) && !lookup_held) begin
        epoch_q        <= !epoch_q;
        flip_pending_q <= 1'b0;
      end else if (fence_flip_i) begin
        flip_pending_q <= 1'b1;
      end
    end
  end

  assign fence_drained_o = !flip_pending_q && !fence_flip_i && (reads_q[!epoch_q] == '0);

  // Drain epoch for the allocator, counted like the read fence from the map
  // request to the pending lookup answer
  read_count_t drain_reads_q[2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_reads_q[0] <= '0;
      drain_reads_q[1] <= '0;
      drain_epoch_q    <= 1'b0;
      drain_pending_q  <= 1'b0;
    end else begin
      for (int unsigned e = 0; e < 2; e++) begin
        drain_reads_q[e] <= drain_reads_q[e] +
                            read_count_t'(lookup_fire && (drain_epoch_q == e[0])) -
                            read_count_t'(leave_at_map && (map_drain == e[0])) -
                            read_count_t'(result_fire && (result_drain == e[0]));
      end
      if ((drain_flip_i || drain_pending_q) && !lookup_held) begin
        drain_epoch_q   <= !drain_epoch_q;
        drain_pending_q <= 1'b0;
      end else if (drain_flip_i) begin
        drain_pending_q <= 1'b1;
      end
    end
  end

  assign drain_done_o = !drain_pending_q && !drain_flip_i &&
                        (drain_reads_q[!drain_epoch_q] == '0);

  // Unit completions: flash, buffer responses, lost entries
  logic       [2:0] done_valid;
  logic       [2:0] done_ready;
  unit_done_t       done_data  [3];

  assign done_valid = {lost_valid, buf_done_valid_i, die_cpl_valid_i};
  assign done_data[0] = '{
          dest: host_dest_t'(die_cpl_i.ctx[$bits(host_dest_t)-1:0]),
          status: (die_cpl_i.status == FlashPass) ? UnitOk : UnitUncorrectable,
          place: '{die: die_cpl_i.die, block: die_cpl_i.block, page: die_cpl_i.page}
      };
  assign done_data[1] = '{
          dest: buf_done_i.dest,
          status: (buf_done_i.op == BufZero) ? UnitUnmapped : UnitOk,
          place: '0
      };
  assign done_data[2] = '{
          dest: lost.dest,
          status: lost.failed ? UnitInternalError : UnitUncorrectable,
          place: '0
      };

  assign die_cpl_ready_o = done_ready[0];
  assign buf_done_ready_o = done_ready[1];
  assign lost_ready = done_ready[2];

  aqf_rr_arb #(
      .T     (unit_done_t),
      .Inputs(3)
  ) u_done_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (done_valid),
      .in_ready_o (done_ready),
      .in_data_i  (done_data),
      .out_valid_o(unit_done_valid_o),
      .out_ready_i(unit_done_ready_i),
      .out_data_o (unit_done_o),
      /* verilator lint_off PINCONNECTEMPTY */
      // Requester index not needed
      .out_index_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  `AQF_ASSERT_HANDSHAKE(rdroute_lookup, pend_lookup_valid_o, pend_lookup_ready_i, pend_lookup_o,
                        clk_i, rst_ni)
  `AQF_ASSERT_HANDSHAKE(rdroute_die_req, die_req_valid_o, die_req_ready_i, die_req_o, clk_i, rst_ni)
  `AQF_ASSERT_HANDSHAKE(rdroute_buf_cmd, buf_cmd_valid_o, buf_cmd_ready_i, buf_cmd_o, clk_i, rst_ni)
  `AQF_ASSERT_HANDSHAKE(rdroute_unit_done, unit_done_valid_o, unit_done_ready_i, unit_done_o,
                        clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(rdroute_lookup_valid_known, pend_lookup_valid_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(rdroute_die_req_valid_known, die_req_valid_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(rdroute_buf_cmd_valid_known, buf_cmd_valid_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(rdroute_unit_done_valid_known, unit_done_valid_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(rdroute_drained_known, fence_drained_o, clk_i, rst_ni)
  `AQF_ASSERT(rdroute_epoch_count_room, (reads_q[0] != '1) && (reads_q[1] != '1), clk_i, rst_ni)
  `AQF_ASSERT(rdroute_drain_count_room, (drain_reads_q[0] != '1) && (drain_reads_q[1] != '1),
              clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(rdroute_drain_done_known, drain_done_o, clk_i, rst_ni)
  // Every read in flight is counted once in each epoch pair
  `AQF_ASSERT(rdroute_drain_total, (32'(drain_reads_q[0]) + 32'(drain_reads_q[1])) ==
                                   (32'(reads_q[0]) + 32'(reads_q[1])), clk_i, rst_ni)
  `AQF_ASSERT(rdroute_result_expected, pend_result_valid_i |-> result_epoch_valid, clk_i, rst_ni)
  `AQF_ASSERT(rdroute_buf_done_op,
              buf_done_valid_i |-> (buf_done_i.op == BufZero || buf_done_i.op == BufCopy), clk_i,
              rst_ni)
  `AQF_ASSERT(
      rdroute_cpl_status,
      die_cpl_valid_i |-> (die_cpl_i.status == FlashPass || die_cpl_i.status == FlashUncorrectable),
      clk_i, rst_ni)

endmodule
