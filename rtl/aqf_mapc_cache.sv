// Segment cache of the map engine /C. An operation passes a match stage,
// which compares its segment with the no-way queue, and then the tag stage,
// which decides it against the line state flops: it proceeds to the segment
// RAM, parks behind a load in the way queue, or parks in the no-way queue
// when its set has no line to give. Victims are picked a cycle ahead for
// every set. A dirty line is pinned from its write-back probe until its copy
// is taken, and a write that lands on a pinned line sets its generation bit.

`include "aqf_assert.svh"

module aqf_mapc_cache
  import aqf_pkg::*;
  import aqf_mapc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Match stage input, one operation a cycle
    input logic      op_valid_i,
    input cache_op_t op_i,

    // Park queue heads offered for replay. The way queue head leaves the
    // queue when it is picked.
    output logic      way_head_valid_o,
    input  logic      way_head_take_i,
    output cache_op_t way_head_o,
    output logic      noway_head_valid_o,
    output cache_op_t noway_head_o,

    // Operations that proceed to the buffer read
    output logic     exec_valid_o,
    output exec_op_t exec_o,
    output logic     load_dirty_done_o,

    // Segment loads
    output logic  miss_valid_o,
    input  logic  miss_ready_i,
    output miss_t miss_o,
    input  logic  fill_valid_i,
    input  line_t fill_line_i,

    // Results applied
    input logic      done_valid_i,
    input line_t     done_line_i,
    input seg_word_t done_word_i,
    input logic      done_write_i,

    // Words written since a line last matched its NAND copy
    input  line_t                    word_dirty_line_i,
    output logic  [SegmentWords-1:0] word_dirty_o,

    // Write-back batcher
    output logic                        probe_valid_o,
    output probe_rsp_t                  probe_o,
    input  logic                        unpin_valid_i,
    input  line_t                       unpin_line_i,
    input  logic       [WbContexts-1:0] wb_busy_i,
    input  tpage_t                      wb_page_i        [WbContexts],
    input  logic       [           3:0] wb_copied_i      [WbContexts],
    input  logic                        wb_enable_i,
    input  logic                        quiesce_i,
    output logic                        candidate_valid_o,
    output tpage_t                      candidate_page_o,
    output logic       [           3:0] candidate_clean_o,
    output logic                        dirty_any_o,

    // Invalidate
    input  logic inval_walk_i,
    output logic inval_done_o,
    output logic idle_o
);

  typedef enum logic [1:0] {
    LineFree    = 2'd0,
    LineLoading = 2'd1,
    LineReady   = 2'd2
  } line_state_e;

  // Line state
  line_state_e                      state_q     [Lines];
  seg_tag_t                         tag_q       [Lines];
  logic        [         Lines-1:0] dirty_q;
  logic        [         Lines-1:0] pinned_q;
  logic        [         Lines-1:0] changed_q;
  logic        [ParkCountWidth-1:0] parked_q    [Lines];
  logic        [ InflightWidth-1:0] active_q    [Lines];
  logic        [      WayWidth-1:0] victim_ptr_q[ Sets];

  logic        [  SegmentWords-1:0] word_dirty_q[Lines];
  logic        [         Lines-1:0] line_ready;

  // Invalidate walk
  line_t                            walk_line_q;
  logic                             walk_done_q;
  logic                             walk_step;

  // Match stage and tag stage registers
  logic                             m_valid_q;
  cache_op_t                        m_q;
  logic                             t_valid_q;
  cache_op_t                        t_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_valid_q <= 1'b0;
      m_q       <= '0;
      t_valid_q <= 1'b0;
      t_q       <= '0;
    end else begin
      m_valid_q <= op_valid_i;
      t_valid_q <= m_valid_q;
      if (op_valid_i) begin
        m_q <= op_i;
      end
      if (m_valid_q) begin
        t_q <= m_q;
      end
    end
  end

  // Line lookup in the operation's set
  function automatic segment_t lpn_segment(lpn_t lpn);
    return segment_t'(lpn >> EntryWidth);
  endfunction

  function automatic line_t line_of(set_t set, logic [WayWidth-1:0] way);
    return line_t'({set, way});
  endfunction

  segment_t            m_segment;
  segment_t            t_segment;
  set_t                t_set;
  seg_tag_t            t_tag;
  logic     [Ways-1:0] t_hit_ways;
  logic                t_hit;
  line_t               t_hit_line;
  logic                t_hit_ready;
  logic                t_victim_found;
  line_t               t_victim_line;
  logic                t_alloc_ok;
  logic                t_segment_waiting;

  assign m_segment = lpn_segment(m_q.lpn);
  assign t_segment = lpn_segment(t_q.lpn);
  assign t_set     = t_segment[SetWidth-1:0];
  assign t_tag     = t_segment[SegmentWidth-1:SetWidth];

  always_comb begin
    t_hit_ways = '0;
    t_hit_line = line_of(t_set, '0);
    for (int unsigned way = 0; way < Ways; way++) begin
      line_t line;
      line = line_of(t_set, WayWidth'(way));
      t_hit_ways[way] = (state_q[line] != LineFree) && (tag_q[line] == t_tag);
      if (t_hit_ways[way]) begin
        t_hit_line = line;
      end
    end
  end

  assign t_hit       = |t_hit_ways;
  assign t_hit_ready = (state_q[t_hit_line] == LineReady) && (parked_q[t_hit_line] == '0);

  // A segment copied by a write-back in flight is not loaded until the
  // directory names the new page, because the old page holds stale entries
  function automatic logic page_busy(segment_t segment);
    logic busy;
    busy = 1'b0;
    for (int unsigned index = 0; index < WbContexts; index++) begin
      if (wb_busy_i[index] && (wb_page_i[index] == tpage_t'(segment >> 2)) &&
          wb_copied_i[index][segment[1:0]]) begin
        busy = 1'b1;
      end
    end
    return busy;
  endfunction

  // Victim choices, a cycle old
  logic [Lines-1:0] line_free;
  logic [Lines-1:0] line_spare;
  logic [Sets-1:0] first_valid;
  logic [WayWidth-1:0] first_way[Sets];
  logic [Sets-1:0] second_valid;
  logic [WayWidth-1:0] second_way[Sets];

  always_comb begin
    for (int unsigned line = 0; line < Lines; line++) begin
      line_free[line] = (state_q[line] == LineFree);
      line_spare[line] = (state_q[line] == LineReady) && !dirty_q[line] && !pinned_q[line] &&
                         (parked_q[line] == '0) && (active_q[line] == '0);
    end
  end

  aqf_mapc_victim u_victim (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .free_i        (line_free),
      .spare_i       (line_spare),
      .tag_i         (tag_q),
      .victim_ptr_i  (victim_ptr_q),
      .wb_busy_i     (wb_busy_i),
      .wb_page_i     (wb_page_i),
      .wb_copied_i   (wb_copied_i),
      .first_valid_o (first_valid),
      .first_way_o   (first_way),
      .second_valid_o(second_valid),
      .second_way_o  (second_way)
  );

  // The line the tag stage took, parked on or sent to the RAM in the last
  // cycle is the only one whose state the choices have not seen. We forward
  // it by taking the set's second choice when it is the first.
  logic  touch_valid_q;
  line_t touch_line_q;
  line_t first_line;
  line_t second_line;
  logic  first_ok;
  logic  second_ok;

  assign first_line     = line_of(t_set, first_way[t_set]);
  assign second_line    = line_of(t_set, second_way[t_set]);
  assign first_ok       = first_valid[t_set] && !(touch_valid_q && (touch_line_q == first_line));
  assign second_ok      = second_valid[t_set] && !(touch_valid_q && (touch_line_q == second_line));
  assign t_victim_found = first_ok || second_ok;
  assign t_victim_line  = first_ok ? first_line : second_line;

  assign t_alloc_ok     = t_victim_found && miss_ready_i && !page_busy(t_segment);

  // Segments of the no-way queue entries, kept beside the queue. An
  // operation on a segment that waits there parks behind it, so that the
  // operations on one LPN stay in order while the rest of the set goes on.
  logic t_park_noway;
  logic t_pop_noway;

  aqf_mapc_match u_match (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .match_segment_i(m_segment),
      .tag_valid_i    (t_valid_q),
      .tag_segment_i  (t_segment),
      .push_i         (t_park_noway),
      .pop_i          (t_pop_noway),
      .waiting_o      (t_segment_waiting)
  );

  // Decision
  logic  t_proceed;
  logic  t_park_way;
  logic  t_alloc;
  logic  t_pop_way;
  logic  t_probe_pin;
  line_t t_line;

  always_comb begin
    t_proceed    = 1'b0;
    t_park_way   = 1'b0;
    t_park_noway = 1'b0;
    t_alloc      = 1'b0;
    t_pop_way    = 1'b0;
    t_pop_noway  = 1'b0;
    t_probe_pin  = 1'b0;
    t_line       = t_hit_line;
    if (t_valid_q) begin
      unique case (t_q.src)
        SrcWayQueue: begin
          t_line    = t_q.line;
          t_proceed = 1'b1;
          t_pop_way = 1'b1;
        end
        SrcNoWay: begin
          if (t_hit) begin
            t_pop_noway = 1'b1;
            t_proceed   = t_hit_ready;
            t_park_way  = !t_hit_ready;
          end else if (t_alloc_ok) begin
            t_pop_noway = 1'b1;
            t_alloc     = 1'b1;
            t_park_way  = 1'b1;
            t_line      = t_victim_line;
          end
        end
        SrcProbe: begin
          t_probe_pin = t_hit && (state_q[t_hit_line] == LineReady);
        end
        default: begin
          if (t_segment_waiting) begin
            t_park_noway = 1'b1;
          end else if (t_hit) begin
            t_proceed  = t_hit_ready;
            t_park_way = !t_hit_ready;
          end else if (t_alloc_ok) begin
            t_alloc    = 1'b1;
            t_park_way = 1'b1;
            t_line     = t_victim_line;
          end else begin
            t_park_noway = 1'b1;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      touch_valid_q <= 1'b0;
      touch_line_q  <= '0;
    end else begin
      touch_valid_q <= t_proceed || t_park_way;
      touch_line_q  <= t_line;
    end
  end

  // Park queues
  logic      way_push_ready;
  logic      noway_push_ready;
  logic      way_out_valid;
  logic      noway_out_valid;
  cache_op_t way_out;
  cache_op_t noway_out;
  cache_op_t park_op;

  always_comb begin
    park_op      = t_q;
    park_op.line = t_line;
  end

  aqf_fifo #(
      .T    (cache_op_t),
      .Depth(ParkDepth)
  ) u_way_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (t_park_way),
      .in_ready_o (way_push_ready),
      .in_data_i  (park_op),
      .out_valid_o(way_out_valid),
      .out_ready_i(way_head_take_i),
      .out_data_o (way_out),
      // The fill level is not needed
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  aqf_fifo #(
      .T    (cache_op_t),
      .Depth(ParkDepth)
  ) u_noway_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (t_park_noway),
      .in_ready_o (noway_push_ready),
      .in_data_i  (park_op),
      .out_valid_o(noway_out_valid),
      .out_ready_i(t_pop_noway),
      .out_data_o (noway_out),
      // The fill level is not needed
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Replay offers. The no-way head stays in its queue until the tag stage
  // decides it, so it is not offered while it is in either stage. Its spare
  // check uses the victim choices, which are a cycle old, and the tag stage
  // makes the final decision.
  segment_t head_segment;
  set_t     head_set;
  seg_tag_t head_tag;
  logic     head_hit;
  logic     head_spare;
  logic     head_blocked;
  logic     head_in_flight;

  always_comb begin
    head_segment = lpn_segment(noway_out.lpn);
    head_set     = head_segment[SetWidth-1:0];
    head_tag     = head_segment[SegmentWidth-1:SetWidth];
    head_hit     = 1'b0;
    for (int unsigned way = 0; way < Ways; way++) begin
      line_t line;
      line = line_of(head_set, WayWidth'(way));
      if ((state_q[line] != LineFree) && (tag_q[line] == head_tag)) begin
        head_hit = 1'b1;
      end
    end
  end

  assign head_spare = first_valid[head_set];
  assign head_blocked = noway_out_valid && !head_hit && !head_spare;
  assign head_in_flight = (m_valid_q && (m_q.src == SrcNoWay)) ||
                          (t_valid_q && (t_q.src == SrcNoWay));

  assign way_head_valid_o = way_out_valid && (state_q[way_out.line] == LineReady);
  assign way_head_o = way_out;
  assign noway_head_valid_o = noway_out_valid && !head_in_flight &&
                              (head_hit || (head_spare && miss_ready_i && !page_busy(
      head_segment
  )));
  assign noway_head_o = noway_out;

  // Outputs of the decision
  always_comb begin
    exec_o           = '0;
    exec_o.port      = t_q.port;
    exec_o.op        = t_q.op;
    exec_o.lpn       = t_q.lpn;
    exec_o.new_entry = t_q.new_entry;
    exec_o.expected  = t_q.expected;
    exec_o.ctx       = t_q.ctx;
    exec_o.line      = t_line;
  end

  assign exec_valid_o       = t_proceed && !t_q.internal;
  assign load_dirty_done_o  = t_proceed && t_q.internal;

  assign miss_valid_o       = t_alloc;
  assign miss_o.line        = t_victim_line;
  assign miss_o.segment     = t_segment;
  assign miss_o.host        = !t_q.internal && (t_q.port == PortWidth'(MapPortHostRead));

  assign probe_valid_o      = t_valid_q && (t_q.src == SrcProbe);
  assign probe_o.wb_context = t_q.wb_context;
  assign probe_o.index      = t_segment[1:0];
  assign probe_o.hit        = t_probe_pin && dirty_q[t_hit_line] && t_q.clean;
  assign probe_o.line       = t_hit_line;

  // Invalidate walk frees every line
  assign walk_step          = inval_walk_i && !walk_done_q;
  assign inval_done_o       = walk_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_line_q <= '0;
      walk_done_q <= 1'b0;
    end else if (!inval_walk_i) begin
      walk_line_q <= '0;
      walk_done_q <= 1'b0;
    end else if (walk_step) begin
      walk_line_q <= walk_line_q + 1'b1;
      walk_done_q <= (walk_line_q == line_t'(Lines - 1));
    end
  end

  // Written words, one row of bits per line. Each row decodes its own
  // clears and sets, so the rows are never indexed by line and word
  // together. A write wins over the clear of the same cycle.
  logic [SegmentWords-1:0] word_bit;

  assign word_bit = SegmentWords'(1) << done_word_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned line = 0; line < Lines; line++) begin
        word_dirty_q[line] <= '0;
      end
    end else begin
      for (int unsigned line = 0; line < Lines; line++) begin
        logic clear;
        logic set;
        clear = (walk_step && (walk_line_q == line_t'(line))) ||
            (t_alloc && (t_victim_line == line_t'(line))) ||
            (unpin_valid_i && !changed_q[unpin_line_i] && (unpin_line_i == line_t'(line)));
        set = done_valid_i && done_write_i && (done_line_i == line_t'(line));
        if (clear || set) begin
          word_dirty_q[line] <= (clear ? '0 : word_dirty_q[line]) | (set ? word_bit : '0);
        end
      end
    end
  end

  assign word_dirty_o = word_dirty_q[word_dirty_line_i];

  // Line state updates
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned line = 0; line < Lines; line++) begin
        state_q[line]  <= LineFree;
        tag_q[line]    <= '0;
        parked_q[line] <= '0;
        active_q[line] <= '0;
      end
      dirty_q   <= '0;
      pinned_q  <= '0;
      changed_q <= '0;
      for (int unsigned set = 0; set < Sets; set++) begin
        victim_ptr_q[set] <= '0;
      end
    end else begin
      // Loads and the invalidate walk
      if (fill_valid_i) begin
        state_q[fill_line_i] <= LineReady;
      end
      if (walk_step) begin
        state_q[walk_line_q]   <= LineFree;
        dirty_q[walk_line_q]   <= 1'b0;
        pinned_q[walk_line_q]  <= 1'b0;
        changed_q[walk_line_q] <= 1'b0;
      end

      // Tag stage
      if (t_alloc) begin
        state_q[t_victim_line]   <= LineLoading;
        tag_q[t_victim_line]     <= t_tag;
        dirty_q[t_victim_line]   <= 1'b0;
        changed_q[t_victim_line] <= 1'b0;
        victim_ptr_q[t_set]      <= t_victim_line[WayWidth-1:0] + 1'b1;
      end
      if (t_proceed) begin
        victim_ptr_q[t_set] <= t_line[WayWidth-1:0] + 1'b1;
      end
      if (t_park_way) begin
        parked_q[t_line] <= parked_q[t_line] + 1'b1;
      end
      if (t_pop_way) begin
        parked_q[t_line] <= parked_q[t_line] - 1'b1;
      end
      if (t_probe_pin && dirty_q[t_hit_line] && t_q.clean) begin
        pinned_q[t_hit_line]  <= 1'b1;
        changed_q[t_hit_line] <= 1'b0;
      end

      // Copy taken: what changed after the probe stays dirty
      if (unpin_valid_i) begin
        pinned_q[unpin_line_i] <= 1'b0;
        dirty_q[unpin_line_i]  <= changed_q[unpin_line_i];
      end

      // Writes mark their line dirty last, so they win over the unpin
      if (t_proceed && t_q.internal) begin
        dirty_q[t_line] <= 1'b1;
        if (pinned_q[t_line]) begin
          changed_q[t_line] <= 1'b1;
        end
      end
      if (done_valid_i && done_write_i) begin
        dirty_q[done_line_i] <= 1'b1;
        if (pinned_q[done_line_i]) begin
          changed_q[done_line_i] <= 1'b1;
        end
      end

      // Operations between the tag stage and their result
      for (int unsigned line = 0; line < Lines; line++) begin
        active_q[line] <= active_q[line] +
            InflightWidth'(exec_valid_o && (t_line == line_t'(line))) -
            InflightWidth'(done_valid_i && (done_line_i == line_t'(line)));
      end
    end
  end

  // Write-back candidate
  always_comb begin
    for (int unsigned line = 0; line < Lines; line++) begin
      line_ready[line] = (state_q[line] == LineReady);
    end
  end

  aqf_mapc_cand u_cand (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .line_ready_i     (line_ready),
      .tag_i            (tag_q),
      .dirty_i          (dirty_q),
      .pinned_i         (pinned_q),
      .victim_ptr_i     (victim_ptr_q),
      .head_blocked_i   (head_blocked),
      .head_set_i       (head_set),
      .wb_busy_i        (wb_busy_i),
      .wb_page_i        (wb_page_i),
      .wb_enable_i      (wb_enable_i),
      .quiesce_i        (quiesce_i),
      .candidate_valid_o(candidate_valid_o),
      .candidate_page_o (candidate_page_o),
      .candidate_clean_o(candidate_clean_o)
  );

  assign dirty_any_o = |dirty_q;
  assign idle_o = !m_valid_q && !t_valid_q && !way_out_valid && !noway_out_valid;

  // Invariants
  `AQF_ASSERT_NEVER_FULL_PUSH(way_queue_push, t_park_way, !way_push_ready, clk_i, rst_ni)
  `AQF_ASSERT_NEVER_FULL_PUSH(noway_queue_push, t_park_noway, !noway_push_ready, clk_i, rst_ni)
  `AQF_ASSERT(proceed_on_ready_line, !t_proceed || (state_q[t_line] == LineReady), clk_i, rst_ni)
  `AQF_ASSERT(fill_on_loading_line, !fill_valid_i || (state_q[fill_line_i] == LineLoading), clk_i,
              rst_ni)
  `AQF_ASSERT(miss_pushed_when_ready, !miss_valid_o || miss_ready_i, clk_i, rst_ni)
  `AQF_ASSERT(no_walk_under_traffic, !(inval_walk_i && (m_valid_q || t_valid_q)), clk_i, rst_ni)
  `AQF_ASSERT(way_take_when_offered, !way_head_take_i || way_head_valid_o, clk_i, rst_ni)
  `AQF_ASSERT(victim_never_pinned, !t_alloc || !pinned_q[t_victim_line], clk_i, rst_ni)
  `AQF_ASSERT(victim_free_or_spare,
              !t_alloc || line_free[t_victim_line] || line_spare[t_victim_line], clk_i, rst_ni)
  `AQF_ASSERT(way_replay_on_parked_line, !t_pop_way || (parked_q[t_line] != '0), clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(exec_valid_known, exec_valid_o, clk_i, rst_ni)
  `AQF_ASSERT_INIT(cache_sets_pow2, (Sets >= 2) && ((Sets & (Sets - 1)) == 0))
  `AQF_ASSERT_INIT(cache_ways_pow2, (Ways >= 2) && ((Ways & (Ways - 1)) == 0))

endmodule
