// GC map sweep. When a victim unit could be read neither through its
// summary nor through its own spare, nobody knows its LPN, so after the rest
// of the victim is collected we look up every LPN of the map and swap each
// entry that still points into the victim to lost. Lookups go out one a
// cycle with at most SweepDepth lookups, queued swaps and swaps in flight
// together, which is also the result space the map port allows.

`include "aqf_assert.svh"

module aqf_gc_sweep
  import aqf_pkg::*;
  import aqf_gc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic        start_i,
    input  superblock_t victim_sb_i,
    output logic        busy_o,

    // Map lookups and swaps
    output logic     map_req_valid_o,
    input  logic     map_req_ready_i,
    output map_req_t map_req_o,
    input  logic     map_rsp_valid_i,
    // Only the kind bits of the context are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  map_rsp_t map_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Lost records, taken when the slots log nothing
    output logic      lost_valid_o,
    input  logic      lost_ready_i,
    output pua_t      lost_pua_o,
    output host_lpn_t lost_lpn_o
);

  localparam int unsigned CreditWidth = $clog2(SweepDepth + 1);
  localparam int unsigned LpnCountWidth = LpnWidth + 1;
  localparam longint unsigned LastLpn = LogicalUnits - 1;

  typedef logic [CreditWidth-1:0] credit_t;
  typedef logic [LpnCountWidth-1:0] lpn_count_t;

  typedef struct packed {
    lpn_t lpn;
    pua_t pua;
  } found_t;

  // Walk state
  logic                active_q;
  superblock_t         victim_q;
  lpn_count_t          next_q;
  logic                walked;
  credit_t             credits_q;
  logic                credit_take;
  logic                rsp_back;
  logic                log_back;
  logic          [1:0] credit_back;
  logic                lookup_load;

  // Map results
  map_ctx_kind_e       rsp_kind;
  pua_t                rsp_pua;
  logic                rsp_hit;
  logic                lookup_rsp;
  logic                swap_rsp;

  assign rsp_kind   = map_ctx_kind_e'(map_rsp_i.ctx[RelocationSlotWidth+:MapCtxKindWidth]);
  assign lookup_rsp = map_rsp_valid_i && (rsp_kind == MapKindSweepLookup);
  assign swap_rsp   = map_rsp_valid_i && (rsp_kind == MapKindSweepSwap);
  assign rsp_pua    = entry_to_pua(map_rsp_i.old_entry);
  assign rsp_hit    = entry_is_pua(map_rsp_i.old_entry) && (rsp_pua.superblock == victim_q);

  assign walked = (next_q > lpn_count_t'(LastLpn));

  // Entries found, waiting for their swap
  logic   found_valid;
  logic   found_ready;
  found_t found;
  logic   found_push_ready;

  aqf_fifo #(
      .T    (found_t),
      .Depth(SweepDepth)
  ) u_found (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (lookup_rsp && rsp_hit),
      .in_ready_o (found_push_ready),
      .in_data_i  ('{lpn: map_rsp_i.lpn, pua: rsp_pua}),
      .out_valid_o(found_valid),
      .out_ready_i(found_ready),
      .out_data_o (found),
      /* verilator lint_off PINCONNECTEMPTY */
      // Bounded by the credits
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Swaps that took effect, waiting for the log
  logic   log_push_ready;
  found_t log_entry;

  aqf_fifo #(
      .T    (found_t),
      .Depth(SweepDepth)
  ) u_log (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (swap_rsp && map_rsp_i.applied),
      .in_ready_o (log_push_ready),
      .in_data_i  ('{lpn: map_rsp_i.lpn, pua: rsp_pua}),
      .out_valid_o(lost_valid_o),
      .out_ready_i(lost_ready_i),
      .out_data_o (log_entry),
      /* verilator lint_off PINCONNECTEMPTY */
      // Bounded by the credits
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign lost_pua_o = log_entry.pua;
  assign lost_lpn_o = host_lpn_t'(log_entry.lpn);

  // Request register, swaps ahead of lookups
  logic     req_valid_q;
  map_req_t req_q;
  logic     req_load;
  logic     lookup_wanted;

  assign req_load      = !req_valid_q || map_req_ready_i;
  assign lookup_wanted = active_q && !walked && (credits_q != credit_t'(SweepDepth));
  assign found_ready   = req_load;
  assign lookup_load   = req_load && !found_valid && lookup_wanted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q       <= '0;
    end else if (req_load) begin
      req_valid_q <= found_valid || lookup_wanted;
      if (found_valid) begin
        req_q <= '{
            op: MapCas,
            lpn: found.lpn,
            new_entry: MapLost,
            expected: pua_to_entry(found.pua),
            ctx: map_ctx_t'({MapKindSweepSwap, RelocationSlotWidth'(0)})
        };
      end else begin
        req_q <= '{
            op: MapLookup,
            lpn: lpn_t'(next_q),
            new_entry: '0,
            expected: '0,
            ctx: map_ctx_t'({MapKindSweepLookup, RelocationSlotWidth'(0)})
        };
      end
    end
  end

  assign map_req_valid_o = req_valid_q;
  assign map_req_o       = req_q;

  // A credit covers one LPN from its lookup until the lookup misses the
  // victim, the swap fails, or the lost record is logged.
  assign credit_take     = lookup_load;
  assign rsp_back        = (lookup_rsp && !rsp_hit) || (swap_rsp && !map_rsp_i.applied);
  assign log_back        = lost_valid_o && lost_ready_i;
  assign credit_back     = 2'(rsp_back) + 2'(log_back);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q  <= 1'b0;
      victim_q  <= '0;
      next_q    <= '0;
      credits_q <= '0;
    end else begin
      if (start_i) begin
        active_q <= 1'b1;
        victim_q <= victim_sb_i;
        next_q   <= '0;
      end else if (active_q && walked && (credits_q == '0) && !req_valid_q) begin
        active_q <= 1'b0;
      end
      if (lookup_load) begin
        next_q <= next_q + 1'b1;
      end
      credits_q <= credits_q + credit_t'(credit_take) - credit_t'(credit_back);
    end
  end

  assign busy_o = active_q;

  `AQF_ASSERT(gc_sweep_found_room, (lookup_rsp && rsp_hit) |-> found_push_ready, clk_i, rst_ni)
  `AQF_ASSERT(gc_sweep_log_room, (swap_rsp && map_rsp_i.applied) |-> log_push_ready, clk_i, rst_ni)
  `AQF_ASSERT(gc_sweep_rsp_expected, (lookup_rsp || swap_rsp) |-> (credits_q != '0), clk_i, rst_ni)
  `AQF_ASSERT(gc_sweep_credit_no_underflow, credit_t'(credit_back) <= credits_q, clk_i, rst_ni)
  `AQF_ASSERT(gc_sweep_credit_limit, credits_q <= credit_t'(SweepDepth), clk_i, rst_ni)
  `AQF_ASSERT(gc_sweep_start_idle, start_i |-> !active_q, clk_i, rst_ni)
  `AQF_ASSERT(gc_sweep_idle_quiet, !active_q |-> ((credits_q == '0) && !req_valid_q), clk_i, rst_ni)
  `AQF_ASSERT_HANDSHAKE(gc_sweep_map, map_req_valid_o, map_req_ready_i, map_req_o, clk_i, rst_ni)
  `AQF_ASSERT_HANDSHAKE(gc_sweep_lost, lost_valid_o, lost_ready_i, {lost_pua_o, lost_lpn_o}, clk_i,
                        rst_ni)
  `AQF_ASSERT_KNOWN(gc_sweep_valids_known, {map_req_valid_o, lost_valid_o, busy_o}, clk_i, rst_ni)

endmodule
