// Wait count of a new hazard table entry. The compare vector captured at
// insertion is counted in two pipelined stages (16-bit groups, then the sum
// of the groups), and the count is handed to the table in the third. While
// the vector is in flight, a retire broadcast whose tag is set in it is
// taken off the count and its bit cleared, because the table entry that the
// count is written into has not seen that broadcast.

`include "aqf_assert.svh"

module aqf_hazard_count
  import aqf_pkg::*;
#(
    localparam int unsigned WaitWidth = $clog2(Tags)
) (
    input logic clk_i,
    input logic rst_ni,

    // Command at insertion with its compare vector
    input logic            cmd_valid_i,
    input tag_t            cmd_tag_i,
    input logic [Tags-1:0] cmd_vector_i,

    // Retire broadcast
    input logic bcast_valid_i,
    input tag_t bcast_tag_i,

    // Count for the table
    output logic                 load_valid_o,
    output tag_t                 load_tag_o,
    output logic [WaitWidth-1:0] load_count_o
);

  localparam int unsigned GroupBits = 16;
  localparam int unsigned Groups = Tags / GroupBits;
  localparam int unsigned GroupWidth = $clog2(GroupBits + 1);
  localparam int unsigned TotalWidth = $clog2(Tags + 1);
  localparam int unsigned PassedWidth = 2;

  typedef logic [GroupWidth-1:0] group_t;
  typedef logic [TotalWidth-1:0] total_t;

  logic   [       Tags-1:0] bcast_hit;

  // Group stage
  logic                     group_valid_q;
  tag_t                     group_tag_q;
  logic   [       Tags-1:0] group_vector_q;
  group_t                   group_ones_q   [Groups];
  logic   [       Tags-1:0] in_vector;
  logic                     group_passed;

  // Sum stage
  logic                     sum_valid_q;
  tag_t                     sum_tag_q;
  logic   [       Tags-1:0] sum_vector_q;
  total_t                   sum_total_q;
  logic   [PassedWidth-1:0] sum_passed_q;
  logic                     sum_passed;
  total_t                   count;

  // Ones in one group, as a balanced tree of adds
  function automatic group_t ones(logic [GroupBits-1:0] bits);
    group_t node[2*GroupBits];
    for (int unsigned i = 0; i < GroupBits; i++) begin
      node[GroupBits+i] = group_t'(bits[i]);
    end
    for (int unsigned i = GroupBits - 1; i >= 1; i--) begin
      node[i] = node[2*i] + node[2*i+1];
    end
    return node[1];
  endfunction

  // Sum of the groups, as a balanced tree of adds
  function automatic total_t sum(group_t group[Groups]);
    total_t node[2*Groups];
    for (int unsigned i = 0; i < Groups; i++) begin
      node[Groups+i] = total_t'(group[i]);
    end
    for (int unsigned i = Groups - 1; i >= 1; i--) begin
      node[i] = node[2*i] + node[2*i+1];
    end
    return node[1];
  endfunction

  always_comb begin
    bcast_hit = '0;
    if (bcast_valid_i) begin
      bcast_hit[bcast_tag_i] = 1'b1;
    end
  end

  // Group stage
  // A broadcast in the insertion cycle is dropped from the vector here.
  assign in_vector = cmd_vector_i & ~bcast_hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_valid_q <= 1'b0;
      group_tag_q   <= '0;
    end else begin
      group_valid_q <= cmd_valid_i;
      if (cmd_valid_i) begin
        group_tag_q <= cmd_tag_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_valid_i) begin
      group_vector_q <= in_vector;
      for (int unsigned g = 0; g < Groups; g++) begin
        group_ones_q[g] <= ones(in_vector[g*GroupBits+:GroupBits]);
      end
    end
  end

  assign group_passed = bcast_valid_i && group_vector_q[bcast_tag_i];

  // Sum stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q  <= 1'b0;
      sum_tag_q    <= '0;
      sum_passed_q <= '0;
    end else begin
      sum_valid_q <= group_valid_q;
      if (group_valid_q) begin
        sum_tag_q    <= group_tag_q;
        sum_passed_q <= PassedWidth'(group_passed);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (group_valid_q) begin
      sum_vector_q <= group_vector_q & ~bcast_hit;
      sum_total_q  <= sum(group_ones_q);
    end
  end

  // Load stage
  assign sum_passed   = bcast_valid_i && sum_vector_q[bcast_tag_i];
  assign count        = sum_total_q - total_t'(sum_passed_q) - total_t'(sum_passed);

  assign load_valid_o = sum_valid_q;
  assign load_tag_o   = sum_tag_q;
  assign load_count_o = WaitWidth'(count);

  // Counts stay in range
  `AQF_ASSERT(count_own_tag, !cmd_valid_i || !cmd_vector_i[cmd_tag_i], clk_i, rst_ni)
  `AQF_ASSERT(count_passed_known,
              !sum_valid_q || (sum_total_q >= total_t'(sum_passed_q) + total_t'(sum_passed)),
              clk_i, rst_ni)
  `AQF_ASSERT(count_range, !sum_valid_q || (count < total_t'(Tags)), clk_i, rst_ni)
  `AQF_ASSERT(count_vector_ones, !sum_valid_q || ($countones(sum_vector_q)
              + int'(sum_passed_q) == int'(sum_total_q)), clk_i, rst_ni)
  `AQF_ASSERT_INIT(count_groups, (Tags % GroupBits == 0) && ((Groups & (Groups - 1)) == 0))

endmodule
