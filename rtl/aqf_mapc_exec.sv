// Entry access of the map engine /C. An operation that proceeds from the tag
// stage has its segment RAM address registered in stage 0 and requests its
// 32-byte word there. The RAM registers the request in stage 1, the word
// arrives in stage 2 and is registered, and stage 3 applies the operation and
// writes the whole word back. The three writes that a stage 3 operation's
// read could not see are forwarded from registers.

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

    // Segment RAM
    output logic       rd_en_o,
    output data_addr_t rd_addr_o,
    input  data_word_t rd_data_i,
    output logic       wr_en_o,
    output data_addr_t wr_addr_o,
    output data_word_t wr_data_o,

    // Results, changes and line bookkeeping
    output logic                        result_valid_o,
    output logic        [PortWidth-1:0] result_port_o,
    output map_rsp_t                    result_o,
    output logic                        change_valid_o,
    output map_change_t                 change_o,
    output logic                        done_valid_o,
    output line_t                       done_line_o,
    output seg_word_t                   done_word_o,
    output logic                        done_write_o,
    output logic                        done_write_op_o,
    output logic                        idle_o
);

  localparam int unsigned Forwards = 3;

  typedef logic [WordEntryWidth-1:0] word_entry_t;

  function automatic data_addr_t word_addr(line_t line, lpn_t lpn);
    return data_addr_t'({line, seg_word_t'(lpn >> WordEntryWidth)});
  endfunction

  // Stage 0, read request
  logic       s0_valid_q;
  exec_op_t   s0_q;
  data_addr_t s0_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s0_valid_q <= 1'b0;
      s0_q       <= '0;
      s0_addr_q  <= '0;
    end else begin
      s0_valid_q <= exec_valid_i;
      if (exec_valid_i) begin
        s0_q      <= exec_i;
        s0_addr_q <= word_addr(exec_i.line, exec_i.lpn);
      end
    end
  end

  assign rd_en_o   = s0_valid_q;
  assign rd_addr_o = s0_addr_q;

  // Stages 1 to 3
  logic       s1_valid_q;
  exec_op_t   s1_q;
  logic       s2_valid_q;
  exec_op_t   s2_q;
  logic       s3_valid_q;
  exec_op_t   s3_q;
  data_word_t s3_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_q       <= '0;
      s2_valid_q <= 1'b0;
      s2_q       <= '0;
      s3_valid_q <= 1'b0;
      s3_q       <= '0;
      s3_word_q  <= '0;
    end else begin
      s1_valid_q <= s0_valid_q;
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
      if (s0_valid_q) begin
        s1_q <= s0_q;
      end
      if (s1_valid_q) begin
        s2_q <= s1_q;
      end
      if (s2_valid_q) begin
        s3_q      <= s2_q;
        s3_word_q <= rd_data_i;
      end
    end
  end

  // Writes of the last three cycles, newest first
  logic        [Forwards-1:0] fwd_valid_q;
  data_addr_t                 fwd_addr_q  [Forwards];
  data_word_t                 fwd_word_q  [Forwards];
  data_addr_t                 s3_addr;
  data_word_t                 word;
  map_entry_t                 old_entry;
  word_entry_t                entry_index;
  logic                       applied;
  data_word_t                 new_word;

  assign s3_addr     = word_addr(s3_q.line, s3_q.lpn);
  assign entry_index = s3_q.lpn[WordEntryWidth-1:0];

  always_comb begin
    word = s3_word_q;
    for (int index = Forwards - 1; index >= 0; index--) begin
      if (fwd_valid_q[index] && (fwd_addr_q[index] == s3_addr)) begin
        word = fwd_word_q[index];
      end
    end
  end

  assign old_entry = word[entry_index*MapEntryWidth+:MapEntryWidth];

  always_comb begin
    unique case (s3_q.op)
      MapUpdate: applied = 1'b1;
      MapCas:    applied = (old_entry == s3_q.expected);
      default:   applied = 1'b0;
    endcase
  end

  always_comb begin
    new_word = word;
    new_word[entry_index*MapEntryWidth+:MapEntryWidth] = s3_q.new_entry;
  end

  assign wr_en_o   = s3_valid_q && applied;
  assign wr_addr_o = s3_addr;
  assign wr_data_o = new_word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_valid_q <= '0;
      for (int unsigned index = 0; index < Forwards; index++) begin
        fwd_addr_q[index] <= '0;
        fwd_word_q[index] <= '0;
      end
    end else if (clear_i) begin
      fwd_valid_q <= '0;
    end else begin
      fwd_valid_q[0] <= wr_en_o;
      fwd_addr_q[0]  <= s3_addr;
      fwd_word_q[0]  <= new_word;
      for (int unsigned index = 1; index < Forwards; index++) begin
        fwd_valid_q[index] <= fwd_valid_q[index-1];
        fwd_addr_q[index]  <= fwd_addr_q[index-1];
        fwd_word_q[index]  <= fwd_word_q[index-1];
      end
    end
  end

  // Results
  assign result_valid_o     = s3_valid_q;
  assign result_port_o      = s3_q.port;
  assign result_o.ctx       = s3_q.ctx;
  assign result_o.lpn       = s3_q.lpn;
  assign result_o.failed    = 1'b0;
  assign result_o.old_entry = old_entry;
  assign result_o.applied   = applied;
  assign change_valid_o     = wr_en_o;
  assign change_o.old_entry = old_entry;
  assign change_o.new_entry = s3_q.new_entry;
  assign done_valid_o       = s3_valid_q;
  assign done_line_o        = s3_q.line;
  assign done_word_o        = seg_word_t'(s3_q.lpn >> WordEntryWidth);
  assign done_write_o       = applied;
  assign done_write_op_o    = s3_valid_q && (s3_q.op != MapLookup);

  assign idle_o             = !s0_valid_q && !s1_valid_q && !s2_valid_q && !s3_valid_q;

`ifndef SYNTHESIS
  // Write port history
  localparam int unsigned History = 4;
  localparam int unsigned Oldest = History - 1;

  logic                     past_wr_q  [History];
  data_addr_t               past_addr_q[History];
  data_word_t               past_data_q[History];
  logic       [History-1:0] past_hit;
  logic       [History-1:0] past_newer;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned index = 0; index < History; index++) begin
        past_wr_q[index]   <= 1'b0;
        past_addr_q[index] <= '0;
        past_data_q[index] <= '0;
      end
    end else begin
      past_wr_q[0]   <= wr_en_o && !clear_i;
      past_addr_q[0] <= wr_addr_o;
      past_data_q[0] <= wr_data_o;
      for (int unsigned index = 1; index < History; index++) begin
        past_wr_q[index]   <= past_wr_q[index-1] && !clear_i;
        past_addr_q[index] <= past_addr_q[index-1];
        past_data_q[index] <= past_data_q[index-1];
      end
    end
  end

  for (genvar age = 0; age < History; age++) begin : g_past_hit
    assign past_hit[age] = past_wr_q[age] && (past_addr_q[age] == s3_addr);
    if (age == 0) begin : g_newest
      assign past_newer[age] = 1'b0;
    end else begin : g_older
      assign past_newer[age] = past_hit[age-1] || past_newer[age-1];
    end
  end

  // Forwarding of the three writes the read missed, newest first
  for (genvar age = 0; age < Oldest; age++) begin : g_forward_checks
    `AQF_ASSERT(forward_newest,
                (s3_valid_q && past_hit[age] && !past_newer[age]) |-> (word == past_data_q[age]),
                clk_i, rst_ni)
  end

  // The RAM returns a write made one cycle before the read
  logic ram_owes_oldest;

  assign ram_owes_oldest = s3_valid_q && past_hit[Oldest] && !past_newer[Oldest];

  `AQF_ASSERT(forward_ram_sees_older, ram_owes_oldest |-> (s3_word_q == past_data_q[Oldest]),
              clk_i, rst_ni)
  `AQF_ASSERT(forward_none,
              (s3_valid_q && !past_hit[Oldest-1] && !past_newer[Oldest-1]) |-> (word == s3_word_q),
              clk_i, rst_ni)
`endif

  `AQF_ASSERT(lookup_never_writes, !wr_en_o || (s3_q.op != MapLookup), clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(result_valid_known, result_valid_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(write_known, wr_en_o, clk_i, rst_ni)

endmodule
