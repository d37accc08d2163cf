// Copy engine of the map engine /C. A job fills a handle with unmapped
// entries, or copies one handle into another through word reads and writes.
// Jobs run one at a time with a few reads ahead of the writes.

`include "aqf_assert.svh"

module aqf_mapc_copy
  import aqf_pkg::*;
  import aqf_mapc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Jobs from the loads (first) and the write-back
    input  logic      miss_job_valid_i,
    output logic      miss_job_ready_o,
    input  copy_job_t miss_job_i,
    input  logic      wb_job_valid_i,
    output logic      wb_job_ready_o,
    input  copy_job_t wb_job_i,

    // Buffer commands and read answers
    output logic                        cmd_valid_o,
    input  logic                        cmd_ready_i,
    output buf_cmd_t                    cmd_o,
    input  logic                        rsp_valid_i,
    input  logic     [BufDataWidth-1:0] rsp_data_i,
    input  logic                        writes_out_i,

    // Job finished, its last write is in the command stream
    output logic      done_valid_o,
    output copy_job_t done_o,
    output logic      idle_o
);

  localparam int unsigned WordCountWidth = SegmentWordWidth + 1;
  localparam int unsigned AheadWidth = $clog2(CopyReadsAhead + 1);

  logic                           active_q;
  copy_job_t                      job_q;
  logic      [WordCountWidth-1:0] read_count_q;
  logic      [WordCountWidth-1:0] write_count_q;
  logic      [    AheadWidth-1:0] ahead_q;
  logic                           take_job;
  logic                           data_valid;
  logic                           data_ready;
  logic      [  BufDataWidth-1:0] data;
  logic                           data_push_ready;
  logic                           cmd_valid_q;
  buf_cmd_t                       cmd_q;
  logic                           cmd_free;
  logic                           issue_write;
  logic                           issue_read;
  logic                           done_q;

  // Job intake
  assign take_job         = !active_q;
  assign miss_job_ready_o = take_job;
  assign wb_job_ready_o   = take_job && !miss_job_valid_i;

  // Read data waiting for its write
  aqf_fifo #(
      .T    (logic [BufDataWidth-1:0]),
      .Depth(CopyReadsAhead)
  ) u_data (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rsp_valid_i),
      .in_ready_o (data_push_ready),
      .in_data_i  (rsp_data_i),
      .out_valid_o(data_valid),
      .out_ready_i(data_ready),
      .out_data_o (data),
      .count_o    ()
  );

  // Writes go before reads. One command is held in an output register.
  assign cmd_free = !cmd_valid_q || cmd_ready_i;
  assign issue_write = active_q && cmd_free && (write_count_q != WordCountWidth'(SegmentWords)) &&
                       (job_q.ones || data_valid);
  assign issue_read  = active_q && cmd_free && !issue_write && !job_q.ones &&
                       (read_count_q != WordCountWidth'(SegmentWords)) &&
                       (ahead_q != AheadWidth'(CopyReadsAhead));
  assign data_ready = issue_write && !job_q.ones;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q      <= 1'b0;
      job_q         <= '0;
      read_count_q  <= '0;
      write_count_q <= '0;
      ahead_q       <= '0;
      cmd_valid_q   <= 1'b0;
      cmd_q         <= '0;
      done_q        <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (take_job && miss_job_valid_i) begin
        active_q <= 1'b1;
        job_q    <= miss_job_i;
      end else if (take_job && wb_job_valid_i) begin
        active_q <= 1'b1;
        job_q    <= wb_job_i;
      end

      if (cmd_valid_q && cmd_ready_i) begin
        cmd_valid_q <= 1'b0;
      end
      if (issue_write) begin
        cmd_valid_q   <= 1'b1;
        cmd_q         <= '0;
        cmd_q.op      <= BufWrite;
        cmd_q.handle  <= job_q.dest;
        cmd_q.word    <= BufWordWidth'(write_count_q);
        cmd_q.mask    <= '1;
        cmd_q.data    <= job_q.ones ? '1 : data;
        cmd_q.ctx     <= {BufOwnerMap, (BufCtxWidth - 4)'(0), 2'b10};
        write_count_q <= write_count_q + 1'b1;
      end else if (issue_read) begin
        cmd_valid_q  <= 1'b1;
        cmd_q        <= '0;
        cmd_q.op     <= BufRead;
        cmd_q.handle <= job_q.source;
        cmd_q.word   <= BufWordWidth'(read_count_q);
        cmd_q.ctx    <= {BufOwnerMap, (BufCtxWidth - 3)'(0), 1'b1};
        read_count_q <= read_count_q + 1'b1;
      end
      ahead_q <= ahead_q + AheadWidth'(issue_read) - AheadWidth'(data_ready);

      // The job ends once its last write has left on the buffer command port,
      // because the handle may go to the allocator right after
      if (active_q && (write_count_q == WordCountWidth'(SegmentWords)) && !cmd_valid_q &&
          writes_out_i && !done_q) begin
        done_q        <= 1'b1;
        active_q      <= 1'b0;
        read_count_q  <= '0;
        write_count_q <= '0;
      end
    end
  end

  assign cmd_valid_o  = cmd_valid_q;
  assign cmd_o        = cmd_q;
  assign done_valid_o = done_q;
  assign done_o       = job_q;
  assign idle_o       = !active_q && !cmd_valid_q && !done_q;

  `AQF_ASSERT_HANDSHAKE(copy_cmd, cmd_valid_o, cmd_ready_i, cmd_o, clk_i, rst_ni)
  `AQF_ASSERT_NEVER_FULL_PUSH(copy_data_push, rsp_valid_i, !data_push_ready, clk_i, rst_ni)
  `AQF_ASSERT(copy_answer_expected, !rsp_valid_i || (active_q && !job_q.ones), clk_i, rst_ni)

endmodule
