// Buffer manager model: owned handles, buffer commands and responses

module aqf_buffer_model
  import aqf_pkg::*;
  import aqf_tb_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    output logic     alloc_valid_o,
    input  logic     alloc_ready_i,
    output handle_t  alloc_handle_o,
    input  logic     cmd_valid_i,
    output logic     cmd_ready_o,
    input  buf_cmd_t cmd_i,
    output logic     rsp_valid_o,
    input  logic     rsp_ready_i,
    output buf_rsp_t rsp_o
);

  int stall_percent;
  int min_delay = 2;
  int max_delay = 20;
  bit offer_owned = 1;

  // With +owned_stale every owned handle is offered holding random words, as
  // a buffer manager's recycled handle would, instead of its token pattern
  bit owned_stale;

  // /C map shares: a load per segment cache line, four write-back contexts
  // with the map programs filling and queued, and the engine's stock
  localparam int CMapOwnedHandles =
      VariantC ? SegmentSets * SegmentWays + 16 + (2 * Dies + 1) * UnitsPerProgram + 2 : 0;

  // Owned pool, kept apart from the write handles. The default covers two
  // superblocks' summaries per stream, the GC slots with the GC programs
  // filling and queued, the walker's summary handles (one per die, at least
  // four) and two spare handles.
  localparam int DefaultOwnedHandles = Streams * 2 * BlocksPerSuperblock * SummaryHandles +
      RelocationSlots + (2 * Dies + 1) * UnitsPerProgram + ((Dies > 4) ? Dies : 4) + 2 +
      (VariantC ? 4 : 0) + CMapOwnedHandles;
  int owned_size = -1;
  bit owned_origin[int];
  int owned_free[$];
  int owned_taken;
  int owned_released;
  int write_released;

  // Responses in command order
  buf_rsp_t rsp_queue[$];
  longint rsp_due[$];
  longint rsp_token[$];
  bit rsp_shown;
  int offered;
  bit in_reset;

  int releases;
  int copies;
  int zeros;
  int writes;
  int reads;

  initial begin
    alloc_valid_o = 1'b0;
    alloc_handle_o = '0;
    cmd_ready_o = 1'b0;
    rsp_valid_o = 1'b0;
    rsp_o = '0;
    rsp_shown = 0;
    offered = -1;
    in_reset = 0;
    owned_stale = $test$plusargs("owned_stale");
  end

  function automatic void fail(string msg);
    tb_error($sformatf("buffer: %s", msg));
  endfunction

  function automatic int reserve_pad();
    return buffers.reserve_pad();
  endfunction

  function automatic longint token_of(int handle);
    return buffers.token_of(handle);
  endfunction

  function automatic logic [BufDataWidth-1:0] read_word(int handle, int word);
    return buffers.read_word(handle, word);
  endfunction

  // Takes the top owned_size handles out of the write pool, once
  function automatic void split_pools();
    int keep[$];
    int first;
    if (owned_size >= 0 || buffers.size == 0) return;
    if (!$value$plusargs("owned_handles=%d", owned_size)) owned_size = DefaultOwnedHandles;
    // The interface asks for a pool of at least OwnedHandles, so the pool is
    // never cut to fit +handles. When it would take more than half of them,
    // the buffer grows instead and keeps half of +handles for writes.
    if (owned_size > buffers.size / 2) buffers.grow(owned_size - buffers.size / 2);
    first = buffers.size - owned_size;
    foreach (buffers.free_pool[i]) begin
      if (buffers.free_pool[i] < first) keep.push_back(buffers.free_pool[i]);
      else begin
        owned_origin[buffers.free_pool[i]] = 1;
        owned_free.push_back(buffers.free_pool[i]);
      end
    end
    buffers.free_pool = keep;
    if (owned_free.size() != owned_size) begin
      fail($sformatf("%0d owned handles were in use before the pools were split",
                     owned_size - owned_free.size()));
    end
    tb_info($sformatf("buffer: %0d write handles, %0d owned handles", keep.size(),
                      owned_free.size()));
  endfunction

  function automatic int owned_offer();
    int h;
    if (owned_free.size() == 0) return -1;
    h = owned_free.pop_front();
    buffers.state[h] = HandleOffered;
    buffers.token[h] = buffers.next_token();
    buffers.image.delete(h);
    if (owned_stale) fill_stale(h);
    buffers.allocations++;
    owned_taken++;
    return h;
  endfunction

  function automatic void fill_stale(int h);
    aqf_image stale = new();
    for (int word = 0; word < BufWords; word++) begin
      logic [BufDataWidth-1:0] value;
      for (int part = 0; part < BufDataWidth / 32; part++) value[32*part+:32] = $urandom;
      stale.words[word] = value;
    end
    buffers.image[h] = stale;
  endfunction

  function automatic void owned_return(int h);
    buffers.state[h] = HandleFree;
    buffers.image.delete(h);
    owned_free.push_back(h);
  endfunction

  // Every handle must be back in or held from its own pool
  function automatic int check_all_released();
    int owned_held;
    int write_free;
    int owned_count;
    int lost;
    owned_count = owned_origin.size();
    foreach (owned_origin[h]) begin
      if (buffers.state[h] == HandleOwned) owned_held++;
      else if (buffers.state[h] != HandleFree && buffers.state[h] != HandleOffered) begin
        fail($sformatf("owned handle %0d in state %s", h, buffers.state[h].name()));
      end
    end
    foreach (buffers.free_pool[i]) begin
      if (owned_origin.exists(buffers.free_pool[i])) begin
        fail($sformatf("owned handle %0d found in the write pool", buffers.free_pool[i]));
      end
    end
    foreach (owned_free[i]) begin
      if (!owned_origin.exists(owned_free[i])) begin
        fail($sformatf("write handle %0d found in the owned pool", owned_free[i]));
      end
    end
    lost = owned_count - owned_free.size() - owned_held - (offered >= 0 ? 1 : 0);
    if (lost != 0) fail($sformatf("%0d owned handles neither free nor held", lost));
    tb_info($sformatf("buffer: %0d write and %0d owned releases, %0d owned taken",
                      write_released, owned_released, owned_taken));
    return buffers.check_all_released();
  endfunction

  function automatic void queue_rsp(buf_rsp_t rsp, longint token);
    longint due = cycle + $urandom_range(max_delay, min_delay);
    if (rsp_due.size() != 0 && rsp_due[$] > due) due = rsp_due[$];
    rsp_queue.push_back(rsp);
    rsp_due.push_back(due);
    rsp_token.push_back(token);
  endfunction

  function automatic void execute(buf_cmd_t cmd);
    int handle = int'(cmd.handle);
    buf_rsp_t rsp = '0;
    rsp.op = cmd.op;
    case (cmd.op)
      BufRelease: begin
        releases++;
        buffers.releases++;
        if (handle == buffers.pad_handle) begin
          fail($sformatf("release of the pad handle %0d", handle));
        end else if (!buffers.held(handle)) begin
          fail($sformatf("release of handle %0d, which is not held", handle));
        end else if (owned_origin.exists(handle)) begin
          if (buffers.state[handle] != HandleOwned) begin
            fail($sformatf("owned handle %0d released as %s", handle,
                           buffers.state[handle].name()));
          end
          owned_released++;
          owned_return(handle);
        end else begin
          if (buffers.state[handle] != HandleWrite) begin
            fail($sformatf("write-pool handle %0d released as %s", handle,
                           buffers.state[handle].name()));
          end
          write_released++;
          buffers.free(handle);
        end
        notify_handle_release(handle);
      end
      BufCopy: begin
        copies++;
        buffers.copies++;
        if (!buffers.held(handle)) fail($sformatf("copy from free handle %0d", handle));
        rsp.dest = cmd.dest;
        queue_rsp(rsp, buffers.token_of(handle));
      end
      BufZero: begin
        zeros++;
        buffers.zeros++;
        rsp.dest = cmd.dest;
        queue_rsp(rsp, 0);
      end
      BufWrite: begin
        writes++;
        if (!buffers.held(handle) || buffers.state[handle] != HandleOwned) begin
          fail($sformatf("write to handle %0d, which is not an owned handle", handle));
        end else begin
          buffers.write_word(handle, int'(cmd.word), cmd.data, cmd.mask);
        end
      end
      BufRead: begin
        reads++;
        if (!buffers.held(handle)) fail($sformatf("read from free handle %0d", handle));
        rsp.data = buffers.read_word(handle, int'(cmd.word));
        rsp.ctx = cmd.ctx;
        queue_rsp(rsp, 0);
      end
      default: fail($sformatf("unknown op %0d", cmd.op));
    endcase
  endfunction

  // Drops responses and takes back every handle when the block is reset
  function automatic void drop_all();
    rsp_queue.delete();
    rsp_due.delete();
    rsp_token.delete();
    rsp_shown = 0;
    if (offered >= 0) buffers.state[offered] = HandleOwned;
    offered = -1;

    // Owned handles go back to their own pool, not through reclaim
    foreach (owned_origin[h]) begin
      if (buffers.state[h] == HandleOwned) owned_return(h);
    end
    buffers.reclaim();
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      alloc_valid_o <= offer_in_reset;
      cmd_ready_o <= offer_in_reset;
      rsp_valid_o <= offer_in_reset;
      if (!in_reset) drop_all();
      in_reset = 1;
    end else begin
      in_reset = 0;

      // Owned handles
      split_pools();
      if (alloc_valid_o && alloc_ready_i) begin
        buffers.state[offered] = HandleOwned;
        offered = -1;
      end
      if (offered < 0 && offer_owned) begin
        offered = owned_offer();
      end
      alloc_valid_o <= offered >= 0;
      if (offered >= 0) alloc_handle_o <= handle_t'(offered);

      // Commands
      if (cmd_valid_i && cmd_ready_o) execute(cmd_i);
      cmd_ready_o <= !chance(stall_percent);

      // Responses
      if (rsp_valid_o && rsp_ready_i) begin
        void'(rsp_queue.pop_front());
        void'(rsp_due.pop_front());
        void'(rsp_token.pop_front());
        rsp_shown = 0;
      end
      if (!rsp_shown && rsp_queue.size() != 0 && rsp_due[0] <= cycle) begin
        rsp_shown = 1;
        rsp_valid_o <= 1'b1;
        rsp_o <= rsp_queue[0];
        if (rsp_queue[0].op == BufCopy) begin
          notify_read_data(rsp_queue[0].dest, rsp_token[0], 1'b0, 1'b0, '0, '0);
        end else if (rsp_queue[0].op == BufZero) begin
          notify_read_data(rsp_queue[0].dest, 0, 1'b1, 1'b0, '0, '0);
        end
      end else if (!rsp_shown) begin
        rsp_valid_o <= 1'b0;
      end
    end
  end

endmodule
