// Entry access of the map engine /C. Every operation that proceeds reads its
// 32-byte word from the segment's buffer handle, and the answers come back in
// command order. Stage 1 picks the entry and compares the LPN with a table of
// recent writes, stage 2 takes the newest value, applies the operation and
// issues the masked word write. A write still in the buffer command stream
// when a later read of the same word was issued is seen through that table.

`include "aqf_assert.svh"

module aqf_mapc_exec
  import aqf_pkg::*;
  import aqf_mapc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Operations from the tag stage
    input logic     exec_valid_i,
    input exec_op_t exec_i,

    // Buffer reads and writes
    output logic                        read_cmd_valid_o,
    input  logic                        read_cmd_ready_i,
    output buf_cmd_t                    read_cmd_o,
    output logic                        write_cmd_valid_o,
    input  logic                        write_cmd_ready_i,
    output buf_cmd_t                    write_cmd_o,
    input  logic                        rsp_valid_i,
    output logic                        rsp_ready_o,
    input  logic     [BufDataWidth-1:0] rsp_data_i,

    // Results, changes and line bookkeeping
    output logic                        result_valid_o,
    output logic        [PortWidth-1:0] result_port_o,
    output map_rsp_t                    result_o,
    output logic                        change_valid_o,
    output map_change_t                 change_o,
    output logic                        done_valid_o,
    output line_t                       done_line_o,
    output logic                        done_write_o,
    output logic                        done_write_op_o,
    output logic                        idle_o
);

  localparam int unsigned WriteDepth = 8;
  localparam int unsigned WriteCountWidth = $clog2(WriteDepth + 1);
  localparam int unsigned ForwardWidth = $clog2(ForwardDepth);

  function automatic logic [BufCtxWidth-1:0] map_ctx(logic copy);
    logic [BufCtxWidth-1:0] ctx;
    ctx = '0;
    ctx[BufCtxWidth-1:BufCtxWidth-2] = BufOwnerMap;
    ctx[BufCtxCopy] = copy;
    return ctx;
  endfunction

  // Operations waiting for their word, and their read commands
  logic                              pending_ready;
  logic                              pending_valid;
  exec_op_t                          pending;
  logic                              read_push_ready;
  buf_cmd_t                          read_cmd;
  logic     [   WriteCountWidth-1:0] write_count;
  logic                              write_push_ready;
  buf_cmd_t                          write_cmd;
  logic                              write_push;
  logic     [$clog2(Inflight+1)-1:0] pending_count;

  always_comb begin
    read_cmd        = '0;
    read_cmd.op     = BufRead;
    read_cmd.handle = exec_i.handle;
    read_cmd.word   = BufWordWidth'(exec_i.lpn[EntryWidth-1:WordEntryWidth]);
    read_cmd.ctx    = map_ctx(1'b0);
  end

  aqf_fifo #(
      .T    (exec_op_t),
      .Depth(Inflight)
  ) u_pending (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (exec_valid_i),
      .in_ready_o (pending_ready),
      .in_data_i  (exec_i),
      .out_valid_o(pending_valid),
      .out_ready_i(rsp_valid_i && rsp_ready_o),
      .out_data_o (pending),
      .count_o    (pending_count)
  );

  aqf_fifo #(
      .T    (buf_cmd_t),
      .Depth(Inflight)
  ) u_reads (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (exec_valid_i),
      .in_ready_o (read_push_ready),
      .in_data_i  (read_cmd),
      .out_valid_o(read_cmd_valid_o),
      .out_ready_i(read_cmd_ready_i),
      .out_data_o (read_cmd_o),
      .count_o    ()
  );

  // An answer is taken only when its write and the two ahead of it fit
  assign rsp_ready_o = pending_valid && (write_count <= WriteCountWidth'(WriteDepth - 3));

  // Table of recent writes
  logic       [  ForwardDepth-1:0] fwd_valid_q;
  lpn_t                            fwd_lpn_q   [ForwardDepth];
  map_entry_t                      fwd_entry_q [ForwardDepth];
  logic       [  ForwardWidth-1:0] fwd_ptr_q;

  // Stage 1
  logic                            s1_valid_q;
  exec_op_t                        s1_q;
  map_entry_t                      s1_entry_q;
  logic       [  ForwardDepth-1:0] s1_match_q;
  logic       [  ForwardDepth-1:0] match;
  logic       [WordEntryWidth-1:0] word_entry;

  assign word_entry = pending.lpn[WordEntryWidth-1:0];

  always_comb begin
    for (int unsigned index = 0; index < ForwardDepth; index++) begin
      match[index] = fwd_valid_q[index] && (fwd_lpn_q[index] == pending.lpn);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_q       <= '0;
      s1_entry_q <= '0;
      s1_match_q <= '0;
    end else begin
      s1_valid_q <= rsp_valid_i && rsp_ready_o;
      if (rsp_valid_i && rsp_ready_o) begin
        s1_q       <= pending;
        s1_entry_q <= rsp_data_i[word_entry*MapEntryWidth+:MapEntryWidth];
        s1_match_q <= match;
      end
    end
  end

  // Stage 2. The write pushed last cycle is not in the stage 1 match, and
  // its slot may have held an older write that did match.
  logic                          last_valid_q;
  lpn_t                          last_lpn_q;
  map_entry_t                    last_entry_q;
  logic       [ForwardWidth-1:0] last_ptr_q;
  logic       [ForwardDepth-1:0] last_slot;
  logic       [ForwardDepth-1:0] s2_match;
  logic                          last_same;
  map_entry_t                    forwarded;
  map_entry_t                    old_entry;
  logic                          applied;

  always_comb begin
    last_slot = '0;
    last_slot[last_ptr_q] = last_valid_q;
  end

  assign last_same = last_valid_q && (last_lpn_q == s1_q.lpn);
  assign s2_match  = s1_match_q & ~last_slot;

  always_comb begin
    forwarded = '0;
    for (int unsigned index = 0; index < ForwardDepth; index++) begin
      if (s2_match[index]) begin
        forwarded = forwarded | fwd_entry_q[index];
      end
    end
  end

  always_comb begin
    if (last_same) begin
      old_entry = last_entry_q;
    end else if (|s2_match) begin
      old_entry = forwarded;
    end else begin
      old_entry = s1_entry_q;
    end
  end

  always_comb begin
    unique case (s1_q.op)
      MapUpdate: applied = 1'b1;
      MapCas:    applied = (old_entry == s1_q.expected);
      default:   applied = 1'b0;
    endcase
  end

  assign write_push = s1_valid_q && applied;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_valid_q  <= '0;
      fwd_ptr_q    <= '0;
      last_valid_q <= 1'b0;
      last_lpn_q   <= '0;
      last_entry_q <= '0;
      last_ptr_q   <= '0;
      for (int unsigned index = 0; index < ForwardDepth; index++) begin
        fwd_lpn_q[index]   <= '0;
        fwd_entry_q[index] <= '0;
      end
    end else if (clear_i) begin
      fwd_valid_q  <= '0;
      last_valid_q <= 1'b0;
    end else begin
      last_valid_q <= write_push;
      if (write_push) begin
        fwd_valid_q            <= fwd_valid_q & ~s1_match_q & ~(last_same ? last_slot : '0);
        fwd_valid_q[fwd_ptr_q] <= 1'b1;
        fwd_lpn_q[fwd_ptr_q]   <= s1_q.lpn;
        fwd_entry_q[fwd_ptr_q] <= s1_q.new_entry;
        fwd_ptr_q              <= fwd_ptr_q + 1'b1;
        last_lpn_q             <= s1_q.lpn;
        last_entry_q           <= s1_q.new_entry;
        last_ptr_q             <= fwd_ptr_q;
      end
    end
  end

  // Masked word write
  always_comb begin
    write_cmd = '0;
    write_cmd.op = BufWrite;
    write_cmd.handle = s1_q.handle;
    write_cmd.word = BufWordWidth'(s1_q.lpn[EntryWidth-1:WordEntryWidth]);
    write_cmd.mask = BufMaskWidth'(4'hF) << (4 * s1_q.lpn[WordEntryWidth-1:0]);
    write_cmd.data   = BufDataWidth'(s1_q.new_entry) << (MapEntryWidth * s1_q.lpn[WordEntryWidth-1:0]);
    write_cmd.ctx = map_ctx(1'b0);
  end

  aqf_fifo #(
      .T    (buf_cmd_t),
      .Depth(WriteDepth)
  ) u_writes (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (write_push),
      .in_ready_o (write_push_ready),
      .in_data_i  (write_cmd),
      .out_valid_o(write_cmd_valid_o),
      .out_ready_i(write_cmd_ready_i),
      .out_data_o (write_cmd_o),
      .count_o    (write_count)
  );

  // Results
  assign result_valid_o = s1_valid_q;
  assign result_port_o = s1_q.port;
  assign result_o.ctx = s1_q.ctx;
  assign result_o.lpn = s1_q.lpn;
  assign result_o.old_entry = old_entry;
  assign result_o.applied = applied;
  assign change_valid_o = write_push;
  assign change_o.old_entry = old_entry;
  assign change_o.new_entry = s1_q.new_entry;
  assign done_valid_o = s1_valid_q;
  assign done_line_o = s1_q.line;
  assign done_write_o = applied;
  assign done_write_op_o = s1_valid_q && (s1_q.op != MapLookup);

  assign idle_o = !pending_valid && !s1_valid_q && !write_cmd_valid_o && !read_cmd_valid_o;

  `AQF_ASSERT_NEVER_FULL_PUSH(pending_push, exec_valid_i, !pending_ready, clk_i, rst_ni)
  `AQF_ASSERT_NEVER_FULL_PUSH(read_push, exec_valid_i, !read_push_ready, clk_i, rst_ni)
  `AQF_ASSERT_NEVER_FULL_PUSH(write_push_full, write_push, !write_push_ready, clk_i, rst_ni)
  `AQF_ASSERT(forward_one_match, $onehot0(s2_match), clk_i, rst_ni)
  `AQF_ASSERT(pending_bound, pending_count <= Inflight, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(result_valid_known, result_valid_o, clk_i, rst_ni)

endmodule
