// GC's map check port. The slots' checks and lost swaps share the port with
// the map sweep of a victim whose units of unknown LPN may still be mapped,
// slots first, and the lost records of both go out on one log pulse.

`include "aqf_assert.svh"

module aqf_gc_check
  import aqf_pkg::*;
  import aqf_gc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Sweep of the victim
    input  logic        sweep_start_i,
    input  superblock_t victim_sb_i,
    output logic        sweep_busy_o,

    // Requests and lost records of the slots
    input  logic      slot_valid_i,
    output logic      slot_ready_o,
    input  map_req_t  slot_req_i,
    input  logic      slot_lost_valid_i,
    input  pua_t      slot_lost_pua_i,
    input  host_lpn_t slot_lost_lpn_i,

    // Map check port
    output logic     map_req_valid_o,
    input  logic     map_req_ready_i,
    output map_req_t map_req_o,
    input  logic     map_rsp_valid_i,
    input  map_rsp_t map_rsp_i,

    // Lost log
    output logic      lost_valid_o,
    output pua_t      lost_pua_o,
    output host_lpn_t lost_lpn_o
);

  logic          sweep_map_valid;
  logic          sweep_map_ready;
  map_req_t      sweep_map_req;
  logic          sweep_rsp_valid;
  logic          sweep_lost_valid;
  logic          sweep_lost_ready;
  pua_t          sweep_lost_pua;
  host_lpn_t     sweep_lost_lpn;
  map_ctx_kind_e rsp_kind;
  logic          sweep_locked_q;
  logic          map_from_sweep;

  assign rsp_kind = map_ctx_kind_e'(map_rsp_i.ctx[RelocationSlotWidth+:MapCtxKindWidth]);
  assign sweep_rsp_valid = map_rsp_valid_i &&
                           (rsp_kind inside {MapKindSweepLookup, MapKindSweepSwap});

  aqf_gc_sweep u_sweep (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (sweep_start_i),
      .victim_sb_i    (victim_sb_i),
      .busy_o         (sweep_busy_o),
      .map_req_valid_o(sweep_map_valid),
      .map_req_ready_i(sweep_map_ready),
      .map_req_o      (sweep_map_req),
      .map_rsp_valid_i(sweep_rsp_valid),
      .map_rsp_i      (map_rsp_i),
      .lost_valid_o   (sweep_lost_valid),
      .lost_ready_i   (sweep_lost_ready),
      .lost_pua_o     (sweep_lost_pua),
      .lost_lpn_o     (sweep_lost_lpn)
  );

  // Map port, slots first. An offer of the sweep that was not taken stays
  // on the port until it is, so the port's request never changes under
  // valid.
  assign map_from_sweep  = sweep_map_valid && (!slot_valid_i || sweep_locked_q);
  assign map_req_valid_o = slot_valid_i || sweep_map_valid;
  assign map_req_o       = map_from_sweep ? sweep_map_req : slot_req_i;
  assign slot_ready_o    = map_req_ready_i && !map_from_sweep;
  assign sweep_map_ready = map_req_ready_i && map_from_sweep;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_locked_q <= 1'b0;
    end else begin
      sweep_locked_q <= map_from_sweep && !map_req_ready_i;
    end
  end

  // Lost log, records of the slots first. A slot record is a pulse from a
  // map result and cannot wait, so a sweep record waits in the sweep's log
  // queue while the slots log. Both can meet because a scrub can lose a unit
  // while the victim is swept.
  assign sweep_lost_ready = !slot_lost_valid_i;
  assign lost_valid_o     = slot_lost_valid_i || sweep_lost_valid;
  assign lost_pua_o       = slot_lost_valid_i ? slot_lost_pua_i : sweep_lost_pua;
  assign lost_lpn_o       = slot_lost_valid_i ? slot_lost_lpn_i : sweep_lost_lpn;

  `AQF_ASSERT(gc_lost_one_source,
              lost_valid_o |-> (slot_lost_valid_i != (sweep_lost_valid && sweep_lost_ready)),
              clk_i, rst_ni)

endmodule
