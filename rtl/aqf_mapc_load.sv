// Segment fills of the map engine /C. A segment read from NAND into an owned
// handle is read back with 128 BufReads, issued one a cycle, and the handle is
// released behind them. The answers, which come in command order, are written
// into the line's rows of the segment RAM. A segment of a page never written
// is filled with unmapped entries without touching the buffer.

`include "aqf_assert.svh"

module aqf_mapc_load
  import aqf_pkg::*;
  import aqf_mapc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Unmapped fills and NAND reads done
    input  logic      ones_valid_i,
    output logic      ones_ready_o,
    input  line_t     ones_line_i,
    input  logic      nand_valid_i,
    output logic      nand_ready_o,
    input  load_job_t nand_i,

    // Buffer reads and the release, and their answers
    output logic       cmd_valid_o,
    input  logic       cmd_ready_i,
    output buf_cmd_t   cmd_o,
    input  logic       rsp_valid_i,
    input  data_word_t rsp_data_i,

    // Segment RAM writes
    output logic       wr_valid_o,
    input  logic       wr_ready_i,
    output data_addr_t wr_addr_o,
    output data_word_t wr_data_o,

    // Line loaded
    output logic  fill_valid_o,
    output line_t fill_line_o,
    output logic  idle_o
);

  localparam int unsigned IssueWidth = SegmentWordWidth + 1;
  localparam int unsigned AheadWidth = $clog2(LoadAhead + 1);
  localparam int unsigned Answering = 2;

  // Reads of the head job, then its release
  logic                       job_valid;
  load_job_t                  job;
  logic                       job_pop;
  logic      [IssueWidth-1:0] issue_q;
  logic                       release_step;
  logic                       cmd_valid_q;
  buf_cmd_t                   cmd_q;
  logic                       cmd_free;
  logic                       issue_read;
  logic                       issue_release;
  logic      [AheadWidth-1:0] ahead_q;
  logic                       answer_push_ready;

  aqf_fifo #(
      .T    (load_job_t),
      .Depth(LoadJobs)
  ) u_jobs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (nand_valid_i),
      .in_ready_o (nand_ready_o),
      .in_data_i  (nand_i),
      .out_valid_o(job_valid),
      .out_ready_i(job_pop),
      .out_data_o (job),
      // The fill level is not needed
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign release_step = (issue_q == IssueWidth'(SegmentWords));
  assign cmd_free = !cmd_valid_q || cmd_ready_i;
  assign issue_read    = job_valid && !release_step && cmd_free &&
                         (ahead_q != AheadWidth'(LoadAhead)) &&
                         ((issue_q != '0) || answer_push_ready);
  assign issue_release = job_valid && release_step && cmd_free;
  assign job_pop = issue_release;

  // Answers write the lines in the order their reads were issued
  logic       answer_valid;
  line_t      answer_line;
  logic       answer_pop;
  logic       data_valid;
  data_word_t data;
  logic       data_pop;
  logic       data_push_ready;
  seg_word_t  answer_word_q;

  aqf_fifo #(
      .T    (line_t),
      .Depth(Answering)
  ) u_answer_lines (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (issue_read && (issue_q == '0)),
      .in_ready_o (answer_push_ready),
      .in_data_i  (job.line),
      .out_valid_o(answer_valid),
      .out_ready_i(answer_pop),
      .out_data_o (answer_line),
      // The fill level is not needed
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  aqf_fifo #(
      .T    (data_word_t),
      .Depth(LoadAhead)
  ) u_data (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rsp_valid_i),
      .in_ready_o (data_push_ready),
      .in_data_i  (rsp_data_i),
      .out_valid_o(data_valid),
      .out_ready_i(data_pop),
      .out_data_o (data),
      // The fill level is not needed
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q     <= '0;
      cmd_valid_q <= 1'b0;
      cmd_q       <= '0;
      ahead_q     <= '0;
    end else begin
      if (cmd_valid_q && cmd_ready_i) begin
        cmd_valid_q <= 1'b0;
      end
      if (issue_read || issue_release) begin
        cmd_valid_q                 <= 1'b1;
        cmd_q                       <= '0;
        cmd_q.op                    <= issue_release ? BufRelease : BufRead;
        cmd_q.handle                <= job.handle;
        cmd_q.word                  <= BufWordWidth'(issue_q);
        cmd_q.ctx[BufCtxWidth-1-:2] <= BufOwnerMap;
        issue_q                     <= issue_release ? '0 : issue_q + 1'b1;
      end
      ahead_q <= ahead_q + AheadWidth'(issue_read) - AheadWidth'(data_pop);
    end
  end

  // Unmapped fills
  logic      ones_valid;
  line_t     ones_line;
  logic      ones_pop;
  seg_word_t ones_word_q;

  aqf_fifo #(
      .T    (line_t),
      .Depth(2)
  ) u_ones (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ones_valid_i),
      .in_ready_o (ones_ready_o),
      .in_data_i  (ones_line_i),
      .out_valid_o(ones_valid),
      .out_ready_i(ones_pop),
      .out_data_o (ones_line),
      // The fill level is not needed
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // RAM writes, answers first
  logic  write_done;
  logic  last_answer;
  logic  last_ones;
  logic  fill_q;
  line_t fill_line_q;

  assign wr_valid_o = data_valid || ones_valid;
  assign wr_addr_o   = data_valid ? data_addr_t'({answer_line, answer_word_q}) :
                                    data_addr_t'({ones_line, ones_word_q});
  assign wr_data_o = data_valid ? data : '1;
  assign write_done = wr_valid_o && wr_ready_i;
  assign data_pop = write_done && data_valid;
  assign last_answer = (answer_word_q == seg_word_t'(SegmentWords - 1));
  assign last_ones = (ones_word_q == seg_word_t'(SegmentWords - 1));
  assign answer_pop = data_pop && last_answer;
  assign ones_pop = write_done && !data_valid && last_ones;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_word_q <= '0;
      ones_word_q   <= '0;
      fill_q        <= 1'b0;
      fill_line_q   <= '0;
    end else begin
      fill_q <= answer_pop || ones_pop;
      if (data_pop) begin
        answer_word_q <= answer_word_q + 1'b1;
        fill_line_q   <= answer_line;
      end
      if (write_done && !data_valid) begin
        ones_word_q <= ones_word_q + 1'b1;
        fill_line_q <= ones_line;
      end
    end
  end

  assign cmd_valid_o  = cmd_valid_q;
  assign cmd_o        = cmd_q;
  assign fill_valid_o = fill_q;
  assign fill_line_o  = fill_line_q;
  assign idle_o       = !job_valid && !cmd_valid_q && (ahead_q == '0) && !ones_valid && !fill_q;

  `AQF_ASSERT_HANDSHAKE(load_cmd, cmd_valid_o, cmd_ready_i, cmd_o, clk_i, rst_ni)
  `AQF_ASSERT_NEVER_FULL_PUSH(load_data_push, rsp_valid_i, !data_push_ready, clk_i, rst_ni)
  `AQF_ASSERT(load_answer_expected, !rsp_valid_i || (ahead_q != '0), clk_i, rst_ni)
  `AQF_ASSERT(load_data_has_line, !data_valid || answer_valid, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(load_wr_valid_known, wr_valid_o, clk_i, rst_ni)

endmodule
