// Class queues of one channel's dies, kept as linked lists through the
// descriptor pool. Head, tail and a non-empty flag of the channel's lists are
// flops here, while the next pointers sit in a RAM shared by all channels. We
// register the link write of an append before it leaves for that RAM, and the
// next pointer of a pop comes back two cycles after the pop, when the head
// moves.

`include "aqf_assert.svh"

module aqf_diesched_lists
  import aqf_pkg::*;
  import aqf_diesched_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  cycle_t          now_i,
    input  cycle_t          erase_age_limit_i,
    input  logic            append_valid_i,
    input  die_in_channel_t append_die_i,
    input  op_class_e       append_cls_i,
    input  cmd_id_t         append_id_i,
    input  logic            pop_valid_i,
    input  die_in_channel_t pop_die_i,
    input  op_class_e       pop_cls_i,
    input  cmd_id_t         pop_id_i,
    input  logic            link_valid_i,
    input  link_t           link_i,
    output logic            link_wr_valid_o,
    output cmd_id_t         link_wr_addr_o,
    output link_t           link_wr_data_o,
    output class_mask_t     nonempty_o       [DiesPerChannel],
    output cmd_id_t         head_o           [DiesPerChannel][Classes],
    output logic            erase_aged_o     [DiesPerChannel]
);

  cmd_id_t         head_q           [DiesPerChannel] [Classes];
  cmd_id_t         tail_q           [DiesPerChannel] [Classes];
  class_mask_t     nonempty_q       [DiesPerChannel];
  cycle_t          erase_time_q     [DiesPerChannel];
  logic            erase_aged_q     [DiesPerChannel];

  logic            pop_single;
  logic            pop_meets_append;
  logic            append_links;
  logic            link_wr_valid_q;
  cmd_id_t         link_wr_addr_q;
  link_t           link_wr_data_q;
  logic            refresh_q;
  die_in_channel_t refresh_die_q;
  op_class_e       refresh_cls_q;
  logic            forward_q;
  link_t           forward_link_q;
  link_t           next_link;

  // Popped list state
  assign pop_single = head_q[pop_die_i][pop_cls_i] == tail_q[pop_die_i][pop_cls_i];
  assign pop_meets_append = pop_valid_i && append_valid_i && (append_die_i == pop_die_i) &&
      (append_cls_i == pop_cls_i);

  // Link behind the tail of a non-empty list
  assign append_links = append_valid_i && nonempty_q[append_die_i][append_cls_i];

  // The RAM returns the old link when the write behind the popped entry is
  // still in our register, so we take that link from the register instead.
  assign next_link = forward_q ? forward_link_q : link_i;

  // List state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_wr_valid_q <= 1'b0;
      link_wr_addr_q  <= '0;
      link_wr_data_q  <= '0;
      refresh_q       <= 1'b0;
      refresh_die_q   <= '0;
      refresh_cls_q   <= ClassHostRead;
      forward_q       <= 1'b0;
      forward_link_q  <= '0;
      for (int unsigned k = 0; k < DiesPerChannel; k++) begin
        nonempty_q[k]   <= '0;
        erase_time_q[k] <= '0;
        erase_aged_q[k] <= 1'b0;
        for (int unsigned c = 0; c < Classes; c++) begin
          head_q[k][c] <= '0;
          tail_q[k][c] <= '0;
        end
      end
    end else begin
      // Link write
      link_wr_valid_q <= append_links;
      if (append_links) begin
        link_wr_addr_q <= tail_q[append_die_i][append_cls_i];
        link_wr_data_q <= '{id: append_id_i, stamp: now_i};
      end

      // Pop of a longer list waits for its next pointer
      if (pop_valid_i && !pop_single) begin
        refresh_q      <= 1'b1;
        refresh_die_q  <= pop_die_i;
        refresh_cls_q  <= pop_cls_i;
        forward_q      <= link_wr_valid_q && (link_wr_addr_q == pop_id_i);
        forward_link_q <= link_wr_data_q;
      end

      // Head moves to the next entry two cycles after a pop
      if (refresh_q && link_valid_i) begin
        refresh_q <= 1'b0;
        head_q[refresh_die_q][refresh_cls_q] <= next_link.id;
        if (refresh_cls_q == ClassErase) begin
          erase_time_q[refresh_die_q] <= next_link.stamp;
        end
      end

      // Pop of the last entry empties the list unless an append meets it
      if (pop_valid_i && pop_single && !pop_meets_append) begin
        nonempty_q[pop_die_i][pop_cls_i] <= 1'b0;
      end

      // Append
      if (append_valid_i) begin
        tail_q[append_die_i][append_cls_i] <= append_id_i;
        if (!nonempty_q[append_die_i][append_cls_i] || (pop_meets_append && pop_single)) begin
          head_q[append_die_i][append_cls_i]     <= append_id_i;
          nonempty_q[append_die_i][append_cls_i] <= 1'b1;
          if (append_cls_i == ClassErase) begin
            erase_time_q[append_die_i] <= now_i;
          end
        end
      end

      // Erase age
      for (int unsigned k = 0; k < DiesPerChannel; k++) begin
        erase_aged_q[k] <= nonempty_q[k][ClassErase] &&
            ((now_i - erase_time_q[k]) > erase_age_limit_i);
      end
    end
  end

  assign link_wr_valid_o = link_wr_valid_q;
  assign link_wr_addr_o  = link_wr_addr_q;
  assign link_wr_data_o  = link_wr_data_q;
  assign nonempty_o      = nonempty_q;
  assign head_o          = head_q;
  assign erase_aged_o    = erase_aged_q;

  `AQF_ASSERT(lists_pop_nonempty, !pop_valid_i || nonempty_q[pop_die_i][pop_cls_i], clk_i, rst_ni)
  `AQF_ASSERT(lists_pop_head, !pop_valid_i || (head_q[pop_die_i][pop_cls_i] == pop_id_i), clk_i,
              rst_ni)
  `AQF_ASSERT(lists_pop_not_refreshing, !(pop_valid_i && refresh_q), clk_i, rst_ni)
  `AQF_ASSERT(lists_pop_link_in_time, pop_valid_i |-> ##2 link_valid_i, clk_i, rst_ni)
  `AQF_ASSERT(lists_link_after_pop, link_valid_i |-> $past(pop_valid_i, 2), clk_i, rst_ni)
  `AQF_ASSERT(
      lists_append_class_known,
      !append_valid_i || (append_cls_i inside {ClassHostRead, ClassGcRead, ClassHostProg, ClassGcProg, ClassErase}),
      clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(lists_link_wr_valid_known, link_wr_valid_o, clk_i, rst_ni)

endmodule
