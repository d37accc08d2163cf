// Hazard table of the intake. Each tag has one entry with its type, LPN range
// and a wait count of the older conflicting commands that have not yet
// broadcast their retire. A new command is compared against every entry in
// the first stage and inserted in the second. A command that found no
// conflict is eligible at once, the others get their count from the
// population count of the compare vector a few cycles later. A retiring
// entry broadcasts once, one broadcast a cycle, and every live entry that
// conflicts with it counts down.

`include "aqf_assert.svh"

module aqf_hazard
  import aqf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // New command, first compare stage
    input logic     cmd_valid_i,
    input logic     cmd_abort_i,
    input host_op_e cmd_op_i,
    input tag_t     cmd_tag_i,
    input lpn_t     cmd_first_i,
    input lpn_t     cmd_last_i,

    // Every handle of a write is in
    input logic handles_valid_i,
    input tag_t handles_tag_i,

    // Dispatch and retire
    input  logic     [Tags-1:0] dispatch_i,
    input  logic     [Tags-1:0] retire_i,
    output logic     [Tags-1:0] eligible_o,
    output logic     [Tags-1:0] valid_o,
    output host_op_e            op_o      [Tags],

    // Retire broadcast, which also releases the host completion
    output logic bcast_valid_o,
    output tag_t bcast_tag_o
);

  localparam int unsigned WaitWidth = $clog2(Tags);

  typedef logic [WaitWidth-1:0] wait_t;

  // Table
  logic     [Tags-1:0] valid_q;
  logic     [Tags-1:0] dispatched_q;
  logic     [Tags-1:0] handles_q;
  logic     [Tags-1:0] counted_q;
  logic     [Tags-1:0] waiting_q;
  wait_t               count_q         [Tags];
  host_op_e            op_q            [Tags];
  lpn_t                first_q         [Tags];
  lpn_t                last_q          [Tags];

  // Insertion stage
  logic                insert_valid_q;
  logic                insert_abort_q;
  host_op_e            insert_op_q;
  tag_t                insert_tag_q;
  lpn_t                insert_first_q;
  lpn_t                insert_last_q;
  logic     [Tags-1:0] insert_vector_q;
  logic                insert;
  logic                insert_clear;

  logic     [Tags-1:0] conflict;

  // Wait counts
  logic                load_valid;
  tag_t                load_tag;
  wait_t               load_count;
  logic     [Tags-1:0] decrement;

  // Handles complete, one cycle late
  logic                handles_valid_q;
  tag_t                handles_tag_q;

  // Retire queue and broadcast
  logic                retire_pick;
  logic     [Tags-1:0] retire_grant;
  tag_t                retire_index;
  logic                queued_valid_q;
  tag_t                queued_tag_q;
  logic                bcast_valid_q;
  tag_t                bcast_tag_q;
  host_op_e            bcast_op_q;
  lpn_t                bcast_first_q;
  lpn_t                bcast_last_q;
  logic     [Tags-1:0] bcast_hit;

  function automatic logic conflicts(host_op_e op_a, lpn_t first_a, lpn_t last_a, host_op_e op_b,
                                     lpn_t first_b, lpn_t last_b);
    return (first_a <= last_b) && (first_b <= last_a) && ((op_a != HostRead) || (op_b != HostRead));
  endfunction

  always_comb begin
    bcast_hit = '0;
    if (bcast_valid_q) begin
      bcast_hit[bcast_tag_q] = 1'b1;
    end
  end

  // Range compare against the table
  // An entry broadcasting in this cycle is left out, because its broadcast
  // passes the command here. The command in the insertion stage is not in
  // the table yet, so it is compared directly.
  always_comb begin
    for (int unsigned i = 0; i < Tags; i++) begin
      conflict[i] = valid_q[i] && !bcast_hit[i] &&
          conflicts(op_q[i], first_q[i], last_q[i], cmd_op_i, cmd_first_i, cmd_last_i);
    end
    if (insert) begin
      conflict[insert_tag_q] =
          conflicts(insert_op_q, insert_first_q, insert_last_q, cmd_op_i, cmd_first_i, cmd_last_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      insert_valid_q <= 1'b0;
      insert_abort_q <= 1'b0;
      insert_op_q    <= HostRead;
      insert_tag_q   <= '0;
    end else begin
      insert_valid_q <= cmd_valid_i;
      if (cmd_valid_i) begin
        insert_abort_q <= cmd_abort_i;
        insert_op_q    <= cmd_op_i;
        insert_tag_q   <= cmd_tag_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_valid_i) begin
      insert_first_q  <= cmd_first_i;
      insert_last_q   <= cmd_last_i;
      insert_vector_q <= conflict;
    end
  end

  // Insertion
  // Only the OR of the vector is on the way to eligibility. A command with
  // any conflict waits for its population count.
  assign insert       = insert_valid_q && !insert_abort_q;
  assign insert_clear = (insert_vector_q == '0);

  aqf_hazard_count u_count (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cmd_valid_i  (insert && !insert_clear),
      .cmd_tag_i    (insert_tag_q),
      .cmd_vector_i (insert_vector_q),
      .bcast_valid_i(bcast_valid_q),
      .bcast_tag_i  (bcast_tag_q),
      .load_valid_o (load_valid),
      .load_tag_o   (load_tag),
      .load_count_o (load_count)
  );

  // Broadcast count-down
  // No age compare is needed. An entry broadcasts only after its own count
  // reached zero, so every counted entry that conflicts with it is younger
  // and counted it.
  always_comb begin
    for (int unsigned i = 0; i < Tags; i++) begin
      decrement[i] = bcast_valid_q && valid_q[i] && counted_q[i] && !bcast_hit[i] &&
          conflicts(op_q[i], first_q[i], last_q[i], bcast_op_q, bcast_first_q, bcast_last_q);
    end
  end

  // The event is registered before its decode into the 256 flags, to keep
  // that decode off the handle pairing logic of the intake. A write entry
  // cannot retire before its handles are in, so the late flag is safe.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      handles_valid_q <= 1'b0;
      handles_tag_q   <= '0;
    end else begin
      handles_valid_q <= handles_valid_i;
      if (handles_valid_i) begin
        handles_tag_q <= handles_tag_i;
      end
    end
  end

  // Entry state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= '0;
      dispatched_q <= '0;
      handles_q    <= '0;
      counted_q    <= '0;
      for (int unsigned i = 0; i < Tags; i++) begin
        count_q[i] <= '0;
        op_q[i]    <= HostRead;
      end
    end else begin
      valid_q      <= valid_q & ~bcast_hit;
      dispatched_q <= dispatched_q | dispatch_i;
      if (handles_valid_q) begin
        handles_q[handles_tag_q] <= 1'b1;
      end

      for (int unsigned i = 0; i < Tags; i++) begin
        if (decrement[i]) begin
          count_q[i] <= count_q[i] - 1'b1;
        end
      end
      if (load_valid) begin
        counted_q[load_tag] <= 1'b1;
        count_q[load_tag]   <= load_count;
      end

      if (insert) begin
        valid_q[insert_tag_q]      <= 1'b1;
        dispatched_q[insert_tag_q] <= 1'b0;
        handles_q[insert_tag_q]    <= (insert_op_q != HostWrite);
        counted_q[insert_tag_q]    <= insert_clear;
        count_q[insert_tag_q]      <= '0;
        op_q[insert_tag_q]         <= insert_op_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (insert) begin
      first_q[insert_tag_q] <= insert_first_q;
      last_q[insert_tag_q]  <= insert_last_q;
    end
  end

  // Eligible entries
  always_comb begin
    for (int unsigned i = 0; i < Tags; i++) begin
      eligible_o[i] = valid_q[i] && !dispatched_q[i] && handles_q[i] && counted_q[i] &&
          (count_q[i] == '0);
    end
  end

  assign valid_o = valid_q;
  assign op_o    = op_q;

  // Retire queue
  // Up to four entries retire in a cycle and one broadcasts. Every tag has
  // its own waiting flag, so the queue cannot overflow, and the order of
  // broadcasts is free.
  assign retire_pick = (waiting_q != '0);

  aqf_intake_pick #(
      .Width(Tags)
  ) u_retire_pick (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(waiting_q),
      .advance_i(1'b1),
      /* verilator lint_off PINCONNECTEMPTY */
      .valid_o  (),
      /* verilator lint_on PINCONNECTEMPTY */
      .grant_o  (retire_grant),
      .index_o  (retire_index)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q      <= '0;
      queued_valid_q <= 1'b0;
      queued_tag_q   <= '0;
      bcast_valid_q  <= 1'b0;
      bcast_tag_q    <= '0;
      bcast_op_q     <= HostRead;
    end else begin
      waiting_q      <= (waiting_q & ~retire_grant) | retire_i;
      queued_valid_q <= retire_pick;
      if (retire_pick) begin
        queued_tag_q <= retire_index;
      end
      bcast_valid_q <= queued_valid_q;
      if (queued_valid_q) begin
        bcast_tag_q <= queued_tag_q;
        bcast_op_q  <= op_q[queued_tag_q];
      end
    end
  end

  // Range of the broadcast, read from the entry that stays in the table
  always_ff @(posedge clk_i) begin
    if (queued_valid_q) begin
      bcast_first_q <= first_q[queued_tag_q];
      bcast_last_q  <= last_q[queued_tag_q];
    end
  end

  assign bcast_valid_o = bcast_valid_q;
  assign bcast_tag_o   = bcast_tag_q;

  // Table invariants
  `AQF_ASSERT(hazard_insert_free, !insert || !valid_q[insert_tag_q], clk_i, rst_ni)
  `AQF_ASSERT(hazard_dispatch_eligible, (dispatch_i & ~eligible_o) == '0, clk_i, rst_ni)
  `AQF_ASSERT(hazard_retire_dispatched, (retire_i & ~(valid_q & dispatched_q)) == '0, clk_i, rst_ni)
  `AQF_ASSERT(hazard_retire_once, (retire_i & waiting_q) == '0, clk_i, rst_ni)
  `AQF_ASSERT(
      hazard_handles_write,
      !handles_valid_q || (valid_q[handles_tag_q] && (op_q[handles_tag_q] == HostWrite) && !handles_q[handles_tag_q]),
      clk_i, rst_ni)
  `AQF_ASSERT(hazard_insert_retire, !insert || !retire_i[insert_tag_q], clk_i, rst_ni)
  `AQF_ASSERT(hazard_load_pending, !load_valid || (valid_q[load_tag] && !counted_q[load_tag]),
              clk_i, rst_ni)
  `AQF_ASSERT(hazard_load_insert, !load_valid || !insert || (load_tag != insert_tag_q), clk_i,
              rst_ni)
  `AQF_ASSERT(hazard_bcast_valid,
              !bcast_valid_q || (valid_q[bcast_tag_q] && dispatched_q[bcast_tag_q]), clk_i, rst_ni)
  `AQF_ASSERT(hazard_bcast_zero,
              !bcast_valid_q || (counted_q[bcast_tag_q] && (count_q[bcast_tag_q] == '0)), clk_i,
              rst_ni)
  `AQF_ASSERT(hazard_pick_waiting, !retire_pick || ((retire_grant & waiting_q) != '0), clk_i,
              rst_ni)

  for (genvar i = 0; i < Tags; i++) begin : g_entry_checks
    `AQF_ASSERT(hazard_count_underflow, !decrement[i] || (count_q[i] != '0), clk_i, rst_ni)
    `AQF_ASSERT(hazard_waiting_valid, !waiting_q[i] || (valid_q[i] && dispatched_q[i]), clk_i,
                rst_ni)
    `AQF_ASSERT(hazard_dispatched_zero,
                !(valid_q[i] && dispatched_q[i]) || (counted_q[i] && (count_q[i] == '0)), clk_i,
                rst_ni)
  end

endmodule
