// Pairing queue of the write side, in acceptance order. The entries are kept
// in a register-file RAM, and the head is prefetched into a short queue of
// flops, so one entry can leave in every cycle. An entry that arrives while
// the RAM holds nothing and no read is in flight goes straight to the
// prefetch queue and costs no RAM round trip.

`include "aqf_assert.svh"

module aqf_intake_pairing
  import aqf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic    in_valid_i,
    output logic    in_ready_o,
    input  tag_t    in_tag_i,
    input  length_t in_length_i,

    output logic    out_valid_o,
    input  logic    out_ready_i,
    output tag_t    out_tag_o,
    output length_t out_length_o
);

  localparam int unsigned PrefetchDepth = 4;
  localparam int unsigned PrefetchCountWidth = $clog2(PrefetchDepth + 1);
  localparam int unsigned StoredWidth = $clog2(Tags + 1);

  typedef struct packed {
    tag_t    tag;
    length_t length;
  } pairing_t;

  localparam int unsigned EntryWidth = $bits(pairing_t);

  typedef logic [TagWidth-1:0] pointer_t;
  typedef logic [StoredWidth-1:0] stored_t;

  // RAM side
  pointer_t                          write_ptr_q;
  pointer_t                          read_ptr_q;
  stored_t                           stored_q;
  logic                              ram_write;
  logic                              ram_read;
  logic                              read_issued_q;
  logic                              read_landed_q;
  logic     [        EntryWidth-1:0] ram_rdata;

  // Prefetch side
  logic                              bypass;
  logic                              prefetch_push;
  pairing_t                          prefetch_in;
  logic                              prefetch_ready;
  logic     [PrefetchCountWidth-1:0] prefetch_count;
  logic     [PrefetchCountWidth-1:0] reserved;
  pairing_t                          prefetch_out;

  // Every tag has at most one entry, so the RAM never fills.
  assign in_ready_o = (stored_q != StoredWidth'(Tags));

  // Entries in the prefetch queue and on their way from the RAM
  assign reserved = prefetch_count + PrefetchCountWidth'(read_issued_q) +
      PrefetchCountWidth'(read_landed_q);

  assign bypass = in_valid_i && (stored_q == '0) && !read_issued_q && !read_landed_q &&
      (prefetch_count != PrefetchCountWidth'(PrefetchDepth));
  assign ram_write = in_valid_i && !bypass;
  assign ram_read = (stored_q != '0) && (reserved < PrefetchCountWidth'(PrefetchDepth));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q   <= '0;
      read_ptr_q    <= '0;
      stored_q      <= '0;
      read_issued_q <= 1'b0;
      read_landed_q <= 1'b0;
    end else begin
      if (ram_write) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (ram_read) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      stored_q      <= stored_q + StoredWidth'(ram_write) - StoredWidth'(ram_read);
      read_issued_q <= ram_read;
      read_landed_q <= read_issued_q;
    end
  end

  // The queue holds 3,584 bits, below the flop threshold of the RAM
  // wrappers, so the tiling is used directly to keep it in register files.
  aqf_ram_2p_tiles #(
      .Depth   (Tags),
      .Width   (EntryWidth),
      .InputReg(1'b1)
  ) u_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (ram_write),
      .wr_addr_i(write_ptr_q),
      .wr_data_i({in_tag_i, in_length_i}),
      .rd_en_i  (ram_read),
      .rd_addr_i(read_ptr_q),
      .rd_data_o(ram_rdata)
  );

  // Prefetched head
  assign prefetch_push = bypass || read_landed_q;
  assign prefetch_in   = bypass ? '{tag: in_tag_i, length: in_length_i} : pairing_t'(ram_rdata);

  // The count is also the credit of the RAM reads.
  aqf_fifo #(
      .T    (pairing_t),
      .Depth(PrefetchDepth)
  ) u_prefetch (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (prefetch_push),
      .in_ready_o (prefetch_ready),
      .in_data_i  (prefetch_in),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (prefetch_out),
      .count_o    (prefetch_count)
  );

  assign out_tag_o    = prefetch_out.tag;
  assign out_length_o = prefetch_out.length;

  `AQF_ASSERT_NEVER_FULL_PUSH(pairing_prefetch_full, prefetch_push, !prefetch_ready, clk_i, rst_ni)
  `AQF_ASSERT_NEVER_FULL_PUSH(pairing_full, in_valid_i, !in_ready_o, clk_i, rst_ni)
  `AQF_ASSERT(pairing_one_source, !(bypass && read_landed_q), clk_i, rst_ni)
  `AQF_ASSERT(pairing_stored_range, stored_q <= StoredWidth'(Tags), clk_i, rst_ni)

endmodule
