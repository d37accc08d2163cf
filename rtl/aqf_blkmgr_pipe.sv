// Block manager table pipeline. An operation issues its reads in stage A,
// waits in stage R while the RAMs with registered inputs read, and is applied
// in stage B, whose writes land one cycle after they are requested. A read
// therefore misses the writes of the two operations ahead of it, so their
// records are forwarded, the newest first.

`include "aqf_assert.svh"

module aqf_blkmgr_pipe
  import aqf_pkg::*;
  import aqf_blkmgr_pkg::*;
(
    /* verilator lint_off SYNCASYNCNET */
    // The assertion macros sample the reset synchronously for disable iff.
    input logic clk_i,
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Stage A
    input logic issue_valid_i,
    input op_t  issue_i,
    input logic issue_reads_retired_i,

    // Stage R
    output logic r_valid_o,
    output op_t  r_op_o,

    // Stage B
    output logic        b_valid_o,
    output op_t         b_op_o,
    output record_t     record_o,
    output block_mask_t retired_o,
    input  logic        record_we_i,
    input  record_t     record_new_i,
    input  logic        retired_we_i,
    input  block_mask_t retired_new_i
);

  logic        r_valid_q;
  op_t         r_op_q;
  logic        r_reads_retired_q;
  logic        r_far_q;
  record_t     r_far_record_q;
  logic        b_valid_q;
  op_t         b_op_q;
  logic        b_reads_retired_q;
  logic        b_forward_q;
  record_t     b_forward_record_q;
  logic        b_retired_forward_q;
  block_mask_t b_retired_data_q;
  logic        near;
  logic        far;
  logic        retired_near;
  record_t     record_ram;
  block_mask_t retired_ram;

  // Pending writes against the read. The operation in stage B at issue is the
  // far one, and the one in stage B a cycle later is the near one.
  assign far = record_we_i && (issue_i.superblock == b_op_q.superblock);
  assign near = record_we_i && (r_op_q.superblock == b_op_q.superblock);
  assign retired_near = retired_we_i && (r_op_q.superblock == b_op_q.superblock);

  // Stage registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q           <= 1'b0;
      r_far_q             <= 1'b0;
      b_valid_q           <= 1'b0;
      b_forward_q         <= 1'b0;
      b_retired_forward_q <= 1'b0;
    end else begin
      r_valid_q           <= issue_valid_i;
      r_far_q             <= issue_valid_i && far;
      b_valid_q           <= r_valid_q;
      b_forward_q         <= r_valid_q && (near || r_far_q);
      b_retired_forward_q <= r_valid_q && retired_near;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_valid_i) begin
      r_op_q            <= issue_i;
      r_reads_retired_q <= issue_reads_retired_i;
      r_far_record_q    <= record_new_i;
    end
    if (r_valid_q) begin
      b_op_q             <= r_op_q;
      b_reads_retired_q  <= r_reads_retired_q;
      b_forward_record_q <= near ? record_new_i : r_far_record_q;
      b_retired_data_q   <= retired_new_i;
    end
  end

  // Tables
  aqf_ram_2p_reg #(
      .Depth(Superblocks),
      .Width($bits(record_t))
  ) u_record_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (record_we_i),
      .wr_addr_i(b_op_q.superblock),
      .wr_data_i(record_new_i),
      .rd_en_i  (issue_valid_i && (issue_i.op != OpSweep)),
      .rd_addr_i(issue_i.superblock),
      .rd_data_o(record_ram)
  );

  // One port is enough for the bitmap because its writers are rare. An
  // operation that reads it is held back while stage B writes it, so only the
  // near operation can hold a pending bitmap write.
  aqf_blkmgr_retired u_retired_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (retired_we_i || (issue_valid_i && issue_reads_retired_i)),
      .we_i   (retired_we_i),
      .addr_i (retired_we_i ? b_op_q.superblock : issue_i.superblock),
      .wdata_i(retired_new_i),
      .rdata_o(retired_ram)
  );

  assign record_o  = b_forward_q ? b_forward_record_q : record_ram;
  assign retired_o = b_retired_forward_q ? b_retired_data_q : retired_ram;

  assign r_valid_o = r_valid_q;
  assign r_op_o    = r_op_q;
  assign b_valid_o = b_valid_q;
  assign b_op_o    = b_op_q;

  // Forwarding, stated against the writes requested in the last two cycles
  `AQF_ASSERT(blkmgr_forward_near, (b_valid_q && (b_op_q.op != OpSweep) && $past(record_we_i)
                                   && ($past(b_op_q.superblock)
                                   == b_op_q.superblock)) |-> (record_o == $past(record_new_i)),
              clk_i, rst_ni)
  `AQF_ASSERT(blkmgr_forward_far, (b_valid_q && (b_op_q.op != OpSweep) && $past(record_we_i, 2)
                                  && ($past(b_op_q.superblock, 2) == b_op_q.superblock) && !($past
                                  (record_we_i) && ($past(b_op_q.superblock)
                                  == b_op_q.superblock))) |-> (record_o == $past(record_new_i, 2)),
              clk_i, rst_ni)
  `AQF_ASSERT(blkmgr_forward_retired,
              (b_valid_q && b_reads_retired_q && $past(retired_we_i) && ($past(b_op_q.superblock)
              == b_op_q.superblock)) |-> (retired_o == $past(retired_new_i)), clk_i, rst_ni)
  `AQF_ASSERT(blkmgr_retired_port, !(retired_we_i && issue_valid_i && issue_reads_retired_i),
              clk_i, rst_ni)
  `AQF_ASSERT(blkmgr_retired_far, !(r_valid_q && r_reads_retired_q && $past(retired_we_i) && ($past
              (b_op_q.superblock) == r_op_q.superblock)), clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(blkmgr_pipe_valids_known, {r_valid_q, b_valid_q, b_forward_q,
                                               b_retired_forward_q}, clk_i, rst_ni)

endmodule
