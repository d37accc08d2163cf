// AXI4 DRAM slave model with random latency and reordering across IDs

module aqf_axi_dram
  import aqf_pkg::*;
  import aqf_tb_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      awvalid_i,
    output logic                      awready_o,
    input  logic [AxiIdWidth-1:0]     awid_i,
    input  logic [AxiAddrWidth-1:0]   awaddr_i,
    input  logic [7:0]                awlen_i,
    input  logic [2:0]                awsize_i,
    input  logic [1:0]                awburst_i,
    input  logic                      wvalid_i,
    output logic                      wready_o,
    input  logic [AxiDataWidth-1:0]   wdata_i,
    input  logic [AxiDataWidth/8-1:0] wstrb_i,
    input  logic                      wlast_i,
    output logic                      bvalid_o,
    input  logic                      bready_i,
    output logic [AxiIdWidth-1:0]     bid_o,
    output logic [1:0]                bresp_o,
    input  logic                      arvalid_i,
    output logic                      arready_o,
    input  logic [AxiIdWidth-1:0]     arid_i,
    input  logic [AxiAddrWidth-1:0]   araddr_i,
    input  logic [7:0]                arlen_i,
    input  logic [2:0]                arsize_i,
    input  logic [1:0]                arburst_i,
    output logic                      rvalid_o,
    input  logic                      rready_i,
    output logic [AxiIdWidth-1:0]     rid_o,
    output logic [AxiDataWidth-1:0]   rdata_o,
    output logic [1:0]                rresp_o,
    output logic                      rlast_o
);

  localparam int Ids = 1 << AxiIdWidth;
  localparam int LineBytes = AxiDataWidth / 8;
  localparam int WordsPerBeat = AxiDataWidth / 32;

  int stall_percent;
  int min_latency = 60;
  int max_latency = 300;

  // Memory: written words over a list of filled ranges
  logic [31:0] words[longint];
  longint fill_base[$];
  longint fill_count[$];
  logic [31:0] fill_value[$];

  // Transactions
  typedef struct {
    logic [AxiIdWidth-1:0]   id;
    logic [AxiAddrWidth-1:0] addr;
    int                      beats;
    longint                  start;
    longint                  due;
  } txn_t;

  txn_t aw_queue[$];
  logic [AxiDataWidth-1:0] w_data[$];
  logic [AxiDataWidth/8-1:0] w_strb[$];
  bit w_last[$];
  txn_t b_pending[Ids][$];
  logic [AxiDataWidth-1:0] b_data[Ids][$];
  logic [AxiDataWidth/8-1:0] b_strb[Ids][$];
  txn_t r_pending[Ids][$];
  int lines_writing[longint];

  int b_id;
  int r_id;
  int r_beat;
  longint b_ready_at;
  longint r_ready_at;

  longint read_rtt[$];
  longint write_rtt[$];
  longint reads;
  longint writes;
  bit in_reset;

  // Error responses. A line picked for an error fails error_repeat responses
  // in a row. A failed write does not land, and a failed read returns data
  // that looks like mapped entries, so a block that uses either is caught.
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam logic [1:0] RespDecerr = 2'b11;
  localparam logic [31:0] PoisonEntry = 32'h0000_0005;

  typedef struct {
    bit         write;
    longint     addr;
    logic [1:0] resp;
    longint     cycle;
  } axi_error_t;

  int read_errors_forced;
  int write_errors_forced;
  int read_error_percent;
  int write_error_percent;
  int error_budget;
  int error_repeat = 1;

  // Random errors: a pick fails 1 to error_repeat_max responses in a row
  // when that is set, and never takes a line's run of error responses
  // above error_run_cap when that is set
  int error_repeat_max;
  int error_run_cap;
  int read_run[longint];
  int write_run[longint];
  logic [1:0] error_resp;
  int read_fails_left[longint];
  int write_fails_left[longint];
  axi_error_t injected[$];
  logic [1:0] r_resp;
  logic [1:0] b_resp;

  // Lines whose write was answered with an error and not yet with OKAY.
  // Such a line must not be read.
  bit lines_write_failed[longint];

  // Lines whose write responses are held back while set
  bit write_held[longint];

  // Every answered transaction, for tests that follow one line
  typedef struct {
    longint                  addr;
    logic [AxiDataWidth-1:0] data;
    logic [1:0]              resp;
    longint                  start;
    longint                  done;
  } axi_done_t;

  axi_done_t write_sent[$];
  axi_done_t write_log[$];
  axi_done_t read_log[$];
  bit keep_log;

  initial begin
    awready_o = 1'b0;
    wready_o = 1'b0;
    arready_o = 1'b0;
    bvalid_o = 1'b0;
    bid_o = '0;
    bresp_o = '0;
    rvalid_o = 1'b0;
    rid_o = '0;
    rdata_o = '0;
    rresp_o = '0;
    rlast_o = 1'b0;
    b_id = -1;
    r_id = -1;
    void'($value$plusargs("axi_rerr_pct=%d", read_error_percent));
    void'($value$plusargs("axi_werr_pct=%d", write_error_percent));
    void'($value$plusargs("axi_err_limit=%d", error_budget));
    void'($value$plusargs("axi_err_repeat=%d", error_repeat));
  end

  function automatic void fail(string msg);
    tb_error($sformatf("dram: %s", msg));
  endfunction

  // Back door, byte addresses
  function automatic logic [31:0] read_word(longint addr);
    longint index = addr >> 2;
    if (words.exists(index)) return words[index];
    for (int i = fill_base.size() - 1; i >= 0; i--) begin
      if (index >= fill_base[i] && index < fill_base[i] + fill_count[i]) return fill_value[i];
    end
    return '0;
  endfunction

  function automatic void write_word(longint addr, logic [31:0] data);
    words[addr >> 2] = data;
  endfunction

  function automatic void fill(longint base, longint count, logic [31:0] value);
    longint first = base >> 2;
    longint doomed[$];
    // Indices are collected before any is deleted, because Verilator's
    // next() stops at an index deleted under it
    foreach (words[index]) begin
      if (index >= first && index < first + count) doomed.push_back(index);
    end
    foreach (doomed[i]) words.delete(doomed[i]);
    fill_base.push_back(first);
    fill_count.push_back(count);
    fill_value.push_back(value);
  endfunction

  function automatic logic [AxiDataWidth-1:0] read_line(longint addr);
    logic [AxiDataWidth-1:0] line;
    for (int w = 0; w < WordsPerBeat; w++) line[w*32+:32] = read_word(addr + 4 * w);
    return line;
  endfunction

  function automatic void write_line(longint addr, logic [AxiDataWidth-1:0] data,
                                     logic [AxiDataWidth/8-1:0] strb);
    for (int w = 0; w < WordsPerBeat; w++) begin
      logic [31:0] word = read_word(addr + 4 * w);
      for (int b = 0; b < 4; b++) if (strb[w*4+b]) word[b*8+:8] = data[w*32+b*8+:8];
      write_word(addr + 4 * w, word);
    end
  endfunction

  function automatic void check_request(string kind, logic [AxiAddrWidth-1:0] addr,
                                        logic [7:0] len, logic [2:0] size, logic [1:0] burst);
    if (len != 0 || size != 3'd5 || burst != 2'b01 || addr[4:0] != 0) begin
      fail($sformatf("%s at 0x%0h with len %0d size %0d burst %0d", kind, addr, len, size,
                     burst));
    end
  endfunction

  function automatic longint latency();
    return longint'($urandom_range(max_latency, min_latency));
  endfunction

  // Response code of the next read or write response of one line
  function automatic logic [1:0] error_pick();
    if (error_resp != RespOkay) return error_resp;
    return chance(50) ? RespSlverr : RespDecerr;
  endfunction

  function automatic logic [1:0] next_resp(bit write, longint addr);
    longint line = addr / LineBytes;
    bit fail_now = 0;
    int repeat_count = error_repeat;
    logic [1:0] resp;
    if (write && write_fails_left.exists(line)) begin
      fail_now = 1;
      if (--write_fails_left[line] == 0) write_fails_left.delete(line);
    end else if (!write && read_fails_left.exists(line)) begin
      fail_now = 1;
      if (--read_fails_left[line] == 0) read_fails_left.delete(line);
    end else begin
      if (write && write_errors_forced > 0) begin
        write_errors_forced--;
        fail_now = 1;
      end else if (!write && read_errors_forced > 0) begin
        read_errors_forced--;
        fail_now = 1;
      end else if (error_budget > 0 && chance(write ? write_error_percent : read_error_percent))
      begin
        int run = write ? (write_run.exists(line) ? write_run[line] : 0) :
            (read_run.exists(line) ? read_run[line] : 0);
        if (error_repeat_max > 0) repeat_count = $urandom_range(1, error_repeat_max);
        if (error_run_cap > 0 && run + repeat_count > error_run_cap)
          repeat_count = error_run_cap - run;
        if (repeat_count > 0) begin
          error_budget--;
          fail_now = 1;
        end
      end
      if (fail_now && repeat_count > 1) begin
        if (write) write_fails_left[line] = repeat_count - 1;
        else read_fails_left[line] = repeat_count - 1;
      end
    end
    if (write) begin
      if (fail_now) write_run[line] = write_run.exists(line) ? write_run[line] + 1 : 1;
      else write_run.delete(line);
    end else begin
      if (fail_now) read_run[line] = read_run.exists(line) ? read_run[line] + 1 : 1;
      else read_run.delete(line);
    end
    if (!fail_now) return RespOkay;
    resp = error_pick();
    injected.push_back('{write: write, addr: addr, resp: resp, cycle: cycle});
    tb_info($sformatf("dram: %s response %0d for line 0x%0h", write ? "write" : "read", resp,
                      addr));
    return resp;
  endfunction

  // Error responses for one line: the next count requests of that kind
  // fail, every one of them when count is negative
  function automatic void fail_line(bit write, longint addr, int count);
    longint line = addr / LineBytes;
    int fails = (count < 0) ? 32'h3FFF_FFFF : count;
    if (write) begin
      if (fails == 0) write_fails_left.delete(line);
      else write_fails_left[line] = fails;
    end else begin
      if (fails == 0) read_fails_left.delete(line);
      else read_fails_left[line] = fails;
    end
  endfunction

  function automatic void hold_writes(longint addr, bit hold);
    if (hold) write_held[addr / LineBytes] = 1'b1;
    else write_held.delete(addr / LineBytes);
  endfunction

  function automatic int injected_count(bit write);
    int count = 0;
    foreach (injected[i]) if (injected[i].write == write) count++;
    return count;
  endfunction

  // A random ID whose oldest transaction is due, or -1
  function automatic int pick_write();
    int ready[$];
    for (int i = 0; i < Ids; i++) begin
      if (b_pending[i].size() != 0 && b_pending[i][0].due <= cycle &&
          !write_held.exists(longint'(b_pending[i][0].addr) / LineBytes))
        ready.push_back(i);
    end
    if (ready.size() == 0) return -1;
    return ready[$urandom_range(ready.size() - 1)];
  endfunction

  function automatic int pick_read();
    int ready[$];
    for (int i = 0; i < Ids; i++) begin
      if (r_pending[i].size() != 0 && r_pending[i][0].due <= cycle) ready.push_back(i);
    end
    if (ready.size() == 0) return -1;
    return ready[$urandom_range(ready.size() - 1)];
  endfunction

  function automatic void drop_all();
    aw_queue.delete();
    w_data.delete();
    w_strb.delete();
    w_last.delete();
    for (int i = 0; i < Ids; i++) begin
      b_pending[i].delete();
      b_data[i].delete();
      b_strb[i].delete();
      r_pending[i].delete();
    end
    lines_writing.delete();
    lines_write_failed.delete();
    write_held.delete();
    read_fails_left.delete();
    write_fails_left.delete();
    read_run.delete();
    write_run.delete();
    b_id = -1;
    r_id = -1;
  endfunction

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      awready_o <= offer_in_reset;
      wready_o <= offer_in_reset;
      arready_o <= offer_in_reset;
      bvalid_o <= 1'b0;
      rvalid_o <= 1'b0;
      if (!in_reset) drop_all();
      in_reset = 1;
    end else begin
      in_reset = 0;

      // Write requests
      if (awvalid_i && awready_o) begin
        txn_t txn;
        check_request("write", awaddr_i, awlen_i, awsize_i, awburst_i);
        txn.id = awid_i;
        txn.addr = awaddr_i;
        txn.beats = int'(awlen_i) + 1;
        txn.start = cycle;
        txn.due = cycle + latency();
        aw_queue.push_back(txn);
      end
      if (wvalid_i && wready_o) begin
        if (wstrb_i != '1) fail($sformatf("write beat with strobes %h", wstrb_i));
        w_data.push_back(wdata_i);
        w_strb.push_back(wstrb_i);
        w_last.push_back(wlast_i);
      end
      if (aw_queue.size() != 0 && w_data.size() >= aw_queue[0].beats) begin
        automatic txn_t txn = aw_queue.pop_front();
        longint line;
        for (int i = 0; i < txn.beats; i++) begin
          automatic bit last = w_last.pop_front();
          if (last != (i == txn.beats - 1)) fail("wlast out of place");
          b_data[txn.id].push_back(w_data.pop_front());
          b_strb[txn.id].push_back(w_strb.pop_front());
          if (keep_log)
            write_sent.push_back('{addr: longint'(txn.addr) + i * LineBytes,
                                   data: b_data[txn.id][$], resp: RespOkay, start: txn.start,
                                   done: 0});
        end
        for (int i = 0; i < txn.beats; i++) begin
          line = (longint'(txn.addr) + i * LineBytes) / LineBytes;
          if (lines_writing.exists(line)) begin
            fail($sformatf("two writes to line 0x%0h outstanding", line * LineBytes));
          end
          lines_writing[line] = lines_writing.exists(line) ? lines_writing[line] + 1 : 1;
        end
        b_pending[txn.id].push_back(txn);
      end

      // Read requests
      if (arvalid_i && arready_o) begin
        txn_t txn;
        check_request("read", araddr_i, arlen_i, arsize_i, arburst_i);
        txn.id = arid_i;
        txn.addr = araddr_i;
        txn.beats = int'(arlen_i) + 1;
        txn.start = cycle;
        txn.due = cycle + latency();
        for (int i = 0; i < txn.beats; i++) begin
          automatic longint line = (longint'(txn.addr) + i * LineBytes) / LineBytes;
          if (lines_writing.exists(line)) begin
            fail($sformatf("read of line 0x%0h while its write is outstanding",
                           line * LineBytes));
          end
          if (lines_write_failed.exists(line)) begin
            fail($sformatf("read of line 0x%0h before its failed write was answered OKAY",
                           line * LineBytes));
          end
        end
        r_pending[txn.id].push_back(txn);
      end

      // Write responses, the write lands now
      if (bvalid_o && bready_i) begin
        automatic txn_t txn = b_pending[b_id].pop_front();
        for (int i = 0; i < txn.beats; i++) begin
          automatic longint addr = longint'(txn.addr) + i * LineBytes;
          automatic longint line = addr / LineBytes;
          automatic logic [AxiDataWidth-1:0] data = b_data[b_id].pop_front();
          automatic logic [AxiDataWidth/8-1:0] strb = b_strb[b_id].pop_front();
          if (b_resp == RespOkay) begin
            write_line(addr, data, strb);
            lines_write_failed.delete(line);
          end else begin
            lines_write_failed[line] = 1'b1;
          end
          if (keep_log)
            write_log.push_back('{addr: addr, data: data, resp: b_resp, start: txn.start,
                                  done: cycle});
          lines_writing[line]--;
          if (lines_writing[line] <= 0) lines_writing.delete(line);
        end
        write_rtt.push_back(cycle - txn.start);
        writes++;
        b_id = -1;
      end
      if (b_id < 0) begin
        b_id = pick_write();
        b_ready_at = cycle + $urandom_range(3);
        if (b_id >= 0) b_resp = next_resp(1'b1, longint'(b_pending[b_id][0].addr));
      end
      if (b_id >= 0 && cycle >= b_ready_at) begin
        bvalid_o <= 1'b1;
        bid_o <= b_pending[b_id][0].id;
        bresp_o <= b_resp;
      end else begin
        bvalid_o <= 1'b0;
      end

      // Read data
      if (rvalid_o && rready_i) begin
        r_beat++;
        if (r_beat == r_pending[r_id][0].beats) begin
          automatic txn_t txn = r_pending[r_id].pop_front();
          if (keep_log)
            read_log.push_back('{addr: longint'(txn.addr), data: rdata_o, resp: r_resp,
                                 start: txn.start, done: cycle});
          read_rtt.push_back(cycle - txn.start);
          reads++;
          r_id = -1;
        end
      end
      if (r_id < 0) begin
        r_id = pick_read();
        r_beat = 0;
        r_ready_at = cycle + $urandom_range(3);
        if (r_id >= 0) r_resp = next_resp(1'b0, longint'(r_pending[r_id][0].addr));
      end
      if (r_id >= 0 && cycle >= r_ready_at) begin
        automatic txn_t txn = r_pending[r_id][0];
        rvalid_o <= 1'b1;
        rid_o <= txn.id;
        rdata_o <= (r_resp == RespOkay) ? read_line(longint'(txn.addr) + r_beat * LineBytes) :
            {WordsPerBeat{PoisonEntry}};
        rresp_o <= r_resp;
        rlast_o <= r_beat == txn.beats - 1;
      end else begin
        rvalid_o <= 1'b0;
      end

      awready_o <= !chance(stall_percent);
      wready_o <= !chance(stall_percent);
      arready_o <= !chance(stall_percent);
    end
  end

endmodule
