// Map cache pipeline. Stage 1 reads the tags and the set state and matches
// the miss slots, stage 2 decides hit, join a miss, or allocate a way and
// writes the set's row back, stage 3 accesses the entry banks, and stage 4
// returns the old entry and writes the new one.
// A fill only installs its line, because its first waiter has already been
// answered from the fill data. Every decision is taken in stage 2 in issue
// order, and nothing after it can stall, so the arbiter reserves what it
// may need.

`include "aqf_assert.svh"

module aqf_map_pipe
  import aqf_pkg::*;
  import aqf_map_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    output logic init_done_o,
    output logic sweep_o,
    input  logic clear_i,

    // Issue from the arbiter
    input logic       issue_i,
    input pipe_op_t   issue_op_i,
    input line_data_t issue_data_i,

    // What the arbiter has to hold back for
    output logic        tag_high_o,
    output logic        bank_high_o,
    output logic [ 2:0] changes_pending_o,
    output logic [ 1:0] undecided_host_o,
    output logic [ 1:0] undecided_read_o,
    output logic [ 1:0] undecided_other_o,
    output logic        busy_o,
    output logic        any_dirty_o,
    output logic [31:0] set_full_waits_o,

    // Miss slots
    input  logic      [MissSlots-1:0] slot_active_i,
    input  logic      [MissSlots-1:0] slot_no_way_i,
    input  logic      [MissSlots-1:0] slot_read_i,
    input  ticket_t                   slot_ticket_i     [MissSlots],
    input  line_t                     slot_line_i       [MissSlots],
    input  logic                      slot_free_valid_i,
    input  slot_t                     slot_free_i,
    output logic                      alloc_o,
    output line_t                     alloc_line_o,
    output logic                      alloc_host_o,
    output logic                      alloc_read_o,
    output ticket_t                   alloc_ticket_o,
    output logic                      alloc_has_way_o,
    output way_t                      alloc_way_o,
    output logic                      assign_o,
    output slot_t                     assign_slot_o,
    output way_t                      assign_way_o,
    output logic                      append_o,
    output slot_t                     append_slot_o,
    output waiter_t                   append_waiter_o,
    output logic                      filled_o,
    output slot_t                     filled_slot_o,
    output logic                      replay_done_o,
    output slot_t                     replay_done_slot_o,
    input  logic                      release_i,
    output logic                      read_o,
    output slot_t                     read_slot_o,
    output line_t                     read_line_o,
    output logic                      local_o,
    output slot_t                     local_slot_o,
    output wb_index_t                 local_index_o,

    // Write-back buffer
    input  logic       wb_free_valid_i,
    input  wb_index_t  wb_free_index_i,
    input  logic       wb_spare_i,
    output logic       wb_alloc_o,
    output line_t      wb_alloc_line_o,
    output logic       wb_link_o,
    output wb_index_t  wb_link_index_o,
    output line_t      wb_link_line_o,
    output logic       wb_lookup_o,
    output line_t      wb_lookup_line_o,
    input  logic       wb_lookup_hit_i,
    input  wb_index_t  wb_lookup_index_i,
    output logic       wb_write_o,
    output wb_index_t  wb_write_index_o,
    output line_data_t wb_write_data_o,

    // Results, stage 4
    output logic        rsp_next_o,
    output logic        rsp_valid_o,
    output port_t       rsp_port_o,
    output map_rsp_t    rsp_o,
    output logic        change_valid_o,
    output map_change_t change_o
);

  // Set state
  set_row_t                        s2_row;
  logic                            row_write;
  set_row_t                        row_next;

  // Tags as of stage 2
  logic                            tag_read_next;
  logic                            tag_push;
  way_t                            tag_push_way;
  line_tag_t                       s2_tags           [       MapWays];

  // Stage registers
  logic                            s1_valid_q;
  pipe_op_t                        s1_q;
  line_data_t                      s1_data_q;
  logic                            s2_valid_q;
  pipe_op_t                        s2_q;
  line_data_t                      s2_data_q;
  logic       [     MissSlots-1:0] s2_slot_match_q;
  logic                            s2_forward_q;
  slot_t                           s2_forward_slot_q;

  logic                            s3_valid_q;
  logic                            s3_read_q;
  logic                            s3_failed_q;
  logic                            s3_evict_q;
  pipe_op_t                        s3_q;
  way_t                            s3_way;
  way_t                            s3_way_q;
  wb_index_t                       s3_wb_index_q;
  line_t                           s3_victim_line_q;

  logic                            s4_valid_q;
  logic                            s4_read_q;
  logic                            s4_failed_q;
  logic                            s4_evict_q;
  // Kind, slot and way are done with after stage 3
  /* verilator lint_off UNUSEDSIGNAL */
  pipe_op_t                        s4_q;
  /* verilator lint_on UNUSEDSIGNAL */
  way_t                            s4_way_q;
  wb_index_t                       s4_wb_index_q;

  logic                            s5_write_q;
  wb_index_t                       s5_wb_index_q;
  line_data_t                      s5_data_q;

  // Stage 2 decision
  set_t                            s2_set;
  line_tag_t                       s2_tag;
  logic       [       MapWays-1:0] s2_valid_bits;
  logic       [       MapWays-1:0] s2_dirty_bits;
  logic       [       MapWays-1:0] s2_busy_bits;
  logic       [     PlruWidth-1:0] s2_plru;
  logic       [       MapWays-1:0] tag_hit;
  way_t                            hit_way;
  logic       [     MissSlots-1:0] slot_match;
  logic                            slot_hit;
  slot_t                           slot_hit_index;
  logic       [       MapWays-1:0] candidates;
  logic       [       MapWays-1:0] clean_ways;
  logic                            have_victim;
  logic                            spare_way;
  way_t                            victim;
  way_t                            first_choice;
  logic                            first_dirty;
  way_t                            clean_way;
  logic                            use_clean;
  logic                            victim_dirty;
  logic                            miss_read;
  logic                            read_waiting;
  logic                            read_turn;
  logic                            read_park;
  logic                            way_room;
  logic                            entry_room;
  logic                            can_alloc;
  logic                            is_request;
  logic                            request_join;
  logic                            request_hit;
  logic                            request_miss;
  logic                            alloc_retry;
  logic                            take_way;
  logic                            evict;
  logic                            clean;
  logic                            data_access;
  logic                            failed_replay;
  way_t                            data_way;
  logic                            full_set_wait;
  logic                            s1_writes;
  logic                            s2_writes;
  slot_t                           fetch_slot;
  logic       [              31:0] set_full_waits_q;

  // Stage 4
  map_entry_t                      bank_data         [MapLineEntries];
  logic       [MapLineEntries-1:0] bank_high;
  map_entry_t                      s4_old;
  logic                            s4_applied;

  // The way the tree points to, passing over a half or a way that may not
  // be taken
  function automatic way_t plru_victim(logic [PlruWidth-1:0] bits, logic [MapWays-1:0] allowed);
    logic upper;
    upper = bits[0] ? (|allowed[3:2]) : !(|allowed[1:0]);
    if (upper) begin
      return {1'b1, bits[2] ? allowed[3] : !allowed[2]};
    end
    return {1'b0, bits[1] ? allowed[1] : !allowed[0]};
  endfunction

  function automatic logic [PlruWidth-1:0] plru_touch(logic [PlruWidth-1:0] bits, way_t way);
    logic [PlruWidth-1:0] next;
    next    = bits;
    next[0] = !way[1];
    if (way[1]) begin
      next[2] = !way[0];
    end else begin
      next[1] = !way[0];
    end
    return next;
  endfunction

  // Set state and tag array
  aqf_map_state u_state (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .init_done_o(init_done_o),
      .sweep_o    (sweep_o),
      .clear_i    (clear_i),
      .read_i     (issue_i),
      .read_set_i (line_set(issue_op_i.line)),
      .row_o      (s2_row),
      .write_i    (row_write),
      .write_set_i(s2_set),
      .write_row_i(row_next),
      .any_dirty_o(any_dirty_o)
  );

  assign tag_read_next = issue_i && (issue_op_i.kind inside {PipeRequest, PipeAlloc, PipeClean});

  aqf_map_tags u_tags (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .read_next_i    (tag_read_next),
      .read_set_next_i(line_set(issue_op_i.line)),
      .s2_set_i       (s2_set),
      .tags_o         (s2_tags),
      .push_i         (tag_push),
      .push_way_i     (tag_push_way),
      .push_tag_i     (s2_tag),
      .high_o         (tag_high_o)
  );

  // Stage 1
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= issue_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_i) begin
      s1_q      <= issue_op_i;
      s1_data_q <= issue_data_i;
    end
  end

  // Stage 2, with the miss-slot match from stage 1 and a forward of the
  // slot that stage 2 allocates in the same cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q      <= 1'b0;
      s2_slot_match_q <= '0;
      s2_forward_q    <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
      for (int i = 0; i < MissSlots; i++) begin
        s2_slot_match_q[i] <= slot_active_i[i] && (slot_line_i[i] == s1_q.line);
      end
      s2_forward_q <= alloc_o && (s2_q.line == s1_q.line);
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_q              <= s1_q;
      s2_data_q         <= s1_data_q;
      s2_forward_slot_q <= slot_free_i;
    end
  end

  assign s2_set        = line_set(s2_q.line);
  assign s2_tag        = line_tag(s2_q.line);
  assign s2_valid_bits = s2_row.valid;
  assign s2_dirty_bits = s2_row.dirty;
  assign s2_busy_bits  = s2_row.busy;
  assign s2_plru       = s2_row.plru;

  always_comb begin
    hit_way = '0;
    for (int w = MapWays - 1; w >= 0; w--) begin
      tag_hit[w] = s2_valid_bits[w] && (s2_tags[w] == s2_tag);
      if (tag_hit[w]) begin
        hit_way = way_t'(w);
      end
    end
  end

  assign slot_match = s2_slot_match_q & slot_active_i;
  assign slot_hit   = (|slot_match) || s2_forward_q;

  always_comb begin
    slot_hit_index = s2_forward_slot_q;
    if (!s2_forward_q) begin
      for (int i = MissSlots - 1; i >= 0; i--) begin
        if (slot_match[i]) begin
          slot_hit_index = slot_t'(i);
        end
      end
    end
  end

  // Victim: an idle invalid way, else the idle way the pseudo-LRU tree
  // points to. Ways waiting for a fill or replaying are never taken.
  always_comb begin
    logic [MapWays-1:0] empty;
    candidates   = ~s2_busy_bits;
    empty        = candidates & ~s2_valid_bits;
    have_victim  = |candidates;
    spare_way    = $countones(candidates) >= 2;
    first_choice = plru_victim(s2_plru, candidates);
    if (|empty) begin
      for (int w = MapWays - 1; w >= 0; w--) begin
        if (empty[w]) begin
          first_choice = way_t'(w);
        end
      end
    end
  end

  // A dirty victim that may take no write-back entry gives way to an idle
  // clean line, so the miss need not wait for a B response
  assign clean_ways  = candidates & ~s2_dirty_bits;
  assign first_dirty = s2_valid_bits[first_choice] && s2_dirty_bits[first_choice];
  assign use_clean   = first_dirty && !entry_room && (|clean_ways);

  always_comb begin
    clean_way = '0;
    for (int w = MapWays - 1; w >= 0; w--) begin
      if (clean_ways[w]) begin
        clean_way = way_t'(w);
      end
    end
  end

  assign victim = use_clean ? clean_way : first_choice;
  assign victim_dirty = first_dirty && !use_clean;

  // Host read priority. A host read miss that parks takes the set's next
  // ticket, and only the host read holding the ticket being served may then
  // take a way of the set, so no later miss of the set overtakes it. The
  // other ports leave the last idle way of a set and the host read share of
  // the write-back entries.
  assign miss_read = (s2_q.kind == PipeAlloc) ? slot_read_i[s2_q.slot] : port_is_read(s2_q.port);
  assign read_waiting = s2_row.read_next != s2_row.read_serving;
  assign read_turn = ((s2_q.kind == PipeAlloc) && slot_read_i[s2_q.slot]) ?
      (slot_ticket_i[s2_q.slot] == s2_row.read_serving) : !read_waiting;
  assign way_room = miss_read ? have_victim : spare_way;
  assign entry_room = miss_read ? wb_free_valid_i : wb_spare_i;
  assign can_alloc = read_turn && way_room && (!victim_dirty || entry_room);

  assign is_request = s2_valid_q && (s2_q.kind == PipeRequest);
  assign request_join = is_request && slot_hit;
  assign request_hit = is_request && !slot_hit && (|tag_hit);
  assign request_miss = is_request && !slot_hit && !(|tag_hit);
  // A fill from the write-back buffer can free a slot and a new miss can take
  // it while an older retry of the slot is still in stage 1, so a retry acts
  // only for the line it was issued for.
  assign alloc_retry  = s2_valid_q && (s2_q.kind == PipeAlloc) && slot_active_i[s2_q.slot] &&
      slot_no_way_i[s2_q.slot] && (slot_line_i[s2_q.slot] == s2_q.line);
  assign take_way = (request_miss || alloc_retry) && can_alloc;
  assign evict = take_way && victim_dirty;
  assign clean        = s2_valid_q && (s2_q.kind == PipeClean) && s2_valid_bits[s2_q.way] &&
      s2_dirty_bits[s2_q.way] && !s2_busy_bits[s2_q.way] && wb_spare_i;
  assign data_access = request_hit || (s2_valid_q && (s2_q.kind == PipeReplay) && !s2_q.failed);
  assign failed_replay = s2_valid_q && (s2_q.kind == PipeReplay) && s2_q.failed;
  assign data_way = request_hit ? hit_way : s2_q.way;
  assign read_park = request_miss && miss_read && !can_alloc;
  assign full_set_wait = request_miss && !way_room;

  assign tag_push = take_way;
  assign tag_push_way = victim;

  // Miss slot decisions
  assign alloc_o = request_miss;
  assign alloc_line_o = s2_q.line;
  assign alloc_host_o = port_is_host(s2_q.port);
  assign alloc_read_o = miss_read;
  assign alloc_ticket_o = s2_row.read_next;
  assign alloc_has_way_o = can_alloc;
  assign alloc_way_o = victim;
  assign assign_o = alloc_retry && can_alloc;
  assign assign_slot_o = s2_q.slot;
  assign assign_way_o = victim;
  assign append_o = request_join || request_miss;
  assign append_slot_o = request_miss ? slot_free_i : slot_hit_index;
  assign append_waiter_o = '{
          op: s2_q.op,
          index: s2_q.index,
          new_entry: s2_q.new_entry,
          expected: s2_q.expected,
          ctx: s2_q.ctx,
          port: s2_q.port
      };
  assign filled_o = s2_valid_q && (s2_q.kind == PipeFill);
  assign filled_slot_o = s2_q.slot;
  assign replay_done_o = s2_valid_q && (s2_q.kind == PipeReplay);
  assign replay_done_slot_o = s2_q.slot;

  assign wb_alloc_o = evict || clean;
  assign wb_alloc_line_o = {evict ? s2_tags[victim] : s2_tags[s2_q.way], s2_set};

  // Set state, one row write per cycle
  always_comb begin
    row_next = s2_row;
    // An update marks the line dirty here, before its write, so a victim
    // chosen in the next cycle is written back. A CAS that fails leaves the
    // line dirty.
    if (data_access) begin
      row_next.plru = plru_touch(s2_plru, data_way);
      if (op_writes(s2_q.op)) begin
        row_next.dirty[data_way] = 1'b1;
      end
    end
    if (take_way) begin
      row_next.valid[victim] = 1'b0;
      row_next.dirty[victim] = 1'b0;
      row_next.busy[victim]  = 1'b1;
      row_next.plru          = plru_touch(s2_plru, victim);
    end
    if (filled_o && !s2_q.failed) begin
      row_next.valid[s2_q.way] = 1'b1;
      row_next.plru            = plru_touch(s2_plru, s2_q.way);
      if (op_writes(s2_q.op)) begin
        row_next.dirty[s2_q.way] = 1'b1;
      end
    end
    if (release_i) begin
      row_next.busy[s2_q.way] = 1'b0;
    end
    if (clean) begin
      row_next.dirty[s2_q.way] = 1'b0;
    end
    if (read_park) begin
      row_next.read_next = s2_row.read_next + 1'b1;
    end
    if (assign_o && miss_read) begin
      row_next.read_serving = s2_row.read_serving + 1'b1;
    end
  end

  assign row_write = data_access || take_way || filled_o || release_i || clean || read_park;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_full_waits_q <= '0;
    end else if (full_set_wait) begin
      set_full_waits_q <= set_full_waits_q + 1'b1;
    end
  end

  assign set_full_waits_o = set_full_waits_q;

  // Stage 3
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q  <= 1'b0;
      s3_read_q   <= 1'b0;
      s3_failed_q <= 1'b0;
      s3_evict_q  <= 1'b0;
    end else begin
      s3_valid_q  <= s2_valid_q;
      s3_read_q   <= data_access;
      s3_failed_q <= failed_replay;
      s3_evict_q  <= wb_alloc_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_q             <= s2_q;
      s3_way_q         <= s3_way;
      s3_wb_index_q    <= wb_free_index_i;
      s3_victim_line_q <= wb_alloc_line_o;
    end
  end

  assign s3_way           = take_way ? victim : data_way;

  // Where the missing line comes from, decided with the miss so the AXI read
  // can leave at the end of stage 2
  assign fetch_slot       = request_miss ? slot_free_i : s2_q.slot;
  assign wb_lookup_o      = take_way;
  assign wb_lookup_line_o = s2_q.line;
  assign local_o          = take_way && wb_lookup_hit_i;
  assign local_slot_o     = fetch_slot;
  assign local_index_o    = wb_lookup_index_i;
  assign read_o           = take_way && !wb_lookup_hit_i;
  assign read_slot_o      = fetch_slot;
  assign read_line_o      = s2_q.line;

  assign wb_link_o        = s3_evict_q;
  assign wb_link_index_o  = s3_wb_index_q;
  assign wb_link_line_o   = s3_victim_line_q;

  // Entry banks, each told in stage 2 what to do in stage 3
  for (genvar b = 0; b < MapLineEntries; b++) begin : g_banks
    aqf_map_bank u_bank (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .clear_i     (clear_i),
        .read_i      ((data_access && (s2_q.index == entry_index_t'(b))) || wb_alloc_o),
        .fill_i      (filled_o && !s2_q.failed),
        .addr_i      ({s2_set, s3_way}),
        .fill_data_i (s2_data_q[b*MapEntryWidth+:MapEntryWidth]),
        .read_data_o (bank_data[b]),
        .push_i      (s4_read_q && s4_applied && (s4_q.index == entry_index_t'(b))),
        .push_maybe_i(s4_read_q && op_writes(s4_q.op) && (s4_q.index == entry_index_t'(b))),
        .push_addr_i ({line_set(s4_q.line), s4_way_q}),
        .push_data_i (s4_q.new_entry),
        .high_o      (bank_high[b])
    );
  end

  assign bank_high_o = |bank_high;

  // Stage 4
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q  <= 1'b0;
      s4_read_q   <= 1'b0;
      s4_failed_q <= 1'b0;
      s4_evict_q  <= 1'b0;
    end else begin
      s4_valid_q  <= s3_valid_q;
      s4_read_q   <= s3_read_q;
      s4_failed_q <= s3_failed_q;
      s4_evict_q  <= s3_evict_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_valid_q) begin
      s4_q          <= s3_q;
      s4_way_q      <= s3_way_q;
      s4_wb_index_q <= s3_wb_index_q;
    end
  end

  assign s4_old = bank_data[s4_q.index];

  always_comb begin
    unique case (s4_q.op)
      MapUpdate: s4_applied = 1'b1;
      MapCas:    s4_applied = (s4_old == s4_q.expected);
      default:   s4_applied = 1'b0;
    endcase
  end

  // A waiter of a failed line is answered without touching the line
  assign rsp_next_o         = s3_read_q || s3_failed_q;
  assign rsp_valid_o        = s4_read_q || s4_failed_q;
  assign rsp_port_o         = s4_q.port;
  assign rsp_o.ctx          = s4_q.ctx;
  assign rsp_o.lpn          = {s4_q.line, s4_q.index};
  assign rsp_o.old_entry    = s4_failed_q ? MapLost : s4_old;
  assign rsp_o.applied      = s4_applied && !s4_failed_q;
  assign rsp_o.failed       = s4_failed_q;
  assign change_valid_o     = s4_read_q && s4_applied;
  assign change_o.old_entry = s4_old;
  assign change_o.new_entry = s4_q.new_entry;

  // Stage 5, a victim or cleaned line into the write-back buffer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_write_q <= 1'b0;
    end else begin
      s5_write_q <= s4_evict_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s4_evict_q) begin
      s5_wb_index_q <= s4_wb_index_q;
      for (int b = 0; b < MapLineEntries; b++) begin
        s5_data_q[b*MapEntryWidth+:MapEntryWidth] <= bank_data[b];
      end
    end
  end

  assign wb_write_o = s5_write_q;
  assign wb_write_index_o = s5_wb_index_q;
  assign wb_write_data_o = s5_data_q;

  // Status for the arbiter
  assign s1_writes = (s1_q.kind inside {PipeRequest, PipeReplay}) && op_writes(s1_q.op);
  assign s2_writes = (s2_q.kind inside {PipeRequest, PipeReplay}) && op_writes(s2_q.op);

  always_comb begin
    changes_pending_o = '0;
    undecided_host_o  = '0;
    undecided_read_o  = '0;
    undecided_other_o = '0;
    if (s1_valid_q && s1_writes) begin
      changes_pending_o = changes_pending_o + 3'd1;
    end
    if (s2_valid_q && s2_writes) begin
      changes_pending_o = changes_pending_o + 3'd1;
    end
    if (s3_read_q && op_writes(s3_q.op)) begin
      changes_pending_o = changes_pending_o + 3'd1;
    end
    if (s4_read_q && op_writes(s4_q.op)) begin
      changes_pending_o = changes_pending_o + 3'd1;
    end
    if (s1_valid_q && (s1_q.kind == PipeRequest) && port_is_read(s1_q.port)) begin
      undecided_read_o = undecided_read_o + 2'd1;
    end
    if (is_request && port_is_read(s2_q.port)) begin
      undecided_read_o = undecided_read_o + 2'd1;
    end
    if (s1_valid_q && (s1_q.kind == PipeRequest)) begin
      if (port_is_host(s1_q.port)) begin
        undecided_host_o = undecided_host_o + 2'd1;
      end else begin
        undecided_other_o = undecided_other_o + 2'd1;
      end
    end
    if (is_request) begin
      if (port_is_host(s2_q.port)) begin
        undecided_host_o = undecided_host_o + 2'd1;
      end else begin
        undecided_other_o = undecided_other_o + 2'd1;
      end
    end
  end

  assign busy_o = sweep_o || s1_valid_q || s2_valid_q || s3_valid_q || s4_valid_q || s5_write_q;

  `AQF_ASSERT(pipe_alloc_slot, !alloc_o || slot_free_valid_i, clk_i, rst_ni)
  `AQF_ASSERT(pipe_alloc_wb, !wb_alloc_o || wb_free_valid_i, clk_i, rst_ni)
  `AQF_ASSERT(pipe_other_spare_way, !take_way || miss_read || ($countones(~s2_busy_bits) >= 2),
              clk_i, rst_ni)
  `AQF_ASSERT(pipe_other_spare_entry, !wb_alloc_o || (take_way && miss_read) || wb_spare_i, clk_i,
              rst_ni)
  `AQF_ASSERT(pipe_read_order, !(take_way && read_waiting) || (alloc_retry && miss_read), clk_i,
              rst_ni)
  `AQF_ASSERT(
      pipe_read_tickets,
      !s2_valid_q || (32'(ticket_t'(s2_row.read_next - s2_row.read_serving)) <= ResultDepth),
      clk_i, rst_ni)
  `AQF_ASSERT(pipe_one_tag_hit, !is_request || $onehot0(tag_hit), clk_i, rst_ni)
  `AQF_ASSERT(pipe_one_slot_hit, $onehot0(slot_match) && !(s2_forward_q && (|slot_match)), clk_i,
              rst_ni)
  `AQF_ASSERT(pipe_hit_idle, !request_hit || !s2_busy_bits[hit_way], clk_i, rst_ni)
  `AQF_ASSERT(pipe_replay_line_valid,
              !data_access || request_hit || (s2_valid_bits[s2_q.way] && s2_busy_bits[s2_q.way]),
              clk_i, rst_ni)
  `AQF_ASSERT(pipe_fill_busy, !filled_o || (s2_busy_bits[s2_q.way] && !s2_valid_bits[s2_q.way]),
              clk_i, rst_ni)
  `AQF_ASSERT(pipe_no_issue_in_sweep, !issue_i || (init_done_o && !sweep_o), clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(pipe_rsp_valid_known, rsp_valid_o, clk_i, rst_ni)

endmodule
