// Free list of the die scheduler's descriptor pool. The ids live in a ring in
// RAM, filled with every id by a sweep after reset, and up to three
// prefetched ids wait in flops so that an enqueue can take one in the cycle
// it is offered. The ring's RAM registers its inputs, so a read returns two
// cycles later.

`include "aqf_assert.svh"

module aqf_diesched_pool
  import aqf_pkg::*;
(
    input  logic    clk_i,
    input  logic    rst_ni,
    output logic    init_done_o,
    output logic    alloc_valid_o,
    input  logic    alloc_take_i,
    output cmd_id_t alloc_id_o,
    input  logic    free_valid_i,
    input  cmd_id_t free_id_i
);

  localparam int unsigned RingCountWidth = $clog2(Descriptors + 1);
  localparam int unsigned PrefetchDepth = 3;
  localparam int unsigned PrefetchCountWidth = $clog2(PrefetchDepth + 1);

  logic                             sweep_q;
  cmd_id_t                          sweep_id_q;
  cmd_id_t                          wr_ptr_q;
  cmd_id_t                          rd_ptr_q;
  logic    [    RingCountWidth-1:0] ring_count_q;
  logic                             read_sent_q;
  logic                             read_due_q;
  logic                             ring_push;
  cmd_id_t                          ring_push_id;
  logic                             ring_pop;
  cmd_id_t                          ring_rd_data;
  logic    [PrefetchCountWidth-1:0] prefetch_count;
  logic                             prefetch_ready;

  function automatic cmd_id_t next_id(cmd_id_t id);
    return (id == CmdIdWidth'(Descriptors - 1)) ? '0 : id + 1'b1;
  endfunction

  // Sweep and returned ids
  assign ring_push = sweep_q || free_valid_i;
  assign ring_push_id = sweep_q ? sweep_id_q : free_id_i;

  // Prefetch while fewer than three ids are held or on the way
  assign ring_pop = !sweep_q && (ring_count_q != '0) &&
      ((PrefetchCountWidth + 1)'(prefetch_count) + (PrefetchCountWidth + 1)'(read_sent_q) +
       (PrefetchCountWidth + 1)'(read_due_q) < (PrefetchCountWidth + 1)'(PrefetchDepth));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q      <= 1'b1;
      sweep_id_q   <= '0;
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      ring_count_q <= '0;
      read_sent_q  <= 1'b0;
      read_due_q   <= 1'b0;
    end else begin
      if (sweep_q) begin
        sweep_id_q <= next_id(sweep_id_q);
        if (sweep_id_q == CmdIdWidth'(Descriptors - 1)) begin
          sweep_q <= 1'b0;
        end
      end
      if (ring_push) begin
        wr_ptr_q <= next_id(wr_ptr_q);
      end
      if (ring_pop) begin
        rd_ptr_q <= next_id(rd_ptr_q);
      end
      ring_count_q <= ring_count_q + RingCountWidth'(ring_push) - RingCountWidth'(ring_pop);
      read_sent_q  <= ring_pop;
      read_due_q   <= read_sent_q;
    end
  end

  aqf_ram_2p_reg #(
      .Depth(Descriptors),
      .Width(CmdIdWidth)
  ) u_ring (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (ring_push),
      .wr_addr_i(wr_ptr_q),
      .wr_data_i(ring_push_id),
      .rd_en_i  (ring_pop),
      .rd_addr_i(rd_ptr_q),
      .rd_data_o(ring_rd_data)
  );

  aqf_fifo #(
      .T    (cmd_id_t),
      .Depth(PrefetchDepth)
  ) u_prefetch (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (read_due_q),
      .in_ready_o (prefetch_ready),
      .in_data_i  (ring_rd_data),
      .out_valid_o(alloc_valid_o),
      .out_ready_i(alloc_take_i),
      .out_data_o (alloc_id_o),
      .count_o    (prefetch_count)
  );

  assign init_done_o = !sweep_q;

  `AQF_ASSERT(pool_ring_never_overflows,
              !(ring_push && !ring_pop && (ring_count_q == RingCountWidth'(Descriptors))), clk_i,
              rst_ni)
  `AQF_ASSERT_NEVER_FULL_PUSH(pool_prefetch_push, read_due_q, !prefetch_ready, clk_i, rst_ni)
  `AQF_ASSERT(pool_take_when_valid, !alloc_take_i || alloc_valid_o, clk_i, rst_ni)
  `AQF_ASSERT(pool_no_free_during_sweep, !(sweep_q && free_valid_i), clk_i, rst_ni)
  `AQF_ASSERT(
      pool_id_count,
      (ring_count_q + RingCountWidth'(prefetch_count) + RingCountWidth'(read_sent_q) + RingCountWidth'(read_due_q)) <= RingCountWidth'(Descriptors),
      clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(pool_alloc_valid_known, alloc_valid_o, clk_i, rst_ni)

endmodule
