// Issue arbiter of the map engine /D. Request ports are granted a cycle
// ahead, so req_ready_o comes straight from a register. The grant for the
// next cycle reserves result space, a miss slot, a waiter and change space
// against the counts as they will stand after this cycle's issue. Internal
// operations (fills, replays, retries and cleans) take the cycles that no
// granted request uses, and alternate with requests when both wait.

`include "aqf_assert.svh"

module aqf_map_arb
  import aqf_pkg::*;
  import aqf_map_pkg::*;
#(
    localparam int unsigned ChangeCountWidth = $clog2(ChangeDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Requests
    input  logic     [MapPorts-1:0] req_valid_i,
    output logic     [MapPorts-1:0] req_ready_o,
    input  map_req_t                req_i      [MapPorts],

    // Engine state
    input logic                        init_done_i,
    input logic                        sweep_i,
    input logic                        tag_high_i,
    input logic                        bank_high_i,
    input logic                        closed_i,
    input logic                        close_next_i,
    input logic [                 2:0] changes_pending_i,
    input logic [                 1:0] undecided_host_i,
    input logic [                 1:0] undecided_read_i,
    input logic [                 1:0] undecided_other_i,
    input logic [  SlotCountWidth-1:0] slots_used_i,
    input logic [  SlotCountWidth-1:0] slots_used_read_i,
    input logic [  SlotCountWidth-1:0] slots_used_other_i,
    input logic [WaiterCountWidth-1:0] pool_free_i,
    input logic [ChangeCountWidth-1:0] change_count_i,
    input logic [   InflightWidth-1:0] inflight_i        [MapPorts],
    input logic                        rsp_push_i,
    input logic                        rsp_push_next_i,

    // Internal operations
    input  logic                       fill_valid_i,
    input  slot_t                      fill_slot_i,
    input  logic                       fill_dirty_i,
    input  logic                       fill_failed_i,
    input  line_data_t                 fill_data_i,
    output logic                       fill_take_o,
    input  logic                       replay_valid_i,
    input  slot_t                      replay_slot_i,
    input  waiter_t                    replay_waiter_i,
    output logic                       replay_take_o,
    input  logic       [MissSlots-1:0] slot_failed_i,
    input  logic                       retry_valid_i,
    input  slot_t                      retry_slot_i,
    output logic                       retry_take_o,
    input  logic                       clean_valid_i,
    input  set_t                       clean_set_i,
    input  way_t                       clean_way_i,
    output logic                       clean_take_o,
    input  line_t                      slot_line_i    [MissSlots],
    input  way_t                       slot_way_i     [MissSlots],

    // Early answer of a fill's first waiter
    input  logic early_load_i,
    input  logic early_valid_i,
    input  logic early_writes_i,
    output logic early_take_o,
    output logic early_applied_take_o,
    input  logic early_applied_i,

    // Issue into the pipeline
    output logic       issue_o,
    output pipe_op_t   issue_op_o,
    output line_data_t issue_data_o
);

  // Grant
  logic     [MapPorts-1:0] grant_q;
  logic     [MapPorts-1:0] grant_d;
  port_t                   grant_port_q;
  port_t                   grant_port_d;
  port_t                   last_q;
  logic     [MapPorts-1:0] accepted;
  logic                    external_issue;
  map_req_t                external_req;

  // Internal operations
  logic                    internal_open;
  logic                    internal_want;
  logic                    internal_wins;
  logic                    turn_external_q;
  logic                    turn_external_next;
  logic                    replay_ok;
  logic                    change_room;
  logic                    early_change_room;
  logic                    early_writes;

  // Early answer bubble
  logic                    bubble_q;
  logic                    bubble_d;
  logic     [         2:0] bubble_wait_q;

  // Room after this cycle's issue
  logic                    issued_write;
  logic                    open_next;
  logic                    change_room_next;
  logic                    host_slot_room_next;
  logic                    shared_slot_room_next;
  logic                    other_slot_room_next;
  logic                    pool_room_next;
  logic                    shared_pool_room_next;
  logic     [MapPorts-1:0] known_next;
  logic     [MapPorts-1:0] eligible_next;
  logic     [MapPorts-1:0] after_last;
  logic     [MapPorts-1:0] known_pick;
  logic                    known_found;
  port_t                   known_index;
  logic                    spare_ok;
  port_t                   spare_index;

  // This cycle's issue
  assign accepted = grant_q & req_valid_i;
  assign external_issue = |accepted;
  assign external_req = req_i[grant_port_q];
  assign req_ready_o = grant_q;

  // Early answer, straight to the result and change queues in a cycle when
  // stage 4 pushes nothing. Its result space was reserved when the waiter
  // was accepted. While it waits, one issue slot in every four is left
  // empty, so stage 4 soon has a free cycle even under a stream of hits.
  // The empty slot is chosen a cycle ahead, from the fill load and the
  // stage 3 read that make an answer wait next cycle, so it falls in the
  // first cycle of the wait, as a grant in the same cycle would.
  assign early_change_room = (32'(change_count_i) + 32'(changes_pending_i)) < ChangeDepth;
  assign early_take_o = early_valid_i && !rsp_push_i && (!early_writes_i || early_change_room);
  assign early_writes = early_take_o && early_writes_i;
  assign early_applied_take_o = early_take_o && early_applied_i;
  assign bubble_d = (early_load_i || (early_valid_i && !early_take_o)) && rsp_push_next_i &&
      (bubble_wait_q <= 3'd1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bubble_q      <= 1'b0;
      bubble_wait_q <= '0;
    end else begin
      bubble_q <= bubble_d;
      if (bubble_d) begin
        bubble_wait_q <= 3'd5;
      end else if (bubble_wait_q != '0) begin
        bubble_wait_q <= bubble_wait_q - 1'b1;
      end
    end
  end

  // Internal operations, fills first
  assign internal_open = init_done_i && !sweep_i && !tag_high_i && !bank_high_i && !bubble_q;
  assign change_room = (32'(change_count_i) + 32'(changes_pending_i) + 32'(early_writes)) <
      ChangeDepth;
  assign replay_ok = replay_valid_i && (!op_writes(replay_waiter_i.op) || change_room);
  assign internal_want = internal_open &&
      (fill_valid_i || replay_ok || retry_valid_i || clean_valid_i);
  assign internal_wins = internal_want && !external_issue;

  assign fill_take_o = internal_wins && fill_valid_i;
  assign replay_take_o = internal_wins && !fill_valid_i && replay_ok;
  assign retry_take_o = internal_wins && !fill_valid_i && !replay_ok && retry_valid_i;
  assign clean_take_o = internal_wins && !fill_valid_i && !replay_ok && !retry_valid_i;

  assign issue_o = internal_wins || external_issue;

  always_comb begin
    issue_op_o           = '0;
    issue_data_o         = fill_data_i;
    issue_op_o.kind      = PipeRequest;
    issue_op_o.port      = grant_port_q;
    issue_op_o.op        = external_req.op;
    issue_op_o.line      = external_req.lpn[LpnWidth-1:EntryIndexWidth];
    issue_op_o.index     = external_req.lpn[EntryIndexWidth-1:0];
    issue_op_o.new_entry = external_req.new_entry;
    issue_op_o.expected  = external_req.expected;
    issue_op_o.ctx       = external_req.ctx;
    if (fill_take_o) begin
      issue_op_o        = '0;
      issue_op_o.kind   = PipeFill;
      issue_op_o.slot   = fill_slot_i;
      issue_op_o.op     = fill_dirty_i ? MapUpdate : MapLookup;
      issue_op_o.line   = slot_line_i[fill_slot_i];
      issue_op_o.way    = slot_way_i[fill_slot_i];
      issue_op_o.failed = fill_failed_i;
    end else if (replay_take_o) begin
      issue_op_o.kind      = PipeReplay;
      issue_op_o.port      = replay_waiter_i.port;
      issue_op_o.op        = replay_waiter_i.op;
      issue_op_o.line      = slot_line_i[replay_slot_i];
      issue_op_o.index     = replay_waiter_i.index;
      issue_op_o.new_entry = replay_waiter_i.new_entry;
      issue_op_o.expected  = replay_waiter_i.expected;
      issue_op_o.ctx       = replay_waiter_i.ctx;
      issue_op_o.slot      = replay_slot_i;
      issue_op_o.way       = slot_way_i[replay_slot_i];
      issue_op_o.failed    = slot_failed_i[replay_slot_i];
    end else if (retry_take_o) begin
      issue_op_o      = '0;
      issue_op_o.kind = PipeAlloc;
      issue_op_o.slot = retry_slot_i;
      issue_op_o.line = slot_line_i[retry_slot_i];
    end else if (clean_take_o) begin
      issue_op_o      = '0;
      issue_op_o.kind = PipeClean;
      issue_op_o.line = line_t'(clean_set_i);
      issue_op_o.way  = clean_way_i;
    end
  end

  // Turns, once both kinds have waited
  assign turn_external_next = issue_o ? internal_wins : turn_external_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_external_q <= 1'b0;
    end else begin
      turn_external_q <= turn_external_next;
    end
  end

  // Room for one request next cycle. Every count is taken as it will stand
  // after this cycle's issue and early answer, with frees not counted. The
  // next early answer can still add one change, so one place is kept for it.
  // The ports other than host read leave the host read share of the miss
  // slots and of the waiter places.
  assign issued_write = (external_issue && op_writes(
      external_req.op
  )) || (replay_take_o && op_writes(
      replay_waiter_i.op
  ));
  assign open_next = init_done_i && !sweep_i && !closed_i && !close_next_i && !tag_high_i &&
      !bank_high_i && !bubble_d;
  assign change_room_next = (32'(change_count_i) + 32'(changes_pending_i) + 32'(early_writes) +
                             32'(issued_write) + 1) < ChangeDepth;
  assign host_slot_room_next = (32'(slots_used_i) + 32'(undecided_host_i) +
                                32'(undecided_other_i) + 32'(external_issue)) < MissSlots;
  assign shared_slot_room_next = host_slot_room_next &&
      ((32'(slots_used_i) - 32'(slots_used_read_i) + 32'(undecided_host_i) -
        32'(undecided_read_i) + 32'(undecided_other_i) +
        32'(external_issue && !port_is_read(
      grant_port_q
  ))) < (MissSlots - HostReadMissSlots));
  assign other_slot_room_next = shared_slot_room_next &&
      ((32'(slots_used_other_i) + 32'(undecided_other_i) +
        32'(external_issue && !port_is_host(
      grant_port_q
  ))) < OtherMissSlots);
  assign pool_room_next = 32'(pool_free_i) >
      (32'(undecided_host_i) + 32'(undecided_other_i) + 32'(external_issue));
  assign shared_pool_room_next = 32'(pool_free_i) >
      (32'(undecided_host_i) + 32'(undecided_other_i) + 32'(external_issue) + HostReadWaiters);

  // A request not taken this cycle is still there next cycle with the same
  // operation. A port taken this cycle may send another one, whose
  // operation is not known yet, so it is granted only with change room.
  always_comb begin
    for (int p = 0; p < MapPorts; p++) begin
      logic writes;
      known_next[p] = req_valid_i[p] && !accepted[p];
      writes = known_next[p] ? op_writes(req_i[p].op) : 1'b1;
      eligible_next[p] = open_next &&
          ((32'(inflight_i[p]) + 32'(accepted[p])) < ResultDepth) &&
          (port_is_read(port_t'(p)) ? (host_slot_room_next && pool_room_next) :
          ((port_is_host(port_t'(p)) ? shared_slot_room_next : other_slot_room_next) &&
           shared_pool_room_next)) && (!writes || change_room_next);
      after_last[p] = port_t'(p) > last_q;
    end
  end

  // Round-robin over the known requests, after the port granted last
  always_comb begin
    logic [MapPorts-1:0] candidates;
    logic [MapPorts-1:0] later;
    candidates  = known_next & eligible_next;
    later       = candidates & after_last;
    known_pick  = (later != '0) ? later : candidates;
    known_found = candidates != '0;
    known_index = '0;
    for (int p = MapPorts - 1; p >= 0; p--) begin
      if (known_pick[p]) begin
        known_index = port_t'(p);
      end
    end
  end

  // Without a known request the grant stays with the port taken this cycle,
  // so that a stream keeps its rate, else it rests on the host read port,
  // whose lone reads carry the latency target
  assign spare_index = external_issue ? grant_port_q : port_t'(MapPortHostRead);
  assign spare_ok    = eligible_next[spare_index];

  always_comb begin
    grant_d      = '0;
    grant_port_d = grant_port_q;
    if (!(internal_want && !turn_external_next)) begin
      if (known_found) begin
        grant_d[known_index] = 1'b1;
        grant_port_d         = known_index;
      end else if (spare_ok) begin
        grant_d[spare_index] = 1'b1;
        grant_port_d         = spare_index;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_q      <= '0;
      grant_port_q <= '0;
      last_q       <= port_t'(MapPorts - 1);
    end else begin
      grant_q      <= grant_d;
      grant_port_q <= grant_port_d;
      if (external_issue) begin
        last_q <= grant_port_q;
      end
    end
  end

`ifndef SYNTHESIS
  // The grant relies on a request held until it is taken
  logic     [MapPorts-1:0] held_q;
  map_req_t                held_req_q[MapPorts];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= req_valid_i & ~req_ready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    held_req_q <= req_i;
  end

  for (genvar p = 0; p < MapPorts; p++) begin : g_req_checks
    `AQF_ASSERT(arb_request_held, !held_q[p] || (req_valid_i[p] && (req_i[p] == held_req_q[p])),
                clk_i, rst_ni)
  end
`endif

  // The host ports get a quarter of the miss slots, at least one
  `AQF_ASSERT_INIT(arb_host_miss_slots, MissSlots >= 4)

  `AQF_ASSERT(arb_one_grant, $onehot0(grant_q), clk_i, rst_ni)
  `AQF_ASSERT(arb_grant_port, (grant_q == '0) || grant_q[grant_port_q], clk_i, rst_ni)
  `AQF_ASSERT(arb_one_source, !(internal_wins && external_issue), clk_i, rst_ni)
  `AQF_ASSERT(arb_issue_open, !external_issue || (init_done_i && !sweep_i && !closed_i), clk_i,
              rst_ni)
  `AQF_ASSERT(arb_issue_result_room,
              !external_issue || (32'(inflight_i[grant_port_q]) < ResultDepth), clk_i, rst_ni)
  `AQF_ASSERT(arb_issue_change_room, !(external_issue && op_writes(external_req.op
              )) || change_room, clk_i, rst_ni)
  `AQF_ASSERT(
      arb_issue_pool_room,
      !external_issue || (32'(pool_free_i) > (32'(undecided_host_i) + 32'(undecided_other_i))),
      clk_i, rst_ni)

endmodule
