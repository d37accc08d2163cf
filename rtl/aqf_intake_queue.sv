// Dispatch queue of one command type. Every group of 64 tags has its own
// round-robin pick over the eligible entries of the type and its own queue
// of two commands, loaded with the fields read from that group's bank. The
// head of one group queue at a time is offered, and the group that offers it
// is chosen a cycle ahead, so the head mux has a registered select.

`include "aqf_assert.svh"

module aqf_intake_queue
  import aqf_pkg::*;
#(
    parameter int unsigned GroupTags = 64,
    localparam int unsigned Groups = Tags / GroupTags,
    localparam int unsigned IndexWidth = $clog2(GroupTags),
    localparam int unsigned GroupWidth = (Groups > 1) ? $clog2(Groups) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Eligible entries of the type and their dispatch
    input  logic [Tags-1:0] request_i,
    output logic [Tags-1:0] dispatch_o,

    // Field reads in the group banks
    output logic      [IndexWidth-1:0] read_index_o [Groups],
    input  host_lpn_t                  read_lpn_i   [Groups],
    input  length_t                    read_length_i[Groups],

    // Head
    output logic    head_valid_o,
    input  logic    head_pop_i,
    output tag_t    head_tag_o,
    output lpn_t    head_first_o,
    output length_t head_length_o
);

  localparam int unsigned Depth = 2;
  localparam int unsigned QueueCountWidth = $clog2(Depth + 1);

  typedef logic [GroupWidth-1:0] group_t;

  typedef struct packed {
    tag_t    tag;
    lpn_t    first;
    length_t length;
  } queued_t;

  logic    [         Groups-1:0]                pick_valid;
  logic    [         Groups-1:0][GroupTags-1:0] pick_grant;
  logic    [         Groups-1:0]                in_ready;
  logic    [         Groups-1:0]                push;
  queued_t                                      queue_in      [Groups];
  logic    [         Groups-1:0]                out_valid;
  logic    [         Groups-1:0]                pop;
  queued_t                                      queue_out     [Groups];
  logic    [QueueCountWidth-1:0]                count         [Groups];
  logic    [         Groups-1:0]                filled;
  logic    [         Groups-1:0]                after_current;
  logic    [         Groups-1:0]                pool;
  logic    [         Groups-1:0]                first_group;
  group_t                                       current_q;
  group_t                                       next_group;
  queued_t                                      head;

  // Group picks and queues
  for (genvar g = 0; g < Groups; g++) begin : g_group
    aqf_intake_pick #(
        .Width(GroupTags)
    ) u_pick (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .request_i(request_i[g*GroupTags+:GroupTags]),
        .advance_i(in_ready[g]),
        .valid_o  (pick_valid[g]),
        .grant_o  (pick_grant[g]),
        .index_o  (read_index_o[g])
    );

    assign push[g] = pick_valid[g] && in_ready[g];
    assign dispatch_o[g*GroupTags+:GroupTags] = in_ready[g] ? pick_grant[g] : '0;
    assign queue_in[g] = '{
            tag: tag_t'({group_t'(g), read_index_o[g]}),
            first: lpn_t'(read_lpn_i[g]),
            length: read_length_i[g]
        };
    assign pop[g] = head_pop_i && (current_q == group_t'(g));

    aqf_fifo #(
        .T    (queued_t),
        .Depth(Depth)
    ) u_queue (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (push[g]),
        .in_ready_o (in_ready[g]),
        .in_data_i  (queue_in[g]),
        .out_valid_o(out_valid[g]),
        .out_ready_i(pop[g]),
        .out_data_o (queue_out[g]),
        .count_o    (count[g])
    );

    // Queues that hold a command in the next cycle
    assign filled[g] = (count[g] + QueueCountWidth'(push[g]) - QueueCountWidth'(pop[g])) != '0;
  end

  // Group offered next
  // The current group keeps the head until its command is popped, and the
  // turn then passes to the next filled group in round-robin order.
  always_comb begin
    for (int unsigned g = 0; g < Groups; g++) begin
      after_current[g] = (group_t'(g) > current_q);
    end
  end

  assign pool        = ((filled & after_current) != '0) ? (filled & after_current) : filled;
  assign first_group = pool & (~pool + Groups'(1));

  always_comb begin
    next_group = current_q;
    if (!(out_valid[current_q] && !head_pop_i) && (filled != '0)) begin
      next_group = '0;
      for (int unsigned g = 0; g < Groups; g++) begin
        if (first_group[g]) begin
          next_group = next_group | group_t'(g);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_q <= '0;
    end else begin
      current_q <= next_group;
    end
  end

  // Head
  assign head          = queue_out[current_q];
  assign head_valid_o  = out_valid[current_q];
  assign head_tag_o    = head.tag;
  assign head_first_o  = head.first;
  assign head_length_o = head.length;

  `AQF_ASSERT(queue_pop_valid, !head_pop_i || head_valid_o, clk_i, rst_ni)
  `AQF_ASSERT(queue_head_offered, (out_valid == '0) || head_valid_o, clk_i, rst_ni)
  `AQF_ASSERT_INIT(queue_groups, (Groups * GroupTags == Tags) && ((1 << GroupWidth) == Groups))

endmodule
