// Set state of the map cache: valid, dirty, busy and pseudo-LRU bits of each
// set as one row of a two-port register file. The row is read when the
// operation is issued and arrives in stage 2, and stage 2 writes at most one
// whole row a cycle. The two rows written since the read was requested are
// forwarded, with their set matches taken in stage 1. The file is cleared by
// one sweep after reset and after an invalidate, and a count of dirty lines
// is kept from the row writes for quiesce.

`include "aqf_assert.svh"

module aqf_map_state
  import aqf_pkg::*;
  import aqf_map_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    output logic init_done_o,
    output logic sweep_o,
    input  logic clear_i,

    // Read of the operation being issued, seen in stage 2
    input  logic     read_i,
    input  set_t     read_set_i,
    output set_row_t row_o,

    // Row write of stage 2
    input logic     write_i,
    input set_t     write_set_i,
    input set_row_t write_row_i,

    output logic any_dirty_o
);

  // Sweep
  logic                           sweep_q;
  set_t                           sweep_set_q;
  logic                           init_done_q;

  // Register file port
  logic                           ram_write;
  set_t                           ram_write_set;
  set_row_t                       ram_write_row;
  set_row_t                       ram_row;

  // Rows in flight and their set matches
  logic                           s1_read_q;
  set_t                           s1_set_q;
  logic                           s2_read_q;
  set_t                           s2_set_q;
  logic                           last_valid_q;
  set_t                           last_set_q;
  set_row_t                       last_row_q;
  set_row_t                       older_row_q;
  logic                           last_match_q;
  logic                           older_match_q;

  // Dirty lines
  logic     [DirtyCountWidth-1:0] dirty_count_q;
  logic     [         WayWidth:0] dirty_added;
  logic     [         WayWidth:0] dirty_removed;

  // Uses the valid and dirty fields of the row
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [WayWidth:0] dirty_lines(set_row_t row);
    logic [WayWidth:0] lines;
    lines = '0;
    for (int w = 0; w < MapWays; w++) begin
      lines = lines + (WayWidth + 1)'(row.valid[w] && row.dirty[w]);
    end
    return lines;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Sweep after reset and on clear
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q     <= 1'b1;
      sweep_set_q <= '0;
      init_done_q <= 1'b0;
    end else if (clear_i) begin
      sweep_q     <= 1'b1;
      sweep_set_q <= '0;
    end else if (sweep_q) begin
      sweep_set_q <= sweep_set_q + 1'b1;
      if (sweep_set_q == set_t'(MapSets - 1)) begin
        sweep_q     <= 1'b0;
        init_done_q <= 1'b1;
      end
    end
  end

  // A read requested once sweep_q has fallen sees the last sweep write
  assign sweep_o       = sweep_q;
  assign init_done_o   = init_done_q;

  // Register file
  assign ram_write     = sweep_q || write_i;
  assign ram_write_set = sweep_q ? sweep_set_q : write_set_i;
  assign ram_write_row = sweep_q ? '0 : write_row_i;

  aqf_ram_2p_reg #(
      .Depth(MapSets),
      .Width($bits(set_row_t))
  ) u_rows (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (ram_write),
      .wr_addr_i(ram_write_set),
      .wr_data_i(ram_write_row),
      .rd_en_i  (read_i),
      .rd_addr_i(read_set_i),
      .rd_data_o(ram_row)
  );

  // Forwarding. A read misses the writes of the two cycles after its
  // request, so the last two rows written are kept and matched in stage 1.
  // Without a read in stage 2 the row comes from the last row written,
  // which has a reset. The register file's read data is unknown until the
  // first read, and synthesis can let it reach the dirty count even without
  // a row write.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_read_q     <= 1'b0;
      s2_read_q     <= 1'b0;
      last_valid_q  <= 1'b0;
      last_match_q  <= 1'b1;
      older_match_q <= 1'b0;
      last_row_q    <= '0;
    end else begin
      s1_read_q     <= read_i;
      s2_read_q     <= s1_read_q;
      last_valid_q  <= ram_write;
      last_match_q  <= !s1_read_q || (ram_write && (ram_write_set == s1_set_q));
      older_match_q <= last_valid_q && (last_set_q == s1_set_q);
      if (ram_write) begin
        last_row_q <= ram_write_row;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_i) begin
      s1_set_q <= read_set_i;
    end
    if (s1_read_q) begin
      s2_set_q <= s1_set_q;
    end
    if (ram_write) begin
      last_set_q <= ram_write_set;
    end
    if (last_valid_q) begin
      older_row_q <= last_row_q;
    end
  end

  always_comb begin
    row_o = ram_row;
    if (last_match_q) begin
      row_o = last_row_q;
    end else if (older_match_q) begin
      row_o = older_row_q;
    end
  end

  // Dirty line count
  assign dirty_added   = dirty_lines(write_row_i);
  assign dirty_removed = dirty_lines(row_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dirty_count_q <= '0;
    end else if (clear_i) begin
      dirty_count_q <= '0;
    end else if (write_i) begin
      dirty_count_q <= dirty_count_q + DirtyCountWidth'(dirty_added) -
          DirtyCountWidth'(dirty_removed);
    end
  end

  assign any_dirty_o = dirty_count_q != '0;

  `AQF_ASSERT(state_no_read_in_sweep, !(read_i && sweep_q), clk_i, rst_ni)
  `AQF_ASSERT(state_no_write_in_sweep, !(write_i && sweep_q), clk_i, rst_ni)
  `AQF_ASSERT(state_write_after_read, !write_i || (s2_read_q && (write_set_i == s2_set_q)), clk_i,
              rst_ni)
  `AQF_ASSERT(state_dirty_no_underflow,
              !write_i || ((32'(dirty_count_q) + 32'(dirty_added)) >= 32'(dirty_removed)), clk_i,
              rst_ni)
  `AQF_ASSERT(state_dirty_in_range, 32'(dirty_count_q) <= CacheLines, clk_i, rst_ni)

`ifndef SYNTHESIS
  // Reference copy of the rows for the checks below, written when each row
  // write is requested
  set_row_t                       shadow_q       [MapSets];
  logic     [DirtyCountWidth-1:0] shadow_dirty_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < MapSets; s++) begin
        shadow_q[s] <= '0;
      end
      shadow_dirty_q <= '0;
    end else if (ram_write) begin
      shadow_q[ram_write_set] <= ram_write_row;
      shadow_dirty_q <= shadow_dirty_q + DirtyCountWidth'(dirty_lines(
          ram_write_row
      )) - DirtyCountWidth'(dirty_lines(
          shadow_q[ram_write_set]
      ));
    end
  end

  // A row read while a write to its set is in flight sees the newest row
  `AQF_ASSERT(state_row_newest, !(s2_read_q && init_done_q) || (row_o == shadow_q[s2_set_q]),
              clk_i, rst_ni)
  // The count equals the dirty lines of the rows as written, so it is zero
  // exactly when no line is dirty
  `AQF_ASSERT(state_dirty_count_exact,
              !init_done_q || sweep_q || (dirty_count_q == shadow_dirty_q), clk_i, rst_ni)
`endif

endmodule
