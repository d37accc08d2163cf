// Intake to die-queue latency, the one place the testbench looks inside the block

module aqf_probes
  import aqf_pkg::*;
  import aqf_tb_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input logic      host_cmd_valid_i,
    input logic      host_cmd_ready_i,
    input host_cmd_t host_cmd_i
);

  typedef struct {
    tag_t        tag;
    unit_index_t index;
    longint      accept_cycle;
    longint      enqueue_cycle;
  } latency_t;

  latency_t latency[$];
  longint accept_cycle[Tags];
  bit enabled = 1;

  // Die scheduler host-read enqueue
  wire enqueue = tb_top.dut.u_core.die_req_valid[0] && tb_top.dut.u_core.die_req_ready[0];
  wire die_req_t request = tb_top.dut.u_core.die_req[0];

  always @(posedge clk_i) begin
    if (rst_ni && enabled) begin
      if (host_cmd_valid_i && host_cmd_ready_i) accept_cycle[host_cmd_i.tag] = cycle;
      if (enqueue && request.cls == ClassHostRead && request.to_host) begin
        // Automatic, so the destination is decoded again at every enqueue
        automatic latency_t entry;
        automatic host_dest_t dest = host_dest_t'(request.ctx[$bits(host_dest_t)-1:0]);
        entry.tag = dest.tag;
        entry.index = dest.index;
        entry.accept_cycle = accept_cycle[dest.tag];
        entry.enqueue_cycle = cycle;
        latency.push_back(entry);
      end
    end
  end

  function automatic longint longest();
    longint worst = 0;
    foreach (latency[i]) begin
      if (latency[i].enqueue_cycle - latency[i].accept_cycle > worst) begin
        worst = latency[i].enqueue_cycle - latency[i].accept_cycle;
      end
    end
    return worst;
  endfunction

endmodule
