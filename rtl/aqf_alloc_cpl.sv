// Buffer command side of the write allocator. A copy of every pending unit's
// handle sits in one RAM, which a single reader walks for copies decided by
// lookups and for the releases of passed programs, copies first. Read
// results and summary writes then merge into the allocator's one ordered
// buffer command stream.

`include "aqf_assert.svh"

module aqf_alloc_cpl
  import aqf_pkg::*;
#(
    localparam int unsigned SlotAddrWidth   = StreamWidth + DieWidth + PendingSlotWidth,
    localparam int unsigned ShadowAddrWidth = SlotAddrWidth + ProgramUnitWidth
) (
    input logic    clk_i,
    input logic    rst_ni,
    input handle_t pad_handle_i,

    output logic init_done_o,

    // Handle copies written by placement, ahead of any read
    input logic                          handle_wr_valid_i,
    input logic    [ShadowAddrWidth-1:0] handle_wr_addr_i,
    input handle_t                       handle_wr_i,

    // Copies decided by lookups
    input  logic                             copy_valid_i,
    output logic                             copy_ready_o,
    input  logic       [ShadowAddrWidth-1:0] copy_addr_i,
    input  host_dest_t                       copy_dest_i,

    // Release jobs of passed programs
    input  logic                            release_valid_i,
    output logic                            release_ready_o,
    input  logic        [SlotAddrWidth-1:0] release_slot_i,
    input  count_t                          release_count_i,
    input  plane_mask_t                     release_planes_i,
    input  plane_mask_t                     release_skip_i,
    output logic                            release_done_o,
    output logic        [SlotAddrWidth-1:0] release_done_slot_o,

    // Summary writes
    input  logic           write_valid_i,
    input  buf_cmd_t       write_i,
    output logic     [3:0] write_count_o,
    output logic     [7:0] writes_pushed_o,
    output logic     [7:0] writes_done_o,

    // Buffer command stream
    output logic     buf_cmd_valid_o,
    input  logic     buf_cmd_ready_i,
    output buf_cmd_t buf_cmd_o,

    output logic busy_o
);

  localparam int unsigned ShadowDepth = 1 << ShadowAddrWidth;
  localparam int unsigned WriteDepth = 8;
  localparam int unsigned ResultDepth = 4;

  // Sweep
  logic [ShadowAddrWidth-1:0] sweep_q;
  logic                       sweeping_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q    <= '0;
      sweeping_q <= 1'b1;
    end else if (sweeping_q) begin
      sweep_q <= sweep_q + 1'b1;
      if (sweep_q == ShadowAddrWidth'(ShadowDepth - 1)) begin
        sweeping_q <= 1'b0;
      end
    end
  end

  assign init_done_o = !sweeping_q;

  // Plane of the rank-th good plane in a mask
  function automatic plane_t plane_of_rank(plane_mask_t mask, logic [2:0] rank);
    logic   [2:0] seen;
    plane_t       found;
    seen  = '0;
    found = '0;
    for (int unsigned plane = 0; plane < Planes; plane++) begin
      if (mask[plane]) begin
        if (seen == rank) begin
          found = plane_t'(plane);
        end
        seen = seen + 1'b1;
      end
    end
    return found;
  endfunction

  function automatic logic [2:0] plane_count(plane_mask_t mask);
    logic [2:0] total;
    total = '0;
    for (int unsigned plane = 0; plane < Planes; plane++) begin
      total = total + 3'(mask[plane]);
    end
    return total;
  endfunction

  // Reader: placement writes win the port, then copies, then releases
  logic                                port_free;
  logic                                read_room;
  logic                                read_copy;
  logic                                read_release;
  logic                                read_valid_q;
  logic                                read_copy_q;
  host_dest_t                          read_dest_q;
  program_unit_t                       release_index_q;
  logic                                release_last;
  logic          [                2:0] release_rank_q;
  logic                                release_skip;
  logic                                read_skip_q;
  logic          [ShadowAddrWidth-1:0] ram_addr;
  handle_t                             ram_rdata;
  logic          [                2:0] result_count;
  logic                                result_push;
  logic                                result_push_ready;
  buf_cmd_t                            result_cmd;

  assign port_free           = !sweeping_q && !handle_wr_valid_i;
  assign read_room           = (32'(result_count) + 32'(read_valid_q)) < ResultDepth;
  assign read_copy           = port_free && read_room && copy_valid_i;
  assign read_release        = port_free && read_room && !copy_valid_i && release_valid_i;
  assign release_last        = (count_t'(release_index_q) + 1'b1) == release_count_i;
  assign release_skip        = release_skip_i[plane_of_rank(release_planes_i, release_rank_q)];

  assign copy_ready_o        = read_copy;
  assign release_ready_o     = read_release && release_last;
  assign release_done_o      = release_ready_o;
  assign release_done_slot_o = release_slot_i;

  always_comb begin
    if (sweeping_q) begin
      ram_addr = sweep_q;
    end else if (handle_wr_valid_i) begin
      ram_addr = handle_wr_addr_i;
    end else if (read_copy) begin
      ram_addr = copy_addr_i;
    end else begin
      ram_addr = {release_slot_i, release_index_q};
    end
  end

  aqf_ram_1p #(
      .Depth(ShadowDepth),
      .Width(HandleWidth)
  ) u_handles (
      .clk_i  (clk_i),
      .req_i  (sweeping_q || handle_wr_valid_i || read_copy || read_release),
      .we_i   (sweeping_q || handle_wr_valid_i),
      .addr_i (ram_addr),
      .wdata_i(sweeping_q ? '0 : handle_wr_i),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q    <= 1'b0;
      read_copy_q     <= 1'b0;
      read_dest_q     <= '0;
      release_index_q <= '0;
      release_rank_q  <= '0;
      read_skip_q     <= 1'b0;
    end else begin
      read_valid_q <= read_copy || read_release;
      read_copy_q  <= read_copy;
      read_dest_q  <= copy_dest_i;
      read_skip_q  <= read_release && release_skip;
      if (read_release) begin
        release_index_q <= release_last ? '0 : release_index_q + 1'b1;
        if (release_last) begin
          release_rank_q <= '0;
        end else if (release_index_q[1:0] == 2'd3) begin
          release_rank_q <= (release_rank_q + 1'b1 == plane_count(release_planes_i)) ? '0 :
              release_rank_q + 1'b1;
        end
      end
    end
  end

  // The pad handle is shared by every pad unit and is never released. Beats on
  // the failed planes of a failed program moved on with their units.
  assign result_push = read_valid_q && (read_copy_q || ((ram_rdata != pad_handle_i) && !read_skip_q));

  always_comb begin
    result_cmd        = '0;
    result_cmd.op     = read_copy_q ? BufCopy : BufRelease;
    result_cmd.handle = ram_rdata;
    result_cmd.dest   = read_copy_q ? read_dest_q : '0;
    result_cmd.ctx    = {BufOwnerAlloc, 6'd0};
  end

  logic     result_valid;
  logic     result_ready;
  buf_cmd_t result_out;

  aqf_fifo #(
      .T    (buf_cmd_t),
      .Depth(ResultDepth)
  ) u_result_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (result_push),
      .in_ready_o (result_push_ready),
      .in_data_i  (result_cmd),
      .out_valid_o(result_valid),
      .out_ready_i(result_ready),
      .out_data_o (result_out),
      .count_o    (result_count)
  );

  // Summary writes
  logic     write_valid;
  logic     write_ready;
  buf_cmd_t write_out;
  logic     write_push_ready;

  aqf_fifo #(
      .T    (buf_cmd_t),
      .Depth(WriteDepth)
  ) u_write_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (write_valid_i),
      .in_ready_o (write_push_ready),
      .in_data_i  (write_i),
      .out_valid_o(write_valid),
      .out_ready_i(write_ready),
      .out_data_o (write_out),
      .count_o    (write_count_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writes_pushed_o <= '0;
      writes_done_o   <= '0;
    end else begin
      if (write_valid_i) begin
        writes_pushed_o <= writes_pushed_o + 1'b1;
      end
      if (write_valid && write_ready) begin
        writes_done_o <= writes_done_o + 1'b1;
      end
    end
  end

  // Merge into one stream
  logic     [1:0] merge_valid;
  logic     [1:0] merge_ready;
  buf_cmd_t       merge_data  [2];

  assign merge_valid   = {write_valid, result_valid};
  assign merge_data[0] = result_out;
  assign merge_data[1] = write_out;
  assign result_ready  = merge_ready[0];
  assign write_ready   = merge_ready[1];

  aqf_rr_arb #(
      .T     (buf_cmd_t),
      .Inputs(2)
  ) u_merge (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (merge_valid),
      .in_ready_o (merge_ready),
      .in_data_i  (merge_data),
      .out_valid_o(buf_cmd_valid_o),
      .out_ready_i(buf_cmd_ready_i),
      .out_data_o (buf_cmd_o),
      /* verilator lint_off PINCONNECTEMPTY */
      // Requester index not needed
      .out_index_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign busy_o = read_valid_q || result_valid || write_valid || release_valid_i || copy_valid_i;

  `AQF_ASSERT_HANDSHAKE(cpl_buf_cmd, buf_cmd_valid_o, buf_cmd_ready_i, buf_cmd_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(cpl_buf_cmd_valid_known, buf_cmd_valid_o, clk_i, rst_ni)
  `AQF_ASSERT_NEVER_FULL_PUSH(cpl_result_full, result_push, !result_push_ready, clk_i, rst_ni)
  `AQF_ASSERT_NEVER_FULL_PUSH(cpl_write_full, write_valid_i, !write_push_ready, clk_i, rst_ni)
  `AQF_ASSERT(cpl_write_during_sweep, sweeping_q |-> !handle_wr_valid_i, clk_i, rst_ni)
  `AQF_ASSERT(cpl_release_count, release_valid_i |-> release_count_i != '0, clk_i, rst_ni)

endmodule
