// Unit store of one channel. The units of the channel's program slots sit in
// one one-port RAM. The die scheduler's beat reads always win the port,
// because their data is due two cycles after the request. Placement writes
// (through a small queue), copies, releases and re-issue reads take turns in
// the other cycles from one registered port stage, and a copy checks the
// write queue first. Every access passes a register at the macro inputs, so
// all of them see the RAM in the order they won the port.

`include "aqf_assert.svh"

module aqf_alloc_store
  import aqf_pkg::*;
  import aqf_alloc_pkg::*;
(
    input logic    clk_i,
    input logic    rst_ni,
    input handle_t pad_handle_i,

    // Die scheduler beat reads
    input  logic          ds_en_i,
    input  store_addr_t   ds_addr_i,
    output pending_unit_t ds_data_o,

    // Placement writes
    input  logic                         wr_valid_i,
    input  store_addr_t                  wr_addr_i,
    input  store_entry_t                 wr_data_i,
    output logic                         wr_room_o,
    output logic         [PoolSlots-1:0] wr_slots_o,

    // Copies decided by lookups
    input  logic      copy_valid_i,
    output logic      copy_room_o,
    input  copy_job_t copy_i,

    // Release jobs of freed slots
    input  logic         release_valid_i,
    output logic         release_room_o,
    input  release_job_t release_i,
    output logic         release_done_o,
    output pool_slot_t   release_done_slot_o,

    // Re-issue reads
    input  logic         re_valid_i,
    output logic         re_ready_o,
    input  store_addr_t  re_addr_i,
    output logic         re_data_valid_o,
    output store_entry_t re_data_o,

    // Copy and release commands
    output logic          out_valid_o,
    input  logic          out_ready_i,
    output store_result_t out_o,

    output logic busy_o
);

  localparam int unsigned WriteDepth = 4;
  localparam int unsigned WritePtrWidth = $clog2(WriteDepth);
  localparam int unsigned JobDepth = 4;
  localparam int unsigned ResultDepth = 5;
  localparam int unsigned JobCountWidth = $clog2(JobDepth + 1);
  localparam int unsigned ResultCountWidth = $clog2(ResultDepth + 1);

  typedef enum logic [1:0] {
    OpWrite,
    OpCopy,
    OpRelease,
    OpReissue
  } op_e;

  typedef struct packed {
    op_e          kind;
    store_addr_t  addr;
    store_entry_t data;
    logic         forward;
    host_dest_t   dest;
    logic         skip;
    logic         last;
    logic         map;
  } op_t;

  typedef struct packed {
    store_addr_t  addr;
    store_entry_t data;
  } write_t;

  // Write queue, in flops so that copies can search it
  write_t                     wq_q       [WriteDepth];
  logic   [   WriteDepth-1:0] wq_valid_q;
  logic   [WritePtrWidth-1:0] wq_head_q;
  logic   [WritePtrWidth-1:0] wq_tail_q;
  logic   [  WritePtrWidth:0] wq_count_q;
  logic                       wq_pop;

  assign wr_room_o = (wq_count_q <= (WritePtrWidth + 1)'(WriteDepth - 2));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wq_valid_q <= '0;
      wq_head_q  <= '0;
      wq_tail_q  <= '0;
      wq_count_q <= '0;
      for (int unsigned i = 0; i < WriteDepth; i++) begin
        wq_q[i] <= '0;
      end
    end else begin
      if (wr_valid_i) begin
        wq_q[wq_tail_q]       <= '{addr: wr_addr_i, data: wr_data_i};
        wq_valid_q[wq_tail_q] <= 1'b1;
        wq_tail_q             <= wq_tail_q + 1'b1;
      end
      if (wq_pop) begin
        wq_valid_q[wq_head_q] <= 1'b0;
        wq_head_q             <= wq_head_q + 1'b1;
      end
      wq_count_q <= wq_count_q + (WritePtrWidth + 1)'(wr_valid_i) - (WritePtrWidth + 1)'(wq_pop);
    end
  end

  // Copy jobs
  logic                          copy_valid;
  logic                          copy_pop;
  copy_job_t                     copy_head;
  logic                          copy_push_ready;
  logic      [JobCountWidth-1:0] copy_count;

  aqf_fifo #(
      .T    (copy_job_t),
      .Depth(JobDepth)
  ) u_copy_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (copy_valid_i),
      .in_ready_o (copy_push_ready),
      .in_data_i  (copy_i),
      .out_valid_o(copy_valid),
      .out_ready_i(copy_pop),
      .out_data_o (copy_head),
      .count_o    (copy_count)
  );

  assign copy_room_o = (copy_count < JobCountWidth'(JobDepth));

  // Release jobs
  logic                release_valid;
  logic                release_pop;
  release_job_t        release_head;
  logic                release_push_ready;
  program_unit_t       release_index_q;
  logic          [2:0] release_rank_q;
  logic                release_last;

  aqf_fifo #(
      .T    (release_job_t),
      .Depth(JobDepth)
  ) u_release_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (release_valid_i),
      .in_ready_o (release_push_ready),
      .in_data_i  (release_i),
      .out_valid_o(release_valid),
      .out_ready_i(release_pop),
      .out_data_o (release_head),
      /* verilator lint_off PINCONNECTEMPTY */
      // The push side checks the ready
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign release_room_o = release_push_ready;
  assign release_last   = (count_t'(release_index_q) + 1'b1) == release_head.count;

  // Port stage
  logic                        port_valid_q;
  op_t                         port_q;
  logic                        port_go;
  logic                        port_load;
  logic                        read_room;
  logic [ResultCountWidth-1:0] result_count;
  logic                        mem_valid_q;
  op_t                         mem_q;
  logic                        rd_valid_q;
  op_t                         rd_q;
  logic                        want_write;
  logic                        want_read;
  logic                        want_reissue;
  logic [                 1:0] turn_q;
  logic                        pick_write;
  logic                        pick_read;
  logic                        pick_reissue;
  op_t                         pick_op;

  assign port_go = port_valid_q && !ds_en_i;
  assign port_load = !port_valid_q || port_go;
  assign read_room = (32'(result_count) + 32'(port_valid_q && (port_q.kind != OpWrite)) +
                      32'(mem_valid_q) + 32'(rd_valid_q)) < ResultDepth;

  // Release turn. A release job first waits for the copies queued when it
  // reached the head, because every copy of its handles was decided before
  // its slot left the lookups. Later copies cannot name its slot, so from
  // then on the job and the copies take the buffer reads in turn, and a
  // stream of copy hits cannot hold releases back.
  logic                     release_armed_q;
  logic [JobCountWidth-1:0] release_wait_q;
  logic                     release_turn_q;
  logic                     release_free;
  logic                     read_release;
  logic [JobCountWidth-1:0] copy_count_next;

  assign copy_count_next = copy_count + JobCountWidth'(copy_valid_i && copy_push_ready) -
                           JobCountWidth'(copy_pop);
  assign release_free = release_armed_q && (release_wait_q == '0);
  assign read_release = release_valid && (!copy_valid || (release_free && release_turn_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_armed_q <= 1'b0;
      release_wait_q  <= '0;
      release_turn_q  <= 1'b1;
    end else begin
      if (release_pop) begin
        release_armed_q <= 1'b0;
      end else if (release_valid && !release_armed_q) begin
        release_armed_q <= 1'b1;
        release_wait_q  <= copy_count_next;
      end else if (copy_pop && (release_wait_q != '0)) begin
        release_wait_q <= release_wait_q - 1'b1;
      end
      if (pick_read && copy_valid && release_valid && release_free) begin
        release_turn_q <= !read_release;
      end
    end
  end

  assign want_write = (wq_count_q != '0);
  assign want_read = (copy_valid || release_valid) && read_room;
  assign want_reissue = re_valid_i;

  // Round robin over writes, buffer reads and re-issue reads
  always_comb begin
    pick_write   = 1'b0;
    pick_read    = 1'b0;
    pick_reissue = 1'b0;
    unique case (turn_q)
      2'd0: begin
        if (want_write) pick_write = 1'b1;
        else if (want_read) pick_read = 1'b1;
        else if (want_reissue) pick_reissue = 1'b1;
      end
      2'd1: begin
        if (want_read) pick_read = 1'b1;
        else if (want_reissue) pick_reissue = 1'b1;
        else if (want_write) pick_write = 1'b1;
      end
      default: begin
        if (want_reissue) pick_reissue = 1'b1;
        else if (want_write) pick_write = 1'b1;
        else if (want_read) pick_read = 1'b1;
      end
    endcase
    if (!port_load) begin
      pick_write   = 1'b0;
      pick_read    = 1'b0;
      pick_reissue = 1'b0;
    end
  end

  assign wq_pop = pick_write;
  assign copy_pop = pick_read && !read_release;
  assign release_pop = pick_read && read_release && release_last;
  assign re_ready_o = pick_reissue;

  // A copy of a unit still in the write queue takes its data from there
  logic         copy_hit;
  store_entry_t copy_data;

  always_comb begin
    copy_hit  = 1'b0;
    copy_data = '0;
    for (int unsigned i = 0; i < WriteDepth; i++) begin
      if (wq_valid_q[i] && (wq_q[i].addr.slot == copy_head.slot) &&
          (wq_q[i].addr.beat == copy_head.beat)) begin
        copy_hit  = 1'b1;
        copy_data = wq_q[i].data;
      end
    end
  end

  always_comb begin
    pick_op = '0;
    if (pick_write) begin
      pick_op.kind = OpWrite;
      pick_op.addr = wq_q[wq_head_q].addr;
      pick_op.data = wq_q[wq_head_q].data;
    end else if (pick_read && !read_release) begin
      pick_op.kind    = OpCopy;
      pick_op.addr    = '{slot: copy_head.slot, beat: copy_head.beat};
      pick_op.data    = copy_data;
      pick_op.forward = copy_hit;
      pick_op.dest    = copy_head.dest;
    end else if (pick_read) begin
      pick_op.kind = OpRelease;
      pick_op.addr = '{slot: release_head.slot, beat: release_index_q};
      pick_op.skip = release_head.skip[plane_of_rank(release_head.planes, release_rank_q)];
      pick_op.last = release_last;
      pick_op.map  = release_head.map;
    end else begin
      pick_op.kind = OpReissue;
      pick_op.addr = re_addr_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_valid_q    <= 1'b0;
      port_q          <= '0;
      mem_valid_q     <= 1'b0;
      mem_q           <= '0;
      rd_valid_q      <= 1'b0;
      rd_q            <= '0;
      turn_q          <= '0;
      release_index_q <= '0;
      release_rank_q  <= '0;
    end else begin
      if (port_load) begin
        port_valid_q <= pick_write || pick_read || pick_reissue;
        port_q       <= pick_op;
      end
      if (pick_write || pick_read || pick_reissue) begin
        turn_q <= (turn_q == 2'd2) ? 2'd0 : turn_q + 1'b1;
      end
      mem_valid_q <= port_go && (port_q.kind != OpWrite);
      mem_q       <= port_q;
      rd_valid_q  <= mem_valid_q;
      rd_q        <= mem_q;

      // Release walk: beat, then good plane
      if (pick_read && read_release) begin
        release_index_q <= release_last ? '0 : release_index_q + 1'b1;
        if (release_last) begin
          release_rank_q <= '0;
        end else if (release_index_q[1:0] == 2'd3) begin
          release_rank_q <= (release_rank_q + 1'b1 == plane_count(release_head.planes)) ? '0 :
              release_rank_q + 1'b1;
        end
      end
    end
  end

  // Store RAM inputs
  logic         ram_req;
  logic         ram_we;
  store_addr_t  ram_addr;
  logic         ram_req_q;
  logic         ram_we_q;
  store_addr_t  ram_addr_q;
  store_entry_t ram_wdata_q;
  store_entry_t ram_rdata;

  assign ram_req  = ds_en_i || (port_go && !port_q.forward);
  assign ram_we   = !ds_en_i && port_go && (port_q.kind == OpWrite);
  assign ram_addr = ds_en_i ? ds_addr_i : port_q.addr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_req_q <= 1'b0;
      ram_we_q  <= 1'b0;
    end else begin
      ram_req_q <= ram_req;
      ram_we_q  <= ram_we;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ram_req) begin
      ram_addr_q  <= ram_addr;
      ram_wdata_q <= port_q.data;
    end
  end

  aqf_ram_1p #(
      .Depth(StoreDepth),
      .Width($bits(store_entry_t))
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req_q),
      .we_i   (ram_we_q),
      .addr_i (ram_addr_q),
      .wdata_i(ram_wdata_q),
      .rdata_o(ram_rdata)
  );

  assign ds_data_o = ram_rdata.unit;

  // Read results
  store_entry_t  rd_data;
  logic          result_push;
  logic          result_push_ready;
  store_result_t result_in;

  assign rd_data = rd_q.forward ? rd_q.data : ram_rdata;

  // The pad handle is shared by every pad unit and is never released. Beats
  // on the failed planes of a failed program moved on with their units.
  assign result_push = rd_valid_q && ((rd_q.kind == OpCopy) ||
      ((rd_q.kind == OpRelease) && (rd_data.unit.handle != pad_handle_i) && !rd_q.skip));

  always_comb begin
    result_in        = '0;
    result_in.op     = (rd_q.kind == OpCopy) ? BufCopy : BufRelease;
    result_in.handle = rd_data.unit.handle;
    result_in.dest   = (rd_q.kind == OpCopy) ? rd_q.dest : '0;
    result_in.owned  = (rd_q.kind == OpRelease) && rd_data.owned;
    result_in.map    = (rd_q.kind == OpRelease) && rd_q.map;
  end

  aqf_fifo #(
      .T    (store_result_t),
      .Depth(ResultDepth)
  ) u_result_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (result_push),
      .in_ready_o (result_push_ready),
      .in_data_i  (result_in),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_o),
      .count_o    (result_count)
  );

  assign release_done_o      = rd_valid_q && (rd_q.kind == OpRelease) && rd_q.last;
  assign release_done_slot_o = rd_q.addr.slot;
  assign re_data_valid_o     = rd_valid_q && (rd_q.kind == OpReissue);
  assign re_data_o           = rd_data;

  // Slots with writes not yet in the RAM
  always_comb begin
    wr_slots_o = '0;
    for (int unsigned i = 0; i < WriteDepth; i++) begin
      if (wq_valid_q[i]) begin
        wr_slots_o[wq_q[i].addr.slot] = 1'b1;
      end
    end
    if (port_valid_q && (port_q.kind == OpWrite)) begin
      wr_slots_o[port_q.addr.slot] = 1'b1;
    end
  end

  assign busy_o = (wq_count_q != '0) || copy_valid || release_valid || port_valid_q ||
                  mem_valid_q || rd_valid_q || out_valid_o;

  `AQF_ASSERT_HANDSHAKE(store_out, out_valid_o, out_ready_i, out_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(store_out_valid_known, out_valid_o, clk_i, rst_ni)
  `AQF_ASSERT_NEVER_FULL_PUSH(store_write_full, wr_valid_i,
                              wq_count_q == (WritePtrWidth + 1)'(WriteDepth), clk_i, rst_ni)
  `AQF_ASSERT_NEVER_FULL_PUSH(store_copy_full, copy_valid_i, !copy_push_ready, clk_i, rst_ni)
  `AQF_ASSERT_NEVER_FULL_PUSH(store_release_full, release_valid_i, !release_push_ready, clk_i,
                              rst_ni)
  `AQF_ASSERT_NEVER_FULL_PUSH(store_result_full, result_push, !result_push_ready, clk_i, rst_ni)
  `AQF_ASSERT(store_release_wait, release_armed_q |-> (release_wait_q <= copy_count), clk_i, rst_ni)
  `AQF_ASSERT(store_release_turn,
              (pick_read && copy_valid && release_free && !release_turn_q) |-> copy_pop, clk_i,
              rst_ni)
  `AQF_ASSERT(store_release_count, release_valid |-> (release_head.count != '0), clk_i, rst_ni)
  // The die scheduler reads only programs whose writes have all landed
  `AQF_ASSERT(store_ds_after_writes, ds_en_i |-> !wr_slots_o[ds_addr_i.slot], clk_i, rst_ni)

endmodule
