// Host front end model: commands, write handles and completions

module aqf_host_driver
  import aqf_pkg::*;
  import aqf_tb_pkg::*;
(
    input  logic      clk_i,
    input  logic      rst_ni,
    output logic      cmd_valid_o,
    input  logic      cmd_ready_i,
    output host_cmd_t cmd_o,
    input  logic      cpl_valid_i,
    output logic      cpl_ready_o,
    input  host_cpl_t cpl_i,
    output logic      whandle_valid_o,
    input  logic      whandle_ready_i,
    output handle_t   whandle_o
);

  int idle_percent;
  int cpl_stall_percent;
  int whandle_idle_percent;

  // Tags: 0 free, 1 given out by alloc_tag, 2 sent, 3 accepted
  int tag_state[Tags];

  host_cmd_t cmd_queue[$];
  int handle_lists[$][$];
  int whandle_queue[$];
  int driving_handles[$];

  longint last_tokens[];
  int in_flight;
  int queued;
  longint accepted;
  longint completed;
  bit cmd_shown;
  bit whandle_shown;
  bit in_reset;

  initial begin
    cmd_valid_o = 1'b0;
    cmd_o = '0;
    cpl_ready_o = 1'b0;
    whandle_valid_o = 1'b0;
    whandle_o = '0;
  end

  function automatic longint next_token();
    return buffers.next_token();
  endfunction

  function automatic int outstanding();
    return queued + in_flight;
  endfunction

  task automatic wait_done();
    while (outstanding() != 0) @(posedge clk_i);
  endtask

  task automatic alloc_tag(output tag_t tag);
    int free_tags[$];
    forever begin
      free_tags.delete();
      for (int t = 0; t < Tags; t++) if (tag_state[t] == 0) free_tags.push_back(t);
      if (free_tags.size() != 0) break;
      @(posedge clk_i);
    end
    tag = tag_t'(free_tags[$urandom_range(free_tags.size() - 1)]);
    tag_state[tag] = 1;
  endtask

  // Queues a command. A write takes its handles now, so its tokens are known
  // to the caller through last_tokens when this returns.
  task automatic send(host_cmd_t cmd);
    int handles[$];
    if (tag_state[cmd.tag] >= 2) tb_error($sformatf("host: tag %0d sent while in flight",
                                                    cmd.tag));
    tag_state[cmd.tag] = 2;
    if (cmd.op == HostWrite && !host_cmd_aborts(cmd)) begin
      for (int i = 0; i < int'(cmd.length); i++) begin
        int h = buffers.allocate(HandleWrite);
        while (h < 0) begin
          @(posedge clk_i);
          h = buffers.allocate(HandleWrite);
        end
        handles.push_back(h);
      end
      last_tokens = new[handles.size()];
      foreach (handles[i]) last_tokens[i] = buffers.token_of(handles[i]);
    end else begin
      last_tokens = new[0];
    end
    cmd_queue.push_back(cmd);
    handle_lists.push_back(handles);
    queued++;
  endtask

  // Forgets every command when the block is reset
  function automatic void drop_all();
    cmd_queue.delete();
    handle_lists.delete();
    whandle_queue.delete();
    for (int t = 0; t < Tags; t++) if (tag_state[t] >= 2) tag_state[t] = 0;
    queued = 0;
    in_flight = 0;
    cmd_shown = 0;
    whandle_shown = 0;
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      cmd_valid_o <= offer_in_reset;
      cpl_ready_o <= offer_in_reset;
      whandle_valid_o <= offer_in_reset;
      if (!in_reset) drop_all();
      in_reset = 1;
    end else begin
      in_reset = 0;

      // Commands
      if (cmd_valid_o && cmd_ready_i) begin
        automatic host_cmd_t cmd = cmd_queue.pop_front();
        automatic int handles[$] = handle_lists.pop_front();
        cmd_shown = 0;
        queued--;
        in_flight++;
        accepted++;
        tag_state[cmd.tag] = 3;
        foreach (handles[i]) whandle_queue.push_back(handles[i]);
        notify_accept(cmd);
      end
      if (!cmd_shown && cmd_queue.size() != 0 && !chance(idle_percent)) begin
        cmd_shown = 1;
        cmd_valid_o <= 1'b1;
        cmd_o <= cmd_queue[0];
      end else if (!cmd_shown) begin
        cmd_valid_o <= 1'b0;
      end

      // Write handles, after their command's handshake
      if (whandle_valid_o && whandle_ready_i) begin
        void'(whandle_queue.pop_front());
        whandle_shown = 0;
      end
      if (!whandle_shown && whandle_queue.size() != 0 && !chance(whandle_idle_percent)) begin
        whandle_shown = 1;
        whandle_valid_o <= 1'b1;
        whandle_o <= handle_t'(whandle_queue[0]);
      end else if (!whandle_shown) begin
        whandle_valid_o <= 1'b0;
      end

      // Completions
      if (cpl_valid_i && cpl_ready_o) begin
        if (tag_state[cpl_i.tag] != 3) begin
          tb_error($sformatf("host: completion for tag %0d, which is not in flight",
                             cpl_i.tag));
        end else begin
          tag_state[cpl_i.tag] = 0;
          in_flight--;
        end
        completed++;
        notify_complete(cpl_i);
      end
      cpl_ready_o <= !chance(cpl_stall_percent);
    end
  end

endmodule
