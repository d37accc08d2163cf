// Copy engine of the map engine /C. A job writes one write-back handle with
// the 128 words of a pinned line, read from the segment RAM, or with unmapped
// entries. A masked job writes only the line's words written since it last
// matched NAND, because the handle already holds the old unit. Words issue
// one a cycle while the output queue has room, and jobs follow each other
// without a gap. A job is done once its last write has left on the buffer
// command port, because its handle may go to the allocator next.

`include "aqf_assert.svh"

module aqf_mapc_copy
  import aqf_pkg::*;
  import aqf_mapc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Jobs from the write-back
    input  logic      job_valid_i,
    output logic      job_ready_o,
    input  copy_job_t job_i,

    // Written words of the head job's line
    output line_t                    word_dirty_line_o,
    input  logic  [SegmentWords-1:0] word_dirty_i,

    // Segment RAM reads
    output logic       rd_valid_o,
    input  logic       rd_ready_i,
    output data_addr_t rd_addr_o,
    input  data_word_t rd_data_i,

    // Buffer writes, and the last write of a job leaving the port
    output logic     cmd_valid_o,
    input  logic     cmd_ready_i,
    output buf_cmd_t cmd_o,
    input  logic     last_out_i,

    // Job finished
    output logic      done_valid_o,
    output copy_job_t done_o,
    output logic      idle_o
);

  localparam int unsigned AheadWidth = $clog2(CopyAhead + 1);

  logic                         job_valid;
  copy_job_t                    job;
  logic                         job_pop;
  logic      [SegmentWords-1:0] issued_q;
  logic      [SegmentWords-1:0] wanted;
  logic      [SegmentWords-1:0] remaining;
  logic      [SegmentWords-1:0] next_onehot;
  seg_word_t                    next_word;
  logic                         last_word;
  logic                         finish_push_ready;
  logic                         finish_valid;
  copy_job_t                    finish_head;
  logic      [  AheadWidth-1:0] out_count;
  logic                         room;
  logic                         issue;
  logic                         wait_valid_q;
  buf_cmd_t                     wait_cmd_q;
  logic                         wait_ones_q;
  logic                         stage_valid_q;
  buf_cmd_t                     stage_cmd_q;
  logic                         stage_ones_q;
  buf_cmd_t                     stage_cmd;
  logic                         out_push_ready;
  logic                         done_q;
  copy_job_t                    done_job_q;

  // Jobs
  aqf_fifo #(
      .T    (copy_job_t),
      .Depth(CopyJobs)
  ) u_jobs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (job_valid_i),
      .in_ready_o (job_ready_o),
      .in_data_i  (job_i),
      .out_valid_o(job_valid),
      .out_ready_i(job_pop),
      .out_data_o (job),
      // The fill level is not needed
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Next word to write, the lowest one not yet issued. A masked job with no
  // written word still writes word 0 so that it ends like any other.
  assign word_dirty_line_o = job.line;
  assign wanted = !job.masked ? '1 : ((word_dirty_i == '0) ? SegmentWords'(1) : word_dirty_i);
  assign remaining = wanted & ~issued_q;
  assign next_onehot = remaining & (~remaining + 1'b1);
  assign last_word = ((remaining & ~next_onehot) == '0);

  always_comb begin
    next_word = '0;
    for (int unsigned word = 0; word < SegmentWords; word++) begin
      if (next_onehot[word]) begin
        next_word = next_word | seg_word_t'(word);
      end
    end
  end

  // Word issue, space in the output queue counted at issue
  assign room = (32'(out_count) + 32'(wait_valid_q) + 32'(stage_valid_q)) < CopyAhead;
  assign rd_valid_o = job_valid && !job.ones && room && (!last_word || finish_push_ready);
  assign rd_addr_o = data_addr_t'({job.line, next_word});
  assign issue = job_valid && room && (!last_word || finish_push_ready) && (job.ones || rd_ready_i);
  assign job_pop = issue && last_word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q     <= '0;
      wait_valid_q <= 1'b0;
      wait_cmd_q   <= '0;
      wait_ones_q  <= 1'b0;
    end else begin
      wait_valid_q <= issue;
      if (issue) begin
        issued_q                         <= last_word ? '0 : (issued_q | next_onehot);
        wait_ones_q                      <= job.ones;
        wait_cmd_q                       <= '0;
        wait_cmd_q.op                    <= BufWrite;
        wait_cmd_q.handle                <= job.dest;
        wait_cmd_q.word                  <= BufWordWidth'(next_word);
        wait_cmd_q.mask                  <= '1;
        wait_cmd_q.ctx                   <= '0;
        wait_cmd_q.ctx[BufCtxWidth-1-:2] <= BufOwnerMap;
        wait_cmd_q.ctx[BufCtxCopyLast]   <= last_word;
      end
    end
  end

  // The RAM registers the read first
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      stage_cmd_q   <= '0;
      stage_ones_q  <= 1'b0;
    end else begin
      stage_valid_q <= wait_valid_q;
      if (wait_valid_q) begin
        stage_cmd_q  <= wait_cmd_q;
        stage_ones_q <= wait_ones_q;
      end
    end
  end

  // RAM data arrives with the stage
  always_comb begin
    stage_cmd      = stage_cmd_q;
    stage_cmd.data = stage_ones_q ? '1 : rd_data_i;
  end

  aqf_fifo #(
      .T    (buf_cmd_t),
      .Depth(CopyAhead)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (stage_valid_q),
      .in_ready_o (out_push_ready),
      .in_data_i  (stage_cmd),
      .out_valid_o(cmd_valid_o),
      .out_ready_i(cmd_ready_i),
      .out_data_o (cmd_o),
      .count_o    (out_count)
  );

  // Jobs whose last word has issued, finished in order as those writes leave
  aqf_fifo #(
      .T    (copy_job_t),
      .Depth(CopyJobs)
  ) u_finish (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (job_pop),
      .in_ready_o (finish_push_ready),
      .in_data_i  (job),
      .out_valid_o(finish_valid),
      .out_ready_i(last_out_i),
      .out_data_o (finish_head),
      // The fill level is not needed
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q     <= 1'b0;
      done_job_q <= '0;
    end else begin
      done_q <= last_out_i;
      if (last_out_i) begin
        done_job_q <= finish_head;
      end
    end
  end

  assign done_valid_o = done_q;
  assign done_o = done_job_q;

  assign idle_o = !job_valid && !wait_valid_q && !stage_valid_q && !cmd_valid_o && !finish_valid &&
      !done_q;

  `AQF_ASSERT_HANDSHAKE(copy_cmd, cmd_valid_o, cmd_ready_i, cmd_o, clk_i, rst_ni)
  `AQF_ASSERT_NEVER_FULL_PUSH(copy_out_push, stage_valid_q, !out_push_ready, clk_i, rst_ni)
  `AQF_ASSERT(copy_last_expected, !last_out_i || finish_valid, clk_i, rst_ni)
  `AQF_ASSERT(copy_word_left, !job_valid || (remaining != '0), clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(copy_rd_valid_known, rd_valid_o, clk_i, rst_ni)

endmodule
