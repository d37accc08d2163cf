// Per-die class queues of the die scheduler, kept as linked lists through the
// descriptor pool. Head, tail and a non-empty flag of every list are flops,
// the next pointers are a RAM indexed by descriptor id. A pop reads the next
// pointer in the cycle it is granted and moves the head two cycles later,
// because the RAM registers its inputs.

`include "aqf_assert.svh"

module aqf_diesched_lists
  import aqf_pkg::*;
  import aqf_diesched_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  cycle_t      now_i,
    input  logic        append_valid_i,
    input  die_t        append_die_i,
    input  op_class_e   append_cls_i,
    input  cmd_id_t     append_id_i,
    input  logic        pop_valid_i,
    input  die_t        pop_die_i,
    input  op_class_e   pop_cls_i,
    output class_mask_t nonempty_o    [Dies],
    output cmd_id_t     head_o        [Dies][Classes],
    output cycle_t      erase_time_o  [Dies]
);

  cmd_id_t     head_q              [Dies] [Classes];
  cmd_id_t     tail_q              [Dies] [Classes];
  class_mask_t nonempty_q          [Dies];
  cycle_t      erase_time_q        [Dies];

  logic        pop_single;
  logic        pop_meets_append;
  logic        link_write;
  link_t       link_wr_data;
  link_t       link_rd_data;
  logic        refresh_early_q;
  die_t        refresh_early_die_q;
  op_class_e   refresh_early_cls_q;
  logic        refresh_q;
  die_t        refresh_die_q;
  op_class_e   refresh_cls_q;

  // Popped list state
  assign pop_single = head_q[pop_die_i][pop_cls_i] == tail_q[pop_die_i][pop_cls_i];
  assign pop_meets_append = pop_valid_i && append_valid_i && (append_die_i == pop_die_i) &&
      (append_cls_i == pop_cls_i);

  // Link behind the tail of a non-empty list
  assign link_write = append_valid_i && nonempty_q[append_die_i][append_cls_i];
  assign link_wr_data = '{id: append_id_i, stamp: now_i};

  aqf_ram_2p_reg #(
      .Depth(Descriptors),
      .Width($bits(link_t))
  ) u_links (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (link_write),
      .wr_addr_i(tail_q[append_die_i][append_cls_i]),
      .wr_data_i(link_wr_data),
      .rd_en_i  (pop_valid_i),
      .rd_addr_i(head_q[pop_die_i][pop_cls_i]),
      .rd_data_o(link_rd_data)
  );

  // List state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refresh_early_q     <= 1'b0;
      refresh_early_die_q <= '0;
      refresh_early_cls_q <= ClassHostRead;
      refresh_q           <= 1'b0;
      refresh_die_q       <= '0;
      refresh_cls_q       <= ClassHostRead;
      for (int unsigned d = 0; d < Dies; d++) begin
        nonempty_q[d]   <= '0;
        erase_time_q[d] <= '0;
        for (int unsigned c = 0; c < Classes; c++) begin
          head_q[d][c] <= '0;
          tail_q[d][c] <= '0;
        end
      end
    end else begin
      refresh_early_q     <= pop_valid_i && !pop_single;
      refresh_early_die_q <= pop_die_i;
      refresh_early_cls_q <= pop_cls_i;
      refresh_q           <= refresh_early_q;
      refresh_die_q       <= refresh_early_die_q;
      refresh_cls_q       <= refresh_early_cls_q;

      // Head moves to the next entry two cycles after a pop
      if (refresh_q) begin
        head_q[refresh_die_q][refresh_cls_q] <= link_rd_data.id;
        if (refresh_cls_q == ClassErase) begin
          erase_time_q[refresh_die_q] <= link_rd_data.stamp;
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
    end
  end

  assign nonempty_o   = nonempty_q;
  assign head_o       = head_q;
  assign erase_time_o = erase_time_q;

  `AQF_ASSERT(lists_pop_nonempty, !pop_valid_i || nonempty_q[pop_die_i][pop_cls_i], clk_i, rst_ni)
  `AQF_ASSERT(
      lists_pop_not_refreshing,
      !(pop_valid_i && refresh_q && (pop_die_i == refresh_die_q) && (pop_cls_i == refresh_cls_q)),
      clk_i, rst_ni)
  `AQF_ASSERT(
      lists_pop_not_refreshing_early,
      !(pop_valid_i && refresh_early_q && (pop_die_i == refresh_early_die_q) && (pop_cls_i == refresh_early_cls_q)),
      clk_i, rst_ni)
  `AQF_ASSERT(
      lists_append_class_known,
      !append_valid_i || (append_cls_i inside {ClassHostRead, ClassGcRead, ClassHostProg, ClassGcProg, ClassErase}),
      clk_i, rst_ni)

endmodule
