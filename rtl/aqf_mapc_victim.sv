// Victim pick of the /C segment cache, made a cycle ahead for every set from
// the registered line state. Each set keeps its first and second choice: a
// free line first, then a spare line from the set's pointer on, and a spare
// line whose segment a write-back in flight has copied last. The tag stage
// takes the second choice when it touched the first in the cycle before.

`include "aqf_assert.svh"

module aqf_mapc_victim
  import aqf_pkg::*;
  import aqf_mapc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Line state
    input logic     [   Lines-1:0] free_i,
    input logic     [   Lines-1:0] spare_i,
    input seg_tag_t                tag_i       [Lines],
    input logic     [WayWidth-1:0] victim_ptr_i[ Sets],

    // Write-backs in flight
    input logic   [WbContexts-1:0] wb_busy_i,
    input tpage_t                  wb_page_i  [WbContexts],
    input logic   [           3:0] wb_copied_i[WbContexts],

    // Choices for the next cycle
    output logic [    Sets-1:0] first_valid_o,
    output logic [WayWidth-1:0] first_way_o   [Sets],
    output logic [    Sets-1:0] second_valid_o,
    output logic [WayWidth-1:0] second_way_o  [Sets]
);

  function automatic line_t line_of(set_t set, logic [WayWidth-1:0] way);
    return line_t'({set, way});
  endfunction

  // Lines whose segment is copied by a write-back in flight
  logic [Lines-1:0] late;

  always_comb begin
    for (int unsigned line = 0; line < Lines; line++) begin
      segment_t segment;
      segment    = segment_t'({tag_i[line], set_t'(line >> WayWidth)});
      late[line] = 1'b0;
      for (int unsigned index = 0; index < WbContexts; index++) begin
        if (wb_busy_i[index] && (wb_page_i[index] == tpage_t'(segment >> 2)) &&
            wb_copied_i[index][segment[1:0]]) begin
          late[line] = 1'b1;
        end
      end
    end
  end

  // Per set, the first two lines in order of preference
  logic [    Sets-1:0] first_valid;
  logic [WayWidth-1:0] first_way    [Sets];
  logic [    Sets-1:0] second_valid;
  logic [WayWidth-1:0] second_way   [Sets];

  always_comb begin
    for (int unsigned set = 0; set < Sets; set++) begin
      logic [Ways-1:0] taken;
      first_valid[set]  = 1'b0;
      first_way[set]    = '0;
      second_valid[set] = 1'b0;
      second_way[set]   = '0;
      taken             = '0;
      for (int unsigned pass = 0; pass < 3; pass++) begin
        for (int unsigned offset = 0; offset < Ways; offset++) begin
          logic  [WayWidth-1:0] way;
          line_t                line;
          logic                 fits;
          way  = (pass == 0) ? WayWidth'(offset) : WayWidth'(int'(victim_ptr_i[set]) + offset);
          line = line_of(set_t'(set), way);
          unique case (pass)
            0:       fits = free_i[line];
            1:       fits = spare_i[line] && !late[line];
            default: fits = spare_i[line];
          endcase
          if (fits && !taken[way] && !second_valid[set]) begin
            taken[way] = 1'b1;
            if (!first_valid[set]) begin
              first_valid[set] = 1'b1;
              first_way[set]   = way;
            end else begin
              second_valid[set] = 1'b1;
              second_way[set]   = way;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_valid_o  <= '0;
      second_valid_o <= '0;
      for (int unsigned set = 0; set < Sets; set++) begin
        first_way_o[set]  <= '0;
        second_way_o[set] <= '0;
      end
    end else begin
      first_valid_o  <= first_valid;
      second_valid_o <= second_valid;
      for (int unsigned set = 0; set < Sets; set++) begin
        first_way_o[set]  <= first_way[set];
        second_way_o[set] <= second_way[set];
      end
    end
  end

  `AQF_ASSERT_KNOWN(first_valid_known, first_valid_o, clk_i, rst_ni)
  for (genvar set = 0; set < Sets; set++) begin : g_check
    `AQF_ASSERT(
        choices_differ,
        !(first_valid_o[set] && second_valid_o[set]) || (first_way_o[set] != second_way_o[set]),
        clk_i, rst_ni)
    `AQF_ASSERT(second_after_first, !second_valid_o[set] || first_valid_o[set], clk_i, rst_ni)
  end

endmodule
