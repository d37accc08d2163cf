// Write-back candidate of the map engine /C: a dirty line whose page has no
// write-back in flight. A set that blocks the no-way queue goes first, then
// the lines that are next in line for eviction, and any dirty line on a
// quiesce. The pick is registered, so a candidate is a cycle old. Every
// dirty segment of the candidate's page is cleaned in the same write-back.

`include "aqf_assert.svh"

module aqf_mapc_cand
  import aqf_pkg::*;
  import aqf_mapc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Line state of the cache
    input logic     [   Lines-1:0] line_ready_i,
    input seg_tag_t                tag_i         [Lines],
    input logic     [   Lines-1:0] dirty_i,
    input logic     [   Lines-1:0] pinned_i,
    input logic     [WayWidth-1:0] victim_ptr_i  [ Sets],
    input logic                    head_blocked_i,
    input set_t                    head_set_i,

    // Write-back batcher
    input  logic   [WbContexts-1:0] wb_busy_i,
    input  tpage_t                  wb_page_i        [WbContexts],
    input  logic                    wb_enable_i,
    input  logic                    quiesce_i,
    output logic                    candidate_valid_o,
    output tpage_t                  candidate_page_o,
    output logic   [           3:0] candidate_clean_o
);

  localparam int unsigned DirtyHigh = Lines / 2;
  localparam int unsigned LineCountWidth = $clog2(Lines + 1);

  function automatic line_t line_of(set_t set, logic [WayWidth-1:0] way);
    return line_t'({set, way});
  endfunction

  logic  [         Lines-1:0] eligible;
  logic  [         Lines-1:0] preferred;
  logic  [         Lines-1:0] next_out;
  logic                       pick_found;
  line_t                      pick_line;
  logic  [LineCountWidth-1:0] dirty_count;
  logic  [LineCountWidth-1:0] dirty_count_q;

  function automatic tpage_t line_page(line_t line);
    return tpage_t'({tag_i[line], line[LineWidth-1:WayWidth]} >> 2);
  endfunction

  always_comb begin
    for (int unsigned line = 0; line < Lines; line++) begin
      logic busy;
      busy = 1'b0;
      for (int unsigned context_index = 0; context_index < WbContexts; context_index++) begin
        if (wb_busy_i[context_index] && (wb_page_i[context_index] == line_page(
                line_t'(line)
            ))) begin
          busy = 1'b1;
        end
      end
      eligible[line]  = line_ready_i[line] && dirty_i[line] && !pinned_i[line] && !busy;
      preferred[line] = eligible[line] && (line_t'(line) >> WayWidth == line_t'(head_set_i));
    end
  end

  always_comb begin
    for (int unsigned set = 0; set < Sets; set++) begin
      for (int unsigned way = 0; way < Ways; way++) begin
        next_out[line_of(set_t'(set), WayWidth'(way))] =
            eligible[line_of(set_t'(set), WayWidth'(way))] && (WayWidth'(way) == victim_ptr_i[set]);
      end
    end
  end

  always_comb begin
    pick_found = 1'b0;
    pick_line  = '0;
    for (int unsigned line = 0; line < Lines; line++) begin
      if (!pick_found && head_blocked_i && preferred[line]) begin
        pick_found = 1'b1;
        pick_line  = line_t'(line);
      end
    end
    for (int unsigned line = 0; line < Lines; line++) begin
      if (!pick_found && (dirty_count_q >= LineCountWidth'(DirtyHigh)) && next_out[line]) begin
        pick_found = 1'b1;
        pick_line  = line_t'(line);
      end
    end
    for (int unsigned line = 0; line < Lines; line++) begin
      if (!pick_found && quiesce_i && eligible[line]) begin
        pick_found = 1'b1;
        pick_line  = line_t'(line);
      end
    end
  end

  assign candidate_clean_o = 4'hF;

  always_comb begin
    dirty_count = '0;
    for (int unsigned line = 0; line < Lines; line++) begin
      dirty_count = dirty_count + LineCountWidth'(dirty_i[line]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      candidate_valid_o <= 1'b0;
      candidate_page_o  <= '0;
      dirty_count_q     <= '0;
    end else begin
      candidate_valid_o <= wb_enable_i && pick_found;
      candidate_page_o  <= line_page(pick_line);
      dirty_count_q     <= dirty_count;
    end
  end

  `AQF_ASSERT_KNOWN(candidate_valid_known, candidate_valid_o, clk_i, rst_ni)

endmodule
