// The /C map engine as the core sees it: aqf_map_nand with its owned-handle
// shares, and its directory port shared by the register window and map-block
// GC. The directory takes one access at a time, so we note whose access it
// took and send the answer there. Each directory change of a write-back
// joins the engine's change stream as four unit changes, one per unit of the
// translation page, so the block manager counts valid map units the way it
// counts data units.

`include "aqf_assert.svh"

module aqf_core_map_c
  import aqf_pkg::*;
  import aqf_mapc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,

    output logic init_done_o,
    input  logic invalidate_i,
    output logic invalidate_busy_o,
    input  logic quiesce_i,
    output logic quiesce_done_o,

    // Map requests, results and changes
    input  logic        [MapPorts-1:0] req_valid_i,
    output logic        [MapPorts-1:0] req_ready_o,
    input  map_req_t                   req_i         [MapPorts],
    output logic        [MapPorts-1:0] rsp_valid_o,
    input  logic        [MapPorts-1:0] rsp_ready_i,
    output map_rsp_t                   rsp_o         [MapPorts],
    output logic                       change_valid_o,
    input  logic                       change_ready_i,
    output map_change_t                change_o,
    output logic        [         1:0] change_head_valid_o,
    output logic        [         1:0] change_head_taken_o,

    // Directory window of the registers
    input  logic              dir_req_valid_i,
    output logic              dir_req_ready_o,
    input  logic              dir_req_write_i,
    // The registers refuse an index past the last translation page, and a
    // load-dirty page comes from a map summary, so the high bits are not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [31:0] dir_req_index_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  map_entry_t        dir_req_wdata_i,
    output logic              dir_rsp_valid_o,
    input  logic              dir_rsp_ready_i,
    output map_entry_t        dir_rsp_o,

    // Map-block GC: directory reads and pages to load dirty
    input  logic              gc_dir_req_valid_i,
    output logic              gc_dir_req_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic       [31:0] gc_dir_req_page_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic              gc_dir_rsp_valid_o,
    output map_entry_t        gc_dir_rsp_o,
    input  logic        load_dirty_valid_i,
    output logic        load_dirty_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [31:0] load_dirty_page_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        fence_flip_i,
    output logic        fence_drained_o,

    // Owned handles, buffer commands and read answers
    input  logic     own_valid_i,
    output logic     own_ready_o,
    input  handle_t  own_handle_i,
    output logic     buf_cmd_valid_o,
    input  logic     buf_cmd_ready_i,
    output buf_cmd_t buf_cmd_o,
    input  logic     buf_rsp_valid_i,
    output logic     buf_rsp_ready_o,
    input  buf_rsp_t buf_rsp_i,

    // Die scheduler
    output logic     die_req_valid_o,
    input  logic     die_req_ready_i,
    output die_req_t die_req_o,
    input  logic     die_cpl_valid_i,
    output logic     die_cpl_ready_o,
    input  die_cpl_t die_cpl_i,

    // Allocator map stream
    output logic          map_unit_valid_o,
    input  logic          map_unit_ready_i,
    output pending_unit_t map_unit_o,
    input  logic          map_placed_valid_i,
    input  pua_t          map_placed_i,
    input  logic          map_passed_valid_i,
    input  pua_t          map_passed_i,
    input  logic          map_failed_valid_i,
    input  pua_t          map_failed_i,
    input  logic          map_release_i
);

  dir_req_t  dir_req;
  logic      dir_valid;
  logic      dir_ready;
  logic      dir_rsp_valid;
  map_entry_t dir_rsp;
  logic      gc_owner_q;

  // Change sources: the engine's map changes, then directory changes
  logic        [1:0] change_valid;
  logic        [1:0] change_ready;
  map_change_t       change       [2];
  logic              dir_change_valid;
  logic              dir_change_ready;
  map_change_t       dir_change;
  logic        [1:0] dir_unit_q;
  map_unit_t map_unit;
  logic      load_take;
  logic      wb_take;
  logic      wb_ok;
  logic      load_release;

  // Directory requesters, the registers first
  assign dir_valid = dir_req_valid_i || gc_dir_req_valid_i;
  assign dir_req_ready_o = dir_ready;
  assign gc_dir_req_ready_o = dir_ready && !dir_req_valid_i;

  always_comb begin
    if (dir_req_valid_i) begin
      dir_req = '{write: dir_req_write_i, index: tpage_t'(dir_req_index_i), wdata: dir_req_wdata_i};
    end else begin
      dir_req = '{write: 1'b0, index: tpage_t'(gc_dir_req_page_i), wdata: '0};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gc_owner_q <= 1'b0;
    end else if (dir_valid && dir_ready) begin
      gc_owner_q <= !dir_req_valid_i;
    end
  end

  // GC takes its answer at once
  assign dir_rsp_valid_o    = dir_rsp_valid && !gc_owner_q;
  assign dir_rsp_o          = dir_rsp;
  assign gc_dir_rsp_valid_o = dir_rsp_valid && gc_owner_q;
  assign gc_dir_rsp_o       = dir_rsp;

  aqf_map_nand u_map_nand (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg_i),
      .init_done_o       (init_done_o),
      .invalidate_i      (invalidate_i),
      .invalidate_busy_o (invalidate_busy_o),
      .quiesce_i         (quiesce_i),
      .quiesce_done_o    (quiesce_done_o),
      .req_valid_i       (req_valid_i),
      .req_ready_o       (req_ready_o),
      .req_i             (req_i),
      .rsp_valid_o       (rsp_valid_o),
      .rsp_ready_i       (rsp_ready_i),
      .rsp_o             (rsp_o),
      .change_valid_o    (change_valid[0]),
      .change_ready_i    (change_ready[0]),
      .change_o          (change[0]),
      .dir_req_valid_i   (dir_valid),
      .dir_req_ready_o   (dir_ready),
      .dir_req_i         (dir_req),
      .dir_rsp_valid_o   (dir_rsp_valid),
      .dir_rsp_ready_i   (gc_owner_q || dir_rsp_ready_i),
      .dir_rsp_o         (dir_rsp),
      .load_dirty_valid_i(load_dirty_valid_i),
      .load_dirty_ready_o(load_dirty_ready_o),
      .load_dirty_page_i (tpage_t'(load_dirty_page_i)),
      .dir_change_valid_o(dir_change_valid),
      .dir_change_ready_i(dir_change_ready),
      .dir_change_o      (dir_change),
      .fence_flip_i      (fence_flip_i),
      .fence_drained_o   (fence_drained_o),
      .own_valid_i       (own_valid_i),
      .own_ready_o       (own_ready_o),
      .own_handle_i      (own_handle_i),
      .own_load_take_o   (load_take),
      .own_wb_take_o     (wb_take),
      .own_wb_ok_i       (wb_ok),
      .buf_cmd_valid_o   (buf_cmd_valid_o),
      .buf_cmd_ready_i   (buf_cmd_ready_i),
      .buf_cmd_o         (buf_cmd_o),
      .buf_rsp_valid_i   (buf_rsp_valid_i),
      .buf_rsp_ready_o   (buf_rsp_ready_o),
      .buf_rsp_i         (buf_rsp_i),
      .die_req_valid_o   (die_req_valid_o),
      .die_req_ready_i   (die_req_ready_i),
      .die_req_o         (die_req_o),
      .die_cpl_valid_i   (die_cpl_valid_i),
      .die_cpl_ready_o   (die_cpl_ready_o),
      .die_cpl_i         (die_cpl_i),
      .map_unit_valid_o  (map_unit_valid_o),
      .map_unit_ready_i  (map_unit_ready_i),
      .map_unit_o        (map_unit),
      .map_placed_valid_i(map_placed_valid_i),
      .map_placed_i      (map_placed_i),
      .map_passed_valid_i(map_passed_valid_i),
      .map_passed_i      (map_passed_i),
      .map_failed_valid_i(map_failed_valid_i),
      .map_failed_i      (map_failed_i)
  );

  assign map_unit_o = '{handle: map_unit.handle, lpn: map_unit.lpn, seq: map_unit.seq};

  // Directory changes as unit changes. A page never written has no old
  // units to take off.
  function automatic map_entry_t unit_entry(map_entry_t entry, logic [1:0] unit);
    pua_t pua;
    if (!entry_is_pua(entry)) begin
      return entry;
    end
    pua      = entry_to_pua(entry);
    pua.unit = unit_t'(unit);
    return pua_to_entry(pua);
  endfunction

  assign change_valid[1]  = dir_change_valid;
  assign change[1]        = '{
          old_entry: unit_entry(dir_change.old_entry, dir_unit_q),
          new_entry: unit_entry(dir_change.new_entry, dir_unit_q)
      };
  assign dir_change_ready = change_ready[1] && (dir_unit_q == 2'd3);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dir_unit_q <= '0;
    end else if (change_valid[1] && change_ready[1]) begin
      dir_unit_q <= dir_unit_q + 1'b1;
    end
  end

  aqf_rr_arb #(
      .T     (map_change_t),
      .Inputs(2)
  ) u_change_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (change_valid),
      .in_ready_o (change_ready),
      .in_data_i  (change),
      .out_valid_o(change_valid_o),
      .out_ready_i(change_ready_i),
      .out_data_o (change_o),
      // The source of a change is not needed downstream
      /* verilator lint_off PINCONNECTEMPTY */
      .out_index_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Heads of the change sources, for the erase hold
  assign change_head_valid_o = change_valid;
  assign change_head_taken_o = change_valid & change_ready;

  // The engine releases only the handles of its segment loads
  assign load_release = buf_cmd_valid_o && buf_cmd_ready_i && (buf_cmd_o.op == BufRelease);

  aqf_core_map_share u_share (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .load_take_i   (load_take),
      .load_release_i(load_release),
      .wb_take_i     (wb_take),
      .wb_release_i  (map_release_i),
      .wb_ok_o       (wb_ok)
  );

  // The directory answers one access before it takes the next
  `AQF_ASSERT(map_c_dir_one_access, (dir_valid && dir_ready) |-> !dir_rsp_valid, clk_i, rst_ni)

endmodule
