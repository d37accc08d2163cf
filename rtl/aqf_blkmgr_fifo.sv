// Free-superblock FIFO in a two-port RAM with a registered head. The RAM
// registers its inputs, so a fetch reaches the head two cycles later.

`include "aqf_assert.svh"

module aqf_blkmgr_fifo
  import aqf_pkg::*;
(
    /* verilator lint_off SYNCASYNCNET */
    // The assertion macros sample the reset synchronously for disable iff.
    input  logic              clk_i,
    input  logic              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic              flush_i,
    input  logic              push_i,
    input  superblock_t       push_data_i,
    input  logic              pop_i,
    output logic              head_valid_o,
    output superblock_t       head_o,
    output superblock_count_t count_o
);

  superblock_t       write_ptr_q;
  superblock_t       read_ptr_q;
  superblock_count_t stored_q;
  superblock_count_t count_q;
  logic              fetch_early_q;
  logic              fetch_late_q;
  logic              head_valid_q;
  logic              fetch;
  superblock_t       read_data;

  // Refill the head from the RAM. A pop leaves a two-cycle gap, which is
  // fine for grants and keeps the RAM output off the address path.
  assign fetch = (stored_q != '0) && !fetch_early_q && !fetch_late_q && (!head_valid_q || pop_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q   <= '0;
      read_ptr_q    <= '0;
      stored_q      <= '0;
      count_q       <= '0;
      fetch_early_q <= 1'b0;
      fetch_late_q  <= 1'b0;
      head_valid_q  <= 1'b0;
    end else if (flush_i) begin
      write_ptr_q   <= '0;
      read_ptr_q    <= '0;
      stored_q      <= '0;
      count_q       <= '0;
      fetch_early_q <= 1'b0;
      fetch_late_q  <= 1'b0;
      head_valid_q  <= 1'b0;
    end else begin
      if (push_i) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (fetch) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      stored_q <= stored_q + superblock_count_t'(push_i) - superblock_count_t'(fetch);
      count_q <= count_q + superblock_count_t'(push_i) - superblock_count_t'(pop_i);
      fetch_early_q <= fetch;
      fetch_late_q <= fetch_early_q;
      if (fetch_late_q) begin
        head_valid_q <= 1'b1;
      end else if (pop_i) begin
        head_valid_q <= 1'b0;
      end
    end
  end

  aqf_ram_2p_reg #(
      .Depth(Superblocks),
      .Width(SuperblockWidth)
  ) u_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (push_i),
      .wr_addr_i(write_ptr_q),
      .wr_data_i(push_data_i),
      .rd_en_i  (fetch),
      .rd_addr_i(read_ptr_q),
      .rd_data_o(read_data)
  );

  always_ff @(posedge clk_i) begin
    if (fetch_late_q) begin
      head_o <= read_data;
    end
  end

  assign head_valid_o = head_valid_q;
  assign count_o      = count_q;

  `AQF_ASSERT_NEVER_FULL_PUSH(free_fifo_overflow, push_i && !pop_i,
                              count_q == superblock_count_t'(Superblocks), clk_i, rst_ni)
  `AQF_ASSERT(free_fifo_pop_head, !pop_i || head_valid_q, clk_i, rst_ni)
  `AQF_ASSERT(
      free_fifo_count_split,
      count_q == stored_q + superblock_count_t'(fetch_early_q) + superblock_count_t'(fetch_late_q) + superblock_count_t'(head_valid_q),
      clk_i, rst_ni)

endmodule
