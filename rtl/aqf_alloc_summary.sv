// Summary handles of the write allocator. When a stream opens a superblock we
// walk its good blocks in die and plane order and take the owned handles that
// will hold each block's summary, one a cycle. Placement on a die waits until
// the walk has passed that die. The table is a one-port RAM with the handles
// of a block in pairs. A pair is written in the cycle after its second handle,
// and placement does not read then.

`include "aqf_assert.svh"

module aqf_alloc_summary
  import aqf_pkg::*;
#(
    localparam int unsigned HandleIndexWidth = index_width(SummaryHandles),
    localparam int unsigned TableAddrWidth = StreamWidth + DieWidth + PlaneWidth + HandleIndexWidth
) (
    input logic clk_i,
    input logic rst_ni,

    output logic init_done_o,

    // Walk requests at superblock open
    input logic        start_valid_i,
    input stream_t     start_stream_i,
    input block_mask_t good_i        [Streams],

    // Walk progress
    output logic    [Streams-1:0] waiting_o,
    output logic                  active_o,
    output stream_t               active_stream_o,
    output die_t                  active_die_o,

    // Owned handles
    input  logic    own_valid_i,
    output logic    own_ready_o,
    input  handle_t own_handle_i,

    // Table read for placement
    input  logic                         rd_en_i,
    input  logic    [TableAddrWidth-1:0] rd_addr_i,
    output handle_t                      rd_data_o,
    output logic                         write_busy_o
);

  localparam int unsigned TableDepth = 1 << TableAddrWidth;
  localparam int unsigned HandlesPerWord = (SummaryHandles > 1) ? 2 : 1;
  localparam int unsigned WordWidth = HandlesPerWord * HandleWidth;

  logic                         write_go;
  logic                         word_valid_q;
  logic    [TableAddrWidth-2:0] word_addr_q;
  handle_t                      word_q       [HandlesPerWord];
  handle_t                      low_q;
  logic                         word_last;

  // Sweep
  logic    [TableAddrWidth-2:0] sweep_q;
  logic                         sweeping_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q    <= '0;
      sweeping_q <= 1'b1;
    end else if (sweeping_q) begin
      sweep_q <= sweep_q + 1'b1;
      if (sweep_q == (TableAddrWidth - 1)'(TableDepth / 2 - 1)) begin
        sweeping_q <= 1'b0;
      end
    end
  end

  assign init_done_o = !sweeping_q;

  // Streams waiting for a walk
  logic    queue_valid;
  logic    queue_pop;
  logic    queue_push_ready;
  stream_t queue_stream;

  aqf_fifo #(
      .T    (stream_t),
      .Depth(4)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (start_valid_i),
      .in_ready_o (queue_push_ready),
      .in_data_i  (start_stream_i),
      .out_valid_o(queue_valid),
      .out_ready_i(queue_pop),
      .out_data_o (queue_stream),
      /* verilator lint_off PINCONNECTEMPTY */
      // Fill level not needed
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Walk over die, plane and handle index
  logic                           active_q;
  stream_t                        stream_q;
  die_t                           die_q;
  plane_t                         plane_q;
  logic    [HandleIndexWidth-1:0] index_q;
  logic                           block_good;
  logic                           take;
  logic                           step;
  logic                           last_index;
  logic                           last_block;

  assign queue_pop   = !active_q && queue_valid;
  assign block_good  = good_i[stream_q][{die_q, plane_q}];
  assign own_ready_o = active_q && block_good && !(word_valid_q && word_last);
  assign take        = own_ready_o && own_valid_i;
  assign last_index  = !block_good || (index_q == HandleIndexWidth'(SummaryHandles - 1));
  assign step        = active_q && (!block_good || take);
  assign last_block  = (die_q == die_t'(Dies - 1)) && (plane_q == plane_t'(Planes - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q  <= 1'b0;
      stream_q  <= '0;
      die_q     <= '0;
      plane_q   <= '0;
      index_q   <= '0;
      waiting_o <= '0;
    end else begin
      if (start_valid_i) begin
        waiting_o[start_stream_i] <= 1'b1;
      end
      if (queue_pop) begin
        active_q <= 1'b1;
        stream_q <= queue_stream;
        die_q    <= '0;
        plane_q  <= '0;
        index_q  <= '0;
      end else if (step) begin
        if (!last_index) begin
          index_q <= index_q + 1'b1;
        end else begin
          index_q <= '0;
          plane_q <= plane_q + 1'b1;
          if (plane_q == plane_t'(Planes - 1)) begin
            die_q <= die_q + 1'b1;
          end
          if (last_block) begin
            active_q            <= 1'b0;
            waiting_o[stream_q] <= 1'b0;
          end
        end
      end
    end
  end

  assign active_o        = active_q;
  assign active_stream_o = stream_q;
  assign active_die_o    = die_q;

  // Handle table, two handles of a block to a word
  logic                      ram_req;
  logic                      ram_we;
  logic [TableAddrWidth-2:0] ram_addr;
  logic [     WordWidth-1:0] ram_wdata;
  logic [     WordWidth-1:0] ram_rdata;
  logic                      lane_q;

  // A pair is complete at its odd handle, or at a single last handle
  assign word_last = (HandlesPerWord == 1) || index_q[0] ||
                     (index_q == HandleIndexWidth'(SummaryHandles - 1));
  assign write_go = word_valid_q;
  assign write_busy_o = word_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_q <= 1'b0;
      word_addr_q  <= '0;
      low_q        <= '0;
      for (int unsigned lane = 0; lane < HandlesPerWord; lane++) begin
        word_q[lane] <= '0;
      end
    end else begin
      if (write_go) begin
        word_valid_q <= 1'b0;
      end
      if (take) begin
        if (!word_last) begin
          low_q <= own_handle_i;
        end else begin
          word_valid_q <= 1'b1;
          word_addr_q <= (TableAddrWidth - 1)'({stream_q, die_q, plane_q, index_q} >> 1);
          word_q[0] <= (HandlesPerWord == 1) || !index_q[0] ? own_handle_i : low_q;
          word_q[HandlesPerWord-1] <= own_handle_i;
        end
      end
    end
  end

  always_comb begin
    ram_wdata = '0;
    for (int unsigned lane = 0; lane < HandlesPerWord; lane++) begin
      ram_wdata[lane*HandleWidth+:HandleWidth] = word_q[lane];
    end
  end

  assign ram_req = sweeping_q || rd_en_i || write_go;
  assign ram_we = sweeping_q || write_go;
  assign ram_addr = sweeping_q ? sweep_q : (write_go ? word_addr_q :
                                                       (TableAddrWidth - 1)'(rd_addr_i >> 1));

  aqf_ram_1p #(
      .Depth(TableDepth / 2),
      .Width(WordWidth)
  ) u_table (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(sweeping_q ? '0 : ram_wdata),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i) begin
    if (rd_en_i) begin
      lane_q <= (HandlesPerWord > 1) && rd_addr_i[0];
    end
  end

  assign rd_data_o = ram_rdata[int'(lane_q)*HandleWidth+:HandleWidth];

  `AQF_ASSERT(summary_read_write_apart, !(rd_en_i && word_valid_q), clk_i, rst_ni)
  `AQF_ASSERT_NEVER_FULL_PUSH(summary_queue_full, start_valid_i, !queue_push_ready, clk_i, rst_ni)
  `AQF_ASSERT(summary_start_once, start_valid_i |-> !waiting_o[start_stream_i], clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(summary_own_ready_known, own_ready_o, clk_i, rst_ni)

endmodule
