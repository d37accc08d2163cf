// Hazard table of the intake. Each tag has one entry with its type, LPN range
// and a dependency row naming the older conflicting commands still in the
// table. A new command is compared against every entry in the first stage and
// its row is written in the second, so an entry is eligible as soon as its
// row is empty. A retiring entry clears its column in every row.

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
    output host_op_e            op_o      [Tags]
);

  // Table
  logic     [Tags-1:0] valid_q;
  logic     [Tags-1:0] dispatched_q;
  logic     [Tags-1:0] handles_q;
  logic     [Tags-1:0] depend_q          [Tags];
  host_op_e            op_q              [Tags];
  lpn_t                first_q           [Tags];
  lpn_t                last_q            [Tags];

  // Second compare stage
  logic                insert_valid_q;
  logic                insert_abort_q;
  host_op_e            insert_op_q;
  tag_t                insert_tag_q;
  lpn_t                insert_first_q;
  lpn_t                insert_last_q;
  logic     [Tags-1:0] insert_conflict_q;

  logic     [Tags-1:0] conflict;
  logic                insert;
  logic     [Tags-1:0] insert_row;

  // Handles complete, one cycle late
  logic                handles_valid_q;
  tag_t                handles_tag_q;

  function automatic logic overlap(lpn_t first_a, lpn_t last_a, lpn_t first_b, lpn_t last_b);
    return (first_a <= last_b) && (first_b <= last_a);
  endfunction

  // Range compare against the table
  // The command in the second stage is not in the table yet, so it is
  // compared here directly.
  always_comb begin
    for (int unsigned i = 0; i < Tags; i++) begin
      conflict[i] = valid_q[i] && overlap(first_q[i], last_q[i], cmd_first_i, cmd_last_i) &&
          ((op_q[i] != HostRead) || (cmd_op_i != HostRead));
    end
    if (insert) begin
      conflict[insert_tag_q] = overlap(insert_first_q, insert_last_q, cmd_first_i, cmd_last_i) &&
          ((insert_op_q != HostRead) || (cmd_op_i != HostRead));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      insert_valid_q    <= 1'b0;
      insert_abort_q    <= 1'b0;
      insert_op_q       <= HostRead;
      insert_tag_q      <= '0;
      insert_first_q    <= '0;
      insert_last_q     <= '0;
      insert_conflict_q <= '0;
    end else begin
      insert_valid_q <= cmd_valid_i;
      if (cmd_valid_i) begin
        insert_abort_q    <= cmd_abort_i;
        insert_op_q       <= cmd_op_i;
        insert_tag_q      <= cmd_tag_i;
        insert_first_q    <= cmd_first_i;
        insert_last_q     <= cmd_last_i;
        insert_conflict_q <= conflict;
      end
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

  // Insertion
  // An entry that retired while the command was in the compare pipeline is
  // dropped from the row here, because its column clear has already passed.
  assign insert     = insert_valid_q && !insert_abort_q;
  assign insert_row = insert_conflict_q & valid_q & ~retire_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= '0;
      dispatched_q <= '0;
      handles_q    <= '0;
      for (int unsigned i = 0; i < Tags; i++) begin
        depend_q[i] <= '0;
        op_q[i]     <= HostRead;
      end
    end else begin
      for (int unsigned i = 0; i < Tags; i++) begin
        depend_q[i] <= depend_q[i] & ~retire_i;
      end
      valid_q      <= valid_q & ~retire_i;
      dispatched_q <= dispatched_q | dispatch_i;
      if (handles_valid_q) begin
        handles_q[handles_tag_q] <= 1'b1;
      end
      if (insert) begin
        valid_q[insert_tag_q]      <= 1'b1;
        dispatched_q[insert_tag_q] <= 1'b0;
        handles_q[insert_tag_q]    <= (insert_op_q != HostWrite);
        depend_q[insert_tag_q]     <= insert_row;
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
      eligible_o[i] = valid_q[i] && !dispatched_q[i] && handles_q[i] && (depend_q[i] == '0);
    end
  end

  assign valid_o = valid_q;
  assign op_o    = op_q;

  // Table invariants
  `AQF_ASSERT(hazard_insert_free, !insert || !valid_q[insert_tag_q], clk_i, rst_ni)
  `AQF_ASSERT(hazard_dispatch_eligible, (dispatch_i & ~eligible_o) == '0, clk_i, rst_ni)
  `AQF_ASSERT(hazard_retire_dispatched, (retire_i & ~(valid_q & dispatched_q)) == '0, clk_i, rst_ni)
  `AQF_ASSERT(
      hazard_handles_write,
      !handles_valid_q || (valid_q[handles_tag_q] && (op_q[handles_tag_q] == HostWrite) && !handles_q[handles_tag_q]),
      clk_i, rst_ni)
  `AQF_ASSERT(hazard_insert_retire, !insert || !retire_i[insert_tag_q], clk_i, rst_ni)

  for (genvar i = 0; i < Tags; i++) begin : g_row_checks
    `AQF_ASSERT(hazard_row_valid, !valid_q[i] || ((depend_q[i] & ~valid_q) == '0), clk_i, rst_ni)
    `AQF_ASSERT(hazard_row_self, !depend_q[i][i], clk_i, rst_ni)
  end

endmodule
