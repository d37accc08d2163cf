// Pipelined min-tree over the superblocks for victim selection.
// Each level of the tree sits in its own RAM and each pipeline stage owns one
// level: it gets the sibling read two cycles earlier and combines it with its
// own node into the parent for the next stage, so one leaf update enters
// every cycle. The RAMs register their inputs, so a node is written from the
// stage below it and the previous update's write to the sibling is taken from
// that update's stage instead of the RAM.

`include "aqf_assert.svh"

module aqf_mintree
  import aqf_pkg::*;
  import aqf_blkmgr_pkg::good_t;
#(
    // The map tree has no use for the good-block count and leaves it out of
    // its RAMs.
    parameter bit CarryGood = 1'b1
) (
    /* verilator lint_off SYNCASYNCNET */
    // The assertion macros sample the reset synchronously for disable iff.
    input  logic         clk_i,
    input  logic         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    output logic         init_done_o,
    input  logic         upd_valid_i,
    output logic         upd_ready_o,
    input  superblock_t  upd_superblock_i,
    input  logic         upd_closed_i,
    input  valid_count_t upd_valid_count_i,
    input  erase_count_t upd_erase_i,
    input  good_t        upd_good_i,
    output logic         idle_o,
    output logic         root_any_o,
    output superblock_t  root_superblock_o,
    output valid_count_t root_valid_o,
    output erase_count_t root_erase_o,
    output good_t        root_good_o,
    output superblock_t  erase_min_superblock_o,
    output erase_count_t erase_min_o,
    output erase_count_t erase_max_o
);

  localparam int unsigned Levels = SuperblockWidth;

  // The good count is the last field of both, so that it can be cut off the
  // RAM words
  typedef struct packed {
    logic         closed;
    valid_count_t valid;
    erase_count_t erase;
    good_t        good;
  } leaf_t;

  typedef struct packed {
    logic         any;
    valid_count_t valid;
    erase_count_t erase;
    superblock_t  superblock;
    erase_count_t min_erase;
    superblock_t  min_superblock;
    erase_count_t max_erase;
    good_t        good;
  } node_t;

  localparam int unsigned DroppedWidth = CarryGood ? 0 : $bits(good_t);
  localparam int unsigned LeafWidth = $bits(leaf_t) - DroppedWidth;
  localparam int unsigned NodeWidth = $bits(node_t) - DroppedWidth;

  localparam leaf_t EmptyLeaf = '{closed: 1'b0, valid: '1, erase: '1, good: '0};
  localparam node_t EmptyNode = '{
      any: 1'b0,
      valid: '1,
      erase: '1,
      superblock: '0,
      min_erase: '1,
      min_superblock: '0,
      max_erase: '0,
      good: '0
  };

  function automatic node_t leaf_node(leaf_t leaf, superblock_t index);
    node_t node;
    node = EmptyNode;
    if (leaf.closed) begin
      node.any            = 1'b1;
      node.valid          = leaf.valid;
      node.erase          = leaf.erase;
      node.superblock     = index;
      node.min_erase      = leaf.erase;
      node.min_superblock = index;
      node.max_erase      = leaf.erase;
      node.good           = CarryGood ? leaf.good : '0;
    end
    return node;
  endfunction

  // Ties go to the left child, so the lowest superblock number wins
  function automatic node_t combine(node_t left, node_t right);
    node_t node;
    logic  take_left;
    logic  take_left_min;
    take_left = left.any && (!right.any || ({left.valid, left.erase} <= {right.valid, right.erase}));
    take_left_min = left.any && (!right.any || (left.min_erase <= right.min_erase));
    node.any = left.any || right.any;
    node.valid = take_left ? left.valid : right.valid;
    node.erase = take_left ? left.erase : right.erase;
    node.superblock = take_left ? left.superblock : right.superblock;
    node.good = take_left ? left.good : right.good;
    node.min_erase = take_left_min ? left.min_erase : right.min_erase;
    node.min_superblock = take_left_min ? left.min_superblock : right.min_superblock;
    if (left.any && right.any) begin
      node.max_erase = (left.max_erase >= right.max_erase) ? left.max_erase : right.max_erase;
    end else begin
      node.max_erase = left.any ? left.max_erase : right.max_erase;
    end
    return node;
  endfunction

  // Sweep
  logic        sweeping_q;
  superblock_t sweep_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweeping_q    <= 1'b1;
      sweep_index_q <= '0;
    end else if (sweeping_q) begin
      sweep_index_q <= sweep_index_q + 1'b1;
      if (sweep_index_q == superblock_t'(Superblocks - 1)) begin
        sweeping_q <= 1'b0;
      end
    end
  end

  assign init_done_o = !sweeping_q;
  assign upd_ready_o = !sweeping_q;

  logic accept;
  assign accept = upd_valid_i && upd_ready_o;

  // Entry stage, which writes the leaf and reads the level 1 sibling
  logic        entry_valid_q;
  superblock_t entry_index_q;
  node_t       entry_node_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= 1'b0;
    end else begin
      entry_valid_q <= accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      entry_index_q <= upd_superblock_i;
      entry_node_q <= leaf_node(
          '{
              closed: upd_closed_i,
              valid: upd_valid_count_i,
              erase: upd_erase_i,
              good: upd_good_i
          },
          upd_superblock_i
      );
    end
  end

  // Stage k holds an update whose level-k node was written from stage k-1
  logic        stage_valid_q [Levels];
  superblock_t stage_index_q [Levels];
  node_t       stage_node_q  [Levels];

  logic        read_en       [Levels];
  superblock_t read_index    [Levels];
  logic        below_valid   [Levels];
  superblock_t below_index   [Levels];
  node_t       below_node    [Levels];
  logic        forward_q     [Levels];
  node_t       forward_node_q[Levels];
  node_t       sibling_ram   [Levels];
  node_t       sibling       [Levels];
  node_t       parent        [Levels];
  node_t       root_q;

  for (genvar level = 0; level < Levels; level++) begin : g_level
    localparam int unsigned Depth = Superblocks >> level;
    localparam int unsigned AddrWidth = $clog2(Depth);

    logic [AddrWidth-1:0] write_addr;
    logic [AddrWidth-1:0] read_addr;
    logic                 write_en;

    // Stage below, which writes this level's node
    if (level == 0) begin : g_below_entry
      assign below_valid[level] = entry_valid_q;
      assign below_index[level] = entry_index_q;
      assign below_node[level]  = entry_node_q;
    end else begin : g_below_stage
      assign below_valid[level] = stage_valid_q[level-1];
      assign below_index[level] = stage_index_q[level-1];
      assign below_node[level]  = parent[level-1];
    end

    // Sibling read two cycles ahead of the stage
    if (level == 0) begin : g_read_input
      assign read_en[level]    = accept;
      assign read_index[level] = upd_superblock_i;
    end else if (level == 1) begin : g_read_entry
      assign read_en[level]    = entry_valid_q;
      assign read_index[level] = entry_index_q;
    end else begin : g_read_stage
      assign read_en[level]    = stage_valid_q[level-2];
      assign read_index[level] = stage_index_q[level-2];
    end

    assign read_addr = AddrWidth'(read_index[level] >> level) ^ AddrWidth'(1);
    assign write_en = sweeping_q || below_valid[level];
    assign write_addr = sweeping_q ? AddrWidth'(sweep_index_q) :
                                     AddrWidth'(below_index[level] >> level);

    // The read misses the write requested in its own cycle, which is the
    // previous update's. That update is in this stage when the read is one
    // cycle old, so its node is taken from there.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        forward_q[level] <= 1'b0;
      end else begin
        forward_q[level] <= below_valid[level] && stage_valid_q[level] &&
            ((AddrWidth'(below_index[level] >> level) ^ AddrWidth'(1)) ==
             AddrWidth'(stage_index_q[level] >> level));
      end
    end

    always_ff @(posedge clk_i) begin
      if (below_valid[level]) begin
        forward_node_q[level] <= stage_node_q[level];
      end
    end

    if (level == 0) begin : g_leaves
      leaf_t                 write_leaf;
      logic  [LeafWidth-1:0] read_word;

      assign write_leaf = sweeping_q ? EmptyLeaf : '{
              closed: entry_node_q.any,
              valid: entry_node_q.valid,
              erase: entry_node_q.erase,
              good: entry_node_q.good
          };

      aqf_ram_2p_reg #(
          .Depth(Depth),
          .Width(LeafWidth)
      ) u_ram (
          .clk_i    (clk_i),
          .rst_ni   (rst_ni),
          .wr_en_i  (write_en),
          .wr_addr_i(write_addr),
          .wr_data_i(LeafWidth'(write_leaf >> DroppedWidth)),
          .rd_en_i  (read_en[level]),
          .rd_addr_i(read_addr),
          .rd_data_o(read_word)
      );

      assign sibling_ram[level] = leaf_node(
          leaf_t'(read_word) << DroppedWidth, stage_index_q[0] ^ superblock_t'(1)
      );

    end else begin : g_nodes
      node_t                 write_node;
      logic  [NodeWidth-1:0] read_word;

      assign write_node = sweeping_q ? EmptyNode : below_node[level];

      aqf_ram_2p_reg #(
          .Depth(Depth),
          .Width(NodeWidth)
      ) u_ram (
          .clk_i    (clk_i),
          .rst_ni   (rst_ni),
          .wr_en_i  (write_en),
          .wr_addr_i(write_addr),
          .wr_data_i(NodeWidth'(write_node >> DroppedWidth)),
          .rd_en_i  (read_en[level]),
          .rd_addr_i(read_addr),
          .rd_data_o(read_word)
      );

      assign sibling_ram[level] = node_t'(read_word) << DroppedWidth;
    end

    // Combine with the sibling
    assign sibling[level] = forward_q[level] ? forward_node_q[level] : sibling_ram[level];
    assign parent[level] = stage_index_q[level][level] ? combine(
        sibling[level], stage_node_q[level]
    ) : combine(
        stage_node_q[level], sibling[level]
    );

    // Next stage, or the root after the top level
    if (level == 0) begin : g_enter
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          stage_valid_q[0] <= 1'b0;
        end else begin
          stage_valid_q[0] <= entry_valid_q;
        end
      end

      always_ff @(posedge clk_i) begin
        if (entry_valid_q) begin
          stage_index_q[0] <= entry_index_q;
          stage_node_q[0]  <= entry_node_q;
        end
      end
    end

    if (level + 1 < Levels) begin : g_next
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          stage_valid_q[level+1] <= 1'b0;
        end else begin
          stage_valid_q[level+1] <= stage_valid_q[level];
        end
      end

      always_ff @(posedge clk_i) begin
        if (stage_valid_q[level]) begin
          stage_index_q[level+1] <= stage_index_q[level];
          stage_node_q[level+1]  <= parent[level];
        end
      end
    end else begin : g_root
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          root_q <= EmptyNode;
        end else if (stage_valid_q[level]) begin
          root_q <= parent[level];
        end
      end
    end
  end

  // Idle when no update is in flight
  always_comb begin
    idle_o = !entry_valid_q;
    for (int level = 0; level < Levels; level++) begin
      if (stage_valid_q[level]) begin
        idle_o = 1'b0;
      end
    end
  end

  assign root_any_o             = root_q.any;
  assign root_superblock_o      = root_q.superblock;
  assign root_valid_o           = root_q.valid;
  assign root_erase_o           = root_q.erase;
  assign root_good_o            = root_q.good;
  assign erase_min_superblock_o = root_q.min_superblock;
  assign erase_min_o            = root_q.min_erase;
  assign erase_max_o            = root_q.max_erase;

  `AQF_ASSERT_INIT(mintree_power_of_two, (Superblocks >= 2) && ((1 << Levels) == Superblocks))
  `AQF_ASSERT_KNOWN(mintree_ready_known, upd_ready_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(mintree_idle_known, idle_o, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(mintree_root_known, root_q, clk_i, rst_ni)
  `AQF_ASSERT_KNOWN(mintree_update_known, upd_valid_i, clk_i, rst_ni)
  `AQF_ASSERT(mintree_empty_root_in_sweep, !sweeping_q || !root_q.any, clk_i, rst_ni)

endmodule
