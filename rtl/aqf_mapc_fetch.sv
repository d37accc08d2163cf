// Segment loads of the map engine /C, from the miss to the filled line: the
// spare owned handles, the directory and NAND reads of each miss, the read
// fence of the loads, and the buffer reads into the segment RAM. Die
// completions of segment reads end here, and those of write-back reads are
// passed on.

`include "aqf_assert.svh"

module aqf_mapc_fetch
  import aqf_pkg::*;
  import aqf_mapc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // Misses from the tag stage
    input  logic  miss_valid_i,
    output logic  miss_ready_o,
    input  miss_t miss_i,

    // Directory
    output logic       dir_read_valid_o,
    input  logic       dir_read_ready_i,
    output tpage_t     dir_read_page_o,
    input  map_entry_t dir_read_data_i,

    // Owned handles, loads first, then write-back while its share has room
    // and a second spare is left for the next load
    input  logic    own_valid_i,
    output logic    own_ready_o,
    input  handle_t own_handle_i,
    output logic    own_load_take_o,
    input  logic    own_wb_ok_i,
    output logic    wb_handle_valid_o,
    input  logic    wb_handle_take_i,
    output handle_t handle_o,

    // NAND reads into the die request merge
    output logic     die_req_valid_o,
    input  logic     die_req_ready_i,
    output die_req_t die_req_o,
    input  logic     die_req_sent_i,

    // Die completions, held while a copy reports to the write-back
    input  logic     die_cpl_valid_i,
    output logic     die_cpl_ready_o,
    input  die_cpl_t die_cpl_i,
    input  logic     die_cpl_hold_i,

    // Read fence
    input  logic fence_flip_i,
    output logic fence_drained_o,

    // Buffer reads and answers
    output logic       cmd_valid_o,
    input  logic       cmd_ready_i,
    output buf_cmd_t   cmd_o,
    input  logic       rsp_valid_i,
    input  data_word_t rsp_data_i,

    // Segment RAM writes and filled lines
    output logic       wr_valid_o,
    input  logic       wr_ready_i,
    output data_addr_t wr_addr_o,
    output data_word_t wr_data_o,
    output logic       fill_valid_o,
    output line_t      fill_line_o,
    output logic       idle_o
);

  logic            pool_valid;
  logic      [1:0] pool_count;
  logic            pool_push_ready;
  logic            miss_handle_want;
  logic            miss_handle_take;
  logic            ones_valid;
  logic            ones_ready;
  line_t           ones_line;
  logic            nand_job_valid;
  logic            nand_job_ready;
  load_job_t       nand_job;
  logic            miss_idle;
  logic            load_idle;

  // Spare owned handles
  aqf_fifo #(
      .T    (handle_t),
      .Depth(2)
  ) u_pool (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (own_valid_i && init_done_i),
      .in_ready_o (pool_push_ready),
      .in_data_i  (own_handle_i),
      .out_valid_o(pool_valid),
      .out_ready_i(miss_handle_take || wb_handle_take_i),
      .out_data_o (handle_o),
      .count_o    (pool_count)
  );

  // A write-back takes only the second spare, because a load that found the
  // pool empty would wait for the allocator and GC to stop asking
  assign own_ready_o       = init_done_i && pool_push_ready;
  assign own_load_take_o   = miss_handle_take;
  assign wb_handle_valid_o = (pool_count == 2'd2) && !miss_handle_want && own_wb_ok_i;

  // Directory and NAND reads
  aqf_mapc_miss u_miss (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .miss_valid_i    (miss_valid_i),
      .miss_ready_o    (miss_ready_o),
      .miss_i          (miss_i),
      .dir_read_valid_o(dir_read_valid_o),
      .dir_read_ready_i(dir_read_ready_i),
      .dir_read_page_o (dir_read_page_o),
      .dir_read_data_i (dir_read_data_i),
      .handle_valid_i  (pool_valid),
      .handle_want_o   (miss_handle_want),
      .handle_take_o   (miss_handle_take),
      .handle_i        (handle_o),
      .die_req_valid_o (die_req_valid_o),
      .die_req_ready_i (die_req_ready_i),
      .die_req_o       (die_req_o),
      .ones_valid_o    (ones_valid),
      .ones_ready_i    (ones_ready),
      .ones_line_o     (ones_line),
      .idle_o          (miss_idle)
  );

  // Loads between their directory read and their NAND read in the die queue
  aqf_mapc_fence u_fence (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (dir_read_valid_o && dir_read_ready_i),
      .end_i    (die_req_sent_i || (ones_valid && ones_ready)),
      .flip_i   (fence_flip_i),
      .drained_o(fence_drained_o)
  );

  // Completions of segment reads
  assign die_cpl_ready_o = init_done_i && !die_cpl_hold_i &&
                           ((die_cpl_i.ctx[DieCtxKind] == DieCtxWb) || nand_job_ready);
  assign nand_job_valid = die_cpl_valid_i && die_cpl_ready_o &&
                      (die_cpl_i.ctx[DieCtxKind] == DieCtxMiss);
  assign nand_job.line = die_cpl_i.ctx[LineWidth-1:0];
  assign nand_job.handle = die_cpl_i.ctx[DieCtxHandle+:HandleWidth];

  // Buffer reads into the segment RAM
  aqf_mapc_load u_load (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ones_valid_i(ones_valid),
      .ones_ready_o(ones_ready),
      .ones_line_i (ones_line),
      .nand_valid_i(nand_job_valid),
      .nand_ready_o(nand_job_ready),
      .nand_i      (nand_job),
      .cmd_valid_o (cmd_valid_o),
      .cmd_ready_i (cmd_ready_i),
      .cmd_o       (cmd_o),
      .rsp_valid_i (rsp_valid_i && init_done_i),
      .rsp_data_i  (rsp_data_i),
      .wr_valid_o  (wr_valid_o),
      .wr_ready_i  (wr_ready_i),
      .wr_addr_o   (wr_addr_o),
      .wr_data_o   (wr_data_o),
      .fill_valid_o(fill_valid_o),
      .fill_line_o (fill_line_o),
      .idle_o      (load_idle)
  );

  assign idle_o = miss_idle && load_idle;

  // The rest of a completion goes to the write-back
  logic unused_cpl;
  assign unused_cpl = ^{die_cpl_i.cls, die_cpl_i.die, die_cpl_i.status, die_cpl_i.fail_planes,
                        die_cpl_i.lpn, die_cpl_i.seq, die_cpl_i.ctx, die_cpl_i.block,
                        die_cpl_i.page};

  `AQF_ASSERT(handle_taken_once, !(miss_handle_take && wb_handle_take_i), clk_i, rst_ni)
  `AQF_ASSERT(wb_take_when_offered, !wb_handle_take_i || wb_handle_valid_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(die_cpl_ready_known, die_cpl_ready_o, clk_i, rst_ni)

endmodule
