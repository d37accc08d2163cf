// Second placement stage of the write allocator. It takes the unit placed in
// the cycle before and writes it to the channel's unit store, writes its LPN
// into the summary buffer and queues its map update. The last unit of a
// program also pushes the program to the issue queue.

`include "aqf_assert.svh"

module aqf_alloc_push
  import aqf_pkg::*;
  import aqf_alloc_pkg::carry_t;
  import aqf_alloc_pkg::item_t;
  import aqf_alloc_pkg::ItemHost;
  import aqf_alloc_pkg::ItemGc;
  import aqf_alloc_pkg::ItemSummary;
  import aqf_alloc_pkg::ItemReissue;
  import aqf_alloc_pkg::ItemMap;
(
    input logic    clk_i,
    input logic    rst_ni,
    input handle_t pad_handle_i,

    // Placed unit
    input logic          item_valid_i,
    input item_t         item_i,
    input handle_t       table_rd_data_i,
    input logic    [7:0] writes_pushed_i,

    // Re-issued unit dropped after a fatal AXI error
    input logic     drop_valid_i,
    // Only the LPN and the failed PUA are used
    /* verilator lint_off UNUSEDSIGNAL */
    input gc_unit_t drop_unit_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Unit store
    output logic          unit_wr_valid_o,
    output die_t          unit_wr_die_o,
    output pending_addr_t unit_wr_addr_o,
    output pending_unit_t unit_wr_data_o,
    output logic          unit_wr_owned_o,
    output carry_t        unit_wr_carry_o,

    // Summary writes
    output logic     write_valid_o,
    output buf_cmd_t write_o,

    // Full programs
    output logic                issue_valid_o,
    output stream_t             issue_stream_o,
    output die_t                issue_die_o,
    output pending_slot_t       issue_slot_o,
    output logic                issue_wait_o,
    output logic          [7:0] issue_target_o,

    // Map updates
    output logic     host_map_valid_o,
    input  logic     host_map_ready_i,
    output map_req_t host_map_o,
    output logic     gc_map_valid_o,
    input  logic     gc_map_ready_i,
    output map_req_t gc_map_o,
    output logic     err_map_valid_o,
    input  logic     err_map_ready_i,
    output map_req_t err_map_o,
    output logic     map_room_o,

    output logic               host_placed_o,
    output logic               gc_placed_o,
    output logic [Streams-1:0] stream_placed_o,
    output logic               map_placed_valid_o,
    output pua_t               map_placed_o,

    output logic busy_o
);

  localparam int unsigned MapDepth = 4;

  // Credit for one more unit in every map queue
  logic [2:0] host_map_count;
  logic [2:0] gc_map_count;
  logic [2:0] err_map_count;
  assign map_room_o = (host_map_count <= 3'(MapDepth - 2)) &&
                      (gc_map_count <= 3'(MapDepth - 2)) && (err_map_count <= 3'(MapDepth - 2));

  // Entry bits above the handle index are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [31:0] item_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  handle_t        item_handle;
  logic           item_data;
  assign item_entry = 32'({item_i.pua.page, item_i.pua.unit});
  assign item_data = (item_i.kind == ItemHost) || (item_i.kind == ItemGc) ||
                     (item_i.kind == ItemReissue) || (item_i.kind == ItemMap);
  assign item_handle = (item_i.kind == ItemSummary) ?
                       (item_i.summary_handle ? table_rd_data_i : pad_handle_i) :
                       item_i.handle;

  assign unit_wr_valid_o = item_valid_i;
  assign unit_wr_die_o = item_i.pua.die;
  assign unit_wr_addr_o = '{
          stream: item_i.stream,
          die: die_in_channel(item_i.pua.die),
          slot: item_i.slot,
          unit: item_i.index
      };
  assign unit_wr_data_o = '{handle: item_handle, lpn: item_i.lpn, seq: item_i.seq};

  assign unit_wr_owned_o = item_i.owned;
  assign unit_wr_carry_o = item_i.carry;

  always_comb begin
    write_o        = '0;
    write_o.op     = BufWrite;
    write_o.handle = table_rd_data_i;
    write_o.word   = item_entry[9:3];
    write_o.mask   = BufMaskWidth'(4'hF) << {item_entry[2:0], 2'b00};
    write_o.data   = BufDataWidth'(item_i.lpn) << {item_entry[2:0], 5'b00000};
    write_o.ctx    = {BufOwnerAlloc, 6'd0};
  end
  assign write_valid_o = item_valid_i && (item_i.kind != ItemSummary);

  assign issue_valid_o  = item_valid_i && item_i.full;
  assign issue_stream_o = item_i.stream;
  assign issue_die_o    = item_i.pua.die;
  assign issue_slot_o   = item_i.slot;
  assign issue_wait_o   = (item_i.kind == ItemSummary);
  assign issue_target_o = writes_pushed_i;

  // Map updates
  map_req_t host_map_in;
  map_req_t gc_map_in;
  logic     host_map_push_ready;
  logic     gc_map_push_ready;

  assign host_map_in = '{
          op: MapUpdate,
          lpn: lpn_t'(item_i.lpn),
          new_entry: pua_to_entry(item_i.pua),
          expected: '0,
          ctx: item_i.ctx
      };
  assign gc_map_in = '{
          op: MapCas,
          lpn: lpn_t'(item_i.lpn),
          new_entry: pua_to_entry(item_i.pua),
          expected: pua_to_entry(item_i.victim),
          ctx: item_i.ctx
      };

  aqf_fifo #(
      .T    (map_req_t),
      .Depth(MapDepth)
  ) u_host_map (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (item_valid_i && (item_i.kind == ItemHost)),
      .in_ready_o (host_map_push_ready),
      .in_data_i  (host_map_in),
      .out_valid_o(host_map_valid_o),
      .out_ready_i(host_map_ready_i),
      .out_data_o (host_map_o),
      .count_o    (host_map_count)
  );

  // Re-issued units swap from the failed PUA, with results to the error
  // handler. A dropped one swaps to lost.
  logic     err_map_push_ready;
  logic     err_map_push;
  map_req_t err_map_in;

  assign err_map_push = (item_valid_i && (item_i.kind == ItemReissue)) || drop_valid_i;
  assign err_map_in = drop_valid_i ? '{
          op: MapCas,
          lpn: drop_unit_i.lpn,
          new_entry: MapLost,
          expected: pua_to_entry(drop_unit_i.victim),
          ctx: '0
      } : gc_map_in;

  aqf_fifo #(
      .T    (map_req_t),
      .Depth(MapDepth)
  ) u_err_map (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (err_map_push),
      .in_ready_o (err_map_push_ready),
      .in_data_i  (err_map_in),
      .out_valid_o(err_map_valid_o),
      .out_ready_i(err_map_ready_i),
      .out_data_o (err_map_o),
      .count_o    (err_map_count)
  );

  aqf_fifo #(
      .T    (map_req_t),
      .Depth(MapDepth)
  ) u_gc_map (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (item_valid_i && (item_i.kind == ItemGc)),
      .in_ready_o (gc_map_push_ready),
      .in_data_i  (gc_map_in),
      .out_valid_o(gc_map_valid_o),
      .out_ready_i(gc_map_ready_i),
      .out_data_o (gc_map_o),
      .count_o    (gc_map_count)
  );

  // Placement counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_placed_o   <= 1'b0;
      gc_placed_o     <= 1'b0;
      stream_placed_o <= '0;
      map_placed_valid_o <= 1'b0;
      map_placed_o       <= '0;
    end else begin
      // A page is reported once its last unit is placed, by the PUA of unit 0
      map_placed_valid_o <= item_valid_i && (item_i.kind == ItemMap) && (item_i.pua.unit == '1);
      map_placed_o       <= '{
          superblock: item_i.pua.superblock,
          page: item_i.pua.page,
          die: item_i.pua.die,
          plane: item_i.pua.plane,
          unit: '0
      };
      host_placed_o   <= item_valid_i && (item_i.kind == ItemHost);
      gc_placed_o     <= item_valid_i && (item_i.kind == ItemGc);
      stream_placed_o <= '0;
      if (item_valid_i && item_data) begin
        stream_placed_o[item_i.stream] <= 1'b1;
      end
    end
  end

  assign busy_o = item_valid_i || drop_valid_i || host_map_valid_o || gc_map_valid_o || err_map_valid_o;

  `AQF_ASSERT_KNOWN(push_item_valid_known, item_valid_i, clk_i, rst_ni)
  // Map-stream items push no map update and do not wait for map queue room
  `AQF_ASSERT(push_item_credit,
              (item_valid_i && (item_i.stream != stream_t'(StreamMap))) |-> $past(map_room_o),
              clk_i, rst_ni)
  `AQF_ASSERT_HANDSHAKE(place_host_map, host_map_valid_o, host_map_ready_i, host_map_o, clk_i,
                        rst_ni)
  `AQF_ASSERT_HANDSHAKE(place_gc_map, gc_map_valid_o, gc_map_ready_i, gc_map_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(place_host_map_valid_known, host_map_valid_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(place_gc_map_valid_known, gc_map_valid_o, clk_i, rst_ni)
  `AQF_ASSERT_HANDSHAKE(place_err_map, err_map_valid_o, err_map_ready_i, err_map_o, clk_i, rst_ni)
  `AQF_ASSERT_NEVER_FULL_PUSH(place_err_map_full, err_map_push, !err_map_push_ready, clk_i,
                              rst_ni)
  `AQF_ASSERT(push_drop_alone, !(drop_valid_i && item_valid_i && (item_i.kind == ItemReissue)),
              clk_i, rst_ni)
  `AQF_ASSERT_NEVER_FULL_PUSH(place_host_map_full, item_valid_i && (item_i.kind == ItemHost),
                              !host_map_push_ready, clk_i, rst_ni)
  `AQF_ASSERT_NEVER_FULL_PUSH(place_gc_map_full, item_valid_i && (item_i.kind == ItemGc),
                              !gc_map_push_ready, clk_i, rst_ni)

endmodule
